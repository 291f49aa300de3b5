// Round-robin arbiter with a combinational grant. A registered thermometer mask marks the
// requesters above the last one served; we search the masked requests and then all requests
// as one double-width vector, so the lowest hit gives the next requester at or after the
// pointer. advance_i moves the mask past the granted requester.

`include "tl_assert.svh"

module tl_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [       N-1:0] req_i,
    input  logic                advance_i,
    output logic [       N-1:0] gnt_o,
    output logic                gnt_valid_o,
    output logic [IdxWidth-1:0] gnt_idx_o
);

  // Search vector padded to a power of two
  localparam int unsigned Levels = $clog2(2 * N);
  localparam int unsigned SearchWidth = 1 << Levels;

  logic [N-1:0] above_q;
  logic [N-1:0] above_d;
  logic [SearchWidth-1:0] search;
  logic first_found;

  assign search = SearchWidth'({req_i, req_i & above_q});

  // Lowest set bit, as a tree of pairwise picks
  always_comb begin
    logic [SearchWidth-1:0] found_level;
    logic [SearchWidth-1:0][IdxWidth-1:0] idx_level;
    found_level = search;
    for (int unsigned i = 0; i < SearchWidth; i++) begin
      idx_level[i] = (i < N) ? IdxWidth'(i) : (i < 2 * N) ? IdxWidth'(i - N) : '0;
    end
    for (int unsigned level = 0; level < Levels; level++) begin
      for (int unsigned i = 0; i < (SearchWidth >> (level + 1)); i++) begin
        idx_level[i]   = found_level[2*i] ? idx_level[2*i] : idx_level[2*i+1];
        found_level[i] = found_level[2*i] || found_level[2*i+1];
      end
    end
    first_found = found_level[0];
    gnt_idx_o   = idx_level[0];
  end

  assign gnt_valid_o = first_found;

  always_comb begin
    gnt_o = '0;
    if (first_found) begin
      gnt_o[gnt_idx_o] = 1'b1;
    end
  end

  // Requesters strictly above the winner go first next time
  always_comb begin
    above_d = above_q;
    if (advance_i && first_found) begin
      for (int unsigned i = 0; i < N; i++) begin
        above_d[i] = (IdxWidth'(i) > gnt_idx_o);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '0;
    end else begin
      above_q <= above_d;
    end
  end

  `TL_ASSERT_INIT(RequestersNonZero_A, N > 0)
  `TL_ASSERT(GrantOneHot_A, $onehot0(gnt_o))
  `TL_ASSERT(GrantOnlyRequester_A, (gnt_o & ~req_i) == '0)
  `TL_ASSERT(GrantWhenRequested_A, gnt_valid_o == (|req_i))
  `TL_ASSERT(GrantIndexMatches_A, gnt_valid_o |-> gnt_o[gnt_idx_o])

endmodule
