// Register block on APB4. Read data and the error flag are captured in the setup phase, so
// every transfer completes without wait states. Plain configuration lives in one table of
// masked read-write words, and the scheduler words are shadow registers whose pending flag
// stays set until the scheduler reports them applied. Status words, event counters and the
// interrupt are kept in tl_csr_status.

`include "tl_assert.svh"

module tl_csr
  import tl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic [ApbDataWidth-1:0] pwdata_i,
    input  logic [ApbStrbWidth-1:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic [ApbDataWidth-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,

    // Configuration
    output cfg_ingress_t cfg_ingress_o,
    output cfg_rq_t      cfg_rq_o,
    output cfg_sched_t   cfg_sched_o,
    output cfg_wd_t      cfg_wd_o,
    output cfg_cc_t      cfg_cc_o,
    output cfg_trk_t     cfg_trk_o,
    output cfg_link_t    cfg_link_o,
    output cfg_tgt_t     cfg_tgt_o,
    output cfg_defer_t   cfg_defer_o,
    input  logic         sched_applied_i,

    // Status and events
    input ingress_status_t [NumPorts-1:0] ingress_status_i,
    input sched_status_t                  sched_status_i,
    input wd_status_t                     wd_status_i,
    input cc_status_t                     cc_status_i,
    input link_status_t                   link_status_i,
    input retry_status_t                  retry_status_i,
    input tgt_status_t                    tgt_status_i,
    input defer_status_t                  defer_status_i,

    output logic irq_o
);

  localparam int unsigned WordWidth = ApbAddrWidth - 2;

  typedef logic [WordWidth-1:0] word_t;
  typedef logic [ApbDataWidth-1:0] data_t;

  // ---------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------

  // Link and interrupts
  localparam logic [ApbAddrWidth-1:0] AddrLinkCtrl = 12'h000;
  localparam logic [ApbAddrWidth-1:0] AddrNodeId = 12'h004;
  localparam logic [ApbAddrWidth-1:0] AddrLinkTimers = 12'h008;
  localparam logic [ApbAddrWidth-1:0] AddrIntrEnable = 12'h014;
  localparam logic [ApbAddrWidth-1:0] AddrWdThreshold = 12'h018;

  // Requester
  localparam logic [ApbAddrWidth-1:0] AddrClassMap0 = 12'h100;
  localparam logic [ApbAddrWidth-1:0] AddrClassMap1 = 12'h104;
  localparam logic [ApbAddrWidth-1:0] AddrApertureBaseLo = 12'h108;
  localparam logic [ApbAddrWidth-1:0] AddrApertureBaseHi = 12'h10C;
  localparam logic [ApbAddrWidth-1:0] AddrApertureMaskLo = 12'h110;
  localparam logic [ApbAddrWidth-1:0] AddrApertureMaskHi = 12'h114;
  localparam logic [ApbAddrWidth-1:0] AddrNodeField = 12'h118;
  localparam logic [ApbAddrWidth-1:0] AddrPortCap = 12'h120;
  localparam logic [ApbAddrWidth-1:0] AddrRqMin = 12'h140;
  localparam logic [ApbAddrWidth-1:0] AddrPortHdrCap = 12'h160;
  localparam logic [ApbAddrWidth-1:0] AddrPortLimit = 12'h170;
  localparam logic [ApbAddrWidth-1:0] AddrPortWait = 12'h180;
  localparam logic [ApbAddrWidth-1:0] AddrPeerField = 12'h188;

  // Scheduler shadow registers
  localparam logic [ApbAddrWidth-1:0] AddrSchedMode = 12'h200;
  localparam logic [ApbAddrWidth-1:0] AddrQuantum0 = 12'h208;
  localparam logic [ApbAddrWidth-1:0] AddrQuantum1 = 12'h20C;
  localparam logic [ApbAddrWidth-1:0] AddrGroup = 12'h210;
  localparam logic [ApbAddrWidth-1:0] AddrRate = 12'h220;
  localparam logic [ApbAddrWidth-1:0] AddrSchedLast = 12'h23C;

  // Congestion
  localparam logic [ApbAddrWidth-1:0] AddrCcCtrl = 12'h300;
  localparam logic [ApbAddrWidth-1:0] AddrCcTiming = 12'h304;
  localparam logic [ApbAddrWidth-1:0] AddrCcStep = 12'h308;
  localparam logic [ApbAddrWidth-1:0] AddrTgtCong = 12'h30C;
  localparam logic [ApbAddrWidth-1:0] AddrCcPeerIndex = 12'h310;

  // Read-write word indices
  localparam int unsigned RwLinkCtrl = 0;
  localparam int unsigned RwNodeId = 1;
  localparam int unsigned RwLinkTimers = 2;
  localparam int unsigned RwIntrEnable = 3;
  localparam int unsigned RwWdThreshold = 4;
  localparam int unsigned RwClassMap0 = 5;
  localparam int unsigned RwClassMap1 = 6;
  localparam int unsigned RwApertureBaseLo = 7;
  localparam int unsigned RwApertureBaseHi = 8;
  localparam int unsigned RwApertureMaskLo = 9;
  localparam int unsigned RwApertureMaskHi = 10;
  localparam int unsigned RwNodeField = 11;
  localparam int unsigned RwPortCap = 12;
  localparam int unsigned RwRqMin = RwPortCap + NumPorts;
  localparam int unsigned RwPortHdrCap = RwRqMin + NumClasses;
  localparam int unsigned RwPortLimit = RwPortHdrCap + NumPorts;
  localparam int unsigned RwPortWait = RwPortLimit + NumPorts;
  localparam int unsigned RwPeerField = RwPortWait + 1;
  localparam int unsigned RwSchedMode = RwPeerField + 1;
  localparam int unsigned RwQuantum0 = RwSchedMode + 1;
  localparam int unsigned RwQuantum1 = RwSchedMode + 2;
  localparam int unsigned RwGroup = RwSchedMode + 3;
  localparam int unsigned RwRate = RwSchedMode + 4;
  localparam int unsigned RwCcCtrl = RwRate + NumClasses;
  localparam int unsigned RwCcTiming = RwCcCtrl + 1;
  localparam int unsigned RwCcStep = RwCcCtrl + 2;
  localparam int unsigned RwTgtCong = RwCcCtrl + 3;
  localparam int unsigned RwCcPeerIndex = RwCcCtrl + 4;
  localparam int unsigned NumRw = RwCcPeerIndex + 1;

  // Interrupt count, whose bits are named in tl_csr_status
  localparam int unsigned NumIntr = 6;

  // Reset values chosen for a working link between two nodes numbered zero
  localparam int unsigned ResetReplayTimeout = 512;
  localparam int unsigned ResetQuietTime = 1024;
  localparam int unsigned ResetRetrainCount = 8;
  localparam int unsigned ResetWdThreshold = 4096;
  localparam int unsigned ResetNodeLsb = AxiAddrWidth - NodeWidth;
  localparam int unsigned ResetPortCap = RspBufLines / NumPorts;
  localparam int unsigned ResetMinHeaders = 16;
  localparam int unsigned ResetMinBlocks = 4;
  localparam int unsigned ResetMinWriteHeaders = 4;
  localparam int unsigned ResetPortReadHeaders = RqEntries / NumPorts;
  localparam int unsigned ResetPortWriteHeaders = RqEntries / NumPortLists;
  localparam int unsigned ResetPortBlocks = RqBlocks / NumPorts;
  localparam int unsigned ResetPortWriteTags = NumWriteTags / NumPorts;
  localparam int unsigned ResetPortWait = 1024;
  localparam int unsigned ResetQuantum = 4;
  localparam int unsigned ResetCcShift = 1;
  localparam int unsigned ResetCcWindow = 256;
  localparam int unsigned ResetCcPeriod = 1024;
  localparam int unsigned ResetCcStep = 16;
  localparam int unsigned ResetCcMinRate = 64;
  localparam int unsigned ResetCongData = TgtDataLines * 3 / 4;
  localparam int unsigned ResetCongOutstanding = MstSlots * 3 / 4;

  // Identity table: class c for QoS c and c + 8
  localparam data_t ResetNibbleIndex = 32'h7654_3210;

  function automatic word_t rw_word(int unsigned index);
    word_t word;
    if (index >= RwRate && index < RwRate + NumClasses) begin
      word = word_of(AddrRate) + word_t'(index - RwRate);
    end else if (index >= RwRqMin && index < RwRqMin + NumClasses) begin
      word = word_of(AddrRqMin) + word_t'(index - RwRqMin);
    end else if (index >= RwPortCap && index < RwPortCap + NumPorts) begin
      word = word_of(AddrPortCap) + word_t'(index - RwPortCap);
    end else if (index >= RwPortHdrCap && index < RwPortHdrCap + NumPorts) begin
      word = word_of(AddrPortHdrCap) + word_t'(index - RwPortHdrCap);
    end else if (index >= RwPortLimit && index < RwPortLimit + NumPorts) begin
      word = word_of(AddrPortLimit) + word_t'(index - RwPortLimit);
    end else begin
      case (index)
        RwLinkCtrl:       word = word_of(AddrLinkCtrl);
        RwNodeId:         word = word_of(AddrNodeId);
        RwLinkTimers:     word = word_of(AddrLinkTimers);
        RwIntrEnable:     word = word_of(AddrIntrEnable);
        RwWdThreshold:    word = word_of(AddrWdThreshold);
        RwClassMap0:      word = word_of(AddrClassMap0);
        RwClassMap1:      word = word_of(AddrClassMap1);
        RwApertureBaseLo: word = word_of(AddrApertureBaseLo);
        RwApertureBaseHi: word = word_of(AddrApertureBaseHi);
        RwApertureMaskLo: word = word_of(AddrApertureMaskLo);
        RwApertureMaskHi: word = word_of(AddrApertureMaskHi);
        RwNodeField:      word = word_of(AddrNodeField);
        RwPortWait:       word = word_of(AddrPortWait);
        RwPeerField:      word = word_of(AddrPeerField);
        RwSchedMode:      word = word_of(AddrSchedMode);
        RwQuantum0:       word = word_of(AddrQuantum0);
        RwQuantum1:       word = word_of(AddrQuantum1);
        RwGroup:          word = word_of(AddrGroup);
        RwCcCtrl:         word = word_of(AddrCcCtrl);
        RwCcTiming:       word = word_of(AddrCcTiming);
        RwCcStep:         word = word_of(AddrCcStep);
        RwCcPeerIndex:    word = word_of(AddrCcPeerIndex);
        default:          word = word_of(AddrTgtCong);
      endcase
    end
    return word;
  endfunction

  // Implemented bits of each read-write word
  function automatic data_t rw_mask(int unsigned index);
    data_t mask;
    if (index >= RwRate && index < RwRate + NumClasses) begin
      mask = 32'h07FF_07FF;
    end else if (index >= RwRqMin && index < RwRqMin + NumClasses) begin
      mask = 32'h1FF7_F1FF;
    end else if (index >= RwPortCap && index < RwPortCap + NumPorts) begin
      mask = data_t'((1 << (RspBufLineWidth + 1)) - 1);
    end else if (index >= RwPortHdrCap && index < RwPortHdrCap + NumPorts) begin
      mask = 32'h03FF_03FF;
    end else if (index >= RwPortLimit && index < RwPortLimit + NumPorts) begin
      mask = 32'h00FF_00FF;
    end else begin
      case (index)
        RwLinkCtrl:       mask = 32'h003F_0331;
        RwNodeId:         mask = 32'h0000_03FF;
        RwLinkTimers:     mask = 32'hFFFF_FFFF;
        RwIntrEnable:     mask = data_t'((1 << NumIntr) - 1);
        RwWdThreshold:    mask = 32'h0000_FFFF;
        RwClassMap0:      mask = 32'h7777_7777;
        RwClassMap1:      mask = 32'h7777_7777;
        RwApertureBaseLo: mask = 32'hFFFF_FFFF;
        RwApertureBaseHi: mask = 32'h0000_FFFF;
        RwApertureMaskLo: mask = 32'hFFFF_FFFF;
        RwApertureMaskHi: mask = 32'h0000_FFFF;
        RwNodeField:      mask = 32'h0000_003F;
        RwPortWait:       mask = 32'h0000_FFFF;
        RwPeerField:      mask = 32'h0000_0007;
        RwSchedMode:      mask = 32'h0000_0003;
        RwQuantum0:       mask = 32'hFFFF_FFFF;
        RwQuantum1:       mask = 32'hFFFF_FFFF;
        RwGroup:          mask = 32'h7777_7777;
        RwCcCtrl:         mask = 32'h0000_00F3;
        RwCcTiming:       mask = 32'hFFFF_FFFF;
        RwCcStep:         mask = 32'h07FF_07FF;
        RwCcPeerIndex:    mask = data_t'((1 << PeerWidth) - 1);
        default:          mask = 32'h007F_01FF;
      endcase
    end
    return mask;
  endfunction

  function automatic data_t rw_reset(int unsigned index);
    data_t value;
    if (index >= RwRate && index < RwRate + NumClasses) begin
      value = data_t'(RateOne) << 16;
    end else if (index >= RwRqMin && index < RwRqMin + NumClasses) begin
      value = data_t'(ResetMinHeaders) | (data_t'(ResetMinBlocks) << 12)
          | (data_t'(ResetMinWriteHeaders) << 20);
    end else if (index >= RwPortCap && index < RwPortCap + NumPorts) begin
      value = data_t'(ResetPortCap);
    end else if (index >= RwPortHdrCap && index < RwPortHdrCap + NumPorts) begin
      value = data_t'(ResetPortReadHeaders) | (data_t'(ResetPortWriteHeaders) << 16);
    end else if (index >= RwPortLimit && index < RwPortLimit + NumPorts) begin
      value = data_t'(ResetPortBlocks) | (data_t'(ResetPortWriteTags) << 16);
    end else begin
      case (index)
        RwLinkCtrl:
        value = 32'h1 | (data_t'(WidthX4) << 4) | (data_t'(WidthX4) << 8)
            | (data_t'(ResetRetrainCount) << 16);
        RwLinkTimers: value = data_t'(ResetReplayTimeout) | (data_t'(ResetQuietTime) << 16);
        RwWdThreshold: value = data_t'(ResetWdThreshold);
        RwClassMap0, RwClassMap1, RwGroup: value = ResetNibbleIndex;
        RwNodeField: value = data_t'(ResetNodeLsb);
        RwPortWait: value = data_t'(ResetPortWait);
        RwSchedMode: value = data_t'(SchedDrr);
        RwQuantum0, RwQuantum1: value = {4{8'(ResetQuantum)}};
        RwCcCtrl: value = data_t'(ResetCcShift) << 4;
        RwCcTiming: value = data_t'(ResetCcWindow) | (data_t'(ResetCcPeriod) << 16);
        RwCcStep: value = data_t'(ResetCcStep) | (data_t'(ResetCcMinRate) << 16);
        RwTgtCong: value = data_t'(ResetCongData) | (data_t'(ResetCongOutstanding) << 16);
        default: value = '0;
      endcase
    end
    return value & rw_mask(index);
  endfunction

  // ---------------------------------------------------------------------
  // Bus decode
  // ---------------------------------------------------------------------

  word_t word;
  logic  setup_phase;
  logic  write_access;
  logic  aligned;

  assign word = word_of(paddr_i);
  assign setup_phase = psel_i && !penable_i;
  assign aligned = (paddr_i[1:0] == 2'b00);

  data_t [NumRw-1:0] rw_q;
  logic sched_pending_q;

  logic [NumRw-1:0] rw_hit;
  logic counter_hit;
  logic status_hit;
  logic read_only_hit;
  logic mapped;
  data_t status_value;
  data_t counter_value;
  data_t read_value;

  for (genvar i = 0; i < NumRw; i++) begin : g_rw_hit
    assign rw_hit[i] = aligned && (word == rw_word(i));
  end

  // The hits are one-hot, so an AND-OR tree replaces a priority chain
  always_comb begin
    read_value = status_value;
    for (int unsigned i = 0; i < NumRw; i++) begin
      read_value = read_value | (rw_q[i] & {ApbDataWidth{rw_hit[i]}});
    end
    read_value = read_value | counter_value;
  end

  assign mapped = (|rw_hit) || counter_hit || status_hit;

  // ---------------------------------------------------------------------
  // Status words, counters and interrupts
  // ---------------------------------------------------------------------

  tl_csr_status #(
      .NumIntr(NumIntr)
  ) u_status (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .word_i          (word),
      .aligned_i       (aligned),
      .write_i         (write_access),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .status_hit_o    (status_hit),
      .counter_hit_o   (counter_hit),
      .read_only_hit_o (read_only_hit),
      .status_value_o  (status_value),
      .counter_value_o (counter_value),
      .sched_pending_i (sched_pending_q),
      .intr_enable_i   (rw_q[RwIntrEnable][NumIntr-1:0]),
      .ingress_status_i(ingress_status_i),
      .sched_status_i  (sched_status_i),
      .wd_status_i     (wd_status_i),
      .cc_status_i     (cc_status_i),
      .link_status_i   (link_status_i),
      .retry_status_i  (retry_status_i),
      .tgt_status_i    (tgt_status_i),
      .defer_status_i  (defer_status_i),
      .irq_o           (irq_o)
  );

  // ---------------------------------------------------------------------
  // APB response
  // ---------------------------------------------------------------------

  data_t rdata_q;
  logic  error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
      error_q <= 1'b0;
    end else if (setup_phase) begin
      rdata_q <= pwrite_i ? '0 : read_value;
      error_q <= !mapped || (pwrite_i && read_only_hit);
    end
  end

  // PREADY is held low in reset, so no access completes while the registers are in reset
  logic out_of_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign pready_o = out_of_reset_q;
  assign prdata_o = rdata_q;
  assign pslverr_o = error_q;
  assign write_access = psel_i && penable_i && pwrite_i && !error_q && out_of_reset_q;

  // ---------------------------------------------------------------------
  // Read-write words
  // ---------------------------------------------------------------------

  localparam int unsigned MinPortCap = LinesPerBlock;
  localparam int unsigned MinPortHeaders = RsvMax;
  localparam int unsigned MinPortBlocks = RsvMax;
  localparam int unsigned MinPortWriteTags = 1;
  localparam int unsigned MinPortWait = 16;
  localparam int unsigned MaxPortWait = (1 << CycleCountWidth) - 1;

  // Fields that fill at most one half of their word
  typedef logic [ApbDataWidth/2-1:0] half_t;

  function automatic half_t limit_half(half_t value, half_t floor, half_t ceiling);
    half_t result;
    result = value;
    if (value < floor) begin
      result = floor;
    end else if (value > ceiling) begin
      result = ceiling;
    end
    return result;
  endfunction

  // Request queue minimums. Those of all classes together must leave 16 headers and 16 blocks
  // shared, so that every class can reach a 4 KiB burst. A write is limited to the room that
  // the other classes' stored minimums leave, HEADERS first and then WRITE_HEADERS. The room is
  // summed from the stored words and the address in every cycle and registered, so in the
  // access phase of a write it holds the values of the setup phase, and only the compares are
  // left in front of the register.
  localparam int unsigned MinimumHeaders = RqEntries - RsvMax;
  localparam int unsigned MinimumBlocks = RqBlocks - RsvMax;
  localparam int unsigned MinHeadersLsb = 0;
  localparam int unsigned MinBlocksLsb = 12;
  localparam int unsigned MinWriteHeadersLsb = 20;
  localparam int unsigned ResetRoomHeaders = MinimumHeaders -
      (NumClasses - 1) * (ResetMinHeaders + ResetMinWriteHeaders);
  localparam int unsigned ResetRoomBlocks = MinimumBlocks - (NumClasses - 1) * ResetMinBlocks;
  localparam int unsigned HeaderSumWidth = RqEntryWidth + ClassWidth + 1;
  localparam int unsigned BlockSumWidth = RqBlockWidth + ClassWidth;

  typedef logic [RqEntryWidth-1:0] min_headers_t;
  typedef logic [RqBlockWidth-1:0] min_blocks_t;

  function automatic data_t limit_minimum(min_headers_t headers, min_headers_t write_headers,
                                          min_blocks_t blocks, min_headers_t room_headers,
                                          min_blocks_t room_blocks);
    logic [RqEntryWidth:0] both;
    both = {1'b0, headers} + {1'b0, write_headers};
    if (headers > room_headers) begin
      headers = room_headers;
      write_headers = '0;
    end else if (both > {1'b0, room_headers}) begin
      write_headers = room_headers - headers;
    end
    if (blocks > room_blocks) begin
      blocks = room_blocks;
    end
    return (data_t'(write_headers) << MinWriteHeadersLsb) | (data_t'(blocks) << MinBlocksLsb) |
        (data_t'(headers) << MinHeadersLsb);
  endfunction

  min_headers_t room_headers_q;
  min_blocks_t room_blocks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_headers_q <= min_headers_t'(ResetRoomHeaders);
      room_blocks_q  <= min_blocks_t'(ResetRoomBlocks);
    end else begin
      logic [HeaderSumWidth-1:0] other_headers;
      logic [BlockSumWidth-1:0] other_blocks;
      other_headers = '0;
      other_blocks = '0;
      for (int unsigned c = 0; c < NumClasses; c++) begin
        if (paddr_i[2+:ClassWidth] != class_t'(c)) begin
          other_headers = other_headers +
              HeaderSumWidth'(rw_q[RwRqMin+c][MinHeadersLsb+:RqEntryWidth]) +
              HeaderSumWidth'(rw_q[RwRqMin+c][MinWriteHeadersLsb+:RqEntryWidth]);
          other_blocks = other_blocks + BlockSumWidth'(rw_q[RwRqMin+c][MinBlocksLsb+:RqBlockWidth]);
        end
      end
      room_headers_q <= min_headers_t'(HeaderSumWidth'(MinimumHeaders) - other_headers);
      room_blocks_q  <= min_blocks_t'(BlockSumWidth'(MinimumBlocks) - other_blocks);
    end
  end

  data_t [NumRw-1:0] rw_d;

  always_comb begin
    for (int unsigned i = 0; i < NumRw; i++) begin
      rw_d[i] = apply_strobes(rw_q[i], pwdata_i, pstrb_i) & rw_mask(i);
    end

    for (int unsigned c = 0; c < NumClasses; c++) begin
      rw_d[RwRqMin+c] = limit_minimum(rw_d[RwRqMin+c][MinHeadersLsb+:RqEntryWidth],
                                      rw_d[RwRqMin+c][MinWriteHeadersLsb+:RqEntryWidth],
                                      rw_d[RwRqMin+c][MinBlocksLsb+:RqBlockWidth], room_headers_q,
                                      room_blocks_q);
    end

    // A PORT_CAP under the largest read is raised to that read's size, because such a read of
    // the port could never be given shared room, and its class would stall the others.
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (rw_d[RwPortCap+p] < data_t'(MinPortCap)) begin
        rw_d[RwPortCap+p] = data_t'(MinPortCap);
      end
    end

    // A header or block cap under 16 could never take a 4 KiB burst of the port, so it is
    // raised to 16. A cap above the size of its pool is stored as that size, so it reads back
    // as the request queue and the tracker use it.
    for (int unsigned p = 0; p < NumPorts; p++) begin
      rw_d[RwPortHdrCap+p] = {
        limit_half(rw_d[RwPortHdrCap+p][31:16], half_t'(MinPortHeaders), half_t'(RqEntries)),
        limit_half(rw_d[RwPortHdrCap+p][15:0], half_t'(MinPortHeaders), half_t'(RqEntries))
      };
      rw_d[RwPortLimit+p] = {
        limit_half(rw_d[RwPortLimit+p][31:16], half_t'(MinPortWriteTags), half_t'(NumWriteTags)),
        limit_half(rw_d[RwPortLimit+p][15:0], half_t'(MinPortBlocks), half_t'(RqBlocks))
      };
    end

    rw_d[RwPortWait][15:0] =
        limit_half(rw_d[RwPortWait][15:0], half_t'(MinPortWait), half_t'(MaxPortWait));

    // Peer field shift and congestion mode ceilings
    if (rw_d[RwPeerField][2:0] > 3'(PeerShiftMax)) begin
      rw_d[RwPeerField][2:0] = 3'(PeerShiftMax);
    end
    if (rw_d[RwCcCtrl][1:0] == 2'd3) begin
      rw_d[RwCcCtrl][1:0] = CcPeer;
    end
  end

  for (genvar i = 0; i < NumRw; i++) begin : g_rw
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rw_q[i] <= rw_reset(i);
      end else if (write_access && rw_hit[i]) begin
        rw_q[i] <= rw_d[i];
      end
    end
  end

  // Scheduler update flag, set at reset as well so the scheduler loads the reset values. The
  // scheduler takes its copy one cycle before it reports it applied, so a write in that cycle
  // is not in the copy and keeps the flag set.
  logic sched_write;
  logic sched_write_q;

  assign sched_write = write_access && (word >= word_of(
      AddrSchedMode
  )) && (word <= word_of(
      AddrSchedLast
  )) && (|pstrb_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_pending_q <= 1'b1;
      sched_write_q   <= 1'b0;
    end else begin
      sched_write_q <= sched_write;
      if (sched_write) begin
        sched_pending_q <= 1'b1;
      end else if (sched_applied_i && !sched_write_q) begin
        sched_pending_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Configuration outputs
  // ---------------------------------------------------------------------

  // Word views, whose unimplemented bits are constant zero
  /* verilator lint_off UNUSEDSIGNAL */
  data_t link_ctrl;
  data_t link_timers;
  data_t cc_ctrl;
  data_t cc_timing;
  data_t cc_step;
  data_t tgt_cong;
  /* verilator lint_on UNUSEDSIGNAL */
  node_t node_id;

  assign link_ctrl   = rw_q[RwLinkCtrl];
  assign link_timers = rw_q[RwLinkTimers];
  assign cc_ctrl     = rw_q[RwCcCtrl];
  assign cc_timing   = rw_q[RwCcTiming];
  assign cc_step     = rw_q[RwCcStep];
  assign tgt_cong    = rw_q[RwTgtCong];
  assign node_id     = rw_q[RwNodeId][NodeWidth-1:0];

  always_comb begin
    for (int unsigned q = 0; q < NumClasses; q++) begin
      cfg_ingress_o.class_map[q] = rw_q[RwClassMap0][4*q+:ClassWidth];
      cfg_ingress_o.class_map[NumClasses+q] = rw_q[RwClassMap1][4*q+:ClassWidth];
    end
    cfg_ingress_o.aperture_base = {rw_q[RwApertureBaseHi][15:0], rw_q[RwApertureBaseLo]};
    cfg_ingress_o.aperture_mask = {rw_q[RwApertureMaskHi][15:0], rw_q[RwApertureMaskLo]};
    cfg_ingress_o.node_lsb = rw_q[RwNodeField][5:0];
  end

  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      cfg_rq_o.min_headers[c] = rw_q[RwRqMin+c][RqEntryWidth-1:0];
      cfg_rq_o.min_blocks[c] = rw_q[RwRqMin+c][12+:RqBlockWidth];
      cfg_rq_o.min_write_headers[c] = rw_q[RwRqMin+c][20+:RqEntryWidth];
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      cfg_rq_o.port_read_headers[p] = rw_q[RwPortHdrCap+p][RqEntryWidth:0];
      cfg_rq_o.port_write_headers[p] = rw_q[RwPortHdrCap+p][16+:RqEntryWidth+1];
      cfg_rq_o.port_blocks[p] = rw_q[RwPortLimit+p][RqBlockWidth:0];
    end
  end

  always_comb begin
    cfg_sched_o.update = sched_pending_q;
    cfg_sched_o.mode   = sched_mode_e'(rw_q[RwSchedMode][1:0]);
    for (int unsigned c = 0; c < NumClasses; c++) begin
      cfg_sched_o.quantum[c] = (c < 4) ? rw_q[RwQuantum0][8*(c%4)+:QuantumWidth]
                                       : rw_q[RwQuantum1][8*(c%4)+:QuantumWidth];
      cfg_sched_o.group[c] = rw_q[RwGroup][4*c+:GroupWidth];
      cfg_sched_o.min_rate[c] = rw_q[RwRate+c][RateWidth:0];
      cfg_sched_o.max_rate[c] = rw_q[RwRate+c][16+:RateWidth+1];
    end
  end

  assign cfg_wd_o.threshold = rw_q[RwWdThreshold][CycleCountWidth-1:0];

  assign cfg_cc_o.mode = cc_mode_e'(cc_ctrl[1:0]);
  assign cfg_cc_o.peer_index = rw_q[RwCcPeerIndex][PeerWidth-1:0];
  assign cfg_rq_o.peer_shift = rw_q[RwPeerField][2:0];
  assign cfg_cc_o.shift = cc_ctrl[7:4];
  assign cfg_cc_o.window = cc_timing[15:0];
  assign cfg_cc_o.period = cc_timing[31:16];
  assign cfg_cc_o.step = cc_step[RateWidth:0];
  assign cfg_cc_o.min_rate = cc_step[16+:RateWidth+1];

  always_comb begin
    cfg_trk_o.node_id = node_id;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      cfg_trk_o.port_cap[p] = rw_q[RwPortCap+p][RspBufLineWidth:0];
      cfg_trk_o.port_write_tags[p] = rw_q[RwPortLimit+p][16+:TagWidth];
    end
  end

  assign cfg_defer_o.port_wait = rw_q[RwPortWait][CycleCountWidth-1:0];

  assign cfg_link_o.node_id = node_id;
  assign cfg_link_o.enable = link_ctrl[0];
  assign cfg_link_o.max_width = link_width_e'(link_ctrl[5:4]);
  assign cfg_link_o.req_width = link_width_e'(link_ctrl[9:8]);
  assign cfg_link_o.retrain_count = link_ctrl[21:16];
  assign cfg_link_o.replay_timeout = link_timers[15:0];
  assign cfg_link_o.quiet_time = link_timers[31:16];

  assign cfg_tgt_o.node_id = node_id;
  assign cfg_tgt_o.cong_data_threshold = tgt_cong[TgtDataLineWidth:0];
  assign cfg_tgt_o.cong_outstanding_threshold = tgt_cong[16+:MstSlotWidth+1];

  // Protection plays no part here
  logic unused;
  assign unused = ^pprot_i;

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------

  `TL_ASSERT(ApbAccessFollowsSetup_A, psel_i && penable_i |-> $past
                                      (psel_i && (!penable_i || !pready_o)))
  `TL_ASSERT(ApbStableInAccess_A, psel_i && penable_i |-> $stable(paddr_i) && $stable(pwrite_i)
                                  && $stable(pwdata_i))
  `TL_ASSERT(OneWordHit_A, $onehot0({rw_hit, counter_hit}))
  for (genvar p = 0; p < NumPorts; p++) begin : g_port_cap_assert
    `TL_ASSERT(PortCapFloor_A, int'(cfg_trk_o.port_cap[p]) >= int'(MinPortCap))
    `TL_ASSERT(PortReadHeadersRange_A,
               int'(cfg_rq_o.port_read_headers[p]) >= int'(MinPortHeaders)
               && int'(cfg_rq_o.port_read_headers[p]) <= int'(RqEntries))
    `TL_ASSERT(PortWriteHeadersRange_A,
               int'(cfg_rq_o.port_write_headers[p]) >= int'(MinPortHeaders)
               && int'(cfg_rq_o.port_write_headers[p]) <= int'(RqEntries))
    `TL_ASSERT(PortBlocksRange_A,
               int'(cfg_rq_o.port_blocks[p]) >= int'(MinPortBlocks)
               && int'(cfg_rq_o.port_blocks[p]) <= int'(RqBlocks))
    `TL_ASSERT(PortWriteTagsRange_A,
               int'(cfg_trk_o.port_write_tags[p]) >= int'(MinPortWriteTags)
               && int'(cfg_trk_o.port_write_tags[p]) <= int'(NumWriteTags))
  end
  `TL_ASSERT(PortWaitFloor_A, int'(cfg_defer_o.port_wait) >= int'(MinPortWait))

`ifndef SYNTHESIS
  int unsigned minimum_headers;
  int unsigned minimum_blocks;

  always_comb begin
    minimum_headers = 0;
    minimum_blocks = 0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      minimum_headers += int'(cfg_rq_o.min_headers[c]) + int'(cfg_rq_o.min_write_headers[c]);
      minimum_blocks += int'(cfg_rq_o.min_blocks[c]);
    end
  end

  `TL_ASSERT(MinimumsLeaveBurst_A, minimum_headers <= MinimumHeaders &&
                                   minimum_blocks <= MinimumBlocks)
`endif
  `TL_ASSERT(PeerShiftRange_A, int'(cfg_rq_o.peer_shift) <= int'(PeerShiftMax))
  `TL_ASSERT(CcModeLegal_A, cfg_cc_o.mode inside {CcOff, CcClass, CcPeer})

endmodule
