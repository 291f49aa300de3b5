// FIFO of wide words in a 1R1W RAM whose read data is the head of the FIFO. Nothing is copied
// into flip-flops on the way out, so a word reaches the output two cycles after it was pushed.
// The head stays on the RAM output until it is popped, and a pop reads the next word in the
// same cycle, so one word per cycle flows once the FIFO holds two.

`include "tl_assert.svh"

module tl_ingress_ram_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned Depth = 8,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned PtrWidth = $clog2(Depth)
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,
    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o
);

  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] head_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_d;
  logic full_q;
  logic head_valid_q;
  logic push;
  logic pop;
  logic read;
  logic [PtrWidth-1:0] read_ptr;

  assign in_ready_o = !full_q;
  assign out_valid_o = head_valid_q;
  assign push = in_valid_i && !full_q;
  assign pop = head_valid_q && out_ready_i;

  // count_q holds only words written before this cycle, so a read never meets the write of
  // its own address
  assign read = pop ? (count_q > CountWidth'(1)) : (!head_valid_q && (count_q != '0));
  assign read_ptr = pop ? head_ptr_q + 1'b1 : head_ptr_q;

  always_comb begin
    count_d = count_q;
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q  <= '0;
      head_ptr_q   <= '0;
      count_q      <= '0;
      full_q       <= 1'b0;
      head_valid_q <= 1'b0;
    end else begin
      count_q <= count_d;
      full_q  <= count_d == FullCount;
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        head_ptr_q <= head_ptr_q + 1'b1;
      end
      if (read) begin
        head_valid_q <= 1'b1;
      end else if (pop) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  tl_ram_1r1w #(
      .Width($bits(T)),
      .Depth(Depth)
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (push),
      .wr_addr_i(write_ptr_q),
      .wr_data_i(in_data_i),
      .rd_en_i  (read),
      .rd_addr_i(read_ptr),
      .rd_data_o(out_data_o)
  );

  `TL_ASSERT_INIT(DepthPowerOfTwo_A, Depth > 1 && (1 << PtrWidth) == Depth)
  `TL_ASSERT(ReadNotWritten_A, read && push |-> read_ptr != write_ptr_q)
  `TL_ASSERT(HeadCounted_A, head_valid_q |-> count_q != '0)
  `TL_ASSERT(OutputHeld_A, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))

endmodule
