// FIFO in a 1R1W RAM with first-word fall-through. The RAM output always lands in a small
// flip-flop prefetch FIFO, which keeps one read in flight while the consumer drains it, so
// one push and one pop per cycle are sustained. A push into an empty FIFO bypasses the RAM.

`include "tl_assert.svh"

module tl_fifo_ram #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 256,
    parameter bit ForceMacro = 1'b0,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  in_valid_i,
    output logic                  in_ready_o,
    input  logic [     Width-1:0] in_data_i,
    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output logic [     Width-1:0] out_data_o,
    output logic [CountWidth-1:0] count_o
);

  // Three prefetch slots cover a read in flight plus the pop of the same cycle without
  // looking at out_ready_i
  localparam int unsigned PrefetchDepth = 3;
  localparam int unsigned PrefetchCountWidth = $clog2(PrefetchDepth + 1);
  localparam logic [AddrWidth-1:0] LastAddr = AddrWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_d;
  logic full_q;
  logic [CountWidth-1:0] ram_count_q;
  logic [CountWidth-1:0] ram_count_d;
  logic [AddrWidth-1:0] write_addr_q;
  logic [AddrWidth-1:0] read_addr_q;
  logic read_pending_q;
  logic [PrefetchCountWidth-1:0] prefetch_count;
  logic [PrefetchCountWidth-1:0] prefetch_used;
  logic [Width-1:0] ram_rd_data;
  logic push;
  logic pop;
  logic bypass;
  logic ram_write;
  logic ram_read;
  logic prefetch_push;
  logic [Width-1:0] prefetch_data;
  logic prefetch_in_ready;

  assign in_ready_o = !full_q;
  assign count_o = count_q;
  assign push = in_valid_i && !full_q;
  assign pop = out_valid_o && out_ready_i;

  // Steering: bypass only when nothing older sits in the RAM or is being read from it
  assign prefetch_used = prefetch_count + PrefetchCountWidth'(read_pending_q);
  assign bypass = push && (ram_count_q == '0) && !read_pending_q &&
      (prefetch_count < PrefetchCountWidth'(PrefetchDepth));
  assign ram_write = push && !bypass;
  assign ram_read = (ram_count_q != '0) && (prefetch_used < PrefetchCountWidth'(PrefetchDepth));

  assign prefetch_push = read_pending_q || bypass;
  assign prefetch_data = read_pending_q ? ram_rd_data : in_data_i;

  always_comb begin
    count_d = count_q;
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end

    ram_count_d = ram_count_q;
    if (ram_write && !ram_read) begin
      ram_count_d = ram_count_q + 1'b1;
    end else if (ram_read && !ram_write) begin
      ram_count_d = ram_count_q - 1'b1;
    end

    if (flush_i) begin
      count_d     = '0;
      ram_count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q        <= '0;
      full_q         <= 1'b0;
      ram_count_q    <= '0;
      write_addr_q   <= '0;
      read_addr_q    <= '0;
      read_pending_q <= 1'b0;
    end else begin
      count_q        <= count_d;
      full_q         <= (count_d == FullCount);
      ram_count_q    <= ram_count_d;
      read_pending_q <= ram_read && !flush_i;
      if (flush_i) begin
        write_addr_q <= '0;
        read_addr_q  <= '0;
      end else begin
        if (ram_write) begin
          write_addr_q <= (write_addr_q == LastAddr) ? '0 : write_addr_q + 1'b1;
        end
        if (ram_read) begin
          read_addr_q <= (read_addr_q == LastAddr) ? '0 : read_addr_q + 1'b1;
        end
      end
    end
  end

  tl_ram_1r1w #(
      .Width(Width),
      .Depth(Depth),
      .ForceMacro(ForceMacro)
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (ram_write),
      .wr_addr_i(write_addr_q),
      .wr_data_i(in_data_i),
      .rd_en_i  (ram_read),
      .rd_addr_i(read_addr_q),
      .rd_data_o(ram_rd_data)
  );

  tl_fifo #(
      .T    (logic [Width-1:0]),
      .Depth(PrefetchDepth)
  ) u_prefetch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (prefetch_push),
      .in_ready_o (prefetch_in_ready),
      .in_data_i  (prefetch_data),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (prefetch_count)
  );

  `TL_ASSERT_INIT(DepthNonZero_A, Depth > 0)
  `TL_ASSERT(PrefetchNeverRefuses_A, prefetch_push |-> prefetch_in_ready)
  `TL_ASSERT(NoPushWhenFull_A, push |-> count_q < FullCount)
  `TL_ASSERT(NoPopWhenEmpty_A, pop |-> count_q != '0)
  `TL_ASSERT(CountsAgree_A,
             count_q == ram_count_q + CountWidth'(read_pending_q) + CountWidth'(prefetch_count))
  `TL_ASSERT(OutputHeld_A, out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable
                           (out_data_o))

endmodule
