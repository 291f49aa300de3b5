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

  // New minimums are taken over in the cycle after they change, also under traffic. The shared
  // use below is summed again from the per-class counts, and the caps of the shared pools are
  // formed from the minimums, each in two cycles, so enqueue waits three cycles after a change.
  localparam int unsigned SettleCycles = 3;

  cfg_rq_t cfg_q;
  logic [NumClasses-1:0][HdrCountWidth-1:0] hdr_pair_q;
  hdr_count_t hdr_cap_q;
  blk_count_t blk_cap_q;
  logic [1:0] settle_q;
  logic cfg_valid_q;
  logic cfg_apply;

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

  assign cfg_apply = !cfg_valid_q || (cfg_i != cfg_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_valid_q <= 1'b0;
      settle_q    <= '0;
      cfg_q       <= '0;
    end else begin
      if (cfg_apply) begin
        cfg_valid_q <= 1'b1;
        cfg_q       <= cfg_i;
        settle_q    <= '0;
      end else if (settle_q != 2'(SettleCycles)) begin
        settle_q <= settle_q + 1'b1;
      end
    end
  end

  assign hold_enqueue_o = !cfg_valid_q || (settle_q != 2'(SettleCycles));
  assign running_o = cfg_valid_q;

  // ---------------------------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------------------------

  // Per class we count all headers, the writes among them and the blocks. Headers of writes up
  // to min_write_headers are covered by the write reserve, the rest up to min_headers by the
  // class reserve, and whatever lies above both comes from the shared pool.
  hdr_count_t [NumClasses-1:0] headers_q;
  hdr_count_t [NumClasses-1:0] writes_q;
  blk_count_t [NumClasses-1:0] blocks_q;
  hdr_count_t [NumClasses-1:0] headers_d;
  hdr_count_t [NumClasses-1:0] writes_d;
  blk_count_t [NumClasses-1:0] blocks_d;
  hdr_count_t [NumClasses-1:0] rest;
  hdr_count_t hdr_total_q;
  hdr_count_t hdr_total_d;
  blk_count_t blk_total_q;
  blk_count_t blk_total_d;

  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      hdr_count_t min_write;
      logic enq_c;
      logic pop_c;
      logic free_c;
      min_write = hdr_count_t'(cfg_q.min_write_headers[c]);
      rest[c] = headers_q[c] - ((writes_q[c] < min_write) ? writes_q[c] : min_write);

      enq_c = enq_fire_i && (enq_cls_i == class_t'(c));
      pop_c = pop_fire_i && (pop_cls_i == class_t'(c));
      free_c = free_fire_i && (free_cls_i == class_t'(c));
      headers_d[c] = headers_q[c] + hdr_count_t'(enq_c) - hdr_count_t'(pop_c);
      writes_d[c] = writes_q[c] + hdr_count_t'(enq_c && enq_write_i) -
          hdr_count_t'(pop_c && pop_write_i);
      blocks_d[c] = blocks_q[c] + blk_count_t'(enq_c && enq_write_i) - blk_count_t'(free_c);
    end
    hdr_total_d = hdr_total_q + hdr_count_t'(enq_fire_i) - hdr_count_t'(pop_fire_i);
    blk_total_d = blk_total_q + blk_count_t'(enq_fire_i && enq_write_i) - blk_count_t'(free_fire_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      headers_q   <= '0;
      writes_q    <= '0;
      blocks_q    <= '0;
      hdr_total_q <= '0;
      blk_total_q <= '0;
    end else begin
      headers_q   <= headers_d;
      writes_q    <= writes_d;
      blocks_q    <= blocks_d;
      hdr_total_q <= hdr_total_d;
      blk_total_q <= blk_total_d;
    end
  end

  assign hdr_total_o = hdr_total_q;
  assign blk_total_o = blk_total_q;

  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      write_reserve_free_o[c] = writes_q[c] < hdr_count_t'(cfg_q.min_write_headers[c]);
      class_reserve_free_o[c] = rest[c] < hdr_count_t'(cfg_q.min_headers[c]);
      block_reserve_free_o[c] = blocks_q[c] < blk_count_t'(cfg_q.min_blocks[c]);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Shared use
  // ---------------------------------------------------------------------------------------------

  // The shared use is summed over the classes in two register stages, so it lags the counts by
  // two cycles. Pops and returns in those cycles only lower the true use, and the enqueues that
  // drew on the shared pool in them are added back, so the check never lets the pool overflow.
  // After a change of the minimums the use can lie above the new cap. The pool then takes
  // nothing more until enough of it has been granted.
  hdr_count_t [NumClasses-1:0] over_hdr_q;
  blk_count_t [NumClasses-1:0] over_blk_q;
  hdr_count_t shared_hdr_q;
  blk_count_t shared_blk_q;
  logic [1:0] hdr_draws_q;
  logic [1:0] blk_draws_q;
  logic hdr_draw;
  logic blk_draw;
  logic [HdrCountWidth:0] shared_hdr_bound;
  logic [BlkCountWidth:0] shared_blk_bound;

  assign hdr_draw = enq_fire_i && !class_reserve_free_o[enq_cls_i] &&
      !(enq_write_i && write_reserve_free_o[enq_cls_i]);
  assign blk_draw = enq_fire_i && enq_write_i && !block_reserve_free_o[enq_cls_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      over_hdr_q   <= '0;
      over_blk_q   <= '0;
      shared_hdr_q <= '0;
      shared_blk_q <= '0;
      hdr_draws_q  <= '0;
      blk_draws_q  <= '0;
    end else begin
      hdr_count_t hdr_sum;
      blk_count_t blk_sum;
      hdr_sum = '0;
      blk_sum = '0;
      for (int unsigned c = 0; c < NumClasses; c++) begin
        hdr_count_t min_hdr;
        blk_count_t min_blk;
        min_hdr = hdr_count_t'(cfg_q.min_headers[c]);
        min_blk = blk_count_t'(cfg_q.min_blocks[c]);
        over_hdr_q[c] <= (rest[c] > min_hdr) ? rest[c] - min_hdr : '0;
        over_blk_q[c] <= (blocks_q[c] > min_blk) ? blocks_q[c] - min_blk : '0;
        hdr_sum = hdr_sum + over_hdr_q[c];
        blk_sum = blk_sum + over_blk_q[c];
      end
      shared_hdr_q <= hdr_sum;
      shared_blk_q <= blk_sum;
      hdr_draws_q  <= {hdr_draws_q[0], hdr_draw};
      blk_draws_q  <= {blk_draws_q[0], blk_draw};
    end
  end

  assign shared_hdr_bound = (HdrCountWidth + 1)'(shared_hdr_q) +
      (HdrCountWidth + 1)'(hdr_draws_q[0]) + (HdrCountWidth + 1)'(hdr_draws_q[1]);
  assign shared_blk_bound = (BlkCountWidth + 1)'(shared_blk_q) +
      (BlkCountWidth + 1)'(blk_draws_q[0]) + (BlkCountWidth + 1)'(blk_draws_q[1]);
  assign shared_hdr_free_o = shared_hdr_bound < (HdrCountWidth + 1)'(hdr_cap_q);
  assign shared_blk_free_o = shared_blk_bound < (BlkCountWidth + 1)'(blk_cap_q);

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  int unsigned shared_hdr_now;
  int unsigned shared_blk_now;
  int unsigned unused_hdr;
  int unsigned unused_blk;

  // True shared use and unused minimums from the counts of this cycle
  always_comb begin
    shared_hdr_now = 0;
    shared_blk_now = 0;
    unused_hdr = 0;
    unused_blk = 0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      int unsigned min_write;
      int unsigned min_hdr;
      int unsigned min_blk;
      min_write = int'(cfg_q.min_write_headers[c]);
      min_hdr   = int'(cfg_q.min_headers[c]);
      min_blk   = int'(cfg_q.min_blocks[c]);
      if (int'(writes_q[c]) < min_write) unused_hdr += min_write - int'(writes_q[c]);
      if (int'(rest[c]) < min_hdr) unused_hdr += min_hdr - int'(rest[c]);
      else shared_hdr_now += int'(rest[c]) - min_hdr;
      if (int'(blocks_q[c]) < min_blk) unused_blk += min_blk - int'(blocks_q[c]);
      else shared_blk_now += int'(blocks_q[c]) - min_blk;
    end
  end

  // The lagging sum with the recent draws is never below the true use, so a draw is only made
  // while the pool has room. With the pool within its cap every unused minimum is free.
  `TL_ASSERT(SharedHdrBound_A, !hold_enqueue_o |-> int'(shared_hdr_bound) >= shared_hdr_now)
  `TL_ASSERT(SharedBlkBound_A, !hold_enqueue_o |-> int'(shared_blk_bound) >= shared_blk_now)
  `TL_ASSERT(HdrDrawWithinCap_A, hdr_draw |-> shared_hdr_now < int'(hdr_cap_q))
  `TL_ASSERT(BlkDrawWithinCap_A, blk_draw |-> shared_blk_now < int'(blk_cap_q))
  `TL_ASSERT(HdrReserveIntact_A, !hold_enqueue_o && shared_hdr_now <= int'(hdr_cap_q) |->
             RqEntries - int'(hdr_total_q) >= unused_hdr)
  `TL_ASSERT(BlkReserveIntact_A, !hold_enqueue_o && shared_blk_now <= int'(blk_cap_q) |->
             RqBlocks - int'(blk_total_q) >= unused_blk)
  `TL_ASSERT(NoEnqueueWhileHeld_A, hold_enqueue_o |-> !enq_fire_i)
  `TL_ASSERT(NoPopEmpty_A, pop_fire_i |-> hdr_total_q != '0)
`endif

endmodule
