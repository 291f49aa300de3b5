// Random traffic and a queue model around one FIFO or spill register
//
// Kind 0 is tl_fifo, 1 is tl_fifo_ram and 2 is tl_spill (which has no flush or count). In the
// streaming phases both sides are always willing, and after a short fill every cycle must pop.

module fifo_harness #(
    parameter int unsigned Kind   = 0,
    parameter int unsigned Width  = 16,
    parameter int unsigned Depth  = 4,
    parameter int unsigned Cycles = 20000
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output int unsigned errors_o,
    output int unsigned pops_o,
    output logic        done_o
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned PhaseCycles = 400;
  localparam int unsigned FillCycles = 8;
  // Depth 1 takes every other cycle, so it is left out of the rate check
  localparam bit CheckRate = (Kind == 2) || (Depth > 1);

  logic                         flush;
  logic                         in_valid;
  logic                         in_ready;
  logic        [     Width-1:0] in_data;
  logic                         out_valid;
  logic                         out_ready;
  logic        [     Width-1:0] out_data;
  logic        [CountWidth-1:0] count;

  logic        [     Width-1:0] model        [$];
  bit                           streaming;
  int unsigned                  phase_cycle;
  int unsigned                  cycle;
  int unsigned                  edge_errors;
  int unsigned                  level_errors;

  if (Kind == 0) begin : g_fifo
    tl_fifo #(
        .T    (logic [Width-1:0]),
        .Depth(Depth)
    ) u_dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o (out_data),
        .count_o    (count)
    );
  end else if (Kind == 1) begin : g_fifo_ram
    tl_fifo_ram #(
        .Width(Width),
        .Depth(Depth)
    ) u_dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o (out_data),
        .count_o    (count)
    );
  end else begin : g_spill
    tl_spill #(
        .T(logic [Width-1:0])
    ) u_dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o (out_data)
    );
    assign count = '0;
  end

  // Stimulus on the falling edge; a word offered is held until taken or flushed
  initial begin
    flush     = 1'b0;
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
    streaming = 1'b0;
    done_o    = 1'b0;
    wait (rst_ni);
    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      phase_cycle = cycle % PhaseCycles;
      streaming   = ((cycle / PhaseCycles) % 3) == 2;
      flush       = (Kind != 2) && !streaming && ($urandom_range(0, 199) == 0);
      if (!in_valid || in_ready || flush) begin
        in_valid = streaming ? 1'b1 : ($urandom_range(0, 99) < 70);
        in_data = Width'({
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom
        });
      end
      // Alternate slow and fast consumers between streaming phases
      out_ready = streaming ?
          1'b1 : ($urandom_range(0, 99) < (((cycle / PhaseCycles) % 3) == 0 ? 30 : 80));
    end
    @(negedge clk_i);
    in_valid  = 1'b0;
    out_ready = 1'b0;
    done_o    = 1'b1;
  end

  // Checks on the rising edge
  always @(posedge clk_i) begin
    if (rst_ni && !done_o) begin
      // The flip-flop FIFO shows its head in the cycle after the push
      if (Kind == 0 && out_valid !== (model.size() != 0)) begin
        $error("kind %0d depth %0d: out_valid %b with %0d words", Kind, Depth, out_valid,
               model.size());
        edge_errors <= edge_errors + 1;
      end
      if (out_valid && out_ready) begin
        pops_o <= pops_o + 1;
        if (model.size() == 0) begin
          $error("kind %0d depth %0d: pop from an empty model", Kind, Depth);
          edge_errors <= edge_errors + 1;
        end else if (out_data !== model[0]) begin
          $error("kind %0d depth %0d: popped %h, expected %h", Kind, Depth, out_data, model[0]);
          edge_errors <= edge_errors + 1;
          void'(model.pop_front());
        end else begin
          void'(model.pop_front());
        end
      end else if (CheckRate && streaming && phase_cycle >= FillCycles) begin
        $error("kind %0d depth %0d: no pop in streaming cycle %0d", Kind, Depth, cycle);
        edge_errors <= edge_errors + 1;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
      end
      if (flush) begin
        model.delete();
      end
    end
  end

  // Occupancy after each edge
  always @(negedge clk_i) begin
    if (rst_ni && !done_o && Kind != 2) begin
      if (32'(count) != model.size()) begin
        $error("kind %0d depth %0d: count %0d, model %0d", Kind, Depth, count, model.size());
        level_errors <= level_errors + 1;
      end
      if (in_ready !== (model.size() < Depth)) begin
        $error("kind %0d depth %0d: in_ready %b with %0d words", Kind, Depth, in_ready,
               model.size());
        level_errors <= level_errors + 1;
      end
    end
  end

  initial begin
    edge_errors  = 0;
    level_errors = 0;
    pops_o       = 0;
  end

  assign errors_o = edge_errors + level_errors;

endmodule
