// Packer and unpacker back to back, checked against a slot-stream model of the flit format

module tb_flit_loop;

  import tl_pkg::*;

  // Traffic profiles, chosen with +TEST=
  typedef enum int {
    ProfileRandom,
    ProfileStarve,
    ProfilePad,
    ProfileWriteStream,
    ProfileFlush
  } profile_e;

  localparam int unsigned MaxLines = LinesPerBlock;

  // A message as the format says it must appear on the wire and at the unpacker
  typedef struct packed {
    slot_t                hdr;
    logic [2:0]           lines;
    logic                 strobes;
    block_strb_t          strobe_bits;
    line_t [MaxLines-1:0] data;
    strb_t [MaxLines-1:0] strb;
    logic                 write;
    longint               accept_cycle;
  } msg_t;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // ---------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------

  profile_e    profile;
  string       test_name;
  int unsigned seed;
  int unsigned num_msgs;
  int unsigned ready_pct;
  int unsigned req_pct;
  int unsigned rsp_pct;
  int unsigned gap_pct;
  int unsigned return_pct;
  int unsigned hdr_pct;
  int unsigned cap_req_hdr;
  int unsigned cap_req_data;
  int unsigned cap_rsp_hdr;
  longint      max_cycles;
  int unsigned errors;
  bit          stream_rsp;
  bit          stream_headers;

  initial begin
    stream_rsp = 1'b0;
    stream_headers = 1'b0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("MSGS=%d", num_msgs)) num_msgs = 3000;
    void'($urandom(seed));
    ready_pct = 80;
    req_pct = 50;
    rsp_pct = 50;
    gap_pct = 10;
    return_pct = 30;
    hdr_pct = 20;
    cap_req_hdr = TgtHdrEntries;
    cap_req_data = TgtDataLines;
    cap_rsp_hdr = RspHdrEntries;
    max_cycles = 400000;
    case (test_name)
      "random": profile = ProfileRandom;
      "starve": begin
        profile = ProfileStarve;
        cap_req_hdr = 6;
        cap_req_data = 12;
        cap_rsp_hdr = 6;
      end
      "pad": begin
        profile   = ProfilePad;
        req_pct   = 50;
        rsp_pct   = 50;
        num_msgs  = 1000;
        ready_pct = 100;
      end
      "wstream": begin
        profile = ProfileWriteStream;
        ready_pct = 100;
        req_pct = 100;
        rsp_pct = 0;
        gap_pct = 0;
        return_pct = 100;
        num_msgs = 1000000;
      end
      "rstream": begin
        // The same measurement with 256-byte read responses
        profile = ProfileWriteStream;
        stream_rsp = 1'b1;
        ready_pct = 100;
        req_pct = 0;
        rsp_pct = 100;
        gap_pct = 0;
        return_pct = 100;
        num_msgs = 1000000;
      end
      "headers": begin
        // Backlogged one-slot messages on both VCs against a slow retry unit, so the packer
        // has full beats of headers to send whenever it may
        profile = ProfileRandom;
        stream_headers = 1'b1;
        ready_pct = 40;
        req_pct = 100;
        rsp_pct = 100;
        return_pct = 100;
      end
      "flush":  profile = ProfileFlush;
      default: begin
        $error("unknown test %s", test_name);
        profile = ProfileRandom;
      end
    endcase
    void'($value$plusargs("READY=%d", ready_pct));
  end

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  // ---------------------------------------------------------------------
  // Format model
  // ---------------------------------------------------------------------

  function automatic int unsigned model_req_lines(req_hdr_t hdr);
    if (hdr.op == MsgWrite) return int'(hdr.lines_m1) + 1;
    if (hdr.op == MsgAtomic) return 1;
    return 0;
  endfunction

  function automatic int unsigned model_rsp_lines(rsp_hdr_t hdr);
    if (hdr.op == MsgReadRsp) return int'(hdr.lines_m1) + 1;
    if (hdr.op == MsgAtomicRsp) return 1;
    return 0;
  endfunction

  // Bytes [first, last] of the block that fall into line `line`
  function automatic strb_t span_strobes(int unsigned first, int unsigned last, int unsigned line);
    strb_t strb;
    for (int unsigned b = 0; b < LineBytes; b++) begin
      int unsigned offset;
      offset  = line * LineBytes + b;
      strb[b] = (offset >= first) && (offset <= last);
    end
    return strb;
  endfunction

  // ---------------------------------------------------------------------
  // Link state, flush and peer credits
  // ---------------------------------------------------------------------

  logic                             link_active;
  logic                             link_flush;
  logic                             rx_hdr_valid;
  flit_hdr_t                        rx_hdr;
  longint                           cycle;
  longint                           returned_req_hdr;
  longint                           returned_req_data;
  longint                           returned_rsp_hdr;
  longint                           reported_req_hdr;
  longint                           reported_req_data;
  longint                           reported_rsp_hdr;
  longint                           taken_req_hdr;
  longint                           taken_req_data;
  longint                           taken_rsp_hdr;
  longint                           used_req_hdr;
  longint                           used_req_data;
  longint                           used_rsp_hdr;
  bit                               freeze_req;
  bit                               freeze_rsp;
  bit                               init_sent;
  int unsigned                      down_cycles;
  bit                               lone_slot;
  bit                               lone_pick_req;

  // ---------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------

  logic                             req_msg_valid;
  logic                             req_msg_ready;
  req_msg_t                         req_msg;
  logic                             wdata_rd_en;
  rq_block_t                        wdata_rd_block;
  line_index_t                      wdata_rd_line;
  line_t                            wdata_rd_data;
  strb_t                            wdata_rd_strb;
  logic                             block_free_valid;
  rq_block_t                        block_free;
  logic                             rsp_msg_valid;
  logic                             rsp_msg_ready;
  rsp_hdr_t                         rsp_msg;
  logic                             rsp_data_valid;
  logic                             rsp_data_ready;
  line_t                            rsp_data;
  logic                             own_req_hdr_credit;
  logic                             own_req_data_credit;
  logic                             own_rsp_hdr_credit;
  credit_t                          own_req_hdr_free;
  credit_t                          own_req_data_free;
  credit_t                          own_rsp_hdr_free;
  credit_cnt_t                      credit_cnt;
  credit_cnt_t                      init_credit;
  logic                             tx_beat_valid;
  logic                             tx_beat_ready;
  line_t                            tx_beat;
  logic        [BeatIndexWidth-1:0] tx_beat_index;
  logic                             rx_beat_valid;
  line_t                            rx_beat;
  logic        [BeatIndexWidth-1:0] rx_beat_index;
  logic                             tgt_hdr_valid;
  req_hdr_t                         tgt_hdr;
  logic                             tgt_line_valid;
  req_line_t                        tgt_line;
  logic                             trk_hdr_valid;
  rsp_hdr_t                         trk_hdr;
  logic                             trk_line_valid;
  rsp_line_t                        trk_line;
  logic                             unpack_error;

  tl_flit_pack u_pack (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .link_active_i     (link_active),
      .link_flush_i      (link_flush),
      .req_msg_valid_i   (req_msg_valid),
      .req_msg_ready_o   (req_msg_ready),
      .req_msg_i         (req_msg),
      .wdata_rd_en_o     (wdata_rd_en),
      .wdata_rd_block_o  (wdata_rd_block),
      .wdata_rd_line_o   (wdata_rd_line),
      .wdata_rd_data_i   (wdata_rd_data),
      .wdata_rd_strb_i   (wdata_rd_strb),
      .block_free_valid_o(block_free_valid),
      .block_free_o      (block_free),
      .rsp_msg_valid_i   (rsp_msg_valid),
      .rsp_msg_ready_o   (rsp_msg_ready),
      .rsp_msg_i         (rsp_msg),
      .rsp_data_valid_i  (rsp_data_valid),
      .rsp_data_ready_o  (rsp_data_ready),
      .rsp_data_i        (rsp_data),
      .rx_hdr_valid_i    (rx_hdr_valid),
      .rx_hdr_i          (rx_hdr),
      .req_hdr_credit_i  (own_req_hdr_credit),
      .req_data_credit_i (own_req_data_credit),
      .rsp_hdr_credit_i  (own_rsp_hdr_credit),
      .req_hdr_free_i    (own_req_hdr_free),
      .req_data_free_i   (own_req_data_free),
      .rsp_hdr_free_i    (own_rsp_hdr_free),
      .credit_cnt_o      (credit_cnt),
      .init_credit_o     (init_credit),
      .tx_beat_valid_o   (tx_beat_valid),
      .tx_beat_ready_i   (tx_beat_ready),
      .tx_beat_o         (tx_beat),
      .tx_beat_index_o   (tx_beat_index)
  );

  tl_flit_unpack u_unpack (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .link_flush_i    (link_flush),
      .rx_beat_valid_i (rx_beat_valid),
      .rx_beat_i       (rx_beat),
      .rx_beat_index_i (rx_beat_index),
      .tgt_hdr_valid_o (tgt_hdr_valid),
      .tgt_hdr_o       (tgt_hdr),
      .tgt_line_valid_o(tgt_line_valid),
      .tgt_line_o      (tgt_line),
      .trk_hdr_valid_o (trk_hdr_valid),
      .trk_hdr_o       (trk_hdr),
      .trk_line_valid_o(trk_line_valid),
      .trk_line_o      (trk_line),
      .error_o         (unpack_error)
  );

  // ---------------------------------------------------------------------
  // Reset, link state and flushes
  // ---------------------------------------------------------------------

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle       <= 0;
      link_active <= 1'b0;
      link_flush  <= 1'b0;
      down_cycles <= 20;
    end else begin
      cycle      <= cycle + 1;
      link_flush <= 1'b0;
      if (!link_active) begin
        if (down_cycles != 0) begin
          down_cycles <= down_cycles - 1;
        end else if (init_sent) begin
          link_active <= 1'b1;
        end
      end else if (profile == ProfileFlush && !link_flush && chance(
              1
          ) && $urandom_range(
              9
          ) == 0) begin
        link_active <= 1'b0;
        link_flush  <= 1'b1;
        down_cycles <= $urandom_range(40, 5);
      end
    end
  end

  // ---------------------------------------------------------------------
  // Peer receiver credits
  // ---------------------------------------------------------------------

  // The peer returns what its receiver has taken after a random delay. Every header we hand to
  // the packer reports the cumulative returns, and the first ones after a (re)start are init
  // flits with the peer's buffer sizes.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_hdr_valid      <= 1'b0;
      rx_hdr            <= '0;
      returned_req_hdr  <= 0;
      returned_req_data <= 0;
      returned_rsp_hdr  <= 0;
      reported_req_hdr  <= 0;
      reported_req_data <= 0;
      reported_rsp_hdr  <= 0;
      init_sent         <= 1'b0;
    end else if (link_flush) begin
      rx_hdr_valid      <= 1'b0;
      returned_req_hdr  <= 0;
      returned_req_data <= 0;
      returned_rsp_hdr  <= 0;
      reported_req_hdr  <= 0;
      reported_req_data <= 0;
      reported_rsp_hdr  <= 0;
      init_sent         <= 1'b0;
    end else begin
      longint req_hdr_next;
      longint req_data_next;
      longint rsp_hdr_next;
      req_hdr_next  = returned_req_hdr;
      req_data_next = returned_req_data;
      rsp_hdr_next  = returned_rsp_hdr;
      if (chance(return_pct) && !freeze_req) begin
        req_hdr_next  = taken_req_hdr;
        req_data_next = taken_req_data;
      end
      if (chance(return_pct) && !freeze_rsp) begin
        rsp_hdr_next = taken_rsp_hdr;
      end
      returned_req_hdr <= req_hdr_next;
      returned_req_data <= req_data_next;
      returned_rsp_hdr <= rsp_hdr_next;

      rx_hdr_valid <= 1'b0;
      if (profile == ProfileFlush && link_active && chance(1)) begin
        // A reset peer's init flit, which must not move the credit limits of an active link
        rx_hdr_valid     <= 1'b1;
        rx_hdr           <= '0;
        rx_hdr.kind      <= FlitInit;
        rx_hdr.init.node <= node_t'($urandom());
      end else if (!init_sent || chance(hdr_pct)) begin
        rx_hdr_valid                 <= 1'b1;
        rx_hdr                       <= '0;
        rx_hdr.kind                  <= init_sent ? (chance(50) ? FlitData : FlitCtrl) : FlitInit;
        rx_hdr.credits.req_hdr       <= credit_t'(req_hdr_next);
        rx_hdr.credits.req_data      <= credit_t'(req_data_next);
        rx_hdr.credits.rsp_hdr       <= credit_t'(rsp_hdr_next);
        rx_hdr.init.credits.req_hdr  <= credit_t'(cap_req_hdr);
        rx_hdr.init.credits.req_data <= credit_t'(cap_req_data);
        rx_hdr.init.credits.rsp_hdr  <= credit_t'(cap_rsp_hdr);
        rx_hdr.init.seen             <= 1'b1;
        reported_req_hdr             <= req_hdr_next;
        reported_req_data            <= req_data_next;
        reported_rsp_hdr             <= rsp_hdr_next;
        init_sent                    <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Request queue model: blocks, SRAM and the request source
  // ---------------------------------------------------------------------

  line_t       mem_data         [      RqBlocks] [LinesPerBlock];
  strb_t       mem_strb         [      RqBlocks] [LinesPerBlock];
  bit          block_busy       [      RqBlocks];
  int unsigned block_reads      [      RqBlocks];
  int unsigned block_lines      [      RqBlocks];
  rq_block_t   free_order_q     [             $];
  msg_t        wire_req_q       [             $];
  msg_t        wire_rsp_q       [             $];
  msg_t        out_req_q        [             $];
  msg_t        out_rsp_q        [             $];
  int unsigned req_generated;
  int unsigned rsp_generated;
  int unsigned req_accepted;
  int unsigned rsp_accepted;
  bit          traffic_on;
  bit          pending_is_block;

  logic        read_valid_pipe  [WdataRdLatency];
  rq_block_t   read_block_pipe  [WdataRdLatency];
  line_index_t read_line_pipe   [WdataRdLatency];

  always @(posedge clk) begin
    read_valid_pipe[0] <= wdata_rd_en;
    read_block_pipe[0] <= wdata_rd_block;
    read_line_pipe[0]  <= wdata_rd_line;
    for (int unsigned i = 1; i < WdataRdLatency; i++) begin
      read_valid_pipe[i] <= read_valid_pipe[i-1];
      read_block_pipe[i] <= read_block_pipe[i-1];
      read_line_pipe[i]  <= read_line_pipe[i-1];
    end
  end

  // Read data is only defined in the cycle it is due
  always_comb begin
    if (read_valid_pipe[WdataRdLatency-1] === 1'b1) begin
      wdata_rd_data = mem_data[read_block_pipe[WdataRdLatency-1]][read_line_pipe[WdataRdLatency-1]];
      wdata_rd_strb = mem_strb[read_block_pipe[WdataRdLatency-1]][read_line_pipe[WdataRdLatency-1]];
    end else begin
      wdata_rd_data = {(AxiDataWidth / 32) {32'hdead_beef}};
      wdata_rd_strb = '1;
    end
  end

  function automatic line_t random_line();
    line_t line;
    for (int unsigned i = 0; i < AxiDataWidth / 32; i++) begin
      line[i*32+:32] = $urandom();
    end
    return line;
  endfunction

  function automatic strb_t random_strb();
    return {$urandom(), $urandom()};
  endfunction

  // Builds a request in req_msg and returns 0 when no block is free for it
  function automatic bit make_request(output req_msg_t msg);
    req_hdr_t hdr;
    int unsigned first;
    int unsigned bytes;
    int unsigned pick;
    int unsigned block;
    hdr  = '0;
    pick = $urandom_range(99);
    if (profile == ProfileWriteStream) begin
      hdr.op = MsgWrite;
    end else if (pick < 40 || stream_headers) begin
      hdr.op = MsgRead;
    end else if (pick < 85) begin
      hdr.op = MsgWrite;
    end else begin
      hdr.op = MsgAtomic;
    end
    if (hdr.op == MsgAtomic) begin
      bytes = 1 << $urandom_range(5);
      first = $urandom_range(BlockBytes / bytes - 1) * bytes;
    end else if (profile == ProfileWriteStream) begin
      bytes = BlockBytes;
      first = 0;
    end else begin
      first = $urandom_range(BlockBytes - 1);
      bytes = (chance(30)) ? BlockBytes - first : $urandom_range(BlockBytes - first, 1);
    end
    hdr.addr = {$urandom_range(32'hffff), $urandom()};
    hdr.addr[BlockOffsetWidth-1:0] = first[BlockOffsetWidth-1:0];
    hdr.bytes_m1 = BlockOffsetWidth'(bytes - 1);
    hdr.lines_m1 = LineIndexWidth'(((first + bytes - 1) / LineBytes) - (first / LineBytes));
    hdr.sparse = (hdr.op != MsgRead) && (profile != ProfileWriteStream) && chance(40);
    hdr.tag = $urandom();
    hdr.cls = $urandom();
    hdr.src_node = $urandom();
    hdr.dst_node = $urandom();
    hdr.size = $urandom();
    hdr.atop = (hdr.op == MsgAtomic) ? 6'($urandom_range(63, 1)) : '0;
    hdr.prot = $urandom();
    msg.hdr = hdr;
    msg.block = '0;
    if (hdr.op != MsgRead) begin
      block = RqBlocks;
      for (int unsigned i = 0; i < RqBlocks; i++) begin
        int unsigned candidate;
        candidate = (i + $urandom_range(RqBlocks - 1)) % RqBlocks;
        if (!block_busy[candidate]) begin
          block = candidate;
          break;
        end
      end
      if (block == RqBlocks) return 1'b0;
      msg.block = rq_block_t'(block);
      block_busy[block] = 1'b1;
      block_reads[block] = 0;
      block_lines[block] = model_req_lines(hdr);
      for (int unsigned l = 0; l < LinesPerBlock; l++) begin
        mem_data[block][l] = random_line();
        mem_strb[block][l] = random_strb();
      end
    end
    return 1'b1;
  endfunction

  function automatic msg_t expect_request(req_msg_t msg);
    msg_t        m;
    int unsigned first_line;
    int unsigned first;
    int unsigned last;
    m = '0;
    m.hdr = slot_t'(msg.hdr);
    m.lines = 3'(model_req_lines(msg.hdr));
    m.strobes = msg.hdr.sparse && (m.lines != 0);
    m.write = (msg.hdr.op == MsgWrite);
    m.accept_cycle = cycle;
    first = msg.hdr.addr[BlockOffsetWidth-1:0];
    last = first + msg.hdr.bytes_m1;
    first_line = first / LineBytes;
    for (int unsigned k = 0; k < m.lines; k++) begin
      int unsigned line;
      line = first_line + k;
      m.data[k] = mem_data[msg.block][line];
      m.strb[k] = m.strobes ? mem_strb[msg.block][line] : span_strobes(first, last, line);
      if (m.strobes) begin
        m.strobe_bits[line*LineBytes+:LineBytes] = mem_strb[msg.block][line];
      end
    end
    return m;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_msg_valid <= 1'b0;
      req_msg       <= '0;
      req_generated <= 0;
      req_accepted  <= 0;
      used_req_hdr  <= 0;
      used_req_data <= 0;
    end else if (link_flush) begin
      // Requests offered but not taken go back through the tracker, not the packer
      if (req_msg_valid && req_msg.hdr.op != MsgRead) begin
        block_busy[req_msg.block] = 1'b0;
      end
      req_msg_valid <= 1'b0;
      used_req_hdr  <= 0;
      used_req_data <= 0;
    end else begin
      bit offer;
      offer = !req_msg_valid;
      if (req_msg_valid && req_msg_ready) begin
        msg_t m;
        m = expect_request(req_msg);
        wire_req_q.push_back(m);
        out_req_q.push_back(m);
        if (req_msg.hdr.op != MsgRead) begin
          free_order_q.push_back(req_msg.block);
        end
        req_accepted  <= req_accepted + 1;
        used_req_hdr  <= used_req_hdr + 1;
        used_req_data <= used_req_data + m.lines;
        if (used_req_hdr + 1 > longint'(cap_req_hdr) + reported_req_hdr ||
            used_req_data + m.lines > longint'(cap_req_data) + reported_req_data) begin
          $error("request sent beyond the peer's credits (headers %0d, lines %0d)",
                 used_req_hdr + 1, used_req_data + m.lines);
          errors++;
        end
        offer = 1'b1;
        req_msg_valid <= 1'b0;
      end
      if (offer && traffic_on && req_generated < num_msgs && link_active && chance(
              req_pct
          ) && (profile != ProfilePad || (lone_slot && lone_pick_req))) begin
        req_msg_t msg;
        if (make_request(msg)) begin
          req_msg       <= msg;
          req_msg_valid <= 1'b1;
          req_generated <= req_generated + 1;
        end
      end
    end
  end

  // Block reads and returns
  always @(posedge clk) begin
    if (rst_n && wdata_rd_en) begin
      if (!block_busy[wdata_rd_block]) begin
        $error("read of block %0d, which holds no message", wdata_rd_block);
        errors++;
      end
      block_reads[wdata_rd_block]++;
    end
    if (rst_n && block_free_valid) begin
      if (free_order_q.size() == 0) begin
        $error("block %0d returned with no write outstanding", block_free);
        errors++;
      end else begin
        rq_block_t expected;
        expected = free_order_q.pop_front();
        if (block_free !== expected) begin
          $error("block %0d returned, expected %0d", block_free, expected);
          errors++;
        end
        if (!block_busy[block_free]) begin
          $error("block %0d returned twice", block_free);
          errors++;
        end
        if (block_reads[block_free] != block_lines[block_free] && profile != ProfileFlush) begin
          $error("block %0d returned after %0d of its %0d lines", block_free,
                 block_reads[block_free], block_lines[block_free]);
          errors++;
        end
        block_busy[block_free] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Response source
  // ---------------------------------------------------------------------

  line_t rsp_data_q[$];

  function automatic rsp_hdr_t make_response();
    rsp_hdr_t hdr;
    int unsigned pick;
    hdr = '0;
    pick = $urandom_range(99);
    hdr.op = (pick < 50) ? MsgReadRsp : (pick < 85) ? MsgWriteRsp : MsgAtomicRsp;
    hdr.lines_m1 = (hdr.op == MsgAtomicRsp) ? '0 : $urandom();
    if (stream_rsp) begin
      hdr.op = MsgReadRsp;
      hdr.lines_m1 = '1;
    end
    if (stream_headers) hdr.op = MsgWriteRsp;
    hdr.tag = $urandom();
    hdr.cls = $urandom();
    hdr.resp = axi_resp_e'($urandom());
    hdr.poison = $urandom();
    hdr.cmark = $urandom();
    hdr.src_node = $urandom();
    return hdr;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_msg_valid  <= 1'b0;
      rsp_msg        <= '0;
      rsp_generated  <= 0;
      rsp_accepted   <= 0;
      used_rsp_hdr   <= 0;
      rsp_data_valid <= 1'b0;
      rsp_data       <= '0;
    end else if (link_flush) begin
      rsp_msg_valid  <= 1'b0;
      rsp_data_valid <= 1'b0;
      rsp_data_q.delete();
      used_rsp_hdr <= 0;
    end else begin
      bit offer;
      bit data_free;
      offer = !rsp_msg_valid;
      if (rsp_msg_valid && rsp_msg_ready) begin
        msg_t m;
        m = '0;
        m.hdr = slot_t'(rsp_msg);
        m.lines = 3'(model_rsp_lines(rsp_msg));
        m.write = stream_rsp;
        m.accept_cycle = cycle;
        for (int unsigned k = 0; k < m.lines; k++) begin
          m.data[k] = random_line();
          rsp_data_q.push_back(m.data[k]);
        end
        wire_rsp_q.push_back(m);
        out_rsp_q.push_back(m);
        rsp_accepted <= rsp_accepted + 1;
        used_rsp_hdr <= used_rsp_hdr + 1;
        if (used_rsp_hdr + 1 > longint'(cap_rsp_hdr) + reported_rsp_hdr) begin
          $error("response sent beyond the peer's credits (%0d)", used_rsp_hdr + 1);
          errors++;
        end
        offer = 1'b1;
        rsp_msg_valid <= 1'b0;
      end
      if (offer && traffic_on && rsp_generated < num_msgs && link_active && chance(
              rsp_pct
          ) && (profile != ProfilePad || (lone_slot && !lone_pick_req))) begin
        rsp_msg       <= make_response();
        rsp_msg_valid <= 1'b1;
        rsp_generated <= rsp_generated + 1;
      end

      // Data lines of taken headers, with optional gaps
      data_free = !rsp_data_valid;
      if (rsp_data_valid && rsp_data_ready) begin
        void'(rsp_data_q.pop_front());
        data_free = 1'b1;
      end
      if (data_free) begin
        rsp_data_valid <= 1'b0;
        if (rsp_data_q.size() != 0 && !chance(gap_pct)) begin
          rsp_data_valid <= 1'b1;
          rsp_data       <= rsp_data_q[0];
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Channel between the two units
  // ---------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_beat_ready <= 1'b0;
      rx_beat_valid <= 1'b0;
    end else begin
      tx_beat_ready <= chance(ready_pct);
      rx_beat_valid <= tx_beat_valid && tx_beat_ready && !link_flush;
      rx_beat       <= tx_beat;
      rx_beat_index <= tx_beat_index;
    end
  end

  // ---------------------------------------------------------------------
  // Wire checker: the slot stream as the format defines it
  // ---------------------------------------------------------------------

  typedef enum int {
    WireHeader,
    WireStrobe,
    WireLine
  } wire_state_e;

  wire_state_e wire_state;
  msg_t        wire_msg;
  bit          wire_msg_rsp;
  int unsigned wire_part;
  int unsigned wire_line;
  bit          wire_pad;
  int unsigned wire_expect_index;
  longint      wire_beats;
  longint      wire_write_slots;
  longint      wire_pad_slots;
  longint      wire_flits_closed;
  longint      window_beats;
  longint      window_write_slots;
  longint      window_cycles;
  longint      rsp_during_starve;
  longint      req_during_starve;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || link_flush) begin
      wire_state        <= WireHeader;
      wire_pad          <= 1'b0;
      wire_expect_index <= 0;
      if (!rst_n) begin
        wire_beats        <= 0;
        wire_write_slots  <= 0;
        wire_pad_slots    <= 0;
        wire_flits_closed <= 0;
      end
    end else if (tx_beat_valid && tx_beat_ready) begin
      wire_state_e state;
      bit          pad;
      int unsigned part;
      int unsigned line;
      msg_t        msg;
      bit          msg_rsp;
      longint      write_slots;
      longint      pad_slots;
      state = wire_state;
      pad = wire_pad;
      part = wire_part;
      line = wire_line;
      msg = wire_msg;
      msg_rsp = wire_msg_rsp;
      write_slots = 0;
      pad_slots = 0;
      if (int'(tx_beat_index) != wire_expect_index) begin
        $error("beat %0d sent where beat %0d was due", tx_beat_index, wire_expect_index);
        errors++;
      end
      for (int unsigned j = 0; j < SlotsPerBeat; j++) begin
        int unsigned flit_slot;
        slot_t       slot;
        flit_slot = tx_beat_index * SlotsPerBeat + j;
        slot = tx_beat[j*SlotWidth+:SlotWidth];
        if (flit_slot == HeaderSlot || flit_slot == CrcSlot) begin
          if (slot != '0) begin
            $error("flit slot %0d is not left zero", flit_slot);
            errors++;
          end
          continue;
        end
        if (pad) begin
          pad_slots++;
          if (slot != '0) begin
            $error("slot %0d after padding is not zero", flit_slot);
            errors++;
          end
          continue;
        end
        case (state)
          WireHeader: begin
            msg_op_e op;
            op = msg_op_e'(slot[3:0]);
            if (slot == '0) begin
              pad = 1'b1;
              pad_slots++;
              if (flit_slot == 1) begin
                $error("empty flit sent");
                errors++;
              end
            end else if (op inside {MsgRead, MsgWrite, MsgAtomic}) begin
              if (wire_req_q.size() == 0) begin
                $error("request header %h on the wire, none expected", slot);
                errors++;
              end else begin
                msg = wire_req_q.pop_front();
                msg_rsp = 1'b0;
                if (slot !== msg.hdr) begin
                  $error("request header %h on the wire, expected %h", slot, msg.hdr);
                  errors++;
                end
              end
              part  = 0;
              line  = 0;
              state = msg.strobes ? WireStrobe : (msg.lines != 0) ? WireLine : WireHeader;
            end else if (op inside {MsgReadRsp, MsgWriteRsp, MsgAtomicRsp}) begin
              if (wire_rsp_q.size() == 0) begin
                $error("response header %h on the wire, none expected", slot);
                errors++;
              end else begin
                msg = wire_rsp_q.pop_front();
                msg_rsp = 1'b1;
                if (slot !== msg.hdr) begin
                  $error("response header %h on the wire, expected %h", slot, msg.hdr);
                  errors++;
                end
              end
              part  = 0;
              line  = 0;
              state = (msg.lines != 0) ? WireLine : WireHeader;
            end else begin
              $error("slot %h with opcode %0d on the wire", slot, op);
              errors++;
            end
          end
          WireStrobe: begin
            if (slot !== msg.strobe_bits[part*SlotWidth+:SlotWidth]) begin
              $error("strobe slot %0d is %h, expected %h", part, slot,
                     msg.strobe_bits[part*SlotWidth+:SlotWidth]);
              errors++;
            end
            part++;
            if (part == StrobeSlots) begin
              part  = 0;
              state = WireLine;
            end
          end
          default: begin
            if (slot !== msg.data[line][part*SlotWidth+:SlotWidth]) begin
              $error("line %0d slot %0d of a %s is wrong on the wire", line, part,
                     msg_rsp ? "response" : "request");
              errors++;
            end
            if (msg.write) begin
              write_slots++;
            end
            part++;
            if (part == SlotsPerLine) begin
              part = 0;
              line++;
              if (line == msg.lines) begin
                state = WireHeader;
              end
            end
          end
        endcase
      end
      if (tx_beat_index == BeatIndexWidth'(BeatsPerFlit - 1)) begin
        if (pad) begin
          wire_flits_closed <= wire_flits_closed + 1;
        end
        pad = 1'b0;
      end
      wire_state        <= state;
      wire_pad          <= pad;
      wire_part         <= part;
      wire_line         <= line;
      wire_msg          <= msg;
      wire_msg_rsp      <= msg_rsp;
      wire_expect_index <= (wire_expect_index + 1) % BeatsPerFlit;
      wire_beats        <= wire_beats + 1;
      wire_write_slots  <= wire_write_slots + write_slots;
      wire_pad_slots    <= wire_pad_slots + pad_slots;
    end
  end

  // ---------------------------------------------------------------------
  // Unpacker output checker
  // ---------------------------------------------------------------------

  msg_t        cur_req;
  int unsigned cur_req_left;
  int unsigned cur_req_line;
  msg_t        cur_rsp;
  int unsigned cur_rsp_left;
  int unsigned cur_rsp_line;
  int unsigned req_delivered;
  int unsigned rsp_delivered;
  longint      max_latency;
  longint      max_latency_read;
  always @(posedge clk) begin
    lone_pick_req <= chance(50);
  end

  // In the padding test one message at a time is in flight, so its latency is its own
  assign lone_slot = !req_msg_valid && !rsp_msg_valid && out_req_q.size() == 0 &&
      out_rsp_q.size() == 0 && cur_req_left == 0 && cur_rsp_left == 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_req_left     <= 0;
      cur_rsp_left     <= 0;
      req_delivered    <= 0;
      rsp_delivered    <= 0;
      taken_req_hdr    <= 0;
      taken_req_data   <= 0;
      taken_rsp_hdr    <= 0;
      max_latency      <= 0;
      max_latency_read <= 0;
    end else if (link_flush) begin
      cur_req_left   <= 0;
      cur_rsp_left   <= 0;
      taken_req_hdr  <= 0;
      taken_req_data <= 0;
      taken_rsp_hdr  <= 0;
      wire_req_q.delete();
      wire_rsp_q.delete();
      out_req_q.delete();
      out_rsp_q.delete();
    end else begin
      msg_t        req;
      int unsigned req_left;
      int unsigned req_line;
      msg_t        rsp;
      int unsigned rsp_left;
      int unsigned rsp_line;
      int unsigned req_done;
      int unsigned rsp_done;
      req_done = req_delivered;
      rsp_done = rsp_delivered;
      req = cur_req;
      req_left = cur_req_left;
      req_line = cur_req_line;
      rsp = cur_rsp;
      rsp_left = cur_rsp_left;
      rsp_line = cur_rsp_line;

      if (tgt_line_valid) begin
        if (req_left == 0) begin
          $error("request line with no request open");
          errors++;
        end else begin
          if (tgt_line.data !== req.data[req_line]) begin
            $error("request line %0d data differs", req_line);
            errors++;
          end
          if (tgt_line.strb !== req.strb[req_line]) begin
            $error("request line %0d strobes %h, expected %h", req_line, tgt_line.strb,
                   req.strb[req_line]);
            errors++;
          end
          if (tgt_line.last !== (req_left == 1)) begin
            $error("request line %0d last flag wrong", req_line);
            errors++;
          end
          req_left--;
          req_line++;
          if (req_left == 0) req_done++;
        end
      end
      if (tgt_hdr_valid) begin
        if (req_left != 0) begin
          $error("request header before the last line of the previous request");
          errors++;
        end
        if (out_req_q.size() == 0) begin
          $error("request header %h from the unpacker, none expected", tgt_hdr);
          errors++;
        end else begin
          req = out_req_q.pop_front();
          if (slot_t'(tgt_hdr) !== req.hdr) begin
            $error("request header %h from the unpacker, expected %h", tgt_hdr, req.hdr);
            errors++;
          end
          req_left = req.lines;
          req_line = 0;
          if (cycle - req.accept_cycle > max_latency) max_latency <= cycle - req.accept_cycle;
          if (req.lines == 0 && cycle - req.accept_cycle > max_latency_read) begin
            max_latency_read <= cycle - req.accept_cycle;
          end
        end
        if (req.lines == 0) req_done++;
      end

      if (trk_line_valid) begin
        if (rsp_left == 0) begin
          $error("response line with no response open");
          errors++;
        end else begin
          if (trk_line.data !== rsp.data[rsp_line]) begin
            $error("response line %0d data differs", rsp_line);
            errors++;
          end
          if (trk_line.last !== (rsp_left == 1)) begin
            $error("response line %0d last flag wrong", rsp_line);
            errors++;
          end
          rsp_left--;
          rsp_line++;
          if (rsp_left == 0) rsp_done++;
        end
      end
      if (trk_hdr_valid) begin
        if (rsp_left != 0) begin
          $error("response header before the last line of the previous response");
          errors++;
        end
        if (out_rsp_q.size() == 0) begin
          $error("response header %h from the unpacker, none expected", trk_hdr);
          errors++;
        end else begin
          rsp = out_rsp_q.pop_front();
          if (slot_t'(trk_hdr) !== rsp.hdr) begin
            $error("response header %h from the unpacker, expected %h", trk_hdr, rsp.hdr);
            errors++;
          end
          rsp_left = rsp.lines;
          rsp_line = 0;
        end
        if (rsp.lines == 0) rsp_done++;
      end

      if (unpack_error) begin
        $error("unpacker reports a malformed header");
        errors++;
      end

      cur_req <= req;
      cur_req_left <= req_left;
      cur_req_line <= req_line;
      cur_rsp <= rsp;
      cur_rsp_left <= rsp_left;
      cur_rsp_line <= rsp_line;
      req_delivered <= req_done;
      rsp_delivered <= rsp_done;

      // What the peer's receiver took goes back as credits later
      taken_req_hdr <= taken_req_hdr + longint'(tgt_hdr_valid);
      taken_req_data <= taken_req_data + longint'(tgt_line_valid);
      taken_rsp_hdr <= taken_rsp_hdr + longint'(trk_hdr_valid);
    end
  end

  // ---------------------------------------------------------------------
  // Own credit returns against the rule
  // ---------------------------------------------------------------------

  bit          own_sample;
  credit_cnt_t own_count;
  credit_cnt_t own_init;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_req_hdr_credit  <= 1'b0;
      own_req_data_credit <= 1'b0;
      own_rsp_hdr_credit  <= 1'b0;
      own_req_hdr_free    <= '0;
      own_req_data_free   <= '0;
      own_rsp_hdr_free    <= '0;
      own_sample          <= 1'b1;
      own_count           <= '0;
      own_init            <= '0;
    end else begin
      // Check the outputs of the cycle that ends now
      if (cycle > 0) begin
        if (credit_cnt !== own_count) begin
          $error("credit_cnt_o %h, expected %h", credit_cnt, own_count);
          errors++;
        end
        if (init_credit !== own_init) begin
          $error("init_credit_o %h, expected %h", init_credit, own_init);
          errors++;
        end
      end
      if (own_sample) begin
        own_init.req_hdr   <= own_req_hdr_free;
        own_init.req_data  <= own_req_data_free;
        own_init.rsp_hdr   <= own_rsp_hdr_free;
        own_count.req_hdr  <= credit_t'(own_req_hdr_credit);
        own_count.req_data <= credit_t'(own_req_data_credit);
        own_count.rsp_hdr  <= credit_t'(own_rsp_hdr_credit);
      end else begin
        own_count.req_hdr  <= own_count.req_hdr + credit_t'(own_req_hdr_credit);
        own_count.req_data <= own_count.req_data + credit_t'(own_req_data_credit);
        own_count.rsp_hdr  <= own_count.rsp_hdr + credit_t'(own_rsp_hdr_credit);
      end
      own_sample          <= link_flush;
      own_req_hdr_credit  <= chance(40);
      own_req_data_credit <= chance(60);
      own_rsp_hdr_credit  <= chance(30);
      own_req_hdr_free    <= credit_t'($urandom_range(TgtHdrEntries));
      own_req_data_free   <= credit_t'($urandom_range(TgtDataLines));
      own_rsp_hdr_free    <= credit_t'($urandom_range(RspHdrEntries));
    end
  end

  // ---------------------------------------------------------------------
  // Sequence and results
  // ---------------------------------------------------------------------

  initial begin
    errors = 0;
    traffic_on = 1'b0;
    freeze_req = 1'b0;
    freeze_rsp = 1'b0;
    for (int unsigned b = 0; b < RqBlocks; b++) begin
      block_busy[b] = 1'b0;
    end
    wait (rst_n === 1'b1);
    wait (link_active === 1'b1);
    traffic_on = 1'b1;

    case (profile)
      ProfileStarve: begin
        // Stop the request VC's returns, then the response VC's, and see the other VC go on
        repeat (500) @(posedge clk);
        freeze_req = 1'b1;
        repeat (200) @(posedge clk);
        req_during_starve = req_accepted;
        rsp_during_starve = rsp_delivered;
        repeat (1500) @(posedge clk);
        req_during_starve = req_accepted - req_during_starve;
        rsp_during_starve = rsp_delivered - rsp_during_starve;
        $display("request VC starved: %0d requests taken, %0d responses delivered",
                 req_during_starve, rsp_during_starve);
        if (req_during_starve != 0 || rsp_during_starve < 100) begin
          $error("starving the request VC blocked the response VC or leaked requests");
          errors++;
        end
        freeze_req = 1'b0;
        repeat (300) @(posedge clk);
        freeze_rsp = 1'b1;
        repeat (200) @(posedge clk);
        req_during_starve = req_delivered;
        rsp_during_starve = rsp_accepted;
        repeat (1500) @(posedge clk);
        req_during_starve = req_delivered - req_during_starve;
        rsp_during_starve = rsp_accepted - rsp_during_starve;
        $display("response VC starved: %0d requests delivered, %0d responses taken",
                 req_during_starve, rsp_during_starve);
        if (rsp_during_starve != 0 || req_during_starve < 100) begin
          $error("starving the response VC blocked the request VC or leaked responses");
          errors++;
        end
        freeze_rsp = 1'b0;
      end
      ProfileWriteStream: begin
        longint start_beats;
        longint start_slots;
        longint start_cycle;
        repeat (2000) @(posedge clk);
        start_beats = wire_beats;
        start_slots = wire_write_slots;
        start_cycle = cycle;
        repeat (10000) @(posedge clk);
        window_beats = wire_beats - start_beats;
        window_write_slots = wire_write_slots - start_slots;
        window_cycles = cycle - start_cycle;
        $display("%s stream: %0d beats in %0d cycles, %s data %0.2f%% of flit bytes",
                 stream_rsp ? "read response" : "write", window_beats, window_cycles,
                 stream_rsp ? "read" : "write",
                 100.0 * real'(window_write_slots) / real'(window_beats * SlotsPerBeat));
        // 17 slots per write in 14 payload slots per flit
        if (real'(window_write_slots) / real'(window_beats * SlotsPerBeat) < 0.82) begin
          $error("data fraction below 82%%");
          errors++;
        end
        if (ready_pct == 100 && window_beats < window_cycles - 1) begin
          $error("packer sent %0d beats in %0d ready cycles", window_beats, window_cycles);
          errors++;
        end
        traffic_on = 1'b0;
      end
      default: ;
    endcase

    // Drain and finish
    while ((profile != ProfileWriteStream && (req_generated < num_msgs || rsp_generated < num_msgs))
           && cycle < max_cycles) begin
      @(posedge clk);
    end
    traffic_on = 1'b0;
    while ((req_msg_valid || rsp_msg_valid || out_req_q.size() != 0 || out_rsp_q.size() != 0 ||
            free_order_q.size() != 0 || !link_active) && cycle < max_cycles) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    if (cycle >= max_cycles) begin
      $error("timed out with %0d requests and %0d responses undelivered", out_req_q.size(),
             out_rsp_q.size());
      errors++;
    end
    for (int unsigned b = 0; b < RqBlocks; b++) begin
      if (block_busy[b]) begin
        $error("block %0d never returned", b);
        errors++;
      end
    end
    if (wire_req_q.size() != 0 || wire_rsp_q.size() != 0) begin
      $error("messages never seen on the wire");
      errors++;
    end
    if (profile == ProfilePad && wire_flits_closed == 0) begin
      $error("no flit was closed early");
      errors++;
    end
    // A lone read passes about eight pipeline stages on its way, so a flit that waited for more
    // messages would show up here
    if (profile == ProfilePad && (max_latency_read > 12 || max_latency > 24)) begin
      $error("a lone request took %0d cycles to come out (read %0d)", max_latency,
             max_latency_read);
      errors++;
    end
    $display("%s: %0d requests and %0d responses taken, %0d and %0d delivered", test_name,
             req_accepted, rsp_accepted, req_delivered, rsp_delivered);
    $display("%s: %0d beats, %0d flits closed early, %0d padding slots", test_name, wire_beats,
             wire_flits_closed, wire_pad_slots);
    $display("%s: request latency up to %0d cycles, read request up to %0d", test_name,
             max_latency, max_latency_read);
    if ((req_delivered == 0 && !stream_rsp) ||
        (rsp_delivered == 0 && (profile != ProfileWriteStream || stream_rsp))) begin
      $error("no traffic went through");
      errors++;
    end
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
