// Return of deferred fronts whose class or peer is limited, and list drains after per-peer mode

localparam int unsigned ReturnClass = 3;
localparam int unsigned ReturnReads = 200;
localparam int unsigned ReturnQueued = 6;
localparam int unsigned ReturnThreshold = 1000;
localparam int unsigned ReturnPortWait = 64;
localparam int unsigned ReturnHeldMore = 500;
localparam int unsigned ReturnBusyLimit = 20000;
localparam int unsigned ReturnDrainLimit = 20000;
localparam int unsigned ReturnBudget = 28000;
localparam int unsigned ReturnTurnReads = 16;
localparam int unsigned ReturnWatchdogSlack = 64;
localparam int unsigned ReturnPeriod = 60000;
localparam int unsigned ReturnCcStep = 16;
localparam int unsigned ReturnRateWait = 2000;
localparam logic [ApbDataWidth-1:0] RateReset = 32'h0400_0000;
localparam logic [ApbDataWidth-1:0] TgtCongReset = 32'h0030_00c0;
localparam logic [ApbDataWidth-1:0] CcTimingReset = 32'h0400_0100;

// ---------------------------------------------------------------------
// Class waits
// ---------------------------------------------------------------------

// A class waits while it has requests accepted at endpoint 0 and not yet on
// the wire, from the later of the cycle it became backlogged and its last
// request on the wire, as in the watchdog bound test
bit return_waits_on;
longint unsigned return_accepted[NumClasses];
longint unsigned return_sent_before[NumClasses];
longint unsigned return_backlog_start[NumClasses];
longint unsigned return_last_sent[NumClasses];
longint unsigned return_longest[NumClasses];
longint unsigned return_longest_from[NumClasses];
bit return_was_waiting[NumClasses];

always @(posedge clk) begin
  if (rst_n[0]) begin
    for (int port = 0; port < NumPorts; port++)
      if (s_arvalid[0][port] && s_arready[0][port]) return_accepted[s_arqos[0][port][ClassWidth-1:0]]++;
    for (int cls = 0; cls < NumClasses; cls++) begin
      automatic longint unsigned sent = u_flits.class_messages[0][cls];
      automatic bit waiting = return_accepted[cls] > sent;
      if (sent != return_sent_before[cls]) return_last_sent[cls] = cycle;
      if (waiting && !return_was_waiting[cls]) return_backlog_start[cls] = cycle;
      return_was_waiting[cls] = waiting;
      if (return_waits_on && waiting) begin
        automatic longint unsigned since = return_backlog_start[cls] > return_last_sent[cls] ?
            return_backlog_start[cls] : return_last_sent[cls];
        if (cycle - since > return_longest[cls]) begin
          return_longest[cls] = cycle - since;
          return_longest_from[cls] = since;
        end
      end
      return_sent_before[cls] = sent;
    end
  end
end

// Waits are counted from the start, at the earliest
task automatic return_waits_start();
  for (int cls = 0; cls < NumClasses; cls++) begin
    return_longest[cls] = 0;
    if (return_last_sent[cls] < cycle) return_last_sent[cls] = cycle;
  end
  return_waits_on = 1;
endtask

// ---------------------------------------------------------------------
// Helpers
// ---------------------------------------------------------------------

// Longest read latency with no port stalled: back-to-back 256-byte reads
// on port 1
task automatic return_turn(output longint unsigned turn);
  tl_txn reads[$];
  turn = 0;
  for (int n = 0; n < ReturnTurnReads; n++) begin
    tl_txn txn = make_txn(0, 1, KindRead, n, region_base(1) + addr_t'(BlockBytes) * addr_t'(n),
                          LinesPerBlock - 1, 6, BurstIncr, 0);
    submit(txn);
    reads.push_back(txn);
  end
  wait_drain();
  foreach (reads[i])
    if (reads[i].done_cycle - reads[i].issue_cycle > turn) turn = reads[i].done_cycle - reads[i].issue_cycle;
  tb_info($sformatf("longest read latency with no port stalled %0d cycles", turn));
endtask

// Read n of port 0 has ID and class n mod 8. The master keeps ReturnQueued
// reads waiting at AR.
bit return_source_on;

task automatic return_source(tl_txn reads[$]);
  int n = 0;
  while (n < reads.size() && !hung()) begin
    if (ar_fifo[0][0].size() < ReturnQueued) begin
      submit(reads[n]);
      n++;
    end
    @(posedge clk);
  end
  return_source_on = 0;
endtask

function automatic int return_done(tl_txn txns[$]);
  int count = 0;
  foreach (txns[i]) if (txns[i].done_cycle != 0) count++;
  return count;
endfunction

// Waits until every request is answered or the cycle limit has passed
task automatic return_wait_done(tl_txn txns[$], longint unsigned limit);
  while (return_done(txns) < txns.size() && cycle < limit && !hung()) @(posedge clk);
endtask

// Lines still needed under port 0's cap at the release, by the reads
// issued before the list emptied
function automatic int return_units(tl_txn reads[$], longint unsigned released,
                                    longint unsigned emptied);
  int units = 0;
  foreach (reads[i]) begin
    if (reads[i].issue_cycle == 0 || reads[i].issue_cycle > emptied) continue;
    if (reads[i].done_cycle != 0 && reads[i].done_cycle <= released) continue;
    units += reads[i].beats();
  end
  return units;
endfunction

// ---------------------------------------------------------------------
// Port list front of a class limited to rate 0
// ---------------------------------------------------------------------

// Class 3 is limited to rate 0, by RATE3 (MAX_RATE 0, or 1 with
// +RETURN_MAX_RATE_ONE) or with +RETURN_CC by per-class congestion control
// after one marked response. Port 0 holds R until its read list is busy and
// 500 cycles more. Once R is released the list must empty within
// max(4, 2k) x (n + 1) cycles with k = 1, plus the tracker's time, every
// read must be answered, no class may wait past WD_THRESHOLD plus 64 cycles,
// and class 3 must be served by its watchdog.
//
// Class waits count from the release. The classes alternate on the list,
// so a class on it waits only for the requests between two of its own.
//
// We take n as every deferral since the start, which is at least what the
// list held at the release. The tracker's time is one turn per PORT_CAP of
// lines still needed at the release, each turn as long as the longest read
// latency with no port stalled plus the beats of one read, because room
// under the cap comes back only as the port takes its data.
task automatic test_defer_return_class();
  tl_txn reads[$];
  class_count_t expiries_start;
  class_count_t expiries_end;
  class_count_t deferrals;
  logic [ApbDataWidth-1:0] value;
  longint unsigned turn;
  longint unsigned limit;
  longint unsigned busy_at;
  longint unsigned released;
  longint unsigned emptied;
  longint unsigned deferred;
  longint unsigned bound;
  longint unsigned longest = 0;
  int longest_class = 0;
  int units;
  int turns;
  bit congestion = $test$plusargs("RETURN_CC");
  bit rate_one = $test$plusargs("RETURN_MAX_RATE_ONE");
  string name = congestion ? "defer_return_cc" : rate_one ? "defer_return_max_rate_one" :
      "defer_return_rate_zero";

  iso_setup();
  wait_link_up();
  return_turn(turn);

  csr_write(0, RegWdThreshold, 32'(ReturnThreshold));
  csr_write(0, RegPortWait, 32'(ReturnPortWait));
  if (congestion) begin
    tl_txn marked = make_txn(0, 1, KindRead, 0, region_base(1), LinesPerBlock - 1, 6, BurstIncr,
                             ReturnClass);
    csr_write(0, RegCcTiming, (32'(ReturnPeriod) << 16) | (CcTimingReset & 32'hffff));
    csr_write(0, RegCcStep, 32'(ReturnCcStep));
    csr_write(0, RegCcCtrl, 32'(tl_pkg::CcClass));
    csr_write(1, RegTgtCong, 32'h0);
    submit(marked);
    wait_drain();
    csr_write(1, RegTgtCong, TgtCongReset);
    limit = cycle + ReturnRateWait;
    do begin
      csr_read(0, RegCcClassRate + 12'(4 * ReturnClass), value);
    end while (value[RateWidth:0] != 0 && cycle < limit && !hung());
    tb_info($sformatf("CC_CLASS_RATE[3] %0d after one marked response", value[RateWidth:0]));
    if (value[RateWidth:0] != 0)
      tb_error($sformatf("CC_CLASS_RATE[3] is %0d %0d cycles after one marked response at SHIFT 0, expected 0",
                         value[RateWidth:0], ReturnRateWait));
  end else begin
    csr_write(0, RegRate + 12'(4 * ReturnClass), rate_one ? 32'd1 << 16 : 32'd0);
  end
  review_apply_sched();
  read_class_counters(RegWdExpiries, expiries_start);

  for (int n = 0; n < ReturnReads; n++)
    reads.push_back(make_txn(0, 0, KindRead, n % NumClasses,
                             region_base(0) + addr_t'(BlockBytes) * addr_t'(n), LinesPerBlock - 1, 6,
                             BurstIncr, n % NumClasses));
  hold_channel(0, KindRead, 1);
  return_source_on = 1;
  fork
    return_source(reads);
  join_none

  iso_wait_list(0, KindRead, 1, ReturnBusyLimit, busy_at);
  if (busy_at == 0) tb_error($sformatf("port 0's read list not busy within %0d cycles with R held",
                                       ReturnBusyLimit));
  wait_cycles(ReturnHeldMore);
  released = cycle;
  hold_channel(0, KindRead, 0);
  return_waits_start();

  iso_wait_list(0, KindRead, 0, ReturnDrainLimit, emptied);
  iso_deferrals(deferred);
  units = return_units(reads, released, emptied == 0 ? cycle : emptied);
  turns = (units + IsoLineCap - 1) / IsoLineCap;
  bound = 4 * (deferred + 1) + longint'(turns) * (turn + LinesPerBlock);
  $display("MEASURE %s drain cycles %0d bound %0d deferred %0d units %0d turns %0d turn %0d", name,
           emptied == 0 ? 0 : emptied - released, bound, deferred, units, turns, turn + LinesPerBlock);
  if (deferred == 0) tb_error("nothing was deferred while R was held");
  if (emptied == 0) begin
    logic [ApbDataWidth-1:0] status;
    csr_read(0, RegDeferStatus, status);
    tb_error($sformatf("port 0's read list not empty %0d cycles after R was released (DEFER_STATUS %h)",
                       ReturnDrainLimit, status));
  end else if (emptied - released > bound) begin
    tb_error($sformatf("port 0's read list empty %0d cycles after R was released, bound %0d",
                       emptied - released, bound));
  end

  return_wait_done(reads, released + ReturnBudget);
  return_waits_on = 0;
  read_class_counters(RegWdExpiries, expiries_end);
  read_class_counters(RegDeferrals, deferrals);
  for (int cls = 0; cls < NumClasses; cls++)
    $display("MEASURE %s class %0d deferrals %0d expiries %0d longest wait %0d from %0d cycles after the release",
             name, cls, deferrals[cls], counter_delta(expiries_end[cls], expiries_start[cls]),
             return_longest[cls], return_longest_from[cls] - released);
  for (int cls = 0; cls < NumClasses; cls++)
    if (return_longest[cls] > longest) begin
      longest = return_longest[cls];
      longest_class = cls;
    end
  $display("MEASURE %s answered %0d of %0d within %0d cycles, longest class wait %0d (class %0d, from %0d cycles after the release), bound %0d, class 3 expiries %0d",
           name, return_done(reads), reads.size(), ReturnBudget, longest, longest_class,
           return_longest_from[longest_class] - released, ReturnThreshold + ReturnWatchdogSlack,
           counter_delta(expiries_end[ReturnClass], expiries_start[ReturnClass]));
  if (return_done(reads) != reads.size())
    tb_error($sformatf("%0d of %0d reads of port 0 unanswered %0d cycles after R was released",
                       reads.size() - return_done(reads), reads.size(), ReturnBudget));
  if (longest > ReturnThreshold + ReturnWatchdogSlack)
    tb_error($sformatf("class %0d waited %0d cycles after R was released, past WD_THRESHOLD plus %0d",
                       longest_class, longest, ReturnWatchdogSlack));
  if (counter_delta(expiries_end[ReturnClass], expiries_start[ReturnClass]) == 0)
    tb_error("WD_EXPIRIES[3] did not rise, so capped class 3 was not served by its watchdog");

  // The limit is lifted so that whatever still waits drains and the test ends
  if (congestion) csr_write(0, RegCcCtrl, 32'(CcOff));
  else csr_write(0, RegRate + 12'(4 * ReturnClass), RateReset);
  review_apply_sched();
  while (return_source_on && !hung()) @(posedge clk);
  wait_drain();
  iso_expect_idle($sformatf("after %s drained", name));
endtask

// ---------------------------------------------------------------------
// Peer list front of a peer limited to rate 0
// ---------------------------------------------------------------------

// Per-peer mode at SHIFT 0 with STEP 0 and MIN_RATE 0, so the first marked
// response of peer 5 leaves it at rate 0 for good. Reads of class 2 to peer
// 5 must still be answered. The Specification gives no bound for a peer at
// rate 0, so we allow each read one watchdog threshold plus 64 cycles,
// which a mend that serves a limited front at the watchdog's pace meets.
localparam int unsigned PeerZero = 5;
localparam int unsigned PeerZeroClass = 2;
localparam int unsigned PeerZeroReads = 49;
localparam int unsigned PeerZeroSettle = 1000;

task automatic test_defer_return_peer();
  tl_txn first;
  tl_txn reads[$];
  int rate;
  longint unsigned started;
  longint unsigned budget = longint'(PeerZeroReads) * (ReturnThreshold + ReturnWatchdogSlack);
  longint unsigned longest = 0;

  order_peer_setup(0);
  csr_write(0, RegWdThreshold, 32'(ReturnThreshold));
  csr_write(0, RegCcTiming, CcTimingReset);
  csr_write(0, RegCcStep, 32'h0);
  csr_write(0, RegCcCtrl, 32'(CcPeer));

  // Peer 5's first response is marked, which cuts its rate to 0
  peer_mark(PeerCount'(1) << PeerZero);
  first = peer_request(0, KindRead, 0, PeerZero, 1, LinesPerBlock, PeerZeroClass);
  peer_submit(first);
  wait_drain();
  peer_mark('0);
  wait_cycles(PeerZeroSettle);
  peer_rate(PeerZero, rate);
  tb_info($sformatf("CC_PEER_RATE of peer 5 %0d after one marked response", rate));
  if (rate != 0) tb_error($sformatf("CC_PEER_RATE of peer 5 is %0d after one marked response at SHIFT 0", rate));

  started = cycle;
  for (int n = 0; n < PeerZeroReads; n++) begin
    tl_txn txn = peer_request(0, KindRead, n % NumClasses, PeerZero, 1, LinesPerBlock, PeerZeroClass);
    peer_submit(txn);
    reads.push_back(txn);
  end
  return_wait_done(reads, started + budget);
  foreach (reads[i])
    if (reads[i].done_cycle != 0 && reads[i].done_cycle - reads[i].issue_cycle > longest)
      longest = reads[i].done_cycle - reads[i].issue_cycle;
  $display("MEASURE defer_return_peer answered %0d of %0d within %0d cycles, longest wait of those %0d",
           return_done(reads), reads.size(), budget, longest);
  if (return_done(reads) != reads.size())
    tb_error($sformatf("%0d of %0d reads to peer 5 at rate 0 unanswered after %0d cycles",
                       reads.size() - return_done(reads), reads.size(), budget));

  // Per-peer mode is left so that whatever still waits drains
  csr_write(0, RegCcCtrl, 32'(CcOff));
  wait_drain();
  peer_expect_idle("after defer_return_peer drained");
  if (peer_order_errors != 0)
    tb_error($sformatf("%0d requests out of ID order at the far memory", peer_order_errors));
endtask

// ---------------------------------------------------------------------
// Per-peer mode left while an ID keeps issuing
// ---------------------------------------------------------------------

// Port 2 keeps six 256-byte reads of ID 5 queued, to peers 1 and 2 in turn.
// Peer 1 is marked until its rate is 128 or less and a peer list is busy,
// and the marks then stop. Per-peer mode is left for MODE 0, or MODE 1 with
// +LEAVE_CLASS, or SCHED_MODE 2 with MODE 0 with +LEAVE_FIFO, while port 2
// keeps issuing. DEFER_STATUS must read 0 within max(6, 2k) x n cycles
// with k = 1 plus the tracker's time, and every read must reach the far
// memory in ID order. The lists hold at most the reads accepted and not
// yet on the wire at the change, so n is that count plus every deferral
// made after the change. The tracker's time is one turn per PORT_CAP of
// lines of those reads, each the longest latency of 16 reads with no port
// stalled plus the beats of one read.
localparam int unsigned LeavePort = 2;
localparam int unsigned LeaveId = 5;
localparam int unsigned LeaveMarked = 1;
localparam int unsigned LeaveFree = 2;
localparam int unsigned LeaveRate = 128;
localparam int unsigned LeaveFloor = 64;
localparam int unsigned LeaveWatch = 20000;
localparam int unsigned LeavePortCap = 256;
localparam int unsigned LeaveRegion = LeavePort + 1;

bit leave_source_on;
tl_txn leave_txns[$];

task automatic leave_source();
  int n = 0;
  while (leave_source_on && !hung()) begin
    if (ar_fifo[0][LeavePort].size() < ReturnQueued) begin
      tl_txn txn = peer_request(LeavePort, KindRead, LeaveId, n % 2 == 0 ? LeaveMarked : LeaveFree,
                                LeaveRegion, LinesPerBlock, LeaveId);
      peer_submit(txn);
      leave_txns.push_back(txn);
      n++;
    end
    @(posedge clk);
  end
endtask

task automatic test_defer_leave_peer();
  longint unsigned turn;
  longint unsigned limit;
  longint unsigned deferrals_start;
  longint unsigned deferrals_end;
  longint unsigned marked_deferrals;
  longint waiting;
  longint unsigned changed;
  longint unsigned emptied;
  longint unsigned busy_at;
  longint unsigned bound;
  longint unsigned n;
  logic [ApbDataWidth-1:0] status;
  int rate;
  bit to_class = $test$plusargs("LEAVE_CLASS");
  bit to_fifo = $test$plusargs("LEAVE_FIFO");
  string name = to_class ? "defer_leave_peer_class" : to_fifo ? "defer_leave_peer_fifo" :
      "defer_leave_peer_off";

  wait_link_up();
  return_turn(turn);
  order_peer_setup(0);
  for (int port = 0; port < NumPorts; port++) csr_write(0, RegPortCap + 12'(4 * port), 32'(LeavePortCap));
  peer_program(LeaveFloor, 0, PeerQuickWindow, PeerResetPeriod);
  peer_set_mode(CcPeer);
  leave_source_on = 1;
  fork
    leave_source();
  join_none

  wait_cycles(PeerSettleCycles);

  peer_deferrals(marked_deferrals);
  peer_mark(PeerCount'(1) << LeaveMarked);
  limit = cycle + PeerRateWait;
  do begin
    wait_cycles(PeerRatePoll);
    peer_rate(LeaveMarked, rate);
  end while ((rate < 0 || rate > LeaveRate) && cycle < limit && !hung());
  if (rate < 0 || rate > LeaveRate) tb_error($sformatf("peer 1 at rate %0d after %0d cycles of marks", rate,
                                                       PeerRateWait));
  peer_wait_status(32'(1) << OrderPeerBusyBit, 1, PeerBusyLimit, busy_at);
  if (busy_at == 0) tb_error($sformatf("no peer list busy within %0d cycles of marks", PeerBusyLimit));
  peer_mark('0);
  wait_cycles(SwitchMarkFlight);
  peer_status(status);
  peer_deferrals(deferrals_end);
  marked_deferrals = deferrals_end - marked_deferrals;
  tb_info($sformatf("DEFER_STATUS %h, peer 1 at rate %0d, %0d deferrals, before the change", status, rate,
                    marked_deferrals));

  peer_deferrals(deferrals_start);
  waiting = -longint'(u_flits.region_class_messages[0][LeaveRegion][LeaveId]);
  foreach (leave_txns[i]) if (leave_txns[i].accept_cycle != 0) waiting++;
  changed = cycle;
  if (to_fifo) begin
    modes_set_mode(SchedFifo);
    peer_set_mode(CcOff);
  end else begin
    peer_set_mode(to_class ? tl_pkg::CcClass : CcOff);
  end
  peer_wait_status(32'(DeferAllBits), 0, LeaveWatch, emptied);
  peer_deferrals(deferrals_end);
  n = longint'(waiting) + deferrals_end - deferrals_start;
  bound = 6 * n + ((n * LinesPerBlock + LeavePortCap - 1) / LeavePortCap) * (turn + LinesPerBlock);
  peer_status(status);
  $display("MEASURE %s DEFER_STATUS 0 after %0d cycles, bound %0d, n %0d (%0d waiting at the change), turn %0d, DEFER_STATUS now %h",
           name, emptied == 0 ? 0 : emptied - changed, bound, n, waiting, turn, status);
  if (marked_deferrals == 0) tb_error("nothing was deferred before per-peer mode was left");
  if (emptied == 0)
    tb_error($sformatf("DEFER_STATUS not 0 within %0d cycles after per-peer mode was left (%h at the end, %0d deferred after the change)",
                       LeaveWatch, status, deferrals_end - deferrals_start));
  else if (emptied - changed > bound)
    tb_error($sformatf("DEFER_STATUS 0 after %0d cycles, bound %0d", emptied - changed, bound));

  leave_source_on = 0;
  wait_cycles(2);
  if (to_fifo) modes_set_mode(SchedDrr);
  wait_drain();
  peer_expect_idle($sformatf("after %s drained", name));
  if (peer_order_errors != 0)
    tb_error($sformatf("%0d requests out of ID order at the far memory", peer_order_errors));
endtask

`define TL_DEFER_RETURN_TEST(NAME, CALL) \
  initial begin \
    wait (test_started); \
    if (test_name == NAME) begin \
      test_matches++; \
      CALL; \
      test_done = 1; \
    end \
  end

`TL_DEFER_RETURN_TEST("defer_return_class", test_defer_return_class())
`TL_DEFER_RETURN_TEST("defer_return_peer", test_defer_return_peer())
`TL_DEFER_RETURN_TEST("defer_leave_peer", test_defer_leave_peer())

`undef TL_DEFER_RETURN_TEST
