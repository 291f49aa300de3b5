-- Tartu-LSL grant pipeline, cycle by cycle: two read lists of one port, the scheduler's grant
-- from registered head status, and the tracker's tag chains and response homes

const
  NUM_LISTS : 2;
  NUM_TAGS : 3;
  NUM_IDS : 2;
  STREAM_LINES : 1;
  SHARED_LINES : 1;
  RELEASE_DEPTH : 1;
  SEQ_COUNT : 4;
  -- Fit flags for a debit in flight of 0 or 1 line, because every read here has one line
  WINDOW : 2;
  -- Start orders: an ID for the head and for the entry behind it, in each list
  START_ORDERS : NUM_IDS * NUM_IDS * NUM_IDS * NUM_IDS;

  -- Forwarding switches. The design has all of them set. The make rule also builds each one
  -- cleared and requires the named check to fail.
  -- Tracker: the link stage forwarded into the status it registers
  FORWARD_GRANT : true;
  FORWARD_RETIRE : true;
  FORWARD_DEBIT : true;
  -- The flags registered for a granted list are those of the head behind it
  SELECT_POPPED : true;
  -- Scheduler: its own grant of the previous cycle taken off the registered status
  INFLIGHT_TAGS : true;
  INFLIGHT_STREAM : true;
  INFLIGHT_SHARED : true;
  INFLIGHT_ID : true;

type
  list_t : 0..NUM_LISTS-1;
  tag_t : 0..NUM_TAGS-1;
  id_t : 0..NUM_IDS-1;
  seq_t : 0..SEQ_COUNT-1;
  extra_t : 0..WINDOW-1;
  tag_count_t : 0..NUM_TAGS;
  stream_count_t : 0..STREAM_LINES;
  shared_count_t : 0..SHARED_LINES;
  release_count_t : 0..RELEASE_DEPTH;

  -- Grant choice NUM_LISTS and arrival choice NUM_TAGS mean none
  grant_choice_t : 0..NUM_LISTS;
  arrival_choice_t : 0..NUM_TAGS;

  -- Lists never run dry. The entry behind the head is fixed a cycle before it can show.
  list_entry_t : record
    head : id_t;
    next : id_t;
  end;

  -- Head status as the tracker registers it
  status_t : record
    idle : boolean;
    stream_fit : array [extra_t] of boolean;
    shared_fit : array [extra_t] of boolean;
  end;

  inflight_t : record
    valid : boolean;
    id : id_t;
    stream : boolean;
  end;

  link_stage_t : record
    valid : boolean;
    id : id_t;
    stream : boolean;
    seq : seq_t;
  end;

  send_stage_t : record
    valid : boolean;
    tag : tag_t;
  end;

  tag_entry_t : record
    alloc : boolean;
    sent : boolean;
    arrived : boolean;
    done : boolean;
    released : boolean;
    head : boolean;
    has_next : boolean;
    next : tag_t;
    id : id_t;
    stream : boolean;
    seq : seq_t;
  end;

  id_entry_t : record
    busy : boolean;
    tail : tag_t;
  end;

  retire_t : record
    valid : boolean;
    tag : tag_t;
  end;

var
  -- Request queue and scheduler
  lists : array [list_t] of list_entry_t;
  status : array [list_t] of status_t;
  tags_one : boolean;
  tags_two : boolean;
  inflight : inflight_t;

  -- Grant pipeline
  link_stage : link_stage_t;
  send_stage : send_stage_t;

  -- Tables
  tags : array [tag_t] of tag_entry_t;
  ids : array [id_t] of id_entry_t;
  free_count : tag_count_t;
  free_list : array [tag_t] of tag_t;
  free_fill : tag_count_t;

  -- Response homes
  stream_room : stream_count_t;
  shared_room : shared_count_t;
  stream_fifo : array [stream_count_t] of tag_t;
  stream_fill : stream_count_t;
  release_fifo : array [release_count_t] of tag_t;
  release_fill : release_count_t;

  retire_pending : retire_t;

  -- Checker state
  grant_seq : array [id_t] of seq_t;
  deliver_seq : array [id_t] of seq_t;
  delivered : array [tag_t] of boolean;

-- Tracker: status of a head of ID i for the next cycle, from the state at the clock edge. Room
-- is debited in the link stage, so the debit still there is taken off first.
function pending_stream() : stream_count_t;
begin
  if FORWARD_DEBIT & link_stage.valid & link_stage.stream then
    return 1;
  end;
  return 0;
end;

function pending_shared() : shared_count_t;
begin
  if FORWARD_DEBIT & link_stage.valid & !link_stage.stream then
    return 1;
  end;
  return 0;
end;

function head_status(i : id_t) : status_t;
var s : status_t;
begin
  s.idle := !ids[i].busy & !(FORWARD_GRANT & link_stage.valid & link_stage.id = i);
  for e : extra_t do
    s.stream_fit[e] := stream_room >= pending_stream() + 1 + e;
    s.shared_fit[e] := shared_room >= pending_shared() + 1 + e;
  end;
  return s;
end;

-- Scheduler: registered status less its own grant of the previous cycle
function tag_ok() : boolean;
begin
  if INFLIGHT_TAGS & inflight.valid then
    return tags_two;
  end;
  return tags_one;
end;

function stream_ok(l : list_t) : boolean;
var e : extra_t;
begin
  e := 0;
  if INFLIGHT_STREAM & inflight.valid & inflight.stream then
    e := 1;
  end;
  if INFLIGHT_ID & inflight.valid & inflight.id = lists[l].head then
    return false;
  end;
  return status[l].idle & status[l].stream_fit[e];
end;

function shared_ok(l : list_t) : boolean;
var e : extra_t;
begin
  e := 0;
  if INFLIGHT_SHARED & inflight.valid & !inflight.stream then
    e := 1;
  end;
  return status[l].shared_fit[e];
end;

function eligible(l : list_t) : boolean;
begin
  return tag_ok() & (stream_ok(l) | shared_ok(l));
end;

procedure clear_tag(t : tag_t);
begin
  undefine tags[t];
  tags[t].alloc := false;
  tags[t].sent := false;
  tags[t].arrived := false;
  tags[t].done := false;
  tags[t].released := false;
  tags[t].head := false;
  tags[t].has_next := false;
  delivered[t] := false;
end;

-- Every order of IDs in the lists is a start state. The status registers come out of reset as
-- "no room" and the first cycle fills them.
ruleset order : 0..START_ORDERS-1 do
startstate "reset"
var rest : 0..START_ORDERS-1;
begin
  rest := order;
  for l : list_t do
    lists[l].head := rest % NUM_IDS;
    rest := rest / NUM_IDS;
    lists[l].next := rest % NUM_IDS;
    rest := rest / NUM_IDS;
    status[l].idle := false;
    for e : extra_t do
      status[l].stream_fit[e] := false;
      status[l].shared_fit[e] := false;
    end;
  end;
  tags_one := false;
  tags_two := false;
  undefine inflight;
  inflight.valid := false;
  undefine link_stage;
  link_stage.valid := false;
  undefine send_stage;
  send_stage.valid := false;
  for t : tag_t do
    clear_tag(t);
    free_list[t] := t;
  end;
  for i : id_t do
    undefine ids[i];
    ids[i].busy := false;
    grant_seq[i] := 0;
    deliver_seq[i] := 0;
  end;
  free_count := NUM_TAGS;
  free_fill := NUM_TAGS;
  stream_room := STREAM_LINES;
  shared_room := SHARED_LINES;
  undefine stream_fifo;
  stream_fill := 0;
  undefine release_fifo;
  release_fill := 0;
  undefine retire_pending;
  retire_pending.valid := false;
end;
endruleset;

ruleset grant : grant_choice_t; arrival : arrival_choice_t; port_ready : boolean;
        appended : id_t do
rule "cycle"
  (grant = NUM_LISTS | eligible(grant)) &
  (grant != NUM_LISTS | appended = 0) &
  (arrival = NUM_TAGS | (tags[arrival].sent & !tags[arrival].arrived))
==>
var
  -- Copies of the state at the clock edge
  old_tags : array [tag_t] of tag_entry_t;
  old_ids : array [id_t] of id_entry_t;
  old_link : link_stage_t;
  old_send : send_stage_t;
  old_retire : retire_t;

  -- Status for the next cycle, for the head kept and for the head behind it
  kept_status : array [list_t] of status_t;
  popped_status : array [list_t] of status_t;
  next_tags_one : boolean;
  next_tags_two : boolean;

  grant_id : id_t;
  grant_stream : boolean;
  out_valid : boolean;
  out_stream : boolean;
  out_tag : tag_t;
  retire_tag : tag_t;
  retire_id : id_t;
  retire_tail : boolean;
  new_tag : tag_t;
  pred_valid : boolean;
  pick_valid : boolean;
  pick : tag_t;
begin
  old_tags := tags;
  old_ids := ids;
  old_link := link_stage;
  old_send := send_stage;
  old_retire := retire_pending;

  -- Tracker status registers, from the state at the edge and blind to this cycle's grant
  for l : list_t do
    kept_status[l] := head_status(lists[l].head);
    popped_status[l] := head_status(lists[l].next);
  end;
  next_tags_one := free_count >= 1;
  next_tags_two := free_count >= 2;

  -- Grant: the scheduler fixes the home, and the tag count is debited in this cycle
  if grant != NUM_LISTS then
    grant_id := lists[grant].head;
    grant_stream := stream_ok(grant);
    assert free_count > 0 "read tag overdrawn";
  end;

  -- Port output: stream lines first, then released lines
  out_valid := false;
  out_stream := false;
  if stream_fill > 0 then
    out_valid := true;
    out_stream := true;
    out_tag := stream_fifo[0];
  elsif release_fill > 0 then
    out_valid := true;
    out_tag := release_fifo[0];
  end;

  -- A port with a retirement pending holds its next last line
  undefine retire_pending;
  retire_pending.valid := false;
  if port_ready & out_valid & !old_retire.valid then
    assert old_tags[out_tag].alloc "line handed for a free tag";
    assert !delivered[out_tag] "response handed twice";
    assert old_tags[out_tag].seq = deliver_seq[old_tags[out_tag].id] "ID order broken";
    delivered[out_tag] := true;
    deliver_seq[old_tags[out_tag].id] := (deliver_seq[old_tags[out_tag].id] + 1) % SEQ_COUNT;
    if out_stream then
      for k : stream_count_t do
        if k + 1 < stream_fill then
          stream_fifo[k] := stream_fifo[k + 1];
        end;
      end;
      undefine stream_fifo[stream_fill - 1];
      stream_fill := stream_fill - 1;
      stream_room := stream_room + 1;
    else
      for k : release_count_t do
        if k + 1 < release_fill then
          release_fifo[k] := release_fifo[k + 1];
        end;
      end;
      undefine release_fifo[release_fill - 1];
      release_fill := release_fill - 1;
    end;
    retire_pending.valid := true;
    retire_pending.tag := out_tag;
  end;

  -- Retirement
  retire_tail := false;
  if old_retire.valid then
    retire_tag := old_retire.tag;
    retire_id := old_tags[retire_tag].id;
    retire_tail := !old_tags[retire_tag].has_next;
    if old_tags[retire_tag].has_next then
      tags[old_tags[retire_tag].next].head := true;
    else
      assert old_ids[retire_id].busy & old_ids[retire_id].tail = retire_tag "tail lost";
      ids[retire_id].busy := false;
      undefine ids[retire_id].tail;
    end;
    clear_tag(retire_tag);
    free_list[free_fill] := retire_tag;
    free_fill := free_fill + 1;
    free_count := free_count + 1;
  end;

  -- Link stage: take a tag and link it behind the tail of its ID
  if old_link.valid then
    assert free_fill > 0 "free list empty at link";
    new_tag := free_list[0];
    for k : tag_t do
      if k + 1 < free_fill then
        free_list[k] := free_list[k + 1];
      end;
    end;
    undefine free_list[free_fill - 1];
    free_fill := free_fill - 1;
    assert !old_tags[new_tag].alloc "tag allocated twice";

    pred_valid := old_ids[old_link.id].busy;
    if FORWARD_RETIRE & old_retire.valid & retire_tail &
       old_ids[old_link.id].busy & old_ids[old_link.id].tail = retire_tag then
      pred_valid := false;
    end;
    if pred_valid then
      assert !old_link.stream "streamed read behind an older read of its ID";
      tags[old_ids[old_link.id].tail].next := new_tag;
      tags[old_ids[old_link.id].tail].has_next := true;
    end;

    if old_link.stream then
      assert stream_room > 0 "streaming buffer room overdrawn";
      stream_room := stream_room - 1;
    else
      assert shared_room > 0 "shared buffer room overdrawn";
      shared_room := shared_room - 1;
    end;

    tags[new_tag].alloc := true;
    tags[new_tag].head := !pred_valid;
    tags[new_tag].id := old_link.id;
    tags[new_tag].stream := old_link.stream;
    tags[new_tag].seq := old_link.seq;
    ids[old_link.id].busy := true;
    ids[old_link.id].tail := new_tag;
  end;

  -- Send stage: the request leaves for the packer
  undefine send_stage;
  send_stage.valid := false;
  if old_link.valid then
    send_stage.valid := true;
    send_stage.tag := new_tag;
  end;
  if old_send.valid then
    tags[old_send.tag].sent := true;
  end;

  -- Response arrival
  if arrival != NUM_TAGS then
    tags[arrival].arrived := true;
    if old_tags[arrival].stream then
      assert stream_fill < STREAM_LINES "stream buffer overrun";
      stream_fifo[stream_fill] := arrival;
      stream_fill := stream_fill + 1;
    else
      tags[arrival].done := true;
    end;
  end;

  -- Release of a reserved response that is next in ID order
  pick_valid := false;
  for t : tag_t do
    if !pick_valid & old_tags[t].alloc & old_tags[t].head & old_tags[t].done &
       !old_tags[t].released then
      pick_valid := true;
      pick := t;
    end;
  end;
  if pick_valid & release_fill < RELEASE_DEPTH then
    release_fifo[release_fill] := pick;
    release_fill := release_fill + 1;
    tags[pick].released := true;
    shared_room := shared_room + 1;
  end;

  -- Grant into the link stage and the pop. The status of a popped list is the one worked out
  -- for the entry behind its head.
  undefine link_stage;
  link_stage.valid := false;
  undefine inflight;
  inflight.valid := false;
  if grant != NUM_LISTS then
    link_stage.valid := true;
    link_stage.id := grant_id;
    link_stage.stream := grant_stream;
    link_stage.seq := grant_seq[grant_id];
    grant_seq[grant_id] := (grant_seq[grant_id] + 1) % SEQ_COUNT;
    free_count := free_count - 1;
    inflight.valid := true;
    inflight.id := grant_id;
    inflight.stream := grant_stream;
  end;
  for l : list_t do
    if l = grant then
      if SELECT_POPPED then
        status[l] := popped_status[l];
      else
        status[l] := kept_status[l];
      end;
      lists[l].head := lists[l].next;
      lists[l].next := appended;
    else
      status[l] := kept_status[l];
    end;
  end;
  tags_one := next_tags_one;
  tags_two := next_tags_two;
end;
endruleset;

-- Counts for the invariants
function allocated_tags() : tag_count_t;
var n : tag_count_t;
begin
  n := 0;
  for t : tag_t do
    if tags[t].alloc then n := n + 1; end;
  end;
  return n;
end;

function waiting_stream() : tag_count_t;
var n : tag_count_t;
begin
  n := 0;
  for t : tag_t do
    if tags[t].alloc & tags[t].stream & !tags[t].arrived then n := n + 1; end;
  end;
  return n;
end;

function holding_shared() : tag_count_t;
var n : tag_count_t;
begin
  n := 0;
  for t : tag_t do
    if tags[t].alloc & !tags[t].stream & !tags[t].released then n := n + 1; end;
  end;
  return n;
end;

function links_to(t : tag_t) : tag_count_t;
var n : tag_count_t;
begin
  n := 0;
  for u : tag_t do
    if tags[u].alloc & tags[u].has_next & tags[u].next = t then n := n + 1; end;
  end;
  return n;
end;

function undelivered_heads(i : id_t) : tag_count_t;
var n : tag_count_t;
begin
  n := 0;
  for t : tag_t do
    if tags[t].alloc & tags[t].head & !delivered[t] & tags[t].id = i then n := n + 1; end;
  end;
  return n;
end;

-- No tag is both free and allocated, and the free count matches the list
invariant "free list consistent"
  free_count + (link_stage.valid ? 1 : 0) = free_fill &
  forall t : tag_t do
    forall k : tag_t do
      k < free_fill -> (free_list[k] != t | !tags[t].alloc)
    end
  end;

invariant "tag count conserved"
  free_fill + allocated_tags() = NUM_TAGS;

invariant "stream room conserved"
  stream_room + stream_fill + waiting_stream() = STREAM_LINES;

invariant "shared room conserved"
  shared_room + holding_shared() = SHARED_LINES;

-- Every allocated tag is the head of its ID or the next of exactly one older tag
invariant "one chain per ID"
  forall t : tag_t do
    tags[t].alloc -> (tags[t].head ? 1 : 0) + links_to(t) = 1
  end;

invariant "one head per ID"
  forall i : id_t do
    undelivered_heads(i) <= 1
  end;

-- From every state, the pipeline can drain with no request left behind
liveness "all responses delivered"
  !link_stage.valid & !send_stage.valid & !retire_pending.valid &
  forall t : tag_t do !tags[t].alloc end;
