module tl_watchdog
  import tl_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    input  cfg_wd_t cfg_i,

    input rq_head_t [NumClasses-1:0][1:0] head_i,
    input grant_t                         grant_i,

    output logic       [NumClasses-1:0] expired_o,
    output wd_status_t                  status_o
);
endmodule
