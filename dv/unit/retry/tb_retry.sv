// Retry unit against a peer model written from the specification, over two delayed lanes that
// lose, corrupt and cut flits. Expected CRCs are built from zlib values in the vector files.

module tb_retry;

  import tl_pkg::*;

  localparam int unsigned NumVectors = 64;
  localparam int unsigned SeqCount = 1 << SeqWidth;
  localparam int unsigned CrcLow = AxiDataWidth - 32;
  localparam int unsigned ZeroLow = AxiDataWidth - 8 * SlotBytes;
  localparam int unsigned LastBeat = BeatsPerFlit - 1;
  localparam int unsigned NoVector = NumVectors;
  localparam int unsigned BodyBits = 8 * CrcByteOffset;

  typedef enum int {
    FateGood,
    FateCorrupt,
    FateCut,
    FateHeadless
  } fate_e;

  // A flit on a lane
  typedef struct {
    flit_hdr_t   hdr;
    int unsigned vector;
    fate_e       fate;
    int unsigned bit_index;
    longint      due;
  } lane_flit_t;

  typedef struct {
    flit_hdr_t   hdr;
    int unsigned vector;
  } expect_flit_t;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // ---------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------

  string       test_name;
  string       vector_dir;
  int unsigned seed;
  int unsigned tx_target;
  int unsigned rx_target;
  int unsigned lane_delay;
  int unsigned ready_pct;
  int unsigned beat_pct;
  int unsigned gap_pct;
  int unsigned to_peer_corrupt_pct;
  int unsigned to_peer_drop_pct;
  int unsigned to_dut_corrupt_pct;
  int unsigned to_dut_drop_pct;
  int unsigned to_dut_cut_pct;
  int unsigned peer_timeout;
  int unsigned retrain_loss;
  int unsigned flush_count;
  bit          flush_in_data;
  bit          pcs_drop;
  longint      burst_start;
  longint      burst_end;
  longint      max_cycles;
  longint      nak_force_at[$];
  bit          nak_force_idle;
  longint      freeze_start;
  longint      freeze_end;
  longint      count_from;
  bit          count_checked;
  longint      run_until;
  cfg_link_t   cfg;
  int unsigned errors;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("VECTORS=%s", vector_dir)) vector_dir = "vectors";
    void'($urandom(seed));
    tx_target = 700;
    rx_target = 700;
    lane_delay = 40;
    ready_pct = 75;
    beat_pct = 85;
    gap_pct = 10;
    to_peer_corrupt_pct = 0;
    to_peer_drop_pct = 0;
    to_dut_corrupt_pct = 0;
    to_dut_drop_pct = 0;
    to_dut_cut_pct = 0;
    peer_timeout = 400;
    retrain_loss = 0;
    flush_count = 0;
    flush_in_data = 0;
    pcs_drop = 0;
    burst_start = 0;
    burst_end = 0;
    max_cycles = 200000;
    nak_force_idle = 0;
    freeze_start = 0;
    freeze_end = 0;
    count_from = 0;
    count_checked = 0;
    run_until = 0;
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.node_id = node_t'(10'h2a5);
    cfg.max_width = WidthX4;
    cfg.req_width = WidthX4;
    cfg.replay_timeout = cycles_t'(300);
    cfg.retrain_count = 6'd8;
    cfg.quiet_time = cycles_t'(256);
    case (test_name)
      "basic": ;
      "errors": begin
        to_peer_corrupt_pct = 4;
        to_peer_drop_pct = 2;
        to_dut_corrupt_pct = 4;
        to_dut_drop_pct = 2;
        to_dut_cut_pct = 2;
      end
      "dense": begin
        // Back-to-back beats both ways and a short lane, so replays and NAKs pile up
        ready_pct = 100;
        beat_pct = 100;
        gap_pct = 0;
        lane_delay = 6;
        cfg.replay_timeout = cycles_t'(120);
        peer_timeout = 150;
        to_peer_corrupt_pct = 6;
        to_dut_corrupt_pct = 6;
        to_dut_drop_pct = 3;
      end
      "retrain": begin
        // Every flit to the peer is corrupted for a while, so only timer replays follow the
        // first NAK and the count must reach the retrain threshold
        cfg.retrain_count = 6'd4;
        burst_start = 4000;
        burst_end = 9000;
      end
      "retrain_loss": begin
        // A retrain loses every flit both ways for a while. At a count of 1 every NAK asks for
        // one, and the total corruption in the middle must still give more than one.
        cfg.retrain_count = 6'd1;
        retrain_loss = 200;
        to_peer_corrupt_pct = 1;
        burst_start = 4000;
        burst_end = 7000;
      end
      "replay_count": begin
        // NAK bits forced into the peer's headers every few flits on top of corrupted flits, so
        // that rewinds land inside running replays and some restart at their next flit
        to_peer_corrupt_pct = 3;
        cfg.retrain_count = 6'd0;
        for (int at = 600; at < 6000; at += 15 + $urandom_range(60)) begin
          nak_force_at.push_back(longint'(at));
        end
      end
      "nak_isolated": begin
        // NAK bits forced into the peer's headers while nothing is unacknowledged, further
        // apart than the quiet time. A count of 2 would be reached by any two of them.
        cfg.retrain_count = 6'd2;
        tx_target = 60;
        rx_target = 60;
        nak_force_idle = 1;
        count_checked = 1;
        for (int i = 0; i < 10; i++) begin
          nak_force_at.push_back(longint'(3000 + i * 600 + $urandom_range(200)));
        end
        run_until = nak_force_at[$] + 1000;
      end
      "nak_close": begin
        // The same with the NAKs closer together than the quiet time
        cfg.retrain_count = 6'd3;
        tx_target = 60;
        rx_target = 60;
        nak_force_idle = 1;
        count_checked = 1;
        for (int i = 0; i < 10; i++) begin
          nak_force_at.push_back(longint'(3000 + i * 100 + $urandom_range(100)));
        end
        run_until = nak_force_at[$] + 1000;
      end
      "retrain_exact": begin
        // Total corruption towards the peer while the packer is busy. The first NAK and the
        // timer replays must ask for a retrain at exactly the count.
        cfg.retrain_count = 6'd4;
        tx_target = 2000;
        burst_start = 2000;
        burst_end = 12000;
        count_from = burst_start;
        count_checked = 1;
      end
      "restart_outstanding": begin
        // The peer stops acknowledging for longer than many quiet times, with one NAK at the
        // start. Only timer replays follow, further apart than the quiet time.
        cfg.retrain_count = 6'd4;
        tx_target = 1200;
        freeze_start = 2000;
        freeze_end = 12000;
        nak_force_at.push_back(freeze_start + 100);
        count_from = freeze_start;
        count_checked = 1;
      end
      "link_down": begin
        to_peer_corrupt_pct = 2;
        to_dut_corrupt_pct = 2;
        flush_count = 3;
        tx_target = 300;
        rx_target = 300;
      end
      "link_down_data": begin
        // The packer keeps going until the flush, which lands inside a data flit
        to_peer_corrupt_pct = 2;
        to_dut_corrupt_pct = 2;
        flush_count = 4;
        flush_in_data = 1;
        tx_target = 300;
        rx_target = 300;
      end
      "link_down_pcs": begin
        // PCS link-up falls at every flush or just after it, inside the pad
        to_peer_corrupt_pct = 2;
        to_dut_corrupt_pct = 2;
        flush_count = 4;
        flush_in_data = 1;
        pcs_drop = 1;
        tx_target = 300;
        rx_target = 300;
      end
      default: begin
        $error("unknown test %s", test_name);
      end
    endcase
  end

  // ---------------------------------------------------------------------
  // Vectors from zlib
  // ---------------------------------------------------------------------

  line_t        payload_beats[NumVectors*BeatsPerFlit];
  logic  [31:0] payload_crc  [             NumVectors];
  logic  [31:0] header_delta [              SlotWidth];
  logic  [31:0] body_delta   [               BodyBits];
  logic  [31:0] zero_crc     [                      1];

  initial begin
    $readmemh({vector_dir, "/payload.hex"}, payload_beats);
    $readmemh({vector_dir, "/payload_crc.hex"}, payload_crc);
    $readmemh({vector_dir, "/hdr_delta.hex"}, header_delta);
    $readmemh({vector_dir, "/zero_crc.hex"}, zero_crc);
    $readmemh({vector_dir, "/body_delta.hex"}, body_delta);
    for (int i = 0; i < NumVectors * BeatsPerFlit; i++) begin
      if ($isunknown(payload_beats[i])) $fatal(1, "payload vectors missing");
    end
    for (int i = 0; i < NumVectors; i++) begin
      if ($isunknown(payload_crc[i])) $fatal(1, "payload CRCs missing");
    end
    for (int i = 0; i < SlotWidth; i++) begin
      if ($isunknown(header_delta[i])) $fatal(1, "header CRC terms missing");
    end
    if ($isunknown(zero_crc[0])) $fatal(1, "zero CRC missing");
    for (int i = 0; i < BodyBits; i++) begin
      if ($isunknown(body_delta[i])) $fatal(1, "body CRC terms missing");
    end
  end

  function automatic logic [31:0] expected_crc(int unsigned vector, flit_hdr_t hdr);
    logic [31:0] crc;
    crc = (vector == NoVector) ? zero_crc[0] : payload_crc[vector];
    for (int i = 0; i < SlotWidth; i++) begin
      if (hdr[i]) crc ^= header_delta[i];
    end
    return crc;
  endfunction

  function automatic line_t flit_beat(int unsigned vector, flit_hdr_t hdr, int unsigned beat);
    line_t data;
    data = (vector == NoVector) ? '0 : payload_beats[vector*BeatsPerFlit+beat];
    if (beat == 0) data[SlotWidth-1:0] = hdr;
    if (beat == LastBeat) data[AxiDataWidth-1:CrcLow] = expected_crc(vector, hdr);
    return data;
  endfunction

  // zlib CRC of bytes 0 to 251 of any flit
  function automatic logic [31:0] body_crc(line_t beats[BeatsPerFlit]);
    logic [31:0] crc;
    crc = zero_crc[0];
    for (int i = 0; i < BodyBits; i++) begin
      if (beats[i/AxiDataWidth][i%AxiDataWidth]) crc ^= body_delta[i];
    end
    return crc;
  endfunction

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // ---------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------

  logic                               link_active;
  logic                               link_flush;
  logic                               send_init;
  init_fields_t                       init;
  logic                               tx_beat_valid;
  logic                               tx_beat_ready;
  line_t                              tx_beat;
  logic          [BeatIndexWidth-1:0] tx_beat_index;
  credit_cnt_t                        credit_cnt;
  logic                               pcs_tx_valid;
  logic                               pcs_tx_ready;
  line_t                              pcs_tx_data;
  logic                               pcs_tx_sof;
  logic                               pcs_link_up;
  logic                               pcs_rx_valid;
  line_t                              pcs_rx_data;
  logic                               pcs_rx_sof;
  logic                               rx_hdr_valid;
  flit_hdr_t                          rx_hdr;
  logic                               rx_beat_valid;
  line_t                              rx_beat;
  logic          [BeatIndexWidth-1:0] rx_beat_index;
  logic                               retrain;
  retry_status_t                      status;

  tl_retry u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .link_active_i  (link_active),
      .link_flush_i   (link_flush),
      .send_init_i    (send_init),
      .init_i         (init),
      .tx_beat_valid_i(tx_beat_valid),
      .tx_beat_ready_o(tx_beat_ready),
      .tx_beat_i      (tx_beat),
      .tx_beat_index_i(tx_beat_index),
      .credit_cnt_i   (credit_cnt),
      .pcs_tx_valid_o (pcs_tx_valid),
      .pcs_tx_ready_i (pcs_tx_ready),
      .pcs_tx_data_o  (pcs_tx_data),
      .pcs_tx_sof_o   (pcs_tx_sof),
      .pcs_link_up_i  (pcs_link_up),
      .pcs_rx_valid_i (pcs_rx_valid),
      .pcs_rx_data_i  (pcs_rx_data),
      .pcs_rx_sof_i   (pcs_rx_sof),
      .rx_hdr_valid_o (rx_hdr_valid),
      .rx_hdr_o       (rx_hdr),
      .rx_beat_valid_o(rx_beat_valid),
      .rx_beat_o      (rx_beat),
      .rx_beat_index_o(rx_beat_index),
      .retrain_o      (retrain),
      .status_o       (status)
  );

  // ---------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------

  longint       cycle;
  longint       flush_at          [           $];
  longint       quiet_until;
  int unsigned  drain_count;
  longint       last_active_cycle;
  bit           quiet;
  bit           done;

  // Packer
  int unsigned  pk_sent;
  int unsigned  pk_vector_of_seq  [    SeqCount];
  bit           pk_assigned       [    SeqCount];
  int unsigned  prev_vector_of_seq[    SeqCount];
  bit           prev_assigned     [    SeqCount];
  int unsigned  pk_beat;
  int unsigned  pk_vector;
  bit           pk_busy;
  credit_cnt_t  credit_prev;

  // Output of the DUT
  line_t        sink_beats        [BeatsPerFlit];
  int unsigned  sink_count;
  bit           sink_aborted;
  bit           sink_use_prev;
  bit           sink_pad;
  int unsigned  pads_expected;
  int unsigned  pads_seen;
  int unsigned  data_pads_seen;
  int unsigned  pcs_cuts;
  int unsigned  pad_cuts;
  longint       pcs_down_from;
  longint       pcs_down_until;
  seq_t         last_ack;
  longint       last_data_cycle;
  lane_flit_t   to_peer           [           $];

  // Peer
  seq_t         peer_expect;
  bit           peer_episode;
  bit           peer_nak_pending;
  int unsigned  peer_delivered;
  seq_t         peer_tx_next;
  seq_t         peer_acked;
  seq_t         peer_replay;
  int unsigned  peer_timer;
  int unsigned  peer_sent;
  int unsigned  peer_vector_of_seq[    SeqCount];
  credit_cnt_t  peer_credits;
  lane_flit_t   to_dut            [           $];
  fate_e        last_fate;

  // Serializer onto pcs_rx
  lane_flit_t   ser_flit;
  bit           ser_busy;
  int unsigned  ser_beat;

  // What the DUT receiver must do, from the flits in the order it gets them
  seq_t         shadow_expect;
  bit           shadow_episode;
  int unsigned  exp_naks;
  int unsigned  exp_crc_errors;
  int unsigned  exp_naks_received;
  flit_hdr_t    exp_hdrs          [           $];
  expect_flit_t exp_deliver       [           $];

  // Receiver outputs
  line_t        out_beats         [BeatsPerFlit];
  int unsigned  dut_delivered;

  // Counts
  int unsigned  naks_seen;
  int unsigned  nak_sent_evts;
  int unsigned  nak_received_evts;
  int unsigned  crc_error_evts;
  int unsigned  replay_evts;
  int unsigned  timeout_evts;
  int unsigned  retrains;
  int unsigned  retrains_outside;
  int unsigned  flushes_done;
  int unsigned  data_flits_out;
  int unsigned  single_corruptions;
  longint       lose_until;
  int unsigned  forced_naks;
  int unsigned  counted_events;
  int unsigned  retrain_events[$];
  seq_t         frozen_ack;

  // Replays as the wire shows them: a replayed data flit that does not follow the data flit
  // sent before it
  seq_t         wire_next_new;
  seq_t         wire_last_seq;
  bit           wire_last_replayed;
  int unsigned  wire_replays;

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // ---------------------------------------------------------------------
  // Session start and link down
  // ---------------------------------------------------------------------

  task automatic new_session();
    prev_vector_of_seq = pk_vector_of_seq;
    prev_assigned = pk_assigned;
    pk_sent = 0;
    pk_busy = 0;
    pk_beat = 0;
    for (int i = 0; i < SeqCount; i++) pk_assigned[i] = 0;
    last_ack = '0;
    peer_expect = '0;
    peer_episode = 0;
    peer_nak_pending = 0;
    peer_delivered = 0;
    peer_tx_next = '0;
    peer_acked = '0;
    peer_replay = '0;
    peer_timer = 0;
    peer_sent = 0;
    shadow_expect = '0;
    shadow_episode = 0;
    dut_delivered = 0;
    exp_deliver.delete();
    wire_next_new = '0;
    wire_last_replayed = 0;
  endtask

  // ---------------------------------------------------------------------
  // DUT transmit side: packer model and PCS sink
  // ---------------------------------------------------------------------

  task automatic check_tx_flit();
    flit_hdr_t   hdr;
    int unsigned vector;
    line_t       expect_beat;
    seq_t        ack_limit;
    lane_flit_t  item;
    bit          in_burst;

    hdr = flit_hdr_t'(sink_beats[0][SlotWidth-1:0]);
    vector = NoVector;
    if (hdr.reserved != '0) fail("reserved header bits set");

    unique case (hdr.kind)
      FlitData: begin
        if (cycle - last_active_cycle > 8) fail("data flit while the link is down");
        // A flit whose last beat left after the flush belongs to the old session
        if (sink_use_prev ? !prev_assigned[hdr.seq] : !pk_assigned[hdr.seq]) begin
          fail($sformatf("data flit with sequence %0d, which the packer never gave", hdr.seq));
          return;
        end
        vector = sink_use_prev ? prev_vector_of_seq[hdr.seq] : pk_vector_of_seq[hdr.seq];
        data_flits_out++;
        last_data_cycle = cycle;
        if (hdr.seq == wire_next_new) begin
          wire_next_new++;
          wire_last_replayed = 0;
        end else begin
          if (!wire_last_replayed || hdr.seq != seq_t'(wire_last_seq + 1'b1)) wire_replays++;
          wire_last_replayed = 1;
        end
        wire_last_seq = hdr.seq;
      end
      FlitCtrl: begin
        if (cycle - last_active_cycle > 8) fail("control flit while the link is down");
        if (hdr.init != '0) fail("init fields in a control flit");
      end
      FlitInit: begin
        if (hdr.init.node != init.node || hdr.init.max_width != init.max_width ||
            hdr.init.credits != init.credits)
          fail("init fields differ from init_i");
      end
      default: begin
        fail("flit with an empty kind");
        return;
      end
    endcase
    if (hdr.kind != FlitData && hdr.seq != '0) fail("sequence number in a non-data flit");
    if (hdr.credits != credit_cnt && hdr.credits != credit_prev)
      fail("header credits are not the current returns");

    // Every beat must equal the payload with this header and the CRC that zlib gives
    for (int beat = 0; beat < BeatsPerFlit; beat++) begin
      expect_beat = flit_beat(vector, hdr, beat);
      if (sink_beats[beat] != expect_beat) begin
        if (beat == LastBeat && sink_beats[beat][CrcLow-1:0] == expect_beat[CrcLow-1:0])
          fail($sformatf(
               "CRC %08x, zlib gives %08x",
               sink_beats[beat][AxiDataWidth-1:CrcLow],
               expect_beat[AxiDataWidth-1:CrcLow]
               ));
        else fail($sformatf("beat %0d of a flit differs from what was sent", beat));
      end
    end
    if (sink_beats[LastBeat][CrcLow-1:ZeroLow] != '0) fail("bytes 240 to 251 not zero");

    // The ack never passes what the receiver has delivered, and never goes back
    if (link_active) begin
      ack_limit = seq_t'(dut_delivered + 1);
      if (seq_t'(hdr.ack - last_ack) > seq_t'(ack_limit - last_ack))
        fail($sformatf("ack %0d outside %0d..%0d", hdr.ack, last_ack, ack_limit));
      else last_ack = hdr.ack;
    end
    if (hdr.nak) naks_seen++;

    // Onto the lane
    in_burst = cycle >= burst_start && cycle < burst_end;
    if (cycle < lose_until) return;
    if (!in_burst && chance(to_peer_drop_pct)) return;
    item.hdr = hdr;
    item.vector = vector;
    item.fate = (in_burst || chance(to_peer_corrupt_pct)) ? FateCorrupt : FateGood;
    if (!in_burst && item.fate == FateCorrupt) single_corruptions++;
    item.bit_index = 0;
    item.due = cycle + lane_delay;
    to_peer.push_back(item);
  endtask

  task automatic step_sink();
    // With the PCS always ready, a flit must leave in four consecutive cycles, replays included
    if (ready_pct == 100 && link_active && !link_flush && !pcs_tx_valid && sink_count != 0 &&
        !sink_aborted) begin
      fail("gap inside a flit with the PCS always ready");
    end
    // Flits stay whole across a link down, so a sof comes exactly every four beats
    if (pcs_tx_valid && pcs_tx_ready) begin
      if (pcs_tx_sof) begin
        if (sink_count != 0) fail("sof in the middle of a flit");
        sink_count = 0;
        sink_aborted = 0;
        sink_use_prev = 0;
      end else if (sink_count == 0) begin
        fail("flit without sof");
      end
      sink_beats[sink_count] = pcs_tx_data;
      sink_count++;
      if (sink_count == BeatsPerFlit) begin
        sink_count = 0;
        if (sink_pad) check_pad_flit();
        else check_tx_flit();
      end
    end
  endtask

  // The flit cut by a flush is padded to its end and carries the inverted CRC of what was
  // sent, so the peer drops it even when it has not gone down yet
  task automatic check_pad_flit();
    logic [31:0] good_crc;
    flit_hdr_t header;

    sink_pad = 0;
    pads_seen++;
    header = flit_hdr_t'(sink_beats[0][SlotWidth-1:0]);
    if (header.kind == FlitData) data_pads_seen++;
    good_crc = body_crc(sink_beats);
    if (sink_beats[LastBeat][AxiDataWidth-1:CrcLow] != ~good_crc)
      fail($sformatf(
           "padded flit carries CRC %08x, expected the inverse of %08x",
           sink_beats[LastBeat][AxiDataWidth-1:CrcLow],
           good_crc
           ));
  endtask

  task automatic step_packer();
    if (tx_beat_valid && tx_beat_ready) begin
      pk_beat++;
      if (pk_beat == BeatsPerFlit) begin
        pk_beat = 0;
        pk_busy = 0;
      end
    end
    // The packer drops its beats at a flush
    if (link_flush) begin
      tx_beat_valid <= 1'b0;
      return;
    end
    if (tx_beat_valid && !tx_beat_ready) return;
    tx_beat_valid <= 1'b0;
    if (!link_active || link_flush || (quiet && !flush_in_data)) return;
    if (!pk_busy && pk_sent < tx_target) begin
      pk_busy = 1;
      pk_beat = 0;
      pk_vector = $urandom_range(NumVectors - 1);
      pk_vector_of_seq[seq_t'(pk_sent)] = pk_vector;
      pk_assigned[seq_t'(pk_sent)] = 1;
      pk_sent++;
    end
    if (pk_busy && chance(beat_pct)) begin
      tx_beat_valid <= 1'b1;
      tx_beat_index <= BeatIndexWidth'(pk_beat);
      tx_beat <= (pk_beat == 0) ? '0 : payload_beats[pk_vector*BeatsPerFlit+pk_beat];
      if (pk_beat == 0) begin
        line_t first;
        first = payload_beats[pk_vector*BeatsPerFlit];
        first[SlotWidth-1:0] = '0;
        tx_beat <= first;
      end
      if (pk_beat == LastBeat) begin
        line_t last;
        last = payload_beats[pk_vector*BeatsPerFlit+LastBeat];
        last[AxiDataWidth-1:ZeroLow] = '0;
        tx_beat <= last;
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Peer
  // ---------------------------------------------------------------------

  task automatic peer_receive();
    lane_flit_t item;
    seq_t outstanding;
    seq_t step;
    seq_t ahead;

    if (to_peer.size() == 0 || to_peer[0].due > cycle) return;
    item = to_peer.pop_front();
    if (quiet) return;

    if (item.fate != FateGood) begin
      if (!peer_episode) begin
        peer_episode = 1;
        peer_nak_pending = 1;
      end
      return;
    end

    // Ack and NAK
    outstanding = peer_tx_next - peer_acked;
    step = item.hdr.ack - peer_acked;
    if (step > outstanding) begin
      fail($sformatf(
           "DUT ack %0d outside the window %0d..%0d", item.hdr.ack, peer_acked, peer_tx_next));
    end else if (step != 0) begin
      peer_acked = item.hdr.ack;
      peer_timer = 0;
    end
    if (item.hdr.nak) peer_replay = peer_acked;

    if (item.hdr.kind == FlitData) begin
      ahead = item.hdr.seq - peer_expect;
      if (ahead == 0) begin
        peer_expect++;
        peer_delivered++;
        peer_episode = 0;
      end else if (ahead < SeqCount / 2 && !peer_episode) begin
        peer_episode = 1;
        peer_nak_pending = 1;
      end
    end
  endtask

  task automatic shadow_receive(lane_flit_t item);
    seq_t ahead;
    if (item.fate != FateGood) begin
      exp_crc_errors++;
      if (link_active && !shadow_episode) begin
        shadow_episode = 1;
        exp_naks++;
      end
      return;
    end
    exp_hdrs.push_back(item.hdr);
    if (!link_active) return;
    if (item.hdr.nak) exp_naks_received++;
    if (item.hdr.kind == FlitData) begin
      ahead = item.hdr.seq - shadow_expect;
      if (ahead == 0) begin
        shadow_expect++;
        shadow_episode = 0;
        exp_deliver.push_back('{item.hdr, item.vector});
      end else if (ahead < SeqCount / 2 && !shadow_episode) begin
        shadow_episode = 1;
        exp_naks++;
      end
    end
  endtask

  task automatic peer_send();
    lane_flit_t item;
    seq_t outstanding;
    bit in_quiet_gap;

    // Timer replay
    outstanding = peer_tx_next - peer_acked;
    if (outstanding != 0 && peer_replay == peer_tx_next) begin
      peer_timer++;
      if (peer_timer >= peer_timeout) begin
        peer_timer  = 0;
        peer_replay = peer_acked;
      end
    end else begin
      peer_timer = 0;
    end

    if (to_dut.size() > 1 || (quiet && quiet_until == 0) || done) return;
    in_quiet_gap = quiet || !link_active;

    item.hdr = '0;
    item.vector = NoVector;
    item.hdr.ack = in_quiet_gap ? '0 : peer_expect;
    if (cycle >= freeze_start && cycle < freeze_end) item.hdr.ack = frozen_ack;
    item.hdr.credits = peer_credits;
    item.hdr.nak = !in_quiet_gap && peer_nak_pending;
    peer_nak_pending = peer_nak_pending && in_quiet_gap;

    // A forced NAK in the idle tests must find every DUT flit delivered and acknowledged
    if (!in_quiet_gap && nak_force_at.size() != 0 && cycle >= nak_force_at[0]) begin
      void'(nak_force_at.pop_front());
      item.hdr.nak = 1'b1;
      forced_naks++;
      if (nak_force_idle && !(pk_sent == tx_target && peer_delivered == tx_target &&
                              cycle - last_data_cycle > 3 * lane_delay + 20))
        fail("NAK forced while DUT flits were still unacknowledged");
    end
    if (!in_quiet_gap && peer_replay != peer_tx_next) begin
      item.hdr.kind = FlitData;
      item.hdr.seq  = peer_replay;
      item.vector   = peer_vector_of_seq[peer_replay];
      peer_replay++;
    end else if (!in_quiet_gap && peer_sent < rx_target && outstanding < ReplayFlits && chance(
            80
        )) begin
      item.hdr.kind = FlitData;
      item.hdr.seq = peer_tx_next;
      item.vector = $urandom_range(NumVectors - 1);
      peer_vector_of_seq[peer_tx_next] = item.vector;
      peer_tx_next++;
      peer_replay = peer_tx_next;
      peer_sent++;
    end else if (in_quiet_gap || chance(10)) begin
      item.hdr.kind = FlitInit;
      item.hdr.init.node = node_t'($urandom());
      item.hdr.init.max_width = link_width_e'($urandom_range(2));
      item.hdr.init.seen = !in_quiet_gap;
      item.hdr.init.credits = credit_cnt_t'({$urandom(), $urandom()});
    end else begin
      item.hdr.kind = FlitCtrl;
    end
    if (chance(20)) peer_credits.req_hdr++;

    // Errors only while the link is up, where the shadow knows what the receiver does with
    // them. A cut flit is never followed by another, so two cuts cannot merge into one.
    item.fate = FateGood;
    if (cycle < lose_until) return;
    if (!in_quiet_gap) begin
      if (chance(to_dut_drop_pct)) return;
      if (chance(to_dut_corrupt_pct)) item.fate = FateCorrupt;
      else if (last_fate == FateGood && chance(to_dut_cut_pct))
        item.fate = chance(50) ? FateCut : FateHeadless;
    end
    last_fate = item.fate;
    item.bit_index = $urandom_range(BeatsPerFlit * AxiDataWidth - 1);
    item.due = cycle + lane_delay;
    to_dut.push_back(item);
    shadow_receive(item);
  endtask

  // Beats onto pcs_rx. A cut flit stops after two beats and a headless one loses its first
  // beat, so its other beats arrive without sof.
  task automatic step_serializer();
    line_t data;
    pcs_rx_valid <= 1'b0;
    pcs_rx_sof   <= 1'b0;
    if (!ser_busy) begin
      if (to_dut.size() == 0 || to_dut[0].due > cycle) return;
      ser_flit = to_dut.pop_front();
      ser_busy = 1;
      ser_beat = (ser_flit.fate == FateHeadless) ? 1 : 0;
    end
    if (chance(gap_pct)) return;
    data = flit_beat(ser_flit.vector, ser_flit.hdr, ser_beat);
    if (ser_flit.fate == FateCorrupt && ser_flit.bit_index / AxiDataWidth == ser_beat)
      data[ser_flit.bit_index%AxiDataWidth] = !data[ser_flit.bit_index%AxiDataWidth];
    pcs_rx_valid <= 1'b1;
    pcs_rx_sof   <= ser_beat == 0;
    pcs_rx_data  <= data;
    ser_beat++;
    if (ser_beat == BeatsPerFlit || (ser_flit.fate == FateCut && ser_beat == 2)) ser_busy = 0;
  endtask

  // ---------------------------------------------------------------------
  // DUT receive side
  // ---------------------------------------------------------------------

  task automatic step_outputs();
    expect_flit_t expect_flit;
    flit_hdr_t hdr;
    if (rx_hdr_valid) begin
      if (exp_hdrs.size() == 0) fail("header out with no good flit sent");
      else begin
        hdr = exp_hdrs.pop_front();
        if (rx_hdr != hdr) fail("received header differs from the one sent");
      end
    end
    if (rx_beat_valid) begin
      out_beats[rx_beat_index] = rx_beat;
      if (rx_beat_index == BeatIndexWidth'(LastBeat)) begin
        if (exp_deliver.size() == 0) fail("flit delivered that should not be");
        else begin
          expect_flit = exp_deliver.pop_front();
          for (int beat = 0; beat < BeatsPerFlit; beat++) begin
            if (out_beats[beat] != flit_beat(expect_flit.vector, expect_flit.hdr, beat))
              fail($sformatf("delivered flit %0d differs in beat %0d", dut_delivered, beat));
          end
        end
        dut_delivered++;
      end
    end
    if (status.nak_sent_evt) nak_sent_evts++;
    if (status.nak_received_evt) nak_received_evts++;
    if (status.crc_error_evt) crc_error_evts++;
    if (status.replay_evt) replay_evts++;
    if (status.timeout_evt) timeout_evts++;
    if (cycle >= count_from) begin
      counted_events += int'(status.nak_received_evt) + int'(status.timeout_evt);
    end
    if (retrain) begin
      retrains++;
      if (cycle >= count_from) retrain_events.push_back(counted_events);
      if (cycle < burst_start || cycle > burst_end + 4 * cfg.replay_timeout) retrains_outside++;
      if (retrain_loss != 0 && cycle >= lose_until) lose_until = cycle + longint'(retrain_loss);
    end
  endtask

  // ---------------------------------------------------------------------
  // Main loop
  // ---------------------------------------------------------------------


  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (link_active) last_active_cycle = cycle;
      step_sink();
      step_packer();
      peer_receive();
      peer_send();
      step_serializer();
      step_outputs();

      pcs_tx_ready <= chance(ready_pct);
      if (cycle == freeze_start) frozen_ack = peer_expect;
      if (cycle % 64 == 0) begin
        credit_prev = credit_cnt;
        credit_cnt.rsp_hdr  <= credit_cnt.rsp_hdr + credit_t'($urandom_range(3));
        credit_cnt.req_data <= credit_cnt.req_data + credit_t'($urandom_range(3));
      end else if (cycle % 64 == 32) begin
        credit_prev = credit_cnt;
      end

      // Bring-up: init flits, then active with inits in idle slots, then plain control flits
      link_flush <= 1'b0;
      if (cycle == 300) link_active <= 1'b1;
      if (cycle == 300) init.seen <= 1'b1;
      if (cycle == 600) send_init <= 1'b0;

      // Link down: stop sending, let the lane to the DUT drain, then flush and keep quiet for
      // longer than the lane delay, as the quiet time does
      if (flush_at.size() != 0 && cycle >= flush_at[0] && !quiet) begin
        quiet = 1;
        quiet_until = 0;
        drain_count = 0;
      end
      drain_count = (quiet && to_dut.size() == 0 && !ser_busy) ? drain_count + 1 : 0;
      // Half of the flushes wait for a flit in progress on pcs_tx, and with flush_in_data all
      // of them wait for a packer flit in progress
      if (quiet && quiet_until == 0 && drain_count > 16 && (drain_count > 400 ||
          (flush_in_data ? pk_busy && pk_beat != 0 && !(pk_beat == LastBeat && tx_beat_valid) :
           flushes_done % 2 == 1 || sink_count == 1))) begin
        void'(flush_at.pop_front());
        link_flush  <= 1'b1;
        link_active <= 1'b0;
        send_init   <= 1'b1;
        init.seen   <= 1'b0;
        flushes_done++;
        quiet_until = cycle + 3 * lane_delay + 50;
        new_session();
        sink_use_prev = 1;
        if (pcs_drop) begin
          pcs_down_from  = cycle + ((flushes_done % 2 == 1) ? 1 : 3);
          pcs_down_until = pcs_down_from + 30;
        end
      end
      if (quiet && quiet_until != 0 && cycle >= quiet_until) begin
        quiet = 0;
        link_active <= 1'b1;
        init.seen   <= 1'b1;
        send_init   <= 1'b0;
        sink_aborted = 1;
      end
      // Without PCS link-up and with the link down the flit in progress is dropped, and the
      // next beat must start a flit
      if (!pcs_link_up && !link_active) begin
        if (sink_count != 0 || sink_pad) pcs_cuts++;
        sink_count = 0;
        if (sink_pad) begin
          sink_pad = 0;
          pads_expected--;
          pad_cuts++;
        end
      end

      // Beats loaded before the flush, sent or still in the output register
      if (link_flush) begin
        sink_aborted = 1;
        if (pcs_link_up &&
            (sink_count + int'(pcs_tx_valid && !pcs_tx_ready)) % BeatsPerFlit != 0) begin
          sink_pad = 1;
          pads_expected++;
        end
      end

      // The PCS takes nothing while link-up is low
      if (cycle + 1 >= pcs_down_from && cycle + 1 < pcs_down_until) begin
        pcs_link_up  <= 1'b0;
        pcs_tx_ready <= 1'b0;
      end else begin
        pcs_link_up <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------

  initial begin
    errors = 0;
    cycle = 0;
    last_active_cycle = -100;
    quiet = 0;
    done = 0;
    sink_count = 0;
    sink_aborted = 0;
    sink_use_prev = 0;
    sink_pad = 0;
    pads_expected = 0;
    pads_seen = 0;
    data_pads_seen = 0;
    pcs_cuts = 0;
    pad_cuts = 0;
    pcs_down_from = 0;
    pcs_down_until = 0;
    ser_busy = 0;
    last_fate = FateGood;
    quiet_until = 0;
    exp_naks = 0;
    exp_crc_errors = 0;
    exp_naks_received = 0;
    naks_seen = 0;
    nak_sent_evts = 0;
    nak_received_evts = 0;
    crc_error_evts = 0;
    replay_evts = 0;
    timeout_evts = 0;
    retrains = 0;
    retrains_outside = 0;
    flushes_done = 0;
    data_flits_out = 0;
    single_corruptions = 0;
    lose_until = 0;
    last_data_cycle = 0;
    forced_naks = 0;
    counted_events = 0;
    frozen_ack = '0;
    wire_next_new = '0;
    wire_last_seq = '0;
    wire_last_replayed = 0;
    wire_replays = 0;
    peer_credits = '0;
    credit_prev = '0;
    new_session();

    rst_n = 1'b0;
    link_active = 1'b0;
    link_flush = 1'b0;
    send_init = 1'b1;
    init = '0;
    tx_beat_valid = 1'b0;
    tx_beat = '0;
    tx_beat_index = '0;
    credit_cnt = '0;
    pcs_tx_ready = 1'b0;
    pcs_link_up = 1'b1;
    pcs_rx_valid = 1'b0;
    pcs_rx_data = '0;
    pcs_rx_sof = 1'b0;
    #1;
    init.node = cfg.node_id;
    init.max_width = cfg.max_width;
    init.credits = credit_cnt_t'({$urandom(), $urandom()});
    for (int i = 0; i < int'(flush_count); i++) begin
      flush_at.push_back(longint'(1500 + i * 2500 + $urandom_range(800)));
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Run until both directions have delivered everything, then idle for several replay
    // timeouts: a flit still unacknowledged would show up as a timer replay
    while (cycle < max_cycles &&
           !(flush_at.size() == 0 && !quiet && pk_sent == tx_target &&
             peer_delivered == tx_target && peer_sent == rx_target &&
             exp_deliver.size() == 0 && shadow_expect == seq_t'(rx_target) &&
             cycle > burst_end && cycle > freeze_end && cycle > run_until &&
             nak_force_at.size() == 0)) begin
      @(posedge clk);
    end
    if (cycle >= max_cycles) fail("traffic did not complete");
    repeat (4 * cfg.replay_timeout) @(posedge clk);
    if (cycle - last_data_cycle < 2 * cfg.replay_timeout)
      fail("data flits still sent after everything was acknowledged");

    // Stop the peer and let the lane drain, so every header sent has come out
    done = 1;
    repeat (2 * lane_delay + 40) @(posedge clk);

    // Counts against the model
    if (naks_seen != exp_naks)
      fail($sformatf("%0d NAKs sent, the error episodes need %0d", naks_seen, exp_naks));
    if (nak_sent_evts != naks_seen) fail("NAK-sent events differ from NAKs on the wire");
    if (crc_error_evts != exp_crc_errors)
      fail($sformatf("%0d CRC error events for %0d bad flits", crc_error_evts, exp_crc_errors));
    if (nak_received_evts != exp_naks_received)
      fail($sformatf("%0d NAK-received events for %0d NAKs", nak_received_evts, exp_naks_received));
    if (exp_hdrs.size() != 0) fail($sformatf("%0d good headers never came out", exp_hdrs.size()));
    if (flushes_done != flush_count) fail("not every link down was run");
    if (pads_seen != pads_expected)
      fail($sformatf("%0d flits cut by a flush, %0d padded", pads_expected, pads_seen));
    if (flush_count != 0 && !pcs_drop && pads_seen == 0)
      fail("no link down in the middle of a flit");
    if (flush_in_data && !pcs_drop && data_pads_seen == 0)
      fail("no link down in the middle of a data flit");
    if (pcs_drop && pcs_cuts == 0) fail("no flit dropped at a PCS link down");
    if (pcs_drop && pad_cuts == 0) fail("no padded flit dropped at a PCS link down");
    if (test_name == "retrain" && retrains_outside != 0)
      fail("retrain requested outside the error burst");
    if (test_name == "retrain" && retrains == 0) fail("no retrain during total corruption");
    if (test_name == "retrain" && timeout_evts < int'(cfg.retrain_count) - 1)
      fail("too few replay timeouts during total corruption");
    if (test_name == "retrain_loss" && retrains - retrains_outside < 2)
      fail($sformatf("%0d retrains during total corruption at a count of 1",
                     retrains - retrains_outside));
    if (test_name == "retrain_loss" && retrains_outside > single_corruptions)
      fail($sformatf("%0d retrains outside the burst for %0d corrupted flits", retrains_outside,
                     single_corruptions));
    if ((to_peer_corrupt_pct != 0 || burst_end != 0) && replay_evts == 0)
      fail("errors but no replay");
    if (flush_count == 0 && replay_evts != wire_replays)
      fail($sformatf("%0d replay events for %0d replays on the wire", replay_evts, wire_replays));
    if (forced_naks != 0) $display("%0d NAKs forced", forced_naks);

    // Retrains at the count of NAKs and expiries in a row. After each request the next event is
    // left out, so the k-th retrain comes with count + (k - 1) * (count + 1) events.
    if (count_checked) begin
      int unsigned count;
      count = int'(cfg.retrain_count);
      foreach (retrain_events[k]) begin
        if (retrain_events[k] != count + k * (count + 1))
          fail($sformatf("retrain %0d came with %0d NAKs and expiries counted, expected %0d",
                         k + 1, retrain_events[k], count + k * (count + 1)));
      end
      if (test_name == "nak_isolated" && retrains != 0)
        fail($sformatf("%0d retrains for NAKs further apart than the quiet time", retrains));
      if (test_name != "nak_isolated" && retrain_events.size() < 2)
        fail($sformatf("%0d retrains, expected at least two", retrain_events.size()));
      if (nak_force_idle && counted_events != 10)
        fail($sformatf("%0d NAKs received for 10 forced", counted_events));
      if (test_name == "nak_close" && retrain_events.size() != 2)
        fail($sformatf("%0d retrains for 10 NAKs at a count of 3", retrain_events.size()));
    end

    $display(
        "retry %s: %0d and %0d flits, %0d DUT data flits sent, %0d NAKs, %0d CRC errors, %0d replays, %0d timeouts, %0d retrains, %0d link downs",
        test_name, tx_target, rx_target, data_flits_out, naks_seen, crc_error_evts, replay_evts,
        timeout_evts, retrains, flushes_done);
    if (retrain_loss != 0)
      $display("%0d flits corrupted outside the burst, %0d retrains outside it", single_corruptions,
               retrains_outside);
    if (count_checked)
      $display("%0d NAKs and expiries counted, retrains at %p", counted_events, retrain_events);
    $display("%0d link downs in the middle of a flit, %0d of them in a data flit", pads_seen,
             data_pads_seen);
    $display("%0d flits dropped at a PCS link down, %0d of them padded", pcs_cuts, pad_cuts);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
