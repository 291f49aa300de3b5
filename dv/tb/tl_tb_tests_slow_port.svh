// Port isolation with B held for good at a PORT_WAIT above its reset value

localparam int unsigned SlowQueued = 6;
localparam int unsigned SlowReadsOnlyCycles = 18000;
localparam int unsigned SlowSettleCycles = 3000;
localparam int unsigned SlowReferenceWindow = 10000;
localparam int unsigned SlowWindow = 20000;
localparam int unsigned SlowPortWait = 4096;
localparam real SlowShareFloor = 0.90;

bit slow_sources_on;
bit slow_writes_on;
bit slow_mixed_ids;

// Reads and writes in turn, each kept at six bursts waiting on its address
// channel. A kind whose channel already holds six is passed over, so port 0
// keeps reading once its AW has stopped. Ports 1 to 3 send 256-byte bursts
// with the class stepping through all eight, writes on IDs 0 to 3 (classes
// 0, 2, 4 and 6) and reads on IDs 4 to 7 (classes 1, 3, 5 and 7). Port 0
// sends 64-byte bursts of every class, reads on IDs 0 to 7 and writes on
// IDs 8 to 15, and writes only while slow_writes_on is set.
//
// Every ID keeps one class. An ID that carried two QoS values would stay in
// the class of its outstanding requests and take the other one whenever it
// drained, so the other ports' class mix, and with it their share of the
// DRR rounds, would drift during the run with or without a stalled port.
// +SLOW_MIXED_IDS runs that traffic on purpose: ID k of ports 1 to 3 then
// carries classes k and k + 4.
task automatic slow_source(int port);
  int n = 0;
  int reads = 0;
  int writes = 0;
  int slots = (RegionBytes / 2) / BlockBytes;
  addr_t base = region_base(port);

  while (slow_sources_on && !hung()) begin
    bit write = n % 2 == 0 && (port != 0 || slow_writes_on);
    int count = write ? writes : reads;
    int queued = write ? aw_fifo[0][port].size() : ar_fifo[0][port].size();
    int cls = port == 0 ? count % NumClasses : n % NumClasses;
    int id;
    addr_t addr;
    tl_txn txn;

    if (port == 0) begin
      id = write ? NumClasses + cls : cls;
      addr = base + addr_t'(LineBytes) * addr_t'(count % (2 * slots));
    end else begin
      if (slow_mixed_ids) id = (write ? 0 : NumClasses / 2) + cls % (NumClasses / 2);
      else id = write ? cls / 2 : NumClasses / 2 + cls / 2;
      addr = base + addr_t'(BlockBytes) * addr_t'(count % slots);
    end
    if (write) addr += addr_t'(RegionBytes / 2);

    if (queued < SlowQueued) begin
      txn = make_txn(0, port, write ? KindWrite : KindRead, id, addr,
                     port == 0 ? 0 : LinesPerBlock - 1, 6, BurstIncr, cls);
      if (!write || lines_free(txn)) begin
        submit(txn);
        if (write) writes++;
        else reads++;
      end
    end
    n++;
    @(posedge clk);
  end
endtask

// Bytes per cycle handed to ports 1 to 3 and to port 0 over one window, and
// the classes of ports 1 to 3 that sent nothing on the wire in it
task automatic slow_measure(int cycles, output real others, output real own,
                            output logic [NumClasses-1:0] silent);
  longint unsigned others_start = review_port_bytes(1, NumPorts - 1);
  longint unsigned own_start = review_port_bytes(0, 0);
  longint unsigned sent_start[NumClasses];

  for (int cls = 0; cls < NumClasses; cls++) begin
    sent_start[cls] = 0;
    for (int port = 1; port < NumPorts; port++) sent_start[cls] += review_sent(port, cls);
  end
  wait_cycles(cycles);
  others = real'(review_port_bytes(1, NumPorts - 1) - others_start) / real'(cycles);
  own = real'(review_port_bytes(0, 0) - own_start) / real'(cycles);
  for (int cls = 0; cls < NumClasses; cls++) begin
    longint unsigned sent = 0;
    for (int port = 1; port < NumPorts; port++) sent += review_sent(port, cls);
    silent[cls] = sent == sent_start[cls];
  end
endtask

// Port 0 reads for 18,000 cycles and then writes as well with B held for
// good. Once its write list is busy, ports 1 to 3 must keep the isolation
// figure of their bytes per cycle before the stall, in every class, and
// port 0 must keep reading.
task automatic test_isolation_b_long_wait();
  int unsigned port_wait = SlowPortWait;
  int unsigned errors = error_count;
  longint unsigned held_at;
  longint unsigned busy_at;
  longint unsigned emptied;
  longint unsigned deferrals_start;
  longint unsigned deferrals_end;
  logic [NumClasses-1:0] silent;
  real reference;
  real own_reference;
  real stalled;
  real own_stalled;
  real share;

  void'($value$plusargs("PORT_WAIT=%d", port_wait));
  slow_mixed_ids = $test$plusargs("SLOW_MIXED_IDS");
  iso_setup();
  wait_link_up();
  csr_write(0, RegPortWait, 32'(port_wait));
  csr_expect(0, RegPortWait, 32'(port_wait), "PORT_WAIT");
  iso_deferrals(deferrals_start);

  slow_sources_on = 1;
  for (int port = 0; port < NumPorts; port++) begin
    fork
      automatic int p = port;
      slow_source(p);
    join_none
  end
  wait_cycles(SlowSettleCycles);
  slow_measure(SlowReferenceWindow, reference, own_reference, silent);
  wait_cycles(SlowReadsOnlyCycles - SlowSettleCycles - SlowReferenceWindow);

  // A held head waits up to PORT_WAIT counted cycles and the port first
  // fills its 32 write tags, so the list turns busy within twice PORT_WAIT
  held_at = cycle;
  hold_channel(0, KindWrite, 1);
  slow_writes_on = 1;
  iso_wait_list(0, KindWrite, 1, 2 * int'(port_wait) + SlowSettleCycles, busy_at);
  if (busy_at == 0) begin
    tb_error($sformatf("port 0's write list not busy %0d cycles after B was held",
                       2 * port_wait + SlowSettleCycles));
  end else begin
    wait_cycles(SlowSettleCycles);
    slow_measure(SlowWindow, stalled, own_stalled, silent);
    iso_deferrals(deferrals_end);
    share = reference == 0.0 ? 0.0 : stalled / reference;
    $display("MEASURE isolation_b_long_wait PORT_WAIT %0d write list busy %0d cycles after B was held, %0d deferrals",
             port_wait, busy_at - held_at, deferrals_end - deferrals_start);
    $display("MEASURE isolation_b_long_wait ports 1 to 3 %.2f bytes per cycle, %.2f before the stall, share %.3f floor %.2f, port 0 reads %.2f and %.2f before",
             stalled, reference, share, SlowShareFloor, own_stalled, own_reference);
    if (share < SlowShareFloor)
      tb_error($sformatf("ports 1 to 3 moved %.2f bytes per cycle after port 0's writes were deferred, %.2f before",
                         stalled, reference));
    // With two classes per ID every ID stays in the class it holds, so a
    // silent class is expected there and only the bytes are checked
    if (silent != '0 && !slow_mixed_ids)
      tb_error($sformatf("classes %b of ports 1 to 3 sent nothing in %0d cycles after the deferral", silent,
                         SlowWindow));
    if (own_stalled == 0.0) tb_error("port 0 read nothing with B held");
  end

  slow_sources_on = 0;
  hold_channel(0, KindWrite, 0);
  iso_wait_list(0, KindWrite, 0, IsoDrainLimit, emptied);
  if (emptied == 0) tb_error("port 0's write list not seen empty after B was released");
  wait_drain();
  iso_expect_idle("after the traffic drained");
  if (error_count == errors) cover_hit("isolation_b_long_wait");
endtask

initial begin
  wait (test_started);
  if (test_name == "isolation_b_long_wait") begin
    test_matches++;
    test_isolation_b_long_wait();
    test_done = 1;
  end
end
