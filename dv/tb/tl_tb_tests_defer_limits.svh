// Deferred lists whose fronts are limited, and lists that an ID keeps busy

// ---------------------------------------------------------------------
// A stalled port's list with a class capped at zero
// ---------------------------------------------------------------------

// Class 3 is capped at rate 0, so only its watchdog serves it. Port 0
// reads 256 bytes at a time, read n on ID n mod 8 and class n mod 8, and
// keeps six reads waiting at its master. R is held until the read list is
// busy and for 500 cycles more. Once R is taken again, the list must empty
// within max(4, 2k) x (n + 1) cycles, with k = 1, plus the tracker's time,
// whatever the class caps, and every read must be answered. Reads of class 3
// sent after that are served by its watchdog, as without a stall. The tracker's
// time is one turn of the port's 64 cap lines per 64 lines the list holds,
// each as long as the longest read of a reference run with R free.
localparam int unsigned FrontCapClass = 3;
localparam int unsigned FrontCapThreshold = 1000;
localparam int unsigned FrontCapPortWait = 64;
localparam int unsigned FrontCapReads = 200;
localparam int unsigned FrontCapQueued = 6;
localparam int unsigned FrontCapHold = 500;
localparam int unsigned FrontCapDone = 30000;

localparam int unsigned FrontCapReference = 32;
localparam int unsigned FrontCapLate = 4;

tl_txn front_cap_txns[$];

task automatic front_cap_reader(int port, int count);
  int n = 0;
  while (n < count && !hung()) begin
    if (ar_fifo[0][port].size() < FrontCapQueued) begin
      tl_txn txn = make_txn(0, port, KindRead, n % 8, region_base(port) + addr_t'(BlockBytes * (n % 256)),
                            LinesPerBlock - 1, 6, BurstIncr, n % NumClasses);
      submit(txn);
      front_cap_txns.push_back(txn);
      n++;
    end
    @(posedge clk);
  end
endtask

function automatic int front_cap_open();
  int open = 0;
  foreach (front_cap_txns[i]) if (front_cap_txns[i].done_cycle == 0) open++;
  return open;
endfunction

task automatic test_defer_capped_front();
  longint unsigned deferrals_start;
  longint unsigned deferrals_end;
  longint unsigned busy_at;
  longint unsigned released;
  longint unsigned emptied;
  longint unsigned deferred;
  longint unsigned bound;
  longint unsigned limit;
  logic [ApbDataWidth-1:0] expiries;
  logic [ApbDataWidth-1:0] expiries_start;
  longint unsigned turn;
  longint unsigned turns;
  int unsigned errors = error_count;

  iso_setup();
  wait_link_up();

  // Reference latency with R free
  turn = 0;
  for (int n = 0; n < FrontCapReference; n++) begin
    tl_txn txn = make_txn(0, 0, KindRead, n % 8, region_base(0) + addr_t'(BlockBytes * (n % 256)),
                          LinesPerBlock - 1, 6, BurstIncr, 0);
    submit(txn);
    front_cap_txns.push_back(txn);
  end
  wait_drain();
  foreach (front_cap_txns[i])
    if (front_cap_txns[i].done_cycle - front_cap_txns[i].issue_cycle > turn)
      turn = front_cap_txns[i].done_cycle - front_cap_txns[i].issue_cycle;
  front_cap_txns.delete();

  csr_write(0, RegRate + 12'(4 * FrontCapClass), 32'h0);
  review_apply_sched();
  csr_write(0, RegWdThreshold, 32'(FrontCapThreshold));
  csr_write(0, RegPortWait, 32'(FrontCapPortWait));
  iso_deferrals(deferrals_start);

  hold_channel(0, KindRead, 1);
  fork
    front_cap_reader(0, FrontCapReads);
  join_none
  iso_wait_list(0, KindRead, 1, IsoStallLimit, busy_at);
  if (busy_at == 0) begin
    tb_error($sformatf("defer_capped_front: read list of port 0 not busy within %0d cycles", IsoStallLimit));
    return;
  end
  wait_cycles(FrontCapHold);

  released = cycle;
  hold_channel(0, KindRead, 0);
  iso_wait_list(0, KindRead, 0, FrontCapDone, emptied);
  iso_deferrals(deferrals_end);
  deferred = deferrals_end - deferrals_start;
  turns = (deferred * LinesPerBlock + IsoLineCap - 1) / IsoLineCap;
  bound = 4 * (deferred + 1) + turns * (turn + IsoLargestBeats);
  $display("MEASURE defer_capped_front list empty after %0d cycles, bound %0d, %0d deferred, %0d turns of %0d",
           emptied == 0 ? 0 : emptied - released, bound, deferred, turns, turn);
  if (emptied == 0)
    tb_error($sformatf("defer_capped_front: read list still busy %0d cycles after R was released", FrontCapDone));
  else if (emptied - released > bound)
    tb_error($sformatf("defer_capped_front: read list empty %0d cycles after R was released, bound %0d",
                       emptied - released, bound));

  // Class 3's reads behind the list go by its watchdog alone
  limit = released + FrontCapDone;
  while ((front_cap_txns.size() < FrontCapReads || front_cap_open() != 0) && cycle < limit && !hung())
    wait_cycles(IsoPollCycles);
  if (front_cap_txns.size() < FrontCapReads || front_cap_open() != 0)
    tb_error($sformatf("defer_capped_front: %0d of %0d reads unanswered %0d cycles after R was released",
                       front_cap_open() + FrontCapReads - front_cap_txns.size(), FrontCapReads,
                       cycle - released));
  $display("MEASURE defer_capped_front all reads answered %0d cycles after the release", cycle - released);

  // Class 3 alone, after the list: one read per watchdog threshold
  csr_read(0, RegWdExpiries + 12'(4 * FrontCapClass), expiries_start);
  front_cap_txns.delete();
  for (int n = 0; n < FrontCapLate; n++) begin
    tl_txn txn = make_txn(0, 0, KindRead, FrontCapClass, region_base(0) + addr_t'(BlockBytes * n),
                          LinesPerBlock - 1, 6, BurstIncr, FrontCapClass);
    submit(txn);
    front_cap_txns.push_back(txn);
  end
  limit = cycle + FrontCapLate * (FrontCapThreshold + 64) + 1000;
  while (front_cap_open() != 0 && cycle < limit && !hung()) wait_cycles(IsoPollCycles);
  csr_read(0, RegWdExpiries + 12'(4 * FrontCapClass), expiries);
  $display("MEASURE defer_capped_front %0d late reads of class 3, %0d unanswered, %0d expiries",
           FrontCapLate, front_cap_open(), counter_delta(expiries, expiries_start));
  if (front_cap_open() != 0)
    tb_error($sformatf("defer_capped_front: %0d late reads of class 3 unanswered", front_cap_open()));
  if (counter_delta(expiries, expiries_start) < FrontCapLate)
    tb_error("defer_capped_front: class 3 at rate 0 was not served by its watchdog");

  wait_drain();
  iso_expect_idle("after defer_capped_front");
  if (error_count == errors) cover_hit("defer_capped_front");
endtask

// ---------------------------------------------------------------------
// A peer at rate 0
// ---------------------------------------------------------------------

// Per-peer mode with SHIFT 0 and CC_STEP 0 (STEP 0, MIN_RATE 0): the first
// mark of peer 5 cuts it to rate 0 for good. Reads of class 2 to peer 5 are
// deferred to its list, and each must still come back, one per watchdog
// threshold of class 2 and the load that follows.
localparam int unsigned ZeroRatePeer = 5;
localparam int unsigned ZeroRateClass = 2;
localparam int unsigned ZeroRateReads = 48;
localparam int unsigned ZeroRateThreshold = 1024;
localparam int unsigned ZeroRateFrontSlack = 256;

task automatic test_defer_zero_peer();
  order_peer_stream stream;
  int ids[$] = '{0, 1, 2, 3};
  int peers[$] = '{ZeroRatePeer};
  int rate;
  longint unsigned busy_at;
  longint unsigned start;
  longint unsigned limit;
  longint unsigned deferrals;
  int unsigned errors = error_count;

  order_peer_setup(0);
  csr_write(0, RegWdThreshold, 32'(ZeroRateThreshold));
  peer_program(0, 0, PeerQuickWindow, PeerResetPeriod);
  csr_write(0, RegCcCtrl, 32'(CcPeer));
  peer_mark(PeerCount'(1) << ZeroRatePeer);

  stream = peer_new_stream(0, KindRead, ids, peers, ZeroRateClass, LinesPerBlock, ZeroRateReads);
  stream.left = ZeroRateReads;
  peer_start(stream);
  limit = cycle + PeerRateWait;
  do begin
    wait_cycles(PeerRatePoll);
    peer_rate(ZeroRatePeer, rate);
  end while (rate != 0 && rate >= 0 && cycle < limit && !hung());
  if (rate != 0) tb_error($sformatf("defer_zero_peer: peer %0d at rate %0d, expected 0", ZeroRatePeer, rate));
  peer_mark('0);
  peer_wait_status(32'(1) << OrderPeerBusyBit, 1, PeerBusyLimit, busy_at);
  if (busy_at == 0) tb_error("defer_zero_peer: no read deferred to the peer list");

  start = cycle;
  limit = start + ZeroRateReads * (ZeroRateThreshold + ZeroRateFrontSlack);
  while (peer_stream_done(stream) < ZeroRateReads && cycle < limit && !hung()) wait_cycles(PeerPollCycles);
  peer_deferrals(deferrals);
  $display("MEASURE defer_zero_peer %0d of %0d reads answered %0d cycles after the list was busy, bound %0d, %0d deferrals",
           peer_stream_done(stream), ZeroRateReads, cycle - start, limit - start, deferrals);
  if (peer_stream_done(stream) < ZeroRateReads)
    tb_error($sformatf("defer_zero_peer: %0d reads to peer %0d at rate 0 unanswered after %0d cycles",
                       ZeroRateReads - peer_stream_done(stream), ZeroRatePeer, cycle - start));
  peer_rate(ZeroRatePeer, rate);
  if (rate != 0) tb_error($sformatf("defer_zero_peer: peer %0d rose to rate %0d with STEP 0", ZeroRatePeer, rate));

  csr_write(0, RegCcCtrl, 32'(CcOff));
  peer_finish('{stream}, "after defer_zero_peer");
  if (error_count == errors) cover_hit("defer_zero_peer");
endtask

// ---------------------------------------------------------------------
// An ID that keeps issuing after per-peer mode is left
// ---------------------------------------------------------------------

// PORT_CAP 256 on every port. Port 2 keeps six 256-byte reads waiting at
// its master, all on ID 5, to peers 1 and 2 in turn. Peer 1 is marked down
// to a floor of 128 until PEER_BUSY is set, the marks stop, and the mode is
// then left while port 2 keeps issuing. The heads of ID 5 must wait while
// its list drains, so DEFER_STATUS must read 0 within the drain bound,
// max(6, 2k) x n with k = 2 and n every deferral since per-peer mode was
// entered, plus one turn of the longest read with nothing marked per 64
// lines deferred.
localparam int unsigned ModeLeftPort = 2;
localparam int unsigned ModeLeftId = 5;
localparam int unsigned ModeLeftPeerMarked = 1;
localparam int unsigned ModeLeftPeerFree = 2;
localparam int unsigned ModeLeftFloor = 128;
localparam int unsigned ModeLeftQueued = 6;
localparam int unsigned ModeLeftFlight = 1500;
localparam int unsigned ModeLeftReference = 3000;
localparam int unsigned ModeLeftWatch = 8000;

bit mode_left_on;
tl_txn mode_left_txns[$];
longint unsigned mode_left_turn;
longint unsigned mode_left_deferrals;

task automatic mode_left_reader();
  int n = 0;
  while (mode_left_on && !hung()) begin
    if (ar_fifo[0][ModeLeftPort].size() < ModeLeftQueued) begin
      int peer = n % 2 == 0 ? ModeLeftPeerMarked : ModeLeftPeerFree;
      tl_txn txn = peer_request(ModeLeftPort, KindRead, ModeLeftId, peer, ModeLeftPort + 1, LinesPerBlock, 0);
      peer_submit(txn);
      mode_left_txns.push_back(txn);
      n++;
    end
    @(posedge clk);
  end
endtask

task automatic mode_left_arm(string when);
  longint unsigned at;
  peer_deferrals(mode_left_deferrals);
  peer_set_mode(CcPeer);
  peer_mark(PeerCount'(1) << ModeLeftPeerMarked);
  peer_wait_floor(ModeLeftPeerMarked, ModeLeftFloor, "defer_mode_left");
  peer_wait_status(32'(1) << OrderPeerBusyBit, 1, PeerBusyLimit, at);
  if (at == 0) tb_error($sformatf("defer_mode_left: no peer list busy %s", when));
  peer_mark('0);
  wait_cycles(ModeLeftFlight);
endtask

task automatic mode_left_check(string label, longint unsigned changed);
  longint unsigned emptied;
  longint unsigned deferrals;
  longint unsigned n;
  longint unsigned bound;
  peer_wait_status(32'(DeferAllBits), 0, ModeLeftWatch, emptied);
  peer_deferrals(deferrals);
  n = deferrals - mode_left_deferrals;
  bound = peer_drain_bound(n, 2, n * LinesPerBlock, mode_left_turn);
  $display("MEASURE defer_mode_left %s DEFER_STATUS 0 after %0d cycles, bound %0d, n %0d, turn %0d", label,
           emptied == 0 ? 0 : emptied - changed, bound, n, mode_left_turn);
  if (n == 0) tb_error($sformatf("defer_mode_left %s: nothing deferred in per-peer mode", label));
  if (emptied == 0)
    tb_error($sformatf("defer_mode_left %s: DEFER_STATUS not 0 within %0d cycles while ID %0d kept issuing", label,
                       ModeLeftWatch, ModeLeftId));
  else if (emptied - changed > bound)
    tb_error($sformatf("defer_mode_left %s: DEFER_STATUS 0 only after %0d cycles, bound %0d", label,
                       emptied - changed, bound));
  else cover_hit($sformatf("defer_mode_left_%s", label));
endtask

task automatic test_defer_mode_left();
  longint unsigned changed;
  int unsigned errors = error_count;

  order_peer_setup(0);
  for (int port = 0; port < NumPorts; port++) csr_write(0, RegPortCap + 12'(4 * port), RaisedPortCap);
  peer_program(ModeLeftFloor, 0, PeerQuickWindow, PeerResetPeriod);
  mode_left_on = 1;
  fork
    mode_left_reader();
  join_none

  // Longest read with nothing marked
  wait_cycles(ModeLeftReference);
  mode_left_turn = 0;
  foreach (mode_left_txns[i])
    if (mode_left_txns[i].done_cycle != 0 && mode_left_txns[i].done_cycle - mode_left_txns[i].issue_cycle > mode_left_turn)
      mode_left_turn = mode_left_txns[i].done_cycle - mode_left_txns[i].issue_cycle;

  mode_left_arm("before per-peer mode was left for off");
  changed = cycle;
  peer_set_mode(CcOff);
  mode_left_check("off", changed);

  mode_left_arm("before per-peer mode was left for per-class mode");
  changed = cycle;
  peer_set_mode(tl_pkg::CcClass);
  mode_left_check("class", changed);

  mode_left_arm("before FIFO mode");
  changed = cycle;
  peer_set_mode(CcOff);
  modes_set_mode(SchedFifo);
  mode_left_check("fifo", changed);
  modes_set_mode(SchedDrr);

  mode_left_on = 0;
  wait_drain();
  peer_expect_idle("after defer_mode_left");
  if (peer_order_errors != 0) tb_error($sformatf("%0d requests out of ID order at the far memory", peer_order_errors));
  if (error_count == errors) cover_hit("defer_mode_left");
endtask

`define TL_DEFER_LIMITS_TEST(NAME, CALL) \
  initial begin \
    wait (test_started); \
    if (test_name == NAME) begin \
      test_matches++; \
      CALL; \
      test_done = 1; \
    end \
  end

`TL_DEFER_LIMITS_TEST("defer_capped_front", test_defer_capped_front())
`TL_DEFER_LIMITS_TEST("defer_zero_peer", test_defer_zero_peer())
`TL_DEFER_LIMITS_TEST("defer_mode_left", test_defer_mode_left())
