// Issue stage of the target engine. The oldest request leaves the inbound queue when a slot is
// free, its AR or AW spill has room and, for a write or an atomic, all its lines are in and
// claimable. A write waits while an atomic on its block is in flight, and an atomic waits for
// every other request on its block. A request for another node goes to the responses instead.

`include "tl_assert.svh"

module tl_target_issue
  import tl_pkg::*;
  import tl_target_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic link_flush_i,

    // Oldest request of the inbound queue
    input  logic       head_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Tag and class go to the slot table instead
    input  tgt_entry_t head_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       head_pop_o,
    input  data_ptr_t  data_avail_i,
    input  logic       claim_ready_i,
    output logic       claim_o,

    // Slot table
    input  logic      slot_available_i,
    input  mst_slot_t alloc_slot_i,
    input  logic      write_busy_i,
    input  logic      atomic_busy_i,
    output logic      issue_slot_o,
    output logic      issue_write_o,
    output logic      issue_atomic_o,

    // Node error response
    input  logic node_grant_i,
    output logic issue_node_error_o,

    // AR and AW of the AXI5 master
    output logic                          m_awvalid_o,
    input  logic                          m_awready_i,
    output logic      [   MstIdWidth-1:0] m_awid_o,
    output addr_t                         m_awaddr_o,
    output axi_len_t                      m_awlen_o,
    output axi_size_t                     m_awsize_o,
    output logic      [AxiBurstWidth-1:0] m_awburst_o,
    output axi_prot_t                     m_awprot_o,
    output axi_atop_t                     m_awatop_o,
    output logic                          m_arvalid_o,
    input  logic                          m_arready_i,
    output logic      [   MstIdWidth-1:0] m_arid_o,
    output addr_t                         m_araddr_o,
    output axi_len_t                      m_arlen_o,
    output axi_size_t                     m_arsize_o,
    output logic      [AxiBurstWidth-1:0] m_arburst_o,
    output axi_prot_t                     m_arprot_o
);

  localparam axi_size_t LineSize = axi_size_t'(LineOffsetWidth);
  localparam mst_id_t WriteIdBase = mst_id_t'(MstSlots);

  typedef logic [LineOffsetWidth-1:0] line_offset_t;

  logic    ar_ready;
  logic    aw_ready;
  logic    ar_push;
  logic    aw_push;
  tgt_ax_t ar_request;
  tgt_ax_t aw_request;
  logic    data_ready;
  logic    issue_read;
  logic    issue_write;
  logic    issue_atomic;
  logic    issue_node_error;
  logic    issue_slot;

  assign data_ready = (data_avail_i > data_ptr_t'(head_i.lines_m1));

  // Nothing leaves the queue in the flush cycle, because the flush drops the whole queue
  always_comb begin
    issue_read = 1'b0;
    issue_write = 1'b0;
    issue_atomic = 1'b0;
    issue_node_error = 1'b0;
    if (head_valid_i && !link_flush_i) begin
      if (head_i.node_error) begin
        issue_node_error = node_grant_i;
      end else begin
        unique case (head_i.kind)
          KindRead: issue_read = slot_available_i && ar_ready;
          KindWrite:
          issue_write = slot_available_i && aw_ready && claim_ready_i && data_ready &&
              !atomic_busy_i;
          default:
          issue_atomic = slot_available_i && aw_ready && claim_ready_i && data_ready &&
              !atomic_busy_i && !write_busy_i;
        endcase
      end
    end
  end

  assign issue_slot = issue_read || issue_write || issue_atomic;
  assign head_pop_o = issue_slot || issue_node_error;
  assign claim_o = issue_write || issue_atomic;
  assign ar_push = issue_read;
  assign aw_push = issue_write || issue_atomic;

  assign issue_slot_o = issue_slot;
  assign issue_write_o = issue_write;
  assign issue_atomic_o = issue_atomic;
  assign issue_node_error_o = issue_node_error;

  always_comb begin
    ar_request      = '0;
    ar_request.id   = mst_id_t'(alloc_slot_i);
    ar_request.addr = head_i.addr;
    ar_request.len  = axi_len_t'(head_i.lines_m1);
    ar_request.size = LineSize;
    ar_request.prot = head_i.prot;

    aw_request      = '0;
    aw_request.addr = head_i.addr;
    aw_request.prot = head_i.prot;
    if (head_i.kind == KindAtomic) begin
      aw_request.id   = mst_id_t'(alloc_slot_i);
      aw_request.len  = '0;
      aw_request.size = head_i.size;
      aw_request.wrap = (head_i.atop == AtopCompare) &&
          ((head_i.addr[LineOffsetWidth-1:0] & ((line_offset_t'(1) << head_i.size) - 1'b1)) != '0);
      aw_request.atop = head_i.atop;
    end else begin
      aw_request.id   = WriteIdBase | mst_id_t'(head_i.write_id);
      aw_request.len  = axi_len_t'(head_i.lines_m1);
      aw_request.size = LineSize;
    end
  end

  // ---------------------------------------------------------------------
  // AR and AW
  // ---------------------------------------------------------------------

  tgt_ax_t ar_out;
  tgt_ax_t aw_out;

  tl_spill #(
      .T(tgt_ax_t)
  ) u_ar_spill (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ar_push),
      .in_ready_o (ar_ready),
      .in_data_i  (ar_request),
      .out_valid_o(m_arvalid_o),
      .out_ready_i(m_arready_i),
      .out_data_o (ar_out)
  );

  tl_spill #(
      .T(tgt_ax_t)
  ) u_aw_spill (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_push),
      .in_ready_o (aw_ready),
      .in_data_i  (aw_request),
      .out_valid_o(m_awvalid_o),
      .out_ready_i(m_awready_i),
      .out_data_o (aw_out)
  );

  assign m_arid_o    = ar_out.id;
  assign m_araddr_o  = ar_out.addr;
  assign m_arlen_o   = ar_out.len;
  assign m_arsize_o  = ar_out.size;
  assign m_arburst_o = BurstIncr;
  assign m_arprot_o  = ar_out.prot;

  assign m_awid_o    = aw_out.id;
  assign m_awaddr_o  = aw_out.addr;
  assign m_awlen_o   = aw_out.len;
  assign m_awsize_o  = aw_out.size;
  assign m_awburst_o = aw_out.wrap ? BurstWrap : BurstIncr;
  assign m_awprot_o  = aw_out.prot;
  assign m_awatop_o  = aw_out.atop;

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------

  `TL_ASSERT(OneIssuePerCycle_A, $onehot0({issue_read, issue_write, issue_atomic, issue_node_error
                                            }))
  `TL_ASSERT(ArHeld_A, m_arvalid_o && !m_arready_i |=> m_arvalid_o && $stable(ar_out))
  `TL_ASSERT(AwHeld_A, m_awvalid_o && !m_awready_i |=> m_awvalid_o && $stable(aw_out))

endmodule
