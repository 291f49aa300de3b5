// PORT_CAP written under the largest read, with the watchdog armed

localparam int unsigned PortCapFloor = 4;
localparam int unsigned PortCapThreshold = 256;
localparam int unsigned PortCapReadsPerId = 4;
localparam int unsigned PortCapPort = 0;
localparam int unsigned PortCapMemLatency = 1000;

// Port 0 gets a cap of +PORT_CAP lines (1 by default) and every port sends
// 256-byte reads, several per ID, each port in a class of its own. The reads
// behind the oldest of their ID need shared room, which a cap under four
// lines would never give them, and port 0's class expires while it waits.
task automatic test_port_cap_floor();
  int unsigned written;
  int unsigned reads = 0;
  logic [ApbDataWidth-1:0] expiries;

  if (!$value$plusargs("PORT_CAP=%d", written)) written = 1;
  if (written >= PortCapFloor) tb_error($sformatf("+PORT_CAP=%0d is not under the floor", written));

  // A slow peer keeps port 0's class waiting past its threshold
  mem_latency[1] = PortCapMemLatency;
  mem_jitter[1] = 0;

  wait_link_up();
  csr_write(0, RegWdThreshold, 32'(PortCapThreshold));
  csr_write(0, RegPortCap + 12'(4 * PortCapPort), 32'(written));
  csr_expect(0, RegPortCap + 12'(4 * PortCapPort), 32'(PortCapFloor), "PORT_CAP after a small write");

  for (int round = 0; round < PortCapReadsPerId; round++)
    for (int id = 0; id < NumIds; id++)
      for (int port = 0; port < NumPorts; port++) begin
        addr_t addr = region_base(port) + addr_t'(BlockBytes) * addr_t'(round * NumIds + id);
        submit(make_txn(0, port, KindRead, id, addr, 3, 6, BurstIncr, port));
        reads++;
      end

  wait_drain();
  tb_info($sformatf("%0d reads of 256 bytes, %0d completed", reads, completed_count));
  if (completed_count != reads) tb_error($sformatf("%0d of %0d reads completed", completed_count, reads));
  csr_read(0, RegWdExpiries + 12'(4 * PortCapPort), expiries);
  tb_info($sformatf("class %0d expired %0d times", PortCapPort, expiries));
  if (expiries == 0) tb_error("the watchdog never expired, so the hold was not reached");
  csr_expect(0, RegPortCap + 12'(4 * PortCapPort), 32'(PortCapFloor), "PORT_CAP after the reads");
endtask

initial begin
  wait (test_started);
  if (test_name == "port_cap_floor") begin
    test_matches++;
    test_port_cap_floor();
    test_done = 1;
  end
end
