// Round-robin arbiter fairness at two sizes

`include "tl_assert.svh"

module arb_props #(
    parameter int unsigned StimWidth = 64
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [StimWidth-1:0] stim_i,
    output logic                 progress_o
);

  localparam int unsigned NumArbiters = 2;
  localparam int unsigned MaxRequesters = 4;

  // Reset in the first cycle
  logic initialized_q = 1'b0;

  always_ff @(posedge clk_i) begin
    initialized_q <= 1'b1;
  end

  always_comb begin
    if (!initialized_q) begin
      `TL_ASSUME_IMM(StartInReset_M, !rst_ni)
    end
  end

  logic [NumArbiters-1:0] granted;

  for (genvar arbiter = 0; arbiter < NumArbiters; arbiter++) begin : g_arbiter
    localparam int unsigned N = MaxRequesters - 1 + arbiter;
    localparam int unsigned IdxWidth = $clog2(N);
    localparam int unsigned StimBase = arbiter * 8;
    localparam int unsigned WaitWidth = $clog2(N + 1);

    logic [N-1:0] req;
    logic advance;
    logic [N-1:0] gnt;
    logic gnt_valid;
    logic [IdxWidth-1:0] gnt_idx;
    logic [N-1:0][WaitWidth-1:0] wait_q;
    logic [N-1:0] overtaken;

    assign req     = stim_i[StimBase+:N];
    assign advance = stim_i[StimBase+N];

    tl_rr_arb #(
        .N(N)
    ) u_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (req),
        .advance_i  (advance),
        .gnt_o      (gnt),
        .gnt_valid_o(gnt_valid),
        .gnt_idx_o  (gnt_idx)
    );

    // Accepted grants that went to someone else while this requester kept asking
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q <= '0;
      end else begin
        for (int unsigned i = 0; i < N; i++) begin
          if (!req[i] || (advance && gnt[i])) begin
            wait_q[i] <= '0;
          end else if (advance && gnt_valid && (wait_q[i] != '1)) begin
            wait_q[i] <= wait_q[i] + 1'b1;
          end
        end
      end
    end

    // A requester that keeps asking waits for at most one grant to each other requester
    for (genvar i = 0; i < N; i++) begin : g_requester
      assign overtaken[i] = wait_q[i] >= WaitWidth'(N);
    end

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        `TL_ASSERT_IMM(GrantOneHot_A, (gnt & (gnt - 1'b1)) == '0)
        `TL_ASSERT_IMM(GrantOnlyRequester_A, (gnt & ~req) == '0)
        `TL_ASSERT_IMM(GrantWhenRequested_A, gnt_valid == (|req))
        `TL_ASSERT_IMM(GrantIndexMatches_A, !gnt_valid || gnt[gnt_idx])
        `TL_ASSERT_IMM(NoOvertakeBeyondOthers_A, overtaken == '0)
      end
    end

    `TL_ASSERT(GrantOneHot_C, (gnt & (gnt - 1'b1)) == '0)
    `TL_ASSERT(GrantOnlyRequester_C, (gnt & ~req) == '0)
    `TL_ASSERT(GrantWhenRequested_C, gnt_valid == (|req))
    `TL_ASSERT(GrantIndexMatches_C, !gnt_valid || gnt[gnt_idx])
    `TL_ASSERT(NoOvertakeBeyondOthers_C, overtaken == '0)

    assign granted[arbiter] = advance && gnt_valid;
  end

  assign progress_o = |granted;

  // Only the low stimulus bits are used
  logic unused_stim;
  assign unused_stim = ^stim_i[StimWidth-1:16];

endmodule
