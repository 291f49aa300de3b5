module tl_tracker
  import tl_pkg::*;
#(
    parameter int unsigned AxiIdWidth = 4
) (
    input logic     clk_i,
    input logic     rst_ni,
    input cfg_trk_t cfg_i,
    input logic     link_active_i,
    input logic     link_flush_i,

    // Scheduler
    input  rq_head_t     [NumClasses-1:0][1:0] head_i,
    output head_status_t [NumClasses-1:0][1:0] head_status_o,
    output logic                               ready_o,
    input  grant_t                             grant_i,

    // Popped entries from the request queue
    input  logic    pop_valid_i,
    input  rq_pop_t pop_i,

    // Blocks of flushed writes
    output logic      flush_free_valid_o,
    input  logic      flush_free_ready_i,
    output rq_block_t flush_free_block_o,

    // Request VC to the packer
    output logic     req_msg_valid_o,
    input  logic     req_msg_ready_i,
    output req_msg_t req_msg_o,

    // Response VC from the unpacker
    input  logic      rsp_hdr_valid_i,
    input  rsp_hdr_t  rsp_hdr_i,
    input  logic      rsp_line_valid_i,
    input  rsp_line_t rsp_line_i,
    output logic      rsp_credit_o,
    output credit_t   rsp_free_o,

    // Congestion marks
    output logic   mark_valid_o,
    output class_t mark_cls_o,

    // Responses to the ingress ports
    output logic     [NumPorts-1:0] rd_line_valid_o,
    input  logic     [NumPorts-1:0] rd_line_ready_i,
    output rd_line_t [NumPorts-1:0] rd_line_o,
    output logic     [NumPorts-1:0] wr_done_valid_o,
    input  logic     [NumPorts-1:0] wr_done_ready_i,
    output wr_done_t [NumPorts-1:0] wr_done_o
);
endmodule
