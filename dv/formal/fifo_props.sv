// Order and occupancy of the FIFOs and the spill register

`include "tl_assert.svh"

module fifo_props #(
    parameter int unsigned StimWidth = 64
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [StimWidth-1:0] stim_i,
    output logic                 progress_o
);

  localparam int unsigned Width = 4;
  localparam int unsigned FifoDepth = 3;
  localparam int unsigned RamFifoDepth = 5;
  localparam int unsigned FifoCountWidth = $clog2(FifoDepth + 1);
  localparam int unsigned RamFifoCountWidth = $clog2(RamFifoDepth + 1);

  typedef logic [Width-1:0] word_t;

  // Reset in the first cycle
  logic initialized_q = 1'b0;

  always_ff @(posedge clk_i) begin
    initialized_q <= 1'b1;
  end

  always_comb begin
    if (!initialized_q) begin
      `TL_ASSUME_IMM(StartInReset_M, !rst_ni)
    end
  end

  // Flip-flop FIFO with a depth that is no power of two
  logic fifo_in_valid;
  logic fifo_in_ready;
  logic fifo_out_valid;
  logic fifo_out_ready;
  logic fifo_flush;
  word_t fifo_out_data;
  logic [FifoCountWidth-1:0] fifo_count;
  word_t fifo_pushed_q;
  word_t fifo_popped_q;
  logic fifo_push;
  logic fifo_pop;

  assign fifo_in_valid  = stim_i[0];
  assign fifo_out_ready = stim_i[1];
  assign fifo_flush     = stim_i[2] && stim_i[3] && stim_i[4];
  assign fifo_push      = fifo_in_valid && fifo_in_ready;
  assign fifo_pop       = fifo_out_valid && fifo_out_ready;

  tl_fifo #(
      .T    (word_t),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (fifo_flush),
      .in_valid_i (fifo_in_valid),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (fifo_pushed_q),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(fifo_out_ready),
      .out_data_o (fifo_out_data),
      .count_o    (fifo_count)
  );

  // Every word is its push number, so the output must show the pop number.
  // A flush drops everything held, including a push in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_pushed_q <= '0;
      fifo_popped_q <= '0;
    end else begin
      fifo_pushed_q <= fifo_pushed_q + word_t'(fifo_push);
      if (fifo_flush) begin
        fifo_popped_q <= fifo_pushed_q + word_t'(fifo_push);
      end else begin
        fifo_popped_q <= fifo_popped_q + word_t'(fifo_pop);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      `TL_ASSERT_IMM(FifoOrder_A, !fifo_out_valid || (fifo_out_data == fifo_popped_q))
      `TL_ASSERT_IMM(FifoCount_A, fifo_count == FifoCountWidth'(fifo_pushed_q - fifo_popped_q))
      `TL_ASSERT_IMM(FifoValidIfHeld_A, fifo_out_valid == (fifo_count != '0))
      `TL_ASSERT_IMM(FifoReadyIfRoom_A, fifo_in_ready == (fifo_count < FifoCountWidth'(FifoDepth)))
    end
  end

  `TL_ASSERT(FifoOrder_C, !fifo_out_valid || (fifo_out_data == fifo_popped_q))
  `TL_ASSERT(FifoCount_C, fifo_count == FifoCountWidth'(fifo_pushed_q - fifo_popped_q))
  `TL_ASSERT(FifoValidIfHeld_C, fifo_out_valid == (fifo_count != '0))
  `TL_ASSERT(FifoReadyIfRoom_C, fifo_in_ready == (fifo_count < FifoCountWidth'(FifoDepth)))

  // RAM FIFO, small enough to stay in flip-flops
  logic ram_in_valid;
  logic ram_in_ready;
  logic ram_out_valid;
  logic ram_out_ready;
  logic ram_flush;
  word_t ram_out_data;
  logic [RamFifoCountWidth-1:0] ram_count;
  word_t ram_pushed_q;
  word_t ram_popped_q;
  logic ram_push;
  logic ram_pop;

  assign ram_in_valid  = stim_i[8];
  assign ram_out_ready = stim_i[9];
  assign ram_flush     = stim_i[10] && stim_i[11] && stim_i[12];
  assign ram_push      = ram_in_valid && ram_in_ready;
  assign ram_pop       = ram_out_valid && ram_out_ready;

  tl_fifo_ram #(
      .Width(Width),
      .Depth(RamFifoDepth)
  ) u_fifo_ram (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (ram_flush),
      .in_valid_i (ram_in_valid),
      .in_ready_o (ram_in_ready),
      .in_data_i  (ram_pushed_q),
      .out_valid_o(ram_out_valid),
      .out_ready_i(ram_out_ready),
      .out_data_o (ram_out_data),
      .count_o    (ram_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_pushed_q <= '0;
      ram_popped_q <= '0;
    end else begin
      ram_pushed_q <= ram_pushed_q + word_t'(ram_push);
      if (ram_flush) begin
        ram_popped_q <= ram_pushed_q + word_t'(ram_push);
      end else begin
        ram_popped_q <= ram_popped_q + word_t'(ram_pop);
      end
    end
  end

  // A word may wait in the RAM for a cycle or two before the output shows it, so we check
  // order whenever the output is valid and bound how long a held word stays hidden
  logic [1:0] ram_hidden_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_hidden_q <= '0;
    end else if (ram_out_valid || (ram_count == '0) || ram_flush) begin
      ram_hidden_q <= '0;
    end else if (ram_hidden_q != '1) begin
      ram_hidden_q <= ram_hidden_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      `TL_ASSERT_IMM(RamFifoOrder_A, !ram_out_valid || (ram_out_data == ram_popped_q))
      `TL_ASSERT_IMM(RamFifoCount_A, ram_count == RamFifoCountWidth'(ram_pushed_q - ram_popped_q))
      `TL_ASSERT_IMM(RamFifoReadyIfRoom_A,
                     ram_in_ready == (ram_count < RamFifoCountWidth'(RamFifoDepth)))
      `TL_ASSERT_IMM(RamFifoShowsWord_A, ram_hidden_q < 2'd2)
    end
  end

  `TL_ASSERT(RamFifoOrder_C, !ram_out_valid || (ram_out_data == ram_popped_q))
  `TL_ASSERT(RamFifoCount_C, ram_count == RamFifoCountWidth'(ram_pushed_q - ram_popped_q))
  `TL_ASSERT(RamFifoReadyIfRoom_C, ram_in_ready == (ram_count < RamFifoCountWidth'(RamFifoDepth)))
  `TL_ASSERT(RamFifoShowsWord_C, ram_hidden_q < 2'd2)

  // Spill register
  logic  spill_in_valid;
  logic  spill_in_ready;
  logic  spill_out_valid;
  logic  spill_out_ready;
  word_t spill_out_data;
  word_t spill_pushed_q;
  word_t spill_popped_q;
  logic  spill_push;
  logic  spill_pop;

  assign spill_in_valid  = stim_i[16];
  assign spill_out_ready = stim_i[17];
  assign spill_push      = spill_in_valid && spill_in_ready;
  assign spill_pop       = spill_out_valid && spill_out_ready;

  tl_spill #(
      .T(word_t)
  ) u_spill (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (spill_in_valid),
      .in_ready_o (spill_in_ready),
      .in_data_i  (spill_pushed_q),
      .out_valid_o(spill_out_valid),
      .out_ready_i(spill_out_ready),
      .out_data_o (spill_out_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_pushed_q <= '0;
      spill_popped_q <= '0;
    end else begin
      spill_pushed_q <= spill_pushed_q + word_t'(spill_push);
      spill_popped_q <= spill_popped_q + word_t'(spill_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      `TL_ASSERT_IMM(SpillOrder_A, !spill_out_valid || (spill_out_data == spill_popped_q))
      `TL_ASSERT_IMM(SpillHoldsTwo_A, (spill_pushed_q - spill_popped_q) <= word_t'(2))
      `TL_ASSERT_IMM(SpillValidIfHeld_A, spill_out_valid == (spill_pushed_q != spill_popped_q))
    end
  end

  `TL_ASSERT(SpillOrder_C, !spill_out_valid || (spill_out_data == spill_popped_q))
  `TL_ASSERT(SpillHoldsTwo_C, (spill_pushed_q - spill_popped_q) <= word_t'(2))
  `TL_ASSERT(SpillValidIfHeld_C, spill_out_valid == (spill_pushed_q != spill_popped_q))

  assign progress_o = fifo_pop || ram_pop || spill_pop;

  // Only the low stimulus bits are used
  logic unused_stim;
  assign unused_stim = ^stim_i[StimWidth-1:24];

endmodule
