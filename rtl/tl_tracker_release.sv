// Release of reserved read responses that are next in ID order. One tag is picked per cycle
// among those whose port has room for all of its lines, so a port with a slow R channel
// never holds up the others. The pick reads the second copy of the read tag table and the
// line map, then the tag's lines are handed to the port one per cycle as shared buffer line
// numbers. The port reads the data itself when it has room for it.

`include "tl_assert.svh"

module tl_tracker_release
  import tl_pkg::*;
  import tl_tracker_pkg::*;
#(
    localparam int unsigned ReleaseCountWidth = $clog2(ReleaseDepth + 1),
    localparam int unsigned InfoWidth = PortWidth + LineIndexWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // Read chain
    input  logic      [NumReadTags-1:0] releasable_i,
    input  logic      [NumReadTags-1:0] flushed_i,
    input  logic      [  InfoWidth-1:0] info_i      [NumReadTags],
    output logic                        take_valid_o,
    output read_tag_t                   take_tag_o,

    // Second copy of the read tag table and the line map
    output logic       table_rd_en_o,
    output read_tag_t  table_rd_addr_o,
    input  read_info_t table_rd_data_i,
    input  line_map_t  map_rd_data_i,

    // Ports
    input  logic          [ReleaseCountWidth-1:0] release_count_i[NumPorts],
    output logic          [         NumPorts-1:0] push_o,
    output release_line_t                         entry_o
);

  logic        [ReleaseCountWidth-1:0]                    inflight_q    [NumPorts];
  logic        [         NumPorts-1:0][LinesPerBlock-1:0] fits;
  logic        [      NumReadTags-1:0]                    eligible;
  logic                                                   pick_valid;
  logic        [     ReadTagWidth-1:0]                    pick_tag;
  port_t                                                  pick_port;
  line_index_t                                            pick_lines_m1;
  logic                                                   pick;

  logic                                                   s1_valid_q;
  read_tag_t                                              s1_tag_q;
  logic                                                   s1_flushed_q;
  logic                                                   s2_valid_q;
  read_tag_t                                              s2_tag_q;
  logic                                                   s2_flushed_q;
  logic                                                   s3_valid_q;
  read_tag_t                                              s3_tag_q;
  logic                                                   s3_flushed_q;
  read_info_t                                             s3_info_q;
  line_map_t                                              s3_map_q;
  line_index_t                                            s3_count_q;
  logic                                                   s3_last;

  logic                                                   s1_ready;
  logic                                                   s2_ready;
  logic                                                   s3_ready;

  // Room in each port for a tag of each length
  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned lines = 0; lines < LinesPerBlock; lines++) begin
        fits[port][lines] = int'(release_count_i[port]) + int'(inflight_q[port]) + int'(lines) <
            ReleaseDepth;
      end
    end
  end

  always_comb begin
    for (int unsigned tag = 0; tag < NumReadTags; tag++) begin
      eligible[tag] = releasable_i[tag] &&
          fits[info_i[tag][InfoWidth-1-:PortWidth]][info_i[tag][LineIndexWidth-1:0]];
    end
  end

  // The one-hot grant is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  tl_rr_arb #(
      .N(NumReadTags)
  ) u_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (eligible),
      .advance_i  (pick),
      .gnt_o      (),
      .gnt_valid_o(pick_valid),
      .gnt_idx_o  (pick_tag)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign pick = pick_valid && s1_ready;
  assign pick_port = info_i[pick_tag][InfoWidth-1-:PortWidth];
  assign pick_lines_m1 = info_i[pick_tag][LineIndexWidth-1:0];
  assign take_valid_o = pick;
  assign take_tag_o = pick_tag;

  // Pipeline handshake
  assign s3_last = s3_count_q == s3_info_q.lines_m1;
  assign s3_ready = !s3_valid_q || s3_last;
  assign s2_ready = !s2_valid_q || s3_ready;
  assign s1_ready = !s1_valid_q || s2_ready;

  assign table_rd_en_o = s1_valid_q && s2_ready;
  assign table_rd_addr_o = s1_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q   <= 1'b0;
      s1_tag_q     <= '0;
      s1_flushed_q <= 1'b0;
      s2_valid_q   <= 1'b0;
      s2_tag_q     <= '0;
      s2_flushed_q <= 1'b0;
      s3_valid_q   <= 1'b0;
      s3_tag_q     <= '0;
      s3_flushed_q <= 1'b0;
      s3_info_q    <= '0;
      s3_map_q     <= '0;
      s3_count_q   <= '0;
    end else begin
      if (s1_ready) begin
        s1_valid_q <= pick;
        if (pick) begin
          s1_tag_q     <= pick_tag;
          s1_flushed_q <= flushed_i[pick_tag];
        end
      end

      if (s2_ready) begin
        s2_valid_q <= s1_valid_q;
        if (s1_valid_q) begin
          s2_tag_q     <= s1_tag_q;
          s2_flushed_q <= s1_flushed_q;
        end
      end

      if (s3_ready) begin
        s3_valid_q <= s2_valid_q;
        s3_count_q <= '0;
        if (s2_valid_q) begin
          s3_tag_q     <= s2_tag_q;
          s3_flushed_q <= s2_flushed_q;
          s3_info_q    <= table_rd_data_i;
          s3_map_q     <= map_rd_data_i;
        end
      end else begin
        s3_count_q <= s3_count_q + 1'b1;
      end
    end
  end

  // Line issue
  always_comb begin
    entry_o.id = s3_info_q.id;
    entry_o.resp = s3_flushed_q ? RespSlverr : s3_map_q.resp;
    entry_o.piece = s3_info_q.piece;
    entry_o.line_last = s3_last;
    entry_o.tag = s3_tag_q;
    entry_o.buf_line = s3_map_q.lines[s3_count_q];
    entry_o.flushed = s3_flushed_q;
    entry_o.stream = s3_info_q.stream;
  end

  always_comb begin
    push_o = '0;
    if (s3_valid_q) begin
      push_o[s3_info_q.port] = 1'b1;
    end
  end

  // Lines picked but not yet in their port FIFO
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        inflight_q[port] <= '0;
      end
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        inflight_q[port] <= inflight_q[port] +
            ((pick && pick_port == port_t'(port)) ?
             ReleaseCountWidth'(pick_lines_m1) + 1'b1 : '0) -
            ReleaseCountWidth'(push_o[port]);
      end
    end
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_port_checks
    `TL_ASSERT(RoomNeverOvercommitted_A,
               int'(release_count_i[port]) + int'(inflight_q[port]) <= ReleaseDepth)
  end
  `TL_ASSERT(TableCopyMatches_A,
             s3_valid_q |-> {s3_info_q.port, s3_info_q.lines_m1} == info_i[s3_tag_q])
  `TL_ASSERT(StreamOnlyFlushed_A, s3_valid_q && s3_info_q.stream |-> s3_flushed_q)

endmodule
