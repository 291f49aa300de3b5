// Register block testbench: the register list from the C header against the RTL over APB4

`timescale 1ns / 1ps

module tb_csr;
  import tl_pkg::*;

  localparam int unsigned MaxRegs = 256;
  localparam int unsigned AccessRw = 0;
  localparam int unsigned AccessRo = 1;
  localparam int unsigned AccessW1c = 2;
  localparam int unsigned NumIntr = 6;
  localparam int unsigned MinPortCap = 4;
  localparam int unsigned MinPortHeaders = 16;
  localparam int unsigned MaxPortHeaders = 512;
  localparam int unsigned MinPortBlocks = 16;
  localparam int unsigned MaxPortBlocks = 128;
  localparam int unsigned MinPortWriteTags = 1;
  localparam int unsigned MaxPortWriteTags = 128;
  localparam int unsigned MinPortWait = 16;
  localparam int unsigned MaxPeerShift = 4;
  localparam int unsigned MaxCcMode = 2;
  localparam int unsigned QueueHeaders = 512;
  localparam int unsigned QueueBlocks = 128;
  localparam int unsigned SharedKept = 16;

  // Offsets from the register description, for the directed checks
  localparam logic [11:0] OffNodeId = 12'h004;
  localparam logic [11:0] OffLinkStatus = 12'h00C;
  localparam logic [11:0] OffIntrStatus = 12'h010;
  localparam logic [11:0] OffIntrEnable = 12'h014;
  localparam logic [11:0] OffWdExpired = 12'h01C;
  localparam logic [11:0] OffCrcErrors = 12'h020;
  localparam logic [11:0] OffPortCap = 12'h120;
  localparam logic [11:0] OffLocalErrors = 12'h130;
  localparam logic [11:0] OffRqMin = 12'h140;
  localparam logic [11:0] OffPortHdrCap = 12'h160;
  localparam logic [11:0] OffPortLimit = 12'h170;
  localparam logic [11:0] OffPortWait = 12'h180;
  localparam logic [11:0] OffDeferStatus = 12'h184;
  localparam logic [11:0] OffPeerField = 12'h188;
  localparam logic [11:0] OffSchedStatus = 12'h204;
  localparam logic [11:0] OffQuantum0 = 12'h208;
  localparam logic [11:0] OffCcCtrl = 12'h300;
  localparam logic [11:0] OffCcPeerIndex = 12'h310;
  localparam logic [11:0] OffCcPeerRate = 12'h314;
  localparam logic [11:0] OffCcClassRate = 12'h320;
  localparam logic [11:0] OffGrants = 12'h400;
  localparam logic [11:0] OffGrantBytes = 12'h420;
  localparam logic [11:0] OffWdExpiries = 12'h440;
  localparam logic [11:0] OffCcMarks = 12'h460;
  localparam logic [11:0] OffTgtCounters = 12'h480;
  localparam logic [11:0] OffDeferrals = 12'h490;

  logic clk;
  logic rst_n;

  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrWidth-1:0] paddr;
  logic [ApbDataWidth-1:0] pwdata;
  logic [ApbStrbWidth-1:0] pstrb;
  logic [ApbDataWidth-1:0] prdata;
  logic pready;
  logic pslverr;

  cfg_ingress_t cfg_ingress;
  cfg_rq_t cfg_rq;
  cfg_sched_t cfg_sched;
  cfg_wd_t cfg_wd;
  cfg_cc_t cfg_cc;
  cfg_trk_t cfg_trk;
  cfg_link_t cfg_link;
  cfg_tgt_t cfg_tgt;
  cfg_defer_t cfg_defer;
  logic sched_applied;

  ingress_status_t [NumPorts-1:0] ingress_status;
  sched_status_t sched_status;
  wd_status_t wd_status;
  cc_status_t cc_status;
  link_status_t link_status;
  retry_status_t retry_status;
  tgt_status_t tgt_status;
  defer_status_t defer_status;
  logic irq;

  int unsigned errors;
  int unsigned checks;

  // Register list
  int unsigned num_regs;
  logic [11:0] reg_offset[MaxRegs];
  int unsigned reg_access[MaxRegs];
  logic [31:0] reg_mask[MaxRegs];
  logic [31:0] reg_reset[MaxRegs];
  int unsigned reg_live[MaxRegs];
  string reg_name[MaxRegs];
  logic [31:0] mirror[MaxRegs];

  tl_csr u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (pstrb),
      .pprot_i         (3'b000),
      .prdata_o        (prdata),
      .pready_o        (pready),
      .pslverr_o       (pslverr),
      .cfg_ingress_o   (cfg_ingress),
      .cfg_rq_o        (cfg_rq),
      .cfg_sched_o     (cfg_sched),
      .cfg_wd_o        (cfg_wd),
      .cfg_cc_o        (cfg_cc),
      .cfg_trk_o       (cfg_trk),
      .cfg_link_o      (cfg_link),
      .cfg_tgt_o       (cfg_tgt),
      .cfg_defer_o     (cfg_defer),
      .sched_applied_i (sched_applied),
      .ingress_status_i(ingress_status),
      .sched_status_i  (sched_status),
      .wd_status_i     (wd_status),
      .cc_status_i     (cc_status),
      .link_status_i   (link_status),
      .retry_status_i  (retry_status),
      .tgt_status_i    (tgt_status),
      .defer_status_i  (defer_status),
      .irq_o           (irq)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // ---------------------------------------------------------------------
  // Checking helpers
  // ---------------------------------------------------------------------

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("check failed: %s", what);
    end
  endtask

  // ---------------------------------------------------------------------
  // APB4 master
  // ---------------------------------------------------------------------

  task automatic apb_transfer(input logic write, input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strobes, output logic [31:0] rdata,
                              output logic error);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strobes : 4'b0000;
    @(negedge clk);
    penable = 1'b1;
    do begin
      @(posedge clk);
    end while (!pready);
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strobes, output logic error);
    logic [31:0] unused_data;
    apb_transfer(1'b1, addr, data, strobes, unused_data, error);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output logic error);
    apb_transfer(1'b0, addr, '0, 4'b0000, data, error);
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] expected,
                             input string what);
    logic [31:0] data;
    logic error;
    apb_read(addr, data, error);
    check(!error, $sformatf("%s: read of 0x%03x gave PSLVERR", what, addr));
    check(data == expected, $sformatf("%s: read 0x%08x at 0x%03x, expected 0x%08x", what, data,
                                      addr, expected));
  endtask

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] new_value,
                                        logic [3:0] strobes);
    logic [31:0] value;
    value = old_value;
    for (int i = 0; i < 4; i++) begin
      if (strobes[i]) value[8*i+:8] = new_value[8*i+:8];
    end
    return value;
  endfunction

  function automatic logic [15:0] limit(logic [15:0] value, int unsigned floor,
                                        int unsigned ceiling);
    if (value < floor) return 16'(floor);
    if (value > ceiling) return 16'(ceiling);
    return value;
  endfunction

  function automatic bit in_array(logic [11:0] offset, logic [11:0] base, int unsigned count);
    return offset >= base && offset < base + 12'(4 * count);
  endfunction

  // RQ_MIN as stored: the minimums of all classes leave 16 headers and 16 blocks shared.
  // HEADERS is lowered first, then WRITE_HEADERS to what HEADERS leaves.
  function automatic logic [31:0] rq_min_limited(logic [11:0] offset, logic [31:0] value);
    int other_headers;
    int other_blocks;
    int room;
    int headers;
    int write_headers;
    int blocks;
    other_headers = 0;
    other_blocks = 0;
    for (int c = 0; c < NumClasses; c++) begin
      logic [31:0] other;
      if (OffRqMin + 12'(4 * c) == offset) continue;
      other = mirror[find_reg(OffRqMin + 12'(4 * c))];
      other_headers += int'(other[8:0]) + int'(other[28:20]);
      other_blocks += int'(other[18:12]);
    end
    room = QueueHeaders - SharedKept - other_headers;
    headers = int'(value[8:0]);
    write_headers = int'(value[28:20]);
    blocks = int'(value[18:12]);
    if (headers > room) headers = room;
    if (write_headers > room - headers) write_headers = room - headers;
    if (blocks > int'(QueueBlocks - SharedKept) - other_blocks) begin
      blocks = QueueBlocks - SharedKept - other_blocks;
    end
    return (32'(write_headers) << 20) | (32'(blocks) << 12) | 32'(headers);
  endfunction

  // The value a masked write leaves in a register with floors and ceilings
  function automatic logic [31:0] stored_value(logic [11:0] offset, logic [31:0] value);
    if (in_array(offset, OffRqMin, NumClasses)) begin
      return rq_min_limited(offset, value);
    end
    if (in_array(offset, OffPortCap, NumPorts) && value < MinPortCap) begin
      return MinPortCap;
    end
    if (in_array(offset, OffPortHdrCap, NumPorts)) begin
      return {limit(value[31:16], MinPortHeaders, MaxPortHeaders),
              limit(value[15:0], MinPortHeaders, MaxPortHeaders)};
    end
    if (in_array(offset, OffPortLimit, NumPorts)) begin
      return {limit(value[31:16], MinPortWriteTags, MaxPortWriteTags),
              limit(value[15:0], MinPortBlocks, MaxPortBlocks)};
    end
    if (offset == OffPortWait) begin
      return 32'(limit(value[15:0], MinPortWait, 16'hFFFF));
    end
    if (offset == OffPeerField && value[2:0] > MaxPeerShift) begin
      return {value[31:3], 3'(MaxPeerShift)};
    end
    if (offset == OffCcCtrl && value[1:0] > MaxCcMode) begin
      return {value[31:2], 2'(MaxCcMode)};
    end
    return value;
  endfunction

  function automatic int find_reg(logic [11:0] offset);
    for (int i = 0; i < int'(num_regs); i++) begin
      if (reg_offset[i] == offset) return i;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------
  // Register list from the header
  // ---------------------------------------------------------------------

  task automatic load_registers(input string path);
    int file;
    int count;
    file = $fopen(path, "r");
    if (file == 0) begin
      $fatal(1, "cannot open register list %s", path);
    end
    count = $fscanf(file, "%d\n", num_regs);
    if (count != 1 || num_regs == 0 || num_regs > MaxRegs) begin
      $fatal(1, "bad register list %s", path);
    end
    for (int i = 0; i < int'(num_regs); i++) begin
      count = $fscanf(file, "%h %d %h %h %d %s\n", reg_offset[i], reg_access[i], reg_mask[i],
                      reg_reset[i], reg_live[i], reg_name[i]);
      if (count != 6) begin
        $fatal(1, "bad line %0d in register list %s", i + 2, path);
      end
    end
    $fclose(file);
  endtask

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------

  task automatic test_reset_values();
    for (int i = 0; i < int'(num_regs); i++) begin
      if (!reg_live[i]) begin
        expect_read(reg_offset[i], reg_reset[i], {"reset value of ", reg_name[i]});
      end
    end
  endtask

  task automatic test_read_write();
    logic [31:0] value;
    logic [31:0] expected;
    logic [3:0] strobes;
    logic error;
    for (int i = 0; i < int'(num_regs); i++) begin
      mirror[i] = reg_reset[i];
    end
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < int'(num_regs); i++) begin
        if (reg_access[i] != AccessRw) continue;
        value = $urandom();
        strobes = (round == 0) ? 4'hF : 4'($urandom());
        apb_write(reg_offset[i], value, strobes, error);
        check(!error, $sformatf("write to %s gave PSLVERR", reg_name[i]));
        mirror[i] = stored_value(reg_offset[i], merge(mirror[i], value, strobes) & reg_mask[i]);
      end
      for (int i = 0; i < int'(num_regs); i++) begin
        if (reg_access[i] == AccessRw) begin
          expect_read(reg_offset[i], mirror[i], {"read-write ", reg_name[i]});
        end
      end
      check_config_outputs();
    end

    // All ones shows the implemented bits, and zero strobes change nothing
    for (int i = 0; i < int'(num_regs); i++) begin
      if (reg_access[i] != AccessRw) continue;
      apb_write(reg_offset[i], '1, 4'hF, error);
      expected = stored_value(reg_offset[i], reg_mask[i]);
      expect_read(reg_offset[i], expected, {"all ones in ", reg_name[i]});
      apb_write(reg_offset[i], '0, 4'h0, error);
      expect_read(reg_offset[i], expected, {"zero strobes on ", reg_name[i]});
      apb_write(reg_offset[i], reg_reset[i], 4'hF, error);
      mirror[i] = stored_value(reg_offset[i], reg_reset[i]);
    end

    // Minimums back at their reset values, which need the others low first
    for (int c = 0; c < NumClasses; c++) apb_write(OffRqMin + 12'(4 * c), '0, 4'hF, error);
    for (int c = 0; c < NumClasses; c++) begin
      int i;
      i = find_reg(OffRqMin + 12'(4 * c));
      apb_write(reg_offset[i], reg_reset[i], 4'hF, error);
      mirror[i] = reg_reset[i];
      expect_read(reg_offset[i], reg_reset[i], {"reset value written to ", reg_name[i]});
    end
  endtask

  // Two writes with the second setup phase right after the first access phase
  task automatic apb_write_pair(input logic [11:0] first_addr, input logic [31:0] first_data,
                                input logic [11:0] second_addr, input logic [31:0] second_data);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = first_addr;
    pwdata = first_data;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    penable = 1'b0;
    paddr = second_addr;
    pwdata = second_data;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  // The minimum outputs against the mirror, and the sums that must leave 16 of each pool shared
  task automatic expect_minimums(input string what);
    int headers;
    int blocks;
    headers = 0;
    blocks = 0;
    for (int c = 0; c < NumClasses; c++) begin
      logic [31:0] value;
      value = mirror[find_reg(OffRqMin + 12'(4 * c))];
      expect_read(OffRqMin + 12'(4 * c), value, $sformatf("%s, RQ_MIN[%0d]", what, c));
      check(cfg_rq.min_headers[c] == value[8:0] && cfg_rq.min_blocks[c] == value[18:12] &&
            cfg_rq.min_write_headers[c] == value[28:20],
            $sformatf("%s: minimum outputs of class %0d", what, c));
      headers += int'(cfg_rq.min_headers[c]) + int'(cfg_rq.min_write_headers[c]);
      blocks += int'(cfg_rq.min_blocks[c]);
    end
    check(headers <= int'(QueueHeaders - SharedKept) && blocks <= int'(QueueBlocks - SharedKept),
          $sformatf("%s: minimums add up to %0d headers and %0d blocks", what, headers, blocks));
  endtask

  task automatic write_minimum(input int cls, input logic [31:0] value, input logic [3:0] strobes);
    logic error;
    int i;
    i = find_reg(OffRqMin + 12'(4 * cls));
    apb_write(reg_offset[i], value, strobes, error);
    check(!error, $sformatf("write to %s gave PSLVERR", reg_name[i]));
    mirror[i] = stored_value(reg_offset[i], merge(mirror[i], value, strobes) & reg_mask[i]);
  endtask

  // RQ_MIN values that would leave less than 16 headers or blocks shared are lowered
  task automatic test_rq_min_clamp();
    logic error;

    // 100 blocks for class 0 beside 28 of the others leave 84
    write_minimum(0, 32'h0046_4010, 4'hF);
    check(mirror[find_reg(OffRqMin)] == 32'h0045_4010, "model of the 100-block write");
    expect_minimums("100 blocks for class 0");
    write_minimum(0, 32'hFFFF_FFFF, 4'hF);
    check(mirror[find_reg(OffRqMin)] == 32'h0005_4164, "model of the all-ones write");
    expect_minimums("all ones for class 0");

    // Two classes at 300 headers and 60 blocks: the second gets what the first leaves
    write_minimum(0, 32'h0043_C12C, 4'hF);
    write_minimum(1, 32'h0043_C12C, 4'hF);
    check(mirror[find_reg(OffRqMin + 12'h4)] == 32'h0001_C048, "model of the second 300 headers");
    expect_minimums("300 headers for classes 0 and 1");

    // WRITE_HEADERS gets what HEADERS leaves, and the limit applies to the merged word
    write_minimum(1, 32'h0280_0028, 4'hF);
    expect_minimums("40 headers and 40 write headers for class 1");
    write_minimum(1, 32'h0000_00FF, 4'h1);
    expect_minimums("low byte of HEADERS of class 1");
    write_minimum(1, 32'h0000_0000, 4'h0);
    expect_minimums("write without strobes to class 1");

    // Back-to-back writes: the second sees the first's stored value
    for (int c = 0; c < NumClasses; c++) write_minimum(c, 32'h0040_4010, 4'hF);
    apb_write_pair(OffRqMin + 12'h8, 32'h1FF7_F1FF, OffRqMin + 12'hC, 32'h1FF7_F1FF);
    mirror[find_reg(OffRqMin + 12'h8)] = stored_value(OffRqMin + 12'h8, 32'h1FF7_F1FF);
    mirror[find_reg(OffRqMin + 12'hC)] = stored_value(OffRqMin + 12'hC, 32'h1FF7_F1FF);
    expect_minimums("back-to-back writes of all ones to classes 2 and 3");
    for (int c = 0; c < NumClasses; c++) write_minimum(c, '0, 4'hF);
    apb_write_pair(OffRqMin + 12'h10, 32'h0030_2100, OffRqMin + 12'h14, 32'h1FF7_F1FF);
    mirror[find_reg(OffRqMin + 12'h10)] = stored_value(OffRqMin + 12'h10, 32'h0030_2100);
    mirror[find_reg(OffRqMin + 12'h14)] = stored_value(OffRqMin + 12'h14, 32'h1FF7_F1FF);
    expect_minimums("back-to-back writes to classes 4 and 5");

    // Random values and strobes, some of them back to back
    for (int n = 0; n < 400; n++) begin
      int first;
      int second;
      logic [31:0] value;
      first = $urandom_range(0, NumClasses - 1);
      value = $urandom() & 32'h1FF7_F1FF;
      if ($urandom_range(0, 3) == 0) value &= 32'h0037_307F;
      if ($urandom_range(0, 1) == 0) begin
        write_minimum(first, value, 4'($urandom()));
      end else begin
        logic [31:0] other;
        second = $urandom_range(0, NumClasses - 1);
        other = $urandom() & 32'h0037_307F;
        apb_write_pair(OffRqMin + 12'(4 * first), value, OffRqMin + 12'(4 * second), other);
        mirror[find_reg(OffRqMin + 12'(4 * first))] =
            stored_value(OffRqMin + 12'(4 * first), value & 32'h1FF7_F1FF);
        mirror[find_reg(OffRqMin + 12'(4 * second))] =
            stored_value(OffRqMin + 12'(4 * second), other);
      end
      if (n % 20 == 0) expect_minimums($sformatf("random write %0d", n));
    end
    expect_minimums("after random writes");

    for (int c = 0; c < NumClasses; c++) apb_write(OffRqMin + 12'(4 * c), '0, 4'hF, error);
    for (int c = 0; c < NumClasses; c++) begin
      int i;
      i = find_reg(OffRqMin + 12'(4 * c));
      apb_write(reg_offset[i], reg_reset[i], 4'hF, error);
      mirror[i] = reg_reset[i];
    end
    expect_minimums("minimums back at reset");
  endtask

  task automatic test_read_only();
    logic error;
    logic [31:0] value_before;
    logic [31:0] value_after;
    for (int i = 0; i < int'(num_regs); i++) begin
      if (reg_access[i] != AccessRo) continue;
      apb_read(reg_offset[i], value_before, error);
      apb_write(reg_offset[i], ~value_before, 4'hF, error);
      check(error, $sformatf("write to read-only %s gave no PSLVERR", reg_name[i]));
      apb_read(reg_offset[i], value_after, error);
      check(value_after == value_before, $sformatf("write to read-only %s changed it", reg_name[i]));
    end
  endtask

  task automatic test_unmapped();
    logic [11:0] addr;
    logic [31:0] data;
    logic error;
    int tried;
    tried = 0;
    while (tried < 64) begin
      addr = {10'($urandom()), 2'b00};
      if (find_reg(addr) >= 0) continue;
      tried++;
      apb_read(addr, data, error);
      check(error, $sformatf("read of unmapped 0x%03x gave no PSLVERR", addr));
      apb_write(addr, $urandom(), 4'hF, error);
      check(error, $sformatf("write to unmapped 0x%03x gave no PSLVERR", addr));
    end
    apb_read(OffNodeId + 12'd2, data, error);
    check(error, "misaligned read gave no PSLVERR");
    apb_write(OffNodeId + 12'd1, '1, 4'hF, error);
    check(error, "misaligned write gave no PSLVERR");
    expect_read(OffNodeId, reg_reset[find_reg(OffNodeId)], "node ID after misaligned write");
  endtask

  task automatic pulse_interrupt_events(input logic [NumIntr-1:0] events);
    @(negedge clk);
    link_status.link_down_evt = events[0];
    link_status.link_up_evt = events[1];
    link_status.retrain_evt = events[2];
    wd_status.expire_evt = events[3] ? 8'h01 : 8'h00;
    wd_status.front_evt = '0;
    tgt_status.node_error_evt = events[4];
    tgt_status.poison_evt = events[5];
    @(negedge clk);
    link_status.link_down_evt = 1'b0;
    link_status.link_up_evt = 1'b0;
    link_status.retrain_evt = 1'b0;
    wd_status.expire_evt = '0;
    wd_status.front_evt = '0;
    tgt_status.node_error_evt = 1'b0;
    tgt_status.poison_evt = 1'b0;
  endtask

  task automatic test_interrupts();
    logic error;
    logic [NumIntr-1:0] all;
    all = '1;
    check(!irq, "interrupt raised after reset");
    for (int bit_index = 0; bit_index < NumIntr; bit_index++) begin
      pulse_interrupt_events(NumIntr'(1) << bit_index);
      expect_read(OffIntrStatus, 32'(1) << bit_index, $sformatf("interrupt bit %0d", bit_index));
      check(!irq, "interrupt raised while disabled");
      apb_write(OffIntrEnable, 32'(1) << bit_index, 4'hF, error);
      @(posedge clk);
      check(irq, $sformatf("no interrupt for enabled bit %0d", bit_index));
      apb_write(OffIntrStatus, 32'(1) << bit_index, 4'h0, error);
      expect_read(OffIntrStatus, 32'(1) << bit_index, "clear without strobes");
      apb_write(OffIntrStatus, ~(32'(1) << bit_index), 4'hF, error);
      expect_read(OffIntrStatus, 32'(1) << bit_index, "writing zero keeps the bit");
      apb_write(OffIntrStatus, 32'(1) << bit_index, 4'hF, error);
      check(!error, "write one to clear gave PSLVERR");
      expect_read(OffIntrStatus, 32'h0, "write one to clear");
      @(posedge clk);
      check(!irq, "interrupt stays after clear");
      apb_write(OffIntrEnable, 32'h0, 4'hF, error);
    end

    // Counters of the same events
    pulse_interrupt_events(all);
    expect_read(OffIntrStatus, 32'(all), "all interrupt bits");
    apb_write(OffIntrStatus, 32'h5, 4'hF, error);
    expect_read(OffIntrStatus, 32'(all) & ~32'h5, "clear of two bits");
    apb_write(OffIntrStatus, '1, 4'hF, error);
    expect_read(OffIntrStatus, 32'h0, "clear all");
  endtask

  task automatic test_counters();
    int unsigned grants[NumClasses];
    int unsigned grant_bytes[NumClasses];
    int unsigned expiries[NumClasses];
    int unsigned marks[NumClasses];
    int unsigned deferrals[NumClasses];
    int unsigned local_errors[NumPorts];
    int unsigned link_events[7];
    int unsigned target_events[3];
    int unsigned link_downs_before;
    int unsigned retrains_before;
    logic [31:0] value;
    logic error;

    // Counts left from the interrupt test
    apb_read(OffCrcErrors + 12'h014, value, error);
    retrains_before = value;
    apb_read(OffCrcErrors + 12'h018, value, error);
    link_downs_before = value;
    apb_read(OffTgtCounters, value, error);
    target_events[0] = value;
    apb_read(OffTgtCounters + 12'h004, value, error);
    target_events[1] = value;
    target_events[2] = 0;
    for (int c = 0; c < NumClasses; c++) begin
      apb_read(OffWdExpiries + 12'(4 * c), value, error);
      expiries[c] = value;
      grants[c] = 0;
      grant_bytes[c] = 0;
      marks[c] = 0;
      deferrals[c] = 0;
    end
    for (int p = 0; p < NumPorts; p++) local_errors[p] = 0;
    for (int k = 0; k < 7; k++) link_events[k] = 0;
    link_events[5] = retrains_before;
    link_events[6] = link_downs_before;

    for (int cycle = 0; cycle < 2000; cycle++) begin
      @(negedge clk);
      retry_status.crc_error_evt = 1'($urandom_range(0, 3) == 0);
      retry_status.nak_sent_evt = 1'($urandom_range(0, 3) == 0);
      retry_status.nak_received_evt = 1'($urandom_range(0, 3) == 0);
      retry_status.replay_evt = 1'($urandom_range(0, 3) == 0);
      retry_status.timeout_evt = 1'($urandom_range(0, 3) == 0);
      link_status.retrain_evt = 1'($urandom_range(0, 7) == 0);
      link_status.link_down_evt = 1'($urandom_range(0, 7) == 0);
      for (int p = 0; p < NumPorts; p++) begin
        ingress_status[p].local_errors = 2'($urandom_range(0, 5) / 2);
      end
      sched_status.valid = 1'($urandom_range(0, 1));
      sched_status.defer = 1'($urandom_range(0, 2) == 0);
      sched_status.cls = class_t'($urandom());
      sched_status.dir = dir_e'($urandom_range(0, 1));
      sched_status.bytes = cost_t'($urandom());
      wd_status.expire_evt = 8'($urandom()) & 8'($urandom());
      wd_status.front_evt = 8'($urandom()) & 8'($urandom());
      cc_status.mark_evt = 1'($urandom_range(0, 1));
      cc_status.mark_cls = class_t'($urandom());
      tgt_status.node_error_evt = 1'($urandom_range(0, 3) == 0);
      tgt_status.poison_evt = 1'($urandom_range(0, 3) == 0);
      tgt_status.mark_evt = 1'($urandom_range(0, 3) == 0);

      link_events[0] += retry_status.crc_error_evt;
      link_events[1] += retry_status.nak_sent_evt;
      link_events[2] += retry_status.nak_received_evt;
      link_events[3] += retry_status.replay_evt;
      link_events[4] += retry_status.timeout_evt;
      link_events[5] += link_status.retrain_evt;
      link_events[6] += link_status.link_down_evt;
      for (int p = 0; p < NumPorts; p++) local_errors[p] += ingress_status[p].local_errors;
      if (sched_status.valid) begin
        grants[sched_status.cls]++;
        grant_bytes[sched_status.cls] += sched_status.bytes;
      end
      if (sched_status.defer) deferrals[sched_status.cls]++;
      for (int c = 0; c < NumClasses; c++) begin
        expiries[c] += wd_status.expire_evt[c] + wd_status.front_evt[c];
      end
      if (cc_status.mark_evt) marks[cc_status.mark_cls]++;
      target_events[0] += tgt_status.node_error_evt;
      target_events[1] += tgt_status.poison_evt;
      target_events[2] += tgt_status.mark_evt;
    end
    @(negedge clk);
    retry_status = '0;
    link_status.retrain_evt = 1'b0;
    link_status.link_down_evt = 1'b0;
    ingress_status = '0;
    sched_status = '0;
    wd_status.expire_evt = '0;
    wd_status.front_evt = '0;
    cc_status.mark_evt = 1'b0;
    tgt_status = '0;

    for (int k = 0; k < 7; k++) begin
      expect_read(OffCrcErrors + 12'(4 * k), link_events[k], $sformatf("link counter %0d", k));
    end
    for (int p = 0; p < NumPorts; p++) begin
      expect_read(OffLocalErrors + 12'(4 * p), local_errors[p], "local errors");
    end
    for (int c = 0; c < NumClasses; c++) begin
      expect_read(OffGrants + 12'(4 * c), grants[c], $sformatf("grants of class %0d", c));
      expect_read(OffGrantBytes + 12'(4 * c), grant_bytes[c], "grant bytes");
      expect_read(OffWdExpiries + 12'(4 * c), expiries[c], "watchdog expiries");
      expect_read(OffCcMarks + 12'(4 * c), marks[c], "congestion marks");
      expect_read(OffDeferrals + 12'(4 * c), deferrals[c], "deferrals");
    end
    for (int k = 0; k < 3; k++) begin
      expect_read(OffTgtCounters + 12'(4 * k), target_events[k], "target counter");
    end
    apb_write(OffIntrStatus, '1, 4'hF, error);
  endtask

  task automatic test_live_status();
    logic [31:0] expected;
    for (int round = 0; round < 8; round++) begin
      @(negedge clk);
      link_status.state = link_state_e'($urandom_range(0, 4));
      link_status.width = link_width_e'($urandom_range(0, 2));
      link_status.peer_node = node_t'($urandom());
      wd_status.expired = 8'($urandom());
      for (int c = 0; c < NumClasses; c++) cc_status.rate[c] = rate_t'($urandom());
      defer_status.port_busy = NumPortLists'($urandom());
      defer_status.returned = 1'($urandom());
      defer_status.peer_busy = 1'($urandom());
      cc_status.peer_rate = rate_t'($urandom());
      cc_status.peer_rate_valid = 1'($urandom());
      expected = 32'(link_status.state) | (32'(link_status.width) << 4) |
          (32'(link_status.peer_node) << 16);
      expect_read(OffLinkStatus, expected, "link status");
      expect_read(OffWdExpired, 32'(wd_status.expired), "watchdog expired");
      expect_read(OffDeferStatus, 32'(defer_status.port_busy) | (32'(defer_status.returned) << 8) |
                  (32'(defer_status.peer_busy) << 9), "deferral status");
      expect_read(OffCcPeerRate, 32'(cc_status.peer_rate) | (32'(cc_status.peer_rate_valid) << 16),
                  "peer rate");
      for (int c = 0; c < NumClasses; c++) begin
        expect_read(OffCcClassRate + 12'(4 * c), 32'(cc_status.rate[c]), "class rate");
      end
    end
  endtask

  task automatic test_sched_shadow();
    logic error;
    expect_read(OffSchedStatus, 32'h1, "scheduler update pending after reset");
    check(cfg_sched.update, "update low after reset");
    @(negedge clk);
    sched_applied = 1'b1;
    @(negedge clk);
    sched_applied = 1'b0;
    expect_read(OffSchedStatus, 32'h0, "pending cleared by applied");
    check(!cfg_sched.update, "update still high after applied");
    apb_write(OffQuantum0, 32'h0A0B_0C0D, 4'h0, error);
    check(!cfg_sched.update, "write without strobes set update");
    apb_write(OffQuantum0, 32'h0A0B_0C0D, 4'h2, error);
    check(cfg_sched.update, "scheduler write did not set update");
    check(cfg_sched.quantum[1] == 8'h0C, "quantum of class 1");
    repeat (5) @(posedge clk);
    check(cfg_sched.update, "update dropped before applied");
    @(negedge clk);
    sched_applied = 1'b1;
    @(negedge clk);
    sched_applied = 1'b0;
    check(!cfg_sched.update, "update still high after second applied");

    // A write in the cycle before applied missed the scheduler's copy
    apb_write(OffQuantum0, 32'h0102_0304, 4'hF, error);
    sched_applied = 1'b1;
    @(negedge clk);
    sched_applied = 1'b0;
    check(cfg_sched.update, "write just before applied lost its update");
    @(negedge clk);
    sched_applied = 1'b1;
    @(negedge clk);
    sched_applied = 1'b0;
    check(!cfg_sched.update, "update still high after third applied");
    apb_write(OffNodeId, 32'h3, 4'hF, error);
    check(!cfg_sched.update, "write outside the scheduler set update");
    apb_write(OffNodeId, 32'h0, 4'hF, error);
  endtask

  task automatic expect_port_cap(input int port, input logic [31:0] expected, input string what);
    expect_read(OffPortCap + 12'(4 * port), expected, what);
    check(32'(cfg_trk.port_cap[port]) == expected, $sformatf("%s: port %0d cap output %0d", what,
                                                             port, cfg_trk.port_cap[port]));
  endtask

  task automatic test_port_cap_floor();
    logic [11:0] offset;
    logic error;
    for (int port = 0; port < NumPorts; port++) begin
      offset = OffPortCap + 12'(4 * port);
      for (int value = 0; value < int'(MinPortCap); value++) begin
        apb_write(offset, 32'(value), 4'hF, error);
        check(!error, "write of a small PORT_CAP gave PSLVERR");
        expect_port_cap(port, MinPortCap, $sformatf("PORT_CAP written as %0d", value));
      end
      apb_write(offset, 32'(MinPortCap + 1), 4'hF, error);
      expect_port_cap(port, MinPortCap + 1, "PORT_CAP just above the floor");
      apb_write(offset, 32'(MinPortCap), 4'hF, error);
      expect_port_cap(port, MinPortCap, "PORT_CAP at the floor");

      // Bits outside the field do not lift a small value over the floor
      apb_write(offset, 32'hFFFF_F802, 4'hF, error);
      expect_port_cap(port, MinPortCap, "PORT_CAP of 2 with unimplemented bits set");

      // The floor applies to the merged word, not to the written byte
      apb_write(offset, 32'h0000_0100, 4'hF, error);
      apb_write(offset, 32'h0000_0000, 4'h2, error);
      expect_port_cap(port, MinPortCap, "PORT_CAP whose high byte was cleared");
      apb_write(offset, 32'h0000_0100, 4'hF, error);
      apb_write(offset, 32'h0000_0001, 4'h1, error);
      expect_port_cap(port, 32'h101, "PORT_CAP with a small low byte only");
      apb_write(offset, 32'h0000_0000, 4'h0, error);
      expect_port_cap(port, 32'h101, "PORT_CAP after a write without strobes");

      apb_write(offset, reg_reset[find_reg(offset)], 4'hF, error);
      expect_port_cap(port, reg_reset[find_reg(offset)], "PORT_CAP back at its reset value");
    end
  endtask

  task automatic expect_port_limits(input int port, input logic [15:0] read_headers,
                                    input logic [15:0] write_headers, input logic [15:0] blocks,
                                    input logic [15:0] write_tags, input string what);
    expect_read(OffPortHdrCap + 12'(4 * port), {write_headers, read_headers}, what);
    expect_read(OffPortLimit + 12'(4 * port), {write_tags, blocks}, what);
    check(32'(cfg_rq.port_read_headers[port]) == 32'(read_headers) &&
          32'(cfg_rq.port_write_headers[port]) == 32'(write_headers) &&
          32'(cfg_rq.port_blocks[port]) == 32'(blocks) &&
          32'(cfg_trk.port_write_tags[port]) == 32'(write_tags),
          $sformatf("%s: port %0d cap outputs", what, port));
  endtask

  task automatic test_port_limits();
    logic [11:0] header_offset;
    logic [11:0] limit_offset;
    logic error;
    for (int port = 0; port < NumPorts; port++) begin
      header_offset = OffPortHdrCap + 12'(4 * port);
      limit_offset = OffPortLimit + 12'(4 * port);

      // Floors
      apb_write(header_offset, 32'h0000_0000, 4'hF, error);
      check(!error, "write of zero header caps gave PSLVERR");
      apb_write(limit_offset, 32'h0000_0000, 4'hF, error);
      check(!error, "write of zero port limits gave PSLVERR");
      expect_port_limits(port, 16, 16, 16, 1, "caps written as zero");
      apb_write(header_offset, 32'h000F_000F, 4'hF, error);
      apb_write(limit_offset, 32'h0001_000F, 4'hF, error);
      expect_port_limits(port, 16, 16, 16, 1, "caps just under the floor");
      apb_write(header_offset, 32'h0011_0010, 4'hF, error);
      apb_write(limit_offset, 32'h0002_0011, 4'hF, error);
      expect_port_limits(port, 16, 17, 17, 2, "caps at and above the floor");

      // Ceilings
      apb_write(header_offset, 32'h0201_0200, 4'hF, error);
      apb_write(limit_offset, 32'h0080_0081, 4'hF, error);
      expect_port_limits(port, 512, 512, 128, 128, "caps at and above the ceiling");
      apb_write(header_offset, 32'hFFFF_FFFF, 4'hF, error);
      apb_write(limit_offset, 32'hFFFF_FFFF, 4'hF, error);
      expect_port_limits(port, 512, 512, 128, 128, "caps written as all ones");
      apb_write(header_offset, 32'h01FF_0100, 4'hF, error);
      apb_write(limit_offset, 32'h007F_0040, 4'hF, error);
      expect_port_limits(port, 256, 511, 64, 127, "caps inside their range");

      // Limits apply per field to the merged word
      apb_write(header_offset, 32'h0000_0000, 4'b0011, error);
      expect_port_limits(port, 16, 511, 64, 127, "read header cap cleared by its bytes");
      apb_write(header_offset, 32'h0000_0008, 4'b0001, error);
      expect_port_limits(port, 16, 511, 64, 127, "low byte of the read header cap only");
      apb_write(header_offset, 32'h0000_0300, 4'b0010, error);
      expect_port_limits(port, 512, 511, 64, 127, "high byte of the read header cap only");
      apb_write(limit_offset, 32'h0000_0000, 4'b0100, error);
      expect_port_limits(port, 512, 511, 64, 1, "write tag cap cleared by its byte");
      apb_write(limit_offset, 32'h0000_0000, 4'h0, error);
      expect_port_limits(port, 512, 511, 64, 1, "limits after a write without strobes");

      apb_write(header_offset, reg_reset[find_reg(header_offset)], 4'hF, error);
      apb_write(limit_offset, reg_reset[find_reg(limit_offset)], 4'hF, error);
      expect_port_limits(port, 128, 64, 32, 32, "caps back at their reset values");
    end

    // PORT_WAIT has a floor only
    for (int value = 0; value < int'(MinPortWait); value++) begin
      apb_write(OffPortWait, 32'(value), 4'hF, error);
      expect_read(OffPortWait, MinPortWait, $sformatf("PORT_WAIT written as %0d", value));
      check(32'(cfg_defer.port_wait) == MinPortWait, "PORT_WAIT output at its floor");
    end
    apb_write(OffPortWait, 32'(MinPortWait + 1), 4'hF, error);
    expect_read(OffPortWait, MinPortWait + 1, "PORT_WAIT just above the floor");
    apb_write(OffPortWait, 32'hFFFF_FFFF, 4'hF, error);
    expect_read(OffPortWait, 32'h0000_FFFF, "PORT_WAIT written as all ones");
    check(cfg_defer.port_wait == 16'hFFFF, "largest PORT_WAIT output");
    apb_write(OffPortWait, 32'h0000_0000, 4'b0010, error);
    expect_read(OffPortWait, 32'h0000_00FF, "PORT_WAIT whose high byte was cleared");
    apb_write(OffPortWait, 32'h0000_0000, 4'b0001, error);
    expect_read(OffPortWait, MinPortWait, "PORT_WAIT cleared byte by byte");
    apb_write(OffPortWait, reg_reset[find_reg(OffPortWait)], 4'hF, error);
    expect_read(OffPortWait, 32'h0000_0400, "PORT_WAIT back at its reset value");
  endtask

  // Configuration outputs against the mirror, field positions as documented
  function automatic logic [31:0] mirror_at(logic [11:0] offset);
    int index;
    index = find_reg(offset);
    return (index >= 0) ? mirror[index] : 32'hDEAD_BEEF;
  endfunction

  task automatic check_config_outputs();
    logic [31:0] link_ctrl;
    logic [31:0] timers;
    logic [31:0] cc_ctrl;
    logic [31:0] cc_timing;
    logic [31:0] cc_step;
    logic [31:0] cong;
    link_ctrl = mirror_at(12'h000);
    timers = mirror_at(12'h008);
    check(cfg_link.enable == link_ctrl[0], "link enable");
    check(cfg_link.max_width == link_width_e'(link_ctrl[5:4]), "max width");
    check(cfg_link.req_width == link_width_e'(link_ctrl[9:8]), "requested width");
    check(cfg_link.retrain_count == link_ctrl[21:16], "retrain count");
    check(cfg_link.replay_timeout == timers[15:0], "replay timeout");
    check(cfg_link.quiet_time == timers[31:16], "quiet time");
    check(cfg_link.node_id == mirror_at(OffNodeId) && cfg_tgt.node_id == cfg_link.node_id &&
          cfg_trk.node_id == cfg_link.node_id, "node ID");
    check(cfg_wd.threshold == mirror_at(12'h018), "watchdog threshold");
    for (int q = 0; q < 16; q++) begin
      check(cfg_ingress.class_map[q] == mirror_at(12'h100 + 12'(4 * (q / 8)))[4*(q%8)+:3],
            $sformatf("class map of QoS %0d", q));
    end
    check(cfg_ingress.aperture_base == {mirror_at(12'h10C)[15:0], mirror_at(12'h108)},
          "aperture base");
    check(cfg_ingress.aperture_mask == {mirror_at(12'h114)[15:0], mirror_at(12'h110)},
          "aperture mask");
    check(cfg_ingress.node_lsb == mirror_at(12'h118)[5:0], "node field");
    for (int p = 0; p < NumPorts; p++) begin
      logic [31:0] header_caps;
      logic [31:0] limits;
      header_caps = mirror_at(OffPortHdrCap + 12'(4 * p));
      limits = mirror_at(OffPortLimit + 12'(4 * p));
      check(32'(cfg_trk.port_cap[p]) == mirror_at(12'h120 + 12'(4 * p)), "port cap");
      check(32'(cfg_rq.port_read_headers[p]) == 32'(header_caps[9:0]), "port read header cap");
      check(32'(cfg_rq.port_write_headers[p]) == 32'(header_caps[25:16]), "port write header cap");
      check(32'(cfg_rq.port_blocks[p]) == 32'(limits[7:0]), "port block cap");
      check(32'(cfg_trk.port_write_tags[p]) == 32'(limits[23:16]), "port write tag cap");
    end
    check(32'(cfg_defer.port_wait) == mirror_at(OffPortWait), "port wait");
    for (int c = 0; c < NumClasses; c++) begin
      logic [31:0] rq_min;
      logic [31:0] rate;
      rq_min = mirror_at(12'h140 + 12'(4 * c));
      rate = mirror_at(12'h220 + 12'(4 * c));
      check(cfg_rq.min_headers[c] == rq_min[8:0], "minimum headers");
      check(cfg_rq.min_blocks[c] == rq_min[18:12], "minimum blocks");
      check(cfg_rq.min_write_headers[c] == rq_min[28:20], "minimum write headers");
      check(cfg_sched.quantum[c] == mirror_at(12'h208 + 12'(4 * (c / 4)))[8*(c%4)+:8], "quantum");
      check(cfg_sched.group[c] == mirror_at(12'h210)[4*c+:3], "group");
      check(cfg_sched.min_rate[c] == rate[10:0], "minimum rate");
      check(cfg_sched.max_rate[c] == rate[26:16], "maximum rate");
    end
    check(cfg_sched.mode == sched_mode_e'(mirror_at(12'h200)[1:0]), "scheduler mode");
    cc_ctrl = mirror_at(12'h300);
    cc_timing = mirror_at(12'h304);
    cc_step = mirror_at(12'h308);
    cong = mirror_at(12'h30C);
    check(cfg_cc.mode == cc_mode_e'(cc_ctrl[1:0]) && cfg_cc.shift == cc_ctrl[7:4],
          "congestion control");
    check(cfg_cc.peer_index == mirror_at(OffCcPeerIndex)[5:0], "peer index");
    check(32'(cfg_rq.peer_shift) == mirror_at(OffPeerField), "peer field shift");
    check(cfg_cc.window == cc_timing[15:0] && cfg_cc.period == cc_timing[31:16],
          "congestion timing");
    check(cfg_cc.step == cc_step[10:0] && cfg_cc.min_rate == cc_step[26:16], "congestion step");
    check(32'(cfg_tgt.cong_data_threshold) == 32'(cong[8:0]) &&
          32'(cfg_tgt.cong_outstanding_threshold) == 32'(cong[22:16]),
          "congestion thresholds");
  endtask

  // Every value of the peer field shift, the congestion mode and the peer index, and the
  // read-only peer rate window
  task automatic test_peer_registers();
    logic [31:0] value;
    logic [31:0] rate_read;
    logic error;
    for (int shift = 0; shift < 8; shift++) begin
      apb_write(OffPeerField, 32'hFFFF_FFF8 | 32'(shift), 4'hF, error);
      check(!error, "write to PEER_FIELD gave PSLVERR");
      value = (shift > int'(MaxPeerShift)) ? MaxPeerShift : 32'(shift);
      expect_read(OffPeerField, value, $sformatf("PEER_FIELD written with SHIFT %0d", shift));
      check(32'(cfg_rq.peer_shift) == value, $sformatf("peer shift output for SHIFT %0d", shift));
    end
    apb_write(OffPeerField, 32'h0000_0006, 4'h0, error);
    expect_read(OffPeerField, MaxPeerShift, "PEER_FIELD after a write without strobes");
    apb_write(OffPeerField, 32'h0, 4'hF, error);

    for (int mode = 0; mode < 4; mode++) begin
      apb_write(OffCcCtrl, 32'h0000_0050 | 32'(mode), 4'hF, error);
      check(!error, "write to CC_CTRL gave PSLVERR");
      value = (mode > int'(MaxCcMode)) ? MaxCcMode : 32'(mode);
      expect_read(OffCcCtrl, 32'h0000_0050 | value, $sformatf("CC_CTRL written with MODE %0d",
                                                              mode));
      check(32'(cfg_cc.mode) == value && cfg_cc.shift == 4'h5,
            $sformatf("congestion mode output for MODE %0d", mode));
    end
    apb_write(OffCcCtrl, 32'hFFFF_FFFF, 4'hF, error);
    expect_read(OffCcCtrl, 32'h0000_00F2, "CC_CTRL written as all ones");
    apb_write(OffCcCtrl, 32'h0000_0001, 4'h1, error);
    expect_read(OffCcCtrl, 32'h0000_0001, "CC_CTRL with MODE 1, the old enable");
    check(cfg_cc.mode == CcClass, "MODE 1 is per-class control");
    apb_write(OffCcCtrl, reg_reset[find_reg(OffCcCtrl)], 4'hF, error);
    expect_read(OffCcCtrl, 32'h0000_0010, "CC_CTRL back at its reset value");

    for (int peer = 0; peer < NumPeers; peer++) begin
      apb_write(OffCcPeerIndex, 32'hFFFF_FFC0 | 32'(peer), 4'hF, error);
      check(!error, "write to CC_PEER_INDEX gave PSLVERR");
      check(32'(cfg_cc.peer_index) == 32'(peer), $sformatf("peer index output %0d", peer));
    end
    expect_read(OffCcPeerIndex, 32'(NumPeers - 1), "last peer index");

    // The rate window follows its inputs and ignores writes
    @(negedge clk);
    cc_status.peer_rate = rate_t'(RateOne);
    cc_status.peer_rate_valid = 1'b1;
    expect_read(OffCcPeerRate, 32'(RateOne) | 32'h0001_0000, "peer rate at full rate");
    apb_write(OffCcPeerRate, 32'h0, 4'hF, error);
    check(error, "write to CC_PEER_RATE gave no PSLVERR");
    expect_read(OffCcPeerRate, 32'(RateOne) | 32'h0001_0000, "peer rate after a write");
    expect_read(OffCcPeerIndex, 32'(NumPeers - 1), "peer index after a write to the rate");
    @(negedge clk);
    cc_status.peer_rate = rate_t'(37);
    cc_status.peer_rate_valid = 1'b0;
    apb_read(OffCcPeerRate, rate_read, error);
    check(!error && rate_read == 32'd37, "peer rate without VALID");
    apb_write(OffCcPeerRate, 32'hFFFF_FFFF, 4'hF, error);
    check(error, "write of ones to CC_PEER_RATE gave no PSLVERR");
    expect_read(OffCcPeerRate, rate_read, "peer rate unchanged by a write of ones");
    cc_status.peer_rate = '0;
    apb_write(OffCcPeerIndex, 32'h0, 4'hF, error);
  endtask

  // ---------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------

  initial begin
    string path;
    int seed;
    errors = 0;
    checks = 0;
    if (!$value$plusargs("regs=%s", path)) begin
      $fatal(1, "no +regs=FILE given");
    end
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    load_registers(path);

    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    sched_applied = 1'b0;
    ingress_status = '0;
    sched_status = '0;
    wd_status = '0;
    cc_status = '0;
    link_status = '0;
    retry_status = '0;
    tgt_status = '0;
    defer_status = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Register access in the first cycle after reset
    expect_read(OffNodeId, reg_reset[find_reg(OffNodeId)], "first access after reset");

    test_reset_values();
    for (int i = 0; i < int'(num_regs); i++) mirror[i] = reg_reset[i];
    check_config_outputs();
    test_sched_shadow();
    test_read_write();
    test_rq_min_clamp();
    test_port_cap_floor();
    test_port_limits();
    test_peer_registers();
    test_read_only();
    test_unmapped();
    test_interrupts();
    test_counters();
    test_live_status();

    if (errors == 0 && checks > 0) begin
      $display("%0d checks on %0d registers", checks, num_regs);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

endmodule
