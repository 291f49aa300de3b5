module tl_sched
  import tl_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  cfg_sched_t  cfg_i,
    output logic        cfg_applied_o,
    input  logic        link_active_i,
    input  link_width_e link_width_i,

    input rq_head_t     [NumClasses-1:0][1:0] head_i,
    input head_status_t [NumClasses-1:0][1:0] head_status_i,
    input logic                               trk_ready_i,
    input logic         [NumClasses-1:0]      wd_expired_i,
    input rate_t        [NumClasses-1:0]      cc_rate_i,

    output grant_t        grant_o,
    output sched_status_t status_o
);
endmodule
