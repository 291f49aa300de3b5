// Response side of one ingress port. Streamed lines wait in the port's RAM, released reads wait
// in a short list with the shared buffer lines of their data, and we read either source only
// when the small output FIFO has room for the result. A piece, once started, keeps the port
// until its last line. A retiring line or write done is held back only while the previous
// retirement of this port is pending and not acknowledged in the same cycle. The round robin
// over the ports registers that acknowledgement from the next state of every port.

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
    input  logic                                 stream_push_i,
    input  port_line_t                           stream_entry_i,
    input  logic                                 release_push_i,
    input  release_tag_t                         release_entry_i,
    output logic         [ReleaseCountWidth-1:0] release_count_o,
    output logic                                 stream_credit_o,

    // Shared buffer reads, granted to one port per cycle
    output logic          release_request_o,
    output release_line_t release_head_o,
    input  logic          release_grant_i,
    input  line_t         buf_rd_data_i,

    // Read lines to the ingress
    output logic     rd_line_valid_o,
    input  logic     rd_line_ready_i,
    output rd_line_t rd_line_o,

    // Read retirement
    output logic      retire_valid_o,
    output logic      retire_next_o,
    output read_tag_t retire_tag_o,
    output axi_id_t   retire_id_o,
    input  logic      retire_ack_i,

    // Write done to the ingress
    input  logic       done_load_i,
    input  port_done_t done_entry_i,
    output logic       done_room_o,
    output logic       wr_done_valid_o,
    input  logic       wr_done_ready_i,
    output wr_done_t   wr_done_o,

    // Write retirement
    output logic       write_retire_valid_o,
    output logic       write_retire_next_o,
    output write_tag_t write_retire_tag_o,
    output axi_id_t    write_retire_id_o,
    input  logic       write_retire_ack_i,

    // Responses taken by the port, per direction
    output logic [1:0] take_o
);

  localparam int unsigned StreamAddrWidth = $clog2(StreamBufLines);
  localparam int unsigned OutputCountWidth = $clog2(OutputDepth + 1);
  localparam logic [StreamAddrWidth-1:0] StreamLastAddr = StreamAddrWidth'(StreamBufLines - 1);

  // Streaming buffer
  logic [StreamCountWidth-1:0] stream_count_q;
  logic [StreamAddrWidth-1:0] stream_write_addr_q;
  logic [StreamAddrWidth-1:0] stream_read_addr_q;
  port_line_t stream_rd_data;
  logic stream_read;

  // Release list
  logic release_valid;
  logic release_in_ready;
  release_tag_t release_tag;
  line_index_t release_line_q;
  logic release_pop;

  // Read issue
  logic room;
  logic stream_available;
  logic stream_pending;
  logic use_release;
  logic issue_valid_q;
  logic issue_release_q;
  axi_id_t issue_id_q;
  axi_resp_e issue_resp_q;
  piece_t issue_piece_q;
  logic issue_last_q;
  read_tag_t issue_tag_q;
  logic issue_flushed_q;
  logic locked_q;
  logic locked_d;
  logic source_release_q;
  logic source_release_d;
  logic prefer_release_q;
  logic prefer_release_d;

  // Output
  output_line_t output_in;
  logic output_in_ready;
  logic output_valid;
  output_line_t output_head;
  logic [OutputCountWidth-1:0] output_count;
  logic head_valid;
  logic hand;

  logic retire_valid_q;
  read_tag_t retire_tag_q;
  axi_id_t retire_id_q;

  logic done_valid;
  port_done_t done_head;
  logic done_hand;
  logic write_retire_valid_q;
  write_tag_t write_retire_tag_q;
  axi_id_t write_retire_id_q;

  // Streaming buffer
  tl_ram_1r1w #(
      .Width($bits(port_line_t)),
      .Depth(StreamBufLines)
  ) u_stream (
      .clk_i    (clk_i),
      .wr_en_i  (stream_push_i),
      .wr_addr_i(stream_write_addr_q),
      .wr_data_i(stream_entry_i),
      .rd_en_i  (stream_read),
      .rd_addr_i(stream_read_addr_q),
      .rd_data_o(stream_rd_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_count_q      <= '0;
      stream_write_addr_q <= '0;
      stream_read_addr_q  <= '0;
    end else begin
      stream_count_q <= stream_count_q + StreamCountWidth'(stream_push_i) -
          StreamCountWidth'(stream_read);
      if (stream_push_i) begin
        stream_write_addr_q <= (stream_write_addr_q == StreamLastAddr) ? '0 :
            stream_write_addr_q + 1'b1;
      end
      if (stream_read) begin
        stream_read_addr_q <= (stream_read_addr_q == StreamLastAddr) ? '0 :
            stream_read_addr_q + 1'b1;
      end
    end
  end

  // Release list, one entry per read. The head entry is read out one line per grant.
  tl_fifo #(
      .T    (release_tag_t),
      .Depth(ReleaseDepth)
  ) u_release (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (release_push_i),
      .in_ready_o (release_in_ready),
      .in_data_i  (release_entry_i),
      .out_valid_o(release_valid),
      .out_ready_i(release_pop),
      .out_data_o (release_tag),
      .count_o    (release_count_o)
  );

  always_comb begin
    release_head_o.id        = release_tag.id;
    release_head_o.resp      = release_tag.resp;
    release_head_o.piece     = release_tag.piece;
    release_head_o.line_last = release_line_q == release_tag.lines_m1;
    release_head_o.tag       = release_tag.tag;
    release_head_o.buf_line  = release_tag.lines[release_line_q];
    release_head_o.flushed   = release_tag.flushed;
    release_head_o.stream    = release_tag.stream;
  end

  assign release_pop = release_grant_i && release_head_o.line_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_line_q <= '0;
    end else if (release_grant_i) begin
      release_line_q <= release_head_o.line_last ? '0 : release_line_q + 1'b1;
    end
  end

  // A read made now is pushed at the end of the next cycle, when the FIFO holds the lines of
  // this cycle plus the read in flight minus the line handed now. Counting the hand lets two
  // entries carry one line per cycle, at the price of rd_line_ready_i reaching the RAM reads.
  assign room = int'(output_count) + int'(issue_valid_q) < OutputDepth + int'(hand);

  // Source choice. The end of a streamed piece is seen only when its last line comes out of
  // the RAM, so while a stream read is in flight we may only read the stream again. We skip
  // that when release is next in turn, to avoid starving it behind back-to-back pieces.
  assign stream_available = stream_count_q != '0;
  assign stream_pending = issue_valid_q && !issue_release_q;

  always_comb begin
    if (stream_pending) begin
      use_release = 1'b0;
    end else if (locked_q) begin
      use_release = source_release_q;
    end else if (stream_available && release_valid) begin
      use_release = prefer_release_q;
    end else begin
      use_release = release_valid;
    end
  end

  assign release_request_o = room && use_release && release_valid;
  assign stream_read = room && !use_release && stream_available &&
      !(stream_pending && release_valid && prefer_release_q);

  always_comb begin
    locked_d = locked_q;
    source_release_d = source_release_q;
    prefer_release_d = prefer_release_q;
    if (release_grant_i) begin
      locked_d = !release_head_o.line_last;
      source_release_d = 1'b1;
      if (release_head_o.line_last) begin
        prefer_release_d = 1'b0;
      end
    end else if (stream_pending) begin
      locked_d = !stream_rd_data.line.line_last;
      source_release_d = 1'b0;
      if (stream_rd_data.line.line_last) begin
        prefer_release_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q         <= 1'b0;
      source_release_q <= 1'b0;
      prefer_release_q <= 1'b0;
      issue_valid_q    <= 1'b0;
      issue_release_q  <= 1'b0;
    end else begin
      locked_q         <= locked_d;
      source_release_q <= source_release_d;
      prefer_release_q <= prefer_release_d;
      issue_valid_q    <= stream_read || release_grant_i;
      issue_release_q  <= release_grant_i;
    end
  end

  // Released line fields, except data, wait here for the buffer read
  always_ff @(posedge clk_i) begin
    if (release_grant_i) begin
      issue_id_q      <= release_head_o.id;
      issue_resp_q    <= release_head_o.resp;
      issue_piece_q   <= release_head_o.piece;
      issue_last_q    <= release_head_o.line_last;
      issue_tag_q     <= release_head_o.tag;
      issue_flushed_q <= release_head_o.flushed;
    end
  end

  // Output FIFO, filled from the registered RAM outputs
  always_comb begin
    if (issue_release_q) begin
      output_in.entry.line.id = issue_id_q;
      output_in.entry.line.data = issue_flushed_q ? '0 : buf_rd_data_i;
      output_in.entry.line.resp = issue_resp_q;
      output_in.entry.line.piece = issue_piece_q;
      output_in.entry.line.line_last = issue_last_q;
      output_in.entry.line.atomic = 1'b0;
      output_in.entry.tag = issue_tag_q;
      output_in.entry.retire = issue_last_q;
      output_in.from_stream = 1'b0;
    end else begin
      output_in.entry = stream_rd_data;
      output_in.from_stream = 1'b1;
    end
  end

  tl_fifo #(
      .T    (output_line_t),
      .Depth(OutputDepth)
  ) u_output (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (issue_valid_q),
      .in_ready_o (output_in_ready),
      .in_data_i  (output_in),
      .out_valid_o(output_valid),
      .out_ready_i(hand),
      .out_data_o (output_head),
      .count_o    (output_count)
  );

  assign head_valid = output_valid &&
      !(output_head.entry.retire && retire_valid_q && !retire_ack_i);
  assign hand = head_valid && rd_line_ready_i;
  assign stream_credit_o = hand && output_head.from_stream;

  assign rd_line_valid_o = head_valid;
  assign rd_line_o = output_head.entry.line;

  // Read retirement
  assign retire_next_o = (hand && output_head.entry.retire) || (retire_valid_q && !retire_ack_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_valid_q <= 1'b0;
      retire_tag_q   <= '0;
      retire_id_q    <= '0;
    end else begin
      retire_valid_q <= retire_next_o;
      if (hand && output_head.entry.retire) begin
        retire_tag_q <= output_head.entry.tag;
        retire_id_q  <= output_head.entry.line.id;
      end
    end
  end

  assign retire_valid_o = retire_valid_q;
  assign retire_tag_o = retire_tag_q;
  assign retire_id_o = retire_id_q;

  // Write done. The list has room for a load while the one before it is handed out.
  tl_fifo #(
      .T    (port_done_t),
      .Depth(DoneDepth)
  ) u_done (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (done_load_i),
      .in_ready_o (done_room_o),
      .in_data_i  (done_entry_i),
      .out_valid_o(done_valid),
      .out_ready_i(done_hand),
      .out_data_o (done_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign wr_done_valid_o = done_valid && !(write_retire_valid_q && !write_retire_ack_i);
  assign wr_done_o = done_head.done;
  assign done_hand = wr_done_valid_o && wr_done_ready_i;

  assign write_retire_next_o = done_hand || (write_retire_valid_q && !write_retire_ack_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_retire_valid_q <= 1'b0;
      write_retire_tag_q   <= '0;
      write_retire_id_q    <= '0;
    end else begin
      write_retire_valid_q <= write_retire_next_o;
      if (done_hand) begin
        write_retire_tag_q <= done_head.tag;
        write_retire_id_q  <= done_head.done.id;
      end
    end
  end

  assign write_retire_valid_o = write_retire_valid_q;
  assign write_retire_tag_o = write_retire_tag_q;
  assign write_retire_id_o = write_retire_id_q;

  // Responses taken. An atomic's R line completes a write.
  logic [1:0] take_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q <= '0;
    end else begin
      take_q[DirRead]  <= hand && !rd_line_o.atomic;
      take_q[DirWrite] <= done_hand || (hand && rd_line_o.atomic);
    end
  end

  assign take_o = take_q;

  `TL_ASSERT(StreamNeverFull_A,
             stream_push_i |-> stream_count_q < StreamCountWidth'(StreamBufLines))
  `TL_ASSERT(ReleaseNeverFull_A, release_push_i |-> release_in_ready)
  `TL_ASSERT(OutputNeverFull_A, issue_valid_q |-> output_in_ready)
  `TL_ASSERT(GrantOnlyRequested_A, release_grant_i |-> release_request_o)
  `TL_ASSERT(OneSourcePerCycle_A, !(release_grant_i && stream_read))
  `TL_ASSERT(StreamPieceKept_A, stream_read |-> !(locked_q && source_release_q))
  `TL_ASSERT(ReleasePieceKept_A,
             release_grant_i |-> !stream_pending && !(locked_q && !source_release_q))
  `TL_ASSERT(LineHeld_A, rd_line_valid_o && !rd_line_ready_i |=> rd_line_valid_o && $stable
                         (rd_line_o))
  `TL_ASSERT(DoneHeld_A, wr_done_valid_o && !wr_done_ready_i |=> wr_done_valid_o && $stable
                         (wr_done_o))
  `TL_ASSERT(LoadOnlyWithRoom_A, done_load_i |-> done_room_o)
  `TL_ASSERT(ReleaseLineInRange_A, release_valid |-> release_line_q <= release_tag.lines_m1)
  `TL_ASSERT(RetireAckPending_A, retire_ack_i |-> retire_valid_q)
  `TL_ASSERT(WriteRetireAckPending_A, write_retire_ack_i |-> write_retire_valid_q)
  `TL_ASSERT(RetireLineIsLast_A,
             head_valid && output_head.entry.retire |-> output_head.entry.line.line_last)

endmodule
