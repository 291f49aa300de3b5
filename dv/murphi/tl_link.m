-- Tartu-LSL link protocol: go-back-N retry, credits and the initialization handshake

const
  SEQ_COUNT : 4;
  WINDOW : 2;
  QUEUE_DEPTH : 1;
  CREDIT_COUNT : 4;
  CHANNEL_DEPTH : 1;
  -- Two incarnation numbers are enough for the shipped rules, because a side
  -- cannot leave its quiet time while a flit or a session of its previous
  -- incarnation is still alive. The other settings are run with four.
  GEN_COUNT : 2;
  ONE_WAY_DATA : true;
  LINK_DOWN : true;

  -- Link downs and resets over the whole run, 0 for no limit. The settings
  -- without the quiet time set a limit below GEN_COUNT, because there a side
  -- can go down any number of times while an old flit is on the wire and the
  -- incarnation numbers would wrap.
  DOWN_LIMIT : 0;

  -- The liveness pass is left out of the run with data both ways and a link
  -- down, which does not finish in five minutes with it.
  CHECK_LIVENESS : true;

  -- Design switches. The shipped design is QUIET_MODE 2 with every other
  -- switch true. The Makefile builds the other settings to show that each
  -- rule is needed.
  QUIET_MODE : 2;
  CREDIT_SAMPLE_AT_DOWN : true;
  FLUSH_AT_DOWN : true;
  SEEN_SET_IGNORED : true;

type
  side_t : 0..1;
  seq_t : 0..SEQ_COUNT-1;
  count_t : 0..SEQ_COUNT-1;
  credit_t : 0..CREDIT_COUNT-1;
  queue_t : 0..QUEUE_DEPTH;
  gen_t : 0..GEN_COUNT-1;
  slot_t : 0..WINDOW-1;
  fill_t : 0..CHANNEL_DEPTH;
  position_t : 0..CHANNEL_DEPTH-1;

  kind_t : enum { DATA, CTRL, INIT };
  link_state_t : enum { QUIET, WAIT, ACTIVE };

  flit_t : record
    good : boolean;
    kind : kind_t;
    seq : seq_t;
    ack : seq_t;
    nak : boolean;
    credit : credit_t;
    init_credit : queue_t;
    seen : boolean;
    -- ghost fields, never read by the protocol
    src_gen : gen_t;  -- incarnation of the sender
    dst_gen : gen_t;  -- incarnation the sender is paired with
    pre : boolean;    -- must drain before the sender leaves its quiet time
    stale : boolean;  -- must drain before the receiver leaves its quiet time
  end;

  channel_t : record
    fill : fill_t;
    flit : array [position_t] of flit_t;
  end;

  replay_entry_t : record
    src_gen : gen_t;
    dst_gen : gen_t;
  end;

  side_rec_t : record
    state : link_state_t;

    -- handshake
    seen : boolean;
    send_init : boolean;
    peer_init_credit : queue_t;

    -- transmit
    tx_next : seq_t;
    tx_acked : seq_t;
    tx_ptr : seq_t;
    replay : array [slot_t] of replay_entry_t;
    credit_sent : credit_t;
    credit_peer : credit_t;

    -- receive
    rx_expect : seq_t;
    episode : boolean;
    nak_owed : boolean;

    -- target inbound queue
    queue : queue_t;
    credit_return : credit_t;
    init_sample : queue_t;

    -- ghost state
    gen : gen_t;
    peer_gen : gen_t;
    fresh : boolean;
    peer_old : boolean;
  end;

var
  side : array [side_t] of side_rec_t;
  chan : array [side_t] of channel_t;
  downs : 0..DOWN_LIMIT;

function peer(s : side_t) : side_t;
begin
  return 1 - s;
end;

function outstanding(s : side_t) : count_t;
begin
  return (side[s].tx_next - side[s].tx_acked - 1 + SEQ_COUNT) % SEQ_COUNT;
end;

function credit_avail(s : side_t) : credit_t;
begin
  return (side[s].peer_init_credit + side[s].credit_peer - side[s].credit_sent
          + CREDIT_COUNT) % CREDIT_COUNT;
end;

function paired(s : side_t) : boolean;
begin
  return side[s].state = ACTIVE & side[peer(s)].state = ACTIVE
       & side[s].peer_gen = side[peer(s)].gen
       & side[peer(s)].peer_gen = side[s].gen;
end;

function pre_in_flight(s : side_t) : boolean;
begin
  if side[s].fresh then
    return true;
  end;
  for i : position_t do
    if i < chan[s].fill & chan[s].flit[i].pre then
      return true;
    end;
  end;
  return false;
end;

function stale_in_flight(s : side_t) : boolean;
begin
  for i : position_t do
    if i < chan[s].fill & chan[s].flit[i].stale then
      return true;
    end;
  end;
  return false;
end;

-- Timing abstraction. A flit sent by s is stale for its receiver when, by
-- the quiet-time bound, it must reach the receiver before its quiet time
-- ends. With a quiet time above the round trip that holds for everything s
-- sends before the receiver's first flit after its link down has left the
-- wire. With the receive timeout as well it also holds for everything s
-- sends while still in the session it had at the receiver's link down.
function stale_mark(s : side_t) : boolean;
var r : side_t;
begin
  r := peer(s);
  if QUIET_MODE = 0 | side[r].state != QUIET then
    return false;
  end;
  return pre_in_flight(r) | (QUIET_MODE = 2 & side[r].peer_old);
end;

procedure push(s : side_t; f : flit_t);
begin
  assert chan[s].fill < CHANNEL_DEPTH "push on a full channel";
  chan[s].flit[chan[s].fill] := f;
  chan[s].fill := chan[s].fill + 1;
end;

procedure remove(s : side_t; i : position_t);
begin
  for j : position_t do
    if j >= i & j + 1 < chan[s].fill then
      chan[s].flit[j] := chan[s].flit[j + 1];
    end;
  end;
  chan[s].fill := chan[s].fill - 1;
  undefine chan[s].flit[chan[s].fill];
end;

procedure header(s : side_t; var f : flit_t);
begin
  f.good := true;
  f.ack := (side[s].rx_expect - 1 + SEQ_COUNT) % SEQ_COUNT;
  f.nak := side[s].nak_owed;
  side[s].nak_owed := false;
  f.credit := side[s].credit_return;
  f.src_gen := side[s].gen;
  f.pre := side[s].fresh;
  side[s].fresh := false;
  f.stale := stale_mark(s);
end;

procedure send_init(s : side_t; seen : boolean);
var f : flit_t;
begin
  undefine f;
  header(s, f);
  f.kind := INIT;
  f.seen := seen;
  if CREDIT_SAMPLE_AT_DOWN then
    f.init_credit := side[s].init_sample;
  else
    f.init_credit := QUEUE_DEPTH - side[s].queue;
  end;
  push(s, f);
end;

procedure send_data(s : side_t; seq : seq_t);
var f : flit_t;
begin
  undefine f;
  header(s, f);
  f.kind := DATA;
  f.seq := seq;
  f.src_gen := side[s].replay[seq % WINDOW].src_gen;
  f.dst_gen := side[s].replay[seq % WINDOW].dst_gen;
  push(s, f);
end;

procedure link_down(s : side_t; reset : boolean);
var p : side_t;
begin
  p := peer(s);

  -- ghost bookkeeping for the quiet-time abstraction
  side[s].gen := (side[s].gen + 1) % GEN_COUNT;
  side[p].peer_old := false;
  side[s].peer_old := side[p].state = ACTIVE;
  side[s].fresh := QUIET_MODE != 0;
  for i : position_t do
    if i < chan[s].fill then
      chan[s].flit[i].pre := QUIET_MODE != 0;
    end;
    if i < chan[p].fill then
      chan[p].flit[i].stale := QUIET_MODE != 0;
    end;
  end;
  undefine side[s].peer_gen;

  -- flush transmit state
  if FLUSH_AT_DOWN | side[s].state != ACTIVE then
    side[s].tx_next := 0;
    side[s].tx_acked := SEQ_COUNT - 1;
    undefine side[s].replay;
  end;
  side[s].tx_ptr := 0;
  side[s].credit_sent := 0;
  undefine side[s].credit_peer;
  undefine side[s].peer_init_credit;

  -- receive state
  side[s].rx_expect := 0;
  side[s].episode := false;
  side[s].nak_owed := false;

  -- handshake
  side[s].seen := false;
  side[s].send_init := true;

  -- target queue and its credit sample
  if reset then
    side[s].queue := 0;
    side[s].credit_return := 0;
  end;
  cover !LINK_DOWN | side[s].queue = QUEUE_DEPTH & !reset "link down with a full inbound queue";
  if CREDIT_SAMPLE_AT_DOWN then
    side[s].init_sample := QUEUE_DEPTH - side[s].queue;
    side[s].credit_return := 0;
  else
    undefine side[s].init_sample;
  end;

  if QUIET_MODE = 0 then
    side[s].state := WAIT;
  else
    side[s].state := QUIET;
  end;
end;

procedure activate(s : side_t; f : flit_t);
var kept : count_t;
begin
  -- An init from an incarnation of the peer that has since gone down opens
  -- an old session, which the receive timeout must close in time.
  cover !LINK_DOWN | f.src_gen != side[peer(s)].gen "handshake completed by an init of a finished incarnation";
  if f.src_gen != side[peer(s)].gen then
    side[peer(s)].peer_old := true;
  end;

  side[s].state := ACTIVE;
  side[s].peer_gen := f.src_gen;
  side[s].peer_init_credit := f.init_credit;
  side[s].credit_peer := f.credit;
  if !CREDIT_SAMPLE_AT_DOWN then
    side[s].credit_return := 0;
  end;

  -- Without the flush, unacknowledged flits left in the replay buffer go
  -- out again under the new session's sequence numbers.
  if !FLUSH_AT_DOWN then
    kept := outstanding(s);
    side[s].tx_acked := SEQ_COUNT - 1;
    side[s].tx_next := kept;
    side[s].credit_sent := kept;
  end;
end;

procedure take_header(s : side_t; f : flit_t);
var d : count_t;
var old_ptr : count_t;
begin
  side[s].credit_peer := f.credit;

  d := (f.ack - side[s].tx_acked + SEQ_COUNT) % SEQ_COUNT;
  if d > outstanding(s) then
    error "ack outside the replay window";
  end;
  if d > 0 then
    assert f.src_gen = side[s].peer_gen "ack taken from another session";
    old_ptr := (side[s].tx_ptr - side[s].tx_acked - 1 + SEQ_COUNT) % SEQ_COUNT;
    for i : count_t do
      if i > 0 & i <= d then
        undefine side[s].replay[(side[s].tx_acked + i) % SEQ_COUNT % WINDOW];
      end;
    end;
    side[s].tx_acked := f.ack;
    if old_ptr < d then
      side[s].tx_ptr := (f.ack + 1) % SEQ_COUNT;
    end;
  end;

  if f.nak then
    cover side[s].tx_ptr != side[s].tx_next "NAK during a replay";
    side[s].tx_ptr := (side[s].tx_acked + 1) % SEQ_COUNT;
  end;
end;

procedure receive_data(s : side_t; f : flit_t);
var ahead : count_t;
begin
  ahead := (f.seq - side[s].rx_expect + SEQ_COUNT) % SEQ_COUNT;
  if ahead = 0 then
    assert f.src_gen = side[s].peer_gen & f.dst_gen = side[s].gen
      "data flit delivered into another session";
    assert side[s].queue < QUEUE_DEPTH "inbound queue overflow";
    side[s].queue := side[s].queue + 1;
    side[s].rx_expect := (side[s].rx_expect + 1) % SEQ_COUNT;
    side[s].episode := false;
  elsif ahead < WINDOW then
    if !side[s].episode then
      side[s].episode := true;
      side[s].nak_owed := true;
    end;
  end;
end;

procedure receive(s : side_t);
var p : side_t;
var f : flit_t;
begin
  p := peer(s);
  f := chan[p].flit[0];
  remove(p, 0);

  if side[s].state = QUIET then
    return;
  end;

  if !f.good then
    if side[s].state = ACTIVE & !side[s].episode then
      side[s].episode := true;
      side[s].nak_owed := true;
    end;
    return;
  end;

  if side[s].state = WAIT then
    if f.kind = INIT then
      side[s].seen := true;
      side[s].peer_init_credit := f.init_credit;
      side[s].credit_peer := f.credit;
      if f.seen then
        activate(s, f);
      end;
    end;
    return;
  end;

  -- active
  if f.kind = INIT & (!f.seen | !SEEN_SET_IGNORED) then
    assert f.src_gen != side[s].peer_gen "link taken down by an init of the live session";
    link_down(s, false);
    return;
  end;
  take_header(s, f);
  if f.kind != INIT then
    side[s].send_init := false;
  end;
  if f.kind = DATA then
    receive_data(s, f);
  end;
end;

ruleset s : side_t do

  rule "send init while quiet"
    side[s].state = QUIET & chan[s].fill < CHANNEL_DEPTH
  ==>
  begin
    send_init(s, false);
  end;

  rule "send init while waiting"
    side[s].state = WAIT & chan[s].fill < CHANNEL_DEPTH
  ==>
  begin
    send_init(s, side[s].seen);
  end;

  rule "send new data flit"
    side[s].state = ACTIVE & chan[s].fill < CHANNEL_DEPTH
    & (s = 0 | !ONE_WAY_DATA)
    & side[s].tx_ptr = side[s].tx_next
    & outstanding(s) < WINDOW
    & credit_avail(s) > 0
  ==>
  var seq : seq_t;
  begin
    seq := side[s].tx_next;
    side[s].replay[seq % WINDOW].src_gen := side[s].gen;
    side[s].replay[seq % WINDOW].dst_gen := side[s].peer_gen;
    side[s].tx_next := (seq + 1) % SEQ_COUNT;
    side[s].tx_ptr := side[s].tx_next;
    cover side[s].tx_next = 0 & side[s].tx_acked != SEQ_COUNT - 1 "sequence number wraps";
    side[s].credit_sent := (side[s].credit_sent + 1) % CREDIT_COUNT;
    send_data(s, seq);
  end;

  rule "replay data flit"
    side[s].state = ACTIVE & chan[s].fill < CHANNEL_DEPTH
    & side[s].tx_ptr != side[s].tx_next
  ==>
  var seq : seq_t;
  begin
    seq := side[s].tx_ptr;
    side[s].tx_ptr := (seq + 1) % SEQ_COUNT;
    send_data(s, seq);
  end;

  rule "send control flit"
    side[s].state = ACTIVE & chan[s].fill < CHANNEL_DEPTH
    & side[s].tx_ptr = side[s].tx_next
  ==>
  var f : flit_t;
  begin
    if side[s].send_init then
      send_init(s, true);
    else
      undefine f;
      header(s, f);
      f.kind := CTRL;
      push(s, f);
    end;
  end;

  rule "replay timer expires"
    side[s].state = ACTIVE & outstanding(s) > 0
    & side[s].tx_ptr != (side[s].tx_acked + 1) % SEQ_COUNT
  ==>
  begin
    side[s].tx_ptr := (side[s].tx_acked + 1) % SEQ_COUNT;
  end;

  rule "receive flit"
    chan[peer(s)].fill > 0
  ==>
  begin
    receive(s);
  end;

  rule "target retires a request"
    side[s].queue > 0
  ==>
  begin
    side[s].queue := side[s].queue - 1;
    side[s].credit_return := (side[s].credit_return + 1) % CREDIT_COUNT;
  end;

  rule "quiet time ends"
    side[s].state = QUIET
    & !pre_in_flight(s)
    & !stale_in_flight(peer(s))
    & !(QUIET_MODE = 2 & side[s].peer_old)
  ==>
  begin
    side[s].state := WAIT;
  end;

  rule "PCS drops link-up"
    LINK_DOWN & side[s].state != QUIET & (DOWN_LIMIT = 0 | downs < DOWN_LIMIT)
  ==>
  begin
    link_down(s, false);
    if DOWN_LIMIT != 0 then
      downs := downs + 1;
    end;
  end;

  rule "reset"
    LINK_DOWN & side[s].state != QUIET & (DOWN_LIMIT = 0 | downs < DOWN_LIMIT)
  ==>
  begin
    link_down(s, true);
    if DOWN_LIMIT != 0 then
      downs := downs + 1;
    end;
  end;

  ruleset i : position_t do

    rule "channel loses a flit"
      i < chan[s].fill
    ==>
    begin
      remove(s, i);
    end;

    rule "channel corrupts a flit"
      i < chan[s].fill & chan[s].flit[i].good
    ==>
    var pre : boolean;
    var stale : boolean;
    begin
      pre := chan[s].flit[i].pre;
      stale := chan[s].flit[i].stale;
      undefine chan[s].flit[i];
      chan[s].flit[i].good := false;
      chan[s].flit[i].pre := pre;
      chan[s].flit[i].stale := stale;
    end;

  end;

end;

startstate "both sides just out of reset"
  undefine side;
  undefine chan;
  downs := 0;
  for s : side_t do
    chan[s].fill := 0;
    side[s].state := WAIT;
    side[s].gen := 0;
    side[s].queue := 0;
  end;
  for s : side_t do
    link_down(s, true);
  end;
  for s : side_t do
    side[s].gen := 0;
    side[s].peer_old := false;
  end;
end;

invariant "credits are conserved between paired sides"
  forall s : side_t do
    paired(s) ->
      (credit_avail(s)
       + (side[s].tx_next - side[peer(s)].rx_expect + SEQ_COUNT) % SEQ_COUNT
       + side[peer(s)].credit_return - side[s].credit_peer
       + 2 * CREDIT_COUNT) % CREDIT_COUNT
      = QUEUE_DEPTH - side[peer(s)].queue
  end;

invariant "credit view never exceeds the queue"
  forall s : side_t do
    side[s].state = ACTIVE -> credit_avail(s) <= QUEUE_DEPTH
  end;

liveness "link can always return to an idle active state"
  !CHECK_LIVENESS
  | forall s : side_t do
      paired(s) & outstanding(s) = 0 & side[s].queue = 0
      & credit_avail(s) = QUEUE_DEPTH
    end;
