// Completion stage of the target engine. R and B come in through spill registers and are
// matched to their slots, and a round-robin arbiter hands one response header per cycle to
// response assembly, taken from R, B, a node error at the queue head or a finished atomic. An
// atomic that returns data parks its 16-byte chunk in a RAM and is answered once both its R
// and its B are in, with the worse of the two response codes.

`include "tl_assert.svh"

module tl_target_complete
  import tl_pkg::*;
  import tl_target_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic link_flush_i,

    // R and B of the AXI5 master
    input  logic                     m_bvalid_i,
    output logic                     m_bready_o,
    input  logic  [  MstIdWidth-1:0] m_bid_i,
    input  logic  [AxiRespWidth-1:0] m_bresp_i,
    input  logic                     m_rvalid_i,
    output logic                     m_rready_o,
    input  logic  [  MstIdWidth-1:0] m_rid_i,
    input  line_t                    m_rdata_i,
    input  logic  [AxiRespWidth-1:0] m_rresp_i,
    input  logic                     m_rlast_i,

    // Node error at the queue head
    input  logic head_valid_i,
    input  logic mark_i,
    output logic node_grant_o,

    // Slot table
    output logic                         r_valid_o,
    output mst_slot_t                    r_slot_o,
    output logic      [AxiRespWidth-1:0] r_resp_o,
    output logic                         r_done_o,
    output logic                         r_free_o,
    output logic                         b_valid_o,
    output tgt_b_t                       b_o,
    output logic                         b_accept_o,
    output logic                         b_done_o,
    output logic                         b_free_o,
    input  logic      [    MstSlots-1:0] atomic_ready_i,
    output logic                         atomic_read_o,
    output mst_slot_t                    atomic_pick_o,
    output mst_slot_t                    atomic_slot_o,
    output logic                         atomic_free_o,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only some fields of the head and of each slot record are read here
    input tgt_entry_t head_i,
    input tgt_slot_t  r_entry_i,
    input tgt_slot_t  b_entry_i,
    input tgt_slot_t  atomic_entry_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Atomic data RAM
    output atomic_chunk_t atomic_chunk_o,
    input  atomic_chunk_t atomic_data_i,

    // Response assembly
    output logic     push_valid_o,
    input  logic     push_ready_i,
    output tgt_rsp_t push_o,
    output logic     line_valid_o,
    input  logic     line_ready_i,
    output line_t    line_o,

    output logic memory_error_o
);

  // Response arbitration requesters
  localparam int unsigned NumSrc = 4;
  localparam int unsigned SrcWidth = $clog2(NumSrc);
  localparam logic [SrcWidth-1:0] SrcR = 0;
  localparam logic [SrcWidth-1:0] SrcB = 1;
  localparam logic [SrcWidth-1:0] SrcNode = 2;
  localparam logic [SrcWidth-1:0] SrcAtomic = 3;

  // ---------------------------------------------------------------------
  // R and B inputs
  // ---------------------------------------------------------------------

  logic   r_valid;
  logic   r_accept;
  tgt_r_t r_in;
  tgt_r_t r_beat;
  logic   b_valid;
  logic   b_accept;
  tgt_b_t b_in;
  tgt_b_t b_resp;

  assign r_in.id   = m_rid_i;
  assign r_in.data = m_rdata_i;
  assign r_in.resp = m_rresp_i;
  assign r_in.last = m_rlast_i;
  assign b_in.id   = m_bid_i;
  assign b_in.resp = m_bresp_i;

  // B and R stay not ready until the first cycle after reset, so nothing is taken in reset
  logic out_of_reset_q;
  logic r_spill_ready;
  logic b_spill_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign m_rready_o = r_spill_ready && out_of_reset_q;
  assign m_bready_o = b_spill_ready && out_of_reset_q;

  tl_spill #(
      .T(tgt_r_t)
  ) u_r_spill (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_rvalid_i && out_of_reset_q),
      .in_ready_o (r_spill_ready),
      .in_data_i  (r_in),
      .out_valid_o(r_valid),
      .out_ready_i(r_accept),
      .out_data_o (r_beat)
  );

  tl_spill #(
      .T(tgt_b_t)
  ) u_b_spill (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_bvalid_i && out_of_reset_q),
      .in_ready_o (b_spill_ready),
      .in_data_i  (b_in),
      .out_valid_o(b_valid),
      .out_ready_i(b_accept),
      .out_data_o (b_resp)
  );

  // ---------------------------------------------------------------------
  // Completions
  // ---------------------------------------------------------------------

  logic      [AxiRespWidth-1:0] r_error_q;
  logic      [AxiRespWidth-1:0] r_resp;
  mst_slot_t                    r_slot;
  logic                         r_drop;
  logic                         r_atomic;
  logic                         r_mid_burst_q;
  logic                         r_needs_hdr;
  logic                         r_last_accept;
  logic                         r_frees;
  logic                         b_is_write;
  logic                         b_drop;
  logic                         b_store;
  logic                         b_load;
  logic                         b_needs_hdr;
  logic                         b_frees;
  logic                         line_ready;
  logic                         push_ready;
  logic      [      NumSrc-1:0] src_request;
  logic      [      NumSrc-1:0] src_grant;
  logic                         src_valid;
  logic      [    SrcWidth-1:0] src_index;
  tgt_rsp_t                     push_rsp;
  logic                         push_valid;
  logic                         atomic_any_ready;
  mst_slot_t                    atomic_pick;
  logic                         atomic_read;
  logic                         atomic_pending_q;
  mst_slot_t                    atomic_slot_q;
  logic                         atomic_drop;
  logic                         atomic_wants_push;
  logic                         atomic_push;
  logic                         atomic_frees;
  line_t                        atomic_line;

  assign line_ready = line_ready_i;
  assign push_ready = push_ready_i;

  // The first error code of a burst is kept
  assign r_slot = mst_slot_t'(r_beat.id);
  assign r_drop = r_entry_i.drop;
  assign r_atomic = (r_entry_i.kind == KindAtomic);
  assign r_resp = (r_error_q[1]) ? r_error_q : r_beat.resp;
  assign r_needs_hdr = r_valid && r_beat.last && !r_drop && !r_atomic && line_ready;

  assign b_is_write = b_resp.id[MstSlotWidth];
  assign b_drop = b_entry_i.drop;
  assign b_store = (b_entry_i.kind == KindAtomic) && !b_entry_i.load;
  assign b_load = !b_is_write && !b_store;
  assign b_needs_hdr = b_valid && !b_drop && (b_is_write || b_store);

  assign src_request[SrcR] = r_needs_hdr;
  assign src_request[SrcB] = b_needs_hdr;
  assign src_request[SrcNode] = head_valid_i && head_i.node_error && !link_flush_i;
  assign src_request[SrcAtomic] = atomic_wants_push;

  tl_rr_arb #(
      .N(NumSrc)
  ) u_rsp_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (src_request),
      .advance_i  (push_ready),
      .gnt_o      (src_grant),
      .gnt_valid_o(src_valid),
      .gnt_idx_o  (src_index)
  );

  assign node_grant_o = src_grant[SrcNode] && push_ready;
  assign push_valid = src_valid && push_ready;

  // No R burst starts while an atomic response waits for the line FIFO, so that the atomic
  // goes in at the next burst boundary
  assign r_accept = r_valid && (r_drop || r_atomic || (line_ready && !atomic_push &&
      (r_beat.last ? (src_grant[SrcR] && push_ready) : !atomic_wants_push)));
  assign b_accept = b_valid && (!b_needs_hdr || (src_grant[SrcB] && push_ready));
  assign r_last_accept = r_accept && r_beat.last;

  // Atomics that return data are freed by the atomic response stage instead
  assign r_frees = r_last_accept && (r_entry_i.kind == KindRead);
  assign b_frees = b_accept && (b_is_write || b_store);

  always_comb begin
    push_rsp = '0;
    unique case (src_index)
      SrcR: begin
        push_rsp.op       = MsgReadRsp;
        push_rsp.tag      = r_entry_i.tag;
        push_rsp.cls      = r_entry_i.cls;
        push_rsp.resp     = r_resp[1] ? axi_resp_e'(r_resp) : RespOkay;
        push_rsp.poison   = r_resp[1];
        push_rsp.cmark    = r_entry_i.cmark;
        push_rsp.lines_m1 = r_entry_i.lines_m1;
        push_rsp.fill     = FillBuffer;
      end
      SrcB: begin
        push_rsp.op       = b_is_write ? MsgWriteRsp : MsgAtomicRsp;
        push_rsp.tag      = b_entry_i.tag;
        push_rsp.cls      = b_entry_i.cls;
        push_rsp.resp     = b_resp.resp[1] ? axi_resp_e'(b_resp.resp) : RespOkay;
        push_rsp.poison   = b_resp.resp[1];
        push_rsp.cmark    = b_entry_i.cmark;
        push_rsp.lines_m1 = '0;
        push_rsp.fill     = b_is_write ? FillNone : FillZero;
      end
      SrcAtomic: begin
        push_rsp.op       = MsgAtomicRsp;
        push_rsp.tag      = atomic_entry_i.tag;
        push_rsp.cls      = atomic_entry_i.cls;
        push_rsp.resp     = axi_resp_e'(atomic_entry_i.code);
        push_rsp.poison   = atomic_entry_i.code[1];
        push_rsp.cmark    = atomic_entry_i.cmark;
        push_rsp.lines_m1 = '0;
        push_rsp.fill     = FillBuffer;
      end
      default: begin
        unique case (head_i.kind)
          KindRead:  push_rsp.op = MsgReadRsp;
          KindWrite: push_rsp.op = MsgWriteRsp;
          default:   push_rsp.op = MsgAtomicRsp;
        endcase
        push_rsp.tag      = head_i.tag;
        push_rsp.cls      = head_i.cls;
        push_rsp.resp     = RespDecerr;
        push_rsp.poison   = 1'b1;
        push_rsp.cmark    = mark_i;
        push_rsp.lines_m1 = head_i.lines_m1;
        push_rsp.fill     = (head_i.kind == KindWrite) ? FillNone : FillZero;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_error_q     <= '0;
      r_mid_burst_q <= 1'b0;
    end else if (r_accept) begin
      r_error_q     <= r_beat.last ? '0 : r_resp;
      r_mid_burst_q <= !r_beat.last;
    end
  end

  // ---------------------------------------------------------------------
  // Atomic responses
  // ---------------------------------------------------------------------

  always_comb begin
    atomic_any_ready = 1'b0;
    atomic_pick = '0;
    for (int s = MstSlots - 1; s >= 0; s--) begin
      if (atomic_ready_i[s]) begin
        atomic_any_ready = 1'b1;
        atomic_pick = mst_slot_t'(s);
      end
    end
  end

  assign atomic_read = atomic_any_ready && !atomic_pending_q;

  // The atomic line must not fall between the lines of one read burst in the line FIFO
  assign atomic_drop = atomic_pending_q && atomic_entry_i.drop;
  assign atomic_wants_push = atomic_pending_q && !atomic_drop && !r_mid_burst_q && line_ready;
  assign atomic_push = src_grant[SrcAtomic] && push_ready;
  assign atomic_frees = atomic_push || atomic_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      atomic_pending_q <= 1'b0;
      atomic_slot_q    <= '0;
    end else if (atomic_read) begin
      atomic_pending_q <= 1'b1;
      atomic_slot_q    <= atomic_pick;
    end else if (atomic_frees) begin
      atomic_pending_q <= 1'b0;
    end
  end

  assign atomic_chunk_o = r_beat.data[r_entry_i.chunk*AtomicChunkWidth+:AtomicChunkWidth];

  // The chunk goes to every chunk position, so the requester finds its bytes on its own lanes
  assign atomic_line = {(AxiDataWidth / AtomicChunkWidth) {atomic_data_i}};

  // ---------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------

  assign r_valid_o = r_valid;
  assign r_slot_o = r_slot;
  assign r_resp_o = r_beat.resp;
  assign r_done_o = r_accept && r_atomic;
  assign r_free_o = r_frees;
  assign b_valid_o = b_valid;
  assign b_o = b_resp;
  assign b_accept_o = b_accept;
  assign b_done_o = b_accept && b_load;
  assign b_free_o = b_frees;
  assign atomic_read_o = atomic_read;
  assign atomic_pick_o = atomic_pick;
  assign atomic_slot_o = atomic_slot_q;
  assign atomic_free_o = atomic_frees;

  assign push_valid_o = push_valid;
  assign push_o = push_rsp;
  assign line_valid_o = (r_accept && !r_drop && !r_atomic) || atomic_push;
  assign line_o = atomic_push ? atomic_line : r_beat.data;

  assign memory_error_o = (r_last_accept && !r_atomic && r_resp[1]) ||
      (b_accept && !b_load && b_resp.resp[1]) || (atomic_frees && atomic_entry_i.code[1]);

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------

  // Read_Interleaving_Disabled: once a burst starts, only its own beats follow
  logic    r_in_burst_q;
  mst_id_t r_burst_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_in_burst_q <= 1'b0;
      r_burst_id_q <= '0;
    end else if (m_rvalid_i && m_rready_o) begin
      r_in_burst_q <= !m_rlast_i;
      r_burst_id_q <= m_rid_i;
    end
  end

  `TL_ASSERT(ReadNotInterleaved_A, m_rvalid_i && r_in_burst_q |-> m_rid_i == r_burst_id_q)
  `TL_ASSERT(ReadIdIsSlot_A, r_valid |-> !r_beat.id[MstSlotWidth])
  `TL_ASSERT(PushOnlyGranted_A, push_valid |-> |src_request)
  `TL_ASSERT(AtomicLineBetweenBursts_A,
             atomic_push |-> !r_mid_burst_q && !(r_accept && !r_drop && !r_atomic))
  `TL_ASSERT(AtomicRBeatSingle_A, r_valid && r_atomic |-> r_beat.last)
  `TL_ASSERT(AtomicPickedOnce_A, atomic_pending_q |-> !atomic_ready_i[atomic_slot_q])

`ifndef SYNTHESIS
  // An atomic response that may go is granted within one round of the arbiter
  logic [SrcWidth:0] atomic_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      atomic_wait_q <= '0;
    end else if (!atomic_pending_q || atomic_push) begin
      atomic_wait_q <= '0;
    end else if (atomic_wants_push && push_ready) begin
      atomic_wait_q <= atomic_wait_q + 1'b1;
    end
  end

  `TL_ASSERT(AtomicNotStarved_A, 32'(atomic_wait_q) < NumSrc)
`endif

endmodule
