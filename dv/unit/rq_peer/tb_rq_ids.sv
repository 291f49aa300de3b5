// Per-ID rows of the request queue against a model of their deferred requests

module tb_rq_ids;
  import tl_pkg::*;

  localparam int unsigned NumFolds = 16;
  localparam int unsigned NumRows = NumPorts * 2 * NumFolds;
  localparam int unsigned ReturnDelayMin = 3;
  localparam int unsigned CoverMin = 20;

  logic clk;
  logic rst_n;

  logic defer;
  port_t defer_port;
  dir_e defer_dir;
  axi_id_t defer_id;
  defer_list_t defer_list;
  rq_entry_t defer_entry;
  logic ret;
  port_t return_port;
  dir_e return_dir;
  axi_id_t return_id;
  rq_entry_t return_entry;
  port_t choose_port;
  dir_e choose_dir;
  axi_id_t choose_id;
  logic choose_held;
  defer_list_t choose_list;
  rq_head_t [NumClasses-1:0][1:0] offer;
  rq_head_t [NumClasses-1:0][1:0] offer_next;
  logic [NumDeferLists-1:0] list_drains;
  logic [NumPortLists-1:0] port_pass;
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
      .defer_entry_i (defer_entry),
      .return_i      (ret),
      .return_port_i (return_port),
      .return_dir_i  (return_dir),
      .return_id_i   (return_id),
      .return_entry_i(return_entry),
      .choose_port_i (choose_port),
      .choose_dir_i  (choose_dir),
      .choose_id_i   (choose_id),
      .choose_held_o (choose_held),
      .choose_list_o (choose_list),
      .offer_i       (offer),
      .offer_next_i  (offer_next),
      .list_drains_i (list_drains),
      .port_pass_i   (port_pass),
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

  typedef struct {
    rq_entry_t entry;
    axi_id_t id;
    int unsigned cycle;
  } deferred_t;

  int unsigned cycle;
  int unsigned errors;

  // Deferred requests of each row in deferral order, and the row's list
  deferred_t queued[NumRows][$];
  int list_of[NumRows];
  bit returned_before[NumRows];
  rq_entry_t free_entries[$];
  int unsigned entry_pool;

  // Last returned grant of a row's youngest request and last deferral, for the coverage of the
  // clear against deferrals next to it
  int last_youngest_return[NumRows];
  int last_defer[NumRows];
  int freed_at[RqEntries];
  int freed_row[RqEntries];

  head_flags_t [NumClasses-1:0][1:0] expect_flags;
  head_flags_t [NumClasses-1:0][1:0] expect_flags_next;

  // Coverage
  int unsigned seen_waits;
  int unsigned seen_deferred;
  int unsigned seen_limited;
  int unsigned seen_pass;
  int unsigned seen_pass_held;
  int unsigned seen_cleared;
  int unsigned seen_kept_by_defer[4];
  int unsigned seen_fold_pair;
  int unsigned seen_reused;
  int unsigned seen_choose_new;
  int unsigned seen_choose_stale;
  int unsigned seen_bit_new;
  int unsigned seen_list_new;

  function automatic int fold_of(axi_id_t id);
    return int'(id[3:0]) ^ int'(id[7:4]);
  endfunction

  function automatic int row_of(int port, int dir, axi_id_t id);
    return (port * 2 + dir) * NumFolds + fold_of(id);
  endfunction

  function automatic bit model_bit(int row);
    return queued[row].size() != 0 || returned_before[row];
  endfunction

  function automatic void model_reset();
    for (int row = 0; row < NumRows; row++) begin
      queued[row].delete();
      list_of[row] = 0;
      returned_before[row] = 1'b0;
      last_youngest_return[row] = -100;
      last_defer[row] = -100;
    end
    free_entries.delete();
    for (int e = 0; e < int'(entry_pool); e++) free_entries.push_back(rq_entry_t'(e));
    free_entries.shuffle();
    for (int e = 0; e < RqEntries; e++) begin
      freed_at[e] = -100;
      freed_row[e] = -1;
    end
    expect_flags = '0;
    expect_flags_next = '0;
  endfunction

  // Free entries below the pool size, for a phase with another pool
  function automatic void model_reset_pool();
    bit used[RqEntries];
    for (int row = 0; row < NumRows; row++) begin
      for (int k = 0; k < queued[row].size(); k++) used[queued[row][k].entry] = 1'b1;
    end
    free_entries.delete();
    for (int e = 0; e < int'(entry_pool); e++) begin
      if (!used[e]) free_entries.push_back(rq_entry_t'(e));
    end
  endfunction

  // The macro has no reset, so we fill it with random words before a reset, half of them entries
  // that the traffic will use
  function automatic void scramble_macro();
    for (int row = 0; row < NumRows; row++) begin
      logic [63:0] word = {$urandom(), $urandom()};
      if ($urandom_range(1)) word[RqEntryWidth-1:0] = RqEntryWidth'($urandom_range(entry_pool - 1));
      u_dut.u_youngest.g_macros.g_row[0].g_column[0].g_128x64.u_macro.storage_q[row] = word;
    end
  endfunction

  // Bits as the design holds them now
  function automatic void check_bits();
    for (int row = 0; row < NumRows; row++) begin
      if (u_dut.bits_q[row/(2*NumFolds)][(row/NumFolds)%2][row%NumFolds] !== model_bit(row)) begin
        $error("cycle %0d: bit of row %0d is %b, expected %b (%0d deferred, returned before %b)",
               cycle, row, u_dut.bits_q[row/(2*NumFolds)][(row/NumFolds)%2][row%NumFolds],
               model_bit(row), queued[row].size(), returned_before[row]);
        errors++;
      end
    end
  endfunction

  function automatic head_flags_t model_flags(rq_head_t head, int dir);
    head_flags_t result = '0;
    int row;
    bit set;
    bit drains;
    if (!head.valid) return result;
    row = row_of(head.port, dir, head.id);
    set = model_bit(row);
    drains = list_drains[list_of[row]];
    result.peer_limited = peer_limited[head.peer];
    result.id_waits = set && drains;
    result.id_deferred = set && !drains;
    result.port_pass = !set && port_pass[2 * head.port + dir];
    seen_pass_held += set && port_pass[2 * head.port + dir];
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
        seen_pass += flags[cls][dir].port_pass + flags_next[cls][dir].port_pass;
      end
    end
  endfunction

  // This cycle's deferral and returned grant
  function automatic void model_events();
    int defer_row = row_of(defer_port, defer_dir, defer_id);
    int return_row = row_of(return_port, return_dir, return_id);
    for (int row = 0; row < NumRows; row++) returned_before[row] = 1'b0;

    if (ret) begin
      deferred_t front = queued[return_row].pop_front();
      if (front.entry != return_entry) $fatal(1, "testbench returned out of order");
      returned_before[return_row] = 1'b1;
      freed_at[return_entry] = int'(cycle);
      freed_row[return_entry] = return_row;
      if (last_defer[return_row] == int'(cycle) - 1) seen_kept_by_defer[0]++;
      if (queued[return_row].size() == 0) begin
        last_youngest_return[return_row] = int'(cycle);
        if (!(defer && defer_row == return_row)) seen_cleared++;
      end
    end

    if (defer) begin
      int since = int'(cycle) - last_youngest_return[defer_row];
      if (since >= 0 && since <= 2) seen_kept_by_defer[since+1]++;
      if (ret && defer_row == return_row && defer_id != return_id) seen_fold_pair++;
      if (freed_row[defer_entry] >= 0 && freed_row[defer_entry] != defer_row &&
          int'(cycle) - freed_at[defer_entry] <= 4)
        seen_reused++;
      queued[defer_row].push_back('{entry: defer_entry, id: defer_id, cycle: cycle});
      list_of[defer_row] = int'(defer_list);
      last_defer[defer_row] = int'(cycle);
    end

    if (ret) free_entries.push_back(return_entry);
  endfunction

  function automatic void check_outputs();
    bit any = 1'b0;
    int row = row_of(choose_port, choose_dir, choose_id);
    bit held;
    int list;

    for (int r = 0; r < NumRows; r++) any |= model_bit(r);
    if (any_deferred !== any) begin
      $error("cycle %0d: any_deferred_o is %b, expected %b", cycle, any_deferred, any);
      errors++;
    end

    // The choice sees this cycle's deferral but not the clear
    held = model_bit(row);
    list = list_of[row];
    if (defer && row_of(defer_port, defer_dir, defer_id) == row) begin
      if (!held) seen_choose_new++;
      held = 1'b1;
      list = int'(defer_list);
    end
    if (returned_before[row] && queued[row].size() == 0) seen_choose_stale++;
    if (choose_held !== held) begin
      $error("cycle %0d: choose_held_o is %b for port %0d dir %0d ID %0h, expected %b", cycle,
             choose_held, choose_port, choose_dir, choose_id, held);
      errors++;
    end else if (choose_held && choose_list !== defer_list_t'(list)) begin
      $error("cycle %0d: choose_list_o is %0d, expected %0d", cycle, choose_list, list);
      errors++;
    end

    cover_offers();
    model_events();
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
  int same_row_percent;
  int wide_id_percent;
  int queued_id_percent;
  int drain_percent;
  int valid_percent;
  int port_span;
  int id_span;

  function automatic axi_id_t random_id();
    if ($urandom_range(99) < wide_id_percent) return axi_id_t'($urandom());
    return axi_id_t'($urandom_range(id_span - 1));
  endfunction

  // Another ID of the same folded row
  function automatic axi_id_t fold_partner(axi_id_t id);
    logic [3:0] high = 4'($urandom_range(15));
    return {high, high ^ 4'(fold_of(id))};
  endfunction

  // A head for list direction dir, often one whose row has requests deferred
  function automatic rq_head_t random_head(int dir);
    logic [$bits(rq_head_t)-1:0] bits = {$urandom(), $urandom()};
    rq_head_t head = rq_head_t'(bits);
    head.valid = $urandom_range(99) < valid_percent;
    head.port = port_t'($urandom_range(port_span - 1));
    head.id = random_id();
    if ($urandom_range(99) < queued_id_percent) begin
      int row = $urandom_range(NumRows - 1);
      if (queued[row].size() != 0 && (row / NumFolds) % 2 == dir) begin
        head.port = port_t'(row / (2 * NumFolds));
        head.id = queued[row][$urandom_range(queued[row].size() - 1)].id;
        if ($urandom_range(3) == 0) head.id = fold_partner(head.id);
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

  // A returned grant of a row whose front was appended long enough ago
  function automatic void pick_return();
    ret = 1'b0;
    return_port = port_t'($urandom());
    return_dir = dir_e'($urandom_range(1));
    return_id = axi_id_t'($urandom());
    return_entry = rq_entry_t'($urandom());
    if ($urandom_range(99) >= return_percent) return;
    for (int tries = 0; tries < 16 && !ret; tries++) begin
      int row = $urandom_range(NumRows - 1);
      if (queued[row].size() != 0 && queued[row][0].cycle + ReturnDelayMin <= cycle) begin
        ret = 1'b1;
        return_port = port_t'(row / (2 * NumFolds));
        return_dir = dir_e'((row / NumFolds) % 2);
        return_id = queued[row][0].id;
        return_entry = queued[row][0].entry;
      end
    end
  endfunction

  function automatic void pick_defer();
    defer = 1'b0;
    defer_port = port_t'($urandom_range(port_span - 1));
    defer_dir = dir_e'($urandom_range(1));
    defer_id = random_id();
    defer_list = defer_list_t'($urandom_range(NumDeferLists - 1));
    defer_entry = rq_entry_t'($urandom());
    if (ret && $urandom_range(99) < same_row_percent) begin
      defer_port = return_port;
      defer_dir = return_dir;
      defer_id = $urandom_range(1) ? return_id : fold_partner(return_id);
    end
    if ($urandom_range(99) < defer_percent && free_entries.size() != 0) begin
      defer = 1'b1;
      defer_entry = free_entries.pop_back();
    end
  endfunction

  function automatic void drive_inputs();
    // Rule 1 lookup, often of a row that changes in this cycle
    choose_port = port_t'($urandom_range(port_span - 1));
    choose_dir = dir_e'($urandom_range(1));
    choose_id = random_id();
    case ($urandom_range(3))
      0: if (defer) begin
        choose_port = defer_port;
        choose_dir = defer_dir;
        choose_id = $urandom_range(1) ? defer_id : fold_partner(defer_id);
      end
      1: begin
        for (int row = 0; row < NumRows; row++) begin
          if (returned_before[row]) begin
            choose_port = port_t'(row / (2 * NumFolds));
            choose_dir = dir_e'((row / NumFolds) % 2);
            choose_id = axi_id_t'(row % NumFolds);
          end
        end
      end
      2: if (ret) begin
        choose_port = return_port;
        choose_dir = return_dir;
        choose_id = return_id;
      end
      default: ;
    endcase

    // Block-wide inputs
    for (int list = 0; list < NumDeferLists; list++) begin
      list_drains[list] = $urandom_range(99) < drain_percent;
    end
    peer_limited = {$urandom(), $urandom()};
    port_pass = NumPortLists'($urandom());

    // Offered heads
    for (int cls = 0; cls < NumClasses; cls++) begin
      for (int d = 0; d < 2; d++) begin
        offer[cls][d] = random_head(d);
        offer_next[cls][d] = random_head(d);
      end
    end
  endfunction

  // Heads whose bit or list changes in this cycle
  function automatic void cover_offers();
    for (int cls = 0; cls < NumClasses; cls++) begin
      for (int d = 0; d < 2; d++) begin
        rq_head_t head = offer[cls][d];
        int row = row_of(head.port, d, head.id);
        if (!head.valid) continue;
        if (defer && row_of(defer_port, defer_dir, defer_id) == row) begin
          if (!model_bit(row)) seen_bit_new++;
          else if (list_drains[defer_list] != list_drains[list_of[row]]) seen_list_new++;
        end
      end
    end
  endfunction

  function automatic void set_phase(int phase);
    port_span = NumPorts;
    id_span = 16;
    wide_id_percent = 20;
    queued_id_percent = 40;
    same_row_percent = 10;
    drain_percent = 50;
    valid_percent = 80;
    entry_pool = RqEntries;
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
        return_percent = 50;
        port_span = 1;
        id_span = 8;
        same_row_percent = 40;
        queued_id_percent = 70;
      end
      default: begin
        defer_percent = 20;
        return_percent = 90;
        drain_percent = 80;
      end
    endcase
  endfunction

  // Few rows and few entries, so rows empty often, deferrals meet the clear, and entries come
  // back under other rows soon after their return
  function automatic void set_tight_phase();
    set_phase(2);
    defer_percent = 45;
    return_percent = 70;
    same_row_percent = 50;
    wide_id_percent = 50;
    id_span = 4;
  endfunction

  task automatic step();
    @(negedge clk);
    cycle++;
    check_flags();
    check_bits();
    pick_return();
    pick_defer();
    drive_inputs();
    #1;
    check_outputs();
  endtask

  task automatic idle(int cycles);
    int keep_defer = defer_percent;
    int keep_return = return_percent;
    defer_percent = 0;
    return_percent = 0;
    repeat (cycles) step();
    defer_percent = keep_defer;
    return_percent = keep_return;
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    defer = 1'b0;
    ret = 1'b0;
    offer = '0;
    offer_next = '0;
    scramble_macro();
    model_reset();
    repeat (2) @(negedge clk);
    if (any_deferred !== 1'b0 || flags !== '0 || flags_next !== '0) begin
      $error("cycle %0d: state not cleared by reset", cycle);
      errors++;
    end
    rst_n = 1'b1;
  endtask

  // Empty every row
  task automatic drain_all();
    bit any;
    int keep_defer = defer_percent;
    int keep_return = return_percent;
    defer_percent = 0;
    return_percent = 100;
    do begin
      step();
      any = 1'b0;
      for (int row = 0; row < NumRows; row++) any |= queued[row].size() != 0;
    end while (any);
    step();
    defer_percent = keep_defer;
    return_percent = keep_return;
  endtask

  // One request of a row returns while another of the row is deferred at the given offset in
  // cycles from the returned grant (-1 to 2). With other_id, the second request has another ID
  // of the same folded row.
  task automatic clear_against_defer(int offset, bit other_id);
    int port = $urandom_range(NumPorts - 1);
    int dir = $urandom_range(1);
    axi_id_t id = axi_id_t'($urandom());
    axi_id_t second_id = other_id ? fold_partner(id) : id;
    int row = row_of(port, dir, id);
    rq_entry_t first;
    rq_entry_t second;

    drain_all();
    defer_percent = 0;
    return_percent = 0;
    first = free_entries.pop_back();
    second = free_entries.pop_back();

    // The first request, appended well before its return
    @(negedge clk);
    cycle++;
    check_flags();
    check_bits();
    ret = 1'b0;
    defer = 1'b1;
    defer_port = port_t'(port);
    defer_dir = dir_e'(dir);
    defer_id = id;
    defer_list = defer_list_t'($urandom_range(NumDeferLists - 1));
    defer_entry = first;
    drive_inputs();
    #1;
    check_outputs();
    repeat (ReturnDelayMin + 1) step();

    // Returned grant in r, the second deferral in r + offset
    for (int at = -1; at <= 3; at++) begin
      @(negedge clk);
      cycle++;
      check_flags();
      check_bits();
      ret = at == 0;
      return_port = port_t'(port);
      return_dir = dir_e'(dir);
      return_id = id;
      return_entry = first;
      defer = at == offset;
      defer_port = port_t'(port);
      defer_dir = dir_e'(dir);
      defer_id = second_id;
      defer_list = defer_list_t'($urandom_range(NumDeferLists - 1));
      defer_entry = second;
      drive_inputs();
      #1;
      check_outputs();
    end

    // The bit must be set exactly while the second request is deferred
    if (u_dut.bits_q[port][dir][fold_of(id)] !== 1'b1) begin
      $error("cycle %0d: row %0d lost its bit with a request deferred at offset %0d", cycle, row,
             offset);
      errors++;
    end
    idle(ReturnDelayMin);
  endtask

  int unsigned seed;
  int unsigned phase_cycles;
  string test;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("CYCLES=%d", phase_cycles)) phase_cycles = 4000;
    if (!$value$plusargs("TEST=%s", test)) test = "state";
    cycle = 0;
    errors = 0;
    defer = 1'b0;
    ret = 1'b0;
    offer = '0;
    offer_next = '0;
    list_drains = '0;
    port_pass = '0;
    peer_limited = '0;
    choose_port = '0;
    choose_dir = DirRead;
    choose_id = '0;
    set_phase(0);
    rst_n = 1'b0;
    scramble_macro();
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    if (test == "clear") begin
      for (int round = 0; round < 8; round++) begin
        for (int offset = -1; offset <= 2; offset++) begin
          set_phase(round);
          clear_against_defer(offset, round % 2);
        end
      end
      for (int phase = 0; phase < 4; phase++) begin
        set_tight_phase();
        entry_pool = 12 + 4 * phase;
        model_reset_pool();
        repeat (phase_cycles) step();
        drain_all();
      end
    end else begin
      for (int phase = 0; phase < 8; phase++) begin
        set_phase(phase);
        repeat (phase_cycles) step();
      end
    end

    // Reset with requests deferred, then run on
    set_phase(0);
    repeat (500) step();
    apply_reset();
    for (int phase = 0; phase < 4; phase++) begin
      if (test == "clear") set_tight_phase();
      else set_phase(phase);
      repeat (phase_cycles / 2) step();
    end
    drain_all();

    $display("coverage: waits %0d deferred %0d limited %0d cleared %0d pass %0d pass held %0d",
             seen_waits, seen_deferred, seen_limited, seen_cleared, seen_pass, seen_pass_held);
    $display("coverage: kept by a deferral at r-1 %0d r %0d r+1 %0d, deferred at r+2 %0d",
             seen_kept_by_defer[0], seen_kept_by_defer[1], seen_kept_by_defer[2],
             seen_kept_by_defer[3]);
    $display("coverage: fold pair %0d reused %0d choose_new %0d choose_stale %0d",
             seen_fold_pair, seen_reused, seen_choose_new, seen_choose_stale);
    $display("coverage: bit_new %0d list_new %0d", seen_bit_new, seen_list_new);
    if (seen_waits < CoverMin || seen_deferred < CoverMin || seen_limited < CoverMin ||
        seen_cleared < CoverMin || seen_pass < CoverMin || seen_pass_held < CoverMin || seen_choose_new < CoverMin ||
        seen_choose_stale < CoverMin || seen_bit_new < CoverMin || seen_list_new < CoverMin) begin
      $display("coverage goal missed");
      errors++;
    end
    if (test == "clear" && (seen_kept_by_defer[0] < CoverMin ||
        seen_kept_by_defer[1] < CoverMin || seen_kept_by_defer[2] < CoverMin ||
        seen_kept_by_defer[3] < CoverMin || seen_fold_pair < CoverMin ||
        seen_reused < CoverMin)) begin
      $display("coverage goal of the clear missed");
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
