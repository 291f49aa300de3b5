// Tag and reorder tracker. Every grant takes a read or write tag and is chained behind the
// older requests of its port and ID, and every read gets a home for its response before it
// is sent: the port's streaming buffer when it is the oldest of its ID, else lines of the
// shared response buffer under the port's cap. Tags are debited in the grant cycle and room in
// the link stage, and the head status forwards the grant still in the link stage.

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

    // Scheduler. Cost, sequence and class matter only to the scheduler.
    /* verilator lint_off UNUSEDSIGNAL */
    input  rq_head_t     [NumClasses-1:0][1:0] head_i,
    output head_status_t [NumClasses-1:0][1:0] head_status_o,
    output logic                               ready_o,
    input  grant_t                             grant_i,

    // Popped entries from the request queue. The queue frees the header entry itself.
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

  localparam int unsigned IndexWidth = PortWidth + AxiIdWidth;
  localparam int unsigned NumIndices = 1 << IndexWidth;
  localparam int unsigned ReadInfoWidth = PortWidth + LineIndexWidth;
  localparam int unsigned StreamCountWidth = $clog2(StreamBufLines + 1);
  localparam int unsigned SharedCountWidth = RspBufLineWidth + 1;
  localparam int unsigned ReleaseCountWidth = $clog2(ReleaseDepth + 1);
  localparam int unsigned ReqCountWidth = $clog2(ReqMsgDepth + 1);
  localparam int unsigned DrainCountWidth = $clog2(FlushDrainCycles + 1);
  localparam int unsigned DebitWidth = $clog2(LinesPerBlock + 1);
  // Room levels reach the largest debit plus the largest read
  localparam int unsigned LevelCount = 2 * LinesPerBlock;
  localparam int unsigned TableDepth = NumReadTags + NumWriteTags;
  localparam int unsigned TableAddrWidth = $clog2(TableDepth);
  localparam int unsigned AtomicInfoWidth = $bits(piece_t) + 1;

  typedef logic [IndexWidth-1:0] index_t;

  // ---------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------

  // Room
  logic [StreamCountWidth-1:0] stream_free_q[NumPorts];
  logic [StreamCountWidth-1:0] stream_free_d[NumPorts];
  logic [SharedCountWidth-1:0] shared_free_q;
  logic [SharedCountWidth-1:0] shared_free_d;
  logic [SharedCountWidth-1:0] shared_used_q[NumPorts];
  logic [SharedCountWidth-1:0] shared_used_d[NumPorts];
  logic [NumPorts-1:0][LevelCount-1:0] stream_level_q;
  logic [LevelCount-1:0] shared_level_q;
  logic [NumPorts-1:0][LevelCount-1:0] headroom_q;
  logic [NumPorts-1:0][LinesPerBlock-1:0] stream_fit;
  logic [NumPorts-1:0][LinesPerBlock-1:0] shared_fit;

  // Grant stage
  logic [DebitWidth-1:0] grant_lines;
  logic [DebitWidth-1:0] shared_debit;
  logic [DebitWidth-1:0] stream_debit[NumPorts];
  logic [DebitWidth-1:0] used_debit[NumPorts];
  logic [DebitWidth-1:0] shared_debit_q;
  logic [DebitWidth-1:0] stream_debit_q[NumPorts];
  logic [DebitWidth-1:0] used_debit_q[NumPorts];
  logic [SharedCountWidth-1:0] shared_free_now;
  logic [StreamCountWidth-1:0] stream_free_now[NumPorts];
  logic [SharedCountWidth-1:0] shared_used_now[NumPorts];
  logic [SharedCountWidth-1:0] shared_base;
  logic [StreamCountWidth-1:0] stream_base[NumPorts];
  logic [SharedCountWidth-1:0] used_base[NumPorts];
  logic grant;
  logic grant_read;
  logic grant_stream;
  index_t grant_index;
  port_t grant_port;

  // Link and send stages
  logic grant1_valid_q;
  logic grant1_read_q;
  logic grant1_stream_q;
  logic grant2_valid_q;
  logic grant2_read_q;
  logic grant2_stream_q;
  read_tag_t grant2_tag_q;

  // Chains
  logic read_tag_ok;
  logic [NumIndices-1:0] read_busy;
  logic [NumIndices-1:0] read_idle;
  logic read_link_valid;
  index_t read_link_index;
  read_tag_t read_link_tag;
  logic [NumReadTags-1:0] read_releasable;
  logic [NumReadTags-1:0] read_flushed;
  logic [ReadInfoWidth-1:0] read_info[NumReadTags];
  logic read_take_valid;
  read_tag_t read_take_tag;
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
  logic read_table_b_rd_en;
  read_tag_t read_table_b_rd_addr;
  read_info_t read_table_b_rd_data;
  logic write_table_wr_en;
  write_info_t write_table_wr_data;
  logic write_table_rd_en;
  write_tag_t write_table_rd_addr;
  write_info_t write_table_rd_data;
  logic [TableAddrWidth-1:0] write_table_wr_addr;
  logic [TableAddrWidth-1:0] write_table_rd_slot;
  logic table_a_wr_en;
  logic [TableAddrWidth-1:0] table_a_wr_addr;
  read_info_t table_a_wr_data;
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
  logic line_return_valid;
  buf_line_t line_return;
  logic context_active;
  logic [1:0] pending_headers;

  // Release
  logic shared_credit;
  port_t shared_credit_port;
  logic [NumPorts-1:0] release_stream_credit;
  logic [ReleaseCountWidth-1:0] release_count[NumPorts];
  logic [NumPorts-1:0] release_push;
  release_line_t release_entry;
  logic [NumPorts-1:0] release_request;
  release_line_t release_head[NumPorts];
  logic [NumPorts-1:0] release_grant;
  logic release_grant_valid;
  port_t release_grant_port;
  logic release_granted_flushed;
  logic release_granted_stream;

  // Ports
  logic [NumPorts-1:0] port_stream_credit;
  logic [NumPorts-1:0] port_retire_valid;
  read_tag_t port_retire_tag[NumPorts];
  axi_id_t port_retire_id[NumPorts];
  logic [NumPorts-1:0] port_retire_ack;
  logic [NumPorts-1:0] port_done_load;
  port_done_t port_done_entry;
  logic [NumPorts-1:0] port_done_free;
  logic [NumPorts-1:0] port_write_retire_valid;
  write_tag_t port_write_retire_tag[NumPorts];
  axi_id_t port_write_retire_id[NumPorts];
  logic [NumPorts-1:0] port_write_retire_ack;
  logic read_retire_pick_valid;
  port_t read_retire_port;
  logic [NumPorts-1:0] write_atomic_credit;

  // Requests to the packer and flush
  req_msg_t req_msg;
  logic req_in_ready;
  logic req_out_valid;
  logic req_out_ready;
  req_msg_t req_out;
  logic [ReqCountWidth-1:0] req_count;
  logic req_has_block;
  flush_state_e flush_state_q;
  flush_state_e flush_state_d;
  logic [DrainCountWidth-1:0] drain_count_q;
  logic flushing;
  logic flush_fill;
  logic flush_mark;
  logic flush_free_in_valid;
  logic flush_free_in_ready;
  logic out_of_reset_q;
  int shared_total;

  // ---------------------------------------------------------------------
  // Head status
  // ---------------------------------------------------------------------

  function automatic index_t index_of(port_t port, logic [AxiIdWidth-1:0] id);
    return {port, id};
  endfunction

  // IDs with no read outstanding. The grant in the link stage is not yet in the ID table.
  always_comb begin
    read_idle = ~read_busy;
    if (read_link_valid) begin
      read_idle[read_link_index] = 1'b0;
    end
  end

  // The room of a read head is worked out for each of the four ports, and the head's port only
  // picks one at the end. Its bits fan out furthest, so we keep them to the last level of the
  // grant path.
  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      for (int unsigned dir = 0; dir < 2; dir++) begin
        /* verilator lint_off UNUSEDSIGNAL */
        rq_head_t head;
        /* verilator lint_on UNUSEDSIGNAL */
        logic [NumPorts-1:0] port_stream_ok;
        logic [NumPorts-1:0] port_room_ok;
        head = head_i[cls][dir];
        for (int unsigned port = 0; port < NumPorts; port++) begin
          port_stream_ok[port] = read_idle[index_of(port_t'(port), head.id[AxiIdWidth-1:0])] &&
              stream_fit[port][head.lines_m1];
          port_room_ok[port] = port_stream_ok[port] || shared_fit[port][head.lines_m1];
        end
        if (dir == int'(DirRead)) begin
          head_status_o[cls][dir].tag_ok = read_tag_ok;
          head_status_o[cls][dir].room_ok = port_room_ok[head.port];
          head_status_o[cls][dir].shared_room = !port_stream_ok[head.port];
        end else begin
          head_status_o[cls][dir].tag_ok = write_tag_ok;
          head_status_o[cls][dir].room_ok = !head.atomic || stream_fit[head.port][0];
          head_status_o[cls][dir].shared_room = 1'b0;
        end
      end
    end
  end

  // No grant is taken in reset or in the first cycle after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign ready_o = out_of_reset_q && flush_state_q == FlushIdle &&
      (int'(req_count) + int'(grant1_valid_q) + int'(grant2_valid_q) < ReqMsgDepth);

  // ---------------------------------------------------------------------
  // Grant stage: the home is fixed and the room debit registered
  // ---------------------------------------------------------------------

  assign grant = grant_i.valid;
  assign grant_read = grant_i.dir == DirRead;
  assign grant_port = grant_i.head.port;
  assign grant_index = index_of(grant_i.head.port, grant_i.head.id[AxiIdWidth-1:0]);
  assign grant_lines = grant_read ? DebitWidth'(grant_i.head.lines_m1) + 1'b1 : DebitWidth'(1);

  // The granted head's own status tells where it goes, which keeps the late grant off the
  // table lookups
  assign grant_stream = grant_read ? !head_status_o[grant_i.cls][DirRead].shared_room :
      grant_i.head.atomic;

  always_comb begin
    shared_debit = '0;
    if (grant && grant_read && !grant_stream) begin
      shared_debit = grant_lines;
    end
    for (int unsigned port = 0; port < NumPorts; port++) begin
      stream_debit[port] = '0;
      used_debit[port]   = '0;
      if (grant && grant_port == port_t'(port)) begin
        if (grant_stream) begin
          stream_debit[port] = grant_lines;
        end else if (grant_read) begin
          used_debit[port] = grant_lines;
        end
      end
    end
  end

  // The counts are kept without the last grant's debit, which is held beside them and taken off
  // in the next cycle. That keeps the late grant out of the adders and the room levels.
  always_comb begin
    shared_free_now = shared_free_q - SharedCountWidth'(shared_debit_q);
    for (int unsigned port = 0; port < NumPorts; port++) begin
      stream_free_now[port] = stream_free_q[port] - StreamCountWidth'(stream_debit_q[port]);
      shared_used_now[port] = shared_used_q[port] + SharedCountWidth'(used_debit_q[port]);
    end
  end

  // Room returned this cycle does not depend on the grant
  always_comb begin
    shared_base = shared_free_now + SharedCountWidth'(shared_credit);
    for (int unsigned port = 0; port < NumPorts; port++) begin
      stream_base[port] = stream_free_now[port] + StreamCountWidth'(port_stream_credit[port]) +
          StreamCountWidth'(release_stream_credit[port]) + StreamCountWidth'(drop_credit[port]) +
          StreamCountWidth'(write_atomic_credit[port]);
      used_base[port] = shared_used_now[port] -
          SharedCountWidth'(shared_credit && shared_credit_port == port_t'(port));
    end
  end

  always_comb begin
    shared_free_d = shared_base;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      stream_free_d[port] = stream_base[port];
      shared_used_d[port] = used_base[port];
    end
  end

  // Room levels: level k says k more lines fit. They leave out the grant of this cycle, whose
  // debit is added in front of the lookup in the next cycle instead, so the late grant only
  // loads the debit registers. The cap is compared without a subtraction, which would wrap
  // once a lowered cap falls under what a port already holds.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_level_q <= '0;
      shared_level_q <= '0;
      headroom_q     <= '0;
    end else begin
      for (int unsigned level = 1; level <= LevelCount; level++) begin
        shared_level_q[level-1] <= int'(shared_base) >= int'(level);
        for (int unsigned port = 0; port < NumPorts; port++) begin
          stream_level_q[port][level-1] <= int'(stream_base[port]) >= int'(level);
          headroom_q[port][level-1] <= int'(used_base[port]) + int'(level) <=
              int'(cfg_i.port_cap[port]);
        end
      end
    end
  end

  // Fit flags per port and length, with the debit of the grant in the link stage taken off.
  // The shifts bring in zeros, so a debit code above the largest debit reads as no room.
  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      stream_fit[port] = LinesPerBlock'(stream_level_q[port] >> stream_debit_q[port]);
      shared_fit[port] = LinesPerBlock'(shared_level_q >> shared_debit_q) &
          LinesPerBlock'(headroom_q[port] >> used_debit_q[port]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shared_free_q  <= SharedCountWidth'(RspBufLines);
      shared_debit_q <= '0;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        stream_free_q[port]  <= StreamCountWidth'(StreamBufLines);
        stream_debit_q[port] <= '0;
        shared_used_q[port]  <= '0;
        used_debit_q[port]   <= '0;
      end
    end else begin
      shared_free_q  <= shared_free_d;
      shared_debit_q <= shared_debit;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        stream_free_q[port] <= stream_free_d[port];
        stream_debit_q[port] <= stream_debit[port];
        shared_used_q[port] <= shared_used_d[port];
        used_debit_q[port] <= used_debit[port];
      end
    end
  end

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
      .grant_info_i  ({grant_port, grant_i.head.lines_m1}),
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
      .retire_valid_i(read_retire_valid),
      .retire_tag_i  (read_retire_tag),
      .retire_index_i(read_retire_index),
      .releasable_o  (read_releasable),
      .flushed_o     (read_flushed),
      .alloc_o       (),
      .arrived_o     (),
      .info_o        (read_info)
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------
  // Link and send stages
  // ---------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant1_valid_q  <= 1'b0;
      grant1_read_q   <= 1'b0;
      grant1_stream_q <= 1'b0;
      grant2_valid_q  <= 1'b0;
      grant2_read_q   <= 1'b0;
      grant2_stream_q <= 1'b0;
      grant2_tag_q    <= '0;
    end else begin
      grant1_valid_q  <= grant;
      grant1_read_q   <= grant_read;
      grant1_stream_q <= grant_stream;
      grant2_valid_q  <= grant1_valid_q;
      grant2_read_q   <= grant1_read_q;
      grant2_stream_q <= grant1_stream_q;
      grant2_tag_q    <= grant1_read_q ? read_link_tag : read_tag_t'(write_link_tag);
    end
  end

  always_comb begin
    req_msg = '0;
    req_msg.hdr.op = (pop_i.req.dir == DirRead) ? MsgRead :
        (pop_i.req.atomic ? MsgAtomic : MsgWrite);
    req_msg.hdr.sparse = pop_i.sparse;
    req_msg.hdr.tag = tag_t'(grant2_tag_q);
    req_msg.hdr.cls = pop_i.req.cls;
    req_msg.hdr.src_node = cfg_i.node_id;
    req_msg.hdr.dst_node = pop_i.req.dst_node;
    req_msg.hdr.addr = pop_i.req.addr;
    req_msg.hdr.bytes_m1 = pop_i.req.bytes_m1;
    req_msg.hdr.lines_m1 = pop_i.req.lines_m1;
    req_msg.hdr.size = pop_i.req.size;
    req_msg.hdr.atop = pop_i.req.atop;
    req_msg.hdr.prot = pop_i.req.prot;
    req_msg.block = pop_i.block;
  end

  // Both copies of the read tag table are written together
  assign read_table_wr_en = grant2_valid_q && grant2_read_q;
  always_comb begin
    read_table_wr_data.port = pop_i.port;
    read_table_wr_data.id = pop_i.req.id;
    read_table_wr_data.piece = pop_i.req.piece;
    read_table_wr_data.lines_m1 = pop_i.req.lines_m1;
    read_table_wr_data.stream = grant2_stream_q;
  end

  assign write_table_wr_en = grant2_valid_q && !grant2_read_q;
  always_comb begin
    write_table_wr_data.port = pop_i.port;
    write_table_wr_data.id = pop_i.req.id;
    write_table_wr_data.piece = pop_i.req.piece;
    write_table_wr_data.store = atop_kind_e'(pop_i.req.atop[5:4]) == AtopStore;
  end

  // The write tag table shares the first copy's RAM above the read tags. The arrival reads
  // only one of the two per cycle, and the send stage writes only one.
  assign write_table_wr_addr = TableAddrWidth'(NumReadTags) +
      TableAddrWidth'(write_tag_t'(grant2_tag_q));
  assign write_table_rd_slot = TableAddrWidth'(NumReadTags) + TableAddrWidth'(write_table_rd_addr);

  assign table_a_wr_en = read_table_wr_en || write_table_wr_en;
  assign table_a_wr_addr = read_table_wr_en ? TableAddrWidth'(grant2_tag_q) : write_table_wr_addr;
  assign table_a_wr_data = read_table_wr_en ? read_table_wr_data :
      read_info_t'({write_table_wr_data.piece, write_table_wr_data.store});
  assign table_a_rd_en = read_table_a_rd_en || write_table_rd_en;
  assign table_a_rd_addr = read_table_a_rd_en ? TableAddrWidth'(read_table_a_rd_addr) :
      write_table_rd_slot;

  tl_ram_1r1w #(
      .Width($bits(read_info_t)),
      .Depth(TableDepth)
  ) u_read_table_a (
      .clk_i    (clk_i),
      .wr_en_i  (table_a_wr_en),
      .wr_addr_i(table_a_wr_addr),
      .wr_data_i(table_a_wr_data),
      .rd_en_i  (table_a_rd_en),
      .rd_addr_i(table_a_rd_addr),
      .rd_data_o(read_table_a_rd_data)
  );

  tl_ram_1r1w #(
      .Width($bits(read_info_t)),
      .Depth(NumReadTags)
  ) u_read_table_b (
      .clk_i    (clk_i),
      .wr_en_i  (read_table_wr_en),
      .wr_addr_i(grant2_tag_q),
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
      .table_wr_tag_i        (write_tag_t'(grant2_tag_q)),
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
      .atomic_error_enable_i (flush_state_q == FlushAtomic),
      .atomic_error_valid_o  (atomic_error_valid),
      .atomic_error_tag_o    (atomic_error_tag),
      .atomic_error_pending_o(atomic_error_pending),
      .port_done_free_i      (port_done_free),
      .port_done_load_o      (port_done_load),
      .port_done_entry_o     (port_done_entry),
      .port_retire_valid_i   (port_write_retire_valid),
      .port_retire_tag_i     (port_write_retire_tag),
      .port_retire_id_i      (port_write_retire_id),
      .port_retire_ack_o     (port_write_retire_ack),
      .stream_credit_o       (write_atomic_credit)
  );

  // ---------------------------------------------------------------------
  // Requests to the packer
  // ---------------------------------------------------------------------

  tl_fifo #(
      .T    (req_msg_t),
      .Depth(ReqMsgDepth)
  ) u_req_msg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (grant2_valid_q),
      .in_ready_o (req_in_ready),
      .in_data_i  (req_msg),
      .out_valid_o(req_out_valid),
      .out_ready_i(req_out_ready),
      .out_data_o (req_out),
      .count_o    (req_count)
  );

  // During a flush the queued messages are dropped and the blocks of writes returned
  assign flushing = flush_state_q != FlushIdle || link_flush_i;
  assign req_has_block = req_out.hdr.op != MsgRead;
  assign req_msg_valid_o = req_out_valid && !flushing;
  assign req_msg_o = req_out;
  assign flush_free_in_valid = flushing && req_out_valid && req_has_block;
  assign req_out_ready = flushing ? req_out_valid && (!req_has_block || flush_free_in_ready) :
      req_msg_ready_i;

  /* verilator lint_off PINCONNECTEMPTY */
  tl_fifo #(
      .T    (rq_block_t),
      .Depth(FlushFreeDepth)
  ) u_flush_free (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (flush_free_in_valid),
      .in_ready_o (flush_free_in_ready),
      .in_data_i  (req_out.block),
      .out_valid_o(flush_free_valid_o),
      .out_ready_i(flush_free_ready_i),
      .out_data_o (flush_free_block_o),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------
  // Flush sequence
  // ---------------------------------------------------------------------

  // Drain the arrival pipeline, complete a cut-off response, mark every tag without a
  // response as flushed, then wait until no granted message is left.
  always_comb begin
    flush_state_d = flush_state_q;
    unique case (flush_state_q)
      FlushIdle: ;
      FlushDrain: begin
        if (int'(drain_count_q) == FlushDrainCycles - 1) begin
          flush_state_d = FlushFill;
        end
      end
      FlushFill: begin
        if (!context_active) begin
          flush_state_d = FlushAtomic;
        end
      end
      FlushAtomic: begin
        if (!atomic_error_pending && !atomic_error_busy) begin
          flush_state_d = FlushMark;
        end
      end
      FlushMark: flush_state_d = FlushEmpty;
      FlushEmpty: begin
        if (!req_out_valid && !grant1_valid_q && !grant2_valid_q) begin
          flush_state_d = FlushIdle;
        end
      end
      default:   flush_state_d = FlushIdle;
    endcase
    if (link_flush_i) begin
      flush_state_d = FlushDrain;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_state_q <= FlushIdle;
      drain_count_q <= '0;
    end else begin
      flush_state_q <= flush_state_d;
      if (flush_state_d == FlushDrain && flush_state_q != FlushDrain) begin
        drain_count_q <= '0;
      end else if (flush_state_q == FlushDrain) begin
        drain_count_q <= drain_count_q + 1'b1;
      end
    end
  end

  assign flush_fill = flush_state_q == FlushFill;
  assign flush_mark = flush_state_q == FlushMark;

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
      .line_return_valid_i  (line_return_valid),
      .line_return_i        (line_return),
      .fill_i               (flush_fill),
      .context_active_o     (context_active),
      .atomic_error_valid_i (atomic_error_valid),
      .atomic_error_tag_i   (atomic_error_tag),
      .atomic_error_busy_o  (atomic_error_busy),
      .rsp_credit_o         (rsp_credit_o),
      .pending_headers_o    (pending_headers),
      .mark_valid_o         (mark_valid_o),
      .mark_cls_o           (mark_cls_o)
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
      .info_i         (read_info),
      .take_valid_o   (read_take_valid),
      .take_tag_o     (read_take_tag),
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
        .retire_tag_o        (port_retire_tag[port]),
        .retire_id_o         (port_retire_id[port]),
        .retire_ack_i        (port_retire_ack[port]),
        .done_load_i         (port_done_load[port]),
        .done_entry_i        (port_done_entry),
        .done_free_o         (port_done_free[port]),
        .wr_done_valid_o     (wr_done_valid_o[port]),
        .wr_done_ready_i     (wr_done_ready_i[port]),
        .wr_done_o           (wr_done_o[port]),
        .write_retire_valid_o(port_write_retire_valid[port]),
        .write_retire_tag_o  (port_write_retire_tag[port]),
        .write_retire_id_o   (port_write_retire_id[port]),
        .write_retire_ack_i  (port_write_retire_ack[port])
    );
  end

  // Shared buffer reads of released lines, one port per cycle. Room comes back as the line
  // leaves the buffer, and a flushed line reads nothing.
  tl_rr_arb #(
      .N(NumPorts)
  ) u_release_read_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (release_request),
      .advance_i  (1'b1),
      .gnt_o      (release_grant),
      .gnt_valid_o(release_grant_valid),
      .gnt_idx_o  (release_grant_port)
  );

  assign release_granted_flushed = release_head[release_grant_port].flushed;
  assign release_granted_stream = release_head[release_grant_port].stream;
  assign buf_rd_en = release_grant_valid && !release_granted_flushed;
  assign buf_rd_addr = release_head[release_grant_port].buf_line;
  assign line_return_valid = buf_rd_en;
  assign line_return = buf_rd_addr;
  assign shared_credit = release_grant_valid && !release_granted_stream;
  assign shared_credit_port = release_grant_port;
  always_comb begin
    release_stream_credit = '0;
    if (release_grant_valid && release_granted_stream) begin
      release_stream_credit[release_grant_port] = 1'b1;
    end
  end

  // One read retirement per cycle, round robin over ports
  tl_rr_arb #(
      .N(NumPorts)
  ) u_read_retire_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (port_retire_valid),
      .advance_i  (1'b1),
      .gnt_o      (port_retire_ack),
      .gnt_valid_o(read_retire_pick_valid),
      .gnt_idx_o  (read_retire_port)
  );

  assign read_retire_valid = read_retire_pick_valid;
  assign read_retire_tag = port_retire_tag[read_retire_port];
  assign read_retire_index = index_of(
      read_retire_port, port_retire_id[read_retire_port][AxiIdWidth-1:0]
  );

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------

  `TL_ASSERT_INIT(IdFits_A, AxiIdWidth <= MaxAxiIdWidth)
  `TL_ASSERT(GrantWhenReady_A, grant_i.valid |-> ready_o)
  `TL_ASSERT(GrantWhenActive_A, grant_i.valid |-> link_active_i)
  `TL_ASSERT(GrantTagFree_A, grant_i.valid |-> (grant_read ? read_tag_ok : write_tag_ok))
  `TL_ASSERT(
      GrantRoom_A,
      grant_i.valid && grant_read |-> grant_stream || shared_fit[grant_port][grant_i.head.lines_m1])
  `TL_ASSERT(GrantAtomicRoom_A,
             grant_i.valid && !grant_read && grant_i.head.atomic |-> stream_fit[grant_port][0])
  `TL_ASSERT(GrantIdInRange_A, grant_i.valid |-> (grant_i.head.id >> AxiIdWidth) == '0)
  `TL_ASSERT(PopWithGrant_A, pop_valid_i == grant2_valid_q)
  `TL_ASSERT(PopMatchesGrant_A, pop_valid_i |-> (pop_i.req.dir == DirRead) == grant2_read_q)
  `TL_ASSERT(ReqNeverFull_A, grant2_valid_q |-> req_in_ready)
  `TL_ASSERT(SharedRoomInRange_A, int'(shared_free_now) <= RspBufLines)
  `TL_ASSERT(OneTableReadPerCycle_A, !(read_table_a_rd_en && write_table_rd_en))
  `TL_ASSERT(OneTableWritePerCycle_A, !(read_table_wr_en && write_table_wr_en))
  `TL_ASSERT(BufferReadOnlyReserved_A, buf_rd_en |-> !release_granted_stream)
  `TL_ASSERT(
      ReadLinkMatchesGrant_A,
      grant1_valid_q |-> read_link_valid == grant1_read_q && write_link_valid == !grant1_read_q)
  // Room by the counts themselves, independent of the levels. The cap that the levels of this
  // cycle were built against is the one of the cycle before.
`ifndef SYNTHESIS
  logic [NumPorts-1:0][$bits(cfg_i.port_cap[0])-1:0] port_cap_q;
  always_ff @(posedge clk_i) begin
    port_cap_q <= cfg_i.port_cap;
  end
`endif
  `TL_ASSERT(GrantSharedFree_A,
             grant_i.valid && grant_read && !grant_stream |-> int'(shared_free_now) >= int'(grant_lines))
  `TL_ASSERT(
      GrantWithinCap_A,
      grant_i.valid && grant_read && !grant_stream |-> int'(shared_used_now[grant_port]) + int'(grant_lines) <= int'(port_cap_q[grant_port]))
  `TL_ASSERT(GrantStreamFree_A,
             grant_i.valid && grant_stream |-> int'(stream_free_now[grant_port]) >= int'(grant_lines))

  for (genvar port = 0; port < NumPorts; port++) begin : g_room_checks
    `TL_ASSERT(StreamRoomInRange_A, int'(stream_free_now[port]) <= StreamBufLines)
    `TL_ASSERT(SharedUsedInRange_A, int'(shared_used_now[port]) <= RspBufLines)
  end

  // Room accounting
  always_comb begin
    shared_total = int'(shared_free_now);
    for (int unsigned port = 0; port < NumPorts; port++) begin
      shared_total += int'(shared_used_now[port]);
    end
  end
  `TL_ASSERT(SharedRoomConserved_A, shared_total == RspBufLines)

endmodule
