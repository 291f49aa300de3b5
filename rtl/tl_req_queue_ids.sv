// Per-ID deferral state of the request queue. We keep one row per port, direction and folded ID
// with a bit that is set while the row has deferred requests and the list of its youngest
// deferral, and the entry of that deferral in a register-file macro. A returned grant reads its
// row, and when the word still names the returned entry one cycle later, the bit is cleared.

`include "tl_assert.svh"

module tl_req_queue_ids
  import tl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        defer_i,
    input port_t       defer_port_i,
    input dir_e        defer_dir_i,
    input axi_id_t     defer_id_i,
    input defer_list_t defer_list_i,
    input rq_entry_t   defer_entry_i,

    input logic      return_i,
    input port_t     return_port_i,
    input dir_e      return_dir_i,
    input axi_id_t   return_id_i,
    input rq_entry_t return_entry_i,

    input  port_t       choose_port_i,
    input  dir_e        choose_dir_i,
    input  axi_id_t     choose_id_i,
    output logic        choose_held_o,
    output defer_list_t choose_list_o,

    // Only the valid bit, port, ID and peer of an offered head matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input rq_head_t [NumClasses-1:0][1:0] offer_i,
    input rq_head_t [NumClasses-1:0][1:0] offer_next_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [NumDeferLists-1:0] list_drains_i,
    input logic [ NumPortLists-1:0] port_pass_i,
    input logic [     NumPeers-1:0] peer_limited_i,

    output head_flags_t [NumClasses-1:0][1:0] flags_o,
    output head_flags_t [NumClasses-1:0][1:0] flags_next_o,
    output logic                              any_deferred_o
);

  localparam int unsigned FoldWidth = 4;
  localparam int unsigned NumFolds = 1 << FoldWidth;
  localparam int unsigned RowWidth = PortWidth + 1 + FoldWidth;
  localparam int unsigned NumRows = 1 << RowWidth;

  typedef logic [FoldWidth-1:0] fold_t;
  typedef logic [RowWidth-1:0] row_t;

  `TL_ASSERT_INIT(IdFitsFold_A, MaxAxiIdWidth <= 2 * FoldWidth)
  `TL_ASSERT_INIT(RowsCoverPorts_A, NumRows == NumPorts * 2 * NumFolds)

  function automatic fold_t id_fold(axi_id_t id);
    logic [2*FoldWidth-1:0] wide;
    wide = (2 * FoldWidth)'(id);
    return wide[FoldWidth-1:0] ^ wide[2*FoldWidth-1:FoldWidth];
  endfunction

  function automatic row_t row_of(port_t port, dir_e dir, axi_id_t id);
    return {port, dir, id_fold(id)};
  endfunction

  logic [NumPorts-1:0][1:0][NumFolds-1:0] bits_q;
  logic [NumPorts-1:0][1:0][NumFolds-1:0] bits_d;
  defer_list_t [NumPorts-1:0][1:0][NumFolds-1:0] list_q;
  defer_list_t [NumPorts-1:0][1:0][NumFolds-1:0] list_d;

  head_flags_t [NumClasses-1:0][1:0] flags_q;
  head_flags_t [NumClasses-1:0][1:0] flags_d;
  head_flags_t [NumClasses-1:0][1:0] flags_next_q;
  head_flags_t [NumClasses-1:0][1:0] flags_next_d;

  row_t defer_row;
  row_t return_row;
  row_t choose_row;
  logic [NumRows-1:0] defer_hit;

  assign defer_row  = row_of(defer_port_i, defer_dir_i, defer_id_i);
  assign return_row = row_of(return_port_i, return_dir_i, return_id_i);
  assign choose_row = row_of(choose_port_i, choose_dir_i, choose_id_i);

  always_comb begin
    defer_hit = '0;
    defer_hit[defer_row] = defer_i;
  end

  // ---------------------------------------------------------------------------------------------
  // Youngest deferred entry per row
  // ---------------------------------------------------------------------------------------------

  // Moves, drops and loads never write here. A moved front is older than the requests behind it,
  // and naming it would clear the bit while they are still deferred.
  rq_entry_t youngest_rd;

  tl_ram_1r1w #(
      .Width     (RqEntryWidth),
      .Depth     (NumRows),
      .ForceMacro(1'b1)
  ) u_youngest (
      .clk_i    (clk_i),
      .wr_en_i  (defer_i),
      .wr_addr_i(defer_row),
      .wr_data_i(defer_entry_i),
      .rd_en_i  (return_i),
      .rd_addr_i(return_row),
      .rd_data_o(youngest_rd)
  );

  // Returned grant of the cycle before
  logic      returned_valid_q;
  row_t      returned_row_q;
  rq_entry_t returned_entry_q;
  logic      returned_kept_q;
  logic      clear_allowed;
  logic      clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      returned_valid_q <= 1'b0;
      returned_kept_q  <= 1'b0;
    end else begin
      returned_valid_q <= return_i;
      returned_kept_q  <= defer_i && defer_row == return_row;
    end
  end

  always_ff @(posedge clk_i) begin
    if (return_i) begin
      returned_row_q   <= return_row;
      returned_entry_q <= return_entry_i;
    end
  end

  // A deferral of the row in the read cycle leaves the old word in the RAM output, and one in
  // this cycle sets the bit again, so either keeps it. The RAM output only comes in at the end.
  assign clear_allowed = returned_valid_q && !returned_kept_q &&
      !(defer_i && defer_row == returned_row_q);
  assign clear = clear_allowed && youngest_rd == returned_entry_q;

  // ---------------------------------------------------------------------------------------------
  // Bits and lists
  // ---------------------------------------------------------------------------------------------

  always_comb begin
    bits_d = bits_q;
    list_d = list_q;
    if (clear) begin
      bits_d[returned_row_q[RowWidth-1-:PortWidth]][returned_row_q[FoldWidth]]
          [returned_row_q[FoldWidth-1:0]] = 1'b0;
    end
    if (defer_i) begin
      bits_d[defer_port_i][defer_dir_i][id_fold(defer_id_i)] = 1'b1;
      list_d[defer_port_i][defer_dir_i][id_fold(defer_id_i)] = defer_list_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bits_q <= '0;
      list_q <= '0;
    end else begin
      bits_q <= bits_d;
      list_q <= list_d;
    end
  end

  // List choice at the pop. This cycle's deferral is forwarded, its clear is not, so at worst one
  // more deferral goes to the list the row has just left.
  always_comb begin
    choose_held_o = bits_q[choose_port_i][choose_dir_i][id_fold(choose_id_i)];
    choose_list_o = list_q[choose_port_i][choose_dir_i][id_fold(choose_id_i)];
    if (defer_i && defer_row == choose_row) begin
      choose_held_o = 1'b1;
      choose_list_o = defer_list_i;
    end
  end

  assign any_deferred_o = bits_q != '0;

  // ---------------------------------------------------------------------------------------------
  // Waiting and deferred state per row
  // ---------------------------------------------------------------------------------------------

  // A row waits while its list drains and is deferred behind it while a limit holds the list, so
  // a list that no limit holds only shrinks. We work both out for every row before the heads
  // look them up, so the path from an offered head to its flag register is one select and the
  // clear of its row. The list lookup of a row uses the registered list, and only this cycle's
  // deferral brings in its own.
  // List numbers past the last list never occur, and the padding keeps every index in range
  logic [(1 << DeferListWidth)-1:0] drains_padded;
  logic defer_list_drains;
  logic [NumPorts-1:0][1:0][NumFolds-1:0] held;
  logic [NumPorts-1:0][1:0][NumFolds-1:0] drains;
  logic [NumPorts-1:0][1:0][NumFolds-1:0] waits;
  logic [NumPorts-1:0][1:0][NumFolds-1:0] deferred;

  assign drains_padded = (1 << DeferListWidth)'(list_drains_i);
  assign defer_list_drains = drains_padded[defer_list_i];
  assign held = bits_q | defer_hit;

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned dir = 0; dir < 2; dir++) begin
        for (int unsigned fold = 0; fold < NumFolds; fold++) begin
          drains[port][dir][fold] = defer_hit[{port_t'(port), dir[0], fold_t'(fold)}] ?
              defer_list_drains : drains_padded[list_q[port][dir][fold]];
          waits[port][dir][fold] = held[port][dir][fold] && drains[port][dir][fold];
          deferred[port][dir][fold] = held[port][dir][fold] && !waits[port][dir][fold];
        end
      end
    end
  end

  // Head flags
  function automatic head_flags_t head_flags(logic valid, port_t port, int unsigned dir,
                                             axi_id_t id, peer_t peer);
    head_flags_t flags;
    logic cleared;
    flags   = '0;
    cleared = clear && returned_row_q == row_of(port, dir_e'(dir), id);
    if (valid) begin
      flags.peer_limited = peer_limited_i[peer];
      flags.id_waits = waits[port][dir][id_fold(id)] && !cleared;
      flags.id_deferred = deferred[port][dir][id_fold(id)] && !cleared;
      flags.port_pass = port_pass_i[{port, 1'(dir)}] &&
          (!held[port][dir][id_fold(id)] || cleared);
    end
    return flags;
  endfunction

  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      for (int unsigned dir = 0; dir < 2; dir++) begin
        flags_d[cls][dir] = head_flags(
          offer_i[cls][dir].valid,
          offer_i[cls][dir].port,
          dir,
          offer_i[cls][dir].id,
          offer_i[cls][dir].peer
        );
        flags_next_d[cls][dir] = head_flags(
          offer_next_i[cls][dir].valid,
          offer_next_i[cls][dir].port,
          dir,
          offer_next_i[cls][dir].id,
          offer_next_i[cls][dir].peer
        );
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q      <= '0;
      flags_next_q <= '0;
    end else begin
      flags_q      <= flags_d;
      flags_next_q <= flags_next_d;
    end
  end

  assign flags_o = flags_q;
  assign flags_next_o = flags_next_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Rows written since reset, for the checks only
  logic [NumRows-1:0] written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (defer_i) begin
      written_q[defer_row] <= 1'b1;
    end
  end

  `TL_ASSERT(ReturnWhileSet_A,
             return_i |-> bits_q[return_port_i][return_dir_i][id_fold(return_id_i)])
  `TL_ASSERT(ReturnRowWritten_A, return_i |-> written_q[return_row])
  `TL_ASSERT_KNOWN(YoungestKnown_A, returned_valid_q ? youngest_rd : '0)
`endif

endmodule
