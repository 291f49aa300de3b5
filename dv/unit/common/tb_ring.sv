// Ring buffers in flip-flops and in register-file macros

module tb_ring;

  localparam int unsigned NumHarnesses = 4;

  logic clk;
  logic rst_n;
  int unsigned errors[NumHarnesses];
  int unsigned pops[NumHarnesses];
  int unsigned full_pops[NumHarnesses];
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

  // Flip-flop forms
  ring_harness #(
      .Width(8),
      .Depth(2)
  ) u_ring_2 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[0]),
      .pops_o(pops[0]),
      .full_pops_o(full_pops[0]),
      .done_o(done[0])
  );
  ring_harness #(
      .Width(64),
      .Depth(16)
  ) u_ring_16 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[1]),
      .pops_o(pops[1]),
      .full_pops_o(full_pops[1]),
      .done_o(done[1])
  );

  // Macro forms, the line widths of the flit units
  ring_harness #(
      .Width(512),
      .Depth(16)
  ) u_ring_line (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[2]),
      .pops_o(pops[2]),
      .full_pops_o(full_pops[2]),
      .done_o(done[2])
  );
  ring_harness #(
      .Width(576),
      .Depth(64)
  ) u_ring_strobed (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[3]),
      .pops_o(pops[3]),
      .full_pops_o(full_pops[3]),
      .done_o(done[3])
  );

  initial begin
    int unsigned total_errors;
    total_errors = 0;
    @(posedge rst_n);
    for (int unsigned i = 0; i < NumHarnesses; i++) begin
      wait (done[i] === 1'b1);
    end
    @(posedge clk);
    for (int unsigned i = 0; i < NumHarnesses; i++) begin
      total_errors += errors[i];
      if (pops[i] < 1000 || full_pops[i] < 100) begin
        $error("harness %0d moved only %0d words, %0d of them while full", i, pops[i],
               full_pops[i]);
        total_errors++;
      end
      $display("harness %0d: %0d words, %0d while full", i, pops[i], full_pops[i]);
    end
    $display("tb_ring: %0d harnesses, %0d errors", NumHarnesses, total_errors);
    if (total_errors != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
