module tl_cc
  import tl_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    input  cfg_cc_t cfg_i,

    input logic   mark_valid_i,
    input class_t mark_cls_i,

    output rate_t      [NumClasses-1:0] rate_o,
    output cc_status_t                  status_o
);
endmodule
