// Deferred lists and the returned-head register. A deferred class head goes to the list of its
// ID's row, to its port list or to its peer's list, decided in its pop cycle, and is appended
// in the cycle after. The eight port lists keep their heads in flip-flops, the 64 peer lists
// offer one staged front at a time. An empty register is loaded round robin over the 72 lists,
// and a staged front that its port list or its port would hold back is moved to the port list.
// A port list front goes once its port can take it, whatever its class's limits, and waits for
// its peer only until the peer is first free while it is the front.

`include "tl_assert.svh"

module tl_req_queue_defer
  import tl_pkg::*;
  import tl_req_queue_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic running_i,

    // Late, so it only selects in front of flip-flops
    input grant_t grant_i,

    // Class pop of this cycle, for a grant or a deferral made in the cycle before
    input logic        pop_fire_i,
    input grant_kind_e pop_kind_i,
    input rq_entry_t   pop_entry_i,
    input head_info_t  pop_info_i,
    input class_t      pop_cls_i,
    input dir_e        pop_dir_i,

    // Class grant of the cycle before
    input class_grant_t class_grant_i,

    // Row of the popped head
    input logic        choose_held_i,
    input defer_list_t choose_list_i,

    // Port levels and limits
    input port_room_t [  NumPorts-1:0] port_room_i,
    input logic       [NumClasses-1:0] class_limited_i,
    input logic       [  NumPeers-1:0] peer_limited_i,
    input logic       [  NumPeers-1:0] peer_deep_i,
    input logic                        peer_limits_on_i,
    input logic       [NumClasses-1:0] front_due_i,

    // An append waits in the class append pipeline
    input  logic append_waiting_i,
    output logic slot_taken_o,

    // Deferral appended now, for the per-ID state
    output logic        defer_rec_o,
    output port_t       defer_rec_port_o,
    output axi_id_t     defer_rec_id_o,
    output dir_e        defer_rec_dir_o,
    output defer_list_t defer_rec_list_o,
    output rq_entry_t   defer_rec_entry_o,

    // Link RAM
    output logic      defer_wr_en_o,
    output rq_entry_t defer_wr_addr_o,
    output link_t     defer_wr_link_o,
    output logic      defer_rd_en_o,
    output rq_entry_t defer_rd_addr_o,
    input  logic      class_rd_en_i,
    input  link_t     link_rd_i,

    // Returned head
    output rq_ret_head_t ret_head_o,
    output rq_ret_head_t ret_if_kept_o,
    output rq_entry_t    ret_entry_o,

    output logic          [ NumPortLists-1:0] port_busy_o,
    output logic          [ NumPortLists-1:0] port_drain_o,
    output logic          [ NumPortLists-1:0] port_limited_o,
    input  logic          [ NumPortLists-1:0] port_stalling_i,
    output logic          [ NumPortLists-1:0] port_pass_o,
    output logic          [NumDeferLists-1:0] list_drains_o,
    output logic          [   NumClasses-1:0] front_held_o,
    output logic          [   NumClasses-1:0] front_taken_o,
    output logic                              refill_req_o,
    output defer_status_t                     defer_status_o
);

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------

  // A port list head loaded away waits for its refill read (pend), then for the RAM output
  logic       [NumPortLists-1:0] pl_busy_q;
  logic       [NumPortLists-1:0] pl_busy_d;
  logic       [NumPortLists-1:0] pl_pend_q;
  logic       [NumPortLists-1:0] pl_pend_d;
  rq_entry_t  [NumPortLists-1:0] pl_head_q;
  rq_entry_t  [NumPortLists-1:0] pl_head_d;
  head_info_t [NumPortLists-1:0] pl_info_q;
  head_info_t [NumPortLists-1:0] pl_info_d;
  class_t     [NumPortLists-1:0] pl_cls_q;
  class_t     [NumPortLists-1:0] pl_cls_d;
  rq_entry_t  [NumPortLists-1:0] pl_tail_q;
  rq_entry_t  [NumPortLists-1:0] pl_tail_d;
  logic                          fetch_valid_q;
  port_list_t                    fetch_list_q;

  logic                          ret_valid_q;
  logic                          ret_valid_d;
  front_t                        ret_front_q;
  defer_list_t                   load_ptr_q;

  // Deferral between its pop and its append
  logic                          app_valid_q;
  defer_list_t                   app_list_q;
  front_t                        app_front_q;

  // Returned grant of the cycle before
  logic                          ret_grant;
  logic                          rg_valid_q;
  port_t                         rg_port_q;
  dir_e                          rg_dir_q;
  logic                          rg_atomic_q;
  logic                          rg_stream_q;
  level_t                        rg_lines_q;

  logic       [NumPortLists-1:0] port_busy_q;
  logic       [NumPortLists-1:0] port_busy_d;
  logic       [NumPortLists-1:0] port_drain_q;
  logic       [NumPortLists-1:0] port_drain_d;
  logic       [NumPortLists-1:0] port_limited_q;
  logic       [NumPortLists-1:0] port_limited_d;
  logic                          refill_req_q;
  logic                          refill_req_d;
  logic                          peer_busy_q;

  // Peer lists
  logic                          peer_append;
  logic                          peer_direct;
  rq_entry_t                     peer_tail;
  logic                          stage_load;
  logic                          stage_move;
  logic                          stage_drop;
  logic                          stage_valid;
  logic                          staging;
  port_t                         staging_port;
  dir_e                          staging_dir;
  logic                          stage_moving;
  peer_t                         stage_peer;
  front_t                        stage_front;
  logic                          peer_refill_want;
  rq_entry_t                     peer_refill_entry;
  logic                          peer_refill_gnt;
  logic                          peer_refill_busy;
  logic                          peer_refill_ready;
  logic                          peer_busy;
  logic       [    NumPeers-1:0] peer_drains;
  logic       [  NumClasses-1:0] peer_front_held;

  assign ret_grant = grant_i.valid && (grant_i.kind == GrantReturn);

  // ---------------------------------------------------------------------------------------------
  // Port room
  // ---------------------------------------------------------------------------------------------

  // The tracker's levels miss our returned grant of the cycle before, so we take it off. A load
  // also takes off the class grant of the cycle before to the front's port, because the front
  // may have waited beside it in the staging register. The room comes late, so we add what those
  // grants took to the front's need instead of taking it off the room.
  taken_t [NumPorts-1:0] taken;
  taken_t [NumPorts-1:0] taken_load;
  logic class_grant;
  port_t class_grant_port;

  assign class_grant = class_grant_i.valid;
  assign class_grant_port = class_grant_i.port;

  always_comb begin
    taken_t by_return;
    taken_t by_class;
    by_return = taken_by(rg_dir_q, rg_atomic_q, rg_stream_q, rg_lines_q);
    by_class = taken_by(class_grant_i.dir, class_grant_i.atomic, class_grant_i.stream,
                        level_t'(class_grant_i.lines_m1) + 1'b1);
    for (int unsigned p = 0; p < NumPorts; p++) begin
      taken[p] = '0;
      if (rg_valid_q && rg_port_q == port_t'(p)) begin
        taken[p] = by_return;
      end
      taken_load[p] = taken[p];
      if (class_grant && class_grant_port == port_t'(p)) begin
        taken_load[p] = taken_sum(taken[p], by_class);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // List choice
  // ---------------------------------------------------------------------------------------------

  // A port list holds requests once its append is under way
  logic [NumPortLists-1:0] port_holds;
  logic defer_fire;
  port_list_t pop_port_list;
  defer_list_t defer_choice;

  always_comb begin
    for (int unsigned l = 0; l < NumPortLists; l++) begin
      port_holds[l] = pl_busy_q[l] ||
          (app_valid_q && app_list_q == defer_list_t'(l)) ||
          (stage_moving && port_list_index(stage_front.info.summary.port, stage_front.dir) ==
           port_list_t'(l));
    end
  end

  assign defer_fire = pop_fire_i && (pop_kind_i inside {GrantDefer, GrantDeferPort});
  assign pop_port_list = port_list_index(pop_info_i.summary.port, pop_dir_i);

  // A head whose peer is limited goes to a peer list, so that it waits for its peer there and
  // not in front of the other requests of its port. While its ID's youngest deferred request is
  // on the port list, the move of its staged front keeps it behind that list.
  logic pop_limited;

  assign pop_limited = peer_limits_on_i &&
      peer_limited_in(peer_limited_i, pop_info_i.summary.peer);

  always_comb begin
    if (choose_held_i && (is_peer_list(choose_list_i) || !pop_limited)) begin
      defer_choice = choose_list_i;
    end else if (!pop_limited && (port_holds[pop_port_list] || pop_kind_i == GrantDeferPort))
    begin
      defer_choice = defer_list_t'(pop_port_list);
    end else begin
      defer_choice = peer_list_index(pop_info_i.summary.peer);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      app_valid_q <= 1'b0;
    end else begin
      app_valid_q <= defer_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (defer_fire) begin
      app_list_q  <= defer_choice;
      app_front_q <= '{entry: pop_entry_i, info: pop_info_i, cls: pop_cls_i, dir: pop_dir_i};
    end
  end

  assign defer_rec_o      = app_valid_q;
  assign defer_rec_port_o = app_front_q.info.summary.port;
  assign defer_rec_id_o   = app_front_q.info.summary.id;
  assign defer_rec_dir_o  = app_front_q.dir;
  assign defer_rec_list_o = app_list_q;
  assign defer_rec_entry_o = app_front_q.entry;

  // ---------------------------------------------------------------------------------------------
  // Staged front of the peer lists
  // ---------------------------------------------------------------------------------------------

  // Checked in this order: a limited peer drops it back to its list, a busy port list or a port
  // that cannot take it moves it to the port list, and a limited class drops it. Limits count
  // only while peer limits are on, and not for a front whose class is due, which loads first.
  // The peer is the list's, because requests that their ID's order put on another peer's list
  // return with that list. A move appends in the next cycle, so it waits for a deferral's append
  // there, and for the class append pipeline when that has lost the slot of this cycle. It also
  // waits for a free peer refill register, so that its refill reads the link word before the
  // port list appends behind it.
  port_list_t stage_port_list;
  logic stage_limited;
  logic stage_peer_held;
  logic stage_class_held;
  logic stage_port_held;
  logic stage_takes;
  logic stage_takes_load;
  logic stage_free;
  logic stage_loadable;
  logic move_ok;

  assign stage_port_list = port_list_index(stage_front.info.summary.port, stage_front.dir);
  assign stage_limited = peer_limits_on_i && (peer_limited_in(peer_limited_i, stage_peer) ||
                                               class_limited_i[stage_front.cls]);
  assign stage_peer_held = peer_limits_on_i && peer_limited_in(peer_limited_i, stage_peer) &&
      !front_due_i[stage_front.cls];
  assign stage_class_held = peer_limits_on_i && class_limited_i[stage_front.cls] &&
      !front_due_i[stage_front.cls];
  assign stage_port_held = port_holds[stage_port_list];
  assign stage_takes = port_fits(stage_front.info, stage_front.dir,
                                 port_room_i[stage_front.info.summary.port],
                                 taken[stage_front.info.summary.port]);
  assign stage_takes_load = port_fits(stage_front.info, stage_front.dir,
                                      port_room_i[stage_front.info.summary.port],
                                      taken_load[stage_front.info.summary.port]);
  assign stage_free = stage_valid && !stage_moving && !peer_refill_busy;
  assign move_ok = !defer_fire && !(slot_taken_o && append_waiting_i);

  assign stage_drop = stage_valid && !stage_moving && (stage_peer_held ||
      (!stage_port_held && stage_takes && stage_class_held));
  assign stage_move = stage_free && peer_refill_ready && !stage_peer_held &&
      (stage_port_held || !stage_takes) && move_ok;
  assign stage_loadable = running_i && stage_free && !stage_port_held &&
      stage_takes_load && !stage_class_held;

  // ---------------------------------------------------------------------------------------------
  // Loads
  // ---------------------------------------------------------------------------------------------

  // Round robin over the 72 lists from the last one loaded, where the staged front stands for its
  // own list. The peer limits come late and need a wide select, so the pick is made without them
  // and a pick whose peer is limited loads nothing. The pointer still moves past it, so that the
  // next list gets its turn in the next cycle. A port list front holds only for its peer, and
  // not once its class is due or its peer has been free while it was the front (claimed).
  //
  // A stalling port's list does not hold its front for a limited peer while the peer's level is
  // at half its floor or above (not deep), because the list is the only place where the port's
  // requests can wait. Only one returned head is loaded at a time and the deep flag trails its
  // grant by three cycles, so these loads take the level at most two requests below that mark.
  //
  // While a front waits for its peer alone and the returned register holds nothing of its list,
  // the list passes: heads of its port and direction with nothing deferred are scheduled as if it
  // were empty. The scheduler sees the flag a cycle later, so a list is not loaded while its
  // registered flag is set. A class grant to the port is then never beside the load, and the
  // load's room check takes off the one of the cycle before.
  logic [NumPortLists-1:0] head_valid;
  logic [NumPortLists-1:0] load_req;
  logic [NumPortLists-1:0] front_peer_limited;
  logic [NumPortLists-1:0] stall_return;
  logic [NumPortLists-1:0] front_limited;
  logic [NumPortLists-1:0] front_peer_held;
  logic [NumPortLists-1:0] claim_q;
  logic [NumPortLists-1:0] claim_d;
  logic [NumPortLists-1:0] pass_q;
  logic [NumPortLists-1:0] pass_d;
  port_list_t ret_port_list;
  logic stage_due;
  logic pick_held;
  logic [NumPortLists-1:0] port_after;
  logic stage_req;
  logic stage_after;
  logic load;
  logic port_load;
  port_list_t load_list;
  defer_list_t load_index;
  logic load_single;
  front_t load_front;

  always_comb begin
    for (int unsigned l = 0; l < NumPortLists; l++) begin
      head_valid[l] = pl_busy_q[l] && !pl_pend_q[l] &&
          !(fetch_valid_q && fetch_list_q == port_list_t'(l));
      load_req[l] = running_i && !ret_valid_q && head_valid[l] && !pass_q[l] &&
          port_fits(pl_info_q[l], dir_of(port_list_t'(l)), port_room_i[port_of(port_list_t'(l))],
                    taken_load[port_of(port_list_t'(l))]);
      front_peer_limited[l] = peer_limits_on_i &&
          peer_limited_in(peer_limited_i, pl_info_q[l].summary.peer);
      stall_return[l] = port_stalling_i[l] &&
          !peer_limited_in(peer_deep_i, pl_info_q[l].summary.peer);
      front_limited[l] = front_peer_limited[l] && !stall_return[l];
      front_peer_held[l] = front_limited[l] && !front_due_i[pl_cls_q[l]] && !claim_q[l];
      port_after[l] = defer_list_t'(l) > load_ptr_q;
      pass_d[l] = head_valid[l] && front_peer_held[l] &&
          !(ret_valid_q && ret_port_list == port_list_t'(l));
    end
  end

  assign stage_req = stage_loadable && !ret_valid_q;
  assign stage_after = peer_list_index(stage_peer) > load_ptr_q;
  assign stage_due = stage_limited && front_due_i[stage_front.cls];

  // Both picks are made at once and only then chosen between, and the front is taken with the
  // one-hot pick, because the load check comes late
  logic [NumPortLists-1:0] load_onehot;
  logic [NumPortLists-1:0] single;
  logic stage_first;

  always_comb begin
    logic [NumPortLists-1:0] first_after;
    logic [NumPortLists-1:0] first_any;
    first_after = lowest_set(load_req & port_after);
    first_any = lowest_set(load_req);
    stage_first = stage_req && stage_after;
    if (stage_req && stage_due) begin
      load_onehot = '0;
    end else if ((load_req & port_after) != '0) begin
      load_onehot = first_after;
    end else if (stage_first) begin
      load_onehot = '0;
    end else begin
      load_onehot = first_any;
    end
  end

  logic port_pick;
  logic stage_pick;

  always_comb begin
    front_t port_front;
    load_list = '0;
    port_front = '0;
    for (int unsigned l = 0; l < NumPortLists; l++) begin
      front_t front;
      single[l] = pl_head_q[l] == pl_tail_q[l];
      front = '{entry: pl_head_q[l], info: pl_info_q[l], cls: pl_cls_q[l],
                dir: dir_of(port_list_t'(l))};
      load_list = load_list | (load_onehot[l] ? port_list_t'(l) : '0);
      port_front = port_front | (load_onehot[l] ? front : '0);
    end
    load_front = port_pick ? port_front : stage_front;
  end

  assign port_pick = load_onehot != '0;
  assign stage_pick = stage_req && !port_pick;
  assign pick_held = port_pick ? ((load_onehot & front_peer_held) != '0) : stage_peer_held;
  assign port_load = port_pick && !pick_held;
  assign stage_load = stage_pick && !pick_held;
  assign load = port_load || stage_load;
  assign load_index = stage_pick ? peer_list_index(stage_peer) : defer_list_t'(load_list);
  assign load_single = (load_onehot & single) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_ptr_q <= '0;
    end else if (port_pick || stage_pick) begin
      load_ptr_q <= load_index;
    end
  end

  // A claim is made only while peer limits are on and the peer itself is free, so a due class
  // releases one front as before. It ends with its front, which leaves only through a load.
  always_comb begin
    for (int unsigned l = 0; l < NumPortLists; l++) begin
      claim_d[l] = head_valid[l] && !(port_load && load_onehot[l]) &&
          (claim_q[l] || peer_limits_on_i &&
           !peer_limited_in(peer_limited_i, pl_info_q[l].summary.peer));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_q <= '0;
      pass_q  <= '0;
    end else begin
      claim_q <= claim_d;
      pass_q  <= pass_d;
    end
  end

  assign port_pass_o = pass_d;

  // ---------------------------------------------------------------------------------------------
  // Peer lists
  // ---------------------------------------------------------------------------------------------

  assign peer_append = app_valid_q && is_peer_list(app_list_q);

  tl_req_queue_peer u_peer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tail_rd_en_i    (defer_fire && is_peer_list(defer_choice)),
      .tail_rd_peer_i  (peer_of(defer_choice)),
      .append_i        (peer_append),
      .append_peer_i   (peer_of(app_list_q)),
      .append_front_i  (app_front_q),
      .append_direct_o (peer_direct),
      .append_tail_o   (peer_tail),
      .stage_load_i    (stage_load),
      .stage_move_i    (stage_move),
      .stage_drop_i    (stage_drop),
      .stage_valid_o   (stage_valid),
      .stage_moving_o  (stage_moving),
      .stage_peer_o    (stage_peer),
      .stage_front_o   (stage_front),
      .staging_o       (staging),
      .staging_port_o  (staging_port),
      .staging_dir_o   (staging_dir),
      .refill_want_o   (peer_refill_want),
      .refill_entry_o  (peer_refill_entry),
      .refill_gnt_i    (peer_refill_gnt),
      .link_rd_i       (link_rd_i),
      .peer_limited_i  (peer_limited_i),
      .peer_limits_on_i(peer_limits_on_i),
      .class_limited_i (class_limited_i),
      .front_due_i     (front_due_i),
      .load_ptr_i      (load_ptr_q),
      .list_drains_o   (peer_drains),
      .front_held_o    (peer_front_held),
      .refill_busy_o   (peer_refill_busy),
      .refill_ready_o  (peer_refill_ready),
      .busy_o          (peer_busy)
  );

  // ---------------------------------------------------------------------------------------------
  // Head refills
  // ---------------------------------------------------------------------------------------------

  // Refills read the link RAM in cycles in which the class lists do not. A peer list refill also
  // reads the tail RAM, which a pop may use, so it waits for a cycle without any class pop and
  // goes first then.
  logic refill_any;
  port_list_t refill_list;
  logic port_rd_en;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumPortLists-1:0] refill_gnt;
  /* verilator lint_on UNUSEDSIGNAL */

  assign peer_refill_gnt = peer_refill_want && !pop_fire_i;

  tl_rr_arb #(
      .N(NumPortLists)
  ) u_refill_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (pl_pend_q),
      .advance_i  (port_rd_en),
      .gnt_o      (refill_gnt),
      .gnt_valid_o(refill_any),
      .gnt_idx_o  (refill_list)
  );

  assign port_rd_en = refill_any && !class_rd_en_i && !peer_refill_gnt;
  assign defer_rd_en_o = port_rd_en || peer_refill_gnt;
  assign defer_rd_addr_o = peer_refill_gnt ? peer_refill_entry : pl_head_q[refill_list];

  // ---------------------------------------------------------------------------------------------
  // Port lists
  // ---------------------------------------------------------------------------------------------

  // A deferral to a port list and a move never append in one cycle
  logic port_append;
  port_list_t append_target;
  front_t append_front;
  logic append_direct;

  assign port_append = (app_valid_q && !is_peer_list(app_list_q)) || stage_moving;
  assign append_target = stage_moving ? stage_port_list : port_list_t'(app_list_q);
  assign append_front = stage_moving ? stage_front : app_front_q;

  // Appending to an empty list, or to one whose only entry is loaded now, writes its head
  assign append_direct = !pl_busy_q[append_target] ||
      (port_load && load_single && load_list == append_target);

  always_comb begin
    pl_busy_d = pl_busy_q;
    pl_pend_d = pl_pend_q;
    pl_head_d = pl_head_q;
    pl_info_d = pl_info_q;
    pl_cls_d = pl_cls_q;
    pl_tail_d = pl_tail_q;
    defer_wr_en_o = 1'b0;
    defer_wr_addr_o = peer_append ? peer_tail : pl_tail_q[append_target];
    defer_wr_link_o = peer_append ?
        '{next: app_front_q.entry, info: app_front_q.info, cls: app_front_q.cls,
          dir: app_front_q.dir} :
        '{next: append_front.entry, info: append_front.info, cls: append_front.cls,
          dir: append_front.dir};

    // Refill
    if (fetch_valid_q) begin
      pl_head_d[fetch_list_q] = link_rd_i.next;
      pl_info_d[fetch_list_q] = link_rd_i.info;
      pl_cls_d[fetch_list_q]  = link_rd_i.cls;
    end
    if (port_rd_en) begin
      pl_pend_d[refill_list] = 1'b0;
    end

    // Load
    if (port_load) begin
      if (load_single) begin
        pl_busy_d[load_list] = 1'b0;
      end else begin
        pl_pend_d[load_list] = 1'b1;
      end
    end

    // Append
    if (port_append) begin
      pl_tail_d[append_target] = append_front.entry;
      if (append_direct) begin
        pl_busy_d[append_target] = 1'b1;
        pl_head_d[append_target] = append_front.entry;
        pl_info_d[append_target] = append_front.info;
        pl_cls_d[append_target]  = append_front.cls;
      end else begin
        defer_wr_en_o = 1'b1;
      end
    end
    if (peer_append && !peer_direct) begin
      defer_wr_en_o = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pl_busy_q     <= '0;
      pl_pend_q     <= '0;
      fetch_valid_q <= 1'b0;
      fetch_list_q  <= '0;
    end else begin
      pl_busy_q     <= pl_busy_d;
      pl_pend_q     <= pl_pend_d;
      fetch_valid_q <= port_rd_en;
      fetch_list_q  <= refill_list;
    end
  end

  always_ff @(posedge clk_i) begin
    pl_head_q <= pl_head_d;
    pl_info_q <= pl_info_d;
    pl_cls_q  <= pl_cls_d;
    pl_tail_q <= pl_tail_d;
  end

  assign slot_taken_o = app_valid_q || stage_moving;

  // ---------------------------------------------------------------------------------------------
  // Returned-head register
  // ---------------------------------------------------------------------------------------------

  // Loaded only while empty, cleared by its grant
  assign ret_valid_d = load || (ret_valid_q && !ret_grant);
  assign ret_port_list = port_list_index(ret_front_q.info.summary.port, ret_front_q.dir);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_valid_q <= 1'b0;
      rg_valid_q  <= 1'b0;
    end else begin
      ret_valid_q <= ret_valid_d;
      rg_valid_q  <= ret_grant;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      ret_front_q <= load_front;
    end
    if (ret_grant) begin
      rg_port_q   <= ret_front_q.info.summary.port;
      rg_dir_q    <= ret_front_q.dir;
      rg_atomic_q <= ret_front_q.info.summary.atomic;
      rg_stream_q <= grant_i.stream;
      rg_lines_q  <= level_t'(ret_front_q.info.summary.lines_m1) + 1'b1;
    end
  end

  assign ret_head_o = '{
          head: head_of(ret_valid_q, ret_front_q.info),
          cls: ret_front_q.cls,
          dir: ret_front_q.dir
      };
  assign ret_entry_o = ret_front_q.entry;

  // Next state without a returned grant
  always_comb begin
    if (ret_valid_q) begin
      ret_if_kept_o = ret_head_o;
    end else begin
      ret_if_kept_o = '{
          head: head_of(load, load_front.info),
          cls: load_front.cls,
          dir: load_front.dir
      };
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Flags to the scheduler
  // ---------------------------------------------------------------------------------------------

  // Registered from the next state. While a list's next head is still on its way from the link
  // RAM, and in the cycle it arrives, it keeps the drain flag of its last front, so the RAM output
  // selects no limit flag. A staged front counts from its first cycle in the register, so no
  // class grant of its port comes beside its load, and the load takes the class grant of the
  // cycle before off the port's room.
  always_comb begin
    for (int unsigned l = 0; l < NumPortLists; l++) begin
      logic returned;
      logic staged;
      logic head_known;
      head_info_t front_info;
      class_t front_cls;
      logic front_limited_now;
      logic front_fits;
      returned = ret_valid_d &&
          ((load ? port_list_index(load_front.info.summary.port, load_front.dir) :
            ret_port_list) == port_list_t'(l));
      staged = (stage_valid && !stage_load && !stage_drop && !stage_moving &&
                stage_port_list == port_list_t'(l)) ||
          (staging && port_list_index(staging_port, staging_dir) == port_list_t'(l));
      head_known = pl_busy_d[l] && !pl_pend_d[l] &&
          !(port_rd_en && refill_list == port_list_t'(l)) &&
          !(fetch_valid_q && fetch_list_q == port_list_t'(l));
      if (port_append && append_direct && append_target == port_list_t'(l)) begin
        front_info = append_front.info;
        front_cls = append_front.cls;
      end else begin
        front_info = pl_info_q[l];
        front_cls = pl_cls_q[l];
      end
      front_limited_now = peer_limits_on_i &&
          !(port_stalling_i[l] && !peer_deep_i[front_info.summary.peer]) &&
          peer_limited_i[front_info.summary.peer] &&
          !front_due_i[front_cls] &&
          !(claim_q[l] && !(port_append && append_direct && append_target == port_list_t'(l)));
      front_fits = port_fits(front_info, dir_of(port_list_t'(l)),
                             port_room_i[port_of(port_list_t'(l))],
                             taken[port_of(port_list_t'(l))]) && !front_limited_now;
      port_busy_d[l] = pl_busy_d[l] || returned || staged;
      port_drain_d[l] = port_busy_d[l] &&
          (!pl_busy_d[l] || (head_known ? front_fits : port_drain_q[l]));
      port_limited_d[l] = pl_busy_d[l] &&
          (head_known ? front_limited_now : port_limited_q[l]);
    end
  end

  // The read port is free in the next cycle unless a class head is granted or deferred now, so
  // only then do we ask the scheduler to leave a cycle free
  assign refill_req_d = ((pl_pend_d != '0) || peer_refill_want || stage_load || stage_move) &&
      grant_pops_class(grant_i);

  // Classes with a list front that a limit holds, and a front loaded past its limits, which
  // restarts its class's count in the watchdog. A stalling list's front still counts as held,
  // since its port may have no room for it, and its load past the peer does not restart the
  // count.
  logic [NumClasses-1:0] front_held_d;
  logic [NumClasses-1:0] front_held_q;
  logic [NumClasses-1:0] front_taken_d;
  logic [NumClasses-1:0] front_taken_q;

  always_comb begin
    front_held_d = peer_front_held;
    for (int unsigned l = 0; l < NumPortLists; l++) begin
      if (head_valid[l] && front_peer_limited[l] && !claim_q[l]) begin
        front_held_d[pl_cls_q[l]] = 1'b1;
      end
    end
    front_taken_d = '0;
    front_taken_d[load_front.cls] = stage_load ? stage_limited :
        port_load && (load_onehot & front_limited & ~claim_q) != '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_busy_q   <= '0;
      port_drain_q  <= '0;
      port_limited_q <= '0;
      refill_req_q  <= 1'b0;
      peer_busy_q   <= 1'b0;
      front_held_q  <= '0;
      front_taken_q <= '0;
    end else begin
      port_busy_q   <= port_busy_d;
      port_drain_q  <= port_drain_d;
      port_limited_q <= port_limited_d;
      refill_req_q  <= refill_req_d;
      peer_busy_q   <= peer_busy;
      front_held_q  <= front_held_d;
      front_taken_q <= front_taken_d;
    end
  end

  assign port_busy_o    = port_busy_q;
  assign port_drain_o   = port_drain_q;
  assign port_limited_o = port_limited_q;
  assign refill_req_o   = refill_req_q;
  assign defer_status_o = '{port_busy: port_busy_q, returned: ret_valid_q, peer_busy: peer_busy_q};
  assign front_held_o   = front_held_q;
  assign front_taken_o  = front_taken_q;

  // A head whose ID's requests are on its own port list follows the port list rules in the
  // scheduler, so for the ID rule a port list always drains
  assign list_drains_o  = {peer_drains, {NumPortLists{1'b1}}};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Room after the grants the levels miss, for the checks
  port_room_t [NumPorts-1:0] room;
  port_room_t [NumPorts-1:0] room_load;

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      room[p] = port_room_i[p];
      if (rg_valid_q && rg_port_q == port_t'(p)) begin
        room[p] = room_after(port_room_i[p], rg_dir_q, rg_atomic_q, rg_stream_q, rg_lines_q);
      end
      room_load[p] = room[p];
      if (class_grant && class_grant_port == port_t'(p)) begin
        room_load[p] = room_after(room[p], class_grant_i.dir, class_grant_i.atomic,
                                  class_grant_i.stream, level_t'(class_grant_i.lines_m1) + 1'b1);
      end
    end
  end

  // Entries per port list
  int unsigned pl_count_q[NumPortLists];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < NumPortLists; l++) begin
        pl_count_q[l] <= 0;
      end
    end else begin
      for (int l = 0; l < NumPortLists; l++) begin
        pl_count_q[l] <= pl_count_q[l] + int'(port_append && append_target == port_list_t'(l)) -
            int'(port_load && load_list == port_list_t'(l));
      end
    end
  end

  // Fronts in the returned-head register
  int unsigned ret_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_count_q <= 0;
    end else begin
      ret_count_q <= ret_count_q + int'(load) - int'(ret_grant);
    end
  end

  for (genvar l = 0; l < NumPortLists; l++) begin : g_list_checks
    `TL_ASSERT(BusyMatchesCount_A, pl_busy_q[l] == (pl_count_q[l] != 0))
    `TL_ASSERT(SingleMatchesCount_A,
               pl_busy_q[l] && !pl_pend_q[l] &&
               !(fetch_valid_q && fetch_list_q == port_list_t'(l)) |->
               (pl_head_q[l] == pl_tail_q[l]) == (pl_count_q[l] == 1))
    `TL_ASSERT(OwnPort_A, head_valid[l] |-> pl_info_q[l].summary.port == port_of(port_list_t'(l)))
    `TL_ASSERT(PendNotFetch_A, !(pl_pend_q[l] && fetch_valid_q && fetch_list_q == port_list_t'(l)))
    `TL_ASSERT(PendBusy_A, pl_pend_q[l] |-> pl_busy_q[l])
  end

  `TL_ASSERT(AppendOwnPort_A, port_append |->
             port_of(append_target) == append_front.info.summary.port &&
             dir_of(append_target) == append_front.dir)
  `TL_ASSERT(OneAppend_A, !(app_valid_q && stage_moving))
  `TL_ASSERT(OneLinkRead_A, !(port_rd_en && peer_refill_gnt))
  `TL_ASSERT(LoadWhileEmpty_A, load |-> ret_count_q == 0)
  `TL_ASSERT(ReturnedMatchesCount_A, ret_valid_q == (ret_count_q != 0))
  `TL_ASSERT(ReturnedGrantValid_A, ret_grant |-> ret_valid_q)
  `TL_ASSERT(ReturnedGrantOwn_A,
             ret_grant |-> grant_i.cls == ret_front_q.cls && grant_i.dir == ret_front_q.dir)
  `TL_ASSERT(ReturnedStable_A, ret_valid_q && !ret_grant |=> ret_valid_q && $stable(ret_front_q))
  `TL_ASSERT(FetchReadOnce_A, defer_rd_en_o |-> !class_rd_en_i)

  // The load and move rules
  `TL_ASSERT(StageFitsRoom_A, stage_valid |->
             stage_takes == port_takes(stage_front.info, stage_front.dir,
                                       room[stage_front.info.summary.port]) &&
             stage_takes_load == port_takes(stage_front.info, stage_front.dir,
                                            room_load[stage_front.info.summary.port]))
  `TL_ASSERT(LoadFits_A, load |->
             port_takes(load_front.info, load_front.dir, room_load[load_front.info.summary.port]))
  `TL_ASSERT(LoadUnderLimits_A, stage_load && stage_limited |-> front_due_i[stage_front.cls])
  `TL_ASSERT(LoadPeerFree_A, port_load && peer_limits_on_i &&
             peer_limited_i[load_front.info.summary.peer] |->
             front_due_i[load_front.cls] || (load_onehot & (claim_q | stall_return)) != '0)
  `TL_ASSERT(LoadNotPassing_A, port_load |-> (load_onehot & pass_q) == '0)
  `TL_ASSERT(LoadStagedAlone_A, stage_load |-> pl_count_q[stage_port_list] == 0)
  `TL_ASSERT(PeerLimitsOff_A, stage_drop |-> peer_limits_on_i)
  `TL_ASSERT(MoveRule_A, stage_move |->
             port_holds[stage_port_list] || !port_takes(stage_front.info, stage_front.dir,
                                                        room[stage_front.info.summary.port]))
`endif

endmodule
