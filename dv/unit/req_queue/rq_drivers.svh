// Port, packer and reservation drivers of the request queue benches

// The including bench must declare burst_t and the stimulus knobs ahead of this file. Its own
// fail(), reserve() and random_req() are called by name, so each bench keeps its variant.

// Port sides
bit shown[NumPorts][2];
burst_t shown_burst[NumPorts][2];
bit seen[NumPorts][2];
bit held[NumPorts][2];
bit taken_report[NumPorts][2];
burst_t taken_burst[NumPorts][2];
burst_t taken[NumPorts][$];

typedef struct {
  int entry;
  rq_block_t block;
  class_t cls;
  int last_line;
  int line;
  logic sparse;
} wjob_t;

wjob_t wjobs[NumPorts][$];
bit req_pending[NumPorts];
line_t wline_data[NumPorts];
strb_t wline_strb[NumPorts];

// Packer
typedef struct {
  rq_block_t block;
  int last_line;
  int line;
} pjob_t;

typedef struct {
  int unsigned due;
  rq_block_t block;
  int line;
} rd_due_t;

pjob_t pjobs[$];
rd_due_t reads_due[$];
rq_block_t frees[$];
bit flush_pending;

function automatic int min_int(int a, int b);
  return (a < b) ? a : b;
endfunction

function automatic int max_int(int a, int b);
  return (a > b) ? a : b;
endfunction

// Shared use and caps of the headers and blocks, straight from the reservation rule
function automatic void shared_use(output int shared_hdr, output int shared_blk,
                                   output int cap_hdr, output int cap_blk);
  int sum_hdr;
  int sum_blk;
  shared_hdr = 0;
  shared_blk = 0;
  sum_hdr = 0;
  sum_blk = 0;
  for (int c = 0; c < NumClasses; c++) begin
    int rest;
    rest = reads_held[c] + writes_held[c] -
        min_int(writes_held[c], int'(cfg.min_write_headers[c]));
    shared_hdr += max_int(0, rest - int'(cfg.min_headers[c]));
    shared_blk += max_int(0, blocks_held[c] - int'(cfg.min_blocks[c]));
    sum_hdr += int'(cfg.min_headers[c]) + int'(cfg.min_write_headers[c]);
    sum_blk += int'(cfg.min_blocks[c]);
  end
  cap_hdr = max_int(0, RqEntries - sum_hdr);
  cap_blk = max_int(0, RqBlocks - sum_blk);
endfunction

// Show a burst on a free channel
task automatic show(int p, burst_t b);
  shown[p][b.dir] = 1'b1;
  shown_burst[p][b.dir] = b;
  seen[p][b.dir] = 1'b0;
endtask

// Reports to the queue
task automatic drive_reports();
  for (int p = 0; p < NumPorts; p++) begin
    for (int d = 0; d < 2; d++) begin
      burst_t b;
      b = taken_report[p][d] ? taken_burst[p][d] : shown_burst[p][d];
      rsv[p][d].offer = shown[p][d] && seen[p][d] && !held[p][d];
      rsv[p][d].taken = taken_report[p][d];
      rsv[p][d].cls = b.cls;
      rsv[p][d].count = rsv_count_t'(b.count);
    end
  end
endtask

// Pieces of taken bursts, which stay stable until enqueued
task automatic drive_requests();
  for (int p = 0; p < NumPorts; p++) begin
    if (!req_pending[p] && taken[p].size() > 0 && ($urandom_range(99) < req_percent)) begin
      req[p] = random_req(taken[p][0]);
      req_pending[p] = 1'b1;
    end
    req_valid[p] = req_pending[p];
  end
endtask

// Write data, one line of the oldest job per port
task automatic drive_wdata();
  for (int p = 0; p < NumPorts; p++) begin
    wdata_valid[p] = 1'b0;
    if (wjobs[p].size() > 0 && ($urandom_range(99) < wdata_percent)) begin
      wjob_t job;
      job = wjobs[p][0];
      wdata_valid[p] = 1'b1;
      wdata[p].entry = rq_entry_t'(job.entry);
      wdata[p].block = job.block;
      wdata[p].line = line_index_t'(job.line);
      for (int i = 0; i < AxiDataWidth; i += 32) begin
        wline_data[p][i+:32] = $urandom();
      end
      wline_strb[p] = {$urandom(), $urandom()};
      wdata[p].data = wline_data[p];
      wdata[p].strb = wline_strb[p];
      wdata[p].last = job.line == job.last_line;
      wdata[p].sparse = job.sparse;
      wdata[p].cls = job.cls;
    end
  end
endtask

// Port levels and class limits, as the tracker and the scheduler register them
task automatic drive_room(int limited_percent);
  for (int p = 0; p < NumPorts; p++) begin
    if (port_stalled[p]) begin
      port_room[p] = '0;
    end else if (room_all || $urandom_range(99) < 60) begin
      port_room[p] = '{cap_lines: LevelMax, stream_lines: LevelMax, write_tag: 1'b1};
    end else begin
      port_room[p].cap_lines = RoomLevelWidth'($urandom_range(LinesPerBlock));
      port_room[p].stream_lines = RoomLevelWidth'($urandom_range(LinesPerBlock));
      port_room[p].write_tag = logic'($urandom_range(1));
    end
  end
  for (int c = 0; c < NumClasses; c++) begin
    class_limited[c] = $urandom_range(99) < limited_percent;
  end
endtask

// Packer reads and block returns
task automatic drive_packer(int flushed_percent);
  data_rd_en = 1'b0;
  if (pjobs.size() > 0 && ($urandom_range(99) < packer_percent)) begin
    data_rd_en = 1'b1;
    data_rd_block = pjobs[0].block;
    data_rd_line = line_index_t'(pjobs[0].line);
  end
  pack_free_valid  = 1'b0;
  flush_free_valid = flush_pending;
  if (!flush_pending && frees.size() > 0 && ($urandom_range(99) < packer_percent)) begin
    if ($urandom_range(99) < flushed_percent) begin
      flush_pending = 1'b1;
      flush_free_valid = 1'b1;
      flush_free_block = frees.pop_front();
    end else begin
      pack_free_valid = 1'b1;
      pack_free_block = frees.pop_front();
    end
  end
endtask

task automatic free_block(rq_block_t block);
  if (!block_held[block]) begin
    fail($sformatf("block %0d returned while free", block));
  end
  block_held[block] = 1'b0;
  blocks_held[block_class[block]]--;
  port_blk[block_port[block]]--;
endtask

// One port side at the grants of the cycle. Without room the port keeps a granted burst and
// its grant.
task automatic take_burst(int p, int d, bit open, bit grant);
  if (grant && !(shown[p][d] && seen[p][d] && !held[p][d])) begin
    fail($sformatf("port %0d direction %0d: grant without an offer", p, d));
  end else if (shown[p][d]) begin
    bit room;
    room = $urandom_range(99) < room_percent;
    if (grant) begin
      reserve(p, shown_burst[p][d]);
    end
    if (room && (open || grant || held[p][d])) begin
      if (!grant && !held[p][d]) begin
        reserve(p, shown_burst[p][d]);
        taken_report[p][d] = 1'b1;
        taken_burst[p][d] = shown_burst[p][d];
      end
      shown[p][d] = 1'b0;
      held[p][d] = 1'b0;
      seen[p][d] = 1'b0;
    end else begin
      held[p][d] = held[p][d] || grant;
      seen[p][d] = 1'b1;
    end
  end
endtask

// Packer reads, checked WdataRdLatency later, and block returns
task automatic sample_packer();
  if (reads_due.size() > 0 && reads_due[0].due == cycle) begin
    rd_due_t d;
    d = reads_due.pop_front();
    if (data_rd_data !== block_data[d.block][d.line] ||
        data_rd_strb !== block_strb[d.block][d.line]) begin
      fail($sformatf("block %0d line %0d read back wrong", d.block, d.line));
    end
  end
  if (data_rd_en) begin
    reads_due.push_back('{due: cycle + WdataRdLatency, block: data_rd_block,
                        line: int'(data_rd_line)});
    if (pjobs[0].line == pjobs[0].last_line) begin
      frees.push_back(pjobs[0].block);
      void'(pjobs.pop_front());
    end else begin
      pjobs[0].line++;
    end
  end

  if (pack_free_valid) begin
    free_block(pack_free_block);
  end
  if (flush_free_valid && flush_free_ready) begin
    free_block(flush_free_block);
    flush_pending = 1'b0;
  end
  if (pack_free_valid && flush_free_ready) begin
    fail("flush return taken beside a packer return");
  end
endtask

// Port sides, write jobs and packer empty, inputs idle
task automatic reset_drivers();
  for (int p = 0; p < NumPorts; p++) begin
    wjobs[p].delete();
    taken[p].delete();
    req_pending[p] = 1'b0;
    for (int d = 0; d < 2; d++) begin
      shown[p][d] = 1'b0;
      seen[p][d] = 1'b0;
      held[p][d] = 1'b0;
      taken_report[p][d] = 1'b0;
    end
  end
  pjobs.delete();
  reads_due.delete();
  frees.delete();
  rsv = '0;
  req_valid = '0;
  wdata_valid = '0;
  data_rd_en = 1'b0;
  pack_free_valid = 1'b0;
  flush_free_valid = 1'b0;
  flush_pending = 1'b0;
endtask
