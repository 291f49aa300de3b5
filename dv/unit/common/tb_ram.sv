// RAM wrappers in flip-flops and in every macro tiling they use

module tb_ram;

  localparam int unsigned NumHarnesses = 14;

  logic clk;
  logic rst_n;
  int unsigned errors[NumHarnesses];
  int unsigned reads[NumHarnesses];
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

  // One read, one write port: flops, 128x64, 64x64 and 32x46 tiles, rows no power of two
  ram_harness #(
      .Kind (0),
      .Width(8),
      .Depth(3)
  ) u_1r1w_flops (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[0]),
      .reads_o(reads[0]),
      .done_o(done[0])
  );
  ram_harness #(
      .Kind (0),
      .Width(64),
      .Depth(64)
  ) u_1r1w_4096 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[1]),
      .reads_o(reads[1]),
      .done_o(done[1])
  );
  ram_harness #(
      .Kind (0),
      .Width(512),
      .Depth(512)
  ) u_1r1w_512x512 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[2]),
      .reads_o(reads[2]),
      .done_o(done[2])
  );
  ram_harness #(
      .Kind (0),
      .Width(100),
      .Depth(300)
  ) u_1r1w_300x100 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[3]),
      .reads_o(reads[3]),
      .done_o(done[3])
  );
  ram_harness #(
      .Kind (0),
      .Width(130),
      .Depth(40)
  ) u_1r1w_40x130 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[4]),
      .reads_o(reads[4]),
      .done_o(done[4])
  );
  ram_harness #(
      .Kind (0),
      .Width(300),
      .Depth(20)
  ) u_1r1w_20x300 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[5]),
      .reads_o(reads[5]),
      .done_o(done[5])
  );

  // One port: flops, 2048x39, 256x256, 256x32, 128x64 and 64x28 tiles
  ram_harness #(
      .Kind (1),
      .Width(8),
      .Depth(3)
  ) u_1rw_flops (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[6]),
      .reads_o(reads[6]),
      .done_o(done[6])
  );
  ram_harness #(
      .Kind (1),
      .Width(8),
      .Depth(3000)
  ) u_1rw_3000x8 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[7]),
      .reads_o(reads[7]),
      .done_o(done[7])
  );
  ram_harness #(
      .Kind (1),
      .Width(512),
      .Depth(256)
  ) u_1rw_256x512 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[8]),
      .reads_o(reads[8]),
      .done_o(done[8])
  );
  ram_harness #(
      .Kind (1),
      .Width(100),
      .Depth(300)
  ) u_1rw_300x100 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[9]),
      .reads_o(reads[9]),
      .done_o(done[9])
  );
  ram_harness #(
      .Kind (1),
      .Width(64),
      .Depth(100)
  ) u_1rw_100x64 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[10]),
      .reads_o(reads[10]),
      .done_o(done[10])
  );
  ram_harness #(
      .Kind (1),
      .Width(300),
      .Depth(20)
  ) u_1rw_20x300 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[11]),
      .reads_o(reads[11]),
      .done_o(done[11])
  );
  ram_harness #(
      .Kind (1),
      .Width(64),
      .Depth(64)
  ) u_1rw_4096 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[12]),
      .reads_o(reads[12]),
      .done_o(done[12])
  );
  ram_harness #(
      .Kind (1),
      .Width(1024),
      .Depth(600)
  ) u_1rw_600x1024 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[13]),
      .reads_o(reads[13]),
      .done_o(done[13])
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
      if (reads[i] < 1000) begin
        $error("harness %0d made only %0d reads", i, reads[i]);
        total_errors++;
      end
    end
    $display("tb_ram: %0d harnesses, %0d errors", NumHarnesses, total_errors);
    if (total_errors != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
