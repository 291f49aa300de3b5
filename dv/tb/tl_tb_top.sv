// Two endpoints back to back through the lane model
module tl_tb_top;
  import tl_pkg::*;
  import tl_tb_pkg::*;

  localparam time ClockPeriod = 2222ps;

  logic clk;
  logic [NumInst-1:0] rst_n;

  // The clock starts after reset has been asserted
  initial begin
    clk = 1'b0;
    #(2 * ClockPeriod);
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // AXI4 slave ports
  logic [NumInst-1:0][NumPorts-1:0] s_awvalid, s_awready, s_wvalid, s_wready, s_wlast;
  logic [NumInst-1:0][NumPorts-1:0] s_bvalid, s_bready, s_arvalid, s_arready;
  logic [NumInst-1:0][NumPorts-1:0] s_rvalid, s_rready, s_rlast;
  tb_id_t [NumInst-1:0][NumPorts-1:0] s_awid, s_bid, s_arid, s_rid;
  addr_t [NumInst-1:0][NumPorts-1:0] s_awaddr, s_araddr;
  axi_len_t [NumInst-1:0][NumPorts-1:0] s_awlen, s_arlen;
  axi_size_t [NumInst-1:0][NumPorts-1:0] s_awsize, s_arsize;
  logic [NumInst-1:0][NumPorts-1:0][1:0] s_awburst, s_arburst, s_bresp, s_rresp;
  axi_prot_t [NumInst-1:0][NumPorts-1:0] s_awprot, s_arprot;
  axi_qos_t [NumInst-1:0][NumPorts-1:0] s_awqos, s_arqos;
  axi_atop_t [NumInst-1:0][NumPorts-1:0] s_awatop;
  line_t [NumInst-1:0][NumPorts-1:0] s_wdata, s_rdata;
  strb_t [NumInst-1:0][NumPorts-1:0] s_wstrb;

  // AXI5 memory ports
  logic [NumInst-1:0] m_awvalid, m_awready, m_wvalid, m_wready, m_wlast, m_bvalid, m_bready;
  logic [NumInst-1:0] m_arvalid, m_arready, m_rvalid, m_rready, m_rlast;
  logic [NumInst-1:0][MstIdWidth-1:0] m_awid, m_bid, m_arid, m_rid;
  addr_t [NumInst-1:0] m_awaddr, m_araddr;
  axi_len_t [NumInst-1:0] m_awlen, m_arlen;
  axi_size_t [NumInst-1:0] m_awsize, m_arsize;
  logic [NumInst-1:0][1:0] m_awburst, m_arburst, m_bresp, m_rresp;
  axi_prot_t [NumInst-1:0] m_awprot, m_arprot;
  axi_atop_t [NumInst-1:0] m_awatop;
  line_t [NumInst-1:0] m_wdata, m_rdata;
  strb_t [NumInst-1:0] m_wstrb;

  // PCS
  logic [NumInst-1:0] pcs_tx_valid, pcs_tx_ready, pcs_tx_sof, pcs_rx_valid, pcs_rx_sof;
  line_t [NumInst-1:0] pcs_tx_data, pcs_rx_data;
  logic pcs_link_up;
  logic [NumInst-1:0][1:0] pcs_width, pcs_width_req;
  logic [NumInst-1:0] pcs_retrain;

  // APB
  logic [NumInst-1:0] apb_psel, apb_penable, apb_pwrite, apb_pready, apb_pslverr;
  logic [NumInst-1:0][ApbAddrWidth-1:0] apb_paddr;
  logic [NumInst-1:0][ApbDataWidth-1:0] apb_pwdata, apb_prdata;
  logic [NumInst-1:0][ApbStrbWidth-1:0] apb_pstrb;
  logic [NumInst-1:0][2:0] apb_pprot;
  logic [NumInst-1:0] irq;

  for (genvar inst = 0; inst < NumInst; inst++) begin : g_inst
    tl_top #(
        .AxiIdWidth(TbIdWidth)
    ) u_dut (
        .clk_i          (clk),
        .rst_ni         (rst_n[inst]),
        .s_axi_awvalid_i(s_awvalid[inst]),
        .s_axi_awready_o(s_awready[inst]),
        .s_axi_awid_i   (s_awid[inst]),
        .s_axi_awaddr_i (s_awaddr[inst]),
        .s_axi_awlen_i  (s_awlen[inst]),
        .s_axi_awsize_i (s_awsize[inst]),
        .s_axi_awburst_i(s_awburst[inst]),
        .s_axi_awprot_i (s_awprot[inst]),
        .s_axi_awqos_i  (s_awqos[inst]),
        .s_axi_awatop_i (s_awatop[inst]),
        .s_axi_wvalid_i (s_wvalid[inst]),
        .s_axi_wready_o (s_wready[inst]),
        .s_axi_wdata_i  (s_wdata[inst]),
        .s_axi_wstrb_i  (s_wstrb[inst]),
        .s_axi_wlast_i  (s_wlast[inst]),
        .s_axi_bvalid_o (s_bvalid[inst]),
        .s_axi_bready_i (s_bready[inst]),
        .s_axi_bid_o    (s_bid[inst]),
        .s_axi_bresp_o  (s_bresp[inst]),
        .s_axi_arvalid_i(s_arvalid[inst]),
        .s_axi_arready_o(s_arready[inst]),
        .s_axi_arid_i   (s_arid[inst]),
        .s_axi_araddr_i (s_araddr[inst]),
        .s_axi_arlen_i  (s_arlen[inst]),
        .s_axi_arsize_i (s_arsize[inst]),
        .s_axi_arburst_i(s_arburst[inst]),
        .s_axi_arprot_i (s_arprot[inst]),
        .s_axi_arqos_i  (s_arqos[inst]),
        .s_axi_rvalid_o (s_rvalid[inst]),
        .s_axi_rready_i (s_rready[inst]),
        .s_axi_rid_o    (s_rid[inst]),
        .s_axi_rdata_o  (s_rdata[inst]),
        .s_axi_rresp_o  (s_rresp[inst]),
        .s_axi_rlast_o  (s_rlast[inst]),
        .m_axi_awvalid_o(m_awvalid[inst]),
        .m_axi_awready_i(m_awready[inst]),
        .m_axi_awid_o   (m_awid[inst]),
        .m_axi_awaddr_o (m_awaddr[inst]),
        .m_axi_awlen_o  (m_awlen[inst]),
        .m_axi_awsize_o (m_awsize[inst]),
        .m_axi_awburst_o(m_awburst[inst]),
        .m_axi_awprot_o (m_awprot[inst]),
        .m_axi_awatop_o (m_awatop[inst]),
        .m_axi_wvalid_o (m_wvalid[inst]),
        .m_axi_wready_i (m_wready[inst]),
        .m_axi_wdata_o  (m_wdata[inst]),
        .m_axi_wstrb_o  (m_wstrb[inst]),
        .m_axi_wlast_o  (m_wlast[inst]),
        .m_axi_bvalid_i (m_bvalid[inst]),
        .m_axi_bready_o (m_bready[inst]),
        .m_axi_bid_i    (m_bid[inst]),
        .m_axi_bresp_i  (m_bresp[inst]),
        .m_axi_arvalid_o(m_arvalid[inst]),
        .m_axi_arready_i(m_arready[inst]),
        .m_axi_arid_o   (m_arid[inst]),
        .m_axi_araddr_o (m_araddr[inst]),
        .m_axi_arlen_o  (m_arlen[inst]),
        .m_axi_arsize_o (m_arsize[inst]),
        .m_axi_arburst_o(m_arburst[inst]),
        .m_axi_arprot_o (m_arprot[inst]),
        .m_axi_rvalid_i (m_rvalid[inst]),
        .m_axi_rready_o (m_rready[inst]),
        .m_axi_rid_i    (m_rid[inst]),
        .m_axi_rdata_i  (m_rdata[inst]),
        .m_axi_rresp_i  (m_rresp[inst]),
        .m_axi_rlast_i  (m_rlast[inst]),
        .pcs_tx_valid_o (pcs_tx_valid[inst]),
        .pcs_tx_ready_i (pcs_tx_ready[inst]),
        .pcs_tx_data_o  (pcs_tx_data[inst]),
        .pcs_tx_sof_o   (pcs_tx_sof[inst]),
        .pcs_rx_valid_i (pcs_rx_valid[inst]),
        .pcs_rx_data_i  (pcs_rx_data[inst]),
        .pcs_rx_sof_i   (pcs_rx_sof[inst]),
        .pcs_link_up_i  (pcs_link_up),
        .pcs_width_i    (pcs_width[inst]),
        .pcs_width_req_o(pcs_width_req[inst]),
        .pcs_retrain_o  (pcs_retrain[inst]),
        .apb_psel_i     (apb_psel[inst]),
        .apb_penable_i  (apb_penable[inst]),
        .apb_pwrite_i   (apb_pwrite[inst]),
        .apb_paddr_i    (apb_paddr[inst]),
        .apb_pwdata_i   (apb_pwdata[inst]),
        .apb_pstrb_i    (apb_pstrb[inst]),
        .apb_pprot_i    (apb_pprot[inst]),
        .apb_prdata_o   (apb_prdata[inst]),
        .apb_pready_o   (apb_pready[inst]),
        .apb_pslverr_o  (apb_pslverr[inst]),
        .irq_o          (irq[inst])
    );

    for (genvar port = 0; port < NumPorts; port++) begin : g_port
      tl_axi_master_bfm #(
          .Inst(inst),
          .Port(port)
      ) u_master (
          .clk_i    (clk),
          .rst_ni   (rst_n[inst]),
          .awvalid_o(s_awvalid[inst][port]),
          .awready_i(s_awready[inst][port]),
          .awid_o   (s_awid[inst][port]),
          .awaddr_o (s_awaddr[inst][port]),
          .awlen_o  (s_awlen[inst][port]),
          .awsize_o (s_awsize[inst][port]),
          .awburst_o(s_awburst[inst][port]),
          .awprot_o (s_awprot[inst][port]),
          .awqos_o  (s_awqos[inst][port]),
          .awatop_o (s_awatop[inst][port]),
          .wvalid_o (s_wvalid[inst][port]),
          .wready_i (s_wready[inst][port]),
          .wdata_o  (s_wdata[inst][port]),
          .wstrb_o  (s_wstrb[inst][port]),
          .wlast_o  (s_wlast[inst][port]),
          .bvalid_i (s_bvalid[inst][port]),
          .bready_o (s_bready[inst][port]),
          .bid_i    (s_bid[inst][port]),
          .bresp_i  (s_bresp[inst][port]),
          .arvalid_o(s_arvalid[inst][port]),
          .arready_i(s_arready[inst][port]),
          .arid_o   (s_arid[inst][port]),
          .araddr_o (s_araddr[inst][port]),
          .arlen_o  (s_arlen[inst][port]),
          .arsize_o (s_arsize[inst][port]),
          .arburst_o(s_arburst[inst][port]),
          .arprot_o (s_arprot[inst][port]),
          .arqos_o  (s_arqos[inst][port]),
          .rvalid_i (s_rvalid[inst][port]),
          .rready_o (s_rready[inst][port]),
          .rid_i    (s_rid[inst][port]),
          .rdata_i  (s_rdata[inst][port]),
          .rresp_i  (s_rresp[inst][port]),
          .rlast_i  (s_rlast[inst][port])
      );
    end

    tl_axi_mem_model #(
        .Inst(inst)
    ) u_memory (
        .clk_i    (clk),
        .rst_ni   (rst_n[inst]),
        .awvalid_i(m_awvalid[inst]),
        .awready_o(m_awready[inst]),
        .awid_i   (m_awid[inst]),
        .awaddr_i (m_awaddr[inst]),
        .awlen_i  (m_awlen[inst]),
        .awsize_i (m_awsize[inst]),
        .awburst_i(m_awburst[inst]),
        .awprot_i (m_awprot[inst]),
        .awatop_i (m_awatop[inst]),
        .wvalid_i (m_wvalid[inst]),
        .wready_o (m_wready[inst]),
        .wdata_i  (m_wdata[inst]),
        .wstrb_i  (m_wstrb[inst]),
        .wlast_i  (m_wlast[inst]),
        .bvalid_o (m_bvalid[inst]),
        .bready_i (m_bready[inst]),
        .bid_o    (m_bid[inst]),
        .bresp_o  (m_bresp[inst]),
        .arvalid_i(m_arvalid[inst]),
        .arready_o(m_arready[inst]),
        .arid_i   (m_arid[inst]),
        .araddr_i (m_araddr[inst]),
        .arlen_i  (m_arlen[inst]),
        .arsize_i (m_arsize[inst]),
        .arburst_i(m_arburst[inst]),
        .arprot_i (m_arprot[inst]),
        .rvalid_o (m_rvalid[inst]),
        .rready_i (m_rready[inst]),
        .rid_o    (m_rid[inst]),
        .rdata_o  (m_rdata[inst]),
        .rresp_o  (m_rresp[inst]),
        .rlast_o  (m_rlast[inst])
    );

    tl_apb_bfm #(
        .Inst(inst)
    ) u_apb (
        .clk_i    (clk),
        .rst_ni   (rst_n[inst]),
        .psel_o   (apb_psel[inst]),
        .penable_o(apb_penable[inst]),
        .pwrite_o (apb_pwrite[inst]),
        .paddr_o  (apb_paddr[inst]),
        .pwdata_o (apb_pwdata[inst]),
        .pstrb_o  (apb_pstrb[inst]),
        .pprot_o  (apb_pprot[inst]),
        .prdata_i (apb_prdata[inst]),
        .pready_i (apb_pready[inst]),
        .pslverr_i(apb_pslverr[inst])
    );

    bit reset_reported;

    // Master-side protocol checks
    always @(posedge clk) begin
      if (rst_n[inst] && m_rvalid[inst] && m_rready[inst] && !m_rlast[inst] &&
          $past(m_rvalid[inst] && m_rready[inst] && !m_rlast[inst]) && m_rid[inst] != $past(m_rid[inst]))
        tb_error($sformatf("memory %0d: read data interleaved", inst));
      if (!rst_n[inst] && !reset_reported &&
          {pcs_tx_valid[inst], pcs_retrain[inst], irq[inst], m_awvalid[inst], m_arvalid[inst],
           m_wvalid[inst], m_bready[inst], m_rready[inst], apb_pready[inst]} !== '0) begin
        reset_reported = 1;
        tb_error($sformatf("endpoint %0d: output not idle in reset (tx %b retrain %b irq %b aw %b ar %b w %b b %b r %b pready %b)",
                           inst, pcs_tx_valid[inst], pcs_retrain[inst], irq[inst], m_awvalid[inst],
                           m_arvalid[inst], m_wvalid[inst], m_bready[inst], m_rready[inst],
                           apb_pready[inst]));
      end
      if (rst_n[inst]) reset_reported = 0;
    end
  end

  tl_lane_model u_lanes (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .tx_valid_i (pcs_tx_valid),
      .tx_ready_o (pcs_tx_ready),
      .tx_data_i  (pcs_tx_data),
      .tx_sof_i   (pcs_tx_sof),
      .rx_valid_o (pcs_rx_valid),
      .rx_data_o  (pcs_rx_data),
      .rx_sof_o   (pcs_rx_sof),
      .link_up_o  (pcs_link_up),
      .width_o    (pcs_width),
      .width_req_i(pcs_width_req),
      .retrain_i  (pcs_retrain)
  );

  tl_flit_monitor u_flits (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .link_up_i (pcs_link_up),
      .tx_valid_i(pcs_tx_valid),
      .tx_ready_i(pcs_tx_ready),
      .tx_data_i (pcs_tx_data),
      .tx_sof_i  (pcs_tx_sof),
      .rx_valid_i(pcs_rx_valid),
      .rx_data_i (pcs_rx_data),
      .rx_sof_i  (pcs_rx_sof)
  );

  always @(posedge clk) cycle <= cycle + 1;

  `include "tl_tb_tests.svh"
  `include "tl_tb_tests_corner.svh"
  `include "tl_tb_tests_sched.svh"
  `include "tl_tb_tests_port_cap.svh"
  `include "tl_tb_tests_release.svh"
  `include "tl_tb_tests_space.svh"
  `include "tl_tb_tests_space_min.svh"
  `include "tl_tb_tests_retrain.svh"
  `include "tl_tb_tests_retry.svh"
  `include "tl_tb_tests_isolation.svh"
  `include "tl_tb_tests_isolation_modes.svh"
  `include "tl_tb_tests_isolation_review.svh"
  `include "tl_tb_tests_isolation_atomic.svh"
  `include "tl_tb_tests_slow_port.svh"
  `include "tl_tb_tests_long_wait.svh"
  `include "tl_tb_tests_shared_blocks.svh"
  `include "tl_tb_tests_ordered_masters.svh"
  `include "tl_tb_tests_peer.svh"
  `include "tl_tb_tests_peer_order.svh"
  `include "tl_tb_tests_peer_capped.svh"
  `include "tl_tb_tests_faults.svh"
  `include "tl_tb_tests_defer_limits.svh"
  `include "tl_tb_tests_defer_return.svh"

endmodule
