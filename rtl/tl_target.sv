module tl_target
  import tl_pkg::*;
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
endmodule
