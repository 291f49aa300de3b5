// Simulation check of the grant path: the fit flags that the scheduler reads were worked out for
// the head it sees, for every class list and for the returned head. We keep our own copy of the
// head that each flag set was registered for.

`include "tl_assert.svh"

module tl_fit_check
  import tl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input rq_head_t     [NumClasses-1:0][1:0] head_i,
    input rq_head_t     [NumClasses-1:0][1:0] head_next_i,
    input rq_head_t     [NumClasses-1:0][1:0] head_if_kept_i,
    input rq_head_t     [NumClasses-1:0][1:0] head_if_popped_i,
    input rq_ret_head_t                       ret_if_kept_i,
    input rq_ret_head_t                       ret_head_i,
    // The home of a grant does not matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input grant_t                             grant_i
    /* verilator lint_on UNUSEDSIGNAL */
);

`ifndef SYNTHESIS
  rq_head_t [NumClasses-1:0][1:0] fit_head_q;
  logic [NumClasses-1:0][1:0] popping_q;
  rq_head_t [NumClasses-1:0][1:0] shown;
  rq_ret_head_t ret_fit_head_q;
  logic class_popped;
  logic returned;

  // A deferral pops its class list as a grant does, a returned grant pops none
  assign class_popped = grant_pops_class(grant_i);
  assign returned = grant_i.valid && grant_i.kind == GrantReturn;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fit_head_q <= '0;
      popping_q <= '0;
      ret_fit_head_q <= '0;
    end else begin
      ret_fit_head_q <= returned ? '0 : ret_if_kept_i;
      for (int unsigned cls = 0; cls < NumClasses; cls++) begin
        for (int unsigned dir = 0; dir < 2; dir++) begin
          popping_q[cls][dir] <= class_popped && grant_i.cls == class_t'(cls) &&
              grant_i.dir == dir_e'(dir);
          fit_head_q[cls][dir] <= (class_popped && grant_i.cls == class_t'(cls) &&
                                   grant_i.dir == dir_e'(dir)) ?
              head_if_popped_i[cls][dir] : head_if_kept_i[cls][dir];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      for (int unsigned dir = 0; dir < 2; dir++) begin
        shown[cls][dir] = popping_q[cls][dir] ? head_next_i[cls][dir] : head_i[cls][dir];
      end
    end
  end

  // The first cycle after reset shows the heads of no flag set yet
  logic started_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  for (genvar cls = 0; cls < NumClasses; cls++) begin : g_class
    for (genvar dir = 0; dir < 2; dir++) begin : g_dir
      `TL_ASSERT(FitMatchesHead_A,
                 started_q |-> shown[cls][dir].valid == fit_head_q[cls][dir].valid &&
                 (!shown[cls][dir].valid || shown[cls][dir] == fit_head_q[cls][dir]))
    end
  end

  `TL_ASSERT(
      RetFitMatchesHead_A,
      started_q |-> ret_head_i.head.valid == ret_fit_head_q.head.valid && (!ret_head_i.head.valid || ret_head_i == ret_fit_head_q))
`endif

endmodule
