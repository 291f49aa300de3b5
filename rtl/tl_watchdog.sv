// Starvation watchdog. Per class we count the cycles that a backlogged class has gone
// without a change of its list head and restart when a grant or a deferral pops it. Once the
// count reaches the threshold the class is expired until its next grant, and each expiry gives
// one event. A deferral of an expired class's head leaves the class expired, because the class
// has still not been served and its next head must not wait a whole threshold again. The list popped in the last cycle is popped a cycle late, so we look behind its
// head. A grant of the returned head pops no class list and leaves the count alone.
//
// A second count per class times deferred fronts of the class that a peer or class limit holds
// on their lists. At the threshold the class's held fronts are due and may return past their
// limits, and the first one loaded that way restarts the count.

`include "tl_assert.svh"

module tl_watchdog
  import tl_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    input  cfg_wd_t cfg_i,

    // Only the valid bits of the heads and the list of a grant matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input rq_head_t [NumClasses-1:0][1:0] head_i,
    input rq_head_t [NumClasses-1:0][1:0] head_next_i,
    input grant_t                         grant_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [NumClasses-1:0] front_held_i,
    input logic [NumClasses-1:0] front_taken_i,

    output logic       [NumClasses-1:0] expired_o,
    output logic       [NumClasses-1:0] front_due_o,
    output wd_status_t                  status_o
);

  cycles_t [NumClasses-1:0] wait_q;
  cycles_t [NumClasses-1:0] wait_d;
  logic [NumClasses-1:0] expired_q;
  logic [NumClasses-1:0] expired_d;
  logic [NumClasses-1:0] expire_evt_q;
  logic [NumClasses-1:0] backlogged;
  logic [NumClasses-1:0] granted;
  logic [NumClasses-1:0] restarted;
  logic [NumClasses-1:0][1:0] popping_q;
  logic [NumClasses-1:0][1:0] head_valid;
  logic pop;

  assign pop = grant_pops_class(grant_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      popping_q <= '0;
    end else begin
      popping_q <= '0;
      if (pop) begin
        popping_q[grant_i.cls][grant_i.dir] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      for (int unsigned dir = 0; dir < 2; dir++) begin
        head_valid[cls][dir] = popping_q[cls][dir] ? head_next_i[cls][dir].valid :
            head_i[cls][dir].valid;
      end
      backlogged[cls] = head_valid[cls] != '0;
      granted[cls] = pop && grant_i.cls == class_t'(cls);
      restarted[cls] = granted[cls] && !(grant_defers(grant_i) && expired_q[cls]);

      wait_d[cls] = '0;
      expired_d[cls] = 1'b0;
      if (backlogged[cls] && !restarted[cls]) begin
        wait_d[cls] = (wait_q[cls] == '1) ? wait_q[cls] : wait_q[cls] + 1'b1;
        expired_d[cls] = expired_q[cls] || wait_q[cls] >= cfg_i.threshold;
      end
    end
  end

  // Held deferred fronts
  cycles_t [NumClasses-1:0] front_wait_q;
  cycles_t [NumClasses-1:0] front_wait_d;
  logic [NumClasses-1:0] front_due_q;
  logic [NumClasses-1:0] front_due_d;
  logic [NumClasses-1:0] front_evt_q;

  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      front_wait_d[cls] = '0;
      front_due_d[cls] = 1'b0;
      if (front_held_i[cls] && !front_taken_i[cls]) begin
        front_wait_d[cls] = (front_wait_q[cls] == '1) ? front_wait_q[cls] :
            front_wait_q[cls] + 1'b1;
        front_due_d[cls] = front_due_q[cls] || front_wait_q[cls] >= cfg_i.threshold;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q       <= '0;
      expired_q    <= '0;
      front_wait_q <= '0;
      front_due_q  <= '0;
      expire_evt_q <= '0;
      front_evt_q  <= '0;
    end else begin
      wait_q       <= wait_d;
      expired_q    <= expired_d;
      front_wait_q <= front_wait_d;
      front_due_q  <= front_due_d;
      expire_evt_q <= expired_d & ~expired_q;
      front_evt_q  <= front_due_d & ~front_due_q;
    end
  end

  assign expired_o = expired_q;
  assign front_due_o = front_due_q;
  assign status_o.expired = expired_q;
  assign status_o.expire_evt = expire_evt_q;
  assign status_o.front_evt = front_evt_q;

  `TL_ASSERT(GrantOnlyBacklogged_A, pop |-> backlogged[grant_i.cls])

  for (genvar cls = 0; cls < NumClasses; cls++) begin : gen_class_assert
    `TL_ASSERT(
        ExpiredAfterThreshold_A,
        expired_q[cls] |-> $past(wait_q[cls]) >= $past(cfg_i.threshold) || $past(expired_q[cls]))
    `TL_ASSERT(GrantClearsExpiry_A,
               pop && !grant_defers(grant_i) && grant_i.cls == class_t'(cls) |=> !expired_q[cls])
    `TL_ASSERT(DeferKeepsExpiry_A, pop && grant_defers(grant_i) && grant_i.cls == class_t'(cls) &&
               expired_q[cls] && backlogged[cls] |=> expired_q[cls])
    `TL_ASSERT(EventOnRise_A, expire_evt_q[cls] |-> expired_q[cls] && !$past(expired_q[cls]))
    `TL_ASSERT(FrontEventOnRise_A,
               front_evt_q[cls] |-> front_due_q[cls] && !$past(front_due_q[cls]))
    `TL_ASSERT(FrontDueAfterThreshold_A, front_due_q[cls] |->
               $past(front_wait_q[cls]) >= $past(cfg_i.threshold) || $past(front_due_q[cls]))
    `TL_ASSERT(FrontTakenClearsDue_A, front_taken_i[cls] |=> !front_due_q[cls])
  end

endmodule
