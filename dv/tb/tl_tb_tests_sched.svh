// Scheduler mode tests against the per-class service model

import tl_tb_service_pkg::*;

localparam logic [ApbAddrWidth-1:0] RegSchedStatus = 12'h204;
localparam logic [ApbAddrWidth-1:0] RegGroup = 12'h210;
localparam logic [ApbAddrWidth-1:0] RegRate = 12'h220;

localparam int unsigned SchedClassShift = 20;
localparam int unsigned SchedFirstRegion = 16;
localparam int unsigned SchedBlocksPerClass = 256;
localparam int unsigned SchedApplyCycles = 20000;
localparam real SchedTolerance = 3.0;
localparam int unsigned MaxThreshold = 16'hffff;

typedef longint unsigned class_count_t[NumClasses];
typedef real class_rate_t[NumClasses];

// ---------------------------------------------------------------------
// Traffic per class
// ---------------------------------------------------------------------

// Class c uses port c mod 4, ID c and its own 1 MiB of the peer memory, so
// the peer's master port tells the classes apart by address.
function automatic addr_t sched_base(int cls);
  return addr_t'(SchedFirstRegion + cls) << SchedClassShift;
endfunction

function automatic int sched_class_of(addr_t addr);
  longint unsigned region = longint'(addr) >> SchedClassShift;
  if (region < SchedFirstRegion || region >= SchedFirstRegion + NumClasses) return -1;
  return int'(region - SchedFirstRegion);
endfunction

bit sched_running;
bit sched_reads;
bit sched_writes;
bit sched_single_lines;
int unsigned sched_queued_limit[NumClasses];

// Grants and bytes that the counters must show once every request is done
class_count_t sched_pieces;
class_count_t sched_cost;

task automatic sched_submit(tl_txn txn);
  int cls = int'(txn.qos[ClassWidth-1:0]);
  int unsigned bytes = txn.beats() << txn.size;
  sched_pieces[cls]++;
  sched_cost[cls] += piece_cost(txn.kind == KindAtomic, txn.atop, bytes);
  submit(txn);
endtask

// One request of the class at the next block of its region, 64 or 256 bytes
function automatic tl_txn sched_request(int cls, txn_kind_e kind, int n);
  addr_t addr = sched_base(cls) + addr_t'((n % SchedBlocksPerClass) * BlockBytes);
  int len = 3;
  if (sched_single_lines && $urandom_range(1) == 0) begin
    len = 0;
    addr += addr_t'($urandom_range(LinesPerBlock - 1) * LineBytes);
  end
  return make_txn(0, cls % NumPorts, kind, cls, addr, len, 6, BurstIncr, cls);
endfunction

// Keeps a few requests of each class between the ingress port and the
// wire, so that the class stays backlogged at the scheduler, and a few more
// waiting in the master model. Bounding what waits rather than what is
// outstanding keeps the request queue from running out of write blocks,
// which would hold a port's other class behind it.
localparam int unsigned SchedPending = 4;
localparam int unsigned SchedOutstandingLimit = 200;

// With reads and writes together, each kind is kept queued on its own, or a
// class whose queue has filled with one kind has no head of the other when
// only that one can go. The wire count does not tell the kinds apart, so
// they are counted to the peer memory, with a margin for the link's flight
// time that grows with the class's share. Requests that wait in the
// target's inbound queue count as queued here, so this bound is weaker than
// the one for a single kind.
localparam int unsigned SchedMinDepth = 6;

class_count_t sched_accepted;
class_count_t sched_submitted_kind[2];
class_count_t sched_accepted_kind[2];
class_count_t sched_memory_kind[2];

always @(posedge clk) begin
  if (rst_n[0]) begin
    for (int port = 0; port < NumPorts; port++) begin
      if (s_awvalid[0][port] && s_awready[0][port] && sched_class_of(s_awaddr[0][port]) >= 0) begin
        sched_accepted[sched_class_of(s_awaddr[0][port])]++;
        sched_accepted_kind[1][sched_class_of(s_awaddr[0][port])]++;
      end
      if (s_arvalid[0][port] && s_arready[0][port] && sched_class_of(s_araddr[0][port]) >= 0) begin
        sched_accepted[sched_class_of(s_araddr[0][port])]++;
        sched_accepted_kind[0][sched_class_of(s_araddr[0][port])]++;
      end
    end
  end
end

function automatic bit sched_room(int cls, txn_kind_e kind);
  int index = kind == KindRead ? 0 : 1;
  longint unsigned pending;
  longint unsigned queued;
  if (!(sched_reads && sched_writes)) begin
    pending = sched_pieces[cls] - sched_accepted[cls];
    queued = sched_accepted[cls] - u_flits.class_messages[0][cls];
    return pending < SchedPending && queued < sched_queued_limit[cls];
  end
  pending = sched_submitted_kind[index][cls] - sched_accepted_kind[index][cls];
  queued = sched_accepted_kind[index][cls] - sched_memory_kind[index][cls];
  return pending < SchedPending &&
      queued < sched_queued_limit[cls] + 2 + (sched_queued_limit[cls] - SchedMinDepth) / 2;
endfunction

task automatic sched_source(int cls);
  int port = cls % NumPorts;
  int n = 0;
  while (sched_running && !hung()) begin
    txn_kind_e kind = sched_writes ? KindWrite : KindRead;
    if (sched_reads && sched_writes && $urandom_range(1) == 0) kind = KindRead;
    if (rst_n[0] && sched_room(cls, kind) && id_outstanding(0, port, cls) < SchedOutstandingLimit) begin
      tl_txn txn = sched_request(cls, kind, n++);
      if (lines_free(txn)) begin
        sched_submitted_kind[kind == KindRead ? 0 : 1][cls]++;
        sched_submit(txn);
      end
    end
    @(posedge clk);
  end
endtask

task automatic sched_start(bit reads, bit writes, bit single_lines, int unsigned queued[NumClasses]);
  sched_reads = reads;
  sched_writes = writes;
  sched_single_lines = single_lines;
  sched_running = 1;
  for (int port = 0; port < NumPorts; port++) begin
    wvalid_percent[0][port] = 100;
    bready_percent[0][port] = 100;
    rready_percent[0][port] = 100;
  end
  mem_stall_percent[1] = 0;
  for (int cls = 0; cls < NumClasses; cls++) begin
    sched_queued_limit[cls] = queued[cls];
    fork
      automatic int c = cls;
      sched_source(c);
    join_none
  end
endtask

localparam int SchedWeights[NumClasses] = '{8, 4, 2, 1, 1, 1, 1, 1};
localparam int SchedWeightSum = 19;

// Requests kept queued per class, by its share of the link
function automatic int unsigned queued_depth(int weight, int total_weight);
  return SchedMinDepth + (56 * weight) / total_weight;
endfunction

function automatic void weighted_depths(int weights[NumClasses], output int unsigned queued[NumClasses]);
  int total = 0;
  foreach (weights[cls]) total += weights[cls];
  foreach (queued[cls]) queued[cls] = queued_depth(weights[cls], total);
endfunction

// Cycles in a window in which a class had nothing between its port and the
// wire, so that it cannot have been backlogged at the scheduler
bit sched_sampling;
class_count_t sched_empty_cycles;

always @(posedge clk) begin
  if (sched_sampling)
    for (int cls = 0; cls < NumClasses; cls++)
      if (sched_queued_limit[cls] != 0 && sched_accepted[cls] <= u_flits.class_messages[0][cls])
        sched_empty_cycles[cls]++;
end

// Response room for every port up to the whole buffer. With a quarter per
// port, the port of a class above a quarter of the reads runs out of room
// first, and the port caps rather than the scheduler set the shares.
localparam int unsigned WholeBufferLines = 256;

task automatic open_port_caps();
  for (int port = 0; port < NumPorts; port++) csr_write(0, RegPortCap + 12'(4 * port), 32'(WholeBufferLines));
endtask

// ---------------------------------------------------------------------
// Peer memory, bytes per class and the order of requests
// ---------------------------------------------------------------------

class_count_t sched_mem_bytes;
int sched_mem_classes[$];
addr_t sched_mem_reads[$];

always @(posedge clk) begin
  if (rst_n[1]) begin
    if (m_awvalid[1] && m_awready[1] && sched_class_of(m_awaddr[1]) >= 0) begin
      sched_mem_bytes[sched_class_of(m_awaddr[1])] += (longint'(m_awlen[1]) + 1) << m_awsize[1];
      sched_memory_kind[1][sched_class_of(m_awaddr[1])]++;
      sched_mem_classes.push_back(sched_class_of(m_awaddr[1]));
    end
    if (m_arvalid[1] && m_arready[1] && sched_class_of(m_araddr[1]) >= 0) begin
      sched_mem_bytes[sched_class_of(m_araddr[1])] += (longint'(m_arlen[1]) + 1) << m_arsize[1];
      sched_memory_kind[0][sched_class_of(m_araddr[1])]++;
      sched_mem_reads.push_back(m_araddr[1]);
    end
  end
end

// ---------------------------------------------------------------------
// Registers
// ---------------------------------------------------------------------

function automatic logic [ApbDataWidth-1:0] pack_bytes(int unsigned values[NumClasses], int first);
  return {8'(values[first+3]), 8'(values[first+2]), 8'(values[first+1]), 8'(values[first])};
endfunction

// Writes the scheduler registers from the model and waits until the
// scheduler has taken them
task automatic sched_program(tl_service_model model);
  logic [ApbDataWidth-1:0] group_word = '0;
  logic [ApbDataWidth-1:0] status;
  longint unsigned limit;
  for (int cls = 0; cls < NumClasses; cls++) group_word[4*cls+:GroupWidth] = group_t'(model.group[cls]);
  csr_write(0, RegWdThreshold, 32'(model.wd_threshold));
  csr_write(0, RegSchedMode, 32'(model.mode));
  csr_write(0, RegQuantum0, pack_bytes(model.quantum, 0));
  csr_write(0, RegQuantum1, pack_bytes(model.quantum, 4));
  csr_write(0, RegGroup, group_word);
  for (int cls = 0; cls < NumClasses; cls++)
    csr_write(0, RegRate + 12'(4 * cls), (32'(model.max_rate[cls]) << 16) | 32'(model.min_rate[cls]));

  limit = cycle + SchedApplyCycles;
  do begin
    csr_read(0, RegSchedStatus, status);
  end while (status[0] && cycle < limit);
  if (status[0]) begin
    tb_error($sformatf("SCHED_STATUS.PENDING still set %0d cycles after the scheduler registers were written",
                       SchedApplyCycles));
    return;
  end
  case (model.mode)
    SchedStrict: cover_hit("sched_mode_strict");
    SchedFifo: cover_hit("sched_mode_fifo");
    default: cover_hit("sched_mode_drr");
  endcase
endtask

task automatic read_class_counters(logic [ApbAddrWidth-1:0] base, output class_count_t counts);
  for (int cls = 0; cls < NumClasses; cls++) begin
    logic [ApbDataWidth-1:0] data;
    csr_read(0, base + 12'(4 * cls), data);
    counts[cls] = data;
  end
endtask

// 32-bit counters wrap
function automatic longint unsigned counter_delta(longint unsigned later, longint unsigned earlier);
  return longint'(32'(later - earlier));
endfunction

// ---------------------------------------------------------------------
// Measurement windows
// ---------------------------------------------------------------------

typedef struct {
  int          cycles;
  class_rate_t memory;
  class_rate_t granted;
  class_count_t grants;
  class_count_t expiries;
} sched_window_t;

task automatic sched_measure(int cycles, output sched_window_t window);
  class_count_t memory_start;
  class_count_t grants_start;
  class_count_t bytes_start;
  class_count_t expiries_start;
  class_count_t grants_end;
  class_count_t bytes_end;
  class_count_t expiries_end;
  longint unsigned start = cycle;

  // Each counter is read at the same offset from both ends of the window
  memory_start = sched_mem_bytes;
  sched_empty_cycles = '{default: 0};
  sched_sampling = 1;
  read_class_counters(RegGrants, grants_start);
  read_class_counters(RegGrantBytes, bytes_start);
  read_class_counters(RegWdExpiries, expiries_start);
  while (cycle < start + cycles) @(posedge clk);
  sched_sampling = 0;
  for (int cls = 0; cls < NumClasses; cls++)
    window.memory[cls] = real'(sched_mem_bytes[cls] - memory_start[cls]) / real'(cycles);
  read_class_counters(RegGrants, grants_end);
  read_class_counters(RegGrantBytes, bytes_end);
  read_class_counters(RegWdExpiries, expiries_end);

  window.cycles = cycles;
  for (int cls = 0; cls < NumClasses; cls++) begin
    window.grants[cls] = counter_delta(grants_end[cls], grants_start[cls]);
    window.expiries[cls] = counter_delta(expiries_end[cls], expiries_start[cls]);
    window.granted[cls] = real'(counter_delta(bytes_end[cls], bytes_start[cls])) / real'(cycles);
  end
endtask

function automatic real rate_sum(class_rate_t rates);
  real sum = 0.0;
  foreach (rates[cls]) sum += rates[cls];
  return sum;
endfunction

function automatic real rate_deviation(real measured, real predicted);
  if (predicted <= 0.0) return measured > 0.0 ? 100.0 : 0.0;
  return 100.0 * (measured / predicted - 1.0);
endfunction

// Compares the rates of every class that the model serves by DRR, cap, min
// rate or FIFO with its prediction. The model splits the total that was
// measured, because the bytes the link carries depend on the message mix.
function automatic void sched_compare(string label, tl_service_model model, class_rate_t measured,
                                      string source);
  real total = rate_sum(measured);
  model.predict(total);
  $display("MEASURE sched_total %s %s %.3f bytes per cycle, wire estimate %.3f for 256-byte messages",
           label, source, total, wire_capacity(model.width, 256));
  for (int cls = 0; cls < NumClasses; cls++) begin
    real off;
    if (!model.backlogged[cls]) continue;
    off = rate_deviation(measured[cls], model.rate[cls]);
    $display("MEASURE sched_rate %s %s class %0d %.3f predicted %.3f deviation %.2f%% (%s)", label,
             source, cls, measured[cls], model.rate[cls], off, model.served_by[cls]);
    if (model.served_by[cls] == "watchdog") continue;
    if (off > SchedTolerance || off < -SchedTolerance)
      tb_error($sformatf("%s: %s rate of class %0d is %.3f bytes per cycle, %.2f%% off the predicted %.3f",
                         label, source, cls, measured[cls], off, model.rate[cls]));
  end
endfunction

function automatic void sched_check_window(string label, tl_service_model model, sched_window_t window);
  for (int cls = 0; cls < NumClasses; cls++)
    if (model.backlogged[cls])
      $display("MEASURE sched_backlog %s class %0d cycles with nothing queued %0d of %0d", label, cls,
               sched_empty_cycles[cls], window.cycles);
  sched_compare(label, model, window.memory, "memory");
  sched_compare(label, model, window.granted, "granted");
endfunction

// Classes served only by the watchdog: every grant follows an expiry, and
// the grants come once per threshold plus at most 64 cycles
function automatic void sched_check_watchdog_only(string label, tl_service_model model,
                                                  sched_window_t window, int cls);
  longint unsigned most = window.cycles / (model.wd_threshold + 1) + 1;
  longint unsigned least = window.cycles / (model.wd_threshold + 65);
  least = least > 0 ? least - 1 : 0;
  $display("MEASURE sched_watchdog %s class %0d grants %0d expiries %0d allowed %0d to %0d", label,
           cls, window.grants[cls], window.expiries[cls], least, most);
  if (window.grants[cls] < least || window.grants[cls] > most)
    tb_error($sformatf("%s: class %0d had %0d grants, the watchdog allows %0d to %0d", label, cls,
                       window.grants[cls], least, most));
  if (window.grants[cls] > window.expiries[cls] + 1 || window.expiries[cls] > window.grants[cls] + 1)
    tb_error($sformatf("%s: class %0d had %0d grants but %0d watchdog expiries", label, cls,
                       window.grants[cls], window.expiries[cls]));
endfunction

// Every grant since reset was one of our requests
task automatic sched_check_totals();
  class_count_t grants;
  class_count_t bytes;
  read_class_counters(RegGrants, grants);
  read_class_counters(RegGrantBytes, bytes);
  for (int cls = 0; cls < NumClasses; cls++) begin
    if (grants[cls] != 32'(sched_pieces[cls]) || bytes[cls] != 32'(sched_cost[cls]))
      tb_error($sformatf("class %0d: GRANTS %0d and GRANT_BYTES %0d, the model counts %0d requests of %0d bytes",
                         cls, grants[cls], bytes[cls], sched_pieces[cls], sched_cost[cls]));
  end
endtask

task automatic sched_stop();
  sched_running = 0;
  wait_drain();
  sched_check_totals();
  if (sched_reads && sched_writes)
    for (int cls = 0; cls < NumClasses; cls++)
      $display("MEASURE sched_kinds class %0d reads %0d writes %0d at the peer memory", cls,
               sched_memory_kind[0][cls], sched_memory_kind[1][cls]);
endtask

task automatic set_width(link_width_e width);
  longint unsigned limit;
  fork
    csr_write(0, RegLinkCtrl, link_ctrl(width));
    csr_write(1, RegLinkCtrl, link_ctrl(width));
  join
  limit = cycle + 5000;
  while ((pcs_width[0] != width || pcs_width[1] != width) && cycle < limit) @(posedge clk);
  if (pcs_width[0] != width || pcs_width[1] != width)
    tb_error($sformatf("width is %0d and %0d after asking for %0d", pcs_width[0], pcs_width[1], width));
  cover_hit($sformatf("sched_width_x%0d", 1 << int'(width)));
endtask

// ---------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------

function automatic tl_service_model sched_weighted_model(int scale);
  tl_service_model model = new();
  foreach (SchedWeights[cls]) begin
    model.quantum[cls] = scale * SchedWeights[cls];
    model.backlogged[cls] = 1;
  end
  return model;
endfunction

// DRR 8:4:2:1:1:1:1:1 over 100,000 cycles. Mixed traffic uses quanta of one
// to eight lines, so the weight-1 classes are short of deficit for 256-byte
// heads and wait out rounds.
task automatic test_sched_drr(bit reads, bit writes, bit single_lines);
  tl_service_model model = sched_weighted_model(single_lines ? 1 : 4);
  int unsigned queued[NumClasses];
  sched_window_t window;
  string label = $sformatf("drr_%s%s", !writes ? "reads" : !reads ? "writes" : "mixed",
                           single_lines ? "_64_256" : "");
  weighted_depths(SchedWeights, queued);
  sched_start(reads, writes, single_lines, queued);
  wait_link_up();
  if (reads) open_port_caps();
  // Each class writes from one port, so a port may carry more than a quarter of the writes
  if (writes) raise_port_caps();
  sched_program(model);
  wait_cycles(5000);
  sched_measure(100000, window);
  sched_check_window(label, model, window);
  sched_stop();
endtask

// Strict priority: classes 1, 2 and 5 in group 2 at 4:2:1 keep the link
// busy, and classes 0, 3, 4, 6 and 7 in higher groups get only watchdog
// grants
task automatic test_sched_strict();
  tl_service_model model = new();
  int unsigned queued[NumClasses];
  int top[3] = '{1, 2, 5};
  int weights[3] = '{4, 2, 1};
  int others[5] = '{0, 3, 4, 6, 7};
  int others_group[5] = '{4, 3, 5, 7, 6};
  sched_window_t window;

  model.mode = SchedStrict;
  model.wd_threshold = 2000;
  foreach (top[i]) begin
    model.group[top[i]] = 2;
    model.quantum[top[i]] = 4 * weights[i];
    queued[top[i]] = queued_depth(weights[i], 7);
  end
  foreach (others[i]) begin
    model.group[others[i]] = others_group[i];
    model.quantum[others[i]] = 4;
    queued[others[i]] = 4;
  end
  foreach (model.backlogged[cls]) model.backlogged[cls] = 1;

  sched_start(0, 1, 0, queued);
  wait_link_up();
  // Each class writes from one port, so a port may carry more than a quarter of the writes
  raise_port_caps();
  sched_program(model);
  wait_cycles(5000);
  sched_measure(100000, window);
  sched_check_window("strict", model, window);
  foreach (others[i]) sched_check_watchdog_only("strict", model, window, others[i]);
  sched_stop();
endtask

// FIFO: 64-byte reads of random classes on port 0 against a slow peer. The
// read tags run out, so every head waits for the same resource and the
// model's grant order is the order of enqueue, which on one port with reads
// alone is the AR order. Quanta, a cap and a min rate are set to show that
// FIFO ignores them, and the watchdog is kept out of the way.
localparam int unsigned FifoReads = 1600;
localparam int unsigned FifoMemLatency = 1000;

task automatic test_sched_fifo();
  tl_service_model model = new();
  int accepted = 0;
  int backlog_peak = 0;
  int mismatches = 0;
  int block[NumClasses];
  bit sampling = 1;

  model.mode = SchedFifo;
  model.wd_threshold = MaxThreshold;
  model.quantum = '{1, 255, 1, 64, 2, 8, 1, 16};
  model.max_rate[3] = RateOne / 16;
  model.min_rate[6] = RateOne / 2;

  mem_latency[1] = FifoMemLatency;
  mem_jitter[1] = 0;
  mem_stall_percent[1] = 0;
  rready_percent[0][0] = 100;
  wait_link_up();
  // Over 512 reads wait on port 0 alone, above its reset header cap
  raise_port_caps();
  csr_write(0, RegPortCap, 32'(WholeBufferLines));
  sched_program(model);

  foreach (block[cls]) block[cls] = 0;
  for (int n = 0; n < FifoReads; n++) begin
    int cls = $urandom_range(99) < 40 ? 0 : $urandom_range(NumClasses - 1);
    addr_t addr = sched_base(cls) + addr_t'(block[cls] * LineBytes);
    block[cls] = (block[cls] + 1) % (SchedBlocksPerClass * LinesPerBlock);
    sched_submit(make_txn(0, 0, KindRead, cls, addr, 0, 6, BurstIncr, cls));
  end

  fork
    while (sampling) begin
      @(posedge clk);
      if (s_arvalid[0][0] && s_arready[0][0]) begin
        model.fifo_enqueue(s_araddr[0][0]);
        accepted++;
      end
      if (accepted - sched_mem_reads.size() > backlog_peak)
        backlog_peak = accepted - sched_mem_reads.size();
    end
  join_none
  wait_drain();
  sampling = 0;

  if (accepted != FifoReads || sched_mem_reads.size() != FifoReads)
    tb_error($sformatf("fifo: %0d reads accepted and %0d seen at the peer memory, %0d sent", accepted,
                       sched_mem_reads.size(), FifoReads));
  foreach (sched_mem_reads[i]) begin
    addr_t expected;
    if (!model.fifo_next(expected)) break;
    if (sched_mem_reads[i] != expected) begin
      if (mismatches < 8)
        tb_error($sformatf("fifo: read %0d at the peer is %h (class %0d), the model expects %h (class %0d)", i,
                           sched_mem_reads[i], sched_class_of(sched_mem_reads[i]), expected,
                           sched_class_of(expected)));
      mismatches++;
    end
  end
  $display("MEASURE sched_fifo reads %0d out of order %0d backlog peak %0d", accepted, mismatches,
           backlog_peak);
  // Without a queue in front of the scheduler any mode keeps the order
  if (backlog_peak < 2 * NumReadTags)
    tb_error($sformatf("fifo: at most %0d reads waited, too few to test the order", backlog_peak));
  sched_check_totals();
endtask

// Min and max rates: class 0 capped at 1/8 of the link, well below its
// weight share, and class 7 with a min rate of 1/4, well above its own, at
// x4, x2 and x1. Class 0 has the largest quantum, because a capped class
// that still has deficit at a round end gets no quantum and can then run
// short of deficit for the rest of the next round. With a quantum of 32
// lines it fell 3.4% below its cap.
task automatic test_sched_rates();
  tl_service_model model = sched_weighted_model(4);
  int unsigned queued[NumClasses] = '{16, 12, 8, 8, 8, 8, 8, 16};
  link_width_e widths[3] = '{WidthX4, WidthX2, WidthX1};
  int windows[3] = '{40000, 40000, 80000};

  model.max_rate[0] = RateOne / 8;
  model.quantum[0] = 255;
  model.min_rate[7] = RateOne / 4;
  sched_start(0, 1, 0, queued);
  wait_link_up();
  sched_program(model);
  foreach (widths[i]) begin
    sched_window_t window;
    string label = $sformatf("rates_%s", widths[i].name());
    real cap;
    real floor;
    if (i > 0) set_width(widths[i]);
    model.width = widths[i];
    wait_cycles(5000);
    sched_measure(windows[i], window);
    sched_check_window(label, model, window);

    // Separate bounds, and proof that each bucket changed the service
    cap = bucket_fill(model.max_rate[0], widths[i]);
    floor = bucket_fill(model.min_rate[7], widths[i]);
    $display("MEASURE sched_cap %s class 0 %.3f cap %.3f, class 7 %.3f min %.3f", label,
             window.memory[0], cap, window.memory[7], floor);
    if (window.memory[0] > cap * (1.0 + SchedTolerance / 100.0))
      tb_error($sformatf("%s: class 0 sent %.3f bytes per cycle over its cap of %.3f", label,
                         window.memory[0], cap));
    if (window.memory[7] < floor * (1.0 - SchedTolerance / 100.0))
      tb_error($sformatf("%s: class 7 sent %.3f bytes per cycle under its min rate of %.3f", label,
                         window.memory[7], floor));
    if (window.memory[0] < 0.8 * model.unlimited_rate(0, rate_sum(window.memory))) cover_hit("sched_max_rate_cap");
    if (window.memory[7] > 1.5 * model.unlimited_rate(7, rate_sum(window.memory))) cover_hit("sched_min_rate_grant");
  end
  sched_stop();
endtask

// Two watchdogs firing together in strict priority. Class 0 in group 0 fills
// the link, and classes 5 and 6 sit in groups 2 and 4, swapped at every
// event so that a round robin among the expired classes would pick the wrong
// one at least every other time. With the threshold at its maximum both
// wait, and lowering the threshold below both counts expires them in the
// same cycle. The class of the lower group must reach the peer first. Then
// the waits under the low threshold are measured on the wire.
localparam int unsigned PairThreshold = 2000;
localparam int unsigned PairEvents = 6;
localparam int unsigned PairWaitCycles = 600;
localparam int unsigned PairSteadyCycles = 40000;

task automatic test_sched_watchdog_pair();
  tl_service_model model = new();
  int unsigned queued[NumClasses] = '{32, 0, 0, 0, 0, 4, 4, 0};
  int watched[2] = '{6, 5};
  longint unsigned previous_sent[2];
  longint unsigned previous_cycle[2];
  longint unsigned longest = 0;
  int waits = 0;

  // Class 0 fills the link from port 0 alone, which needs the raised caps
  raise_port_caps();
  model.mode = SchedStrict;
  sched_start(0, 1, 0, queued);
  wait_link_up();

  for (int event_index = 0; event_index < PairEvents; event_index++) begin
    class_count_t pair_start;
    class_count_t pair_end;
    int lower = watched[event_index % 2];
    int upper = watched[1 - event_index % 2];
    int mark;
    int first = -1;
    int seen[2] = '{0, 0};
    longint unsigned limit;

    model.group[lower] = 2;
    model.group[upper] = 4;
    model.wd_threshold = MaxThreshold;
    sched_program(model);
    wait_cycles(PairThreshold + 1000);
    read_class_counters(RegWdExpiries, pair_start);
    mark = sched_mem_classes.size();
    csr_write(0, RegWdThreshold, 32'(PairThreshold));
    limit = cycle + PairWaitCycles;
    while ((seen[0] == 0 || seen[1] == 0) && cycle < limit) begin
      @(posedge clk);
      while (mark < sched_mem_classes.size()) begin
        int cls = sched_mem_classes[mark++];
        foreach (watched[i]) begin
          if (cls == watched[i]) begin
            if (first < 0) first = cls;
            seen[i]++;
          end
        end
      end
    end
    read_class_counters(RegWdExpiries, pair_end);
    tb_info($sformatf("watchdog pair %0d: class %0d in group 2, class %0d first, expiries of 6 and 5: %0d and %0d",
                      event_index, lower, first, counter_delta(pair_end[6], pair_start[6]),
                      counter_delta(pair_end[5], pair_start[5])));
    if (seen[0] == 0 || seen[1] == 0)
      tb_error($sformatf("watchdog pair %0d: classes 6 and 5 sent %0d and %0d writes within %0d cycles of the threshold drop",
                         event_index, seen[0], seen[1], PairWaitCycles));
    else if (first != lower)
      tb_error($sformatf("watchdog pair %0d: class %0d of group 4 went before class %0d of group 2",
                         event_index, first, lower));
    else
      cover_hit("sched_watchdog_pair");
    if (counter_delta(pair_end[6], pair_start[6]) != 1 || counter_delta(pair_end[5], pair_start[5]) != 1)
      tb_error($sformatf("watchdog pair %0d: classes 6 and 5 expired %0d and %0d times, once each expected",
                         event_index, counter_delta(pair_end[6], pair_start[6]),
                         counter_delta(pair_end[5], pair_start[5])));
  end

  // Waits between consecutive requests of each class on the wire
  wait_cycles(PairThreshold);
  foreach (watched[i]) begin
    previous_sent[i] = u_flits.class_messages[0][watched[i]];
    previous_cycle[i] = u_flits.class_last_cycle[0][watched[i]];
  end
  repeat (PairSteadyCycles) begin
    @(posedge clk);
    foreach (watched[i]) begin
      if (u_flits.class_messages[0][watched[i]] != previous_sent[i]) begin
        longint unsigned gap = u_flits.class_last_cycle[0][watched[i]] - previous_cycle[i];
        if (gap > longest) longest = gap;
        waits++;
        previous_sent[i] = u_flits.class_messages[0][watched[i]];
        previous_cycle[i] = u_flits.class_last_cycle[0][watched[i]];
      end
    end
  end
  $display("MEASURE sched_watchdog_pair_max_wait %0d bound %0d threshold %0d waits %0d", longest,
           PairThreshold + 64, PairThreshold, waits);
  if (waits < 2 * (PairSteadyCycles / (PairThreshold + 64)) - 2)
    tb_error($sformatf("watchdog pair: only %0d waits of classes 6 and 5 in %0d cycles", waits,
                       PairSteadyCycles));
  if (longest > PairThreshold + 64)
    tb_error($sformatf("watchdog pair: a class waited %0d cycles, bound %0d", longest, PairThreshold + 64));
  sched_stop();
endtask

// A quantum change while every class is backlogged: 8:4:2:1:1:1:1:1, then
// the reverse, with 64- and 256-byte writes
task automatic test_sched_quantum_change();
  tl_service_model model = sched_weighted_model(4);
  int reversed[NumClasses] = '{1, 1, 1, 1, 1, 2, 4, 8};
  int unsigned queued[NumClasses];
  sched_window_t window;

  weighted_depths(SchedWeights, queued);
  sched_start(0, 1, 1, queued);
  wait_link_up();
  // Each class writes from one port, so a port may carry more than a quarter of the writes
  raise_port_caps();
  sched_program(model);
  wait_cycles(5000);
  sched_measure(50000, window);
  sched_check_window("quantum_before", model, window);

  foreach (reversed[cls]) model.quantum[cls] = 4 * reversed[cls];
  weighted_depths(reversed, queued);
  sched_queued_limit = queued;
  sched_program(model);
  cover_hit("quantum_written_while_backlogged");
  wait_cycles(2000);
  sched_measure(50000, window);
  sched_check_window("quantum_after", model, window);
  sched_stop();
endtask

// Congestion limit: the peer's target marks every response, so each class's
// issue rate falls to the congestion controller's floor of 1/4, which then
// limits class 0 (weight 8) and none of the others. Class 0 has the largest
// quantum and the others one line per weight, so a round is shorter than
// what the bucket of class 0 carries over while it waits for its quantum.
// With four lines per weight the rounds were four times longer and class 0
// fell 3.0% short of its limit.
localparam int unsigned SchedCcFloor = RateOne / 4;
localparam int unsigned SchedCcStep = 16;
localparam int unsigned SchedCcSettleCycles = 10000;

task automatic read_cc_rates(tl_service_model model);
  for (int cls = 0; cls < NumClasses; cls++) begin
    logic [ApbDataWidth-1:0] data;
    csr_read(0, RegCcClassRate + 12'(4 * cls), data);
    model.cc_rate[cls] = data[RateWidth:0];
  end
endtask

task automatic test_sched_cc();
  tl_service_model model = sched_weighted_model(1);
  int unsigned queued[NumClasses];
  sched_window_t window;

  model.quantum[0] = 255;
  weighted_depths(SchedWeights, queued);
  sched_start(0, 1, 0, queued);
  wait_link_up();
  sched_program(model);
  csr_write(1, RegTgtCong, 32'h0);
  csr_write(0, RegCcStep, (32'(SchedCcFloor) << 16) | 32'(SchedCcStep));
  csr_write(0, RegCcCtrl, 32'h11);
  wait_cycles(SchedCcSettleCycles);

  read_cc_rates(model);
  foreach (model.cc_rate[cls])
    if (model.cc_rate[cls] != SchedCcFloor)
      tb_error($sformatf("cc: CC_CLASS_RATE of class %0d is %0d with every response marked, floor %0d", cls,
                         model.cc_rate[cls], SchedCcFloor));
  sched_measure(50000, window);
  sched_check_window("cc", model, window);
  if (window.memory[0] < 0.8 * model.unlimited_rate(0, rate_sum(window.memory))) cover_hit("sched_cc_limit");
  read_cc_rates(model);
  foreach (model.cc_rate[cls])
    if (model.cc_rate[cls] != SchedCcFloor)
      tb_error($sformatf("cc: CC_CLASS_RATE of class %0d moved to %0d during the window", cls, model.cc_rate[cls]));
  sched_stop();
endtask

initial begin
  wait (test_started);
  if (test_name.len() > 6 && test_name.substr(0, 5) == "sched_") begin
    test_matches++;
    case (test_name)
      "sched_drr_reads": test_sched_drr(1, 0, 0);
      "sched_drr_writes": test_sched_drr(0, 1, 0);
      "sched_drr_mixed": test_sched_drr(1, 1, 1);
      "sched_strict": test_sched_strict();
      "sched_fifo": test_sched_fifo();
      "sched_rates": test_sched_rates();
      "sched_watchdog_pair": test_sched_watchdog_pair();
      "sched_quantum_change": test_sched_quantum_change();
      "sched_cc": test_sched_cc();
      default: tb_error($sformatf("unknown test %s", test_name));
    endcase
    test_done = 1;
  end
end
