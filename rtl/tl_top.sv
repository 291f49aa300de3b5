// Tartu-LSL link endpoint top level
module tl_top
  import tl_pkg::*;
#(
    parameter int unsigned AxiIdWidth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4 slave ports
    input  logic [NumPorts-1:0]                    s_axi_awvalid_i,
    output logic [NumPorts-1:0]                    s_axi_awready_o,
    input  logic [NumPorts-1:0][   AxiIdWidth-1:0] s_axi_awid_i,
    input  logic [NumPorts-1:0][ AxiAddrWidth-1:0] s_axi_awaddr_i,
    input  logic [NumPorts-1:0][  AxiLenWidth-1:0] s_axi_awlen_i,
    input  logic [NumPorts-1:0][ AxiSizeWidth-1:0] s_axi_awsize_i,
    input  logic [NumPorts-1:0][AxiBurstWidth-1:0] s_axi_awburst_i,
    input  logic [NumPorts-1:0][ AxiProtWidth-1:0] s_axi_awprot_i,
    input  logic [NumPorts-1:0][  AxiQosWidth-1:0] s_axi_awqos_i,
    input  logic [NumPorts-1:0][ AxiAtopWidth-1:0] s_axi_awatop_i,
    input  logic [NumPorts-1:0]                    s_axi_wvalid_i,
    output logic [NumPorts-1:0]                    s_axi_wready_o,
    input  logic [NumPorts-1:0][ AxiDataWidth-1:0] s_axi_wdata_i,
    input  logic [NumPorts-1:0][ AxiStrbWidth-1:0] s_axi_wstrb_i,
    input  logic [NumPorts-1:0]                    s_axi_wlast_i,
    output logic [NumPorts-1:0]                    s_axi_bvalid_o,
    input  logic [NumPorts-1:0]                    s_axi_bready_i,
    output logic [NumPorts-1:0][   AxiIdWidth-1:0] s_axi_bid_o,
    output logic [NumPorts-1:0][ AxiRespWidth-1:0] s_axi_bresp_o,
    input  logic [NumPorts-1:0]                    s_axi_arvalid_i,
    output logic [NumPorts-1:0]                    s_axi_arready_o,
    input  logic [NumPorts-1:0][   AxiIdWidth-1:0] s_axi_arid_i,
    input  logic [NumPorts-1:0][ AxiAddrWidth-1:0] s_axi_araddr_i,
    input  logic [NumPorts-1:0][  AxiLenWidth-1:0] s_axi_arlen_i,
    input  logic [NumPorts-1:0][ AxiSizeWidth-1:0] s_axi_arsize_i,
    input  logic [NumPorts-1:0][AxiBurstWidth-1:0] s_axi_arburst_i,
    input  logic [NumPorts-1:0][ AxiProtWidth-1:0] s_axi_arprot_i,
    input  logic [NumPorts-1:0][  AxiQosWidth-1:0] s_axi_arqos_i,
    output logic [NumPorts-1:0]                    s_axi_rvalid_o,
    input  logic [NumPorts-1:0]                    s_axi_rready_i,
    output logic [NumPorts-1:0][   AxiIdWidth-1:0] s_axi_rid_o,
    output logic [NumPorts-1:0][ AxiDataWidth-1:0] s_axi_rdata_o,
    output logic [NumPorts-1:0][ AxiRespWidth-1:0] s_axi_rresp_o,
    output logic [NumPorts-1:0]                    s_axi_rlast_o,

    // AXI5 memory master
    output logic                     m_axi_awvalid_o,
    input  logic                     m_axi_awready_i,
    output logic [   MstIdWidth-1:0] m_axi_awid_o,
    output logic [ AxiAddrWidth-1:0] m_axi_awaddr_o,
    output logic [  AxiLenWidth-1:0] m_axi_awlen_o,
    output logic [ AxiSizeWidth-1:0] m_axi_awsize_o,
    output logic [AxiBurstWidth-1:0] m_axi_awburst_o,
    output logic [ AxiProtWidth-1:0] m_axi_awprot_o,
    output logic [ AxiAtopWidth-1:0] m_axi_awatop_o,
    output logic                     m_axi_wvalid_o,
    input  logic                     m_axi_wready_i,
    output logic [ AxiDataWidth-1:0] m_axi_wdata_o,
    output logic [ AxiStrbWidth-1:0] m_axi_wstrb_o,
    output logic                     m_axi_wlast_o,
    input  logic                     m_axi_bvalid_i,
    output logic                     m_axi_bready_o,
    input  logic [   MstIdWidth-1:0] m_axi_bid_i,
    input  logic [ AxiRespWidth-1:0] m_axi_bresp_i,
    output logic                     m_axi_arvalid_o,
    input  logic                     m_axi_arready_i,
    output logic [   MstIdWidth-1:0] m_axi_arid_o,
    output logic [ AxiAddrWidth-1:0] m_axi_araddr_o,
    output logic [  AxiLenWidth-1:0] m_axi_arlen_o,
    output logic [ AxiSizeWidth-1:0] m_axi_arsize_o,
    output logic [AxiBurstWidth-1:0] m_axi_arburst_o,
    output logic [ AxiProtWidth-1:0] m_axi_arprot_o,
    input  logic                     m_axi_rvalid_i,
    output logic                     m_axi_rready_o,
    input  logic [   MstIdWidth-1:0] m_axi_rid_i,
    input  logic [ AxiDataWidth-1:0] m_axi_rdata_i,
    input  logic [ AxiRespWidth-1:0] m_axi_rresp_i,
    input  logic                     m_axi_rlast_i,

    // PCS transmit beats
    output logic                    pcs_tx_valid_o,
    input  logic                    pcs_tx_ready_i,
    output logic [AxiDataWidth-1:0] pcs_tx_data_o,
    output logic                    pcs_tx_sof_o,

    // PCS receive beats, never stalled
    input logic                    pcs_rx_valid_i,
    input logic [AxiDataWidth-1:0] pcs_rx_data_i,
    input logic                    pcs_rx_sof_i,

    // PCS sideband
    input  logic       pcs_link_up_i,
    input  logic [1:0] pcs_width_i,
    output logic [1:0] pcs_width_req_o,
    output logic       pcs_retrain_o,

    // APB4 register port
    input  logic                    apb_psel_i,
    input  logic                    apb_penable_i,
    input  logic                    apb_pwrite_i,
    input  logic [ApbAddrWidth-1:0] apb_paddr_i,
    input  logic [ApbDataWidth-1:0] apb_pwdata_i,
    input  logic [ApbStrbWidth-1:0] apb_pstrb_i,
    input  logic [             2:0] apb_pprot_i,
    output logic [ApbDataWidth-1:0] apb_prdata_o,
    output logic                    apb_pready_o,
    output logic                    apb_pslverr_o,

    output logic irq_o
);

  // Configuration
  cfg_ingress_t                              cfg_ingress;
  cfg_rq_t                                   cfg_rq;
  cfg_sched_t                                cfg_sched;
  cfg_wd_t                                   cfg_wd;
  cfg_cc_t                                   cfg_cc;
  cfg_trk_t                                  cfg_trk;
  cfg_link_t                                 cfg_link;
  cfg_tgt_t                                  cfg_tgt;
  cfg_defer_t                                cfg_defer;
  logic                                      sched_applied;

  // Status
  ingress_status_t [      NumPorts-1:0]      ingress_status;
  sched_status_t                             sched_status;
  wd_status_t                                wd_status;
  cc_status_t                                cc_status;
  link_status_t                              link_status;
  retry_status_t                             retry_status;
  tgt_status_t                               tgt_status;
  defer_status_t                             defer_status;

  // Ingress to request queue
  logic            [      NumPorts-1:0]      rq_req_valid;
  logic            [      NumPorts-1:0]      rq_req_ready;
  rq_req_t         [      NumPorts-1:0]      rq_req;
  rq_entry_t                                 rq_alloc_entry;
  rq_block_t                                 rq_alloc_block;
  logic            [      NumPorts-1:0]      rq_wdata_valid;
  logic            [      NumPorts-1:0]      rq_wdata_ready;
  rq_wdata_t       [      NumPorts-1:0]      rq_wdata;
  rq_rsv_t         [      NumPorts-1:0][1:0] rq_rsv;
  logic            [      NumPorts-1:0][1:0] rq_rsv_open;
  logic            [      NumPorts-1:0][1:0] rq_rsv_grant;

  // Tracker to ingress
  logic            [      NumPorts-1:0]      rd_line_valid;
  logic            [      NumPorts-1:0]      rd_line_ready;
  rd_line_t        [      NumPorts-1:0]      rd_line;
  logic            [      NumPorts-1:0]      wr_done_valid;
  logic            [      NumPorts-1:0]      wr_done_ready;
  wr_done_t        [      NumPorts-1:0]      wr_done;

  // Request queue, scheduler and tracker
  rq_head_t        [    NumClasses-1:0][1:0] rq_head;
  rq_head_t        [    NumClasses-1:0][1:0] rq_head_next;
  rq_head_t        [    NumClasses-1:0][1:0] rq_head_if_kept;
  rq_head_t        [    NumClasses-1:0][1:0] rq_head_if_popped;
  head_fit_t       [    NumClasses-1:0][1:0] head_fit;
  tags_free_t                                tags_free;
  logic            [                   1:0]  trk_ready;
  grant_t                                    grant;
  logic                                      pop_valid;
  rq_pop_t                                   pop;
  logic            [    NumClasses-1:0]      wd_expired;
  rate_t           [    NumClasses-1:0]      cc_rate;
  logic                                      trk_rsp_valid;
  class_t                                    trk_rsp_cls;
  peer_t                                     trk_rsp_peer;
  logic                                      trk_rsp_mark;
  logic            [      NumPeers-1:0]      peer_limited;
  logic            [      NumPeers-1:0]      peer_deep;
  logic                                      peer_limits_on;
  head_flags_t     [NumClasses-1:0][1:0]     rq_head_flags;
  head_flags_t     [NumClasses-1:0][1:0]     rq_head_next_flags;
  logic                                      flush_free_valid;
  logic                                      flush_free_ready;
  rq_block_t                                 flush_free_block;

  // Port deferral
  rq_ret_head_t                              ret_head;
  rq_ret_head_t                              ret_if_kept;
  head_fit_t                                 ret_fit;
  port_room_t      [      NumPorts-1:0]      port_room;
  logic            [    NumClasses-1:0]      class_limited;
  logic            [    NumClasses-1:0]      front_due;
  logic            [    NumClasses-1:0]      front_held;
  logic            [    NumClasses-1:0]      front_taken;
  logic            [  NumPortLists-1:0]      port_busy;
  logic            [  NumPortLists-1:0]      port_drain;
  logic            [  NumPortLists-1:0]      port_limited;
  logic            [  NumPortLists-1:0]      port_stalling;
  logic            [  NumPortLists-1:0]      port_take;
  logic                                      defer_ok;
  logic                                      refill_req;

  // Request VC into the packer
  logic                                      req_msg_valid;
  logic                                      req_msg_ready;
  req_msg_t                                  req_msg;
  logic                                      wdata_rd_en;
  rq_block_t                                 wdata_rd_block;
  line_index_t                               wdata_rd_line;
  line_t                                     wdata_rd_data;
  strb_t                                     wdata_rd_strb;
  logic                                      pack_free_valid;
  rq_block_t                                 pack_free_block;

  // Response VC into the packer
  logic                                      rsp_msg_valid;
  logic                                      rsp_msg_ready;
  rsp_hdr_t                                  rsp_msg;
  logic                                      rsp_data_valid;
  logic                                      rsp_data_ready;
  line_t                                     rsp_data;

  // Credits
  logic                                      req_hdr_credit;
  logic                                      req_data_credit;
  logic                                      rsp_hdr_credit;
  credit_t                                   req_hdr_free;
  credit_t                                   req_data_free;
  credit_t                                   rsp_hdr_free;
  credit_cnt_t                               credit_cnt;
  credit_cnt_t                               init_credit;

  // Packer to retry
  logic                                      tx_beat_valid;
  logic                                      tx_beat_ready;
  line_t                                     tx_beat;
  logic            [BeatIndexWidth-1:0]      tx_beat_index;

  // Retry receive side
  logic                                      rx_hdr_valid;
  flit_hdr_t                                 rx_hdr;
  logic                                      rx_beat_valid;
  line_t                                     rx_beat;
  logic            [BeatIndexWidth-1:0]      rx_beat_index;

  // Unpacker outputs
  logic                                      tgt_hdr_valid;
  req_hdr_t                                  tgt_hdr;
  logic                                      tgt_line_valid;
  req_line_t                                 tgt_line;
  logic                                      trk_hdr_valid;
  rsp_hdr_t                                  trk_hdr;
  logic                                      trk_line_valid;
  rsp_line_t                                 trk_line;
  logic                                      unpack_error;

  // Link control
  logic                                      link_active;
  logic                                      link_flush;
  logic                                      send_init;
  init_fields_t                              init_fields;
  logic                                      retrain_req;
  link_width_e                               link_width;

  // ---------------------------------------------------------------------
  // Requester path
  // ---------------------------------------------------------------------

  for (genvar p = 0; p < NumPorts; p++) begin : g_ingress
    tl_ingress #(
        .AxiIdWidth(AxiIdWidth),
        .PortIndex (p)
    ) u_ingress (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .cfg_i           (cfg_ingress),
        .s_awvalid_i     (s_axi_awvalid_i[p]),
        .s_awready_o     (s_axi_awready_o[p]),
        .s_awid_i        (s_axi_awid_i[p]),
        .s_awaddr_i      (s_axi_awaddr_i[p]),
        .s_awlen_i       (s_axi_awlen_i[p]),
        .s_awsize_i      (s_axi_awsize_i[p]),
        .s_awburst_i     (s_axi_awburst_i[p]),
        .s_awprot_i      (s_axi_awprot_i[p]),
        .s_awqos_i       (s_axi_awqos_i[p]),
        .s_awatop_i      (s_axi_awatop_i[p]),
        .s_wvalid_i      (s_axi_wvalid_i[p]),
        .s_wready_o      (s_axi_wready_o[p]),
        .s_wdata_i       (s_axi_wdata_i[p]),
        .s_wstrb_i       (s_axi_wstrb_i[p]),
        .s_wlast_i       (s_axi_wlast_i[p]),
        .s_bvalid_o      (s_axi_bvalid_o[p]),
        .s_bready_i      (s_axi_bready_i[p]),
        .s_bid_o         (s_axi_bid_o[p]),
        .s_bresp_o       (s_axi_bresp_o[p]),
        .s_arvalid_i     (s_axi_arvalid_i[p]),
        .s_arready_o     (s_axi_arready_o[p]),
        .s_arid_i        (s_axi_arid_i[p]),
        .s_araddr_i      (s_axi_araddr_i[p]),
        .s_arlen_i       (s_axi_arlen_i[p]),
        .s_arsize_i      (s_axi_arsize_i[p]),
        .s_arburst_i     (s_axi_arburst_i[p]),
        .s_arprot_i      (s_axi_arprot_i[p]),
        .s_arqos_i       (s_axi_arqos_i[p]),
        .s_rvalid_o      (s_axi_rvalid_o[p]),
        .s_rready_i      (s_axi_rready_i[p]),
        .s_rid_o         (s_axi_rid_o[p]),
        .s_rdata_o       (s_axi_rdata_o[p]),
        .s_rresp_o       (s_axi_rresp_o[p]),
        .s_rlast_o       (s_axi_rlast_o[p]),
        .rq_req_valid_o  (rq_req_valid[p]),
        .rq_req_ready_i  (rq_req_ready[p]),
        .rq_req_o        (rq_req[p]),
        .rq_alloc_entry_i(rq_alloc_entry),
        .rq_alloc_block_i(rq_alloc_block),
        .rq_wdata_valid_o(rq_wdata_valid[p]),
        .rq_wdata_ready_i(rq_wdata_ready[p]),
        .rq_wdata_o      (rq_wdata[p]),
        .rsv_o           (rq_rsv[p]),
        .rsv_open_i      (rq_rsv_open[p]),
        .rsv_grant_i     (rq_rsv_grant[p]),
        .rd_line_valid_i (rd_line_valid[p]),
        .rd_line_ready_o (rd_line_ready[p]),
        .rd_line_i       (rd_line[p]),
        .wr_done_valid_i (wr_done_valid[p]),
        .wr_done_ready_o (wr_done_ready[p]),
        .wr_done_i       (wr_done[p]),
        .status_o        (ingress_status[p])
    );
  end

  tl_req_queue u_req_queue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_rq),
      .rsv_i             (rq_rsv),
      .rsv_open_o        (rq_rsv_open),
      .rsv_grant_o       (rq_rsv_grant),
      .req_valid_i       (rq_req_valid),
      .req_ready_o       (rq_req_ready),
      .req_i             (rq_req),
      .alloc_entry_o     (rq_alloc_entry),
      .alloc_block_o     (rq_alloc_block),
      .wdata_valid_i     (rq_wdata_valid),
      .wdata_ready_o     (rq_wdata_ready),
      .wdata_i           (rq_wdata),
      .head_o            (rq_head),
      .head_next_o       (rq_head_next),
      .head_if_kept_o    (rq_head_if_kept),
      .head_if_popped_o  (rq_head_if_popped),
      .head_flags_o      (rq_head_flags),
      .head_next_flags_o (rq_head_next_flags),
      .pop_i             (grant),
      .pop_valid_o       (pop_valid),
      .pop_o             (pop),
      .data_rd_en_i      (wdata_rd_en),
      .data_rd_block_i   (wdata_rd_block),
      .data_rd_line_i    (wdata_rd_line),
      .data_rd_data_o    (wdata_rd_data),
      .data_rd_strb_o    (wdata_rd_strb),
      .pack_free_valid_i (pack_free_valid),
      .pack_free_block_i (pack_free_block),
      .flush_free_valid_i(flush_free_valid),
      .flush_free_ready_o(flush_free_ready),
      .flush_free_block_i(flush_free_block),
      .port_room_i       (port_room),
      .class_limited_i   (class_limited),
      .peer_limited_i    (peer_limited),
      .peer_deep_i       (peer_deep),
      .peer_limits_on_i  (peer_limits_on),
      .front_due_i       (front_due),
      .front_held_o      (front_held),
      .front_taken_o     (front_taken),
      .ret_head_o        (ret_head),
      .ret_if_kept_o     (ret_if_kept),
      .port_busy_o       (port_busy),
      .port_drain_o      (port_drain),
      .port_limited_o    (port_limited),
      .port_stalling_i   (port_stalling),
      .defer_ok_o        (defer_ok),
      .refill_req_o      (refill_req),
      .defer_status_o    (defer_status)
  );

  tl_sched u_sched (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_sched),
      .cfg_applied_o  (sched_applied),
      .link_active_i  (link_active),
      .link_width_i   (link_width),
      .head_i         (rq_head),
      .head_next_i    (rq_head_next),
      .head_fit_i     (head_fit),
      .tags_free_i    (tags_free),
      .trk_ready_i    (trk_ready),
      .wd_expired_i   (wd_expired),
      .cc_rate_i      (cc_rate),
      .cc_mode_i      (cfg_cc.mode),
      .head_flags_i   (rq_head_flags),
      .head_next_flags_i(rq_head_next_flags),
      .cfg_defer_i    (cfg_defer),
      .ret_head_i     (ret_head),
      .ret_fit_i      (ret_fit),
      .port_busy_i    (port_busy),
      .port_drain_i   (port_drain),
      .port_limited_i (port_limited),
      .port_stalling_o(port_stalling),
      .port_take_i    (port_take),
      .defer_ok_i     (defer_ok),
      .refill_req_i   (refill_req),
      .class_limited_o(class_limited),
      .peer_limits_on_o(peer_limits_on),
      .grant_o        (grant),
      .status_o       (sched_status)
  );

  tl_watchdog u_watchdog (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_wd),
      .head_i       (rq_head),
      .head_next_i  (rq_head_next),
      .grant_i      (grant),
      .front_held_i (front_held),
      .front_taken_i(front_taken),
      .expired_o    (wd_expired),
      .front_due_o  (front_due),
      .status_o     (wd_status)
  );

`ifndef SYNTHESIS
  tl_fit_check u_fit_check (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .head_i          (rq_head),
      .head_next_i     (rq_head_next),
      .head_if_kept_i  (rq_head_if_kept),
      .head_if_popped_i(rq_head_if_popped),
      .ret_if_kept_i   (ret_if_kept),
      .ret_head_i      (ret_head),
      .grant_i         (grant)
  );
`endif

  tl_cc u_cc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i         (cfg_cc),
      .link_width_i  (link_width),
      .rsp_valid_i   (trk_rsp_valid),
      .rsp_cls_i     (trk_rsp_cls),
      .rsp_peer_i    (trk_rsp_peer),
      .rsp_mark_i    (trk_rsp_mark),
      .grant_status_i(sched_status),
      .rate_o        (cc_rate),
      .peer_limited_o(peer_limited),
      .peer_deep_o   (peer_deep),
      .status_o      (cc_status)
  );

  tl_tracker #(
      .AxiIdWidth(AxiIdWidth)
  ) u_tracker (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_trk),
      .link_active_i     (link_active),
      .link_flush_i      (link_flush),
      .head_if_kept_i    (rq_head_if_kept),
      .head_if_popped_i  (rq_head_if_popped),
      .head_fit_o        (head_fit),
      .tags_free_o       (tags_free),
      .ready_o           (trk_ready),
      .grant_i           (grant),
      .pop_valid_i       (pop_valid),
      .pop_i             (pop),
      .flush_free_valid_o(flush_free_valid),
      .flush_free_ready_i(flush_free_ready),
      .flush_free_block_o(flush_free_block),
      .req_msg_valid_o   (req_msg_valid),
      .req_msg_ready_i   (req_msg_ready),
      .req_msg_o         (req_msg),
      .rsp_hdr_valid_i   (trk_hdr_valid),
      .rsp_hdr_i         (trk_hdr),
      .rsp_line_valid_i  (trk_line_valid),
      .rsp_line_i        (trk_line),
      .rsp_credit_o      (rsp_hdr_credit),
      .rsp_free_o        (rsp_hdr_free),
      .rsp_valid_o       (trk_rsp_valid),
      .rsp_cls_o         (trk_rsp_cls),
      .rsp_peer_o        (trk_rsp_peer),
      .rsp_mark_o        (trk_rsp_mark),
      .rd_line_valid_o   (rd_line_valid),
      .rd_line_ready_i   (rd_line_ready),
      .rd_line_o         (rd_line),
      .wr_done_valid_o   (wr_done_valid),
      .wr_done_ready_i   (wr_done_ready),
      .wr_done_o         (wr_done),
      .ret_if_kept_i     (ret_if_kept),
      .ret_fit_o         (ret_fit),
      .port_room_o       (port_room),
      .port_take_o       (port_take)
  );

  // ---------------------------------------------------------------------
  // Link layer
  // ---------------------------------------------------------------------

  tl_flit_pack u_flit_pack (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .link_active_i     (link_active),
      .link_flush_i      (link_flush),
      .req_msg_valid_i   (req_msg_valid),
      .req_msg_ready_o   (req_msg_ready),
      .req_msg_i         (req_msg),
      .wdata_rd_en_o     (wdata_rd_en),
      .wdata_rd_block_o  (wdata_rd_block),
      .wdata_rd_line_o   (wdata_rd_line),
      .wdata_rd_data_i   (wdata_rd_data),
      .wdata_rd_strb_i   (wdata_rd_strb),
      .block_free_valid_o(pack_free_valid),
      .block_free_o      (pack_free_block),
      .rsp_msg_valid_i   (rsp_msg_valid),
      .rsp_msg_ready_o   (rsp_msg_ready),
      .rsp_msg_i         (rsp_msg),
      .rsp_data_valid_i  (rsp_data_valid),
      .rsp_data_ready_o  (rsp_data_ready),
      .rsp_data_i        (rsp_data),
      .rx_hdr_valid_i    (rx_hdr_valid),
      .rx_hdr_i          (rx_hdr),
      .req_hdr_credit_i  (req_hdr_credit),
      .req_data_credit_i (req_data_credit),
      .rsp_hdr_credit_i  (rsp_hdr_credit),
      .req_hdr_free_i    (req_hdr_free),
      .req_data_free_i   (req_data_free),
      .rsp_hdr_free_i    (rsp_hdr_free),
      .credit_cnt_o      (credit_cnt),
      .init_credit_o     (init_credit),
      .tx_beat_valid_o   (tx_beat_valid),
      .tx_beat_ready_i   (tx_beat_ready),
      .tx_beat_o         (tx_beat),
      .tx_beat_index_o   (tx_beat_index)
  );

  tl_retry u_retry (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_link),
      .link_active_i  (link_active),
      .link_flush_i   (link_flush),
      .send_init_i    (send_init),
      .init_i         (init_fields),
      .tx_beat_valid_i(tx_beat_valid),
      .tx_beat_ready_o(tx_beat_ready),
      .tx_beat_i      (tx_beat),
      .tx_beat_index_i(tx_beat_index),
      .credit_cnt_i   (credit_cnt),
      .pcs_tx_valid_o (pcs_tx_valid_o),
      .pcs_tx_ready_i (pcs_tx_ready_i),
      .pcs_tx_data_o  (pcs_tx_data_o),
      .pcs_tx_sof_o   (pcs_tx_sof_o),
      .pcs_link_up_i  (pcs_link_up_i),
      .pcs_rx_valid_i (pcs_rx_valid_i),
      .pcs_rx_data_i  (pcs_rx_data_i),
      .pcs_rx_sof_i   (pcs_rx_sof_i),
      .rx_hdr_valid_o (rx_hdr_valid),
      .rx_hdr_o       (rx_hdr),
      .rx_beat_valid_o(rx_beat_valid),
      .rx_beat_o      (rx_beat),
      .rx_beat_index_o(rx_beat_index),
      .retrain_o      (retrain_req),
      .status_o       (retry_status)
  );

  tl_flit_unpack u_flit_unpack (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .link_flush_i    (link_flush),
      .rx_beat_valid_i (rx_beat_valid),
      .rx_beat_i       (rx_beat),
      .rx_beat_index_i (rx_beat_index),
      .tgt_hdr_valid_o (tgt_hdr_valid),
      .tgt_hdr_o       (tgt_hdr),
      .tgt_line_valid_o(tgt_line_valid),
      .tgt_line_o      (tgt_line),
      .trk_hdr_valid_o (trk_hdr_valid),
      .trk_hdr_o       (trk_hdr),
      .trk_line_valid_o(trk_line_valid),
      .trk_line_o      (trk_line),
      .error_o         (unpack_error)
  );

  tl_link_ctrl u_link_ctrl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_link),
      .pcs_link_up_i  (pcs_link_up_i),
      .pcs_width_i    (link_width_e'(pcs_width_i)),
      .pcs_width_req_o(pcs_width_req_o),
      .pcs_retrain_o  (pcs_retrain_o),
      .retrain_req_i  (retrain_req),
      .rx_hdr_valid_i (rx_hdr_valid),
      .rx_hdr_i       (rx_hdr),
      .unpack_error_i (unpack_error),
      .init_credit_i  (init_credit),
      .send_init_o    (send_init),
      .init_o         (init_fields),
      .link_active_o  (link_active),
      .link_flush_o   (link_flush),
      .link_width_o   (link_width),
      .status_o       (link_status)
  );

  // ---------------------------------------------------------------------
  // Target path
  // ---------------------------------------------------------------------

  tl_target u_target (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_tgt),
      .link_flush_i     (link_flush),
      .req_hdr_valid_i  (tgt_hdr_valid),
      .req_hdr_i        (tgt_hdr),
      .req_line_valid_i (tgt_line_valid),
      .req_line_i       (tgt_line),
      .req_hdr_credit_o (req_hdr_credit),
      .req_data_credit_o(req_data_credit),
      .req_hdr_free_o   (req_hdr_free),
      .req_data_free_o  (req_data_free),
      .rsp_msg_valid_o  (rsp_msg_valid),
      .rsp_msg_ready_i  (rsp_msg_ready),
      .rsp_msg_o        (rsp_msg),
      .rsp_data_valid_o (rsp_data_valid),
      .rsp_data_ready_i (rsp_data_ready),
      .rsp_data_o       (rsp_data),
      .m_awvalid_o      (m_axi_awvalid_o),
      .m_awready_i      (m_axi_awready_i),
      .m_awid_o         (m_axi_awid_o),
      .m_awaddr_o       (m_axi_awaddr_o),
      .m_awlen_o        (m_axi_awlen_o),
      .m_awsize_o       (m_axi_awsize_o),
      .m_awburst_o      (m_axi_awburst_o),
      .m_awprot_o       (m_axi_awprot_o),
      .m_awatop_o       (m_axi_awatop_o),
      .m_wvalid_o       (m_axi_wvalid_o),
      .m_wready_i       (m_axi_wready_i),
      .m_wdata_o        (m_axi_wdata_o),
      .m_wstrb_o        (m_axi_wstrb_o),
      .m_wlast_o        (m_axi_wlast_o),
      .m_bvalid_i       (m_axi_bvalid_i),
      .m_bready_o       (m_axi_bready_o),
      .m_bid_i          (m_axi_bid_i),
      .m_bresp_i        (m_axi_bresp_i),
      .m_arvalid_o      (m_axi_arvalid_o),
      .m_arready_i      (m_axi_arready_i),
      .m_arid_o         (m_axi_arid_o),
      .m_araddr_o       (m_axi_araddr_o),
      .m_arlen_o        (m_axi_arlen_o),
      .m_arsize_o       (m_axi_arsize_o),
      .m_arburst_o      (m_axi_arburst_o),
      .m_arprot_o       (m_axi_arprot_o),
      .m_rvalid_i       (m_axi_rvalid_i),
      .m_rready_o       (m_axi_rready_o),
      .m_rid_i          (m_axi_rid_i),
      .m_rdata_i        (m_axi_rdata_i),
      .m_rresp_i        (m_axi_rresp_i),
      .m_rlast_i        (m_axi_rlast_i),
      .status_o         (tgt_status)
  );

  // ---------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------

  tl_csr u_csr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .psel_i          (apb_psel_i),
      .penable_i       (apb_penable_i),
      .pwrite_i        (apb_pwrite_i),
      .paddr_i         (apb_paddr_i),
      .pwdata_i        (apb_pwdata_i),
      .pstrb_i         (apb_pstrb_i),
      .pprot_i         (apb_pprot_i),
      .prdata_o        (apb_prdata_o),
      .pready_o        (apb_pready_o),
      .pslverr_o       (apb_pslverr_o),
      .cfg_ingress_o   (cfg_ingress),
      .cfg_rq_o        (cfg_rq),
      .cfg_sched_o     (cfg_sched),
      .cfg_wd_o        (cfg_wd),
      .cfg_cc_o        (cfg_cc),
      .cfg_trk_o       (cfg_trk),
      .cfg_link_o      (cfg_link),
      .cfg_tgt_o       (cfg_tgt),
      .cfg_defer_o     (cfg_defer),
      .sched_applied_i (sched_applied),
      .ingress_status_i(ingress_status),
      .sched_status_i  (sched_status),
      .wd_status_i     (wd_status),
      .cc_status_i     (cc_status),
      .link_status_i   (link_status),
      .retry_status_i  (retry_status),
      .tgt_status_i    (tgt_status),
      .defer_status_i  (defer_status),
      .irq_o           (irq_o)
  );

endmodule
