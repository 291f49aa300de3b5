// Deferral of class list heads to their port lists. Each port and direction has a stall age that
// grows while its port holds a due head, or up to PORT_WAIT while its busy list cannot return its
// front, and shrinks while the port takes responses. A head held by its port, or waiting for a
// busy list that does not drain, is deferrable once that age reaches PORT_WAIT, a head waiting
// for a busy list once its class has expired, and a head whose ID has deferred requests at once
// while the list's front waits for its peer. Heads with nothing deferred pass such a list. A head
// that must go behind deferred requests of its ID, or whose peer is limited, is deferrable as
// well. We pick one deferrable head per cycle round robin, and we keep our own deferrals of the
// two cycles before the request queue's flags show them.

`include "tl_assert.svh"

module tl_sched_defer
  import tl_pkg::*;
  import tl_sched_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input cfg_defer_t cfg_i,
    input logic       fifo_mode_i,
    input logic       strict_mode_i,

    input logic [NumClasses-1:0][NumClasses-1:0] lower_groups_i,
    input logic [NumClasses-1:0][NumClasses-1:0] same_group_i,
    input logic [NumClasses-1:0]                 wd_expired_i,
    input logic [NumClasses-1:0]                 eligible_i,
    input logic [NumClasses-1:0]                 class_held_i,
    input logic [NumClasses-1:0][1:0]            covers_i,
    input logic [NumClasses-1:0]                 drr_scope_i,
    input logic [NumClasses-1:0][1:0]            live_i,
    input logic [2*NumClasses-1:0][2*NumClasses-1:0] ahead_of_i,

    input rq_head_t [  NumClasses-1:0][1:0] head_i,
    input logic     [  NumClasses-1:0][1:0] cap_held_i,
    input logic     [  NumClasses-1:0][1:0] head_busy_i,
    input logic     [  NumClasses-1:0][1:0] id_held_i,
    input logic     [  NumClasses-1:0][1:0] id_tied_i,
    input logic     [  NumClasses-1:0][1:0] port_pass_i,
    input logic     [  NumClasses-1:0][1:0] to_peer_i,
    input logic     [  NumClasses-1:0][1:0] limit_held_i,
    input logic     [NumPortLists-1:0]      port_busy_i,
    input logic     [NumPortLists-1:0]      port_drain_i,
    input logic     [NumPortLists-1:0]      port_limited_i,
    input logic     [NumPortLists-1:0]      port_take_i,

    input logic                  defer_ok_i,
    input logic                  refill_req_i,
    input logic                  slot_taken_i,
    input logic [NumClasses-1:0] under_max_i,
    input logic [NumClasses-1:0] under_cc_i,

    output logic     [NumClasses-1:0][1:0] deferrable_o,
    output logic     [NumClasses-1:0][1:0] for_port_o,
    output logic                           go_o,
    output logic                           go_port_o,
    output class_t                         cls_o,
    output dir_e                           dir_o,
    output rq_head_t                       head_o,
    output logic     [NumPortLists-1:0]    sent_o,
    output sent_t    [             1:0]    sent_heads_o,
    output logic     [NumPortLists-1:0]    stalling_o,
    output logic     [  NumClasses-1:0]    class_limited_o
);

  function automatic head_mask_t lowest_one(head_mask_t mask);
    for (int unsigned index = 0; index < NumHeads; index++) begin
      lowest_one[index] = mask[index] && (mask & ((head_mask_t'(1) << index) - 1'b1)) == '0;
    end
  endfunction

  function automatic head_mask_t above_winner(head_mask_t onehot);
    for (int unsigned index = 0; index < NumHeads; index++) begin
      above_winner[index] = (onehot & ((head_mask_t'(1) << index) - 1'b1)) != '0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Heads whose class is due
  // ---------------------------------------------------------------------------

  // A head is due when its class would be served but for the head: the class is expired, or it
  // is in scope, under its limits and its deficit covers the head, or in FIFO mode the head is
  // the oldest live head. In strict priority the scope counts classes held by their port as
  // well, or a held class of the lowest group would leave the scope to a higher group and never
  // count. Such a class is outside the DRR scope, whose round ends give it no quantum, so there
  // we leave its deficit out.
  //
  // A head to a limited peer that its port holds is due whatever its class, and it is not
  // deferred for its peer, so its port keeps ageing. At PORT_WAIT it is deferred for its port,
  // and the request queue still puts it on its peer's list while the peer is limited, so the
  // port list can stay empty through the first part of a stall.
  //
  // While no class is eligible and under its limits, no DRR round ends, so a class short of
  // deficit is never refilled. We then take its held head as due as well, or ports that all stall
  // at once would stop ageing and wait for the watchdog while holding up every class.
  class_mask_t limits_ok;
  class_mask_t wait_scope;
  head_mask_t oldest_live;
  logic no_contender;
  logic [NumClasses-1:0][NumDirs-1:0] due;

  assign limits_ok = under_max_i & under_cc_i;
  assign no_contender = (eligible_i & limits_ok) == '0;

  always_comb begin
    class_mask_t pending;
    pending = limits_ok & (eligible_i | class_held_i);
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      wait_scope[cls] = !strict_mode_i ||
          ((pending & lower_groups_i[cls]) == '0 && (pending & same_group_i[cls]) != '0);
    end

    for (int unsigned index = 0; index < NumHeads; index++) begin
      oldest_live[index] = live_i[index/NumDirs][index%NumDirs];
      for (int unsigned other = 0; other < NumHeads; other++) begin
        if (other != index && live_i[other/NumDirs][other%NumDirs] && !ahead_of_i[index][other])
        begin
          oldest_live[index] = 1'b0;
        end
      end
    end

    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      for (int unsigned dir = 0; dir < NumDirs; dir++) begin
        due[cls][dir] = wd_expired_i[cls] || limit_held_i[cls][dir] ||
            (fifo_mode_i ? oldest_live[NumDirs*cls+dir] :
            wait_scope[cls] && limits_ok[cls] &&
            (covers_i[cls][dir] || !drr_scope_i[cls] || no_contender));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stall ages
  // ---------------------------------------------------------------------------

  // An age rises by one in a cycle in which its port holds a due head, and falls by TakeDrop in
  // a cycle in which the port took a response. A port that takes a response in at least one
  // cycle of every eight never ages, however long its heads sit at its caps. A busy list that
  // cannot return its front raises the age as well, but only up to PORT_WAIT, so the first
  // responses that the port takes after a stall bring it below PORT_WAIT again and the port's
  // new heads wait for the list, which then only shrinks. The age restarts when the port list
  // empties after a busy spell. We mask the registered flags in that cycle, or the first head
  // after the drain would be deferred on the old age.
  //
  // A port whose age reached a quarter of PORT_WAIT counts as stalling, and its held classes
  // no longer keep the DRR round from ending. Both flags are registered from the next age, so
  // the grant path only sees a flag.
  localparam int unsigned TakeDrop = 8;

  logic [NumPortLists-1:0] sent;
  logic [NumPortLists-1:0] list_busy;
  logic [NumPortLists-1:0] busy_q;
  logic [NumPortLists-1:0] stalled;
  logic [NumPortLists-1:0] restart;
  logic [NumPortLists-1:0] reached;
  logic [NumPortLists-1:0] reached_q;
  logic [NumPortLists-1:0] reached_d;
  logic [NumPortLists-1:0] stalling_q;
  logic [NumPortLists-1:0] stalling_d;
  cycles_t [NumPortLists-1:0] age_q;
  cycles_t [NumPortLists-1:0] age_d;

  assign list_busy = port_busy_i | sent;
  assign restart = busy_q & ~list_busy;
  assign reached = reached_q & ~restart;

  always_comb begin
    stalled = port_busy_i & ~port_drain_i & ~port_limited_i & ~reached_q;
    for (int unsigned index = 0; index < NumHeads; index++) begin
      int unsigned cls;
      int unsigned dir;
      cls = index / NumDirs;
      dir = index % NumDirs;
      if (cap_held_i[cls][dir] && due[cls][dir]) begin
        stalled[NumDirs*int'(head_i[cls][dir].port)+dir] = 1'b1;
      end
    end

    for (int unsigned list = 0; list < NumPortLists; list++) begin
      cycles_t risen;
      risen = age_q[list] + cycles_t'(stalled[list] && age_q[list] != '1);
      if (restart[list]) begin
        age_d[list] = '0;
      end else if (port_take_i[list]) begin
        age_d[list] = risen > cycles_t'(TakeDrop) ? risen - cycles_t'(TakeDrop) : '0;
      end else begin
        age_d[list] = risen;
      end
      reached_d[list] = age_d[list] >= cfg_i.port_wait;
      stalling_d[list] = age_d[list] >= cfg_i.port_wait >> 2;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q      <= '0;
      reached_q  <= '0;
      stalling_q <= '0;
      busy_q     <= '0;
    end else begin
      age_q      <= age_d;
      reached_q  <= reached_d;
      stalling_q <= stalling_d;
      busy_q     <= list_busy;
    end
  end

  // ---------------------------------------------------------------------------
  // Deferrable heads and the round robin
  // ---------------------------------------------------------------------------

  head_mask_t deferrable;
  head_mask_t for_port;
  head_mask_t for_peer;
  head_mask_t above_q;
  head_mask_t onehot;
  logic go;

  always_comb begin
    // An expired class's head that waits for its port list, draining or not, goes behind it, so
    // that the class gets its next head within its threshold. A head that passes its list is
    // scheduled as any other.
    for (int unsigned index = 0; index < NumHeads; index++) begin
      int unsigned cls;
      int unsigned dir;
      logic [$clog2(NumPortLists)-1:0] list;
      cls = index / NumDirs;
      dir = index % NumDirs;
      list = {head_i[cls][dir].port, 1'(dir)};
      for_port[index] = ((cap_held_i[cls][dir] || head_busy_i[cls][dir]) && reached[list]) ||
          (head_busy_i[cls][dir] && id_tied_i[cls][dir] && port_limited_i[list]) ||
          (head_i[cls][dir].valid && list_busy[list] && wd_expired_i[cls] &&
           !port_pass_i[cls][dir]);
      for_peer[index] = limit_held_i[cls][dir] && !cap_held_i[cls][dir];
      deferrable[index] = for_port[index] || id_held_i[cls][dir] || for_peer[index];
    end
    onehot = (deferrable & above_q) != '0 ? lowest_one(deferrable & above_q) :
        lowest_one(deferrable);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '0;
    end else if (go) begin
      above_q <= above_winner(onehot);
    end
  end

  always_comb begin
    cls_o  = '0;
    dir_o  = DirRead;
    head_o = '0;
    for (int unsigned index = 0; index < NumHeads; index++) begin
      cls_o |= onehot[index] ? class_t'(index / NumDirs) : '0;
      dir_o = dir_e'(dir_o | (onehot[index] && index % NumDirs == 1));
      head_o |= onehot[index] ? head_i[index/NumDirs][index%NumDirs] : '0;
    end
  end

  // A deferral needs the append slot and no refill, and watchdog and returned grants go first
  assign go = defer_ok_i && !refill_req_i && !slot_taken_i && deferrable != '0;
  assign deferrable_o = deferrable;
  assign go_o = go;
  assign for_port_o = for_port;
  assign go_port_o = (onehot & for_port) != '0;

  // ---------------------------------------------------------------------------
  // Deferrals in flight and class limits
  // ---------------------------------------------------------------------------

  // The request queue appends a deferral two cycles after its grant and shows it in its flags
  // from the cycle after that. Until then we mark the port list busy ourselves for a deferral
  // made for its port, and hold back heads of the deferred head's port, direction and ID. A
  // head whose peer is limited goes to a peer list even when deferred for its port, so it marks
  // nothing, or the list would look emptied and restart the port's age.
  sent_t [1:0] sent_q;
  logic [NumClasses-1:0] class_limited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q          <= '0;
      class_limited_q <= '0;
    end else begin
      sent_q[0].valid    <= go;
      sent_q[0].for_port <= go && go_port_o && (onehot & to_peer_i) == '0;
      sent_q[0].port     <= head_o.port;
      sent_q[0].dir      <= dir_o;
      sent_q[0].id       <= head_o.id;
      sent_q[1]          <= sent_q[0];
      class_limited_q    <= fifo_mode_i ? '0 : ~(under_max_i & under_cc_i);
    end
  end

  always_comb begin
    sent = '0;
    for (int unsigned stage = 0; stage < 2; stage++) begin
      if (sent_q[stage].for_port) begin
        sent[{sent_q[stage].port, sent_q[stage].dir}] = 1'b1;
      end
    end
  end

  assign sent_o = sent;
  assign sent_heads_o = sent_q;
  assign stalling_o = stalling_q & ~restart;
  assign class_limited_o = class_limited_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `TL_ASSERT(DeferHeadValid_A, go |-> head_o.valid)
  `TL_ASSERT(DeferOneHot_A, $onehot0(onehot))
  `TL_ASSERT(DeferOnlyDeferrable_A, (onehot & ~deferrable) == '0)
  `TL_ASSERT(DeferWhenDeferrable_A, (onehot != '0) == (deferrable != '0))
  `TL_ASSERT(DeferPortReason_A, go && go_port_o |->
             reached[NumDirs*int'(head_o.port)+int'(dir_o)] ||
             list_busy[NumDirs*int'(head_o.port)+int'(dir_o)])
  `TL_ASSERT(DeferForReason_A, go && !go_port_o |-> (onehot & (id_held_i | for_peer)) != '0)
  for (genvar list = 0; list < NumPortLists; list++) begin : gen_list_assert
    `TL_ASSERT(AgeRestart_A, restart[list] |=> age_q[list] == '0 && !reached_q[list] ||
               cfg_i.port_wait == '0)
    `TL_ASSERT(StallingBeforeReached_A, reached_q[list] |-> stalling_q[list])
    `TL_ASSERT(AgeStep_A, age_q[list] != '1 |=> age_q[list] <= $past(age_q[list]) + 1'b1)
  end

endmodule
