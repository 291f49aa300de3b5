module tl_ingress
  import tl_pkg::*;
#(
    parameter int unsigned AxiIdWidth = 4,
    parameter int unsigned PortIndex  = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_ingress_t cfg_i,

    // AXI4 slave with AWATOP
    input  logic                          s_awvalid_i,
    output logic                          s_awready_o,
    input  logic      [   AxiIdWidth-1:0] s_awid_i,
    input  addr_t                         s_awaddr_i,
    input  axi_len_t                      s_awlen_i,
    input  axi_size_t                     s_awsize_i,
    input  logic      [AxiBurstWidth-1:0] s_awburst_i,
    input  axi_prot_t                     s_awprot_i,
    input  axi_qos_t                      s_awqos_i,
    input  axi_atop_t                     s_awatop_i,
    input  logic                          s_wvalid_i,
    output logic                          s_wready_o,
    input  line_t                         s_wdata_i,
    input  strb_t                         s_wstrb_i,
    input  logic                          s_wlast_i,
    output logic                          s_bvalid_o,
    input  logic                          s_bready_i,
    output logic      [   AxiIdWidth-1:0] s_bid_o,
    output logic      [ AxiRespWidth-1:0] s_bresp_o,
    input  logic                          s_arvalid_i,
    output logic                          s_arready_o,
    input  logic      [   AxiIdWidth-1:0] s_arid_i,
    input  addr_t                         s_araddr_i,
    input  axi_len_t                      s_arlen_i,
    input  axi_size_t                     s_arsize_i,
    input  logic      [AxiBurstWidth-1:0] s_arburst_i,
    input  axi_prot_t                     s_arprot_i,
    input  axi_qos_t                      s_arqos_i,
    output logic                          s_rvalid_o,
    input  logic                          s_rready_i,
    output logic      [   AxiIdWidth-1:0] s_rid_o,
    output line_t                         s_rdata_o,
    output logic      [ AxiRespWidth-1:0] s_rresp_o,
    output logic                          s_rlast_o,

    // Sub-requests to the request queue. The queue offers one header entry
    // and one block to whichever port it makes ready.
    output logic      rq_req_valid_o,
    input  logic      rq_req_ready_i,
    output rq_req_t   rq_req_o,
    input  rq_entry_t rq_alloc_entry_i,
    input  rq_block_t rq_alloc_block_i,
    output logic      rq_wdata_valid_o,
    input  logic      rq_wdata_ready_i,
    output rq_wdata_t rq_wdata_o,

    // Responses from the tracker
    input  logic     rd_line_valid_i,
    output logic     rd_line_ready_o,
    input  rd_line_t rd_line_i,
    input  logic     wr_done_valid_i,
    output logic     wr_done_ready_o,
    input  wr_done_t wr_done_i,

    output ingress_status_t status_o
);
endmodule
