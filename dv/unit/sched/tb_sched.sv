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
  grant_t grant;
  sched_status_t sched_status;
  cfg_wd_t wd_cfg;
  wd_status_t wd_status;

  tl_sched u_sched (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .cfg_applied_o(cfg_applied),
      .link_active_i(link_active),
      .link_width_i (link_width),
      .head_i       (head),
      .head_next_i  (head_next),
      .head_fit_i   (head_fit),
      .tags_free_i  (tags_free),
      .trk_ready_i  ({trk_ready, trk_ready}),
      .wd_expired_i (expired),
      .cc_rate_i    (cc_rate),
      .grant_o      (grant),
      .status_o     (sched_status)
  );

  tl_watchdog u_watchdog (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cfg_i      (wd_cfg),
      .head_i     (head),
      .head_next_i(head_next),
      .grant_i    (grant),
      .expired_o  (expired),
      .status_o   (wd_status)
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

  // Tracker model limits
  int unsigned read_tags_total;
  int unsigned write_tags_total;
  int unsigned room_lines_total;
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned ready_percent;
  bit check_wait_bound;

  // ---------------------------------------------------------------------------
  // Request queue model
  // ---------------------------------------------------------------------------

  typedef struct {
    rq_head_t head;
    longint unsigned seq;
  } entry_t;

  entry_t lists[NumClasses][NumDirs][$];
  longint unsigned next_seq;

  function automatic int unsigned lines_of(int unsigned offset, int unsigned bytes);
    return (offset + bytes - 1) / LineBytes - offset / LineBytes + 1;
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

  // One new request per class and cycle keeps an active class backlogged
  task automatic refill();
    for (int cls = 0; cls < NumClasses; cls++) begin
      int unsigned queued = lists[cls][DirRead].size() + lists[cls][DirWrite].size();
      if (traffic_on[cls] && queued < list_depth[cls] && next_seq - oldest_live() < SeqHalfRange - 8) begin
        entry_t entry;
        int unsigned bytes;
        int unsigned offset;
        int dir;
        bytes = $urandom_range(max_bytes[cls], min_bytes[cls]);
        offset = $urandom_range(BlockBytes - bytes, 0);
        dir = ($urandom_range(99, 0) < read_percent[cls]) ? DirRead : DirWrite;
        entry.head = '0;
        entry.head.valid = 1'b1;
        entry.head.port = port_t'($urandom);
        entry.head.id = axi_id_t'($urandom);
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
  int unsigned free_read_tags;
  int unsigned free_write_tags;
  int unsigned free_lines;
  int unsigned free_stream[NumPorts];

  // The grant of the previous cycle, which the tracker's flags do not show yet
  bit last_valid;
  int last_cls;
  int last_dir;
  outstanding_t last_taken;
  rq_head_t last_head;

  function automatic int unsigned room_needed(rq_head_t entry, int dir);
    if (dir == DirRead) return entry.lines_m1 + 1;
    return entry.atomic ? 1 : 0;
  endfunction

  // Status of a head after every grant so far, as the rule model sees it
  function automatic head_status_t exact_status(rq_head_t entry, int dir);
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
    return result;
  endfunction

  // Fit flags as the tracker registers them: without the grant of the previous cycle, which the
  // scheduler takes off itself
  function automatic head_fit_t fit_flags(rq_head_t entry, int dir);
    head_fit_t fit;
    int unsigned shared_before;
    int unsigned stream_before;
    fit = '0;
    shared_before = free_lines;
    stream_before = free_stream[entry.port];
    if (last_valid && last_taken.read_tag) shared_before += last_taken.lines;
    if (last_valid && last_taken.atomic && last_taken.port == entry.port) stream_before++;
    for (int e = 0; e < FitWindow; e++) begin
      if (dir == DirRead) begin
        fit.shared[e] = shared_before >= room_needed(entry, dir) + e;
        fit.cap[e] = 1'b1;
      end else begin
        fit.stream[e] = stream_before >= 1 + e;
      end
    end
    return fit;
  endfunction

  task automatic drive_inputs();
    int unsigned read_before;
    int unsigned write_before;
    read_before = free_read_tags + (last_valid && last_taken.read_tag);
    write_before = free_write_tags + (last_valid && !last_taken.read_tag);
    for (int cls = 0; cls < NumClasses; cls++) begin
      for (int dir = 0; dir < NumDirs; dir++) begin
        rq_head_t entry;
        rq_head_t next;
        entry = (lists[cls][dir].size() != 0) ? lists[cls][dir][0].head : '0;
        next = (lists[cls][dir].size() > 1) ? lists[cls][dir][1].head : '0;
        // The queue pops the list of the previous grant a cycle late
        if (last_valid && last_cls == cls && last_dir == dir) begin
          head[cls][dir] <= last_head;
          head_next[cls][dir] <= entry;
        end else begin
          head[cls][dir] <= entry;
          head_next[cls][dir] <= next;
        end
        head_fit[cls][dir] <= fit_flags(entry, dir);
        status[cls][dir] <= exact_status(entry, dir);
      end
    end
    tags_free <= '{
        read_one: read_before >= 1,
        read_two: read_before >= 2,
        write_one: write_before >= 1,
        write_two: write_before >= 2
    };
    trk_ready <= $urandom_range(99, 0) < ready_percent;
  endtask

  // ---------------------------------------------------------------------------
  // Rule model
  // ---------------------------------------------------------------------------

  // Active configuration as the model sees it, from the scheduler's reset values
  sched_mode_e model_mode;
  int unsigned model_quantum[NumClasses];
  int unsigned model_group[NumClasses];
  longint model_deficit[NumClasses];
  bit model_applied;
  bit expect_applied;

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

  task automatic model_reset();
    model_mode = SchedDrr;
    for (int cls = 0; cls < NumClasses; cls++) begin
      model_quantum[cls] = BlockBytes / QuantumUnitBytes;
      model_group[cls] = cls;
      model_deficit[cls] = 0;
      wait_count[cls] = 0;
      max_wait[cls] = 0;
    end
    model_applied  = 0;
    expect_applied = 0;
  endtask

  function automatic bit is_older(longint unsigned first, longint unsigned second);
    return first < second;
  endfunction

  function automatic longint unsigned entry_seq(int cls, int dir);
    return lists[cls][dir][0].seq;
  endfunction

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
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
    bit ok[NumClasses][NumDirs];
    bit usable[NumClasses][NumDirs];
    bit backlogged[NumClasses];
    bit eligible[NumClasses];
    int pick[NumClasses];
    bit read_tag_wait[NumClasses];
    bit write_tag_wait[NumClasses];
    bit room_wait[NumClasses];
    bit contender[NumClasses];
    bit in_scope[NumClasses];
    bit watchdog_set[NumClasses];
    bit min_rate_set[NumClasses];
    bit ready_set[NumClasses];
    bit any_watchdog, any_min_rate, any_ready, any_contender, any_backlog, any_deficit_left;
    bit round_set[NumClasses];
    bit any_round_grant;
    bit turn_valid;
    int turn_cls;
    bit strict, fifo, can_grant, round_end, boundary, apply;
    int scope_group, watchdog_group;
    int cls_granted, dir_granted;
    longint unsigned cost;

    strict = model_mode == SchedStrict;
    fifo = model_mode == SchedFifo;
    can_grant = link_active && trk_ready;

    for (int cls = 0; cls < NumClasses; cls++) begin
      if (u_sched.deficit_q[cls] !== DeficitWidth'(model_deficit[cls])) begin
        fail($sformatf(
             "class %0d deficit %0d, model %0d", cls, u_sched.deficit_q[cls], model_deficit[cls]));
        model_deficit[cls] = u_sched.deficit_q[cls];
      end
    end

    if (cfg_applied !== expect_applied) begin
      fail($sformatf("cfg_applied_o is %b, expected %b", cfg_applied, expect_applied));
    end

    // Heads the tracker can take
    any_backlog = 0;
    for (int cls = 0; cls < NumClasses; cls++) begin
      for (int dir = 0; dir < NumDirs; dir++) begin
        valid[cls][dir] = lists[cls][dir].size() != 0;
        ok[cls][dir] = valid[cls][dir] && status[cls][dir].tag_ok && status[cls][dir].room_ok;
      end
      backlogged[cls] = valid[cls][0] || valid[cls][1];
      any_backlog |= backlogged[cls];
    end

    // Expired classes and the class whose DRR turn it is keep what they wait for from
    // everyone else. The turn is read from the scheduler and checked below.
    turn_valid = u_sched.turn_valid_q;
    turn_cls = u_sched.turn_cls_q;
    if (turn_valid) begin
      bit covered = 0;
      for (int dir = 0; dir < NumDirs; dir++) begin
        covered |= lists[turn_cls][dir].size() != 0 &&
            model_deficit[turn_cls] >= lists[turn_cls][dir][0].head.cost;
      end
      turn_valid = covered;
    end
    for (int cls = 0; cls < NumClasses; cls++) begin
      bit waits;
      waits = (expired[cls] || (turn_valid && cls == turn_cls)) && backlogged[cls] &&
          !ok[cls][0] && !ok[cls][1];
      read_tag_wait[cls] = waits && valid[cls][DirRead] && !status[cls][DirRead].tag_ok;
      write_tag_wait[cls] = waits && valid[cls][DirWrite] && !status[cls][DirWrite].tag_ok;
      room_wait[cls] = waits && ((valid[cls][DirRead] && !status[cls][DirRead].room_ok) ||
                                 (valid[cls][DirWrite] && !status[cls][DirWrite].room_ok));
    end
    for (int cls = 0; cls < NumClasses; cls++) begin
      bit other_read_tag, other_write_tag, other_room;
      other_read_tag = 0;
      other_write_tag = 0;
      other_room = 0;
      for (int other = 0; other < NumClasses; other++) begin
        if (other != cls) begin
          other_read_tag |= read_tag_wait[other];
          other_write_tag |= write_tag_wait[other];
          other_room |= room_wait[other];
        end
      end
      usable[cls][DirRead] = ok[cls][DirRead] && !other_read_tag &&
          !(other_room && status[cls][DirRead].shared_room);
      usable[cls][DirWrite] = ok[cls][DirWrite] && !other_write_tag &&
          !(other_room && status[cls][DirWrite].shared_room);
      eligible[cls] = usable[cls][DirRead] || usable[cls][DirWrite];
      if (usable[cls][DirRead] && usable[cls][DirWrite]) begin
        pick[cls] = is_older(entry_seq(cls, DirWrite), entry_seq(cls, DirRead)) ? DirWrite :
            DirRead;
      end else if (usable[cls][DirRead] || usable[cls][DirWrite]) begin
        pick[cls] = usable[cls][DirWrite] ? DirWrite : DirRead;
      end else if (valid[cls][DirRead] && valid[cls][DirWrite]) begin
        pick[cls] = is_older(entry_seq(cls, DirWrite), entry_seq(cls, DirRead)) ? DirWrite :
            DirRead;
      end else begin
        pick[cls] = valid[cls][DirWrite] ? DirWrite : DirRead;
      end
    end

    // Candidate sets. The bucket flags are taken from the scheduler's rate unit, whose
    // rates are checked on their own by the byte counts of the rate tests.
    for (int cls = 0; cls < NumClasses; cls++) begin
      contender[cls] = eligible[cls] && u_sched.under_max[cls] && u_sched.under_cc[cls];
      watchdog_set[cls] = expired[cls] && eligible[cls];
    end
    watchdog_group = lowest_group_of(watchdog_set);
    scope_group = lowest_group_of(contender);
    any_watchdog = 0;
    any_min_rate = 0;
    any_ready = 0;
    any_contender = 0;
    for (int cls = 0; cls < NumClasses; cls++) begin
      if (strict && model_group[cls] != watchdog_group) watchdog_set[cls] = 0;
      in_scope[cls] = !strict || model_group[cls] == scope_group;
      min_rate_set[cls] = !fifo && contender[cls] && u_sched.min_tokens[cls];
      ready_set[cls] = !fifo && contender[cls] && in_scope[cls] && backlogged[cls] &&
          model_deficit[cls] >= lists[cls][pick[cls]][0].head.cost;
      any_watchdog |= watchdog_set[cls];
      any_min_rate |= min_rate_set[cls];
      any_ready |= ready_set[cls];
      any_contender |= contender[cls] && in_scope[cls];
    end

    // Round end and shadow apply, the round waiting for classes with deficit left
    any_deficit_left = 0;
    for (int cls = 0; cls < NumClasses; cls++) begin
      any_deficit_left |= backlogged[cls] && in_scope[cls] && u_sched.under_max[cls] &&
          u_sched.under_cc[cls] && !u_sched.turn_passed_q[cls] &&
          model_deficit[cls] >= lists[cls][pick[cls]][0].head.cost;
    end
    round_end = can_grant && !fifo && !any_watchdog && !any_min_rate && !any_ready &&
        any_contender && !any_deficit_left;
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
    if (grant.valid === 1'b1) begin
      cls_granted = grant.cls;
      dir_granted = grant.dir;
      if (!can_grant) fail("grant without link or tracker");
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
    end

    if (can_grant && cls_granted >= 0) begin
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

    taken_valid = can_grant && cls_granted >= 0;
    taken_cls = cls_granted;
    taken_dir = dir_granted;

    // Work conservation
    if (can_grant && cls_granted < 0) begin
      bit fifo_any = 0;
      for (int cls = 0; cls < NumClasses; cls++) fifo_any |= fifo && eligible[cls];
      if (any_watchdog || any_min_rate || any_ready || fifo_any || any_round_grant)
        fail("no grant, but a class can go");
    end


    // Deficits
    for (int cls = 0; cls < NumClasses; cls++) begin
      longint limit;
      int unsigned quantum;
      quantum = apply ? cfg.quantum[cls] : model_quantum[cls];
      limit   = cfg.quantum[cls] * QuantumUnitBytes + DeficitSlackBytes;
      if (!backlogged[cls]) begin
        model_deficit[cls] = 0;
      end else if (cls == cls_granted && !fifo) begin
        cost = lists[cls_granted][dir_granted][0].head.cost;
        if (round_end) model_deficit[cls] += quantum * QuantumUnitBytes;
        model_deficit[cls] = (model_deficit[cls] > cost) ? model_deficit[cls] - cost : 0;
      end else if (round_end && in_scope[cls] &&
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

    // Head waits, counted like the watchdog does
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
      if (wd_status.expire_evt[cls] !== (expect_expired && !last_expired[cls])) begin
        fail($sformatf("class %0d expiry event is %b", cls, wd_status.expire_evt[cls]));
      end
      last_expired[cls] = expect_expired;
      if (!backlogged[cls] || cls == cls_granted) begin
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
  endtask

  // Queue pops and tracker debits of the grant just made, and releases
  // The grant as the rule model saw it in the middle of the cycle, before the edge moved the
  // scheduler's registers
  bit taken_valid;
  int taken_cls;
  int taken_dir;

  task automatic apply_grant();
    outstanding_t entry;
    last_valid = 0;
    if (taken_valid) begin
      rq_head_t granted;
      granted = lists[taken_cls][taken_dir][0].head;
      void'(lists[taken_cls][taken_dir].pop_front());
      entry.release_cycle = cycle + $urandom_range(latency_max, latency_min);
      entry.read_tag = taken_dir == DirRead;
      entry.atomic = granted.atomic && !entry.read_tag;
      entry.port = granted.port;
      entry.lines = room_needed(granted, taken_dir);
      if (entry.read_tag) begin
        free_read_tags--;
        free_lines -= entry.lines;
      end else begin
        free_write_tags--;
        if (entry.atomic) free_stream[entry.port]--;
      end
      outstanding.push_back(entry);
      last_valid = 1;
      last_cls = taken_cls;
      last_dir = taken_dir;
      last_taken = entry;
      last_head = granted;
    end
    for (int index = outstanding.size() - 1; index >= 0; index--) begin
      if (outstanding[index].release_cycle <= cycle) begin
        if (outstanding[index].read_tag) begin
          free_read_tags++;
          free_lines += outstanding[index].lines;
        end else begin
          free_write_tags++;
          if (outstanding[index].atomic) free_stream[outstanding[index].port]++;
        end
        outstanding.delete(index);
      end
    end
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
    $display("class 0 deficit %0d before the change", u_sched.deficit_q[0]);
    if (u_sched.deficit_q[0] <= 4 * QuantumUnitBytes + DeficitSlackBytes) begin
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
    if (running && grant.valid === 1'b1 && link_active && trk_ready) grants_seen[grant.cls]++;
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
      turn_cycles += u_sched.turn_valid_q && u_sched.turn_cls_q == 0;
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
    end
    read_tags_total = NumReadTags;
    write_tags_total = NumWriteTags;
    room_lines_total = RspBufLines;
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
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    report_waits();
    $display("tb_sched %s: %0d errors", test_name, errors);
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
