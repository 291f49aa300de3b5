// Flush sequence of the tracker after the link goes down. We drain the arrival pipeline,
// complete a response that was cut off, send the SLVERR lines of atomics without a response,
// mark every tag without a response as flushed, and then wait until no granted message is left.
// No grant is taken until the sequence is back in idle.

`include "tl_assert.svh"

module tl_tracker_flush
  import tl_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic link_flush_i,

    // Tracker state
    input logic context_active_i,
    input logic atomic_error_pending_i,
    input logic atomic_error_busy_i,
    input logic send_empty_i,

    // Steps
    output logic idle_next_o,
    output logic flushing_o,
    output logic fill_o,
    output logic atomic_o,
    output logic mark_o
);

  localparam int unsigned DrainCountWidth = $clog2(FlushDrainCycles + 1);

  flush_state_e flush_state_q;
  flush_state_e flush_state_d;
  logic [DrainCountWidth-1:0] drain_count_q;

  always_comb begin
    flush_state_d = flush_state_q;
    unique case (flush_state_q)
      FlushIdle: ;
      FlushDrain: begin
        if (int'(drain_count_q) == FlushDrainCycles - 1) begin
          flush_state_d = FlushFill;
        end
      end
      FlushFill: begin
        if (!context_active_i) begin
          flush_state_d = FlushAtomic;
        end
      end
      FlushAtomic: begin
        if (!atomic_error_pending_i && !atomic_error_busy_i) begin
          flush_state_d = FlushMark;
        end
      end
      FlushMark: flush_state_d = FlushEmpty;
      FlushEmpty: begin
        if (send_empty_i) begin
          flush_state_d = FlushIdle;
        end
      end
      default:   flush_state_d = FlushIdle;
    endcase
    if (link_flush_i) begin
      flush_state_d = FlushDrain;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_state_q <= FlushIdle;
      drain_count_q <= '0;
    end else begin
      flush_state_q <= flush_state_d;
      if (flush_state_d == FlushDrain && flush_state_q != FlushDrain) begin
        drain_count_q <= '0;
      end else if (flush_state_q == FlushDrain) begin
        drain_count_q <= drain_count_q + 1'b1;
      end
    end
  end

  // The queue starts to drop messages in the cycle of the flush request itself
  assign idle_next_o = flush_state_d == FlushIdle;
  assign flushing_o = flush_state_q != FlushIdle || link_flush_i;
  assign fill_o = flush_state_q == FlushFill;
  assign atomic_o = flush_state_q == FlushAtomic;
  assign mark_o = flush_state_q == FlushMark;

  `TL_ASSERT(DrainCountInRange_A,
             flush_state_q == FlushDrain |-> int'(drain_count_q) < FlushDrainCycles)
  `TL_ASSERT(MarkOnce_A, mark_o |=> !mark_o)

endmodule
