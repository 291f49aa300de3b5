// Deferral of class list heads to their port lists. Each of the sixteen list heads has a
// PORT_WAIT count of the cycles in which its own port held it while its class was due, and a
// head is deferrable once the count reaches PORT_WAIT or while its port list is busy and not
// draining. We pick one deferrable head per cycle round robin, and we keep our own deferral for
// the cycle before the request queue's busy flags show it.

`include "tl_assert.svh"

module tl_sched_defer
  import tl_pkg::*;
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

    input rq_head_t [NumClasses-1:0][1:0] head_i,
    input logic     [NumClasses-1:0][1:0] use_next_i,
    input logic                           inflight_defer_i,
    input port_t                          inflight_port_i,
    input logic     [NumClasses-1:0][1:0] port_held_i,
    input logic     [NumClasses-1:0][1:0] head_busy_i,

    input logic   defer_go_i,
    input logic   [NumClasses-1:0] under_max_i,
    input logic   [NumClasses-1:0] under_cc_i,

    output logic     [NumClasses-1:0][1:0] deferrable_o,
    output logic                           found_o,
    output class_t                         cls_o,
    output dir_e                           dir_o,
    output rq_head_t                       head_o,
    output logic     [NumPortLists-1:0]    sent_o,
    output logic     [  NumClasses-1:0]    class_limited_o
);

  localparam int unsigned NumDirs = 2;
  localparam int unsigned NumHeads = NumDirs * NumClasses;

  typedef logic [NumHeads-1:0] head_mask_t;
  typedef logic [NumClasses-1:0] class_mask_t;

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
  class_mask_t limits_ok;
  class_mask_t wait_scope;
  head_mask_t oldest_live;
  logic [NumClasses-1:0][NumDirs-1:0] due;

  assign limits_ok = under_max_i & under_cc_i;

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
        due[cls][dir] = wd_expired_i[cls] || (fifo_mode_i ? oldest_live[NumDirs*cls+dir] :
            wait_scope[cls] && limits_ok[cls] && (covers_i[cls][dir] || !drr_scope_i[cls]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PORT_WAIT counts
  // ---------------------------------------------------------------------------

  // A count goes on across a grant when the next head is of the same port and the granted head
  // was held for at least PORT_WAIT/16 counted cycles. A port whose heads go quickly drains, and
  // without that restart a busy port would add up the short waits of its heads to PORT_WAIT. The
  // count also restarts when the list empties, when the next head belongs to another port, and
  // after a deferral, whose port list then carries the wait.
  localparam int unsigned QuickShift = 4;
  localparam int unsigned HeadCountWidth = CycleCountWidth - QuickShift;

  typedef logic [HeadCountWidth-1:0] head_count_t;

  cycles_t [NumHeads-1:0] count_q;
  cycles_t [NumHeads-1:0] count_d;
  head_count_t [NumHeads-1:0] head_count_q;
  head_count_t [NumHeads-1:0] head_count_d;
  head_mask_t reached_q;
  head_mask_t reached_d;
  head_mask_t quick_q;
  head_mask_t quick_d;
  head_mask_t restart;
  head_mask_t reached;
  head_count_t quick_limit;

  assign quick_limit = head_count_t'(cfg_i.port_wait >> QuickShift);

  always_comb begin
    for (int unsigned index = 0; index < NumHeads; index++) begin
      int unsigned cls;
      int unsigned dir;
      logic counting;
      cls = index / NumDirs;
      dir = index % NumDirs;
      counting = port_held_i[cls][dir] && due[cls][dir];

      restart[index] = !head_i[cls][dir].valid || (use_next_i[cls][dir] &&
          (inflight_defer_i || quick_q[index] || head_i[cls][dir].port != inflight_port_i));
      reached[index] = reached_q[index] && !restart[index];

      count_d[index] = count_q[index];
      if (restart[index]) begin
        count_d[index] = '0;
      end else if (counting && count_q[index] != '1) begin
        count_d[index] = count_q[index] + 1'b1;
      end
      reached_d[index] = count_d[index] >= cfg_i.port_wait;

      // Counted cycles of the head alone, which start over with every pop
      head_count_d[index] = head_count_q[index];
      if (!head_i[cls][dir].valid || use_next_i[cls][dir]) begin
        head_count_d[index] = '0;
      end else if (counting && head_count_q[index] != '1) begin
        head_count_d[index] = head_count_q[index] + 1'b1;
      end
      quick_d[index] = head_count_d[index] < quick_limit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q      <= '0;
      head_count_q <= '0;
      reached_q    <= '0;
      quick_q      <= '1;
    end else begin
      count_q      <= count_d;
      head_count_q <= head_count_d;
      reached_q    <= reached_d;
      quick_q      <= quick_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Deferrable heads and the round robin
  // ---------------------------------------------------------------------------

  head_mask_t deferrable;
  head_mask_t above_q;
  head_mask_t onehot;

  always_comb begin
    for (int unsigned index = 0; index < NumHeads; index++) begin
      deferrable[index] = head_busy_i[index/NumDirs][index%NumDirs] ||
          (reached[index] && port_held_i[index/NumDirs][index%NumDirs]);
    end
    onehot = (deferrable & above_q) != '0 ? lowest_one(deferrable & above_q) :
        lowest_one(deferrable);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '0;
    end else if (defer_go_i) begin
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

  assign deferrable_o = deferrable;
  assign found_o = deferrable != '0;

  // ---------------------------------------------------------------------------
  // Deferral in flight and class limits
  // ---------------------------------------------------------------------------

  // The request queue appends a deferral in the next cycle and shows it as busy in the one
  // after, so for that one cycle we mark the port list busy ourselves.
  logic [NumPortLists-1:0] sent_q;
  logic [NumClasses-1:0] class_limited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q          <= '0;
      class_limited_q <= '0;
    end else begin
      sent_q <= '0;
      if (defer_go_i) begin
        sent_q[{head_o.port, dir_o}] <= 1'b1;
      end
      class_limited_q <= fifo_mode_i ? '0 : ~(under_max_i & under_cc_i);
    end
  end

  assign sent_o = sent_q;
  assign class_limited_o = class_limited_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `TL_ASSERT(DeferOnlyFound_A, defer_go_i |-> found_o)
  `TL_ASSERT(DeferHeadValid_A, defer_go_i |-> head_o.valid)
  `TL_ASSERT(DeferOneHot_A, $onehot0(onehot))

endmodule
