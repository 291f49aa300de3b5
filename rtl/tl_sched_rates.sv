// Rate buckets of the scheduler. Every class has a min-rate token bucket, a max-rate cap
// and a congestion limit, each filled per cycle by a fraction of the link's bytes per cycle.
// The fills come from one multiplier that sweeps over all classes and buckets without
// stopping, so a width change, a new rate or a new congestion rate lands within one sweep.

`include "tl_assert.svh"

module tl_sched_rates
  import tl_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input link_width_e link_width_i,

    input rate_t [NumClasses-1:0] min_rate_i,
    input rate_t [NumClasses-1:0] max_rate_i,
    input rate_t [NumClasses-1:0] cc_rate_i,

    input logic   charge_valid_i,
    input class_t charge_cls_i,
    input cost_t  charge_bytes_i,

    output logic [NumClasses-1:0] min_tokens_o,
    output logic [NumClasses-1:0] under_max_o,
    output logic [NumClasses-1:0] under_cc_o
);

  typedef enum logic [1:0] {
    BucketMin = 2'd0,
    BucketMax = 2'd1,
    BucketCc  = 2'd2
  } bucket_e;

  localparam int unsigned NumBuckets = 3;

  // The PCS takes 125 beats in every 144 cycles at x4. Fills carry 8 fraction bits.
  localparam int unsigned PcsBeatsTaken = 125;
  localparam int unsigned PcsBeatWindow = 144;
  localparam int unsigned FillFracBits = 8;
  localparam int unsigned BytesPerCycleX4 =
      ((LineBytes * PcsBeatsTaken) << FillFracBits) / PcsBeatWindow;
  localparam int unsigned BytesPerCycleX2 = BytesPerCycleX4 / 2;
  localparam int unsigned BytesPerCycleX1 = BytesPerCycleX4 / 4;
  localparam int unsigned LinkRateWidth = $clog2(BytesPerCycleX4 + 1);
  localparam int unsigned ProductWidth = RateWidth + 1 + LinkRateWidth;
  localparam int unsigned FillWidth = ProductWidth - RateWidth;

  // Bucket levels in bytes with the same fraction bits, signed. The floor of the max-rate and
  // congestion buckets holds the cost of every request the queue can hold, because deferred
  // requests return past their class's limits and the debt they leave must be paid back in full.
  // The min-rate bucket keeps a floor of two requests, so a class that took more than its
  // minimum gets its minimum again soon.
  localparam int unsigned BurstBytes = 2 * BlockBytes;
  localparam int unsigned DebtBytes = RqEntries * BlockBytes + BurstBytes;
  localparam int unsigned LevelWidth = $clog2(DebtBytes) + FillFracBits + 1;
  localparam int unsigned MinLevelWidth = $clog2(BurstBytes) + FillFracBits + 3;
  localparam logic signed [LevelWidth-1:0] LevelCeiling = LevelWidth'(BurstBytes << FillFracBits);
  localparam logic signed [LevelWidth-1:0] LevelFloor = -LevelWidth'(DebtBytes << FillFracBits);
  localparam logic signed [LevelWidth-1:0] MinLevelFloor = -LevelCeiling;

  typedef logic [FillWidth-1:0] fill_t;
  typedef logic signed [LevelWidth-1:0] level_t;
  typedef logic signed [MinLevelWidth-1:0] min_level_t;

  // Sweep position
  class_t  sweep_cls_q;
  bucket_e sweep_kind_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_cls_q  <= '0;
      sweep_kind_q <= BucketMin;
    end else begin
      sweep_cls_q <= sweep_cls_q + 1'b1;
      if (sweep_cls_q == class_t'(NumClasses - 1)) begin
        unique case (sweep_kind_q)
          BucketMin: sweep_kind_q <= BucketMax;
          BucketMax: sweep_kind_q <= BucketCc;
          default:   sweep_kind_q <= BucketMin;
        endcase
      end
    end
  end

  // Operand stage
  rate_t mul_rate_d;
  logic [LinkRateWidth-1:0] mul_link_d;
  rate_t mul_rate_q;
  logic [LinkRateWidth-1:0] mul_link_q;
  class_t mul_cls_q;
  bucket_e mul_kind_q;

  always_comb begin
    unique case (sweep_kind_q)
      BucketMin: mul_rate_d = min_rate_i[sweep_cls_q];
      BucketMax: mul_rate_d = max_rate_i[sweep_cls_q];
      default:   mul_rate_d = cc_rate_i[sweep_cls_q];
    endcase
    unique case (link_width_i)
      WidthX4: mul_link_d = LinkRateWidth'(BytesPerCycleX4);
      WidthX2: mul_link_d = LinkRateWidth'(BytesPerCycleX2);
      default: mul_link_d = LinkRateWidth'(BytesPerCycleX1);
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_rate_q <= '0;
      mul_link_q <= '0;
      mul_cls_q  <= '0;
      mul_kind_q <= BucketMin;
    end else begin
      mul_rate_q <= mul_rate_d;
      mul_link_q <= mul_link_d;
      mul_cls_q  <= sweep_cls_q;
      mul_kind_q <= sweep_kind_q;
    end
  end

  // Shared multiplier, product registered into the fill table
  // The bits below RateWidth are the fraction of the rate and are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ProductWidth-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  fill_t [NumBuckets-1:0][NumClasses-1:0] fill_q;

  assign product = ProductWidth'(mul_rate_q) * ProductWidth'(mul_link_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
    end else begin
      fill_q[mul_kind_q][mul_cls_q] <= product[ProductWidth-1:RateWidth];
    end
  end

  // Charges are applied one cycle after the grant to keep the bucket update off the
  // grant path. A class can therefore overdraw by one request, which it repays later.
  logic   charge_valid_q;
  class_t charge_cls_q;
  cost_t  charge_bytes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_valid_q <= 1'b0;
      charge_cls_q   <= '0;
      charge_bytes_q <= '0;
    end else begin
      charge_valid_q <= charge_valid_i;
      charge_cls_q   <= charge_cls_i;
      charge_bytes_q <= charge_bytes_i;
    end
  end

  // Bucket levels. The min-rate levels are kept in fewer bits, since their floor is higher.
  level_t [NumBuckets-1:0][NumClasses-1:0] level_q;
  level_t [NumBuckets-1:0][NumClasses-1:0] level_d;
  logic   [NumBuckets-1:0][NumClasses-1:0] enabled;
  min_level_t [NumClasses-1:0] min_level_q;
  level_t [NumBuckets-1:1][NumClasses-1:0] limit_level_q;

  always_comb begin
    level_q = '0;
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      level_q[BucketMin][cls] = level_t'(min_level_q[cls]);
      level_q[BucketMax][cls] = limit_level_q[BucketMax][cls];
      level_q[BucketCc][cls]  = limit_level_q[BucketCc][cls];
    end
  end

  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      enabled[BucketMin][cls] = min_rate_i[cls] != '0;
      enabled[BucketMax][cls] = max_rate_i[cls] < rate_t'(RateOne);
      enabled[BucketCc][cls]  = cc_rate_i[cls] < rate_t'(RateOne);
    end
  end

  always_comb begin
    for (int unsigned kind = 0; kind < NumBuckets; kind++) begin
      for (int unsigned cls = 0; cls < NumClasses; cls++) begin
        logic [LevelWidth:0] level_ext;
        logic [LevelWidth:0] fill_ext;
        logic [LevelWidth:0] charge;
        logic signed [LevelWidth:0] sum;
        level_t floor;
        floor = (bucket_e'(kind) == BucketMin) ? MinLevelFloor : LevelFloor;
        level_ext = {level_q[kind][cls][LevelWidth-1], level_q[kind][cls]};
        fill_ext = (LevelWidth + 1)'(fill_q[kind][cls]);
        charge = '0;
        if (charge_valid_q && charge_cls_q == class_t'(cls)) begin
          charge = (LevelWidth + 1)'(charge_bytes_q) << FillFracBits;
        end
        sum = level_ext + fill_ext - charge;
        if (!enabled[kind][cls]) begin
          level_d[kind][cls] = '0;
        end else if (sum > (LevelWidth + 1)'(LevelCeiling)) begin
          level_d[kind][cls] = LevelCeiling;
        end else if (sum < (LevelWidth + 1)'(floor)) begin
          level_d[kind][cls] = floor;
        end else begin
          level_d[kind][cls] = level_t'(sum);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      min_level_q   <= '0;
      limit_level_q <= '0;
    end else begin
      for (int unsigned cls = 0; cls < NumClasses; cls++) begin
        min_level_q[cls] <= min_level_t'(level_d[BucketMin][cls]);
        limit_level_q[BucketMax][cls] <= level_d[BucketMax][cls];
        limit_level_q[BucketCc][cls]  <= level_d[BucketCc][cls];
      end
    end
  end

  // Flags from the sign of each level
  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      min_tokens_o[cls] = enabled[BucketMin][cls] && !level_q[BucketMin][cls][LevelWidth-1];
      under_max_o[cls]  = !enabled[BucketMax][cls] || !level_q[BucketMax][cls][LevelWidth-1];
      under_cc_o[cls]   = !enabled[BucketCc][cls] || !level_q[BucketCc][cls][LevelWidth-1];
    end
  end

  `TL_ASSERT_INIT(FillFitsLevel_A, FillWidth < LevelWidth)
  `TL_ASSERT_INIT(ChargeFitsLevel_A, BlockBytes < BurstBytes)

  for (genvar kind = 0; kind < NumBuckets; kind++) begin : gen_kind_assert
    for (genvar cls = 0; cls < NumClasses; cls++) begin : gen_cls_assert
      `TL_ASSERT(LevelInRange_A,
                 level_q[kind][cls] <= LevelCeiling && level_q[kind][cls] >= LevelFloor &&
                 (bucket_e'(kind) != BucketMin || level_q[kind][cls] >= MinLevelFloor))
    end
  end

endmodule
