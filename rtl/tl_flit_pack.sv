// Flit packer. Request messages (with write data read ahead from the request queue SRAM) and
// response messages are cut into 16-byte slots and streamed through slots 1 to 14 of four-beat
// flits. We count our own credit returns and the peer's credits here, and a message is taken
// only once the peer's credits cover it.

`include "tl_assert.svh"

module tl_flit_pack
  import tl_pkg::*;
  import tl_flit_pack_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic link_active_i,
    input logic link_flush_i,

    // Request VC
    input  logic        req_msg_valid_i,
    output logic        req_msg_ready_o,
    input  req_msg_t    req_msg_i,
    output logic        wdata_rd_en_o,
    output rq_block_t   wdata_rd_block_o,
    output line_index_t wdata_rd_line_o,
    input  line_t       wdata_rd_data_i,
    input  strb_t       wdata_rd_strb_i,
    output logic        block_free_valid_o,
    output rq_block_t   block_free_o,

    // Response VC
    input  logic     rsp_msg_valid_i,
    output logic     rsp_msg_ready_o,
    input  rsp_hdr_t rsp_msg_i,
    input  logic     rsp_data_valid_i,
    output logic     rsp_data_ready_o,
    input  line_t    rsp_data_i,

    // Peer credits from every good received header
    input logic      rx_hdr_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the kind and the credit fields matter here
    input flit_hdr_t rx_hdr_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Own credit returns
    input  logic        req_hdr_credit_i,
    input  logic        req_data_credit_i,
    input  logic        rsp_hdr_credit_i,
    input  credit_t     req_hdr_free_i,
    input  credit_t     req_data_free_i,
    input  credit_t     rsp_hdr_free_i,
    output credit_cnt_t credit_cnt_o,
    output credit_cnt_t init_credit_o,

    // Flit beats to the retry unit, slots 0 and 15 left zero
    output logic                       tx_beat_valid_o,
    input  logic                       tx_beat_ready_i,
    output line_t                      tx_beat_o,
    output logic  [BeatIndexWidth-1:0] tx_beat_index_o
);

  function automatic credit_cnt_t add_credits(credit_cnt_t a, credit_cnt_t b);
    credit_cnt_t sum;
    sum.req_hdr  = a.req_hdr + b.req_hdr;
    sum.req_data = a.req_data + b.req_data;
    sum.rsp_hdr  = a.rsp_hdr + b.rsp_hdr;
    return sum;
  endfunction

  function automatic credit_cnt_t sub_credits(credit_cnt_t a, credit_cnt_t b);
    credit_cnt_t diff;
    diff.req_hdr  = a.req_hdr - b.req_hdr;
    diff.req_data = a.req_data - b.req_data;
    diff.rsp_hdr  = a.rsp_hdr - b.rsp_hdr;
    return diff;
  endfunction

  // ---------------------------------------------------------------------
  // Own credit returns
  // ---------------------------------------------------------------------

  credit_cnt_t own_count_q;
  credit_cnt_t own_init_q;
  credit_cnt_t own_step;
  logic        sample_q;

  assign own_step.req_hdr  = credit_t'(req_hdr_credit_i);
  assign own_step.req_data = credit_t'(req_data_credit_i);
  assign own_step.rsp_hdr  = credit_t'(rsp_hdr_credit_i);

  // The free space is sampled once, in the cycle after reset or after the flush pulse, when the
  // units have dropped what they held. The return count restarts in that same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q    <= 1'b1;
      own_count_q <= '0;
      own_init_q  <= '0;
    end else begin
      sample_q <= link_flush_i;
      if (sample_q) begin
        own_init_q.req_hdr  <= req_hdr_free_i;
        own_init_q.req_data <= req_data_free_i;
        own_init_q.rsp_hdr  <= rsp_hdr_free_i;
        own_count_q         <= own_step;
      end else begin
        own_count_q <= add_credits(own_count_q, own_step);
      end
    end
  end

  assign credit_cnt_o  = own_count_q;
  assign init_credit_o = own_init_q;

  // ---------------------------------------------------------------------
  // Peer credits
  // ---------------------------------------------------------------------

  credit_cnt_t peer_init_q;
  credit_cnt_t peer_returned_q;
  credit_cnt_t peer_limit_q;
  credit_cnt_t used_q;
  credit_cnt_t used_step;
  credit_cnt_t available;

  logic        peer_header;

  assign available = sub_credits(peer_limit_q, used_q);

  // While the link is up, an init flit with the seen bit clear comes from a peer that was reset
  // and counts from a new sample. We skip it, because link down follows, and an active link
  // takes no new init credits at all.
  assign peer_header = rx_hdr_valid_i &&
      !(link_active_i && rx_hdr_i.kind == FlitInit && !rx_hdr_i.init.seen);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_init_q     <= '0;
      peer_returned_q <= '0;
      peer_limit_q    <= '0;
      used_q          <= '0;
    end else if (link_flush_i) begin
      peer_init_q     <= '0;
      peer_returned_q <= '0;
      peer_limit_q    <= '0;
      used_q          <= '0;
    end else begin
      if (peer_header) begin
        peer_returned_q <= rx_hdr_i.credits;
      end
      if (peer_header && !link_active_i && rx_hdr_i.kind == FlitInit) begin
        peer_init_q <= rx_hdr_i.init.credits;
      end
      peer_limit_q <= add_credits(peer_init_q, peer_returned_q);
      used_q       <= add_credits(used_q, used_step);
    end
  end

  // ---------------------------------------------------------------------
  // Request admission
  // ---------------------------------------------------------------------

  line_count_t req_lines;
  logic        req_credit_ok;
  logic        req_accept;
  req_entry_t  req_entry;
  logic        fetch_ready;

  always_comb begin
    unique case (req_msg_i.hdr.op)
      MsgWrite:  req_lines = line_count_t'(req_msg_i.hdr.lines_m1) + 1'b1;
      MsgAtomic: req_lines = line_count_t'(1);
      default:   req_lines = '0;
    endcase
  end

  assign req_credit_ok = (available.req_hdr != '0) && (available.req_data >= credit_t'(req_lines));

  assign req_msg_ready_o = link_active_i && !link_flush_i && fetch_ready && req_credit_ok;
  assign req_accept = req_msg_valid_i && req_msg_ready_o;

  assign req_entry.hdr = req_msg_i.hdr;
  assign req_entry.block = req_msg_i.block;
  assign req_entry.lines = req_lines;
  assign req_entry.strobes = req_msg_i.hdr.sparse && (req_lines != '0);

  always_comb begin
    used_step = '0;
    if (req_accept) begin
      used_step.req_hdr  = credit_t'(1);
      used_step.req_data = credit_t'(req_lines);
    end
    if (rsp_msg_ready_o) begin
      used_step.rsp_hdr = credit_t'(1);
    end
  end

  // ---------------------------------------------------------------------
  // Write data fetch
  // ---------------------------------------------------------------------

  logic        fetch_waiting;
  logic        msg_valid;
  logic        msg_pop;
  asm_entry_t  msg;
  logic        line_valid;
  logic        line_pop;
  line_t       line;
  logic        strobe_valid;
  block_strb_t strobe;

  tl_flit_pack_fetch u_fetch (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .link_flush_i      (link_flush_i),
      .in_valid_i        (req_accept),
      .in_ready_o        (fetch_ready),
      .in_i              (req_entry),
      .waiting_o         (fetch_waiting),
      .wdata_rd_en_o     (wdata_rd_en_o),
      .wdata_rd_block_o  (wdata_rd_block_o),
      .wdata_rd_line_o   (wdata_rd_line_o),
      .wdata_rd_data_i   (wdata_rd_data_i),
      .wdata_rd_strb_i   (wdata_rd_strb_i),
      .block_free_valid_o(block_free_valid_o),
      .block_free_o      (block_free_o),
      .msg_valid_o       (msg_valid),
      .msg_pop_i         (msg_pop),
      .msg_o             (msg),
      .line_valid_o      (line_valid),
      .line_pop_i        (line_pop),
      .line_o            (line),
      .strobe_valid_o    (strobe_valid),
      .strobe_o          (strobe)
  );

  // ---------------------------------------------------------------------
  // Message assembly
  // ---------------------------------------------------------------------

  logic                       message_active;
  logic                       message_waiting;
  logic  [SlotCountWidth-1:0] slot_count;
  logic  [BeatIndexWidth-1:0] beat_index;
  logic                       beat_push;
  logic  [PushCountWidth-1:0] push_count;
  slot_t                      push_slots      [PushSlotsMax];

  tl_flit_pack_msg u_msg (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .link_active_i    (link_active_i),
      .link_flush_i     (link_flush_i),
      .msg_valid_i      (msg_valid),
      .msg_pop_o        (msg_pop),
      .msg_i            (msg),
      .line_valid_i     (line_valid),
      .line_pop_o       (line_pop),
      .line_i           (line),
      .strobe_valid_i   (strobe_valid),
      .strobe_i         (strobe),
      .rsp_msg_valid_i  (rsp_msg_valid_i),
      .rsp_msg_ready_o  (rsp_msg_ready_o),
      .rsp_msg_i        (rsp_msg_i),
      .rsp_data_valid_i (rsp_data_valid_i),
      .rsp_data_ready_o (rsp_data_ready_o),
      .rsp_data_i       (rsp_data_i),
      .rsp_credit_ok_i  (available.rsp_hdr != '0),
      .req_accept_i     (req_accept),
      .fetch_waiting_i  (fetch_waiting),
      .message_active_o (message_active),
      .message_waiting_o(message_waiting),
      .slot_count_i     (slot_count),
      .beat_index_i     (beat_index),
      .beat_push_i      (beat_push),
      .push_count_o     (push_count),
      .push_slots_o     (push_slots)
  );

  // ---------------------------------------------------------------------
  // Slot stream and beats
  // ---------------------------------------------------------------------

  tl_flit_pack_beat u_beat (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .link_flush_i     (link_flush_i),
      .push_count_i     (push_count),
      .push_slots_i     (push_slots),
      .slot_count_o     (slot_count),
      .message_active_i (message_active),
      .message_waiting_i(message_waiting),
      .beat_push_o      (beat_push),
      .beat_index_o     (beat_index),
      .tx_beat_valid_o  (tx_beat_valid_o),
      .tx_beat_ready_i  (tx_beat_ready_i),
      .tx_beat_o        (tx_beat_o),
      .tx_beat_index_o  (tx_beat_index_o)
  );

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------

  // The tracker and the target withdraw their offers in the flush cycle itself
  `TL_ASSERT(
      ReqMsgHeld_A,
      req_msg_valid_i && !req_msg_ready_o && !link_flush_i |=> link_flush_i || (req_msg_valid_i && $stable
      (req_msg_i)))
  `TL_ASSERT(
      RspMsgHeld_A,
      rsp_msg_valid_i && !rsp_msg_ready_o && !link_flush_i |=> link_flush_i || (rsp_msg_valid_i && $stable
      (rsp_msg_i)))
  `TL_ASSERT(ReqOpLegal_A, req_accept |-> req_msg_i.hdr.op inside {MsgRead, MsgWrite, MsgAtomic})
  `TL_ASSERT(AtomicOneLine_A,
             req_accept && req_msg_i.hdr.op == MsgAtomic |-> req_msg_i.hdr.lines_m1 == '0)
  `TL_ASSERT(
      ReqSpanInBlock_A,
      req_accept && req_lines != '0 |-> 32'(req_msg_i.hdr.addr[BlockOffsetWidth-1:LineOffsetWidth]) + 32'(req_lines) <= LinesPerBlock)
  `TL_ASSERT(
      CreditsNeverNegative_A,
      link_active_i |-> available.req_hdr <= credit_t'(TgtHdrEntries) && available.req_data <= credit_t'(TgtDataLines) && available.rsp_hdr <= credit_t'(RspHdrEntries))
  `TL_ASSERT_KNOWN(TxValidKnown_A, tx_beat_valid_o)
  `TL_ASSERT_KNOWN(ReqReadyKnown_A, req_msg_ready_o)
  `TL_ASSERT_KNOWN(BlockFreeKnown_A, block_free_valid_o)

endmodule
