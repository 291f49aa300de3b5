// Free lists of the request queue's header entries and write-data blocks, each a FIFO in a RAM.
// A returned block reads its class and port from the owner map before it goes back to its free
// list, so the space accounting can release it for the class and port that held it.

`include "tl_assert.svh"

module tl_req_queue_free
  import tl_pkg::*;
  import tl_req_queue_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic running_i,

    // Allocation at enqueue
    input  logic      enq_fire_i,
    input  logic      enq_write_i,
    input  class_t    enq_cls_i,
    input  port_t     enq_port_i,
    output logic      entry_available_o,
    output logic      block_available_o,
    output rq_entry_t alloc_entry_o,
    output rq_block_t alloc_block_o,

    // Header returns at pop
    input logic      hdr_free_push_i,
    input rq_entry_t hdr_free_entry_i,

    // Block returns
    input  logic      pack_free_valid_i,
    input  rq_block_t pack_free_block_i,
    input  logic      flush_free_valid_i,
    output logic      flush_free_ready_o,
    input  rq_block_t flush_free_block_i,
    output logic      blk_free_push_o,
    output class_t    blk_free_cls_o,
    output port_t     blk_free_port_o
);

  // ---------------------------------------------------------------------------------------------
  // Free lists
  // ---------------------------------------------------------------------------------------------

  // Entries and blocks are first handed out in order from a counter, so the free lists need no
  // filling after reset. Every freed one goes through the FIFOs.
  hdr_count_t hdr_fresh_q;
  blk_count_t blk_fresh_q;
  logic hdr_fresh_left;
  logic blk_fresh_left;
  logic hdr_free_in_ready;
  logic hdr_free_out_valid;
  logic [RqEntryWidth-1:0] hdr_free_out;
  logic [HdrCountWidth-1:0] hdr_free_count;
  logic blk_free_in_ready;
  logic blk_free_out_valid;
  logic [BlkCountWidth-1:0] blk_free_count;
  rq_block_t blk_free_out;
  logic blk_free_push;
  rq_block_t blk_free_block;

  assign hdr_fresh_left    = !hdr_fresh_q[RqEntryWidth];
  assign blk_fresh_left    = !blk_fresh_q[RqBlockWidth];
  assign entry_available_o = hdr_fresh_left || hdr_free_out_valid;
  assign block_available_o = blk_fresh_left || blk_free_out_valid;
  assign alloc_entry_o     = hdr_fresh_left ? hdr_fresh_q[RqEntryWidth-1:0] : hdr_free_out;
  assign alloc_block_o     = blk_fresh_left ? blk_fresh_q[RqBlockWidth-1:0] : blk_free_out;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_fresh_q <= '0;
      blk_fresh_q <= '0;
    end else begin
      if (enq_fire_i && hdr_fresh_left) begin
        hdr_fresh_q <= hdr_fresh_q + 1'b1;
      end
      if (enq_fire_i && enq_write_i && blk_fresh_left) begin
        blk_fresh_q <= blk_fresh_q + 1'b1;
      end
    end
  end

  tl_fifo_ram #(
      .Width(RqEntryWidth),
      .Depth(RqEntries)
  ) u_hdr_free (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (hdr_free_push_i),
      .in_ready_o (hdr_free_in_ready),
      .in_data_i  (hdr_free_entry_i),
      .out_valid_o(hdr_free_out_valid),
      .out_ready_i(enq_fire_i && !hdr_fresh_left),
      .out_data_o (hdr_free_out),
      .count_o    (hdr_free_count)
  );

  // The block free list is in a macro to keep the flip-flop budget
  tl_fifo_ram #(
      .Width     (RqBlockWidth),
      .Depth     (RqBlocks),
      .ForceMacro(1'b1)
  ) u_blk_free (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (blk_free_push),
      .in_ready_o (blk_free_in_ready),
      .in_data_i  (blk_free_block),
      .out_valid_o(blk_free_out_valid),
      .out_ready_i(enq_fire_i && enq_write_i && !blk_fresh_left),
      .out_data_o (blk_free_out),
      .count_o    (blk_free_count)
  );

  // Block returns, packer first
  typedef struct packed {
    class_t cls;
    port_t  port;
  } block_owner_t;

  block_owner_t block_owner_wr;
  block_owner_t block_owner_rd;
  logic blk_return;
  logic blk_return_q;
  rq_block_t blk_return_block_q;
  logic blk_release_q;
  rq_block_t blk_release_block_q;

  assign flush_free_ready_o = !pack_free_valid_i && running_i;
  assign blk_return = pack_free_valid_i || (flush_free_valid_i && flush_free_ready_o);

  // A returned block is registered before it reads the owner map, because the packer's return
  // comes late in the cycle. The map read takes one more cycle, and the block stays counted as
  // held until its owner is known, which only delays its reuse.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_return_q  <= 1'b0;
      blk_release_q <= 1'b0;
    end else begin
      blk_return_q  <= blk_return;
      blk_release_q <= blk_return_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (blk_return) begin
      blk_return_block_q <= pack_free_valid_i ? pack_free_block_i : flush_free_block_i;
    end
    if (blk_return_q) begin
      blk_release_block_q <= blk_return_block_q;
    end
  end

  assign block_owner_wr.cls  = enq_cls_i;
  assign block_owner_wr.port = enq_port_i;

  // Class and port of every block, in a macro to keep the flip-flop budget
  tl_ram_1r1w #(
      .Width     ($bits(block_owner_t)),
      .Depth     (RqBlocks),
      .ForceMacro(1'b1)
  ) u_block_owner (
      .clk_i    (clk_i),
      .wr_en_i  (enq_fire_i && enq_write_i),
      .wr_addr_i(alloc_block_o),
      .wr_data_i(block_owner_wr),
      .rd_en_i  (blk_return_q),
      .rd_addr_i(blk_return_block_q),
      .rd_data_o(block_owner_rd)
  );

  assign blk_free_push   = blk_release_q;
  assign blk_free_block  = blk_release_block_q;
  assign blk_free_push_o = blk_free_push;
  assign blk_free_cls_o  = block_owner_rd.cls;
  assign blk_free_port_o = block_owner_rd.port;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Blocks handed out and not yet freed, for the checks only
  logic [RqBlocks-1:0] block_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_held_q <= '0;
    end else begin
      if (blk_free_push) begin
        block_held_q[blk_free_block] <= 1'b0;
      end
      if (enq_fire_i && enq_write_i) begin
        block_held_q[alloc_block_o] <= 1'b1;
      end
    end
  end

  // Every block handed out so far is either held or back in the free list
  `TL_ASSERT(BlkFreeCount_A, int'(blk_free_count) + $countones(block_held_q) == int'(blk_fresh_q))
  `TL_ASSERT(HdrFreeNoOverflow_A, hdr_free_push_i |-> hdr_free_in_ready)
  `TL_ASSERT(BlkFreeNoOverflow_A, blk_free_push |-> blk_free_in_ready)
  `TL_ASSERT(AllocBlockFree_A, enq_fire_i && enq_write_i |-> !block_held_q[alloc_block_o])
  `TL_ASSERT(FreeBlockHeld_A, blk_free_push |-> block_held_q[blk_free_block])
  `TL_ASSERT(OwnerReadHeld_A, blk_return_q |-> block_held_q[blk_return_block_q])
  `TL_ASSERT(OwnerReadNotWritten_A,
             blk_return_q && enq_fire_i && enq_write_i |-> alloc_block_o != blk_return_block_q)
  `TL_ASSERT(FlushFreeHeld_A, flush_free_valid_i && !flush_free_ready_o |=> flush_free_valid_i)
`endif

endmodule
