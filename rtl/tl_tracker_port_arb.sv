// Round robin over the ports for shared buffer reads and for read retirements, one of each per
// cycle. Room comes back as a released line leaves the buffer, and a flushed line reads nothing.
// The retirement grant is worked out a cycle ahead from the next state of the ports' pending
// flags and registered, so a port sees its acknowledgement straight from a register.

`include "tl_assert.svh"

module tl_tracker_port_arb
  import tl_pkg::*;
  import tl_tracker_pkg::*;
#(
    parameter  int unsigned AxiIdWidth = 4,
    localparam int unsigned IndexWidth = PortWidth + AxiIdWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // Released lines
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [NumPorts-1:0] release_request_i,
    input  release_line_t                release_head_i   [NumPorts],
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          [NumPorts-1:0] release_grant_o,

    // Shared buffer and room
    output logic                     buf_rd_en_o,
    output buf_line_t                buf_rd_addr_o,
    output logic                     shared_credit_o,
    output port_t                    shared_credit_port_o,
    output logic      [NumPorts-1:0] release_stream_credit_o,

    // Read retirement
    input  logic      [  NumPorts-1:0] retire_valid_i,
    input  logic      [  NumPorts-1:0] retire_next_i,
    input  read_tag_t                  retire_tag_i       [NumPorts],
    /* verilator lint_off UNUSEDSIGNAL */
    input  axi_id_t                    retire_id_i        [NumPorts],
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [  NumPorts-1:0] retire_ack_o,
    output logic                       read_retire_valid_o,
    output read_tag_t                  read_retire_tag_o,
    output logic      [IndexWidth-1:0] read_retire_index_o
);

  logic release_grant_valid;
  port_t release_grant_port;
  logic release_granted_flushed;
  logic release_granted_stream;
  logic [NumPorts-1:0] retire_grant;
  logic retire_grant_valid;
  port_t retire_grant_port;
  logic [NumPorts-1:0] retire_ack_q;
  logic read_retire_valid_q;
  port_t read_retire_port_q;

  // Shared buffer reads
  tl_rr_arb #(
      .N(NumPorts)
  ) u_release_read_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (release_request_i),
      .advance_i  (1'b1),
      .gnt_o      (release_grant_o),
      .gnt_valid_o(release_grant_valid),
      .gnt_idx_o  (release_grant_port)
  );

  assign release_granted_flushed = release_head_i[release_grant_port].flushed;
  assign release_granted_stream = release_head_i[release_grant_port].stream;
  assign buf_rd_en_o = release_grant_valid && !release_granted_flushed;
  assign buf_rd_addr_o = release_head_i[release_grant_port].buf_line;
  assign shared_credit_o = release_grant_valid && !release_granted_stream;
  assign shared_credit_port_o = release_grant_port;
  always_comb begin
    release_stream_credit_o = '0;
    if (release_grant_valid && release_granted_stream) begin
      release_stream_credit_o[release_grant_port] = 1'b1;
    end
  end

  // Read retirements
  tl_rr_arb #(
      .N(NumPorts)
  ) u_read_retire_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (retire_next_i),
      .advance_i  (1'b1),
      .gnt_o      (retire_grant),
      .gnt_valid_o(retire_grant_valid),
      .gnt_idx_o  (retire_grant_port)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_ack_q        <= '0;
      read_retire_valid_q <= 1'b0;
      read_retire_port_q  <= '0;
    end else begin
      retire_ack_q        <= retire_grant;
      read_retire_valid_q <= retire_grant_valid;
      read_retire_port_q  <= retire_grant_port;
    end
  end

  assign retire_ack_o = retire_ack_q;
  assign read_retire_valid_o = read_retire_valid_q;
  assign read_retire_tag_o = retire_tag_i[read_retire_port_q];
  assign read_retire_index_o = {
    read_retire_port_q, retire_id_i[read_retire_port_q][AxiIdWidth-1:0]
  };

  `TL_ASSERT(BufferReadOnlyReserved_A, buf_rd_en_o |-> !release_granted_stream)
  `TL_ASSERT(GrantOnlyRequested_A, (release_grant_o & ~release_request_i) == '0)
  `TL_ASSERT(RetireAckOnlyValid_A, (retire_ack_o & ~retire_valid_i) == '0)
  `TL_ASSERT(RetireAckWhenPending_A, read_retire_valid_o == (retire_valid_i != '0))

endmodule
