// R and B of one port. The tracker's line drives RDATA directly and is repeated for every
// narrow beat inside it, so each beat finds its bytes on its own lanes, and it is taken back at
// the R handshake of its last beat.
// Locally refused bursts are answered between whole tracker bursts, never inside one. B
// merges the pieces of a write burst per ID into one response with the worst code.

`include "tl_assert.svh"

module tl_ingress_rsp
  import tl_pkg::*;
  import tl_ingress_pkg::*;
#(
    parameter int unsigned AxiIdWidth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // From the tracker
    input  logic     rd_line_valid_i,
    output logic     rd_line_ready_o,
    input  rd_line_t rd_line_i,
    input  logic     wr_done_valid_i,
    output logic     wr_done_ready_o,
    input  wr_done_t wr_done_i,

    // Local answers
    input  logic         local_read_start_i,
    input  local_read_t  local_read_i,
    output logic         local_read_busy_o,
    input  logic         local_write_valid_i,
    output logic         local_write_ready_o,
    input  local_write_t local_write_i,

    // Last beat of a burst, or a B, handed to the output register
    output logic    read_end_o,
    output logic    read_end_local_o,
    output logic    read_end_atomic_o,
    output axi_id_t read_end_id_o,
    output logic    write_end_o,
    output logic    write_end_local_o,
    output logic    write_end_atomic_o,
    output axi_id_t write_end_id_o,

    // AXI R and B
    output logic                     s_rvalid_o,
    input  logic                     s_rready_i,
    output logic  [  AxiIdWidth-1:0] s_rid_o,
    output line_t                    s_rdata_o,
    output logic  [AxiRespWidth-1:0] s_rresp_o,
    output logic                     s_rlast_o,
    output logic                     s_bvalid_o,
    input  logic                     s_bready_i,
    output logic  [  AxiIdWidth-1:0] s_bid_o,
    output logic  [AxiRespWidth-1:0] s_bresp_o
);

  localparam int unsigned NumIds = 1 << AxiIdWidth;

  typedef struct packed {
    axi_id_t   id;
    axi_resp_e resp;
  } b_beat_t;

  // ---------------------------------------------------------------------------------------------
  // Read lines to beats
  // ---------------------------------------------------------------------------------------------

  logic line_valid;
  logic line_pop;
  rd_line_t line;
  logic beat_active_q;
  block_offset_t beat_offset_q;
  axi_len_t beat_count_q;
  block_offset_t beat_offset;
  axi_len_t beat_count;
  block_offset_t next_offset;
  logic beat_last_of_piece;
  logic line_done;
  logic line_rlast;
  logic mid_burst_q;
  logic mid_burst_d;
  axi_id_t piece_id_q;
  logic local_active_q;
  logic local_active_d;
  logic local_show_q;
  local_read_t local_q;
  axi_len_t local_count_q;
  logic local_last;
  logic r_take;
  logic line_take;
  logic local_take;
  logic line_waiting;

  // The tracker holds its line stable until taken, so the line is the R data register. This
  // makes RREADY reach rd_line_ready_o through a few gates, and the tracker's output FIFO must
  // take that as an input of the cycle.
  assign line_valid = rd_line_valid_i;
  assign line = rd_line_i;
  assign rd_line_ready_o = line_pop;

  // Beat position inside the piece
  assign beat_offset = beat_active_q ? beat_offset_q : line.piece.offset;
  assign beat_count = beat_active_q ? beat_count_q : '0;
  assign next_offset = next_beat(beat_offset, line.piece.size);
  assign beat_last_of_piece = beat_count == line.piece.beats_m1;
  assign line_done = beat_last_of_piece ||
      (next_offset[BlockOffsetWidth-1-:LineIndexWidth] !=
       beat_offset[BlockOffsetWidth-1-:LineIndexWidth]);
  assign line_rlast = line.piece.last && beat_last_of_piece;
  assign local_last = local_count_q == local_q.len;

  // R port
  assign s_rvalid_o = local_show_q || line_valid;
  assign s_rid_o = local_show_q ? local_q.id[AxiIdWidth-1:0] : line.id[AxiIdWidth-1:0];
  assign s_rdata_o = local_show_q ? '0 : line.data;
  assign s_rresp_o = local_show_q ? local_q.resp : line.resp;
  assign s_rlast_o = local_show_q ? local_last : line_rlast;

  assign r_take = s_rvalid_o && s_rready_i;
  assign line_take = r_take && !local_show_q;
  assign local_take = r_take && local_show_q;
  assign line_pop = line_take && line_done;
  assign line_waiting = line_valid && !local_show_q && !s_rready_i;

  // A local burst is shown only between tracker bursts, and never replaces a beat that is
  // already shown
  always_comb begin
    mid_burst_d = mid_burst_q;
    if (line_take) begin
      mid_burst_d = !line_rlast;
    end
    local_active_d = local_active_q;
    if (local_read_start_i) begin
      local_active_d = 1'b1;
    end else if (local_take && local_last) begin
      local_active_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_active_q  <= 1'b0;
      mid_burst_q    <= 1'b0;
      local_active_q <= 1'b0;
      local_show_q   <= 1'b0;
      local_count_q  <= '0;
    end else begin
      mid_burst_q    <= mid_burst_d;
      local_active_q <= local_active_d;
      local_show_q   <= local_active_d && !mid_burst_d && !line_waiting;
      if (line_take) begin
        beat_active_q <= !beat_last_of_piece;
      end
      if (local_read_start_i) begin
        local_count_q <= '0;
      end else if (local_take) begin
        local_count_q <= local_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_take) begin
      piece_id_q    <= line.id;
      beat_offset_q <= next_offset;
      beat_count_q  <= beat_count + 1'b1;
    end
    if (local_read_start_i) begin
      local_q <= local_read_i;
    end
  end

  assign local_read_busy_o = local_active_q;

  // Burst ends are reported when the beat with RLAST leaves through the port
  assign read_end_o = r_take && s_rlast_o;
  assign read_end_local_o = local_show_q;
  assign read_end_atomic_o = !local_show_q && line.atomic;
  assign read_end_id_o = local_show_q ? local_q.id : line.id;

  // ---------------------------------------------------------------------------------------------
  // Write pieces to B
  // ---------------------------------------------------------------------------------------------

  logic done_valid;
  logic done_ready;
  wr_done_t done;
  axi_resp_e [NumIds-1:0] worst_q;
  axi_resp_e worst;
  logic [AxiIdWidth-1:0] done_id;
  logic b_valid;
  logic b_ready;
  logic b_take;
  b_beat_t b_beat;
  b_beat_t b_out;

  tl_spill #(
      .T(wr_done_t)
  ) u_done_spill (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wr_done_valid_i),
      .in_ready_o (wr_done_ready_o),
      .in_data_i  (wr_done_i),
      .out_valid_o(done_valid),
      .out_ready_i(done_ready),
      .out_data_o (done)
  );

  assign done_id = done.id[AxiIdWidth-1:0];
  assign worst   = (done.resp > worst_q[done_id]) ? done.resp : worst_q[done_id];

  // Local answers go first
  always_comb begin
    if (local_write_valid_i) begin
      b_valid = 1'b1;
      b_beat  = '{id: local_write_i.id, resp: local_write_i.resp};
    end else begin
      b_valid = done_valid && done.last;
      b_beat  = '{id: done.id, resp: worst};
    end
  end

  assign b_take = b_valid && b_ready;
  assign local_write_ready_o = b_ready;
  assign done_ready = done_valid && (!done.last || (!local_write_valid_i && b_ready));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      worst_q <= {NumIds{RespOkay}};
    end else if (done_ready) begin
      worst_q[done_id] <= done.last ? RespOkay : worst;
    end
  end

  assign write_end_o = b_take;
  assign write_end_local_o = local_write_valid_i;
  assign write_end_atomic_o = !local_write_valid_i && done.atomic;
  assign write_end_id_o = b_beat.id;

  tl_spill #(
      .T(b_beat_t)
  ) u_b_spill (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (b_valid),
      .in_ready_o (b_ready),
      .in_data_i  (b_beat),
      .out_valid_o(s_bvalid_o),
      .out_ready_i(s_bready_i),
      .out_data_o (b_out)
  );

  assign s_bid_o   = b_out.id[AxiIdWidth-1:0];
  assign s_bresp_o = b_out.resp;

  // The tracker keeps the lines of one piece together
  `TL_ASSERT(PieceNotInterleaved_A, line_valid && beat_active_q |-> line.id == piece_id_q)
  `TL_ASSERT(LocalReadIdle_A, local_read_start_i |-> !local_active_q)
  `TL_ASSERT(LineLastMatchesBeats_A, line_pop |-> line.line_last == beat_last_of_piece)
  `TL_ASSERT(LocalBetweenBursts_A, local_show_q |-> !mid_burst_q)
  `TL_ASSERT(LineStable_A, rd_line_valid_i && !rd_line_ready_o |=> rd_line_valid_i && $stable
                           (rd_line_i))
  `TL_ASSERT(RdataHeld_A, s_rvalid_o && !s_rready_i |=> $stable(s_rdata_o))
  `TL_ASSERT(OutputHeld_A, s_rvalid_o && !s_rready_i |=> s_rvalid_o && $stable
                           ({s_rid_o, s_rdata_o, s_rresp_o, s_rlast_o}))

endmodule
