// Grant rate of one backlogged class through the request queue, scheduler and tracker

// The top level's check of the fit flags, here on the units wired without the top
bind grant_path_units tl_fit_check u_fit_check (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .head_i          (head),
    .head_next_i     (head_next),
    .head_if_kept_i  (head_if_kept),
    .head_if_popped_i(head_if_popped),
    .ret_if_kept_i   (ret_if_kept),
    .ret_head_i      (ret_head),
    .grant_i         (grant)
);

module tb_grant_path;
  import tl_pkg::*;

  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned NumIds = 1 << AxiIdWidth;
  localparam int unsigned MaxRequests = 1 << 16;
  localparam int unsigned RequestBytes = LineBytes;
  localparam int unsigned DrainLimit = 5000;
  localparam int unsigned CycleLimit = 100000;
  localparam int unsigned PortCapReset = 192;

  typedef struct {
    dir_e        dir;
    class_t      cls;
    port_t       port;
    int unsigned id;
    rq_req_t     req;
    line_t       wdata;
    line_t       rdata;
    rq_block_t   block;
    logic        sent;
    logic        answered;
    logic        done;
    int unsigned tag;
  } request_t;

  typedef struct {
    int unsigned index;
    rq_entry_t   entry;
    rq_block_t   block;
  } wjob_t;

  typedef struct {
    int unsigned index;
    rq_block_t   block;
  } pjob_t;

  // ---------------------------------------------------------------------------------------------
  // Clock, reset and the units
  // ---------------------------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  cfg_rq_t cfg_rq;
  cfg_sched_t cfg_sched;
  cfg_wd_t cfg_wd;
  cfg_cc_t cfg_cc;
  cfg_trk_t cfg_trk;
  cfg_defer_t cfg_defer;
  logic link_active;
  logic cfg_applied;

  rq_rsv_t [NumPorts-1:0][1:0] rsv;
  logic [NumPorts-1:0][1:0] rsv_open;
  logic [NumPorts-1:0][1:0] rsv_grant;
  logic [NumPorts-1:0] req_valid;
  logic [NumPorts-1:0] req_ready;
  rq_req_t [NumPorts-1:0] req;
  rq_entry_t alloc_entry;
  rq_block_t alloc_block;
  logic [NumPorts-1:0] wdata_valid;
  logic [NumPorts-1:0] wdata_ready;
  rq_wdata_t [NumPorts-1:0] wdata;

  logic data_rd_en;
  rq_block_t data_rd_block;
  line_index_t data_rd_line;
  line_t data_rd_data;
  strb_t data_rd_strb;
  logic pack_free_valid;
  rq_block_t pack_free_block;
  logic req_msg_valid;
  logic req_msg_ready;
  req_msg_t req_msg;

  logic rsp_hdr_valid;
  rsp_hdr_t rsp_hdr;
  logic rsp_line_valid;
  rsp_line_t rsp_line;
  logic rsp_credit;
  credit_t rsp_free;

  logic [NumPorts-1:0] rd_line_valid;
  logic [NumPorts-1:0] rd_line_ready;
  rd_line_t [NumPorts-1:0] rd_line;
  logic [NumPorts-1:0] wr_done_valid;
  logic [NumPorts-1:0] wr_done_ready;
  wr_done_t [NumPorts-1:0] wr_done;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  grant_path_units #(
      .AxiIdWidth(AxiIdWidth)
  ) u_units (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_rq_i         (cfg_rq),
      .cfg_sched_i      (cfg_sched),
      .cfg_wd_i         (cfg_wd),
      .cfg_cc_i         (cfg_cc),
      .cfg_trk_i        (cfg_trk),
      .cfg_defer_i      (cfg_defer),
      .link_active_i    (link_active),
      .link_flush_i     (1'b0),
      .link_width_i     (WidthX4),
      .cfg_applied_o    (cfg_applied),
      .rsv_i            (rsv),
      .rsv_open_o       (rsv_open),
      .rsv_grant_o      (rsv_grant),
      .req_valid_i      (req_valid),
      .req_ready_o      (req_ready),
      .req_i            (req),
      .alloc_entry_o    (alloc_entry),
      .alloc_block_o    (alloc_block),
      .wdata_valid_i    (wdata_valid),
      .wdata_ready_o    (wdata_ready),
      .wdata_i          (wdata),
      .data_rd_en_i     (data_rd_en),
      .data_rd_block_i  (data_rd_block),
      .data_rd_line_i   (data_rd_line),
      .data_rd_data_o   (data_rd_data),
      .data_rd_strb_o   (data_rd_strb),
      .pack_free_valid_i(pack_free_valid),
      .pack_free_block_i(pack_free_block),
      .req_msg_valid_o  (req_msg_valid),
      .req_msg_ready_i  (req_msg_ready),
      .req_msg_o        (req_msg),
      .rsp_hdr_valid_i  (rsp_hdr_valid),
      .rsp_hdr_i        (rsp_hdr),
      .rsp_line_valid_i (rsp_line_valid),
      .rsp_line_i       (rsp_line),
      .rsp_credit_o     (rsp_credit),
      .rsp_free_o       (rsp_free),
      .rd_line_valid_o  (rd_line_valid),
      .rd_line_ready_i  (rd_line_ready),
      .rd_line_o        (rd_line),
      .wr_done_valid_o  (wr_done_valid),
      .wr_done_ready_i  (wr_done_ready),
      .wr_done_o        (wr_done)
  );

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------

  request_t requests[];
  int unsigned request_count;
  int unsigned index_of_addr[addr_t];
  int unsigned errors;
  longint unsigned cycle;
  logic running;
  logic applied_seen;

  // Knobs
  string test;
  string mode;
  int unsigned quantum;
  int unsigned window;
  int unsigned preload;
  int unsigned msg_ready_percent;
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned ports;
  int unsigned ids;
  int unsigned id_run;

  // Ingress driver: a burst of one piece at each AR and AW side, the bursts taken and waiting
  // to be split, and the piece on offer to the queue
  logic enqueue_on;
  logic shown[NumPorts][2];
  logic seen[NumPorts][2];
  logic held[NumPorts][2];
  int unsigned shown_index[NumPorts][2];
  logic taken_report[NumPorts][2];
  int unsigned taken_index[NumPorts][2];
  int unsigned waiting[NumPorts][2][$];
  logic [NumPorts-1:0] piece_valid;
  logic [NumPorts-1:0] piece_fresh;
  int unsigned piece_index[NumPorts];
  logic [NumPorts-1:0] write_turn;
  int unsigned made[NumPorts][2];
  wjob_t wjobs[NumPorts][$];

  // Reservations in the window
  int unsigned window_open_grants[2];
  int unsigned window_open_takes[2];
  int unsigned window_granted_takes[2];
  int unsigned window_kept_grants[2];
  int unsigned window_offer_cycles[2];
  int unsigned open_takes;

  // Order that the requests must keep
  int unsigned unsent[NumPorts][NumIds][2][$];
  int unsigned uncompleted[NumPorts][NumIds][2][$];
  int unsigned appended[$];
  int unsigned appended_class[NumClasses];
  int unsigned sent_class[NumClasses];

  // Packer
  pjob_t pjobs[$];
  logic [WdataRdLatency-1:0] read_pipe_valid;
  int unsigned read_pipe_index[WdataRdLatency];
  rq_block_t frees[$];

  // Responder
  int unsigned awaiting[$];
  longint unsigned due[];
  logic line_pending;
  int unsigned line_index;
  int unsigned headers_sent;
  int unsigned credits_returned;
  int unsigned credit_sample;
  logic sampled;
  int read_tag_owner[NumReadTags];
  int write_tag_owner[NumWriteTags];

  // Window and scheduler model
  logic window_open;
  logic window_done;
  longint unsigned window_start;
  int unsigned window_messages;
  int unsigned window_expected;
  int unsigned window_ready_cycles;
  int unsigned window_bubbles;
  int unsigned window_round_ends;
  int unsigned ready_held_cycles;
  int unsigned backlog_low;
  int deficit[NumClasses];
  logic [NumClasses-1:0] in_play;
  int last_class;
  int unsigned completed;
  int unsigned window_lines[NumPorts];
  int unsigned window_dones[NumPorts];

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

  // ---------------------------------------------------------------------------------------------
  // Requests of 64 bytes. Each port moves on to the next ID after a run of id_run requests of
  // one direction.
  // ---------------------------------------------------------------------------------------------

  function automatic int unsigned new_request(port_t port, dir_e dir, class_t cls);
    request_t request;
    int unsigned index;
    index = request_count;
    request = '{dir: dir, cls: cls, default: '0};
    request.port = port;
    request.id = (made[port][int'(dir)] / id_run) % ids;
    made[port][int'(dir)]++;
    request.req = '0;
    request.req.dir = dir;
    request.req.cls = cls;
    request.req.id = axi_id_t'(request.id);
    request.req.dst_node = node_t'(10'h15a);
    request.req.addr = addr_t'(48'h1000_0000) + addr_t'(index) * RequestBytes;
    request.req.bytes_m1 = BlockOffsetWidth'(RequestBytes - 1);
    request.req.lines_m1 = '0;
    request.req.size = axi_size_t'(LineOffsetWidth);
    request.req.prot = axi_prot_t'($urandom());
    request.req.piece.offset = '0;
    request.req.piece.size = axi_size_t'(LineOffsetWidth);
    request.req.piece.beats_m1 = '0;
    request.req.piece.first = 1'($urandom());
    request.req.piece.last = 1'($urandom());
    request.req.cost = cost_t'(RequestBytes);
    request.wdata = random_line();
    request.rdata = random_line();
    requests[index] = request;
    index_of_addr[request.req.addr] = index;
    request_count++;
    return index;
  endfunction

  function automatic logic side_used(dir_e dir);
    return test == "alternate" || (test == "reads") == (dir == DirRead);
  endfunction

  // Writes are of class 1 in the alternate test
  function automatic class_t side_class(dir_e dir);
    return (test == "alternate" && dir == DirWrite) ? class_t'(1) : class_t'(0);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Drivers, at the falling edge
  // ---------------------------------------------------------------------------------------------

  // W lines wait while a newly offered read is up, because the queue takes no read in the cycle
  // of a write commit. Without this the driver alone would hold the grant rate down.
  task automatic drive_ingress();
    logic fresh_read;
    rsv = '0;
    req_valid = '0;
    req = '0;
    wdata_valid = '0;
    wdata = '0;
    fresh_read = 1'b0;

    // New bursts at the AXI side
    for (int unsigned port = 0; port < ports; port++) begin
      for (int d = 0; d < 2; d++) begin
        logic wanted;
        wanted = side_used(dir_e'(d)) && enqueue_on && request_count < MaxRequests;
        if (!shown[port][d] && wanted) begin
          shown_index[port][d] = new_request(port_t'(port), dir_e'(d), side_class(dir_e'(d)));
          shown[port][d] = 1'b1;
        end
      end
    end

    // Reports to the queue, one piece per burst
    for (int unsigned port = 0; port < ports; port++) begin
      for (int d = 0; d < 2; d++) begin
        int unsigned index;
        index = taken_report[port][d] ? taken_index[port][d] : shown_index[port][d];
        rsv[port][d].offer = shown[port][d] && seen[port][d] && !held[port][d];
        rsv[port][d].taken = taken_report[port][d];
        if (rsv[port][d].offer || rsv[port][d].taken) begin
          rsv[port][d].cls   = requests[index].cls;
          rsv[port][d].count = rsv_count_t'(1);
        end
      end
    end

    // The AR and AW sides take turns at the queue
    for (int unsigned port = 0; port < ports; port++) begin
      if (!piece_valid[port] && (waiting[port][0].size() != 0 || waiting[port][1].size() != 0))
      begin
        int d;
        d = (waiting[port][1].size() != 0 && (write_turn[port] || waiting[port][0].size() == 0))
            ? 1 : 0;
        write_turn[port] = (d == 0);
        piece_index[port] = waiting[port][d].pop_front();
        piece_valid[port] = 1'b1;
        piece_fresh[port] = 1'b1;
      end
      if (piece_valid[port]) begin
        req_valid[port] = 1'b1;
        req[port] = requests[piece_index[port]].req;
        fresh_read |= piece_fresh[port] && requests[piece_index[port]].dir == DirRead;
      end
    end
    for (int unsigned port = 0; port < ports; port++) begin
      if (wjobs[port].size() != 0 && !fresh_read) begin
        wdata_valid[port] = 1'b1;
        wdata[port].entry = wjobs[port][0].entry;
        wdata[port].block = wjobs[port][0].block;
        wdata[port].line = '0;
        wdata[port].data = requests[wjobs[port][0].index].wdata;
        wdata[port].strb = '1;
        wdata[port].last = 1'b1;
        wdata[port].sparse = 1'b0;
        wdata[port].cls = requests[wjobs[port][0].index].cls;
      end
    end
  endtask

  task automatic drive_packer();
    data_rd_en = 1'b0;
    data_rd_block = '0;
    data_rd_line = '0;
    if (pjobs.size() != 0) begin
      data_rd_en = 1'b1;
      data_rd_block = pjobs[0].block;
    end
    pack_free_valid = 1'b0;
    pack_free_block = '0;
    if (frees.size() != 0) begin
      pack_free_valid = 1'b1;
      pack_free_block = frees.pop_front();
    end
    req_msg_ready = ($urandom_range(99) < msg_ready_percent);
  endtask

  // The line of a read follows its header by one cycle, next to the following header
  task automatic drive_responder();
    rsp_hdr_valid = 1'b0;
    rsp_hdr = '0;
    rsp_line_valid = 1'b0;
    rsp_line = '0;
    if (line_pending) begin
      rsp_line_valid = 1'b1;
      rsp_line.data = requests[line_index].rdata;
      rsp_line.last = 1'b1;
      requests[line_index].answered = 1'b1;
      line_pending = 1'b0;
    end
    if (awaiting.size() != 0 && sampled && headers_sent < credit_sample + credits_returned) begin
      int found;
      int unsigned index;
      found = -1;
      for (int position = 0; position < awaiting.size(); position++) begin
        if (due[awaiting[position]] <= cycle &&
            (found < 0 || due[awaiting[position]] < due[awaiting[found]])) begin
          found = position;
        end
      end
      if (found >= 0) begin
        index = awaiting[found];
        awaiting.delete(found);
        rsp_hdr_valid = 1'b1;
        rsp_hdr.tag = tag_t'(requests[index].tag);
        rsp_hdr.cls = requests[index].cls;
        rsp_hdr.resp = RespOkay;
        rsp_hdr.src_node = requests[index].req.dst_node;
        rsp_hdr.lines_m1 = '0;
        headers_sent++;
        if (requests[index].dir == DirRead) begin
          rsp_hdr.op   = MsgReadRsp;
          line_pending = 1'b1;
          line_index   = index;
        end else begin
          rsp_hdr.op = MsgWriteRsp;
          requests[index].answered = 1'b1;
        end
      end
    end
  endtask

  always @(negedge clk) begin
    if (running) begin
      if (applied_seen) begin
        cfg_sched.update = 1'b0;
      end
      drive_ingress();
      drive_packer();
      drive_responder();
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Monitors, at the rising edge
  // ---------------------------------------------------------------------------------------------

  task automatic sample_ingress();
    logic read_appended;
    logic write_appended;
    read_appended  = 1'b0;
    write_appended = 1'b0;

    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (req_valid[port] && req_ready[port]) begin
        int unsigned index;
        index = piece_index[port];
        requests[index].block = alloc_block;
        unsent[port][requests[index].id][int'(requests[index].dir)].push_back(index);
        uncompleted[port][requests[index].id][int'(requests[index].dir)].push_back(index);
        if (requests[index].dir == DirRead) begin
          appended.push_back(index);
          appended_class[requests[index].cls]++;
          read_appended = 1'b1;
        end else begin
          wjobs[port].push_back('{index: index, entry: alloc_entry, block: alloc_block});
        end
        piece_valid[port] = 1'b0;
      end
      piece_fresh[port] = 1'b0;

      if (wdata_valid[port] && wdata_ready[port]) begin
        int unsigned index;
        index = wjobs[port][0].index;
        appended.push_back(index);
        appended_class[requests[index].cls]++;
        write_appended = 1'b1;
        void'(wjobs[port].pop_front());
      end
    end

    // The order of appends is the enqueue order only if one happens per cycle
    if (read_appended && write_appended) begin
      fail("a read was taken in the cycle of a write commit");
    end
  endtask

  // A burst is taken on an open grant, on a grant in this cycle or on one it kept, and only with
  // room in the two bursts that may wait to be split. A burst taken on an open grant is reported
  // in the next cycle, and a granted one was charged at its grant.
  task automatic sample_reservations();
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int d = 0; d < 2; d++) begin
        logic open;
        logic grant;
        logic offered;
        logic room;
        open = rsv_open[port][d];
        grant = rsv_grant[port][d];
        offered = shown[port][d] && seen[port][d] && !held[port][d];
        taken_report[port][d] = 1'b0;
        window_offer_cycles[d] += window_open && offered;
        window_open_grants[d] += window_open && open;
        if (open && grant) begin
          fail($sformatf("port %0d side %0d: open and exact grant at once", port, d));
        end
        if (grant && !offered) begin
          fail($sformatf("port %0d side %0d: grant with no burst on offer", port, d));
        end

        if (shown[port][d]) begin
          room = waiting[port][d].size() < 2;
          if (room && (open || grant || held[port][d])) begin
            if (!grant && !held[port][d]) begin
              taken_report[port][d] = 1'b1;
              taken_index[port][d]  = shown_index[port][d];
              window_open_takes[d] += window_open;
              open_takes++;
            end else begin
              window_granted_takes[d] += window_open;
            end
            waiting[port][d].push_back(shown_index[port][d]);
            shown[port][d] = 1'b0;
            seen[port][d]  = 1'b0;
            held[port][d]  = 1'b0;
          end else begin
            window_kept_grants[d] += window_open && grant;
            held[port][d] = held[port][d] || grant;
            seen[port][d] = 1'b1;
          end
        end
      end
    end
  endtask

  task automatic check_message(req_msg_t message);
    int unsigned index;
    port_t port;
    int unsigned id;
    msg_op_e expected_op;
    if (!index_of_addr.exists(message.hdr.addr)) begin
      fail($sformatf("request message for address %h, which was never enqueued", message.hdr.addr));
      return;
    end
    index = index_of_addr[message.hdr.addr];
    port = requests[index].port;
    id = requests[index].id;
    if (requests[index].sent) begin
      fail($sformatf("request %0d sent twice", index));
      return;
    end
    requests[index].sent = 1'b1;
    sent_class[requests[index].cls]++;

    // Per-ID order and, with FIFO mode and every head eligible, enqueue order
    if (unsent[port][id][int'(requests[index].dir)].size() == 0 ||
        unsent[port][id][int'(requests[index].dir)][0] != index) begin
      fail($sformatf("request %0d sent out of order of its port and ID", index));
    end else begin
      void'(unsent[port][id][int'(requests[index].dir)].pop_front());
    end
    if (mode == "fifo") begin
      if (appended.size() == 0 || appended[0] != index) begin
        fail($sformatf("request %0d sent ahead of an older head in FIFO mode", index));
      end
    end
    for (int position = 0; position < appended.size(); position++) begin
      if (appended[position] == index) begin
        appended.delete(position);
        break;
      end
    end

    expected_op = (requests[index].dir == DirRead) ? MsgRead : MsgWrite;
    if (message.hdr.op != expected_op || message.hdr.cls != requests[index].cls ||
        message.hdr.dst_node != requests[index].req.dst_node ||
        message.hdr.src_node != cfg_trk.node_id ||
        message.hdr.bytes_m1 != requests[index].req.bytes_m1 ||
        message.hdr.lines_m1 != requests[index].req.lines_m1 ||
        message.hdr.size != requests[index].req.size ||
        message.hdr.atop != requests[index].req.atop ||
        message.hdr.prot != requests[index].req.prot || message.hdr.sparse) begin
      fail($sformatf("request %0d: header fields differ", index));
    end

    if (requests[index].dir == DirRead) begin
      if (read_tag_owner[message.hdr.tag] >= 0) begin
        fail($sformatf("read tag %0d given while in use", message.hdr.tag));
      end
      read_tag_owner[message.hdr.tag] = int'(index);
    end else begin
      if (message.block != requests[index].block) begin
        fail(
            $sformatf(
            "request %0d: block %0d, enqueued with %0d", index, message.block, requests[index].block
            ));
      end
      if (int'(message.hdr.tag) >= NumWriteTags) begin
        fail($sformatf("write tag %0d out of range", message.hdr.tag));
      end else begin
        if (write_tag_owner[message.hdr.tag] >= 0) begin
          fail($sformatf("write tag %0d given while in use", message.hdr.tag));
        end
        write_tag_owner[message.hdr.tag] = int'(index);
      end
      pjobs.push_back('{index: index, block: message.block});
    end
    requests[index].tag = int'(message.hdr.tag);
    awaiting.push_back(index);
    due[index] = cycle + longint'($urandom_range(latency_max, latency_min));
  endtask

  task automatic sample_packer();
    if (read_pipe_valid[WdataRdLatency-1]) begin
      int unsigned index;
      index = read_pipe_index[WdataRdLatency-1];
      if (data_rd_data != requests[index].wdata || data_rd_strb != '1) begin
        fail($sformatf("request %0d: write data read back differs", index));
      end
      frees.push_back(requests[index].block);
    end
    for (int unsigned stage = WdataRdLatency - 1; stage > 0; stage--) begin
      read_pipe_valid[stage] = read_pipe_valid[stage-1];
      read_pipe_index[stage] = read_pipe_index[stage-1];
    end
    read_pipe_valid[0] = data_rd_en;
    if (data_rd_en) begin
      pjob_t job;
      job = pjobs.pop_front();
      read_pipe_index[0] = job.index;
    end
    if (req_msg_valid && req_msg_ready) begin
      check_message(req_msg);
    end
    if (rsp_credit) begin
      credits_returned++;
    end

    // Free-space sample in the first cycle after reset, as the packer takes it
    if (!sampled) begin
      credit_sample = int'(rsp_free);
      credits_returned = int'(rsp_credit);
      sampled = 1'b1;
    end
  endtask

  task automatic sample_ports();
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (rd_line_valid[port] && rd_line_ready[port]) begin
        int unsigned id;
        int unsigned index;
        id = int'(rd_line[port].id);
        if (id >= NumIds || uncompleted[port][id][int'(DirRead)].size() == 0) begin
          fail($sformatf("R line on port %0d ID %0d with no read outstanding", port, id));
        end else begin
          index = uncompleted[port][id][int'(DirRead)].pop_front();
          if (!requests[index].answered) begin
            fail($sformatf("request %0d: R line before its response arrived", index));
          end
          if (rd_line[port].data != requests[index].rdata) begin
            fail($sformatf("request %0d: R line carries other data, out of ID order", index));
          end
          if (rd_line[port].resp != RespOkay || !rd_line[port].line_last ||
              rd_line[port].atomic || rd_line[port].piece != requests[index].req.piece) begin
            fail($sformatf("request %0d: R line fields differ", index));
          end
          requests[index].done = 1'b1;
          read_tag_owner[requests[index].tag] = -1;
          completed++;
          window_lines[port] += window_open;
        end
      end
      if (wr_done_valid[port] && wr_done_ready[port]) begin
        int unsigned id;
        int unsigned index;
        id = int'(wr_done[port].id);
        if (id >= NumIds || uncompleted[port][id][int'(DirWrite)].size() == 0) begin
          fail($sformatf("write done on port %0d ID %0d with no write outstanding", port, id));
        end else begin
          index = uncompleted[port][id][int'(DirWrite)].pop_front();
          if (!requests[index].answered) begin
            fail($sformatf("request %0d: write done before its response arrived", index));
          end
          if (wr_done[port].resp != RespOkay || wr_done[port].atomic ||
              wr_done[port].last != requests[index].req.piece.last) begin
            fail($sformatf("request %0d: write done fields differ", index));
          end
          requests[index].done = 1'b1;
          write_tag_owner[requests[index].tag] = -1;
          completed++;
          window_dones[port] += window_open;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Grant rate over the window
  // ---------------------------------------------------------------------------------------------

  // The window starts with the first request message, whose grant was made in a round-end cycle
  // in DRR mode, so every class in play starts with a full quantum. With the packer always
  // ready a message leaves in the same cycle pattern as the grants. A round ends in the cycle
  // in which no class in play has deficit for its head. Every class in play then gets its
  // quantum, and the same cycle grants among the classes that the refill covers.
  task automatic sample_window();
    logic message;
    logic any_ready;
    int unsigned ready_classes;
    int unsigned cls;
    int unsigned backlog;
    message = req_msg_valid && req_msg_ready;
    if (!window_open && !window_done && message) begin
      window_open  = 1'b1;
      window_start = cycle;
      for (int unsigned c = 0; c < NumClasses; c++) begin
        deficit[c] = in_play[c] ? int'(quantum << QuantumUnitShift) : 0;
      end
      last_class = -1;
    end
    if (!window_open) begin
      return;
    end

    backlog = RqEntries;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      if (in_play[c] && appended_class[c] - sent_class[c] < backlog) begin
        backlog = appended_class[c] - sent_class[c];
      end
    end
    if (backlog < backlog_low) begin
      backlog_low = backlog;
    end
    window_messages += message;
    window_ready_cycles += req_msg_ready;
    // The tracker takes a grant only while none is in flight: the message queue is nearly full
    ready_held_cycles += u_units.trk_ready == 2'b01 && u_units.u_sched.inflight_q.valid;
    if (req_msg_ready && !req_msg_valid) begin
      window_bubbles++;
    end

    if (msg_ready_percent >= 100) begin
      ready_classes = 0;
      for (int unsigned c = 0; c < NumClasses; c++) begin
        ready_classes += (in_play[c] && (mode == "fifo" || deficit[c] >= int'(RequestBytes)));
      end
      if (ready_classes == 0) begin
        window_round_ends++;
        for (int unsigned c = 0; c < NumClasses; c++) begin
          if (in_play[c]) begin
            deficit[c] += int'(quantum << QuantumUnitShift);
            ready_classes += deficit[c] >= int'(RequestBytes);
          end
        end
      end
      any_ready = ready_classes != 0;
      window_expected += any_ready;
      if (any_ready && !message) begin
        fail($sformatf(
             "no request message in cycle %0d of the window, %0d requests queued",
             cycle - window_start,
             backlog
             ));
      end else if (!any_ready && message) begin
        fail(
            $sformatf(
            "request message in cycle %0d of the window with no class covered", cycle - window_start
            ));
      end
      if (message && mode != "fifo") begin
        cls = int'(req_msg.hdr.cls);
        if (deficit[cls] < int'(RequestBytes)) begin
          fail($sformatf("class %0d granted without deficit", cls));
        end
        if (ready_classes > 1 && last_class == int'(cls)) begin
          fail($sformatf("class %0d granted twice in a row while another class had deficit", cls));
        end
        deficit[cls] -= int'(RequestBytes);
        last_class = int'(cls);
      end
    end

    if (cycle - window_start + 1 >= window) begin
      window_open = 1'b0;
      window_done = 1'b1;
    end
  endtask

  always @(posedge clk) begin
    if (running) begin
      sample_ingress();
      sample_reservations();
      sample_packer();
      sample_ports();
      sample_window();
      applied_seen |= cfg_applied;
      cycle++;
    end
  end

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------------------------

  function automatic logic all_complete();
    for (int unsigned index = 0; index < request_count; index++) begin
      if (!requests[index].done) begin
        return 1'b0;
      end
    end
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int d = 0; d < 2; d++) begin
        if (shown[port][d] || taken_report[port][d] || waiting[port][d].size() != 0) begin
          return 1'b0;
        end
      end
    end
    return piece_valid == '0 && pjobs.size() == 0 && frees.size() == 0 &&
        read_pipe_valid == '0 && !line_pending;
  endfunction

  initial begin
    int unsigned waited;

    if (!$value$plusargs("TEST=%s", test)) test = "reads";
    if (!$value$plusargs("MODE=%s", mode)) mode = "drr";
    if (!$value$plusargs("QUANTUM=%d", quantum)) quantum = 4;
    if (!$value$plusargs("WINDOW=%d", window)) window = 1000;
    if (!$value$plusargs("PRELOAD=%d", preload)) preload = 700;
    if (!$value$plusargs("MSG_READY=%d", msg_ready_percent)) msg_ready_percent = 100;
    if (!$value$plusargs("LATENCY_MIN=%d", latency_min)) latency_min = 8;
    if (!$value$plusargs("LATENCY_MAX=%d", latency_max)) latency_max = 40;
    if (!$value$plusargs("PORTS=%d", ports)) ports = 1;
    if (!$value$plusargs("IDS=%d", ids)) ids = 1;
    if (!$value$plusargs("ID_RUN=%d", id_run)) id_run = 1;
    if (ports == 0 || ports > NumPorts || ids == 0 || ids > NumIds || id_run == 0) begin
      $fatal(1, "PORTS must be 1 to %0d, IDS 1 to %0d and ID_RUN at least 1", NumPorts, NumIds);
    end
    if (test != "reads" && test != "writes" && test != "alternate") begin
      $fatal(1, "unknown test %s", test);
    end
    if (mode != "drr" && mode != "fifo") begin
      $fatal(1, "unknown mode %s", mode);
    end

    requests = new[MaxRequests];
    due = new[MaxRequests];
    request_count = 0;
    errors = 0;
    cycle = 0;
    running = 1'b0;
    applied_seen = 1'b0;
    enqueue_on = 1'b0;
    piece_valid = '0;
    piece_fresh = '0;
    write_turn = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      window_lines[port] = 0;
      window_dones[port] = 0;
      piece_index[port]  = 0;
      for (int d = 0; d < 2; d++) begin
        shown[port][d] = 1'b0;
        seen[port][d] = 1'b0;
        held[port][d] = 1'b0;
        shown_index[port][d] = 0;
        taken_report[port][d] = 1'b0;
        taken_index[port][d] = 0;
        made[port][d] = 0;
      end
    end
    for (int d = 0; d < 2; d++) begin
      window_open_grants[d] = 0;
      window_open_takes[d] = 0;
      window_granted_takes[d] = 0;
      window_kept_grants[d] = 0;
      window_offer_cycles[d] = 0;
    end
    open_takes = 0;
    read_pipe_valid = '0;
    line_pending = 1'b0;
    line_index = 0;
    headers_sent = 0;
    credits_returned = 0;
    credit_sample = 0;
    sampled = 1'b0;
    completed = 0;
    window_open = 1'b0;
    window_done = 1'b0;
    window_start = 0;
    window_messages = 0;
    window_expected = 0;
    window_ready_cycles = 0;
    window_bubbles = 0;
    window_round_ends = 0;
    ready_held_cycles = 0;
    backlog_low = RqEntries;
    last_class = -1;
    for (int unsigned tag = 0; tag < NumReadTags; tag++) read_tag_owner[tag] = -1;
    for (int unsigned tag = 0; tag < NumWriteTags; tag++) write_tag_owner[tag] = -1;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      appended_class[c] = 0;
      sent_class[c] = 0;
    end
    in_play = '0;
    in_play[0] = 1'b1;
    in_play[1] = (test == "alternate");

    // Register reset values, but for the scheduler mode and quanta
    cfg_rq = '0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      cfg_rq.min_headers[c] = RqEntryWidth'(16);
      cfg_rq.min_blocks[c] = RqBlockWidth'(4);
      cfg_rq.min_write_headers[c] = RqEntryWidth'(4);
    end
    // Port caps raised to the queue's size, which the single-port rates need
    for (int unsigned p = 0; p < NumPorts; p++) begin
      cfg_rq.port_read_headers[p] = (RqEntryWidth + 1)'(RqEntries);
      cfg_rq.port_write_headers[p] = (RqEntryWidth + 1)'(RqEntries);
      cfg_rq.port_blocks[p] = (RqBlockWidth + 1)'(RqBlocks);
    end
    cfg_sched = '0;
    cfg_sched.update = 1'b1;
    cfg_sched.mode = (mode == "fifo") ? SchedFifo : SchedDrr;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      cfg_sched.quantum[c] = QuantumWidth'(quantum);
      cfg_sched.group[c] = group_t'(c);
      cfg_sched.min_rate[c] = '0;
      cfg_sched.max_rate[c] = rate_t'(RateOne);
    end
    cfg_wd.threshold = cycles_t'(16'h1000);
    cfg_cc = '0;
    cfg_cc.mode = CcOff;
    cfg_cc.shift = 4'd1;
    cfg_cc.window = cycles_t'(16'h0100);
    cfg_cc.period = cycles_t'(16'h0400);
    cfg_cc.step = rate_t'(16);
    cfg_cc.min_rate = rate_t'(64);
    cfg_trk = '0;
    cfg_trk.node_id = node_t'(10'h2a5);
    for (int unsigned port = 0; port < NumPorts; port++) begin
      cfg_trk.port_cap[port] = (RspBufLineWidth + 1)'(PortCapReset);
      cfg_trk.port_write_tags[port] = TagWidth'(NumWriteTags);
    end
    cfg_defer.port_wait = cycles_t'(1024);

    link_active = 1'b0;
    rsv = '0;
    req_valid = '0;
    req = '0;
    wdata_valid = '0;
    wdata = '0;
    data_rd_en = 1'b0;
    data_rd_block = '0;
    data_rd_line = '0;
    pack_free_valid = 1'b0;
    pack_free_block = '0;
    req_msg_ready = 1'b0;
    rsp_hdr_valid = 1'b0;
    rsp_hdr = '0;
    rsp_line_valid = 1'b0;
    rsp_line = '0;
    rd_line_ready = '1;
    wr_done_ready = '1;

    // A falling edge after the random start state reaches the asynchronous resets
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    running = 1'b1;

    // Preload with the link down, which is also a round boundary for the new quanta
    enqueue_on = 1'b1;
    repeat (preload) step();
    if (cfg_sched.update) begin
      fail("the scheduler did not take the new settings while the link was down");
    end
    $display("preloaded %0d requests (%0d of class 0, %0d of class 1)", appended.size(),
             appended_class[0], appended_class[1]);
    link_active = 1'b1;

    while (!window_done && cycle < CycleLimit) begin
      step();
    end
    if (!window_done) begin
      fail("the window never ended");
    end

    // Drain
    enqueue_on = 1'b0;
    waited = 0;
    while (!all_complete() && waited < DrainLimit) begin
      step();
      waited++;
    end
    for (int unsigned index = 0; index < request_count; index++) begin
      if (!requests[index].done) begin
        fail($sformatf(
             "request %0d (%s) never completed, %s",
             index,
             requests[index].dir == DirRead ? "read" : "write",
             requests[index].sent ? "sent" : "never sent"
             ));
        break;
      end
    end
    repeat (4) step();
    if (credits_returned != headers_sent) begin
      fail($sformatf(
           "%0d response headers sent, %0d credits returned", headers_sent, credits_returned));
    end

    if (msg_ready_percent >= 100) begin
      $display({$sformatf("MEASURE grant_rate %s %s quantum %0d ports %0d ids %0d ", test, mode,
                          quantum, ports, ids),
                $sformatf("grants %0d cycles %0d rate %0.3f expected %0d round ends %0d",
                          window_messages, window, real'(window_messages) / real'(window),
                          window_expected, window_round_ends)});
    end else begin
      // A round end grants too, so the packer never waits with requests queued
      $display({$sformatf("MEASURE grant_rate_backpressure %s %s ports %0d ids %0d ", test, mode,
                          ports, ids), $sformatf("messages %0d ready %0d bubbles %0d held %0d",
                                                 window_messages, window_ready_cycles,
                                                 window_bubbles, ready_held_cycles)});
      if (window_bubbles != 0) begin
        fail($sformatf("%0d cycles with the packer ready and no message", window_bubbles));
      end
      if (ready_held_cycles == 0) begin
        fail("the message queue never filled far enough to hold a grant back");
      end
    end
    for (int d = 0; d < 2; d++) begin
      if (side_used(dir_e'(d))) begin
        $display(
            {$sformatf("MEASURE reservations %s %s ports %0d %s: ", test, mode, ports,
                       d == int'(DirRead) ? "AR" : "AW"),
             $sformatf("open grants %0d taken on open %0d taken on exact %0d kept %0d ",
                       window_open_grants[d], window_open_takes[d], window_granted_takes[d],
                       window_kept_grants[d]), $sformatf("offered %0d", window_offer_cycles[d])});
      end
    end
    $display("%0d bursts taken on open grants in the run", open_takes);
    for (int unsigned port = 0; port < ports; port++) begin
      $display("port %0d in the window: %0d R lines, %0d write completions", port,
               window_lines[port], window_dones[port]);
    end
    $display("lowest backlog of a class in play %0d, %0d requests, %0d completed, %0d errors",
             backlog_low, request_count, completed, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
