// Per-ID deferral state of the request queue against a model of its buckets and bits

module tb_rq_ids;
  import tl_pkg::*;

  localparam int unsigned NumHashes = 4;
  localparam int unsigned NumFolds = 16;
  localparam int unsigned CountMax = RqEntries;
  localparam int unsigned CoverMin = 20;

  logic clk;
  logic rst_n;

  logic defer;
  port_t defer_port;
  dir_e defer_dir;
  axi_id_t defer_id;
  defer_list_t defer_list;
  logic ret;
  port_t return_port;
  dir_e return_dir;
  axi_id_t return_id;
  port_t choose_port;
  dir_e choose_dir;
  axi_id_t choose_id;
  logic choose_held;
  defer_list_t choose_list;
  rq_head_t [NumClasses-1:0][1:0] offer;
  rq_head_t [NumClasses-1:0][1:0] offer_next;
  logic [NumDeferLists-1:0] list_drains;
  logic [NumPortLists-1:0] port_stuck;
  logic [NumPeers-1:0] peer_limited;
  head_flags_t [NumClasses-1:0][1:0] flags;
  head_flags_t [NumClasses-1:0][1:0] flags_next;
  logic any_deferred;

  tl_req_queue_ids u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .defer_i       (defer),
      .defer_port_i  (defer_port),
      .defer_dir_i   (defer_dir),
      .defer_id_i    (defer_id),
      .defer_list_i  (defer_list),
      .return_i      (ret),
      .return_port_i (return_port),
      .return_dir_i  (return_dir),
      .return_id_i   (return_id),
      .choose_port_i (choose_port),
      .choose_dir_i  (choose_dir),
      .choose_id_i   (choose_id),
      .choose_held_o (choose_held),
      .choose_list_o (choose_list),
      .offer_i       (offer),
      .offer_next_i  (offer_next),
      .list_drains_i (list_drains),
      .port_stuck_i  (port_stuck),
      .peer_limited_i(peer_limited),
      .flags_o       (flags),
      .flags_next_o  (flags_next),
      .any_deferred_o(any_deferred)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------------------------

  int unsigned cycle;
  int unsigned errors;

  int count[NumPorts][2][NumHashes];
  int list_of[NumPorts][2][NumHashes];
  bit id_bit[NumPorts][2][NumFolds];
  axi_id_t queued[NumPorts][2][NumHashes][$];

  head_flags_t [NumClasses-1:0][1:0] expect_flags;
  head_flags_t [NumClasses-1:0][1:0] expect_flags_next;

  // Coverage
  int unsigned seen_waits;
  int unsigned seen_deferred;
  int unsigned seen_limited;
  int unsigned seen_stuck;
  int unsigned seen_net;
  int unsigned seen_emptied;
  int unsigned seen_full;
  int unsigned seen_choose_new;
  int unsigned seen_choose_emptied;
  int unsigned seen_bit_new;
  int unsigned seen_bit_cleared;
  int unsigned seen_list_new;

  function automatic int fold_of(axi_id_t id);
    return int'(id[3:0]) ^ int'(id[7:4]);
  endfunction

  function automatic int hash_of(axi_id_t id);
    int fold = fold_of(id);
    return (fold % 4) ^ (fold / 4);
  endfunction

  function automatic void model_reset();
    foreach (count[p, d, h]) begin
      count[p][d][h] = 0;
      list_of[p][d][h] = 0;
      queued[p][d][h].delete();
    end
    foreach (id_bit[p, d, f]) id_bit[p][d][f] = 1'b0;
    expect_flags = '0;
    expect_flags_next = '0;
  endfunction

  // A deferral and a return of one bucket in one cycle leave its count and bits alone
  function automatic void model_events();
    if (defer) begin
      count[defer_port][defer_dir][hash_of(defer_id)]++;
      list_of[defer_port][defer_dir][hash_of(defer_id)] = int'(defer_list);
      id_bit[defer_port][defer_dir][fold_of(defer_id)] = 1'b1;
      queued[defer_port][defer_dir][hash_of(defer_id)].push_back(defer_id);
      if (count[defer_port][defer_dir][hash_of(defer_id)] == CountMax) seen_full++;
    end
    if (ret) begin
      int hash = hash_of(return_id);
      void'(queued[return_port][return_dir][hash].pop_front());
      count[return_port][return_dir][hash]--;
      if (count[return_port][return_dir][hash] == 0) begin
        for (int fold = 0; fold < NumFolds; fold++) begin
          if (((fold % 4) ^ (fold / 4)) == hash) id_bit[return_port][return_dir][fold] = 1'b0;
        end
      end
    end
  endfunction

  function automatic head_flags_t model_flags(rq_head_t head, int dir);
    head_flags_t result = '0;
    bit set;
    bit drains;
    if (!head.valid) return result;
    set = id_bit[head.port][dir][fold_of(head.id)];
    drains = list_drains[list_of[head.port][dir][hash_of(head.id)]];
    result.peer_limited = peer_limited[head.peer];
    result.id_waits = set && drains && !port_stuck[2*head.port+dir];
    result.id_deferred = set && !result.id_waits;
    if (set && drains && port_stuck[2*head.port+dir]) seen_stuck++;
    return result;
  endfunction

  function automatic void check_flags();
    for (int cls = 0; cls < NumClasses; cls++) begin
      for (int dir = 0; dir < 2; dir++) begin
        if (flags[cls][dir] !== expect_flags[cls][dir]) begin
          $error("cycle %0d: flags of class %0d dir %0d are %b, expected %b", cycle, cls, dir,
                 flags[cls][dir], expect_flags[cls][dir]);
          errors++;
        end
        if (flags_next[cls][dir] !== expect_flags_next[cls][dir]) begin
          $error("cycle %0d: next flags of class %0d dir %0d are %b, expected %b", cycle, cls,
                 dir, flags_next[cls][dir], expect_flags_next[cls][dir]);
          errors++;
        end
        seen_waits += flags[cls][dir].id_waits + flags_next[cls][dir].id_waits;
        seen_deferred += flags[cls][dir].id_deferred + flags_next[cls][dir].id_deferred;
        seen_limited += flags[cls][dir].peer_limited + flags_next[cls][dir].peer_limited;
      end
    end
  endfunction

  function automatic void check_outputs();
    bit any = 1'b0;
    int hash = hash_of(choose_id);
    int level;
    int list;
    foreach (count[p, d, h]) any |= count[p][d][h] != 0;
    if (any_deferred !== any) begin
      $error("cycle %0d: any_deferred_o is %b, expected %b", cycle, any_deferred, any);
      errors++;
    end

    // The choice sees this cycle's events
    model_events();
    level = count[choose_port][choose_dir][hash];
    list = list_of[choose_port][choose_dir][hash];
    if (choose_held !== (level != 0)) begin
      $error("cycle %0d: choose_held_o is %b for port %0d dir %0d ID %0h, count %0d", cycle,
             choose_held, choose_port, choose_dir, choose_id, level);
      errors++;
    end else if (choose_held && choose_list !== defer_list_t'(list)) begin
      $error("cycle %0d: choose_list_o is %0d, expected %0d", cycle, choose_list, list);
      errors++;
    end

    for (int cls = 0; cls < NumClasses; cls++) begin
      for (int dir = 0; dir < 2; dir++) begin
        expect_flags[cls][dir] = model_flags(offer[cls][dir], dir);
        expect_flags_next[cls][dir] = model_flags(offer_next[cls][dir], dir);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------------------------

  int defer_percent;
  int return_percent;
  int net_percent;
  int wide_id_percent;
  int queued_id_percent;
  int drain_percent;
  int stuck_percent;
  int valid_percent;
  int port_span;
  int id_span;
  int fill_port;
  int fill_dir;
  int fill_hash;
  bit filling;

  function automatic axi_id_t random_id();
    if ($urandom_range(99) < wide_id_percent) return axi_id_t'($urandom());
    return axi_id_t'($urandom_range(id_span - 1));
  endfunction

  // An ID with the given bucket, for a return
  function automatic axi_id_t id_of_bucket(int port, int dir, int hash);
    if (queued[port][dir][hash].size() != 0) return queued[port][dir][hash][0];
    return axi_id_t'(hash);
  endfunction

  // A head for list direction dir, often one whose ID has requests deferred
  function automatic rq_head_t random_head(int dir);
    logic [$bits(rq_head_t)-1:0] bits = {$urandom(), $urandom()};
    rq_head_t head = rq_head_t'(bits);
    head.valid = $urandom_range(99) < valid_percent;
    head.port = port_t'($urandom_range(port_span - 1));
    head.id = random_id();
    if ($urandom_range(99) < queued_id_percent) begin
      int port = $urandom_range(NumPorts - 1);
      int hash = $urandom_range(NumHashes - 1);
      if (queued[port][dir][hash].size() != 0) begin
        head.port = port_t'(port);
        head.id = queued[port][dir][hash][$urandom_range(queued[port][dir][hash].size() - 1)];
      end
    end
    if (defer && defer_dir == dir_e'(dir) && $urandom_range(99) < 10) begin
      head.port = defer_port;
      head.id = defer_id;
    end
    if (ret && return_dir == dir_e'(dir) && $urandom_range(99) < 10) begin
      head.port = return_port;
      head.id = return_id;
    end
    return head;
  endfunction

  function automatic void drive();
    int port;
    int dir;
    int hash;
    int level;

    // Return of a random bucket that holds something
    ret = 1'b0;
    return_port = port_t'($urandom());
    return_dir = dir_e'($urandom_range(1));
    return_id = axi_id_t'($urandom());
    if ($urandom_range(99) < return_percent) begin
      for (int tries = 0; tries < 8 && !ret; tries++) begin
        port = $urandom_range(NumPorts - 1);
        dir = $urandom_range(1);
        hash = $urandom_range(NumHashes - 1);
        if (filling && $urandom_range(99) < 50) begin
          port = fill_port;
          dir = fill_dir;
          hash = fill_hash;
        end
        if (count[port][dir][hash] != 0) begin
          ret = 1'b1;
          return_port = port_t'(port);
          return_dir = dir_e'(dir);
          return_id = id_of_bucket(port, dir, hash);
        end
      end
    end

    // Deferral, sometimes to the returning bucket
    defer = 1'b0;
    defer_port = port_t'($urandom_range(port_span - 1));
    defer_dir = dir_e'($urandom_range(1));
    defer_id = random_id();
    defer_list = defer_list_t'($urandom_range(NumDeferLists - 1));
    if (filling) begin
      defer_port = port_t'(fill_port);
      defer_dir = dir_e'(fill_dir);
      while (hash_of(defer_id) != fill_hash) defer_id = random_id();
    end else if (ret && $urandom_range(99) < net_percent) begin
      defer_port = return_port;
      defer_dir = return_dir;
      defer_id = queued[return_port][return_dir][hash_of(return_id)]
          [$urandom_range(queued[return_port][return_dir][hash_of(return_id)].size() - 1)];
    end
    if ($urandom_range(99) < defer_percent) begin
      hash = hash_of(defer_id);
      level = count[defer_port][defer_dir][hash];
      if (ret && return_port == defer_port && return_dir == defer_dir
          && hash_of(return_id) == hash) begin
        defer = 1'b1;
        seen_net++;
      end else begin
        defer = level < CountMax;
      end
    end

    // Coverage of the forwarded events
    if (ret && count[return_port][return_dir][hash_of(return_id)] == 1 &&
        !(defer && defer_port == return_port && defer_dir == return_dir &&
          hash_of(defer_id) == hash_of(return_id)))
      seen_emptied++;

    // Rule 1 lookup, often of a bucket that changes in this cycle
    choose_port = port_t'($urandom_range(port_span - 1));
    choose_dir = dir_e'($urandom_range(1));
    choose_id = random_id();
    case ($urandom_range(3))
      0: if (defer) begin
        choose_port = defer_port;
        choose_dir = defer_dir;
        choose_id = defer_id ^ axi_id_t'($urandom_range(1) ? 8'h00 : 8'h55);
      end
      1: if (ret) begin
        choose_port = return_port;
        choose_dir = return_dir;
        choose_id = return_id;
      end
      default: ;
    endcase
    hash = hash_of(choose_id);
    if (defer && defer_port == choose_port && defer_dir == choose_dir && hash_of(defer_id) == hash
        && count[choose_port][choose_dir][hash] == 0)
      seen_choose_new++;
    if (ret && return_port == choose_port && return_dir == choose_dir &&
        hash_of(return_id) == hash && count[choose_port][choose_dir][hash] == 1 &&
        !(defer && defer_port == choose_port && defer_dir == choose_dir &&
          hash_of(defer_id) == hash))
      seen_choose_emptied++;

    // Block-wide inputs
    for (int list = 0; list < NumDeferLists; list++) begin
      list_drains[list] = $urandom_range(99) < drain_percent;
    end
    for (int list = 0; list < NumPortLists; list++) begin
      port_stuck[list] = $urandom_range(99) < stuck_percent;
    end
    peer_limited = {$urandom(), $urandom()};

    // Offered heads
    for (int cls = 0; cls < NumClasses; cls++) begin
      for (int d = 0; d < 2; d++) begin
        offer[cls][d] = random_head(d);
        offer_next[cls][d] = random_head(d);
      end
    end
    cover_offers();
  endfunction

  // Heads whose bit or bucket list changes in this cycle
  function automatic void cover_offers();
    for (int cls = 0; cls < NumClasses; cls++) begin
      for (int d = 0; d < 2; d++) begin
        rq_head_t head = offer[cls][d];
        int fold = fold_of(head.id);
        int hash = hash_of(head.id);
        if (!head.valid) continue;
        if (defer && defer_port == head.port && defer_dir == dir_e'(d)) begin
          if (fold_of(defer_id) == fold && !id_bit[head.port][d][fold]) seen_bit_new++;
          if (hash_of(defer_id) == hash && id_bit[head.port][d][fold] &&
              list_drains[defer_list] != list_drains[list_of[head.port][d][hash]])
            seen_list_new++;
        end
        if (ret && return_port == head.port && return_dir == dir_e'(d) &&
            hash_of(return_id) == hash && count[head.port][d][hash] == 1 &&
            id_bit[head.port][d][fold] && !defer)
          seen_bit_cleared++;
      end
    end
  endfunction

  function automatic void set_phase(int phase);
    filling = 1'b0;
    port_span = NumPorts;
    id_span = 16;
    wide_id_percent = 20;
    queued_id_percent = 40;
    net_percent = 10;
    drain_percent = 50;
    stuck_percent = 20;
    valid_percent = 80;
    case (phase % 4)
      0: begin
        defer_percent = 50;
        return_percent = 30;
      end
      1: begin
        defer_percent = 30;
        return_percent = 60;
      end
      2: begin
        defer_percent = 40;
        return_percent = 40;
        port_span = 1;
        id_span = 8;
        net_percent = 40;
        queued_id_percent = 70;
      end
      default: begin
        defer_percent = 20;
        return_percent = 90;
        drain_percent = 80;
        stuck_percent = 5;
      end
    endcase
  endfunction

  task automatic step();
    @(negedge clk);
    cycle++;
    check_flags();
    drive();
    #1;
    check_outputs();
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    defer = 1'b0;
    ret = 1'b0;
    offer = '0;
    offer_next = '0;
    model_reset();
    repeat (2) @(negedge clk);
    if (any_deferred !== 1'b0 || flags !== '0 || flags_next !== '0) begin
      $error("cycle %0d: state not cleared by reset", cycle);
      errors++;
    end
    rst_n = 1'b1;
  endtask

  // Fill one bucket to the header count and empty it again
  task automatic fill_bucket();
    fill_port = $urandom_range(NumPorts - 1);
    fill_dir = $urandom_range(1);
    fill_hash = $urandom_range(NumHashes - 1);
    set_phase(0);
    filling = 1'b1;
    defer_percent = 100;
    return_percent = 0;
    while (count[fill_port][fill_dir][fill_hash] < CountMax) step();
    return_percent = 100;
    defer_percent = 30;
    repeat (20) step();
    defer_percent = 0;
    while (count[fill_port][fill_dir][fill_hash] != 0) step();
    filling = 1'b0;
  endtask

  int unsigned seed;
  int unsigned phase_cycles;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("CYCLES=%d", phase_cycles)) phase_cycles = 4000;
    cycle = 0;
    errors = 0;
    defer = 1'b0;
    ret = 1'b0;
    offer = '0;
    offer_next = '0;
    list_drains = '0;
    port_stuck = '0;
    peer_limited = '0;
    choose_port = '0;
    choose_dir = DirRead;
    choose_id = '0;
    model_reset();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int phase = 0; phase < 8; phase++) begin
      set_phase(phase);
      repeat (phase_cycles) step();
    end
    fill_bucket();

    // Reset with requests deferred, then run on
    set_phase(0);
    repeat (500) step();
    apply_reset();
    for (int phase = 0; phase < 4; phase++) begin
      set_phase(phase);
      repeat (phase_cycles / 2) step();
    end
    step();

    $display("coverage: waits %0d deferred %0d limited %0d stuck %0d net %0d emptied %0d",
             seen_waits, seen_deferred, seen_limited, seen_stuck, seen_net, seen_emptied);
    $display("coverage: full %0d choose_new %0d choose_emptied %0d bit_new %0d",
             seen_full, seen_choose_new, seen_choose_emptied, seen_bit_new);
    $display("coverage: bit_cleared %0d list_new %0d", seen_bit_cleared, seen_list_new);
    if (seen_waits < CoverMin || seen_deferred < CoverMin || seen_limited < CoverMin ||
        seen_stuck < CoverMin || seen_net < CoverMin || seen_emptied < CoverMin ||
        seen_full < 1 || seen_choose_new < CoverMin || seen_choose_emptied < CoverMin ||
        seen_bit_new < CoverMin || seen_bit_cleared < CoverMin || seen_list_new < CoverMin) begin
      $display("coverage goal missed");
      errors++;
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
