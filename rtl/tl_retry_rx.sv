// Retry receiver. Beats from the PCS are framed by sof, checked by a running CRC and held in a
// staging RAM until the flit's CRC is known. A good data flit with the expected sequence number
// is then read out of the RAM to the unpacker one beat per cycle. The header of every good
// flit goes to the packer and link control, and while the link is active its ack and NAK go to
// the transmitter. A bad flit or a gap in the sequence opens a NAK episode, which sends one NAK
// and ends when the expected flit arrives.

`include "tl_assert.svh"

module tl_retry_rx
  import tl_pkg::*;
#(
    parameter int unsigned SequenceWidth = tl_pkg::SeqWidth,
    parameter int unsigned FlitBeats = tl_pkg::BeatsPerFlit,
    localparam int unsigned IndexWidth = (FlitBeats > 1) ? $clog2(FlitBeats) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic link_active_i,
    input logic link_flush_i,

    // PCS
    input logic  pcs_rx_valid_i,
    input line_t pcs_rx_data_i,
    input logic  pcs_rx_sof_i,

    // Unpacker, packer and link control
    output logic                       rx_hdr_valid_o,
    output flit_hdr_t                  rx_hdr_o,
    output logic                       rx_beat_valid_o,
    output line_t                      rx_beat_o,
    output logic      [IndexWidth-1:0] rx_beat_index_o,

    // Transmitter
    output logic [SequenceWidth-1:0] rx_ack_o,
    output logic                     nak_req_o,
    output logic                     peer_hdr_valid_o,
    output logic [SequenceWidth-1:0] peer_ack_o,
    output logic                     peer_nak_o,

    output logic crc_error_evt_o
);

  import tl_crc_pkg::Crc32Init;

  localparam int unsigned CrcBits = 32;
  localparam int unsigned CrcBeatBytes = LineBytes - 4;
  localparam logic [IndexWidth-1:0] LastBeat = IndexWidth'(FlitBeats - 1);
  localparam bit OneBeat = FlitBeats == 1;
  // Four flit slots where one would do, because the RAM wrapper keeps arrays of up to 4,096 bits
  // in flops. The register-file macro is 32 lines deep anyway, and with four slots a slot is
  // never written while it is read out.
  localparam int unsigned StageFlits = 4;
  localparam int unsigned StageSlotWidth = $clog2(StageFlits);
  localparam int unsigned StageLines = StageFlits * FlitBeats;
  localparam int unsigned StageAddrWidth = $clog2(StageLines);
  localparam int unsigned BeatAddrWidth = $clog2(FlitBeats);

  typedef logic [SequenceWidth-1:0] seq_num_t;
  typedef logic [IndexWidth-1:0] beat_index_t;

  typedef logic [StageSlotWidth-1:0] stage_slot_t;
  typedef logic [StageAddrWidth-1:0] stage_addr_t;

  function automatic beat_index_t next_beat(beat_index_t beat);
    return (beat == LastBeat) ? '0 : beat + 1'b1;
  endfunction

  function automatic stage_addr_t stage_line(stage_slot_t slot, beat_index_t beat);
    return (stage_addr_t'(slot) << BeatAddrWidth) | stage_addr_t'(beat);
  endfunction

  // ---------------------------------------------------------------------
  // Input register and framing
  // ---------------------------------------------------------------------

  logic  in_valid_q;
  line_t in_data_q;
  logic  in_sof_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_sof_q   <= 1'b0;
    end else begin
      in_valid_q <= pcs_rx_valid_i;
      in_sof_q   <= pcs_rx_sof_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pcs_rx_valid_i) begin
      in_data_q <= pcs_rx_data_i;
    end
  end

  logic                  framed_q;
  logic                  hunting_q;
  logic [IndexWidth-1:0] beat_q;
  logic                  take;
  logic                  broken;
  logic [IndexWidth-1:0] take_index;

  // A beat belongs to a flit when it carries sof or follows one without a gap in the count.
  // A new sof in the middle of a flit, or beats outside any flit, mean lost beats, and each
  // such break counts once as a bad flit.
  always_comb begin
    take = 1'b0;
    broken = 1'b0;
    take_index = beat_q;
    if (in_valid_q) begin
      if (in_sof_q) begin
        take = 1'b1;
        take_index = '0;
        broken = framed_q;
      end else if (framed_q) begin
        take = 1'b1;
      end else begin
        broken = !hunting_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      framed_q  <= 1'b0;
      hunting_q <= 1'b0;
      beat_q    <= '0;
    end else if (in_valid_q) begin
      if (take) begin
        framed_q  <= take_index != LastBeat;
        hunting_q <= 1'b0;
        beat_q    <= next_beat(take_index);
      end else begin
        hunting_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // CRC and staging
  // ---------------------------------------------------------------------

  flit_hdr_t               hdr_q;
  logic      [CrcBits-1:0] crc_q;
  logic      [CrcBits-1:0] crc_beat;
  logic      [CrcBits-1:0] crc_last;
  logic                    check_valid_q;
  logic                    check_good_q;
  logic                    crc_match;

  tl_crc32 #(
      .NumBytes(LineBytes)
  ) u_crc_beat (
      .crc_i (take_index == '0 ? Crc32Init : crc_q),
      .data_i(in_data_q),
      .crc_o (crc_beat)
  );

  tl_crc32 #(
      .NumBytes(CrcBeatBytes)
  ) u_crc_last (
      .crc_i (OneBeat ? Crc32Init : crc_q),
      .data_i(in_data_q[8*CrcBeatBytes-1:0]),
      .crc_o (crc_last)
  );

  assign crc_match = ~crc_last == in_data_q[AxiDataWidth-1-:CrcBits];

  // With one beat per flit the header is still in the input register at the check
  flit_hdr_t  in_hdr;
  flit_kind_e check_kind;

  assign in_hdr = flit_hdr_t'(in_data_q[SlotWidth-1:0]);
  assign check_kind = OneBeat ? in_hdr.kind : hdr_q.kind;

  always_ff @(posedge clk_i) begin
    if (take) begin
      crc_q <= crc_beat;
      if (take_index == '0) begin
        hdr_q <= in_hdr;
      end
    end
  end

  // An all-zero header is never sent, so it counts as a bad flit even with a good CRC.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
      check_good_q  <= 1'b0;
    end else begin
      check_valid_q <= broken || (take && take_index == LastBeat);
      check_good_q  <= !broken && crc_match && check_kind != FlitNone;
    end
  end

  // ---------------------------------------------------------------------
  // Acceptance, NAK episodes and delivery
  // ---------------------------------------------------------------------

  seq_num_t                   expect_q;
  logic                       episode_q;
  seq_num_t                   seq_ahead;
  seq_num_t                   hdr_seq;
  logic                       good;
  logic                       bad;
  logic                       in_order;
  logic                       gap;
  logic                       open_nak;
  logic                       deliver;
  logic                       delivering_q;
  logic      [IndexWidth-1:0] out_index_q;
  logic                       out_valid_q;
  logic      [IndexWidth-1:0] out_beat_index_q;

  logic                       hdr_valid_q;
  flit_hdr_t                  hdr_out_q;
  logic                       peer_hdr_valid_q;
  logic                       nak_req_q;
  logic                       crc_error_q;

  assign good = check_valid_q && check_good_q;
  assign bad = check_valid_q && !check_good_q;
  assign hdr_seq = hdr_q.seq[SequenceWidth-1:0];
  assign seq_ahead = hdr_seq - expect_q;
  assign in_order = good && hdr_q.kind == FlitData && seq_ahead == '0;

  // Ahead means within half the sequence space past the expected number. Anything else is a
  // replayed duplicate and is dropped without a NAK.
  assign gap = good && hdr_q.kind == FlitData && seq_ahead != '0 && !seq_ahead[SequenceWidth-1];
  assign deliver = link_active_i && !link_flush_i && in_order;
  assign open_nak = link_active_i && !link_flush_i && !episode_q && (bad || gap);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q         <= '0;
      episode_q        <= 1'b0;
      delivering_q     <= 1'b0;
      out_index_q      <= '0;
      out_valid_q      <= 1'b0;
      out_beat_index_q <= '0;
    end else if (link_flush_i) begin
      expect_q         <= '0;
      episode_q        <= 1'b0;
      delivering_q     <= 1'b0;
      out_index_q      <= '0;
      out_valid_q      <= 1'b0;
      out_beat_index_q <= '0;
    end else begin
      if (deliver) begin
        expect_q  <= expect_q + 1'b1;
        episode_q <= 1'b0;
      end else if (open_nak) begin
        episode_q <= 1'b1;
      end

      out_valid_q <= deliver || delivering_q;
      if (deliver) begin
        delivering_q     <= !OneBeat;
        out_index_q      <= next_beat('0);
        out_beat_index_q <= '0;
      end else if (delivering_q) begin
        delivering_q     <= out_index_q != LastBeat;
        out_index_q      <= next_beat(out_index_q);
        out_beat_index_q <= out_index_q;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Staging RAM
  // ---------------------------------------------------------------------

  // The receive slot moves on after the last beat of a flit, so a flit that breaks off is
  // overwritten by the next one. A flit is checked in the cycle after its last beat, when it
  // sits in the slot just behind the receive slot.
  stage_slot_t wr_slot_q;
  stage_slot_t rd_slot_q;
  stage_slot_t check_slot;
  logic        rd_en;
  stage_addr_t rd_addr;
  line_t       rd_data;

  assign check_slot = wr_slot_q - 1'b1;
  assign rd_en = deliver || delivering_q;
  assign rd_addr = deliver ? stage_line(check_slot, '0) : stage_line(rd_slot_q, out_index_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_slot_q <= '0;
      rd_slot_q <= '0;
    end else begin
      if (take && take_index == LastBeat) begin
        wr_slot_q <= wr_slot_q + 1'b1;
      end
      if (deliver) begin
        rd_slot_q <= check_slot;
      end
    end
  end

  // The read data holds between reads and is looked at only with rx_beat_valid_o
  tl_ram_1r1w #(
      .Width(AxiDataWidth),
      .Depth(StageLines)
  ) u_stage_ram (
      .clk_i    (clk_i),
      .wr_en_i  (take),
      .wr_addr_i(stage_line(wr_slot_q, take_index)),
      .wr_data_i(in_data_q),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_valid_q      <= 1'b0;
      hdr_out_q        <= '0;
      peer_hdr_valid_q <= 1'b0;
      nak_req_q        <= 1'b0;
      crc_error_q      <= 1'b0;
    end else begin
      hdr_valid_q      <= good;
      peer_hdr_valid_q <= good && link_active_i && !link_flush_i;
      nak_req_q        <= open_nak;
      crc_error_q      <= bad;
      if (good) begin
        hdr_out_q <= hdr_q;
      end
    end
  end

  assign rx_hdr_valid_o   = hdr_valid_q;
  assign rx_hdr_o         = hdr_out_q;
  assign rx_beat_valid_o  = out_valid_q;
  assign rx_beat_o        = rd_data;
  assign rx_beat_index_o  = out_beat_index_q;
  assign rx_ack_o         = expect_q;
  assign nak_req_o        = nak_req_q;
  assign peer_hdr_valid_o = peer_hdr_valid_q;
  assign peer_ack_o       = hdr_out_q.ack[SequenceWidth-1:0];
  assign peer_nak_o       = hdr_out_q.nak;
  assign crc_error_evt_o  = crc_error_q;

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------

  `TL_ASSERT(NoWriteWhileRead_A, take && delivering_q |-> wr_slot_q != rd_slot_q)
  `TL_ASSERT(CheckedFlitComplete_A, good |-> $past(take && take_index == LastBeat))

  `TL_ASSERT(OneFlitAtATime_A, deliver |-> !delivering_q)
  `TL_ASSERT(BeatsInOrder_A, rx_beat_valid_o && rx_beat_index_o != '0 |-> $past(rx_beat_valid_o)
                             && rx_beat_index_o == $past(rx_beat_index_o) + 1'b1)
  `TL_ASSERT(DeliverOnlyActive_A, rx_beat_valid_o |-> $past(link_active_i))
  `TL_ASSERT_KNOWN(HdrValidKnown_A, rx_hdr_valid_o)
  `TL_ASSERT_KNOWN(BeatValidKnown_A, rx_beat_valid_o)
  `TL_COVER(GapNak_C, gap && open_nak)
  `TL_COVER(BrokenFlit_C, broken)
  `TL_COVER(Duplicate_C, good && hdr_q.kind == FlitData && seq_ahead[SequenceWidth-1])

endmodule
