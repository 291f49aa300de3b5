// Link and send stages of the tracker and its queue of request messages to the packer. A grant
// takes its tag from the chains in the link stage, and in the send stage its popped entry is
// turned into a request message and its tag table entry is written. During a flush the queue
// is emptied without sending, and the blocks of the dropped writes go back to the request
// queue.

`include "tl_assert.svh"

module tl_tracker_send
  import tl_pkg::*;
  import tl_tracker_pkg::*;
(
    input logic  clk_i,
    input logic  rst_ni,
    input node_t node_id_i,

    // Grant stage
    input  logic grant_valid_i,
    input  logic grant_read_i,
    input  logic       grant_stream_i,
    output logic [1:0] queue_room_o,

    // Link stage. The valids are only checked against the grant.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       read_link_valid_i,
    input read_tag_t  read_link_tag_i,
    input logic       write_link_valid_i,
    input write_tag_t write_link_tag_i,

    // Popped entries from the request queue
    input logic    pop_valid_i,
    input rq_pop_t pop_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Tag tables
    output logic        read_table_wr_en_o,
    output read_info_t  read_table_wr_data_o,
    output logic        write_table_wr_en_o,
    output write_info_t write_table_wr_data_o,
    output read_tag_t   table_wr_tag_o,

    // Flush
    input  logic flushing_i,
    output logic empty_o,

    // Blocks of flushed writes
    output logic      flush_free_valid_o,
    input  logic      flush_free_ready_i,
    output rq_block_t flush_free_block_o,

    // Request VC to the packer
    output logic     req_msg_valid_o,
    input  logic     req_msg_ready_i,
    output req_msg_t req_msg_o
);

  localparam int unsigned ReqCountWidth = $clog2(ReqMsgDepth + 1);

  logic grant1_valid_q;
  logic grant1_read_q;
  logic grant1_stream_q;
  logic grant2_valid_q;
  logic grant2_read_q;
  logic grant2_stream_q;
  read_tag_t grant2_tag_q;

  req_msg_t req_msg;
  logic req_in_ready;
  logic req_out_valid;
  logic req_out_ready;
  req_msg_t req_out;
  logic [ReqCountWidth-1:0] req_count;
  logic req_has_block;
  logic flush_free_in_valid;
  logic flush_free_in_ready;

  // Link and send stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant1_valid_q  <= 1'b0;
      grant1_read_q   <= 1'b0;
      grant1_stream_q <= 1'b0;
      grant2_valid_q  <= 1'b0;
      grant2_read_q   <= 1'b0;
      grant2_stream_q <= 1'b0;
      grant2_tag_q    <= '0;
    end else begin
      grant1_valid_q  <= grant_valid_i;
      grant1_read_q   <= grant_read_i;
      grant1_stream_q <= grant_stream_i;
      grant2_valid_q  <= grant1_valid_q;
      grant2_read_q   <= grant1_read_q;
      grant2_stream_q <= grant1_stream_q;
      grant2_tag_q    <= grant1_read_q ? read_link_tag_i : read_tag_t'(write_link_tag_i);
    end
  end

  // Bit k: the queue has room for the grants in the link and send stages, k grants granted
  // meanwhile and one more. A message taken by the packer in this cycle is not counted.
  always_comb begin
    for (int unsigned more = 0; more < 2; more++) begin
      queue_room_o[more] = int'(req_count) + int'(grant1_valid_q) + int'(grant2_valid_q) +
          int'(more) + 1 <= ReqMsgDepth;
    end
  end
  assign empty_o = !req_out_valid && !grant1_valid_q && !grant2_valid_q;

  // Request message
  always_comb begin
    req_msg = '0;
    req_msg.hdr.op = (pop_i.req.dir == DirRead) ? MsgRead :
        (pop_i.req.atomic ? MsgAtomic : MsgWrite);
    req_msg.hdr.sparse = pop_i.sparse;
    req_msg.hdr.tag = tag_t'(grant2_tag_q);
    req_msg.hdr.cls = pop_i.req.cls;
    req_msg.hdr.src_node = node_id_i;
    req_msg.hdr.dst_node = pop_i.req.dst_node;
    req_msg.hdr.addr = pop_i.req.addr;
    req_msg.hdr.bytes_m1 = pop_i.req.bytes_m1;
    req_msg.hdr.lines_m1 = pop_i.req.lines_m1;
    req_msg.hdr.size = pop_i.req.size;
    req_msg.hdr.atop = pop_i.req.atop;
    req_msg.hdr.prot = pop_i.req.prot;
    req_msg.block = pop_i.block;
  end

  // Tag table entries. Both copies of the read tag table are written together.
  assign table_wr_tag_o = grant2_tag_q;

  assign read_table_wr_en_o = grant2_valid_q && grant2_read_q;
  always_comb begin
    read_table_wr_data_o.port = pop_i.port;
    read_table_wr_data_o.id = pop_i.req.id;
    read_table_wr_data_o.piece = pop_i.req.piece;
    read_table_wr_data_o.lines_m1 = pop_i.req.lines_m1;
    read_table_wr_data_o.stream = grant2_stream_q;
  end

  assign write_table_wr_en_o = grant2_valid_q && !grant2_read_q;
  always_comb begin
    write_table_wr_data_o.port = pop_i.port;
    write_table_wr_data_o.id = pop_i.req.id;
    write_table_wr_data_o.piece = pop_i.req.piece;
    write_table_wr_data_o.store = atop_kind_e'(pop_i.req.atop[5:4]) == AtopStore;
  end

  // Requests to the packer
  tl_fifo #(
      .T    (req_msg_t),
      .Depth(ReqMsgDepth)
  ) u_req_msg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (grant2_valid_q),
      .in_ready_o (req_in_ready),
      .in_data_i  (req_msg),
      .out_valid_o(req_out_valid),
      .out_ready_i(req_out_ready),
      .out_data_o (req_out),
      .count_o    (req_count)
  );

  // During a flush the queued messages are dropped and the blocks of writes returned
  assign req_has_block = req_out.hdr.op != MsgRead;
  assign req_msg_valid_o = req_out_valid && !flushing_i;
  assign req_msg_o = req_out;
  assign flush_free_in_valid = flushing_i && req_out_valid && req_has_block;
  assign req_out_ready = flushing_i ? req_out_valid && (!req_has_block || flush_free_in_ready) :
      req_msg_ready_i;

  /* verilator lint_off PINCONNECTEMPTY */
  tl_fifo #(
      .T    (rq_block_t),
      .Depth(FlushFreeDepth)
  ) u_flush_free (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (flush_free_in_valid),
      .in_ready_o (flush_free_in_ready),
      .in_data_i  (req_out.block),
      .out_valid_o(flush_free_valid_o),
      .out_ready_i(flush_free_ready_i),
      .out_data_o (flush_free_block_o),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  `TL_ASSERT(PopWithGrant_A, pop_valid_i == grant2_valid_q)
  `TL_ASSERT(PopMatchesGrant_A, pop_valid_i |-> (pop_i.req.dir == DirRead) == grant2_read_q)
  `TL_ASSERT(ReqNeverFull_A, grant2_valid_q |-> req_in_ready)
  `TL_ASSERT(
      ReadLinkMatchesGrant_A,
      grant1_valid_q |-> read_link_valid_i == grant1_read_q && write_link_valid_i == !grant1_read_q)
  `TL_ASSERT(
      LinkTagKnown_A,
      grant1_valid_q |-> grant1_read_q ? !$isunknown(read_link_tag_i) : !$isunknown(write_link_tag_i))

  // Queue head held while the packer stalls
  `TL_ASSERT(
      ReqMsgHeld_A,
      req_msg_valid_o && !req_msg_ready_i |=> req_out_valid && $stable(req_out))

endmodule
