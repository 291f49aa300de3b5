// AXI5 memory behind one endpoint's master port
module tl_axi_mem_model
  import tl_pkg::*;
  import tl_tb_pkg::*;
#(
    parameter int Inst = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                  awvalid_i,
    output logic                  awready_o,
    input  logic [MstIdWidth-1:0] awid_i,
    input  addr_t                 awaddr_i,
    input  axi_len_t              awlen_i,
    input  axi_size_t             awsize_i,
    input  logic [1:0]            awburst_i,
    input  axi_prot_t             awprot_i,
    input  axi_atop_t             awatop_i,

    input  logic  wvalid_i,
    output logic  wready_o,
    input  line_t wdata_i,
    input  strb_t wstrb_i,
    input  logic  wlast_i,

    output logic                  bvalid_o,
    input  logic                  bready_i,
    output logic [MstIdWidth-1:0] bid_o,
    output logic [1:0]            bresp_o,

    input  logic                  arvalid_i,
    output logic                  arready_o,
    input  logic [MstIdWidth-1:0] arid_i,
    input  addr_t                 araddr_i,
    input  axi_len_t              arlen_i,
    input  axi_size_t             arsize_i,
    input  logic [1:0]            arburst_i,
    input  axi_prot_t             arprot_i,

    output logic                  rvalid_o,
    input  logic                  rready_i,
    output logic [MstIdWidth-1:0] rid_o,
    output line_t                 rdata_o,
    output logic [1:0]            rresp_o,
    output logic                  rlast_o
);

  localparam int unsigned ReadIdLimit = MstSlots;
  localparam int unsigned WriteIdLimit = MstSlots + MstWriteIds;

  typedef struct {
    logic [MstIdWidth-1:0] id;
    addr_t                 addr;
    axi_len_t              len;
    axi_size_t             size;
    axi_burst_e            burst;
    axi_atop_t             atop;
    bit                    write;
    line_t                 data[$];
    strb_t                 strb[$];
    longint unsigned       ready_cycle;
  } mem_txn_t;

  typedef struct {
    line_t data;
    strb_t strb;
    logic  last;
  } wbeat_t;

  mem_txn_t write_wait[$];
  wbeat_t early_beats[$];
  mem_txn_t write_pending[$];
  mem_txn_t read_pending[$];
  mem_txn_t read_active;
  bit read_busy;
  int read_beat;
  longint unsigned id_ready[int];
  int outstanding;
  bit id_in_use[int];
  int atomic_responses_left[int];
  bit b_is_atomic;

  // Test controls. A B-only window gives its code on B and leaves R and the
  // memory update to the ordinary windows. While hold_b is set no B is picked.
  error_window_t b_error_windows[$];
  bit hold_b;
  int unsigned error_transactions;
  int unsigned b_only_errors;

  function automatic longint unsigned ready_time(int id);
    longint unsigned ready = cycle + mem_latency[Inst] + $urandom_range(mem_jitter[Inst]);
    if (id_ready.exists(id) && id_ready[id] >= ready) ready = id_ready[id] + 1;
    id_ready[id] = ready;
    return ready;
  endfunction

  function automatic axi_resp_e txn_resp(mem_txn_t txn);
    addr_t first = beat_address(txn.addr, txn.len, txn.size, txn.burst, 0);
    addr_t last = beat_address(txn.addr, txn.len, txn.size, txn.burst, int'(txn.len));
    if (txn.burst == BurstWrap) begin
      first = (txn.addr >> BlockOffsetWidth) << BlockOffsetWidth;
      last = first + BlockBytes - 1;
    end
    return window_resp(Inst, first < last ? first : last, first < last ? last : first);
  endfunction

  function automatic axi_resp_e b_only_resp(mem_txn_t txn);
    addr_t first = txn.addr;
    addr_t last = beat_address(txn.addr, txn.len, txn.size, txn.burst, int'(txn.len));
    axi_resp_e resp = RespOkay;
    if (txn.burst == BurstWrap || last < first) begin
      first = (txn.addr >> BlockOffsetWidth) << BlockOffsetWidth;
      last = first + BlockBytes - 1;
    end
    foreach (b_error_windows[i])
      if (first <= b_error_windows[i].last && last >= b_error_windows[i].base &&
          b_error_windows[i].resp > resp)
        resp = b_error_windows[i].resp;
    return resp;
  endfunction

  function automatic void perform_write(mem_txn_t txn);
    for (int beat = 0; beat <= int'(txn.len); beat++) begin
      addr_t address = beat_address(txn.addr, txn.len, txn.size, txn.burst, beat);
      addr_t line = (address >> LineOffsetWidth) << LineOffsetWidth;
      strb_t lanes = lane_mask(address, txn.size);
      if ((txn.strb[beat] & ~lanes) != '0)
        tb_error($sformatf("memory %0d: write id %0d at %h has strobes outside its lanes", Inst,
                           txn.id, address));
      for (int lane = 0; lane < lane_count; lane++) begin
        if (txn.strb[beat][lane] && lanes[lane]) begin
          mem_actual[mem_key(Inst, line + lane)] = txn.data[beat][8*lane+:8];
          mem_bytes_written[Inst]++;
        end
      end
    end
  endfunction

  // Performs an atomic and returns the R data with the original operand
  function automatic line_t perform_atomic(mem_txn_t txn);
    int operand_lane;
    int swap_lane;
    int bytes;
    byte_t old_value[32];
    byte_t data[32];
    byte_t swap[32];
    byte_t result[32];
    line_t rdata = '0;
    atomic_lanes(txn.atop, txn.size, txn.addr, operand_lane, swap_lane, bytes);
    for (int i = 0; i < operand_limit; i++) begin
      old_value[i] = '0;
      data[i] = '0;
      swap[i] = '0;
    end
    for (int i = 0; i < bytes; i++) begin
      old_value[i] = actual_byte(Inst, txn.addr + addr_t'(i));
      data[i] = txn.data[0][8*(operand_lane+i)+:8];
      swap[i] = txn.data[0][8*(swap_lane+i)+:8];
      rdata[8*(operand_lane+i)+:8] = old_value[i];
    end
    atomic_result(txn.atop, bytes, old_value, data, swap, result);
    for (int i = 0; i < bytes; i++) mem_actual[mem_key(Inst, txn.addr + addr_t'(i))] = result[i];
    return rdata;
  endfunction

  function automatic void check_request(mem_txn_t txn, bit unique_id);
    int id = int'(txn.id);
    if (txn.burst == BurstIncr && crosses_4k(txn.addr, txn.len, txn.size))
      tb_error($sformatf("memory %0d: burst at %h crosses 4 KiB", Inst, txn.addr));
    if (!mem_check_ids) begin
      // IDs and the outstanding limit are the design's to keep
    end else if (txn.write && txn.atop == '0 && (id < ReadIdLimit || id >= WriteIdLimit))
      tb_error($sformatf("memory %0d: write with id %0d", Inst, id));
    else if ((!txn.write || txn.atop != '0) && id >= ReadIdLimit)
      tb_error($sformatf("memory %0d: read or atomic with id %0d", Inst, id));
    if (unique_id) begin
      if (id_in_use.exists(id) && mem_check_ids)
        tb_error($sformatf("memory %0d: id %0d reused while outstanding", Inst, id));
      id_in_use[id] = 1;
    end
    outstanding++;
    if (outstanding > MstSlots && mem_check_ids)
      tb_error($sformatf("memory %0d: more than %0d transactions outstanding", Inst, MstSlots));
  endfunction

  // An atomic is one transaction until both its R and its B are through
  function automatic void atomic_response_done(int id);
    if (!atomic_responses_left.exists(id)) begin
      tb_error($sformatf("memory %0d: response of atomic id %0d that is not outstanding", Inst, id));
      return;
    end
    atomic_responses_left[id]--;
    if (atomic_responses_left[id] == 0) begin
      atomic_responses_left.delete(id);
      id_in_use.delete(id);
      outstanding--;
    end
  endfunction

  function automatic void attach_beat(wbeat_t beat);
    int index = -1;
    foreach (write_wait[i]) begin
      if (write_wait[i].data.size() <= int'(write_wait[i].len)) begin
        index = i;
        break;
      end
    end
    if (index < 0) begin
      early_beats.push_back(beat);
      return;
    end
    write_wait[index].data.push_back(beat.data);
    write_wait[index].strb.push_back(beat.strb);
    if (beat.last != (write_wait[index].data.size() == int'(write_wait[index].len) + 1))
      tb_error($sformatf("memory %0d: WLAST %0d on beat %0d of a %0d-beat write", Inst, beat.last,
                         write_wait[index].data.size(), int'(write_wait[index].len) + 1));
  endfunction

  // Complete writes move on in AW order
  function automatic void release_writes();
    while (write_wait.size() != 0 && write_wait[0].data.size() == int'(write_wait[0].len) + 1) begin
      mem_txn_t txn = write_wait.pop_front();
      txn.ready_cycle = ready_time(int'(txn.id));
      write_pending.push_back(txn);
    end
  endfunction

  // Oldest ready transaction of some ID, picked at random among IDs
  function automatic int pick(ref mem_txn_t queue[$]);
    int candidates[$];
    bit seen[int];
    foreach (queue[i]) begin
      int id = int'(queue[i].id);
      if (!seen.exists(id)) begin
        seen[id] = 1;
        if (queue[i].ready_cycle <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  mem_txn_t r_atomic[$];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awready_o <= 1'b0;
      wready_o <= 1'b0;
      arready_o <= 1'b0;
      bvalid_o <= 1'b0;
      rvalid_o <= 1'b0;
      rlast_o <= 1'b0;
      write_wait.delete();
      early_beats.delete();
      write_pending.delete();
      read_pending.delete();
      r_atomic.delete();
      id_ready.delete();
      id_in_use.delete();
      atomic_responses_left.delete();
      b_is_atomic = 0;
      read_busy = 0;
      outstanding = 0;
    end else begin
      // Requests
      if (awvalid_i && awready_o) begin
        mem_txn_t txn;
        txn.id = awid_i;
        txn.addr = awaddr_i;
        txn.len = awlen_i;
        txn.size = awsize_i;
        txn.burst = axi_burst_e'(awburst_i);
        txn.atop = awatop_i;
        txn.write = 1;
        check_request(txn, awatop_i != '0);
        if (awatop_i != '0)
          atomic_responses_left[int'(awid_i)] = atomic_returns_data(awatop_i) ? 2 : 1;
        write_wait.push_back(txn);
        while (early_beats.size() != 0 && write_wait[$].data.size() <= int'(write_wait[$].len))
          attach_beat(early_beats.pop_front());
      end
      if (wvalid_i && wready_o) begin
        wbeat_t beat;
        beat.data = wdata_i;
        beat.strb = wstrb_i;
        beat.last = wlast_i;
        attach_beat(beat);
      end
      release_writes();
      if (arvalid_i && arready_o) begin
        mem_txn_t txn;
        txn.id = arid_i;
        txn.addr = araddr_i;
        txn.len = arlen_i;
        txn.size = arsize_i;
        txn.burst = axi_burst_e'(arburst_i);
        txn.atop = '0;
        txn.write = 0;
        check_request(txn, 1);
        txn.ready_cycle = ready_time(int'(txn.id));
        read_pending.push_back(txn);
      end
      awready_o <= $urandom_range(99) >= mem_stall_percent[Inst];
      wready_o <= $urandom_range(99) >= mem_stall_percent[Inst];
      arready_o <= $urandom_range(99) >= mem_stall_percent[Inst];

      // Write responses, memory updated as the response is chosen
      if (bvalid_o && bready_i) begin
        bvalid_o <= 1'b0;
        if (b_is_atomic) atomic_response_done(int'(bid_o));
        else outstanding--;
      end
      if ((!bvalid_o || bready_i) && !hold_b) begin
        automatic int index = pick(write_pending);
        if (index >= 0) begin
          automatic mem_txn_t txn = write_pending[index];
          automatic axi_resp_e resp = txn_resp(txn);
          automatic axi_resp_e b_resp = b_only_resp(txn);
          write_pending.delete(index);
          if (resp != RespOkay || b_resp != RespOkay) error_transactions++;
          if (b_resp > resp) b_only_errors++;
          if (txn.atop != '0) begin
            automatic line_t rdata = '0;
            mem_atomics[Inst]++;
            if (resp == RespOkay) rdata = perform_atomic(txn);
            if (atomic_returns_data(txn.atop)) begin
              txn.data.delete();
              txn.data.push_back(rdata);
              txn.strb.delete();
              txn.strb.push_back(strb_t'(resp));
              r_atomic.push_back(txn);
            end
          end else begin
            mem_writes[Inst]++;
            if (resp == RespOkay) perform_write(txn);
          end
          b_is_atomic = txn.atop != '0;
          bvalid_o <= 1'b1;
          bid_o <= txn.id;
          bresp_o <= b_resp > resp ? b_resp : resp;
        end
      end

      // Read data, one burst at a time
      if (rvalid_o && rready_i) begin
        rvalid_o <= 1'b0;
        if (rlast_o) begin
          read_busy = 0;
          if (read_active.atop != '0) begin
            atomic_response_done(int'(read_active.id));
          end else begin
            outstanding--;
            id_in_use.delete(int'(read_active.id));
          end
        end else begin
          read_beat++;
        end
      end
      if (!read_busy) begin
        if (r_atomic.size() != 0) begin
          read_active = r_atomic.pop_front();
          read_busy = 1;
          read_beat = 0;
        end else begin
          automatic int index = pick(read_pending);
          if (index >= 0) begin
            read_active = read_pending[index];
            read_pending.delete(index);
            read_busy = 1;
            read_beat = 0;
            mem_reads[Inst]++;
            if (txn_resp(read_active) != RespOkay) error_transactions++;
          end
        end
      end
      if (read_busy && (!rvalid_o || rready_i) && $urandom_range(99) >= mem_stall_percent[Inst]) begin
        automatic line_t data = '0;
        axi_resp_e resp;
        if (read_active.atop != '0) begin
          data = read_active.data[0];
          resp = axi_resp_e'(read_active.strb[0][1:0]);
        end else begin
          automatic addr_t address = beat_address(read_active.addr, read_active.len, read_active.size,
                                        read_active.burst, read_beat);
          automatic addr_t line = (address >> LineOffsetWidth) << LineOffsetWidth;
          resp = txn_resp(read_active);
          for (int lane = 0; lane < lane_count; lane++)
            data[8*lane+:8] = resp == RespOkay ? actual_byte(Inst, line + lane) : 8'hde;
        end
        rvalid_o <= 1'b1;
        rid_o <= read_active.id;
        rdata_o <= data;
        rresp_o <= resp;
        rlast_o <= read_active.atop != '0 || read_beat == int'(read_active.len);
      end
    end
  end

endmodule
