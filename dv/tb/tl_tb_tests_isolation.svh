// Port isolation: stalled R and B channels, port lists and their return


localparam int unsigned DeferBusyBits = 2 * NumPorts;

// Reset caps and their floors
localparam logic [ApbDataWidth-1:0] PortHdrCapReset = 32'h0040_0080;
localparam logic [ApbDataWidth-1:0] PortLimitReset = 32'h0020_0020;
localparam logic [ApbDataWidth-1:0] PortWaitReset = 32'h0000_0400;
localparam int unsigned IsoPortWait = 1024;
localparam int unsigned IsoLineCap = 64;
localparam int unsigned IsoWriteTagCap = 32;
localparam int unsigned IsoHeaderFloor = 16;
localparam int unsigned IsoBlockFloor = 16;
localparam int unsigned IsoLineFloor = 4;

// Traffic
localparam int unsigned IsoClasses = 4;
localparam int unsigned IsoOthersOutstanding = 24;
localparam int unsigned IsoLargestBeats = 16;
localparam int unsigned IsoSlotBytes = 1024;
localparam int unsigned IsoSlots = 128;
localparam int unsigned IsoReleaseBursts = 64;
localparam int unsigned IsoOwnReads = 32;
localparam int unsigned IsoTwoStalledBursts = 400;
localparam int unsigned IsoCopyBursts = 96;

// Timing
localparam int unsigned IsoStallCycles = 2 * IsoPortWait;
localparam int unsigned IsoStallLimit = 40000;
localparam int unsigned IsoSettleCycles = 3000;
localparam int unsigned IsoWindow = 20000;
localparam int unsigned IsoDrainLimit = 100000;
localparam int unsigned IsoPollCycles = 8;
localparam int unsigned IsoAcceptCycles = 32;
localparam int unsigned IsoLinkDownCycles = 500;
localparam real IsoShareTarget = 0.90;

bit iso_others_on;
bit iso_source_on[NumPorts];
int iso_source_left[NumPorts];
tl_txn iso_others_txns[$];
tl_txn iso_stalled_txns[NumPorts][$];

// Bytes handed to each port of endpoint 0, counted as the measured traffic
// uses them (full 64-byte beats and 256-byte writes), and the cycles for
// which each address channel has been held with valid high and ready low
longint unsigned iso_port_bytes[NumPorts];
int unsigned iso_ar_blocked[NumPorts];
int unsigned iso_aw_blocked[NumPorts];

always @(posedge clk) begin
  for (int port = 0; port < NumPorts; port++) begin
    if (s_rvalid[0][port] && s_rready[0][port]) iso_port_bytes[port] += LineBytes;
    if (s_bvalid[0][port] && s_bready[0][port]) iso_port_bytes[port] += BlockBytes;
    iso_ar_blocked[port] = s_arvalid[0][port] && !s_arready[0][port] ? iso_ar_blocked[port] + 1 : 0;
    iso_aw_blocked[port] = s_awvalid[0][port] && !s_awready[0][port] ? iso_aw_blocked[port] + 1 : 0;
  end
end

// ---------------------------------------------------------------------
// Helpers
// ---------------------------------------------------------------------

function automatic void iso_setup();
  for (int port = 0; port < NumPorts; port++) begin
    wvalid_percent[0][port] = 100;
    bready_percent[0][port] = 100;
    rready_percent[0][port] = 100;
  end
endfunction

function automatic int defer_bit(int port, txn_kind_e kind);
  return 2 * port + (kind == KindRead ? 0 : 1);
endfunction

function automatic string channel_name(txn_kind_e kind);
  return kind == KindRead ? "R" : "B";
endfunction

function automatic void hold_channel(int port, txn_kind_e kind, bit hold);
  if (kind == KindRead) rready_percent[0][port] = hold ? 0 : 100;
  else bready_percent[0][port] = hold ? 0 : 100;
endfunction

task automatic iso_deferrals(output longint unsigned total);
  total = 0;
  for (int cls = 0; cls < NumClasses; cls++) begin
    logic [ApbDataWidth-1:0] count;
    csr_read(0, RegDeferrals + 12'(4 * cls), count);
    total += longint'(count);
  end
endtask

// Polls DEFER_STATUS until the list of the port and direction is busy or
// empty as asked. Returns the cycle it was seen, 0 after the limit.
task automatic iso_wait_list(int port, txn_kind_e kind, bit busy, int limit, output longint unsigned at);
  longint unsigned stop = cycle + longint'(limit);
  at = 0;
  while (cycle < stop && !hung()) begin
    logic [ApbDataWidth-1:0] status;
    bit refused;
    g_inst[0].u_apb.transfer(0, RegDeferStatus, '0, '0, status, refused);
    if (refused) begin
      tb_error("apb 0: DEFER_STATUS read refused");
      return;
    end
    if (status[defer_bit(port, kind)] == busy) begin
      at = cycle;
      return;
    end
    wait_cycles(IsoPollCycles);
  end
endtask

// 256-byte reads and writes in turn, on classes 0 to 3. The class follows
// the ID, so no ID ever changes class. A count of 0 runs until iso_others_on
// is cleared.
task automatic iso_background(int port, int count);
  int n = 0;
  int issued = 0;
  while ((count == 0 ? iso_others_on : issued < count) && !hung()) begin
    if (port_outstanding(0, port) < IsoOthersOutstanding) begin
      bit write = n % 2 == 1;
      int id = (write ? NumIds / 2 : 0) + (n / 2) % (NumIds / 2);
      addr_t addr = region_base(port) + (write ? addr_t'(RegionBytes / 2) : 0) +
          addr_t'(BlockBytes * ((n / 2) % 256));
      tl_txn txn = make_txn(0, port, write ? KindWrite : KindRead, id, addr, 3, 6, BurstIncr,
                            id % IsoClasses);
      if (lines_free(txn)) begin
        submit(txn);
        iso_others_txns.push_back(txn);
        issued++;
      end
      n++;
    end
    @(posedge clk);
  end
endtask

task automatic iso_start_others(int first_port);
  iso_others_on = 1;
  for (int port = first_port; port < NumPorts; port++) begin
    fork
      automatic int p = port;
      iso_background(p, 0);
    join_none
  end
endtask

// Bursts of 64 bytes to 1 KiB on all 16 IDs, issued back to back for as
// long as the port takes them. Each burst stays inside a 1 KiB slot, so none
// crosses 4 KiB. A source with iso_source_left above zero stops after that
// many more bursts.
task automatic iso_stall_source(int port, txn_kind_e kind);
  int slot = 0;
  addr_t base = region_base(port) + (kind == KindWrite ? addr_t'(RegionBytes / 2) : 0);
  while (iso_source_on[port] && !hung()) begin
    int queued = kind == KindRead ? ar_fifo[0][port].size() : aw_fifo[0][port].size();
    if (queued < 2) begin
      int id = $urandom_range(NumIds - 1);
      int beats = 1 << $urandom_range(4);
      tl_txn txn = make_txn(0, port, kind, id, base + addr_t'(IsoSlotBytes * (slot % IsoSlots)),
                            beats - 1, 6, BurstIncr, id % IsoClasses);
      slot++;
      // Reads may share lines, since nothing in the region is written
      if (kind == KindRead || lines_free(txn)) begin
        submit(txn);
        iso_stalled_txns[port].push_back(txn);
        if (iso_source_left[port] > 0) begin
          iso_source_left[port]--;
          if (iso_source_left[port] == 0) iso_source_on[port] = 0;
        end
      end
    end
    @(posedge clk);
  end
endtask

task automatic iso_start_source(int port, txn_kind_e kind);
  iso_source_on[port] = 1;
  iso_source_left[port] = -1;
  fork
    automatic int p = port;
    automatic txn_kind_e k = kind;
    iso_stall_source(p, k);
  join_none
endtask

task automatic iso_wait_stopped(int port, txn_kind_e kind);
  longint unsigned limit = cycle + IsoStallLimit;
  while ((kind == KindRead ? iso_ar_blocked[port] : iso_aw_blocked[port]) < IsoStallCycles &&
         cycle < limit && !hung())
    @(posedge clk);
  if ((kind == KindRead ? iso_ar_blocked[port] : iso_aw_blocked[port]) < IsoStallCycles)
    tb_error($sformatf("port %0d with %s held low still took %s bursts after %0d cycles", port,
                       channel_name(kind), kind == KindRead ? "AR" : "AW", IsoStallLimit));
  else
    tb_info($sformatf("port %0d with %s held low stopped taking bursts after %0d of them", port,
                      channel_name(kind), iso_stalled_txns[port].size()));
endtask

// Bytes per cycle handed to ports 1 to 3 over one window
task automatic iso_measure(output real rate);
  longint unsigned start = 0;
  longint unsigned finish = 0;
  for (int port = 1; port < NumPorts; port++) start += iso_port_bytes[port];
  wait_cycles(IsoWindow);
  for (int port = 1; port < NumPorts; port++) finish += iso_port_bytes[port];
  rate = real'(finish - start) / real'(IsoWindow);
endtask

// Longest time from submission to response of the measured traffic of one
// kind that completed in the window
function automatic longint unsigned iso_longest(txn_kind_e kind, longint unsigned from,
                                                longint unsigned to);
  longint unsigned longest = 0;
  foreach (iso_others_txns[i]) begin
    tl_txn txn = iso_others_txns[i];
    if (txn.kind != kind || txn.done_cycle < from || txn.done_cycle >= to) continue;
    if (txn.done_cycle - txn.issue_cycle > longest) longest = txn.done_cycle - txn.issue_cycle;
  end
  return longest;
endfunction

// What the stalled port's bursts still need under its cap when the channel
// is released, and what it issues until the list is empty: lines for reads,
// write tags (one per piece) for writes
function automatic int iso_units(int port, txn_kind_e kind, longint unsigned released,
                                 longint unsigned emptied);
  int units = 0;
  for (int i = 0; i < iso_stalled_txns[port].size(); i++) begin
    tl_txn txn = iso_stalled_txns[port][i];
    if (txn.kind != kind || txn.issue_cycle > emptied) continue;
    if (txn.done_cycle != 0 && txn.done_cycle <= released) continue;
    units += kind == KindRead ? txn.beats() : burst_pieces(txn);
  end
  return units;
endfunction

// The channel is released and the source issues IsoReleaseBursts more. The
// list must be empty within the bound of the port isolation chapter, 4n
// cycles plus the time the tracker needs to give each front room. We take
// n as every deferral counted in DEFERRALS since the stall began, which is
// every request the list held up to then, including those deferred behind
// it after the release. The room comes back as the port takes its data, and
// the port's cap turns over at most once per read or write latency, so the
// tracker time is taken as one turn per cap of units still needed, each as
// long as the longest latency of the measured traffic (taken with no port
// stalled) plus the largest burst's beats.
task automatic iso_release(int port, txn_kind_e kind, longint unsigned deferrals_start,
                           longint unsigned turn_cycles, string name);
  longint unsigned released;
  longint unsigned emptied;
  longint unsigned deferrals_end;
  longint unsigned deferred;
  longint unsigned bound;
  int cap = kind == KindRead ? IsoLineCap : IsoWriteTagCap;
  int units;
  int turns;

  iso_source_left[port] = IsoReleaseBursts;
  released = cycle;
  hold_channel(port, kind, 0);
  iso_wait_list(port, kind, 0, IsoDrainLimit, emptied);
  iso_deferrals(deferrals_end);
  deferred = deferrals_end - deferrals_start;
  if (emptied == 0) begin
    tb_error($sformatf("port %0d: %s list not seen empty within %0d cycles after %s was released", port,
                       kind == KindRead ? "read" : "write", IsoDrainLimit, channel_name(kind)));
    return;
  end
  units = iso_units(port, kind, released, emptied);
  turns = (units + cap - 1) / cap;
  bound = 4 * deferred + longint'(turns) * (turn_cycles + IsoLargestBeats);
  $display("MEASURE %s_drain cycles %0d bound %0d deferred %0d units %0d turns %0d turn %0d", name,
           emptied - released, bound, deferred, units, turns, turn_cycles + IsoLargestBeats);
  if (deferred == 0) tb_error($sformatf("port %0d: nothing was deferred while %s was held", port,
                                        channel_name(kind)));
  if (emptied - released > bound)
    tb_error($sformatf("port %0d: list empty %0d cycles after the release, bound %0d", port,
                       emptied - released, bound));
  else cover_hit($sformatf("%s_list_drained", name));
endtask

// Every list and the returned register empty once the traffic has drained
task automatic iso_expect_idle(string when);
  logic [ApbDataWidth-1:0] status;
  csr_read(0, RegDeferStatus, status);
  if (status[DeferBusyBits:0] != '0)
    tb_error($sformatf("DEFER_STATUS %h %s, expected every list and the returned register empty",
                       status, when));
endtask

task automatic iso_wait_source_done(int port);
  while (iso_source_on[port] && !hung()) @(posedge clk);
endtask

// ---------------------------------------------------------------------
// One port stalled on R or B
// ---------------------------------------------------------------------

// Ports 1 to 3 run the measured traffic, first with port 0 idle and then
// with port 0 stalled past its first PORT_WAIT. With B stalled, port 0 also
// sends reads, which must finish while B is held.
task automatic iso_one_stalled(txn_kind_e kind, string name);
  longint unsigned deferrals_start;
  longint unsigned reference_start;
  longint unsigned busy_at;
  longint unsigned turn_cycles;
  real reference;
  real stalled;
  real share;
  tl_txn own_reads[$];

  iso_setup();
  wait_link_up();
  csr_expect(0, RegPortWait, PortWaitReset, "PORT_WAIT after reset");
  iso_deferrals(deferrals_start);
  iso_start_others(1);

  wait_cycles(IsoSettleCycles);
  reference_start = cycle;
  iso_measure(reference);
  turn_cycles = iso_longest(kind, reference_start, cycle);

  hold_channel(0, kind, 1);
  iso_start_source(0, kind);
  iso_wait_stopped(0, kind);
  iso_wait_list(0, kind, 1, 4 * IsoPortWait, busy_at);
  if (busy_at == 0)
    tb_error($sformatf("port 0: no request deferred with %s held and the ingress stopped",
                       channel_name(kind)));
  else cover_hit($sformatf("%s_deferred", name));

  if (kind == KindWrite) begin
    for (int n = 0; n < IsoOwnReads; n++) begin
      tl_txn txn = make_txn(0, 0, KindRead, n % NumIds, region_base(0) + addr_t'(BlockBytes * n), 3,
                            6, BurstIncr, (n % NumIds) % IsoClasses);
      submit(txn);
      own_reads.push_back(txn);
    end
  end

  wait_cycles(IsoSettleCycles);
  iso_measure(stalled);
  share = reference == 0.0 ? 0.0 : stalled / reference;
  $display("MEASURE %s others %.2f reference %.2f bytes per cycle share %.3f target %.3f", name,
           stalled, reference, share, IsoShareTarget);
  if (share < IsoShareTarget)
    tb_error($sformatf("ports 1 to 3 moved %.2f bytes per cycle with port 0 stalled, %.2f without",
                       stalled, reference));

  foreach (own_reads[i])
    if (own_reads[i].done_cycle == 0)
      tb_error($sformatf("%s: not answered while B of its port was held", own_reads[i].describe()));
  if (own_reads.size() != 0) cover_hit("isolation_b_stall_own_reads");

  iso_release(0, kind, deferrals_start, turn_cycles, name);
  iso_wait_source_done(0);
  iso_others_on = 0;
  wait_drain();
  iso_expect_idle("after the traffic drained");
endtask

// ---------------------------------------------------------------------
// Copy engine and two stalled ports
// ---------------------------------------------------------------------

// Port 0 reads 1 KiB bursts back to back and writes each one to another
// place once it has arrived. It takes R only while every write it has made
// has been accepted on AW, at the reset caps.
task automatic test_isolation_copy_engine();
  addr_t source = region_base(0);
  addr_t target = region_base(0) + addr_t'(RegionBytes / 2);
  tl_txn reads[$];
  tl_txn writes[$];
  bit copying = 1;
  int accepted = 0;

  iso_setup();
  wait_link_up();
  for (int port = 0; port < NumPorts; port++) begin
    csr_expect(0, RegPortHdrCap + 12'(4 * port), PortHdrCapReset, "PORT_HDR_CAP after reset");
    csr_expect(0, RegPortLimit + 12'(4 * port), PortLimitReset, "PORT_LIMIT after reset");
    csr_expect(0, RegPortCap + 12'(4 * port), 32'(IsoLineCap), "PORT_CAP after reset");
  end

  fork
    for (int block = 0; block < IsoCopyBursts; block++) begin
      tl_txn txn = make_txn(0, 0, KindRead, block % NumIds, source + addr_t'(IsoSlotBytes * block),
                            IsoLargestBeats - 1, 6, BurstIncr, (block % NumIds) % IsoClasses);
      while (ar_fifo[0][0].size() >= 2) @(posedge clk);
      submit(txn);
      reads.push_back(txn);
      @(posedge clk);
    end
    while (copying && !hung()) begin
      while (accepted < writes.size() && writes[accepted].accept_cycle != 0) accepted++;
      rready_percent[0][0] = accepted == writes.size() ? 100 : 0;
      @(posedge clk);
    end
    begin
      for (int block = 0; block < IsoCopyBursts; block++) begin
        tl_txn txn;
        while ((reads.size() <= block || reads[block].done_cycle == 0) && !hung()) @(posedge clk);
        if (hung()) break;
        txn = make_txn(0, 0, KindWrite, block % NumIds, target + addr_t'(IsoSlotBytes * block),
                       IsoLargestBeats - 1, 6, BurstIncr, (block % NumIds) % IsoClasses);
        for (int beat = 0; beat < IsoLargestBeats; beat++) txn.wdata[beat] = reads[block].rdata_seen[beat];
        submit(txn);
        writes.push_back(txn);
      end
      wait_drain();
      copying = 0;
    end
  join
  rready_percent[0][0] = 100;

  if (writes.size() != IsoCopyBursts)
    tb_error($sformatf("the copy engine wrote %0d of %0d blocks", writes.size(), IsoCopyBursts));
  else cover_hit("isolation_copy_engine_done");
  iso_expect_idle("after the copy");
endtask

// Port 0 holds R and port 1 holds B, both with their ingress stopped, while
// ports 2 and 3 run a fixed amount of traffic of the same classes
task automatic test_isolation_two_stalled();
  longint unsigned deferrals_start;
  longint unsigned read_busy;
  longint unsigned write_busy;
  longint unsigned started;
  longint unsigned read_empty;
  longint unsigned write_empty;
  longint unsigned stall_start;
  class_count_t expiries_start;
  class_count_t expiries_end;

  iso_setup();
  wait_link_up();
  iso_deferrals(deferrals_start);
  read_class_counters(RegWdExpiries, expiries_start);
  stall_start = cycle;
  hold_channel(0, KindRead, 1);
  hold_channel(1, KindWrite, 1);
  iso_start_source(0, KindRead);
  iso_start_source(1, KindWrite);
  iso_wait_stopped(0, KindRead);
  iso_wait_stopped(1, KindWrite);
  iso_wait_list(0, KindRead, 1, 4 * IsoPortWait, read_busy);
  iso_wait_list(1, KindWrite, 1, 4 * IsoPortWait, write_busy);
  if (read_busy == 0 || write_busy == 0)
    tb_error($sformatf("lists of the stalled ports not busy (port 0 reads %0d, port 1 writes %0d)",
                       read_busy != 0, write_busy != 0));

  // No class may expire before both lists are busy. Once both ports sit at their caps no class
  // is a contender, so both ages rise in every cycle and reach PORT_WAIT (1,024) long before
  // the watchdog threshold (4,096 at reset).
  read_class_counters(RegWdExpiries, expiries_end);
  tb_info($sformatf("lists of the stalled ports busy %0d cycles after the stall began",
                    cycle - stall_start));
  for (int cls = 0; cls < NumClasses; cls++)
    if (counter_delta(expiries_end[cls], expiries_start[cls]) != 0)
      tb_error($sformatf("WD_EXPIRIES[%0d] rose by %0d before both stalled lists were busy", cls,
                         counter_delta(expiries_end[cls], expiries_start[cls])));

  started = cycle;
  fork
    iso_background(2, IsoTwoStalledBursts);
    iso_background(3, IsoTwoStalledBursts);
  join
  while ((port_outstanding(0, 2) != 0 || port_outstanding(0, 3) != 0) && !hung()) @(posedge clk);
  tb_info($sformatf("ports 2 and 3 finished %0d bursts each in %0d cycles with ports 0 and 1 stalled",
                    IsoTwoStalledBursts, cycle - started));
  if (port_outstanding(0, 2) != 0 || port_outstanding(0, 3) != 0)
    tb_error("ports 2 and 3 did not finish while ports 0 and 1 were stalled");
  else if (port_outstanding(0, 0) != 0 && port_outstanding(0, 1) != 0)
    cover_hit("isolation_two_stalled_others_done");

  iso_source_left[0] = IsoReleaseBursts;
  iso_source_left[1] = IsoReleaseBursts;
  hold_channel(0, KindRead, 0);
  hold_channel(1, KindWrite, 0);
  iso_wait_list(0, KindRead, 0, IsoDrainLimit, read_empty);
  iso_wait_list(1, KindWrite, 0, IsoDrainLimit, write_empty);
  if (read_empty == 0 || write_empty == 0)
    tb_error("a list of a released port did not empty");
  iso_wait_source_done(0);
  iso_wait_source_done(1);
  wait_drain();
  iso_expect_idle("after the traffic drained");
endtask

// ---------------------------------------------------------------------
// Link down with a port list busy
// ---------------------------------------------------------------------

// Every port of endpoint 0 takes a burst of its full cap at the floor caps,
// which fits only with its counts at zero. A second burst on the same ID
// behind each, and the write tag cap of 1, show the line and tag counts.
task automatic iso_caps_usable();
  tl_txn first[$];
  tl_txn second[$];
  logic [ApbDataWidth-1:0] header_caps = (32'(IsoHeaderFloor) << 16) | 32'(IsoHeaderFloor);
  logic [ApbDataWidth-1:0] limits = (32'(1) << 16) | 32'(IsoBlockFloor);
  longint unsigned presented;

  for (int port = 0; port < NumPorts; port++) begin
    csr_write(0, RegPortHdrCap + 12'(4 * port), header_caps);
    csr_write(0, RegPortLimit + 12'(4 * port), limits);
    csr_write(0, RegPortCap + 12'(4 * port), 32'(IsoLineFloor));
    csr_expect(0, RegPortHdrCap + 12'(4 * port), header_caps, "PORT_HDR_CAP at the floor");
    csr_expect(0, RegPortLimit + 12'(4 * port), limits, "PORT_LIMIT at the floor");
  end
  wait_cycles(8);

  // 4 KiB from a page boundary is 16 pieces
  for (int port = 0; port < NumPorts; port++) begin
    addr_t base = region_base(port) + addr_t'(3 * RegionBytes / 4);
    first.push_back(make_txn(0, port, KindRead, 1, base, 63, 6, BurstIncr));
    first.push_back(make_txn(0, port, KindWrite, 2, base + 8192, 63, 6, BurstIncr));
    second.push_back(make_txn(0, port, KindRead, 1, base + 4096, 3, 6, BurstIncr));
    second.push_back(make_txn(0, port, KindWrite, 2, base + 12288, 3, 6, BurstIncr));
  end
  presented = cycle;
  foreach (first[i]) submit(first[i]);
  wait_cycles(IsoAcceptCycles);
  foreach (first[i])
    if (first[i].accept_cycle == 0)
      tb_error($sformatf("%s: a burst of the full cap not accepted within %0d cycles",
                         first[i].describe(), IsoAcceptCycles));
  foreach (second[i]) submit(second[i]);
  wait_drain();
  if (accepted_count(first) == first.size()) cover_hit("isolation_caps_usable_after_link_down");

  for (int port = 0; port < NumPorts; port++) begin
    csr_write(0, RegPortHdrCap + 12'(4 * port), PortHdrCapReset);
    csr_write(0, RegPortLimit + 12'(4 * port), PortLimitReset);
    csr_write(0, RegPortCap + 12'(4 * port), 32'(IsoLineCap));
  end
endtask

// Port 0 holds R until its read list is busy, with ports 1 to 3 running.
// The link goes down and comes back, the list must still be busy, and after
// R is released everything is answered exactly once.
task automatic test_isolation_link_down();
  longint unsigned busy_at;
  longint unsigned emptied;
  logic [ApbDataWidth-1:0] status;

  iso_setup();
  wait_link_up();
  iso_start_others(1);
  hold_channel(0, KindRead, 1);
  iso_start_source(0, KindRead);
  iso_wait_stopped(0, KindRead);
  iso_wait_list(0, KindRead, 1, 4 * IsoPortWait, busy_at);
  if (busy_at == 0) tb_error("port 0: read list not busy with R held and the ingress stopped");

  link_down(IsoLinkDownCycles);
  wait_link_up();
  wait_cycles(HandshakeMarginCycles);

  // R is still held, so the port's lines are still taken and its list waits
  csr_read(0, RegDeferStatus, status);
  if (!status[defer_bit(0, KindRead)])
    tb_error($sformatf("DEFER_STATUS %h after the link came back, port 0's read list lost its requests",
                       status));
  else cover_hit("isolation_list_across_link_down");

  iso_source_left[0] = IsoReleaseBursts;
  hold_channel(0, KindRead, 0);
  iso_wait_list(0, KindRead, 0, IsoDrainLimit, emptied);
  if (emptied == 0) tb_error("port 0: read list not seen empty after R was released");
  iso_wait_source_done(0);
  iso_others_on = 0;
  wait_drain();
  iso_expect_idle("after the traffic drained");
  iso_caps_usable();
  iso_expect_idle("after the bursts at the floor caps");
endtask

`define TL_ISOLATION_TEST(NAME, CALL) \
  initial begin \
    wait (test_started); \
    if (test_name == NAME) begin \
      test_matches++; \
      CALL; \
      test_done = 1; \
    end \
  end

`TL_ISOLATION_TEST("isolation_r_stall", iso_one_stalled(KindRead, "isolation_r_stall"))
`TL_ISOLATION_TEST("isolation_b_stall", iso_one_stalled(KindWrite, "isolation_b_stall"))
`TL_ISOLATION_TEST("isolation_copy_engine", test_isolation_copy_engine())
`TL_ISOLATION_TEST("isolation_two_stalled", test_isolation_two_stalled())
`TL_ISOLATION_TEST("isolation_link_down", test_isolation_link_down())

`undef TL_ISOLATION_TEST
