// Top-level tests of per-peer congestion control

import tl_tb_peer_pkg::*;

// Switch marking every request, for runs of the older tests
initial begin
  if ($test$plusargs("SWITCH_MARK_ALL")) begin
    for (int inst = 0; inst < NumInst; inst++) switch_ce_peers[inst] = '1;
    switch_route_far = 1;
  end
end

// Every request the switch marked must come back with a marked response. The
// monitor counts requests before the switch and marks as the target sends them.
function automatic void switch_check();
  if (!$test$plusargs("SWITCH_MARK_ALL")) return;
  for (int dir = 0; dir < NumInst; dir++) begin
    longint unsigned requests = 0;
    longint unsigned marks = 0;
    for (int cls = 0; cls < NumClasses; cls++) begin
      requests += u_flits.class_messages[dir][cls];
      marks += u_flits.class_marks[1-dir][cls];
    end
    tb_info($sformatf("switch %0d->%0d: %0d requests, %0d marked, %0d marked responses", dir,
                      1 - dir, requests, switch_ce_count[dir], marks));
    if (switch_ce_count[dir] != longint'(requests))
      tb_error($sformatf("switch %0d->%0d: marked %0d of %0d requests", dir, 1 - dir,
                         switch_ce_count[dir], requests));
    if (marks != requests)
      tb_error($sformatf("switch %0d->%0d: %0d marked responses for %0d marked requests", dir,
                         1 - dir, marks, requests));
    if (requests != 0) cover_hit("switch_marked_all");
  end
endfunction

// ---------------------------------------------------------------------
// Peers, registers and the model
// ---------------------------------------------------------------------

localparam logic [ApbAddrWidth-1:0] RegPeerField = 12'h188;
localparam logic [ApbAddrWidth-1:0] RegCcPeerIndex = 12'h310;
localparam logic [ApbAddrWidth-1:0] RegCcPeerRate = 12'h314;
localparam int unsigned PeerRateValidBit = 16;
localparam int unsigned PeerBusyBit = 9;

localparam int unsigned CcModeClass = 1;
localparam int unsigned CcModePeer = 2;

// Addresses carry the node from bit 19 and the peer two bits higher, so
// peer p lives at p << 21 and the port regions below stay inside one node.
localparam int unsigned RoutedNodeLsb = 19;
localparam int unsigned RoutedPeerShift = 2;
localparam int unsigned RoutedPeerAddrShift = RoutedNodeLsb + RoutedPeerShift;

// A read-back may match the model up to this many epochs early or late,
// because the model visits every peer at the epoch boundary, and the design
// visits each peer in its own cycle of the epoch
localparam int unsigned RateSlackEpochs = 3;
localparam int unsigned PeerRatePolls = 40;

bit routed_streams_on;
int unsigned peer_rate_checks;

always @(posedge clk) begin
  for (int inst = 0; inst < NumInst; inst++)
    if (peer_model[inst] != null) peer_model[inst].advance(cycle);
end

function automatic addr_t routed_address(int peer, int port, int block);
  return (addr_t'(peer) << RoutedPeerAddrShift) |
      (region_base(port) + addr_t'(BlockBytes) * addr_t'(block % 1024));
endfunction

// Node and peer fields on both ends, and a switch that sends every request
// to the far target
task automatic routed_setup();
  switch_peer_shift = RoutedPeerShift;
  switch_route_far = 1;
  for (int inst = 0; inst < NumInst; inst++) switch_ce_peers[inst] = '0;
  clear_observations();
  wait_link_up();
  for (int inst = 0; inst < NumInst; inst++) begin
    csr_write(inst, RegNodeField, 32'(RoutedNodeLsb));
    csr_write(inst, RegPeerField, 32'(RoutedPeerShift));
  end
  csr_expect(0, RegPeerField, 32'(RoutedPeerShift), "PEER_FIELD");
endtask

// Register accesses of the tests below that run beside each other. A rate
// read writes CC_PEER_INDEX first, so it holds the bus of its instance.
semaphore peer_bus[NumInst];

initial for (int inst = 0; inst < NumInst; inst++) peer_bus[inst] = new(1);

task automatic peer_csr_read(int inst, logic [ApbAddrWidth-1:0] addr,
                             output logic [ApbDataWidth-1:0] data);
  peer_bus[inst].get();
  csr_read(inst, addr, data);
  peer_bus[inst].put();
endtask

task automatic read_peer_rate(int inst, int peer, output int unsigned rate,
                              output longint unsigned when);
  logic [ApbDataWidth-1:0] data = '0;
  peer_bus[inst].get();
  csr_write(inst, RegCcPeerIndex, 32'(peer));
  for (int poll = 0; poll < PeerRatePolls && !data[PeerRateValidBit]; poll++)
    csr_read(inst, RegCcPeerRate, data);
  when = cycle;
  peer_bus[inst].put();
  if (!data[PeerRateValidBit])
    tb_error($sformatf("apb %0d: CC_PEER_RATE of peer %0d not valid after %0d reads", inst, peer,
                       PeerRatePolls));
  rate = int'(data[RateWidth:0]);
endtask

// Epochs are counted from the visit of peer 0, found by the VALID bit
task automatic peer_sweep_origin(int inst, output longint unsigned origin);
  int unsigned rate;
  read_peer_rate(inst, 0, rate, origin);
endtask

// Per-peer mode with fresh model state, or another mode with no model
task automatic peer_cc_program(int inst, int unsigned mode, int unsigned shift,
                               int unsigned window, int unsigned period, int unsigned step,
                               int unsigned min_rate);
  longint unsigned origin;
  peer_model[inst] = null;
  peer_bus[inst].get();
  csr_write(inst, RegCcTiming, (32'(period) << 16) | 32'(window));
  csr_write(inst, RegCcStep, (32'(min_rate) << 16) | 32'(step));
  csr_write(inst, RegCcCtrl, (32'(shift) << 4) | 32'(mode));
  peer_bus[inst].put();
  if (mode != CcModePeer) return;
  peer_sweep_origin(inst, origin);
  peer_model[inst] = new();
  peer_model[inst].configure(shift, window, period, step, min_rate);
  peer_model[inst].width = link_width_e'(pcs_width[inst]);
  peer_model[inst].start(origin);
endtask

// A read-back that the model did not hold near the time of the read. The
// model is asked once it has run past the slack, since the design can be
// a little ahead of it.
task automatic check_peer_rate(int inst, int peer, output int unsigned rate);
  longint unsigned when;
  int unsigned value;
  read_peer_rate(inst, peer, rate, when);
  value = rate;
  peer_rate_checks++;
  fork
    begin
      tl_peer_model model = peer_model[inst];
      wait_cycles((RateSlackEpochs + 1) * EpochCycles);
      if (model != null && !model.rate_near(peer_t'(peer), when, value, RateSlackEpochs)) begin
        tb_error($sformatf("inst %0d peer %0d: rate %0d read back, model %0d (%0d cuts, %0d raises)",
                           inst, peer, value, model.rate_at(peer_t'(peer), when),
                           model.cuts[peer], model.raises[peer]));
        tb_info(model.describe(peer_t'(peer)));
      end
    end
  join_none
endtask

// Bytes of a peer from cycle first until now against the model's bound.
// The lower bound holds only while the peer is kept backlogged.
function automatic void check_peer_bytes(int inst, int peer, longint unsigned first,
                                         longint unsigned bytes, bit backlogged, string what);
  real allowed = peer_model[inst].bytes_allowed(peer_t'(peer), first, cycle,
                                                peer_largest_request[inst]);
  real fill = allowed - LevelCapBytes - OvershootGrants * peer_largest_request[inst];
  real least = fill - LevelCapBytes - peer_largest_request[inst] -
      2.0 * peer_model[inst].epoch_fill(peer_model[inst].rate_at(peer_t'(peer), first),
                                        peer_model[inst].epoch_of(first));
  if (allowed >= 1.0e12) return;
  $display("MEASURE %s inst %0d peer %0d bytes %0d fill %.0f cycles %0d", what, inst, peer, bytes,
           fill, cycle - first);
  if (real'(bytes) > allowed)
    tb_error($sformatf("%s: peer %0d took %0d bytes in %0d cycles, model allows %.0f", what, peer,
                       bytes, cycle - first, allowed));
  if (backlogged && real'(bytes) < least)
    tb_error($sformatf("%s: backlogged peer %0d took %0d bytes in %0d cycles, model fills %.0f",
                       what, peer, bytes, cycle - first, fill));
endfunction

// A peer's bytes in windows against the model, while its rate is below full
task automatic check_recovery_windows(int inst, int peer, int window, string what);
  while (routed_streams_on && !hung() && peer_model[inst] != null &&
         peer_model[inst].rate_at(peer_t'(peer), cycle) < RateOne) begin
    longint unsigned first = cycle;
    longint unsigned start = peer_bytes[inst][peer];
    tl_peer_model model = peer_model[inst];
    wait_cycles(window);
    if (peer_model[inst] == model)
      check_peer_bytes(inst, peer, first, peer_bytes[inst][peer] - start, 0, what);
  end
endtask

// Reads (and writes) to one peer from a range of IDs of one port, one every
// interval cycles while its ID has fewer than limit outstanding. A negative
// peer picks one of 16 peers by ID, peer = 16 * port + ID.
task automatic routed_stream(int inst, int port, int first_id, int ids, int peer, int interval,
                           int limit, int qos, int lines, bit with_writes);
  int n = 0;
  while (routed_streams_on && !hung()) begin
    int id = first_id + n % ids;
    int target = peer < 0 ? NumIds * port + id : peer;
    if (rst_n[inst] && id_outstanding(inst, port, id) < limit) begin
      txn_kind_e kind = with_writes && n % 2 == 1 ? KindWrite : KindRead;
      tl_txn txn = make_txn(inst, port, kind, id, routed_address(target, port, n), lines - 1, 6,
                            BurstIncr, qos);
      if (lines_free(txn)) submit(txn);
    end
    n++;
    wait_cycles(interval);
  end
endtask

task automatic wait_defer_clear(int inst, int limit);
  logic [ApbDataWidth-1:0] status = '1;
  longint unsigned deadline = cycle + limit;
  while (status != 0 && cycle < deadline) begin
    peer_csr_read(inst, RegDeferStatus, status);
    if (status != 0) wait_cycles(64);
  end
  if (status != 0)
    tb_error($sformatf("apb %0d: DEFER_STATUS %h after %0d cycles", inst, status, limit));
endtask

// Read-backs of one peer's rate about every interval cycles. Two reads are
// at most one step apart, which must be a cut by rate >> shift (not below
// the floor) or a rise by the step (not above full rate).
bit peer_sampling;
int unsigned sampled_cuts;
int unsigned sampled_raises;
int unsigned sampled_rate;

task automatic peer_rate_sampler(int inst, int peer, int interval);
  int unsigned last = 0;
  sampled_cuts = 0;
  sampled_raises = 0;
  sampled_rate = 0;
  while (peer_sampling && !hung()) begin
    int unsigned rate;
    int unsigned lower;
    tl_peer_model model = peer_model[inst];
    check_peer_rate(inst, peer, rate);
    lower = last - (last >> model.shift);
    if (lower < model.min_rate) lower = model.min_rate;
    if (last != 0 && rate != last) begin
      if (rate == lower && rate < last) sampled_cuts++;
      else if (rate == (last + model.step > RateOne ? RateOne : last + model.step)) sampled_raises++;
      else tb_error($sformatf("inst %0d peer %0d: rate went from %0d to %0d", inst, peer, last, rate));
    end
    last = rate;
    sampled_rate = rate;
    wait_cycles(interval);
  end
endtask

// Until the sampler and the model both show full rate
task automatic wait_peer_full(int inst, int peer, int limit);
  longint unsigned deadline = cycle + limit;
  while (cycle < deadline && !hung() &&
         !(sampled_rate == RateOne && peer_model[inst].rate_at(peer_t'(peer), cycle) == RateOne))
    @(posedge clk);
  if (sampled_rate != RateOne || peer_model[inst].rate_at(peer_t'(peer), cycle) != RateOne)
    tb_error($sformatf("inst %0d peer %0d: rate %0d, model %0d, %0d cycles after the marks", inst,
                       peer, sampled_rate, peer_model[inst].rate_at(peer_t'(peer), cycle), limit));
endtask

task automatic wait_class_full(int inst, int cls, int limit);
  logic [ApbDataWidth-1:0] data = '0;
  longint unsigned deadline = cycle + limit;
  while (cycle < deadline && !hung()) begin
    peer_csr_read(inst, RegCcClassRate + 12'(4 * cls), data);
    if (data[RateWidth:0] == RateOne) break;
    wait_cycles(256);
  end
  if (data[RateWidth:0] != RateOne)
    tb_error($sformatf("inst %0d class %0d: rate %0d %0d cycles after the marks", inst, cls,
                       data[RateWidth:0], limit));
endtask

// ---------------------------------------------------------------------
// Two peers in one class
// ---------------------------------------------------------------------

localparam int unsigned RatioShift = 2;
localparam int unsigned RatioWindow = 1024;
localparam int unsigned RatioPeriod = 512;
localparam int unsigned RatioStep = 64;
localparam int unsigned RatioMinRate = 64;
localparam int unsigned RatioMeasureCycles = 8000;
localparam int unsigned RatioBacklogRate = 160;
localparam int unsigned RatioPeerA = 5;
localparam int unsigned RatioPeerB = 42;
localparam int unsigned RatioClass = 3;

// Bytes of both peers over a measuring span, A checked against the model in
// windows of a quarter of it
task automatic ratio_measure(bit check_a, output longint unsigned bytes_a,
                             output longint unsigned bytes_b);
  longint unsigned start_a = peer_bytes[0][RatioPeerA];
  longint unsigned start_b = peer_bytes[0][RatioPeerB];
  for (int quarter = 0; quarter < 4; quarter++) begin
    longint unsigned first = cycle;
    longint unsigned window_a = peer_bytes[0][RatioPeerA];
    wait_cycles(RatioMeasureCycles / 4);
    if (check_a && peer_model[0] != null)
      check_peer_bytes(0, RatioPeerA, first, peer_bytes[0][RatioPeerA] - window_a,
                       peer_model[0].rate_at(peer_t'(RatioPeerA), first) <= RatioBacklogRate,
                       "peer_two_ratio A");
  end
  bytes_a = peer_bytes[0][RatioPeerA] - start_a;
  bytes_b = peer_bytes[0][RatioPeerB] - start_b;
endtask

task automatic ratio_case(bit one_port, int a_per_b);
  int port_b = one_port ? 0 : 1;
  int interval_a = a_per_b == 1 ? 24 : 8;
  int interval_b = a_per_b == 1 ? 24 : 72;
  // Literals of unequal length in a conditional are padded with leading NULs, which Verilator
  // prints as spaces, so the names are cast to string
  string name = $sformatf("%s %0d:1", one_port ? string'("one port") : string'("two ports"), a_per_b);
  longint unsigned clear_a, clear_b, marked_a, marked_b, class_a, class_b;
  logic [ApbDataWidth-1:0] data;
  int unsigned rate;
  longint unsigned when;
  real ratio;

  peer_cc_program(0, CcModePeer, RatioShift, RatioWindow, RatioPeriod, RatioStep, RatioMinRate);
  routed_streams_on = 1;
  fork
    routed_stream(0, 0, 0, 8, RatioPeerA, interval_a, 3, RatioClass, 4, 0);
    routed_stream(0, port_b, 8, 8, RatioPeerB, interval_b, 4, RatioClass, 4, 0);
  join_none
  wait_cycles(1000);

  // Unmarked
  ratio_measure(0, clear_a, clear_b);
  $display("MEASURE peer_two_ratio %s clear A %0d B %0d", name, clear_a, clear_b);

  // A marked
  switch_ce_peers[0][RatioPeerA] = 1;
  peer_sampling = 1;
  fork
    peer_rate_sampler(0, RatioPeerA, 200);
  join_none
  ratio_measure(1, marked_a, marked_b);
  ratio = real'(marked_b) / real'(clear_b);
  $display("MEASURE peer_two_ratio %s marked A %0d B %0d B/clear %.3f", name, marked_a, marked_b,
           ratio);
  if (ratio < 0.97 || ratio > 1.03)
    tb_error($sformatf("peer_two_ratio %s: B took %0d bytes with A marked, %0d without", name,
                       marked_b, clear_b));
  if (peer_marks[0][RatioPeerA] == 0) tb_error($sformatf("peer_two_ratio %s: no mark on A", name));

  // Marks stop
  switch_ce_peers[0][RatioPeerA] = 0;
  fork
    check_recovery_windows(0, RatioPeerA, RatioMeasureCycles / 4, "peer_two_ratio A recovery");
  join_none
  wait_peer_full(0, RatioPeerA, (RateOne / RatioStep + 4) * RatioPeriod);
  peer_sampling = 0;
  wait_cycles(400);
  $display("MEASURE peer_two_ratio %s A cuts %0d raises %0d (model %0d %0d)", name, sampled_cuts,
           sampled_raises, peer_model[0].cuts[RatioPeerA], peer_model[0].raises[RatioPeerA]);
  if (sampled_cuts < 3 || sampled_raises < 3)
    tb_error($sformatf("peer_two_ratio %s: A seen cut %0d and raised %0d times", name,
                       sampled_cuts, sampled_raises));
  else cover_hit($sformatf("peer_two_ratio_%s_%0d", one_port ? string'("one_port") : string'("two_ports"),
                           a_per_b));

  // The same marks per class hold B back as well
  peer_cc_program(0, CcModeClass, RatioShift, RatioWindow, RatioPeriod, RatioStep, RatioMinRate);
  switch_ce_peers[0][RatioPeerA] = 1;
  wait_cycles(RatioMeasureCycles / 2);
  ratio_measure(0, class_a, class_b);
  peer_csr_read(0, RegCcClassRate + 12'(4 * RatioClass), data);
  read_peer_rate(0, RatioPeerA, rate, when);
  $display("MEASURE peer_two_ratio %s per class A %0d B %0d class rate %0d", name, class_a, class_b,
           data[RateWidth:0]);
  if (real'(class_b) > 0.9 * real'(clear_b))
    tb_error($sformatf("peer_two_ratio %s: per class, B took %0d bytes with A marked, %0d without",
                       name, class_b, clear_b));
  if (data[RateWidth:0] >= RateOne)
    tb_error($sformatf("peer_two_ratio %s: class rate %0d with A marked per class", name,
                       data[RateWidth:0]));
  if (rate != RateOne)
    tb_error($sformatf("peer_two_ratio %s: peer rate %0d in per-class mode", name, rate));
  switch_ce_peers[0][RatioPeerA] = 0;
  wait_class_full(0, RatioClass, (RateOne / RatioStep + 4) * RatioPeriod + RatioWindow);

  routed_streams_on = 0;
  wait fork;
  wait_drain();
endtask

// B must never wait for response buffer lines, or its bytes would depend on
// A's latency, so ports 0 and 1 get the whole buffer between them.
task automatic test_peer_two_ratio();
  port_outstanding_limit = 64;
  routed_setup();
  csr_write(0, RegPortCap, 32'(RspBufLines));
  csr_write(0, RegPortCap + 12'd4, 32'(RspBufLines / 2));
  ratio_case(0, 1);
  ratio_case(0, 9);
  ratio_case(1, 1);
  ratio_case(1, 9);
  tb_info($sformatf("%0d peer rates read back", peer_rate_checks));
endtask

// ---------------------------------------------------------------------
// 64 peers with a changing marked subset
// ---------------------------------------------------------------------

// Each port serves 16 peers, one per ID, so that no ID mixes peers. MIN_RATE
// is set below the share of a peer among 64, or no marked peer would ever be
// limited. SHIFT 0 takes a marked peer straight to MIN_RATE, so its bucket
// limits from zero on instead of first spending a full cap at the higher
// rates on the way down.
localparam int unsigned ManyShift = 0;
localparam int unsigned ManyWindow = 256;
localparam int unsigned ManyPeriod = 2048;
localparam int unsigned ManyStep = 128;
localparam int unsigned ManyMinRate = 4;
localparam int unsigned ManyPhaseCycles = 20000;
localparam int unsigned ManyBaseCycles = 8000;
localparam int unsigned ManyClass = 1;
localparam int unsigned ManyPhases = 3;

bit many_polling;
bit many_peer_busy_seen;

task automatic many_poll_defer_status();
  logic [ApbDataWidth-1:0] status;
  while (many_polling && !hung()) begin
    peer_csr_read(0, RegDeferStatus, status);
    if (status[PeerBusyBit]) many_peer_busy_seen = 1;
    wait_cycles(500);
  end
endtask

// Subsets follow the per-ID buckets of the request queue (ID bits 1:0 XOR
// bits 3:2). An ID that is deferred while another ID of its bucket has
// deferred requests stays behind that ID's list until the bucket empties, so
// an unmarked peer sharing a bucket with a marked one would run at the marked
// peer's rate, as the specification accepts.
function automatic bit many_marked(int phase, int peer);
  int id = peer % NumIds;
  int bucket = (id % 4) ^ (id / 4);
  // The variant marks halves and then the even peers, whatever their buckets
  if ($test$plusargs("MANY_SPLIT")) begin
    case (phase)
      0: return peer < NumPeers / 2;
      1: return peer >= NumPeers / 2;
      default: return peer % 2 == 0;
    endcase
  end
  case (phase)
    0: return bucket < 2;
    1: return bucket >= 2;
    default: return bucket % 2 == 0;
  endcase
endfunction

task automatic test_peer_many_marked();
  longint unsigned base[NumPeers];
  longint unsigned start[NumPeers];
  bit limited[NumPeers];
  longint unsigned base_first;
  longint unsigned base_cycles;
  int unsigned rate;
  int unsigned unused = 0;
  logic [ApbDataWidth-1:0] deferrals;

  port_outstanding_limit = 64;
  routed_setup();
  peer_cc_program(0, CcModePeer, ManyShift, ManyWindow, ManyPeriod, ManyStep, ManyMinRate);
  routed_streams_on = 1;
  for (int port = 0; port < NumPorts; port++) begin
    fork
      automatic int p = port;
      routed_stream(0, p, 0, NumIds, -1, 2, 4, ManyClass, 1, 0);
    join_none
  end
  wait_cycles(1000);

  // Shares without marks
  base_first = cycle;
  for (int peer = 0; peer < NumPeers; peer++) start[peer] = peer_bytes[0][peer];
  wait_cycles(ManyBaseCycles);
  base_cycles = cycle - base_first;
  for (int peer = 0; peer < NumPeers; peer++) base[peer] = peer_bytes[0][peer] - start[peer];

  many_polling = 1;
  fork
    many_poll_defer_status();
  join_none

  for (int phase = 0; phase < ManyPhases; phase++) begin
    longint unsigned middle;
    longint unsigned phase_end;
    for (int peer = 0; peer < NumPeers; peer++) switch_ce_peers[0][peer] = many_marked(phase, peer);
    phase_end = cycle + ManyPhaseCycles;
    wait_cycles(ManyPhaseCycles / 4);

    // Every rate against the model
    for (int peer = 0; peer < NumPeers; peer++) check_peer_rate(0, peer, rate);

    // Service in the second half of the phase
    while (cycle < phase_end - ManyPhaseCycles / 2) @(posedge clk);
    middle = cycle;
    for (int peer = 0; peer < NumPeers; peer++) start[peer] = peer_bytes[0][peer];
    while (cycle < phase_end) @(posedge clk);
    for (int peer = 0; peer < NumPeers; peer++) begin
      longint unsigned bytes = peer_bytes[0][peer] - start[peer];
      real share = real'(base[peer]) * real'(cycle - middle) / real'(base_cycles);
      if (many_marked(phase, peer)) begin
        check_peer_bytes(0, peer, middle, bytes, 1, $sformatf("peer_many_marked phase %0d", phase));
        if (real'(bytes) < 0.6 * share && peer_model[0].rate_at(peer_t'(peer), middle) < RateOne)
          limited[peer] = 1;
      end else if (real'(bytes) < 0.9 * share) begin
        tb_error($sformatf("peer_many_marked phase %0d: unmarked peer %0d took %0d bytes, %.0f without marks",
                           phase, peer, bytes, share));
      end
    end
    for (int peer = 0; peer < NumPeers; peer++) check_peer_rate(0, peer, rate);
  end

  // Marks stop and every rate comes back
  switch_ce_peers[0] = '0;
  wait_cycles((RateOne / ManyStep + 2) * ManyPeriod);
  for (int peer = 0; peer < NumPeers; peer++) begin
    check_peer_rate(0, peer, rate);
    if (rate != RateOne) tb_error($sformatf("peer_many_marked: peer %0d at rate %0d after the marks", peer, rate));
  end
  many_polling = 0;
  routed_streams_on = 0;
  wait fork;
  wait_drain();
  wait_defer_clear(0, 4000);

  csr_read(0, RegDeferrals + 12'(4 * ManyClass), deferrals);
  $display("MEASURE peer_many_marked deferrals %0d peer_busy_seen %0d rate_checks %0d", deferrals,
           many_peer_busy_seen, peer_rate_checks);
  if (deferrals == 0) tb_error("peer_many_marked: DEFERRALS of the class is 0");
  if (!many_peer_busy_seen) tb_error("peer_many_marked: DEFER_STATUS.PEER_BUSY never seen set");
  for (int peer = 0; peer < NumPeers; peer++) if (!limited[peer]) unused++;
  if (unused != 0)
    tb_error($sformatf("peer_many_marked: %0d peers were never held below their share", unused));
  else cover_hit("peer_lists_all_used");
endtask

// ---------------------------------------------------------------------
// One peer congested at the far target
// ---------------------------------------------------------------------

localparam int unsigned OneShift = 1;
localparam int unsigned OneWindow = 256;
localparam int unsigned OnePeriod = 1024;
localparam int unsigned OneStep = 64;
localparam int unsigned OneMinRate = 64;
localparam int unsigned OnePeer = 9;
localparam int unsigned OneClass = 2;
localparam int unsigned OneMeasureCycles = 4000;
localparam int unsigned OneWindowCycles = 2048;
localparam int unsigned OneStallLatency = 1500;
localparam int unsigned OneStallCycles = 12000;
localparam int unsigned OneDrainCycles = 4000;

task automatic test_peer_one_congested();
  longint unsigned start;
  longint unsigned before_bytes;
  longint unsigned after_bytes;
  longint unsigned stall_end;
  logic [ApbDataWidth-1:0] marks;

  port_outstanding_limit = 64;
  mem_stall_percent[1] = 0;
  for (int port = 0; port < NumPorts; port++) begin
    wvalid_percent[0][port] = 100;
    bready_percent[0][port] = 100;
    rready_percent[0][port] = 100;
  end
  routed_setup();
  peer_cc_program(0, CcModePeer, OneShift, OneWindow, OnePeriod, OneStep, OneMinRate);
  routed_streams_on = 1;
  for (int port = 0; port < NumPorts; port++) begin
    fork
      automatic int p = port;
      routed_stream(0, p, 0, NumIds, OnePeer, 1, 2, OneClass, 1, 1);
    join_none
  end
  wait_cycles(1000);
  start = peer_bytes[0][OnePeer];
  wait_cycles(OneMeasureCycles);
  before_bytes = peer_bytes[0][OnePeer] - start;

  // A slow memory takes the far target over its thresholds
  mem_latency[1] = OneStallLatency;
  stall_end = cycle + OneStallCycles;
  while (cycle < stall_end && !hung()) begin
    longint unsigned first = cycle;
    start = peer_bytes[0][OnePeer];
    wait_cycles(OneWindowCycles);
    check_peer_bytes(0, OnePeer, first, peer_bytes[0][OnePeer] - start, 0, "peer_one_congested stall");
  end
  mem_latency[1] = 20;
  csr_read(1, RegTgtMarks, marks);
  if (marks == 0 || peer_marks[0][OnePeer] == 0)
    tb_error($sformatf("peer_one_congested: %0d marks at the target, %0d seen", marks,
                       peer_marks[0][OnePeer]));
  if (peer_model[0].cuts[OnePeer] == 0) tb_error("peer_one_congested: the model never cut the peer");

  // Recovery to full rate, then the deferred requests drain
  fork
    check_recovery_windows(0, OnePeer, OneWindowCycles, "peer_one_congested recovery");
  join_none
  peer_sampling = 1;
  fork
    peer_rate_sampler(0, OnePeer, 300);
  join_none
  wait_peer_full(0, OnePeer, (RateOne / OneStep + 4) * OnePeriod + OneStallLatency);
  peer_sampling = 0;
  wait_defer_clear(0, OneDrainCycles);

  // Back to the rate before the stall
  start = peer_bytes[0][OnePeer];
  wait_cycles(OneMeasureCycles);
  after_bytes = peer_bytes[0][OnePeer] - start;
  $display("MEASURE peer_one_congested before %0d after %0d bytes in %0d cycles, cuts %0d raises %0d",
           before_bytes, after_bytes, OneMeasureCycles, sampled_cuts, sampled_raises);
  if (real'(after_bytes) < 0.9 * real'(before_bytes))
    tb_error($sformatf("peer_one_congested: %0d bytes after recovery, %0d before the stall",
                       after_bytes, before_bytes));
  else if (peer_model[0].cuts[OnePeer] != 0) cover_hit("peer_one_congested_recovered");
  routed_streams_on = 0;
  wait fork;
  wait_drain();
endtask

// ---------------------------------------------------------------------
// Link down and width change with limited peers
// ---------------------------------------------------------------------

localparam int unsigned EventShift = 1;
localparam int unsigned EventWindow = 256;
localparam int unsigned EventPeriod = 2048;
localparam int unsigned EventStep = 64;
localparam int unsigned EventMinRate = 64;
localparam int unsigned EventClass = 4;
localparam int unsigned EventLimitedPeers = 4;
localparam int unsigned EventFreePeer = 30;
localparam int unsigned EventDownCycles = 1000;
localparam int unsigned EventMeasureCycles = 8192;

function automatic int event_peer(int port);
  return 1 + port;
endfunction

task automatic event_check_rates();
  int unsigned rate;
  for (int port = 0; port < EventLimitedPeers; port++) check_peer_rate(0, event_peer(port), rate);
endtask

task automatic test_peer_link_events();
  logic [ApbDataWidth-1:0] status;
  longint unsigned start[NumPorts];
  longint unsigned first;
  longint unsigned changed;

  port_outstanding_limit = 64;
  routed_setup();

  // Far target thresholds off, so that only the switch marks. With the reset thresholds the
  // free peer is cut as well, and a limited peer's heads then wait on their port list behind it.
  csr_write(1, RegTgtCong, (32'd127 << 16) | 32'd511);
  peer_cc_program(0, CcModePeer, EventShift, EventWindow, EventPeriod, EventStep, EventMinRate);
  for (int port = 0; port < EventLimitedPeers; port++) switch_ce_peers[0][event_peer(port)] = 1;
  routed_streams_on = 1;
  for (int port = 0; port < NumPorts; port++) begin
    fork
      automatic int p = port;
      routed_stream(0, p, 0, 8, event_peer(p), 4, 4, EventClass, 4, 0);
      routed_stream(0, p, 8, 8, EventFreePeer, 80, 4, EventClass, 4, 0);
    join_none
  end

  // Limited peers with deferred requests
  wait_cycles(6000);
  event_check_rates();
  csr_read(0, RegDeferStatus, status);
  if (!status[PeerBusyBit]) tb_error($sformatf("peer_link_events: DEFER_STATUS %h before the link down", status));
  else cover_hit("peer_link_down_deferred");

  link_down(EventDownCycles);
  wait_link_up();
  wait_cycles(4000);
  event_check_rates();

  // x4 to x2. The measuring starts one epoch after the lanes change.
  fork
    csr_write(0, RegLinkCtrl, link_ctrl(WidthX2));
    csr_write(1, RegLinkCtrl, link_ctrl(WidthX2));
  join
  while (pcs_width[0] != WidthX2 && !hung()) @(posedge clk);
  changed = cycle;
  peer_model[0].set_width(WidthX2, changed);
  wait_cycles(EpochCycles);
  first = cycle;
  for (int port = 0; port < EventLimitedPeers; port++) start[port] = peer_bytes[0][event_peer(port)];
  wait_cycles(EventMeasureCycles);
  for (int port = 0; port < EventLimitedPeers; port++)
    check_peer_bytes(0, event_peer(port), first, peer_bytes[0][event_peer(port)] - start[port], 1,
                     "peer_link_events x2");
  event_check_rates();
  if (pcs_width[0] == WidthX2) cover_hit("peer_width_change_limited");

  switch_ce_peers[0] = '0;
  routed_streams_on = 0;
  wait fork;
  wait_drain();
  wait_defer_clear(0, 4000);
endtask

// ---------------------------------------------------------------------
// A stalled port's list returned past a peer at rate 0
// ---------------------------------------------------------------------

// Port 0 keeps reads open to P on IDs 0 to 7 with its R held, so they go to
// its read list at PORT_WAIT while P is still free. Port 1 then reads P with
// every response marked until P is at rate 0 for good (MIN_RATE 0, STEP 0).
// Once port 0's R is released, the port still stalls and its list returns
// fronts past P only while P's level is above half its floor, so P's bytes
// after the release must stay within the model's bound.
localparam int unsigned StallReturnPeer = 9;
localparam int unsigned StallReturnPort = 0;
localparam int unsigned StallReturnMarker = 1;
localparam int unsigned StallReturnIds = 8;
localparam int unsigned StallReturnOpen = 8;
localparam int unsigned StallReturnMarkerIds = 4;
localparam int unsigned StallReturnMarkerOpen = 2;
localparam int unsigned StallReturnMarkerInterval = 4;
localparam int unsigned StallReturnQos = 2;
localparam int unsigned StallReturnLines = 4;
localparam int unsigned StallReturnWindow = 256;
localparam int unsigned StallReturnPeriod = 1024;
localparam int unsigned StallReturnListLimit = 40000;
localparam int unsigned StallReturnFilled = 3000;
localparam int unsigned StallReturnMarking = 4000;
localparam int unsigned StallReturnQuiet = 2000;
localparam int unsigned StallReturnMeasure = 3000;

task automatic test_peer_stall_return_floor();
  int port_wait = PortWaitReset;
  longint unsigned busy_at;
  longint unsigned listed_at;
  longint unsigned first;
  longint unsigned start;
  longint unsigned bytes;
  int unsigned errors = error_count;

  void'($value$plusargs("PORT_WAIT=%d", port_wait));
  port_outstanding_limit = 64;
  mem_stall_percent[1] = 0;
  for (int port = 0; port < NumPorts; port++) begin
    wvalid_percent[0][port] = 100;
    bready_percent[0][port] = 100;
    rready_percent[0][port] = 100;
  end
  routed_setup();
  peer_cc_program(0, CcModePeer, 0, StallReturnWindow, StallReturnPeriod, 0, 0);
  csr_write(0, RegPortWait, 32'(port_wait));
  csr_expect(0, RegPortWait, 32'(port_wait), "PORT_WAIT");

  // Port 0's reads stall on its held R and go to its read list
  routed_streams_on = 1;
  hold_channel(StallReturnPort, KindRead, 1);
  fork
    routed_stream(0, StallReturnPort, 0, StallReturnIds, StallReturnPeer, 1, StallReturnOpen, StallReturnQos, StallReturnLines, 0);
  join_none
  iso_wait_list(StallReturnPort, KindRead, 1, StallReturnListLimit, busy_at);
  if (busy_at == 0) tb_error("peer_stall_return_floor: port 0's read list never busy");
  wait_cycles(StallReturnFilled);

  // P marked down to rate 0 by port 1's reads
  switch_ce_peers[0] = PeerCount'(1) << StallReturnPeer;
  fork
    routed_stream(0, StallReturnMarker, 0, StallReturnMarkerIds, StallReturnPeer, StallReturnMarkerInterval,
                  StallReturnMarkerOpen, StallReturnQos, StallReturnLines, 0);
  join_none
  wait_cycles(StallReturnMarking);
  switch_ce_peers[0] = '0;
  wait_cycles(StallReturnQuiet);
  if (peer_model[0].rate_at(peer_t'(StallReturnPeer), cycle) != 0)
    tb_error($sformatf("peer_stall_return_floor: peer %0d at rate %0d before the release", StallReturnPeer,
                       peer_model[0].rate_at(peer_t'(StallReturnPeer), cycle)));
  iso_wait_list(StallReturnPort, KindRead, 1, IsoPollCycles, listed_at);
  if (listed_at == 0) tb_error("peer_stall_return_floor: port 0's read list empty at the release");

  // P's bytes after the release
  first = cycle;
  start = peer_bytes[0][StallReturnPeer];
  hold_channel(StallReturnPort, KindRead, 0);
  wait_cycles(StallReturnMeasure);
  bytes = peer_bytes[0][StallReturnPeer] - start;
  $display("MEASURE peer_stall_return_floor PORT_WAIT %0d: %0d bytes to peer %0d in %0d cycles after the release",
           port_wait, bytes, StallReturnPeer, StallReturnMeasure);
  check_peer_bytes(0, StallReturnPeer, first, bytes, 0, "peer_stall_return_floor");

  // Per-peer mode is left so that P's list and port 0's list drain
  routed_streams_on = 0;
  wait fork;
  peer_cc_program(0, CcModeClass, 0, StallReturnWindow, StallReturnPeriod, 0, 0);
  wait_drain();
  wait_defer_clear(0, 4000);
  if (error_count == errors && listed_at != 0) cover_hit("peer_stall_return_floor");
endtask

`define TL_PEER_TEST(NAME, CALL) \
  initial begin \
    wait (test_started); \
    if (test_name == NAME) begin \
      test_matches++; \
      CALL; \
      test_done = 1; \
    end \
  end

`TL_PEER_TEST("peer_two_ratio", test_peer_two_ratio())
`TL_PEER_TEST("peer_many_marked", test_peer_many_marked())
`TL_PEER_TEST("peer_one_congested", test_peer_one_congested())
`TL_PEER_TEST("peer_link_events", test_peer_link_events())
`TL_PEER_TEST("peer_stall_return_floor", test_peer_stall_return_floor())

`undef TL_PEER_TEST
