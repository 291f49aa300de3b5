// Simulation model of the PDK macro fakeregfile_32x46

module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  logic [45:0] storage_q[32];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      storage_q[waddr_in] <= (storage_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Same-address read and write return the old word
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= storage_q[raddr_in];
    end
  end

endmodule
