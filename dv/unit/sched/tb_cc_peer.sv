// Per-peer congestion control against a model of its rules in epochs

module tb_cc_peer;
  import tl_pkg::*;

  localparam int Epoch = NumPeers;
  localparam int AgeMax = 1023;
  localparam int LevelMax = 255;
  localparam int LevelMin = -256;
  localparam int DeepLevel = -128;
  localparam int BytesPerCycle[3] = '{3555, 7111, 14222};

  typedef struct {
    int rate;
    int cut_age;
    int quiet_age;
    int residue;
  } entry_t;

  localparam entry_t EntryFull = '{rate: RateOne, cut_age: AgeMax, quiet_age: AgeMax, residue: 0};

  logic clk;
  logic rst_n;
  cfg_cc_t cfg;
  link_width_e width;
  logic rsp_valid;
  class_t rsp_cls;
  peer_t rsp_peer;
  logic rsp_mark;
  sched_status_t grant;
  rate_t [NumClasses-1:0] class_rate;
  logic [NumPeers-1:0] limited;
  logic [NumPeers-1:0] deep;
  cc_status_t status;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  tl_cc u_cc (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .link_width_i  (width),
      .rsp_valid_i   (rsp_valid),
      .rsp_cls_i     (rsp_cls),
      .rsp_peer_i    (rsp_peer),
      .rsp_mark_i    (rsp_mark),
      .grant_status_i(grant),
      .rate_o        (class_rate),
      .peer_limited_o(limited),
      .peer_deep_o   (deep),
      .status_o      (status)
  );

  string test_name;
  int unsigned errors;
  int cycle;
  bit started;

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Stimulus knobs, read by the driver right after every clock edge
  // ---------------------------------------------------------------------------------------------

  int mark_percent[NumPeers];
  int focus_peer;
  int rsp_percent;
  int grant_percent;
  int grant_peer_mask_percent[NumPeers];
  int grant_bytes_max;
  int forced_mark_cycle[$];
  int forced_mark_peer[$];
  int forced_grant_cycle[$];
  int forced_grant_peer[$];
  int forced_grant_bytes[$];
  int class_marks_seen;

  task automatic drive();
    int peer;
    rsp_valid = 1'b0;
    rsp_mark  = 1'b0;
    rsp_peer  = '0;
    rsp_cls   = class_t'($urandom_range(NumClasses - 1, 0));
    grant     = '0;

    // A marked response to the focus peer in every cycle, or random ones marked at the peer's
    // own rate
    if (focus_peer >= 0) begin
      rsp_valid = 1'b1;
      rsp_peer  = peer_t'(focus_peer);
      rsp_mark  = 1'b1;
    end else if ($urandom_range(99, 0) < rsp_percent) begin
      peer = $urandom_range(NumPeers - 1, 0);
      rsp_valid = 1'b1;
      rsp_peer = peer_t'(peer);
      rsp_mark = $urandom_range(99, 0) < mark_percent[peer];
    end
    for (int i = 0; i < forced_mark_cycle.size(); i++) begin
      if (forced_mark_cycle[i] == cycle) begin
        rsp_valid = 1'b1;
        rsp_mark  = 1'b1;
        rsp_peer  = peer_t'(forced_mark_peer[i]);
      end
    end

    // Random grants to the peers that take them
    if ($urandom_range(99, 0) < grant_percent) begin
      peer = $urandom_range(NumPeers - 1, 0);
      if ($urandom_range(99, 0) < grant_peer_mask_percent[peer]) begin
        grant.valid = 1'b1;
        grant.peer  = peer_t'(peer);
        grant.cls   = class_t'($urandom_range(NumClasses - 1, 0));
        grant.bytes = cost_t'($urandom_range(grant_bytes_max, 1));
      end
    end
    if (!grant.valid && $urandom_range(99, 0) < 5) begin
      grant.defer = 1'b1;
      grant.peer  = peer_t'($urandom_range(NumPeers - 1, 0));
      grant.bytes = cost_t'($urandom_range(1023, 1));
    end
    for (int i = 0; i < forced_grant_cycle.size(); i++) begin
      if (forced_grant_cycle[i] == cycle) begin
        grant.valid = 1'b1;
        grant.defer = 1'b0;
        grant.peer  = peer_t'(forced_grant_peer[i]);
        grant.bytes = cost_t'(forced_grant_bytes[i]);
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------------------------

  entry_t m_entry[NumPeers];
  int m_level[NumPeers];
  bit m_active[NumPeers];
  bit m_limited[NumPeers];
  bit m_deep[NumPeers];
  bit m_mark[NumPeers];
  int m_peer_run;
  int m_win_rate;
  bit m_win_valid;
  int m_index;

  // Registered response and charge
  bit m_mark_valid;
  int m_mark_peer;
  bit m_charge_valid;
  int m_charge_peer;
  int m_charge_units;

  // Visits in flight: taken in s0, read in s1, computed in s2, written in s3
  bit s1_mark, s1_live;
  bit s2_mark, s2_live;
  int s2_width;
  entry_t s3_entry;
  int s3_fill;
  bit s3_live;

  // Observed per visit, for the directed checks
  int written_rate[NumPeers];
  int visit_rate[NumPeers];
  int visit_width[NumPeers];
  int visits[NumPeers];
  int cuts[NumPeers];
  int raises[NumPeers];
  int last_cut_visit[NumPeers];
  int last_raise_visit[NumPeers];
  int cut_spacing_min[NumPeers];
  int fills[NumPeers];
  int clamped[NumPeers];
  int total_cuts;
  int total_raises;
  int total_ignored;
  int total_charges;
  int limited_cycles;
  int deep_cycles;

  function automatic int epochs_of(int cycles);
    int epochs = (cycles + Epoch - 1) / Epoch;
    return (epochs > AgeMax) ? AgeMax : epochs;
  endfunction

  function automatic int clamp_level(int level);
    if (level > LevelMax) return LevelMax;
    if (level < LevelMin) return LevelMin;
    return level;
  endfunction

  task automatic model_reset();
    for (int p = 0; p < NumPeers; p++) begin
      m_entry[p] = EntryFull;
      m_level[p] = 0;
      m_active[p] = 0;
      m_limited[p] = 0;
      m_deep[p] = 0;
      m_mark[p] = 0;
      written_rate[p] = RateOne;
      visit_rate[p] = RateOne;
      visits[p] = 0;
      cuts[p] = 0;
      raises[p] = 0;
      last_cut_visit[p] = -1;
      last_raise_visit[p] = -1;
      cut_spacing_min[p] = 1 << 30;
      fills[p] = 0;
      clamped[p] = 0;
    end
    m_peer_run = 0;
    m_win_rate = RateOne;
    m_win_valid = 0;
    m_index = 0;
    m_mark_valid = 0;
    m_mark_peer = 0;
    m_charge_valid = 0;
    m_charge_peer = 0;
    m_charge_units = 0;
    s1_mark = 0;
    s1_live = 0;
    s2_mark = 0;
    s2_live = 0;
    s2_width = 0;
    s3_entry = EntryFull;
    s3_fill = 0;
    s3_live = 0;
  endtask

  // One visit's rate and ages: the per-class rules with ages in epochs
  function automatic entry_t next_entry(entry_t old, bit marked, output bit cut, output bit raised);
    entry_t next = old;
    int window_epochs = epochs_of(cfg.window);
    int period_epochs = epochs_of(cfg.period);
    cut = 0;
    raised = 0;
    next.cut_age = (old.cut_age < AgeMax) ? old.cut_age + 1 : AgeMax;
    next.quiet_age = (old.quiet_age < AgeMax) ? old.quiet_age + 1 : AgeMax;
    if (marked) begin
      next.quiet_age = 0;
      if (next.cut_age >= window_epochs) begin
        next.rate = old.rate - (old.rate >> cfg.shift);
        next.cut_age = 0;
        cut = 1;
      end
    end else if (next.quiet_age >= period_epochs) begin
      next.quiet_age = 0;
      next.rate = old.rate + cfg.step;
      if (next.rate > RateOne) next.rate = RateOne;
      raised = 1;
    end
    if (next.rate < cfg.min_rate) next.rate = cfg.min_rate;
    return next;
  endfunction

  // Runs in the middle of every cycle, with the inputs of the cycle stable
  task automatic model_cycle();
    bit live;
    int peer;
    int visit_peer;
    entry_t expected;
    entry_t written;
    bit charge_on;
    bit visit_active;

    m_peer_run = (cfg.mode == CcPeer) ? m_peer_run + 1 : 0;
    live = m_peer_run > Epoch;

    // s3: write back, fill and charge
    visit_peer = (cycle - 3) & (Epoch - 1);
    expected = (s3_live && live) ? s3_entry : EntryFull;
    written.rate = int'(u_cc.u_peer.entry_wr.rate);
    written.cut_age = int'(u_cc.u_peer.entry_wr.cut_age);
    written.quiet_age = int'(u_cc.u_peer.entry_wr.quiet_age);
    written.residue = int'(u_cc.u_peer.entry_wr.residue);
    if (int'(u_cc.u_peer.visit_peer) != visit_peer || written.rate != expected.rate ||
        written.cut_age != expected.cut_age || written.quiet_age != expected.quiet_age ||
        written.residue != expected.residue) begin
      fail($sformatf("entry %0d written as %0d rate %0d ages %0d %0d residue %0d, model %0d %0d %0d %0d",
                     visit_peer, u_cc.u_peer.visit_peer, written.rate, written.cut_age,
                     written.quiet_age, written.residue, expected.rate, expected.cut_age,
                     expected.quiet_age, expected.residue));
    end
    m_entry[visit_peer] = expected;
    written_rate[visit_peer] = expected.rate;

    visit_active = s3_live && live && expected.rate < RateOne;
    charge_on = m_charge_valid && live && m_active[m_charge_peer];
    if (charge_on) total_charges++;
    if (charge_on && m_charge_peer != visit_peer) begin
      m_level[m_charge_peer] = m_level[m_charge_peer] - m_charge_units;
      if (m_level[m_charge_peer] < LevelMin) begin
        m_level[m_charge_peer] = LevelMin;
        clamped[m_charge_peer]++;
      end
    end
    if (visit_active) begin
      int sum = m_level[visit_peer] + s3_fill;
      if (charge_on && m_charge_peer == visit_peer) sum -= m_charge_units;
      if (sum != clamp_level(sum)) clamped[visit_peer]++;
      m_level[visit_peer] = clamp_level(sum);
      fills[visit_peer] += s3_fill;
    end else begin
      m_level[visit_peer] = 0;
    end
    m_active[visit_peer] = visit_active;
    for (int p = 0; p < NumPeers; p++) begin
      m_limited[p] = live && m_active[p] && m_level[p] < 0;
      m_deep[p] = live && m_active[p] && m_level[p] < DeepLevel;
    end

    // s2: new rate and ages, fill at the old rate, register window
    peer = (cycle - 2) & (Epoch - 1);
    begin
      entry_t old = m_entry[peer];
      entry_t next;
      bit cut, raised;
      bit visit_live = s2_live && live;
      longint sum;
      next = next_entry(old, s2_mark, cut, raised);
      sum = longint'(old.rate) * BytesPerCycle[s2_width] + longint'(old.residue) * 256;
      if (visit_live && old.rate < RateOne) begin
        s3_fill = int'(sum >> 16);
        next.residue = int'((sum >> 8) & 255);
      end else begin
        s3_fill = 0;
        next.residue = 0;
      end
      if (visit_live) begin
        visits[peer]++;
        if (cut) begin
          if (last_cut_visit[peer] >= 0 && visits[peer] - last_cut_visit[peer] < cut_spacing_min[peer]) begin
            cut_spacing_min[peer] = visits[peer] - last_cut_visit[peer];
          end
          last_cut_visit[peer] = visits[peer];
          cuts[peer]++;
          total_cuts++;
        end else if (s2_mark) begin
          total_ignored++;
        end
        if (raised && old.rate < RateOne) begin
          last_raise_visit[peer] = visits[peer];
          raises[peer]++;
          total_raises++;
        end
      end
      s3_entry = next;
      s3_live = visit_live;
      visit_rate[peer] = visit_live ? next.rate : RateOne;
      visit_width[peer] = s2_width;
      if (peer == int'(cfg.peer_index)) begin
        m_win_rate  = visit_live ? next.rate : RateOne;
        m_win_valid = 1;
      end else if (int'(cfg.peer_index) != m_index) begin
        m_win_valid = 0;
      end
      m_index = int'(cfg.peer_index);
    end

    // s1
    s2_mark = s1_mark;
    s2_live = s1_live && live;
    s2_width = int'(width);

    // s0: take the mark, then collect the registered response
    peer = cycle & (Epoch - 1);
    s1_mark = m_mark[peer];
    s1_live = live;
    m_mark[peer] = 0;
    if (m_mark_valid && live) m_mark[m_mark_peer] = 1;

    m_mark_valid = rsp_valid && rsp_mark;
    m_mark_peer = int'(rsp_peer);
    m_charge_valid = grant.valid;
    m_charge_peer = int'(grant.peer);
    m_charge_units = (int'(grant.bytes) + 15) / 16;
  endtask

  // Registered state against the model, before the model moves on
  task automatic compare_state();
    for (int p = 0; p < NumPeers; p++) begin
      if (limited[p] !== m_limited[p]) begin
        fail($sformatf("peer %0d limited %b, model %0d (level %0d)", p, limited[p], m_limited[p],
                       m_level[p]));
      end
      if (deep[p] !== m_deep[p]) begin
        fail($sformatf("peer %0d deep %b, model %0d (level %0d)", p, deep[p], m_deep[p],
                       m_level[p]));
      end
      if (u_cc.u_peer.level_q[p] !== 9'(m_level[p])) begin
        fail($sformatf("peer %0d level %0d, model %0d", p, $signed(u_cc.u_peer.level_q[p]),
                       m_level[p]));
      end
      if (u_cc.u_peer.active_q[p] !== m_active[p]) begin
        fail($sformatf("peer %0d active %b, model %0d", p, u_cc.u_peer.active_q[p], m_active[p]));
      end
    end
    // A read in the first cycle of a new index must not see the old peer's rate as valid
    if (int'(cfg.peer_index) != m_index && status.peer_rate_valid !== 1'b0) begin
      fail($sformatf("VALID %b in the cycle the index changed from %0d to %0d",
                     status.peer_rate_valid, m_index, cfg.peer_index));
    end else if (int'(cfg.peer_index) == m_index && (status.peer_rate_valid !== m_win_valid ||
        (m_win_valid && status.peer_rate !== rate_t'(m_win_rate)))) begin
      fail($sformatf("window rate %0d valid %b, model %0d valid %0d", status.peer_rate,
                     status.peer_rate_valid, m_win_rate, m_win_valid));
    end
    for (int p = 0; p < NumPeers; p++) begin
      if (limited[p] === 1'b1) limited_cycles++;
      if (deep[p] === 1'b1) deep_cycles++;
    end
    // The per-class counters see every marked response, in every mode
    if (status.mark_evt !== m_mark_valid) begin
      fail($sformatf("mark event %b, model %0d", status.mark_evt, m_mark_valid));
    end
    if (status.mark_evt === 1'b1) class_marks_seen++;
  endtask

  always @(negedge clk) begin
    if (started) begin
      compare_state();
      model_cycle();
    end
  end

  always @(posedge clk) begin
    if (started) begin
      #1;
      cycle++;
      drive();
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------------------------

  task automatic run_cycles(int count);
    repeat (count) @(posedge clk);
    #2;
  endtask

  task automatic quiet();
    for (int p = 0; p < NumPeers; p++) mark_percent[p] = 0;
    focus_peer = -1;
    rsp_percent = 0;
    grant_percent = 0;
  endtask

  // First cycle at or after from in which the sweep takes the mark bit of a peer
  function automatic int take_cycle(int peer, int from);
    int at = from + ((peer - from) & (Epoch - 1));
    return at;
  endfunction

  task automatic wait_cycle(int target);
    while (cycle < target) @(posedge clk);
    #2;
  endtask

  task automatic set_mode(cc_mode_e mode);
    cfg.mode = mode;
  endtask

  // Scramble the entry macro, which has no reset, before reset is released
  task automatic scramble_entries();
    for (int a = 0; a < NumPeers; a++) begin
      u_cc.u_peer.u_entries.g_macros.g_row[0].g_column[0].g_64x64.u_macro.storage_q[a] =
          {$urandom(), $urandom()};
    end
  endtask

  task automatic check_rate(int peer, int expected, string what);
    if (written_rate[peer] != expected) begin
      fail($sformatf("%s: peer %0d at rate %0d, expected %0d", what, peer, written_rate[peer],
                     expected));
    end
  endtask

  task automatic check_all_full(string what);
    for (int p = 0; p < NumPeers; p++) begin
      if (written_rate[p] != RateOne || m_level[p] != 0) begin
        fail($sformatf("%s: peer %0d at rate %0d level %0d", what, p, written_rate[p], m_level[p]));
      end
    end
  endtask

  // One mark for each of the next visits of a peer
  task automatic cut_peer(int peer, int times);
    repeat (times) begin
      int start = take_cycle(peer, cycle + 8);
      forced_mark_cycle.push_back(start - 2);
      forced_mark_peer.push_back(peer);
      wait_cycle(start + 4);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------------

  // Cut, window, period and floor of one peer and of several
  task automatic test_aimd();
    int peer;
    int window_epochs;
    int period_epochs;
    int expected;
    int start;
    int raises_before;

    // One peer, marked in every visit: cuts spaced by the window, down to the floor
    peer = $urandom_range(NumPeers - 1, 0);
    cfg.shift = 4'($urandom_range(3, 1));
    cfg.window = cycles_t'($urandom_range(700, 1));
    cfg.period = cycles_t'($urandom_range(700, 1));
    cfg.step = rate_t'($urandom_range(64, 8));
    cfg.min_rate = rate_t'($urandom_range(100, 32));
    window_epochs = epochs_of(cfg.window);
    period_epochs = epochs_of(cfg.period);
    $display("aimd: peer %0d shift %0d window %0d (%0d epochs) period %0d (%0d epochs)", peer,
             cfg.shift, cfg.window, window_epochs, cfg.period, period_epochs);

    focus_peer = peer;
    wait_cycle(take_cycle(peer, cycle + 3) + 4);
    expected = RateOne - (RateOne >> cfg.shift);
    check_rate(peer, expected < cfg.min_rate ? cfg.min_rate : expected, "first cut");
    run_cycles(Epoch * window_epochs * 40);
    check_rate(peer, cfg.min_rate, "floor");
    if (cuts[peer] < 2 || cut_spacing_min[peer] != (window_epochs < 1 ? 1 : window_epochs)) begin
      fail($sformatf("%0d cuts at least %0d visits apart, window %0d epochs", cuts[peer],
                     cut_spacing_min[peer], window_epochs));
    end
    for (int p = 0; p < NumPeers; p++) begin
      if (p != peer && written_rate[p] != RateOne) fail($sformatf("unmarked peer %0d cut", p));
    end

    // Quiet: one step per period, up to full rate
    focus_peer = -1;
    raises_before = raises[peer];
    run_cycles(Epoch * (period_epochs * ((RateOne - cfg.min_rate) / cfg.step + 2) + 2));
    check_rate(peer, RateOne, "recovery");
    if (raises[peer] - raises_before != (RateOne - cfg.min_rate + cfg.step - 1) / cfg.step) begin
      fail($sformatf("%0d raises from the floor", raises[peer] - raises_before));
    end

    // Marks that arrive in the take cycle stay for the next visit. The tracker's response takes
    // one cycle into the controller's register, so a response in t - 1 arrives in t.
    cfg.window = '0;
    cfg.period = '1;
    cfg.shift = 4'd1;
    quiet();
    run_cycles(2);
    start = take_cycle(peer, cycle + 8);
    forced_mark_cycle.push_back(start - 1);
    forced_mark_peer.push_back(peer);
    wait_cycle(start + 4);
    check_rate(peer, RateOne, "mark in the take cycle, this visit");
    wait_cycle(start + Epoch + 4);
    check_rate(peer, RateOne / 2, "mark in the take cycle, next visit");
    start = take_cycle(peer, cycle + 8);
    forced_mark_cycle.push_back(start - 2);
    forced_mark_peer.push_back(peer);
    wait_cycle(start + 4);
    check_rate(peer, RateOne / 4 < cfg.min_rate ? cfg.min_rate : RateOne / 4,
               "mark before the take cycle");

    // Several peers at random mark rates
    cfg.window = cycles_t'($urandom_range(300, 0));
    cfg.period = cycles_t'($urandom_range(600, 0));
    cfg.shift = 4'($urandom_range(4, 1));
    rsp_percent = 60;
    for (int p = 0; p < NumPeers; p++) begin
      mark_percent[p] = ($urandom_range(2, 0) == 0) ? 0 : $urandom_range(30, 1);
    end
    grant_percent = 50;
    grant_bytes_max = 256;
    run_cycles(40000);
    for (int p = 0; p < NumPeers; p++) begin
      if (mark_percent[p] == 0 && written_rate[p] != RateOne) begin
        fail($sformatf("unmarked peer %0d at rate %0d", p, written_rate[p]));
      end
    end

    // Per peer to off and back within one epoch, and to per class and back. In the last two
    // rounds the other mode lasts one epoch, after which every peer must be at full rate.
    grant_percent = 100;
    grant_bytes_max = 1023;
    for (int round = 0; round < 6; round++) begin
      int away = (round >= 4) ? Epoch : $urandom_range(Epoch - 1, 1);
      for (int i = 0; i < 4000 && limited == '0; i++) run_cycles(1);
      if (limited == '0) fail("no peer limited before per-peer mode is left");
      set_mode(round[0] ? CcClass : CcOff);
      run_cycles(1);
      if (limited != '0) fail("limits stay on after per-peer mode is left");
      run_cycles(away - 1);
      if (round >= 4) check_all_full("one epoch after per-peer mode was left");
      set_mode(CcPeer);
      for (int i = 0; i < Epoch + 1; i++) begin
        run_cycles(1);
        if (limited != '0) fail("a limit during the first epoch");
      end
      run_cycles(3);
      check_all_full("after the first epoch");
      run_cycles(5000);
    end
    if (class_rate != {NumClasses{rate_t'(RateOne)}}) fail("class rates cut by marks in per-peer mode");
    quiet();
  endtask

  // WINDOW and PERIOD at 0xFFFF, clamped to 1,023 epochs
  task automatic test_long_window();
    int peer = $urandom_range(NumPeers - 1, 0);
    int start;
    int cuts_before;
    quiet();
    set_mode(CcOff);
    run_cycles(2);
    set_mode(CcPeer);
    run_cycles(Epoch + 4);
    check_all_full("long window start");
    cfg.window = '1;
    cfg.period = '1;
    cfg.shift = 4'd1;
    cuts_before = cuts[peer];
    start = take_cycle(peer, cycle + 8);
    forced_mark_cycle.push_back(start - 2);
    forced_mark_peer.push_back(peer);
    wait_cycle(start + 4);
    check_rate(peer, RateOne / 2, "first cut, long window");
    // Marks in every visit hold the peer for 1,023 epochs, then cut it again. Without the clamp
    // the window would be 1,024 epochs, which the saturated age never reaches.
    focus_peer = peer;
    run_cycles(Epoch * (AgeMax - 4));
    check_rate(peer, RateOne / 2, "inside a long window");
    run_cycles(Epoch * 6);
    check_rate(peer, RateOne / 4, "after a long window");
    if (cuts[peer] - cuts_before != 2) fail($sformatf("%0d cuts in a long window", cuts[peer] - cuts_before));
    // No marks: one raise after 1,023 epochs
    quiet();
    run_cycles(Epoch * (AgeMax - 4));
    check_rate(peer, RateOne / 4, "inside a long period");
    run_cycles(Epoch * 6);
    check_rate(peer, RateOne / 4 + cfg.step, "after a long period");
  endtask

  // Fill per epoch at every width, charges in units of 16 bytes, cap, floor and flags
  task automatic test_bucket();
    int peers[4];
    int rates[4];
    int peer;
    int level;
    int start;

    cfg.window = '0;
    cfg.period = '1;
    cfg.shift = 4'd1;
    cfg.min_rate = rate_t'(16);
    cfg.step = rate_t'(16);
    peers[0] = $urandom_range(15, 0);
    peers[1] = $urandom_range(31, 16);
    peers[2] = $urandom_range(47, 32);
    peers[3] = $urandom_range(63, 48);
    rates = '{512, 256, 128, 64};

    // Grants to a full-rate peer charge nothing
    grant_percent = 100;
    grant_bytes_max = 1023;
    run_cycles(Epoch * 2);
    for (int p = 0; p < NumPeers; p++) begin
      if (m_level[p] != 0 || limited[p]) fail($sformatf("full-rate peer %0d charged", p));
    end
    quiet();

    for (int i = 0; i < 4; i++) cut_peer(peers[i], i + 1);
    run_cycles(Epoch);
    for (int i = 0; i < 4; i++) check_rate(peers[i], rates[i], "bucket set-up");

    // Fill per epoch at each width, counted from an empty bucket, against n * rate * bytes per
    // cycle / 65,536 units with 8 fraction bits carried
    foreach (BytesPerCycle[w]) begin
      width = link_width_e'(w);
      run_cycles(Epoch * 2);
      for (int i = 0; i < 4; i++) begin
        int per_epoch = rates[i] * BytesPerCycle[w] / 256;
        int start_level;
        int residue;
        int expected;
        // Drive the level to the floor between two visits, then count the fill of the next two
        wait_cycle(take_cycle(peers[i], cycle + 1) + 4);
        repeat (12) begin
          forced_grant_cycle.push_back(cycle + 1);
          forced_grant_peer.push_back(peers[i]);
          forced_grant_bytes.push_back(1023);
          run_cycles(1);
        end
        run_cycles(2);
        if (m_level[peers[i]] != LevelMin || u_cc.u_peer.level_q[peers[i]] !== 9'(LevelMin)) begin
          fail($sformatf("peer %0d at %0d after heavy charges, floor %0d", peers[i],
                         m_level[peers[i]], LevelMin));
        end
        wait_cycle(take_cycle(peers[i], cycle + 1) + 4);
        start_level = m_level[peers[i]];
        residue = m_entry[peers[i]].residue;
        run_cycles(Epoch * 2);
        expected = (2 * per_epoch + residue) / 256;
        if (m_level[peers[i]] - start_level != expected ||
            u_cc.u_peer.level_q[peers[i]] !== 9'(start_level + expected)) begin
          fail($sformatf("width %0d rate %0d: fill %0d in two epochs, expected %0d", w, rates[i],
                         m_level[peers[i]] - start_level, expected));
        end
      end
    end

    // Charges round up to 16 bytes
    width = WidthX4;
    peer = peers[0];
    run_cycles(Epoch * 4);
    begin
      int sizes[8] = '{1, 15, 16, 17, 64, 255, 256, 1023};
      foreach (sizes[k]) begin
        // Between two visits of the peer, away from the cap
        start = take_cycle(peer, cycle + 8) + 8;
        wait_cycle(start);
        level = m_level[peer];
        forced_grant_cycle.push_back(cycle + 1);
        forced_grant_peer.push_back(peer);
        forced_grant_bytes.push_back(sizes[k]);
        run_cycles(4);
        if (level - m_level[peer] != (sizes[k] + 15) / 16 && m_level[peer] != LevelMin) begin
          fail($sformatf("%0d bytes charged %0d units", sizes[k], level - m_level[peer]));
        end
      end
    end

    // Cap at 255 units without charges
    quiet();
    run_cycles(Epoch * 50);
    for (int i = 0; i < 4; i++) begin
      if (m_level[peers[i]] != LevelMax) fail($sformatf("peer %0d under the cap", peers[i]));
    end

    // Limited two cycles after the status that takes the level below zero
    peer = peers[3];
    start = take_cycle(peer, cycle + 8) + 8;
    wait_cycle(start);
    for (int k = 0; k < 4; k++) begin
      forced_grant_cycle.push_back(cycle + 1 + k);
      forced_grant_peer.push_back(peer);
      forced_grant_bytes.push_back(1023);
    end
    run_cycles(5);
    if (limited[peer] || m_level[peers[3]] != LevelMax - 3 * 64) fail("limited too early");
    run_cycles(1);
    if (!limited[peer]) fail("not limited two cycles after the charge");
    if (limited & ~(64'(1) << peer)) fail("another peer limited");

    // Random traffic at every width, with width changes inside an epoch
    rsp_percent = 30;
    for (int p = 0; p < NumPeers; p++) mark_percent[p] = $urandom_range(3, 0);
    cfg.period = cycles_t'($urandom_range(2000, 200));
    grant_percent = 70;
    grant_bytes_max = 300;
    for (int round = 0; round < 12; round++) begin
      run_cycles($urandom_range(3000, 100));
      width = link_width_e'($urandom_range(2, 0));
      // Every peer has filled at the new width one epoch and three cycles later
      run_cycles(Epoch + 3);
      for (int p = 0; p < NumPeers; p++) begin
        if (visit_width[p] != int'(width)) fail($sformatf("peer %0d still at the old width", p));
      end
    end
    quiet();
  endtask

  // Register window under marks and charges
  task automatic test_window();
    int changes = 0;
    int held = 0;
    cfg.window = cycles_t'(64);
    cfg.period = cycles_t'(512);
    cfg.shift = 4'd2;
    rsp_percent = 50;
    for (int p = 0; p < NumPeers; p++) mark_percent[p] = $urandom_range(20, 0);
    grant_percent = 60;
    grant_bytes_max = 256;
    for (int round = 0; round < 600; round++) begin
      int wait_for = ($urandom_range(3, 0) == 0) ? $urandom_range(5, 1) : $urandom_range(140, 60);
      cfg.peer_index = peer_t'($urandom_range(NumPeers - 1, 0));
      changes++;
      run_cycles(1);
      if (wait_for >= 67) begin
        run_cycles(66);
        held++;
        if (!status.peer_rate_valid) fail("no valid rate 67 cycles after an index write");
        if (status.peer_rate !== rate_t'(visit_rate[cfg.peer_index])) begin
          fail($sformatf("window %0d, peer %0d at %0d", status.peer_rate, cfg.peer_index,
                         visit_rate[cfg.peer_index]));
        end
        run_cycles(wait_for - 67);
      end else begin
        run_cycles(wait_for - 1);
      end
      if (round == 300) set_mode(CcOff);
      if (round == 350) set_mode(CcPeer);
    end
    $display("window: %0d index writes, %0d held", changes, held);
    quiet();
  endtask

  // With MIN_RATE above full rate every rate is held at MIN_RATE, no bucket is active and no peer
  // is limited. The rates come down to full once MIN_RATE is lowered again.
  task automatic test_high_floor();
    int floor;
    int limited_before;
    floor = $urandom_range(2047, RateOne + 1);
    cfg.window = cycles_t'($urandom_range(300, 0));
    cfg.period = cycles_t'($urandom_range(600, 64));
    cfg.shift = 4'($urandom_range(4, 1));
    $display("high_floor: MIN_RATE %0d period %0d", floor, cfg.period);

    // Cut some peers first, so the floor has rates below it to raise
    rsp_percent = 60;
    for (int p = 0; p < NumPeers; p++) mark_percent[p] = $urandom_range(30, 0);
    grant_percent = 70;
    grant_bytes_max = 512;
    run_cycles(8000);

    cfg.min_rate = rate_t'(floor);
    run_cycles(Epoch + 4);
    limited_before = limited_cycles;
    for (int round = 0; round < 40; round++) begin
      cfg.peer_index = peer_t'($urandom_range(NumPeers - 1, 0));
      run_cycles(Epoch + 4);
      for (int p = 0; p < NumPeers; p++) begin
        check_rate(p, floor, "MIN_RATE above full rate");
        if (m_active[p] || m_level[p] != 0) fail($sformatf("peer %0d active above full rate", p));
      end
      if (!status.peer_rate_valid || status.peer_rate !== rate_t'(floor)) begin
        fail($sformatf("CC_PEER_RATE %0d valid %b for peer %0d, MIN_RATE %0d", status.peer_rate,
                       status.peer_rate_valid, cfg.peer_index, floor));
      end
    end
    if (limited_cycles != limited_before) fail("a peer limited with MIN_RATE above full rate");

    // Back to the reset floor once the last marks are taken. With STEP at full rate one raise
    // takes every peer from MIN_RATE to full rate within a period.
    quiet();
    run_cycles(Epoch * 2);
    for (int p = 0; p < NumPeers; p++) check_rate(p, floor, "MIN_RATE above full rate, no marks");
    cfg.min_rate = rate_t'(64);
    cfg.step = rate_t'(RateOne);
    grant_percent = 70;
    run_cycles(Epoch * (epochs_of(cfg.period) + 3));
    check_all_full("MIN_RATE lowered again");
    cfg.step = rate_t'(16);
    quiet();
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "aimd";
    errors = 0;
    started = 0;
    cycle = -1;
    total_cuts = 0;
    total_raises = 0;
    total_ignored = 0;
    total_charges = 0;
    limited_cycles = 0;
    class_marks_seen = 0;
    for (int p = 0; p < NumPeers; p++) begin
      mark_percent[p] = 0;
      grant_peer_mask_percent[p] = 100;
    end
    focus_peer = -1;
    rsp_percent = 0;
    grant_percent = 0;
    grant_bytes_max = 64;
    rsp_valid = 1'b0;
    rsp_cls = '0;
    rsp_peer = '0;
    rsp_mark = 1'b0;
    grant = '0;
    width = WidthX4;
    cfg = '0;
    cfg.mode = CcOff;
    cfg.shift = 4'd1;
    cfg.window = cycles_t'(256);
    cfg.period = cycles_t'(1024);
    cfg.step = rate_t'(16);
    cfg.min_rate = rate_t'(64);
    model_reset();

    rst_n = 1'b0;
    #1;
    if (test_name == "aimd") scramble_entries();
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;
    cycle = 0;
    started = 1;

    // MODE is written in the first cycle after reset, or a little later
    run_cycles($urandom_range(2, 0));
    set_mode(CcPeer);
    run_cycles(Epoch + 4);
    if (test_name == "aimd") check_all_full("after the first epoch from reset");

    case (test_name)
      "aimd": begin
        test_aimd();
        test_long_window();
        $display("aimd: %0d cuts, %0d raises, %0d marks inside a window, %0d limited peer cycles",
                 total_cuts, total_raises, total_ignored, limited_cycles);
        if (total_cuts == 0 || total_raises == 0 || total_ignored == 0) fail("a rule never ran");
      end
      "bucket": begin
        test_bucket();
        $display("bucket: %0d charges, %0d limited peer cycles, %0d deep", total_charges,
                 limited_cycles, deep_cycles);
        if (total_charges == 0 || limited_cycles == 0 || deep_cycles == 0) begin
          fail("no charge, no limit or no deep level");
        end
      end
      "window": begin
        test_window();
      end
      "high_floor": begin
        test_high_floor();
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (class_marks_seen == 0 && test_name != "bucket") fail("no marked response counted");

    run_cycles(10);
    $display("tb_cc_peer %s: %0d errors", test_name, errors);
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
