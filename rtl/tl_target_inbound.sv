// Inbound request queue of the target: the request VC buffer. Headers go into a RAM FIFO as
// they arrive and data lines into a circular line buffer with strobes. A write claims its
// lines when the engine issues its AW, and the W streamer then reads them out in AW order.
// Free space is returned to the peer as credits, one header or line per pulse.

`include "tl_assert.svh"

module tl_target_inbound
  import tl_pkg::*;
  import tl_target_pkg::*;
(
    input logic  clk_i,
    input logic  rst_ni,
    input node_t node_id_i,
    input logic  link_flush_i,

    // Request VC from the unpacker
    input logic      req_hdr_valid_i,
    input req_hdr_t  req_hdr_i,
    input logic      req_line_valid_i,
    input req_line_t req_line_i,

    // Credits and occupancy
    output logic      req_hdr_credit_o,
    output logic      req_data_credit_o,
    output credit_t   req_hdr_free_o,
    output credit_t   req_data_free_o,
    output data_ptr_t data_used_o,

    // Oldest request to the engine
    output logic       head_valid_o,
    input  logic       head_pop_i,
    output tgt_entry_t head_o,

    // Lines received and not yet claimed by an issued write
    output data_ptr_t data_avail_o,

    // Line claim at AW issue
    output logic        claim_ready_o,
    input  logic        claim_i,
    input  line_index_t claim_lines_m1_i,

    // W channel
    output logic  m_wvalid_o,
    input  logic  m_wready_i,
    output line_t m_wdata_o,
    output strb_t m_wstrb_o,
    output logic  m_wlast_o
);

  localparam int unsigned EntryWidth = $bits(tgt_entry_t);
  localparam int unsigned BufferWidth = AxiDataWidth + AxiStrbWidth;
  localparam int unsigned ClaimDepth = 4;
  localparam int unsigned WOutDepth = 3;
  localparam int unsigned WOutCountWidth = $clog2(WOutDepth + 1);
  localparam int unsigned HdrCountWidth = $clog2(TgtHdrEntries + 1);

  // ---------------------------------------------------------------------
  // Arrival
  // ---------------------------------------------------------------------

  logic        hdr_in;
  logic        line_in;
  line_count_t lines_left_q;
  line_count_t lines_left_d;
  logic        drop_lines_q;
  logic        drop_lines_d;
  tgt_entry_t  arriving;
  logic        store_line;
  logic        drop_line;
  line_count_t message_lines;

  // Messages that arrive while the link is flushed belong to the old link
  assign hdr_in  = req_hdr_valid_i && !link_flush_i;
  assign line_in = req_line_valid_i && !link_flush_i;

  always_comb begin
    arriving.node_error = (req_hdr_i.dst_node != node_id_i);
    arriving.ce = req_hdr_i.ce;
    unique case (req_hdr_i.op)
      MsgWrite:  arriving.kind = KindWrite;
      MsgAtomic: arriving.kind = KindAtomic;
      default:   arriving.kind = KindRead;
    endcase
    arriving.tag = req_hdr_i.tag;
    arriving.cls = req_hdr_i.cls;
    arriving.addr = req_hdr_i.addr;
    arriving.lines_m1 = (arriving.kind == KindAtomic) ? '0 : req_hdr_i.lines_m1;
    arriving.size = req_hdr_i.size;
    arriving.atop = req_hdr_i.atop;
    arriving.prot = req_hdr_i.prot;
    arriving.write_id = block_write_id(req_hdr_i.addr);
  end

  // Strobes already arrive per line, and the source node plays no part at the target
  logic unused_hdr_fields;
  assign unused_hdr_fields = ^{req_hdr_i.reserved, req_hdr_i.bytes_m1, req_hdr_i.src_node,
                               req_hdr_i.sparse};

  assign message_lines = (arriving.kind == KindRead) ? '0 :
      line_count_t'(arriving.lines_m1) + line_count_t'(1);

  assign store_line = line_in && !drop_lines_q;
  assign drop_line = line_in && drop_lines_q;

  always_comb begin
    lines_left_d = lines_left_q;
    drop_lines_d = drop_lines_q;
    if (line_in) begin
      lines_left_d = lines_left_q - line_count_t'(1);
    end
    if (hdr_in) begin
      lines_left_d = message_lines;
      drop_lines_d = arriving.node_error;
    end
    if (link_flush_i) begin
      lines_left_d = '0;
      drop_lines_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lines_left_q <= '0;
      drop_lines_q <= 1'b0;
    end else begin
      lines_left_q <= lines_left_d;
      drop_lines_q <= drop_lines_d;
    end
  end

  // ---------------------------------------------------------------------
  // Header FIFO
  // ---------------------------------------------------------------------

  logic                     hdr_push_ready;
  logic [   EntryWidth-1:0] head_bits;
  logic [HdrCountWidth-1:0] hdr_count;
  logic                     hdr_credit_q;

  tl_fifo_ram #(
      .Width(EntryWidth),
      .Depth(TgtHdrEntries)
  ) u_hdr_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (link_flush_i),
      .in_valid_i (hdr_in),
      .in_ready_o (hdr_push_ready),
      .in_data_i  (arriving),
      .out_valid_o(head_valid_o),
      .out_ready_i(head_pop_i),
      .out_data_o (head_bits),
      .count_o    (hdr_count)
  );

  assign head_o = tgt_entry_t'(head_bits);

  // Popped entries leave the count a cycle before their pulse
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_credit_q <= 1'b0;
    end else begin
      hdr_credit_q <= head_pop_i && head_valid_o && !link_flush_i;
    end
  end

  assign req_hdr_credit_o = hdr_credit_q;
  // Free space leaves out the credit pulsed in this cycle, which the packer counts on its own
  assign req_hdr_free_o = credit_t'(TgtHdrEntries) - credit_t'(hdr_count) - credit_t'(hdr_credit_q);

  // ---------------------------------------------------------------------
  // Line buffer
  // ---------------------------------------------------------------------

  data_ptr_t                   wr_ptr_q;
  data_ptr_t                   claim_ptr_q;
  data_ptr_t                   rd_ptr_q;
  data_ptr_t                   data_used;
  logic                        buffer_read;
  logic      [BufferWidth-1:0] buffer_rd_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q    <= '0;
      claim_ptr_q <= '0;
    end else begin
      if (claim_i) begin
        claim_ptr_q <= claim_ptr_q + data_ptr_t'(claim_lines_m1_i) + data_ptr_t'(1);
      end
      // Lines of requests still in the queue go with them
      if (link_flush_i) begin
        wr_ptr_q <= claim_ptr_q;
      end else if (store_line) begin
        wr_ptr_q <= wr_ptr_q + data_ptr_t'(1);
      end
    end
  end

  assign data_used = wr_ptr_q - rd_ptr_q;
  assign data_used_o = data_used;
  assign data_avail_o = wr_ptr_q - claim_ptr_q;

  tl_ram_1r1w #(
      .Width(BufferWidth),
      .Depth(TgtDataLines)
  ) u_line_buffer (
      .clk_i    (clk_i),
      .wr_en_i  (store_line),
      .wr_addr_i(wr_ptr_q[TgtDataLineWidth-1:0]),
      .wr_data_i({req_line_i.strb, req_line_i.data}),
      .rd_en_i  (buffer_read),
      .rd_addr_i(rd_ptr_q[TgtDataLineWidth-1:0]),
      .rd_data_o(buffer_rd_data)
  );

  // ---------------------------------------------------------------------
  // W streamer
  // ---------------------------------------------------------------------

  logic                                   claim_fifo_valid;
  line_index_t                            claim_fifo_lines_m1;
  line_index_t                            w_line_q;
  logic                                   w_read_last;
  logic                                   read_pending_q;
  logic                                   read_last_q;
  logic                                   w_out_ready;
  logic        [      WOutCountWidth-1:0] w_out_count;
  tgt_w_t                                 w_out;
  tgt_w_t                                 w_read;
  logic        [$clog2(ClaimDepth+1)-1:0] unused_claim_count;

  tl_fifo #(
      .T    (line_index_t),
      .Depth(ClaimDepth)
  ) u_claim_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (claim_i),
      .in_ready_o (claim_ready_o),
      .in_data_i  (claim_lines_m1_i),
      .out_valid_o(claim_fifo_valid),
      .out_ready_i(buffer_read && w_read_last),
      .out_data_o (claim_fifo_lines_m1),
      .count_o    (unused_claim_count)
  );

  // One read in flight at most, counted against the room in the output FIFO
  assign buffer_read = claim_fifo_valid &&
      (WOutCountWidth'(w_out_count) + WOutCountWidth'(read_pending_q) <
       WOutCountWidth'(WOutDepth));
  assign w_read_last = (w_line_q == claim_fifo_lines_m1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q       <= '0;
      w_line_q       <= '0;
      read_pending_q <= 1'b0;
      read_last_q    <= 1'b0;
    end else begin
      read_pending_q <= buffer_read;
      if (buffer_read) begin
        rd_ptr_q    <= rd_ptr_q + data_ptr_t'(1);
        w_line_q    <= w_read_last ? '0 : w_line_q + line_index_t'(1);
        read_last_q <= w_read_last;
      end
    end
  end

  assign w_read.data = buffer_rd_data[AxiDataWidth-1:0];
  assign w_read.strb = buffer_rd_data[BufferWidth-1:AxiDataWidth];
  assign w_read.last = read_last_q;

  tl_fifo #(
      .T    (tgt_w_t),
      .Depth(WOutDepth)
  ) u_w_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_pending_q),
      .in_ready_o (w_out_ready),
      .in_data_i  (w_read),
      .out_valid_o(m_wvalid_o),
      .out_ready_i(m_wready_i),
      .out_data_o (w_out),
      .count_o    (w_out_count)
  );

  assign m_wdata_o = w_out.data;
  assign m_wstrb_o = w_out.strb;
  assign m_wlast_o = w_out.last;

  // ---------------------------------------------------------------------
  // Data credits
  // ---------------------------------------------------------------------

  // Lines leave the buffer by a W read and are dropped at arrival for a node error, both in
  // one cycle at times, so the pulses queue in a small count.
  data_ptr_t pending_q;
  data_ptr_t pending_d;
  logic      data_credit;

  assign data_credit = (pending_q != '0);

  always_comb begin
    pending_d = pending_q - data_ptr_t'(data_credit);
    pending_d = pending_d + data_ptr_t'(buffer_read) + data_ptr_t'(drop_line);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_d;
    end
  end

  assign req_data_credit_o = data_credit;
  assign req_data_free_o   = credit_t'(TgtDataLines) - credit_t'(data_used) - credit_t'(pending_q);

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------

  `TL_ASSERT(HeaderNeverRefused_A, hdr_in |-> hdr_push_ready)
  `TL_ASSERT(HeaderBetweenMessages_A,
             hdr_in |-> lines_left_q == '0 || (line_in && lines_left_q == line_count_t'(1)))
  `TL_ASSERT(LineExpected_A, line_in |-> lines_left_q != '0)
  `TL_ASSERT(LineLastMatches_A, line_in |-> req_line_i.last == (lines_left_q == line_count_t'(1)))
  `TL_ASSERT(ValidOpcode_A, hdr_in |-> req_hdr_i.op inside {MsgRead, MsgWrite, MsgAtomic})
  `TL_ASSERT(BufferNeverOverrun_A, store_line |-> data_used < data_ptr_t'(TgtDataLines))
  `TL_ASSERT(ClaimCovered_A, claim_i |-> data_avail_o > data_ptr_t'(claim_lines_m1_i))
  `TL_ASSERT(ClaimRoom_A, claim_i |-> claim_ready_o)
  `TL_ASSERT(NoClaimInFlush_A, !(claim_i && link_flush_i))
  `TL_ASSERT(ReadClaimed_A, buffer_read |-> claim_ptr_q != rd_ptr_q)
  `TL_ASSERT(WOutNeverRefused_A, read_pending_q |-> w_out_ready)
  `TL_ASSERT(
      PointersOrdered_A,
      data_ptr_t'(wr_ptr_q - claim_ptr_q) <= data_used && data_used <= data_ptr_t'(TgtDataLines))

endmodule
