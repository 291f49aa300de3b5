// Go-back-N delivery through two retry units joined by a lossy channel

`include "tl_assert.svh"

module retry_props
  import tl_pkg::*;
#(
    parameter int unsigned StimWidth = 64
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [StimWidth-1:0] stim_i,
    output logic                 progress_o
);

  localparam int unsigned FlitNumberWidth = 16;
  localparam int unsigned TagOffset = SlotWidth;
  localparam int unsigned TagWidth = FlitNumberWidth + BeatIndexWidth;
  // Short enough that a lost acknowledgment is replayed within the proof depth
  localparam cycles_t ReplayTimeout = cycles_t'(24);
  localparam int unsigned CorruptBit = TagOffset + TagWidth + 7;
  localparam int unsigned NumSides = 2;
  localparam int unsigned SenderSide = 0;
  localparam int unsigned ReceiverSide = 1;

  typedef logic [FlitNumberWidth-1:0] flit_number_t;
  typedef logic [BeatIndexWidth-1:0] beat_index_t;

  // Reset in the first cycle
  logic initialized_q = 1'b0;

  always_ff @(posedge clk_i) begin
    initialized_q <= 1'b1;
  end

  always_comb begin
    if (!initialized_q) begin
      `TL_ASSUME_IMM(StartInReset_M, !rst_ni)
    end
  end

  // Both sides are up from reset, with a short replay timer and no retrain
  cfg_link_t cfg;

  always_comb begin
    cfg                = '0;
    cfg.max_width      = WidthX4;
    cfg.req_width      = WidthX4;
    cfg.replay_timeout = ReplayTimeout;
    cfg.retrain_count  = '1;
    cfg.enable         = 1'b1;
  end

  // Data flits from the sender's packer. Every beat carries its flit number and beat index in
  // slot 1, so the receiver output shows which beat of which flit it is.
  logic src_valid_q;
  beat_index_t src_index_q;
  flit_number_t src_flit_q;
  logic src_ready;
  logic src_take;
  line_t src_beat;

  assign src_take = src_valid_q && src_ready;

  always_comb begin
    src_beat = '0;
    src_beat[TagOffset+:TagWidth] = {src_flit_q, src_index_q};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_valid_q <= 1'b0;
      src_index_q <= '0;
      src_flit_q  <= '0;
    end else begin
      if (!src_valid_q || src_take) begin
        src_valid_q <= stim_i[0];
      end
      if (src_take) begin
        src_index_q <= src_index_q + 1'b1;
        if (src_index_q == beat_index_t'(BeatsPerFlit - 1)) begin
          src_flit_q <= src_flit_q + 1'b1;
        end
      end
    end
  end

  // Retry units and the channel between them
  logic [NumSides-1:0] tx_valid;
  logic [NumSides-1:0] tx_ready;
  line_t [NumSides-1:0] tx_data;
  logic [NumSides-1:0] tx_sof;
  logic [NumSides-1:0] rx_valid_q;
  line_t [NumSides-1:0] rx_data_q;
  logic [NumSides-1:0] rx_sof_q;
  logic [NumSides-1:0] beat_valid;
  line_t [NumSides-1:0] beat;
  beat_index_t [NumSides-1:0] beat_index;
  logic [NumSides-1:0] replay_seen;
  logic [NumSides-1:0] lost_seen;

  for (genvar side = 0; side < NumSides; side++) begin : g_side
    localparam int unsigned StimBase = 4 + 8 * side;
    localparam int unsigned Peer = NumSides - 1 - side;

    logic tx_beat_valid;
    logic tx_beat_ready;
    logic rx_hdr_valid;
    flit_hdr_t rx_hdr;
    retry_status_t status;
    logic retrain;

    // Only the sender has data flits; the receiver sends control flits with its acks
    assign tx_beat_valid = (side == SenderSide) ? src_valid_q : 1'b0;
    if (side == SenderSide) begin : g_source
      assign src_ready = tx_beat_ready;
    end

    // verilator lint_off PINCONNECTEMPTY
    tl_retry u_retry (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .cfg_i          (cfg),
        .link_active_i  (1'b1),
        .link_flush_i   (1'b0),
        .send_init_i    (1'b0),
        .init_i         ('0),
        .tx_beat_valid_i(tx_beat_valid),
        .tx_beat_ready_o(tx_beat_ready),
        .tx_beat_i      (src_beat),
        .tx_beat_index_i(src_index_q),
        .credit_cnt_i   ('0),
        .pcs_tx_valid_o (tx_valid[side]),
        .pcs_tx_ready_i (tx_ready[side]),
        .pcs_tx_data_o  (tx_data[side]),
        .pcs_tx_sof_o   (tx_sof[side]),
        .pcs_rx_valid_i (rx_valid_q[side]),
        .pcs_rx_data_i  (rx_data_q[side]),
        .pcs_rx_sof_i   (rx_sof_q[side]),
        .rx_hdr_valid_o (rx_hdr_valid),
        .rx_hdr_o       (rx_hdr),
        .rx_beat_valid_o(beat_valid[side]),
        .rx_beat_o      (beat[side]),
        .rx_beat_index_o(beat_index[side]),
        .retrain_o      (retrain),
        .status_o       (status)
    );
    // verilator lint_on PINCONNECTEMPTY

    assign tx_ready[side] = stim_i[StimBase] || stim_i[StimBase+4];

    // Channel towards the peer: one register stage that can lose a whole flit or flip a bit
    // of any beat, so the peer sees a bad CRC
    logic drop_q;
    logic drop;
    logic corrupt;
    logic send;

    assign drop    = tx_sof[side] ? (stim_i[StimBase+1] && stim_i[StimBase+5] && stim_i[StimBase+6]) :
        drop_q;
    assign corrupt = stim_i[StimBase+2] && stim_i[StimBase+3] && stim_i[StimBase+7] && stim_i[0];
    assign send = tx_valid[side] && tx_ready[side];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        drop_q           <= 1'b0;
        rx_valid_q[Peer] <= 1'b0;
        rx_data_q[Peer]  <= '0;
        rx_sof_q[Peer]   <= 1'b0;
        lost_seen[side]  <= 1'b0;
      end else begin
        if (send) begin
          drop_q <= drop;
        end
        rx_valid_q[Peer] <= send && !drop;
        rx_data_q[Peer]  <= tx_data[side] ^ (line_t'(corrupt) << CorruptBit);
        rx_sof_q[Peer]   <= tx_sof[side];
        if (send && (drop || corrupt)) begin
          lost_seen[side] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        replay_seen[side] <= 1'b0;
      end else if (status.replay_evt) begin
        replay_seen[side] <= 1'b1;
      end
    end

    logic unused_side;
    assign unused_side = ^{rx_hdr_valid, rx_hdr, retrain, status};
  end

  // Receiver output: every beat of every flit exactly once and in order
  flit_number_t expected_flit_q;
  beat_index_t expected_index_q;
  logic [TagWidth-1:0] offered_q;
  logic [TagWidth-1:0] delivered_tag;
  logic deliver;
  logic in_order;
  logic not_ahead;
  logic sender_quiet;

  assign deliver = beat_valid[ReceiverSide];
  assign delivered_tag = beat[ReceiverSide][TagOffset+:TagWidth];
  assign in_order = !deliver || ((beat_index[ReceiverSide] == expected_index_q) &&
      (delivered_tag == {expected_flit_q, expected_index_q}));
  // Nothing comes out that the packer has not handed over yet
  assign not_ahead = !deliver || ({expected_flit_q, expected_index_q} < offered_q);
  // The receiver sends no data flits, so the sender delivers none
  assign sender_quiet = !beat_valid[SenderSide];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_flit_q  <= '0;
      expected_index_q <= '0;
      offered_q        <= '0;
    end else begin
      if (deliver) begin
        {expected_flit_q, expected_index_q} <= {expected_flit_q, expected_index_q} + 1'b1;
      end
      if (src_take) begin
        offered_q <= offered_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      `TL_ASSERT_IMM(DeliveredInOrder_A, in_order)
      `TL_ASSERT_IMM(DeliveredNotAhead_A, not_ahead)
      `TL_ASSERT_IMM(SenderQuiet_A, sender_quiet)
    end
  end

  `TL_ASSERT(DeliveredInOrder_C, in_order)
  `TL_ASSERT(DeliveredNotAhead_C, not_ahead)
  `TL_ASSERT(SenderQuiet_C, sender_quiet)

  // Reachability: the last beat of a third flit delivered after a loss and a replay, so the
  // bounded proof is not vacuous
  logic recovered;

  assign recovered = deliver && lost_seen[SenderSide] && replay_seen[SenderSide] &&
      (expected_flit_q >= flit_number_t'(2)) &&
      (expected_index_q == beat_index_t'(BeatsPerFlit - 1));

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      RecoveredAfterLoss_V : cover (recovered);
    end
  end
`endif

  `TL_COVER(RecoveredAfterLoss_C, recovered)

  assign progress_o = deliver;

  // Only the low stimulus bits are used
  logic unused_stim;
  assign unused_stim = ^stim_i[StimWidth-1:20];

endmodule
