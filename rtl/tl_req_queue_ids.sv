// Per-ID deferral state of the request queue. We count the deferred requests of 32 buckets
// (port, direction and a 2-bit hash of the ID) with the list of each bucket's youngest
// deferral, and keep one bit per port, direction and folded ID that stays set while its bucket
// has anything deferred. The list choice at a pop reads the buckets with this cycle's events
// forwarded, and the head flags are registered from the state after this cycle's events.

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

    input logic    return_i,
    input port_t   return_port_i,
    input dir_e    return_dir_i,
    input axi_id_t return_id_i,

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
    input logic [ NumPortLists-1:0] port_stuck_i,
    input logic [     NumPeers-1:0] peer_limited_i,

    output head_flags_t [NumClasses-1:0][1:0] flags_o,
    output head_flags_t [NumClasses-1:0][1:0] flags_next_o,
    output logic                              any_deferred_o
);

  localparam int unsigned FoldWidth = 4;
  localparam int unsigned NumFolds = 1 << FoldWidth;
  localparam int unsigned HashWidth = 2;
  localparam int unsigned NumHashes = 1 << HashWidth;
  localparam int unsigned CountWidth = RqEntryWidth + 1;

  typedef logic [FoldWidth-1:0] fold_t;
  typedef logic [HashWidth-1:0] hash_t;
  typedef logic [CountWidth-1:0] count_t;

  `TL_ASSERT_INIT(IdFitsFold_A, MaxAxiIdWidth <= 2 * FoldWidth)

  function automatic fold_t id_fold(axi_id_t id);
    logic [2*FoldWidth-1:0] wide;
    wide = (2 * FoldWidth)'(id);
    return wide[FoldWidth-1:0] ^ wide[2*FoldWidth-1:FoldWidth];
  endfunction

  function automatic hash_t fold_hash(fold_t fold);
    return fold[1:0] ^ fold[3:2];
  endfunction

  count_t [NumPorts-1:0][1:0][NumHashes-1:0] count_q;
  count_t [NumPorts-1:0][1:0][NumHashes-1:0] count_d;
  defer_list_t [NumPorts-1:0][1:0][NumHashes-1:0] list_q;
  defer_list_t [NumPorts-1:0][1:0][NumHashes-1:0] list_d;
  logic [NumPorts-1:0][1:0][NumFolds-1:0] bits_q;
  logic [NumPorts-1:0][1:0][NumFolds-1:0] bits_d;

  head_flags_t [NumClasses-1:0][1:0] flags_q;
  head_flags_t [NumClasses-1:0][1:0] flags_d;
  head_flags_t [NumClasses-1:0][1:0] flags_next_q;
  head_flags_t [NumClasses-1:0][1:0] flags_next_d;

  fold_t defer_fold;
  fold_t return_fold;
  hash_t defer_hash;
  hash_t return_hash;
  hash_t choose_hash;

  logic [NumPorts-1:0][1:0][NumHashes-1:0] defer_hit;
  logic [NumPorts-1:0][1:0][NumHashes-1:0] return_hit;
  logic [NumPorts-1:0][1:0][NumHashes-1:0] held_q;
  logic [NumPorts-1:0][1:0][NumHashes-1:0] last_q;
  logic [NumPorts-1:0][1:0][NumHashes-1:0] emptied;
  logic [NumPorts-1:0][1:0][NumHashes-1:0] drains;
  logic [NumPorts-1:0][1:0][NumFolds-1:0] waits;
  logic [NumPorts-1:0][1:0][NumFolds-1:0] deferred;
  logic defer_list_drains;
  logic [(1 << DeferListWidth)-1:0] drains_padded;

  assign defer_fold  = id_fold(defer_id_i);
  assign return_fold = id_fold(return_id_i);
  assign defer_hash  = fold_hash(defer_fold);
  assign return_hash = fold_hash(return_fold);
  assign choose_hash = fold_hash(id_fold(choose_id_i));

  // Bucket events
  always_comb begin
    defer_hit = '0;
    return_hit = '0;
    defer_hit[defer_port_i][defer_dir_i][defer_hash] = defer_i;
    return_hit[return_port_i][return_dir_i][return_hash] = return_i;

    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned dir = 0; dir < 2; dir++) begin
        for (int unsigned hash = 0; hash < NumHashes; hash++) begin
          held_q[port][dir][hash] = count_q[port][dir][hash] != '0;
          last_q[port][dir][hash] = count_q[port][dir][hash] == count_t'(1);
          emptied[port][dir][hash] = return_hit[port][dir][hash] && !defer_hit[port][dir][hash]
              && last_q[port][dir][hash];

          count_d[port][dir][hash] = count_q[port][dir][hash];
          if (defer_hit[port][dir][hash] && !return_hit[port][dir][hash]) begin
            count_d[port][dir][hash] = count_q[port][dir][hash] + 1'b1;
          end else if (return_hit[port][dir][hash] && !defer_hit[port][dir][hash]) begin
            count_d[port][dir][hash] = count_q[port][dir][hash] - 1'b1;
          end
          list_d[port][dir][hash] = defer_hit[port][dir][hash] ? defer_list_i :
              list_q[port][dir][hash];
        end
      end
    end
  end

  // Per-ID bits
  always_comb begin
    bits_d = bits_q;
    if (defer_i) begin
      bits_d[defer_port_i][defer_dir_i][defer_fold] = 1'b1;
    end
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned dir = 0; dir < 2; dir++) begin
        for (int unsigned fold = 0; fold < NumFolds; fold++) begin
          if (emptied[port][dir][fold_hash(fold_t'(fold))]) begin
            bits_d[port][dir][fold] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      list_q  <= '0;
      bits_q  <= '0;
    end else begin
      count_q <= count_d;
      list_q  <= list_d;
      bits_q  <= bits_d;
    end
  end

  // List choice at the pop
  always_comb begin
    choose_held_o = held_q[choose_port_i][choose_dir_i][choose_hash];
    choose_list_o = list_q[choose_port_i][choose_dir_i][choose_hash];
    if (emptied[choose_port_i][choose_dir_i][choose_hash]) begin
      choose_held_o = 1'b0;
    end
    if (defer_hit[choose_port_i][choose_dir_i][choose_hash]) begin
      choose_held_o = 1'b1;
      choose_list_o = defer_list_i;
    end
  end

  assign any_deferred_o = held_q != '0;

  // Waiting and deferred state per ID
  //
  // We work both out for every port, direction and folded ID before the heads look them up, so
  // the path from an offered head to its flag register is one select. The list lookup of a
  // bucket uses the registered list, and only this cycle's deferral brings in its own.
  // List numbers past the last list never occur, and the padding keeps every index in range
  assign drains_padded = (1 << DeferListWidth)'(list_drains_i);
  assign defer_list_drains = drains_padded[defer_list_i];

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned dir = 0; dir < 2; dir++) begin
        for (int unsigned hash = 0; hash < NumHashes; hash++) begin
          drains[port][dir][hash] = defer_hit[port][dir][hash] ? defer_list_drains :
              drains_padded[list_q[port][dir][hash]];
        end
        for (int unsigned fold = 0; fold < NumFolds; fold++) begin
          waits[port][dir][fold] = bits_d[port][dir][fold] &&
              drains[port][dir][fold_hash(fold_t'(fold))] && !port_stuck_i[2*port+dir];
          deferred[port][dir][fold] = bits_d[port][dir][fold] && !waits[port][dir][fold];
        end
      end
    end
  end

  // Head flags
  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      for (int unsigned dir = 0; dir < 2; dir++) begin
        flags_d[cls][dir] = '0;
        if (offer_i[cls][dir].valid) begin
          flags_d[cls][dir].peer_limited = peer_limited_i[offer_i[cls][dir].peer];
          flags_d[cls][dir].id_waits =
              waits[offer_i[cls][dir].port][dir][id_fold(offer_i[cls][dir].id)];
          flags_d[cls][dir].id_deferred =
              deferred[offer_i[cls][dir].port][dir][id_fold(offer_i[cls][dir].id)];
        end

        flags_next_d[cls][dir] = '0;
        if (offer_next_i[cls][dir].valid) begin
          flags_next_d[cls][dir].peer_limited = peer_limited_i[offer_next_i[cls][dir].peer];
          flags_next_d[cls][dir].id_waits =
              waits[offer_next_i[cls][dir].port][dir][id_fold(offer_next_i[cls][dir].id)];
          flags_next_d[cls][dir].id_deferred =
              deferred[offer_next_i[cls][dir].port][dir][id_fold(offer_next_i[cls][dir].id)];
        end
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

  // Assertions
  `TL_ASSERT(ReturnNotAtZero_A, return_i |-> held_q[return_port_i][return_dir_i][return_hash])
  `TL_ASSERT(DeferNotAtFull_A,
             defer_i && !return_hit[defer_port_i][defer_dir_i][defer_hash] |->
                 count_q[defer_port_i][defer_dir_i][defer_hash] < count_t'(RqEntries))
  `TL_ASSERT(AnyDeferredMatches_A, any_deferred_o == (count_q != '0))

  for (genvar port = 0; port < NumPorts; port++) begin : gen_port_assert
    for (genvar dir = 0; dir < 2; dir++) begin : gen_dir_assert
      for (genvar fold = 0; fold < NumFolds; fold++) begin : gen_fold_assert
        `TL_ASSERT(BitImpliesCount_A,
                   bits_q[port][dir][fold] |-> held_q[port][dir][fold_hash(fold_t'(fold))])
      end
    end
  end

endmodule
