// Write data path of one port. W beats are taken in the order of the write pieces that the
// queue has accepted and merged straight into 64-byte lines, so narrow beats that fall into one
// line leave as one line with its strobes. The last line of a piece commits it and says whether
// every byte of its span was strobed. W data of a refused burst is taken up to WLAST and
// dropped, and the refusal is then answered on B.

`include "tl_assert.svh"

module tl_ingress_wdata
  import tl_pkg::*;
  import tl_ingress_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Pieces in burst order
    input  logic   desc_valid_i,
    output logic   desc_ready_o,
    input  wdesc_t desc_i,

    // AXI W
    input  logic  w_valid_i,
    output logic  w_ready_o,
    input  line_t w_data_i,
    input  strb_t w_strb_i,
    input  logic  w_last_i,

    // Lines to the request queue
    output logic      line_valid_o,
    input  logic      line_ready_i,
    output rq_wdata_t line_o,

    // Refused burst fully taken
    output logic         refused_valid_o,
    input  logic         refused_ready_i,
    output local_write_t refused_o
);

  typedef enum logic [1:0] {
    LineEmpty,
    LinePartial,
    LineFull
  } line_state_e;

  line_state_e line_state_q;
  rq_wdata_t line_q;
  logic [LineOffsetWidth-1:0] line_span_low;
  logic [LineOffsetWidth-1:0] line_span_high;
  logic span_covered_q;
  logic beat_active_q;
  block_offset_t beat_offset_q;
  axi_len_t beat_count_q;
  logic refused_valid_q;
  local_write_t refused_q;

  block_offset_t beat_offset;
  axi_len_t beat_count;
  block_offset_t next_offset;
  logic beat_is_last;
  logic line_ends;
  logic line_free;
  logic take_beat;
  line_index_t beat_line;
  logic [LineOffsetWidth-1:0] lane_low;
  logic [LineOffsetWidth-1:0] lane_high;
  strb_t beat_lanes;
  strb_t beat_strb;
  strb_t span_lanes;
  strb_t merged_strb;
  line_t merged_data;
  logic covered_before;
  logic covered;

  // Beat position inside the piece
  assign beat_offset = beat_active_q ? beat_offset_q : desc_i.first_byte;
  assign beat_count = beat_active_q ? beat_count_q : '0;
  assign next_offset = next_beat(beat_offset, desc_i.size);
  assign beat_is_last = beat_count == desc_i.beats_m1;
  assign beat_line = beat_offset[BlockOffsetWidth-1-:LineIndexWidth];
  assign line_ends = beat_is_last || (next_offset[BlockOffsetWidth-1-:LineIndexWidth] != beat_line);

  // Lanes of this beat, clipped to the piece
  always_comb begin
    logic [LineOffsetWidth-1:0] chunk_high;
    chunk_high = beat_offset[LineOffsetWidth-1:0] | LineOffsetWidth'((1 << desc_i.size) - 1);
    lane_low   = beat_offset[LineOffsetWidth-1:0];
    lane_high  = chunk_high;
    if (beat_is_last) begin
      lane_high = desc_i.last_byte[LineOffsetWidth-1:0];
    end
  end

  assign beat_lanes = lane_mask(lane_low, lane_high);
  assign beat_strb = w_strb_i & beat_lanes;

  // Span of the piece inside this line, for the sparse flag
  assign line_span_low = (beat_line == desc_i.first_byte[BlockOffsetWidth-1-:LineIndexWidth]) ?
      desc_i.first_byte[LineOffsetWidth-1:0] : '0;
  assign line_span_high = (beat_line == desc_i.last_byte[BlockOffsetWidth-1-:LineIndexWidth]) ?
      desc_i.last_byte[LineOffsetWidth-1:0] : '1;
  assign span_lanes = lane_mask(line_span_low, line_span_high);

  always_comb begin
    merged_strb = beat_strb;
    merged_data = w_data_i;
    if (line_state_q == LinePartial) begin
      merged_strb = line_q.strb | beat_strb;
      for (int unsigned b = 0; b < AxiStrbWidth; b++) begin
        merged_data[8*b+:8] = beat_strb[b] ? w_data_i[8*b+:8] : line_q.data[8*b+:8];
      end
    end
  end

  // Span coverage of the lines finished so far in this piece
  assign covered_before = !beat_active_q || span_covered_q;
  assign covered = covered_before && ((merged_strb & span_lanes) == span_lanes);

  // A beat is taken when its line has room: the line is being filled, or the full line leaves
  // in this cycle. W beats are not stored, so W ready follows the queue's line ready in the same
  // cycle. It never looks at W valid.
  assign line_free = (line_state_q != LineFull) || line_ready_i;
  assign w_ready_o = desc_valid_i && (desc_i.drop ? !refused_valid_q : line_free);
  assign take_beat = w_valid_i && w_ready_o;
  assign desc_ready_o = take_beat && (desc_i.drop ? w_last_i : beat_is_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_state_q    <= LineEmpty;
      beat_active_q   <= 1'b0;
      refused_valid_q <= 1'b0;
    end else begin
      if (line_state_q == LineFull && line_ready_i) begin
        line_state_q <= LineEmpty;
      end
      if (take_beat && !desc_i.drop) begin
        line_state_q  <= line_ends ? LineFull : LinePartial;
        beat_active_q <= !beat_is_last;
      end
      if (refused_valid_q && refused_ready_i) begin
        refused_valid_q <= 1'b0;
      end else if (take_beat && desc_i.drop && w_last_i) begin
        refused_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_beat && !desc_i.drop) begin
      beat_offset_q <= next_offset;
      beat_count_q <= beat_count + 1'b1;
      span_covered_q <= line_ends ? covered : covered_before;
      line_q <= '{
          entry: desc_i.entry,
          block: desc_i.block,
          line: beat_line,
          data: merged_data,
          strb: merged_strb,
          last: beat_is_last,
          sparse: !covered,
          cls: desc_i.cls
      };
    end
    if (take_beat && desc_i.drop && w_last_i) begin
      refused_q <= '{id: desc_i.id, resp: desc_i.error};
    end
  end

  assign line_valid_o = line_state_q == LineFull;
  assign line_o = line_q;
  assign refused_valid_o = refused_valid_q;
  assign refused_o = refused_q;

  `TL_ASSERT(LineHeld_A, line_valid_o && !line_ready_i |=> line_valid_o && $stable(line_o))
  `TL_ASSERT(WlastOnPieceEnd_A, take_beat && !desc_i.drop && w_last_i |-> beat_is_last)

endmodule
