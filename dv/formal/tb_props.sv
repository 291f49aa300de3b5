// Random stimulus for a proof harness, so that its properties also run in the simulator

`ifndef TL_PROPS_HARNESS
`define TL_PROPS_HARNESS fifo_props
`endif

module tb_props;

  localparam int unsigned StimWidth = 64;
  localparam int unsigned DefaultCycles = 20000;
  localparam int unsigned ResetCycles = 3;
  // One cycle in this many is a reset, so every harness also sees reset under traffic
  localparam int unsigned ResetOdds = 4096;

  logic clk;
  logic rst_n;
  logic [StimWidth-1:0] stim;
  logic progress;
  int unsigned cycles;
  int unsigned checked = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  `TL_PROPS_HARNESS #(
      .StimWidth(StimWidth)
  ) u_harness (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .stim_i    (stim),
      .progress_o(progress)
  );

  always_ff @(posedge clk) begin
    if (rst_n && progress) begin
      checked <= checked + 1;
    end
  end

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = DefaultCycles;
    end
    rst_n = 1'b0;
    stim  = '0;
    repeat (ResetCycles) @(posedge clk);

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      rst_n = ($urandom_range(ResetOdds - 1) != 0);
      stim  = {$urandom(), $urandom()};
    end
    @(negedge clk);

    // A harness that never reaches its checked events has tested nothing
    if (checked < cycles / 100) begin
      $error("only %0d checked events in %0d cycles", checked, cycles);
      $display("TEST FAILED");
    end else begin
      $display("%0d checked events in %0d cycles", checked, cycles);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
