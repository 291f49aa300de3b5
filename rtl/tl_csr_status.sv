// Read-only words, event counters and interrupt status of the register block. The words are
// decoded from the register block's word address and read back through AND-OR trees, which the
// register block merges into its read data.

`include "tl_assert.svh"

module tl_csr_status
  import tl_pkg::*;
#(
    parameter  int unsigned NumIntr   = 6,
    localparam int unsigned WordWidth = ApbAddrWidth - 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Bus decode
    input  logic [   WordWidth-1:0] word_i,
    input  logic                    aligned_i,
    input  logic                    write_i,
    input  logic [ApbDataWidth-1:0] pwdata_i,
    input  logic [ApbStrbWidth-1:0] pstrb_i,
    output logic                    status_hit_o,
    output logic                    counter_hit_o,
    output logic                    read_only_hit_o,
    output logic [ApbDataWidth-1:0] status_value_o,
    output logic [ApbDataWidth-1:0] counter_value_o,

    // Register block state
    input logic               sched_pending_i,
    input logic [NumIntr-1:0] intr_enable_i,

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

  localparam int unsigned CounterWidth = 32;

  typedef logic [WordWidth-1:0] word_t;
  typedef logic [ApbDataWidth-1:0] data_t;

  // ---------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------

  // Status words
  localparam logic [ApbAddrWidth-1:0] AddrLinkStatus = 12'h00C;
  localparam logic [ApbAddrWidth-1:0] AddrIntrStatus = 12'h010;
  localparam logic [ApbAddrWidth-1:0] AddrWdExpired = 12'h01C;
  localparam logic [ApbAddrWidth-1:0] AddrDeferStatus = 12'h184;
  localparam logic [ApbAddrWidth-1:0] AddrSchedStatus = 12'h204;
  localparam logic [ApbAddrWidth-1:0] AddrCcPeerRate = 12'h314;
  localparam logic [ApbAddrWidth-1:0] AddrCcClassRate = 12'h320;

  // Counter words
  localparam logic [ApbAddrWidth-1:0] AddrLinkCounters = 12'h020;
  localparam logic [ApbAddrWidth-1:0] AddrLocalErrors = 12'h130;
  localparam logic [ApbAddrWidth-1:0] AddrGrants = 12'h400;
  localparam logic [ApbAddrWidth-1:0] AddrGrantBytes = 12'h420;
  localparam logic [ApbAddrWidth-1:0] AddrWdExpiries = 12'h440;
  localparam logic [ApbAddrWidth-1:0] AddrCcMarks = 12'h460;
  localparam logic [ApbAddrWidth-1:0] AddrTgtCounters = 12'h480;
  localparam logic [ApbAddrWidth-1:0] AddrDeferrals = 12'h490;

  // Counter indices
  localparam int unsigned CntCrcErrors = 0;
  localparam int unsigned CntNaksSent = 1;
  localparam int unsigned CntNaksReceived = 2;
  localparam int unsigned CntReplays = 3;
  localparam int unsigned CntTimeouts = 4;
  localparam int unsigned CntRetrains = 5;
  localparam int unsigned CntLinkDowns = 6;
  localparam int unsigned NumLinkCounters = 7;
  localparam int unsigned CntLocalErrors = NumLinkCounters;
  localparam int unsigned CntGrants = CntLocalErrors + NumPorts;
  localparam int unsigned CntGrantBytes = CntGrants + NumClasses;
  localparam int unsigned CntWdExpiries = CntGrantBytes + NumClasses;
  localparam int unsigned CntCcMarks = CntWdExpiries + NumClasses;
  localparam int unsigned CntTgtNodeErrors = CntCcMarks + NumClasses;
  localparam int unsigned CntTgtPoison = CntTgtNodeErrors + 1;
  localparam int unsigned CntTgtMarks = CntTgtNodeErrors + 2;
  localparam int unsigned CntDeferrals = CntTgtMarks + 1;
  localparam int unsigned NumCounters = CntDeferrals + NumClasses;

  // Interrupt bits
  localparam int unsigned IntrLinkDown = 0;
  localparam int unsigned IntrLinkUp = 1;
  localparam int unsigned IntrRetrain = 2;
  localparam int unsigned IntrWatchdog = 3;
  localparam int unsigned IntrNodeError = 4;
  localparam int unsigned IntrPoison = 5;

  function automatic word_t counter_word(int unsigned index);
    word_t word;
    if (index >= CntDeferrals) begin
      word = word_of(AddrDeferrals) + word_t'(index - CntDeferrals);
    end else if (index >= CntTgtNodeErrors) begin
      word = word_of(AddrTgtCounters) + word_t'(index - CntTgtNodeErrors);
    end else if (index >= CntCcMarks) begin
      word = word_of(AddrCcMarks) + word_t'(index - CntCcMarks);
    end else if (index >= CntWdExpiries) begin
      word = word_of(AddrWdExpiries) + word_t'(index - CntWdExpiries);
    end else if (index >= CntGrantBytes) begin
      word = word_of(AddrGrantBytes) + word_t'(index - CntGrantBytes);
    end else if (index >= CntGrants) begin
      word = word_of(AddrGrants) + word_t'(index - CntGrants);
    end else if (index >= CntLocalErrors) begin
      word = word_of(AddrLocalErrors) + word_t'(index - CntLocalErrors);
    end else begin
      word = word_of(AddrLinkCounters) + word_t'(index);
    end
    return word;
  endfunction

  // ---------------------------------------------------------------------
  // Decode and read-back
  // ---------------------------------------------------------------------

  data_t [NumCounters-1:0] counter_q;
  logic [NumIntr-1:0] intr_status_q;
  logic [NumCounters-1:0] counter_hit;

  for (genvar i = 0; i < NumCounters; i++) begin : g_counter_hit
    assign counter_hit[i] = aligned_i && (word_i == counter_word(i));
  end

  // Read-only status words that mirror the units
  always_comb begin
    status_hit_o   = aligned_i;
    status_value_o = '0;
    if (word_i == word_of(AddrLinkStatus)) begin
      status_value_o[2:0]   = link_status_i.state;
      status_value_o[5:4]   = link_status_i.width;
      status_value_o[25:16] = link_status_i.peer_node;
    end else if (word_i == word_of(AddrIntrStatus)) begin
      status_value_o[NumIntr-1:0] = intr_status_q;
    end else if (word_i == word_of(AddrWdExpired)) begin
      status_value_o[NumClasses-1:0] = wd_status_i.expired;
    end else if (word_i == word_of(AddrSchedStatus)) begin
      status_value_o[0] = sched_pending_i;
    end else if (word_i == word_of(AddrDeferStatus)) begin
      status_value_o[NumPortLists-1:0] = defer_status_i.port_busy;
      status_value_o[NumPortLists] = defer_status_i.returned;
      status_value_o[NumPortLists+1] = defer_status_i.peer_busy;
    end else if (word_i == word_of(AddrCcPeerRate)) begin
      status_value_o[RateWidth:0] = cc_status_i.peer_rate;
      status_value_o[16] = cc_status_i.peer_rate_valid;
    end else if (word_i >= word_of(
            AddrCcClassRate
        ) && word_i < word_of(
            AddrCcClassRate
        ) + word_t'(NumClasses)) begin
      status_value_o[RateWidth:0] = cc_status_i.rate[ClassWidth'(word_i-word_of(AddrCcClassRate))];
    end else begin
      status_hit_o = 1'b0;
    end
  end

  // The hits are one-hot, so an AND-OR tree replaces a priority chain
  always_comb begin
    counter_value_o = '0;
    for (int unsigned i = 0; i < NumCounters; i++) begin
      counter_value_o = counter_value_o | (counter_q[i] & {ApbDataWidth{counter_hit[i]}});
    end
  end

  assign counter_hit_o   = |counter_hit;

  // INTR_STATUS takes writes, although it holds no read-write word
  assign read_only_hit_o = counter_hit_o || (status_hit_o && word_i != word_of(AddrIntrStatus));

  // ---------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------

  logic [NumCounters-1:0][CostWidth-1:0] counter_add;

  always_comb begin
    counter_add = '0;
    counter_add[CntCrcErrors] = CostWidth'(retry_status_i.crc_error_evt);
    counter_add[CntNaksSent] = CostWidth'(retry_status_i.nak_sent_evt);
    counter_add[CntNaksReceived] = CostWidth'(retry_status_i.nak_received_evt);
    counter_add[CntReplays] = CostWidth'(retry_status_i.replay_evt);
    counter_add[CntTimeouts] = CostWidth'(retry_status_i.timeout_evt);
    counter_add[CntRetrains] = CostWidth'(link_status_i.retrain_evt);
    counter_add[CntLinkDowns] = CostWidth'(link_status_i.link_down_evt);
    for (int unsigned p = 0; p < NumPorts; p++) begin
      counter_add[CntLocalErrors+p] = CostWidth'(ingress_status_i[p].local_errors);
    end
    for (int unsigned c = 0; c < NumClasses; c++) begin
      if (sched_status_i.valid && sched_status_i.cls == ClassWidth'(c)) begin
        counter_add[CntGrants+c] = CostWidth'(1);
        counter_add[CntGrantBytes+c] = sched_status_i.bytes;
      end
      counter_add[CntWdExpiries+c] = CostWidth'(wd_status_i.expire_evt[c]) +
          CostWidth'(wd_status_i.front_evt[c]);
      if (cc_status_i.mark_evt && cc_status_i.mark_cls == ClassWidth'(c)) begin
        counter_add[CntCcMarks+c] = CostWidth'(1);
      end
      if (sched_status_i.defer && sched_status_i.cls == ClassWidth'(c)) begin
        counter_add[CntDeferrals+c] = CostWidth'(1);
      end
    end
    counter_add[CntTgtNodeErrors] = CostWidth'(tgt_status_i.node_error_evt);
    counter_add[CntTgtPoison] = CostWidth'(tgt_status_i.poison_evt);
    counter_add[CntTgtMarks] = CostWidth'(tgt_status_i.mark_evt);
  end

  // Counters wrap at 2^32
  for (genvar i = 0; i < NumCounters; i++) begin : g_counter
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        counter_q[i] <= '0;
      end else if (counter_add[i] != '0) begin
        counter_q[i] <= counter_q[i] + CounterWidth'(counter_add[i]);
      end
    end
  end

  // ---------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------

  logic  [NumIntr-1:0] intr_event;
  logic  [NumIntr-1:0] intr_clear;
  // Only the implemented bits of the written word matter
  /* verilator lint_off UNUSEDSIGNAL */
  data_t               intr_write;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    intr_event = '0;
    intr_event[IntrLinkDown] = link_status_i.link_down_evt;
    intr_event[IntrLinkUp] = link_status_i.link_up_evt;
    intr_event[IntrRetrain] = link_status_i.retrain_evt;
    intr_event[IntrWatchdog] = |{wd_status_i.expire_evt, wd_status_i.front_evt};
    intr_event[IntrNodeError] = tgt_status_i.node_error_evt;
    intr_event[IntrPoison] = tgt_status_i.poison_evt;
  end

  assign intr_write = apply_strobes('0, pwdata_i, pstrb_i);
  assign intr_clear = (write_i && aligned_i && word_i == word_of(
      AddrIntrStatus
  )) ? intr_write[NumIntr-1:0] : '0;

  // A new event wins over a clear in the same cycle, so it is never lost
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intr_status_q <= '0;
    end else begin
      intr_status_q <= (intr_status_q & ~intr_clear) | intr_event;
    end
  end

  assign irq_o = |(intr_status_q & intr_enable_i);

  // The direction and peer of a grant play no part here
  logic unused;
  assign unused = ^{sched_status_i.dir, sched_status_i.peer};

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------

  `TL_ASSERT(OneCounterHit_A, $onehot0(counter_hit))
  `TL_ASSERT_KNOWN(IrqKnown_A, irq_o)

endmodule
