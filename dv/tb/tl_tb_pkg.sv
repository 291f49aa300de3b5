// Testbench transactions, memory images and reference model
package tl_tb_pkg;
  import tl_pkg::*;

  localparam int unsigned NumInst = 2;
  localparam int unsigned TbIdWidth = 4;
  localparam int unsigned NumIds = 1 << TbIdWidth;
  localparam int unsigned LaneBytes = LineBytes;

  // Byte-lane loops run to these variables rather than to constants, so
  // that Verilator does not unroll them at every place they are inlined.
  int unsigned lane_count = LineBytes;
  int unsigned operand_limit = 32;

  typedef logic [TbIdWidth-1:0] tb_id_t;
  typedef logic [7:0] byte_t;
  typedef longint unsigned mem_key_t;

  typedef enum int {
    KindRead,
    KindWrite,
    KindAtomic
  } txn_kind_e;

  // ---------------------------------------------------------------------
  // Register offsets from the Tartu-LSL Register Map
  // ---------------------------------------------------------------------

  localparam logic [ApbAddrWidth-1:0] RegLinkCtrl = 12'h000;
  localparam logic [ApbAddrWidth-1:0] RegLinkTimers = 12'h008;
  localparam logic [ApbAddrWidth-1:0] RegLinkStatus = 12'h00c;
  localparam logic [ApbAddrWidth-1:0] RegUnmapped = 12'hffc;
  localparam logic [ApbAddrWidth-1:0] RegWdThreshold = 12'h018;
  localparam logic [ApbAddrWidth-1:0] RegApertureBaseLo = 12'h108;
  localparam logic [ApbAddrWidth-1:0] RegApertureBaseHi = 12'h10c;
  localparam logic [ApbAddrWidth-1:0] RegApertureMaskLo = 12'h110;
  localparam logic [ApbAddrWidth-1:0] RegApertureMaskHi = 12'h114;
  localparam logic [ApbAddrWidth-1:0] RegSchedMode = 12'h200;
  localparam logic [ApbAddrWidth-1:0] RegQuantum0 = 12'h208;
  localparam logic [ApbAddrWidth-1:0] RegQuantum1 = 12'h20c;

  // LINK_CTRL fields
  localparam int unsigned LinkEnableBit = 0;
  localparam int unsigned LinkMaxWidthShift = 4;
  localparam int unsigned LinkReqWidthShift = 8;
  localparam int unsigned LinkRetrainShift = 16;
  localparam int unsigned DefaultRetrainCount = 8;

  // LINK_TIMERS and LINK_STATUS fields
  localparam int unsigned QuietTimeShift = 16;
  localparam int unsigned QuietTimeWidth = 16;
  localparam int unsigned DefaultReplayTimeout = 512;
  localparam int unsigned LinkStateWidth = 3;

  // ---------------------------------------------------------------------
  // Error reporting and cycle count
  // ---------------------------------------------------------------------

  localparam int unsigned MaxErrorsShown = 50;

  int unsigned error_count;
  longint unsigned cycle;
  longint unsigned last_progress;

  function automatic void tb_error(string message);
    error_count++;
    if (error_count <= MaxErrorsShown) $display("[%0d] ERROR %s", cycle, message);
    if (error_count == MaxErrorsShown) $display("[%0d] further errors are counted but not shown", cycle);
  endfunction

  // Cover points, printed at the end of a test
  int unsigned cover_count[string];

  function automatic void cover_hit(string name);
    if (!cover_count.exists(name)) cover_count[name] = 0;
    cover_count[name]++;
  endfunction

  function automatic void tb_info(string message);
    $display("[%0d] %s", cycle, message);
  endfunction

  // ---------------------------------------------------------------------
  // One AXI transaction at an ingress port
  // ---------------------------------------------------------------------

  class tl_txn;
    int unsigned uid;
    int          inst;
    int          port;
    txn_kind_e   kind;
    tb_id_t      id;
    addr_t       addr;
    axi_len_t    len;
    axi_size_t   size;
    axi_burst_e  burst;
    axi_prot_t   prot;
    axi_qos_t    qos;
    axi_atop_t   atop;
    line_t       wdata[$];
    strb_t       wstrb[$];

    // Prediction
    axi_resp_e   exp_resp[$];
    line_t       exp_data[$];
    strb_t       exp_mask[$];
    axi_resp_e   exp_bresp;
    bit          exp_rdata;
    bit          local_error;
    bit          may_fail;

    // Progress
    line_t       rdata_seen[$];
    int          beats_seen;
    bit          b_seen;
    bit          r_seen;
    longint unsigned issue_cycle;
    longint unsigned accept_cycle;
    longint unsigned done_cycle;

    function automatic int beats();
      return int'(len) + 1;
    endfunction

    function automatic string describe();
      return $sformatf("uid %0d inst %0d port %0d %s id %0d addr %h len %0d size %0d burst %0d atop %h",
                       uid, inst, port, kind.name(), id, addr, len, size, burst, atop);
    endfunction
  endclass

  // ---------------------------------------------------------------------
  // AXI address arithmetic
  // ---------------------------------------------------------------------

  function automatic addr_t beat_address(addr_t addr, axi_len_t len, axi_size_t size,
                                         axi_burst_e burst, int beat);
    longint unsigned bytes = 64'(1) << size;
    longint unsigned aligned = (longint'(addr) >> size) << size;
    longint unsigned total;
    longint unsigned lower;
    longint unsigned address;
    case (burst)
      BurstFixed: return addr;
      BurstWrap: begin
        total = bytes * (longint'(len) + 1);
        lower = (longint'(addr) / total) * total;
        address = aligned + longint'(beat) * bytes;
        if (address >= lower + total) address -= total;
        return addr_t'(address);
      end
      default: return beat == 0 ? addr : addr_t'(aligned + longint'(beat) * bytes);
    endcase
  endfunction

  // Byte lanes of one beat
  function automatic strb_t lane_mask(addr_t beat_addr, axi_size_t size);
    int first = int'(beat_addr % LaneBytes);
    int last = int'((((longint'(beat_addr) >> size) << size) % LaneBytes) + (1 << size) - 1);
    strb_t mask = '0;
    if (last >= LaneBytes) last = LaneBytes - 1;
    for (int lane = first; lane <= last; lane++) mask[lane] = 1'b1;
    return mask;
  endfunction

  function automatic bit crosses_4k(addr_t addr, axi_len_t len, axi_size_t size);
    longint unsigned aligned = (longint'(addr) >> size) << size;
    longint unsigned last = aligned + (longint'(len) + 1) * (64'(1) << size) - 1;
    return (longint'(addr) >> 12) != (last >> 12);
  endfunction

  // ---------------------------------------------------------------------
  // Memory images
  // ---------------------------------------------------------------------

  // Contents of each instance's memory as the memory model holds it, and as
  // the reference model expects it. Bytes never written read as init_byte().
  byte_t mem_actual[mem_key_t];
  byte_t mem_expect[mem_key_t];
  bit mem_unknown[mem_key_t];
  int line_busy[mem_key_t];

  function automatic mem_key_t mem_key(int inst, addr_t addr);
    return (mem_key_t'(inst) << AxiAddrWidth) | mem_key_t'(addr);
  endfunction

  function automatic byte_t init_byte(int inst, addr_t addr);
    return byte_t'(addr[7:0] ^ addr[15:8] ^ addr[23:16] ^ (8'h5a * byte_t'(inst + 1)) ^ 8'h3c);
  endfunction

  function automatic byte_t actual_byte(int inst, addr_t addr);
    mem_key_t key = mem_key(inst, addr);
    return mem_actual.exists(key) ? mem_actual[key] : init_byte(inst, addr);
  endfunction

  function automatic byte_t expect_byte(int inst, addr_t addr);
    mem_key_t key = mem_key(inst, addr);
    return mem_expect.exists(key) ? mem_expect[key] : init_byte(inst, addr);
  endfunction

  function automatic bit expect_known(int inst, addr_t addr);
    return !mem_unknown.exists(mem_key(inst, addr));
  endfunction

  // Error windows of the memory models, whole 256-byte blocks
  typedef struct {
    int        inst;
    addr_t     base;
    addr_t     last;
    axi_resp_e resp;
  } error_window_t;

  error_window_t error_windows[$];

  function automatic axi_resp_e window_resp(int inst, addr_t first, addr_t last);
    axi_resp_e resp = RespOkay;
    foreach (error_windows[i]) begin
      if (error_windows[i].inst == inst && first <= error_windows[i].last &&
          last >= error_windows[i].base && error_windows[i].resp > resp)
        resp = error_windows[i].resp;
    end
    return resp;
  endfunction

  // ---------------------------------------------------------------------
  // Atomic operations
  // ---------------------------------------------------------------------

  function automatic bit atomic_supported(axi_atop_t atop);
    if (atop == AtopSwap || atop == AtopCompare) return 1;
    return atop[5:4] == AtopStore || atop[5:4] == AtopLoad;
  endfunction

  // An AWATOP whose top bits are zero names no atomic, and such a write
  // gets no R beat.
  function automatic bit atomic_returns_data(axi_atop_t atop);
    return atop[5:4] == AtopLoad || atop[5:4] == AtopSwapCmp;
  endfunction

  // Operand bytes of an atomic of outbound size 2**size
  function automatic int atomic_operand_bytes(axi_atop_t atop, axi_size_t size);
    return atop == AtopCompare ? (1 << size) / 2 : (1 << size);
  endfunction

  // AtomicCompare addressed to the upper half of its container is a WRAP
  // burst, every other atomic an INCR burst.
  function automatic axi_burst_e atomic_burst(axi_atop_t atop, axi_size_t size, addr_t addr);
    return (atop == AtopCompare && (addr % (1 << size)) != 0) ? BurstWrap : BurstIncr;
  endfunction

  function automatic bit atomic_legal(axi_atop_t atop, axi_len_t len, axi_size_t size,
                                      axi_burst_e burst, addr_t addr);
    int operand;
    if (!atomic_supported(atop) || len != 0) return 0;
    if (atop == AtopCompare) begin
      if (size < 1 || size > 5) return 0;
    end else if (size > 3) begin
      return 0;
    end
    operand = atomic_operand_bytes(atop, size);
    if ((addr % operand) != 0) return 0;
    return burst == atomic_burst(atop, size, addr);
  endfunction

  // Value that an atomic leaves in memory, from the old operand bytes, the
  // data bytes and, for AtomicCompare, the swap bytes.
  function automatic void atomic_result(input axi_atop_t atop, input int bytes,
                                        input byte_t old_value[32], input byte_t data[32],
                                        input byte_t swap[32], output byte_t result[32]);
    longint unsigned old_word = 0;
    longint unsigned data_word = 0;
    longint unsigned new_word = 0;
    longint signed old_signed;
    longint signed data_signed;
    bit big_endian = atop[3];
    bit equal = 1;
    int shift;

    result = old_value;
    if (atop == AtopCompare) begin
      for (int i = 0; i < bytes; i++) if (old_value[i] != data[i]) equal = 0;
      if (equal) for (int i = 0; i < bytes; i++) result[i] = swap[i];
      return;
    end
    if (atop == AtopSwap) begin
      for (int i = 0; i < bytes; i++) result[i] = data[i];
      return;
    end

    // Store and load operations
    for (int i = 0; i < bytes; i++) begin
      int index = big_endian ? bytes - 1 - i : i;
      old_word |= longint'(old_value[index]) << (8 * i);
      data_word |= longint'(data[index]) << (8 * i);
    end
    shift = 64 - 8 * bytes;
    old_signed = longint'(old_word << shift) >>> shift;
    data_signed = longint'(data_word << shift) >>> shift;
    case (atop[2:0])
      3'd0: new_word = old_word + data_word;
      3'd1: new_word = old_word & ~data_word;
      3'd2: new_word = old_word ^ data_word;
      3'd3: new_word = old_word | data_word;
      3'd4: new_word = data_signed > old_signed ? data_word : old_word;
      3'd5: new_word = data_signed < old_signed ? data_word : old_word;
      3'd6: new_word = (data_word << shift) > (old_word << shift) ? data_word : old_word;
      default: new_word = (data_word << shift) < (old_word << shift) ? data_word : old_word;
    endcase
    for (int i = 0; i < bytes; i++) begin
      int index = big_endian ? bytes - 1 - i : i;
      result[index] = byte_t'(new_word >> (8 * i));
    end
  endfunction

  // Byte lanes of an atomic's operand and, for AtomicCompare, of its swap
  // value. The compare value sits at the addressed lanes.
  function automatic void atomic_lanes(input axi_atop_t atop, input axi_size_t size,
                                       input addr_t addr, output int operand_lane,
                                       output int swap_lane, output int bytes);
    int outbound = 1 << size;
    int window;
    bytes = atomic_operand_bytes(atop, size);
    operand_lane = int'(addr % LaneBytes);
    window = operand_lane - (operand_lane % outbound);
    swap_lane = (operand_lane == window) ? window + bytes : window;
  endfunction

  // ---------------------------------------------------------------------
  // Knobs of the bus-functional models
  // ---------------------------------------------------------------------

  tl_txn aw_fifo[NumInst][NumPorts][$];
  tl_txn ar_fifo[NumInst][NumPorts][$];
  int unsigned wvalid_percent[NumInst][NumPorts];
  int unsigned bready_percent[NumInst][NumPorts];
  int unsigned rready_percent[NumInst][NumPorts];

  bit mem_check_ids;
  int unsigned mem_latency[NumInst];
  int unsigned mem_jitter[NumInst];
  int unsigned mem_stall_percent[NumInst];
  int unsigned mem_reads[NumInst];
  int unsigned mem_writes[NumInst];
  int unsigned mem_atomics[NumInst];
  longint unsigned mem_bytes_written[NumInst];

  // Lane model, indexed by direction (0 carries flits from instance 0 to 1)
  int unsigned lane_delay[NumInst];
  int unsigned lane_error_flits[NumInst];
  int unsigned lane_drop_flits[NumInst];
  longint unsigned lane_burst_until[NumInst];
  // The next lane_target_flits flits of kind lane_target_kind are corrupted,
  // of any kind for FlitNone
  int unsigned lane_target_flits[NumInst];
  flit_kind_e lane_target_kind[NumInst];
  int unsigned lane_corrupted[NumInst];
  bit lane_flit_hit[NumInst];
  int unsigned lane_dropped[NumInst];
  longint unsigned lane_beats[NumInst];
  bit lane_link_up;
  int unsigned lane_retrain_cycles;
  int unsigned lane_retrains;

  // Switch stage ahead of the error injection, indexed by sending instance
  bit [63:0] switch_ce_peers[NumInst];
  bit        switch_route_far;
  int        switch_peer_shift;
  longint    switch_ce_count[NumInst];

  // ---------------------------------------------------------------------
  // Reference model configuration
  // ---------------------------------------------------------------------

  addr_t aperture_base[NumInst];
  addr_t aperture_mask[NumInst];

  function automatic axi_resp_e worst(axi_resp_e a, axi_resp_e b);
    return a > b ? a : b;
  endfunction

  function automatic int peer_of(int inst);
    return 1 - inst;
  endfunction

  // ---------------------------------------------------------------------
  // Outstanding transactions per port and ID
  // ---------------------------------------------------------------------

  tl_txn read_queue[NumInst][NumPorts][NumIds][$];
  tl_txn write_queue[NumInst][NumPorts][NumIds][$];
  int unsigned next_uid;
  int unsigned issued_count;
  int unsigned completed_count;
  int unsigned dropped_count;
  longint unsigned completed_bytes[NumInst][NumClasses];
  longint unsigned read_latency_sum;
  int unsigned read_latency_count;

  function automatic int outstanding();
    return issued_count - completed_count - dropped_count;
  endfunction

  function automatic int id_outstanding(int inst, int port, int id);
    return read_queue[inst][port][id].size() + write_queue[inst][port][id].size();
  endfunction

  function automatic bit id_has_atomic(int inst, int port, int id);
    for (int i = 0; i < write_queue[inst][port][id].size(); i++)
      if (write_queue[inst][port][id][i].kind == KindAtomic) return 1;
    return 0;
  endfunction

  // Lines that a transaction touches, as memory keys of the peer
  function automatic void txn_lines(tl_txn txn, ref mem_key_t lines[$]);
    int peer = peer_of(txn.inst);
    lines.delete();
    for (int beat = 0; beat < txn.beats(); beat++) begin
      addr_t address = beat_address(txn.addr, txn.len, txn.size, txn.burst, beat);
      mem_key_t key = mem_key(peer, address >> LineOffsetWidth);
      if (lines.size() == 0 || lines[$] != key) lines.push_back(key);
    end
  endfunction

  function automatic bit lines_free(tl_txn txn);
    mem_key_t lines[$];
    txn_lines(txn, lines);
    foreach (lines[i]) if (line_busy.exists(lines[i]) && line_busy[lines[i]] != 0) return 0;
    return 1;
  endfunction

  function automatic void mark_lines(tl_txn txn, int delta);
    mem_key_t lines[$];
    txn_lines(txn, lines);
    foreach (lines[i]) begin
      if (!line_busy.exists(lines[i])) line_busy[lines[i]] = 0;
      line_busy[lines[i]] += delta;
      if (line_busy[lines[i]] == 0) line_busy.delete(lines[i]);
    end
  endfunction

  // ---------------------------------------------------------------------
  // Prediction
  // ---------------------------------------------------------------------

  function automatic axi_resp_e local_error_resp(tl_txn txn);
    if ((txn.addr & aperture_mask[txn.inst]) != aperture_base[txn.inst]) return RespDecerr;
    if (txn.kind == KindAtomic && !atomic_legal(txn.atop, txn.len, txn.size, txn.burst, txn.addr))
      return RespSlverr;
    if (txn.kind != KindAtomic && txn.size > LineOffsetWidth) return RespSlverr;
    if (!(txn.burst inside {BurstFixed, BurstIncr, BurstWrap})) return RespSlverr;
    if (txn.burst == BurstFixed && txn.len != 0) return RespSlverr;
    if (txn.kind != KindAtomic && txn.burst == BurstWrap &&
        (!(txn.len inside {1, 3, 7, 15}) || (txn.addr % (1 << txn.size)) != 0))
      return RespSlverr;
    if (txn.burst == BurstIncr && crosses_4k(txn.addr, txn.len, txn.size)) return RespSlverr;
    return RespOkay;
  endfunction

  // Applies a write's bytes to the expected image of the peer memory.
  function automatic void apply_write(tl_txn txn);
    int peer = peer_of(txn.inst);
    for (int beat = 0; beat < txn.beats(); beat++) begin
      addr_t address = beat_address(txn.addr, txn.len, txn.size, txn.burst, beat);
      addr_t line = (address >> LineOffsetWidth) << LineOffsetWidth;
      strb_t mask = lane_mask(address, txn.size) & txn.wstrb[beat];
      if (window_resp(peer, address, address) != RespOkay) continue;
      for (int lane = 0; lane < lane_count; lane++) begin
        if (mask[lane]) begin
          mem_key_t key = mem_key(peer, line + lane);
          mem_expect[key] = txn.wdata[beat][8*lane+:8];
          mem_unknown.delete(key);
        end
      end
    end
  endfunction

  function automatic void forget_write(tl_txn txn);
    int peer = peer_of(txn.inst);
    for (int beat = 0; beat < txn.beats(); beat++) begin
      addr_t address = beat_address(txn.addr, txn.len, txn.size, txn.burst, beat);
      addr_t line = (address >> LineOffsetWidth) << LineOffsetWidth;
      strb_t mask = lane_mask(address, txn.size) & txn.wstrb[beat];
      for (int lane = 0; lane < lane_count; lane++)
        if (mask[lane]) mem_unknown[mem_key(peer, line + lane)] = 1;
    end
  endfunction

  // Called when the BFM accepts a transaction for issue. Fills in the
  // expected responses and updates the expected memory image.
  function automatic void predict(tl_txn txn);
    int peer = peer_of(txn.inst);
    axi_resp_e local_resp = local_error_resp(txn);

    txn.exp_resp.delete();
    txn.exp_data.delete();
    txn.exp_mask.delete();
    txn.local_error = local_resp != RespOkay;
    txn.exp_bresp = local_resp;
    txn.exp_rdata = txn.kind == KindRead || (txn.kind == KindAtomic && atomic_returns_data(txn.atop));

    if (txn.kind == KindAtomic) begin
      int operand_lane;
      int swap_lane;
      int bytes;
      byte_t old_value[32];
      byte_t data[32];
      byte_t swap[32];
      byte_t result[32];
      line_t rdata = '0;
      strb_t rmask = '0;
      addr_t line = (txn.addr >> LineOffsetWidth) << LineOffsetWidth;

      if (!txn.local_error) begin
        atomic_lanes(txn.atop, txn.size, txn.addr, operand_lane, swap_lane, bytes);
        txn.exp_bresp = window_resp(peer, txn.addr, txn.addr + addr_t'(bytes) - 1);
        for (int i = 0; i < operand_limit; i++) begin
          old_value[i] = '0;
          data[i] = '0;
          swap[i] = '0;
        end
        for (int i = 0; i < bytes; i++) begin
          old_value[i] = expect_byte(peer, txn.addr + addr_t'(i));
          data[i] = txn.wdata[0][8*(operand_lane+i)+:8];
          swap[i] = txn.wdata[0][8*(swap_lane+i)+:8];
          rdata[8*(operand_lane+i)+:8] = old_value[i];
          rmask[operand_lane+i] = expect_known(peer, txn.addr + addr_t'(i));
        end
        if (txn.exp_bresp == RespOkay) begin
          atomic_result(txn.atop, bytes, old_value, data, swap, result);
          for (int i = 0; i < bytes; i++) begin
            mem_key_t key = mem_key(peer, txn.addr + addr_t'(i));
            mem_expect[key] = result[i];
          end
        end else begin
          rmask = '0;
        end
      end
      txn.exp_resp.push_back(txn.exp_bresp);
      txn.exp_data.push_back(rdata);
      // The data of a refused atomic is not specified
      txn.exp_mask.push_back(txn.local_error ? '0 : rmask);
      return;
    end

    for (int beat = 0; beat < txn.beats(); beat++) begin
      addr_t address = beat_address(txn.addr, txn.len, txn.size, txn.burst, beat);
      addr_t line = (address >> LineOffsetWidth) << LineOffsetWidth;
      strb_t mask = lane_mask(address, txn.size);
      axi_resp_e resp = local_resp;
      line_t data = '0;
      if (!txn.local_error) resp = window_resp(peer, address, address);
      if (txn.kind == KindWrite) begin
        txn.exp_bresp = worst(txn.exp_bresp, resp);
      end else begin
        if (txn.local_error) begin
          mask = '1;
        end else if (resp != RespOkay) begin
          mask = '0;
        end else begin
          for (int lane = 0; lane < lane_count; lane++) begin
            if (mask[lane]) begin
              data[8*lane+:8] = expect_byte(peer, line + lane);
              if (!expect_known(peer, line + lane)) mask[lane] = 1'b0;
            end
          end
        end
        txn.exp_resp.push_back(resp);
        txn.exp_data.push_back(data);
        txn.exp_mask.push_back(mask);
      end
    end
    if (txn.kind == KindWrite && !txn.local_error) apply_write(txn);
  endfunction

  // ---------------------------------------------------------------------
  // Issue and completion
  // ---------------------------------------------------------------------

  function automatic void cover_txn(tl_txn txn);
    cover_hit($sformatf("%s_burst_%s", txn.kind.name(), txn.burst.name()));
    cover_hit($sformatf("%s_size_%0d", txn.kind.name(), 1 << txn.size));
    if (txn.len inside {0, 1, 3, 7, 15, 63, 255})
      cover_hit($sformatf("%s_beats_%0d", txn.kind.name(), int'(txn.len) + 1));
    if (txn.kind == KindAtomic) cover_hit($sformatf("atomic_%h_size_%0d", txn.atop, 1 << txn.size));
    if (txn.local_error) cover_hit($sformatf("local_error_%s", txn.exp_bresp.name()));
    foreach (txn.exp_resp[i])
      if (!txn.local_error && txn.exp_resp[i] != RespOkay)
        cover_hit($sformatf("memory_error_%s", txn.exp_resp[i].name()));
    if (txn.kind == KindWrite && !txn.local_error && txn.exp_bresp != RespOkay)
      cover_hit($sformatf("memory_error_%s", txn.exp_bresp.name()));
  endfunction

  // While set, every new request of the instance may be cut by a link down
  // that the instance has not noticed yet.
  bit failure_window[NumInst];

  function automatic void register_issue(tl_txn txn);
    // The hang limit counts from the first request after an idle spell
    if (outstanding() == 0) last_progress = cycle;
    txn.uid = next_uid++;
    txn.issue_cycle = cycle;
    predict(txn);
    cover_txn(txn);
    if (failure_window[txn.inst]) begin
      txn.may_fail = 1;
      if (txn.kind != KindRead && !txn.local_error) forget_write(txn);
    end
    mark_lines(txn, 1);
    issued_count++;
    if (txn.kind == KindRead) read_queue[txn.inst][txn.port][txn.id].push_back(txn);
    else write_queue[txn.inst][txn.port][txn.id].push_back(txn);
  endfunction

  function automatic void finish(tl_txn txn);
    int bytes = 0;
    txn.done_cycle = cycle;
    completed_count++;
    last_progress = cycle;
    mark_lines(txn, -1);
    for (int beat = 0; beat < txn.beats(); beat++)
      bytes += $countones(lane_mask(beat_address(txn.addr, txn.len, txn.size, txn.burst, beat),
                                    txn.size));
    completed_bytes[txn.inst][txn.qos[ClassWidth-1:0]] += bytes;
    if (txn.kind == KindRead) begin
      read_latency_sum += cycle - txn.issue_cycle;
      read_latency_count++;
    end
  endfunction

  // A link down lets every outstanding request of the instance fail with
  // SLVERR, and a write that fails may or may not have reached memory.
  function automatic void allow_link_failure(int inst);
    cover_hit("link_failure_window");
    for (int port = 0; port < NumPorts; port++) begin
      for (int id = 0; id < NumIds; id++) begin
        for (int i = 0; i < read_queue[inst][port][id].size(); i++) read_queue[inst][port][id][i].may_fail = 1;
        for (int i = 0; i < write_queue[inst][port][id].size(); i++) begin
          write_queue[inst][port][id][i].may_fail = 1;
          if (!write_queue[inst][port][id][i].local_error) forget_write(write_queue[inst][port][id][i]);
        end
      end
    end
  endfunction

  // The requester of inst was reset: its outstanding requests get no
  // response, and their writes may or may not have been performed.
  function automatic void drop_outstanding(int inst);
    cover_hit($sformatf("reset_endpoint_%0d", inst));
    for (int port = 0; port < NumPorts; port++) begin
      for (int id = 0; id < NumIds; id++) begin
        for (int i = 0; i < read_queue[inst][port][id].size(); i++) begin
          mark_lines(read_queue[inst][port][id][i], -1);
          dropped_count++;
        end
        for (int i = 0; i < write_queue[inst][port][id].size(); i++) begin
          if (!write_queue[inst][port][id][i].local_error) forget_write(write_queue[inst][port][id][i]);
          mark_lines(write_queue[inst][port][id][i], -1);
          dropped_count++;
        end
        read_queue[inst][port][id].delete();
        write_queue[inst][port][id].delete();
      end
    end
  endfunction

  function automatic void check_rbeat(int inst, int port, int id, line_t data, axi_resp_e resp,
                                      bit last);
    tl_txn txn;
    tl_txn atomic = null;
    tl_txn read = null;
    int beat;

    // Oldest atomic still owing its R beat. It can sit behind an older write
    // whose B the master has not taken yet, because R and B are independent.
    foreach (write_queue[inst][port][id][i])
      if (write_queue[inst][port][id][i].kind == KindAtomic && write_queue[inst][port][id][i].exp_rdata &&
          !write_queue[inst][port][id][i].r_seen) begin
        atomic = write_queue[inst][port][id][i];
        break;
      end
    if (read_queue[inst][port][id].size() != 0) read = read_queue[inst][port][id][0];

    // R beats of one ID follow acceptance order, so an atomic accepted
    // before the oldest read of its ID owns the next beat
    if (atomic != null && atomic.accept_cycle != 0 &&
        (read == null || read.accept_cycle == 0 || atomic.accept_cycle < read.accept_cycle)) begin
      txn = atomic;
    end else if (read != null) begin
      txn = read;
    end else if (atomic != null) begin
      txn = atomic;
    end else begin
      tb_error($sformatf("inst %0d port %0d: R beat for id %0d with nothing outstanding", inst, port, id));
      return;
    end

    beat = txn.beats_seen++;
    txn.rdata_seen.push_back(data);
    last_progress = cycle;
    if (txn.may_fail && resp == RespSlverr) begin
      // A request cut by a link down carries no data to check.
      cover_hit("read_cut_by_link_down");
    end else begin
      if (resp != txn.exp_resp[beat])
        tb_error($sformatf("%s beat %0d: RRESP %0d, expected %0d", txn.describe(), beat, resp,
                           txn.exp_resp[beat]));
      for (int lane = 0; lane < lane_count; lane++) begin
        if (txn.exp_mask[beat][lane] && data[8*lane+:8] !== txn.exp_data[beat][8*lane+:8]) begin
          tb_error($sformatf("%s beat %0d lane %0d: data %h, expected %h", txn.describe(), beat, lane,
                             data[8*lane+:8], txn.exp_data[beat][8*lane+:8]));
          break;
        end
      end
    end

    if (txn.kind == KindAtomic) begin
      if (!last) tb_error($sformatf("%s: atomic R beat without RLAST", txn.describe()));
      txn.r_seen = 1;
      if (txn.b_seen && write_queue[inst][port][id][0] == txn) begin
        void'(write_queue[inst][port][id].pop_front());
        finish(txn);
      end
      return;
    end
    if (last != (beat == txn.beats() - 1))
      tb_error($sformatf("%s beat %0d: RLAST %0d", txn.describe(), beat, last));
    if (last || beat == txn.beats() - 1) begin
      void'(read_queue[inst][port][id].pop_front());
      finish(txn);
    end
  endfunction

  function automatic void check_b(int inst, int port, int id, axi_resp_e resp);
    tl_txn txn;
    if (write_queue[inst][port][id].size() == 0) begin
      tb_error($sformatf("inst %0d port %0d: B for id %0d with nothing outstanding", inst, port, id));
      return;
    end
    txn = write_queue[inst][port][id][0];
    last_progress = cycle;
    if (txn.b_seen) begin
      tb_error($sformatf("%s: second B response", txn.describe()));
      return;
    end
    txn.b_seen = 1;
    if (txn.may_fail && resp == RespSlverr) begin
      cover_hit("write_cut_by_link_down");
    end else if (resp != txn.exp_bresp) begin
      tb_error($sformatf("%s: BRESP %0d, expected %0d", txn.describe(), resp, txn.exp_bresp));
    end else if (txn.may_fail && txn.kind == KindWrite && !txn.local_error) begin
      apply_write(txn);
    end
    if (txn.kind == KindAtomic && txn.exp_rdata && !txn.r_seen) return;
    void'(write_queue[inst][port][id].pop_front());
    finish(txn);
  endfunction

  // ---------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------

  function automatic void check_drained();
    for (int inst = 0; inst < NumInst; inst++)
      for (int port = 0; port < NumPorts; port++)
        for (int id = 0; id < NumIds; id++) begin
          for (int i = 0; i < read_queue[inst][port][id].size(); i++)
            tb_error($sformatf("no response: %s", read_queue[inst][port][id][i].describe()));
          for (int i = 0; i < write_queue[inst][port][id].size(); i++)
            tb_error($sformatf("no response: %s", write_queue[inst][port][id][i].describe()));
        end
  endfunction

  // Every byte the reference model knows must match the memory model.
  function automatic void check_memory();
    int mismatches = 0;
    foreach (mem_expect[key]) begin
      byte_t seen = mem_actual.exists(key) ? mem_actual[key] : 8'hxx;
      if (mem_unknown.exists(key)) continue;
      if (!mem_actual.exists(key)) seen = init_byte(int'(key >> AxiAddrWidth), addr_t'(key));
      if (seen !== mem_expect[key]) begin
        if (mismatches < 8)
          tb_error($sformatf("memory of inst %0d at %h: %h, expected %h", key >> AxiAddrWidth,
                             addr_t'(key), seen, mem_expect[key]));
        mismatches++;
      end
    end
    if (mismatches > 8) tb_error($sformatf("%0d memory bytes differ in all", mismatches));
  endfunction

  function automatic void reset_knobs();
    for (int inst = 0; inst < NumInst; inst++) begin
      for (int port = 0; port < NumPorts; port++) begin
        wvalid_percent[inst][port] = 90;
        bready_percent[inst][port] = 80;
        rready_percent[inst][port] = 80;
      end
      mem_latency[inst] = 20;
      mem_jitter[inst] = 8;
      mem_stall_percent[inst] = 10;
      lane_delay[inst] = 135;
      lane_error_flits[inst] = 0;
      lane_drop_flits[inst] = 0;
      lane_burst_until[inst] = 0;
      lane_target_flits[inst] = 0;
      lane_target_kind[inst] = FlitNone;
    end
    lane_link_up = 1;
    lane_retrain_cycles = 300;
    mem_check_ids = 1;
  endfunction

  function automatic void reset_model();
    for (int inst = 0; inst < NumInst; inst++) begin
      aperture_base[inst] = '0;
      aperture_mask[inst] = '0;
    end
    error_windows.delete();
    mem_actual.delete();
    mem_expect.delete();
    mem_unknown.delete();
    line_busy.delete();
  endfunction

endpackage
