// Per-peer part of the congestion controller. Every peer has a rate, two ages in epochs and a
// fill residue in a register-file macro, which a sweep reads, updates and writes back one entry
// per cycle, so each entry is visited every 64 cycles. A visit applies the peer's marks to its
// rate and adds one epoch of fill at the old rate to the peer's token bucket, which grants drain
// between visits. A peer is limited while its rate is below full and its bucket below zero.

`include "tl_assert.svh"

module tl_cc_peer
  import tl_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input cfg_cc_t     cfg_i,
    input link_width_e link_width_i,

    input logic  mark_valid_i,
    input peer_t mark_peer_i,

    input logic  charge_valid_i,
    input peer_t charge_peer_i,
    input cost_t charge_bytes_i,

    output logic  [NumPeers-1:0] peer_limited_o,
    output logic  [NumPeers-1:0] peer_deep_o,
    output rate_t                peer_rate_o,
    output logic                 peer_rate_valid_o
);

  // Link bytes per cycle with 8 fraction bits, the same values as the scheduler's rate buckets
  localparam int unsigned PcsBeatsTaken = 125;
  localparam int unsigned PcsBeatWindow = 144;
  localparam int unsigned FillFracBits = 8;
  localparam int unsigned BytesPerCycleX4 =
      ((LineBytes * PcsBeatsTaken) << FillFracBits) / PcsBeatWindow;
  localparam int unsigned BytesPerCycleX2 = BytesPerCycleX4 / 2;
  localparam int unsigned BytesPerCycleX1 = BytesPerCycleX4 / 4;
  localparam int unsigned LinkRateWidth = $clog2(BytesPerCycleX4 + 1);

  // Entry and bucket formats
  localparam int unsigned EpochShift = PeerWidth;
  localparam int unsigned AgeWidth = CycleCountWidth - EpochShift;
  localparam int unsigned ResidueWidth = 8;
  localparam int unsigned UnitShift = 4;
  localparam int unsigned LevelWidth = 9;
  localparam int unsigned ChargeWidth = CostWidth - UnitShift + 1;
  localparam int unsigned ProductWidth = RateWidth + 1 + LinkRateWidth;
  localparam int unsigned FillShift = RateWidth + FillFracBits + UnitShift - EpochShift;
  localparam int unsigned FillWidth = 8;
  localparam int unsigned SumWidth = LevelWidth + 2;

  typedef logic [AgeWidth-1:0] age_t;
  typedef logic [ResidueWidth-1:0] residue_t;
  typedef logic [FillWidth-1:0] fill_t;
  typedef logic [ChargeWidth-1:0] charge_t;
  typedef logic signed [LevelWidth-1:0] level_t;
  typedef logic signed [SumWidth-1:0] level_sum_t;

  typedef struct packed {
    rate_t    rate;
    age_t     cut_age;
    age_t     quiet_age;
    residue_t residue;
  } entry_t;

  localparam entry_t EntryFull = '{
      rate: rate_t'(RateOne),
      cut_age: '1,
      quiet_age: '1,
      residue: '0
  };
  localparam level_sum_t LevelMax = level_sum_t'((1 << (LevelWidth - 1)) - 1);
  localparam level_sum_t LevelMin = -level_sum_t'(1 << (LevelWidth - 1));

  // Half of the floor. A stalling port list returns its fronts past a limited peer only while
  // the peer's level is at this mark or above.
  localparam int unsigned DeepBytes = 2048;
  localparam level_t DeepLevel = -level_t'(DeepBytes >> UnitShift);

  // Stage offsets behind the sweep pointer
  localparam peer_t S2Offset = peer_t'(2);
  localparam peer_t S3Offset = peer_t'(3);

  // Sweep and mode
  // The macro has no reset. After reset and on every entry into per-peer mode the sweep writes
  // one whole epoch of full entries, and marks and limits wait until it ends.
  peer_t sweep_q;
  peer_t visit_peer;
  peer_t window_peer;
  logic  peer_mode;
  logic  peer_mode_q;
  logic  first_epoch_q;
  peer_t first_epoch_last_q;
  logic  live;

  assign peer_mode = cfg_i.mode == CcPeer;
  assign live = peer_mode && peer_mode_q && !first_epoch_q;
  assign window_peer = sweep_q - S2Offset;
  assign visit_peer = sweep_q - S3Offset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q            <= '0;
      peer_mode_q        <= 1'b0;
      first_epoch_q      <= 1'b1;
      first_epoch_last_q <= '1;
    end else begin
      sweep_q     <= sweep_q + 1'b1;
      peer_mode_q <= peer_mode;
      if (peer_mode && !peer_mode_q) begin
        first_epoch_q      <= 1'b1;
        first_epoch_last_q <= sweep_q - 1'b1;
      end else if (sweep_q == first_epoch_last_q) begin
        first_epoch_q <= 1'b0;
      end
    end
  end

  // Marks of the epoch
  // A mark set in the cycle that takes its bit stays for the next visit.
  logic [NumPeers-1:0] mark_q;
  logic [NumPeers-1:0] mark_d;

  always_comb begin
    mark_d = mark_q;
    mark_d[sweep_q] = 1'b0;
    if (mark_valid_i && live) begin
      mark_d[mark_peer_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q <= '0;
    end else begin
      mark_q <= mark_d;
    end
  end

  // Entry macro, read in s0 and written in s3
  entry_t entry_rd;
  entry_t entry_wr;

  tl_ram_1r1w #(
      .Width     ($bits(entry_t)),
      .Depth     (NumPeers),
      .ForceMacro(1'b1)
  ) u_entries (
      .clk_i    (clk_i),
      .wr_en_i  (1'b1),
      .wr_addr_i(visit_peer),
      .wr_data_i(entry_wr),
      .rd_en_i  (1'b1),
      .rd_addr_i(sweep_q),
      .rd_data_o(entry_rd)
  );

  // s1 stage
  logic s1_mark_q;
  logic s1_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_mark_q <= 1'b0;
      s1_live_q <= 1'b0;
    end else begin
      s1_mark_q <= mark_q[sweep_q];
      s1_live_q <= live;
    end
  end

  // s2 stage
  entry_t      s2_entry_q;
  logic        s2_mark_q;
  logic        s2_live_q;
  link_width_e s2_width_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_entry_q <= EntryFull;
      s2_mark_q  <= 1'b0;
      s2_live_q  <= 1'b0;
      s2_width_q <= WidthX1;
    end else begin
      s2_entry_q <= entry_rd;
      s2_mark_q  <= s1_mark_q;
      s2_live_q  <= s1_live_q && live;
      s2_width_q <= link_width_i;
    end
  end

  // New rate and ages
  logic s2_live;
  age_t s2_cut_age;
  age_t s2_quiet_age;
  logic cut_allowed;
  logic raise_due;
  rate_t lowered_rate;
  logic [RateWidth+1:0] raised_rate;
  entry_t s2_next;

  assign s2_live = s2_live_q && live;
  assign s2_cut_age = (s2_entry_q.cut_age == '1) ? s2_entry_q.cut_age : s2_entry_q.cut_age + 1'b1;
  assign s2_quiet_age = (s2_entry_q.quiet_age == '1) ? s2_entry_q.quiet_age :
      s2_entry_q.quiet_age + 1'b1;

  // WINDOW and PERIOD in epochs, rounded up, by comparing cycles. A saturated age always
  // passes, which clamps the epoch counts at the largest age.
  assign cut_allowed = {s2_cut_age, EpochShift'(0)} >= cfg_i.window || s2_cut_age == '1;
  assign raise_due = {s2_quiet_age, EpochShift'(0)} >= cfg_i.period || s2_quiet_age == '1;

  assign lowered_rate = s2_entry_q.rate - (s2_entry_q.rate >> cfg_i.shift);
  assign raised_rate = (RateWidth + 2)'(s2_entry_q.rate) + (RateWidth + 2)'(cfg_i.step);

  // Fill of the epoch at the old rate, with the residue in the product's low bits
  logic [LinkRateWidth-1:0] link_bytes;
  // The top product bit is set only for rates above full, which take no fill
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ProductWidth-1:0] fill_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic s2_fill_on;

  always_comb begin
    unique case (s2_width_q)
      WidthX4: link_bytes = LinkRateWidth'(BytesPerCycleX4);
      WidthX2: link_bytes = LinkRateWidth'(BytesPerCycleX2);
      default: link_bytes = LinkRateWidth'(BytesPerCycleX1);
    endcase
  end

  assign fill_product = ProductWidth'(s2_entry_q.rate) * ProductWidth'(link_bytes) +
      (ProductWidth'(s2_entry_q.residue) << (FillShift - ResidueWidth));
  assign s2_fill_on = s2_entry_q.rate < rate_t'(RateOne);

  always_comb begin
    s2_next = s2_entry_q;
    s2_next.cut_age = s2_cut_age;
    s2_next.quiet_age = s2_quiet_age;

    if (s2_mark_q) begin
      s2_next.quiet_age = '0;
      if (cut_allowed) begin
        s2_next.rate = lowered_rate;
        s2_next.cut_age = '0;
      end
    end else if (raise_due) begin
      s2_next.quiet_age = '0;
      s2_next.rate = (raised_rate > (RateWidth + 2)'(RateOne)) ? rate_t'(RateOne) :
          rate_t'(raised_rate);
    end

    if (s2_next.rate < cfg_i.min_rate) begin
      s2_next.rate = cfg_i.min_rate;
    end

    s2_next.residue = s2_fill_on ? fill_product[FillShift-1-:ResidueWidth] : '0;
  end

  // s3 stage
  entry_t s3_entry_q;
  fill_t  s3_fill_q;
  logic   s3_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_entry_q <= EntryFull;
      s3_fill_q  <= '0;
      s3_live_q  <= 1'b0;
    end else begin
      s3_entry_q <= s2_next;
      s3_fill_q  <= s2_fill_on ? fill_product[FillShift+:FillWidth] : '0;
      s3_live_q  <= s2_live;
    end
  end

  logic s3_live;
  logic visit_active;

  assign s3_live = s3_live_q && live;
  assign entry_wr = s3_live ? s3_entry_q : EntryFull;
  assign visit_active = s3_live && s3_entry_q.rate < rate_t'(RateOne);

  // Charges, one cycle after the grant status
  logic [CostWidth:0] charge_bytes;
  charge_t charge_units;
  logic    charge_valid_q;
  peer_t   charge_peer_q;
  charge_t charge_units_q;

  assign charge_bytes = (CostWidth + 1)'(charge_bytes_i) + (CostWidth + 1)'((1 << UnitShift) - 1);
  assign charge_units = charge_t'(charge_bytes >> UnitShift);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_valid_q <= 1'b0;
      charge_peer_q  <= '0;
      charge_units_q <= '0;
    end else begin
      charge_valid_q <= charge_valid_i;
      charge_peer_q  <= charge_peer_i;
      charge_units_q <= charge_units;
    end
  end

  // Bucket levels
  level_t [NumPeers-1:0] level_q;
  level_t [NumPeers-1:0] level_d;
  logic [NumPeers-1:0] active_q;
  logic [NumPeers-1:0] active_d;
  logic [NumPeers-1:0] limited_q;
  logic [NumPeers-1:0] limited_d;

  logic charge_on;
  logic charge_at_visit;
  level_sum_t charge_sum;
  level_sum_t visit_base;
  level_sum_t visit_sum;
  level_t charged_level;
  level_t visit_level;

  assign charge_on = charge_valid_q && live && active_q[charge_peer_q];
  assign charge_at_visit = charge_on && charge_peer_q == visit_peer;

  assign charge_sum = level_sum_t'($signed(level_q[charge_peer_q])) - level_sum_t'(charge_units_q);
  assign charged_level = (charge_sum < LevelMin) ? level_t'(LevelMin) : level_t'(charge_sum);

  assign visit_base = level_sum_t'($signed(level_q[visit_peer]));
  assign visit_sum = level_sum_t'($signed(
      level_q[visit_peer]
  )) + level_sum_t'(s3_fill_q) - (charge_at_visit ? level_sum_t'(charge_units_q) : '0);

  always_comb begin
    if (!visit_active) begin
      visit_level = '0;
    end else if (visit_sum > LevelMax) begin
      visit_level = level_t'(LevelMax);
    end else if (visit_sum < LevelMin) begin
      visit_level = level_t'(LevelMin);
    end else begin
      visit_level = level_t'(visit_sum);
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumPeers; p++) begin
      level_d[p]  = level_q[p];
      active_d[p] = active_q[p];
      if (charge_on && charge_peer_q == peer_t'(p)) begin
        level_d[p] = charged_level;
      end
      if (visit_peer == peer_t'(p)) begin
        level_d[p]  = visit_level;
        active_d[p] = visit_active;
      end
      limited_d[p] = live && active_d[p] && level_d[p][LevelWidth-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q   <= '0;
      active_q  <= '0;
      limited_q <= '0;
    end else begin
      level_q   <= level_d;
      active_q  <= active_d;
      limited_q <= limited_d;
    end
  end

  assign peer_limited_o = limited_q;

  // Deep is taken from the level flops behind the limited flag, so it costs no flip-flops and
  // changes in the same cycle as the limit
  always_comb begin
    for (int unsigned p = 0; p < NumPeers; p++) begin
      peer_deep_o[p] = limited_q[p] && $signed(level_q[p]) < $signed(DeepLevel);
    end
  end

  // Register window
  peer_t index_q;
  rate_t peer_rate_q;
  logic  peer_rate_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q           <= '0;
      peer_rate_q       <= rate_t'(RateOne);
      peer_rate_valid_q <= 1'b0;
    end else begin
      index_q <= cfg_i.peer_index;
      if (window_peer == cfg_i.peer_index) begin
        peer_rate_q       <= s2_live ? s2_next.rate : rate_t'(RateOne);
        peer_rate_valid_q <= 1'b1;
      end else if (cfg_i.peer_index != index_q) begin
        peer_rate_valid_q <= 1'b0;
      end
    end
  end

  // A read may sample the window in the first cycle of a new index, before the clear above has
  // taken effect, so VALID is also held low in that cycle
  assign peer_rate_o = peer_rate_q;
  assign peer_rate_valid_o = peer_rate_valid_q && (cfg_i.peer_index == index_q);

  // Assertions
  `TL_ASSERT_INIT(EpochCoversWindow_A, AgeWidth + EpochShift == CycleCountWidth)
  `TL_ASSERT_INIT(FillFits_A, FillShift > ResidueWidth && ProductWidth > FillShift + FillWidth)
  `TL_ASSERT_KNOWN(LimitedKnown_A, peer_limited_o)
  `TL_ASSERT(NoLimitOutsidePeerMode_A, !peer_mode_q |-> peer_limited_o == '0)
  `TL_ASSERT(NoLimitInFirstEpoch_A, first_epoch_q |-> peer_limited_o == '0)
  `TL_ASSERT(DeepIsLimited_A, (peer_deep_o & ~peer_limited_o) == '0)
  // A wrapped level would move against its update
  `TL_ASSERT(ChargeNoWrap_A, charge_on && !charge_at_visit |-> $signed(charged_level) <= $signed
                             (level_q[charge_peer_q]))
  `TL_ASSERT(VisitNoWrap_A,
             visit_active && active_q[visit_peer] |-> (visit_sum <= visit_base || $signed
             (visit_level) >= $signed(level_q[visit_peer])) && (visit_sum >= visit_base || $signed
             (visit_level) <= $signed(level_q[visit_peer])))

  for (genvar p = 0; p < NumPeers; p++) begin : g_peer_checks
    `TL_ASSERT(InactiveAtZero_A, !active_q[p] |-> level_q[p] == '0)
  end

`ifndef SYNTHESIS
  // Visit spacing and cuts per window, counted apart from the ages
  localparam int unsigned NeverCut = 1 << 20;

  function automatic int unsigned epochs_of(cycles_t cycles);
    int unsigned epochs;
    epochs = (int'(cycles) + (1 << EpochShift) - 1) >> EpochShift;
    return (epochs > (1 << AgeWidth) - 1) ? (1 << AgeWidth) - 1 : epochs;
  endfunction

  longint unsigned cycle_q;
  longint unsigned last_write_q[NumPeers];
  int unsigned visits_since_cut_q[NumPeers];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= 0;
      for (int p = 0; p < NumPeers; p++) begin
        last_write_q[p] <= 0;
        visits_since_cut_q[p] <= NeverCut;
      end
    end else begin
      cycle_q <= cycle_q + 1;
      last_write_q[visit_peer] <= cycle_q + 1;
      if (!s3_live) begin
        visits_since_cut_q[visit_peer] <= NeverCut;
      end else if (entry_wr.cut_age == '0) begin
        visits_since_cut_q[visit_peer] <= 0;
      end else if (visits_since_cut_q[visit_peer] < NeverCut) begin
        visits_since_cut_q[visit_peer] <= visits_since_cut_q[visit_peer] + 1;
      end
    end
  end

  // A MIN_RATE above full rate is held as the rate, and such a rate stays in an entry after
  // MIN_RATE is lowered until the entry is raised or cut. We allow rates above full from then
  // on until the next first epoch, which writes every entry at full rate.
  logic high_min_rate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_min_rate_q <= 1'b0;
    end else if (cfg_i.min_rate > rate_t'(RateOne)) begin
      high_min_rate_q <= 1'b1;
    end else if (first_epoch_q) begin
      high_min_rate_q <= 1'b0;
    end
  end

  `TL_ASSERT(LiveEntryWritten_A, s2_live |-> !$isunknown(s2_entry_q) &&
             (s2_entry_q.rate <= rate_t'(RateOne) || high_min_rate_q))
  `TL_ASSERT(RateWithinBounds_A, s3_live && $stable(cfg_i.min_rate) |->
             entry_wr.rate >= cfg_i.min_rate &&
             (entry_wr.rate <= rate_t'(RateOne) || high_min_rate_q))

  `TL_ASSERT(
      SweepEveryEpoch_A,
      last_write_q[visit_peer] == 0 || cycle_q + 1 - last_write_q[visit_peer] == longint'(NumPeers))
  `TL_ASSERT(CutOncePerWindow_A, s3_live && entry_wr.cut_age == '0 && $stable(cfg_i.window)
                                 |-> visits_since_cut_q[visit_peer] + 1 >= epochs_of(
                                 $past(cfg_i.window)))
`endif

endmodule
