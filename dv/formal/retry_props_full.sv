// The go-back-N harness at the full size of the retry unit, for the simulator only

module retry_props_full #(
    parameter int unsigned StimWidth = 64
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [StimWidth-1:0] stim_i,
    output logic                 progress_o
);

  retry_props #(
      .StimWidth    (StimWidth),
      .SequenceWidth(tl_pkg::SeqWidth),
      .ReplayDepth  (tl_pkg::ReplayFlits),
      .FlitBeats    (tl_pkg::BeatsPerFlit),
      .TimerWidth   (tl_pkg::CycleCountWidth),
      .ReplayTimeout(24)
  ) u_props (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .stim_i    (stim_i),
      .progress_o(progress_o)
  );

endmodule
