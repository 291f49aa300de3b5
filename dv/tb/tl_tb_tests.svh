// Top-level tests, included in tl_tb_top

string test_name;
int unsigned seed;
longint unsigned max_cycles;
int unsigned hang_cycles;
int unsigned port_outstanding_limit;
bit allow_atomics;
bit allow_local_errors;
bit sparse_strobes;
bit whole_blocks;
int unsigned read_percent;
bit writers_running = 1;
int unsigned quiet_time;
int unsigned lane_delay_cycles;

localparam int unsigned PortRegionShift = 18;
localparam int unsigned RegionBytes = 1 << PortRegionShift;
localparam int unsigned ResetCycles = 20;

// ---------------------------------------------------------------------
// Registers
// ---------------------------------------------------------------------

task automatic csr_write(int inst, logic [ApbAddrWidth-1:0] addr, logic [ApbDataWidth-1:0] data);
  if (inst == 0) g_inst[0].u_apb.write(addr, data);
  else g_inst[1].u_apb.write(addr, data);
endtask

task automatic csr_read(int inst, logic [ApbAddrWidth-1:0] addr, output logic [ApbDataWidth-1:0] data);
  if (inst == 0) g_inst[0].u_apb.read(addr, data);
  else g_inst[1].u_apb.read(addr, data);
endtask

// ---------------------------------------------------------------------
// Transactions
// ---------------------------------------------------------------------

function automatic addr_t region_base(int port);
  return addr_t'(port + 1) << PortRegionShift;
endfunction

function automatic line_t random_line();
  line_t data;
  for (int lane = 0; lane < lane_count; lane++) data[8*lane+:8] = 8'($urandom());
  return data;
endfunction

function automatic tl_txn make_txn(int inst, int port, txn_kind_e kind, int id, addr_t addr,
                                   int len, int size, axi_burst_e burst, int qos = 0);
  tl_txn txn = new();
  txn.inst = inst;
  txn.port = port;
  txn.kind = kind;
  txn.id = tb_id_t'(id);
  txn.addr = addr;
  txn.len = axi_len_t'(len);
  txn.size = axi_size_t'(size);
  txn.burst = burst;
  txn.prot = axi_prot_t'($urandom_range(7));
  txn.qos = axi_qos_t'(qos);
  txn.atop = '0;
  if (kind != KindRead) begin
    for (int beat = 0; beat < len + 1; beat++) begin
      strb_t lanes = lane_mask(beat_address(addr, axi_len_t'(len), axi_size_t'(size), burst, beat),
                               axi_size_t'(size));
      strb_t strobes = lanes;
      if (sparse_strobes && $urandom_range(3) == 0) strobes = lanes & strb_t'({$urandom(), $urandom()});
      txn.wdata.push_back(random_line());
      txn.wstrb.push_back(strobes);
    end
  end
  return txn;
endfunction

function automatic tl_txn make_atomic(int inst, int port, int id, addr_t addr, axi_atop_t atop,
                                      int size, int qos = 0);
  tl_txn txn = make_txn(inst, port, KindAtomic, id, addr, 0, size,
                        atomic_burst(atop, axi_size_t'(size), addr), qos);
  int operand_lane;
  int swap_lane;
  int bytes;
  txn.atop = atop;
  atomic_lanes(atop, axi_size_t'(size), addr, operand_lane, swap_lane, bytes);
  txn.wstrb[0] = '0;
  for (int i = 0; i < (1 << size); i++) txn.wstrb[0][operand_lane-(operand_lane%(1<<size))+i] = 1'b1;
  return txn;
endfunction

task automatic submit(tl_txn txn);
  register_issue(txn);
  if (txn.kind == KindRead) ar_fifo[txn.inst][txn.port].push_back(txn);
  else aw_fifo[txn.inst][txn.port].push_back(txn);
endtask

function automatic int port_outstanding(int inst, int port);
  int count = 0;
  for (int id = 0; id < NumIds; id++) count += id_outstanding(inst, port, id);
  return count;
endfunction

// ---------------------------------------------------------------------
// Waiting and ending
// ---------------------------------------------------------------------

function automatic bit hung();
  return outstanding() != 0 && cycle - last_progress > hang_cycles;
endfunction

task automatic wait_cycles(int cycles);
  repeat (cycles) @(posedge clk);
endtask

task automatic wait_drain();
  while (outstanding() != 0 && !hung()) @(posedge clk);
  if (hung()) tb_error($sformatf("no response for %0d cycles with %0d requests outstanding",
                                 hang_cycles, outstanding()));
endtask

task automatic finish_test();
  wait_drain();
  check_drained();
  check_memory();
  tb_info($sformatf("%0d requests issued, %0d completed, %0d dropped by reset", issued_count,
                    completed_count, dropped_count));
  if (read_latency_count != 0)
    tb_info($sformatf("mean read latency %0d cycles from submission", read_latency_sum /
                      read_latency_count));
  for (int inst = 0; inst < NumInst; inst++)
    tb_info($sformatf("memory %0d: %0d reads, %0d writes, %0d atomics, %0d bytes written", inst,
                      mem_reads[inst], mem_writes[inst], mem_atomics[inst],
                      mem_bytes_written[inst]));
  for (int dir = 0; dir < NumInst; dir++)
    tb_info($sformatf("flits %0d->%0d: %0d sent, %0d new, %0d replayed, %0d control, %0d init, %0d corrupted, %0d dropped, %0d bad CRC seen",
                      dir, 1 - dir, u_flits.tx_flits[dir], u_flits.tx_new_flits[dir],
                      u_flits.tx_replayed_flits[dir], u_flits.tx_ctrl_flits[dir],
                      u_flits.tx_init_flits[dir], lane_corrupted[dir], lane_dropped[dir],
                      u_flits.rx_bad_crc[dir]));
  for (int dir = 0; dir < NumInst; dir++) begin
    if (u_flits.tx_not_held[dir] > 1)
      tb_error($sformatf("flits %0d->%0d: %0d beats in all not held while the PCS was not ready",
                         dir, 1 - dir, u_flits.tx_not_held[dir]));
    if (lane_corrupted[dir] != 0) cover_hit("lane_flit_corrupted");
    if (lane_dropped[dir] != 0) cover_hit("lane_flit_dropped");
    if (u_flits.tx_replayed_flits[dir] != 0) cover_hit("flit_replayed");
  end
  if (lane_retrains != 0) cover_hit("retrain");
  switch_check();
  foreach (cover_count[name]) $display("COVER %s %0d", name, cover_count[name]);
  if (issued_count == 0) tb_error("the test issued no request");
  if (error_count == 0) begin
    $display("TEST PASSED %s", test_name);
  end else begin
    $display("TEST FAILED %s with %0d errors", test_name, error_count);
    $error("TEST FAILED");
  end
  $finish;
endtask

initial begin : watchdog
  wait (max_cycles != 0);
  forever begin
    @(posedge clk);
    if (cycle > max_cycles) begin
      tb_error($sformatf("cycle limit %0d reached with %0d requests outstanding", max_cycles,
                         outstanding()));
      finish_test();
    end
    if (hung()) begin
      tb_error($sformatf("hung: no response for %0d cycles", hang_cycles));
      finish_test();
    end
  end
end

// ---------------------------------------------------------------------
// Reset and link events
// ---------------------------------------------------------------------

// Requests of an endpoint may fail from a link down until the endpoint
// starts a new handshake, which shows as an init flit with the seen bit clear.
localparam int unsigned HandshakeWaitCycles = 20000;
localparam int unsigned HandshakeMarginCycles = 64;

localparam int unsigned LinkPollCycles = 32;

// Both endpoints active, as LINK_STATUS.STATE shows
task automatic wait_link_up();
  longint unsigned limit = cycle + HandshakeWaitCycles;
  for (int inst = 0; inst < NumInst; inst++) begin
    logic [ApbDataWidth-1:0] status;
    link_state_e state = LinkDown;
    while (!(state inside {LinkActive, LinkRetrain}) && cycle < limit) begin
      if (rst_n[inst]) begin
        csr_read(inst, RegLinkStatus, status);
        state = link_state_e'(status[LinkStateWidth-1:0]);
      end
      if (!(state inside {LinkActive, LinkRetrain})) wait_cycles(LinkPollCycles);
    end
    if (!(state inside {LinkActive, LinkRetrain})) begin
      tb_error($sformatf("endpoint %0d: link not active after %0d cycles (state %0d)", inst,
                         HandshakeWaitCycles, state));
      return;
    end
  end
endtask

// The quiet time of +QUIET is written with the link disabled, so the next
// handshake already runs with it rather than with the reset value.
task automatic program_quiet_time(int inst);
  logic [ApbDataWidth-1:0] timers = (32'(quiet_time) << QuietTimeShift) | 32'(DefaultReplayTimeout);
  logic [ApbDataWidth-1:0] data;
  if (quiet_time == 0) return;
  csr_write(inst, RegLinkCtrl, link_ctrl(WidthX4) & ~(32'(1) << LinkEnableBit));
  csr_write(inst, RegLinkTimers, timers);
  csr_read(inst, RegLinkTimers, data);
  if (data != timers) tb_error($sformatf("apb %0d: LINK_TIMERS %h after writing %h", inst, data, timers));
  csr_write(inst, RegLinkCtrl, link_ctrl(WidthX4));
endtask

task automatic open_failure_window(int inst);
  int unsigned restarts = u_flits.tx_restarts[inst];
  longint unsigned limit = cycle + HandshakeWaitCycles;
  failure_window[inst] = 1;
  allow_link_failure(inst);
  while (u_flits.tx_restarts[inst] == restarts && cycle < limit) @(posedge clk);
  wait_cycles(HandshakeMarginCycles);
  failure_window[inst] = 0;
endtask

task automatic reset_endpoint(int inst, int cycles = ResetCycles);
  @(negedge clk);
  rst_n[inst] = 1'b0;
  drop_outstanding(inst);
  tb_info($sformatf("endpoint %0d reset", inst));
  fork
    open_failure_window(1 - inst);
  join_none
  repeat (cycles) @(negedge clk);
  rst_n[inst] = 1'b1;
  program_quiet_time(inst);
endtask

task automatic link_down(int cycles);
  lane_link_up = 0;
  cover_hit("link_down");
  tb_info("link down");
  fork
    open_failure_window(0);
    open_failure_window(1);
  join_none
  wait_cycles(cycles);
  lane_link_up = 1;
endtask

// ---------------------------------------------------------------------
// Random traffic
// ---------------------------------------------------------------------

function automatic int pick_id(int inst, int port, txn_kind_e kind);
  for (int attempt = 0; attempt < 32; attempt++) begin
    int id = $urandom_range(NumIds - 1);
    if (id_has_atomic(inst, port, id)) continue;
    if (kind == KindAtomic && id_outstanding(inst, port, id) != 0) continue;
    return id;
  end
  return -1;
endfunction

function automatic tl_txn random_txn(int inst, int port);
  int choice = $urandom_range(99);
  txn_kind_e kind = choice < read_percent ? KindRead : KindWrite;
  int id;
  int size;
  int len;
  axi_burst_e burst;
  addr_t addr;
  int qos = $urandom_range(7);
  tl_txn txn;

  if (allow_atomics && $urandom_range(9) == 0) kind = KindAtomic;
  id = pick_id(inst, port, kind);
  if (id < 0) return null;

  if (kind == KindAtomic) begin
    axi_atop_t atop;
    case ($urandom_range(3))
      0: atop = {AtopStore, 1'($urandom_range(1)), 3'($urandom_range(7))};
      1: atop = {AtopLoad, 1'($urandom_range(1)), 3'($urandom_range(7))};
      2: atop = AtopSwap;
      default: atop = AtopCompare;
    endcase
    size = atop == AtopCompare ? $urandom_range(5, 1) : $urandom_range(3);
    addr = region_base(port) + addr_t'($urandom_range(RegionBytes - 1));
    addr = addr - (addr % addr_t'(atomic_operand_bytes(atop, axi_size_t'(size))));
    txn = make_atomic(inst, port, id, addr, atop, size, qos);
  end else begin
    size = $urandom_range(3) == 0 ? $urandom_range(5) : 6;
    case ($urandom_range(9))
      0: begin
        burst = BurstWrap;
        len = (2 << $urandom_range(3)) - 1;
      end
      1: begin
        burst = BurstFixed;
        len = allow_local_errors && $urandom_range(3) == 0 ? 1 : 0;
      end
      default: begin
        burst = BurstIncr;
        len = $urandom_range(3) == 0 ? $urandom_range(15) : $urandom_range(3);
      end
    endcase
    addr = region_base(port) + addr_t'($urandom_range(RegionBytes - 4096));
    if (burst == BurstWrap) addr = (addr >> size) << size;
    if (burst == BurstIncr && crosses_4k(addr, axi_len_t'(len), axi_size_t'(size)) &&
        !(allow_local_errors && $urandom_range(3) == 0))
      addr = (addr >> 12) << 12;
    if (whole_blocks) begin
      burst = BurstIncr;
      size = 6;
      len = 3;
      addr = (addr >> BlockOffsetWidth) << BlockOffsetWidth;
    end
    txn = make_txn(inst, port, kind, id, addr, len, size, burst, qos);
  end
  txn.qos = axi_qos_t'(qos);
  if (!lines_free(txn)) return null;
  return txn;
endfunction

task automatic port_traffic(int inst, int port, int count);
  int issued = 0;
  while (issued < count && !hung()) begin
    tl_txn txn;
    if (port_outstanding(inst, port) >= port_outstanding_limit || !rst_n[inst]) begin
      @(posedge clk);
      continue;
    end
    txn = random_txn(inst, port);
    if (txn != null) begin
      submit(txn);
      issued++;
    end
    @(posedge clk);
  end
endtask

task automatic random_traffic(int count, bit both = 1);
  for (int inst = 0; inst < NumInst; inst++) begin
    for (int port = 0; port < NumPorts; port++) begin
      if (inst == 1 && !both) continue;
      fork
        automatic int i = inst;
        automatic int p = port;
        port_traffic(i, p, count);
      join_none
    end
  end
endtask

task automatic wait_traffic();
  wait fork;
endtask

// ---------------------------------------------------------------------
// Directed tests
// ---------------------------------------------------------------------

task automatic test_basic_rw();
  for (int inst = 0; inst < NumInst; inst++) begin
    for (int port = 0; port < NumPorts; port++) begin
      addr_t base = region_base(port);
      submit(make_txn(inst, port, KindWrite, port, base, 0, 6, BurstIncr));
      submit(make_txn(inst, port, KindWrite, port, base + 256, 3, 6, BurstIncr));
      wait_drain();
      submit(make_txn(inst, port, KindRead, port, base, 0, 6, BurstIncr));
      submit(make_txn(inst, port, KindRead, port, base + 256, 3, 6, BurstIncr));
      wait_drain();
    end
  end
endtask

task automatic test_random();
  allow_atomics = 1;
  sparse_strobes = 1;
  random_traffic(200);
  wait_traffic();
endtask

// Random traffic with local errors and memory error windows mixed in
task automatic test_random_errors();
  error_window_t window;
  allow_atomics = 1;
  allow_local_errors = 1;
  sparse_strobes = 1;
  for (int inst = 0; inst < NumInst; inst++) begin
    for (int port = 0; port < NumPorts; port++) begin
      for (int block = 0; block < 64; block++) begin
        window.inst = inst;
        window.base = region_base(port) + addr_t'(block) * addr_t'(RegionBytes / 64);
        window.last = window.base + BlockBytes - 1;
        window.resp = block % 2 ? RespDecerr : RespSlverr;
        error_windows.push_back(window);
      end
    end
  end
  random_traffic(200);
  wait_traffic();
endtask

task automatic test_bursts();
  int id = 0;
  sparse_strobes = 1;
  for (int size = 0; size <= 6; size++) begin
    int lens[] = '{0, 1, 2, 3, 7, 15, 63, 255};
    foreach (lens[i]) begin
      int port = (size + i) % NumPorts;
      addr_t addr = region_base(port) + addr_t'(16 * 1024) + addr_t'($urandom_range(4095));
      if (crosses_4k(addr, axi_len_t'(lens[i]), axi_size_t'(size))) addr = (addr >> 12) << 12;
      submit(make_txn(0, port, KindWrite, id % NumIds, addr, lens[i], size, BurstIncr));
      wait_drain();
      submit(make_txn(0, port, KindRead, id % NumIds, addr, lens[i], size, BurstIncr));
      id++;
    end
    foreach (lens[i]) begin
      if (lens[i] inside {1, 3, 7, 15}) begin
        int port = (size + i) % NumPorts;
        addr_t addr = region_base(port) + addr_t'(32 * 1024) + addr_t'($urandom_range(4095));
        addr = (addr >> size) << size;
        submit(make_txn(1, port, KindWrite, id % NumIds, addr, lens[i], size, BurstWrap));
        wait_drain();
        submit(make_txn(1, port, KindRead, id % NumIds, addr, lens[i], size, BurstWrap));
        id++;
      end
    end
    submit(make_txn(1, size % NumPorts, KindWrite, 3, region_base(size % NumPorts) + 48 * 1024 +
                    addr_t'($urandom_range(63)), 0, size, BurstFixed));
    wait_drain();
  end
  wait_drain();
endtask

task automatic test_local_errors();
  // One ID: good, FIXED with two beats, good, 4 KiB crossing, good
  for (int inst = 0; inst < NumInst; inst++) begin
    for (int port = 0; port < NumPorts; port++) begin
      addr_t base = region_base(port);
      submit(make_txn(inst, port, KindWrite, 5, base, 3, 6, BurstIncr));
      submit(make_txn(inst, port, KindWrite, 5, base + 4096, 1, 6, BurstFixed));
      submit(make_txn(inst, port, KindWrite, 5, base + 8192, 3, 6, BurstIncr));
      submit(make_txn(inst, port, KindWrite, 5, base + 3 * 4096 - 128, 3, 6, BurstIncr));
      submit(make_txn(inst, port, KindWrite, 5, base + 16384, 0, 6, BurstIncr));
      submit(make_txn(inst, port, KindRead, 6, base + 20480, 3, 6, BurstIncr));
      submit(make_txn(inst, port, KindRead, 6, base + 24576, 2, 6, BurstFixed));
      submit(make_txn(inst, port, KindRead, 6, base + 7 * 4096 - 64, 1, 6, BurstIncr));
      submit(make_txn(inst, port, KindRead, 6, base + 32768, 0, 6, BurstIncr));
      submit(make_atomic(inst, port, 7, base + 36864 + 2, AtopSwap, 2));
      // Reserved burst type, size over 64 bytes, bad WRAP length and address
      submit(make_txn(inst, port, KindWrite, 8, base + 40960, 1, 6, axi_burst_e'(3)));
      submit(make_txn(inst, port, KindRead, 8, base + 45056, 0, 7, BurstIncr));
      submit(make_txn(inst, port, KindRead, 8, base + 45056 + 512, 2, 6, BurstWrap));
      submit(make_txn(inst, port, KindWrite, 9, base + 49152 + 4, 3, 3, BurstWrap));
      // Malformed atomics: two beats, INCR to the upper half, undefined AWATOP
      begin
        tl_txn txn = make_atomic(inst, port, 10, base + 53248, {AtopLoad, 4'b0000}, 3);
        txn.len = 1;
        txn.wdata.push_back(random_line());
        txn.wstrb.push_back('0);
        submit(txn);
        txn = make_atomic(inst, port, 11, base + 53248 + 72, AtopCompare, 4);
        txn.burst = BurstIncr;
        submit(txn);
        submit(make_atomic(inst, port, 12, base + 53248 + 128, 6'b110100, 2));
      end
    end
    wait_drain();
  end
endtask

task automatic test_atomics();
  addr_t addr;
  int id = 0;
  for (int kind = 0; kind < 4; kind++) begin
    for (int op = 0; op < 8; op++) begin
      for (int endian = 0; endian < 2; endian++) begin
        for (int size = 0; size <= 5; size++) begin
          axi_atop_t atop;
          int port = id % NumPorts;
          case (kind)
            0: atop = {AtopStore, 1'(endian), 3'(op)};
            1: atop = {AtopLoad, 1'(endian), 3'(op)};
            2: atop = AtopSwap;
            default: atop = AtopCompare;
          endcase
          if (kind >= 2 && (op != 0 || endian != 0)) continue;
          if (atop == AtopCompare ? size == 0 : size > 3) continue;
          addr = region_base(port) + addr_t'(64 * id) +
              addr_t'(atomic_operand_bytes(atop, axi_size_t'(size)) * $urandom_range(1));
          // Seed the operand so that compares match about half the time
          submit(make_txn(id % NumInst, port, KindWrite, 1, (addr >> 6) << 6, 0, 6, BurstIncr));
          wait_drain();
          submit(make_atomic(id % NumInst, port, 2, addr, atop, size));
          id++;
        end
      end
    end
    wait_drain();
  end
  // Compares that match: swap in the value that memory holds
  for (int size = 1; size <= 5; size++) begin
    tl_txn txn;
    int operand_lane;
    int swap_lane;
    int bytes;
    addr = region_base(0) + addr_t'(128 * 1024) + addr_t'(64 * size);
    txn = make_atomic(0, 0, 3, addr, AtopCompare, size);
    atomic_lanes(AtopCompare, axi_size_t'(size), addr, operand_lane, swap_lane, bytes);
    for (int i = 0; i < bytes; i++) txn.wdata[0][8*(operand_lane+i)+:8] = expect_byte(1, addr + addr_t'(i));
    submit(txn);
    wait_drain();
    submit(make_txn(0, 0, KindRead, 3, (addr >> 6) << 6, 0, 6, BurstIncr));
    wait_drain();
  end
endtask

task automatic test_memory_errors();
  error_window_t window;
  for (int inst = 0; inst < NumInst; inst++) begin
    window.inst = inst;
    window.base = region_base(0) + 256;
    window.last = window.base + 255;
    window.resp = RespSlverr;
    error_windows.push_back(window);
    window.base = region_base(1) + 1024;
    window.last = window.base + 511;
    window.resp = RespDecerr;
    error_windows.push_back(window);
  end
  for (int inst = 0; inst < NumInst; inst++) begin
    // Whole burst in the window, and bursts with one bad piece
    submit(make_txn(inst, 0, KindWrite, 1, region_base(0) + 256, 3, 6, BurstIncr));
    submit(make_txn(inst, 0, KindWrite, 1, region_base(0), 15, 6, BurstIncr));
    submit(make_txn(inst, 1, KindWrite, 3, region_base(1) + 1024 + 64, 0, 6, BurstIncr));
    wait_drain();
    submit(make_txn(inst, 0, KindRead, 2, region_base(0), 15, 6, BurstIncr));
    submit(make_txn(inst, 1, KindRead, 2, region_base(1) + 768, 15, 6, BurstIncr));
    submit(make_atomic(inst, 2, 4, region_base(0) + 256 + 8, AtopSwap, 3));
    submit(make_txn(inst, 3, KindRead, 5, region_base(0) + 200, 3, 4, BurstIncr));
    wait_drain();
  end
endtask

// AtomicCompare against a write to the same bytes from another port. The
// compare value equals the write data, so the two orders give different
// results: atomic first returns the old value and memory keeps the write,
// write first returns the write data and memory holds the swap value.
task automatic test_atomic_race();
  for (int round = 0; round < 16; round++) begin
    int inst = round % NumInst;
    int peer = 1 - inst;
    addr_t addr = region_base(2) + addr_t'(256 * round) + 8;
    tl_txn atomic;
    tl_txn write;
    logic [63:0] old_value;
    logic [63:0] write_value;
    logic [63:0] swap_value;
    logic [63:0] returned;
    logic [63:0] final_value;
    int lane = int'(addr % LaneBytes);
    int operand_lane;
    int swap_lane;
    int bytes;

    for (int i = 0; i < 8; i++) old_value[8*i+:8] = expect_byte(peer, addr + addr_t'(i));
    write = make_txn(inst, 1, KindWrite, 1, addr, 0, 3, BurstIncr);
    write_value = write.wdata[0][8*lane+:64];
    atomic = make_atomic(inst, 0, 1, addr, AtopCompare, 4);
    atomic_lanes(AtopCompare, 3'd4, addr, operand_lane, swap_lane, bytes);
    atomic.wdata[0][8*operand_lane+:64] = write_value;
    swap_value = atomic.wdata[0][8*swap_lane+:64];

    // Outcome is checked here, so the reference model must not predict it
    for (int i = 0; i < 8; i++) mem_unknown[mem_key(peer, addr + addr_t'(i))] = 1;
    register_issue(write);
    register_issue(atomic);
    for (int i = 0; i < 8; i++) mem_unknown[mem_key(peer, addr + addr_t'(i))] = 1;
    atomic.exp_mask[0] = '0;
    if (round % 2 == 0) begin
      aw_fifo[inst][0].push_back(atomic);
      aw_fifo[inst][1].push_back(write);
    end else begin
      aw_fifo[inst][1].push_back(write);
      wait_cycles($urandom_range(40));
      aw_fifo[inst][0].push_back(atomic);
    end
    wait_drain();
    returned = atomic.rdata_seen[0][8*operand_lane+:64];
    for (int i = 0; i < 8; i++) final_value[8*i+:8] = actual_byte(peer, addr + addr_t'(i));
    if (returned == old_value && final_value == write_value)
      tb_info($sformatf("race %0d: atomic first", round));
    else if (returned == write_value && final_value == swap_value)
      tb_info($sformatf("race %0d: write first", round));
    else
      tb_error($sformatf("race %0d: returned %h and memory %h, old %h write %h swap %h", round,
                         returned, final_value, old_value, write_value, swap_value));
    for (int i = 0; i < 8; i++) begin
      mem_expect[mem_key(peer, addr + addr_t'(i))] = final_value[8*i+:8];
      mem_unknown.delete(mem_key(peer, addr + addr_t'(i)));
    end
  end
endtask

task automatic test_link_errors();
  for (int dir = 0; dir < NumInst; dir++) begin
    lane_error_flits[dir] = 25;
    lane_drop_flits[dir] = 40;
  end
  allow_atomics = 1;
  random_traffic(150);
  wait_traffic();
  wait_drain();
  for (int dir = 0; dir < NumInst; dir++)
    if (lane_corrupted[dir] == 0 || lane_dropped[dir] == 0)
      tb_error($sformatf("lanes %0d: no flit was corrupted or dropped", dir));
endtask

task automatic test_seq_wrap();
  for (int dir = 0; dir < NumInst; dir++) lane_error_flits[dir] = 200;
  read_percent = 30;
  whole_blocks = 1;
  random_traffic(1000);
  wait_traffic();
  wait_drain();
  for (int dir = 0; dir < NumInst; dir++)
    if (u_flits.tx_new_flits[dir] < 3000)
      tb_error($sformatf("lanes %0d: only %0d new data flits, the sequence number did not wrap often",
                         dir, u_flits.tx_new_flits[dir]));
endtask

// A receiver that gets no good flit for its receive timeout takes the link
// down, so requests may fail with SLVERR from the start of the burst until the
// link is active again.
task automatic test_burst_corruption();
  random_traffic(120);
  wait_link_up();
  wait_cycles(1000);
  lane_burst_until[0] = cycle + 20000;
  tb_info("every flit from endpoint 0 corrupted for 20000 cycles");
  for (int inst = 0; inst < NumInst; inst++) begin
    failure_window[inst] = 1;
    allow_link_failure(inst);
  end
  wait_cycles(20000);
  wait_link_up();
  wait_cycles(HandshakeMarginCycles);
  for (int inst = 0; inst < NumInst; inst++) failure_window[inst] = 0;
  wait_traffic();
  wait_drain();
  if (lane_retrains == 0) tb_error("no retrain was requested during the corruption burst");
endtask

task automatic test_link_bringup();
  // Init flits are corrupted and dropped until the link has come up once
  for (int dir = 0; dir < NumInst; dir++) begin
    lane_error_flits[dir] = 3;
    lane_drop_flits[dir] = 4;
  end
  for (int port = 0; port < NumPorts; port++) begin
    submit(make_txn(0, port, KindWrite, 0, region_base(port), 3, 6, BurstIncr));
    submit(make_txn(1, port, KindRead, 0, region_base(port), 3, 6, BurstIncr));
  end
  wait_cycles(20000);
  for (int dir = 0; dir < NumInst; dir++) begin
    lane_error_flits[dir] = 0;
    lane_drop_flits[dir] = 0;
  end
  wait_drain();
  random_traffic(40);
  wait_traffic();
endtask

task automatic test_link_down();
  allow_atomics = 1;
  random_traffic(200);
  wait_link_up();
  wait_cycles(3000);
  link_down(500);
  wait_link_up();
  wait_cycles(4500);
  link_down(50);
  wait_traffic();
endtask

// +RESET_AFTER sets the cycles from activation to the reset. A short one
// catches the peer with many credits used in its old session.
task automatic test_reset(int inst);
  int unsigned reset_after;
  if (!$value$plusargs("RESET_AFTER=%d", reset_after)) reset_after = 4000;
  random_traffic(150);
  wait_link_up();
  wait_cycles(reset_after);
  // Requests queued while the endpoint is in reset are presented in the
  // first cycle after the reset ends.
  fork
    reset_endpoint(inst);
    begin
      wait (!rst_n[inst]);
      @(negedge clk);
      for (int port = 0; port < NumPorts; port++) begin
        submit(make_txn(inst, port, KindWrite, 15, region_base(port) + RegionBytes - 512, 0, 6,
                        BurstIncr));
        submit(make_txn(inst, port, KindRead, 15, region_base(port) + RegionBytes - 1024, 0, 6,
                        BurstIncr));
      end
      wait (rst_n[inst]);
      @(posedge clk);
      if (s_awvalid[inst] != '1 || s_arvalid[inst] != '1)
        tb_error($sformatf("requests were not presented in the first cycle after reset (AWVALID %b ARVALID %b)",
                           s_awvalid[inst], s_arvalid[inst]));
      cover_hit("access_first_cycle_after_reset");
    end
  join
  wait_traffic();
endtask

task automatic test_rready_low();
  rready_percent[0][0] = 0;
  rready_percent[1][2] = 0;
  for (int id = 0; id < 8; id++) begin
    submit(make_txn(0, 0, KindRead, id, region_base(0) + addr_t'(1024 * id), 15, 6, BurstIncr));
    submit(make_txn(1, 2, KindRead, id, region_base(2) + addr_t'(1024 * id), 15, 6, BurstIncr));
  end
  fork
    port_traffic(0, 1, 100);
    port_traffic(0, 2, 100);
    port_traffic(0, 3, 100);
    port_traffic(1, 0, 100);
    port_traffic(1, 1, 100);
    port_traffic(1, 3, 100);
  join
  while (outstanding() > 16 && !hung()) @(posedge clk);
  if (outstanding() == 16) cover_hit("rready_low_others_done");
  if (port_outstanding(0, 0) != 8 || port_outstanding(1, 2) != 8)
    tb_error("a port with RREADY low completed its reads");
  if (outstanding() != 16) tb_error("traffic on other ports did not finish while RREADY was low");
  rready_percent[0][0] = 100;
  rready_percent[1][2] = 100;
endtask

// Port 0 copies a buffer: it accepts read data only while few of its own
// writes are outstanding, and writes each block it has read to another place.
task automatic test_copy_engine();
  int blocks = 96;
  addr_t source = region_base(0);
  addr_t target = region_base(0) + 128 * 1024;
  tl_txn reads[$];
  bit copying = 1;
  rready_percent[0][0] = 0;
  fork
    for (int block = 0; block < blocks; block++) begin
      tl_txn txn = make_txn(0, 0, KindRead, block % 4, source + addr_t'(256 * block), 3, 6, BurstIncr);
      while (port_outstanding(0, 0) >= 48) @(posedge clk);
      submit(txn);
      reads.push_back(txn);
      @(posedge clk);
    end
    while (copying && !hung()) begin
      int writes = 0;
      for (int id = 0; id < NumIds; id++) writes += write_queue[0][0][id].size();
      rready_percent[0][0] = writes < 4 ? 100 : 0;
      @(posedge clk);
    end
    begin
      for (int block = 0; block < blocks; block++) begin
        tl_txn txn;
        while ((reads.size() <= block || reads[block].done_cycle == 0) && !hung()) @(posedge clk);
        if (hung()) break;
        txn = make_txn(0, 0, KindWrite, 8 + block % 4, target + addr_t'(256 * block), 3, 6, BurstIncr);
        for (int beat = 0; beat < 4; beat++) txn.wdata[beat] = reads[block].rdata_seen[beat];
        submit(txn);
      end
      wait_drain();
      copying = 0;
    end
  join
  rready_percent[0][0] = 100;
endtask

// Backlogged 256-byte writes in every class at x4
task automatic test_write_fraction();
  longint unsigned flits;
  longint unsigned data_slots;
  real fraction;
  read_percent = 0;
  for (int inst = 0; inst < NumInst; inst++)
    for (int port = 0; port < NumPorts; port++) begin
      wvalid_percent[inst][port] = 100;
      bready_percent[inst][port] = 100;
    end
  fork
    for (int port = 0; port < NumPorts; port++) begin
      fork
        automatic int p = port;
        for (int n = 0; n < 1500; n++) begin
          while (port_outstanding(0, p) >= 48) @(posedge clk);
          submit(make_txn(0, p, KindWrite, n % NumIds, region_base(p) + addr_t'(256 * (n % 512)), 3,
                          6, BurstIncr, (2 * p + n) % NumClasses));
        end
      join_none
    end
  join_none
  wait_link_up();
  while (u_flits.tx_write_data_slots[0] == 0 && !hung()) @(posedge clk);
  wait_cycles(4000);
  flits = u_flits.tx_flits[0];
  data_slots = u_flits.tx_write_data_slots[0];
  wait_cycles(10000);
  flits = u_flits.tx_flits[0] - flits;
  data_slots = u_flits.tx_write_data_slots[0] - data_slots;
  fraction = flits == 0 ? 0.0 : real'(data_slots * SlotBytes) / real'(flits * FlitBytes);
  $display("MEASURE write_data_fraction %.3f target 0.750 flits %0d", fraction, flits);
  if (fraction < 0.75) tb_error($sformatf("write data fraction %.3f below 0.75", fraction));
  wait fork;
endtask

localparam logic [ApbAddrWidth-1:0] RegPortHdrCap = 12'h160;
localparam logic [ApbAddrWidth-1:0] RegPortLimit = 12'h170;
localparam logic [ApbAddrWidth-1:0] RegPortWait = 12'h180;
localparam logic [ApbAddrWidth-1:0] RegDeferStatus = 12'h184;
localparam logic [ApbAddrWidth-1:0] RegDeferrals = 12'h490;

task automatic csr_write_expect(int inst, logic [ApbAddrWidth-1:0] addr, logic [ApbDataWidth-1:0] written,
                                logic [ApbDataWidth-1:0] expected);
  logic [ApbDataWidth-1:0] data;
  csr_write(inst, addr, written);
  csr_read(inst, addr, data);
  if (data !== expected)
    tb_error($sformatf("apb %0d: register %h reads %h after a write of %h, expected %h", inst, addr, data,
                       written, expected));
endtask

// Floors and ceilings of the port caps and PORT_WAIT seen through the top, left at reset values
task automatic check_port_limits(int inst);
  for (int port = 0; port < NumPorts; port++) begin
    csr_write_expect(inst, RegPortHdrCap + 12'(4 * port), 32'h0, 32'h0010_0010);
    csr_write_expect(inst, RegPortHdrCap + 12'(4 * port), 32'hFFFF_FFFF, 32'h0200_0200);
    csr_write_expect(inst, RegPortHdrCap + 12'(4 * port), 32'h0040_0040, 32'h0040_0040);
    csr_write_expect(inst, RegPortLimit + 12'(4 * port), 32'h0, 32'h0001_0010);
    csr_write_expect(inst, RegPortLimit + 12'(4 * port), 32'hFFFF_FFFF, 32'h0080_0080);
    csr_write_expect(inst, RegPortLimit + 12'(4 * port), 32'h0020_0020, 32'h0020_0020);
  end
  csr_write_expect(inst, RegPortWait, 32'h0, 32'h0000_0010);
  csr_write_expect(inst, RegPortWait, 32'h0000_0400, 32'h0000_0400);
endtask

// Register port at the top: reset values, strobes and refused accesses,
// then traffic with a changed quantum
task automatic test_csr_access();
  logic [ApbDataWidth-1:0] data;
  for (int inst = 0; inst < NumInst; inst++) begin
    check_port_limits(inst);
    csr_read(inst, RegWdThreshold, data);
    if (data != 32'h0000_1000) tb_error($sformatf("apb %0d: watchdog threshold %h after reset", inst, data));
    csr_read(inst, RegQuantum0, data);
    if (data != 32'h0404_0404) tb_error($sformatf("apb %0d: QUANTUM0 %h after reset", inst, data));
    if (inst == 0) g_inst[0].u_apb.write(RegQuantum0, 32'h1122_3344, 4'b0101);
    else g_inst[1].u_apb.write(RegQuantum0, 32'h1122_3344, 4'b0101);
    csr_read(inst, RegQuantum0, data);
    if (data != 32'h0422_0444) tb_error($sformatf("apb %0d: QUANTUM0 %h after a strobed write", inst, data));
    if (inst == 0) begin
      g_inst[0].u_apb.expect_error(0, RegUnmapped);
      g_inst[0].u_apb.expect_error(1, RegUnmapped);
      g_inst[0].u_apb.expect_error(1, RegLinkStatus);
      g_inst[0].u_apb.expect_error(1, RegDeferStatus);
      g_inst[0].u_apb.expect_error(1, RegDeferrals + 12'h01c);
    end else begin
      g_inst[1].u_apb.expect_error(0, RegUnmapped);
      g_inst[1].u_apb.expect_error(1, RegUnmapped);
      g_inst[1].u_apb.expect_error(1, RegLinkStatus);
      g_inst[1].u_apb.expect_error(1, RegDeferStatus);
      g_inst[1].u_apb.expect_error(1, RegDeferrals + 12'h01c);
    end
  end
  random_traffic(60);
  wait_traffic();
endtask

// Aperture of endpoint 0 limited to the low 2 MiB
task automatic test_aperture();
  addr_t mask = ~addr_t'(2 * 1024 * 1024 - 1);
  csr_write(0, RegApertureBaseLo, 32'h0);
  csr_write(0, RegApertureBaseHi, 32'h0);
  csr_write(0, RegApertureMaskLo, mask[31:0]);
  csr_write(0, RegApertureMaskHi, 32'(mask[AxiAddrWidth-1:32]));
  aperture_base[0] = '0;
  aperture_mask[0] = mask;
  for (int port = 0; port < NumPorts; port++) begin
    addr_t outside = addr_t'(4 * 1024 * 1024) + region_base(port);
    submit(make_txn(0, port, KindWrite, 2, region_base(port), 1, 6, BurstIncr));
    submit(make_txn(0, port, KindWrite, 2, outside, 3, 6, BurstIncr));
    submit(make_txn(0, port, KindWrite, 2, region_base(port) + 512, 0, 6, BurstIncr));
  end

  // A read is not ordered against a write of another ID, so the reads of the
  // written lines wait for every B
  wait_drain();
  for (int port = 0; port < NumPorts; port++) begin
    addr_t outside = addr_t'(4 * 1024 * 1024) + region_base(port);
    submit(make_txn(0, port, KindRead, 3, outside + 1024, 7, 5, BurstIncr));
    submit(make_txn(0, port, KindRead, 3, region_base(port), 1, 6, BurstIncr));
    submit(make_txn(1, port, KindRead, 3, outside, 3, 6, BurstIncr));
  end
  wait_drain();
endtask

function automatic logic [ApbDataWidth-1:0] link_ctrl(link_width_e req_width);
  return (32'(1) << LinkEnableBit) | (32'(WidthX4) << LinkMaxWidthShift) |
      (32'(req_width) << LinkReqWidthShift) | (32'(DefaultRetrainCount) << LinkRetrainShift);
endfunction

// Narrow the link from x4 to x2 while every port is busy
task automatic test_width_change();
  longint unsigned beats;
  real rate;
  allow_atomics = 1;
  port_outstanding_limit = 32;
  random_traffic(250);
  wait_link_up();
  wait_cycles(7000);
  fork
    csr_write(0, RegLinkCtrl, link_ctrl(WidthX2));
    csr_write(1, RegLinkCtrl, link_ctrl(WidthX2));
  join
  wait_cycles(2000);
  if (pcs_width[0] == WidthX2) cover_hit("width_x2");
  if (pcs_width[0] != WidthX2 || pcs_width[1] != WidthX2)
    tb_error($sformatf("width is %0d and %0d after asking for x2", pcs_width[0], pcs_width[1]));
  beats = lane_beats[0] + lane_beats[1];
  wait_cycles(4000);
  rate = real'(lane_beats[0] + lane_beats[1] - beats) / (2.0 * 4000.0);
  $display("MEASURE x2_beats_per_cycle %.3f limit %.3f", rate, 125.0 / 288.0);
  if (rate > 125.0 / 288.0 + 0.01) tb_error("the lanes carried more than x2 allows");
  wait_traffic();
endtask

// Write traffic per class on endpoint 0. Each class has its own ID and is
// kept backlogged, with a cap on its outstanding writes so that the request
// queue never runs out of blocks and one class cannot block a port.
function automatic int class_port(int cls);
  return cls % NumPorts;
endfunction

task automatic class_writer(int cls, int limit);
  int n = 0;
  while (writers_running && !hung()) begin
    int count = id_outstanding(0, class_port(cls), cls + 8);
    if (count < limit) begin
      addr_t addr = region_base(class_port(cls)) + addr_t'(cls / NumPorts) * (RegionBytes / 2) +
          addr_t'(256 * (n % 256));
      tl_txn txn = make_txn(0, class_port(cls), KindWrite, cls + 8, addr, 3, 6, BurstIncr, cls);
      if (lines_free(txn)) submit(txn);
      n++;
    end
    @(posedge clk);
  end
endtask

task automatic test_drr_shares();
  int weights[NumClasses] = '{8, 4, 2, 1, 1, 1, 1, 1};
  int total_weight = 19;
  int window = 100000;
  longint unsigned start_bytes[NumClasses];
  longint unsigned bytes[NumClasses];
  longint unsigned sum = 0;

  for (int port = 0; port < NumPorts; port++) begin
    wvalid_percent[0][port] = 100;
    bready_percent[0][port] = 100;
  end
  mem_stall_percent[1] = 0;
  for (int cls = 0; cls < NumClasses; cls++) begin
    fork
      automatic int c = cls;
      class_writer(c, 10 + (80 * weights[c]) / total_weight);
    join_none
  end

  // The weights are written while every class is backlogged
  wait_link_up();
  // Port 0 carries classes 0 and 4, more than a quarter of the writes
  raise_port_caps();
  wait_cycles(9000);
  // Quanta of 4 x weight in 64-byte units
  csr_write(0, RegQuantum0, {8'(4 * weights[3]), 8'(4 * weights[2]), 8'(4 * weights[1]),
                             8'(4 * weights[0])});
  csr_write(0, RegQuantum1, {8'(4 * weights[7]), 8'(4 * weights[6]), 8'(4 * weights[5]),
                             8'(4 * weights[4])});
  cover_hit("quantum_written_while_backlogged");
  wait_cycles(20000);
  for (int cls = 0; cls < NumClasses; cls++) start_bytes[cls] = completed_bytes[0][cls];
  wait_cycles(window);
  for (int cls = 0; cls < NumClasses; cls++) begin
    bytes[cls] = completed_bytes[0][cls] - start_bytes[cls];
    sum += bytes[cls];
  end
  writers_running = 0;
  for (int cls = 0; cls < NumClasses; cls++) begin
    real share = sum == 0 ? 0.0 : real'(bytes[cls]) / real'(sum);
    real expected = real'(weights[cls]) / real'(total_weight);
    real deviation = 100.0 * (share / expected - 1.0);
    $display("MEASURE drr_share class %0d share %.4f expected %.4f deviation %.2f%% bytes %0d",
             cls, share, expected, deviation, bytes[cls]);
    if (deviation > 3.0 || deviation < -3.0)
      tb_error($sformatf("class %0d share %.4f is not within 3%% of %.4f", cls, share, expected));
  end
  wait fork;
endtask

// Strict priority with class 0 saturating the link: classes 4 and 7 are
// served only when their watchdogs expire. A wait is taken between two
// requests of a class on the wire, and the class always has requests
// accepted and not yet sent because its writer keeps a few outstanding.
task automatic test_watchdog_bound();
  int threshold = 2000;
  int bound = threshold + 64;
  int watched[2] = '{4, 7};
  longint unsigned previous_sent[2];
  longint unsigned previous_cycle[2];
  longint unsigned longest = 0;
  int waits = 0;

  // Class 0 fills the link from port 0 alone, which needs the raised caps
  raise_port_caps();
  csr_write(0, RegWdThreshold, 32'(threshold));
  csr_write(0, RegSchedMode, 32'(SchedStrict));
  for (int port = 0; port < NumPorts; port++) begin
    wvalid_percent[0][port] = 100;
    bready_percent[0][port] = 100;
  end
  fork
    class_writer(0, 96);
    class_writer(4, 8);
    class_writer(7, 8);
  join_none
  wait_link_up();
  wait_cycles(9000);
  foreach (watched[i]) begin
    previous_sent[i] = u_flits.class_messages[0][watched[i]];
    previous_cycle[i] = cycle;
  end
  repeat (60000) begin
    @(posedge clk);
    foreach (watched[i]) begin
      if (u_flits.class_messages[0][watched[i]] != previous_sent[i]) begin
        longint unsigned gap = u_flits.class_last_cycle[0][watched[i]] - previous_cycle[i];
        if (gap > longest) longest = gap;
        waits++;
        previous_sent[i] = u_flits.class_messages[0][watched[i]];
        previous_cycle[i] = u_flits.class_last_cycle[0][watched[i]];
      end
    end
  end
  writers_running = 0;
  $display("MEASURE watchdog_max_wait %0d bound %0d threshold %0d waits %0d", longest, bound,
           threshold, waits);
  if (waits == 0) tb_error("classes 4 and 7 were never served");
  if (longest > bound) tb_error($sformatf("a class waited %0d cycles, bound %0d", longest, bound));
  if (longest < threshold) tb_error("the watchdog never had to act, class 0 did not saturate the link");
  wait fork;
endtask

// Each test runs in a process of its own. Verilator inlines the tasks that a
// process calls, and one process that called every test would be too large
// to compile.
bit test_started;
bit test_done;
int unsigned test_matches;

`define TL_TEST(NAME, CALL) \
  initial begin \
    wait (test_started); \
    if (test_name == NAME) begin \
      test_matches++; \
      CALL; \
      test_done = 1; \
    end \
  end

`TL_TEST("basic_rw", test_basic_rw())
`TL_TEST("random", test_random())
`TL_TEST("random_errors", test_random_errors())
`TL_TEST("bursts", test_bursts())
`TL_TEST("local_errors", test_local_errors())
`TL_TEST("atomics", test_atomics())
`TL_TEST("atomic_race", test_atomic_race())
`TL_TEST("memory_errors", test_memory_errors())
`TL_TEST("link_errors", test_link_errors())
`TL_TEST("seq_wrap", test_seq_wrap())
`TL_TEST("burst_corruption", test_burst_corruption())
`TL_TEST("link_bringup", test_link_bringup())
`TL_TEST("link_down", test_link_down())
`TL_TEST("reset_0", test_reset(0))
`TL_TEST("reset_1", test_reset(1))
`TL_TEST("rready_low", test_rready_low())
`TL_TEST("copy_engine", test_copy_engine())
`TL_TEST("write_fraction", test_write_fraction())
`TL_TEST("aperture", test_aperture())
`TL_TEST("csr_access", test_csr_access())
`TL_TEST("width_change", test_width_change())
`TL_TEST("drr_shares", test_drr_shares())
`TL_TEST("watchdog_bound", test_watchdog_bound())
`include "tl_tb_tests_inflight.svh"

`undef TL_TEST

initial begin
  wait (test_started);
  #1;
  if (test_matches == 0) begin
    tb_error($sformatf("unknown test %s", test_name));
    test_done = 1;
  end
end

// ---------------------------------------------------------------------
// Test selection
// ---------------------------------------------------------------------

initial begin : main
  // Reset is asserted after time 0 so that every flop sees its edge.
  rst_n = '1;
  reset_knobs();
  reset_model();
  #1;
  rst_n = '0;
  cycle = 0;
  error_count = 0;
  if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic_rw";
  if (!$value$plusargs("SEED=%d", seed)) seed = 1;
  if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 400000;
  if (!$value$plusargs("HANG_CYCLES=%d", hang_cycles)) hang_cycles = 30000;
  if (!$value$plusargs("QUIET=%d", quiet_time)) quiet_time = 0;
  if (quiet_time >= (1 << QuietTimeWidth)) tb_error($sformatf("+QUIET=%0d does not fit QUIET_TIME", quiet_time));
  if ($value$plusargs("LANE_DELAY=%d", lane_delay_cycles))
    for (int inst = 0; inst < NumInst; inst++) lane_delay[inst] = lane_delay_cycles;
  void'($urandom(seed));
  port_outstanding_limit = 24;
  read_percent = 50;
  allow_atomics = 0;
  allow_local_errors = 0;
  sparse_strobes = 0;
  whole_blocks = 0;
  tb_info($sformatf("test %s seed %0d", test_name, seed));
  if (quiet_time != 0) tb_info($sformatf("quiet time %0d cycles", quiet_time));
  tb_info($sformatf("lane delay %0d and %0d cycles", lane_delay[0], lane_delay[1]));

  repeat (ResetCycles) @(negedge clk);
  rst_n = '1;
  last_progress = cycle;
  for (int inst = 0; inst < NumInst; inst++) program_quiet_time(inst);

  test_started = 1;
  wait (test_done);
  finish_test();
end
