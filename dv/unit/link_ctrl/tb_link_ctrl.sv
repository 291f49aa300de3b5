// Directed tests of link control: handshake, quiet time, stale inits, link down and retrain

module tb_link_ctrl;

  import tl_pkg::*;

  localparam int unsigned QuietTime = 200;
  localparam int unsigned RxTimeout = QuietTime / 2;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  string        test_name;
  int unsigned  seed;
  int unsigned  errors;
  longint       cycle;

  cfg_link_t    cfg;
  logic         pcs_link_up;
  link_width_e  pcs_width;
  link_width_e  pcs_width_req;
  logic         pcs_retrain;
  logic         retrain_req;
  logic         rx_hdr_valid;
  flit_hdr_t    rx_hdr;
  logic         unpack_error;
  credit_cnt_t  init_credit;
  logic         send_init;
  init_fields_t init;
  logic         link_active;
  logic         link_flush;
  link_width_e  link_width;
  link_status_t status;

  tl_link_ctrl u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .pcs_link_up_i  (pcs_link_up),
      .pcs_width_i    (pcs_width),
      .pcs_width_req_o(pcs_width_req),
      .pcs_retrain_o  (pcs_retrain),
      .retrain_req_i  (retrain_req),
      .rx_hdr_valid_i (rx_hdr_valid),
      .rx_hdr_i       (rx_hdr),
      .unpack_error_i (unpack_error),
      .init_credit_i  (init_credit),
      .send_init_o    (send_init),
      .init_o         (init),
      .link_active_o  (link_active),
      .link_flush_o   (link_flush),
      .link_width_o   (link_width),
      .status_o       (status)
  );

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // ---------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------

  int unsigned flushes;
  int unsigned downs;
  int unsigned ups;
  int unsigned retrains;
  int unsigned retrain_pulses;
  logic        active_q;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (link_flush) flushes++;
      if (status.link_down_evt) downs++;
      if (status.link_up_evt) ups++;
      if (status.retrain_evt) retrains++;
      if (pcs_retrain) retrain_pulses++;

      // Every init flit advertises the packer's sample as it is now
      if (init.credits != init_credit) fail("init credits differ from the sample");
      if (init.node != cfg.node_id || init.max_width != cfg.max_width)
        fail("init node or width differ from the registers");
      if (status.state == LinkQuiet && (!send_init || init.seen))
        fail("quiet time without seen-clear inits");
      if (status.state == LinkDown && send_init) fail("init flits while down");
      if (link_active != (status.state inside {LinkActive, LinkRetrain}))
        fail("link_active differs from the state");
      if (link_flush && !(active_q && !link_active))
        fail($sformatf("flush without the link going down (state %s)", status.state.name()));
      if (!active_q && link_active && link_flush) fail("flush at activation");
      active_q <= link_active;
    end
  end

  // ---------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------

  // Stimulus changes and checks happen at the falling edge, clear of the DUT's updates
  task automatic tick(int unsigned count = 1);
    repeat (count) @(negedge clk);
  endtask

  // One received header in the next cycle
  task automatic header(flit_kind_e kind, bit seen = 1'b1, node_t node = node_t'(10'h155),
                        link_width_e width = WidthX4);
    rx_hdr <= '0;
    rx_hdr.kind <= kind;
    rx_hdr.init.seen <= seen;
    rx_hdr.init.node <= node;
    rx_hdr.init.max_width <= width;
    rx_hdr_valid <= 1'b1;
    tick();
    rx_hdr_valid <= 1'b0;
  endtask

  task automatic expect_state(link_state_e state, string where);
    if (status.state != state)
      fail($sformatf("%s: state %s, expected %s", where, status.state.name(), state.name()));
  endtask

  // Quiet time from link-up, then a seen-clear and a seen-set init from the peer
  task automatic bring_up(node_t node = node_t'(10'h155), link_width_e width = WidthX4);
    longint start;
    start = cycle;
    while (status.state != LinkInit && cycle - start < 4 * QuietTime) tick();
    expect_state(LinkInit, "after the quiet time");
    header(FlitInit, 1'b0, node, width);
    tick();
    if (!init.seen) fail("seen bit clear after the peer's init");
    header(FlitInit, 1'b1, node, width);
    tick();
    expect_state(LinkActive, "after the peer's seen-set init");
  endtask

  task automatic link_down_check(int unsigned flushes_before, string why);
    tick(2);
    expect_state(LinkQuiet, why);
    if (flushes != flushes_before + 1)
      fail($sformatf("%s: %0d flush pulses, expected one", why, flushes - flushes_before));
  endtask

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------

  task automatic test_handshake();
    int unsigned quiet_cycles;
    tick(3);
    expect_state(LinkDown, "before link-up");
    pcs_link_up <= 1'b1;
    tick(2);
    expect_state(LinkQuiet, "after link-up");

    // The peer's init during the quiet time is not taken
    header(FlitInit, 1'b1, node_t'(10'h3ff), WidthX1);
    quiet_cycles = 1;
    while (status.state == LinkQuiet) begin
      tick();
      quiet_cycles++;
    end
    if (quiet_cycles < QuietTime) fail($sformatf("quiet time of %0d cycles", quiet_cycles));
    if (status.peer_node == node_t'(10'h3ff)) fail("init taken during the quiet time");

    // Seen-set init first: the side has now seen the peer and the peer has seen it
    header(FlitInit, 1'b0, node_t'(10'h0a5), WidthX2);
    tick();
    expect_state(LinkInit, "after a seen-clear init");
    if (!send_init || !init.seen) fail("not sending seen-set inits");
    header(FlitCtrl);
    expect_state(LinkInit, "after a control flit before activation");
    header(FlitInit, 1'b1, node_t'(10'h0a5), WidthX2);
    tick();
    expect_state(LinkActive, "after the seen-set init");
    if (ups != 1) fail("no link-up event");
    if (status.peer_node != node_t'(10'h0a5)) fail("peer node not recorded");
    tick(3);
    if (pcs_width_req != WidthX2) fail("width not the smaller maximum");

    // Inits go on in idle slots until the first non-init flit
    header(FlitInit, 1'b1);
    tick();
    if (!send_init) fail("inits stopped before a non-init flit arrived");
    header(FlitData);
    tick();
    if (send_init) fail("inits still sent after the peer's first data flit");
    if (flushes != 0) fail("flush during bring-up");
  endtask

  // A reset side must not take a stale seen-set init of the peer's old session, whether it
  // arrives in the quiet time or just after it
  task automatic test_stale_init();
    pcs_link_up <= 1'b1;
    bring_up();
    header(FlitData);

    // Reset of this side while the peer stays in the old session
    rst_n <= 1'b0;
    tick(2);
    rst_n <= 1'b1;
    tick();
    expect_state(LinkQuiet, "after reset");
    for (int i = 0; i < QuietTime / 4; i++) begin
      header(FlitInit, 1'b1);
      header(FlitData);
      tick(2);
      if (link_active) fail("activated by a flit of the old session in the quiet time");
    end
    while (status.state == LinkQuiet) tick();
    if (link_active) fail("active straight after the quiet time");
    header(FlitData);
    header(FlitCtrl);
    tick();
    expect_state(LinkInit, "data and control flits after the quiet time");
    bring_up();
  endtask

  task automatic test_seen_set_ignored();
    int unsigned flushes_before;
    pcs_link_up <= 1'b1;
    bring_up();
    for (int i = 0; i < 20; i++) begin
      header(FlitInit, 1'b1);
      tick($urandom_range(3));
    end
    expect_state(LinkActive, "after seen-set inits while active");
    if (flushes != 0) fail("seen-set init took the link down");
    flushes_before = flushes;
    header(FlitInit, 1'b0);
    link_down_check(flushes_before, "seen-clear init while active");
    if (downs != 1) fail("no link-down event");
    bring_up();
  endtask

  task automatic test_rx_timeout();
    int unsigned flushes_before;
    int unsigned retrains_before;
    pcs_link_up <= 1'b1;
    bring_up();
    header(FlitData);

    // Gaps a little under half the timeout ask for nothing
    retrains_before = retrains;
    for (int i = 0; i < 10; i++) begin
      tick(RxTimeout / 2 - 3);
      header(FlitCtrl);
    end
    tick();
    expect_state(LinkActive, "with headers inside half the receive timeout");
    if (retrains != retrains_before) fail("retrain with headers inside half the receive timeout");

    // Longer gaps ask for one retrain each, and the next header ends it
    for (int i = 0; i < 10; i++) begin
      tick(RxTimeout - 3);
      header(FlitCtrl);
    end
    tick();
    expect_state(LinkActive, "with headers inside the receive timeout");
    if (retrains != retrains_before + 10 || retrain_pulses != retrains)
      fail($sformatf(
           "%0d retrains for 10 gaps above half the receive timeout", retrains - retrains_before));

    // Silence takes it down after the timeout, and not before
    flushes_before = flushes;
    tick(RxTimeout - 4);
    expect_state(LinkRetrain, "just before the receive timeout");
    if (!link_active) fail("link not active just before the receive timeout");
    tick(6);
    expect_state(LinkQuiet, "after the receive timeout");
    if (flushes != flushes_before + 1) fail("no single flush at the receive timeout");
    bring_up();
  endtask

  // The packer samples its free space after each flush. Link control must flush exactly once
  // per link down and never at activation, and send whatever the sample is in every init.
  task automatic test_credit_sample();
    int unsigned flushes_before;
    pcs_link_up <= 1'b1;
    for (int round = 0; round < 4; round++) begin
      init_credit <= credit_cnt_t'({$urandom(), $urandom()});
      flushes_before = flushes;
      bring_up();
      if (flushes != flushes_before) fail("flush at activation");
      tick(5);
      header(FlitInit, 1'b0);
      link_down_check(flushes_before, "peer reset");
    end
  endtask

  task automatic test_pcs_down();
    int unsigned flushes_before;
    pcs_link_up <= 1'b1;
    bring_up();
    flushes_before = flushes;
    pcs_link_up <= 1'b0;
    tick(2);
    expect_state(LinkDown, "after link-up low");
    if (flushes != flushes_before + 1) fail("no single flush at link-up low");
    tick(20);
    pcs_link_up <= 1'b1;
    bring_up();

    // Disabling the link works the same way
    flushes_before = flushes;
    cfg.enable <= 1'b0;
    tick(2);
    expect_state(LinkDown, "after disable");
    if (flushes != flushes_before + 1) fail("no single flush at disable");
    cfg.enable <= 1'b1;
    bring_up();

    // Link-up low before activation needs no flush
    pcs_link_up <= 1'b0;
    tick(2);
    flushes_before = flushes;
    pcs_link_up <= 1'b1;
    tick(QuietTime / 2);
    pcs_link_up <= 1'b0;
    tick(2);
    if (flushes != flushes_before) fail("flush without an active link");
    pcs_link_up <= 1'b1;
    bring_up();
  endtask

  task automatic test_retrain();
    pcs_link_up <= 1'b1;
    bring_up();
    header(FlitData);
    retrain_req <= 1'b1;
    tick();
    retrain_req <= 1'b0;
    tick(2);
    expect_state(LinkRetrain, "after the retrain request");
    if (retrain_pulses != 1 || retrains != 1) fail("retrain not requested once");
    if (!link_active) fail("link not active during retrain");
    tick(10);
    header(FlitCtrl);
    tick();
    expect_state(LinkActive, "after a good flit following the retrain");
    if (flushes != 0) fail("retrain took the link down");
  endtask

  task automatic test_unpack_error();
    int unsigned flushes_before;
    pcs_link_up <= 1'b1;
    bring_up();
    flushes_before = flushes;
    unpack_error <= 1'b1;
    tick();
    unpack_error <= 1'b0;
    link_down_check(flushes_before, "broken message stream");
    bring_up();
  endtask

  task automatic test_width();
    pcs_link_up   <= 1'b1;
    cfg.req_width <= WidthX4;
    tick(3);
    if (pcs_width_req != WidthX4) fail("width request before activation");
    bring_up(node_t'(10'h1), WidthX1);
    tick(3);
    if (pcs_width_req != WidthX1) fail("width not the peer's smaller maximum");
    header(FlitInit, 1'b0);
    tick(3);
    if (pcs_width_req != WidthX4) fail("width request not restored after link down");
    bring_up(node_t'(10'h1), WidthX4);
    cfg.req_width <= WidthX2;
    tick(3);
    if (pcs_width_req != WidthX2) fail("requested width not applied");
    pcs_width <= WidthX2;
    tick(3);
    if (link_width != WidthX2 || status.width != WidthX2) fail("current width not reported");
  endtask

  // ---------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "handshake";
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    flushes = 0;
    downs = 0;
    ups = 0;
    retrains = 0;
    retrain_pulses = 0;
    active_q = 1'b0;

    cfg = '0;
    cfg.enable = 1'b1;
    cfg.node_id = node_t'(10'h2c3);
    cfg.max_width = WidthX4;
    cfg.req_width = WidthX4;
    cfg.replay_timeout = cycles_t'(300);
    cfg.retrain_count = 6'd8;
    cfg.quiet_time = cycles_t'(QuietTime);
    rst_n = 1'b0;
    pcs_link_up = 1'b0;
    pcs_width = WidthX4;
    retrain_req = 1'b0;
    rx_hdr_valid = 1'b0;
    rx_hdr = '0;
    unpack_error = 1'b0;
    init_credit = credit_cnt_t'({$urandom(), $urandom()});
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;
    tick();

    case (test_name)
      "handshake": test_handshake();
      "stale_init": test_stale_init();
      "seen_set_ignored": test_seen_set_ignored();
      "rx_timeout": test_rx_timeout();
      "credit_sample": test_credit_sample();
      "pcs_down": test_pcs_down();
      "retrain": test_retrain();
      "unpack_error": test_unpack_error();
      "width": test_width();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    tick(5);
    $display("link_ctrl %s: %0d flushes, %0d link-up events, %0d retrains", test_name, flushes,
             ups, retrains);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
