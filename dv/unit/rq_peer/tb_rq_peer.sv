// Request queue deferral to port and peer lists, with the testbench as the scheduler

module tb_rq_peer;
  import tl_pkg::*;

  localparam int unsigned NumLists = 2 * NumClasses;
  localparam int unsigned NumFolds = 16;
  localparam int unsigned NumRows = NumPorts * 2 * NumFolds;
  localparam int unsigned AppendLatency = 3;
  localparam int unsigned LevelMax = (1 << RoomLevelWidth) - 1;

  // A deferral granted in t shows in the flags and port_busy_o from t + 3. The flags of an ID
  // whose row empties at a returned grant in t may stay set up to t + 4, because the
  // returned grant's timing into the flags is not fixed between the units.
  localparam int unsigned ShowLatency = 3;
  localparam int unsigned ClearLatency = 4;

  // PEER_BUSY is registered from the list state after the append, a cycle after port_busy_o
  localparam int unsigned PeerBusyLatency = 4;

  // An enqueued head shows within AppendLatency, plus two cycles for each deferral granted from
  // two cycles before its enqueue on, plus this much for the moves, which take the append slot
  // as well
  localparam int unsigned MoveSlack = 16;

  // port_busy_o may stay set this long after the last request of its port and direction left,
  // and PEER_BUSY this long after the last request left the peer lists (a peer list learns that
  // it is empty at its refill)
  localparam int unsigned PortBusySlack = 4;
  localparam int unsigned PeerBusySlack = 16;

  logic clk;
  logic rst_n;
  cfg_rq_t cfg;
  cfg_rq_t cfg_in;

  rq_rsv_t [NumPorts-1:0][1:0] rsv;
  logic [NumPorts-1:0][1:0] rsv_open;
  logic [NumPorts-1:0][1:0] rsv_grant;
  logic [NumPorts-1:0] req_valid;
  logic [NumPorts-1:0] req_ready;
  rq_req_t [NumPorts-1:0] req;
  rq_entry_t alloc_entry;
  rq_block_t alloc_block;
  logic [NumPorts-1:0] wdata_valid;
  logic [NumPorts-1:0] wdata_ready;
  rq_wdata_t [NumPorts-1:0] wdata;
  rq_head_t [NumClasses-1:0][1:0] head;
  rq_head_t [NumClasses-1:0][1:0] head_next;
  rq_head_t [NumClasses-1:0][1:0] head_if_kept;
  rq_head_t [NumClasses-1:0][1:0] head_if_popped;
  head_flags_t [NumClasses-1:0][1:0] head_flags;
  head_flags_t [NumClasses-1:0][1:0] head_next_flags;
  grant_t pop;
  logic pop_valid;
  rq_pop_t pop_out;
  logic data_rd_en;
  rq_block_t data_rd_block;
  line_index_t data_rd_line;
  line_t data_rd_data;
  strb_t data_rd_strb;
  logic pack_free_valid;
  rq_block_t pack_free_block;
  logic flush_free_valid;
  logic flush_free_ready;
  rq_block_t flush_free_block;
  port_room_t [NumPorts-1:0] port_room;
  logic [NumClasses-1:0] class_limited;
  logic [NumPeers-1:0] peer_limited;
  logic [NumPeers-1:0] peer_limited_in;
  logic [NumPeers-1:0] peer_deep_in;
  bit [NumPeers-1:0] deep_mask;
  logic peer_limits_on;
  logic peer_limits_on_in;
  logic [NumClasses-1:0] front_due;
  logic [NumClasses-1:0] front_due_in;
  logic [NumClasses-1:0] front_held;
  logic [NumClasses-1:0] front_taken;
  rq_ret_head_t ret_head;
  rq_ret_head_t ret_if_kept;
  logic [NumPortLists-1:0] port_busy;
  logic [NumPortLists-1:0] port_drain;
  logic [NumPortLists-1:0] port_limited;
  logic [NumPortLists-1:0] port_stalling;
  logic defer_ok;
  logic refill_req;
  defer_status_t defer_status;

  tl_req_queue u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg_in),
      .rsv_i             (rsv),
      .rsv_open_o        (rsv_open),
      .rsv_grant_o       (rsv_grant),
      .req_valid_i       (req_valid),
      .req_ready_o       (req_ready),
      .req_i             (req),
      .alloc_entry_o     (alloc_entry),
      .alloc_block_o     (alloc_block),
      .wdata_valid_i     (wdata_valid),
      .wdata_ready_o     (wdata_ready),
      .wdata_i           (wdata),
      .head_o            (head),
      .head_next_o       (head_next),
      .head_if_kept_o    (head_if_kept),
      .head_if_popped_o  (head_if_popped),
      .head_flags_o      (head_flags),
      .head_next_flags_o (head_next_flags),
      .pop_i             (pop),
      .pop_valid_o       (pop_valid),
      .pop_o             (pop_out),
      .data_rd_en_i      (data_rd_en),
      .data_rd_block_i   (data_rd_block),
      .data_rd_line_i    (data_rd_line),
      .data_rd_data_o    (data_rd_data),
      .data_rd_strb_o    (data_rd_strb),
      .pack_free_valid_i (pack_free_valid),
      .pack_free_block_i (pack_free_block),
      .flush_free_valid_i(flush_free_valid),
      .flush_free_ready_o(flush_free_ready),
      .flush_free_block_i(flush_free_block),
      .port_room_i       (port_room),
      .class_limited_i   (class_limited),
      .peer_limited_i    (peer_limited_in),
      .peer_deep_i       (peer_deep_in),
      .peer_limits_on_i  (peer_limits_on_in),
      .front_due_i       (front_due_in),
      .front_held_o      (front_held),
      .front_taken_o     (front_taken),
      .ret_head_o        (ret_head),
      .ret_if_kept_o     (ret_if_kept),
      .port_busy_o       (port_busy),
      .port_drain_o      (port_drain),
      .port_limited_o    (port_limited),
      .port_stalling_i   (port_stalling),
      .defer_ok_o        (defer_ok),
      .refill_req_o      (refill_req),
      .defer_status_o    (defer_status)
  );

  // A peer refill reads the link word of the entry that left, so nothing may write that word
  // before the read, not a port list behind a moved entry nor a class list behind a reused one.
  // A write in the read cycle itself is fine, because the RAM returns the old data.
  logic link_write;
  rq_entry_t link_write_entry;
  logic refill_unread;
  logic queued_unread;

  assign link_write = u_dut.u_lists.u_link_ram.wr_en_i;
  assign link_write_entry = u_dut.u_lists.u_link_ram.wr_addr_i;
  assign refill_unread = u_dut.u_defer.u_peer.refill_valid_q && !u_dut.u_defer.u_peer.fetch_q &&
      !u_dut.u_defer.u_peer.refill_gnt_i && u_dut.u_defer.u_peer.refill_entry_q == link_write_entry;
  assign queued_unread = u_dut.u_defer.u_peer.queued_valid_q &&
      !(u_dut.u_defer.u_peer.refill_gnt_i && u_dut.u_defer.u_peer.fetch_q) &&
      u_dut.u_defer.u_peer.queued_entry_q == link_write_entry;

  LinkKept_A: assert property (@(posedge clk) disable iff (!rst_n)
                               link_write |-> !refill_unread && !queued_unread);

  // Distances from a load to its list's refill read and to the next write of the loaded entry's
  // link word, for the link_reuse report
  int unsigned monitor_cycle;
  int unsigned loaded_at[RqEntries];
  bit loaded_unwritten[RqEntries];
  bit loaded_unread[RqEntries];
  int unsigned longest_read;
  int unsigned shortest_rewrite;
  int unsigned queued_tail_appends;

  always @(posedge clk) begin
    if (!rst_n) begin
      monitor_cycle <= 0;
      longest_read <= 0;
      shortest_rewrite <= '1;
      queued_tail_appends <= 0;
      loaded_unwritten <= '{default: 1'b0};
      loaded_unread <= '{default: 1'b0};
    end else begin
      rq_entry_t read_entry;
      monitor_cycle <= monitor_cycle + 1;
      if (u_dut.u_defer.u_peer.append_i && u_dut.u_defer.u_peer.queued_valid_q &&
          u_dut.u_defer.u_peer.queued_peer_q == u_dut.u_defer.u_peer.append_peer_i &&
          u_dut.u_defer.u_peer.queued_entry_q == u_dut.u_defer.u_peer.append_tail_o) begin
        queued_tail_appends <= queued_tail_appends + 1;
      end
      read_entry = u_dut.u_defer.u_peer.refill_entry_o;
      if (u_dut.u_defer.u_peer.refill_gnt_i && loaded_unread[read_entry]) begin
        if (monitor_cycle - loaded_at[read_entry] > longest_read) begin
          longest_read <= monitor_cycle - loaded_at[read_entry];
        end
        loaded_unread[read_entry] <= 1'b0;
      end
      if (link_write && loaded_unwritten[link_write_entry]) begin
        if (monitor_cycle - loaded_at[link_write_entry] < shortest_rewrite) begin
          shortest_rewrite <= monitor_cycle - loaded_at[link_write_entry];
        end
        loaded_unwritten[link_write_entry] <= 1'b0;
      end
      if (u_dut.u_defer.u_peer.stage_load_i) begin
        loaded_at[u_dut.u_defer.u_peer.stage_front_q.entry] <= monitor_cycle;
        loaded_unwritten[u_dut.u_defer.u_peer.stage_front_q.entry] <= 1'b1;
        loaded_unread[u_dut.u_defer.u_peer.stage_front_q.entry] <= 1'b1;
      end
      if (u_dut.u_defer.u_peer.stage_move_i) begin
        loaded_unwritten[u_dut.u_defer.u_peer.stage_front_q.entry] <= 1'b0;
        loaded_unread[u_dut.u_defer.u_peer.stage_front_q.entry] <= 1'b0;
      end
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------------------------

  int unsigned cycle;
  int unsigned errors;
  bit trace;

  // Per entry
  rq_req_t entry_req[RqEntries];
  port_t entry_port[RqEntries];
  rq_block_t entry_block[RqEntries];
  logic entry_sparse[RqEntries];
  bit entry_held[RqEntries];
  int unsigned entry_appended[RqEntries];
  enq_seq_t entry_seq[RqEntries];
  class_t entry_class[RqEntries];
  int unsigned entry_order[RqEntries];
  int unsigned entry_defers0[RqEntries];
  int unsigned defer_grants_before[2];
  int entry_peer[RqEntries];
  enq_seq_t next_seq;
  int unsigned append_order;

  // Per block
  bit block_held[RqBlocks];
  class_t block_class[RqBlocks];
  port_t block_port[RqBlocks];
  line_t block_data[RqBlocks][LinesPerBlock];
  strb_t block_strb[RqBlocks][LinesPerBlock];

  // Class lists in append order
  int lists[NumLists][$];

  // Deferred entries until their returned grant. An entry's list is -1 while the model cannot
  // tell between its port list and its peer list. An entry on a peer list may have been staged
  // (and moved) once the list's peer was free at some time since its deferral.
  int deferred[$];
  bit entry_deferred[RqEntries];
  bit entry_loaded[RqEntries];
  int entry_list[RqEntries];
  int unsigned entry_defer_cycle[RqEntries];
  bit entry_may_stage[RqEntries];
  int ret_entry;

  // Per-ID rows and bits. A row's queue holds its deferred entries not yet loaded, in deferral
  // order, and known lists hold their known entries not yet loaded. A row's bit clears in the
  // pop cycle after its last returned grant, so the two deferrals granted next still go to its
  // list.
  int row_count[NumRows];
  int row_list[NumRows];
  int row_queue[NumRows][$];
  int row_emptied_at[NumRows];
  int known[NumDeferLists][$];
  bit id_bit[NumPorts][2][NumFolds];
  int bit_set_at[NumPorts][2][NumFolds];
  int bit_cleared_at[NumPorts][2][NumFolds];

  // Grant order per port, direction and ID
  int unsigned last_id_order[NumPorts][2][1 << MaxAxiIdWidth];
  enq_seq_t last_id_seq[NumPorts][2][1 << MaxAxiIdWidth];

  // Per port, read and write headers and blocks as the port caps count them
  int port_hdr[NumPorts][2];
  int port_blk[NumPorts];

  // Occupancy per class as the reservation rule counts it
  int reads_held[NumClasses];
  int writes_held[NumClasses];
  int blocks_held[NumClasses];
  int reserved[NumClasses][2];

  typedef struct {
    int unsigned due;
    int entry;
    rq_req_t req;
    port_t port;
    int peer;
    rq_block_t block;
    logic sparse;
  } pop_due_t;
  pop_due_t pops_due[$];

  // Counts
  int unsigned grants;
  int unsigned enqueues;
  int unsigned deferrals;
  int unsigned port_deferrals;
  int unsigned returns;
  int unsigned loads;
  int unsigned defer_grants;
  int unsigned rule_row;
  int unsigned rule_port;
  int unsigned rule_peer;
  int unsigned rule_unknown;
  int unsigned to_port_list;
  int unsigned to_peer_list;
  int unsigned loads_after_class_grant;
  int unsigned waits_seen;
  int unsigned waits_checked;
  int unsigned id_deferred_seen;
  int unsigned limited_seen;
  int unsigned defer_with_enqueue;
  int unsigned back_to_back;
  int unsigned peer_busy_checked;
  int unsigned port_busy_checked;
  int last_defer_list;
  int unsigned last_defer_cycle;

  // ID 0 beside ID 5 in the ID order test
  bit watch_id0;
  int watch_free_peer;
  int unsigned id0_seen;
  int unsigned id0_waited;
  int unsigned id5_free_deferred;

  function automatic int fold_of(axi_id_t id);
    return int'(id[3:0]) ^ int'(id[7:4]);
  endfunction

  function automatic int row_of(int port, int dir, axi_id_t id);
    return (2 * port + dir) * NumFolds + fold_of(id);
  endfunction

  function automatic int list_of(class_t cls, dir_e dir);
    return 2 * int'(cls) + int'(dir);
  endfunction

  function automatic int port_list_of(int e);
    return 2 * int'(entry_port[e]) + int'(entry_req[e].dir);
  endfunction

  function automatic int peer_of_node(node_t node, int shift);
    return int'(node >> shift) % NumPeers;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------------------------

  // Each port and direction shows one burst at a time and reports it as the ingress does. All
  // pieces of a burst share its ID and peer.
  typedef struct {
    class_t cls;
    dir_e dir;
    int count;
    bit atomic;
    axi_id_t id;
    int peer;
  } burst_t;

  // Stimulus knobs
  int grant_percent;
  int burst_percent;
  int req_percent;
  int wdata_percent;
  int read_percent;
  int packer_percent;
  int long_percent;
  int room_percent;
  int return_percent;
  int class_limit_percent;
  int extra_defer_percent;
  int stall_defer_percent;
  int wide_id_percent;
  int id_count;
  int peer_first;
  int peer_count;
  bit room_all;
  bit [NumPorts-1:0] port_stalled;

  // A port stalled past PORT_WAIT is stalling as well, and its list returns fronts past their peers
  always_comb begin
    for (int unsigned l = 0; l < NumPortLists; l++) port_stalling[l] = port_stalled[l/2];
  end
  bit [NumPorts-1:0] port_quiet;
  bit [NumPorts-1:0] read_only;
  int held_list;
  int unsigned held_until;
  bit held_defers;

  // Bursts of a script, shown in order on their port
  burst_t script[NumPorts][$];

`include "rq_drivers.svh"

  function automatic class_t class_of(int port, axi_id_t id);
    return class_t'((int'(id) + 3 * port) % NumClasses);
  endfunction

  function automatic burst_t random_burst(int port, dir_e dir);
    burst_t b;
    b.dir = dir;
    b.id = ($urandom_range(99) < wide_id_percent) ? axi_id_t'($urandom()) :
        axi_id_t'($urandom_range(id_count - 1));
    b.cls = class_of(port, b.id);
    b.peer = peer_first + $urandom_range(peer_count - 1);
    b.count = 1;
    if ($urandom_range(99) < long_percent) b.count = $urandom_range(4, 2);
    b.atomic = (dir == DirWrite) && (b.count == 1) && ($urandom_range(9) == 0);
    return b;
  endfunction

  function automatic rq_req_t random_req(burst_t b);
    rq_req_t r;
    int offset;
    int bytes_m1;
    logic [$bits(rq_req_t)-1:0] bits;
    logic [2*NodeWidth-1:0] node;
    for (int i = 0; i < $bits(rq_req_t); i += 32) begin
      bits[i+:32] = $urandom();
    end
    r = bits;
    r.dir = b.dir;
    r.cls = b.cls;
    r.id = b.id;
    r.atomic = b.atomic;
    node = {NodeWidth'($urandom()), NodeWidth'($urandom())};
    node[cfg.peer_shift+:PeerWidth] = PeerWidth'(b.peer);
    r.dst_node = node[NodeWidth-1:0];
    offset = $urandom_range(BlockBytes - 1);
    bytes_m1 = r.atomic ? $urandom_range(7) : $urandom_range(BlockBytes - 1 - offset);
    if (r.atomic) offset = offset & ~(LineBytes - 1);
    r.addr[BlockOffsetWidth-1:0] = offset[BlockOffsetWidth-1:0];
    r.bytes_m1 = bytes_m1[BlockOffsetWidth-1:0];
    r.lines_m1 = line_index_t'(((offset + bytes_m1) / LineBytes) - (offset / LineBytes));
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Scheduler
  // ---------------------------------------------------------------------------------------------

  // The queue pops a list a cycle after its grant, so for that list we look at the entry
  // behind the head and at its flags
  int last_pop_list;
  rq_head_t expected_view[NumLists];
  bit expected_known;

  // Own deferrals of the last two cycles: the port list of a deferral for the port, and the
  // port list and folded ID of every deferral. A deferral for a peer makes no port list busy.
  int own_busy_list[2];
  int own_list[2];
  int own_fold[2];

  function automatic rq_head_t view(int l);
    return (l == last_pop_list) ? head_next[l/2][l%2] : head[l/2][l%2];
  endfunction

  function automatic head_flags_t view_flags(int l);
    return (l == last_pop_list) ? head_next_flags[l/2][l%2] : head_flags[l/2][l%2];
  endfunction

  // What the scheduler does with a class head: 0 nothing, 1 grant, 2 defer, 3 defer for port. A
  // head of a busy port list waits, and is deferred for its port only while the port stalls,
  // which stands for its age at PORT_WAIT, or when its ID has deferred requests and the list's
  // front waits for its peer. A head with nothing deferred passes a list whose front waits for
  // its peer.
  function automatic int head_action(int l, rq_head_t h, head_flags_t f);
    int port_list;
    bit own_busy;
    bit own_id;
    bit tied;
    port_list = 2 * int'(h.port) + (l % 2);
    own_busy = own_busy_list[0] == port_list || own_busy_list[1] == port_list;
    own_id = (own_list[0] == port_list && own_fold[0] == fold_of(h.id)) ||
        (own_list[1] == port_list && own_fold[1] == fold_of(h.id));
    tied = f.id_waits || f.id_deferred || own_id;
    if ((port_busy[port_list] || own_busy) && !(f.port_pass && !own_id)) begin
      if (port_drain[port_list] && !own_busy) return 0;
      return (port_stalled[h.port] || (port_limited[port_list] && tied)) ? 3 : 0;
    end
    if (f.id_waits && !own_id) return 0;
    if (port_stalled[h.port]) return ($urandom_range(99) < stall_defer_percent) ? 3 : 0;
    if (f.id_deferred || own_id) return 2;
    if (f.peer_limited && peer_limits_on_in) return 2;
    if ($urandom_range(99) < extra_defer_percent) return 2;
    return 1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Drive, after the falling edge
  // ---------------------------------------------------------------------------------------------

  // Ports with deferred requests not yet loaded
  bit [NumPorts-1:0] port_waiting;

  // A head whose peer is limited at its pop goes to a peer list: its ID's list if that is one,
  // else its own peer's. The pop sees the limits passed on at this falling edge.
  int limit_pending[$];
  int row_moved_at[NumRows];

  task automatic settle_limits();
    foreach (limit_pending[i]) begin
      int e;
      int list;
      int row;
      e = limit_pending[i];
      list = entry_list[e];
      row = row_of(int'(entry_port[e]), int'(entry_req[e].dir), entry_req[e].id);
      if (peer_limits_on_in && peer_limited_in[entry_peer[e]] && list >= 0 &&
          list < int'(NumPortLists)) begin
        foreach (known[list][k]) begin
          if (known[list][k] == e) begin
            known[list].delete(k);
            break;
          end
        end
        to_port_list--;
        list = NumPortLists + entry_peer[e];
        entry_list[e] = list;
        if (row_queue[row].size() > 0 && row_queue[row][$] == e) begin
          row_list[row] = list;
          row_moved_at[row] = int'(cycle);
        end
        known[list].push_back(e);
        to_peer_list++;
        rule_peer++;
      end
    end
    limit_pending.delete();
  endtask

  task automatic drive();
    settle_limits();
    port_waiting = '0;
    foreach (deferred[i]) begin
      if (!entry_loaded[deferred[i]]) port_waiting[entry_port[deferred[i]]] = 1'b1;
    end

    // New bursts, from the script first
    for (int p = 0; p < NumPorts; p++) begin
      if (script[p].size() > 0) begin
        if (!shown[p][script[p][0].dir]) show(p, script[p].pop_front());
      end else if (!port_quiet[p] && $urandom_range(99) < burst_percent) begin
        dir_e d;
        d = (read_only[p] || $urandom_range(99) < read_percent) ? DirRead : DirWrite;
        if (!shown[p][d]) show(p, random_burst(p, d));
      end
    end

    drive_reports();
    drive_requests();
    drive_wdata();
    drive_room(class_limit_percent);

    // The returned head goes first when it is taken, then the class heads. No class grant or
    // deferral while the queue asks for the link RAM, and deferrals only with defer_ok_o.
    pop = '0;
    if ($urandom_range(99) < grant_percent) begin
      int candidates[$];
      grant_kind_e kinds[$];
      if (ret_head.head.valid && $urandom_range(99) < return_percent) begin
        pop.valid = 1'b1;
        pop.kind = GrantReturn;
        pop.cls = ret_head.cls;
        pop.dir = ret_head.dir;
        pop.stream = ret_head.head.atomic ||
            (ret_head.dir == DirRead && logic'($urandom_range(1)));
      end else if (!refill_req) begin
        for (int l = 0; l < NumLists; l++) begin
          rq_head_t h;
          int action;
          h = view(l);
          if (!h.valid || (l == held_list && cycle < held_until)) continue;
          action = head_action(l, h, view_flags(l));

          // A scheduler may defer any head, and this one is deferred even while it waits, so
          // that it meets the load of its row's front at a chosen offset
          if (l == held_list && held_defers && action < 2) action = 2;
          if (action == 1) begin
            candidates.push_back(l);
            kinds.push_back(GrantHead);
          end else if (action >= 2 && defer_ok) begin
            candidates.push_back(l);
            kinds.push_back(action == 3 ? GrantDeferPort : GrantDefer);
          end
        end
      end
      if (candidates.size() > 0) begin
        int i;
        int fronts[$];
        i = $urandom_range(candidates.size() - 1);

        // Often a class grant of a port whose requests wait on the deferred lists, so that the
        // loads meet class grants of their own port
        foreach (candidates[c]) begin
          if (kinds[c] == GrantHead && port_waiting[view(candidates[c]).port]) begin
            fronts.push_back(c);
          end
        end
        if (fronts.size() > 0 && $urandom_range(99) < 70) begin
          i = fronts[$urandom_range(fronts.size() - 1)];
        end
        pop.valid = 1'b1;
        pop.kind = kinds[i];
        pop.cls = class_t'(candidates[i] / 2);
        pop.dir = dir_e'(candidates[i] % 2);
        pop.stream = view(candidates[i]).atomic ||
            (pop.dir == DirRead && logic'($urandom_range(1)));
      end
    end

    // One block return in five is a flush return
    drive_packer(20);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Sample, before the rising edge
  // ---------------------------------------------------------------------------------------------

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // What the queue saw in the cycle before: levels, limits and the grants of the cycle before
  // that, for the load rule
  port_room_t room_before[NumPorts];
  logic [NumClasses-1:0] class_limited_before;
  logic [NumPeers-1:0] peer_limited_before;
  logic [NumPeers-1:0] peer_limited_before2;
  logic staged_load_before;
  logic [NumClasses-1:0] front_due_before;
  logic limits_on_before;
  logic limits_on_before2;
  grant_t grant_q[3];
  int grant_entry_q[3];
  bit ret_cleared;
  rq_ret_head_t ret_expected;
  bit ret_expected_known;
  int unsigned last_possible_port[NumPortLists];
  int unsigned last_possible_peer;

  // The load rule: the port takes the front by the levels of the load cycle, less the returned
  // grant and the class grant of the cycle before to that port
  function automatic bit port_takes(int e, port_room_t room, grant_t g, int ge);
    int cap_lines;
    int stream_lines;
    bit write_tag;
    cap_lines = int'(room.cap_lines);
    stream_lines = int'(room.stream_lines);
    write_tag = room.write_tag;
    if (grant_sends(g) && ge >= 0 && entry_port[ge] == entry_port[e]) begin
      if (g.dir == DirRead) begin
        if (g.stream) stream_lines = max_int(0, stream_lines - lines_of(ge));
        else cap_lines = max_int(0, cap_lines - lines_of(ge));
      end else begin
        write_tag = 1'b0;
        if (entry_req[ge].atomic) stream_lines = max_int(0, stream_lines - 1);
      end
    end
    if (entry_req[e].dir == DirRead) return lines_of(e) <= cap_lines;
    return write_tag && (!entry_req[e].atomic || stream_lines > 0);
  endfunction

  function automatic int lines_of(int e);
    return int'(entry_req[e].lines_m1) + 1;
  endfunction

  function automatic bit bit_must(int port, int dir, int fold);
    return id_bit[port][dir][fold] && int'(cycle) >= bit_set_at[port][dir][fold] + ShowLatency;
  endfunction

  function automatic bit bit_may(int port, int dir, int fold);
    return (id_bit[port][dir][fold] && int'(cycle) >= bit_set_at[port][dir][fold] + 1) ||
        int'(cycle) <= bit_cleared_at[port][dir][fold] + ClearLatency;
  endfunction

  function automatic bit list_holds(int list);
    for (int i = 0; i < known[list].size(); i++) begin
      int e;
      e = known[list][i];
      if (!entry_may_stage[e] && cycle >= entry_defer_cycle[e] + PeerBusyLatency) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Flags of a shown head: peer_limited from the cycle before, the ID bit within its windows
  task automatic check_flags(string what, int l, rq_head_t h, head_flags_t f);
    bit any;
    int port;
    int fold;
    if (!h.valid) begin
      if (f !== '0) fail($sformatf("%s flags of list %0d are %b without a head", what, l, f));
      return;
    end
    port = int'(h.port);
    fold = fold_of(h.id);
    any = f.id_waits || f.id_deferred;
    if (f.peer_limited !== peer_limited_before[h.peer]) begin
      fail($sformatf("%s flags of list %0d: peer_limited %b, peer %0d was %b", what, l,
                     f.peer_limited, h.peer, peer_limited_before[h.peer]));
    end
    if (f.id_waits && f.id_deferred) begin
      fail($sformatf("%s flags of list %0d: id_waits and id_deferred both set", what, l));
    end
    if (bit_must(port, l % 2, fold) && !any) begin
      fail($sformatf("%s head of list %0d (port %0d ID %0h) has deferred requests, flags clear",
                     what, l, port, h.id));
    end
    if (any && !bit_may(port, l % 2, fold)) begin
      fail($sformatf("%s head of list %0d (port %0d ID %0h) flagged %b with nothing deferred",
                     what, l, port, h.id, f));
    end

    // A head cannot wait for its row's peer list while that list holds a request that was
    // never free to leave and the list's peer was limited in both cycles before. An empty list
    // counts as draining.
    if (any) begin
      int row;
      int list;
      row = row_of(port, l % 2, h.id);
      list = row_list[row];
      // A row sent to its peer's list at the pop shows that list in the flags two cycles later
      if (row_count[row] > 0 && list >= int'(NumPortLists) && limits_on_before &&
          int'(cycle) > row_moved_at[row] + 3 &&
          limits_on_before2 && peer_limited_before[list - NumPortLists] &&
          peer_limited_before2[list - NumPortLists] && list_holds(list)) begin
        waits_checked++;
        if (f.id_waits) begin
          fail($sformatf("%s head of list %0d (port %0d ID %0h) waits for limited list %0d",
                         what, l, port, h.id, list));
        end
      end
    end
    waits_seen += f.id_waits;
    id_deferred_seen += f.id_deferred;
    limited_seen += f.peer_limited;
  endtask

  // Per port, direction and ID, grants in append order
  task automatic check_order(int e);
    int p;
    int d;
    int id;
    p = int'(entry_port[e]);
    d = int'(entry_req[e].dir);
    id = int'(entry_req[e].id);
    if (entry_order[e] <= last_id_order[p][d][id]) begin
      fail($sformatf("entry %0d (seq %0d) of port %0d dir %0d ID %0h granted by %s after seq %0d",
                     e, entry_seq[e], p, d, id, pop.kind.name(), last_id_seq[p][d][id]));
    end
    last_id_seq[p][d][id] = entry_seq[e];
    last_id_order[p][d][id] = entry_order[e];
  endtask

  task automatic release_header(int e);
    entry_held[e] = 1'b0;
    if (entry_req[e].dir == DirWrite) writes_held[entry_class[e]]--;
    else reads_held[entry_class[e]]--;
    port_hdr[entry_port[e]][entry_req[e].dir]--;
    pops_due.push_back('{due: cycle + PopLatency, entry: e, req: entry_req[e],
                       port: entry_port[e], peer: entry_peer[e], block: entry_block[e],
                       sparse: entry_sparse[e]});
    grants++;
  endtask

  // The list a deferral goes to, or -1 when the model cannot tell. Rule 1 takes the row's
  // list. Rule 2 needs the port list to hold requests at the pop, which is certain with two
  // known entries not yet loaded, because the register takes one at most every two cycles.
  // Rule 3 needs it empty, which is certain when every request of the port and direction that
  // is not loaded sits on a peer list and has never been free to be staged and moved.
  function automatic int choose_list(int e, grant_kind_e kind);
    int row;
    int port_list;
    int on_list;
    int of_port;
    row = row_of(int'(entry_port[e]), int'(entry_req[e].dir), entry_req[e].id);
    port_list = port_list_of(e);
    if ((row_count[row] > 0 || int'(cycle) <= row_emptied_at[row] + 1) &&
        row_list[row] >= int'(NumPortLists)) begin
      rule_row++;
      return row_list[row];
    end

    if (row_count[row] > 0 || int'(cycle) <= row_emptied_at[row] + 1) begin
      rule_row++;
      return row_list[row];
    end
    if (kind == GrantDeferPort) begin
      rule_port++;
      return port_list;
    end
    on_list = 0;
    of_port = 0;
    foreach (deferred[i]) begin
      int d;
      d = deferred[i];
      if (port_list_of(d) == port_list && !entry_loaded[d]) begin
        if (entry_list[d] == port_list) on_list++;
        if (entry_list[d] < NumPortLists || entry_may_stage[d]) of_port++;
      end
    end
    if (on_list >= 2) begin
      rule_port++;
      return port_list;
    end
    if (of_port == 0) begin
      rule_peer++;
      return NumPortLists + entry_peer[e];
    end
    rule_unknown++;
    return -1;
  endfunction

  task automatic defer_entry(int e, grant_kind_e kind);
    int row;
    int list;
    int port;
    int dir;
    int fold;
    row = row_of(int'(entry_port[e]), int'(entry_req[e].dir), entry_req[e].id);
    list = choose_list(e, kind);
    port = int'(entry_port[e]);
    dir = int'(entry_req[e].dir);
    fold = fold_of(entry_req[e].id);
    row_count[row]++;
    row_list[row] = list;
    row_queue[row].push_back(e);
    if (!id_bit[port][dir][fold]) bit_set_at[port][dir][fold] = int'(cycle);
    id_bit[port][dir][fold] = 1'b1;
    entry_deferred[e] = 1'b1;
    entry_loaded[e] = 1'b0;
    entry_list[e] = list;
    entry_defer_cycle[e] = cycle;
    entry_may_stage[e] = 1'b0;
    if (list >= 0) known[list].push_back(e);
    limit_pending.push_back(e);
    to_port_list += list >= 0 && list < int'(NumPortLists);
    to_peer_list += list >= int'(NumPortLists);
    if (list >= 0 && list == last_defer_list && cycle == last_defer_cycle + 1) back_to_back++;
    last_defer_list = list;
    last_defer_cycle = cycle;
    if (watch_id0 && entry_req[e].id == 0) fail($sformatf("entry %0d of ID 0 deferred", e));
    if (watch_id0 && entry_req[e].id == 5 && entry_peer[e] == watch_free_peer) id5_free_deferred++;
    deferred.push_back(e);
    deferrals++;
    port_deferrals += kind == GrantDeferPort;
  endtask

  task automatic return_entry(int e);
    int row;
    int port;
    int dir;
    int fold;
    row = row_of(int'(entry_port[e]), int'(entry_req[e].dir), entry_req[e].id);
    port = int'(entry_port[e]);
    dir = int'(entry_req[e].dir);
    fold = fold_of(entry_req[e].id);
    row_count[row]--;
    if (row_count[row] == 0) begin
      id_bit[port][dir][fold] = 1'b0;
      bit_cleared_at[port][dir][fold] = int'(cycle);
      row_emptied_at[row] = int'(cycle);
    end
    entry_deferred[e] = 1'b0;
    foreach (deferred[i]) begin
      if (deferred[i] == e) begin
        deferred.delete(i);
        break;
      end
    end
    returns++;
  endtask

  // A new returned head must be the next of its row and of its known list for its port and
  // direction, fit its port and have neither its class nor its peer limited
  task automatic check_load();
    int e;
    int row;
    int list;
    e = -1;
    foreach (deferred[i]) begin
      int d;
      d = deferred[i];
      if (!entry_loaded[d] && entry_seq[d] == ret_head.head.seq &&
          entry_port[d] == ret_head.head.port && entry_req[d].dir == ret_head.dir) begin
        e = d;
      end
    end
    if (e < 0) begin
      fail($sformatf("returned head (port %0d dir %0d seq %0d) is no deferred request",
                     ret_head.head.port, ret_head.dir, ret_head.head.seq));
      return;
    end
    if (ret_head.head.id !== entry_req[e].id || ret_head.head.cost !== entry_req[e].cost ||
        ret_head.head.lines_m1 !== entry_req[e].lines_m1 ||
        ret_head.head.atomic !== entry_req[e].atomic ||
        ret_head.head.peer !== peer_t'(entry_peer[e]) || ret_head.cls !== entry_class[e]) begin
      fail($sformatf("returned head does not match entry %0d", e));
    end

    row = row_of(int'(entry_port[e]), int'(entry_req[e].dir), entry_req[e].id);
    if (row_queue[row][0] != e) begin
      fail($sformatf("entry %0d returned ahead of entry %0d of its row %0d", e, row_queue[row][0],
                     row));
    end
    for (int i = 0; i < row_queue[row].size(); i++) begin
      if (row_queue[row][i] == e) begin
        row_queue[row].delete(i);
        break;
      end
    end

    list = entry_list[e];
    if (list >= 0) begin
      for (int i = 0; i < known[list].size(); i++) begin
        int k;
        k = known[list][i];
        if (k == e) begin
          known[list].delete(i);
          break;
        end
        if (port_list_of(k) == port_list_of(e)) begin
          fail($sformatf("entry %0d returned ahead of entry %0d of list %0d", e, k, list));
          break;
        end
      end
    end

    // A port list front goes whatever the limits. A staged front waits for its class and the
    // peer of its list while peer limits are on, unless its class is due.
    if (limits_on_before && staged_load_before && !front_due_before[entry_class[e]]) begin
      if (class_limited_before[entry_class[e]]) begin
        fail($sformatf("entry %0d loaded from a peer list while its class was limited", e));
      end
      if (list >= int'(NumPortLists) && peer_limited_before[list - NumPortLists] &&
          (peer_limited_before[entry_peer[e]] || !entry_may_stage[e])) begin
        fail($sformatf("entry %0d of peer %0d loaded while the peer of its list %0d was limited",
                       e, entry_peer[e], list));
      end
    end
    if (!port_takes(e, room_before[entry_port[e]], grant_q[1], grant_entry_q[1])) begin
      fail($sformatf("entry %0d loaded while its port could not take it", e));
    end
    for (int i = 1; i < 3; i++) begin
      if (grant_q[i].valid && grant_q[i].kind == GrantHead && grant_entry_q[i] >= 0 &&
          entry_port[grant_entry_q[i]] == entry_port[e]) begin
        loads_after_class_grant++;
        break;
      end
    end
    entry_loaded[e] = 1'b1;
    ret_entry = e;
    loads++;
  endtask

  task automatic sample_defer();
    bit must_peer;
    bit may_peer;
    int must_entry;

    if (defer_status.port_busy !== port_busy || defer_status.returned !== ret_head.head.valid) begin
      fail("deferral status does not match port_busy_o and the returned head");
    end
    if (ret_expected_known && (ret_head.head.valid !== ret_expected.head.valid ||
                               (ret_head.head.valid && ret_head !== ret_expected))) begin
      fail("returned head is not the one offered as kept");
    end
    if (ret_cleared && ret_head.head.valid) begin
      fail("returned register loaded in the cycle after its grant");
    end
    if (ret_entry >= 0) begin
      if (!ret_head.head.valid || ret_head.head.seq !== entry_seq[ret_entry]) begin
        fail($sformatf("returned register lost entry %0d", ret_entry));
      end
    end else if (ret_head.head.valid) begin
      check_load();
    end

    // An entry on a peer list may be staged once the list's peer is free or its class is due,
    // whatever its own peer. An entry whose list the model cannot tell may be staged at any time.
    foreach (deferred[i]) begin
      int e;
      e = deferred[i];
      if (!entry_loaded[e] && entry_list[e] != port_list_of(e) && cycle > entry_defer_cycle[e] &&
          (entry_list[e] < 0 || front_due_in[entry_class[e]] ||
           !(peer_limits_on_in && peer_limited_in[entry_list[e] - NumPortLists]))) begin
        entry_may_stage[e] = 1'b1;
      end
    end

    if (trace) begin
      string text;
      text = "";
      foreach (deferred[i]) begin
        int e;
        e = deferred[i];
        text = {text, $sformatf(" %0d:%0d%s%s", e, entry_list[e], entry_may_stage[e] ? "s" : "",
                                entry_loaded[e] ? "l" : "")};
      end
      $display("%0d: pop %0d kind %0d class %0d busy %b drain %b peer_busy %0d ret %0d |%s",
               cycle, pop.valid, pop.kind, pop.cls, port_busy, port_drain,
               defer_status.peer_busy, ret_head.head.valid, text);
    end

    // port_busy_o against what may and what must be on each port list
    for (int l = 0; l < NumPortLists; l++) begin
      bit must;
      bit may;
      must = 1'b0;
      may = 1'b0;
      foreach (deferred[i]) begin
        int e;
        e = deferred[i];
        if (port_list_of(e) == l) begin
          may |= entry_list[e] == l || entry_list[e] < 0 || entry_may_stage[e] || entry_loaded[e];
          if (entry_list[e] == l && cycle >= entry_defer_cycle[e] + ShowLatency) must = 1'b1;
        end
      end
      if (may) last_possible_port[l] = cycle;
      if (must && !port_busy[l]) begin
        fail($sformatf("port list %0d holds a deferred request but is not busy", l));
      end
      if (port_busy[l] && cycle > last_possible_port[l] + PortBusySlack) begin
        fail($sformatf("port list %0d busy with nothing of its port and direction since cycle %0d",
                       l, last_possible_port[l]));
      end
      if (port_drain[l] && !port_busy[l]) begin
        fail($sformatf("port list %0d drains but is not busy", l));
      end
      port_busy_checked += must;
    end

    // PEER_BUSY likewise
    must_peer = 1'b0;
    may_peer = 1'b0;
    must_entry = -1;
    foreach (deferred[i]) begin
      int e;
      e = deferred[i];
      if (!entry_loaded[e] && (entry_list[e] < 0 || entry_list[e] >= NumPortLists)) begin
        may_peer = 1'b1;
        if (entry_list[e] >= 0 && !entry_may_stage[e] &&
            cycle >= entry_defer_cycle[e] + PeerBusyLatency) begin
          must_peer = 1'b1;
          must_entry = e;
        end
      end
    end
    if (may_peer) last_possible_peer = cycle;
    if (defer_status.peer_busy && cycle > last_possible_peer + PeerBusySlack) begin
      fail("PEER_BUSY set with no request on a peer list");
    end
    if (must_peer && !defer_status.peer_busy) begin
      fail($sformatf("PEER_BUSY clear with entry %0d on list %0d since cycle %0d", must_entry,
                     entry_list[must_entry], entry_defer_cycle[must_entry]));
    end
    peer_busy_checked += must_peer;
  endtask

  // A reservation counts in full from the cycle it is made
  task automatic reserve(int p, burst_t b);
    if (b.dir == DirWrite) begin
      writes_held[b.cls] += b.count;
      blocks_held[b.cls] += b.count;
    end else begin
      reads_held[b.cls] += b.count;
    end
    reserved[b.cls][b.dir] += b.count;
    port_hdr[p][b.dir] += b.count;
    if (b.dir == DirWrite) port_blk[p] += b.count;
    if (b.count > 0) taken[p].push_back(b);
  endtask

  task automatic sample_reservations();
    int hdr_before;
    int blk_before;
    int hdr_after;
    int blk_after;
    int cap_hdr;
    int cap_blk;
    int port_hdr_before[NumPorts][2];
    shared_use(hdr_before, blk_before, cap_hdr, cap_blk);
    port_hdr_before = port_hdr;
    for (int p = 0; p < NumPorts; p++) begin
      for (int d = 0; d < 2; d++) begin
        bit open;
        bit grant;
        open = rsv_open[p][d];
        grant = rsv_grant[p][d];
        taken_report[p][d] = 1'b0;
        if (open && grant) begin
          fail($sformatf("port %0d direction %0d: open and granted at once", p, d));
        end
        take_burst(p, d, open, grant);
      end
    end
    shared_use(hdr_after, blk_after, cap_hdr, cap_blk);
    if (hdr_after > max_int(cap_hdr, hdr_before) || blk_after > max_int(cap_blk, blk_before)) begin
      fail("reservation beyond the shared pools");
    end
    for (int p = 0; p < NumPorts; p++) begin
      for (int d = 0; d < 2; d++) begin
        int cap;
        cap = (d == 0) ? int'(cfg.port_read_headers[p]) : int'(cfg.port_write_headers[p]);
        if (port_hdr[p][d] > port_hdr_before[p][d] && port_hdr[p][d] > cap) begin
          fail($sformatf("port %0d direction %0d holds %0d headers, cap %0d", p, d,
                         port_hdr[p][d], cap));
        end
      end
    end
  endtask

  task automatic sample();
    int grant_entry;

    // Heads against the class lists, and their flags
    for (int l = 0; l < NumLists; l++) begin
      rq_head_t h;
      h = view(l);
      if (expected_known && (h.valid !== expected_view[l].valid ||
                             (h.valid && h !== expected_view[l]))) begin
        fail($sformatf("list %0d shows another head than the one offered for it", l));
      end
      if (h.valid) begin
        if (lists[l].size() == 0) begin
          fail($sformatf("list %0d shows a head but is empty", l));
        end else begin
          int e;
          e = lists[l][0];
          if (h.port !== entry_port[e] || h.id !== entry_req[e].id ||
              h.cost !== entry_req[e].cost || h.lines_m1 !== entry_req[e].lines_m1 ||
              h.atomic !== entry_req[e].atomic || h.seq !== entry_seq[e] ||
              h.peer !== peer_t'(entry_peer[e])) begin
            fail($sformatf("list %0d head does not match entry %0d", l, e));
          end
        end
      end else if (lists[l].size() > 0 &&
                   cycle >= entry_appended[lists[l][0]] + AppendLatency + MoveSlack +
                   2 * (defer_grants - entry_defers0[lists[l][0]])) begin
        fail($sformatf("list %0d head missing for entry %0d, appended in cycle %0d", l,
                       lists[l][0], entry_appended[lists[l][0]]));
      end
      check_flags("head", l, head[l/2][l%2], head_flags[l/2][l%2]);
      check_flags("next", l, head_next[l/2][l%2], head_next_flags[l/2][l%2]);
    end
    if (!$onehot0(req_ready)) fail("more than one port made ready");
    for (int p = 0; p < NumPorts; p++) begin
      if (req_ready[p] && !req_valid[p]) begin
        fail($sformatf("port %0d made ready without a request", p));
      end
    end

    sample_defer();

    // ID 0 is never flagged, and its head is granted within a few cycles. It may wait while a
    // front of its port from a peer list is staged or returned.
    if (watch_id0) begin
      rq_head_t h;
      head_flags_t f;
      h = view(list_of(3, DirRead));
      f = view_flags(list_of(3, DirRead));
      if (h.valid && h.id == 0) begin
        id0_seen++;
        if (f.id_waits || f.id_deferred) fail("head of ID 0 flagged for the deferrals of ID 5");
        if (pop.valid && pop.kind == GrantHead && pop.cls == 3) id0_waited = 0;
        else id0_waited++;
        if (id0_waited > 24) fail("head of ID 0 waits");
      end else begin
        id0_waited = 0;
      end
    end

    // Heads of the next cycle, and the grant
    begin
      bit class_pop;
      class_pop = grant_pops_class(pop);
      for (int l = 0; l < NumLists; l++) begin
        expected_view[l] = (class_pop && l == list_of(pop.cls, pop.dir)) ?
            head_if_popped[l/2][l%2] : head_if_kept[l/2][l%2];
      end
      expected_known = 1;
      last_pop_list = class_pop ? list_of(pop.cls, pop.dir) : -1;
    end
    own_busy_list[1] = own_busy_list[0];
    own_list[1] = own_list[0];
    own_fold[1] = own_fold[0];
    own_busy_list[0] = -1;
    own_list[0] = -1;
    grant_entry = -1;
    if (pop.valid && pop.kind == GrantReturn) begin
      if (ret_entry < 0) begin
        fail("returned grant with an empty register");
      end else begin
        grant_entry = ret_entry;
        check_order(ret_entry);
        release_header(ret_entry);
        return_entry(ret_entry);
        ret_entry = -1;
      end
    end else if (pop.valid) begin
      int l;
      l = list_of(pop.cls, pop.dir);
      if (lists[l].size() == 0) begin
        fail("grant of an empty list");
      end else begin
        int e;
        e = lists[l].pop_front();
        grant_entry = e;
        if (grant_defers(pop)) begin
          if (!defer_ok) fail("testbench deferred without defer_ok_o");
          defer_entry(e, pop.kind);
          own_list[0] = port_list_of(e);
          own_fold[0] = fold_of(entry_req[e].id);
          if (pop.kind == GrantDeferPort) own_busy_list[0] = port_list_of(e);
          defer_grants++;
          if (req_valid & req_ready) defer_with_enqueue++;
        end else begin
          bit ahead;
          ahead = 1'b0;
          foreach (deferred[i]) begin
            int d;
            d = deferred[i];
            ahead |= entry_port[d] == entry_port[e] && entry_req[d].dir == entry_req[e].dir &&
                entry_req[d].id == entry_req[e].id;
          end
          if (ahead) fail($sformatf("entry %0d granted past a deferred request of its ID", e));
          check_order(e);
          release_header(e);
        end
      end
    end
    if (pop.valid && refill_req && pop.kind != GrantReturn) fail("testbench granted in a refill");

    // Popped entries, exactly PopLatency after the grant
    if (pops_due.size() > 0 && pops_due[0].due == cycle) begin
      pop_due_t d;
      d = pops_due.pop_front();
      if (!pop_valid) begin
        fail($sformatf("entry %0d not popped on time", d.entry));
      end else if (pop_out.entry !== rq_entry_t'(d.entry) || pop_out.req !== d.req ||
                   pop_out.port !== d.port || pop_out.peer !== peer_t'(d.peer) ||
                   (d.req.dir == DirWrite &&
                    (pop_out.block !== d.block || pop_out.sparse !== d.sparse))) begin
        fail($sformatf("popped entry %0d content wrong (peer %0d, expected %0d)", d.entry,
                       pop_out.peer, d.peer));
      end
      if (d.req.dir == DirWrite) begin
        pjobs.push_back('{block: d.block, last_line: int'(d.req.addr[7:6]) + int'(d.req.lines_m1),
                        line: int'(d.req.addr[7:6])});
      end
    end else if (pop_valid) begin
      fail("unexpected pop");
    end

    // Enqueue
    for (int p = 0; p < NumPorts; p++) begin
      if (req_valid[p] && req_ready[p]) begin
        int e;
        e = int'(alloc_entry);
        if (entry_held[e]) fail($sformatf("entry %0d handed out twice", e));
        reserved[req[p].cls][req[p].dir]--;
        if (reserved[req[p].cls][req[p].dir] < 0) begin
          fail($sformatf("port %0d class %0d enqueued without a reservation", p, req[p].cls));
        end
        taken[p][0].count--;
        if (taken[p][0].count == 0) void'(taken[p].pop_front());
        entry_held[e] = 1'b1;
        entry_req[e] = req[p];
        entry_port[e] = port_t'(p);
        entry_class[e] = req[p].cls;
        entry_deferred[e] = 1'b0;
        req_pending[p] = 1'b0;
        enqueues++;
        if (req[p].dir == DirWrite) begin
          if (block_held[alloc_block]) fail($sformatf("block %0d handed out twice", alloc_block));
          block_held[alloc_block] = 1'b1;
          block_class[alloc_block] = req[p].cls;
          block_port[alloc_block] = port_t'(p);
          entry_block[e] = alloc_block;
          wjobs[p].push_back('{entry: e, block: alloc_block, cls: req[p].cls,
                             last_line: int'(req[p].addr[7:6]) + int'(req[p].lines_m1),
                             line: int'(req[p].addr[7:6]), sparse: logic'($urandom_range(1))});
        end else begin
          entry_peer[e] = peer_of_node(req[p].dst_node, int'(cfg_in.peer_shift));
          entry_appended[e] = cycle;
          entry_defers0[e] = defer_grants_before[1];
          entry_seq[e] = next_seq;
          next_seq++;
          append_order++;
          entry_order[e] = append_order;
          lists[list_of(req[p].cls, DirRead)].push_back(e);
        end
      end
    end

    // Write data, which commits a write with its last line
    if (!$onehot0(wdata_ready)) fail("more than one write data port made ready");
    for (int p = 0; p < NumPorts; p++) begin
      if (wdata_valid[p] && wdata_ready[p]) begin
        wjob_t job;
        job = wjobs[p][0];
        block_data[job.block][job.line] = wline_data[p];
        block_strb[job.block][job.line] = wline_strb[p];
        if (job.line == job.last_line) begin
          void'(wjobs[p].pop_front());
          entry_sparse[job.entry] = job.sparse;
          entry_peer[job.entry] = peer_of_node(entry_req[job.entry].dst_node,
                                               int'(cfg_in.peer_shift));
          entry_appended[job.entry] = cycle;
          entry_defers0[job.entry] = defer_grants_before[1];
          entry_seq[job.entry] = next_seq;
          next_seq++;
          append_order++;
          entry_order[job.entry] = append_order;
          lists[list_of(job.cls, DirWrite)].push_back(job.entry);
        end else begin
          wjobs[p][0].line++;
        end
      end
    end

    sample_packer();
    sample_reservations();

    // State the checks of the next cycle compare with
    ret_cleared = pop.valid && pop.kind == GrantReturn;
    ret_expected = ret_if_kept;
    ret_expected_known = !ret_cleared;
    for (int p = 0; p < NumPorts; p++) room_before[p] = port_room[p];
    class_limited_before = class_limited;
    peer_limited_before2 = peer_limited_before;
    limits_on_before2 = limits_on_before;
    peer_limited_before = peer_limited_in;
    limits_on_before = peer_limits_on_in;
    staged_load_before = u_dut.u_defer.stage_load;
    front_due_before = front_due_in;
    defer_grants_before[1] = defer_grants_before[0];
    defer_grants_before[0] = defer_grants;
    grant_q[2] = grant_q[1];
    grant_entry_q[2] = grant_entry_q[1];
    grant_q[1] = grant_q[0];
    grant_entry_q[1] = grant_entry_q[0];
    grant_q[0] = pop;
    grant_entry_q[0] = grant_entry;
    cycle++;
  endtask

  // One process drives and samples every cycle, and the phases only set its knobs
  bit loop_on;
  event sampled;

  // The phases set the configuration, the limits and the due classes right after the rising
  // edge, and the queue's flops in that time slot may see either value. We pass them on at the
  // falling edge.
  always begin
    @(negedge clk);
    cfg_in = cfg;
    peer_limited_in = peer_limited;
    peer_deep_in = peer_limited & deep_mask;
    peer_limits_on_in = peer_limits_on;
    front_due_in = front_due;
    if (loop_on) drive();
    @(posedge clk);
    if (loop_on) sample();
    ->sampled;
  end

  task automatic step(int unsigned cycles);
    repeat (cycles) @(sampled);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------------------------

  task automatic reset_model();
    last_pop_list = -1;
    expected_known = 0;
    own_busy_list = '{-1, -1};
    own_list = '{-1, -1};
    own_fold = '{0, 0};
    ret_entry = -1;
    ret_expected_known = 0;
    ret_cleared = 0;
    deferred.delete();
    foreach (row_count[r]) begin
      row_count[r] = 0;
      row_list[r] = -1;
      row_queue[r].delete();
      row_emptied_at[r] = -100;
    end
    foreach (known[l]) known[l].delete();
    limit_pending.delete();
    foreach (row_moved_at[r]) row_moved_at[r] = -100;
    foreach (id_bit[p, d, f]) begin
      id_bit[p][d][f] = 1'b0;
      bit_set_at[p][d][f] = -100;
      bit_cleared_at[p][d][f] = -100;
    end
    foreach (last_id_order[p, d, i]) last_id_order[p][d][i] = 0;
    for (int l = 0; l < NumPortLists; l++) last_possible_port[l] = 0;
    last_possible_peer = 0;
    defer_grants_before = '{defer_grants, defer_grants};
    for (int i = 0; i < 3; i++) begin
      grant_q[i] = '0;
      grant_entry_q[i] = -1;
    end
    for (int p = 0; p < NumPorts; p++) begin
      port_hdr[p] = '{0, 0};
      port_blk[p] = 0;
      room_before[p] = '0;
      script[p].delete();
    end
    class_limited_before = '0;
    peer_limited_before = '0;
    peer_limited_before2 = '0;
    limits_on_before = 1'b0;
    limits_on_before2 = 1'b0;
    port_room = '0;
    class_limited = '0;
    peer_limited = '0;
    front_due = '0;
    for (int e = 0; e < RqEntries; e++) begin
      entry_held[e] = 1'b0;
      entry_deferred[e] = 1'b0;
    end
    for (int b = 0; b < RqBlocks; b++) block_held[b] = 1'b0;
    for (int l = 0; l < NumLists; l++) lists[l].delete();
    for (int c = 0; c < NumClasses; c++) begin
      reads_held[c] = 0;
      writes_held[c] = 0;
      blocks_held[c] = 0;
      reserved[c] = '{0, 0};
    end
    reset_drivers();
    pops_due.delete();
    next_seq = '0;
    pop = '0;
  endtask

  task automatic apply_reset();
    loop_on = 1'b0;
    rst_n = 1'b0;
    reset_model();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    loop_on = 1'b1;
  endtask

  function automatic int busy();
    int n;
    n = pops_due.size() + pjobs.size() + frees.size() + reads_due.size() + int'(flush_pending);
    for (int p = 0; p < NumPorts; p++) begin
      n += wjobs[p].size() + taken[p].size() + int'(req_pending[p]) + script[p].size();
      for (int d = 0; d < 2; d++) n += int'(shown[p][d]);
    end
    for (int l = 0; l < NumLists; l++) n += lists[l].size();
    n += deferred.size();
    return n;
  endfunction

  // Traffic of every port over all classes
  task automatic random_traffic();
    burst_percent = 30;
    req_percent = 70;
    grant_percent = 60;
    wdata_percent = 70;
    read_percent = 60;
    packer_percent = 70;
    long_percent = 20;
    room_percent = 80;
    return_percent = 70;
    class_limit_percent = 5;
    extra_defer_percent = 3;
    stall_defer_percent = 30;
    wide_id_percent = 10;
    id_count = 16;
    peer_first = 0;
    peer_count = NumPeers;
    room_all = 1'b0;
    port_stalled = '0;
    deep_mask = '0;
    port_quiet = '0;
    read_only = '0;
    held_list = -1;
    held_defers = 1'b0;
  endtask

  // Stop new bursts, free every peer and port, and run until everything is granted and
  // returned. Nothing may stay deferred or busy.
  task automatic drain(int unsigned limit);
    int unsigned waited;
    burst_percent = 0;
    for (int p = 0; p < NumPorts; p++) script[p].delete();
    req_percent = 100;
    grant_percent = 100;
    wdata_percent = 100;
    packer_percent = 100;
    return_percent = 100;
    class_limit_percent = 0;
    extra_defer_percent = 0;
    room_all = 1'b1;
    port_stalled = '0;
    deep_mask = '0;
    peer_limited = '0;
    held_list = -1;
    held_defers = 1'b0;
    waited = 0;
    while (busy() != 0 && waited < limit) begin
      step(1);
      waited++;
    end
    if (busy() != 0) begin
      fail($sformatf("queue did not drain in %0d cycles, %0d deferred requests left", limit,
                     deferred.size()));
    end
    step(PeerBusySlack + 4);
    if (port_busy != '0 || ret_head.head.valid || defer_status.peer_busy) begin
      fail("deferred lists or the returned register busy after the drain");
    end
    for (int c = 0; c < NumClasses; c++) begin
      if (reads_held[c] != 0 || writes_held[c] != 0 || blocks_held[c] != 0) begin
        fail($sformatf("class %0d still counted in the model after the drain", c));
      end
    end
  endtask

  task automatic set_caps(int min_headers, int reads, int writes);
    for (int c = 0; c < NumClasses; c++) begin
      cfg.min_headers[c] = RqEntryWidth'(min_headers);
      cfg.min_write_headers[c] = RqEntryWidth'(min_headers / 2);
      cfg.min_blocks[c] = RqBlockWidth'(min_headers / 2);
    end
    for (int p = 0; p < NumPorts; p++) begin
      cfg.port_read_headers[p] = (RqEntryWidth + 1)'(reads);
      cfg.port_write_headers[p] = (RqEntryWidth + 1)'(writes);
      cfg.port_blocks[p] = (RqBlockWidth + 1)'(RqBlocks / 4);
    end
  endtask

  // Random limited peers: a new set every period, with single flips in between
  task automatic shuffle_limits(int percent);
    for (int p = 0; p < NumPeers; p++) peer_limited[p] = $urandom_range(99) < percent;
  endtask

  task automatic run_limited(int unsigned cycles, int period, int percent);
    for (int unsigned n = 0; n < cycles; n++) begin
      if (n % period == 0) shuffle_limits(percent);
      else if ($urandom_range(99) < 2) peer_limited[$urandom_range(NumPeers - 1)] ^= 1'b1;
      step(1);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------------

  task automatic test_lists();
    int limited_percent;
    set_caps(4, 96, 64);
    step(8);
    for (int round = 0; round < 4; round++) begin
      random_traffic();
      peer_limits_on = 1'b1;
      limited_percent = 10;
      if (round == 1) begin
        // Few peers and IDs, so rows and lists are shared
        peer_count = 6;
        id_count = 6;
        return_percent = 40;
        limited_percent = 30;
      end
      if (round == 2) begin
        // Stalled ports send their heads to the port lists, and peer list fronts are moved
        for (int p = 0; p < NumPorts; p++) port_stalled[p] = $urandom_range(99) < 40;
        class_limit_percent = 15;
        wide_id_percent = 50;
      end
      if (round == 3) begin
        // Port 0 reads to P and Q, both draining, beside traffic on the other ports
        read_only[0] = 1'b1;
        id_count = 8;
      end
      for (int phase = 0; phase < 4; phase++) begin
        if (round == 2) begin
          for (int p = 0; p < NumPorts; p++) port_stalled[p] = $urandom_range(99) < 40;
          deep_mask = {$urandom(), $urandom()};
        end
        if (round == 1) peer_limits_on = phase != 2;
        if (round == 3) begin
          run_port0_two_peers(1500);
        end else begin
          run_limited(1500, 300, limited_percent);
        end
      end
      drain(20000);
      $display("lists: round %0d, %0d deferred, rule 1 %0d, rule 2 %0d, rule 3 %0d, not told %0d",
               round, deferrals, rule_row, rule_port, rule_peer, rule_unknown);
    end
    $display("lists: %0d deferred (%0d for the port), %0d loaded, %0d returned", deferrals,
             port_deferrals, loads, returns);
    $display("lists: rule 1 %0d, rule 2 %0d, rule 3 %0d, not told %0d", rule_row, rule_port,
             rule_peer, rule_unknown);
    $display("lists: %0d to port lists, %0d to peer lists", to_port_list, to_peer_list);
    $display("lists: %0d loads after a class grant of their port, %0d deferrals with an enqueue",
             loads_after_class_grant, defer_with_enqueue);
    if (deferrals < 2000 || returns != deferrals || rule_row < 100 || to_port_list < 100 ||
        waits_checked < 100 ||
        to_peer_list < 100 || rule_peer < 50 || loads_after_class_grant < 50) begin
      fail("too little deferral traffic to count");
    end
  endtask

  // Peer lists load back to back while the header pool is nearly used up, so a returned entry
  // is soon enqueued again and linked behind. LinkKept_A and the owner checks must hold.
  task automatic test_link_reuse();
    int tight_loads;
    int tight_cycles;
    int loads_before;
    set_caps(0, RqEntries, RqEntries);
    step(8);
    random_traffic();
    peer_limits_on = 1'b1;
    burst_percent = 100;
    req_percent = 100;
    grant_percent = 70;
    return_percent = 100;
    stall_defer_percent = 0;
    tight_loads = 0;
    tight_cycles = 0;
    for (int unsigned n = 0; n < 30000; n++) begin
      if (n % 100 == 0) shuffle_limits(40);
      loads_before = loads;
      step(1);
      if (u_dut.u_free.hdr_free_count <= 3) begin
        tight_cycles++;
        if (loads != loads_before) tight_loads++;
      end
    end
    drain(20000);
    $display("link reuse: %0d loads, %0d cycles and %0d loads with 3 or fewer free headers", loads,
             tight_cycles, tight_loads);
    $display("link reuse: refill read at most %0d cycles after a load, link word rewritten %0d %s",
             longest_read, shortest_rewrite, "or more cycles after");
    $display("link reuse: %0d appends behind a front whose refill was queued", queued_tail_appends);
    if (tight_loads < 200) fail("too few loads with the header pool nearly used up");
  endtask

  // Port 0 reads to peers 1 and 2, limited now and then but draining most of the time
  task automatic run_port0_two_peers(int unsigned cycles);
    for (int unsigned n = 0; n < cycles; n++) begin
      if (n % 100 == 0) begin
        shuffle_limits(30);
        peer_limited[1] = $urandom_range(99) < 30;
        peer_limited[2] = $urandom_range(99) < 30;
      end
      if (!shown[0][DirRead] && script[0].size() == 0 && $urandom_range(99) < 40) begin
        burst_t b;
        b = random_burst(0, DirRead);
        b.peer = 1 + $urandom_range(1);
        script[0].push_back(b);
      end
      step(1);
    end
  endtask

  // One ID alternating between a limited peer A and a free peer B, and ID 0 of the same port to
  // B in another class, never deferred and granted directly
  task automatic test_id_order();
    int peer_a;
    int peer_b;
    peer_a = 10;
    peer_b = 11;
    set_caps(4, 128, 64);
    step(8);
    random_traffic();
    burst_percent = 0;
    read_only = '1;
    peer_limits_on = 1'b1;
    class_limit_percent = 0;
    extra_defer_percent = 0;
    room_all = 1'b1;
    grant_percent = 100;
    id0_seen = 0;
    id0_waited = 0;
    id5_free_deferred = 0;
    watch_free_peer = peer_b;
    watch_id0 = 1'b1;
    for (int n = 0; n < 6000; n++) begin
      // A is limited for 300 cycles out of every 400
      peer_limited[peer_a] = (n % 400) < 300;
      if (script[0].size() < 2 && $urandom_range(99) < 30) begin
        burst_t b;
        b.dir = DirRead;
        b.count = 1;
        b.atomic = 1'b0;
        if ($urandom_range(2) == 0) begin
          b.id = 0;
          b.cls = 3;
          b.peer = peer_b;
        end else begin
          b.id = 5;
          b.cls = 2;
          b.peer = $urandom_range(1) ? peer_a : peer_b;
        end
        script[0].push_back(b);
      end
      step(1);
    end
    $display("id_order: %0d deferred, %0d of ID 5 to the free peer, %0d cycles of ID 0 heads",
             deferrals, id5_free_deferred, id0_seen);
    if (id5_free_deferred < 20 || id0_seen < 100) fail("too little ID traffic to count");
    drain(10000);
    watch_id0 = 1'b0;
  endtask

  // Limited peers collect about 300 requests on 20 peer lists, then every limit is cleared
  // while the ports keep issuing. Each list of n requests empties within max(6, 2k) * (n + 1)
  // cycles with k lists loadable, and 32 cycles of pipeline.
  task automatic test_drain();
    int unsigned start;
    int unsigned waited;
    int unsigned bound;
    int lengths[NumDeferLists];
    int longest;
    int lists_busy;
    set_caps(0, RqEntries / 4, RqEntries / 4);
    step(8);
    random_traffic();
    peer_first = 20;
    peer_count = 20;
    read_percent = 75;
    class_limit_percent = 0;
    extra_defer_percent = 0;
    room_all = 1'b1;
    return_percent = 100;
    peer_limits_on = 1'b1;
    for (int p = 0; p < NumPeers; p++) peer_limited[p] = p >= 20 && p < 40;
    waited = 0;
    while (deferred.size() < 300 && waited < 20000) begin
      step(1);
      waited++;
    end
    if (deferred.size() < 300) fail($sformatf("only %0d requests deferred", deferred.size()));

    // Clear the limits. Heads flagged before see the change within three cycles.
    peer_limited = '0;
    step(ShowLatency);
    start = cycle;
    foreach (lengths[l]) lengths[l] = 0;
    foreach (deferred[i]) begin
      if (entry_list[deferred[i]] < 0) fail("drain test cannot tell a request's list");
      else lengths[entry_list[deferred[i]]]++;
    end
    longest = 0;
    lists_busy = 0;
    foreach (lengths[l]) begin
      longest = max_int(longest, lengths[l]);
      lists_busy += lengths[l] > 0;
    end
    bound = max_int(6, 2 * lists_busy) * (longest + 1) + 32;
    waits_seen = 0;
    waited = 0;
    while (deferred.size() > 0 && waited < 4 * bound) begin
      step(1);
      waited++;
    end
    $display("drain: %0d lists, longest %0d, empty after %0d cycles, bound %0d, %0d waits",
             lists_busy, longest, cycle - start, bound, waits_seen);
    if (deferred.size() > 0 || cycle - start > bound) begin
      fail($sformatf("lists empty after %0d cycles, bound %0d", cycle - start, bound));
    end
    if (waits_seen == 0) fail("no head waited for its list");
    drain(10000);
  endtask

  // A request on P's list is loaded, or moved with port 0 refusing it, while a request of its
  // row for another peer is deferred behind it at every offset around the load or move
  // Peers 20 to 39 stay limited for good. Their lists return nothing while no class is due, and
  // every front once all classes are due. The queue reports the classes of the held fronts and
  // each front it loads past its limits.
  task automatic test_front_due();
    int unsigned waited;
    int unsigned held_count;
    int unsigned taken_seen;
    int unsigned loads_start;
    int unsigned returns_start;
    set_caps(0, RqEntries / 4, RqEntries / 4);
    step(8);
    random_traffic();
    peer_first = 20;
    peer_count = 20;
    read_percent = 75;
    class_limit_percent = 0;
    extra_defer_percent = 0;
    room_all = 1'b1;
    return_percent = 100;
    peer_limits_on = 1'b1;
    for (int p = 0; p < NumPeers; p++) peer_limited[p] = p >= 20 && p < 40;
    waited = 0;
    while (deferred.size() < 100 && waited < 20000) begin
      step(1);
      waited++;
    end
    if (deferred.size() < 100) fail($sformatf("only %0d requests deferred", deferred.size()));
    burst_percent = 0;
    step(200);

    // Held for good while no class is due
    returns_start = returns;
    held_count = 0;
    for (int n = 0; n < 500; n++) begin
      step(1);
      held_count += front_held != '0;
    end
    if (returns != returns_start) fail($sformatf("%0d requests returned to limited peers",
                                                 returns - returns_start));
    if (held_count != 500) fail($sformatf("held fronts reported in %0d of 500 cycles", held_count));

    // Every class due: the lists return past their limits
    front_due = '1;
    loads_start = loads;
    taken_seen = 0;
    waited = 0;
    while (deferred.size() > 0 && waited < 20000) begin
      step(1);
      waited++;
      taken_seen += $countones(front_taken);
    end
    if (deferred.size() > 0) fail($sformatf("%0d requests still deferred with every class due",
                                            deferred.size()));
    step(2);
    taken_seen += $countones(front_taken);
    $display("front_due: lists empty %0d cycles after every class was due, %0d loads, %0d taken past their limits",
             waited, loads - loads_start, taken_seen);
    if (taken_seen != loads - loads_start) begin
      fail($sformatf("%0d fronts reported taken past their limits, %0d loaded", taken_seen,
                     loads - loads_start));
    end
    front_due = '0;
    drain(10000);
  endtask

  task automatic test_append();
    int peer_p;
    int peer_q;
    set_caps(4, 128, 64);
    step(8);
    peer_p = 30;
    peer_q = 31;
    for (int variant = 0; variant < 2; variant++) begin
      for (int offset = 0; offset < 12; offset++) begin
        burst_t b;
        random_traffic();
        port_quiet = '1;
        read_only = '1;
        class_limit_percent = 0;
        extra_defer_percent = 0;
        room_all = 1'b1;
        grant_percent = 100;
        return_percent = 100;
        peer_limits_on = 1'b1;
        peer_limited = '0;
        peer_limited[peer_p] = 1'b1;
        peer_limited[peer_q] = 1'b1;

        // r1 (ID 5) to P's list, then r2 (ID 5 as well, to Q) held at the head of class 4
        b = '{cls: 2, dir: DirRead, count: 1, atomic: 1'b0, id: 5, peer: peer_p};
        script[0].push_back(b);
        step(20);
        held_list = list_of(4, DirRead);
        held_until = '1;
        held_defers = 1'b1;
        b = '{cls: 4, dir: DirRead, count: 1, atomic: 1'b0, id: 5, peer: peer_q};
        script[0].push_back(b);
        step(20);

        // P is freed, and r2 is deferred offset cycles later. Requests on P's list return with
        // P, and r2 does so with Q still limited.
        if (variant == 1) port_stalled[0] = 1'b1;
        peer_limited[peer_p] = 1'b0;
        held_until = cycle + offset;
        step(40);
        if (variant == 0 && known[NumPortLists+peer_p].size() > 0) begin
          fail($sformatf("entry %0d of peer %0d still on the list of free peer %0d",
                         known[NumPortLists+peer_p][0], peer_q, peer_p));
        end
        port_stalled = '0;
        peer_limited = '0;
        drain(2000);
      end
    end

    // Back-to-back deferrals to one peer list from four ports, with enqueues beside them
    random_traffic();
    peer_limits_on = 1'b1;
    peer_first = peer_p;
    peer_count = 1;
    burst_percent = 60;
    grant_percent = 100;
    return_percent = 20;
    room_all = 1'b1;
    for (int round = 0; round < 10; round++) begin
      peer_limited[peer_p] = 1'b1;
      step(200);
      peer_limited[peer_p] = 1'b0;
      step(100);
    end
    $display("append: %0d deferred, %0d back to back, %0d with an enqueue", deferrals,
             back_to_back, defer_with_enqueue);
    if (back_to_back < 50 || defer_with_enqueue < 20) fail("too few back-to-back deferrals");
    drain(10000);
  endtask

  // Per-request wait bound of the deferred lists. With the bucket term at zero the bound of a
  // request at position n is max(6, 2k) * n plus the bound's fixed 64 cycles (one epoch of
  // fill). The bench frees the lists itself, so no epoch passes before the lift and those 64
  // cycles are all the pipeline gets. The port lists, with per-peer mode off, get the same.
  localparam int unsigned BoundAllowance = 64;
  localparam int unsigned BoundPeerBase = 40;
  localparam int unsigned BoundFirstClassId = 8;

  typedef struct {
    int entry;
    int list;
    int position;
    int loaded;
    int returned;
  } wait_t;

  int unsigned bound_cases;
  int unsigned bound_missed;
  int unsigned case_missed;

  function automatic int bound_port(bit port_mode, int j);
    return port_mode ? j / 2 : j % NumPorts;
  endfunction

  function automatic int bound_list(bit port_mode, int j);
    return port_mode ? j : int'(NumPortLists) + int'(BoundPeerBase) + j;
  endfunction

  // Class traffic on the given ports, with IDs and peers of its own, so it is granted directly
  task automatic bound_traffic(bit [NumPorts-1:0] ports);
    for (int p = 0; p < NumPorts; p++) begin
      if (ports[p] && script[p].size() == 0 && $urandom_range(99) < 40) begin
        burst_t b;
        b = random_burst(p, $urandom_range(99) < 60 ? DirRead : DirWrite);
        b.id = axi_id_t'(BoundFirstClassId + $urandom_range(7));
        b.cls = class_of(p, b.id);
        b.peer = $urandom_range(BoundPeerBase - 1);
        script[p].push_back(b);
      end
    end
  endtask

  task automatic bound_case(bit port_mode, bit with_traffic, int k, int n);
    wait_t waits[$];
    bit tracked[RqEntries];
    bit list_used[NumDeferLists];
    bit [NumPorts-1:0] traffic_ports;
    int unsigned t0;
    int unsigned waited;
    int unsigned limit;
    int lists_used;
    int left;
    int worst;
    real worst_ratio;
    real worst_turn;
    int worst_front_wait;

    case_missed = 0;
    random_traffic();
    port_quiet = '1;
    burst_percent = 0;
    grant_percent = 100;
    return_percent = 100;
    req_percent = 100;
    class_limit_percent = 0;
    extra_defer_percent = 0;
    stall_defer_percent = 100;
    wide_id_percent = 0;
    room_all = 1'b1;
    peer_limits_on = !port_mode;
    peer_limited = '0;
    port_stalled = '0;

    // Build k lists of n requests, list j with ID j
    for (int j = 0; j < k; j++) begin
      if (port_mode) port_stalled[bound_port(port_mode, j)] = 1'b1;
      else peer_limited[BoundPeerBase+j] = 1'b1;
    end
    step(4);
    for (int i = 0; i < n; i++) begin
      for (int j = 0; j < k; j++) begin
        burst_t b;
        int p;
        p = bound_port(port_mode, j);
        b.dir = (port_mode && j % 2 == 1) ? DirWrite : DirRead;
        b.id = axi_id_t'(j);
        b.cls = class_of(p, b.id);
        b.count = 1;
        b.atomic = 1'b0;
        b.peer = BoundPeerBase + j;
        script[p].push_back(b);
      end
    end
    waited = 0;
    while (deferred.size() < k * n && waited < 20 * k * n + 200) begin
      step(1);
      waited++;
    end
    step(PeerBusyLatency + 4);
    foreach (tracked[e]) tracked[e] = 1'b0;
    for (int j = 0; j < k; j++) begin
      int l;
      l = bound_list(port_mode, j);
      if (known[l].size() != n) begin
        fail($sformatf("drain bound: list %0d holds %0d requests, %0d wanted", l, known[l].size(),
                       n));
      end
      foreach (known[l][i]) begin
        waits.push_back('{entry: known[l][i], list: l, position: i + 1, loaded: -1,
                          returned: -1});
        tracked[known[l][i]] = 1'b1;
      end
    end
    if (waits.size() != k * n || deferred.size() != k * n) begin
      fail($sformatf("drain bound: %0d requests deferred, %0d on the lists, %0d wanted",
                     deferred.size(), waits.size(), k * n));
    end

    // Free every list at once. The queue sees the lift in cycle t0.
    traffic_ports = '0;
    if (with_traffic) begin
      for (int p = 0; p < NumPorts; p++) begin
        bit has_list;
        has_list = 1'b0;
        for (int j = 0; j < k; j++) has_list |= bound_port(port_mode, j) == p;
        traffic_ports[p] = !port_mode || !has_list;
      end
    end
    foreach (list_used[l]) list_used[l] = 1'b0;
    for (int j = 0; j < k; j++) list_used[bound_list(port_mode, j)] = 1'b1;
    peer_limited = '0;
    port_stalled = '0;
    t0 = cycle;
    limit = 4 * (max_int(6, 2 * k) * n + BoundAllowance);
    left = waits.size();
    waited = 0;
    while (left > 0 && waited < limit) begin
      bound_traffic(traffic_ports);
      step(1);
      waited++;
      foreach (waits[i]) begin
        int e;
        e = waits[i].entry;
        if (waits[i].returned >= 0) continue;
        if (waits[i].loaded < 0 && entry_loaded[e]) waits[i].loaded = int'(cycle - 1 - t0);
        if (!entry_deferred[e]) begin
          waits[i].returned = int'(cycle - 1 - t0);
          if (waits[i].loaded < 0) waits[i].loaded = waits[i].returned;
          tracked[e] = 1'b0;
          left--;
        end
      end

      // Class heads deferred meanwhile make their lists loadable as well
      foreach (deferred[i]) begin
        int e;
        e = deferred[i];
        if (!tracked[e]) list_used[entry_list[e] >= 0 ? entry_list[e] : port_list_of(e)] = 1'b1;
      end
    end
    lists_used = 0;
    foreach (list_used[l]) lists_used += list_used[l];

    // Per request against the bound, and the list spacing
    worst = -1;
    worst_ratio = 0.0;
    worst_turn = 0.0;
    worst_front_wait = 0;
    foreach (waits[i]) begin
      int bound;
      int front;
      real ratio;
      bound = max_int(6, 2 * lists_used) * waits[i].position + int'(BoundAllowance);
      if (waits[i].returned < 0) begin
        fail($sformatf("drain bound: entry %0d at position %0d of list %0d not returned",
                       waits[i].entry, waits[i].position, waits[i].list));
        continue;
      end
      ratio = real'(waits[i].returned) / real'(bound);
      if (worst < 0 || ratio > worst_ratio) begin
        worst = i;
        worst_ratio = ratio;
      end
      front = 0;
      if (waits[i].position > 1) begin
        front = waits[i-1].loaded;
        if (waits[i].position == n) begin
          real turn;
          turn = real'(waits[i].returned - waits[i-n+1].returned) / real'(n - 1);
          if (turn > worst_turn) worst_turn = turn;
        end
      end
      worst_front_wait = max_int(worst_front_wait, waits[i].returned - front);

      // Only the first two misses of a case are told, the table gives the worst
      if (waits[i].returned > bound) begin
        bound_missed++;
        case_missed++;
        if (trace || case_missed <= 2) begin
          fail($sformatf({"drain bound: %s lists, k %0d, n %0d, %s: entry %0d at position %0d ",
                          "of list %0d, front at %0d, returned at %0d, bound %0d"},
                         port_mode ? "port" : "peer", lists_used, n,
                         with_traffic ? "traffic" : "quiet", waits[i].entry, waits[i].position,
                         waits[i].list, front, waits[i].returned, bound));
        end else begin
          errors++;
        end
      end
    end
    // Worst request against its bound, cycles per turn of the slowest list, the longest wait
    // from front to return and the misses
    if (worst >= 0) begin
      $display("drain bound: %-4s  %-7s  %2d  %4d  %2d  %8d  %6d  %5d  %4d  %5.2f  %5.1f  %5d  %5d",
               port_mode ? "port" : "peer", with_traffic ? "traffic" : "quiet", k, lists_used, n,
               waits[worst].position, waits[worst].returned,
               max_int(6, 2 * lists_used) * waits[worst].position + int'(BoundAllowance),
               max_int(6, 2 * lists_used), worst_ratio, worst_turn, worst_front_wait,
               case_missed);
    end
    bound_cases++;
    drain(10000);
  endtask

  // k = 1, 2, 3, 4 and 8 lists of 4 and 16 requests, quiet and beside class traffic, on peer
  // lists and then on port lists with per-peer mode off. Port lists fill every port at k = 8,
  // which leaves no port for class traffic there.
  task automatic test_drain_bound();
    int ks[5] = '{1, 2, 3, 4, 8};
    int ns[2] = '{4, 16};
    set_caps(0, 128, 64);
    drain(2000);
    bound_cases = 0;
    bound_missed = 0;
    $display({"drain bound: mode  traffic   k  used   n  position  cycles  bound  turn  ratio",
              "   seen  front  over"});
    for (int mode = 0; mode < 2; mode++) begin
      for (int traffic = 0; traffic < 2; traffic++) begin
        foreach (ks[i]) begin
          foreach (ns[j]) begin
            if (mode == 1 && traffic == 1 && ks[i] == 8) continue;
            bound_case(mode == 1, traffic == 1, ks[i], ns[j]);
          end
        end
      end
    end
    $display("drain bound: %0d cases, %0d requests over their bound", bound_cases, bound_missed);
  endtask

  // A staged front of peer A is dropped by A's limit in the cycle the picker reads the front of
  // peer B. The dropped front must come back with A, and StageOnce_A must hold.
  int unsigned drop_picks;
  int unsigned drops_seen;

  always @(posedge clk) begin
    if (rst_n && loop_on && u_dut.u_defer.u_peer.stage_drop_i) begin
      drops_seen <= drops_seen + 1;
      if (u_dut.u_defer.u_peer.pick &&
          u_dut.u_defer.u_peer.pick_peer != u_dut.u_defer.u_peer.stage_peer_q) begin
        drop_picks <= drop_picks + 1;
      end
    end
  end

  task automatic test_drop_pick();
    int peer_a;
    int peer_b;
    int unsigned waited;
    int dropped[$];
    int dropped_back;
    set_caps(4, 128, 64);
    step(8);
    peer_a = 50;
    peer_b = 51;
    drop_picks = 0;
    drops_seen = 0;
    dropped_back = 0;
    for (int round = 0; round < 24; round++) begin
      int picks_before;
      random_traffic();
      port_quiet = '1;
      read_only = '1;
      class_limit_percent = 0;
      extra_defer_percent = 0;
      room_all = 1'b1;
      grant_percent = 100;
      return_percent = 100;
      peer_limits_on = 1'b1;
      peer_limited = '0;
      peer_limited[peer_a] = 1'b1;
      peer_limited[peer_b] = 1'b1;

      // Three requests on each list, from two ports and IDs
      for (int i = 0; i < 3; i++) begin
        burst_t b;
        b = '{cls: 2, dir: DirRead, count: 1, atomic: 1'b0, id: 3, peer: peer_a};
        script[0].push_back(b);
        b = '{cls: 5, dir: DirRead, count: 1, atomic: 1'b0, id: 7, peer: peer_b};
        script[1].push_back(b);
      end
      waited = 0;
      while ((known[NumPortLists+peer_a].size() < 3 || known[NumPortLists+peer_b].size() < 3) &&
             waited < 400) begin
        step(1);
        waited++;
      end
      if (known[NumPortLists+peer_a].size() < 3 || known[NumPortLists+peer_b].size() < 3) begin
        fail($sformatf("drop pick: lists of peers %0d and %0d hold %0d and %0d requests", peer_a,
                       peer_b, known[NumPortLists+peer_a].size(),
                       known[NumPortLists+peer_b].size()));
      end
      step(PeerBusyLatency);

      // The returned register stays full, so a staged front waits for its load. We free both
      // peers and limit the one staged, a few cycles in, while the other list is ready.
      return_percent = 0;
      peer_limited[peer_a] = 1'b0;
      peer_limited[peer_b] = 1'b0;
      step(6 + round % 5);
      picks_before = drop_picks;
      waited = 0;
      while (!u_dut.u_defer.u_peer.stage_valid_q && waited < 40) begin
        step(1);
        waited++;
      end
      if (u_dut.u_defer.u_peer.stage_valid_q) begin
        int staged_peer;
        staged_peer = int'(u_dut.u_defer.u_peer.stage_peer_q);
        dropped.push_back(int'(u_dut.u_defer.u_peer.stage_front_q.entry));
        peer_limited[staged_peer] = 1'b1;
        step(2 + round % 3);
        peer_limited[staged_peer] = 1'b0;
        if (drop_picks == picks_before) void'(dropped.pop_back());
      end

      // Free everything and let the lists drain
      return_percent = 100;
      waited = 0;
      while (dropped.size() > 0 && waited < 2000) begin
        step(1);
        waited++;
        while (dropped.size() > 0 && !entry_deferred[dropped[0]]) begin
          void'(dropped.pop_front());
          dropped_back++;
        end
      end
      foreach (dropped[i]) fail($sformatf("dropped front %0d not returned", dropped[i]));
      dropped.delete();
      drain(4000);
    end
    $display("drop pick: %0d drops, %0d in a pick cycle of another list, %0d fronts back",
             drops_seen, drop_picks, dropped_back);
    if (drop_picks == 0) fail("no front was dropped in a pick cycle of another list");
  endtask

  // A one-entry list of peer P loads while the refill of peer A holds the refill register, so
  // P's refill is queued, and deferrals to P are popped from a few cycles before that load on,
  // back to back with a second one whose tail comes through the forwarding path
  int unsigned queued_peer_cycles;
  int unsigned queued_open_cycles;

  always @(posedge clk) begin
    if (rst_n && loop_on && u_dut.u_defer.u_peer.queued_valid_q) begin
      queued_peer_cycles <= queued_peer_cycles + 1;
      if (!u_dut.u_defer.u_peer.refill_done) queued_open_cycles <= queued_open_cycles + 1;
    end
  end

  task automatic test_queued_append();
    int peer_a;
    int peer_p;
    int unsigned appends_before;
    int unsigned waited;
    set_caps(4, 128, 64);
    step(8);
    peer_a = 20;
    peer_p = 21;
    appends_before = queued_tail_appends;
    queued_peer_cycles = 0;
    queued_open_cycles = 0;
    for (int variant = 0; variant < 4; variant++) begin
      for (int offset = 0; offset < 16; offset++) begin
        burst_t b;
        random_traffic();
        port_quiet = '1;
        read_only = '1;
        class_limit_percent = 0;
        extra_defer_percent = 0;
        room_all = 1'b1;
        grant_percent = 100;
        return_percent = 100;
        peer_limits_on = 1'b1;
        peer_limited = '0;
        peer_limited[peer_a] = 1'b1;
        peer_limited[peer_p] = 1'b1;

        // One or two requests on A's list, one on P's (ID 5 of port 1), and two more of ID 5 to P
        // held at the head of class 4
        for (int i = 0; i < 1 + int'(variant < 2); i++) begin
          b = '{cls: 2, dir: DirRead, count: 1, atomic: 1'b0, id: 3, peer: peer_a};
          script[0].push_back(b);
        end
        b = '{cls: 1, dir: DirRead, count: 1, atomic: 1'b0, id: 5, peer: peer_p};
        script[1].push_back(b);
        step(30);
        held_list = list_of(4, DirRead);
        held_until = '1;
        held_defers = 1'b1;
        b = '{cls: 4, dir: DirRead, count: 2, atomic: 1'b0, id: 5, peer: peer_p};
        script[1].push_back(b);
        step(30);

        // Class traffic on ports 2 and 3 keeps the class lists popping, which holds off the
        // refill reads
        if (variant % 2 == 1) begin
          port_quiet[2] = 1'b0;
          port_quiet[3] = 1'b0;
          burst_percent = 80;
          peer_first = 0;
          peer_count = 8;
        end
        step(4);
        peer_limited[peer_a] = 1'b0;
        peer_limited[peer_p] = 1'b0;
        held_until = cycle + offset;
        waited = 0;
        while (known[NumPortLists+peer_p].size() > 0 && waited < 200) begin
          step(1);
          waited++;
        end
        held_list = -1;
        held_defers = 1'b0;
        drain(4000);
      end
    end
    $display("queued append: %0d appends behind a queued front, %0d cycles with a queued %s",
             queued_tail_appends - appends_before, queued_peer_cycles, "refill");
    $display("queued append: %0d cycles with a queued refill while the first one was not done",
             queued_open_cycles);
    // The block cannot append while a refill is queued (NoAppendWhileQueued_A), so the stimulus
    // aimed at that case must queue refills and still find no such append
    if (queued_peer_cycles == 0) fail("no refill was queued");
    if (queued_tail_appends != appends_before) fail("an append met a queued refill");
  endtask

  initial begin
    int unsigned seed;
    string test;
    errors = 0;
    cycle = 0;
    grants = 0;
    enqueues = 0;
    deferrals = 0;
    port_deferrals = 0;
    returns = 0;
    loads = 0;
    defer_grants = 0;
    rule_row = 0;
    rule_port = 0;
    rule_peer = 0;
    rule_unknown = 0;
    to_port_list = 0;
    to_peer_list = 0;
    loads_after_class_grant = 0;
    waits_seen = 0;
    waits_checked = 0;
    id_deferred_seen = 0;
    limited_seen = 0;
    defer_with_enqueue = 0;
    back_to_back = 0;
    peer_busy_checked = 0;
    port_busy_checked = 0;
    append_order = 0;
    trace = $test$plusargs("TRACE");
    last_defer_list = -1;
    last_defer_cycle = 0;
    watch_id0 = 1'b0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg = '0;
    cfg.peer_shift = ($clog2(PeerShiftMax + 1))'($urandom_range(PeerShiftMax));
    set_caps(4, 64, 64);
    random_traffic();
    peer_limits_on = 1'b0;
    apply_reset();
    step(5);

    if (!$value$plusargs("TEST=%s", test)) test = "lists";
    case (test)
      "lists": test_lists();
      "id_order": test_id_order();
      "drain": test_drain();
      "append": test_append();
      "drain_bound": test_drain_bound();
      "link_reuse": test_link_reuse();
      "drop_pick": test_drop_pick();
      "queued_append": test_queued_append();
      "front_due": test_front_due();
      default: fail($sformatf("no test %s", test));
    endcase

    $display("%0d enqueued, %0d granted, %0d deferred, %0d returned", enqueues, grants, deferrals,
             returns);
    $display("flags seen: %0d id_waits, %0d id_deferred, %0d peer_limited", waits_seen,
             id_deferred_seen, limited_seen);
    $display("busy checks: %0d of port lists, %0d of PEER_BUSY, %0d heads behind a limited list",
             port_busy_checked, peer_busy_checked, waits_checked);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
