// Spill register that cuts every path between its two sides. The output stage feeds the
// consumer, and a second skid stage catches the word that arrives in the cycle the consumer
// stalls. in_ready_o is the registered empty flag of the skid stage.

`include "tl_assert.svh"

module tl_spill #(
    parameter type T = logic [7:0]
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,
    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o
);

  logic main_valid_q;
  logic main_valid_d;
  T     main_data_q;
  logic skid_valid_q;
  logic skid_valid_d;
  T     skid_data_q;
  logic push;
  logic pop;
  logic load_main;
  logic load_skid;
  logic move_skid;

  assign in_ready_o  = !skid_valid_q;
  assign out_valid_o = main_valid_q;
  assign out_data_o  = main_data_q;

  assign push        = in_valid_i && !skid_valid_q;
  assign pop         = main_valid_q && out_ready_i;

  // Stage steering
  assign move_skid   = skid_valid_q && pop;
  assign load_main   = push && (!main_valid_q || pop);
  assign load_skid   = push && main_valid_q && !pop;

  always_comb begin
    main_valid_d = main_valid_q;
    skid_valid_d = skid_valid_q;

    if (move_skid) begin
      skid_valid_d = 1'b0;
    end else if (load_skid) begin
      skid_valid_d = 1'b1;
    end

    if (load_main || move_skid) begin
      main_valid_d = 1'b1;
    end else if (pop) begin
      main_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      main_valid_q <= main_valid_d;
      skid_valid_q <= skid_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (move_skid) begin
      main_data_q <= skid_data_q;
    end else if (load_main) begin
      main_data_q <= in_data_i;
    end
    if (load_skid) begin
      skid_data_q <= in_data_i;
    end
  end

  `TL_ASSERT(SkidOnlyBehindMain_A, skid_valid_q |-> main_valid_q)
  `TL_ASSERT(NoLoadWhileSkidFull_A, !(load_main && skid_valid_q))
  `TL_ASSERT(OutputHeld_A, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))

endmodule
