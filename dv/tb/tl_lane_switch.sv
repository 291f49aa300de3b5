// Switch stage on one direction of the lanes, ahead of the error injection
module tl_lane_switch
  import tl_pkg::*;
  import tl_tb_pkg::*;
  import tl_tb_peer_pkg::*;
#(
    parameter int Dir = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic link_up_i,

    input  node_t far_node_i,
    output node_t node_o,

    input  logic  tx_valid_i,
    input  logic  tx_ready_i,
    input  line_t tx_data_i,
    input  logic  tx_sof_i,
    output line_t tx_data_o
);

  localparam int unsigned FlitBits = 8 * FlitBytes;
  localparam int unsigned SeqSpace = 1 << SeqWidth;
  localparam int unsigned CrcBeat = CrcByteOffset / LineBytes;
  localparam int unsigned CrcBeatOffset = CrcByteOffset % LineBytes;

  typedef logic [FlitBits-1:0] flit_t;

  typedef enum logic [1:0] {
    FlitPass,
    FlitNew,
    FlitReplay
  } flit_mode_e;

  // Settings, sampled once a cycle
  logic [NumPeers-1:0] ce_peers_q = '0;
  logic route_far_q = 1'b0;
  int peer_shift_q = 0;

  // Flit in progress
  int unsigned beat_q = 0;
  flit_mode_e mode_q = FlitPass;
  seq_t seq_q = '0;
  int unsigned remaining_q = 0;
  logic padded_q = 1'b0;
  flit_t delta_q = '0;

  // Sender's stream. A replay gets the change recorded at the first send of
  // its sequence number, so it matches the original whatever the settings are now.
  logic synced_q = 1'b0;
  seq_t next_new_q = '0;
  int unsigned stream_remaining_q = 0;
  flit_t recorded[SeqSpace];
  logic recorded_changed[SeqSpace];
  node_t node_q = '0;

  // Responses of the flit in progress. The far tracker sees none of them before the CRC of the
  // last beat is checked, so they go to the peer model with that beat.
  rsp_hdr_t flit_responses[$];

  // This beat
  int unsigned beat;
  flit_mode_e mode;
  seq_t seq;
  int unsigned remaining;
  logic padded;
  line_t beat_delta;
  logic [SlotsPerBeat-1:0] beat_requests;
  logic [SlotsPerBeat-1:0] beat_responses;
  int unsigned beat_marks;
  flit_t flit_delta;
  line_t data_out;

  assign node_o = node_q;
  assign tx_data_o = data_out;

  function automatic int unsigned message_slots(slot_t slot);
    req_hdr_t request = req_hdr_t'(slot);
    rsp_hdr_t response = rsp_hdr_t'(slot);
    int unsigned strobes = request.sparse ? StrobeSlots : 0;
    case (msg_op_e'(slot[3:0]))
      MsgRead: return 1;
      MsgWrite: return 1 + strobes + (int'(request.lines_m1) + 1) * SlotsPerLine;
      MsgAtomic: return 1 + strobes + SlotsPerLine;
      MsgReadRsp: return 1 + (int'(response.lines_m1) + 1) * SlotsPerLine;
      MsgWriteRsp: return 1;
      MsgAtomicRsp: return 1 + SlotsPerLine;
      default: return 0;
    endcase
  endfunction

  logic [31:0] crc_table[256];

  initial begin
    for (int n = 0; n < 256; n++) begin
      automatic logic [31:0] value = 32'(n);
      for (int k = 0; k < 8; k++) value = value[0] ? (value >> 1) ^ 32'hEDB8_8320 : value >> 1;
      crc_table[n] = value;
    end
  end

  function automatic logic [31:0] crc_register(logic [31:0] start, flit_t flit);
    logic [31:0] state = start;
    for (int i = 0; i < CrcByteOffset; i++)
      state = (state >> 8) ^ crc_table[(state[7:0] ^ flit[8*i+:8])];
    return state;
  endfunction

  function automatic logic crc_good(flit_t flit);
    return flit[8*CrcByteOffset+:32] == ~crc_register(32'hFFFF_FFFF, flit);
  endfunction

  always_comb begin
    automatic flit_hdr_t header = flit_hdr_t'(tx_data_i[SlotWidth-1:0]);

    // Where this beat sits
    if (tx_sof_i || beat_q == 0) begin
      beat = 0;
      seq = header.seq;
      remaining = stream_remaining_q;
      padded = 1'b0;
      if (header.kind != FlitData) mode = FlitPass;
      else if (!synced_q || header.seq == next_new_q) mode = FlitNew;
      else mode = FlitReplay;
    end else begin
      beat = beat_q;
      seq = seq_q;
      remaining = remaining_q;
      padded = padded_q;
      mode = mode_q;
    end

    // Request headers of a new flit
    beat_delta = '0;
    beat_marks = 0;
    beat_requests = '0;
    beat_responses = '0;
    if (mode == FlitNew) begin
      for (int unsigned index = 0; index < SlotsPerBeat; index++) begin
        automatic int unsigned slot = beat * SlotsPerBeat + index;
        automatic slot_t original = tx_data_i[SlotWidth*index+:SlotWidth];
        if (slot == HeaderSlot || slot == CrcSlot || padded) continue;
        if (remaining != 0) begin
          remaining--;
          continue;
        end
        if (message_slots(original) == 0) begin
          padded = 1'b1;
          continue;
        end
        remaining = message_slots(original) - 1;
        beat_responses[index] = original[3:0] inside {MsgReadRsp, MsgWriteRsp, MsgAtomicRsp};
        if (original[3:0] inside {MsgRead, MsgWrite, MsgAtomic}) begin
          automatic req_hdr_t request = req_hdr_t'(original);
          beat_requests[index] = 1'b1;
          if (ce_peers_q[peer_of_node(request.dst_node, peer_shift_q)] && !request.ce) begin
            request.ce = 1'b1;
            beat_marks++;
          end
          if (route_far_q) request.dst_node = far_node_i;
          beat_delta[SlotWidth*index+:SlotWidth] = slot_t'(request) ^ original;
        end
      end
    end else if (mode == FlitReplay) begin
      beat_delta = recorded[seq][AxiDataWidth*beat+:AxiDataWidth];
    end

    // The CRC is affine in the data, so the register run over the change alone
    // from zero is what the change adds to the CRC, and a bad flit stays bad.
    flit_delta = beat == 0 ? '0 : delta_q;
    flit_delta[AxiDataWidth*beat+:AxiDataWidth] = beat_delta;
    if (beat == CrcBeat && flit_delta != '0)
      beat_delta[8*CrcBeatOffset+:32] = crc_register('0, flit_delta);
    data_out = tx_data_i ^ beat_delta;
  end

  always @(posedge clk_i) begin
    ce_peers_q <= switch_ce_peers[Dir];
    route_far_q <= switch_route_far;
    peer_shift_q <= switch_peer_shift;

    if (!rst_ni || !link_up_i) begin
      beat_q <= 0;
      delta_q <= '0;
      if (!rst_ni) synced_q <= 1'b0;
    end else if (tx_valid_i && tx_ready_i) begin
      automatic flit_hdr_t header = flit_hdr_t'(tx_data_i[SlotWidth-1:0]);
      beat_q <= (beat + 1) % BeatsPerFlit;
      mode_q <= mode;
      seq_q <= seq;
      remaining_q <= remaining;
      padded_q <= padded;
      delta_q <= flit_delta;

      // A new handshake restarts the stream at sequence 0
      if (beat == 0 && header.kind == FlitInit) begin
        node_q <= header.init.node;
        if (!header.init.seen) begin
          synced_q <= 1'b1;
          next_new_q <= '0;
          stream_remaining_q <= 0;
          for (int s = 0; s < SeqSpace; s++) recorded_changed[s] <= 1'b0;
        end
      end

      if (mode == FlitNew) begin
        recorded[seq][AxiDataWidth*beat+:AxiDataWidth] <= beat_delta;
        if (beat == 0) recorded_changed[seq] <= 1'b0;
        if (beat_delta != '0) recorded_changed[seq] <= 1'b1;
        switch_ce_count[Dir] += beat_marks;
        if (beat == 0) flit_responses.delete();
        for (int index = 0; index < SlotsPerBeat; index++) begin
          if (beat_requests[index]) observe_request(Dir, req_hdr_t'(tx_data_i[SlotWidth*index+:SlotWidth]));
          if (beat_responses[index])
            flit_responses.push_back(rsp_hdr_t'(tx_data_i[SlotWidth*index+:SlotWidth]));
        end
        if (beat == BeatsPerFlit - 1) begin
          foreach (flit_responses[i]) observe_response(1 - Dir, flit_responses[i]);
          flit_responses.delete();
          synced_q <= 1'b1;
          next_new_q <= seq + 1'b1;
          stream_remaining_q <= padded ? 0 : remaining;
        end
      end
    end
  end

  // With the settings at their defaults nothing may change, except replays of
  // flits that were rewritten before the settings went back
  always @(posedge clk_i) begin
    if (rst_ni && link_up_i && tx_valid_i && tx_ready_i && ce_peers_q == '0 && !route_far_q &&
        !(mode == FlitReplay && recorded_changed[seq]) && data_out !== tx_data_i)
      tb_error($sformatf("switch %0d->%0d: beat %0d changed with the switch idle", Dir, 1 - Dir,
                         beat));
  end

  // A rewritten flit keeps the CRC verdict it had
  flit_t flit_in;
  flit_t flit_out;

  always @(posedge clk_i) begin
    if (rst_ni && link_up_i && tx_valid_i && tx_ready_i) begin
      flit_in[AxiDataWidth*beat+:AxiDataWidth] = tx_data_i;
      flit_out[AxiDataWidth*beat+:AxiDataWidth] = data_out;
      if (beat == BeatsPerFlit - 1 && flit_out != flit_in) begin
        cover_hit("switch_flit_rewritten");
        if (crc_good(flit_in) != crc_good(flit_out))
          tb_error($sformatf("switch %0d->%0d: CRC verdict changed by the rewrite (seq %0d)", Dir,
                             1 - Dir, seq));
      end
    end
  end

endmodule
