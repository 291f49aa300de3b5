// Tag and reorder tracker. Every grant takes a read or write tag and is chained behind the
// older requests of its port and ID, and every read gets a home for its response before it
// is sent: the port's streaming buffer when it is the oldest of its ID, else lines of the
// shared response buffer under the port's cap. The RAMs of the unit stay at this level, where
// the floorplan finds them, and the stages around them are modules of their own.

`include "tl_assert.svh"

module tl_tracker
  import tl_pkg::*;
  import tl_tracker_pkg::*;
#(
    parameter int unsigned AxiIdWidth = 4
) (
    input logic     clk_i,
    input logic     rst_ni,
    input cfg_trk_t cfg_i,
    input logic     link_active_i,
    input logic     link_flush_i,

    // Request queue and scheduler
    input  rq_head_t     [NumClasses-1:0][1:0] head_if_kept_i,
    input  rq_head_t     [NumClasses-1:0][1:0] head_if_popped_i,
    output head_fit_t    [NumClasses-1:0][1:0] head_fit_o,
    output tags_free_t                         tags_free_o,
    output logic         [           1:0]      ready_o,
    input  grant_t                             grant_i,
    input  rq_ret_head_t                       ret_if_kept_i,
    output head_fit_t                          ret_fit_o,
    output port_room_t   [  NumPorts-1:0]      port_room_o,
    output logic         [NumPortLists-1:0]    port_take_o,

    // Popped entries from the request queue. The queue frees the header entry itself.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    pop_valid_i,
    input  rq_pop_t pop_i,
    /* verilator lint_on UNUSEDSIGNAL */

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

    // Responses to the congestion controller
    output logic   rsp_valid_o,
    output class_t rsp_cls_o,
    output peer_t  rsp_peer_o,
    output logic   rsp_mark_o,

    // Responses to the ingress ports
    output logic     [NumPorts-1:0] rd_line_valid_o,
    input  logic     [NumPorts-1:0] rd_line_ready_i,
    output rd_line_t [NumPorts-1:0] rd_line_o,
    output logic     [NumPorts-1:0] wr_done_valid_o,
    input  logic     [NumPorts-1:0] wr_done_ready_i,
    output wr_done_t [NumPorts-1:0] wr_done_o
);

  localparam int unsigned IndexWidth = PortWidth + AxiIdWidth;
  localparam int unsigned NumIndices = 1 << IndexWidth;
  localparam int unsigned ReadInfoWidth = PortWidth;
  localparam int unsigned ReleaseCountWidth = $clog2(ReleaseDepth + 1);
  localparam int unsigned TableDepth = NumReadTags + NumWriteTags;
  localparam int unsigned TableAddrWidth = $clog2(TableDepth);
  localparam int unsigned AtomicInfoWidth = $bits(piece_t) + 1;

  typedef logic [IndexWidth-1:0] index_t;

  // ---------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------

  // Grant stage
  logic grant;
  logic grant_read;
  logic grant_stream;
  index_t grant_index;
  port_t grant_port;
  logic [1:0] queue_room;

  // Chains
  logic read_tag_ok;
  logic [NumIndices-1:0] read_busy;
  logic read_link_valid;
  index_t read_link_index;
  read_tag_t read_link_tag;
  logic [NumReadTags-1:0] read_releasable;
  logic [NumReadTags-1:0] read_flushed;
  logic [ReadInfoWidth-1:0] read_info[NumReadTags];
  logic read_take_valid;
  read_tag_t read_take_tag;
  logic read_pass_valid;
  read_tag_t read_pass_tag;
  logic [NumReadTags-1:0] read_done;
  logic [NumReadTags-1:0] read_has_next;
  read_tag_t read_next[NumReadTags];
  logic read_retire_valid;
  read_tag_t read_retire_tag;
  index_t read_retire_index;

  logic write_tag_ok;
  logic write_link_valid;
  write_tag_t write_link_tag;

  logic atomic_error_valid;
  write_tag_t atomic_error_tag;
  logic atomic_error_busy;
  logic atomic_error_pending;

  // Tables
  logic read_table_wr_en;
  read_info_t read_table_wr_data;
  logic read_table_a_rd_en;
  read_tag_t read_table_a_rd_addr;
  read_info_t read_table_a_rd_data;
  tag_entry_t table_a_rd_data;
  logic read_table_b_rd_en;
  read_tag_t read_table_b_rd_addr;
  read_info_t read_table_b_rd_data;
  logic write_table_wr_en;
  write_info_t write_table_wr_data;
  logic write_table_rd_en;
  write_tag_t write_table_rd_addr;
  write_info_t write_table_rd_data;
  read_tag_t table_wr_tag;
  logic [TableAddrWidth-1:0] write_table_wr_addr;
  logic [TableAddrWidth-1:0] write_table_rd_slot;
  logic table_a_wr_en;
  logic [TableAddrWidth-1:0] table_a_wr_addr;
  tag_entry_t table_a_wr_data;
  logic table_a_rd_en;
  logic [TableAddrWidth-1:0] table_a_rd_addr;
  logic map_wr_en;
  read_tag_t map_wr_addr;
  line_map_t map_wr_data;
  line_map_t map_rd_data;
  logic buf_wr_en;
  buf_line_t buf_wr_addr;
  line_t buf_wr_data;
  logic buf_rd_en;
  buf_line_t buf_rd_addr;
  line_t buf_rd_data;

  // Arrival
  logic read_arrive_valid;
  read_tag_t read_arrive_tag;
  logic read_done_valid;
  read_tag_t read_done_tag;
  logic write_done_valid;
  write_tag_t write_done_tag;
  axi_resp_e write_done_resp;
  logic [NumPorts-1:0] stream_push;
  port_line_t stream_entry;
  logic [NumPorts-1:0] drop_credit;
  logic context_active;
  logic [1:0] pending_headers;

  // Release
  logic shared_credit;
  port_t shared_credit_port;
  logic [NumPorts-1:0] release_stream_credit;
  logic [ReleaseCountWidth-1:0] release_count[NumPorts];
  logic [NumPorts-1:0] release_push;
  release_tag_t release_entry;
  logic [NumPorts-1:0] release_request;
  release_line_t release_head[NumPorts];
  logic [NumPorts-1:0] release_grant;

  // Ports
  logic [NumPorts-1:0] port_stream_credit;
  logic [NumPorts-1:0] port_retire_valid;
  logic [NumPorts-1:0] port_retire_next;
  read_tag_t port_retire_tag[NumPorts];
  axi_id_t port_retire_id[NumPorts];
  logic [NumPorts-1:0] port_retire_ack;
  logic [NumPorts-1:0] port_done_load;
  port_done_t port_done_entry;
  logic [NumPorts-1:0] port_done_room;
  logic [NumPorts-1:0] port_write_retire_valid;
  logic [NumPorts-1:0] port_write_retire_next;
  write_tag_t port_write_retire_tag[NumPorts];
  axi_id_t port_write_retire_id[NumPorts];
  logic [NumPorts-1:0] port_write_retire_ack;
  logic [NumPorts-1:0] write_atomic_credit;

  // Flush
  logic send_empty;
  logic flush_idle_next;
  logic flushing;
  logic flush_fill;
  logic flush_atomic;
  logic flush_mark;

  // ---------------------------------------------------------------------
  // Fit flags and grant stage
  // ---------------------------------------------------------------------

  tl_tracker_grant #(
      .AxiIdWidth(AxiIdWidth)
  ) u_grant (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .port_cap_i             (cfg_i.port_cap),
      .port_write_tags_i      (cfg_i.port_write_tags),
      .head_if_kept_i         (head_if_kept_i),
      .head_if_popped_i       (head_if_popped_i),
      .head_fit_o             (head_fit_o),
      .tags_free_o            (tags_free_o),
      .ready_o                (ready_o),
      .grant_i                (grant_i),
      .ret_if_kept_i          (ret_if_kept_i),
      .ret_fit_o              (ret_fit_o),
      .port_room_o            (port_room_o),
      .queue_room_i           (queue_room),
      .flush_idle_next_i      (flush_idle_next),
      .grant_valid_o          (grant),
      .grant_read_o           (grant_read),
      .grant_stream_o         (grant_stream),
      .grant_index_o          (grant_index),
      .grant_port_o           (grant_port),
      .read_tag_ok_i          (read_tag_ok),
      .write_tag_ok_i         (write_tag_ok),
      .read_busy_i            (read_busy),
      .read_link_valid_i      (read_link_valid),
      .read_link_index_i      (read_link_index),
      .read_retire_i          (read_retire_valid),
      .write_retire_i         (port_write_retire_ack),
      .shared_credit_i        (shared_credit),
      .shared_credit_port_i   (shared_credit_port),
      .port_stream_credit_i   (port_stream_credit),
      .release_stream_credit_i(release_stream_credit),
      .drop_credit_i          (drop_credit),
      .atomic_credit_i        (write_atomic_credit)
  );

  // ---------------------------------------------------------------------
  // Chains
  // ---------------------------------------------------------------------

  // Reads need no allocation or arrival flags outside the chain
  /* verilator lint_off PINCONNECTEMPTY */
  tl_tracker_chain #(
      .NumTags   (NumReadTags),
      .IndexWidth(IndexWidth),
      .InfoWidth (ReadInfoWidth)
  ) u_read_chain (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .grant_valid_i (grant && grant_read),
      .grant_index_i (grant_index),
      .grant_info_i  (grant_port),
      .tag_ok_o      (read_tag_ok),
      .busy_o        (read_busy),
      .link_valid_o  (read_link_valid),
      .link_index_o  (read_link_index),
      .link_tag_o    (read_link_tag),
      .arrive_valid_i(read_arrive_valid),
      .arrive_tag_i  (read_arrive_tag),
      .done_valid_i  (read_done_valid),
      .done_tag_i    (read_done_tag),
      .mark_i        (flush_mark),
      .take_valid_i  (read_take_valid),
      .take_tag_i    (read_take_tag),
      .pass_valid_i  (read_pass_valid),
      .pass_tag_i    (read_pass_tag),
      .retire_valid_i(read_retire_valid),
      .retire_tag_i  (read_retire_tag),
      .retire_index_i(read_retire_index),
      .releasable_o  (read_releasable),
      .flushed_o     (read_flushed),
      .alloc_o       (),
      .arrived_o     (),
      .done_o        (read_done),
      .has_next_o    (read_has_next),
      .next_o        (read_next),
      .info_o        (read_info)
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------
  // Link and send stages, requests to the packer
  // ---------------------------------------------------------------------

  tl_tracker_send u_send (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .node_id_i            (cfg_i.node_id),
      .grant_valid_i        (grant),
      .grant_read_i         (grant_read),
      .grant_stream_i       (grant_stream),
      .queue_room_o         (queue_room),
      .read_link_valid_i    (read_link_valid),
      .read_link_tag_i      (read_link_tag),
      .write_link_valid_i   (write_link_valid),
      .write_link_tag_i     (write_link_tag),
      .pop_valid_i          (pop_valid_i),
      .pop_i                (pop_i),
      .read_table_wr_en_o   (read_table_wr_en),
      .read_table_wr_data_o (read_table_wr_data),
      .write_table_wr_en_o  (write_table_wr_en),
      .write_table_wr_data_o(write_table_wr_data),
      .table_wr_tag_o       (table_wr_tag),
      .flushing_i           (flushing),
      .empty_o              (send_empty),
      .flush_free_valid_o   (flush_free_valid_o),
      .flush_free_ready_i   (flush_free_ready_i),
      .flush_free_block_o   (flush_free_block_o),
      .req_msg_valid_o      (req_msg_valid_o),
      .req_msg_ready_i      (req_msg_ready_i),
      .req_msg_o            (req_msg_o)
  );

  // The write tag table shares the first copy's RAM above the read tags. The arrival reads
  // only one of the two per cycle, and the send stage writes only one.
  assign write_table_wr_addr = TableAddrWidth'(NumReadTags) +
      TableAddrWidth'(write_tag_t'(table_wr_tag));
  assign write_table_rd_slot = TableAddrWidth'(NumReadTags) + TableAddrWidth'(write_table_rd_addr);

  assign table_a_wr_en = read_table_wr_en || write_table_wr_en;
  assign table_a_wr_addr = read_table_wr_en ? TableAddrWidth'(table_wr_tag) : write_table_wr_addr;
  assign table_a_wr_data.peer = pop_i.peer;
  assign table_a_wr_data.info = read_table_wr_en ? read_table_wr_data :
      read_info_t'({write_table_wr_data.piece, write_table_wr_data.store});
  assign table_a_rd_en = read_table_a_rd_en || write_table_rd_en;
  assign table_a_rd_addr = read_table_a_rd_en ? TableAddrWidth'(read_table_a_rd_addr) :
      write_table_rd_slot;

  tl_ram_1r1w #(
      .Width($bits(tag_entry_t)),
      .Depth(TableDepth)
  ) u_read_table_a (
      .clk_i    (clk_i),
      .wr_en_i  (table_a_wr_en),
      .wr_addr_i(table_a_wr_addr),
      .wr_data_i(table_a_wr_data),
      .rd_en_i  (table_a_rd_en),
      .rd_addr_i(table_a_rd_addr),
      .rd_data_o(table_a_rd_data)
  );

  assign read_table_a_rd_data = table_a_rd_data.info;

  tl_ram_1r1w #(
      .Width($bits(read_info_t)),
      .Depth(NumReadTags)
  ) u_read_table_b (
      .clk_i    (clk_i),
      .wr_en_i  (read_table_wr_en),
      .wr_addr_i(table_wr_tag),
      .wr_data_i(read_table_wr_data),
      .rd_en_i  (read_table_b_rd_en),
      .rd_addr_i(read_table_b_rd_addr),
      .rd_data_o(read_table_b_rd_data)
  );

  tl_tracker_write #(
      .AxiIdWidth(AxiIdWidth)
  ) u_write (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .grant_valid_i         (grant && !grant_read),
      .grant_index_i         (grant_index),
      .grant_port_i          (grant_port),
      .tag_ok_o              (write_tag_ok),
      .link_valid_o          (write_link_valid),
      .link_tag_o            (write_link_tag),
      .table_wr_en_i         (write_table_wr_en),
      .table_wr_tag_i        (write_tag_t'(table_wr_tag)),
      .table_wr_data_i       (write_table_wr_data),
      .table_wr_last_i       (pop_i.req.piece.last),
      .table_wr_atomic_i     (pop_i.req.atomic),
      .table_rd_en_i         (write_table_rd_en),
      .table_rd_addr_i       (write_table_rd_addr),
      .table_rd_atomic_i     (read_table_a_rd_data[AtomicInfoWidth-1:0]),
      .table_rd_data_o       (write_table_rd_data),
      .done_valid_i          (write_done_valid),
      .done_tag_i            (write_done_tag),
      .done_resp_i           (write_done_resp),
      .mark_i                (flush_mark),
      .atomic_error_enable_i (flush_atomic),
      .atomic_error_valid_o  (atomic_error_valid),
      .atomic_error_tag_o    (atomic_error_tag),
      .atomic_error_pending_o(atomic_error_pending),
      .port_done_room_i      (port_done_room),
      .port_done_load_o      (port_done_load),
      .port_done_entry_o     (port_done_entry),
      .port_retire_valid_i   (port_write_retire_valid),
      .port_retire_next_i    (port_write_retire_next),
      .port_retire_tag_i     (port_write_retire_tag),
      .port_retire_id_i      (port_write_retire_id),
      .port_retire_ack_o     (port_write_retire_ack),
      .stream_credit_o       (write_atomic_credit)
  );

  // ---------------------------------------------------------------------
  // Flush sequence
  // ---------------------------------------------------------------------

  tl_tracker_flush u_flush (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .link_flush_i          (link_flush_i),
      .context_active_i      (context_active),
      .atomic_error_pending_i(atomic_error_pending),
      .atomic_error_busy_i   (atomic_error_busy),
      .send_empty_i          (send_empty),
      .idle_next_o           (flush_idle_next),
      .flushing_o            (flushing),
      .fill_o                (flush_fill),
      .atomic_o              (flush_atomic),
      .mark_o                (flush_mark)
  );

  // ---------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------

  tl_tracker_arrival u_arrival (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .rsp_hdr_valid_i      (rsp_hdr_valid_i),
      .rsp_hdr_i            (rsp_hdr_i),
      .rsp_line_valid_i     (rsp_line_valid_i),
      .rsp_line_i           (rsp_line_i),
      .read_table_rd_en_o   (read_table_a_rd_en),
      .read_table_rd_addr_o (read_table_a_rd_addr),
      .read_table_rd_data_i (read_table_a_rd_data),
      .write_table_rd_en_o  (write_table_rd_en),
      .write_table_rd_addr_o(write_table_rd_addr),
      .write_table_rd_data_i(write_table_rd_data),
      .read_arrive_valid_o  (read_arrive_valid),
      .read_arrive_tag_o    (read_arrive_tag),
      .read_done_valid_o    (read_done_valid),
      .read_done_tag_o      (read_done_tag),
      .write_done_valid_o   (write_done_valid),
      .write_done_tag_o     (write_done_tag),
      .write_done_resp_o    (write_done_resp),
      .stream_push_o        (stream_push),
      .stream_entry_o       (stream_entry),
      .drop_credit_o        (drop_credit),
      .buf_wr_en_o          (buf_wr_en),
      .buf_wr_addr_o        (buf_wr_addr),
      .buf_wr_data_o        (buf_wr_data),
      .map_wr_en_o          (map_wr_en),
      .map_wr_addr_o        (map_wr_addr),
      .map_wr_data_o        (map_wr_data),
      .line_return_valid_i  (buf_rd_en),
      .line_return_i        (buf_rd_addr),
      .fill_i               (flush_fill),
      .context_active_o     (context_active),
      .atomic_error_valid_i (atomic_error_valid),
      .atomic_error_tag_i   (atomic_error_tag),
      .atomic_error_busy_o  (atomic_error_busy),
      .rsp_credit_o         (rsp_credit_o),
      .pending_headers_o    (pending_headers),
      .table_peer_i         (table_a_rd_data.peer),
      .rsp_valid_o          (rsp_valid_o),
      .rsp_cls_o            (rsp_cls_o),
      .rsp_peer_o           (rsp_peer_o),
      .rsp_mark_o           (rsp_mark_o)
  );

  // Headers never wait, so the header buffer is only the arrival pipeline. The header whose
  // credit pulses in this cycle still counts as held, because the packer's free-space sample
  // leaves that pulse to its return count.
  assign rsp_free_o = credit_t'(RspHdrEntries) - credit_t'(pending_headers) -
      credit_t'(rsp_credit_o);

  tl_ram_1r1w #(
      .Width($bits(line_map_t)),
      .Depth(NumReadTags)
  ) u_line_map (
      .clk_i    (clk_i),
      .wr_en_i  (map_wr_en),
      .wr_addr_i(map_wr_addr),
      .wr_data_i(map_wr_data),
      .rd_en_i  (read_table_b_rd_en),
      .rd_addr_i(read_table_b_rd_addr),
      .rd_data_o(map_rd_data)
  );

  tl_ram_1r1w #(
      .Width(AxiDataWidth),
      .Depth(RspBufLines)
  ) u_rsp_buf (
      .clk_i    (clk_i),
      .wr_en_i  (buf_wr_en),
      .wr_addr_i(buf_wr_addr),
      .wr_data_i(buf_wr_data),
      .rd_en_i  (buf_rd_en),
      .rd_addr_i(buf_rd_addr),
      .rd_data_o(buf_rd_data)
  );

  tl_tracker_release u_release (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .releasable_i   (read_releasable),
      .flushed_i      (read_flushed),
      .done_i         (read_done),
      .has_next_i     (read_has_next),
      .next_i         (read_next),
      .port_i         (read_info),
      .take_valid_o   (read_take_valid),
      .take_tag_o     (read_take_tag),
      .pass_valid_o   (read_pass_valid),
      .pass_tag_o     (read_pass_tag),
      .table_rd_en_o  (read_table_b_rd_en),
      .table_rd_addr_o(read_table_b_rd_addr),
      .table_rd_data_i(read_table_b_rd_data),
      .map_rd_data_i  (map_rd_data),
      .release_count_i(release_count),
      .push_o         (release_push),
      .entry_o        (release_entry)
  );

  // ---------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    tl_tracker_port u_port (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .stream_push_i       (stream_push[port]),
        .stream_entry_i      (stream_entry),
        .release_push_i      (release_push[port]),
        .release_entry_i     (release_entry),
        .release_count_o     (release_count[port]),
        .stream_credit_o     (port_stream_credit[port]),
        .release_request_o   (release_request[port]),
        .release_head_o      (release_head[port]),
        .release_grant_i     (release_grant[port]),
        .buf_rd_data_i       (buf_rd_data),
        .rd_line_valid_o     (rd_line_valid_o[port]),
        .rd_line_ready_i     (rd_line_ready_i[port]),
        .rd_line_o           (rd_line_o[port]),
        .retire_valid_o      (port_retire_valid[port]),
        .retire_next_o       (port_retire_next[port]),
        .retire_tag_o        (port_retire_tag[port]),
        .retire_id_o         (port_retire_id[port]),
        .retire_ack_i        (port_retire_ack[port]),
        .done_load_i         (port_done_load[port]),
        .done_entry_i        (port_done_entry),
        .done_room_o         (port_done_room[port]),
        .wr_done_valid_o     (wr_done_valid_o[port]),
        .wr_done_ready_i     (wr_done_ready_i[port]),
        .wr_done_o           (wr_done_o[port]),
        .write_retire_valid_o(port_write_retire_valid[port]),
        .write_retire_next_o (port_write_retire_next[port]),
        .write_retire_tag_o  (port_write_retire_tag[port]),
        .write_retire_id_o   (port_write_retire_id[port]),
        .write_retire_ack_i  (port_write_retire_ack[port]),
        .take_o              (port_take_o[2*port+:2])
    );
  end

  // Shared buffer reads and read retirements, one port of each per cycle
  tl_tracker_port_arb #(
      .AxiIdWidth(AxiIdWidth)
  ) u_port_arb (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .release_request_i      (release_request),
      .release_head_i         (release_head),
      .release_grant_o        (release_grant),
      .buf_rd_en_o            (buf_rd_en),
      .buf_rd_addr_o          (buf_rd_addr),
      .shared_credit_o        (shared_credit),
      .shared_credit_port_o   (shared_credit_port),
      .release_stream_credit_o(release_stream_credit),
      .retire_valid_i         (port_retire_valid),
      .retire_next_i          (port_retire_next),
      .retire_tag_i           (port_retire_tag),
      .retire_id_i            (port_retire_id),
      .retire_ack_o           (port_retire_ack),
      .read_retire_valid_o    (read_retire_valid),
      .read_retire_tag_o      (read_retire_tag),
      .read_retire_index_o    (read_retire_index)
  );

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------

  `TL_ASSERT_INIT(IdFits_A, AxiIdWidth <= MaxAxiIdWidth)
  `TL_ASSERT(GrantWhenActive_A, grant |-> link_active_i)
  `TL_ASSERT(OneTableReadPerCycle_A, !(read_table_a_rd_en && write_table_rd_en))
  `TL_ASSERT(OneTableWritePerCycle_A, !(read_table_wr_en && write_table_wr_en))

endmodule
