// The request queue, scheduler, watchdog, congestion controller and tracker, wired as in the block

module grant_path_units
  import tl_pkg::*;
#(
    parameter int unsigned AxiIdWidth = 4
) (
    input logic        clk_i,
    input logic        rst_ni,
    input cfg_rq_t     cfg_rq_i,
    input cfg_sched_t  cfg_sched_i,
    input cfg_wd_t     cfg_wd_i,
    input cfg_cc_t     cfg_cc_i,
    input cfg_trk_t    cfg_trk_i,
    input cfg_defer_t  cfg_defer_i,
    input logic        link_active_i,
    input logic        link_flush_i,
    input link_width_e link_width_i,

    output logic cfg_applied_o,

    // Ingress side of the request queue
    input  rq_rsv_t   [NumPorts-1:0][1:0] rsv_i,
    output logic      [NumPorts-1:0][1:0] rsv_open_o,
    output logic      [NumPorts-1:0][1:0] rsv_grant_o,
    input  logic      [NumPorts-1:0]      req_valid_i,
    output logic      [NumPorts-1:0]      req_ready_o,
    input  rq_req_t   [NumPorts-1:0]      req_i,
    output rq_entry_t                     alloc_entry_o,
    output rq_block_t                     alloc_block_o,
    input  logic      [NumPorts-1:0]      wdata_valid_i,
    output logic      [NumPorts-1:0]      wdata_ready_o,
    input  rq_wdata_t [NumPorts-1:0]      wdata_i,

    // Packer side
    input  logic        data_rd_en_i,
    input  rq_block_t   data_rd_block_i,
    input  line_index_t data_rd_line_i,
    output line_t       data_rd_data_o,
    output strb_t       data_rd_strb_o,
    input  logic        pack_free_valid_i,
    input  rq_block_t   pack_free_block_i,
    output logic        req_msg_valid_o,
    input  logic        req_msg_ready_i,
    output req_msg_t    req_msg_o,

    // Response VC
    input  logic      rsp_hdr_valid_i,
    input  rsp_hdr_t  rsp_hdr_i,
    input  logic      rsp_line_valid_i,
    input  rsp_line_t rsp_line_i,
    output logic      rsp_credit_o,
    output credit_t   rsp_free_o,

    // Ingress side of the tracker
    output logic     [NumPorts-1:0] rd_line_valid_o,
    input  logic     [NumPorts-1:0] rd_line_ready_i,
    output rd_line_t [NumPorts-1:0] rd_line_o,
    output logic     [NumPorts-1:0] wr_done_valid_o,
    input  logic     [NumPorts-1:0] wr_done_ready_i,
    output wr_done_t [NumPorts-1:0] wr_done_o
);

  // ---------------------------------------------------------------------------------------------
  // Grant path wiring
  // ---------------------------------------------------------------------------------------------

  // The nets between the request queue, the scheduler and the tracker exist only in this module,
  // and the testbench checks none of them, so a new grant stage is rewired here alone.

  rq_head_t [NumClasses-1:0][1:0] head;
  rq_head_t [NumClasses-1:0][1:0] head_next;
  rq_head_t [NumClasses-1:0][1:0] head_if_kept;
  rq_head_t [NumClasses-1:0][1:0] head_if_popped;
  head_fit_t [NumClasses-1:0][1:0] head_fit;
  tags_free_t tags_free;
  logic [1:0] trk_ready;
  grant_t grant;
  logic pop_valid;
  rq_pop_t pop;
  logic [NumClasses-1:0] wd_expired;
  rate_t [NumClasses-1:0] cc_rate;
  logic flush_free_valid;
  logic flush_free_ready;
  rq_block_t flush_free_block;
  logic rsp_valid;
  class_t rsp_cls;
  peer_t rsp_peer;
  logic rsp_mark;
  logic [NumPeers-1:0] peer_limited;
  logic [NumPeers-1:0] peer_deep;
  logic peer_limits_on;
  head_flags_t [NumClasses-1:0][1:0] head_flags;
  head_flags_t [NumClasses-1:0][1:0] head_next_flags;
  rq_ret_head_t ret_head;
  rq_ret_head_t ret_if_kept;
  head_fit_t ret_fit;
  port_room_t [NumPorts-1:0] port_room;
  logic [NumClasses-1:0] class_limited;
  logic [NumPortLists-1:0] port_busy;
  logic [NumPortLists-1:0] port_drain;
  logic [NumPortLists-1:0] port_limited;
  logic [NumPortLists-1:0] port_stalling;
  logic [NumPortLists-1:0] port_take;
  logic defer_ok;
  logic refill_req;
  logic [NumClasses-1:0] front_due;
  logic [NumClasses-1:0] front_held;
  logic [NumClasses-1:0] front_taken;

  // Status outputs go to the register block, which is not part of this harness
  /* verilator lint_off UNUSEDSIGNAL */
  sched_status_t sched_status;
  wd_status_t wd_status;
  cc_status_t cc_status;
  defer_status_t defer_status;
  /* verilator lint_on UNUSEDSIGNAL */

  tl_req_queue u_req_queue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_rq_i),
      .rsv_i             (rsv_i),
      .rsv_open_o        (rsv_open_o),
      .rsv_grant_o       (rsv_grant_o),
      .req_valid_i       (req_valid_i),
      .req_ready_o       (req_ready_o),
      .req_i             (req_i),
      .alloc_entry_o     (alloc_entry_o),
      .alloc_block_o     (alloc_block_o),
      .wdata_valid_i     (wdata_valid_i),
      .wdata_ready_o     (wdata_ready_o),
      .wdata_i           (wdata_i),
      .head_o            (head),
      .head_next_o       (head_next),
      .head_if_kept_o    (head_if_kept),
      .head_if_popped_o  (head_if_popped),
      .head_flags_o      (head_flags),
      .head_next_flags_o (head_next_flags),
      .pop_i             (grant),
      .pop_valid_o       (pop_valid),
      .pop_o             (pop),
      .data_rd_en_i      (data_rd_en_i),
      .data_rd_block_i   (data_rd_block_i),
      .data_rd_line_i    (data_rd_line_i),
      .data_rd_data_o    (data_rd_data_o),
      .data_rd_strb_o    (data_rd_strb_o),
      .pack_free_valid_i (pack_free_valid_i),
      .pack_free_block_i (pack_free_block_i),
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
      .cfg_i          (cfg_sched_i),
      .cfg_applied_o  (cfg_applied_o),
      .link_active_i  (link_active_i),
      .link_width_i   (link_width_i),
      .head_i         (head),
      .head_next_i    (head_next),
      .head_fit_i     (head_fit),
      .tags_free_i    (tags_free),
      .trk_ready_i    (trk_ready),
      .wd_expired_i   (wd_expired),
      .cc_rate_i      (cc_rate),
      .cc_mode_i      (cfg_cc_i.mode),
      .head_flags_i   (head_flags),
      .head_next_flags_i(head_next_flags),
      .cfg_defer_i    (cfg_defer_i),
      .ret_head_i     (ret_head),
      .ret_fit_i      (ret_fit),
      .port_busy_i    (port_busy),
      .port_drain_i   (port_drain),
      .port_limited_i (port_limited),
      .port_take_i    (port_take),
      .defer_ok_i     (defer_ok),
      .refill_req_i   (refill_req),
      .class_limited_o(class_limited),
      .peer_limits_on_o(peer_limits_on),
      .port_stalling_o(port_stalling),
      .grant_o        (grant),
      .status_o       (sched_status)
  );

  tl_watchdog u_watchdog (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_wd_i),
      .head_i       (head),
      .head_next_i  (head_next),
      .grant_i      (grant),
      .front_held_i (front_held),
      .front_taken_i(front_taken),
      .expired_o    (wd_expired),
      .front_due_o  (front_due),
      .status_o     (wd_status)
  );

  tl_cc u_cc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i         (cfg_cc_i),
      .link_width_i  (link_width_i),
      .rsp_valid_i   (rsp_valid),
      .rsp_cls_i     (rsp_cls),
      .rsp_peer_i    (rsp_peer),
      .rsp_mark_i    (rsp_mark),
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
      .cfg_i             (cfg_trk_i),
      .link_active_i     (link_active_i),
      .link_flush_i      (link_flush_i),
      .head_if_kept_i    (head_if_kept),
      .head_if_popped_i  (head_if_popped),
      .head_fit_o        (head_fit),
      .tags_free_o       (tags_free),
      .ready_o           (trk_ready),
      .grant_i           (grant),
      .pop_valid_i       (pop_valid),
      .pop_i             (pop),
      .flush_free_valid_o(flush_free_valid),
      .flush_free_ready_i(flush_free_ready),
      .flush_free_block_o(flush_free_block),
      .req_msg_valid_o   (req_msg_valid_o),
      .req_msg_ready_i   (req_msg_ready_i),
      .req_msg_o         (req_msg_o),
      .rsp_hdr_valid_i   (rsp_hdr_valid_i),
      .rsp_hdr_i         (rsp_hdr_i),
      .rsp_line_valid_i  (rsp_line_valid_i),
      .rsp_line_i        (rsp_line_i),
      .rsp_credit_o      (rsp_credit_o),
      .rsp_free_o        (rsp_free_o),
      .rsp_valid_o       (rsp_valid),
      .rsp_cls_o         (rsp_cls),
      .rsp_peer_o        (rsp_peer),
      .rsp_mark_o        (rsp_mark),
      .rd_line_valid_o   (rd_line_valid_o),
      .rd_line_ready_i   (rd_line_ready_i),
      .rd_line_o         (rd_line_o),
      .wr_done_valid_o   (wr_done_valid_o),
      .wr_done_ready_i   (wr_done_ready_i),
      .wr_done_o         (wr_done_o),
      .ret_if_kept_i     (ret_if_kept),
      .ret_fit_o         (ret_fit),
      .port_room_o       (port_room),
      .port_take_o       (port_take)
  );

endmodule
