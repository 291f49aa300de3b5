// Reset from unknown state: every control output of tl_top must be known once reset is released

`timescale 1ns / 1ps

module tl_gate_reset_tb;
  import tl_pkg::*;

  localparam time ClockPeriod = 2.22ns;
  localparam int unsigned ResetCycles = 16;
  localparam int unsigned CheckCycles = 200;

  logic clk = 1'b0;
  logic rst_n;

  always #(ClockPeriod / 2) clk = ~clk;

  // Control outputs
  logic [NumPorts-1:0] s_awready, s_wready, s_bvalid, s_arready, s_rvalid, s_rlast;
  logic m_awvalid, m_wvalid, m_wlast, m_bready, m_arvalid, m_rready;
  logic pcs_tx_valid, pcs_tx_sof, pcs_retrain;
  logic [1:0] pcs_width_req;
  logic apb_pready, apb_pslverr, irq;

  // Data outputs, which may stay unknown while their valid is low
  logic [NumPorts-1:0][3:0] s_bid, s_rid;
  logic [NumPorts-1:0][AxiRespWidth-1:0] s_bresp, s_rresp;
  logic [NumPorts-1:0][AxiDataWidth-1:0] s_rdata;
  logic [MstIdWidth-1:0] m_awid, m_arid;
  logic [AxiAddrWidth-1:0] m_awaddr, m_araddr;
  logic [AxiLenWidth-1:0] m_awlen, m_arlen;
  logic [AxiSizeWidth-1:0] m_awsize, m_arsize;
  logic [AxiBurstWidth-1:0] m_awburst, m_arburst;
  logic [AxiProtWidth-1:0] m_awprot, m_arprot;
  logic [AxiAtopWidth-1:0] m_awatop;
  logic [AxiDataWidth-1:0] m_wdata, pcs_tx_data;
  logic [AxiStrbWidth-1:0] m_wstrb;
  logic [ApbDataWidth-1:0] apb_prdata;

  // Inputs are idle, with the link up so that link training starts right after reset
  tl_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axi_awvalid_i('0),
      .s_axi_awready_o(s_awready),
      .s_axi_awid_i   ('0),
      .s_axi_awaddr_i ('0),
      .s_axi_awlen_i  ('0),
      .s_axi_awsize_i ('0),
      .s_axi_awburst_i('0),
      .s_axi_awprot_i ('0),
      .s_axi_awqos_i  ('0),
      .s_axi_awatop_i ('0),
      .s_axi_wvalid_i ('0),
      .s_axi_wready_o (s_wready),
      .s_axi_wdata_i  ('0),
      .s_axi_wstrb_i  ('0),
      .s_axi_wlast_i  ('0),
      .s_axi_bvalid_o (s_bvalid),
      .s_axi_bready_i ('1),
      .s_axi_bid_o    (s_bid),
      .s_axi_bresp_o  (s_bresp),
      .s_axi_arvalid_i('0),
      .s_axi_arready_o(s_arready),
      .s_axi_arid_i   ('0),
      .s_axi_araddr_i ('0),
      .s_axi_arlen_i  ('0),
      .s_axi_arsize_i ('0),
      .s_axi_arburst_i('0),
      .s_axi_arprot_i ('0),
      .s_axi_arqos_i  ('0),
      .s_axi_rvalid_o (s_rvalid),
      .s_axi_rready_i ('1),
      .s_axi_rid_o    (s_rid),
      .s_axi_rdata_o  (s_rdata),
      .s_axi_rresp_o  (s_rresp),
      .s_axi_rlast_o  (s_rlast),
      .m_axi_awvalid_o(m_awvalid),
      .m_axi_awready_i(1'b1),
      .m_axi_awid_o   (m_awid),
      .m_axi_awaddr_o (m_awaddr),
      .m_axi_awlen_o  (m_awlen),
      .m_axi_awsize_o (m_awsize),
      .m_axi_awburst_o(m_awburst),
      .m_axi_awprot_o (m_awprot),
      .m_axi_awatop_o (m_awatop),
      .m_axi_wvalid_o (m_wvalid),
      .m_axi_wready_i (1'b1),
      .m_axi_wdata_o  (m_wdata),
      .m_axi_wstrb_o  (m_wstrb),
      .m_axi_wlast_o  (m_wlast),
      .m_axi_bvalid_i (1'b0),
      .m_axi_bready_o (m_bready),
      .m_axi_bid_i    ('0),
      .m_axi_bresp_i  ('0),
      .m_axi_arvalid_o(m_arvalid),
      .m_axi_arready_i(1'b1),
      .m_axi_arid_o   (m_arid),
      .m_axi_araddr_o (m_araddr),
      .m_axi_arlen_o  (m_arlen),
      .m_axi_arsize_o (m_arsize),
      .m_axi_arburst_o(m_arburst),
      .m_axi_arprot_o (m_arprot),
      .m_axi_rvalid_i (1'b0),
      .m_axi_rready_o (m_rready),
      .m_axi_rid_i    ('0),
      .m_axi_rdata_i  ('0),
      .m_axi_rresp_i  ('0),
      .m_axi_rlast_i  (1'b0),
      .pcs_tx_valid_o (pcs_tx_valid),
      .pcs_tx_ready_i (1'b1),
      .pcs_tx_data_o  (pcs_tx_data),
      .pcs_tx_sof_o   (pcs_tx_sof),
      .pcs_rx_valid_i (1'b0),
      .pcs_rx_data_i  ('0),
      .pcs_rx_sof_i   (1'b0),
      .pcs_link_up_i  (1'b1),
      .pcs_width_i    (2'd0),
      .pcs_width_req_o(pcs_width_req),
      .pcs_retrain_o  (pcs_retrain),
      .apb_psel_i     (1'b0),
      .apb_penable_i  (1'b0),
      .apb_pwrite_i   (1'b0),
      .apb_paddr_i    ('0),
      .apb_pwdata_i   ('0),
      .apb_pstrb_i    ('0),
      .apb_pprot_i    ('0),
      .apb_prdata_o   (apb_prdata),
      .apb_pready_o   (apb_pready),
      .apb_pslverr_o  (apb_pslverr),
      .irq_o          (irq)
  );

  `define TL_CHECK_KNOWN(signal, name) \
    if ($isunknown(signal)) begin \
      $error("%s: %s is unknown (%b)", when, name, signal); \
      errors++; \
    end

  function automatic int unsigned check_controls(input string when);
    int unsigned errors = 0;
    `TL_CHECK_KNOWN(s_awready, "s_axi_awready_o")
    `TL_CHECK_KNOWN(s_wready, "s_axi_wready_o")
    `TL_CHECK_KNOWN(s_bvalid, "s_axi_bvalid_o")
    `TL_CHECK_KNOWN(s_arready, "s_axi_arready_o")
    `TL_CHECK_KNOWN(s_rvalid, "s_axi_rvalid_o")
    `TL_CHECK_KNOWN(m_awvalid, "m_axi_awvalid_o")
    `TL_CHECK_KNOWN(m_wvalid, "m_axi_wvalid_o")
    `TL_CHECK_KNOWN(m_bready, "m_axi_bready_o")
    `TL_CHECK_KNOWN(m_arvalid, "m_axi_arvalid_o")
    `TL_CHECK_KNOWN(m_rready, "m_axi_rready_o")
    `TL_CHECK_KNOWN(pcs_tx_valid, "pcs_tx_valid_o")
    `TL_CHECK_KNOWN(pcs_tx_sof, "pcs_tx_sof_o")
    `TL_CHECK_KNOWN(pcs_width_req, "pcs_width_req_o")
    `TL_CHECK_KNOWN(pcs_retrain, "pcs_retrain_o")
    `TL_CHECK_KNOWN(apb_pready, "apb_pready_o")
    `TL_CHECK_KNOWN(apb_pslverr, "apb_pslverr_o")
    `TL_CHECK_KNOWN(irq, "irq_o")

    // LAST travels with the beat, so it counts only while its valid is high
    `TL_CHECK_KNOWN(s_rlast & s_rvalid, "s_axi_rlast_o")
    `TL_CHECK_KNOWN(m_wlast & m_wvalid, "m_axi_wlast_o")
    return errors;
  endfunction

  `undef TL_CHECK_KNOWN

  initial begin
    int unsigned errors;

    // Reset from unknown state
    errors = 0;
    rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #(ClockPeriod / 4) rst_n = 1'b1;

    // Known from the first edge after release on
    for (int unsigned cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      errors += check_controls($sformatf("cycle %0d after reset", cycle));
      if (errors > 20) break;
    end

    if (errors == 0) $display("TEST PASSED: control outputs known for %0d cycles after reset",
                              CheckCycles);
    else $display("TEST FAILED: %0d unknown control outputs seen", errors);
    $finish;
  end
endmodule
