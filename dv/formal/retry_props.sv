// Go-back-N delivery through two retry units joined by a lossy channel

`include "tl_assert.svh"

module retry_props
  import tl_pkg::*;
#(
    parameter int unsigned StimWidth = 64,
    parameter int unsigned SequenceWidth = 3,
    parameter int unsigned ReplayDepth = 4,
    parameter int unsigned FlitBeats = 1,
    parameter int unsigned TimerWidth = 5,
    // Short enough that a lost acknowledgment is replayed within the proof depth
    parameter int unsigned ReplayTimeout = 12
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [StimWidth-1:0] stim_i,
    output logic                 progress_o
);

  // Flit numbers wrap, and every comparison of them is modular. Three bits more than the
  // sequence number leave room for the replay window on either side.
  localparam int unsigned FlitNumberWidth = SequenceWidth + 3;
  localparam int unsigned IndexWidth = (FlitBeats > 1) ? $clog2(FlitBeats) : 1;
  localparam int unsigned TagOffset = SlotWidth;
  localparam int unsigned TagWidth = FlitNumberWidth + IndexWidth;
  localparam int unsigned CorruptBit = TagOffset + TagWidth + 7;
  localparam int unsigned NumSides = 2;
  localparam int unsigned SenderSide = 0;
  localparam int unsigned ReceiverSide = 1;

  typedef logic [FlitNumberWidth-1:0] flit_number_t;
  typedef logic [IndexWidth-1:0] beat_index_t;
  typedef logic [TagWidth-1:0] tag_t;

  localparam beat_index_t LastBeat = beat_index_t'(FlitBeats - 1);
  localparam flit_number_t SequenceCount = flit_number_t'(1 << SequenceWidth);

  function automatic tag_t next_tag(tag_t tag);
    if (tag[IndexWidth-1:0] == LastBeat) begin
      return {tag[TagWidth-1-:FlitNumberWidth] + 1'b1, beat_index_t'(0)};
    end
    return tag + 1'b1;
  endfunction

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
    cfg.replay_timeout = cycles_t'(ReplayTimeout);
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
        {src_flit_q, src_index_q} <= next_tag({src_flit_q, src_index_q});
      end
    end
  end

  // Retry units and the channel between them
  logic [NumSides-1:0] tx_valid;
  logic [NumSides-1:0] tx_ready;
  line_t [NumSides-1:0] tx_data;
  logic [NumSides-1:0] tx_sof;
  logic [NumSides-1:0] rx_valid;
  line_t [NumSides-1:0] rx_data;
  logic [NumSides-1:0] rx_sof;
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
    tl_retry #(
        .SequenceWidth(SequenceWidth),
        .ReplayDepth  (ReplayDepth),
        .FlitBeats    (FlitBeats),
        .TimerWidth   (TimerWidth)
    ) u_retry (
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
        .pcs_link_up_i  (1'b1),
        .pcs_rx_valid_i (rx_valid[side]),
        .pcs_rx_data_i  (rx_data[side]),
        .pcs_rx_sof_i   (rx_sof[side]),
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

    // Channel towards the peer, which can lose a whole flit or flip a bit of any beat, so the
    // peer sees a bad CRC. It has no register stage of its own, which keeps the round trip and
    // with it the proof depth short, because the receiver registers its input anyway.
    logic drop_q;
    logic drop;
    logic corrupt;
    logic send;

    assign drop    = tx_sof[side] ? (stim_i[StimBase+1] && stim_i[StimBase+5] && stim_i[StimBase+6]) :
        drop_q;
    assign corrupt = stim_i[StimBase+2] && stim_i[StimBase+3] && stim_i[StimBase+7] && stim_i[0];
    assign send = tx_valid[side] && tx_ready[side];

    assign rx_valid[Peer] = send && !drop;
    assign rx_data[Peer]  = tx_data[side] ^ (line_t'(corrupt) << CorruptBit);
    assign rx_sof[Peer]   = tx_sof[side];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        drop_q          <= 1'b0;
        lost_seen[side] <= 1'b0;
      end else begin
        if (send) begin
          drop_q <= drop;
        end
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
  tag_t expected_q;
  tag_t offered_q;
  tag_t delivered_tag;
  flit_number_t expected_flit;
  logic deliver;
  logic in_order;
  logic not_ahead;
  logic sender_quiet;

  assign deliver = beat_valid[ReceiverSide];
  assign delivered_tag = beat[ReceiverSide][TagOffset+:TagWidth];
  assign expected_flit = expected_q[TagWidth-1-:FlitNumberWidth];
  assign in_order = !deliver || ((beat_index[ReceiverSide] == expected_q[IndexWidth-1:0]) &&
      (delivered_tag == expected_q));
  // Nothing comes out that the packer has not handed over yet
  assign not_ahead = !deliver || (offered_q - expected_q - 1'b1 < tag_t'(1 << (TagWidth - 1)));
  // The receiver sends no data flits, so the sender delivers none
  assign sender_quiet = !beat_valid[SenderSide];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= '0;
      offered_q  <= '0;
    end else begin
      if (deliver) begin
        expected_q <= next_tag(expected_q);
      end
      if (src_take) begin
        offered_q <= next_tag(offered_q);
      end
    end
  end

  // Sender side of the wire: a data flit carries the sequence number of its flit and lies within
  // the replay window behind the packer. It follows the last data flit sent, goes back by at
  // most the replay depth, or jumps forward only past flits that the receiver has delivered.
  flit_hdr_t wire_hdr;
  flit_number_t wire_flit;
  flit_number_t last_wire_flit_q;
  logic wire_data;
  logic sent_any_q;
  logic wire_seq_ok;
  logic wire_window_ok;
  logic wire_no_skip;
  flit_number_t wire_step;

  // A rewind goes back by at most the replay depth
  localparam flit_number_t RewindLimit = flit_number_t'(0) - flit_number_t'(ReplayDepth);

  assign wire_hdr = flit_hdr_t'(tx_data[SenderSide][SlotWidth-1:0]);
  assign wire_flit = tx_data[SenderSide][TagOffset+IndexWidth+:FlitNumberWidth];
  assign wire_data = tx_valid[SenderSide] && tx_ready[SenderSide] && tx_sof[SenderSide] &&
      wire_hdr.kind == FlitData;
  assign wire_seq_ok = !wire_data ||
      wire_hdr.seq == seq_t'(wire_flit[SequenceWidth-1:0]);
  assign wire_window_ok = !wire_data || (src_flit_q - wire_flit <= flit_number_t'(ReplayDepth));
  assign wire_step = wire_flit - last_wire_flit_q - 1'b1;
  assign wire_no_skip = !wire_data || (sent_any_q ? (wire_step == '0 || wire_step >= RewindLimit ||
      expected_flit - wire_flit <= flit_number_t'(ReplayDepth)) : wire_flit == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_any_q       <= 1'b0;
      last_wire_flit_q <= '0;
    end else if (wire_data) begin
      sent_any_q       <= 1'b1;
      last_wire_flit_q <= wire_flit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      `TL_ASSERT_IMM(DeliveredInOrder_A, in_order)
      `TL_ASSERT_IMM(DeliveredNotAhead_A, not_ahead)
      `TL_ASSERT_IMM(SenderQuiet_A, sender_quiet)
      `TL_ASSERT_IMM(WireSeqMatches_A, wire_seq_ok)
      `TL_ASSERT_IMM(WireInWindow_A, wire_window_ok)
      `TL_ASSERT_IMM(WireNoSkip_A, wire_no_skip)
    end
  end

  `TL_ASSERT(DeliveredInOrder_C, in_order)
  `TL_ASSERT(DeliveredNotAhead_C, not_ahead)
  `TL_ASSERT(SenderQuiet_C, sender_quiet)
  `TL_ASSERT(WireSeqMatches_C, wire_seq_ok)
  `TL_ASSERT(WireInWindow_C, wire_window_ok)
  `TL_ASSERT(WireNoSkip_C, wire_no_skip)

  // Events that the bounded proof must reach within its depth, so that it is not vacuous. The
  // NAK is taken from inside the sender, because a running replay shows on no port.
  logic nak_in_replay;
  logic nak_in_replay_q;
  logic last_beat;
  logic recovered;
  logic wrapped;
  logic wrapped_after_loss;
  logic delivered_after_nak;

  assign nak_in_replay = g_side[SenderSide].u_retry.u_tx.nak_received &&
      g_side[SenderSide].u_retry.u_tx.replaying;
  assign last_beat = deliver && expected_q[IndexWidth-1:0] == LastBeat;
  assign recovered = last_beat && lost_seen[SenderSide] && replay_seen[SenderSide] &&
      expected_flit >= flit_number_t'(2);
  assign wrapped = last_beat && expected_flit == SequenceCount;
  assign wrapped_after_loss = wrapped && lost_seen[SenderSide] && replay_seen[SenderSide];
  assign delivered_after_nak = last_beat && nak_in_replay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nak_in_replay_q <= 1'b0;
    end else if (nak_in_replay) begin
      nak_in_replay_q <= 1'b1;
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      RecoveredAfterLoss_V : cover (recovered);
      SequenceWrap_V : cover (wrapped);
      WrapAfterLoss_V : cover (wrapped_after_loss);
      NakDuringReplay_V : cover (nak_in_replay);
      DeliveredAfterNak_V : cover (delivered_after_nak);
    end
  end
`endif

  `TL_COVER(RecoveredAfterLoss_C, recovered)
  `TL_COVER(SequenceWrap_C, wrapped)
  `TL_COVER(WrapAfterLoss_C, wrapped_after_loss)
  `TL_COVER(NakDuringReplay_C, nak_in_replay)
  `TL_COVER(DeliveredAfterNak_C, delivered_after_nak)

  assign progress_o = deliver;

  // Only the low stimulus bits are used
  logic unused_stim;
  assign unused_stim = ^stim_i[StimWidth-1:20];

endmodule
