// Request queue unit testbench

module tb_req_queue;
  import tl_pkg::*;

  localparam int unsigned NumLists = 2 * NumClasses;
  localparam int unsigned AppendLatency = 3;
  localparam int unsigned LevelMax = (1 << RoomLevelWidth) - 1;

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
  rq_ret_head_t ret_head;
  rq_ret_head_t ret_if_kept;
  logic [NumPortLists-1:0] port_busy;
  logic [NumPortLists-1:0] port_drain;
  logic [NumPortLists-1:0] port_limited;
  logic [NumPortLists-1:0] port_stalling;
  logic defer_ok;
  logic refill_req;
  logic [NumPeers-1:0] peer_limited;
  logic peer_limits_on;
  logic [NumClasses-1:0] front_due;
  logic [NumClasses-1:0] front_held;
  logic [NumClasses-1:0] front_taken;
  head_flags_t [NumClasses-1:0][1:0] head_flags;
  head_flags_t [NumClasses-1:0][1:0] head_next_flags;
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
      .peer_limited_i    (peer_limited),
      .peer_deep_i       ('0),
      .peer_limits_on_i  (peer_limits_on),
      .front_due_i       (front_due),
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

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------------------------

  int unsigned cycle;
  int unsigned errors;
  bit debug;

  // Per entry
  rq_req_t entry_req[RqEntries];
  port_t entry_port[RqEntries];
  rq_block_t entry_block[RqEntries];
  logic entry_sparse[RqEntries];
  bit entry_held[RqEntries];
  int unsigned entry_appended[RqEntries];
  enq_seq_t entry_seq[RqEntries];
  enq_seq_t next_seq;

  // Per block
  bit block_held[RqBlocks];
  class_t block_class[RqBlocks];
  line_t block_data[RqBlocks][LinesPerBlock];
  strb_t block_strb[RqBlocks][LinesPerBlock];

  // Lists in append order
  int lists[NumLists][$];

  // Port lists, the returned register (-1 when empty) and the deferrals on their way to the
  // port lists, which the queue appends two cycles after the grant. Every deferral here is made
  // for the port, so it goes to its port list whatever the state of its ID.
  int plists[NumPortLists][$];
  int ret_entry;
  int defer_landing[$];
  int defer_popped[$];
  class_t entry_class[RqEntries];
  int unsigned entry_order[RqEntries];
  int unsigned append_order;
  int unsigned defer_grants;
  int unsigned defer_grants_start;
  int unsigned defer_grants_before;
  int unsigned entry_defers0[RqEntries];
  int unsigned deferrals;
  int unsigned returns;
  int unsigned loads;
  int unsigned refill_cycles;
  int unsigned defer_held_cycles;
  int unsigned direct_after_load;
  int unsigned link_writes;

  // Per port, reads and writes headers and blocks as the port caps count them
  int port_hdr[NumPorts][2];
  int port_blk[NumPorts];
  port_t block_port[RqBlocks];
  cfg_rq_t cfg_before;
  int unsigned cfg_changed;

  // Grant order per class, port and direction, for the scheduler that follows the port rules
  int unsigned last_order[NumClasses][NumPorts][2];

  // Occupancy per class as the reservation rule counts it, reserved or in the queue, and the
  // part still reserved for pieces to come
  int reads_held[NumClasses];
  int writes_held[NumClasses];
  int blocks_held[NumClasses];
  int reserved[NumClasses][2];

  // Pops on their way out. The entry is free again from the grant on and may be handed out
  // before it leaves on pop_o, so its contents are copied here.
  typedef struct {
    int unsigned due;
    int entry;
    rq_req_t req;
    port_t port;
    peer_t peer;
    rq_block_t block;
    logic sparse;
  } pop_due_t;
  pop_due_t pops_due[$];

  // New minimums and caps are in force this many cycles after the register write
  localparam int unsigned MinChangeCycles = 5;

  // Stimulus knobs
  int grant_percent;
  int burst_percent;
  int req_percent;
  int wdata_percent;
  int read_percent;
  int flush_percent;
  int packer_percent;
  int class_lo;
  int class_hi;
  int long_percent;
  int room_percent;
  int defer_percent;
  int return_percent;
  int limit_percent;
  int stall_percent;
  bit follow_rule;
  bit defer_only;

  // Peer lists: heads go to a few peers with a few IDs, deferrals follow the head flags, and
  // the model keeps the set of deferred entries rather than every list
  bit peer_mode;
  int peer_span;
  int id_span;
  int peer_flip_percent;
  bit deferred[RqEntries];
  int unsigned deferred_count;
  peer_t entry_peer[RqEntries];
  int entry_list[RqEntries];
  int unsigned peer_order_last[NumClasses][NumPorts][2][1<<MaxAxiIdWidth];
  int own_port_fwd[2];
  int own_fold_fwd[2];
  int unsigned moves;
  int unsigned drops;
  int unsigned staged_loads;
  int unsigned tail_forwards;
  int unsigned leave_appends;
  int unsigned leave_now_appends;
  int unsigned bypasses;
  logic [NumPeers-1:0] peer_limited_set;
  bit peer_limits_on_set;
  logic [NumClasses-1:0] front_due_set;
  bit room_all;
  int unsigned grants_port[NumPorts];
  bit [NumPorts-1:0] port_stalled;

  // A port stalled past PORT_WAIT is stalling as well, and its list returns fronts past their peers
  always_comb begin
    for (int unsigned l = 0; l < NumPortLists; l++) port_stalling[l] = port_stalled[l/2];
  end
  bit grant_one_list;
  int grant_list;
  bit flush_all;
  int unsigned grants;
  int unsigned enqueues;
  int unsigned bursts_taken;

  function automatic int list_of(class_t cls, dir_e dir);
    return 2 * int'(cls) + int'(dir);
  endfunction

  // Headers and blocks of the shared pools in use above their caps
  function automatic int shared_over();
    int shared_hdr;
    int shared_blk;
    int cap_hdr;
    int cap_blk;
    shared_use(shared_hdr, shared_blk, cap_hdr, cap_blk);
    return max_int(0, shared_hdr - cap_hdr) + max_int(0, shared_blk - cap_blk);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------------------------

  // Each port and direction shows one burst at a time, as an AXI address channel would, and
  // reports it to the queue as the ingress does: an offer from the cycle after it is first
  // shown, and a taken report in the cycle after it was taken on an open grant. A granted burst
  // that can't be taken is held with its grant. Taken bursts wait at their port until all their
  // pieces are enqueued.
  typedef struct {
    class_t cls;
    dir_e dir;
    int count;
    bit atomic;
  } burst_t;

`include "rq_drivers.svh"

  bit ghost[NumPorts][2];
  burst_t ghost_burst[NumPorts][2];
  int taken_count[NumPorts][2];
  int unsigned taken_cycle[NumPorts][2];

  bit [NumPorts-1:0] withdraw_ports;

  function automatic burst_t random_burst(dir_e dir);
    burst_t b;
    b.dir = dir;
    b.cls = class_t'($urandom_range(class_hi, class_lo));
    b.count = 1;
    if ($urandom_range(99) < long_percent) begin
      b.count = ($urandom_range(3) == 0) ? $urandom_range(RsvMax, 5) : $urandom_range(4, 2);
    end
    b.atomic = (dir == DirWrite) && (b.count == 1) && ($urandom_range(9) == 0);
    return b;
  endfunction

  function automatic rq_req_t random_req(burst_t b);
    rq_req_t r;
    int offset;
    int bytes_m1;
    logic [$bits(rq_req_t)-1:0] bits;
    for (int i = 0; i < $bits(rq_req_t); i += 32) begin
      bits[i+:32] = $urandom();
    end
    r = bits;
    r.dir = b.dir;
    r.cls = b.cls;
    r.atomic = b.atomic;
    offset = $urandom_range(BlockBytes - 1);
    bytes_m1 = r.atomic ? $urandom_range(7) : $urandom_range(BlockBytes - 1 - offset);
    if (r.atomic) begin
      offset = offset & ~(LineBytes - 1);
    end
    r.addr[BlockOffsetWidth-1:0] = offset[BlockOffsetWidth-1:0];
    r.bytes_m1 = bytes_m1[BlockOffsetWidth-1:0];
    r.lines_m1 = line_index_t'(((offset + bytes_m1) / LineBytes) - (offset / LineBytes));
    if (peer_mode) begin
      node_t upper;
      upper = r.dst_node;
      r.dst_node = node_t'($urandom_range(peer_span - 1)) << cfg.peer_shift;
      r.dst_node = r.dst_node | (upper & ~(node_t'(NumPeers - 1) << cfg.peer_shift));
      r.id = axi_id_t'($urandom_range(id_span - 1));
    end
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Drive, after the clock edge
  // ---------------------------------------------------------------------------------------------

  // The queue pops a list a cycle after its grant, so for that list the scheduler looks at the
  // entry behind the head, and so does this testbench
  int last_pop_list;
  rq_head_t expected_view[NumLists];
  bit expected_known;
  int own_defer_last;
  int own_defer_before;

  // What the queue saw in the cycle before, for the checks of its loads and flags
  port_room_t room_before[NumPorts];
  logic [NumClasses-1:0] limited_before;
  bit rg_valid;
  bit rg_valid_before;
  int rg_entry;
  int rg_entry_before;
  bit rg_stream;
  bit rg_stream_before;
  bit ret_cleared;
  rq_ret_head_t ret_expected;
  bit ret_expected_known;
  logic [NumPortLists-1:0] busy_expected;
  bit busy_expected_known;
  logic [NumPortLists-1:0] drain_before;

  // Drain flags kept while a port list's next head comes from the link RAM
  int landed_before[NumPortLists];
  int drain_hold[NumPortLists];
  logic [NumPortLists-1:0] drain_kept;
  int unsigned drain_holds;

  function automatic rq_head_t view(int l);
    return (l == last_pop_list) ? head_next[l/2][l%2] : head[l/2][l%2];
  endfunction

  function automatic head_flags_t view_flags(int l);
    return (l == last_pop_list) ? head_next_flags[l/2][l%2] : head_flags[l/2][l%2];
  endfunction

  function automatic int id_fold(axi_id_t id);
    return int'(id[3:0] ^ id[7:4]);
  endfunction

  // The scheduler's own deferrals of the last two cycles, which the flags do not show yet
  function automatic bit own_id_fwd(int pl, int fold);
    for (int i = 0; i < 2; i++) begin
      if (own_port_fwd[i] == pl && own_fold_fwd[i] == fold) return 1;
    end
    return 0;
  endfunction

  // A head under the port rules and the flags: -1 waits, otherwise the grant kind. A head of a
  // busy port list waits, and is deferred for its port only while the port stalls, which stands
  // for its age at PORT_WAIT, or when its ID has deferred requests and the list's front waits
  // for its peer. A head with nothing deferred passes a list whose front waits for its peer.
  function automatic int peer_kind(rq_head_t h, head_flags_t f, int pl, bit busy);
    bit fwd;
    bit tied;
    fwd = own_id_fwd(pl, id_fold(h.id));
    tied = f.id_waits || f.id_deferred || fwd;
    if (busy && !(f.port_pass && !fwd)) begin
      if (port_drain[pl] && own_defer_last != pl && own_defer_before != pl) return -1;
      if (port_stalled[h.port] || (port_limited[pl] && tied)) begin
        return defer_ok ? int'(GrantDeferPort) : -1;
      end
      return -1;
    end
    if (f.id_waits && !fwd) return -1;
    if (f.id_deferred || fwd) return defer_ok ? int'(GrantDefer) : -1;
    if (port_stalled[h.port]) return defer_ok ? int'(GrantDeferPort) : -1;
    if (peer_limits_on && f.peer_limited) return defer_ok ? int'(GrantDefer) : -1;
    if (defer_ok && $urandom_range(99) < defer_percent) return int'(GrantDefer);
    return int'(GrantHead);
  endfunction

  task automatic drive();
    // A withdrawn burst may still meet the grant the queue made for it a cycle ago
    if (withdraw_ports != '0) begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int d = 0; d < 2; d++) begin
          if (withdraw_ports[p] && shown[p][d] && !held[p][d]) begin
            ghost[p][d] = seen[p][d];
            ghost_burst[p][d] = shown_burst[p][d];
            shown[p][d] = 1'b0;
            seen[p][d] = 1'b0;
          end
        end
      end
      withdraw_ports = '0;
    end

    // New bursts
    for (int p = 0; p < NumPorts; p++) begin
      if ($urandom_range(99) < burst_percent) begin
        dir_e d;
        d = ($urandom_range(99) < read_percent) ? DirRead : DirWrite;
        if (!shown[p][d]) show(p, random_burst(d));
      end
    end

    drive_reports();
    drive_requests();
    drive_wdata();
    drive_room(limit_percent);

    // Peer limits
    if (peer_mode && $urandom_range(99) < peer_flip_percent) begin
      int k;
      k = $urandom_range(peer_span - 1);
      peer_limited_set[k] = !peer_limited_set[k];
    end
    peer_limited = peer_limited_set;
    peer_limits_on = peer_limits_on_set;
    front_due = front_due_set;

    // Grants from the current heads. The returned head goes first when it is taken. A class
    // head is granted or deferred, but not while the queue asks for the link RAM's read port,
    // and deferred only when the append slot is free. Under the port rules a head whose port
    // list is busy waits for it, and is deferred behind it only while its port stalls. The
    // scheduler counts its own deferral of the cycle before as busy.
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
          h = view(l);
          if (h.valid && (!grant_one_list || l == grant_list)) begin
            int pl;
            bit busy;
            bit may_defer;
            pl = 2 * int'(h.port) + (l % 2);
            busy = port_busy[pl] || own_defer_last == pl || own_defer_before == pl;
            may_defer = defer_ok && $urandom_range(99) < defer_percent;
            if (peer_mode) begin
              int kind;
              kind = peer_kind(h, view_flags(l), pl, busy);
              if (kind >= 0) begin
                candidates.push_back(l);
                kinds.push_back(grant_kind_e'(kind));
              end
            end else if (defer_only) begin
              if (defer_ok) begin
                candidates.push_back(l);
                kinds.push_back(GrantDeferPort);
              end
            end else if (follow_rule && port_stalled[h.port]) begin
              // Held by its port: deferred, never granted
              if (defer_ok && defer_percent > 0) begin
                candidates.push_back(l);
                kinds.push_back(GrantDeferPort);
              end
            end else if (follow_rule && busy) begin
              // Waits for its list
            end else begin
              candidates.push_back(l);
              kinds.push_back(may_defer ? GrantDeferPort : GrantHead);
            end
          end
        end
      end
      if (candidates.size() > 0) begin
        int i;
        int l;
        i = $urandom_range(candidates.size()-1);
        l = candidates[i];
        pop.valid = 1'b1;
        pop.kind = kinds[i];
        pop.cls = class_t'(l / 2);
        pop.dir = dir_e'(l % 2);
      end
    end

    drive_packer(flush_percent);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Sample, before the clock edge
  // ---------------------------------------------------------------------------------------------

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // Caps of a port side, the larger of the old and the new value while a change takes effect
  function automatic int cap_of(cfg_rq_t c, int p, int d, bit blocks);
    if (blocks) return int'(c.port_blocks[p]);
    return (d == int'(DirWrite)) ? int'(c.port_write_headers[p]) : int'(c.port_read_headers[p]);
  endfunction

  function automatic int cap_now(int p, int d, bit blocks);
    if (cycle < cfg_changed + MinChangeCycles) begin
      return max_int(cap_of(cfg, p, d, blocks), cap_of(cfg_before, p, d, blocks));
    end
    return cap_of(cfg, p, d, blocks);
  endfunction

  function automatic int lines_of(int e);
    return entry_req[e].atomic ? 1 : int'(entry_req[e].lines_m1) + 1;
  endfunction

  // The rule for loading a port list's front: its port can take it by the levels of the load
  // cycle, less the returned grant of the cycle before, and its class is not limited
  function automatic bit port_takes(int e, port_room_t room, bit rgv, int rg_port, dir_e rg_dir,
                                    int rg_lines, bit rg_atomic, bit rg_stream);
    int cap_lines;
    int stream_lines;
    bit write_tag;
    cap_lines = int'(room.cap_lines);
    stream_lines = int'(room.stream_lines);
    write_tag = room.write_tag;
    if (rgv && rg_port == int'(entry_port[e])) begin
      if (rg_dir == DirRead) begin
        if (rg_stream) stream_lines = max_int(0, stream_lines - rg_lines);
        else cap_lines = max_int(0, cap_lines - rg_lines);
      end else begin
        write_tag = 1'b0;
        if (rg_atomic) stream_lines = max_int(0, stream_lines - 1);
      end
    end
    if (entry_req[e].dir == DirRead) return int'(entry_req[e].lines_m1) + 1 <= cap_lines;
    return write_tag && (!entry_req[e].atomic || stream_lines > 0);
  endfunction

  // The returned grant of each of the last two cycles
  int rg_port[3];
  dir_e rg_dir[3];
  int rg_lines[3];
  bit rg_atomic[3];
  bit rg_stream_q[3];
  bit rg_v[3];

  // The class grant of each of the last two cycles
  int cg_port[3];
  dir_e cg_dir[3];
  int cg_lines[3];
  bit cg_atomic[3];
  bit cg_stream[3];
  bit cg_v[3];
  bit limits_on_before;
  logic [NumPeers-1:0] peer_limited_before;

  // Per class, port and direction, grants come in append order while the scheduler keeps the
  // port rules
  task automatic check_order(int e);
    int c;
    int p;
    int d;
    c = int'(entry_class[e]);
    p = int'(entry_port[e]);
    d = int'(entry_req[e].dir);
    if (peer_mode) begin
      // Deferral reorders a class across IDs, never within one port, ID and direction
      int id;
      id = int'(entry_req[e].id);
      if (entry_order[e] <= peer_order_last[c][p][d][id]) begin
        fail($sformatf("entry %0d of class %0d port %0d dir %0d ID %0d granted out of order", e,
                       c, p, d, id));
      end
      peer_order_last[c][p][d][id] = entry_order[e];
      return;
    end
    if (follow_rule && entry_order[e] <= last_order[c][p][d]) begin
      fail($sformatf("entry %0d of class %0d port %0d dir %0d granted out of order", e, c, p, d));
    end
    last_order[c][p][d] = entry_order[e];
  endtask

  task automatic release_header(int e);
    entry_held[e] = 1'b0;
    if (entry_req[e].dir == DirWrite) begin
      writes_held[entry_class[e]]--;
    end else begin
      reads_held[entry_class[e]]--;
    end
    port_hdr[entry_port[e]][entry_req[e].dir]--;
    grants_port[entry_port[e]]++;
    pops_due.push_back('{due: cycle + PopLatency, entry: e, req: entry_req[e],
                       port: entry_port[e], peer: entry_peer[e], block: entry_block[e],
                       sparse: entry_sparse[e]});
    grants++;
  endtask

  // Room after the returned grant or the class grant of the cycle before the load
  function automatic port_room_t room_less(port_room_t room, int port, bit v, int g_port,
                                           dir_e g_dir, int g_lines, bit g_atomic, bit g_stream);
    port_room_t after;
    after = room;
    if (!v || g_port != port) return after;
    if (g_dir == DirRead) begin
      if (g_stream) begin
        after.stream_lines = RoomLevelWidth'(max_int(0, int'(room.stream_lines) - g_lines));
      end else begin
        after.cap_lines = RoomLevelWidth'(max_int(0, int'(room.cap_lines) - g_lines));
      end
    end else begin
      after.write_tag = 1'b0;
      if (g_atomic) begin
        after.stream_lines = RoomLevelWidth'(max_int(0, int'(room.stream_lines) - 1));
      end
    end
    return after;
  endfunction

  // A new returned head in peer mode: a deferred entry not yet returned, loaded by the rules
  task automatic sample_peer_load();
    int e;
    port_room_t room;
    e = -1;
    for (int i = 0; i < RqEntries; i++) begin
      if (deferred[i] && entry_seq[i] === ret_head.head.seq &&
          entry_port[i] === ret_head.head.port && entry_req[i].id === ret_head.head.id) begin
        e = i;
      end
    end
    if (e < 0) begin
      fail("returned head is no deferred entry");
      return;
    end
    if (ret_head.head.cost !== entry_req[e].cost || ret_head.head.peer !== entry_peer[e] ||
        ret_head.head.lines_m1 !== entry_req[e].lines_m1 ||
        ret_head.head.atomic !== entry_req[e].atomic || ret_head.cls !== entry_class[e] ||
        ret_head.dir !== entry_req[e].dir) begin
      fail($sformatf("returned head does not match deferred entry %0d", e));
    end
    room = room_before[entry_port[e]];
    room = room_less(room, int'(entry_port[e]), rg_v[2], rg_port[2], rg_dir[2], rg_lines[2],
                     rg_atomic[2], rg_stream_q[2]);
    room = room_less(room, int'(entry_port[e]), cg_v[2], cg_port[2], cg_dir[2], cg_lines[2],
                     cg_atomic[2], cg_stream[2]);
    if (!port_takes(e, room, 0, 0, DirRead, 0, 0, 0)) begin
      fail($sformatf("entry %0d loaded while its port could not take it", e));
    end
    // A peer list's front waits for the list's peer and its class while peer limits are on. A
    // port list's front goes whatever the limits.
    if (entry_list[e] >= int'(NumPortLists) && limits_on_before) begin
      if (peer_limited_before[entry_list[e] - int'(NumPortLists)]) begin
        fail($sformatf("entry %0d loaded while the peer of its list %0d was limited", e,
                       entry_list[e]));
      end
      if (limited_before[entry_class[e]]) begin
        fail($sformatf("entry %0d loaded from a peer list while its class was limited", e));
      end
    end
    deferred[e] = 1'b0;
    deferred_count--;
    ret_entry = e;
    loads++;
  endtask

  // The port lists and the returned register: deferrals land two cycles after their grant, a load
  // shows a cycle after it is made and must take a port list's front that fits, and the
  // register holds its head until its grant and is empty in the cycle after
  task automatic sample_defer();
    for (int l = 0; l < NumPortLists; l++) begin
      if (busy_expected_known && port_busy[l] !== busy_expected[l]) begin
        fail($sformatf("port list %0d busy %0d, expected %0d", l, port_busy[l],
                       busy_expected[l]));
      end
      if (port_drain[l] && !port_busy[l]) begin
        fail($sformatf("port list %0d drains but is not busy", l));
      end
    end
    if (defer_status.port_busy !== port_busy || defer_status.returned !== ret_head.head.valid ||
        (!peer_mode && defer_status.peer_busy !== 1'b0)) begin
      fail("deferral status does not match the flags");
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
    end else if (ret_head.head.valid && peer_mode) begin
      sample_peer_load();
    end else if (ret_head.head.valid) begin
      int l;
      l = 2 * int'(ret_head.head.port) + int'(ret_head.dir);
      if (plists[l].size() == 0) begin
        fail($sformatf("returned head loaded from empty port list %0d", l));
      end else begin
        int e;
        e = plists[l].pop_front();
        if (ret_head.head.seq !== entry_seq[e] || ret_head.head.id !== entry_req[e].id ||
            ret_head.head.cost !== entry_req[e].cost ||
            ret_head.head.lines_m1 !== entry_req[e].lines_m1 ||
            ret_head.head.atomic !== entry_req[e].atomic || ret_head.cls !== entry_class[e] ||
            ret_head.dir !== entry_req[e].dir) begin
          fail($sformatf("returned head is not the front %0d of port list %0d", e, l));
        end
        if (!port_takes(e, room_before[entry_port[e]], rg_v[2], rg_port[2], rg_dir[2],
                        rg_lines[2], rg_atomic[2], rg_stream_q[2])) begin
          fail($sformatf("entry %0d loaded while its port could not take it", e));
        end
        ret_entry = e;
        loads++;

        // The next head is read from the link RAM unless the list is left empty or only holds
        // the append of the load cycle, which goes straight to its head
        if (plists[l].size() > landed_before[l]) begin
          drain_hold[l] = 2;
          drain_kept[l] = drain_before[l];
        end
      end
    end

    // Held drain flags
    for (int l = 0; l < NumPortLists && !peer_mode; l++) begin
      if (drain_hold[l] > 0) begin
        if (port_drain[l] !== drain_kept[l]) begin
          fail($sformatf("port list %0d drain %0d while its next head is read, expected %0d", l,
                         port_drain[l], drain_kept[l]));
        end
        drain_hold[l]--;
        drain_holds++;
      end
      drain_before[l] = port_drain[l];
      landed_before[l] = 0;
    end

    // Deferrals granted two cycles ago join their port lists now
    while (defer_landing.size() > 0) begin
      int e;
      int l;
      e = defer_landing.pop_front();
      l = 2 * int'(entry_port[e]) + int'(entry_req[e].dir);
      plists[l].push_back(e);
      landed_before[l]++;
    end
  endtask

  // State the checks of the next cycle compare with
  task automatic sample_defer_after();
    ret_cleared = pop.valid && pop.kind == GrantReturn;
    ret_expected = ret_if_kept;
    ret_expected_known = !ret_cleared;
    for (int l = 0; l < NumPortLists; l++) begin
      busy_expected[l] = plists[l].size() > 0 ||
          (ret_entry >= 0 && 2 * int'(entry_port[ret_entry]) + int'(entry_req[ret_entry].dir) == l);
    end
    busy_expected_known = !peer_mode;
    limits_on_before = peer_limits_on;
    peer_limited_before = peer_limited;
    // The list the queue chose at the pop, and the port list of a move. Whether the choice
    // follows the rules is checked by the peer list bench.
    if (u_dut.u_defer.defer_fire) begin
      entry_list[u_dut.u_defer.pop_entry_i] = int'(u_dut.u_defer.defer_choice);
    end
    if (u_dut.u_defer.stage_move) begin
      entry_list[u_dut.u_defer.stage_front.entry] = int'(u_dut.u_defer.stage_port_list);
    end

    // A move takes an append slot as a deferral does
    moves += u_dut.u_defer.stage_move;
    defer_grants += u_dut.u_defer.stage_move;
    drops += u_dut.u_defer.stage_drop;
    staged_loads += u_dut.u_defer.stage_load;
    tail_forwards += u_dut.u_defer.u_peer.append_i && u_dut.u_defer.u_peer.last_append_q &&
        u_dut.u_defer.u_peer.last_peer_q == u_dut.u_defer.u_peer.append_peer_i;
    leave_appends += u_dut.u_defer.u_peer.append_i && u_dut.u_defer.u_peer.leaving_tail;
    bypasses += u_dut.u_defer.u_peer.bypass;
    leave_now_appends += u_dut.u_defer.u_peer.append_i && u_dut.u_defer.u_peer.stage_leaves &&
        u_dut.u_defer.u_peer.stage_peer_q == u_dut.u_defer.u_peer.append_peer_i &&
        u_dut.u_defer.u_peer.append_tail_o == u_dut.u_defer.u_peer.stage_front_q.entry;
    for (int p = 0; p < NumPorts; p++) room_before[p] = port_room[p];
    limited_before = class_limited;
    for (int i = 2; i > 0; i--) begin
      cg_v[i] = cg_v[i-1];
      cg_port[i] = cg_port[i-1];
      cg_dir[i] = cg_dir[i-1];
      cg_lines[i] = cg_lines[i-1];
      cg_atomic[i] = cg_atomic[i-1];
      cg_stream[i] = cg_stream[i-1];
      rg_v[i] = rg_v[i-1];
      rg_port[i] = rg_port[i-1];
      rg_dir[i] = rg_dir[i-1];
      rg_lines[i] = rg_lines[i-1];
      rg_atomic[i] = rg_atomic[i-1];
      rg_stream_q[i] = rg_stream_q[i-1];
    end
    rg_v[0] = 0;
    cg_v[0] = 0;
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
    taken_count[p][b.dir]++;
    taken_cycle[p][b.dir] = cycle;
    bursts_taken++;
  endtask

  // Grants and handshakes of the cycle, checked against the rule once all are in: the pool
  // totals stay within the queue, and no reservation adds to a shared pool beyond its cap
  task automatic sample_reservations();
    int hdr_before;
    int blk_before;
    int hdr_after;
    int blk_after;
    int cap_hdr;
    int cap_blk;
    int total_hdr;
    int total_blk;
    int port_hdr_before[NumPorts][2];
    int port_blk_before[NumPorts];
    shared_use(hdr_before, blk_before, cap_hdr, cap_blk);
    port_hdr_before = port_hdr;
    port_blk_before = port_blk;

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

        if (ghost[p][d]) begin
          if (grant) reserve(p, ghost_burst[p][d]);
          ghost[p][d] = 1'b0;
        end else begin
          take_burst(p, d, open, grant);
        end
      end
    end

    shared_use(hdr_after, blk_after, cap_hdr, cap_blk);
    total_hdr = 0;
    total_blk = 0;
    for (int c = 0; c < NumClasses; c++) begin
      total_hdr += reads_held[c] + writes_held[c];
      total_blk += blocks_held[c];
    end
    if (total_hdr > RqEntries || total_blk > RqBlocks) begin
      fail($sformatf("%0d headers and %0d blocks committed", total_hdr, total_blk));
    end
    if (hdr_after > max_int(cap_hdr, hdr_before)) begin
      fail($sformatf("shared headers %0d after reservations, cap %0d", hdr_after, cap_hdr));
    end
    if (blk_after > max_int(cap_blk, blk_before)) begin
      fail($sformatf("shared blocks %0d after reservations, cap %0d", blk_after, cap_blk));
    end

    // A reservation keeps its port side within the caps in force
    for (int p = 0; p < NumPorts; p++) begin
      for (int d = 0; d < 2; d++) begin
        if (port_hdr[p][d] > port_hdr_before[p][d] && port_hdr[p][d] > cap_now(p, d, 0)) begin
          fail($sformatf("port %0d direction %0d holds %0d headers, cap %0d", p, d,
                         port_hdr[p][d], cap_now(p, d, 0)));
        end
      end
      if (port_blk[p] > port_blk_before[p] && port_blk[p] > cap_now(p, 1, 1)) begin
        fail($sformatf("port %0d holds %0d blocks, cap %0d", p, port_blk[p], cap_now(p, 1, 1)));
      end
    end
  endtask

  task automatic sample ();
    // Heads against the lists
    for (int l = 0; l < NumLists; l++) begin
      rq_head_t h;
      h = view(l);
      // The heads offered for this cycle in the cycle before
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
          if (h.port !== entry_port[e] || h.id !== entry_req[e].id || h.peer !== entry_peer[e] ||
              h.cost !== entry_req[e].cost || h.lines_m1 !== entry_req[e].lines_m1 ||
              h.atomic !== entry_req[e].atomic || h.seq !== entry_seq[e]) begin
            fail($sformatf("list %0d head does not match entry %0d", l, e));
          end
        end
      end else if (lists[l].size() > 0 &&
                   cycle >= entry_appended[lists[l][0]] + AppendLatency +
                   (defer_grants - entry_defers0[lists[l][0]])) begin
        fail($sformatf("list %0d head missing for entry %0d", l, lists[l][0]));
      end
    end

    if (!$onehot0(req_ready)) begin
      fail("more than one port made ready");
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (req_ready[p] && !req_valid[p]) begin
        fail($sformatf("port %0d made ready without a request", p));
      end
    end

    // A deferral takes the append slot two cycles after its grant, so one granted in the cycle
    // before an enqueue can still delay it
    defer_grants_start = defer_grants_before;
    defer_grants_before = defer_grants;
    refill_cycles += refill_req;
    defer_held_cycles += !defer_ok && u_dut.running;
    direct_after_load += u_dut.u_defer.port_append && u_dut.u_defer.append_direct &&
        u_dut.u_defer.pl_busy_q[u_dut.u_defer.append_target];
    link_writes += u_dut.u_defer.defer_wr_en_o;
    if (debug) begin
      $display("%0d: pop %0d kind %0d list %0d | dut pop_fire %0d kind %0d stall %0d a1 %0d/%0d a2 %0d/%0d l%0d | ready %b ret %0d seq %0d busy %b refill %0d ok %0d",
               cycle, pop.valid, pop.kind, list_of(pop.cls, pop.dir), u_dut.pop_fire,
               u_dut.pop_kind_q, u_dut.append_stall, u_dut.append1_q.valid, u_dut.append1_q.entry,
               u_dut.append2_q.valid, u_dut.append2_q.entry, u_dut.append2_q.list, req_ready,
               ret_head.head.valid, ret_head.head.seq, port_busy, refill_req, defer_ok);
    end
    sample_defer();

    // Heads of the next cycle, and the grant. A returned grant pops no class list.
    begin
      bit class_pop;
      class_pop = pop.valid && pop.kind != GrantReturn;
      for (int l = 0; l < NumLists; l++) begin
        expected_view[l] = (class_pop && l == list_of(pop.cls, pop.dir)) ?
            head_if_popped[l/2][l%2] : head_if_kept[l/2][l%2];
      end
      expected_known = 1;
      last_pop_list = class_pop ? list_of(pop.cls, pop.dir) : -1;
    end
    own_defer_before = own_defer_last;
    own_defer_last = -1;
    own_port_fwd[1] = own_port_fwd[0];
    own_fold_fwd[1] = own_fold_fwd[0];
    own_port_fwd[0] = -1;
    own_fold_fwd[0] = -1;
    defer_landing = defer_popped;
    defer_popped.delete();
    if (pop.valid && pop.kind == GrantReturn) begin
      if (ret_entry < 0) begin
        fail("returned grant with an empty register");
      end else begin
        int e;
        e = ret_entry;
        check_order(e);
        release_header(e);
        rg_v[0] = 1;
        rg_port[0] = int'(entry_port[e]);
        rg_dir[0] = entry_req[e].dir;
        rg_lines[0] = int'(entry_req[e].lines_m1) + 1;
        rg_atomic[0] = entry_req[e].atomic;
        rg_stream_q[0] = pop.stream;
        ret_entry = -1;
        returns++;
      end
    end else if (pop.valid) begin
      int l;
      l = list_of(pop.cls, pop.dir);
      if (lists[l].size() == 0) begin
        fail("grant of an empty list");
      end else begin
        int e;
        e = lists[l].pop_front();
        if (peer_mode && grant_defers(pop)) begin
          deferred[e] = 1'b1;
          deferred_count++;
          own_port_fwd[0] = 2 * int'(entry_port[e]) + int'(pop.dir);
          own_fold_fwd[0] = id_fold(entry_req[e].id);
          if (pop.kind == GrantDeferPort) begin
            own_defer_last = 2 * int'(entry_port[e]) + int'(pop.dir);
          end
          defer_grants++;
          deferrals++;
        end else if (pop.kind == GrantDeferPort) begin
          defer_popped.push_back(e);
          own_defer_last = 2 * int'(entry_port[e]) + int'(pop.dir);
          defer_grants++;
          deferrals++;
        end else begin
          check_order(e);
          release_header(e);
          cg_v[0] = 1;
          cg_port[0] = int'(entry_port[e]);
          cg_dir[0] = entry_req[e].dir;
          cg_lines[0] = int'(entry_req[e].lines_m1) + 1;
          cg_atomic[0] = entry_req[e].atomic;
          cg_stream[0] = pop.stream;
        end
      end
    end

    // Popped entries, exactly PopLatency after the grant. A flush returns the blocks of popped
    // writes that the packer never read.
    if (pops_due.size() > 0 && pops_due[0].due == cycle) begin
      pop_due_t d;
      int e;
      d = pops_due.pop_front();
      e = d.entry;
      if (!pop_valid) begin
        fail($sformatf("entry %0d not popped on time", e));
      end else if (pop_out.entry !== rq_entry_t'(e) || pop_out.req !== d.req ||
                   pop_out.port !== d.port || pop_out.peer !== d.peer ||
                   (d.req.dir == DirWrite &&
                    (pop_out.block !== d.block || pop_out.sparse !== d.sparse))) begin
        fail($sformatf("popped entry %0d content wrong", e));
      end
      if (d.req.dir == DirWrite) begin
        if (flush_all) begin
          frees.push_back(d.block);
        end else begin
          pjobs.push_back('{block: d.block, last_line: int'(d.req.addr[7:6]) + int'(d.req.lines_m1),
                          line: int'(d.req.addr[7:6])});
        end
      end
    end else if (pop_valid) begin
      fail("unexpected pop");
    end

    // Enqueue, against a reservation of the piece's class
    for (int p = 0; p < NumPorts; p++) begin
      if (req_valid[p] && req_ready[p]) begin
        int e;
        e = int'(alloc_entry);
        if (entry_held[e]) begin
          fail($sformatf("entry %0d handed out twice", e));
        end
        reserved[req[p].cls][req[p].dir]--;
        if (reserved[req[p].cls][req[p].dir] < 0) begin
          fail($sformatf("port %0d class %0d enqueued without a reservation", p, req[p].cls));
        end
        taken[p][0].count--;
        if (taken[p][0].count == 0) void'(taken[p].pop_front());
        entry_held[e]  = 1'b1;
        entry_req[e]   = req[p];
        entry_port[e]  = port_t'(p);
        entry_peer[e]  = peer_t'(req[p].dst_node >> cfg_in.peer_shift);
        entry_class[e] = req[p].cls;
        req_pending[p] = 1'b0;
        enqueues++;
        if (req[p].dir == DirWrite) begin
          if (block_held[alloc_block]) begin
            fail($sformatf("block %0d handed out twice", alloc_block));
          end
          block_held[alloc_block]  = 1'b1;
          block_class[alloc_block] = req[p].cls;
          block_port[alloc_block]  = port_t'(p);
          entry_block[e] = alloc_block;
          wjobs[p].push_back('{entry: e, block: alloc_block, cls: req[p].cls,
                             last_line: int'(req[p].addr[7:6]) + int'(req[p].lines_m1),
                             line: int'(req[p].addr[7:6]), sparse: logic'($urandom_range(1))});
        end else begin
          entry_appended[e] = cycle;
          entry_defers0[e] = defer_grants_start;
          entry_seq[e] = next_seq;
          next_seq++;
          append_order++;
          entry_order[e] = append_order;
          lists[list_of(req[p].cls, DirRead)].push_back(e);
        end
      end
    end

    // Write data
    if (!$onehot0(wdata_ready)) begin
      fail("more than one write data port made ready");
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (wdata_valid[p] && wdata_ready[p]) begin
        wjob_t job;
        job = wjobs[p][0];
        block_data[job.block][job.line] = wline_data[p];
        block_strb[job.block][job.line] = wline_strb[p];
        if (job.line == job.last_line) begin
          void'(wjobs[p].pop_front());
          entry_sparse[job.entry] = job.sparse;
          entry_appended[job.entry] = cycle;
          entry_defers0[job.entry] = defer_grants_start;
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
    sample_defer_after();
    cycle++;
  endtask

  // One process drives and samples every cycle, and the phases below only set its knobs and
  // count cycles. This keeps the model code in one place in the compiled testbench.
  // The phases run at the rising edge, so anything they change that reaches the queue (the
  // settings and the bursts shown) is passed on here at the falling edge. Otherwise a simulator
  // may clock the queue with the new value in the same edge the model sampled.
  bit   loop_on;
  event sampled;

  always begin
    @(negedge clk);
    if (cfg != cfg_in) begin
      cfg_before = cfg_in;
      cfg_changed = cycle;
    end
    cfg_in = cfg;
    if (loop_on) begin
      drive();
    end
    @(posedge clk);
    if (loop_on) begin
      sample ();
    end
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
    own_defer_last = -1;
    own_defer_before = -1;
    ret_entry = -1;
    defer_landing.delete();
    defer_popped.delete();
    for (int l = 0; l < NumPortLists; l++) begin
      plists[l].delete();
      drain_hold[l] = 0;
      landed_before[l] = 0;
    end
    drain_before = '0;
    ret_expected_known = 0;
    busy_expected_known = 0;
    ret_cleared = 0;
    rg_v = '{0, 0, 0};
    cg_v = '{0, 0, 0};
    own_port_fwd = '{-1, -1};
    own_fold_fwd = '{-1, -1};
    deferred_count = 0;
    for (int e = 0; e < RqEntries; e++) deferred[e] = 1'b0;
    for (int c = 0; c < NumClasses; c++) begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int d = 0; d < 2; d++) begin
          for (int id = 0; id < (1 << MaxAxiIdWidth); id++) peer_order_last[c][p][d][id] = 0;
        end
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      port_hdr[p] = '{0, 0};
      port_blk[p] = 0;
      room_before[p] = '0;
    end
    limited_before = '0;
    port_room = '0;
    class_limited = '0;
    for (int c = 0; c < NumClasses; c++) begin
      for (int p = 0; p < NumPorts; p++) last_order[c][p] = '{0, 0};
    end
    for (int e = 0; e < RqEntries; e++) begin
      entry_held[e] = 1'b0;
    end
    for (int b = 0; b < RqBlocks; b++) begin
      block_held[b] = 1'b0;
    end
    for (int l = 0; l < NumLists; l++) begin
      lists[l].delete();
    end
    for (int c = 0; c < NumClasses; c++) begin
      reads_held[c]  = 0;
      writes_held[c] = 0;
      blocks_held[c] = 0;
      reserved[c][0] = 0;
      reserved[c][1] = 0;
    end
    reset_drivers();
    for (int p = 0; p < NumPorts; p++) begin
      for (int d = 0; d < 2; d++) ghost[p][d] = 1'b0;
    end
    pops_due.delete();
    next_seq = '0;
    pop = '0;
    withdraw_ports = '0;
  endtask

  // Valid is held high on every input during reset, and nothing may be taken or granted once
  // the first edge has reset the flops
  task automatic apply_reset();
    loop_on = 1'b0;
    rst_n   = 1'b0;
    reset_model();
    for (int p = 0; p < NumPorts; p++) begin
      for (int d = 0; d < 2; d++) begin
        rsv[p][d].offer = 1'b1;
        rsv[p][d].taken = 1'b1;
        rsv[p][d].count = rsv_count_t'(1);
      end
    end
    req_valid = '1;
    wdata_valid = '1;
    flush_free_valid = 1'b1;
    // From a random start state the flops are reset at the latest by the first edge
    @(posedge clk);
    repeat (3) begin
      @(posedge clk);
      if (req_ready != '0 || wdata_ready != '0 || flush_free_ready || rsv_open != '0 ||
          rsv_grant != '0) begin
        fail("an input was taken or a reservation made in reset");
      end
    end
    @(negedge clk);
    rsv = '0;
    req_valid = '0;
    wdata_valid = '0;
    flush_free_valid = 1'b0;
    rst_n = 1'b1;
    loop_on = 1'b1;
  endtask

  function automatic int busy();
    int n;
    n = pops_due.size() + pjobs.size() + frees.size() + reads_due.size() + int'(flush_pending);
    for (int p = 0; p < NumPorts; p++) begin
      n += wjobs[p].size() + taken[p].size() + int'(req_pending[p]);
      for (int d = 0; d < 2; d++) begin
        n += int'(shown[p][d]) + int'(ghost[p][d]);
      end
    end
    for (int l = 0; l < NumLists; l++) begin
      n += lists[l].size();
    end
    for (int l = 0; l < NumPortLists; l++) begin
      n += plists[l].size();
    end
    n += int'(ret_entry >= 0) + defer_landing.size() + defer_popped.size() + deferred_count;
    return n;
  endfunction

  // Stop new bursts and run until everything is taken, granted, read and returned. Nothing may
  // then stay counted in the queue.
  task automatic drain();
    int unsigned limit;
    burst_percent = 0;
    req_percent = 100;
    grant_percent = 100;
    grant_one_list = 1'b0;
    wdata_percent = 100;
    packer_percent = 100;
    defer_percent = 0;
    defer_only = 1'b0;
    return_percent = 100;
    limit_percent = 0;
    room_all = 1'b1;
    port_stalled = '0;
    limit = 0;
    do begin
      step(1);
      limit++;
    end while (busy() != 0 && limit < 20000);
    if (busy() != 0) begin
      $display("pops %0d pjobs %0d frees %0d reads %0d flush %0d", pops_due.size(), pjobs.size(),
               frees.size(), reads_due.size(), flush_free_valid);
      for (int p = 0; p < NumPorts; p++) begin
        $display("port %0d wjobs %0d taken %0d pending %0d shown %0d %0d", p, wjobs[p].size(),
                 taken[p].size(), req_pending[p], shown[p][0], shown[p][1]);
      end
      for (int c = 0; c < NumClasses; c++) begin
        $display("class %0d reads %0d writes %0d blocks %0d", c, reads_held[c], writes_held[c],
                 blocks_held[c]);
      end
      fail("queue did not drain");
    end
    step(4);
    for (int c = 0; c < NumClasses; c++) begin
      if (reads_held[c] != 0 || writes_held[c] != 0 || blocks_held[c] != 0 ||
          reserved[c][0] != 0 || reserved[c][1] != 0) begin
        fail($sformatf("class %0d still counted in the model after the drain", c));
      end
    end
    if (u_dut.u_space.hdr_total_q != '0 || u_dut.u_space.blk_total_q != '0) begin
      fail($sformatf("%0d headers and %0d blocks still counted in the queue after the drain",
                     u_dut.u_space.hdr_total_q, u_dut.u_space.blk_total_q));
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (port_hdr[p][0] != 0 || port_hdr[p][1] != 0 || port_blk[p] != 0) begin
        fail($sformatf("port %0d still counted in the model after the drain", p));
      end
      if (u_dut.u_space.port_hdr_q[p] != '0 || u_dut.u_space.port_blk_q[p] != '0) begin
        fail($sformatf("port %0d still counted in the queue after the drain", p));
      end
    end
    if (port_busy != '0 || ret_head.head.valid || defer_status.peer_busy) begin
      fail("deferred lists or the returned register busy after the drain");
    end
  endtask

  task automatic set_reservations(int headers, int write_headers, int blocks);
    for (int c = 0; c < NumClasses; c++) begin
      cfg.min_headers[c] = RqEntryWidth'(headers);
      cfg.min_write_headers[c] = RqEntryWidth'(write_headers);
      cfg.min_blocks[c] = RqBlockWidth'(blocks);
    end
  endtask

  task automatic set_port_caps(int reads, int writes, int blocks);
    for (int p = 0; p < NumPorts; p++) begin
      cfg.port_read_headers[p] = (RqEntryWidth + 1)'(reads);
      cfg.port_write_headers[p] = (RqEntryWidth + 1)'(writes);
      cfg.port_blocks[p] = (RqBlockWidth + 1)'(blocks);
    end
  endtask

  // Wait for new settings to be in force, which must take at most MinChangeCycles
  task automatic settle_check(string what);
    int unsigned written;
    written = cycle;
    while (u_dut.u_space.cfg_q != cfg || u_dut.u_space.settle_q != 2'd3) begin
      step(1);
      if (cycle - written > MinChangeCycles) break;
    end
    if (cycle - written > MinChangeCycles) begin
      fail($sformatf("%s not in force within %0d cycles", what, MinChangeCycles));
    end
  endtask

  // Deferrals and returns under random port levels and class limits, by the port rules
  task automatic defer_traffic();
    follow_rule = 1'b1;
    defer_percent = 30;
    return_percent = 60;
    limit_percent = 10;
    room_all = 1'b0;
  endtask

  // The queue's per-port counts against the model's, once nothing is in flight
  task automatic check_port_counts(string what);
    for (int p = 0; p < NumPorts; p++) begin
      if (int'(u_dut.u_space.port_hdr_q[p][0]) != port_hdr[p][0] ||
          int'(u_dut.u_space.port_hdr_q[p][1]) != port_hdr[p][1] ||
          int'(u_dut.u_space.port_blk_q[p]) != port_blk[p]) begin
        fail($sformatf("%s: port %0d counts %0d %0d %0d, expected %0d %0d %0d", what, p,
                       u_dut.u_space.port_hdr_q[p][0], u_dut.u_space.port_hdr_q[p][1],
                       u_dut.u_space.port_blk_q[p], port_hdr[p][0], port_hdr[p][1], port_blk[p]));
      end
    end
  endtask

  task automatic random_traffic(int unsigned cycles);
    burst_percent = 30;
    req_percent = 70;
    grant_percent = 50;
    wdata_percent = 70;
    read_percent = 50;
    flush_percent = 20;
    packer_percent = 70;
    long_percent = 25;
    room_percent = 80;
    class_lo = 0;
    class_hi = NumClasses - 1;
    grant_one_list = 1'b0;
    step(cycles);
  endtask

  // Nothing moves: no new bursts, no grants, no data, no returns
  task automatic freeze();
    burst_percent = 0;
    room_percent = 100;
    req_percent = 100;
    grant_percent = 0;
    wdata_percent = 0;
    packer_percent = 0;
  endtask

  // Show bursts of one class and size on one port until none is taken for 40 cycles, and count
  // those taken. Pieces are enqueued meanwhile, but nothing is granted.
  task automatic fill_count(int cls, dir_e dir, int count, int port, output int got);
    int unsigned idle;
    int unsigned start;
    freeze();
    start = taken_count[port][dir];
    idle = 0;
    while (idle < 40) begin
      int earlier;
      if (!shown[port][dir]) begin
        show(port, '{cls: class_t'(cls), dir: dir, count: count, atomic: 1'b0});
      end
      earlier = taken_count[port][dir];
      step(1);
      idle = (taken_count[port][dir] == earlier) ? idle + 1 : 0;
    end
    got = taken_count[port][dir] - start;
    withdraw_ports[port] = 1'b1;
    step(2);
  endtask

  task automatic check_count(string what, int got, int expected);
    if (got != expected) begin
      fail($sformatf("%s: %0d taken, expected %0d", what, got, expected));
    end else begin
      $display("%s: %0d taken", what, got);
    end
  endtask

  // One list backlogged and granted every cycle
  task automatic throughput(int cls, dir_e dir, int count);
    int got;
    int unsigned first_grant;
    int unsigned start_grants;
    fill_count(cls, dir, 1, 0, got);
    if (got < count) begin
      fail($sformatf("throughput fill got %0d entries", got));
    end
    wdata_percent = 100;
    while (taken[0].size() > 0 || req_pending[0] || wjobs[0].size() > 0) begin
      step(1);
    end
    step(AppendLatency + 1);
    grant_one_list = 1'b1;
    grant_list = list_of(class_t'(cls), dir);
    grant_percent = 100;
    start_grants = grants;
    first_grant = cycle;
    step(count);
    if (grants - start_grants != count) begin
      fail($sformatf(
           "class %0d dir %0d: %0d grants in %0d cycles", cls, dir, grants - start_grants, count));
    end else begin
      $display("class %0d dir %0d: %0d grants in %0d cycles", cls, dir, count, cycle - first_grant);
    end
    drain();
  endtask

  // Show a burst and give the queue time to take it, and say whether it did
  task automatic try_burst(int port, int cls, dir_e dir, int count, int unsigned wait_cycles,
                           output bit got);
    int unsigned earlier;
    earlier = taken_count[port][dir];
    show(port, '{cls: class_t'(cls), dir: dir, count: count, atomic: 1'b0});
    step(wait_cycles);
    got = taken_count[port][dir] != earlier;
  endtask

  // Grant one entry of a list and let its block come back
  task automatic free_one(int cls, dir_e dir);
    grant_one_list = 1'b1;
    grant_list = list_of(class_t'(cls), dir);
    grant_percent = 100;
    step(1);
    grant_percent = 0;
    grant_one_list = 1'b0;
    packer_percent = 100;
    step(12);
    packer_percent = 0;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Reservation scenarios
  // ---------------------------------------------------------------------------------------------

  // Class 0 takes every header it may. Its bursts on two ports then wait while bursts of other
  // classes on the other ports are taken, and one of them is taken only once a class 0 entry
  // has been granted.
  task automatic class_full();
    int got;
    bit taken0;
    bit taken2;
    int unsigned freed;
    set_reservations(8, 4, 4);
    step(8);
    fill_count(0, DirRead, 1, 0, got);
    check_count("class 0 reads", got, 8 + RqEntries - NumClasses * 12);

    show(0, '{cls: class_t'(0), dir: DirRead, count: 1, atomic: 1'b0});
    show(2, '{cls: class_t'(0), dir: DirRead, count: 1, atomic: 1'b0});
    fill_count(1, DirRead, 1, 1, got);
    check_count("class 1 reads beside a full class 0", got, 8);
    fill_count(2, DirWrite, 1, 3, got);
    check_count("class 2 writes beside a full class 0", got, 12);
    fill_count(3, DirRead, 4, 1, got);
    check_count("class 3 reads of four pieces beside a full class 0", got, 2);
    step(200);
    if (shown[0][DirRead] == 0 || shown[2][DirRead] == 0) begin
      fail("a class 0 burst was taken while the class had no space");
    end

    // One entry of class 0 comes free: exactly one of its two bursts is taken, after the grant
    freed = cycle;
    free_one(0, DirRead);
    step(40);
    taken0 = !shown[0][DirRead];
    taken2 = !shown[2][DirRead];
    if (taken0 + taken2 != 1) begin
      fail($sformatf("%0d class 0 bursts taken after one entry came free", taken0 + taken2));
    end else if (taken_cycle[taken0 ? 0 : 2][DirRead] <= freed) begin
      fail("class 0 burst taken before its entry came free");
    end else begin
      $display("class 0 burst taken %0d cycles after the grant",
               taken_cycle[taken0 ? 0 : 2][DirRead] - freed);
    end
    withdraw_ports = '1;
    step(2);
    drain();
  endtask

  // Four ports show bursts of 16 pieces in the same cycle, first of one class and then one
  // class per port
  task automatic four_ports();
    int got;
    int accepted;
    bit dummy;
    set_reservations(0, 0, 0);
    step(8);

    // One class: 40 blocks left take two of the four bursts, and the third once 8 more are back
    fill_count(5, DirWrite, 1, 0, got);
    check_count("class 5 writes with no minimums", got, RqBlocks);
    wdata_percent = 100;
    step(200);
    for (int n = 0; n < 40; n++) free_one(5, DirWrite);
    for (int p = 0; p < NumPorts; p++) begin
      show(p, '{cls: class_t'(5), dir: DirWrite, count: RsvMax, atomic: 1'b0});
    end
    step(300);
    accepted = 0;
    for (int p = 0; p < NumPorts; p++) accepted += !shown[p][DirWrite];
    check_count("16-block writes of one class on four ports with 40 blocks free", accepted, 2);
    for (int n = 0; n < 8; n++) free_one(5, DirWrite);
    step(100);
    accepted = 0;
    for (int p = 0; p < NumPorts; p++) accepted += !shown[p][DirWrite];
    check_count("the same after 8 more blocks came back", accepted, 3);
    withdraw_ports = '1;
    step(2);
    drain();

    // One class per port: every class has 16 blocks of its own, class 7 holds the shared ones
    set_reservations(16, 16, 16);
    cfg.min_blocks[7] = '0;
    step(8);
    fill_count(7, DirWrite, 1, 0, got);
    check_count("class 7 writes", got, RqBlocks - 7 * 16);
    for (int p = 0; p < NumPorts; p++) begin
      show(p, '{cls: class_t'(p), dir: DirWrite, count: RsvMax, atomic: 1'b0});
    end
    step(100);
    accepted = 0;
    for (int p = 0; p < NumPorts; p++) accepted += !shown[p][DirWrite];
    check_count("16-block writes of four classes on four ports", accepted, NumPorts);
    for (int p = 0; p < NumPorts; p++) begin
      try_burst(p, p, DirWrite, 1, 50, dummy);
      if (dummy) fail($sformatf("class %0d took a block beyond its minimum", p));
    end
    withdraw_ports = '1;
    step(2);
    drain();
  endtask

  // Bursts of 16 pieces at the edge of the pool: taken with exactly 16 left, and held back
  // with 15 until one comes back
  task automatic pool_edge();
    int got;
    bit ok;
    int unsigned freed;
    set_reservations(0, 0, 0);
    step(8);

    // Headers: 496 reads leave 16
    for (int n = 0; n < 31; n++) begin
      try_burst(n % NumPorts, 4, DirRead, RsvMax, 30, ok);
      if (!ok) fail($sformatf("read %0d of 16 pieces not taken", n));
    end
    try_burst(1, 6, DirRead, RsvMax, 30, ok);
    if (!ok) fail("read of 16 pieces not taken with exactly 16 headers free");
    try_burst(2, 6, DirRead, 1, 100, ok);
    if (ok) fail("read taken with no header free");
    withdraw_ports = '1;
    step(2);
    drain();

    // Blocks: 113 writes leave 15
    fill_count(2, DirWrite, 1, 0, got);
    check_count("class 2 writes with no minimums", got, RqBlocks);
    wdata_percent = 100;
    step(200);
    for (int n = 0; n < 15; n++) free_one(2, DirWrite);
    try_burst(1, 3, DirWrite, RsvMax, 200, ok);
    if (ok) fail("write of 16 pieces taken with 15 blocks free");
    freed = cycle;
    free_one(2, DirWrite);
    step(40);
    if (shown[1][DirWrite]) begin
      fail("write of 16 pieces not taken once 16 blocks were free");
    end else if (taken_cycle[1][DirWrite] <= freed) begin
      fail("write of 16 pieces taken before the 16th block came back");
    end else begin
      $display("16-block write taken %0d cycles after the 16th block came back",
               taken_cycle[1][DirWrite] - freed);
    end
    drain();
  endtask

  // Show bursts of one size on every port, each port with its own class, until none is taken for
  // 40 cycles, and count those taken per port. Nothing is granted meanwhile.
  task automatic fill_ports(int classes[NumPorts], dir_e dir, int count, output int got[NumPorts]);
    int unsigned idle;
    int start[NumPorts];
    freeze();
    for (int p = 0; p < NumPorts; p++) start[p] = taken_count[p][dir];
    idle = 0;
    while (idle < 40) begin
      int earlier;
      earlier = 0;
      for (int p = 0; p < NumPorts; p++) begin
        if (!shown[p][dir]) begin
          show(p, '{cls: class_t'(classes[p]), dir: dir, count: count, atomic: 1'b0});
        end
        earlier += taken_count[p][dir];
      end
      step(1);
      for (int p = 0; p < NumPorts; p++) earlier -= taken_count[p][dir];
      idle = (earlier == 0) ? idle + 1 : 0;
    end
    for (int p = 0; p < NumPorts; p++) got[p] = taken_count[p][dir] - start[p];
    withdraw_ports = '1;
    step(2);
  endtask

  // Nothing is granted, as with the link down. Class 0 holds 20 headers more of the shared pool
  // than class 7's raised minimums leave. The shared pool then takes nothing, while every other
  // class still gets its own unused minimums from the free entries, and classes that race for
  // the last free entries get exactly those.
  task automatic over_held();
    int got;
    int accepted;
    int classes[NumPorts];
    int got_ports[NumPorts];
    int total;
    int unsigned start;
    int last;
    set_reservations(16, 4, 4);
    step(8);
    fill_count(0, DirRead, 1, 0, got);
    check_count("class 0 reads", got, 16 + RqEntries - NumClasses * 20);
    cfg.min_headers[7] = '0;
    cfg.min_write_headers[7] = '0;
    step(8);
    fill_count(0, DirRead, 1, 0, got);
    check_count("class 0 reads with class 7 at no headers", got, 20);
    cfg.min_headers[7] = RqEntryWidth'(16);
    cfg.min_write_headers[7] = RqEntryWidth'(4);
    step(8);
    if (shared_over() != 20) fail($sformatf("shared pool over its cap by %0d, not 20", shared_over()));

    // Two reads of 10 pieces of class 3 in the same cycle: its own 16 headers take one of them
    show(2, '{cls: class_t'(3), dir: DirRead, count: 10, atomic: 1'b0});
    show(3, '{cls: class_t'(3), dir: DirRead, count: 10, atomic: 1'b0});
    step(60);
    accepted = int'(!shown[2][DirRead]) + int'(!shown[3][DirRead]);
    check_count("class 3 reads of 10 pieces on two ports", accepted, 1);
    withdraw_ports = '1;
    step(2);
    start = cycle;
    fill_count(3, DirRead, 1, 3, got);
    check_count("class 3 reads after one of 10 pieces", got, 6);
    $display("over_held: 6 reads of class 3 on one port taken within %0d cycles",
             taken_cycle[3][DirRead] - start);
    start = cycle;
    classes = '{7, 7, 7, 7};
    fill_ports(classes, DirRead, 1, got_ports);
    check_count("class 7 reads on four ports", got_ports[0] + got_ports[1] + got_ports[2] +
                got_ports[3], 16);
    last = 0;
    for (int p = 0; p < NumPorts; p++) last = max_int(last, int'(taken_cycle[p][DirRead]));
    $display("over_held: 16 reads of class 7 on four ports taken within %0d cycles", last - start);
    // Headers from the class's own 20, blocks from its own 4 and the shared pool of blocks
    fill_count(5, DirWrite, 1, 1, got);
    check_count("class 5 writes", got, 20);
    if (shared_over() != 20) fail($sformatf("shared pool over its cap by %0d after the own grants",
                                            shared_over()));

    // Classes 1, 2, 4 and 6 have 80 headers of their own for writes, but only 72 entries are free
    classes = '{1, 2, 4, 6};
    fill_ports(classes, DirWrite, 4, got_ports);
    total = 0;
    for (int p = 0; p < NumPorts; p++) begin
      total += got_ports[p];
      if (got_ports[p] > 5) fail($sformatf("class %0d took %0d writes of 4 pieces", classes[p],
                                           got_ports[p]));
    end
    check_count("writes of 4 pieces racing for the last 72 entries", total, 18);
    if (int'(u_dut.u_space.hdr_total_q) != RqEntries) begin
      fail($sformatf("%0d headers held once the race ended", u_dut.u_space.hdr_total_q));
    end
    drain();

    // The same with blocks: class 0 holds 4 blocks more of the shared pool than class 7's
    // minimum leaves, and two writes of 3 pieces of class 3 meet its own 4 blocks
    set_reservations(16, 4, 4);
    step(8);
    fill_count(0, DirWrite, 1, 0, got);
    check_count("class 0 writes", got, 4 + RqBlocks - NumClasses * 4);
    cfg.min_blocks[7] = '0;
    step(8);
    fill_count(0, DirWrite, 1, 0, got);
    check_count("class 0 writes with class 7 at no blocks", got, 4);
    cfg.min_blocks[7] = RqBlockWidth'(4);
    step(8);
    if (shared_over() != 4) fail($sformatf("shared pools over their caps by %0d, not 4", shared_over()));
    show(2, '{cls: class_t'(3), dir: DirWrite, count: 3, atomic: 1'b0});
    show(3, '{cls: class_t'(3), dir: DirWrite, count: 3, atomic: 1'b0});
    step(60);
    accepted = int'(!shown[2][DirWrite]) + int'(!shown[3][DirWrite]);
    check_count("class 3 writes of 3 pieces on two ports", accepted, 1);
    withdraw_ports = '1;
    step(2);
    fill_count(3, DirWrite, 1, 3, got);
    check_count("class 3 writes after one of 3 pieces", got, 1);
    if (shared_over() != 4) fail($sformatf("shared pools over their caps by %0d after the own grants",
                                           shared_over()));
    drain();
  endtask

  // A lowered minimum while its class holds it and another class holds the whole shared pool:
  // the class's use above its new minimum moves into the shared pool, whose cap rises as much
  task automatic min_lower();
    int got;
    set_reservations(16, 4, 4);
    step(8);
    fill_count(0, DirRead, 1, 0, got);
    check_count("class 0 reads", got, 16 + RqEntries - NumClasses * 20);
    fill_count(3, DirRead, 1, 3, got);
    check_count("class 3 reads", got, 16);
    cfg.min_headers[3] = RqEntryWidth'(10);
    step(20);
    if (shared_over() != 0) fail("lowered header minimum left the shared pool over its cap");
    fill_count(3, DirRead, 1, 3, got);
    check_count("class 3 reads after its minimum was lowered", got, 0);
    drain();

    set_reservations(0, 0, 4);
    step(8);
    fill_count(0, DirWrite, 1, 0, got);
    check_count("class 0 writes", got, 4 + RqBlocks - NumClasses * 4);
    fill_count(3, DirWrite, 1, 3, got);
    check_count("class 3 writes", got, 4);
    cfg.min_blocks[3] = RqBlockWidth'(1);
    step(20);
    if (shared_over() != 0) fail("lowered block minimum left the shared pool over its cap");
    drain();
  endtask

  // The minimums leave only 16 headers and 16 blocks shared, and two ports keep sending bursts
  // of one piece of class 2, which has no space of its own. A burst of 16 pieces of class 1,
  // which has none either, must still be taken.
  task automatic shared_wait(dir_e dir);
    int unsigned start;
    set_reservations(16, 4, 4);
    cfg.min_headers[0] = RqEntryWidth'(RqEntries - RsvMax - 5 * 20);
    cfg.min_write_headers[0] = '0;
    cfg.min_blocks[0] = RqBlockWidth'(RqBlocks - RsvMax - 5 * 4);
    for (int c = 1; c <= 2; c++) begin
      cfg.min_headers[c] = '0;
      cfg.min_write_headers[c] = '0;
      cfg.min_blocks[c] = '0;
    end
    step(8);
    freeze();
    grant_percent = 100;
    wdata_percent = 100;
    packer_percent = 100;
    start = cycle;
    while (cycle - start < 3200 && (cycle - start <= 200 || shown[1][dir])) begin
      if (cycle - start == 200) show(1, '{cls: class_t'(1), dir: dir, count: RsvMax, atomic: 1'b0});
      for (int p = 2; p < NumPorts; p++) begin
        if (!shown[p][dir]) show(p, '{cls: class_t'(2), dir: dir, count: 1, atomic: 1'b0});
      end
      step(1);
    end
    start += 200;
    if (shown[1][dir]) begin
      fail($sformatf("burst of 16 pieces, direction %0d, not taken in 3000 cycles beside bursts of one piece",
                     dir));
    end else begin
      $display("shared_wait: burst of 16 pieces, direction %0d, taken %0d cycles after it was shown",
               dir, taken_cycle[1][dir] - start);
    end
    withdraw_ports = '1;
    step(2);
    drain();
  endtask

  // Again 16 headers and 16 blocks are shared. Port 2 sends single writes of class 2, whose
  // headers come from its own 16 write headers, so they draw on the block pool alone, and port 3
  // sends single reads of class 3, which draw on the header pool alone. A write of 16 pieces of
  // class 1 on port 1 needs both pools whole. Once it has been passed over WaitPasses times,
  // which here happens with nearly every grant of the other ports, neither pool takes
  // anything of the other ports until it goes, and what the pools hold then leaves within
  // SharedDrainCycles. A header leaves at its grant. A block leaves once its at most
  // LinesPerBlock lines were written on the one write data port and read by the one packer, so
  // 16 blocks take at most 2 * 16 * LinesPerBlock cycles, and 16 more cover the start of the
  // follow and the offer, append, pop and read latencies.
  localparam int unsigned SharedWaitPasses = 32;
  localparam int unsigned SharedDrainCycles = 2 * RsvMax * LinesPerBlock + 16;

  // 16 shared headers and 16 shared blocks, class 2 writes from their own 16 write headers
  task automatic two_pools_setup();
    set_reservations(16, 4, 4);
    cfg.min_headers[0] = RqEntryWidth'(RqEntries - 2 * RsvMax - 4 * 20);
    cfg.min_write_headers[0] = '0;
    cfg.min_blocks[0] = RqBlockWidth'(RqBlocks - RsvMax - 4 * 4);
    for (int c = 1; c <= 3; c++) begin
      cfg.min_headers[c] = '0;
      cfg.min_write_headers[c] = (c == 2) ? RqEntryWidth'(RsvMax) : '0;
      cfg.min_blocks[c] = '0;
    end
    step(8);
    freeze();
  endtask

  task automatic shared_wait_mixed();
    int unsigned start;
    int unsigned waited;
    int unsigned bound;
    int other_before[2];
    int other_after[2];
    two_pools_setup();
    grant_percent = 100;
    wdata_percent = 100;
    packer_percent = 100;

    // Both pools in use before the write is shown
    start = cycle;
    while (cycle - start < 200) begin
      if (!shown[2][DirWrite]) show(2, '{cls: class_t'(2), dir: DirWrite, count: 1, atomic: 1'b0});
      if (!shown[3][DirRead]) show(3, '{cls: class_t'(3), dir: DirRead, count: 1, atomic: 1'b0});
      step(1);
    end

    bound = SharedWaitPasses + SharedDrainCycles;
    other_before = '{taken_count[2][DirWrite], taken_count[3][DirRead]};
    show(1, '{cls: class_t'(1), dir: DirWrite, count: RsvMax, atomic: 1'b0});
    start = cycle;
    while (cycle - start < 4 * bound && (shown[1][DirWrite] || cycle - start < 2 * bound)) begin
      if (!shown[2][DirWrite]) show(2, '{cls: class_t'(2), dir: DirWrite, count: 1, atomic: 1'b0});
      if (!shown[3][DirRead]) show(3, '{cls: class_t'(3), dir: DirRead, count: 1, atomic: 1'b0});
      step(1);
    end
    other_after = '{taken_count[2][DirWrite], taken_count[3][DirRead]};

    if (shown[1][DirWrite]) begin
      fail($sformatf("write of 16 pieces not taken in %0d cycles beside single writes and reads",
                     cycle - start));
    end else begin
      waited = taken_cycle[1][DirWrite] - start;
      $display("shared_wait_mixed: write of 16 pieces taken %0d cycles after it was shown, bound %0d",
               waited, bound);
      if (waited > bound) fail($sformatf("write of 16 pieces taken after %0d cycles", waited));
    end
    $display("shared_wait_mixed: %0d single writes and %0d single reads taken in %0d cycles",
             other_after[0] - other_before[0], other_after[1] - other_before[1], cycle - start);
    if (other_after[0] == other_before[0] || other_after[1] == other_before[1]) begin
      fail("the single writes or reads stopped");
    end
    withdraw_ports = '1;
    step(2);
    drain();
  endtask

  // Classes 0 and 1 have no minimums, and the others leave 95 shared blocks, one fewer than
  // three ports' block caps, and TurnsSharedHeaders shared headers. The scheduler grants a head
  // in every TurnsGrantEvery-th cycle.
  localparam int unsigned TurnsWarmUp = 2000;
  localparam int unsigned TurnsWindow = 10000;
  localparam int unsigned TurnsSharedHeaders = 32;
  localparam int unsigned TurnsGrantEvery = 10;
  localparam int unsigned TurnsGrants = TurnsWindow / TurnsGrantEvery;
  localparam int unsigned TurnsSlowPacker = 1;
  localparam real TurnsSpread = 0.10;
  localparam real TurnsFloor = 0.95;

  task automatic turns_setup(int block_cap);
    int minimums;
    set_reservations(16, 4, 0);
    for (int c = 0; c <= 1; c++) begin
      cfg.min_headers[c] = '0;
      cfg.min_write_headers[c] = '0;
    end
    for (int c = 4; c < NumClasses; c++) cfg.min_blocks[c] = RqBlockWidth'(8);
    cfg.min_blocks[4] = RqBlockWidth'(9);
    minimums = 0;
    for (int c = 0; c < NumClasses; c++) begin
      minimums += int'(cfg.min_headers[c]) + int'(cfg.min_write_headers[c]);
    end
    cfg.min_headers[7] = RqEntryWidth'(int'(cfg.min_headers[7]) + RqEntries - minimums -
                                       TurnsSharedHeaders);
    set_port_caps(128, 64, block_cap);
    step(8);
    freeze();
    wdata_percent = 100;
  endtask

  // Ports 1 to 3 keep a write of class 1 and, with reads set, a single read of class 0 on offer.
  // Port 1's writes have first_pieces pieces, the others one.
  task automatic turns_traffic(int unsigned cycles, int first_pieces, bit reads);
    repeat (cycles) begin
      for (int p = 1; p < NumPorts; p++) begin
        if (!shown[p][DirWrite]) begin
          show(p, '{cls: class_t'(1), dir: DirWrite, count: (p == 1) ? first_pieces : 1,
                    atomic: 1'b0});
        end
        if (reads && !shown[p][DirRead]) begin
          show(p, '{cls: class_t'(0), dir: DirRead, count: 1, atomic: 1'b0});
        end
      end
      grant_percent = (cycle % TurnsGrantEvery == 0) ? 100 : 0;
      step(1);
    end
  endtask

  function automatic int turns_taken(int earlier[NumPorts][2], dir_e dir);
    int sum;
    sum = 0;
    for (int p = 1; p < NumPorts; p++) sum += taken_count[p][dir] - earlier[p][dir];
    return sum;
  endfunction

  // Ports 1 to 3 send single writes and single reads. While blocks come back the ports take
  // turns at the blocks, and each must get its share of the writes and of the reads. While
  // blocks come back slowly, a write waits for one in turn, but every grant still finds a read
  // or a write of ports 1 to 3 queued, so they must take TurnsFloor of the grants or more. Once
  // the packer stops, every write waits for good, and the reads must do the same.
  task automatic shared_turns();
    int earlier[NumPorts][2];
    int taken;

    turns_setup(32);
    packer_percent = 100;
    turns_traffic(TurnsWarmUp, 1, 1'b1);
    earlier = taken_count;
    turns_traffic(TurnsWindow, 1, 1'b1);
    for (int d = 0; d < 2; d++) begin
      real mean;
      mean = real'(turns_taken(earlier, dir_e'(d))) / real'(NumPorts - 1);
      $display("shared_turns: %s per port %0d %0d %0d in %0d cycles",
               (d == int'(DirWrite)) ? "writes" : "reads", taken_count[1][d] - earlier[1][d],
               taken_count[2][d] - earlier[2][d], taken_count[3][d] - earlier[3][d], TurnsWindow);
      for (int p = 1; p < NumPorts; p++) begin
        real share;
        share = real'(taken_count[p][d] - earlier[p][d]);
        if (mean == 0.0 || share < (1.0 - TurnsSpread) * mean ||
            share > (1.0 + TurnsSpread) * mean) begin
          fail($sformatf("port %0d took %0.0f bursts of direction %0d, the mean of ports 1 to 3 is %0.1f",
                         p, share, d, mean));
        end
      end
    end

    packer_percent = TurnsSlowPacker;
    turns_traffic(TurnsWarmUp, 1, 1'b1);
    earlier = taken_count;
    turns_traffic(TurnsWindow, 1, 1'b1);
    taken = turns_taken(earlier, DirWrite) + turns_taken(earlier, DirRead);
    $display("shared_turns: %0d writes and %0d reads for %0d grants with blocks coming back slowly",
             turns_taken(earlier, DirWrite), turns_taken(earlier, DirRead), TurnsGrants);
    if (real'(taken) < TurnsFloor * real'(TurnsGrants)) begin
      fail($sformatf("%0d bursts taken for %0d grants with blocks coming back slowly", taken,
                     TurnsGrants));
    end

    packer_percent = 0;
    turns_traffic(TurnsWarmUp, 1, 1'b1);
    earlier = taken_count;
    turns_traffic(TurnsWindow, 1, 1'b1);
    taken = turns_taken(earlier, DirRead);
    $display("shared_turns: %0d reads for %0d grants with no block coming back", taken,
             TurnsGrants);
    if (real'(taken) < TurnsFloor * real'(TurnsGrants)) begin
      fail($sformatf("%0d reads taken for %0d grants while the writes waited for blocks", taken,
                     TurnsGrants));
    end

    withdraw_ports = '1;
    step(2);
    drain();
  endtask

  // No block ever comes back. Port 1 sends writes of four pieces and ports 2 and 3 single
  // writes, under block caps that do not bind, so a single write can take the last shared
  // blocks while port 1's write does not fit. Then ports 1 to 3 also send single reads, which
  // need no block, and they must take TurnsFloor of the grants or more.
  localparam int unsigned StuckFillCycles = 1500;
  localparam int unsigned StuckWindow = 5000;

  task automatic shared_stuck();
    int earlier[NumPorts][2];
    int taken;

    turns_setup(64);
    packer_percent = 0;
    turns_traffic(StuckFillCycles, 4, 1'b0);
    earlier = taken_count;
    turns_traffic(StuckWindow, 4, 1'b1);
    taken = turns_taken(earlier, DirRead);
    $display("shared_stuck: %0d reads for %0d grants beside writes of four pieces that wait",
             taken, StuckWindow / TurnsGrantEvery);
    if (real'(taken) < TurnsFloor * real'(StuckWindow / TurnsGrantEvery)) begin
      fail($sformatf("%0d reads taken for %0d grants while the writes waited for blocks", taken,
                     StuckWindow / TurnsGrantEvery));
    end

    withdraw_ports = '1;
    step(2);
    drain();
  endtask

  // As in shared_wait_mixed, port 2 refills the block pool with single writes and port 3 the
  // header pool with single reads, but the write of port 1 has two pieces and so fits whenever
  // both pools have two free. The scheduler grants a head every fifth cycle, so the pools stay
  // full and the two refills take turns at what each grant frees. Each refill is a pass, or
  // arms one for the next refill of the other pool, so the write is due within two grants per
  // pass. The pools then drain to it within one grant per entry they hold, and 16 cycles cover
  // the latencies.
  localparam int unsigned SmallGrantEvery = 5;
  localparam int unsigned SmallBound =
      SmallGrantEvery * (2 * SharedWaitPasses + 2 * RsvMax) + 16;

  task automatic shared_wait_small();
    int unsigned start;
    two_pools_setup();
    wdata_percent = 100;
    packer_percent = 100;

    start = cycle;
    while (cycle - start < 4 * SmallBound && (cycle - start <= 200 || shown[1][DirWrite])) begin
      if (cycle - start == 200) show(1, '{cls: class_t'(1), dir: DirWrite, count: 2, atomic: 1'b0});
      if (!shown[2][DirWrite]) show(2, '{cls: class_t'(2), dir: DirWrite, count: 1, atomic: 1'b0});
      if (!shown[3][DirRead]) show(3, '{cls: class_t'(3), dir: DirRead, count: 1, atomic: 1'b0});
      grant_percent = ((cycle - start) % SmallGrantEvery == 0) ? 100 : 0;
      step(1);
    end
    start += 200;
    if (shown[1][DirWrite]) begin
      fail($sformatf("write of 2 pieces not taken in %0d cycles beside single writes and reads",
                     cycle - start));
    end else begin
      $display("shared_wait_small: write of 2 pieces taken %0d cycles after it was shown, bound %0d",
               taken_cycle[1][DirWrite] - start, SmallBound);
      if (taken_cycle[1][DirWrite] - start > SmallBound) fail("write of 2 pieces taken too late");
    end
    withdraw_ports = '1;
    step(2);
    drain();
  endtask

  // Port 1's read header cap is 15, so a read of 15 pieces fits it but gets no open grant, which
  // needs 16. Ports 2 and 3 keep single reads on offer and take them on open grants, whose
  // shares leave fewer shared headers than the read needs in every cycle, although nothing is
  // granted to them for one burst. Each such cycle is a pass, so the read is due after
  // SharedWaitPasses cycles and is taken once the 48 shared headers have drained at one grant
  // per cycle, with 16 cycles for the latencies.
  localparam int unsigned OpenSharedHeaders = 48;
  localparam int unsigned OpenPieces = 15;
  localparam int unsigned OpenBound = SharedWaitPasses + OpenSharedHeaders + 16;

  task automatic shared_wait_open();
    int unsigned start;
    int minimums;
    set_reservations(16, 4, 4);
    for (int c = 1; c <= 2; c++) begin
      cfg.min_headers[c] = '0;
      cfg.min_write_headers[c] = '0;
    end
    minimums = 0;
    for (int c = 0; c < NumClasses; c++) begin
      minimums += int'(cfg.min_headers[c]) + int'(cfg.min_write_headers[c]);
    end
    cfg.min_headers[0] = RqEntryWidth'(int'(cfg.min_headers[0]) + RqEntries - minimums -
                                       OpenSharedHeaders);
    set_port_caps(128, 64, 32);
    cfg.port_read_headers[1] = (RqEntryWidth + 1)'(OpenPieces);
    step(8);
    freeze();
    grant_percent = 100;
    wdata_percent = 100;
    packer_percent = 100;

    start = cycle;
    while (cycle - start < 4 * OpenBound + 200 && (cycle - start <= 200 || shown[1][DirRead])) begin
      if (cycle - start == 200) begin
        show(1, '{cls: class_t'(1), dir: DirRead, count: OpenPieces, atomic: 1'b0});
      end
      for (int p = 2; p < NumPorts; p++) begin
        if (!shown[p][DirRead]) show(p, '{cls: class_t'(2), dir: DirRead, count: 1, atomic: 1'b0});
      end
      step(1);
    end
    start += 200;
    if (shown[1][DirRead]) begin
      fail($sformatf("read of %0d pieces not taken in %0d cycles beside reads on open grants",
                     OpenPieces, cycle - start));
    end else begin
      $display("shared_wait_open: read of %0d pieces taken %0d cycles after it was shown, bound %0d",
               OpenPieces, taken_cycle[1][DirRead] - start, OpenBound);
      if (taken_cycle[1][DirRead] - start > OpenBound) fail("read taken too late");
    end
    withdraw_ports = '1;
    step(2);
    drain();
  endtask

  // New minimums for one class that keep 16 headers and 16 blocks shared, as the register block
  // stores them, at random
  task automatic random_minimums(int cls);
    int other_headers;
    int other_blocks;
    int room;
    int headers;
    other_headers = 0;
    other_blocks = 0;
    for (int c = 0; c < NumClasses; c++) begin
      if (c == cls) continue;
      other_headers += int'(cfg.min_headers[c]) + int'(cfg.min_write_headers[c]);
      other_blocks += int'(cfg.min_blocks[c]);
    end
    room = RqEntries - RsvMax - other_headers;
    headers = $urandom_range(0, min_int(room, 96));
    cfg.min_headers[cls] = RqEntryWidth'(headers);
    cfg.min_write_headers[cls] = RqEntryWidth'($urandom_range(0, min_int(room - headers, 32)));
    cfg.min_blocks[cls] = RqBlockWidth'($urandom_range(0, min_int(RqBlocks - RsvMax - other_blocks,
                                                                 24)));
  endtask

  // Minimums raised and lowered at random under traffic. Bursts pause around each write, as in
  // min_change, because the model takes a burst under the new values at once.
  task automatic min_random();
    set_reservations(16, 4, 4);
    step(8);
    random_traffic(1000);
    for (int round = 0; round < 60; round++) begin
      withdraw_ports = '1;
      burst_percent = 0;
      step(4);
      random_minimums($urandom_range(0, NumClasses - 1));
      settle_check("random minimums");
      random_traffic(1);
      grant_percent = (round % 3 == 0) ? 5 : 50;
      step($urandom_range(50, 400));
    end
    drain();
  endtask

  // A link down flushes the blocks of every popped write back through the tracker while bursts
  // are half enqueued and new ones come in. Afterwards the counts are exact again.
  task automatic flush_in_middle();
    int got;
    set_reservations(8, 4, 4);
    step(8);
    random_traffic(1500);
    long_percent = 60;
    req_percent = 20;
    step(300);
    flush_all = 1'b1;
    flush_percent = 100;
    grant_percent = 100;
    packer_percent = 100;
    step(400);
    flush_all = 1'b0;
    flush_percent = 20;
    random_traffic(1500);
    drain();
    fill_count(0, DirRead, 1, 0, got);
    check_count("class 0 reads after the flush", got, 8 + RqEntries - NumClasses * 12);
    withdraw_ports = '1;
    step(2);
    drain();
  endtask

  // Random deferral and return against the model. The scheduler keeps the port rules, so grants
  // of every class, port and direction come in append order across the port lists.
  task automatic defer_test();
    int unsigned start_grants[NumPorts];
    int unsigned rate_before[NumPorts];
    set_reservations(4, 2, 2);
    set_port_caps(64, 64, 32);
    step(8);
    for (int round = 0; round < 4; round++) begin
      random_traffic(0);
      defer_traffic();
      if (round == 1) begin
        // Short bursts of deferrals: the append slot, the refill requests and the loads all
        // meet often
        defer_percent = 80;
        return_percent = 90;
      end
      if (round == 3) begin
        // Grants starved, so the lists grow long and the caps bind
        grant_percent = 20;
      end
      for (int phase = 0; phase < 6; phase++) begin
        for (int p = 0; p < NumPorts; p++) port_stalled[p] = $urandom_range(99) < 25;
        step(800);
      end
      drain();
    end

    // Port 0 stalls while every port keeps issuing: its heads go to its port lists and it holds
    // only its caps, while the other ports keep being granted
    random_traffic(0);
    defer_traffic();
    limit_percent = 0;
    room_all = 1'b1;
    step(500);
    start_grants = grants_port;
    step(3000);
    for (int p = 1; p < NumPorts; p++) begin
      $display("defer: port %0d granted %0d requests in 3000 cycles before port 0 stalls", p,
               grants_port[p] - start_grants[p]);
    end
    for (int p = 1; p < NumPorts; p++) rate_before[p] = grants_port[p] - start_grants[p];
    port_stalled = 4'b0001;
    step(500);
    start_grants = grants_port;
    step(3000);
    if (grants_port[0] != start_grants[0]) begin
      fail($sformatf("stalled port 0 was granted %0d requests", grants_port[0] - start_grants[0]));
    end
    for (int p = 1; p < NumPorts; p++) begin
      if (2 * (grants_port[p] - start_grants[p]) < rate_before[p]) begin
        fail($sformatf("port %0d granted only %0d requests beside a stalled port 0", p,
                       grants_port[p] - start_grants[p]));
      end else begin
        $display("defer: port %0d granted %0d requests beside a stalled port 0", p,
                 grants_port[p] - start_grants[p]);
      end
    end
    if (port_hdr[0][0] > 64 || port_hdr[0][1] > 64 || port_blk[0] > 32) begin
      fail("stalled port 0 holds more than its caps");
    end
    $display("defer: stalled port 0 holds %0d reads, %0d writes, %0d blocks", port_hdr[0][0],
             port_hdr[0][1], port_blk[0]);
    port_stalled = '0;
    step(1000);
    drain();
    $display("defer: %0d deferred, %0d loaded, %0d returned, %0d held drain flags checked",
             deferrals, loads, returns, drain_holds);
    if (deferrals < 1000 || returns != deferrals) begin
      fail($sformatf("%0d deferrals and %0d returns", deferrals, returns));
    end
  endtask

  // Port 0 stalls while every class is over its limits and every peer is limited, and runs again
  // with peer limits on in every other round. Its port lists must return every request once it
  // can take them, whatever the class limits, and with peer limits on once the classes of their
  // fronts are due.
  localparam int unsigned LimitedDrainLimit = 3000;
  localparam int unsigned LimitedHeldCycles = 500;

  function automatic int unsigned port0_listed();
    return plists[0].size() + plists[1].size();
  endfunction

  task automatic defer_limited_test();
    int unsigned waited;
    int unsigned listed;
    int unsigned taken_seen;
    set_reservations(4, 2, 2);
    set_port_caps(64, 64, 32);
    step(8);
    for (int round = 0; round < 4; round++) begin
      bit peer_held;
      peer_held = round % 2 == 1;
      random_traffic(0);
      defer_traffic();
      limit_percent = 100;
      room_all = 1'b1;
      peer_limited_set = '1;
      port_stalled = 4'b0001;

      // Limits come on after the stall, with no more deferrals, because a head whose peer is
      // limited would go to its peer's list, which this model does not keep. The deferrals stop
      // one cycle early, because a deferral granted in the last stalled cycle pops in the next
      // one and would then see the limits.
      step(1499);
      if (peer_held) defer_percent = 0;
      step(1);
      if (port0_listed() == 0) fail("port 0 stalled without deferrals");
      burst_percent = 0;
      port_stalled = '0;
      peer_limits_on_set = peer_held;

      // Fronts to limited peers stay while their classes are not due
      if (peer_held) begin
        listed = port0_listed();
        step(LimitedHeldCycles);
        if (port0_listed() < listed) begin
          fail($sformatf("port 0 lists returned %0d requests to limited peers", listed -
                         port0_listed()));
        end
        if (front_held == '0) fail("no front reported held by its peer");
        front_due_set = '1;
      end
      waited = 0;
      taken_seen = 0;
      while (port0_listed() != 0 && waited < LimitedDrainLimit) begin
        step(1);
        waited++;
        taken_seen += $countones(front_taken);
      end
      $display("defer_limited: port 0 lists empty %0d cycles after they could go, peer limits %0d, %0d taken past their peer",
               waited, peer_held, taken_seen);
      if (port0_listed() != 0) begin
        fail($sformatf("port 0 lists still hold %0d requests with every class limited",
                       port0_listed()));
      end
      if (peer_held && taken_seen == 0) fail("no front reported taken past its peer's limit");
      if (!peer_held && taken_seen != 0) fail("front reported taken past a limit that was off");
      front_due_set = '0;
      peer_limited_set = '0;
      peer_limits_on_set = 1'b0;
      drain();
    end
  endtask

  // Deferrals to peer lists under random peer and class limits, stalled ports and free heads
  // deferred at random. The scheduler here keeps the head flags and the port rules, and the
  // model checks every load against the rules and the grant order of every port, ID and
  // direction within a class.
  task automatic peer_test();
    set_reservations(4, 2, 2);
    set_port_caps(64, 64, 32);
    cfg.peer_shift = 3'($urandom_range(PeerShiftMax));
    peer_mode = 1'b1;
    step(8);
    for (int round = 0; round < 5; round++) begin
      random_traffic(0);
      defer_traffic();
      defer_percent = 5;
      peer_span = 6;
      id_span = 8;
      peer_flip_percent = 2;
      if (round == 1) begin
        // Few IDs, so buckets and bits are shared all the time
        id_span = 2;
        peer_flip_percent = 20;
      end
      if (round == 2) begin
        // Many peers and IDs that share buckets
        peer_span = NumPeers;
        id_span = 16;
      end
      if (round == 3) begin
        // Every head deferred that may be, so the append slots, moves and refills meet often
        defer_percent = 60;
        return_percent = 90;
      end
      if (round == 4) begin
        // Two peers with short lists, so deferrals often meet the leaving front of their list
        peer_span = 2;
        id_span = 4;
        defer_percent = 70;
        return_percent = 100;
        grant_percent = 90;
      end
      peer_limits_on_set = 1'b1;
      for (int phase = 0; phase < 6; phase++) begin
        for (int p = 0; p < NumPorts; p++) port_stalled[p] = $urandom_range(99) < 15;
        for (int k = 0; k < NumPeers; k++) peer_limited_set[k] = $urandom_range(99) < 40;
        if (phase == 4) peer_limits_on_set = 1'b0;
        step(800);
      end
      peer_flip_percent = 0;
      peer_limited_set = '0;
      peer_limits_on_set = 1'b0;
      drain();
    end
    $display("peer: %0d deferred, %0d loaded (%0d staged), %0d moved, %0d dropped, %0d returned",
             deferrals, loads, staged_loads, moves, drops, returns);
    $display("peer: %0d appends with a forwarded tail, %0d onto a tail that left its list, %0d of them in the cycle it left, %0d refills staged at once",
             tail_forwards, leave_appends, leave_now_appends, bypasses);
    if (deferrals < 1000 || returns != deferrals) begin
      fail($sformatf("%0d deferrals and %0d returns", deferrals, returns));
    end
    if (staged_loads == 0 || moves == 0 || drops == 0 || tail_forwards == 0 ||
        leave_appends == 0 || bypasses == 0) begin
      fail("peer lists not exercised in every case");
    end
    peer_mode = 1'b0;
  endtask

  // Exact counts at the port caps, release at grant and return, deferred entries counting, a
  // lowered cap that takes nothing back, and caps changed under traffic
  task automatic port_caps_test();
    int got;
    bit ok;
    int unsigned freed;
    set_reservations(0, 0, 0);
    set_port_caps(RqEntries, RqEntries, RqBlocks);
    cfg.port_read_headers[0] = 20;
    cfg.port_write_headers[0] = 18;
    cfg.port_write_headers[1] = 40;
    cfg.port_blocks[1] = 24;
    cfg.port_write_headers[2] = 17;
    cfg.port_blocks[2] = 64;
    cfg.port_read_headers[3] = 33;
    step(8);
    fill_count(1, DirRead, 1, 0, got);
    check_count("port 0 reads at a cap of 20", got, 20);
    fill_count(2, DirWrite, 1, 0, got);
    check_count("port 0 writes at a cap of 18 beside its full reads", got, 18);
    fill_count(3, DirWrite, 1, 1, got);
    check_count("port 1 writes at caps of 40 headers and 24 blocks", got, 24);
    fill_count(4, DirWrite, 1, 2, got);
    check_count("port 2 writes at caps of 17 headers and 64 blocks", got, 17);
    fill_count(5, DirRead, 5, 3, got);
    check_count("port 3 reads of 5 pieces at a cap of 33", got, 6);
    fill_count(6, DirRead, 1, 3, got);
    check_count("port 3 reads of 1 piece after them", got, 3);
    wdata_percent = 100;
    step(100);
    wdata_percent = 0;
    check_port_counts("full ports");

    // A granted header comes back to its port, and not before the grant
    try_burst(0, 1, DirRead, 1, 50, ok);
    if (ok) fail("port 0 read taken at its cap");
    freed = cycle;
    free_one(1, DirRead);
    step(20);
    if (shown[0][DirRead]) begin
      fail("port 0 read not taken after a grant of port 0");
    end else if (taken_cycle[0][DirRead] <= freed) begin
      fail("port 0 read taken before the grant");
    end

    // A deferred entry keeps counting, and a returned grant releases it
    return_percent = 0;
    defer_only = 1'b1;
    free_one(1, DirRead);
    defer_only = 1'b0;
    step(10);
    if (!ret_head.head.valid) fail("deferred read not loaded into the returned register");
    try_burst(0, 1, DirRead, 1, 50, ok);
    if (ok) fail("port 0 read taken while its deferred read still counts");
    return_percent = 100;
    grant_percent = 100;
    grant_one_list = 1'b1;
    grant_list = -1;
    step(1);
    grant_percent = 0;
    grant_one_list = 1'b0;
    step(20);
    if (shown[0][DirRead]) fail("port 0 read not taken after its deferred read was returned");
    check_port_counts("after the return");

    // A lowered cap takes nothing back: port 0 holds 20 reads, and with a cap of 16 takes the
    // next read only once 5 are granted
    cfg.port_read_headers[0] = 16;
    settle_check("lowered cap");
    step(2);
    if (port_hdr[0][DirRead] != 20) fail("lowered cap changed the count");
    check_port_counts("after the lowered cap");
    show(0, '{cls: class_t'(1), dir: DirRead, count: 1, atomic: 1'b0});
    for (int n = 0; n < 4; n++) free_one(1, DirRead);
    step(30);
    if (!shown[0][DirRead]) fail("port 0 read taken with 16 held at a cap of 16");
    free_one(1, DirRead);
    step(30);
    if (shown[0][DirRead]) fail("port 0 read not taken with 15 held at a cap of 16");
    withdraw_ports = '1;
    step(2);
    drain();

    // Caps changed under traffic, with deferrals: every reservation keeps the caps in force
    // within five cycles of the write, a lowered cap drains by grants
    set_reservations(4, 2, 2);
    set_port_caps(64, 64, 32);
    step(8);
    random_traffic(0);
    defer_traffic();
    long_percent = 40;
    for (int round = 0; round < 12; round++) begin
      int p;
      step(400);
      p = $urandom_range(NumPorts - 1);
      cfg.port_read_headers[p] = (RqEntryWidth + 1)'($urandom_range(80, 16));
      cfg.port_write_headers[p] = (RqEntryWidth + 1)'($urandom_range(80, 16));
      cfg.port_blocks[p] = (RqBlockWidth + 1)'($urandom_range(40, 16));
      settle_check("new port caps");
      if (round % 4 == 3) begin
        for (int q = 0; q < NumPorts; q++) port_stalled[q] = $urandom_range(99) < 30;
      end
    end
    step(400);
    drain();

    // After the changes each port again gets exactly its caps
    set_reservations(0, 0, 0);
    set_port_caps(30, 19, 21);
    step(8);
    for (int p = 0; p < NumPorts; p++) begin
      fill_count(p, DirRead, 1, p, got);
      check_count($sformatf("port %0d reads at a cap of 30", p), got, 30);
      fill_count(p, DirWrite, 1, p, got);
      check_count($sformatf("port %0d writes at caps of 19 headers and 21 blocks", p), got, 19);
    end
    wdata_percent = 100;
    step(100);
    check_port_counts("every port full");
    drain();
  endtask

  initial begin
    int got;
    int unsigned seed;
    string test;
    errors = 0;
    cycle = 0;
    grants = 0;
    enqueues = 0;
    bursts_taken = 0;
    flush_all = 1'b0;
    debug = $test$plusargs("DEBUG");
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    cfg = '0;
    set_reservations(4, 2, 2);
    // Port caps as large as the queue, so that only the class reservations bind
    set_port_caps(RqEntries, RqEntries, RqBlocks);
    cfg_before = cfg;
    cfg_changed = 0;
    defer_percent = 0;
    defer_only = 1'b0;
    return_percent = 100;
    limit_percent = 0;
    follow_rule = 1'b0;
    room_all = 1'b1;
    port_stalled = '0;
    peer_mode = 1'b0;
    peer_span = NumPeers;
    id_span = 1 << MaxAxiIdWidth;
    peer_flip_percent = 0;
    peer_limited_set = '0;
    peer_limits_on_set = 1'b0;
    peer_limited = '0;
    peer_limits_on = 1'b0;
    front_due_set = '0;
    front_due = '0;
    moves = 0;
    drops = 0;
    staged_loads = 0;
    tail_forwards = 0;
    leave_appends = 0;
    leave_now_appends = 0;
    bypasses = 0;
    deferrals = 0;
    returns = 0;
    loads = 0;
    refill_cycles = 0;
    defer_held_cycles = 0;
    direct_after_load = 0;
    link_writes = 0;
    defer_grants = 0;
    defer_grants_before = 0;
    append_order = 0;
    for (int p = 0; p < NumPorts; p++) grants_port[p] = 0;
    read_percent = 50;
    long_percent = 25;
    room_percent = 100;
    withdraw_ports = '0;
    class_lo = 0;
    class_hi = NumClasses - 1;
    for (int p = 0; p < NumPorts; p++) begin
      taken_count[p] = '{0, 0};
      taken_cycle[p] = '{0, 0};
    end
    apply_reset();
    freeze();
    step(5);

    if (!$value$plusargs("TEST=%s", test)) begin
      test = "all";
    end

    // Random traffic with small reservations
    if (test == "all" || test == "random") begin
      random_traffic(20000);
      drain();

      // Grants starved, so the queue runs full and the reservations decide every burst
      set_reservations(24, 8, 6);
      step(8);
      random_traffic(2000);
      grant_percent = 4;
      read_percent  = 90;
      step(10000);
      drain();
      $display("random: %0d bursts taken, %0d enqueued, %0d granted", bursts_taken, enqueues,
               grants);
    end

    // Reservations: each class fills what it may while nothing is granted
    if (test == "all" || test == "reserve") begin
      set_reservations(8, 4, 4);
      step(8);
      fill_count(0, DirRead, 1, 0, got);
      check_count("class 0 reads", got, 8 + RqEntries - NumClasses * 12);
      fill_count(1, DirWrite, 1, 1, got);
      check_count("class 1 writes", got, 12);
      fill_count(2, DirRead, 1, 2, got);
      check_count("class 2 reads", got, 8);
      fill_count(2, DirWrite, 1, 3, got);
      check_count("class 2 writes", got, 4);
      drain();

      // Block reservations bind before headers
      set_reservations(0, 0, 12);
      step(8);
      fill_count(3, DirWrite, 1, 3, got);
      check_count("class 3 writes", got, 12 + RqBlocks - NumClasses * 12);
      fill_count(4, DirWrite, 1, 0, got);
      check_count("class 4 writes", got, 12);
      drain();

      // Bursts of several pieces take what they need at once, and wait when it is not there
      set_reservations(8, 4, 4);
      step(8);
      fill_count(5, DirRead, 5, 2, got);
      check_count("class 5 reads of 5 pieces", got, (8 + RqEntries - NumClasses * 12) / 5);
      // Class 5 left 4 shared headers, so class 6 has its own 12 and those 4
      fill_count(6, DirWrite, 5, 1, got);
      check_count("class 6 writes of 5 pieces", got,
                  (12 + (8 + RqEntries - NumClasses * 12) % 5) / 5);
      drain();
    end

    if (test == "all" || test == "class_full") begin
      class_full();
    end

    if (test == "all" || test == "four_ports") begin
      four_ports();
    end

    if (test == "all" || test == "edge") begin
      pool_edge();
    end

    if (test == "all" || test == "flush") begin
      flush_in_middle();
    end

    // New minimums written under traffic: they are in force within five cycles, the shared
    // use that other classes hold above the new cap drains by grants, and then class 0 finds
    // its whole new minimum
    if (test == "all" || test == "min_change") begin
      int unsigned written;
      int unsigned waited;
      int rest0;
      set_reservations(4, 2, 2);
      step(8);

      // Class 0 stays idle while the others fill the queue, so its new minimums always land on
      // blocks that the others hold in the shared pool, whatever the random mix
      random_traffic(0);
      class_lo = 1;
      step(2000);
      grant_percent = 4;
      step(3000);

      // A burst taken just after the write can still count under the old values, which the
      // rule model here does not follow, so bursts pause around the write
      withdraw_ports = '1;
      burst_percent = 0;
      step(4);
      cfg.min_headers[0] = RqEntryWidth'(96);
      cfg.min_write_headers[0] = RqEntryWidth'(16);
      cfg.min_blocks[0] = RqBlockWidth'(24);
      written = cycle;
      while (u_dut.u_space.cfg_q != cfg || u_dut.u_space.settle_q != 2'd3) begin
        step(1);
        if (cycle - written > MinChangeCycles) break;
      end
      waited = cycle - written;
      $display("min_change: new minimums in force %0d cycles after the write, %0d over the cap",
               waited, shared_over());
      if (waited > MinChangeCycles) fail("new minimums not in force within the bound");
      if (shared_over() == 0) fail("the change left no shared use above the new cap to drain");

      // Traffic goes on under the new values while the excess drains
      random_traffic(1);
      written = cycle;
      while (shared_over() != 0 && cycle - written < 20000) step(1);
      $display("min_change: shared use within the new cap %0d cycles later", cycle - written);
      if (shared_over() != 0) fail("shared use never came back under the new cap");
      random_traffic(2000);

      // Class 1 takes every header it may, and class 0 must still find its own
      withdraw_ports = '1;
      fill_count(1, DirRead, 1, 1, got);
      rest0 = reads_held[0] + writes_held[0] - min_int(writes_held[0], 16);
      fill_count(0, DirRead, 1, 0, got);
      check_count("class 0 reads after the change", got, max_int(0, 96 - rest0));
      drain();
    end

    if (test == "all" || test == "over_held") begin
      over_held();
    end

    if (test == "all" || test == "min_lower") begin
      min_lower();
    end

    if (test == "all" || test == "shared_wait") begin
      shared_wait(DirRead);
      shared_wait(DirWrite);
    end

    if (test == "all" || test == "shared_wait_mixed") begin
      shared_wait_mixed();
    end

    if (test == "all" || test == "shared_turns") begin
      shared_turns();
    end

    if (test == "all" || test == "shared_stuck") begin
      shared_stuck();
    end

    if (test == "all" || test == "shared_wait_small") begin
      shared_wait_small();
    end

    if (test == "all" || test == "shared_wait_open") begin
      shared_wait_open();
    end

    if (test == "all" || test == "min_random") begin
      min_random();
    end

    // One list granted every cycle, after enough traffic that entries come from the free list
    if (test == "all" || test == "throughput") begin
      random_traffic(2000);
      drain();
      set_reservations(0, 0, 0);
      step(8);
      throughput(5, DirRead, 300);
      throughput(6, DirWrite, 100);
    end

    // Reset in mid-traffic, then traffic again
    if (test == "all" || test == "reset") begin
      random_traffic(3000);
      apply_reset();
      random_traffic(5000);
      drain();
    end

    if (test == "all" || test == "defer") begin
      defer_test();
    end

    if (test == "all" || test == "defer_limited") begin
      defer_limited_test();
    end

    if (test == "all" || test == "port_caps") begin
      port_caps_test();
    end

    if (test == "all" || test == "peer") begin
      peer_test();
    end

    if (errors == 0) begin
      $display("%0d bursts taken, %0d enqueued, %0d granted", bursts_taken, enqueues, grants);
      $display("%0d deferred, %0d loaded, %0d returned", deferrals, loads, returns);
      $display("%0d cycles asking for a refill, %0d with deferrals held back, %0d deferrals to a list whose only entry was loaded at once, %0d deferrals linked in the RAM",
               refill_cycles, defer_held_cycles, direct_after_load, link_writes);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
