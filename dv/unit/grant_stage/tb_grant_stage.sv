// Room debit of the grant in the link stage and the port cap, as the head status sees them

module tb_grant_stage;
  import tl_pkg::*;

  localparam int unsigned PopLatency = 2;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  cfg_trk_t cfg;
  rq_head_t [NumClasses-1:0][1:0] head;
  head_status_t [NumClasses-1:0][1:0] status;
  logic ready;
  grant_t grant;
  logic pop_valid;
  rq_pop_t pop;

  /* verilator lint_off PINCONNECTEMPTY */
  tl_tracker u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .link_active_i     (1'b1),
      .link_flush_i      (1'b0),
      .head_i            (head),
      .head_status_o     (status),
      .ready_o           (ready),
      .grant_i           (grant),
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
      .mark_valid_o      (),
      .mark_cls_o        (),
      .rd_line_valid_o   (),
      .rd_line_ready_i   ('1),
      .rd_line_o         (),
      .wr_done_valid_o   (),
      .wr_done_ready_i   ('1),
      .wr_done_o         ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  int unsigned errors;
  int unsigned shared_free;
  int unsigned granted_lines[$];
  logic [PopLatency-1:0] pop_pipe;
  line_index_t pop_lines[PopLatency];

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // Class 0 offers reads of port 0, ID 0 with the given length. Only the first one is the
  // oldest of its ID, so every later one asks for shared room.
  task automatic offer(int unsigned lines);
    head = '0;
    head[0][DirRead].valid = 1'b1;
    head[0][DirRead].port = '0;
    head[0][DirRead].id = '0;
    head[0][DirRead].lines_m1 = line_index_t'(lines - 1);
    head[0][DirRead].cost = cost_t'(lines * LineBytes);
  endtask

  // One cycle: grant the offered read if the tracker takes it, and check the status against
  // the shared lines that are really free
  task automatic cycle_once(output bit taken);
    bit ok;
    int unsigned lines;
    @(negedge clk);
    lines = int'(head[0][DirRead].lines_m1) + 1;
    ok = ready && status[0][DirRead].tag_ok && status[0][DirRead].room_ok;
    if (ok && status[0][DirRead].shared_room && lines > shared_free) begin
      fail($sformatf("%0d-line read offered shared room with %0d lines free", lines, shared_free));
    end
    grant = '0;
    if (ok) begin
      grant.valid = 1'b1;
      grant.cls = '0;
      grant.dir = DirRead;
      grant.head = head[0][DirRead];
      if (status[0][DirRead].shared_room) shared_free -= lines;
    end
    taken = ok;
    @(posedge clk);
    #1;
    grant = '0;
  endtask

  // Pops follow each grant after the queue's latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_pipe <= '0;
    end else begin
      pop_pipe <= {pop_pipe[PopLatency-2:0], grant.valid};
      pop_lines[0] <= grant.head.lines_m1;
      for (int stage = 1; stage < PopLatency; stage++) pop_lines[stage] <= pop_lines[stage-1];
    end
  end

  always_comb begin
    pop = '0;
    pop_valid = pop_pipe[PopLatency-1];
    pop.req.dir = DirRead;
    pop.req.lines_m1 = pop_lines[PopLatency-1];
  end

  string test_name;

  initial begin
    bit taken;
    int unsigned count;
    errors = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "room_forward";
    if (test_name != "room_forward" && test_name != "cap_lowered") begin
      $fatal(1, "unknown test %s", test_name);
    end
    cfg = '0;
    for (int port = 0; port < NumPorts; port++) begin
      cfg.port_cap[port] = (RspBufLineWidth + 1)'(RspBufLines);
    end
    head = '0;
    grant = '0;
    rst_n = 1'b0;
    shared_free = RspBufLines;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #1;

    if (test_name == "room_forward") begin
      // The first read streams, then 4-line reads back to back until 4 shared lines are left
      offer(4);
      count = 0;
      while (count < 1 + (RspBufLines - 4) / 4) begin
        cycle_once(taken);
        count += taken;
      end
      $display("tb_grant_stage: %0d reads granted, %0d shared lines left", count, shared_free);
      if (shared_free != 4) fail("the shared buffer did not fill as planned");

      // A 3-line read leaves one line, and of the 1-line reads offered in every cycle after it
      // exactly one may go. Without the link-stage debit in the status the next one goes too.
      offer(3);
      do cycle_once(taken); while (!taken);
      offer(1);
      count = 0;
      repeat (20) begin
        cycle_once(taken);
        count += taken;
      end
      $display("tb_grant_stage: %0d one-line reads granted with one shared line left", count);
      if (count != 1) fail($sformatf("%0d one-line reads granted into one free line", count));
      if (u_dut.u_grant.shared_free_now != 0) begin
        fail($sformatf("the tracker counts %0d shared lines free, expected 0",
                       u_dut.u_grant.shared_free_now));
      end
    end

    // PORT_CAP lowered under what port 0 holds: no shared read of port 0 may go, and when the
    // cap is raised again exactly the lines above the use fit
    if (test_name == "cap_lowered") begin
      offer(4);
      count = 0;
      while (count < 25) begin
        cycle_once(taken);
        count += taken;
      end
      // A new cap reaches the room levels one cycle after the register
      head = '0;
      cfg.port_cap[0] = (RspBufLineWidth + 1)'(50);
      @(posedge clk);
      #1;
      offer(1);
      count = 0;
      repeat (20) begin
        cycle_once(taken);
        count += taken;
      end
      if (count != 0) fail($sformatf("%0d reads of port 0 granted above a lowered cap", count));
      head = '0;
      cfg.port_cap[0] = (RspBufLineWidth + 1)'(RspBufLines - shared_free + 2);
      @(posedge clk);
      #1;
      offer(1);
      count = 0;
      repeat (20) begin
        cycle_once(taken);
        count += taken;
      end
      $display("tb_grant_stage: %0d one-line reads granted with the cap 2 lines above the use",
               count);
      if (count != 2) fail($sformatf("%0d one-line reads granted, expected 2", count));
    end

    $display("tb_grant_stage: %0d errors", errors);
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
