// APB4 requester for the register port
module tl_apb_bfm
  import tl_pkg::*;
  import tl_tb_pkg::*;
#(
    parameter int Inst = 0
) (
    input logic clk_i,
    input logic rst_ni,

    output logic                    psel_o,
    output logic                    penable_o,
    output logic                    pwrite_o,
    output logic [ApbAddrWidth-1:0] paddr_o,
    output logic [ApbDataWidth-1:0] pwdata_o,
    output logic [ApbStrbWidth-1:0] pstrb_o,
    output logic [2:0]              pprot_o,
    input  logic [ApbDataWidth-1:0] prdata_i,
    input  logic                    pready_i,
    input  logic                    pslverr_i
);

  localparam int unsigned MaxWaitCycles = 64;

  initial begin
    psel_o <= 1'b0;
    penable_o <= 1'b0;
    pwrite_o <= 1'b0;
    paddr_o <= '0;
    pwdata_o <= '0;
    pstrb_o <= '0;
    pprot_o <= '0;
  end

  // Setup and access phases of one transfer, from the clock edge the task is called at. A next
  // transfer may start at the edge that ends this one.
  task automatic phases(input bit write, input logic [ApbAddrWidth-1:0] addr,
                        input logic [ApbDataWidth-1:0] wdata, input logic [ApbStrbWidth-1:0] strb,
                        output logic [ApbDataWidth-1:0] rdata, output bit slverr);
    int waited = 0;
    psel_o <= 1'b1;
    penable_o <= 1'b0;
    pwrite_o <= write;
    paddr_o <= addr;
    pwdata_o <= write ? wdata : '0;
    pstrb_o <= write ? strb : '0;
    @(posedge clk_i);
    penable_o <= 1'b1;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!pready_i && waited < MaxWaitCycles);
    if (!pready_i) tb_error($sformatf("apb %0d: no PREADY for %h", Inst, addr));
    rdata = prdata_i;
    slverr = pslverr_i;
    psel_o <= 1'b0;
    penable_o <= 1'b0;
  endtask

  task automatic transfer(input bit write, input logic [ApbAddrWidth-1:0] addr,
                          input logic [ApbDataWidth-1:0] wdata, input logic [ApbStrbWidth-1:0] strb,
                          output logic [ApbDataWidth-1:0] rdata, output bit slverr);
    @(posedge clk_i);
    phases(write, addr, wdata, strb, rdata, slverr);
  endtask

  // A write and a read back to back, the read's setup phase in the cycle
  // after the write completes
  task automatic write_then_read(input logic [ApbAddrWidth-1:0] write_addr,
                                 input logic [ApbDataWidth-1:0] data,
                                 input logic [ApbAddrWidth-1:0] read_addr,
                                 output logic [ApbDataWidth-1:0] rdata);
    logic [ApbDataWidth-1:0] unused;
    bit slverr;
    @(posedge clk_i);
    phases(1, write_addr, data, '1, unused, slverr);
    if (slverr) tb_error($sformatf("apb %0d: write of %h to %h failed", Inst, data, write_addr));
    phases(0, read_addr, '0, '0, rdata, slverr);
    if (slverr) tb_error($sformatf("apb %0d: read of %h failed", Inst, read_addr));
  endtask

  task automatic write(input logic [ApbAddrWidth-1:0] addr, input logic [ApbDataWidth-1:0] data,
                       input logic [ApbStrbWidth-1:0] strb = '1);
    logic [ApbDataWidth-1:0] unused;
    bit slverr;
    transfer(1, addr, data, strb, unused, slverr);
    if (slverr) tb_error($sformatf("apb %0d: write of %h to %h failed", Inst, data, addr));
  endtask

  task automatic read(input logic [ApbAddrWidth-1:0] addr, output logic [ApbDataWidth-1:0] data);
    bit slverr;
    transfer(0, addr, '0, '0, data, slverr);
    if (slverr) tb_error($sformatf("apb %0d: read of %h failed", Inst, addr));
  endtask

  task automatic expect_error(input bit write, input logic [ApbAddrWidth-1:0] addr);
    logic [ApbDataWidth-1:0] unused;
    bit slverr;
    transfer(write, addr, '0, '1, unused, slverr);
    if (!slverr) tb_error($sformatf("apb %0d: access to %h did not fail", Inst, addr));
  endtask

endmodule
