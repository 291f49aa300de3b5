// Write and atomic completions. Write tags are chained per port and ID like read tags. A done
// tag at the head of its chain is loaded into its port's completion list, one per cycle, which
// makes its successor the head, and it retires when the port hands it out. After a flush,
// atomics that return data and got no response are picked one per cycle so that they still
// send an SLVERR R line.

`include "tl_assert.svh"

module tl_tracker_write
  import tl_pkg::*;
  import tl_tracker_pkg::*;
#(
    parameter  int unsigned AxiIdWidth = 4,
    localparam int unsigned IndexWidth = PortWidth + AxiIdWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // Grant and link stages
    input  logic                        grant_valid_i,
    input  logic       [IndexWidth-1:0] grant_index_i,
    input  port_t                       grant_port_i,
    output logic                        tag_ok_o,
    output logic                        link_valid_o,
    output write_tag_t                  link_tag_o,

    // Send stage
    input logic        table_wr_en_i,
    input write_tag_t  table_wr_tag_i,
    // The piece is written into the RAM shared with the read tag table, not here
    /* verilator lint_off UNUSEDSIGNAL */
    input write_info_t table_wr_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        table_wr_last_i,
    input logic        table_wr_atomic_i,

    // Responses
    input  logic                           table_rd_en_i,
    input  write_tag_t                     table_rd_addr_i,
    input  logic        [$bits(piece_t):0] table_rd_atomic_i,
    output write_info_t                    table_rd_data_o,
    input  logic                           done_valid_i,
    input  write_tag_t                     done_tag_i,
    input  axi_resp_e                      done_resp_i,

    // Flush
    input  logic       mark_i,
    input  logic       atomic_error_enable_i,
    output logic       atomic_error_valid_o,
    output write_tag_t atomic_error_tag_o,
    output logic       atomic_error_pending_o,

    // Ports
    input  logic       [NumPorts-1:0] port_done_room_i,
    output logic       [NumPorts-1:0] port_done_load_o,
    output port_done_t                port_done_entry_o,
    input  logic       [NumPorts-1:0] port_retire_valid_i,
    input  logic       [NumPorts-1:0] port_retire_next_i,
    input  write_tag_t                port_retire_tag_i  [NumPorts],
    input  axi_id_t                   port_retire_id_i   [NumPorts],
    output logic       [NumPorts-1:0] port_retire_ack_o,
    output logic       [NumPorts-1:0] stream_credit_o
);

  logic       [NumWriteTags-1:0] releasable;
  logic       [NumWriteTags-1:0] flushed;
  logic       [NumWriteTags-1:0] alloc;
  logic       [NumWriteTags-1:0] arrived;
  logic       [NumWriteTags-1:0] has_next;
  write_tag_t                    next               [NumWriteTags];
  logic       [   PortWidth-1:0] tag_port           [NumWriteTags];
  logic       [  AxiIdWidth-1:0] id_q               [NumWriteTags];
  logic       [NumWriteTags-1:0] last_q;
  logic       [NumWriteTags-1:0] atomic_q;
  logic       [NumWriteTags-1:0] store_q;
  axi_resp_e                     resp_q             [NumWriteTags];
  logic       [NumWriteTags-1:0] owes_line;
  logic                          arrive_valid;
  write_tag_t                    arrive_tag;
  logic       [NumWriteTags-1:0] eligible;
  logic                          pick_valid;
  write_tag_t                    pick_tag;
  port_t                         pick_port;
  logic       [    NumPorts-1:0] retire_grant;
  logic                          retire_grant_valid;
  port_t                         retire_grant_port;
  logic       [    NumPorts-1:0] retire_ack_q;
  logic                          retire_valid;
  write_tag_t                    retire_tag;
  port_t                         retire_port;

  tl_tracker_chain #(
      .NumTags   (NumWriteTags),
      .IndexWidth(IndexWidth),
      .InfoWidth (PortWidth)
  ) u_chain (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .grant_valid_i (grant_valid_i),
      .grant_index_i (grant_index_i),
      .grant_info_i  (grant_port_i),
      .tag_ok_o      (tag_ok_o),
      /* verilator lint_off PINCONNECTEMPTY */
      // Writes need no oldest-of-ID status
      .busy_o        (),
      .link_index_o  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .link_valid_o  (link_valid_o),
      .link_tag_o    (link_tag_o),
      .arrive_valid_i(arrive_valid),
      .arrive_tag_i  (arrive_tag),
      .done_valid_i  (arrive_valid),
      .done_tag_i    (arrive_tag),
      .mark_i        (mark_i),
      .take_valid_i  (pick_valid),
      .take_tag_i    (pick_tag),
      .pass_valid_i  (pick_valid && has_next[pick_tag]),
      .pass_tag_i    (next[pick_tag]),
      .retire_valid_i(retire_valid),
      .retire_tag_i  (retire_tag),
      .retire_index_i({retire_port, port_retire_id_i[retire_port][AxiIdWidth-1:0]}),
      .releasable_o  (releasable),
      .flushed_o     (flushed),
      .alloc_o       (alloc),
      .arrived_o     (arrived),
      /* verilator lint_off PINCONNECTEMPTY */
      .done_o        (),
      /* verilator lint_on PINCONNECTEMPTY */
      .has_next_o    (has_next),
      .next_o        (next),
      .info_o        (tag_port)
  );

  // The piece of an atomic comes from the RAM shared with the read tag table. Port and ID are
  // already kept in flops per tag and are read alongside it.
  assign {table_rd_data_o.piece, table_rd_data_o.store} = table_rd_atomic_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_rd_data_o.port <= '0;
      table_rd_data_o.id   <= '0;
    end else if (table_rd_en_i) begin
      table_rd_data_o.port <= tag_port[table_rd_addr_i];
      table_rd_data_o.id   <= axi_id_t'(id_q[table_rd_addr_i]);
    end
  end

  // What the completion needs, per tag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q   <= '0;
      atomic_q <= '0;
      store_q  <= '0;
      for (int unsigned tag = 0; tag < NumWriteTags; tag++) begin
        id_q[tag]   <= '0;
        resp_q[tag] <= RespOkay;
      end
    end else begin
      if (table_wr_en_i) begin
        id_q[table_wr_tag_i]     <= table_wr_data_i.id[AxiIdWidth-1:0];
        last_q[table_wr_tag_i]   <= table_wr_last_i;
        atomic_q[table_wr_tag_i] <= table_wr_atomic_i;
        store_q[table_wr_tag_i]  <= table_wr_data_i.store;
      end
      if (done_valid_i) begin
        resp_q[done_tag_i] <= done_resp_i;
      end
      if (atomic_error_valid_o) begin
        resp_q[atomic_error_tag_o] <= RespSlverr;
      end
    end
  end

  // Atomics that still owe their port an R line after a flush
  assign owes_line = alloc & atomic_q & ~store_q & ~arrived;
  assign atomic_error_pending_o = owes_line != '0;

  always_comb begin
    atomic_error_valid_o = 1'b0;
    atomic_error_tag_o   = '0;
    if (atomic_error_enable_i) begin
      for (int tag = NumWriteTags - 1; tag >= 0; tag--) begin
        if (owes_line[tag]) begin
          atomic_error_valid_o = 1'b1;
          atomic_error_tag_o   = write_tag_t'(tag);
        end
      end
    end
  end

  // The SLVERR R line also completes the atomic, so it counts as its response
  assign arrive_valid = done_valid_i || atomic_error_valid_o;
  assign arrive_tag   = atomic_error_valid_o ? atomic_error_tag_o : done_tag_i;

  // Completions: one tag per cycle into a port list with room
  always_comb begin
    for (int unsigned tag = 0; tag < NumWriteTags; tag++) begin
      eligible[tag] = releasable[tag] && port_done_room_i[tag_port[tag]];
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  tl_rr_arb #(
      .N(NumWriteTags)
  ) u_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (eligible),
      .advance_i  (1'b1),
      .gnt_o      (),
      .gnt_valid_o(pick_valid),
      .gnt_idx_o  (pick_tag)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign pick_port = tag_port[pick_tag];

  always_comb begin
    port_done_load_o = '0;
    if (pick_valid) begin
      port_done_load_o[pick_port] = 1'b1;
    end
    port_done_entry_o.tag = pick_tag;
    port_done_entry_o.done.id = axi_id_t'(id_q[pick_tag]);
    port_done_entry_o.done.resp = flushed[pick_tag] ? RespSlverr : resp_q[pick_tag];
    port_done_entry_o.done.last = last_q[pick_tag];
    port_done_entry_o.done.atomic = atomic_q[pick_tag];
  end

  // One retirement per cycle, round robin over ports. The grant is worked out from the next
  // state of the ports' pending flags and registered, so a port sees its acknowledgement
  // straight from a register.
  tl_rr_arb #(
      .N(NumPorts)
  ) u_retire_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (port_retire_next_i),
      .advance_i  (1'b1),
      .gnt_o      (retire_grant),
      .gnt_valid_o(retire_grant_valid),
      .gnt_idx_o  (retire_grant_port)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_ack_q <= '0;
      retire_valid <= 1'b0;
      retire_port  <= '0;
    end else begin
      retire_ack_q <= retire_grant;
      retire_valid <= retire_grant_valid;
      retire_port  <= retire_grant_port;
    end
  end

  assign port_retire_ack_o = retire_ack_q;

  assign retire_tag = port_retire_tag_i[retire_port];

  // A flushed AtomicStore never used the streaming line it reserved
  always_comb begin
    stream_credit_o = '0;
    if (retire_valid && atomic_q[retire_tag] && flushed[retire_tag]) begin
      stream_credit_o[retire_port] = 1'b1;
    end
  end

  `TL_ASSERT(TablePortMatches_A, table_wr_en_i |-> tag_port[table_wr_tag_i] == table_wr_data_i.port)
  `TL_ASSERT(AtomicErrorOnlyIdle_A, atomic_error_valid_o |-> !done_valid_i)
  `TL_ASSERT(FlushedAtomicIsStore_A,
             retire_valid && atomic_q[retire_tag] && flushed[retire_tag] |-> store_q[retire_tag])
  `TL_ASSERT(RetirePortMatches_A, retire_valid |-> tag_port[retire_tag] == retire_port)
  `TL_ASSERT(RetireWhenPending_A, retire_valid == (port_retire_valid_i != '0))
  `TL_ASSERT(RetireAckOnlyValid_A, (port_retire_ack_o & ~port_retire_valid_i) == '0)
  `TL_ASSERT(RetireIdMatches_A,
             retire_valid |-> id_q[retire_tag] == port_retire_id_i[retire_port][AxiIdWidth-1:0])

endmodule
