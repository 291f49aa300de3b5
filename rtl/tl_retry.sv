// Link retry: sequence numbers, CRC, ack and NAK, go-back-N replay and the retrain request. The
// transmitter and receiver are separate units and share only the ack and NAK state.

`include "tl_assert.svh"

module tl_retry
  import tl_pkg::*;
#(
    parameter int unsigned SequenceWidth = tl_pkg::SeqWidth,
    parameter int unsigned ReplayDepth = tl_pkg::ReplayFlits,
    parameter int unsigned FlitBeats = tl_pkg::BeatsPerFlit,
    parameter int unsigned TimerWidth = tl_pkg::CycleCountWidth,
    localparam int unsigned IndexWidth = (FlitBeats > 1) ? $clog2(FlitBeats) : 1
) (
    input logic         clk_i,
    input logic         rst_ni,
    input cfg_link_t    cfg_i,
    input logic         link_active_i,
    input logic         link_flush_i,
    input logic         send_init_i,
    input init_fields_t init_i,

    // Flit beats from the packer
    input  logic                         tx_beat_valid_i,
    output logic                         tx_beat_ready_o,
    input  line_t                        tx_beat_i,
    input  logic        [IndexWidth-1:0] tx_beat_index_i,
    input  credit_cnt_t                  credit_cnt_i,

    // PCS
    output logic  pcs_tx_valid_o,
    input  logic  pcs_tx_ready_i,
    output line_t pcs_tx_data_o,
    output logic  pcs_tx_sof_o,
    input  logic  pcs_link_up_i,
    input  logic  pcs_rx_valid_i,
    input  line_t pcs_rx_data_i,
    input  logic  pcs_rx_sof_i,

    // Receive side
    output logic                       rx_hdr_valid_o,
    output flit_hdr_t                  rx_hdr_o,
    output logic                       rx_beat_valid_o,
    output line_t                      rx_beat_o,
    output logic      [IndexWidth-1:0] rx_beat_index_o,

    output logic          retrain_o,
    output retry_status_t status_o
);

  logic [SequenceWidth-1:0] rx_ack;
  logic                     nak_req;
  logic                     peer_hdr_valid;
  logic [SequenceWidth-1:0] peer_ack;
  logic                     peer_nak;

  tl_retry_tx #(
      .SequenceWidth(SequenceWidth),
      .ReplayDepth  (ReplayDepth),
      .FlitBeats    (FlitBeats),
      .TimerWidth   (TimerWidth)
  ) u_tx (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .link_active_i     (link_active_i),
      .link_flush_i      (link_flush_i),
      .send_init_i       (send_init_i),
      .init_i            (init_i),
      .tx_beat_valid_i   (tx_beat_valid_i),
      .tx_beat_ready_o   (tx_beat_ready_o),
      .tx_beat_i         (tx_beat_i),
      .tx_beat_index_i   (tx_beat_index_i),
      .credit_cnt_i      (credit_cnt_i),
      .rx_ack_i          (rx_ack),
      .nak_req_i         (nak_req),
      .peer_hdr_valid_i  (peer_hdr_valid),
      .peer_ack_i        (peer_ack),
      .peer_nak_i        (peer_nak),
      .pcs_tx_valid_o    (pcs_tx_valid_o),
      .pcs_tx_ready_i    (pcs_tx_ready_i),
      .pcs_tx_data_o     (pcs_tx_data_o),
      .pcs_tx_sof_o      (pcs_tx_sof_o),
      .pcs_link_up_i     (pcs_link_up_i),
      .retrain_o         (retrain_o),
      .nak_sent_evt_o    (status_o.nak_sent_evt),
      .nak_received_evt_o(status_o.nak_received_evt),
      .replay_evt_o      (status_o.replay_evt),
      .timeout_evt_o     (status_o.timeout_evt)
  );

  tl_retry_rx #(
      .SequenceWidth(SequenceWidth),
      .FlitBeats    (FlitBeats)
  ) u_rx (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .link_active_i   (link_active_i),
      .link_flush_i    (link_flush_i),
      .pcs_rx_valid_i  (pcs_rx_valid_i),
      .pcs_rx_data_i   (pcs_rx_data_i),
      .pcs_rx_sof_i    (pcs_rx_sof_i),
      .rx_hdr_valid_o  (rx_hdr_valid_o),
      .rx_hdr_o        (rx_hdr_o),
      .rx_beat_valid_o (rx_beat_valid_o),
      .rx_beat_o       (rx_beat_o),
      .rx_beat_index_o (rx_beat_index_o),
      .rx_ack_o        (rx_ack),
      .nak_req_o       (nak_req),
      .peer_hdr_valid_o(peer_hdr_valid),
      .peer_ack_o      (peer_ack),
      .peer_nak_o      (peer_nak),
      .crc_error_evt_o (status_o.crc_error_evt)
  );

  `TL_ASSERT(FlushOnlyWhenDown_A, link_flush_i |=> !link_active_i)

endmodule
