// Response arrival. A header looks up its tag in the first copy of the read tag table (or the
// write tag table), and in the next cycle the RAM output becomes the context of its response.
// Lines are not delayed, so the first line of a response may meet its context on the RAM output.
// Streamed and atomic lines go to their port, reserved lines go to free lines of the shared
// response buffer, and after a link flush a response cut off mid-way is completed with SLVERR.

`include "tl_assert.svh"

module tl_tracker_arrival
  import tl_pkg::*;
  import tl_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // From the unpacker
    input logic      rsp_hdr_valid_i,
    input rsp_hdr_t  rsp_hdr_i,
    input logic      rsp_line_valid_i,
    input rsp_line_t rsp_line_i,

    // Tag tables
    output logic        read_table_rd_en_o,
    output read_tag_t   read_table_rd_addr_o,
    input  read_info_t  read_table_rd_data_i,
    output logic        write_table_rd_en_o,
    output write_tag_t  write_table_rd_addr_o,
    input  write_info_t write_table_rd_data_i,

    // Chain events
    output logic       read_arrive_valid_o,
    output read_tag_t  read_arrive_tag_o,
    output logic       read_done_valid_o,
    output read_tag_t  read_done_tag_o,
    output logic       write_done_valid_o,
    output write_tag_t write_done_tag_o,
    output axi_resp_e  write_done_resp_o,

    // Line destinations
    output logic       [NumPorts-1:0] stream_push_o,
    output port_line_t                stream_entry_o,
    output logic       [NumPorts-1:0] drop_credit_o,
    output logic                      buf_wr_en_o,
    output buf_line_t                 buf_wr_addr_o,
    output line_t                     buf_wr_data_o,
    output logic                      map_wr_en_o,
    output read_tag_t                 map_wr_addr_o,
    output line_map_t                 map_wr_data_o,

    // Shared lines freed by the release engine
    input logic      line_return_valid_i,
    input buf_line_t line_return_i,

    // Flush
    input  logic       fill_i,
    output logic       context_active_o,
    input  logic       atomic_error_valid_i,
    input  write_tag_t atomic_error_tag_i,
    output logic       atomic_error_busy_o,

    // Credits
    output logic       rsp_credit_o,
    output logic [1:0] pending_headers_o,

    // Every response to the congestion controller, with the peer from the tag table
    input  peer_t  table_peer_i,
    output logic   rsp_valid_o,
    output class_t rsp_cls_o,
    output peer_t  rsp_peer_o,
    output logic   rsp_mark_o
);

  // The free line search runs over a power-of-two tree, and the leaves past the last line
  // never read as free
  localparam int unsigned TreeLeaves = 1 << RspBufLineWidth;

  typedef struct packed {
    logic        atomic;
    logic        stream;
    logic        store;
    read_tag_t   tag;
    port_t       port;
    axi_id_t     id;
    piece_t      piece;
    line_index_t lines_m1;
    axi_resp_e   resp;
  } context_t;

  // Header stage
  logic                              hdr1_valid_q;
  // The source node and reserved bits of a response are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  rsp_hdr_t                          hdr1_q;
  /* verilator lint_on UNUSEDSIGNAL */
  axi_resp_e                         hdr1_resp;
  logic                              ctx_load;
  context_t                          hdr1_ctx;

  // Response in progress
  logic                              ctx_active_q;
  context_t                          ctx_q;
  line_index_t                       ctx_count_q;
  buf_line_t   [LineSlotsPerTag-1:0] ctx_map_q;

  // Context of a line in this cycle
  context_t                          line_ctx;
  line_index_t                       line_count;
  buf_line_t   [LineSlotsPerTag-1:0] line_map;

  logic                              line_valid;
  line_t                             line_data;
  logic                              line_last;
  logic                              line_to_buffer;
  axi_resp_e                         line_resp;

  // Lines of the shared buffer in use
  logic        [    RspBufLines-1:0] line_busy_q;
  logic                              free_found;
  buf_line_t                         free_line;

  // Atomics with no response after a flush
  logic                              atomic_error1_q;

  // Header lookup. Write responses read their row only for the peer. After a flush the write
  // table port also serves the atomics that still owe an R line, which is safe because no
  // response arrives then.
  assign read_table_rd_en_o = rsp_hdr_valid_i && rsp_hdr_i.op == MsgReadRsp;
  assign read_table_rd_addr_o = read_tag_t'(rsp_hdr_i.tag);
  assign write_table_rd_en_o = (rsp_hdr_valid_i && rsp_hdr_i.op != MsgReadRsp) ||
      atomic_error_valid_i;
  assign write_table_rd_addr_o = atomic_error_valid_i ? atomic_error_tag_i :
      write_tag_t'(rsp_hdr_i.tag);

  // The table read of an atomic that owes its R line gives its data in the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      atomic_error1_q <= 1'b0;
    end else begin
      atomic_error1_q <= atomic_error_valid_i;
    end
  end

  assign atomic_error_busy_o = atomic_error1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr1_valid_q <= 1'b0;
    end else begin
      hdr1_valid_q <= rsp_hdr_valid_i;
    end
  end

  // Header payload carries no reset
  always_ff @(posedge clk_i) begin
    if (rsp_hdr_valid_i) begin
      hdr1_q <= rsp_hdr_i;
    end
  end

  assign pending_headers_o = {1'b0, hdr1_valid_q};

  // Poisoned responses report SLVERR unless the target saw DECERR
  always_comb begin
    hdr1_resp = RespOkay;
    if (hdr1_q.poison) begin
      hdr1_resp = (hdr1_q.resp == RespDecerr) ? RespDecerr : RespSlverr;
    end
  end

  // Header events
  assign read_arrive_valid_o = hdr1_valid_q && hdr1_q.op == MsgReadRsp;
  assign read_arrive_tag_o = read_tag_t'(hdr1_q.tag);
  assign write_done_valid_o = hdr1_valid_q && hdr1_q.op != MsgReadRsp;
  assign write_done_tag_o = write_tag_t'(hdr1_q.tag);
  assign write_done_resp_o = hdr1_resp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_credit_o <= 1'b0;
    end else begin
      rsp_credit_o <= hdr1_valid_q;
    end
  end

  // Response event. The peer comes from the tag table and not from the source node, which
  // a switch can rewrite.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= 1'b0;
      rsp_cls_o   <= '0;
      rsp_peer_o  <= '0;
      rsp_mark_o  <= 1'b0;
    end else begin
      rsp_valid_o <= hdr1_valid_q;
      if (hdr1_valid_q) begin
        rsp_cls_o  <= hdr1_q.cls;
        rsp_peer_o <= table_peer_i;
        rsp_mark_o <= hdr1_q.cmark;
      end
    end
  end

  // Context of the header in stage 1, from the table RAM outputs
  assign ctx_load = hdr1_valid_q && hdr1_q.op != MsgWriteRsp;

  always_comb begin
    hdr1_ctx.tag  = read_tag_t'(hdr1_q.tag);
    hdr1_ctx.resp = hdr1_resp;
    if (hdr1_q.op == MsgAtomicRsp) begin
      hdr1_ctx.atomic   = 1'b1;
      hdr1_ctx.stream   = 1'b0;
      hdr1_ctx.store    = write_table_rd_data_i.store;
      hdr1_ctx.port     = write_table_rd_data_i.port;
      hdr1_ctx.id       = write_table_rd_data_i.id;
      hdr1_ctx.piece    = write_table_rd_data_i.piece;
      hdr1_ctx.lines_m1 = '0;
    end else begin
      hdr1_ctx.atomic   = 1'b0;
      hdr1_ctx.stream   = read_table_rd_data_i.stream;
      hdr1_ctx.store    = 1'b0;
      hdr1_ctx.port     = read_table_rd_data_i.port;
      hdr1_ctx.id       = read_table_rd_data_i.id;
      hdr1_ctx.piece    = read_table_rd_data_i.piece;
      hdr1_ctx.lines_m1 = read_table_rd_data_i.lines_m1;
    end
  end

  // Lines of the response before have all passed when a header reaches stage 1, so a line in
  // that cycle is the first one of the new response
  assign line_ctx = ctx_load ? hdr1_ctx : ctx_q;
  assign line_count = ctx_load ? '0 : ctx_count_q;
  assign line_map = ctx_load ? '0 : ctx_map_q;

  // Lines: real ones, or after a flush the missing rest of a cut-off response
  assign line_valid = rsp_line_valid_i || (fill_i && ctx_active_q);
  assign line_data = rsp_line_valid_i ? rsp_line_i.data : '0;
  assign line_last = line_count == line_ctx.lines_m1;
  assign line_resp = rsp_line_valid_i ? line_ctx.resp : RespSlverr;
  assign line_to_buffer = line_valid && !line_ctx.atomic && !line_ctx.stream;
  assign context_active_o = ctx_active_q;

  always_comb begin
    stream_entry_o = '0;
    if (atomic_error1_q) begin
      stream_entry_o.line.id = write_table_rd_data_i.id;
      stream_entry_o.line.resp = RespSlverr;
      stream_entry_o.line.piece = write_table_rd_data_i.piece;
      stream_entry_o.line.line_last = 1'b1;
      stream_entry_o.line.atomic = 1'b1;
    end else begin
      stream_entry_o.line.id = line_ctx.id;
      stream_entry_o.line.data = line_data;
      stream_entry_o.line.resp = line_resp;
      stream_entry_o.line.piece = line_ctx.piece;
      stream_entry_o.line.line_last = line_last;
      stream_entry_o.line.atomic = line_ctx.atomic;
      stream_entry_o.tag = line_ctx.tag;
      stream_entry_o.retire = line_last && !line_ctx.atomic;
    end
  end

  always_comb begin
    stream_push_o = '0;
    drop_credit_o = '0;
    if (atomic_error1_q) begin
      stream_push_o[write_table_rd_data_i.port] = 1'b1;
    end else if (line_valid && (line_ctx.stream || line_ctx.atomic)) begin
      if (line_ctx.atomic && line_ctx.store) begin
        drop_credit_o[line_ctx.port] = 1'b1;
      end else begin
        stream_push_o[line_ctx.port] = 1'b1;
      end
    end
  end

  assign buf_wr_en_o   = line_to_buffer;
  assign buf_wr_addr_o = free_line;
  assign buf_wr_data_o = line_data;

  always_comb begin
    map_wr_data_o = '0;
    map_wr_data_o.lines = line_map;
    map_wr_data_o.lines[line_count] = free_line;
    map_wr_data_o.resp = line_resp;
  end

  assign map_wr_en_o = line_to_buffer && line_last;
  assign map_wr_addr_o = line_ctx.tag;
  assign read_done_valid_o = map_wr_en_o;
  assign read_done_tag_o = line_ctx.tag;

  // Context
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_active_q <= 1'b0;
      ctx_q        <= '{resp: RespOkay, default: '0};
      ctx_count_q  <= '0;
      ctx_map_q    <= '0;
    end else begin
      if (ctx_load) begin
        ctx_active_q <= 1'b1;
        ctx_q        <= hdr1_ctx;
        ctx_count_q  <= '0;
      end

      if (line_valid) begin
        ctx_count_q <= line_count + 1'b1;
        if (line_to_buffer) begin
          ctx_map_q[line_count] <= free_line;
        end
        if (!rsp_line_valid_i) begin
          ctx_q.resp <= RespSlverr;
        end
        if (line_last) begin
          ctx_active_q <= 1'b0;
        end
      end
    end
  end

  // Lowest free line. The reservation made at grant time guarantees one. We search it as a
  // binary tree because a linear scan over all lines is too slow for one cycle.
  always_comb begin
    logic [TreeLeaves-1:0] tree_found[RspBufLineWidth+1];
    buf_line_t tree_index[RspBufLineWidth+1][TreeLeaves];
    tree_found = '{default: '0};
    tree_index = '{default: '0};
    tree_found[0][RspBufLines-1:0] = ~line_busy_q;
    for (int unsigned level = 1; level <= RspBufLineWidth; level++) begin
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
    free_found = tree_found[RspBufLineWidth][0];
    free_line  = tree_index[RspBufLineWidth][0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_busy_q <= '0;
    end else begin
      if (line_return_valid_i) begin
        line_busy_q[line_return_i] <= 1'b0;
      end
      if (line_to_buffer) begin
        line_busy_q[free_line] <= 1'b1;
      end
    end
  end

  `TL_ASSERT(KnownOpcode_A,
             hdr1_valid_q |-> hdr1_q.op inside {MsgReadRsp, MsgWriteRsp, MsgAtomicRsp})
  `TL_ASSERT(LineHasContext_A, rsp_line_valid_i |-> ctx_active_q || ctx_load)
  `TL_ASSERT(LastLineMatches_A, rsp_line_valid_i |-> rsp_line_i.last == line_last)
  `TL_ASSERT(NoHeaderMidResponse_A, ctx_load |-> !ctx_active_q)
  `TL_ASSERT(LinesMatchRequest_A,
             read_arrive_valid_o |-> hdr1_q.lines_m1 == read_table_rd_data_i.lines_m1)
  `TL_ASSERT(FreeLineAvailable_A, line_to_buffer |-> free_found)
  `TL_ASSERT(ReturnBusyLine_A, line_return_valid_i |-> line_busy_q[line_return_i])
  `TL_ASSERT(NoFillWithLines_A, fill_i |-> !rsp_line_valid_i && !ctx_load)
  `TL_ASSERT(AtomicErrorAlone_A,
             atomic_error_valid_i |-> !rsp_hdr_valid_i && !hdr1_valid_q && !line_valid)
  `TL_ASSERT(AtomicErrorNotStore_A, atomic_error1_q |-> !write_table_rd_data_i.store)

  // The table outputs used in stage 1 come from the read of the cycle before, for this tag
  `TL_ASSERT(ReadContextFresh_A, hdr1_valid_q && hdr1_q.op == MsgReadRsp |-> $past
                                 (read_table_rd_en_o) && $past(read_table_rd_addr_o)
                                 == read_tag_t'(hdr1_q.tag))
  `TL_ASSERT(WriteContextFresh_A, hdr1_valid_q && hdr1_q.op != MsgReadRsp |-> $past
                                  (write_table_rd_en_o) && $past(write_table_rd_addr_o)
                                  == write_tag_t'(hdr1_q.tag))
  `TL_ASSERT(AtomicErrorFresh_A, atomic_error1_q |-> $past(write_table_rd_en_o) && !$past
                                 (rsp_hdr_valid_i))

endmodule
