// Target engine testbench: request driver, AXI5 memory model and reference model

`timescale 1ns / 1ps

module tb_target;
  import tl_pkg::*;

  localparam node_t OwnNode = 10'h2A5;
  localparam int unsigned NumBlocks = 48;
  localparam logic [47:0] BaseAddr = 48'h0012_3400_0000;
  localparam int unsigned SlverrBlock = 40;
  localparam int unsigned DecerrBlock = 41;
  // Writes and atomics here are performed, and B alone reports the error
  localparam int unsigned BSlverrBlock = 42;
  localparam int unsigned BDecerrBlock = 43;
  localparam int unsigned FirstPlainBlock = 0;
  localparam int unsigned LastPlainBlock = 39;
  localparam logic [47:0] NodeErrorAddr = 48'h0077_0000_0000;
  localparam int unsigned MemBytes = NumBlocks * BlockBytes;
  localparam int unsigned WriteIdFirst = MstSlots;

  // ---------------------------------------------------------------------
  // Clock, reset and the design
  // ---------------------------------------------------------------------

  logic clk;
  logic rst_n;

  cfg_tgt_t cfg;
  logic link_flush;
  logic req_hdr_valid;
  req_hdr_t req_hdr;
  logic req_line_valid;
  req_line_t req_line;
  logic req_hdr_credit;
  logic req_data_credit;
  credit_t req_hdr_free;
  credit_t req_data_free;
  logic rsp_msg_valid;
  logic rsp_msg_ready;
  rsp_hdr_t rsp_msg;
  logic rsp_data_valid;
  logic rsp_data_ready;
  line_t rsp_data;

  logic awvalid;
  logic awready;
  logic [MstIdWidth-1:0] awid;
  addr_t awaddr;
  axi_len_t awlen;
  axi_size_t awsize;
  logic [AxiBurstWidth-1:0] awburst;
  axi_prot_t awprot;
  axi_atop_t awatop;
  logic wvalid;
  logic wready;
  line_t wdata;
  strb_t wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [MstIdWidth-1:0] bid;
  logic [AxiRespWidth-1:0] bresp;
  logic arvalid;
  logic arready;
  logic [MstIdWidth-1:0] arid;
  addr_t araddr;
  axi_len_t arlen;
  axi_size_t arsize;
  logic [AxiBurstWidth-1:0] arburst;
  axi_prot_t arprot;
  logic rvalid;
  logic rready;
  logic [MstIdWidth-1:0] rid;
  line_t rdata;
  logic [AxiRespWidth-1:0] rresp;
  logic rlast;
  tgt_status_t status;

  tl_target u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .link_flush_i     (link_flush),
      .req_hdr_valid_i  (req_hdr_valid),
      .req_hdr_i        (req_hdr),
      .req_line_valid_i (req_line_valid),
      .req_line_i       (req_line),
      .req_hdr_credit_o (req_hdr_credit),
      .req_data_credit_o(req_data_credit),
      .req_hdr_free_o   (req_hdr_free),
      .req_data_free_o  (req_data_free),
      .rsp_msg_valid_o  (rsp_msg_valid),
      .rsp_msg_ready_i  (rsp_msg_ready),
      .rsp_msg_o        (rsp_msg),
      .rsp_data_valid_o (rsp_data_valid),
      .rsp_data_ready_i (rsp_data_ready),
      .rsp_data_o       (rsp_data),
      .m_awvalid_o      (awvalid),
      .m_awready_i      (awready),
      .m_awid_o         (awid),
      .m_awaddr_o       (awaddr),
      .m_awlen_o        (awlen),
      .m_awsize_o       (awsize),
      .m_awburst_o      (awburst),
      .m_awprot_o       (awprot),
      .m_awatop_o       (awatop),
      .m_wvalid_o       (wvalid),
      .m_wready_i       (wready),
      .m_wdata_o        (wdata),
      .m_wstrb_o        (wstrb),
      .m_wlast_o        (wlast),
      .m_bvalid_i       (bvalid),
      .m_bready_o       (bready),
      .m_bid_i          (bid),
      .m_bresp_i        (bresp),
      .m_arvalid_o      (arvalid),
      .m_arready_i      (arready),
      .m_arid_o         (arid),
      .m_araddr_o       (araddr),
      .m_arlen_o        (arlen),
      .m_arsize_o       (arsize),
      .m_arburst_o      (arburst),
      .m_arprot_o       (arprot),
      .m_rvalid_i       (rvalid),
      .m_rready_o       (rready),
      .m_rid_i          (rid),
      .m_rdata_i        (rdata),
      .m_rresp_i        (rresp),
      .m_rlast_i        (rlast),
      .status_o         (status)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  int unsigned cycle;
  always @(posedge clk) cycle <= cycle + 1;

  int unsigned errors;
  int unsigned checks;

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("[%0d] check failed: %s", cycle, what);
    end
  endtask

  // ---------------------------------------------------------------------
  // Test knobs
  // ---------------------------------------------------------------------

  int unsigned mem_latency_min;
  int unsigned mem_latency_max;
  int unsigned ready_percent;
  int unsigned rsp_ready_percent;
  int unsigned gap_percent;
  int unsigned read_percent;
  int unsigned write_percent;
  int unsigned error_block_percent;
  // Requests that arrive with ce set, as a switch on the path would send them
  int unsigned ce_percent;

  // ---------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------

  typedef enum int {
    OpRead,
    OpWrite,
    OpAtomic
  } op_e;

  typedef struct {
    op_e         op;
    int unsigned tag;
    class_t      cls;
    logic [47:0] addr;
    int unsigned bytes;
    int unsigned lines;
    axi_atop_t   atop;
    axi_size_t   size;
    bit          node_error;
    axi_resp_e   resp;
    logic [7:0]  expect_data[BlockBytes];
    bit          expect_valid[BlockBytes];
    int unsigned block;
    bit          marked_known;
    bit          marked;
    bit          ce;
    int unsigned sent_cycle;
  } request_t;

  // Memory as the requests see it, in arrival order
  logic [7:0] ref_mem[MemBytes];
  // Memory as the memory model holds it
  logic [7:0] mem[MemBytes];
  bit block_lost[NumBlocks];

  request_t read_pending[NumReadTags];
  bit read_busy[NumReadTags];
  request_t write_pending[NumWriteTags];
  bit write_busy[NumWriteTags];
  int unsigned reads_to_block[NumBlocks];
  int unsigned writes_to_block[NumBlocks];
  int unsigned responses;
  int unsigned sent;
  int unsigned node_errors_sent;
  int unsigned marks_seen;
  int unsigned ce_sent;

  function automatic int unsigned block_of(logic [47:0] addr);
    return int'((addr - BaseAddr) >> BlockOffsetWidth);
  endfunction

  function automatic int unsigned mem_index(logic [47:0] addr);
    return int'(addr - BaseAddr);
  endfunction

  function automatic logic [3:0] write_id_of(logic [47:0] addr);
    logic [3:0] id;
    id = '0;
    for (int i = BlockOffsetWidth; i < 48; i += 4) id ^= addr[i+:4];
    return id;
  endfunction

  // AXI5 atomic on a byte image: returns the old operand bytes and updates the image
  task automatic atomic_apply(ref logic [7:0] image[MemBytes], input logic [47:0] addr,
                              input axi_atop_t atop, input axi_size_t size,
                              input logic [7:0] wbytes[LineBytes],
                              output logic [7:0] old_bytes[LineBytes]);
    int unsigned outbound;
    int unsigned operand;
    int unsigned base;
    int unsigned lane;
    logic [63:0] old_value;
    logic [63:0] arg;
    logic [63:0] result;
    logic [63:0] sign;
    bit big_endian;
    outbound = 1 << size;
    base = mem_index(addr);
    lane = addr[5:0];
    for (int i = 0; i < LineBytes; i++) old_bytes[i] = 8'h00;
    if (atop == AtopCompare) begin
      int unsigned window;
      int unsigned swap_lane;
      bit equal;
      operand = outbound / 2;
      window = lane & ~(outbound - 1);
      swap_lane = (lane == window) ? window + operand : window;
      equal = 1'b1;
      for (int i = 0; i < int'(operand); i++) begin
        old_bytes[lane+i] = image[base+i];
        if (image[base+i] != wbytes[lane+i]) equal = 1'b0;
      end
      if (equal) begin
        for (int i = 0; i < int'(operand); i++) image[base+i] = wbytes[swap_lane+i];
      end
      return;
    end
    operand = outbound;
    for (int i = 0; i < int'(operand); i++) old_bytes[lane+i] = image[base+i];
    if (atop == AtopSwap) begin
      for (int i = 0; i < int'(operand); i++) image[base+i] = wbytes[lane+i];
      return;
    end
    big_endian = atop[3];
    old_value = '0;
    arg = '0;
    for (int i = 0; i < int'(operand); i++) begin
      int unsigned k;
      k = big_endian ? operand - 1 - i : i;
      old_value[8*k+:8] = image[base+i];
      arg[8*k+:8] = wbytes[lane+i];
    end
    sign = 64'h1 << (8 * operand - 1);
    unique case (atop[2:0])
      3'b000: result = old_value + arg;
      3'b001: result = old_value & ~arg;
      3'b010: result = old_value ^ arg;
      3'b011: result = old_value | arg;
      3'b100: result = ((old_value ^ sign) > (arg ^ sign)) ? old_value : arg;
      3'b101: result = ((old_value ^ sign) < (arg ^ sign)) ? old_value : arg;
      3'b110: result = (old_value > arg) ? old_value : arg;
      default: result = (old_value < arg) ? old_value : arg;
    endcase
    for (int i = 0; i < int'(operand); i++) begin
      int unsigned k;
      k = big_endian ? operand - 1 - i : i;
      image[base+i] = result[8*k+:8];
    end
  endtask

  function automatic axi_resp_e window_resp(logic [47:0] addr);
    if (addr >= BaseAddr && block_of(addr) == SlverrBlock) return RespSlverr;
    if (addr >= BaseAddr && block_of(addr) == DecerrBlock) return RespDecerr;
    return RespOkay;
  endfunction

  function automatic axi_resp_e b_window_resp(logic [47:0] addr);
    if (addr >= BaseAddr && block_of(addr) == BSlverrBlock) return RespSlverr;
    if (addr >= BaseAddr && block_of(addr) == BDecerrBlock) return RespDecerr;
    return window_resp(addr);
  endfunction

  // DECERR over SLVERR over OKAY
  function automatic axi_resp_e worse_resp(axi_resp_e a, axi_resp_e b);
    if (a == RespDecerr || b == RespDecerr) return RespDecerr;
    if (a == RespSlverr || b == RespSlverr) return RespSlverr;
    return RespOkay;
  endfunction

  // ---------------------------------------------------------------------
  // Request driver
  // ---------------------------------------------------------------------

  typedef struct {
    req_hdr_t  hdr;
    req_line_t lines[LinesPerBlock];
    int        num_lines;
  } message_t;

  message_t send_queue[$];
  int unsigned hdr_credits;
  int unsigned data_credits;
  bit driver_enable;
  bit flush_request;
  int unsigned driver_lines_left;
  message_t driver_current;
  int unsigned driver_line_index;

  // Expected AW and AR order, and the cycle when each write's data was complete
  typedef struct {
    logic [47:0] addr;
    axi_len_t len;
    axi_size_t size;
    axi_atop_t atop;
    bit is_atomic;
    int unsigned complete_cycle;
    int unsigned tag;
    int unsigned order;
  } expect_ax_t;

  expect_ax_t expect_aw[$];
  expect_ax_t expect_ar[$];
  // Requests from before a link down, of which the engine may have issued a prefix
  expect_ax_t stale_aw[$];
  expect_ax_t stale_ar[$];

  function automatic bit same_ax(expect_ax_t a, expect_ax_t b);
    return a.addr == b.addr && a.len == b.len && a.size == b.size && a.atop == b.atop;
  endfunction

  function automatic expect_ax_t observed_ax(logic [47:0] addr, axi_len_t len, axi_size_t size,
                                            axi_atop_t atop);
    expect_ax_t ax;
    ax.addr = addr;
    ax.len = len;
    ax.size = size;
    ax.atop = atop;
    ax.is_atomic = (atop != '0);
    ax.complete_cycle = 0;
    ax.tag = 0;
    ax.order = 0;
    return ax;
  endfunction
  int unsigned last_line_cycle[NumWriteTags];

  always @(posedge clk) begin
    if (rst_n && req_hdr_credit) hdr_credits++;
    if (rst_n && req_data_credit) data_credits++;
  end

  // One header or line per cycle, and a header may share a cycle with the last line before it
  always @(negedge clk) begin
    bit line_sent;
    req_hdr_valid <= 1'b0;
    req_line_valid <= 1'b0;
    link_flush <= 1'b0;
    line_sent = 1'b0;
    // A link down drops the message being received
    if (flush_request) begin
      link_flush <= 1'b1;
      flush_request = 1'b0;
      driver_lines_left = 0;
    end else if (rst_n && driver_lines_left > 0 && $urandom_range(0, 99) >= gap_percent) begin
      req_line_valid <= 1'b1;
      req_line <= driver_current.lines[driver_line_index];
      if (driver_lines_left == 1 && driver_current.hdr.op != MsgRead &&
          driver_current.hdr.dst_node == OwnNode) begin
        last_line_cycle[driver_current.hdr.tag[6:0]] = cycle;
      end
      driver_line_index++;
      driver_lines_left--;
      line_sent = 1'b1;
    end
    if (rst_n && driver_enable && !link_flush && driver_lines_left == 0 && send_queue.size() > 0 &&
        hdr_credits >= 1 && data_credits >= send_queue[0].num_lines &&
        $urandom_range(0, 99) >= gap_percent) begin
      driver_current = send_queue.pop_front();
      req_hdr_valid <= 1'b1;
      req_hdr <= driver_current.hdr;
      hdr_credits--;
      data_credits -= driver_current.num_lines;
      driver_lines_left = driver_current.num_lines;
      driver_line_index = 0;
    end
  end

  function automatic int unsigned free_read_tag();
    for (int unsigned attempt = 0; attempt < 8; attempt++) begin
      int unsigned t;
      t = $urandom_range(0, NumReadTags - 1);
      if (!read_busy[t]) return t;
    end
    for (int unsigned t = 0; t < NumReadTags; t++) if (!read_busy[t]) return t;
    return NumReadTags;
  endfunction

  function automatic int unsigned free_write_tag();
    for (int unsigned attempt = 0; attempt < 8; attempt++) begin
      int unsigned t;
      t = $urandom_range(0, NumWriteTags - 1);
      if (!write_busy[t]) return t;
    end
    for (int unsigned t = 0; t < NumWriteTags; t++) if (!write_busy[t]) return t;
    return NumWriteTags;
  endfunction

  // Builds one request, predicts its outcome and queues its message
  task automatic make_request(input op_e op, input int unsigned block, input bit node_error,
                              input int unsigned start, input int unsigned bytes,
                              input axi_atop_t atop, input axi_size_t size, input bit sparse);
    request_t request;
    message_t message;
    logic [7:0] block_data[BlockBytes];
    bit block_strobe[BlockBytes];
    logic [47:0] addr;
    int unsigned tag;
    int unsigned first_line;
    int unsigned last_line;
    bit performed;

    addr = node_error ? NodeErrorAddr + 48'(block * BlockBytes + start)
                      : BaseAddr + 48'(block * BlockBytes + start);
    first_line = start / LineBytes;
    last_line = (op == OpAtomic) ? first_line : (start + bytes - 1) / LineBytes;
    tag = (op == OpRead) ? free_read_tag() : free_write_tag();

    for (int i = 0; i < BlockBytes; i++) begin
      request.expect_data[i] = 8'h00;
      request.expect_valid[i] = 1'b0;
    end
    request.marked_known = 1'b0;
    request.marked = 1'b0;
    request.ce = 1'b0;
    request.op = op;
    request.tag = tag;
    request.cls = class_t'($urandom());
    request.addr = addr;
    request.bytes = bytes;
    request.lines = last_line - first_line + 1;
    request.atop = atop;
    request.size = size;
    request.node_error = node_error;
    request.block = block;
    request.sent_cycle = 0;
    performed = !node_error && window_resp(addr) == RespOkay;
    request.resp = node_error ? RespDecerr :
        (op == OpRead) ? window_resp(addr) : worse_resp(window_resp(addr), b_window_resp(addr));

    message.hdr = '0;
    message.hdr.op = (op == OpRead) ? MsgRead : (op == OpWrite) ? MsgWrite : MsgAtomic;
    message.hdr.sparse = sparse;
    message.hdr.tag = tag_t'(tag);
    message.hdr.cls = request.cls;
    message.hdr.src_node = 10'h011;
    message.hdr.dst_node = node_error ? OwnNode ^ 10'h001 : OwnNode;
    message.hdr.addr = addr;
    message.hdr.bytes_m1 = 8'(bytes - 1);
    message.hdr.lines_m1 = line_index_t'(last_line - first_line);
    message.hdr.size = (op == OpAtomic) ? size : axi_size_t'(LineOffsetWidth);
    message.hdr.atop = (op == OpAtomic) ? atop : '0;
    message.hdr.prot = axi_prot_t'($urandom());
    message.num_lines = 0;
    if (ce_percent != 0) begin
      message.hdr.ce = ($urandom_range(0, 99) < ce_percent);
      request.ce = message.hdr.ce;
      ce_sent += int'(message.hdr.ce);
    end

    for (int i = 0; i < BlockBytes; i++) begin
      block_data[i] = 8'($urandom());
      block_strobe[i] = 1'b0;
    end

    if (op == OpWrite) begin
      for (int i = int'(start); i < int'(start + bytes); i++) begin
        block_strobe[i] = sparse ? 1'($urandom_range(0, 3) != 0) : 1'b1;
      end
      message.num_lines = request.lines;
      for (int l = 0; l < int'(request.lines); l++) begin
        req_line_t line;
        int unsigned line_base;
        line_base = (first_line + l) * LineBytes;
        for (int b = 0; b < LineBytes; b++) begin
          line.data[8*b+:8] = block_data[line_base+b];
          line.strb[b] = block_strobe[line_base+b];
        end
        line.last = (l == int'(request.lines) - 1);
        message.lines[l] = line;
      end
      if (performed) begin
        for (int i = 0; i < BlockBytes; i++) begin
          if (block_strobe[i]) ref_mem[block * BlockBytes + i] = block_data[i];
        end
      end
    end else if (op == OpAtomic) begin
      logic [7:0] wbytes[LineBytes];
      logic [7:0] old_bytes[LineBytes];
      req_line_t line;
      int unsigned outbound;
      int unsigned window;
      outbound = 1 << size;
      window = (start % LineBytes) & ~(outbound - 1);
      for (int b = 0; b < LineBytes; b++) begin
        wbytes[b] = 8'($urandom());
        line.data[8*b+:8] = wbytes[b];
        line.strb[b] = (b >= int'(window) && b < int'(window + outbound));
      end
      // Compare values that match now and then
      if (atop == AtopCompare && $urandom_range(0, 1) && !node_error) begin
        int unsigned operand;
        operand = outbound / 2;
        for (int i = 0; i < int'(operand); i++) begin
          wbytes[start%LineBytes+i] = ref_mem[block*BlockBytes+start+i];
          line.data[8*((start%LineBytes)+i)+:8] = wbytes[start%LineBytes+i];
        end
      end
      line.last = 1'b1;
      message.lines[0] = line;
      message.num_lines = 1;
      request.lines = 1;
      if (performed) begin
        atomic_apply(ref_mem, addr, atop, size, wbytes, old_bytes);
        if (atop[5:4] != AtopStore) begin
          int unsigned operand;
          operand = (atop == AtopCompare) ? outbound / 2 : outbound;
          for (int i = 0; i < int'(operand); i++) begin
            request.expect_data[first_line*LineBytes+(start%LineBytes)+i] =
                old_bytes[(start%LineBytes)+i];
            request.expect_valid[first_line*LineBytes+(start%LineBytes)+i] = 1'b1;
          end
        end
      end
    end else if (performed) begin
      for (int i = int'(start); i < int'(start + bytes); i++) begin
        request.expect_data[i] = ref_mem[block*BlockBytes+i];
        request.expect_valid[i] = 1'b1;
      end
    end

    if (op == OpRead) begin
      read_pending[tag] = request;
      read_busy[tag] = 1'b1;
      if (!node_error) reads_to_block[block]++;
    end else begin
      write_pending[tag] = request;
      write_busy[tag] = 1'b1;
      if (!node_error) writes_to_block[block]++;
    end

    if (!node_error) begin
      expect_ax_t ax;
      ax.addr = addr;
      ax.len = axi_len_t'(request.lines - 1);
      ax.size = (op == OpAtomic) ? size : axi_size_t'(LineOffsetWidth);
      ax.atop = message.hdr.atop;
      ax.is_atomic = (op == OpAtomic);
      ax.complete_cycle = 0;
      ax.tag = tag;
      ax.order = sent;
      if (op == OpRead) begin
        ax.len = axi_len_t'(message.hdr.lines_m1);
        expect_ar.push_back(ax);
      end else begin
        expect_aw.push_back(ax);
      end
    end else begin
      node_errors_sent++;
    end
    sent++;
    send_queue.push_back(message);
  endtask

  // Random request that respects the exclusion of reads and writes on one block
  task automatic random_request(input int unsigned block_limit);
    int unsigned choice;
    int unsigned block;
    int unsigned start;
    int unsigned bytes;
    axi_size_t size;
    axi_atop_t atop;
    bit node_error;
    int unsigned read_tags;
    int unsigned write_tags;

    choice = only_reads ? 0 : $urandom_range(0, 99);
    node_error = ($urandom_range(0, 99) < 4);
    block = $urandom_range(0, block_limit - 1);
    if ($urandom_range(0, 99) < error_block_percent) begin
      block = $urandom_range(SlverrBlock, BDecerrBlock);
    end

    read_tags = 0;
    write_tags = 0;
    foreach (read_busy[t]) read_tags += read_busy[t];
    foreach (write_busy[t]) write_tags += write_busy[t];

    if (choice < read_percent) begin
      if (read_tags >= NumReadTags || (!node_error && writes_to_block[block] != 0)) return;
      start = $urandom_range(0, BlockBytes - 1);
      bytes = $urandom_range(1, BlockBytes - start);
      if ($urandom_range(0, 3) == 0) begin
        start = 0;
        bytes = BlockBytes;
      end
      make_request(OpRead, block, node_error, start, bytes, '0, '0, 1'b0);
    end else if (choice < read_percent + write_percent) begin
      if (write_tags >= NumWriteTags || (!node_error && reads_to_block[block] != 0)) return;
      start = $urandom_range(0, BlockBytes - 1);
      bytes = $urandom_range(1, BlockBytes - start);
      if ($urandom_range(0, 3) == 0) begin
        start = LineBytes * $urandom_range(0, LinesPerBlock - 1);
        bytes = LineBytes;
      end
      make_request(OpWrite, block, node_error, start, bytes, '0, '0, 1'($urandom_range(0, 2) == 0));
    end else begin
      if (write_tags >= NumWriteTags || (!node_error && reads_to_block[block] != 0)) return;
      unique case ($urandom_range(0, 3))
        0: atop = {AtopStore, 1'($urandom()), 3'($urandom())};
        1: atop = {AtopLoad, 1'($urandom()), 3'($urandom())};
        2: atop = AtopSwap;
        default: atop = AtopCompare;
      endcase
      if (atop == AtopCompare) begin
        size = axi_size_t'($urandom_range(1, 5));
        start = $urandom_range(0, BlockBytes - 1) & ~((1 << (size - 1)) - 1);
        bytes = 1 << size;
      end else begin
        size = axi_size_t'($urandom_range(0, 3));
        start = $urandom_range(0, BlockBytes - 1) & ~((1 << size) - 1);
        bytes = 1 << size;
      end
      make_request(OpAtomic, block, node_error, start, 1 << size, atop, size, 1'b0);
    end
  endtask

  // ---------------------------------------------------------------------
  // Response checker on the packer side
  // ---------------------------------------------------------------------

  bit rsp_expect_lines;
  int unsigned rsp_lines_left;
  int unsigned rsp_line_index;
  request_t rsp_current;
  bit rsp_current_read;
  bit check_marks_all;
  bit check_marks_none;
  bit marks_from_ce;
  int unsigned marks_expected_from;
  bit marks_by_index;
  bit only_reads;
  // Data-returning atomics answered with an error that came on B alone: load, swap, compare
  int unsigned b_error_atomics[3];
  int unsigned atomic_r_first;
  int unsigned atomic_b_first;

  task automatic retire(input request_t request, input bit is_read);
    if (is_read) begin
      read_busy[request.tag] = 1'b0;
      if (!request.node_error) reads_to_block[request.block]--;
    end else begin
      write_busy[request.tag] = 1'b0;
      if (!request.node_error) writes_to_block[request.block]--;
    end
    responses++;
  endtask

  always @(negedge clk) begin
    rsp_msg_ready <= ($urandom_range(0, 99) < rsp_ready_percent);
    rsp_data_ready <= ($urandom_range(0, 99) < rsp_ready_percent);
  end

  // A header may be taken in the same cycle as the last line of the message before it
  always @(posedge clk) begin
    if (rst_n && rsp_data_valid && rsp_data_ready) begin
      int unsigned first_line;
      check(rsp_expect_lines, "response line without a header");
      first_line = rsp_current.addr[7:6];
      for (int b = 0; b < LineBytes; b++) begin
        int unsigned position;
        position = (first_line + rsp_line_index) * LineBytes + b;
        if (rsp_current.expect_valid[position] && rsp_current.resp == RespOkay) begin
          check(rsp_data[8*b+:8] == rsp_current.expect_data[position],
                $sformatf("tag %0d byte %0d read 0x%02x expected 0x%02x", rsp_current.tag,
                          position, rsp_data[8*b+:8], rsp_current.expect_data[position]));
        end
      end
      if (rsp_current.op == OpAtomic && rsp_current.atop[5:4] == AtopStore) begin
        check(rsp_data == '0, "atomic store response line is not zero");
      end
      if (rsp_current.node_error) begin
        check(rsp_data == '0, "node error response line is not zero");
      end
      rsp_line_index++;
      rsp_lines_left--;
      if (rsp_lines_left == 0) begin
        rsp_expect_lines = 1'b0;
        retire(rsp_current, rsp_current_read);
      end
    end
    if (rst_n && rsp_msg_valid && rsp_msg_ready) begin
      request_t request;
      bit is_read;
      bit known;
      check(!rsp_expect_lines, "response header while lines of the last one are due");
      is_read = (rsp_msg.op == MsgReadRsp);
      known = is_read ? read_busy[rsp_msg.tag] : write_busy[rsp_msg.tag[6:0]];
      check(known, $sformatf("response op %0d for tag %0d that is not outstanding", rsp_msg.op,
                             rsp_msg.tag));
      if (known) begin
        request = is_read ? read_pending[rsp_msg.tag] : write_pending[rsp_msg.tag[6:0]];
        check(rsp_msg.op == ((request.op == OpRead) ? MsgReadRsp :
                             (request.op == OpWrite) ? MsgWriteRsp : MsgAtomicRsp),
              $sformatf("opcode %0d for tag %0d", rsp_msg.op, rsp_msg.tag));
        check(rsp_msg.cls == request.cls, "class echoed");
        check(rsp_msg.src_node == OwnNode, "source node of the response");
        check(rsp_msg.resp == request.resp, $sformatf("tag %0d resp %0d expected %0d",
                                                      rsp_msg.tag, rsp_msg.resp, request.resp));
        check(rsp_msg.poison == (request.resp != RespOkay), "poison flag");
        if (rsp_msg.cmark) marks_seen++;
        if (request.op == OpAtomic && !request.node_error && request.atop[5:4] != AtopStore &&
            cycle - atomic_done_cycle[request.tag] > atomic_wait_max) begin
          atomic_wait_max = cycle - atomic_done_cycle[request.tag];
        end
        if (request.op == OpAtomic && !request.node_error && request.atop[5:4] != AtopStore &&
            request.block inside {BSlverrBlock, BDecerrBlock}) begin
          b_error_atomics[(request.atop == AtopCompare) ? 2 : (request.atop == AtopSwap) ? 1 : 0]++;
        end
        if (check_marks_all) check(rsp_msg.cmark, "response not marked at threshold zero");
        if (check_marks_none) check(!rsp_msg.cmark, "response marked under the thresholds");
        if (marks_from_ce) begin
          check(rsp_msg.cmark == request.ce, $sformatf("mark of tag %0d is %0d with ce %0d",
                                                       rsp_msg.tag, rsp_msg.cmark, request.ce));
        end
        if (request.marked_known) begin
          check(rsp_msg.cmark == request.marked,
                $sformatf("mark of tag %0d is %0d, expected %0d", rsp_msg.tag, rsp_msg.cmark,
                          request.marked));
        end
        if (request.op == OpRead) begin
          check(rsp_msg.lines_m1 == line_index_t'(request.lines - 1), "response line count");
        end
        rsp_lines_left = (request.op == OpRead) ? request.lines :
            (request.op == OpAtomic) ? 1 : 0;
        rsp_line_index = 0;
        rsp_current = request;
        rsp_current_read = is_read;
        if (rsp_lines_left > 0) begin
          rsp_expect_lines = 1'b1;
        end else begin
          retire(request, is_read);
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // AXI5 memory model
  // ---------------------------------------------------------------------

  typedef struct {
    logic [MstIdWidth-1:0] id;
    logic [47:0] addr;
    int unsigned beats;
    axi_size_t size;
    axi_atop_t atop;
    int unsigned ready_cycle;
    axi_resp_e resp;
    axi_resp_e bresp;
    logic [7:0] rbytes[LineBytes];
    bit has_r;
    int unsigned seq;
  } mem_txn_t;

  mem_txn_t aw_queue[$];
  // Reads issued ahead of an older write or atomic
  int unsigned reads_passed;
  // Cycles from the later of R and B of a data-returning atomic to its response
  int unsigned atomic_tag[MstSlots];
  int unsigned atomic_done_cycle[NumWriteTags];
  int unsigned atomic_wait_max;
  mem_txn_t b_pending[$];
  mem_txn_t r_pending[$];
  int unsigned mem_seq;
  int unsigned w_beat;
  bit slot_id_busy[MstSlots];
  int unsigned write_id_outstanding[MstWriteIds];
  int unsigned atomic_hash_outstanding[MstWriteIds];
  int unsigned outstanding_now;
  int unsigned outstanding_peak;
  bit r_bursting;
  mem_txn_t r_burst;
  int unsigned r_burst_beat;
  bit mem_hold_r;
  bit atomic_slot[MstSlots];
  bit atomic_load[MstSlots];
  bit b_seen[MstSlots];
  bit r_seen[MstSlots];
  logic [3:0] atomic_hash[MstSlots];
  int unsigned status_count_node_errors;
  int unsigned status_count_marks;

  always @(negedge clk) begin
    awready <= ($urandom_range(0, 99) < ready_percent);
    wready <= ($urandom_range(0, 99) < ready_percent);
    arready <= ($urandom_range(0, 99) < ready_percent);
  end

  function automatic mem_txn_t blank_txn();
    mem_txn_t txn;
    txn.id = '0;
    txn.addr = '0;
    txn.beats = 0;
    txn.size = '0;
    txn.atop = '0;
    txn.ready_cycle = 0;
    txn.resp = RespOkay;
    txn.bresp = RespOkay;
    for (int b = 0; b < LineBytes; b++) txn.rbytes[b] = 8'h00;
    txn.has_r = 1'b0;
    txn.seq = 0;
    return txn;
  endfunction

  function automatic int unsigned latency();
    return $urandom_range(mem_latency_min, mem_latency_max);
  endfunction

  // AW and AR
  always @(posedge clk) begin
    if (rst_n && awvalid && awready) begin
      mem_txn_t txn;
      expect_ax_t ax;
      // AXI5: an AtomicCompare at the upper half of its outbound data is a WRAP burst
      check(awburst == ((awatop == AtopCompare && (awaddr & ((48'd1 << awsize) - 1)) != '0) ?
                        BurstWrap : BurstIncr),
            $sformatf("AW burst type %0d, address 0x%012x size %0d atop 0x%02x", awburst, awaddr,
                      awsize, awatop));
      if (stale_aw.size() > 0 &&
          same_ax(stale_aw[0], observed_ax(awaddr, awlen, awsize, awatop))) begin
        void'(stale_aw.pop_front());
      end else begin
        stale_aw.delete();
        check(expect_aw.size() > 0, "AW with no write expected");
        if (expect_aw.size() > 0) begin
          ax = expect_aw.pop_front();
        check(awaddr == ax.addr && awlen == ax.len && awsize == ax.size && awatop == ax.atop,
              $sformatf("AW 0x%012x len %0d size %0d atop 0x%02x, expected 0x%012x %0d %0d 0x%02x",
                        awaddr, awlen, awsize, awatop, ax.addr, ax.len, ax.size, ax.atop));
          check(last_line_cycle[ax.tag] < cycle, "AW issued before all its data arrived");
          if (awatop != '0) atomic_tag[awid[5:0]] = ax.tag;
        end
      end
      txn = blank_txn();
      txn.id = awid;
      txn.addr = awaddr;
      txn.beats = awlen + 1;
      txn.size = awsize;
      txn.atop = awatop;
      txn.resp = window_resp(awaddr);
      txn.bresp = b_window_resp(awaddr);
      txn.seq = mem_seq++;
      if (awatop != '0) begin
        check(awid < MstSlots && !slot_id_busy[awid], "atomic AXI ID not a free slot");
        check(write_id_outstanding[write_id_of(awaddr)] == 0,
              "atomic issued while a write to its block hash is outstanding");
        check(atomic_hash_outstanding[write_id_of(awaddr)] == 0,
              "atomic issued while an atomic to its block hash is outstanding");
        slot_id_busy[awid[5:0]] = 1'b1;
        atomic_hash_outstanding[write_id_of(awaddr)]++;
        atomic_slot[awid[5:0]] = 1'b1;
        atomic_load[awid[5:0]] = (awatop[5:4] != AtopStore);
        atomic_hash[awid[5:0]] = write_id_of(awaddr);
        b_seen[awid[5:0]] = 1'b0;
        r_seen[awid[5:0]] = 1'b0;
      end else begin
        check(awid == MstIdWidth'(WriteIdFirst + write_id_of(awaddr)),
              $sformatf("write ID %0d for block hash %0d", awid, write_id_of(awaddr)));
        check(atomic_hash_outstanding[write_id_of(awaddr)] == 0,
              "write issued while an atomic to its block hash is outstanding");
        write_id_outstanding[write_id_of(awaddr)]++;
      end
      outstanding_now++;
      aw_queue.push_back(txn);
    end
    if (rst_n && arvalid && arready) begin
      mem_txn_t txn;
      expect_ax_t ax;
      check(arburst == BurstIncr && arsize == axi_size_t'(LineOffsetWidth), "AR burst and size");
      if (stale_ar.size() > 0 &&
          same_ax(stale_ar[0], observed_ax(araddr, arlen, axi_size_t'(LineOffsetWidth), '0))) begin
        void'(stale_ar.pop_front());
      end else begin
        stale_ar.delete();
        check(expect_ar.size() > 0, "AR with no read expected");
        if (expect_ar.size() > 0) begin
          ax = expect_ar.pop_front();
          if (expect_aw.size() > 0 && expect_aw[0].order < ax.order) reads_passed++;
          check(araddr == ax.addr && arlen == ax.len,
                $sformatf("AR 0x%012x len %0d, expected 0x%012x %0d", araddr, arlen, ax.addr,
                          ax.len));
        end
      end
      check(arid < MstSlots && !slot_id_busy[arid], "read AXI ID not a free slot");
      slot_id_busy[arid[5:0]] = 1'b1;
      atomic_slot[arid[5:0]] = 1'b0;
      txn = blank_txn();
      txn.id = arid;
      txn.addr = araddr;
      txn.beats = arlen + 1;
      txn.resp = window_resp(araddr);
      txn.ready_cycle = cycle + latency();
      txn.has_r = 1'b1;
      txn.seq = mem_seq++;
      outstanding_now++;
      r_pending.push_back(txn);
    end
    if (outstanding_now > outstanding_peak) outstanding_peak = outstanding_now;
  end

  // W beats may come ahead of their AW, so they wait here
  typedef struct {
    line_t data;
    strb_t strb;
    logic last;
  } w_beat_t;

  w_beat_t w_queue[$];

  always @(posedge clk) begin
    if (rst_n && wvalid && wready) begin
      w_queue.push_back('{data: wdata, strb: wstrb, last: wlast});
    end
  end

  // Writes are performed at their last beat
  always @(negedge clk) begin
    while (aw_queue.size() > 0 && w_queue.size() > 0) begin
      mem_txn_t txn;
      w_beat_t beat;
      logic [47:0] beat_addr;
      txn = aw_queue[0];
      beat = w_queue.pop_front();
      check(beat.last == (w_beat == txn.beats - 1), "WLAST position");
      beat_addr = {txn.addr[47:6], 6'b0} + 48'(w_beat * LineBytes);
      if (txn.atop == '0 && txn.resp == RespOkay) begin
        for (int b = 0; b < LineBytes; b++) begin
          if (beat.strb[b]) begin
            check(beat_addr + 48'(b) >= txn.addr, "write strobe below the start address");
            mem[mem_index(beat_addr+48'(b))] = beat.data[8*b+:8];
          end
        end
      end else if (txn.atop != '0 && txn.resp == RespOkay) begin
        logic [7:0] wbytes[LineBytes];
        logic [7:0] old_bytes[LineBytes];
        for (int b = 0; b < LineBytes; b++) wbytes[b] = beat.data[8*b+:8];
        atomic_apply(mem, txn.addr, txn.atop, txn.size, wbytes, old_bytes);
        txn.rbytes = old_bytes;
      end
      if (beat.last) begin
        void'(aw_queue.pop_front());
        w_beat = 0;
        txn.ready_cycle = cycle + latency();
        b_pending.push_back(txn);
        if (txn.atop != '0 && txn.atop[5:4] != AtopStore) begin
          txn.has_r = 1'b1;
          txn.beats = 1;
          txn.ready_cycle = cycle + latency();
          r_pending.push_back(txn);
        end
      end else begin
        aw_queue[0] = txn;
        w_beat++;
      end
    end
  end

  function automatic bit older_same_id(ref mem_txn_t list[$], input int index);
    for (int i = 0; i < index; i++) begin
      if (list[i].id == list[index].id) return 1'b1;
    end
    return 1'b0;
  endfunction

  // B: any ready response whose ID has nothing older pending
  always @(negedge clk) begin
    if (rst_n && !(bvalid && !bready)) begin
      int pick;
      bvalid <= 1'b0;
      pick = -1;
      for (int i = 0; i < b_pending.size(); i++) begin
        if (b_pending[i].ready_cycle <= cycle && !older_same_id(b_pending, i)) begin
          if (pick < 0 || $urandom_range(0, 1)) pick = i;
        end
      end
      if (pick >= 0 && $urandom_range(0, 99) < ready_percent) begin
        bvalid <= 1'b1;
        bid <= b_pending[pick].id;
        bresp <= b_pending[pick].bresp;
        b_pending.delete(pick);
      end
    end
  end

  // R: one burst at a time, never interleaved
  always @(negedge clk) begin
    if (rst_n && !(rvalid && !rready)) begin
      rvalid <= 1'b0;
      if (!r_bursting && !mem_hold_r) begin
        int pick;
        pick = -1;
        for (int i = 0; i < r_pending.size(); i++) begin
          if (r_pending[i].ready_cycle <= cycle && !older_same_id(r_pending, i)) begin
            if (pick < 0 || $urandom_range(0, 1)) pick = i;
          end
        end
        if (pick >= 0) begin
          r_burst = r_pending[pick];
          r_pending.delete(pick);
          r_bursting = 1'b1;
          r_burst_beat = 0;
        end
      end
      if (r_bursting && $urandom_range(0, 99) < ready_percent) begin
        logic [47:0] beat_addr;
        rvalid <= 1'b1;
        rid <= r_burst.id;
        rresp <= r_burst.resp;
        rlast <= (r_burst_beat == r_burst.beats - 1);
        beat_addr = {r_burst.addr[47:6], 6'b0} + 48'(r_burst_beat * LineBytes);
        for (int b = 0; b < LineBytes; b++) begin
          if (r_burst.atop != '0) begin
            rdata[8*b+:8] <= r_burst.rbytes[b];
          end else if (r_burst.resp == RespOkay) begin
            rdata[8*b+:8] <= mem[mem_index(beat_addr+48'(b))];
          end else begin
            rdata[8*b+:8] <= 8'($urandom());
          end
        end
        r_burst_beat++;
        if (r_burst_beat == r_burst.beats) r_bursting = 1'b0;
      end
    end
  end

  // Completions; an atomic load ends with both R and B
  task automatic finish_atomic(input logic [5:0] slot);
    if (atomic_load[slot]) atomic_done_cycle[atomic_tag[slot]] = cycle;
    slot_id_busy[slot] = 1'b0;
    atomic_hash_outstanding[atomic_hash[slot]]--;
    outstanding_now--;
  endtask

  always @(posedge clk) begin
    if (rst_n && bvalid && bready) begin
      if (bid >= MstIdWidth'(WriteIdFirst)) begin
        write_id_outstanding[bid-MstIdWidth'(WriteIdFirst)]--;
        outstanding_now--;
      end else begin
        check(atomic_slot[bid[5:0]] && slot_id_busy[bid[5:0]] && !b_seen[bid[5:0]],
              "B for an atomic slot that is not waiting");
        b_seen[bid[5:0]] = 1'b1;
        if (atomic_load[bid[5:0]] && r_seen[bid[5:0]]) atomic_r_first++;
        if (!atomic_load[bid[5:0]] || r_seen[bid[5:0]]) finish_atomic(bid[5:0]);
      end
    end
    if (rst_n && rvalid && rready && rlast) begin
      if (atomic_slot[rid[5:0]]) begin
        r_seen[rid[5:0]] = 1'b1;
        if (b_seen[rid[5:0]]) atomic_b_first++;
        if (b_seen[rid[5:0]]) finish_atomic(rid[5:0]);
      end else begin
        slot_id_busy[rid[5:0]] = 1'b0;
        outstanding_now--;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_idle(input int unsigned limit, input string what);
    int unsigned waited;
    waited = 0;
    while ((send_queue.size() > 0 || driver_lines_left > 0 || responses < sent) &&
           waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(responses == sent, $sformatf("%s: %0d of %0d responses after %0d cycles", what,
                                       responses, sent, waited));
    repeat (20) @(posedge clk);
  endtask

  task automatic check_credits(input string what);
    check(hdr_credits == TgtHdrEntries, $sformatf("%s: %0d header credits back", what,
                                                  hdr_credits));
    check(data_credits == TgtDataLines, $sformatf("%s: %0d data credits back", what,
                                                  data_credits));
    check(req_hdr_free == credit_t'(TgtHdrEntries), "header free count when idle");
    check(req_data_free == credit_t'(TgtDataLines), "data free count when idle");
  endtask

  task automatic check_memory(input string what);
    int unsigned mismatches;
    mismatches = 0;
    for (int unsigned i = 0; i < MemBytes; i++) begin
      if (!block_lost[i/BlockBytes] && mem[i] !== ref_mem[i]) mismatches++;
    end
    check(mismatches == 0, $sformatf("%s: %0d memory bytes differ from the reference", what,
                                     mismatches));
  endtask

  task automatic random_traffic(input int unsigned count, input int unsigned block_limit);
    int unsigned made;
    made = 0;
    while (made < count) begin
      @(negedge clk);
      if (send_queue.size() < 8) begin
        int unsigned before_count;
        before_count = sent;
        random_request(block_limit);
        if (sent != before_count) made++;
      end
    end
  endtask

  // Reads whose mark follows from the outstanding count alone, with memory held back
  task automatic outstanding_test();
    int unsigned threshold;
    threshold = 40;
    cfg.cong_data_threshold = '1;
    cfg.cong_outstanding_threshold = 7'(threshold);
    mem_hold_r = 1'b1;
    for (int i = 0; i < 80; i++) begin
      make_request(OpRead, FirstPlainBlock + (i % 8), 1'b0, 0, BlockBytes, '0, '0, 1'b0);
      if (i < int'(MstSlots)) begin
        read_pending[send_queue[$].hdr.tag].marked_known = 1'b1;
        read_pending[send_queue[$].hdr.tag].marked = (i >= int'(threshold));
      end
    end
    repeat (600) @(posedge clk);
    check(outstanding_peak == MstSlots, $sformatf("%0d transactions outstanding at most, expected %0d",
                                                  outstanding_peak, MstSlots));
    mem_hold_r = 1'b0;
    wait_idle(20000, "outstanding");
    cfg.cong_data_threshold = '1;
    cfg.cong_outstanding_threshold = '1;
  endtask

  // Requests with ce set and every threshold out of reach, so exactly those are marked. Then
  // both thresholds at zero, where every request is marked once whatever its ce.
  task automatic ce_mark_test(input int unsigned count);
    int unsigned marks_before;
    int unsigned sent_before;
    ce_percent = 30;
    cfg.cong_data_threshold = '1;
    cfg.cong_outstanding_threshold = '1;
    marks_from_ce = 1'b1;
    marks_before = status_count_marks;
    ce_sent = 0;
    random_traffic(count / 2, LastPlainBlock + 1);
    wait_idle(50000, "ce marks");
    marks_from_ce = 1'b0;
    check(ce_sent > 0 && node_errors_sent > 0, "ce requests and node errors sent");
    check(status_count_marks - marks_before == ce_sent,
          $sformatf("%0d mark events for %0d requests with ce", status_count_marks - marks_before,
                    ce_sent));
    $display("%0d of %0d requests sent with ce", ce_sent, sent);

    cfg.cong_data_threshold = '0;
    cfg.cong_outstanding_threshold = '0;
    check_marks_all = 1'b1;
    marks_before = status_count_marks;
    sent_before = sent;
    random_traffic(count / 2, LastPlainBlock + 1);
    wait_idle(50000, "ce and threshold marks");
    check_marks_all = 1'b0;
    check(status_count_marks - marks_before == sent - sent_before,
          $sformatf("%0d mark events for %0d requests at threshold zero",
                    status_count_marks - marks_before, sent - sent_before));
    cfg.cong_data_threshold = '1;
    cfg.cong_outstanding_threshold = '1;
    ce_percent = 0;
  endtask

  // Line rate at the master, from the first to the last beat of a stream
  bit rate_measure;
  int unsigned rate_r_lines;
  int unsigned rate_r_first;
  int unsigned rate_r_last;
  int unsigned rate_w_lines;
  int unsigned rate_w_first;
  int unsigned rate_w_last;

  always @(posedge clk) begin
    if (rst_n && rate_measure && rvalid && rready) begin
      if (rate_r_lines == 0) rate_r_first = cycle;
      rate_r_last = cycle;
      rate_r_lines++;
    end
    if (rst_n && rate_measure && wvalid && wready) begin
      if (rate_w_lines == 0) rate_w_first = cycle;
      rate_w_last = cycle;
      rate_w_lines++;
    end
  end

  // Lines per cycle in hundredths, so 98 is 0.98
  function automatic int unsigned rate_percent(int unsigned lines, int unsigned first,
                                               int unsigned last);
    if (lines == 0) return 0;
    return (100 * lines) / (last - first + 1);
  endfunction

  // Whole-block reads and writes in a fixed pattern, reads on blocks 0 to 19 and writes on
  // blocks 20 to 39 so that the two never meet
  task automatic rate_stream(input string what, input int unsigned count,
                             input int unsigned reads_per_group,
                             input int unsigned writes_per_group, input bit check_r,
                             input bit check_w);
    int unsigned made;
    int unsigned r_rate;
    int unsigned w_rate;
    rate_r_lines = 0;
    rate_w_lines = 0;
    rate_measure = 1'b1;
    made = 0;
    while (made < count) begin
      @(negedge clk);
      while (send_queue.size() < 16 && made < count) begin
        int unsigned position;
        position = made % (reads_per_group + writes_per_group);
        if (position < reads_per_group ? free_read_tag() == NumReadTags :
                                         free_write_tag() == NumWriteTags) begin
          break;
        end
        if (position < reads_per_group) begin
          make_request(OpRead, made % 20, 1'b0, 0, BlockBytes, '0, '0, 1'b0);
        end else begin
          make_request(OpWrite, 20 + made % 20, 1'b0, 0, BlockBytes, '0, '0, 1'b0);
        end
        made++;
      end
    end
    wait_idle(50000, what);
    rate_measure = 1'b0;
    r_rate = rate_percent(rate_r_lines, rate_r_first, rate_r_last);
    w_rate = rate_percent(rate_w_lines, rate_w_first, rate_w_last);
    if (rate_r_lines > 0) begin
      $display("%s: R %0d lines in %0d cycles, %0d.%02d per cycle", what, rate_r_lines,
               rate_r_last - rate_r_first + 1, r_rate / 100, r_rate % 100);
    end
    if (rate_w_lines > 0) begin
      $display("%s: W %0d lines in %0d cycles, %0d.%02d per cycle", what, rate_w_lines,
               rate_w_last - rate_w_first + 1, w_rate / 100, w_rate % 100);
    end
    if (check_r && check_w) begin
      int unsigned first;
      int unsigned last;
      int unsigned both_rate;
      first = (rate_r_first < rate_w_first) ? rate_r_first : rate_w_first;
      last = (rate_r_last > rate_w_last) ? rate_r_last : rate_w_last;
      both_rate = rate_percent(rate_r_lines + rate_w_lines, first, last);
      $display("%s: R and W %0d lines in %0d cycles, %0d.%02d per cycle", what,
               rate_r_lines + rate_w_lines, last - first + 1, both_rate / 100, both_rate % 100);
      check(both_rate >= 98, $sformatf("%s: R and W at %0d.%02d lines per cycle", what,
                                       both_rate / 100, both_rate % 100));
    end else if (check_r) begin
      check(r_rate >= 98, $sformatf("%s: R at %0d.%02d lines per cycle", what, r_rate / 100,
                                    r_rate % 100));
    end else if (check_w) begin
      check(w_rate >= 98, $sformatf("%s: W at %0d.%02d lines per cycle", what, w_rate / 100,
                                    w_rate % 100));
    end
  endtask

  // Memory that never stalls, a response side that is always ready and no gaps at the input
  task automatic rate_test(input int unsigned count);
    gap_percent = 0;
    ready_percent = 100;
    rsp_ready_percent = 100;
    mem_latency_min = 8;
    mem_latency_max = 8;
    rate_stream("reads", count, 1, 0, 1'b1, 1'b0);
    rate_stream("writes", count, 0, 1, 1'b0, 1'b1);
    rate_stream("mix of three reads to one write", count, 3, 1, 1'b1, 1'b1);

    // A slow memory keeps every slot busy
    mem_latency_min = 400;
    mem_latency_max = 400;
    outstanding_peak = 0;
    for (int i = 0; i < 80; i++) begin
      make_request(OpRead, i % 20, 1'b0, 0, BlockBytes, '0, '0, 1'b0);
    end
    wait_idle(20000, "slow memory");
    check(outstanding_peak == MstSlots, $sformatf(
          "%0d transactions outstanding at most with a slow memory, expected %0d",
          outstanding_peak, MstSlots));
  endtask

  // Pairs of atomics on one block, so the second waits for the first, each followed by
  // whole-block reads of other blocks. Requests leave the inbound queue in order, so the
  // reads behind a waiting atomic wait too; the test measures what that costs on R.
  task automatic hazard_stream(input int unsigned groups, input int unsigned reads_per_group);
    int unsigned rate;
    gap_percent = 0;
    ready_percent = 100;
    rsp_ready_percent = 100;
    mem_latency_min = 40;
    mem_latency_max = 40;
    rate_r_lines = 0;
    rate_w_lines = 0;
    reads_passed = 0;
    atomic_wait_max = 0;
    rate_measure = 1'b1;
    for (int unsigned group = 0; group < groups; group++) begin
      for (int unsigned item = 0; item < reads_per_group + 2; item++) begin
        @(negedge clk);
        while (send_queue.size() >= 16 || free_read_tag() == NumReadTags ||
               free_write_tag() == NumWriteTags) begin
          @(negedge clk);
        end
        if (item < 2) begin
          make_request(OpAtomic, 20 + group % 20, 1'b0, 8 * item, 8, AtopSwap,
                       axi_size_t'(3), 1'b0);
        end else begin
          make_request(OpRead, (group + item) % 20, 1'b0, 0, BlockBytes, '0, '0, 1'b0);
        end
      end
    end
    wait_idle(50000, "hazard");
    rate_measure = 1'b0;
    rate = rate_percent(rate_r_lines, rate_r_first, rate_r_last);
    $display("hazard, %0d reads per atomic pair: R %0d lines in %0d cycles, %0d.%02d per cycle",
             reads_per_group, rate_r_lines, rate_r_last - rate_r_first + 1, rate / 100,
             rate % 100);
    check(reads_passed == 0, $sformatf("%0d reads issued ahead of an older atomic",
                                       reads_passed));
    // With back-to-back read bursts, an atomic response still goes in at a burst boundary
    $display("hazard: atomic responses at most %0d cycles after their later R or B",
             atomic_wait_max);
    check(atomic_wait_max <= 20, $sformatf("an atomic response waited %0d cycles",
                                           atomic_wait_max));
  endtask

  // Link down with traffic in every stage, then traffic again
  task automatic flush_test();
    int unsigned pulses_after;
    credit_t hdr_sample;
    credit_t data_sample;
    bit counting;
    random_traffic(150, LastPlainBlock + 1);
    repeat ($urandom_range(20, 120)) @(posedge clk);
    driver_enable = 1'b0;
    flush_request = 1'b1;
    @(posedge clk);
    while (!link_flush) @(posedge clk);
    // Sample in the cycle after the flush, and count the pulses from that cycle on
    @(negedge clk);
    hdr_sample = req_hdr_free;
    data_sample = req_data_free;

    // Every request before the flush is done for the requester
    send_queue.delete();
    stale_aw = expect_aw;
    stale_ar = expect_ar;
    expect_aw.delete();
    expect_ar.delete();
    foreach (read_busy[t]) begin
      if (read_busy[t]) begin
        if (!read_pending[t].node_error) block_lost[read_pending[t].block] = 1'b1;
        read_busy[t] = 1'b0;
      end
    end
    foreach (write_busy[t]) begin
      if (write_busy[t]) begin
        if (!write_pending[t].node_error) block_lost[write_pending[t].block] = 1'b1;
        write_busy[t] = 1'b0;
      end
    end
    for (int b = 0; b < NumBlocks; b++) begin
      reads_to_block[b] = 0;
      writes_to_block[b] = 0;
    end
    responses = sent;
    rsp_expect_lines = 1'b0;

    // Free space sampled after the flush plus later credits covers the whole queue
    hdr_credits = hdr_sample;
    data_credits = data_sample;
    repeat (3000) @(posedge clk);
    check(outstanding_now == 0 && aw_queue.size() == 0,
          "memory transactions left after the flush");
    check_credits("after the flush");

    // Whether a flushed write reached memory is free, so its blocks start over from memory
    for (int unsigned i = 0; i < MemBytes; i++) begin
      if (block_lost[i/BlockBytes]) ref_mem[i] = mem[i];
    end
    for (int b = 0; b < NumBlocks; b++) block_lost[b] = 1'b0;
    driver_enable = 1'b1;
  endtask

  initial begin
    string test;
    int unsigned count;
    errors = 0;
    checks = 0;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("count=%d", count)) count = 2000;

    cfg.node_id = OwnNode;
    cfg.cong_data_threshold = '1;
    cfg.cong_outstanding_threshold = '1;
    mem_latency_min = 2;
    mem_latency_max = 60;
    ready_percent = 80;
    rsp_ready_percent = 80;
    gap_percent = 10;
    read_percent = 45;
    write_percent = 43;
    error_block_percent = 8;
    hdr_credits = TgtHdrEntries;
    data_credits = TgtDataLines;
    driver_enable = 1'b1;
    flush_request = 1'b0;
    link_flush = 1'b0;
    driver_lines_left = 0;
    mem_hold_r = 1'b0;
    rate_measure = 1'b0;
    only_reads = 1'b0;
    check_marks_all = 1'b0;
    check_marks_none = 1'b0;
    marks_from_ce = 1'b0;
    ce_percent = 0;
    ce_sent = 0;
    status_count_marks = 0;
    req_hdr_valid = 1'b0;
    req_line_valid = 1'b0;
    req_hdr = '0;
    req_line = '0;
    bvalid = 1'b0;
    rvalid = 1'b0;
    bid = '0;
    bresp = '0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;
    for (int unsigned i = 0; i < MemBytes; i++) begin
      mem[i] = 8'($urandom());
      ref_mem[i] = mem[i];
    end
    foreach (last_line_cycle[t]) last_line_cycle[t] = 0;

    reset_dut();

    unique case (test)
      "random": begin
        random_traffic(count, LastPlainBlock + 1);
        wait_idle(50000, "random");
        check_credits("random");
      end
      "same_block": begin
        // Few blocks, fast memory and few gaps, so writes and atomics meet on one hash
        gap_percent = 0;
        ready_percent = 95;
        random_traffic(count, 3);
        wait_idle(50000, "same block");
        check_credits("same block");
      end
      "backpressure": begin
        ready_percent = 30;
        rsp_ready_percent = 25;
        mem_latency_max = 300;
        random_traffic(count, LastPlainBlock + 1);
        wait_idle(200000, "backpressure");
        check_credits("backpressure");
      end
      "marks": begin
        cfg.cong_data_threshold = '0;
        cfg.cong_outstanding_threshold = '0;
        check_marks_all = 1'b1;
        random_traffic(count / 4, LastPlainBlock + 1);
        wait_idle(50000, "marks on");
        check_marks_all = 1'b0;
        cfg.cong_data_threshold = '1;
        cfg.cong_outstanding_threshold = '1;
        check_marks_none = 1'b1;
        random_traffic(count / 4, LastPlainBlock + 1);
        wait_idle(50000, "marks off");
        check_marks_none = 1'b0;

        // Data occupancy alone: at zero every request is marked, and reads that leave an
        // empty line buffer stay under a threshold of one line
        cfg.cong_data_threshold = '0;
        check_marks_all = 1'b1;
        random_traffic(count / 8, LastPlainBlock + 1);
        wait_idle(50000, "data marks on");
        check_marks_all = 1'b0;
        cfg.cong_data_threshold = 1;
        only_reads = 1'b1;
        check_marks_none = 1'b1;
        random_traffic(count / 8, LastPlainBlock + 1);
        wait_idle(50000, "data marks off");
        check_marks_none = 1'b0;
        only_reads = 1'b0;
        cfg.cong_data_threshold = '1;
        outstanding_test();
        check_credits("marks");
      end
      "ce_mark": begin
        ce_mark_test(count);
        check_credits("ce marks");
      end
      "rate": begin
        rate_test(count);
        check_credits("rate");
      end
      "hazard": begin
        hazard_stream(count, 8);
        hazard_stream(count, 24);
        check_credits("hazard");
      end
      "atomic_b_errors": begin
        // Mostly atomics, half of them on the blocks that fail on R or on B alone
        read_percent = 20;
        write_percent = 20;
        error_block_percent = 50;
        random_traffic(count, 8);
        wait_idle(50000, "atomic errors on B");
        check_credits("atomic errors on B");
        $display("B-only errors on AtomicLoad %0d, AtomicSwap %0d, AtomicCompare %0d",
                 b_error_atomics[0], b_error_atomics[1], b_error_atomics[2]);
        $display("data atomics with R first %0d, with B first %0d", atomic_r_first,
                 atomic_b_first);
        foreach (b_error_atomics[k]) begin
          check(b_error_atomics[k] > 0, $sformatf("no B-only error on atomic kind %0d", k));
        end
        check(atomic_r_first > 0 && atomic_b_first > 0, "R and B of atomics came in one order only");
      end
      "flush": begin
        for (int round = 0; round < 3; round++) flush_test();
        random_traffic(count / 2, LastPlainBlock + 1);
        wait_idle(50000, "after flush");
        check_credits("after flush");
      end
      default: $fatal(1, "unknown test %s", test);
    endcase

    check_memory(test);
    check(node_errors_sent == 0 || status_count_node_errors > 0, "node errors counted");
    $display("%0d requests, %0d node errors, %0d marked, peak %0d outstanding", sent,
             node_errors_sent, marks_seen, outstanding_peak);
    if (errors == 0 && checks > 0) begin
      $display("%0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

  // Status events
  always @(posedge clk) begin
    if (rst_n && status.node_error_evt) status_count_node_errors++;
    if (rst_n && status.mark_evt) status_count_marks++;
  end

  // Hang guard
  initial begin
    int unsigned limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 2_000_000;
    wait (cycle > limit);
    $error("test did not finish in %0d cycles", limit);
    $finish;
  end

endmodule
