// Top-level tests of per-peer congestion control

// Switch marking every request, for runs of the older tests
initial begin
  if ($test$plusargs("SWITCH_MARK_ALL")) begin
    for (int inst = 0; inst < NumInst; inst++) switch_ce_peers[inst] = '1;
    switch_route_far = 1;
  end
end

// Every request the switch marked must come back with a marked response. The
// monitor counts requests before the switch and marks as the target sends them.
function automatic void switch_check();
  if (!$test$plusargs("SWITCH_MARK_ALL")) return;
  for (int dir = 0; dir < NumInst; dir++) begin
    longint unsigned requests = 0;
    longint unsigned marks = 0;
    for (int cls = 0; cls < NumClasses; cls++) begin
      requests += u_flits.class_messages[dir][cls];
      marks += u_flits.class_marks[1-dir][cls];
    end
    tb_info($sformatf("switch %0d->%0d: %0d requests, %0d marked, %0d marked responses", dir,
                      1 - dir, requests, switch_ce_count[dir], marks));
    if (switch_ce_count[dir] != longint'(requests))
      tb_error($sformatf("switch %0d->%0d: marked %0d of %0d requests", dir, 1 - dir,
                         switch_ce_count[dir], requests));
    if (marks != requests)
      tb_error($sformatf("switch %0d->%0d: %0d marked responses for %0d marked requests", dir,
                         1 - dir, marks, requests));
    if (requests != 0) cover_hit("switch_marked_all");
  end
endfunction
