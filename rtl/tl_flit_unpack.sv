// Flit unpacker. We walk the four slots of each accepted beat in order, keep the message
// stream going across flits and drop everything after a padding slot up to the end of its flit.
// Headers go into a small queue per VC, because one beat can carry up to four of them, and the
// data lines wait behind their own headers. Each VC presents at most one header and one line
// per cycle, and a line in the same cycle as a header belongs to the message before it.

`include "tl_assert.svh"

module tl_flit_unpack
  import tl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic link_flush_i,

    // Beats of accepted data flits, never stalled
    input logic                       rx_beat_valid_i,
    input line_t                      rx_beat_i,
    input logic  [BeatIndexWidth-1:0] rx_beat_index_i,

    // Request VC to the target
    output logic      tgt_hdr_valid_o,
    output req_hdr_t  tgt_hdr_o,
    output logic      tgt_line_valid_o,
    output req_line_t tgt_line_o,

    // Response VC to the tracker
    output logic      trk_hdr_valid_o,
    output rsp_hdr_t  trk_hdr_o,
    output logic      trk_line_valid_o,
    output rsp_line_t trk_line_o,

    output logic error_o
);

  typedef enum logic [1:0] {
    ParseHeader = 2'd0,
    ParseStrobe = 2'd1,
    ParseLine   = 2'd2
  } parse_e;

  localparam int unsigned LineCountWidth = LineIndexWidth + 1;
  typedef logic [LineCountWidth-1:0] line_count_t;
  localparam int unsigned PartWidth = $clog2(SlotsPerLine);
  localparam int unsigned LastBeat = BeatsPerFlit - 1;

  // Queue sizes, enough for the burst that the packer's slot tokens allow
  localparam int unsigned HeaderDepth = 8;
  localparam int unsigned HeaderCountWidth = $clog2(HeaderDepth + 1);
  localparam int unsigned HeaderPushWidth = $clog2(SlotsPerBeat + 1);
  localparam int unsigned PushIndexWidth = $clog2(SlotsPerBeat);
  // Eight lines would do, but a line queue must hold more than 4,096 bits to be placed in a
  // macro, and the macro is 32 deep anyway
  localparam int unsigned LineDepth = 16;
  localparam int unsigned LineCountWidthQ = $clog2(LineDepth + 1);

  typedef logic [BlockOffsetWidth-1:0] block_offset_t;

  // Parse state
  typedef struct packed {
    logic                 pad;
    parse_e               phase;
    logic [PartWidth-1:0] part;
    logic                 rsp;
    line_count_t          lines_left;
    line_index_t          line;
    block_offset_t        first_byte;
    block_offset_t        last_byte;
    logic                 sparse;
  } parse_t;

  parse_t                            parse_q;
  parse_t                            parse_d;
  block_strb_t                       strobe_q;
  block_strb_t                       strobe_d;
  // The last slot of a line is taken straight from the beat, so only the first three wait
  slot_t                             line_acc_q     [SlotsPerLine-1];
  slot_t                             line_acc_d     [SlotsPerLine-1];

  slot_t                             req_push_slots [  SlotsPerBeat];
  logic        [HeaderPushWidth-1:0] req_push_count;
  slot_t                             rsp_push_slots [  SlotsPerBeat];
  logic        [HeaderPushWidth-1:0] rsp_push_count;
  logic                              line_done;
  logic                              line_last;
  line_t                             line_data;
  logic                              bad_header;

  // ---------------------------------------------------------------------
  // Input stage
  // ---------------------------------------------------------------------

  // The beat is registered first, so the slot walk starts from flops
  logic                              beat_valid_q;
  line_t                             beat_q;
  logic        [ BeatIndexWidth-1:0] beat_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_index_q <= '0;
    end else begin
      beat_valid_q <= rx_beat_valid_i && !link_flush_i;
      if (rx_beat_valid_i) begin
        beat_index_q <= rx_beat_index_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rx_beat_valid_i) begin
      beat_q <= rx_beat_i;
    end
  end

  // ---------------------------------------------------------------------
  // Slot walk
  // ---------------------------------------------------------------------

  always_comb begin
    parse_d    = parse_q;
    strobe_d   = strobe_q;
    line_acc_d = line_acc_q;
    for (int unsigned i = 0; i < SlotsPerBeat; i++) begin
      req_push_slots[i] = '0;
      rsp_push_slots[i] = '0;
    end
    req_push_count = '0;
    rsp_push_count = '0;
    line_done      = 1'b0;
    line_last      = 1'b0;
    line_data      = '0;
    bad_header     = 1'b0;

    if (beat_valid_q) begin
      for (int unsigned j = 0; j < SlotsPerBeat; j++) begin
        slot_t    slot;
        logic     payload;
        // Views of the slot, of which only the fields that steer the walk are read
        /* verilator lint_off UNUSEDSIGNAL */
        req_hdr_t req_hdr;
        rsp_hdr_t rsp_hdr;
        /* verilator lint_on UNUSEDSIGNAL */
        slot = beat_q[j*SlotWidth+:SlotWidth];
        req_hdr = req_hdr_t'(slot);
        rsp_hdr = rsp_hdr_t'(slot);
        payload  = !((beat_index_q == '0) && (j == HeaderSlot)) &&
            !((beat_index_q == BeatIndexWidth'(LastBeat)) && (j == SlotsPerBeat - 1));

        if (payload && !parse_d.pad) begin
          unique case (parse_d.phase)
            ParseHeader: begin
              unique case (req_hdr.op)
                MsgPad: parse_d.pad = 1'b1;
                MsgRead, MsgWrite, MsgAtomic: begin
                  req_push_slots[req_push_count[PushIndexWidth-1:0]] = slot;
                  req_push_count = req_push_count + 1'b1;
                  parse_d.rsp = 1'b0;
                  unique case (req_hdr.op)
                    MsgWrite:  parse_d.lines_left = line_count_t'(req_hdr.lines_m1) + 1'b1;
                    MsgAtomic: parse_d.lines_left = line_count_t'(1);
                    default:   parse_d.lines_left = '0;
                  endcase
                  parse_d.line = req_hdr.addr[BlockOffsetWidth-1:LineOffsetWidth];
                  parse_d.first_byte = req_hdr.addr[BlockOffsetWidth-1:0];
                  parse_d.last_byte = req_hdr.addr[BlockOffsetWidth-1:0] + req_hdr.bytes_m1;
                  // An atomic's outbound data is the window aligned to its size, which for an
                  // AtomicCompare at the upper half starts below addr
                  if (req_hdr.op == MsgAtomic) begin
                    parse_d.first_byte = req_hdr.addr[BlockOffsetWidth-1:0] & ~req_hdr.bytes_m1;
                    parse_d.last_byte  = req_hdr.addr[BlockOffsetWidth-1:0] | req_hdr.bytes_m1;
                  end
                  parse_d.sparse = req_hdr.sparse && (parse_d.lines_left != '0);
                  parse_d.part = '0;
                  if (parse_d.sparse) begin
                    parse_d.phase = ParseStrobe;
                  end else if (parse_d.lines_left != '0) begin
                    parse_d.phase = ParseLine;
                  end
                end
                MsgReadRsp, MsgWriteRsp, MsgAtomicRsp: begin
                  rsp_push_slots[rsp_push_count[PushIndexWidth-1:0]] = slot;
                  rsp_push_count = rsp_push_count + 1'b1;
                  parse_d.rsp = 1'b1;
                  unique case (rsp_hdr.op)
                    MsgReadRsp: parse_d.lines_left = line_count_t'(rsp_hdr.lines_m1) + 1'b1;
                    MsgAtomicRsp: parse_d.lines_left = line_count_t'(1);
                    default: parse_d.lines_left = '0;
                  endcase
                  parse_d.line   = '0;
                  parse_d.sparse = 1'b0;
                  parse_d.part   = '0;
                  if (parse_d.lines_left != '0) begin
                    parse_d.phase = ParseLine;
                  end
                end
                default: begin
                  // The stream cannot be followed past an unknown opcode, so we drop the rest
                  // of the flit as if it were padding
                  bad_header  = 1'b1;
                  parse_d.pad = 1'b1;
                end
              endcase
            end
            ParseStrobe: begin
              strobe_d[parse_d.part[0]*SlotWidth+:SlotWidth] = slot;
              if (parse_d.part[0]) begin
                parse_d.phase = ParseLine;
                parse_d.part  = '0;
              end else begin
                parse_d.part = parse_d.part + 1'b1;
              end
            end
            default: begin
              if (parse_d.part == PartWidth'(SlotsPerLine - 1)) begin
                // Take the line now, since the next line may start later in this beat
                for (int unsigned i = 0; i < SlotsPerLine - 1; i++) begin
                  line_data[i*SlotWidth+:SlotWidth] = line_acc_d[i];
                end
                line_data[(SlotsPerLine-1)*SlotWidth+:SlotWidth] = slot;
                line_done = 1'b1;
                line_last = (parse_d.lines_left == line_count_t'(1));
                parse_d.part = '0;
                parse_d.line = parse_d.line + 1'b1;
                parse_d.lines_left = parse_d.lines_left - 1'b1;
                if (line_last) begin
                  parse_d.phase = ParseHeader;
                end
              end else begin
                line_acc_d[parse_d.part] = slot;
                parse_d.part = parse_d.part + 1'b1;
              end
            end
          endcase
        end
      end

      if (beat_index_q == BeatIndexWidth'(LastBeat)) begin
        parse_d.pad = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parse_q <= '0;
    end else if (link_flush_i) begin
      parse_q <= '0;
    end else begin
      parse_q <= parse_d;
    end
  end

  always_ff @(posedge clk_i) begin
    strobe_q   <= strobe_d;
    line_acc_q <= line_acc_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_o <= 1'b0;
    end else begin
      error_o <= bad_header && !link_flush_i;
    end
  end

  // ---------------------------------------------------------------------
  // Line strobes
  // ---------------------------------------------------------------------

  // A line never ends in the beat that carried its header or strobes, so the context registers
  // already hold its message
  strb_t line_strb;

  always_comb begin
    for (int unsigned b = 0; b < LineBytes; b++) begin
      block_offset_t offset;
      offset = {parse_q.line, LineOffsetWidth'(b)};
      line_strb[b] = (offset >= parse_q.first_byte) && (offset <= parse_q.last_byte);
    end
    if (parse_q.sparse) begin
      line_strb = strobe_q[{parse_q.line, LineOffsetWidth'(0)}+:LineBytes];
    end
  end

  // ---------------------------------------------------------------------
  // Request VC queues and output
  // ---------------------------------------------------------------------

  logic                         req_line_push;
  logic                         rsp_line_push;
  slot_t                        req_head_slots[1];
  slot_t                        rsp_head_slots[1];
  logic  [HeaderCountWidth-1:0] req_hdr_count;
  logic  [HeaderCountWidth-1:0] rsp_hdr_count;
  logic                         req_hdr_pop;
  logic                         rsp_hdr_pop;

  assign req_line_push = line_done && !parse_q.rsp && !link_flush_i;
  assign rsp_line_push = line_done && parse_q.rsp && !link_flush_i;

  tl_flit_pack_wide_fifo #(
      .T      (slot_t),
      .Depth  (HeaderDepth),
      .PushMax(SlotsPerBeat),
      .PopMax (1)
  ) u_req_hdr_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (link_flush_i),
      .push_count_i(req_push_count),
      .push_data_i (req_push_slots),
      .pop_count_i (req_hdr_pop),
      .peek_data_o (req_head_slots),
      .count_o     (req_hdr_count)
  );

  // Lines and their strobes share a RAM row
  typedef struct packed {
    strb_t strb;
    line_t data;
  } req_row_t;

  logic req_line_valid;
  logic req_line_pop;
  logic [LineCountWidthQ-1:0] req_lines;
  req_row_t req_row;

  tl_ring #(
      .Width($bits(req_row_t)),
      .Depth(LineDepth)
  ) u_req_line_ring (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (link_flush_i),
      .push_i     (req_line_push),
      .push_data_i({line_strb, line_data}),
      .pop_i      (req_line_pop),
      .pop_data_o (req_row),
      .valid_o    (req_line_valid),
      .count_o    (req_lines)
  );

  req_hdr_t    req_head;
  line_count_t req_head_lines;
  line_count_t req_left_q;
  logic        req_hdr_send;
  logic        req_line_send;

  assign req_head = req_hdr_t'(req_head_slots[0]);
  always_comb begin
    unique case (req_head.op)
      MsgWrite:  req_head_lines = line_count_t'(req_head.lines_m1) + 1'b1;
      MsgAtomic: req_head_lines = line_count_t'(1);
      default:   req_head_lines = '0;
    endcase
  end

  // The next header may go with the last line of the message before it
  assign req_line_send = (req_left_q != '0) && req_line_valid;
  assign req_hdr_send = (req_hdr_count != '0) &&
      ((req_left_q == '0) || ((req_left_q == line_count_t'(1)) && req_line_send));

  assign req_hdr_pop = req_hdr_send && !link_flush_i;
  assign req_line_pop = req_line_send && !link_flush_i;

  // The header waits one cycle beside the RAM read, so a header still meets the last line of
  // the message before it at the outputs
  logic     req_hdr_valid_q;
  req_hdr_t req_hdr_q;
  logic     req_read_q;
  logic     req_read_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_left_q      <= '0;
      req_hdr_valid_q <= 1'b0;
      req_read_q      <= 1'b0;
    end else if (link_flush_i) begin
      req_left_q      <= '0;
      req_hdr_valid_q <= 1'b0;
      req_read_q      <= 1'b0;
    end else begin
      req_hdr_valid_q <= req_hdr_pop;
      req_read_q      <= req_line_pop;
      if (req_hdr_pop) begin
        req_left_q <= req_head_lines;
      end else if (req_line_pop) begin
        req_left_q <= req_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_hdr_pop) begin
      req_hdr_q <= req_head;
    end
    if (req_line_pop) begin
      req_read_last_q <= (req_left_q == line_count_t'(1));
    end
  end

  // The read stage is the output, and the line comes straight from the RAM read data
  assign tgt_hdr_valid_o  = req_hdr_valid_q;
  assign tgt_hdr_o        = req_hdr_q;
  assign tgt_line_valid_o = req_read_q;
  assign tgt_line_o.data  = req_row.data;
  assign tgt_line_o.strb  = req_row.strb;
  assign tgt_line_o.last  = req_read_last_q;

  // ---------------------------------------------------------------------
  // Response VC queues and output
  // ---------------------------------------------------------------------

  tl_flit_pack_wide_fifo #(
      .T      (slot_t),
      .Depth  (HeaderDepth),
      .PushMax(SlotsPerBeat),
      .PopMax (1)
  ) u_rsp_hdr_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (link_flush_i),
      .push_count_i(rsp_push_count),
      .push_data_i (rsp_push_slots),
      .pop_count_i (rsp_hdr_pop),
      .peek_data_o (rsp_head_slots),
      .count_o     (rsp_hdr_count)
  );

  logic rsp_line_valid;
  logic rsp_line_pop;
  logic [LineCountWidthQ-1:0] rsp_lines;
  line_t rsp_row;

  tl_ring #(
      .Width($bits(line_t)),
      .Depth(LineDepth)
  ) u_rsp_line_ring (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (link_flush_i),
      .push_i     (rsp_line_push),
      .push_data_i(line_data),
      .pop_i      (rsp_line_pop),
      .pop_data_o (rsp_row),
      .valid_o    (rsp_line_valid),
      .count_o    (rsp_lines)
  );

  rsp_hdr_t    rsp_head;
  line_count_t rsp_head_lines;
  line_count_t rsp_left_q;
  logic        rsp_hdr_send;
  logic        rsp_line_send;

  assign rsp_head = rsp_hdr_t'(rsp_head_slots[0]);
  always_comb begin
    unique case (rsp_head.op)
      MsgReadRsp: rsp_head_lines = line_count_t'(rsp_head.lines_m1) + 1'b1;
      MsgAtomicRsp: rsp_head_lines = line_count_t'(1);
      default: rsp_head_lines = '0;
    endcase
  end

  assign rsp_line_send = (rsp_left_q != '0) && rsp_line_valid;
  assign rsp_hdr_send = (rsp_hdr_count != '0) &&
      ((rsp_left_q == '0) || ((rsp_left_q == line_count_t'(1)) && rsp_line_send));

  assign rsp_hdr_pop = rsp_hdr_send && !link_flush_i;
  assign rsp_line_pop = rsp_line_send && !link_flush_i;

  logic     rsp_hdr_valid_q;
  rsp_hdr_t rsp_hdr_q;
  logic     rsp_read_q;
  logic     rsp_read_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_left_q      <= '0;
      rsp_hdr_valid_q <= 1'b0;
      rsp_read_q      <= 1'b0;
    end else if (link_flush_i) begin
      rsp_left_q      <= '0;
      rsp_hdr_valid_q <= 1'b0;
      rsp_read_q      <= 1'b0;
    end else begin
      rsp_hdr_valid_q <= rsp_hdr_pop;
      rsp_read_q      <= rsp_line_pop;
      if (rsp_hdr_pop) begin
        rsp_left_q <= rsp_head_lines;
      end else if (rsp_line_pop) begin
        rsp_left_q <= rsp_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_hdr_pop) begin
      rsp_hdr_q <= rsp_head;
    end
    if (rsp_line_pop) begin
      rsp_read_last_q <= (rsp_left_q == line_count_t'(1));
    end
  end

  assign trk_hdr_valid_o  = rsp_hdr_valid_q;
  assign trk_hdr_o        = rsp_hdr_q;
  assign trk_line_valid_o = rsp_read_q;
  assign trk_line_o.data  = rsp_row;
  assign trk_line_o.last  = rsp_read_last_q;

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------

  logic [BeatIndexWidth-1:0] expect_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_index_q <= '0;
    end else if (link_flush_i) begin
      expect_index_q <= '0;
    end else if (beat_valid_q) begin
      expect_index_q <= beat_index_q + 1'b1;
    end
  end

  `TL_ASSERT(BeatsInOrder_A, beat_valid_q && !link_flush_i |-> beat_index_q == expect_index_q)
  `TL_ASSERT(ReqHeaderRoom_A,
             !link_flush_i |-> 32'(req_hdr_count) + 32'(req_push_count) <= HeaderDepth)
  `TL_ASSERT(RspHeaderRoom_A,
             !link_flush_i |-> 32'(rsp_hdr_count) + 32'(rsp_push_count) <= HeaderDepth)
  `TL_ASSERT(ReqLineRoom_A, req_line_push |-> req_lines < LineCountWidthQ'(LineDepth))
  `TL_ASSERT(RspLineRoom_A, rsp_line_push |-> rsp_lines < LineCountWidthQ'(LineDepth))
  `TL_ASSERT(OneLinePerBeat_A, line_done |-> parse_q.phase == ParseLine)
  `TL_ASSERT(LineInsideMessage_A, req_line_pop |-> req_left_q != '0)
  `TL_ASSERT(RspLineInsideMessage_A, rsp_line_pop |-> rsp_left_q != '0)
  `TL_ASSERT(HeaderAfterLastLine_A,
             req_hdr_pop |-> req_left_q == '0 || (req_left_q == line_count_t'(1) && req_line_pop))
  `TL_ASSERT(RspHeaderAfterLastLine_A,
             rsp_hdr_pop |-> rsp_left_q == '0 || (rsp_left_q == line_count_t'(1) && rsp_line_pop))
  `TL_ASSERT(
      SpanInBlock_A,
      parse_q.phase == ParseLine |-> 32'(parse_q.line) + 32'(parse_q.lines_left) <= LinesPerBlock)
  `TL_ASSERT_KNOWN(TgtHdrValidKnown_A, tgt_hdr_valid_o)
  `TL_ASSERT_KNOWN(TrkHdrValidKnown_A, trk_hdr_valid_o)
  `TL_ASSERT_KNOWN(ErrorKnown_A, error_o)

endmodule
