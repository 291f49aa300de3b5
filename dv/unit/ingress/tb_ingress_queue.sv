// Four ingress ports and the request queue together, with a random scheduler and a tracker
// and packer model behind them

module tb_ingress_queue;
  import tl_pkg::*;

  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned NumIds = 1 << AxiIdWidth;
  localparam addr_t ApertureBase = 48'h0000_4000_0000;
  localparam addr_t ApertureMask = 48'hffff_c000_0000;
  localparam addr_t ReadBase = ApertureBase;
  localparam addr_t WriteBase = ApertureBase + 48'h0100_0000;

  logic clk;
  logic rst_n;
  cfg_ingress_t cfg_ingress;
  cfg_rq_t cfg_rq;

  // AXI ports
  logic [NumPorts-1:0] awvalid;
  logic [NumPorts-1:0] awready;
  logic [NumPorts-1:0][AxiIdWidth-1:0] awid;
  addr_t [NumPorts-1:0] awaddr;
  axi_len_t [NumPorts-1:0] awlen;
  axi_size_t [NumPorts-1:0] awsize;
  logic [NumPorts-1:0][AxiBurstWidth-1:0] awburst;
  axi_qos_t [NumPorts-1:0] awqos;
  logic [NumPorts-1:0] wvalid;
  logic [NumPorts-1:0] wready;
  line_t [NumPorts-1:0] wdata;
  strb_t [NumPorts-1:0] wstrb;
  logic [NumPorts-1:0] wlast;
  logic [NumPorts-1:0] bvalid;
  logic [NumPorts-1:0] bready;
  logic [NumPorts-1:0][AxiIdWidth-1:0] bid;
  logic [NumPorts-1:0][AxiRespWidth-1:0] bresp;
  logic [NumPorts-1:0] arvalid;
  logic [NumPorts-1:0] arready;
  logic [NumPorts-1:0][AxiIdWidth-1:0] arid;
  addr_t [NumPorts-1:0] araddr;
  axi_len_t [NumPorts-1:0] arlen;
  axi_size_t [NumPorts-1:0] arsize;
  logic [NumPorts-1:0][AxiBurstWidth-1:0] arburst;
  axi_qos_t [NumPorts-1:0] arqos;
  logic [NumPorts-1:0] rvalid;
  logic [NumPorts-1:0] rready;
  logic [NumPorts-1:0][AxiIdWidth-1:0] rid;
  line_t [NumPorts-1:0] rdata;
  logic [NumPorts-1:0][AxiRespWidth-1:0] rresp;
  logic [NumPorts-1:0] rlast;

  // Between the ports and the queue
  logic [NumPorts-1:0] rq_req_valid;
  logic [NumPorts-1:0] rq_req_ready;
  rq_req_t [NumPorts-1:0] rq_req;
  rq_entry_t rq_alloc_entry;
  rq_block_t rq_alloc_block;
  logic [NumPorts-1:0] rq_wdata_valid;
  logic [NumPorts-1:0] rq_wdata_ready;
  rq_wdata_t [NumPorts-1:0] rq_wdata;
  rq_rsv_t [NumPorts-1:0][1:0] rsv;
  logic [NumPorts-1:0][1:0] rsv_open;
  logic [NumPorts-1:0][1:0] rsv_grant;

  // Tracker side
  logic [NumPorts-1:0] rd_line_valid;
  logic [NumPorts-1:0] rd_line_ready;
  rd_line_t [NumPorts-1:0] rd_line;
  logic [NumPorts-1:0] wr_done_valid;
  logic [NumPorts-1:0] wr_done_ready;
  wr_done_t [NumPorts-1:0] wr_done;
  rq_head_t [NumClasses-1:0][1:0] head;
  rq_head_t [NumClasses-1:0][1:0] head_next;
  rq_head_t [NumClasses-1:0][1:0] head_if_kept;
  rq_head_t [NumClasses-1:0][1:0] head_if_popped;
  grant_t pop;
  logic pop_valid;
  rq_pop_t pop_out;
  logic data_rd_en;
  rq_block_t data_rd_block;
  line_index_t data_rd_line;
  line_t data_rd_data;
  strb_t data_rd_strb;
  logic pack_free_valid;
  rq_block_t pack_free_block;
  logic flush_free_ready;
  ingress_status_t [NumPorts-1:0] status;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    tl_ingress #(
        .AxiIdWidth(AxiIdWidth),
        .PortIndex (p)
    ) u_ingress (
        .clk_i           (clk),
        .rst_ni          (rst_n),
        .cfg_i           (cfg_ingress),
        .s_awvalid_i     (awvalid[p]),
        .s_awready_o     (awready[p]),
        .s_awid_i        (awid[p]),
        .s_awaddr_i      (awaddr[p]),
        .s_awlen_i       (awlen[p]),
        .s_awsize_i      (awsize[p]),
        .s_awburst_i     (awburst[p]),
        .s_awprot_i      ('0),
        .s_awqos_i       (awqos[p]),
        .s_awatop_i      ('0),
        .s_wvalid_i      (wvalid[p]),
        .s_wready_o      (wready[p]),
        .s_wdata_i       (wdata[p]),
        .s_wstrb_i       (wstrb[p]),
        .s_wlast_i       (wlast[p]),
        .s_bvalid_o      (bvalid[p]),
        .s_bready_i      (bready[p]),
        .s_bid_o         (bid[p]),
        .s_bresp_o       (bresp[p]),
        .s_arvalid_i     (arvalid[p]),
        .s_arready_o     (arready[p]),
        .s_arid_i        (arid[p]),
        .s_araddr_i      (araddr[p]),
        .s_arlen_i       (arlen[p]),
        .s_arsize_i      (arsize[p]),
        .s_arburst_i     (arburst[p]),
        .s_arprot_i      ('0),
        .s_arqos_i       (arqos[p]),
        .s_rvalid_o      (rvalid[p]),
        .s_rready_i      (rready[p]),
        .s_rid_o         (rid[p]),
        .s_rdata_o       (rdata[p]),
        .s_rresp_o       (rresp[p]),
        .s_rlast_o       (rlast[p]),
        .rq_req_valid_o  (rq_req_valid[p]),
        .rq_req_ready_i  (rq_req_ready[p]),
        .rq_req_o        (rq_req[p]),
        .rq_alloc_entry_i(rq_alloc_entry),
        .rq_alloc_block_i(rq_alloc_block),
        .rq_wdata_valid_o(rq_wdata_valid[p]),
        .rq_wdata_ready_i(rq_wdata_ready[p]),
        .rq_wdata_o      (rq_wdata[p]),
        .rsv_o           (rsv[p]),
        .rsv_open_i      (rsv_open[p]),
        .rsv_grant_i     (rsv_grant[p]),
        .rd_line_valid_i (rd_line_valid[p]),
        .rd_line_ready_o (rd_line_ready[p]),
        .rd_line_i       (rd_line[p]),
        .wr_done_valid_i (wr_done_valid[p]),
        .wr_done_ready_o (wr_done_ready[p]),
        .wr_done_i       (wr_done[p]),
        .status_o        (status[p])
    );
  end

  tl_req_queue u_req_queue (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg_rq),
      .rsv_i             (rsv),
      .rsv_open_o        (rsv_open),
      .rsv_grant_o       (rsv_grant),
      .req_valid_i       (rq_req_valid),
      .req_ready_o       (rq_req_ready),
      .req_i             (rq_req),
      .alloc_entry_o     (rq_alloc_entry),
      .alloc_block_o     (rq_alloc_block),
      .wdata_valid_i     (rq_wdata_valid),
      .wdata_ready_o     (rq_wdata_ready),
      .wdata_i           (rq_wdata),
      .head_o            (head),
      .head_next_o       (head_next),
      .head_if_kept_o    (head_if_kept),
      .head_if_popped_o  (head_if_popped),
      .pop_i             (pop),
      .pop_valid_o       (pop_valid),
      .pop_o             (pop_out),
      .data_rd_en_i      (data_rd_en),
      .data_rd_block_i   (data_rd_block),
      .data_rd_line_i    (data_rd_line),
      .data_rd_data_o    (data_rd_data),
      .data_rd_strb_o    (data_rd_strb),
      .pack_free_valid_i (pack_free_valid),
      .pack_free_block_i (pack_free_block),
      .flush_free_valid_i(1'b0),
      .flush_free_ready_o(flush_free_ready),
      .flush_free_block_i('0)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  int unsigned cycle;
  int unsigned errors;

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Bursts and memories
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    bit write;
    int port;
    int id;
    addr_t addr;
    int len;
    int size;
    int burst;
    line_t wdata[$];
    strb_t wstrb[$];
  } burst_t;

  burst_t bursts[$];
  int aw_queue[NumPorts][$];
  int ar_queue[NumPorts][$];
  int w_queue[NumPorts][$];
  int w_beat[NumPorts];
  int expected_r[NumPorts][NumIds][$];
  int expected_b[NumPorts][NumIds][$];
  int r_beat[NumPorts][NumIds];
  addr_t next_write_page;

  // Remote memory: reads see a pattern, writes land in their own pages
  logic [7:0] written[addr_t];

  function automatic logic [7:0] pattern_byte(addr_t a);
    return a[7:0] ^ a[15:8] ^ 8'h3c;
  endfunction

  function automatic addr_t beat_addr(int b, int i);
    addr_t bytes;
    addr_t container;
    addr_t base;
    bytes = addr_t'(1) << bursts[b].size;
    if (i == 0) return bursts[b].addr;
    if (bursts[b].burst == BurstWrap) begin
      container = bytes * addr_t'(bursts[b].len + 1);
      base = bursts[b].addr & ~(container - 1);
      return base + ((bursts[b].addr - base + addr_t'(i) * bytes) % container);
    end
    return (bursts[b].addr & ~(bytes - 1)) + addr_t'(i) * bytes;
  endfunction

  function automatic addr_t beat_end(int b, int i);
    addr_t bytes;
    bytes = addr_t'(1) << bursts[b].size;
    return (beat_addr(b, i) & ~(bytes - 1)) + bytes - 1;
  endfunction

  // A burst that breaks no AXI rule and stays inside its 4 KiB page
  task automatic add_burst(int port, bit write);
    burst_t t;
    int bytes;
    int offset;
    t.write = write;
    t.port = port;
    t.id = $urandom_range(NumIds - 1);
    t.size = $urandom_range(6);
    bytes = 1 << t.size;
    if ($urandom_range(3) == 0) begin
      t.burst = BurstWrap;
      t.len   = (2 << $urandom_range(3)) - 1;
      offset  = $urandom_range(4095) & ~(bytes - 1);
    end else begin
      t.burst = BurstIncr;
      t.len   = $urandom_range(3) == 0 ? $urandom_range(63) : $urandom_range(7);
      if ((t.len + 1) * bytes > 4096) t.len = 4096 / bytes - 1;
      offset = $urandom_range(4096 - (t.len + 1) * bytes);
      if ($urandom_range(1) == 0) offset = offset & ~(bytes - 1);
    end
    if (write) begin
      t.addr = next_write_page + addr_t'(offset);
      next_write_page += 48'h1000;
      for (int i = 0; i <= t.len; i++) begin
        line_t d;
        for (int k = 0; k < AxiDataWidth; k += 32) d[k+:32] = $urandom();
        t.wdata.push_back(d);
        t.wstrb.push_back(($urandom_range(3) == 0) ? {$urandom(), $urandom()} : '1);
      end
    end else begin
      t.addr = ReadBase + addr_t'(port) * 48'h10_0000 + addr_t'($urandom_range(255)) * 48'h1000 +
          addr_t'(offset);
    end
    bursts.push_back(t);
    if (write) begin
      aw_queue[port].push_back(bursts.size() - 1);
      w_queue[port].push_back(bursts.size() - 1);
    end else begin
      ar_queue[port].push_back(bursts.size() - 1);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Scheduler, packer and tracker models
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    rq_pop_t entry;
    int line;
  } job_t;

  job_t read_jobs[NumPorts][$];
  job_t write_jobs[$];
  wr_done_t done_jobs[NumPorts][$];
  typedef struct {
    int unsigned due;
    rq_pop_t entry;
    int line;
  } data_due_t;
  data_due_t data_due[$];
  rq_block_t frees[$];
  typedef struct {
    int unsigned due;
    int list;
    rq_head_t head;
  } grant_due_t;
  grant_due_t granted[$];
  grant_t inflight;
  rq_head_t offered[2*NumClasses];
  bit offer_valid;
  int grant_percent;
  int ready_percent;

  // The queue pops a granted list one cycle late, so for the list of the grant in flight the
  // head we may grant is the entry behind the one still shown.
  function automatic rq_head_t shown_head(int l);
    if (inflight.valid && int'(inflight.cls) == l / 2 && int'(inflight.dir) == l % 2) begin
      return head_next[l/2][l%2];
    end
    return head[l/2][l%2];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Drive after the edge
  // ---------------------------------------------------------------------------------------------

  bit [NumPorts-1:0] aw_taken;
  bit [NumPorts-1:0] ar_taken;
  bit [NumPorts-1:0] w_taken;
  bit [NumPorts-1:0] rd_taken;
  bit [NumPorts-1:0] wd_taken;

  task automatic drive();
    for (int p = 0; p < NumPorts; p++) begin
      if (aw_taken[p]) awvalid[p] = 1'b0;
      if (ar_taken[p]) arvalid[p] = 1'b0;
      if (w_taken[p]) wvalid[p] = 1'b0;
      if (rd_taken[p]) rd_line_valid[p] = 1'b0;
      if (wd_taken[p]) wr_done_valid[p] = 1'b0;

      if (!awvalid[p] && aw_queue[p].size() > 0 && $urandom_range(99) < 70) begin
        int b;
        b = aw_queue[p].pop_front();
        awvalid[p] = 1'b1;
        awid[p] = AxiIdWidth'(bursts[b].id);
        awaddr[p] = bursts[b].addr;
        awlen[p] = axi_len_t'(bursts[b].len);
        awsize[p] = axi_size_t'(bursts[b].size);
        awburst[p] = 2'(bursts[b].burst);
        awqos[p] = axi_qos_t'($urandom_range(15));
        expected_b[p][bursts[b].id].push_back(b);
      end
      if (!arvalid[p] && ar_queue[p].size() > 0 && $urandom_range(99) < 70) begin
        int b;
        b = ar_queue[p].pop_front();
        arvalid[p] = 1'b1;
        arid[p] = AxiIdWidth'(bursts[b].id);
        araddr[p] = bursts[b].addr;
        arlen[p] = axi_len_t'(bursts[b].len);
        arsize[p] = axi_size_t'(bursts[b].size);
        arburst[p] = 2'(bursts[b].burst);
        arqos[p] = axi_qos_t'($urandom_range(15));
        expected_r[p][bursts[b].id].push_back(b);
      end
      if (!wvalid[p] && w_queue[p].size() > 0 && $urandom_range(99) < 80) begin
        int b;
        b = w_queue[p][0];
        wvalid[p] = 1'b1;
        wdata[p] = bursts[b].wdata[w_beat[p]];
        wstrb[p] = bursts[b].wstrb[w_beat[p]];
        wlast[p] = w_beat[p] == bursts[b].len;
      end
      rready[p] = $urandom_range(99) < ready_percent;
      bready[p] = $urandom_range(99) < ready_percent;

      // Tracker: read lines in grant order per port, whole pieces
      if (!rd_line_valid[p] && read_jobs[p].size() > 0 && $urandom_range(99) < ready_percent) begin
        job_t  j;
        addr_t line_addr;
        j = read_jobs[p][0];
        line_addr = {j.entry.req.addr[47:8], 8'd0} + addr_t'(j.line * LineBytes);
        rd_line_valid[p] = 1'b1;
        rd_line[p].id = j.entry.req.id;
        for (int k = 0; k < LineBytes; k++) begin
          rd_line[p].data[8*k+:8] = pattern_byte(line_addr + addr_t'(k));
        end
        rd_line[p].resp = RespOkay;
        rd_line[p].piece = j.entry.req.piece;
        rd_line[p].line_last = j.line == int'(j.entry.req.addr[7:6]) + int'(j.entry.req.lines_m1);
        rd_line[p].atomic = 1'b0;
      end
      if (!wr_done_valid[p] && done_jobs[p].size() > 0 && $urandom_range(99) < ready_percent) begin
        wr_done_valid[p] = 1'b1;
        wr_done[p] = done_jobs[p][0];
      end
    end

    // Scheduler
    inflight = pop;
    pop = '0;
    if ($urandom_range(99) < grant_percent) begin
      int candidates[$];
      for (int l = 0; l < 2 * NumClasses; l++) begin
        if (shown_head(l).valid) candidates.push_back(l);
      end
      if (candidates.size() > 0) begin
        int l;
        l = candidates[$urandom_range(candidates.size()-1)];
        pop.valid = 1'b1;
        pop.cls = class_t'(l / 2);
        pop.dir = dir_e'(l % 2);
        granted.push_back('{due: cycle + PopLatency, list: l, head: shown_head(l)});
      end
    end

    // Packer: one line read per cycle, block returned after its last line
    data_rd_en = 1'b0;
    if (write_jobs.size() > 0 && $urandom_range(99) < 80) begin
      data_rd_en = 1'b1;
      data_rd_block = write_jobs[0].entry.block;
      data_rd_line = line_index_t'(write_jobs[0].line);
    end
    pack_free_valid = 1'b0;
    if (frees.size() > 0) begin
      pack_free_valid = 1'b1;
      pack_free_block = frees.pop_front();
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Sample before the edge
  // ---------------------------------------------------------------------------------------------

  task automatic sample ();
    for (int p = 0; p < NumPorts; p++) begin
      aw_taken[p] = awvalid[p] && awready[p];
      ar_taken[p] = arvalid[p] && arready[p];
      w_taken[p]  = wvalid[p] && wready[p];
      rd_taken[p] = rd_line_valid[p] && rd_line_ready[p];
      wd_taken[p] = wr_done_valid[p] && wr_done_ready[p];

      if (w_taken[p]) begin
        if (wlast[p]) begin
          void'(w_queue[p].pop_front());
          w_beat[p] = 0;
        end else begin
          w_beat[p]++;
        end
      end
      if (rd_taken[p]) begin
        if (rd_line[p].line_last) begin
          void'(read_jobs[p].pop_front());
        end else begin
          read_jobs[p][0].line++;
        end
      end
      if (wd_taken[p]) begin
        void'(done_jobs[p].pop_front());
      end

      // R beats against the pattern, per ID in order
      if (rvalid[p] && rready[p]) begin
        int id;
        id = int'(rid[p]);
        if (expected_r[p][id].size() == 0) begin
          fail($sformatf("port %0d: R for ID %0d without a burst", p, id));
        end else begin
          int b;
          int i;
          b = expected_r[p][id][0];
          i = r_beat[p][id];
          if (rresp[p] != RespOkay) fail($sformatf("burst %0d: R error", b));
          for (addr_t x = beat_addr(b, i); x <= beat_end(b, i); x++) begin
            if (rdata[p][8*x[5:0]+:8] !== pattern_byte(x)) begin
              fail($sformatf("burst %0d beat %0d: byte %0h wrong", b, i, x));
              break;
            end
          end
          if (rlast[p] != (i == bursts[b].len)) fail($sformatf("burst %0d: RLAST wrong", b));
          if (rlast[p]) begin
            void'(expected_r[p][id].pop_front());
            r_beat[p][id] = 0;
          end else begin
            r_beat[p][id]++;
          end
        end
      end
      if (bvalid[p] && bready[p]) begin
        int id;
        id = int'(bid[p]);
        if (expected_b[p][id].size() == 0) begin
          fail($sformatf("port %0d: B for ID %0d without a burst", p, id));
        end else begin
          void'(expected_b[p][id].pop_front());
          if (bresp[p] != RespOkay) fail("B error");
        end
      end
    end

    // Popped entry against its grant
    if (granted.size() > 0 && granted[0].due < cycle) begin
      fail($sformatf("grant of list %0d never popped", granted[0].list));
      void'(granted.pop_front());
    end
    if (pop_valid) begin
      if (granted.size() == 0 || granted[0].due != cycle) begin
        fail("entry popped without a grant");
      end else begin
        grant_due_t g;
        g = granted.pop_front();
        if (int'(pop_out.req.cls) != g.list / 2 || int'(pop_out.req.dir) != g.list % 2 ||
            pop_out.port != g.head.port || pop_out.req.id != g.head.id ||
            pop_out.req.atomic != g.head.atomic || pop_out.req.lines_m1 != g.head.lines_m1 ||
            pop_out.req.cost != g.head.cost) begin
          fail($sformatf("list %0d: popped entry %0d is not the granted head", g.list,
                         pop_out.entry));
        end
      end
    end

    // Heads offered in the last cycle against the heads shown now
    for (int l = 0; l < 2 * NumClasses; l++) begin
      rq_head_t shown;
      bit granted_now;
      shown = shown_head(l);
      if (offer_valid && (shown.valid != offered[l].valid || shown.valid && shown != offered[l]))
      begin
        fail($sformatf("list %0d: head shown is not the one offered in the last cycle", l));
      end
      granted_now = pop.valid && int'(pop.cls) == l / 2 && int'(pop.dir) == l % 2;
      offered[l] = granted_now ? head_if_popped[l/2][l%2] : head_if_kept[l/2][l%2];
    end
    offer_valid = 1'b1;

    // Popped entries go to the tracker or the packer
    if (pop_valid) begin
      if (pop_out.req.dir == DirRead) begin
        read_jobs[pop_out.port].push_back('{entry: pop_out, line: int'(pop_out.req.addr[7:6])});
      end else begin
        write_jobs.push_back('{entry: pop_out, line: int'(pop_out.req.addr[7:6])});
      end
    end

    // Write lines land in memory under their strobes
    if (data_due.size() > 0 && data_due[0].due == cycle) begin
      data_due_t d;
      addr_t line_addr;
      d = data_due.pop_front();
      line_addr = {d.entry.req.addr[47:8], 8'd0} + addr_t'(d.line * LineBytes);
      for (int k = 0; k < LineBytes; k++) begin
        if (data_rd_strb[k]) written[line_addr+addr_t'(k)] = data_rd_data[8*k+:8];
      end
    end
    if (data_rd_en) begin
      job_t j;
      j = write_jobs[0];
      data_due.push_back('{due: cycle + WdataRdLatency, entry: j.entry, line: j.line});
      if (j.line == int'(j.entry.req.addr[7:6]) + int'(j.entry.req.lines_m1)) begin
        void'(write_jobs.pop_front());
        frees.push_back(j.entry.block);
        done_jobs[j.entry.port].push_back('{id: j.entry.req.id, resp: RespOkay,
                                          last: j.entry.req.piece.last, atomic: 1'b0});
      end else begin
        write_jobs[0].line++;
      end
    end
    cycle++;
  endtask

  task automatic step(int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      drive();
      @(posedge clk);
      sample ();
    end
  endtask

  function automatic int busy();
    int n;
    n = write_jobs.size() + data_due.size() + frees.size();
    for (int p = 0; p < NumPorts; p++) begin
      n += aw_queue[p].size() + ar_queue[p].size() + w_queue[p].size() + read_jobs[p].size() +
          done_jobs[p].size() + int'(awvalid[p]) + int'(arvalid[p]) + int'(wvalid[p]);
      for (int i = 0; i < NumIds; i++) begin
        n += expected_r[p][i].size() + expected_b[p][i].size();
      end
    end
    return n;
  endfunction

  // Every strobed byte of every write is in memory, and nothing else was written
  task automatic check_memory();
    int expected;
    expected = 0;
    foreach (bursts[b]) begin
      if (!bursts[b].write) continue;
      for (int i = 0; i <= bursts[b].len; i++) begin
        for (addr_t x = beat_addr(b, i); x <= beat_end(b, i); x++) begin
          if (bursts[b].wstrb[i][x[5:0]]) begin
            expected++;
            if (!written.exists(x)) begin
              fail($sformatf("burst %0d: byte %0h never written", b, x));
              return;
            end else if (written[x] !== bursts[b].wdata[i][8*x[5:0]+:8]) begin
              fail($sformatf("burst %0d: byte %0h wrong in memory", b, x));
              return;
            end
          end
        end
      end
    end
    if (written.num() != expected) begin
      fail($sformatf("%0d bytes written, %0d expected", written.num(), expected));
    end
    $display("memory: %0d bytes written as expected", expected);
  endtask

  initial begin
    int unsigned seed;
    int unsigned limit;
    errors = 0;
    cycle  = 0;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    cfg_ingress = '0;
    for (int q = 0; q < 16; q++) cfg_ingress.class_map[q] = class_t'(q % NumClasses);
    cfg_ingress.aperture_base = ApertureBase;
    cfg_ingress.aperture_mask = ApertureMask;
    cfg_ingress.node_lsb = 6'd32;
    cfg_rq = '0;
    for (int c = 0; c < NumClasses; c++) begin
      cfg_rq.min_headers[c] = RqEntryWidth'(8);
      cfg_rq.min_write_headers[c] = RqEntryWidth'(4);
      cfg_rq.min_blocks[c] = RqBlockWidth'(4);
    end
    // Port caps as large as the queue, so that only the class minimums bind
    for (int p = 0; p < NumPorts; p++) begin
      cfg_rq.port_read_headers[p] = (RqEntryWidth + 1)'(RqEntries);
      cfg_rq.port_write_headers[p] = (RqEntryWidth + 1)'(RqEntries);
      cfg_rq.port_blocks[p] = (RqBlockWidth + 1)'(RqBlocks);
    end
    next_write_page = WriteBase;
    awvalid = '0;
    arvalid = '0;
    wvalid = '0;
    rd_line_valid = '0;
    wr_done_valid = '0;
    rready = '0;
    bready = '0;
    pop = '0;
    inflight = '0;
    offer_valid = 1'b0;
    data_rd_en = 1'b0;
    pack_free_valid = 1'b0;
    aw_taken = '0;
    ar_taken = '0;
    w_taken = '0;
    rd_taken = '0;
    wd_taken = '0;
    for (int p = 0; p < NumPorts; p++) begin
      w_beat[p] = 0;
      for (int i = 0; i < NumIds; i++) r_beat[p][i] = 0;
    end
    grant_percent = 60;
    ready_percent = 70;

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int n = 0; n < 1500; n++) begin
      add_burst($urandom_range(NumPorts - 1), $urandom_range(1));
    end
    limit = 0;
    while (busy() != 0 && limit < 400000) begin
      step(1);
      limit++;
    end
    if (busy() != 0) fail("traffic did not finish");
    step(20);
    check_memory();

    // With nothing left, nothing may stay reserved or held in the queue
    if (u_req_queue.u_space.hdr_total_q != '0 || u_req_queue.u_space.blk_total_q != '0) begin
      fail($sformatf("%0d headers and %0d blocks still counted when idle",
                     u_req_queue.u_space.hdr_total_q, u_req_queue.u_space.blk_total_q));
    end

    if (errors == 0) begin
      $display("%0d bursts through four ports in %0d cycles", bursts.size(), cycle);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
