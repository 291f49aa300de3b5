// Read and write lists of every class. Each list is two half lists used in turn, with the head
// of every half in flip-flops. A pop shows the other half's head in the next cycle while the
// link RAM, read at the popped entry, refills the popped half a cycle later.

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
    input  logic      pop_valid_i,
    input  list_t     pop_list_i,
    output rq_entry_t pop_entry_o,

    output rq_head_t [NumClasses-1:0][1:0] head_o
);

  typedef struct packed {
    rq_entry_t  next;
    head_info_t info;
  } link_t;

  // Half list h of list l is index {l, h}. An append goes to the half after the last append and
  // a pop takes the half after the last pop, so the halves hold alternate entries of the list.
  logic [NumHalves-1:0] half_busy_q;
  logic [NumHalves-1:0] half_busy_d;
  logic [NumHalves-1:0] half_fetch_q;
  logic [NumHalves-1:0] half_fetch_d;
  rq_entry_t [NumHalves-1:0] half_head_q;
  rq_entry_t [NumHalves-1:0] half_head_d;
  head_info_t [NumHalves-1:0] half_info_q;
  head_info_t [NumHalves-1:0] half_info_d;
  rq_entry_t [NumHalves-1:0] half_tail_q;
  rq_entry_t [NumHalves-1:0] half_tail_d;
  logic [NumLists-1:0] enq_side_q;
  logic [NumLists-1:0] enq_side_d;
  logic [NumLists-1:0] deq_side_q;
  logic [NumLists-1:0] deq_side_d;
  logic fetch_valid_q;
  half_t fetch_half_q;
  half_t pop_half;
  logic pop_single;
  half_t append_half;
  logic link_wr_en;
  rq_entry_t link_wr_addr;
  link_t link_wr;
  link_t link_rd;
  logic link_rd_en;

  assign pop_half = {pop_list_i, deq_side_q[pop_list_i]};
  assign pop_entry_o = half_head_q[pop_half];
  assign pop_single = half_head_q[pop_half] == half_tail_q[pop_half];
  assign append_half = {append_list_i, enq_side_q[append_list_i]};
  assign link_rd_en = pop_valid_i && !pop_single;

  always_comb begin
    half_busy_d = half_busy_q;
    half_fetch_d = half_fetch_q;
    half_head_d = half_head_q;
    half_info_d = half_info_q;
    half_tail_d = half_tail_q;
    enq_side_d = enq_side_q;
    deq_side_d = deq_side_q;
    link_wr_en = 1'b0;
    link_wr_addr = half_tail_q[append_half];
    link_wr = '{next: append_entry_i, info: append_info_i};

    // Head refill from the link RAM
    if (fetch_valid_q) begin
      half_fetch_d[fetch_half_q] = 1'b0;
      half_head_d[fetch_half_q]  = link_rd.next;
      half_info_d[fetch_half_q]  = link_rd.info;
    end

    // Pop
    if (pop_valid_i) begin
      deq_side_d[pop_list_i] = !deq_side_q[pop_list_i];
      if (pop_single) begin
        half_busy_d[pop_half] = 1'b0;
      end else begin
        half_fetch_d[pop_half] = 1'b1;
      end
    end

    // Append
    if (append_valid_i) begin
      enq_side_d[append_list_i] = !enq_side_q[append_list_i];
      half_tail_d[append_half]  = append_entry_i;
      if (!half_busy_q[append_half] || (pop_valid_i && pop_single && (pop_half == append_half)))
      begin
        half_busy_d[append_half] = 1'b1;
        half_head_d[append_half] = append_entry_i;
        half_info_d[append_half] = append_info_i;
      end else begin
        link_wr_en = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_busy_q   <= '0;
      half_fetch_q  <= '0;
      enq_side_q    <= '0;
      deq_side_q    <= '0;
      fetch_valid_q <= 1'b0;
      fetch_half_q  <= '0;
    end else begin
      half_busy_q   <= half_busy_d;
      half_fetch_q  <= half_fetch_d;
      enq_side_q    <= enq_side_d;
      deq_side_q    <= deq_side_d;
      fetch_valid_q <= link_rd_en;
      fetch_half_q  <= pop_half;
    end
  end

  always_ff @(posedge clk_i) begin
    half_head_q <= half_head_d;
    half_info_q <= half_info_d;
    half_tail_q <= half_tail_d;
  end

  tl_ram_1r1w #(
      .Width($bits(link_t)),
      .Depth(RqEntries)
  ) u_link_ram (
      .clk_i    (clk_i),
      .wr_en_i  (link_wr_en),
      .wr_addr_i(link_wr_addr),
      .wr_data_i(link_wr),
      .rd_en_i  (link_rd_en),
      .rd_addr_i(pop_entry_o),
      .rd_data_o(link_rd)
  );

  // Heads to the scheduler
  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      for (int unsigned d = 0; d < 2; d++) begin
        list_t list;
        half_t half;
        list = list_index(class_t'(c), dir_e'(d));
        half = {list, deq_side_q[list]};
        head_o[c][d] = '{
            valid: half_busy_q[half] && !half_fetch_q[half],
            atomic: half_info_q[half].summary.atomic,
            port: half_info_q[half].summary.port,
            id: half_info_q[half].summary.id,
            cost: half_info_q[half].summary.cost,
            lines_m1: half_info_q[half].summary.lines_m1,
            seq: half_info_q[half].seq
        };
      end
    end
  end

  `TL_ASSERT(PopHeadValid_A, pop_valid_i |-> half_busy_q[pop_half] && !half_fetch_q[pop_half])

  for (genvar l = 0; l < NumLists; l++) begin : g_list_checks
    `TL_ASSERT(EmptyListSidesMatch_A,
               !half_busy_q[{l[ListWidth-1:0], deq_side_q[l]}] |-> enq_side_q[l] == deq_side_q[l])
    `TL_ASSERT(HeadNeverFetching_A, !half_fetch_q[{l[ListWidth-1:0], deq_side_q[l]}])
  end

endmodule
