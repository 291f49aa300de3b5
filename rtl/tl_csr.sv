module tl_csr
  import tl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic [ApbDataWidth-1:0] pwdata_i,
    input  logic [ApbStrbWidth-1:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic [ApbDataWidth-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,

    // Configuration
    output cfg_ingress_t cfg_ingress_o,
    output cfg_rq_t      cfg_rq_o,
    output cfg_sched_t   cfg_sched_o,
    output cfg_wd_t      cfg_wd_o,
    output cfg_cc_t      cfg_cc_o,
    output cfg_trk_t     cfg_trk_o,
    output cfg_link_t    cfg_link_o,
    output cfg_tgt_t     cfg_tgt_o,
    input  logic         sched_applied_i,

    // Status and events
    input ingress_status_t [NumPorts-1:0] ingress_status_i,
    input sched_status_t                  sched_status_i,
    input wd_status_t                     wd_status_i,
    input cc_status_t                     cc_status_i,
    input link_status_t                   link_status_i,
    input retry_status_t                  retry_status_i,
    input tgt_status_t                    tgt_status_i,

    output logic irq_o
);
endmodule
