// R and B of one port. Read lines from the tracker are turned back into AXI beats: a line is
// repeated for every narrow beat inside it, so each beat finds its bytes on its own lanes.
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
    line_t     data;
    axi_resp_e resp;
    logic      last;
  } r_beat_t;

  typedef struct packed {
    axi_id_t   id;
    axi_resp_e resp;
  } b_beat_t;

  // ---------------------------------------------------------------------------------------------
  // Read lines to beats
  // ---------------------------------------------------------------------------------------------

  logic line_valid;
  logic line_ready;
  rd_line_t line;
  logic beat_active_q;
  block_offset_t beat_offset_q;
  axi_len_t beat_count_q;
  block_offset_t beat_offset;
  axi_len_t beat_count;
  block_offset_t next_offset;
  logic beat_last_of_piece;
  logic line_done;
  logic tracker_mid_burst_q;
  axi_id_t piece_id_q;
  logic local_active_q;
  local_read_t local_q;
  axi_len_t local_count_q;
  logic select_local;
  logic r_valid;
  logic r_ready;
  logic r_take;
  r_beat_t r_beat;

  // The tracker holds its line stable until taken, so we read it in place rather than spend a
  // 512-bit spill register on it
  assign line_valid = rd_line_valid_i;
  assign line = rd_line_i;
  assign rd_line_ready_o = line_ready;

  assign beat_offset = beat_active_q ? beat_offset_q : line.piece.offset;
  assign beat_count = beat_active_q ? beat_count_q : '0;
  assign next_offset = next_beat(beat_offset, line.piece.size);
  assign beat_last_of_piece = beat_count == line.piece.beats_m1;
  assign line_done = beat_last_of_piece ||
      (next_offset[BlockOffsetWidth-1-:LineIndexWidth] !=
       beat_offset[BlockOffsetWidth-1-:LineIndexWidth]);

  // Local bursts wait for a tracker burst to finish
  assign select_local = local_active_q && !tracker_mid_burst_q;

  always_comb begin
    if (select_local) begin
      r_valid = 1'b1;
      r_beat  = '{id: local_q.id, data: '0, resp: local_q.resp, last: local_count_q == local_q.len};
    end else begin
      r_valid = line_valid;
      r_beat = '{
          id: line.id,
          data: line.data,
          resp: line.resp,
          last: line.piece.last && beat_last_of_piece
      };
    end
  end

  assign r_take = r_valid && r_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_active_q       <= 1'b0;
      tracker_mid_burst_q <= 1'b0;
      local_active_q      <= 1'b0;
      local_count_q       <= '0;
    end else begin
      if (r_take && !select_local) begin
        beat_active_q       <= !beat_last_of_piece;
        tracker_mid_burst_q <= !r_beat.last;
      end
      if (local_read_start_i) begin
        local_active_q <= 1'b1;
        local_count_q  <= '0;
      end else if (r_take && select_local) begin
        local_active_q <= !r_beat.last;
        local_count_q  <= local_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_take && !select_local) begin
      piece_id_q    <= line.id;
      beat_offset_q <= next_offset;
      beat_count_q  <= beat_count + 1'b1;
    end
    if (local_read_start_i) begin
      local_q <= local_read_i;
    end
  end

  assign local_read_busy_o = local_active_q;

  // R output stage. A spill register would keep a second copy of the 512-bit line in its skid
  // stage, so our skid stage keeps only the beat's control fields and leaves the data in the
  // tracker, which holds a line until it is released. A skidded beat that ends its line
  // releases it in the cycle after it moves on, and no beat is taken in that cycle.
  logic out_valid_q;
  r_beat_t out_q;
  logic skid_valid_q;
  axi_id_t skid_id_q;
  axi_resp_e skid_resp_q;
  logic skid_last_q;
  logic skid_local_q;
  logic skid_atomic_q;
  logic skid_release_q;
  logic release_q;
  logic out_pop;
  logic load_out;
  logic load_skid;
  logic move_skid;
  logic line_end_taken;

  assign r_ready = !skid_valid_q && !release_q;
  assign out_pop = out_valid_q && s_rready_i;
  assign load_out = r_take && (!out_valid_q || out_pop);
  assign load_skid = r_take && out_valid_q && !out_pop;
  assign move_skid = skid_valid_q && out_pop;
  assign line_end_taken = r_take && !select_local && line_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      release_q    <= 1'b0;
    end else begin
      if (load_out || move_skid) begin
        out_valid_q <= 1'b1;
      end else if (out_pop) begin
        out_valid_q <= 1'b0;
      end
      if (move_skid) begin
        skid_valid_q <= 1'b0;
      end else if (load_skid) begin
        skid_valid_q <= 1'b1;
      end
      release_q <= move_skid && skid_release_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (move_skid) begin
      out_q <= '{
          id: skid_id_q,
          data: skid_local_q ? '0 : line.data,
          resp: skid_resp_q,
          last: skid_last_q
      };
    end else if (load_out) begin
      out_q <= r_beat;
    end
    if (load_skid) begin
      skid_id_q      <= r_beat.id;
      skid_resp_q    <= r_beat.resp;
      skid_last_q    <= r_beat.last;
      skid_local_q   <= select_local;
      skid_atomic_q  <= line.atomic;
      skid_release_q <= line_end_taken;
    end
  end

  assign line_ready = release_q || (line_end_taken && !load_skid);

  // The end of a tracker burst is reported when its last line is released, so the port never
  // starts a younger request of the ID while the tracker still offers that line
  assign read_end_o = release_q ? skid_last_q : (r_take && r_beat.last && !(line_end_taken && load_skid));
  assign read_end_local_o = !release_q && select_local;
  assign read_end_atomic_o = release_q ? skid_atomic_q : (!select_local && line.atomic);
  assign read_end_id_o = release_q ? skid_id_q : r_beat.id;
  assign s_rvalid_o = out_valid_q;

  assign s_rid_o = out_q.id[AxiIdWidth-1:0];
  assign s_rdata_o = out_q.data;
  assign s_rresp_o = out_q.resp;
  assign s_rlast_o = out_q.last;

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
  `TL_ASSERT(LineLastMatchesBeats_A, line_end_taken |-> line.line_last == beat_last_of_piece)
  `TL_ASSERT(SkidLineHeld_A, skid_valid_q && !skid_local_q |-> line_valid)
  `TL_ASSERT(ReleaseHeldLine_A, release_q |-> line_valid)
  `TL_ASSERT(LineStable_A, line_valid && !line_ready |=> line_valid && $stable(line.data))
  `TL_ASSERT(OutputHeld_A, s_rvalid_o && !s_rready_i |=> s_rvalid_o && $stable
                           ({s_rid_o, s_rdata_o, s_rresp_o, s_rlast_o}))

endmodule
