// Target engine: performs the peer's requests on local memory through the AXI5 master. Requests
// leave the inbound queue in arrival order, one per cycle, and each takes one of 64 outstanding
// slots. Reads and atomics use the slot as their AXI ID, and writes use 64 plus a hash of their
// 256-byte block, so same-block writes stay in order in memory.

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
  // Issue and slot table
  // ---------------------------------------------------------------------

  logic        slot_available;
  mst_slot_t   alloc_slot;
  slot_count_t outstanding;
  logic        head_write_busy;
  logic        head_atomic_busy;
  logic        issue_slot;
  logic        issue_write;
  logic        issue_atomic;
  logic        issue_node_error;
  logic        node_grant;
  logic        mark;

  // Marked by the thresholds or by a switch on the path
  assign mark = (data_used >= cfg_i.cong_data_threshold) ||
      (outstanding >= cfg_i.cong_outstanding_threshold) || (head_valid && head.ce);

  tl_target_issue u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .link_flush_i      (link_flush_i),
      .head_valid_i      (head_valid),
      .head_i            (head),
      .head_pop_o        (head_pop),
      .data_avail_i      (data_avail),
      .claim_ready_i     (claim_ready),
      .claim_o           (claim),
      .slot_available_i  (slot_available),
      .alloc_slot_i      (alloc_slot),
      .write_busy_i      (head_write_busy),
      .atomic_busy_i     (head_atomic_busy),
      .issue_slot_o      (issue_slot),
      .issue_write_o     (issue_write),
      .issue_atomic_o    (issue_atomic),
      .node_grant_i      (node_grant),
      .issue_node_error_o(issue_node_error),
      .m_awvalid_o       (m_awvalid_o),
      .m_awready_i       (m_awready_i),
      .m_awid_o          (m_awid_o),
      .m_awaddr_o        (m_awaddr_o),
      .m_awlen_o         (m_awlen_o),
      .m_awsize_o        (m_awsize_o),
      .m_awburst_o       (m_awburst_o),
      .m_awprot_o        (m_awprot_o),
      .m_awatop_o        (m_awatop_o),
      .m_arvalid_o       (m_arvalid_o),
      .m_arready_i       (m_arready_i),
      .m_arid_o          (m_arid_o),
      .m_araddr_o        (m_araddr_o),
      .m_arlen_o         (m_arlen_o),
      .m_arsize_o        (m_arsize_o),
      .m_arburst_o       (m_arburst_o),
      .m_arprot_o        (m_arprot_o)
  );

  logic                         r_valid;
  mst_slot_t                    r_slot;
  logic      [AxiRespWidth-1:0] r_resp;
  logic                         r_done;
  logic                         r_free;
  tgt_slot_t                    r_entry;
  logic                         b_valid;
  tgt_b_t                       b_resp;
  logic                         b_accept;
  logic                         b_done;
  logic                         b_free;
  tgt_slot_t                    b_entry;
  logic      [    MstSlots-1:0] atomic_ready;
  logic                         atomic_read;
  mst_slot_t                    atomic_pick;
  mst_slot_t                    atomic_slot;
  logic                         atomic_free;
  tgt_slot_t                    atomic_entry;

  tl_target_slots u_slots (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .link_flush_i      (link_flush_i),
      .slot_available_o  (slot_available),
      .alloc_slot_o      (alloc_slot),
      .outstanding_o     (outstanding),
      .head_write_busy_o (head_write_busy),
      .head_atomic_busy_o(head_atomic_busy),
      .issue_i           (issue_slot),
      .issue_write_i     (issue_write),
      .issue_atomic_i    (issue_atomic),
      .head_i            (head),
      .mark_i            (mark),
      .r_valid_i         (r_valid),
      .r_slot_i          (r_slot),
      .r_resp_i          (r_resp),
      .r_done_i          (r_done),
      .r_free_i          (r_free),
      .r_entry_o         (r_entry),
      .b_valid_i         (b_valid),
      .b_i               (b_resp),
      .b_accept_i        (b_accept),
      .b_done_i          (b_done),
      .b_free_i          (b_free),
      .b_entry_o         (b_entry),
      .atomic_ready_o    (atomic_ready),
      .atomic_read_i     (atomic_read),
      .atomic_pick_i     (atomic_pick),
      .atomic_slot_i     (atomic_slot),
      .atomic_free_i     (atomic_free),
      .atomic_entry_o    (atomic_entry)
  );

  // ---------------------------------------------------------------------
  // Completions and responses
  // ---------------------------------------------------------------------

  atomic_chunk_t atomic_chunk;
  atomic_chunk_t atomic_data;
  logic          push_valid;
  logic          push_ready;
  tgt_rsp_t      push_rsp;
  logic          line_valid;
  logic          line_ready;
  line_t         line;
  logic          memory_error;

  tl_target_complete u_complete (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .link_flush_i  (link_flush_i),
      .m_bvalid_i    (m_bvalid_i),
      .m_bready_o    (m_bready_o),
      .m_bid_i       (m_bid_i),
      .m_bresp_i     (m_bresp_i),
      .m_rvalid_i    (m_rvalid_i),
      .m_rready_o    (m_rready_o),
      .m_rid_i       (m_rid_i),
      .m_rdata_i     (m_rdata_i),
      .m_rresp_i     (m_rresp_i),
      .m_rlast_i     (m_rlast_i),
      .head_valid_i  (head_valid),
      .mark_i        (mark),
      .node_grant_o  (node_grant),
      .r_valid_o     (r_valid),
      .r_slot_o      (r_slot),
      .r_resp_o      (r_resp),
      .r_done_o      (r_done),
      .r_free_o      (r_free),
      .b_valid_o     (b_valid),
      .b_o           (b_resp),
      .b_accept_o    (b_accept),
      .b_done_o      (b_done),
      .b_free_o      (b_free),
      .atomic_ready_i(atomic_ready),
      .atomic_read_o (atomic_read),
      .atomic_pick_o (atomic_pick),
      .atomic_slot_o (atomic_slot),
      .atomic_free_o (atomic_free),
      .head_i        (head),
      .r_entry_i     (r_entry),
      .b_entry_i     (b_entry),
      .atomic_entry_i(atomic_entry),
      .atomic_chunk_o(atomic_chunk),
      .atomic_data_i (atomic_data),
      .push_valid_o  (push_valid),
      .push_ready_i  (push_ready),
      .push_o        (push_rsp),
      .line_valid_o  (line_valid),
      .line_ready_i  (line_ready),
      .line_o        (line),
      .memory_error_o(memory_error)
  );

  // Atomic data, one chunk per slot
  tl_ram_1r1w #(
      .Width(AtomicChunkWidth),
      .Depth(MstSlots)
  ) u_atomic_data (
      .clk_i    (clk_i),
      .wr_en_i  (r_done),
      .wr_addr_i(r_slot),
      .wr_data_i(atomic_chunk),
      .rd_en_i  (atomic_read),
      .rd_addr_i(atomic_pick),
      .rd_data_o(atomic_data)
  );

  tl_target_rsp u_rsp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .node_id_i       (cfg_i.node_id),
      .link_flush_i    (link_flush_i),
      .push_valid_i    (push_valid),
      .push_ready_o    (push_ready),
      .push_i          (push_rsp),
      .line_valid_i    (line_valid),
      .line_ready_o    (line_ready),
      .line_i          (line),
      .rsp_msg_valid_o (rsp_msg_valid_o),
      .rsp_msg_ready_i (rsp_msg_ready_i),
      .rsp_msg_o       (rsp_msg_o),
      .rsp_data_valid_o(rsp_data_valid_o),
      .rsp_data_ready_i(rsp_data_ready_i),
      .rsp_data_o      (rsp_data_o)
  );

  // ---------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_o <= '0;
    end else begin
      status_o.node_error_evt <= issue_node_error;
      status_o.poison_evt     <= memory_error;
      status_o.mark_evt       <= head_pop && mark;
    end
  end

  `TL_ASSERT(WHeld_A, m_wvalid_o && !m_wready_i |=> m_wvalid_o && $stable
                      ({m_wdata_o, m_wstrb_o, m_wlast_o}))

endmodule
