// Request queue space taken at the AXI handshake

localparam int unsigned SpaceHeaders = 512;
localparam int unsigned SpaceBlocks = 128;
localparam int unsigned SpaceMinHeaders = 16;
localparam int unsigned SpaceMinBlocks = 4;
localparam int unsigned SpaceMinWriteHeaders = 4;
localparam int unsigned SpaceFillPorts = 3;
localparam int unsigned SpaceGuestPort = 3;
localparam int unsigned SpaceSettleCycles = 3000;
localparam int unsigned SpaceHoldCycles = 3000;

// ---------------------------------------------------------------------
// Reservation rule of the request queue
// ---------------------------------------------------------------------

// Headers and blocks per class, counted from the AXI handshake while
// nothing can be granted
int space_reads[NumClasses];
int space_writes[NumClasses];
int space_blocks[NumClasses];

function automatic int space_max(int a, int b);
  return a > b ? a : b;
endfunction

function automatic void space_clear();
  for (int cls = 0; cls < NumClasses; cls++) begin
    space_reads[cls] = 0;
    space_writes[cls] = 0;
    space_blocks[cls] = 0;
  end
endfunction

function automatic int space_rest(int cls);
  int covered = space_writes[cls] < SpaceMinWriteHeaders ? space_writes[cls] : SpaceMinWriteHeaders;
  return space_reads[cls] + space_writes[cls] - covered;
endfunction

function automatic int space_shared_headers();
  int used = 0;
  for (int cls = 0; cls < NumClasses; cls++) used += space_max(0, space_rest(cls) - SpaceMinHeaders);
  return used;
endfunction

function automatic int space_shared_blocks();
  int used = 0;
  for (int cls = 0; cls < NumClasses; cls++) used += space_max(0, space_blocks[cls] - SpaceMinBlocks);
  return used;
endfunction

// A burst fits when its class can cover all of its headers, and for a write
// all of its blocks, from its own minimums and the shared pool together
function automatic bit space_fits(int cls, bit write, int headers, int blocks);
  int header_pool = space_max(0, SpaceHeaders - NumClasses * (SpaceMinHeaders + SpaceMinWriteHeaders));
  int block_pool = space_max(0, SpaceBlocks - NumClasses * SpaceMinBlocks);
  int own_headers = space_max(0, SpaceMinHeaders - space_rest(cls));
  if (write) own_headers += space_max(0, SpaceMinWriteHeaders - space_writes[cls]);
  if (headers > own_headers + space_max(0, header_pool - space_shared_headers())) return 0;
  if (write && blocks > space_max(0, SpaceMinBlocks - space_blocks[cls]) +
      space_max(0, block_pool - space_shared_blocks()))
    return 0;
  return 1;
endfunction

function automatic void space_take(int cls, bit write, int headers, int blocks);
  if (write) begin
    space_writes[cls] += headers;
    space_blocks[cls] += blocks;
  end else begin
    space_reads[cls] += headers;
  end
endfunction

// Pieces of an INCR burst, one per 256-byte block it touches
function automatic int burst_pieces(tl_txn txn);
  int pieces = 0;
  addr_t last_block = '1;
  for (int beat = 0; beat < txn.beats(); beat++) begin
    addr_t block = beat_address(txn.addr, txn.len, txn.size, txn.burst, beat) >> BlockOffsetWidth;
    if (pieces == 0 || block != last_block) pieces++;
    last_block = block;
  end
  return pieces;
endfunction

// Bursts of one port are accepted in order, so the model takes them in
// order up to the first that does not fit. Returns how many should be accepted.
function automatic int space_expect_in_order(tl_txn txns[$]);
  foreach (txns[i]) begin
    bit write = txns[i].kind == KindWrite;
    int pieces = burst_pieces(txns[i]);
    int cls = int'(txns[i].qos[ClassWidth-1:0]);
    if (!space_fits(cls, write, pieces, write ? pieces : 0)) return i;
    space_take(cls, write, pieces, write ? pieces : 0);
  end
  return txns.size();
endfunction

function automatic int accepted_count(tl_txn txns[$]);
  int count = 0;
  foreach (txns[i]) if (txns[i].accept_cycle != 0) count++;
  return count;
endfunction

// ---------------------------------------------------------------------
// Link held down
// ---------------------------------------------------------------------

// Endpoint 0 keeps its link disabled from reset, so no grant is made and
// the request queue holds everything that it accepts.
task automatic space_hold_link();
  logic [ApbDataWidth-1:0] minimum = (32'(SpaceMinWriteHeaders) << 20) |
      (32'(SpaceMinBlocks) << 12) | 32'(SpaceMinHeaders);
  csr_write(0, RegLinkCtrl, link_ctrl_fields(WidthX4, WidthX4, DefaultRetrainCount, 0));
  for (int cls = 0; cls < NumClasses; cls++) csr_write(0, RegRqMin + 12'(4 * cls), minimum);
  for (int port = 0; port < NumPorts; port++) begin
    wvalid_percent[0][port] = 100;
    bready_percent[0][port] = 100;
    rready_percent[0][port] = 100;
  end
  space_clear();
endtask

task automatic space_expect(string what, tl_txn txns[$], int expected);
  int seen = accepted_count(txns);
  tb_info($sformatf("%s: %0d of %0d bursts accepted, space for %0d", what, seen, txns.size(),
                    expected));
  if (seen != expected)
    tb_error($sformatf("%s: %0d bursts accepted with the link held, the reservation rule allows %0d",
                       what, seen, expected));
endtask

// The link comes up, the queue drains and every burst held back must then
// be accepted and completed
task automatic space_release(tl_txn waiting[$]);
  longint unsigned released = cycle;
  longint unsigned first = 0;
  csr_write(0, RegLinkCtrl, link_ctrl_fields(WidthX4, WidthX4, DefaultRetrainCount));
  wait_link_up();
  wait_drain();
  foreach (waiting[i]) begin
    if (waiting[i].accept_cycle != 0 && waiting[i].accept_cycle < released)
      tb_error($sformatf("%s: accepted at %0d, before the link was enabled at %0d",
                         waiting[i].describe(), waiting[i].accept_cycle, released));
    if (waiting[i].accept_cycle != 0 && (first == 0 || waiting[i].accept_cycle < first))
      first = waiting[i].accept_cycle;
  end
  if (waiting.size() != 0 && first != 0)
    tb_info($sformatf("first held burst accepted %0d cycles after the link was enabled",
                      first - released));
endtask

// ---------------------------------------------------------------------
// Writes
// ---------------------------------------------------------------------

localparam int unsigned SpaceWriteFillPerPort = 40;
localparam int unsigned SpaceWriteFillClass = 0;
localparam int unsigned SpaceWriteGuestClass = 1;
localparam int unsigned SpaceReadGuestClass = 2;
localparam int unsigned SpaceReadGuests = 8;

// Class 0 fills its minimum and the whole shared pool of blocks with
// 256-byte writes on ports 0 to 2. On port 3, class 1 then has room for a
// 768-byte write from its own blocks but not for the 512-byte write after
// it, and class 2 reads of 1 KiB must all be taken.
task automatic test_rq_accept_writes();
  tl_txn fill[$];
  tl_txn guests[$];
  tl_txn readers[$];
  tl_txn waiting[$];
  int fill_expected;
  int guest_expected;
  int reader_expected;

  // Port caps at the queue's size, so only the class reservations limit
  raise_port_caps();

  space_hold_link();

  for (int n = 0; n < SpaceWriteFillPerPort; n++)
    for (int port = 0; port < SpaceFillPorts; port++) begin
      tl_txn txn = make_txn(0, port, KindWrite, n % NumIds,
                            region_base(port) + addr_t'(BlockBytes) * addr_t'(n), 3, 6, BurstIncr,
                            SpaceWriteFillClass);
      submit(txn);
      fill.push_back(txn);
    end
  fill_expected = space_expect_in_order(fill);
  wait_cycles(SpaceSettleCycles);

  guests.push_back(make_txn(0, SpaceGuestPort, KindWrite, 0, region_base(SpaceGuestPort), 11, 6,
                            BurstIncr, SpaceWriteGuestClass));
  guests.push_back(make_txn(0, SpaceGuestPort, KindWrite, 1, region_base(SpaceGuestPort) + 1024, 7, 6,
                            BurstIncr, SpaceWriteGuestClass));
  for (int n = 0; n < SpaceReadGuests; n++)
    readers.push_back(make_txn(0, SpaceGuestPort, KindRead, 8 + n,
                               region_base(SpaceGuestPort) + addr_t'(64 * 1024 + 1024 * n), 15, 6,
                               BurstIncr, SpaceReadGuestClass));
  foreach (guests[i]) submit(guests[i]);
  foreach (readers[i]) submit(readers[i]);
  guest_expected = space_expect_in_order(guests);
  reader_expected = space_expect_in_order(readers);
  wait_cycles(SpaceHoldCycles);

  space_expect("class 0 writes of 256 bytes, ports 0 to 2", fill, fill_expected);
  space_expect("class 1 writes of 768 and 512 bytes, port 3", guests, guest_expected);
  space_expect("class 2 reads of 1 KiB, port 3", readers, reader_expected);
  if (fill_expected < fill.size() && accepted_count(fill) == fill_expected &&
      accepted_count(guests) == guest_expected && accepted_count(readers) == reader_expected)
    cover_hit("rq_accept_write_refused");

  foreach (fill[i]) if (fill[i].accept_cycle == 0) waiting.push_back(fill[i]);
  foreach (guests[i]) if (guests[i].accept_cycle == 0) waiting.push_back(guests[i]);
  space_release(waiting);
endtask

// ---------------------------------------------------------------------
// Reads
// ---------------------------------------------------------------------

localparam int unsigned SpaceReadFillPerPort = 140;
localparam int unsigned SpaceReadFillClass = 2;
localparam int unsigned SpaceReadOwnClass = 3;
localparam int unsigned SpaceReadSingles = 11;

// Class 2 fills its minimum and the whole shared pool of headers with
// 64-byte reads on ports 0 to 2. On port 3, class 3 then has 16 headers of
// its own: a 1 KiB read (four pieces) and 11 single reads fit, the 512-byte
// read after them does not, and two writes of class 3 still go in on the
// headers kept for writes.
task automatic test_rq_accept_reads();
  tl_txn fill[$];
  tl_txn own[$];
  tl_txn writes[$];
  tl_txn waiting[$];
  int fill_expected;
  int own_expected;
  int write_expected;
  addr_t base = region_base(SpaceGuestPort);

  // Port caps at the queue's size, so only the class reservations limit
  raise_port_caps();

  space_hold_link();

  for (int n = 0; n < SpaceReadFillPerPort; n++)
    for (int port = 0; port < SpaceFillPorts; port++) begin
      tl_txn txn = make_txn(0, port, KindRead, n % NumIds,
                            region_base(port) + addr_t'(LineBytes) * addr_t'(n), 0, 6, BurstIncr,
                            SpaceReadFillClass);
      submit(txn);
      fill.push_back(txn);
    end
  fill_expected = space_expect_in_order(fill);
  wait_cycles(SpaceSettleCycles);

  own.push_back(make_txn(0, SpaceGuestPort, KindRead, 0, base, 15, 6, BurstIncr, SpaceReadOwnClass));
  for (int n = 0; n < SpaceReadSingles; n++)
    own.push_back(make_txn(0, SpaceGuestPort, KindRead, 1 + n, base + addr_t'(4096 + 64 * n), 0, 6,
                           BurstIncr, SpaceReadOwnClass));
  own.push_back(make_txn(0, SpaceGuestPort, KindRead, 13, base + 8192, 7, 6, BurstIncr,
                         SpaceReadOwnClass));
  own.push_back(make_txn(0, SpaceGuestPort, KindRead, 14, base + 12288, 0, 6, BurstIncr,
                         SpaceReadOwnClass));
  for (int n = 0; n < 2; n++)
    writes.push_back(make_txn(0, SpaceGuestPort, KindWrite, n, base + addr_t'(16384 + 256 * n), 3, 6,
                              BurstIncr, SpaceReadOwnClass));
  foreach (own[i]) submit(own[i]);
  foreach (writes[i]) submit(writes[i]);
  own_expected = space_expect_in_order(own);
  write_expected = space_expect_in_order(writes);
  wait_cycles(SpaceHoldCycles);

  space_expect("class 2 reads of 64 bytes, ports 0 to 2", fill, fill_expected);
  space_expect("class 3 reads of 1 KiB, 64 and 512 bytes, port 3", own, own_expected);
  space_expect("class 3 writes of 256 bytes, port 3", writes, write_expected);
  if (fill_expected < fill.size() && accepted_count(fill) == fill_expected &&
      accepted_count(own) == own_expected && accepted_count(writes) == write_expected)
    cover_hit("rq_accept_read_refused");

  foreach (fill[i]) if (fill[i].accept_cycle == 0) waiting.push_back(fill[i]);
  foreach (own[i]) if (own[i].accept_cycle == 0) waiting.push_back(own[i]);
  space_release(waiting);
endtask

// ---------------------------------------------------------------------
// Minimums that would leave less than a 4 KiB burst shared
// ---------------------------------------------------------------------

localparam logic [ApbDataWidth-1:0] SpaceClampWritten = 32'h0046_4010;
localparam logic [ApbDataWidth-1:0] SpaceClampStored = 32'h0045_4010;
localparam int unsigned SpaceClampWaitCycles = 2000;

// Class 0 asks for 100 blocks of its own beside the 28 of the other
// classes at their reset values. RQ_MIN keeps 16 blocks shared, so it
// stores 84, and a write of five pieces of class 1, which has four blocks
// of its own, is accepted and completed beside a write of class 2.
task automatic test_rq_min_clamp();
  tl_txn writes[$];
  csr_write(0, RegRqMin, SpaceClampWritten);
  csr_expect(0, RegRqMin, SpaceClampStored, "RQ_MIN[0] written with 100 blocks");
  wait_link_up();
  writes.push_back(make_txn(0, 1, KindWrite, 0, region_base(1) + addr_t'('h10000), 19, 6,
                            BurstIncr, 1));
  writes.push_back(make_txn(0, 2, KindWrite, 0, region_base(2) + addr_t'('h10000), 3, 6,
                            BurstIncr, 2));
  foreach (writes[i]) submit(writes[i]);
  wait_cycles(SpaceClampWaitCycles);
  foreach (writes[i])
    if (writes[i].accept_cycle == 0)
      tb_error($sformatf("%s not accepted %0d cycles after it was presented",
                         writes[i].describe(), SpaceClampWaitCycles));
  wait_drain();
endtask

initial begin
  wait (test_started);
  if (test_name == "rq_min_clamp") begin
    test_matches++;
    test_rq_min_clamp();
    test_done = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "rq_accept_writes") begin
    test_matches++;
    test_rq_accept_writes();
    test_done = 1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "rq_accept_reads") begin
    test_matches++;
    test_rq_accept_reads();
    test_done = 1;
  end
end
