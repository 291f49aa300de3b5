// Reference model of per-peer congestion control
package tl_tb_peer_pkg;
  import tl_pkg::*;
  import tl_tb_pkg::*;

  localparam int unsigned EpochCycles = NumPeers;
  localparam int unsigned AgeMax = 1023;
  localparam int unsigned LevelCapBytes = 4096;
  localparam int unsigned OvershootGrants = 4;
  localparam int unsigned TagSpaces = 2;
  // Cycles from a flit's last beat at the far end of the lanes to the mark input of the
  // requester's congestion controller
  localparam int unsigned MarkLatency = 10;

  // Link bytes per cycle with eight fraction bits, by width code
  localparam int unsigned PeerLinkBytes[3] = '{3555, 7111, 14222};

  // ---------------------------------------------------------------------
  // Observations of the switch stages
  // ---------------------------------------------------------------------

  // Requests are counted per requester as they leave it, responses as the
  // far target sends them. A response finds its peer through the tag of its
  // request, in the read or the write tag space.
  longint unsigned peer_bytes[NumInst][NumPeers];
  longint unsigned peer_requests[NumInst][NumPeers];
  longint unsigned peer_responses[NumInst][NumPeers];
  longint unsigned peer_marks[NumInst][NumPeers];
  int unsigned peer_largest_request[NumInst];
  peer_t tag_peer[NumInst][TagSpaces][NumReadTags];
  longint unsigned response_arrival[NumInst] = '{default: 0};

  function automatic int unsigned request_cost(req_hdr_t request);
    int unsigned outbound = 1 << request.size;
    if (request.op != MsgAtomic) return int'(request.bytes_m1) + 1;
    if (!atomic_returns_data(request.atop)) return outbound;
    return outbound + atomic_operand_bytes(request.atop, request.size);
  endfunction

  function automatic int unsigned tag_space(msg_op_e op);
    return op inside {MsgRead, MsgReadRsp} ? 0 : 1;
  endfunction

  // ---------------------------------------------------------------------
  // Rates and buckets of one requester
  // ---------------------------------------------------------------------

  typedef struct {
    longint unsigned epoch;
    int unsigned     rate;
  } rate_change_t;

  class tl_peer_model;
    int unsigned shift = 1;
    int unsigned window_epochs = 4;
    int unsigned period_epochs = 16;
    int unsigned step = 16;
    int unsigned min_rate = 64;

    // Link width from an epoch on. A change reaches every bucket within one
    // epoch, so the new width counts from the epoch after the change.
    link_width_e width = WidthX4;
    longint unsigned width_epoch[$];
    link_width_e width_from[$];

    // Epoch k starts at cycle origin + k * EpochCycles. The test aligns the
    // origin with the sweep, to within the time a register read takes.
    longint unsigned origin;
    longint unsigned epoch;
    bit running;

    int unsigned rate[NumPeers];
    int unsigned cut_age[NumPeers];
    int unsigned quiet_age[NumPeers];
    bit marked[NumPeers];
    int unsigned cuts[NumPeers];
    int unsigned raises[NumPeers];
    longint unsigned last_mark_epoch[NumPeers];
    rate_change_t history[NumPeers][$];

    function new();
      for (int peer = 0; peer < NumPeers; peer++) begin
        rate[peer] = RateOne;
        cut_age[peer] = AgeMax;
        quiet_age[peer] = AgeMax;
      end
    endfunction

    static function int unsigned epochs_of(int unsigned cycles);
      int unsigned epochs = (cycles + EpochCycles - 1) / EpochCycles;
      return epochs > AgeMax ? AgeMax : epochs;
    endfunction

    // From CC_CTRL, CC_TIMING and CC_STEP
    function automatic void configure(int unsigned shift_value, int unsigned window_cycles,
                                      int unsigned period_cycles, int unsigned step_value,
                                      int unsigned min_rate_value);
      shift = shift_value;
      window_epochs = epochs_of(window_cycles);
      period_epochs = epochs_of(period_cycles);
      step = step_value;
      min_rate = min_rate_value;
    endfunction

    // Entering per-peer mode: every peer at full rate, and the first epoch
    // only writes the entries
    function automatic void start(longint unsigned now);
      origin = now;
      epoch = 0;
      running = 1;
      pending_due.delete();
      pending_peer.delete();
      for (int peer = 0; peer < NumPeers; peer++) begin
        rate[peer] = RateOne;
        cut_age[peer] = AgeMax;
        quiet_age[peer] = AgeMax;
        marked[peer] = 0;
        history[peer].delete();
        history[peer].push_back('{0, RateOne});
      end
    endfunction

    function automatic void set_width(link_width_e value, longint unsigned now);
      width_epoch.push_back(epoch_of(now) + 1);
      width_from.push_back(value);
    endfunction

    function automatic link_width_e width_in_epoch(longint unsigned at_epoch);
      link_width_e value = width;
      for (int i = 0; i < width_epoch.size(); i++) if (width_epoch[i] <= at_epoch) value = width_from[i];
      return value;
    endfunction

    // Marks wait in arrival order for the cycle they reach the requester
    longint unsigned pending_due[$];
    peer_t pending_peer[$];

    function automatic void mark(peer_t peer, longint unsigned due);
      if (!running) return;
      pending_due.push_back(due);
      pending_peer.push_back(peer);
    endfunction

    function automatic void take_marks(longint unsigned limit);
      while (pending_due.size() != 0 && pending_due[0] < limit) begin
        if (epoch != 0 && pending_due[0] >= origin) marked[pending_peer[0]] = 1;
        void'(pending_due.pop_front());
        void'(pending_peer.pop_front());
      end
    endfunction

    // One visit of every peer
    function automatic void visit_all();
      for (int peer = 0; peer < NumPeers; peer++) begin
        int unsigned old_rate = rate[peer];
        if (epoch == 0) begin
          marked[peer] = 0;
          continue;
        end
        if (cut_age[peer] < AgeMax) cut_age[peer]++;
        if (quiet_age[peer] < AgeMax) quiet_age[peer]++;
        if (marked[peer]) begin
          last_mark_epoch[peer] = epoch;
          quiet_age[peer] = 0;
          if (cut_age[peer] >= window_epochs) begin
            rate[peer] = rate[peer] - (rate[peer] >> shift);
            if (rate[peer] < min_rate) rate[peer] = min_rate;
            cut_age[peer] = 0;
            cuts[peer]++;
          end
        end else if (quiet_age[peer] >= period_epochs && rate[peer] < RateOne) begin
          rate[peer] = rate[peer] + step > RateOne ? RateOne : rate[peer] + step;
          quiet_age[peer] = 0;
          raises[peer]++;
        end
        marked[peer] = 0;
        if (rate[peer] != old_rate) history[peer].push_back('{epoch + 1, rate[peer]});
      end
      epoch++;
    endfunction

    // Called once a cycle, after the marks of the cycle
    function automatic void advance(longint unsigned now);
      if (!running) return;
      while (now >= origin + (epoch + 1) * EpochCycles) begin
        take_marks(origin + (epoch + 1) * EpochCycles);
        visit_all();
      end
      take_marks(now + 1);
    endfunction

    function automatic longint unsigned epoch_of(longint unsigned when);
      return when < origin ? 0 : (when - origin) / EpochCycles;
    endfunction

    function automatic int unsigned rate_in_epoch(peer_t peer, longint unsigned at_epoch);
      int unsigned value = RateOne;
      for (int i = 0; i < history[peer].size(); i++)
        if (history[peer][i].epoch <= at_epoch) value = history[peer][i].rate;
      return value;
    endfunction

    function automatic int unsigned rate_at(peer_t peer, longint unsigned when);
      return rate_in_epoch(peer, epoch_of(when));
    endfunction

    function automatic string describe(peer_t peer);
      string text = $sformatf("peer %0d epoch %0d last mark in epoch %0d, rates", peer, epoch,
                              last_mark_epoch[peer]);
      int first = history[peer].size() > 8 ? history[peer].size() - 8 : 0;
      for (int i = first; i < history[peer].size(); i++)
        text = {text, $sformatf(" %0d from %0d", history[peer][i].rate, history[peer][i].epoch)};
      return text;
    endfunction

    // A read-back matches when it is a rate the model held within slack
    // epochs of the read
    function automatic bit rate_near(peer_t peer, longint unsigned when, int unsigned value,
                                     int unsigned slack);
      longint unsigned at_epoch = epoch_of(when);
      longint unsigned first = at_epoch > slack ? at_epoch - slack : 0;
      for (longint unsigned e = first; e <= at_epoch + slack; e++)
        if (rate_in_epoch(peer, e) == value) return 1;
      return 0;
    endfunction

    // Bytes a bucket fills in one epoch at a rate
    function automatic real epoch_fill(int unsigned value, longint unsigned at_epoch);
      return real'(value) / real'(RateOne) *
          real'(PeerLinkBytes[int'(width_in_epoch(at_epoch))]) / 256.0 * real'(EpochCycles);
    endfunction

    // Bytes that a limited peer may be granted from cycle first to cycle
    // last. A peer at full rate has no bucket and no bound.
    function automatic real bytes_allowed(peer_t peer, longint unsigned first, longint unsigned last,
                                          int unsigned largest_request);
      real bytes = LevelCapBytes + OvershootGrants * largest_request;
      for (longint unsigned e = epoch_of(first); e <= epoch_of(last); e++) begin
        int unsigned value = rate_in_epoch(peer, e);
        if (value >= RateOne) return 1.0e12;
        bytes += epoch_fill(value, e);
      end
      return bytes;
    endfunction

    // Mean rate over the epochs from first to last, as a fraction of full
    function automatic real mean_rate(peer_t peer, longint unsigned first, longint unsigned last);
      real sum = 0.0;
      longint unsigned count = 0;
      for (longint unsigned e = epoch_of(first); e <= epoch_of(last); e++) begin
        sum += real'(rate_in_epoch(peer, e));
        count++;
      end
      return sum / real'(count) / real'(RateOne);
    endfunction
  endclass

  tl_peer_model peer_model[NumInst];

  // ---------------------------------------------------------------------
  // Called by the switch stages
  // ---------------------------------------------------------------------

  function automatic peer_t peer_of_node(node_t node, int shift);
    return peer_t'(node >> (shift < 0 ? 0 : shift > PeerShiftMax ? PeerShiftMax : shift));
  endfunction

  function automatic void observe_request(int inst, req_hdr_t request);
    peer_t peer = peer_of_node(request.dst_node, switch_peer_shift);
    int unsigned cost = request_cost(request);
    tag_peer[inst][tag_space(request.op)][request.tag] = peer;
    peer_bytes[inst][peer] += cost;
    peer_requests[inst][peer]++;
    if (cost > peer_largest_request[inst]) peer_largest_request[inst] = cost;
  endfunction

  // inst is the requester the response goes to. The switch hands over a flit's
  // responses with its last beat, and the tracker takes one header a cycle, so a
  // burst of responses reaches the controller one by one.
  function automatic void observe_response(int inst, rsp_hdr_t response);
    peer_t peer = tag_peer[inst][tag_space(response.op)][response.tag];
    longint unsigned arrival = cycle + lane_delay[1-inst] + MarkLatency;
    if (arrival <= response_arrival[inst]) arrival = response_arrival[inst] + 1;
    response_arrival[inst] = arrival;
    peer_responses[inst][peer]++;
    if (!response.cmark) return;
    peer_marks[inst][peer]++;
    if (peer_model[inst] != null) peer_model[inst].mark(peer, arrival);
  endfunction

  function automatic void clear_observations();
    for (int inst = 0; inst < NumInst; inst++) begin
      peer_largest_request[inst] = 0;
      response_arrival[inst] = 0;
      for (int peer = 0; peer < NumPeers; peer++) begin
        peer_bytes[inst][peer] = 0;
        peer_requests[inst][peer] = 0;
        peer_responses[inst][peer] = 0;
        peer_marks[inst][peer] = 0;
      end
    end
  endfunction

endpackage
