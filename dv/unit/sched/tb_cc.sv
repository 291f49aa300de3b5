// Congestion controller against a cycle model of its rate rules

module tb_cc;
  import tl_pkg::*;

  localparam int unsigned CountMax = (1 << CycleCountWidth) - 1;

  logic clk;
  logic rst_n;
  cfg_cc_t cfg;
  logic mark_valid;
  class_t mark_cls;
  rate_t [NumClasses-1:0] rate;
  cc_status_t status;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  tl_cc u_cc (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .link_width_i  (WidthX4),
      .rsp_valid_i   (mark_valid),
      .rsp_cls_i     (mark_cls),
      .rsp_peer_i    ('0),
      .rsp_mark_i    (1'b1),
      .grant_status_i('0),
      .rate_o        (rate),
      .peer_limited_o(),
      .peer_deep_o   (),
      .status_o      (status)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Model
  int model_rate[NumClasses];
  int since_cut[NumClasses];
  int since_mark[NumClasses];
  bit pending_valid;
  int pending_cls;
  int unsigned errors;
  int unsigned cuts;
  int unsigned raises;
  int unsigned ignored_marks;
  int unsigned mark_percent;
  bit running;

  task automatic model_reset();
    for (int cls = 0; cls < NumClasses; cls++) begin
      model_rate[cls] = RateOne;
      since_cut[cls]  = CountMax;
      since_mark[cls] = 0;
    end
    pending_valid = 0;
  endtask

  task automatic model_step();
    for (int cls = 0; cls < NumClasses; cls++) begin
      bit marked;
      bit cut_allowed;
      marked = pending_valid && pending_cls == cls;
      if (cfg.mode != CcClass) begin
        model_rate[cls] = RateOne;
        since_cut[cls]  = CountMax;
        since_mark[cls] = 0;
        continue;
      end
      cut_allowed = since_cut[cls] >= cfg.window;
      if (since_cut[cls] < CountMax) since_cut[cls]++;
      if (marked) begin
        since_mark[cls] = 0;
        if (cut_allowed) begin
          model_rate[cls] = model_rate[cls] - (model_rate[cls] >> cfg.shift);
          since_cut[cls]  = 0;
          cuts++;
        end else begin
          ignored_marks++;
        end
      end else if (since_mark[cls] + 1 >= cfg.period) begin
        since_mark[cls] = 0;
        model_rate[cls] += cfg.step;
        if (model_rate[cls] > RateOne) model_rate[cls] = RateOne;
        raises++;
      end else begin
        since_mark[cls]++;
      end
      if (model_rate[cls] < cfg.min_rate) model_rate[cls] = cfg.min_rate;
    end
    pending_valid = mark_valid;
    pending_cls   = mark_cls;
  endtask

  always @(posedge clk) begin
    if (running) model_step();
  end

  always @(negedge clk) begin
    if (running) begin
      for (int cls = 0; cls < NumClasses; cls++) begin
        if (rate[cls] !== rate_t'(model_rate[cls])) begin
          errors++;
          $error("class %0d rate %0d, model %0d", cls, rate[cls], model_rate[cls]);
        end
      end
    end
  end

  // Marks change just after an edge
  always @(posedge clk) begin
    #1;
    mark_valid <= running && $urandom_range(99, 0) < mark_percent;
    mark_cls   <= class_t'($urandom_range(2, 0));
  end

  task automatic run_cycles(int unsigned count);
    repeat (count) @(posedge clk);
    #2;
  endtask

  initial begin
    int unsigned lowest;
    errors = 0;
    cuts = 0;
    raises = 0;
    ignored_marks = 0;
    running = 0;
    mark_percent = 0;
    mark_valid = 1'b0;
    mark_cls = '0;
    cfg = '0;
    cfg.mode = CcClass;
    cfg.shift = 4'd2;
    cfg.window = cycles_t'(40);
    cfg.period = cycles_t'(25);
    cfg.step = rate_t'(8);
    cfg.min_rate = rate_t'(RateOne / 16);
    model_reset();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;
    running = 1;

    // Heavy marking drives classes 0 to 2 down to the floor
    mark_percent = 30;
    run_cycles(20000);
    lowest = RateOne;
    for (int cls = 0; cls < 3; cls++) if (rate[cls] < lowest) lowest = rate[cls];
    if (lowest != RateOne / 16) begin
      errors++;
      $error("heavy marking left the lowest rate at %0d", lowest);
    end

    // Sparse marks, then none: every class climbs back to full rate
    mark_percent = 1;
    run_cycles(20000);
    mark_percent = 0;
    run_cycles(RateOne / 8 * 25 + 100);
    for (int cls = 0; cls < NumClasses; cls++) begin
      if (rate[cls] != rate_t'(RateOne)) begin
        errors++;
        $error("class %0d stays at %0d without marks", cls, rate[cls]);
      end
    end

    // Disabled means full rate, whatever the marks
    mark_percent = 30;
    run_cycles(2000);
    cfg.mode = CcOff;
    run_cycles(2000);
    cfg.mode = CcClass;
    cfg.period = '0;
    cfg.window = '0;
    cfg.shift  = 4'd1;
    run_cycles(5000);

    $display("CC %0d cuts, %0d raises, %0d marks inside a window", cuts, raises, ignored_marks);
    if (cuts == 0 || raises == 0 || ignored_marks == 0) begin
      errors++;
      $error("a rule was never exercised");
    end
    $display("tb_cc: %0d errors", errors);
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
