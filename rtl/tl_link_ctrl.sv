module tl_link_ctrl
  import tl_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input cfg_link_t cfg_i,

    // PCS sideband
    input  logic        pcs_link_up_i,
    input  link_width_e pcs_width_i,
    output link_width_e pcs_width_req_o,
    output logic        pcs_retrain_o,
    input  logic        retrain_req_i,

    // Received headers
    input logic      rx_hdr_valid_i,
    input flit_hdr_t rx_hdr_i,
    input logic      unpack_error_i,

    // Initialization flits
    input  credit_cnt_t  init_credit_i,
    output logic         send_init_o,
    output init_fields_t init_o,

    output logic         link_active_o,
    output logic         link_flush_o,
    output link_width_e  link_width_o,
    output link_status_t status_o
);
endmodule
