// Release of reserved read responses that are next in ID order. One tag is picked per cycle
// among those whose port has a free entry in its release list, so a port with a slow R channel
// never holds up the others. The pick reads the second copy of the read tag table and the line
// map, and two cycles later the whole tag, with the shared buffer lines of its data, is pushed
// into its port's list. The pipeline never stalls, because a pick always has its entry.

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
    input  logic         [ReleaseCountWidth-1:0] release_count_i[NumPorts],
    output logic         [         NumPorts-1:0] push_o,
    output release_tag_t                         entry_o
);

  logic      [   NumPorts-1:0] fits;
  logic      [NumReadTags-1:0] eligible;
  logic                        pick_valid;
  read_tag_t                   pick_tag;

  logic                        s1_valid_q;
  read_tag_t                   s1_tag_q;
  logic                        s1_flushed_q;
  port_t                       s1_port_q;
  logic                        s2_valid_q;
  read_tag_t                   s2_tag_q;
  logic                        s2_flushed_q;
  port_t                       s2_port_q;

  // List entries taken by the two stages count as used
  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      fits[port] = int'(release_count_i[port]) +
          int'(s1_valid_q && s1_port_q == port_t'(port)) +
          int'(s2_valid_q && s2_port_q == port_t'(port)) < ReleaseDepth;
    end
  end

  always_comb begin
    for (int unsigned tag = 0; tag < NumReadTags; tag++) begin
      eligible[tag] = releasable_i[tag] && fits[info_i[tag][InfoWidth-1-:PortWidth]];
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
      .advance_i  (1'b1),
      .gnt_o      (),
      .gnt_valid_o(pick_valid),
      .gnt_idx_o  (pick_tag)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign take_valid_o = pick_valid;
  assign take_tag_o = pick_tag;

  // Table and line map read
  assign table_rd_en_o = s1_valid_q;
  assign table_rd_addr_o = s1_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q   <= 1'b0;
      s1_tag_q     <= '0;
      s1_flushed_q <= 1'b0;
      s1_port_q    <= '0;
      s2_valid_q   <= 1'b0;
      s2_tag_q     <= '0;
      s2_flushed_q <= 1'b0;
      s2_port_q    <= '0;
    end else begin
      s1_valid_q <= pick_valid;
      if (pick_valid) begin
        s1_tag_q     <= pick_tag;
        s1_flushed_q <= flushed_i[pick_tag];
        s1_port_q    <= info_i[pick_tag][InfoWidth-1-:PortWidth];
      end

      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_tag_q     <= s1_tag_q;
        s2_flushed_q <= s1_flushed_q;
        s2_port_q    <= s1_port_q;
      end
    end
  end

  // List entry, straight from the RAM outputs
  always_comb begin
    entry_o.id       = table_rd_data_i.id;
    entry_o.resp     = s2_flushed_q ? RespSlverr : map_rd_data_i.resp;
    entry_o.piece    = table_rd_data_i.piece;
    entry_o.lines_m1 = table_rd_data_i.lines_m1;
    entry_o.tag      = s2_tag_q;
    entry_o.lines    = map_rd_data_i.lines;
    entry_o.flushed  = s2_flushed_q;
    entry_o.stream   = table_rd_data_i.stream;
  end

  always_comb begin
    push_o = '0;
    if (s2_valid_q) begin
      push_o[s2_port_q] = 1'b1;
    end
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_port_checks
    `TL_ASSERT(RoomNeverOvercommitted_A,
               int'(release_count_i[port]) + int'(s1_valid_q && s1_port_q == port_t'(port)) +
               int'(s2_valid_q && s2_port_q == port_t'(port)) <= ReleaseDepth)
  end
  `TL_ASSERT(TableCopyMatches_A,
             s2_valid_q |-> {table_rd_data_i.port, table_rd_data_i.lines_m1} == info_i[s2_tag_q])
  `TL_ASSERT(StreamOnlyFlushed_A, s2_valid_q && table_rd_data_i.stream |-> s2_flushed_q)

endmodule
