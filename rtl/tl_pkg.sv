// Tartu-LSL shared types
package tl_pkg;

  // AXI ports
  localparam int unsigned NumPorts = 4;
  localparam int unsigned PortWidth = $clog2(NumPorts);
  localparam int unsigned AxiAddrWidth = 48;
  localparam int unsigned AxiDataWidth = 512;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiLenWidth = 8;
  localparam int unsigned AxiSizeWidth = 3;
  localparam int unsigned AxiBurstWidth = 2;
  localparam int unsigned AxiProtWidth = 3;
  localparam int unsigned AxiQosWidth = 4;
  localparam int unsigned AxiAtopWidth = 6;
  localparam int unsigned AxiRespWidth = 2;

  // Ingress IDs are carried at the widest supported width inside the block.
  localparam int unsigned MaxAxiIdWidth = 8;

  // Memory master
  localparam int unsigned MstSlots = 64;
  localparam int unsigned MstSlotWidth = $clog2(MstSlots);
  localparam int unsigned MstWriteIds = 16;
  localparam int unsigned MstWriteIdWidth = $clog2(MstWriteIds);
  localparam int unsigned MstIdWidth = MstSlotWidth + 1;

  // Lines and blocks
  localparam int unsigned LineBytes = AxiStrbWidth;
  localparam int unsigned LineOffsetWidth = $clog2(LineBytes);
  localparam int unsigned BlockBytes = 256;
  localparam int unsigned BlockOffsetWidth = $clog2(BlockBytes);
  localparam int unsigned LinesPerBlock = BlockBytes / LineBytes;
  localparam int unsigned LineIndexWidth = $clog2(LinesPerBlock);
  localparam int unsigned PageBytes = 4096;

  // Classes and nodes
  localparam int unsigned NumClasses = 8;
  localparam int unsigned ClassWidth = $clog2(NumClasses);
  localparam int unsigned NodeWidth = 10;
  localparam int unsigned PeerWidth = 6;
  localparam int unsigned NumPeers = 1 << PeerWidth;
  localparam int unsigned PeerShiftMax = NodeWidth - PeerWidth;
  localparam int unsigned NumGroups = 8;
  localparam int unsigned GroupWidth = $clog2(NumGroups);

  // Flits and slots
  localparam int unsigned FlitBytes = 256;
  localparam int unsigned BeatsPerFlit = FlitBytes / LineBytes;
  localparam int unsigned BeatIndexWidth = $clog2(BeatsPerFlit);
  localparam int unsigned SlotBytes = 16;
  localparam int unsigned SlotWidth = 8 * SlotBytes;
  localparam int unsigned SlotsPerFlit = FlitBytes / SlotBytes;
  localparam int unsigned SlotsPerBeat = LineBytes / SlotBytes;
  localparam int unsigned SlotIndexWidth = $clog2(SlotsPerFlit);
  localparam int unsigned HeaderSlot = 0;
  localparam int unsigned CrcSlot = SlotsPerFlit - 1;
  localparam int unsigned PayloadSlots = SlotsPerFlit - 2;
  localparam int unsigned CrcByteOffset = FlitBytes - 4;
  localparam int unsigned SlotsPerLine = LineBytes / SlotBytes;
  localparam int unsigned StrobeSlots = BlockBytes / SlotWidth;

  // Link protocol counters
  localparam int unsigned SeqWidth = 8;
  localparam int unsigned CreditWidth = 10;
  localparam int unsigned ReplayFlits = 64;
  localparam int unsigned ReplayIndexWidth = $clog2(ReplayFlits);

  // Requester storage
  localparam int unsigned RqEntries = 512;
  localparam int unsigned RqEntryWidth = $clog2(RqEntries);
  localparam int unsigned RqBlocks = 128;
  localparam int unsigned RqBlockWidth = $clog2(RqBlocks);
  localparam int unsigned RsvMax = PageBytes / BlockBytes;
  localparam int unsigned RsvCountWidth = $clog2(RsvMax + 1);
  localparam int unsigned EnqSeqWidth = 16;
  localparam int unsigned NumReadTags = 256;
  localparam int unsigned NumWriteTags = 128;
  localparam int unsigned TagWidth = $clog2(NumReadTags);
  localparam int unsigned RspBufBytes = 16384;
  localparam int unsigned RspBufLines = RspBufBytes / LineBytes;
  localparam int unsigned RspBufLineWidth = $clog2(RspBufLines);
  localparam int unsigned StreamBufBytes = 4096;
  localparam int unsigned StreamBufLines = StreamBufBytes / LineBytes;
  localparam int unsigned RspHdrEntries = 256;

  // Fixed latencies between units
  localparam int unsigned PopLatency = 2;
  localparam int unsigned WdataRdLatency = 2;

  // Target storage
  localparam int unsigned TgtHdrEntries = 256;
  localparam int unsigned TgtDataLines = 256;
  localparam int unsigned TgtDataLineWidth = $clog2(TgtDataLines);

  // Scheduler arithmetic
  localparam int unsigned CostWidth = 10;
  localparam int unsigned QuantumWidth = 8;
  localparam int unsigned QuantumUnitShift = 6;
  localparam int unsigned DeficitWidth = QuantumWidth + QuantumUnitShift + 2;
  localparam int unsigned RateWidth = 10;
  localparam int unsigned RateOne = 1 << RateWidth;
  localparam int unsigned CycleCountWidth = 16;

  // CSR bus
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;
  localparam int unsigned ApbStrbWidth = ApbDataWidth / 8;

  // Register word of an address
  function automatic logic [ApbAddrWidth-3:0] word_of(logic [ApbAddrWidth-1:0] addr);
    return (ApbAddrWidth - 2)'(addr >> 2);
  endfunction

  // Register write merged by its byte strobes
  function automatic logic [ApbDataWidth-1:0] apply_strobes(logic [ApbDataWidth-1:0] old_value,
                                                            logic [ApbDataWidth-1:0] new_value,
                                                            logic [ApbStrbWidth-1:0] strobes);
    logic [ApbDataWidth-1:0] value;
    value = old_value;
    for (int unsigned i = 0; i < ApbStrbWidth; i++) begin
      if (strobes[i]) begin
        value[8*i+:8] = new_value[8*i+:8];
      end
    end
    return value;
  endfunction

  typedef logic [PortWidth-1:0] port_t;
  typedef logic [ClassWidth-1:0] class_t;
  typedef logic [GroupWidth-1:0] group_t;
  typedef logic [NodeWidth-1:0] node_t;
  typedef logic [PeerWidth-1:0] peer_t;
  typedef logic [MaxAxiIdWidth-1:0] axi_id_t;
  typedef logic [AxiAddrWidth-1:0] addr_t;
  typedef logic [AxiDataWidth-1:0] line_t;
  typedef logic [AxiStrbWidth-1:0] strb_t;
  typedef logic [AxiLenWidth-1:0] axi_len_t;
  typedef logic [AxiSizeWidth-1:0] axi_size_t;
  typedef logic [AxiProtWidth-1:0] axi_prot_t;
  typedef logic [AxiQosWidth-1:0] axi_qos_t;
  typedef logic [AxiAtopWidth-1:0] axi_atop_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [CreditWidth-1:0] credit_t;
  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [RqEntryWidth-1:0] rq_entry_t;
  typedef logic [RqBlockWidth-1:0] rq_block_t;
  typedef logic [RsvCountWidth-1:0] rsv_count_t;
  typedef logic [EnqSeqWidth-1:0] enq_seq_t;
  typedef logic [LineIndexWidth-1:0] line_index_t;
  typedef logic [CostWidth-1:0] cost_t;
  typedef logic [RateWidth:0] rate_t;
  typedef logic [CycleCountWidth-1:0] cycles_t;
  typedef logic [BlockBytes-1:0] block_strb_t;

  typedef enum logic [AxiBurstWidth-1:0] {
    BurstFixed = 2'd0,
    BurstIncr  = 2'd1,
    BurstWrap  = 2'd2
  } axi_burst_e;

  typedef enum logic [AxiRespWidth-1:0] {
    RespOkay   = 2'd0,
    RespExokay = 2'd1,
    RespSlverr = 2'd2,
    RespDecerr = 2'd3
  } axi_resp_e;

  // AWATOP[5:4]
  typedef enum logic [1:0] {
    AtopNone    = 2'b00,
    AtopStore   = 2'b01,
    AtopLoad    = 2'b10,
    AtopSwapCmp = 2'b11
  } atop_kind_e;

  localparam axi_atop_t AtopSwap = 6'b110000;
  localparam axi_atop_t AtopCompare = 6'b110001;

  typedef enum logic [1:0] {
    WidthX1 = 2'd0,
    WidthX2 = 2'd1,
    WidthX4 = 2'd2
  } link_width_e;

  typedef enum logic [1:0] {
    SchedDrr    = 2'd0,
    SchedStrict = 2'd1,
    SchedFifo   = 2'd2
  } sched_mode_e;

  typedef enum logic {
    DirRead  = 1'b0,
    DirWrite = 1'b1
  } dir_e;

  // ---------------------------------------------------------------------
  // Flit header slot
  // ---------------------------------------------------------------------

  // An all-zero header is never a valid flit.
  typedef enum logic [1:0] {
    FlitNone = 2'd0,
    FlitData = 2'd1,
    FlitCtrl = 2'd2,
    FlitInit = 2'd3
  } flit_kind_e;

  // Cumulative counts modulo 1024
  typedef struct packed {
    credit_t req_hdr;
    credit_t req_data;
    credit_t rsp_hdr;
  } credit_cnt_t;

  localparam int unsigned CreditCntWidth = $bits(credit_cnt_t);

  typedef struct packed {
    node_t       node;
    link_width_e max_width;
    logic        seen;
    credit_cnt_t credits;
  } init_fields_t;

  localparam int unsigned FlitHdrUsed = 2 + 2 * SeqWidth + 1 + CreditCntWidth + $bits(
      init_fields_t
  );

  // ack is the next sequence number the sender of this header expects.
  typedef struct packed {
    logic [SlotWidth-FlitHdrUsed-1:0] reserved;
    init_fields_t                     init;
    credit_cnt_t                      credits;
    logic                             nak;
    seq_t                             ack;
    seq_t                             seq;
    flit_kind_e                       kind;
  } flit_hdr_t;

  // ---------------------------------------------------------------------
  // Message header slots
  // ---------------------------------------------------------------------

  // A slot whose opcode is MsgPad is padding.
  typedef enum logic [3:0] {
    MsgPad    = 4'd0,
    MsgRead   = 4'd1,
    MsgWrite  = 4'd2,
    MsgAtomic = 4'd3,
    MsgReadRsp   = 4'd9,
    MsgWriteRsp  = 4'd10,
    MsgAtomicRsp = 4'd11
  } msg_op_e;

  // A request for bytes [addr, addr + bytes_m1] inside one 256-byte block. An atomic's bytes
  // are the bytes_m1 + 1 aligned to that size that hold addr.
  // lines_m1 is the number of 64-byte data lines in the request or its
  // response, minus one. Sparse writes carry two strobe slots.
  // ce (congestion experienced) is sent clear. A switch on the path may set it and then
  // rewrites the flit CRC.
  localparam int unsigned ReqHdrUsed = 4 + 1 + TagWidth + ClassWidth + 2 * NodeWidth
      + AxiAddrWidth + BlockOffsetWidth + LineIndexWidth + AxiSizeWidth + AxiAtopWidth
      + AxiProtWidth + 1;

  typedef struct packed {
    logic [SlotWidth-ReqHdrUsed-1:0] reserved;
    logic                            ce;
    axi_prot_t                       prot;
    axi_atop_t                       atop;
    axi_size_t                       size;
    line_index_t                     lines_m1;
    logic [BlockOffsetWidth-1:0]     bytes_m1;
    addr_t                           addr;
    node_t                           dst_node;
    node_t                           src_node;
    class_t                          cls;
    tag_t                            tag;
    logic                            sparse;
    msg_op_e                         op;
  } req_hdr_t;

  localparam int unsigned RspHdrUsed = 4 + TagWidth + ClassWidth + AxiRespWidth + 1 + 1
      + LineIndexWidth + NodeWidth;

  typedef struct packed {
    logic [SlotWidth-RspHdrUsed-1:0] reserved;
    node_t                           src_node;
    line_index_t                     lines_m1;
    logic                            cmark;
    logic                            poison;
    axi_resp_e                       resp;
    class_t                          cls;
    tag_t                            tag;
    msg_op_e                         op;
  } rsp_hdr_t;

  // ---------------------------------------------------------------------
  // Ingress to request queue
  // ---------------------------------------------------------------------

  // The part of a sub-request that the tracker keeps to build R and B.
  typedef struct packed {
    logic [BlockOffsetWidth-1:0] offset;
    axi_size_t                   size;
    logic [AxiLenWidth-1:0]      beats_m1;
    logic                        first;
    logic                        last;
  } piece_t;

  typedef struct packed {
    dir_e                        dir;
    logic                        atomic;
    class_t                      cls;
    axi_id_t                     id;
    node_t                       dst_node;
    addr_t                       addr;
    logic [BlockOffsetWidth-1:0] bytes_m1;
    line_index_t                 lines_m1;
    axi_size_t                   size;
    axi_atop_t                   atop;
    axi_prot_t                   prot;
    piece_t                      piece;
    cost_t                       cost;
  } rq_req_t;

  // A burst's claim on request queue space, as its port reports it. An offer is a burst held
  // at the AXI port and not yet accepted. A burst accepted on an open grant is reported as
  // taken in the next cycle. count is the number of 256-byte pieces, zero for a local error.
  typedef struct packed {
    logic       offer;
    logic       taken;
    class_t     cls;
    rsv_count_t count;
  } rq_rsv_t;

  // W data of one line of an allocated write. last commits the write to
  // its class list.
  typedef struct packed {
    rq_entry_t   entry;
    rq_block_t   block;
    line_index_t line;
    line_t       data;
    strb_t       strb;
    logic        last;
    logic        sparse;
    class_t      cls;
  } rq_wdata_t;

  // Head of one class list, as the scheduler sees it
  typedef struct packed {
    logic        valid;
    logic        atomic;
    port_t       port;
    axi_id_t     id;
    peer_t       peer;
    cost_t       cost;
    line_index_t lines_m1;
    enq_seq_t    seq;
  } rq_head_t;

  // A popped entry after the header RAM read
  typedef struct packed {
    rq_entry_t entry;
    rq_block_t block;
    port_t     port;
    peer_t     peer;
    rq_req_t   req;
    logic      sparse;
  } rq_pop_t;

  // ---------------------------------------------------------------------
  // Scheduler and tracker
  // ---------------------------------------------------------------------

  // What the grant slot of a cycle does. A deferral moves a class list head to a deferred
  // list, and GrantDeferPort says that the head is deferred for its port. A return grants the
  // returned head, whose own class and direction the grant carries.
  typedef enum logic [1:0] {
    GrantHead      = 2'd0,
    GrantDefer     = 2'd1,
    GrantReturn    = 2'd2,
    GrantDeferPort = 2'd3
  } grant_kind_e;

  // stream is the home of the granted head: a read that streams, or an atomic
  typedef struct packed {
    logic        valid;
    grant_kind_e kind;
    class_t      cls;
    dir_e        dir;
    logic        stream;
  } grant_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic grant_defers(grant_t grant);
    return grant.valid && (grant.kind inside {GrantDefer, GrantDeferPort});
  endfunction

  // A head or returned grant takes a tag, charges its class and goes on the link
  function automatic logic grant_sends(grant_t grant);
    return grant.valid && (grant.kind inside {GrantHead, GrantReturn});
  endfunction

  // Every kind but a return takes the head of the class list
  function automatic logic grant_pops_class(grant_t grant);
    return grant.valid && grant.kind != GrantReturn;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Deferred lists. Lists 0 to 7 are the port lists (2 * port + dir), list 8 + p the list
  // of peer p.
  localparam int unsigned NumPortLists = 2 * NumPorts;
  localparam int unsigned NumDeferLists = NumPortLists + NumPeers;
  localparam int unsigned DeferListWidth = $clog2(NumDeferLists);

  typedef logic [DeferListWidth-1:0] defer_list_t;

  // Deferral state of a shown head, registered by the request queue. id_deferred says that
  // the head's port, ID and direction has deferred requests it must go behind, id_waits that
  // their list drains and the head waits for it at its class head. port_pass says that it has
  // none and its port list's front waits only for its peer, so the head need not wait for the
  // list.
  typedef struct packed {
    logic peer_limited;
    logic id_deferred;
    logic id_waits;
    logic port_pass;
  } head_flags_t;

  // The returned head, with the class and direction that its list does not imply
  typedef struct packed {
    rq_head_t head;
    class_t   cls;
    dir_e     dir;
  } rq_ret_head_t;

  // What a port can still take under its caps, as the tracker registers it. Line counts
  // saturate at the largest request.
  localparam int unsigned RoomLevelWidth = $clog2(LinesPerBlock + 1);

  typedef struct packed {
    logic [RoomLevelWidth-1:0] cap_lines;
    logic [RoomLevelWidth-1:0] stream_lines;
    logic                      write_tag;
  } port_room_t;

  // Fit flags of a list head. Flag e of a field says the head fits with e more lines taken
  // first, so the scheduler can take its own grant in flight off them.
  localparam int unsigned FitWindow = LinesPerBlock + 1;

  typedef struct packed {
    logic                 idle;
    logic [FitWindow-1:0] stream;
    logic [FitWindow-1:0] shared;
    logic [FitWindow-1:0] cap;
  } head_fit_t;

  typedef struct packed {
    logic read_one;
    logic read_two;
    logic write_one;
    logic write_two;
  } tags_free_t;

  // What the tracker can take of each class head, as the scheduler works it out
  typedef struct packed {
    logic tag_ok;
    logic room_ok;
    logic shared_room;
  } head_status_t;

  // Granted request on its way to the packer
  typedef struct packed {
    req_hdr_t  hdr;
    rq_block_t block;
  } req_msg_t;

  // ---------------------------------------------------------------------
  // Tracker to ingress
  // ---------------------------------------------------------------------

  // atomic marks the R beat of an atomic, which ends an AW transaction.
  typedef struct packed {
    axi_id_t   id;
    line_t     data;
    axi_resp_e resp;
    piece_t    piece;
    logic      line_last;
    logic      atomic;
  } rd_line_t;

  typedef struct packed {
    axi_id_t   id;
    axi_resp_e resp;
    logic      last;
    logic      atomic;
  } wr_done_t;

  // ---------------------------------------------------------------------
  // Unpacker outputs
  // ---------------------------------------------------------------------

  typedef struct packed {
    line_t data;
    strb_t strb;
    logic  last;
  } req_line_t;

  typedef struct packed {
    line_t data;
    logic  last;
  } rsp_line_t;

  // ---------------------------------------------------------------------
  // Configuration from the register block
  // ---------------------------------------------------------------------

  typedef struct packed {
    class_t [(1 << AxiQosWidth)-1:0] class_map;
    addr_t                           aperture_base;
    addr_t                           aperture_mask;
    logic [5:0]                      node_lsb;
  } cfg_ingress_t;

  typedef struct packed {
    logic [NumClasses-1:0][RqEntryWidth-1:0] min_headers;
    logic [NumClasses-1:0][RqBlockWidth-1:0] min_blocks;
    logic [NumClasses-1:0][RqEntryWidth-1:0] min_write_headers;
    logic [NumPorts-1:0][RqEntryWidth:0]     port_read_headers;
    logic [NumPorts-1:0][RqEntryWidth:0]     port_write_headers;
    logic [NumPorts-1:0][RqBlockWidth:0]     port_blocks;
    logic [$clog2(PeerShiftMax+1)-1:0]       peer_shift;
  } cfg_rq_t;

  // Port deferral, outside the scheduler's shadow registers
  typedef struct packed {cycles_t port_wait;} cfg_defer_t;

  // Scheduler fields live in shadow registers and are applied at a round
  // boundary when update is set.
  typedef struct packed {
    logic                                    update;
    sched_mode_e                             mode;
    logic [NumClasses-1:0][QuantumWidth-1:0] quantum;
    group_t [NumClasses-1:0]                 group;
    rate_t [NumClasses-1:0]                  min_rate;
    rate_t [NumClasses-1:0]                  max_rate;
  } cfg_sched_t;

  typedef struct packed {cycles_t threshold;} cfg_wd_t;

  typedef enum logic [1:0] {
    CcOff   = 2'd0,
    CcClass = 2'd1,
    CcPeer  = 2'd2
  } cc_mode_e;

  typedef struct packed {
    cc_mode_e   mode;
    peer_t      peer_index;
    logic [3:0] shift;
    cycles_t    window;
    cycles_t    period;
    rate_t      step;
    rate_t      min_rate;
  } cfg_cc_t;

  typedef struct packed {
    node_t                                  node_id;
    logic [NumPorts-1:0][RspBufLineWidth:0] port_cap;
    logic [NumPorts-1:0][TagWidth-1:0]      port_write_tags;
  } cfg_trk_t;

  typedef struct packed {
    node_t       node_id;
    link_width_e max_width;
    link_width_e req_width;
    cycles_t     replay_timeout;
    logic [5:0]  retrain_count;
    cycles_t     quiet_time;
    logic        enable;
  } cfg_link_t;

  typedef struct packed {
    node_t                     node_id;
    logic [TgtDataLineWidth:0] cong_data_threshold;
    logic [MstSlotWidth:0]     cong_outstanding_threshold;
  } cfg_tgt_t;

  // ---------------------------------------------------------------------
  // Status and events to the register block
  // ---------------------------------------------------------------------

  typedef enum logic [2:0] {
    LinkDown    = 3'd0,
    LinkQuiet   = 3'd1,
    LinkInit    = 3'd2,
    LinkActive  = 3'd3,
    LinkRetrain = 3'd4
  } link_state_e;

  typedef struct packed {
    link_state_e state;
    link_width_e width;
    node_t       peer_node;
    logic        link_down_evt;
    logic        link_up_evt;
    logic        retrain_evt;
  } link_status_t;

  typedef struct packed {
    logic crc_error_evt;
    logic nak_sent_evt;
    logic nak_received_evt;
    logic replay_evt;
    logic timeout_evt;
  } retry_status_t;

  typedef struct packed {
    logic [NumClasses-1:0] expired;
    logic [NumClasses-1:0] expire_evt;
    logic [NumClasses-1:0] front_evt;
  } wd_status_t;

  // valid repeats a grant, defer a deferral of a head of class cls
  typedef struct packed {
    logic   valid;
    logic   defer;
    class_t cls;
    dir_e   dir;
    peer_t  peer;
    cost_t  bytes;
  } sched_status_t;

  typedef struct packed {
    logic [NumPortLists-1:0] port_busy;
    logic                    returned;
    logic                    peer_busy;
  } defer_status_t;

  // peer_rate is the rate of peer cfg_cc_t.peer_index, valid once the sweep has passed it
  typedef struct packed {
    logic mark_evt;
    class_t mark_cls;
    rate_t [NumClasses-1:0] rate;
    rate_t peer_rate;
    logic peer_rate_valid;
  } cc_status_t;

  typedef struct packed {
    logic node_error_evt;
    logic poison_evt;
    logic mark_evt;
  } tgt_status_t;

  // Bursts answered locally in the cycle, at most one per address channel
  typedef struct packed {logic [1:0] local_errors;} ingress_status_t;

endpackage
