// Credit conservation end to end, from our packer through the peer's unpacker into the peer's
// buffers, across link downs that leave entries held in those buffers

`include "tl_assert.svh"

module credit_link_props
  import tl_pkg::*;
#(
    parameter int unsigned StimWidth = 64
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [StimWidth-1:0] stim_i,
    output logic                 progress_o
);

  localparam int unsigned NumVcCredits = 3;
  localparam int unsigned OccupancyWidth = CreditWidth + 1;

  typedef logic [OccupancyWidth-1:0] occupancy_t;

  // Peer buffers of 2 request headers, 1 data line and 2 response headers, small so that the
  // proof fills each of them again after a link down within its depth
  localparam credit_t [NumVcCredits-1:0] Capacity = {credit_t'(2), credit_t'(1), credit_t'(2)};

  // Reset in the first cycle
  logic initialized_q = 1'b0;

  always_ff @(posedge clk_i) begin
    initialized_q <= 1'b1;
  end

  always_comb begin
    if (!initialized_q) begin
      `TL_ASSUME_IMM(StartInReset_M, !rst_ni)
    end
  end

  // Stimulus fields
  logic link_active;
  logic link_flush;
  logic req_new;
  logic rsp_valid;
  logic rx_valid;
  logic rx_init;
  logic [NumVcCredits-1:0] free_request;
  msg_op_e req_op;
  line_index_t req_lines_m1;
  logic req_sparse;
  logic rsp_read;
  line_index_t rsp_lines_m1;
  logic rsp_data_valid;
  logic tx_ready;

  assign link_active = stim_i[0];
  assign link_flush = stim_i[1] && stim_i[2] && stim_i[3];
  assign req_new = stim_i[4];
  assign rsp_valid = stim_i[5];
  assign rx_valid = stim_i[6];
  assign rx_init = stim_i[7];
  assign free_request = stim_i[10:8];
  assign req_op = stim_i[15:14] == 2'd0 ? MsgRead : stim_i[15:14] == 2'd1 ? MsgAtomic : MsgWrite;
  assign req_lines_m1 = stim_i[17:16];
  assign req_sparse = stim_i[18];
  assign rsp_read = stim_i[19];
  assign rsp_lines_m1 = stim_i[21:20];
  assign rsp_data_valid = stim_i[22];
  assign tx_ready = stim_i[23];

  // Request source: the message is held until the packer takes it
  logic req_valid_q;
  req_msg_t req_msg_q;
  logic req_msg_ready;
  logic req_accept;

  assign req_accept = req_valid_q && req_msg_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_msg_q   <= '0;
    end else if (!req_valid_q || req_accept) begin
      req_valid_q            <= req_new;
      req_msg_q              <= '0;
      req_msg_q.hdr.op       <= req_op;
      req_msg_q.hdr.sparse   <= req_sparse && (req_op == MsgWrite);
      req_msg_q.hdr.lines_m1 <= (req_op == MsgWrite) ? req_lines_m1 : '0;
    end
  end

  // Response source, held the same way
  logic rsp_valid_q;
  rsp_hdr_t rsp_msg_q;
  logic rsp_msg_ready;
  logic rsp_take;

  assign rsp_take = rsp_valid_q && rsp_msg_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_msg_q   <= '0;
    end else if (!rsp_valid_q || rsp_take) begin
      rsp_valid_q        <= rsp_valid;
      rsp_msg_q          <= '0;
      rsp_msg_q.op       <= rsp_read ? MsgReadRsp : MsgWriteRsp;
      rsp_msg_q.lines_m1 <= rsp_read ? rsp_lines_m1 : '0;
    end
  end

  // Our packer. The payload never matters to the credit rules, so it is zero.
  logic tx_beat_valid;
  line_t tx_beat;
  logic [BeatIndexWidth-1:0] tx_beat_index;
  flit_hdr_t rx_hdr;
  credit_t own_free;

  assign own_free = '0;

  // verilator lint_off PINCONNECTEMPTY
  tl_flit_pack u_pack (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .link_active_i     (link_active),
      .link_flush_i      (link_flush),
      .req_msg_valid_i   (req_valid_q),
      .req_msg_ready_o   (req_msg_ready),
      .req_msg_i         (req_msg_q),
      .wdata_rd_en_o     (),
      .wdata_rd_block_o  (),
      .wdata_rd_line_o   (),
      .wdata_rd_data_i   ('0),
      .wdata_rd_strb_i   ('1),
      .block_free_valid_o(),
      .block_free_o      (),
      .rsp_msg_valid_i   (rsp_valid_q),
      .rsp_msg_ready_o   (rsp_msg_ready),
      .rsp_msg_i         (rsp_msg_q),
      .rsp_data_valid_i  (rsp_data_valid),
      .rsp_data_ready_o  (),
      .rsp_data_i        ('0),
      .rx_hdr_valid_i    (rx_valid),
      .rx_hdr_i          (rx_hdr),
      .req_hdr_credit_i  (1'b0),
      .req_data_credit_i (1'b0),
      .rsp_hdr_credit_i  (1'b0),
      .req_hdr_free_i    (own_free),
      .req_data_free_i   (own_free),
      .rsp_hdr_free_i    (own_free),
      .credit_cnt_o      (),
      .init_credit_o     (),
      .tx_beat_valid_o   (tx_beat_valid),
      .tx_beat_ready_i   (tx_ready),
      .tx_beat_o         (tx_beat),
      .tx_beat_index_o   (tx_beat_index)
  );
  // verilator lint_on PINCONNECTEMPTY

  // The link delivers every beat once and in order and loses what is in flight at a link down,
  // as the retry units do. It has no register stage, which keeps the proof depth short, because
  // the unpacker registers its input anyway.
  logic link_valid;

  assign link_valid = tx_beat_valid && tx_ready && !link_flush;

  // The peer's unpacker
  logic tgt_hdr_valid;
  logic tgt_line_valid;
  logic trk_hdr_valid;
  logic stream_error;
  req_hdr_t tgt_hdr;
  req_line_t tgt_line;
  rsp_hdr_t trk_hdr;
  logic trk_line_valid;
  rsp_line_t trk_line;

  tl_flit_unpack u_unpack (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .link_flush_i    (link_flush),
      .rx_beat_valid_i (link_valid),
      .rx_beat_i       (tx_beat),
      .rx_beat_index_i (tx_beat_index),
      .tgt_hdr_valid_o (tgt_hdr_valid),
      .tgt_hdr_o       (tgt_hdr),
      .tgt_line_valid_o(tgt_line_valid),
      .tgt_line_o      (tgt_line),
      .trk_hdr_valid_o (trk_hdr_valid),
      .trk_hdr_o       (trk_hdr),
      .trk_line_valid_o(trk_line_valid),
      .trk_line_o      (trk_line),
      .error_o         (stream_error)
  );

  // The peer's buffers: request headers, request data lines and response headers, filled from
  // the unpacker and freed at random. At a link down the peer samples its free space, sends it
  // in every init and counts returns from zero again, while the held entries stay.
  occupancy_t [NumVcCredits-1:0] held_q;
  occupancy_t [NumVcCredits-1:0] held_next;
  logic [NumVcCredits-1:0] arrive;
  logic [NumVcCredits-1:0] frees;
  credit_t [NumVcCredits-1:0] returned_q;
  credit_t [NumVcCredits-1:0] sample_q;

  assign arrive = {trk_hdr_valid, tgt_line_valid, tgt_hdr_valid};

  for (genvar vc = 0; vc < NumVcCredits; vc++) begin : g_buffer
    assign frees[vc] = free_request[vc] && held_q[vc] != '0;
    assign held_next[vc] = held_q[vc] + occupancy_t'(arrive[vc]) - occupancy_t'(frees[vc]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q[vc]     <= '0;
        returned_q[vc] <= '0;
        sample_q[vc]   <= Capacity[vc];
      end else begin
        held_q[vc] <= held_next[vc];
        if (link_flush) begin
          returned_q[vc] <= '0;
          sample_q[vc]   <= Capacity[vc] - credit_t'(held_next[vc]);
        end else begin
          returned_q[vc] <= returned_q[vc] + credit_t'(frees[vc]);
        end
      end
    end
  end

  always_comb begin
    rx_hdr                      = '0;
    rx_hdr.kind                 = rx_init ? FlitInit : FlitCtrl;
    rx_hdr.credits.req_hdr      = returned_q[0];
    rx_hdr.credits.req_data     = returned_q[1];
    rx_hdr.credits.rsp_hdr      = returned_q[2];
    if (rx_init) begin
      rx_hdr.init.credits.req_hdr  = sample_q[0];
      rx_hdr.init.credits.req_data = sample_q[1];
      rx_hdr.init.credits.rsp_hdr  = sample_q[2];
      rx_hdr.init.seen             = 1'b1;
    end
  end

  // Properties: no buffer ever holds more than it has, and the message stream stays whole
  logic [NumVcCredits-1:0] room_ok;
  logic stream_ok;

  for (genvar vc = 0; vc < NumVcCredits; vc++) begin : g_within
    assign room_ok[vc] = held_q[vc] <= occupancy_t'(Capacity[vc]);
  end

  assign stream_ok = !stream_error;

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      `TL_ASSERT_IMM(ReqHdrRoom_A, room_ok[0])
      `TL_ASSERT_IMM(ReqDataRoom_A, room_ok[1])
      `TL_ASSERT_IMM(RspHdrRoom_A, room_ok[2])
      `TL_ASSERT_IMM(StreamWhole_A, stream_ok)
    end
  end

  `TL_ASSERT(ReqHdrRoom_C, room_ok[0])
  `TL_ASSERT(ReqDataRoom_C, room_ok[1])
  `TL_ASSERT(RspHdrRoom_C, room_ok[2])
  `TL_ASSERT(StreamWhole_C, stream_ok)

  // Reachability within the proof depth: each buffer full, and full again after a link down
  // that left entries held in it
  logic [NumVcCredits-1:0] full;
  logic [NumVcCredits-1:0] held_at_flush_q;
  logic [NumVcCredits-1:0] refilled;

  for (genvar vc = 0; vc < NumVcCredits; vc++) begin : g_cover
    assign full[vc] = held_q[vc] == occupancy_t'(Capacity[vc]);
    assign refilled[vc] = full[vc] && held_at_flush_q[vc];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_at_flush_q[vc] <= 1'b0;
      end else if (link_flush && held_next[vc] != '0) begin
        held_at_flush_q[vc] <= 1'b1;
      end
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      ReqHdrFull_V : cover (full[0]);
      ReqDataFull_V : cover (full[1]);
      RspHdrFull_V : cover (full[2]);
      ReqHdrRefilled_V : cover (refilled[0]);
      ReqDataRefilled_V : cover (refilled[1]);
      RspHdrRefilled_V : cover (refilled[2]);
    end
  end
`endif

  `TL_COVER(ReqHdrFull_C, full[0])
  `TL_COVER(ReqDataFull_C, full[1])
  `TL_COVER(RspHdrFull_C, full[2])
  `TL_COVER(ReqHdrRefilled_C, refilled[0])
  `TL_COVER(ReqDataRefilled_C, refilled[1])
  `TL_COVER(RspHdrRefilled_C, refilled[2])

  assign progress_o = |arrive;

  // Fields that the credit rules never look at
  logic unused;
  assign unused = ^{stim_i[StimWidth-1:24], stim_i[13:11], tgt_hdr, tgt_line, trk_hdr,
                    trk_line_valid, trk_line};

endmodule
