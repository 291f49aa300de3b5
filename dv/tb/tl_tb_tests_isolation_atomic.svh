// Port isolation: an atomic at the front of a port list, returned past its class's cap

// Port 0 sends its reads and its atomic in one class, kept under a max-rate
// cap, and the atomic must return as soon as its write tag is back, whatever
// the class's bucket. Ports 1 and 2 keep their lists busy on their own
// classes.
localparam int unsigned FrontClass = 5;
localparam int unsigned FrontWriteClass = 6;
localparam int unsigned FrontProbeWrites = 8;
localparam int unsigned FrontRate = 32;
localparam int unsigned FrontPortWait = 256;
localparam int unsigned FrontAtomicId = 14;
localparam int unsigned FrontWriteId = 13;
localparam int unsigned FrontReads = NumIds - 1;
localparam int unsigned FrontReleaseAfter = FrontReads - 2;
localparam logic [NumClasses-1:0] FrontOtherClasses = 8'b0000_0111;

// The atomic's address lies in a region of its own, so the flit monitor
// counts it apart from port 0's reads
localparam int unsigned FrontAtomicRegion = NumPorts + 1;

// Timing
localparam int unsigned FrontReference = 4000;

// The atomic's class has no deficit when it arrives, and a held class short
// of deficit ages its port only once the watchdog has expired it
localparam int unsigned FrontDeferLimit = AllListsWdThreshold + FrontPortWait + ReviewPollMargin;
localparam int unsigned FrontWireLimit = 4000;
localparam int unsigned FrontWriteWait = 1000;
// From B taken to the atomic on the wire: the write tag's release, the
// tracker's registered level, the load, the grant and the packer
localparam int unsigned FrontAfterRelease = 64;
localparam int unsigned FrontReturnLimit = 4000;
localparam int unsigned FrontServiceGap = 1024;
localparam int unsigned FrontServiceWindow = 4000;
localparam int unsigned FrontLoadable = 2;

// ---------------------------------------------------------------------
// Observers
// ---------------------------------------------------------------------

// Cycles in which requests of class 5 appeared on the wire from endpoint 0,
// for port 0's region and for the atomic's region
longint unsigned front_read_seen;
longint unsigned front_read_count;
longint unsigned front_atomic_seen;
longint unsigned front_read_before;
longint unsigned front_read_at_atomic;
longint unsigned front_read_message;
longint unsigned front_atomic_message;

always @(posedge clk) begin
  if (u_flits.region_class_messages[0][1][FrontClass] != front_read_count) begin
    front_read_count = u_flits.region_class_messages[0][1][FrontClass];
    front_read_seen = cycle;
  end
  if (front_atomic_seen == 0 && u_flits.region_class_messages[0][FrontAtomicRegion][FrontClass] != 0) begin
    front_atomic_seen = cycle;
    front_read_before = front_read_seen;
    front_read_at_atomic = front_read_count;
    front_read_message = u_flits.region_class_last[0][1][FrontClass];
    front_atomic_message = u_flits.region_class_last[0][FrontAtomicRegion][FrontClass];
  end
end

// Longest time port 3 went without an R beat or a B while it had requests
// outstanding, over the cycles in which front_gaps_on is set
bit front_gaps_on;
longint unsigned front_service_seen;
longint unsigned front_service_gap;

always @(posedge clk) begin
  if (!front_gaps_on || port_outstanding(0, 3) == 0 || (s_rvalid[0][3] && s_rready[0][3]) ||
      (s_bvalid[0][3] && s_bready[0][3]))
    front_service_seen = cycle;
  else if (cycle - front_service_seen > front_service_gap)
    front_service_gap = cycle - front_service_seen;
end

// ---------------------------------------------------------------------
// Helpers
// ---------------------------------------------------------------------

function automatic longint unsigned front_longest(txn_kind_e kind);
  longint unsigned longest = 0;
  for (int port = 1; port < NumPorts; port++)
    for (int i = 0; i < review_txns[port].size(); i++) begin
      tl_txn txn = review_txns[port][i];
      if (txn.kind != kind || txn.done_cycle == 0) continue;
      if (txn.done_cycle - txn.issue_cycle > longest) longest = txn.done_cycle - txn.issue_cycle;
    end
  return longest;
endfunction

task automatic front_others(bit on);
  for (int port = 1; port < NumPorts; port++) begin
    if (on) begin
      review_start(port, KindRead, LinesPerBlock, IsoOthersOutstanding, FrontOtherClasses);
      review_start(port, KindWrite, LinesPerBlock, IsoOthersOutstanding, FrontOtherClasses);
    end else begin
      review_busy_on[port] = '{0, 0};
    end
  end
  if (!on) wait_cycles(2);
endtask

// One-beat writes of port 0 on one ID, each sent only after the one
// before has gone on the wire. Stops at the first write that is not sent.
task automatic front_writes(int count, output int sent);
  sent = 0;
  for (int n = 0; n < count && !hung(); n++) begin
    longint unsigned wire_count = u_flits.region_class_messages[0][1][FrontWriteClass];
    longint unsigned limit;
    tl_txn txn = make_txn(0, 0, KindWrite, FrontWriteId,
                          region_base(0) + addr_t'(RegionBytes / 2) + addr_t'(LineBytes * n), 0, 6, BurstIncr,
                          FrontWriteClass);
    submit(txn);
    while (txn.accept_cycle == 0 && !hung()) @(posedge clk);
    limit = cycle + FrontWriteWait;
    while (u_flits.region_class_messages[0][1][FrontWriteClass] == wire_count && cycle < limit) @(posedge clk);
    if (u_flits.region_class_messages[0][1][FrontWriteClass] == wire_count) break;
    sent++;
    wait_cycles(FrontWriteWait);
  end
endtask

// ---------------------------------------------------------------------
// The test
// ---------------------------------------------------------------------

task automatic test_isolation_atomic_front();
  class_count_t deferrals_start;
  class_count_t deferrals_end;
  longint unsigned turn_cycles[2];
  longint unsigned busy_at;
  longint unsigned deferred_at;
  longint unsigned reads_before;
  longint unsigned released;
  longint unsigned emptied[2];
  longint unsigned limit;
  logic [ApbDataWidth-1:0] status;
  int reads_sent;
  int lists[2];
  txn_kind_e kinds[2];
  int ports[2];
  int writes_taken;
  int writes_sent;
  tl_txn atomic;

  iso_setup();
  wait_link_up();
  csr_write(0, RegPortWait, 32'(FrontPortWait));
  csr_expect(0, RegPortWait, 32'(FrontPortWait), "PORT_WAIT");
  csr_write(0, RegPortLimit, (32'(1) << 16) | 32'(IsoWriteTagCap));
  csr_write(0, RegRate + 12'(4 * FrontClass), 32'(FrontRate) << 16);
  review_apply_sched();

  // Latencies with no port stalled
  review_recording = 1;
  front_others(1);
  wait_cycles(FrontReference);
  front_others(0);
  wait_drain();
  review_recording = 0;
  turn_cycles[0] = front_longest(KindRead);
  turn_cycles[1] = front_longest(KindWrite);

  // Ports 1 and 2 stall with their lists busy, port 1 on B and port 2 on R
  review_deferrals(deferrals_start);
  ports = '{1, 2};
  kinds = '{KindWrite, KindRead};
  foreach (ports[i]) begin
    lists[i] = defer_bit(ports[i], kinds[i]);
    hold_channel(ports[i], kinds[i], 1);
    all_lists_on[ports[i]][kind_index(kinds[i])] = 1;
    fork
      automatic int p = ports[i];
      automatic txn_kind_e k = kinds[i];
      all_lists_source(p, k, 1);
    join_none
  end
  foreach (ports[i]) iso_wait_stopped(ports[i], kinds[i]);
  foreach (ports[i]) begin
    iso_wait_list(ports[i], kinds[i], 1, ReviewListLimit, busy_at);
    if (busy_at == 0)
      tb_error($sformatf("port %0d: %s list not busy with %s held", ports[i],
                         kinds[i] == KindRead ? "read" : "write", channel_name(kinds[i])));
  end
  foreach (ports[i]) all_lists_on[ports[i]] = '{0, 0};

  // Port 0 holds R and B with one write tag. The B path keeps some writes
  // whose tags have already come back, so we first count the writes the
  // port takes before one is held, and then send that many ahead of the
  // atomic, which is then the first held head of the port.
  hold_channel(0, KindRead, 1);
  hold_channel(0, KindWrite, 1);
  front_writes(FrontProbeWrites, writes_taken);
  if (writes_taken == FrontProbeWrites)
    tb_error($sformatf("port 0 took %0d writes with B held and one write tag", writes_taken));
  hold_channel(0, KindWrite, 0);
  while (port_kind_outstanding(0, KindWrite) != 0 && !hung()) @(posedge clk);
  iso_wait_list(0, KindWrite, 0, FrontReturnLimit, busy_at);
  if (busy_at == 0) tb_error("port 0: write list not empty after the writes drained");
  hold_channel(0, KindWrite, 1);
  front_writes(writes_taken, writes_sent);
  if (writes_sent != writes_taken)
    tb_error($sformatf("port 0 took %0d writes with B held, %0d before", writes_sent, writes_taken));
  tb_info($sformatf("port 0 takes %0d writes with B held and one write tag", writes_taken));

  atomic = make_atomic(0, 0, FrontAtomicId, region_base(FrontAtomicRegion - 1) + addr_t'(8), AtopSwap, 3,
                       FrontClass);
  submit(atomic);
  while (atomic.accept_cycle == 0 && !hung()) @(posedge clk);
  review_wait_deferrals(FrontClass, deferrals_start[FrontClass] + 1, cycle + FrontDeferLimit, deferred_at);
  $display("MEASURE isolation_atomic_front atomic deferred %0d cycles after its AW, limit %0d",
           deferred_at == 0 ? 0 : deferred_at - atomic.accept_cycle, FrontDeferLimit);
  iso_wait_list(0, KindWrite, 1, ReviewListLimit, busy_at);
  csr_read(0, RegDeferStatus, status);
  if (deferred_at == 0 || busy_at == 0)
    tb_error($sformatf("port 0: atomic not deferred within %0d cycles of its AW (DEFER_STATUS %h)",
                       FrontDeferLimit, status));
  else if (status[DeferReturnedBit])
    tb_error($sformatf("port 0: returned register busy with the write tag still held (DEFER_STATUS %h)",
                       status));

  // 256-byte reads on the other 15 IDs, so every one streams and the
  // port's streaming buffer holds 60 lines once all are granted
  reads_before = front_read_count;
  for (int n = 0; n < FrontReads; n++) begin
    int id = n < FrontAtomicId ? n : n + 1;
    tl_txn txn = make_txn(0, 0, KindRead, id, region_base(0) + addr_t'(BlockBytes * n), LinesPerBlock - 1, 6,
                          BurstIncr, FrontClass);
    submit(txn);
  end

  // The write tag comes back while the class is over its cap, and the
  // atomic must return at once, past the cap
  limit = cycle + FrontWireLimit * FrontReads;
  while (front_read_count - reads_before < FrontReleaseAfter && cycle < limit && !hung()) @(posedge clk);
  if (front_read_count - reads_before < FrontReleaseAfter)
    tb_error($sformatf("port 0 sent %0d of %0d reads", front_read_count - reads_before, FrontReleaseAfter));
  released = cycle;
  hold_channel(0, KindWrite, 0);
  limit = cycle + FrontWireLimit;
  while (front_atomic_seen == 0 && cycle < limit && !hung()) @(posedge clk);
  reads_sent = int'(front_read_at_atomic - reads_before);

  $display("MEASURE isolation_atomic_front atomic sent %0d cycles after B was released, %0d cycles and %0d messages after the read before it, %0d streaming lines of port 0 taken",
           front_atomic_seen == 0 ? 0 : front_atomic_seen - released,
           front_atomic_seen == 0 ? 0 : front_atomic_seen - front_read_before,
           front_atomic_seen == 0 ? 0 : front_atomic_message - front_read_message,
           front_atomic_seen == 0 ? 0 : LinesPerBlock * reads_sent);
  if (front_atomic_seen == 0) begin
    tb_error($sformatf("port 0: atomic not sent within %0d cycles after its write tag came back, R held",
                       FrontWireLimit));
  end else if (front_atomic_seen - released > FrontAfterRelease) begin
    tb_error($sformatf("port 0: atomic sent %0d cycles after its write tag came back, limit %0d",
                       front_atomic_seen - released, FrontAfterRelease));
  end else if (reads_sent < int'(FrontReleaseAfter)) begin
    tb_error($sformatf("port 0: %0d reads sent when the atomic went, expected at least %0d", reads_sent,
                       FrontReleaseAfter));
  end else begin
    cover_hit("isolation_atomic_front_past_cap");
  end

  // The atomic's B with R still held, and port 0's write list empty
  limit = cycle + FrontReturnLimit;
  while (!atomic.b_seen && cycle < limit && !hung()) @(posedge clk);
  if (!atomic.b_seen)
    tb_error($sformatf("%s: no B within %0d cycles with R held", atomic.describe(), FrontReturnLimit));
  iso_wait_list(0, KindWrite, 0, FrontReturnLimit, busy_at);
  csr_read(0, RegDeferStatus, status);
  if (busy_at == 0 || status[DeferReturnedBit])
    tb_error($sformatf("port 0: write list or returned register still busy (DEFER_STATUS %h)", status));

  // Ports 1 and 2 are released with R of port 0 still held, and port 3 runs
  front_service_gap = 0;
  front_gaps_on = 1;
  review_start(3, KindRead, LinesPerBlock, IsoOthersOutstanding, FrontOtherClasses);
  review_start(3, KindWrite, LinesPerBlock, IsoOthersOutstanding, FrontOtherClasses);
  released = cycle;
  foreach (ports[i]) hold_channel(ports[i], kinds[i], 0);
  emptied = '{0, 0};
  limit = cycle + IsoDrainLimit;
  while ((emptied[0] == 0 || emptied[1] == 0) && cycle < limit && !hung()) begin
    csr_read(0, RegDeferStatus, status);
    foreach (lists[i]) if (emptied[i] == 0 && !status[lists[i]]) emptied[i] = cycle;
    wait_cycles(IsoPollCycles);
  end
  review_deferrals(deferrals_end);

  foreach (ports[i]) begin
    int cls = list_class(ports[i], kinds[i]);
    int cap = kinds[i] == KindRead ? IsoLineCap : IsoWriteTagCap;
    longint unsigned n = counter_delta(deferrals_end[cls], deferrals_start[cls]);
    int units = iso_units(ports[i], kinds[i], released, emptied[i] == 0 ? cycle : emptied[i]);
    int turns = (units + cap - 1) / cap;
    longint unsigned turn = turn_cycles[kind_index(kinds[i])] + IsoLargestBeats;
    longint unsigned bound = 2 * FrontLoadable * (n + 1) + longint'(turns) * turn;
    $display("MEASURE isolation_atomic_front port %0d %s list cycles %0d bound %0d n %0d units %0d turns %0d turn %0d",
             ports[i], kinds[i] == KindRead ? "read" : "write", emptied[i] == 0 ? 0 : emptied[i] - released, bound,
             n, units, turns, turn);
    if (n == 0) tb_error($sformatf("port %0d: nothing deferred", ports[i]));
    if (emptied[i] == 0)
      tb_error($sformatf("port %0d: list not empty %0d cycles after the release, port 0's R held", ports[i],
                         IsoDrainLimit));
    else if (emptied[i] - released > bound)
      tb_error($sformatf("port %0d: list empty %0d cycles after the release, bound %0d", ports[i],
                         emptied[i] - released, bound));
  end

  wait_cycles(FrontServiceWindow);
  front_gaps_on = 0;
  $display("MEASURE isolation_atomic_front port 3 longest wait for a response %0d cycles, limit %0d",
           front_service_gap, FrontServiceGap);
  if (front_service_gap > FrontServiceGap)
    tb_error($sformatf("port 3 waited %0d cycles for a response with port 0's R held", front_service_gap));

  // Everything drains once port 0 takes R
  review_stop_all();
  hold_channel(0, KindRead, 0);
  wait_drain();
  iso_expect_idle("after the traffic drained");
  review_deferrals(deferrals_end);
  if (counter_delta(deferrals_end[FrontClass], deferrals_start[FrontClass]) != 1)
    tb_error($sformatf("DEFERRALS[%0d] rose by %0d, only the atomic may be deferred", FrontClass,
                       counter_delta(deferrals_end[FrontClass], deferrals_start[FrontClass])));
endtask

initial begin
  wait (test_started);
  if (test_name == "isolation_atomic_front") begin
    test_matches++;
    test_isolation_atomic_front();
    test_done = 1;
  end
end
