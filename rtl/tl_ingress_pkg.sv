// Types shared by the ingress and its parts
package tl_ingress_pkg;
  import tl_pkg::*;

  localparam int unsigned PageOffsetWidth = $clog2(PageBytes);
  localparam int unsigned PageWidth = AxiAddrWidth - PageOffsetWidth;
  localparam int unsigned MaxBeatSize = $clog2(LineBytes);
  localparam int unsigned WdescDepth = 8;

  typedef logic [PageOffsetWidth-1:0] page_offset_t;
  typedef logic [PageWidth-1:0] page_t;
  typedef logic [BlockOffsetWidth-1:0] block_offset_t;

  // AXI address channel as it arrives at the port
  typedef struct packed {
    axi_id_t                  id;
    addr_t                    addr;
    axi_len_t                 len;
    axi_size_t                size;
    logic [AxiBurstWidth-1:0] burst;
    axi_prot_t                prot;
    axi_qos_t                 qos;
    axi_atop_t                atop;
  } axi_ax_t;

  // A checked burst. Every burst is one or two runs of bytes inside one 4 KiB page: a WRAP
  // burst that does not start on its wrap boundary has a second run from the boundary.
  typedef struct packed {
    axi_id_t      id;
    page_t        page;
    page_offset_t start;
    page_offset_t end1;
    logic         wraps;
    page_offset_t start2;
    page_offset_t end2;
    axi_len_t     len;
    axi_size_t    size;
    axi_prot_t    prot;
    axi_qos_t     qos;
    axi_atop_t    atop;
    logic         atomic;
    logic         atomic_read;
    cost_t        atomic_cost;
    node_t        node;
    axi_resp_e    error;
    class_t       cls;
  } burst_t;

  // What the write data path needs to place the W beats of one piece, or to drop a refused burst
  typedef struct packed {
    logic          drop;
    axi_id_t       id;
    axi_resp_e     error;
    rq_entry_t     entry;
    rq_block_t     block;
    class_t        cls;
    block_offset_t first_byte;
    block_offset_t last_byte;
    axi_size_t     size;
    axi_len_t      beats_m1;
  } wdesc_t;

  // Local error burst to answer on R
  typedef struct packed {
    axi_id_t   id;
    axi_len_t  len;
    axi_resp_e resp;
  } local_read_t;

  // Local error to answer on B
  typedef struct packed {
    axi_id_t   id;
    axi_resp_e resp;
  } local_write_t;

  // 256-byte pieces of a checked burst: the blocks each run touches, one for an atomic and none
  // for a burst that is answered locally
  // Only the runs and the checks of the burst are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic rsv_count_t piece_count(burst_t burst);
    rsv_count_t count;
    if (burst.error != RespOkay) return '0;
    if (burst.atomic) return rsv_count_t'(1);
    count = rsv_count_t'(burst.end1[PageOffsetWidth-1:BlockOffsetWidth]) -
        rsv_count_t'(burst.start[PageOffsetWidth-1:BlockOffsetWidth]) + 1'b1;
    if (burst.wraps) begin
      count = count + rsv_count_t'(burst.end2[PageOffsetWidth-1:BlockOffsetWidth]) -
          rsv_count_t'(burst.start2[PageOffsetWidth-1:BlockOffsetWidth]) + 1'b1;
    end
    return count;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Byte lanes [low, high] of a line
  function automatic strb_t lane_mask(logic [LineOffsetWidth-1:0] low,
                                      logic [LineOffsetWidth-1:0] high);
    strb_t from_low;
    strb_t to_high;
    from_low = '1 << low;
    to_high  = '1 >> (AxiStrbWidth - 1 - int'(high));
    return from_low & to_high;
  endfunction

  // Address of the beat after the one at offset, for beats of 2**size bytes
  function automatic block_offset_t next_beat(block_offset_t offset, axi_size_t size);
    block_offset_t aligned;
    aligned = offset & ~block_offset_t'((1 << size) - 1);
    return aligned + block_offset_t'(1 << size);
  endfunction

endpackage
