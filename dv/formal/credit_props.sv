// Credit conservation at the packer against a peer that advertises a fixed buffer

`include "tl_assert.svh"

module credit_props
  import tl_pkg::*;
#(
    parameter int unsigned StimWidth = 64
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [StimWidth-1:0] stim_i,
    output logic                 progress_o
);

  // Peer buffers, kept small so the proof reaches every fill level
  localparam int unsigned BufferMax = 5;
  localparam int unsigned OutstandingWidth = CreditWidth + 1;
  localparam int unsigned NumVcCredits = 3;

  typedef logic [OutstandingWidth-1:0] outstanding_t;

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
  logic [NumVcCredits-1:0] return_credit;
  logic [NumVcCredits-1:0] own_credit;
  msg_op_e req_op;
  line_index_t req_lines_m1;
  logic req_sparse;
  logic rsp_read;
  line_index_t rsp_lines_m1;
  logic rsp_data_valid;
  logic tx_ready;
  logic [2:0] new_buffer;

  assign link_active = stim_i[0];
  assign link_flush = stim_i[1] && stim_i[2] && stim_i[3];
  assign req_new = stim_i[4];
  assign rsp_valid = stim_i[5];
  assign rx_valid = stim_i[6];
  assign rx_init = stim_i[7];
  assign return_credit = stim_i[10:8];
  assign own_credit = stim_i[13:11];
  assign req_op = stim_i[15:14] == 2'd0 ? MsgRead : stim_i[15:14] == 2'd1 ? MsgAtomic : MsgWrite;
  assign req_lines_m1 = stim_i[17:16];
  assign req_sparse = stim_i[18];
  assign rsp_read = stim_i[19];
  assign rsp_lines_m1 = stim_i[21:20];
  assign rsp_data_valid = stim_i[22];
  assign tx_ready = stim_i[23];
  assign new_buffer = stim_i[26:24];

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
      req_msg_q.hdr.addr     <= '0;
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

  // Data credits of a request, one per 64-byte line it carries
  credit_t req_data_lines;

  always_comb begin
    unique case (req_msg_q.hdr.op)
      MsgWrite:  req_data_lines = credit_t'(req_msg_q.hdr.lines_m1) + credit_t'(1);
      MsgAtomic: req_data_lines = credit_t'(1);
      default:   req_data_lines = '0;
    endcase
  end

  // Peer model. The buffer size is chosen at reset and at every link down, and the peer frees
  // an entry only after it has received the message that used it. Every header it sends
  // carries its cumulative returns, and init flits also carry the buffer size.
  credit_cnt_t buffer_q;
  credit_cnt_t returned_q;
  outstanding_t [NumVcCredits-1:0] outstanding_q;
  outstanding_t [NumVcCredits-1:0] used;
  logic [NumVcCredits-1:0] frees;
  flit_hdr_t rx_hdr;

  assign used[0] = outstanding_t'(req_accept);
  assign used[1] = req_accept ? outstanding_t'(req_data_lines) : '0;
  assign used[2] = outstanding_t'(rsp_take);

  for (genvar vc = 0; vc < NumVcCredits; vc++) begin : g_free
    assign frees[vc] = return_credit[vc] && (outstanding_q[vc] != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_q      <= '0;
      returned_q    <= '0;
      outstanding_q <= '0;
    end else if (link_flush) begin
      buffer_q.req_hdr  <= credit_t'((new_buffer > BufferMax) ? BufferMax : new_buffer);
      buffer_q.req_data <= credit_t'((new_buffer > BufferMax) ? BufferMax : new_buffer);
      buffer_q.rsp_hdr  <= credit_t'((new_buffer > BufferMax) ? BufferMax : new_buffer);
      returned_q        <= '0;
      outstanding_q     <= '0;
    end else begin
      returned_q.req_hdr  <= returned_q.req_hdr + credit_t'(frees[0]);
      returned_q.req_data <= returned_q.req_data + credit_t'(frees[1]);
      returned_q.rsp_hdr  <= returned_q.rsp_hdr + credit_t'(frees[2]);
      for (int unsigned vc = 0; vc < NumVcCredits; vc++) begin
        outstanding_q[vc] <= outstanding_q[vc] + used[vc] - outstanding_t'(frees[vc]);
      end
    end
  end

  always_comb begin
    rx_hdr = '0;
    rx_hdr.kind = rx_init ? FlitInit : FlitCtrl;
    rx_hdr.credits = returned_q;
    if (rx_init) begin
      rx_hdr.init.credits = buffer_q;
      rx_hdr.init.seen = 1'b1;
    end
  end

  // Own returns, counted from the sample cycle after reset or a flush
  logic sample_q;
  credit_cnt_t own_count_q;
  credit_cnt_t own_free;
  credit_cnt_t own_free_q;
  credit_cnt_t credit_cnt;
  credit_cnt_t init_credit;

  assign own_free.req_hdr  = credit_t'(stim_i[33:27]);
  assign own_free.req_data = credit_t'(stim_i[40:34]);
  assign own_free.rsp_hdr  = credit_t'(stim_i[47:41]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q    <= 1'b1;
      own_count_q <= '0;
      own_free_q  <= '0;
    end else begin
      sample_q <= link_flush;
      if (sample_q) begin
        own_free_q           <= own_free;
        own_count_q.req_hdr  <= credit_t'(own_credit[0]);
        own_count_q.req_data <= credit_t'(own_credit[1]);
        own_count_q.rsp_hdr  <= credit_t'(own_credit[2]);
      end else begin
        own_count_q.req_hdr  <= own_count_q.req_hdr + credit_t'(own_credit[0]);
        own_count_q.req_data <= own_count_q.req_data + credit_t'(own_credit[1]);
        own_count_q.rsp_hdr  <= own_count_q.rsp_hdr + credit_t'(own_credit[2]);
      end
    end
  end

  // Datapath inputs that the credit rules never look at
  line_t wdata;
  strb_t wstrb;
  line_t rsp_data;

  assign wdata    = '0;
  assign wstrb    = '1;
  assign rsp_data = '0;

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
      .wdata_rd_data_i   (wdata),
      .wdata_rd_strb_i   (wstrb),
      .block_free_valid_o(),
      .block_free_o      (),
      .rsp_msg_valid_i   (rsp_valid_q),
      .rsp_msg_ready_o   (rsp_msg_ready),
      .rsp_msg_i         (rsp_msg_q),
      .rsp_data_valid_i  (rsp_data_valid),
      .rsp_data_ready_o  (),
      .rsp_data_i        (rsp_data),
      .rx_hdr_valid_i    (rx_valid),
      .rx_hdr_i          (rx_hdr),
      .req_hdr_credit_i  (own_credit[0]),
      .req_data_credit_i (own_credit[1]),
      .rsp_hdr_credit_i  (own_credit[2]),
      .req_hdr_free_i    (own_free.req_hdr),
      .req_data_free_i   (own_free.req_data),
      .rsp_hdr_free_i    (own_free.rsp_hdr),
      .credit_cnt_o      (credit_cnt),
      .init_credit_o     (init_credit),
      .tx_beat_valid_o   (),
      .tx_beat_ready_i   (tx_ready),
      .tx_beat_o         (),
      .tx_beat_index_o   ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Outstanding messages and lines never exceed what the peer has room for
  logic hdr_within;
  logic data_within;
  logic rsp_within;
  logic own_count_ok;
  logic own_init_ok;

  assign hdr_within   = outstanding_q[0] <= outstanding_t'(buffer_q.req_hdr);
  assign data_within  = outstanding_q[1] <= outstanding_t'(buffer_q.req_data);
  assign rsp_within   = outstanding_q[2] <= outstanding_t'(buffer_q.rsp_hdr);
  assign own_count_ok = credit_cnt == own_count_q;
  assign own_init_ok  = init_credit == own_free_q;

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      `TL_ASSERT_IMM(ReqHdrCredits_A, hdr_within)
      `TL_ASSERT_IMM(ReqDataCredits_A, data_within)
      `TL_ASSERT_IMM(RspHdrCredits_A, rsp_within)
      `TL_ASSERT_IMM(OwnReturnsCounted_A, own_count_ok)
      `TL_ASSERT_IMM(OwnFreeSampled_A, own_init_ok)
    end
  end

  `TL_ASSERT(ReqHdrCredits_C, hdr_within)
  `TL_ASSERT(ReqDataCredits_C, data_within)
  `TL_ASSERT(RspHdrCredits_C, rsp_within)
  `TL_ASSERT(OwnReturnsCounted_C, own_count_ok)
  `TL_ASSERT(OwnFreeSampled_C, own_init_ok)

  // Proof lemmas on the packer's own counters. They make the credit properties inductive and
  // are only read by the proof, because they name signals inside the packer.
`ifdef FORMAL
  credit_cnt_t consumed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      consumed_q <= '0;
    end else if (link_flush) begin
      consumed_q <= '0;
    end else begin
      consumed_q.req_hdr  <= consumed_q.req_hdr + credit_t'(used[0]);
      consumed_q.req_data <= consumed_q.req_data + credit_t'(used[1]);
      consumed_q.rsp_hdr  <= consumed_q.rsp_hdr + credit_t'(used[2]);
    end
  end

  credit_t [NumVcCredits-1:0] lemma_buffer;
  credit_t [NumVcCredits-1:0] lemma_consumed;
  credit_t [NumVcCredits-1:0] lemma_returned;
  credit_t [NumVcCredits-1:0] lemma_used;
  credit_t [NumVcCredits-1:0] lemma_init;
  credit_t [NumVcCredits-1:0] lemma_seen;
  credit_t [NumVcCredits-1:0] lemma_limit;
  logic [NumVcCredits-1:0] buffer_ok;
  logic [NumVcCredits-1:0] used_ok;
  logic [NumVcCredits-1:0] init_ok;
  logic [NumVcCredits-1:0] seen_ok;
  logic [NumVcCredits-1:0] limit_ok;
  logic [NumVcCredits-1:0] outstanding_ok;

  assign lemma_buffer = {buffer_q.rsp_hdr, buffer_q.req_data, buffer_q.req_hdr};
  assign lemma_consumed = {consumed_q.rsp_hdr, consumed_q.req_data, consumed_q.req_hdr};
  assign lemma_returned = {returned_q.rsp_hdr, returned_q.req_data, returned_q.req_hdr};
  assign lemma_used = {u_pack.used_q.rsp_hdr, u_pack.used_q.req_data, u_pack.used_q.req_hdr};
  assign lemma_init = {
    u_pack.peer_init_q.rsp_hdr, u_pack.peer_init_q.req_data, u_pack.peer_init_q.req_hdr
  };
  assign lemma_seen = {
    u_pack.peer_returned_q.rsp_hdr, u_pack.peer_returned_q.req_data, u_pack.peer_returned_q.req_hdr
  };
  assign lemma_limit = {
    u_pack.peer_limit_q.rsp_hdr, u_pack.peer_limit_q.req_data, u_pack.peer_limit_q.req_hdr
  };

  for (genvar vc = 0; vc < NumVcCredits; vc++) begin : g_lemma
    credit_t ahead;
    credit_t lag;
    credit_t available;
    credit_t pending;
    credit_t held;

    assign ahead = lemma_used[vc] - lemma_seen[vc];
    assign lag = lemma_returned[vc] - lemma_seen[vc];
    assign available = lemma_limit[vc] - lemma_used[vc];
    assign pending = lemma_init[vc] + lemma_seen[vc] - lemma_limit[vc];
    assign held = lemma_consumed[vc] - lemma_returned[vc];

    assign buffer_ok[vc] = lemma_buffer[vc] <= credit_t'(BufferMax);
    assign used_ok[vc] = lemma_used[vc] == lemma_consumed[vc];
    assign init_ok[vc] = (lemma_init[vc] == '0) || (lemma_init[vc] == lemma_buffer[vc]);
    assign seen_ok[vc] = (lag <= ahead) && (ahead <= lemma_init[vc]);
    assign limit_ok[vc] = (available <= lemma_buffer[vc]) &&
        (pending <= lemma_buffer[vc] + lemma_buffer[vc]);
    assign outstanding_ok[vc] = outstanding_q[vc] == OutstandingWidth'(held);
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      BufferLemma_A : assert (buffer_ok == '1);
      UsedLemma_A : assert (used_ok == '1);
      InitLemma_A : assert (init_ok == '1);
      SeenLemma_A : assert (seen_ok == '1);
      LimitLemma_A : assert (limit_ok == '1);
      OutstandingLemma_A : assert (outstanding_ok == '1);
    end
  end
`endif

  assign progress_o = req_accept || rsp_take;

  // Only the low stimulus bits are used
  logic unused_stim;
  assign unused_stim = ^stim_i[StimWidth-1:48];

endmodule
