// Port isolation through a B stall and after it, with ordered masters on the other ports

localparam int unsigned OrderedChannelQueued = 6;
localparam int unsigned OrderedQueuedInAll = 24;
localparam int unsigned OrderedMemLatency = 10;
localparam int unsigned OrderedMemJitter = 50;
localparam int unsigned OrderedSettleCycles = 3000;
localparam int unsigned OrderedReferenceWindow = 15000;
localparam int unsigned OrderedStallSettle = 2000;
localparam int unsigned OrderedWindow = 20000;
localparam int unsigned OrderedReleaseWindows = 4;
localparam int unsigned OrderedReturnLimit = 100000;
localparam real OrderedStallFloor = 0.90;

// After the release the other ports should be back at their own rate. Their
// rate moves by a few percent from one window to the next with unchanged
// traffic, and the reference window is shorter, so we allow 5 percent below it.
localparam real OrderedReleaseFloor = 0.95;

// Control without a stall
localparam int unsigned OrderedSteadyWindows = 7;
localparam real OrderedSteadyLow = 0.95;
localparam real OrderedSteadyHigh = 1.05;
localparam real OrderedOwnLow = 0.90;
localparam real OrderedOwnHigh = 1.10;

// Quanta case, classes 0 to 7 at 7, 7, 6, 5, 8, 23, 6 and 18
localparam logic [ApbDataWidth-1:0] OrderedQuantum0 = 32'h0506_0707;
localparam logic [ApbDataWidth-1:0] OrderedQuantum1 = 32'h1206_1708;
localparam int unsigned OrderedWdThreshold = 5093;

bit ordered_on;
bit ordered_writes_on;
bit ordered_two_qos;
bit ordered_either;
bit ordered_shared_reads;
bit ordered_no_stall;
bit ordered_quanta;
real ordered_port_reference[NumPorts];

// Ports 1 to 3 keep one ordered queue of 256-byte bursts, a read and a write
// in turn. Reads go on IDs 4 and 6 with QoS 0 and 2, writes on IDs 1 and 3
// with QoS 1 and 3. With ordered_two_qos the QoS steps through 0 to 7 from
// burst to burst, so each ID carries two QoS values four apart. The next
// burst is added only while fewer than six wait on AW and fewer than six on
// AR, and it holds back the ones behind it. With ordered_either it is added
// while either channel has fewer than six waiting and fewer than 24 wait in
// all, so a stopped AW can grow past six while the reads still go.
//
// Port 0 keeps six 64-byte reads waiting, QoS 0 to 7 in turn on IDs 8 to 15,
// and while ordered_writes_on is set six 64-byte writes as well on IDs 0 to 7
// with QoS equal to the ID. Its turns alternate and a full channel's turn is
// passed over, so its reads go on while AW is stopped. With
// ordered_shared_reads port 0 uses the classes of ports 1 to 3 alone: reads
// with QoS 0 and 2 on IDs 8 and 10, writes with QoS 1 and 3 on IDs 1 and 3.
task automatic ordered_source(int port);
  int n = 0;
  int reads = 0;
  int writes = 0;
  int slots = (RegionBytes / 2) / BlockBytes;
  addr_t base = region_base(port);

  while (ordered_on && !hung()) begin
    bit write;
    bit room;
    int aw_queued;
    int ar_queued;
    int count;
    int qos;
    int id;
    addr_t addr;
    tl_txn txn;

    if (port == 0) begin
      write = n % 2 == 1 && ordered_writes_on;
      room = (write ? aw_fifo[0][port].size() : ar_fifo[0][port].size()) < OrderedChannelQueued;
    end else begin
      write = (reads + writes) % 2 == 1;
      aw_queued = aw_fifo[0][port].size();
      ar_queued = ar_fifo[0][port].size();
      if (ordered_either)
        room = (aw_queued < OrderedChannelQueued || ar_queued < OrderedChannelQueued) &&
               aw_queued + ar_queued < OrderedQueuedInAll;
      else
        room = aw_queued < OrderedChannelQueued && ar_queued < OrderedChannelQueued;
    end
    count = write ? writes : reads;

    if (port == 0 && ordered_shared_reads) begin
      qos = 2 * (count % 2) + (write ? 1 : 0);
      id = write ? qos : NumClasses + qos;
      addr = base + addr_t'(LineBytes) * addr_t'(count % (2 * slots));
    end else if (port == 0) begin
      qos = count % NumClasses;
      id = write ? qos : NumClasses + qos;
      addr = base + addr_t'(LineBytes) * addr_t'(count % (2 * slots));
    end else begin
      qos = 2 * (count % (ordered_two_qos ? NumClasses / 2 : 2)) + (write ? 1 : 0);
      id = (write ? 0 : NumClasses / 2) + qos % (NumClasses / 2);
      addr = base + addr_t'(BlockBytes) * addr_t'(count % slots);
    end
    if (write) addr += addr_t'(RegionBytes / 2);

    if (room) begin
      txn = make_txn(0, port, write ? KindWrite : KindRead, id, addr,
                     port == 0 ? 0 : LinesPerBlock - 1, 6, BurstIncr, qos);
      if (!write || lines_free(txn)) begin
        submit(txn);
        if (write) writes++;
        else reads++;
      end
    end
    if (port == 0) n++;
    @(posedge clk);
  end
endtask

// Bytes per cycle of every port over one window, with the mean pieces each
// port holds accepted and not yet on the link and every DEFER_STATUS bit
// seen set in the window
task automatic ordered_window(string phase, int cycles, output real others, output real own,
                              output logic [ApbDataWidth-1:0] lists, output real port_rates[NumPorts]);
  logic [NumClasses-1:0] silent;
  logic [ApbDataWidth-1:0] seen = '0;
  real rates[NumPorts];
  real others_rate;
  real own_rate;
  string ports;
  string queued = "";
  bit measured = 0;

  long_wait_queued_sum = '{default: 0};
  long_wait_samples = 0;
  long_wait_sampling = 1;
  fork
    begin
      shared_measure(cycles, others_rate, own_rate, silent, ports, rates);
      measured = 1;
    end
    while (!measured) begin
      logic [ApbDataWidth-1:0] status;
      csr_read(0, RegDeferStatus, status);
      seen |= status;
      wait_cycles(IsoPollCycles);
    end
  join
  long_wait_sampling = 0;
  for (int port = 0; port < NumPorts; port++)
    queued = {queued, $sformatf(" %.1f", real'(long_wait_queued_sum[port]) / real'(long_wait_samples))};
  $display("MEASURE isolation_ordered_masters %s ports 1 to 3 %.2f, ports 0 to 3%s bytes per cycle, queued pieces of ports 0 to 3%s, DEFER_STATUS bits seen %h",
           phase, others_rate, ports, queued, seen);
  others = others_rate;
  own = own_rate;
  lists = seen;
  port_rates = rates;
endtask

// Each of ports 1 to 3 against its own rate before the stall. This is
// printed only, because the floors apply to the three ports together.
function automatic void ordered_port_shares(string phase, real rates[NumPorts]);
  real low = 0.0;
  real high = 0.0;
  string shares = "";
  string own_before = "";

  for (int port = 1; port < NumPorts; port++) begin
    real share = ordered_port_reference[port] == 0.0 ? 0.0 : rates[port] / ordered_port_reference[port];
    if (port == 1 || share < low) low = share;
    if (port == 1 || share > high) high = share;
    shares = {shares, $sformatf(" %.3f", share)};
    own_before = {own_before, $sformatf(" %.2f", ordered_port_reference[port])};
  end
  $display("MEASURE isolation_ordered_masters %s ports 1 to 3 each%s of its own rate before the stall (%s bytes per cycle), spread %.3f, no floor",
           phase, shares, own_before.substr(1, own_before.len() - 1), high - low);
endfunction

task automatic ordered_check(string phase, real rate, real reference, real floor, real own);
  real share = reference == 0.0 ? 0.0 : rate / reference;

  $display("MEASURE isolation_ordered_masters %s share %.3f of %.2f bytes per cycle, floor %.2f, port 0 %.2f",
           phase, share, reference, floor, own);
  if (share < floor)
    tb_error($sformatf("%s: ports 1 to 3 moved %.2f bytes per cycle, %.2f before the stall (share %.3f, floor %.2f)",
                       phase, rate, reference, share, floor));
  if (own == 0.0) tb_error($sformatf("%s: port 0 read nothing", phase));
endtask

task automatic ordered_band(string phase, string ports, real rate, real reference, real low, real high);
  real share = reference == 0.0 ? 0.0 : rate / reference;

  $display("MEASURE isolation_ordered_masters %s %s share %.3f of %.2f bytes per cycle, band %.2f to %.2f",
           phase, ports, share, reference, low, high);
  if (share < low || share > high)
    tb_error($sformatf("%s: %s moved %.2f bytes per cycle, %.2f in the reference window (share %.3f, band %.2f to %.2f)",
                       phase, ports, rate, reference, share, low, high));
endtask

// Port 0 goes on reading alone and B is never held. Every window is
// compared with the reference window on both sides.
task automatic ordered_steady(real reference, real own_reference);
  logic [ApbDataWidth-1:0] lists;
  real port_rates[NumPorts];
  real steady;
  real own_steady;

  for (int window = 0; window < OrderedSteadyWindows; window++) begin
    string phase = $sformatf("without a stall, window %0d", window + 1);
    ordered_window(phase, OrderedWindow, steady, own_steady, lists, port_rates);
    ordered_port_shares(phase, port_rates);
    ordered_band(phase, "ports 1 to 3", steady, reference, OrderedSteadyLow, OrderedSteadyHigh);
    ordered_band(phase, "port 0", own_steady, own_reference, OrderedOwnLow, OrderedOwnHigh);
  end
  cover_hit("isolation_ordered_masters_no_stall");
endtask

// The scheduler takes new quanta at a round boundary, which with no class
// backlogged comes at once, so PENDING must clear before the traffic starts
task automatic ordered_set_quanta();
  csr_write(0, RegQuantum0, OrderedQuantum0);
  csr_write(0, RegQuantum1, OrderedQuantum1);
  csr_write(0, RegWdThreshold, 32'(OrderedWdThreshold));
  csr_expect(0, RegQuantum0, OrderedQuantum0, "QUANTUM0");
  csr_expect(0, RegQuantum1, OrderedQuantum1, "QUANTUM1");
  csr_expect(0, RegWdThreshold, 32'(OrderedWdThreshold), "WD_THRESHOLD");
  review_apply_sched();
endtask

// Port 0 reads beside ports 1 to 3, then writes as well with B held until
// its write list has been deferred, and then reads alone again with B
// taken. Ports 1 to 3 are measured before the stall, in it and in four
// windows once every port list is empty. With ordered_no_stall the same
// traffic runs without the stall, as a control for its drift. With
// ordered_quanta the quanta and WD_THRESHOLD are set before the traffic and
// every other register keeps its reset value.
task automatic test_isolation_ordered_masters();
  int unsigned port_wait = IsoPortWait;
  bit port_wait_given;
  logic [ApbDataWidth-1:0] status;
  logic [ApbDataWidth-1:0] lists_before;
  logic [ApbDataWidth-1:0] lists;
  longint unsigned traffic_at;
  longint unsigned held_at;
  longint unsigned busy_at;
  longint unsigned released_at;
  longint unsigned emptied_at;
  longint unsigned deferrals_start;
  longint unsigned deferrals_stalled;
  real reference;
  real own_reference;
  real stalled;
  real own_stalled;
  real released;
  real own_released;
  real port_rates[NumPorts];

  port_wait_given = $value$plusargs("PORT_WAIT=%d", port_wait);
  ordered_two_qos = $test$plusargs("B_STALL_TWO_QOS");
  ordered_either = $test$plusargs("ORDERED_EITHER");
  ordered_shared_reads = $test$plusargs("ORDERED_SHARED_READS");
  ordered_no_stall = $test$plusargs("ORDERED_NO_STALL");
  ordered_quanta = $test$plusargs("ORDERED_QUANTA");
  iso_setup();
  mem_latency[1] = OrderedMemLatency;
  mem_jitter[1] = OrderedMemJitter;
  mem_stall_percent[1] = 0;
  wait_link_up();
  if (port_wait_given) csr_write(0, RegPortWait, 32'(port_wait));
  csr_expect(0, RegPortWait, 32'(port_wait), "PORT_WAIT");
  if (ordered_quanta) ordered_set_quanta();
  iso_deferrals(deferrals_start);

  // Before the stall
  ordered_on = 1;
  traffic_at = cycle;
  for (int port = 0; port < NumPorts; port++) begin
    fork
      automatic int p = port;
      ordered_source(p);
    join_none
  end
  wait_cycles(OrderedSettleCycles);
  ordered_window("before the stall", OrderedReferenceWindow, reference, own_reference, lists_before,
                 ordered_port_reference);
  $display("MEASURE isolation_ordered_masters PORT_WAIT %0d %s QoS per ID, %s, port 0 in %s%s, before the stall ports 1 to 3 %.2f bytes per cycle, port 0 %.2f",
           port_wait, ordered_two_qos ? "two" : "one",
           ordered_either ? "six on either channel" : "six on each channel",
           ordered_shared_reads ? "classes 0 to 3" : "every class",
           ordered_quanta ? $sformatf(", QUANTUM0 %h, QUANTUM1 %h, WD_THRESHOLD %0d",
                                      OrderedQuantum0, OrderedQuantum1, OrderedWdThreshold) : "",
           reference, own_reference);
  if (reference == 0.0) tb_error("ports 1 to 3 moved nothing before the stall");

  if (ordered_no_stall) begin
    ordered_steady(reference, own_reference);
    ordered_on = 0;
    wait_drain();
    iso_expect_idle("after the traffic drained");
    return;
  end

  // B held. The held heads wait PORT_WAIT counted cycles after port 0 has
  // filled its write tags, so we allow twice PORT_WAIT.
  held_at = cycle;
  hold_channel(0, KindWrite, 1);
  ordered_writes_on = 1;
  iso_wait_list(0, KindWrite, 1, 2 * int'(port_wait) + OrderedSettleCycles, busy_at);
  if (busy_at == 0) begin
    tb_error($sformatf("port 0's write list not busy %0d cycles after B was held",
                       2 * port_wait + OrderedSettleCycles));
  end else begin
    wait_cycles(OrderedStallSettle);
    ordered_window("in the stall", OrderedWindow, stalled, own_stalled, lists, port_rates);
    csr_read(0, RegDeferStatus, status);
    iso_deferrals(deferrals_stalled);
    $display("MEASURE isolation_ordered_masters PORT_WAIT %0d B held at cycle %0d of the traffic, write list busy %0d cycles later, DEFER_STATUS %h and %0d deferrals at the end of the window",
             port_wait, held_at - traffic_at, busy_at - held_at, status,
             deferrals_stalled - deferrals_start);
    ordered_port_shares("in the stall", port_rates);
    ordered_check("in the stall", stalled, reference, OrderedStallFloor, own_stalled);
  end

  // B taken again and port 0 back to reads alone. The windows start once
  // port 0's writes have completed, so no B of port 0 adds to its read
  // bytes, and DEFER_STATUS reads 0. At a short PORT_WAIT port 0's reads are
  // deferred already before the stall and its read list never stays empty,
  // so the bits seen before the stall are allowed then.
  ordered_writes_on = 0;
  released_at = cycle;
  hold_channel(0, KindWrite, 0);
  emptied_at = 0;
  while (cycle < released_at + OrderedReturnLimit && !hung()) begin
    csr_read(0, RegDeferStatus, status);
    if ((status & ~lists_before) == '0 && port_kind_outstanding(0, KindWrite) == 0) begin
      emptied_at = cycle;
      break;
    end
    wait_cycles(IsoPollCycles);
  end
  if (emptied_at == 0) begin
    tb_error($sformatf("DEFER_STATUS %h (%h before the stall) and %0d writes of port 0 outstanding %0d cycles after B was released",
                       status, lists_before, port_kind_outstanding(0, KindWrite), OrderedReturnLimit));
  end else begin
    $display("MEASURE isolation_ordered_masters PORT_WAIT %0d DEFER_STATUS %h and port 0's writes done %0d cycles after B was released",
             port_wait, status, emptied_at - released_at);
    for (int window = 0; window < OrderedReleaseWindows; window++) begin
      string phase = $sformatf("after the release, window %0d", window + 1);
      ordered_window(phase, OrderedWindow, released, own_released, lists, port_rates);
      ordered_port_shares(phase, port_rates);
      ordered_check(phase, released, reference, OrderedReleaseFloor, own_released);
    end
  end

  // The case is covered once every window has been measured, whatever the shares
  if (busy_at != 0 && emptied_at != 0)
    cover_hit(ordered_two_qos ? "isolation_ordered_masters_two_qos" : "isolation_ordered_masters");

  ordered_on = 0;
  wait_drain();
  iso_expect_idle("after the traffic drained");
endtask

initial begin
  wait (test_started);
  if (test_name == "isolation_ordered_masters") begin
    test_matches++;
    test_isolation_ordered_masters();
    test_done = 1;
  end
end
