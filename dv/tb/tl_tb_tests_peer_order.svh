// Per-peer congestion control: ID order, mode changes and list drains

localparam logic [ApbAddrWidth-1:0] OrderRegPeerField = 12'h188;
localparam logic [ApbAddrWidth-1:0] OrderRegPeerIndex = 12'h310;
localparam logic [ApbAddrWidth-1:0] OrderRegPeerRate = 12'h314;

localparam int unsigned OrderPeerBusyBit = 9;
localparam logic [9:0] DeferAllBits = '1;
localparam int unsigned OrderRateValidBit = 16;

// The destination node sits at address bits 47:38 with the reset NODE_FIELD
localparam int unsigned OrderNodeLsb = 38;
localparam int unsigned PeerCount = 1 << PeerWidth;

// Congestion settings. STEP 0 keeps a marked peer at its floor once the
// marks stop, so a limit can be set up and then held without traffic.
localparam int unsigned PeerCutShift = 1;
localparam int unsigned PeerQuickWindow = 64;
localparam int unsigned PeerResetPeriod = 1024;
localparam int unsigned PeerResetMinRate = 64;
localparam logic [ApbDataWidth-1:0] PeerCcStepReset = 32'h0040_0010;

// Timing
localparam int unsigned PeerRateWait = 40000;
localparam int unsigned PeerRatePoll = 16;
localparam int unsigned PeerIndexCycles = 67;
localparam int unsigned PeerApbMargin = 16;
localparam int unsigned PeerSettleCycles = 3000;
localparam int unsigned PeerWindow = 12000;
localparam int unsigned PeerBusyLimit = 20000;
localparam int unsigned PeerPollCycles = 4;
localparam int unsigned PeerDrainLimit = 60000;
localparam int unsigned PeerFinishLimit = 100000;
localparam real PeerKeepFloor = 0.90;

// A returned front needs room from the tracker. As in the port isolation
// tests we allow one turn per cap of lines still needed, each as long as the
// longest read latency seen without congestion plus the largest burst.
localparam int unsigned PeerLargestBeats = LinesPerBlock;

// The rate bound of a peer allows its 4,096-byte debt and four grants of
// overshoot behind the limited flag
localparam int unsigned PeerDebtBytes = 4096;
localparam int unsigned PeerOvershootGrants = 4;
localparam int unsigned PeerEpochCycles = 64;

// ---------------------------------------------------------------------
// Address map
// ---------------------------------------------------------------------

// PEER_FIELD.SHIFT that the current test programs. The node bits outside
// the peer field are random, because nodes that differ only there must
// share a peer entry.
int peer_shift;
int unsigned peer_slot[8][2];

function automatic int peer_kind_index(txn_kind_e kind);
  return kind == KindRead ? 0 : 1;
endfunction

// Region r is address bits 20:18, as the flit monitor counts requests. A
// region's lower half holds reads and its upper half writes, one 256-byte
// block per request, so no two requests in flight share a line.
function automatic addr_t order_peer_address(int peer, int region, txn_kind_e kind);
  int kind_index = peer_kind_index(kind);
  int unsigned block = peer_slot[region][kind_index] % (RegionBytes / BlockBytes / 2);
  logic [NodeWidth-1:0] node = NodeWidth'($urandom());
  node[peer_shift+:PeerWidth] = PeerWidth'(peer);
  peer_slot[region][kind_index]++;
  return (addr_t'(node) << OrderNodeLsb) | (addr_t'(region) << PortRegionShift) |
      addr_t'(kind_index * RegionBytes / 2) | addr_t'(block * BlockBytes);
endfunction

function automatic int peer_of_address(addr_t addr);
  logic [NodeWidth-1:0] node = NodeWidth'(addr >> OrderNodeLsb);
  return int'(node[peer_shift+:PeerWidth]);
endfunction

// ---------------------------------------------------------------------
// Per-ID order at the far memory
// ---------------------------------------------------------------------

// Every request of these tests is expected at the far memory in the order
// of its port, ID and direction, exactly once. The target issues in arrival
// order, so a request that passed an older one of its ID on the way shows
// here.
bit peer_checking;
tl_txn peer_expected[NumPorts][NumIds][2][$];
tl_txn peer_pending[mem_key_t];
longint unsigned peer_arrival[int unsigned];
longint unsigned peer_mem_bytes[PeerCount];
longint unsigned peer_class_bytes[NumPorts][NumClasses];
longint unsigned peer_id_bytes[NumPorts][NumIds];
int unsigned peer_order_errors;

function automatic mem_key_t peer_key(int kind_index, addr_t addr);
  return (mem_key_t'(kind_index) << AxiAddrWidth) | mem_key_t'(addr);
endfunction

function automatic void peer_arrive(int kind_index, addr_t addr, axi_len_t len, axi_size_t size);
  mem_key_t key = peer_key(kind_index, addr);
  tl_txn txn;
  tl_txn oldest;
  if (!peer_checking) return;
  if (!peer_pending.exists(key)) begin
    peer_order_errors++;
    tb_error($sformatf("memory 1: %s at %h that no outstanding request expects", kind_index == 0 ? "AR" : "AW",
                       addr));
    return;
  end
  txn = peer_pending[key];
  peer_pending.delete(key);
  peer_arrival[txn.uid] = cycle;
  peer_mem_bytes[peer_of_address(addr)] += (longint'(len) + 1) << size;
  peer_class_bytes[txn.port][txn.qos[ClassWidth-1:0]] += (longint'(len) + 1) << size;
  peer_id_bytes[txn.port][txn.id] += (longint'(len) + 1) << size;
  oldest = peer_expected[txn.port][txn.id][kind_index][0];
  if (oldest != txn) begin
    peer_order_errors++;
    tb_error($sformatf("%s reached the memory before the older %s", txn.describe(), oldest.describe()));
    for (int i = 0; i < peer_expected[txn.port][txn.id][kind_index].size(); i++)
      if (peer_expected[txn.port][txn.id][kind_index][i] == txn) begin
        peer_expected[txn.port][txn.id][kind_index].delete(i);
        break;
      end
  end else begin
    void'(peer_expected[txn.port][txn.id][kind_index].pop_front());
  end
endfunction

always @(posedge clk) begin
  if (rst_n[1]) begin
    if (m_arvalid[1] && m_arready[1]) peer_arrive(0, m_araddr[1], m_arlen[1], m_arsize[1]);
    if (m_awvalid[1] && m_awready[1]) peer_arrive(1, m_awaddr[1], m_awlen[1], m_awsize[1]);
  end
end

task automatic peer_submit(tl_txn txn);
  int kind_index = peer_kind_index(txn.kind);
  submit(txn);
  peer_expected[txn.port][txn.id][kind_index].push_back(txn);
  peer_pending[peer_key(kind_index, txn.addr)] = txn;
endtask

function automatic tl_txn peer_request(int port, txn_kind_e kind, int id, int peer, int region, int beats,
                                       int cls);
  return make_txn(0, port, kind, id, order_peer_address(peer, region, kind), beats - 1, 6, BurstIncr, cls);
endfunction

// ---------------------------------------------------------------------
// Request streams
// ---------------------------------------------------------------------

// A stream owns its port, IDs and direction. Request n uses ID n mod the
// number of IDs, and each ID steps through the peers in turn, so an ID with
// two peers alternates between them. A class below zero gives each ID the
// class of its number.
class order_peer_stream;
  int port;
  txn_kind_e kind;
  int ids[$];
  int peers[$];
  int cls;
  int beats;
  int depth;
  int region;
  int left;
  bit on;
  tl_txn txns[$];
endclass

function automatic order_peer_stream peer_new_stream(int port, txn_kind_e kind, int ids[$], int peers[$],
                                                     int cls, int beats, int depth);
  order_peer_stream stream = new();
  stream.port = port;
  stream.kind = kind;
  stream.ids = ids;
  stream.peers = peers;
  stream.cls = cls;
  stream.beats = beats;
  stream.depth = depth;
  stream.region = port + 1;
  stream.left = -1;
  return stream;
endfunction

function automatic int peer_stream_open(order_peer_stream stream);
  int count = 0;
  foreach (stream.ids[i])
    count += stream.kind == KindRead ? read_queue[0][stream.port][stream.ids[i]].size() :
        write_queue[0][stream.port][stream.ids[i]].size();
  return count;
endfunction

task automatic peer_stream_run(order_peer_stream stream);
  int n = 0;
  while (stream.on && stream.left != 0 && !hung()) begin
    int queued = stream.kind == KindRead ? ar_fifo[0][stream.port].size() : aw_fifo[0][stream.port].size();
    if (queued < 2 && peer_stream_open(stream) < stream.depth) begin
      int id = stream.ids[n % stream.ids.size()];
      int peer = stream.peers[(n / stream.ids.size()) % stream.peers.size()];
      int cls = stream.cls < 0 ? id % NumClasses : stream.cls;
      tl_txn txn = peer_request(stream.port, stream.kind, id, peer, stream.region, stream.beats, cls);
      if (stream.kind == KindRead || lines_free(txn)) begin
        peer_submit(txn);
        stream.txns.push_back(txn);
        n++;
        if (stream.left > 0) stream.left--;
      end
    end
    @(posedge clk);
  end
  stream.on = 0;
endtask

task automatic peer_start(order_peer_stream stream);
  stream.on = 1;
  fork
    automatic order_peer_stream s = stream;
    peer_stream_run(s);
  join_none
endtask

// Streams see the flag at their next cycle
task automatic peer_stop(order_peer_stream streams[$]);
  foreach (streams[i]) streams[i].on = 0;
  wait_cycles(2);
endtask

function automatic int peer_stream_done(order_peer_stream stream);
  int count = 0;
  foreach (stream.txns[i]) if (stream.txns[i].done_cycle != 0) count++;
  return count;
endfunction

// Longest time from submission to response of the streams' requests
// answered in a window
function automatic longint unsigned peer_longest(order_peer_stream streams[$], longint unsigned from,
                                                 longint unsigned to);
  longint unsigned longest = 0;
  foreach (streams[s])
    foreach (streams[s].txns[i]) begin
      tl_txn txn = streams[s].txns[i];
      if (txn.done_cycle == 0 || txn.done_cycle < from || txn.done_cycle >= to) continue;
      if (txn.done_cycle - txn.issue_cycle > longest) longest = txn.done_cycle - txn.issue_cycle;
    end
  return longest;
endfunction

// ---------------------------------------------------------------------
// Registers
// ---------------------------------------------------------------------

task automatic order_peer_setup(int shift);
  for (int port = 0; port < NumPorts; port++) begin
    wvalid_percent[0][port] = 100;
    bready_percent[0][port] = 100;
    rready_percent[0][port] = 100;
  end
  mem_stall_percent[1] = 0;
  mem_jitter[1] = 0;
  peer_shift = shift;
  switch_route_far = 1;
  switch_peer_shift = shift;
  switch_ce_peers[0] = '0;
  switch_ce_peers[1] = '0;
  peer_checking = 1;
  wait_link_up();
  csr_write(0, OrderRegPeerField, 32'(shift));
  csr_expect(0, OrderRegPeerField, 32'(shift), "PEER_FIELD");
endtask

task automatic peer_set_mode(cc_mode_e mode);
  csr_write(0, RegCcCtrl, (32'(PeerCutShift) << 4) | 32'(mode));
  cover_hit($sformatf("peer_cc_mode_%s", mode.name()));
endtask

task automatic peer_program(int min_rate, int step, int window, int period);
  csr_write(0, RegCcTiming, (32'(period) << 16) | 32'(window));
  csr_write(0, RegCcStep, (32'(min_rate) << 16) | 32'(step));
endtask

function automatic void peer_mark(logic [PeerCount-1:0] peers);
  switch_ce_peers[0] = peers;
endfunction

// CC_PEER_RATE of one peer. VALID must be back within the sweep's 67
// cycles of the index write, plus the register reads.
task automatic peer_rate(int peer, output int rate);
  logic [ApbDataWidth-1:0] data;
  longint unsigned limit;
  csr_write(0, OrderRegPeerIndex, 32'(peer));
  limit = cycle + PeerIndexCycles + PeerApbMargin;
  do begin
    csr_read(0, OrderRegPeerRate, data);
  end while (!data[OrderRateValidBit] && cycle < limit);
  rate = int'(data[RateWidth:0]);
  if (!data[OrderRateValidBit]) begin
    tb_error($sformatf("CC_PEER_RATE of peer %0d not valid %0d cycles after CC_PEER_INDEX was written", peer,
                       PeerIndexCycles + PeerApbMargin));
    rate = -1;
  end
endtask

// Waits until a peer's rate has come down to the floor
task automatic peer_wait_floor(int peer, int floor, string what);
  longint unsigned limit = cycle + PeerRateWait;
  int rate;
  do begin
    wait_cycles(PeerRatePoll);
    peer_rate(peer, rate);
  end while (rate != floor && rate >= 0 && cycle < limit && !hung());
  if (rate != floor)
    tb_error($sformatf("%s: peer %0d at rate %0d after %0d cycles of marks, expected the floor %0d", what, peer,
                       rate, PeerRateWait, floor));
  else tb_info($sformatf("%s: peer %0d at its floor %0d", what, peer, floor));
endtask

task automatic peer_status(output logic [ApbDataWidth-1:0] status);
  bit refused;
  g_inst[0].u_apb.transfer(0, RegDeferStatus, '0, '0, status, refused);
  if (refused) tb_error("apb 0: DEFER_STATUS read refused");
endtask

// Polls DEFER_STATUS until the bits of mask are all clear (busy 0) or one is
// set (busy 1). Returns the cycle it was seen, 0 after the limit.
task automatic peer_wait_status(logic [ApbDataWidth-1:0] mask, bit busy, int limit,
                                output longint unsigned at);
  longint unsigned stop = cycle + longint'(limit);
  at = 0;
  while (cycle < stop && !hung()) begin
    logic [ApbDataWidth-1:0] status;
    peer_status(status);
    if (((status & mask) != '0) == busy) begin
      at = cycle;
      return;
    end
    wait_cycles(PeerPollCycles);
  end
endtask

task automatic peer_deferrals(output longint unsigned total);
  iso_deferrals(total);
endtask

// Waits until DEFERRALS of the class passes count, which says that the
// request was deferred, or until the request is answered without that
task automatic peer_deferred_or_done(int cls, longint unsigned count, tl_txn txn, int limit,
                                     output bit deferred);
  longint unsigned stop = cycle + longint'(limit);
  deferred = 0;
  while (txn.done_cycle == 0 && cycle < stop && !hung()) begin
    logic [ApbDataWidth-1:0] data;
    csr_read(0, RegDeferrals + 12'(4 * cls), data);
    if (longint'(data) > count) begin
      deferred = 1;
      return;
    end
    wait_cycles(PeerPollCycles);
  end
  if (txn.done_cycle == 0 && !deferred)
    tb_error($sformatf("%s neither deferred nor answered within %0d cycles", txn.describe(), limit));
endtask

task automatic peer_expect_idle(string when);
  logic [ApbDataWidth-1:0] status;
  csr_read(0, RegDeferStatus, status);
  if (status[9:0] != '0)
    tb_error($sformatf("DEFER_STATUS %h %s, expected every list and the returned register empty", status, when));
endtask

// Bytes at the far memory of the requests of some ports and classes
function automatic longint unsigned peer_bytes_of(int first_port, int last_port,
                                                  logic [NumClasses-1:0] classes);
  longint unsigned bytes = 0;
  for (int port = first_port; port <= last_port; port++)
    for (int cls = 0; cls < NumClasses; cls++)
      if (classes[cls]) bytes += peer_class_bytes[port][cls];
  return bytes;
endfunction

task automatic peer_measure(int first_port, int last_port, logic [NumClasses-1:0] classes, int cycles,
                            output real rate);
  longint unsigned start = peer_bytes_of(first_port, last_port, classes);
  wait_cycles(cycles);
  rate = real'(peer_bytes_of(first_port, last_port, classes) - start) / real'(cycles);
endtask

task automatic peer_measure_ids(int port, logic [NumIds-1:0] ids, int cycles, output real rate);
  longint unsigned start = 0;
  longint unsigned finish = 0;
  for (int id = 0; id < NumIds; id++) if (ids[id]) start += peer_id_bytes[port][id];
  wait_cycles(cycles);
  for (int id = 0; id < NumIds; id++) if (ids[id]) finish += peer_id_bytes[port][id];
  rate = real'(finish - start) / real'(cycles);
endtask

function automatic bit peer_check_kept(string label, real measured, real reference);
  real ratio = reference == 0.0 ? 0.0 : measured / reference;
  $display("MEASURE %s %.3f bytes per cycle, %.3f before, ratio %.3f floor %.2f", label, measured, reference,
           ratio, PeerKeepFloor);
  if (ratio < PeerKeepFloor) begin
    tb_error($sformatf("%s: %.3f bytes per cycle against %.3f before", label, measured, reference));
    return 0;
  end
  return 1;
endfunction

// Bound on the drain of the lists once nothing is limited, from the wait
// bound with the first term dropped: max(6, 2k) x n cycles for n requests
// over k loadable lists, plus one tracker turn per port cap of lines.
function automatic longint unsigned peer_drain_bound(longint unsigned n, int k, longint unsigned lines,
                                                     longint unsigned turn);
  longint unsigned per_request = 2 * k > 6 ? 2 * k : 6;
  longint unsigned turns = (lines + IsoLineCap - 1) / IsoLineCap;
  return per_request * n + turns * (turn + PeerLargestBeats);
endfunction

task automatic peer_finish(order_peer_stream streams[$], string when);
  peer_stop(streams);
  wait_drain();
  peer_expect_idle(when);
  if (peer_order_errors != 0) tb_error($sformatf("%0d requests out of ID order at the far memory", peer_order_errors));
endtask

// ---------------------------------------------------------------------
// One ID alternating between a limited and a free peer
// ---------------------------------------------------------------------

// Port 0 reads from peer B at full rate on every ID but 5, and ID 5
// alternates between the marked peer A and B. IDs 0, 10 and 15 must still
// go straight to B. Then, with no
// marks, ID 5 alone alternates and must run as fast as it does on one peer.
localparam int unsigned AltPeerA = 1;
localparam int unsigned AltPeerB = 2;
localparam int unsigned AltId = 5;
localparam int unsigned AltFloor = 16;
localparam int unsigned AltDepth = 8;
localparam int unsigned AltOthersDepth = 48;
localparam int unsigned AltAloneDepth = 64;

task automatic test_peer_id_alternate();
  order_peer_stream others;
  order_peer_stream alternate;
  order_peer_stream alone;
  int other_ids[$];
  int one_peer[$] = '{AltPeerB};
  int two_peers[$] = '{AltPeerA, AltPeerB};
  int alt_ids[$] = '{AltId};
  longint unsigned deferrals_start;
  longint unsigned deferrals_end;
  longint unsigned emptied;
  longint unsigned a_start;
  longint unsigned start;
  real reference;
  real measured;
  real fill = bucket_fill(AltFloor, WidthX4);
  real a_bound;
  real a_bytes;
  int unsigned errors = error_count;

  for (int id = 0; id < NumIds; id++) if (id != AltId) other_ids.push_back(id);
  order_peer_setup(0);
  raise_port_caps();
  peer_program(AltFloor, 0, PeerQuickWindow, PeerResetPeriod);
  peer_set_mode(CcPeer);
  peer_mark(PeerCount'(1) << AltPeerA);

  // A comes down to its floor under ID 5's reads
  others = peer_new_stream(0, KindRead, other_ids, one_peer, -1, LinesPerBlock, AltOthersDepth);
  alternate = peer_new_stream(0, KindRead, alt_ids, two_peers, -1, LinesPerBlock, AltDepth);
  peer_start(others);
  peer_start(alternate);
  peer_wait_floor(AltPeerA, AltFloor, "peer_id_alternate");

  // The other IDs alone
  peer_stop('{alternate});
  peer_wait_status(32'(DeferAllBits), 0, PeerDrainLimit, emptied);
  if (emptied == 0) tb_error("ID 5's deferred reads did not drain after it stopped");
  wait_cycles(PeerSettleCycles);
  peer_measure_ids(0, ~(NumIds'(1) << AltId), PeerWindow, reference);

  // ID 5 alternating beside them
  peer_deferrals(deferrals_start);
  peer_start(alternate);
  wait_cycles(PeerSettleCycles);
  start = cycle;
  a_start = peer_mem_bytes[AltPeerA];
  peer_measure_ids(0, ~(NumIds'(1) << AltId), PeerWindow, measured);
  a_bytes = real'(peer_mem_bytes[AltPeerA] - a_start);
  peer_deferrals(deferrals_end);

  if (peer_check_kept("peer_id_alternate other IDs", measured, reference) && deferrals_end > deferrals_start)
    cover_hit("peer_id_alternate_others_kept");
  if (deferrals_end == deferrals_start) tb_error("no read of ID 5 was deferred while A was at its floor");

  // A's bytes in the window against its rate: fill x cycles plus its debt and overshoot
  a_bound = fill * real'(cycle - start) + real'(PeerDebtBytes + PeerOvershootGrants * BlockBytes);
  $display("MEASURE peer_id_alternate peer A %.0f bytes in %0d cycles, bound %.0f (fill %.3f)", a_bytes,
           cycle - start, a_bound, fill);
  if (a_bytes > a_bound) tb_error($sformatf("peer A took %.0f bytes, its rate allows %.0f", a_bytes, a_bound));
  peer_stop('{others, alternate});
  wait_drain();
  peer_wait_status(32'(DeferAllBits), 0, PeerDrainLimit, emptied);

  // No marks: per-peer mode entered again starts every peer at full rate
  peer_mark('0);
  peer_set_mode(CcOff);
  wait_cycles(PeerRatePoll);
  peer_set_mode(CcPeer);
  alone = peer_new_stream(0, KindRead, alt_ids, one_peer, -1, LinesPerBlock, AltAloneDepth);
  peer_start(alone);
  wait_cycles(PeerSettleCycles);
  peer_measure(0, 0, '1, PeerWindow, reference);
  peer_stop('{alone});
  wait_drain();

  peer_deferrals(deferrals_start);
  alone = peer_new_stream(0, KindRead, alt_ids, two_peers, -1, LinesPerBlock, AltAloneDepth);
  peer_start(alone);
  wait_cycles(PeerSettleCycles);
  peer_measure(0, 0, '1, PeerWindow, measured);
  peer_deferrals(deferrals_end);
  if (peer_check_kept("peer_id_alternate ID 5 alone on A and B against B only", measured, reference) &&
      deferrals_end == deferrals_start)
    cover_hit("peer_id_alternate_line_rate");
  if (deferrals_end != deferrals_start)
    tb_error($sformatf("%0d deferrals with no peer marked", deferrals_end - deferrals_start));

  peer_finish('{alone}, "after peer_id_alternate");
  if (error_count == errors) cover_hit("peer_id_alternate");
endtask

// ---------------------------------------------------------------------
// Mode changes under traffic
// ---------------------------------------------------------------------

// Every port reads on IDs 0 to 7 and writes on IDs 8 to 11, and every ID
// steps through peers P, Q and R, so the IDs with reads deferred to P also
// have requests to the free peers behind them. The peer field is at SHIFT 4
// here, with random node bits below it.
localparam int unsigned SwitchShift = 4;
localparam int unsigned SwitchPeerP = 37;
localparam int unsigned SwitchPeerQ = 5;
localparam int unsigned SwitchPeerR = 62;
localparam int unsigned SwitchFloor = 32;
localparam int unsigned SwitchReadDepth = 12;
localparam int unsigned SwitchWriteDepth = 6;

order_peer_stream switch_streams[$];

task automatic switch_references(output longint unsigned turn);
  turn = peer_longest(switch_streams, 0, cycle);
endtask

// Waits until something is deferred to a peer list in per-peer mode
task automatic switch_wait_deferred(string when);
  longint unsigned at;
  peer_wait_status(32'(1) << OrderPeerBusyBit, 1, PeerBusyLimit, at);
  if (at == 0) tb_error($sformatf("no peer list busy within %0d cycles %s", PeerBusyLimit, when));
endtask

// The lists must empty within the drain bound once the change is made. The
// n of the bound is every deferral since the lists were last empty, which
// includes every request they hold at the change. Only P's list and the port
// lists can hold requests, and no port stalls, so k is 1.
task automatic switch_drain(string label, longint unsigned deferrals_before, longint unsigned changed,
                            longint unsigned turn);
  longint unsigned emptied;
  longint unsigned deferrals;
  longint unsigned n;
  longint unsigned bound;
  peer_wait_status(32'(DeferAllBits), 0, PeerDrainLimit, emptied);
  peer_deferrals(deferrals);
  n = deferrals - deferrals_before;
  bound = peer_drain_bound(n, 1, n * LinesPerBlock, turn);
  $display("MEASURE peer_mode_switch %s DEFER_STATUS 0 after %0d cycles, bound %0d, n %0d, turn %0d", label,
           emptied == 0 ? 0 : emptied - changed, bound, n, turn);
  if (n == 0) tb_error($sformatf("%s: nothing was deferred before the change", label));
  if (emptied == 0) tb_error($sformatf("%s: DEFER_STATUS not 0 within %0d cycles", label, PeerDrainLimit));
  else if (emptied - changed > bound)
    tb_error($sformatf("%s: DEFER_STATUS 0 after %0d cycles, bound %0d", label, emptied - changed, bound));
  else if (n != 0) cover_hit($sformatf("peer_mode_switch_%s", label));
endtask

// P is marked until it is at its floor and something is deferred, and the
// marks then stop. STEP 0 keeps P at its floor, and the marked responses
// still on the way are let in before the change, so that per-class mode
// finds no mark to lower a class rate with.
localparam int unsigned SwitchMarkFlight = 1500;

task automatic switch_arm(output longint unsigned deferrals, input string when);
  peer_deferrals(deferrals);
  peer_set_mode(CcPeer);
  peer_mark(PeerCount'(1) << SwitchPeerP);
  peer_wait_floor(SwitchPeerP, SwitchFloor, "peer_mode_switch");
  switch_wait_deferred(when);
  peer_mark('0);
  wait_cycles(SwitchMarkFlight);
  switch_wait_deferred(when);
endtask

task automatic test_peer_mode_switch();
  int peers[$] = '{SwitchPeerP, SwitchPeerQ, SwitchPeerR};
  longint unsigned deferrals;
  longint unsigned changed;
  longint unsigned turn;
  int unsigned errors = error_count;

  order_peer_setup(SwitchShift);
  peer_program(SwitchFloor, 0, PeerQuickWindow, PeerResetPeriod);
  for (int port = 0; port < NumPorts; port++) begin
    switch_streams.push_back(peer_new_stream(port, KindRead, '{0, 1, 2, 3, 4, 5, 6, 7}, peers, -1, LinesPerBlock,
                                             SwitchReadDepth));
    switch_streams.push_back(peer_new_stream(port, KindWrite, '{8, 9, 10, 11}, peers, -1, LinesPerBlock,
                                             SwitchWriteDepth));
  end
  foreach (switch_streams[i]) peer_start(switch_streams[i]);

  // Turn time of the tracker, with nothing marked
  wait_cycles(PeerSettleCycles);
  switch_references(turn);

  // Per peer, then per class
  switch_arm(deferrals, "in per-peer mode");
  changed = cycle;
  peer_set_mode(tl_pkg::CcClass);
  switch_drain("peer_to_class", deferrals, changed, turn);

  // Per peer, then off
  switch_arm(deferrals, "after per-peer mode was entered again");
  changed = cycle;
  peer_set_mode(CcOff);
  switch_drain("peer_to_off", deferrals, changed, turn);

  // Per peer, then the scheduler to FIFO and back to DRR
  switch_arm(deferrals, "before FIFO mode");
  changed = cycle;
  modes_set_mode(SchedFifo);
  switch_drain("peer_to_fifo", deferrals, changed, turn);
  modes_set_mode(SchedDrr);
  switch_wait_deferred("after DRR mode was set again");

  peer_mark('0);
  peer_set_mode(CcOff);
  peer_finish(switch_streams, "after peer_mode_switch");
  if (error_count == errors) cover_hit("peer_mode_switch");
endtask

// ---------------------------------------------------------------------
// Strict priority with a low-priority write ahead on a peer list
// ---------------------------------------------------------------------

// Strict priority at the reset groups (class c in group c). Class 0 fills
// the link with writes from port 0, and classes 1 to 6 are backlogged with
// reads to Q from ports 1 and 3, so they are served by the watchdog alone.
// Reads in class 0 could not do this, because a class of reads waits for
// response room, and the lower groups then take turns whenever room frees.
// A background reader keeps P at its floor and limited, then a class-7 write
// to P is deferred and sixteen class-0 reads of 64 bytes to P are deferred
// behind it. Class 7 sends nothing else. The reads to P use ports 0 and 2,
// because the class heads of a port wait while a front of that port is
// staged or returned, and the watchdog target does not hold for a waiting
// head. They use regions 5 (the write and the measured reads) and 6 (the
// background), so the flit monitor tells them apart on the wire.
localparam int unsigned StrictPeerP = 9;
localparam int unsigned StrictPeerQ = 3;
localparam int unsigned StrictMeasuredRegion = 5;
localparam int unsigned StrictBackgroundRegion = 6;
localparam int unsigned StrictReads = 16;
localparam int unsigned StrictReadId = 8;
localparam int unsigned StrictWriteId = 7;
localparam int unsigned StrictWritePort = 3;
localparam int unsigned StrictWriteClass = 7;
localparam int unsigned StrictBusyDepth = 96;
localparam int unsigned StrictLowDepth = 8;
localparam int unsigned StrictBackgroundDepth = 32;
localparam int unsigned StrictThreshold = 4096;
localparam int unsigned StrictAttempts = 4;
localparam int unsigned StrictDeferWait = 2 * StrictThreshold;
localparam int unsigned StrictTailCycles = 2 * StrictThreshold;

// The wire shows a grant after the packer, so the bound gets the 64 cycles
// that the watchdog target allows for the same path
localparam int unsigned StrictWireSlack = 64;

bit strict_recording;
longint unsigned strict_seen[2][NumClasses];
longint unsigned strict_event_cycle[$];
int unsigned strict_event_bytes[$];
bit strict_event_read[$];

// Requests to P on the wire, in order, with their bytes
always @(posedge clk) begin
  for (int r = 0; r < 2; r++) begin
    automatic int region = r == 0 ? StrictMeasuredRegion : StrictBackgroundRegion;
    for (int cls = 0; cls < NumClasses; cls++) begin
      automatic longint unsigned count = u_flits.region_class_messages[0][region][cls];
      while (strict_seen[r][cls] < count) begin
        strict_seen[r][cls]++;
        if (strict_recording) begin
          strict_event_cycle.push_back(cycle);
          strict_event_read.push_back(region == StrictMeasuredRegion && cls == 0);
          strict_event_bytes.push_back(region == StrictMeasuredRegion && cls == 0 ? LineBytes : BlockBytes);
        end
      end
    end
  end
end

// Longest wait of each class for its next request to Q on the wire while
// it has requests to Q accepted and not sent, as in the watchdog bound test
bit strict_waits_on;
longint unsigned strict_accepted[NumClasses];
longint unsigned strict_sent_before[NumClasses];
longint unsigned strict_backlog_start[NumClasses];
bit strict_was_waiting[NumClasses];
longint unsigned strict_last_sent[NumClasses];
longint unsigned strict_longest[NumClasses];
longint unsigned strict_backlog_cycles[NumClasses];

function automatic longint unsigned strict_sent_to_q(int cls);
  return u_flits.class_messages[0][cls] - u_flits.region_class_messages[0][StrictMeasuredRegion][cls] -
      u_flits.region_class_messages[0][StrictBackgroundRegion][cls];
endfunction

always @(posedge clk) begin
  if (rst_n[0] && test_name == "peer_strict_low_first") begin
    for (int port = 0; port < NumPorts; port++) begin
      if (s_arvalid[0][port] && s_arready[0][port] && peer_of_address(s_araddr[0][port]) == StrictPeerQ)
        strict_accepted[s_arqos[0][port][ClassWidth-1:0]]++;
      if (s_awvalid[0][port] && s_awready[0][port] && peer_of_address(s_awaddr[0][port]) == StrictPeerQ)
        strict_accepted[s_awqos[0][port][ClassWidth-1:0]]++;
    end
    for (int cls = 0; cls < NumClasses; cls++) begin
      automatic longint unsigned sent = strict_sent_to_q(cls);
      automatic bit waiting = strict_accepted[cls] > sent;
      if (sent != strict_sent_before[cls]) strict_last_sent[cls] = cycle;
      if (waiting && !strict_was_waiting[cls]) strict_backlog_start[cls] = cycle;
      strict_was_waiting[cls] = waiting;
      if (strict_waits_on && waiting) begin
        automatic longint unsigned since = strict_backlog_start[cls] > strict_last_sent[cls] ?
            strict_backlog_start[cls] : strict_last_sent[cls];
        strict_backlog_cycles[cls]++;
        if (cycle - since > strict_longest[cls]) strict_longest[cls] = cycle - since;
      end
      strict_sent_before[cls] = sent;
    end
  end
end

task automatic test_peer_strict_low_first();
  order_peer_stream busy[$];
  order_peer_stream background;
  tl_txn write;
  tl_txn reads[$];
  class_count_t deferrals;
  longint unsigned earlier;
  longint unsigned at = 0;
  longint unsigned start;
  longint unsigned limit;
  bit deferred;
  longint unsigned window_start;
  longint unsigned class_start[NumClasses];
  real fill = bucket_fill(PeerResetMinRate, WidthX4);
  int read_index = 0;
  longint unsigned n = 0;
  longint unsigned bytes = 0;
  int unsigned errors = error_count;

  order_peer_setup(0);
  raise_port_caps();
  csr_expect(0, RegCcStep, PeerCcStepReset, "CC_STEP after reset");
  csr_expect(0, RegWdThreshold, 32'(StrictThreshold), "WD_THRESHOLD after reset");
  csr_write(0, RegCcTiming, (32'(PeerResetPeriod) << 16) | 32'(PeerQuickWindow));
  modes_set_mode(SchedStrict);
  peer_set_mode(CcPeer);
  peer_mark(PeerCount'(1) << StrictPeerP);

  busy.push_back(peer_new_stream(0, KindWrite, '{0, 1, 2, 3}, '{StrictPeerQ}, 0, LinesPerBlock, StrictBusyDepth));
  for (int cls = 1; cls < StrictWriteClass; cls++)
    busy.push_back(peer_new_stream(cls % 2 == 1 ? 1 : 3, KindRead, '{cls + 8}, '{StrictPeerQ}, cls, LinesPerBlock,
                                   StrictLowDepth));
  background = peer_new_stream(2, KindRead, '{11}, '{StrictPeerP}, 0, LinesPerBlock, StrictBackgroundDepth);
  background.region = StrictBackgroundRegion;
  foreach (busy[i]) peer_start(busy[i]);
  peer_start(background);
  busy.push_back(background);
  peer_wait_floor(StrictPeerP, PeerResetMinRate, "peer_strict_low_first");
  switch_wait_deferred("with P at its floor");
  strict_waits_on = 1;
  window_start = cycle;
  for (int cls = 0; cls < NumClasses; cls++) class_start[cls] = peer_bytes_of(0, NumPorts - 1, NumClasses'(1) << cls);

  // The write must be deferred rather than granted, which needs P limited
  // when it reaches the head of its class. A write granted in a moment when
  // P was not limited is let through and another one is tried.
  for (int attempt = 0; attempt < StrictAttempts && at == 0; attempt++) begin
    read_class_counters(RegDeferrals, deferrals);
    earlier = deferrals[StrictWriteClass];
    write = peer_request(StrictWritePort, KindWrite, StrictWriteId, StrictPeerP, StrictMeasuredRegion,
                         LinesPerBlock, StrictWriteClass);
    peer_submit(write);
    peer_deferred_or_done(StrictWriteClass, earlier, write, StrictDeferWait, deferred);
    if (deferred) at = cycle;
    else tb_info($sformatf("class 7 write to P not deferred on attempt %0d", attempt));
  end
  if (at == 0) begin
    tb_error($sformatf("no class 7 write to P was deferred in %0d attempts", StrictAttempts));
    peer_finish(busy, "after peer_strict_low_first");
    return;
  end
  start = write.accept_cycle;
  strict_recording = 1;

  background.on = 0;
  cover_hit("peer_strict_write_deferred");

  for (int i = 0; i < StrictReads; i++) begin
    tl_txn txn = peer_request(0, KindRead, StrictReadId, StrictPeerP, StrictMeasuredRegion, 1, 0);
    peer_submit(txn);
    reads.push_back(txn);
  end
  limit = cycle + PeerFinishLimit;
  while (reads[StrictReads-1].done_cycle == 0 && cycle < limit && !hung()) @(posedge clk);
  wait_cycles(StrictTailCycles);
  strict_waits_on = 0;
  strict_recording = 0;

  // Wait bound of each read from the write's acceptance, with every request
  // to P on the wire since then before it counted in n and B:
  // (B + D) / (MIN_RATE / 1024 x bytes per cycle) + 64 + max(6, 2k) x n,
  // D = 4,096 bytes at most, k = 1 (P's list alone)
  foreach (strict_event_cycle[e]) begin
    if (strict_event_cycle[e] < start) continue;
    n++;
    bytes += strict_event_bytes[e];
    if (strict_event_read[e]) begin
      real bound = real'(bytes + PeerDebtBytes) / fill + real'(PeerEpochCycles) + 6.0 * real'(n);
      longint unsigned waited = strict_event_cycle[e] - start;
      read_index++;
      if (read_index == StrictReads || real'(waited) > bound + real'(StrictWireSlack))
        $display("MEASURE peer_strict_low_first read %0d on the wire %0d cycles after the write was accepted, bound %.0f, n %0d, B %0d, slack %0d",
                 read_index, waited, bound, n, bytes, StrictWireSlack);
      if (real'(waited) > bound + real'(StrictWireSlack))
        tb_error($sformatf("class 0 read %0d to P sent %0d cycles after the class 7 write, bound %.0f", read_index,
                           waited, bound + real'(StrictWireSlack)));
    end
  end
  if (read_index != StrictReads)
    tb_error($sformatf("%0d of %0d class 0 reads to P seen on the wire", read_index, StrictReads));

  for (int cls = 0; cls < NumClasses; cls++) begin
    $display("MEASURE peer_strict_low_first class %0d longest wait %0d, target %0d, backlogged %0d cycles, %.2f bytes per cycle",
             cls, strict_longest[cls], StrictThreshold + 64, strict_backlog_cycles[cls],
             real'(peer_bytes_of(0, NumPorts - 1, NumClasses'(1) << cls) - class_start[cls]) /
             real'(cycle - window_start));
    if (strict_longest[cls] > StrictThreshold + 64)
      tb_error($sformatf("class %0d waited %0d cycles, the watchdog target is %0d", cls, strict_longest[cls],
                         StrictThreshold + 64));
    if (cls != 0 && cls != StrictWriteClass && strict_backlog_cycles[cls] == 0)
      tb_error($sformatf("class %0d was never backlogged, so its target was not exercised", cls));
  end

  peer_mark('0);
  peer_finish(busy, "after peer_strict_low_first");
  foreach (reads[i]) if (reads[i].done_cycle == 0) tb_error($sformatf("%s: no response", reads[i].describe()));
  if (error_count == errors) cover_hit("peer_strict_low_first");
endtask

// ---------------------------------------------------------------------
// A read moved to its port list while the port stalls
// ---------------------------------------------------------------------

// Port 0 reads on ID 5 in class 2 from P, which a background reader on
// port 1 keeps at its floor, so ID 5's reads sit on P's list. Then port 0
// holds R. Once its cap is full, a staged front of ID 5 is moved to port
// list 0, and every later read of ID 5 must be deferred behind it rather
// than wait at the head of class 2. PORT_WAIT is at its maximum, so port
// list 0 can only have been filled by such moves.
localparam int unsigned MovedPeerP = 12;
localparam int unsigned MovedPeerQ = 4;
localparam int unsigned MovedFloor = 64;
localparam int unsigned MovedClass = 2;
localparam int unsigned MovedId = 5;
localparam int unsigned MovedDepth = 40;
localparam int unsigned MovedOthersDepth = 12;
localparam int unsigned MovedBackgroundDepth = 32;
localparam int unsigned HealthyPortCap = 128;
localparam int unsigned MovedPortWait = 65535;

// Ports 1 to 3 get twice their share of lines, so that a background reader
// of P beside their class traffic keeps P limited and still finds room for
// its returned fronts. Port 0 keeps the reset cap and fills it quickly.
task automatic raise_healthy_caps();
  for (int port = 1; port < NumPorts; port++) csr_write(0, RegPortCap + 12'(4 * port), 32'(HealthyPortCap));
endtask

task automatic test_peer_moved_port_stall();
  order_peer_stream streams[$];
  order_peer_stream port0;
  order_peer_stream background;
  longint unsigned at;
  longint unsigned changed;
  longint unsigned turn;
  longint unsigned deferrals_start;
  longint unsigned deferrals;
  logic [ApbDataWidth-1:0] status;
  real reference;
  real measured;
  int unsigned errors = error_count;

  order_peer_setup(0);
  raise_healthy_caps();
  csr_write(0, RegPortWait, 32'(MovedPortWait));
  peer_program(MovedFloor, 0, PeerQuickWindow, PeerResetPeriod);
  peer_set_mode(CcPeer);
  peer_mark(PeerCount'(1) << MovedPeerP);
  for (int port = 1; port < NumPorts; port++)
    streams.push_back(peer_new_stream(port, KindRead, '{MovedClass}, '{MovedPeerQ}, MovedClass, LinesPerBlock,
                                      MovedOthersDepth));
  background = peer_new_stream(1, KindRead, '{9}, '{MovedPeerP}, 6, 1, MovedBackgroundDepth);
  streams.push_back(background);
  foreach (streams[i]) peer_start(streams[i]);
  peer_wait_floor(MovedPeerP, MovedFloor, "peer_moved_port_stall");
  wait_cycles(PeerSettleCycles);
  turn = peer_longest(streams, 0, cycle);
  peer_measure(1, NumPorts - 1, NumClasses'(1) << MovedClass, PeerWindow, reference);

  // ID 5 of port 0 behind P, then R held
  peer_deferrals(deferrals_start);
  port0 = peer_new_stream(0, KindRead, '{MovedId}, '{MovedPeerP}, MovedClass, LinesPerBlock, MovedDepth);
  streams.push_back(port0);
  peer_start(port0);
  switch_wait_deferred("with port 0 reading from P");
  rready_percent[0][0] = 0;
  peer_wait_status(32'(1) << defer_bit(0, KindRead), 1, PeerBusyLimit, at);
  if (at == 0) tb_error($sformatf("port list 0 not busy %0d cycles after R of port 0 was held", PeerBusyLimit));
  else cover_hit("peer_moved_to_port_list");

  wait_cycles(PeerSettleCycles);
  peer_measure(1, NumPorts - 1, NumClasses'(1) << MovedClass, PeerWindow, measured);
  void'(peer_check_kept("peer_moved_port_stall class 2 of ports 1 to 3", measured, reference));

  // CC off drains P's list while port 0 still stalls. Its fronts move to
  // port list 0 and the background's are loaded. n is every deferral since
  // port 0 started, k is 1 (P's list, as port list 0 cannot be loaded).
  port0.on = 0;
  background.on = 0;
  wait_cycles(2);
  csr_read(0, RegDeferStatus, status);
  if (!status[OrderPeerBusyBit]) tb_error($sformatf("DEFER_STATUS %h before CC off, P's list should hold reads", status));
  changed = cycle;
  peer_set_mode(CcOff);
  peer_wait_status(32'(1) << OrderPeerBusyBit, 0, PeerDrainLimit, at);
  peer_deferrals(deferrals);
  begin
    longint unsigned n = deferrals - deferrals_start;
    longint unsigned bound = peer_drain_bound(n, 1, MovedBackgroundDepth, turn);
    $display("MEASURE peer_moved_port_stall P's list empty %0d cycles after CC off, bound %0d, n %0d", at == 0 ? 0 :
             at - changed, bound, n);
    if (at == 0) tb_error($sformatf("P's list not empty %0d cycles after CC off", PeerDrainLimit));
    else if (at - changed > bound)
      tb_error($sformatf("P's list empty %0d cycles after CC off, bound %0d", at - changed, bound));
    else cover_hit("peer_moved_cc_off_drained");
  end
  csr_read(0, RegDeferStatus, status);
  if (!status[defer_bit(0, KindRead)])
    tb_error($sformatf("DEFER_STATUS %h with R of port 0 still held, port list 0 should hold its reads", status));

  rready_percent[0][0] = 100;
  peer_mark('0);
  peer_finish(streams, "after peer_moved_port_stall");
  if (error_count == errors) cover_hit("peer_moved_port_stall");
endtask

// ---------------------------------------------------------------------
// A port list whose front goes to a limited peer
// ---------------------------------------------------------------------

// Port 0 reads from P and Q in classes 0 to 3 with R held, until its reads
// are deferred to port list 0 by PORT_WAIT. A background reader on port 3
// keeps P at its floor and limited. When R is released the list's front to
// P cannot go, so the list does not drain and port 0's new heads must be
// deferred behind it, while ports 1 to 3 keep their rate in the same classes.
localparam int unsigned LimitedPeerP = 20;
localparam int unsigned LimitedPeerQ = 21;
localparam int unsigned LimitedOthersDepth = 12;
localparam int unsigned LimitedStallDepth = 200;
localparam int unsigned LimitedBackgroundDepth = 16;
localparam logic [NumClasses-1:0] LimitedClasses = 8'h0f;

// Port 0 keeps sending reads to P, so port list 0 should stay busy for
// most of the window after the release, with a front to P at its head.
bit limited_sampling;
int unsigned limited_samples;
int unsigned limited_busy_samples;

task automatic limited_sample_list();
  while (limited_sampling) begin
    logic [ApbDataWidth-1:0] status;
    peer_status(status);
    limited_samples++;
    if (status[defer_bit(0, KindRead)]) limited_busy_samples++;
    wait_cycles(PeerEpochCycles);
  end
endtask

task automatic test_peer_port_list_limited();
  order_peer_stream streams[$];
  order_peer_stream stalled;
  longint unsigned at;
  longint unsigned deferrals;
  logic [ApbDataWidth-1:0] status;
  int rate;
  real reference;
  real measured;
  int unsigned errors = error_count;

  order_peer_setup(0);
  raise_healthy_caps();
  csr_expect(0, RegPortWait, PortWaitReset, "PORT_WAIT after reset");
  peer_program(PeerResetMinRate, 0, PeerQuickWindow, PeerResetPeriod);
  peer_set_mode(CcPeer);
  peer_mark(PeerCount'(1) << LimitedPeerP);
  for (int port = 1; port < NumPorts; port++)
    streams.push_back(peer_new_stream(port, KindRead, '{0, 1, 2, 3}, '{LimitedPeerQ}, -1, LinesPerBlock,
                                      LimitedOthersDepth));
  streams.push_back(peer_new_stream(3, KindRead, '{9}, '{LimitedPeerP}, 6, LinesPerBlock, LimitedBackgroundDepth));
  foreach (streams[i]) peer_start(streams[i]);
  peer_wait_floor(LimitedPeerP, PeerResetMinRate, "peer_port_list_limited");
  switch_wait_deferred("with the background reading from P");
  wait_cycles(PeerSettleCycles);
  peer_measure(1, NumPorts - 1, LimitedClasses, PeerWindow, reference);

  // Port 0 stalls past PORT_WAIT
  peer_deferrals(deferrals);
  rready_percent[0][0] = 0;
  stalled = peer_new_stream(0, KindRead, '{0, 1, 2, 3}, '{LimitedPeerP, LimitedPeerQ}, -1, LinesPerBlock,
                            LimitedStallDepth);
  streams.push_back(stalled);
  peer_start(stalled);
  peer_wait_status(32'(1) << defer_bit(0, KindRead), 1, 4 * IsoPortWait + PeerBusyLimit, at);
  if (at == 0) tb_error("port list 0 not busy with R of port 0 held");
  iso_wait_stopped(0, KindRead);

  // Released while P is at its floor
  peer_rate(LimitedPeerP, rate);
  if (rate != PeerResetMinRate) tb_error($sformatf("peer P at rate %0d when port 0 was released", rate));
  csr_read(0, RegDeferStatus, status);
  if (!status[defer_bit(0, KindRead)] || !status[OrderPeerBusyBit])
    tb_error($sformatf("DEFER_STATUS %h at the release, expected port list 0 and P's list busy", status));
  rready_percent[0][0] = 100;
  limited_sampling = 1;
  fork
    limited_sample_list();
    begin
      peer_measure(1, NumPorts - 1, LimitedClasses, PeerWindow, measured);
      limited_sampling = 0;
    end
  join
  $display("MEASURE peer_port_list_limited port list 0 busy in %0d of %0d samples after the release",
           limited_busy_samples, limited_samples);
  if (2 * limited_busy_samples < limited_samples)
    tb_error("port list 0 was empty for most of the window, so its front to P was not exercised");
  if (peer_check_kept("peer_port_list_limited classes 0 to 3 of ports 1 to 3", measured, reference))
    cover_hit("peer_port_list_limited_kept");

  peer_mark('0);
  peer_stop(streams);
  peer_set_mode(CcOff);
  peer_finish(streams, "after peer_port_list_limited");
  if (error_count == errors) cover_hit("peer_port_list_limited");
endtask

// ---------------------------------------------------------------------
// A peer list whose front's class is over its cap
// ---------------------------------------------------------------------

// Class 7 is capped at MAX_RATE 8, and a background reader of class 7 is
// served by a watchdog of 256 cycles at about twice that rate, so class 7
// stays over its cap. Its read r7 (port 0, ID 0) is the front of P's list,
// held there until the watchdog of class 7's held fronts lets it go, and
// r1 (port 0, ID 0) to another limited peer is deferred behind it.
// Further reads of ID 0 to the free peer Q follow, and ten more limited
// peers keep fronts on their own lists, one port and ID each. Class 1's
// reads and those lists must keep moving while r7 is stuck. The ingress
// gives a read the class of the older reads of its ID that are still open,
// so r1 and the reads to Q are in class 7 like r7, whatever their QoS.
localparam int unsigned CappedPeerP = 30;
localparam int unsigned CappedPeerQ = 31;
localparam int unsigned CappedOtherLists = 10;
localparam int unsigned CappedFirstOther = 40;
localparam int unsigned CappedFloor = 16;
localparam int unsigned CappedListDepth = 12;
localparam int unsigned CappedMaxRate = 8;
localparam int unsigned CappedThreshold = 256;
localparam int unsigned CappedFrontClass = 7;
localparam int unsigned CappedIdClass = 1;
localparam int unsigned CappedListClass = 3;
localparam int unsigned CappedFrontId = 0;
localparam int unsigned CappedAttempts = 4;
localparam int unsigned CappedDeferWait = 20000;

// P returns a 256-byte read about every 300 cycles at its floor
localparam int unsigned CappedQuietCycles = 3000;

task automatic capped_defer(int cls, int id, int peer, output tl_txn deferred);
  class_count_t deferrals;
  bit was_deferred = 0;
  deferred = null;
  for (int attempt = 0; attempt < CappedAttempts && !was_deferred; attempt++) begin
    tl_txn txn = peer_request(0, KindRead, id, peer, 1, 1, cls);
    read_class_counters(RegDeferrals, deferrals);
    peer_submit(txn);
    peer_deferred_or_done(cls, deferrals[cls], txn, CappedDeferWait, was_deferred);
    if (was_deferred) deferred = txn;
  end
  if (deferred == null)
    tb_error($sformatf("no class %0d read of ID %0d to peer %0d was deferred in %0d attempts", cls, id, peer,
                       CappedAttempts));
endtask

task automatic test_peer_capped_front();
  order_peer_stream streams[$];
  order_peer_stream front_class;
  order_peer_stream p_background;
  order_peer_stream id_stream;
  tl_txn r7;
  tl_txn r1;
  logic [PeerCount-1:0] marked = PeerCount'(1) << CappedPeerP;
  longint unsigned other_start[CappedOtherLists];
  longint unsigned start;
  longint unsigned limit;
  real fill = bucket_fill(CappedFloor, WidthX4);
  real reference;
  real measured;
  int unsigned errors = error_count;

  order_peer_setup(0);
  raise_port_caps();
  peer_program(CappedFloor, 0, PeerQuickWindow, PeerResetPeriod);
  csr_write(0, RegWdThreshold, 32'(CappedThreshold));
  csr_write(0, RegRate + 12'(4 * CappedFrontClass), 32'(CappedMaxRate) << 16);
  review_apply_sched();
  for (int k = 0; k < CappedOtherLists; k++) marked[CappedFirstOther + k] = 1'b1;
  peer_set_mode(CcPeer);
  peer_mark(marked);

  for (int k = 0; k < CappedOtherLists; k++)
    streams.push_back(peer_new_stream(1 + k / 4, KindRead, '{k % 4}, '{CappedFirstOther + k}, CappedListClass, 1,
                                      CappedListDepth));
  for (int port = 1; port < NumPorts; port++)
    streams.push_back(peer_new_stream(port, KindRead, '{6}, '{CappedPeerQ}, CappedIdClass, LinesPerBlock, 12));
  front_class = peer_new_stream(2, KindRead, '{12}, '{CappedPeerQ}, CappedFrontClass, LinesPerBlock, 4);
  p_background = peer_new_stream(3, KindRead, '{2}, '{CappedPeerP}, CappedListClass, LinesPerBlock, 8);
  streams.push_back(front_class);
  streams.push_back(p_background);
  foreach (streams[i]) peer_start(streams[i]);
  peer_wait_floor(CappedPeerP, CappedFloor, "peer_capped_front");
  peer_wait_floor(CappedFirstOther, CappedFloor, "peer_capped_front");
  wait_cycles(PeerSettleCycles);
  peer_measure(1, NumPorts - 1, NumClasses'(1) << CappedIdClass, PeerWindow, reference);

  // r7 is first on P's list once the background's reads ahead of it are
  // gone. Those deferred after it stay behind it, so we wait until the
  // background has been answered nothing for a while.
  capped_defer(CappedFrontClass, CappedFrontId, CappedPeerP, r7);
  p_background.on = 0;
  limit = cycle + PeerFinishLimit;
  begin
    int done = peer_stream_done(p_background);
    longint unsigned quiet_since = cycle;
    while (cycle - quiet_since < CappedQuietCycles && cycle < limit && !hung()) begin
      @(posedge clk);
      if (peer_stream_done(p_background) != done) begin
        done = peer_stream_done(p_background);
        quiet_since = cycle;
      end
    end
  end

  // r1 of r7's ID to a limited peer, then more of that ID to Q
  capped_defer(CappedFrontClass, CappedFrontId, CappedFirstOther, r1);
  id_stream = peer_new_stream(0, KindRead, '{CappedFrontId}, '{CappedPeerQ}, CappedFrontClass, 1, 4);
  streams.push_back(id_stream);
  peer_start(id_stream);
  if (r7 != null && r1 != null) cover_hit("peer_capped_front_set_up");

  start = cycle;
  for (int k = 0; k < CappedOtherLists; k++) other_start[k] = peer_mem_bytes[CappedFirstOther + k];
  peer_measure(1, NumPorts - 1, NumClasses'(1) << CappedIdClass, PeerWindow, measured);
  if (peer_check_kept("peer_capped_front class 1 of ports 1 to 3", measured, reference))
    cover_hit("peer_capped_front_class_kept");

  // Each other list at its floor: fill x cycles less its debt and overshoot
  for (int k = 0; k < CappedOtherLists; k++) begin
    real bytes = real'(peer_mem_bytes[CappedFirstOther + k] - other_start[k]);
    real least = fill * real'(cycle - start) - real'(PeerDebtBytes + PeerOvershootGrants * LineBytes);
    $display("MEASURE peer_capped_front peer %0d %.0f bytes in %0d cycles, at least %.0f", CappedFirstOther + k,
             bytes, cycle - start, least);
    if (bytes < least)
      tb_error($sformatf("peer %0d moved %.0f bytes while r7 was stuck, its floor gives %.0f", CappedFirstOther + k,
                         bytes, least));
  end
  // Class 7 stays over its cap, so r7 leaves only through the watchdog of its held front
  if (r7 != null && r7.done_cycle == 0)
    tb_error($sformatf("r7 still held on P's list %0d cycles after its deferral, threshold %0d", cycle - r7.issue_cycle,
                       CappedThreshold));
  else if (r7 != null) cover_hit("peer_capped_front_front_watchdog");

  // Class 7 under its cap again lets r7, r1 and the reads of their ID to Q go, in that order
  front_class.on = 0;
  limit = cycle + PeerFinishLimit;
  while (r1 != null && r1.done_cycle == 0 && cycle < limit && !hung()) @(posedge clk);
  if (r7 != null && r1 != null) begin
    if (r1.done_cycle == 0) tb_error("r1 not answered after class 7 was released");
    else if (!peer_arrival.exists(r7.uid) || peer_arrival[r1.uid] < peer_arrival[r7.uid])
      tb_error("r1 reached the memory before r7, which its ID's list holds ahead of it");
    else cover_hit("peer_capped_front_id_order");
  end

  peer_mark('0);
  peer_stop(streams);
  peer_set_mode(CcOff);
  peer_finish(streams, "after peer_capped_front");
  if (error_count == errors) cover_hit("peer_capped_front");
endtask

// ---------------------------------------------------------------------
// Port isolation: a peer list shared by two ports
// ---------------------------------------------------------------------

// Ports 0 and 1 both read from P, so P's list holds the reads of both.
// Port 0 then holds R and fills its cap with reads to Q. Its fronts on P's
// list can no longer be taken and must be moved to port list 0, so port 1
// finishes a fixed number of reads. CC off then drains P's list while port
// 0 still stalls.
localparam int unsigned SharedPeerP = 50;
localparam int unsigned SharedPeerQ = 51;
localparam int unsigned SharedFloor = 16;
localparam int unsigned SharedDepth = 8;
localparam int unsigned SharedFillReads = 24;
localparam int unsigned SharedFinalReads = 48;
localparam int unsigned SharedFillCycles = 2000;

task automatic test_isolation_peer_shared();
  order_peer_stream streams[$];
  order_peer_stream port0;
  order_peer_stream port1;
  order_peer_stream fill_port0;
  order_peer_stream final_port1;
  longint unsigned at;
  longint unsigned started;
  longint unsigned limit;
  longint unsigned turn;
  longint unsigned deferrals_start;
  longint unsigned deferrals;
  logic [ApbDataWidth-1:0] status;
  real fill = bucket_fill(SharedFloor, WidthX4);
  real bound;
  int unsigned errors = error_count;

  order_peer_setup(0);
  peer_program(SharedFloor, 0, PeerQuickWindow, PeerResetPeriod);
  peer_set_mode(CcPeer);
  peer_mark(PeerCount'(1) << SharedPeerP);
  port0 = peer_new_stream(0, KindRead, '{5}, '{SharedPeerP}, 2, 1, SharedDepth);
  port1 = peer_new_stream(1, KindRead, '{6}, '{SharedPeerP}, 2, 1, SharedDepth);
  streams.push_back(port0);
  streams.push_back(port1);
  peer_start(port0);
  peer_start(port1);
  peer_wait_floor(SharedPeerP, SharedFloor, "isolation_peer_shared");
  switch_wait_deferred("with ports 0 and 1 reading from P");
  turn = peer_longest(streams, 0, cycle);

  // Port 0 stalls with its cap full
  peer_deferrals(deferrals_start);
  rready_percent[0][0] = 0;
  fill_port0 = peer_new_stream(0, KindRead, '{3}, '{SharedPeerQ}, 4, LinesPerBlock, SharedFillReads);
  fill_port0.left = SharedFillReads;
  streams.push_back(fill_port0);
  peer_start(fill_port0);
  wait_cycles(SharedFillCycles);

  // Port 1 finishes within the wait bound of its last read from the start:
  // (B + D) / fill + 64 + max(6, 2k) x n with B and n over every read on P's
  // list, D at most 4,096, k = 1, plus a round trip for the response
  port1.on = 0;
  wait_cycles(2);
  final_port1 = peer_new_stream(1, KindRead, '{6}, '{SharedPeerP}, 2, 1, SharedDepth);
  final_port1.left = SharedFinalReads;
  streams.push_back(final_port1);
  started = cycle;
  peer_start(final_port1);
  begin
    longint unsigned n = SharedFinalReads + 2 * SharedDepth;
    bound = real'(n * LineBytes + PeerDebtBytes) / fill + real'(PeerEpochCycles) + 6.0 * real'(n) + real'(turn);
  end
  limit = cycle + longint'(bound) + PeerDrainLimit;
  while ((final_port1.on || peer_stream_done(final_port1) != SharedFinalReads) && cycle < limit && !hung())
    @(posedge clk);
  $display("MEASURE isolation_peer_shared port 1 finished %0d reads from P in %0d cycles, bound %.0f",
           peer_stream_done(final_port1), cycle - started, bound);
  if (peer_stream_done(final_port1) != SharedFinalReads || real'(cycle - started) > bound)
    tb_error($sformatf("port 1 finished %0d of %0d reads in %0d cycles with port 0 stalled, bound %.0f",
                       peer_stream_done(final_port1), SharedFinalReads, cycle - started, bound));
  else cover_hit("isolation_peer_shared_other_port_done");
  if (port_outstanding(0, 0) == 0) tb_error("port 0 had nothing outstanding, so it did not stall");

  // CC off drains P's list, with port 0 still stalled and port 1 reading
  // from P again so that the list holds requests of both ports
  port1 = peer_new_stream(1, KindRead, '{6}, '{SharedPeerP}, 2, 1, SharedDepth);
  streams.push_back(port1);
  peer_start(port1);
  switch_wait_deferred("with port 1 reading from P again");
  port0.on = 0;
  wait_cycles(2);
  csr_read(0, RegDeferStatus, status);
  if (!status[OrderPeerBusyBit]) tb_error($sformatf("DEFER_STATUS %h before CC off, P's list should hold reads", status));
  started = cycle;
  peer_set_mode(CcOff);
  peer_wait_status(32'(1) << OrderPeerBusyBit, 0, PeerDrainLimit, at);
  peer_deferrals(deferrals);
  begin
    longint unsigned n = deferrals - deferrals_start;
    longint unsigned drain = peer_drain_bound(n, 1, 0, turn);
    $display("MEASURE isolation_peer_shared P's list empty %0d cycles after CC off, bound %0d, n %0d",
             at == 0 ? 0 : at - started, drain, n);
    if (at == 0) tb_error($sformatf("P's list not empty %0d cycles after CC off", PeerDrainLimit));
    else if (at - started > drain)
      tb_error($sformatf("P's list empty %0d cycles after CC off, bound %0d", at - started, drain));
    else cover_hit("isolation_peer_shared_drained");
  end

  rready_percent[0][0] = 100;
  peer_mark('0);
  peer_finish(streams, "after isolation_peer_shared");
  if (error_count == errors) cover_hit("isolation_peer_shared");
endtask

`define TL_PEER_TEST(NAME, CALL) \
  initial begin \
    wait (test_started); \
    if (test_name == NAME) begin \
      test_matches++; \
      CALL; \
      test_done = 1; \
    end \
  end

`TL_PEER_TEST("peer_id_alternate", test_peer_id_alternate())
`TL_PEER_TEST("peer_mode_switch", test_peer_mode_switch())
`TL_PEER_TEST("peer_strict_low_first", test_peer_strict_low_first())
`TL_PEER_TEST("peer_moved_port_stall", test_peer_moved_port_stall())
`TL_PEER_TEST("peer_port_list_limited", test_peer_port_list_limited())
`TL_PEER_TEST("peer_capped_front", test_peer_capped_front())
`TL_PEER_TEST("isolation_peer_shared", test_isolation_peer_shared())

`undef TL_PEER_TEST
