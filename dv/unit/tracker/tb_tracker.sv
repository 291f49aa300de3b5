// Tracker unit testbench: random and directed traffic against a model of the tracker rules

module tb_tracker;
  import tl_pkg::*;

  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned NumIds = 1 << AxiIdWidth;
  localparam int unsigned MaxRequests = 1 << 20;
  // With returned heads on, this class shows a copy of the returned head and is never granted
  localparam int unsigned MirrorClass = NumClasses - 1;
  // Cap values of this cycle and the two before it
  localparam int unsigned CapHistory = 3;

  typedef enum int {
    RspNone,
    RspCut,
    RspFull
  } rsp_state_e;

  typedef struct {
    dir_e        dir;
    logic        atomic;
    logic        store;
    port_t       port;
    int unsigned id;
    line_index_t lines_m1;
    class_t      cls;
    peer_t       peer;
    piece_t      piece;
    rq_req_t     req;
    rq_block_t   block;
    logic        sparse;
    logic        stream;
    logic        taken;
    logic        dropped;
    int unsigned tag;
    rsp_state_e  rsp_state;
    int unsigned lines_sent;
    line_t       data[LinesPerBlock];
    axi_resp_e   resp;
    int unsigned lines_handed;
    logic        read_done;
    logic        write_done;
    logic        room_released;
  } request_t;

  // A response as the congestion controller must see it
  typedef struct {
    class_t          cls;
    peer_t           peer;
    logic            mark;
    msg_op_e         op;
    longint unsigned cycle;
  } rsp_event_t;

  // ---------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------

  logic clk;
  logic rst_n;
  cfg_trk_t cfg;
  logic link_active;
  logic link_flush;
  rq_head_t [NumClasses-1:0][1:0] head;
  rq_head_t [NumClasses-1:0][1:0] head_if_kept;
  rq_head_t [NumClasses-1:0][1:0] head_if_popped;
  rq_head_t [NumClasses-1:0][1:0] head_after_grant;
  head_fit_t [NumClasses-1:0][1:0] head_fit;
  head_status_t [NumClasses-1:0][1:0] head_status;
  tags_free_t tags_free;
  logic [1:0] ready_levels;
  logic ready;
  grant_t grant;
  logic pop_valid;
  rq_pop_t pop;
  logic flush_free_valid;
  logic flush_free_ready;
  rq_block_t flush_free_block;
  logic req_msg_valid;
  logic req_msg_ready;
  req_msg_t req_msg;
  logic rsp_hdr_valid;
  rsp_hdr_t rsp_hdr;
  logic rsp_line_valid;
  rsp_line_t rsp_line;
  logic rsp_credit;
  credit_t rsp_free;
  logic rsp_valid;
  class_t rsp_cls;
  peer_t rsp_peer;
  logic rsp_mark;
  logic [NumPorts-1:0] rd_line_valid;
  logic [NumPorts-1:0] rd_line_ready;
  rd_line_t [NumPorts-1:0] rd_line;
  logic [NumPorts-1:0] wr_done_valid;
  logic [NumPorts-1:0] wr_done_ready;
  wr_done_t [NumPorts-1:0] wr_done;
  rq_ret_head_t ret_if_kept;
  rq_ret_head_t ret_head;
  rq_ret_head_t ret_after_grant;
  head_fit_t ret_fit;
  head_status_t ret_status;
  port_room_t [NumPorts-1:0] port_room;
  logic [NumPortLists-1:0] port_take;
  logic [NumPortLists-1:0] take_expected;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  tl_tracker #(
      .AxiIdWidth(AxiIdWidth)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .link_active_i     (link_active),
      .link_flush_i      (link_flush),
      .head_if_kept_i    (head_if_kept),
      .head_if_popped_i  (head_if_popped),
      .head_fit_o        (head_fit),
      .tags_free_o       (tags_free),
      .ready_o           (ready_levels),
      .grant_i           (grant),
      .ret_if_kept_i     (ret_if_kept),
      .ret_fit_o         (ret_fit),
      .port_room_o       (port_room),
      .port_take_o       (port_take),
      .pop_valid_i       (pop_valid),
      .pop_i             (pop),
      .flush_free_valid_o(flush_free_valid),
      .flush_free_ready_i(flush_free_ready),
      .flush_free_block_o(flush_free_block),
      .req_msg_valid_o   (req_msg_valid),
      .req_msg_ready_i   (req_msg_ready),
      .req_msg_o         (req_msg),
      .rsp_hdr_valid_i   (rsp_hdr_valid),
      .rsp_hdr_i         (rsp_hdr),
      .rsp_line_valid_i  (rsp_line_valid),
      .rsp_line_i        (rsp_line),
      .rsp_credit_o      (rsp_credit),
      .rsp_free_o        (rsp_free),
      .rsp_valid_o       (rsp_valid),
      .rsp_cls_o         (rsp_cls),
      .rsp_peer_o        (rsp_peer),
      .rsp_mark_o        (rsp_mark),
      .rd_line_valid_o   (rd_line_valid),
      .rd_line_ready_i   (rd_line_ready),
      .rd_line_o         (rd_line),
      .wr_done_valid_o   (wr_done_valid),
      .wr_done_ready_i   (wr_done_ready),
      .wr_done_o         (wr_done)
  );

  // The heads shown here already include the pop of the list granted in the cycle before
  tl_fit_check u_fit_check (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .head_i          (head),
      .head_next_i     (head),
      .head_if_kept_i  (head_if_kept),
      .head_if_popped_i(head_if_popped),
      .ret_if_kept_i   (ret_if_kept),
      .ret_head_i      (ret_head),
      .grant_i         (grant)
  );

  // ---------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------

  request_t requests[];
  int unsigned request_count;
  int unsigned errors;
  longint unsigned cycle;

  // Outstanding requests per port and ID, in grant order
  int unsigned read_queue[NumPorts][NumIds][$];
  int unsigned write_queue[NumPorts][NumIds][$];
  int unsigned atomic_queue[NumPorts][NumIds][$];

  // Granted, not yet taken by the packer, in grant order
  int unsigned granted[$];
  int unsigned pop_pipe[PopLatency];
  logic pop_pipe_valid[PopLatency];

  // Tags in use, from the request message until completion
  int read_tag_owner[NumReadTags];
  int write_tag_owner[NumWriteTags];
  int unsigned reads_outstanding;
  int unsigned writes_outstanding;

  // Room known to be taken
  int unsigned stream_committed[NumPorts];
  int unsigned shared_unarrived;
  int unsigned shared_unarrived_port[NumPorts];

  // Write tags of each port from the grant until the B is handed out
  int unsigned write_held[NumPorts];

  // Caps by cycle, entry 0 for the current one
  int unsigned cap_history[CapHistory][NumPorts];
  int unsigned write_cap_history[CapHistory][NumPorts];

  // The returned head and the caps of the port room it was loaded against
  int unsigned ret_load_cap;
  int unsigned ret_load_write_cap;

  // Blocks of granted writes not taken by the packer
  int unsigned blocks_waiting[RqBlocks];
  int unsigned next_block;

  // Responder
  int unsigned awaiting[$];
  longint unsigned due[MaxRequests];
  logic sending;
  int unsigned sending_request;
  int unsigned sending_line;
  int unsigned headers_sent;
  int unsigned credits_returned;
  logic sample_seen;
  int sample_peak;
  rsp_event_t rsp_expected[$];
  // Response events checked, by opcode (read, write, atomic) and mark
  int unsigned rsp_checked[3][2];

  // Knobs
  int unsigned grant_percent;
  int unsigned ready_percent[NumPorts];
  int unsigned done_ready_percent;
  int unsigned msg_ready_percent;
  int unsigned id_range;
  int unsigned port_range;
  int unsigned max_latency;
  int unsigned poison_percent;
  int unsigned write_percent;
  int unsigned atomic_percent;
  int unsigned mark_percent;
  logic generate_random;
  logic respond_random;
  logic hold_responses;
  logic lines_back_to_back;
  int unsigned lines_handed_port[NumPorts];
  int open_piece[NumPorts];

  // What the run covered
  int unsigned stream_reads;
  int unsigned shared_reads;
  int unsigned atomics;
  int unsigned flushed_lines;
  int unsigned flushed_writes;
  int unsigned return_grants;
  int unsigned returns_over_cap;
  int unsigned deferrals;
  int unsigned ret_loads;
  int unsigned loads_after_port_grants;
  int unsigned same_port_percent;
  int unsigned write_cap_checks;
  int unsigned room_checks;
  int unsigned room_cap_seen[LinesPerBlock+1];
  int unsigned room_stream_seen[LinesPerBlock+1];
  int unsigned room_write_seen[2];
  int unsigned dones_handed_port[NumPorts];

  logic running;
  logic flush_request;
  int unsigned flush_free_hold;

  // Directed control
  logic forced_valid;
  dir_e forced_dir;
  port_t forced_port;
  int unsigned forced_id;
  line_index_t forced_lines_m1;
  logic forced_atomic;
  logic forced_granted;
  logic forced_expect_blocked;
  logic force_ready_valid;
  logic [NumPorts-1:0] force_ready;
  logic force_done_ready_valid;
  logic [NumPorts-1:0] force_done_ready;

  // Returned heads, deferrals and exact checks
  logic read_heads;
  logic ret_enable;
  int unsigned ret_load_percent;
  int unsigned ret_grant_percent;
  int unsigned defer_percent;
  logic write_cap_exact;
  port_t write_cap_port;
  logic room_exact;

  // Line and write done rate checks on port 0
  logic rate_check;
  dir_e rate_dir;
  int unsigned rate_left;
  int unsigned rate_bubbles;

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  function automatic line_t random_line();
    line_t line;
    for (int unsigned word = 0; word < AxiDataWidth / 32; word++) begin
      line[word*32+:32] = $urandom();
    end
    return line;
  endfunction

  function automatic int unsigned count_outstanding(port_t port, int unsigned id);
    return read_queue[port][id].size() + write_queue[port][id].size() +
        atomic_queue[port][id].size();
  endfunction

  // ---------------------------------------------------------------------
  // Request generation, as the request queue and scheduler would
  // ---------------------------------------------------------------------

  function automatic rq_head_t random_head(int unsigned dir);
    rq_head_t candidate;
    candidate = '0;
    candidate.valid = ($urandom_range(99) < 70);
    candidate.port = port_t'($urandom_range(port_range - 1));
    candidate.id = axi_id_t'($urandom_range(id_range - 1));
    candidate.lines_m1 = line_index_t'($urandom_range(LinesPerBlock - 1));
    candidate.atomic = (dir == 1) && ($urandom_range(99) < atomic_percent);
    // Atomics use two IDs of their own, which are idle often enough to be granted
    if (candidate.atomic) begin
      candidate.lines_m1 = '0;
      candidate.id = axi_id_t'(id_range + $urandom_range(1));
    end
    candidate.cost = cost_t'($urandom());
    candidate.seq  = enq_seq_t'($urandom());
    return candidate;
  endfunction

  // The ingress keeps an atomic alone in its ID
  function automatic logic ingress_allows(rq_head_t candidate, int unsigned dir);
    int unsigned id;
    id = int'(candidate.id);
    if (atomic_queue[candidate.port][id].size() != 0) begin
      return 1'b0;
    end
    if (dir == 1 && candidate.atomic) begin
      return count_outstanding(candidate.port, id) == 0;
    end
    return 1'b1;
  endfunction

  // The scheduler's view of the tracker's flags: its grant of the previous cycle is taken off
  // them, as the grant pipeline of the specification describes
  typedef struct {
    logic  valid;
    dir_e  dir;
    logic  stream;
    port_t port;
    axi_id_t id;
    int unsigned lines;
    logic returned;
  } last_grant_t;

  last_grant_t last_grant;

  // The returned head is granted on the block-wide flags alone, so its cap flags are ignored
  function automatic head_status_t corrected_status(rq_head_t candidate, int unsigned dir,
                                                    head_fit_t fit, logic returned);
    head_status_t status;
    logic same_port;
    logic read_in_flight;
    int unsigned stream_extra;
    int unsigned shared_extra;
    int unsigned cap_extra;
    int unsigned write_extra;
    logic oldest;
    logic streams;
    same_port = last_grant.valid && last_grant.port == candidate.port;
    read_in_flight = last_grant.valid && last_grant.dir == DirRead;
    stream_extra = (same_port && last_grant.stream) ? last_grant.lines : 0;
    shared_extra = (read_in_flight && !last_grant.stream) ? last_grant.lines : 0;
    cap_extra = (same_port && read_in_flight && !last_grant.stream) ? last_grant.lines : 0;
    write_extra = (same_port && last_grant.dir == DirWrite) ? 1 : 0;
    if (dir == 0) begin
      oldest = fit.idle && !(read_in_flight && same_port && last_grant.id == candidate.id);
      streams = oldest && fit.stream[stream_extra];
      status.tag_ok = read_in_flight ? tags_free.read_two : tags_free.read_one;
      status.room_ok = streams || (fit.shared[shared_extra] && (returned || fit.cap[cap_extra]));
      status.shared_room = !streams;
    end else begin
      status.tag_ok = (last_grant.valid && last_grant.dir == DirWrite) ? tags_free.write_two :
          tags_free.write_one;
      status.room_ok = (!candidate.atomic || fit.stream[stream_extra]) &&
          (returned || fit.cap[write_extra]);
      status.shared_room = 1'b0;
    end
    return status;
  endfunction

  // Checks of the head status that follow from the rules alone. A class head sees the caps of
  // two cycles before, the returned head the caps that it was loaded against.
  task automatic check_status(rq_head_t candidate, int unsigned dir, head_status_t status,
                              logic returned);
    int unsigned lines;
    int unsigned id;
    int unsigned cap;
    int unsigned write_cap;
    lines = int'(candidate.lines_m1) + 1;
    id = int'(candidate.id);
    cap = returned ? ret_load_cap : cap_history[2][candidate.port];
    write_cap = returned ? ret_load_write_cap : write_cap_history[2][candidate.port];
    if (dir == 0) begin
      if (reads_outstanding >= NumReadTags && status.tag_ok) begin
        fail("read tag_ok with every read tag outstanding");
      end
      if (status.room_ok && !status.shared_room) begin
        if (read_queue[candidate.port][id].size() != 0) begin
          fail($sformatf("port %0d ID %0d streams behind an older read", candidate.port, id));
        end
        if (stream_committed[candidate.port] + lines > StreamBufLines) begin
          fail($sformatf("port %0d streaming buffer over-committed", candidate.port));
        end
      end
      if (status.room_ok && status.shared_room) begin
        if (shared_unarrived + lines > RspBufLines) begin
          fail("response buffer over-committed");
        end
        if (shared_unarrived_port[candidate.port] + lines > cap) begin
          fail($sformatf("port %0d over its response buffer cap", candidate.port));
        end
      end
    end else begin
      if (writes_outstanding >= NumWriteTags && status.tag_ok) begin
        fail("write tag_ok with every write tag outstanding");
      end
      if (status.shared_room) begin
        fail("write head asks for shared room");
      end
      if (candidate.atomic && status.room_ok &&
          stream_committed[candidate.port] + 1 > StreamBufLines) begin
        fail("atomic admitted to a full streaming buffer");
      end
      if (status.room_ok && write_held[candidate.port] + 1 > write_cap) begin
        fail($sformatf("port %0d over its write tag cap", candidate.port));
      end
    end
  endtask

  // What the grant of the cycle before took that the tracker's registers do not show yet
  function automatic int unsigned late_shared(port_t port);
    return (last_grant.valid && last_grant.port == port && last_grant.dir == DirRead &&
            !last_grant.stream) ? last_grant.lines : 0;
  endfunction

  function automatic int unsigned late_stream(port_t port);
    return (last_grant.valid && last_grant.port == port && last_grant.stream) ?
        last_grant.lines : 0;
  endfunction

  function automatic int unsigned late_write(port_t port);
    return (last_grant.valid && last_grant.port == port && last_grant.dir == DirWrite) ? 1 : 0;
  endfunction

  // Cap flags of a write head of a port that returns nothing, so the model count is exact
  task automatic check_write_cap_exact(rq_head_t candidate, head_fit_t fit, string what);
    int unsigned used;
    logic [FitWindow-1:0] expected;
    used = write_held[candidate.port] - late_write(candidate.port);
    for (int unsigned extra = 0; extra < FitWindow; extra++) begin
      expected[extra] = used + 1 + extra <= write_cap_history[2][candidate.port];
    end
    write_cap_checks++;
    if (fit.cap != expected) begin
      fail($sformatf("%s of port %0d: cap flags %b, expected %b (%0d held, cap %0d)", what,
                     candidate.port, fit.cap, expected, used,
                     write_cap_history[2][candidate.port]));
    end
  endtask

  // Port room holds the grants up to two cycles before and the caps of the cycle before. The
  // model frees room no later than the tracker, so outside exact phases it is an upper bound.
  task automatic check_port_room();
    for (int unsigned port = 0; port < NumPorts; port++) begin
      int unsigned shared_used;
      int unsigned stream_used;
      int unsigned write_used;
      int unsigned cap_lines;
      int unsigned stream_lines;
      logic write_tag;
      port_room_t expected;
      shared_used = shared_unarrived_port[port] - late_shared(port_t'(port));
      stream_used = stream_committed[port] - late_stream(port_t'(port));
      write_used = write_held[port] - late_write(port_t'(port));
      cap_lines = (cap_history[1][port] > shared_used) ? cap_history[1][port] - shared_used : 0;
      cap_lines = (cap_lines > LinesPerBlock) ? LinesPerBlock : cap_lines;
      stream_lines = StreamBufLines - stream_used;
      stream_lines = (stream_lines > LinesPerBlock) ? LinesPerBlock : stream_lines;
      write_tag = write_used < write_cap_history[1][port];
      expected.cap_lines = RoomLevelWidth'(cap_lines);
      expected.stream_lines = RoomLevelWidth'(stream_lines);
      expected.write_tag = write_tag;
      if (room_exact) begin
        room_checks++;
        room_cap_seen[port_room[port].cap_lines]++;
        room_stream_seen[port_room[port].stream_lines]++;
        room_write_seen[port_room[port].write_tag]++;
        if (port_room[port] != expected) begin
          fail($sformatf("port %0d room %0d %0d %b, expected %0d %0d %b", port,
                         port_room[port].cap_lines, port_room[port].stream_lines,
                         port_room[port].write_tag, cap_lines, stream_lines, write_tag));
        end
      end else if (int'(port_room[port].cap_lines) > cap_lines ||
                   int'(port_room[port].stream_lines) > stream_lines ||
                   (port_room[port].write_tag && !write_tag)) begin
        fail($sformatf("port %0d room %0d %0d %b above the model's %0d %0d %b", port,
                       port_room[port].cap_lines, port_room[port].stream_lines,
                       port_room[port].write_tag, cap_lines, stream_lines, write_tag));
      end
    end
  endtask

  // The head that the tracker keeps for each list and for the returned head
  task automatic check_shown();
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      for (int unsigned dir = 0; dir < 2; dir++) begin
        if (head[cls][dir].valid && (u_dut.u_grant.shown_q[2*cls+dir].port != head[cls][dir].port ||
            u_dut.u_grant.shown_q[2*cls+dir].id != head[cls][dir].id[AxiIdWidth-1:0] ||
            u_dut.u_grant.shown_q[2*cls+dir].lines_m1 != head[cls][dir].lines_m1 ||
            u_dut.u_grant.shown_q[2*cls+dir].atomic != head[cls][dir].atomic)) begin
          fail($sformatf("class %0d dir %0d: the tracker keeps another head", cls, dir));
        end
      end
    end
    if (ret_head.head.valid && (u_dut.u_grant.ret_shown_q.port != ret_head.head.port ||
        u_dut.u_grant.ret_shown_q.id != ret_head.head.id[AxiIdWidth-1:0] ||
        u_dut.u_grant.ret_shown_q.lines_m1 != ret_head.head.lines_m1 ||
        u_dut.u_grant.ret_shown_q.atomic != ret_head.head.atomic)) begin
      fail("the tracker keeps another returned head");
    end
  endtask

  task automatic record_grant(rq_head_t candidate, int unsigned dir, head_status_t status);
    request_t request;
    int unsigned index;
    request = '{dir: DirRead, rsp_state: RspNone, resp: RespOkay, default: '0};
    request.dir = (dir == 0) ? DirRead : DirWrite;
    request.atomic = candidate.atomic;
    request.port = candidate.port;
    request.id = int'(candidate.id);
    request.lines_m1 = candidate.lines_m1;
    request.cls = class_t'($urandom());
    request.peer = peer_t'($urandom());
    request.piece.offset = BlockOffsetWidth'($urandom());
    request.piece.size = axi_size_t'($urandom_range(6));
    request.piece.beats_m1 = AxiLenWidth'($urandom_range(15));
    request.piece.first = 1'($urandom());
    request.piece.last = 1'($urandom());
    request.stream = (dir == 0) ? !status.shared_room : candidate.atomic;
    request.rsp_state = RspNone;
    request.resp = RespOkay;
    request.sparse = 1'($urandom());
    if (candidate.atomic) begin
      request.store = ($urandom_range(3) == 0);
    end

    request.req = '0;
    request.req.dir = request.dir;
    request.req.atomic = request.atomic;
    request.req.cls = request.cls;
    request.req.id = candidate.id;
    request.req.dst_node = node_t'($urandom());
    request.req.addr = addr_t'({$urandom(), $urandom()});
    request.req.bytes_m1 = BlockOffsetWidth'($urandom());
    request.req.lines_m1 = candidate.lines_m1;
    request.req.size = request.piece.size;
    request.req.atop = request.store ? 6'b010000 : (candidate.atomic ? AtopSwap : '0);
    request.req.prot = axi_prot_t'($urandom());
    request.req.piece = request.piece;
    request.req.cost = candidate.cost;
    if (dir == 1) begin
      request.block = rq_block_t'(next_block);
      next_block = (next_block + 1) % RqBlocks;
      blocks_waiting[request.block]++;
    end else begin
      request.block = rq_block_t'($urandom());
    end

    index = request_count;
    requests[index] = request;
    request_count++;
    granted.push_back(index);

    if (dir == 1) begin
      write_held[request.port]++;
    end
    if (dir == 0) begin
      read_queue[request.port][request.id].push_back(index);
      reads_outstanding++;
      if (request.stream) begin
        stream_reads++;
      end else begin
        shared_reads++;
      end
      if (request.stream) begin
        stream_committed[request.port] += int'(request.lines_m1) + 1;
      end else begin
        shared_unarrived += int'(request.lines_m1) + 1;
        shared_unarrived_port[request.port] += int'(request.lines_m1) + 1;
      end
    end else if (request.atomic) begin
      atomics++;
      atomic_queue[request.port][request.id].push_back(index);
      writes_outstanding++;
      stream_committed[request.port] += 1;
    end else begin
      write_queue[request.port][request.id].push_back(index);
      writes_outstanding++;
    end
  endtask

  // ---------------------------------------------------------------------
  // Completions
  // ---------------------------------------------------------------------

  task automatic release_stream_room(int unsigned index);
    if (requests[index].stream) begin
      stream_committed[requests[index].port]--;
    end
  endtask

  task automatic check_line(int unsigned port, rd_line_t line);
    int unsigned id;
    int unsigned index;
    int unsigned position;
    logic cut;
    id = int'(line.id);
    if (line.atomic) begin
      if (atomic_queue[port][id].size() == 0) begin
        fail($sformatf("atomic R line on port %0d ID %0d with no atomic outstanding", port, id));
        return;
      end
      index = atomic_queue[port][id][0];
      if (requests[index].store) begin
        fail("R line for an AtomicStore");
      end
      if (requests[index].read_done) begin
        fail("second R line for one atomic");
      end
      position = 0;
    end else begin
      if (read_queue[port][id].size() == 0) begin
        fail($sformatf("R line on port %0d ID %0d with no read outstanding", port, id));
        return;
      end
      index = read_queue[port][id][0];
      position = requests[index].lines_handed;
    end

    // The lines of one piece stay together on their port
    if (open_piece[port] >= 0 && open_piece[port] != int'(index)) begin
      fail($sformatf(
           "port %0d: a line of request %0d inside the piece of request %0d",
           port,
           index,
           open_piece[port]
           ));
    end
    open_piece[port] = line.line_last ? -1 : int'(index);

    if (line.piece != requests[index].piece) begin
      fail($sformatf("request %0d: piece differs", index));
    end
    if (line.line_last != (position == int'(requests[index].lines_m1))) begin
      fail($sformatf("request %0d: line_last wrong on line %0d", index, position));
    end

    // Lines received before a flush keep their data, the rest read as SLVERR zero
    cut = requests[index].rsp_state != RspFull;
    if (position < requests[index].lines_sent) begin
      if (line.data != requests[index].data[position]) begin
        fail($sformatf("request %0d: data of line %0d differs", index, position));
      end
      if (line.resp != requests[index].resp && !(cut && line.resp == RespSlverr)) begin
        fail($sformatf("request %0d: resp %0d, expected %0d", index, line.resp, requests[index].resp
             ));
      end
    end else begin
      if (!cut) begin
        fail($sformatf("request %0d: line %0d handed before it arrived", index, position));
      end
      if (line.resp != RespSlverr || line.data != '0) begin
        fail($sformatf("request %0d: flushed line not SLVERR with zero data", index));
      end
      flushed_lines++;
    end

    lines_handed_port[port]++;
    if (requests[index].stream && !requests[index].room_released) begin
      stream_committed[port]--;
    end
    if (line.atomic) begin
      requests[index].read_done = 1'b1;
      if (requests[index].write_done) begin
        void'(atomic_queue[port][id].pop_front());
      end
    end else begin
      requests[index].lines_handed++;
      if (line.line_last) begin
        void'(read_queue[port][id].pop_front());
        reads_outstanding--;
        requests[index].read_done = 1'b1;
        if (requests[index].taken) begin
          read_tag_owner[requests[index].tag] = -1;
        end
      end
    end
  endtask

  task automatic check_done(int unsigned port, wr_done_t done);
    int unsigned id;
    int unsigned index;
    axi_resp_e   expected;
    id = int'(done.id);
    if (done.atomic) begin
      if (atomic_queue[port][id].size() == 0) begin
        fail($sformatf("atomic B on port %0d ID %0d with no atomic outstanding", port, id));
        return;
      end
      index = atomic_queue[port][id][0];
    end else begin
      if (write_queue[port][id].size() == 0) begin
        fail($sformatf("B on port %0d ID %0d with no write outstanding", port, id));
        return;
      end
      index = write_queue[port][id][0];
    end
    expected = (requests[index].rsp_state == RspNone) ? RespSlverr : requests[index].resp;
    if (requests[index].rsp_state == RspNone) begin
      flushed_writes++;
    end
    if (done.resp != expected) begin
      fail($sformatf("request %0d: write resp %0d, expected %0d", index, done.resp, expected));
    end
    if (done.last != requests[index].piece.last) begin
      fail($sformatf("request %0d: write last flag differs", index));
    end
    if (requests[index].write_done) begin
      fail($sformatf("request %0d: second write done", index));
    end
    requests[index].write_done = 1'b1;
    writes_outstanding--;
    write_held[port]--;
    if (requests[index].taken) begin
      write_tag_owner[requests[index].tag] = -1;
    end
    if (done.atomic) begin
      // An AtomicStore, or one whose response never came, has no R line to wait for
      if (requests[index].store || requests[index].read_done) begin
        void'(atomic_queue[port][id].pop_front());
        if (requests[index].store) begin
          requests[index].read_done = 1'b1;
        end
      end
    end else begin
      void'(write_queue[port][id].pop_front());
    end
  endtask

  // ---------------------------------------------------------------------
  // Packer side
  // ---------------------------------------------------------------------

  task automatic check_request_message(req_msg_t message);
    int unsigned index;
    msg_op_e expected_op;
    if (granted.size() == 0) begin
      fail("request message with nothing granted");
      return;
    end
    index = granted.pop_front();
    expected_op = (requests[index].dir == DirRead) ? MsgRead :
        (requests[index].atomic ? MsgAtomic : MsgWrite);
    if (message.hdr.op != expected_op) begin
      fail($sformatf("request %0d: op %0d, expected %0d", index, message.hdr.op, expected_op));
    end
    if (message.hdr.addr != requests[index].req.addr || message.hdr.cls != requests[index].cls ||
        message.hdr.dst_node != requests[index].req.dst_node ||
        message.hdr.src_node != cfg.node_id ||
        message.hdr.bytes_m1 != requests[index].req.bytes_m1 ||
        message.hdr.lines_m1 != requests[index].lines_m1 ||
        message.hdr.atop != requests[index].req.atop ||
        message.hdr.sparse != requests[index].sparse ||
        message.hdr.prot != requests[index].req.prot) begin
      fail($sformatf("request %0d: header fields differ", index));
    end
    if (expected_op != MsgRead && message.block != requests[index].block) begin
      fail($sformatf("request %0d: block differs", index));
    end
    if (expected_op == MsgRead) begin
      if (read_tag_owner[message.hdr.tag] >= 0) begin
        fail($sformatf("read tag %0d given twice", message.hdr.tag));
      end
      read_tag_owner[message.hdr.tag] = int'(index);
    end else begin
      if (int'(message.hdr.tag) >= NumWriteTags) begin
        fail($sformatf("write tag %0d out of range", message.hdr.tag));
      end else begin
        if (write_tag_owner[message.hdr.tag] >= 0) begin
          fail($sformatf("write tag %0d given twice", message.hdr.tag));
        end
        write_tag_owner[message.hdr.tag] = int'(index);
      end
      blocks_waiting[requests[index].block]--;
    end
    requests[index].taken = 1'b1;
    requests[index].tag   = int'(message.hdr.tag);
    awaiting.push_back(index);
    due[index] = cycle + 4 + $urandom_range(max_latency);
  endtask

  // ---------------------------------------------------------------------
  // Link flush
  // ---------------------------------------------------------------------

  task automatic model_flush();
    // Granted messages not yet taken are dropped by the tracker
    while (granted.size() != 0) begin
      int unsigned index;
      index = granted.pop_front();
      requests[index].dropped = 1'b1;
    end
    if (sending) begin
      requests[sending_request].rsp_state = RspCut;
      sending = 1'b0;
    end
    awaiting.delete();

    // Room that no response will use any more is taken as free from now on
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned id = 0; id < NumIds; id++) begin
        for (int unsigned position = 0; position < read_queue[port][id].size(); position++) begin
          int unsigned index;
          int unsigned unsent;
          index  = read_queue[port][id][position];
          unsent = int'(requests[index].lines_m1) + 1 - requests[index].lines_sent;
          if (!requests[index].stream) begin
            shared_unarrived -= unsent;
            shared_unarrived_port[port] -= unsent;
          end else if (requests[index].rsp_state == RspNone && !requests[index].room_released) begin
            stream_committed[port] -= unsent;
            requests[index].room_released = 1'b1;
          end
        end
        for (int unsigned position = 0; position < atomic_queue[port][id].size(); position++) begin
          int unsigned index;
          index = atomic_queue[port][id][position];
          if (requests[index].store && requests[index].lines_sent == 0 &&
              !requests[index].room_released) begin
            stream_committed[port]--;
            requests[index].room_released = 1'b1;
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Drivers: inputs change at the falling edge
  // ---------------------------------------------------------------------

  task automatic drive_heads();
    rq_head_t candidate;
    logic chosen;
    int unsigned chosen_class;
    int unsigned chosen_dir;
    int unsigned start;
    logic keep_port;

    // The heads shown now were offered in the cycle before
    grant = '0;
    head  = head_after_grant;
    ret_head = ret_after_grant;
    #1;
    ready = last_grant.valid ? ready_levels[1] : ready_levels[0];

    // Status checks on every valid head
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      for (int unsigned dir = 0; dir < 2; dir++) begin
        head_status[cls][dir] = corrected_status(head[cls][dir], dir, head_fit[cls][dir], 1'b0);
        if (head[cls][dir].valid) begin
          check_status(head[cls][dir], dir, head_status[cls][dir], 1'b0);
          if (write_cap_exact && dir == 1 && head[cls][dir].port == write_cap_port) begin
            check_write_cap_exact(head[cls][dir], head_fit[cls][dir], "class head");
          end
        end
      end
    end
    check_shown();
    check_port_room();

    // The returned head, whose flags must be those of the same head in the mirror class
    ret_status = corrected_status(ret_head.head, (ret_head.dir == DirRead) ? 0 : 1, ret_fit, 1'b1);
    if (ret_head.head.valid) begin
      check_status(ret_head.head, (ret_head.dir == DirRead) ? 0 : 1, ret_status, 1'b1);
      if (ret_enable && (head[MirrorClass][ret_head.dir] != ret_head.head ||
                         ret_fit != head_fit[MirrorClass][ret_head.dir])) begin
        fail($sformatf("returned head flags %h, the same head as a class head %h", ret_fit,
                       head_fit[MirrorClass][ret_head.dir]));
      end
      if (write_cap_exact && ret_head.dir == DirWrite && ret_head.head.port == write_cap_port) begin
        check_write_cap_exact(ret_head.head, ret_fit, "returned head");
      end
    end else if (ret_fit != '0) begin
      fail($sformatf("flags %h with no returned head", ret_fit));
    end

    if (forced_valid && !forced_granted) begin
      logic forced_shown;
      chosen_class = 0;
      chosen_dir = (forced_dir == DirRead) ? 0 : 1;
      forced_shown = 1'b0;
      for (int unsigned cls = 0; cls < NumClasses; cls++) begin
        rq_head_t shown;
        shown = head[cls][chosen_dir];
        if (shown.valid && shown.port == forced_port && int'(shown.id) == forced_id &&
            shown.lines_m1 == forced_lines_m1 && shown.atomic == forced_atomic) begin
          chosen_class = cls;
          forced_shown = 1'b1;
        end
      end
      // The forced head shows a cycle after it is first offered
      if (!forced_shown) begin
        offer_heads();
        return;
      end
      if (forced_expect_blocked && head_status[chosen_class][chosen_dir].room_ok) begin
        fail("forced head has room although the response buffer is full");
      end
      if (!forced_expect_blocked && link_active && ready &&
          head_status[chosen_class][chosen_dir].tag_ok &&
          head_status[chosen_class][chosen_dir].room_ok) begin
        grant.valid = 1'b1;
        grant.cls   = class_t'(chosen_class);
        grant.dir   = forced_dir;
        grant.stream = forced_dir == DirRead ? !head_status[chosen_class][chosen_dir].shared_room :
            head[chosen_class][chosen_dir].atomic;
        record_grant(head[chosen_class][chosen_dir], chosen_dir,
                     head_status[chosen_class][chosen_dir]);
        forced_granted = 1'b1;
      end
      offer_heads();
      return;
    end

    // A deferral needs neither the link nor the tracker, and the tracker must ignore it
    if (generate_random && defer_percent != 0 && $urandom_range(99) < defer_percent) begin
      start = $urandom_range(2 * NumClasses - 1);
      for (int unsigned step = 0; step < 2 * NumClasses && !grant.valid; step++) begin
        int unsigned slot;
        slot = (start + step) % (2 * NumClasses);
        if (head[slot/2][slot%2].valid && !(ret_enable && slot / 2 == MirrorClass)) begin
          grant.valid = 1'b1;
          grant.kind = GrantDefer;
          grant.cls = class_t'(slot / 2);
          grant.dir = dir_e'(slot % 2);
          deferrals++;
        end
      end
      offer_heads();
      return;
    end

    if (!generate_random || !link_active || !ready || $urandom_range(99) >= grant_percent) begin
      offer_heads();
      return;
    end

    if (ret_head.head.valid && ret_status.tag_ok && ret_status.room_ok &&
        ingress_allows(ret_head.head, (ret_head.dir == DirRead) ? 0 : 1) &&
        $urandom_range(99) < ret_grant_percent) begin
      rq_head_t returned;
      returned = ret_head.head;
      if (ret_head.dir == DirRead ? ret_status.shared_room &&
          shared_unarrived_port[returned.port] + int'(returned.lines_m1) + 1 >
          cap_history[0][returned.port] :
          write_held[returned.port] + 1 > write_cap_history[0][returned.port]) begin
        returns_over_cap++;
      end
      grant.valid = 1'b1;
      grant.kind = GrantReturn;
      grant.cls = ret_head.cls;
      grant.dir = ret_head.dir;
      grant.stream = ret_head.dir == DirRead ? !ret_status.shared_room : returned.atomic;
      record_grant(returned, (ret_head.dir == DirRead) ? 0 : 1, ret_status);
      return_grants++;
      offer_heads();
      return;
    end

    // The first pass may keep to the port of the last grant, so that loads of the returned
    // register meet class grants of their port
    chosen = 1'b0;
    start  = $urandom_range(2 * NumClasses - 1);
    keep_port = last_grant.valid && $urandom_range(99) < same_port_percent;
    for (int unsigned step = 0; step < 4 * NumClasses && !chosen; step++) begin
      int unsigned slot;
      slot = (start + step) % (2 * NumClasses);
      chosen_class = slot / 2;
      chosen_dir = slot % 2;
      candidate = head[chosen_class][chosen_dir];
      if (step < 2 * NumClasses && keep_port && candidate.port != last_grant.port) continue;
      // Heads of the returned head's port and direction wait behind it
      if (candidate.valid && head_status[chosen_class][chosen_dir].tag_ok &&
          head_status[chosen_class][chosen_dir].room_ok &&
          ingress_allows(
              candidate, chosen_dir
          ) && !(ret_enable && chosen_class == MirrorClass) &&
          !(ret_head.head.valid && candidate.port == ret_head.head.port &&
            chosen_dir == int'(ret_head.dir))) begin
        chosen = 1'b1;
      end
    end
    if (chosen) begin
      grant.valid = 1'b1;
      grant.cls   = class_t'(chosen_class);
      grant.dir   = (chosen_dir == 0) ? DirRead : DirWrite;
      grant.stream = (chosen_dir == 0) ? !head_status[chosen_class][chosen_dir].shared_room :
          candidate.atomic;
      record_grant(candidate, chosen_dir, head_status[chosen_class][chosen_dir]);
    end
    offer_heads();
  endtask

  // Heads of the next cycle: each list offers one if it is kept and another if it is granted
  task automatic offer_heads();
    int unsigned forced_class;
    last_grant_t previous;
    previous = last_grant;
    last_grant.valid = grant_sends(grant);
    if (last_grant.valid) begin
      rq_head_t granted_head;
      last_grant.returned = grant.kind == GrantReturn;
      granted_head = (grant.kind == GrantReturn) ? ret_head.head : head[grant.cls][grant.dir];
      last_grant.dir = grant.dir;
      last_grant.stream = grant.stream;
      last_grant.port = granted_head.port;
      last_grant.id = granted_head.id;
      last_grant.lines = (grant.dir == DirRead) ? int'(granted_head.lines_m1) + 1 : 1;
    end
    head_if_kept = '0;
    head_if_popped = '0;
    if (forced_valid && !forced_granted) begin
      forced_class = $urandom_range(NumClasses - 1);
      for (int unsigned side = 0; side < 2; side++) begin
        rq_head_t forced_head;
        forced_head = '0;
        forced_head.valid = 1'b1;
        forced_head.port = forced_port;
        forced_head.id = axi_id_t'(forced_id);
        forced_head.lines_m1 = forced_lines_m1;
        forced_head.atomic = forced_atomic;
        if (side == 0) head_if_kept[forced_class][(forced_dir == DirRead) ? 0 : 1] = forced_head;
        else head_if_popped[forced_class][(forced_dir == DirRead) ? 0 : 1] = forced_head;
      end
    end else if (generate_random) begin
      for (int unsigned cls = 0; cls < NumClasses; cls++) begin
        for (int unsigned dir = 0; dir < 2; dir++) begin
          if (ret_enable && cls == MirrorClass) continue;
          if (dir == 0 ? read_heads : $urandom_range(99) < write_percent) begin
            head_if_kept[cls][dir] = random_head(dir);
          end
          if (dir == 0 ? read_heads : $urandom_range(99) < write_percent) begin
            head_if_popped[cls][dir] = random_head(dir);
          end
        end
      end
    end

    // The returned register keeps its head until the head is granted, and is loaded only when
    // empty
    ret_if_kept = '0;
    if (ret_head.head.valid) begin
      ret_if_kept = ret_head;
    end else if (ret_enable && generate_random && $urandom_range(99) < ret_load_percent) begin
      ret_if_kept = load_candidate(previous);
      if (ret_if_kept.head.valid) begin
        ret_loads++;
        ret_load_cap = cap_history[1][ret_if_kept.head.port];
        ret_load_write_cap = write_cap_history[1][ret_if_kept.head.port];
      end
    end
    ret_after_grant = (grant.valid && grant.kind == GrantReturn) ? '0 : ret_if_kept;
    offer_mirror();

    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      for (int unsigned dir = 0; dir < 2; dir++) begin
        head_after_grant[cls][dir] = (grant.valid && grant.kind != GrantReturn &&
                                      grant.cls == class_t'(cls) && grant.dir == dir_e'(dir)) ?
            head_if_popped[cls][dir] : head_if_kept[cls][dir];
      end
    end
  endtask

  task automatic offer_mirror();
    if (ret_enable) begin
      head_if_kept[MirrorClass] = '0;
      head_if_popped[MirrorClass] = '0;
      if (ret_after_grant.head.valid) begin
        head_if_kept[MirrorClass][ret_after_grant.dir] = ret_after_grant.head;
        head_if_popped[MirrorClass][ret_after_grant.dir] = ret_after_grant.head;
      end
    end
  endtask

  // A front of a port list is loaded only when it fits the port room, less what the grants of
  // this cycle and the one before took from the port, which the room does not show yet. A
  // front from a peer list often has the port of the class grants just before it, so with
  // same_port_percent we take the port and direction of the latest grant.
  function automatic rq_ret_head_t load_candidate(last_grant_t previous);
    rq_ret_head_t loaded;
    int unsigned dir;
    int unsigned shared_taken;
    int unsigned stream_taken;
    int unsigned write_taken;
    last_grant_t late[2];
    last_grant_t follow;
    port_room_t room_port;
    logic fits;
    dir = (read_heads && $urandom_range(1) == 0) ? 0 : 1;
    follow = last_grant.valid ? last_grant : previous;
    if (follow.valid && $urandom_range(99) < same_port_percent) begin
      dir = (follow.dir == DirRead) ? 0 : 1;
    end else begin
      follow.valid = 1'b0;
    end
    loaded = '0;
    loaded.head = random_head(dir);
    loaded.head.valid = 1'b1;
    if (follow.valid) begin
      loaded.head.port = follow.port;
    end
    loaded.cls = class_t'($urandom_range(NumClasses - 1));
    loaded.dir = dir_e'(dir);
    shared_taken = 0;
    stream_taken = 0;
    write_taken = 0;
    late[0] = previous;
    late[1] = last_grant;
    for (int unsigned stage = 0; stage < 2; stage++) begin
      if (late[stage].valid && late[stage].port == loaded.head.port) begin
        if (late[stage].stream) begin
          stream_taken += late[stage].lines;
        end else if (late[stage].dir == DirRead) begin
          shared_taken += late[stage].lines;
        end
        if (late[stage].dir == DirWrite) begin
          write_taken++;
        end
      end
    end
    room_port = port_room[loaded.head.port];
    if (dir == 0) begin
      fits = int'(loaded.head.lines_m1) + 1 + shared_taken <= int'(room_port.cap_lines);
    end else begin
      fits = room_port.write_tag && write_taken == 0 &&
          (!loaded.head.atomic || stream_taken + 1 <= int'(room_port.stream_lines));
    end
    if (fits && previous.valid && !previous.returned && previous.port == loaded.head.port &&
        last_grant.valid && !last_grant.returned && last_grant.port == loaded.head.port) begin
      loads_after_port_grants++;
    end
    return fits ? loaded : '0;
  endfunction

  task automatic drive_pop();
    pop_valid = pop_pipe_valid[PopLatency-1];
    pop = '0;
    if (pop_valid) begin
      int unsigned index;
      index = pop_pipe[PopLatency-1];
      pop.entry = rq_entry_t'($urandom());
      pop.block = requests[index].block;
      pop.port = requests[index].port;
      pop.peer = requests[index].peer;
      pop.req = requests[index].req;
      pop.sparse = requests[index].sparse;
    end
  endtask

  task automatic drive_responses();
    rsp_hdr_valid = 1'b0;
    rsp_hdr = '0;
    rsp_line_valid = 1'b0;
    rsp_line = '0;
    if (!link_active || link_flush) begin
      return;
    end

    if (sending) begin
      if (lines_back_to_back || $urandom_range(3) != 0) begin
        int unsigned index;
        index = sending_request;
        rsp_line_valid = 1'b1;
        rsp_line.data = requests[index].data[sending_line];
        rsp_line.last = sending_line == int'(requests[index].lines_m1);
        requests[index].lines_sent++;
        if (requests[index].dir == DirRead && !requests[index].stream) begin
          shared_unarrived--;
          shared_unarrived_port[requests[index].port]--;
        end
        if (requests[index].atomic && requests[index].store) begin
          stream_committed[requests[index].port]--;
        end
        sending_line++;
        if (rsp_line.last) begin
          requests[index].rsp_state = RspFull;
          sending = 1'b0;
        end
      end
      return;
    end

    if (hold_responses || awaiting.size() == 0) begin
      return;
    end
    if (!lines_back_to_back && $urandom_range(3) == 0) begin
      return;
    end
    begin
      int unsigned pick;
      int unsigned index;
      logic found;
      found = 1'b0;
      pick  = $urandom_range(awaiting.size() - 1);
      for (int unsigned step = 0; step < awaiting.size() && !found; step++) begin
        int unsigned position;
        position = respond_random ? (pick + step) % awaiting.size() : awaiting.size() - 1 - step;
        if (due[awaiting[position]] <= cycle || !respond_random) begin
          found = 1'b1;
          pick  = position;
        end
      end
      if (!found) begin
        return;
      end
      index = awaiting[pick];
      awaiting.delete(pick);

      rsp_hdr_valid = 1'b1;
      rsp_hdr.tag = tag_t'(requests[index].tag);
      rsp_hdr.cls = requests[index].cls;
      rsp_hdr.cmark = ($urandom_range(99) < mark_percent);
      rsp_hdr.src_node = node_t'($urandom());
      rsp_hdr.resp = RespOkay;
      requests[index].resp = RespOkay;
      if ($urandom_range(99) < poison_percent) begin
        rsp_hdr.poison = 1'b1;
        rsp_hdr.resp = $urandom_range(1) ? RespDecerr : RespSlverr;
        requests[index].resp = rsp_hdr.resp;
      end
      headers_sent++;
      if (requests[index].dir == DirRead) begin
        rsp_hdr.op = MsgReadRsp;
        rsp_hdr.lines_m1 = requests[index].lines_m1;
      end else if (requests[index].atomic) begin
        rsp_hdr.op = MsgAtomicRsp;
      end else begin
        rsp_hdr.op = MsgWriteRsp;
        requests[index].rsp_state = RspFull;
      end
      rsp_expected.push_back('{cls: requests[index].cls, peer: requests[index].peer,
                               mark: rsp_hdr.cmark, op: rsp_hdr.op, cycle: cycle});
      if (rsp_hdr.op != MsgWriteRsp) begin
        requests[index].rsp_state = RspCut;
        for (int unsigned line = 0; line < LinesPerBlock; line++) begin
          requests[index].data[line] = random_line();
        end
        sending = 1'b1;
        sending_request = index;
        sending_line = 0;
      end
    end
  endtask

  task automatic drive_readies();
    for (int unsigned port = 0; port < NumPorts; port++) begin
      rd_line_ready[port] = ($urandom_range(99) < ready_percent[port]);
      wr_done_ready[port] = ($urandom_range(99) < done_ready_percent);
    end
    if (force_ready_valid) begin
      rd_line_ready = force_ready;
    end
    if (force_done_ready_valid) begin
      wr_done_ready = force_done_ready;
    end
    req_msg_ready = ($urandom_range(99) < msg_ready_percent);
    // After a flush the returned blocks are held back for a while, so the dropped messages
    // are still queued when the flushed tags are marked
    if (flush_free_hold != 0) begin
      flush_free_hold--;
      flush_free_ready = 1'b0;
    end else begin
      flush_free_ready = ($urandom_range(1) == 0);
    end
  endtask

  // ---------------------------------------------------------------------
  // Monitors: handshakes are taken at the rising edge
  // ---------------------------------------------------------------------

  task automatic sample ();
    // Responses taken at the last edge, which the tracker shows registered at this one
    if (port_take !== take_expected) begin
      fail($sformatf("port take flags %b, expected %b", port_take, take_expected));
    end
    take_expected = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (rd_line_valid[port] && rd_line_ready[port]) begin
        take_expected[2*port+(rd_line[port].atomic ? 1 : 0)] = 1'b1;
      end
      if (wr_done_valid[port] && wr_done_ready[port]) begin
        take_expected[2*port+1] = 1'b1;
      end
    end
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (rd_line_valid[port] && rd_line_ready[port]) begin
        check_line(port, rd_line[port]);
      end
      if (wr_done_valid[port] && wr_done_ready[port]) begin
        check_done(port, wr_done[port]);
        dones_handed_port[port]++;
      end
    end
    if (req_msg_valid && req_msg_ready) begin
      check_request_message(req_msg);
    end
    if (flush_free_valid && flush_free_ready) begin
      if (blocks_waiting[flush_free_block] == 0) begin
        fail($sformatf("block %0d freed but no flushed write holds it", flush_free_block));
      end else begin
        blocks_waiting[flush_free_block]--;
      end
    end
    if (rsp_credit) begin
      credits_returned++;
    end
    if (int'(rsp_free) + (headers_sent - credits_returned) < RspHdrEntries - 2) begin
      fail("response header credits lost");
    end

    // Credits never over-counted
    // Any cycle can be the one of the packer's free-space sample, so we keep the largest sample
    // rebased to the counts before its cycle. No slack is allowed here.
    begin
      int rebased;
      rebased = int'(rsp_free) - int'(credits_returned - rsp_credit) +
          int'(headers_sent - rsp_hdr_valid);
      if (!sample_seen || rebased > sample_peak) begin
        sample_peak = rebased;
      end
      sample_seen = 1'b1;
      if (sample_peak + int'(credits_returned) - int'(headers_sent) > RspHdrEntries) begin
        fail($sformatf("response header credits over-counted by %0d",
                       sample_peak + int'(credits_returned) - int'(headers_sent) - RspHdrEntries));
      end
    end
    // Class, peer and mark of every response, two cycles after its header
    if (rsp_valid) begin
      if (rsp_expected.size() == 0) begin
        fail("response event with no response header");
      end else begin
        rsp_event_t expected;
        int unsigned kind;
        expected = rsp_expected.pop_front();
        if (cycle != expected.cycle + 2) begin
          fail($sformatf("response event %0d cycles after its header, expected 2",
                         cycle - expected.cycle));
        end
        if (rsp_cls != expected.cls || rsp_peer != expected.peer || rsp_mark != expected.mark) begin
          fail($sformatf("%s response event: class %0d peer %0d mark %0d, expected %0d %0d %0d",
                         expected.op.name(), rsp_cls, rsp_peer, rsp_mark, expected.cls,
                         expected.peer, expected.mark));
        end
        kind = (expected.op == MsgReadRsp) ? 0 : (expected.op == MsgWriteRsp) ? 1 : 2;
        rsp_checked[kind][expected.mark]++;
      end
    end

    for (int unsigned stage = PopLatency - 1; stage > 0; stage--) begin
      pop_pipe[stage] = pop_pipe[stage-1];
      pop_pipe_valid[stage] = pop_pipe_valid[stage-1];
    end
    pop_pipe_valid[0] = grant_sends(grant);
    pop_pipe[0] = request_count - 1;
  endtask

  // One cycle of the whole environment
  // The drivers and monitors run in their own processes, so that the scenarios only wait for
  // clock cycles. This keeps the simulator from copying the whole environment into every
  // place that waits.
  always @(negedge clk) begin
    for (int unsigned stage = CapHistory - 1; stage > 0; stage--) begin
      cap_history[stage] = cap_history[stage-1];
      write_cap_history[stage] = write_cap_history[stage-1];
    end
    for (int unsigned port = 0; port < NumPorts; port++) begin
      cap_history[0][port] = int'(cfg.port_cap[port]);
      write_cap_history[0][port] = int'(cfg.port_write_tags[port]);
    end
    if (running) begin
      link_flush = 1'b0;
      if (flush_request) begin
        flush_request = 1'b0;
        link_flush = 1'b1;
        link_active = 1'b0;
        flush_free_hold = 12;
        model_flush();
      end
      drive_readies();
      drive_pop();
      drive_responses();
      // The returned head stays in its register over a flush
      if (link_flush) begin
        grant = '0;
        head = head_after_grant;
        ret_head = ret_after_grant;
        head_if_kept = '0;
        head_if_popped = '0;
        ret_if_kept = ret_head;
        offer_mirror();
        head_after_grant = head_if_kept;
        last_grant.valid = 1'b0;
      end else begin
        drive_heads();
      end
    end
  end

  always @(posedge clk) begin
    if (running) begin
      sample ();
      cycle++;
    end
  end

  // Every cycle in which port 0 is ready and lines or completions are still waiting must hand one
  always @(posedge clk) begin
    logic ready;
    logic valid;
    ready = (rate_dir == DirRead) ? rd_line_ready[0] : wr_done_ready[0];
    valid = (rate_dir == DirRead) ? rd_line_valid[0] : wr_done_valid[0];
    if (running && rate_check && rate_left != 0 && ready) begin
      if (valid) begin
        rate_left--;
      end else begin
        rate_bubbles++;
      end
    end
  end

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // ---------------------------------------------------------------------
  // Link flush
  // ---------------------------------------------------------------------

  // The packer stalls for a few cycles first, so the flush finds messages queued
  task automatic flush_link(int unsigned down_cycles);
    int unsigned ready_percent_saved;
    ready_percent_saved = msg_ready_percent;
    msg_ready_percent   = 0;
    repeat (8) step();
    msg_ready_percent = ready_percent_saved;
    flush_request = 1'b1;
    step();
    repeat (down_cycles) step();
    link_active = 1'b1;
  endtask

  // ---------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------

  function automatic logic all_complete();
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned id = 0; id < NumIds; id++) begin
        if (count_outstanding(port_t'(port), id) != 0) begin
          return 1'b0;
        end
      end
    end
    for (int unsigned block = 0; block < RqBlocks; block++) begin
      if (blocks_waiting[block] != 0) begin
        return 1'b0;
      end
    end
    return granted.size() == 0 && !sending;
  endfunction

  task automatic drain(int unsigned limit);
    int unsigned waited;
    generate_random = 1'b0;
    hold_responses = 1'b0;
    force_ready_valid = 1'b0;
    force_done_ready_valid = 1'b0;
    waited = 0;
    while (!all_complete() && waited < limit) begin
      step();
      waited++;
    end
    if (!all_complete()) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        for (int unsigned id = 0; id < NumIds; id++) begin
          if (count_outstanding(port_t'(port), id) != 0) begin
            $display("port %0d ID %0d: %0d reads, %0d writes, %0d atomics outstanding", port, id,
                     read_queue[port][id].size(), write_queue[port][id].size(),
                     atomic_queue[port][id].size());
          end
        end
      end
      fail($sformatf("%0d cycles after the last grant, requests are still outstanding", limit));
      $display("TEST FAILED");
      $finish;
    end
  endtask

  task automatic grant_forced(dir_e dir, port_t port, int unsigned id, line_index_t lines_m1);
    forced_valid = 1'b1;
    forced_dir = dir;
    forced_port = port;
    forced_id = id;
    forced_lines_m1 = lines_m1;
    forced_atomic = 1'b0;
    forced_granted = 1'b0;
    forced_expect_blocked = 1'b0;
    while (!forced_granted) begin
      step();
    end
    forced_valid = 1'b0;
  endtask

  // Random traffic with random latency, backpressure and link flushes
  task automatic run_random(int unsigned cycles, int unsigned flushes);
    int unsigned flush_gap;
    flush_gap = (flushes == 0) ? cycles + 1 : cycles / (flushes + 1);
    generate_random = 1'b1;
    for (int unsigned count = 1; count <= cycles; count++) begin
      step();
      if (count % flush_gap == 0) begin
        flush_link(20 + $urandom_range(40));
      end
    end
    drain(20000);
  endtask

  // Reset in mid-traffic. Nothing may leave the tracker or be taken while it is in reset or
  // in the first cycle after it, and traffic must then run again from a clean state.
  task automatic model_reset();
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned id = 0; id < NumIds; id++) begin
        read_queue[port][id].delete();
        write_queue[port][id].delete();
        atomic_queue[port][id].delete();
      end
      stream_committed[port] = 0;
      shared_unarrived_port[port] = 0;
      write_held[port] = 0;
      open_piece[port] = -1;
    end
    for (int unsigned tag = 0; tag < NumReadTags; tag++) read_tag_owner[tag] = -1;
    for (int unsigned tag = 0; tag < NumWriteTags; tag++) write_tag_owner[tag] = -1;
    for (int unsigned block = 0; block < RqBlocks; block++) blocks_waiting[block] = 0;
    for (int unsigned stage = 0; stage < PopLatency; stage++) pop_pipe_valid[stage] = 1'b0;
    ret_head = '0;
    ret_if_kept = '0;
    ret_after_grant = '0;
    granted.delete();
    awaiting.delete();
    rsp_expected.delete();
    sending = 1'b0;
    reads_outstanding = 0;
    writes_outstanding = 0;
    shared_unarrived = 0;
    headers_sent = 0;
    credits_returned = 0;
    sample_seen = 1'b0;
  endtask

  task automatic reset_in_traffic();
    running = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    grant = '0;
    head = '0;
    head_if_kept = '0;
    head_if_popped = '0;
    head_after_grant = '0;
    ret_head = '0;
    ret_if_kept = '0;
    ret_after_grant = '0;
    last_grant.valid = 1'b0;
    pop_valid = 1'b0;
    rsp_hdr_valid = 1'b0;
    rsp_line_valid = 1'b0;
    rd_line_ready = '1;
    wr_done_ready = '1;
    req_msg_ready = 1'b1;
    flush_free_ready = 1'b1;
    repeat (3) begin
      @(posedge clk);
      if (ready_levels != '0 || rd_line_valid != '0 || wr_done_valid != '0 || req_msg_valid ||
          flush_free_valid || rsp_credit || rsp_valid) begin
        fail("tracker offers or takes a transfer in reset");
      end
    end
    model_reset();

    // First cycle after reset: a grant is offered and must not be taken
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    if (ready_levels != '0) begin
      fail("tracker ready in the first cycle after reset");
    end
    @(posedge clk);
    #1;
    if (ready_levels != 2'b11) begin
      fail("tracker not ready in the second cycle after reset");
    end
    take_expected = '0;
    running = 1'b1;
  endtask

  task automatic run_reset(int unsigned cycles, int unsigned flushes);
    generate_random = 1'b1;
    repeat (cycles / 2) step();
    reset_in_traffic();
    run_random(cycles / 2, flushes);
  endtask

  // Three reads of one ID granted back to back, answered youngest first
  task automatic run_back_to_back();
    generate_random = 1'b0;
    respond_random  = 1'b0;
    hold_responses  = 1'b1;
    for (int unsigned round = 0; round < 20; round++) begin
      for (int unsigned count = 0; count < 3; count++) begin
        grant_forced(DirRead, port_t'(round % NumPorts), 3, line_index_t'(round % LinesPerBlock));
      end
      repeat (8) step();
      hold_responses = 1'b0;
      drain(2000);
      hold_responses = 1'b1;
    end
    respond_random = 1'b1;
  endtask

  // The tail of an ID retires in the cycle that a new read of that ID is linked, and one cycle
  // before and after
  task automatic arm_read(port_t port, int unsigned id);
    forced_valid = 1'b1;
    forced_dir = DirRead;
    forced_port = port;
    forced_id = id;
    forced_lines_m1 = '0;
    forced_atomic = 1'b0;
    forced_granted = 1'b0;
    forced_expect_blocked = 1'b0;
  endtask

  task automatic run_retire_link();
    int unsigned first;
    generate_random = 1'b0;
    for (int unsigned round = 0; round < 30; round++) begin
      repeat (3) step();
      force_ready_valid = 1'b1;
      force_ready = '0;
      grant_forced(DirRead, 0, 5, '0);
      first = request_count - 1;
      while (!(requests[first].rsp_state == RspFull && rd_line_valid[0])) begin
        step();
      end

      // An armed read is granted one cycle after it is offered
      case (round % 3)
        0: begin
          arm_read(0, 5);
          step();
          force_ready = 4'b0001;
          step();
        end
        1: begin
          arm_read(0, 5);
          step();
          step();
          forced_valid = 1'b0;
          force_ready  = 4'b0001;
          step();
        end
        default: begin
          arm_read(0, 5);
          force_ready = 4'b0001;
          step();
          force_ready = '0;
          step();
        end
      endcase
      if (!forced_granted) begin
        fail("directed read was not granted");
      end
      forced_valid = 1'b0;
      force_ready_valid = 1'b0;
      drain(2000);
    end
  endtask

  // A non-oldest read waits for a full response buffer while the oldest read streams
  task automatic run_full_buffer();
    int unsigned oldest;
    int unsigned handed;
    int unsigned idle;
    int unsigned first;
    int unsigned filled;
    generate_random = 1'b0;
    first = request_count;
    cfg.port_cap[1] = (RspBufLineWidth + 1)'(RspBufLines);

    // Fill the response buffer from port 1, whose R channel stays stalled, until reads of
    // port 1 find no more room
    force_ready_valid = 1'b1;
    force_ready = 4'b1101;
    forced_valid = 1'b1;
    forced_dir = DirRead;
    forced_port = 1;
    forced_id = 0;
    forced_atomic = 1'b0;
    forced_expect_blocked = 1'b0;
    for (int unsigned phase = 0; phase < 2; phase++) begin
      forced_lines_m1 = (phase == 0) ? line_index_t'(LinesPerBlock - 1) : '0;
      idle = 0;
      while (idle < 300) begin
        forced_granted = 1'b0;
        step();
        idle = forced_granted ? 0 : idle + 1;
      end
    end
    forced_valid = 1'b0;

    // The one-line reads must take the last free line too
    filled = 0;
    for (int unsigned index = first; index < request_count; index++) begin
      if (requests[index].port == 1 && requests[index].dir == DirRead && !requests[index].stream) begin
        filled += int'(requests[index].lines_m1) + 1;
      end
    end
    if (filled != RspBufLines) begin
      fail($sformatf("port 1 filled %0d of the %0d buffer lines", filled, RspBufLines));
    end

    // A full buffer takes one cycle per line to arrive, longer than the idle time above
    for (int unsigned count = 0; count < 2 * RspBufLines && shared_unarrived != 0; count++) begin
      step();
    end
    if (shared_unarrived != 0) begin
      fail("responses of the fill reads did not all arrive");
    end

    // The oldest read of port 0 ID 2 streams, the next one finds no room
    hold_responses = 1'b1;
    grant_forced(DirRead, 0, 2, line_index_t'(LinesPerBlock - 1));
    oldest = request_count - 1;
    if (!requests[oldest].stream) begin
      fail("oldest read did not get the streaming buffer");
    end
    forced_valid = 1'b1;
    forced_dir = DirRead;
    forced_port = 0;
    forced_id = 2;
    forced_lines_m1 = '0;
    forced_atomic = 1'b0;
    forced_granted = 1'b0;
    forced_expect_blocked = 1'b1;
    handed = lines_handed_port[0];
    repeat (50) step();
    hold_responses = 1'b0;
    for (int unsigned count = 0; count < 2000 && read_queue[0][2].size() != 0; count++) begin
      step();
    end
    forced_valid = 1'b0;
    forced_expect_blocked = 1'b0;
    if (read_queue[0][2].size() != 0) begin
      fail("oldest read did not stream while the next read waited for room");
    end
    if (lines_handed_port[0] - handed != LinesPerBlock) begin
      fail("streamed lines missing");
    end

    // Room comes back once port 1 drains
    force_ready_valid = 1'b0;
    grant_forced(DirRead, 0, 2, '0);
    drain(20000);
    cfg.port_cap[1] = (RspBufLineWidth + 1)'(RspBufLines / 2);
  endtask

  // Port 0 hands the waiting lines (reads) or write completions (writes) with its ready high
  // throughout or on alternate cycles, and every ready cycle must carry one
  task automatic measure_rate(dir_e dir, int unsigned waiting, logic alternate, string what);
    rate_dir = dir;
    rate_left = waiting;
    rate_bubbles = 0;
    rate_check = 1'b1;
    for (int unsigned count = 0; count < 1000 && rate_left != 0; count++) begin
      logic [NumPorts-1:0] ready;
      ready = (!alternate || count % 2 == 0) ? NumPorts'(1) : '0;
      if (dir == DirRead) begin
        force_ready = ready;
      end else begin
        force_done_ready = ready;
      end
      step();
    end
    rate_check = 1'b0;
    if (rate_left != 0) begin
      fail($sformatf("%0d %s not handed", rate_left, what));
    end
    if (rate_bubbles != 0) begin
      fail($sformatf("port 0 ready with %s waiting but none handed in %0d cycles", what,
                     rate_bubbles));
    end
  endtask

  // Port 0 collects 16 streamed reads of four lines with RREADY low, then must hand one line
  // per ready cycle, with RREADY high throughout and then on alternate cycles
  task automatic run_line_rate();
    int unsigned first;
    generate_random = 1'b0;
    for (int unsigned round = 0; round < 4; round++) begin
      force_ready_valid = 1'b1;
      force_ready = '0;
      first = request_count;
      for (int unsigned id = 0; id < NumIds; id++) begin
        grant_forced(DirRead, 0, id, line_index_t'(LinesPerBlock - 1));
        if (!requests[request_count-1].stream) begin
          fail($sformatf("read of ID %0d did not stream", id));
        end
      end
      wait_responses(first, 1'b1);
      repeat (8) step();

      measure_rate(DirRead, NumIds * LinesPerBlock, round % 2 != 0, "lines");
      force_ready_valid = 1'b0;
      drain(2000);
    end
  endtask

  // Waits up to 4,000 cycles until every request from first on has its whole response. The line
  // rate test waits quiet and leaves a time-out to its rate check.
  task automatic wait_responses(int unsigned first, logic quiet = 1'b0);
    for (int unsigned count = 0; count < 4000; count++) begin
      logic arrived;
      arrived = !sending && granted.size() == 0;
      for (int unsigned index = first; index < request_count; index++) begin
        arrived &= requests[index].rsp_state == RspFull;
      end
      if (arrived) return;
      step();
    end
    if (!quiet) begin
      fail("responses did not all arrive");
    end
  endtask

  // A chain of reads of one ID on port 0 collects its responses with RREADY low. The oldest
  // streams and the others wait in the shared buffer. From the first line of the second read
  // on, every ready cycle must hand a line: one-line reads, four-line reads and a mix, each
  // with RREADY high throughout and then on alternate cycles.
  task automatic run_chain_rate();
    int unsigned first;
    int unsigned reserved_lines;
    generate_random = 1'b0;
    for (int unsigned round = 0; round < 6; round++) begin
      // The retirement of the round before reaches the oldest-of-ID status two cycles late
      repeat (4) step();
      force_ready_valid = 1'b1;
      force_ready = '0;
      hold_responses = 1'b1;
      first = request_count;
      reserved_lines = 0;
      for (int unsigned count = 0; count < 24; count++) begin
        line_index_t lines_m1;
        case (round / 2)
          0: lines_m1 = '0;
          1: lines_m1 = line_index_t'(LinesPerBlock - 1);
          default: lines_m1 = line_index_t'($urandom_range(LinesPerBlock - 1));
        endcase
        grant_forced(DirRead, 0, 7, lines_m1);
        if (requests[request_count-1].stream != (count == 0)) begin
          fail($sformatf("read %0d of the chain: stream flag %0d", count,
                         requests[request_count-1].stream));
        end
        if (count != 0) begin
          reserved_lines += int'(lines_m1) + 1;
        end
      end
      hold_responses = 1'b0;
      wait_responses(first);
      repeat (8) step();

      force_ready = 4'b0001;
      for (int unsigned count = 0; count < 200 && requests[first+1].lines_handed == 0; count++) begin
        step();
      end
      if (requests[first+1].lines_handed == 0) begin
        fail("the second read of the chain was never handed out");
      end

      measure_rate(DirRead, reserved_lines - 1, round % 2 != 0, "reserved lines");
      drain(2000);
    end
  endtask

  // Writes of port 0 collect their responses with BREADY low, then every ready cycle must carry
  // a completion: first on one ID, then spread over all IDs, each with BREADY high throughout
  // and then on alternate cycles
  task automatic run_done_rate();
    int unsigned first;
    generate_random = 1'b0;
    for (int unsigned round = 0; round < 4; round++) begin
      force_done_ready_valid = 1'b1;
      force_done_ready = '0;
      hold_responses = 1'b1;
      first = request_count;
      for (int unsigned count = 0; count < 32; count++) begin
        grant_forced(DirWrite, 0, (round < 2) ? 9 : count % NumIds, '0);
      end
      hold_responses = 1'b0;
      wait_responses(first);
      repeat (8) step();

      measure_rate(DirWrite, 32, round % 2 != 0, "write completions");
      drain(2000);
    end
  endtask

  // Random traffic is cut by a link flush, and the first read after it is answered at once,
  // with its lines directly behind the header
  task automatic run_after_flush(int unsigned rounds);
    for (int unsigned round = 0; round < rounds; round++) begin
      generate_random = 1'b1;
      repeat (50 + $urandom_range(50)) step();
      generate_random = 1'b0;
      flush_link(round % 4);
      max_latency = 0;
      lines_back_to_back = 1'b1;
      grant_forced(DirRead, port_t'(round % NumPorts), (round / NumPorts) % id_range,
                   line_index_t'(round % LinesPerBlock));
      drain(20000);
      lines_back_to_back = 1'b0;
      max_latency = 60;
    end
  endtask

  // One port with RREADY held low while the others run
  task automatic run_slow_port(int unsigned cycles);
    int unsigned handed_before[NumPorts];
    for (int unsigned port = 0; port < NumPorts; port++) begin
      handed_before[port] = lines_handed_port[port];
    end
    ready_percent[0] = 0;
    generate_random  = 1'b1;
    repeat (cycles) step();
    for (int unsigned port = 1; port < NumPorts; port++) begin
      if (lines_handed_port[port] - handed_before[port] < cycles / 50) begin
        fail($sformatf("port %0d starved while port 0 was stalled", port));
      end
    end
    ready_percent[0] = 80;
    drain(20000);
  endtask

  // Writes only, with port 0's BREADY held low: port 0 must stop at its write tag cap while the
  // other ports' writes go on, and its cap flags are checked exactly. Then port 1's cap is
  // lowered under its use and raised again, and port 0 is let go.
  task automatic run_write_cap(int unsigned cycles, int unsigned flushes);
    int unsigned dones_before[NumPorts];
    int unsigned port_zero_dones;
    read_heads = 1'b0;
    write_percent = 100;
    for (int unsigned round = 0; round < 3; round++) begin
      drain(20000);
      repeat (8) step();
      for (int unsigned port = 1; port < NumPorts; port++) begin
        cfg.port_write_tags[port] = TagWidth'(12 + $urandom_range(4));
      end
      cfg.port_write_tags[0] = TagWidth'(3 + 4 * round);
      force_done_ready_valid = 1'b1;
      force_done_ready = 4'b1110;
      repeat (3) step();
      write_cap_exact = 1'b1;
      write_cap_port = 0;
      dones_before = dones_handed_port;
      generate_random = 1'b1;
      repeat (400) step();
      if (write_held[0] != int'(cfg.port_write_tags[0])) begin
        fail($sformatf("port 0 holds %0d write tags with BREADY low, cap %0d", write_held[0],
                       cfg.port_write_tags[0]));
      end
      for (int unsigned port = 1; port < NumPorts; port++) begin
        if (dones_handed_port[port] - dones_before[port] < 40) begin
          fail($sformatf("port %0d completed %0d writes while port 0 was stalled", port,
                         dones_handed_port[port] - dones_before[port]));
        end
      end

      cfg.port_write_tags[1] = 1;
      repeat (60) step();
      cfg.port_write_tags[1] = 12;
      repeat (60) step();

      write_cap_exact = 1'b0;
      port_zero_dones = dones_handed_port[0];
      force_done_ready_valid = 1'b0;
      repeat (200) step();
      if (dones_handed_port[0] - port_zero_dones <= int'(cfg.port_write_tags[0])) begin
        fail("port 0 did not go on after its B was taken again");
      end
    end
    read_heads = 1'b1;
    write_percent = 60;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      cfg.port_write_tags[port] = TagWidth'(4 + 2 * port);
    end
    run_random(cycles, flushes);
    if (write_cap_checks == 0) begin
      fail("no exact check of the write cap flags");
    end
  endtask

  // Port room against the exact model while nothing comes back: random traffic under small,
  // changing caps, and then reads of all 16 IDs of port 0 that fill its streaming buffer to
  // 4 to 0 free lines. Random traffic with responses and flushes follows, with the model as
  // an upper bound.
  task automatic run_port_room(int unsigned cycles, int unsigned flushes);
    for (int unsigned round = 0; round < 4; round++) begin
      drain(20000);
      repeat (10) step();
      for (int unsigned port = 0; port < NumPorts; port++) begin
        cfg.port_cap[port] = (RspBufLineWidth + 1)'($urandom_range(2, 40));
        cfg.port_write_tags[port] = TagWidth'($urandom_range(1, 12));
      end
      hold_responses = 1'b1;
      force_ready_valid = 1'b1;
      force_ready = '0;
      force_done_ready_valid = 1'b1;
      force_done_ready = '0;
      room_exact = 1'b1;
      generate_random = 1'b1;
      for (int unsigned count = 0; count < 300; count++) begin
        step();
        if (count % 25 == 24) begin
          int unsigned port;
          port = $urandom_range(NumPorts - 1);
          cfg.port_cap[port] = (RspBufLineWidth + 1)'($urandom_range(48));
          cfg.port_write_tags[port] = TagWidth'($urandom_range(1, 12));
        end
      end
      room_exact = 1'b0;
      drain(20000);
    end

    for (int unsigned round = 0; round < LinesPerBlock; round++) begin
      repeat (10) step();
      hold_responses = 1'b1;
      force_ready_valid = 1'b1;
      force_ready = '0;
      room_exact = 1'b1;
      for (int unsigned id = 0; id < NumIds; id++) begin
        grant_forced(DirRead, 0, id, line_index_t'((id == NumIds - 1) ? round :
                                                   LinesPerBlock - 1));
        if (!requests[request_count-1].stream) begin
          fail($sformatf("read of ID %0d did not stream", id));
        end
      end
      repeat (5) step();
      room_exact = 1'b0;
      drain(20000);
    end

    for (int unsigned level = 0; level <= LinesPerBlock; level++) begin
      if (room_cap_seen[level] == 0 || room_stream_seen[level] == 0) begin
        fail($sformatf("port room level %0d never checked", level));
      end
    end
    if (room_write_seen[0] == 0 || room_write_seen[1] == 0) begin
      fail("port room write tag bit not checked both ways");
    end
    for (int unsigned port = 0; port < NumPorts; port++) begin
      cfg.port_cap[port] = (RspBufLineWidth + 1)'(RspBufLines / 2);
      cfg.port_write_tags[port] = TagWidth'(8);
    end
    run_random(cycles, flushes);
  endtask

  // Random traffic with a returned head and deferrals. The cap of the returned head's port is
  // lowered now and then while the head waits, and raised again later.
  task automatic run_returned(int unsigned cycles, int unsigned flushes);
    int unsigned flush_gap;
    int unsigned lowered_at;
    port_t lowered_port;
    flush_gap = (flushes == 0) ? cycles + 1 : cycles / (flushes + 1);
    ret_enable = 1'b1;
    defer_percent = 10;
    same_port_percent = 80;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      cfg.port_cap[port] = (RspBufLineWidth + 1)'(32);
      cfg.port_write_tags[port] = TagWidth'(8);
    end
    lowered_at = 0;
    lowered_port = '0;
    generate_random = 1'b1;
    for (int unsigned count = 1; count <= cycles; count++) begin
      step();
      if (lowered_at == 0 && count % 97 == 0 && ret_head.head.valid) begin
        lowered_port = ret_head.head.port;
        lowered_at = count;
        cfg.port_cap[lowered_port] = (RspBufLineWidth + 1)'(1);
        cfg.port_write_tags[lowered_port] = TagWidth'(1);
      end
      if (lowered_at != 0 && count == lowered_at + 40) begin
        cfg.port_cap[lowered_port] = (RspBufLineWidth + 1)'(32);
        cfg.port_write_tags[lowered_port] = TagWidth'(8);
        lowered_at = 0;
      end
      if (count % flush_gap == 0) begin
        flush_link(20 + $urandom_range(40));
      end
    end
    drain(20000);
    $display("%0d returned heads loaded, %0d granted, %0d of them over a lowered cap, %0d deferrals",
             ret_loads, return_grants, returns_over_cap, deferrals);
    $display("%0d loads after class grants of their port in both cycles before",
             loads_after_port_grants);
    if (return_grants == 0 || returns_over_cap == 0 || deferrals == 0 ||
        loads_after_port_grants == 0) begin
      fail("returned grants, returns over a lowered cap, deferrals or same-port loads missing");
    end
  endtask

  // Random traffic with many marked responses and more atomics. Every response event is
  // checked in sample(), and here we make sure that each opcode was seen with and without a
  // mark.
  task automatic run_peer_marks(int unsigned cycles, int unsigned flushes);
    mark_percent = 40;
    atomic_percent = 15;
    id_range = 6;
    run_random(cycles, flushes);
    $display("response events checked: reads %0d/%0d, writes %0d/%0d, atomics %0d/%0d (unmarked/marked)",
             rsp_checked[0][0], rsp_checked[0][1], rsp_checked[1][0], rsp_checked[1][1],
             rsp_checked[2][0], rsp_checked[2][1]);
    for (int unsigned kind = 0; kind < 3; kind++) begin
      if (rsp_checked[kind][0] == 0 || rsp_checked[kind][1] == 0) begin
        fail("a response kind was not seen both marked and unmarked");
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------

  initial begin
    string test;
    int unsigned cycles;
    int unsigned flushes;

    if (!$value$plusargs("TEST=%s", test)) test = "random";
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("FLUSHES=%d", flushes)) flushes = 0;

    requests = new[MaxRequests];
    request_count = 0;
    errors = 0;
    cycle = 0;
    next_block = 0;
    headers_sent = 0;
    credits_returned = 0;
    sample_seen = 1'b0;
    sample_peak = 0;
    reads_outstanding = 0;
    writes_outstanding = 0;
    shared_unarrived = 0;
    sending = 1'b0;
    stream_reads = 0;
    shared_reads = 0;
    atomics = 0;
    flushed_lines = 0;
    flushed_writes = 0;
    return_grants = 0;
    returns_over_cap = 0;
    deferrals = 0;
    ret_loads = 0;
    loads_after_port_grants = 0;
    same_port_percent = 0;
    write_cap_checks = 0;
    room_checks = 0;
    room_cap_seen = '{default: 0};
    room_stream_seen = '{default: 0};
    room_write_seen = '{default: 0};
    ret_load_cap = 0;
    ret_load_write_cap = 0;
    for (int unsigned tag = 0; tag < NumReadTags; tag++) read_tag_owner[tag] = -1;
    for (int unsigned tag = 0; tag < NumWriteTags; tag++) write_tag_owner[tag] = -1;
    for (int unsigned block = 0; block < RqBlocks; block++) blocks_waiting[block] = 0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      stream_committed[port] = 0;
      shared_unarrived_port[port] = 0;
      open_piece[port] = -1;
      lines_handed_port[port] = 0;
      dones_handed_port[port] = 0;
      write_held[port] = 0;
      ready_percent[port] = 80;
    end
    for (int unsigned stage = 0; stage < PopLatency; stage++) pop_pipe_valid[stage] = 1'b0;

    grant_percent = 70;
    done_ready_percent = 70;
    msg_ready_percent = 80;
    id_range = 4;
    port_range = NumPorts;
    max_latency = 60;
    poison_percent = 5;
    write_percent = 60;
    atomic_percent = 5;
    mark_percent = 10;
    rsp_checked = '{default: 0};
    generate_random = 1'b0;
    respond_random = 1'b1;
    hold_responses = 1'b0;
    lines_back_to_back = 1'b0;
    running = 1'b0;
    take_expected = '0;
    flush_request = 1'b0;
    flush_free_hold = 0;
    forced_valid = 1'b0;
    forced_granted = 1'b0;
    forced_expect_blocked = 1'b0;
    force_ready_valid = 1'b0;
    force_ready = '0;
    force_done_ready_valid = 1'b0;
    force_done_ready = '0;
    rate_check = 1'b0;
    rate_dir = DirRead;
    rate_left = 0;
    rate_bubbles = 0;
    read_heads = 1'b1;
    ret_enable = 1'b0;
    ret_load_percent = 30;
    ret_grant_percent = 50;
    defer_percent = 0;
    write_cap_exact = 1'b0;
    write_cap_port = '0;
    room_exact = 1'b0;

    cfg = '0;
    cfg.node_id = node_t'(10'h2a5);
    for (int unsigned port = 0; port < NumPorts; port++) begin
      cfg.port_cap[port] = (RspBufLineWidth + 1)'(RspBufLines / 2);
      cfg.port_write_tags[port] = TagWidth'(NumWriteTags / NumPorts);
      for (int unsigned stage = 0; stage < CapHistory; stage++) begin
        cap_history[stage][port] = int'(cfg.port_cap[port]);
        write_cap_history[stage][port] = int'(cfg.port_write_tags[port]);
      end
    end
    link_active = 1'b0;
    link_flush = 1'b0;
    head = '0;
    head_if_kept = '0;
    head_if_popped = '0;
    head_after_grant = '0;
    ret_head = '0;
    ret_if_kept = '0;
    ret_after_grant = '0;
    last_grant.valid = 1'b0;
    grant = '0;
    pop_valid = 1'b0;
    pop = '0;
    rsp_hdr_valid = 1'b0;
    rsp_hdr = '0;
    rsp_line_valid = 1'b0;
    rsp_line = '0;
    rd_line_ready = '0;
    wr_done_ready = '0;
    req_msg_ready = 1'b0;
    flush_free_ready = 1'b0;

    // A falling edge after the random start state reaches the asynchronous resets
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    link_active = 1'b1;
    running = 1'b1;

    case (test)
      "random": run_random(cycles, flushes);
      "one_id": begin
        id_range = 1;
        port_range = 1;
        max_latency = 30;
        run_random(cycles, flushes);
      end
      "many_ids": begin
        id_range = NumIds - 2;
        grant_percent = 15;
        run_random(cycles, flushes);
      end
      "reset": run_reset(cycles, flushes);
      "back_to_back": run_back_to_back();
      "retire_link": run_retire_link();
      "full_buffer": run_full_buffer();
      "slow_port": run_slow_port(cycles);
      "line_rate": run_line_rate();
      "chain_rate": run_chain_rate();
      "done_rate": run_done_rate();
      "write_cap": run_write_cap(cycles, flushes);
      "port_room": run_port_room(cycles, flushes);
      "returned": run_returned(cycles, flushes);
      "peer_marks": run_peer_marks(cycles, flushes);
      "after_flush": begin
        int unsigned rounds;
        if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 40;
        run_after_flush(rounds);
      end
      default: fail($sformatf("unknown test %s", test));
    endcase

    if (credits_returned != headers_sent) begin
      fail($sformatf("%0d headers sent, %0d credits returned", headers_sent, credits_returned));
    end
    if (rsp_expected.size() != 0) begin
      fail($sformatf("%0d response events missing", rsp_expected.size()));
    end
    if (request_count == 0) begin
      fail("no request was granted");
    end
    if (flushes != 0 && (flushed_lines == 0 || flushed_writes == 0)) begin
      fail("the link flushes completed no outstanding read or write");
    end
    $display(
        "%0d streamed and %0d reserved reads, %0d atomics, %0d flushed lines, %0d flushed writes",
        stream_reads, shared_reads, atomics, flushed_lines, flushed_writes);
    if (write_cap_checks != 0 || room_checks != 0) begin
      $display("%0d exact checks of write cap flags, %0d of port room", write_cap_checks,
               room_checks);
    end

    $display("%s: %0d requests, %0d responses, %0d cycles, %0d errors", test, request_count,
             headers_sent, cycle, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
