module tl_flit_unpack
  import tl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic link_flush_i,

    // Beats of accepted data flits, never stalled
    input logic                       rx_beat_valid_i,
    input line_t                      rx_beat_i,
    input logic  [BeatIndexWidth-1:0] rx_beat_index_i,

    // Request VC to the target
    output logic      tgt_hdr_valid_o,
    output req_hdr_t  tgt_hdr_o,
    output logic      tgt_line_valid_o,
    output req_line_t tgt_line_o,

    // Response VC to the tracker
    output logic      trk_hdr_valid_o,
    output rsp_hdr_t  trk_hdr_o,
    output logic      trk_line_valid_o,
    output rsp_line_t trk_line_o,

    output logic error_o
);
endmodule
