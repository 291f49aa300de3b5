// Flit packer. Request messages (with write data read ahead from the request queue SRAM) and
// response messages are cut into 16-byte slots and streamed through slots 1 to 14 of four-beat
// flits. We pick a VC round robin at message boundaries once the peer's credits cover the
// message and the VC holds a slot-rate token, and close a flit early with zero slots when
// nothing is ready. The tokens hold each VC to about one receiver output cycle per beat, so the
// unpacker at the peer never falls behind.

`include "tl_assert.svh"

module tl_flit_pack
  import tl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic link_active_i,
    input logic link_flush_i,

    // Request VC
    input  logic        req_msg_valid_i,
    output logic        req_msg_ready_o,
    input  req_msg_t    req_msg_i,
    output logic        wdata_rd_en_o,
    output rq_block_t   wdata_rd_block_o,
    output line_index_t wdata_rd_line_o,
    input  line_t       wdata_rd_data_i,
    input  strb_t       wdata_rd_strb_i,
    output logic        block_free_valid_o,
    output rq_block_t   block_free_o,

    // Response VC
    input  logic     rsp_msg_valid_i,
    output logic     rsp_msg_ready_o,
    input  rsp_hdr_t rsp_msg_i,
    input  logic     rsp_data_valid_i,
    output logic     rsp_data_ready_o,
    input  line_t    rsp_data_i,

    // Peer credits from every good received header
    input logic      rx_hdr_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the kind and the credit fields matter here
    input flit_hdr_t rx_hdr_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Own credit returns
    input  logic        req_hdr_credit_i,
    input  logic        req_data_credit_i,
    input  logic        rsp_hdr_credit_i,
    input  credit_t     req_hdr_free_i,
    input  credit_t     req_data_free_i,
    input  credit_t     rsp_hdr_free_i,
    output credit_cnt_t credit_cnt_o,
    output credit_cnt_t init_credit_o,

    // Flit beats to the retry unit, slots 0 and 15 left zero
    output logic                       tx_beat_valid_o,
    input  logic                       tx_beat_ready_i,
    output line_t                      tx_beat_o,
    output logic  [BeatIndexWidth-1:0] tx_beat_index_o
);

  typedef enum logic {
    VcReq = 1'b0,
    VcRsp = 1'b1
  } vc_e;

  localparam int unsigned NumVcs = 2;
  localparam int unsigned LineCountWidth = LineIndexWidth + 1;
  typedef logic [LineCountWidth-1:0] line_count_t;

  typedef struct packed {
    req_hdr_t    hdr;
    rq_block_t   block;
    line_count_t lines;
    logic        strobes;
  } req_entry_t;

  typedef struct packed {
    req_hdr_t    hdr;
    line_count_t lines;
    logic        strobes;
  } asm_entry_t;

  typedef struct packed {
    logic        data;
    logic        free;
    logic        first;
    logic        last;
    logic        strobes;
    line_index_t line;
    rq_block_t   block;
  } read_tag_t;

  typedef struct packed {
    line_t                     data;
    logic [BeatIndexWidth-1:0] index;
  } beat_t;

  // Queue and buffer sizes
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned PrefetchLines = 5;
  // Sixteen lines is the shallowest ring that leaves flip-flops for a register-file macro
  localparam int unsigned PrefetchRingDepth = 16;
  localparam int unsigned PrefetchCountWidth = $clog2(PrefetchRingDepth + 1);
  localparam int unsigned StrobeDepth = 2;
  localparam int unsigned StrobeCountWidth = $clog2(StrobeDepth + 1);
  localparam int unsigned InflightWidth = $clog2(WdataRdLatency + 1);
  localparam int unsigned SlotBufDepth = 16;
  localparam int unsigned SlotCountWidth = $clog2(SlotBufDepth + 1);
  localparam int unsigned HeaderGroupMax = 1 + StrobeSlots;
  localparam int unsigned PushSlotsMax = SlotsPerLine + HeaderGroupMax;
  localparam int unsigned PushCountWidth = $clog2(PushSlotsMax + 1);
  localparam int unsigned PopCountWidth = $clog2(SlotsPerBeat + 1);
  localparam int unsigned EdgeBeatSlots = SlotsPerBeat - 1;
  localparam int unsigned LastBeat = BeatsPerFlit - 1;

  // Each beat sent earns one token per VC, and a message spends one token per receiver output
  // cycle it needs there (one for a header without data, else one per line). A message may
  // start on any positive balance and leave the VC in debt. Its own beats then bring the
  // balance back above zero, so a VC can never wait for tokens on an empty stream.
  localparam int unsigned TokenMax = 4;
  localparam int unsigned CostMax = LinesPerBlock;
  localparam int unsigned TokenWidth = $clog2(TokenMax + 1) + 1;
  typedef logic signed [TokenWidth-1:0] token_t;

  function automatic credit_cnt_t add_credits(credit_cnt_t a, credit_cnt_t b);
    credit_cnt_t sum;
    sum.req_hdr  = a.req_hdr + b.req_hdr;
    sum.req_data = a.req_data + b.req_data;
    sum.rsp_hdr  = a.rsp_hdr + b.rsp_hdr;
    return sum;
  endfunction

  function automatic credit_cnt_t sub_credits(credit_cnt_t a, credit_cnt_t b);
    credit_cnt_t diff;
    diff.req_hdr  = a.req_hdr - b.req_hdr;
    diff.req_data = a.req_data - b.req_data;
    diff.rsp_hdr  = a.rsp_hdr - b.rsp_hdr;
    return diff;
  endfunction

  function automatic token_t message_cost(line_count_t lines);
    return (lines == '0) ? token_t'(1) : token_t'(lines);
  endfunction

  // ---------------------------------------------------------------------
  // Own credit returns
  // ---------------------------------------------------------------------

  credit_cnt_t own_count_q;
  credit_cnt_t own_init_q;
  credit_cnt_t own_step;
  logic        sample_q;

  assign own_step.req_hdr  = credit_t'(req_hdr_credit_i);
  assign own_step.req_data = credit_t'(req_data_credit_i);
  assign own_step.rsp_hdr  = credit_t'(rsp_hdr_credit_i);

  // The free space is sampled once, in the cycle after reset or after the flush pulse, when the
  // units have dropped what they held. The return count restarts in that same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q    <= 1'b1;
      own_count_q <= '0;
      own_init_q  <= '0;
    end else begin
      sample_q <= link_flush_i;
      if (sample_q) begin
        own_init_q.req_hdr  <= req_hdr_free_i;
        own_init_q.req_data <= req_data_free_i;
        own_init_q.rsp_hdr  <= rsp_hdr_free_i;
        own_count_q         <= own_step;
      end else begin
        own_count_q <= add_credits(own_count_q, own_step);
      end
    end
  end

  assign credit_cnt_o  = own_count_q;
  assign init_credit_o = own_init_q;

  // ---------------------------------------------------------------------
  // Peer credits
  // ---------------------------------------------------------------------

  credit_cnt_t peer_init_q;
  credit_cnt_t peer_returned_q;
  credit_cnt_t peer_limit_q;
  credit_cnt_t used_q;
  credit_cnt_t used_step;
  credit_cnt_t available;

  logic        peer_header;

  assign available = sub_credits(peer_limit_q, used_q);

  // While the link is up, an init flit with the seen bit clear comes from a peer that was reset
  // and counts from a new sample. We skip it, because link down follows, and an active link
  // takes no new init credits at all.
  assign peer_header = rx_hdr_valid_i &&
      !(link_active_i && rx_hdr_i.kind == FlitInit && !rx_hdr_i.init.seen);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_init_q     <= '0;
      peer_returned_q <= '0;
      peer_limit_q    <= '0;
      used_q          <= '0;
    end else if (link_flush_i) begin
      peer_init_q     <= '0;
      peer_returned_q <= '0;
      peer_limit_q    <= '0;
      used_q          <= '0;
    end else begin
      if (peer_header) begin
        peer_returned_q <= rx_hdr_i.credits;
      end
      if (peer_header && !link_active_i && rx_hdr_i.kind == FlitInit) begin
        peer_init_q <= rx_hdr_i.init.credits;
      end
      peer_limit_q <= add_credits(peer_init_q, peer_returned_q);
      used_q       <= add_credits(used_q, used_step);
    end
  end

  // ---------------------------------------------------------------------
  // Request admission
  // ---------------------------------------------------------------------

  line_count_t req_lines;
  logic        req_credit_ok;
  logic        req_accept;
  req_entry_t  req_entry;

  always_comb begin
    unique case (req_msg_i.hdr.op)
      MsgWrite:  req_lines = line_count_t'(req_msg_i.hdr.lines_m1) + 1'b1;
      MsgAtomic: req_lines = line_count_t'(1);
      default:   req_lines = '0;
    endcase
  end

  assign req_credit_ok = (available.req_hdr != '0) && (available.req_data >= credit_t'(req_lines));

  logic       fetch_in_ready;
  logic       fetch_valid;
  logic       fetch_out_ready;
  req_entry_t fetch_head;
  logic       draining_q;

  assign req_msg_ready_o = link_active_i && !link_flush_i && !draining_q && fetch_in_ready &&
      req_credit_ok;
  assign req_accept = req_msg_valid_i && req_msg_ready_o;

  assign req_entry.hdr = req_msg_i.hdr;
  assign req_entry.block = req_msg_i.block;
  assign req_entry.lines = req_lines;
  assign req_entry.strobes = req_msg_i.hdr.sparse && (req_lines != '0);

  // The occupancy of this and the other short queues is not needed, so count_o stays open
  /* verilator lint_off PINCONNECTEMPTY */
  tl_fifo #(
      .T    (req_entry_t),
      .Depth(QueueDepth)
  ) u_fetch_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (req_accept),
      .in_ready_o (fetch_in_ready),
      .in_data_i  (req_entry),
      .out_valid_o(fetch_valid),
      .out_ready_i(fetch_out_ready),
      .out_data_o (fetch_head),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------
  // Write data prefetch
  // ---------------------------------------------------------------------

  line_index_t                          fetch_offset_q;
  logic                                 fetch_first;
  logic                                 fetch_last;
  logic                                 fetch_active;
  logic                                 fetch_read;
  logic                                 fetch_pass;
  logic                                 fetch_pop;
  logic                                 line_space;
  logic                                 strobe_ok;
  logic        [  StrobeCountWidth-1:0] sparse_pending_q;
  logic        [PrefetchCountWidth-1:0] line_count;
  logic        [     InflightWidth-1:0] inflight;
  read_tag_t                            read_pipe_q          [WdataRdLatency];
  read_tag_t                            read_new;
  read_tag_t                            read_out;
  logic                                 asm_in_ready;
  logic                                 drain_pop;
  logic                                 header_strobes_taken;
  logic                                 line_pop_req;

  always_comb begin
    inflight = '0;
    for (int unsigned i = 0; i < WdataRdLatency; i++) begin
      inflight = inflight + InflightWidth'(read_pipe_q[i].data);
    end
  end

  // A line popped in this cycle leaves room for the read issued now, which saves one line of
  // prefetch at the full write rate.
  assign line_space = (32'(line_count) + 32'(inflight)) < PrefetchLines + 32'(line_pop_req);
  assign fetch_first = (fetch_offset_q == '0);
  assign fetch_last = (line_count_t'(fetch_offset_q) + 1'b1 == fetch_head.lines);
  assign strobe_ok = !fetch_head.strobes || !fetch_first || (32'(sparse_pending_q) < StrobeDepth);
  assign fetch_active = fetch_valid && !draining_q && !link_flush_i;

  // A message without data passes straight on, the others after their last line read
  assign fetch_pass = fetch_active && (fetch_head.lines == '0) && asm_in_ready;
  assign fetch_read = fetch_active && (fetch_head.lines != '0) && line_space && strobe_ok &&
      (!fetch_last || asm_in_ready);
  assign fetch_pop = fetch_pass || (fetch_read && fetch_last);
  assign fetch_out_ready = fetch_pop || drain_pop;

  assign wdata_rd_en_o = fetch_read;
  assign wdata_rd_block_o = fetch_head.block;
  assign wdata_rd_line_o = fetch_head.hdr.addr[BlockOffsetWidth-1:LineOffsetWidth] + fetch_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_offset_q <= '0;
    end else if (link_flush_i || fetch_pop) begin
      fetch_offset_q <= '0;
    end else if (fetch_read) begin
      fetch_offset_q <= fetch_offset_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sparse_pending_q <= '0;
    end else if (link_flush_i) begin
      sparse_pending_q <= '0;
    end else begin
      sparse_pending_q <= sparse_pending_q
          + StrobeCountWidth'(fetch_read && fetch_first && fetch_head.strobes)
          - StrobeCountWidth'(header_strobes_taken);
    end
  end

  // Read tags travel beside the SRAM read. A flush kills their data but keeps the block free
  // of a last line, so every block still goes back exactly once.
  assign read_new.data = fetch_read;
  assign read_new.free = fetch_read && fetch_last;
  assign read_new.first = fetch_first;
  assign read_new.last = fetch_last;
  assign read_new.strobes = fetch_head.strobes;
  assign read_new.line = wdata_rd_line_o;
  assign read_new.block = fetch_head.block;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < WdataRdLatency; i++) begin
        read_pipe_q[i] <= '0;
      end
    end else begin
      read_pipe_q[0] <= read_new;
      for (int unsigned i = 1; i < WdataRdLatency; i++) begin
        read_pipe_q[i] <= read_pipe_q[i-1];
      end
      if (link_flush_i) begin
        for (int unsigned i = 1; i < WdataRdLatency; i++) begin
          read_pipe_q[i].data <= 1'b0;
        end
      end
    end
  end

  assign read_out = read_pipe_q[WdataRdLatency-1];

  logic read_land;
  logic line_valid_req;
  line_t line_data_req;
  logic ring_valid;
  logic ring_pop;
  logic [PrefetchCountWidth-1:0] ring_count;
  logic head_valid_q;

  assign read_land = read_out.data && !link_flush_i;

  // The ring's read data is the head line. A head taken in this cycle is replaced from the ring
  // in the same cycle, so one line per cycle keeps flowing.
  assign ring_pop  = ring_valid && (!head_valid_q || line_pop_req);

  tl_ring #(
      .Width($bits(line_t)),
      .Depth(PrefetchRingDepth)
  ) u_line_ring (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (link_flush_i),
      .push_i     (read_land),
      .push_data_i(wdata_rd_data_i),
      .pop_i      (ring_pop),
      .pop_data_o (line_data_req),
      .valid_o    (ring_valid),
      .count_o    (ring_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (link_flush_i) begin
      head_valid_q <= 1'b0;
    end else if (ring_pop) begin
      head_valid_q <= 1'b1;
    end else if (line_pop_req) begin
      head_valid_q <= 1'b0;
    end
  end

  assign line_valid_req = head_valid_q;
  assign line_count = ring_count + PrefetchCountWidth'(head_valid_q);

  // Strobes of a sparse message, written line by line into its own queue entry. The entry at
  // the write pointer is always free while a message fills it, because sparse_pending_q counts
  // that message and stops the next one at StrobeDepth.
  localparam int unsigned StrobePtrWidth = (StrobeDepth > 1) ? $clog2(StrobeDepth) : 1;

  block_strb_t                        strobe_store_q    [StrobeDepth];
  logic        [  StrobePtrWidth-1:0] strobe_wr_ptr_q;
  logic        [  StrobePtrWidth-1:0] strobe_rd_ptr_q;
  logic        [StrobeCountWidth-1:0] strobe_count_q;
  block_strb_t                        strobe_entry_next;
  logic                               strobe_write;
  logic                               strobe_push;
  logic                               strobe_valid;
  block_strb_t                        strobe_head;

  assign strobe_write = read_land && read_out.strobes;
  assign strobe_push  = strobe_write && read_out.last;
  assign strobe_valid = (strobe_count_q != '0);
  assign strobe_head  = strobe_store_q[strobe_rd_ptr_q];

  always_comb begin
    strobe_entry_next = read_out.first ? '0 : strobe_store_q[strobe_wr_ptr_q];
    strobe_entry_next[{read_out.line, LineOffsetWidth'(0)}+:LineBytes] = wdata_rd_strb_i;
  end

  for (genvar e = 0; e < StrobeDepth; e++) begin : g_strobe_entry
    always_ff @(posedge clk_i) begin
      if (strobe_write && strobe_wr_ptr_q == StrobePtrWidth'(e)) begin
        strobe_store_q[e] <= strobe_entry_next;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_wr_ptr_q <= '0;
      strobe_rd_ptr_q <= '0;
      strobe_count_q  <= '0;
    end else if (link_flush_i) begin
      strobe_wr_ptr_q <= '0;
      strobe_rd_ptr_q <= '0;
      strobe_count_q  <= '0;
    end else begin
      if (strobe_push) begin
        strobe_wr_ptr_q <= (32'(strobe_wr_ptr_q) == StrobeDepth - 1) ? '0 : strobe_wr_ptr_q + 1'b1;
      end
      if (header_strobes_taken) begin
        strobe_rd_ptr_q <= (32'(strobe_rd_ptr_q) == StrobeDepth - 1) ? '0 : strobe_rd_ptr_q + 1'b1;
      end
      strobe_count_q <= strobe_count_q + StrobeCountWidth'(strobe_push)
          - StrobeCountWidth'(header_strobes_taken);
    end
  end

  // ---------------------------------------------------------------------
  // Block returns
  // ---------------------------------------------------------------------

  // After a flush we drain the fetch queue and give back the blocks of the writes still in it.
  // A partly read write is among them, because it leaves the queue only with its last read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      draining_q <= 1'b0;
    end else if (link_flush_i) begin
      draining_q <= 1'b1;
    end else if (!fetch_valid) begin
      draining_q <= 1'b0;
    end
  end

  assign drain_pop = draining_q && fetch_valid && !read_out.free;
  assign block_free_valid_o = read_out.free || (drain_pop && (fetch_head.lines != '0));
  assign block_free_o = read_out.free ? read_out.block : fetch_head.block;

  // ---------------------------------------------------------------------
  // Message assembly
  // ---------------------------------------------------------------------

  logic       asm_valid;
  logic       asm_pop;
  asm_entry_t asm_entry;
  asm_entry_t asm_head;

  assign asm_entry.hdr = fetch_head.hdr;
  assign asm_entry.lines = fetch_head.lines;
  assign asm_entry.strobes = fetch_head.strobes;

  /* verilator lint_off PINCONNECTEMPTY */
  tl_fifo #(
      .T    (asm_entry_t),
      .Depth(QueueDepth)
  ) u_asm_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (link_flush_i),
      .in_valid_i (fetch_pop),
      .in_ready_o (asm_in_ready),
      .in_data_i  (asm_entry),
      .out_valid_o(asm_valid),
      .out_ready_i(asm_pop),
      .out_data_o (asm_head),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic                             cur_active_q;
  vc_e                              cur_vc_q;
  line_count_t                      cur_left_q;
  vc_e                              prio_q;
  token_t                           tokens_q          [NumVcs];
  logic        [SlotCountWidth-1:0] slot_count;
  logic                             slot_room;
  logic                             line_valid;
  line_t                            line_data;
  logic                             line_push;
  logic                             boundary;
  token_t                           req_cost;
  logic                             req_token_blocked;
  logic                             req_ready;
  line_count_t                      rsp_lines;
  token_t                           rsp_cost;
  logic                             rsp_ready;
  logic                             pick_rsp;
  logic                             hdr_push;
  logic                             req_take;
  logic                             rsp_take;
  logic                             beat_push;

  always_comb begin
    unique case (rsp_msg_i.op)
      MsgReadRsp: rsp_lines = line_count_t'(rsp_msg_i.lines_m1) + 1'b1;
      MsgAtomicRsp: rsp_lines = line_count_t'(1);
      default: rsp_lines = '0;
    endcase
  end

  assign slot_room = (32'(slot_count) + PushSlotsMax) <= SlotBufDepth;
  assign line_valid = (cur_vc_q == VcReq) ? line_valid_req : rsp_data_valid_i;
  assign line_data = (cur_vc_q == VcReq) ? line_data_req : rsp_data_i;
  assign line_push = !link_flush_i && slot_room && cur_active_q && line_valid;
  assign boundary = !cur_active_q || (line_push && (cur_left_q == line_count_t'(1)));

  assign req_cost = message_cost(asm_head.lines);
  assign req_token_blocked = tokens_q[VcReq] <= 0;
  assign req_ready = asm_valid && (!asm_head.strobes || strobe_valid) && !req_token_blocked;
  assign rsp_cost = message_cost(rsp_lines);
  assign rsp_ready = rsp_msg_valid_i && link_active_i && (available.rsp_hdr != '0) &&
      (tokens_q[VcRsp] > 0);

  assign pick_rsp = rsp_ready && (!req_ready || (prio_q == VcRsp));
  assign hdr_push = !link_flush_i && slot_room && boundary && (req_ready || rsp_ready);
  assign req_take = hdr_push && !pick_rsp;
  assign rsp_take = hdr_push && pick_rsp;

  assign asm_pop = req_take;
  assign header_strobes_taken = req_take && asm_head.strobes;
  assign line_pop_req = line_push && (cur_vc_q == VcReq);
  assign rsp_msg_ready_o = rsp_take;
  assign rsp_data_ready_o = line_push && (cur_vc_q == VcRsp);

  always_comb begin
    used_step = '0;
    if (req_accept) begin
      used_step.req_hdr  = credit_t'(1);
      used_step.req_data = credit_t'(req_lines);
    end
    if (rsp_take) begin
      used_step.rsp_hdr = credit_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_active_q <= 1'b0;
      cur_vc_q     <= VcReq;
      cur_left_q   <= '0;
      prio_q       <= VcReq;
    end else if (link_flush_i) begin
      cur_active_q <= 1'b0;
      cur_left_q   <= '0;
    end else if (hdr_push) begin
      cur_vc_q <= pick_rsp ? VcRsp : VcReq;
      prio_q   <= pick_rsp ? VcReq : VcRsp;
      if (pick_rsp) begin
        cur_active_q <= (rsp_lines != '0);
        cur_left_q   <= rsp_lines;
      end else begin
        cur_active_q <= (asm_head.lines != '0);
        cur_left_q   <= asm_head.lines;
      end
    end else if (line_push) begin
      cur_active_q <= (cur_left_q != line_count_t'(1));
      cur_left_q   <= cur_left_q - 1'b1;
    end
  end

  // Slot tokens
  for (genvar v = 0; v < NumVcs; v++) begin : g_tokens
    token_t spend;
    token_t next;

    assign spend = (req_take && (v == VcReq)) ? req_cost :
                   (rsp_take && (v == VcRsp)) ? rsp_cost : '0;
    assign next = tokens_q[v] - spend + token_t'(beat_push);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tokens_q[v] <= token_t'(TokenMax);
      end else if (link_flush_i) begin
        tokens_q[v] <= token_t'(TokenMax);
      end else begin
        tokens_q[v] <= (next > token_t'(TokenMax)) ? token_t'(TokenMax) : next;
      end
    end
  end

  // Slots of this cycle: a line first, then the next message's header and strobes
  logic  [PushCountWidth-1:0] push_count;
  slot_t                      push_slots   [PushSlotsMax];
  slot_t                      header_slot;
  logic                       push_strobes;

  assign header_slot  = pick_rsp ? slot_t'(rsp_msg_i) : slot_t'(asm_head.hdr);
  assign push_strobes = req_take && asm_head.strobes;

  always_comb begin
    for (int unsigned i = 0; i < PushSlotsMax; i++) begin
      push_slots[i] = '0;
    end
    if (line_push) begin
      for (int unsigned i = 0; i < SlotsPerLine; i++) begin
        push_slots[i] = line_data[i*SlotWidth+:SlotWidth];
      end
      push_slots[SlotsPerLine]   = header_slot;
      push_slots[SlotsPerLine+1] = strobe_head[0+:SlotWidth];
      push_slots[SlotsPerLine+2] = strobe_head[SlotWidth+:SlotWidth];
    end else begin
      push_slots[0] = header_slot;
      push_slots[1] = strobe_head[0+:SlotWidth];
      push_slots[2] = strobe_head[SlotWidth+:SlotWidth];
    end
    push_count = (line_push ? PushCountWidth'(SlotsPerLine) : '0)
        + (hdr_push ? PushCountWidth'(1) : '0)
        + (push_strobes ? PushCountWidth'(StrobeSlots) : '0);
  end

  // ---------------------------------------------------------------------
  // Slot stream and beats
  // ---------------------------------------------------------------------

  logic  [PopCountWidth-1:0] pop_count;
  slot_t                     peek_slots[SlotsPerBeat];

  tl_flit_pack_wide_fifo #(
      .T      (slot_t),
      .Depth  (SlotBufDepth),
      .PushMax(PushSlotsMax),
      .PopMax (SlotsPerBeat)
  ) u_slot_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (link_flush_i),
      .push_count_i(push_count),
      .push_data_i (push_slots),
      .pop_count_i (pop_count),
      .peek_data_o (peek_slots),
      .count_o     (slot_count)
  );

  logic  [BeatIndexWidth-1:0] beat_q;
  logic                       pad_q;
  logic  [ PopCountWidth-1:0] need;
  logic                       full_beat;
  logic                       pending;
  logic                       close;
  logic                       out_ready;
  beat_t                      beat;

  assign need = ((beat_q == '0) || (beat_q == BeatIndexWidth'(LastBeat))) ?
      PopCountWidth'(EdgeBeatSlots) : PopCountWidth'(SlotsPerBeat);
  assign full_beat = (slot_count >= SlotCountWidth'(need));

  // Something that will reach the slot stream without a beat being sent first. A request
  // waiting for tokens is not, because only sent beats bring tokens.
  assign pending = cur_active_q || hdr_push || req_accept ||
      (asm_valid && !req_token_blocked) || (!asm_valid && fetch_valid && !draining_q);

  assign close = !pending && ((slot_count != '0) || (beat_q != '0));
  assign beat_push = out_ready && !link_flush_i && (pad_q || full_beat || close);

  always_comb begin
    pop_count = '0;
    if (beat_push && !pad_q) begin
      pop_count = full_beat ? need : PopCountWidth'(slot_count);
    end
  end

  // Beat 0 starts after the flit header slot
  always_comb begin
    beat.data  = '0;
    beat.index = beat_q;
    if (beat_q == '0) begin
      for (int unsigned k = 0; k < EdgeBeatSlots; k++) begin
        if (k < 32'(pop_count)) begin
          beat.data[(k+1)*SlotWidth+:SlotWidth] = peek_slots[k];
        end
      end
    end else begin
      for (int unsigned k = 0; k < SlotsPerBeat; k++) begin
        if (k < 32'(pop_count)) begin
          beat.data[k*SlotWidth+:SlotWidth] = peek_slots[k];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      pad_q  <= 1'b0;
    end else if (link_flush_i) begin
      beat_q <= '0;
      pad_q  <= 1'b0;
    end else if (beat_push) begin
      beat_q <= beat_q + 1'b1;
      if (beat_q == BeatIndexWidth'(LastBeat)) begin
        pad_q <= 1'b0;
      end else if (!full_beat) begin
        pad_q <= 1'b1;
      end
    end
  end

  beat_t beat_out;

  /* verilator lint_off PINCONNECTEMPTY */
  tl_fifo #(
      .T    (beat_t),
      .Depth(2)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (link_flush_i),
      .in_valid_i (beat_push),
      .in_ready_o (out_ready),
      .in_data_i  (beat),
      .out_valid_o(tx_beat_valid_o),
      .out_ready_i(tx_beat_ready_i),
      .out_data_o (beat_out),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign tx_beat_o = beat_out.data;
  assign tx_beat_index_o = beat_out.index;

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------

  // The tracker and the target withdraw their offers in the flush cycle itself
  `TL_ASSERT(
      ReqMsgHeld_A,
      req_msg_valid_i && !req_msg_ready_o && !link_flush_i |=> link_flush_i || (req_msg_valid_i && $stable
      (req_msg_i)))
  `TL_ASSERT(
      RspMsgHeld_A,
      rsp_msg_valid_i && !rsp_msg_ready_o && !link_flush_i |=> link_flush_i || (rsp_msg_valid_i && $stable
      (rsp_msg_i)))
  `TL_ASSERT(TxBeatHeld_A,
             tx_beat_valid_o && !tx_beat_ready_i && !link_flush_i |=> tx_beat_valid_o && $stable
             (tx_beat_o) && $stable(tx_beat_index_o))
  `TL_ASSERT(ReqOpLegal_A, req_accept |-> req_msg_i.hdr.op inside {MsgRead, MsgWrite, MsgAtomic})
  `TL_ASSERT(RspOpLegal_A, rsp_take |-> rsp_msg_i.op inside {MsgReadRsp, MsgWriteRsp, MsgAtomicRsp})
  `TL_ASSERT(AtomicOneLine_A,
             req_accept && req_msg_i.hdr.op == MsgAtomic |-> req_msg_i.hdr.lines_m1 == '0)
  `TL_ASSERT(
      ReqSpanInBlock_A,
      req_accept && req_lines != '0 |-> 32'(req_msg_i.hdr.addr[BlockOffsetWidth-1:LineOffsetWidth]) + 32'(req_lines) <= LinesPerBlock)
  `TL_ASSERT(PrefetchNoOverflow_A, 32'(line_count) + 32'(inflight) <= PrefetchLines)
  `TL_ASSERT_INIT(PrefetchFitsRing_A, PrefetchLines <= PrefetchRingDepth)
  `TL_ASSERT(StrobeQueueRoom_A, strobe_push |-> 32'(strobe_count_q) < StrobeDepth)
  `TL_ASSERT(StrobeQueuePop_A, header_strobes_taken |-> strobe_valid)
  `TL_ASSERT(StrobeQueueBound_A, strobe_count_q <= sparse_pending_q)
  `TL_ASSERT(StrobePendingBound_A, 32'(sparse_pending_q) <= StrobeDepth)
  `TL_ASSERT(
      TokensBound_A,
      tokens_q[VcReq] <= token_t'(TokenMax) && tokens_q[VcRsp] <= token_t'(TokenMax) && tokens_q[VcReq] > -token_t'(CostMax) && tokens_q[VcRsp] > -token_t'(CostMax))
  `TL_ASSERT(
      NoTokenWaitWhenIdle_A,
      !cur_active_q && slot_count == '0 && beat_q == '0 |-> tokens_q[VcReq] > 0 && tokens_q[VcRsp] > 0)
  `TL_ASSERT(OneBlockFree_A, !(read_out.free && drain_pop))
  `TL_ASSERT(NoReadWhileDraining_A, draining_q |-> !wdata_rd_en_o && !req_msg_ready_o)
  `TL_ASSERT(LineOnlyInMessage_A, line_push |-> cur_left_q != '0)
  `TL_ASSERT(ReqLineAvailable_A, line_pop_req |-> line_valid_req)
  `TL_ASSERT(BeatsInOrder_A, beat_push && !link_flush_i |=> $past(beat_q) + 1'b1 == beat_q)
  `TL_ASSERT(PadOnlyAfterBoundary_A, beat_push && close && !full_beat |-> !cur_active_q)
  `TL_ASSERT(
      CreditsNeverNegative_A,
      link_active_i |-> available.req_hdr <= credit_t'(TgtHdrEntries) && available.req_data <= credit_t'(TgtDataLines) && available.rsp_hdr <= credit_t'(RspHdrEntries))
  `TL_ASSERT_KNOWN(TxValidKnown_A, tx_beat_valid_o)
  `TL_ASSERT_KNOWN(ReqReadyKnown_A, req_msg_ready_o)
  `TL_ASSERT_KNOWN(BlockFreeKnown_A, block_free_valid_o)

endmodule
