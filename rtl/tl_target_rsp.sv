// Response assembly of the target. A response header is queued only once all its data lines
// sit in the line FIFO, so the packer, which never waits inside a message, can take the
// header and then every line back to back. The line FIFO is a RAM, and a line written into it
// can take three cycles to reach its output, so headers pass a two-stage delay before they
// join the header FIFO. Node errors and atomic stores get zero lines.

`include "tl_assert.svh"

module tl_target_rsp
  import tl_pkg::*;
  import tl_target_pkg::*;
(
    input logic  clk_i,
    input logic  rst_ni,
    input node_t node_id_i,
    input logic  link_flush_i,

    // Finished responses and read data
    input  logic     push_valid_i,
    output logic     push_ready_o,
    input  tgt_rsp_t push_i,
    input  logic     line_valid_i,
    output logic     line_ready_o,
    input  line_t    line_i,

    // Response VC to the packer
    output logic     rsp_msg_valid_o,
    input  logic     rsp_msg_ready_i,
    output rsp_hdr_t rsp_msg_o,
    output logic     rsp_data_valid_o,
    input  logic     rsp_data_ready_i,
    output line_t    rsp_data_o
);

  localparam int unsigned HdrDepth = 8;
  localparam int unsigned LineDepth = 32;
  localparam int unsigned HdrDelay = 2;
  localparam int unsigned HdrCountWidth = $clog2(HdrDepth + 1);

  logic                                  hdr_valid;
  logic                                  hdr_pop;
  tgt_rsp_t                              hdr;
  logic                                  line_fifo_valid;
  logic                                  line_pop;
  line_t                                 line_fifo_data;
  logic                                  sending_q;
  rsp_fill_e                             fill_q;
  line_index_t                           lines_left_q;
  logic                                  data_taken;
  logic                                  last_line;
  logic        [      HdrCountWidth-1:0] hdr_count;
  logic        [$clog2(LineDepth+1)-1:0] unused_line_count;
  logic        [           HdrDelay-1:0] delay_valid_q;
  tgt_rsp_t    [           HdrDelay-1:0] delay_q;
  logic                                  hdr_in_ready;

  // Header delay
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_valid_q <= '0;
    end else if (link_flush_i) begin
      delay_valid_q <= '0;
    end else begin
      delay_valid_q <= {delay_valid_q[HdrDelay-2:0], push_valid_i && push_ready_o};
    end
  end

  always_ff @(posedge clk_i) begin
    delay_q <= {delay_q[HdrDelay-2:0], push_i};
  end

  // Room is counted with the headers still in the delay
  assign push_ready_o = (32'(hdr_count) + 32'($countones(delay_valid_q))) < HdrDepth;

  tl_fifo #(
      .T    (tgt_rsp_t),
      .Depth(HdrDepth)
  ) u_hdr_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (link_flush_i),
      .in_valid_i (delay_valid_q[HdrDelay-1]),
      .in_ready_o (hdr_in_ready),
      .in_data_i  (delay_q[HdrDelay-1]),
      .out_valid_o(hdr_valid),
      .out_ready_i(hdr_pop),
      .out_data_o (hdr),
      .count_o    (hdr_count)
  );

  tl_fifo_ram #(
      .Width(AxiDataWidth),
      .Depth(LineDepth)
  ) u_line_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (link_flush_i),
      .in_valid_i (line_valid_i),
      .in_ready_o (line_ready_o),
      .in_data_i  (line_i),
      .out_valid_o(line_fifo_valid),
      .out_ready_i(line_pop),
      .out_data_o (line_fifo_data),
      .count_o    (unused_line_count)
  );

  // Header, offered already in the cycle that the last line of the message before it is
  // taken, because the packer can start a message on that cycle
  assign rsp_msg_valid_o = hdr_valid && !link_flush_i && (!sending_q || (data_taken && last_line));
  assign hdr_pop = rsp_msg_valid_o && rsp_msg_ready_i;

  always_comb begin
    rsp_msg_o          = '0;
    rsp_msg_o.op       = hdr.op;
    rsp_msg_o.tag      = hdr.tag;
    rsp_msg_o.cls      = hdr.cls;
    rsp_msg_o.resp     = hdr.resp;
    rsp_msg_o.poison   = hdr.poison;
    rsp_msg_o.cmark    = hdr.cmark;
    rsp_msg_o.lines_m1 = hdr.lines_m1;
    rsp_msg_o.src_node = node_id_i;
  end

  // Lines
  assign rsp_data_valid_o = sending_q && !link_flush_i && (fill_q == FillZero || line_fifo_valid);
  assign rsp_data_o = (fill_q == FillZero) ? '0 : line_fifo_data;
  assign data_taken = rsp_data_valid_o && rsp_data_ready_i;
  assign line_pop = data_taken && (fill_q == FillBuffer);
  assign last_line = (lines_left_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sending_q    <= 1'b0;
      fill_q       <= FillNone;
      lines_left_q <= '0;
    end else if (link_flush_i) begin
      sending_q <= 1'b0;
    end else if (hdr_pop) begin
      sending_q    <= (hdr.fill != FillNone);
      fill_q       <= hdr.fill;
      lines_left_q <= hdr.lines_m1;
    end else if (data_taken) begin
      sending_q    <= !last_line;
      lines_left_q <= lines_left_q - line_index_t'(1);
    end
  end

  `TL_ASSERT(PushNeverRefused_A, push_valid_i |-> push_ready_o)
  `TL_ASSERT(DelayedHeaderFits_A, delay_valid_q[HdrDelay-1] |-> hdr_in_ready)
  `TL_ASSERT(LineNeverRefused_A, line_valid_i |-> line_ready_o)
  `TL_ASSERT(BufferedLinesThere_A, sending_q && fill_q == FillBuffer |-> line_fifo_valid)
  `TL_ASSERT(MsgHeld_A,
             rsp_msg_valid_o && !rsp_msg_ready_i |=> link_flush_i || (rsp_msg_valid_o && $stable
             (rsp_msg_o)))
  `TL_ASSERT(DataHeld_A,
             rsp_data_valid_o && !rsp_data_ready_i |=> link_flush_i || (rsp_data_valid_o && $stable
             (rsp_data_o)))

endmodule
