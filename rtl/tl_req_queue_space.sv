// Space accounting of the request queue: per-class counts of headers and blocks, the shared
// pools and the register minimums they are checked against.

`include "tl_assert.svh"

module tl_req_queue_space
  import tl_pkg::*;
  import tl_req_queue_pkg::*;
(
    input logic    clk_i,
    input logic    rst_ni,
    input cfg_rq_t cfg_i,

    // Events of the cycle
    input logic   enq_fire_i,
    input class_t enq_cls_i,
    input logic   enq_write_i,
    input logic   pop_fire_i,
    input class_t pop_cls_i,
    input logic   pop_write_i,
    input logic   free_fire_i,
    input class_t free_cls_i,

    // Where the next sub-request of each class may go
    output logic [NumClasses-1:0] write_reserve_free_o,
    output logic [NumClasses-1:0] class_reserve_free_o,
    output logic [NumClasses-1:0] block_reserve_free_o,
    output logic                  shared_hdr_free_o,
    output logic                  shared_blk_free_o,
    output logic                  hold_enqueue_o,
    output logic                  running_o,

    // Held entries and blocks, for the free list checks
    output hdr_count_t hdr_total_o,
    output blk_count_t blk_total_o
);

  localparam int unsigned HdrSumWidth = HdrCountWidth + ClassWidth + 1;
  localparam int unsigned BlkSumWidth = BlkCountWidth + ClassWidth;

  // ---------------------------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------------------------

  // New minimums are taken over only in a cycle in which the queue holds nothing, because the
  // shared counts below are kept one event at a time against the minimums in force. A pending
  // change therefore holds enqueue until grants and block returns have emptied the queue, which
  // under traffic would otherwise never happen. The caps of the shared pools follow from the
  // taken-over values in two more cycles, and enqueue waits for them.
  localparam int unsigned SettleCycles = 3;

  cfg_rq_t cfg_q;
  logic [NumClasses-1:0][HdrCountWidth-1:0] hdr_pair_q;
  hdr_count_t hdr_cap_q;
  blk_count_t blk_cap_q;
  logic [1:0] settle_q;
  logic cfg_valid_q;
  logic cfg_differs_q;
  logic cfg_apply;
  logic queue_empty;

  // Caps of the shared pools
  always_ff @(posedge clk_i) begin
    logic [HdrSumWidth-1:0] hdr_sum;
    logic [BlkSumWidth-1:0] blk_sum;
    hdr_sum = '0;
    blk_sum = '0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      hdr_pair_q[c] <= HdrCountWidth'(cfg_q.min_headers[c]) +
          HdrCountWidth'(cfg_q.min_write_headers[c]);
      hdr_sum = hdr_sum + HdrSumWidth'(hdr_pair_q[c]);
      blk_sum = blk_sum + BlkSumWidth'(cfg_q.min_blocks[c]);
    end
    hdr_cap_q <= (hdr_sum >= HdrSumWidth'(RqEntries)) ? '0 :
        HdrCountWidth'(HdrSumWidth'(RqEntries) - hdr_sum);
    blk_cap_q <= (blk_sum >= BlkSumWidth'(RqBlocks)) ? '0 :
        BlkCountWidth'(BlkSumWidth'(RqBlocks) - blk_sum);
  end

  assign cfg_apply = queue_empty && (!cfg_valid_q || cfg_differs_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_valid_q   <= 1'b0;
      cfg_differs_q <= 1'b0;
      settle_q      <= '0;
      cfg_q         <= '0;
    end else begin
      cfg_differs_q <= !cfg_apply && (cfg_i != cfg_q);
      if (cfg_apply) begin
        cfg_valid_q <= 1'b1;
        cfg_q       <= cfg_i;
        settle_q    <= '0;
      end else if (settle_q != 2'(SettleCycles)) begin
        settle_q <= settle_q + 1'b1;
      end
    end
  end

  assign hold_enqueue_o = !cfg_valid_q || (settle_q != 2'(SettleCycles)) || cfg_differs_q;
  assign running_o = cfg_valid_q;

  // ---------------------------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------------------------

  hdr_count_t [NumClasses-1:0] writes_q;
  hdr_count_t [NumClasses-1:0] rest_q;
  blk_count_t [NumClasses-1:0] blocks_q;
  hdr_count_t shared_hdr_q;
  blk_count_t shared_blk_q;

  // Per class we count writes and the "rest": every header not covered by the class's write
  // reserve. Whatever of the rest lies above min_headers is drawn from the shared pool.
  hdr_count_t [NumClasses-1:0] writes_d;
  hdr_count_t [NumClasses-1:0] rest_d;
  blk_count_t [NumClasses-1:0] blocks_d;
  hdr_count_t shared_hdr_d;
  blk_count_t shared_blk_d;
  hdr_count_t hdr_total_q;
  hdr_count_t hdr_total_d;
  blk_count_t blk_total_q;
  blk_count_t blk_total_d;
  always_comb begin
    logic shared_hdr_up;
    logic shared_hdr_down;
    logic shared_blk_up;
    logic shared_blk_down;
    shared_hdr_up   = 1'b0;
    shared_hdr_down = 1'b0;
    shared_blk_up   = 1'b0;
    shared_blk_down = 1'b0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      logic enq_c;
      logic enq_w;
      logic pop_c;
      logic pop_w;
      logic reserve_up;
      logic reserve_down;
      logic rest_up;
      logic rest_down;
      logic alloc_c;
      logic free_c;
      hdr_count_t min_write;
      hdr_count_t min_hdr;
      blk_count_t min_blk;

      min_write = hdr_count_t'(cfg_q.min_write_headers[c]);
      min_hdr = hdr_count_t'(cfg_q.min_headers[c]);
      min_blk = blk_count_t'(cfg_q.min_blocks[c]);

      // Headers
      enq_c = enq_fire_i && (enq_cls_i == class_t'(c));
      enq_w = enq_c && enq_write_i;
      pop_c = pop_fire_i && (pop_cls_i == class_t'(c));
      pop_w = pop_c && pop_write_i;
      reserve_up = enq_w && !pop_w && (writes_q[c] < min_write);
      reserve_down = pop_w && !enq_w && (writes_q[c] <= min_write);
      rest_up = (enq_c && !pop_c && !reserve_up) || (enq_c && pop_c && reserve_down);
      rest_down = (pop_c && !enq_c && !reserve_down) || (enq_c && pop_c && reserve_up);

      writes_d[c] = writes_q[c];
      if (enq_w && !pop_w) begin
        writes_d[c] = writes_q[c] + 1'b1;
      end else if (pop_w && !enq_w) begin
        writes_d[c] = writes_q[c] - 1'b1;
      end

      rest_d[c] = rest_q[c];
      if (rest_up) begin
        rest_d[c] = rest_q[c] + 1'b1;
        shared_hdr_up = shared_hdr_up || (rest_q[c] >= min_hdr);
      end else if (rest_down) begin
        rest_d[c] = rest_q[c] - 1'b1;
        shared_hdr_down = shared_hdr_down || (rest_q[c] > min_hdr);
      end

      // Blocks
      alloc_c = enq_w;
      free_c = free_fire_i && (free_cls_i == class_t'(c));
      blocks_d[c] = blocks_q[c];
      if (alloc_c && !free_c) begin
        blocks_d[c]   = blocks_q[c] + 1'b1;
        shared_blk_up = shared_blk_up || (blocks_q[c] >= min_blk);
      end else if (free_c && !alloc_c) begin
        blocks_d[c] = blocks_q[c] - 1'b1;
        shared_blk_down = shared_blk_down || (blocks_q[c] > min_blk);
      end
    end

    shared_hdr_d = shared_hdr_q + hdr_count_t'(shared_hdr_up) - hdr_count_t'(shared_hdr_down);
    shared_blk_d = shared_blk_q + blk_count_t'(shared_blk_up) - blk_count_t'(shared_blk_down);
    hdr_total_d = hdr_total_q + hdr_count_t'(enq_fire_i) - hdr_count_t'(pop_fire_i);
    blk_total_d = blk_total_q + blk_count_t'(enq_fire_i && enq_write_i) - blk_count_t'(free_fire_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_q     <= '0;
      rest_q       <= '0;
      blocks_q     <= '0;
      shared_hdr_q <= '0;
      shared_blk_q <= '0;
      hdr_total_q  <= '0;
      blk_total_q  <= '0;
    end else begin
      writes_q     <= writes_d;
      rest_q       <= rest_d;
      blocks_q     <= blocks_d;
      shared_hdr_q <= shared_hdr_d;
      shared_blk_q <= shared_blk_d;
      hdr_total_q  <= hdr_total_d;
      blk_total_q  <= blk_total_d;
    end
  end

  assign queue_empty = (hdr_total_q == '0) && (blk_total_q == '0);

  assign hdr_total_o = hdr_total_q;
  assign blk_total_o = blk_total_q;

  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      write_reserve_free_o[c] = writes_q[c] < hdr_count_t'(cfg_q.min_write_headers[c]);
      class_reserve_free_o[c] = rest_q[c] < hdr_count_t'(cfg_q.min_headers[c]);
      block_reserve_free_o[c] = blocks_q[c] < blk_count_t'(cfg_q.min_blocks[c]);
    end
  end

  assign shared_hdr_free_o = shared_hdr_q < hdr_cap_q;
  assign shared_blk_free_o = shared_blk_q < blk_cap_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic reserve_intact;
  logic shared_hdr_consistent;
  logic shared_blk_consistent;

  // Free space must cover every class's unused reservation
  always_comb begin
    int unsigned unused_hdr;
    int unsigned unused_blk;
    int unsigned shared_hdr;
    int unsigned shared_blk;
    unused_hdr = 0;
    unused_blk = 0;
    shared_hdr = 0;
    shared_blk = 0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      int unsigned min_write;
      int unsigned min_hdr;
      int unsigned min_blk;
      min_write = int'(cfg_q.min_write_headers[c]);
      min_hdr   = int'(cfg_q.min_headers[c]);
      min_blk   = int'(cfg_q.min_blocks[c]);
      if (int'(writes_q[c]) < min_write) unused_hdr += min_write - int'(writes_q[c]);
      if (int'(rest_q[c]) < min_hdr) unused_hdr += min_hdr - int'(rest_q[c]);
      else shared_hdr += int'(rest_q[c]) - min_hdr;
      if (int'(blocks_q[c]) < min_blk) unused_blk += min_blk - int'(blocks_q[c]);
      else shared_blk += int'(blocks_q[c]) - min_blk;
    end
    reserve_intact = (RqEntries - int'(hdr_total_q) >= unused_hdr) &&
        (RqBlocks - int'(blk_total_q) >= unused_blk);
    shared_hdr_consistent = shared_hdr == int'(shared_hdr_q);
    shared_blk_consistent = shared_blk == int'(shared_blk_q);
  end

  `TL_ASSERT(SharedHdrWithinCap_A, shared_hdr_q <= hdr_cap_q)
  `TL_ASSERT(SharedBlkWithinCap_A, shared_blk_q <= blk_cap_q)
  `TL_ASSERT(SharedHdrConsistent_A, shared_hdr_consistent)
  `TL_ASSERT(SharedBlkConsistent_A, shared_blk_consistent)
  `TL_ASSERT(ReservationsIntact_A, reserve_intact)
  `TL_ASSERT(NoEnqueueWhileHeld_A, hold_enqueue_o |-> !enq_fire_i)
  `TL_ASSERT(NoPopEmpty_A, pop_fire_i |-> hdr_total_q != '0)
`endif

endmodule
