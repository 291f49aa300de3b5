// Request queue unit testbench

module tb_req_queue;
  import tl_pkg::*;

  localparam int unsigned NumLists = 2 * NumClasses;
  localparam int unsigned AppendLatency = 3;

  logic clk;
  logic rst_n;
  cfg_rq_t cfg;
  cfg_rq_t cfg_in;

  logic [NumPorts-1:0] req_valid;
  logic [NumPorts-1:0] req_ready;
  rq_req_t [NumPorts-1:0] req;
  rq_entry_t alloc_entry;
  rq_block_t alloc_block;
  logic [NumPorts-1:0] wdata_valid;
  logic [NumPorts-1:0] wdata_ready;
  rq_wdata_t [NumPorts-1:0] wdata;
  rq_head_t [NumClasses-1:0][1:0] head;
  rq_head_t [NumClasses-1:0][1:0] head_next;
  rq_head_t [NumClasses-1:0][1:0] head_if_kept;
  rq_head_t [NumClasses-1:0][1:0] head_if_popped;
  grant_t pop;
  logic pop_valid;
  rq_pop_t pop_out;
  logic data_rd_en;
  rq_block_t data_rd_block;
  line_index_t data_rd_line;
  line_t data_rd_data;
  strb_t data_rd_strb;
  logic pack_free_valid;
  rq_block_t pack_free_block;
  logic flush_free_valid;
  logic flush_free_ready;
  rq_block_t flush_free_block;

  tl_req_queue u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg_in),
      .req_valid_i       (req_valid),
      .req_ready_o       (req_ready),
      .req_i             (req),
      .alloc_entry_o     (alloc_entry),
      .alloc_block_o     (alloc_block),
      .wdata_valid_i     (wdata_valid),
      .wdata_ready_o     (wdata_ready),
      .wdata_i           (wdata),
      .head_o            (head),
      .head_next_o       (head_next),
      .head_if_kept_o    (head_if_kept),
      .head_if_popped_o  (head_if_popped),
      .pop_i             (pop),
      .pop_valid_o       (pop_valid),
      .pop_o             (pop_out),
      .data_rd_en_i      (data_rd_en),
      .data_rd_block_i   (data_rd_block),
      .data_rd_line_i    (data_rd_line),
      .data_rd_data_o    (data_rd_data),
      .data_rd_strb_o    (data_rd_strb),
      .pack_free_valid_i (pack_free_valid),
      .pack_free_block_i (pack_free_block),
      .flush_free_valid_i(flush_free_valid),
      .flush_free_ready_o(flush_free_ready),
      .flush_free_block_i(flush_free_block)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------------------------

  int unsigned cycle;
  int unsigned errors;

  // Per entry
  rq_req_t entry_req[RqEntries];
  port_t entry_port[RqEntries];
  rq_block_t entry_block[RqEntries];
  logic entry_sparse[RqEntries];
  bit entry_held[RqEntries];
  int unsigned entry_appended[RqEntries];
  enq_seq_t entry_seq[RqEntries];
  enq_seq_t next_seq;

  // Per block
  bit block_held[RqBlocks];
  class_t block_class[RqBlocks];
  line_t block_data[RqBlocks][LinesPerBlock];
  strb_t block_strb[RqBlocks][LinesPerBlock];

  // Lists in append order
  int lists[NumLists][$];

  // Occupancy per class, as the reservation rules count it
  int reads_held[NumClasses];
  int writes_held[NumClasses];
  int blocks_held[NumClasses];

  // Pops on their way out. The entry is free again from the grant on and may be handed out
  // before it leaves on pop_o, so its contents are copied here.
  typedef struct {
    int unsigned due;
    int entry;
    rq_req_t req;
    port_t port;
    rq_block_t block;
    logic sparse;
  } pop_due_t;
  pop_due_t pops_due[$];

  // New minimums are in force this many cycles after the register write
  localparam int unsigned MinChangeCycles = 5;

  // Stimulus knobs
  int grant_percent;
  int req_percent;
  int wdata_percent;
  int read_percent;
  int flush_percent;
  int packer_percent;
  int class_lo;
  int class_hi;
  bit grant_one_list;
  int grant_list;
  int unsigned grants;
  int unsigned enqueues;

  function automatic int list_of(class_t cls, dir_e dir);
    return 2 * int'(cls) + int'(dir);
  endfunction

  function automatic int min_int(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int max_int(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // Reservation rule, computed from the whole occupancy
  function automatic bit may_allocate(class_t cls, dir_e dir);
    int rest[NumClasses];
    int shared_hdr;
    int shared_blk;
    int cap_hdr;
    int cap_blk;
    int sum_hdr;
    int sum_blk;
    bit hdr_ok;
    bit blk_ok;
    shared_hdr = 0;
    shared_blk = 0;
    sum_hdr = 0;
    sum_blk = 0;
    for (int c = 0; c < NumClasses; c++) begin
      int in_write_reserve;
      in_write_reserve = min_int(writes_held[c], int'(cfg.min_write_headers[c]));
      rest[c] = reads_held[c] + writes_held[c] - in_write_reserve;
      shared_hdr += max_int(0, rest[c] - int'(cfg.min_headers[c]));
      shared_blk += max_int(0, blocks_held[c] - int'(cfg.min_blocks[c]));
      sum_hdr += int'(cfg.min_headers[c]) + int'(cfg.min_write_headers[c]);
      sum_blk += int'(cfg.min_blocks[c]);
    end
    cap_hdr = max_int(0, RqEntries - sum_hdr);
    cap_blk = max_int(0, RqBlocks - sum_blk);
    hdr_ok = (rest[cls] < int'(cfg.min_headers[cls])) || (shared_hdr < cap_hdr) ||
        ((dir == DirWrite) && (writes_held[cls] < int'(cfg.min_write_headers[cls])));
    blk_ok = (dir == DirRead) || (blocks_held[cls] < int'(cfg.min_blocks[cls])) ||
        (shared_blk < cap_blk);
    return hdr_ok && blk_ok;
  endfunction

  // Headers and blocks of the shared pools in use above their caps
  function automatic int shared_over();
    int shared_hdr;
    int shared_blk;
    int sum_hdr;
    int sum_blk;
    shared_hdr = 0;
    shared_blk = 0;
    sum_hdr = 0;
    sum_blk = 0;
    for (int c = 0; c < NumClasses; c++) begin
      int rest;
      rest = reads_held[c] + writes_held[c] - min_int(writes_held[c], int'(cfg.min_write_headers[c]));
      shared_hdr += max_int(0, rest - int'(cfg.min_headers[c]));
      shared_blk += max_int(0, blocks_held[c] - int'(cfg.min_blocks[c]));
      sum_hdr += int'(cfg.min_headers[c]) + int'(cfg.min_write_headers[c]);
      sum_blk += int'(cfg.min_blocks[c]);
    end
    return max_int(0, shared_hdr - max_int(0, RqEntries - sum_hdr)) +
        max_int(0, shared_blk - max_int(0, RqBlocks - sum_blk));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Port drivers
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    int entry;
    rq_block_t block;
    class_t cls;
    int first_line;
    int last_line;
    int line;
    logic sparse;
  } wjob_t;

  wjob_t wjobs[NumPorts][$];
  bit req_pending[NumPorts];
  bit withdraw_requests;
  line_t wline_data[NumPorts];
  strb_t wline_strb[NumPorts];

  function automatic rq_req_t random_req();
    rq_req_t r;
    int offset;
    int bytes_m1;
    logic [$bits(rq_req_t)-1:0] bits;
    for (int i = 0; i < $bits(rq_req_t); i += 32) begin
      bits[i+:32] = $urandom();
    end
    r = bits;
    r.dir = ($urandom_range(99) < read_percent) ? DirRead : DirWrite;
    r.cls = class_t'($urandom_range(class_hi, class_lo));
    r.atomic = (r.dir == DirWrite) && ($urandom_range(9) == 0);
    offset = $urandom_range(BlockBytes - 1);
    bytes_m1 = r.atomic ? $urandom_range(7) : $urandom_range(BlockBytes - 1 - offset);
    if (r.atomic) begin
      offset = offset & ~(LineBytes - 1);
    end
    r.addr[BlockOffsetWidth-1:0] = offset[BlockOffsetWidth-1:0];
    r.bytes_m1 = bytes_m1[BlockOffsetWidth-1:0];
    r.lines_m1 = line_index_t'(((offset + bytes_m1) / LineBytes) - (offset / LineBytes));
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Packer model
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    rq_block_t block;
    int first_line;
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

  // ---------------------------------------------------------------------------------------------
  // Drive, after the clock edge
  // ---------------------------------------------------------------------------------------------

  // The queue pops a list a cycle after its grant, so for that list the scheduler looks at the
  // entry behind the head, and so does this testbench
  int last_pop_list;
  rq_head_t expected_view[NumLists];
  bit expected_known;

  function automatic rq_head_t view(int l);
    return (l == last_pop_list) ? head_next[l/2][l%2] : head[l/2][l%2];
  endfunction

  task automatic drive();
    if (withdraw_requests) begin
      for (int p = 0; p < NumPorts; p++) begin
        req_pending[p] = 1'b0;
      end
      withdraw_requests = 1'b0;
    end

    // Enqueue requests stay stable until taken
    for (int p = 0; p < NumPorts; p++) begin
      if (!req_pending[p] && ($urandom_range(99) < req_percent)) begin
        req[p] = random_req();
        req_pending[p] = 1'b1;
      end
      req_valid[p] = req_pending[p];
    end

    // Write data, one line of the oldest job per port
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

    // Grants from the current heads
    pop = '0;
    if ($urandom_range(99) < grant_percent) begin
      int candidates[$];
      for (int l = 0; l < NumLists; l++) begin
        if (view(l).valid && (!grant_one_list || l == grant_list)) begin
          candidates.push_back(l);
        end
      end
      if (candidates.size() > 0) begin
        int l;
        l = candidates[$urandom_range(candidates.size()-1)];
        pop.valid = 1'b1;
        pop.cls = class_t'(l / 2);
        pop.dir = dir_e'(l % 2);
      end
    end

    // Packer reads and block returns
    data_rd_en = 1'b0;
    if (pjobs.size() > 0 && ($urandom_range(99) < packer_percent)) begin
      data_rd_en = 1'b1;
      data_rd_block = pjobs[0].block;
      data_rd_line = line_index_t'(pjobs[0].line);
    end
    pack_free_valid  = 1'b0;
    flush_free_valid = flush_pending;
    if (!flush_pending && frees.size() > 0 && ($urandom_range(99) < packer_percent)) begin
      if ($urandom_range(99) < flush_percent) begin
        flush_pending = 1'b1;
        flush_free_valid = 1'b1;
        flush_free_block = frees.pop_front();
      end else begin
        pack_free_valid = 1'b1;
        pack_free_block = frees.pop_front();
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Sample, before the clock edge
  // ---------------------------------------------------------------------------------------------

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic free_block(rq_block_t block);
    if (!block_held[block]) begin
      fail($sformatf("block %0d returned while free", block));
    end
    block_held[block] = 1'b0;
    blocks_held[block_class[block]]--;
  endtask

  task automatic sample ();
    // Heads against the lists
    for (int l = 0; l < NumLists; l++) begin
      rq_head_t h;
      h = view(l);
      // The heads offered for this cycle in the cycle before
      if (expected_known && (h.valid !== expected_view[l].valid ||
                             (h.valid && h !== expected_view[l]))) begin
        fail($sformatf("list %0d shows another head than the one offered for it", l));
      end
      if (h.valid) begin
        if (lists[l].size() == 0) begin
          fail($sformatf("list %0d shows a head but is empty", l));
        end else begin
          int e;
          e = lists[l][0];
          if (h.port !== entry_port[e] || h.id !== entry_req[e].id ||
              h.cost !== entry_req[e].cost || h.lines_m1 !== entry_req[e].lines_m1 ||
              h.atomic !== entry_req[e].atomic || h.seq !== entry_seq[e]) begin
            fail($sformatf("list %0d head does not match entry %0d", l, e));
          end
        end
      end else if (lists[l].size() > 0 &&
                   cycle >= entry_appended[lists[l][0]] + AppendLatency) begin
        fail($sformatf("list %0d head missing for entry %0d", l, lists[l][0]));
      end
    end

    // Enqueue legality, against the occupancy at the start of the cycle
    if (!$onehot0(req_ready)) begin
      fail("more than one port made ready");
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (req_ready[p] && !req_valid[p]) begin
        fail($sformatf("port %0d made ready without a request", p));
      end
      if (req_valid[p] && req_ready[p]) begin
        if (!may_allocate(req[p].cls, req[p].dir)) begin
          fail($sformatf("port %0d class %0d took space held for others", p, req[p].cls));
        end
      end
    end

    // Heads of the next cycle, and the grant
    for (int l = 0; l < NumLists; l++) begin
      expected_view[l] = (pop.valid && l == list_of(pop.cls, pop.dir)) ?
          head_if_popped[l/2][l%2] : head_if_kept[l/2][l%2];
    end
    expected_known = 1;
    last_pop_list = pop.valid ? list_of(pop.cls, pop.dir) : -1;
    if (pop.valid) begin
      int l;
      l = list_of(pop.cls, pop.dir);
      if (lists[l].size() == 0) begin
        fail("grant of an empty list");
      end else begin
        int e;
        e = lists[l].pop_front();
        pops_due.push_back('{due: cycle + PopLatency, entry: e, req: entry_req[e],
                           port: entry_port[e], block: entry_block[e], sparse: entry_sparse[e]});
        entry_held[e] = 1'b0;
        if (pop.dir == DirWrite) begin
          writes_held[pop.cls]--;
        end else begin
          reads_held[pop.cls]--;
        end
        grants++;
      end
    end

    // Popped entries, exactly PopLatency after the grant
    if (pops_due.size() > 0 && pops_due[0].due == cycle) begin
      pop_due_t d;
      int e;
      d = pops_due.pop_front();
      e = d.entry;
      if (!pop_valid) begin
        fail($sformatf("entry %0d not popped on time", e));
      end else if (pop_out.entry !== rq_entry_t'(e) || pop_out.req !== d.req ||
                   pop_out.port !== d.port ||
                   (d.req.dir == DirWrite &&
                    (pop_out.block !== d.block || pop_out.sparse !== d.sparse))) begin
        fail($sformatf("popped entry %0d content wrong", e));
      end
      if (d.req.dir == DirWrite) begin
        pjobs.push_back('{block: d.block, first_line: int'(d.req.addr[7:6]),
                        last_line: int'(d.req.addr[7:6]) + int'(d.req.lines_m1),
                        line: int'(d.req.addr[7:6])});
      end
    end else if (pop_valid) begin
      fail("unexpected pop");
    end

    // Enqueue
    for (int p = 0; p < NumPorts; p++) begin
      if (req_valid[p] && req_ready[p]) begin
        int e;
        e = int'(alloc_entry);
        if (entry_held[e]) begin
          fail($sformatf("entry %0d handed out twice", e));
        end
        entry_held[e]  = 1'b1;
        entry_req[e]   = req[p];
        entry_port[e]  = port_t'(p);
        req_pending[p] = 1'b0;
        enqueues++;
        if (req[p].dir == DirWrite) begin
          if (block_held[alloc_block]) begin
            fail($sformatf("block %0d handed out twice", alloc_block));
          end
          block_held[alloc_block]  = 1'b1;
          block_class[alloc_block] = req[p].cls;
          blocks_held[req[p].cls]++;
          writes_held[req[p].cls]++;
          entry_block[e] = alloc_block;
          wjobs[p].push_back('{entry: e, block: alloc_block, cls: req[p].cls,
                             first_line: int'(req[p].addr[7:6]),
                             last_line: int'(req[p].addr[7:6]) + int'(req[p].lines_m1),
                             line: int'(req[p].addr[7:6]), sparse: logic'($urandom_range(1))});
        end else begin
          reads_held[req[p].cls]++;
          entry_appended[e] = cycle;
          entry_seq[e] = next_seq;
          next_seq++;
          lists[list_of(req[p].cls, DirRead)].push_back(e);
        end
      end
    end

    // Write data
    if (!$onehot0(wdata_ready)) begin
      fail("more than one write data port made ready");
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (wdata_valid[p] && wdata_ready[p]) begin
        wjob_t job;
        job = wjobs[p][0];
        block_data[job.block][job.line] = wline_data[p];
        block_strb[job.block][job.line] = wline_strb[p];
        if (job.line == job.last_line) begin
          void'(wjobs[p].pop_front());
          entry_sparse[job.entry] = job.sparse;
          entry_appended[job.entry] = cycle;
          entry_seq[job.entry] = next_seq;
          next_seq++;
          lists[list_of(job.cls, DirWrite)].push_back(job.entry);
        end else begin
          wjobs[p][0].line++;
        end
      end
    end

    // Packer reads, checked WdataRdLatency later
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

    // Block returns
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

    cycle++;
  endtask

  // One process drives and samples every cycle, and the phases below only set its knobs and
  // count cycles. This keeps the model code in one place in the compiled testbench.
  // The phases run at the rising edge, so anything they change that reaches the queue (the
  // settings and withdrawn requests) is passed on here at the falling edge. Otherwise a
  // simulator may clock the queue with the new value in the same edge the model sampled.
  bit   loop_on;
  event sampled;

  always begin
    @(negedge clk);
    cfg_in = cfg;
    if (loop_on) begin
      drive();
      fill_drive();
    end
    @(posedge clk);
    if (loop_on) begin
      fill_sample();
      sample ();
    end
    ->sampled;
  end

  task automatic step(int unsigned cycles);
    repeat (cycles) @(sampled);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------------------------

  task automatic reset_model();
    last_pop_list = -1;
    expected_known = 0;
    for (int e = 0; e < RqEntries; e++) begin
      entry_held[e] = 1'b0;
    end
    for (int b = 0; b < RqBlocks; b++) begin
      block_held[b] = 1'b0;
    end
    for (int l = 0; l < NumLists; l++) begin
      lists[l].delete();
    end
    for (int c = 0; c < NumClasses; c++) begin
      reads_held[c]  = 0;
      writes_held[c] = 0;
      blocks_held[c] = 0;
    end
    for (int p = 0; p < NumPorts; p++) begin
      wjobs[p].delete();
      req_pending[p] = 1'b0;
    end
    pops_due.delete();
    pjobs.delete();
    reads_due.delete();
    frees.delete();
    next_seq = '0;
    req_valid = '0;
    wdata_valid = '0;
    pop = '0;
    data_rd_en = 1'b0;
    pack_free_valid = 1'b0;
    flush_free_valid = 1'b0;
    flush_pending = 1'b0;
    withdraw_requests = 1'b0;
  endtask

  // Valid is held high on every input during reset, and nothing may be taken once the first
  // edge has reset the flops
  task automatic apply_reset();
    loop_on = 1'b0;
    rst_n   = 1'b0;
    reset_model();
    req_valid = '1;
    wdata_valid = '1;
    flush_free_valid = 1'b1;
    // From a random start state the flops are reset at the latest by the first edge
    @(posedge clk);
    repeat (3) begin
      @(posedge clk);
      if (req_ready != '0 || wdata_ready != '0 || flush_free_ready) begin
        fail("an input was taken in reset");
      end
    end
    @(negedge clk);
    req_valid = '0;
    wdata_valid = '0;
    flush_free_valid = 1'b0;
    rst_n = 1'b1;
    loop_on = 1'b1;
  endtask

  // Stop new requests and run until everything is granted, read and returned
  task automatic drain();
    int unsigned limit;
    int busy;
    req_percent = 0;
    grant_percent = 100;
    grant_one_list = 1'b0;
    wdata_percent = 100;
    packer_percent = 100;
    limit = 0;
    do begin
      step(1);
      busy = pops_due.size() + pjobs.size() + frees.size() + reads_due.size();
      for (int p = 0; p < NumPorts; p++) begin
        busy += wjobs[p].size() + int'(req_pending[p]);
      end
      for (int l = 0; l < NumLists; l++) begin
        busy += lists[l].size();
      end
      busy += int'(flush_pending);
      limit++;
    end while (busy != 0 && limit < 20000);
    if (busy != 0) begin
      $display("pops %0d pjobs %0d frees %0d reads %0d flush %0d", pops_due.size(), pjobs.size(),
               frees.size(), reads_due.size(), flush_free_valid);
      for (int p = 0; p < NumPorts; p++) begin
        $display("port %0d wjobs %0d pending %0d cls %0d dir %0d", p, wjobs[p].size(),
                 req_pending[p], req[p].cls, req[p].dir);
      end
      for (int l = 0; l < NumLists; l++) begin
        $display("list %0d size %0d", l, lists[l].size());
      end
      for (int c = 0; c < NumClasses; c++) begin
        $display("class %0d reads %0d writes %0d blocks %0d", c, reads_held[c], writes_held[c],
                 blocks_held[c]);
      end
      fail("queue did not drain");
    end
    step(4);
  endtask

  task automatic set_reservations(int headers, int write_headers, int blocks);
    for (int c = 0; c < NumClasses; c++) begin
      cfg.min_headers[c] = RqEntryWidth'(headers);
      cfg.min_write_headers[c] = RqEntryWidth'(write_headers);
      cfg.min_blocks[c] = RqBlockWidth'(blocks);
    end
  endtask

  task automatic random_traffic(int unsigned cycles);
    req_percent = 60;
    grant_percent = 50;
    wdata_percent = 70;
    read_percent = 50;
    flush_percent = 20;
    packer_percent = 70;
    class_lo = 0;
    class_hi = NumClasses - 1;
    grant_one_list = 1'b0;
    step(cycles);
  endtask

  int unsigned first_accept;
  int unsigned last_accept;

  // Fill one list while nothing is granted and count what it gets
  bit fill_on;
  int fill_cls;
  dir_e fill_dir;
  int fill_port;
  int fill_taken;
  int fill_idle;

  // The filled port always has a request of the chosen list up
  task automatic fill_drive();
    if (fill_on && !req_pending[fill_port]) begin
      req[fill_port] = random_req();
      req[fill_port].cls = class_t'(fill_cls);
      req[fill_port].dir = fill_dir;
      req[fill_port].atomic = 1'b0;
      req_pending[fill_port] = 1'b1;
      req_valid[fill_port] = 1'b1;
    end
  endtask

  task automatic fill_sample();
    if (!fill_on) return;
    if (req_valid[fill_port] && req_ready[fill_port]) begin
      if (fill_taken == 0) first_accept = cycle;
      last_accept = cycle;
      fill_taken++;
      fill_idle = 0;
    end else begin
      fill_idle++;
    end
  endtask

  task automatic fill_count(int cls, dir_e dir, int port, output int taken);
    first_accept = 0;
    last_accept = 0;
    grant_percent = 0;
    req_percent = 0;
    wdata_percent = 0;
    packer_percent = 0;
    fill_cls = cls;
    fill_dir = dir;
    fill_port = port;
    fill_taken = 0;
    fill_idle = 0;
    fill_on = 1'b1;
    while (fill_idle < 20) begin
      step(1);
    end
    fill_on = 1'b0;
    taken   = fill_taken;
  endtask

  task automatic check_count(string what, int got, int expected);
    if (got != expected) begin
      fail($sformatf("%s: %0d taken, expected %0d", what, got, expected));
    end else begin
      $display("%s: %0d taken", what, got);
    end
  endtask

  // One list backlogged and granted every cycle
  task automatic throughput(int cls, dir_e dir, int count);
    int taken;
    int unsigned first_grant;
    int unsigned start_grants;
    fill_count(cls, dir, 0, taken);
    withdraw_requests = 1'b1;
    if (taken < count) begin
      fail($sformatf("throughput fill got %0d entries", taken));
    end
    wdata_percent = 100;
    while (wjobs[0].size() > 0) begin
      step(1);
    end
    step(AppendLatency + 1);
    grant_one_list = 1'b1;
    grant_list = list_of(class_t'(cls), dir);
    grant_percent = 100;
    start_grants = grants;
    first_grant = cycle;
    step(count);
    if (grants - start_grants != count) begin
      fail($sformatf(
           "class %0d dir %0d: %0d grants in %0d cycles", cls, dir, grants - start_grants, count));
    end else begin
      $display("class %0d dir %0d: %0d grants in %0d cycles", cls, dir, count, cycle - first_grant);
    end
    drain();
  endtask

  initial begin
    int taken;
    int unsigned seed;
    string test;
    errors = 0;
    cycle = 0;
    grants = 0;
    enqueues = 0;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    cfg = '0;
    set_reservations(4, 2, 2);
    read_percent = 50;
    class_lo = 0;
    class_hi = NumClasses - 1;
    apply_reset();
    step(5);

    if (!$value$plusargs("TEST=%s", test)) begin
      test = "all";
    end

    // Random traffic with small reservations
    if (test == "all" || test == "random") begin
      random_traffic(20000);
      drain();

      // Grants starved, so the queue runs full and the reservations decide every enqueue
      set_reservations(24, 8, 6);
      step(8);
      random_traffic(2000);
      grant_percent = 4;
      read_percent  = 90;
      step(10000);
      drain();
      $display("random: %0d enqueued, %0d granted", enqueues, grants);
    end

    // Reservations: each class fills what it may while nothing is granted
    if (test == "all" || test == "reserve") begin
      set_reservations(8, 4, 4);
      step(8);
      fill_count(0, DirRead, 0, taken);
      check_count("class 0 reads", taken, 8 + RqEntries - NumClasses * 12);
      fill_count(1, DirWrite, 1, taken);
      check_count("class 1 writes", taken, 12);
      fill_count(2, DirRead, 2, taken);
      check_count("class 2 reads", taken, 8);
      fill_count(2, DirWrite, 3, taken);
      check_count("class 2 writes", taken, 4);
      withdraw_requests = 1'b1;
      drain();

      // Block reservations bind before headers
      set_reservations(0, 0, 12);
      step(8);
      fill_count(3, DirWrite, 3, taken);
      check_count("class 3 writes", taken, 12 + RqBlocks - NumClasses * 12);
      fill_count(4, DirWrite, 0, taken);
      check_count("class 4 writes", taken, 12);
      withdraw_requests = 1'b1;
      drain();
    end

    // New minimums written under traffic: they are in force within five cycles, the shared
    // use that other classes hold above the new cap drains by grants, and then class 0 finds
    // its whole new minimum
    if (test == "all" || test == "min_change") begin
      int unsigned written;
      int unsigned waited;
      int rest0;
      set_reservations(4, 2, 2);
      step(8);

      // Class 0 stays idle while the others fill the queue, so its new minimums always land on
      // blocks that the others hold in the shared pool, whatever the random mix
      random_traffic(0);
      class_lo = 1;
      step(2000);
      grant_percent = 4;
      step(3000);

      // A request taken in the cycle of the write still counts under the old values, which
      // the rule model here does not follow, so requests pause around the write
      withdraw_requests = 1'b1;
      req_percent = 0;
      step(1);
      cfg.min_headers[0] = RqEntryWidth'(96);
      cfg.min_write_headers[0] = RqEntryWidth'(16);
      cfg.min_blocks[0] = RqBlockWidth'(24);
      written = cycle;
      while (u_dut.u_space.cfg_q != cfg || u_dut.u_space.settle_q != 2'd3) begin
        step(1);
        if (cycle - written > MinChangeCycles) break;
      end
      waited = cycle - written;
      $display("min_change: new minimums in force %0d cycles after the write, %0d over the cap",
               waited, shared_over());
      if (waited > MinChangeCycles) fail("new minimums not in force within the bound");
      if (shared_over() == 0) fail("the change left no shared use above the new cap to drain");

      // Traffic goes on under the new values while the excess drains
      random_traffic(1);
      written = cycle;
      while (shared_over() != 0 && cycle - written < 20000) step(1);
      $display("min_change: shared use within the new cap %0d cycles later", cycle - written);
      if (shared_over() != 0) fail("shared use never came back under the new cap");
      random_traffic(2000);

      // Class 1 takes every header it may, and class 0 must still find its own
      withdraw_requests = 1'b1;
      fill_count(1, DirRead, 1, taken);
      rest0 = reads_held[0] + writes_held[0] - min_int(writes_held[0], 16);
      fill_count(0, DirRead, 0, taken);
      check_count("class 0 reads after the change", taken, max_int(0, 96 - rest0));
      withdraw_requests = 1'b1;
      drain();
    end

    // One list granted every cycle, after enough traffic that entries come from the free list
    if (test == "all" || test == "throughput") begin
      random_traffic(2000);
      drain();
      set_reservations(0, 0, 0);
      step(8);
      read_percent = 100;
      throughput(5, DirRead, 300);
      read_percent = 0;
      throughput(6, DirWrite, 100);
    end

    // Reset in mid-traffic, then traffic again
    if (test == "all" || test == "reset") begin
      random_traffic(3000);
      apply_reset();
      random_traffic(5000);
      drain();
    end

    if (errors == 0) begin
      $display("%0d enqueued, %0d granted", enqueues, grants);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
