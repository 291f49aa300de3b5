// Message assembly of the flit packer. At each message boundary we pick the request or the
// response VC round robin, among those whose head message is covered by peer credits and whose
// VC holds a slot-rate token, and then stream the message's lines. Every cycle can push one line
// and the next message's header with its strobes into the slot stream, so back-to-back
// messages leave no gap.

`include "tl_assert.svh"

module tl_flit_pack_msg
  import tl_pkg::*;
  import tl_flit_pack_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic link_active_i,
    input logic link_flush_i,

    // Request messages with their lines and strobes
    input  logic        msg_valid_i,
    output logic        msg_pop_o,
    input  asm_entry_t  msg_i,
    input  logic        line_valid_i,
    output logic        line_pop_o,
    input  line_t       line_i,
    input  logic        strobe_valid_i,
    input  block_strb_t strobe_i,

    // Response VC
    input  logic     rsp_msg_valid_i,
    output logic     rsp_msg_ready_o,
    input  rsp_hdr_t rsp_msg_i,
    input  logic     rsp_data_valid_i,
    output logic     rsp_data_ready_o,
    input  line_t    rsp_data_i,
    input  logic     rsp_credit_ok_i,

    // What is still on its way to the slot stream
    input  logic req_accept_i,
    input  logic fetch_waiting_i,
    output logic message_active_o,
    output logic message_waiting_o,

    // Slot stream
    input  logic  [SlotCountWidth-1:0] slot_count_i,
    input  logic  [BeatIndexWidth-1:0] beat_index_i,
    input  logic                       beat_push_i,
    output logic  [PushCountWidth-1:0] push_count_o,
    output slot_t                      push_slots_o[PushSlotsMax]
);

  typedef enum logic {
    VcReq = 1'b0,
    VcRsp = 1'b1
  } vc_e;

  localparam int unsigned NumVcs = 2;

  // Each beat sent earns one token per VC, and a message spends one token per receiver output
  // cycle it needs there (one for a header without data, else one per line). A message may
  // start on any positive balance and leave the VC in debt. Its own beats then bring the
  // balance back above zero, so a VC can never wait for tokens on an empty stream.
  localparam int unsigned TokenMax = 4;
  localparam int unsigned CostMax = LinesPerBlock;
  localparam int unsigned TokenWidth = $clog2(TokenMax + 1) + 1;
  typedef logic signed [TokenWidth-1:0] token_t;

  function automatic token_t message_cost(line_count_t lines);
    return (lines == '0) ? token_t'(1) : token_t'(lines);
  endfunction

  logic        cur_active_q;
  vc_e         cur_vc_q;
  line_count_t cur_left_q;
  vc_e         prio_q;
  token_t      tokens_q          [NumVcs];
  logic        slot_room;
  logic        line_valid;
  line_t       line_data;
  logic        line_push;
  logic        boundary;
  token_t      req_cost;
  logic        req_token_blocked;
  logic        req_ready;
  line_count_t rsp_lines;
  token_t      rsp_cost;
  logic        rsp_ready;
  logic        pick_rsp;
  logic        hdr_push;
  logic        req_take;
  logic        rsp_take;

  always_comb begin
    unique case (rsp_msg_i.op)
      MsgReadRsp: rsp_lines = line_count_t'(rsp_msg_i.lines_m1) + 1'b1;
      MsgAtomicRsp: rsp_lines = line_count_t'(1);
      default: rsp_lines = '0;
    endcase
  end

  assign slot_room = (32'(slot_count_i) + PushSlotsMax) <= SlotBufDepth;
  assign line_valid = (cur_vc_q == VcReq) ? line_valid_i : rsp_data_valid_i;
  assign line_data = (cur_vc_q == VcReq) ? line_i : rsp_data_i;
  assign line_push = !link_flush_i && slot_room && cur_active_q && line_valid;
  assign boundary = !cur_active_q || (line_push && (cur_left_q == line_count_t'(1)));

  assign req_cost = message_cost(msg_i.lines);
  assign req_token_blocked = tokens_q[VcReq] <= 0;
  assign req_ready = msg_valid_i && (!msg_i.strobes || strobe_valid_i) && !req_token_blocked;
  assign rsp_cost = message_cost(rsp_lines);
  assign rsp_ready = rsp_msg_valid_i && link_active_i && rsp_credit_ok_i && (tokens_q[VcRsp] > 0);

  assign pick_rsp = rsp_ready && (!req_ready || (prio_q == VcRsp));
  assign hdr_push = !link_flush_i && slot_room && boundary && (req_ready || rsp_ready);
  assign req_take = hdr_push && !pick_rsp;
  assign rsp_take = hdr_push && pick_rsp;

  assign msg_pop_o = req_take;
  assign line_pop_o = line_push && (cur_vc_q == VcReq);
  assign rsp_msg_ready_o = rsp_take;
  assign rsp_data_ready_o = line_push && (cur_vc_q == VcRsp);

  // Something that will reach the slot stream without a beat being sent first. A request
  // waiting for tokens is not, because only sent beats bring tokens.
  assign message_active_o = cur_active_q;
  assign message_waiting_o = hdr_push || req_accept_i || (msg_valid_i && !req_token_blocked) ||
      (!msg_valid_i && fetch_waiting_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_active_q <= 1'b0;
      cur_vc_q     <= VcReq;
      cur_left_q   <= '0;
      prio_q       <= VcReq;
    end else if (link_flush_i) begin
      cur_active_q <= 1'b0;
      cur_left_q   <= '0;
    end else if (hdr_push) begin
      cur_vc_q <= pick_rsp ? VcRsp : VcReq;
      prio_q   <= pick_rsp ? VcReq : VcRsp;
      if (pick_rsp) begin
        cur_active_q <= (rsp_lines != '0);
        cur_left_q   <= rsp_lines;
      end else begin
        cur_active_q <= (msg_i.lines != '0);
        cur_left_q   <= msg_i.lines;
      end
    end else if (line_push) begin
      cur_active_q <= (cur_left_q != line_count_t'(1));
      cur_left_q   <= cur_left_q - 1'b1;
    end
  end

  // Slot tokens
  for (genvar v = 0; v < NumVcs; v++) begin : g_tokens
    token_t spend;
    token_t next;

    assign spend = (req_take && (v == VcReq)) ? req_cost :
                   (rsp_take && (v == VcRsp)) ? rsp_cost : '0;
    assign next = tokens_q[v] - spend + token_t'(beat_push_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tokens_q[v] <= token_t'(TokenMax);
      end else if (link_flush_i) begin
        tokens_q[v] <= token_t'(TokenMax);
      end else begin
        tokens_q[v] <= (next > token_t'(TokenMax)) ? token_t'(TokenMax) : next;
      end
    end
  end

  // Slots of this cycle: a line first, then the next message's header and strobes
  slot_t header_slot;
  logic  push_strobes;

  assign header_slot  = pick_rsp ? slot_t'(rsp_msg_i) : slot_t'(msg_i.hdr);
  assign push_strobes = req_take && msg_i.strobes;

  always_comb begin
    for (int unsigned i = 0; i < PushSlotsMax; i++) begin
      push_slots_o[i] = '0;
    end
    if (line_push) begin
      for (int unsigned i = 0; i < SlotsPerLine; i++) begin
        push_slots_o[i] = line_data[i*SlotWidth+:SlotWidth];
      end
      push_slots_o[SlotsPerLine]   = header_slot;
      push_slots_o[SlotsPerLine+1] = strobe_i[0+:SlotWidth];
      push_slots_o[SlotsPerLine+2] = strobe_i[SlotWidth+:SlotWidth];
    end else begin
      push_slots_o[0] = header_slot;
      push_slots_o[1] = strobe_i[0+:SlotWidth];
      push_slots_o[2] = strobe_i[SlotWidth+:SlotWidth];
    end
    push_count_o = (line_push ? PushCountWidth'(SlotsPerLine) : '0)
        + (hdr_push ? PushCountWidth'(1) : '0)
        + (push_strobes ? PushCountWidth'(StrobeSlots) : '0);
  end

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------

  `TL_ASSERT(RspOpLegal_A, rsp_take |-> rsp_msg_i.op inside {MsgReadRsp, MsgWriteRsp, MsgAtomicRsp})
  `TL_ASSERT(
      TokensBound_A,
      tokens_q[VcReq] <= token_t'(TokenMax) && tokens_q[VcRsp] <= token_t'(TokenMax) && tokens_q[VcReq] > -token_t'(CostMax) && tokens_q[VcRsp] > -token_t'(CostMax))
  `TL_ASSERT(
      NoTokenWaitWhenIdle_A,
      !cur_active_q && slot_count_i == '0 && beat_index_i == '0 |-> tokens_q[VcReq] > 0 && tokens_q[VcRsp] > 0)
  `TL_ASSERT(LineOnlyInMessage_A, line_push |-> cur_left_q != '0)

endmodule
