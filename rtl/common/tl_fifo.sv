// Flip-flop FIFO with first-word fall-through. in_ready_o is the registered not-full flag and
// never looks at out_ready_i, so a full FIFO refuses a push even in a cycle that pops. A depth
// of 2 or more therefore sustains one word per cycle, and depth 1 passes every other cycle.

`include "tl_assert.svh"

module tl_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned Depth = 2,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  in_valid_i,
    output logic                  in_ready_o,
    input  T                      in_data_i,
    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output T                      out_data_o,
    output logic [CountWidth-1:0] count_o
);

  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  T                      storage_q   [Depth];
  logic [  PtrWidth-1:0] write_ptr_q;
  logic [  PtrWidth-1:0] write_ptr_d;
  logic [  PtrWidth-1:0] read_ptr_q;
  logic [  PtrWidth-1:0] read_ptr_d;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_d;
  logic                  full_q;
  logic                  full_d;
  logic                  empty_q;
  logic                  empty_d;
  logic                  push;
  logic                  pop;

  assign in_ready_o  = !full_q;
  assign out_valid_o = !empty_q;
  // Clamp the read index when Depth is no power of two, so no read passes the end
  if ((1 << PtrWidth) == Depth) begin : g_read_full_range
    assign out_data_o = storage_q[read_ptr_q];
  end else begin : g_read_clamped
    assign out_data_o = storage_q[(read_ptr_q>LastPtr)?LastPtr : read_ptr_q];
  end
  assign count_o = count_q;

  assign push    = in_valid_i && !full_q;
  assign pop     = out_ready_i && !empty_q;

  // Pointers and occupancy
  always_comb begin
    write_ptr_d = write_ptr_q;
    read_ptr_d  = read_ptr_q;
    count_d     = count_q;

    if (push) begin
      write_ptr_d = (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;
    end
    if (pop) begin
      read_ptr_d = (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;
    end
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end

    if (flush_i) begin
      write_ptr_d = '0;
      read_ptr_d  = '0;
      count_d     = '0;
    end

    full_d  = (count_d == FullCount);
    empty_d = (count_d == '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      full_q      <= 1'b0;
      empty_q     <= 1'b1;
    end else begin
      write_ptr_q <= write_ptr_d;
      read_ptr_q  <= read_ptr_d;
      count_q     <= count_d;
      full_q      <= full_d;
      empty_q     <= empty_d;
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_ptr_q] <= in_data_i;
    end
  end

  `TL_ASSERT_INIT(DepthNonZero_A, Depth > 0)
  `TL_ASSERT(NoPushWhenFull_A, push |-> count_q < FullCount)
  `TL_ASSERT(NoPopWhenEmpty_A, pop |-> count_q != '0)
  `TL_ASSERT(FlagsMatchCount_A, (full_q == (count_q == FullCount)) && (empty_q == (count_q == '0)))
  `TL_ASSERT(OutputHeld_A, out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable
                           (out_data_o))

endmodule
