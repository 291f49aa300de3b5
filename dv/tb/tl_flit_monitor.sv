// Flit checks and statistics on both directions of the PCS
module tl_flit_monitor
  import tl_pkg::*;
  import tl_tb_pkg::*;
(
    input logic clk_i,
    input logic [NumInst-1:0] rst_ni,
    input logic link_up_i,

    // Transmit side of each endpoint, as accepted by the PCS
    input logic [NumInst-1:0]  tx_valid_i,
    input logic [NumInst-1:0]  tx_ready_i,
    input line_t [NumInst-1:0] tx_data_i,
    input logic [NumInst-1:0]  tx_sof_i,

    // Receive side of each endpoint
    input logic [NumInst-1:0]  rx_valid_i,
    input line_t [NumInst-1:0] rx_data_i,
    input logic [NumInst-1:0]  rx_sof_i
);

  localparam int unsigned PayloadBits = PayloadSlots * SlotWidth;
  localparam int unsigned SeqSpace = 1 << SeqWidth;
  localparam int unsigned AckQuietCycles = 2000;

  typedef logic [8*FlitBytes-1:0] flit_t;
  typedef logic [PayloadBits-1:0] payload_t;

  logic [31:0] crc_table[256];

  initial begin
    for (int n = 0; n < 256; n++) begin
      automatic logic [31:0] value = 32'(n);
      for (int k = 0; k < 8; k++) value = value[0] ? (value >> 1) ^ 32'hEDB8_8320 : value >> 1;
      crc_table[n] = value;
    end
  end

  // zlib crc32 of bytes 0 to 251
  function automatic logic [31:0] flit_crc(flit_t flit);
    logic [31:0] state = 32'hFFFF_FFFF;
    for (int i = 0; i < CrcByteOffset; i++)
      state = (state >> 8) ^ crc_table[(state[7:0] ^ flit[8*i+:8])];
    return ~state;
  endfunction

  function automatic bit crc_good(flit_t flit);
    return flit[8*CrcByteOffset+:32] == flit_crc(flit);
  endfunction

  function automatic flit_hdr_t header_of(flit_t flit);
    return flit_hdr_t'(flit[SlotWidth-1:0]);
  endfunction

  function automatic payload_t payload_of(flit_t flit);
    return flit[SlotWidth+:PayloadBits];
  endfunction

  // Bytes the scheduler charges: the piece's bytes, and for an atomic its
  // outbound bytes plus the operand it returns
  function automatic int request_cost(req_hdr_t request);
    int outbound = 1 << request.size;
    if (request.op != MsgAtomic) return int'(request.bytes_m1) + 1;
    if (!atomic_returns_data(request.atop)) return outbound;
    return outbound + atomic_operand_bytes(request.atop, request.size);
  endfunction

  // Slots taken by the message whose header slot is given, 0 for a bad op
  function automatic int message_slots(slot_t slot, output bit is_write, output int data_slots);
    req_hdr_t request = req_hdr_t'(slot);
    rsp_hdr_t response = rsp_hdr_t'(slot);
    int lines;
    is_write = 0;
    data_slots = 0;
    case (msg_op_e'(slot[3:0]))
      MsgPad: return 1;
      MsgRead: return 1;
      MsgWrite: begin
        lines = int'(request.lines_m1) + 1;
        is_write = 1;
        data_slots = lines * SlotsPerLine;
        return 1 + (request.sparse ? StrobeSlots : 0) + data_slots;
      end
      MsgAtomic: return 1 + (request.sparse ? StrobeSlots : 0) + SlotsPerLine;
      MsgReadRsp: return 1 + (int'(response.lines_m1) + 1) * SlotsPerLine;
      MsgWriteRsp: return 1;
      MsgAtomicRsp: return 1 + SlotsPerLine;
      default: return 0;
    endcase
  endfunction

  // Statistics read by the tests
  longint unsigned tx_flits[NumInst];
  longint unsigned tx_new_flits[NumInst];
  longint unsigned tx_replayed_flits[NumInst];
  longint unsigned tx_ctrl_flits[NumInst];
  longint unsigned tx_init_flits[NumInst];
  longint unsigned tx_write_data_slots[NumInst];
  longint unsigned tx_messages[NumInst];
  longint unsigned rx_accepted[NumInst];
  longint unsigned rx_bad_crc[NumInst];
  int unsigned tx_restarts[NumInst];
  int unsigned tx_not_held[NumInst];
  longint unsigned class_messages[NumInst][NumClasses];
  longint unsigned class_last_cycle[NumInst][NumClasses];
  longint unsigned class_cost[NumInst][NumClasses];
  longint unsigned class_marks[NumInst][NumClasses];
  // Requests per 256 KiB address region (address bits 20:18) and class
  longint unsigned region_class_messages[NumInst][8][NumClasses];
  // Number in tx_messages of the latest of those requests
  longint unsigned region_class_last[NumInst][8][NumClasses];
  longint unsigned rsp_poisoned[NumInst];
  longint unsigned tx_naks[NumInst];
  longint unsigned tx_rewinds[NumInst];
  longint unsigned rx_naks[NumInst];
  longint unsigned rx_init_naks[NumInst];
  longint unsigned tx_seen_inits[NumInst];
  longint unsigned rx_breaks[NumInst];
  int unsigned tx_misaligned[NumInst];
  int unsigned tx_padded[NumInst];

  // Credits that each endpoint has advertised, and what its peer has used
  // of them since the peer's own handshake started
  credit_cnt_t sent_credits[NumInst];
  credit_cnt_t sent_init_credits[NumInst];
  credit_cnt_t used_credits[NumInst];
  bit credits_tracked[NumInst];

  // Session pairing. An endpoint sends data and control flits only while
  // active, so its first one after a restart pairs it with the peer's session
  // of that moment. Once the peer restarts again, the endpoint is left in a
  // finished session until its own restart, and its credits and acks there
  // belong to nothing the peer now holds.
  bit paired[NumInst];
  int unsigned paired_session[NumInst];

  function automatic bit in_session(int sender);
    return paired[sender] && paired_session[sender] == tx_restarts[1-sender];
  endfunction

  function automatic int credit_room(credit_t advertised, credit_t returned, credit_t used);
    credit_t room = advertised + returned - used;
    return room >= credit_t'(1 << (CreditWidth - 1)) ? int'(room) - (1 << CreditWidth) : int'(room);
  endfunction

  // Checked as each message header leaves its sender
  function automatic void check_credits(int sender);
    int receiver = 1 - sender;
    int room_hdr = credit_room(sent_init_credits[receiver].req_hdr, sent_credits[receiver].req_hdr,
                               used_credits[sender].req_hdr);
    int room_data = credit_room(sent_init_credits[receiver].req_data,
                                sent_credits[receiver].req_data, used_credits[sender].req_data);
    int room_rsp = credit_room(sent_init_credits[receiver].rsp_hdr, sent_credits[receiver].rsp_hdr,
                               used_credits[sender].rsp_hdr);
    if (!credits_tracked[sender] || !in_session(sender)) return;
    if (room_hdr < 0 || room_data < 0 || room_rsp < 0)
      tb_error($sformatf("endpoint %0d sent beyond its credits (room %0d %0d %0d)", sender, room_hdr,
                         room_data, room_rsp));
    if (room_hdr > TgtHdrEntries || room_data > TgtDataLines || room_rsp > RspHdrEntries)
      tb_error($sformatf("endpoint %0d was given more credits than its peer has room (room %0d %0d %0d, init %p, returned %p, used %p)",
                         sender, room_hdr, room_data, room_rsp, sent_init_credits[receiver],
                         sent_credits[receiver], used_credits[sender]));
  endfunction

  for (genvar dir = 0; dir < NumInst; dir++) begin : g_dir
    localparam int Receiver = 1 - dir;

    flit_t tx_flit;
    int tx_beat;
    logic tx_valid_q;
    logic tx_ready_q;
    line_t tx_data_q;
    logic tx_sof_q;
    flit_t rx_flit;
    int rx_beat;
    bit rx_in_flit;

    // Sender's sequence state and the payloads of unacknowledged flits
    seq_t next_new;
    bit synced;
    payload_t sent[SeqSpace];
    bit sent_valid[SeqSpace];
    int msg_remaining;
    bit msg_is_write;
    int msg_data_slots;
    bit last_replayed;
    bit flit_in_failure;
    seq_t last_seq;
    bit rx_orphan;

    // Receiver's expected sequence number as seen from the wire
    seq_t rx_expected;

    // Receiver's link state as its own good inits set it. A seen-set init
    // makes it active and a seen-clear one takes it down. Its quiet time and
    // the downs that it decides alone (receive timeout, ENABLE, unpacker) do
    // not show here, so a test that counts NAKs must see no link down.
    bit rx_active;
    longint unsigned ack_check_from;

    // A new handshake restarts both ends of this direction at sequence 0.
    // The ack check rests for a while because flits from before can still
    // be on the wire.
    function automatic void restart();
      tx_restarts[dir]++;
      next_new = '0;
      rx_expected = '0;
      ack_check_from = cycle + AckQuietCycles;
      synced = 1;
      msg_remaining = 0;
      msg_data_slots = 0;
      for (int s = 0; s < SeqSpace; s++) sent_valid[s] = 0;
      used_credits[dir] = '0;
      sent_credits[dir] = '0;
      credits_tracked[dir] = 1;
      paired[dir] = 0;
    endfunction

    function automatic void decode_payload(payload_t payload);
      for (int index = 0; index < PayloadSlots; index++) begin
        slot_t slot = payload[SlotWidth*index+:SlotWidth];
        if (msg_remaining == 0) begin
          bit is_write;
          int data_slots;
          int slots = message_slots(slot, is_write, data_slots);
          if (slots == 0) begin
            tb_error($sformatf("flits %0d->%0d: message with op %0d", dir, Receiver, slot[3:0]));
            break;
          end
          // Padding ends the payload of its flit
          if (slot[3:0] == MsgPad) break;
          tx_messages[dir]++;
          if (slot[3:0] inside {MsgRead, MsgWrite, MsgAtomic}) begin
            req_hdr_t request = req_hdr_t'(slot);
            class_messages[dir][request.cls]++;
            class_last_cycle[dir][request.cls] = cycle;
            class_cost[dir][request.cls] += request_cost(request);
            region_class_messages[dir][request.addr[20:18]][request.cls]++;
            region_class_last[dir][request.addr[20:18]][request.cls] = tx_messages[dir];
            used_credits[dir].req_hdr++;
            if (slot[3:0] == MsgWrite) used_credits[dir].req_data += credit_t'(request.lines_m1) + 1'b1;
            if (slot[3:0] == MsgAtomic) used_credits[dir].req_data++;
            check_credits(dir);
          end
          if (slot[3:0] inside {MsgReadRsp, MsgWriteRsp, MsgAtomicRsp}) begin
            rsp_hdr_t response = rsp_hdr_t'(slot);
            if (response.cmark) class_marks[dir][response.cls]++;
            if (response.poison) rsp_poisoned[dir]++;
            used_credits[dir].rsp_hdr++;
            check_credits(dir);
          end
          msg_remaining = slots - 1;
          msg_is_write = is_write;
          msg_data_slots = data_slots;
        end else begin
          if (msg_is_write && msg_remaining <= msg_data_slots) tx_write_data_slots[dir]++;
          msg_remaining--;
        end
      end
    endfunction

    function automatic void transmitted(flit_t flit);
      flit_hdr_t header = header_of(flit);
      longint unsigned replayed_before = tx_replayed_flits[dir];
      tx_flits[dir]++;
      // A flush inside a flit ends that flit with padding and a wrong CRC, so
      // that the peer drops it. Its header belongs to the old session.
      if (!crc_good(flit) && flit_in_failure) begin
        tx_padded[dir]++;
        cover_hit("flit_padded_at_link_down");
        return;
      end
      if (header.nak) tx_naks[dir]++;
      if (!crc_good(flit)) begin
        string unknown = "";
        for (int slot = 0; slot < SlotsPerFlit; slot++)
          if ($isunknown(flit[SlotWidth*slot+:SlotWidth])) unknown = {unknown, $sformatf(" %0d", slot)};
        tb_error($sformatf("flits %0d->%0d: sent with CRC %h, expected %h (kind %0d seq %0d%s)", dir,
                           Receiver, flit[8*CrcByteOffset+:32], flit_crc(flit), header.kind,
                           header.seq, unknown == "" ? "" : {", unknown slots", unknown}));
      end
      if (flit[8*(CrcSlot*SlotBytes)+:8*(CrcByteOffset-CrcSlot*SlotBytes)] != '0)
        tb_error($sformatf("flits %0d->%0d: CRC slot bytes 240 to 251 not zero", dir, Receiver));
      case (header.kind)
        FlitInit: begin
          tx_init_flits[dir]++;
          if (header.init.seen) tx_seen_inits[dir]++;
          if (!header.init.seen) restart();
          sent_init_credits[dir] = header.init.credits;
        end
        FlitCtrl: tx_ctrl_flits[dir]++;
        FlitData: begin
          seq_t distance = next_new - header.seq;
          if (!synced) begin
            // Joined mid-stream: take the first data flit as the reference
            synced = 1;
            next_new = header.seq;
            distance = 0;
          end
          if (distance == 0) begin
            tx_new_flits[dir]++;
            sent[header.seq] = payload_of(flit);
            sent_valid[header.seq] = 1;
            decode_payload(payload_of(flit));
            next_new = header.seq + 1'b1;
          end else if (int'(distance) <= ReplayFlits && sent_valid[header.seq]) begin
            tx_replayed_flits[dir]++;
            // A replay counts where the stream jumps, as REPLAYS counts it
            if (!last_replayed || header.seq != seq_t'(last_seq + 1'b1)) tx_rewinds[dir]++;
            if (lane_flit_hit[dir]) cover_hit("replayed_flit_lost");
            if (sent[header.seq] != payload_of(flit))
              tb_error($sformatf("flits %0d->%0d: replay of sequence %0d differs from the original",
                                 dir, Receiver, header.seq));
          end else begin
            tb_error($sformatf("flits %0d->%0d: sequence %0d sent, next new one is %0d", dir,
                               Receiver, header.seq, next_new));
            next_new = header.seq + 1'b1;
          end
        end
        default: tb_error($sformatf("flits %0d->%0d: header kind 0", dir, Receiver));
      endcase
      sent_credits[dir] = header.credits;
      if (header.kind == FlitData) begin
        last_replayed = tx_replayed_flits[dir] != replayed_before;
        last_seq = header.seq;
      end
    endfunction

    function automatic void received(flit_t flit);
      flit_hdr_t header = header_of(flit);
      if (!crc_good(flit) || header.kind == FlitNone) begin
        rx_bad_crc[dir]++;
        return;
      end
      // A NAK counts in any kind of flit, inits included, but only once the
      // receiver is active. The init that activates it does not count.
      if (header.nak && rx_active) begin
        rx_naks[dir]++;
        if (header.kind == FlitInit) begin
          rx_init_naks[dir]++;
          cover_hit("nak_in_init_flit");
          tb_info($sformatf("flits %0d->%0d: NAK in an init flit (ack %0d)", dir, Receiver,
                            header.ack));
        end
      end
      if (header.kind == FlitInit) rx_active = header.init.seen;
      if (header.kind == FlitData && header.seq == rx_expected) begin
        rx_accepted[dir]++;
        rx_expected++;
      end
    endfunction

    initial begin
      tx_beat = 0;
      rx_beat = 0;
      rx_in_flit = 0;
      rx_orphan = 0;
      rx_active = 0;
      last_replayed = 0;
      flit_in_failure = 0;
      rx_expected = '0;
      ack_check_from = 0;
      synced = 0;
      msg_remaining = 0;
    end

    always @(posedge clk_i) begin
      // Beats are counted at the handshake, so every sof must follow exactly
      // four beats after the last one, also across a flush. The sender's own
      // reset and a PCS link down end the flit in progress, and the next beat
      // must start a flit.
      if (!rst_ni[dir]) begin
        tx_beat = 0;
        flit_in_failure = 0;
        synced = 0;
        credits_tracked[dir] = 0;
        paired[dir] = 0;
      end else if (!link_up_i) begin
        tx_beat = 0;
        flit_in_failure = 0;
      end else if (tx_valid_i[dir] && tx_ready_i[dir]) begin
        if (tx_sof_i[dir] != (tx_beat == 0)) begin
          tx_misaligned[dir]++;
          tb_error($sformatf("flits %0d->%0d: sof %0d on beat %0d of a flit%s", dir, Receiver,
                             tx_sof_i[dir], tx_beat,
                             failure_window[dir] ? ", cut at a link down" : ""));
          tx_beat = tx_sof_i[dir] ? 0 : -1;
        end
        if (failure_window[dir]) flit_in_failure = 1;
        if (tx_beat >= 0) begin
          tx_flit[AxiDataWidth*tx_beat+:AxiDataWidth] = tx_data_i[dir];
          tx_beat++;
        end else begin
          tx_beat = 0;
        end
        if (tx_beat == BeatsPerFlit) begin
          tx_beat = 0;
          transmitted(tx_flit);
          flit_in_failure = 0;
        end
      end

      // Handshake on the transmit side
      if (rst_ni[dir] && link_up_i && tx_valid_q && !tx_ready_q &&
          (!tx_valid_i[dir] || tx_data_i[dir] !== tx_data_q || tx_sof_i[dir] !== tx_sof_q)) begin
        tx_not_held[dir] = tx_not_held[dir] + 1;
        if (tx_not_held[dir] == 1)
          tb_error($sformatf("flits %0d->%0d: beat not held while the PCS was not ready (valid %b, sof %b to %b, data %s)",
                           dir, Receiver, tx_valid_i[dir], tx_sof_q, tx_sof_i[dir],
                           tx_data_i[dir] === tx_data_q ? "held" : "changed"));
      end
      tx_valid_q = tx_valid_i[dir];
      tx_ready_q = tx_ready_i[dir];
      tx_data_q = tx_data_i[dir];
      tx_sof_q = tx_sof_i[dir];

      // Beats lost on the lanes show at the receiver as a sof inside a flit
      // or as beats outside any flit, and each such break is one bad flit.
      if (!rst_ni[Receiver] || !link_up_i) rx_active = 0;
      if (!rst_ni[Receiver]) begin
        rx_in_flit = 0;
        rx_orphan = 0;
      end else if (rx_valid_i[Receiver]) begin
        if (rx_sof_i[Receiver]) begin
          if (rx_in_flit) rx_breaks[dir]++;
          rx_beat = 0;
          rx_in_flit = 1;
          rx_orphan = 0;
        end else if (!rx_in_flit && !rx_orphan) begin
          rx_breaks[dir]++;
          rx_orphan = 1;
        end
        if (rx_in_flit) begin
          rx_flit[AxiDataWidth*rx_beat+:AxiDataWidth] = rx_data_i[Receiver];
          rx_beat++;
          if (rx_beat == BeatsPerFlit) begin
            rx_in_flit = 0;
            received(rx_flit);
          end
        end
      end
    end
  end

  // The ack that an endpoint sends, the next sequence number it expects, may
  // trail but never lead the flits it could have accepted.
  for (genvar dir = 0; dir < NumInst; dir++) begin : g_ack
    localparam int Peer = 1 - dir;
    always @(posedge clk_i) begin
      if (rst_ni[dir] && tx_valid_i[dir] && tx_ready_i[dir] && tx_sof_i[dir]) begin
        automatic flit_hdr_t header = flit_hdr_t'(tx_data_i[dir][SlotWidth-1:0]);
        automatic seq_t lag = g_dir[Peer].rx_expected - header.ack;
        automatic bit active_kind = header.kind inside {FlitData, FlitCtrl};
        if (active_kind && !paired[dir]) begin
          paired[dir] = 1;
          paired_session[dir] = tx_restarts[Peer];
        end
        if (rst_ni[Peer] && active_kind && g_dir[Peer].synced && in_session(dir) &&
            cycle >= g_dir[Peer].ack_check_from && int'(lag) >= SeqSpace / 2)
          tb_error($sformatf("endpoint %0d expects flit %0d, but only flits up to %0d arrived intact",
                             dir, header.ack, seq_t'(g_dir[Peer].rx_expected - 1'b1)));
      end
    end
  end

endmodule
