// Top-level tests of the retry counters

// The counters test with the NAK in an init flit, and the random traffic
// started as soon as that NAK has been seen, without waiting to read the link
// state again. A NAK for a control flit then comes close to the first replays
// and can rewind to the flit that a running replay sends next, which REPLAYS
// must not count as a second replay.
task automatic test_counters_init_nak_early();
  allow_atomics = 1;
  allow_local_errors = 1;
  sparse_strobes = 1;
  corner_node_error_percent = 3;
  for (int inst = 0; inst < NumInst; inst++) begin
    for (int port = 0; port < NumPorts; port++)
      for (int block = 0; block < 16; block++)
        add_window(inst, region_base(port) + addr_t'(block) * addr_t'(RegionBytes / 16),
                   BlockBytes, block % 2 ? RespDecerr : RespSlverr);
  end

  nak_in_init_flit();

  for (int inst = 0; inst < NumInst; inst++) begin
    lane_error_flits[inst] = 30;
    lane_drop_flits[inst] = 60;
  end

  // Marks at low thresholds, with the rate limit off
  for (int inst = 0; inst < NumInst; inst++) csr_write(inst, RegTgtCong, {16'd4, 16'd24});
  corner_traffic_start();
  wait_cycles(25000);
  corner_traffic_stop();
  for (int inst = 0; inst < NumInst; inst++) begin
    lane_error_flits[inst] = 0;
    lane_drop_flits[inst] = 0;
  end
  wait_cycles(4000);
  for (int inst = 0; inst < NumInst; inst++) check_counters(inst);
endtask

`define TL_RETRY_TEST(NAME, CALL) \
  initial begin \
    wait (test_started); \
    if (test_name == NAME) begin \
      test_matches++; \
      CALL; \
      test_done = 1; \
    end \
  end

`TL_RETRY_TEST("counters_init_nak_early", test_counters_init_nak_early())

`undef TL_RETRY_TEST
