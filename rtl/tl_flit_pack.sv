module tl_flit_pack
  import tl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic link_active_i,
    input logic link_flush_i,

    // Request VC
    input  logic        req_msg_valid_i,
    output logic        req_msg_ready_o,
    input  req_msg_t    req_msg_i,
    output logic        wdata_rd_en_o,
    output rq_block_t   wdata_rd_block_o,
    output line_index_t wdata_rd_line_o,
    input  line_t       wdata_rd_data_i,
    input  strb_t       wdata_rd_strb_i,
    output logic        block_free_valid_o,
    output rq_block_t   block_free_o,

    // Response VC
    input  logic     rsp_msg_valid_i,
    output logic     rsp_msg_ready_o,
    input  rsp_hdr_t rsp_msg_i,
    input  logic     rsp_data_valid_i,
    output logic     rsp_data_ready_o,
    input  line_t    rsp_data_i,

    // Peer credits from every good received header
    input logic      rx_hdr_valid_i,
    input flit_hdr_t rx_hdr_i,

    // Own credit returns
    input  logic        req_hdr_credit_i,
    input  logic        req_data_credit_i,
    input  logic        rsp_hdr_credit_i,
    input  credit_t     req_hdr_free_i,
    input  credit_t     req_data_free_i,
    input  credit_t     rsp_hdr_free_i,
    output credit_cnt_t credit_cnt_o,
    output credit_cnt_t init_credit_o,

    // Flit beats to the retry unit, slots 0 and 15 left zero
    output logic                       tx_beat_valid_o,
    input  logic                       tx_beat_ready_i,
    output line_t                      tx_beat_o,
    output logic  [BeatIndexWidth-1:0] tx_beat_index_o
);
endmodule
