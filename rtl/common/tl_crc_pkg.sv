// CRC-32 (IEEE 802.3, reflected) helpers

package tl_crc_pkg;

  localparam logic [31:0] Crc32Init = 32'hFFFF_FFFF;
  localparam logic [31:0] Crc32Poly = 32'hEDB8_8320;
  localparam int unsigned Crc32MaxBytes = 64;

  // One data bit into the register
  function automatic logic [31:0] crc32_bit(logic [31:0] crc, logic data);
    logic feedback;
    feedback = crc[0] ^ data;
    return feedback ? ((crc >> 1) ^ Crc32Poly) : (crc >> 1);
  endfunction

  function automatic logic [31:0] crc32_byte(logic [31:0] crc, logic [7:0] data);
    logic [31:0] state;
    state = crc;
    for (int unsigned i = 0; i < 8; i++) begin
      state = crc32_bit(state, data[i]);
    end
    return state;
  endfunction

  // The first num_bytes bytes of data, byte 0 in bits 7:0 first. zlib's crc32 of a buffer is
  // the complement of the register after starting from Crc32Init.
  function automatic logic [31:0] crc32_update(logic [31:0] crc, logic [8*Crc32MaxBytes-1:0] data,
                                               int unsigned num_bytes);
    logic [31:0] state;
    state = crc;
    for (int unsigned i = 0; i < Crc32MaxBytes; i++) begin
      if (i < num_bytes) begin
        state = crc32_byte(state, data[8*i+:8]);
      end
    end
    return state;
  endfunction

endpackage
