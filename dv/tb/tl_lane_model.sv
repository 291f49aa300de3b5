// Lanes and PCS between two endpoints
module tl_lane_model
  import tl_pkg::*;
  import tl_tb_pkg::*;
(
    input logic clk_i,
    input logic [NumInst-1:0] rst_ni,

    input  logic [NumInst-1:0]       tx_valid_i,
    output logic [NumInst-1:0]       tx_ready_o,
    input  line_t [NumInst-1:0]      tx_data_i,
    input  logic [NumInst-1:0]       tx_sof_i,
    output logic [NumInst-1:0]       rx_valid_o,
    output line_t [NumInst-1:0]      rx_data_o,
    output logic [NumInst-1:0]       rx_sof_o,
    output logic                     link_up_o,
    output logic [NumInst-1:0][1:0]  width_o,
    input  logic [NumInst-1:0][1:0]  width_req_i,
    input  logic [NumInst-1:0]       retrain_i
);

  logic [NumInst-1:0] retrain_q = '0;
  logic link_up_q = 1'b0;
  logic lose;
  longint unsigned lose_until = 0;

  assign link_up_o = link_up_q;

  // A retrain keeps link up and loses every beat while it runs
  always @(posedge clk_i) begin
    retrain_q <= retrain_i;
    if ((retrain_i & ~retrain_q) != '0 && lose_until <= cycle) begin
      lose_until = cycle + lane_retrain_cycles;
      lane_retrains++;
    end
    link_up_q <= lane_link_up;
  end

  assign lose = lose_until > cycle;

  // Node of each sender, from its init flits
  node_t [NumInst-1:0] sender_node;

  for (genvar dir = 0; dir < NumInst; dir++) begin : g_dir
    link_width_e width;
    logic tx_ready;
    line_t tx_data;

    tl_lane_switch #(
        .Dir(dir)
    ) u_switch (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni[dir]),
        .link_up_i (link_up_o),
        .far_node_i(sender_node[1-dir]),
        .node_o    (sender_node[dir]),
        .tx_valid_i(tx_valid_i[dir]),
        .tx_ready_i(tx_ready),
        .tx_data_i (tx_data_i[dir]),
        .tx_sof_i  (tx_sof_i[dir]),
        .tx_data_o (tx_data)
    );

    // Each direction follows its sender's request and keeps its width while
    // the sender is in reset.
    tl_lane_pipe #(
        .Dir(dir)
    ) u_pipe (
        .clk_i       (clk_i),
        .link_up_i   (link_up_o),
        .lose_i      (lose),
        .width_req_i (link_width_e'(width_req_i[dir])),
        .width_hold_i(!rst_ni[dir]),
        .width_o     (width),
        .tx_valid_i  (tx_valid_i[dir]),
        .tx_ready_o  (tx_ready),
        .tx_data_i   (tx_data),
        .tx_sof_i    (tx_sof_i[dir]),
        .rx_valid_o  (rx_valid_o[1-dir]),
        .rx_data_o   (rx_data_o[1-dir]),
        .rx_sof_o    (rx_sof_o[1-dir])
    );

    assign width_o[dir] = width;
    assign tx_ready_o[dir] = tx_ready;
  end

endmodule
