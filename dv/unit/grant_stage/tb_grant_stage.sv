// Fit flags of the tracker and the scheduler's corrections for its grant in flight, against an
// exact model of tags and room

module tb_grant_stage;
  import tl_pkg::*;

  localparam int unsigned PopLatency = 2;
  localparam int unsigned NumDirs = 2;
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned NumIds = 1 << AxiIdWidth;
  // The history is taken at the rising edge, so entry 1 holds the cap of two cycles before the
  // cycle being checked
  localparam int unsigned CapDelay = 1;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Scheduler and tracker, with the test as the request queue
  // ---------------------------------------------------------------------------

  cfg_trk_t cfg;
  cfg_sched_t cfg_sched;
  cfg_defer_t cfg_defer;
  rq_head_t [NumClasses-1:0][NumDirs-1:0] offer;
  rq_head_t [NumClasses-1:0][NumDirs-1:0] shown;
  head_fit_t [NumClasses-1:0][NumDirs-1:0] head_fit;
  tags_free_t tags_free;
  logic [1:0] ready;
  grant_t grant;
  grant_t head_grant;
  logic pop_valid;
  rq_pop_t pop;

  /* verilator lint_off PINCONNECTEMPTY */
  tl_sched u_sched (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg_sched),
      .cfg_applied_o(),
      .cfg_defer_i  (cfg_defer),
      .link_active_i(1'b1),
      .link_width_i (WidthX4),
      .head_i       (shown),
      .head_next_i  (shown),
      .head_fit_i   (head_fit),
      .tags_free_i  (tags_free),
      .trk_ready_i  (ready),
      .wd_expired_i ('0),
      .cc_rate_i    ({NumClasses{rate_t'(RateOne)}}),
      .cc_mode_i    (CcOff),
      .head_flags_i ('0),
      .head_next_flags_i('0),
      .ret_head_i   ('0),
      .ret_fit_i    ('0),
      .port_busy_i  ('0),
      .port_drain_i ('0),
      .port_take_i  ('0),
      .defer_ok_i   (1'b1),
      .refill_req_i (1'b0),
      .grant_o      (grant),
      .status_o     (),
      .class_limited_o(),
      .peer_limits_on_o()
  );

  tl_tracker #(
      .AxiIdWidth(AxiIdWidth)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .link_active_i     (1'b1),
      .link_flush_i      (1'b0),
      .head_if_kept_i    (offer),
      .head_if_popped_i  (offer),
      .head_fit_o        (head_fit),
      .tags_free_o       (tags_free),
      .ready_o           (ready),
      .grant_i           (head_grant),
      .ret_if_kept_i     ('0),
      .ret_fit_o         (),
      .port_room_o       (),
      .port_take_o       (),
      .pop_valid_i       (pop_valid),
      .pop_i             (pop),
      .flush_free_valid_o(),
      .flush_free_ready_i(1'b1),
      .flush_free_block_o(),
      .req_msg_valid_o   (),
      .req_msg_ready_i   (1'b1),
      .req_msg_o         (),
      .rsp_hdr_valid_i   (1'b0),
      .rsp_hdr_i         ('0),
      .rsp_line_valid_i  (1'b0),
      .rsp_line_i        ('0),
      .rsp_credit_o      (),
      .rsp_free_o        (),
      .rsp_valid_o       (),
      .rsp_cls_o         (),
      .rsp_peer_o        (),
      .rsp_mark_o        (),
      .rd_line_valid_o   (),
      .rd_line_ready_i   ('1),
      .rd_line_o         (),
      .wr_done_valid_o   (),
      .wr_done_ready_i   ('1),
      .wr_done_o         ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Nothing is deferred or returned here, so every grant is a head grant
  always_comb begin
    head_grant = grant;
    head_grant.kind = GrantHead;
  end

  // Every list repeats one entry, so the entry behind a head is the head itself. An offer shows
  // in the cycle after it is made, as the tracker expects.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown <= '0;
    end else begin
      shown <= offer;
    end
  end

  // Pops follow each grant after the queue's latency
  logic [PopLatency-1:0] pop_pipe;
  rq_head_t pop_head[PopLatency];
  dir_e pop_dir[PopLatency];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_pipe <= '0;
    end else begin
      pop_pipe <= {pop_pipe[PopLatency-2:0], grant.valid};
      pop_head[0] <= shown[grant.cls][grant.dir];
      pop_dir[0] <= grant.dir;
      for (int stage = 1; stage < PopLatency; stage++) begin
        pop_head[stage] <= pop_head[stage-1];
        pop_dir[stage]  <= pop_dir[stage-1];
      end
    end
  end

  always_comb begin
    pop = '0;
    pop_valid = pop_pipe[PopLatency-1];
    pop.port = pop_head[PopLatency-1].port;
    pop.req.dir = pop_dir[PopLatency-1];
    pop.req.id = pop_head[PopLatency-1].id;
    pop.req.atomic = pop_head[PopLatency-1].atomic;
    pop.req.lines_m1 = pop_head[PopLatency-1].lines_m1;
    pop.req.piece.last = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Exact model: what every grant so far took. Nothing comes back in these tests.
  // ---------------------------------------------------------------------------

  int unsigned errors;
  int unsigned checked;
  int unsigned shared_free;
  int unsigned stream_free[NumPorts];
  int unsigned used[NumPorts];
  int unsigned outstanding[NumPorts][NumIds];
  int unsigned read_tags;
  int unsigned write_tags;
  int unsigned cap_history[CapDelay+1][NumPorts];
  int unsigned port_grants[NumPorts];
  int unsigned port_shared_lines[NumPorts];
  logic started;

  function automatic void fail(string text);
    errors++;
    $error("%0t: %s", $time, text);
  endfunction

  function automatic int unsigned lines_of(rq_head_t head, int dir);
    return (dir == DirRead) ? int'(head.lines_m1) + 1 : 1;
  endfunction

  // Tag, room and home of a head as the specification defines them
  function automatic void expect_status(rq_head_t head, int dir, output bit tag_ok,
                                        output bit room_ok, output bit stream);
    int unsigned lines;
    int unsigned cap;
    lines = lines_of(head, dir);
    cap = cap_history[CapDelay][head.port];
    if (dir == DirRead) begin
      tag_ok = read_tags != 0;
      stream = outstanding[head.port][head.id] == 0 && stream_free[head.port] >= lines;
      room_ok = stream || (shared_free >= lines && used[head.port] + lines <= cap);
    end else begin
      tag_ok = write_tags != 0;
      stream = head.atomic;
      room_ok = !head.atomic || stream_free[head.port] >= 1;
    end
  endfunction

  task automatic model_reset();
    shared_free = RspBufLines;
    read_tags = NumReadTags;
    write_tags = NumWriteTags;
    for (int port = 0; port < NumPorts; port++) begin
      stream_free[port] = StreamBufLines;
      used[port] = 0;
      port_grants[port] = 0;
      port_shared_lines[port] = 0;
      for (int id = 0; id < NumIds; id++) outstanding[port][id] = 0;
    end
  endtask

  // Checked in the middle of every cycle: the scheduler's corrected status of every offered
  // head against the model, and the grant
  always @(negedge clk) begin
    if (rst_n && started) begin
      for (int cls = 0; cls < NumClasses; cls++) begin
        for (int dir = 0; dir < NumDirs; dir++) begin
          bit tag_ok, room_ok, stream;
          if (shown[cls][dir].valid) begin
            expect_status(shown[cls][dir], dir, tag_ok, room_ok, stream);
            checked++;
            if (u_sched.head_status[cls][dir].tag_ok !== tag_ok ||
                u_sched.head_status[cls][dir].room_ok !== room_ok ||
                (room_ok && u_sched.head_stream[cls][dir] !== stream)) begin
              fail({$sformatf(
                   "class %0d dir %0d port %0d: tag %b room %b home %b, expected %b %b %b",
                   cls, dir, shown[cls][dir].port, u_sched.head_status[cls][dir].tag_ok,
                   u_sched.head_status[cls][dir].room_ok, u_sched.head_stream[cls][dir],
                   tag_ok, room_ok, stream), $sformatf(
                   " (model: shared %0d, stream %0d, used %0d, cap %0d, outstanding %0d)",
                   shared_free, stream_free[shown[cls][dir].port], used[shown[cls][dir].port],
                   cap_history[CapDelay][shown[cls][dir].port],
                   outstanding[shown[cls][dir].port][shown[cls][dir].id])});
            end
          end
        end
      end
      if (ready !== 2'b11) fail($sformatf("tracker ready %b with the message queue empty", ready));
      if (grant.valid === 1'b1) begin
        rq_head_t head;
        int unsigned lines;
        bit tag_ok, room_ok, stream;
        head = shown[grant.cls][grant.dir];
        lines = lines_of(head, grant.dir);
        expect_status(head, grant.dir, tag_ok, room_ok, stream);
        if (!tag_ok || !room_ok) fail("grant of a head that does not fit");
        if (grant.stream !== stream) fail($sformatf("grant home %b, expected %b", grant.stream, stream));
        port_grants[head.port]++;
        if ($test$plusargs("TRACE")) $display("%0t grant class %0d port %0d lines %0d stream %b", $time, grant.cls, head.port, lines, stream);
        if (grant.dir == DirRead) begin
          read_tags--;
          outstanding[head.port][head.id]++;
          if (stream) begin
            stream_free[head.port] -= lines;
          end else begin
            shared_free -= lines;
            used[head.port] += lines;
            port_shared_lines[head.port] += lines;
          end
        end else begin
          write_tags--;
          if (head.atomic) stream_free[head.port]--;
        end
      end
    end
  end

  // The cap that a decision sees is the register of two cycles before
  always @(posedge clk) begin
    for (int stage = CapDelay; stage > 0; stage--) cap_history[stage] = cap_history[stage-1];
    for (int port = 0; port < NumPorts; port++) cap_history[0][port] = int'(cfg.port_cap[port]);
  end

  // ---------------------------------------------------------------------------
  // Offers
  // ---------------------------------------------------------------------------

  function automatic rq_head_t read_head(int port, int id, int lines);
    rq_head_t head;
    head = '0;
    head.valid = 1'b1;
    head.port = port_t'(port);
    head.id = axi_id_t'(id);
    head.lines_m1 = line_index_t'(lines - 1);
    head.cost = cost_t'(lines * LineBytes);
    return head;
  endfunction

  function automatic rq_head_t atomic_head(int port, int id);
    rq_head_t head;
    head = '0;
    head.valid = 1'b1;
    head.atomic = 1'b1;
    head.port = port_t'(port);
    head.id = axi_id_t'(id);
    head.cost = cost_t'(2 * LineBytes);
    return head;
  endfunction

  // Changes take effect at the falling edge, after the cycle's check
  task automatic set_offer(int cls, int dir, rq_head_t head);
    @(negedge clk);
    #1;
    offer[cls][dir] = head;
  endtask

  task automatic clear_offers();
    @(negedge clk);
    #1;
    offer = '0;
  endtask

  task automatic set_cap(int port, int lines);
    @(negedge clk);
    #1;
    cfg.port_cap[port] = (RspBufLineWidth + 1)'(lines);
  endtask

  // Runs until a condition of the model holds, or fails after the limit
  task automatic run_until_shared_free(int unsigned lines, int unsigned limit);
    int unsigned waited = 0;
    while (shared_free > lines && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (shared_free != lines) fail($sformatf("%0d shared lines free, expected %0d", shared_free, lines));
  endtask

  task automatic run_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  string test_name;

  initial begin
    int unsigned grants_before;
    errors = 0;
    checked = 0;
    started = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "room_forward";
    if (test_name != "room_forward" && test_name != "cap_lowered" && test_name != "atomics") begin
      $fatal(1, "unknown test %s", test_name);
    end
    cfg = '0;
    for (int port = 0; port < NumPorts; port++) begin
      cfg.port_cap[port] = (RspBufLineWidth + 1)'(RspBufLines);
      cfg.port_write_tags[port] = TagWidth'(NumWriteTags);
      for (int stage = 0; stage <= CapDelay; stage++) cap_history[stage][port] = RspBufLines;
    end
    cfg_sched = '0;
    cfg_defer = '0;
    cfg_defer.port_wait = cycles_t'(1024);
    offer = '0;
    model_reset();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    #1;
    started = 1'b1;

    if (test_name == "room_forward") begin
      // 4-line reads of port 0 back to back, so each one after the first streamed read looks at
      // its shared flag 4, until 20 lines are left. One more read may be on its way when the
      // offer is taken back, which leaves 16.
      set_offer(0, DirRead, read_head(0, 0, 4));
      run_until_shared_free(20, 400);
      clear_offers();
      run_cycles(3);

      // Port 0 and port 1 take turns with one-line reads at their caps: port 0 has room for
      // 5 more lines, port 1 for 4 shared lines after its first read streams. A grant of one
      // port must not touch the cap of the other. A class whose port is at its cap is taken off
      // at once, because as the DRR turn holder it would keep the shared room from the other.
      set_cap(0, int'(used[0]) + 5);
      set_cap(1, 4);
      run_cycles(3);
      grants_before = port_grants[0];
      set_offer(1, DirRead, read_head(1, 0, 1));
      set_offer(0, DirRead, read_head(0, 0, 1));
      repeat (30) begin
        @(negedge clk);
        #1;
        for (int port = 0; port < 2; port++) begin
          if (used[port] == int'(cfg.port_cap[port])) offer[port][DirRead] = '0;
        end
      end
      clear_offers();
      run_cycles(3);
      $display("tb_grant_stage: %0d and %0d shared lines on ports 0 and 1, %0d left",
               port_grants[0] - grants_before, port_shared_lines[1], shared_free);
      if (port_grants[0] - grants_before != 5 || port_shared_lines[1] != 4) begin
        fail("the ports did not fill their caps");
      end
      set_cap(0, RspBufLines);
      set_cap(1, RspBufLines);
      run_cycles(3);

      // An odd number of lines left: 2-line reads of port 2, the first of which streams, until
      // one line is left, then a 4-line read that cannot go and 1-line reads, of which one may go
      set_offer(2, DirRead, read_head(2, 1, 2));
      run_until_shared_free(1, 50);
      clear_offers();
      run_cycles(3);
      set_offer(2, DirRead, read_head(2, 1, 4));
      run_cycles(5);
      clear_offers();
      run_cycles(3);
      grants_before = port_grants[2];
      set_offer(2, DirRead, read_head(2, 1, 1));
      run_cycles(20);
      $display("tb_grant_stage: %0d one-line reads granted with one shared line left",
               port_grants[2] - grants_before);
      if (port_grants[2] - grants_before != 1) begin
        fail($sformatf("%0d one-line reads granted into one free line", port_grants[2] - grants_before));
      end
      if (u_dut.u_grant.shared_free_now != 0) begin
        fail($sformatf("the tracker counts %0d shared lines free, expected 0",
                       u_dut.u_grant.shared_free_now));
      end
    end

    // PORT_CAP lowered while 2-line reads of port 0 go out in every cycle, first to 6 lines above
    // the use and then under it, and raised two lines above the use at the end. The decisions
    // follow the cap of two cycles before, so the grants of the two cycles after a change still
    // see the old one.
    if (test_name == "cap_lowered") begin
      set_offer(0, DirRead, read_head(0, 0, 2));
      run_cycles(20);
      set_cap(0, int'(used[0]) + 6);
      run_cycles(10);
      set_cap(0, RspBufLines);
      run_cycles(10);
      set_cap(0, int'(used[0]) - 10);
      run_cycles(20);
      grants_before = port_grants[0];
      set_cap(0, int'(used[0]) + 2);
      run_cycles(20);
      clear_offers();
      run_cycles(3);
      $display("tb_grant_stage: port 0 holds %0d lines, %0d reads after the raise",
               used[0], port_grants[0] - grants_before);
      if (port_grants[0] - grants_before != 1) fail("the read that fits the raised cap did not go");
      set_offer(0, DirRead, read_head(0, 0, 1));
      run_cycles(10);
      if (used[0] != int'(cfg.port_cap[0])) fail("port 0 did not reach its cap");
    end

    // Atomics of port 0 back to back until the streaming buffer is full, then atomics of ports 1
    // and 2 in turn
    if (test_name == "atomics") begin
      set_offer(2, DirWrite, atomic_head(0, 3));
      run_cycles(StreamBufLines + 20);
      clear_offers();
      run_cycles(3);
      if (port_grants[0] != StreamBufLines) begin
        fail($sformatf("%0d atomics of port 0 granted", port_grants[0]));
      end
      set_offer(3, DirWrite, atomic_head(1, 5));
      set_offer(4, DirWrite, atomic_head(2, 5));
      run_cycles(NumWriteTags);
      clear_offers();
      run_cycles(3);
      $display("tb_grant_stage: atomics granted per port %0d %0d %0d", port_grants[0],
               port_grants[1], port_grants[2]);
      if (port_grants[1] + port_grants[2] != NumWriteTags - StreamBufLines) begin
        fail("ports 1 and 2 did not take the write tags left");
      end
    end

    $display("tb_grant_stage: %0d head checks, %0d errors", checked, errors);
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
