// Header, summary and write-data RAMs of the request queue. A header is written at enqueue and
// read when its entry is popped, and the popped entry goes out with the header as the RAM gives
// it. The W lines of the ports are taken one per cycle into the data and strobe RAMs, and the last
// line of a write commits it and reads its summary back for the append.

`include "tl_assert.svh"

module tl_req_queue_store
  import tl_pkg::*;
  import tl_req_queue_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Only the peer shift is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_rq_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic running_i,
    input logic append_stall_i,

    // Enqueue
    input  logic      enq_fire_i,
    input  logic      enq_write_i,
    input  port_t     enq_port_i,
    input  rq_req_t   enq_req_i,
    input  rq_entry_t alloc_entry_i,
    input  rq_block_t alloc_block_i,
    output summary_t  enq_summary_o,

    // Write data from the ports, and the commit of a write with its summary a cycle later
    input  logic      [NumPorts-1:0] wdata_valid_i,
    output logic      [NumPorts-1:0] wdata_ready_o,
    input  rq_wdata_t [NumPorts-1:0] wdata_i,
    output logic                     commit_o,
    output rq_entry_t                commit_entry_o,
    output class_t                   commit_cls_o,
    output summary_t                 summary_rd_o,

    // Header reads at pop
    input  logic      hdr_pop_i,
    input  rq_entry_t hdr_pop_entry_i,
    output logic      pop_valid_o,
    output rq_pop_t   pop_o,

    // Write data reads from the packer
    input  logic        data_rd_en_i,
    input  rq_block_t   data_rd_block_i,
    input  line_index_t data_rd_line_i,
    output line_t       data_rd_data_o,
    output strb_t       data_rd_strb_o
);

  localparam int unsigned DataAddrWidth = RqBlockWidth + LineIndexWidth;
  localparam int unsigned DataLines = RqBlocks * LinesPerBlock;

  typedef struct packed {
    rq_block_t block;
    port_t     port;
    peer_t     peer;
    rq_req_t   req;
  } header_t;

  // ---------------------------------------------------------------------------------------------
  // Header, summary and write data RAMs
  // ---------------------------------------------------------------------------------------------

  header_t header_wr;
  header_t header_rd;
  summary_t enq_summary;
  logic [NumPorts-1:0] wdata_grant;
  logic wdata_fire;
  logic wdata_take;
  logic [PortWidth-1:0] wdata_port;
  rq_wdata_t wdata;
  logic commit_now;
  logic [RqEntries-1:0] sparse_q;
  logic pop1_valid_q;
  rq_entry_t pop1_entry_q;
  logic pop1_sparse_q;

  peer_t enq_peer;

  assign enq_peer = peer_t'(enq_req_i.dst_node >> cfg_i.peer_shift);
  assign header_wr = '{block: alloc_block_i, port: enq_port_i, peer: enq_peer, req: enq_req_i};
  assign enq_summary = '{
          atomic: enq_req_i.atomic,
          port: enq_port_i,
          id: enq_req_i.id,
          peer: enq_peer,
          cost: enq_req_i.cost,
          lines_m1: enq_req_i.lines_m1
      };
  assign enq_summary_o = enq_summary;

  tl_ram_1r1w #(
      .Width($bits(header_t)),
      .Depth(RqEntries)
  ) u_header_ram (
      .clk_i    (clk_i),
      .wr_en_i  (enq_fire_i),
      .wr_addr_i(alloc_entry_i),
      .wr_data_i(header_wr),
      .rd_en_i  (hdr_pop_i),
      .rd_addr_i(hdr_pop_entry_i),
      .rd_data_o(header_rd)
  );

  // Summaries of writes wait here for the commit
  tl_ram_1r1w #(
      .Width($bits(summary_t)),
      .Depth(RqEntries)
  ) u_summary_ram (
      .clk_i    (clk_i),
      .wr_en_i  (enq_fire_i && enq_write_i),
      .wr_addr_i(alloc_entry_i),
      .wr_data_i(enq_summary),
      .rd_en_i  (commit_now),
      .rd_addr_i(wdata.entry),
      .rd_data_o(summary_rd_o)
  );

  // A line that commits a write waits while a deferral holds the append pipeline
  logic [NumPorts-1:0] wdata_req;

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      wdata_req[p] = wdata_valid_i[p] && !(append_stall_i && wdata_i[p].last);
    end
  end

  tl_rr_arb #(
      .N(NumPorts)
  ) u_wdata_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (wdata_req),
      .advance_i  (1'b1),
      .gnt_o      (wdata_grant),
      .gnt_valid_o(wdata_fire),
      .gnt_idx_o  (wdata_port)
  );

  assign wdata_ready_o = running_i ? wdata_grant : '0;
  assign wdata = wdata_i[wdata_port];
  assign wdata_take = wdata_fire && running_i;
  assign commit_now = wdata_take && wdata.last;
  assign commit_o = commit_now;
  assign commit_entry_o = wdata.entry;
  assign commit_cls_o = wdata.cls;

  // Every entry starts dense at enqueue, so a read never shows the flag of an earlier write or
  // an unwritten flop, which would reach the header slot and its CRC.
  always_ff @(posedge clk_i) begin
    if (enq_fire_i) begin
      sparse_q[alloc_entry_i] <= 1'b0;
    end
    if (commit_now) begin
      sparse_q[wdata.entry] <= wdata.sparse;
    end
  end

  logic [DataAddrWidth-1:0] data_wr_addr;
  logic [DataAddrWidth-1:0] data_rd_addr;
  line_t data_rd;
  strb_t strb_rd;
  logic data_rd_valid_q;

  assign data_wr_addr = {wdata.block, wdata.line};
  assign data_rd_addr = {data_rd_block_i, data_rd_line_i};

  tl_ram_1r1w #(
      .Width(AxiDataWidth),
      .Depth(DataLines)
  ) u_data_ram (
      .clk_i    (clk_i),
      .wr_en_i  (wdata_take),
      .wr_addr_i(data_wr_addr),
      .wr_data_i(wdata.data),
      .rd_en_i  (data_rd_en_i),
      .rd_addr_i(data_rd_addr),
      .rd_data_o(data_rd)
  );

  tl_ram_1r1w #(
      .Width(AxiStrbWidth),
      .Depth(DataLines)
  ) u_strb_ram (
      .clk_i    (clk_i),
      .wr_en_i  (wdata_take),
      .wr_addr_i(data_wr_addr),
      .wr_data_i(wdata.strb),
      .rd_en_i  (data_rd_en_i),
      .rd_addr_i(data_rd_addr),
      .rd_data_o(strb_rd)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_rd_valid_q <= 1'b0;
    end else begin
      data_rd_valid_q <= data_rd_en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_rd_valid_q) begin
      data_rd_data_o <= data_rd;
      data_rd_strb_o <= strb_rd;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Popped entries
  // ---------------------------------------------------------------------------------------------

  // The header RAM is read in the cycle of the pop, and its output goes out as it is, which keeps
  // the popped entry at PopLatency cycles after the grant. A deferral pops no header.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop1_valid_q <= 1'b0;
    end else begin
      pop1_valid_q <= hdr_pop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hdr_pop_i) begin
      pop1_entry_q  <= hdr_pop_entry_i;
      pop1_sparse_q <= sparse_q[hdr_pop_entry_i];
    end
  end

  assign pop_valid_o = pop1_valid_q;
  assign pop_o = '{
          entry: pop1_entry_q,
          block: header_rd.block,
          port: header_rd.port,
          peer: header_rd.peer,
          req: header_rd.req,
          sparse: pop1_sparse_q
      };

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

  `TL_ASSERT(CommitAfterEnqueue_A, commit_now && enq_fire_i |-> alloc_entry_i != wdata.entry)
  `TL_ASSERT(ReadPopDense_A, pop_valid_o && pop_o.req.dir == DirRead |-> !pop_o.sparse)

endmodule
