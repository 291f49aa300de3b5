// QoS scheduler. Each cycle the grant slot goes to at most one request: a class whose watchdog
// expired first, then the returned head, then a deferral of a head for its port, its peer or
// its ID, then a class holding min-rate tokens, then deficit round robin among the classes under
// their rate cap and congestion limit. Strict-priority mode runs the round robin inside the
// lowest busy group, and FIFO mode grants the oldest head. Every input comes from a register,
// and we take our own grant of the last cycle off the heads and the tracker's fit flags
// ourselves, so one list can be granted in every cycle.

`include "tl_assert.svh"

module tl_sched
  import tl_pkg::*;
  import tl_sched_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  cfg_sched_t  cfg_i,
    output logic        cfg_applied_o,
    input  cfg_defer_t  cfg_defer_i,
    input  logic        link_active_i,
    input  link_width_e link_width_i,

    input rq_head_t   [NumClasses-1:0][1:0] head_i,
    input rq_head_t   [NumClasses-1:0][1:0] head_next_i,
    input head_fit_t  [NumClasses-1:0][1:0] head_fit_i,
    input tags_free_t                       tags_free_i,
    input logic       [           1:0]      trk_ready_i,
    input logic       [NumClasses-1:0]      wd_expired_i,
    input rate_t      [NumClasses-1:0]      cc_rate_i,
    input cc_mode_e                         cc_mode_i,
    input head_flags_t [NumClasses-1:0][1:0] head_flags_i,
    input head_flags_t [NumClasses-1:0][1:0] head_next_flags_i,

    input rq_ret_head_t                    ret_head_i,
    input head_fit_t                       ret_fit_i,
    input logic         [NumPortLists-1:0] port_busy_i,
    input logic         [NumPortLists-1:0] port_drain_i,
    input logic         [NumPortLists-1:0] port_limited_i,
    input logic         [NumPortLists-1:0] port_take_i,
    input logic                            defer_ok_i,
    input logic                            refill_req_i,

    output grant_t                         grant_o,
    output sched_status_t                  status_o,
    output logic          [NumClasses-1:0] class_limited_o,
    output logic                           peer_limits_on_o,
    output logic        [NumPortLists-1:0] port_stalling_o
);

  // Reset values of the active configuration: one block per round, a group per class, no
  // rate limits
  localparam logic [QuantumWidth-1:0] ResetQuantum = QuantumWidth'(BlockBytes >> QuantumUnitShift);

  // Classes of the lowest group that holds a candidate. The group compares come from
  // registers, so only two reductions per class sit behind the candidates.
  function automatic class_mask_t lowest_group(class_mask_t candidates,
                                               class_mask_t [NumClasses-1:0] lower,
                                               class_mask_t [NumClasses-1:0] same);
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      lowest_group[cls] = (candidates & lower[cls]) == '0 && (candidates & same[cls]) != '0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Active configuration and shadow apply
  // ---------------------------------------------------------------------------

  sched_mode_e mode_q;
  logic [NumClasses-1:0][QuantumWidth-1:0] quantum_q;
  group_t [NumClasses-1:0] group_q;
  rate_t [NumClasses-1:0] min_rate_q;
  rate_t [NumClasses-1:0] max_rate_q;
  logic applied_q;

  logic round_end;
  logic boundary;
  logic apply;

  // The register block drops update in the cycle after our pulse, so we ignore it there.
  assign apply = cfg_i.update && boundary && !applied_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q    <= SchedDrr;
      quantum_q <= {NumClasses{ResetQuantum}};
      for (int unsigned cls = 0; cls < NumClasses; cls++) begin
        group_q[cls] <= group_t'(cls);
      end
      min_rate_q <= '0;
      max_rate_q <= {NumClasses{rate_t'(RateOne)}};
      applied_q  <= 1'b0;
    end else begin
      applied_q <= apply;
      if (apply) begin
        mode_q     <= cfg_i.mode;
        quantum_q  <= cfg_i.quantum;
        group_q    <= cfg_i.group;
        min_rate_q <= cfg_i.min_rate;
        max_rate_q <= cfg_i.max_rate;
      end
    end
  end

  assign cfg_applied_o = applied_q;

  // Peer limits for the request queue. The register follows a new mode a cycle late, and we
  // mask it in that cycle ourselves because FIFO mode never defers for a peer.
  logic peer_limits_on_q;
  logic limits_on;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_limits_on_q <= 1'b0;
    end else begin
      peer_limits_on_q <= cc_mode_i == CcPeer && mode_q != SchedFifo;
    end
  end

  assign peer_limits_on_o = peer_limits_on_q;
  assign limits_on = peer_limits_on_q && mode_q != SchedFifo;

  // Per class, the classes of a lower group and of its own group
  class_mask_t [NumClasses-1:0] lower_groups;
  class_mask_t [NumClasses-1:0] same_group;

  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      for (int unsigned other = 0; other < NumClasses; other++) begin
        lower_groups[cls][other] = group_q[other] < group_q[cls];
        same_group[cls][other]   = group_q[other] == group_q[cls];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rate buckets
  // ---------------------------------------------------------------------------

  class_mask_t min_tokens;
  class_mask_t under_max;
  class_mask_t under_cc;
  // The valid bit and the sequence number of the granted head serve only the checks
  /* verilator lint_off UNUSEDSIGNAL */
  rq_head_t grant_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic charge_valid;

  assign charge_valid = grant_sends(grant_o);

  tl_sched_rates u_rates (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .link_width_i  (link_width_i),
      .min_rate_i    (min_rate_q),
      .max_rate_i    (max_rate_q),
      .cc_rate_i     (cc_rate_i),
      .charge_valid_i(charge_valid),
      .charge_cls_i  (grant_o.cls),
      .charge_bytes_i(grant_head.cost),
      .min_tokens_o  (min_tokens),
      .under_max_o   (under_max),
      .under_cc_o    (under_cc)
  );

  // ---------------------------------------------------------------------------
  // Heads, eligibility and candidate per class
  // ---------------------------------------------------------------------------

  inflight_t inflight_q;
  logic trk_ready;

  assign trk_ready = inflight_q.valid ? trk_ready_i[1] : trk_ready_i[0];

  deficit_t [NumClasses-1:0] deficit;
  logic turn_valid;
  class_t turn_cls;

  logic [NumClasses-1:0][NumDirs-1:0] use_next;
  rq_head_t [NumClasses-1:0][NumDirs-1:0] head;
  head_status_t [NumClasses-1:0][NumDirs-1:0] head_status;
  logic [NumClasses-1:0][NumDirs-1:0] head_stream;
  logic [NumHeads-1:0][NumHeads-1:0] ahead_of;
  logic [NumClasses-1:0][NumDirs-1:0] covers;
  class_mask_t turn_mask;
  class_mask_t backlogged;
  logic [NumClasses-1:0][NumDirs-1:0] head_eligible;
  class_mask_t eligible;
  dir_e [NumClasses-1:0] pick_dir;
  class_mask_t pick_covered;
  logic [NumClasses-1:0][NumDirs-1:0] live;
  logic [NumClasses-1:0][NumDirs-1:0] head_busy;
  logic [NumClasses-1:0][NumDirs-1:0] cap_held;
  class_mask_t active;
  class_mask_t class_held;
  class_mask_t class_stalled;
  logic [NumPortLists-1:0] defer_sent;
  sent_t [1:0] sent_heads;
  logic [NumClasses-1:0][NumDirs-1:0] id_held;
  logic [NumClasses-1:0][NumDirs-1:0] id_tied;
  logic [NumClasses-1:0][NumDirs-1:0] port_pass;
  logic [NumClasses-1:0][NumDirs-1:0] to_peer;
  logic [NumClasses-1:0][NumDirs-1:0] limit_held;
  logic [NumClasses-1:0][NumDirs-1:0] id_sent;
  head_flags_t [NumClasses-1:0][NumDirs-1:0] flags;
  logic [NumPortLists-1:0] port_stalling;
  /* verilator lint_off UNUSEDSIGNAL */
  head_status_t ret_status;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ret_stream;
  logic ret_eligible;

  tl_sched_heads u_heads (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .head_i           (head_i),
      .head_next_i      (head_next_i),
      .head_fit_i       (head_fit_i),
      .tags_free_i      (tags_free_i),
      .wd_expired_i     (wd_expired_i),
      .head_flags_i     (head_flags_i),
      .head_next_flags_i(head_next_flags_i),
      .peer_limits_on_i (limits_on),
      .inflight_i       (inflight_q),
      .deficit_i        (deficit),
      .turn_valid_i     (turn_valid),
      .turn_cls_i       (turn_cls),
      .port_busy_i      (port_busy_i),
      .port_drain_i     (port_drain_i),
      .defer_sent_i     (defer_sent),
      .sent_heads_i     (sent_heads),
      .port_stalling_i  (port_stalling),
      .ret_head_i       (ret_head_i.head),
      .ret_dir_i        (ret_head_i.dir),
      .ret_fit_i        (ret_fit_i),
      .use_next_o       (use_next),
      .head_o           (head),
      .head_status_o    (head_status),
      .head_stream_o    (head_stream),
      .ahead_of_o       (ahead_of),
      .covers_o         (covers),
      .turn_mask_o      (turn_mask),
      .backlogged_o     (backlogged),
      .head_eligible_o  (head_eligible),
      .eligible_o       (eligible),
      .pick_dir_o       (pick_dir),
      .pick_covered_o   (pick_covered),
      .live_o           (live),
      .port_busy_o      (head_busy),
      .cap_held_o       (cap_held),
      .id_held_o        (id_held),
      .id_tied_o        (id_tied),
      .port_pass_o      (port_pass),
      .to_peer_o        (to_peer),
      .limit_held_o     (limit_held),
      .id_sent_o        (id_sent),
      .flags_o          (flags),
      .active_o         (active),
      .class_held_o     (class_held),
      .class_stalled_o  (class_stalled),
      .ret_status_o     (ret_status),
      .ret_stream_o     (ret_stream),
      .ret_eligible_o   (ret_eligible)
  );

  logic strict_mode;
  logic fifo_mode;
  class_mask_t contender;
  class_mask_t drr_scope;
  class_mask_t watchdog_req;
  class_mask_t min_rate_req;
  class_mask_t drr_req;

  assign strict_mode = mode_q == SchedStrict;
  assign fifo_mode   = mode_q == SchedFifo;
  assign contender   = eligible & under_max & under_cc;

  always_comb begin
    watchdog_req = wd_expired_i & eligible;
    if (strict_mode) begin
      watchdog_req = watchdog_req & lowest_group(watchdog_req, lower_groups, same_group);
    end

    min_rate_req = fifo_mode ? '0 : min_tokens & contender;

    drr_scope = strict_mode ? lowest_group(contender, lower_groups, same_group) : '1;
    drr_req = fifo_mode ? '0 : contender & pick_covered & drr_scope;
  end

  // ---------------------------------------------------------------------------
  // Returned head and deferrals
  // ---------------------------------------------------------------------------

  // The returned head needs the link and the tracker, a deferral neither. A refill request of
  // the request queue stops class grants and deferrals, but not the returned head, which pops
  // no class list.
  logic can_link;
  logic can_grant;
  logic watchdog_go;
  logic ret_go;
  logic defer_go;
  logic defer_for_port;
  logic [NumClasses-1:0][NumDirs-1:0] defer_port_heads;
  logic side_go;
  logic [NumClasses-1:0][NumDirs-1:0] deferrable;
  class_t defer_cls;
  dir_e defer_dir;
  rq_head_t defer_head;

  assign can_link = link_active_i && trk_ready;
  assign can_grant = can_link && !refill_req_i;
  assign watchdog_go = can_grant && watchdog_req != '0;
  assign ret_go = can_link && ret_eligible && !watchdog_go;
  assign side_go = ret_go || defer_go;

  tl_sched_defer u_defer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_defer_i),
      .fifo_mode_i    (fifo_mode),
      .strict_mode_i  (strict_mode),
      .lower_groups_i (lower_groups),
      .same_group_i   (same_group),
      .wd_expired_i   (wd_expired_i),
      .eligible_i     (eligible),
      .class_held_i   (class_held),
      .covers_i       (covers),
      .drr_scope_i    (drr_scope),
      .live_i         (live),
      .ahead_of_i     (ahead_of),
      .head_i         (head),
      .cap_held_i     (cap_held),
      .head_busy_i    (head_busy),
      .id_held_i      (id_held),
      .id_tied_i      (id_tied),
      .port_pass_i    (port_pass),
      .to_peer_i      (to_peer),
      .limit_held_i   (limit_held),
      .port_busy_i    (port_busy_i),
      .port_drain_i   (port_drain_i),
      .port_limited_i (port_limited_i),
      .port_take_i    (port_take_i),
      .defer_ok_i     (defer_ok_i),
      .refill_req_i   (refill_req_i),
      .slot_taken_i   (watchdog_go || ret_go),
      .under_max_i    (under_max),
      .under_cc_i     (under_cc),
      .deferrable_o   (deferrable),
      .go_o           (defer_go),
      .for_port_o     (defer_port_heads),
      .go_port_o      (defer_for_port),
      .cls_o          (defer_cls),
      .dir_o          (defer_dir),
      .head_o         (defer_head),
      .sent_o         (defer_sent),
      .sent_heads_o   (sent_heads),
      .stalling_o     (port_stalling),
      .class_limited_o(class_limited_o)
  );

  assign port_stalling_o = port_stalling;

  // ---------------------------------------------------------------------------
  // Round end
  // ---------------------------------------------------------------------------

  logic update_pending;
  logic round_idle;
  logic round_grant_on;
  class_mask_t round_req;
  logic [NumClasses-1:0][NumDirs-1:0] refill_covers;
  cost_t [NumClasses-1:0][NumDirs-1:0] head_cost;
  cost_t [NumClasses-1:0][NumDirs-1:0] next_cost;

  assign update_pending = cfg_i.update && !applied_q;
  assign round_idle = can_grant && !side_go && !fifo_mode && watchdog_req == '0 &&
      min_rate_req == '0 && drr_req == '0;

  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      for (int unsigned dir = 0; dir < NumDirs; dir++) begin
        head_cost[cls][dir] = head_i[cls][dir].cost;
        next_cost[cls][dir] = head_next_i[cls][dir].cost;
      end
    end
  end

  assign round_grant_on = round_end && !update_pending;

  assign boundary = round_end || backlogged == '0 || !link_active_i || fifo_mode;

  // ---------------------------------------------------------------------------
  // Grant
  // ---------------------------------------------------------------------------

  // The returned head and the deferral are known early, so they only pass the last select
  grant_t side_grant;
  rq_head_t side_head;

  always_comb begin
    side_grant.valid = 1'b1;
    side_grant.kind = ret_go ? GrantReturn : defer_for_port ? GrantDeferPort : GrantDefer;
    side_grant.cls = ret_go ? ret_head_i.cls : defer_cls;
    side_grant.dir = ret_go ? ret_head_i.dir : defer_dir;
    side_grant.stream = ret_go && ret_stream;
    side_head = ret_go ? ret_head_i.head : defer_head;
  end

  grant_level_e level;
  logic head_grant;
  class_mask_t grant_onehot;

  tl_sched_grant u_grant (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fifo_mode_i     (fifo_mode),
      .can_grant_i     (can_grant),
      .head_i          (head),
      .head_eligible_i (head_eligible),
      .head_stream_i   (head_stream),
      .ahead_of_i      (ahead_of),
      .pick_dir_i      (pick_dir),
      .watchdog_req_i  (watchdog_req),
      .min_rate_req_i  (min_rate_req),
      .drr_req_i       (drr_req),
      .round_req_i     (round_req),
      .round_grant_on_i(round_grant_on),
      .turn_valid_i    (turn_valid),
      .turn_cls_i      (turn_cls),
      .ret_go_i        (ret_go),
      .defer_go_i      (defer_go),
      .side_go_i       (side_go),
      .side_grant_i    (side_grant),
      .side_head_i     (side_head),
      .grant_o         (grant_o),
      .grant_head_o    (grant_head),
      .head_grant_o    (head_grant),
      .grant_onehot_o  (grant_onehot),
      .level_o         (level)
  );

  // The granted head is kept for the corrections of the next cycle, the status and the buckets
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q.valid  <= head_grant || ret_go;
      inflight_q.pop    <= head_grant || defer_go;
      inflight_q.ret    <= ret_go;
      inflight_q.cls    <= grant_o.cls;
      inflight_q.dir    <= grant_o.dir;
      inflight_q.stream <= grant_o.stream;
      inflight_q.port   <= grant_head.port;
      inflight_q.id     <= grant_head.id;
      inflight_q.lines  <= grant_o.dir == DirWrite ? lines_t'(1) :
          lines_t'(grant_head.lines_m1) + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Deficits and DRR turn
  // ---------------------------------------------------------------------------

  tl_sched_drr u_drr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .quantum_i      (quantum_q),
      .quantum_shadow_i(cfg_i.quantum),
      .apply_i        (apply),
      .fifo_mode_i    (fifo_mode),
      .use_next_i     (use_next),
      .head_cost_i    (head_cost),
      .next_cost_i    (next_cost),
      .covers_i       (covers),
      .pick_dir_i     (pick_dir),
      .pick_covered_i (pick_covered),
      .backlogged_i   (backlogged),
      .active_i       (active),
      .eligible_i     (eligible),
      .class_held_i   (class_held),
      .class_stalled_i(class_stalled),
      .turn_mask_i    (turn_mask),
      .under_max_i    (under_max),
      .under_cc_i     (under_cc),
      .drr_scope_i    (drr_scope),
      .contender_i    (contender),
      .round_idle_i   (round_idle),
      .head_grant_i   (head_grant),
      .grant_onehot_i (grant_onehot),
      .ret_go_i       (ret_go),
      .ret_cls_i      (ret_head_i.cls),
      .ret_cost_i     (ret_head_i.head.cost),
      .defer_go_i     (defer_go),
      .defer_cls_i    (defer_cls),
      .deficit_o      (deficit),
      .round_end_o    (round_end),
      .round_req_o    (round_req),
      .refill_covers_o(refill_covers),
      .turn_valid_o   (turn_valid),
      .turn_cls_o     (turn_cls)
  );

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_o <= '0;
    end else begin
      status_o.valid <= grant_sends(grant_o);
      status_o.defer <= grant_defers(grant_o);
      status_o.cls   <= grant_o.cls;
      status_o.dir   <= grant_o.dir;
      status_o.peer  <= grant_head.peer;
      status_o.bytes <= grant_head.cost;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  logic class_grant_out;
  logic [$clog2(NumPortLists)-1:0] grant_list;

  assign class_grant_out = grant_o.valid && grant_o.kind == GrantHead;
  assign grant_list = {grant_head.port, 1'(grant_o.dir)};

  `TL_ASSERT_KNOWN(GrantValidKnown_A, grant_o.valid)
  `TL_ASSERT(GrantNeedsLink_A,
             grant_sends(grant_o) |-> link_active_i && trk_ready)
  `TL_ASSERT(GrantHeadValid_A, grant_o.valid |-> grant_head.valid)
  `TL_ASSERT(GrantHeadTaken_A, class_grant_out |->
             head_status[grant_o.cls][grant_o.dir].tag_ok &&
             head_status[grant_o.cls][grant_o.dir].room_ok)
  `TL_ASSERT(GrantStreamHome_A,
             class_grant_out |-> grant_o.stream == head_stream[grant_o.cls][grant_o.dir])
  `TL_ASSERT(GrantNotBusyPort_A, class_grant_out |->
             !head_busy[grant_o.cls][grant_o.dir] && live[grant_o.cls][grant_o.dir])
  `TL_ASSERT(RefillNoPop_A,
             refill_req_i |-> !grant_pops_class(grant_o))
  `TL_ASSERT(DeferDeferrable_A, grant_defers(grant_o) |->
             deferrable[grant_o.cls][grant_o.dir] && defer_ok_i)
  `TL_ASSERT(DeferPortKind_A, grant_defers(grant_o) |->
             (grant_o.kind == GrantDeferPort) == defer_port_heads[grant_o.cls][grant_o.dir])
  `TL_ASSERT(GrantNoIdHold_A, class_grant_out |-> !flags[grant_o.cls][grant_o.dir].id_deferred &&
             !flags[grant_o.cls][grant_o.dir].id_waits && !id_sent[grant_o.cls][grant_o.dir])
  `TL_ASSERT(GrantNoLimitedPeer_A, class_grant_out && peer_limits_on_o &&
             level inside {LevelMinRate, LevelDrr} |->
             !flags[grant_o.cls][grant_o.dir].peer_limited)
  `TL_ASSERT(PeerDeferLimited_A, grant_o.valid && grant_o.kind == GrantDefer &&
             !id_held[grant_o.cls][grant_o.dir] |->
             peer_limits_on_o && flags[grant_o.cls][grant_o.dir].peer_limited)
  // The request queue clears the returned head at the end of its grant cycle. A head still
  // shown in the next cycle would be corrected for its own grant in flight and granted twice.
  `TL_ASSERT(ReturnedClearedAfterGrant_A, inflight_q.ret |-> !ret_head_i.head.valid)
  `TL_ASSERT(ReturnFits_A, grant_o.valid && grant_o.kind == GrantReturn |->
             ret_head_i.head.valid && ret_status.tag_ok && ret_status.room_ok)
  `TL_ASSERT(DrrGrantCovered_A,
             grant_o.valid && level == LevelDrr |-> covers[grant_o.cls][grant_o.dir] ||
             (round_end && refill_covers[grant_o.cls][grant_o.dir]))
  `TL_ASSERT(ApplyOnBoundary_A, cfg_applied_o |-> $past(boundary))
  `TL_ASSERT(RoundEndApplyNoGrant_A, round_end && apply |-> !grant_o.valid)
  `TL_ASSERT(RoundEndGrant_A, round_end && !update_pending && round_req != '0 |-> grant_o.valid)

  // Checked on the request queue's own flags, apart from the corrected heads
  `TL_ASSERT(GrantNotBusyList_A, class_grant_out |->
             !port_busy_i[grant_list] || port_drain_i[grant_list] ||
             port_pass[grant_o.cls][grant_o.dir])

endmodule
