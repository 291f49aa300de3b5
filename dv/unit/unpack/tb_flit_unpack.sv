// Unpacker fed by its own slot-stream encoder: dense streams, garbage after padding, bad
// opcodes and flushes in the middle of a message

module tb_flit_unpack;

  import tl_pkg::*;

  localparam int unsigned MaxLines = LinesPerBlock;

  // The packer's budget: one receiver output cycle per beat and VC, with a burst of four. A
  // message may start on any positive balance and leave its VC in debt.
  localparam int unsigned TokenMax = 4;

  typedef struct packed {
    slot_t                hdr;
    logic [2:0]           lines;
    line_t [MaxLines-1:0] data;
    strb_t [MaxLines-1:0] strb;
    int                   segment;
  } msg_t;

  typedef struct packed {
    line_t                     data;
    logic [BeatIndexWidth-1:0] index;
    logic                      flush_after;
  } beat_t;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  end

  string       test_name;
  int unsigned seed;
  int unsigned num_msgs;
  int unsigned gap_pct;
  int unsigned dense;
  int unsigned bad_pct;
  int unsigned flush_pct;
  int unsigned errors;

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  // ---------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------

  logic                           link_flush;
  logic                           rx_beat_valid;
  line_t                          rx_beat;
  logic      [BeatIndexWidth-1:0] rx_beat_index;
  logic                           tgt_hdr_valid;
  req_hdr_t                       tgt_hdr;
  logic                           tgt_line_valid;
  req_line_t                      tgt_line;
  logic                           trk_hdr_valid;
  rsp_hdr_t                       trk_hdr;
  logic                           trk_line_valid;
  rsp_line_t                      trk_line;
  logic                           unpack_error;

  tl_flit_unpack u_dut (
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
  // Encoder
  // ---------------------------------------------------------------------

  beat_t       beats_q     [$];
  msg_t        expect_req_q[$];
  msg_t        expect_rsp_q[$];
  slot_t       flit_slots  [$];
  int          tokens      [2];
  int unsigned bad_headers;
  int unsigned burst;
  bit          burst_data;
  int unsigned flushes;
  int unsigned flits;

  function automatic line_t random_line();
    line_t line;
    for (int unsigned i = 0; i < AxiDataWidth / 32; i++) begin
      line[i*32+:32] = $urandom();
    end
    return line;
  endfunction

  function automatic slot_t random_slot();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // Four beats from the payload slots, with noise where the retry unit puts header and CRC
  function automatic void finish_flit(bit flush_after);
    slot_t all_slots[SlotsPerFlit];
    all_slots[HeaderSlot] = random_slot();
    all_slots[CrcSlot] = random_slot();
    for (int unsigned s = 0; s < PayloadSlots; s++) begin
      all_slots[s+1] = flit_slots[s];
    end
    for (int unsigned b = 0; b < BeatsPerFlit; b++) begin
      beat_t beat;
      for (int unsigned j = 0; j < SlotsPerBeat; j++) begin
        beat.data[j*SlotWidth+:SlotWidth] = all_slots[b*SlotsPerBeat+j];
      end
      beat.index = BeatIndexWidth'(b);
      beat.flush_after = flush_after && (b == BeatsPerFlit - 1);
      beats_q.push_back(beat);
    end
    flit_slots.delete();
    flits++;
  endfunction

  // Tokens are earned per beat, so one is granted whenever the slot position passes the end of
  // a beat: payload slots 3, 7, 11 and 14 end the four beats of a flit.
  function automatic void grant_if_beat_end(int unsigned position);
    if (position == 3 || position == 7 || position == 11 || position == PayloadSlots) begin
      for (int unsigned v = 0; v < 2; v++) begin
        tokens[v] = (tokens[v] < int'(TokenMax)) ? tokens[v] + 1 : int'(TokenMax);
      end
    end
  endfunction

  function automatic void put_slot(slot_t slot);
    flit_slots.push_back(slot);
    grant_if_beat_end(flit_slots.size());
    if (flit_slots.size() == PayloadSlots) begin
      finish_flit(1'b0);
    end
  endfunction

  // Close the flit with a padding slot, followed by zeros or by noise the unpacker must ignore
  function automatic void close_flit(bit noise, bit bad);
    if (flit_slots.size() == 0 && !bad) return;
    if (bad) begin
      slot_t slot;
      slot = random_slot();
      slot[3:0] = 4'd5 + 4'($urandom_range(3));
      flit_slots.push_back(slot);
      bad_headers++;
    end else begin
      flit_slots.push_back('0);
    end
    grant_if_beat_end(flit_slots.size());
    while (flit_slots.size() < PayloadSlots) begin
      flit_slots.push_back(noise ? random_slot() : '0);
      grant_if_beat_end(flit_slots.size());
    end
    finish_flit(1'b0);
  endfunction

  function automatic strb_t span_strobes(int unsigned first, int unsigned last, int unsigned line);
    strb_t strb;
    for (int unsigned b = 0; b < LineBytes; b++) begin
      int unsigned offset;
      offset  = line * LineBytes + b;
      strb[b] = (offset >= first) && (offset <= last);
    end
    return strb;
  endfunction

  function automatic msg_t make_request(bit dense_mix);
    req_hdr_t    hdr;
    msg_t        m;
    int unsigned first;
    int unsigned bytes;
    int unsigned pick;
    int unsigned window;
    block_strb_t strobes;
    hdr = '0;
    m = '0;
    pick = $urandom_range(99);
    hdr.op = (pick < (dense_mix ? 70 : 35)) ? MsgRead : (pick < 85) ? MsgWrite : MsgAtomic;
    if (burst != 0) hdr.op = burst_data ? MsgWrite : MsgRead;
    if (hdr.op == MsgAtomic) begin
      // An AtomicCompare may address the upper half of its outbound data, and its strobes
      // still cover the whole window aligned to the outbound size (AXI5)
      bytes  = 1 << $urandom_range(5);
      window = $urandom_range(BlockBytes / bytes - 1) * bytes;
      first  = (bytes > 1 && chance(50)) ? window + bytes / 2 : window;
    end else if (burst != 0) begin
      first = 0;
      bytes = BlockBytes;
    end else begin
      first = $urandom_range(BlockBytes - 1);
      bytes = dense_mix ? $urandom_range(LineBytes - (first % LineBytes), 1) :
          $urandom_range(BlockBytes - first, 1);
    end
    hdr.addr = {$urandom_range(32'hffff), $urandom()};
    hdr.addr[BlockOffsetWidth-1:0] = first[BlockOffsetWidth-1:0];
    hdr.bytes_m1 = BlockOffsetWidth'(bytes - 1);
    hdr.lines_m1 = LineIndexWidth'(((first + bytes - 1) / LineBytes) - (first / LineBytes));
    if (hdr.op == MsgAtomic) hdr.lines_m1 = '0;
    hdr.sparse = chance(40);
    hdr.tag = $urandom();
    hdr.cls = $urandom();
    hdr.src_node = $urandom();
    hdr.dst_node = $urandom();
    hdr.size = (hdr.op == MsgAtomic) ? axi_size_t'($clog2(bytes)) : axi_size_t'($urandom());
    hdr.atop = $urandom();
    hdr.prot = $urandom();
    m.hdr = slot_t'(hdr);
    m.lines = (hdr.op == MsgWrite) ? 3'(hdr.lines_m1) + 1 : (hdr.op == MsgAtomic) ? 3'd1 : 3'd0;
    strobes = {random_slot(), random_slot()};
    for (int unsigned k = 0; k < m.lines; k++) begin
      int unsigned line;
      line = first / LineBytes + k;
      m.data[k] = random_line();
      m.strb[k] = hdr.sparse ? strobes[line*LineBytes+:LineBytes] :
          (hdr.op == MsgAtomic) ? span_strobes(window, window + bytes - 1, line) :
          span_strobes(first, first + bytes - 1, line);
    end
    return m;
  endfunction

  function automatic msg_t make_response(bit dense_mix);
    rsp_hdr_t    hdr;
    msg_t        m;
    int unsigned pick;
    hdr = '0;
    m = '0;
    pick = $urandom_range(99);
    hdr.op = (pick < (dense_mix ? 30 : 50)) ? MsgReadRsp : (pick < 85) ? MsgWriteRsp : MsgAtomicRsp;
    hdr.lines_m1 = (dense_mix || hdr.op == MsgAtomicRsp) ? '0 : $urandom();
    if (hdr.op == MsgWriteRsp) hdr.lines_m1 = $urandom();
    if (burst != 0) begin
      hdr.op = burst_data ? MsgReadRsp : MsgWriteRsp;
      hdr.lines_m1 = burst_data ? 2'd3 : 2'd0;
    end
    hdr.tag = $urandom();
    hdr.cls = $urandom();
    hdr.resp = axi_resp_e'($urandom());
    hdr.poison = $urandom();
    hdr.cmark = $urandom();
    hdr.src_node = $urandom();
    m.hdr = slot_t'(hdr);
    m.lines = (hdr.op == MsgReadRsp) ? 3'(hdr.lines_m1) + 1 : (hdr.op == MsgAtomicRsp) ? 3'd1 : 3'd0;
    for (int unsigned k = 0; k < m.lines; k++) begin
      m.data[k] = random_line();
    end
    return m;
  endfunction

  function automatic int unsigned cost(msg_t m);
    return (m.lines == 0) ? 1 : m.lines;
  endfunction

  function automatic bit at_beat_end();
    int unsigned position;
    position = flit_slots.size();
    return (position == 0 || position == 3 || position == 7 || position == 11);
  endfunction

  // Slots of one message, strobes rebuilt from the expected per-line strobes. A cut message
  // stops at the end of the beat in which its first line ends, so its second line never
  // completes.
  function automatic void put_message(msg_t m, bit request, bit cut);
    req_hdr_t hdr;
    hdr = req_hdr_t'(m.hdr);
    put_slot(m.hdr);
    if (request && hdr.sparse && m.lines != 0) begin
      block_strb_t strobes;
      int unsigned first_line;
      strobes = {random_slot(), random_slot()};
      first_line = hdr.addr[BlockOffsetWidth-1:LineOffsetWidth];
      for (int unsigned k = 0; k < m.lines; k++) begin
        strobes[(first_line+k)*LineBytes+:LineBytes] = m.strb[k];
      end
      put_slot(strobes[0+:SlotWidth]);
      put_slot(strobes[SlotWidth+:SlotWidth]);
    end
    for (int unsigned k = 0; k < m.lines; k++) begin
      for (int unsigned p = 0; p < SlotsPerLine; p++) begin
        if (cut && k == 1 && at_beat_end()) return;
        put_slot(m.data[k][p*SlotWidth+:SlotWidth]);
      end
    end
  endfunction

  // Builds the whole stimulus
  task automatic encode();
    msg_t        pending   [2];
    bit          have      [2];
    int unsigned made;
    int unsigned vc;
    bit          dense_mix;
    dense_mix = (dense != 0);
    tokens[0] = TokenMax;
    tokens[1] = TokenMax;
    have[0] = 1'b0;
    have[1] = 1'b0;
    made = 0;
    while (made < num_msgs) begin
      if (!have[0]) begin
        pending[0] = make_request(dense_mix);
        have[0] = 1'b1;
      end
      if (!have[1]) begin
        pending[1] = make_response(dense_mix);
        have[1] = 1'b1;
      end
      if (burst != 0 && chance(10)) burst_data = !burst_data;
      pending[0].segment = flushes;
      pending[1].segment = flushes;
      vc = (burst > 1) ? 0 : $urandom_range(1);
      if (tokens[vc] <= 0 && burst < 2) vc = 1 - vc;
      if (tokens[vc] <= 0) begin
        if (flit_slots.size() == 0) begin
          $error("both VCs wait for tokens on an empty stream");
          errors++;
          break;
        end
        close_flit(chance(50), 1'b0);
        continue;
      end

      if (flush_pct != 0 && chance(flush_pct) && pending[vc].lines >= 2) begin
        // Cut the stream after the first line and a part of the second, then flush. The
        // header and first line must come out, the rest never.
        put_message(pending[vc], vc == 0, 1'b1);
        if (vc == 0) expect_req_q.push_back(pending[vc]);
        else expect_rsp_q.push_back(pending[vc]);
        for (int unsigned v = 0; v < 2; v++) begin
          tokens[v] = TokenMax;
        end
        if (flit_slots.size() != 0) begin
          int unsigned keep;
          keep = flit_slots.size() / SlotsPerBeat + 1;
          while (flit_slots.size() < PayloadSlots) flit_slots.push_back(random_slot());
          finish_flit(1'b0);
          repeat (BeatsPerFlit - keep) void'(beats_q.pop_back());
        end
        beats_q[$].flush_after = 1'b1;
        flushes++;
        have[vc] = 1'b0;
        made++;
        continue;
      end

      tokens[vc] -= int'(cost(pending[vc]));
      put_message(pending[vc], vc == 0, 1'b0);
      if (vc == 0) expect_req_q.push_back(pending[vc]);
      else expect_rsp_q.push_back(pending[vc]);
      have[vc] = 1'b0;
      made++;

      if (bad_pct != 0 && chance(bad_pct)) begin
        close_flit(1'b1, 1'b1);
      end else if (!dense_mix && chance(5)) begin
        close_flit(chance(50), 1'b0);
      end
    end
    close_flit(1'b1, 1'b0);
  endtask

  // ---------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------

  // Each flush waits for the outputs of everything before it, and the checker then expects
  // nothing more from the cut message
  int unsigned flush_wait;
  bit          stream_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_beat_valid <= 1'b0;
      link_flush    <= 1'b0;
      flush_wait    <= 0;
      stream_done   <= 1'b0;
    end else begin
      rx_beat_valid <= 1'b0;
      link_flush    <= 1'b0;
      if (flush_wait != 0) begin
        flush_wait <= flush_wait - 1;
        link_flush <= (flush_wait == 1);
      end else if (beats_q.size() != 0) begin
        if (!chance(gap_pct)) begin
          beat_t beat;
          beat = beats_q.pop_front();
          rx_beat_valid <= 1'b1;
          rx_beat       <= beat.data;
          rx_beat_index <= beat.index;
          if (beat.flush_after) flush_wait <= 24;
        end
      end else begin
        stream_done <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Checker
  // ---------------------------------------------------------------------

  msg_t        cur_req;
  int unsigned req_left;
  int unsigned req_line;
  msg_t        cur_rsp;
  int unsigned rsp_left;
  int unsigned rsp_line;
  int unsigned req_done;
  int unsigned rsp_done;
  int unsigned error_pulses;
  int          segment;
  int unsigned max_hdr_count;
  int unsigned max_line_count;

  // Queue high-water marks inside the unpacker, to show how close the budget runs them
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.req_hdr_count > max_hdr_count) max_hdr_count <= u_dut.req_hdr_count;
      if (u_dut.rsp_hdr_count > max_hdr_count) max_hdr_count <= u_dut.rsp_hdr_count;
      if (u_dut.req_lines > max_line_count) begin
        max_line_count <= u_dut.req_lines;
      end
      if (u_dut.rsp_lines > max_line_count) begin
        max_line_count <= u_dut.rsp_lines;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_left     <= 0;
      rsp_left     <= 0;
      req_done     <= 0;
      rsp_done     <= 0;
      error_pulses <= 0;
      segment      <= 0;
    end else if (link_flush) begin
      // The cut message is dropped after its first line, and everything before it is out
      if (!((req_left != 0 && req_line == 1 && rsp_left == 0) ||
            (rsp_left != 0 && rsp_line == 1 && req_left == 0))) begin
        $error("flush without exactly the first line of the cut message out");
        errors++;
      end
      if ((expect_req_q.size() != 0 && expect_req_q[0].segment <= segment) ||
          (expect_rsp_q.size() != 0 && expect_rsp_q[0].segment <= segment)) begin
        $error("messages before flush %0d never came out", segment);
        errors++;
      end
      req_left <= 0;
      rsp_left <= 0;
      segment  <= segment + 1;
    end else begin
      msg_t        req;
      msg_t        rsp;
      int unsigned rl;
      int unsigned rline;
      int unsigned sl;
      int unsigned sline;
      int unsigned rdone;
      int unsigned sdone;
      req = cur_req;
      rsp = cur_rsp;
      rl = req_left;
      rline = req_line;
      sl = rsp_left;
      sline = rsp_line;
      rdone = req_done;
      sdone = rsp_done;
      if (unpack_error) error_pulses <= error_pulses + 1;

      if (tgt_line_valid) begin
        if (rl == 0) begin
          $error("request line outside a request");
          errors++;
        end else begin
          if (tgt_line.data !== req.data[rline] || tgt_line.strb !== req.strb[rline] ||
              tgt_line.last !== (rl == 1)) begin
            $error("request line %0d: data, strobes %h (expected %h) or last wrong", rline,
                   tgt_line.strb, req.strb[rline]);
            errors++;
          end
          rl--;
          rline++;
          if (rl == 0) rdone++;
        end
      end
      if (tgt_hdr_valid) begin
        if (rl != 0) begin
          $error("request header inside a request");
          errors++;
        end
        if (expect_req_q.size() == 0) begin
          req = '0;
          $error("request header %h with none expected", tgt_hdr);
          errors++;
        end else begin
          req = expect_req_q.pop_front();
          if (slot_t'(tgt_hdr) !== req.hdr) begin
            $error("request header %h, expected %h", tgt_hdr, req.hdr);
            errors++;
          end
        end
        rl = req.lines;
        rline = 0;
        if (rl == 0) rdone++;
      end

      if (trk_line_valid) begin
        if (sl == 0) begin
          $error("response line outside a response");
          errors++;
        end else begin
          if (trk_line.data !== rsp.data[sline] || trk_line.last !== (sl == 1)) begin
            $error("response line %0d: data or last wrong", sline);
            errors++;
          end
          sl--;
          sline++;
          if (sl == 0) sdone++;
        end
      end
      if (trk_hdr_valid) begin
        if (sl != 0) begin
          $error("response header inside a response");
          errors++;
        end
        if (expect_rsp_q.size() == 0) begin
          rsp = '0;
          $error("response header %h with none expected", trk_hdr);
          errors++;
        end else begin
          rsp = expect_rsp_q.pop_front();
          if (slot_t'(trk_hdr) !== rsp.hdr) begin
            $error("response header %h, expected %h", trk_hdr, rsp.hdr);
            errors++;
          end
        end
        sl = rsp.lines;
        sline = 0;
        if (sl == 0) sdone++;
      end
      cur_req  <= req;
      cur_rsp  <= rsp;
      req_left <= rl;
      req_line <= rline;
      rsp_left <= sl;
      rsp_line <= sline;
      req_done <= rdone;
      rsp_done <= sdone;
    end
  end

  // ---------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "dense";
    if (!$value$plusargs("MSGS=%d", num_msgs)) num_msgs = 4000;
    void'($urandom(seed));
    errors = 0;
    max_hdr_count = 0;
    max_line_count = 0;
    bad_headers = 0;
    flushes = 0;
    flits = 0;
    gap_pct = 0;
    dense = 0;
    burst = 0;
    burst_data = 1'b0;
    bad_pct = 0;
    flush_pct = 0;
    case (test_name)
      "dense": dense = 1;
      "burst": burst = 1;
      "burst_req": burst = 2;
      "mixed": gap_pct = 20;
      "bad": bad_pct = 3;
      "flush": begin
        flush_pct = 2;
        gap_pct   = 10;
      end
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase
    encode();
    $display("%s: %0d flits, %0d requests and %0d responses expected, %0d bad headers, %0d flushes",
             test_name, flits, expect_req_q.size(), expect_rsp_q.size(), bad_headers, flushes);

    wait (stream_done === 1'b1);
    repeat (50) @(posedge clk);
    if (expect_req_q.size() != 0 || expect_rsp_q.size() != 0 || req_left != 0 || rsp_left != 0)
        begin
      $error("%0d requests and %0d responses never came out", expect_req_q.size(),
             expect_rsp_q.size());
      errors++;
    end
    if (error_pulses != bad_headers) begin
      $error("error_o pulsed %0d times for %0d bad headers", error_pulses, bad_headers);
      errors++;
    end
    $display("%s: %0d requests and %0d responses delivered", test_name, req_done, rsp_done);
    $display("%s: queues filled up to %0d headers and %0d lines", test_name, max_hdr_count,
             max_line_count);
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
