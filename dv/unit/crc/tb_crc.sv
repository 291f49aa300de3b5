// CRC-32 module and package against vectors from zlib

module tb_crc;

  import tl_crc_pkg::*;

  localparam int unsigned NumWidths = 4;
  localparam int unsigned Widths[NumWidths] = '{64, 16, 3, 1};
  localparam int unsigned MaxVectors = 4096;
  localparam int unsigned FlitBytes = 252;
  localparam int unsigned BeatBytes = 64;
  localparam int unsigned LastBeatBytes = FlitBytes - 3 * BeatBytes;

  string       vector_dir;
  int unsigned vector_count;
  int unsigned checked      [NumWidths + 2];
  int unsigned errors       [NumWidths + 2];
  bit          finished     [NumWidths + 2];

  // One module per width, fed from its own file
  for (genvar w = 0; w < NumWidths; w++) begin : g_width
    localparam int unsigned Bytes = Widths[w];
    localparam int unsigned LineBits = 4 + 32 + 8 * Bytes + 32;

    logic [LineBits-1:0] vectors[MaxVectors];
    logic [31:0] state_in;
    logic [8*Bytes-1:0] data;
    logic [31:0] expected;
    logic [31:0] state_out;

    tl_crc32 #(
        .NumBytes(Bytes)
    ) u_dut (
        .crc_i (state_in),
        .data_i(data),
        .crc_o (state_out)
    );

    initial begin
      wait (vector_count != 0);
      $readmemh($sformatf("%s/crc_%0d.hex", vector_dir, Bytes), vectors, 0, vector_count - 1);
      for (int unsigned i = 0; i < vector_count; i++) begin
        if (vectors[i][LineBits-1-:4] !== 4'h1) begin
          $error("crc_%0d.hex: line %0d missing", Bytes, i);
          errors[w]++;
          continue;
        end
        {state_in, data, expected} = vectors[i][LineBits-5:0];
        #1;
        if (state_out !== expected) begin
          $error("width %0d vector %0d: module gave %h, zlib %h", Bytes, i, state_out, expected);
          errors[w]++;
        end
        if (crc32_update(state_in, (8 * Crc32MaxBytes)'(data), Bytes) !== expected) begin
          $error("width %0d vector %0d: package function disagrees with zlib", Bytes, i);
          errors[w]++;
        end
        checked[w]++;
      end
      finished[w] = 1'b1;
    end
  end

  // Package function over partial beats
  initial begin : partial
    logic [4+8+32+8*Crc32MaxBytes+32-1:0] vectors[MaxVectors];
    logic [7:0] used;
    logic [31:0] state_in;
    logic [8*Crc32MaxBytes-1:0] data;
    logic [31:0] expected;
    wait (vector_count != 0);
    $readmemh({vector_dir, "/crc_partial.hex"}, vectors, 0, vector_count - 1);
    for (int unsigned i = 0; i < vector_count; i++) begin
      if (vectors[i][$bits(vectors[i])-1-:4] !== 4'h1) begin
        $error("crc_partial.hex: line %0d missing", i);
        errors[NumWidths]++;
        continue;
      end
      {used, state_in, data, expected} = vectors[i][$bits(vectors[i])-5:0];
      if (crc32_update(state_in, data, 32'(used)) !== expected) begin
        $error("partial vector %0d (%0d bytes): package function disagrees with zlib", i, used);
        errors[NumWidths]++;
      end
      checked[NumWidths]++;
    end
    finished[NumWidths] = 1'b1;
  end

  // Whole flit body: three 64-byte steps and one 60-byte step give zlib's crc32
  logic [BeatBytes*8-1:0] flit_beat;
  logic [LastBeatBytes*8-1:0] flit_tail;
  logic [31:0] flit_state;
  logic [31:0] flit_beat_out;
  logic [31:0] flit_tail_out;

  tl_crc32 #(
      .NumBytes(BeatBytes)
  ) u_flit_beat (
      .crc_i (flit_state),
      .data_i(flit_beat),
      .crc_o (flit_beat_out)
  );

  tl_crc32 #(
      .NumBytes(LastBeatBytes)
  ) u_flit_tail (
      .crc_i (flit_state),
      .data_i(flit_tail),
      .crc_o (flit_tail_out)
  );

  initial begin : flit
    logic [4+4*BeatBytes*8+32-1:0] vectors[MaxVectors];
    logic [4*BeatBytes*8-1:0] beats;
    logic [31:0] expected;
    int unsigned flit_count;
    wait (vector_count != 0);
    flit_count = vector_count / 8;
    $readmemh({vector_dir, "/crc_flit.hex"}, vectors, 0, flit_count - 1);
    for (int unsigned i = 0; i < flit_count; i++) begin
      if (vectors[i][$bits(vectors[i])-1-:4] !== 4'h1) begin
        $error("crc_flit.hex: line %0d missing", i);
        errors[NumWidths+1]++;
        continue;
      end
      {beats, expected} = vectors[i][$bits(vectors[i])-5:0];
      flit_state = Crc32Init;
      for (int unsigned beat = 0; beat < 3; beat++) begin
        flit_beat = beats[beat*BeatBytes*8+:BeatBytes*8];
        #1;
        flit_state = flit_beat_out;
      end
      flit_tail = beats[3*BeatBytes*8+:LastBeatBytes*8];
      #1;
      if (~flit_tail_out !== expected) begin
        $error("flit %0d: chained CRC %h, zlib %h", i, ~flit_tail_out, expected);
        errors[NumWidths+1]++;
      end
      checked[NumWidths+1]++;
    end
    finished[NumWidths+1] = 1'b1;
  end

  initial begin : main
    int unsigned total_checked;
    int unsigned total_errors;
    if (!$value$plusargs("vectors=%s", vector_dir)) begin
      $fatal(1, "tb_crc needs +vectors=DIR");
    end
    if (!$value$plusargs(
            "count=%d", vector_count
        ) || vector_count == 0 || vector_count > MaxVectors) begin
      $fatal(1, "tb_crc needs +count=N with 0 < N <= %0d", MaxVectors);
    end
    for (int unsigned i = 0; i < NumWidths + 2; i++) begin
      wait (finished[i]);
    end
    total_checked = 0;
    total_errors  = 0;
    for (int unsigned i = 0; i < NumWidths + 2; i++) begin
      total_checked += checked[i];
      total_errors += errors[i];
    end
    $display("tb_crc: %0d vectors checked, %0d errors", total_checked, total_errors);
    if (total_errors != 0 || total_checked == 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
