// Random pushes, pops and flushes against a queue model of one tl_ring

module ring_harness #(
    parameter int unsigned Width  = 32,
    parameter int unsigned Depth  = 16,
    parameter int unsigned Cycles = 20000
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output int unsigned errors_o,
    output int unsigned pops_o,
    output int unsigned full_pops_o,
    output logic        done_o
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned PhaseCycles = 500;

  logic                         flush;
  logic                         push;
  logic        [     Width-1:0] push_data;
  logic                         pop;
  logic        [     Width-1:0] pop_data;
  logic                         valid;
  logic        [CountWidth-1:0] count;

  logic        [     Width-1:0] model     [$];
  logic        [     Width-1:0] last_word;
  bit                           have_word;
  int unsigned                  errors;

  tl_ring #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .push_i     (push),
      .push_data_i(push_data),
      .pop_i      (pop),
      .pop_data_o (pop_data),
      .valid_o    (valid),
      .count_o    (count)
  );

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word = '0;
    for (int unsigned i = 0; i < Width; i += 32) begin
      word = (word << 32) | Width'($urandom);
    end
    return word;
  endfunction

  // Stimulus on the falling edge, from the model's occupancy
  initial begin
    int unsigned phase;
    flush     = 1'b0;
    push      = 1'b0;
    pop       = 1'b0;
    push_data = '0;
    done_o    = 1'b0;
    wait (rst_ni);
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      phase = (cycle / PhaseCycles) % 4;
      unique case (phase)
        // Light and heavy random traffic with flushes
        0, 1: begin
          flush = ($urandom_range(0, 299) == 0);
          pop   = (model.size() != 0) && ($urandom_range(0, 99) < (phase == 0 ? 70 : 30));
          push  = (model.size() < Depth) && ($urandom_range(0, 99) < 60);
        end
        // Fill up and stay at the full mark. A full ring takes no push even while it pops.
        2: begin
          flush = 1'b0;
          pop   = (model.size() == Depth);
          push  = (model.size() < Depth);
        end
        // Drain, then pop every word in the cycle after its push
        default: begin
          flush = 1'b0;
          pop   = (model.size() != 0);
          push  = (model.size() < 2);
        end
      endcase
      push_data = random_word();
    end
    @(negedge clk_i);
    flush  = 1'b0;
    push   = 1'b0;
    pop    = 1'b0;
    done_o = 1'b1;
  end

  // Read data and model on the rising edge
  always @(posedge clk_i) begin
    if (rst_ni && !done_o) begin
      if (have_word && pop_data !== last_word) begin
        $error("depth %0d width %0d: read %h, expected %h", Depth, Width, pop_data, last_word);
        errors++;
      end
      if (flush) begin
        model.delete();
      end else begin
        if (pop) begin
          if (model.size() == Depth) begin
            full_pops_o++;
          end
          last_word = model.pop_front();
          have_word = 1'b1;
          pops_o++;
        end
        if (push) begin
          model.push_back(push_data);
        end
      end
    end
  end

  // Occupancy after each edge
  always @(negedge clk_i) begin
    if (rst_ni && !done_o) begin
      if (32'(count) != model.size() || valid !== (model.size() != 0)) begin
        $error("depth %0d width %0d: count %0d valid %b, model %0d", Depth, Width, count, valid,
               model.size());
        errors++;
      end
    end
  end

  initial begin
    errors      = 0;
    pops_o      = 0;
    full_pops_o = 0;
    have_word   = 1'b0;
  end

  assign errors_o = errors;

endmodule
