// Target engine: performs the peer's requests on local memory through the AXI5 master. Requests
// leave the inbound queue in arrival order, one per cycle, and each takes one of 64
// outstanding slots. Reads and atomics use the slot as their AXI ID; writes use 64 plus a hash
// of their 256-byte block, so same-block writes stay in order in memory, and their B responses
// find the slot through a linked FIFO per write ID. An atomic that returns data parks its R
// data in a small RAM and is answered once both R and B are in, with the worse response code.

`include "tl_assert.svh"

module tl_target
  import tl_pkg::*;
  import tl_target_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input cfg_tgt_t cfg_i,
    input logic     link_flush_i,

    // Request VC from the unpacker, never stalled
    input logic      req_hdr_valid_i,
    input req_hdr_t  req_hdr_i,
    input logic      req_line_valid_i,
    input req_line_t req_line_i,

    // Credit returns and free space
    output logic    req_hdr_credit_o,
    output logic    req_data_credit_o,
    output credit_t req_hdr_free_o,
    output credit_t req_data_free_o,

    // Response VC to the packer
    output logic     rsp_msg_valid_o,
    input  logic     rsp_msg_ready_i,
    output rsp_hdr_t rsp_msg_o,
    output logic     rsp_data_valid_o,
    input  logic     rsp_data_ready_i,
    output line_t    rsp_data_o,

    // AXI5 master
    output logic                          m_awvalid_o,
    input  logic                          m_awready_i,
    output logic      [   MstIdWidth-1:0] m_awid_o,
    output addr_t                         m_awaddr_o,
    output axi_len_t                      m_awlen_o,
    output axi_size_t                     m_awsize_o,
    output logic      [AxiBurstWidth-1:0] m_awburst_o,
    output axi_prot_t                     m_awprot_o,
    output axi_atop_t                     m_awatop_o,
    output logic                          m_wvalid_o,
    input  logic                          m_wready_i,
    output line_t                         m_wdata_o,
    output strb_t                         m_wstrb_o,
    output logic                          m_wlast_o,
    input  logic                          m_bvalid_i,
    output logic                          m_bready_o,
    input  logic      [   MstIdWidth-1:0] m_bid_i,
    input  logic      [ AxiRespWidth-1:0] m_bresp_i,
    output logic                          m_arvalid_o,
    input  logic                          m_arready_i,
    output logic      [   MstIdWidth-1:0] m_arid_o,
    output addr_t                         m_araddr_o,
    output axi_len_t                      m_arlen_o,
    output axi_size_t                     m_arsize_o,
    output logic      [AxiBurstWidth-1:0] m_arburst_o,
    output axi_prot_t                     m_arprot_o,
    input  logic                          m_rvalid_i,
    output logic                          m_rready_o,
    input  logic      [   MstIdWidth-1:0] m_rid_i,
    input  line_t                         m_rdata_i,
    input  logic      [ AxiRespWidth-1:0] m_rresp_i,
    input  logic                          m_rlast_i,

    output tgt_status_t status_o
);

  localparam int unsigned SlotCountWidth = MstSlotWidth + 1;
  localparam axi_size_t LineSize = axi_size_t'(LineOffsetWidth);
  localparam mst_id_t WriteIdBase = mst_id_t'(MstSlots);

  typedef logic [SlotCountWidth-1:0] slot_count_t;

  // Response arbitration requesters
  localparam int unsigned NumSrc = 4;
  localparam int unsigned SrcWidth = $clog2(NumSrc);
  localparam logic [SrcWidth-1:0] SrcR = 0;
  localparam logic [SrcWidth-1:0] SrcB = 1;
  localparam logic [SrcWidth-1:0] SrcNode = 2;
  localparam logic [SrcWidth-1:0] SrcAtomic = 3;

  // ---------------------------------------------------------------------
  // Inbound queue
  // ---------------------------------------------------------------------

  logic       head_valid;
  logic       head_pop;
  tgt_entry_t head;
  data_ptr_t  data_used;
  data_ptr_t  data_avail;
  logic       claim_ready;
  logic       claim;

  tl_target_inbound u_inbound (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .node_id_i        (cfg_i.node_id),
      .link_flush_i     (link_flush_i),
      .req_hdr_valid_i  (req_hdr_valid_i),
      .req_hdr_i        (req_hdr_i),
      .req_line_valid_i (req_line_valid_i),
      .req_line_i       (req_line_i),
      .req_hdr_credit_o (req_hdr_credit_o),
      .req_data_credit_o(req_data_credit_o),
      .req_hdr_free_o   (req_hdr_free_o),
      .req_data_free_o  (req_data_free_o),
      .data_used_o      (data_used),
      .head_valid_o     (head_valid),
      .head_pop_i       (head_pop),
      .head_o           (head),
      .data_avail_o     (data_avail),
      .claim_ready_o    (claim_ready),
      .claim_i          (claim),
      .claim_lines_m1_i (head.lines_m1),
      .m_wvalid_o       (m_wvalid_o),
      .m_wready_i       (m_wready_i),
      .m_wdata_o        (m_wdata_o),
      .m_wstrb_o        (m_wstrb_o),
      .m_wlast_o        (m_wlast_o)
  );

  // ---------------------------------------------------------------------
  // Slot table
  // ---------------------------------------------------------------------

  logic                [MstSlots-1:0]                   slot_free_q;
  logic                [MstSlots-1:0]                   slot_r_done_q;
  logic                [MstSlots-1:0]                   slot_b_done_q;
  logic                [MstSlots-1:0]                   slot_drop_q;
  req_kind_e           [MstSlots-1:0]                   slot_kind_q;
  logic                [MstSlots-1:0]                   slot_load_q;
  tag_t                [MstSlots-1:0]                   slot_tag_q;
  class_t              [MstSlots-1:0]                   slot_cls_q;
  line_index_t         [MstSlots-1:0]                   slot_lines_m1_q;
  logic                [MstSlots-1:0]                   slot_cmark_q;
  write_id_t           [MstSlots-1:0]                   slot_write_id_q;
  atomic_chunk_index_t [MstSlots-1:0]                   slot_chunk_q;
  logic                [MstSlots-1:0][AxiRespWidth-1:0] slot_code_q;
  slot_count_t                                          outstanding_q;

  // Lowest free slot
  logic                                                 slot_available;
  mst_slot_t                                            alloc_slot;

  always_comb begin
    slot_available = 1'b0;
    alloc_slot = '0;
    for (int s = MstSlots - 1; s >= 0; s--) begin
      if (slot_free_q[s]) begin
        slot_available = 1'b1;
        alloc_slot = mst_slot_t'(s);
      end
    end
  end

  // ---------------------------------------------------------------------
  // Block hazards and write-ID lists
  // ---------------------------------------------------------------------

  logic        [MstWriteIds-1:0] write_busy_q;
  mst_slot_t   [MstWriteIds-1:0] list_head_q;
  mst_slot_t   [MstWriteIds-1:0] list_tail_q;
  mst_slot_t   [   MstSlots-1:0] list_next_q;
  slot_count_t [MstWriteIds-1:0] atomic_count_q;
  logic        [MstWriteIds-1:0] atomic_busy;

  for (genvar h = 0; h < MstWriteIds; h++) begin : g_atomic_busy
    assign atomic_busy[h] = (atomic_count_q[h] != '0);
  end

  // ---------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------

  logic    ar_ready;
  logic    aw_ready;
  logic    ar_push;
  logic    aw_push;
  tgt_ax_t ar_request;
  tgt_ax_t aw_request;
  logic    head_atomic_store;
  logic    data_ready;
  logic    issue_read;
  logic    issue_write;
  logic    issue_atomic;
  logic    issue_node_error;
  logic    issue_slot;
  logic    node_grant;
  logic    mark;

  assign head_atomic_store = (head.atop[5:4] == AtopStore);
  assign data_ready = (data_avail > data_ptr_t'(head.lines_m1));
  assign mark = (data_used >= cfg_i.cong_data_threshold) ||
      (outstanding_q >= cfg_i.cong_outstanding_threshold);

  // Nothing leaves the queue in the flush cycle, because the flush drops the whole queue
  always_comb begin
    issue_read = 1'b0;
    issue_write = 1'b0;
    issue_atomic = 1'b0;
    issue_node_error = 1'b0;
    if (head_valid && !link_flush_i) begin
      if (head.node_error) begin
        issue_node_error = node_grant;
      end else begin
        unique case (head.kind)
          KindRead: issue_read = slot_available && ar_ready;
          KindWrite:
          issue_write = slot_available && aw_ready && claim_ready && data_ready &&
              !atomic_busy[head.write_id];
          default:
          issue_atomic = slot_available && aw_ready && claim_ready && data_ready &&
              !atomic_busy[head.write_id] && !write_busy_q[head.write_id];
        endcase
      end
    end
  end

  assign issue_slot = issue_read || issue_write || issue_atomic;
  assign head_pop = issue_slot || issue_node_error;
  assign claim = issue_write || issue_atomic;
  assign ar_push = issue_read;
  assign aw_push = issue_write || issue_atomic;

  always_comb begin
    ar_request      = '0;
    ar_request.id   = mst_id_t'(alloc_slot);
    ar_request.addr = head.addr;
    ar_request.len  = axi_len_t'(head.lines_m1);
    ar_request.size = LineSize;
    ar_request.prot = head.prot;

    aw_request      = '0;
    aw_request.addr = head.addr;
    aw_request.prot = head.prot;
    if (head.kind == KindAtomic) begin
      aw_request.id   = mst_id_t'(alloc_slot);
      aw_request.len  = '0;
      aw_request.size = head.size;
      aw_request.atop = head.atop;
    end else begin
      aw_request.id   = WriteIdBase | mst_id_t'(head.write_id);
      aw_request.len  = axi_len_t'(head.lines_m1);
      aw_request.size = LineSize;
    end
  end

  // ---------------------------------------------------------------------
  // AR and AW
  // ---------------------------------------------------------------------

  tgt_ax_t ar_out;
  tgt_ax_t aw_out;

  tl_spill #(
      .T(tgt_ax_t)
  ) u_ar_spill (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ar_push),
      .in_ready_o (ar_ready),
      .in_data_i  (ar_request),
      .out_valid_o(m_arvalid_o),
      .out_ready_i(m_arready_i),
      .out_data_o (ar_out)
  );

  tl_spill #(
      .T(tgt_ax_t)
  ) u_aw_spill (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_push),
      .in_ready_o (aw_ready),
      .in_data_i  (aw_request),
      .out_valid_o(m_awvalid_o),
      .out_ready_i(m_awready_i),
      .out_data_o (aw_out)
  );

  assign m_arid_o    = ar_out.id;
  assign m_araddr_o  = ar_out.addr;
  assign m_arlen_o   = ar_out.len;
  assign m_arsize_o  = ar_out.size;
  assign m_arburst_o = BurstIncr;
  assign m_arprot_o  = ar_out.prot;

  assign m_awid_o    = aw_out.id;
  assign m_awaddr_o  = aw_out.addr;
  assign m_awlen_o   = aw_out.len;
  assign m_awsize_o  = aw_out.size;
  assign m_awburst_o = BurstIncr;
  assign m_awprot_o  = aw_out.prot;
  assign m_awatop_o  = aw_out.atop;

  // ---------------------------------------------------------------------
  // R and B inputs
  // ---------------------------------------------------------------------

  logic   r_valid;
  logic   r_accept;
  tgt_r_t r_in;
  tgt_r_t r_beat;
  logic   b_valid;
  logic   b_accept;
  tgt_b_t b_in;
  tgt_b_t b_resp;

  assign r_in.id   = m_rid_i;
  assign r_in.data = m_rdata_i;
  assign r_in.resp = m_rresp_i;
  assign r_in.last = m_rlast_i;
  assign b_in.id   = m_bid_i;
  assign b_in.resp = m_bresp_i;

  // B and R stay not ready until the first cycle after reset, so nothing is taken in reset
  logic out_of_reset_q;
  logic r_spill_ready;
  logic b_spill_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign m_rready_o = r_spill_ready && out_of_reset_q;
  assign m_bready_o = b_spill_ready && out_of_reset_q;

  tl_spill #(
      .T(tgt_r_t)
  ) u_r_spill (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_rvalid_i && out_of_reset_q),
      .in_ready_o (r_spill_ready),
      .in_data_i  (r_in),
      .out_valid_o(r_valid),
      .out_ready_i(r_accept),
      .out_data_o (r_beat)
  );

  tl_spill #(
      .T(tgt_b_t)
  ) u_b_spill (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_bvalid_i && out_of_reset_q),
      .in_ready_o (b_spill_ready),
      .in_data_i  (b_in),
      .out_valid_o(b_valid),
      .out_ready_i(b_accept),
      .out_data_o (b_resp)
  );

  // ---------------------------------------------------------------------
  // Completions
  // ---------------------------------------------------------------------

  logic          [AxiRespWidth-1:0] r_error_q;
  logic          [AxiRespWidth-1:0] r_resp;
  mst_slot_t                        r_slot;
  logic                             r_drop;
  logic                             r_atomic;
  logic                             r_mid_burst_q;
  logic                             r_needs_hdr;
  logic                             r_last_accept;
  logic                             r_frees;
  mst_slot_t                        b_slot;
  logic                             b_is_write;
  write_id_t                        b_write_id;
  logic                             b_drop;
  logic                             b_store;
  logic                             b_load;
  logic                             b_needs_hdr;
  logic                             b_frees;
  logic                             line_ready;
  logic                             push_ready;
  logic          [      NumSrc-1:0] src_request;
  logic          [      NumSrc-1:0] src_grant;
  logic                             src_valid;
  logic          [    SrcWidth-1:0] src_index;
  tgt_rsp_t                         push_rsp;
  logic                             push_valid;
  logic          [    MstSlots-1:0] atomic_ready;
  logic                             atomic_any_ready;
  mst_slot_t                        atomic_pick;
  logic                             atomic_read;
  logic                             atomic_pending_q;
  mst_slot_t                        atomic_slot_q;
  logic                             atomic_drop;
  logic                             atomic_wants_push;
  logic                             atomic_push;
  logic                             atomic_frees;
  atomic_chunk_t                    atomic_chunk;
  atomic_chunk_t                    atomic_data;
  line_t                            atomic_line;
  logic          [AxiRespWidth-1:0] r_code_merged;
  logic          [AxiRespWidth-1:0] b_code_merged;

  // The first error code of a burst is kept
  assign r_slot = mst_slot_t'(r_beat.id);
  assign r_drop = slot_drop_q[r_slot];
  assign r_atomic = (slot_kind_q[r_slot] == KindAtomic);
  assign r_resp = (r_error_q[1]) ? r_error_q : r_beat.resp;
  assign r_needs_hdr = r_valid && r_beat.last && !r_drop && !r_atomic && line_ready;

  assign b_is_write = b_resp.id[MstSlotWidth];
  assign b_write_id = write_id_t'(b_resp.id);
  assign b_slot = b_is_write ? list_head_q[b_write_id] : mst_slot_t'(b_resp.id);
  assign b_drop = slot_drop_q[b_slot];
  assign b_store = (slot_kind_q[b_slot] == KindAtomic) && !slot_load_q[b_slot];
  assign b_load = !b_is_write && !b_store;
  assign b_needs_hdr = b_valid && !b_drop && (b_is_write || b_store);

  assign src_request[SrcR] = r_needs_hdr;
  assign src_request[SrcB] = b_needs_hdr;
  assign src_request[SrcNode] = head_valid && head.node_error && !link_flush_i;
  assign src_request[SrcAtomic] = atomic_wants_push;

  tl_rr_arb #(
      .N(NumSrc)
  ) u_rsp_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (src_request),
      .advance_i  (push_ready),
      .gnt_o      (src_grant),
      .gnt_valid_o(src_valid),
      .gnt_idx_o  (src_index)
  );

  assign node_grant = src_grant[SrcNode] && push_ready;
  assign push_valid = src_valid && push_ready;

  // No R burst starts while an atomic response waits for the line FIFO, so that the atomic
  // goes in at the next burst boundary
  assign r_accept = r_valid && (r_drop || r_atomic || (line_ready && !atomic_push &&
      (r_beat.last ? (src_grant[SrcR] && push_ready) : !atomic_wants_push)));
  assign b_accept = b_valid && (!b_needs_hdr || (src_grant[SrcB] && push_ready));
  assign r_last_accept = r_accept && r_beat.last;

  // Atomics that return data are freed by the atomic response stage instead
  assign r_frees = r_last_accept && (slot_kind_q[r_slot] == KindRead);
  assign b_frees = b_accept && (b_is_write || b_store);

  always_comb begin
    push_rsp = '0;
    unique case (src_index)
      SrcR: begin
        push_rsp.op       = MsgReadRsp;
        push_rsp.tag      = slot_tag_q[r_slot];
        push_rsp.cls      = slot_cls_q[r_slot];
        push_rsp.resp     = r_resp[1] ? axi_resp_e'(r_resp) : RespOkay;
        push_rsp.poison   = r_resp[1];
        push_rsp.cmark    = slot_cmark_q[r_slot];
        push_rsp.lines_m1 = slot_lines_m1_q[r_slot];
        push_rsp.fill     = FillBuffer;
      end
      SrcB: begin
        push_rsp.op       = b_is_write ? MsgWriteRsp : MsgAtomicRsp;
        push_rsp.tag      = slot_tag_q[b_slot];
        push_rsp.cls      = slot_cls_q[b_slot];
        push_rsp.resp     = b_resp.resp[1] ? axi_resp_e'(b_resp.resp) : RespOkay;
        push_rsp.poison   = b_resp.resp[1];
        push_rsp.cmark    = slot_cmark_q[b_slot];
        push_rsp.lines_m1 = '0;
        push_rsp.fill     = b_is_write ? FillNone : FillZero;
      end
      SrcAtomic: begin
        push_rsp.op       = MsgAtomicRsp;
        push_rsp.tag      = slot_tag_q[atomic_slot_q];
        push_rsp.cls      = slot_cls_q[atomic_slot_q];
        push_rsp.resp     = axi_resp_e'(slot_code_q[atomic_slot_q]);
        push_rsp.poison   = slot_code_q[atomic_slot_q][1];
        push_rsp.cmark    = slot_cmark_q[atomic_slot_q];
        push_rsp.lines_m1 = '0;
        push_rsp.fill     = FillBuffer;
      end
      default: begin
        unique case (head.kind)
          KindRead:  push_rsp.op = MsgReadRsp;
          KindWrite: push_rsp.op = MsgWriteRsp;
          default:   push_rsp.op = MsgAtomicRsp;
        endcase
        push_rsp.tag      = head.tag;
        push_rsp.cls      = head.cls;
        push_rsp.resp     = RespDecerr;
        push_rsp.poison   = 1'b1;
        push_rsp.cmark    = mark;
        push_rsp.lines_m1 = head.lines_m1;
        push_rsp.fill     = (head.kind == KindWrite) ? FillNone : FillZero;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_error_q     <= '0;
      r_mid_burst_q <= 1'b0;
    end else if (r_accept) begin
      r_error_q     <= r_beat.last ? '0 : r_resp;
      r_mid_burst_q <= !r_beat.last;
    end
  end

  // ---------------------------------------------------------------------
  // Atomic responses
  // ---------------------------------------------------------------------

  // R and B both in; a slot leaves this set when it is picked
  assign atomic_ready = slot_r_done_q & slot_b_done_q;

  always_comb begin
    atomic_any_ready = 1'b0;
    atomic_pick = '0;
    for (int s = MstSlots - 1; s >= 0; s--) begin
      if (atomic_ready[s]) begin
        atomic_any_ready = 1'b1;
        atomic_pick = mst_slot_t'(s);
      end
    end
  end

  assign atomic_read = atomic_any_ready && !atomic_pending_q;

  // The atomic line must not fall between the lines of one read burst in the line FIFO
  assign atomic_drop = atomic_pending_q && slot_drop_q[atomic_slot_q];
  assign atomic_wants_push = atomic_pending_q && !atomic_drop && !r_mid_burst_q && line_ready;
  assign atomic_push = src_grant[SrcAtomic] && push_ready;
  assign atomic_frees = atomic_push || atomic_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      atomic_pending_q <= 1'b0;
      atomic_slot_q    <= '0;
    end else if (atomic_read) begin
      atomic_pending_q <= 1'b1;
      atomic_slot_q    <= atomic_pick;
    end else if (atomic_frees) begin
      atomic_pending_q <= 1'b0;
    end
  end

  assign atomic_chunk = r_beat.data[slot_chunk_q[r_slot]*AtomicChunkWidth+:AtomicChunkWidth];

  tl_ram_1r1w #(
      .Width(AtomicChunkWidth),
      .Depth(MstSlots)
  ) u_atomic_data (
      .clk_i    (clk_i),
      .wr_en_i  (r_accept && r_atomic),
      .wr_addr_i(r_slot),
      .wr_data_i(atomic_chunk),
      .rd_en_i  (atomic_read),
      .rd_addr_i(atomic_pick),
      .rd_data_o(atomic_data)
  );

  // The chunk goes to every chunk position, so the requester finds its bytes on its own lanes
  assign atomic_line   = {(AxiDataWidth / AtomicChunkWidth) {atomic_data}};

  // R and B of one atomic can arrive in the same cycle
  assign r_code_merged = worse_resp(slot_code_q[r_slot], r_beat.resp);
  assign b_code_merged = worse_resp(slot_code_q[b_slot], b_resp.resp);

  tl_target_rsp u_rsp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .node_id_i       (cfg_i.node_id),
      .link_flush_i    (link_flush_i),
      .push_valid_i    (push_valid),
      .push_ready_o    (push_ready),
      .push_i          (push_rsp),
      .line_valid_i    ((r_accept && !r_drop && !r_atomic) || atomic_push),
      .line_ready_o    (line_ready),
      .line_i          (atomic_push ? atomic_line : r_beat.data),
      .rsp_msg_valid_o (rsp_msg_valid_o),
      .rsp_msg_ready_i (rsp_msg_ready_i),
      .rsp_msg_o       (rsp_msg_o),
      .rsp_data_valid_o(rsp_data_valid_o),
      .rsp_data_ready_i(rsp_data_ready_i),
      .rsp_data_o      (rsp_data_o)
  );

  // ---------------------------------------------------------------------
  // Slot and list state
  // ---------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_free_q   <= '1;
      slot_r_done_q <= '0;
      slot_b_done_q <= '0;
      slot_drop_q   <= '0;
      outstanding_q <= '0;
    end else begin
      // Responses of everything on the master are dropped after a link down
      if (link_flush_i) begin
        slot_drop_q <= ~slot_free_q;
      end
      if (issue_slot) begin
        slot_free_q[alloc_slot]   <= 1'b0;
        slot_r_done_q[alloc_slot] <= 1'b0;
        slot_b_done_q[alloc_slot] <= 1'b0;
        slot_drop_q[alloc_slot]   <= 1'b0;
      end
      if (r_accept && r_atomic) begin
        slot_r_done_q[r_slot] <= 1'b1;
      end
      if (b_accept && b_load) begin
        slot_b_done_q[b_slot] <= 1'b1;
      end
      if (atomic_read) begin
        slot_r_done_q[atomic_pick] <= 1'b0;
        slot_b_done_q[atomic_pick] <= 1'b0;
      end
      if (r_frees) begin
        slot_free_q[r_slot] <= 1'b1;
      end
      if (b_frees) begin
        slot_free_q[b_slot] <= 1'b1;
      end
      if (atomic_frees) begin
        slot_free_q[atomic_slot_q] <= 1'b1;
      end
      outstanding_q <= outstanding_q + slot_count_t'(issue_slot) - slot_count_t'(r_frees)
          - slot_count_t'(b_frees) - slot_count_t'(atomic_frees);
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_slot) begin
      slot_kind_q[alloc_slot]     <= head.kind;
      slot_load_q[alloc_slot]     <= !head_atomic_store;
      slot_tag_q[alloc_slot]      <= head.tag;
      slot_cls_q[alloc_slot]      <= head.cls;
      slot_lines_m1_q[alloc_slot] <= head.lines_m1;
      slot_cmark_q[alloc_slot]    <= mark;
      slot_write_id_q[alloc_slot] <= head.write_id;
      slot_chunk_q[alloc_slot]    <= head.addr[LineOffsetWidth-1:AtomicChunkOffsetWidth];
    end
  end

  // Response code of an atomic that returns data, merged from R and B
  always_ff @(posedge clk_i) begin
    if (issue_slot) begin
      slot_code_q[alloc_slot] <= RespOkay;
    end
    if (r_accept && r_atomic && b_accept && b_load && r_slot == b_slot) begin
      slot_code_q[r_slot] <= worse_resp(r_code_merged, b_resp.resp);
    end else begin
      if (r_accept && r_atomic) begin
        slot_code_q[r_slot] <= r_code_merged;
      end
      if (b_accept && b_load) begin
        slot_code_q[b_slot] <= b_code_merged;
      end
    end
  end

  // Write-ID lists and atomic counts per block hash
  logic      list_push;
  logic      list_pop;
  write_id_t push_id;
  logic      b_atomic_free;

  assign list_push = issue_write;
  assign push_id = head.write_id;
  assign list_pop = b_accept && b_is_write;
  assign b_atomic_free = b_frees && !b_is_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_busy_q   <= '0;
      atomic_count_q <= '0;
    end else begin
      for (int h = 0; h < MstWriteIds; h++) begin
        logic single;
        logic push_here;
        logic pop_here;
        single = (list_head_q[h] == list_tail_q[h]);
        push_here = list_push && (push_id == write_id_t'(h));
        pop_here = list_pop && (b_write_id == write_id_t'(h));
        if (push_here) begin
          write_busy_q[h] <= 1'b1;
        end else if (pop_here && single) begin
          write_busy_q[h] <= 1'b0;
        end
        atomic_count_q[h] <= atomic_count_q[h]
            + slot_count_t'(issue_atomic && head.write_id == write_id_t'(h))
            - slot_count_t'(atomic_frees && slot_write_id_q[atomic_slot_q] == write_id_t'(h))
            - slot_count_t'(b_atomic_free && slot_write_id_q[b_slot] == write_id_t'(h));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int h = 0; h < MstWriteIds; h++) begin
      logic single;
      logic push_here;
      logic pop_here;
      single = (list_head_q[h] == list_tail_q[h]);
      push_here = list_push && (push_id == write_id_t'(h));
      pop_here = list_pop && (b_write_id == write_id_t'(h));
      if (push_here && (!write_busy_q[h] || (pop_here && single))) begin
        list_head_q[h] <= alloc_slot;
      end else if (pop_here) begin
        list_head_q[h] <= list_next_q[list_head_q[h]];
      end
      if (push_here) begin
        list_tail_q[h] <= alloc_slot;
      end
    end
    if (list_push && write_busy_q[push_id]) begin
      list_next_q[list_tail_q[push_id]] <= alloc_slot;
    end
  end

  // ---------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------

  logic memory_error;

  assign memory_error = (r_last_accept && !r_atomic && r_resp[1]) ||
      (b_accept && !b_load && b_resp.resp[1]) || (atomic_frees && slot_code_q[atomic_slot_q][1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_o <= '0;
    end else begin
      status_o.node_error_evt <= issue_node_error;
      status_o.poison_evt     <= memory_error;
      status_o.mark_evt       <= head_pop && mark;
    end
  end

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------

  // Read_Interleaving_Disabled: once a burst starts, only its own beats follow
  logic    r_in_burst_q;
  mst_id_t r_burst_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_in_burst_q <= 1'b0;
      r_burst_id_q <= '0;
    end else if (m_rvalid_i && m_rready_o) begin
      r_in_burst_q <= !m_rlast_i;
      r_burst_id_q <= m_rid_i;
    end
  end

  `TL_ASSERT(ReadNotInterleaved_A, m_rvalid_i && r_in_burst_q |-> m_rid_i == r_burst_id_q)
  `TL_ASSERT(ReadIdIsSlot_A, r_valid |-> !r_beat.id[MstSlotWidth])
  `TL_ASSERT(
      ReadSlotBusy_A,
      r_valid |-> !slot_free_q[r_slot] && (slot_kind_q[r_slot] == KindRead || (slot_kind_q[r_slot] == KindAtomic && slot_load_q[r_slot])))
  `TL_ASSERT(WriteRespListed_A, b_valid && b_is_write |-> write_busy_q[b_write_id])
  `TL_ASSERT(WriteRespMatches_A,
             b_valid && b_is_write |-> !slot_free_q[b_slot] && slot_kind_q[b_slot] == KindWrite)
  `TL_ASSERT(
      AtomicRespMatches_A,
      b_valid && !b_is_write |-> !slot_free_q[b_slot] && slot_kind_q[b_slot] == KindAtomic && !slot_b_done_q[b_slot])
  `TL_ASSERT(OutstandingCount_A, 32'(outstanding_q) == 32'(MstSlots - $countones(slot_free_q)))
  `TL_ASSERT(OneIssuePerCycle_A, $onehot0({issue_read, issue_write, issue_atomic, issue_node_error
                                            }))
  `TL_ASSERT(IssueGetsFreeSlot_A, issue_slot |-> slot_free_q[alloc_slot])
  `TL_ASSERT(AtomicAlone_A,
             issue_atomic |-> !write_busy_q[head.write_id] && atomic_count_q[head.write_id] == '0)
  `TL_ASSERT(PushOnlyGranted_A, push_valid |-> |src_request)
  `TL_ASSERT(
      AtomicReadySlotBusy_A,
      atomic_read |-> !slot_free_q[atomic_pick] && slot_kind_q[atomic_pick] == KindAtomic && slot_load_q[atomic_pick])
  `TL_ASSERT(AtomicLineBetweenBursts_A,
             atomic_push |-> !r_mid_burst_q && !(r_accept && !r_drop && !r_atomic))
  `TL_ASSERT(AtomicRBeatSingle_A, r_valid && r_atomic |-> r_beat.last)

`ifndef SYNTHESIS
  // An atomic response that may go is granted within one round of the arbiter
  logic [SrcWidth:0] atomic_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      atomic_wait_q <= '0;
    end else if (!atomic_pending_q || atomic_push) begin
      atomic_wait_q <= '0;
    end else if (atomic_wants_push && push_ready) begin
      atomic_wait_q <= atomic_wait_q + 1'b1;
    end
  end

  `TL_ASSERT(AtomicNotStarved_A, 32'(atomic_wait_q) < NumSrc)
`endif
  `TL_ASSERT(ArHeld_A, m_arvalid_o && !m_arready_i |=> m_arvalid_o && $stable(ar_out))
  `TL_ASSERT(AwHeld_A, m_awvalid_o && !m_awready_i |=> m_awvalid_o && $stable(aw_out))
  `TL_ASSERT(WHeld_A, m_wvalid_o && !m_wready_i |=> m_wvalid_o && $stable
                      ({m_wdata_o, m_wstrb_o, m_wlast_o}))

endmodule
