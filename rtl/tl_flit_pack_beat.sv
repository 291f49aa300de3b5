// Beat builder of the flit packer. Slots collect in a wide FIFO and leave it as four-beat flits
// that carry the stream in slots 1 to 14, with the edge slots left zero for the retry unit.
// When nothing more is on its way to the stream, we close the flit early and pad its remaining
// beats with zero slots.

`include "tl_assert.svh"

module tl_flit_pack_beat
  import tl_pkg::*;
  import tl_flit_pack_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic link_flush_i,

    // Slots of this cycle
    input  logic  [PushCountWidth-1:0] push_count_i,
    input  slot_t                      push_slots_i     [PushSlotsMax],
    output logic  [SlotCountWidth-1:0] slot_count_o,
    input  logic                       message_active_i,
    input  logic                       message_waiting_i,

    // Beats to the retry unit
    output logic                       beat_push_o,
    output logic  [BeatIndexWidth-1:0] beat_index_o,
    output logic                       tx_beat_valid_o,
    input  logic                       tx_beat_ready_i,
    output line_t                      tx_beat_o,
    output logic  [BeatIndexWidth-1:0] tx_beat_index_o
);

  typedef struct packed {
    line_t                     data;
    logic [BeatIndexWidth-1:0] index;
  } beat_t;

  localparam int unsigned PopCountWidth = $clog2(SlotsPerBeat + 1);
  localparam int unsigned EdgeBeatSlots = SlotsPerBeat - 1;
  localparam int unsigned LastBeat = BeatsPerFlit - 1;

  logic  [ PopCountWidth-1:0] pop_count;
  slot_t                      peek_slots [SlotsPerBeat];
  logic  [SlotCountWidth-1:0] slot_count;

  tl_flit_pack_wide_fifo #(
      .T      (slot_t),
      .Depth  (SlotBufDepth),
      .PushMax(PushSlotsMax),
      .PopMax (SlotsPerBeat)
  ) u_slot_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (link_flush_i),
      .push_count_i(push_count_i),
      .push_data_i (push_slots_i),
      .pop_count_i (pop_count),
      .peek_data_o (peek_slots),
      .count_o     (slot_count)
  );

  assign slot_count_o = slot_count;

  logic  [BeatIndexWidth-1:0] beat_q;
  logic                       pad_q;
  logic  [ PopCountWidth-1:0] need;
  logic                       full_beat;
  logic                       pending;
  logic                       close;
  logic                       out_ready;
  logic                       beat_push;
  beat_t                      beat;

  assign need = ((beat_q == '0) || (beat_q == BeatIndexWidth'(LastBeat))) ?
      PopCountWidth'(EdgeBeatSlots) : PopCountWidth'(SlotsPerBeat);
  assign full_beat = (slot_count >= SlotCountWidth'(need));

  assign pending = message_active_i || message_waiting_i;
  assign close = !pending && ((slot_count != '0) || (beat_q != '0));
  assign beat_push = out_ready && !link_flush_i && (pad_q || full_beat || close);

  assign beat_push_o = beat_push;
  assign beat_index_o = beat_q;

  always_comb begin
    pop_count = '0;
    if (beat_push && !pad_q) begin
      pop_count = full_beat ? need : PopCountWidth'(slot_count);
    end
  end

  // Beat 0 starts after the flit header slot
  always_comb begin
    beat.data  = '0;
    beat.index = beat_q;
    if (beat_q == '0) begin
      for (int unsigned k = 0; k < EdgeBeatSlots; k++) begin
        if (k < 32'(pop_count)) begin
          beat.data[(k+1)*SlotWidth+:SlotWidth] = peek_slots[k];
        end
      end
    end else begin
      for (int unsigned k = 0; k < SlotsPerBeat; k++) begin
        if (k < 32'(pop_count)) begin
          beat.data[k*SlotWidth+:SlotWidth] = peek_slots[k];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      pad_q  <= 1'b0;
    end else if (link_flush_i) begin
      beat_q <= '0;
      pad_q  <= 1'b0;
    end else if (beat_push) begin
      beat_q <= beat_q + 1'b1;
      if (beat_q == BeatIndexWidth'(LastBeat)) begin
        pad_q <= 1'b0;
      end else if (!full_beat) begin
        pad_q <= 1'b1;
      end
    end
  end

  beat_t beat_out;

  /* verilator lint_off PINCONNECTEMPTY */
  tl_fifo #(
      .T    (beat_t),
      .Depth(2)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (link_flush_i),
      .in_valid_i (beat_push),
      .in_ready_o (out_ready),
      .in_data_i  (beat),
      .out_valid_o(tx_beat_valid_o),
      .out_ready_i(tx_beat_ready_i),
      .out_data_o (beat_out),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign tx_beat_o = beat_out.data;
  assign tx_beat_index_o = beat_out.index;

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------

  `TL_ASSERT(TxBeatHeld_A,
             tx_beat_valid_o && !tx_beat_ready_i && !link_flush_i |=> tx_beat_valid_o && $stable
             (tx_beat_o) && $stable(tx_beat_index_o))
  `TL_ASSERT(BeatsInOrder_A, beat_push && !link_flush_i |=> $past(beat_q) + 1'b1 == beat_q)
  // A beat that leaves with fewer slots than it holds starts the padding, so nothing may be
  // active or waiting for the stream at that point
  `TL_ASSERT(PadOnlyAfterBoundary_A,
             beat_push && !pad_q && pop_count != need |-> !message_active_i && !message_waiting_i)

endmodule
