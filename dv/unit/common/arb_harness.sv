// Random requests against a round-robin model of one arbiter

module arb_harness #(
    parameter int unsigned N = 4,
    parameter int unsigned Cycles = 20000
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output int unsigned errors_o,
    output int unsigned grants_o,
    output logic        done_o
);

  localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1;

  logic [N-1:0] req;
  logic advance;
  logic [N-1:0] gnt;
  logic gnt_valid;
  logic [IdxWidth-1:0] gnt_idx;

  // Model: the first requester at or after next_start wins
  int unsigned next_start;
  int unsigned expected;
  bit expected_valid;
  int unsigned edge_errors;
  int unsigned served[N];

  tl_rr_arb #(
      .N(N)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req),
      .advance_i  (advance),
      .gnt_o      (gnt),
      .gnt_valid_o(gnt_valid),
      .gnt_idx_o  (gnt_idx)
  );

  // Sparse, dense and full request patterns in turn
  initial begin
    req     = '0;
    advance = 1'b0;
    done_o  = 1'b0;
    wait (rst_ni);
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      for (int unsigned i = 0; i < N; i++) begin
        case ((cycle / 500) % 3)
          0: req[i] = $urandom_range(0, 99) < 10;
          1: req[i] = $urandom_range(0, 99) < 60;
          default: req[i] = 1'b1;
        endcase
      end
      advance = $urandom_range(0, 99) < 75;
    end
    @(negedge clk_i);
    req    = '0;
    done_o = 1'b1;
  end

  always_comb begin
    expected_valid = 1'b0;
    expected = 0;
    for (int unsigned k = 0; k < N; k++) begin
      if (!expected_valid && req[(next_start+k)%N]) begin
        expected_valid = 1'b1;
        expected = (next_start + k) % N;
      end
    end
  end

  // Grant against the model at each edge, then advance the model
  always @(posedge clk_i) begin
    if (rst_ni && !done_o) begin
      if (gnt_valid !== expected_valid ||
          (expected_valid && (32'(gnt_idx) != expected || gnt !== (N'(1) << expected)))) begin
        $error("N=%0d: req %b start %0d: grant %b (%0d, valid %b), expected %0d (valid %b)", N,
               req, next_start, gnt, gnt_idx, gnt_valid, expected, expected_valid);
        edge_errors <= edge_errors + 1;
      end
    end
    if (rst_ni && !done_o && advance && expected_valid) begin
      next_start <= (expected + 1) % N;
      served[expected] <= served[expected] + 1;
      grants_o <= grants_o + 1;
    end
  end

  // Every requester is served when all request
  final begin
    for (int unsigned i = 0; i < N; i++) begin
      if (served[i] == 0) begin
        $error("N=%0d: requester %0d never served", N, i);
      end
    end
  end

  initial begin
    next_start  = 0;
    grants_o    = 0;
    edge_errors = 0;
    for (int unsigned i = 0; i < N; i++) begin
      served[i] = 0;
    end
  end

  assign errors_o = edge_errors;

endmodule
