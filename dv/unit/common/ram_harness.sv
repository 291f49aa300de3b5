// Random reads and writes against an array model of one RAM wrapper
//
// Kind 0 is tl_ram_1r1w and 1 is tl_ram_1rw. Read data must appear the cycle after the read
// and stay until the next one, and a read that meets a write to its address sees the old word.

module ram_harness #(
    parameter int unsigned Kind   = 0,
    parameter int unsigned Width  = 32,
    parameter int unsigned Depth  = 64,
    parameter int unsigned Cycles = 20000
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output int unsigned errors_o,
    output int unsigned reads_o,
    output logic        done_o
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic wr_en;
  logic [AddrWidth-1:0] wr_addr;
  logic [Width-1:0] wr_data;
  logic rd_en;
  logic [AddrWidth-1:0] rd_addr;
  logic [Width-1:0] rd_data;

  logic [Width-1:0] model[Depth];
  bit written[Depth];
  logic [Width-1:0] expected;
  bit expected_known;
  int unsigned same_address;

  if (Kind == 0) begin : g_1r1w
    tl_ram_1r1w #(
        .Width(Width),
        .Depth(Depth)
    ) u_dut (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(rd_data)
    );
  end else begin : g_1rw
    // One port: a write wins the cycle, and its address is the port address
    logic [AddrWidth-1:0] port_addr;

    assign port_addr = wr_en ? wr_addr : rd_addr;

    tl_ram_1rw #(
        .Width(Width),
        .Depth(Depth)
    ) u_dut (
        .clk_i    (clk_i),
        .en_i     (wr_en || rd_en),
        .we_i     (wr_en),
        .addr_i   (port_addr),
        .wr_data_i(wr_data),
        .rd_data_o(rd_data)
    );
  end

  function automatic logic [AddrWidth-1:0] random_address();
    return AddrWidth'($urandom_range(0, Depth - 1));
  endfunction

  // Stimulus, with bursts on few addresses so that reads meet writes
  initial begin
    wr_en  = 1'b0;
    rd_en  = 1'b0;
    done_o = 1'b0;
    wait (rst_ni);
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      wr_en = $urandom_range(0, 99) < 50;
      wr_addr = random_address();
      wr_data = Width'({
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom
      });
      rd_en = (Kind == 1 && wr_en) ? 1'b0 : ($urandom_range(0, 99) < 60);
      rd_addr = ($urandom_range(0, 3) == 0) ? wr_addr : random_address();
      if ((cycle / 1000) % 2 == 1) begin
        wr_addr = AddrWidth'(wr_addr % 4);
        rd_addr = AddrWidth'(rd_addr % 4);
      end
    end
    @(negedge clk_i);
    wr_en  = 1'b0;
    rd_en  = 1'b0;
    done_o = 1'b1;
  end

  // Model update and expected read data at the edge
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (rd_en) begin
        expected_known <= written[rd_addr];
        expected <= model[rd_addr];
        reads_o <= reads_o + 1;
        if (wr_en && wr_addr == rd_addr) begin
          same_address <= same_address + 1;
        end
      end
      if (wr_en) begin
        model[wr_addr]   <= wr_data;
        written[wr_addr] <= 1'b1;
      end
    end
  end

  // Read data is checked in every cycle after a read, so holding is checked too
  always @(negedge clk_i) begin
    if (rst_ni && expected_known && rd_data !== expected) begin
      $error("kind %0d %0dx%0d: read %h, expected %h", Kind, Depth, Width, rd_data, expected);
      errors_o <= errors_o + 1;
    end
  end

  final begin
    if (Kind == 0 && same_address == 0) begin
      $error("kind %0d %0dx%0d: no read met a write", Kind, Depth, Width);
    end
  end

  initial begin
    errors_o = 0;
    reads_o = 0;
    same_address = 0;
    expected_known = 1'b0;
    for (int unsigned i = 0; i < Depth; i++) begin
      written[i] = 1'b0;
    end
  end

endmodule
