// Port deferral lists and the returned-head register. A deferred class head joins the list of
// its port and direction in the cycle of its class pop, linked through the class lists' link RAM,
// with each list's head and tail in flip-flops. An empty register takes the front of a list whose
// port can take it and whose class is not limited, round robin over the eight lists, and the
// list's next head is read from the link RAM in a later cycle that has no class pop read.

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

    // Deferral popping its class head now
    input logic       defer_i,
    input rq_entry_t  defer_entry_i,
    input head_info_t defer_info_i,
    input list_t      defer_list_i,

    // Port levels and class limits
    input port_room_t [  NumPorts-1:0] port_room_i,
    input logic       [NumClasses-1:0] class_limited_i,

    // Link RAM
    output logic      port_wr_en_o,
    output rq_entry_t port_wr_addr_o,
    output link_t     port_wr_link_o,
    output logic      port_rd_en_o,
    output rq_entry_t port_rd_addr_o,
    input  logic      class_rd_en_i,
    input  link_t     link_rd_i,

    // Returned head
    output rq_ret_head_t ret_head_o,
    output rq_ret_head_t ret_if_kept_o,
    output rq_entry_t    ret_entry_o,

    output logic          [NumPortLists-1:0] port_busy_o,
    output logic          [NumPortLists-1:0] port_drain_o,
    output logic                             refill_req_o,
    output defer_status_t                    defer_status_o
);

  typedef logic [RoomLevelWidth-1:0] level_t;

  function automatic level_t level_less(level_t level, level_t lines);
    return (level > lines) ? level - lines : '0;
  endfunction

  function automatic port_t port_of(port_list_t list);
    return port_t'(list >> 1);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic dir_e dir_of(port_list_t list);
    return dir_e'(list[0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Whether a port can take a list front
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic port_takes(head_info_t info, dir_e dir, port_room_t room);
    level_t lines;
    lines = level_t'(info.summary.lines_m1) + 1'b1;
    if (dir == DirRead) begin
      return lines <= room.cap_lines;
    end
    return room.write_tag && (!info.summary.atomic || room.stream_lines != '0);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------

  // A head loaded away waits for its refill read (pend), then for the RAM output (fetch)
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
  rq_entry_t                     ret_entry_q;
  head_info_t                    ret_info_q;
  class_t                        ret_cls_q;
  port_list_t                    ret_list_q;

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
  logic                          refill_req_q;
  logic                          refill_req_d;

  assign ret_grant = grant_i.valid && (grant_i.kind == GrantReturn);

  // ---------------------------------------------------------------------------------------------
  // Port room
  // ---------------------------------------------------------------------------------------------

  // The tracker's levels miss our returned grant of the cycle before, so we take it off here

  port_room_t [NumPorts-1:0] room;

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      room[p] = port_room_i[p];
      if (rg_valid_q && rg_port_q == port_t'(p)) begin
        if (rg_dir_q == DirRead) begin
          if (rg_stream_q) begin
            room[p].stream_lines = level_less(port_room_i[p].stream_lines, rg_lines_q);
          end else begin
            room[p].cap_lines = level_less(port_room_i[p].cap_lines, rg_lines_q);
          end
        end else begin
          // One more write tag may reach the cap
          room[p].write_tag = 1'b0;
          if (rg_atomic_q) begin
            room[p].stream_lines = level_less(port_room_i[p].stream_lines, level_t'(1));
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Loads
  // ---------------------------------------------------------------------------------------------

  logic [NumPortLists-1:0] head_valid;
  logic [NumPortLists-1:0] load_req;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumPortLists-1:0] load_gnt;
  logic [NumPortLists-1:0] refill_gnt;
  // The direction of a refilled head is that of its list
  logic unused_link_dir;
  assign unused_link_dir = link_rd_i.dir;
  /* verilator lint_on UNUSEDSIGNAL */
  logic load;
  port_list_t load_list;
  logic load_single;

  always_comb begin
    for (int unsigned l = 0; l < NumPortLists; l++) begin
      head_valid[l] = pl_busy_q[l] && !pl_pend_q[l] &&
          !(fetch_valid_q && fetch_list_q == port_list_t'(l));
      load_req[l] = running_i && !ret_valid_q && head_valid[l] &&
          port_takes(pl_info_q[l], dir_of(port_list_t'(l)), room[port_of(port_list_t'(l))]) &&
          !class_limited_i[pl_cls_q[l]];
    end
  end

  tl_rr_arb #(
      .N(NumPortLists)
  ) u_load_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (load_req),
      .advance_i  (1'b1),
      .gnt_o      (load_gnt),
      .gnt_valid_o(load),
      .gnt_idx_o  (load_list)
  );

  assign load_single = pl_head_q[load_list] == pl_tail_q[load_list];

  // ---------------------------------------------------------------------------------------------
  // Head refills
  // ---------------------------------------------------------------------------------------------

  // One per cycle in which the class lists leave the read port free

  logic refill_any;
  port_list_t refill_list;

  tl_rr_arb #(
      .N(NumPortLists)
  ) u_refill_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (pl_pend_q),
      .advance_i  (!class_rd_en_i),
      .gnt_o      (refill_gnt),
      .gnt_valid_o(refill_any),
      .gnt_idx_o  (refill_list)
  );

  assign port_rd_en_o   = refill_any && !class_rd_en_i;
  assign port_rd_addr_o = pl_head_q[refill_list];

  // ---------------------------------------------------------------------------------------------
  // Lists
  // ---------------------------------------------------------------------------------------------

  port_list_t defer_target;
  class_t defer_cls;
  dir_e defer_dir;
  logic defer_direct;

  assign defer_cls = class_t'(defer_list_i >> 1);
  assign defer_dir = dir_e'(defer_list_i[0]);
  assign defer_target = port_list_index(defer_info_i.summary.port, defer_dir);

  // Appending to an empty list, or to one whose only entry is loaded now, writes its head
  assign defer_direct = !pl_busy_q[defer_target] ||
      (load && load_single && load_list == defer_target);

  always_comb begin
    pl_busy_d = pl_busy_q;
    pl_pend_d = pl_pend_q;
    pl_head_d = pl_head_q;
    pl_info_d = pl_info_q;
    pl_cls_d = pl_cls_q;
    pl_tail_d = pl_tail_q;
    port_wr_en_o = 1'b0;
    port_wr_addr_o = pl_tail_q[defer_target];
    port_wr_link_o = '{next: defer_entry_i, info: defer_info_i, cls: defer_cls, dir: defer_dir};

    // Refill
    if (fetch_valid_q) begin
      pl_head_d[fetch_list_q] = link_rd_i.next;
      pl_info_d[fetch_list_q] = link_rd_i.info;
      pl_cls_d[fetch_list_q]  = link_rd_i.cls;
    end
    if (port_rd_en_o) begin
      pl_pend_d[refill_list] = 1'b0;
    end

    // Load
    if (load) begin
      if (load_single) begin
        pl_busy_d[load_list] = 1'b0;
      end else begin
        pl_pend_d[load_list] = 1'b1;
      end
    end

    // Deferral
    if (defer_i) begin
      pl_tail_d[defer_target] = defer_entry_i;
      if (defer_direct) begin
        pl_busy_d[defer_target] = 1'b1;
        pl_head_d[defer_target] = defer_entry_i;
        pl_info_d[defer_target] = defer_info_i;
        pl_cls_d[defer_target]  = defer_cls;
      end else begin
        port_wr_en_o = 1'b1;
      end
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
      fetch_valid_q <= port_rd_en_o;
      fetch_list_q  <= refill_list;
    end
  end

  always_ff @(posedge clk_i) begin
    pl_head_q <= pl_head_d;
    pl_info_q <= pl_info_d;
    pl_cls_q  <= pl_cls_d;
    pl_tail_q <= pl_tail_d;
  end

  // ---------------------------------------------------------------------------------------------
  // Returned-head register
  // ---------------------------------------------------------------------------------------------

  // Loaded only while empty, cleared by its grant
  assign ret_valid_d = load || (ret_valid_q && !ret_grant);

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
      ret_entry_q <= pl_head_q[load_list];
      ret_info_q  <= pl_info_q[load_list];
      ret_cls_q   <= pl_cls_q[load_list];
      ret_list_q  <= load_list;
    end
    if (ret_grant) begin
      rg_port_q   <= port_of(ret_list_q);
      rg_dir_q    <= dir_of(ret_list_q);
      rg_atomic_q <= ret_info_q.summary.atomic;
      rg_stream_q <= grant_i.stream;
      rg_lines_q  <= level_t'(ret_info_q.summary.lines_m1) + 1'b1;
    end
  end

  assign ret_head_o = '{
          head: head_of(ret_valid_q, ret_info_q),
          cls: ret_cls_q,
          dir: dir_of(ret_list_q)
      };
  assign ret_entry_o = ret_entry_q;

  // Next state without a returned grant
  always_comb begin
    if (ret_valid_q) begin
      ret_if_kept_o = ret_head_o;
    end else begin
      ret_if_kept_o = '{
          head: head_of(load, pl_info_q[load_list]),
          cls: pl_cls_q[load_list],
          dir: dir_of(load_list)
      };
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Flags to the scheduler
  // ---------------------------------------------------------------------------------------------

  // Registered from the next state. While a list's next head is still on its way from the link
  // RAM, it keeps the drain flag of its last front.
  always_comb begin
    for (int unsigned l = 0; l < NumPortLists; l++) begin
      logic returned;
      logic head_known;
      logic front_fits;
      returned = ret_valid_d && ((load ? load_list : ret_list_q) == port_list_t'(l));
      head_known = pl_busy_d[l] && !pl_pend_d[l] &&
          !(port_rd_en_o && refill_list == port_list_t'(l));
      front_fits = port_takes(pl_info_d[l], dir_of(port_list_t'(l)),
                              room[port_of(port_list_t'(l))]) && !class_limited_i[pl_cls_d[l]];
      port_busy_d[l] = pl_busy_d[l] || returned;
      port_drain_d[l] = port_busy_d[l] &&
          (!pl_busy_d[l] || (head_known ? front_fits : port_drain_q[l]));
    end
  end

  // The read port is free in the next cycle unless a class head is granted or deferred now, so
  // only then do we ask the scheduler to leave a cycle free
  assign refill_req_d = (pl_pend_d != '0) && grant_pops_class(grant_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_busy_q  <= '0;
      port_drain_q <= '0;
      refill_req_q <= 1'b0;
    end else begin
      port_busy_q  <= port_busy_d;
      port_drain_q <= port_drain_d;
      refill_req_q <= refill_req_d;
    end
  end

  assign port_busy_o    = port_busy_q;
  assign port_drain_o   = port_drain_q;
  assign refill_req_o   = refill_req_q;
  assign defer_status_o = '{port_busy: port_busy_q, returned: ret_valid_q, peer_busy: 1'b0};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Entries per list
  int unsigned pl_count_q[NumPortLists];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < NumPortLists; l++) pl_count_q[l] <= 0;
    end else begin
      for (int l = 0; l < NumPortLists; l++) begin
        pl_count_q[l] <= pl_count_q[l] + int'(defer_i && defer_target == port_list_t'(l)) -
            int'(load && load_list == port_list_t'(l));
      end
    end
  end

  for (genvar l = 0; l < NumPortLists; l++) begin : g_list_checks
    `TL_ASSERT(BusyMatchesCount_A, pl_busy_q[l] == (pl_count_q[l] != 0))
    `TL_ASSERT(SingleMatchesCount_A, pl_busy_q[l] && !pl_pend_q[l] && !(fetch_valid_q && fetch_list_q == port_list_t'(l)) |-> (pl_head_q[l] == pl_tail_q[l]) == (pl_count_q[l] == 1))
    // Own port only (the direction is checked at the append)
    `TL_ASSERT(OwnPort_A, head_valid[l] |-> pl_info_q[l].summary.port == port_of(port_list_t'(l)))
    `TL_ASSERT(PendNotFetch_A, !(pl_pend_q[l] && fetch_valid_q && fetch_list_q == port_list_t'(l)))
    `TL_ASSERT(PendBusy_A, pl_pend_q[l] |-> pl_busy_q[l])
  end

  `TL_ASSERT(DeferDirection_A, defer_i |-> dir_of(defer_target) == defer_dir &&
             port_of(defer_target) == defer_info_i.summary.port)
  `TL_ASSERT(LoadWhileEmpty_A, load |-> !ret_valid_q)
  `TL_ASSERT(ReturnedGrantValid_A, ret_grant |-> ret_valid_q)
  `TL_ASSERT(ReturnedGrantOwn_A,
             ret_grant |-> grant_i.cls == ret_cls_q && grant_i.dir == dir_of(ret_list_q))
  `TL_ASSERT(ReturnedStable_A, ret_valid_q && !ret_grant |=> ret_valid_q && $stable(ret_entry_q))
  `TL_ASSERT(ReturnedOwnPort_A, ret_valid_q |-> ret_info_q.summary.port == port_of(ret_list_q))
  `TL_ASSERT(FetchReadOnce_A, port_rd_en_o |-> !class_rd_en_i)
`endif

endmodule
