// Single-port RAM with a read latency of one cycle. A write leaves rd_data_o unchanged, and
// read data stays until the next read. Arrays up to FlopBitsMax bits are flip-flops; larger
// ones are tiled from the PDK's one-port macros, which have no write mask.

`include "tl_assert.svh"

module tl_ram_1rw #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 en_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wr_data_i,
    output logic [    Width-1:0] rd_data_o
);

  localparam int unsigned FlopBitsMax = 4096;
  localparam bit UseMacro = (Width * Depth) > FlopBitsMax;

  if (!UseMacro) begin : g_flops

    logic [Width-1:0] storage_q [Depth];
    logic [Width-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        storage_q[addr_i] <= wr_data_i;
      end
    end

    // Clamp the read index when Depth is no power of two, so no read passes the end
    if ((1 << AddrWidth) == Depth) begin : g_read_full_range
      always_ff @(posedge clk_i) begin
        if (en_i && !we_i) begin
          rd_data_q <= storage_q[addr_i];
        end
      end
    end else begin : g_read_clamped
      localparam logic [AddrWidth-1:0] LastAddr = AddrWidth'(Depth - 1);

      always_ff @(posedge clk_i) begin
        if (en_i && !we_i) begin
          rd_data_q <= storage_q[(addr_i>LastAddr)?LastAddr : addr_i];
        end
      end
    end

    assign rd_data_o = rd_data_q;

  end else begin : g_macros

    // Tile shape: every macro but the 64x256 one has the same density, so we take the
    // largest that fits and the narrow 256-deep tile where the width is no multiple of 256
    localparam int unsigned TileDepth =
        (Depth > 1024) ? 2048 : (Depth > 128) ? 256 : (Depth > 64) ? 128 : 64;
    localparam int unsigned TileWidth =
        (TileDepth == 2048) ? 39 :
        (TileDepth == 256) ? (((Width % 256) == 0) ? 256 : 32) :
        (TileDepth == 128) ? 64 : 28;
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedWidth = Columns * TileWidth;

    logic [TileAddrWidth-1:0] tile_addr;
    logic [RowWidth-1:0] row_sel;
    logic [PaddedWidth-1:0] wr_data_padded;
    // Upper bits of the last column are unused when Width is not a multiple of TileWidth
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PaddedWidth-1:0] rd_data_rows[1<<RowWidth];
    /* verilator lint_on UNUSEDSIGNAL */

    // Address split
    if (Rows > 1) begin : g_rows
      assign tile_addr = addr_i[TileAddrWidth-1:0];
      assign row_sel   = addr_i[AddrWidth-1:TileAddrWidth];
    end else begin : g_one_row
      assign tile_addr = TileAddrWidth'(addr_i);
      assign row_sel   = '0;
    end

    assign wr_data_padded = PaddedWidth'(wr_data_i);

    if (Rows > 1) begin : g_row_mux
      logic [RowWidth-1:0] rd_row_q;

      // Row of the last read, held with the macro outputs
      always_ff @(posedge clk_i) begin
        if (en_i && !we_i) begin
          rd_row_q <= row_sel;
        end
      end

      assign rd_data_o = rd_data_rows[rd_row_q][Width-1:0];
    end else begin : g_no_row_mux
      assign rd_data_o = rd_data_rows[0][Width-1:0];
    end

    // Rows past the end read as zero
    for (genvar row = Rows; row < (1 << RowWidth); row++) begin : g_unused_row
      assign rd_data_rows[row] = '0;
    end

    // Macro array
    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic en_row;

      assign en_row = en_i && (row_sel == RowWidth'(row));

      for (genvar column = 0; column < Columns; column++) begin : g_column
        logic [TileWidth-1:0] tile_wr_data;
        logic [TileWidth-1:0] tile_rd_data;

        assign tile_wr_data = wr_data_padded[column*TileWidth+:TileWidth];
        assign rd_data_rows[row][column*TileWidth+:TileWidth] = tile_rd_data;

        if (TileDepth == 2048) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (en_row),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wr_data),
              .rd_out (tile_rd_data)
          );
        end else if (TileDepth == 256 && TileWidth == 256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (en_row),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wr_data),
              .rd_out (tile_rd_data)
          );
        end else if (TileDepth == 256) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (en_row),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wr_data),
              .rd_out (tile_rd_data)
          );
        end else if (TileDepth == 128) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (en_row),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wr_data),
              .rd_out (tile_rd_data)
          );
        end else begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk_i),
              .ce_in  (en_row),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wr_data),
              .rd_out (tile_rd_data)
          );
        end
      end
    end

  end

  `TL_ASSERT_INIT(ShapeNonZero_A, Width > 0 && Depth > 0)

  // Addresses past the end exist only when Depth is no power of two
  if ((1 << AddrWidth) != Depth) begin : g_addr_checks
    `TL_ASSERT_CLK(AddrInRange_A, en_i |-> addr_i < AddrWidth'(Depth), clk_i, 1'b1)
  end

endmodule
