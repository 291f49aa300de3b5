// Scheduler and watchdog against a rule model, with queue and tracker models around them

module tb_sched;
  import tl_pkg::*;

  localparam int unsigned NumDirs = 2;
  localparam int unsigned DeficitSlackBytes = BlockBytes;
  localparam int unsigned QuantumUnitBytes = 1 << QuantumUnitShift;
  localparam int unsigned ListDepth = 6;
  localparam int unsigned SeqHalfRange = 1 << (EnqSeqWidth - 1);
  localparam int unsigned WaitMargin = 64;
  localparam real ShareTolerance = 0.03;
  localparam int unsigned TurnWaitCycles = 1023;
  localparam real LinkBytesX4 = 64.0 * 125.0 / 144.0;
  localparam int unsigned PortWaitMax = (1 << CycleCountWidth) - 1;
  localparam int unsigned TakeDrop = 8;

  // ---------------------------------------------------------------------------
  // Clock, reset and the units under test
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  cfg_sched_t cfg;
  logic cfg_applied;
  cfg_defer_t defer_cfg;
  logic link_active;
  link_width_e link_width;
  rq_head_t [NumClasses-1:0][NumDirs-1:0] head;
  rq_head_t [NumClasses-1:0][NumDirs-1:0] head_next;
  head_fit_t [NumClasses-1:0][NumDirs-1:0] head_fit;
  tags_free_t tags_free;
  head_status_t [NumClasses-1:0][NumDirs-1:0] status;
  logic trk_ready;
  logic [NumClasses-1:0] expired;
  rate_t [NumClasses-1:0] cc_rate;
  rq_ret_head_t ret_head;
  head_fit_t ret_fit;
  logic [NumPortLists-1:0] port_busy;
  logic [NumPortLists-1:0] port_drain;
  logic [NumPortLists-1:0] port_limited;
  logic [NumPortLists-1:0] port_take;
  logic defer_ok;
  logic refill_req;
  grant_t grant;
  sched_status_t sched_status;
  logic [NumClasses-1:0] class_limited;
  cfg_wd_t wd_cfg;
  wd_status_t wd_status;
  logic [NumClasses-1:0] front_held = '0;
  logic [NumClasses-1:0] front_taken = '0;
  logic [NumClasses-1:0] front_due;
  cc_mode_e cc_mode;
  head_flags_t [NumClasses-1:0][NumDirs-1:0] head_flags;
  head_flags_t [NumClasses-1:0][NumDirs-1:0] head_next_flags;
  logic peer_limits_on;
  logic [NumPortLists-1:0] port_stalling;

  tl_sched u_sched (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .cfg_applied_o  (cfg_applied),
      .cfg_defer_i    (defer_cfg),
      .link_active_i  (link_active),
      .link_width_i   (link_width),
      .head_i         (head),
      .head_next_i    (head_next),
      .head_fit_i     (head_fit),
      .tags_free_i    (tags_free),
      .trk_ready_i    ({trk_ready, trk_ready}),
      .wd_expired_i   (expired),
      .cc_rate_i      (cc_rate),
      .cc_mode_i      (cc_mode),
      .head_flags_i   (head_flags),
      .head_next_flags_i(head_next_flags),
      .ret_head_i     (ret_head),
      .ret_fit_i      (ret_fit),
      .port_busy_i    (port_busy),
      .port_drain_i   (port_drain),
      .port_limited_i (port_limited),
      .port_take_i    (port_take),
      .defer_ok_i     (defer_ok),
      .refill_req_i   (refill_req),
      .grant_o        (grant),
      .status_o       (sched_status),
      .class_limited_o(class_limited),
      .peer_limits_on_o(peer_limits_on),
      .port_stalling_o(port_stalling)
  );

  tl_watchdog u_watchdog (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (wd_cfg),
      .head_i       (head),
      .head_next_i  (head_next),
      .grant_i      (grant),
      .front_held_i (front_held),
      .front_taken_i(front_taken),
      .expired_o    (expired),
      .front_due_o  (front_due),
      .status_o     (wd_status)
  );

  // ---------------------------------------------------------------------------
  // Test settings
  // ---------------------------------------------------------------------------

  string test_name;
  int unsigned errors;
  longint unsigned cycle;

  // Traffic per class
  bit traffic_on[NumClasses];
  int unsigned list_depth[NumClasses];
  int unsigned read_percent[NumClasses];
  int unsigned atomic_percent[NumClasses];
  int unsigned min_bytes[NumClasses];
  int unsigned max_bytes[NumClasses];
  bit class_ports[NumClasses][NumPorts];
  int unsigned id_low[NumClasses];
  int unsigned id_high[NumClasses];
  int unsigned peer_low[NumClasses];
  int unsigned peer_high[NumClasses];

  int port_peer[NumPorts];

  // Limited flags of the peer controller. While peer_lists_held is set no peer list front can go,
  // as if the queue's staging were busy.
  bit peer_limited[NumPeers];
  bit peer_lists_held;

  // Tracker model limits
  int unsigned read_tags_total;
  int unsigned write_tags_total;
  int unsigned room_lines_total;
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned ready_percent;
  bit check_wait_bound;

  // Per-port caps and stalls. A stalled port returns nothing until it runs again, and a slow
  // port takes its own latency.
  int unsigned port_cap_lines[NumPorts];
  int unsigned port_write_cap[NumPorts];
  int unsigned port_requests_max;
  bit port_stalled[NumPorts];
  bit port_slow[NumPorts];
  int unsigned port_gap[NumPorts];
  int unsigned slow_latency_min;
  int unsigned slow_latency_max;

  // Scheduler mode as the rule model sees it
  sched_mode_e model_mode;

  // Request queue flags
  int unsigned defer_ok_percent;
  int unsigned refill_percent;

  // ---------------------------------------------------------------------------
  // Request queue model
  // ---------------------------------------------------------------------------

  typedef struct {
    rq_head_t head;
    longint unsigned seq;
  } entry_t;

  typedef struct {
    entry_t entry;
    int cls;
    int dir;
  } parked_t;

  entry_t lists[NumClasses][NumDirs][$];
  longint unsigned next_seq;

  // Port lists, the returned-head register and the deferrals that are appended two cycles late
  parked_t port_lists[NumPortLists][$];
  bit ret_valid;
  parked_t ret_entry;
  bit append_valid[2];
  parked_t append_entry[2];
  grant_kind_e append_kind[2];
  int unsigned load_next;

  // Peer lists and the deferred requests of each port, direction and ID, with the list that
  // holds the youngest of them
  parked_t peer_lists[NumPeers][$];
  int unsigned id_count[int];
  int id_list[int];

  function automatic int id_key(rq_head_t entry, int dir);
    return (2 * entry.port + dir) * 256 + entry.id;
  endfunction

  function automatic int unsigned lines_of(int unsigned offset, int unsigned bytes);
    return (offset + bytes - 1) / LineBytes - offset / LineBytes + 1;
  endfunction

  function automatic int list_of(rq_head_t entry, int dir);
    return 2 * entry.port + dir;
  endfunction

  function automatic longint unsigned oldest_live();
    longint unsigned oldest = next_seq;
    for (int cls = 0; cls < NumClasses; cls++) begin
      for (int dir = 0; dir < NumDirs; dir++) begin
        if (lists[cls][dir].size() != 0 && lists[cls][dir][0].seq < oldest) begin
          oldest = lists[cls][dir][0].seq;
        end
      end
    end
    return oldest;
  endfunction

  // Requests of a port anywhere in the queue, which its header caps bound
  function automatic int unsigned port_requests(int port);
    int unsigned count = 0;
    for (int cls = 0; cls < NumClasses; cls++) begin
      for (int dir = 0; dir < NumDirs; dir++) begin
        for (int index = 0; index < lists[cls][dir].size(); index++) begin
          count += lists[cls][dir][index].head.port == port;
        end
      end
    end
    for (int dir = 0; dir < NumDirs; dir++) count += port_lists[2*port+dir].size();
    for (int peer = 0; peer < NumPeers; peer++) begin
      foreach (peer_lists[peer][index]) count += peer_lists[peer][index].entry.head.port == port;
    end
    count += ret_valid && ret_entry.entry.head.port == port;
    for (int stage = 0; stage < 2; stage++) begin
      count += append_valid[stage] && append_entry[stage].entry.head.port == port;
    end
    return count;
  endfunction

  // One new request per class and cycle keeps an active class backlogged
  task automatic refill();
    for (int cls = 0; cls < NumClasses; cls++) begin
      int unsigned queued = lists[cls][DirRead].size() + lists[cls][DirWrite].size();
      if (traffic_on[cls] && queued < list_depth[cls] && next_seq - oldest_live() < SeqHalfRange - 8) begin
        entry_t entry;
        int unsigned bytes;
        int unsigned offset;
        int dir;
        int port;
        int ports[$];
        bytes = $urandom_range(max_bytes[cls], min_bytes[cls]);
        offset = $urandom_range(BlockBytes - bytes, 0);
        dir = ($urandom_range(99, 0) < read_percent[cls]) ? DirRead : DirWrite;
        for (int candidate = 0; candidate < NumPorts; candidate++) begin
          if (class_ports[cls][candidate] && port_requests(candidate) < port_requests_max) begin
            ports.push_back(candidate);
          end
        end
        if (ports.size() != 0) begin
          port = ports[$urandom_range(ports.size() - 1, 0)];
          entry.head = '0;
          entry.head.valid = 1'b1;
          entry.head.port = port_t'(port);
          entry.head.id = axi_id_t'($urandom_range(id_high[cls], id_low[cls]));
          entry.head.peer = peer_t'($urandom_range(peer_high[cls], peer_low[cls]));
          if (port_peer[port] >= 0) entry.head.peer = peer_t'(port_peer[port]);
          entry.head.lines_m1 = line_index_t'(lines_of(offset, bytes) - 1);
          entry.head.cost = cost_t'(bytes);
          if (dir == DirWrite && $urandom_range(99, 0) < atomic_percent[cls]) begin
            entry.head.atomic = 1'b1;
            entry.head.lines_m1 = '0;
            entry.head.cost = cost_t'(2 * $urandom_range(32, 1));
          end
          entry.seq = next_seq;
          entry.head.seq = enq_seq_t'(next_seq);
          next_seq++;
          lists[cls][dir].push_back(entry);
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tracker model
  // ---------------------------------------------------------------------------

  // Reads never stream here: they take shared lines, and an atomic takes a line of its port's
  // streaming buffer
  typedef struct {
    longint unsigned release_cycle;
    bit read_tag;
    bit atomic;
    port_t port;
    int unsigned lines;
  } outstanding_t;

  outstanding_t outstanding[$];
  bit take_now[NumPortLists];
  longint unsigned last_take[NumPortLists];
  int unsigned free_read_tags;
  int unsigned free_write_tags;
  int unsigned free_lines;
  int unsigned room_limit;
  int unsigned room_withheld;
  int unsigned free_stream[NumPorts];
  int unsigned port_lines[NumPorts];
  int unsigned port_writes[NumPorts];

  // The grant of the previous cycle, which the tracker's flags do not show yet, and the class
  // list that the queue pops a cycle late
  bit last_valid;
  outstanding_t last_taken;
  bit last_pop;
  bit last_defer;
  int last_cls;
  int last_dir;
  rq_head_t last_head;
  head_flags_t last_flags;
  head_flags_t taken_flags;

  function automatic int unsigned room_needed(rq_head_t entry, int dir);
    if (dir == DirRead) return entry.lines_m1 + 1;
    return entry.atomic ? 1 : 0;
  endfunction

  // The port's caps, after every grant so far
  function automatic bit cap_fits(rq_head_t entry, int dir);
    if (dir == DirRead) return port_lines[entry.port] + room_needed(entry, dir) <=
        port_cap_lines[entry.port];
    return port_writes[entry.port] + 1 <= port_write_cap[entry.port];
  endfunction

  // Status of a head after every grant so far, as the rule model sees it. The block-wide part
  // alone decides for the returned head.
  function automatic head_status_t exact_status(rq_head_t entry, int dir, bit with_caps);
    head_status_t result;
    if (dir == DirRead) begin
      result.tag_ok = free_read_tags != 0;
      result.room_ok = free_lines >= room_needed(entry, dir);
      result.shared_room = 1'b1;
    end else begin
      result.tag_ok = free_write_tags != 0;
      result.room_ok = !entry.atomic || free_stream[entry.port] != 0;
      result.shared_room = 1'b0;
    end
    if (with_caps) result.room_ok &= cap_fits(entry, dir);
    return result;
  endfunction

  // Fit flags as the tracker registers them: without the grant of the previous cycle, which the
  // scheduler takes off itself
  function automatic head_fit_t fit_flags(rq_head_t entry, int dir);
    head_fit_t fit;
    int unsigned shared_before;
    int unsigned stream_before;
    int unsigned cap_before;
    int unsigned writes_before;
    fit = '0;
    shared_before = free_lines;
    stream_before = free_stream[entry.port];
    cap_before = port_lines[entry.port];
    writes_before = port_writes[entry.port];
    if (last_valid && last_taken.read_tag) shared_before += last_taken.lines;
    if (last_valid && last_taken.atomic && last_taken.port == entry.port) stream_before++;
    if (last_valid && last_taken.read_tag && last_taken.port == entry.port) begin
      cap_before -= last_taken.lines;
    end
    if (last_valid && !last_taken.read_tag && last_taken.port == entry.port) writes_before--;
    for (int e = 0; e < FitWindow; e++) begin
      if (dir == DirRead) begin
        fit.shared[e] = shared_before >= room_needed(entry, dir) + e;
        fit.cap[e] = cap_before + room_needed(entry, dir) + e <= port_cap_lines[entry.port];
      end else begin
        fit.stream[e] = stream_before >= 1 + e;
        fit.cap[e] = writes_before + 1 + e <= port_write_cap[entry.port];
      end
    end
    return fit;
  endfunction

  function automatic bit is_fifo();
    return model_mode == SchedFifo;
  endfunction

  function automatic bit peer_held(peer_t peer);
    return peer_limits_on && peer_limited[peer];
  endfunction

  // A port list front to a limited peer waits for its peer, until its peer is first free
  bit front_claimed[NumPortLists];

  function automatic bit front_peer_held(int list);
    if (port_lists[list].size() == 0 || front_claimed[list] || port_stalling[list]) return 0;
    return peer_held(port_lists[list][0].entry.head.peer);
  endfunction

  // Heads of a port list whose front waits for its peer alone pass it, unless the returned
  // register holds a request of the list
  function automatic bit list_passes(int list);
    return front_peer_held(list) &&
        !(ret_valid && list_of(ret_entry.entry.head, ret_entry.dir) == list);
  endfunction

  // A port can take the front of its list under its caps, whatever its class's limits
  function automatic bit front_ready(int list);
    parked_t front;
    if (port_lists[list].size() == 0) return 0;
    front = port_lists[list][0];
    return cap_fits(front.entry.head, front.dir) && !front_peer_held(list);
  endfunction

  // A peer list front is held while peer limits are on and its peer or its class is limited
  function automatic bit peer_list_limited(int peer);
    parked_t front;
    if (peer_lists[peer].size() == 0) return 0;
    front = peer_lists[peer][0];
    return peer_limits_on && !is_fifo() && (peer_limited[peer] || class_limited[front.cls]);
  endfunction

  // The front of a peer list is loaded when its port list is empty and its port can take it,
  // and moved to its port list when not
  function automatic bit peer_front_free(int peer);
    if (peer_lists[peer].size() == 0 || peer_lists_held) return 0;
    return !peer_list_limited(peer);
  endfunction

  // Flags of a shown head, from the queue state after this cycle's appends and returns
  function automatic head_flags_t flags_of(rq_head_t entry, int dir);
    head_flags_t flags;
    int key;
    int list;
    flags = '0;
    if (!entry.valid) return flags;
    flags.peer_limited = peer_limited[entry.peer];
    key = id_key(entry, dir);
    if (id_count.exists(key) && id_count[key] != 0) begin
      list = id_list[key];
      flags.id_deferred = list >= NumPortLists && peer_list_limited(list - NumPortLists);
      flags.id_waits = !flags.id_deferred;
    end else begin
      flags.port_pass = list_passes(list_of(entry, dir));
    end
    return flags;
  endfunction

  // Build every packed input in a local copy and write it whole. In the Verilator build,
  // nonblocking writes to single elements in a loop of this timed task kept only the last one.
  task automatic drive_inputs();
    int unsigned read_before;
    int unsigned write_before;
    rq_head_t [NumClasses-1:0][NumDirs-1:0] new_head;
    rq_head_t [NumClasses-1:0][NumDirs-1:0] new_head_next;
    head_flags_t [NumClasses-1:0][NumDirs-1:0] new_flags;
    head_flags_t [NumClasses-1:0][NumDirs-1:0] new_next_flags;
    head_fit_t [NumClasses-1:0][NumDirs-1:0] new_fit;
    head_status_t [NumClasses-1:0][NumDirs-1:0] new_status;
    logic [NumPortLists-1:0] new_busy;
    logic [NumPortLists-1:0] new_drain;
    logic [NumPortLists-1:0] new_limited;
    logic [NumPortLists-1:0] new_take;
    for (int list = 0; list < NumPortLists; list++) begin
      if (port_lists[list].size() != 0 && !peer_held(port_lists[list][0].entry.head.peer)) begin
        front_claimed[list] = 1;
      end
    end
    read_before = free_read_tags + (last_valid && last_taken.read_tag);
    write_before = free_write_tags + (last_valid && !last_taken.read_tag);
    for (int cls = 0; cls < NumClasses; cls++) begin
      for (int dir = 0; dir < NumDirs; dir++) begin
        rq_head_t entry;
        rq_head_t next;
        entry = (lists[cls][dir].size() != 0) ? lists[cls][dir][0].head : '0;
        next = (lists[cls][dir].size() > 1) ? lists[cls][dir][1].head : '0;
        // The queue pops the list of the previous grant or deferral a cycle late
        model_flags[cls][dir] = flags_of(entry, dir);
        if (last_pop && last_cls == cls && last_dir == dir) begin
          new_head[cls][dir] = last_head;
          new_head_next[cls][dir] = entry;
          new_flags[cls][dir] = last_flags;
          new_next_flags[cls][dir] = model_flags[cls][dir];
        end else begin
          new_head[cls][dir] = entry;
          new_head_next[cls][dir] = next;
          new_flags[cls][dir] = model_flags[cls][dir];
          new_next_flags[cls][dir] = flags_of(next, dir);
        end
        new_fit[cls][dir] = fit_flags(entry, dir);
        new_status[cls][dir] = exact_status(entry, dir, 1);
      end
    end
    head <= new_head;
    head_next <= new_head_next;
    head_flags <= new_flags;
    head_next_flags <= new_next_flags;
    head_fit <= new_fit;
    status <= new_status;
    tags_free <= '{
        read_one: read_before >= 1,
        read_two: read_before >= 2,
        write_one: write_before >= 1,
        write_two: write_before >= 2
    };
    trk_ready <= $urandom_range(99, 0) < ready_percent;

    // Busy and draining port lists, from the state after this cycle's grant and load. A list
    // whose only request sits in the returned register drains.
    for (int list = 0; list < NumPortLists; list++) begin
      bit busy;
      busy = port_lists[list].size() != 0 ||
          (ret_valid && list_of(ret_entry.entry.head, ret_entry.dir) == list);
      new_busy[list] = busy;
      new_drain[list] = busy && (port_lists[list].size() == 0 || front_ready(list));
      new_limited[list] = front_peer_held(list);
    end
    port_busy <= new_busy;
    port_drain <= new_drain;
    port_limited <= new_limited;
    if (ret_valid) begin
      ret_head <= '{head: ret_entry.entry.head, cls: class_t'(ret_entry.cls), dir: dir_e'(ret_entry.dir)};
      ret_fit <= fit_flags(ret_entry.entry.head, ret_entry.dir);
    end else begin
      ret_head <= '0;
      ret_fit <= '0;
    end
    for (int list = 0; list < NumPortLists; list++) new_take[list] = take_now[list];
    port_take <= new_take;
    defer_ok <= $urandom_range(99, 0) < defer_ok_percent;
    refill_req <= $urandom_range(99, 0) < refill_percent;
  endtask

  // ---------------------------------------------------------------------------
  // Rule model
  // ---------------------------------------------------------------------------

  // Active configuration as the model sees it, from the scheduler's reset values
  int unsigned model_quantum[NumClasses];
  int unsigned model_group[NumClasses];
  longint model_deficit[NumClasses];
  bit model_applied;
  bit expect_applied;

  // Stall ages per port list, their registered PORT_WAIT and PORT_WAIT/4 flags and the busy
  // flags of the previous cycle
  int unsigned model_age[NumPortLists];
  bit model_reached[NumPortLists];
  bit model_stalling[NumPortLists];
  bit model_busy[NumPortLists];

  // Our own deferrals of the two cycles before, which the busy flags do not show yet. Stage 0
  // is the deferral of the previous cycle.
  typedef struct {
    bit valid;
    bit for_port;
    int list;
    port_t port;
    int dir;
    axi_id_t id;
  } sent_t;

  sent_t sent[2];

  function automatic bit sent_busy(int list);
    return (sent[0].for_port && sent[0].list == list) || (sent[1].for_port && sent[1].list == list);
  endfunction

  function automatic bit sent_id_match(rq_head_t entry, int dir);
    bit match = 0;
    for (int stage = 0; stage < 2; stage++) begin
      match |= sent[stage].valid && sent[stage].dir == dir && sent[stage].port == entry.port &&
          sent[stage].id == entry.id;
    end
    return match;
  endfunction

  // Flags of every list front as driven for this cycle
  head_flags_t model_flags[NumClasses][NumDirs];

  // What the registered outputs must show in the next cycle
  bit expect_limits_on;
  bit expect_limited[NumClasses];
  sched_status_t expect_status;

  // Measurements
  longint unsigned class_bytes[NumClasses];
  longint unsigned class_grants[NumClasses];
  longint unsigned wait_count[NumClasses];
  longint unsigned max_wait[NumClasses];
  longint unsigned round_ends;
  longint unsigned watchdog_grants;
  longint unsigned min_rate_grants;
  longint unsigned applies;
  bit measuring;
  longint unsigned measured_cycles;
  longint unsigned empty_cycles[NumClasses];
  longint unsigned simultaneous_expiries;
  bit last_expired[NumClasses];
  bit last_front_due[NumClasses];
  longint unsigned return_grants;
  longint unsigned return_floor_grants;
  longint unsigned room_wait_writes;
  longint unsigned busy_deferrals;
  longint unsigned pass_grants;
  longint unsigned free_busy_deferrals;
  longint unsigned id_deferrals;
  longint unsigned peer_deferrals;
  longint unsigned expired_id_deferrals;
  longint unsigned limited_watchdog_grants;
  longint unsigned id_wait_cycles;
  int unsigned limited_wait[NumClasses][NumDirs];
  int unsigned limited_wait_max;
  bit check_limited_wait;
  longint unsigned expired_id_cycles;
  longint unsigned port0_peer_deferrals;
  longint unsigned port0_port_deferrals;
  grant_kind_e port0_first_kind;
  longint unsigned wait_deferrals;
  longint unsigned exact_wait_deferrals;
  longint unsigned list_wait_deferrals[NumPortLists];
  longint unsigned class_deferrals[NumClasses];
  longint unsigned hold_cycles;
  longint unsigned hold_other_grants;
  int unsigned hold_class;
  longint unsigned age_rises;
  longint unsigned age_falls;
  longint unsigned age_both;
  longint unsigned age_floors;
  longint unsigned age_restarts;
  longint unsigned port0_stalled_cycles;
  longint unsigned port0_age_max;
  longint unsigned draining_kept;
  longint unsigned stalling_ended;

  task automatic model_reset();
    model_mode = SchedDrr;
    for (int cls = 0; cls < NumClasses; cls++) begin
      model_quantum[cls] = BlockBytes / QuantumUnitBytes;
      model_group[cls] = cls;
      model_deficit[cls] = 0;
      wait_count[cls] = 0;
      max_wait[cls] = 0;
      expect_limited[cls] = 0;
    end
    for (int list = 0; list < NumPortLists; list++) begin
      model_age[list] = 0;
      model_reached[list] = 0;
      model_stalling[list] = 0;
      model_busy[list] = 0;
    end
    model_applied  = 0;
    expect_applied = 0;
    sent[0] = '{default: 0};
    sent[1] = '{default: 0};
    expect_status = '0;
    expect_limits_on = 0;
    for (int cls = 0; cls < NumClasses; cls++) begin
      for (int dir = 0; dir < NumDirs; dir++) begin
        model_flags[cls][dir] = '0;
        limited_wait[cls][dir] = 0;
      end
    end
  endtask

  function automatic bit is_older(longint unsigned first, longint unsigned second);
    return first < second;
  endfunction

  function automatic longint unsigned entry_seq(int cls, int dir);
    return lists[cls][dir][0].seq;
  endfunction

  // A broken scheduler can fail a check in every cycle, so the run stops after a few
  localparam int unsigned MaxErrors = 20;

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
    if (errors >= MaxErrors) $fatal(1, "TEST FAILED after %0d errors", errors);
  endfunction

  // Lowest group among the classes set in the mask; -1 when none
  function automatic int lowest_group_of(bit mask[NumClasses]);
    int best = -1;
    for (int cls = 0; cls < NumClasses; cls++) begin
      if (mask[cls] && (best < 0 || model_group[cls] < best)) best = model_group[cls];
    end
    return best;
  endfunction

  // Checks one cycle's grant against the rules and moves the model on
  task automatic model_cycle();
    bit valid[NumClasses][NumDirs];
    bit live[NumClasses][NumDirs];
    bit busy_head[NumClasses][NumDirs];
    bit passes[NumClasses][NumDirs];
    bit tied[NumClasses][NumDirs];
    bit id_held[NumClasses][NumDirs];
    bit id_waiting[NumClasses][NumDirs];
    bit limit_held[NumClasses][NumDirs];
    bit candidate[NumClasses][NumDirs];
    bit cap_held[NumClasses][NumDirs];
    bit peer_only[NumClasses][NumDirs];
    bit for_port[NumClasses][NumDirs];
    bit limits_on;
    bit held[NumClasses][NumDirs];
    bit ok[NumClasses][NumDirs];
    bit usable[NumClasses][NumDirs];
    bit port_blocked[NumClasses][NumDirs];
    bit deferrable[NumClasses][NumDirs];
    bit list_busy[NumPortLists];
    bit restart[NumPortLists];
    bit reached[NumPortLists];
    bit stalling[NumPortLists];
    bit stalled[NumPortLists];
    bit due[NumClasses][NumDirs];
    bit backlogged[NumClasses];
    bit active[NumClasses];
    bit eligible[NumClasses];
    bit class_held[NumClasses];
    bit class_stalled[NumClasses];
    int pick[NumClasses];
    bit read_tag_wait[NumClasses];
    bit write_tag_wait[NumClasses];
    bit room_wait[NumClasses];
    bit port_hold[NumClasses][NumPortLists];
    bit contender[NumClasses];
    bit in_scope[NumClasses];
    bit wait_pending[NumClasses];
    bit watchdog_set[NumClasses];
    bit min_rate_set[NumClasses];
    bit ready_set[NumClasses];
    bit any_watchdog, any_min_rate, any_ready, any_contender, any_backlog, any_deficit_left;
    bit any_free_left, any_draining_left, any_stalling_left;
    bit any_deferrable, any_room_wait, any_read_tag_wait, any_write_tag_wait;
    bit none_can_go;
    bit round_set[NumClasses];
    bit any_round_grant;
    bit turn_valid;
    int turn_cls;
    bit strict, fifo, can_link, can_grant, round_end, boundary, apply;
    bit ret_live, ret_usable, ret_room_wait;
    head_status_t ret_status;
    bit watchdog_go, ret_go, defer_go, side_go;
    int scope_group, watchdog_group, wait_group;
    int cls_granted, dir_granted;
    int ret_cls_granted;
    int deferred_cls, deferred_dir;
    longint unsigned cost;
    longint unsigned oldest_live_seq;

    strict = model_mode == SchedStrict;
    fifo = model_mode == SchedFifo;
    if (peer_limits_on !== expect_limits_on) begin
      fail($sformatf("peer_limits_on_o is %b, expected %b", peer_limits_on, expect_limits_on));
    end
    limits_on = peer_limits_on && !fifo;
    expect_limits_on = cc_mode == CcPeer && !fifo;
    can_link = link_active && trk_ready;
    can_grant = can_link && !refill_req;

    for (int cls = 0; cls < NumClasses; cls++) begin
      if (u_sched.u_drr.deficit_q[cls] !== DeficitWidth'(model_deficit[cls])) begin
        fail($sformatf(
             "class %0d deficit %0d, model %0d", cls, u_sched.u_drr.deficit_q[cls], model_deficit[cls]));
        model_deficit[cls] = u_sched.u_drr.deficit_q[cls];
      end
      if (class_limited[cls] !== expect_limited[cls]) begin
        fail($sformatf("class %0d limited flag is %b", cls, class_limited[cls]));
      end
    end
    for (int list = 0; list < NumPortLists; list++) begin
      if (u_sched.u_defer.age_q[list] !== cycles_t'(model_age[list])) begin
        fail($sformatf("port list %0d stall age %0d, model %0d", list,
                       u_sched.u_defer.age_q[list], model_age[list]));
        model_age[list] = u_sched.u_defer.age_q[list];
      end
    end
    if (sched_status.valid !== expect_status.valid || sched_status.defer !== expect_status.defer ||
        ((expect_status.valid || expect_status.defer) && sched_status !== expect_status)) begin
      fail($sformatf("status %p, expected %p", sched_status, expect_status));
    end

    if (cfg_applied !== expect_applied) begin
      fail($sformatf("cfg_applied_o is %b, expected %b", cfg_applied, expect_applied));
    end

    // A port list that empties after a busy spell restarts its age, and its registered flags
    // no longer count
    for (int list = 0; list < NumPortLists; list++) begin
      list_busy[list] = port_busy[list] || sent_busy(list);
      restart[list] = model_busy[list] && !list_busy[list];
      reached[list] = model_reached[list] && !restart[list];
      stalling[list] = model_stalling[list] && !restart[list];
    end

    // Heads that wait for their port list, heads held by their port, heads the tracker can take
    any_backlog = 0;
    for (int cls = 0; cls < NumClasses; cls++) begin
      for (int dir = 0; dir < NumDirs; dir++) begin
        valid[cls][dir] = lists[cls][dir].size() != 0;
        busy_head[cls][dir] = 0;
        passes[cls][dir] = 0;
        tied[cls][dir] = 0;
        id_held[cls][dir] = 0;
        id_waiting[cls][dir] = 0;
        limit_held[cls][dir] = 0;
        candidate[cls][dir] = 0;
        cap_held[cls][dir] = 0;
        live[cls][dir] = 0;
        held[cls][dir] = 0;
        if (valid[cls][dir]) begin
          rq_head_t entry;
          head_flags_t flags;
          int list;
          bit busy;
          bit port_free;
          entry = lists[cls][dir][0].head;
          flags = model_flags[cls][dir];
          list = list_of(entry, dir);
          busy = port_busy[list] || sent_busy(list);
          passes[cls][dir] = flags.port_pass && !sent_id_match(entry, dir);
          tied[cls][dir] = flags.id_waits || flags.id_deferred || sent_id_match(entry, dir);
          busy_head[cls][dir] = busy && !port_drain[list] && !passes[cls][dir];
          port_free = (!busy && !port_drain[list]) || flags.port_pass;
          id_waiting[cls][dir] = port_free && flags.id_waits;
          id_held[cls][dir] = port_free && !flags.id_waits &&
              (flags.id_deferred || sent_id_match(entry, dir));
          candidate[cls][dir] = port_free && !flags.id_waits && !id_held[cls][dir];
          limit_held[cls][dir] = candidate[cls][dir] && limits_on && flags.peer_limited;
          live[cls][dir] = candidate[cls][dir] && !(limit_held[cls][dir] && !expired[cls]);
          cap_held[cls][dir] = candidate[cls][dir] && !cap_fits(entry, dir);
          held[cls][dir] = cap_held[cls][dir] && live[cls][dir];
        end
        ok[cls][dir] = live[cls][dir] && status[cls][dir].tag_ok && status[cls][dir].room_ok;
      end
      backlogged[cls] = valid[cls][0] || valid[cls][1];
      active[cls] = live[cls][0] || live[cls][1];
      any_backlog |= backlogged[cls];
    end

    // The returned head, on its block-wide status
    ret_live = ret_valid;
    ret_status = ret_valid ? exact_status(ret_entry.entry.head, ret_entry.dir, 0) : '0;

    // Expired classes and the class whose DRR turn it is keep what they wait for from
    // everyone else, a head held by its port only from its own port. The turn is read from the
    // scheduler and checked below.
    turn_valid = u_sched.u_drr.turn_valid_q;
    turn_cls = u_sched.u_drr.turn_cls_q;
    if (turn_valid) begin
      bit covered = 0;
      for (int dir = 0; dir < NumDirs; dir++) begin
        covered |= live[turn_cls][dir] &&
            model_deficit[turn_cls] >= lists[turn_cls][dir][0].head.cost;
      end
      turn_valid = covered;
    end
    any_room_wait = 0;
    any_read_tag_wait = 0;
    any_write_tag_wait = 0;
    for (int cls = 0; cls < NumClasses; cls++) begin
      bit waits;
      waits = (expired[cls] || (turn_valid && cls == turn_cls)) && active[cls] &&
          !ok[cls][0] && !ok[cls][1];
      read_tag_wait[cls] = waits && live[cls][DirRead] && !status[cls][DirRead].tag_ok;
      write_tag_wait[cls] = waits && live[cls][DirWrite] && !status[cls][DirWrite].tag_ok;
      room_wait[cls] = 0;
      for (int list = 0; list < NumPortLists; list++) port_hold[cls][list] = 0;
      for (int dir = 0; dir < NumDirs; dir++) begin
        if (waits && held[cls][dir]) begin
          port_hold[cls][list_of(lists[cls][dir][0].head, dir)] = 1;
        end else if (waits && live[cls][dir] && !status[cls][dir].room_ok) begin
          room_wait[cls] = 1;
        end
      end
      any_room_wait |= room_wait[cls];
      any_read_tag_wait |= read_tag_wait[cls];
      any_write_tag_wait |= write_tag_wait[cls];
    end
    ret_room_wait = ret_live && !ret_status.room_ok;
    ret_usable = ret_live && ret_status.tag_ok && ret_status.room_ok &&
        !(any_room_wait && ret_status.shared_room);
    for (int cls = 0; cls < NumClasses; cls++) begin
      bit other_read_tag, other_write_tag, other_room;
      other_read_tag = ret_live && ret_entry.dir == DirRead && !ret_status.tag_ok;
      other_write_tag = ret_live && ret_entry.dir == DirWrite && !ret_status.tag_ok;
      other_room = ret_room_wait;
      for (int other = 0; other < NumClasses; other++) begin
        if (other != cls) begin
          other_read_tag |= read_tag_wait[other];
          other_write_tag |= write_tag_wait[other];
          other_room |= room_wait[other];
        end
      end
      for (int dir = 0; dir < NumDirs; dir++) begin
        port_blocked[cls][dir] = 0;
        if (ok[cls][dir] && (dir == DirWrite || status[cls][dir].shared_room)) begin
          for (int other = 0; other < NumClasses; other++) begin
            port_blocked[cls][dir] |= other != cls &&
                port_hold[other][list_of(lists[cls][dir][0].head, dir)];
          end
        end
        usable[cls][dir] = ok[cls][dir] && !(dir == DirRead ? other_read_tag : other_write_tag) &&
            !(other_room && status[cls][dir].shared_room) && !port_blocked[cls][dir];
      end
      eligible[cls] = usable[cls][DirRead] || usable[cls][DirWrite];
      if (usable[cls][DirRead] && usable[cls][DirWrite]) begin
        pick[cls] = is_older(entry_seq(cls, DirWrite), entry_seq(cls, DirRead)) ? DirWrite :
            DirRead;
      end else if (usable[cls][DirRead] || usable[cls][DirWrite]) begin
        pick[cls] = usable[cls][DirWrite] ? DirWrite : DirRead;
      end else if (live[cls][DirRead] && live[cls][DirWrite]) begin
        pick[cls] = is_older(entry_seq(cls, DirWrite), entry_seq(cls, DirRead)) ? DirWrite :
            DirRead;
      end else begin
        pick[cls] = live[cls][DirWrite] ? DirWrite : DirRead;
      end
      class_held[cls] = !eligible[cls] && (held[cls][pick[cls]] || port_blocked[cls][pick[cls]]);
      class_stalled[cls] = class_held[cls] &&
          stalling[list_of(lists[cls][pick[cls]][0].head, pick[cls])];
    end

    // Candidate sets. The bucket flags are taken from the scheduler's rate unit, whose
    // rates are checked on their own by the byte counts of the rate tests.
    for (int cls = 0; cls < NumClasses; cls++) begin
      contender[cls] = eligible[cls] && u_sched.under_max[cls] && u_sched.under_cc[cls];
      watchdog_set[cls] = expired[cls] && eligible[cls];
      wait_pending[cls] = u_sched.under_max[cls] && u_sched.under_cc[cls] &&
          (eligible[cls] || class_held[cls]);
    end
    watchdog_group = lowest_group_of(watchdog_set);
    scope_group = lowest_group_of(contender);
    wait_group = lowest_group_of(wait_pending);
    any_watchdog = 0;
    any_min_rate = 0;
    any_ready = 0;
    any_contender = 0;
    for (int cls = 0; cls < NumClasses; cls++) begin
      if (strict && model_group[cls] != watchdog_group) watchdog_set[cls] = 0;
      in_scope[cls] = !strict || model_group[cls] == scope_group;
      min_rate_set[cls] = !fifo && contender[cls] && u_sched.min_tokens[cls];
      ready_set[cls] = !fifo && contender[cls] && in_scope[cls] &&
          model_deficit[cls] >= lists[cls][pick[cls]][0].head.cost;
      any_watchdog |= watchdog_set[cls];
      any_min_rate |= min_rate_set[cls];
      any_ready |= ready_set[cls];
      any_contender |= contender[cls] && in_scope[cls];
    end

    // Heads whose class is due, and the deferrable heads
    oldest_live_seq = next_seq;
    for (int cls = 0; cls < NumClasses; cls++) begin
      for (int dir = 0; dir < NumDirs; dir++) begin
        if (live[cls][dir] && entry_seq(cls, dir) < oldest_live_seq) begin
          oldest_live_seq = entry_seq(cls, dir);
        end
      end
    end
    any_deferrable = 0;
    none_can_go = 1;
    for (int cls = 0; cls < NumClasses; cls++) none_can_go &= !contender[cls];
    for (int cls = 0; cls < NumClasses; cls++) begin
      for (int dir = 0; dir < NumDirs; dir++) begin
        due[cls][dir] = expired[cls] || limit_held[cls][dir] || (fifo ?
            live[cls][dir] && entry_seq(cls, dir) == oldest_live_seq :
            (!strict || model_group[cls] == wait_group) && u_sched.under_max[cls] &&
            u_sched.under_cc[cls] && candidate[cls][dir] &&
            (model_deficit[cls] >= lists[cls][dir][0].head.cost ||
             (strict && model_group[cls] != scope_group) || none_can_go));
        for_port[cls][dir] = ((cap_held[cls][dir] || busy_head[cls][dir]) &&
                              reached[list_of(lists[cls][dir][0].head, dir)]) ||
            (busy_head[cls][dir] && tied[cls][dir] &&
             port_limited[list_of(lists[cls][dir][0].head, dir)]) ||
            (valid[cls][dir] && list_busy[list_of(lists[cls][dir][0].head, dir)] && expired[cls] &&
             !passes[cls][dir]);
        peer_only[cls][dir] = limit_held[cls][dir] && !cap_held[cls][dir];
        deferrable[cls][dir] = for_port[cls][dir] || id_held[cls][dir] || peer_only[cls][dir];
        any_deferrable |= deferrable[cls][dir];
      end
    end

    // The levels ahead of min rate and DRR
    watchdog_go = can_grant && any_watchdog;
    ret_go = can_link && ret_usable && !watchdog_go;
    defer_go = defer_ok && !refill_req && any_deferrable && !watchdog_go && !ret_go;
    side_go = ret_go || defer_go;

    // Round end and shadow apply, the round waiting for classes with deficit left. A class held
    // by its port keeps the round only while that port drains.
    any_free_left = 0;
    any_draining_left = 0;
    any_stalling_left = 0;
    for (int cls = 0; cls < NumClasses; cls++) begin
      bit left;
      left = active[cls] && in_scope[cls] && u_sched.under_max[cls] && u_sched.under_cc[cls] &&
          !u_sched.u_drr.turn_passed_q[cls] && model_deficit[cls] >= lists[cls][pick[cls]][0].head.cost;
      any_free_left |= left && !class_held[cls];
      any_draining_left |= left && class_held[cls] && !class_stalled[cls];
      any_stalling_left |= left && class_stalled[cls];
    end
    any_deficit_left = any_free_left || any_draining_left;
    round_end = can_grant && !side_go && !fifo && !any_watchdog && !any_min_rate && !any_ready &&
        any_contender && !any_deficit_left;
    if (measuring) begin
      draining_kept += can_grant && !side_go && !fifo && !any_watchdog && !any_min_rate &&
          !any_ready && any_contender && !any_free_left && any_draining_left;
      stalling_ended += round_end && any_stalling_left;
    end
    boundary = round_end || !any_backlog || !link_active || fifo;
    apply = cfg.update && boundary && !model_applied;
    model_applied = apply;
    expect_applied = apply;
    if (round_end) round_ends++;

    // A round-end cycle without new quanta grants among the contenders that the refill covers
    any_round_grant = 0;
    for (int cls = 0; cls < NumClasses; cls++) begin
      round_set[cls] = round_end && !apply && contender[cls] && in_scope[cls] &&
          model_deficit[cls] < lists[cls][pick[cls]][0].head.cost &&
          model_deficit[cls] + model_quantum[cls] * QuantumUnitBytes >=
          lists[cls][pick[cls]][0].head.cost;
      any_round_grant |= round_set[cls];
    end

    // The grant
    cls_granted = -1;
    dir_granted = -1;
    ret_cls_granted = -1;
    deferred_cls = -1;
    deferred_dir = -1;
    if (grant.valid === 1'b1 && grant.kind == GrantReturn) begin
      if (!ret_go) fail("returned grant out of its level");
      if (!ret_live) begin
        fail("returned grant without a returned head");
      end else begin
        if (grant.cls != ret_entry.cls || grant.dir != ret_entry.dir) fail("returned grant names another list");
        if (u_sched.grant_head !== ret_entry.entry.head) fail("returned head differs");
        if (grant.stream !== (ret_entry.dir == DirWrite && ret_entry.entry.head.atomic)) begin
          fail("returned grant home differs");
        end
        ret_cls_granted = ret_entry.cls;
      end
    end else if (grant_defers(grant) === 1'b1) begin
      if (!defer_go) fail("deferral out of its level");
      if (!deferrable[grant.cls][grant.dir]) begin
        fail($sformatf("deferral of class %0d dir %0d, which is not deferrable", grant.cls,
                       grant.dir));
      end else begin
        if ((grant.kind == GrantDeferPort) != for_port[grant.cls][grant.dir]) begin
          fail($sformatf("deferral of class %0d dir %0d as %s", grant.cls, grant.dir,
                         grant.kind.name()));
        end
        if (u_sched.grant_head !== lists[grant.cls][grant.dir][0].head) fail("deferred head differs");
        deferred_cls = grant.cls;
        deferred_dir = grant.dir;
        if (expired[grant.cls] && id_held[grant.cls][grant.dir]) expired_id_deferrals++;
        if (u_sched.grant_head.port == 0) begin
          if (port0_peer_deferrals + port0_port_deferrals == 0) port0_first_kind = grant.kind;
          if (grant.kind == GrantDeferPort) port0_port_deferrals++;
          else port0_peer_deferrals++;
        end
        if (busy_head[grant.cls][grant.dir]) begin
          busy_deferrals++;
          free_busy_deferrals += !tied[grant.cls][grant.dir] && !expired[grant.cls] &&
              !reached[list_of(lists[grant.cls][grant.dir][0].head, grant.dir)];
        end else if (id_held[grant.cls][grant.dir]) begin
          id_deferrals++;
        end else if (!for_port[grant.cls][grant.dir]) begin
          peer_deferrals++;
        end else begin
          wait_deferrals++;
          list_wait_deferrals[list_of(lists[grant.cls][grant.dir][0].head, grant.dir)]++;
          exact_wait_deferrals +=
              model_age[list_of(lists[grant.cls][grant.dir][0].head, grant.dir)] ==
              defer_cfg.port_wait;
        end
        class_deferrals[grant.cls]++;
      end
    end else if (grant.valid === 1'b1) begin
      cls_granted = grant.cls;
      dir_granted = grant.dir;
      if (grant.kind != GrantHead) fail("grant of an unknown kind");
      pass_grants += passes[cls_granted][dir_granted];
      if (!can_grant) fail("grant without link, tracker or slot");
      if (side_go) fail("class grant while the returned head or a deferral goes first");
      if (!usable[cls_granted][dir_granted]) begin
        fail($sformatf("grant of class %0d dir %0d, which is not eligible", cls_granted, dir_granted
             ));
      end else begin
        if (u_sched.grant_head !== lists[cls_granted][dir_granted][0].head) begin
          fail("granted head differs");
        end
        if (grant.stream !== (dir_granted == DirWrite && lists[cls_granted][dir_granted][0].head.atomic)) begin
          fail("grant home differs");
        end
        if (measuring && dir_granted == DirWrite && (ret_room_wait || any_room_wait)) begin
          room_wait_writes++;
        end
        if (!fifo && dir_granted != pick[cls_granted]) begin
          fail($sformatf(
               "class %0d granted dir %0d, the older eligible head is dir %0d",
               cls_granted,
               dir_granted,
               pick[cls_granted]
               ));
        end
      end
    end else if (grant.valid !== 1'b0) begin
      fail("grant valid unknown");
    end else if (side_go) begin
      fail("no grant, but the returned head or a deferral can go");
    end

    if (cls_granted >= 0 && limits_on && model_flags[cls_granted][dir_granted].peer_limited) begin
      if (!any_watchdog) fail($sformatf("class %0d granted to a limited peer", cls_granted));
      limited_watchdog_grants++;
    end

    // Limited heads whose port can take them are deferred within three cycles, and heads that
    // wait for their ID are never granted
    for (int cls = 0; cls < NumClasses; cls++) begin
      for (int dir = 0; dir < NumDirs; dir++) begin
        id_wait_cycles += id_waiting[cls][dir];
        expired_id_cycles += expired[cls] && (id_held[cls][dir] || id_waiting[cls][dir]);
        if (peer_only[cls][dir] && !(cls == deferred_cls && dir == deferred_dir)) begin
          limited_wait[cls][dir]++;
          if (limited_wait[cls][dir] > limited_wait_max) limited_wait_max = limited_wait[cls][dir];
          if (check_limited_wait && limited_wait[cls][dir] > 2) begin
            fail($sformatf("class %0d dir %0d limited head not deferred for %0d cycles", cls, dir,
                           limited_wait[cls][dir]));
          end
        end else begin
          limited_wait[cls][dir] = 0;
        end
      end
    end

    if (can_grant && !side_go && cls_granted >= 0) begin
      if (any_watchdog) begin
        if (!watchdog_set[cls_granted]) begin
          fail($sformatf("class %0d granted while an expired class waits", cls_granted));
        end
        watchdog_grants++;
      end else if (fifo) begin
        for (int cls = 0; cls < NumClasses; cls++) begin
          for (int dir = 0; dir < NumDirs; dir++) begin
            if (usable[cls][dir] && is_older(
                    entry_seq(cls, dir), entry_seq(cls_granted, dir_granted)
                )) begin
              fail($sformatf(
                   "FIFO grant of class %0d dir %0d, class %0d dir %0d is older",
                   cls_granted,
                   dir_granted,
                   cls,
                   dir
                   ));
            end
          end
        end
      end else if (any_min_rate) begin
        if (!min_rate_set[cls_granted]) fail("grant outside the min-rate classes");
        min_rate_grants++;
      end else if (any_round_grant) begin
        if (!round_set[cls_granted]) begin
          fail($sformatf("round-end grant of class %0d, which the refill does not cover",
                         cls_granted));
        end
      end else if (!ready_set[cls_granted]) begin
        fail($sformatf(
             "DRR grant of class %0d, which is not ready (deficit %0d)",
             cls_granted,
             model_deficit[cls_granted]
             ));
      end else if (turn_valid && ready_set[turn_cls] && cls_granted != turn_cls) begin
        fail($sformatf("DRR grant of class %0d while class %0d has the turn and is ready",
                       cls_granted, turn_cls));
      end
    end

    taken_valid = grant.valid === 1'b1 && (cls_granted >= 0 || ret_cls_granted >= 0 ||
                                            deferred_cls >= 0);
    taken_kind = grant.kind;
    taken_cls = grant.cls;
    taken_flags = model_flags[grant.cls][grant.dir];
    taken_dir = grant.dir;

    // Work conservation
    if (can_grant && !side_go && cls_granted < 0) begin
      bit fifo_any = 0;
      for (int cls = 0; cls < NumClasses; cls++) fifo_any |= fifo && eligible[cls];
      if (any_watchdog || any_min_rate || any_ready || fifo_any || any_round_grant)
        fail("no grant, but a class can go");
    end

    // Registered outputs of the next cycle
    expect_status = '0;
    if (grant.valid === 1'b1) begin
      expect_status.valid = grant_sends(grant);
      expect_status.defer = grant_defers(grant);
      expect_status.cls = grant.cls;
      expect_status.dir = grant.dir;
      expect_status.peer = u_sched.grant_head.peer;
      expect_status.bytes = u_sched.grant_head.cost;
    end
    for (int cls = 0; cls < NumClasses; cls++) begin
      expect_limited[cls] = !fifo && !(u_sched.under_max[cls] && u_sched.under_cc[cls]);
    end

    // Deficits
    for (int cls = 0; cls < NumClasses; cls++) begin
      longint limit;
      int unsigned quantum;
      quantum = apply ? cfg.quantum[cls] : model_quantum[cls];
      limit   = cfg.quantum[cls] * QuantumUnitBytes + DeficitSlackBytes;
      if (!backlogged[cls]) begin
        model_deficit[cls] = 0;
      end else if (cls == ret_cls_granted && !fifo) begin
        cost = ret_entry.entry.head.cost;
        if (measuring) begin
          return_floor_grants += model_deficit[cls] < cost;
        end
        model_deficit[cls] = (model_deficit[cls] > cost) ? model_deficit[cls] - cost : 0;
      end else if (cls == cls_granted && !fifo) begin
        cost = lists[cls_granted][dir_granted][0].head.cost;
        if (round_end) model_deficit[cls] += quantum * QuantumUnitBytes;
        model_deficit[cls] = (model_deficit[cls] > cost) ? model_deficit[cls] - cost : 0;
      end else if (round_end && in_scope[cls] && active[cls] &&
                   model_deficit[cls] < lists[cls][pick[cls]][0].head.cost) begin
        model_deficit[cls] += quantum * QuantumUnitBytes;
      end else if (apply && model_deficit[cls] > limit) begin
        model_deficit[cls] = limit;
      end
    end

    if (apply) begin
      applies++;
      model_mode = cfg.mode;
      for (int cls = 0; cls < NumClasses; cls++) begin
        model_quantum[cls] = cfg.quantum[cls];
        model_group[cls]   = cfg.group[cls];
      end
    end

    // Stall ages: one up while the port holds a due head, or while its busy list does not drain
    // up to PORT_WAIT, eight down when it took a response, both in one cycle, never below zero,
    // and zero after the list drained
    for (int list = 0; list < NumPortLists; list++) begin
      stalled[list] = port_busy[list] && !port_drain[list] && !port_limited[list] &&
          !model_reached[list];
    end
    for (int cls = 0; cls < NumClasses; cls++) begin
      for (int dir = 0; dir < NumDirs; dir++) begin
        if (cap_held[cls][dir] && due[cls][dir]) begin
          stalled[list_of(lists[cls][dir][0].head, dir)] = 1;
        end
      end
    end
    for (int list = 0; list < NumPortLists; list++) begin
      int unsigned risen;
      risen = model_age[list] + (stalled[list] && model_age[list] < PortWaitMax);
      if (measuring) begin
        age_rises += stalled[list] && !port_take[list] && !restart[list];
        age_falls += port_take[list] && !stalled[list] && !restart[list] && risen >= TakeDrop;
        age_both += port_take[list] && stalled[list] && !restart[list];
        age_floors += port_take[list] && !restart[list] && risen != 0 && risen < TakeDrop;
        age_restarts += restart[list] && model_age[list] != 0;
        if (list == 0 || list == 1) begin
          port0_stalled_cycles += stalled[list];
          if (risen > port0_age_max) port0_age_max = risen;
        end
      end
      if (restart[list]) begin
        model_age[list] = 0;
      end else if (port_take[list]) begin
        model_age[list] = (risen > TakeDrop) ? risen - TakeDrop : 0;
      end else begin
        model_age[list] = risen;
      end
      model_reached[list] = model_age[list] >= defer_cfg.port_wait;
      model_stalling[list] = model_age[list] >= defer_cfg.port_wait / 4;
      model_busy[list] = list_busy[list];
    end

    // The hold of an expired class held by its port, against service of the other ports
    if (measuring && expired[hold_class] && held[hold_class][DirRead] && !ok[hold_class][DirWrite]) begin
      hold_cycles++;
      if (cls_granted >= 0 && cls_granted != hold_class && dir_granted == DirRead &&
          lists[cls_granted][dir_granted][0].head.port != lists[hold_class][DirRead][0].head.port) begin
        hold_other_grants++;
      end
    end

    // Head waits, counted like the watchdog does. A returned grant leaves the class list alone.
    simultaneous_expiries += $countones(wd_status.expire_evt) >= 2;
    for (int cls = 0; cls < NumClasses; cls++) begin
      bit expect_expired;
      expect_expired = wait_count[cls] > wd_cfg.threshold;
      if (expired[cls] !== expect_expired) begin
        fail($sformatf(
             "class %0d expired is %b after %0d cycles of waiting",
             cls,
             expired[cls],
             wait_count[cls]
             ));
      end
      // A class whose held deferred fronts become due gives an expiry event of its own
      if (wd_status.expire_evt[cls] !== (expect_expired && !last_expired[cls])) begin
        fail($sformatf("class %0d expiry event is %b", cls, wd_status.expire_evt[cls]));
      end
      if (wd_status.front_evt[cls] !== (front_due[cls] && !last_front_due[cls])) begin
        fail($sformatf("class %0d front expiry event is %b", cls, wd_status.front_evt[cls]));
      end
      last_expired[cls] = expect_expired;
      last_front_due[cls] = front_due[cls];
      // A deferral of an expired class's head keeps the class expired
      if (!backlogged[cls] || cls == cls_granted || (cls == deferred_cls && !expect_expired)) begin
        wait_count[cls] = 0;
      end else begin
        wait_count[cls]++;
        if (wait_count[cls] > max_wait[cls]) max_wait[cls] = wait_count[cls];
        if (check_wait_bound && wait_count[cls] > wd_cfg.threshold + WaitMargin) begin
          fail($sformatf("class %0d waited %0d cycles", cls, wait_count[cls]));
          check_wait_bound = 0;
        end
      end
    end

    if (measuring) begin
      measured_cycles++;
      for (int cls = 0; cls < NumClasses; cls++) begin
        if (traffic_on[cls] && !backlogged[cls]) empty_cycles[cls]++;
      end
    end
    if (measuring && cls_granted >= 0) begin
      class_bytes[cls_granted] += lists[cls_granted][dir_granted][0].head.cost;
      class_grants[cls_granted]++;
    end
    if (measuring && ret_cls_granted >= 0) begin
      class_bytes[ret_cls_granted] += ret_entry.entry.head.cost;
      class_grants[ret_cls_granted]++;
      return_grants++;
    end
  endtask

  // Queue pops and tracker debits of the grant just made, and releases
  // The grant as the rule model saw it in the middle of the cycle, before the edge moved the
  // scheduler's registers
  bit taken_valid;
  grant_kind_e taken_kind;
  int taken_cls;
  int taken_dir;

  task automatic take_resources(rq_head_t granted, int dir);
    outstanding_t entry;
    int unsigned latency;
    latency = port_slow[granted.port] ? $urandom_range(slow_latency_max, slow_latency_min) :
        $urandom_range(latency_max, latency_min);
    entry.release_cycle = cycle + latency;
    entry.read_tag = dir == DirRead;
    entry.atomic = granted.atomic && !entry.read_tag;
    entry.port = granted.port;
    entry.lines = room_needed(granted, dir);
    if (entry.read_tag) begin
      free_read_tags--;
      free_lines -= entry.lines;
      port_lines[entry.port] += entry.lines;
    end else begin
      free_write_tags--;
      port_writes[entry.port]++;
      if (entry.atomic) free_stream[entry.port]--;
    end
    outstanding.push_back(entry);
    last_valid = 1;
    last_taken = entry;
  endtask

  // The returned register is loaded, round robin, with the front of a list whose port can take it
  // A free peer list front goes to its port list when that holds requests or its port cannot
  // take it, as the queue moves it
  task automatic move_peer_fronts();
    for (int peer = 0; peer < NumPeers; peer++) begin
      if (peer_front_free(peer)) begin
        parked_t front;
        int list;
        front = peer_lists[peer][0];
        list = list_of(front.entry.head, front.dir);
        if (port_lists[list].size() != 0 || !cap_fits(front.entry.head, front.dir)) begin
          port_lists[list].push_back(peer_lists[peer].pop_front());
        end
      end
    end
  endtask

  task automatic load_returned();
    for (int step = 0; step < NumPortLists + NumPeers; step++) begin
      int list;
      list = (load_next + step) % (NumPortLists + NumPeers);
      if (list < NumPortLists && front_ready(list)) begin
        ret_entry = port_lists[list].pop_front();
        front_claimed[list] = 0;
        ret_valid = 1;
        load_next = list + 1;
        break;
      end else if (list >= NumPortLists && peer_front_free(list - NumPortLists)) begin
        ret_entry = peer_lists[list-NumPortLists].pop_front();
        ret_valid = 1;
        load_next = list + 1;
        break;
      end
    end
  endtask

  // The list of a deferral: its ID's list while that holds deferred requests, else its port list
  // while that holds requests or the deferral is for the port, else its peer's list
  task automatic append_deferral(parked_t entry, grant_kind_e kind);
    int key;
    int list;
    bit limited;
    key = id_key(entry.entry.head, entry.dir);
    limited = peer_held(entry.entry.head.peer);
    if (id_count.exists(key) && id_count[key] != 0 && (id_list[key] >= NumPortLists || !limited)) begin
      list = id_list[key];
    end else if (!limited && (port_lists[list_of(entry.entry.head, entry.dir)].size() != 0 ||
                              kind == GrantDeferPort)) begin
      list = list_of(entry.entry.head, entry.dir);
    end else begin
      list = NumPortLists + entry.entry.head.peer;
    end
    if (list < NumPortLists) port_lists[list].push_back(entry);
    else peer_lists[list-NumPortLists].push_back(entry);
    id_count[key] = (id_count.exists(key) ? id_count[key] : 0) + 1;
    id_list[key] = list;
  endtask

  task automatic apply_grant();
    bit ret_was_empty;
    last_valid = 0;
    last_pop = 0;
    last_defer = 0;
    sent[1] = sent[0];
    sent[0] = '{default: 0};
    ret_was_empty = !ret_valid;
    if (append_valid[1]) append_deferral(append_entry[1], append_kind[1]);
    append_valid[1] = append_valid[0];
    append_entry[1] = append_entry[0];
    append_kind[1]  = append_kind[0];
    append_valid[0] = 0;
    if (taken_valid) begin
      rq_head_t granted;
      if (taken_kind == GrantReturn) begin
        take_resources(ret_entry.entry.head, taken_dir);
        id_count[id_key(ret_entry.entry.head, ret_entry.dir)]--;
        ret_valid = 0;
      end else begin
        granted = lists[taken_cls][taken_dir][0].head;
        if (taken_kind inside {GrantDefer, GrantDeferPort}) begin
          append_valid[0] = 1;
          append_entry[0] = '{entry: lists[taken_cls][taken_dir][0], cls: taken_cls, dir: taken_dir};
          append_kind[0] = taken_kind;
          last_defer = 1;
          sent[0] = '{valid: 1, for_port: taken_kind == GrantDeferPort &&
                          !(peer_limits_on && taken_flags.peer_limited),
                      list: list_of(granted, taken_dir), port: granted.port, dir: taken_dir,
                      id: granted.id};
        end else begin
          take_resources(granted, taken_dir);
        end
        void'(lists[taken_cls][taken_dir].pop_front());
        last_pop = 1;
        last_cls = taken_cls;
        last_dir = taken_dir;
        last_head = granted;
        last_flags = model_flags[taken_cls][taken_dir];
      end
    end
    taken_valid = 0;

    // Releases, each a response taken by its port. A port with a gap takes at most one response
    // per direction in that many cycles.
    for (int list = 0; list < NumPortLists; list++) take_now[list] = 0;
    for (int index = outstanding.size() - 1; index >= 0; index--) begin
      int list;
      int unsigned gap;
      list = 2 * outstanding[index].port + (outstanding[index].read_tag ? DirRead : DirWrite);
      gap = port_gap[outstanding[index].port];
      if (outstanding[index].release_cycle <= cycle && !port_stalled[outstanding[index].port] &&
          (gap == 0 || (!take_now[list] && cycle >= last_take[list] + gap))) begin
        take_now[list] = 1;
        last_take[list] = cycle;
        if (outstanding[index].read_tag) begin
          free_read_tags++;
          free_lines += outstanding[index].lines;
          port_lines[outstanding[index].port] -= outstanding[index].lines;
        end else begin
          free_write_tags++;
          port_writes[outstanding[index].port]--;
          if (outstanding[index].atomic) free_stream[outstanding[index].port]++;
        end
        outstanding.delete(index);
      end
    end

    // Room past the limit, counting the lines in use, is withheld until the limit rises
    begin
      int unsigned room;
      int unsigned in_use;
      room = free_lines + room_withheld;
      in_use = room_lines_total - room;
      free_lines = in_use >= room_limit ? 0 : room_limit - in_use;
      if (free_lines > room) free_lines = room;
      room_withheld = room - free_lines;
    end
    move_peer_fronts();
    if (ret_was_empty) load_returned();
  endtask

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------

  bit running;

  initial begin
    running = 0;
    cycle   = 0;
    taken_valid = 0;
    forever begin
      @(negedge clk);
      if (running) model_cycle();
      @(posedge clk);
      #1;
      cycle++;
      if (running) begin
        apply_grant();
        refill();
        drive_inputs();
      end
    end
  end

  // Register writes land in the shadow copy; update stays up until the pulse
  task automatic program_cfg(cfg_sched_t next);
    next.update = 1'b1;
    cfg <= next;
    do @(negedge clk); while (cfg_applied !== 1'b1);
    @(posedge clk);
    #1;
    cfg.update <= 1'b0;
  endtask

  // Test steps change inputs just after an edge, like the cycle loop
  task automatic run_cycles(longint unsigned count);
    repeat (count) @(posedge clk);
    #2;
  endtask

  task automatic clear_counts();
    for (int cls = 0; cls < NumClasses; cls++) begin
      class_bytes[cls]  = 0;
      class_grants[cls] = 0;
      empty_cycles[cls] = 0;
    end
    round_ends = 0;
    measured_cycles = 0;
    watchdog_grants = 0;
    min_rate_grants = 0;
    return_grants = 0;
    return_floor_grants = 0;
    room_wait_writes = 0;
    busy_deferrals = 0;
    pass_grants = 0;
    free_busy_deferrals = 0;
    id_deferrals = 0;
    peer_deferrals = 0;
    expired_id_deferrals = 0;
    limited_watchdog_grants = 0;
    id_wait_cycles = 0;
    limited_wait_max = 0;
    expired_id_cycles = 0;
    port0_peer_deferrals = 0;
    port0_port_deferrals = 0;
    port0_first_kind = GrantHead;
    wait_deferrals = 0;
    exact_wait_deferrals = 0;
    hold_cycles = 0;
    hold_other_grants = 0;
    age_rises = 0;
    age_falls = 0;
    age_both = 0;
    age_floors = 0;
    age_restarts = 0;
    port0_stalled_cycles = 0;
    port0_age_max = 0;
    draining_kept = 0;
    stalling_ended = 0;
    for (int cls = 0; cls < NumClasses; cls++) class_deferrals[cls] = 0;
    for (int list = 0; list < NumPortLists; list++) list_wait_deferrals[list] = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Result checks
  // ---------------------------------------------------------------------------

  // Byte shares of the classes in the mask against their weights
  task automatic check_shares(int unsigned weight[NumClasses], bit mask[NumClasses]);
    longint unsigned total_bytes = 0;
    longint unsigned total_weight = 0;
    for (int cls = 0; cls < NumClasses; cls++) begin
      if (mask[cls]) begin
        total_bytes += class_bytes[cls];
        total_weight += weight[cls];
      end
    end
    if (total_bytes == 0) begin
      fail("no bytes granted to the classes whose shares are checked");
      return;
    end
    for (int cls = 0; cls < NumClasses; cls++) begin
      if (mask[cls]) begin
        real expected, seen, deviation;
        expected = real'(weight[cls]) / real'(total_weight);
        seen = real'(class_bytes[cls]) / real'(total_bytes);
        deviation = (seen - expected) / expected;
        $display("SHARE class %0d weight %0d bytes %0d share %.4f expected %.4f deviation %.2f%%",
                 cls, weight[cls], class_bytes[cls], seen, expected, 100.0 * deviation);
        if (empty_cycles[cls] != 0) begin
          fail($sformatf("class %0d ran empty for %0d cycles", cls, empty_cycles[cls]));
        end
        if (deviation > ShareTolerance || deviation < -ShareTolerance) begin
          fail($sformatf("class %0d share off by %.2f%%", cls, 100.0 * deviation));
        end
      end
    end
  endtask

  task automatic report_waits();
    for (int cls = 0; cls < NumClasses; cls++) begin
      $display("WAIT class %0d max %0d cycles (threshold %0d)", cls, max_wait[cls],
               wd_cfg.threshold);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  function automatic cfg_sched_t weights_cfg(int unsigned weight[NumClasses],
                                             int unsigned quantum_scale);
    cfg_sched_t next;
    next = '0;
    next.mode = SchedDrr;
    for (int cls = 0; cls < NumClasses; cls++) begin
      next.quantum[cls]  = QuantumWidth'(weight[cls] * quantum_scale);
      next.max_rate[cls] = rate_t'(RateOne);
    end
    return next;
  endfunction

  int unsigned weights_8421[NumClasses] = '{8, 4, 2, 1, 1, 1, 1, 1};
  bit all_classes[NumClasses] = '{default: 1};

  task automatic test_drr_share();
    program_cfg(weights_cfg(weights_8421, 4));
    run_cycles(2000);
    clear_counts();
    measuring = 1;
    run_cycles(100000);
    measuring = 0;
    check_shares(weights_8421, all_classes);
    $display("ROUNDS %0d round ends", round_ends);
  endtask

  // Reads only, throttled by tags or by response buffer room
  task automatic run_reads(int unsigned tags, int unsigned lines, int unsigned smallest, bit check);
    // One entry per class keeps the live sequence numbers within half their range
    for (int cls = 0; cls < NumClasses; cls++) begin
      read_percent[cls] = 100;
      min_bytes[cls] = smallest;
      list_depth[cls] = 1;
    end
    free_read_tags = tags;
    free_lines = lines;
    latency_min = 60;
    latency_max = 240;
    ready_percent = 90;
    program_cfg(weights_cfg(weights_8421, 4));
    run_cycles(2000);
    clear_counts();
    measuring = 1;
    run_cycles(100000);
    measuring = 0;
    if (check) begin
      check_shares(weights_8421, all_classes);
    end else begin
      // Shares are only reported here, every grant is still checked against the rules
      for (int cls = 0; cls < NumClasses; cls++) begin
        $display("SHARE class %0d bytes %0d share %.4f (weight share %.4f, not checked)", cls,
                 class_bytes[cls], real'(class_bytes[cls]) / real'(total_bytes()),
                 real'(weights_8421[cls]) / 19.0);
      end
    end
    $display("ROUNDS %0d round ends, %0d grants in %0d cycles", round_ends, total_grants(),
             measured_cycles);
  endtask

  function automatic longint unsigned total_bytes();
    longint unsigned total = 0;
    for (int cls = 0; cls < NumClasses; cls++) total += class_bytes[cls];
    return total;
  endfunction

  function automatic longint unsigned total_grants();
    longint unsigned total = 0;
    for (int cls = 0; cls < NumClasses; cls++) total += class_grants[cls];
    return total;
  endfunction

  // Bytes per cycle of one class against a fraction of the link
  task automatic check_rate(int cls, real fraction, real link_bytes);
    real expected, seen;
    expected = fraction * link_bytes;
    seen = real'(class_bytes[cls]) / real'(measured_cycles);
    $display("RATE class %0d %.3f bytes per cycle, limit %.3f", cls, seen, expected);
    if (seen > expected * (1.0 + ShareTolerance) || seen < expected * (1.0 - ShareTolerance)) begin
      fail($sformatf("class %0d runs at %.3f bytes per cycle, expected %.3f", cls, seen, expected));
    end
  endtask

  // Class 0 under its max-rate cap and class 2 under a congestion limit, at x4 and x2
  task automatic test_drr_cap();
    cfg_sched_t next;
    int unsigned others[NumClasses] = '{0, 4, 0, 1, 1, 1, 1, 1};
    bit mask[NumClasses] = '{0, 1, 0, 1, 1, 1, 1, 1};
    next = weights_cfg(weights_8421, 4);
    next.max_rate[0] = rate_t'(RateOne / 4);
    cc_rate[2] = rate_t'(RateOne / 8);
    program_cfg(next);
    for (int width = 0; width < 2; width++) begin
      real link_bytes;
      link_width = (width == 0) ? WidthX4 : WidthX2;
      link_bytes = (width == 0) ? LinkBytesX4 : LinkBytesX4 / 2.0;
      run_cycles(2000);
      clear_counts();
      measuring = 1;
      run_cycles(50000);
      measuring = 0;
      check_rate(0, 1.0 / 4.0, link_bytes);
      check_rate(2, 1.0 / 8.0, link_bytes);
      check_shares(others, mask);
    end
  endtask

  // New quanta while backlogged, a large deficit clamped, and an apply while the link is down
  task automatic test_quantum_change();
    cfg_sched_t next;
    int unsigned reversed[NumClasses] = '{1, 1, 1, 1, 1, 1, 4, 8};
    int unsigned equal[NumClasses] = '{1, 1, 1, 1, 1, 1, 1, 1};
    longint unsigned applied_before;

    // Class 0 holds a large deficit because its cap keeps it out of the rounds
    next = weights_cfg(weights_8421, 4);
    next.quantum[0] = '1;
    next.max_rate[0] = rate_t'(RateOne / 64);
    program_cfg(next);
    run_cycles(5000);
    $display("class 0 deficit %0d before the change", u_sched.u_drr.deficit_q[0]);
    if (u_sched.u_drr.deficit_q[0] <= 4 * QuantumUnitBytes + DeficitSlackBytes) begin
      fail("class 0 never built up a large deficit");
    end

    applied_before = applies;
    program_cfg(weights_cfg(reversed, 4));
    run_cycles(2000);
    clear_counts();
    measuring = 1;
    run_cycles(50000);
    measuring = 0;
    check_shares(reversed, all_classes);

    // With the link down every cycle is a boundary
    link_active = 1'b0;
    run_cycles(10);
    program_cfg(weights_cfg(equal, 2));
    run_cycles(10);
    link_active = 1'b1;
    run_cycles(2000);
    clear_counts();
    measuring = 1;
    run_cycles(30000);
    measuring = 0;
    check_shares(equal, all_classes);
    if (applies != applied_before + 2) fail($sformatf("%0d shadow applies", applies));
  endtask

  // Strict priority: group 0 always busy, two starved classes expire together
  task automatic test_strict_watchdog();
    cfg_sched_t next;
    wd_cfg.threshold = cycles_t'(300);
    for (int cls = 2; cls < NumClasses; cls++) begin
      traffic_on[cls] = 0;
      list_depth[cls] = 1;
    end
    next = weights_cfg(weights_8421, 4);
    next.mode = SchedStrict;
    for (int cls = 0; cls < NumClasses; cls++) next.group[cls] = group_t'(cls < 2 ? 0 : cls - 1);
    program_cfg(next);
    run_cycles(500);
    traffic_on[6] = 1;
    traffic_on[5] = 1;
    run_cycles(5000);
    traffic_on[3] = 1;
    run_cycles(20000);
    $display("EXPIRY %0d cycles with two or more expiries, %0d watchdog grants",
             simultaneous_expiries, watchdog_grants);
    if (simultaneous_expiries == 0) fail("no two watchdogs expired in the same cycle");
    if (class_grants_total(5) == 0 || class_grants_total(6) == 0) fail("starved classes never ran");
  endtask

  longint unsigned grants_seen[NumClasses];

  function automatic longint unsigned class_grants_total(int cls);
    return grants_seen[cls];
  endfunction

  always @(negedge clk) begin
    if (running && grant.valid === 1'b1 && !grant_defers(grant) && link_active && trk_ready) begin
      grants_seen[grant.cls]++;
    end
  end

  // One class needs four response buffer lines while the others take single lines
  task automatic test_watchdog_room();
    cfg_sched_t  next;
    int unsigned weight[NumClasses] = '{8, 8, 8, 8, 8, 8, 8, 1};
    wd_cfg.threshold = cycles_t'(400);
    for (int cls = 0; cls < NumClasses; cls++) begin
      read_percent[cls] = 100;
      min_bytes[cls] = (cls == 7) ? BlockBytes : 1;
      list_depth[cls] = (cls == 7) ? 1 : ListDepth;
      max_bytes[cls] = (cls == 7) ? BlockBytes : LineBytes / 2;
    end
    free_lines  = 8;
    latency_min = 10;
    latency_max = 40;
    program_cfg(weights_cfg(weight, 1));
    run_cycles(40000);
    $display("EXPIRY %0d watchdog grants, class 7 %0d grants", watchdog_grants, grants_seen[7]);
    if (grants_seen[7] < 40000 / (400 + WaitMargin)) fail("class 7 starved");
  endtask

  // Class 0 sends reads that never fit the room there is. It takes the DRR turn and holds the
  // freed room, but only for the scheduler's turn wait and only once before its next grant, so
  // the other classes keep being served. The watchdog is set out of reach, because an expired
  // class that can never fit holds the room for good.
  task automatic test_turn_unfit();
    longint unsigned turn_cycles;
    longint unsigned longest;
    wd_cfg.threshold = '1;
    for (int cls = 0; cls < NumClasses; cls++) begin
      read_percent[cls] = 100;
      min_bytes[cls] = (cls == 0) ? BlockBytes : 1;
      max_bytes[cls] = (cls == 0) ? BlockBytes : LineBytes / 2;
      list_depth[cls] = 1;
    end
    free_lines  = 3;
    latency_min = 10;
    latency_max = 40;
    program_cfg(weights_cfg(weights_8421, 4));
    clear_counts();
    measuring = 1;
    turn_cycles = 0;
    repeat (30000) begin
      run_cycles(1);
      turn_cycles += u_sched.u_drr.turn_valid_q && u_sched.u_drr.turn_cls_q == 0;
    end
    measuring = 0;
    longest = 0;
    for (int cls = 1; cls < NumClasses; cls++) begin
      if (max_wait[cls] > longest) longest = max_wait[cls];
      if (class_grants[cls] == 0) fail($sformatf("class %0d never granted", cls));
    end
    $display("TURN class 0 held the turn %0d cycles, longest wait of the others %0d", turn_cycles,
             longest);
    if (class_grants[0] != 0) fail("class 0 was granted a read that cannot fit");
    if (turn_cycles < TurnWaitCycles) fail("class 0 never held the turn");
    if (turn_cycles > TurnWaitCycles + 1) fail("class 0 took the turn again without a grant");
  endtask

  // Oldest head first, with tags, room and tracker stalls in the way
  task automatic test_fifo();
    cfg_sched_t next;
    next = weights_cfg(weights_8421, 4);
    next.mode = SchedFifo;
    free_read_tags = 16;
    free_write_tags = 8;
    free_lines = 24;
    latency_min = 10;
    latency_max = 80;
    ready_percent = 80;
    program_cfg(next);
    run_cycles(30000);
    next.mode = SchedDrr;
    program_cfg(next);
    run_cycles(5000);
  endtask

  // A min rate above the weight share of class 7
  task automatic test_min_rate();
    cfg_sched_t next;
    next = weights_cfg(weights_8421, 4);
    next.min_rate[7] = rate_t'(RateOne / 4);
    next.min_rate[3] = rate_t'(RateOne / 64);
    program_cfg(next);
    run_cycles(2000);
    clear_counts();
    measuring = 1;
    run_cycles(50000);
    measuring = 0;
    if (real'(class_bytes[7]) / real'(measured_cycles) < 0.97 * LinkBytesX4 / 4.0) begin
      fail("class 7 runs below its min rate");
    end
    $display("RATE class 7 %.3f bytes per cycle with min rate %.3f, %0d min-rate grants",
             real'(class_bytes[7]) / real'(measured_cycles), LinkBytesX4 / 4.0, min_rate_grants);
    if (min_rate_grants == 0) fail("no min-rate grant");
  endtask

  // Requests of port 0 hit its caps while the port is stalled. Its first held head is deferred
  // exactly at PORT_WAIT and the heads behind it follow onto the port list at once, in DRR,
  // strict-priority and FIFO mode. The port runs again between the modes, so its lists drain.
  task automatic report_deferrals(string label);
    $display("DEFER %s: %0d at PORT_WAIT (%0d exactly), %0d behind a busy list, %0d behind their ID, %0d returned, %0d grants in %0d cycles",
             label, wait_deferrals, exact_wait_deferrals, busy_deferrals, id_deferrals,
             return_grants, total_grants(), measured_cycles);
  endtask

  task automatic check_port_deferrals(string label);
    report_deferrals(label);
    if (exact_wait_deferrals == 0) fail($sformatf("%s: no head deferred at PORT_WAIT", label));
    if (busy_deferrals == 0) fail($sformatf("%s: no head deferred behind a busy list", label));
    if (total_grants() < measured_cycles / 2) fail($sformatf("%s: the other ports stalled", label));
  endtask

  // Once its port runs again and its master stops issuing, every port list drains. At full
  // rate a port whose own returned reads keep it at its cap goes on deferring behind its list.
  task automatic wait_lists_empty();
    int unsigned waited = 0;
    bit busy = 1;
    bit saved[NumClasses];
    for (int cls = 0; cls < NumClasses; cls++) begin
      saved[cls] = class_ports[cls][0];
      class_ports[cls][0] = 0;
    end
    while (busy && waited < 20000) begin
      busy = ret_valid || append_valid[0] || append_valid[1];
      for (int list = 0; list < NumPortLists; list++) busy |= port_lists[list].size() != 0;
      for (int peer = 0; peer < NumPeers; peer++) busy |= peer_lists[peer].size() != 0;
      run_cycles(1);
      waited++;
    end
    $display("DRAIN port lists empty after %0d cycles", waited);
    if (busy) fail("the port lists did not drain");
    for (int cls = 0; cls < NumClasses; cls++) class_ports[cls][0] = saved[cls];
  endtask

  task automatic test_port_wait();
    cfg_sched_t next;
    check_wait_bound = 0;
    wd_cfg.threshold = '1;
    defer_cfg.port_wait = cycles_t'(300);
    port_cap_lines[0] = 8;
    port_write_cap[0] = 4;
    port_requests_max = 24;
    latency_min = 20;
    latency_max = 60;
    next = weights_cfg(weights_8421, 4);
    for (int cls = 0; cls < NumClasses; cls++) next.group[cls] = group_t'(cls / 2);
    for (int mode = 0; mode < 3; mode++) begin
      next.mode = (mode == 0) ? SchedDrr : (mode == 1) ? SchedStrict : SchedFifo;
      program_cfg(next);
      port_stalled[0] = 1;
      clear_counts();
      measuring = 1;
      run_cycles(12000);
      measuring = 0;
      check_port_deferrals(next.mode.name());
      port_stalled[0] = 0;
      wait_lists_empty();
    end

    // Port 0 sits at its caps but takes a response per direction in every six cycles, so its
    // ages stay far below PORT_WAIT and nothing is deferred
    next.mode = SchedDrr;
    program_cfg(next);
    port_gap[0] = 6;
    latency_min = 4;
    latency_max = 12;
    clear_counts();
    measuring = 1;
    run_cycles(12000);
    measuring = 0;
    report_deferrals("slow port");
    $display("AGE port 0 held while due in %0d list cycles of %0d, largest age %0d",
             port0_stalled_cycles, measured_cycles, port0_age_max);
    if (wait_deferrals + busy_deferrals != 0) fail("a port that takes responses was deferred");
    if (port0_stalled_cycles < measured_cycles / 4) fail("port 0 was seldom held at its caps");
    if (port0_age_max >= defer_cfg.port_wait / 4) fail("port 0 aged while taking responses");
    port_gap[0] = 0;
    latency_min = 20;
    latency_max = 60;

    // Strict priority with class 6 alone on port 0 in group 3. Port 0 ages while class 6 is the
    // lowest group that could go, and stops for good once class 0 of group 0 has work on the
    // other ports. Every list drains first, so that no held head of a lower group keeps class 6
    // out of scope.
    next.mode = SchedStrict;
    program_cfg(next);
    defer_cfg.port_wait = '1;
    for (int cls = 0; cls < NumClasses; cls++) begin
      traffic_on[cls] = cls == 7;
      for (int port = 0; port < NumPorts; port++) class_ports[cls][port] = (cls == 6) == (port == 0);
    end
    read_percent[6] = 100;
    run_cycles(2000);
    port_stalled[0] = 1;
    traffic_on[6] = 1;
    run_cycles(3000);
    begin
      cycles_t counted;
      counted = u_sched.u_defer.age_q[DirRead];
      $display("WAIT port 0 aged to %0d while class 6 was due", counted);
      if (counted == 0) fail("port 0 never aged while class 6 was due");
      traffic_on[0] = 1;
      run_cycles(3000);
      if (u_sched.u_defer.age_q[DirRead] > counted + 2) begin
        fail($sformatf("port 0 aged on to %0d while class 0 was in scope",
                       u_sched.u_defer.age_q[DirRead]));
      end
      if (grants_seen[0] == 0) fail("class 0 never granted");
    end
  endtask

  // Port 0 stalls, drains slowly once its list was deferred to, stalls for a short while and
  // then takes a response in every six cycles. Its ages rise, fall, do both in one cycle, stop at
  // zero and restart as the lists empty, and the model checks every step.
  task automatic test_port_age();
    check_wait_bound = 0;
    wd_cfg.threshold = '1;
    defer_cfg.port_wait = cycles_t'(200);
    port_cap_lines[0] = 8;
    port_write_cap[0] = 4;
    port_requests_max = 24;
    latency_min = 4;
    latency_max = 30;
    program_cfg(weights_cfg(weights_8421, 4));
    clear_counts();
    measuring = 1;
    repeat (4) begin
      port_stalled[0] = 1;
      run_cycles(1000);
      port_stalled[0] = 0;
      port_gap[0] = 3;
      wait_lists_empty();
      run_cycles(1000);
      port_stalled[0] = 1;
      run_cycles(100);
      port_stalled[0] = 0;
      port_gap[0] = 6;
      run_cycles(1000);
      port_gap[0] = 0;
    end
    measuring = 0;
    report_deferrals("age");
    $display("AGE %0d rises, %0d falls, %0d of both, %0d falls stopped at zero, %0d restarts",
             age_rises, age_falls, age_both, age_floors, age_restarts);
    if (age_rises == 0 || age_falls == 0 || age_both == 0 || age_floors == 0) begin
      fail("an age step was never taken");
    end
    if (age_restarts == 0) fail("no age restarted as its list emptied");
    if (exact_wait_deferrals == 0) fail("no head deferred at PORT_WAIT");
  endtask

  // Port 0 sits at its caps. While it takes a response per direction in every six cycles, a
  // class it holds with deficit left keeps the DRR round open. Once it stalls and its age
  // reaches a quarter of PORT_WAIT, such a class no longer does, and rounds end around it. The
  // model checks every round end against the rule, and the counts show that both cases ran.
  task automatic test_port_round();
    check_wait_bound = 0;
    wd_cfg.threshold = '1;
    defer_cfg.port_wait = cycles_t'(400);
    port_cap_lines[0] = 8;
    port_write_cap[0] = 4;
    port_requests_max = 24;
    latency_min = 4;
    latency_max = 12;
    port_gap[0] = 6;
    program_cfg(weights_cfg(weights_8421, 4));
    run_cycles(2000);
    clear_counts();
    measuring = 1;
    run_cycles(12000);
    measuring = 0;
    $display("ROUND draining port: kept open %0d cycles by held classes, %0d ends past a held class, largest age %0d",
             draining_kept, stalling_ended, port0_age_max);
    if (draining_kept == 0) fail("no held class of the draining port kept the round open");
    if (port0_age_max >= defer_cfg.port_wait / 4) fail("the draining port reached a quarter of PORT_WAIT");
    if (stalling_ended != 0) fail("a round ended past a class held by the draining port");

    port_gap[0] = 0;
    port_stalled[0] = 1;
    latency_min = 20;
    latency_max = 60;
    clear_counts();
    measuring = 1;
    run_cycles(12000);
    measuring = 0;
    $display("ROUND stalling port: %0d ends past a held class, kept open %0d cycles by held classes, %0d grants in %0d cycles",
             stalling_ended, draining_kept, total_grants(), measured_cycles);
    if (stalling_ended == 0) fail("no round ended past a class held by the stalling port");
    if (total_grants() < measured_cycles / 2) fail("the other ports stalled");
    port_stalled[0] = 0;
    wait_lists_empty();
  endtask

  // Class 7 sends 256-byte reads to port 0 only, which is slow and whose cap is eight lines.
  // Class 6 sends small reads to every port and the other classes small reads to ports 1 to 3.
  // Once class 7 expires, its held head keeps port 0's freed lines from class 6, and the reads
  // of ports 1 to 3 go on. PORT_WAIT is long enough that class 7 mostly collects its lines.
  task automatic test_port_hold();
    check_wait_bound = 0;
    wd_cfg.threshold = cycles_t'(300);
    defer_cfg.port_wait = cycles_t'(2000);
    port_cap_lines[0] = 8;
    port_slow[0] = 1;
    slow_latency_min = 400;
    slow_latency_max = 800;
    latency_min = 20;
    latency_max = 60;
    hold_class = 7;
    for (int cls = 0; cls < NumClasses; cls++) begin
      read_percent[cls] = 100;
      min_bytes[cls] = (cls == 7) ? BlockBytes : 1;
      max_bytes[cls] = (cls == 7) ? BlockBytes : LineBytes;
      list_depth[cls] = (cls == 7) ? 1 : ListDepth;
      for (int port = 0; port < NumPorts; port++) begin
        class_ports[cls][port] = (cls == 7) ? port == 0 : cls == 6 || port != 0;
      end
    end
    program_cfg(weights_cfg(weights_8421, 4));
    run_cycles(2000);
    clear_counts();
    measuring = 1;
    run_cycles(40000);
    measuring = 0;
    $display("HOLD class 7 held by port 0 and expired for %0d cycles, %0d reads of other ports granted meanwhile, class 7 granted %0d times",
             hold_cycles, hold_other_grants, class_grants[7]);
    if (hold_cycles == 0) fail("class 7 was never expired and held by its port");
    if (hold_other_grants * 2 < hold_cycles) fail("other ports lost their service to the hold");
    if (class_grants[7] < 10) fail("class 7 never collected its port's lines");
  endtask

  // Two ports stall together
  // Class 7 first fills the read caps of ports 0 and 1 and empties its list. Classes 0 to 6
  // then send 256-byte reads, classes 0 to 3 to port 0 and classes 4 to 6 to port 1, so every
  // head is held with a deficit of zero and no class can start a round. The ports must still
  // age and defer at PORT_WAIT. The twin keeps class 7 granting small reads on port 2
  // meanwhile, and there the short held heads must not age their ports.
  // Port 0 stalls until its heads go to its port lists, then runs again while its master keeps
  // issuing and its own requests keep it at its caps. Its age falls below PORT_WAIT as it takes
  // responses, so its heads must wait for the lists instead of joining them, and the lists must
  // empty. The model checks that no head of a busy list is deferred below PORT_WAIT.
  localparam int unsigned BusyWaitLimit = 5000;

  function automatic bit port0_lists_busy();
    bit busy;
    busy = port_lists[0].size() != 0 || port_lists[1].size() != 0 ||
        (ret_valid && ret_entry.entry.head.port == 0);
    for (int stage = 0; stage < 2; stage++) begin
      busy |= append_valid[stage] && append_entry[stage].entry.head.port == 0;
    end
    return busy;
  endfunction

  task automatic test_busy_wait();
    int unsigned waited;
    check_wait_bound = 0;
    wd_cfg.threshold = '1;
    defer_cfg.port_wait = cycles_t'(200);
    port_cap_lines[0] = 8;
    port_write_cap[0] = 4;
    port_requests_max = 24;
    latency_min = 4;
    latency_max = 30;
    program_cfg(weights_cfg(weights_8421, 4));
    for (int round = 0; round < 4; round++) begin
      port_stalled[0] = 1;
      run_cycles(1500);
      if (!port0_lists_busy()) fail("port 0 stalled without filling its port lists");
      port_stalled[0] = 0;
      clear_counts();
      measuring = 1;
      waited = 0;
      while (port0_lists_busy() && waited < BusyWaitLimit) begin
        run_cycles(1);
        waited++;
      end
      measuring = 0;
      $display("BUSY round %0d: port 0 lists empty after %0d cycles with its master issuing, %0d deferrals behind a busy list, %0d at PORT_WAIT, %0d head cycles waiting",
               round, waited, busy_deferrals, wait_deferrals, id_wait_cycles);
      if (port0_lists_busy()) fail($sformatf("port 0 lists still busy %0d cycles after it ran again",
                                             BusyWaitLimit));
      run_cycles(500);
    end
  endtask

  // Deferred fronts held by a limit. Once class 2 has had a held front for the threshold, it is
  // due until a front of it is taken past its limit, which restarts the count, and a class whose
  // fronts are no longer held starts afresh. Every rise of the due flag counts as an expiry.
  localparam int unsigned FrontThreshold = 100;

  bit front_counting;
  int unsigned front_events;

  always @(posedge clk) begin
    if (front_counting) front_events += wd_status.front_evt[2];
  end

  task automatic front_wait_due(int cls, bit due, int unsigned limit, output int unsigned waited);
    waited = 0;
    while (front_due[cls] !== due && waited < limit) begin
      run_cycles(1);
      waited++;
    end
  endtask

  task automatic test_front_watchdog();
    int unsigned waited;
    wd_cfg.threshold = cycles_t'(FrontThreshold);
    for (int cls = 0; cls < NumClasses; cls++) traffic_on[cls] = 0;
    run_cycles(20);
    front_events = 0;
    front_counting = 1;

    // Held: due one threshold later, and for good until a front is taken
    front_held[2] = 1'b1;
    front_wait_due(2, 1'b1, 2 * FrontThreshold, waited);
    $display("FRONT class 2 due %0d cycles after its front was held", waited);
    if (waited < FrontThreshold || waited > FrontThreshold + 3) begin
      fail($sformatf("class 2 due %0d cycles after its front was held, threshold %0d", waited,
                     FrontThreshold));
    end
    if (front_due != 8'b0000_0100) fail($sformatf("front due flags %b", front_due));
    run_cycles(3 * FrontThreshold);
    if (!front_due[2]) fail("class 2 no longer due with its front still held");

    // A front taken past its limit restarts the count
    front_taken[2] = 1'b1;
    run_cycles(1);
    front_taken[2] = 1'b0;
    run_cycles(1);
    if (front_due[2]) fail("class 2 still due after a front was taken");
    front_wait_due(2, 1'b1, 2 * FrontThreshold, waited);
    if (waited + 2 < FrontThreshold || waited > FrontThreshold + 3) begin
      fail($sformatf("class 2 due again %0d cycles after the take, threshold %0d", waited,
                     FrontThreshold));
    end

    // No front held for a cycle: the count starts afresh
    front_held[2] = 1'b0;
    run_cycles(1);
    front_held[2] = 1'b1;
    run_cycles(2);
    if (front_due[2]) fail("class 2 still due after its fronts were free");
    front_wait_due(2, 1'b1, 2 * FrontThreshold, waited);
    if (waited + 2 < FrontThreshold || waited > FrontThreshold + 3) begin
      fail($sformatf("class 2 due %0d cycles after its front was held again", waited));
    end
    front_held[2] = 1'b0;
    run_cycles(2);
    front_counting = 0;
    $display("FRONT %0d expiry events of class 2", front_events);
    if (front_events != 3) fail($sformatf("%0d expiry events of class 2, expected 3", front_events));
    if (front_due != '0) fail("a class is due with no front held");
  endtask

  // Heads of an expired class behind a busy port list. Class 7 fills port 0's line cap, and its
  // third read goes to port 0's read list at a short PORT_WAIT. PORT_WAIT is then raised out of
  // reach, so the list stays busy, does not drain and defers nothing for its age. Class 2 then
  // queues several reads of port 0 ahead of two of port 1. Once class 2 expires, its port 0
  // heads are deferred one per cycle and the class stays expired, so its first port 1 read is
  // granted within the threshold plus ExpiredDeferMargin, with one expiry event per round.
  localparam int unsigned ExpiredThreshold = 200;
  localparam int unsigned ExpiredRounds = 3;

  bit expiry_counting;
  int unsigned expiry_events;

  always @(posedge clk) begin
    if (expiry_counting) expiry_events += wd_status.expire_evt[2];
  end

  task automatic test_expired_defer();
    int unsigned waited;
    int unsigned margin;
    check_wait_bound = 0;
    wd_cfg.threshold = '1;
    defer_cfg.port_wait = cycles_t'(100);
    latency_min = 4;
    latency_max = 12;
    for (int cls = 0; cls < NumClasses; cls++) traffic_on[cls] = 0;
    port_cap_lines[0] = 2 * BlockBytes / LineBytes;
    port_stalled[0] = 1;
    program_cfg(weights_cfg(weights_8421, 4));

    // Port 0's read list busy for good
    for (int index = 0; index < 3; index++) push_read(7, 0, BlockBytes, index);
    waited = 0;
    while ((lists[7][DirRead].size() != 0 || port_lists[DirRead].size() == 0) && waited < 1000) begin
      run_cycles(1);
      waited++;
    end
    defer_cfg.port_wait = '1;
    run_cycles(10);
    if (port_lists[DirRead].size() != 1 || port_lines[0] != port_cap_lines[0]) begin
      fail("port 0 did not reach its cap with one read on its port list");
    end

    wd_cfg.threshold = cycles_t'(ExpiredThreshold);
    for (int round = 0; round < ExpiredRounds; round++) begin
      int unsigned held;
      held = 2 + round;
      // One cycle per deferral, and four for the registered expiry, the pop a cycle late and
      // the grant
      margin = held + 4;
      clear_counts();
      measuring = 1;
      expiry_events = 0;
      expiry_counting = 1;
      // Queued at the edge, so that the heads are driven in the cycle the model first sees them
      @(posedge clk);
      for (int index = 0; index < held; index++) push_read(2, 0, LineBytes, 8 + index);
      for (int index = 0; index < 2; index++) push_read(2, 1, LineBytes, 16 + index);
      waited = 0;
      while (class_grants[2] == 0 && waited < (held + 1) * ExpiredThreshold + 100) begin
        run_cycles(1);
        waited++;
      end
      run_cycles(20);
      expiry_counting = 0;
      measuring = 0;
      $display("EXPIRED round %0d: %0d port 0 heads deferred, port 1 granted after %0d cycles (threshold %0d, margin %0d), %0d expiry events",
               round, class_deferrals[2], waited, ExpiredThreshold, margin, expiry_events);
      if (class_grants[2] != 2) fail($sformatf("class 2 granted %0d port 1 reads, expected 2",
                                               class_grants[2]));
      if (class_deferrals[2] != held) begin
        fail($sformatf("%0d port 0 heads of class 2 deferred, expected %0d", class_deferrals[2],
                       held));
      end
      if (waited > ExpiredThreshold + margin) begin
        fail($sformatf("port 1 read of class 2 granted %0d cycles after it was queued", waited));
      end
      if (expiry_events != 1) fail($sformatf("%0d expiry events of class 2, expected 1", expiry_events));
      run_cycles(20);
    end
  endtask

  task automatic push_read(int cls, int port, int unsigned bytes, int unsigned id);
    entry_t entry;
    entry.head = '0;
    entry.head.valid = 1'b1;
    entry.head.port = port_t'(port);
    entry.head.id = axi_id_t'(id);
    entry.head.lines_m1 = line_index_t'(lines_of(0, bytes) - 1);
    entry.head.cost = cost_t'(bytes);
    entry.seq = next_seq;
    entry.head.seq = enq_seq_t'(next_seq);
    next_seq++;
    lists[cls][DirRead].push_back(entry);
  endtask

  task automatic fill_two_ports();
    int unsigned waited = 0;
    int unsigned weights[NumClasses] = '{default: 1};
    cfg_sched_t next;
    check_wait_bound = 0;
    wd_cfg.threshold = '1;
    defer_cfg.port_wait = cycles_t'(300);
    latency_min = 4;
    latency_max = 12;
    for (int cls = 0; cls < NumClasses; cls++) begin
      traffic_on[cls] = 0;
      read_percent[cls] = 100;
      min_bytes[cls] = (cls == 7) ? 1 : BlockBytes;
      max_bytes[cls] = (cls == 7) ? 1 : BlockBytes;
      for (int port = 0; port < NumPorts; port++) begin
        class_ports[cls][port] = (cls == 7) ? port == 2 : port == cls / 4;
      end
    end
    for (int port = 0; port < 2; port++) begin
      port_cap_lines[port] = 2 * BlockBytes / LineBytes;
      port_stalled[port] = 1;
    end
    next = weights_cfg(weights, 1);
    next.quantum[7] = '1;
    program_cfg(next);

    for (int index = 0; index < 4; index++) push_read(7, index % 2, BlockBytes, index);
    while ((lists[7][DirRead].size() != 0 || port_lines[0] != port_cap_lines[0] ||
            port_lines[1] != port_cap_lines[1]) && waited < 1000) begin
      run_cycles(1);
      waited++;
    end
    run_cycles(10);
    $display("FILL ports 0 and 1 at %0d and %0d lines after %0d cycles", port_lines[0],
             port_lines[1], waited);
    if (port_lines[0] != port_cap_lines[0] || port_lines[1] != port_cap_lines[1]) begin
      fail("class 7 did not fill the caps of ports 0 and 1");
    end
  endtask

  task automatic test_two_stalled_short();
    int unsigned age_max[2];
    fill_two_ports();
    for (int cls = 0; cls < 7; cls++) traffic_on[cls] = 1;
    clear_counts();
    measuring = 1;
    run_read_ages(defer_cfg.port_wait + 100, age_max);
    measuring = 0;
    report_deferrals("two stalled, short");
    $display("AGE ports 0 and 1 reached %0d and %0d, %0d and %0d deferred at PORT_WAIT, %0d round ends",
             age_max[0], age_max[1], list_wait_deferrals[0], list_wait_deferrals[2], round_ends);
    if (total_grants() != 0) fail("a class was granted past the full caps");
    for (int port = 0; port < 2; port++) begin
      if (age_max[port] < defer_cfg.port_wait) begin
        fail($sformatf("port %0d aged only to %0d while every class waited", port, age_max[port]));
      end
      if (list_wait_deferrals[2*port+DirRead] == 0) begin
        fail($sformatf("port %0d had no head deferred at PORT_WAIT", port));
      end
    end
  endtask

  // Highest read stall age of ports 0 and 1 over the given cycles
  task automatic run_read_ages(longint unsigned count, output int unsigned age_max[2]);
    age_max = '{0, 0};
    repeat (count) begin
      run_cycles(1);
      for (int port = 0; port < 2; port++) begin
        if (u_sched.u_defer.age_q[2*port+DirRead] > age_max[port]) begin
          age_max[port] = u_sched.u_defer.age_q[2*port+DirRead];
        end
      end
    end
  endtask

  task automatic test_two_stalled_contender();
    int unsigned age_max[2];
    fill_two_ports();
    for (int cls = 0; cls < NumClasses; cls++) traffic_on[cls] = 1;
    clear_counts();
    measuring = 1;
    run_read_ages(2 * defer_cfg.port_wait, age_max);
    measuring = 0;
    report_deferrals("two stalled, class 7 granted");
    $display("AGE ports 0 and 1 reached %0d and %0d, class 7 granted %0d times, %0d round ends",
             age_max[0], age_max[1], class_grants[7], round_ends);

    // Held classes get 64 bytes per round end, so three round ends still leave them short
    if (round_ends > 3) fail($sformatf("%0d round ends refilled the held classes", round_ends));
    for (int cls = 0; cls < 7; cls++) begin
      if (lists[cls][DirRead].size() == 0) fail($sformatf("class %0d ran empty", cls));
    end
    if (class_grants[7] < measured_cycles / 2) fail("class 7 was seldom granted");
    for (int port = 0; port < 2; port++) begin
      if (age_max[port] != 0) begin
        fail($sformatf("port %0d aged to %0d from short heads beside class 7", port, age_max[port]));
      end
    end
    if (wait_deferrals != 0) fail("a short head was deferred at PORT_WAIT");
  endtask

  // ---------------------------------------------------------------------------
  // Per-peer limits
  // ---------------------------------------------------------------------------

  task automatic report_peer(string label);
    $display("PEER %s: %0d deferred for the peer, %0d behind their ID, %0d for the port, %0d returned, %0d head cycles waiting for their ID, longest wait of a limited head %0d cycles, %0d grants in %0d cycles",
             label, peer_deferrals, id_deferrals, busy_deferrals + wait_deferrals, return_grants,
             id_wait_cycles, limited_wait_max, total_grants(), measured_cycles);
  endtask

  // Class 3 sends to peers 0 to 3 with IDs 0 to 3, and peers 0 and 1 are limited. The other
  // classes send to peers 8 and up with IDs 4 to 15 and are granted in every other cycle. A
  // limited head must be deferred within three cycles, and heads of an ID with requests on a
  // limited peer's list follow them there. Once the limits clear, those heads wait for their
  // lists. FIFO mode lifts the limits, so it starts with the lists that DRR mode filled, held
  // there as if the staging were busy, and the heads of their IDs must wait, never deferred.
  task automatic test_peer_defer();
    cfg_sched_t next;
    check_wait_bound = 0;
    wd_cfg.threshold = '1;
    cc_mode = CcPeer;
    for (int cls = 0; cls < NumClasses; cls++) begin
      id_low[cls] = (cls == 3) ? 0 : 4;
      id_high[cls] = (cls == 3) ? 3 : 15;
      peer_low[cls] = (cls == 3) ? 0 : 8;
      peer_high[cls] = (cls == 3) ? 3 : NumPeers - 1;
    end
    // Class 3 is in the lowest group, or strict priority would starve it
    next = weights_cfg(weights_8421, 4);
    for (int cls = 0; cls < NumClasses; cls++) next.group[cls] = group_t'(cls == 3 ? 0 : cls / 2);
    for (int mode = 0; mode < 3; mode++) begin
      peer_limited[0] = 1;
      peer_limited[1] = 1;
      if (mode == 2) begin
        next.mode = SchedDrr;
        program_cfg(next);
        run_cycles(2000);
        peer_lists_held = 1;
      end
      next.mode = (mode == 0) ? SchedDrr : (mode == 1) ? SchedStrict : SchedFifo;
      program_cfg(next);
      run_cycles(4);
      clear_counts();
      measuring = 1;
      check_limited_wait = 1;
      run_cycles(10000);
      check_limited_wait = 0;
      measuring = 0;
      report_peer({next.mode.name(), " limited"});
      if (next.mode != SchedFifo && peer_deferrals < 10) fail("few deferrals for the peer");
      if (next.mode == SchedFifo && peer_deferrals != 0) fail("deferral for a peer in FIFO mode");
      if (next.mode != SchedFifo && id_deferrals == 0) fail("no head deferred behind its ID");
      if (next.mode == SchedFifo && id_deferrals != 0) begin
        fail("head deferred behind a list that no limit holds");
      end
      if (next.mode == SchedFifo && id_wait_cycles == 0) fail("no head waited for its ID's list");
      if (next.mode != SchedFifo && class_grants[3] == 0) fail("class 3 never reached its free peers");
      if (total_grants() + peer_deferrals + id_deferrals < measured_cycles * 9 / 10) begin
        fail("grant slots went unused");
      end

      peer_limited[0] = 0;
      peer_limited[1] = 0;
      peer_lists_held = 0;
      clear_counts();
      measuring = 1;
      run_cycles(3000);
      measuring = 0;
      report_peer({next.mode.name(), " free"});
      if (id_wait_cycles == 0) fail("no head waited for its ID's list");
      if (return_grants == 0) fail("no deferred request came back");
      wait_lists_empty();
    end
  endtask

  // Port 0's read list holds twelve class 1 reads to peer 5, which is limited, as after a
  // stall. Its class 2 reads to free peers, on IDs that have nothing deferred, pass the list
  // while its front waits for peer 5, and no head without deferred requests goes behind the
  // list. When peer 5 is free, the front claims it and the list empties.
  task automatic park_reads(int port, int cls, int first_id, int peer, int count);
    for (int n = 0; n < count; n++) begin
      entry_t entry;
      int key;
      entry.head = '0;
      entry.head.valid = 1'b1;
      entry.head.port = port_t'(port);
      entry.head.id = axi_id_t'(first_id + n % 4);
      entry.head.peer = peer_t'(peer);
      entry.head.lines_m1 = line_index_t'(BlockBytes / LineBytes - 1);
      entry.head.cost = cost_t'(BlockBytes);
      entry.seq = next_seq;
      entry.head.seq = enq_seq_t'(next_seq);
      next_seq++;
      port_lists[2 * port].push_back('{entry: entry, cls: cls, dir: DirRead});
      key = id_key(entry.head, DirRead);
      id_count[key] = (id_count.exists(key) ? id_count[key] : 0) + 1;
      id_list[key] = 2 * port;
    end
  endtask

  task automatic test_peer_pass();
    cfg_sched_t next;
    check_wait_bound = 0;
    wd_cfg.threshold = '1;
    defer_cfg.port_wait = cycles_t'(200);
    cc_mode = CcPeer;
    port_cap_lines[0] = 64;
    port_requests_max = 48;
    latency_min = 20;
    latency_max = 60;
    for (int cls = 0; cls < NumClasses; cls++) begin
      read_percent[cls] = 100;
      min_bytes[cls] = BlockBytes;
      traffic_on[cls] = cls > 2;
      for (int port = 0; port < NumPorts; port++) class_ports[cls][port] = (cls < 3) == (port == 0);
      id_low[cls] = 4 * (cls % 4);
      id_high[cls] = 4 * (cls % 4) + 3;
      peer_low[cls] = (cls == 1) ? 5 : 8;
      peer_high[cls] = (cls == 1) ? 5 : NumPeers - 1;
    end
    next = weights_cfg(weights_8421, 4);
    program_cfg(next);
    peer_limited[5] = 1;
    run_cycles(10);
    park_reads(0, 1, 4, 5, 12);
    traffic_on[2] = 1;
    clear_counts();
    measuring = 1;
    run_cycles(4000);
    measuring = 0;
    report_deferrals("pass");
    $display("PASS %0d grants past a busy list, %0d class 2 grants, %0d deferrals behind a busy list, %0d of them without deferred requests, port list 0 holds %0d",
             pass_grants, class_grants[2], busy_deferrals, free_busy_deferrals, port_lists[0].size());
    if (port_lists[0].size() == 0) fail("port list 0 emptied while peer 5 was limited");
    if (pass_grants == 0 || class_grants[2] < 20) fail("class 2 reads of port 0 did not pass its list");
    if (free_busy_deferrals != 0) fail("a head without deferred requests went behind a busy list");

    // The front claims peer 5 once it is free and the list empties
    peer_limited[5] = 0;
    traffic_on[2] = 0;
    wait_lists_empty();
    while (lists[2][DirRead].size() != 0) run_cycles(1);
    run_cycles(100);

    // Port 0 at its line cap but taking its responses. Class 1 reads go to peer 5's list while
    // it is limited, and once it is free its fronts are moved to the port list, which cannot
    // return them until the port frees room. The class 2 heads without deferred requests wait
    // for that list instead of going behind it.
    port_cap_lines[0] = 8;
    peer_limited[5] = 1;
    traffic_on[1] = 1;
    traffic_on[2] = 1;
    run_cycles(1000);
    peer_limited[5] = 0;
    clear_counts();
    measuring = 1;
    run_cycles(3000);
    measuring = 0;
    report_deferrals("moved fronts");
    $display("PASS moved fronts: %0d deferrals behind a busy list, %0d of them at once without deferred requests, %0d class 2 grants",
             busy_deferrals, free_busy_deferrals, class_grants[2]);
    if (busy_deferrals == 0) fail("no head met a busy list of port 0");
    if (free_busy_deferrals != 0) fail("a head without deferred requests went behind a busy list");
    traffic_on[1] = 0;
    traffic_on[2] = 0;
    wait_lists_empty();
  endtask

  // Class 5 sends to the limited peer 0 and to peer 1, with IDs 0 to 15. With no deferral slot
  // its limited heads are granted once the class expires. After some deferrals, heads of the
  // deferred IDs are never granted, expired or not, and are deferred as soon as there is a slot.
  task automatic test_peer_expired();
    cfg_sched_t next;
    check_wait_bound = 0;
    wd_cfg.threshold = cycles_t'(200);
    cc_mode = CcPeer;
    for (int cls = 0; cls < NumClasses; cls++) begin
      id_low[cls] = (cls == 5) ? 0 : 16;
      id_high[cls] = (cls == 5) ? 15 : 31;
      peer_low[cls] = (cls == 5) ? 0 : 8;
      peer_high[cls] = (cls == 5) ? 1 : NumPeers - 1;
    end
    peer_limited[0] = 1;
    next = weights_cfg(weights_8421, 4);
    program_cfg(next);

    defer_ok_percent = 0;
    clear_counts();
    measuring = 1;
    run_cycles(6000);
    measuring = 0;
    report_peer("no slot");
    $display("EXPIRY %0d watchdog grants, %0d to a limited peer", watchdog_grants,
             limited_watchdog_grants);
    if (limited_watchdog_grants == 0) fail("no limited head granted on the watchdog level");

    defer_ok_percent = 100;
    run_cycles(300);
    defer_ok_percent = 0;
    clear_counts();
    measuring = 1;
    run_cycles(3000);
    defer_ok_percent = 100;
    run_cycles(1000);
    measuring = 0;
    report_peer("deferred IDs");
    $display("EXPIRY %0d head cycles expired behind their ID, %0d such heads deferred, %0d limited heads granted",
             expired_id_cycles, expired_id_deferrals, limited_watchdog_grants);
    if (expired_id_cycles == 0) fail("no expired class waited behind its ID");
    if (expired_id_deferrals == 0) fail("no expired head deferred behind its ID");
  endtask

  // Port 0 stalls with its reads at its line cap, and after the cap is full their peer becomes
  // limited. Its held heads stay under the port rules: the first is deferred at PORT_WAIT for
  // its port, and the later ones follow at once. Their peer is limited, so they wait on the
  // peer's list, and the port list stays empty without restarting the port's age.
  task automatic test_port_wait_peer();
    cfg_sched_t next;
    check_wait_bound = 0;
    wd_cfg.threshold = '1;
    defer_cfg.port_wait = cycles_t'(2000);
    cc_mode = CcPeer;
    port_cap_lines[0] = 8;
    port_write_cap[0] = 4;
    port_requests_max = 24;
    port_peer[0] = 5;
    latency_min = 20;
    latency_max = 60;
    for (int cls = 0; cls < NumClasses; cls++) begin
      read_percent[cls] = 100;
      min_bytes[cls] = BlockBytes;
      peer_low[cls] = 8;
    end
    next = weights_cfg(weights_8421, 4);
    for (int cls = 0; cls < NumClasses; cls++) next.group[cls] = group_t'(cls / 2);
    for (int mode = 0; mode < 2; mode++) begin
      next.mode = (mode == 0) ? SchedDrr : SchedStrict;
      program_cfg(next);
      port_stalled[0] = 1;
      clear_counts();
      measuring = 1;
      run_cycles(500);
      if (port_lines[0] + BlockBytes / LineBytes <= port_cap_lines[0]) fail("port 0 is below its cap");
      peer_limited[5] = 1;
      run_cycles(11500);
      measuring = 0;
      report_deferrals(next.mode.name());
      $display("PORT0 first deferral %s, %0d for the port, %0d for the peer, peer list %0d requests",
               port0_first_kind.name(), port0_port_deferrals, port0_peer_deferrals,
               peer_lists[5].size());
      if (port0_first_kind != GrantDeferPort) fail("the first deferral of port 0 was not for its port");
      if (exact_wait_deferrals == 0) fail("no head deferred at PORT_WAIT");
      if (wait_deferrals < 2 * exact_wait_deferrals) fail("later heads did not follow at once");
      if (port_lists[0].size() != 0) fail("requests to the limited peer on the port list");
      if (peer_lists[5].size() == 0) fail("no request of the stalled port on the peer's list");
      if (total_grants() < measured_cycles / 2) fail("the other ports stalled");
      port_stalled[0] = 0;
      peer_limited[5] = 0;
      wait_lists_empty();
    end
  endtask

  // Port 0 stalls and recovers in turns, with deferral slots and refill requests of the queue
  // at random. Its deferred requests come back through the returned head, which is granted at
  // its own level and charges its class's deficit only down to zero.
  task automatic test_returned();
    cfg_sched_t next;
    check_wait_bound = 0;
    wd_cfg.threshold = cycles_t'(2000);
    defer_cfg.port_wait = cycles_t'(100);
    port_cap_lines[0] = 8;
    port_write_cap[0] = 4;
    port_requests_max = 24;
    latency_min = 20;
    latency_max = 80;
    defer_ok_percent = 90;
    refill_percent = 5;
    next = weights_cfg(weights_8421, 1);
    for (int mode = 0; mode < 2; mode++) begin
      next.mode = (mode == 0) ? SchedDrr : SchedFifo;
      program_cfg(next);
      clear_counts();
      measuring = 1;
      repeat (6) begin
        port_stalled[0] = 1;
        run_cycles(2000);
        port_stalled[0] = 0;
        run_cycles(2000);
      end
      measuring = 0;
      report_deferrals(next.mode.name());
      $display("RETURN %0d returned grants, %0d charged down to zero", return_grants,
               return_floor_grants);
      if (return_grants < 50) fail("few returned grants");
      if (busy_deferrals == 0 || wait_deferrals == 0) fail("no deferrals of both kinds");
      if (mode == 0 && return_floor_grants == 0) fail("no returned grant above its deficit");
    end

    // The response buffer shrinks to eight lines, so the returned head and the turn holder
    // often wait for room. Writes take none and must still be granted past them.
    next.mode = SchedDrr;
    program_cfg(next);
    room_limit = 8;
    clear_counts();
    measuring = 1;
    repeat (3) begin
      port_stalled[0] = 1;
      run_cycles(2000);
      port_stalled[0] = 0;
      run_cycles(2000);
    end
    measuring = 0;
    report_deferrals("short room");
    $display("RETURN %0d returned grants, %0d writes granted while a head waited for room",
             return_grants, room_wait_writes);
    if (return_grants == 0) fail("no returned grant with little room");
    if (room_wait_writes == 0) fail("no write granted while a head waited for room");
    room_limit = RspBufLines;
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "drr_share";
    errors = 0;
    measuring = 0;
    next_seq = 0;
    cfg = '0;
    wd_cfg.threshold = cycles_t'(4096);
    defer_cfg.port_wait = cycles_t'(1024);
    ret_head = '0;
    ret_fit = '0;
    port_busy = '0;
    port_drain = '0;
    port_limited = '0;
    port_take = '0;
    defer_ok = 1'b0;
    refill_req = 1'b0;
    link_active = 1'b1;
    link_width = WidthX4;
    cc_rate = {NumClasses{rate_t'(RateOne)}};
    head = '0;
    head_next = '0;
    head_fit = '0;
    tags_free = '0;
    status = '0;
    trk_ready = 1'b0;
    for (int cls = 0; cls < NumClasses; cls++) begin
      traffic_on[cls] = 1;
      list_depth[cls] = ListDepth;
      read_percent[cls] = 50;
      atomic_percent[cls] = 5;
      min_bytes[cls] = 1;
      max_bytes[cls] = BlockBytes;
      for (int port = 0; port < NumPorts; port++) class_ports[cls][port] = 1;
      id_low[cls] = 0;
      id_high[cls] = (1 << MaxAxiIdWidth) - 1;
      peer_low[cls] = 0;
      peer_high[cls] = NumPeers - 1;
    end
    for (int port = 0; port < NumPorts; port++) begin
      port_cap_lines[port] = RspBufLines;
      port_write_cap[port] = NumWriteTags;
      port_stalled[port] = 0;
      port_slow[port] = 0;
      port_gap[port] = 0;
      port_lines[port] = 0;
      port_writes[port] = 0;
    end
    port_requests_max = RqEntries;
    slow_latency_min = 1000;
    slow_latency_max = 2000;
    defer_ok_percent = 100;
    refill_percent = 0;
    ret_valid = 0;
    append_valid = '{0, 0};
    cc_mode = CcOff;
    head_flags = '0;
    head_next_flags = '0;
    last_flags = '0;
    check_limited_wait = 0;
    peer_lists_held = 0;
    for (int peer = 0; peer < NumPeers; peer++) peer_limited[peer] = 0;
    for (int port = 0; port < NumPorts; port++) port_peer[port] = -1;
    for (int list = 0; list < NumPortLists; list++) front_claimed[list] = 0;
    for (int list = 0; list < NumPortLists; list++) begin
      take_now[list] = 0;
      last_take[list] = 0;
    end
    load_next = 0;
    hold_class = 0;
    read_tags_total = NumReadTags;
    write_tags_total = NumWriteTags;
    room_lines_total = RspBufLines;
    room_limit = RspBufLines;
    room_withheld = 0;
    latency_min = 20;
    latency_max = 100;
    ready_percent = 100;
    check_wait_bound = 1;
    model_reset();

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    free_read_tags = read_tags_total;
    free_write_tags = write_tags_total;
    free_lines = room_lines_total;
    for (int port = 0; port < NumPorts; port++) free_stream[port] = StreamBufLines;
    last_valid = 0;
    last_pop = 0;
    running = 1;

    case (test_name)
      "drr_share": test_drr_share();
      "drr_tags": run_reads(24, RspBufLines, 1, 1);
      "drr_room": run_reads(NumReadTags, 40, BlockBytes, 1);
      "drr_room_mixed": run_reads(NumReadTags, 40, 1, 1);
      "drr_cap": test_drr_cap();
      "quantum_change": test_quantum_change();
      "strict_watchdog": test_strict_watchdog();
      "watchdog_room": test_watchdog_room();
      "fifo": test_fifo();
      "min_rate": test_min_rate();
      "turn_unfit": test_turn_unfit();
      "port_wait": test_port_wait();
      "port_age": test_port_age();
      "port_round": test_port_round();
      "port_hold": test_port_hold();
      "returned": test_returned();
      "peer_defer": test_peer_defer();
      "peer_pass": test_peer_pass();
      "peer_expired": test_peer_expired();
      "port_wait_peer": test_port_wait_peer();
      "two_stalled_short": test_two_stalled_short();
      "two_stalled_contender": test_two_stalled_contender();
      "busy_wait": test_busy_wait();
      "front_watchdog": test_front_watchdog();
      "expired_defer": test_expired_defer();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    report_waits();
    $display("tb_sched %s: %0d errors", test_name, errors);
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
