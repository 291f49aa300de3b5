// Read and write lists of every class. Each list is three part lists used in turn, with the head
// of every part in flip-flops. A pop arrives a cycle after its grant and shows the next part's
// head, while the link RAM, read at the popped entry, refills the popped part a cycle later.
// Besides the head we offer the entry behind it and, for the tracker, both heads that the
// scheduler can see in the next cycle. The deferred lists share the link RAM: they write it only
// in a cycle without a class append and read it only in a cycle without a class pop read.

`include "tl_assert.svh"

module tl_req_queue_lists
  import tl_pkg::*;
  import tl_req_queue_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // One entry appended per cycle
    input logic       append_valid_i,
    input rq_entry_t  append_entry_i,
    input list_t      append_list_i,
    input head_info_t append_info_i,

    // Pop of a list head, at the end of the cycle
    input  logic       pop_valid_i,
    input  list_t      pop_list_i,
    output rq_entry_t  pop_entry_o,
    output head_info_t pop_info_o,

    // Link RAM accesses of the deferred lists, and the read port use of the class lists
    input  logic      defer_wr_en_i,
    input  rq_entry_t defer_wr_addr_i,
    input  link_t     defer_wr_link_i,
    input  logic      defer_rd_en_i,
    input  rq_entry_t defer_rd_addr_i,
    output logic      class_rd_en_o,
    output link_t     link_rd_o,

    output rq_head_t [NumClasses-1:0][1:0] head_o,
    output rq_head_t [NumClasses-1:0][1:0] head_next_o,
    output rq_head_t [NumClasses-1:0][1:0] head_if_kept_o,
    output rq_head_t [NumClasses-1:0][1:0] head_if_popped_o
);

  function automatic part_t part_after(part_t part);
    return (part == part_t'(NumParts - 1)) ? '0 : part + 1'b1;
  endfunction

  // Read of one part of a list. The part index has room for a fourth value, which never occurs
  // and reads as empty.
  let part_in(parts, part) = (int'(part) < NumParts) ? parts[part] : '0;

  // An append goes to the part after the last append and a pop takes the part after the last
  // pop, so the parts hold every third entry of the list.
  logic [NumLists-1:0][NumParts-1:0] part_busy_q;
  logic [NumLists-1:0][NumParts-1:0] part_busy_d;
  logic [NumLists-1:0][NumParts-1:0] part_fetch_q;
  logic [NumLists-1:0][NumParts-1:0] part_fetch_d;
  rq_entry_t [NumLists-1:0][NumParts-1:0] part_head_q;
  rq_entry_t [NumLists-1:0][NumParts-1:0] part_head_d;
  head_info_t [NumLists-1:0][NumParts-1:0] part_info_q;
  head_info_t [NumLists-1:0][NumParts-1:0] part_info_d;
  rq_entry_t [NumLists-1:0][NumParts-1:0] part_tail_q;
  rq_entry_t [NumLists-1:0][NumParts-1:0] part_tail_d;
  part_t [NumLists-1:0] enq_part_q;
  part_t [NumLists-1:0] enq_part_d;
  part_t [NumLists-1:0] deq_part_q;
  part_t [NumLists-1:0] deq_part_d;
  logic fetch_valid_q;
  list_t fetch_list_q;
  part_t fetch_part_q;
  part_t pop_part;
  logic pop_single;
  part_t append_part;
  logic append_direct;
  logic link_wr_en;
  rq_entry_t link_wr_addr;
  link_t link_wr;
  link_t link_rd;
  logic link_rd_en;

  assign pop_part = deq_part_q[pop_list_i];
  assign pop_entry_o = part_in(part_head_q[pop_list_i], pop_part);
  assign pop_info_o = part_in(part_info_q[pop_list_i], pop_part);
  assign pop_single = pop_entry_o == part_in(part_tail_q[pop_list_i], pop_part);
  assign append_part = enq_part_q[append_list_i];
  assign link_rd_en = pop_valid_i && !pop_single;

  // Appending to an empty part, or to one whose only entry is popped now, writes its head
  assign append_direct = !part_in(part_busy_q[append_list_i], append_part) ||
      (pop_valid_i && pop_single && pop_list_i == append_list_i && pop_part == append_part);

  always_comb begin
    part_busy_d = part_busy_q;
    part_fetch_d = part_fetch_q;
    part_head_d = part_head_q;
    part_info_d = part_info_q;
    part_tail_d = part_tail_q;
    enq_part_d = enq_part_q;
    deq_part_d = deq_part_q;
    link_wr_en = 1'b0;
    link_wr_addr = part_in(part_tail_q[append_list_i], append_part);
    link_wr = '{
        next: append_entry_i,
        info: append_info_i,
        cls: class_t'(append_list_i >> 1),
        dir: dir_e'(append_list_i[0])
    };

    // Head refill from the link RAM
    if (fetch_valid_q) begin
      part_fetch_d[fetch_list_q][fetch_part_q] = 1'b0;
      part_head_d[fetch_list_q][fetch_part_q]  = link_rd.next;
      part_info_d[fetch_list_q][fetch_part_q]  = link_rd.info;
    end

    // Pop
    if (pop_valid_i) begin
      deq_part_d[pop_list_i] = part_after(pop_part);
      if (pop_single) begin
        part_busy_d[pop_list_i][pop_part] = 1'b0;
      end else begin
        part_fetch_d[pop_list_i][pop_part] = 1'b1;
      end
    end

    // Append
    if (append_valid_i) begin
      enq_part_d[append_list_i] = part_after(append_part);
      part_tail_d[append_list_i][append_part] = append_entry_i;
      if (append_direct) begin
        part_busy_d[append_list_i][append_part] = 1'b1;
        part_head_d[append_list_i][append_part] = append_entry_i;
        part_info_d[append_list_i][append_part] = append_info_i;
      end else begin
        link_wr_en = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_busy_q   <= '0;
      part_fetch_q  <= '0;
      enq_part_q    <= '0;
      deq_part_q    <= '0;
      fetch_valid_q <= 1'b0;
      fetch_list_q  <= '0;
      fetch_part_q  <= '0;
    end else begin
      part_busy_q   <= part_busy_d;
      part_fetch_q  <= part_fetch_d;
      enq_part_q    <= enq_part_d;
      deq_part_q    <= deq_part_d;
      fetch_valid_q <= link_rd_en;
      fetch_list_q  <= pop_list_i;
      fetch_part_q  <= pop_part;
    end
  end

  always_ff @(posedge clk_i) begin
    part_head_q <= part_head_d;
    part_info_q <= part_info_d;
    part_tail_q <= part_tail_d;
  end

  // One write and one read per cycle, the class lists' or the deferred lists'
  tl_ram_1r1w #(
      .Width($bits(link_t)),
      .Depth(RqEntries)
  ) u_link_ram (
      .clk_i    (clk_i),
      .wr_en_i  (link_wr_en || defer_wr_en_i),
      .wr_addr_i(defer_wr_en_i ? defer_wr_addr_i : link_wr_addr),
      .wr_data_i(defer_wr_en_i ? defer_wr_link_i : link_wr),
      .rd_en_i  (link_rd_en || defer_rd_en_i),
      .rd_addr_i(link_rd_en ? pop_entry_o : defer_rd_addr_i),
      .rd_data_o(link_rd)
  );

  assign class_rd_en_o = link_rd_en;
  assign link_rd_o = link_rd;

  // Heads. The scheduler takes the entry behind the head for the list of its grant in flight,
  // which is the one popped at the end of this cycle. The two heads it can see in the next
  // cycle come from the next state of the parts, where the part refilled now shows the link
  // RAM output and an empty part the append into it.
  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      for (int unsigned d = 0; d < 2; d++) begin
        list_t list;
        part_t shown;
        part_t behind;
        part_t kept;
        part_t popped;
        list   = list_index(class_t'(c), dir_e'(d));
        shown  = deq_part_q[list];
        behind = part_after(shown);
        kept   = (pop_valid_i && pop_list_i == list) ? behind : shown;
        popped = part_after(kept);
        head_o[c][d] = head_of(
            part_in(part_busy_q[list], shown) && !part_in(part_fetch_q[list], shown),
            part_in(part_info_q[list], shown));
        head_next_o[c][d] = head_of(
            part_in(part_busy_q[list], behind) && !part_in(part_fetch_q[list], behind),
            part_in(part_info_q[list], behind));
        head_if_kept_o[c][d] = head_of(
            part_in(part_busy_d[list], kept) && !part_in(part_fetch_d[list], kept),
            part_in(part_info_d[list], kept));
        head_if_popped_o[c][d] = head_of(
            part_in(part_busy_d[list], popped) && !part_in(part_fetch_d[list], popped),
            part_in(part_info_d[list], popped));
      end
    end
  end

  `TL_ASSERT(OneLinkWrite_A, !(link_wr_en && defer_wr_en_i))
  `TL_ASSERT(OneLinkRead_A, !(link_rd_en && defer_rd_en_i))
  `TL_ASSERT(PopHeadValid_A,
             pop_valid_i |-> part_in(part_busy_q[pop_list_i], pop_part) && !part_in(part_fetch_q[pop_list_i], pop_part))

  for (genvar l = 0; l < NumLists; l++) begin : g_list_checks
    `TL_ASSERT(PartInRange_A, int'(deq_part_q[l]) < NumParts && int'(enq_part_q[l]) < NumParts)
    `TL_ASSERT(EmptyListPartsMatch_A,
               !part_in(part_busy_q[l], deq_part_q[l]) |-> enq_part_q[l] == deq_part_q[l])
    `TL_ASSERT(HeadNeverFetching_A, !part_in(part_fetch_q[l], deq_part_q[l]))
    `TL_ASSERT(NextNeverFetching_A, !part_in(part_fetch_q[l], part_after(deq_part_q[l])))
  end

endmodule
