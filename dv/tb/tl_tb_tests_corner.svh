// Corner cases: congestion loop, blocked reads, link widths, interrupts, counters, atomic errors

localparam logic [ApbAddrWidth-1:0] RegIntrStatus = 12'h010;
localparam logic [ApbAddrWidth-1:0] RegIntrEnable = 12'h014;
localparam logic [ApbAddrWidth-1:0] RegWdExpired = 12'h01c;
localparam logic [ApbAddrWidth-1:0] RegCrcErrors = 12'h020;
localparam logic [ApbAddrWidth-1:0] RegNaksSent = 12'h024;
localparam logic [ApbAddrWidth-1:0] RegNaksReceived = 12'h028;
localparam logic [ApbAddrWidth-1:0] RegReplays = 12'h02c;
localparam logic [ApbAddrWidth-1:0] RegTimeouts = 12'h030;
localparam logic [ApbAddrWidth-1:0] RegRetrains = 12'h034;
localparam logic [ApbAddrWidth-1:0] RegLinkDowns = 12'h038;
localparam logic [ApbAddrWidth-1:0] RegPortCap = 12'h120;
localparam logic [ApbAddrWidth-1:0] RegLocalErrors = 12'h130;
localparam logic [ApbAddrWidth-1:0] RegCcCtrl = 12'h300;
localparam logic [ApbAddrWidth-1:0] RegCcTiming = 12'h304;
localparam logic [ApbAddrWidth-1:0] RegCcStep = 12'h308;
localparam logic [ApbAddrWidth-1:0] RegTgtCong = 12'h30c;
localparam logic [ApbAddrWidth-1:0] RegCcClassRate = 12'h320;
localparam logic [ApbAddrWidth-1:0] RegGrants = 12'h400;
localparam logic [ApbAddrWidth-1:0] RegGrantBytes = 12'h420;
localparam logic [ApbAddrWidth-1:0] RegWdExpiries = 12'h440;
localparam logic [ApbAddrWidth-1:0] RegCcMarks = 12'h460;
localparam logic [ApbAddrWidth-1:0] RegTgtNodeErrors = 12'h480;
localparam logic [ApbAddrWidth-1:0] RegTgtPoison = 12'h484;
localparam logic [ApbAddrWidth-1:0] RegTgtMarks = 12'h488;

localparam int unsigned IntrLinkDown = 0;
localparam int unsigned IntrLinkUp = 1;
localparam int unsigned IntrRetrain = 2;
localparam int unsigned IntrWatchdog = 3;
localparam int unsigned IntrNodeError = 4;
localparam int unsigned IntrPoison = 5;
localparam int unsigned IntrSources = 6;
localparam int unsigned LinkStatusWidthShift = 4;

// Address bit that puts a request on node 1 with the reset NODE_FIELD
localparam int unsigned NodeFieldLsb = 38;

// Lane beats per cycle at x4, in one direction
localparam real LaneRateX4 = 125.0 / 144.0;
localparam real LinkBytesX4 = 64.0 * LaneRateX4;

string intr_names[IntrSources] = '{"link_down", "link_up", "retrain", "watchdog", "node_error", "poison"};

// ---------------------------------------------------------------------
// Observers
// ---------------------------------------------------------------------

// Retrain requests per endpoint, counted as rising edges of pcs_retrain_o
int unsigned retrain_pulses[NumInst];
logic [NumInst-1:0] retrain_seen_q = '0;

// Changes of irq_o and the cycle of each access phase that writes INTR_STATUS
typedef struct {
  longint unsigned at;
  logic value;
} irq_change_t;

irq_change_t irq_changes[NumInst][$];
longint unsigned intr_clear_cycle[NumInst];
logic [NumInst-1:0] irq_seen_q = '0;

always @(posedge clk) begin
  for (int inst = 0; inst < NumInst; inst++) begin
    irq_change_t change;
    if (rst_n[inst] && pcs_retrain[inst] && !retrain_seen_q[inst]) retrain_pulses[inst]++;
    if (rst_n[inst] && irq[inst] !== irq_seen_q[inst]) begin
      change.at = cycle;
      change.value = irq[inst];
      irq_changes[inst].push_back(change);
    end
    if (apb_psel[inst] && apb_penable[inst] && apb_pwrite[inst] && apb_paddr[inst] == RegIntrStatus)
      intr_clear_cycle[inst] = cycle;
  end
  retrain_seen_q <= pcs_retrain;
  irq_seen_q <= irq;
end

// First change of irq to value at or after a cycle, or -1
function automatic longint irq_change_after(int inst, longint unsigned from, logic value);
  for (int i = 0; i < irq_changes[inst].size(); i++)
    if (irq_changes[inst][i].at >= from && irq_changes[inst][i].value == value)
      return longint'(irq_changes[inst][i].at);
  return -1;
endfunction

// ---------------------------------------------------------------------
// Helpers
// ---------------------------------------------------------------------

task automatic csr_expect(int inst, logic [ApbAddrWidth-1:0] addr, logic [ApbDataWidth-1:0] expected,
                          string what);
  logic [ApbDataWidth-1:0] data;
  csr_read(inst, addr, data);
  if (data !== expected)
    tb_error($sformatf("apb %0d: %s is %0d (%h), expected %0d", inst, what, data, data, expected));
endtask

function automatic logic [ApbDataWidth-1:0] link_ctrl_fields(link_width_e max_width,
                                                             link_width_e req_width,
                                                             int retrain_count, bit enable = 1);
  return (32'(enable) << LinkEnableBit) | (32'(max_width) << LinkMaxWidthShift) |
      (32'(req_width) << LinkReqWidthShift) | (32'(retrain_count) << LinkRetrainShift);
endfunction

function automatic addr_t other_node(addr_t addr);
  return addr | (addr_t'(1) << NodeFieldLsb);
endfunction

// A read for node 1, which the peer answers with DECERR without a memory access
task automatic submit_node_error(int inst, int port, int id, addr_t addr, int len);
  tl_txn txn = make_txn(inst, port, KindRead, id, other_node(addr), len, 6, BurstIncr);
  register_issue(txn);
  foreach (txn.exp_resp[beat]) begin
    txn.exp_resp[beat] = RespDecerr;
    txn.exp_mask[beat] = '0;
  end
  ar_fifo[inst][port].push_back(txn);
endtask

function automatic void add_window(int inst, addr_t base, int bytes, axi_resp_e resp);
  error_window_t window;
  window.inst = inst;
  window.base = base;
  window.last = base + addr_t'(bytes) - 1;
  window.resp = resp;
  error_windows.push_back(window);
endfunction

function automatic void add_b_window(int inst, addr_t base, int bytes, axi_resp_e resp);
  error_window_t window;
  window.inst = inst;
  window.base = base;
  window.last = base + addr_t'(bytes) - 1;
  window.resp = resp;
  if (inst == 0) g_inst[0].u_memory.b_error_windows.push_back(window);
  else g_inst[1].u_memory.b_error_windows.push_back(window);
endfunction

function automatic int memory_error_transactions(int inst);
  return inst == 0 ? g_inst[0].u_memory.error_transactions : g_inst[1].u_memory.error_transactions;
endfunction

function automatic void set_hold_b(int inst, bit hold);
  if (inst == 0) g_inst[0].u_memory.hold_b = hold;
  else g_inst[1].u_memory.hold_b = hold;
endfunction

function automatic int memory_writes_waiting(int inst);
  return inst == 0 ? g_inst[0].u_memory.write_pending.size() :
      g_inst[1].u_memory.write_pending.size();
endfunction

// Traffic that keeps every port at its outstanding limit until told to stop
bit corner_traffic_on;
int unsigned corner_local_errors[NumInst][NumPorts];
int unsigned corner_node_errors[NumInst];
int unsigned corner_node_error_percent;

task automatic corner_port_traffic(int inst, int port);
  while (corner_traffic_on && !hung()) begin
    tl_txn txn;
    if (port_outstanding(inst, port) >= port_outstanding_limit || !rst_n[inst]) begin
      @(posedge clk);
      continue;
    end
    if (corner_node_error_percent != 0 && $urandom_range(99) < corner_node_error_percent) begin
      int id = pick_id(inst, port, KindRead);
      addr_t addr = region_base(port) + addr_t'($urandom_range(RegionBytes / 256 - 1)) * 256;
      if (id >= 0) begin
        submit_node_error(inst, port, id, addr, $urandom_range(3));
        corner_node_errors[inst]++;
      end
      @(posedge clk);
      continue;
    end
    txn = random_txn(inst, port);
    if (txn != null) begin
      submit(txn);
      if (txn.local_error) corner_local_errors[inst][port]++;
    end
    @(posedge clk);
  end
endtask

task automatic corner_traffic_start();
  corner_traffic_on = 1;
  for (int inst = 0; inst < NumInst; inst++)
    for (int port = 0; port < NumPorts; port++)
      fork
        automatic int i = inst;
        automatic int p = port;
        corner_port_traffic(i, p);
      join_none
endtask

task automatic corner_traffic_stop();
  corner_traffic_on = 0;
  wait fork;
  wait_drain();
endtask

// ---------------------------------------------------------------------
// Errors on B of atomics
// ---------------------------------------------------------------------

// Endpoint 0 sends atomics into blocks of endpoint 1's memory. A block may
// carry an ordinary error window, which gives its code on R and B and stops
// the update, and a B-only window. The requester must see the worse code on
// both responses, and an atomic that reported an error leaves its bytes unknown.
task automatic test_atomic_b_errors();
  axi_atop_t atops[4] = '{{AtopLoad, 1'b0, 3'd0}, AtopSwap, AtopCompare, {AtopStore, 1'b1, 3'd3}};
  axi_resp_e r_codes[3] = '{RespOkay, RespSlverr, RespDecerr};
  axi_resp_e b_codes[3] = '{RespOkay, RespSlverr, RespDecerr};
  int block = 0;
  int errors_expected = 0;
  logic [ApbDataWidth-1:0] poison;
  logic [ApbDataWidth-1:0] poison_before = 0;

  for (int port = 0; port < NumPorts; port++) rready_percent[0][port] = 100;
  foreach (atops[a]) begin
    foreach (r_codes[r]) begin
      foreach (b_codes[b]) begin
        addr_t base = region_base(a) + addr_t'(64 * 1024) + addr_t'(256 * block);
        int size = atops[a] == AtopCompare ? 3 : 2;
        addr_t addr = base + addr_t'(8 * (block % 4));
        axi_resp_e expected = worst(r_codes[r], b_codes[b]);
        tl_txn txn;
        if (r_codes[r] != RespOkay) add_window(1, base, 256, r_codes[r]);
        if (b_codes[b] != RespOkay) add_b_window(1, base, 256, b_codes[b]);
        txn = make_atomic(0, a, block % NumIds, addr, atops[a], size);
        register_issue(txn);
        if (expected != RespOkay) begin
          int operand_lane;
          int swap_lane;
          int bytes;
          string kind;
          atomic_lanes(txn.atop, txn.size, txn.addr, operand_lane, swap_lane, bytes);
          txn.exp_bresp = expected;
          txn.exp_resp[0] = expected;
          txn.exp_mask[0] = '0;
          for (int i = 0; i < bytes; i++) mem_unknown[mem_key(1, txn.addr + addr_t'(i))] = 1;
          errors_expected++;
          // A string variable, because a conditional of string literals is padded to the
          // widest literal with NUL characters, which some simulators print as spaces
          if (!atomic_returns_data(txn.atop)) kind = "store";
          else if (txn.atop[5:4] == AtopLoad) kind = "load";
          else if (txn.atop == AtopSwap) kind = "swap";
          else kind = "compare";
          cover_hit($sformatf("atomic_b_error_%s_%s_%s", kind, r_codes[r].name(),
                              b_codes[b].name()));
        end
        aw_fifo[0][a].push_back(txn);
        block++;

        // One count of TGT_POISON per transaction that memory answered with an error
        wait_drain();
        wait_cycles(20);
        csr_read(1, RegTgtPoison, poison);
        if (poison != poison_before + (expected != RespOkay))
          tb_error($sformatf("%s with R %s and B %s: TGT_POISON went from %0d to %0d", txn.describe(),
                             r_codes[r].name(), b_codes[b].name(), poison_before, poison));
        poison_before = poison;
      end
    end
  end

  // A plain write with an error on B alone
  begin
    addr_t base = region_base(0) + addr_t'(96 * 1024);
    tl_txn txn = make_txn(0, 0, KindWrite, 3, base, 3, 6, BurstIncr);
    add_b_window(1, base + 128, 64, RespSlverr);
    register_issue(txn);
    txn.exp_bresp = RespSlverr;
    forget_write(txn);
    errors_expected++;
    aw_fifo[0][0].push_back(txn);
  end
  wait_drain();

  // Every error from memory is a poisoned response at the target
  wait_cycles(50);
  csr_expect(1, RegTgtPoison, 32'(memory_error_transactions(1)), "TGT_POISON");
  if (memory_error_transactions(1) != errors_expected)
    tb_error($sformatf("memory 1 answered %0d transactions with an error, expected %0d",
                       memory_error_transactions(1), errors_expected));
endtask

// ---------------------------------------------------------------------
// Interrupts
// ---------------------------------------------------------------------

// Checks that a source's bit is set, that irq_o follows INTR_ENABLE for it,
// and that a write of zero keeps and a write of one clears it.
task automatic check_intr_source(int inst, int source);
  logic [ApbDataWidth-1:0] status;
  logic [ApbDataWidth-1:0] after;
  logic [ApbDataWidth-1:0] mask = 32'(1) << source;

  csr_read(inst, RegIntrStatus, status);
  if (!status[source]) begin
    tb_error($sformatf("endpoint %0d: INTR_STATUS %h without %s after its event", inst, status,
                       intr_names[source]));
    return;
  end
  csr_write(inst, RegIntrEnable, ~mask & 32'h3f);
  wait_cycles(4);
  if (irq[inst] !== ((status & ~mask & 32'h3f) != 0))
    tb_error($sformatf("endpoint %0d: irq_o %b with INTR_STATUS %h and %s disabled", inst,
                       irq[inst], status, intr_names[source]));
  csr_write(inst, RegIntrEnable, mask);
  wait_cycles(4);
  if (irq[inst] !== 1'b1)
    tb_error($sformatf("endpoint %0d: irq_o low with %s set and enabled", inst, intr_names[source]));

  csr_write(inst, RegIntrStatus, 32'h0);
  csr_read(inst, RegIntrStatus, after);
  if (!after[source]) tb_error($sformatf("endpoint %0d: a write of zero cleared %s", inst, intr_names[source]));

  csr_write(inst, RegIntrStatus, mask);
  csr_read(inst, RegIntrStatus, after);
  if (after[source]) tb_error($sformatf("endpoint %0d: %s still set after write one to clear", inst, intr_names[source]));
  if ((status & ~mask & ~after) != 0)
    tb_error($sformatf("endpoint %0d: clearing %s changed INTR_STATUS from %h to %h", inst,
                       intr_names[source], status, after));
  wait_cycles(4);
  if (irq[inst] !== 1'b0)
    tb_error($sformatf("endpoint %0d: irq_o high after %s was cleared", inst, intr_names[source]));
  csr_write(inst, RegIntrEnable, 32'h0);
  cover_hit($sformatf("intr_%s", intr_names[source]));
endtask

// Cycles from the access phase of a clear to the first cycle with irq_o low
int irq_clear_delay = -1;

task automatic measure_irq_delay(int inst, int source);
  longint unsigned start;
  longint fall;
  csr_write(inst, RegIntrEnable, 32'(1) << source);
  wait_cycles(4);
  start = cycle;
  csr_write(inst, RegIntrStatus, 32'(1) << source);
  wait_cycles(8);
  fall = irq_change_after(inst, start, 1'b0);
  if (fall < 0) begin
    tb_error($sformatf("endpoint %0d: irq_o did not fall after %s was cleared", inst, intr_names[source]));
    return;
  end
  irq_clear_delay = int'(fall - longint'(intr_clear_cycle[inst]));
  tb_info($sformatf("irq_o falls %0d cycles after the access phase of a clear", irq_clear_delay));
  csr_write(inst, RegIntrEnable, 32'h0);
endtask

// POISON events of endpoint 1 timed against a clear of POISON. A write into
// a SLVERR window waits in the memory with its B held, and the hold is
// released a chosen number of cycles before or after the clear starts.
// The event cycle is taken from the rise of irq_o. The bit must stay set
// exactly when the event came in the cycle of the clear or later.
task automatic intr_clear_race();
  addr_t base = region_base(2) + addr_t'(192 * 1024);
  int offset_known = 0;
  int clear_minus_event = 0;
  int targets[3] = '{0, -1, 1};
  bit seen_before = 0;
  bit seen_same = 0;
  bit seen_after = 0;
  logic [ApbDataWidth-1:0] poison_count;

  if (irq_clear_delay < 0) return;
  add_window(1, base, 64 * 256, RespSlverr);
  csr_read(1, RegTgtPoison, poison_count);
  csr_write(1, RegIntrEnable, 32'(1) << IntrPoison);

  for (int trial = 0; trial < 12 && !(seen_before && seen_same && seen_after); trial++) begin
    tl_txn txn = make_txn(0, 2, KindWrite, trial % NumIds, base + addr_t'(256 * trial), 0, 6, BurstIncr);
    int release_wait;
    int clear_wait;
    longint unsigned start;
    longint rise;
    longint event_cycle;
    logic [ApbDataWidth-1:0] status;
    logic [ApbDataWidth-1:0] count;

    // Offset between release and clear: free for the first trial, then aimed
    if (!offset_known) begin
      release_wait = 0;
      clear_wait = 0;
    end else begin
      int want = -targets[trial % 3] - clear_minus_event;
      release_wait = want < 0 ? -want : 0;
      clear_wait = want < 0 ? 0 : want;
    end

    set_hold_b(1, 1);
    submit(txn);
    while (memory_writes_waiting(1) == 0 && !hung()) @(posedge clk);
    wait_cycles(40);
    if (irq[1] !== 1'b0) tb_error("endpoint 1: irq_o high before the trial");
    start = cycle;
    fork
      begin
        repeat (release_wait) @(posedge clk);
        set_hold_b(1, 0);
      end
      begin
        repeat (clear_wait) @(posedge clk);
        csr_write(1, RegIntrStatus, 32'(1) << IntrPoison);
      end
    join
    wait_drain();
    wait_cycles(20);

    csr_read(1, RegTgtPoison, count);
    if (count != poison_count + 1)
      tb_error($sformatf("trial %0d: TGT_POISON went from %0d to %0d for one error", trial,
                         poison_count, count));
    poison_count = count;
    csr_read(1, RegIntrStatus, status);
    rise = irq_change_after(1, start, 1'b1);
    if (rise < 0) begin
      tb_error($sformatf("trial %0d: the POISON event was lost (INTR_STATUS %h, clear at %0d)",
                         trial, status, intr_clear_cycle[1]));
      continue;
    end
    event_cycle = rise - irq_clear_delay;
    if (!offset_known) begin
      clear_minus_event = int'(longint'(intr_clear_cycle[1]) - event_cycle);
      offset_known = 1;
    end
    if (event_cycle < longint'(intr_clear_cycle[1])) begin
      seen_before = 1;
      if (status[IntrPoison]) tb_error($sformatf("trial %0d: POISON set although its event came before the clear", trial));
    end else begin
      if (event_cycle == longint'(intr_clear_cycle[1])) begin
        seen_same = 1;
        cover_hit("intr_event_with_clear");
      end else begin
        seen_after = 1;
      end
      if (!status[IntrPoison])
        tb_error($sformatf("trial %0d: POISON clear although its event came %0d cycles after the clear",
                           trial, event_cycle - longint'(intr_clear_cycle[1])));
    end
    tb_info($sformatf("trial %0d: event %0d cycles after the clear, POISON %b", trial,
                      event_cycle - longint'(intr_clear_cycle[1]), status[IntrPoison]));
    csr_write(1, RegIntrStatus, 32'(1) << IntrPoison);
    wait_cycles(8);
  end
  if (!seen_same) tb_error("no trial put the POISON event in the cycle of its clear");
  csr_write(1, RegIntrEnable, 32'h0);
endtask

// Each source but LINK_DOWN raised by its real event
task automatic test_intr_sources();
  logic [ApbDataWidth-1:0] data;
  logic [ApbDataWidth-1:0] expiries = 0;

  wait_link_up();
  wait_cycles(200);
  for (int inst = 0; inst < NumInst; inst++) begin
    if (irq[inst] !== 1'b0) tb_error($sformatf("endpoint %0d: irq_o high with every source disabled", inst));
    check_intr_source(inst, IntrLinkUp);
  end

  // Memory error at endpoint 1, then a request for another node
  add_window(1, region_base(0) + addr_t'(8192), 256, RespSlverr);
  submit(make_txn(0, 0, KindRead, 1, region_base(0) + addr_t'(8192), 3, 6, BurstIncr));
  wait_drain();
  check_intr_source(1, IntrPoison);
  csr_expect(1, RegTgtPoison, 32'd1, "TGT_POISON");
  submit_node_error(0, 1, 2, region_base(1), 1);
  wait_drain();
  check_intr_source(1, IntrNodeError);
  csr_expect(1, RegTgtNodeErrors, 32'd1, "TGT_NODE_ERRORS");
  csr_expect(1, RegTgtPoison, 32'd1, "TGT_POISON after a node error");
  csr_expect(1, RegIntrStatus, 32'h0, "INTR_STATUS after a node error");

  // Watchdog: a threshold of 32 cycles expires under backlogged writes
  csr_write(0, RegWdThreshold, 32'd32);
  for (int port = 0; port < NumPorts; port++) wvalid_percent[0][port] = 100;
  writers_running = 1;
  for (int cls = 0; cls < NumClasses; cls++)
    fork
      automatic int c = cls;
      class_writer(c, 6);
    join_none
  wait_cycles(3000);
  writers_running = 0;
  wait fork;
  wait_drain();
  csr_write(0, RegWdThreshold, 32'h1000);
  wait_cycles(20);
  for (int cls = 0; cls < NumClasses; cls++) begin
    csr_read(0, RegWdExpiries + 12'(4 * cls), data);
    expiries += data;
  end
  if (expiries == 0) tb_error("no watchdog expiry with a threshold of 32 cycles");
  csr_expect(0, RegWdExpired, 32'h0, "WD_EXPIRED with no backlog");
  check_intr_source(0, IntrWatchdog);

  // Retrain: with RETRAIN_COUNT at 1 the first NAK that endpoint 0 receives
  // asks for a retrain. A short lane retrain keeps the silence below half
  // the receive timeout, so the link stays up.
  lane_retrain_cycles = 40;
  csr_write(0, RegLinkCtrl, link_ctrl_fields(WidthX4, WidthX4, 1));
  submit(make_txn(0, 3, KindWrite, 4, region_base(3), 3, 6, BurstIncr));
  lane_error_flits[0] = 1;
  while (lane_corrupted[0] == 0 && !hung()) @(posedge clk);
  lane_error_flits[0] = 0;
  wait_drain();
  wait_cycles(3000);
  csr_write(0, RegLinkCtrl, link_ctrl_fields(WidthX4, WidthX4, DefaultRetrainCount));
  for (int inst = 0; inst < NumInst; inst++)
    csr_expect(inst, RegRetrains, 32'(retrain_pulses[inst]), "RETRAINS");
  if (retrain_pulses[0] == 0) tb_error("endpoint 0 asked for no retrain after a NAK with RETRAIN_COUNT 1");
  check_intr_source(0, IntrRetrain);
  for (int inst = 0; inst < NumInst; inst++) csr_expect(inst, RegLinkDowns, 32'h0, "LINK_DOWNS");

  // An event in the cycle of its clear
  csr_write(1, RegIntrEnable, 32'(1) << IntrPoison);
  add_window(1, region_base(0) + addr_t'(12288), 256, RespSlverr);
  submit(make_txn(0, 0, KindRead, 1, region_base(0) + addr_t'(12288), 0, 6, BurstIncr));
  wait_drain();
  wait_cycles(20);
  measure_irq_delay(1, IntrPoison);
  intr_clear_race();
endtask

// LINK_DOWN and LINK_UP from a link down and from a reset of the peer
task automatic test_intr_link_down();
  wait_link_up();
  wait_cycles(200);
  for (int inst = 0; inst < NumInst; inst++) csr_write(inst, RegIntrStatus, 32'(1) << IntrLinkUp);
  corner_traffic_start();
  wait_cycles(2000);
  link_down(300);
  wait_link_up();
  wait_cycles(500);
  corner_traffic_stop();
  for (int inst = 0; inst < NumInst; inst++) begin
    csr_expect(inst, RegLinkDowns, 32'd1, "LINK_DOWNS after one link down");
    check_intr_source(inst, IntrLinkDown);
    check_intr_source(inst, IntrLinkUp);
  end

  // Endpoint 1 reset: endpoint 0 sees its link go down once more
  reset_endpoint(1);
  wait_link_up();
  wait_cycles(200);
  csr_expect(0, RegLinkDowns, 32'd2, "LINK_DOWNS after the peer's reset");
  csr_expect(1, RegLinkDowns, 32'd0, "LINK_DOWNS after reset");
  check_intr_source(0, IntrLinkDown);
  check_intr_source(0, IntrLinkUp);
  check_intr_source(1, IntrLinkUp);
  csr_expect(1, RegIntrStatus, 32'h0, "INTR_STATUS of the reset endpoint");
endtask

// ---------------------------------------------------------------------
// Counters after random traffic with errors
// ---------------------------------------------------------------------

task automatic check_counters(int inst);
  int peer = 1 - inst;
  logic [ApbDataWidth-1:0] data;
  logic [ApbDataWidth-1:0] replays;
  logic [ApbDataWidth-1:0] timeouts;
  logic [ApbDataWidth-1:0] naks_received;
  logic [ApbDataWidth-1:0] expiries = 0;
  logic [ApbDataWidth-1:0] status;
  longint unsigned marks = 0;

  for (int cls = 0; cls < NumClasses; cls++) begin
    csr_expect(inst, RegGrants + 12'(4 * cls), 32'(u_flits.class_messages[inst][cls]),
               $sformatf("GRANTS[%0d]", cls));
    csr_expect(inst, RegGrantBytes + 12'(4 * cls), 32'(u_flits.class_cost[inst][cls]),
               $sformatf("GRANT_BYTES[%0d]", cls));
    csr_expect(inst, RegCcMarks + 12'(4 * cls), 32'(u_flits.class_marks[peer][cls]),
               $sformatf("CC_MARKS[%0d]", cls));
    csr_read(inst, RegWdExpiries + 12'(4 * cls), data);
    expiries += data;
    marks += u_flits.class_marks[inst][cls];
  end
  for (int port = 0; port < NumPorts; port++)
    csr_expect(inst, RegLocalErrors + 12'(4 * port), 32'(corner_local_errors[inst][port]),
               $sformatf("LOCAL_ERRORS[%0d]", port));
  csr_expect(inst, RegTgtMarks, 32'(marks), "TGT_MARKS");
  csr_expect(inst, RegTgtPoison, 32'(memory_error_transactions(inst)), "TGT_POISON");
  csr_expect(inst, RegTgtNodeErrors, 32'(corner_node_errors[peer]), "TGT_NODE_ERRORS");

  csr_expect(inst, RegCrcErrors, 32'(u_flits.rx_bad_crc[peer] + u_flits.rx_breaks[peer]), "CRC_ERRORS");
  csr_expect(inst, RegNaksSent, 32'(u_flits.tx_naks[inst]), "NAKS_SENT");
  csr_expect(inst, RegNaksReceived, 32'(u_flits.rx_naks[peer]), "NAKS_RECEIVED");
  csr_expect(inst, RegReplays, 32'(u_flits.tx_rewinds[inst]), "REPLAYS");
  csr_expect(inst, RegRetrains, 32'(retrain_pulses[inst]), "RETRAINS");
  csr_expect(inst, RegLinkDowns, 32'h0, "LINK_DOWNS");

  // The replay timer is not visible on the wire. Every expiry has flits to
  // replay, so it is one rewind, and every rewind comes from a NAK or an expiry.
  csr_read(inst, RegReplays, replays);
  csr_read(inst, RegTimeouts, timeouts);
  csr_read(inst, RegNaksReceived, naks_received);
  if (timeouts > replays || replays > timeouts + naks_received)
    tb_error($sformatf("endpoint %0d: %0d replays do not fit %0d timeouts and %0d NAKs received",
                       inst, replays, timeouts, naks_received));

  // Watchdog expiries cannot be predicted from outside, so only their
  // interrupt is checked against them.
  csr_read(inst, RegIntrStatus, status);
  if (status[IntrWatchdog] != (expiries != 0))
    tb_error($sformatf("endpoint %0d: %0d watchdog expiries but WATCHDOG interrupt %b", inst,
                       expiries, status[IntrWatchdog]));
  if (status[IntrPoison] != (memory_error_transactions(inst) != 0))
    tb_error($sformatf("endpoint %0d: POISON interrupt %b after %0d memory errors", inst,
                       status[IntrPoison], memory_error_transactions(inst)));
  if (status[IntrNodeError] != (corner_node_errors[peer] != 0))
    tb_error($sformatf("endpoint %0d: NODE_ERROR interrupt %b after %0d node errors", inst,
                       status[IntrNodeError], corner_node_errors[peer]));
  tb_info($sformatf("endpoint %0d: %0d replays, %0d timeouts, %0d watchdog expiries, %0d marks sent",
                    inst, replays, timeouts, expiries, marks));
  if (marks != 0) cover_hit("counter_marks");
  if (replays != 0) cover_hit("counter_replays");
endtask

// Endpoint 0 turns active on the first seen-set init from endpoint 1 and
// keeps sending inits until a non-init flit of endpoint 1 arrives, about a
// round trip later. We corrupt the flits that follow that init on the lane,
// so endpoint 0 opens a NAK episode while active and sends its NAK in an
// init. By the time it arrives endpoint 1 is active, and it must count it.
task automatic nak_in_init_flit();
  longint unsigned limit = cycle + HandshakeWaitCycles;

  while (u_flits.tx_seen_inits[1] == 0 && cycle < limit) @(posedge clk);
  lane_burst_until[1] = cycle + 12;
  wait_link_up();
  wait_cycles(2 * lane_delay[0]);
  if (u_flits.rx_init_naks[0] == 0)
    tb_error("endpoint 1 received no NAK in an init flit during the handshake");
endtask

task automatic test_counters_random();
  allow_atomics = 1;
  allow_local_errors = 1;
  sparse_strobes = 1;
  corner_node_error_percent = 3;
  for (int inst = 0; inst < NumInst; inst++) begin
    for (int port = 0; port < NumPorts; port++)
      for (int block = 0; block < 16; block++)
        add_window(inst, region_base(port) + addr_t'(block) * addr_t'(RegionBytes / 16),
                   BlockBytes, block % 2 ? RespDecerr : RespSlverr);
  end

  // NAK in an init flit, in the handshake variant of the test
  if ($test$plusargs("NAK_IN_INIT")) nak_in_init_flit();

  for (int inst = 0; inst < NumInst; inst++) begin
    lane_error_flits[inst] = 30;
    lane_drop_flits[inst] = 60;
  end
  wait_link_up();

  // Marks at low thresholds, with the rate limit off
  for (int inst = 0; inst < NumInst; inst++) csr_write(inst, RegTgtCong, {16'd4, 16'd24});
  corner_traffic_start();
  wait_cycles(25000);
  corner_traffic_stop();
  for (int inst = 0; inst < NumInst; inst++) begin
    lane_error_flits[inst] = 0;
    lane_drop_flits[inst] = 0;
  end
  wait_cycles(4000);
  for (int inst = 0; inst < NumInst; inst++) check_counters(inst);
endtask

// ---------------------------------------------------------------------
// A read blocked on a full response buffer
// ---------------------------------------------------------------------

// Ports 1 and 2 of endpoint 0 hold R low with their streaming buffers and
// the whole shared buffer full. On port 0 the oldest read of an ID streams,
// and the next read of that ID needs shared lines. It may leave only once
// the oldest has retired, when it streams itself, or once another port
// frees shared lines.
task automatic wait_request_sent(int unsigned count, output longint unsigned at);
  while (u_flits.tx_messages[0] < count && !hung()) @(posedge clk);
  at = cycle;
endtask

task automatic test_blocked_read();
  localparam int unsigned FillPorts = 2;
  // One streamed read per ID, and enough four-line reads behind it to fill
  // each fill port's half of the shared buffer
  localparam int unsigned ReadsPerId = 1 + RspBufLines / (FillPorts * NumIds * 4);
  int unsigned filler_reads = FillPorts * NumIds * ReadsPerId;
  int unsigned shared_share = RspBufLines / FillPorts;
  tl_txn oldest;
  tl_txn blocked;
  longint unsigned sent_at;

  wait_link_up();
  for (int port = 1; port <= FillPorts; port++) begin
    csr_write(0, RegPortCap + 12'(4 * port), 32'(shared_share));
    rready_percent[0][port] = 0;
  end
  rready_percent[0][0] = 100;

  // Per ID one streamed read and the rest reserving shared lines
  for (int round = 0; round < ReadsPerId; round++)
    for (int id = 0; id < NumIds; id++)
      for (int port = 1; port <= FillPorts; port++)
        submit(make_txn(0, port, KindRead, id,
                        region_base(port) + addr_t'(BlockBytes) * addr_t'(round * NumIds + id), 3, 6,
                        BurstIncr, 5));
  while (u_flits.tx_messages[1] < filler_reads && !hung()) @(posedge clk);
  wait_cycles(500);
  if (u_flits.tx_messages[0] != filler_reads)
    tb_error($sformatf("%0d requests sent to fill the buffers, expected %0d", u_flits.tx_messages[0],
                       filler_reads));

  // The second read waits for the first to retire, then streams
  oldest = make_txn(0, 0, KindRead, 3, region_base(0) + addr_t'(4096), 3, 6, BurstIncr, 5);
  blocked = make_txn(0, 0, KindRead, 3, region_base(0) + addr_t'(8192), 3, 6, BurstIncr, 5);
  submit(oldest);
  submit(blocked);
  wait_request_sent(filler_reads + 2, sent_at);
  tb_info($sformatf("oldest read done at %0d, the next one sent at %0d", oldest.done_cycle, sent_at));
  if (oldest.done_cycle == 0 || sent_at <= oldest.done_cycle)
    tb_error("a read that needs shared lines was sent while the shared buffer was full");
  else cover_hit("rsp_buffer_full_oldest_streams");
  while (blocked.done_cycle == 0 && !hung()) @(posedge clk);

  // With port 0's R held the oldest read stays, and the second one waits
  // for port 1 to free shared lines
  rready_percent[0][0] = 0;
  oldest = make_txn(0, 0, KindRead, 4, region_base(0) + addr_t'(12288), 3, 6, BurstIncr, 5);
  blocked = make_txn(0, 0, KindRead, 4, region_base(0) + addr_t'(16384), 3, 6, BurstIncr, 5);
  submit(oldest);
  submit(blocked);
  wait_request_sent(filler_reads + 3, sent_at);
  wait_cycles(3000);
  if (u_flits.tx_messages[0] != filler_reads + 3)
    tb_error("a read that needs shared lines was sent while the shared buffer was full");
  rready_percent[0][1] = 100;
  wait_request_sent(filler_reads + 4, sent_at);
  tb_info($sformatf("port 1 released, blocked read sent at %0d", sent_at));
  if (oldest.done_cycle != 0) tb_error("the oldest read completed with its R channel held");
  else cover_hit("rsp_buffer_full_room_freed");
  wait_cycles(1000);
  rready_percent[0][0] = 100;
  while (blocked.done_cycle == 0 && !hung()) @(posedge clk);
  if (blocked.done_cycle < oldest.done_cycle) tb_error("the blocked read completed before the oldest one");
  for (int port = 2; port <= FillPorts; port++) rready_percent[0][port] = 100;
  wait_drain();
endtask

// ---------------------------------------------------------------------
// Congestion loop
// ---------------------------------------------------------------------

localparam int unsigned CcClass = 2;
localparam int unsigned CcShift = 1;
localparam int unsigned CcWindow = 256;
localparam int unsigned CcPeriod = 1024;
localparam int unsigned CcStep = 32;
localparam int unsigned CcMinRate = 64;
localparam int unsigned CcStallLatency = 1500;
localparam int unsigned CcStallCycles = 12000;
localparam int unsigned CcMeasureCycles = 2048;

bit cc_sampling;
int unsigned cc_rate;
int unsigned cc_lowest;
int unsigned cc_decreases;
int unsigned cc_increases;
longint unsigned cc_last_increase;
longint unsigned cc_min_increase_gap;

// Reads CC_CLASS_RATE about every four cycles. With the window and period
// far longer than that, two reads are at most one step apart, and the step
// must be a decrease by rate >> SHIFT (not below MIN_RATE) or a rise by STEP.
task automatic cc_sample_rate(bit enabled);
  logic [ApbDataWidth-1:0] data;
  while (cc_sampling) begin
    int unsigned rate;
    int unsigned lower;
    csr_read(0, RegCcClassRate + 12'(4 * CcClass), data);
    rate = int'(data[RateWidth:0]);
    lower = cc_rate - (cc_rate >> CcShift);
    if (lower < CcMinRate) lower = CcMinRate;
    if (rate != cc_rate) begin
      if (!enabled) begin
        tb_error($sformatf("rate of class %0d changed to %0d with congestion control off", CcClass, rate));
      end else if (rate == lower && rate < cc_rate) begin
        cc_decreases++;
      end else if (rate == (cc_rate + CcStep > RateOne ? RateOne : cc_rate + CcStep)) begin
        if (cc_increases != 0 && cycle - cc_last_increase < cc_min_increase_gap)
          cc_min_increase_gap = cycle - cc_last_increase;
        cc_increases++;
        cc_last_increase = cycle;
      end else begin
        tb_error($sformatf("rate of class %0d went from %0d to %0d", CcClass, cc_rate, rate));
      end
      cc_rate = rate;
      if (rate < cc_lowest) cc_lowest = rate;
    end
  end
endtask

task automatic cc_writer(int port);
  int n = 0;
  while (writers_running && !hung()) begin
    if (port_outstanding(0, port) < 48) begin
      tl_txn txn = make_txn(0, port, KindWrite, n % NumIds,
                            region_base(port) + addr_t'(BlockBytes) * addr_t'(n % 512), 3, 6,
                            BurstIncr, CcClass);
      if (lines_free(txn)) submit(txn);
      n++;
    end
    @(posedge clk);
  end
endtask

// Class bytes sent in a window, with the highest rate seen in it
task automatic cc_window(output longint unsigned bytes, output int unsigned rate);
  longint unsigned start = u_flits.class_cost[0][CcClass];
  wait_cycles(CcMeasureCycles);
  bytes = u_flits.class_cost[0][CcClass] - start;
  rate = cc_rate;
endtask

task automatic test_congestion(bit enabled);
  longint unsigned before_bytes;
  longint unsigned first_bytes;
  longint unsigned last_bytes;
  longint unsigned bytes;
  int unsigned rate;
  logic [ApbDataWidth-1:0] marks;
  longint unsigned recover_limit;

  mem_stall_percent[1] = 0;
  for (int port = 0; port < NumPorts; port++) begin
    wvalid_percent[0][port] = 100;
    bready_percent[0][port] = 100;
  end
  wait_link_up();
  csr_write(0, RegCcTiming, (32'(CcPeriod) << 16) | 32'(CcWindow));
  csr_write(0, RegCcStep, (32'(CcMinRate) << 16) | 32'(CcStep));
  csr_write(0, RegCcCtrl, (32'(CcShift) << 4) | 32'(enabled));
  cc_rate = RateOne;
  cc_lowest = RateOne;
  cc_min_increase_gap = '1;
  cc_sampling = 1;
  writers_running = 1;
  fork
    cc_sample_rate(enabled);
    cc_writer(0);
    cc_writer(1);
  join_none

  // Full rate first, then a slow memory at the peer, which takes the
  // target over its outstanding threshold
  wait_cycles(1000);
  cc_window(before_bytes, rate);
  $display("MEASURE cc_before class %0d rate %0d bytes %0d cycles %0d", CcClass, rate, before_bytes,
           CcMeasureCycles);
  tb_info("peer memory slowed down");
  mem_latency[1] = CcStallLatency;
  wait_cycles(CcStallCycles);
  mem_latency[1] = 20;
  tb_info($sformatf("peer memory fast again, rate %0d", cc_rate));
  while (g_inst[1].u_memory.outstanding > 8 && !hung()) @(posedge clk);
  csr_read(1, RegTgtMarks, marks);
  if (marks == 0) tb_error("the slow memory gave no congestion mark");

  // Recovery, measured in windows from the end of the backlog
  cc_window(first_bytes, rate);
  $display("MEASURE cc_recovery class %0d rate %0d bytes %0d cycles %0d", CcClass, rate, first_bytes,
           CcMeasureCycles);
  if (real'(first_bytes) > real'(rate) / real'(RateOne) * LinkBytesX4 * CcMeasureCycles + 768.0)
    tb_error($sformatf("class %0d sent %0d bytes in %0d cycles at rate %0d", CcClass, first_bytes,
                       CcMeasureCycles, rate));
  recover_limit = cycle + (RateOne / CcStep + 2) * CcPeriod;
  while (enabled && cc_rate < RateOne && cycle < recover_limit && !hung()) begin
    cc_window(bytes, rate);
    $display("MEASURE cc_recovery class %0d rate %0d bytes %0d cycles %0d", CcClass, rate, bytes,
             CcMeasureCycles);
    if (real'(bytes) > real'(rate) / real'(RateOne) * LinkBytesX4 * CcMeasureCycles + 768.0)
      tb_error($sformatf("class %0d sent %0d bytes in %0d cycles at rate %0d", CcClass, bytes,
                         CcMeasureCycles, rate));
  end
  cc_window(last_bytes, rate);
  $display("MEASURE cc_recovered class %0d rate %0d bytes %0d first %0d", CcClass, rate, last_bytes,
           first_bytes);
  writers_running = 0;
  cc_sampling = 0;
  wait fork;
  wait_drain();

  if (enabled) begin
    if (cc_lowest > RateOne / 4)
      tb_error($sformatf("rate fell only to %0d during the stall", cc_lowest));
    if (cc_rate != RateOne) tb_error($sformatf("rate %0d after recovery, expected %0d", cc_rate, RateOne));
    if (cc_increases > 1 && cc_min_increase_gap + 8 < CcPeriod)
      tb_error($sformatf("rate rose twice within %0d cycles, period %0d", cc_min_increase_gap, CcPeriod));
    if (first_bytes * 2 > last_bytes || first_bytes * 2 > before_bytes)
      tb_error($sformatf("class sent %0d bytes after the stall, %0d before it and %0d after recovery",
                         first_bytes, before_bytes, last_bytes));
    if (cc_decreases != 0 && cc_increases != 0) cover_hit("cc_mark_and_recovery");
    tb_info($sformatf("%0d decreases down to %0d, %0d increases at least %0d cycles apart",
                      cc_decreases, cc_lowest, cc_increases, cc_min_increase_gap));
  end else begin
    if (first_bytes * 10 < last_bytes * 7)
      tb_error($sformatf("with congestion control off the class sent %0d bytes after the stall and %0d later",
                         first_bytes, last_bytes));
    cover_hit("cc_off_marks");
  end
endtask

// ---------------------------------------------------------------------
// Link widths
// ---------------------------------------------------------------------

// Beats per cycle of both directions over a window
task automatic measure_lanes(string name, real limit, int cycles);
  longint unsigned beats = lane_beats[0] + lane_beats[1];
  real rate;
  wait_cycles(cycles);
  rate = real'(lane_beats[0] + lane_beats[1] - beats) / (2.0 * cycles);
  $display("MEASURE %s_beats_per_cycle %.3f limit %.3f", name, rate, limit);
  if (rate > limit + 0.01) tb_error($sformatf("the lanes carried %.3f beats per cycle at %s", rate, name));
  if (rate < 0.9 * limit)
    tb_error($sformatf("the lanes carried only %.3f beats per cycle at %s under full load", rate, name));
endtask

task automatic expect_width(link_width_e width);
  for (int inst = 0; inst < NumInst; inst++) begin
    logic [ApbDataWidth-1:0] status;
    if (pcs_width[inst] != width)
      tb_error($sformatf("direction %0d runs at width %0d, expected %0d", inst, pcs_width[inst], width));
    csr_read(inst, RegLinkStatus, status);
    if (status[LinkStatusWidthShift+:2] != width)
      tb_error($sformatf("endpoint %0d: LINK_STATUS.WIDTH %0d, expected %0d", inst,
                         status[LinkStatusWidthShift+:2], width));
  end
  cover_hit(width == WidthX4 ? "width_x4" : width == WidthX2 ? "width_x2" : "width_x1");
endtask

task automatic change_width(link_width_e width);
  longint unsigned limit;
  fork
    csr_write(0, RegLinkCtrl, link_ctrl_fields(WidthX4, width, DefaultRetrainCount));
    csr_write(1, RegLinkCtrl, link_ctrl_fields(WidthX4, width, DefaultRetrainCount));
  join
  limit = cycle + 2000;
  while ((pcs_width[0] != width || pcs_width[1] != width) && cycle < limit) @(posedge clk);
  wait_cycles(200);
  expect_width(width);
endtask

// x4 to x2 to x1 with all ports and classes busy
task automatic test_width_steps();
  allow_atomics = 1;
  port_outstanding_limit = 48;
  read_percent = 50;
  corner_traffic_start();
  wait_link_up();
  wait_cycles(3000);
  expect_width(WidthX4);
  measure_lanes("x4", LaneRateX4, 3000);
  change_width(WidthX2);
  measure_lanes("x2", LaneRateX4 / 2.0, 4000);
  change_width(WidthX1);
  measure_lanes("x1", LaneRateX4 / 4.0, 4000);
  corner_traffic_stop();
  for (int cls = 0; cls < NumClasses; cls++)
    if (u_flits.class_messages[0][cls] == 0 || u_flits.class_messages[1][cls] == 0)
      tb_error($sformatf("class %0d carried no request", cls));
endtask

// Endpoint 0 advertises x1 from the first handshake, so both directions run at x1
task automatic test_width_x1_bringup();
  csr_write(0, RegLinkCtrl, link_ctrl_fields(WidthX1, WidthX4, DefaultRetrainCount, 0));
  csr_write(0, RegLinkCtrl, link_ctrl_fields(WidthX1, WidthX4, DefaultRetrainCount));
  allow_atomics = 1;
  port_outstanding_limit = 48;
  corner_traffic_start();
  wait_link_up();
  wait_cycles(1000);
  expect_width(WidthX1);
  measure_lanes("x1_bringup", LaneRateX4 / 4.0, 4000);
  corner_traffic_stop();
endtask

`define TL_CORNER_TEST(NAME, CALL) \
  initial begin \
    wait (test_started); \
    if (test_name == NAME) begin \
      test_matches++; \
      CALL; \
      test_done = 1; \
    end \
  end

`TL_CORNER_TEST("atomic_b_errors", test_atomic_b_errors())
`TL_CORNER_TEST("intr_sources", test_intr_sources())
`TL_CORNER_TEST("intr_link_down", test_intr_link_down())
`TL_CORNER_TEST("counters_random", test_counters_random())
`TL_CORNER_TEST("blocked_read", test_blocked_read())
`TL_CORNER_TEST("congestion", test_congestion(1))
`TL_CORNER_TEST("congestion_off", test_congestion(0))
`TL_CORNER_TEST("width_steps", test_width_steps())
`TL_CORNER_TEST("width_x1_bringup", test_width_x1_bringup())

`undef TL_CORNER_TEST
