// The 64 peer lists of the deferral engine. Their entries are linked through the class lists'
// link RAM, while each list's front and tail sit in two RAMs and only nonempty, ready and the
// front's class stay in flip-flops. A picker reads the front of the next draining list into one
// staging register, and after the front leaves, a refill reads the next one from the link RAM and
// compares the leaving entry with the list's tail to find out whether the list is now empty.

`include "tl_assert.svh"

module tl_req_queue_peer
  import tl_pkg::*;
  import tl_req_queue_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Tail read in the pop cycle of a deferral to a peer list
    input logic  tail_rd_en_i,
    input peer_t tail_rd_peer_i,

    // Append of that deferral in the cycle after
    input  logic      append_i,
    input  peer_t     append_peer_i,
    input  front_t    append_front_i,
    output logic      append_direct_o,
    output rq_entry_t append_tail_o,

    // Staged front: loaded or moved away (it leaves its list now), or dropped back
    input  logic   stage_load_i,
    input  logic   stage_move_i,
    input  logic   stage_drop_i,
    output logic   stage_valid_o,
    output logic   stage_moving_o,
    output peer_t  stage_peer_o,
    output front_t stage_front_o,

    // A front staged now, for the port's busy flag from its first staged cycle on
    output logic  staging_o,
    output port_t staging_port_o,
    output dir_e  staging_dir_o,

    // Refill reads of the link RAM, granted in cycles without a class pop
    output logic      refill_want_o,
    output rq_entry_t refill_entry_o,
    input  logic      refill_gnt_i,
    input  link_t     link_rd_i,

    input logic          [  NumPeers-1:0] peer_limited_i,
    input logic                           peer_limits_on_i,
    input logic          [NumClasses-1:0] class_limited_i,
    input logic          [NumClasses-1:0] front_due_i,
    input defer_list_t                    load_ptr_i,

    output logic [NumPeers-1:0] list_drains_o,
    output logic [NumClasses-1:0] front_held_o,
    output logic                refill_busy_o,
    output logic                refill_ready_o,
    output logic                busy_o
);

  localparam int unsigned SearchWidth = 2 * NumPeers;
  localparam int unsigned SearchLevels = $clog2(SearchWidth);

  logic [NumPeers-1:0] nonempty_q;
  logic [NumPeers-1:0] nonempty_d;
  logic [NumPeers-1:0] ready_q;
  logic [NumPeers-1:0] ready_d;
  class_t [NumPeers-1:0] front_cls_q;
  class_t [NumPeers-1:0] front_cls_d;

  // Refill of the list whose front left
  logic refill_valid_q;
  peer_t refill_peer_q;
  rq_entry_t refill_entry_q;
  logic refill_write;

  // A second list's refill, queued while the first one waits for its read
  logic queued_valid_q;
  peer_t queued_peer_q;
  rq_entry_t queued_entry_q;
  logic refill_free;
  logic refill_start;
  peer_t refill_start_peer;
  rq_entry_t refill_start_entry;

  // ---------------------------------------------------------------------------------------------
  // Draining lists
  // ---------------------------------------------------------------------------------------------

  // Limits hold a front only while peer limits are on. Once they are off nothing new stays on a
  // peer list, so the lists only shrink and may return above their class's rate. A front whose
  // class the watchdog found due goes past its limits.
  logic [NumPeers-1:0] front_limited;
  logic [NumPeers-1:0] front_due;

  always_comb begin
    front_held_o = '0;
    for (int unsigned p = 0; p < NumPeers; p++) begin
      front_limited[p] = peer_limits_on_i && (peer_limited_i[p] || class_limited_i[front_cls_q[p]]);
      front_due[p] = front_limited[p] && front_due_i[front_cls_q[p]];
      list_drains_o[p] = !nonempty_q[p] || !front_limited[p] || front_due[p];
      if (ready_q[p] && front_limited[p]) begin
        front_held_o[front_cls_q[p]] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Picker and staging register
  // ---------------------------------------------------------------------------------------------

  // The next ready list that drains, searched after the load pointer or after the staged list,
  // which the pointer reaches when it loads. Lists whose held front is due are searched first, as
  // the watchdog goes ahead of the round robins. One head RAM read is in flight at a time. It is
  // issued while the register is empty or in the cycle its front leaves, and the staged list is
  // left out of the search, so a list is never staged twice.
  logic pick;
  logic pick_read;
  peer_t pick_peer;
  logic pick_q;
  peer_t pick_peer_q;
  logic stage_valid_q;
  logic stage_moving_q;
  peer_t stage_peer_q;
  front_t stage_front_q;
  front_t head_rd;
  logic stage_ends;

  // The read goes out whenever a list is found, and only pick_q waits for the stage action, which
  // comes late
  assign stage_ends = !stage_valid_q || stage_moving_q || stage_load_i || stage_move_i ||
      stage_drop_i;

  always_comb begin
    logic [NumPeers-1:0] draining;
    logic [NumPeers-1:0] due_first;
    logic [NumPeers-1:0] eligible;
    logic [NumPeers-1:0] after_ptr;
    logic [SearchWidth-1:0] found;
    logic [SearchWidth-1:0][PeerWidth-1:0] index;
    defer_list_t search_base;
    search_base = stage_valid_q ? peer_list_index(stage_peer_q) : load_ptr_i;
    for (int unsigned p = 0; p < NumPeers; p++) begin
      draining[p] = ready_q[p] && list_drains_o[p] &&
          !(stage_valid_q && stage_peer_q == peer_t'(p));
      due_first[p] = draining[p] && front_due[p];
      after_ptr[p] = peer_list_index(peer_t'(p)) > search_base;
    end
    eligible = (due_first != '0) ? due_first : draining;
    found = {eligible, eligible & after_ptr};
    for (int unsigned i = 0; i < SearchWidth; i++) begin
      index[i] = peer_t'(i % NumPeers);
    end
    for (int unsigned level = 0; level < SearchLevels; level++) begin
      for (int unsigned i = 0; i < (SearchWidth >> (level + 1)); i++) begin
        index[i] = found[2*i] ? index[2*i] : index[2*i+1];
        found[i] = found[2*i] || found[2*i+1];
      end
    end
    pick_read = found[0] && !pick_q;
    pick = pick_read && stage_ends;
    pick_peer = index[0];
  end

  // A refilled front goes straight into an empty register when no other list is picked, which
  // saves the head RAM read
  logic bypass;
  link_t bypass_link;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q         <= 1'b0;
      stage_valid_q  <= 1'b0;
      stage_moving_q <= 1'b0;
    end else begin
      pick_q <= pick;
      if (pick_q || bypass) begin
        stage_valid_q <= 1'b1;
      end else if (stage_load_i || stage_drop_i || stage_moving_q) begin
        stage_valid_q <= 1'b0;
      end
      stage_moving_q <= stage_move_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_read) begin
      pick_peer_q <= pick_peer;
    end
    if (pick_q) begin
      stage_peer_q  <= pick_peer_q;
      stage_front_q <= head_rd;
    end else if (bypass) begin
      stage_peer_q  <= refill_peer_q;
      stage_front_q <= '{entry: bypass_link.next, info: bypass_link.info, cls: bypass_link.cls,
                         dir: bypass_link.dir};
    end
  end

  assign stage_valid_o  = stage_valid_q;
  assign stage_moving_o = stage_moving_q;
  assign stage_peer_o   = stage_peer_q;
  assign stage_front_o  = stage_front_q;

  // Only the port and direction of a RAM output go on, to a compare
  assign staging_o      = pick_q || bypass;
  assign staging_port_o = pick_q ? head_rd.info.summary.port : bypass_link.info.summary.port;
  assign staging_dir_o  = pick_q ? head_rd.dir : bypass_link.dir;

  // ---------------------------------------------------------------------------------------------
  // Appends
  // ---------------------------------------------------------------------------------------------

  // The tail RAM was read in the pop cycle. An append to the same list in that cycle had not
  // written it yet, so its entry is taken instead.
  logic last_append_q;
  peer_t last_peer_q;
  rq_entry_t last_entry_q;
  rq_entry_t tail_rd;
  logic stage_leaves;
  logic leaving_tail;

  assign append_tail_o = (last_append_q && last_peer_q == append_peer_i) ? last_entry_q : tail_rd;
  assign stage_leaves = stage_load_i || stage_move_i;

  // An old tail that has left the list, or leaves it now, means the list holds nothing else, so
  // the append starts the list afresh and the refill of that list is dropped
  assign leaving_tail =
      (refill_valid_q && refill_peer_q == append_peer_i && append_tail_o == refill_entry_q) ||
      (queued_valid_q && queued_peer_q == append_peer_i && append_tail_o == queued_entry_q) ||
      (stage_leaves && stage_peer_q == append_peer_i && append_tail_o == stage_front_q.entry);
  assign append_direct_o = !nonempty_q[append_peer_i] || leaving_tail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_append_q <= 1'b0;
    end else begin
      last_append_q <= append_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (append_i) begin
      last_peer_q  <= append_peer_i;
      last_entry_q <= append_front_i.entry;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Refills
  // ---------------------------------------------------------------------------------------------

  // The read comes back in the next cycle with the tail of the same list. A leaving entry that is
  // still the tail empties the list. Appends of the read cycle that found it as their tail have
  // dropped the refill already, and the read cycle has no class pop, so no deferral appends in
  // the compare cycle and the refill has the head RAM's write port to itself.
  logic fetch_q;
  logic queued_next;
  logic refill_done;
  logic refill_empty;
  logic direct_write;

  assign refill_want_o = (refill_valid_q && !fetch_q) || queued_next;
  assign refill_entry_o = fetch_q ? queued_entry_q : refill_entry_q;
  assign direct_write = append_i && append_direct_o;
  assign refill_empty = tail_rd == refill_entry_q;
  assign refill_done = fetch_q && refill_valid_q;

  assign refill_write = refill_done && !refill_empty;
  assign bypass_link = link_rd_i;
  assign bypass = refill_write && !stage_valid_q && !pick_q && !pick_read &&
      !(peer_limits_on_i && (peer_limited_i[refill_peer_q] || class_limited_i[link_rd_i.cls]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q        <= 1'b0;
      refill_valid_q <= 1'b0;
    end else begin
      fetch_q <= refill_gnt_i;
      if (refill_start) begin
        refill_valid_q <= 1'b1;
      end else if ((direct_write && refill_valid_q && append_peer_i == refill_peer_q) ||
                   refill_done) begin
        refill_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (refill_start) begin
      refill_peer_q  <= refill_start_peer;
      refill_entry_q <= refill_start_entry;
    end
  end

  // A front that leaves while the refill register is still busy waits here, so the next list can
  // be staged without waiting for the last one's read. The register counts as free only when its
  // read completes without an append, which keeps the test off the tail compare. The queued read
  // is asked for in that cycle already and moves in with its grant, because a loaded entry can
  // be freed and written again a few cycles after it leaves.
  logic leave_refill;
  logic queued_live;
  logic queue_leave;

  assign refill_free = !refill_valid_q || (refill_done && !append_i);
  assign queued_next = queued_valid_q && refill_done && !append_i;
  assign leave_refill = stage_leaves && !(direct_write && append_peer_i == stage_peer_q);
  assign queued_live = queued_valid_q && !(direct_write && append_peer_i == queued_peer_q);
  assign refill_start = refill_free && (queued_live || leave_refill);
  assign refill_start_peer = queued_live ? queued_peer_q : stage_peer_q;
  assign refill_start_entry = queued_live ? queued_entry_q : stage_front_q.entry;
  assign queue_leave = leave_refill && (queued_live || !refill_free);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_valid_q <= 1'b0;
    end else begin
      queued_valid_q <= queue_leave || (queued_live && !refill_free);
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_leave) begin
      queued_peer_q  <= stage_peer_q;
      queued_entry_q <= stage_front_q.entry;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // List state and RAMs
  // ---------------------------------------------------------------------------------------------

  logic head_wr_en;
  peer_t head_wr_peer;
  front_t head_wr;

  always_comb begin
    nonempty_d = nonempty_q;
    ready_d = ready_q;
    front_cls_d = front_cls_q;
    head_wr_en = 1'b0;
    head_wr_peer = append_peer_i;
    head_wr = append_front_i;

    // Refill
    if (refill_done && refill_empty) begin
      nonempty_d[refill_peer_q] = 1'b0;
    end
    if (refill_write) begin
      head_wr_en = 1'b1;
      head_wr_peer = refill_peer_q;
      head_wr = '{entry: link_rd_i.next, info: link_rd_i.info, cls: link_rd_i.cls,
                  dir: link_rd_i.dir};
      ready_d[refill_peer_q] = 1'b1;
      front_cls_d[refill_peer_q] = link_rd_i.cls;
    end

    // Front leaving
    if (stage_leaves) begin
      ready_d[stage_peer_q] = 1'b0;
    end

    // Append to an empty list
    if (direct_write) begin
      head_wr_en = 1'b1;
      head_wr_peer = append_peer_i;
      head_wr = append_front_i;
      nonempty_d[append_peer_i] = 1'b1;
      ready_d[append_peer_i] = 1'b1;
      front_cls_d[append_peer_i] = append_front_i.cls;
    end else if (append_i) begin
      nonempty_d[append_peer_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nonempty_q  <= '0;
      ready_q     <= '0;
      front_cls_q <= '0;
    end else begin
      nonempty_q  <= nonempty_d;
      ready_q     <= ready_d;
      front_cls_q <= front_cls_d;
    end
  end

  tl_ram_1r1w #(
      .Width     ($bits(front_t)),
      .Depth     (NumPeers),
      .ForceMacro(1'b1)
  ) u_head_ram (
      .clk_i    (clk_i),
      .wr_en_i  (head_wr_en),
      .wr_addr_i(head_wr_peer),
      .wr_data_i(head_wr),
      .rd_en_i  (pick_read),
      .rd_addr_i(pick_peer),
      .rd_data_o(head_rd)
  );

  tl_ram_1r1w #(
      .Width     (RqEntryWidth),
      .Depth     (NumPeers),
      .ForceMacro(1'b1)
  ) u_tail_ram (
      .clk_i    (clk_i),
      .wr_en_i  (append_i),
      .wr_addr_i(append_peer_i),
      .wr_data_i(append_front_i.entry),
      .rd_en_i  (tail_rd_en_i || refill_gnt_i),
      .rd_addr_i(refill_gnt_i ? (fetch_q ? queued_peer_q : refill_peer_q) : tail_rd_peer_i),
      .rd_data_o(tail_rd)
  );

  // No room for the refill of another leaving front. A moved front needs its refill started at
  // once, because the next append to its port list rewrites its link word.
  assign refill_busy_o = queued_valid_q && !refill_free;
  assign refill_ready_o = !queued_valid_q && refill_free;
  assign busy_o = (nonempty_q != '0) || stage_valid_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

  `TL_ASSERT(OneTailRead_A, !(tail_rd_en_i && refill_gnt_i))
  // The read cycle of a refill has no class pop, so nothing appends in the compare cycle
  `TL_ASSERT(RefillAlone_A, !(refill_done && append_i))
  `TL_ASSERT(RefillGranted_A, refill_gnt_i |-> refill_want_o)
  `TL_ASSERT(StageAction_A, $onehot0({stage_load_i, stage_move_i, stage_drop_i}))
  `TL_ASSERT(StageActionValid_A,
             stage_load_i || stage_move_i || stage_drop_i |-> stage_valid_q && !stage_moving_q)
  `TL_ASSERT(RefillRoom_A, stage_leaves |-> !(queued_valid_q && !refill_free))
  `TL_ASSERT(MoveNotQueued_A, stage_move_i |-> !queue_leave)
  `TL_ASSERT(RefillRead_A,
             refill_done |-> $past(refill_gnt_i) && refill_entry_q == $past(refill_entry_o))
  `TL_ASSERT(QueuedReadMoves_A, refill_gnt_i && fetch_q |-> refill_start && queued_live)
  // A load waits for the returned register's grant, which takes the cycle that an append's class
  // pop would need, so no append meets a queued refill. The queued compare of the leaving-tail
  // rule is kept as a safeguard.
  `TL_ASSERT(NoAppendWhileQueued_A, !(append_i && queued_valid_q))
  `TL_ASSERT(PickNotStaged_A, pick && stage_valid_q |-> pick_peer != stage_peer_q)
  `TL_ASSERT(RefillsDistinct_A,
             refill_valid_q && queued_valid_q |-> refill_peer_q != queued_peer_q)
  `TL_ASSERT(HeadReadNotWritten_A, pick_read && head_wr_en |-> head_wr_peer != pick_peer)
  `TL_ASSERT(InFlightNotWritten_A, pick_q && head_wr_en |-> head_wr_peer != pick_peer_q)
  `TL_ASSERT(StagedFrontKept_A, pick_q |-> !stage_valid_q || stage_moving_q)

`ifndef SYNTHESIS
  // Fronts in the staging register, counted from the fronts that arrive and leave
  int unsigned staged_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_count_q <= 0;
    end else begin
      staged_count_q <= staged_count_q + int'(pick_q) + int'(bypass) -
          int'(stage_load_i || stage_move_i || stage_drop_i);
    end
  end

  `TL_ASSERT(StageOnce_A, staged_count_q + int'(pick_q) + int'(bypass) <= 1)
`endif

  for (genvar p = 0; p < NumPeers; p++) begin : g_list_checks
    `TL_ASSERT(ReadyNonempty_A, ready_q[p] |-> nonempty_q[p])
    `TL_ASSERT(StagedReady_A, stage_valid_q && stage_peer_q == peer_t'(p) && !stage_moving_q
                                 |-> ready_q[p])
    `TL_ASSERT(RefillNotReady_A,
               refill_valid_q && refill_peer_q == peer_t'(p) |-> !ready_q[p] && nonempty_q[p])
    `TL_ASSERT(QueuedNotReady_A,
               queued_valid_q && queued_peer_q == peer_t'(p) |-> !ready_q[p] && nonempty_q[p])
    // A list that holds requests but cannot be picked waits for exactly one refill
    `TL_ASSERT(RefillTracked_A, nonempty_q[p] && !ready_q[p] |->
               (refill_valid_q && refill_peer_q == peer_t'(p)) !=
               (queued_valid_q && queued_peer_q == peer_t'(p)))
  end

endmodule
