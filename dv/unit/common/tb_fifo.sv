// FIFOs and the spill register under random and streaming traffic

module tb_fifo;

  localparam int unsigned NumHarnesses = 10;

  logic clk;
  logic rst_n;
  int unsigned errors[NumHarnesses];
  int unsigned pops[NumHarnesses];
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

  // Flip-flop FIFOs, including depth 1 and depths that are no power of two
  fifo_harness #(
      .Kind (0),
      .Width(8),
      .Depth(1)
  ) u_fifo_1 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[0]),
      .pops_o(pops[0]),
      .done_o(done[0])
  );
  fifo_harness #(
      .Kind (0),
      .Width(8),
      .Depth(2)
  ) u_fifo_2 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[1]),
      .pops_o(pops[1]),
      .done_o(done[1])
  );
  fifo_harness #(
      .Kind (0),
      .Width(33),
      .Depth(3)
  ) u_fifo_3 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[2]),
      .pops_o(pops[2]),
      .done_o(done[2])
  );
  fifo_harness #(
      .Kind (0),
      .Width(16),
      .Depth(8)
  ) u_fifo_8 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[3]),
      .pops_o(pops[3]),
      .done_o(done[3])
  );

  // RAM FIFOs in flip-flops, in one macro row, and in macro rows that are no power of two
  fifo_harness #(
      .Kind (1),
      .Width(8),
      .Depth(1)
  ) u_fifo_ram_1 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[4]),
      .pops_o(pops[4]),
      .done_o(done[4])
  );
  fifo_harness #(
      .Kind (1),
      .Width(16),
      .Depth(5)
  ) u_fifo_ram_5 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[5]),
      .pops_o(pops[5]),
      .done_o(done[5])
  );
  fifo_harness #(
      .Kind (1),
      .Width(100),
      .Depth(64)
  ) u_fifo_ram_64 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[6]),
      .pops_o(pops[6]),
      .done_o(done[6])
  );
  fifo_harness #(
      .Kind (1),
      .Width(72),
      .Depth(300)
  ) u_fifo_ram_300 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[7]),
      .pops_o(pops[7]),
      .done_o(done[7])
  );

  // Spill registers
  fifo_harness #(
      .Kind (2),
      .Width(1),
      .Depth(2)
  ) u_spill_1 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[8]),
      .pops_o(pops[8]),
      .done_o(done[8])
  );
  fifo_harness #(
      .Kind (2),
      .Width(300),
      .Depth(2)
  ) u_spill_300 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[9]),
      .pops_o(pops[9]),
      .done_o(done[9])
  );

  initial begin
    int unsigned total_errors;
    total_errors = 0;
    // Harness outputs are random until reset, so wait for its release first
    @(posedge rst_n);
    for (int unsigned i = 0; i < NumHarnesses; i++) begin
      wait (done[i] === 1'b1);
    end
    @(posedge clk);
    for (int unsigned i = 0; i < NumHarnesses; i++) begin
      total_errors += errors[i];
      if (pops[i] < 1000) begin
        $error("harness %0d moved only %0d words", i, pops[i]);
        total_errors++;
      end
    end
    for (int unsigned i = 0; i < NumHarnesses; i++) begin
      $display("harness %0d: %0d words", i, pops[i]);
    end
    $display("tb_fifo: %0d harnesses, %0d errors", NumHarnesses, total_errors);
    if (total_errors != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
