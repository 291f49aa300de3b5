// Write data fetch of the flit packer. Admitted request messages wait in a short queue while
// their lines are read ahead from the request queue SRAM into a line ring, and a message moves
// on to the message queue once its last line read is issued. The strobes of a sparse write are
// gathered line by line into a queue entry of their own, and after a flush we drain the fetch
// queue and give back the blocks of the writes still in it.

`include "tl_assert.svh"

module tl_flit_pack_fetch
  import tl_pkg::*;
  import tl_flit_pack_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic link_flush_i,

    // Admitted request messages
    input  logic       in_valid_i,
    output logic       in_ready_o,
    input  req_entry_t in_i,
    output logic       waiting_o,

    // Write data from the request queue SRAM
    output logic        wdata_rd_en_o,
    output rq_block_t   wdata_rd_block_o,
    output line_index_t wdata_rd_line_o,
    input  line_t       wdata_rd_data_i,
    input  strb_t       wdata_rd_strb_i,
    output logic        block_free_valid_o,
    output rq_block_t   block_free_o,

    // Messages, lines and strobes to message assembly
    output logic        msg_valid_o,
    input  logic        msg_pop_i,
    output asm_entry_t  msg_o,
    output logic        line_valid_o,
    input  logic        line_pop_i,
    output line_t       line_o,
    output logic        strobe_valid_o,
    output block_strb_t strobe_o
);

  typedef struct packed {
    logic        data;
    logic        free;
    logic        first;
    logic        last;
    logic        strobes;
    line_index_t line;
    rq_block_t   block;
  } read_tag_t;

  // Queue and buffer sizes
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned PrefetchLines = 5;
  // Sixteen lines is the shallowest ring that leaves flip-flops for a register-file macro
  localparam int unsigned PrefetchRingDepth = 16;
  localparam int unsigned PrefetchCountWidth = $clog2(PrefetchRingDepth + 1);
  localparam int unsigned StrobeDepth = 2;
  localparam int unsigned StrobeCountWidth = $clog2(StrobeDepth + 1);
  localparam int unsigned InflightWidth = $clog2(WdataRdLatency + 1);

  // ---------------------------------------------------------------------
  // Fetch queue
  // ---------------------------------------------------------------------

  logic       fetch_in_ready;
  logic       fetch_valid;
  logic       fetch_out_ready;
  req_entry_t fetch_head;
  logic       draining_q;

  assign in_ready_o = !draining_q && fetch_in_ready;
  assign waiting_o  = fetch_valid && !draining_q;

  // The occupancy of this and the message queue is not needed, so count_o stays open
  /* verilator lint_off PINCONNECTEMPTY */
  tl_fifo #(
      .T    (req_entry_t),
      .Depth(QueueDepth)
  ) u_fetch_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (in_valid_i),
      .in_ready_o (fetch_in_ready),
      .in_data_i  (in_i),
      .out_valid_o(fetch_valid),
      .out_ready_i(fetch_out_ready),
      .out_data_o (fetch_head),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------
  // Write data prefetch
  // ---------------------------------------------------------------------

  line_index_t                          fetch_offset_q;
  logic                                 fetch_first;
  logic                                 fetch_last;
  logic                                 fetch_active;
  logic                                 fetch_read;
  logic                                 fetch_pass;
  logic                                 fetch_pop;
  logic                                 line_space;
  logic                                 strobe_ok;
  logic        [  StrobeCountWidth-1:0] sparse_pending_q;
  logic        [PrefetchCountWidth-1:0] line_count;
  logic        [     InflightWidth-1:0] inflight;
  read_tag_t                            read_pipe_q          [WdataRdLatency];
  read_tag_t                            read_new;
  read_tag_t                            read_out;
  logic                                 asm_in_ready;
  logic                                 drain_pop;
  logic                                 header_strobes_taken;

  always_comb begin
    inflight = '0;
    for (int unsigned i = 0; i < WdataRdLatency; i++) begin
      inflight = inflight + InflightWidth'(read_pipe_q[i].data);
    end
  end

  // A line popped in this cycle leaves room for the read issued now, which saves one line of
  // prefetch at the full write rate.
  assign line_space = (32'(line_count) + 32'(inflight)) < PrefetchLines + 32'(line_pop_i);
  assign fetch_first = (fetch_offset_q == '0);
  assign fetch_last = (line_count_t'(fetch_offset_q) + 1'b1 == fetch_head.lines);
  assign strobe_ok = !fetch_head.strobes || !fetch_first || (32'(sparse_pending_q) < StrobeDepth);
  assign fetch_active = fetch_valid && !draining_q && !link_flush_i;

  // A message without data passes straight on, the others after their last line read
  assign fetch_pass = fetch_active && (fetch_head.lines == '0) && asm_in_ready;
  assign fetch_read = fetch_active && (fetch_head.lines != '0) && line_space && strobe_ok &&
      (!fetch_last || asm_in_ready);
  assign fetch_pop = fetch_pass || (fetch_read && fetch_last);
  assign fetch_out_ready = fetch_pop || drain_pop;

  assign wdata_rd_en_o = fetch_read;
  assign wdata_rd_block_o = fetch_head.block;
  assign wdata_rd_line_o = fetch_head.hdr.addr[BlockOffsetWidth-1:LineOffsetWidth] + fetch_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_offset_q <= '0;
    end else if (link_flush_i || fetch_pop) begin
      fetch_offset_q <= '0;
    end else if (fetch_read) begin
      fetch_offset_q <= fetch_offset_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sparse_pending_q <= '0;
    end else if (link_flush_i) begin
      sparse_pending_q <= '0;
    end else begin
      sparse_pending_q <= sparse_pending_q
          + StrobeCountWidth'(fetch_read && fetch_first && fetch_head.strobes)
          - StrobeCountWidth'(header_strobes_taken);
    end
  end

  // Read tags travel beside the SRAM read. A flush kills their data but keeps the block free
  // of a last line, so every block still goes back exactly once.
  assign read_new.data = fetch_read;
  assign read_new.free = fetch_read && fetch_last;
  assign read_new.first = fetch_first;
  assign read_new.last = fetch_last;
  assign read_new.strobes = fetch_head.strobes;
  assign read_new.line = wdata_rd_line_o;
  assign read_new.block = fetch_head.block;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < WdataRdLatency; i++) begin
        read_pipe_q[i] <= '0;
      end
    end else begin
      read_pipe_q[0] <= read_new;
      for (int unsigned i = 1; i < WdataRdLatency; i++) begin
        read_pipe_q[i] <= read_pipe_q[i-1];
      end
      if (link_flush_i) begin
        for (int unsigned i = 1; i < WdataRdLatency; i++) begin
          read_pipe_q[i].data <= 1'b0;
        end
      end
    end
  end

  assign read_out = read_pipe_q[WdataRdLatency-1];

  logic read_land;
  logic ring_valid;
  logic ring_pop;
  logic [PrefetchCountWidth-1:0] ring_count;
  logic head_valid_q;

  assign read_land = read_out.data && !link_flush_i;

  // The ring's read data is the head line. A head taken in this cycle is replaced from the ring
  // in the same cycle, so one line per cycle keeps flowing.
  assign ring_pop  = ring_valid && (!head_valid_q || line_pop_i);

  tl_ring #(
      .Width($bits(line_t)),
      .Depth(PrefetchRingDepth)
  ) u_line_ring (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (link_flush_i),
      .push_i     (read_land),
      .push_data_i(wdata_rd_data_i),
      .pop_i      (ring_pop),
      .pop_data_o (line_o),
      .valid_o    (ring_valid),
      .count_o    (ring_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (link_flush_i) begin
      head_valid_q <= 1'b0;
    end else if (ring_pop) begin
      head_valid_q <= 1'b1;
    end else if (line_pop_i) begin
      head_valid_q <= 1'b0;
    end
  end

  assign line_valid_o = head_valid_q;
  assign line_count   = ring_count + PrefetchCountWidth'(head_valid_q);

  // Strobes of a sparse message, written line by line into its own queue entry. The entry at
  // the write pointer is always free while a message fills it, because sparse_pending_q counts
  // that message and stops the next one at StrobeDepth.
  localparam int unsigned StrobePtrWidth = (StrobeDepth > 1) ? $clog2(StrobeDepth) : 1;

  block_strb_t                        strobe_store_q    [StrobeDepth];
  logic        [  StrobePtrWidth-1:0] strobe_wr_ptr_q;
  logic        [  StrobePtrWidth-1:0] strobe_rd_ptr_q;
  logic        [StrobeCountWidth-1:0] strobe_count_q;
  block_strb_t                        strobe_entry_next;
  logic                               strobe_write;
  logic                               strobe_push;
  logic                               strobe_valid;

  assign strobe_write = read_land && read_out.strobes;
  assign strobe_push = strobe_write && read_out.last;
  assign strobe_valid = (strobe_count_q != '0);
  assign strobe_valid_o = strobe_valid;
  assign strobe_o = strobe_store_q[strobe_rd_ptr_q];

  always_comb begin
    strobe_entry_next = read_out.first ? '0 : strobe_store_q[strobe_wr_ptr_q];
    strobe_entry_next[{read_out.line, LineOffsetWidth'(0)}+:LineBytes] = wdata_rd_strb_i;
  end

  for (genvar e = 0; e < StrobeDepth; e++) begin : g_strobe_entry
    always_ff @(posedge clk_i) begin
      if (strobe_write && strobe_wr_ptr_q == StrobePtrWidth'(e)) begin
        strobe_store_q[e] <= strobe_entry_next;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_wr_ptr_q <= '0;
      strobe_rd_ptr_q <= '0;
      strobe_count_q  <= '0;
    end else if (link_flush_i) begin
      strobe_wr_ptr_q <= '0;
      strobe_rd_ptr_q <= '0;
      strobe_count_q  <= '0;
    end else begin
      if (strobe_push) begin
        strobe_wr_ptr_q <= (32'(strobe_wr_ptr_q) == StrobeDepth - 1) ? '0 : strobe_wr_ptr_q + 1'b1;
      end
      if (header_strobes_taken) begin
        strobe_rd_ptr_q <= (32'(strobe_rd_ptr_q) == StrobeDepth - 1) ? '0 : strobe_rd_ptr_q + 1'b1;
      end
      strobe_count_q <= strobe_count_q + StrobeCountWidth'(strobe_push)
          - StrobeCountWidth'(header_strobes_taken);
    end
  end

  // ---------------------------------------------------------------------
  // Block returns
  // ---------------------------------------------------------------------

  // After a flush we drain the fetch queue and give back the blocks of the writes still in it.
  // A partly read write is among them, because it leaves the queue only with its last read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      draining_q <= 1'b0;
    end else if (link_flush_i) begin
      draining_q <= 1'b1;
    end else if (!fetch_valid) begin
      draining_q <= 1'b0;
    end
  end

  assign drain_pop = draining_q && fetch_valid && !read_out.free;
  assign block_free_valid_o = read_out.free || (drain_pop && (fetch_head.lines != '0));
  assign block_free_o = read_out.free ? read_out.block : fetch_head.block;

  // ---------------------------------------------------------------------
  // Message queue
  // ---------------------------------------------------------------------

  asm_entry_t asm_entry;
  asm_entry_t asm_head;

  assign asm_entry.hdr = fetch_head.hdr;
  assign asm_entry.lines = fetch_head.lines;
  assign asm_entry.strobes = fetch_head.strobes;

  /* verilator lint_off PINCONNECTEMPTY */
  tl_fifo #(
      .T    (asm_entry_t),
      .Depth(QueueDepth)
  ) u_asm_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (link_flush_i),
      .in_valid_i (fetch_pop),
      .in_ready_o (asm_in_ready),
      .in_data_i  (asm_entry),
      .out_valid_o(msg_valid_o),
      .out_ready_i(msg_pop_i),
      .out_data_o (asm_head),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign msg_o = asm_head;
  assign header_strobes_taken = msg_pop_i && asm_head.strobes;

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------

  `TL_ASSERT(InHasRoom_A, in_valid_i |-> in_ready_o)
  `TL_ASSERT(MsgPopValid_A, msg_pop_i |-> msg_valid_o)
  `TL_ASSERT(ReqLineAvailable_A, line_pop_i |-> line_valid_o)
  `TL_ASSERT(PrefetchNoOverflow_A, 32'(line_count) + 32'(inflight) <= PrefetchLines)
  `TL_ASSERT_INIT(PrefetchFitsRing_A, PrefetchLines <= PrefetchRingDepth)
  `TL_ASSERT(StrobeQueueRoom_A, strobe_push |-> 32'(strobe_count_q) < StrobeDepth)
  `TL_ASSERT(StrobeQueuePop_A, header_strobes_taken |-> strobe_valid)
  `TL_ASSERT(StrobeQueueBound_A, strobe_count_q <= sparse_pending_q)
  `TL_ASSERT(StrobePendingBound_A, 32'(sparse_pending_q) <= StrobeDepth)
  `TL_ASSERT(OneBlockFree_A, !(read_out.free && drain_pop))
  `TL_ASSERT(NoReadWhileDraining_A, draining_q |-> !wdata_rd_en_o && !in_ready_o)

endmodule
