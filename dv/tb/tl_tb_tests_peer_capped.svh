// Per-peer mode: a limited peer's read on a capped port's own list

// Port 3 has eight lines of response room, two 256-byte reads. Its master
// keeps six reads queued, one in three on ID 1 to A and the others on IDs 2
// to 5 to B, all in class 1. Port 0 reads from A and port 1 from B. Once A
// is at its floor, a front of A's list from port 3 can find the port's room
// taken by its reads to B, and is then moved to port 3's read list, where it
// waits for A's bucket. Port 3's reads to B must still keep their rate, with
// only ID 1 waiting for A.
localparam int unsigned OwnListPeerA = 30;
localparam int unsigned OwnListPeerB = 31;
localparam int unsigned OwnListShift = 4;
localparam int unsigned OwnListPort = 3;
localparam int unsigned OwnListReaderA = 0;
localparam int unsigned OwnListReaderB = 1;
localparam int unsigned OwnListLines = 8;
localparam int unsigned OwnListFloor = 16;
localparam int unsigned OwnListStep = 16;
localparam int unsigned OwnListClass = 1;
localparam int unsigned OwnListQueued = 6;
localparam int unsigned OwnListSlots = 3;
localparam int unsigned OwnListLimitedId = 1;
localparam int unsigned OwnListLimitedOpen = 16;
localparam int unsigned OwnListFirstFreeId = 2;
localparam int unsigned OwnListFreeIds = 4;
localparam int unsigned OwnListOtherIds = 4;
localparam int unsigned OwnListReference = 10000;
localparam int unsigned OwnListWindow = 12000;
localparam int unsigned OwnListSampleCycles = 1000;
localparam logic [NumIds-1:0] OwnListFreeMask = 16'h003c;
localparam logic [ApbDataWidth-1:0] OwnListCcCtrl = 32'h0000_0012;

bit own_list_on;
tl_txn own_list_txns[NumPorts][$];

// Port 0 reads from A, port 1 from B, port 3 as above. An ID 1 slot that
// finds 16 reads of ID 1 open goes to B, so the master never stops for A.
task automatic own_list_source(int port);
  int n = 0;
  int free_turn = 0;
  while (own_list_on && !hung()) begin
    if (ar_fifo[0][port].size() < OwnListQueued) begin
      int id;
      int peer;
      tl_txn txn;
      if (port == OwnListReaderA) begin
        id = n % OwnListOtherIds;
        peer = OwnListPeerA;
      end else if (port == OwnListReaderB) begin
        id = n % OwnListOtherIds;
        peer = OwnListPeerB;
      end else if (n % OwnListSlots == 0 &&
                   read_queue[0][port][OwnListLimitedId].size() < OwnListLimitedOpen) begin
        id = OwnListLimitedId;
        peer = OwnListPeerA;
      end else begin
        id = OwnListFirstFreeId + free_turn % OwnListFreeIds;
        peer = OwnListPeerB;
        free_turn++;
      end
      txn = peer_request(port, KindRead, id, peer, port + 1, LinesPerBlock, OwnListClass);
      peer_submit(txn);
      own_list_txns[port].push_back(txn);
      n++;
    end
    @(posedge clk);
  end
endtask

function automatic longint unsigned own_list_bytes(int port, logic [NumIds-1:0] ids);
  longint unsigned bytes = 0;
  for (int id = 0; id < NumIds; id++) if (ids[id]) bytes += peer_id_bytes[port][id];
  return bytes;
endfunction

// Bytes per cycle at the far memory over one window
typedef struct {
  real port3_b;
  real port3_a;
  real port0_a;
  real port1_b;
} own_list_rates_t;

task automatic own_list_measure(int cycles, output own_list_rates_t rates);
  longint unsigned port3_b = own_list_bytes(OwnListPort, OwnListFreeMask);
  longint unsigned port3_a = own_list_bytes(OwnListPort, NumIds'(1) << OwnListLimitedId);
  longint unsigned port0_a = own_list_bytes(OwnListReaderA, '1);
  longint unsigned port1_b = own_list_bytes(OwnListReaderB, '1);
  wait_cycles(cycles);
  rates.port3_b = real'(own_list_bytes(OwnListPort, OwnListFreeMask) - port3_b) / real'(cycles);
  rates.port3_a = real'(own_list_bytes(OwnListPort, NumIds'(1) << OwnListLimitedId) - port3_a) / real'(cycles);
  rates.port0_a = real'(own_list_bytes(OwnListReaderA, '1) - port0_a) / real'(cycles);
  rates.port1_b = real'(own_list_bytes(OwnListReaderB, '1) - port1_b) / real'(cycles);
endtask

// DEFER_STATUS once per sample period of the window
bit own_list_sampling;
logic [ApbDataWidth-1:0] own_list_status[$];

task automatic own_list_sample();
  own_list_status.delete();
  while (own_list_sampling) begin
    logic [ApbDataWidth-1:0] status;
    peer_status(status);
    own_list_status.push_back(status);
    wait_cycles(OwnListSampleCycles);
  end
endtask

task automatic test_peer_capped_port_list();
  order_peer_stream no_streams[$];
  own_list_rates_t reference;
  own_list_rates_t measured;
  class_count_t deferrals_start;
  class_count_t deferrals_end;
  int ports[$] = '{OwnListReaderA, OwnListReaderB, OwnListPort};
  int rate;
  string samples = "";
  int unsigned list_busy = 0;
  longint unsigned previous_done = 0;
  int unsigned errors = error_count;

  order_peer_setup(OwnListShift);
  csr_write(0, RegPortCap + 12'(4 * OwnListPort), 32'(OwnListLines));
  csr_expect(0, RegPortCap + 12'(4 * OwnListPort), 32'(OwnListLines), "PORT_CAP of port 3");
  csr_write(0, RegCcStep, (32'(OwnListFloor) << 16) | 32'(OwnListStep));
  csr_expect(0, RegCcStep, (32'(OwnListFloor) << 16) | 32'(OwnListStep), "CC_STEP");
  peer_set_mode(CcPeer);
  csr_expect(0, RegCcCtrl, OwnListCcCtrl, "CC_CTRL");

  own_list_on = 1;
  foreach (ports[i]) begin
    fork
      automatic int port = ports[i];
      own_list_source(port);
    join_none
  end

  // A at full rate
  wait_cycles(PeerSettleCycles);
  own_list_measure(OwnListReference, reference);
  $display("MEASURE peer_capped_port_list before: port 3 to B %.3f, port 3 ID 1 to A %.3f, port 0 to A %.3f, port 1 to B %.3f bytes per cycle",
           reference.port3_b, reference.port3_a, reference.port0_a, reference.port1_b);

  // A marked down to its floor
  peer_mark(PeerCount'(1) << OwnListPeerA);
  peer_wait_floor(OwnListPeerA, OwnListFloor, "peer_capped_port_list");
  wait_cycles(PeerSettleCycles);

  read_class_counters(RegDeferrals, deferrals_start);
  own_list_sampling = 1;
  fork
    own_list_sample();
    begin
      own_list_measure(OwnListWindow, measured);
      own_list_sampling = 0;
    end
  join
  read_class_counters(RegDeferrals, deferrals_end);
  peer_rate(OwnListPeerA, rate);
  if (rate != OwnListFloor)
    tb_error($sformatf("peer A at rate %0d after the window, expected its floor %0d", rate, OwnListFloor));

  foreach (own_list_status[i]) begin
    samples = {samples, $sformatf(" %h", own_list_status[i][9:0])};
    if (own_list_status[i][defer_bit(OwnListPort, KindRead)]) list_busy++;
  end
  $display("MEASURE peer_capped_port_list DEFER_STATUS every %0d cycles:%s", OwnListSampleCycles, samples);
  $display("MEASURE peer_capped_port_list port 3 read list busy in %0d of %0d samples, %0d class 1 deferrals",
           list_busy, own_list_status.size(), deferrals_end[OwnListClass] - deferrals_start[OwnListClass]);
  $display("MEASURE peer_capped_port_list after: port 3 to B %.3f, port 3 ID 1 to A %.3f, port 0 to A %.3f, port 1 to B %.3f bytes per cycle",
           measured.port3_b, measured.port3_a, measured.port0_a, measured.port1_b);
  $display("MEASURE peer_capped_port_list port 1 to B %.3f bytes per cycle, %.3f before, ratio %.3f", measured.port1_b,
           reference.port1_b, reference.port1_b == 0.0 ? 0.0 : measured.port1_b / reference.port1_b);

  if (deferrals_end[OwnListClass] == deferrals_start[OwnListClass])
    tb_error("no class 1 read was deferred with A at its floor, so A did not hold ID 1");
  else cover_hit("peer_capped_port_list_deferred");
  if (peer_check_kept("peer_capped_port_list port 3 to B", measured.port3_b, reference.port3_b))
    cover_hit("peer_capped_port_list_kept");

  own_list_on = 0;
  peer_mark('0);
  peer_set_mode(CcOff);
  peer_finish(no_streams, "after peer_capped_port_list");

  // ID 1's reads answered in request order
  foreach (own_list_txns[OwnListPort][i]) begin
    tl_txn txn = own_list_txns[OwnListPort][i];
    if (txn.id != OwnListLimitedId) continue;
    if (txn.done_cycle == 0) continue;
    if (txn.done_cycle < previous_done)
      tb_error($sformatf("%s answered in cycle %0d, before an older read of ID 1 (cycle %0d)", txn.describe(),
                         txn.done_cycle, previous_done));
    previous_done = txn.done_cycle;
  end
  if (error_count == errors) cover_hit("peer_capped_port_list");
endtask

`define TL_PEER_CAPPED_TEST(NAME, CALL) \
  initial begin \
    wait (test_started); \
    if (test_name == NAME) begin \
      test_matches++; \
      CALL; \
      test_done = 1; \
    end \
  end

`TL_PEER_CAPPED_TEST("peer_capped_port_list", test_peer_capped_port_list())

`undef TL_PEER_CAPPED_TEST
