// Atomic order and AtomicCompare windows, local error counts, peer rate read-back

// ---------------------------------------------------------------------
// Observers
// ---------------------------------------------------------------------

// Responses at endpoint 0's AXI4 ports and requests at memory 1, kept while
// fault_watch is set
typedef struct {
  longint unsigned cycle;
  int              port;
  tb_id_t          id;
  logic [1:0]      resp;
  logic            last;
  line_t           data;
} fault_resp_t;

typedef struct {
  longint unsigned cycle;
  addr_t           addr;
  axi_len_t        len;
  axi_size_t       size;
  logic [1:0]      burst;
  axi_atop_t       atop;
} fault_request_t;

typedef struct {
  longint unsigned cycle;
  line_t           data;
  strb_t           strb;
  logic            last;
} fault_beat_t;

bit fault_watch;
fault_resp_t fault_r[$];
fault_resp_t fault_b[$];
fault_request_t fault_aw[$];
fault_request_t fault_ar[$];
fault_beat_t fault_w[$];

always @(posedge clk) begin
  if (fault_watch && rst_n[0] && rst_n[1]) begin
    for (int port = 0; port < NumPorts; port++) begin
      if (s_rvalid[0][port] && s_rready[0][port])
        fault_r.push_back('{cycle, port, s_rid[0][port], s_rresp[0][port], s_rlast[0][port], s_rdata[0][port]});
      if (s_bvalid[0][port] && s_bready[0][port])
        fault_b.push_back('{cycle, port, s_bid[0][port], s_bresp[0][port], 1'b1, '0});
    end
    if (m_awvalid[1] && m_awready[1])
      fault_aw.push_back('{cycle, m_awaddr[1], m_awlen[1], m_awsize[1], m_awburst[1], m_awatop[1]});
    if (m_arvalid[1] && m_arready[1])
      fault_ar.push_back('{cycle, m_araddr[1], m_arlen[1], m_arsize[1], m_arburst[1], '0});
    if (m_wvalid[1] && m_wready[1]) fault_w.push_back('{cycle, m_wdata[1], m_wstrb[1], m_wlast[1]});
  end
end

function automatic void fault_clear();
  fault_r.delete();
  fault_b.delete();
  fault_aw.delete();
  fault_ar.delete();
  fault_w.delete();
endfunction

task automatic fault_wait_accept(tl_txn txn);
  while (txn.accept_cycle == 0 && !hung()) @(posedge clk);
endtask

// ---------------------------------------------------------------------
// An atomic waiting for an older write, and a younger read of its ID
// ---------------------------------------------------------------------

localparam int unsigned OrderPort = 0;
localparam int unsigned OrderId = 1;
localparam axi_atop_t OrderAtop = 6'h2d;
localparam int unsigned OrderAtomicAfter = 20;
localparam int unsigned OrderReadAfter = 50;
localparam int unsigned OrderHoldCycles = 500;

task automatic order_case(bit refused, addr_t base);
  addr_t atomic_addr = base + addr_t'(refused ? 'h1004 : 'h1000);
  tl_txn write;
  tl_txn atomic;
  tl_txn read;
  fault_resp_t beats[$];
  fault_resp_t responses[$];
  longint unsigned read_sent = 0;
  longint unsigned atomic_sent = 0;
  string label = refused ? "refused AtomicLoad" : "AtomicLoad";

  mem_latency[1] = 5;
  mem_jitter[1] = 5;
  fault_clear();
  fault_watch = 1;

  // The far end holds the write's B, so the atomic waits at the ingress
  set_hold_b(1, 1);
  write = make_txn(0, OrderPort, KindWrite, OrderId, base + addr_t'('h3000), 0, 6, BurstIncr);
  submit(write);
  fault_wait_accept(write);
  wait_cycles(OrderAtomicAfter);
  atomic = make_atomic(0, OrderPort, OrderId, atomic_addr, OrderAtop, 3);
  submit(atomic);
  fault_wait_accept(atomic);
  wait_cycles(OrderReadAfter);
  read = make_txn(0, OrderPort, KindRead, OrderId, base + addr_t'('h2000), 0, 6, BurstIncr);
  submit(read);
  fault_wait_accept(read);
  wait_cycles(OrderHoldCycles);
  set_hold_b(1, 0);
  wait_drain();
  fault_watch = 0;

  if (atomic.local_error != refused)
    tb_error($sformatf("%s: the reference model %s it", atomic.describe(), refused ? "accepts" : "refuses"));
  tb_info($sformatf("%s: write accepted at %0d, atomic at %0d, read at %0d", label, write.accept_cycle,
                    atomic.accept_cycle, read.accept_cycle));

  foreach (fault_r[i]) if (fault_r[i].port == OrderPort && fault_r[i].id == OrderId) beats.push_back(fault_r[i]);
  foreach (fault_b[i]) if (fault_b[i].port == OrderPort && fault_b[i].id == OrderId) responses.push_back(fault_b[i]);
  foreach (fault_ar[i]) if (fault_ar[i].addr == read.addr) read_sent = fault_ar[i].cycle;
  foreach (fault_aw[i]) if (fault_aw[i].atop != '0 && fault_aw[i].addr == atomic_addr) atomic_sent = fault_aw[i].cycle;

  if (beats.size() != 2 || responses.size() != 2) begin
    tb_error($sformatf("%s: %0d R beats and %0d B responses of ID %0d, expected 2 and 2", label, beats.size(),
                       responses.size(), OrderId));
    return;
  end

  // The first R beat is the atomic's, the second the read's
  if (beats[0].resp != atomic.exp_resp[0] || !beats[0].last)
    tb_error($sformatf("%s: first R beat of ID %0d at %0d has RRESP %0d RLAST %0d, expected the atomic's %0d",
                       label, OrderId, beats[0].cycle, beats[0].resp, beats[0].last, atomic.exp_resp[0]));
  for (int lane = 0; lane < lane_count; lane++)
    if (atomic.exp_mask[0][lane] && beats[0].data[8*lane+:8] !== atomic.exp_data[0][8*lane+:8]) begin
      tb_error($sformatf("%s: first R beat of ID %0d at %0d lane %0d is %h, the atomic's original value is %h",
                         label, OrderId, beats[0].cycle, lane, beats[0].data[8*lane+:8],
                         atomic.exp_data[0][8*lane+:8]));
      break;
    end
  if (beats[1].resp != RespOkay || !beats[1].last)
    tb_error($sformatf("%s: second R beat of ID %0d at %0d has RRESP %0d RLAST %0d, expected the read's OKAY",
                       label, OrderId, beats[1].cycle, beats[1].resp, beats[1].last));
  for (int lane = 0; lane < lane_count; lane++)
    if (beats[1].data[8*lane+:8] !== read.exp_data[0][8*lane+:8]) begin
      tb_error($sformatf("%s: second R beat of ID %0d lane %0d is %h, the read's data is %h", label, OrderId,
                         lane, beats[1].data[8*lane+:8], read.exp_data[0][8*lane+:8]));
      break;
    end
  if (responses[0].resp != write.exp_bresp || responses[1].resp != atomic.exp_bresp)
    tb_error($sformatf("%s: B responses of ID %0d are %0d and %0d, expected %0d and %0d", label, OrderId,
                       responses[0].resp, responses[1].resp, write.exp_bresp, atomic.exp_bresp));

  // The read starts only once both of the atomic's responses are delivered
  if (read_sent == 0) tb_error($sformatf("%s: the read never reached memory 1", label));
  else if (read_sent <= beats[0].cycle || read_sent <= responses[1].cycle)
    tb_error($sformatf("%s: the read reached memory 1 at %0d, before the atomic's R (%0d) and B (%0d) were delivered",
                       label, read_sent, beats[0].cycle, responses[1].cycle));
  if (!refused && (atomic_sent == 0 || (read_sent != 0 && read_sent < atomic_sent)))
    tb_error($sformatf("%s: the atomic reached memory 1 at %0d, the younger read at %0d", label, atomic_sent,
                       read_sent));
  $display("MEASURE atomic_read_order %s atomic R at %0d B at %0d, read at memory %0d R at %0d", label,
           beats[0].cycle, responses[1].cycle, read_sent, beats[1].cycle);
endtask

task automatic test_atomic_read_order();
  wait_link_up();
  order_case(0, region_base(OrderPort));
  order_case(1, region_base(OrderPort) + addr_t'('h10000));
endtask

// ---------------------------------------------------------------------
// AtomicCompare at either half of its window
// ---------------------------------------------------------------------

localparam int unsigned ComparePort = 1;
localparam int unsigned CompareId = 5;
localparam int unsigned CompareBase = 'h1040;

task automatic compare_case(int size, bit upper, bit match, int n);
  int outbound = 1 << size;
  int half = outbound / 2;
  addr_t line = region_base(ComparePort) + addr_t'(CompareBase) + addr_t'(LineBytes * n);
  int window = (n * outbound) % LineBytes;
  addr_t addr = line + addr_t'(window + (upper ? half : 0));
  int operand_lane;
  int swap_lane;
  int bytes;
  byte_t original[LineBytes];
  strb_t window_strb = '0;
  axi_burst_e burst = upper ? BurstWrap : BurstIncr;
  string label = $sformatf("AtomicCompare of %0d bytes at %h (%s half, %s)", outbound, addr,
                           upper ? "upper" : "lower", match ? "match" : "no match");
  tl_txn txn = make_atomic(0, ComparePort, CompareId, addr, AtopCompare, size);

  atomic_lanes(AtopCompare, axi_size_t'(size), addr, operand_lane, swap_lane, bytes);
  if (bytes != half || operand_lane != int'(addr % LineBytes) || swap_lane != window + (upper ? 0 : half))
    tb_error($sformatf("%s: lanes %0d and %0d for %0d bytes", label, operand_lane, swap_lane, bytes));
  for (int lane = 0; lane < LineBytes; lane++) original[lane] = expect_byte(1, line + addr_t'(lane));
  for (int i = 0; i < half; i++) begin
    byte_t value = original[operand_lane+i];
    if (!match && i == half - 1) value = ~value;
    txn.wdata[0][8*(operand_lane+i)+:8] = value;
  end
  for (int i = 0; i < outbound; i++) window_strb[window+i] = 1'b1;
  if (txn.wstrb[0] != window_strb) tb_error($sformatf("%s: master strobes %h", label, txn.wstrb[0]));

  fault_clear();
  fault_watch = 1;
  submit(txn);
  wait_drain();
  fault_watch = 0;

  // Request at the AXI5 master
  if (fault_aw.size() != 1 || fault_w.size() != 1) begin
    tb_error($sformatf("%s: %0d AW and %0d W beats at memory 1, expected 1 and 1", label, fault_aw.size(),
                       fault_w.size()));
  end else begin
    if (fault_aw[0].addr != addr || fault_aw[0].size != axi_size_t'(size) || fault_aw[0].len != 0 ||
        fault_aw[0].burst != burst || fault_aw[0].atop != AtopCompare)
      tb_error($sformatf("%s: AWADDR %h AWSIZE %0d AWLEN %0d AWBURST %0d AWATOP %h, expected %h %0d 0 %0d %h",
                         label, fault_aw[0].addr, fault_aw[0].size, fault_aw[0].len, fault_aw[0].burst,
                         fault_aw[0].atop, addr, size, burst, AtopCompare));
    if (fault_w[0].strb != window_strb || !fault_w[0].last)
      tb_error($sformatf("%s: WSTRB %h WLAST %0d, expected %h and 1", label, fault_w[0].strb, fault_w[0].last,
                         window_strb));
    for (int lane = window; lane < window + outbound; lane++)
      if (fault_w[0].data[8*lane+:8] !== txn.wdata[0][8*lane+:8]) begin
        tb_error($sformatf("%s: WDATA lane %0d is %h, expected %h", label, lane, fault_w[0].data[8*lane+:8],
                           txn.wdata[0][8*lane+:8]));
        break;
      end
    if (fault_aw[0].burst == BurstWrap) cover_hit("atomic_compare_wrap_at_master");
  end

  // Response and memory: the addressed half takes the swap value on a match
  if (txn.rdata_seen.size() != 1) begin
    tb_error($sformatf("%s: %0d R beats", label, txn.rdata_seen.size()));
  end else begin
    for (int i = 0; i < half; i++)
      if (txn.rdata_seen[0][8*(operand_lane+i)+:8] !== original[operand_lane+i]) begin
        tb_error($sformatf("%s: R byte %0d is %h, original %h", label, i, txn.rdata_seen[0][8*(operand_lane+i)+:8],
                           original[operand_lane+i]));
        break;
      end
  end
  for (int lane = 0; lane < LineBytes; lane++) begin
    byte_t expected = original[lane];
    byte_t seen = actual_byte(1, line + addr_t'(lane));
    if (match && lane >= operand_lane && lane < operand_lane + half)
      expected = txn.wdata[0][8*(swap_lane+lane-operand_lane)+:8];
    if (seen !== expected) begin
      tb_error($sformatf("%s: memory at %h is %h, expected %h", label, line + addr_t'(lane), seen, expected));
      break;
    end
  end
endtask

task automatic test_atomic_compare_upper();
  int n = 0;
  wait_link_up();
  for (int size = 1; size <= 5; size++)
    for (int upper = 1; upper >= 0; upper--)
      for (int match = 0; match < 2; match++) begin
        compare_case(size, upper, match, n);
        n++;
      end
endtask

// ---------------------------------------------------------------------
// Refused AW and AR bursts counted in LOCAL_ERRORS
// ---------------------------------------------------------------------

localparam int unsigned LocalGaps = 8;
localparam int unsigned LocalTries = 4;

task automatic local_counts(output logic [ApbDataWidth-1:0] counts[NumPorts]);
  for (int port = 0; port < NumPorts; port++) csr_read(0, RegLocalErrors + 12'(4 * port), counts[port]);
endtask

// A FIXED write and a FIXED read of four beats, the AR presented gap cycles
// after the AW. Returns the cycles between the two handshakes.
task automatic local_pair(int port, int gap, int round, output int seen_gap);
  addr_t base = region_base(port) + addr_t'('h20000) + addr_t'(4096 * round);
  tl_txn write = make_txn(0, port, KindWrite, 2, base, 3, 6, BurstFixed);
  tl_txn read = make_txn(0, port, KindRead, 3, base + addr_t'(2048), 3, 6, BurstFixed);
  logic [ApbDataWidth-1:0] first_counts[NumPorts];
  logic [ApbDataWidth-1:0] last_counts[NumPorts];

  local_counts(first_counts);
  @(posedge clk);
  submit(write);
  if (gap != 0) wait_cycles(gap);
  submit(read);
  fault_wait_accept(write);
  fault_wait_accept(read);
  wait_drain();
  local_counts(last_counts);
  seen_gap = int'(read.accept_cycle) - int'(write.accept_cycle);
  if (!write.local_error || !read.local_error)
    tb_error($sformatf("port %0d: the reference model accepts a FIXED burst of four beats", port));
  for (int other = 0; other < NumPorts; other++) begin
    logic [ApbDataWidth-1:0] expected = first_counts[other] + (other == port ? 2 : 0);
    if (last_counts[other] != expected)
      tb_error($sformatf("port %0d: LOCAL_ERRORS%0d went from %0d to %0d, expected %0d, AR accepted %0d cycles after AW",
                         port, other, first_counts[other], last_counts[other], expected, seen_gap));
  end
  $display("MEASURE local_errors_same_cycle port %0d gap %0d handshakes %0d cycles apart, LOCAL_ERRORS rose by %0d",
           port, gap, seen_gap, last_counts[port] - first_counts[port]);
endtask

task automatic test_local_errors_same_cycle();
  int seen_gap;
  int round = 0;
  for (int port = 0; port < NumPorts; port++) wvalid_percent[0][port] = 100;
  wait_link_up();

  // Both handshakes in one cycle on every port
  for (int port = 0; port < NumPorts; port++) begin
    bit placed = 0;
    for (int attempt = 0; attempt < LocalTries && !placed; attempt++) begin
      local_pair(port, 0, round, seen_gap);
      round++;
      placed = seen_gap == 0;
    end
    if (!placed)
      tb_error($sformatf("port %0d: AW and AR never accepted in one cycle in %0d tries", port, LocalTries));
    else cover_hit("local_errors_same_cycle");
  end

  // One to seven cycles apart on port 0
  for (int gap = 1; gap < LocalGaps; gap++) begin
    local_pair(0, gap, round, seen_gap);
    round++;
    if (seen_gap == 0) tb_error($sformatf("AR presented %0d cycles after AW accepted in the same cycle", gap));
  end
endtask

// ---------------------------------------------------------------------
// CC_PEER_RATE read back after a change of CC_PEER_INDEX
// ---------------------------------------------------------------------

localparam int unsigned IndexMarkedPeer = 9;
localparam int unsigned IndexFreePeer = 20;
localparam int unsigned IndexFloor = 256;
localparam int unsigned IndexWindow = 64;
localparam int unsigned IndexPeriod = 1024;
localparam int unsigned IndexClass = 2;
localparam int unsigned IndexIds = 4;
localparam int unsigned IndexRounds = 24;
localparam int unsigned IndexReads = 40;

bit index_traffic_on;

task automatic index_traffic();
  int n = 0;
  while (index_traffic_on && !hung()) begin
    int id = n % IndexIds;
    if (id_outstanding(0, 0, id) < 2) begin
      peer_submit(peer_request(0, KindRead, id, IndexMarkedPeer, 1, 1, IndexClass));
      n++;
    end
    wait_cycles(8);
  end
endtask

// Every read after the index write shows VALID clear or the rate of the
// new peer, and VALID is set within the sweep's 67 cycles
task automatic index_switch(int peer, int expected_rate, int round);
  logic [ApbDataWidth-1:0] data;
  longint unsigned start = cycle;
  longint unsigned limit;
  int reads = 1;
  g_inst[0].u_apb.write_then_read(OrderRegPeerIndex, 32'(peer), OrderRegPeerRate, data);
  limit = start + PeerIndexCycles + PeerApbMargin;
  forever begin
    if (data[OrderRateValidBit] && int'(data[RateWidth:0]) != expected_rate)
      tb_error($sformatf("round %0d: CC_PEER_RATE read %0d after CC_PEER_INDEX %0d was written is %h, VALID with rate %0d, peer %0d has %0d",
                         round, reads, peer, data, data[RateWidth:0], peer, expected_rate));
    if (data[OrderRateValidBit] || cycle > limit || reads >= IndexReads) break;
    csr_read(0, OrderRegPeerRate, data);
    reads++;
  end
  if (!data[OrderRateValidBit])
    tb_error($sformatf("round %0d: CC_PEER_RATE of peer %0d not valid %0d cycles after the index write", round,
                       peer, cycle - start));
  else if (reads == 1) cover_hit("peer_rate_valid_at_first_read");
endtask

task automatic test_peer_rate_index();
  int rate;
  order_peer_setup(0);
  peer_program(IndexFloor, 0, IndexWindow, IndexPeriod);
  peer_set_mode(CcPeer);

  // Peer 9 marked down to its floor, where STEP 0 keeps it
  peer_mark(64'(1) << IndexMarkedPeer);
  index_traffic_on = 1;
  fork
    index_traffic();
  join_none
  peer_wait_floor(IndexMarkedPeer, IndexFloor, "peer_rate_index");
  peer_mark('0);
  index_traffic_on = 0;
  wait fork;
  wait_drain();
  peer_rate(IndexFreePeer, rate);
  if (rate != RateOne) tb_error($sformatf("peer %0d, never marked, at rate %0d", IndexFreePeer, rate));
  peer_rate(IndexMarkedPeer, rate);
  if (rate != IndexFloor) tb_error($sformatf("peer %0d at rate %0d after the marks", IndexMarkedPeer, rate));

  // The index alternates, each write at another point of the sweep
  for (int round = 0; round < IndexRounds; round++) begin
    bit to_free = round % 2 == 0;
    wait_cycles($urandom_range(EpochCycles));
    index_switch(to_free ? IndexFreePeer : IndexMarkedPeer, to_free ? RateOne : IndexFloor, round);
  end
endtask

`define TL_FAULT_TEST(NAME, CALL) \
  initial begin \
    wait (test_started); \
    if (test_name == NAME) begin \
      test_matches++; \
      CALL; \
      test_done = 1; \
    end \
  end

`TL_FAULT_TEST("atomic_read_order", test_atomic_read_order())
`TL_FAULT_TEST("atomic_compare_upper", test_atomic_compare_upper())
`TL_FAULT_TEST("local_errors_same_cycle", test_local_errors_same_cycle())
`TL_FAULT_TEST("peer_rate_index", test_peer_rate_index())

`undef TL_FAULT_TEST
