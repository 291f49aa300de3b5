// Deficit round robin state of the scheduler: the deficit of every class, the round end and
// the DRR turn. A grant charges its class, and a round end gives a quantum to every class in
// scope that could go but for its deficit. The class that could go by its deficit but waits
// for a tag or room holds the turn, which the grant select serves first.

`include "tl_assert.svh"

module tl_sched_drr
  import tl_pkg::*;
  import tl_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NumClasses-1:0][QuantumWidth-1:0] quantum_i,
    input logic [NumClasses-1:0][QuantumWidth-1:0] quantum_shadow_i,
    input logic                                    apply_i,
    input logic                                    fifo_mode_i,

    input logic  [NumClasses-1:0][1:0] use_next_i,
    input cost_t [NumClasses-1:0][1:0] head_cost_i,
    input cost_t [NumClasses-1:0][1:0] next_cost_i,
    input logic  [NumClasses-1:0][1:0] covers_i,
    input dir_e  [NumClasses-1:0]      pick_dir_i,
    input logic  [NumClasses-1:0]      pick_covered_i,
    input logic  [NumClasses-1:0]      backlogged_i,
    input logic  [NumClasses-1:0]      active_i,
    input logic  [NumClasses-1:0]      eligible_i,
    input logic  [NumClasses-1:0]      class_held_i,
    input logic  [NumClasses-1:0]      class_stalled_i,
    input logic  [NumClasses-1:0]      turn_mask_i,
    input logic  [NumClasses-1:0]      under_max_i,
    input logic  [NumClasses-1:0]      under_cc_i,
    input logic  [NumClasses-1:0]      drr_scope_i,
    input logic  [NumClasses-1:0]      contender_i,
    input logic                        round_idle_i,

    input logic                  head_grant_i,
    input logic [NumClasses-1:0] grant_onehot_i,
    input logic                  ret_go_i,
    input class_t                ret_cls_i,
    input cost_t                 ret_cost_i,
    input logic                  defer_go_i,
    input class_t                defer_cls_i,

    output deficit_t [NumClasses-1:0]      deficit_o,
    output logic                           round_end_o,
    output logic     [NumClasses-1:0]      round_req_o,
    output logic     [NumClasses-1:0][1:0] refill_covers_o,
    output logic                           turn_valid_o,
    output class_t                         turn_cls_o
);

  localparam int unsigned DeficitSlackBytes = BlockBytes;
  // A DRR turn that waits for a tag or room passes on after this many cycles, so a head that
  // can never fit stalls the others only for a while. It is well above a response round trip.
  localparam int unsigned TurnWaitCycles = 1023;
  localparam int unsigned TurnWaitWidth = $clog2(TurnWaitCycles + 1);

  function automatic deficit_t quantum_bytes(logic [QuantumWidth-1:0] quantum);
    quantum_bytes = deficit_t'(quantum) << QuantumUnitShift;
  endfunction

  // Cost of the head each list shows after the grant in flight
  cost_t [NumClasses-1:0][NumDirs-1:0] cost;

  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      for (int unsigned dir = 0; dir < NumDirs; dir++) begin
        cost[cls][dir] = use_next_i[cls][dir] ? next_cost_i[cls][dir] : head_cost_i[cls][dir];
      end
    end
  end

  deficit_t [NumClasses-1:0] deficit_q;
  logic turn_valid_q;
  class_t turn_cls_q;
  class_mask_t turn_passed_q;

  // ---------------------------------------------------------------------------
  // Round end
  // ---------------------------------------------------------------------------

  // A round ends only when some class could go but for its deficit. Cycles in which every
  // backlogged class waits for a tag or room give no quantum.
  //
  // The round also waits for every class that still has deficit for its head and only waits
  // for a tag, room or the cap of a draining port. Ending it earlier skips that class's
  // quantum, and under a room limit such skips cost a class several percent of its share. A
  // class that passed its turn on no longer holds the round, and neither does one held by a
  // stalling port, or the classes of the other ports would idle behind it.
  //
  // A class whose heads all wait for their port lists, peers or IDs takes no quantum. Its
  // candidate is then no live head, and refilling against it would raise the deficit at every
  // round end.
  //
  // The round-end cycle grants too, among the classes whose refilled deficit covers their
  // head, unless new quanta are applied in it.
  logic round_gate;
  logic round_end;
  deficit_t [NumClasses-1:0] refill_active;
  logic [NumClasses-1:0][NumDirs-1:0] refill_covers;
  class_mask_t round_req;
  class_mask_t deficit_left;

  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      refill_active[cls] = deficit_q[cls] + quantum_bytes(quantum_i[cls]);
      for (int unsigned dir = 0; dir < NumDirs; dir++) begin
        refill_covers[cls][dir] = use_next_i[cls][dir] ?
            refill_active[cls] >= deficit_t'(next_cost_i[cls][dir]) :
            refill_active[cls] >= deficit_t'(head_cost_i[cls][dir]);
      end
      round_req[cls] = contender_i[cls] && drr_scope_i[cls] && !pick_covered_i[cls] &&
          refill_covers[cls][pick_dir_i[cls]];
    end
  end

  // Classes held by a stalling port, or whose heads wait for their port lists, do not hold the
  // round
  assign deficit_left = active_i & under_max_i & under_cc_i & drr_scope_i & pick_covered_i &
      ~turn_passed_q & ~class_stalled_i;

  assign round_gate = round_idle_i && deficit_left == '0;
  assign round_end = round_gate && (contender_i & drr_scope_i) != '0;

  // ---------------------------------------------------------------------------
  // Deficits
  // ---------------------------------------------------------------------------

  deficit_t [NumClasses-1:0] deficit_d;
  deficit_t ret_deficit;
  deficit_t ret_charged;

  // A returned grant charges its class as far as zero
  assign ret_deficit = deficit_q[ret_cls_i];
  assign ret_charged = ret_deficit > deficit_t'(ret_cost_i) ? ret_deficit - deficit_t'(ret_cost_i) :
      '0;

  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      deficit_t refill_shadow;
      deficit_t limit;
      deficit_t charged_read;
      deficit_t charged_write;
      deficit_t charged;
      deficit_t refill_charged;
      deficit_t refill_read;
      deficit_t refill_write;
      deficit_t pick_write;
      logic short_read;
      logic short_write;

      // Both refills are summed early and apply only selects, because apply waits for the
      // whole grant decision
      refill_shadow = deficit_q[cls] + quantum_bytes(quantum_shadow_i[cls]);
      limit = quantum_bytes(quantum_shadow_i[cls]) + deficit_t'(DeficitSlackBytes);
      short_read = !covers_i[cls][DirRead];
      short_write = !covers_i[cls][DirWrite];
      charged_read = short_read ? '0 : deficit_q[cls] - deficit_t'(cost[cls][DirRead]);
      charged_write = short_write ? '0 : deficit_q[cls] - deficit_t'(cost[cls][DirWrite]);
      // The class's own pick is the granted direction whenever the deficit is charged, and it
      // is known well before the grant, which keeps synthesis from sharing one subtractor
      // behind the late select
      refill_read = refill_active[cls] - deficit_t'(cost[cls][DirRead]);
      refill_write = refill_active[cls] - deficit_t'(cost[cls][DirWrite]);
      // An AND-OR select rather than a mux, so that synthesis does not share one subtractor
      // behind the late pick
      pick_write = {DeficitWidth{pick_dir_i[cls] == DirWrite}};
      charged = (charged_write & pick_write) | (charged_read & ~pick_write);
      refill_charged = (refill_write & pick_write) | (refill_read & ~pick_write);

      deficit_d[cls] = deficit_q[cls];
      if (!backlogged_i[cls]) begin
        deficit_d[cls] = '0;
      end else if (ret_go_i && ret_cls_i == class_t'(cls) && !fifo_mode_i) begin
        deficit_d[cls] = ret_charged;
      end else if (head_grant_i && grant_onehot_i[cls] && !fifo_mode_i) begin
        deficit_d[cls] = round_end ? refill_charged : charged;
      end else if (round_end && drr_scope_i[cls] && active_i[cls] && !pick_covered_i[cls]) begin
        deficit_d[cls] = apply_i ? refill_shadow : refill_active[cls];
      end else if (apply_i && deficit_q[cls] > limit) begin
        deficit_d[cls] = limit;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deficit_q <= '0;
    end else begin
      deficit_q <= deficit_d;
    end
  end

  // ---------------------------------------------------------------------------
  // DRR turn
  // ---------------------------------------------------------------------------

  // A class that could go by its deficit and limits but waits for a tag or room takes the
  // turn, so freed tags and room collect for it rather than going to classes whose smaller
  // requests happen to fit. After TurnWaitCycles without a grant it passes the turn on and
  // takes none again before its next grant, so a head that can never fit stalls the others
  // only once. The turn gives no quantum.
  class_mask_t turn_onehot;
  class_mask_t turn_candidates;
  logic turn_keep;
  logic turn_take;
  logic turn_found;
  class_t turn_next_cls;
  logic [TurnWaitWidth-1:0] turn_wait_q;
  logic turn_timeout;

  // A turn holder held by its own port keeps the turn until its head is granted or deferred,
  // which PORT_WAIT bounds.
  logic turn_served;

  assign turn_onehot = class_mask_t'(1) << turn_cls_q;
  assign turn_timeout = turn_valid_q && int'(turn_wait_q) == TurnWaitCycles &&
      !class_held_i[turn_cls_q];
  assign turn_candidates = fifo_mode_i ? '0 : active_i & under_max_i & under_cc_i & drr_scope_i &
      pick_covered_i & ~eligible_i & ~turn_passed_q;
  assign turn_keep = turn_valid_q && !fifo_mode_i &&
      (active_i & under_max_i & under_cc_i & drr_scope_i & pick_covered_i & turn_mask_i) != '0 &&
      !turn_timeout;
  assign turn_served = (head_grant_i && (grant_onehot_i & turn_onehot) != '0) ||
      (defer_go_i && defer_cls_i == turn_cls_q);
  assign turn_take = !turn_keep && turn_found;

  /* verilator lint_off PINCONNECTEMPTY */
  tl_rr_arb #(
      .N(NumClasses)
  ) u_turn_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (turn_candidates),
      .advance_i  (turn_take),
      .gnt_o      (),
      .gnt_valid_o(turn_found),
      .gnt_idx_o  (turn_next_cls)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_valid_q  <= 1'b0;
      turn_cls_q    <= '0;
      turn_wait_q   <= '0;
      turn_passed_q <= '0;
    end else begin
      if (fifo_mode_i) begin
        turn_passed_q <= '0;
      end else begin
        if (head_grant_i) begin
          turn_passed_q <= turn_passed_q & ~grant_onehot_i;
        end
        if (turn_timeout) begin
          turn_passed_q[turn_cls_q] <= 1'b1;
        end
      end
      turn_valid_q <= turn_keep || turn_take;
      if (turn_keep) begin
        if (turn_served) begin
          turn_wait_q <= '0;
        end else if (!eligible_i[turn_cls_q] && !class_held_i[turn_cls_q]) begin
          turn_wait_q <= turn_wait_q + 1'b1;
        end
      end else if (turn_take) begin
        turn_cls_q  <= turn_next_cls;
        turn_wait_q <= '0;
      end
    end
  end

  // Outputs
  assign deficit_o       = deficit_q;
  assign round_end_o     = round_end;
  assign round_req_o     = round_req;
  assign refill_covers_o = refill_covers;
  assign turn_valid_o    = turn_valid_q;
  assign turn_cls_o      = turn_cls_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `TL_ASSERT(TurnWaitBound_A, int'(turn_wait_q) <= TurnWaitCycles)

  for (genvar cls = 0; cls < NumClasses; cls++) begin : gen_class_assert
    `TL_ASSERT(DeficitBound_A, deficit_q[cls] <= quantum_bytes(quantum_i[cls]
               ) + deficit_t'(DeficitSlackBytes))
  end

endmodule
