// Grant levels of the scheduler. An expired class goes first by its own round robin, then the
// oldest head in FIFO mode, else a class with min-rate tokens and then the DRR round robin. The
// granted head is taken by an AND-OR select on the one-hot class, and the returned head or a
// deferral, which come in already decided, only pass the last select.

`include "tl_assert.svh"

module tl_sched_grant
  import tl_pkg::*;
  import tl_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic fifo_mode_i,
    input logic can_grant_i,

    input rq_head_t [  NumClasses-1:0][             1:0] head_i,
    input logic     [  NumClasses-1:0][             1:0] head_eligible_i,
    input logic     [  NumClasses-1:0][             1:0] head_stream_i,
    input logic     [2*NumClasses-1:0][2*NumClasses-1:0] ahead_of_i,
    input dir_e     [  NumClasses-1:0]                   pick_dir_i,

    input logic   [NumClasses-1:0] watchdog_req_i,
    input logic   [NumClasses-1:0] min_rate_req_i,
    input logic   [NumClasses-1:0] drr_req_i,
    input logic   [NumClasses-1:0] round_req_i,
    input logic                    round_grant_on_i,
    input logic                    turn_valid_i,
    input class_t                  turn_cls_i,

    input logic     ret_go_i,
    input logic     defer_go_i,
    input logic     side_go_i,
    input grant_t   side_grant_i,
    input rq_head_t side_head_i,

    output grant_t                        grant_o,
    output rq_head_t                      grant_head_o,
    output logic                          head_grant_o,
    output logic         [NumClasses-1:0] grant_onehot_o,
    output grant_level_e                  level_o
);

  // Lowest set bit, as a one-hot mask
  function automatic class_mask_t lowest_one(class_mask_t mask);
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      lowest_one[cls] = mask[cls] && (mask & ((class_mask_t'(1) << cls) - 1'b1)) == '0;
    end
  endfunction

  // Round-robin winner: the lowest request above the pointer, else the lowest request
  function automatic class_mask_t rr_onehot(class_mask_t request, class_mask_t above);
    rr_onehot = (request & above) != '0 ? lowest_one(request & above) : lowest_one(request);
  endfunction

  // Classes above a one-hot winner, the pointer after it is served
  function automatic class_mask_t above_winner(class_mask_t onehot);
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      above_winner[cls] = (onehot & ((class_mask_t'(1) << cls) - 1'b1)) != '0;
    end
  endfunction

  // Index of a one-hot mask. An empty mask gives the last class, as an empty search did.
  function automatic class_t onehot_index(class_mask_t onehot);
    onehot_index = (onehot == '0) ? class_t'(NumClasses - 1) : '0;
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      onehot_index |= onehot[cls] ? class_t'(cls) : '0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // FIFO search
  // ---------------------------------------------------------------------------

  // Oldest eligible head for FIFO mode
  logic [NumHeads-1:0] fifo_win;
  logic fifo_found;
  class_t fifo_cls;
  dir_e fifo_dir;

  always_comb begin
    fifo_found = 1'b0;
    fifo_cls   = '0;
    fifo_dir   = DirRead;
    for (int unsigned index = 0; index < NumHeads; index++) begin
      fifo_win[index] = head_eligible_i[index/NumDirs][index%NumDirs];
      for (int unsigned other = 0; other < NumHeads; other++) begin
        if (other != index && head_eligible_i[other/NumDirs][other%NumDirs] &&
            !ahead_of_i[index][other]) begin
          fifo_win[index] = 1'b0;
        end
      end
    end
    for (int unsigned index = 0; index < NumHeads; index++) begin
      if (fifo_win[index]) begin
        fifo_found = 1'b1;
        fifo_cls   = class_t'(index / NumDirs);
        fifo_dir   = dir_e'(index % NumDirs);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Round robins
  // ---------------------------------------------------------------------------

  // The round-end candidates share the round robin of the ready classes. They take it whenever
  // no class is ready, and the round end, which waits for more of the decision, only enables
  // the result.
  logic drr_any;
  logic drr_arb_on;

  assign drr_any = drr_req_i != '0;
  assign drr_arb_on = drr_any || round_grant_on_i;

  // The three round robins of the grant levels search for a one-hot winner first and encode
  // it after, which keeps the index decode off the head select. Each pointer is a mask of the
  // classes above the last winner.
  class_mask_t watchdog_above_q;
  class_mask_t min_rate_above_q;
  class_mask_t drr_above_q;
  class_mask_t watchdog_onehot;
  class_mask_t min_rate_onehot;
  class_mask_t drr_ready_onehot;
  class_mask_t drr_round_onehot;
  class_mask_t drr_arb_onehot;
  logic watchdog_found;
  logic min_rate_found;
  logic drr_found;
  logic drr_arb_found;
  class_t watchdog_cls;
  class_t min_rate_cls;
  class_t drr_cls;
  class_t drr_arb_cls;
  grant_level_e level;
  logic grant_valid;
  logic head_grant;
  class_t grant_cls;

  assign watchdog_onehot = rr_onehot(watchdog_req_i, watchdog_above_q);
  assign min_rate_onehot = rr_onehot(min_rate_req_i, min_rate_above_q);
  assign watchdog_found = watchdog_req_i != '0;
  assign min_rate_found = min_rate_req_i != '0;
  assign watchdog_cls = onehot_index(watchdog_onehot);
  assign min_rate_cls = onehot_index(min_rate_onehot);

  // Ready and round-end requests are searched apart from the same pointer and picked after,
  // so the test for a ready class does not sit in front of the search
  assign drr_ready_onehot = rr_onehot(drr_req_i, drr_above_q);
  assign drr_round_onehot = rr_onehot(round_req_i, drr_above_q);
  assign drr_arb_onehot = drr_any ? drr_ready_onehot : drr_round_onehot;
  assign drr_arb_found = drr_any || round_req_i != '0;
  assign drr_arb_cls = onehot_index(drr_arb_onehot);

  // The class whose turn it is goes first among the ready classes
  logic turn_ready;
  class_mask_t turn_onehot;
  logic drr_advance;

  assign turn_onehot = class_mask_t'(1) << turn_cls_i;
  assign turn_ready  = turn_valid_i && (drr_req_i & turn_onehot) != '0;
  assign drr_advance = can_grant_i && !side_go_i && !watchdog_found && !min_rate_found &&
      !turn_ready && drr_arb_on && drr_arb_found;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watchdog_above_q <= '0;
      min_rate_above_q <= '0;
      drr_above_q      <= '0;
    end else begin
      if (can_grant_i && watchdog_found) begin
        watchdog_above_q <= above_winner(watchdog_onehot);
      end
      if (can_grant_i && !side_go_i && !watchdog_found && min_rate_found) begin
        min_rate_above_q <= above_winner(min_rate_onehot);
      end
      if (drr_advance) begin
        drr_above_q <= above_winner(drr_arb_onehot);
      end
    end
  end

  assign drr_found = drr_arb_found && drr_arb_on;
  assign drr_cls = turn_ready ? turn_cls_i : drr_arb_cls;

  // ---------------------------------------------------------------------------
  // Level and head select
  // ---------------------------------------------------------------------------

  always_comb begin
    grant_valid = can_grant_i;
    level = LevelDrr;
    grant_cls = drr_cls;
    if (watchdog_found) begin
      level = LevelWatchdog;
      grant_cls = watchdog_cls;
    end else if (fifo_mode_i) begin
      level = LevelFifo;
      grant_cls = fifo_cls;
      grant_valid = can_grant_i && fifo_found;
    end else if (min_rate_found) begin
      level = LevelMinRate;
      grant_cls = min_rate_cls;
    end else begin
      grant_valid = can_grant_i && drr_found;
    end
    if (ret_go_i) begin
      level = LevelReturn;
    end else if (defer_go_i) begin
      level = LevelDefer;
    end
  end

  assign head_grant = grant_valid && !side_go_i;

  // The head and direction go through an AND-OR select on the one-hot class, and each class
  // has its head picked ahead of the grant. That keeps the index decode and the direction
  // lookup off the path from the head status to the granted head. Where nothing is found, the
  // select names the class that the index arbiters default to, so the head matches the index
  // form in every cycle.
  localparam class_t IdleArbClass = class_t'(NumClasses - 1);

  class_mask_t drr_onehot;
  class_mask_t fifo_onehot;
  class_mask_t grant_onehot;
  rq_head_t [NumClasses-1:0] class_head;
  rq_head_t pick_head;
  logic select_dir;
  logic select_stream;
  rq_head_t grant_head;

  always_comb begin
    drr_onehot = drr_found ? drr_arb_onehot : class_mask_t'(1) << IdleArbClass;
    if (turn_ready) begin
      drr_onehot = turn_onehot;
    end

    fifo_onehot = fifo_found ? '0 : class_mask_t'(1);
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      fifo_onehot[cls] |= fifo_win[NumDirs*cls] || fifo_win[NumDirs*cls+1];
    end

    if (watchdog_found) begin
      grant_onehot = watchdog_onehot;
    end else if (fifo_mode_i) begin
      grant_onehot = fifo_onehot;
    end else if (min_rate_found) begin
      grant_onehot = min_rate_onehot;
    end else begin
      grant_onehot = drr_onehot;
    end
  end

  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      class_head[cls] = head_i[cls][pick_dir_i[cls]];
    end

    pick_head = '0;
    select_dir = 1'b0;
    select_stream = 1'b0;
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      pick_head |= grant_onehot[cls] ? class_head[cls] : '0;
      select_dir |= grant_onehot[cls] && pick_dir_i[cls] == DirWrite;
      select_stream |= grant_onehot[cls] && head_stream_i[cls][pick_dir_i[cls]];
    end

    // The oldest head in FIFO mode may be the one its class would not pick
    if (fifo_mode_i && !watchdog_found) begin
      pick_head = fifo_found ? '0 : head_i[0][DirRead];
      for (int unsigned index = 0; index < NumHeads; index++) begin
        pick_head |= fifo_win[index] ? head_i[index/NumDirs][index%NumDirs] : '0;
      end
      select_dir = fifo_dir == DirWrite;
      select_stream = (fifo_win & head_stream_i) != '0;
    end
  end

  always_comb begin
    grant_o.valid  = grant_valid;
    grant_o.kind   = GrantHead;
    grant_o.cls    = grant_cls;
    grant_o.dir    = select_dir ? DirWrite : DirRead;
    grant_o.stream = select_stream;
    grant_head     = pick_head;
    if (side_go_i) begin
      grant_o    = side_grant_i;
      grant_head = side_head_i;
    end
  end

  assign grant_head_o   = grant_head;
  assign head_grant_o   = head_grant;
  assign grant_onehot_o = grant_onehot;
  assign level_o        = level;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `TL_ASSERT(TurnReadyGranted_A, can_grant_i && turn_ready && level == LevelDrr |->
             grant_o.valid && grant_o.cls == turn_cls_i)

  // Round robins of the grant levels and the FIFO search
  `TL_ASSERT(WatchdogArbOneHot_A, $onehot0(watchdog_onehot))
  `TL_ASSERT(WatchdogArbRequester_A, (watchdog_onehot & ~watchdog_req_i) == '0)
  `TL_ASSERT(WatchdogArbFound_A, (watchdog_onehot != '0) == watchdog_found)
  `TL_ASSERT(MinRateArbOneHot_A, $onehot0(min_rate_onehot))
  `TL_ASSERT(MinRateArbRequester_A, (min_rate_onehot & ~min_rate_req_i) == '0)
  `TL_ASSERT(MinRateArbFound_A, (min_rate_onehot != '0) == min_rate_found)
  `TL_ASSERT(DrrReadyArbOneHot_A, $onehot0(drr_ready_onehot))
  `TL_ASSERT(DrrReadyArbRequester_A, (drr_ready_onehot & ~drr_req_i) == '0)
  `TL_ASSERT(DrrReadyArbFound_A, (drr_ready_onehot != '0) == drr_any)
  `TL_ASSERT(DrrRoundArbOneHot_A, $onehot0(drr_round_onehot))
  `TL_ASSERT(DrrRoundArbRequester_A, (drr_round_onehot & ~round_req_i) == '0)
  `TL_ASSERT(DrrRoundArbFound_A, (drr_round_onehot != '0) == (round_req_i != '0))
  `TL_ASSERT(FifoWinOneHot_A, $onehot0(fifo_win))
  `TL_ASSERT(FifoWinEligible_A, (fifo_win & ~head_eligible_i) == '0)
  `TL_ASSERT(FifoWinFound_A, (fifo_win != '0) == fifo_found)
  `TL_ASSERT(GrantSelectOneHot_A, $onehot(grant_onehot))

endmodule
