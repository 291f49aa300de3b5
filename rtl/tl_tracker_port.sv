// Response side of one ingress port. Streamed lines and lines released from the shared
// buffer meet here; a piece, once started, keeps the port until its last line. A retiring
// line or write done waits while the previous one of this port is still being retired.

`include "tl_assert.svh"

module tl_tracker_port
  import tl_pkg::*;
  import tl_tracker_pkg::*;
#(
    localparam int unsigned StreamCountWidth  = $clog2(StreamBufLines + 1),
    localparam int unsigned ReleaseCountWidth = $clog2(ReleaseDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Line sources
    input  logic                               stream_push_i,
    input  port_line_t                         stream_entry_i,
    input  logic                               release_push_i,
    input  port_line_t                         release_entry_i,
    output logic       [ReleaseCountWidth-1:0] release_count_o,
    output logic                               stream_credit_o,

    // Read lines to the ingress
    output logic     rd_line_valid_o,
    input  logic     rd_line_ready_i,
    output rd_line_t rd_line_o,

    // Read retirement
    output logic      retire_valid_o,
    output read_tag_t retire_tag_o,
    output axi_id_t   retire_id_o,
    input  logic      retire_ack_i,

    // Write done to the ingress
    input  logic       done_load_i,
    input  port_done_t done_entry_i,
    output logic       done_free_o,
    output logic       wr_done_valid_o,
    input  logic       wr_done_ready_i,
    output wr_done_t   wr_done_o,

    // Write retirement
    output logic       write_retire_valid_o,
    output write_tag_t write_retire_tag_o,
    output axi_id_t    write_retire_id_o,
    input  logic       write_retire_ack_i
);

  logic                              stream_valid;
  logic                              stream_ready;
  logic                              stream_in_ready;
  port_line_t                        stream_head;
  logic       [StreamCountWidth-1:0] stream_count;
  logic                              release_valid;
  logic                              release_ready;
  logic                              release_in_ready;
  port_line_t                        release_head;

  logic                              locked_q;
  logic                              locked_d;
  logic                              source_release_q;
  logic                              source_release_d;
  logic                              prefer_release_q;
  logic                              prefer_release_d;
  logic                              use_release;
  logic                              head_valid;
  port_line_t                        head;
  logic                              hand;

  logic                              retire_valid_q;
  read_tag_t                         retire_tag_q;
  axi_id_t                           retire_id_q;

  logic                              done_valid_q;
  port_done_t                        done_q;
  logic                              write_retire_valid_q;
  write_tag_t                        write_retire_tag_q;
  axi_id_t                           write_retire_id_q;

  // Line buffers
  tl_fifo_ram #(
      .Width($bits(port_line_t)),
      .Depth(StreamBufLines)
  ) u_stream (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (stream_push_i),
      .in_ready_o (stream_in_ready),
      .in_data_i  (stream_entry_i),
      .out_valid_o(stream_valid),
      .out_ready_i(stream_ready),
      .out_data_o (stream_head),
      .count_o    (stream_count)
  );

  tl_fifo #(
      .T    (port_line_t),
      .Depth(ReleaseDepth)
  ) u_release (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (release_push_i),
      .in_ready_o (release_in_ready),
      .in_data_i  (release_entry_i),
      .out_valid_o(release_valid),
      .out_ready_i(release_ready),
      .out_data_o (release_head),
      .count_o    (release_count_o)
  );

  // Source choice, held for a whole piece
  always_comb begin
    if (locked_q) begin
      use_release = source_release_q;
    end else if (stream_valid && release_valid) begin
      use_release = prefer_release_q;
    end else begin
      use_release = release_valid;
    end
  end

  assign head = use_release ? release_head : stream_head;
  assign head_valid = (use_release ? release_valid : stream_valid) &&
      !(head.retire && retire_valid_q);
  assign hand = head_valid && rd_line_ready_i;
  assign stream_ready = hand && !use_release;
  assign release_ready = hand && use_release;
  assign stream_credit_o = stream_ready;

  assign rd_line_valid_o = head_valid;
  assign rd_line_o = head.line;

  always_comb begin
    locked_d = locked_q;
    source_release_d = source_release_q;
    prefer_release_d = prefer_release_q;
    if (head_valid && !(hand && head.line.line_last)) begin
      locked_d = 1'b1;
      source_release_d = use_release;
    end else if (hand) begin
      locked_d = 1'b0;
      prefer_release_d = !use_release;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q         <= 1'b0;
      source_release_q <= 1'b0;
      prefer_release_q <= 1'b0;
    end else begin
      locked_q         <= locked_d;
      source_release_q <= source_release_d;
      prefer_release_q <= prefer_release_d;
    end
  end

  // Read retirement
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_valid_q <= 1'b0;
      retire_tag_q   <= '0;
      retire_id_q    <= '0;
    end else if (hand && head.retire) begin
      retire_valid_q <= 1'b1;
      retire_tag_q   <= head.tag;
      retire_id_q    <= head.line.id;
    end else if (retire_ack_i) begin
      retire_valid_q <= 1'b0;
    end
  end

  assign retire_valid_o = retire_valid_q;
  assign retire_tag_o = retire_tag_q;
  assign retire_id_o = retire_id_q;

  // Write done
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_q       <= '0;
    end else if (done_load_i) begin
      done_valid_q <= 1'b1;
      done_q       <= done_entry_i;
    end else if (wr_done_ready_i) begin
      done_valid_q <= 1'b0;
    end
  end

  assign wr_done_valid_o = done_valid_q;
  assign wr_done_o = done_q.done;
  assign done_free_o = !done_valid_q && !write_retire_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_retire_valid_q <= 1'b0;
      write_retire_tag_q   <= '0;
      write_retire_id_q    <= '0;
    end else if (done_valid_q && wr_done_ready_i) begin
      write_retire_valid_q <= 1'b1;
      write_retire_tag_q   <= done_q.tag;
      write_retire_id_q    <= done_q.done.id;
    end else if (write_retire_ack_i) begin
      write_retire_valid_q <= 1'b0;
    end
  end

  assign write_retire_valid_o = write_retire_valid_q;
  assign write_retire_tag_o = write_retire_tag_q;
  assign write_retire_id_o = write_retire_id_q;

  `TL_ASSERT(StreamNeverFull_A, stream_push_i |-> stream_in_ready)
  `TL_ASSERT(ReleaseNeverFull_A, release_push_i |-> release_in_ready)
  `TL_ASSERT(StreamCountInRange_A, stream_count <= StreamCountWidth'(StreamBufLines))
  `TL_ASSERT(LineHeld_A, rd_line_valid_o && !rd_line_ready_i |=> rd_line_valid_o && $stable
                         (rd_line_o))
  `TL_ASSERT(DoneHeld_A, wr_done_valid_o && !wr_done_ready_i |=> wr_done_valid_o && $stable
                         (wr_done_o))
  `TL_ASSERT(LoadOnlyWhenFree_A, done_load_i |-> done_free_o)
  `TL_ASSERT(RetireAckPending_A, retire_ack_i |-> retire_valid_q)
  `TL_ASSERT(WriteRetireAckPending_A, write_retire_ack_i |-> write_retire_valid_q)
  `TL_ASSERT(RetireLineIsLast_A, head_valid && head.retire |-> head.line.line_last)

endmodule
