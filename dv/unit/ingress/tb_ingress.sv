// Ingress unit testbench

module tb_ingress;
  import tl_pkg::*;

  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned NumIds = 1 << AxiIdWidth;
  localparam addr_t ApertureBase = 48'h0000_4000_0000;
  localparam addr_t ApertureMask = 48'hffff_c000_0000;
  localparam int unsigned NodeLsb = 20;

  logic clk;
  logic rst_n;
  cfg_ingress_t cfg;

  logic s_awvalid;
  logic s_awready;
  logic [AxiIdWidth-1:0] s_awid;
  addr_t s_awaddr;
  axi_len_t s_awlen;
  axi_size_t s_awsize;
  logic [AxiBurstWidth-1:0] s_awburst;
  axi_prot_t s_awprot;
  axi_qos_t s_awqos;
  axi_atop_t s_awatop;
  logic s_wvalid;
  logic s_wready;
  line_t s_wdata;
  strb_t s_wstrb;
  logic s_wlast;
  logic s_bvalid;
  logic s_bready;
  logic [AxiIdWidth-1:0] s_bid;
  logic [AxiRespWidth-1:0] s_bresp;
  logic s_arvalid;
  logic s_arready;
  logic [AxiIdWidth-1:0] s_arid;
  addr_t s_araddr;
  axi_len_t s_arlen;
  axi_size_t s_arsize;
  logic [AxiBurstWidth-1:0] s_arburst;
  axi_prot_t s_arprot;
  axi_qos_t s_arqos;
  logic s_rvalid;
  logic s_rready;
  logic [AxiIdWidth-1:0] s_rid;
  line_t s_rdata;
  logic [AxiRespWidth-1:0] s_rresp;
  logic s_rlast;
  logic rq_req_valid;
  logic rq_req_ready;
  rq_req_t rq_req;
  rq_entry_t rq_alloc_entry;
  rq_block_t rq_alloc_block;
  logic rq_wdata_valid;
  logic rq_wdata_ready;
  rq_wdata_t rq_wdata;
  rq_rsv_t [1:0] rsv;
  logic [1:0] rsv_open;
  logic [1:0] rsv_grant;
  logic rd_line_valid;
  logic rd_line_ready;
  rd_line_t rd_line;
  logic wr_done_valid;
  logic wr_done_ready;
  wr_done_t wr_done;
  ingress_status_t status;

  tl_ingress #(
      .AxiIdWidth(AxiIdWidth),
      .PortIndex (0)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .s_awvalid_i     (s_awvalid),
      .s_awready_o     (s_awready),
      .s_awid_i        (s_awid),
      .s_awaddr_i      (s_awaddr),
      .s_awlen_i       (s_awlen),
      .s_awsize_i      (s_awsize),
      .s_awburst_i     (s_awburst),
      .s_awprot_i      (s_awprot),
      .s_awqos_i       (s_awqos),
      .s_awatop_i      (s_awatop),
      .s_wvalid_i      (s_wvalid),
      .s_wready_o      (s_wready),
      .s_wdata_i       (s_wdata),
      .s_wstrb_i       (s_wstrb),
      .s_wlast_i       (s_wlast),
      .s_bvalid_o      (s_bvalid),
      .s_bready_i      (s_bready),
      .s_bid_o         (s_bid),
      .s_bresp_o       (s_bresp),
      .s_arvalid_i     (s_arvalid),
      .s_arready_o     (s_arready),
      .s_arid_i        (s_arid),
      .s_araddr_i      (s_araddr),
      .s_arlen_i       (s_arlen),
      .s_arsize_i      (s_arsize),
      .s_arburst_i     (s_arburst),
      .s_arprot_i      (s_arprot),
      .s_arqos_i       (s_arqos),
      .s_rvalid_o      (s_rvalid),
      .s_rready_i      (s_rready),
      .s_rid_o         (s_rid),
      .s_rdata_o       (s_rdata),
      .s_rresp_o       (s_rresp),
      .s_rlast_o       (s_rlast),
      .rq_req_valid_o  (rq_req_valid),
      .rq_req_ready_i  (rq_req_ready),
      .rq_req_o        (rq_req),
      .rq_alloc_entry_i(rq_alloc_entry),
      .rq_alloc_block_i(rq_alloc_block),
      .rq_wdata_valid_o(rq_wdata_valid),
      .rq_wdata_ready_i(rq_wdata_ready),
      .rq_wdata_o      (rq_wdata),
      .rsv_o           (rsv),
      .rsv_open_i      (rsv_open),
      .rsv_grant_i     (rsv_grant),
      .rd_line_valid_i (rd_line_valid),
      .rd_line_ready_o (rd_line_ready),
      .rd_line_i       (rd_line),
      .wr_done_valid_i (wr_done_valid),
      .wr_done_ready_o (wr_done_ready),
      .wr_done_i       (wr_done),
      .status_o        (status)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  int unsigned cycle;
  int unsigned errors;

  // Sub-requests taken by the queue, for rate checks
  int unsigned accepts;
  int unsigned first_accept;
  int unsigned last_accept;

  // R and W beats, for rate checks. W is timed from its fifth beat, because the first beats
  // are offered before their burst has left as a sub-request.
  int unsigned r_beats;
  int unsigned first_r_beat;
  int unsigned last_r_beat;
  int unsigned w_beats;
  int unsigned first_w_beat;
  int unsigned last_w_beat;

  // Locally answered bursts reported to the counters, and bursts the model refuses
  int unsigned local_errors_seen;
  int unsigned local_errors_due;

  // Handshakes seen at the last edge
  bit aw_taken;
  bit ar_taken;
  bit w_taken;
  bit rd_taken;
  bit wd_taken;


  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Reference model of bursts and pieces
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    bit write;
    int id;
    addr_t addr;
    int len;
    int size;
    int burst;
    int qos;
    axi_atop_t atop;
    axi_resp_e error;
    int first_piece;
    int num_pieces;
    axi_resp_e worst;
    int cls;
    int rsv_cls;
    bit tracker_done;
    bit atomic_read_done;
    // Place in the order of acceptance on AW and AR
    int accepted;
    // W beats, filled when the burst is made
    line_t wdata[$];
    strb_t wstrb[$];
  } burst_t;

  typedef struct {
    int burst;
    addr_t start;
    addr_t finish;
    int first_beat;
    int beats;
    bit first;
    bit last;
    axi_resp_e resp;
  } piece_t;

  burst_t bursts[$];
  piece_t pieces[$];

  // Per direction, model pieces in the order the ingress must emit them
  int expected_pieces[2][$];
  // Per direction and ID, bursts in the order their responses must come, which is the order in
  // which AW and AR took them. A read and an atomic taken in the same cycle count the read as
  // the older.
  int expected_rsp[2][NumIds][$];
  int accept_count;

  function automatic addr_t beat_addr(int b, int i);
    addr_t bytes;
    addr_t aligned;
    addr_t container;
    addr_t base;
    bytes   = addr_t'(1) << bursts[b].size;
    aligned = bursts[b].addr & ~(bytes - 1);
    if (bursts[b].burst == BurstFixed || i == 0) begin
      return bursts[b].addr;
    end
    if (bursts[b].burst == BurstWrap) begin
      container = bytes * addr_t'(bursts[b].len + 1);
      base = bursts[b].addr & ~(container - 1);
      return base + ((bursts[b].addr - base + addr_t'(i) * bytes) % container);
    end
    return aligned + addr_t'(i) * bytes;
  endfunction

  function automatic addr_t beat_end(int b, int i);
    addr_t bytes;
    bytes = addr_t'(1) << bursts[b].size;
    return (beat_addr(b, i) & ~(bytes - 1)) + bytes - 1;
  endfunction

  function automatic bit is_atomic(int b);
    return bursts[b].write && bursts[b].atop[5:4] != AtopNone;
  endfunction

  // Expected local error, straight from the AXI and AXI5 rules
  function automatic axi_resp_e expected_error(int b);
    int size;
    int len;
    bit aligned;
    bit half_aligned;
    size = bursts[b].size;
    len = bursts[b].len;
    aligned = (bursts[b].addr % (1 << size)) == 0;
    half_aligned = size == 0 || (bursts[b].addr % (1 << (size - 1))) == 0;
    if ((bursts[b].addr & ApertureMask) != ApertureBase) return RespDecerr;
    if (bursts[b].write && !is_atomic(b) && bursts[b].atop != '0) return RespSlverr;
    if (is_atomic(b)) begin
      if (len != 0) return RespSlverr;
      if (bursts[b].atop == AtopCompare) begin
        if (size < 1 || size > 5 || !half_aligned) return RespSlverr;
        if (aligned && bursts[b].burst != BurstIncr) return RespSlverr;
        if (!aligned && bursts[b].burst != BurstWrap) return RespSlverr;
        return RespOkay;
      end
      if (bursts[b].atop[5:4] == AtopSwapCmp && bursts[b].atop != AtopSwap) return RespSlverr;
      if (size > 3 || !aligned || bursts[b].burst != BurstIncr) return RespSlverr;
      return RespOkay;
    end
    if (size > 6) return RespSlverr;
    case (bursts[b].burst)
      BurstFixed: if (len != 0) return RespSlverr;
      BurstIncr: if ((beat_end(b, len) >> 12) != (bursts[b].addr >> 12)) return RespSlverr;
      BurstWrap: begin
        if (!(len == 1 || len == 3 || len == 7 || len == 15) || !aligned) return RespSlverr;
      end
      default: return RespSlverr;
    endcase
    return RespOkay;
  endfunction

  // Group the beats into pieces: a new piece starts at a new 256-byte block or where the
  // addresses jump back at a wrap
  task automatic make_pieces(int b);
    bursts[b].first_piece = pieces.size();
    bursts[b].num_pieces  = 0;
    if (is_atomic(b)) begin
      pieces.push_back('{burst: b, start: bursts[b].addr,
                       finish: bursts[b].addr + (addr_t'(1) << bursts[b].size) - 1, first_beat: 0,
                       beats: 1, first: 1'b1, last: 1'b1, resp: RespOkay});
      bursts[b].num_pieces = 1;
      return;
    end
    for (int i = 0; i <= bursts[b].len; i++) begin
      addr_t a;
      a = beat_addr(b, i);
      if (i == 0 || (a >> 8) != (pieces[$].finish >> 8) || a < pieces[$].start) begin
        if (i != 0) begin
          pieces[$].last = 1'b0;
        end
        pieces.push_back('{burst: b, start: a, finish: beat_end(b, i), first_beat: i, beats: 1,
                         first: i == 0, last: 1'b1, resp: RespOkay});
        bursts[b].num_pieces++;
      end else begin
        pieces[$].finish = beat_end(b, i);
        pieces[$].beats++;
      end
    end
  endtask

  function automatic int cost_of(int p);
    int b;
    int bytes;
    b = pieces[p].burst;
    if (!is_atomic(b)) begin
      return int'(pieces[p].finish - pieces[p].start) + 1;
    end
    bytes = 1 << bursts[b].size;
    if (bursts[b].atop[5:4] == AtopStore) return bytes;
    if (bursts[b].atop == AtopCompare) return bytes + bytes / 2;
    return 2 * bytes;
  endfunction

  // Read data pattern of the remote memory
  function automatic logic [7:0] memory_byte(addr_t a);
    return a[7:0] ^ a[15:8] ^ 8'h5a;
  endfunction

  function automatic line_t memory_line(addr_t line_addr);
    line_t l;
    for (int k = 0; k < LineBytes; k++) begin
      l[8*k+:8] = memory_byte(line_addr + addr_t'(k));
    end
    return l;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // AXI master
  // ---------------------------------------------------------------------------------------------

  int aw_queue[$];
  int ar_queue[$];
  int w_queue[$];
  int w_beat;
  int r_beat[NumIds];
  // Burst on each address channel, by direction
  int presented[2];
  int ready_percent;
  int valid_percent;

  task automatic add_burst(bit write, int id, addr_t addr, int len, int size, int burst,
                           axi_atop_t atop);
    burst_t t;
    int b;
    t.write = write;
    t.id = id;
    t.addr = addr;
    t.len = len;
    t.size = size;
    t.burst = burst;
    t.qos = $urandom_range(15);
    t.atop = write ? atop : '0;
    t.worst = RespOkay;
    t.cls = -1;
    t.rsv_cls = -1;
    t.tracker_done = 1'b0;
    t.atomic_read_done = 1'b0;
    t.accepted = -1;
    t.num_pieces = 0;
    t.first_piece = 0;
    bursts.push_back(t);
    b = bursts.size() - 1;
    bursts[b].error = expected_error(b);
    if (bursts[b].error == RespOkay) begin
      make_pieces(b);
      for (
          int p = bursts[b].first_piece; p < bursts[b].first_piece + bursts[b].num_pieces; p++
      ) begin
        expected_pieces[write].push_back(p);
      end
    end
    if (write) begin
      for (int i = 0; i <= len; i++) begin
        line_t d;
        for (int k = 0; k < AxiDataWidth; k += 32) d[k+:32] = $urandom();
        bursts[b].wdata.push_back(d);
        bursts[b].wstrb.push_back({$urandom(), $urandom()} | {$urandom(), $urandom()});
      end
      aw_queue.push_back(b);
      w_queue.push_back(b);
    end else begin
      ar_queue.push_back(b);
    end
  endtask

  task automatic drive_master();
    if (aw_taken) s_awvalid = 1'b0;
    if (ar_taken) s_arvalid = 1'b0;
    if (w_taken) s_wvalid = 1'b0;
    if (!s_awvalid && aw_queue.size() > 0 && $urandom_range(99) < valid_percent) begin
      int b;
      b = aw_queue.pop_front();
      presented[DirWrite] = b;
      s_awvalid = 1'b1;
      s_awid = AxiIdWidth'(bursts[b].id);
      s_awaddr = bursts[b].addr;
      s_awlen = axi_len_t'(bursts[b].len);
      s_awsize = axi_size_t'(bursts[b].size);
      s_awburst = 2'(bursts[b].burst);
      s_awqos = axi_qos_t'(bursts[b].qos);
      s_awprot = 3'(b);
      s_awatop = bursts[b].atop;
    end
    if (!s_arvalid && ar_queue.size() > 0 && $urandom_range(99) < valid_percent) begin
      int b;
      b = ar_queue.pop_front();
      presented[DirRead] = b;
      s_arvalid = 1'b1;
      s_arid = AxiIdWidth'(bursts[b].id);
      s_araddr = bursts[b].addr;
      s_arlen = axi_len_t'(bursts[b].len);
      s_arsize = axi_size_t'(bursts[b].size);
      s_arburst = 2'(bursts[b].burst);
      s_arqos = axi_qos_t'(bursts[b].qos);
      s_arprot = 3'(b);
    end
    if (!s_wvalid && w_queue.size() > 0 && $urandom_range(99) < valid_percent) begin
      int b;
      b = w_queue[0];
      s_wvalid = 1'b1;
      s_wdata = bursts[b].wdata[w_beat];
      s_wstrb = bursts[b].wstrb[w_beat];
      s_wlast = w_beat == bursts[b].len;
    end
    s_rready = $urandom_range(99) < ready_percent;
    s_bready = $urandom_range(99) < ready_percent;
  endtask

  task automatic accept_burst(int b);
    bursts[b].accepted = accept_count++;
    if (bursts[b].write) begin
      expected_rsp[1][bursts[b].id].push_back(b);
    end
    if (!bursts[b].write || (is_atomic(b) && bursts[b].atop[5:4] != AtopStore)) begin
      expected_rsp[0][bursts[b].id].push_back(b);
    end
  endtask

  task automatic check_r();
    int id;
    int b;
    int i;
    addr_t a;
    addr_t finish;
    if (!(s_rvalid && s_rready)) return;
    id = int'(s_rid);
    if (expected_rsp[0][id].size() == 0) begin
      fail($sformatf("R for ID %0d without a burst", id));
      return;
    end
    b = expected_rsp[0][id][0];
    i = r_beat[id];
    if (bursts[b].error != RespOkay) begin
      if (s_rresp != bursts[b].error) fail($sformatf("R burst %0d: wrong local error", b));
    end else begin
      axi_resp_e expected;
      expected = RespOkay;
      for (
          int p = bursts[b].first_piece; p < bursts[b].first_piece + bursts[b].num_pieces; p++
      ) begin
        if (i >= pieces[p].first_beat && i < pieces[p].first_beat + pieces[p].beats) begin
          expected = pieces[p].resp;
        end
      end
      if (s_rresp != expected) begin
        fail($sformatf("R burst %0d beat %0d: RRESP %0d, expected %0d", b, i, s_rresp, expected));
      end
      a = beat_addr(b, i);
      finish = beat_end(b, i);
      for (addr_t x = a; x <= finish; x++) begin
        if (s_rdata[8*x[5:0]+:8] !== memory_byte(x)) begin
          fail($sformatf("R burst %0d beat %0d: byte %0h wrong", b, i, x));
          break;
        end
      end
    end
    if (s_rlast != (i == bursts[b].len)) begin
      fail($sformatf("R burst %0d beat %0d: RLAST %0d", b, i, s_rlast));
    end
    if (s_rlast) begin
      void'(expected_rsp[0][id].pop_front());
      r_beat[id] = 0;
    end else begin
      r_beat[id]++;
    end
  endtask

  task automatic check_b();
    int id;
    int b;
    if (!(s_bvalid && s_bready)) return;
    id = int'(s_bid);
    if (expected_rsp[1][id].size() == 0) begin
      fail($sformatf("B for ID %0d without a burst", id));
      return;
    end
    b = expected_rsp[1][id].pop_front();
    if (bursts[b].error != RespOkay) begin
      if (s_bresp != bursts[b].error) fail($sformatf("B burst %0d: wrong local error", b));
    end else if (s_bresp != bursts[b].worst) begin
      fail($sformatf("B burst %0d: resp %0d, expected %0d", b, s_bresp, bursts[b].worst));
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Request queue and tracker models
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    int piece;
    rq_entry_t entry;
    rq_block_t block;
    int next_line;
    int last_line;
    bit full;
  } write_slot_t;

  write_slot_t write_slots[$];
  int read_returns[$];
  int read_line;
  int write_returns[$];
  int atomic_returns[$];
  int entry_counter;
  int req_ready_percent;
  int wdata_ready_percent;
  int tracker_percent;
  int write_error_percent;
  int read_error_percent;

  // Expected W line of a piece, merged from the master's beats
  task automatic expected_line(int p, int line, output line_t data, output strb_t strb,
                               output bit last, output bit sparse);
    int b;
    addr_t lo;
    addr_t hi;
    b = pieces[p].burst;
    data = '0;
    strb = '0;
    for (int i = pieces[p].first_beat; i < pieces[p].first_beat + pieces[p].beats; i++) begin
      addr_t a;
      addr_t e;
      a = beat_addr(b, i);
      e = beat_end(b, i);
      if (is_atomic(b)) begin
        a = bursts[b].addr & ~((addr_t'(1) << bursts[b].size) - 1);
        e = a + (addr_t'(1) << bursts[b].size) - 1;
      end
      if (int'(a[7:6]) != line) continue;
      for (addr_t x = a; x <= e; x++) begin
        if (bursts[b].wstrb[i][x[5:0]]) begin
          strb[x[5:0]] = 1'b1;
          data[8*x[5:0]+:8] = bursts[b].wdata[i][8*x[5:0]+:8];
        end
      end
    end
    last = is_atomic(b) || line == int'(pieces[p].finish[7:6]);
    sparse = 1'b0;
    lo = pieces[p].start;
    hi = pieces[p].finish;
    if (is_atomic(b)) begin
      lo = bursts[b].addr & ~((addr_t'(1) << bursts[b].size) - 1);
      hi = lo + (addr_t'(1) << bursts[b].size) - 1;
    end
    // Sparse looks at every line of the piece
    for (int i = pieces[p].first_beat; i < pieces[p].first_beat + pieces[p].beats; i++) begin
      for (addr_t x = beat_addr(b, i); x <= beat_end(b, i); x++) begin
        if (x >= lo && x <= hi && !bursts[b].wstrb[i][x[5:0]]) sparse = 1'b1;
      end
    end
    if (is_atomic(b)) begin
      sparse = 1'b0;
      for (addr_t x = lo; x <= hi; x++) begin
        if (!bursts[b].wstrb[0][x[5:0]]) sparse = 1'b1;
      end
    end
  endtask

  // A burst keeps one class, and takes the class of an older burst of its ID and direction
  // while the tracker still holds that one
  int last_cls[2][NumIds];

  function automatic bit tracker_finished(int o);
    if (bursts[o].error != RespOkay) return 1'b1;
    if (is_atomic(o) && bursts[o].atop[5:4] != AtopStore && !bursts[o].atomic_read_done) begin
      return 1'b0;
    end
    return bursts[o].tracker_done;
  endfunction

  // An atomic runs alone on its ID: no other burst of the ID is with the tracker while it is.
  // Atomics also keep the order of acceptance with the other bursts of their ID, so when one of
  // the two is an atomic, a burst is not sent while an older one still owes its R to the
  // master or has not been sent. A B may wait in the port's spill register after its burst
  // counts as answered, so B is not looked at here.
  task automatic check_atomic_order(int b);
    int id;
    id = bursts[b].id;
    for (int dir = 0; dir < 2; dir++) begin
      for (int i = 0; i < expected_rsp[dir][id].size(); i++) begin
        int o;
        bit older;
        o = expected_rsp[dir][id][i];
        if (o == b || !(is_atomic(b) || is_atomic(o))) continue;
        older = bursts[o].accepted < bursts[b].accepted;
        if (bursts[o].cls >= 0 && !tracker_finished(o)) begin
          fail($sformatf("burst %0d sent while burst %0d of ID %0d is outstanding", b, o, id));
        end else if (older && dir == DirRead) begin
          fail($sformatf("burst %0d sent before the R of the older burst %0d of ID %0d", b, o, id));
        end else if (older && bursts[o].error == RespOkay && bursts[o].cls < 0) begin
          fail($sformatf("burst %0d sent ahead of the older burst %0d of ID %0d", b, o, id));
        end
      end
    end
  endtask

  task automatic check_class(int b, class_t cls);
    int dir;
    int id;
    int older;
    bit any_older;
    dir = int'(bursts[b].write);
    id  = bursts[b].id;
    if (bursts[b].cls >= 0) begin
      if (int'(cls) != bursts[b].cls) fail($sformatf("burst %0d changed class", b));
      return;
    end
    bursts[b].cls = int'(cls);
    older = -1;
    any_older = 1'b0;
    for (int i = 0; i < expected_rsp[dir][id].size(); i++) begin
      int o;
      o = expected_rsp[dir][id][i];
      if (o == b) break;
      if (bursts[o].error == RespOkay && bursts[o].cls >= 0) begin
        any_older = 1'b1;
        if (!bursts[o].tracker_done) older = o;
      end
    end
    if (older >= 0 && int'(cls) != bursts[older].cls) begin
      fail($sformatf(
           "burst %0d class %0d, older burst %0d has %0d", b, cls, older, bursts[older].cls));
    end
    // With nothing older left the map decides, unless the previous burst of the ID finished
    // between this burst's start and its first piece reaching the queue
    if (!any_older && cls != cfg.class_map[bursts[b].qos] && int'(cls) != last_cls[dir][id]) begin
      fail($sformatf("burst %0d class %0d, map gives %0d", b, cls, cfg.class_map[bursts[b].qos]));
    end
    last_cls[dir][id] = int'(cls);
  endtask

  task automatic check_req();
    int dir;
    int p;
    int b;
    rq_req_t r;
    if (!(rq_req_valid && rq_req_ready)) return;
    r   = rq_req;
    dir = int'(r.dir);
    if (expected_pieces[dir].size() == 0) begin
      fail("sub-request without an expected piece");
      return;
    end
    p = expected_pieces[dir].pop_front();
    b = pieces[p].burst;
    if (r.addr !== pieces[p].start || int'(r.bytes_m1) != int'(pieces[p].finish - pieces[p].start)
        || r.lines_m1 !== (is_atomic(
            b
        ) ? '0 : line_index_t'(pieces[p].finish[7:6] - pieces[p].start[7:6])) || r.id !==
            axi_id_t'(bursts[b].id) || r.size !== axi_size_t'(bursts[b].size) || r.piece.offset !==
            pieces[p].start[7:0] || r.piece.size !== axi_size_t'(bursts[b].size) ||
            int'(r.piece.beats_m1) != pieces[p].beats - 1 || r.piece.first !== pieces[p].first ||
            r.piece.last !== pieces[p].last || int'(r.cost) != cost_of(
            p
        ) || r.atomic !== is_atomic(
            b
        ) || r.atop !== bursts[b].atop || r.prot !== 3'(b) ||
            r.dst_node !== node_t'(bursts[b].addr >> NodeLsb)) begin
      fail($sformatf("burst %0d piece %0d: sub-request %p", b, p, r));
    end
    check_class(b, r.cls);
    check_atomic_order(b);
    if (bursts[b].rsv_cls < 0) begin
      fail($sformatf("burst %0d piece %0d: no reservation", b, p));
    end else begin
      if (int'(r.cls) != bursts[b].rsv_cls) begin
        fail($sformatf("burst %0d: piece of class %0d, reserved in class %0d", b, r.cls,
                       bursts[b].rsv_cls));
      end
      reserved[bursts[b].rsv_cls]--;
      if (reserved[bursts[b].rsv_cls] < 0) begin
        fail($sformatf("class %0d: more pieces than reserved", bursts[b].rsv_cls));
      end
    end
    if (dir == DirRead) begin
      read_returns.push_back(p);
    end else begin
      write_slots.push_back('{piece: p, entry: rq_alloc_entry, block: rq_alloc_block,
                            next_line: int'(pieces[p].start[7:6]),
                            last_line: int'(pieces[p].finish[7:6]), full: 1'b0});
      if (is_atomic(b)) begin
        write_slots[$].next_line = int'(bursts[b].addr[7:6]);
        write_slots[$].last_line = write_slots[$].next_line;
      end
    end
  endtask

  // Lines of one write piece arrive in order, pieces in order
  task automatic check_wdata();
    write_slot_t s;
    line_t data;
    strb_t strb;
    bit last;
    bit sparse;
    int slot;
    if (!(rq_wdata_valid && rq_wdata_ready)) return;
    slot = -1;
    for (int i = 0; i < write_slots.size(); i++) begin
      if (!write_slots[i].full) begin
        slot = i;
        break;
      end
    end
    if (slot < 0) begin
      fail("write line without a write piece");
      return;
    end
    s = write_slots[slot];
    expected_line(s.piece, s.next_line, data, strb, last, sparse);
    if (rq_wdata.entry !== s.entry || rq_wdata.block !== s.block ||
        int'(rq_wdata.line) != s.next_line || rq_wdata.strb !== strb ||
        ((rq_wdata.data ^ data) & byte_mask(
            strb
        )) != '0 || rq_wdata.last !== last || (last && rq_wdata.sparse !== sparse)) begin
      fail($sformatf(
           "piece %0d line %0d: write line wrong (strb %h expected %h)",
           s.piece,
           s.next_line,
           rq_wdata.strb,
           strb
           ));
    end
    if (last) begin
      int p;
      int b;
      p = s.piece;
      b = pieces[p].burst;
      write_returns.push_back(p);
      if (is_atomic(b) && bursts[b].atop[5:4] != AtopStore) begin
        atomic_returns.push_back(p);
      end
      write_slots.delete(slot);
    end else begin
      write_slots[slot].next_line++;
    end
  endtask

  // Expand a byte mask into a bit mask
  function automatic line_t byte_mask(strb_t strb);
    line_t m;
    for (int k = 0; k < LineBytes; k++) m[8*k+:8] = {8{strb[k]}};
    return m;
  endfunction

  task automatic drive_models();
    if (rd_taken) rd_line_valid = 1'b0;
    if (wd_taken) wr_done_valid = 1'b0;
    rq_req_ready   = $urandom_range(99) < req_ready_percent;
    rq_wdata_ready = $urandom_range(99) < wdata_ready_percent;
    rq_alloc_entry = rq_entry_t'(entry_counter);
    rq_alloc_block = rq_block_t'(entry_counter);
    if (!rd_line_valid && $urandom_range(99) < tracker_percent) begin
      // Atomic read data goes first once its write line is in, between whole pieces
      if (atomic_returns.size() > 0 && read_line == 0) begin
        int p;
        int b;
        p = atomic_returns[0];
        b = pieces[p].burst;
        rd_line_valid = 1'b1;
        rd_line = '{
            id: axi_id_t'(bursts[b].id),
            data: memory_line({bursts[b].addr[47:6], 6'd0}),
            resp: RespOkay,
            piece: '{
                offset: bursts[b].addr[7:0],
                size: axi_size_t'(bursts[b].size),
                beats_m1: '0,
                first: 1'b1,
                last: 1'b1
            },
            line_last: 1'b1,
            atomic: 1'b1
        };
      end else if (read_returns.size() > 0) begin
        int p;
        int b;
        addr_t line_addr;
        p = read_returns[0];
        b = pieces[p].burst;
        line_addr = {pieces[p].start[47:8], 8'd0} + addr_t'((int'(pieces[p].start[7:6]) +
                                                             read_line) * LineBytes);
        // A poisoned response carries its code on every line of the piece
        if (read_line == 0) begin
          pieces[p].resp = RespOkay;
          if ($urandom_range(99) < read_error_percent) begin
            pieces[p].resp = ($urandom_range(1) == 0) ? RespSlverr : RespDecerr;
          end
        end
        rd_line_valid = 1'b1;
        rd_line = '{
            id: axi_id_t'(bursts[b].id),
            data: memory_line(line_addr),
            resp: pieces[p].resp,
            piece: '{
                offset: pieces[p].start[7:0],
                size: axi_size_t'(bursts[b].size),
                beats_m1: axi_len_t'(pieces[p].beats - 1),
                first: pieces[p].first,
                last: pieces[p].last
            },
            line_last: line_addr[7:6] == pieces[p].finish[7:6],
            atomic: 1'b0
        };
      end
    end
    if (!wr_done_valid && write_returns.size() > 0 && $urandom_range(99) < tracker_percent) begin
      int p;
      int b;
      p = write_returns[0];
      b = pieces[p].burst;
      wr_done_valid = 1'b1;
      wr_done = '{
          id: axi_id_t'(bursts[b].id),
          resp: ($urandom_range(99) < write_error_percent) ? RespSlverr : RespOkay,
          last: pieces[p].last,
          atomic: is_atomic(b)
      };
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Request queue space
  // ---------------------------------------------------------------------------------------------

  // The queue's side hands out open grants and grants for a waiting burst at random. We count
  // the pieces reserved per class and take one off for every sub-request, so a burst taken
  // without a reservation, or with the wrong count or class, shows up as a piece without a
  // reservation, a count below zero or a count left over once the port is idle.
  int open_percent;
  int grant_percent;
  int reserved[NumClasses];
  bit held[2];
  int held_cls[2];
  int held_count[2];
  bit taken_due[2];
  int taken_burst[2];
  int reservations;

  function automatic int pieces_needed(int b);
    return (bursts[b].error != RespOkay) ? 0 : bursts[b].num_pieces;
  endfunction

  task automatic drive_space();
    for (int d = 0; d < 2; d++) begin
      rsv_open[d]  = $urandom_range(99) < open_percent;
      rsv_grant[d] = !rsv_open[d] && rsv[d].offer && ($urandom_range(99) < grant_percent);
    end
  endtask

  task automatic reserve(int b, int cls, int count);
    if (count != pieces_needed(b)) begin
      fail($sformatf("burst %0d reserved %0d pieces, it needs %0d", b, count, pieces_needed(b)));
    end
    bursts[b].rsv_cls = cls;
    reserved[cls] += count;
    reservations++;
  endtask

  task automatic reset_space();
    for (int c = 0; c < NumClasses; c++) reserved[c] = 0;
    held = '{0, 0};
    taken_due = '{0, 0};
  endtask

  // Reports of the port at this edge, and the handshakes of the cycle
  task automatic check_space(bit [1:0] taken_now);
    for (int d = 0; d < 2; d++) begin
      int b;
      b = presented[d];
      if (taken_due[d]) begin
        if (!rsv[d].taken) begin
          fail($sformatf("direction %0d: no taken report after an open grant", d));
        end else begin
          reserve(taken_burst[d], int'(rsv[d].cls), int'(rsv[d].count));
        end
      end else if (rsv[d].taken) begin
        fail($sformatf("direction %0d: taken report without a burst taken on an open grant", d));
      end
      taken_due[d] = 1'b0;

      if (rsv[d].offer) begin
        if (!(d == DirWrite ? s_awvalid : s_arvalid)) begin
          fail($sformatf("direction %0d: offer without a burst", d));
        end else if (int'(rsv[d].count) != pieces_needed(b)) begin
          fail($sformatf("burst %0d offered with %0d pieces, it needs %0d", b, rsv[d].count,
                         pieces_needed(b)));
        end
      end
      if (rsv_grant[d]) begin
        held[d] = 1'b1;
        held_cls[d] = int'(rsv[d].cls);
        held_count[d] = int'(rsv[d].count);
      end
      if (taken_now[d]) begin
        if (held[d]) begin
          reserve(b, held_cls[d], held_count[d]);
          held[d] = 1'b0;
        end else if (rsv_open[d]) begin
          taken_due[d] = 1'b1;
          taken_burst[d] = b;
        end else begin
          fail($sformatf("burst %0d taken without a reservation", b));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Cycle loop: drive after the edge, sample before the next
  // ---------------------------------------------------------------------------------------------

  // Read at the edge, before anything changes; inputs are changed only in drive
  task automatic sample ();
    check_req();
    check_wdata();
    check_r();
    check_b();
    if (rq_req_valid && rq_req_ready) begin
      entry_counter++;
      if (accepts == 0) first_accept = cycle;
      last_accept = cycle;
      accepts++;
    end
    aw_taken = s_awvalid && s_awready;
    ar_taken = s_arvalid && s_arready;
    w_taken  = s_wvalid && s_wready;
    check_space({aw_taken, ar_taken});
    if (ar_taken) accept_burst(presented[DirRead]);
    if (aw_taken) accept_burst(presented[DirWrite]);
    local_errors_seen += int'(status.local_errors);
    if (aw_taken && bursts[presented[DirWrite]].error != RespOkay) local_errors_due++;
    if (ar_taken && bursts[presented[DirRead]].error != RespOkay) local_errors_due++;
    if (s_rvalid && s_rready) begin
      if (r_beats == 0) first_r_beat = cycle;
      last_r_beat = cycle;
      r_beats++;
    end
    if (w_taken) begin
      if (w_beats == 4) first_w_beat = cycle;
      last_w_beat = cycle;
      w_beats++;
    end
    rd_taken = rd_line_valid && rd_line_ready;
    wd_taken = wr_done_valid && wr_done_ready;
    if (w_taken) begin
      if (s_wlast) begin
        void'(w_queue.pop_front());
        w_beat = 0;
      end else begin
        w_beat++;
      end
    end
    if (rd_taken) begin
      if (rd_line.atomic) begin
        int p;
        p = atomic_returns.pop_front();
        bursts[pieces[p].burst].atomic_read_done = 1'b1;
      end else if (rd_line.line_last) begin
        int p;
        p = read_returns.pop_front();
        if (pieces[p].last) bursts[pieces[p].burst].tracker_done = 1'b1;
        read_line = 0;
      end else begin
        read_line++;
      end
    end
    if (wd_taken) begin
      int p;
      int b;
      p = write_returns.pop_front();
      b = pieces[p].burst;
      if (wr_done.resp > bursts[b].worst) bursts[b].worst = wr_done.resp;
      if (pieces[p].last) bursts[b].tracker_done = 1'b1;
    end
    cycle++;
  endtask

  // One process drives and samples every cycle, and the tests below only set its knobs and
  // count cycles. This keeps the model code in one place in the compiled testbench.
  bit   loop_on;
  event sampled;

  always begin
    @(negedge clk);
    if (loop_on) begin
      drive_master();
      drive_models();
      drive_space();
    end
    @(posedge clk);
    if (loop_on) begin
      sample ();
    end
    ->sampled;
  end

  task automatic step(int unsigned cycles);
    repeat (cycles) @(sampled);
  endtask

  function automatic int outstanding();
    int n;
    n = aw_queue.size() + ar_queue.size() + w_queue.size() + read_returns.size() +
        write_returns.size() + atomic_returns.size() + write_slots.size();
    for (int d = 0; d < 2; d++) begin
      for (int i = 0; i < NumIds; i++) begin
        n += expected_rsp[d][i].size();
      end
    end
    return n + int'(s_awvalid) + int'(s_arvalid) + int'(s_wvalid);
  endfunction

  task automatic run_until_idle(string what);
    int unsigned limit;
    limit = 0;
    while (outstanding() != 0 && limit < 200000) begin
      step(1);
      limit++;
    end
    if (outstanding() != 0) begin
      fail($sformatf("%s: traffic did not finish", what));
    end
    step(10);
    if (expected_pieces[0].size() != 0 || expected_pieces[1].size() != 0) begin
      fail($sformatf("%s: pieces never sent", what));
    end
    for (int c = 0; c < NumClasses; c++) begin
      if (reserved[c] != 0) begin
        fail($sformatf("%s: class %0d has %0d pieces reserved when idle", what, c, reserved[c]));
      end
    end
    if (held != '{0, 0}) fail($sformatf("%s: a grant is held when idle", what));
    if (local_errors_seen != local_errors_due) begin
      fail($sformatf("%s: %0d local errors counted, %0d bursts refused", what, local_errors_seen,
                     local_errors_due));
    end
    $display("%s: done at cycle %0d", what, cycle);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------------

  localparam addr_t Base = ApertureBase;

  task automatic directed();
    // INCR full lines, aligned and unaligned
    add_burst(0, 1, Base + 'h000, 3, 6, BurstIncr, '0);
    add_burst(0, 1, Base + 'h0f0, 5, 6, BurstIncr, '0);
    add_burst(1, 2, Base + 'h1c0, 7, 6, BurstIncr, '0);
    // Narrow INCR crossing a 256-byte boundary
    add_burst(0, 3, Base + 'h2f2, 20, 2, BurstIncr, '0);
    add_burst(1, 3, Base + 'h3f9, 30, 0, BurstIncr, '0);
    add_burst(1, 4, Base + 'h4e4, 40, 3, BurstIncr, '0);
    // WRAP, starting mid container and at its start
    add_burst(0, 5, Base + 'h5c0, 15, 6, BurstWrap, '0);
    add_burst(0, 5, Base + 'h640, 3, 6, BurstWrap, '0);
    add_burst(1, 6, Base + 'h7a8, 15, 3, BurstWrap, '0);
    add_burst(1, 6, Base + 'h880, 7, 6, BurstWrap, '0);
    // FIXED single beat, and longer (refused)
    add_burst(0, 7, Base + 'h904, 0, 2, BurstFixed, '0);
    add_burst(0, 7, Base + 'h904, 3, 2, BurstFixed, '0);
    add_burst(1, 7, Base + 'h908, 2, 2, BurstFixed, '0);
    add_burst(1, 7, Base + 'h908, 0, 3, BurstFixed, '0);
    // Crossing 4 KiB (refused), then right up to the page end
    add_burst(0, 8, Base + 'hfc0, 1, 6, BurstIncr, '0);
    add_burst(1, 8, Base + 'h1fc0, 3, 6, BurstIncr, '0);
    add_burst(0, 8, Base + 'h2f00, 3, 6, BurstIncr, '0);
    // Outside the aperture
    add_burst(0, 9, 48'h0000_8000_0000, 0, 6, BurstIncr, '0);
    add_burst(1, 9, 48'h0001_4000_0000, 1, 6, BurstIncr, '0);
    // Oversized beats (refused)
    add_burst(0, 10, Base + 'h3000, 0, 7, BurstIncr, '0);
    // Atomics: store, load, swap, compare in both burst forms, and malformed ones
    add_burst(1, 11, Base + 'h4008, 0, 3, BurstIncr, 6'b010000);
    add_burst(1, 11, Base + 'h4010, 0, 2, BurstIncr, 6'b100001);
    add_burst(0, 10, Base + 'h4010, 0, 2, BurstIncr, '0);
    add_burst(1, 12, Base + 'h4020, 0, 3, BurstIncr, AtopSwap);
    add_burst(1, 12, Base + 'h4040, 0, 4, BurstIncr, AtopCompare);
    add_burst(1, 12, Base + 'h4068, 0, 4, BurstWrap, AtopCompare);
    add_burst(1, 13, Base + 'h4080, 1, 3, BurstIncr, 6'b010000);
    add_burst(1, 13, Base + 'h4084, 0, 3, BurstIncr, 6'b100000);
    add_burst(1, 13, Base + 'h40c0, 0, 4, BurstIncr, AtopSwap);
    add_burst(1, 13, Base + 'h40c0, 0, 3, BurstIncr, 6'b110010);
    // AWATOP that names no atomic kind
    add_burst(1, 13, Base + 'h4100, 1, 6, BurstIncr, 6'b000011);
    // Refused reads behind and ahead of good ones on one ID
    add_burst(0, 14, Base + 'h5000, 15, 6, BurstIncr, '0);
    add_burst(0, 14, Base + 'h5000, 3, 6, BurstFixed, '0);
    add_burst(0, 14, Base + 'h5100, 3, 6, BurstIncr, '0);
    add_burst(1, 14, Base + 'h5200, 3, 6, BurstIncr, '0);
    add_burst(1, 14, Base + 'h5200, 3, 6, BurstWrap, '0);
    add_burst(1, 14, Base + 'h5300, 0, 6, BurstIncr, '0);
    // Atomics behind long bursts of their ID
    add_burst(1, 12, Base + 'h6000, 15, 6, BurstIncr, '0);
    add_burst(1, 12, Base + 'h6400, 0, 3, BurstIncr, 6'b010000);
    add_burst(0, 10, Base + 'h6800, 15, 6, BurstIncr, '0);
    add_burst(1, 10, Base + 'h6c00, 0, 3, BurstIncr, 6'b010000);
    add_burst(1, 10, Base + 'h6d00, 3, 6, BurstIncr, '0);
  endtask

  task automatic random_bursts(int count);
    for (int n = 0; n < count; n++) begin
      bit write;
      int size;
      int len;
      int burst;
      addr_t addr;
      axi_atop_t atop;
      write = $urandom_range(1);
      size = $urandom_range(6);
      burst = ($urandom_range(9) < 7) ?
          BurstIncr : (($urandom_range(1) == 0) ? BurstWrap : BurstFixed);
      len = (burst == BurstWrap) ? ((2 << $urandom_range(3)) - 1) : (burst == BurstFixed) ?
          (($urandom_range(7) == 0) ? 1 : 0) :
          ($urandom_range(3) == 0 ? $urandom_range(255) : $urandom_range(15));
      if (size == 6 && len > 63) len = len % 64;
      addr = Base + addr_t'($urandom_range('h3fff));
      if ($urandom_range(1) == 0) addr = addr & ~((addr_t'(1) << size) - 1);
      if ($urandom_range(49) == 0) addr = addr ^ 48'h0010_0000_0000;
      atop = '0;
      if (write && $urandom_range(15) == 0) begin
        atop  = $urandom_range(3) == 0 ? AtopCompare : {2'($urandom_range(3, 1)), 4'($urandom())};
        len   = 0;
        size  = $urandom_range(5);
        burst = BurstIncr;
      end
      add_burst(write, $urandom_range(NumIds - 1), addr, len, size, burst, atop);
    end
  endtask

  // Atomics that wait at the AW head for older bursts of their ID, with the tracker holding
  // every answer long enough for the younger bursts to overtake if they could
  task automatic atomic_order();
    set_pace(100, 100);

    // A read behind an AtomicLoad that waits for a write
    tracker_percent = 0;
    add_burst(1, 1, Base + 'h3000, 0, 6, BurstIncr, '0);
    step(20);
    add_burst(1, 1, Base + 'h1000, 0, 3, BurstIncr, 6'h2d);
    step(50);
    add_burst(0, 1, Base + 'h2000, 0, 6, BurstIncr, '0);
    step(300);
    tracker_percent = 100;
    run_until_idle("read behind a waiting atomic");

    // The same with a refused atomic, misaligned
    tracker_percent = 0;
    add_burst(1, 2, Base + 'h3000, 0, 6, BurstIncr, '0);
    step(20);
    add_burst(1, 2, Base + 'h1004, 0, 3, BurstIncr, 6'h2d);
    step(50);
    add_burst(0, 2, Base + 'h2000, 0, 6, BurstIncr, '0);
    step(300);
    tracker_percent = 100;
    run_until_idle("read behind a waiting refused atomic");

    // An older read that has started, and one still queued behind a read the queue does not
    // take, both go ahead of the atomic, and a younger read waits for it
    tracker_percent = 0;
    add_burst(0, 3, Base + 'h5000, 15, 6, BurstIncr, '0);
    step(5);
    add_burst(1, 3, Base + 'h1010, 0, 3, BurstIncr, AtopSwap);
    step(5);
    add_burst(0, 3, Base + 'h2040, 0, 6, BurstIncr, '0);
    step(300);
    tracker_percent = 100;
    run_until_idle("atomic between two reads");
    req_ready_percent = 0;
    add_burst(0, 7, Base + 'h6000, 15, 6, BurstIncr, '0);
    step(3);
    add_burst(0, 3, Base + 'h2080, 0, 6, BurstIncr, '0);
    step(3);
    add_burst(1, 3, Base + 'h1020, 0, 2, BurstIncr, 6'h24);
    step(3);
    add_burst(0, 3, Base + 'h20c0, 0, 6, BurstIncr, '0);
    step(50);
    req_ready_percent = 100;
    run_until_idle("atomic behind a queued read");

    // Two atomics and a write behind a held write, then a read
    tracker_percent = 0;
    add_burst(1, 4, Base + 'h3000, 1, 6, BurstIncr, '0);
    step(20);
    add_burst(1, 4, Base + 'h1048, 0, 4, BurstWrap, AtopCompare);
    add_burst(1, 4, Base + 'h1050, 0, 3, BurstIncr, 6'h1a);
    add_burst(1, 4, Base + 'h3100, 0, 6, BurstIncr, '0);
    step(10);
    add_burst(0, 4, Base + 'h2000, 3, 6, BurstIncr, '0);
    step(300);
    tracker_percent = 100;
    run_until_idle("two atomics and a write, then a read");

    // An atomic and a read of one ID presented in the same cycle
    for (int round = 0; round < 8; round++) begin
      add_burst(1, 6, Base + 'h1100 + addr_t'(16 * round), 0, 3, BurstIncr, AtopSwap);
      add_burst(0, 6, Base + 'h2100 + addr_t'(64 * round), 0, 6, BurstIncr, '0);
      step(2);
    end
    run_until_idle("atomic and read together");
  endtask

  task automatic set_pace(int valid, int ready);
    valid_percent = valid;
    ready_percent = ready == 100 ? 100 : ready + 10;
    open_percent = ready == 100 ? 100 : ready;
    grant_percent = ready == 100 ? 100 : 50;
    req_ready_percent = ready;
    wdata_ready_percent = ready == 100 ? 100 : ready + 10;
    tracker_percent = ready;
  endtask

  // Throw away everything in flight, hold reset for a few cycles and check that no channel
  // takes a transfer meanwhile. The master has valid up at the first cycle after reset.
  task automatic reset_in_traffic();
    @(sampled);
    loop_on = 1'b0;
    rst_n   = 1'b0;
    aw_queue.delete();
    ar_queue.delete();
    w_queue.delete();
    write_slots.delete();
    read_returns.delete();
    write_returns.delete();
    atomic_returns.delete();
    for (int d = 0; d < 2; d++) begin
      expected_pieces[d].delete();
      for (int i = 0; i < NumIds; i++) begin
        expected_rsp[d][i].delete();
      end
    end
    for (int i = 0; i < NumIds; i++) begin
      r_beat[i] = 0;
    end
    w_beat = 0;
    read_line = 0;
    reset_space();
    s_awvalid = 1'b1;
    s_arvalid = 1'b1;
    s_wvalid = 1'b1;
    rsv_open = '1;
    rsv_grant = '0;
    rd_line_valid = 1'b0;
    wr_done_valid = 1'b0;
    rq_req_ready = 1'b1;
    rq_wdata_ready = 1'b1;
    repeat (3) begin
      @(posedge clk);
      if (s_awready || s_arready || s_wready) begin
        fail("a channel took a transfer in reset");
      end
    end
    // Release between edges, so the next cycle is the first after reset
    #1;
    s_awvalid = 1'b0;
    s_arvalid = 1'b0;
    s_wvalid = 1'b0;
    aw_taken = 1'b0;
    ar_taken = 1'b0;
    w_taken = 1'b0;
    rd_taken = 1'b0;
    wd_taken = 1'b0;
    rst_n = 1'b1;
    loop_on = 1'b1;
    local_errors_seen = 0;
    local_errors_due = 0;
  endtask

  initial begin
    string test;
    int unsigned seed;
    errors = 0;
    cycle  = 0;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    cfg = '0;
    for (int q = 0; q < 16; q++) begin
      cfg.class_map[q] = class_t'(q % NumClasses);
    end
    cfg.aperture_base = ApertureBase;
    cfg.aperture_mask = ApertureMask;
    cfg.node_lsb = 6'(NodeLsb);

    s_awvalid = 1'b0;
    s_arvalid = 1'b0;
    s_wvalid = 1'b0;
    s_rready = 1'b0;
    s_bready = 1'b0;
    rq_req_ready = 1'b0;
    rq_wdata_ready = 1'b0;
    rd_line_valid = 1'b0;
    wr_done_valid = 1'b0;
    rsv_open = '0;
    rsv_grant = '0;
    reset_space();
    reservations = 0;
    local_errors_seen = 0;
    local_errors_due = 0;
    w_beat = 0;
    read_line = 0;
    entry_counter = 0;
    accept_count = 0;
    for (int i = 0; i < NumIds; i++) begin
      r_beat[i] = 0;
      last_cls[0][i] = -1;
      last_cls[1][i] = -1;
    end
    write_error_percent = 10;
    read_error_percent = 10;

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n   = 1'b1;
    loop_on = 1'b1;

    if (!$value$plusargs("TEST=%s", test)) begin
      test = "split";
    end

    if (test == "split") begin
      // A refused write and a refused read dropped in one cycle count two
      set_pace(100, 100);
      add_burst(1, 2, Base + 'h100, 3, 6, BurstFixed, '0);
      add_burst(0, 3, Base + 'h200, 3, 6, BurstFixed, '0);
      run_until_idle("two refused bursts");

      // Directed cases, everything always ready
      directed();
      run_until_idle("directed");

      // Directed again under backpressure everywhere
      set_pace(60, 40);
      directed();
      run_until_idle("directed with backpressure");

      // An atomic arriving while a read of its ID is still out
      add_burst(0, 10, Base + 'h7000, 15, 6, BurstIncr, '0);
      step(8);
      add_burst(1, 10, Base + 'h7400, 0, 2, BurstIncr, 6'b010011);
      add_burst(1, 10, Base + 'h7500, 1, 6, BurstIncr, '0);
      run_until_idle("atomic behind a read");
    end

    if (test == "atomic_order") begin
      atomic_order();
    end

    // Single-line bursts leave as one sub-request per cycle, reads alone and writes alone
    if (test == "rate") begin
      for (int write = 0; write < 2; write++) begin
        set_pace(100, 100);
        accepts = 0;
        for (int i = 0; i < 64; i++) begin
          add_burst(write, i % NumIds, Base + 'h8000 + addr_t'(64 * i), 0, 6, BurstIncr, '0);
        end
        run_until_idle(write ? "write rate" : "read rate");
        if (accepts != 64 || last_accept - first_accept + 1 != 64) begin
          fail($sformatf("%0d sub-requests in %0d cycles", accepts, last_accept - first_accept + 1
               ));
        end
      end

      // Full-line bursts move one R beat and one W beat per cycle
      set_pace(100, 100);
      r_beats = 0;
      w_beats = 0;
      for (int i = 0; i < 4; i++) begin
        add_burst(0, i, Base + 'h9000 + addr_t'(1024 * i), 15, 6, BurstIncr, '0);
        add_burst(1, i, Base + 'hA000 + addr_t'(1024 * i), 15, 6, BurstIncr, '0);
      end
      run_until_idle("beat rate");
      if (r_beats != 64 || last_r_beat - first_r_beat + 1 != 64) begin
        fail($sformatf("%0d R beats in %0d cycles", r_beats, last_r_beat - first_r_beat + 1));
      end
      if (w_beats != 64 || last_w_beat - first_w_beat + 1 != 60) begin
        fail($sformatf(
             "%0d W beats, the last 60 in %0d cycles", w_beats, last_w_beat - first_w_beat + 1));
      end
    end

    if (test == "reset") begin
      // Reset with bursts in every stage, bursts waiting at the first cycle after it
      for (int round = 0; round < 4; round++) begin
        set_pace(70, 50);
        random_bursts(60);
        step(100 + $urandom_range(200));
        reset_in_traffic();
        set_pace(100, 50);
        directed();
        step(1);
        set_pace(70, 50);
        run_until_idle($sformatf("after reset %0d", round));
      end
    end

    // Long stalls of R and B, of the queue's line input and of the tracker, one at a time,
    // so that every buffer of the port fills up and drains while local errors are mixed in
    if (test == "stall") begin
      int phase;
      phase = 0;
      random_bursts(400);
      while (outstanding() != 0 && phase < 4000) begin
        set_pace(90, 90);
        case (phase % 5)
          0: ready_percent = 0;
          1: wdata_ready_percent = 0;
          2: tracker_percent = 0;
          3: begin
            open_percent  = 0;
            grant_percent = 5;
          end
          default: ;
        endcase
        step(20 + $urandom_range(40));
        phase++;
      end
      set_pace(90, 90);
      run_until_idle("stall");
    end

    // Random bursts
    set_pace(60, 40);
    random_bursts(600);
    run_until_idle("random");

    if (errors == 0) begin
      $display("%0d bursts in %0d pieces, %0d reservations", bursts.size(), pieces.size(),
               reservations);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
