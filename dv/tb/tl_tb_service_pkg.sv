// Per-class service of the scheduler as long-run byte rates
package tl_tb_service_pkg;
  import tl_pkg::*;

  // Link bytes per cycle with eight fraction bits, indexed by width code
  localparam int unsigned LinkBytesFixed[3] = '{3555, 7111, 14222};
  localparam int unsigned FractionBits = 8;

  // Flit format as it limits memory bytes on the wire
  localparam real BeatsPerCycleX4 = 125.0 / 144.0;

  localparam real Unlimited = 1.0e9;
  localparam real Negligible = 1.0e-6;

  // Cost of one piece in bytes: a read its response, a write its data and an
  // atomic both
  function automatic int unsigned piece_cost(bit is_atomic, axi_atop_t atop, int unsigned bytes);
    if (!is_atomic) return bytes;
    if (atop == AtopCompare) return bytes + bytes / 2;
    if (atop[5:4] == AtopStore) return bytes;
    return 2 * bytes;
  endfunction

  // A bucket's fill per cycle for a rate in units of 1/RateOne
  function automatic real bucket_fill(int unsigned rate, link_width_e width);
    longint unsigned product = longint'(rate) * longint'(LinkBytesFixed[int'(width)]);
    return real'(product >> RateWidth) / real'(1 << FractionBits);
  endfunction

  // Memory bytes per cycle that the wire can carry for messages of one size.
  // Each message takes a header slot and four slots per 64-byte line, so it
  // is an estimate for comparison, not a limit of the scheduler.
  function automatic real wire_capacity(link_width_e width, int unsigned message_bytes);
    real beats = BeatsPerCycleX4 / real'(1 << (2 - int'(width)));
    real slots = beats / real'(BeatsPerFlit) * real'(PayloadSlots);
    int unsigned lines = (message_bytes + LineBytes - 1) / LineBytes;
    return slots * real'(SlotBytes) * real'(message_bytes) /
        real'(SlotBytes * (1 + lines * SlotsPerLine));
  endfunction

  class tl_service_model;
    sched_mode_e mode = SchedDrr;
    int unsigned quantum[NumClasses];
    int unsigned group[NumClasses];
    int unsigned min_rate[NumClasses];
    int unsigned max_rate[NumClasses];
    int unsigned cc_rate[NumClasses];
    int unsigned wd_threshold = 4096;
    link_width_e width = WidthX4;

    // Traffic of each class: backlogged or not, and the mean cost of its
    // requests
    bit backlogged[NumClasses];
    real mean_cost[NumClasses];

    // Predicted memory bytes per cycle, and how each class is served
    real rate[NumClasses];
    string served_by[NumClasses];

    function new();
      for (int cls = 0; cls < NumClasses; cls++) begin
        quantum[cls] = 4;
        group[cls] = cls;
        min_rate[cls] = 0;
        max_rate[cls] = RateOne;
        cc_rate[cls] = RateOne;
        backlogged[cls] = 0;
        mean_cost[cls] = 256.0;
      end
    endfunction

    function automatic real upper_limit(int cls);
      real limit = Unlimited;
      if (max_rate[cls] < RateOne) limit = bucket_fill(max_rate[cls], width);
      if (cc_rate[cls] < RateOne && bucket_fill(cc_rate[cls], width) < limit)
        limit = bucket_fill(cc_rate[cls], width);
      return limit;
    endfunction

    function automatic real lower_limit(int cls);
      real floor = min_rate[cls] == 0 ? 0.0 : bucket_fill(min_rate[cls], width);
      return floor < upper_limit(cls) ? floor : upper_limit(cls);
    endfunction

    // Watchdog service of a class that DRR never reaches: one request each
    // time its count runs out
    function automatic real watchdog_rate(int cls);
      return mean_cost[cls] / real'(wd_threshold + 1);
    endfunction

    // Weighted sharing of capacity among members, each held between its
    // lower and upper limit. Returns the bytes per cycle used.
    function automatic real share_out(bit member[NumClasses], real capacity);
      bit fixed[NumClasses];
      bit changed = 1;
      real used = 0.0;
      foreach (fixed[cls]) fixed[cls] = 0;
      while (changed) begin
        real left = capacity;
        real weight = 0.0;
        changed = 0;
        for (int cls = 0; cls < NumClasses; cls++) begin
          if (!member[cls]) continue;
          if (fixed[cls]) left -= rate[cls];
          else weight += real'(quantum[cls]);
        end
        if (weight == 0.0) break;
        if (left < 0.0) left = 0.0;
        for (int cls = 0; cls < NumClasses; cls++)
          if (member[cls] && !fixed[cls]) rate[cls] = left * real'(quantum[cls]) / weight;

        // Caps first, because fixing a capped class only raises the others
        for (int cls = 0; cls < NumClasses; cls++) begin
          if (member[cls] && !fixed[cls] && rate[cls] > upper_limit(cls)) begin
            rate[cls] = upper_limit(cls);
            served_by[cls] = "cap";
            fixed[cls] = 1;
            changed = 1;
          end
        end
        if (changed) continue;
        for (int cls = 0; cls < NumClasses; cls++) begin
          if (member[cls] && !fixed[cls] && rate[cls] < lower_limit(cls)) begin
            rate[cls] = lower_limit(cls);
            served_by[cls] = "min rate";
            fixed[cls] = 1;
            changed = 1;
          end
        end
      end
      for (int cls = 0; cls < NumClasses; cls++) if (member[cls]) used += rate[cls];
      return used;
    endfunction

    // Groups from the lowest number take what is left after the min rates.
    // A class in a group not reached is served by its min rate or, without
    // one, by its watchdog. Returns the watchdog bytes per cycle.
    function automatic real strict_pass(real capacity);
      bit member[NumClasses];
      bit reached[NumClasses];
      real left = capacity;
      real watchdog_total = 0.0;

      foreach (reached[cls]) begin
        reached[cls] = 0;
        rate[cls] = 0.0;
        served_by[cls] = backlogged[cls] ? "DRR" : "idle";
      end
      for (int cls = 0; cls < NumClasses; cls++) if (backlogged[cls]) left -= lower_limit(cls);
      for (int level = 0; level < NumGroups; level++) begin
        real group_floor = 0.0;
        bit any = 0;
        foreach (member[cls]) begin
          member[cls] = backlogged[cls] && group[cls] == level;
          if (member[cls]) begin
            any = 1;
            group_floor += lower_limit(cls);
          end
        end
        if (!any || left <= Negligible) continue;
        left -= share_out(member, left + group_floor) - group_floor;
        foreach (member[cls]) if (member[cls]) reached[cls] = 1;
      end

      for (int cls = 0; cls < NumClasses; cls++) begin
        if (!backlogged[cls] || reached[cls]) continue;
        if (lower_limit(cls) > 0.0) begin
          rate[cls] = lower_limit(cls);
          served_by[cls] = "min rate";
        end else begin
          rate[cls] = watchdog_rate(cls);
          served_by[cls] = "watchdog";
          watchdog_total += rate[cls];
        end
      end
      return watchdog_total;
    endfunction

    // Splits capacity, the memory bytes per cycle that the link and the
    // peer deliver, over the backlogged classes. FIFO mode has no shares of
    // its own and is predicted by order below.
    function automatic void predict(real capacity);
      bit member[NumClasses];
      real watchdog_total;

      foreach (rate[cls]) begin
        rate[cls] = 0.0;
        served_by[cls] = backlogged[cls] ? "DRR" : "idle";
      end

      case (mode)
        SchedStrict: begin
          // The watchdog bytes are known only once the groups are, so the
          // split is made again without them
          watchdog_total = strict_pass(capacity);
          if (watchdog_total > 0.0) void'(strict_pass(capacity - watchdog_total));
        end
        default: begin
          foreach (member[cls]) member[cls] = backlogged[cls];
          void'(share_out(member, capacity));
        end
      endcase
    endfunction

    // FIFO mode grants the oldest eligible head over all classes, whatever
    // the quanta, buckets and limits. When every head waits for the same
    // resource, that is the order of enqueue.
    addr_t fifo_queue[$];

    function automatic void fifo_enqueue(addr_t request);
      fifo_queue.push_back(request);
    endfunction

    // The request the model expects next, or none when nothing is queued
    function automatic bit fifo_next(output addr_t request);
      if (fifo_queue.size() == 0) return 0;
      request = fifo_queue.pop_front();
      return 1;
    endfunction

    // Rate of a class without min rates, caps and congestion limits, for
    // telling whether a bucket changed its service
    function automatic real unlimited_rate(int cls, real capacity);
      tl_service_model plain = new();
      plain.mode = mode;
      plain.width = width;
      plain.wd_threshold = wd_threshold;
      plain.quantum = quantum;
      plain.group = group;
      plain.backlogged = backlogged;
      plain.mean_cost = mean_cost;
      plain.predict(capacity);
      return plain.rate[cls];
    endfunction
  endclass

endpackage
