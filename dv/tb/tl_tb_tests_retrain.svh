// Retrain count against isolated flit errors and against a lane that corrupts everything

localparam int unsigned SpacingRetrainCount = 2;
localparam int unsigned SpacingQuietTime = 16384;
localparam int unsigned SpacingGapTimeouts = 8;
localparam int unsigned SpacingRounds = 4;
localparam int unsigned SpacingSlowMemory = 3000;
localparam int unsigned SpacingNakWait = 2000;
localparam int unsigned SpacingTargetWait = 5000;
localparam int unsigned SpacingBurstLimit = 3000;
localparam int unsigned SpacingBurstTail = 100;
localparam int unsigned SpacingEventSlack = 16;

// ---------------------------------------------------------------------
// Helpers
// ---------------------------------------------------------------------

// NAKs that an endpoint has received, counted on the wire
function automatic longint unsigned naks_received(int inst);
  return u_flits.rx_naks[1 - inst];
endfunction

task automatic read_timeouts(int inst, output int unsigned timeouts);
  logic [ApbDataWidth-1:0] data;
  csr_read(inst, RegTimeouts, data);
  timeouts = data;
endtask

// Longer than the quiet time after which the retrain count starts again, with nothing
// outstanding and no flit corrupted
task automatic spacing_gap();
  wait_drain();
  wait_cycles(SpacingQuietTime + SpacingGapTimeouts * DefaultReplayTimeout);
endtask

task automatic corrupt_next(int dir, flit_kind_e kind);
  longint unsigned limit = cycle + SpacingTargetWait;
  lane_target_kind[dir] = kind;
  lane_target_flits[dir] = 1;
  while (lane_target_flits[dir] != 0 && cycle < limit) @(posedge clk);
  if (lane_target_flits[dir] != 0) begin
    tb_error($sformatf("lanes %0d: no %s flit to corrupt within %0d cycles", dir, kind.name(),
                       SpacingTargetWait));
    lane_target_flits[dir] = 0;
  end
endtask

function automatic addr_t spacing_addr(int port, int round, int slot);
  return region_base(port) + addr_t'(32 * 1024 * round) + addr_t'(BlockBytes) * addr_t'(slot);
endfunction

// ---------------------------------------------------------------------
// Isolated errors
// ---------------------------------------------------------------------

// One round of isolated errors on the flits that endpoint sender sends,
// each one many replay timeouts after the last. Every error must reach the
// sender as a NAK or a replay timeout, and none may ask for a retrain.
task automatic spacing_round(int sender, int round, ref int unsigned events);
  int peer = 1 - sender;
  int unsigned retrains = retrain_pulses[0] + retrain_pulses[1];
  longint unsigned naks;
  int unsigned timeouts_before;
  int unsigned timeouts;
  longint unsigned new_flits;

  // A control flit while nothing is outstanding, so the NAK answers it
  spacing_gap();
  naks = naks_received(sender);
  corrupt_next(sender, FlitCtrl);
  wait_cycles(SpacingNakWait);
  if (naks_received(sender) - naks != 1)
    tb_error($sformatf("round %0d: a corrupted control flit of endpoint %0d gave %0d NAKs, expected 1",
                       round, sender, naks_received(sender) - naks));
  events += int'(naks_received(sender) - naks);

  // The first data flit after a quiet spell
  spacing_gap();
  naks = naks_received(sender);
  read_timeouts(sender, timeouts_before);
  for (int port = 0; port < NumPorts; port++)
    submit(make_txn(sender, port, KindWrite, port, spacing_addr(port, round, 0), 3, 6, BurstIncr));
  corrupt_next(sender, FlitData);
  wait_drain();
  read_timeouts(sender, timeouts);
  if (naks_received(sender) - naks + (timeouts - timeouts_before) == 0)
    tb_error($sformatf("round %0d: a corrupted data flit of endpoint %0d gave no NAK or timeout",
                       round, sender));
  tb_info($sformatf("round %0d: first data flit of endpoint %0d corrupted, %0d NAKs and %0d timeouts",
                    round, sender, naks_received(sender) - naks, timeouts - timeouts_before));
  events += int'(naks_received(sender) - naks) + int'(timeouts - timeouts_before);

  // A control flit while reads wait at the peer's memory and every request
  // flit has been acknowledged
  spacing_gap();
  mem_latency[peer] = SpacingSlowMemory;
  new_flits = u_flits.tx_new_flits[sender];
  for (int port = 0; port < NumPorts; port++)
    submit(make_txn(sender, port, KindRead, 4 + port, spacing_addr(port, round, 1), 3, 6, BurstIncr));
  while (u_flits.tx_new_flits[sender] == new_flits && !hung()) @(posedge clk);
  wait_cycles(SpacingNakWait);
  naks = naks_received(sender);
  corrupt_next(sender, FlitCtrl);
  wait_cycles(SpacingNakWait);
  if (naks_received(sender) - naks != 1)
    tb_error($sformatf("round %0d: a corrupted control flit of endpoint %0d with reads outstanding gave %0d NAKs, expected 1",
                       round, sender, naks_received(sender) - naks));
  events += int'(naks_received(sender) - naks);
  wait_drain();
  mem_latency[peer] = 20;

  // A data flit in the middle of steady writes
  spacing_gap();
  naks = naks_received(sender);
  read_timeouts(sender, timeouts_before);
  new_flits = u_flits.tx_new_flits[sender];
  for (int slot = 2; slot < 10; slot++)
    for (int port = 0; port < NumPorts; port++)
      submit(make_txn(sender, port, KindWrite, slot, spacing_addr(port, round, slot), 3, 6,
                      BurstIncr));
  while (u_flits.tx_new_flits[sender] < new_flits + 6 && !hung()) @(posedge clk);
  corrupt_next(sender, FlitData);
  wait_drain();
  read_timeouts(sender, timeouts);
  if (naks_received(sender) - naks + (timeouts - timeouts_before) == 0)
    tb_error($sformatf("round %0d: a corrupted data flit of endpoint %0d under traffic gave no NAK or timeout",
                       round, sender));
  events += int'(naks_received(sender) - naks) + int'(timeouts - timeouts_before);

  if (retrain_pulses[0] + retrain_pulses[1] != retrains)
    tb_error($sformatf("round %0d: %0d retrains requested after isolated errors on the flits of endpoint %0d",
                       round, retrain_pulses[0] + retrain_pulses[1] - retrains, sender));
endtask

// ---------------------------------------------------------------------
// Every flit corrupted
// ---------------------------------------------------------------------

// NAKs and replay timeouts of endpoint 0, each with the cycle it was seen.
// TIMEOUTS is polled over APB, so a timeout is seen a few cycles late.
longint unsigned burst_events[$];
bit burst_sampling;

task automatic sample_burst_events();
  longint unsigned naks = naks_received(0);
  int unsigned timeouts;
  int unsigned latest;
  read_timeouts(0, timeouts);
  fork
    while (burst_sampling) begin
      @(posedge clk);
      while (naks_received(0) != naks) begin
        naks++;
        burst_events.push_back(cycle);
      end
    end
    while (burst_sampling) begin
      read_timeouts(0, latest);
      while (latest != timeouts) begin
        timeouts++;
        burst_events.push_back(cycle);
      end
    end
  join
endtask

// Writes from endpoint 0 while the lane corrupts every flit it sends, until
// endpoint 0 asks for a retrain. The request must come with its
// retrain_count-th NAK or timeout, and traffic must then complete.
task automatic spacing_burst(int retrain_count);
  int unsigned retrains = retrain_pulses[0];
  int unsigned peer_retrains = retrain_pulses[1];
  longint unsigned new_flits;
  longint unsigned start;
  longint unsigned requested = 0;
  int early = 0;
  int by = 0;

  for (int inst = 0; inst < NumInst; inst++)
    csr_write(inst, RegLinkCtrl, link_ctrl_fields(WidthX4, WidthX4, retrain_count));
  spacing_gap();
  new_flits = u_flits.tx_new_flits[0];
  for (int slot = 0; slot < 8; slot++)
    for (int port = 0; port < NumPorts; port++)
      submit(make_txn(0, port, KindWrite, slot, spacing_addr(port, SpacingRounds + retrain_count, slot),
                      3, 6, BurstIncr));
  while (u_flits.tx_new_flits[0] < new_flits + 2 && !hung()) @(posedge clk);

  burst_events.delete();
  burst_sampling = 1;
  fork
    sample_burst_events();
  join_none
  wait_cycles(8);
  start = cycle;
  lane_burst_until[0] = start + SpacingBurstLimit;
  while (retrain_pulses[0] == retrains && cycle < start + SpacingBurstLimit) @(posedge clk);
  if (retrain_pulses[0] != retrains) requested = cycle;
  wait_cycles(SpacingBurstTail);
  lane_burst_until[0] = cycle;
  wait_cycles(SpacingEventSlack);
  burst_sampling = 0;
  wait fork;

  foreach (burst_events[i]) begin
    if (burst_events[i] + SpacingEventSlack < requested) early++;
    if (burst_events[i] <= requested + SpacingEventSlack) by++;
  end
  tb_info($sformatf("RETRAIN_COUNT %0d: %0d NAKs and timeouts in %0d cycles of corruption, retrain requested %0d cycles in with %0d of them seen",
                    retrain_count, burst_events.size(), cycle - start,
                    requested == 0 ? -1 : longint'(requested - start), by));
  if (requested == 0) begin
    tb_error($sformatf("RETRAIN_COUNT %0d: no retrain within %0d cycles of every flit corrupted (%0d NAKs and timeouts)",
                       retrain_count, SpacingBurstLimit, burst_events.size()));
  end else if (by != retrain_count || early != retrain_count - 1) begin
    tb_error($sformatf("RETRAIN_COUNT %0d: retrain requested with %0d NAKs and timeouts seen, %0d of them well before it",
                       retrain_count, by, early));
  end else begin
    cover_hit($sformatf("retrain_at_count_%0d", retrain_count));
  end
  // Endpoint 1 gets no ack either, so its own count may ask for a retrain too
  if (retrain_pulses[1] != peer_retrains)
    tb_info($sformatf("endpoint 1 asked for %0d retrains", retrain_pulses[1] - peer_retrains));
  wait_drain();
endtask

// With RETRAIN_COUNT at 2, single flits are corrupted far apart in both
// directions, on control flits with nothing outstanding and on data flits,
// and no retrain may follow. Then every flit of endpoint 0 is corrupted
// until it asks for a retrain, at counts 2 and 3. The long quiet time keeps
// the receiver's own silence timer out of the way.
task automatic test_retrain_spacing();
  int unsigned events = 0;
  logic [ApbDataWidth-1:0] timers = (32'(SpacingQuietTime) << QuietTimeShift) |
      32'(DefaultReplayTimeout);

  lane_retrain_cycles = 40;
  for (int inst = 0; inst < NumInst; inst++) begin
    write_with_link_disabled(inst, RegLinkTimers, timers);
    csr_write(inst, RegLinkCtrl, link_ctrl_fields(WidthX4, WidthX4, SpacingRetrainCount));
  end
  wait_link_up();

  // Both sides send init flits until a data flit has arrived, and only
  // then control flits
  for (int inst = 0; inst < NumInst; inst++)
    submit(make_txn(inst, 0, KindWrite, 0, spacing_addr(0, SpacingRounds + 4, inst), 3, 6, BurstIncr));
  wait_drain();

  for (int round = 0; round < SpacingRounds; round++) spacing_round(round % NumInst, round, events);
  tb_info($sformatf("%0d isolated NAKs and timeouts with RETRAIN_COUNT %0d, %0d retrains", events,
                    SpacingRetrainCount, retrain_pulses[0] + retrain_pulses[1]));
  if (events < 4 * SpacingRounds)
    tb_error($sformatf("only %0d NAKs and timeouts from %0d isolated errors", events, 4 * SpacingRounds));
  if (retrain_pulses[0] == 0 && retrain_pulses[1] == 0 && events >= 4 * SpacingRounds)
    cover_hit("retrain_none_isolated_errors");

  spacing_burst(2);
  spacing_burst(3);

  random_traffic(40);
  wait_traffic();
  wait_drain();
  for (int inst = 0; inst < NumInst; inst++) begin
    csr_expect(inst, RegRetrains, 32'(retrain_pulses[inst]), "RETRAINS");
    csr_expect(inst, RegLinkDowns, 32'h0, "LINK_DOWNS");
  end
endtask

initial begin
  wait (test_started);
  if (test_name == "retrain_spacing") begin
    test_matches++;
    test_retrain_spacing();
    test_done = 1;
  end
end
