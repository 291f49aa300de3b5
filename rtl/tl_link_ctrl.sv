// Link control. After reset or a link down we send seen-clear init flits and ignore the peer for
// the quiet time, then take the peer's init and go active once the peer reports seeing ours.
// An active link goes down on PCS link-up low, a seen-clear init (the peer was reset), a broken
// message stream or the receive timeout, and every such link down pulses link_flush once.

`include "tl_assert.svh"

module tl_link_ctrl
  import tl_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    // The replay timeout belongs to the retry unit
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_link_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // PCS sideband
    input  logic        pcs_link_up_i,
    input  link_width_e pcs_width_i,
    output link_width_e pcs_width_req_o,
    output logic        pcs_retrain_o,
    input  logic        retrain_req_i,

    // Received headers, of which only the kind and init fields matter here
    input logic      rx_hdr_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input flit_hdr_t rx_hdr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      unpack_error_i,

    // Initialization flits
    input  credit_cnt_t  init_credit_i,
    output logic         send_init_o,
    output init_fields_t init_o,

    output logic         link_active_o,
    output logic         link_flush_o,
    output link_width_e  link_width_o,
    output link_status_t status_o
);

  link_state_e state_q;
  link_state_e state_d;
  cycles_t     timer_q;
  cycles_t     timer_d;
  cycles_t     rx_timeout;
  logic        rx_silent;
  logic        retrain;
  logic        seen_q;
  logic        seen_d;
  logic        non_init_q;
  logic        non_init_d;
  node_t       peer_node_q;
  link_width_e peer_width_q;
  logic        active;
  logic        link_up;
  logic        peer_init;
  logic        peer_reset;
  logic        drop;
  logic        flush_q;
  logic        link_down_evt_q;
  logic        link_up_evt_q;
  logic        retrain_q;
  link_width_e width_q;
  link_width_e width_req_q;
  link_width_e agreed_width;

  assign active = state_q inside {LinkActive, LinkRetrain};
  assign link_up = pcs_link_up_i && cfg_i.enable;
  assign peer_init = rx_hdr_valid_i && rx_hdr_i.kind == FlitInit;
  assign peer_reset = peer_init && !rx_hdr_i.init.seen;

  // The receive timeout is half the quiet time. The quiet time must outlast the longest round
  // trip plus the receive timeout, so that a peer still in the old session has gone down and
  // its flits have drained before we take an init again.
  assign rx_timeout = cfg_i.quiet_time >> 1;

  // A lane that corrupts every flit from the peer brings no good flit at all, and the peer's
  // count of NAKs and replay expiries cannot reach the retrain count before our receive timeout
  // takes the link down. We therefore ask for a retrain ourselves after half the receive
  // timeout without a good flit. The link still goes down at the full timeout, so the quiet
  // time rule is unchanged.
  assign rx_silent = state_q == LinkActive && cfg_i.retrain_count != '0 && rx_timeout > 1 &&
      timer_q == (rx_timeout >> 1);
  assign retrain = retrain_req_i || rx_silent;

  assign drop = active &&
      (peer_reset || unpack_error_i || (rx_timeout != '0 && timer_q >= rx_timeout));

  always_comb begin
    state_d    = state_q;
    timer_d    = (timer_q == '1) ? timer_q : timer_q + 1'b1;
    seen_d     = seen_q;
    non_init_d = non_init_q;

    unique case (state_q)
      LinkDown: begin
        timer_d = '0;
        if (link_up) begin
          state_d = LinkQuiet;
        end
      end

      LinkQuiet: begin
        if (timer_q >= cfg_i.quiet_time) begin
          state_d = LinkInit;
          timer_d = '0;
        end
      end

      LinkInit: begin
        if (peer_init) begin
          seen_d = 1'b1;
          if (rx_hdr_i.init.seen) begin
            state_d    = LinkActive;
            timer_d    = '0;
            non_init_d = 1'b0;
          end
        end
      end

      default: begin
        if (rx_hdr_valid_i) begin
          timer_d = '0;
          if (rx_hdr_i.kind != FlitInit) begin
            non_init_d = 1'b1;
          end
          if (state_q == LinkRetrain) begin
            state_d = LinkActive;
          end
        end
        if (retrain) begin
          state_d = LinkRetrain;
        end
        if (drop) begin
          state_d = LinkQuiet;
          timer_d = '0;
          seen_d  = 1'b0;
        end
      end
    endcase

    if (!link_up) begin
      state_d = LinkDown;
      timer_d = '0;
      seen_d  = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= LinkDown;
      timer_q         <= '0;
      seen_q          <= 1'b0;
      non_init_q      <= 1'b0;
      peer_node_q     <= '0;
      peer_width_q    <= WidthX1;
      flush_q         <= 1'b0;
      link_down_evt_q <= 1'b0;
      link_up_evt_q   <= 1'b0;
      retrain_q       <= 1'b0;
    end else begin
      state_q         <= state_d;
      timer_q         <= timer_d;
      seen_q          <= seen_d;
      non_init_q      <= non_init_d;
      flush_q         <= active && !(state_d inside {LinkActive, LinkRetrain});
      link_down_evt_q <= active && !(state_d inside {LinkActive, LinkRetrain});
      link_up_evt_q   <= !active && state_d == LinkActive;
      retrain_q       <= active && !drop && link_up && retrain;
      if (state_q == LinkInit && peer_init) begin
        peer_node_q  <= rx_hdr_i.init.node;
        peer_width_q <= rx_hdr_i.init.max_width;
      end
    end
  end

  // Width: the smaller maximum once active, and never above the requested width
  always_comb begin
    agreed_width = cfg_i.max_width;
    if (active && peer_width_q < agreed_width) begin
      agreed_width = peer_width_q;
    end
    if (cfg_i.req_width < agreed_width) begin
      agreed_width = cfg_i.req_width;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      width_q     <= WidthX1;
      width_req_q <= WidthX1;
    end else begin
      width_q     <= pcs_width_i;
      width_req_q <= agreed_width;
    end
  end

  assign pcs_width_req_o = width_req_q;
  assign pcs_retrain_o   = retrain_q;
  assign link_width_o    = width_q;
  assign link_active_o   = active;
  assign link_flush_o    = flush_q;

  assign send_init_o = (state_q inside {LinkQuiet, LinkInit}) || (active && !non_init_q);

  always_comb begin
    init_o           = '0;
    init_o.node      = cfg_i.node_id;
    init_o.max_width = cfg_i.max_width;
    init_o.seen      = active || (state_q == LinkInit && seen_q);
    init_o.credits   = init_credit_i;
  end

  always_comb begin
    status_o               = '0;
    status_o.state         = state_q;
    status_o.width         = width_q;
    status_o.peer_node     = peer_node_q;
    status_o.link_down_evt = link_down_evt_q;
    status_o.link_up_evt   = link_up_evt_q;
    status_o.retrain_evt   = retrain_q;
  end

  `TL_ASSERT(FlushOnLeavingActive_A, link_flush_o |-> !link_active_o && $past(link_active_o))
  `TL_ASSERT(NoFlushAtActivation_A, link_active_o && !$past(link_active_o) |-> !link_flush_o)
  `TL_ASSERT(QuietBeforeInit_A, state_q == LinkInit && $past(state_q) == LinkQuiet |-> $past
                                (timer_q) >= $past(cfg_i.quiet_time))
  `TL_ASSERT(SeenClearWhileQuiet_A, state_q == LinkQuiet |-> send_init_o && !init_o.seen)
  `TL_ASSERT(RetrainPulse_A, pcs_retrain_o |=> !pcs_retrain_o || $past(retrain))
  `TL_ASSERT_KNOWN(ActiveKnown_A, link_active_o)
  `TL_ASSERT_KNOWN(FlushKnown_A, link_flush_o)
  `TL_COVER(PeerReset_C, active && peer_reset)
  `TL_COVER(RxSilentRetrain_C, rx_silent && !drop && link_up)
  `TL_COVER(RxTimeout_C, active && rx_timeout != '0 && timer_q >= rx_timeout)
  `TL_COVER(StaleSeenSetIgnored_C, active && peer_init && rx_hdr_i.init.seen)

endmodule
