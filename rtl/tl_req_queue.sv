module tl_req_queue
  import tl_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    input  cfg_rq_t cfg_i,

    // Enqueue from the ingress ports
    input  logic      [NumPorts-1:0] req_valid_i,
    output logic      [NumPorts-1:0] req_ready_o,
    input  rq_req_t   [NumPorts-1:0] req_i,
    output rq_entry_t                alloc_entry_o,
    output rq_block_t                alloc_block_o,
    input  logic      [NumPorts-1:0] wdata_valid_i,
    output logic      [NumPorts-1:0] wdata_ready_o,
    input  rq_wdata_t [NumPorts-1:0] wdata_i,

    // Heads of the read and write lists of every class
    output rq_head_t [NumClasses-1:0][1:0] head_o,

    // Dequeue, and the popped entry in grant order
    input  grant_t  pop_i,
    output logic    pop_valid_o,
    output rq_pop_t pop_o,

    // Write data reads from the packer
    input  logic        data_rd_en_i,
    input  rq_block_t   data_rd_block_i,
    input  line_index_t data_rd_line_i,
    output line_t       data_rd_data_o,
    output strb_t       data_rd_strb_o,

    // Block returns
    input  logic      pack_free_valid_i,
    input  rq_block_t pack_free_block_i,
    input  logic      flush_free_valid_i,
    output logic      flush_free_ready_o,
    input  rq_block_t flush_free_block_i
);
endmodule
