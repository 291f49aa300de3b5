module tl_retry
  import tl_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input cfg_link_t    cfg_i,
    input logic         link_active_i,
    input logic         link_flush_i,
    input logic         send_init_i,
    input init_fields_t init_i,

    // Flit beats from the packer
    input  logic                             tx_beat_valid_i,
    output logic                             tx_beat_ready_o,
    input  line_t                            tx_beat_i,
    input  logic        [BeatIndexWidth-1:0] tx_beat_index_i,
    input  credit_cnt_t                      credit_cnt_i,

    // PCS
    output logic  pcs_tx_valid_o,
    input  logic  pcs_tx_ready_i,
    output line_t pcs_tx_data_o,
    output logic  pcs_tx_sof_o,
    input  logic  pcs_rx_valid_i,
    input  line_t pcs_rx_data_i,
    input  logic  pcs_rx_sof_i,

    // Receive side
    output logic                           rx_hdr_valid_o,
    output flit_hdr_t                      rx_hdr_o,
    output logic                           rx_beat_valid_o,
    output line_t                          rx_beat_o,
    output logic      [BeatIndexWidth-1:0] rx_beat_index_o,

    output logic          retrain_o,
    output retry_status_t status_o
);
endmodule
