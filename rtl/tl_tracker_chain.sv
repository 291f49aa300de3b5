// Tag pool of one kind (read or write) with per-ID chains. A grant takes the lowest free tag
// one cycle later and links it behind the tail of its port and ID. A retiring tag hands the head
// of its chain to its successor, and so may the release of a tag, through pass_*. When the tail
// retires in the cycle a new tag is linked behind it, the new tag becomes the head instead, or
// its response would never be released.

`include "tl_assert.svh"

module tl_tracker_chain #(
    parameter int unsigned NumTags = 256,
    parameter int unsigned IndexWidth = 6,
    parameter int unsigned InfoWidth = 2,
    localparam int unsigned TagWidth = $clog2(NumTags),
    localparam int unsigned CountWidth = $clog2(NumTags + 1),
    localparam int unsigned NumIndices = 1 << IndexWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // Grant stage
    input  logic                  grant_valid_i,
    input  logic [IndexWidth-1:0] grant_index_i,
    input  logic [ InfoWidth-1:0] grant_info_i,
    output logic                  tag_ok_o,
    output logic [NumIndices-1:0] busy_o,

    // Link stage
    output logic                  link_valid_o,
    output logic [IndexWidth-1:0] link_index_o,
    output logic [  TagWidth-1:0] link_tag_o,

    // Responses
    input logic                arrive_valid_i,
    input logic [TagWidth-1:0] arrive_tag_i,
    input logic                done_valid_i,
    input logic [TagWidth-1:0] done_tag_i,
    input logic                mark_i,

    // Release and retirement
    input  logic                  take_valid_i,
    input  logic [  TagWidth-1:0] take_tag_i,
    input  logic                  pass_valid_i,
    input  logic [  TagWidth-1:0] pass_tag_i,
    input  logic                  retire_valid_i,
    input  logic [  TagWidth-1:0] retire_tag_i,
    input  logic [IndexWidth-1:0] retire_index_i,
    output logic [   NumTags-1:0] releasable_o,
    output logic [   NumTags-1:0] flushed_o,
    output logic [   NumTags-1:0] alloc_o,
    output logic [   NumTags-1:0] arrived_o,
    output logic [   NumTags-1:0] done_o,
    output logic [   NumTags-1:0] has_next_o,
    output logic [  TagWidth-1:0] next_o        [NumTags],
    output logic [ InfoWidth-1:0] info_o        [NumTags]
);

  localparam logic [CountWidth-1:0] AllTags = CountWidth'(NumTags);
  localparam int unsigned TreeLeaves = 1 << TagWidth;

  // Free tags
  logic [CountWidth-1:0] free_count_q;
  logic                  free_found;

  // Link stage
  logic                  link_valid_q;
  logic [IndexWidth-1:0] link_index_q;
  logic [ InfoWidth-1:0] link_info_q;
  logic [  TagWidth-1:0] link_tag;
  logic [  TagWidth-1:0] link_tail;
  logic                  link_pred_valid;
  logic                  retire_is_tail;

  // Tables
  logic [NumIndices-1:0] busy_q;
  logic [  TagWidth-1:0] tail_q          [NumIndices];
  logic [   NumTags-1:0] alloc_q;
  logic [   NumTags-1:0] head_q;
  logic [   NumTags-1:0] arrived_q;
  logic [   NumTags-1:0] done_q;
  logic [   NumTags-1:0] flushed_q;
  logic [   NumTags-1:0] has_next_q;
  logic [  TagWidth-1:0] next_q          [   NumTags];
  logic [ InfoWidth-1:0] info_q          [   NumTags];

  // Lowest free tag, searched as a binary tree because a linear scan over all tags is too slow
  // for one cycle
  always_comb begin
    logic [TagWidth:0][TreeLeaves-1:0] tree_found;
    logic [TreeLeaves-1:0][TagWidth-1:0] tree_index[TagWidth+1];
    tree_found = '0;
    for (int unsigned level = 0; level <= TagWidth; level++) begin
      tree_index[level] = '0;
    end
    for (int unsigned tag = 0; tag < NumTags; tag++) begin
      tree_found[0][tag] = !alloc_q[tag];
    end
    for (int unsigned level = 1; level <= TagWidth; level++) begin
      for (int unsigned node = 0; node < (TreeLeaves >> level); node++) begin
        tree_found[level][node] = tree_found[level-1][2*node] || tree_found[level-1][2*node+1];
        if (tree_found[level-1][2*node]) begin
          tree_index[level][node] = tree_index[level-1][2*node];
        end else begin
          tree_index[level][node] = tree_index[level-1][2*node+1];
          tree_index[level][node][level-1] = 1'b1;
        end
      end
    end
    free_found = tree_found[TagWidth][0];
    link_tag   = tree_index[TagWidth][0];
  end

  assign tag_ok_o = free_count_q != '0;
  assign busy_o = busy_q;
  assign link_valid_o = link_valid_q;
  assign link_index_o = link_index_q;
  assign link_tag_o = link_tag;

  assign releasable_o = alloc_q & head_q & done_q;
  assign flushed_o = flushed_q;
  assign alloc_o = alloc_q;
  assign arrived_o = arrived_q;
  assign done_o = done_q;
  assign has_next_o = has_next_q;
  always_comb begin
    for (int unsigned tag = 0; tag < NumTags; tag++) begin
      next_o[tag] = next_q[tag];
      info_o[tag] = info_q[tag];
    end
  end

  // Free count is debited in the grant cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q <= AllTags;
    end else begin
      free_count_q <= free_count_q - CountWidth'(grant_valid_i) + CountWidth'(retire_valid_i);
    end
  end

  // Link stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_valid_q <= 1'b0;
      link_index_q <= '0;
      link_info_q  <= '0;
    end else begin
      link_valid_q <= grant_valid_i;
      if (grant_valid_i) begin
        link_index_q <= grant_index_i;
        link_info_q  <= grant_info_i;
      end
    end
  end

  assign link_tail = tail_q[link_index_q];
  assign retire_is_tail = retire_valid_i && !has_next_q[retire_tag_i];
  assign link_pred_valid = busy_q[link_index_q] && !(retire_is_tail && (link_tail == retire_tag_i));

  // ID table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      for (int unsigned index = 0; index < NumIndices; index++) begin
        tail_q[index] <= '0;
      end
    end else begin
      if (retire_is_tail) begin
        busy_q[retire_index_i] <= 1'b0;
      end
      if (link_valid_q) begin
        busy_q[link_index_q] <= 1'b1;
        tail_q[link_index_q] <= link_tag;
      end
    end
  end

  // Per-tag state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q    <= '0;
      head_q     <= '0;
      arrived_q  <= '0;
      done_q     <= '0;
      flushed_q  <= '0;
      has_next_q <= '0;
      for (int unsigned tag = 0; tag < NumTags; tag++) begin
        next_q[tag] <= '0;
        info_q[tag] <= '0;
      end
    end else begin
      // Flush: every tag whose response has not started completes as flushed
      if (mark_i) begin
        done_q    <= done_q | (alloc_q & ~arrived_q);
        flushed_q <= flushed_q | (alloc_q & ~arrived_q);
        arrived_q <= arrived_q | alloc_q;
      end

      if (arrive_valid_i) begin
        arrived_q[arrive_tag_i] <= 1'b1;
      end
      if (done_valid_i) begin
        done_q[done_tag_i] <= 1'b1;
      end
      if (take_valid_i) begin
        done_q[take_tag_i] <= 1'b0;
      end
      if (pass_valid_i) begin
        head_q[pass_tag_i] <= 1'b1;
      end

      if (retire_valid_i) begin
        alloc_q[retire_tag_i]    <= 1'b0;
        head_q[retire_tag_i]     <= 1'b0;
        has_next_q[retire_tag_i] <= 1'b0;
        done_q[retire_tag_i]     <= 1'b0;
        if (has_next_q[retire_tag_i]) begin
          head_q[next_q[retire_tag_i]] <= 1'b1;
        end
      end

      if (link_valid_q) begin
        alloc_q[link_tag]   <= 1'b1;
        head_q[link_tag]    <= !link_pred_valid;
        arrived_q[link_tag] <= 1'b0;
        done_q[link_tag]    <= 1'b0;
        flushed_q[link_tag] <= 1'b0;
        info_q[link_tag]    <= link_info_q;
        if (link_pred_valid) begin
          next_q[link_tail]     <= link_tag;
          has_next_q[link_tail] <= 1'b1;
        end
      end
    end
  end

  `TL_ASSERT_INIT(TagsPowerOfTwo_A, (1 << TagWidth) == NumTags)
  `TL_ASSERT(FreeCountInRange_A, free_count_q <= AllTags)
  `TL_ASSERT(GrantNeedsTag_A, grant_valid_i |-> free_count_q != '0)
  `TL_ASSERT(LinkHasTag_A, link_valid_q |-> free_found)
  `TL_ASSERT(FreeCountMatches_A,
             free_count_q + CountWidth'(link_valid_q) == AllTags - CountWidth'($countones(alloc_q)))
  `TL_ASSERT(RetireAllocated_A, retire_valid_i |-> alloc_q[retire_tag_i])
  `TL_ASSERT(RetireHead_A, retire_valid_i |-> head_q[retire_tag_i])
  `TL_ASSERT(RetireTailMatches_A,
             retire_is_tail |-> busy_q[retire_index_i] && tail_q[retire_index_i] == retire_tag_i)
  `TL_ASSERT(ArriveOnce_A, arrive_valid_i |-> alloc_q[arrive_tag_i] && !arrived_q[arrive_tag_i])
  `TL_ASSERT(DoneOnce_A, done_valid_i |-> alloc_q[done_tag_i] && !done_q[done_tag_i])
  `TL_ASSERT(TakeDone_A, take_valid_i |-> alloc_q[take_tag_i] && done_q[take_tag_i])
  `TL_ASSERT(NoLinkWhileMarking_A, mark_i |-> !link_valid_q)
  `TL_ASSERT(NextIsAllocated_A,
             retire_valid_i && has_next_q[retire_tag_i] |-> alloc_q[next_q[retire_tag_i]])
  `TL_ASSERT(TakeNotRetiring_A, !(take_valid_i && retire_valid_i && take_tag_i == retire_tag_i))
  `TL_ASSERT(PassNotHead_A, pass_valid_i |-> alloc_q[pass_tag_i] && !head_q[pass_tag_i])

endmodule
