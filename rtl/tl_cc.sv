// Congestion controller. In per-class mode each class has an issue rate that a marked response
// lowers by rate >> shift, at most once per window, and that rises by a step after every period
// without a mark, up to full rate and never below the minimum. Per-peer mode applies the same
// rules to 64 peer rates in tl_cc_peer, and the mode that is not selected sits at full rate.

`include "tl_assert.svh"

module tl_cc
  import tl_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input cfg_cc_t     cfg_i,
    input link_width_e link_width_i,

    input logic   rsp_valid_i,
    input class_t rsp_cls_i,
    input peer_t  rsp_peer_i,
    input logic   rsp_mark_i,

    // Only the charge of a grant is used
    /* verilator lint_off UNUSEDSIGNAL */
    input sched_status_t grant_status_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output rate_t      [NumClasses-1:0] rate_o,
    output logic       [  NumPeers-1:0] peer_limited_o,
    output logic       [  NumPeers-1:0] peer_deep_o,
    output cc_status_t                  status_o
);

  logic class_mode;
  logic response_marked;

  assign class_mode = cfg_i.mode == CcClass;
  assign response_marked = rsp_valid_i && rsp_mark_i;

  typedef logic [CycleCountWidth:0] count_t;

  // Marks are registered first so the decrease starts from flops
  logic   mark_valid_q;
  class_t mark_cls_q;
  peer_t  mark_peer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_valid_q <= 1'b0;
      mark_cls_q   <= '0;
      mark_peer_q  <= '0;
    end else begin
      mark_valid_q <= response_marked;
      mark_cls_q   <= rsp_cls_i;
      mark_peer_q  <= rsp_peer_i;
    end
  end

  // Peer rates and buckets
  tl_cc_peer u_peer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .link_width_i     (link_width_i),
      .mark_valid_i     (mark_valid_q),
      .mark_peer_i      (mark_peer_q),
      .charge_valid_i   (grant_status_i.valid),
      .charge_peer_i    (grant_status_i.peer),
      .charge_bytes_i   (grant_status_i.bytes),
      .peer_limited_o   (peer_limited_o),
      .peer_deep_o      (peer_deep_o),
      .peer_rate_o      (status_o.peer_rate),
      .peer_rate_valid_o(status_o.peer_rate_valid)
  );

  // One decrease per cycle at most, computed for the marked class only
  rate_t marked_rate;
  rate_t lowered_rate;
  rate_t decrement;

  rate_t [NumClasses-1:0] rate_q;
  rate_t [NumClasses-1:0] rate_d;
  cycles_t [NumClasses-1:0] since_cut_q;
  cycles_t [NumClasses-1:0] since_cut_d;
  cycles_t [NumClasses-1:0] since_mark_q;
  cycles_t [NumClasses-1:0] since_mark_d;

  assign marked_rate = rate_q[mark_cls_q];
  assign decrement = marked_rate >> cfg_i.shift;
  assign lowered_rate = (marked_rate - decrement < cfg_i.min_rate) ? cfg_i.min_rate :
      marked_rate - decrement;

  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      logic   marked;
      count_t since_mark_next;
      count_t raised;

      marked = mark_valid_q && mark_cls_q == class_t'(cls);
      since_mark_next = count_t'(since_mark_q[cls]) + 1'b1;
      raised = count_t'(rate_q[cls]) + count_t'(cfg_i.step);

      rate_d[cls] = rate_q[cls];
      since_cut_d[cls] = (since_cut_q[cls] == '1) ? since_cut_q[cls] : since_cut_q[cls] + 1'b1;
      since_mark_d[cls] = cycles_t'(since_mark_next);

      if (!class_mode) begin
        rate_d[cls] = rate_t'(RateOne);
        since_cut_d[cls] = '1;
        since_mark_d[cls] = '0;
      end else if (marked) begin
        since_mark_d[cls] = '0;
        if (since_cut_q[cls] >= cfg_i.window) begin
          rate_d[cls] = lowered_rate;
          since_cut_d[cls] = '0;
        end
      end else if (since_mark_next >= count_t'(cfg_i.period)) begin
        since_mark_d[cls] = '0;
        rate_d[cls] = (raised > count_t'(RateOne)) ? rate_t'(RateOne) : rate_t'(raised);
      end

      if (class_mode && rate_d[cls] < cfg_i.min_rate) begin
        rate_d[cls] = cfg_i.min_rate;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_q       <= {NumClasses{rate_t'(RateOne)}};
      since_cut_q  <= {NumClasses{cycles_t'('1)}};
      since_mark_q <= '0;
    end else begin
      rate_q       <= rate_d;
      since_cut_q  <= since_cut_d;
      since_mark_q <= since_mark_d;
    end
  end

  assign rate_o = rate_q;

  assign status_o.mark_evt = mark_valid_q;
  assign status_o.mark_cls = mark_cls_q;
  assign status_o.rate = rate_q;

`ifndef SYNTHESIS
  // A MIN_RATE above full rate is legal and holds every rate at it, and a rate taken up that way
  // stays above full until its next raise, so the check allows the highest floor seen
  rate_t highest_floor_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      highest_floor_q <= rate_t'(RateOne);
    end else if (cfg_i.min_rate > highest_floor_q) begin
      highest_floor_q <= cfg_i.min_rate;
    end
  end
`endif

  for (genvar cls = 0; cls < NumClasses; cls++) begin : gen_class_assert
    `TL_ASSERT(RateAtMostFull_A, rate_q[cls] <= highest_floor_q)
    `TL_ASSERT(FullWhenDisabled_A, !$past(class_mode) |-> rate_q[cls] == rate_t'(RateOne))
    `TL_ASSERT(RateAboveMinimum_A,
               $past(
                   class_mode
               ) && $stable(
                   cfg_i.min_rate
               ) && cfg_i.min_rate <= rate_t'(RateOne) |-> rate_q[cls] >= cfg_i.min_rate)
  end

endmodule
