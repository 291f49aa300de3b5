// One direction of the lanes and PCS
module tl_lane_pipe
  import tl_pkg::*;
  import tl_tb_pkg::*;
#(
    parameter int Dir = 0
) (
    input logic clk_i,

    input logic        link_up_i,
    input logic        lose_i,
    input link_width_e width_req_i,
    input logic        width_hold_i,
    output link_width_e width_o,

    input  logic  tx_valid_i,
    output logic  tx_ready_o,
    input  line_t tx_data_i,
    input  logic  tx_sof_i,

    output logic  rx_valid_o,
    output line_t rx_data_o,
    output logic  rx_sof_o
);

  // Beat pacing in 1/576 of a beat per cycle: 125 beats in 144 cycles at x4
  localparam int unsigned BeatCost = 576;
  localparam int unsigned RateX4 = 500;

  typedef struct {
    line_t           data;
    logic            sof;
    longint unsigned due;
  } beat_t;

  beat_t in_flight[$];
  int unsigned credit = 0;
  int beat_in_flit = 0;
  bit corrupt_flit;
  bit drop_flit;
  int corrupt_beat;
  link_width_e width_q = WidthX4;
  logic rx_valid_q = 1'b0;
  logic rx_sof_q = 1'b0;
  line_t rx_data_q = '0;

  function automatic int unsigned rate(link_width_e width);
    case (width)
      WidthX4: return RateX4;
      WidthX2: return RateX4 / 2;
      default: return RateX4 / 4;
    endcase
  endfunction

  assign width_o = width_q;
  // Ready is a register so that the design and this model see the same value at each edge
  logic tx_ready_q = 1'b0;
  assign tx_ready_o = tx_ready_q;
  assign rx_valid_o = rx_valid_q;
  assign rx_sof_o = rx_sof_q;
  assign rx_data_o = rx_data_q;

  always @(posedge clk_i) begin
    // Pacing
    if (tx_valid_i && tx_ready_o) credit -= BeatCost;
    if (credit < BeatCost + rate(width_q)) credit += rate(width_q);
    tx_ready_q <= link_up_i && credit >= BeatCost;

    // Transmit side with error injection
    if (tx_valid_i && tx_ready_o) begin
      beat_t beat;
      lane_beats[Dir]++;
      if (tx_sof_i || beat_in_flit == 0) begin
        automatic flit_hdr_t header = flit_hdr_t'(tx_data_i[SlotWidth-1:0]);
        automatic bit targeted = lane_target_flits[Dir] != 0 &&
            (lane_target_kind[Dir] == FlitNone || header.kind == lane_target_kind[Dir]);
        if (targeted) lane_target_flits[Dir]--;
        beat_in_flit = 0;
        corrupt_flit = targeted || lane_burst_until[Dir] > cycle ||
            (lane_error_flits[Dir] != 0 && $urandom_range(lane_error_flits[Dir] - 1) == 0);
        drop_flit = lane_drop_flits[Dir] != 0 && $urandom_range(lane_drop_flits[Dir] - 1) == 0;
        corrupt_beat = $urandom_range(BeatsPerFlit - 1);
        lane_flit_hit[Dir] = corrupt_flit || drop_flit;
        if (drop_flit) lane_dropped[Dir]++;
        else if (corrupt_flit) lane_corrupted[Dir]++;
      end
      beat.data = tx_data_i;
      beat.sof = tx_sof_i;
      beat.due = cycle + lane_delay[Dir];
      if (corrupt_flit && beat_in_flit == corrupt_beat) begin
        automatic int bit_index = $urandom_range(AxiDataWidth - 1);
        beat.data[bit_index] = !beat.data[bit_index];
      end
      if (!drop_flit && !lose_i) in_flight.push_back(beat);
      beat_in_flit = (beat_in_flit + 1) % BeatsPerFlit;
    end

    // Width changes land between flits
    if (beat_in_flit == 0 && !width_hold_i && width_req_i != width_q && width_req_i <= WidthX4)
      width_q <= width_req_i;

    // Receive side, never stalled
    if (!link_up_i || lose_i) in_flight.delete();
    rx_valid_q <= 1'b0;
    rx_sof_q <= 1'b0;
    if (in_flight.size() != 0 && in_flight[0].due <= cycle) begin
      automatic beat_t beat = in_flight.pop_front();
      rx_valid_q <= 1'b1;
      rx_data_q <= beat.data;
      rx_sof_q <= beat.sof;
    end
  end

endmodule
