// Request queue minimums at and over the pool size, raised and lowered

localparam int unsigned MinPoolHeaders = 512;
localparam int unsigned MinPoolBlocks = 128;
localparam int unsigned MinBurstPieces = 16;
localparam logic [ApbDataWidth-1:0] MinResetValue = 32'h0040_4010;
localparam int unsigned MinSettleCycles = 3000;
localparam int unsigned MinAcceptLimit = 2000;
localparam int unsigned MinInForce = 5;

// The Register Map lets a class below its minimum be granted from free space
// at once. With the charges in flight counted in full that is one burst about
// every four cycles, so 400 cycles cover 44 bursts with room to spare.
localparam int unsigned MinOwnWindow = 400;

// ---------------------------------------------------------------------
// Reservation model with a minimum per class
// ---------------------------------------------------------------------

int min_headers[NumClasses];
int min_blocks[NumClasses];
int min_write_headers[NumClasses];
int min_reads_held[NumClasses];
int min_writes_held[NumClasses];
int min_blocks_held[NumClasses];

function automatic int min_max(int a, int b);
  return a > b ? a : b;
endfunction

function automatic int min_min(int a, int b);
  return a < b ? a : b;
endfunction

function automatic void min_set(int cls, logic [ApbDataWidth-1:0] value);
  min_headers[cls] = int'(value[8:0]);
  min_blocks[cls] = int'(value[18:12]);
  min_write_headers[cls] = int'(value[28:20]);
endfunction

function automatic void min_clear();
  for (int cls = 0; cls < NumClasses; cls++) begin
    min_set(cls, MinResetValue);
    min_reads_held[cls] = 0;
    min_writes_held[cls] = 0;
    min_blocks_held[cls] = 0;
  end
endfunction

function automatic int min_rest(int cls);
  return min_reads_held[cls] + min_writes_held[cls] -
      min_min(min_writes_held[cls], min_write_headers[cls]);
endfunction

// Follows Tartu-LSL Specification, Request queue, Reservations
function automatic bit min_fits(int cls, bit write, int pieces);
  int header_pool = MinPoolHeaders;
  int block_pool = MinPoolBlocks;
  int shared_headers = 0;
  int shared_blocks = 0;
  int all_headers = 0;
  int all_blocks = 0;
  int own_headers;
  int own_blocks;

  for (int other = 0; other < NumClasses; other++) begin
    header_pool -= min_headers[other] + min_write_headers[other];
    block_pool -= min_blocks[other];
    shared_headers += min_max(0, min_rest(other) - min_headers[other]);
    shared_blocks += min_max(0, min_blocks_held[other] - min_blocks[other]);
    all_headers += min_reads_held[other] + min_writes_held[other];
    all_blocks += min_blocks_held[other];
  end
  header_pool = min_max(0, header_pool);
  block_pool = min_max(0, block_pool);

  own_headers = min_max(0, min_headers[cls] - min_rest(cls));
  if (write) own_headers += min_max(0, min_write_headers[cls] - min_writes_held[cls]);
  own_blocks = min_max(0, min_blocks[cls] - min_blocks_held[cls]);

  if (min_max(0, pieces - own_headers) > min_max(0, header_pool - shared_headers)) return 0;
  if (all_headers + pieces > MinPoolHeaders) return 0;
  if (write) begin
    if (min_max(0, pieces - own_blocks) > min_max(0, block_pool - shared_blocks)) return 0;
    if (all_blocks + pieces > MinPoolBlocks) return 0;
  end
  return 1;
endfunction

// Bursts of one port in order, up to the first that does not fit. Bursts
// already accepted are skipped, so the model can be run again after a
// register change.
function automatic int min_take_in_order(tl_txn txns[$], int first);
  for (int i = first; i < txns.size(); i++) begin
    bit write = txns[i].kind == KindWrite;
    int pieces = burst_pieces(txns[i]);
    int cls = int'(txns[i].qos[ClassWidth-1:0]);
    if (!min_fits(cls, write, pieces)) return i;
    if (write) begin
      min_writes_held[cls] += pieces;
      min_blocks_held[cls] += pieces;
    end else begin
      min_reads_held[cls] += pieces;
    end
  end
  return txns.size();
endfunction

task automatic min_write(int cls, logic [ApbDataWidth-1:0] value);
  csr_write(0, RegRqMin + 12'(4 * cls), value);
  min_set(cls, value);
  wait_cycles(MinInForce);
endtask

task automatic min_expect(string what, tl_txn txns[$], int expected);
  int seen = accepted_count(txns);
  tb_info($sformatf("%s: %0d of %0d accepted, the reservation rule allows %0d", what, seen,
                    txns.size(), expected));
  if (seen != expected)
    tb_error($sformatf("%s: %0d accepted with nothing granted, the reservation rule allows %0d",
                       what, seen, expected));
endtask

function automatic tl_txn min_single(int port, txn_kind_e kind, int n, int cls);
  return make_txn(0, port, kind, n % NumIds, region_base(port) + addr_t'(BlockBytes) * addr_t'(n),
                  0, 6, BurstIncr, cls);
endfunction

// Link disabled from reset, so the queue grants nothing and holds all it takes
task automatic min_hold_link();
  csr_write(0, RegLinkCtrl, link_ctrl_fields(WidthX4, WidthX4, DefaultRetrainCount, 0));
  for (int cls = 0; cls < NumClasses; cls++) csr_write(0, RegRqMin + 12'(4 * cls), MinResetValue);
  for (int port = 0; port < NumPorts; port++) begin
    wvalid_percent[0][port] = 100;
    bready_percent[0][port] = 100;
    rready_percent[0][port] = 100;
  end
  min_clear();
endtask

task automatic min_release();
  csr_write(0, RegLinkCtrl, link_ctrl_fields(WidthX4, WidthX4, DefaultRetrainCount));
  wait_link_up();
  wait_drain();
endtask

// ---------------------------------------------------------------------
// Block minimums adding up to the pool
// ---------------------------------------------------------------------

localparam logic [ApbDataWidth-1:0] FullBlocksMin0 = 32'h0046_4010;
localparam addr_t FullBlocksAddress = addr_t'(32'h0001_0000);

// Class 0 keeps 100 blocks and the other classes their 4, so the shared
// pool has no block left. A class 1 write of five pieces and a 4 KiB write
// of class 3 must still be accepted and complete, because a burst of 16
// pieces always fits.
task automatic test_space_min_full_blocks();
  logic [ApbDataWidth-1:0] value;
  tl_txn five_pieces;
  tl_txn four_beats;
  tl_txn sixteen_pieces;
  tl_txn txns[$];

  for (int port = 0; port < NumPorts; port++) wvalid_percent[0][port] = 100;
  wait_link_up();
  csr_write(0, RegRqMin, FullBlocksMin0);
  csr_read(0, RegRqMin, value);
  tb_info($sformatf("RQ_MIN[0] reads %h after writing %h", value, FullBlocksMin0));
  wait_cycles(MinInForce);

  four_beats = make_txn(0, 2, KindWrite, 2, region_base(2), 3, 6, BurstIncr, 2);
  five_pieces = make_txn(0, 1, KindWrite, 1, FullBlocksAddress, 19, 6, BurstIncr, 1);
  sixteen_pieces = make_txn(0, 3, KindWrite, 3, region_base(3), 63, 6, BurstIncr, 3);
  txns = '{four_beats, five_pieces, sixteen_pieces};
  foreach (txns[i]) submit(txns[i]);
  wait_cycles(MinAcceptLimit);

  foreach (txns[i]) begin
    if (txns[i].accept_cycle == 0)
      tb_error($sformatf("port %0d: write of %0d pieces, class %0d, not accepted in %0d cycles",
                         txns[i].port, burst_pieces(txns[i]), txns[i].qos, MinAcceptLimit));
    else
      tb_info($sformatf("port %0d: write of %0d pieces accepted after %0d cycles", txns[i].port,
                        burst_pieces(txns[i]), txns[i].accept_cycle - txns[i].issue_cycle));
  end

  // The reset value lets anything still waiting go, so the test ends
  csr_write(0, RegRqMin, MinResetValue);
  wait_drain();
endtask

// ---------------------------------------------------------------------
// Minimums over the pool under random traffic
// ---------------------------------------------------------------------

localparam logic [ApbDataWidth-1:0] OverPoolMin = (32'd4 << 20) | (32'd60 << 12) | 32'd300;

// Headers of classes 0 and 1 add up to more than the 512 of the queue, and
// their blocks to 120 of 128. Every request must still be answered.
task automatic test_space_min_over_pool();
  logic [ApbDataWidth-1:0] value;
  allow_atomics = 1;
  sparse_strobes = 1;
  wait_link_up();
  for (int cls = 0; cls < 2; cls++) begin
    csr_write(0, RegRqMin + 12'(4 * cls), OverPoolMin);
    csr_read(0, RegRqMin + 12'(4 * cls), value);
    tb_info($sformatf("RQ_MIN[%0d] reads %h after writing %h", cls, value, OverPoolMin));
  end
  random_traffic(200);
  wait_traffic();
endtask

// ---------------------------------------------------------------------
// Own minimum taken while the shared pool is over-held
// ---------------------------------------------------------------------

localparam int unsigned OwnFillReads = 400;
localparam int unsigned OwnGuestBursts = 24;
localparam int unsigned OwnFillPort = 0;
localparam int unsigned OwnFillClass = 0;
localparam int unsigned OwnReadPort = 3;
localparam int unsigned OwnReadClass = 3;
localparam int unsigned OwnRaisedPort = 2;
localparam int unsigned OwnRaisedClass = 7;
localparam int unsigned OwnWritePort = 1;
localparam int unsigned OwnWriteClass = 5;
localparam logic [ApbDataWidth-1:0] OwnLentMin = 32'h0000_4000;
localparam logic [ApbDataWidth-1:0] OwnWriteMin = 32'h0040_4028;

// Class 0 fills its minimum and the shared pool with single reads. With
// +OWN_WRITES, RQ_MIN of class 5 is then raised to 40 headers and class 5
// presents single writes. Otherwise class 7 lends its headers to class 0 and
// takes them back, leaving the pool over-held by 20, and classes 3 and 7
// present single reads. Either way the guests must get their own minimums
// from free space within MinOwnWindow cycles, and no more.
task automatic test_space_min_own_first();
  tl_txn fill[$];
  tl_txn first_guests[$];
  tl_txn second_guests[$];
  int fill_taken;
  int first_expected;
  int second_expected = 0;
  bit writes = $test$plusargs("OWN_WRITES");

  raise_port_caps();
  min_hold_link();

  for (int n = 0; n < OwnFillReads; n++) begin
    tl_txn txn = min_single(OwnFillPort, KindRead, n, OwnFillClass);
    submit(txn);
    fill.push_back(txn);
  end
  fill_taken = min_take_in_order(fill, 0);
  wait_cycles(MinSettleCycles);
  min_expect("class 0 reads", fill, fill_taken);

  if (writes) begin
    min_write(OwnWriteClass, OwnWriteMin);
    fill_taken = min_take_in_order(fill, fill_taken);
    for (int n = 0; n < OwnGuestBursts * 2; n++)
      first_guests.push_back(min_single(OwnWritePort, KindWrite, n, OwnWriteClass));
  end else begin
    min_write(OwnRaisedClass, OwnLentMin);
    fill_taken = min_take_in_order(fill, fill_taken);
    wait_cycles(MinSettleCycles);
    min_expect("class 0 reads with class 7 lending its headers", fill, fill_taken);
    min_write(OwnRaisedClass, MinResetValue);
    fill_taken = min_take_in_order(fill, fill_taken);
    for (int n = 0; n < OwnGuestBursts; n++) begin
      first_guests.push_back(min_single(OwnReadPort, KindRead, n, OwnReadClass));
      second_guests.push_back(min_single(OwnRaisedPort, KindRead, n, OwnRaisedClass));
    end
  end

  first_expected = min_take_in_order(first_guests, 0);
  second_expected = min_take_in_order(second_guests, 0);
  foreach (first_guests[i]) submit(first_guests[i]);
  foreach (second_guests[i]) submit(second_guests[i]);
  wait_cycles(MinOwnWindow);

  if (writes) begin
    min_expect("class 5 writes", first_guests, first_expected);
  end else begin
    min_expect("class 3 reads", first_guests, first_expected);
    min_expect("class 7 reads", second_guests, second_expected);
  end
  min_expect("class 0 reads, pool over-held", fill, fill_taken);

  min_release();
endtask

// ---------------------------------------------------------------------
// Minimum lowered while the shared pool is full
// ---------------------------------------------------------------------

localparam int unsigned LowerFillPort = 0;
localparam int unsigned LowerFillClass = 0;
localparam int unsigned LowerPort = 3;
localparam int unsigned LowerClass = 3;
localparam int unsigned LowerFillWrites = 110;
localparam logic [ApbDataWidth-1:0] LowerHeadersMin = 32'h0040_400a;
localparam logic [ApbDataWidth-1:0] LowerBlocksMin = 32'h0040_2010;

// Class 0 fills its minimum and the shared pool, reads of class 3 or with
// +LOWER_BLOCKS writes of class 3 fill its own minimum, and RQ_MIN of class
// 3 is then lowered (HEADERS from 16 to 10, or BLOCKS from 4 to 2). The
// excess of class 3 now counts in the shared pool, which stays full.
task automatic test_space_min_lowered();
  tl_txn fill[$];
  tl_txn own[$];
  int fill_taken;
  int own_taken;
  bit blocks = $test$plusargs("LOWER_BLOCKS");
  txn_kind_e kind = blocks ? KindWrite : KindRead;
  int fill_count = blocks ? LowerFillWrites : 400;

  raise_port_caps();
  min_hold_link();

  for (int n = 0; n < fill_count; n++) begin
    tl_txn txn = min_single(LowerFillPort, kind, n, LowerFillClass);
    submit(txn);
    fill.push_back(txn);
  end
  fill_taken = min_take_in_order(fill, 0);
  wait_cycles(MinSettleCycles);
  min_expect("class 0, filling the pool", fill, fill_taken);

  for (int n = 0; n < 24; n++) own.push_back(min_single(LowerPort, kind, n, LowerClass));
  own_taken = min_take_in_order(own, 0);
  foreach (own[i]) submit(own[i]);
  wait_cycles(MinSettleCycles);
  min_expect("class 3, filling its minimum", own, own_taken);

  min_write(LowerClass, blocks ? LowerBlocksMin : LowerHeadersMin);
  fill_taken = min_take_in_order(fill, fill_taken);
  own_taken = min_take_in_order(own, own_taken);
  wait_cycles(MinSettleCycles);
  min_expect("class 0 after the lowering", fill, fill_taken);
  min_expect("class 3 after the lowering", own, own_taken);

  min_release();
endtask

// ---------------------------------------------------------------------
// Random minimums under random traffic
// ---------------------------------------------------------------------

localparam int unsigned RandomMinGap = 150;

bit random_min_on;

// Every write keeps the sums of the minimums a burst of 16 pieces below the
// pools, so a class without a minimum still fits its largest burst.
task automatic random_min_writer();
  while (random_min_on) begin
    int cls = $urandom_range(NumClasses - 1);
    int header_room = MinPoolHeaders - MinBurstPieces;
    int block_room = MinPoolBlocks - MinBurstPieces;
    int headers;
    int write_headers;
    int blocks;
    for (int other = 0; other < NumClasses; other++) begin
      if (other == cls) continue;
      header_room -= min_headers[other] + min_write_headers[other];
      block_room -= min_blocks[other];
    end
    headers = $urandom_range(min_min(header_room, 160));
    write_headers = $urandom_range(min_min(header_room - headers, 32));
    blocks = $urandom_range(min_min(block_room, 40));
    min_write(cls, (32'(write_headers) << 20) | (32'(blocks) << 12) | 32'(headers));
    wait_cycles($urandom_range(RandomMinGap));
  end
endtask

// Atomics are left out. The memory model counts an atomic with data twice
// between the start of its R and the handshake of its B, which the long
// memory latency here makes reach the master's limit of 64.
task automatic test_space_min_random();
  sparse_strobes = 1;
  port_outstanding_limit = 64;
  raise_port_caps();
  min_clear();
  for (int inst = 0; inst < NumInst; inst++) begin
    mem_latency[inst] = 400;
    mem_jitter[inst] = 200;
  end
  wait_link_up();
  random_min_on = 1;
  fork
    random_min_writer();
    begin
      random_traffic(500);
      wait_traffic();
      random_min_on = 0;
    end
  join
endtask

`define TL_SPACE_MIN_TEST(NAME, CALL) \
  initial begin \
    wait (test_started); \
    if (test_name == NAME) begin \
      test_matches++; \
      CALL; \
      test_done = 1; \
    end \
  end

`TL_SPACE_MIN_TEST("space_min_full_blocks", test_space_min_full_blocks())
`TL_SPACE_MIN_TEST("space_min_over_pool", test_space_min_over_pool())
`TL_SPACE_MIN_TEST("space_min_own_first", test_space_min_own_first())
`TL_SPACE_MIN_TEST("space_min_lowered", test_space_min_lowered())
`TL_SPACE_MIN_TEST("space_min_random", test_space_min_random())

`undef TL_SPACE_MIN_TEST
