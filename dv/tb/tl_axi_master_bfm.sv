// AXI4 master for one ingress port
module tl_axi_master_bfm
  import tl_pkg::*;
  import tl_tb_pkg::*;
#(
    parameter int Inst = 0,
    parameter int Port = 0
) (
    input logic clk_i,
    input logic rst_ni,

    output logic       awvalid_o,
    input  logic       awready_i,
    output tb_id_t     awid_o,
    output addr_t      awaddr_o,
    output axi_len_t   awlen_o,
    output axi_size_t  awsize_o,
    output logic [1:0] awburst_o,
    output axi_prot_t  awprot_o,
    output axi_qos_t   awqos_o,
    output axi_atop_t  awatop_o,

    output logic  wvalid_o,
    input  logic  wready_i,
    output line_t wdata_o,
    output strb_t wstrb_o,
    output logic  wlast_o,

    input  logic       bvalid_i,
    output logic       bready_o,
    input  tb_id_t     bid_i,
    input  logic [1:0] bresp_i,

    output logic       arvalid_o,
    input  logic       arready_i,
    output tb_id_t     arid_o,
    output addr_t      araddr_o,
    output axi_len_t   arlen_o,
    output axi_size_t  arsize_o,
    output logic [1:0] arburst_o,
    output axi_prot_t  arprot_o,
    output axi_qos_t   arqos_o,

    input  logic       rvalid_i,
    output logic       rready_o,
    input  tb_id_t     rid_i,
    input  line_t      rdata_i,
    input  logic [1:0] rresp_i,
    input  logic       rlast_i
);

  tl_txn aw_txn;
  tl_txn ar_txn;
  tl_txn w_queue[$];
  int w_beat;

  // Requests queued before a reset are lost with it. Those queued while the
  // reset is held are kept.
  always @(negedge rst_ni) begin
    w_queue.delete();
    w_beat = 0;
    aw_fifo[Inst][Port].delete();
    ar_fifo[Inst][Port].delete();
  end

  // Address and data channels. The block also runs as the reset ends, so a
  // request queued during reset is presented in the first cycle after it.
  always @(posedge clk_i or negedge rst_ni or posedge rst_ni) begin
    if (!rst_ni) begin
      awvalid_o <= 1'b0;
      wvalid_o  <= 1'b0;
      arvalid_o <= 1'b0;
      wlast_o   <= 1'b0;
    end else begin
      // AW
      if (awvalid_o && awready_i) begin
        aw_txn.accept_cycle = cycle;
        w_queue.push_back(aw_txn);
      end
      if (!awvalid_o || awready_i) begin
        awvalid_o <= 1'b0;
        if (aw_fifo[Inst][Port].size() != 0) begin
          aw_txn = aw_fifo[Inst][Port].pop_front();
          awvalid_o <= 1'b1;
          awid_o    <= aw_txn.id;
          awaddr_o  <= aw_txn.addr;
          awlen_o   <= aw_txn.len;
          awsize_o  <= aw_txn.size;
          awburst_o <= aw_txn.burst;
          awprot_o  <= aw_txn.prot;
          awqos_o   <= aw_txn.qos;
          awatop_o  <= aw_txn.kind == KindAtomic ? aw_txn.atop : '0;
        end
      end

      // W, in AW order, after its AW has been accepted
      if (wvalid_o && wready_i) begin
        w_beat++;
        if (w_beat == w_queue[0].beats()) begin
          void'(w_queue.pop_front());
          w_beat = 0;
        end
      end
      if (!wvalid_o || wready_i) begin
        wvalid_o <= 1'b0;
        if (w_queue.size() != 0 && $urandom_range(99) < wvalid_percent[Inst][Port]) begin
          wvalid_o <= 1'b1;
          wdata_o  <= w_queue[0].wdata[w_beat];
          wstrb_o  <= w_queue[0].wstrb[w_beat];
          wlast_o  <= w_beat == w_queue[0].beats() - 1;
        end
      end

      // AR
      if (arvalid_o && arready_i) ar_txn.accept_cycle = cycle;
      if (!arvalid_o || arready_i) begin
        arvalid_o <= 1'b0;
        if (ar_fifo[Inst][Port].size() != 0) begin
          ar_txn = ar_fifo[Inst][Port].pop_front();
          arvalid_o <= 1'b1;
          arid_o    <= ar_txn.id;
          araddr_o  <= ar_txn.addr;
          arlen_o   <= ar_txn.len;
          arsize_o  <= ar_txn.size;
          arburst_o <= ar_txn.burst;
          arprot_o  <= ar_txn.prot;
          arqos_o   <= ar_txn.qos;
        end
      end
    end
  end

  // Response channels
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_o <= 1'b0;
      rready_o <= 1'b0;
    end else begin
      if (bvalid_i && bready_o) check_b(Inst, Port, int'(bid_i), axi_resp_e'(bresp_i));
      if (rvalid_i && rready_o)
        check_rbeat(Inst, Port, int'(rid_i), rdata_i, axi_resp_e'(rresp_i), rlast_i);
      bready_o <= $urandom_range(99) < bready_percent[Inst][Port];
      rready_o <= $urandom_range(99) < rready_percent[Inst][Port];
    end
  end

  // AXI stability
  `define TB_STABLE(valid, ready, payload) \
    assert property (@(posedge clk_i) disable iff (!rst_ni) \
        valid && !ready |=> valid && $stable(payload)) \
    else tb_error($sformatf("port %0d.%0d: %s dropped or changed while stalled", Inst, Port, `"valid`"));

  `TB_STABLE(bvalid_i, bready_o, {bid_i, bresp_i})
  `TB_STABLE(rvalid_i, rready_o, {rid_i, rdata_i, rresp_i, rlast_i})
  `undef TB_STABLE

  // No transfer while the endpoint is in reset
  bit reset_reported;
  always @(posedge clk_i) begin
    if (!rst_ni && !reset_reported && {awready_i, wready_i, arready_i, bvalid_i, rvalid_i} !== '0) begin
      reset_reported = 1;
      tb_error($sformatf("port %0d.%0d: ready or valid not low in reset (aw %b w %b ar %b b %b r %b)",
                         Inst, Port, awready_i, wready_i, arready_i, bvalid_i, rvalid_i));
    end
    if (rst_ni) reset_reported = 0;
  end

endmodule
