// Release of reserved read responses that are next in ID order. One tag is taken per cycle,
// round robin among those whose port has a free entry in its release list, so a port with a
// slow R channel never holds up the others. The taken tag reads the second copy of the read tag
// table and the line map, and two cycles later the whole read, with the shared buffer lines of
// its data, is pushed into its port's list. Its successor in the chain may follow it at once,
// because the list keeps the order from there on.

`include "tl_assert.svh"

module tl_tracker_release
  import tl_pkg::*;
  import tl_tracker_pkg::*;
#(
    localparam int unsigned ReleaseCountWidth = $clog2(ReleaseDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Read chain
    input  logic      [NumReadTags-1:0] releasable_i,
    input  logic      [NumReadTags-1:0] flushed_i,
    input  logic      [NumReadTags-1:0] done_i,
    input  logic      [NumReadTags-1:0] has_next_i,
    input  read_tag_t                   next_i      [NumReadTags],
    input  port_t                       port_i      [NumReadTags],
    output logic                        take_valid_o,
    output read_tag_t                   take_tag_o,
    output logic                        pass_valid_o,
    output read_tag_t                   pass_tag_o,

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
  logic                        follow;
  logic                        take;
  logic                        yield_q;

  port_t                       pick_port;

  // The ports of the two stages are kept one-hot, and all zero when the stage is empty, to
  // keep a compare off the path into the pick
  logic                        s1_valid_q;
  read_tag_t                   s1_tag_q;
  logic                        s1_flushed_q;
  logic      [   NumPorts-1:0] s1_port_q;
  logic                        successor_valid;
  read_tag_t                   successor;
  logic                        s2_valid_q;
  read_tag_t                   s2_tag_q;
  logic                        s2_flushed_q;
  logic      [   NumPorts-1:0] s2_port_q;

  // List entries taken by the two stages count as used
  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      fits[port] = int'(release_count_i[port]) + int'(s1_port_q[port]) + int'(s2_port_q[port]) <
          ReleaseDepth;
    end
  end

  always_comb begin
    for (int unsigned tag = 0; tag < NumReadTags; tag++) begin
      eligible[tag] = releasable_i[tag] && fits[port_i[tag]];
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
      .advance_i  (!follow),
      .gnt_o      (),
      .gnt_valid_o(pick_valid),
      .gnt_idx_o  (pick_tag)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The successor of the tag in stage 1 is taken directly when its response is complete. It
  // is not the head yet, so the round robin cannot offer it in the same cycle. After a follow
  // the round robin has the next turn if it has a tag, to avoid starving other ports behind a
  // long chain.
  assign successor_valid = has_next_i[s1_tag_q];
  assign successor = next_i[s1_tag_q];
  assign follow = s1_valid_q && successor_valid && done_i[successor] &&
      ((fits & s1_port_q) != '0) && !(yield_q && pick_valid);
  assign take = follow || pick_valid;
  assign pick_port = port_i[pick_tag];
  assign take_valid_o = take;
  assign take_tag_o = follow ? successor : pick_tag;

  // The successor becomes the head one cycle after the take. A successor linked one cycle
  // after the take or later waits for the retirement instead.
  assign pass_valid_o = s1_valid_q && successor_valid;
  assign pass_tag_o = successor;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      yield_q <= 1'b0;
    end else if (take) begin
      yield_q <= follow;
    end
  end

  // Table and line map read
  assign table_rd_en_o   = s1_valid_q;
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
      s1_valid_q <= take;
      if (follow) begin
        s1_tag_q     <= successor;
        s1_flushed_q <= flushed_i[successor];
      end else if (pick_valid) begin
        s1_tag_q     <= pick_tag;
        s1_flushed_q <= flushed_i[pick_tag];
        s1_port_q    <= NumPorts'(1) << pick_port;
      end else begin
        s1_port_q <= '0;
      end

      s2_valid_q <= s1_valid_q;
      s2_port_q  <= s1_port_q;
      if (s1_valid_q) begin
        s2_tag_q     <= s1_tag_q;
        s2_flushed_q <= s1_flushed_q;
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

  assign push_o = s2_port_q;

  for (genvar port = 0; port < NumPorts; port++) begin : g_port_checks
    `TL_ASSERT(
        RoomNeverOvercommitted_A,
        int'(release_count_i[port]) + int'(s1_port_q[port]) + int'(s2_port_q[port]) <= ReleaseDepth)
  end
  `TL_ASSERT(StagePortOneHot_A, $onehot(s1_port_q) == s1_valid_q && $onehot(s2_port_q)
             == s2_valid_q)
  `TL_ASSERT(FollowNotOffered_A, follow |-> !releasable_i[successor])
  `TL_ASSERT(FollowSamePort_A, follow |-> s1_port_q[port_i[successor]])
  `TL_ASSERT(TableCopyMatches_A, s2_valid_q |-> table_rd_data_i.port == port_i[s2_tag_q])
  `TL_ASSERT(StreamOnlyFlushed_A, s2_valid_q && table_rd_data_i.stream |-> s2_flushed_q)

endmodule
