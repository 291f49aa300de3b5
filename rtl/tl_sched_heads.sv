// List heads as the scheduler sees them. For the list popped in the last cycle we show the
// entry behind its head, and we take the grant in flight off the tracker's fit flags and tag
// levels, for the class heads and the returned head alike. Each head then gets its age order,
// whether its own port, its peer or its ID holds it, and its eligibility, with room held back
// for an expired class, the DRR turn or the returned head. Each class names its candidate
// direction and whether its deficit covers it.

`include "tl_assert.svh"

module tl_sched_heads
  import tl_pkg::*;
  import tl_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input rq_head_t   [NumClasses-1:0][1:0] head_i,
    input rq_head_t   [NumClasses-1:0][1:0] head_next_i,
    input head_fit_t  [NumClasses-1:0][1:0] head_fit_i,
    input tags_free_t                       tags_free_i,
    input logic       [NumClasses-1:0]      wd_expired_i,
    input head_flags_t [NumClasses-1:0][1:0] head_flags_i,
    input head_flags_t [NumClasses-1:0][1:0] head_next_flags_i,
    input logic                             peer_limits_on_i,

    // Whether the grant in flight was returned does not matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input inflight_t inflight_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input deficit_t [NumClasses-1:0] deficit_i,
    input logic                      turn_valid_i,
    input class_t                    turn_cls_i,

    input logic         [NumPortLists-1:0] port_busy_i,
    input logic         [NumPortLists-1:0] port_drain_i,
    input logic         [NumPortLists-1:0] defer_sent_i,
    // Why a deferral in flight was made does not matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input sent_t        [             1:0] sent_heads_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [NumPortLists-1:0] port_stalling_i,
    // The returned head is granted without its port's caps, and its cost is charged elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input rq_head_t                        ret_head_i,
    input head_fit_t                       ret_fit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input dir_e                            ret_dir_i,

    output logic         [  NumClasses-1:0][             1:0] use_next_o,
    output rq_head_t     [  NumClasses-1:0][             1:0] head_o,
    output head_status_t [  NumClasses-1:0][             1:0] head_status_o,
    output logic         [  NumClasses-1:0][             1:0] head_stream_o,
    output logic         [2*NumClasses-1:0][2*NumClasses-1:0] ahead_of_o,
    output logic         [  NumClasses-1:0][             1:0] covers_o,
    output logic         [  NumClasses-1:0]                   turn_mask_o,
    output logic         [  NumClasses-1:0]                   backlogged_o,
    output logic         [  NumClasses-1:0][             1:0] head_eligible_o,
    output logic         [  NumClasses-1:0]                   eligible_o,
    output dir_e         [  NumClasses-1:0]                   pick_dir_o,
    output logic         [  NumClasses-1:0]                   pick_covered_o,

    output logic         [NumClasses-1:0][1:0] live_o,
    output logic         [NumClasses-1:0][1:0] port_busy_o,
    output logic         [NumClasses-1:0][1:0] cap_held_o,
    output logic         [NumClasses-1:0][1:0] id_held_o,
    output logic         [NumClasses-1:0][1:0] id_tied_o,
    output logic         [NumClasses-1:0][1:0] port_pass_o,
    output logic         [NumClasses-1:0][1:0] to_peer_o,
    output logic         [NumClasses-1:0][1:0] limit_held_o,
    output logic         [NumClasses-1:0][1:0] id_sent_o,
    output head_flags_t  [NumClasses-1:0][1:0] flags_o,
    output logic         [NumClasses-1:0]      active_o,
    output logic         [NumClasses-1:0]      class_held_o,
    output logic         [NumClasses-1:0]      class_stalled_o,
    output head_status_t                       ret_status_o,
    output logic                               ret_stream_o,
    output logic                               ret_eligible_o
);

  function automatic logic older(enq_seq_t first, enq_seq_t second);
    enq_seq_t diff;
    diff  = first - second;
    older = diff[EnqSeqWidth-1];
  endfunction

  // Flag e of a fit window. A grant in flight takes at most FitWindow - 1 lines.
  function automatic logic flag_at(logic [FitWindow-1:0] window, lines_t extra);
    flag_at = 1'b0;
    for (int unsigned e = 0; e < FitWindow; e++) begin
      if (extra == lines_t'(e)) begin
        flag_at = window[e];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Heads and status, corrected for the grant in flight
  // ---------------------------------------------------------------------------

  logic [NumClasses-1:0][NumDirs-1:0] use_next;
  rq_head_t [NumClasses-1:0][NumDirs-1:0] head;
  head_status_t [NumClasses-1:0][NumDirs-1:0] head_status;
  logic [NumClasses-1:0][NumDirs-1:0] head_stream;
  logic [NumClasses-1:0][NumDirs-1:0] live;
  logic [NumClasses-1:0][NumDirs-1:0] port_busy;
  logic [NumClasses-1:0][NumDirs-1:0] port_held;
  logic [NumClasses-1:0][NumDirs-1:0] port_stalling;
  logic [NumClasses-1:0][NumDirs-1:0] id_held;
  logic [NumClasses-1:0][NumDirs-1:0] id_tied;
  logic [NumClasses-1:0][NumDirs-1:0] port_pass;
  logic [NumClasses-1:0][NumDirs-1:0] id_sent;
  logic [NumClasses-1:0][NumDirs-1:0] limit_held;
  logic [NumClasses-1:0][NumDirs-1:0] cap_held;
  head_flags_t [NumClasses-1:0][NumDirs-1:0] flags;
  logic inflight_read;
  logic inflight_write;
  logic inflight_shared;
  logic inflight_stream;

  // Everything but the port and ID compares is driven from the in-flight register, so the flags
  // only pass through the last few selects
  assign inflight_read   = inflight_i.valid && inflight_i.dir == DirRead;
  assign inflight_write  = inflight_i.valid && inflight_i.dir == DirWrite;
  assign inflight_shared = inflight_read && !inflight_i.stream;
  assign inflight_stream = inflight_i.valid && inflight_i.stream;

  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      for (int unsigned dir = 0; dir < NumDirs; dir++) begin
        head_fit_t fit;
        logic port_match;
        logic same_id;
        logic stream_ok;
        logic shared_ok;
        logic cap_ok;
        logic write_cap_ok;
        logic oldest;
        logic sent_head;
        logic sent_next;
        logic port_free;
        logic candidate;
        logic [NumPortLists-1:0] list_open;
        logic [$clog2(NumPortLists)-1:0] list;

        // The list popped at the end of this cycle shows the entry behind its head
        use_next[cls][dir] = inflight_i.pop && inflight_i.cls == class_t'(cls) &&
            inflight_i.dir == dir_e'(dir);
        head[cls][dir] = use_next[cls][dir] ? head_next_i[cls][dir] : head_i[cls][dir];

        list = use_next[cls][dir] ? {head_next_i[cls][dir].port, 1'(dir)} :
            {head_i[cls][dir].port, 1'(dir)};

        // Our deferrals that the flags do not show yet hold back later heads of their ID
        sent_head = 1'b0;
        sent_next = 1'b0;
        for (int unsigned stage = 0; stage < 2; stage++) begin
          sent_head |= sent_heads_i[stage].valid && sent_heads_i[stage].dir == dir_e'(dir) &&
              head_i[cls][dir].port == sent_heads_i[stage].port &&
              head_i[cls][dir].id == sent_heads_i[stage].id;
          sent_next |= sent_heads_i[stage].valid && sent_heads_i[stage].dir == dir_e'(dir) &&
              head_next_i[cls][dir].port == sent_heads_i[stage].port &&
              head_next_i[cls][dir].id == sent_heads_i[stage].id;
        end
        id_sent[cls][dir] = use_next[cls][dir] ? sent_next : sent_head;

        // Head flags, decoded beside the port list lookup. A waiting head is neither granted
        // nor deferred. A head to a limited peer is granted only on the watchdog level.
        flags[cls][dir] = use_next[cls][dir] ? head_next_flags_i[cls][dir] :
            head_flags_i[cls][dir];
        id_tied[cls][dir] = flags[cls][dir].id_waits || flags[cls][dir].id_deferred ||
            id_sent[cls][dir];

        // A head whose port list is busy or drains waits for the list and is not scheduled,
        // unless the list passes and the head's ID has nothing deferred. The pass flag leaves
        // out our deferrals in flight, so they are checked here.
        port_pass[cls][dir] = flags[cls][dir].port_pass && !id_sent[cls][dir];
        port_busy[cls][dir] = head[cls][dir].valid && (port_busy_i[list] || defer_sent_i[list]) &&
            !port_drain_i[list] && !port_pass[cls][dir];
        // The pass goes into every list's term ahead of the select by the head's port, which
        // arrives late. A deferral in flight of the head's ID holds it through id_held.
        for (int unsigned other = 0; other < NumPortLists; other++) begin
          list_open[other] = !port_busy_i[other] && !defer_sent_i[other] &&
              !port_drain_i[other] || flags[cls][dir].port_pass;
        end
        port_free = head[cls][dir].valid && list_open[list];
        id_held[cls][dir] = port_free && !flags[cls][dir].id_waits &&
            (flags[cls][dir].id_deferred || id_sent[cls][dir]);
        candidate = port_free && !flags[cls][dir].id_waits && !id_held[cls][dir];
        limit_held[cls][dir] = candidate && peer_limits_on_i && flags[cls][dir].peer_limited;
        live[cls][dir] = candidate && !(limit_held[cls][dir] && !wd_expired_i[cls]);
        port_stalling[cls][dir] = port_stalling_i[list];

        fit = head_fit_i[cls][dir];
        // Compared for the head and the entry behind it, so that only a select driven from
        // the in-flight register follows the input
        port_match = use_next[cls][dir] ? head_next_i[cls][dir].port == inflight_i.port :
            head_i[cls][dir].port == inflight_i.port;
        same_id = inflight_read && (use_next[cls][dir] ?
            head_next_i[cls][dir].port == inflight_i.port &&
            head_next_i[cls][dir].id == inflight_i.id :
            head_i[cls][dir].port == inflight_i.port && head_i[cls][dir].id == inflight_i.id);
        stream_ok = (inflight_stream && port_match) ? flag_at(fit.stream, inflight_i.lines) :
            fit.stream[0];
        shared_ok = inflight_shared ? flag_at(fit.shared, inflight_i.lines) : fit.shared[0];
        cap_ok = (inflight_shared && port_match) ? flag_at(fit.cap, inflight_i.lines) : fit.cap[0];
        write_cap_ok = (inflight_write && port_match) ? fit.cap[1] : fit.cap[0];
        oldest = fit.idle && !same_id;

        if (dir_e'(dir) == DirRead) begin
          head_status[cls][dir].tag_ok = inflight_read ? tags_free_i.read_two :
              tags_free_i.read_one;
          head_stream[cls][dir] = oldest && stream_ok;
          head_status[cls][dir].room_ok = head_stream[cls][dir] || (shared_ok && cap_ok);
          head_status[cls][dir].shared_room = !head_stream[cls][dir];
          cap_held[cls][dir] = candidate && !head_stream[cls][dir] && !cap_ok;
        end else begin
          head_status[cls][dir].tag_ok = inflight_write ? tags_free_i.write_two :
              tags_free_i.write_one;
          head_stream[cls][dir] = head[cls][dir].atomic;
          head_status[cls][dir].room_ok = write_cap_ok && (!head[cls][dir].atomic || stream_ok);
          head_status[cls][dir].shared_room = 1'b0;
          cap_held[cls][dir] = candidate && !write_cap_ok;
        end

        port_held[cls][dir] = cap_held[cls][dir] && live[cls][dir];
      end
    end
  end

  // The returned head is never popped by a class grant. It gets the same corrections but is
  // granted on the block-wide flags alone, because its port's caps were checked at its load.
  head_status_t ret_status;
  logic ret_stream;

  always_comb begin
    logic port_match;
    logic same_id;
    logic stream_ok;
    logic shared_ok;

    port_match = ret_head_i.port == inflight_i.port;
    same_id = inflight_read && port_match && ret_head_i.id == inflight_i.id;
    stream_ok = (inflight_stream && port_match) ? flag_at(ret_fit_i.stream, inflight_i.lines) :
        ret_fit_i.stream[0];
    shared_ok = inflight_shared ? flag_at(ret_fit_i.shared, inflight_i.lines) :
        ret_fit_i.shared[0];

    if (ret_dir_i == DirRead) begin
      ret_status.tag_ok = inflight_read ? tags_free_i.read_two : tags_free_i.read_one;
      ret_stream = ret_fit_i.idle && !same_id && stream_ok;
      ret_status.room_ok = ret_stream || shared_ok;
      ret_status.shared_room = !ret_stream;
    end else begin
      ret_status.tag_ok = inflight_write ? tags_free_i.write_two : tags_free_i.write_one;
      ret_stream = ret_head_i.atomic;
      ret_status.room_ok = !ret_head_i.atomic || stream_ok;
      ret_status.shared_room = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Head ages
  // ---------------------------------------------------------------------------

  // ahead_of[h][k] says head h is older than head k, with h = 2 * class + dir. Equal
  // sequence numbers never meet among live entries, and the lower index wins them.
  logic [NumHeads-1:0][NumHeads-1:0] ahead_of;

  always_comb begin
    ahead_of = '0;
    for (int unsigned first = 0; first < NumHeads; first++) begin
      for (int unsigned second = first + 1; second < NumHeads; second++) begin
        ahead_of[first][second] = !older(head[second/NumDirs][second%NumDirs].seq,
                                         head[first/NumDirs][first%NumDirs].seq);
        ahead_of[second][first] = !ahead_of[first][second];
      end
    end
  end

  // The same within each class, for each pair of heads that the grant in flight can leave
  class_mask_t class_write_older;

  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      logic both_shown;
      logic read_behind;
      logic write_behind;
      both_shown = older(head_i[cls][DirWrite].seq, head_i[cls][DirRead].seq);
      read_behind = older(head_i[cls][DirWrite].seq, head_next_i[cls][DirRead].seq);
      write_behind = older(head_next_i[cls][DirWrite].seq, head_i[cls][DirRead].seq);
      if (use_next[cls][DirRead]) begin
        class_write_older[cls] = read_behind;
      end else if (use_next[cls][DirWrite]) begin
        class_write_older[cls] = write_behind;
      end else begin
        class_write_older[cls] = both_shown;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Eligibility and the reservation for expired classes and the DRR turn
  // ---------------------------------------------------------------------------

  logic [NumClasses-1:0][NumDirs-1:0] covers;
  class_mask_t turn_mask;

  // The turn is registered, so in the cycle after the grant that used up its deficit it is
  // still set. It only holds resources while the deficit covers a valid head of the class.
  logic turn_live;

  always_comb begin
    turn_live = 1'b0;
    for (int unsigned dir = 0; dir < NumDirs; dir++) begin
      turn_live |= live[turn_cls_i][dir] && covers[turn_cls_i][dir];
    end
  end

  assign turn_mask = (turn_valid_i && turn_live) ? class_mask_t'(1) << turn_cls_i : '0;

  logic [NumClasses-1:0][NumDirs-1:0] head_ok;
  class_mask_t backlogged;
  class_mask_t active;
  class_mask_t waiting;
  class_mask_t room_hold;
  logic [NumClasses-1:0][NumDirs-1:0] port_hold;
  logic ret_ok;
  logic ret_hold;

  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      for (int unsigned dir = 0; dir < NumDirs; dir++) begin
        head_ok[cls][dir] = live[cls][dir] && head_status[cls][dir].tag_ok &&
            head_status[cls][dir].room_ok;
      end
      backlogged[cls] = head[cls][DirRead].valid || head[cls][DirWrite].valid;
      active[cls] = live[cls] != '0;
      waiting[cls] = (wd_expired_i[cls] || turn_mask[cls]) && active[cls] && head_ok[cls] == '0;
      room_hold[cls] = 1'b0;
      for (int unsigned dir = 0; dir < NumDirs; dir++) begin
        room_hold[cls] |= waiting[cls] && live[cls][dir] && !port_held[cls][dir] &&
            !head_status[cls][dir].room_ok;
        port_hold[cls][dir] = waiting[cls] && port_held[cls][dir];
      end
    end

    ret_ok = ret_head_i.valid && ret_status.tag_ok && ret_status.room_ok;
    ret_hold = ret_head_i.valid && !ret_status.room_ok;
  end

  // Head pairs of one direction and port, compared from the head registers ahead of the holds
  logic [NumClasses-1:0][NumDirs-1:0][NumClasses-1:0] same_port;

  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      for (int unsigned dir = 0; dir < NumDirs; dir++) begin
        for (int unsigned other = 0; other < NumClasses; other++) begin
          same_port[cls][dir][other] = other != cls && head[other][dir].port == head[cls][dir].port;
        end
      end
    end
  end

  // A class may not take response buffer room that an expired class, the class whose DRR turn
  // it is or the returned head waits for. Tags need no hold of their own: every head of one
  // direction reads the same tag level, so while a waiting head lacks a tag no other head of
  // that direction has one either. A head that its own port holds keeps its port's cap room
  // and write tags only from the other heads of that port and direction.
  logic [NumClasses-1:0][NumDirs-1:0] head_eligible;
  logic [NumClasses-1:0][NumDirs-1:0] port_blocked;
  logic ret_eligible;

  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      class_mask_t others;
      logic room_blocked;
      others = ~(class_mask_t'(1) << cls);
      room_blocked = (room_hold & others) != '0 || ret_hold;
      for (int unsigned dir = 0; dir < NumDirs; dir++) begin
        logic takes_cap;
        takes_cap = dir_e'(dir) == DirWrite || head_status[cls][dir].shared_room;
        port_blocked[cls][dir] = 1'b0;
        for (int unsigned other = 0; other < NumClasses; other++) begin
          port_blocked[cls][dir] |= same_port[cls][dir][other] && port_hold[other][dir];
        end
        port_blocked[cls][dir] &= head_ok[cls][dir] && takes_cap;
        head_eligible[cls][dir] = head_ok[cls][dir] && !port_blocked[cls][dir] &&
            !(room_blocked && head_status[cls][dir].shared_room);
      end
    end
    ret_eligible = ret_ok && !(room_hold != '0 && ret_status.shared_room);
  end

  // ---------------------------------------------------------------------------
  // Candidate per class
  // ---------------------------------------------------------------------------

  // The older head goes when both can; a class with no eligible head still names its
  // older head, whose cost decides whether the class gets a quantum at round end.
  dir_e [NumClasses-1:0] pick_dir;
  class_mask_t eligible;

  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      logic write_older;
      write_older   = class_write_older[cls];
      eligible[cls] = head_eligible[cls] != '0;
      if (head_eligible[cls] == '1) begin
        pick_dir[cls] = write_older ? DirWrite : DirRead;
      end else if (head_eligible[cls][DirWrite]) begin
        pick_dir[cls] = DirWrite;
      end else if (head_eligible[cls][DirRead]) begin
        pick_dir[cls] = DirRead;
      end else if (live[cls][DirWrite] && (!live[cls][DirRead] || write_older)) begin
        pick_dir[cls] = DirWrite;
      end else begin
        pick_dir[cls] = DirRead;
      end
    end
  end

  // Deficit against both heads, so the compare does not wait for the pick. Like the age of a
  // class's two heads above, each compare is made for the head and for the entry behind it, and
  // the grant in flight only selects, which keeps the head select off the front of the path.
  class_mask_t pick_covered;

  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      for (int unsigned dir = 0; dir < NumDirs; dir++) begin
        covers[cls][dir] = use_next[cls][dir] ?
            deficit_i[cls] >= deficit_t'(head_next_i[cls][dir].cost) :
            deficit_i[cls] >= deficit_t'(head_i[cls][dir].cost);
      end
      pick_covered[cls] = covers[cls][pick_dir[cls]];
    end
  end

  // A class whose candidate waits for its own port, either at its cap or behind the hold of
  // another class on that port. While the port drains, such a class keeps the DRR round open
  // like any class short of a tag or room. Once the port is stalling it no longer does, so
  // the round of the other ports can end.
  class_mask_t class_held;
  class_mask_t class_stalled;

  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      logic held;
      held = port_held[cls][pick_dir[cls]] || port_blocked[cls][pick_dir[cls]];
      class_held[cls] = !eligible[cls] && held;
      class_stalled[cls] = !eligible[cls] && held && port_stalling[cls][pick_dir[cls]];
    end
  end

  // Outputs
  assign use_next_o      = use_next;
  assign head_o          = head;
  assign head_status_o   = head_status;
  assign head_stream_o   = head_stream;
  assign ahead_of_o      = ahead_of;
  assign covers_o        = covers;
  assign turn_mask_o     = turn_mask;
  assign backlogged_o    = backlogged;
  assign head_eligible_o = head_eligible;
  assign eligible_o      = eligible;
  assign pick_dir_o      = pick_dir;
  assign pick_covered_o  = pick_covered;
  assign live_o          = live;
  assign port_busy_o     = port_busy;
  assign cap_held_o      = cap_held;
  assign id_held_o       = id_held;
  assign id_tied_o       = id_tied;
  assign port_pass_o     = port_pass;
  assign limit_held_o    = limit_held;
  assign id_sent_o       = id_sent;
  assign flags_o         = flags;

  // A deferral of a head whose peer is limited goes to a peer list, whatever its kind
  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      for (int unsigned dir = 0; dir < NumDirs; dir++) begin
        to_peer_o[cls][dir] = peer_limits_on_i && flags[cls][dir].peer_limited;
      end
    end
  end
  assign active_o        = active;
  assign class_held_o    = class_held;
  assign class_stalled_o = class_stalled;
  assign ret_status_o    = ret_status;
  assign ret_stream_o    = ret_stream;
  assign ret_eligible_o  = ret_eligible;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  for (genvar cls = 0; cls < NumClasses; cls++) begin : gen_class_assert
    `TL_ASSERT(HeadCostInBlock_A,
               head[cls][DirRead].valid |-> head[cls][DirRead].cost <= cost_t'(BlockBytes))
    `TL_ASSERT(WriteCostInBlock_A,
               head[cls][DirWrite].valid |-> head[cls][DirWrite].cost <= cost_t'(BlockBytes))
  end

endmodule
