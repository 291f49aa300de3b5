// Port isolation in every scheduler mode, deferral and single-port figures

localparam logic [ApbAddrWidth-1:0] IsolationPortHdrCap = 12'h160;
localparam logic [ApbAddrWidth-1:0] IsolationPortLimit = 12'h170;
localparam logic [ApbAddrWidth-1:0] IsolationPortWait = 12'h180;
localparam logic [ApbAddrWidth-1:0] IsolationDeferStatus = 12'h184;
localparam logic [ApbAddrWidth-1:0] IsolationDeferrals = 12'h490;

// Raised caps: the whole response buffer, every header of the queue for
// each direction, every block and every write tag
localparam logic [ApbDataWidth-1:0] RaisedPortCap = 32'd256;
localparam logic [ApbDataWidth-1:0] RaisedHdrCap = (32'd512 << 16) | 32'd512;
localparam logic [ApbDataWidth-1:0] RaisedLimit = (32'd128 << 16) | 32'd128;

localparam int unsigned ResetPortWait = 1024;
localparam int unsigned ResetPortCapLines = 64;

// Each port region holds 32 KiB per class, so the peer's master port tells
// port and class apart by address
localparam int unsigned ModesClassShift = 15;
localparam int unsigned ModesBlocksPerClass = 128;
localparam int unsigned ModesStallPort = 0;
localparam int unsigned ModesSettleCycles = 4000;
localparam int unsigned ModesStallSettleCycles = 6000;
localparam int unsigned ModesWindow = 15000;
localparam int unsigned ModesHealthyReads = 20;
localparam int unsigned ModesHealthyWrites = 24;
localparam real ModesServiceFloor = 0.90;

// A stalled port holds 16 streamed and 16 shared reads of 256 bytes at the
// reset caps, or 32 writes by their tags. More outstanding than that means
// requests wait behind the stall.
localparam int unsigned ModesStallHomes = 32;

// ---------------------------------------------------------------------
// Caps
// ---------------------------------------------------------------------

// Every port of the endpoint may use every resource, as a system with a
// single busy port would program it
task automatic raise_port_caps(int inst = 0);
  for (int port = 0; port < NumPorts; port++) begin
    csr_write(inst, RegPortCap + 12'(4 * port), RaisedPortCap);
    csr_write(inst, IsolationPortHdrCap + 12'(4 * port), RaisedHdrCap);
    csr_write(inst, IsolationPortLimit + 12'(4 * port), RaisedLimit);
  end
endtask

task automatic modes_set_mode(sched_mode_e mode);
  logic [ApbDataWidth-1:0] status;
  longint unsigned limit = cycle + SchedApplyCycles;
  csr_write(0, RegSchedMode, 32'(mode));
  do begin
    csr_read(0, RegSchedStatus, status);
  end while (status[0] && cycle < limit);
  if (status[0]) tb_error($sformatf("SCHED_STATUS.PENDING still set %0d cycles after SCHED_MODE was written",
                                    SchedApplyCycles));
endtask

// ---------------------------------------------------------------------
// Traffic
// ---------------------------------------------------------------------

// Reads use the even blocks of a class and writes the odd ones
function automatic addr_t modes_addr(int port, int cls, txn_kind_e kind, int n);
  int block = (2 * n + (kind == KindRead ? 0 : 1)) % ModesBlocksPerClass;
  return region_base(port) + (addr_t'(cls) << ModesClassShift) + addr_t'(BlockBytes) * addr_t'(block);
endfunction

function automatic int modes_port_of(addr_t addr);
  longint unsigned region = longint'(addr) >> PortRegionShift;
  if (region < 1 || region > NumPorts) return -1;
  return int'(region) - 1;
endfunction

function automatic int modes_class_of(addr_t addr);
  return int'((longint'(addr) >> ModesClassShift) % NumClasses);
endfunction

// Reads on ID cls and writes on ID 8 + cls, so the class of a request is
// always that of its own QoS
function automatic tl_txn modes_request(int port, int cls, txn_kind_e kind, int n);
  int id = kind == KindRead ? cls : NumClasses + cls;
  return make_txn(0, port, kind, id, modes_addr(port, cls, kind, n), 3, 6, BurstIncr, cls);
endfunction

function automatic int port_kind_outstanding(int port, txn_kind_e kind);
  int count = 0;
  for (int id = 0; id < NumIds; id++)
    count += kind == KindRead ? read_queue[0][port][id].size() : write_queue[0][port][id].size();
  return count;
endfunction

bit modes_healthy_on;

// 256-byte reads and writes of every class in turn, each kind kept at its
// own outstanding limit
task automatic modes_healthy_source(int port);
  int reads = 0;
  int writes = 0;
  while (modes_healthy_on && !hung()) begin
    if (port_kind_outstanding(port, KindRead) < ModesHealthyReads) begin
      tl_txn txn = modes_request(port, reads % NumClasses, KindRead, reads / NumClasses);
      if (lines_free(txn)) begin
        submit(txn);
        reads++;
      end
    end
    if (port_kind_outstanding(port, KindWrite) < ModesHealthyWrites) begin
      tl_txn txn = modes_request(port, writes % NumClasses, KindWrite, writes / NumClasses);
      if (lines_free(txn)) begin
        submit(txn);
        writes++;
      end
    end
    @(posedge clk);
  end
endtask

task automatic modes_healthy_start();
  modes_healthy_on = 1;
  for (int port = 0; port < NumPorts; port++) begin
    if (port == ModesStallPort) continue;
    wvalid_percent[0][port] = 100;
    bready_percent[0][port] = 100;
    rready_percent[0][port] = 100;
    fork
      automatic int p = port;
      modes_healthy_source(p);
    join_none
  end
endtask

// The stalled port's master keeps a request waiting on AR or AW at all
// times, of the classes in mask in turn
bit modes_stall_on;

task automatic modes_stall_source(txn_kind_e kind, logic [NumClasses-1:0] mask);
  int n = 0;
  int cls = 0;
  while (modes_stall_on && !hung()) begin
    int waiting = kind == KindRead ? ar_fifo[0][ModesStallPort].size() : aw_fifo[0][ModesStallPort].size();
    if (waiting < 2) begin
      while (!mask[cls]) cls = (cls + 1) % NumClasses;
      begin
        tl_txn txn = modes_request(ModesStallPort, cls, kind, 64 + n);
        if (lines_free(txn)) begin
          submit(txn);
          cls = (cls + 1) % NumClasses;
        end
        n++;
      end
    end
    @(posedge clk);
  end
endtask

// ---------------------------------------------------------------------
// Observers
// ---------------------------------------------------------------------

// Bytes per port and class at the peer's master port
longint unsigned modes_mem_bytes[NumPorts][NumClasses];

always @(posedge clk) begin
  if (rst_n[1]) begin
    if (m_arvalid[1] && m_arready[1] && modes_port_of(m_araddr[1]) >= 0)
      modes_mem_bytes[modes_port_of(m_araddr[1])][modes_class_of(m_araddr[1])] +=
          (longint'(m_arlen[1]) + 1) << m_arsize[1];
    if (m_awvalid[1] && m_awready[1] && modes_port_of(m_awaddr[1]) >= 0)
      modes_mem_bytes[modes_port_of(m_awaddr[1])][modes_class_of(m_awaddr[1])] +=
          (longint'(m_awlen[1]) + 1) << m_awsize[1];
  end
end

// Requests of the healthy ports per class, accepted at the ingress and sent
// on the wire. A class waits while some of its requests are accepted and
// not sent, and a wait ends with the next request of the class on the wire.
longint unsigned modes_accepted[NumClasses];
longint unsigned modes_backlog_start[NumClasses];
longint unsigned modes_last_sent_cycle[NumClasses];
longint unsigned modes_sent_before[NumClasses];
// Accepted count up to the cycle before, so a backlog starts when the class was not waiting
longint unsigned modes_accepted_before[NumClasses];
longint unsigned modes_longest_wait[NumClasses];
longint unsigned modes_backlog_cycles[NumClasses];
bit modes_waits_on;

function automatic longint unsigned modes_sent(int cls);
  longint unsigned sent = 0;
  for (int port = 0; port < NumPorts; port++)
    if (port != ModesStallPort) sent += u_flits.region_class_messages[0][port+1][cls];
  return sent;
endfunction

always @(posedge clk) begin
  if (rst_n[0]) begin
    for (int port = 0; port < NumPorts; port++) begin
      if (port == ModesStallPort) continue;
      if (s_arvalid[0][port] && s_arready[0][port] && modes_port_of(s_araddr[0][port]) == port)
        modes_accepted[modes_class_of(s_araddr[0][port])]++;
      if (s_awvalid[0][port] && s_awready[0][port] && modes_port_of(s_awaddr[0][port]) == port)
        modes_accepted[modes_class_of(s_awaddr[0][port])]++;
    end
    for (int cls = 0; cls < NumClasses; cls++) begin
      automatic longint unsigned sent = modes_sent(cls);
      automatic bit waiting = modes_accepted[cls] > sent;
      if (sent != modes_sent_before[cls]) modes_last_sent_cycle[cls] = cycle;
      if (waiting && modes_accepted_before[cls] <= modes_sent_before[cls]) modes_backlog_start[cls] = cycle;
      if (modes_waits_on && waiting) begin
        automatic longint unsigned since = modes_backlog_start[cls] > modes_last_sent_cycle[cls] ?
            modes_backlog_start[cls] : modes_last_sent_cycle[cls];
        modes_backlog_cycles[cls]++;
        if (cycle - since > modes_longest_wait[cls]) modes_longest_wait[cls] = cycle - since;
      end
      modes_sent_before[cls] = sent;
      modes_accepted_before[cls] = modes_accepted[cls];
    end
  end
end

typedef struct {
  real port_rate[NumPorts];
  real class_rate[NumClasses];
  real healthy;
  longint unsigned longest_wait;
  longint unsigned backlog_cycles[NumClasses];
} modes_window_t;

task automatic modes_measure(int cycles, output modes_window_t window);
  longint unsigned start[NumPorts][NumClasses] = modes_mem_bytes;
  longint unsigned begin_cycle = cycle;
  modes_longest_wait = '{default: 0};
  modes_backlog_cycles = '{default: 0};
  modes_waits_on = 1;
  while (cycle < begin_cycle + cycles) @(posedge clk);
  modes_waits_on = 0;
  window.healthy = 0.0;
  window.longest_wait = 0;
  foreach (window.class_rate[cls]) window.class_rate[cls] = 0.0;
  for (int port = 0; port < NumPorts; port++) begin
    window.port_rate[port] = 0.0;
    for (int cls = 0; cls < NumClasses; cls++) begin
      real rate = real'(modes_mem_bytes[port][cls] - start[port][cls]) / real'(cycles);
      window.port_rate[port] += rate;
      if (port != ModesStallPort) window.class_rate[cls] += rate;
    end
    if (port != ModesStallPort) window.healthy += window.port_rate[port];
  end
  for (int cls = 0; cls < NumClasses; cls++) begin
    window.backlog_cycles[cls] = modes_backlog_cycles[cls];
    if (modes_longest_wait[cls] > window.longest_wait) window.longest_wait = modes_longest_wait[cls];
  end
endtask

// The healthy ports keep the given fraction of their bytes per cycle, and
// every class of theirs is served in the window
function automatic bit modes_check_service(string label, modes_window_t baseline, modes_window_t stalled);
  bit good = 1;
  $display("MEASURE isolation %s healthy %.3f bytes per cycle, %.3f with the stalled port idle, ratio %.3f floor %.2f",
           label, stalled.healthy, baseline.healthy,
           baseline.healthy == 0.0 ? 0.0 : stalled.healthy / baseline.healthy, ModesServiceFloor);
  if (baseline.healthy == 0.0 || stalled.healthy < ModesServiceFloor * baseline.healthy) begin
    tb_error($sformatf("%s: the other ports moved %.3f bytes per cycle against %.3f with the stalled port idle",
                       label, stalled.healthy, baseline.healthy));
    good = 0;
  end
  for (int cls = 0; cls < NumClasses; cls++) begin
    if (stalled.class_rate[cls] == 0.0) begin
      tb_error($sformatf("%s: class %0d of the other ports was not served in %0d cycles", label, cls,
                         ModesWindow));
      good = 0;
    end
  end
  return good;
endfunction

// Holds R or B of the stalled port and waits for its queue to fill
task automatic modes_stall(txn_kind_e kind, logic [NumClasses-1:0] mask);
  if (kind == KindRead) rready_percent[0][ModesStallPort] = 0;
  else bready_percent[0][ModesStallPort] = 0;
  wvalid_percent[0][ModesStallPort] = 100;
  modes_stall_on = 1;
  fork
    modes_stall_source(kind, mask);
  join_none
  wait_cycles(ModesStallSettleCycles);
endtask

task automatic modes_release();
  modes_stall_on = 0;
  rready_percent[0][ModesStallPort] = 100;
  bready_percent[0][ModesStallPort] = 100;
  while (port_outstanding(0, ModesStallPort) != 0 && !hung()) @(posedge clk);
endtask

function automatic void modes_check_stalled(string label);
  int held = port_outstanding(0, ModesStallPort);
  $display("MEASURE isolation %s stalled port outstanding %0d", label, held);
  if (held <= ModesStallHomes)
    tb_error($sformatf("%s: only %0d requests outstanding on the stalled port, none waited behind the stall",
                       label, held));
endfunction

// ---------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------

// Port 0 stalls R and then B while its master keeps issuing, and ports 1 to
// 3 must keep at least 90% of the bytes per cycle they move with port 0 idle
task automatic test_isolation_modes(string mode);
  modes_window_t baseline;
  modes_window_t stalled;

  wait_link_up();
  case (mode)
    "strict": modes_set_mode(SchedStrict);
    "fifo": modes_set_mode(SchedFifo);
    "cc": csr_write(0, RegCcCtrl, (32'd1 << 4) | 32'd1);
    default: ;
  endcase
  modes_healthy_start();
  wait_cycles(ModesSettleCycles);
  modes_measure(ModesWindow, baseline);

  modes_stall(KindRead, '1);
  modes_measure(ModesWindow, stalled);
  modes_check_stalled($sformatf("%s R held", mode));
  if (modes_check_service($sformatf("%s R held", mode), baseline, stalled))
    cover_hit($sformatf("isolation_r_stall_%s", mode));
  modes_release();

  modes_stall(KindWrite, '1);
  modes_measure(ModesWindow, stalled);
  modes_check_stalled($sformatf("%s B held", mode));
  if (modes_check_service($sformatf("%s B held", mode), baseline, stalled))
    cover_hit($sformatf("isolation_b_stall_%s", mode));
  modes_release();

  modes_healthy_on = 0;
endtask

// The stalled port sends class 2 alone, which expires at a threshold of 256
// cycles. The wait bound holds only once the stalled head has been deferred,
// because until then the head waits for PORT_WAIT cycles at its class head.
localparam int unsigned WatchdogStallClass = 2;
localparam int unsigned WatchdogLowThreshold = 256;

task automatic test_isolation_watchdog();
  modes_window_t baseline;
  modes_window_t stalled;
  int bound = WatchdogLowThreshold + 64;
  logic [ApbDataWidth-1:0] expiries;

  wait_link_up();
  csr_write(0, RegWdThreshold, 32'(WatchdogLowThreshold));
  modes_healthy_start();
  wait_cycles(ModesSettleCycles);
  modes_measure(ModesWindow, baseline);

  modes_stall(KindRead, 8'(1) << WatchdogStallClass);
  modes_measure(ModesWindow, stalled);
  modes_check_stalled("watchdog R held");

  csr_read(0, RegWdExpiries + 12'(4 * WatchdogStallClass), expiries);
  for (int cls = 0; cls < NumClasses; cls++)
    $display("MEASURE isolation_watchdog class %0d bytes per cycle %.3f idle %.3f, waited in %0d and %0d cycles",
             cls, stalled.class_rate[cls], baseline.class_rate[cls], stalled.backlog_cycles[cls],
             baseline.backlog_cycles[cls]);
  $display("MEASURE isolation_watchdog_max_wait %0d idle %0d bound %0d threshold %0d expiries of class %0d %0d",
           stalled.longest_wait, baseline.longest_wait, bound, WatchdogLowThreshold,
           WatchdogStallClass, expiries);

  if (stalled.class_rate[WatchdogStallClass] < ModesServiceFloor * baseline.class_rate[WatchdogStallClass])
    tb_error($sformatf("class %0d of the other ports moved %.3f bytes per cycle against %.3f with the stalled port idle",
                       WatchdogStallClass, stalled.class_rate[WatchdogStallClass],
                       baseline.class_rate[WatchdogStallClass]));
  for (int cls = 0; cls < NumClasses; cls++)
    if (baseline.backlog_cycles[cls] == 0 || stalled.backlog_cycles[cls] == 0)
      tb_error($sformatf("class %0d of the other ports never waited, so its bound was not exercised", cls));
  if (baseline.longest_wait > bound)
    tb_error($sformatf("a class waited %0d cycles with the stalled port idle, bound %0d", baseline.longest_wait,
                       bound));
  if (stalled.longest_wait > bound)
    tb_error($sformatf("a class of the other ports waited %0d cycles behind the stalled port, bound %0d",
                       stalled.longest_wait, bound));
  if (modes_check_service("watchdog R held", baseline, stalled) && stalled.longest_wait <= bound)
    cover_hit("isolation_watchdog");
  modes_release();
  modes_healthy_on = 0;
endtask

// Every class reads 256 bytes from port 0 at the reset caps, at weights
// 8:4:2:1:1:1:1:1, so the port sits at its cap in ordinary saturation and
// the shares must still come from DRR
task automatic one_port_source(int cls);
  int n = 0;
  while (sched_running && !hung()) begin
    if (rst_n[0] && sched_room(cls, KindRead) && id_outstanding(0, 0, cls) < SchedOutstandingLimit) begin
      tl_txn txn = make_txn(0, 0, KindRead, cls,
                            sched_base(cls) + addr_t'((n % SchedBlocksPerClass) * BlockBytes), 3, 6,
                            BurstIncr, cls);
      n++;
      if (lines_free(txn)) begin
        sched_submitted_kind[0][cls]++;
        sched_submit(txn);
      end
    end
    @(posedge clk);
  end
endtask

task automatic test_drr_shares_one_port();
  tl_service_model model = sched_weighted_model(4);
  int unsigned queued[NumClasses];
  sched_window_t window;
  int unsigned errors = error_count;

  weighted_depths(SchedWeights, queued);
  sched_reads = 1;
  sched_writes = 0;
  sched_single_lines = 0;
  sched_running = 1;
  rready_percent[0][0] = 100;
  mem_stall_percent[1] = 0;
  for (int cls = 0; cls < NumClasses; cls++) begin
    sched_queued_limit[cls] = queued[cls];
    fork
      automatic int c = cls;
      one_port_source(c);
    join_none
  end
  wait_link_up();
  // The variant gives port 0 every read header, so the eight classes stay backlogged at the
  // port's line cap, which is what deferral must leave alone
  if ($test$plusargs("ONE_PORT_HEADERS"))
    csr_write(0, IsolationPortHdrCap, (32'd64 << 16) | 32'(RqEntries));
  sched_program(model);
  wait_cycles(5000);
  sched_measure(100000, window);
  sched_check_window("drr_one_port", model, window);
  if (error_count == errors)
    cover_hit($test$plusargs("ONE_PORT_HEADERS") ? string'("drr_shares_one_port_headers") :
              string'("drr_shares_one_port"));
  sched_stop();
endtask

// FIFO mode on port 0: class 0 keeps the port at its PORT_CAP with 64-byte
// reads on ID 6, and a 256-byte read of class 3 waits behind an older read
// of its own ID 5, so it cannot stream. FIFO gives every freed line to class
// 0, so only a deferral serves the large read, and the watchdog is kept out
// of the way. The memory answers the small reads after 2,500 cycles, so no
// line frees before the deferral, and the older read of ID 5 after 9,000,
// so the large read cannot wait for it to retire and then stream.
//
// The class 0 heads behind the cap are held as well, and their list's count
// runs on from one head of port 0 to the next, so class 0 can be deferred
// first. The large read then follows it onto the busy list at once, less
// than PORT_WAIT after its own acceptance. Its lower bound is therefore
// taken from the acceptance of the read that filled the cap, since no read
// of port 0 is held before that read's grant.
localparam int unsigned DeferSmallClass = 0;
localparam int unsigned DeferSmallId = 6;
localparam int unsigned DeferLargeClass = 3;
localparam int unsigned DeferLargeId = 5;
localparam int unsigned DeferMemLatency = 2500;
localparam int unsigned DeferFirstLatency = 9000;
localparam int unsigned DeferSmallOutstanding = 100;
localparam int unsigned DeferGiveUpCycles = 12000;
localparam int unsigned DeferPollCycles = 8;
localparam int unsigned DeferListLength = 1;

// The grant and the freed lines are seen at the ports and on the wire, so
// the bound allows the 64 cycles of the watchdog figure for the registered
// levels and the packer
localparam int unsigned DeferSlack = 64;

bit defer_small_on;
tl_txn small_reads[$];

task automatic defer_small_source();
  int n = 0;
  while (defer_small_on && !hung()) begin
    if (port_kind_outstanding(0, KindRead) < DeferSmallOutstanding && ar_fifo[0][0].size() < 2) begin
      tl_txn txn = make_txn(0, 0, KindRead, DeferSmallId,
                            region_base(0) + addr_t'(64 * 1024) + addr_t'(LineBytes) * addr_t'(n % 1024), 0,
                            6, BurstIncr, DeferSmallClass);
      n++;
      if (lines_free(txn)) begin
        submit(txn);
        small_reads.push_back(txn);
      end
    end
    @(posedge clk);
  end
endtask

task automatic test_isolation_deferred_wait();
  tl_txn first;
  tl_txn large_read;
  logic [ApbDataWidth-1:0] data;
  longint unsigned deferred_at = 0;
  longint unsigned granted_at = 0;
  longint unsigned fit_at = 0;
  longint unsigned cap_full_at;
  longint unsigned limit;
  int freed = 0;

  mem_latency[1] = DeferFirstLatency;
  mem_jitter[1] = 0;
  mem_stall_percent[1] = 0;
  rready_percent[0][0] = 100;
  wait_link_up();
  csr_write(0, RegWdThreshold, 32'(MaxThreshold));
  modes_set_mode(SchedFifo);

  first = make_txn(0, 0, KindRead, DeferLargeId, region_base(0), 3, 6, BurstIncr, DeferLargeClass);
  submit(first);
  while (!(m_arvalid[1] && m_arready[1]) && !hung()) @(posedge clk);
  @(posedge clk);
  mem_latency[1] = DeferMemLatency;

  // Class 0 fills the port's cap, and one more read streams
  defer_small_on = 1;
  fork
    defer_small_source();
  join_none
  while (u_flits.class_messages[0][DeferSmallClass] < ResetPortCapLines + 1 && !hung()) @(posedge clk);
  cap_full_at = small_reads[ResetPortCapLines].accept_cycle;
  wait_cycles(20);

  large_read = make_txn(0, 0, KindRead, DeferLargeId, region_base(0) + addr_t'(BlockBytes), 3, 6, BurstIncr,
                   DeferLargeClass);
  submit(large_read);
  while (large_read.accept_cycle == 0 && !hung()) @(posedge clk);

  limit = large_read.accept_cycle + 4 * ResetPortWait;
  while (deferred_at == 0 && cycle < limit) begin
    csr_read(0, IsolationDeferrals + 12'(4 * DeferLargeClass), data);
    if (data != 0) deferred_at = cycle;
    else wait_cycles(DeferPollCycles);
  end

  limit = large_read.accept_cycle + DeferGiveUpCycles;
  while (u_flits.class_messages[0][DeferLargeClass] < 2 && cycle < limit && !hung()) @(posedge clk);
  if (u_flits.class_messages[0][DeferLargeClass] >= 2) granted_at = u_flits.class_last_cycle[0][DeferLargeClass];
  defer_small_on = 0;
  wait_drain();
  if (granted_at == 0) granted_at = u_flits.class_last_cycle[0][DeferLargeClass];

  // Small reads complete in order on their ID. The first one after the
  // deferral may be the streamed one, so the port has four shared lines
  // free at the fifth.
  foreach (small_reads[i]) begin
    if (small_reads[i].done_cycle > deferred_at && deferred_at != 0) begin
      freed++;
      if (freed == 5) fit_at = small_reads[i].done_cycle;
    end
  end

  tb_info($sformatf("large read accepted at %0d, deferred by %0d, granted at %0d, room for it at %0d",
                    large_read.accept_cycle, deferred_at, granted_at, fit_at));
  if (deferred_at == 0) begin
    tb_error($sformatf("DEFERRALS of class %0d stayed zero for %0d cycles after the read was accepted",
                       DeferLargeClass, 4 * ResetPortWait));
  end else begin
    longint unsigned held = deferred_at - large_read.accept_cycle;
    longint unsigned waited = granted_at - deferred_at;
    longint unsigned bound = fit_at - deferred_at + 4 * DeferListLength + DeferSlack;
    $display("MEASURE isolation_deferred_wait %0d bound %0d, port room after %0d, held %0d before the deferral, %0d after the cap filled, PORT_WAIT %0d",
             waited, bound, fit_at - deferred_at, held, deferred_at - cap_full_at, ResetPortWait);
    if (deferred_at < cap_full_at + ResetPortWait)
      tb_error($sformatf("the read was deferred %0d cycles after port 0 filled its cap, PORT_WAIT is %0d",
                         deferred_at - cap_full_at, ResetPortWait));
    if (held > ResetPortWait + DeferSlack)
      tb_error($sformatf("the read was deferred %0d cycles after it was accepted, PORT_WAIT is %0d", held,
                         ResetPortWait));
    if (fit_at == 0) tb_error("the port never freed room for the deferred read");
    else if (granted_at <= deferred_at || waited > bound)
      tb_error($sformatf("the deferred read was granted %0d cycles after its deferral, bound %0d", waited,
                         bound));
    else cover_hit("isolation_deferred_wait");
  end
  if (large_read.done_cycle < first.done_cycle) tb_error("the reads of ID 5 completed out of order");
  csr_expect(0, IsolationDeferrals + 12'(4 * DeferLargeClass), 32'h1,
             $sformatf("DEFERRALS[%0d]", DeferLargeClass));
  csr_expect(0, IsolationDeferStatus, 32'h0, "DEFER_STATUS after the lists drained");
endtask

// Single-port figures at the reset caps and then with the caps raised:
// 64-byte reads in flight against a slow memory, and bytes per cycle at the
// peer memory for backlogged 256-byte reads and writes
localparam int unsigned SingleReads = 384;
localparam int unsigned SingleMemLatency = 4000;
localparam int unsigned SingleOutstanding = 192;
localparam int unsigned SingleSettleCycles = 3000;
localparam int unsigned SingleWindow = 10000;

bit single_sampling;

// The sampler's stop flag is kept in the module, because Verilator copies an
// automatic variable that a forked block only reads.
task automatic single_peak_on_wire(longint unsigned requests, longint unsigned responses,
                                   output int unsigned peak);
  peak = 0;
  while (single_sampling) begin
    int unsigned on_wire;
    @(posedge clk);
    on_wire = int'((u_flits.tx_messages[0] - requests) - (u_flits.tx_messages[1] - responses));
    if (on_wire > peak) peak = on_wire;
  end
endtask

task automatic single_reads_in_flight(output int unsigned peak);
  longint unsigned requests = u_flits.tx_messages[0];
  longint unsigned responses = u_flits.tx_messages[1];

  mem_latency[1] = SingleMemLatency;
  mem_jitter[1] = 0;
  mem_stall_percent[1] = 0;
  for (int n = 0; n < SingleReads; n++)
    submit(make_txn(0, 0, KindRead, n % NumIds, region_base(0) + addr_t'(LineBytes) * addr_t'(n), 0, 6,
                    BurstIncr, n % NumClasses));
  single_sampling = 1;
  fork
    single_peak_on_wire(requests, responses, peak);
    begin
      wait_drain();
      single_sampling = 0;
    end
  join

  mem_latency[1] = 20;
  mem_jitter[1] = 8;
  mem_stall_percent[1] = 10;
endtask

bit single_running;

task automatic single_source(txn_kind_e kind);
  int n = 0;
  while (single_running && !hung()) begin
    if (port_outstanding(0, 0) < SingleOutstanding) begin
      tl_txn txn = make_txn(0, 0, kind, n % NumIds, region_base(0) + addr_t'(BlockBytes) * addr_t'(n % 1024),
                            3, 6, BurstIncr, n % NumClasses);
      n++;
      if (lines_free(txn)) submit(txn);
    end
    @(posedge clk);
  end
endtask

task automatic single_rate(txn_kind_e kind, output real rate, output real fraction);
  longint unsigned bytes = 0;
  longint unsigned flits;
  longint unsigned data_slots;
  single_running = 1;
  fork
    single_source(kind);
    begin
      wait_cycles(SingleSettleCycles);
      for (int cls = 0; cls < NumClasses; cls++) bytes -= modes_mem_bytes[0][cls];
      flits = u_flits.tx_flits[0];
      data_slots = u_flits.tx_write_data_slots[0];
      wait_cycles(SingleWindow);
      for (int cls = 0; cls < NumClasses; cls++) bytes += modes_mem_bytes[0][cls];
      flits = u_flits.tx_flits[0] - flits;
      data_slots = u_flits.tx_write_data_slots[0] - data_slots;
      single_running = 0;
    end
  join
  wait_drain();
  rate = real'(bytes) / real'(SingleWindow);
  fraction = flits == 0 ? 0.0 : real'(data_slots * SlotBytes) / real'(flits * FlitBytes);
endtask

task automatic single_figures(string caps, output int unsigned in_flight, output real fraction);
  real read_rate;
  real write_rate;
  real unused;
  single_reads_in_flight(in_flight);
  single_rate(KindRead, read_rate, unused);
  single_rate(KindWrite, write_rate, fraction);
  $display("MEASURE single_port %s reads_in_flight 64-byte %0d", caps, in_flight);
  $display("MEASURE single_port %s read bytes per cycle %.3f, 256-byte reads", caps, read_rate);
  $display("MEASURE single_port %s write bytes per cycle %.3f, write data fraction %.3f, 256-byte writes",
           caps, write_rate, fraction);
endtask

task automatic test_single_port_figures();
  int unsigned in_flight;
  real fraction;
  rready_percent[0][0] = 100;
  bready_percent[0][0] = 100;
  wvalid_percent[0][0] = 100;
  wait_link_up();
  single_figures("reset_caps", in_flight, fraction);

  raise_port_caps();
  single_figures("raised_caps", in_flight, fraction);
  $display("MEASURE single_port raised_caps targets: reads_in_flight %0d, write data fraction 0.750",
           InflightTarget);
  if (in_flight != InflightTarget)
    tb_error($sformatf("%0d reads of 64 bytes in flight from one port with raised caps, %0d expected",
                       in_flight, InflightTarget));
  if (fraction < 0.75)
    tb_error($sformatf("write data fraction %.3f from one port with raised caps, below 0.75", fraction));
  if (in_flight == InflightTarget && fraction >= 0.75) cover_hit("single_port_figures_raised");
endtask

initial begin
  wait (test_started);
  if (test_name.len() > 16 && test_name.substr(0, 15) == "isolation_modes_") begin
    string mode;
    mode = test_name.substr(16, test_name.len() - 1);
    test_matches++;
    if (mode == "drr" || mode == "strict" || mode == "fifo" || mode == "cc") test_isolation_modes(mode);
    else tb_error($sformatf("unknown test %s", test_name));
    test_done = 1;
  end
end

`define TL_ISOLATION_MODES_TEST(NAME, CALL) \
  initial begin \
    wait (test_started); \
    if (test_name == NAME) begin \
      test_matches++; \
      CALL; \
      test_done = 1; \
    end \
  end

`TL_ISOLATION_MODES_TEST("isolation_watchdog", test_isolation_watchdog())
`TL_ISOLATION_MODES_TEST("drr_shares_one_port", test_drr_shares_one_port())
`TL_ISOLATION_MODES_TEST("isolation_deferred_wait", test_isolation_deferred_wait())
`TL_ISOLATION_MODES_TEST("single_port_figures", test_single_port_figures())

`undef TL_ISOLATION_MODES_TEST
