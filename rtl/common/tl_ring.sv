// Ring buffer in a 1R1W RAM, with the popped word on pop_data_o from the cycle after the pop

`include "tl_assert.svh"

module tl_ring #(
    parameter int unsigned Width = 512,
    parameter int unsigned Depth = 16,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  push_i,
    input  logic [     Width-1:0] push_data_i,
    input  logic                  pop_i,
    output logic [     Width-1:0] pop_data_o,
    output logic                  valid_o,
    output logic [CountWidth-1:0] count_o
);

  logic [ AddrWidth-1:0] write_addr_q;
  logic [ AddrWidth-1:0] read_addr_q;
  logic [CountWidth-1:0] count_q;
  logic                  write;
  logic                  read;

  // Nothing moves in the flush cycle
  assign write = push_i && !flush_i;
  assign read = pop_i && !flush_i;

  assign valid_o = (count_q != '0);
  assign count_o = count_q;

  // Pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q <= '0;
      read_addr_q  <= '0;
      count_q      <= '0;
    end else if (flush_i) begin
      write_addr_q <= '0;
      read_addr_q  <= '0;
      count_q      <= '0;
    end else begin
      if (write) begin
        write_addr_q <= write_addr_q + 1'b1;
      end
      if (read) begin
        read_addr_q <= read_addr_q + 1'b1;
      end
      if (write && !read) begin
        count_q <= count_q + 1'b1;
      end else if (read && !write) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // A full ring refuses a push even in a cycle that pops. The push would write the address
  // being read, and the macro views do not promise the old word for that case.
  tl_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (write),
      .wr_addr_i(write_addr_q),
      .wr_data_i(push_data_i),
      .rd_en_i  (read),
      .rd_addr_i(read_addr_q),
      .rd_data_o(pop_data_o)
  );

  `TL_ASSERT_INIT(DepthPowerOfTwo_A, Depth > 1 && (1 << AddrWidth) == Depth)
  `TL_ASSERT(NoUnderflow_A, pop_i && !flush_i |-> count_q != '0)
  `TL_ASSERT(NoOverflow_A, push_i && !flush_i |-> 32'(count_q) < Depth)
  `TL_ASSERT(NoSameAddress_A, write && read |-> write_addr_q != read_addr_q)
  `TL_ASSERT(CountBound_A, 32'(count_q) <= Depth)
  `TL_ASSERT_KNOWN(PushKnown_A, push_i)
  `TL_ASSERT_KNOWN(PopKnown_A, pop_i)

endmodule
