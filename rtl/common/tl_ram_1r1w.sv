// RAM with one read and one write port and a read latency of one cycle. Read data stays on
// rd_data_o until the next read. A read and a write of the same address in one cycle return
// the old data. Arrays up to FlopBitsMax bits are flip-flops, and larger ones, or any with
// ForceMacro set, are tiled from the PDK's register-file macros, in rows by depth and columns
// by width.

`include "tl_assert.svh"

module tl_ram_1r1w #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64,
    parameter bit ForceMacro = 1'b0,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 wr_en_i,
    input  logic [AddrWidth-1:0] wr_addr_i,
    input  logic [    Width-1:0] wr_data_i,
    input  logic                 rd_en_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [    Width-1:0] rd_data_o
);

  localparam int unsigned FlopBitsMax = 4096;
  localparam bit UseMacro = ForceMacro || (Width * Depth) > FlopBitsMax;

  if (!UseMacro) begin : g_flops

    logic [Width-1:0] storage_q [Depth];
    logic [Width-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        storage_q[wr_addr_i] <= wr_data_i;
      end
    end

    // Clamp the read index when Depth is no power of two, so no read passes the end
    if ((1 << AddrWidth) == Depth) begin : g_read_full_range
      always_ff @(posedge clk_i) begin
        if (rd_en_i) begin
          rd_data_q <= storage_q[rd_addr_i];
        end
      end
    end else begin : g_read_clamped
      localparam logic [AddrWidth-1:0] LastAddr = AddrWidth'(Depth - 1);

      always_ff @(posedge clk_i) begin
        if (rd_en_i) begin
          rd_data_q <= storage_q[(rd_addr_i>LastAddr)?LastAddr : rd_addr_i];
        end
      end
    end

    assign rd_data_o = rd_data_q;

  end else begin : g_macros

    // Tile shape: 128 deep is the densest macro, the 64 and 32 deep ones cost the same per bit
    localparam int unsigned TileDepth = (Depth > 64) ? 128 : (Depth > 32) ? 64 : 32;
    localparam int unsigned TileWidth = (TileDepth == 32) ? 46 : 64;
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedWidth = Columns * TileWidth;

    logic [TileAddrWidth-1:0] wr_tile_addr;
    logic [TileAddrWidth-1:0] rd_tile_addr;
    logic [RowWidth-1:0] wr_row;
    logic [RowWidth-1:0] rd_row;
    logic [PaddedWidth-1:0] wr_data_padded;
    // Upper bits of the last column are unused when Width is not a multiple of TileWidth
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PaddedWidth-1:0] rd_data_rows[1<<RowWidth];
    /* verilator lint_on UNUSEDSIGNAL */

    // Address split
    if (Rows > 1) begin : g_rows
      assign wr_tile_addr = wr_addr_i[TileAddrWidth-1:0];
      assign rd_tile_addr = rd_addr_i[TileAddrWidth-1:0];
      assign wr_row = wr_addr_i[AddrWidth-1:TileAddrWidth];
      assign rd_row = rd_addr_i[AddrWidth-1:TileAddrWidth];
    end else begin : g_one_row
      assign wr_tile_addr = TileAddrWidth'(wr_addr_i);
      assign rd_tile_addr = TileAddrWidth'(rd_addr_i);
      assign wr_row = '0;
      assign rd_row = '0;
    end

    assign wr_data_padded = PaddedWidth'(wr_data_i);

    if (Rows > 1) begin : g_row_mux
      logic [RowWidth-1:0] rd_row_q;

      // Row of the last read, held with the macro outputs
      always_ff @(posedge clk_i) begin
        if (rd_en_i) begin
          rd_row_q <= rd_row;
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
      logic wr_en_row;
      logic rd_en_row;

      assign wr_en_row = wr_en_i && (wr_row == RowWidth'(row));
      assign rd_en_row = rd_en_i && (rd_row == RowWidth'(row));

      for (genvar column = 0; column < Columns; column++) begin : g_column
        logic [TileWidth-1:0] tile_wr_data;
        logic [TileWidth-1:0] tile_rd_data;

        assign tile_wr_data = wr_data_padded[column*TileWidth+:TileWidth];
        assign rd_data_rows[row][column*TileWidth+:TileWidth] = tile_rd_data;

        if (TileDepth == 128) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (rd_en_row),
              .raddr_in (rd_tile_addr),
              .rdata_out(tile_rd_data),
              .wen_in   (wr_en_row),
              .waddr_in (wr_tile_addr),
              .wdata_in (tile_wr_data),
              .wmask_in ({TileWidth{1'b1}})
          );
        end else if (TileDepth == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (rd_en_row),
              .raddr_in (rd_tile_addr),
              .rdata_out(tile_rd_data),
              .wen_in   (wr_en_row),
              .waddr_in (wr_tile_addr),
              .wdata_in (tile_wr_data),
              .wmask_in ({TileWidth{1'b1}})
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (rd_en_row),
              .raddr_in (rd_tile_addr),
              .rdata_out(tile_rd_data),
              .wen_in   (wr_en_row),
              .waddr_in (wr_tile_addr),
              .wdata_in (tile_wr_data),
              .wmask_in ({TileWidth{1'b1}})
          );
        end
      end
    end

  end

  `TL_ASSERT_INIT(ShapeNonZero_A, Width > 0 && Depth > 0)

  // Addresses past the end exist only when Depth is no power of two
  if ((1 << AddrWidth) != Depth) begin : g_addr_checks
    `TL_ASSERT_CLK(WriteAddrInRange_A, wr_en_i |-> wr_addr_i < AddrWidth'(Depth), clk_i, 1'b1)
    `TL_ASSERT_CLK(ReadAddrInRange_A, rd_en_i |-> rd_addr_i < AddrWidth'(Depth), clk_i, 1'b1)
  end

endmodule
