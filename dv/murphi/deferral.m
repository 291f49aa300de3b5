-- Tartu-LSL port deferral, cycle by cycle: the read list of one port, the returned-head
-- register, the scheduler's stall age, deferral and returned grant, and the port's cap lines

const
  NUM_CLASSES : 2;
  NUM_IDS : 2;
  -- The port's read header cap, so also the most requests the port has queued
  HDR_CAP : 3;
  PORT_CAP : 2;
  -- A stuck port list ages its port for the few cycles of a refill while its drain flag is kept,
  -- so PORT_WAIT must stay above them at the model's scale
  PORT_WAIT : 4;
  -- The scheduler's age falls by 8 against a PORT_WAIT of 1,024. Scaled down with it, a port
  -- that takes a line in every other cycle still never reaches PORT_WAIT.
  AGE_FALL : 4;
  SEQ_COUNT : 4;
  -- Cycles a port list may stay busy while its port takes a line in every cycle, four for
  -- each request the list can hold and four more for the one that a drain flag kept through
  -- the first refill lets in behind it
  DRAIN_BOUND : 4 * (HDR_CAP + 1);
  -- Cycles a port list may stay busy while its port misses at most one cycle in three. Such a
  -- port keeps its age below PORT_WAIT, so its heads wait instead of joining the list, and the
  -- list only shrinks.
  SLOW_DRAIN_BOUND : 12 * (HDR_CAP + 1);
  CHECK_DRAINING : true;

  -- Forwarding and rule switches. The design has all of them set. The make rule also builds
  -- each one cleared and requires the named check to fail.
  -- Scheduler: its deferral in flight counts as busy, and its cap flags are corrected for its
  -- read in flight
  FORWARD_DEFER_BUSY : true;
  INFLIGHT_CAP : true;
  -- Scheduler: heads wait at their class head while the port list drains
  DRAIN_WAIT : true;
  -- Scheduler: a head of a busy port list that does not drain waits too, unless its port has
  -- aged to PORT_WAIT, and such a list ages its port up to PORT_WAIT
  BUSY_WAIT : true;
  -- Request queue: its returned grant of the last cycle, which port_room_o misses, is taken
  -- off the room
  LOAD_CORRECT : true;

  -- Request queue variant, not the design: a load sets the drain flag that the list keeps
  -- through its refill, because the loaded front fitted
  DRAIN_AT_LOAD : false;

type
  entry_t : 0..HDR_CAP-1;
  count_t : 0..HDR_CAP;
  class_t : 0..NUM_CLASSES-1;
  id_t : 0..NUM_IDS-1;
  seq_t : 0..SEQ_COUNT-1;
  lines_t : 0..PORT_CAP;
  -- The design reaches PORT_WAIT + 1, and one more when the deferral in flight is not busy
  stall_age_t : 0..PORT_WAIT + 2;
  age_t : 0..DRAIN_BOUND;
  refill_t : 0..3;

  -- Choice NUM_CLASSES means none
  class_choice_t : 0..NUM_CLASSES;

  place_t : enum { Free, InClass, Deferring, InPort, Returned };
  kind_t : enum { NoGrant, GrantHead, GrantDefer, GrantReturn };

  request_t : record
    place : place_t;
    class : class_t;
    id : id_t;
    seq : seq_t;
  end;

  queue_t : record
    fill : count_t;
    slots : array [entry_t] of entry_t;
  end;

  holder_t : record
    valid : boolean;
    entry : entry_t;
  end;

  grant_t : record
    kind : kind_t;
    entry : entry_t;
  end;

var
  -- Request queue
  requests : array [entry_t] of request_t;
  class_lists : array [class_t] of queue_t;
  port_list : queue_t;
  append : holder_t;
  returned : holder_t;
  -- 1: refill_req_o shown, 2: link RAM read of the new list head, 3: read data
  refill : refill_t;
  drain : boolean;

  -- Scheduler
  age : stall_age_t;
  was_busy : boolean;
  inflight : grant_t;

  -- Tracker and port. The cap counter is also the level behind the cap flags, and port_room
  -- holds the lines that port_room_o counts as used.
  cap_used : lines_t;
  lines_ready : lines_t;
  port_room : lines_t;
  took : boolean;

  -- Checker state
  issue_seq : array [id_t] of seq_t;
  grant_seq : array [id_t] of seq_t;
  drain_age : age_t;
  slow_age : 0..SLOW_DRAIN_BOUND;
  since_miss : 0..2;
  -- The port has left a line waiting since the stall age was last zero
  lagging : boolean;

-- Request queue flags, registered from its next state
function port_busy() : boolean;
begin
  return port_list.fill > 0 | returned.valid;
end;

function port_drain() : boolean;
begin
  return drain;
end;

function front_fits() : boolean;
var unseen : 0..1;
begin
  unseen := 0;
  if LOAD_CORRECT & inflight.kind = GrantReturn then unseen := 1; end;
  return port_room + unseen + 1 <= PORT_CAP;
end;

-- Scheduler view
function busy_seen() : boolean;
begin
  return port_busy() | (FORWARD_DEFER_BUSY & inflight.kind = GrantDefer);
end;

function read_inflight() : boolean;
begin
  return inflight.kind = GrantHead | inflight.kind = GrantReturn;
end;

function cap_fit() : boolean;
var e : 0..1;
begin
  e := 0;
  if INFLIGHT_CAP & read_inflight() then e := 1; end;
  return cap_used + e + 1 <= PORT_CAP;
end;

function head_waits(c : class_t) : boolean;
begin
  return class_lists[c].fill > 0 & DRAIN_WAIT & port_drain();
end;

function held(c : class_t) : boolean;
begin
  return class_lists[c].fill > 0 & !busy_seen() & !cap_fit();
end;

-- The age flags are masked in the cycle in which the list is no longer busy
function restart() : boolean;
begin
  return was_busy & !busy_seen();
end;

function reached() : boolean;
begin
  return age >= PORT_WAIT & !restart();
end;

function defer_due(c : class_t) : boolean;
begin
  return class_lists[c].fill > 0 & refill != 1 & !head_waits(c) &
         ((busy_seen() & (!BUSY_WAIT | reached())) | (reached() & held(c)));
end;

function grant_ok(c : class_t) : boolean;
begin
  return class_lists[c].fill > 0 & refill != 1 & !busy_seen() & cap_fit();
end;

function any_defer() : boolean;
begin
  return exists c : class_t do defer_due(c) end;
end;

function any_grant() : boolean;
begin
  return exists c : class_t do grant_ok(c) end;
end;

-- Grant levels: the returned head, then a deferral, then a class head
function pick_ok(pick : class_choice_t) : boolean;
begin
  if returned.valid then
    return pick = NUM_CLASSES;
  elsif any_defer() then
    return pick != NUM_CLASSES & defer_due(pick);
  elsif any_grant() then
    return pick != NUM_CLASSES & grant_ok(pick);
  end;
  return pick = NUM_CLASSES;
end;

function free_entry() : count_t;
begin
  for e : entry_t do
    if requests[e].place = Free then return e; end;
  end;
  return HDR_CAP;
end;

-- The ingress keeps every queued request of one ID in one class
function class_allowed(c : class_t; i : id_t) : boolean;
begin
  return forall e : entry_t do
    requests[e].place != Free & requests[e].id = i -> requests[e].class = c
  end;
end;

procedure check_order(e : entry_t);
begin
  assert requests[e].seq = grant_seq[requests[e].id] "ID order broken";
  grant_seq[requests[e].id] := (grant_seq[requests[e].id] + 1) % SEQ_COUNT;
end;

procedure release(e : entry_t);
begin
  undefine requests[e];
  requests[e].place := Free;
end;

procedure pop_front(var q : queue_t);
begin
  for k : entry_t do
    if k + 1 < q.fill then
      q.slots[k] := q.slots[k + 1];
    end;
  end;
  undefine q.slots[q.fill - 1];
  q.fill := q.fill - 1;
end;

procedure push_back(var q : queue_t; e : entry_t);
begin
  q.slots[q.fill] := e;
  q.fill := q.fill + 1;
end;

startstate "reset"
begin
  for e : entry_t do
    release(e);
  end;
  for c : class_t do
    undefine class_lists[c];
    class_lists[c].fill := 0;
  end;
  age := 0;
  was_busy := false;
  undefine port_list;
  port_list.fill := 0;
  undefine append;
  append.valid := false;
  undefine returned;
  returned.valid := false;
  refill := 0;
  drain := false;
  undefine inflight;
  inflight.kind := NoGrant;
  cap_used := 0;
  lines_ready := 0;
  port_room := 0;
  took := false;
  for i : id_t do
    issue_seq[i] := 0;
    grant_seq[i] := 0;
  end;
  drain_age := 0;
  slow_age := 0;
  since_miss := 0;
  lagging := false;
end;

ruleset pick : class_choice_t; issue : class_choice_t; issue_id : id_t; port_ready : boolean do
rule "cycle"
  pick_ok(pick) &
  (issue = NUM_CLASSES |
   (free_entry() < HDR_CAP & !append.valid & class_allowed(issue, issue_id))) &
  (issue != NUM_CLASSES | issue_id = 0)
==>
var
  old_inflight : grant_t;
  old_cap_used : lines_t;
  old_lines_ready : lines_t;
  old_busy : boolean;
  old_restart : boolean;
  list_busy : boolean;
  stalled : boolean;
  risen : 0..PORT_WAIT + 3;
  link_debit : 0..1;
  kind : kind_t;
  entry : entry_t;
  new_entry : entry_t;
  hold : array [class_t] of boolean;
  load_valid : boolean;
  fits : boolean;
  grant_lines : 0..1;
begin
  old_inflight := inflight;
  old_cap_used := cap_used;
  old_lines_ready := lines_ready;
  old_busy := port_busy();
  list_busy := busy_seen();
  old_restart := restart();
  if issue != NUM_CLASSES then
    new_entry := free_entry();
  end;
  fits := front_fits();
  load_valid := !returned.valid & port_list.fill > 0 & refill = 0 & fits;
  stalled := BUSY_WAIT & port_busy() & !port_drain() & age < PORT_WAIT;
  for c : class_t do
    hold[c] := held(c);
    stalled := stalled | hold[c];
  end;

  -- Scheduler grant
  kind := NoGrant;
  grant_lines := 0;
  if returned.valid then
    kind := GrantReturn;
    entry := returned.entry;
    grant_lines := 1;
  elsif pick != NUM_CLASSES then
    if defer_due(pick) then
      kind := GrantDefer;
    else
      kind := GrantHead;
      grant_lines := 1;
    end;
    entry := class_lists[pick].slots[0];
  end;

  -- Tracker: the link stage debits the cap, and the line is at the port from the next cycle
  link_debit := 0;
  if old_inflight.kind = GrantHead | old_inflight.kind = GrantReturn then
    link_debit := 1;
    assert cap_used < PORT_CAP "port cap overdrawn";
    cap_used := cap_used + 1;
    lines_ready := lines_ready + 1;
  end;
  if port_ready & old_lines_ready > 0 then
    lines_ready := lines_ready - 1;
    cap_used := cap_used - 1;
  end;

  -- The port room misses the line that the port takes in this cycle
  port_room := old_cap_used + link_debit;

  -- Load of the returned head from the list front, then the refill of the list head
  if refill > 0 then
    refill := (refill + 1) % 4;
  end;
  if load_valid then
    assert old_cap_used + link_debit + grant_lines + 1 <= PORT_CAP
           "returned head loaded over its port's cap";
    assert requests[port_list.slots[0]].place = InPort "request lost or duplicated";
    returned.valid := true;
    returned.entry := port_list.slots[0];
    requests[port_list.slots[0]].place := Returned;
    pop_front(port_list);
    if port_list.fill > 0 then
      refill := (kind = GrantHead | kind = GrantDefer) ? 1 : 2;
    end;
  end;

  -- Append of the deferral of the last cycle
  if append.valid then
    assert requests[append.entry].place = Deferring "request lost or duplicated";
    requests[append.entry].place := InPort;
    push_back(port_list, append.entry);
    undefine append;
    append.valid := false;
  end;

  -- Grant effects. The returned-head register is empty from the cycle after its grant.
  if kind = GrantReturn then
    assert requests[entry].place = Returned "request lost or duplicated";
    check_order(entry);
    release(entry);
    undefine returned;
    returned.valid := false;
  elsif kind = GrantHead then
    assert requests[entry].place = InClass "request lost or duplicated";
    check_order(entry);
    release(entry);
    pop_front(class_lists[pick]);
  elsif kind = GrantDefer then
    assert requests[entry].place = InClass "request lost or duplicated";
    requests[entry].place := Deferring;
    append.valid := true;
    append.entry := entry;
    pop_front(class_lists[pick]);
  end;
  undefine inflight;
  inflight.kind := kind;
  if kind != NoGrant then
    inflight.entry := entry;
  end;

  -- The master issues a read into a class list
  if issue != NUM_CLASSES then
    requests[new_entry].place := InClass;
    requests[new_entry].class := issue;
    requests[new_entry].id := issue_id;
    requests[new_entry].seq := issue_seq[issue_id];
    issue_seq[issue_id] := (issue_seq[issue_id] + 1) % SEQ_COUNT;
    push_back(class_lists[issue], new_entry);
  end;

  -- Stall age. Every class is due in every cycle, and the fall uses the take of the cycle
  -- before, as the tracker registers it.
  risen := age;
  if stalled then risen := risen + 1; end;
  assert risen <= PORT_WAIT + 2 "stall age out of range";
  if old_restart then
    age := 0;
  elsif took then
    age := risen > AGE_FALL ? risen - AGE_FALL : 0;
  else
    age := risen;
  end;
  was_busy := list_busy;
  took := port_ready & old_lines_ready > 0;

  -- A port that takes every line it has must never age to PORT_WAIT
  if old_lines_ready > 0 & !port_ready then lagging := true; end;
  if age = 0 then lagging := false; end;
  assert !CHECK_DRAINING | age < PORT_WAIT | lagging "draining port aged to PORT_WAIT";

  -- Drain flag of the next state. A list whose head is still on its way from the link RAM
  -- keeps its flag.
  if !port_busy() then
    drain := false;
  elsif port_list.fill = 0 then
    drain := true;
  elsif refill = 0 | (DRAIN_AT_LOAD & load_valid) then
    drain := fits;
  end;

  -- Drain bound while the port takes its lines
  if old_busy & port_ready & CHECK_DRAINING then
    assert drain_age + 1 < DRAIN_BOUND "port list drain bound";
    drain_age := drain_age + 1;
  else
    drain_age := 0;
  end;

  -- Drain bound while the port misses at most one cycle in three
  if old_busy & (port_ready | since_miss = 2) & CHECK_DRAINING then
    assert slow_age + 1 < SLOW_DRAIN_BOUND "port list slow drain bound";
    slow_age := slow_age + 1;
  else
    slow_age := 0;
  end;
  if !port_ready then
    since_miss := 0;
  elsif since_miss < 2 then
    since_miss := since_miss + 1;
  end;
end;
endruleset;

-- Every request is in exactly one place, and its place matches the lists
function copies(e : entry_t) : 0..HDR_CAP * (NUM_CLASSES + 1) + 2;
var n : 0..HDR_CAP * (NUM_CLASSES + 1) + 2;
begin
  n := 0;
  for c : class_t do
    for k : entry_t do
      if k < class_lists[c].fill & class_lists[c].slots[k] = e then n := n + 1; end;
    end;
  end;
  for k : entry_t do
    if k < port_list.fill & port_list.slots[k] = e then n := n + 1; end;
  end;
  if append.valid & append.entry = e then n := n + 1; end;
  if returned.valid & returned.entry = e then n := n + 1; end;
  return n;
end;

invariant "request lost or duplicated"
  forall e : entry_t do
    copies(e) = (requests[e].place = Free ? 0 : 1)
  end;

-- From every state, the port and its lists can drain
liveness "all requests granted and their lines taken"
  inflight.kind = NoGrant & cap_used = 0 & !append.valid & !returned.valid &
  port_list.fill = 0 &
  forall c : class_t do class_lists[c].fill = 0 end;
