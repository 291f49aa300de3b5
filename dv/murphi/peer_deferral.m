-- Tartu-LSL per-peer deferral and return, cycle by cycle, for the reads of one port to two peers

const
  NUM_CLASSES : 1;
  NUM_IDS : 2;
  NUM_PEERS : 2;
  -- The port's read header cap, so also the most requests the port has queued
  HDR_CAP : 2;
  -- A second port defers reads to limited peers. It never stalls, so its reads never go to its
  -- port list, and one of them at a time is modelled, in an entry of its own.
  OTHER_PORT : false;
  -- Cycles in a row with no limit and a port that takes every front, after which nothing may
  -- still be deferred. It is max(6, 2k) for each request that can be deferred, with k = 3
  -- lists.
  DRAIN_BOUND : 6 * (OTHER_PORT ? HDR_CAP + 1 : HDR_CAP);
  CHECK_DRAIN : true;
  -- A limited peer can become free again. Cleared, a peer stays limited for good, as one at
  -- rate 0 with a MIN_RATE of 0 does.
  LIMITS_CLEAR : true;
  -- Peers whose limit can change. At 1 peer 1 stays free, so no limit ever holds its list.
  -- Both peers and the class limit are left free only at one header, because at two the
  -- checker runs past five minutes.
  LIMITED_PEERS : 1;
  -- The limit of class 0 can change at any time. Without it the peer list fronts are never
  -- dropped for their class.
  CLASS_LIMITS : false;

  -- Corrections of the per-peer plan. The design has all of them set. The make rule also
  -- builds each one cleared and requires the named check to fail.
  -- Scheduler: its deferrals of the last two cycles count, not only the last one
  FORWARD_TWO : true;
  -- Request queue: the refill compares the tail RAM with the entry that left
  TAIL_COMPARE : true;
  -- Request queue: an append whose old tail has just left writes the head RAM instead. The
  -- window counts back from the append cycle, and 2 covers the pop and append cycles only.
  APPEND_LEAVING : true;
  LEAVE_WINDOW : 3;
  -- Request queue: the clear of a bit is stopped by a deferral of the same row appended in the
  -- return cycle or the next, and only by one of the same row
  CLEAR_BLOCK : true;
  BLOCK_SAME_ROW : true;
  -- Request queue: a staged front whose port list holds requests is moved behind them
  MOVE_BUSY_PORT : true;
  -- Watchdog: a class whose list front a limit holds becomes due at some point, and its held
  -- fronts then return past their limits until one of them is loaded
  FRONT_DUE : true;
  -- Scheduler: a head whose ID has nothing deferred passes a port list whose front waits for
  -- its peer. It sees the request queue's pass flag a cycle late, and its own deferrals of the
  -- last two cycles.
  PASS_FREE_IDS : true;
  -- Request queue: a port list front whose peer was free once while it was the front no longer
  -- waits for its peer
  CLAIM_FRONT : true;
  -- Request queue: a head whose peer is limited at its pop goes to a peer list, its ID's if
  -- that is one, else its own peer's, and the scheduler marks no port list busy for it
  PEER_FIRST : true;
  -- Request queue: the list of a stalling port returns its front whatever the front's peer. The
  -- port may count as stalling in any cycle.
  STALLING_GATE : true;

  -- Each ID has its own row. Cleared, IDs 0 and 1 share one bucket whose count and list decide
  -- rule 1 and the list a held head waits for, as first planned. The bits stay per ID and keep
  -- the youngest-entry clear.
  ID_ROWS : true;
  -- The two bit checks. Cleared, a wrong bit shows only through its effect on the grants.
  CHECK_BITS : true;

type
  -- Entry HDR_CAP is the other port's read
  entry_t : 0..HDR_CAP;
  count_t : 0..HDR_CAP+1;
  class_t : 0..NUM_CLASSES-1;
  id_t : 0..NUM_IDS-1;
  peer_t : 0..NUM_PEERS-1;
  -- List 0 is the port list, and list 1 + p the list of peer p
  list_t : 0..NUM_PEERS;
  age_t : 0..DRAIN_BOUND;

  -- A pick of NUM_CLASSES + c defers class c's held head for its port, 2 * NUM_CLASSES is no
  -- grant, and 2 * NUM_CLASSES + 1 + p defers the other port's read to peer p.
  pick_t : 0..2*NUM_CLASSES+NUM_PEERS;

  place_t : enum { Free, InClass, Popping, Appending, OnList, Returned };
  kind_t : enum { NoGrant, GrantHead, GrantDefer, GrantDeferPort, GrantReturn, GrantDeferOther };

  request_t : record
    place : place_t;
    list : list_t;
    class : class_t;
    id : id_t;
    peer : peer_t;
  end;

  queue_t : record
    fill : count_t;
    slots : array [entry_t] of entry_t;
  end;

  holder_t : record
    valid : boolean;
    entry : entry_t;
  end;

  append_t : record
    valid : boolean;
    entry : entry_t;
    list : list_t;
    old_tail : entry_t;
    was_empty : boolean;
  end;

  -- 1: waits for a cycle without a class pop, 2: link RAM read done, 3: link word
  -- registered, waits for the head RAM write port
  refill_t : record
    state : 0..3;
    left : entry_t;
    next : entry_t;
  end;

  leave_t : record
    valid : boolean;
    peer : peer_t;
    entry : entry_t;
  end;

  history_t : record
    kind : kind_t;
    id : id_t;
    to_peer : boolean;
  end;

  -- Returned grant of cycle r, compared with its row's youngest entry in r + 1
  compare_t : record
    valid : boolean;
    id : id_t;
    entry : entry_t;
    word : entry_t;
    deferred : boolean;
  end;

var
  -- Request queue
  requests : array [entry_t] of request_t;
  class_lists : array [class_t] of queue_t;
  -- Every deferral list in order. The port list keeps its order in flip-flops, and the model
  -- uses this queue for it directly. For the peer lists it is the checker's reference.
  lists : array [list_t] of queue_t;
  popping : holder_t;
  popping_port : boolean;
  append : append_t;
  enqueue_open : boolean;
  port_refill : 0..2;

  -- Peer list storage
  nonempty : array [peer_t] of boolean;
  ready : array [peer_t] of boolean;
  head_ram : array [peer_t] of entry_t;
  tail_ram : array [peer_t] of entry_t;
  link : array [entry_t] of entry_t;
  refill : array [peer_t] of refill_t;
  left_last : leave_t;
  left_before : leave_t;
  left_earlier : leave_t;

  -- Staging and loads
  picking : boolean;
  pick_peer : peer_t;
  staged : holder_t;
  staged_peer : peer_t;
  pointer : list_t;
  returned : holder_t;
  -- The port list front has claimed its peer, and the pass flag as the scheduler sees it
  claimed : boolean;
  pass_seen : boolean;
  stalling : boolean;

  -- Per-ID rows. The youngest entries are in a RAM without reset.
  id_bit : array [id_t] of boolean;
  id_list : array [id_t] of list_t;
  id_youngest : array [id_t] of entry_t;
  compare : compare_t;
  -- Bucket of the first plan, used only with ID_ROWS cleared
  bucket_count : count_t;
  bucket_list : list_t;

  -- Scheduler: its grants of the last cycle and the one before
  last : history_t;
  before : history_t;

  -- Limits and the port, changed by the environment rules between cycles
  peer_limited : array [peer_t] of boolean;
  limited_seen : array [peer_t] of boolean;
  class_limited : array [class_t] of boolean;
  port_ok : boolean;
  due : array [class_t] of boolean;

  -- Checker state
  -- Entry e was issued before entry f of the same ID, and both are still queued
  older : array [entry_t] of array [entry_t] of boolean;
  -- The ID has had a request deferred since its row last had nothing deferred, the cycle of
  -- the compare included
  id_owes : array [id_t] of boolean;
  -- The ID went onto a list chosen by another ID while it had nothing deferred of its own
  id_adopted : array [id_t] of boolean;
  drain_age : age_t;

function peer_list(p : peer_t) : list_t;
begin
  return p + 1;
end;

function deferred_place(e : entry_t) : boolean;
begin
  return requests[e].place = Popping | requests[e].place = Appending |
         requests[e].place = OnList | requests[e].place = Returned;
end;

function deferral(k : kind_t) : boolean;
begin
  return k = GrantDefer | k = GrantDeferPort | k = GrantDeferOther;
end;

function local(e : entry_t) : boolean;
begin
  return e < HDR_CAP;
end;

-- On a list, staged or in the returned-head register
function queued_id(i : id_t) : boolean;
begin
  return exists e : entry_t do
    local(e) & (requests[e].place = OnList | requests[e].place = Returned) & requests[e].id = i
  end;
end;

function deferred_id(i : id_t) : boolean;
begin
  return exists e : entry_t do local(e) & deferred_place(e) & requests[e].id = i end;
end;

-- Request queue flags. The scheduler sees them registered, so with the peer limits of the
-- cycle before (seen), and the request queue's own steps use the limits of the cycle.

function limited(p : peer_t; seen : boolean) : boolean;
begin
  return seen ? limited_seen[p] : peer_limited[p];
end;

function port_busy() : boolean;
begin
  return lists[0].fill > 0 | (returned.valid & local(returned.entry)) |
         (staged.valid & local(staged.entry));
end;

-- A port list front goes once its port can take it, whatever its class's limits, and while
-- its peer is limited only once its class is due
function port_front_free(seen : boolean) : boolean;
var e : entry_t;
begin
  e := lists[0].slots[0];
  return !limited(requests[e].peer, seen) | due[requests[e].class] | (CLAIM_FRONT & claimed) |
         (STALLING_GATE & stalling);
end;

-- The port list's front waits for its peer alone, and the returned-head register holds nothing
-- of the port
function pass_now() : boolean;
begin
  return PASS_FREE_IDS & lists[0].fill > 0 & port_refill = 0 & !port_front_free(false) &
         !(returned.valid & local(returned.entry));
end;

function port_drain() : boolean;
begin
  if lists[0].fill = 0 then
    return port_busy();
  end;
  return port_ok & port_front_free(true);
end;

-- A head whose ID's requests are on its port list follows the port rules, so for the ID rule
-- the port list always drains
function list_drains(l : list_t; seen : boolean) : boolean;
begin
  if l = 0 | !nonempty[l - 1] then
    return true;
  end;
  if lists[l].fill > 0 & due[requests[lists[l].slots[0]].class] then
    return true;
  end;
  if limited(l - 1, seen) then
    return false;
  end;
  return lists[l].fill = 0 | !class_limited[requests[lists[l].slots[0]].class];
end;

function held_list(i : id_t) : list_t;
begin
  return ID_ROWS ? id_list[i] : bucket_list;
end;

function id_waits(i : id_t) : boolean;
begin
  return id_bit[i] & list_drains(held_list(i), true);
end;

-- The ID was placed on another ID's list and is held there by a limited peer that none of
-- its own requests goes to
function pinned(i : id_t) : boolean;
var l : list_t;
begin
  if !id_adopted[i] | !id_bit[i] then
    return false;
  end;
  l := held_list(i);
  return l > 0 & limited_seen[l - 1] &
         !exists e : entry_t do
           local(e) & deferred_place(e) & requests[e].id = i & requests[e].peer = l - 1
         end;
end;

-- Scheduler view of a class head

function forwarded(h : history_t; i : id_t) : boolean;
begin
  return (h.kind = GrantDefer | h.kind = GrantDeferPort) & h.id = i;
end;

function id_forwarded(i : id_t) : boolean;
begin
  return forwarded(last, i) | (FORWARD_TWO & forwarded(before, i));
end;

function busy_seen() : boolean;
begin
  return port_busy() | (last.kind = GrantDeferPort & !last.to_peer) |
         (FORWARD_TWO & before.kind = GrantDeferPort & !before.to_peer);
end;

function head_of(c : class_t) : entry_t;
begin
  return class_lists[c].slots[0];
end;

function head_passes(c : class_t) : boolean;
var i : id_t;
begin
  i := requests[head_of(c)].id;
  return pass_seen & !id_bit[i] & !id_forwarded(i);
end;

function head_waits(c : class_t) : boolean;
var i : id_t;
begin
  i := requests[head_of(c)].id;
  return id_waits(i) & !id_forwarded(i);
end;

function defer_due(c : class_t) : boolean;
var i : id_t;
begin
  i := requests[head_of(c)].id;
  return (id_bit[i] & !id_waits(i)) | id_forwarded(i) |
         limited_seen[requests[head_of(c)].peer];
end;

-- A refill waiting for a cycle without a class pop holds off class grants
function refill_request() : boolean;
begin
  return port_refill = 1 | exists p : peer_t do refill[p].state = 1 end;
end;

function pick_kind(pick : pick_t) : kind_t;
var c : class_t;
begin
  if pick >= 2 * NUM_CLASSES then return NoGrant; end;
  c := pick % NUM_CLASSES;
  if class_lists[c].fill = 0 | refill_request() then return NoGrant; end;
  -- A head of a busy port list waits, and is deferred for its port only by the pick that stands
  -- for PORT_WAIT, never while the list drains
  if busy_seen() & !head_passes(c) then
    if pick >= NUM_CLASSES & !(port_busy() & port_drain()) then return GrantDeferPort; end;
    return NoGrant;
  end;
  if head_waits(c) then return NoGrant; end;
  if defer_due(c) then return GrantDefer; end;
  if pick >= NUM_CLASSES then
    return port_ok ? NoGrant : GrantDeferPort;
  end;
  return port_ok ? GrantHead : NoGrant;
end;

-- Grant levels: the returned head, then a deferral that is due, then a class head that can go.
-- A held head may be deferred for its port in any cycle, which stands for PORT_WAIT.
function other_ok(pick : pick_t) : boolean;
begin
  return OTHER_PORT & pick > 2 * NUM_CLASSES & !refill_request() &
         requests[HDR_CAP].place = Free & limited_seen[pick - 2 * NUM_CLASSES - 1];
end;

function pick_ok(pick : pick_t) : boolean;
var k : kind_t;
begin
  if returned.valid then
    return pick = 2 * NUM_CLASSES;
  end;
  if pick > 2 * NUM_CLASSES then
    return other_ok(pick);
  end;
  k := pick_kind(pick);
  if exists q : pick_t do
       q < NUM_CLASSES & (pick_kind(q) = GrantDeferPort | pick_kind(q) = GrantDefer) end then
    return pick < NUM_CLASSES & (k = GrantDeferPort | k = GrantDefer);
  end;
  if exists q : pick_t do q < NUM_CLASSES & pick_kind(q) = GrantHead end then
    return pick < NUM_CLASSES & k = GrantHead;
  end;
  return pick = 2 * NUM_CLASSES | k = GrantDeferPort;
end;

function left(h : leave_t; p : peer_t; e : entry_t) : boolean;
begin
  return h.valid & h.peer = p & h.entry = e;
end;

function free_entry() : count_t;
begin
  for e : entry_t do
    if local(e) & requests[e].place = Free then return e; end;
  end;
  return HDR_CAP;
end;

-- The ingress keeps every queued request of one ID in one class
function class_allowed(c : class_t; i : id_t) : boolean;
begin
  return forall e : entry_t do
    local(e) & requests[e].place != Free & requests[e].id = i -> requests[e].class = c
  end;
end;

procedure check_order(e : entry_t);
begin
  assert !exists f : entry_t do older[f][e] end "ID order broken";
end;

-- A freed entry keeps its link word, because a refill may still read it. A word that nothing
-- will read again is set to point at its own entry, and so is the word of a new tail, which
-- is stale in the hardware. A refill that reads such a word returns the entry that left.
procedure release(e : entry_t);
begin
  undefine requests[e];
  requests[e].place := Free;
  for f : entry_t do
    older[e][f] := false;
    older[f][e] := false;
  end;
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

-- A front leaves a list, found where the list's order says it is
procedure take_front(l : list_t; e : entry_t);
begin
  assert lists[l].fill > 0 & lists[l].slots[0] = e & requests[e].place = OnList &
         requests[e].list = l "list front is not its oldest entry";
  pop_front(lists[l]);
end;

procedure leave_peer(p : peer_t; e : entry_t);
begin
  take_front(peer_list(p), e);
  ready[p] := false;
  undefine head_ram[p];
  refill[p].state := 1;
  refill[p].left := e;
  undefine refill[p].next;
  left_last.valid := true;
  left_last.peer := p;
  left_last.entry := e;
end;

startstate "reset"
begin
  -- Every link word starts out pointing at its own entry, so a refill that reads a word
  -- never written returns the entry that left
  for e : entry_t do
    release(e);
    link[e] := e;
  end;
  for c : class_t do
    undefine class_lists[c];
    class_lists[c].fill := 0;
    class_limited[c] := false;
    due[c] := false;
  end;
  for l : list_t do
    undefine lists[l];
    lists[l].fill := 0;
  end;
  undefine popping;
  popping.valid := false;
  popping_port := false;
  undefine append;
  append.valid := false;
  enqueue_open := true;
  port_refill := 0;
  for p : peer_t do
    nonempty[p] := false;
    ready[p] := false;
    undefine head_ram[p];
    undefine tail_ram[p];
    undefine refill[p];
    refill[p].state := 0;
    peer_limited[p] := false;
    limited_seen[p] := false;
  end;
  undefine left_last;
  left_last.valid := false;
  undefine left_before;
  left_before.valid := false;
  undefine left_earlier;
  left_earlier.valid := false;
  picking := false;
  undefine pick_peer;
  undefine staged;
  staged.valid := false;
  undefine staged_peer;
  pointer := 0;
  undefine returned;
  returned.valid := false;
  claimed := false;
  pass_seen := false;
  stalling := false;
  for i : id_t do
    id_bit[i] := false;
    undefine id_list[i];
    undefine id_youngest[i];
    id_owes[i] := false;
    id_adopted[i] := false;
  end;
  undefine compare;
  compare.valid := false;
  bucket_count := 0;
  undefine bucket_list;
  undefine last;
  last.kind := NoGrant;
  last.to_peer := false;
  undefine before;
  before.kind := NoGrant;
  before.to_peer := false;
  port_ok := true;
  drain_age := 0;
end;

-- Limits and the port can change before any cycle
ruleset p : peer_t do
rule "peer limit changes"
  p < LIMITED_PEERS & (LIMITS_CLEAR | !peer_limited[p])
==>
begin
  peer_limited[p] := !peer_limited[p];
end;
endruleset;

ruleset c : class_t do
rule "class limit changes"
  CLASS_LIMITS & c = 0
==>
begin
  class_limited[c] := !class_limited[c];
end;
endruleset;

rule "port changes"
  true
==>
begin
  port_ok := !port_ok;
end;

rule "port stalling changes"
  STALLING_GATE
==>
begin
  stalling := !stalling;
end;

-- The watchdog threshold of a class passes while a limit holds a list front of it
ruleset c : class_t do
rule "front due"
  FRONT_DUE & !due[c] &
  exists l : list_t do
    lists[l].fill > 0 & requests[lists[l].slots[0]].class = c &
    (l = 0 ? peer_limited[requests[lists[0].slots[0]].peer] & !(CLAIM_FRONT & claimed) :
             peer_limited[l - 1] | class_limited[c])
  end
==>
begin
  due[c] := true;
end;
endruleset;

-- The master's read of a cycle is issued after the cycle's other steps, into a free header,
-- when the cycle left the link RAM's append slot free
ruleset issue : class_t; issue_id : id_t; issue_peer : peer_t do
rule "issue"
  enqueue_open & free_entry() < HDR_CAP & class_allowed(issue, issue_id)
==>
var
  new_entry : entry_t;
begin
  new_entry := free_entry();
  requests[new_entry].place := InClass;
  requests[new_entry].class := issue;
  requests[new_entry].id := issue_id;
  requests[new_entry].peer := issue_peer;
  for e : entry_t do
    if local(e) & requests[e].place != Free & e != new_entry & requests[e].id = issue_id then
      older[e][new_entry] := true;
    end;
  end;
  push_back(class_lists[issue], new_entry);
  enqueue_open := false;
end;
endruleset;

ruleset pick : pick_t do
rule "cycle"
  pick_ok(pick)
==>
var
  kind : kind_t;
  entry : entry_t;
  class : class_t;
  class_pop : boolean;
  calm : boolean;
  old_link : array [entry_t] of entry_t;
  head_written : boolean;
  link_read : boolean;
  move : boolean;
  load : list_t;
  load_valid : boolean;
  candidate : array [list_t] of boolean;
  staged_list : list_t;
  found : boolean;
  target : list_t;
  tail : entry_t;
  append_slot : boolean;
  word : entry_t;
  deferred_now : array [id_t] of boolean;
  popped : id_t;
  blocked : boolean;
  anything_deferred : boolean;
  pass_next : boolean;
  front : entry_t;
begin
  -- Cycle state seen by every step
  class_pop := deferral(last.kind) | last.kind = GrantHead;
  pass_next := pass_now();
  calm := port_ok & forall p : peer_t do !peer_limited[p] & !limited_seen[p] end &
          forall c : class_t do !class_limited[c] end;
  for e : entry_t do old_link[e] := link[e]; end;
  for i : id_t do deferred_now[i] := false; end;

  -- Row read of a returned grant, before this cycle's append writes it
  if returned.valid & local(returned.entry) then
    assert !isundefined(id_youngest[requests[returned.entry].id])
           "compared youngest entry unknown";
    word := id_youngest[requests[returned.entry].id];
  end;
  head_written := false;
  link_read := class_pop;
  left_earlier := left_before;
  left_before := left_last;
  undefine left_last;
  left_last.valid := false;

  -- Scheduler grant
  kind := NoGrant;
  if returned.valid then
    kind := GrantReturn;
    entry := returned.entry;
  elsif pick < 2 * NUM_CLASSES then
    class := pick % NUM_CLASSES;
    kind := pick_kind(pick);
    if kind != NoGrant then
      entry := head_of(class);
    end;
  elsif pick > 2 * NUM_CLASSES then
    kind := GrantDeferOther;
    entry := HDR_CAP;
    requests[HDR_CAP].place := InClass;
    requests[HDR_CAP].class := 0;
    requests[HDR_CAP].id := 0;
    requests[HDR_CAP].peer := pick - 2 * NUM_CLASSES - 1;
  end;

  -- Staged front: drop, move or offer for the load
  move := false;
  for l : list_t do candidate[l] := false; end;
  if staged.valid then
    staged_list := peer_list(staged_peer);
    if peer_limited[staged_peer] & !due[requests[staged.entry].class] then
      undefine staged;
      staged.valid := false;
      undefine staged_peer;
    elsif local(staged.entry) & ((MOVE_BUSY_PORT & lists[0].fill > 0) | !port_ok) then
      move := !append.valid;
    elsif class_limited[requests[staged.entry].class] & !due[requests[staged.entry].class] then
      undefine staged;
      staged.valid := false;
      undefine staged_peer;
    else
      candidate[staged_list] := true;
    end;
  end;

  -- Port list front
  if lists[0].fill > 0 & port_refill = 0 & port_ok & port_front_free(false) & !pass_seen then
    candidate[0] := true;
  end;

  -- Load round robin from the pointer
  load_valid := false;
  if !returned.valid then
    for k : list_t do
      if !load_valid & candidate[(pointer + k) % (NUM_PEERS + 1)] then
        load_valid := true;
        load := (pointer + k) % (NUM_PEERS + 1);
      end;
    end;
  end;
  if load_valid then
    pointer := (load + 1) % (NUM_PEERS + 1);
    returned.valid := true;
    if load = 0 then
      claimed := false;
      returned.entry := lists[0].slots[0];
      if peer_limited[requests[lists[0].slots[0]].peer] then
        due[requests[lists[0].slots[0]].class] := false;
      end;
      take_front(0, lists[0].slots[0]);
      if lists[0].fill > 0 then port_refill := 1; end;
    else
      returned.entry := staged.entry;
      if peer_limited[staged_peer] | class_limited[requests[staged.entry].class] then
        due[requests[staged.entry].class] := false;
      end;
      leave_peer(staged_peer, staged.entry);
      undefine staged;
      staged.valid := false;
      undefine staged_peer;
    end;
    requests[returned.entry].place := Returned;
    undefine requests[returned.entry].list;
  end;

  -- Move to the port list, in the append slot
  if move then
    leave_peer(staged_peer, staged.entry);
    push_back(lists[0], staged.entry);
    requests[staged.entry].list := 0;
    undefine staged;
    staged.valid := false;
    undefine staged_peer;
  end;

  -- Append of the deferral popped in the last cycle
  append_slot := move | append.valid;
  if append.valid then
    assert requests[append.entry].place = Appending "request lost or duplicated";
    requests[append.entry].place := OnList;
    push_back(lists[append.list], append.entry);
    if local(append.entry) then
      id_bit[requests[append.entry].id] := true;
      id_list[requests[append.entry].id] := append.list;
      id_youngest[requests[append.entry].id] := append.entry;
      deferred_now[requests[append.entry].id] := true;
    end;
    if append.list > 0 then
      if append.was_empty |
         (APPEND_LEAVING &
          (left(left_last, append.list - 1, append.old_tail) |
           left(left_before, append.list - 1, append.old_tail) |
           (LEAVE_WINDOW > 2 & left(left_earlier, append.list - 1, append.old_tail)))) then
        head_ram[append.list - 1] := append.entry;
        ready[append.list - 1] := true;
        head_written := true;
        if refill[append.list - 1].state > 0 then
          link[refill[append.list - 1].left] := refill[append.list - 1].left;
        end;
        undefine refill[append.list - 1];
        refill[append.list - 1].state := 0;
      else
        link[append.old_tail] := append.entry;
      end;
      link[append.entry] := append.entry;
      nonempty[append.list - 1] := true;
      tail_ram[append.list - 1] := append.entry;
    end;
  end;

  -- Pop of the deferral granted in the last cycle: choose its list and read the tail. Rule 1
  -- sees the append of this cycle but not the clear.
  undefine append;
  append.valid := false;
  if popping.valid then
    popped := requests[popping.entry].id;
    if !local(popping.entry) then
      target := peer_list(requests[popping.entry].peer);
    elsif ID_ROWS & id_bit[popped] &
          !(PEER_FIRST & id_list[popped] = 0 & peer_limited[requests[popping.entry].peer]) then
      target := id_list[popped];
    elsif !ID_ROWS & bucket_count > 0 then
      target := bucket_list;
    elsif (lists[0].fill > 0 | popping_port) &
          !(PEER_FIRST & peer_limited[requests[popping.entry].peer]) then
      target := 0;
    else
      target := peer_list(requests[popping.entry].peer);
    end;
    if local(popping.entry) & !ID_ROWS then
      bucket_count := bucket_count + 1;
      bucket_list := target;
    end;
    if local(popping.entry) & !queued_id(popped) & target > 0 &
       target != peer_list(requests[popping.entry].peer) then
      id_adopted[popped] := true;
    end;
    requests[popping.entry].place := Appending;
    requests[popping.entry].list := target;
    append.valid := true;
    append.entry := popping.entry;
    append.list := target;
    if target > 0 then
      append.was_empty := !nonempty[target - 1];
      if nonempty[target - 1] then
        append.old_tail := tail_ram[target - 1];
      end;
    end;
  end;
  undefine popping;
  popping.valid := false;
  popping_port := false;

  -- Bit clear, one cycle after the returned grant
  if compare.valid then
    if BLOCK_SAME_ROW then
      blocked := compare.deferred | deferred_now[compare.id];
    else
      blocked := compare.deferred | exists i : id_t do deferred_now[i] end;
    end;
    if compare.word = compare.entry & !(CLEAR_BLOCK & blocked) then
      id_bit[compare.id] := false;
      -- Stale row words are dropped to keep the state space small. The row read at a
      -- returned grant fails if it ever finds one.
      if !deferred_id(compare.id) then
        undefine id_list[compare.id];
        undefine id_youngest[compare.id];
      end;
    end;
  end;
  undefine compare;
  compare.valid := false;

  -- Refills: one link RAM read in a cycle without a class pop, from the cycle after the load or
  -- move, the port list first
  if port_refill = 2 then
    port_refill := 0;
  elsif port_refill = 1 & !link_read & !(load_valid & load = 0) then
    port_refill := 2;
    link_read := true;
  end;
  for p : peer_t do
    if refill[p].state = 3 & !head_written then
      assert lists[peer_list(p)].fill > 0 & refill[p].next = lists[peer_list(p)].slots[0]
             "list front is not its oldest entry";
      head_ram[p] := refill[p].next;
      ready[p] := true;
      head_written := true;
      undefine refill[p];
      refill[p].state := 0;
    elsif refill[p].state = 2 then
      refill[p].state := 3;
    elsif refill[p].state = 1 & !link_read & !(left_last.valid & left_last.peer = p) then
      link_read := true;
      -- The tail RAM is read in this cycle, with this cycle's append forwarded
      tail := tail_ram[p];
      link[refill[p].left] := refill[p].left;
      if TAIL_COMPARE & tail = refill[p].left then
        assert lists[peer_list(p)].fill = 0 "peer list emptied with requests on it";
        nonempty[p] := false;
        ready[p] := false;
        undefine head_ram[p];
        undefine tail_ram[p];
        undefine refill[p];
        refill[p].state := 0;
      else
        refill[p].state := 2;
        refill[p].next := old_link[refill[p].left];
      end;
    end;
  end;

  -- Picker: reads the head RAM of the next ready list that drains, in the cycle the staged
  -- front leaves, and stages it in the next cycle
  if picking then
    assert ready[pick_peer] "staged list not ready";
    staged.valid := true;
    staged.entry := head_ram[pick_peer];
    staged_peer := pick_peer;
    assert requests[staged.entry].place = OnList &
           requests[staged.entry].list = peer_list(pick_peer) &
           lists[peer_list(pick_peer)].fill > 0 &
           lists[peer_list(pick_peer)].slots[0] = staged.entry
           "list front is not its oldest entry";
    picking := false;
    undefine pick_peer;
  elsif !staged.valid then
    found := false;
    for k : peer_t do
      if !found & ready[(pointer + k) % NUM_PEERS] &
         list_drains(peer_list((pointer + k) % NUM_PEERS), false) then
        found := true;
        pick_peer := (pointer + k) % NUM_PEERS;
        picking := true;
      end;
    end;
  end;

  -- Grant effects. The returned-head register is empty from the cycle after its grant.
  if kind = GrantReturn then
    assert requests[entry].place = Returned "request lost or duplicated";
    if local(entry) then
      check_order(entry);
      compare.valid := true;
      compare.id := requests[entry].id;
      compare.entry := entry;
      compare.word := word;
      if BLOCK_SAME_ROW then
        compare.deferred := deferred_now[requests[entry].id];
      else
        compare.deferred := exists i : id_t do deferred_now[i] end;
      end;
      if !ID_ROWS then
        bucket_count := bucket_count - 1;
      end;
    end;
    release(entry);
    undefine returned;
    returned.valid := false;
  elsif kind = GrantHead then
    assert requests[entry].place = InClass "request lost or duplicated";
    assert !exists e : entry_t do
             local(e) & deferred_place(e) & requests[e].id = requests[entry].id end
           "head granted past its ID's deferred requests";
    check_order(entry);
    release(entry);
    pop_front(class_lists[class]);
  elsif deferral(kind) then
    assert requests[entry].place = InClass "request lost or duplicated";
    requests[entry].place := Popping;
    popping.valid := true;
    popping.entry := entry;
    popping_port := kind = GrantDeferPort;
    if local(entry) then
      assert kind = GrantDeferPort | id_owes[requests[entry].id] |
             limited_seen[requests[entry].peer] "head of a free ID deferred";
      assert kind = GrantDeferPort | limited_seen[requests[entry].peer] |
             !pinned(requests[entry].id) "ID held behind another ID's list";
      id_owes[requests[entry].id] := true;
      pop_front(class_lists[class]);
    end;
  end;
  -- Later cycles tell apart only the deferrals of the scheduler and the class pops, so a
  -- returned grant is kept as no grant, and an older grant only if it was a deferral
  if last.kind = GrantDefer | last.kind = GrantDeferPort then
    before := last;
  else
    undefine before;
    before.kind := NoGrant;
    before.to_peer := false;
  end;
  undefine last;
  last.kind := kind = GrantReturn ? NoGrant : kind;
  last.to_peer := false;
  if kind = GrantDefer | kind = GrantDeferPort then
    last.id := requests[entry].id;
    last.to_peer := PEER_FIRST & limited_seen[requests[entry].peer];
  end;

  enqueue_open := !append_slot;
  -- The claim is set from the front's live peer limit, and a front loaded now leaves it clear
  if CLAIM_FRONT & lists[0].fill > 0 & port_refill = 0 & !(load_valid & load = 0) then
    front := lists[0].slots[0];
    if !peer_limited[requests[front].peer] | due[requests[front].class] then
      claimed := true;
    end;
  end;
  pass_seen := pass_next;
  for p : peer_t do
    limited_seen[p] := peer_limited[p];
  end;

  -- An ID owes its row until the row has nothing deferred and its compare is done
  for i : id_t do
    if !deferred_id(i) & !(compare.valid & compare.id = i) then
      id_owes[i] := false;
      id_adopted[i] := false;
    end;
  end;

  -- Drain bound while nothing is limited and the port takes every front
  anything_deferred := exists e : entry_t do deferred_place(e) end;
  if CHECK_DRAIN & calm & anything_deferred then
    assert drain_age + 1 < DRAIN_BOUND "deferral lists drain bound";
    drain_age := drain_age + 1;
  else
    drain_age := 0;
  end;
end;
endruleset;

-- Every request is in exactly one place, and its place matches the lists
function copies(e : entry_t) : 0..(HDR_CAP + 1) * (NUM_CLASSES + NUM_PEERS + 1) + 3;
var n : 0..(HDR_CAP + 1) * (NUM_CLASSES + NUM_PEERS + 1) + 3;
begin
  n := 0;
  for c : class_t do
    for k : entry_t do
      if k < class_lists[c].fill & class_lists[c].slots[k] = e then n := n + 1; end;
    end;
  end;
  for l : list_t do
    for k : entry_t do
      if k < lists[l].fill & lists[l].slots[k] = e then n := n + 1; end;
    end;
  end;
  if popping.valid & popping.entry = e then n := n + 1; end;
  if append.valid & append.entry = e then n := n + 1; end;
  if returned.valid & returned.entry = e then n := n + 1; end;
  return n;
end;

invariant "request lost or duplicated"
  forall e : entry_t do
    copies(e) = (requests[e].place = Free ? 0 : 1)
  end;

-- From every state, the lists and the returned-head register can drain
liveness "all requests granted"
  !popping.valid & !append.valid & !returned.valid &
  forall l : list_t do lists[l].fill = 0 end &
  forall c : class_t do class_lists[c].fill = 0 end;

-- A bit is set while its ID has a request past its append, and for one cycle after the last
-- one is granted
invariant "bit clear with a request deferred"
  !CHECK_BITS | forall e : entry_t do
    local(e) & (requests[e].place = OnList | requests[e].place = Returned) -> id_bit[requests[e].id]
  end;

invariant "bit set with nothing deferred"
  !CHECK_BITS | forall i : id_t do
    id_bit[i] -> queued_id(i) | (compare.valid & compare.id = i)
  end;
