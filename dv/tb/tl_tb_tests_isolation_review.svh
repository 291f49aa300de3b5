// Port isolation corner cases: shared buffer full, bursty and busy ports, drains and lowered caps

localparam int unsigned DeferReturnedBit = 8;

// Timing
localparam int unsigned ReviewSettleCycles = 3000;
localparam int unsigned ReviewAfterBusyCycles = 2000;
localparam int unsigned ReviewListLimit = 4 * IsoPortWait;
localparam int unsigned ReviewPollCycles = 4;
localparam int unsigned ReviewGrantWait = 512;
localparam int unsigned ReviewDrainLimit = 20000;

// A held head is deferred PORT_WAIT counted cycles after it reaches its
// class head. We allow 128 more: the count pauses for at most one DRR round
// while the class waits for its quantum, and the wire sees grants through
// the packer's queue.
localparam int unsigned ReviewHeadMargin = 128;

// A held class's wire gap can fall short of PORT_WAIT by the queueing of its
// last write before the hold, which is at most nine 17-slot writes in the
// tracker's message FIFO and the packer's queues plus 24 slots in the slot
// buffer and beat queue, 13 flits or 52 cycles.
localparam int unsigned ReviewWireSpread = 52;

// APB polling and the request queue's pipeline from AR to the class head
localparam int unsigned ReviewPollMargin = 64;

// Traffic
localparam int unsigned ReviewBusyOutstanding = 48;
localparam int unsigned ReviewStallOutstanding = 160;
localparam logic [NumClasses-1:0] ReviewAllClasses = '1;

// ---------------------------------------------------------------------
// Observers
// ---------------------------------------------------------------------

// R beats and B responses handed to each port of endpoint 0
longint unsigned review_r_beats[NumPorts];
longint unsigned review_b_count[NumPorts];

always @(posedge clk) begin
  for (int port = 0; port < NumPorts; port++) begin
    if (s_rvalid[0][port] && s_rready[0][port]) review_r_beats[port]++;
    if (s_bvalid[0][port] && s_bready[0][port]) review_b_count[port]++;
  end
end

// Longest time between two requests of a class on the wire from endpoint 0
bit review_gaps_on;
longint unsigned review_class_gap[NumClasses];
longint unsigned review_class_seen[NumClasses];
longint unsigned review_class_before[NumClasses];

always @(posedge clk) begin
  for (int cls = 0; cls < NumClasses; cls++) begin
    if (u_flits.class_messages[0][cls] != review_class_before[cls]) begin
      if (review_gaps_on && cycle - review_class_seen[cls] > review_class_gap[cls])
        review_class_gap[cls] = cycle - review_class_seen[cls];
      review_class_seen[cls] = cycle;
      review_class_before[cls] = u_flits.class_messages[0][cls];
    end
  end
end

task automatic review_gaps_start();
  for (int cls = 0; cls < NumClasses; cls++) begin
    review_class_gap[cls] = 0;
    review_class_seen[cls] = cycle;
  end
  review_gaps_on = 1;
endtask

// A gap still open at the end counts as well
task automatic review_gaps_stop(output longint unsigned longest, output int longest_class);
  review_gaps_on = 0;
  longest = 0;
  longest_class = 0;
  for (int cls = 0; cls < NumClasses; cls++) begin
    longint unsigned gap = review_class_gap[cls];
    if (cycle - review_class_seen[cls] > gap) gap = cycle - review_class_seen[cls];
    if (gap > longest) begin
      longest = gap;
      longest_class = cls;
    end
  end
endtask

// Requests of one port and class on the wire from endpoint 0
function automatic longint unsigned review_sent(int port, int cls);
  return u_flits.region_class_messages[0][port+1][cls];
endfunction

function automatic longint unsigned review_sent_port(int port);
  longint unsigned sent = 0;
  for (int cls = 0; cls < NumClasses; cls++) sent += review_sent(port, cls);
  return sent;
endfunction

function automatic longint unsigned review_port_bytes(int first, int last);
  longint unsigned bytes = 0;
  for (int port = first; port <= last; port++) bytes += iso_port_bytes[port];
  return bytes;
endfunction

task automatic review_deferrals(output class_count_t counts);
  read_class_counters(RegDeferrals, counts);
endtask

function automatic longint unsigned review_sum(class_count_t counts);
  longint unsigned sum = 0;
  foreach (counts[cls]) sum += counts[cls];
  return sum;
endfunction

// Polls DEFERRALS of a class until it reaches count. Returns the cycle it
// was seen, 0 after the limit.
task automatic review_wait_deferrals(int cls, longint unsigned count, longint unsigned limit,
                                     output longint unsigned at);
  at = 0;
  while (cycle < limit && !hung()) begin
    logic [ApbDataWidth-1:0] data;
    bit refused;
    g_inst[0].u_apb.transfer(0, RegDeferrals + 12'(4 * cls), '0, '0, data, refused);
    if (refused) begin
      tb_error($sformatf("apb 0: DEFERRALS[%0d] read refused", cls));
      return;
    end
    if (longint'(data) >= count) begin
      at = cycle;
      return;
    end
    wait_cycles(ReviewPollCycles);
  end
endtask

task automatic review_apply_sched();
  logic [ApbDataWidth-1:0] status;
  longint unsigned limit = cycle + SchedApplyCycles;
  do begin
    csr_read(0, RegSchedStatus, status);
  end while (status[0] && cycle < limit);
  if (status[0]) tb_error("SCHED_STATUS.PENDING did not clear after a scheduler register write");
endtask

// ---------------------------------------------------------------------
// Traffic
// ---------------------------------------------------------------------

function automatic int kind_index(txn_kind_e kind);
  return kind == KindRead ? 0 : 1;
endfunction

bit review_busy_on[NumPorts][2];
bit review_recording;
tl_txn review_txns[NumPorts][$];

// Bursts of one size back to back on one port, the class cycling over the
// mask. Class c uses IDs c and c + 8, so no ID ever changes class. Reads
// use the lower half of the port region and may overlap, writes the upper
// half. Bursts are kept in review_txns while review_recording is set.
task automatic review_busy(int port, txn_kind_e kind, int beats, int depth,
                           logic [NumClasses-1:0] mask);
  int n = 0;
  int cls = 0;
  int bytes = beats * LineBytes;
  int slots = (RegionBytes / 2) / bytes;
  addr_t base = region_base(port) + (kind == KindWrite ? addr_t'(RegionBytes / 2) : 0);
  while (review_busy_on[port][kind_index(kind)] && !hung()) begin
    int waiting = kind == KindRead ? ar_fifo[0][port].size() : aw_fifo[0][port].size();
    if (waiting < 2 && port_kind_outstanding(port, kind) < depth) begin
      int id;
      tl_txn txn;
      while (!mask[cls]) cls = (cls + 1) % NumClasses;
      id = cls + NumClasses * (n % 2);
      txn = make_txn(0, port, kind, id, base + addr_t'(bytes) * addr_t'(n % slots), beats - 1, 6,
                     BurstIncr, cls);
      n++;
      if (kind == KindRead || lines_free(txn)) begin
        submit(txn);
        if (review_recording) review_txns[port].push_back(txn);
        cls = (cls + 1) % NumClasses;
      end
    end
    @(posedge clk);
  end
endtask

task automatic review_start(int port, txn_kind_e kind, int beats, int depth,
                            logic [NumClasses-1:0] mask);
  review_busy_on[port][kind_index(kind)] = 1;
  fork
    automatic int p = port;
    automatic txn_kind_e k = kind;
    automatic int b = beats;
    automatic int o = depth;
    automatic logic [NumClasses-1:0] m = mask;
    review_busy(p, k, b, o, m);
  join_none
endtask

// Sources see the flag at their next cycle
task automatic review_stop(int port, txn_kind_e kind);
  review_busy_on[port][kind_index(kind)] = 0;
  wait_cycles(2);
endtask

task automatic review_stop_all();
  for (int port = 0; port < NumPorts; port++) begin
    review_busy_on[port][0] = 0;
    review_busy_on[port][1] = 0;
  end
  wait_cycles(2);
endtask

// Hands exactly count R beats or B responses to a port whose channel is
// held. The master model registers ready from the knob, so a knob opened for
// one falling edge gives one cycle of ready. The count is read on the falling
// edge, because at the rising edge the observer may not have counted the
// last beat yet and another cycle of ready would follow.
task automatic review_hand(int port, txn_kind_e kind, int count, int limit);
  longint unsigned target = (kind == KindRead ? review_r_beats[port] : review_b_count[port]) +
      longint'(count);
  longint unsigned stop = cycle + longint'(limit);
  @(negedge clk);
  while ((kind == KindRead ? review_r_beats[port] : review_b_count[port]) < target && cycle < stop &&
         !hung()) begin
    hold_channel(port, kind, 0);
    @(negedge clk);
    hold_channel(port, kind, 1);
    @(negedge clk);
  end
  wait_cycles(2);
  if ((kind == KindRead ? review_r_beats[port] : review_b_count[port]) != target)
    tb_error($sformatf("port %0d: handed %0d %s of %0d", port,
                       count - int'(target - (kind == KindRead ? review_r_beats[port] : review_b_count[port])),
                       kind == KindRead ? "R beats" : "B responses", count));
endtask

// ---------------------------------------------------------------------
// Held while the shared buffer is full
// ---------------------------------------------------------------------

// Ports 1 to 3 sit at their caps in every class, so the shared buffer (or
// every write tag) is full whenever port 0 is at its own cap as well. Port
// 0's held head lacks both, and must still be deferred PORT_WAIT after it
// reaches its class head. Its class sends nothing on the wire meanwhile,
// so the longest gap of any class is that wait, give or take the queueing
// between grant and wire.
task automatic review_held_phase(txn_kind_e kind, string name);
  class_count_t deferrals_start;
  class_count_t deferrals_end;
  class_count_t expiries_start;
  class_count_t expiries_end;
  longint unsigned started;
  longint unsigned busy_at;
  longint unsigned emptied;
  longint unsigned longest;
  longint unsigned deferred;
  int longest_class;
  int unsigned errors = error_count;

  review_deferrals(deferrals_start);
  read_class_counters(RegWdExpiries, expiries_start);
  for (int port = 1; port < NumPorts; port++)
    review_start(port, kind, LinesPerBlock, ReviewBusyOutstanding, ReviewAllClasses);
  wait_cycles(ReviewSettleCycles);

  hold_channel(0, kind, 1);
  review_gaps_start();
  started = cycle;
  review_start(0, kind, LinesPerBlock, ReviewStallOutstanding, ReviewAllClasses);
  iso_wait_list(0, kind, 1, ReviewListLimit, busy_at);
  wait_cycles(ReviewAfterBusyCycles);
  review_gaps_stop(longest, longest_class);
  review_deferrals(deferrals_end);
  read_class_counters(RegWdExpiries, expiries_end);
  deferred = review_sum(deferrals_end) - review_sum(deferrals_start);

  for (int cls = 0; cls < NumClasses; cls++)
    $display("MEASURE %s class %0d deferrals %0d expiries %0d", name, cls,
             counter_delta(deferrals_end[cls], deferrals_start[cls]),
             counter_delta(expiries_end[cls], expiries_start[cls]));
  $display("MEASURE %s list busy after %0d cycles, longest class gap %0d (class %0d), bound %0d to %0d",
           name, busy_at == 0 ? 0 : busy_at - started, longest, longest_class,
           IsoPortWait - ReviewWireSpread, IsoPortWait + ReviewHeadMargin);

  if (busy_at == 0)
    tb_error($sformatf("%s: port 0's list not busy within %0d cycles with %s held", name, ReviewListLimit,
                       channel_name(kind)));
  else if (busy_at - started < IsoPortWait)
    tb_error($sformatf("%s: port 0's list busy %0d cycles after it started, before PORT_WAIT", name,
                       busy_at - started));
  if (deferred == 0) tb_error($sformatf("%s: DEFERRALS did not rise", name));
  if (longest > IsoPortWait + ReviewHeadMargin)
    tb_error($sformatf("%s: class %0d sent nothing for %0d cycles, a held head must go after %0d",
                       name, longest_class, longest, IsoPortWait + ReviewHeadMargin));
  if (longest < IsoPortWait - ReviewWireSpread)
    tb_error($sformatf("%s: no class waited PORT_WAIT (longest gap %0d, at least %0d), so a head was deferred early",
                       name, longest, IsoPortWait - ReviewWireSpread));
  for (int cls = 0; cls < NumClasses; cls++)
    if (counter_delta(expiries_end[cls], expiries_start[cls]) != 0)
      tb_error($sformatf("%s: WD_EXPIRIES[%0d] rose by %0d", name, cls,
                         counter_delta(expiries_end[cls], expiries_start[cls])));

  review_stop(0, kind);
  hold_channel(0, kind, 0);
  iso_wait_list(0, kind, 0, IsoDrainLimit, emptied);
  if (emptied == 0) tb_error($sformatf("%s: port 0's list not empty after the release", name));
  review_stop_all();
  wait_drain();
  iso_expect_idle($sformatf("after %s drained", name));
  if (error_count == errors) cover_hit(name);
endtask

task automatic test_review_held_at_shared_full();
  iso_setup();
  wait_link_up();
  review_held_phase(KindRead, "review_held_at_shared_full_reads");
  review_held_phase(KindWrite, "review_held_at_shared_full_writes");
endtask

// ---------------------------------------------------------------------
// Bursty R
// ---------------------------------------------------------------------

localparam int unsigned BurstyLowCycles = 1000;
localparam int unsigned BurstyHighCycles = 30;
localparam int unsigned BurstyClass = 3;
localparam real BurstyFloor = 0.90;
localparam real BurstyCeiling = 1.10;

bit review_bursty_on;

task automatic review_bursty_ready(int port);
  while (review_bursty_on && !hung()) begin
    rready_percent[0][port] = 0;
    wait_cycles(BurstyLowCycles);
    rready_percent[0][port] = 100;
    wait_cycles(BurstyHighCycles);
  end
  rready_percent[0][port] = 100;
endtask

// Ports 1 to 3 run 256-byte reads and writes of every class, first with
// port 0 idle and then with port 0 reading class 3 through an R channel
// that is ready for 30 cycles in every 1,030
task automatic test_review_bursty_r();
  modes_window_t baseline;
  modes_window_t bursty;
  longint unsigned started;
  longint unsigned deferred_at;
  int unsigned errors = error_count;

  iso_setup();
  wait_link_up();
  modes_healthy_start();
  wait_cycles(ModesSettleCycles);
  modes_measure(ModesWindow, baseline);

  started = cycle;
  review_bursty_on = 1;
  fork
    review_bursty_ready(0);
  join_none
  review_start(0, KindRead, LinesPerBlock, ReviewStallOutstanding, 8'(1) << BurstyClass);
  // The first stall is mostly spent filling the port's cap, since its responses need a round
  // trip, so the two stalls that must defer the head are counted after that one
  review_wait_deferrals(BurstyClass, 1, started + 3 * (BurstyLowCycles + BurstyHighCycles) + ReviewPollMargin,
                        deferred_at);
  $display("MEASURE review_bursty_r first deferral after %0d cycles, the filling stall and two more are %0d",
           deferred_at == 0 ? 0 : deferred_at - started, 3 * (BurstyLowCycles + BurstyHighCycles));
  if (deferred_at == 0)
    tb_error($sformatf("port 0's class %0d head not deferred within two stalls after its cap filled", BurstyClass));

  wait_cycles(ModesSettleCycles);
  modes_measure(ModesWindow, bursty);
  for (int port = 1; port < NumPorts; port++) begin
    real ratio = baseline.port_rate[port] == 0.0 ? 0.0 : bursty.port_rate[port] / baseline.port_rate[port];
    $display("MEASURE review_bursty_r port %0d %.3f bytes per cycle, %.3f without port 0, ratio %.3f",
             port, bursty.port_rate[port], baseline.port_rate[port], ratio);
    if (ratio < BurstyFloor || ratio > BurstyCeiling)
      tb_error($sformatf("port %0d moved %.3f bytes per cycle with port 0 bursty, %.3f without", port,
                         bursty.port_rate[port], baseline.port_rate[port]));
  end
  $display("MEASURE review_bursty_r ports 1 to 3 %.3f bytes per cycle, %.3f without port 0, port 0 %.3f",
           bursty.healthy, baseline.healthy, bursty.port_rate[0]);

  review_bursty_on = 0;
  review_stop(0, KindRead);
  modes_healthy_on = 0;
  wait_cycles(BurstyLowCycles + BurstyHighCycles);
  wait_drain();
  iso_expect_idle("after the bursty traffic drained");
  if (error_count == errors) cover_hit("review_bursty_r");
endtask

// ---------------------------------------------------------------------
// A busy port that never stalls
// ---------------------------------------------------------------------

// Class 0 keeps port 0 at its PORT_CAP with 64-byte reads, and class 3
// sends 256-byte reads on ID 15 of the same port. Class 0 keeps off ID 15,
// because a request joins the class of the older requests of its ID that
// are still outstanding, and a shared ID would fold class 3 into class 0.
localparam int unsigned BusyLowClass = 3;
localparam int unsigned BusyLowId = 15;
localparam int unsigned BusyHighOutstanding = 120;
localparam int unsigned BusyLowOutstanding = 4;
localparam int unsigned BusyWindow = 20000;
localparam int unsigned BusyShareIntervals = 12;
localparam int unsigned BusyShareLimit = 300000;

localparam int unsigned BusyOtherClass = 5;
localparam int unsigned BusyOtherPort = 1;
localparam int unsigned BusyOtherOutstanding = 32;

bit busy_high_on;
bit busy_low_on;
bit busy_other_on;

task automatic busy_high_source();
  int n = 0;
  while (busy_high_on && !hung()) begin
    if (port_kind_outstanding(0, KindRead) < BusyHighOutstanding && ar_fifo[0][0].size() < 2) begin
      sched_submit(make_txn(0, 0, KindRead, n % BusyLowId, sched_base(0) + addr_t'(LineBytes) * addr_t'(n % 4096),
                            0, 6, BurstIncr, 0));
      n++;
    end
    @(posedge clk);
  end
endtask

task automatic busy_low_source();
  int n = 0;
  while (busy_low_on && !hung()) begin
    if (read_queue[0][0][BusyLowId].size() < BusyLowOutstanding && ar_fifo[0][0].size() < 2) begin
      sched_submit(make_txn(0, 0, KindRead, BusyLowId,
                            sched_base(BusyLowClass) + addr_t'(BlockBytes) * addr_t'(n % 1024), 3, 6, BurstIncr,
                            BusyLowClass));
      n++;
    end
    @(posedge clk);
  end
endtask

// 64-byte reads of class 5 on port 1, which keep that class busy beside port 0
task automatic busy_other_source();
  int n = 0;
  while (busy_other_on && !hung()) begin
    if (port_kind_outstanding(BusyOtherPort, KindRead) < BusyOtherOutstanding &&
        ar_fifo[0][BusyOtherPort].size() < 2) begin
      sched_submit(make_txn(0, BusyOtherPort, KindRead, n % 4,
                            sched_base(BusyOtherClass) + addr_t'(LineBytes) * addr_t'(n % 4096), 0, 6,
                            BurstIncr, BusyOtherClass));
      n++;
    end
    @(posedge clk);
  end
endtask

task automatic busy_expect_no_deferral(string when);
  class_count_t deferrals;
  review_deferrals(deferrals);
  if (review_sum(deferrals) != 0)
    tb_error($sformatf("%0d deferrals of a port that never stalls %s (class 0 %0d, class 3 %0d)",
                       review_sum(deferrals), when, deferrals[0], deferrals[BusyLowClass]));
endtask

// Strict priority: class 0 in group 0 must lose nothing to class 3 in group
// 3, which only the watchdog may serve while class 0 can use every line
task automatic busy_strict();
  tl_service_model model = new();
  sched_window_t alone;
  sched_window_t together;
  real ratio;

  model.mode = SchedStrict;
  sched_program(model);
  busy_high_on = 1;
  fork
    busy_high_source();
  join_none
  wait_cycles(ReviewSettleCycles);
  sched_measure(BusyWindow, alone);

  busy_low_on = 1;
  fork
    busy_low_source();
  join_none
  wait_cycles(ReviewSettleCycles);
  sched_measure(BusyWindow, together);
  busy_expect_no_deferral("in strict priority");

  ratio = alone.memory[0] == 0.0 ? 0.0 : together.memory[0] / alone.memory[0];
  $display("MEASURE review_strict_busy_port strict class 0 %.3f bytes per cycle, %.3f with class 3 idle, ratio %.3f",
           together.memory[0], alone.memory[0], ratio);
  $display("MEASURE review_strict_busy_port strict class 3 %.3f bytes per cycle, %0d grants, %0d expiries",
           together.memory[BusyLowClass], together.grants[BusyLowClass], together.expiries[BusyLowClass]);
  if (ratio < 1.0 - SchedTolerance / 100.0)
    tb_error($sformatf("class 0 of group 0 moved %.3f bytes per cycle with class 3 backlogged, %.3f without",
                       together.memory[0], alone.memory[0]));
  if (together.expiries[0] != 0) tb_error($sformatf("class 0 expired %0d times", together.expiries[0]));
  if (together.grants[BusyLowClass] == 0) tb_error("class 3 was never granted, not even by the watchdog");
endtask

// DRR at quanta 255 and 1. Class 3 earns one 256-byte read in four rounds,
// so its share is taken between its own grants on the wire, where the
// rounds in between are whole. With other set, class 5 keeps port 1 busy
// at the reset quantum, and the share of class 3 against class 0 stays
// that of their quanta.
task automatic busy_drr(bit other);
  tl_service_model model = new();
  longint unsigned high_first;
  longint unsigned low_first;
  longint unsigned other_first;
  longint unsigned window_start;
  longint unsigned high_bytes;
  longint unsigned low_bytes;
  longint unsigned limit;
  real predicted;
  real measured;
  real off;

  // The watchdog is kept out of the way, since class 3 waits four rounds
  model.wd_threshold = MaxThreshold;
  model.quantum[0] = 255;
  model.quantum[BusyLowClass] = 1;
  model.backlogged[0] = 1;
  model.backlogged[BusyLowClass] = 1;
  model.mean_cost[0] = real'(LineBytes);
  model.mean_cost[BusyLowClass] = real'(BlockBytes);
  if (other) begin
    model.backlogged[BusyOtherClass] = 1;
    model.mean_cost[BusyOtherClass] = real'(LineBytes);
  end
  sched_program(model);
  busy_high_on = 1;
  busy_low_on = 1;
  busy_other_on = other;
  fork
    busy_high_source();
    busy_low_source();
  join_none
  if (other) begin
    fork
      busy_other_source();
    join_none
  end
  wait_cycles(ReviewSettleCycles);

  limit = cycle + BusyShareLimit;
  low_first = u_flits.class_messages[0][BusyLowClass] + 1;
  while (u_flits.class_messages[0][BusyLowClass] < low_first && cycle < limit && !hung()) @(posedge clk);
  high_first = u_flits.class_messages[0][0];
  other_first = u_flits.class_messages[0][BusyOtherClass];
  window_start = cycle;
  while (u_flits.class_messages[0][BusyLowClass] < low_first + BusyShareIntervals && cycle < limit && !hung())
    @(posedge clk);
  high_bytes = (u_flits.class_messages[0][0] - high_first) * LineBytes;
  low_bytes = (u_flits.class_messages[0][BusyLowClass] - low_first) * BlockBytes;
  busy_expect_no_deferral("in DRR");

  model.predict(real'(high_bytes + low_bytes));
  predicted = model.rate[BusyLowClass] / (model.rate[0] + model.rate[BusyLowClass]);
  measured = high_bytes + low_bytes == 0 ? 0.0 : real'(low_bytes) / real'(high_bytes + low_bytes);
  off = rate_deviation(measured, predicted);
  $display("MEASURE review_strict_busy_port drr%s class 3 share %.5f predicted %.5f deviation %.2f%%, class 0 %0d bytes, class 3 %0d bytes",
           other ? " with port 1 busy" : "", measured, predicted, off, high_bytes, low_bytes);
  if (other)
    $display("MEASURE review_strict_busy_port drr with port 1 busy class 5 %0d bytes in %0d cycles",
             (u_flits.class_messages[0][BusyOtherClass] - other_first) * LineBytes, cycle - window_start);
  if (u_flits.class_messages[0][BusyLowClass] < low_first + BusyShareIntervals)
    tb_error($sformatf("class 3 sent %0d reads in %0d cycles", u_flits.class_messages[0][BusyLowClass] - low_first,
                       BusyShareLimit));
  else if (off > SchedTolerance || off < -SchedTolerance)
    tb_error($sformatf("class 3 took %.5f of the bytes, its weight gives %.5f", measured, predicted));
endtask

task automatic test_review_strict_busy_port();
  bit drr = $test$plusargs("REVIEW_DRR");
  bit other = $test$plusargs("REVIEW_OTHER_PORT");
  int unsigned errors = error_count;
  rready_percent[0][0] = 100;
  rready_percent[0][BusyOtherPort] = 100;
  mem_stall_percent[1] = 0;
  wait_link_up();
  if (drr) busy_drr(other);
  else busy_strict();
  busy_high_on = 0;
  busy_low_on = 0;
  busy_other_on = 0;
  wait_drain();
  sched_check_totals();
  busy_expect_no_deferral("at the end");
  if (error_count == errors) begin
    if (!drr) cover_hit("review_strict_busy_port_strict");
    else if (other) cover_hit("review_strict_busy_port_drr_other");
    else cover_hit("review_strict_busy_port_drr");
  end
endtask

// ---------------------------------------------------------------------
// A held head while its port's list drains
// ---------------------------------------------------------------------

// Port 0's reads of class 3 use ID 0, so only the first streams and every
// later one takes shared lines in order: 65 one-line reads fill the port,
// and R beats 2 and 3 free two shared lines. The class 0 reads use ID 1. A
// one-line read streams first and stays outstanding, so the 256-byte read
// behind it needs four shared lines.
localparam int unsigned DrainFillReads = IsoLineCap + 1;
localparam int unsigned DrainListReads = 2;
localparam int unsigned DrainSmallClass = 3;
localparam int unsigned DrainLargeClass = 0;
localparam int unsigned DrainBeats = 3;
localparam int unsigned DrainReturnLimit = 256;
localparam real DrainFloor = 0.90;

task automatic test_review_drain_wait();
  int unsigned threshold = 512;
  int unsigned errors = error_count;
  tl_txn large_read;
  class_count_t expiries_start;
  class_count_t expiries_end;
  class_count_t deferrals;
  longint unsigned busy_at;
  longint unsigned returned_at = 0;
  longint unsigned deferred_at;
  longint unsigned base_cycles;
  longint unsigned base_bytes;
  longint unsigned held_bytes;
  longint unsigned limit;
  longint unsigned emptied;
  real base_rate;
  real held_rate;

  void'($value$plusargs("REVIEW_WD=%d", threshold));
  iso_setup();
  wait_link_up();
  csr_write(0, RegWdThreshold, 32'(threshold));
  // Ports 1 to 3 stay out of class 0, so the large read reaches its class head as it is accepted
  for (int port = 1; port < NumPorts; port++)
    review_start(port, KindRead, LinesPerBlock, ReviewBusyOutstanding,
                 ReviewAllClasses & ~(NumClasses'(1) << DrainLargeClass));
  wait_cycles(ReviewSettleCycles);
  base_cycles = cycle;
  base_bytes = review_port_bytes(1, NumPorts - 1);
  wait_cycles(ReviewSettleCycles);
  base_rate = real'(review_port_bytes(1, NumPorts - 1) - base_bytes) / real'(cycle - base_cycles);

  // Port 0 fills its cap and two more reads go to its list
  hold_channel(0, KindRead, 1);
  for (int n = 0; n < DrainFillReads + DrainListReads; n++)
    submit(make_txn(0, 0, KindRead, 0, region_base(0) + addr_t'(LineBytes) * addr_t'(n), 0, 6, BurstIncr,
                    DrainSmallClass));
  review_wait_deferrals(DrainSmallClass, DrainListReads, cycle + ReviewListLimit, busy_at);
  if (busy_at == 0) begin
    tb_error($sformatf("port 0's two reads above its cap not deferred within %0d cycles", ReviewListLimit));
  end else if (review_sent(0, DrainSmallClass) != DrainFillReads) begin
    tb_error($sformatf("port 0 sent %0d reads with R held, its cap takes one streamed read and %0d lines",
                       review_sent(0, DrainSmallClass), IsoLineCap));
  end

  // Two shared lines free, and the large read comes in behind the list
  read_class_counters(RegWdExpiries, expiries_start);
  review_hand(0, KindRead, DrainBeats, IsoStallLimit);
  submit(make_txn(0, 0, KindRead, 1, region_base(0) + addr_t'(BlockBytes) * 63, 0, 6, BurstIncr,
                  DrainLargeClass));
  large_read = make_txn(0, 0, KindRead, 1, region_base(0) + addr_t'(BlockBytes) * 64, 3, 6, BurstIncr,
                        DrainLargeClass);
  submit(large_read);
  base_cycles = cycle;
  base_bytes = review_port_bytes(1, NumPorts - 1);

  limit = cycle + DrainReturnLimit;
  while (review_sent(0, DrainSmallClass) < DrainFillReads + DrainListReads && cycle < limit && !hung())
    @(posedge clk);
  if (review_sent(0, DrainSmallClass) == DrainFillReads + DrainListReads) returned_at = cycle;

  while (large_read.accept_cycle == 0 && !hung()) @(posedge clk);
  review_wait_deferrals(DrainLargeClass, 1, large_read.accept_cycle + IsoPortWait + ReviewHeadMargin, deferred_at);
  held_bytes = review_port_bytes(1, NumPorts - 1) - base_bytes;
  held_rate = real'(held_bytes) / real'(cycle - base_cycles);
  read_class_counters(RegWdExpiries, expiries_end);

  $display("MEASURE review_drain_wait threshold %0d port 0 sent %0d reads of class 3 and %0d of class 0",
           threshold, review_sent(0, DrainSmallClass), review_sent(0, DrainLargeClass));
  $display("MEASURE review_drain_wait threshold %0d returned reads granted after %0d cycles, large read deferred %0d cycles after it was accepted, bound %0d to %0d",
           threshold, returned_at == 0 ? 0 : returned_at - base_cycles,
           deferred_at == 0 ? 0 : deferred_at - large_read.accept_cycle, IsoPortWait,
           IsoPortWait + ReviewHeadMargin);
  $display("MEASURE review_drain_wait threshold %0d ports 1 to 3 %.3f bytes per cycle while held, %.3f before, class 0 expiries %0d",
           threshold, held_rate, base_rate, counter_delta(expiries_end[DrainLargeClass], expiries_start[DrainLargeClass]));

  if (returned_at == 0)
    tb_error($sformatf("port 0 sent %0d reads of class 3 by %0d cycles after R ran, %0d expected",
                       review_sent(0, DrainSmallClass), DrainReturnLimit, DrainFillReads + DrainListReads));
  if (deferred_at == 0)
    tb_error($sformatf("the class 0 read not deferred within PORT_WAIT and %0d cycles", ReviewHeadMargin));
  else if (deferred_at - large_read.accept_cycle < IsoPortWait)
    tb_error($sformatf("the class 0 read deferred %0d cycles after it was accepted, before PORT_WAIT",
                       deferred_at - large_read.accept_cycle));
  if (review_sent(0, DrainLargeClass) != 1)
    tb_error($sformatf("port 0 sent %0d reads of class 0 with R held, only the streamed one fits",
                       review_sent(0, DrainLargeClass)));
  if (held_rate < DrainFloor * base_rate)
    tb_error($sformatf("ports 1 to 3 moved %.3f bytes per cycle while port 0's read was held, %.3f before",
                       held_rate, base_rate));
  if (threshold < IsoPortWait && expiries_end[DrainLargeClass] == expiries_start[DrainLargeClass])
    tb_error("class 0 did not expire while its head was held past the watchdog threshold");
  if (threshold > IsoPortWait + ReviewHeadMargin)
    for (int cls = 0; cls < NumClasses; cls++)
      if (expiries_end[cls] != expiries_start[cls])
        tb_error($sformatf("class %0d expired with a threshold above PORT_WAIT", cls));

  hold_channel(0, KindRead, 0);
  iso_wait_list(0, KindRead, 0, IsoDrainLimit, emptied);
  if (emptied == 0) tb_error("port 0's list not empty after R was released");
  review_stop_all();
  wait_drain();
  review_deferrals(deferrals);
  if (deferrals[DrainSmallClass] != DrainListReads || deferrals[DrainLargeClass] != 1 ||
      review_sum(deferrals) != DrainListReads + 1)
    tb_error($sformatf("DEFERRALS count %0d of class 3 and %0d of class 0, %0d in all, expected 2, 1 and 3",
                       deferrals[DrainSmallClass], deferrals[DrainLargeClass], review_sum(deferrals)));
  iso_expect_idle("after the traffic drained");
  if (error_count == errors) cover_hit($sformatf("review_drain_wait_%0d", threshold));
endtask

// ---------------------------------------------------------------------
// A cap lowered under a loaded list
// ---------------------------------------------------------------------

// Ports 0 and 3 may use twice their share, so together with the two
// stalled ports they keep every shared line or write tag busy, and a
// returned head of port 1 may have to wait in the register for one.
localparam logic [ApbDataWidth-1:0] LoweredWideLimit = (32'd64 << 16) | 32'd32;
localparam logic [ApbDataWidth-1:0] LoweredWideCap = 32'd128;
localparam logic [ApbDataWidth-1:0] LoweredLimit = (32'd8 << 16) | 32'd32;
localparam logic [ApbDataWidth-1:0] LoweredCap = 32'd16;
localparam int unsigned LoweredMaxHanded = 4;
localparam int unsigned LoweredLoadWait = 32;
localparam int unsigned LoweredInForce = 5;
localparam int unsigned LoweredMoreBursts = 32;
localparam int unsigned LoweredHeldCycles = 3000;

task automatic lowered_phase(txn_kind_e kind, string name);
  longint unsigned busy_1;
  longint unsigned busy_2;
  longint unsigned emptied;
  longint unsigned sent_in_force;
  longint unsigned released;
  longint unsigned limit;
  logic [ApbDataWidth-1:0] status;
  logic [ApbAddrWidth-1:0] cap_reg = kind == KindRead ? RegPortCap + 12'(4 * 1) : RegPortLimit + 12'(4 * 1);
  logic [ApbDataWidth-1:0] lowered = kind == KindRead ? LoweredCap : LoweredLimit;
  logic [ApbDataWidth-1:0] restored = kind == KindRead ? 32'(IsoLineCap) : PortLimitReset;
  int handed = 0;
  bit returned_seen = 0;
  int unsigned errors = error_count;

  review_start(0, kind, LinesPerBlock, ReviewStallOutstanding, ReviewAllClasses);
  review_start(3, kind, LinesPerBlock, ReviewStallOutstanding, ReviewAllClasses);
  hold_channel(1, kind, 1);
  hold_channel(2, kind, 1);
  review_start(1, kind, LinesPerBlock, ReviewStallOutstanding, ReviewAllClasses);
  review_start(2, kind, LinesPerBlock, ReviewStallOutstanding, ReviewAllClasses);
  iso_wait_list(1, kind, 1, ReviewListLimit, busy_1);
  iso_wait_list(2, kind, 1, ReviewListLimit, busy_2);
  if (busy_1 == 0 || busy_2 == 0) tb_error($sformatf("%s: lists of ports 1 and 2 not busy", name));

  // Port 1 takes one burst at a time until its front has been loaded
  while (handed < LoweredMaxHanded && !returned_seen && !hung()) begin
    longint unsigned sent = review_sent_port(1);
    review_hand(1, kind, kind == KindRead ? LinesPerBlock : 1, IsoStallLimit);
    handed++;
    limit = cycle + LoweredLoadWait;
    while (cycle < limit && !returned_seen) begin
      csr_read(0, RegDeferStatus, status);
      if (status[DeferReturnedBit] || review_sent_port(1) != sent) returned_seen = 1;
    end
  end
  csr_write(0, cap_reg, lowered);
  wait_cycles(LoweredInForce);
  sent_in_force = review_sent_port(1);
  csr_read(0, RegDeferStatus, status);
  csr_expect(0, cap_reg, lowered, $sformatf("%s of port 1 after lowering",
                                             kind == KindRead ? "PORT_CAP" : "PORT_LIMIT"));
  $display("MEASURE %s port 1 took %0d bursts before its front was loaded, returned register %0s after the cap was lowered",
           name, handed, status[DeferReturnedBit] ? "full" : "empty");
  if (!returned_seen) tb_error($sformatf("%s: port 1's list did not return a request after %0d bursts",
                                         name, handed));

  // Port 2 is released and issues some more, port 1 stays held
  released = cycle;
  review_stop(2, kind);
  hold_channel(2, kind, 0);
  iso_wait_list(2, kind, 0, ReviewDrainLimit, emptied);
  if (emptied == 0) tb_error($sformatf("%s: port 2's list not empty %0d cycles after its release", name,
                                       ReviewDrainLimit));
  for (int n = 0; n < LoweredMoreBursts; n++) begin
    tl_txn txn = make_txn(0, 2, kind, n % NumIds, region_base(2) + addr_t'(RegionBytes / 4) +
                          addr_t'(BlockBytes) * addr_t'(n), 3, 6, BurstIncr, n % NumClasses);
    submit(txn);
  end
  limit = cycle + ReviewDrainLimit;
  while (port_outstanding(0, 2) != 0 && cycle < limit && !hung()) @(posedge clk);
  $display("MEASURE %s port 2 list empty %0d cycles and its traffic done %0d cycles after its release",
           name, emptied == 0 ? 0 : emptied - released, cycle - released);
  if (port_outstanding(0, 2) != 0)
    tb_error($sformatf("%s: %0d requests of port 2 outstanding %0d cycles after its release", name,
                       port_outstanding(0, 2), ReviewDrainLimit));

  // Only the request already in the register may go over the lowered cap
  wait_cycles(LoweredHeldCycles);
  $display("MEASURE %s port 1 sent %0d after the lowered cap was in force", name,
           review_sent_port(1) - sent_in_force);
  if (review_sent_port(1) - sent_in_force > 1)
    tb_error($sformatf("%s: port 1 sent %0d requests over its lowered cap with %s held", name,
                       review_sent_port(1) - sent_in_force, channel_name(kind)));

  csr_write(0, cap_reg, restored);
  review_stop_all();
  hold_channel(1, kind, 0);
  wait_drain();
  iso_expect_idle($sformatf("after %s drained", name));
  if (error_count == errors) cover_hit(name);
endtask

task automatic test_review_cap_lowered();
  iso_setup();
  wait_link_up();
  for (int port = 0; port < NumPorts; port += 3) begin
    csr_write(0, RegPortLimit + 12'(4 * port), LoweredWideLimit);
    csr_write(0, RegPortCap + 12'(4 * port), LoweredWideCap);
  end
  lowered_phase(KindWrite, "review_cap_lowered_writes");
  lowered_phase(KindRead, "review_cap_lowered_reads");
endtask

// ---------------------------------------------------------------------
// A limited class returning from a port list
// ---------------------------------------------------------------------

// Class 7 is held to 64/1024 of the link, by MAX_RATE and then by the
// congestion rate, which every marked response lowers to CC_STEP.MIN_RATE
// and a STEP of zero never raises again. The port list returns its class 7
// reads past the cap as R is released, and the bucket is charged for them in
// full, so the class sends nothing more until that debt is repaid. Over the
// window the granted bytes then differ from the fill by at most 1,024: a full
// bucket at the start and a level down to -512 at the end, where a grant lands
// before the charge of the one before it.
localparam int unsigned CappedClass = 7;
localparam int unsigned CappedRate = 64;
localparam int unsigned CappedWindow = 30000;
localparam real CappedTolerance = 0.002;
localparam real CappedBucketBytes = 1024.0;
localparam int unsigned CappedRateWait = 20000;

task automatic capped_window(string name);
  logic [ApbDataWidth-1:0] start_bytes;
  logic [ApbDataWidth-1:0] end_bytes;
  longint unsigned start_cycle;
  longint unsigned end_cycle;
  longint unsigned wire_start;
  longint unsigned deferred_at;
  longint unsigned granted;
  longint unsigned limit;
  real fill = bucket_fill(CappedRate, WidthX4);
  real expected;
  real allowed;
  int unsigned errors = error_count;

  hold_channel(0, KindRead, 1);
  review_start(0, KindRead, LinesPerBlock, ReviewStallOutstanding, 8'(1) << CappedClass);
  review_wait_deferrals(CappedClass, 1, cycle + 2 * ReviewListLimit, deferred_at);
  if (deferred_at == 0) tb_error($sformatf("%s: no class 7 read deferred with R held", name));
  limit = cycle + IsoStallLimit;
  while (iso_ar_blocked[0] < IsoStallCycles && cycle < limit && !hung()) @(posedge clk);
  if (iso_ar_blocked[0] < IsoStallCycles) tb_error($sformatf("%s: port 0 still took reads with R held", name));

  hold_channel(0, KindRead, 0);
  csr_read(0, RegGrantBytes + 12'(4 * CappedClass), start_bytes);
  start_cycle = cycle;
  wire_start = u_flits.class_messages[0][CappedClass];
  wait_cycles(CappedWindow);
  csr_read(0, RegGrantBytes + 12'(4 * CappedClass), end_bytes);
  end_cycle = cycle;

  granted = counter_delta(end_bytes, start_bytes);
  expected = fill * real'(end_cycle - start_cycle);
  allowed = CappedTolerance * expected + CappedBucketBytes;
  $display("MEASURE %s class 7 granted %0d bytes in %0d cycles, limit %.1f, allowed %.1f to %.1f, %0d on the wire",
           name, granted, end_cycle - start_cycle, expected, expected - allowed, expected + allowed,
           (u_flits.class_messages[0][CappedClass] - wire_start) * BlockBytes);
  if (real'(granted) > expected + allowed || real'(granted) < expected - allowed)
    tb_error($sformatf("%s: class 7 granted %0d bytes in %0d cycles, its limit gives %.1f +- %.1f", name,
                       granted, end_cycle - start_cycle, expected, allowed));

  review_stop_all();
  wait_drain();
  iso_expect_idle($sformatf("after %s drained", name));
  if (error_count == errors) cover_hit(name);
endtask

task automatic test_review_capped_class_return();
  logic [ApbDataWidth-1:0] rate;
  longint unsigned limit;

  iso_setup();
  wait_link_up();
  csr_write(0, RegRate + 12'(4 * CappedClass), 32'(CappedRate) << 16);
  review_apply_sched();
  for (int port = 1; port < NumPorts; port++)
    review_start(port, KindRead, LinesPerBlock, ReviewBusyOutstanding, ~(8'(1) << CappedClass));
  capped_window("review_capped_class_return_rate");

  // The target marks every response, and the rate settles at its floor
  csr_write(0, RegRate + 12'(4 * CappedClass), 32'(RateOne) << 16);
  review_apply_sched();
  csr_write(0, RegCcStep, 32'(CappedRate) << 16);
  csr_write(0, RegCcCtrl, (32'd1 << 4) | 32'd1);
  csr_write(1, RegTgtCong, 32'h0);
  for (int port = 1; port < NumPorts; port++)
    review_start(port, KindRead, LinesPerBlock, ReviewBusyOutstanding, ~(8'(1) << CappedClass));
  review_start(0, KindRead, LinesPerBlock, ReviewBusyOutstanding, 8'(1) << CappedClass);
  limit = cycle + CappedRateWait;
  do begin
    csr_read(0, RegCcClassRate + 12'(4 * CappedClass), rate);
  end while (rate[10:0] != CappedRate && cycle < limit && !hung());
  review_stop(0, KindRead);
  if (rate[10:0] != CappedRate)
    tb_error($sformatf("CC_CLASS_RATE[7] is %0d with every response marked, expected %0d", rate[10:0],
                       CappedRate));
  capped_window("review_capped_class_return_congestion");
  csr_expect(0, RegCcClassRate + 12'(4 * CappedClass), 32'(CappedRate), "CC_CLASS_RATE[7] after the window");
endtask

// ---------------------------------------------------------------------
// Every port list drains at once
// ---------------------------------------------------------------------

// List p, d holds class 2p + d alone, so DEFERRALS of that class counts its
// requests. Bursts are 64 bytes to 1 KiB.
localparam int unsigned AllListsLoadable = 2 * NumPorts;
localparam int unsigned AllListsReference = 6000;

// A held head whose class is short of deficit adds nothing to its port's
// stall age until the watchdog expires the class, so a list may turn busy
// as late as WD_THRESHOLD (reset 4,096) plus PORT_WAIT after its port stopped.
localparam int unsigned AllListsWdThreshold = 4096;
localparam int unsigned AllListsBusyLimit = AllListsWdThreshold + IsoPortWait + ReviewPollMargin;

bit all_lists_on[NumPorts][2];

function automatic int list_class(int port, txn_kind_e kind);
  return 2 * port + kind_index(kind);
endfunction

task automatic all_lists_source(int port, txn_kind_e kind, bit stalled);
  int slot = 0;
  int cls = list_class(port, kind);
  addr_t base = region_base(port) + (kind == KindWrite ? addr_t'(RegionBytes / 2) : 0);
  while (all_lists_on[port][kind_index(kind)] && !hung()) begin
    int queued = kind == KindRead ? ar_fifo[0][port].size() : aw_fifo[0][port].size();
    if (queued < 2 && (stalled || port_kind_outstanding(port, kind) < IsoOthersOutstanding)) begin
      int id = cls + NumClasses * $urandom_range(1);
      int beats = 1 << $urandom_range(4);
      tl_txn txn = make_txn(0, port, kind, id, base + addr_t'(IsoSlotBytes * (slot % IsoSlots)), beats - 1, 6,
                            BurstIncr, cls);
      slot++;
      if (kind == KindRead || lines_free(txn)) begin
        submit(txn);
        if (stalled) iso_stalled_txns[port].push_back(txn);
        else iso_others_txns.push_back(txn);
      end
    end
    @(posedge clk);
  end
endtask

task automatic all_lists_start(bit stalled);
  for (int port = 0; port < NumPorts; port++) begin
    for (int dir = 0; dir < 2; dir++) begin
      all_lists_on[port][dir] = 1;
      fork
        automatic int p = port;
        automatic txn_kind_e k = dir == 0 ? KindRead : KindWrite;
        automatic bit s = stalled;
        all_lists_source(p, k, s);
      join_none
    end
  end
endtask

task automatic all_lists_stop();
  for (int port = 0; port < NumPorts; port++) all_lists_on[port] = '{0, 0};
  wait_cycles(2);
endtask

// The bound of one list is max(4, 2k) x n with all k = 8 lists loadable,
// n its DEFERRALS, plus the block-wide waits, taken as in the one-port
// test: one turn per cap of lines or write tags that the port's requests
// still needed at the release, each as long as the longest latency of that
// kind with no port stalled plus the largest burst's beats.
task automatic test_review_all_lists_drain();
  longint unsigned reference_start;
  longint unsigned turn_cycles[2];
  longint unsigned stopped;
  longint unsigned released;
  longint unsigned emptied[DeferBusyBits];
  longint unsigned limit;
  logic [ApbDataWidth-1:0] status;
  class_count_t deferrals;
  int unsigned errors = error_count;

  iso_setup();
  wait_link_up();
  reference_start = cycle;
  all_lists_start(0);
  wait_cycles(AllListsReference);
  all_lists_stop();
  wait_drain();
  turn_cycles[0] = iso_longest(KindRead, reference_start, cycle);
  turn_cycles[1] = iso_longest(KindWrite, reference_start, cycle);

  for (int port = 0; port < NumPorts; port++) begin
    hold_channel(port, KindRead, 1);
    hold_channel(port, KindWrite, 1);
  end
  all_lists_start(1);
  for (int port = 0; port < NumPorts; port++) begin
    iso_wait_stopped(port, KindRead);
    iso_wait_stopped(port, KindWrite);
  end

  // Every list busy
  stopped = cycle;
  limit = cycle + AllListsBusyLimit;
  csr_read(0, RegDeferStatus, status);
  while (status[DeferBusyBits-1:0] != '1 && cycle < limit && !hung()) begin
    wait_cycles(IsoPollCycles);
    csr_read(0, RegDeferStatus, status);
  end
  if (status[DeferBusyBits-1:0] != '1)
    tb_error($sformatf("DEFER_STATUS %h %0d cycles after every port stopped, expected all eight lists busy",
                       status, cycle - stopped));
  else tb_info($sformatf("all eight lists busy %0d cycles after every port stopped", cycle - stopped));

  all_lists_stop();
  released = cycle;
  for (int port = 0; port < NumPorts; port++) begin
    hold_channel(port, KindRead, 0);
    hold_channel(port, KindWrite, 0);
  end
  emptied = '{default: 0};
  limit = cycle + IsoDrainLimit;
  while (cycle < limit && !hung()) begin
    bit all_empty = 1;
    csr_read(0, RegDeferStatus, status);
    for (int list = 0; list < DeferBusyBits; list++) begin
      if (emptied[list] == 0 && !status[list]) emptied[list] = cycle;
      if (emptied[list] == 0) all_empty = 0;
    end
    if (all_empty) break;
    wait_cycles(IsoPollCycles);
  end
  review_deferrals(deferrals);

  for (int port = 0; port < NumPorts; port++) begin
    for (int dir = 0; dir < 2; dir++) begin
      txn_kind_e kind = dir == 0 ? KindRead : KindWrite;
      int list = defer_bit(port, kind);
      int cap = kind == KindRead ? IsoLineCap : IsoWriteTagCap;
      longint unsigned n = deferrals[list_class(port, kind)];
      int units = iso_units(port, kind, released, emptied[list] == 0 ? cycle : emptied[list]);
      int turns = (units + cap - 1) / cap;
      longint unsigned bound = 2 * AllListsLoadable * n + longint'(turns) * (turn_cycles[dir] + IsoLargestBeats);
      $display("MEASURE review_all_lists_drain port %0d %s list cycles %0d bound %0d n %0d units %0d turns %0d turn %0d",
               port, kind == KindRead ? "read" : "write", emptied[list] == 0 ? 0 : emptied[list] - released, bound,
               n, units, turns, turn_cycles[dir] + IsoLargestBeats);
      if (n == 0) tb_error($sformatf("port %0d: nothing deferred to its %s list", port,
                                     kind == KindRead ? "read" : "write"));
      if (emptied[list] == 0)
        tb_error($sformatf("port %0d: %s list not empty %0d cycles after the release", port,
                           kind == KindRead ? "read" : "write", IsoDrainLimit));
      else if (emptied[list] - released > bound)
        tb_error($sformatf("port %0d: %s list empty after %0d cycles, bound %0d", port,
                           kind == KindRead ? "read" : "write", emptied[list] - released, bound));
    end
  end

  wait_drain();
  iso_expect_idle("after the traffic drained");
  if (error_count == errors) cover_hit("review_all_lists_drain");
endtask

// ---------------------------------------------------------------------
// Large PORT_WAIT
// ---------------------------------------------------------------------

// FIFO mode with port 0 alone, so the held head is the oldest valid head in
// every cycle and its count never pauses. Reads of class 3 on ID 3 go one
// at a time until one is not sent, which is then the held head.
localparam int unsigned WaitClass = 3;
localparam int unsigned WaitShortCheck = 4096;

task automatic test_review_port_wait_large();
  int unsigned port_wait = 4096;
  int unsigned errors = error_count;
  tl_txn held;
  longint unsigned deferred_at;
  longint unsigned emptied;
  class_count_t deferrals;
  int n = 0;

  void'($value$plusargs("PORT_WAIT=%d", port_wait));
  rready_percent[0][0] = 0;
  wait_link_up();
  csr_write(0, RegWdThreshold, 32'(MaxThreshold));
  modes_set_mode(SchedFifo);
  csr_write(0, RegPortWait, 32'(port_wait));
  csr_expect(0, RegPortWait, 32'(port_wait), "PORT_WAIT");

  while (held == null && n < 4 * IsoLineCap && !hung()) begin
    tl_txn txn = make_txn(0, 0, KindRead, WaitClass, region_base(0) + addr_t'(BlockBytes) * addr_t'(n), 3, 6,
                          BurstIncr, WaitClass);
    longint unsigned sent = review_sent(0, WaitClass);
    longint unsigned limit;
    submit(txn);
    n++;
    while (txn.accept_cycle == 0 && !hung()) @(posedge clk);
    limit = cycle + ReviewGrantWait;
    while (review_sent(0, WaitClass) == sent && cycle < limit) @(posedge clk);
    if (review_sent(0, WaitClass) == sent) held = txn;
  end
  if (held == null) begin
    tb_error($sformatf("port 0 with R held sent all %0d reads", n));
    return;
  end

  if (port_wait > WaitShortCheck + ReviewPollMargin) begin
    review_wait_deferrals(WaitClass, 1, held.accept_cycle + WaitShortCheck + ReviewPollMargin, deferred_at);
    $display("MEASURE review_port_wait_large PORT_WAIT %0d, no deferral in the first %0d cycles: %0s",
             port_wait, WaitShortCheck, deferred_at == 0 ? "yes" : "no");
    if (deferred_at != 0)
      tb_error($sformatf("deferred %0d cycles after it was accepted with PORT_WAIT %0d",
                         deferred_at - held.accept_cycle, port_wait));
  end else begin
    review_wait_deferrals(WaitClass, 1, held.accept_cycle + port_wait + ReviewPollMargin, deferred_at);
    $display("MEASURE review_port_wait_large PORT_WAIT %0d, deferred %0d cycles after it was accepted, bound %0d to %0d",
             port_wait, deferred_at == 0 ? 0 : deferred_at - held.accept_cycle, port_wait,
             port_wait + ReviewPollMargin);
    if (deferred_at == 0)
      tb_error($sformatf("not deferred within %0d cycles with PORT_WAIT %0d", port_wait + ReviewPollMargin,
                         port_wait));
    else if (deferred_at - held.accept_cycle < port_wait)
      tb_error($sformatf("deferred %0d cycles after it was accepted, PORT_WAIT is %0d",
                         deferred_at - held.accept_cycle, port_wait));
  end

  rready_percent[0][0] = 100;
  iso_wait_list(0, KindRead, 0, IsoDrainLimit, emptied);
  wait_drain();
  review_deferrals(deferrals);
  if (review_sum(deferrals) != (port_wait > WaitShortCheck + ReviewPollMargin ? 0 : 1))
    tb_error($sformatf("%0d deferrals with PORT_WAIT %0d", review_sum(deferrals), port_wait));
  iso_expect_idle("after the reads drained");
  if (error_count == errors) cover_hit($sformatf("review_port_wait_large_%0d", port_wait));
endtask

// ---------------------------------------------------------------------
// Three busy ports of 64-byte reads
// ---------------------------------------------------------------------

localparam int unsigned ThreePortsOutstanding = 160;
localparam int unsigned ThreePortsWindow = 10000;
localparam int ThreePortsLatency[2] = '{24, 100};
localparam real ThreePortsFloor[2] = '{0.90, 0.70};

task automatic three_ports_measure(output real rate);
  longint unsigned start = review_port_bytes(1, NumPorts - 1);
  wait_cycles(ThreePortsWindow);
  rate = real'(review_port_bytes(1, NumPorts - 1) - start) / real'(ThreePortsWindow);
endtask

task automatic three_ports_run(int latency, real floor);
  real reference;
  real stalled;
  real share;
  longint unsigned busy_at;
  longint unsigned emptied;
  int unsigned errors = error_count;

  mem_latency[1] = latency;
  mem_jitter[1] = 0;
  mem_stall_percent[1] = 0;
  for (int port = 1; port < NumPorts; port++)
    review_start(port, KindRead, 1, ThreePortsOutstanding, ReviewAllClasses);
  wait_cycles(ReviewSettleCycles);
  three_ports_measure(reference);

  hold_channel(0, KindRead, 1);
  review_start(0, KindRead, 1, ThreePortsOutstanding, ReviewAllClasses);
  iso_wait_list(0, KindRead, 1, ReviewListLimit, busy_at);
  if (busy_at == 0) tb_error($sformatf("latency %0d: port 0's read list not busy with R held", latency));
  wait_cycles(ReviewSettleCycles);
  three_ports_measure(stalled);
  share = reference == 0.0 ? 0.0 : stalled / reference;
  $display("MEASURE review_three_ports_64b latency %0d ports 1 to 3 %.2f bytes per cycle, %.2f without the stall, share %.3f floor %.2f",
           latency, stalled, reference, share, floor);
  if (share < floor)
    tb_error($sformatf("latency %0d: ports 1 to 3 kept %.3f of their 64-byte read rate, below %.2f", latency,
                       share, floor));

  review_stop(0, KindRead);
  hold_channel(0, KindRead, 0);
  iso_wait_list(0, KindRead, 0, IsoDrainLimit, emptied);
  review_stop_all();
  wait_drain();
  if (error_count == errors) cover_hit($sformatf("review_three_ports_64b_%0d", latency));
endtask

task automatic test_review_three_ports_64b();
  iso_setup();
  wait_link_up();
  foreach (ThreePortsLatency[i]) three_ports_run(ThreePortsLatency[i], ThreePortsFloor[i]);
  iso_expect_idle("after the reads drained");
endtask

`define TL_REVIEW_TEST(NAME, CALL) \
  initial begin \
    wait (test_started); \
    if (test_name == NAME) begin \
      test_matches++; \
      CALL; \
      test_done = 1; \
    end \
  end

`TL_REVIEW_TEST("review_held_at_shared_full", test_review_held_at_shared_full())
`TL_REVIEW_TEST("review_bursty_r", test_review_bursty_r())
`TL_REVIEW_TEST("review_strict_busy_port", test_review_strict_busy_port())
`TL_REVIEW_TEST("review_drain_wait", test_review_drain_wait())
`TL_REVIEW_TEST("review_cap_lowered", test_review_cap_lowered())
`TL_REVIEW_TEST("review_capped_class_return", test_review_capped_class_return())
`TL_REVIEW_TEST("review_all_lists_drain", test_review_all_lists_drain())
`TL_REVIEW_TEST("review_port_wait_large", test_review_port_wait_large())
`TL_REVIEW_TEST("review_three_ports_64b", test_review_three_ports_64b())

`undef TL_REVIEW_TEST
