// Round-robin arbiters of several sizes against a model

module tb_rr_arb;

  localparam int unsigned NumHarnesses = 6;
  localparam int unsigned Sizes[NumHarnesses] = '{1, 2, 3, 8, 13, 64};

  logic clk;
  logic rst_n;
  int unsigned errors[NumHarnesses];
  int unsigned grants[NumHarnesses];
  logic done[NumHarnesses];

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  end

  for (genvar h = 0; h < NumHarnesses; h++) begin : g_harness
    arb_harness #(
        .N(Sizes[h])
    ) u_harness (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .errors_o(errors[h]),
        .grants_o(grants[h]),
        .done_o  (done[h])
    );
  end

  initial begin
    int unsigned total_errors;
    total_errors = 0;
    // Harness outputs are random until reset, so wait for its release first
    @(posedge rst_n);
    for (int unsigned i = 0; i < NumHarnesses; i++) begin
      wait (done[i] === 1'b1);
    end
    for (int unsigned i = 0; i < NumHarnesses; i++) begin
      total_errors += errors[i];
      $display("arbiter of %0d: %0d grants", Sizes[i], grants[i]);
      if (grants[i] < 1000) begin
        $error("arbiter of %0d made only %0d grants", Sizes[i], grants[i]);
        total_errors++;
      end
    end
    $display("tb_rr_arb: %0d arbiters, %0d errors", NumHarnesses, total_errors);
    if (total_errors != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
