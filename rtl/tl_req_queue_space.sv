// Space accounting of the request queue. A port reserves the headers and blocks of a whole
// burst before it takes the burst on AW or AR, and the pieces later take their entries from that
// reservation. While the shared pool can cover the worst case, a port gets an open grant, good
// for any one burst of up to 16 pieces, and otherwise a grant for the one burst it holds.
// Per class we count headers, writes and blocks from reservation until grant or block return.
// Per port we count the headers of reads, the headers of writes and the blocks the same way, and
// a port side is granted only while its count plus the pieces stays within the port's cap.

`include "tl_assert.svh"

module tl_req_queue_space
  import tl_pkg::*;
  import tl_req_queue_pkg::*;
(
    input logic    clk_i,
    input logic    rst_ni,
    input cfg_rq_t cfg_i,

    // Reservations of the ports
    input  rq_rsv_t [NumPorts-1:0][1:0] rsv_i,
    output logic    [NumPorts-1:0][1:0] rsv_open_o,
    output logic    [NumPorts-1:0][1:0] rsv_grant_o,

    // Events of the cycle
    input logic   enq_fire_i,
    input class_t enq_cls_i,
    input logic   enq_write_i,
    input port_t  enq_port_i,
    input logic   pop_fire_i,
    input class_t pop_cls_i,
    input logic   pop_write_i,
    input port_t  pop_port_i,
    input logic   free_fire_i,
    input class_t free_cls_i,
    input port_t  free_port_i,

    output logic running_o
);

  localparam int unsigned HdrSumWidth = HdrCountWidth + ClassWidth + 1;
  localparam int unsigned BlkSumWidth = BlkCountWidth + ClassWidth;

  // One requester per port and direction, numbered 2 * port + direction
  localparam int unsigned NumRsv = 2 * NumPorts;
  localparam int unsigned RsvIndexWidth = $clog2(NumRsv);
  localparam int unsigned TokenWidth = $clog2(NumRsv + 1);
  localparam int unsigned RsvShift = $clog2(RsvMax);
  localparam int unsigned HdrChargeWidth = $clog2((NumRsv + 1) * RsvMax + 1);
  localparam int unsigned BlkChargeWidth = $clog2((NumPorts + 1) * RsvMax + 1);
  localparam int unsigned BudgetWidth = HdrCountWidth + 2;

  typedef logic [HdrChargeWidth-1:0] hdr_charge_t;
  typedef logic [BlkChargeWidth-1:0] blk_charge_t;
  typedef logic [TokenWidth-1:0] token_t;
  typedef logic signed [BudgetWidth-1:0] budget_t;
  typedef logic signed [BudgetWidth:0] limit_t;

  typedef struct packed {
    logic       valid;
    logic       write;
    port_t      port;
    class_t     cls;
    rsv_count_t count;
  } charge_t;

  function automatic logic is_write(int unsigned k);
    return (k % 2) == int'(DirWrite);
  endfunction

  // Open grants that fit a budget, at most limit
  function automatic token_t tokens_of(budget_t budget, token_t limit);
    budget_t whole;
    whole = budget >>> RsvShift;
    if (budget < 0) return '0;
    if (whole >= budget_t'(limit)) return limit;
    return token_t'(whole);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------------------------

  // New minimums are taken over in the cycle after they change, also under traffic. The shared
  // use below is summed again from the per-class counts, and the caps of the shared pools are
  // formed from the minimums, each in two cycles, so no reservation is made for three cycles
  // after a change.
  localparam int unsigned SettleCycles = 3;

  cfg_rq_t cfg_q;
  logic [NumClasses-1:0][HdrCountWidth-1:0] hdr_pair_q;
  hdr_count_t hdr_cap_q;
  blk_count_t blk_cap_q;
  logic [1:0] settle_q;
  logic cfg_valid_q;
  logic cfg_apply;
  logic hold;

  // Caps of the shared pools. The register block keeps the minimums 16 headers and 16 blocks
  // below the pools, so neither cap is ever below 16.
  always_ff @(posedge clk_i) begin
    logic [HdrSumWidth-1:0] hdr_sum;
    logic [BlkSumWidth-1:0] blk_sum;
    hdr_sum = '0;
    blk_sum = '0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      hdr_pair_q[c] <= HdrCountWidth'(cfg_q.min_headers[c]) +
          HdrCountWidth'(cfg_q.min_write_headers[c]);
      hdr_sum = hdr_sum + HdrSumWidth'(hdr_pair_q[c]);
      blk_sum = blk_sum + BlkSumWidth'(cfg_q.min_blocks[c]);
    end
    hdr_cap_q <= HdrCountWidth'(HdrSumWidth'(RqEntries) - hdr_sum);
    blk_cap_q <= BlkCountWidth'(BlkSumWidth'(RqBlocks) - blk_sum);
  end

  assign cfg_apply = !cfg_valid_q || (cfg_i != cfg_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_valid_q <= 1'b0;
      settle_q    <= '0;
      cfg_q       <= '0;
    end else begin
      if (cfg_apply) begin
        cfg_valid_q <= 1'b1;
        cfg_q       <= cfg_i;
        settle_q    <= '0;
      end else if (settle_q != 2'(SettleCycles)) begin
        settle_q <= settle_q + 1'b1;
      end
    end
  end

  assign hold = !cfg_valid_q || (settle_q != 2'(SettleCycles));
  assign running_o = cfg_valid_q;

  // ---------------------------------------------------------------------------------------------
  // Charges
  // ---------------------------------------------------------------------------------------------

  // A burst taken on an open grant is charged in the cycle after its handshake, a granted burst
  // in the cycle after its grant
  rq_rsv_t [NumRsv-1:0] rsv;
  charge_t grant_charge_q;
  hdr_charge_t charge_hdr;
  blk_charge_t charge_blk;
  hdr_charge_t [NumClasses-1:0] add_hdr;
  blk_charge_t [NumClasses-1:0] add_blk;

  always_comb begin
    for (int unsigned k = 0; k < NumRsv; k++) begin
      rsv[k] = rsv_i[k/2][k%2];
    end
  end

  // The counts of bursts taken on open grants come straight from the port registers, so they
  // are summed as a balanced tree and added last, after everything the queue holds itself.
  hdr_charge_t grant_hdr;
  blk_charge_t grant_blk;
  hdr_charge_t taken_hdr;
  blk_charge_t taken_blk;

  always_comb begin
    hdr_charge_t [NumRsv-1:0] hdr_level;
    blk_charge_t [NumPorts-1:0] blk_level;
    for (int unsigned k = 0; k < NumRsv; k++) begin
      hdr_level[k] = rsv[k].taken ? hdr_charge_t'(rsv[k].count) : '0;
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      blk_level[p] = rsv[2*p+int'(DirWrite)].taken ?
          blk_charge_t'(rsv[2*p+int'(DirWrite)].count) : '0;
    end
    for (int unsigned width = NumRsv / 2; width >= 1; width /= 2) begin
      for (int unsigned i = 0; i < width; i++) begin
        hdr_level[i] = hdr_level[2*i] + hdr_level[2*i+1];
      end
    end
    for (int unsigned width = NumPorts / 2; width >= 1; width /= 2) begin
      for (int unsigned i = 0; i < width; i++) begin
        blk_level[i] = blk_level[2*i] + blk_level[2*i+1];
      end
    end
    taken_hdr = hdr_level[0];
    taken_blk = blk_level[0];
  end

  always_comb begin
    grant_hdr = grant_charge_q.valid ? hdr_charge_t'(grant_charge_q.count) : '0;
    grant_blk = (grant_charge_q.valid && grant_charge_q.write) ?
        blk_charge_t'(grant_charge_q.count) : '0;
    charge_hdr = grant_hdr + taken_hdr;
    charge_blk = grant_blk + taken_blk;

    for (int unsigned c = 0; c < NumClasses; c++) begin
      logic granted;
      granted = grant_charge_q.valid && (grant_charge_q.cls == class_t'(c));
      add_hdr[c] = granted ? hdr_charge_t'(grant_charge_q.count) : '0;
      add_blk[c] = (granted && grant_charge_q.write) ? blk_charge_t'(grant_charge_q.count) : '0;
      for (int unsigned k = 0; k < NumRsv; k++) begin
        if (rsv[k].taken && (rsv[k].cls == class_t'(c))) begin
          add_hdr[c] = add_hdr[c] + hdr_charge_t'(rsv[k].count);
          if (is_write(k)) begin
            add_blk[c] = add_blk[c] + blk_charge_t'(rsv[k].count);
          end
        end
      end
    end
  end

  // Classes charged in this cycle, whose counts do not show the charge yet
  logic [NumClasses-1:0] class_charged;

  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      class_charged[c] = grant_charge_q.valid && (grant_charge_q.cls == class_t'(c));
      for (int unsigned k = 0; k < NumRsv; k++) begin
        class_charged[c] = class_charged[c] || (rsv[k].taken && (rsv[k].cls == class_t'(c)));
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------------------------

  // Per class we count all headers, the writes among them and the blocks, reserved or in the
  // queue. Headers of writes up to min_write_headers are covered by the write reserve, the rest
  // up to min_headers by the class reserve, and whatever lies above both comes from the shared
  // pool.
  hdr_count_t [NumClasses-1:0] headers_q;
  hdr_count_t [NumClasses-1:0] writes_q;
  blk_count_t [NumClasses-1:0] blocks_q;
  hdr_count_t [NumClasses-1:0] headers_d;
  hdr_count_t [NumClasses-1:0] writes_d;
  blk_count_t [NumClasses-1:0] blocks_d;
  hdr_count_t [NumClasses-1:0] rest;
  hdr_count_t hdr_total_q;
  hdr_count_t hdr_total_d;
  blk_count_t blk_total_q;
  blk_count_t blk_total_d;

  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      hdr_count_t min_write;
      logic pop_c;
      logic free_c;
      min_write = hdr_count_t'(cfg_q.min_write_headers[c]);
      rest[c] = headers_q[c] - ((writes_q[c] < min_write) ? writes_q[c] : min_write);

      pop_c = pop_fire_i && (pop_cls_i == class_t'(c));
      free_c = free_fire_i && (free_cls_i == class_t'(c));
      headers_d[c] = headers_q[c] + hdr_count_t'(add_hdr[c]) - hdr_count_t'(pop_c);
      writes_d[c] = writes_q[c] + hdr_count_t'(add_blk[c]) - hdr_count_t'(pop_c && pop_write_i);
      blocks_d[c] = blocks_q[c] + blk_count_t'(add_blk[c]) - blk_count_t'(free_c);
    end
    hdr_total_d = hdr_total_q + hdr_count_t'(charge_hdr) - hdr_count_t'(pop_fire_i);
    blk_total_d = blk_total_q + blk_count_t'(charge_blk) - blk_count_t'(free_fire_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      headers_q   <= '0;
      writes_q    <= '0;
      blocks_q    <= '0;
      hdr_total_q <= '0;
      blk_total_q <= '0;
    end else begin
      headers_q   <= headers_d;
      writes_q    <= writes_d;
      blocks_q    <= blocks_d;
      hdr_total_q <= hdr_total_d;
      blk_total_q <= blk_total_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Per-port counts
  // ---------------------------------------------------------------------------------------------

  // Per port the headers of reads, the headers of writes and the blocks, reserved or in the
  // queue, deferred or returned, charged as the class counts are and released at grant and at
  // block return. A lowered cap takes nothing back, so a count may lie above its cap.
  hdr_count_t [NumPorts-1:0][1:0] port_hdr_q;
  hdr_count_t [NumPorts-1:0][1:0] port_hdr_d;
  blk_count_t [NumPorts-1:0] port_blk_q;
  blk_count_t [NumPorts-1:0] port_blk_d;

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned d = 0; d < 2; d++) begin
        int unsigned k;
        logic granted;
        logic pop_p;
        k = 2 * p + d;
        granted = grant_charge_q.valid && grant_charge_q.port == port_t'(p) &&
            grant_charge_q.write == (d == int'(DirWrite));
        pop_p = pop_fire_i && pop_port_i == port_t'(p) && pop_write_i == (d == int'(DirWrite));
        port_hdr_d[p][d] = port_hdr_q[p][d] +
            (granted ? hdr_count_t'(grant_charge_q.count) : '0) +
            (rsv[k].taken ? hdr_count_t'(rsv[k].count) : '0) - hdr_count_t'(pop_p);
      end
      port_blk_d[p] = port_blk_q[p] +
          ((grant_charge_q.valid && grant_charge_q.write && grant_charge_q.port == port_t'(p)) ?
           blk_count_t'(grant_charge_q.count) : '0) +
          (rsv[2*p+int'(DirWrite)].taken ? blk_count_t'(rsv[2*p+int'(DirWrite)].count) : '0) -
          blk_count_t'(free_fire_i && free_port_i == port_t'(p));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_hdr_q <= '0;
      port_blk_q <= '0;
    end else begin
      port_hdr_q <= port_hdr_d;
      port_blk_q <= port_blk_d;
    end
  end

  // Unused minimums of each class
  hdr_count_t [NumClasses-1:0] own_read;
  hdr_count_t [NumClasses-1:0] own_write;
  blk_count_t [NumClasses-1:0] own_block;

  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      hdr_count_t min_hdr;
      hdr_count_t min_write;
      blk_count_t min_blk;
      min_hdr = hdr_count_t'(cfg_q.min_headers[c]);
      min_write = hdr_count_t'(cfg_q.min_write_headers[c]);
      min_blk = blk_count_t'(cfg_q.min_blocks[c]);
      own_read[c] = (rest[c] < min_hdr) ? min_hdr - rest[c] : '0;
      own_write[c] = own_read[c] + ((writes_q[c] < min_write) ? min_write - writes_q[c] : '0);
      own_block[c] = (blocks_q[c] < min_blk) ? min_blk - blocks_q[c] : '0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Shared use
  // ---------------------------------------------------------------------------------------------

  // The shared use is summed over the classes in two register stages, so it lags the counts by
  // two cycles. Frees in those cycles only lower the true use, and the charges of those cycles
  // are added back in full, so the bound is never below the true use. After a change of the
  // minimums the use can lie above the new cap. The pool then takes nothing more until enough
  // of it has been granted.
  hdr_count_t [NumClasses-1:0] over_hdr_q;
  blk_count_t [NumClasses-1:0] over_blk_q;
  hdr_count_t shared_hdr_q;
  blk_count_t shared_blk_q;
  hdr_charge_t [1:0] hdr_draws_q;
  blk_charge_t [1:0] blk_draws_q;
  logic [HdrCountWidth:0] shared_hdr_bound;
  logic [BlkCountWidth:0] shared_blk_bound;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      over_hdr_q   <= '0;
      over_blk_q   <= '0;
      shared_hdr_q <= '0;
      shared_blk_q <= '0;
      hdr_draws_q  <= '0;
      blk_draws_q  <= '0;
    end else begin
      hdr_count_t hdr_sum;
      blk_count_t blk_sum;
      hdr_sum = '0;
      blk_sum = '0;
      for (int unsigned c = 0; c < NumClasses; c++) begin
        hdr_count_t min_hdr;
        blk_count_t min_blk;
        min_hdr = hdr_count_t'(cfg_q.min_headers[c]);
        min_blk = blk_count_t'(cfg_q.min_blocks[c]);
        over_hdr_q[c] <= (rest[c] > min_hdr) ? rest[c] - min_hdr : '0;
        over_blk_q[c] <= (blocks_q[c] > min_blk) ? blocks_q[c] - min_blk : '0;
        hdr_sum = hdr_sum + over_hdr_q[c];
        blk_sum = blk_sum + over_blk_q[c];
      end
      shared_hdr_q <= hdr_sum;
      shared_blk_q <= blk_sum;
      hdr_draws_q  <= {hdr_draws_q[0], charge_hdr};
      blk_draws_q  <= {blk_draws_q[0], charge_blk};
    end
  end

  assign shared_hdr_bound = (HdrCountWidth + 1)'(shared_hdr_q) +
      (HdrCountWidth + 1)'(hdr_draws_q[0]) + (HdrCountWidth + 1)'(hdr_draws_q[1]);
  assign shared_blk_bound = (BlkCountWidth + 1)'(shared_blk_q) +
      (BlkCountWidth + 1)'(blk_draws_q[0]) + (BlkCountWidth + 1)'(blk_draws_q[1]);

  // ---------------------------------------------------------------------------------------------
  // Budgets
  // ---------------------------------------------------------------------------------------------

  // Not yet in the counts are this cycle's charges and whatever the ports with an open grant
  // take in this cycle, which we count as a full 16 pieces each, drawn from the shared pool
  logic [NumRsv-1:0] open_q;
  logic [NumRsv-1:0] grant_q;
  budget_t base_free_hdr;
  budget_t base_free_blk;
  budget_t base_room_hdr;
  budget_t base_room_blk;
  budget_t free_hdr;
  budget_t free_blk;
  budget_t room_hdr;
  budget_t room_blk;
  budget_t budget_hdr;
  budget_t budget_blk;

  always_comb begin
    token_t open_all;
    token_t open_writes;
    hdr_count_t held_hdr;
    blk_count_t held_blk;
    open_all = '0;
    open_writes = '0;
    for (int unsigned k = 0; k < NumRsv; k++) begin
      open_all = open_all + token_t'(open_q[k]);
      if (is_write(k)) begin
        open_writes = open_writes + token_t'(open_q[k]);
      end
    end
    held_hdr = hdr_count_t'(grant_hdr) + (hdr_count_t'(open_all) << RsvShift);
    held_blk = blk_count_t'(grant_blk) + (blk_count_t'(open_writes) << RsvShift);

    // Everything but the bursts just taken on open grants
    base_free_hdr = budget_t'(hdr_cap_q) - budget_t'(shared_hdr_bound) - budget_t'(held_hdr);
    base_free_blk = budget_t'(blk_cap_q) - budget_t'(shared_blk_bound) - budget_t'(held_blk);
    base_room_hdr = budget_t'(RqEntries) - budget_t'(hdr_total_q) - budget_t'(held_hdr);
    base_room_blk = budget_t'(RqBlocks) - budget_t'(blk_total_q) - budget_t'(held_blk);

    free_hdr = base_free_hdr - budget_t'(taken_hdr);
    free_blk = base_free_blk - budget_t'(taken_blk);
    room_hdr = base_room_hdr - budget_t'(taken_hdr);
    room_blk = base_room_blk - budget_t'(taken_blk);

    // Both sides lose the same taken count, so the smaller is picked ahead of it
    budget_hdr = ((base_free_hdr < base_room_hdr) ? base_free_hdr : base_room_hdr) -
        budget_t'(taken_hdr);
    budget_blk = ((base_free_blk < base_room_blk) ? base_free_blk : base_room_blk) -
        budget_t'(taken_blk);
  end

  // ---------------------------------------------------------------------------------------------
  // Port caps
  // ---------------------------------------------------------------------------------------------

  // What each side may still reserve under its port's caps: the cap less the count, the burst
  // granted in the cycle before and the open grant of this cycle, each counted at 16 pieces
  // until the port reports the burst. The burst taken on an open grant in the last cycle comes
  // from the port registers and is compared last. An open grant needs 16 pieces more, a grant
  // for one burst its own pieces.
  typedef logic signed [HdrCountWidth+1:0] cap_room_t;

  cap_room_t [NumRsv-1:0] side_room_hdr;
  cap_room_t [NumRsv-1:0] side_room_blk;
  logic [NumRsv-1:0] port_open_ok;
  logic [NumRsv-1:0] port_grant_ok;

  always_comb begin
    for (int unsigned k = 0; k < NumRsv; k++) begin
      int unsigned p;
      logic write;
      cap_room_t charged;
      cap_room_t cap_hdr;
      cap_room_t taken;
      p = k / 2;
      write = is_write(k);
      charged = (grant_charge_q.valid && grant_charge_q.port == port_t'(p) &&
                 grant_charge_q.write == write) ? cap_room_t'(grant_charge_q.count) : '0;
      cap_hdr = write ? cap_room_t'(cfg_q.port_write_headers[p]) :
          cap_room_t'(cfg_q.port_read_headers[p]);
      side_room_hdr[k] = cap_hdr - cap_room_t'(port_hdr_q[p][k%2]) - charged -
          (open_q[k] ? cap_room_t'(RsvMax) : '0);
      side_room_blk[k] = cap_room_t'(cfg_q.port_blocks[p]) - cap_room_t'(port_blk_q[p]) -
          charged - (open_q[k] ? cap_room_t'(RsvMax) : '0);
      taken = rsv[k].taken ? cap_room_t'(rsv[k].count) : '0;
      port_open_ok[k] = (taken + cap_room_t'(RsvMax) <= side_room_hdr[k]) &&
          (!write || (taken + cap_room_t'(RsvMax) <= side_room_blk[k]));
      port_grant_ok[k] = (taken + cap_room_t'(rsv[k].count) <= side_room_hdr[k]) &&
          (!write || (taken + cap_room_t'(rsv[k].count) <= side_room_blk[k]));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Waiting bursts
  // ---------------------------------------------------------------------------------------------

  // Small bursts can keep the shared pools from ever emptying, and a burst that needs more of
  // them than they leave would then wait for good. We follow one side whose burst is on offer
  // within its port caps and not granted, and note every pool it has been short of since. Once
  // it has been passed over WaitPasses times, the other sides take nothing from those shared
  // pools, by open grants or otherwise, so they drain to the waiting burst. The pools stay noted
  // until the burst goes, or other sides could refill each pool while the other one drains. A
  // side held back by its port caps is not followed, because there the caps and not the pools
  // decide when it goes.
  //
  // We count passes and not cycles, so that bursts of one size that take turns at a full pool
  // never hold each other back. A pass is a cycle in which another side got the grant for one
  // burst while the followed burst fit, or, while it did not fit, got a grant that needs a noted
  // pool or a share of it that the open grants set aside. While the burst also lacks the other
  // pool, such a draw counts only against an earlier draw on that pool, one pass for each.
  // Otherwise that pool only drains and holds the burst anyway, and the shares of the open
  // grants, which come in nearly every cycle, would count every cycle again. What a cycle
  // decided is registered and counted in the next, to keep the count off the grant path.
  localparam int unsigned WaitPasses = 32;
  localparam int unsigned WaitWidth = $clog2(WaitPasses);

  logic [RsvIndexWidth-1:0] turn_q;
  logic [NumRsv-1:0] waiting;
  logic [NumRsv-1:0] short_hdr;
  logic [NumRsv-1:0] short_blk;
  logic [NumRsv-1:0] eligible;
  logic [NumRsv-1:0] open_able;
  token_t used_hdr;
  token_t used_blk;
  logic waiter_valid_q;
  logic [RsvIndexWidth-1:0] waiter_q;
  logic [WaitWidth-1:0] wait_q;
  logic waiter_short_hdr_q;
  logic waiter_short_blk_q;
  logic waiter_due;

  // The followed side and the draws of the other sides, as the last cycle saw them
  logic seen_q;
  logic seen_fit_q;
  logic seen_short_hdr_q;
  logic seen_short_blk_q;
  logic set_aside_hdr_q;
  logic set_aside_blk_q;
  logic drawn_hdr_q;
  logic drawn_blk_q;
  logic [NumRsv-1:0] other_sides;
  logic [NumRsv-1:0] write_sides;
  logic hit_hdr;
  logic hit_blk;
  logic passed;

  always_comb begin
    for (int unsigned k = 0; k < NumRsv; k++) begin
      waiting[k] = rsv[k].offer && (rsv[k].count != '0) && !open_q[k] && !grant_q[k] &&
          port_grant_ok[k];
      other_sides[k] = waiter_q != RsvIndexWidth'(k);
      write_sides[k] = is_write(k);
    end
  end

  assign waiter_due = waiter_valid_q && (wait_q == WaitWidth'(WaitPasses - 1));

  // Passes of the last cycle
  always_comb begin
    logic lost;
    logic gate;
    hit_hdr = waiter_short_hdr_q && (set_aside_hdr_q || |(grant_q & other_sides));
    hit_blk = waiter_short_blk_q && (set_aside_blk_q || |(grant_q & write_sides & other_sides));
    lost = seen_fit_q && |(grant_q & other_sides);
    gate = (!seen_short_hdr_q || hit_hdr || drawn_hdr_q) &&
        (!seen_short_blk_q || hit_blk || drawn_blk_q);
    passed = seen_q && (lost || (!seen_fit_q && (hit_hdr || hit_blk) && gate));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q           <= 1'b0;
      seen_fit_q       <= 1'b0;
      seen_short_hdr_q <= 1'b0;
      seen_short_blk_q <= 1'b0;
      set_aside_hdr_q  <= 1'b0;
      set_aside_blk_q  <= 1'b0;
    end else begin
      seen_q           <= waiter_valid_q && waiting[waiter_q];
      seen_fit_q       <= eligible[waiter_q];
      seen_short_hdr_q <= short_hdr[waiter_q];
      seen_short_blk_q <= short_blk[waiter_q];
      set_aside_hdr_q  <= !hold && (used_hdr != '0) && |(open_able & other_sides);
      set_aside_blk_q  <= !hold && (used_blk != '0) && |(open_able & write_sides & other_sides);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiter_valid_q     <= 1'b0;
      waiter_q           <= '0;
      wait_q             <= '0;
      waiter_short_hdr_q <= 1'b0;
      waiter_short_blk_q <= 1'b0;
      drawn_hdr_q        <= 1'b0;
      drawn_blk_q        <= 1'b0;
    end else if (waiter_valid_q) begin
      waiter_short_hdr_q <= waiter_short_hdr_q || short_hdr[waiter_q];
      waiter_short_blk_q <= waiter_short_blk_q || short_blk[waiter_q];
      drawn_hdr_q <= (drawn_hdr_q && !(passed && seen_short_hdr_q && !hit_hdr)) ||
          (seen_q && !seen_fit_q && hit_hdr);
      drawn_blk_q <= (drawn_blk_q && !(passed && seen_short_blk_q && !hit_blk)) ||
          (seen_q && !seen_fit_q && hit_blk);
      if (!waiting[waiter_q]) begin
        waiter_valid_q <= 1'b0;
      end else if (!waiter_due && passed) begin
        wait_q <= wait_q + 1'b1;
      end
    end else begin
      // The first waiting side in the order of the open grants
      logic found;
      found = 1'b0;
      for (int unsigned j = 0; j < NumRsv; j++) begin
        logic [RsvIndexWidth-1:0] k;
        k = RsvIndexWidth'(j) ^ turn_q;
        if (!found && waiting[k]) begin
          found = 1'b1;
          waiter_q <= k;
        end
      end
      waiter_valid_q     <= found;
      wait_q             <= '0;
      waiter_short_hdr_q <= 1'b0;
      waiter_short_blk_q <= 1'b0;
      drawn_hdr_q        <= 1'b0;
      drawn_blk_q        <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Open grants
  // ---------------------------------------------------------------------------------------------

  // Open grants go first to the ports that took a burst in the last cycle or have one on offer,
  // then to the idle ones, so that a lone burst is taken at once while space is plentiful. Within
  // each group the order is the requester number XOR a count that steps every cycle. Any two
  // requesters then lead each other in half the cycles, and the two sides of a port swap places
  // every cycle. We use XOR and not a rotation because a rotation over all eight requesters puts
  // the AR side ahead of its own AW side in seven cycles of eight.
  logic [NumRsv-1:0] active;
  logic [NumRsv-1:0] open_d;
  token_t tokens_hdr;
  token_t tokens_blk;

  // Only the sides within their port caps take open grants, so only they go ahead of others, and
  // the open grants of a cycle use at most as many tokens as there are such sides. Behind a due
  // waiter no other side takes one that would draw on a pool the waiter is short of.
  always_comb begin
    logic [NumRsv-1:0][RsvIndexWidth:0] place;
    token_t able_all;
    token_t able_writes;

    for (int unsigned k = 0; k < NumRsv; k++) begin
      open_able[k] = port_open_ok[k] &&
          !(waiter_due && (waiter_q != RsvIndexWidth'(k)) &&
            (waiter_short_hdr_q || (is_write(k) && waiter_short_blk_q)));
    end

    tokens_hdr = tokens_of(budget_hdr, token_t'(NumRsv));
    tokens_blk = tokens_of(budget_blk, token_t'(NumPorts));
    able_all = '0;
    able_writes = '0;
    for (int unsigned k = 0; k < NumRsv; k++) begin
      able_all = able_all + token_t'(open_able[k]);
      if (is_write(k)) begin
        able_writes = able_writes + token_t'(open_able[k]);
      end
    end
    used_hdr = (able_all < tokens_hdr) ? able_all : tokens_hdr;

    // An open grant on AW needs a header token as well, so without one no block is set aside
    if (tokens_hdr == '0) begin
      able_writes = '0;
    end
    used_blk = (able_writes < tokens_blk) ? able_writes : tokens_blk;

    for (int unsigned k = 0; k < NumRsv; k++) begin
      active[k] = rsv[k].offer || rsv[k].taken;
      place[k]  = {!active[k], RsvIndexWidth'(k) ^ turn_q};
    end

    for (int unsigned k = 0; k < NumRsv; k++) begin
      token_t ahead_all;
      token_t ahead_writes;
      ahead_all = '0;
      ahead_writes = '0;
      for (int unsigned j = 0; j < NumRsv; j++) begin
        if (open_able[j] && place[j] < place[k]) begin
          ahead_all = ahead_all + 1'b1;
          if (is_write(j)) begin
            ahead_writes = ahead_writes + 1'b1;
          end
        end
      end
      open_d[k] = !hold && open_able[k] && (ahead_all < tokens_hdr) &&
          (!is_write(k) || (ahead_writes < tokens_blk));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Grants for one burst
  // ---------------------------------------------------------------------------------------------

  // A burst on offer that gets no open grant may be granted exactly what it needs, from the
  // budget that the open grants of this cycle leave. One such grant is made per cycle.
  logic [NumRsv-1:0] grant_d;
  logic grant_valid;
  logic [RsvIndexWidth-1:0] grant_index;
  charge_t grant_charge_d;

  always_comb begin
    budget_t left_free_hdr;
    budget_t left_free_blk;
    budget_t left_room_hdr;
    budget_t left_room_blk;

    // Every side that may take an open grant takes part in them, so they use every whole 16 of
    // the budget up to one for each such side
    left_free_hdr = free_hdr - (budget_t'(used_hdr) <<< RsvShift);
    left_room_hdr = room_hdr - (budget_t'(used_hdr) <<< RsvShift);
    left_free_blk = free_blk - (budget_t'(used_blk) <<< RsvShift);
    left_room_blk = room_blk - (budget_t'(used_blk) <<< RsvShift);

    for (int unsigned k = 0; k < NumRsv; k++) begin
      class_t cls;
      logic write;
      hdr_count_t count;
      hdr_count_t own;
      limit_t limit_hdr;
      limit_t limit_blk;
      logic own_hdr;
      logic own_blk;
      logic shared_hdr;
      logic shared_blk;
      logic behind;
      logic free_hdr_ok;
      logic free_blk_ok;
      logic fits;
      cls = rsv[k].cls;
      write = is_write(k);
      count = hdr_count_t'(rsv[k].count);
      own = write ? own_write[cls] : own_read[cls];

      // The draw beyond the class's own space must fit what is left, so the count is compared
      // with own plus left to keep it off the subtract
      limit_hdr = limit_t'(own) + limit_t'(left_free_hdr);
      limit_blk = limit_t'(own_block[cls]) + limit_t'(left_free_blk);
      shared_hdr = !left_free_hdr[BudgetWidth-1] && (limit_t'(count) <= limit_hdr);
      shared_blk = !left_free_blk[BudgetWidth-1] && (limit_t'(count) <= limit_blk);

      // A burst that its class's own space covers draws nothing from the shared pool, so it
      // needs only free room, also while the pool is over its cap. The counts miss the charges
      // of this cycle, so a class charged in it waits a cycle.
      own_hdr = !class_charged[cls] && (count <= own);
      own_blk = !class_charged[cls] && (blk_count_t'(count) <= own_block[cls]);

      free_hdr_ok = budget_t'(count) <= left_room_hdr;
      free_blk_ok = budget_t'(count) <= left_room_blk;
      short_hdr[k] = !free_hdr_ok || !(own_hdr || shared_hdr);
      short_blk[k] = write && (!free_blk_ok || !(own_blk || shared_blk));

      // Behind a due waiter the other sides take nothing from the shared pools it is short of
      behind = waiter_due && (waiter_q != RsvIndexWidth'(k));
      fits = free_hdr_ok && (own_hdr || (shared_hdr && !(behind && waiter_short_hdr_q))) &&
          (!write || (free_blk_ok &&
                      (own_blk || (shared_blk && !(behind && waiter_short_blk_q)))));
      // A local error needs nothing and is never held back
      eligible[k] = !hold && rsv[k].offer && !open_q[k] && !open_d[k] && !grant_q[k] &&
          ((count == '0) || (fits && port_grant_ok[k]));
    end
  end

  tl_rr_arb #(
      .N(NumRsv)
  ) u_grant_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (eligible),
      .advance_i  (1'b1),
      .gnt_o      (grant_d),
      .gnt_valid_o(grant_valid),
      .gnt_idx_o  (grant_index)
  );

  assign grant_charge_d = '{
          valid: grant_valid,
          write: grant_index[0],
          port: port_t'(grant_index >> 1),
          cls: rsv[grant_index].cls,
          count: rsv[grant_index].count
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q         <= '0;
      grant_q        <= '0;
      grant_charge_q <= '0;
      turn_q         <= '0;
    end else begin
      open_q         <= open_d;
      grant_q        <= grant_d;
      grant_charge_q <= grant_charge_d;
      turn_q         <= turn_q + 1'b1;
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < NumRsv; k++) begin
      rsv_open_o[k/2][k%2]  = open_q[k];
      rsv_grant_o[k/2][k%2] = grant_q[k];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  int unsigned shared_hdr_now;
  int unsigned shared_blk_now;
  int unsigned unused_hdr;
  int unsigned unused_blk;

  // True shared use and unused minimums from the counts of this cycle
  always_comb begin
    shared_hdr_now = 0;
    shared_blk_now = 0;
    unused_hdr = 0;
    unused_blk = 0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      int unsigned min_write;
      int unsigned min_hdr;
      int unsigned min_blk;
      min_write = int'(cfg_q.min_write_headers[c]);
      min_hdr   = int'(cfg_q.min_headers[c]);
      min_blk   = int'(cfg_q.min_blocks[c]);
      if (int'(writes_q[c]) < min_write) unused_hdr += min_write - int'(writes_q[c]);
      if (int'(rest[c]) < min_hdr) unused_hdr += min_hdr - int'(rest[c]);
      else shared_hdr_now += int'(rest[c]) - min_hdr;
      if (int'(blocks_q[c]) < min_blk) unused_blk += min_blk - int'(blocks_q[c]);
      else shared_blk_now += int'(blocks_q[c]) - min_blk;
    end
  end

  // Reserved and queued entries per class, kept apart here, where the design keeps only their sum
  int reserved_hdr[NumClasses];
  int reserved_blk[NumClasses];
  int queued_hdr[NumClasses];
  int queued_wr[NumClasses];
  int queued_blk[NumClasses];
  logic counts_match;
  logic reserve_negative;
  int unsigned steady_cycles;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumClasses; c++) begin
        reserved_hdr[c] <= 0;
        reserved_blk[c] <= 0;
        queued_hdr[c]   <= 0;
        queued_wr[c]    <= 0;
        queued_blk[c]   <= 0;
      end
      steady_cycles <= 0;
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        logic enq_c;
        logic pop_c;
        logic free_c;
        enq_c  = enq_fire_i && (enq_cls_i == class_t'(c));
        pop_c  = pop_fire_i && (pop_cls_i == class_t'(c));
        free_c = free_fire_i && (free_cls_i == class_t'(c));
        reserved_hdr[c] <= reserved_hdr[c] + int'(add_hdr[c]) - int'(enq_c);
        reserved_blk[c] <= reserved_blk[c] + int'(add_blk[c]) - int'(enq_c && enq_write_i);
        queued_hdr[c] <= queued_hdr[c] + int'(enq_c) - int'(pop_c);
        queued_wr[c] <= queued_wr[c] + int'(enq_c && enq_write_i) - int'(pop_c && pop_write_i);
        queued_blk[c] <= queued_blk[c] + int'(enq_c && enq_write_i) - int'(free_c);
      end
      steady_cycles <= hold ? 0 : steady_cycles + 1;
    end
  end

  always_comb begin
    counts_match = 1'b1;
    reserve_negative = 1'b0;
    for (int c = 0; c < NumClasses; c++) begin
      if (reserved_hdr[c] < 0 || reserved_blk[c] < 0 || queued_hdr[c] < 0 || queued_wr[c] < 0 ||
          queued_blk[c] < 0) begin
        reserve_negative = 1'b1;
      end
      if (int'(headers_q[c]) != reserved_hdr[c] + queued_hdr[c] ||
          int'(writes_q[c]) != reserved_blk[c] + queued_wr[c] ||
          int'(blocks_q[c]) != reserved_blk[c] + queued_blk[c]) begin
        counts_match = 1'b0;
      end
    end
  end

  // A piece only enqueues against a reservation of its class, charged at the latest in the same
  // cycle, and the counts are the sum of what is reserved and what is queued
  `TL_ASSERT(
      EnqueueReserved_A,
      enq_fire_i |-> reserved_hdr[enq_cls_i] + int'(add_hdr[enq_cls_i]) > 0 && (!enq_write_i || reserved_blk[enq_cls_i] + int'(add_blk[enq_cls_i]) > 0))
  `TL_ASSERT(ReserveNeverNegative_A, !reserve_negative)
  `TL_ASSERT(CountsMatch_A, counts_match)
  `TL_ASSERT(HdrWithinPool_A, hdr_total_q <= hdr_count_t'(RqEntries))
  `TL_ASSERT(BlkWithinPool_A, blk_total_q <= blk_count_t'(RqBlocks))

  // Shared caps and the cycles for which the settings have held, from cfg_q alone
  int unsigned cap_hdr_now;
  int unsigned cap_blk_now;
  int unsigned settings_age;
  int unsigned settings_age_q;
  cfg_rq_t cfg_last_q;

  always_comb begin
    int unsigned min_hdr_sum;
    int unsigned min_blk_sum;
    min_hdr_sum = 0;
    min_blk_sum = 0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      min_hdr_sum += int'(cfg_q.min_headers[c]) + int'(cfg_q.min_write_headers[c]);
      min_blk_sum += int'(cfg_q.min_blocks[c]);
    end
    cap_hdr_now = (min_hdr_sum < RqEntries) ? RqEntries - min_hdr_sum : 0;
    cap_blk_now = (min_blk_sum < RqBlocks) ? RqBlocks - min_blk_sum : 0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_last_q     <= '0;
      settings_age_q <= 0;
    end else begin
      cfg_last_q     <= cfg_q;
      settings_age_q <= settings_age;
    end
  end

  assign settings_age = (cfg_q != cfg_last_q) ? 0 : settings_age_q + 1;

  // The minimums leave a 16-piece burst of each pool shared, as the register block keeps them
  `TL_ASSERT(MinimumsLeaveBurst_A, cap_hdr_now >= RsvMax && cap_blk_now >= RsvMax)

  // The lagging sum with the recent charges is never below the true use. A charge decided under
  // earlier settings reaches the counts at most two cycles after cfg_q changes, so from the
  // third cycle on a shared pool within its cap stays there and one above its cap never grows.
  // With the pool within its cap every unused minimum is free.
  `TL_ASSERT(SharedHdrBound_A, !hold |-> int'(shared_hdr_bound) >= shared_hdr_now)
  `TL_ASSERT(SharedBlkBound_A, !hold |-> int'(shared_blk_bound) >= shared_blk_now)
  `TL_ASSERT(HdrStaysWithinCap_A, settings_age >= 3 |-> shared_hdr_now <= cap_hdr_now ||
                                  shared_hdr_now <= $past(shared_hdr_now))
  `TL_ASSERT(BlkStaysWithinCap_A, settings_age >= 3 |-> shared_blk_now <= cap_blk_now ||
                                  shared_blk_now <= $past(shared_blk_now))
  `TL_ASSERT(
      HdrReserveIntact_A,
      !hold && shared_hdr_now <= int'(hdr_cap_q) |-> RqEntries - int'(hdr_total_q) >= unused_hdr)
  `TL_ASSERT(
      BlkReserveIntact_A,
      !hold && shared_blk_now <= int'(blk_cap_q) |-> RqBlocks - int'(blk_total_q) >= unused_blk)

  // Grants only while running, and a port has either an open grant or a grant for its burst
  `TL_ASSERT(NoGrantWhileHeld_A, hold |=> open_q == '0 && grant_q == '0)
  `TL_ASSERT(OpenOrGrant_A, (open_q & grant_q) == '0)
  `TL_ASSERT(GrantOnlyOffer_A, grant_valid |-> rsv[grant_index].offer)
  `TL_ASSERT(NoPopEmpty_A, pop_fire_i |-> headers_q[pop_cls_i] != '0)
  `TL_ASSERT(NoFreeEmpty_A, free_fire_i |-> blocks_q[free_cls_i] != '0)

  // Per-port counts never go below zero. Above its cap a count only arises from a cap lowered
  // later, so once every charge in flight was decided under the caps in force, a count never
  // grows above its cap: it is within the cap, or no larger than in the cycle before.
  `TL_ASSERT(NoPortPopEmpty_A, pop_fire_i |-> port_hdr_q[pop_port_i][pop_write_i] != '0)
  `TL_ASSERT(NoPortFreeEmpty_A, free_fire_i |-> port_blk_q[free_port_i] != '0)
  for (genvar p = 0; p < NumPorts; p++) begin : g_port_checks
    `TL_ASSERT(PortReadsWithinCap_A, !hold && steady_cycles >= 4 |->
               port_hdr_q[p][DirRead] <= hdr_count_t'(cfg_q.port_read_headers[p]) ||
               port_hdr_q[p][DirRead] <= $past(port_hdr_q[p][DirRead]))
    `TL_ASSERT(PortWritesWithinCap_A, !hold && steady_cycles >= 4 |->
               port_hdr_q[p][DirWrite] <= hdr_count_t'(cfg_q.port_write_headers[p]) ||
               port_hdr_q[p][DirWrite] <= $past(port_hdr_q[p][DirWrite]))
    `TL_ASSERT(PortBlocksWithinCap_A, !hold && steady_cycles >= 4 |->
               port_blk_q[p] <= blk_count_t'(cfg_q.port_blocks[p]) ||
               port_blk_q[p] <= $past(port_blk_q[p]))
    `TL_ASSERT(PortWithinPool_A, port_hdr_q[p][0] + port_hdr_q[p][1] <= hdr_count_t'(RqEntries) &&
               port_blk_q[p] <= blk_count_t'(RqBlocks))
  end

  // Every pass needs a grant or an open grant share of another side in the cycle before, so a
  // side is due only after that many such cycles of its follow
  int unsigned other_draws;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      other_draws <= 0;
    end else if (!waiter_valid_q) begin
      other_draws <= 0;
    end else if (seen_q &&
                 ((grant_q & other_sides) != '0 || set_aside_hdr_q || set_aside_blk_q)) begin
      other_draws <= other_draws + 1;
    end
  end

  `TL_ASSERT(DueAfterPasses_A, waiter_due |-> other_draws >= WaitPasses - 1)
  `TL_ASSERT(DrawnOnlyNoted_A,
             (!drawn_hdr_q || waiter_short_hdr_q) && (!drawn_blk_q || waiter_short_blk_q))

  // The unused enqueue port is kept for symmetry with the class events
  logic unused_enq_port;
  assign unused_enq_port = ^enq_port_i;
`endif

endmodule
