// Retry transmitter. A data flit from the packer takes the next sequence number and is written
// into the replay buffer beat by beat as it goes out. A NAK or a replay-timer expiry rewinds
// transmission to the oldest unacknowledged flit, and the replay reads the buffer ahead into a
// small FIFO. Every flit passes one output register, where we write its header with the current
// ack and credits and its CRC, so a replayed flit carries fresh fields. When no data flit is
// ready we send a control or init flit.

`include "tl_assert.svh"

module tl_retry_tx
  import tl_pkg::*;
#(
    parameter int unsigned SequenceWidth = tl_pkg::SeqWidth,
    parameter int unsigned ReplayDepth = tl_pkg::ReplayFlits,
    parameter int unsigned FlitBeats = tl_pkg::BeatsPerFlit,
    parameter int unsigned TimerWidth = tl_pkg::CycleCountWidth,
    localparam int unsigned IndexWidth = (FlitBeats > 1) ? $clog2(FlitBeats) : 1
) (
    input logic         clk_i,
    input logic         rst_ni,
    // Only the replay timeout, the retrain count and the quiet time are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_link_t    cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         link_active_i,
    input logic         link_flush_i,
    input logic         send_init_i,
    input init_fields_t init_i,

    // Packer
    input  logic                         tx_beat_valid_i,
    output logic                         tx_beat_ready_o,
    input  line_t                        tx_beat_i,
    input  logic        [IndexWidth-1:0] tx_beat_index_i,
    input  credit_cnt_t                  credit_cnt_i,

    // Receiver
    input logic [SequenceWidth-1:0] rx_ack_i,
    input logic                     nak_req_i,
    input logic                     peer_hdr_valid_i,
    input logic [SequenceWidth-1:0] peer_ack_i,
    input logic                     peer_nak_i,

    // PCS
    output logic  pcs_tx_valid_o,
    input  logic  pcs_tx_ready_i,
    output line_t pcs_tx_data_o,
    output logic  pcs_tx_sof_o,
    input  logic  pcs_link_up_i,

    output logic retrain_o,
    output logic nak_sent_evt_o,
    output logic nak_received_evt_o,
    output logic replay_evt_o,
    output logic timeout_evt_o
);

  import tl_crc_pkg::Crc32Init;

  localparam int unsigned ReplaySlotWidth = $clog2(ReplayDepth);
  localparam int unsigned ReplayLines = ReplayDepth * FlitBeats;
  localparam int unsigned ReplayAddrWidth = $clog2(ReplayLines);
  localparam int unsigned BeatAddrWidth = $clog2(FlitBeats);
  localparam int unsigned PrefetchDepth = 2;
  localparam int unsigned PrefetchCountWidth = $clog2(PrefetchDepth + 1);
  localparam int unsigned WindowWidth = ReplaySlotWidth + 1;
  localparam int unsigned CrcBits = 32;
  localparam int unsigned CrcBeatBytes = LineBytes - 4;
  localparam logic [IndexWidth-1:0] LastBeat = IndexWidth'(FlitBeats - 1);
  localparam bit OneBeat = FlitBeats == 1;
  localparam logic [WindowWidth-1:0] FullWindow = WindowWidth'(ReplayDepth);

  typedef enum logic [1:0] {
    SrcData,
    SrcReplay,
    SrcCtrl,
    SrcPad
  } source_e;

  typedef logic [ReplayAddrWidth-1:0] replay_addr_t;
  typedef logic [SequenceWidth-1:0] seq_num_t;
  typedef logic [IndexWidth-1:0] beat_index_t;

  function automatic beat_index_t next_beat(beat_index_t beat);
    return (beat == LastBeat) ? '0 : beat + 1'b1;
  endfunction

  function automatic replay_addr_t replay_line(logic [ReplaySlotWidth-1:0] slot, beat_index_t beat);
    return (replay_addr_t'(slot) << BeatAddrWidth) | replay_addr_t'(beat);
  endfunction

  // ---------------------------------------------------------------------
  // Sequence state
  // ---------------------------------------------------------------------

  seq_num_t tx_next_q;
  seq_num_t acked_q;
  seq_num_t replay_seq_q;
  logic [ReplaySlotWidth-1:0] flit_slot_q;
  logic rewind_q;
  logic nak_pending_q;

  logic [SequenceWidth-1:0] outstanding;
  logic [SequenceWidth-1:0] ack_step;
  logic replaying;
  logic window_full;
  logic ack_in_window;
  logic ack_advance;
  logic nak_received;

  assign outstanding = tx_next_q - acked_q;
  assign ack_step = peer_ack_i - acked_q;
  assign replaying = replay_seq_q != tx_next_q;
  assign window_full = outstanding[SequenceWidth-1:ReplaySlotWidth] != '0;
  assign ack_in_window = ack_step <= outstanding;
  assign ack_advance = link_active_i && peer_hdr_valid_i && ack_in_window && ack_step != '0;
  assign nak_received = link_active_i && peer_hdr_valid_i && peer_nak_i;

  // ---------------------------------------------------------------------
  // Replay prefetch
  // ---------------------------------------------------------------------

  seq_num_t                              prefetch_seq_q;
  logic         [        IndexWidth-1:0] prefetch_beat_q;
  logic                                  prefetch_inflight_q;
  logic                                  prefetch_issue;
  logic                                  prefetch_flush;
  logic                                  prefetch_valid;
  logic                                  prefetch_pop;
  line_t                                 prefetch_data;
  logic         [PrefetchCountWidth-1:0] prefetch_count;

  logic                                  ram_en;
  logic                                  ram_we;
  replay_addr_t                          ram_addr;
  line_t                                 ram_rd_data;

  // ---------------------------------------------------------------------
  // Output register and flit framing
  // ---------------------------------------------------------------------

  logic                                  out_valid_q;
  line_t                                 out_data_q;
  logic                                  out_sof_q;
  logic         [        IndexWidth-1:0] beat_q;
  source_e                               source_q;
  logic         [           CrcBits-1:0] crc_q;

  logic                                  load_ok;
  logic                                  flit_start;
  logic                                  start_data;
  logic                                  start_replay;
  logic                                  start_ctrl;
  logic                                  apply_rewind;
  logic                                  load;
  source_e                               load_source;
  line_t                                 load_data;
  line_t                                 beat_data;
  flit_hdr_t                             header;
  logic         [           CrcBits-1:0] crc_in;
  logic         [           CrcBits-1:0] crc_beat;
  logic         [           CrcBits-1:0] crc_last;

  assign load_ok = pcs_link_up_i && (!out_valid_q || pcs_tx_ready_i);
  assign flit_start = beat_q == '0;

  // Flit choice at a flit boundary. A pending rewind takes effect only between flits, because
  // the beats of the flit in progress come from the packer or the prefetch FIFO that it clears.
  assign apply_rewind = link_active_i && !link_flush_i && flit_start && rewind_q;
  assign start_replay = link_active_i && !link_flush_i && flit_start && !rewind_q && replaying &&
      prefetch_valid;
  assign start_data = link_active_i && !link_flush_i && flit_start && !rewind_q && !replaying &&
      !window_full && tx_beat_valid_i;
  assign start_ctrl = !link_flush_i && flit_start && !start_data &&
      (link_active_i ? !rewind_q && !replaying : send_init_i);

  always_comb begin
    load = 1'b0;
    load_source = source_q;
    if (load_ok) begin
      if (flit_start) begin
        load = start_replay || start_data || start_ctrl;
        load_source = start_replay ? SrcReplay : start_data ? SrcData : SrcCtrl;
      end else if (!link_flush_i) begin
        unique case (source_q)
          SrcData:   load = tx_beat_valid_i;
          SrcReplay: load = prefetch_valid;
          default:   load = 1'b1;
        endcase
      end
    end
  end

  // A flush in the middle of a flit leaves its sources empty, so the rest of the flit goes out
  // as zero beats with the inverted CRC. The PCS stream stays flit-aligned, and a peer that is
  // still in the old session drops the flit instead of delivering a data flit of zeros.
  // Without PCS link-up the beats of a flit in progress are lost anyway, so we drop the flit
  // and the waiting beat, and start the next flit with sof.
  logic padding;
  logic cut;

  assign padding = load_source == SrcPad;
  assign cut = !pcs_link_up_i && !link_active_i;

  assign tx_beat_ready_o = load && load_source == SrcData;
  assign prefetch_pop = load && load_source == SrcReplay;

  // Header of the next flit
  always_comb begin
    header = '0;
    header.ack = seq_t'(rx_ack_i);
    header.credits = credit_cnt_i;
    header.nak = link_active_i && nak_pending_q;
    unique case (load_source)
      SrcData: begin
        header.kind = FlitData;
        header.seq  = seq_t'(tx_next_q);
      end
      SrcReplay: begin
        header.kind = FlitData;
        header.seq  = seq_t'(replay_seq_q);
      end
      default: begin
        header.kind = send_init_i ? FlitInit : FlitCtrl;
        if (send_init_i) begin
          header.init = init_i;
        end
      end
    endcase
  end

  // Beat with header and CRC
  always_comb begin
    unique case (load_source)
      SrcData:   load_data = tx_beat_i;
      SrcReplay: load_data = prefetch_data;
      default:   load_data = '0;
    endcase
    if (flit_start) begin
      load_data[SlotWidth-1:0] = header;
    end
  end

  assign crc_in = flit_start ? Crc32Init : crc_q;

  tl_crc32 #(
      .NumBytes(LineBytes)
  ) u_crc_beat (
      .crc_i (crc_in),
      .data_i(load_data),
      .crc_o (crc_beat)
  );

  tl_crc32 #(
      .NumBytes(CrcBeatBytes)
  ) u_crc_last (
      .crc_i (OneBeat ? Crc32Init : crc_q),
      .data_i(load_data[8*CrcBeatBytes-1:0]),
      .crc_o (crc_last)
  );

  always_comb begin
    beat_data = load_data;
    if (beat_q == LastBeat) begin
      beat_data[AxiDataWidth-1-:CrcBits] = padding ? crc_last : ~crc_last;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_data_q  <= '0;
      out_sof_q   <= 1'b0;
      beat_q      <= '0;
      source_q    <= SrcCtrl;
      crc_q       <= Crc32Init;
    end else begin
      if (pcs_tx_ready_i) begin
        out_valid_q <= 1'b0;
      end
      if (load) begin
        out_valid_q <= 1'b1;
        out_data_q  <= beat_data;
        out_sof_q   <= flit_start;
        beat_q      <= next_beat(beat_q);
        source_q    <= load_source;
        crc_q       <= crc_beat;
      end
      if (link_flush_i && !flit_start) begin
        source_q <= SrcPad;
      end
      if (cut) begin
        out_valid_q <= 1'b0;
        beat_q      <= '0;
      end
    end
  end

  assign pcs_tx_valid_o = out_valid_q;
  assign pcs_tx_data_o  = out_data_q;
  assign pcs_tx_sof_o   = out_sof_q;

  // ---------------------------------------------------------------------
  // Sequence numbers, acks and rewinds
  // ---------------------------------------------------------------------

  localparam int unsigned RetrainCountWidth = $bits(cfg_i.retrain_count);

  logic [       TimerWidth-1:0] timer_q;
  logic [RetrainCountWidth-1:0] fail_count_q;
  logic [  RetrainCountWidth:0] fail_count_sum;
  logic [  RetrainCountWidth:0] fail_events;
  logic                         grace_q;
  logic                         timer_expired;
  logic                         timer_hold;
  logic [       TimerWidth-1:0] calm_q;
  logic                         calm_hold;
  logic                         calm_restart;
  logic                         count_restart;
  seq_num_t                     follow_seq_q;
  logic                         retrain_q;
  logic                         nak_sent_q;
  logic                         nak_received_q;
  logic                         replay_evt_q;
  logic                         timeout_evt_q;

  assign timer_hold = !link_active_i || outstanding == '0 || replaying || rewind_q || ack_advance;
  assign timer_expired = !timer_hold && cfg_i.replay_timeout != '0 &&
      timer_q >= cfg_i.replay_timeout;
  assign fail_events = (RetrainCountWidth + 1)'(nak_received) +
      (RetrainCountWidth + 1)'(timer_expired);

  // The count also restarts after a quiet time with nothing unacknowledged and no NAK. Silence
  // alone proves little, because the peer NAKs once and then waits for a data flit, so we wait
  // the quiet time and not the replay timeout. A lane that corrupts all we send then takes the
  // link down at the peer's receive timeout, half its quiet time, before the count restarts.
  assign calm_hold = !link_active_i || outstanding != '0 || replaying || rewind_q || nak_received;
  assign calm_restart = !calm_hold && cfg_i.quiet_time != '0 && calm_q >= cfg_i.quiet_time;

  // We leave the first NAK or expiry after our own retrain request out of the count. The replay
  // that goes out with the request is lost in the retrain, and at a count of 1 its expiry would
  // ask for the next retrain and lose the replay again, forever. The event still rewinds, and on
  // a lane that stays bad the count goes on from the next one. An advancing ack ends this grace.
  // A NAK in the header that advances the ack reports a flit lost after the acknowledged ones,
  // so it starts the new count instead of going with the old one.
  assign count_restart = ack_advance || calm_restart;
  assign fail_count_sum = (count_restart ? '0 : {1'b0, fail_count_q}) +
      ((grace_q && !ack_advance) ? '0 : fail_events);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_next_q      <= '0;
      acked_q        <= '0;
      replay_seq_q   <= '0;
      flit_slot_q    <= '0;
      rewind_q       <= 1'b0;
      nak_pending_q  <= 1'b0;
      timer_q        <= '0;
      calm_q         <= '0;
      fail_count_q   <= '0;
      grace_q        <= 1'b0;
      retrain_q      <= 1'b0;
      nak_sent_q     <= 1'b0;
      nak_received_q <= 1'b0;
      replay_evt_q   <= 1'b0;
      timeout_evt_q  <= 1'b0;
      follow_seq_q   <= '0;
    end else if (link_flush_i) begin
      tx_next_q      <= '0;
      acked_q        <= '0;
      replay_seq_q   <= '0;
      flit_slot_q    <= '0;
      rewind_q       <= 1'b0;
      nak_pending_q  <= 1'b0;
      timer_q        <= '0;
      calm_q         <= '0;
      fail_count_q   <= '0;
      grace_q        <= 1'b0;
      retrain_q      <= 1'b0;
      nak_sent_q     <= 1'b0;
      nak_received_q <= 1'b0;
      replay_evt_q   <= 1'b0;
      timeout_evt_q  <= 1'b0;
      follow_seq_q   <= '0;
    end else begin
      // New and replayed flits
      if (load && flit_start && load_source == SrcData) begin
        tx_next_q    <= tx_next_q + 1'b1;
        replay_seq_q <= replay_seq_q + 1'b1;
        flit_slot_q  <= tx_next_q[ReplaySlotWidth-1:0];
      end
      if (start_replay && load_ok) begin
        replay_seq_q <= replay_seq_q + 1'b1;
      end

      // Every rewind restarts at the flit after the latest ack, which is also the point of the
      // NAK that asked for it.
      if (apply_rewind) begin
        rewind_q     <= 1'b0;
        replay_seq_q <= acked_q;
      end
      if (link_active_i && (nak_received || timer_expired) && outstanding != '0) begin
        rewind_q <= 1'b1;
      end

      if (ack_advance) begin
        acked_q <= peer_ack_i;
      end

      // NAK to send
      if (load && flit_start && nak_pending_q && link_active_i) begin
        nak_pending_q <= 1'b0;
      end
      if (nak_req_i && link_active_i) begin
        nak_pending_q <= 1'b1;
      end

      // Replay timer
      if (timer_hold || timer_expired) begin
        timer_q <= '0;
      end else if (timer_q != '1) begin
        timer_q <= timer_q + 1'b1;
      end

      if (calm_hold || calm_restart) begin
        calm_q <= '0;
      end else if (calm_q != '1) begin
        calm_q <= calm_q + 1'b1;
      end

      // Retrain request at the configured count of NAKs and expiries in a row. The quiet restart
      // leaves the grace after a retrain request as it is.
      retrain_q <= 1'b0;
      if (cfg_i.retrain_count != '0 && fail_count_sum >= {1'b0, cfg_i.retrain_count}) begin
        fail_count_q <= '0;
        grace_q      <= 1'b1;
        retrain_q    <= 1'b1;
      end else begin
        fail_count_q <= fail_count_sum[RetrainCountWidth-1:0];
        if (ack_advance || fail_events != '0) begin
          grace_q <= 1'b0;
        end
      end

      // A replay counts when its first flit goes out and does not follow the data flit before
      // it. A rewind onto the next flit of a running replay, or one that is overtaken by the
      // next rewind before any flit left, changes nothing on the wire and is not counted.
      if (load && flit_start && load_source == SrcData) begin
        follow_seq_q <= tx_next_q + 1'b1;
      end
      if (start_replay && load_ok) begin
        follow_seq_q <= replay_seq_q + 1'b1;
      end

      nak_sent_q     <= load && flit_start && header.nak;
      nak_received_q <= nak_received;
      replay_evt_q   <= start_replay && load_ok && replay_seq_q != follow_seq_q;
      timeout_evt_q  <= timer_expired;
    end
  end

  assign retrain_o = retrain_q;
  assign nak_sent_evt_o = nak_sent_q;
  assign nak_received_evt_o = nak_received_q;
  assign replay_evt_o = replay_evt_q;
  assign timeout_evt_o = timeout_evt_q;

  // ---------------------------------------------------------------------
  // Replay buffer and prefetch
  // ---------------------------------------------------------------------

  // New flits are written as they leave. The prefetch runs from a rewind until it has read the
  // newest flit, and no new flit starts before the replay has taken that flit's last beat, so
  // the single port never sees a read and a write together. Outside a replay the prefetch
  // pointer moves along with the next sequence number.
  assign prefetch_flush = link_flush_i || apply_rewind;
  // The prefetch goes on while a rewind waits, because the flit in progress may still need
  // its last beats. Whatever it reads beyond that flit is dropped when the rewind applies.
  // A beat popped in this cycle frees its entry for the read issued now, so two entries keep
  // the replay at one beat per cycle.
  assign prefetch_issue = link_active_i && !prefetch_flush && prefetch_seq_q != tx_next_q &&
      32'(prefetch_count) + 32'(prefetch_inflight_q) < PrefetchDepth + 32'(prefetch_pop);

  always_comb begin
    ram_en   = 1'b0;
    ram_we   = 1'b0;
    ram_addr = replay_line(prefetch_seq_q[ReplaySlotWidth-1:0], prefetch_beat_q);
    if (tx_beat_ready_o) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = replay_line(flit_start ? tx_next_q[ReplaySlotWidth-1:0] : flit_slot_q, beat_q);
    end else if (prefetch_issue) begin
      ram_en = 1'b1;
    end
  end

  tl_ram_1rw #(
      .Width(AxiDataWidth),
      .Depth(ReplayLines)
  ) u_replay_ram (
      .clk_i    (clk_i),
      .en_i     (ram_en),
      .we_i     (ram_we),
      .addr_i   (ram_addr),
      .wr_data_i(tx_beat_i),
      .rd_data_o(ram_rd_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefetch_seq_q      <= '0;
      prefetch_beat_q     <= '0;
      prefetch_inflight_q <= 1'b0;
    end else begin
      prefetch_inflight_q <= prefetch_issue;
      if (link_flush_i) begin
        prefetch_seq_q  <= '0;
        prefetch_beat_q <= '0;
      end else if (apply_rewind) begin
        prefetch_seq_q  <= acked_q;
        prefetch_beat_q <= '0;
      end else if (prefetch_issue) begin
        prefetch_beat_q <= next_beat(prefetch_beat_q);
        if (prefetch_beat_q == LastBeat) begin
          prefetch_seq_q <= prefetch_seq_q + 1'b1;
        end
      end else if (load && flit_start && load_source == SrcData) begin
        prefetch_seq_q <= prefetch_seq_q + 1'b1;
      end
    end
  end

  // A read issued in the cycle before a flush lands in the flush cycle and is dropped there.
  // Reads are issued only while the count leaves room, so the FIFO's ready is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  tl_fifo #(
      .T    (line_t),
      .Depth(PrefetchDepth)
  ) u_prefetch_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (prefetch_flush),
      .in_valid_i (prefetch_inflight_q && !prefetch_flush),
      .in_ready_o (),
      .in_data_i  (ram_rd_data),
      .out_valid_o(prefetch_valid),
      .out_ready_i(prefetch_pop),
      .out_data_o (prefetch_data),
      .count_o    (prefetch_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------

  `TL_ASSERT_INIT(ReplayWithinHalfSeq_A, ReplayDepth <= (1 << (SequenceWidth - 1)))
  `TL_ASSERT_INIT(SizesPowerOfTwo_A,
                  (1 << ReplaySlotWidth) == ReplayDepth && (1 << BeatAddrWidth) == FlitBeats)
  `TL_ASSERT(PcsBeatHeld_A, pcs_tx_valid_o && !pcs_tx_ready_i && !cut |=> pcs_tx_valid_o && $stable
                            (pcs_tx_data_o) && $stable(pcs_tx_sof_o))
  `TL_ASSERT(NothingWithoutLinkUp_A, !pcs_link_up_i |-> !load)
  `TL_ASSERT(PackerBeatInOrder_A, tx_beat_valid_i && tx_beat_ready_o |-> tx_beat_index_i == beat_q)
  `TL_ASSERT(
      PackerCrcSlotZero_A,
      tx_beat_valid_i && tx_beat_ready_o && beat_q == LastBeat |-> tx_beat_i[AxiDataWidth-1-:8*SlotBytes] == '0)
  `TL_ASSERT(PackerHeaderZero_A,
             tx_beat_valid_i && tx_beat_ready_o && flit_start |-> tx_beat_i[SlotWidth-1:0] == '0)
  `TL_ASSERT(WindowBound_A, outstanding <= SequenceWidth'(FullWindow))
  `TL_ASSERT(NoWriteDuringReplay_A, ram_we |-> !replaying)
  `TL_ASSERT(PrefetchDoneForData_A,
             load && flit_start && load_source == SrcData |-> prefetch_seq_q == tx_next_q)
  `TL_ASSERT(NoReadAndWrite_A, !(tx_beat_ready_o && prefetch_issue))
  `TL_ASSERT(PrefetchNoOverflow_A, prefetch_inflight_q |-> 32'(prefetch_count) < PrefetchDepth)
  `TL_ASSERT(ReplayInBuffer_A, tx_next_q - replay_seq_q <= SequenceWidth'(FullWindow))
  `TL_ASSERT(DataOnlyWhileActive_A, tx_beat_ready_o |-> link_active_i)
  `TL_ASSERT(PadEndsFlit_A,
             link_flush_i && !flit_start && !cut |=> source_q == SrcPad && !flit_start)
  `TL_ASSERT(PadOnlyAfterFlush_A, load && padding |-> !link_active_i)
  `TL_ASSERT_KNOWN(PcsValidKnown_A, pcs_tx_valid_o)
  `TL_ASSERT(GraceAfterRetrain_A, retrain_o |-> grace_q)
  `TL_ASSERT(NoRetrainInGrace_A, grace_q && !ack_advance |=> !retrain_o)
  `TL_ASSERT(CalmOnlyWhenIdle_A, calm_restart |-> outstanding == '0 && !replaying && !rewind_q)
  `TL_ASSERT(ReplayEvtOnReplay_A, replay_evt_o |-> source_q == SrcReplay)
  `TL_COVER(NakDuringReplay_C, nak_received && replaying)
  `TL_COVER(EventInGrace_C, grace_q && fail_events != '0 && !ack_advance)
  `TL_COVER(CalmRestart_C, calm_restart && fail_count_q != '0)
  `TL_COVER(SeqWrap_C, load && flit_start && load_source == SrcData && tx_next_q == '1)
  `TL_COVER(WindowFull_C, window_full && tx_beat_valid_i)

endmodule
