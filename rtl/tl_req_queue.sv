// Request queue shared by all ports and classes. Headers live in a header RAM and are chained
// per class and direction through a link RAM that also holds the summary of the entry each
// pointer leads to, so one link read refills a head. Every list is kept as two half lists used
// in turn, which gives each pointer chase two cycles while one list is granted every cycle.
// Header entries and write-data blocks come from free lists under per-class reservations.

`include "tl_assert.svh"

module tl_req_queue
  import tl_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    input  cfg_rq_t cfg_i,

    // Enqueue from the ingress ports
    input  logic      [NumPorts-1:0] req_valid_i,
    output logic      [NumPorts-1:0] req_ready_o,
    input  rq_req_t   [NumPorts-1:0] req_i,
    output rq_entry_t                alloc_entry_o,
    output rq_block_t                alloc_block_o,
    input  logic      [NumPorts-1:0] wdata_valid_i,
    output logic      [NumPorts-1:0] wdata_ready_o,
    input  rq_wdata_t [NumPorts-1:0] wdata_i,

    // Heads of the read and write lists of every class
    output rq_head_t [NumClasses-1:0][1:0] head_o,

    // Dequeue, and the popped entry in grant order
    input  grant_t  pop_i,
    output logic    pop_valid_o,
    output rq_pop_t pop_o,

    // Write data reads from the packer
    input  logic        data_rd_en_i,
    input  rq_block_t   data_rd_block_i,
    input  line_index_t data_rd_line_i,
    output line_t       data_rd_data_o,
    output strb_t       data_rd_strb_o,

    // Block returns
    input  logic      pack_free_valid_i,
    input  rq_block_t pack_free_block_i,
    input  logic      flush_free_valid_i,
    output logic      flush_free_ready_o,
    input  rq_block_t flush_free_block_i
);

  localparam int unsigned NumLists = 2 * NumClasses;
  localparam int unsigned ListWidth = $clog2(NumLists);
  localparam int unsigned NumHalves = 2 * NumLists;
  localparam int unsigned HalfWidth = $clog2(NumHalves);
  localparam int unsigned DataAddrWidth = RqBlockWidth + LineIndexWidth;
  localparam int unsigned DataLines = RqBlocks * LinesPerBlock;
  localparam int unsigned HdrCountWidth = RqEntryWidth + 1;
  localparam int unsigned BlkCountWidth = RqBlockWidth + 1;
  localparam int unsigned HdrSumWidth = HdrCountWidth + ClassWidth + 1;
  localparam int unsigned BlkSumWidth = BlkCountWidth + ClassWidth;

  typedef logic [HdrCountWidth-1:0] hdr_count_t;
  typedef logic [BlkCountWidth-1:0] blk_count_t;
  typedef logic [ListWidth-1:0] list_t;
  typedef logic [HalfWidth-1:0] half_t;

  // What the scheduler sees of an entry, less its enqueue order
  typedef struct packed {
    logic        atomic;
    port_t       port;
    axi_id_t     id;
    cost_t       cost;
    line_index_t lines_m1;
  } summary_t;

  typedef struct packed {
    summary_t summary;
    enq_seq_t seq;
  } head_info_t;

  typedef struct packed {
    rq_entry_t  next;
    head_info_t info;
  } link_t;

  typedef struct packed {
    rq_block_t block;
    port_t     port;
    rq_req_t   req;
  } header_t;

  typedef struct packed {
    logic      valid;
    rq_entry_t entry;
    list_t     list;
    summary_t  summary;
  } append_t;

  function automatic list_t list_index(class_t cls, dir_e dir);
    return {cls, dir};
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reservation settings
  // ---------------------------------------------------------------------------------------------

  // New reservations are staged for two cycles while their sums are formed, and are taken over
  // only while the queue holds nothing, because the shared counts below are kept incrementally
  // against the settings in force.
  cfg_rq_t cfg_stage1_q;
  cfg_rq_t cfg_stage2_q;
  cfg_rq_t cfg_q;
  logic [NumClasses-1:0][HdrCountWidth-1:0] hdr_pair_q;
  logic [HdrSumWidth-1:0] hdr_sum_q;
  logic [BlkSumWidth-1:0] blk_sum_q;
  hdr_count_t hdr_cap_q;
  blk_count_t blk_cap_q;
  logic [1:0] stage_valid_q;
  logic cfg_valid_q;
  logic cfg_differs_q;
  logic cfg_apply;
  logic queue_empty;
  logic hold_enqueue;

  always_ff @(posedge clk_i) begin
    cfg_stage1_q <= cfg_i;
    cfg_stage2_q <= cfg_stage1_q;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      hdr_pair_q[c] <= HdrCountWidth'(cfg_i.min_headers[c]) +
          HdrCountWidth'(cfg_i.min_write_headers[c]);
    end
  end

  always_ff @(posedge clk_i) begin
    logic [HdrSumWidth-1:0] hdr_sum;
    logic [BlkSumWidth-1:0] blk_sum;
    hdr_sum = '0;
    blk_sum = '0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      hdr_sum = hdr_sum + HdrSumWidth'(hdr_pair_q[c]);
      blk_sum = blk_sum + BlkSumWidth'(cfg_stage1_q.min_blocks[c]);
    end
    hdr_sum_q <= hdr_sum;
    blk_sum_q <= blk_sum;
  end

  assign cfg_apply = stage_valid_q[1] && queue_empty && (!cfg_valid_q || cfg_differs_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      cfg_valid_q   <= 1'b0;
      cfg_differs_q <= 1'b0;
      hdr_cap_q     <= '0;
      blk_cap_q     <= '0;
      cfg_q         <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[0], 1'b1};
      cfg_differs_q <= (cfg_stage2_q != cfg_q);
      if (cfg_apply) begin
        cfg_valid_q <= 1'b1;
        cfg_q <= cfg_stage2_q;
        hdr_cap_q   <= (hdr_sum_q >= HdrSumWidth'(RqEntries)) ? '0 :
            HdrCountWidth'(HdrSumWidth'(RqEntries) - hdr_sum_q);
        blk_cap_q   <= (blk_sum_q >= BlkSumWidth'(RqBlocks)) ? '0 :
            BlkCountWidth'(BlkSumWidth'(RqBlocks) - blk_sum_q);
      end
    end
  end

  // A pending change holds enqueue off while the queue is empty, so it can be taken over
  assign hold_enqueue = !cfg_valid_q || (cfg_differs_q && queue_empty);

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
  logic entry_available;
  logic block_available;
  logic enq_fire;
  logic enq_write;
  logic hdr_free_push;
  rq_entry_t hdr_free_entry;
  logic blk_free_push;
  rq_block_t blk_free_block;

  assign hdr_fresh_left  = !hdr_fresh_q[RqEntryWidth];
  assign blk_fresh_left  = !blk_fresh_q[RqBlockWidth];
  assign entry_available = hdr_fresh_left || hdr_free_out_valid;
  assign block_available = blk_fresh_left || blk_free_out_valid;
  assign alloc_entry_o   = hdr_fresh_left ? hdr_fresh_q[RqEntryWidth-1:0] : hdr_free_out;
  assign alloc_block_o   = blk_fresh_left ? blk_fresh_q[RqBlockWidth-1:0] : blk_free_out;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_fresh_q <= '0;
      blk_fresh_q <= '0;
    end else begin
      if (enq_fire && hdr_fresh_left) begin
        hdr_fresh_q <= hdr_fresh_q + 1'b1;
      end
      if (enq_fire && enq_write && blk_fresh_left) begin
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
      .in_valid_i (hdr_free_push),
      .in_ready_o (hdr_free_in_ready),
      .in_data_i  (hdr_free_entry),
      .out_valid_o(hdr_free_out_valid),
      .out_ready_i(enq_fire && !hdr_fresh_left),
      .out_data_o (hdr_free_out),
      .count_o    (hdr_free_count)
  );

  tl_fifo #(
      .T    (rq_block_t),
      .Depth(RqBlocks)
  ) u_blk_free (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (blk_free_push),
      .in_ready_o (blk_free_in_ready),
      .in_data_i  (blk_free_block),
      .out_valid_o(blk_free_out_valid),
      .out_ready_i(enq_fire && enq_write && !blk_fresh_left),
      .out_data_o (blk_free_out),
      .count_o    (blk_free_count)
  );

  // Block returns, packer first
  class_t block_class_q[RqBlocks];
  class_t blk_free_cls;

  assign flush_free_ready_o = !pack_free_valid_i && cfg_valid_q;
  assign blk_free_push = pack_free_valid_i || (flush_free_valid_i && flush_free_ready_o);
  assign blk_free_block = pack_free_valid_i ? pack_free_block_i : flush_free_block_i;
  assign blk_free_cls = block_class_q[blk_free_block];

  // ---------------------------------------------------------------------------------------------
  // Enqueue
  // ---------------------------------------------------------------------------------------------

  logic [NumClasses-1:0] write_reserve_free;
  logic [NumClasses-1:0] class_reserve_free;
  logic [NumClasses-1:0] block_reserve_free;
  logic shared_hdr_free;
  logic shared_blk_free;
  logic commit_now;
  logic [NumPorts-1:0] enq_eligible;
  logic [NumPorts-1:0] enq_grant;
  logic [PortWidth-1:0] enq_port;
  rq_req_t enq_req;
  hdr_count_t [NumClasses-1:0] writes_q;
  hdr_count_t [NumClasses-1:0] rest_q;
  blk_count_t [NumClasses-1:0] blocks_q;
  hdr_count_t shared_hdr_q;
  blk_count_t shared_blk_q;

  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      write_reserve_free[c] = writes_q[c] < hdr_count_t'(cfg_q.min_write_headers[c]);
      class_reserve_free[c] = rest_q[c] < hdr_count_t'(cfg_q.min_headers[c]);
      block_reserve_free[c] = blocks_q[c] < blk_count_t'(cfg_q.min_blocks[c]);
    end
  end

  assign shared_hdr_free = shared_hdr_q < hdr_cap_q;
  assign shared_blk_free = shared_blk_q < blk_cap_q;

  // A read joins its list at once, so it is held back in the cycle a write commits and takes the
  // single append slot
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      logic   is_write;
      logic   hdr_ok;
      logic   blk_ok;
      class_t cls;
      cls = req_i[p].cls;
      is_write = req_i[p].dir == DirWrite;
      hdr_ok = (is_write && write_reserve_free[cls]) || class_reserve_free[cls] || shared_hdr_free;
      blk_ok = !is_write || (block_available && (block_reserve_free[cls] || shared_blk_free));
      enq_eligible[p] = req_valid_i[p] && !hold_enqueue && entry_available && hdr_ok && blk_ok &&
          (is_write || !commit_now);
    end
  end

  tl_rr_arb #(
      .N(NumPorts)
  ) u_enq_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (enq_eligible),
      .advance_i  (1'b1),
      .gnt_o      (enq_grant),
      .gnt_valid_o(enq_fire),
      .gnt_idx_o  (enq_port)
  );

  assign req_ready_o = enq_grant;
  assign enq_req = req_i[enq_port];
  assign enq_write = enq_req.dir == DirWrite;

  always_ff @(posedge clk_i) begin
    if (enq_fire && enq_write) begin
      block_class_q[alloc_block_o] <= enq_req.cls;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Occupancy and reservations
  // ---------------------------------------------------------------------------------------------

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
  logic pop_fire;

  assign pop_fire = pop_i.valid;

  // The grant's head copy serves the other listeners, we pop by class and direction
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_grant_head;
  assign unused_grant_head = ^pop_i.head;
  /* verilator lint_on UNUSEDSIGNAL */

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
      enq_c = enq_fire && (enq_req.cls == class_t'(c));
      enq_w = enq_c && enq_write;
      pop_c = pop_fire && (pop_i.cls == class_t'(c));
      pop_w = pop_c && (pop_i.dir == DirWrite);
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
      free_c = blk_free_push && (blk_free_cls == class_t'(c));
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
    hdr_total_d  = hdr_total_q + hdr_count_t'(enq_fire) - hdr_count_t'(pop_fire);
    blk_total_d  = blk_total_q + blk_count_t'(enq_fire && enq_write) - blk_count_t'(blk_free_push);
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

  // ---------------------------------------------------------------------------------------------
  // Header, summary and write data RAMs
  // ---------------------------------------------------------------------------------------------

  header_t header_wr;
  header_t header_rd;
  summary_t enq_summary;
  summary_t summary_rd;
  rq_entry_t pop_entry;
  logic [NumPorts-1:0] wdata_grant;
  logic wdata_fire;
  logic wdata_take;
  logic [PortWidth-1:0] wdata_port;
  rq_wdata_t wdata;
  logic [RqEntries-1:0] sparse_q;

  assign header_wr = '{block: alloc_block_o, port: port_t'(enq_port), req: enq_req};
  assign enq_summary = '{
          atomic: enq_req.atomic,
          port: port_t'(enq_port),
          id: enq_req.id,
          cost: enq_req.cost,
          lines_m1: enq_req.lines_m1
      };

  tl_ram_1r1w #(
      .Width($bits(header_t)),
      .Depth(RqEntries)
  ) u_header_ram (
      .clk_i    (clk_i),
      .wr_en_i  (enq_fire),
      .wr_addr_i(alloc_entry_o),
      .wr_data_i(header_wr),
      .rd_en_i  (pop_fire),
      .rd_addr_i(pop_entry),
      .rd_data_o(header_rd)
  );

  // Summaries of writes wait here for the commit
  tl_ram_1r1w #(
      .Width($bits(summary_t)),
      .Depth(RqEntries)
  ) u_summary_ram (
      .clk_i    (clk_i),
      .wr_en_i  (enq_fire && enq_write),
      .wr_addr_i(alloc_entry_o),
      .wr_data_i(enq_summary),
      .rd_en_i  (commit_now),
      .rd_addr_i(wdata.entry),
      .rd_data_o(summary_rd)
  );

  tl_rr_arb #(
      .N(NumPorts)
  ) u_wdata_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (wdata_valid_i),
      .advance_i  (1'b1),
      .gnt_o      (wdata_grant),
      .gnt_valid_o(wdata_fire),
      .gnt_idx_o  (wdata_port)
  );

  assign wdata_ready_o = cfg_valid_q ? wdata_grant : '0;
  assign wdata = wdata_i[wdata_port];
  assign wdata_take = wdata_fire && cfg_valid_q;
  assign commit_now = wdata_take && wdata.last;

  always_ff @(posedge clk_i) begin
    if (commit_now) begin
      sparse_q[wdata.entry] <= wdata.sparse;
    end
  end

  logic [DataAddrWidth-1:0] data_wr_addr;
  logic [DataAddrWidth-1:0] data_rd_addr;
  line_t data_rd;
  strb_t strb_rd;
  logic data_rd_valid_q;

  assign data_wr_addr = {wdata.block, wdata.line};
  assign data_rd_addr = {data_rd_block_i, data_rd_line_i};

  tl_ram_1r1w #(
      .Width(AxiDataWidth),
      .Depth(DataLines)
  ) u_data_ram (
      .clk_i    (clk_i),
      .wr_en_i  (wdata_take),
      .wr_addr_i(data_wr_addr),
      .wr_data_i(wdata.data),
      .rd_en_i  (data_rd_en_i),
      .rd_addr_i(data_rd_addr),
      .rd_data_o(data_rd)
  );

  tl_ram_1r1w #(
      .Width(AxiStrbWidth),
      .Depth(DataLines)
  ) u_strb_ram (
      .clk_i    (clk_i),
      .wr_en_i  (wdata_take),
      .wr_addr_i(data_wr_addr),
      .wr_data_i(wdata.strb),
      .rd_en_i  (data_rd_en_i),
      .rd_addr_i(data_rd_addr),
      .rd_data_o(strb_rd)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_rd_valid_q <= 1'b0;
    end else begin
      data_rd_valid_q <= data_rd_en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_rd_valid_q) begin
      data_rd_data_o <= data_rd;
      data_rd_strb_o <= strb_rd;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Append pipeline
  // ---------------------------------------------------------------------------------------------

  // Reads enter at enqueue and writes at commit. A write's summary is read back from the summary
  // RAM, so both kinds are delayed by two cycles to meet in one append slot.
  append_t append_in;
  logic append_from_ram;
  logic append1_from_ram_q;
  append_t append1_q;
  append_t append2_q;
  enq_seq_t seq_q;

  always_comb begin
    append_in = '0;
    append_from_ram = 1'b0;
    if (commit_now) begin
      append_in.valid = 1'b1;
      append_from_ram = 1'b1;
      append_in.entry = wdata.entry;
      append_in.list  = list_index(wdata.cls, DirWrite);
    end else if (enq_fire && !enq_write) begin
      append_in.valid   = 1'b1;
      append_in.entry   = alloc_entry_o;
      append_in.list    = list_index(enq_req.cls, DirRead);
      append_in.summary = enq_summary;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      append1_q          <= '0;
      append1_from_ram_q <= 1'b0;
      append2_q          <= '0;
      seq_q              <= '0;
    end else begin
      append1_q          <= append_in;
      append1_from_ram_q <= append_from_ram;
      append2_q          <= append1_q;
      if (append1_from_ram_q) begin
        append2_q.summary <= summary_rd;
      end
      if (append2_q.valid) begin
        seq_q <= seq_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Lists
  // ---------------------------------------------------------------------------------------------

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
  list_t pop_list;
  half_t pop_half;
  logic pop_single;
  half_t append_half;
  logic link_wr_en;
  rq_entry_t link_wr_addr;
  link_t link_wr;
  link_t link_rd;
  logic link_rd_en;

  assign pop_list = list_index(pop_i.cls, pop_i.dir);
  assign pop_half = {pop_list, deq_side_q[pop_list]};
  assign pop_entry = half_head_q[pop_half];
  assign pop_single = half_head_q[pop_half] == half_tail_q[pop_half];
  assign append_half = {append2_q.list, enq_side_q[append2_q.list]};
  assign link_rd_en = pop_fire && !pop_single;

  always_comb begin
    head_info_t append_info;
    half_busy_d = half_busy_q;
    half_fetch_d = half_fetch_q;
    half_head_d = half_head_q;
    half_info_d = half_info_q;
    half_tail_d = half_tail_q;
    enq_side_d = enq_side_q;
    deq_side_d = deq_side_q;
    link_wr_en = 1'b0;
    link_wr_addr = half_tail_q[append_half];
    append_info = '{summary: append2_q.summary, seq: seq_q};
    link_wr = '{next: append2_q.entry, info: append_info};

    // Head refill from the link RAM
    if (fetch_valid_q) begin
      half_fetch_d[fetch_half_q] = 1'b0;
      half_head_d[fetch_half_q]  = link_rd.next;
      half_info_d[fetch_half_q]  = link_rd.info;
    end

    // Pop
    if (pop_fire) begin
      deq_side_d[pop_list] = !deq_side_q[pop_list];
      if (pop_single) begin
        half_busy_d[pop_half] = 1'b0;
      end else begin
        half_fetch_d[pop_half] = 1'b1;
      end
    end

    // Append
    if (append2_q.valid) begin
      enq_side_d[append2_q.list] = !enq_side_q[append2_q.list];
      half_tail_d[append_half]   = append2_q.entry;
      if (!half_busy_q[append_half] || (pop_fire && pop_single && (pop_half == append_half))) begin
        half_busy_d[append_half] = 1'b1;
        half_head_d[append_half] = append2_q.entry;
        half_info_d[append_half] = append_info;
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
      .rd_addr_i(pop_entry),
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

  // ---------------------------------------------------------------------------------------------
  // Popped entries
  // ---------------------------------------------------------------------------------------------

  logic pop1_valid_q;
  rq_entry_t pop1_entry_q;
  logic pop2_valid_q;
  rq_pop_t pop2_q;

  assign hdr_free_push  = pop_fire;
  assign hdr_free_entry = pop_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop1_valid_q <= 1'b0;
      pop2_valid_q <= 1'b0;
    end else begin
      pop1_valid_q <= pop_fire;
      pop2_valid_q <= pop1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_fire) begin
      pop1_entry_q <= pop_entry;
    end
    if (pop1_valid_q) begin
      pop2_q <= '{
          entry: pop1_entry_q,
          block: header_rd.block,
          port: header_rd.port,
          req: header_rd.req,
          sparse: sparse_q[pop1_entry_q]
      };
    end
  end

  assign pop_valid_o = pop2_valid_q;
  assign pop_o = pop2_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Shadow state for the checks only
  logic [RqEntries-1:0] entry_held_q;
  logic [RqEntries-1:0] entry_linked_q;
  logic [RqBlocks-1:0] block_held_q;
  logic reserve_intact;
  logic shared_hdr_consistent;
  logic shared_blk_consistent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_held_q   <= '0;
      entry_linked_q <= '0;
      block_held_q   <= '0;
    end else begin
      if (pop_fire) begin
        entry_held_q[pop_entry]   <= 1'b0;
        entry_linked_q[pop_entry] <= 1'b0;
      end
      if (enq_fire) begin
        entry_held_q[alloc_entry_o] <= 1'b1;
      end
      if (append2_q.valid) begin
        entry_linked_q[append2_q.entry] <= 1'b1;
      end
      if (blk_free_push) begin
        block_held_q[blk_free_block] <= 1'b0;
      end
      if (enq_fire && enq_write) begin
        block_held_q[alloc_block_o] <= 1'b1;
      end
    end
  end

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

  // Every entry handed out so far is either held or back in the free list
  `TL_ASSERT(HdrFreeCount_A, hdr_free_count + hdr_total_q == hdr_fresh_q)
  `TL_ASSERT(BlkFreeCount_A, blk_free_count + blk_total_q == blk_fresh_q)
  `TL_ASSERT(HdrFreeNoOverflow_A, hdr_free_push |-> hdr_free_in_ready)
  `TL_ASSERT(BlkFreeNoOverflow_A, blk_free_push |-> blk_free_in_ready)
  `TL_ASSERT(AllocEntryFree_A, enq_fire |-> !entry_held_q[alloc_entry_o])
  `TL_ASSERT(AllocBlockFree_A, enq_fire && enq_write |-> !block_held_q[alloc_block_o])
  `TL_ASSERT(FreeBlockHeld_A, blk_free_push |-> block_held_q[blk_free_block])
  `TL_ASSERT(LinkOnce_A,
             append2_q.valid |-> entry_held_q[append2_q.entry] && !entry_linked_q[append2_q.entry])
  `TL_ASSERT(PopLinked_A, pop_fire |-> entry_linked_q[pop_entry])
  `TL_ASSERT(PopHeadValid_A, pop_fire |-> head_o[pop_i.cls][pop_i.dir].valid)
  `TL_ASSERT(NoPopWhileFetch_A, pop_fire |-> !half_fetch_q[pop_half])
  `TL_ASSERT(CommitAfterEnqueue_A, commit_now && enq_fire |-> alloc_entry_o != wdata.entry)
  `TL_ASSERT(SharedHdrWithinCap_A, shared_hdr_q <= hdr_cap_q)
  `TL_ASSERT(SharedBlkWithinCap_A, shared_blk_q <= blk_cap_q)
  `TL_ASSERT(SharedHdrConsistent_A, shared_hdr_consistent)
  `TL_ASSERT(SharedBlkConsistent_A, shared_blk_consistent)
  `TL_ASSERT(ReservationsIntact_A, reserve_intact)
  `TL_ASSERT(FlushFreeHeld_A, flush_free_valid_i && !flush_free_ready_o |=> flush_free_valid_i)
  `TL_ASSERT_KNOWN(HeadValidKnown_A, head_o[0][0].valid)

  for (genvar l = 0; l < NumLists; l++) begin : g_list_checks
    `TL_ASSERT(EmptyListSidesMatch_A,
               !half_busy_q[{l[ListWidth-1:0], deq_side_q[l]}] |-> enq_side_q[l] == deq_side_q[l])
    `TL_ASSERT(HeadNeverFetching_A, !half_fetch_q[{l[ListWidth-1:0], deq_side_q[l]}])
  end
`endif

endmodule
