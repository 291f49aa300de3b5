// Request queue shared by all ports and classes, whose header entries and write-data blocks
// come from free lists under per-class reservations. Headers live in a header RAM and are
// chained per class and direction through a link RAM that also holds the summary of the entry
// each pointer leads to, so one link read refills a head. The pop is registered, and every list
// is kept as three part lists used in turn, which gives each pointer chase enough cycles while
// one list is granted every cycle. A class head can instead be deferred to its port's or its
// peer's list, from which it comes back through the returned-head register.

`include "tl_assert.svh"

module tl_req_queue
  import tl_pkg::*;
  import tl_req_queue_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    input  cfg_rq_t cfg_i,

    // Space reservations of the ingress ports, per port and direction
    input  rq_rsv_t [NumPorts-1:0][1:0] rsv_i,
    output logic    [NumPorts-1:0][1:0] rsv_open_o,
    output logic    [NumPorts-1:0][1:0] rsv_grant_o,

    // Enqueue from the ingress ports
    input  logic      [NumPorts-1:0] req_valid_i,
    output logic      [NumPorts-1:0] req_ready_o,
    input  rq_req_t   [NumPorts-1:0] req_i,
    output rq_entry_t                alloc_entry_o,
    output rq_block_t                alloc_block_o,
    input  logic      [NumPorts-1:0] wdata_valid_i,
    output logic      [NumPorts-1:0] wdata_ready_o,
    input  rq_wdata_t [NumPorts-1:0] wdata_i,

    // Heads of the read and write lists of every class, the entries behind them, and the heads
    // of the next cycle if the list is kept or granted in this one
    output rq_head_t [NumClasses-1:0][1:0] head_o,
    output rq_head_t [NumClasses-1:0][1:0] head_next_o,
    output rq_head_t [NumClasses-1:0][1:0] head_if_kept_o,
    output rq_head_t [NumClasses-1:0][1:0] head_if_popped_o,
    output head_flags_t [NumClasses-1:0][1:0] head_flags_o,
    output head_flags_t [NumClasses-1:0][1:0] head_next_flags_o,

    // Dequeue, deferral or returned grant, and the popped entry in grant order
    input  grant_t  pop_i,
    output logic    pop_valid_o,
    output rq_pop_t pop_o,

    // Deferral: the returned head, the one the scheduler sees next if it is not granted, the
    // state of the eight port lists (2 * port + direction), and the slots of the link RAM
    input  port_room_t    [  NumPorts-1:0] port_room_i,
    input  logic          [NumClasses-1:0] class_limited_i,
    input  logic          [  NumPeers-1:0] peer_limited_i,
    input  logic          [  NumPeers-1:0] peer_deep_i,
    input  logic                           peer_limits_on_i,
    input  logic          [NumClasses-1:0] front_due_i,
    output logic          [NumClasses-1:0] front_held_o,
    output logic          [NumClasses-1:0] front_taken_o,
    output rq_ret_head_t                   ret_head_o,
    output rq_ret_head_t                   ret_if_kept_o,
    output logic          [NumPortLists-1:0] port_busy_o,
    output logic          [NumPortLists-1:0] port_drain_o,
    output logic          [NumPortLists-1:0] port_limited_o,
    input  logic          [NumPortLists-1:0] port_stalling_i,
    output logic                           defer_ok_o,
    output logic                           refill_req_o,
    output defer_status_t                  defer_status_o,

    // Write data reads from the packer
    input  logic        data_rd_en_i,
    input  rq_block_t   data_rd_block_i,
    input  line_index_t data_rd_line_i,
    output line_t       data_rd_data_o,
    output strb_t       data_rd_strb_o,

    // Block returns
    input  logic      pack_free_valid_i,
    input  rq_block_t pack_free_block_i,
    input  logic      flush_free_valid_i,
    output logic      flush_free_ready_o,
    input  rq_block_t flush_free_block_i
);

  typedef struct packed {
    logic      valid;
    rq_entry_t entry;
    list_t     list;
    summary_t  summary;
  } append_t;

  // Space accounting
  logic running;

  // ---------------------------------------------------------------------------------------------
  // Enqueue
  // ---------------------------------------------------------------------------------------------

  logic entry_available;
  logic block_available;
  logic enq_fire;
  logic enq_write;
  logic commit_now;
  logic append_stall;
  logic [NumPorts-1:0] enq_eligible;
  logic [NumPorts-1:0] enq_grant;
  logic [PortWidth-1:0] enq_port;
  rq_req_t enq_req;

  // Every piece comes with space its port reserved for the whole burst, so only the free lists
  // can hold it back. A read joins its list at once, so it is held back in the cycle a write
  // commits and takes the single append slot, and while a deferral holds the append pipeline.
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      logic is_write;
      is_write = req_i[p].dir == DirWrite;
      enq_eligible[p] = req_valid_i[p] && running && entry_available &&
          (!is_write || block_available) && (is_write || (!commit_now && !append_stall));
    end
  end

  tl_rr_arb #(
      .N(NumPorts)
  ) u_enq_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (enq_eligible),
      .advance_i  (1'b1),
      .gnt_o      (enq_grant),
      .gnt_valid_o(enq_fire),
      .gnt_idx_o  (enq_port)
  );

  assign req_ready_o = enq_grant;
  assign enq_req = req_i[enq_port];
  assign enq_write = enq_req.dir == DirWrite;

  // ---------------------------------------------------------------------------------------------
  // Free lists
  // ---------------------------------------------------------------------------------------------

  logic hdr_free_push;
  rq_entry_t hdr_free_entry;
  logic blk_free_push;
  class_t blk_free_cls;
  port_t blk_free_port;

  tl_req_queue_free u_free (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .running_i         (running),
      .enq_fire_i        (enq_fire),
      .enq_write_i       (enq_write),
      .enq_cls_i         (enq_req.cls),
      .enq_port_i        (port_t'(enq_port)),
      .entry_available_o (entry_available),
      .block_available_o (block_available),
      .alloc_entry_o     (alloc_entry_o),
      .alloc_block_o     (alloc_block_o),
      .hdr_free_push_i   (hdr_free_push),
      .hdr_free_entry_i  (hdr_free_entry),
      .pack_free_valid_i (pack_free_valid_i),
      .pack_free_block_i (pack_free_block_i),
      .flush_free_valid_i(flush_free_valid_i),
      .flush_free_ready_o(flush_free_ready_o),
      .flush_free_block_i(flush_free_block_i),
      .blk_free_push_o   (blk_free_push),
      .blk_free_cls_o    (blk_free_cls),
      .blk_free_port_o   (blk_free_port)
  );

  // ---------------------------------------------------------------------------------------------
  // Occupancy and reservations
  // ---------------------------------------------------------------------------------------------

  logic pop_fire;
  rq_entry_t pop_entry;
  append_t append2_q;
  grant_kind_e pop_kind_q;
  list_t pop_list_q;
  logic class_pop;
  logic defer_fire;
  logic hdr_pop;
  rq_entry_t hdr_pop_entry;
  port_t hdr_pop_port;
  rq_entry_t ret_entry;
  rq_entry_t ret_pop_entry_q;
  port_t ret_pop_port_q;
  head_info_t pop_info;
  logic defer_ok_q;
  class_grant_t class_grant_q;
  dir_e ret_pop_dir_q;
  axi_id_t ret_pop_id_q;

  // The grant comes late in the cycle, so it is registered before anything uses it, and the
  // list is popped one cycle later. Until then the entry still counts as held, which keeps the
  // reservations safe, and the scheduler looks behind the head itself. A deferral pops its class
  // list the same way, and a returned grant reads the header of the returned entry, which the
  // register gives up at the end of the grant cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_fire   <= 1'b0;
      pop_kind_q <= GrantHead;
    end else begin
      pop_fire   <= pop_i.valid;
      pop_kind_q <= pop_i.kind;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_i.valid) begin
      pop_list_q      <= list_index(pop_i.cls, pop_i.dir);
      ret_pop_entry_q <= ret_entry;
      ret_pop_port_q  <= ret_head_o.head.port;
      ret_pop_dir_q   <= ret_head_o.dir;
      ret_pop_id_q    <= ret_head_o.head.id;
    end
  end

  assign class_pop = pop_fire && (pop_kind_q != GrantReturn);
  assign defer_fire = pop_fire && (pop_kind_q inside {GrantDefer, GrantDeferPort});
  assign hdr_pop = pop_fire && (pop_kind_q inside {GrantHead, GrantReturn});
  assign hdr_pop_entry = (pop_kind_q == GrantReturn) ? ret_pop_entry_q : pop_entry;
  assign hdr_pop_port = (pop_kind_q == GrantReturn) ? ret_pop_port_q : pop_info.summary.port;

  // A deferral takes the append slot of the cycle after its pop, and a move of a staged front
  // takes one as well. The appends in the pipeline wait for them. Once an append has lost its
  // slot, defer_ok_o of the next cycle is cleared and no move takes the next slot, so the append
  // finds a free slot within three cycles.
  logic slot_taken;

  assign append_stall = slot_taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      defer_ok_q <= 1'b0;
    end else begin
      defer_ok_q <= running && !(append_stall && append2_q.valid);
    end
  end

  assign defer_ok_o = defer_ok_q;

  tl_req_queue_space u_space (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (cfg_i),
      .rsv_i      (rsv_i),
      .rsv_open_o (rsv_open_o),
      .rsv_grant_o(rsv_grant_o),
      .enq_fire_i (enq_fire),
      .enq_cls_i  (enq_req.cls),
      .enq_write_i(enq_write),
      .enq_port_i (port_t'(enq_port)),
      .pop_fire_i (hdr_pop),
      .pop_cls_i  (class_t'(pop_list_q >> 1)),
      .pop_write_i(dir_e'(pop_list_q[0]) == DirWrite),
      .pop_port_i (hdr_pop_port),
      .free_fire_i(blk_free_push),
      .free_cls_i (blk_free_cls),
      .free_port_i(blk_free_port),
      .running_o  (running)
  );

  // ---------------------------------------------------------------------------------------------
  // Header, summary and write data RAMs
  // ---------------------------------------------------------------------------------------------

  summary_t enq_summary;
  summary_t summary_rd;
  rq_entry_t commit_entry;
  class_t commit_cls;

  tl_req_queue_store u_store (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .running_i      (running),
      .append_stall_i (append_stall),
      .enq_fire_i     (enq_fire),
      .enq_write_i    (enq_write),
      .enq_port_i     (port_t'(enq_port)),
      .enq_req_i      (enq_req),
      .alloc_entry_i  (alloc_entry_o),
      .alloc_block_i  (alloc_block_o),
      .enq_summary_o  (enq_summary),
      .wdata_valid_i  (wdata_valid_i),
      .wdata_ready_o  (wdata_ready_o),
      .wdata_i        (wdata_i),
      .commit_o       (commit_now),
      .commit_entry_o (commit_entry),
      .commit_cls_o   (commit_cls),
      .summary_rd_o   (summary_rd),
      .hdr_pop_i      (hdr_pop),
      .hdr_pop_entry_i(hdr_pop_entry),
      .pop_valid_o    (pop_valid_o),
      .pop_o          (pop_o),
      .data_rd_en_i   (data_rd_en_i),
      .data_rd_block_i(data_rd_block_i),
      .data_rd_line_i (data_rd_line_i),
      .data_rd_data_o (data_rd_data_o),
      .data_rd_strb_o (data_rd_strb_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Append pipeline
  // ---------------------------------------------------------------------------------------------

  // Reads enter at enqueue and writes at commit. A write's summary is read back from the summary
  // RAM, so both kinds are delayed by two cycles to meet in one append slot. While a deferral
  // takes the slot the pipeline holds, and nothing enters it, so the summary RAM output holds too.
  append_t append_in;
  logic append_from_ram;
  logic append1_from_ram_q;
  append_t append1_q;
  enq_seq_t seq_q;

  always_comb begin
    append_in = '0;
    append_from_ram = 1'b0;
    if (commit_now) begin
      append_in.valid = 1'b1;
      append_from_ram = 1'b1;
      append_in.entry = commit_entry;
      append_in.list  = list_index(commit_cls, DirWrite);
    end else if (enq_fire && !enq_write) begin
      append_in.valid   = 1'b1;
      append_in.entry   = alloc_entry_o;
      append_in.list    = list_index(enq_req.cls, DirRead);
      append_in.summary = enq_summary;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      append1_q          <= '0;
      append1_from_ram_q <= 1'b0;
      append2_q          <= '0;
      seq_q              <= '0;
    end else begin
      if (!append_stall) begin
        append1_q          <= append_in;
        append1_from_ram_q <= append_from_ram;
        append2_q          <= append1_q;
        if (append1_from_ram_q) begin
          append2_q.summary <= summary_rd;
        end
        if (append2_q.valid) begin
          seq_q <= seq_q + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Lists
  // ---------------------------------------------------------------------------------------------

  logic defer_wr_en;
  rq_entry_t defer_wr_addr;
  link_t defer_wr_link;
  logic defer_rd_en;
  rq_entry_t defer_rd_addr;
  logic class_rd_en;
  link_t link_rd;

  tl_req_queue_lists u_lists (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .append_valid_i(append2_q.valid && !append_stall),
      .append_entry_i(append2_q.entry),
      .append_list_i (append2_q.list),
      .append_info_i ('{summary: append2_q.summary, seq: seq_q}),
      .pop_valid_i     (class_pop),
      .pop_list_i      (pop_list_q),
      .pop_entry_o     (pop_entry),
      .pop_info_o      (pop_info),
      .defer_wr_en_i   (defer_wr_en),
      .defer_wr_addr_i (defer_wr_addr),
      .defer_wr_link_i (defer_wr_link),
      .defer_rd_en_i   (defer_rd_en),
      .defer_rd_addr_i (defer_rd_addr),
      .class_rd_en_o   (class_rd_en),
      .link_rd_o       (link_rd),
      .head_o          (head_o),
      .head_next_o     (head_next_o),
      .head_if_kept_o  (head_if_kept_o),
      .head_if_popped_o(head_if_popped_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Deferred lists and the returned head
  // ---------------------------------------------------------------------------------------------

  // Class grant for the load check of the next cycle. The grant comes late, so the heads it can
  // take are lined up first and it only selects among them.
  rq_head_t [NumLists-1:0] grantable;

  always_comb begin
    for (int unsigned l = 0; l < NumLists; l++) begin
      grantable[l] = (class_pop && pop_list_q == list_t'(l)) ? head_next_o[l>>1][l%2] :
          head_o[l>>1][l%2];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_grant_q <= '0;
    end else begin
      class_grant_q.valid <= pop_i.valid && pop_i.kind == GrantHead;
      if (pop_i.valid) begin
        class_grant_q.port     <= grantable[list_index(pop_i.cls, pop_i.dir)].port;
        class_grant_q.dir      <= pop_i.dir;
        class_grant_q.atomic   <= grantable[list_index(pop_i.cls, pop_i.dir)].atomic;
        class_grant_q.stream   <= pop_i.stream;
        class_grant_q.lines_m1 <= grantable[list_index(pop_i.cls, pop_i.dir)].lines_m1;
      end
    end
  end

  logic choose_held;
  defer_list_t choose_list;
  logic defer_rec;
  port_t defer_rec_port;
  axi_id_t defer_rec_id;
  dir_e defer_rec_dir;
  defer_list_t defer_rec_list;
  rq_entry_t defer_rec_entry;
  logic [NumDeferLists-1:0] list_drains;
  logic [ NumPortLists-1:0] port_pass;

  tl_req_queue_defer u_defer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .running_i        (running),
      .grant_i          (pop_i),
      .pop_fire_i       (class_pop),
      .pop_kind_i       (pop_kind_q),
      .pop_entry_i      (pop_entry),
      .pop_info_i       (pop_info),
      .pop_cls_i        (class_t'(pop_list_q >> 1)),
      .pop_dir_i        (dir_e'(pop_list_q[0])),
      .class_grant_i    (class_grant_q),
      .choose_held_i    (choose_held),
      .choose_list_i    (choose_list),
      .port_room_i      (port_room_i),
      .class_limited_i  (class_limited_i),
      .peer_limited_i   (peer_limited_i),
      .peer_deep_i      (peer_deep_i),
      .peer_limits_on_i (peer_limits_on_i),
      .front_due_i      (front_due_i),
      .append_waiting_i (append2_q.valid),
      .slot_taken_o     (slot_taken),
      .defer_rec_o      (defer_rec),
      .defer_rec_port_o (defer_rec_port),
      .defer_rec_id_o   (defer_rec_id),
      .defer_rec_dir_o  (defer_rec_dir),
      .defer_rec_list_o (defer_rec_list),
      .defer_rec_entry_o(defer_rec_entry),
      .defer_wr_en_o    (defer_wr_en),
      .defer_wr_addr_o  (defer_wr_addr),
      .defer_wr_link_o  (defer_wr_link),
      .defer_rd_en_o    (defer_rd_en),
      .defer_rd_addr_o  (defer_rd_addr),
      .class_rd_en_i    (class_rd_en),
      .link_rd_i        (link_rd),
      .ret_head_o       (ret_head_o),
      .ret_if_kept_o    (ret_if_kept_o),
      .ret_entry_o      (ret_entry),
      .port_busy_o      (port_busy_o),
      .port_drain_o     (port_drain_o),
      .port_limited_o   (port_limited_o),
      .port_stalling_i  (port_stalling_i),
      .port_pass_o      (port_pass),
      .list_drains_o    (list_drains),
      .front_held_o     (front_held_o),
      .front_taken_o    (front_taken_o),
      .refill_req_o     (refill_req_o),
      .defer_status_o   (defer_status_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Per-ID state and head flags
  // ---------------------------------------------------------------------------------------------

  // The list of a deferral is chosen in its pop cycle and recorded at its append. A returned
  // grant reads its row in its pop cycle.
  logic any_deferred;

  tl_req_queue_ids u_ids (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .defer_i       (defer_rec),
      .defer_port_i  (defer_rec_port),
      .defer_dir_i   (defer_rec_dir),
      .defer_id_i    (defer_rec_id),
      .defer_list_i  (defer_rec_list),
      .defer_entry_i (defer_rec_entry),
      .return_i      (hdr_pop && pop_kind_q == GrantReturn),
      .return_port_i (ret_pop_port_q),
      .return_dir_i  (ret_pop_dir_q),
      .return_id_i   (ret_pop_id_q),
      .return_entry_i(ret_pop_entry_q),
      .choose_port_i (pop_info.summary.port),
      .choose_dir_i  (dir_e'(pop_list_q[0])),
      .choose_id_i   (pop_info.summary.id),
      .choose_held_o (choose_held),
      .choose_list_o (choose_list),
      .offer_i       (head_if_kept_o),
      .offer_next_i  (head_if_popped_o),
      .list_drains_i (list_drains),
      .port_pass_i   (port_pass),
      .peer_limited_i(peer_limited_i),
      .flags_o       (head_flags_o),
      .flags_next_o  (head_next_flags_o),
      .any_deferred_o(any_deferred)
  );

  // ---------------------------------------------------------------------------------------------
  // Popped entries
  // ---------------------------------------------------------------------------------------------

  assign hdr_free_push  = hdr_pop;
  assign hdr_free_entry = hdr_pop_entry;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Shadow state for the checks only. Each linked entry has one owner: a class list (0 to 15),
  // a deferred list (16 to 87), the returned-head register (88), the append of a deferral under
  // way (89) or that of a move (90).
  localparam int OwnerNone = -1;
  localparam int OwnerDefer = NumLists;
  localparam int OwnerReturned = NumLists + NumDeferLists;
  localparam int OwnerAppending = OwnerReturned + 1;
  localparam int OwnerMoving = OwnerReturned + 2;
  logic [RqEntries-1:0] entry_held_q;
  logic [RqEntries-1:0] entry_linked_q;
  int owner_q[RqEntries];
  port_t shadow_port_q[RqEntries];
  logic shadow_dir_q[RqEntries];
  logic [3:0] shadow_fold_q[RqEntries];
  logic ret_load;
  rq_entry_t ret_load_entry;
  logic stage_leaves;
  rq_entry_t stage_entry;
  logic defer_append;
  rq_entry_t defer_append_entry;
  logic move_append;
  rq_entry_t move_append_entry;

  assign ret_load = u_defer.load;
  assign ret_load_entry = u_defer.load_front.entry;
  assign stage_leaves = u_defer.stage_move;
  assign stage_entry = u_defer.stage_front.entry;
  assign defer_append = u_defer.app_valid_q;
  assign defer_append_entry = u_defer.app_front_q.entry;
  assign move_append = u_defer.stage_moving;
  assign move_append_entry = u_defer.stage_front.entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_held_q   <= '0;
      entry_linked_q <= '0;
      for (int e = 0; e < RqEntries; e++) owner_q[e] <= OwnerNone;
    end else begin
      if (class_pop && !defer_fire) begin
        entry_linked_q[pop_entry] <= 1'b0;
        owner_q[pop_entry] <= OwnerNone;
      end
      if (defer_fire) begin
        owner_q[pop_entry] <= OwnerAppending;
        shadow_port_q[pop_entry] <= pop_info.summary.port;
        shadow_dir_q[pop_entry] <= pop_list_q[0];
        shadow_fold_q[pop_entry] <= pop_info.summary.id[3:0] ^ pop_info.summary.id[7:4];
      end
      if (defer_append) begin
        owner_q[defer_append_entry] <= OwnerDefer + int'(u_defer.app_list_q);
      end
      if (move_append) begin
        owner_q[move_append_entry] <= OwnerDefer + int'(u_defer.append_target);
      end
      if (stage_leaves) begin
        owner_q[stage_entry] <= OwnerMoving;
      end
      if (ret_load) begin
        owner_q[ret_load_entry] <= OwnerReturned;
      end
      if (hdr_pop && pop_kind_q == GrantReturn) begin
        entry_linked_q[ret_pop_entry_q] <= 1'b0;
        owner_q[ret_pop_entry_q] <= OwnerNone;
      end
      if (hdr_pop) begin
        entry_held_q[hdr_pop_entry] <= 1'b0;
      end
      if (enq_fire) begin
        entry_held_q[alloc_entry_o] <= 1'b1;
      end
      if (append2_q.valid && !append_stall) begin
        entry_linked_q[append2_q.entry] <= 1'b1;
        owner_q[append2_q.entry] <= int'(append2_q.list);
      end
    end
  end

  // Every entry handed out so far is either held or back in the free list
  `TL_ASSERT(HdrFreeCount_A,
             int'(u_free.hdr_free_count) + $countones(entry_held_q) == int'(u_free.hdr_fresh_q))
  `TL_ASSERT(AllocEntryFree_A, enq_fire |-> !entry_held_q[alloc_entry_o])
  `TL_ASSERT(LinkOnce_A, append2_q.valid && !append_stall |->
             entry_held_q[append2_q.entry] && !entry_linked_q[append2_q.entry] &&
             owner_q[append2_q.entry] == OwnerNone)
  `TL_ASSERT(PopLinked_A, class_pop |-> entry_linked_q[pop_entry])
  `TL_ASSERT_KNOWN(HeadValidKnown_A, head_o[0][0].valid)
  `TL_ASSERT(PopHeadValid_A, class_pop |-> head_o[pop_list_q>>1][pop_list_q[0]].valid)
  `TL_ASSERT(GrantHeadValid_A,
             grant_pops_class(pop_i) |->
             (class_pop && list_index(pop_i.cls, pop_i.dir) == pop_list_q) ?
             head_next_o[pop_i.cls][pop_i.dir].valid : head_o[pop_i.cls][pop_i.dir].valid)

  // Ownership: a request is in exactly one class list, deferred list or the returned register,
  // and moves only from the place it is taken from
  `TL_ASSERT(PopOwner_A, class_pop |-> owner_q[pop_entry] == int'(pop_list_q))
  `TL_ASSERT(DeferAppendOwner_A, defer_append |-> owner_q[defer_append_entry] == OwnerAppending)
  `TL_ASSERT(MoveAppendOwner_A, move_append |-> owner_q[move_append_entry] == OwnerMoving)
  `TL_ASSERT(LoadOwner_A, ret_load |-> owner_q[ret_load_entry] == OwnerDefer + int'(u_defer.load_index))
  `TL_ASSERT(MoveOwner_A,
             stage_leaves |-> owner_q[stage_entry] == OwnerDefer + int'(peer_list_index(u_defer.stage_peer)))
  `TL_ASSERT(StagedOwner_A, u_defer.stage_valid && !u_defer.stage_moving |->
             owner_q[stage_entry] == OwnerDefer + int'(peer_list_index(u_defer.stage_peer)))
  `TL_ASSERT(ReturnOwner_A,
             hdr_pop && pop_kind_q == GrantReturn |-> owner_q[ret_pop_entry_q] == OwnerReturned)
  `TL_ASSERT(ReturnedOwner_A, ret_head_o.head.valid |-> owner_q[ret_entry] == OwnerReturned)

  // The scheduler's side of the slots: a deferral only when the append slot is free, no class
  // pop while a refill asks for the read port, and one append and one class pop read at most
  `TL_ASSERT(DeferWhenOk_A, grant_defers(pop_i) |-> defer_ok_o)
  `TL_ASSERT(NoClassGrantOnRefill_A,
             grant_pops_class(pop_i) |-> !refill_req_o)
  `TL_ASSERT(ReturnedGrantValid_A, pop_i.valid && pop_i.kind == GrantReturn |->
             ret_head_o.head.valid)
  `TL_ASSERT(ClassGrantPopped_A, class_grant_q.valid |->
             class_pop && pop_kind_q == GrantHead &&
             class_grant_q.port == pop_info.summary.port &&
             class_grant_q.atomic == pop_info.summary.atomic &&
             class_grant_q.lines_m1 == pop_info.summary.lines_m1 &&
             class_grant_q.dir == dir_e'(pop_list_q[0]))

  // An ID with any entry on a list, staged, moving or in the register has its bit set, and a
  // set bit has such an entry or a returned grant of its row in the cycle before. Entries per
  // list, for the refill check.
  logic [NumPorts-1:0][1:0][15:0] id_present;
  logic [NumPorts-1:0][1:0][15:0] id_returned_q;
  int list_count[NumDeferLists];
  logic off_id_list;

  always_comb begin
    for (int l = 0; l < NumDeferLists; l++) list_count[l] = 0;
    id_present = '0;
    off_id_list = 1'b0;
    for (int e = 0; e < RqEntries; e++) begin
      int id_list;
      id_list = OwnerDefer +
          int'(u_ids.list_q[shadow_port_q[e]][shadow_dir_q[e]][shadow_fold_q[e]]);
      if (owner_q[e] >= OwnerDefer && owner_q[e] < OwnerReturned && owner_q[e] != id_list &&
          owner_q[e] != OwnerDefer + int'(port_list_index(shadow_port_q[e], dir_e'(shadow_dir_q[e])))) begin
        off_id_list = 1'b1;
      end
      if (owner_q[e] >= OwnerDefer && owner_q[e] != OwnerAppending) begin
        id_present[shadow_port_q[e]][shadow_dir_q[e]][shadow_fold_q[e]] = 1'b1;
        if (owner_q[e] < OwnerReturned) list_count[owner_q[e] - OwnerDefer]++;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_returned_q <= '0;
    end else begin
      id_returned_q <= '0;
      if (hdr_pop && pop_kind_q == GrantReturn) begin
        id_returned_q[shadow_port_q[ret_pop_entry_q]][shadow_dir_q[ret_pop_entry_q]]
            [shadow_fold_q[ret_pop_entry_q]] <= 1'b1;
      end
    end
  end

  `TL_ASSERT(IdBitSet_A, (id_present & ~u_ids.bits_q) == '0)
  `TL_ASSERT(IdBitExact_A, (u_ids.bits_q & ~(id_present | id_returned_q)) == '0)

  // Only a deferral's append writes the youngest entry of a row, never a move
  `TL_ASSERT(YoungestByDeferral_A, u_ids.u_youngest.wr_en_i |->
             defer_append && !move_append && u_ids.u_youngest.wr_data_i == defer_append_entry &&
             owner_q[defer_append_entry] == OwnerAppending)

  // Every deferred entry is on its ID's list or has gone ahead of it to its port list
  `TL_ASSERT(OnIdList_A, !off_id_list)

  // A refill that writes a front finds its list holding entries, so it never took the link word
  // of the list's tail
  `TL_ASSERT(RefillNotTail_A, u_defer.u_peer.refill_write |->
             list_count[int'(peer_list_index(u_defer.u_peer.refill_peer_q))] != 0)

  // A set bit has its requests on a list or in the register, except in the cycle after its last
  // returned grant
  `TL_ASSERT(DeferredSomewhere_A, any_deferred && !(hdr_pop && pop_kind_q == GrantReturn) &&
             id_returned_q == '0 |->
             u_defer.pl_busy_q != '0 || u_defer.u_peer.nonempty_q != '0 || u_defer.stage_valid ||
             ret_head_o.head.valid)

`endif

endmodule
