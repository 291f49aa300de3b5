// Reads in flight against a slow peer memory

localparam int unsigned InflightTarget = 256;
localparam int unsigned InflightReadsPerId = 6;
localparam int unsigned InflightMemLatency = 4000;

// Endpoint 0 sends only reads and endpoint 1 only their responses, so the
// messages each one sends are counted from the flit monitor and their
// difference is the number of read requests on the link.
task automatic test_reads_in_flight();
  int unsigned reads = 0;
  int unsigned wire_peak = 0;
  int unsigned port_peak = 0;
  int unsigned port_open = 0;
  longint unsigned peak_cycle = 0;
  bit sampling = 1;

  // Slow peer, fast local R
  mem_latency[1] = InflightMemLatency;
  mem_jitter[1] = 0;
  mem_stall_percent[1] = 0;
  for (int port = 0; port < NumPorts; port++) rready_percent[0][port] = 100;

  // 256-byte reads on every port and ID
  for (int round = 0; round < InflightReadsPerId; round++)
    for (int id = 0; id < NumIds; id++)
      for (int port = 0; port < NumPorts; port++) begin
        addr_t addr = region_base(port) + addr_t'(BlockBytes) * addr_t'(round * NumIds + id);
        submit(make_txn(0, port, KindRead, id, addr, 3, 6, BurstIncr, port));
        reads++;
      end

  fork
    while (sampling) begin
      int unsigned on_wire;
      @(posedge clk);
      on_wire = int'(u_flits.tx_messages[0] - u_flits.tx_messages[1]);
      if (on_wire > wire_peak) begin
        wire_peak = on_wire;
        peak_cycle = cycle;
      end
      for (int port = 0; port < NumPorts; port++) begin
        if (s_arvalid[0][port] && s_arready[0][port]) port_open++;
        if (s_rvalid[0][port] && s_rready[0][port] && s_rlast[0][port]) port_open--;
      end
      if (port_open > port_peak) port_peak = port_open;
    end
  join_none

  wait_drain();
  sampling = 0;
  wait_cycles(2);

  // The difference is a read count only if no other message was sent
  if (u_flits.tx_messages[0] != reads || u_flits.tx_messages[1] != reads)
    tb_error($sformatf("expected %0d messages each way, seen %0d requests and %0d responses",
                       reads, u_flits.tx_messages[0], u_flits.tx_messages[1]));

  tb_info($sformatf("%0d reads, peak of %0d accepted at the ports and not completed", reads,
                    port_peak));
  tb_info($sformatf("peak of %0d reads on the link at cycle %0d", wire_peak, peak_cycle));
  $display("MEASURE reads_in_flight %0d target %0d", wire_peak, InflightTarget);
  if (wire_peak < InflightTarget)
    tb_error($sformatf("only %0d reads in flight, %0d required", wire_peak, InflightTarget));
endtask

`TL_TEST("reads_in_flight", test_reads_in_flight())
