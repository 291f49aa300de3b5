// Burst checker and splitter for one address channel. Each burst is checked as it arrives, so
// that the port can reserve its pieces before taking it, and then waits in a short queue until
// the port starts or drops it. A started burst is cut into pieces of at most 256 bytes that never
// cross a 256-byte boundary, one per cycle, walking the one or two runs of bytes it covers.

`include "tl_assert.svh"

module tl_ingress_split
  import tl_pkg::*;
  import tl_ingress_pkg::*;
#(
    parameter bit IsWrite = 1'b0,
    parameter int unsigned QueueDepth = 2
) (
    input logic         clk_i,
    input logic         rst_ni,
    // The class map is applied by the port
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_ingress_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // The arriving burst, its class and the pieces it needs
    input  logic       ax_valid_i,
    output logic       ax_ready_o,
    input  axi_ax_t    ax_i,
    input  class_t     ax_cls_i,
    output rsv_count_t ax_count_o,

    // Bursts in the queue, newest first: every one, the plain ones (not local errors or
    // atomics) and the atomics
    output logic [QueueDepth-1:0] queued_any_o,
    output logic [QueueDepth-1:0] queued_valid_o,
    output logic [QueueDepth-1:0] queued_atomic_o,
    output axi_id_t [QueueDepth-1:0] queued_id_o,
    output class_t [QueueDepth-1:0] queued_cls_o,

    // Burst waiting at the head of the queue
    output logic   head_valid_o,
    output burst_t head_o,
    output logic   can_start_o,
    input  logic   start_i,
    input  logic   drop_i,

    // Pieces of the started burst
    output logic    piece_valid_o,
    output rq_req_t piece_o,
    input  logic    piece_take_i
);

  // ---------------------------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------------------------

  localparam int unsigned TotalWidth = AxiLenWidth + MaxBeatSize + 2;

  burst_t decoded;

  always_comb begin
    logic [TotalWidth-1:0] beat_bytes;
    logic [TotalWidth-1:0] total;
    logic [TotalWidth-1:0] incr_end;
    logic [TotalWidth-1:0] wrap_start;
    logic [TotalWidth-1:0] offset;
    logic [TotalWidth-1:0] aligned;
    logic wrap_len_ok;
    logic aligned_full;
    logic aligned_half;
    logic single_ok;
    logic compare_ok;
    logic is_swap;
    logic is_compare;
    logic store_or_load;
    logic protocol_error;
    logic atomic_error;
    logic in_aperture;
    // Only the node field of the shifted address is kept
    /* verilator lint_off UNUSEDSIGNAL */
    addr_t node_field;
    /* verilator lint_on UNUSEDSIGNAL */

    offset = TotalWidth'(ax_i.addr[PageOffsetWidth-1:0]);
    beat_bytes = TotalWidth'(1) << ax_i.size;
    total = TotalWidth'({1'b0, ax_i.len} + 1'b1) << ax_i.size;
    aligned = offset & ~(beat_bytes - 1'b1);
    incr_end = aligned + total - 1'b1;
    wrap_start = offset & ~(total - 1'b1);
    wrap_len_ok = (ax_i.len == 8'd1) || (ax_i.len == 8'd3) || (ax_i.len == 8'd7) ||
        (ax_i.len == 8'd15);
    aligned_full = (offset & (beat_bytes - 1'b1)) == '0;
    aligned_half = (offset & ((beat_bytes >> 1) - 1'b1)) == '0;

    // AXI rules for the burst itself
    // AWATOP with its kind bits clear must be all zero
    protocol_error = IsWrite && (ax_i.atop != '0);
    if (int'(ax_i.size) > MaxBeatSize) begin
      protocol_error = 1'b1;
    end
    unique case (ax_i.burst)
      BurstFixed: protocol_error |= ax_i.len != '0;
      BurstIncr:  protocol_error |= incr_end >= TotalWidth'(PageBytes);
      BurstWrap:  protocol_error |= !wrap_len_ok || !aligned_full;
      default:    protocol_error = 1'b1;
    endcase

    // Atomics are single beat, of the sizes and alignment AXI5 allows for their kind
    store_or_load = (ax_i.atop[5:4] == AtopStore) || (ax_i.atop[5:4] == AtopLoad);
    is_swap = ax_i.atop == AtopSwap;
    is_compare = ax_i.atop == AtopCompare;
    single_ok = (store_or_load || is_swap) && (ax_i.size <= 3'd3) && aligned_full &&
        (ax_i.burst == BurstIncr);
    compare_ok = is_compare && (ax_i.size >= 3'd1) && (ax_i.size <= 3'd5) && aligned_half &&
        (aligned_full ? (ax_i.burst == BurstIncr) : (ax_i.burst == BurstWrap));
    atomic_error = (ax_i.len != '0) || !(single_ok || compare_ok);

    in_aperture = (ax_i.addr & cfg_i.aperture_mask) == cfg_i.aperture_base;
    node_field = ax_i.addr >> cfg_i.node_lsb;

    decoded.id = ax_i.id;
    decoded.page = ax_i.addr[AxiAddrWidth-1:PageOffsetWidth];
    decoded.start = ax_i.addr[PageOffsetWidth-1:0];
    decoded.end1 = page_offset_t'(incr_end);
    decoded.wraps = 1'b0;
    decoded.start2 = page_offset_t'(wrap_start);
    decoded.end2 = ax_i.addr[PageOffsetWidth-1:0] - 1'b1;
    decoded.len = ax_i.len;
    decoded.size = ax_i.size;
    decoded.prot = ax_i.prot;
    decoded.qos = ax_i.qos;
    decoded.atomic = IsWrite && (ax_i.atop[5:4] != AtopNone);
    decoded.atop = decoded.atomic ? ax_i.atop : '0;
    decoded.atomic_read = ax_i.atop[5:4] != AtopStore;
    decoded.atomic_cost = cost_t'(beat_bytes);
    if (ax_i.atop[5:4] == AtopLoad || is_swap) begin
      decoded.atomic_cost = cost_t'(beat_bytes << 1);
    end else if (is_compare) begin
      decoded.atomic_cost = cost_t'(beat_bytes + (beat_bytes >> 1));
    end
    decoded.node = node_field[NodeWidth-1:0];
    if (ax_i.burst == BurstWrap) begin
      decoded.end1  = page_offset_t'(wrap_start + total - 1'b1);
      decoded.wraps = offset != wrap_start;
    end

    decoded.error = RespOkay;
    if (!in_aperture) begin
      decoded.error = RespDecerr;
    end else if (decoded.atomic ? atomic_error : protocol_error) begin
      decoded.error = RespSlverr;
    end
    decoded.cls = ax_cls_i;
  end

  assign ax_count_o = piece_count(decoded);

  // ---------------------------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------------------------

  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);

  logic [QueueCountWidth-1:0] queue_count;
  logic push;
  logic [QueueDepth-1:0] taken_plain_q;
  logic [QueueDepth-1:0] taken_atomic_q;
  axi_id_t [QueueDepth-1:0] taken_id_q;
  class_t [QueueDepth-1:0] taken_cls_q;

  assign push = ax_valid_i && ax_ready_o;

  tl_fifo #(
      .T    (burst_t),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ax_valid_i),
      .in_ready_o (ax_ready_o),
      .in_data_i  (decoded),
      .out_valid_o(head_valid_o),
      .out_ready_i(start_i || drop_i),
      .out_data_o (head_o),
      .count_o    (queue_count)
  );

  // The last bursts taken, newest first, of which as many as the queue holds are still in it.
  // The port looks for older bursts of an ID here without going through the queue's read mux.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_plain_q  <= '0;
      taken_atomic_q <= '0;
      taken_id_q     <= '0;
      taken_cls_q    <= '0;
    end else if (push) begin
      for (int unsigned i = QueueDepth - 1; i > 0; i--) begin
        taken_plain_q[i]  <= taken_plain_q[i-1];
        taken_atomic_q[i] <= taken_atomic_q[i-1];
        taken_id_q[i]     <= taken_id_q[i-1];
        taken_cls_q[i]    <= taken_cls_q[i-1];
      end
      taken_plain_q[0]  <= (decoded.error == RespOkay) && !decoded.atomic;
      taken_atomic_q[0] <= decoded.atomic;
      taken_id_q[0]     <= ax_i.id;
      taken_cls_q[0]    <= ax_cls_i;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      queued_any_o[i]    = queue_count > QueueCountWidth'(i);
      queued_valid_o[i]  = taken_plain_q[i] && queued_any_o[i];
      queued_atomic_o[i] = taken_atomic_q[i] && queued_any_o[i];
    end
  end

  assign queued_id_o  = taken_id_q;
  assign queued_cls_o = taken_cls_q;

  // ---------------------------------------------------------------------------------------------
  // Pieces
  // ---------------------------------------------------------------------------------------------

  logic active_q;
  // The checks and the class were settled before the start
  /* verilator lint_off UNUSEDSIGNAL */
  burst_t burst_q;
  /* verilator lint_on UNUSEDSIGNAL */
  page_offset_t cursor_q;
  page_offset_t run_end_q;
  logic second_run_q;
  logic first_q;
  page_offset_t piece_end;
  logic run_done;
  logic piece_last;

  always_comb begin
    block_offset_t first_byte;
    block_offset_t last_byte;
    logic [BlockOffsetWidth-1:0] bytes_m1;
    line_index_t lines_m1;
    axi_len_t beats_m1;

    if (run_end_q[PageOffsetWidth-1:BlockOffsetWidth] == cursor_q[PageOffsetWidth-1:BlockOffsetWidth])
    begin
      piece_end = run_end_q;
    end else begin
      piece_end = {cursor_q[PageOffsetWidth-1:BlockOffsetWidth], {BlockOffsetWidth{1'b1}}};
    end
    run_done = piece_end == run_end_q;
    piece_last = burst_q.atomic || (run_done && (second_run_q || !burst_q.wraps));

    first_byte = cursor_q[BlockOffsetWidth-1:0];
    last_byte = piece_end[BlockOffsetWidth-1:0];
    bytes_m1 = last_byte - first_byte;
    lines_m1 = last_byte[BlockOffsetWidth-1-:LineIndexWidth] -
        first_byte[BlockOffsetWidth-1-:LineIndexWidth];
    beats_m1 = AxiLenWidth'((last_byte >> burst_q.size) - (first_byte >> burst_q.size));
    if (burst_q.atomic) begin
      bytes_m1 = BlockOffsetWidth'((1 << burst_q.size) - 1);
      lines_m1 = '0;
      beats_m1 = '0;
    end

    piece_o = '{
        dir: IsWrite ? DirWrite : DirRead,
        atomic: burst_q.atomic,
        cls: burst_q.cls,
        id: burst_q.id,
        dst_node: burst_q.node,
        addr: {burst_q.page, cursor_q},
        bytes_m1: bytes_m1,
        lines_m1: lines_m1,
        size: burst_q.size,
        atop: burst_q.atop,
        prot: burst_q.prot,
        piece: '{
            offset: first_byte,
            size: burst_q.size,
            beats_m1: beats_m1,
            first: first_q,
            last: piece_last
        },
        cost: burst_q.atomic ? burst_q.atomic_cost : cost_t'(bytes_m1) + 1'b1
    };
  end

  assign piece_valid_o = active_q;
  assign can_start_o   = !active_q || (piece_take_i && piece_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (start_i) begin
      active_q <= 1'b1;
    end else if (piece_take_i && piece_last) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      burst_q      <= head_o;
      cursor_q     <= head_o.start;
      run_end_q    <= head_o.end1;
      second_run_q <= 1'b0;
      first_q      <= 1'b1;
    end else if (piece_take_i) begin
      first_q <= 1'b0;
      if (run_done) begin
        cursor_q     <= burst_q.start2;
        run_end_q    <= burst_q.end2;
        second_run_q <= 1'b1;
      end else begin
        cursor_q <= {cursor_q[PageOffsetWidth-1:BlockOffsetWidth] + 1'b1, {BlockOffsetWidth{1'b0}}};
      end
    end
  end

  `TL_ASSERT(StartOnlyWhenFree_A, start_i |-> can_start_o && head_valid_o)
  `TL_ASSERT(DropOnlyWhenFree_A, drop_i |-> can_start_o && head_valid_o && !start_i)
  `TL_ASSERT(TakeOnlyValid_A, piece_take_i |-> piece_valid_o)
  `TL_ASSERT(PieceInsideBlock_A, piece_valid_o |-> piece_end >= cursor_q)

`ifndef SYNTHESIS
  // The walk gives exactly the pieces that the port reserved for the burst
  int unsigned pieces_taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pieces_taken <= 0;
    end else if (start_i) begin
      pieces_taken <= 0;
    end else if (piece_take_i) begin
      pieces_taken <= pieces_taken + 1;
    end
  end

  `TL_ASSERT(PiecesAsCounted_A,
             piece_take_i && piece_last |-> pieces_taken + 1 == int'(piece_count(burst_q)))
`endif

endmodule
