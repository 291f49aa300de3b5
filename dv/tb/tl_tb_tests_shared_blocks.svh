// Port isolation while the other ports' writes compete for the shared blocks

localparam int unsigned SharedQueued = 6;
localparam int unsigned SharedMemLatency = 10;
localparam int unsigned SharedMemJitter = 50;
localparam int unsigned SharedSettleCycles = 3000;
localparam int unsigned SharedReferenceWindow = 15000;
localparam int unsigned SharedStallSettle = 6000;
localparam int unsigned SharedWindow = 15000;
localparam int unsigned SharedOtherClasses = 4;
localparam logic [ApbDataWidth-1:0] SharedGroups = 32'h3322_1100;
localparam logic [ApbDataWidth-1:0] SharedCcCtrl = (32'd1 << 4) | 32'(CcClass);

// Port 0's 64-byte writes stop at its 32 blocks with B held, and every one
// of them waits in the request queue
localparam int unsigned SharedDeferredWrites = 32;

bit shared_sources_on;
bit shared_writes_on;

// Ports 1 to 3 keep six 256-byte bursts waiting at their masters, reads and
// writes in turn, with the QoS stepping through 0 to 7 from one burst to the
// next. Reads take the even QoS values on IDs 4 and 6 and writes the odd ones
// on IDs 1 and 3. None of these IDs drains, so each keeps the class of its
// first burst: 0 and 2 for reads, 1 and 3 for writes.
//
// Port 0 keeps six 64-byte reads waiting, classes in turn on IDs 8 to 15,
// and once shared_writes_on is set six 64-byte writes as well on IDs 0 to 7.
// Its two channels are fed apart, so its reads go on while AW is stopped.
task automatic shared_source(int port);
  int n = 0;
  int reads = 0;
  int writes = 0;
  int slots = (RegionBytes / 2) / BlockBytes;
  addr_t base = region_base(port);

  while (shared_sources_on && !hung()) begin
    bit write;
    bit room;
    int count;
    int qos;
    int id;
    addr_t addr;
    tl_txn txn;

    if (port == 0) begin
      write = n % 2 == 1 && shared_writes_on;
      room = (write ? aw_fifo[0][port].size() : ar_fifo[0][port].size()) < SharedQueued;
    end else begin
      write = (reads + writes) % 2 == 1;
      room = aw_fifo[0][port].size() + ar_fifo[0][port].size() < SharedQueued;
    end
    count = write ? writes : reads;

    if (port == 0) begin
      qos = count % NumClasses;
      id = write ? qos : NumClasses + qos;
      addr = base + addr_t'(LineBytes) * addr_t'(count % (2 * slots));
    end else begin
      qos = 2 * (count % (NumClasses / 2)) + (write ? 1 : 0);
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
    n++;
    @(posedge clk);
  end
endtask

// Bytes per cycle of each port over one slow_measure window, as numbers and as text
task automatic shared_measure(int cycles, output real others, output real own,
                              output logic [NumClasses-1:0] silent, output string ports,
                              output real rates[NumPorts]);
  longint unsigned start[NumPorts];
  for (int port = 0; port < NumPorts; port++) start[port] = review_port_bytes(port, port);
  slow_measure(cycles, others, own, silent);
  ports = "";
  for (int port = 0; port < NumPorts; port++) begin
    rates[port] = real'(review_port_bytes(port, port) - start[port]) / real'(cycles);
    ports = {ports, $sformatf(" %.2f", rates[port])};
  end
endtask

// Port 0 reads beside ports 1 to 3 for the reference window, then writes as
// well with B held for good. Ports 1 to 3 are measured from 6,000 cycles
// into the stall. The strict case runs strict priority over four groups with
// congestion control per class and holds R instead.
task automatic test_isolation_shared_blocks(bit strict);
  string name = strict ? "isolation_shared_blocks_strict" : "isolation_shared_blocks";
  string list_name = strict ? "read" : "write";
  txn_kind_e held = strict ? KindRead : KindWrite;
  int unsigned errors = error_count;
  logic [ApbDataWidth-1:0] status;
  logic [NumClasses-1:0] silent;
  class_count_t deferrals_start;
  class_count_t deferrals_end;
  longint unsigned held_at;
  longint unsigned busy_at = 0;
  longint unsigned emptied;
  longint unsigned deferred;
  string per_class = "";
  string ports_reference;
  string ports_stalled;
  real port_rates[NumPorts];
  real reference;
  real own_reference;
  real stalled;
  real own_stalled;
  real share;

  iso_setup();
  mem_latency[1] = SharedMemLatency;
  mem_jitter[1] = SharedMemJitter;
  wait_link_up();
  csr_expect(0, RegPortWait, PortWaitReset, "PORT_WAIT after reset");
  if (strict) begin
    csr_write(0, RegGroup, SharedGroups);
    modes_set_mode(SchedStrict);
    csr_write(0, RegCcCtrl, SharedCcCtrl);
    csr_expect(0, RegCcCtrl, SharedCcCtrl, "CC_CTRL");
  end
  review_deferrals(deferrals_start);

  // Reference, port 0 reading
  shared_sources_on = 1;
  for (int port = 0; port < NumPorts; port++) begin
    fork
      automatic int p = port;
      shared_source(p);
    join_none
  end
  wait_cycles(SharedSettleCycles);
  shared_measure(SharedReferenceWindow, reference, own_reference, silent, ports_reference,
                 port_rates);
  if (silent[SharedOtherClasses-1:0] != '0)
    tb_error($sformatf("classes %b of ports 1 to 3 sent nothing before the stall", silent));

  // Stall
  held_at = cycle;
  hold_channel(0, held, 1);
  shared_writes_on = 1;
  iso_wait_list(0, held, 1, SharedStallSettle, busy_at);
  while (cycle < held_at + SharedStallSettle) @(posedge clk);
  shared_measure(SharedWindow, stalled, own_stalled, silent, ports_stalled, port_rates);
  csr_read(0, RegDeferStatus, status);
  review_deferrals(deferrals_end);
  deferred = review_sum(deferrals_end) - review_sum(deferrals_start);
  for (int cls = 0; cls < NumClasses; cls++)
    per_class = {per_class, $sformatf(" %0d", counter_delta(deferrals_end[cls], deferrals_start[cls]))};
  share = reference == 0.0 ? 0.0 : stalled / reference;

  $display("MEASURE %s %s list busy %0d cycles after %s was held, DEFER_STATUS %h, %0d deferrals, per class%s",
           name, list_name, busy_at == 0 ? 0 : busy_at - held_at, channel_name(held), status, deferred,
           per_class);
  $display("MEASURE %s ports 1 to 3 %.2f bytes per cycle, %.2f before the stall, share %.3f floor %.2f",
           name, stalled, reference, share, IsoShareTarget);
  $display("MEASURE %s ports 0 to 3%s bytes per cycle, before the stall%s", name, ports_stalled,
           ports_reference);

  if (share < IsoShareTarget)
    tb_error($sformatf("ports 1 to 3 moved %.2f bytes per cycle from %0d cycles into port 0's stall, %.2f before",
                       stalled, SharedStallSettle, reference));
  if (silent[SharedOtherClasses-1:0] != '0)
    tb_error($sformatf("classes %b of ports 1 to 3 sent nothing in %0d cycles of the stall", silent,
                       SharedWindow));

  // With B held port 0 fills its write tags and then its block cap, so the
  // write list is busy within PORT_WAIT of the held heads and ends up with
  // every write the port has queued, while its reads go on. In the strict
  // case the groups of ports 1 to 3 come first and port 0's low groups are
  // served by the watchdog alone, so port 0 may not reach its caps at all
  // and no deferral is asked for there.
  if (!strict) begin
    if (own_stalled == 0.0) tb_error("port 0 read nothing with B held");
    if (busy_at == 0)
      tb_error($sformatf("port 0's write list not busy %0d cycles after B was held", SharedStallSettle));
    if (status != 32'(1) << defer_bit(0, held))
      tb_error($sformatf("DEFER_STATUS %h during the stall, expected only port 0's write list busy", status));
    if (deferred != SharedDeferredWrites)
      tb_error($sformatf("%0d writes of port 0 deferred during the stall, %0d expected at its block cap",
                         deferred, SharedDeferredWrites));
  end

  // Release and drain
  shared_sources_on = 0;
  hold_channel(0, held, 0);
  iso_wait_list(0, held, 0, IsoDrainLimit, emptied);
  if (emptied == 0)
    tb_error($sformatf("port 0's %s list not seen empty after %s was released", list_name, channel_name(held)));
  wait_drain();
  iso_expect_idle("after the traffic drained");
  if (error_count == errors) cover_hit(name);
endtask

initial begin
  wait (test_started);
  if (test_name == "isolation_shared_blocks" || test_name == "isolation_shared_blocks_strict") begin
    test_matches++;
    test_isolation_shared_blocks(test_name == "isolation_shared_blocks_strict");
    test_done = 1;
  end
end
