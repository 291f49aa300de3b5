// CRC-32 register update over NumBytes bytes in one cycle, byte 0 (data_i[7:0]) first. Each
// output bit is the parity of a constant selection of input bits; we work the selections out
// at elaboration by running the serial register backwards from the last data bit.

`include "tl_assert.svh"

module tl_crc32 #(
    parameter int unsigned NumBytes = 64
) (
    input  logic [          31:0] crc_i,
    input  logic [8*NumBytes-1:0] data_i,
    output logic [          31:0] crc_o
);

  import tl_crc_pkg::*;

  localparam int unsigned DataBits = 8 * NumBytes;

  // Input bits of data_i that reach bit out_bit of the result
  function automatic logic [DataBits-1:0] data_mask(logic [4:0] out_bit);
    logic [31:0] column;
    logic [DataBits-1:0] mask;
    column = Crc32Poly;
    for (int i = DataBits - 1; i >= 0; i--) begin
      mask[i] = column[out_bit];
      column  = crc32_bit(column, 1'b0);
    end
    return mask;
  endfunction

  // Register bits that reach bit out_bit. Bit i enters like data bit i while i < DataBits, and
  // is only shifted down otherwise.
  function automatic logic [31:0] state_mask(logic [4:0] out_bit);
    logic [DataBits+31:0] data_part;
    logic [31:0] mask;
    data_part = {32'b0, data_mask(out_bit)};
    for (int unsigned i = 0; i < 32; i++) begin
      mask[i] = (i < DataBits) ? data_part[i] : (i - DataBits == 32'(out_bit));
    end
    return mask;
  endfunction

  for (genvar out_bit = 0; out_bit < 32; out_bit++) begin : g_bit
    localparam logic [DataBits-1:0] DataMask = data_mask(5'(out_bit));
    localparam logic [31:0] StateMask = state_mask(5'(out_bit));

    assign crc_o[out_bit] = (^(data_i & DataMask)) ^ (^(crc_i & StateMask));
  end

  `TL_ASSERT_INIT(BytesNonZero_A, NumBytes > 0)

endmodule
