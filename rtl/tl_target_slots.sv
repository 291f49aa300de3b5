// Slot table of the target engine. Every request on the AXI5 master holds one of 64 slots until
// its response is handed on, and the slot keeps what that response needs. B of a write carries
// only its write ID, so the writes of each write ID wait in a linked list in issue order, and
// each write ID counts its atomics in flight so that an atomic never shares its block.

`include "tl_assert.svh"

module tl_target_slots
  import tl_pkg::*;
  import tl_target_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic link_flush_i,

    // Allocation at issue
    output logic        slot_available_o,
    output mst_slot_t   alloc_slot_o,
    output slot_count_t outstanding_o,
    output logic        head_write_busy_o,
    output logic        head_atomic_busy_o,
    input  logic        issue_i,
    input  logic        issue_write_i,
    input  logic        issue_atomic_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The slot keeps only what the response needs
    input  tgt_entry_t  head_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        mark_i,

    // R beats
    input  logic                         r_valid_i,
    input  mst_slot_t                    r_slot_i,
    input  logic      [AxiRespWidth-1:0] r_resp_i,
    input  logic                         r_done_i,
    input  logic                         r_free_i,
    output tgt_slot_t                    r_entry_o,

    // B responses
    input  logic      b_valid_i,
    input  tgt_b_t    b_i,
    input  logic      b_accept_i,
    input  logic      b_done_i,
    input  logic      b_free_i,
    output tgt_slot_t b_entry_o,

    // Atomics that return data
    output logic      [MstSlots-1:0] atomic_ready_o,
    input  logic                     atomic_read_i,
    input  mst_slot_t                atomic_pick_i,
    input  mst_slot_t                atomic_slot_i,
    input  logic                     atomic_free_i,
    output tgt_slot_t                atomic_entry_o
);

  logic                [MstSlots-1:0]                   slot_free_q;
  logic                [MstSlots-1:0]                   slot_r_done_q;
  logic                [MstSlots-1:0]                   slot_b_done_q;
  logic                [MstSlots-1:0]                   slot_drop_q;
  req_kind_e           [MstSlots-1:0]                   slot_kind_q;
  logic                [MstSlots-1:0]                   slot_load_q;
  tag_t                [MstSlots-1:0]                   slot_tag_q;
  class_t              [MstSlots-1:0]                   slot_cls_q;
  line_index_t         [MstSlots-1:0]                   slot_lines_m1_q;
  logic                [MstSlots-1:0]                   slot_cmark_q;
  write_id_t           [MstSlots-1:0]                   slot_write_id_q;
  atomic_chunk_index_t [MstSlots-1:0]                   slot_chunk_q;
  logic                [MstSlots-1:0][AxiRespWidth-1:0] slot_code_q;
  slot_count_t                                          outstanding_q;
  tgt_slot_t           [MstSlots-1:0]                   entries;

  // Lowest free slot
  logic                                                 slot_available;
  mst_slot_t                                            alloc_slot;

  always_comb begin
    slot_available = 1'b0;
    alloc_slot = '0;
    for (int s = MstSlots - 1; s >= 0; s--) begin
      if (slot_free_q[s]) begin
        slot_available = 1'b1;
        alloc_slot = mst_slot_t'(s);
      end
    end
  end

  assign slot_available_o = slot_available;
  assign alloc_slot_o = alloc_slot;
  assign outstanding_o = outstanding_q;

  // The B of a write finds its slot at the head of its write-ID list
  logic                        b_is_write;
  write_id_t                   b_write_id;
  mst_slot_t                   b_slot;
  mst_slot_t [MstWriteIds-1:0] list_head_q;

  assign b_is_write = b_i.id[MstSlotWidth];
  assign b_write_id = write_id_t'(b_i.id);
  assign b_slot = b_is_write ? list_head_q[b_write_id] : mst_slot_t'(b_i.id);

  // Slot records
  for (genvar s = 0; s < MstSlots; s++) begin : g_entry
    assign entries[s].drop     = slot_drop_q[s];
    assign entries[s].kind     = slot_kind_q[s];
    assign entries[s].load     = slot_load_q[s];
    assign entries[s].tag      = slot_tag_q[s];
    assign entries[s].cls      = slot_cls_q[s];
    assign entries[s].lines_m1 = slot_lines_m1_q[s];
    assign entries[s].cmark    = slot_cmark_q[s];
    assign entries[s].write_id = slot_write_id_q[s];
    assign entries[s].chunk    = slot_chunk_q[s];
    assign entries[s].code     = slot_code_q[s];
  end

  assign r_entry_o = entries[r_slot_i];
  assign b_entry_o = entries[b_slot];
  assign atomic_entry_o = entries[atomic_slot_i];

  // R and B both in; a slot leaves this set when it is picked
  assign atomic_ready_o = slot_r_done_q & slot_b_done_q;

  // Slot flags and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_free_q   <= '1;
      slot_r_done_q <= '0;
      slot_b_done_q <= '0;
      slot_drop_q   <= '0;
      outstanding_q <= '0;
    end else begin
      // Responses of everything on the master are dropped after a link down
      if (link_flush_i) begin
        slot_drop_q <= ~slot_free_q;
      end
      if (issue_i) begin
        slot_free_q[alloc_slot]   <= 1'b0;
        slot_r_done_q[alloc_slot] <= 1'b0;
        slot_b_done_q[alloc_slot] <= 1'b0;
        slot_drop_q[alloc_slot]   <= 1'b0;
      end
      if (r_done_i) begin
        slot_r_done_q[r_slot_i] <= 1'b1;
      end
      if (b_done_i) begin
        slot_b_done_q[b_slot] <= 1'b1;
      end
      if (atomic_read_i) begin
        slot_r_done_q[atomic_pick_i] <= 1'b0;
        slot_b_done_q[atomic_pick_i] <= 1'b0;
      end
      if (r_free_i) begin
        slot_free_q[r_slot_i] <= 1'b1;
      end
      if (b_free_i) begin
        slot_free_q[b_slot] <= 1'b1;
      end
      if (atomic_free_i) begin
        slot_free_q[atomic_slot_i] <= 1'b1;
      end
      outstanding_q <= outstanding_q + slot_count_t'(issue_i) - slot_count_t'(r_free_i)
          - slot_count_t'(b_free_i) - slot_count_t'(atomic_free_i);
    end
  end

  // Request fields
  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      slot_kind_q[alloc_slot]     <= head_i.kind;
      slot_load_q[alloc_slot]     <= (head_i.atop[5:4] != AtopStore);
      slot_tag_q[alloc_slot]      <= head_i.tag;
      slot_cls_q[alloc_slot]      <= head_i.cls;
      slot_lines_m1_q[alloc_slot] <= head_i.lines_m1;
      slot_cmark_q[alloc_slot]    <= mark_i;
      slot_write_id_q[alloc_slot] <= head_i.write_id;
      slot_chunk_q[alloc_slot]    <= head_i.addr[LineOffsetWidth-1:AtomicChunkOffsetWidth];
    end
  end

  // Response code of an atomic that returns data, merged from R and B, which can arrive in the
  // same cycle
  logic [AxiRespWidth-1:0] r_code_merged;
  logic [AxiRespWidth-1:0] b_code_merged;

  assign r_code_merged = worse_resp(slot_code_q[r_slot_i], r_resp_i);
  assign b_code_merged = worse_resp(slot_code_q[b_slot], b_i.resp);

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      slot_code_q[alloc_slot] <= RespOkay;
    end
    if (r_done_i && b_done_i && r_slot_i == b_slot) begin
      slot_code_q[r_slot_i] <= worse_resp(r_code_merged, b_i.resp);
    end else begin
      if (r_done_i) begin
        slot_code_q[r_slot_i] <= r_code_merged;
      end
      if (b_done_i) begin
        slot_code_q[b_slot] <= b_code_merged;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Write-ID lists and atomic counts
  // ---------------------------------------------------------------------

  logic        [MstWriteIds-1:0] write_busy_q;
  mst_slot_t   [MstWriteIds-1:0] list_tail_q;
  mst_slot_t   [   MstSlots-1:0] list_next_q;
  slot_count_t [MstWriteIds-1:0] atomic_count_q;
  logic                          list_push;
  logic                          list_pop;
  write_id_t                     push_id;
  logic                          b_atomic_free;

  assign list_push = issue_write_i;
  assign push_id = head_i.write_id;
  assign list_pop = b_accept_i && b_is_write;
  assign b_atomic_free = b_free_i && !b_is_write;

  assign head_write_busy_o = write_busy_q[head_i.write_id];
  assign head_atomic_busy_o = (atomic_count_q[head_i.write_id] != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_busy_q   <= '0;
      atomic_count_q <= '0;
    end else begin
      for (int h = 0; h < MstWriteIds; h++) begin
        logic single;
        logic push_here;
        logic pop_here;
        single = (list_head_q[h] == list_tail_q[h]);
        push_here = list_push && (push_id == write_id_t'(h));
        pop_here = list_pop && (b_write_id == write_id_t'(h));
        if (push_here) begin
          write_busy_q[h] <= 1'b1;
        end else if (pop_here && single) begin
          write_busy_q[h] <= 1'b0;
        end
        atomic_count_q[h] <= atomic_count_q[h]
            + slot_count_t'(issue_atomic_i && head_i.write_id == write_id_t'(h))
            - slot_count_t'(atomic_free_i && slot_write_id_q[atomic_slot_i] == write_id_t'(h))
            - slot_count_t'(b_atomic_free && slot_write_id_q[b_slot] == write_id_t'(h));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int h = 0; h < MstWriteIds; h++) begin
      logic single;
      logic push_here;
      logic pop_here;
      single = (list_head_q[h] == list_tail_q[h]);
      push_here = list_push && (push_id == write_id_t'(h));
      pop_here = list_pop && (b_write_id == write_id_t'(h));
      if (push_here && (!write_busy_q[h] || (pop_here && single))) begin
        list_head_q[h] <= alloc_slot;
      end else if (pop_here) begin
        list_head_q[h] <= list_next_q[list_head_q[h]];
      end
      if (push_here) begin
        list_tail_q[h] <= alloc_slot;
      end
    end
    if (list_push && write_busy_q[push_id]) begin
      list_next_q[list_tail_q[push_id]] <= alloc_slot;
    end
  end

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------

  `TL_ASSERT(OutstandingCount_A, 32'(outstanding_q) == 32'(MstSlots - $countones(slot_free_q)))
  `TL_ASSERT(IssueGetsFreeSlot_A, issue_i |-> slot_free_q[alloc_slot])
  `TL_ASSERT(IssueOneKind_A, issue_write_i || issue_atomic_i |-> issue_i)
  `TL_ASSERT(
      AtomicAlone_A,
      issue_atomic_i |-> !write_busy_q[head_i.write_id] && atomic_count_q[head_i.write_id] == '0)
  `TL_ASSERT(
      ReadSlotBusy_A,
      r_valid_i |-> !slot_free_q[r_slot_i] && (slot_kind_q[r_slot_i] == KindRead || (slot_kind_q[r_slot_i] == KindAtomic && slot_load_q[r_slot_i])))
  `TL_ASSERT(WriteRespListed_A, b_valid_i && b_is_write |-> write_busy_q[b_write_id])
  `TL_ASSERT(WriteRespMatches_A,
             b_valid_i && b_is_write |-> !slot_free_q[b_slot] && slot_kind_q[b_slot] == KindWrite)
  `TL_ASSERT(
      AtomicRespMatches_A,
      b_valid_i && !b_is_write |-> !slot_free_q[b_slot] && slot_kind_q[b_slot] == KindAtomic && !slot_b_done_q[b_slot])
  `TL_ASSERT(
      AtomicReadySlotBusy_A,
      atomic_read_i |-> !slot_free_q[atomic_pick_i] && slot_kind_q[atomic_pick_i] == KindAtomic && slot_load_q[atomic_pick_i])
  `TL_ASSERT(AtomicReadOnlyReady_A, atomic_read_i |-> atomic_ready_o[atomic_pick_i])
  `TL_ASSERT(AtomicROnce_A, r_done_i |-> !slot_r_done_q[r_slot_i])
  `TL_ASSERT(
      FreedSlotsBusy_A,
      (!r_free_i || !slot_free_q[r_slot_i]) && (!b_free_i || !slot_free_q[b_slot]) && (!atomic_free_i || !slot_free_q[atomic_slot_i]))

endmodule
