// Types shared by the target engine and its parts
package tl_target_pkg;

  import tl_pkg::*;

  localparam int unsigned TgtHdrWidth = $clog2(TgtHdrEntries);
  localparam int unsigned TgtDataPtrWidth = TgtDataLineWidth + 1;
  localparam int unsigned LineCountWidth = LineIndexWidth + 1;
  localparam int unsigned SlotCountWidth = MstSlotWidth + 1;

  typedef logic [MstWriteIdWidth-1:0] write_id_t;
  typedef logic [MstSlotWidth-1:0] mst_slot_t;
  typedef logic [MstIdWidth-1:0] mst_id_t;
  typedef logic [TgtDataPtrWidth-1:0] data_ptr_t;
  typedef logic [LineCountWidth-1:0] line_count_t;
  typedef logic [SlotCountWidth-1:0] slot_count_t;

  typedef enum logic [1:0] {
    KindRead   = 2'd0,
    KindWrite  = 2'd1,
    KindAtomic = 2'd2
  } req_kind_e;

  // Where the data lines of a response come from
  typedef enum logic [1:0] {
    FillNone   = 2'd0,
    FillBuffer = 2'd1,
    FillZero   = 2'd2
  } rsp_fill_e;

  // A request as it waits in the inbound queue. ce is the congestion-experienced bit of its
  // header.
  typedef struct packed {
    logic        node_error;
    logic        ce;
    req_kind_e   kind;
    tag_t        tag;
    class_t      cls;
    addr_t       addr;
    line_index_t lines_m1;
    axi_size_t   size;
    axi_atop_t   atop;
    axi_prot_t   prot;
    write_id_t   write_id;
  } tgt_entry_t;

  // wrap marks an AtomicCompare whose address is at the upper half of its outbound data
  typedef struct packed {
    mst_id_t   id;
    addr_t     addr;
    axi_len_t  len;
    axi_size_t size;
    logic      wrap;
    axi_prot_t prot;
    axi_atop_t atop;
  } tgt_ax_t;

  typedef struct packed {
    line_t data;
    strb_t strb;
    logic  last;
  } tgt_w_t;

  typedef struct packed {
    mst_id_t                 id;
    line_t                   data;
    logic [AxiRespWidth-1:0] resp;
    logic                    last;
  } tgt_r_t;

  typedef struct packed {
    mst_id_t                 id;
    logic [AxiRespWidth-1:0] resp;
  } tgt_b_t;

  // A finished response waiting for the packer
  typedef struct packed {
    msg_op_e     op;
    tag_t        tag;
    class_t      cls;
    axi_resp_e   resp;
    logic        poison;
    logic        cmark;
    line_index_t lines_m1;
    rsp_fill_e   fill;
  } tgt_rsp_t;

  // An atomic returns at most 16 bytes, aligned to their size, so they lie in one 16-byte
  // chunk of the line
  localparam int unsigned AtomicChunkWidth = 128;
  localparam int unsigned AtomicChunkOffsetWidth = $clog2(AtomicChunkWidth / 8);
  localparam int unsigned AtomicChunkIndexWidth = LineOffsetWidth - AtomicChunkOffsetWidth;

  typedef logic [AtomicChunkWidth-1:0] atomic_chunk_t;
  typedef logic [AtomicChunkIndexWidth-1:0] atomic_chunk_index_t;

  // What a slot keeps of its request until the response goes out
  typedef struct packed {
    logic                    drop;
    req_kind_e               kind;
    logic                    load;
    tag_t                    tag;
    class_t                  cls;
    line_index_t             lines_m1;
    logic                    cmark;
    write_id_t               write_id;
    atomic_chunk_index_t     chunk;
    logic [AxiRespWidth-1:0] code;
  } tgt_slot_t;

  // DECERR over SLVERR over OKAY, with EXOKAY taken as OKAY
  function automatic logic [AxiRespWidth-1:0] worse_resp(logic [AxiRespWidth-1:0] a,
                                                         logic [AxiRespWidth-1:0] b);
    if (a == RespDecerr || b == RespDecerr) begin
      return RespDecerr;
    end
    if (a[1] || b[1]) begin
      return RespSlverr;
    end
    return RespOkay;
  endfunction

  // Write ID of a 256-byte block: the XOR of the block address in write-ID-sized pieces
  function automatic write_id_t block_write_id(addr_t addr);
    write_id_t id;
    id = '0;
    for (int unsigned i = BlockOffsetWidth; i < AxiAddrWidth; i += MstWriteIdWidth) begin
      for (int unsigned b = 0; b < MstWriteIdWidth; b++) begin
        if (i + b < AxiAddrWidth) begin
          id[b] = id[b] ^ addr[i+b];
        end
      end
    end
    return id;
  endfunction

endpackage
