// Flip-flop FIFO that takes up to PushMax words and gives up to PopMax words per cycle. The
// oldest PopMax words are always visible on peek_data_o, and the caller pops a count of them.
// Depth must be a power of two so that the pointers wrap by themselves.

`include "tl_assert.svh"

module tl_flit_pack_wide_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned Depth = 16,
    parameter int unsigned PushMax = 4,
    parameter int unsigned PopMax = 4,
    localparam int unsigned PtrWidth = $clog2(Depth),
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned PushCountWidth = $clog2(PushMax + 1),
    localparam int unsigned PopCountWidth = $clog2(PopMax + 1)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      flush_i,
    input  logic [PushCountWidth-1:0] push_count_i,
    input  T                          push_data_i [PushMax],
    input  logic [ PopCountWidth-1:0] pop_count_i,
    output T                          peek_data_o [ PopMax],
    output logic [    CountWidth-1:0] count_o
);

  T                      storage_q   [Depth];
  logic [  PtrWidth-1:0] write_ptr_q;
  logic [  PtrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] count_q;

  assign count_o = count_q;

  for (genvar i = 0; i < PopMax; i++) begin : g_peek
    logic [PtrWidth-1:0] index;
    assign index          = read_ptr_q + PtrWidth'(i);
    assign peek_data_o[i] = storage_q[index];
  end

  // Pointers and occupancy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else if (flush_i) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      write_ptr_q <= write_ptr_q + PtrWidth'(push_count_i);
      read_ptr_q  <= read_ptr_q + PtrWidth'(pop_count_i);
      count_q     <= count_q + CountWidth'(push_count_i) - CountWidth'(pop_count_i);
    end
  end

  // Storage, each entry picks its word by its distance from the write pointer
  for (genvar e = 0; e < Depth; e++) begin : g_entry
    logic [PtrWidth-1:0] offset;
    assign offset = PtrWidth'(e) - write_ptr_q;

    always_ff @(posedge clk_i) begin
      for (int unsigned i = 0; i < PushMax; i++) begin
        if (offset == PtrWidth'(i) && PushCountWidth'(i) < push_count_i) begin
          storage_q[e] <= push_data_i[i];
        end
      end
    end
  end

  `TL_ASSERT_INIT(DepthPowerOfTwo_A, (1 << PtrWidth) == Depth)
  `TL_ASSERT_INIT(PushFits_A, PushMax <= Depth && PopMax <= Depth)
  `TL_ASSERT(NoOverflow_A, !flush_i |-> 32'(count_q) + 32'(push_count_i) <= Depth)
  `TL_ASSERT(NoUnderflow_A, !flush_i |-> 32'(pop_count_i) <= 32'(count_q))
  `TL_ASSERT(PushBound_A, 32'(push_count_i) <= PushMax)
  `TL_ASSERT(PopBound_A, 32'(pop_count_i) <= PopMax)

endmodule
