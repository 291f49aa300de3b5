// Reads in flight against a slow peer memory

localparam int unsigned InflightTarget = 256;
localparam int unsigned InflightReadsPerId = 6;
localparam int unsigned InflightMemLatency = 4000;

// Response room: 256 read tags, 64 lines of streaming buffer per port and a
// shared buffer of 16 KiB (256 lines), whose reset PORT_CAP of a quarter per
// port lets four busy ports fill it together.
localparam int unsigned InflightReadTags = 256;
localparam int unsigned InflightStreamLines = 64;
localparam int unsigned InflightSharedLines = 256;

// Each port streams the oldest read of each of its 16 IDs and the other reads
// share the buffer: 64-byte reads give min(256, 4 x 16 + 256 / 1) = 256 and
// 256-byte reads min(256, 4 x 16 + 256 / 4) = 128.
function automatic int inflight_expected(int lines_per_read);
  int streamed = InflightStreamLines / lines_per_read;
  int total;
  if (streamed > NumIds) streamed = NumIds;
  total = NumPorts * streamed + InflightSharedLines / lines_per_read;
  return total < InflightReadTags ? total : InflightReadTags;
endfunction

// Endpoint 0 sends only reads and endpoint 1 only their responses, so the
// difference of the messages each one has sent is the number of read
// requests on the link.
task automatic inflight_measure(int lines_per_read);
  int unsigned reads = 0;
  longint unsigned requests = u_flits.tx_messages[0];
  longint unsigned peak_cycle = 0;
  int expected = inflight_expected(lines_per_read);
  int unsigned peak = 0;
  bit sampling = 1;

  for (int round = 0; round < InflightReadsPerId; round++)
    for (int id = 0; id < NumIds; id++)
      for (int port = 0; port < NumPorts; port++) begin
        addr_t addr = region_base(port) + addr_t'(lines_per_read * 32 * 1024) +
            addr_t'(BlockBytes) * addr_t'(round * NumIds + id);
        submit(make_txn(0, port, KindRead, id, addr, lines_per_read - 1, 6, BurstIncr, port));
        reads++;
      end

  fork
    while (sampling) begin
      int unsigned on_wire;
      @(posedge clk);
      on_wire = int'(u_flits.tx_messages[0] - u_flits.tx_messages[1]);
      if (on_wire > peak) begin
        peak = on_wire;
        peak_cycle = cycle;
      end
    end
  join_none
  wait_drain();
  sampling = 0;
  wait_cycles(2);

  // The difference is a read count only if no other message was sent
  if (u_flits.tx_messages[0] - requests != reads || u_flits.tx_messages[1] != u_flits.tx_messages[0])
    tb_error($sformatf("%0d-byte reads: %0d sent, seen %0d requests and %0d responses", 64 * lines_per_read,
                       reads, u_flits.tx_messages[0] - requests, u_flits.tx_messages[1]));

  tb_info($sformatf("%0d reads of %0d bytes, peak of %0d on the link at cycle %0d", reads,
                    64 * lines_per_read, peak, peak_cycle));
  $display("MEASURE reads_in_flight bytes %0d peak %0d target %0d", 64 * lines_per_read, peak,
           expected);
  if (peak != expected)
    tb_error($sformatf("%0d reads of %0d bytes in flight, the response room gives %0d", peak,
                       64 * lines_per_read, expected));
  else cover_hit($sformatf("reads_in_flight_%0d_bytes", 64 * lines_per_read));
endtask

// Slow peer, fast local R, the reset PORT_CAP on every port
task automatic test_reads_in_flight();
  mem_latency[1] = InflightMemLatency;
  mem_jitter[1] = 0;
  mem_stall_percent[1] = 0;
  for (int port = 0; port < NumPorts; port++) rready_percent[0][port] = 100;
  inflight_measure(1);
  inflight_measure(4);
endtask

`TL_TEST("reads_in_flight", test_reads_in_flight())
