// Port isolation before and after a B stall at a PORT_WAIT above its reset value

localparam int unsigned LongWaitQueued = 6;
localparam int unsigned LongWaitSettleCycles = 3000;
localparam int unsigned LongWaitWindow = 20000;
localparam int unsigned LongWaitPortWait = 4096;
localparam int unsigned LongWaitReturnLimit = 100000;
localparam int unsigned LongWaitMemLatency = 10;
localparam int unsigned LongWaitMemJitter = 50;
localparam int unsigned LongWaitLineSlots = 1024;
localparam logic [NumClasses-1:0] LongWaitOtherClasses = 8'h0f;
localparam real LongWaitShareFloor = 0.90;

bit long_wait_on;
bit long_wait_writes_on;
bit long_wait_two_classes;

// Pieces that each port of endpoint 0 holds accepted and not yet on the
// link, from its AW and AR handshakes and the request messages of its
// address region on the wire. Summed per cycle while sampling is on.
longint unsigned long_wait_accepted[NumPorts];
longint unsigned long_wait_queued_sum[NumPorts];
longint unsigned long_wait_samples;
bit long_wait_sampling;

function automatic int long_wait_pieces(addr_t addr, axi_len_t len, axi_size_t size);
  addr_t last = addr + ((addr_t'(len) + 1) << size) - 1;
  return int'((last >> BlockOffsetWidth) - (addr >> BlockOffsetWidth)) + 1;
endfunction

function automatic longint unsigned long_wait_queued(int port);
  return long_wait_accepted[port] - review_sent_port(port);
endfunction

always @(posedge clk) begin
  for (int port = 0; port < NumPorts; port++) begin
    if (s_awvalid[0][port] && s_awready[0][port])
      long_wait_accepted[port] += long_wait_pieces(s_awaddr[0][port], s_awlen[0][port], s_awsize[0][port]);
    if (s_arvalid[0][port] && s_arready[0][port])
      long_wait_accepted[port] += long_wait_pieces(s_araddr[0][port], s_arlen[0][port], s_arsize[0][port]);
    if (long_wait_sampling) long_wait_queued_sum[port] += long_wait_queued(port);
  end
  if (long_wait_sampling) long_wait_samples++;
end

// Ports 1 to 3 keep six 256-byte bursts waiting in their masters, a read
// and a write in turn, reads on IDs 4 and 6 in classes 0 and 2 and writes
// on IDs 1 and 3 in classes 1 and 3. A burst that cannot be queued yet
// holds back the next one of the other kind. With long_wait_two_classes
// every second burst of an ID asks for the class four above, so each ID
// carries two QoS values and keeps the class of its first burst for as
// long as it never drains. Port 0 keeps six single-beat 64-byte reads of
// every class in turn waiting on AR, on ID 8 + class, and while
// long_wait_writes_on is set six such writes on AW, on ID equal to the
// class. Its reads never wait for its writes.
task automatic long_wait_source(int port);
  int n = 0;
  int reads = 0;
  int writes = 0;
  addr_t base = region_base(port);

  while (long_wait_on && !hung()) begin
    bit write;
    int count;
    int queued;
    int cls;
    int id;
    addr_t addr;
    tl_txn txn;

    if (port == 0) begin
      write = n % 2 == 1 && long_wait_writes_on;
      queued = write ? aw_fifo[0][port].size() : ar_fifo[0][port].size();
    end else begin
      write = n % 2 == 1;
      queued = aw_fifo[0][port].size() + ar_fifo[0][port].size();
    end
    count = write ? writes : reads;

    if (port == 0) begin
      cls = count % NumClasses;
      id = write ? cls : NumClasses + cls;
      addr = base + addr_t'(LineBytes) * addr_t'(count % LongWaitLineSlots);
    end else begin
      int pair = count % 2;
      id = write ? 1 + 2 * pair : NumClasses / 2 + 2 * pair;
      cls = write ? 1 + 2 * pair : 2 * pair;
      if (long_wait_two_classes && (count / 2) % 2 == 1) cls += NumClasses / 2;
      addr = base + addr_t'(BlockBytes) * addr_t'(count % ((RegionBytes / 2) / BlockBytes));
    end
    if (write) addr += addr_t'(RegionBytes / 2);

    if (queued < LongWaitQueued) begin
      txn = make_txn(0, port, write ? KindWrite : KindRead, id, addr,
                     port == 0 ? 0 : LinesPerBlock - 1, 6, BurstIncr, cls);
      if (!write || lines_free(txn)) begin
        submit(txn);
        if (write) writes++;
        else reads++;
        if (port != 0) n++;
      end
    end
    if (port == 0) n++;
    @(posedge clk);
  end
endtask

// One window of slow_measure, with the mean queued pieces of every port
task automatic long_wait_window(string phase, output real others, output real own,
                                output logic [NumClasses-1:0] silent);
  string queued = "";

  long_wait_queued_sum = '{default: 0};
  long_wait_samples = 0;
  long_wait_sampling = 1;
  slow_measure(LongWaitWindow, others, own, silent);
  long_wait_sampling = 0;
  for (int port = 0; port < NumPorts; port++)
    queued = {queued, $sformatf(" %.1f", real'(long_wait_queued_sum[port]) / real'(long_wait_samples))};
  $display("MEASURE isolation_long_wait %s queued pieces of ports 0 to 3%s", phase, queued);
endtask

task automatic long_wait_check(string phase, real rate, real reference, real own,
                               logic [NumClasses-1:0] silent);
  real share = reference == 0.0 ? 0.0 : rate / reference;

  $display("MEASURE isolation_long_wait %s ports 1 to 3 %.2f bytes per cycle, %.2f before the stall, share %.3f floor %.2f, port 0 reads %.2f",
           phase, rate, reference, share, LongWaitShareFloor, own);
  if (share < LongWaitShareFloor)
    tb_error($sformatf("%s: ports 1 to 3 moved %.2f bytes per cycle, %.2f before the stall (share %.3f)",
                       phase, rate, reference, share));
  // With two classes per ID an ID that drains during the held phase can
  // come back in its other class, so a class may go quiet and only the
  // bytes are checked
  if (!long_wait_two_classes && (silent & LongWaitOtherClasses) != '0)
    tb_error($sformatf("%s: classes %b of ports 1 to 3 sent nothing in %0d cycles", phase,
                       silent & LongWaitOtherClasses, LongWaitWindow));
  if (own == 0.0) tb_error($sformatf("%s: port 0 read nothing", phase));
endtask

// Port 0 reads alone, then writes as well with B held for good, and after
// its deferral B is released and port 0 goes back to reads. Ports 1 to 3
// must keep the isolation floor of their bytes per cycle before the stall
// once port 0's held heads have been deferred, and again once port 0's
// write list has emptied and its writes have completed.
task automatic test_isolation_long_wait();
  int unsigned port_wait = LongWaitPortWait;
  longint unsigned held_at;
  longint unsigned busy_at;
  longint unsigned released_at;
  longint unsigned emptied_at;
  longint unsigned done_at;
  longint unsigned reads_empty_at;
  longint unsigned deferrals_start;
  longint unsigned deferrals_busy;
  longint unsigned deferrals_end;
  logic [NumClasses-1:0] silent;
  real reference;
  real own_reference;
  real stalled;
  real own_stalled;
  real released;
  real own_released;

  void'($value$plusargs("PORT_WAIT=%d", port_wait));
  long_wait_two_classes = $test$plusargs("LONG_WAIT_TWO_CLASSES");
  iso_setup();
  mem_latency[1] = LongWaitMemLatency;
  mem_jitter[1] = LongWaitMemJitter;
  mem_stall_percent[1] = 0;
  wait_link_up();
  csr_write(0, RegPortWait, 32'(port_wait));
  csr_expect(0, RegPortWait, 32'(port_wait), "PORT_WAIT");
  iso_deferrals(deferrals_start);

  // Reads alone on port 0
  long_wait_on = 1;
  for (int port = 0; port < NumPorts; port++) begin
    fork
      automatic int p = port;
      long_wait_source(p);
    join_none
  end
  wait_cycles(LongWaitSettleCycles);
  long_wait_window("before the stall", reference, own_reference, silent);
  $display("MEASURE isolation_long_wait PORT_WAIT %0d %s IDs, before the stall ports 1 to 3 %.2f bytes per cycle, port 0 reads %.2f",
           port_wait, long_wait_two_classes ? "two-class" : "one-class", reference, own_reference);
  if (!long_wait_two_classes && (silent & LongWaitOtherClasses) != '0)
    tb_error($sformatf("classes %b of ports 1 to 3 sent nothing before the stall",
                       silent & LongWaitOtherClasses));

  // B held for good. Port 0 fills its write tags first and its held heads
  // then wait PORT_WAIT counted cycles, so we allow twice PORT_WAIT.
  held_at = cycle;
  hold_channel(0, KindWrite, 1);
  long_wait_writes_on = 1;
  iso_wait_list(0, KindWrite, 1, 2 * int'(port_wait) + LongWaitSettleCycles, busy_at);
  if (busy_at == 0) begin
    tb_error($sformatf("port 0's write list not busy %0d cycles after B was held",
                       2 * port_wait + LongWaitSettleCycles));
  end else begin
    wait_cycles(LongWaitSettleCycles);
    iso_deferrals(deferrals_busy);
    long_wait_window("stalled", stalled, own_stalled, silent);
    $display("MEASURE isolation_long_wait PORT_WAIT %0d write list busy %0d cycles after B was held, %0d deferrals %0d cycles later",
             port_wait, busy_at - held_at, deferrals_busy - deferrals_start, LongWaitSettleCycles);
    long_wait_check("stalled", stalled, reference, own_stalled, silent);
  end

  // B released and port 0 back to reads alone
  long_wait_writes_on = 0;
  released_at = cycle;
  hold_channel(0, KindWrite, 0);
  iso_wait_list(0, KindWrite, 0, LongWaitReturnLimit, emptied_at);
  iso_wait_list(0, KindRead, 0, LongWaitReturnLimit, reads_empty_at);
  done_at = 0;
  while (cycle < released_at + LongWaitReturnLimit && !hung()) begin
    if (port_kind_outstanding(0, KindWrite) == 0) begin
      done_at = cycle;
      break;
    end
    @(posedge clk);
  end
  iso_deferrals(deferrals_end);
  if (emptied_at == 0 || reads_empty_at == 0 || done_at == 0) begin
    tb_error($sformatf("port 0 not back to reads alone %0d cycles after B was released (lists %0d %0d, writes %0d)",
                       LongWaitReturnLimit, emptied_at, reads_empty_at, done_at));
  end else begin
    $display("MEASURE isolation_long_wait PORT_WAIT %0d write list empty %0d and writes done %0d cycles after B was released, %0d deferrals in all",
             port_wait, emptied_at - released_at, done_at - released_at, deferrals_end - deferrals_start);
    wait_cycles(LongWaitSettleCycles);
    long_wait_window("released", released, own_released, silent);
    long_wait_check("released", released, reference, own_released, silent);

    // The case is covered once both windows have been measured, whatever their shares
    if (busy_at != 0) begin
      string point;
      point = $sformatf("isolation_long_wait_%0d", port_wait);
      if (long_wait_two_classes) point = {point, "_two_classes"};
      cover_hit(point);
    end
  end

  long_wait_on = 0;
  wait_drain();
  iso_expect_idle("after the traffic drained");
endtask

initial begin
  wait (test_started);
  if (test_name == "isolation_long_wait") begin
    test_matches++;
    test_isolation_long_wait();
    test_done = 1;
  end
end
