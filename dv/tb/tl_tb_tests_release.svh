// Top-level tests of the register tables, node mapping and capacity figures

localparam logic [ApbAddrWidth-1:0] RegNodeId = 12'h004;
localparam logic [ApbAddrWidth-1:0] RegClassMap0 = 12'h100;
localparam logic [ApbAddrWidth-1:0] RegClassMap1 = 12'h104;
localparam logic [ApbAddrWidth-1:0] RegNodeField = 12'h118;
localparam logic [ApbAddrWidth-1:0] RegRqMin = 12'h140;

localparam int unsigned NumQos = 16;
localparam int unsigned PeerNodeShift = 16;
localparam int unsigned NodeBits = 10;

// ---------------------------------------------------------------------
// Helpers
// ---------------------------------------------------------------------

// Requests per class on the wire from endpoint 0, taken at one point
typedef longint unsigned release_class_count_t[NumClasses];

function automatic void class_snapshot(output release_class_count_t counts);
  for (int cls = 0; cls < NumClasses; cls++) counts[cls] = u_flits.class_messages[0][cls];
endfunction

// Each class must have sent exactly its expected number of requests since the snapshot
function automatic void expect_class_delta(string label, release_class_count_t earlier,
                                           int expected[NumClasses]);
  for (int cls = 0; cls < NumClasses; cls++) begin
    longint unsigned seen = u_flits.class_messages[0][cls] - earlier[cls];
    if (seen != longint'(expected[cls]))
      tb_error($sformatf("%s: class %0d sent %0d requests, expected %0d", label, cls, seen,
                         expected[cls]));
  end
endfunction

// Link disabled while a link register changes, as after a reset
task automatic write_with_link_disabled(int inst, logic [ApbAddrWidth-1:0] addr,
                                        logic [ApbDataWidth-1:0] data);
  csr_write(inst, RegLinkCtrl, link_ctrl_fields(WidthX4, WidthX4, DefaultRetrainCount, 0));
  csr_write(inst, addr, data);
  csr_write(inst, RegLinkCtrl, link_ctrl_fields(WidthX4, WidthX4, DefaultRetrainCount));
endtask

// A request for a node that is not the peer's. It must be answered with
// DECERR and leave the peer's memory alone, so the image is put back after
// the prediction.
task automatic submit_wrong_node(int inst, int port, int id, txn_kind_e kind, addr_t addr);
  tl_txn txn = make_txn(inst, port, kind, id, addr, 0, 6, BurstIncr);
  int peer = peer_of(inst);
  byte_t saved[LineBytes];
  bit existed[LineBytes];
  bit unknown[LineBytes];
  for (int i = 0; i < LineBytes; i++) begin
    mem_key_t key = mem_key(peer, addr + addr_t'(i));
    existed[i] = mem_expect.exists(key);
    saved[i] = expect_byte(peer, addr + addr_t'(i));
    unknown[i] = mem_unknown.exists(key);
  end
  register_issue(txn);
  for (int i = 0; i < LineBytes; i++) begin
    mem_key_t key = mem_key(peer, addr + addr_t'(i));
    if (existed[i]) mem_expect[key] = saved[i];
    else mem_expect.delete(key);
    if (unknown[i]) mem_unknown[key] = 1;
    else mem_unknown.delete(key);
  end
  if (kind == KindRead) begin
    txn.exp_resp[0] = RespDecerr;
    txn.exp_mask[0] = '0;
    ar_fifo[inst][port].push_back(txn);
  end else begin
    txn.exp_bresp = RespDecerr;
    aw_fifo[inst][port].push_back(txn);
  end
endtask

// ---------------------------------------------------------------------
// Class map
// ---------------------------------------------------------------------

// Endpoint 0 maps every QoS value through a table that is neither the reset
// table nor the same for QoS q and q + 8. Each QoS value then sends one read
// and one write on an idle ID, and only its mapped class may grow by two.
function automatic int class_of_qos(int qos);
  return qos < NumClasses ? (5 * qos + 3) % NumClasses : (3 * qos + 1) % NumClasses;
endfunction

task automatic test_class_map();
  logic [ApbDataWidth-1:0] map_word[2] = '{'0, '0};
  release_class_count_t earlier;
  int expected[NumClasses];
  int total[NumClasses];
  int busy_class;
  int own_class;

  for (int qos = 0; qos < NumQos; qos++)
    map_word[qos / 8][4*(qos%8)+:ClassWidth] = ClassWidth'(class_of_qos(qos));
  csr_write(0, RegClassMap0, map_word[0]);
  csr_write(0, RegClassMap1, map_word[1]);
  csr_expect(0, RegClassMap0, map_word[0], "CLASS_MAP0");
  csr_expect(0, RegClassMap1, map_word[1], "CLASS_MAP1");
  wait_link_up();
  foreach (total[cls]) total[cls] = 0;

  for (int qos = 0; qos < NumQos; qos++) begin
    int port = qos % NumPorts;
    addr_t base = region_base(port) + addr_t'(BlockBytes) * addr_t'(qos);
    class_snapshot(earlier);
    submit(make_txn(0, port, KindWrite, qos, base, 0, 6, BurstIncr, qos));
    submit(make_txn(0, port, KindRead, qos, base + addr_t'(LineBytes), 0, 6, BurstIncr, qos));
    wait_drain();
    foreach (expected[cls]) expected[cls] = 0;
    expected[class_of_qos(qos)] = 2;
    total[class_of_qos(qos)] += 2;
    expect_class_delta($sformatf("QoS %0d", qos), earlier, expected);
  end
  cover_hit("class_map_programmed");

  // A read of a busy ID keeps the class of the older read. A write on the
  // same ID is another direction, so it takes its own QoS class.
  mem_latency[1] = 3000;
  mem_jitter[1] = 0;
  busy_class = class_of_qos(2);
  own_class = class_of_qos(9);
  class_snapshot(earlier);
  submit(make_txn(0, 1, KindRead, 9, region_base(1) + addr_t'(64 * 1024), 0, 6, BurstIncr, 2));
  while (u_flits.class_messages[0][busy_class] == earlier[busy_class] && !hung()) @(posedge clk);
  submit(make_txn(0, 1, KindRead, 9, region_base(1) + addr_t'(64 * 1024 + 256), 0, 6, BurstIncr, 9));
  submit(make_txn(0, 1, KindWrite, 9, region_base(1) + addr_t'(64 * 1024 + 512), 0, 6, BurstIncr, 9));
  wait_drain();
  foreach (expected[cls]) expected[cls] = 0;
  expected[busy_class] += 2;
  expected[own_class] += 1;
  total[busy_class] += 2;
  total[own_class] += 1;
  expect_class_delta("busy ID", earlier, expected);
  cover_hit("class_join_busy_id");

  // Once the ID has drained its next read takes the class of its own QoS
  mem_latency[1] = 20;
  class_snapshot(earlier);
  submit(make_txn(0, 1, KindRead, 9, region_base(1) + addr_t'(64 * 1024 + 768), 0, 6, BurstIncr, 9));
  wait_drain();
  foreach (expected[cls]) expected[cls] = 0;
  expected[own_class] = 1;
  total[own_class] += 1;
  expect_class_delta("drained ID", earlier, expected);

  for (int cls = 0; cls < NumClasses; cls++)
    csr_expect(0, RegGrants + 12'(4 * cls), 32'(total[cls]), $sformatf("GRANTS[%0d]", cls));
endtask

// ---------------------------------------------------------------------
// Node IDs and the node field
// ---------------------------------------------------------------------

localparam logic [NodeBits-1:0] ReleaseNode0 = 10'h11a;
localparam logic [NodeBits-1:0] ReleaseNode1 = 10'h2a5;
localparam int unsigned ReleaseNodeLsb0 = 30;

// Endpoint 0 is node 0x11a and finds the node at address bit 30, endpoint 1
// is node 0x2a5 and keeps the reset field at bit 38. Requests for the peer's
// node are performed, and requests for node 0 are refused by the peer's target.
function automatic addr_t at_node(addr_t addr, int lsb, logic [NodeBits-1:0] node);
  return addr | (addr_t'(node) << lsb);
endfunction

task automatic test_node_map();
  logic [ApbDataWidth-1:0] status;
  int wrong_node[NumInst] = '{0, 0};
  int lsb[NumInst] = '{ReleaseNodeLsb0, NodeFieldLsb};
  logic [NodeBits-1:0] node[NumInst] = '{ReleaseNode0, ReleaseNode1};

  write_with_link_disabled(0, RegNodeId, 32'(ReleaseNode0));
  write_with_link_disabled(1, RegNodeId, 32'(ReleaseNode1));
  csr_write(0, RegNodeField, 32'(ReleaseNodeLsb0));
  csr_expect(0, RegNodeField, 32'(ReleaseNodeLsb0), "NODE_FIELD");
  wait_link_up();
  for (int inst = 0; inst < NumInst; inst++) begin
    csr_read(inst, RegLinkStatus, status);
    if (status[PeerNodeShift+:NodeBits] != node[1-inst])
      tb_error($sformatf("endpoint %0d: LINK_STATUS.PEER_NODE %h, expected %h", inst,
                         status[PeerNodeShift+:NodeBits], node[1-inst]));
  end

  // Writes and reads for the peer's node, on every port of both endpoints
  for (int inst = 0; inst < NumInst; inst++)
    for (int port = 0; port < NumPorts; port++) begin
      addr_t addr = at_node(region_base(port), lsb[inst], node[1-inst]);
      submit(make_txn(inst, port, KindWrite, 1, addr, 3, 6, BurstIncr));
      submit(make_txn(inst, port, KindWrite, 1, addr + 256, 0, 5, BurstIncr));
    end
  wait_drain();
  for (int inst = 0; inst < NumInst; inst++)
    for (int port = 0; port < NumPorts; port++) begin
      addr_t addr = at_node(region_base(port), lsb[inst], node[1-inst]);
      submit(make_txn(inst, port, KindRead, 2, addr, 3, 6, BurstIncr));
      submit(make_txn(inst, port, KindRead, 2, addr + 256, 0, 6, BurstIncr));
    end
  wait_drain();

  // Node 0 is no longer the peer, and the node 0x2a5 at bit 38 is not the
  // peer of endpoint 0 because its field now starts at bit 30
  for (int inst = 0; inst < NumInst; inst++)
    for (int port = 0; port < NumPorts; port++) begin
      addr_t addr = region_base(port) + addr_t'(128 * 1024);
      submit_wrong_node(inst, port, 3, KindRead, addr);
      submit_wrong_node(inst, port, 4, KindWrite, addr + 512);
      wrong_node[inst] += 2;
    end
  submit_wrong_node(0, 0, 5, KindRead, at_node(region_base(0), NodeFieldLsb, ReleaseNode1));
  wrong_node[0]++;
  wait_drain();
  wait_cycles(50);

  for (int inst = 0; inst < NumInst; inst++) begin
    csr_expect(inst, RegTgtNodeErrors, 32'(wrong_node[1-inst]), "TGT_NODE_ERRORS");
    csr_read(inst, RegIntrStatus, status);
    if (!status[IntrNodeError]) tb_error($sformatf("endpoint %0d: NODE_ERROR not set", inst));
  end
  cover_hit("node_ids_programmed");
endtask

// ---------------------------------------------------------------------
// AxPROT at the peer's memory
// ---------------------------------------------------------------------

// Every request is one piece at its own address, so the peer's master shows
// it with the request address, where its AxPROT must come out unchanged.
axi_prot_t prot_expected[mem_key_t];
int unsigned prot_checked;
bit prot_watch;

always @(posedge clk) begin
  if (prot_watch) begin
    for (int inst = 0; inst < NumInst; inst++) begin
      if (m_awvalid[inst] && m_awready[inst]) begin
        automatic mem_key_t key = mem_key(inst, m_awaddr[inst]);
        if (!prot_expected.exists(key))
          tb_error($sformatf("memory %0d: AW at %h matches no request", inst, m_awaddr[inst]));
        else if (m_awprot[inst] != prot_expected[key])
          tb_error($sformatf("memory %0d: AWPROT %0d at %h, request had %0d", inst, m_awprot[inst],
                             m_awaddr[inst], prot_expected[key]));
        prot_checked++;
      end
      if (m_arvalid[inst] && m_arready[inst]) begin
        automatic mem_key_t key = mem_key(inst, m_araddr[inst]);
        if (!prot_expected.exists(key))
          tb_error($sformatf("memory %0d: AR at %h matches no request", inst, m_araddr[inst]));
        else if (m_arprot[inst] != prot_expected[key])
          tb_error($sformatf("memory %0d: ARPROT %0d at %h, request had %0d", inst, m_arprot[inst],
                             m_araddr[inst], prot_expected[key]));
        prot_checked++;
      end
    end
  end
end

task automatic test_prot();
  int requests = 0;
  prot_watch = 1;
  for (int inst = 0; inst < NumInst; inst++)
    for (int port = 0; port < NumPorts; port++)
      for (int prot = 0; prot < 8; prot++) begin
        addr_t base = region_base(port) + addr_t'(1024 * prot);
        tl_txn write = make_txn(inst, port, KindWrite, prot, base, 0, 6, BurstIncr);
        tl_txn read = make_txn(inst, port, KindRead, 8 + prot, base + 256, 3, 6, BurstIncr);
        tl_txn atomic = make_atomic(inst, port, prot, base + 512 + 8, AtopSwap, 3);
        write.prot = axi_prot_t'(prot);
        read.prot = axi_prot_t'(7 - prot);
        atomic.prot = axi_prot_t'(prot ^ 5);
        prot_expected[mem_key(1 - inst, write.addr)] = write.prot;
        prot_expected[mem_key(1 - inst, read.addr)] = read.prot;
        prot_expected[mem_key(1 - inst, atomic.addr)] = atomic.prot;
        submit(write);
        submit(read);
        submit(atomic);
        requests += 3;
      end
  wait_drain();
  wait_cycles(20);
  prot_watch = 0;
  if (prot_checked != requests)
    tb_error($sformatf("%0d requests reached the memories, %0d expected", prot_checked, requests));
  cover_hit("prot_forwarded");
endtask

// ---------------------------------------------------------------------
// Writes in flight
// ---------------------------------------------------------------------

localparam int unsigned WritesInFlightTarget = 128;

// Endpoint 0 sends only 64-byte writes and endpoint 1 only their responses,
// against a slow peer memory. The difference of the messages each way is
// the number of writes on the link. The peer's master must also fill its 64
// transactions, which the memory model does not let it exceed.
task automatic test_writes_in_flight();
  int unsigned writes = 0;
  int unsigned peak = 0;
  int unsigned master_peak = 0;
  longint unsigned peak_cycle = 0;
  bit sampling = 1;

  mem_latency[1] = InflightMemLatency;
  mem_jitter[1] = 0;
  mem_stall_percent[1] = 0;
  for (int port = 0; port < NumPorts; port++) begin
    wvalid_percent[0][port] = 100;
    bready_percent[0][port] = 100;
  end

  for (int round = 0; round < 3; round++)
    for (int id = 0; id < NumIds; id++)
      for (int port = 0; port < NumPorts; port++) begin
        addr_t addr = region_base(port) + addr_t'(BlockBytes) * addr_t'(round * NumIds + id);
        submit(make_txn(0, port, KindWrite, id, addr, 0, 6, BurstIncr, port));
        writes++;
      end

  fork
    while (sampling) begin
      int unsigned on_wire;
      @(posedge clk);
      on_wire = int'(u_flits.tx_messages[0] - u_flits.tx_messages[1]);
      if (on_wire > peak) begin
        peak = on_wire;
        peak_cycle = cycle;
      end
      if (g_inst[1].u_memory.outstanding > master_peak) master_peak = g_inst[1].u_memory.outstanding;
    end
  join_none

  wait_drain();
  sampling = 0;
  wait_cycles(2);

  $display("MEASURE master_outstanding %0d target %0d", master_peak, MstSlots);
  if (master_peak != MstSlots)
    tb_error($sformatf("the peer's master had at most %0d transactions open, %0d expected", master_peak,
                       MstSlots));
  if (u_flits.tx_messages[0] != writes || u_flits.tx_messages[1] != writes)
    tb_error($sformatf("expected %0d messages each way, seen %0d requests and %0d responses",
                       writes, u_flits.tx_messages[0], u_flits.tx_messages[1]));
  tb_info($sformatf("peak of %0d writes on the link at cycle %0d", peak, peak_cycle));
  $display("MEASURE writes_in_flight %0d target %0d", peak, WritesInFlightTarget);
  if (peak < WritesInFlightTarget)
    tb_error($sformatf("only %0d writes in flight, %0d required", peak, WritesInFlightTarget));
endtask

// ---------------------------------------------------------------------
// Request queue minimums
// ---------------------------------------------------------------------

localparam int unsigned RqFloodPorts = 3;
localparam int unsigned RqFloodPerPort = 96;
localparam int unsigned RqGuestClass = 1;
localparam int unsigned RqGuestBlocks = 12;
localparam int unsigned RqGuestWaitCycles = 1500;
localparam int unsigned RqQueueBlocks = 128;
localparam int unsigned RqResetMinBlocks = 4;

// Class 0 floods 256-byte writes on ports 0 to 2 while the peer's memory
// holds every B, so the tracker, the peer and then the request queue fill
// with class 0. Space is reserved when a write is accepted, so class 0 then
// holds exactly its own 4 blocks and the shared ones, and no further write of
// it is accepted while nothing is granted. Class 1 has a minimum of twelve
// write blocks and headers, and its twelve writes on port 3 must still be
// accepted, and a thirteenth must not be until class 0 drains.
task automatic test_rq_reserve();
  tl_txn flood[$];
  tl_txn guest[$];
  tl_txn extra;
  int unsigned accepted = 0;
  int unsigned waiting = 0;
  int unsigned late = 0;
  longint unsigned held;
  longint unsigned full_cycle;
  longint unsigned release_cycle;
  int unsigned class0_blocks = RqResetMinBlocks + RqQueueBlocks -
      ((NumClasses - 1) * RqResetMinBlocks + RqGuestBlocks);
  logic [ApbDataWidth-1:0] minimum = (32'(RqGuestBlocks) << 20) | (32'(RqGuestBlocks) << 12) | 32'd16;

  // Port caps at the queue's size, so only the class reservations limit
  raise_port_caps();

  csr_write(0, RegRqMin + 12'(4 * RqGuestClass), minimum);
  csr_expect(0, RegRqMin + 12'(4 * RqGuestClass), minimum, $sformatf("RQ_MIN[%0d]", RqGuestClass));
  for (int port = 0; port < NumPorts; port++) wvalid_percent[0][port] = 100;
  set_hold_b(1, 1);
  wait_link_up();

  for (int n = 0; n < RqFloodPerPort; n++)
    for (int port = 0; port < RqFloodPorts; port++) begin
      tl_txn txn = make_txn(0, port, KindWrite, n % NumIds,
                            region_base(port) + addr_t'(BlockBytes) * addr_t'(n), 3, 6, BurstIncr, 0);
      submit(txn);
      flood.push_back(txn);
    end
  wait_cycles(4000);

  foreach (flood[i]) begin
    if (flood[i].accept_cycle != 0) accepted++;
    else waiting++;
  end
  held = longint'(accepted) - u_flits.class_messages[0][0];
  full_cycle = cycle;
  tb_info($sformatf("class 0: %0d writes accepted, %0d sent, %0d held at the requester, %0d not accepted",
                    accepted, u_flits.class_messages[0][0], held, waiting));
  $display("MEASURE rq_class0_held %0d target %0d", held, class0_blocks);
  if (waiting == 0) tb_error("every write of class 0 was accepted, the request queue never filled");
  if (memory_writes_waiting(1) == 0) tb_error("no write waits at the peer memory");
  if (held != class0_blocks)
    tb_error($sformatf("%0d writes of class 0 held at the requester, its space is %0d blocks", held,
                       class0_blocks));

  for (int n = 0; n < RqGuestBlocks; n++) begin
    tl_txn txn = make_txn(0, 3, KindWrite, n,
                          region_base(3) + addr_t'(BlockBytes) * addr_t'(n), 3, 6, BurstIncr,
                          RqGuestClass);
    submit(txn);
    guest.push_back(txn);
  end
  wait_cycles(RqGuestWaitCycles);
  foreach (guest[i])
    if (guest[i].accept_cycle == 0)
      tb_error($sformatf("write %0d of class %0d not accepted %0d cycles after it was presented", i,
                         RqGuestClass, RqGuestWaitCycles));
    else if (i == 0)
      tb_info($sformatf("class %0d write accepted %0d cycles after it was presented", RqGuestClass,
                        guest[i].accept_cycle - guest[i].issue_cycle));
  extra = make_txn(0, 3, KindWrite, RqGuestBlocks,
                   region_base(3) + addr_t'(BlockBytes) * addr_t'(RqGuestBlocks), 3, 6, BurstIncr,
                   RqGuestClass);
  submit(extra);
  wait_cycles(RqGuestWaitCycles);
  if (extra.accept_cycle != 0)
    tb_error($sformatf("class %0d took a block beyond its minimum while class 0 held the shared pool",
                       RqGuestClass));
  cover_hit("rq_min_class_full");

  // Nothing of class 0 is accepted until its space frees
  release_cycle = cycle;
  foreach (flood[i])
    if (flood[i].accept_cycle > full_cycle && flood[i].accept_cycle <= release_cycle) late++;
  if (late != 0)
    tb_error($sformatf("%0d writes of class 0 accepted while it had no space and nothing was granted",
                       late));
  set_hold_b(1, 0);
  wait_drain();
  if (extra.accept_cycle <= release_cycle)
    tb_error($sformatf("class %0d write beyond its minimum accepted before class 0 drained",
                       RqGuestClass));
endtask

// ---------------------------------------------------------------------
// Watchdog over a cap
// ---------------------------------------------------------------------

localparam int unsigned CapClass = 3;
localparam int unsigned CapThreshold = 2000;
localparam int unsigned CapMaxRate = 1;

// In DRR mode class 3 is capped at 1/1024 of the link, one 256-byte write
// in about 4,700 cycles at x4. The watchdog serves an expired class ahead of
// its cap, so no wait may exceed the threshold plus 64 cycles.
task automatic test_watchdog_cap();
  int bound = CapThreshold + 64;
  longint unsigned previous_sent;
  longint unsigned previous_cycle;
  longint unsigned longest = 0;
  int waits = 0;
  logic [ApbDataWidth-1:0] expiries;

  csr_write(0, RegWdThreshold, 32'(CapThreshold));
  csr_write(0, RegRate + 12'(4 * CapClass), (32'(CapMaxRate) << 16));
  for (int port = 0; port < NumPorts; port++) begin
    wvalid_percent[0][port] = 100;
    bready_percent[0][port] = 100;
  end
  for (int cls = 0; cls < NumClasses; cls++)
    fork
      automatic int c = cls;
      class_writer(c, c == CapClass ? 8 : 16);
    join_none
  wait_link_up();
  wait_cycles(9000);

  previous_sent = u_flits.class_messages[0][CapClass];
  previous_cycle = cycle;
  repeat (40000) begin
    @(posedge clk);
    if (u_flits.class_messages[0][CapClass] != previous_sent) begin
      longint unsigned gap = u_flits.class_last_cycle[0][CapClass] - previous_cycle;
      if (gap > longest) longest = gap;
      waits++;
      previous_sent = u_flits.class_messages[0][CapClass];
      previous_cycle = u_flits.class_last_cycle[0][CapClass];
    end
  end
  writers_running = 0;
  csr_read(0, RegWdExpiries + 12'(4 * CapClass), expiries);
  $display("MEASURE watchdog_cap_max_wait %0d bound %0d threshold %0d waits %0d expiries %0d", longest,
           bound, CapThreshold, waits, expiries);
  if (waits < 10) tb_error($sformatf("capped class %0d was served only %0d times", CapClass, waits));
  if (longest > bound) tb_error($sformatf("capped class waited %0d cycles, bound %0d", longest, bound));
  if (longest < CapThreshold) tb_error("the cap never held the class up to its threshold");
  if (expiries == 0) tb_error("WD_EXPIRIES of the capped class is zero");
  cover_hit("watchdog_over_cap");
  wait fork;
endtask

// ---------------------------------------------------------------------
// Retrain count
// ---------------------------------------------------------------------

localparam int unsigned RetrainQuietTime = 4096;
localparam int unsigned RetrainBurstCycles = 600;

// Writes from endpoint 0 while the lanes corrupt its flits as asked. NAKs
// are counted on the wire, replay timeouts only in TIMEOUTS.
task automatic retrain_episode(int retrain_count, int burst_cycles, output int unsigned events,
                               output int unsigned retrains);
  int unsigned naks_start = u_flits.rx_naks[1];
  int unsigned retrains_start = retrain_pulses[0];
  int unsigned corrupted = lane_corrupted[0];
  longint unsigned data_slots = u_flits.tx_write_data_slots[0];
  int unsigned naks;
  logic [ApbDataWidth-1:0] timeouts_start;
  logic [ApbDataWidth-1:0] timeouts;

  csr_read(0, RegTimeouts, timeouts_start);
  csr_write(0, RegLinkCtrl, link_ctrl_fields(WidthX4, WidthX4, retrain_count));
  for (int port = 0; port < NumPorts; port++)
    for (int n = 0; n < 4; n++)
      submit(make_txn(0, port, KindWrite, n, region_base(port) + addr_t'(BlockBytes) * addr_t'(n), 3, 6,
                      BurstIncr));
  while (u_flits.tx_write_data_slots[0] == data_slots && !hung()) @(posedge clk);
  if (burst_cycles == 0) begin
    lane_error_flits[0] = 1;
    while (lane_corrupted[0] == corrupted && !hung()) @(posedge clk);
    lane_error_flits[0] = 0;
  end else begin
    lane_burst_until[0] = cycle + longint'(burst_cycles);
  end
  wait_drain();
  wait_cycles(3000);

  csr_read(0, RegTimeouts, timeouts);
  naks = u_flits.rx_naks[1] - naks_start;
  events = naks + int'(timeouts - timeouts_start);
  retrains = retrain_pulses[0] - retrains_start;
  tb_info($sformatf("RETRAIN_COUNT %0d, %0d cycles of corruption: %0d flits corrupted, %0d NAKs, %0d timeouts, %0d retrains",
                    retrain_count, burst_cycles, lane_corrupted[0] - corrupted, naks,
                    timeouts - timeouts_start, retrains));
endtask

// Endpoint 0 asks for a retrain once it has received RETRAIN_COUNT NAKs or
// replay timeouts without its ack advancing. One corrupted flit gives one
// such event, which retrains at a count of 1 and not at 2. Corrupting every
// flit for 600 cycles also spoils the first replay, so a count of 2 is
// reached. The longer quiet time keeps the receiver's own timeouts out of
// the way. A retrain of the lanes loses beats itself, so at a count of 1 it
// can lead to a second retrain.
task automatic test_retrain_count();
  int unsigned events;
  int unsigned retrains;
  logic [ApbDataWidth-1:0] timers = (32'(RetrainQuietTime) << QuietTimeShift) | 32'(DefaultReplayTimeout);

  lane_retrain_cycles = 40;
  for (int inst = 0; inst < NumInst; inst++) write_with_link_disabled(inst, RegLinkTimers, timers);
  wait_link_up();

  retrain_episode(2, 0, events, retrains);
  if (events != 1) tb_error($sformatf("one corrupted flit gave %0d NAKs and timeouts, expected 1", events));
  if (retrains != 0) tb_error($sformatf("%0d retrains after one NAK with RETRAIN_COUNT 2", retrains));

  retrain_episode(1, 0, events, retrains);
  if (retrains == 0) tb_error($sformatf("no retrain after %0d NAKs and timeouts with RETRAIN_COUNT 1", events));

  retrain_episode(2, RetrainBurstCycles, events, retrains);
  if (events < 2) tb_error($sformatf("the corruption burst gave only %0d NAKs and timeouts", events));
  if (retrains == 0) tb_error($sformatf("no retrain after %0d NAKs and timeouts with RETRAIN_COUNT 2", events));
  else cover_hit("retrain_count_2");

  for (int inst = 0; inst < NumInst; inst++) begin
    csr_expect(inst, RegRetrains, 32'(retrain_pulses[inst]), "RETRAINS");
    csr_expect(inst, RegLinkDowns, 32'h0, "LINK_DOWNS");
  end
  if (retrain_pulses[1] != 0) tb_error("endpoint 1 asked for a retrain");
endtask

// ---------------------------------------------------------------------
// Request queue headers
// ---------------------------------------------------------------------

localparam int unsigned RqHeaders = 512;
localparam int unsigned RqReadsPerPort = 224;
localparam int unsigned RqSlowMemory = 8000;

// Every class sends 64-byte reads against a peer memory that answers only
// after 8,000 cycles. Once the tracker holds its 256 reads, the request
// queue must take 512 more, counted as reads accepted at the ports and not
// yet on the link. A read is accepted only with its header reserved, so the
// ports hold none beyond those 512. The headers kept for writes are set to
// zero first, because reads cannot use them.
task automatic test_rq_headers();
  tl_txn reads[$];
  int unsigned accepted = 0;
  longint unsigned held;
  logic [ApbDataWidth-1:0] minimum = (32'd4 << 12) | 32'd16;

  // Port caps at the queue's size, so only the class reservations limit
  raise_port_caps();

  for (int cls = 0; cls < NumClasses; cls++) csr_write(0, RegRqMin + 12'(4 * cls), minimum);
  mem_latency[1] = RqSlowMemory;
  mem_jitter[1] = 0;
  mem_stall_percent[1] = 0;
  for (int port = 0; port < NumPorts; port++) rready_percent[0][port] = 100;
  wait_link_up();

  for (int n = 0; n < RqReadsPerPort; n++)
    for (int port = 0; port < NumPorts; port++) begin
      tl_txn txn = make_txn(0, port, KindRead, n % NumIds,
                            region_base(port) + addr_t'(LineBytes) * addr_t'(n), 0, 6, BurstIncr,
                            2 * port + n % 2);
      submit(txn);
      reads.push_back(txn);
    end
  wait_cycles(4000);

  foreach (reads[i]) if (reads[i].accept_cycle != 0) accepted++;
  held = longint'(accepted) - u_flits.tx_messages[0];
  tb_info($sformatf("%0d reads accepted, %0d on the link, %0d held at the requester", accepted,
                    u_flits.tx_messages[0], held));
  $display("MEASURE rq_headers_held %0d target %0d", held, RqHeaders);
  if (u_flits.tx_messages[0] != InflightTarget)
    tb_error($sformatf("%0d reads on the link, the tracker holds %0d", u_flits.tx_messages[0],
                       InflightTarget));
  if (accepted == reads.size()) tb_error("every read was accepted, the request queue never filled");
  if (held != RqHeaders)
    tb_error($sformatf("%0d reads held at the requester, the queue has %0d headers", held, RqHeaders));
  wait_drain();
endtask

// ---------------------------------------------------------------------
// Register reset values
// ---------------------------------------------------------------------

typedef struct {
  logic [ApbAddrWidth-1:0] addr;
  logic [ApbDataWidth-1:0] value;
  bit read_only;
} reset_value_t;

// The register map's reset values, with a live register where its value
// right after reset is defined (no backlog, congestion control off)
function automatic void reset_table(ref reset_value_t registers[$]);
  reset_value_t entry;
  registers.delete();
  entry.read_only = 0;
  entry.addr = 12'h000; entry.value = 32'h0008_0221; registers.push_back(entry);
  entry.addr = 12'h004; entry.value = 32'h0; registers.push_back(entry);
  entry.addr = 12'h008; entry.value = 32'h0400_0200; registers.push_back(entry);
  entry.addr = 12'h010; entry.value = 32'h0; registers.push_back(entry);
  entry.addr = 12'h014; entry.value = 32'h0; registers.push_back(entry);
  entry.addr = 12'h018; entry.value = 32'h0000_1000; registers.push_back(entry);
  entry.addr = 12'h100; entry.value = 32'h7654_3210; registers.push_back(entry);
  entry.addr = 12'h104; entry.value = 32'h7654_3210; registers.push_back(entry);
  for (int i = 0; i < 4; i++) begin
    entry.addr = 12'h108 + 12'(4 * i); entry.value = 32'h0; registers.push_back(entry);
  end
  entry.addr = 12'h118; entry.value = 32'h0000_0026; registers.push_back(entry);
  for (int i = 0; i < NumPorts; i++) begin
    entry.addr = 12'h120 + 12'(4 * i); entry.value = 32'h0000_0040; registers.push_back(entry);
  end
  for (int i = 0; i < NumClasses; i++) begin
    entry.addr = 12'h140 + 12'(4 * i); entry.value = 32'h0040_4010; registers.push_back(entry);
  end
  for (int i = 0; i < NumPorts; i++) begin
    entry.addr = 12'h160 + 12'(4 * i); entry.value = 32'h0040_0080; registers.push_back(entry);
    entry.addr = 12'h170 + 12'(4 * i); entry.value = 32'h0020_0020; registers.push_back(entry);
  end
  entry.addr = 12'h180; entry.value = 32'h0000_0400; registers.push_back(entry);
  entry.addr = 12'h200; entry.value = 32'h0; registers.push_back(entry);
  entry.addr = 12'h208; entry.value = 32'h0404_0404; registers.push_back(entry);
  entry.addr = 12'h20c; entry.value = 32'h0404_0404; registers.push_back(entry);
  entry.addr = 12'h210; entry.value = 32'h7654_3210; registers.push_back(entry);
  for (int i = 0; i < NumClasses; i++) begin
    entry.addr = 12'h220 + 12'(4 * i); entry.value = 32'h0400_0000; registers.push_back(entry);
  end
  entry.addr = 12'h300; entry.value = 32'h0000_0010; registers.push_back(entry);
  entry.addr = 12'h304; entry.value = 32'h0400_0100; registers.push_back(entry);
  entry.addr = 12'h308; entry.value = 32'h0040_0010; registers.push_back(entry);
  entry.addr = 12'h30c; entry.value = 32'h0030_00c0; registers.push_back(entry);

  // Read-only: counters from zero, no class expired, nothing deferred, rates at full
  entry.read_only = 1;
  entry.value = 32'h0;
  entry.addr = 12'h01c; registers.push_back(entry);
  entry.addr = 12'h184; registers.push_back(entry);
  for (int i = 0; i < NumClasses; i++) begin
    entry.addr = 12'h490 + 12'(4 * i); registers.push_back(entry);
  end
  for (int i = 0; i < 7; i++) begin
    entry.addr = 12'h020 + 12'(4 * i); registers.push_back(entry);
  end
  for (int i = 0; i < NumPorts; i++) begin
    entry.addr = 12'h130 + 12'(4 * i); registers.push_back(entry);
  end
  for (int i = 0; i < 4 * NumClasses + 3; i++) begin
    entry.addr = 12'h400 + 12'(4 * i); registers.push_back(entry);
  end
  entry.value = 32'(RateOne);
  for (int i = 0; i < NumClasses; i++) begin
    entry.addr = 12'h320 + 12'(4 * i); registers.push_back(entry);
  end
endfunction

task automatic check_reset_values(int inst, ref reset_value_t registers[$]);
  foreach (registers[i]) begin
    logic [ApbDataWidth-1:0] data;
    csr_read(inst, registers[i].addr, data);
    if (data !== registers[i].value)
      tb_error($sformatf("apb %0d: register %h reads %h after reset, expected %h", inst, registers[i].addr,
                         data, registers[i].value));
  end
endtask

// Every register of both endpoints is read before the link comes up, which
// takes at least the reset quiet time of 1,024 cycles. Then every read-only
// register must refuse a write, as must an unaligned address, and traffic
// must still run.
task automatic test_csr_reset();
  reset_value_t registers[$];
  logic [ApbAddrWidth-1:0] read_only[$] = '{12'h00c, 12'h204};
  reset_table(registers);
  fork
    check_reset_values(0, registers);
    check_reset_values(1, registers);
  join
  tb_info($sformatf("%0d registers read on each endpoint by cycle %0d", registers.size(), cycle));
  foreach (registers[i]) if (registers[i].read_only) read_only.push_back(registers[i].addr);
  for (int inst = 0; inst < NumInst; inst++) begin
    foreach (read_only[i]) begin
      if (inst == 0) g_inst[0].u_apb.expect_error(1, read_only[i]);
      else g_inst[1].u_apb.expect_error(1, read_only[i]);
    end
    if (inst == 0) g_inst[0].u_apb.expect_error(0, RegQuantum0 + 12'd2);
    else g_inst[1].u_apb.expect_error(0, RegQuantum0 + 12'd2);
  end
  cover_hit("csr_reset_values");
  wait_link_up();
  random_traffic(20);
  wait_traffic();
endtask

`define TL_RELEASE_TEST(NAME, CALL) \
  initial begin \
    wait (test_started); \
    if (test_name == NAME) begin \
      test_matches++; \
      CALL; \
      test_done = 1; \
    end \
  end

`TL_RELEASE_TEST("class_map", test_class_map())
`TL_RELEASE_TEST("node_map", test_node_map())
`TL_RELEASE_TEST("prot", test_prot())
`TL_RELEASE_TEST("writes_in_flight", test_writes_in_flight())
`TL_RELEASE_TEST("rq_reserve", test_rq_reserve())
`TL_RELEASE_TEST("watchdog_cap", test_watchdog_cap())
`TL_RELEASE_TEST("retrain_count", test_retrain_count())
`TL_RELEASE_TEST("rq_headers", test_rq_headers())
`TL_RELEASE_TEST("csr_reset", test_csr_reset())

`undef TL_RELEASE_TEST
