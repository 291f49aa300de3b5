Protocol models
===============

The link protocol and the grant pipeline were model-checked with Murphi
models before their RTL was written, and ``make model`` builds and runs both
with rumur. Each model is also built with its design rules switched off one
at a time, and every such build must end in a named counterexample, which
shows that the checks can see the bug.

Link protocol model
-------------------

The go-back-N retry, the credit counters and the initialization handshake
were model-checked with a Murphi message model (``dv/murphi/tl_link.m``)
before their RTL was written. ``make model`` builds and runs it. The model has
two endpoints joined by two FIFO channels, one for each direction. A channel
can lose any flit on it or corrupt it, and a corrupted flit reaches the
receiver with every field unknown, as a flit with a bad CRC does. A flit that
arrives in a state that does not expect it is an error.

Each endpoint holds the state that the RTL keeps: the link state (quiet time,
waiting for the peer, active), the seen bit, sequence numbers, the replay
pointer, the cumulative ack, the NAK episode, the credit counters and the
target's inbound queue with its return counter. The packer is reduced to "a
data flit carries one request". The target retires requests at any time,
including while the link is down. Replay-timer expiry, PCS link-up low and a
reset of one side can happen at any time, which covers every timer setting.

Sizes
~~~~~

The model runs at the smallest size at which requests collide. Two
unacknowledged flits are needed for a NAK to arrive in the middle of a replay,
and four sequence numbers are the fewest that still let the receiver tell a
replayed duplicate from a flit that arrives ahead of a lost one.

.. list-table::
   :header-rows: 1

   * - Item
     - Hardware
     - Model
   * - Sequence numbers
     - 256
     - 4
   * - Replay buffer
     - 64 flits
     - 2 flits
   * - Credit counters
     - modulo 1024
     - modulo 4
   * - Target inbound queue
     - 256 headers
     - 1 request
   * - Flits on the wire in each direction
     - about 40
     - 1 (2 without link down)

Checks
~~~~~~

Ghost fields that the protocol never reads tag every flit with the incarnation
of its sender and, for a data flit, the incarnation of the peer that the
sender was paired with. An incarnation ends at every link down and every
reset.

.. list-table::
   :header-rows: 1

   * - Check
     - Kind
   * - A data flit is delivered only with the expected sequence number and
       only into the session that sent it (no loss, duplicate or reordering
       across replay and link down)
     - assertion
   * - An ack that frees replay buffer entries comes from the paired session
       and stays inside the replay window
     - assertion
   * - A delivered request always finds room in the inbound queue
     - assertion
   * - Credits are conserved: for two paired sides, the sender's available
       credits plus its undelivered requests plus the returns not yet seen
       equal the free space of the peer's queue
     - invariant
   * - The sender never believes in more credits than the queue holds
     - invariant
   * - The link is never taken down by an init flit of the session it is in
     - assertion
   * - From every reachable state, both sides can become active, paired, with
       nothing outstanding and all credits back (no deadlock and no livelock
       that all paths share)
     - liveness
   * - A NAK arrives during a replay, the sequence number wraps, the link goes
       down with a full inbound queue, and a handshake is completed by an init
       flit of a finished incarnation
     - cover (an unreached cover fails the run)

Quiet time and receive timeout
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model has no clock, so the two timers of the handshake are written as
conditions on the flits in flight. The quiet time may end only when every
flit that the quiet side sent before its link down is gone, together with its
first flit after it, and when every flit that the peer sent before that first
flit could reach it has been received or lost. That is what a quiet time above
the longest round trip guarantees. The receive timeout adds one condition: a
peer that was in a session with an earlier incarnation of the quiet side, or
that opened one from an init still on the wire, must have gone down and all
its flits of that session must have drained. That holds when the quiet time is
longer than the longest round trip plus the receive timeout, because such a
peer either sees one of the seen-clear inits or stops receiving good flits.

Results
~~~~~~~

All runs used rumur 2025.02.02 with the verifier compiled by
``cc -O2 -mcx16`` on eight threads. The first two rows are the design as
built. Every other row changes one rule back to the plan's first version and
must end in the counterexample shown, otherwise ``make model`` fails. These
runs use one thread, so the search is breadth first and reports a shortest
counterexample. The two runs without the full quiet time rules also allow at
most three link downs and use four incarnation numbers, because without the
quiet time a side can go down again and again while an old flit is on the
wire, and the numbers would otherwise wrap and give false traces.

.. list-table::
   :header-rows: 1

   * - Run
     - Setting
     - States
     - Time
     - Result
   * - ``link_down``
     - link down and reset on both sides, data one way
     - 162,608
     - 6 s
     - no error
   * - ``retry``
     - two flits on the wire, no link down
     - 138,645
     - 6 s
     - no error
   * - ``both_ways``
     - data both ways, no link down
     - 517,122
     - 52 s
     - no error
   * - ``both_ways_down``
     - data both ways, one link down or reset in the run, no liveness pass
     - 3,962,660
     - 295 s
     - no error
   * - ``no_quiet_time``
     - handshake restarts at once
     - 1,688
     - <1 s
     - data flit delivered into another session
   * - ``no_receive_timeout``
     - quiet time only
     - 3,079
     - <1 s
     - data flit delivered into another session
   * - ``credit_sample_at_activation``
     - inits advertise the current free space and the return counter is
       zeroed at activation
     - 11,821
     - <1 s
     - credit view larger than the queue
   * - ``no_flush``
     - replay buffer kept over link down
     - 10,772
     - 1 s
     - credit view larger than the queue
   * - ``any_init_is_reset``
     - every init while active means a peer reset
     - 437
     - <1 s
     - link taken down by an init of the live session

The ``both_ways`` and ``both_ways_down`` times were taken on a machine whose
eight cores were shared with other jobs, so they are upper figures. Data both
ways with any number of link downs gave 13.7 million states with no safety
error in 264 s, but its liveness pass did not finish in five minutes, so the
regular runs split the work. Liveness is checked with data one way and any
number of link downs (``link_down``) and with data both ways and no link down
(``both_ways``). The safety checks and covers run with data both ways and one
link down or reset (``both_ways_down``), whose liveness pass alone also ran
past five minutes.

Three larger settings were run once by hand. Four incarnation numbers instead
of two gave 365,868 states and no error in 32 s, which supports the argument
that two cannot alias. An inbound queue of two requests with credit counters
modulo 8 gave 2,435,024 states and no error in 212 s.

What the model found
~~~~~~~~~~~~~~~~~~~~

A quiet time alone is not enough. In the ``no_receive_timeout``
counterexample side A has sent its seen-set init and side B goes active on
it. Then A drops link-up and starts its quiet time, but its seen-clear init
is lost, so B never learns of it and stays in the old session, sending
seen-set inits in its idle slots. When A's quiet time ends, A takes one of
them and goes active, and B delivers A's new data flit 0 into the old
session. The same happens whenever every seen-clear init of A's quiet time is
lost. We therefore added a receive
timeout: an active side that receives no good-CRC flit for half the quiet
time goes down, and the quiet time must be longer than the longest round trip
plus that timeout, which is twice the longest round trip. Because an active transmitter sends a control flit in every slot
that has no data flit, a healthy link never trips it.

The ``no_quiet_time`` counterexample is the stale-init case in its plain
form. Both sides are active when B drops link-up while one of A's seen-set
inits is on the wire. B restarts its handshake, takes that init at once and
goes active, while A still holds its session with B's old incarnation, so
A's next data flit is delivered into the wrong session.

In ``credit_sample_at_activation`` the target retires a request just before
its link down. Its init flits advertise the free space, which includes that
entry, while its return counter, not zeroed until activation, still counts
the retirement, so the sender counts the same entry twice. Sampling the free space once at link down and
zeroing the return counter in the same cycle removes this, and the fixed
sample is sent in every init flit.

``no_flush`` keeps an unacknowledged flit over a link down and sends it again
as sequence 0 of the next session, which is the plan's finding about a
half-packed write at flit granularity. The shortest trace shows the kept flit
charged against the new session's credits, so the sender's count wraps and it
believes in more credits than the queue has. With the two credit invariants
taken out, a run by hand reached the other outcome, in which the peer
delivers the old flit into the new session.
``any_init_is_reset`` takes a freshly active link down on a seen-set init that
was still on the wire.

Decisions made for the model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These rules are not spelled out by the architecture and were settled while
writing the model. The RTL follows them.

* A good-CRC data flit whose sequence number is behind the expected one (a
  replayed duplicate) is dropped without a NAK. One that is ahead opens a NAK
  episode like a bad flit. Ahead means fewer than half the sequence space
  after the expected number.
* The cumulative ack is the next sequence number the receiver expects, so 0
  after activation means nothing received. The model writes the same value
  as the last number received, which is equivalent.
* A waiting side keeps the values of the latest init it received and
  activates on an init whose seen bit is set once it has received any init of
  the peer after its quiet time. The init credit and the credit counter come
  from the init that completes the handshake.
* A waiting side drops data and control flits. The peer may already be
  active and sending data, and its replay timer resends them.
* An active side uses the ack, NAK and credit fields of every good-CRC flit,
  including seen-set inits.
* A link down or reset during the quiet time is not taken. In the RTL it
  restarts the quiet time. The peer takes its credit values from the init
  that completes the handshake, which is sent after the quiet time, so we
  expect nothing to be lost by leaving it out, but the model does not show
  it.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

* Messages that cross flit boundaries and the packer's restart at a message
  boundary. Every data flit carries exactly one request.
* The two virtual channels and the data credits. Every credit counter works
  the same way, so one is modeled.
* The retrain request and its count of NAKs and replay-timer expiries. The
  liveness check cannot express "retrain is requested under total
  corruption", so this is covered by a directed test instead.
* Width negotiation and node IDs, which carry no ordering.
* The liveness check with data both ways and a link down in the same run.
  Liveness with data both ways is checked without link downs, and with link
  downs only for data one way. With data both ways and link downs, only the
  safety checks and covers run, and at most one link down or reset per run.

Directed tests
~~~~~~~~~~~~~~

Each counterexample was turned into a directed test.

.. list-table::
   :header-rows: 1

   * - Counterexample
     - Test
   * - ``no_quiet_time``
     - ``lc_stale_init``: seen-set inits arriving during and after the quiet
       time of a reset side do not activate it before the quiet time ends
   * - ``no_receive_timeout``
     - ``lc_rx_timeout``: an active side with no good-CRC flit for the
       receive timeout goes down, and no earlier
   * - ``credit_sample_at_activation``
     - ``lc_credit_sample``: link down with a full inbound queue that drains
       before activation, checking the advertised init credit and the
       return counter
   * - ``no_flush``
     - ``retry_link_down``: link down with unacknowledged flits, after which
       the next session starts at sequence 0 and sends no old flit
   * - ``any_init_is_reset``
     - ``lc_seen_set_ignored``: seen-set inits while active are ignored and a
       seen-clear init takes the link down

Grant pipeline model
--------------------

The grant pipeline model (``dv/murphi/pipeline.m``) follows the scheduler's
decision and the tracker's grant pipeline cycle by cycle, as described in
the grant pipeline section of the Scheduler chapter and the Tracker chapter.
One rule is one clock cycle. Its free choices are the list that the
scheduler grants (any list whose corrected status allows it, or none), the
response that arrives, whether the port takes a line, and the ID of the
entry that moves up behind a popped head. From these it computes the next
state from the current one as the RTL does.

The state is what the RTL keeps. Two read lists each show a head and offer
the entry behind it. The tracker registers, per list, the ``idle`` flag and
the stream and shared fit flags of the head that the list will show, worked
out for the kept and the popped head from the state at the clock edge and
picked by the grant, and it registers the tag levels. The scheduler holds its
grant in flight in ``inflight_q`` and takes it off these flags. The tracker
side is the model of its tag chains: the L and S stages, the tag table (per
tag: allocated, sent, arrived, done, released, head, next pointer, ID, home),
the ID table (busy and tail), the free list and free count, the room
counters, the streaming buffer, the release queue and the pending retirement.
The tag count is debited at the grant and the room in L, as in the RTL, and
the home comes with the grant.

Sizes
~~~~~

The model runs at the smallest sizes at which each of its checks can see
the bug it is there for. One line in each buffer lets two grants in a row meet
at the last line. Three tags let a list be granted three times while the
first of those reads is still outstanding, which is what it takes to see a
wrong choice between the flags of the kept and the popped head: at two tags
the model passes with the kept head's flags. Two tags are the size at which
two grants in a row meet at the last tag, because with one line in each
buffer the room runs out before a third tag can, so the build without the tag
correction runs at two tags. Two IDs let two oldest reads meet in one
streaming buffer and let one ID be idle while the other is busy. Two lists
let the grant in flight come from another list than the head it corrects.

.. list-table::
   :header-rows: 1

   * - Item
     - Hardware
     - Model
   * - Lists
     - 16
     - 2, both reads
   * - Ports
     - 4
     - 1
   * - IDs per port
     - 16
     - 2
   * - Read tags
     - 256
     - 3 (2 for ``no_INFLIGHT_TAGS``)
   * - Streaming buffer
     - 64 lines per port
     - 1 line
   * - Shared buffer
     - 256 lines
     - 1 line
   * - Lines per read
     - 1 to 4
     - 1
   * - Flags per fit field
     - 5
     - 2
   * - Release queue
     - 4 lines per port
     - 1

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - Check
     - Kind
   * - A grant finds a read tag free (``read tag overdrawn``)
     - assertion
   * - The link stage finds room in the home of the read (``streaming buffer
       room overdrawn``, ``shared buffer room overdrawn``)
     - assertion
   * - A streamed read has no older read of its ID when it is linked
       (``streamed read behind an older read of its ID``)
     - assertion
   * - Every line is handed for an allocated tag, once per tag and in grant
       order per ID
     - assertion
   * - No tag is allocated twice, the free count matches the free list, and
       the tags and the room of both buffers add up
     - invariant
   * - Each allocated tag is the head of its chain or the successor of
       exactly one other tag, and each ID has at most one head
     - invariant
   * - From every state the pipeline can drain with no tag left allocated
     - liveness
   * - Some rule can fire in every state
     - deadlock check

Results
~~~~~~~

``make model`` runs ``murphi-pipeline``, which builds the model once as
designed and once with each switch cleared, all from the one source. The
three ``FORWARD`` switches are the tracker's forwarding of its L stage and of
a retirement, ``SELECT_POPPED`` is the tracker's choice of the popped head's
flags for a granted list, and the four ``INFLIGHT`` switches are the
scheduler's corrections for its grant in flight. The verifiers are compiled
with ``cc -O2 -mcx16``, and the builds that must fail run on one thread, so
they report a shortest counterexample. The runs below are from ``make
model`` on eight cores that other jobs shared, and the design build took the
longest, 66 s. Where the state count of a failing build is the same as at two
tags, its counterexample is the one retold here. The others end in the named
check at three tags by a trace of the same kind, which we have not retold.

.. list-table::
   :header-rows: 1
   :widths: 22 12 8 58

   * - Run
     - States
     - Time
     - Result
   * - ``pipeline``
     - 530,704
     - 66 s
     - no error, no deadlock, drains from every state
   * - ``no_FORWARD_GRANT``
     - 2,374
     - <1 s
     - ``streamed read behind an older read of its ID``. At two tags: a read
       is granted two cycles after an older read of its ID, while that one is
       in L. Its ``idle`` flag misses the L stage and it streams behind the
       older read.
   * - ``no_FORWARD_RETIRE``
     - 1,030
     - <1 s
     - The tail of an ID retires in the cycle a new read of that ID is linked
       behind it, the new tag is linked behind the freed one, and the chain
       breaks (``one chain per ID``).
   * - ``no_FORWARD_DEBIT``
     - 381
     - <1 s
     - ``streaming buffer room overdrawn``. At two tags: a read streams, and a
       read of the other ID granted two cycles later sees the streaming line
       free because the debit in L is not taken off.
   * - ``no_SELECT_POPPED``
     - 8,589
     - <1 s
     - ``streamed read behind an older read of its ID``: a granted list
       registers the flags of the head it kept, so the head behind it is
       granted on flags worked out for another read.
   * - ``no_INFLIGHT_TAGS`` (two tags)
     - 2,886
     - <1 s
     - With one tag free a read is granted, and in the next cycle a read of
       the other list is granted on the one-tag level worked out before it
       (``read tag overdrawn``).
   * - ``no_INFLIGHT_STREAM``
     - 179
     - <1 s
     - A read of ID 1 streams into the one streaming line, and the read of
       ID 0 behind it in the same list, granted in the next cycle, streams
       too (``streaming buffer room overdrawn``).
   * - ``no_INFLIGHT_SHARED``
     - 448
     - <1 s
     - ``shared buffer room overdrawn``. At two tags: a read of a busy ID
       takes the shared line, and the read behind it, granted in the next
       cycle, still finds the line free in its flags.
   * - ``no_INFLIGHT_ID``
     - 2,374
     - 1 s
     - ``streamed read behind an older read of its ID``. At two tags: a read
       of ID 0 has retired, but its flags still show the ID busy, so the next
       read of ID 0 goes to the shared buffer. The read behind it, granted in
       the next cycle, has flags worked out before that grant, finds the ID
       idle and streams behind it.

The two-tag ``no_INFLIGHT_ID`` trace shows why the correction cannot be left out even
though the flags see the L stage: the flags lag retirements, so a read that
goes to the shared buffer can still be the oldest read of its ID when the
next one is granted.

One larger setting was run once by hand through the same script, before the
``SELECT_POPPED`` switch was added: three tags and two shared lines gave
1,327,888 states and no error in 258 s. It is not part of ``make model``,
because it comes close to the five minutes that a model may run.

Decisions made for the model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Lists never run dry, and the entry behind a head is chosen when the head in
  front of it is popped. An empty list only takes grants away, and a head
  written by an append into an empty list is offered the same way, from a
  register, a cycle before it shows.
* The scheduler's choice is free among the eligible lists. Which head
  deficits, buckets, the watchdog or the DRR turn prefer must not matter to
  the pipeline, so the model does not order them.
* Every read is one line, so each fit field has the flags for 0 and 1 extra
  lines, which are all that a grant in flight of one line can select.
* The status registers come out of reset as no fit and no free tag, and every
  order of IDs in the two lists is a start state.
* The request queue pops a list one cycle after its grant and keeps each list
  in three parts. That changes how it comes by the heads it offers, not which
  heads the scheduler and the tracker see in any cycle, so the model offers
  them as before.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

* Reads of more than one line, so flags 2 to 4 of each field are not checked
  here. ``grant_room_forward`` grants 4-line reads back to back, which reads
  flag 4.
* Writes and atomics. Write tags are corrected by the same rule with the
  other tag kind, and an atomic takes one streaming line as a streamed read
  does. ``grant_atomics`` grants atomics of one port back to back.
* The port cap and a second port, so the port compare of the corrections is
  not checked here. The cap correction is the shared one, made only for a
  grant in flight of the head's own port. ``grant_room_forward`` takes reads
  of ports 0 and 1 in turn up to their caps, and ``grant_cap_lowered`` changes
  a cap under traffic.
* The message FIFO, the ready levels and the link flush, which stop grants
  but never change a tag, a chain or a home.
* The two-cycle response delay of the tracker.

What is left out is left to the tracker's checks of every grant against its
own counts, which do not use the flags, to the scheduler's check that every
grant is eligible in its corrected status, and to the directed tests named
above, which compare the corrected status of every head in every cycle with
an exact model of tags and room.

Directed tests
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Counterexample
     - Test
   * - ``no_FORWARD_GRANT``
     - ``tracker_back_to_back``: three reads of one ID in consecutive cycles,
       answered youngest first
   * - ``no_FORWARD_RETIRE``
     - ``tracker_retire_link``: the tail of an ID retires in the cycle a new
       read of that ID is linked, and one cycle before and after
   * - ``no_FORWARD_DEBIT``
     - ``grant_room_forward`` (``dv/unit/grant_stage``): grants into the last
       shared line back to back, with the room assertions
       ``GrantSharedFree_A``, ``GrantWithinCap_A`` and ``GrantStreamFree_A``

   * - ``no_SELECT_POPPED``
     - ``rq_random`` checks that every list shows the head offered for it,
       and ``FitMatchesHead_A`` that the flags were worked out for the head
       the scheduler sees, in ``gp_*`` and at the top level
   * - ``no_INFLIGHT_TAGS``
     - ``grant_atomics`` (write tags) and ``gp_reads`` (read tags), with
       ``GrantTagFree_A``
   * - ``no_INFLIGHT_STREAM``, ``no_INFLIGHT_SHARED``, ``no_INFLIGHT_ID``
     - ``grant_room_forward`` and ``grant_cap_lowered``: the corrected status
       of every head in every cycle against an exact model

Port deferral and return
~~~~~~~~~~~~~~~~~~~~~~~~

A second model beside the first (``dv/murphi/deferral.m``) follows the
deferral engine of the Port isolation and deferral chapter cycle by cycle,
for the reads of one port. It has the two class lists that the port's reads
sit in, the port's read list in the request queue with its append register
and refill, the returned-head register and the drain flag, the scheduler's
stall age for the port and its grant in flight, and the tracker's cap counter
with the lines waiting for the port and its registered take flag. One rule is
one cycle. Its free choices are the class and ID of a read that the master
issues (any cycle in which the port has a free header), the class head that
the scheduler grants or defers where the plan leaves the choice open, and
whether the port takes a line. The port can stop and start taking lines in
any cycle, so every stall pattern of R is covered.

In each cycle the scheduler first grants the returned head, else makes a
deferral that is due, else grants a class head that fits the cap. A head is
held by its port while it lacks only cap room. The port's stall age rises by
one in a cycle in which a class head is held, or, up to PORT_WAIT, in which
the port list is busy and does not drain, and falls by ``AGE_FALL`` (not
below zero) in the cycle after one in which the port took a line. Once the
age has reached PORT_WAIT, a held head is deferred, and so is a head of a
busy list that does not drain. Any other head of a busy list waits
(``BUSY_WAIT``), so a list that no stall holds only shrinks. The age restarts
at zero when the list is empty again. A deferral pops the class head and is appended to the port list one cycle
later, in the append slot that an enqueue would otherwise use. The request
queue loads the returned-head register from the list front when the register
is empty and the front fits by the tracker's port room, and the returned head
is then granted without a cap check. A grant takes its line from the cap in
the link stage, and the line is at the port in the next cycle.

The flags follow the timing of the chapter and of the unit chapters.

.. list-table::
   :header-rows: 1

   * - Flag
     - Shows in cycle t
   * - ``port_busy_o``, ``ret_head_o``
     - the lists and the returned-head register at the start of t, so a
       returned grant of t-1 has emptied the register and a deferral of t-1
       is not on the list yet
   * - ``refill_req_o``
     - set when a load of t-1 left entries on the list and a class head was
       granted or deferred in t-1
   * - ``port_drain_o``
     - busy, and the front fits by ``port_room_o`` of t-1 less the returned
       grant of t-2. While the next head comes from the link RAM after a
       load, the flag shown in the load cycle is kept.
   * - cap flags of a class head (``head_fit_t.cap``)
     - the cap counter at the start of t, so every grant up to t-2 and every
       line the port took up to t-1. The scheduler corrects them for its
       read in flight.
   * - ``port_room_o``
     - the cap counter at the start of t-1 with the link stage of t-1, so
       every grant up to t-2 and every line the port took up to t-2. The
       request queue takes its returned grant of t-1 off it.
   * - ``port_take_o``
     - the port took a line in t-1
   * - age reached PORT_WAIT (``reached_q``)
     - the age at the start of t, so every held cycle up to t-1 and every
       take up to t-2. It is masked in the cycle in which the list is no
       longer busy.

Sizes
^^^^^

.. list-table::
   :header-rows: 1

   * - Item
     - Hardware
     - Model
   * - Ports, port lists
     - 4, 8
     - 1, 1 (reads)
   * - Class lists holding the port's reads
     - 16
     - 2
   * - IDs per port
     - 16
     - 2
   * - Read headers of the port (PORT_HDR_CAP.READS)
     - 128
     - 3
   * - PORT_CAP
     - 64 lines
     - 2 lines
   * - PORT_WAIT
     - 1,024 cycles
     - 4 cycles
   * - Fall of the stall age for a take
     - 8
     - 4 (``AGE_FALL``)
   * - Lines per read
     - 1 to 4
     - 1

Two lines of cap let two reads in a row meet at the cap, and two classes let
a head of the other class be deferred behind the list. Three headers are the
fewest at which a master at full rate can keep a list from emptying: one
request is returned, one waits on the list and the third is issued again as
soon as the first is granted. Two IDs let a request of one ID pass a deferred
request of the other, which is allowed.

PORT_WAIT and the fall are scaled together so that the age still tells a
draining port from a stalled one. A port that takes a line in every cycle in
which it has one gets the fall in the cycle after each held cycle, so its age
never passes 1, and the model checks this. With a fall of 2 a port that takes
a line in only every other cycle stays below PORT_WAIT as well, while a port
that takes nothing is deferred after two held cycles. A fall of 1 would keep
the first case but not the second.

Checks
^^^^^^

.. list-table::
   :header-rows: 1

   * - Check
     - Kind
   * - No read of an ID is granted before an older read of the same ID
       (``ID order broken``)
     - assertion
   * - Every request is in exactly one of a class list, the append register,
       the port list and the returned-head register, or granted, and every
       move finds it where it was (``request lost or duplicated``)
     - assertion and invariant
   * - The link stage finds a line under the cap (``port cap overdrawn``)
     - assertion
   * - A loaded returned head fits the cap with every grant counted
       (``returned head loaded over its port's cap``)
     - assertion
   * - While the port takes a line in every cycle, its list and returned-head
       register are empty again within 4(n + 1) cycles, n being the most
       requests the list can hold (``port list drain bound``)
     - assertion
   * - While the port misses at most one cycle in three, its list and
       returned-head register are empty again within 12(n + 1) cycles
       (``port list slow drain bound``)
     - assertion
   * - A port that has taken every line it had since its age was last zero
       never ages to PORT_WAIT (``draining port aged to PORT_WAIT``)
     - assertion
   * - The age stays within the model's range of PORT_WAIT + 2
       (``stall age out of range``)
     - assertion
   * - From every state the master can stop and every request is granted
       and its line taken (``all requests granted and their lines taken``)
     - liveness
   * - Some rule can fire in every state
     - deadlock check

Results
^^^^^^^

``make murphi-pipeline`` runs ``murphi-deferral`` ahead of the first model,
and ``make model`` runs both. All runs used rumur 2025.02.02 with the
verifier compiled by ``cc -O2 -mcx16``, on eight cores that other jobs
shared. PORT_WAIT and ``AGE_FALL`` are 4 at the model's scale, because the
ageing of a stuck list needs PORT_WAIT above the few cycles of a refill. The
design build gives 1,055,056 states with no error in 216 s. The
``no_BUSY_WAIT`` build (``BUSY_WAIT`` cleared, two headers) ends in ``port
list slow drain bound`` after 115,632 states in 5 s, because a master that
keeps issuing keeps the list busy while the port misses one cycle in three.
The ``drain_tight`` build is the design with the bound lowered, and
``drain_at_load`` is the variant that sets the drain flag at a load, checked
against 4n. Every other row clears one switch or zeroes one size and must end
in the check named. The rows for ``deferral``, ``drain_tight``,
``drain_at_load`` and ``no_DRAIN_WAIT`` are from the current model, run by
hand with the lines of ``make murphi-deferral`` on a machine at a load of 40
to 65 (passing builds on three or four threads). With ``BUSY_WAIT`` the list of three requests stays
busy for at most 10 cycles: a bound of 10 fails and one of 11 passes the
whole state space (1,055,056 states). The read that is returned, granted and
issued again no longer joins the list at this scale, so the longest drain is
below the 4n + 2 of the earlier rule. The other rows were measured at the
earlier scale and rule, and their counterexamples have not been traced again.

.. list-table::
   :header-rows: 1
   :widths: 24 10 6 60

   * - Run
     - States
     - Time
     - Result
   * - ``deferral``
     - 1,055,056
     - 203 s
     - no error, no deadlock, drains from every state
   * - ``drain_tight`` (``DRAIN_BOUND`` 10)
     - 686,692
     - 30 s
     - ``port list drain bound``, not traced again. At the earlier scale, with
       a bound of 14: two reads are deferred while the port
       stalls at its cap, and then the port takes a line in every cycle. The
       front is loaded in the third cycle, but the drain flag of that cycle
       was registered from the room of the cycle before, which showed no
       free line, and the list keeps it through the refill. A read issued
       just before the load and the read issued again after the first
       returned grant are both deferred behind the list, which returns four
       requests in all and is still busy after 14 cycles.
   * - ``drain_at_load`` (``DRAIN_AT_LOAD`` set, ``DRAIN_BOUND`` 12)
     - 950,512
     - 52 s
     - no error, no deadlock, drains from every state
   * - ``no_AGE_FALL`` (``AGE_FALL`` 0)
     - 3,098
     - <1 s
     - ``draining port aged to PORT_WAIT``. Reads of one class are issued
       at full rate, and the port takes every line in the cycle after it
       arrives. In every third cycle the head is held for one cycle with
       two lines out, so without a fall the age reaches 2 in the seventh
       cycle.
   * - ``no_FORWARD_DEFER_BUSY``
     - 2,473
     - <1 s
     - ``ID order broken``. Two reads of ID 0 have filled the cap, and reads
       A and B of ID 0 wait in class 0 while the port's age rises. The port
       takes one line in t, and A is deferred in t on the age. In t+1 B is
       the head, ``port_busy_o`` does not show A yet, the freed line shows in
       the cap flags, and B is granted ahead of A.
   * - ``no_INFLIGHT_CAP``
     - 150
     - <1 s
     - ``port cap overdrawn``. Three reads of class 0 are granted in three
       cycles in a row, and the third sees only the first in its cap flags.
   * - ``no_DRAIN_WAIT``
     - 1,055,056
     - 168 s
     - no error, and the build is not in ``make model``. The busy-list wait
       defers a head only once its port has aged to PORT_WAIT, which a
       draining port never reaches, so the drain wait changes nothing and
       the search covers the design's own states. At
       the earlier scale and rule it ended in ``port list drain bound`` after
       1,234,648 states: three reads sit on the list. The port takes
       a line in every cycle, and each read that is returned and granted is
       issued again by the master, reaches its class head while the list is
       still busy and is deferred behind it, so the list never empties.
   * - ``no_LOAD_CORRECT``
     - 24,992
     - 1 s
     - ``returned head loaded over its port's cap``. One line is held, and
       the returned head is granted in t, taking the second. In t+1 the
       register is empty, ``port_room_o`` still shows one free line, and the
       next front is loaded although the cap is full.
   * - ``zero_cap`` (``PORT_CAP`` 0)
     - 365
     - <1 s
     - ``all requests granted and their lines taken``. With a cap of zero a
       read is deferred and never returns. This build leaves out the drain
       bound and the draining port's age, which would fail first.

At the earlier scale we also ran the design once by hand with a bound of 15
cycles (4n + 3), and it passed, so the longest time the list stayed busy while the port took a
line in every cycle is 14 cycles: two until the line freed by the port shows
in ``port_room_o``, then three for each of four returns (load, then the link
RAM read of the next head and its data, with the grant in the cycle after the
load). The variant that sets the flag at a load returns only the three
requests and passed at 4n = 12 cycles, and the earlier form of this model
found it busy for at most 11. The design with a PORT_WAIT of 3 passed as well
(874,768 states, 47 s).

What the model found
^^^^^^^^^^^^^^^^^^^^

The request queue keeps the drain flag that it showed in a load cycle until
the list's next head is back from the link RAM. ``port_drain_o`` is
registered, so the flag shown in the load cycle of a port that has just
started taking lines again was worked out from an older ``port_room_o`` and
is clear although the load has found that the port takes its front. During
the refill, new heads of the port are deferred behind the list, which the
drain rule is there to stop. One more request joins it this way, the read
that is returned, granted and issued again, so the list stays busy for up to
4n + 2 cycles, over the 4n that the Return section of the Port isolation and
deferral chapter gave. That bound now reads max(4, 2k) x (n + 1), with the
reason. Setting the flag at a load (``drain_at_load``) would keep 4n, at the
cost of one more term in the flag's next state.

Its first version let a master issue reads of one ID into both classes, and
a read of ID 0 in class 1 was granted while an older one of ID 0 waited at
the head of class 0 for the cap. That is the ordinary class rule of the
ingress (a burst takes the class of older bursts of its port, ID and
direction that are not yet answered), which the deferral engine relies on,
because it keeps the order of one ID only within one class list and the port
list. The model applies that rule to every queued request.

Decisions made for the model
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

* The request queue clears the returned-head register at the end of the
  cycle of its grant and registers its flags from the next state, so a
  returned grant of t shows in t+1 and the scheduler needs no correction of
  its own for it. An earlier version of the model emptied the register a
  cycle later and needed one (``FORWARD_RETURN``), which this timing makes
  meaningless, so the switch is gone.
* A deferral of t pops its class list at once in the model and is appended
  in t+1, so it shows in ``port_busy_o`` in t+2. The scheduler counts it as
  busy in t+1 (``FORWARD_DEFER_BUSY``), for the grants and for the age's
  restart alike.
* ``port_room_o`` shows every grant up to t-2 and the request queue takes
  its returned grant of t-1 off it (``LOAD_CORRECT``). A returned grant of t
  needs no correction, because the register is not empty in t. Class grants
  of the port never need one either, because no class head is granted while
  its port is busy or a deferral of the port is in flight. The load check in
  the model counts every grant.
* The returned head is granted without a cap check, as in the scheduler,
  and the load check alone keeps the port under its cap. The model leaves out
  the block-wide flags, so the returned head is granted in the cycle after
  its load.
* ``port_drain_o`` is registered from the next state of the list, with the
  port room of the cycle in which it is registered, less the returned grant
  of the cycle before that. It is set while the list is empty and only the
  returned-head register holds a request of the port, so heads wait for that
  request to be granted instead of being deferred behind it. A load leaves
  the flag as it was, and it is kept while the next head comes from the link
  RAM, as in the request queue. Setting it at a load is kept as the
  ``DRAIN_AT_LOAD`` variant. It was the design of the earlier model, which
  ran the request queue's rule as a failing switch.
* The stall age is the one of the port's reads. It rises in a cycle in which
  a class head is held, falls by ``AGE_FALL`` in a cycle in which the take
  flag is set, and gives the rise less the fall, stopped at zero, when both
  happen. Every class is due in every cycle, so every held head counts. The
  age restarts in the cycle in which the list, with a deferral in flight,
  is no longer busy after a busy cycle, and in that cycle a head is not
  deferred on the old age.
* No head is held while the list is busy, so the age does not rise then and
  stays within PORT_WAIT + 1 in the design. The model's range ends at
  PORT_WAIT + 2, which the build without the forwarded deferral needs, and
  an assertion checks that no build goes past it.
* A held head whose port's age reached PORT_WAIT is deferred only while it
  is still held, and a head that fits is granted whatever the age. A head
  of a draining list waits like a new head.
* The earlier model kept a PORT_WAIT count per class list, restarted when
  a head was granted after fewer than PORT_WAIT / 16 counted cycles. The
  scheduler has neither any more, so the ``SHORT_WAIT`` constant and the
  ``count_carries`` build are gone.
* After a load that leaves entries on the list, the link RAM read of the new
  head is in the next cycle, or with ``refill_req_o`` in the cycle after
  that if a class head was granted or deferred in the load cycle, and the
  head is valid two cycles after the read. With one port a list that loads
  is busy, so a class head is deferred in the load cycle only while the
  drain flag lags or with ``DRAIN_WAIT`` cleared. A list returns a request
  every three cycles otherwise.
* An enqueue waits in the cycle of an append, as the plan says, and a
  deferral always finds the append slot free.
* Among deferrals that are due, and among class heads that fit, the choice
  is free. A class head that fits is always granted when nothing above it
  goes, so the scheduler never idles while it has work.

What the model leaves out
^^^^^^^^^^^^^^^^^^^^^^^^^

* Other ports, and so the isolation itself, the round robin of the loads
  over the eight lists and the other ports' use of the returned-head register.
  With one port the register can only be held by the port's own request.
* Writes, atomics, write tags, the write list of the port and its take flag.
* Block-wide resources: read tags, the shared and streaming buffers, the
  returned head's fit flags, and the hold that a returned head waiting for
  them takes, as an expired class does. The model's cap has no pool to
  match, so the rule that a cap as large as its pool keeps its flags set
  changes nothing here.
* Peer lists, congestion control, class limits, the watchdog and min-rate
  levels, and DRR with its due test for the age. These only choose among
  heads that the model already lets the scheduler choose freely. The rule
  that a held class keeps the DRR round from ending while its port's age is
  below PORT_WAIT / 4 is left out with DRR.
* Ages above PORT_WAIT + 2, which the scheduler reaches only when its
  deferrals are held up by other levels or other ports.
* Reads of more than one line, the memory latency and out-of-order
  responses. A line is at the port from the cycle after its link stage.
* The header caps at the handshake, other than as the number of requests
  the port can have queued, cap changes by register and link down.

Tests to write
^^^^^^^^^^^^^^

Each counterexample becomes a directed test of the scheduler and request
queue unit testbench, or at the top level where noted. All use one port whose
PORT_CAP is set to two 64-byte lines, PORT_WAIT to 16 and R under the test's
control.

.. list-table::
   :header-rows: 1

   * - Counterexample
     - Stimulus
     - Expected
   * - ``drain_tight``
     - two reads deferred with R low at the cap, then R high for good while
       the master issues a read in every cycle that the port has a free
       header
     - ``port_drain_o`` stays as it was in the load cycle until the next
       head is read back, at most one read is deferred behind the draining
       list, and the list is empty within 4(n + 1) cycles
   * - ``no_AGE_FALL``
     - reads of one class issued at full rate for 4,096 cycles, each line
       handed to the port in the cycle after the link stage of its grant
     - no read is deferred and the port's stall age never passes 1
   * - ``no_FORWARD_DEFER_BUSY``
     - two reads of ID 0 fill the cap with R low, then reads A and B of ID 0
       in one class, and R is raised for one cycle, the cycle in which A is
       deferred
     - B is deferred behind A, and A is granted first
   * - ``no_INFLIGHT_CAP``
     - three reads of one class issued back to back with R low
     - two are granted, the third waits, and the port never holds more than
       two lines
   * - ``no_DRAIN_WAIT``
     - three reads deferred with R low, then R high for good while the master
       issues a read in every cycle that the port has a free header (top
       level, at the reset PORT_WAIT and caps as well)
     - the list and the register are empty within 4(n + 1) cycles and the
       next reads are granted from their class lists
   * - ``no_LOAD_CORRECT``
     - one line held with R low and two reads deferred, then R high for one
       cycle so that the first returns and is granted
     - the second front is not loaded until the cap has a line free counting
       that grant, checked against the tracker's count in every cycle

Per-peer deferral and return
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A third model (``dv/murphi/peer_deferral.m``) follows the deferral engine of
the Per-peer congestion control chapter cycle by cycle. It was written from
the chapter, not from the RTL. It has the reads of one port in a class list,
the port list, one peer list per peer with its head RAM, tail RAM,
``nonempty`` and ``ready`` flags and the link words of its entries, the
staging register with its picker, the returned-head register with the round
robin of loads, the per-ID rows, and the scheduler's grants of the last two
cycles. One rule is one cycle.

In each cycle the scheduler grants the returned head, else makes a deferral
that is due, else grants a class head that can go. A head is deferred when
its ID is ``id_deferred`` (its bit set, or a deferral of its ID granted in one
of the two cycles before), when its peer is limited, or for its port. It waits
when it is ``id_waits`` or its port list drains. A deferral is popped in the
cycle after its grant, where the request queue picks its list by rules 1 to
3 and reads the tail RAM, and is appended in the cycle after that. The staged
front is dropped, moved or loaded by the table in the Return section of the
chapter. A load or a move starts the list's refill, which reads the link RAM
from the next cycle on in a cycle without a class pop, compares the tail RAM
with the entry that left, and writes the head RAM two cycles after its read.

Each ID has its own row with a bit, the list of its youngest deferred request
and that request's entry. The append of a deferral sets the bit and writes
the list and the entry, and the pop in the same cycle sees them, so rule 1
sends a second deferral of the ID behind the first. A returned grant in cycle
r reads the entry of its row before the append of r writes it. In r + 1 the
bit is cleared if the entry is the granted one and no deferral of the same
row was appended in r or r + 1. The pop in r + 1 does not see that clear.

The environment can change the limit of peer 0 and whether the port takes a
front before any cycle, and in the ``peer_two_limited`` build also the limit
of peer 1 and that of class 0. The scheduler sees the
peer limits of the cycle before, as it does through the registered head
flags, and the request queue's own steps see those of the cycle. A held head
may be deferred for its port in any cycle, which stands for PORT_WAIT. The
cap lines and the stall age are left to the port deferral model above.

The ``peer_other_port`` build adds a port that never stalls and defers one
read of its own at a time to a limited peer, in an entry of its own. Such a
read goes to its peer's list by rule 3 and can be loaded in the same cycle in
which this port defers a head. With one port that cannot happen, because a staged front
keeps its port busy and its heads wait.

Sizes
^^^^^

.. list-table::
   :header-rows: 1

   * - Item
     - Hardware
     - Model
   * - Ports
     - 4
     - 1, and 1 that only defers in ``peer_other_port``
   * - Class lists holding the port's reads
     - 16
     - 1
   * - Peers, peer lists
     - 64
     - 2, of which only peer 0 can become limited except in
       ``peer_two_limited``
   * - IDs per port, per-ID rows
     - 16, one row per port, direction and ID
     - 2, and 1 shared bucket in the bucket build
   * - Read headers of the port
     - 128
     - 2, and 1 in ``peer_two_limited`` and ``peer_other_port``

One class is enough because every queued read of one ID is in the same class
list. Two IDs give a free ID beside a deferred one, and in the bucket build
two IDs that share a bucket. Two headers let a list hold an entry behind the
one that leaves. At three headers and two classes the checker ran past five
minutes on two cores.

With two headers, both peers able to become limited and the class limit
free, the design build took 4,916,352 states and 817 s, past the five-minute
limit of ``make model``. The builds at two headers therefore keep peer 1 free
and the class limit off. Reads still reach peer 1's list, but a limit never
holds it there. Two limited peers at once, a limit on each of two peer lists
and the class limit are checked at one header (``peer_two_limited``). The
list of a returned read, and the kinds of grant that no later cycle tells
apart, are dropped from the state as well, which changes no behaviour.

Checks
^^^^^^

.. list-table::
   :header-rows: 1

   * - Check
     - Kind
   * - No read of an ID is granted before an older read of the same ID
       (``ID order broken``)
     - assertion
   * - No class head is granted while its ID has a request deferred
       (``head granted past its ID's deferred requests``)
     - assertion
   * - Every request is in exactly one of the class list, the pop and append
       stages, one list and the returned-head register, and every move finds
       it where it was (``request lost or duplicated``)
     - assertion and invariant
   * - Every staged, loaded, moved or refilled front is the oldest entry of
       its list (``list front is not its oldest entry``), and a refill that
       finds its list empty finds nothing on it
     - assertion
   * - A head is deferred for its peer or its ID only while its peer is
       limited or its ID has had a request deferred since its row last had
       none, counting the cycle of the compare (``head of a free ID
       deferred``)
     - assertion
   * - A bit is set while its ID has a request on a list, staged or in the
       returned-head register (``bit clear with a request deferred``)
     - invariant
   * - A set bit has such a request, or its row had a returned grant in the
       cycle before (``bit set with nothing deferred``)
     - invariant
   * - The row read at a returned grant was written by a deferral since
       reset (``compared youngest entry unknown``)
     - assertion
   * - No head whose peer is free is deferred while its ID sits on a list
       that another ID chose for it, held by a limited peer that none of its
       requests goes to (``ID held behind another ID's list``)
     - assertion
   * - While no peer or class is limited and the port takes every front,
       nothing is deferred for more than 6n cycles in a row, n being the
       requests that can be deferred (``deferral lists drain bound``)
     - assertion
   * - From every state every request can be granted
       (``all requests granted``)
     - liveness

The drain bound is the chapter's max(6, 2k) x n with k = 3 lists. The
ownership checks follow every list in order, so a returned entry that is
returned again, or a deferral that ends up on no list, breaks the front
check or the liveness check.

The check ``ID held behind another ID's list`` needs a record of how an ID
came onto its list. The checker marks an ID when one of its deferrals, popped
while nothing of the ID is on a list, staged or returned, goes to a peer list
other than that of its own peer. The mark is cleared with ``id_owes``. With
rows, rule 1 follows only the ID's own requests, so the mark stays clear
unless the list choice reads another ID's state. Each bit check has a second
build with ``CHECK_BITS`` cleared, which shows that the wrong bit also breaks
a check on the grants.

Results
^^^^^^^

``make murphi-pipeline`` runs ``murphi-peer``, and ``make model`` runs it with
the other models. The runs below are the lines of ``make murphi-peer``, run
four at a time with ``MURPHI_THREADS=3`` on a machine whose eight cores other
jobs shared at a load of 40 to 65, so the times are upper figures. The times
are those the checker reports, and each build spent another 5 to 30 s in the
C compiler. ``MURPHI_THREADS`` caps the threads of a passing build, and
without it the checker takes every core. The counterexamples were described
from runs of earlier forms of the model, before the picker staged a front in
the cycle after its read, before the port list peer condition, ``FRONT_DUE``
and the wait of a head of a busy port list, and at the larger setting above.
They have not been traced again.

.. list-table::
   :header-rows: 1
   :widths: 24 10 6 60

   * - Run
     - States
     - Time
     - Result
   * - ``peer``
     - 363,680
     - 55 s
     - no error, drains from every state
   * - ``peer_two_limited`` (both peers and class 0 limited, one header)
     - 48,896
     - 7 s
     - no error, drains from every state
   * - ``peer_other_port``
     - 37,836
     - 5 s
     - no error, drains from every state
   * - ``peer_drain_tight`` (``DRAIN_BOUND`` 9)
     - 37,887
     - 5 s
     - ``deferral lists drain bound``, so the bound of 12 is at most three
       cycles above the longest drain
   * - ``peer_window_2`` (``LEAVE_WINDOW`` 2, as ``peer_other_port``)
     - 11,756
     - 0 s
     - ``list front is not its oldest entry``. Read A is alone on P's list
       and staged. In t A is loaded, and the scheduler, which still sees P
       limited, defers the other port's read B to P. B is popped in t+1 with
       A as the old tail. In t+2 A has been granted, B's append writes A's
       link word and the refill of P's list reads it in the same cycle. The
       tail RAM, with B forwarded, does not match A, so the refill takes A's
       old link word and stages A again.
   * - ``peer_no_FORWARD_TWO``
     - 1,282
     - 1 s
     - ``head granted past its ID's deferred requests``. Read A of ID 0 is
       deferred to a limited peer in t. Read B of ID 0 reaches the class head
       in t+2, when A is being appended, and is granted.
   * - ``peer_no_TAIL_COMPARE``
     - 13,098
     - 1 s
     - ``list front is not its oldest entry``. A alone on P's list is loaded,
       and the refill reads A's link word, which was never written, and
       stages A again.
   * - ``peer_no_APPEND_LEAVING``
     - 27,631
     - 3 s
     - ``list front is not its oldest entry``. A of ID 0 is alone on P's
       list. B of ID 0 is deferred while A is being staged and goes to P's
       list by rule 1. A is moved to the stalled port's list in B's pop
       cycle, and in B's append cycle the refill reads A's link word before
       the append writes it.
   * - ``peer_no_CLEAR_BLOCK``
     - 6,448
     - 0 s
     - ``bit clear with a request deferred``. A of ID 0 is on port list 0
       and B of ID 0 is deferred behind it. A's returned grant falls in B's
       append cycle, the row read returns A's entry, and the bit is cleared
       in the next cycle with B on the list.
   * - ``peer_no_CLEAR_BLOCK_grants`` (``CHECK_BITS`` cleared)
     - 140,496
     - 8 s
     - ``head granted past its ID's deferred requests``. The same clear on
       P's list, after which the next read of ID 0 is granted while B is
       still on the list.
   * - ``peer_no_BLOCK_SAME_ROW``
     - 6,503
     - 1 s
     - ``bit set with nothing deferred``. As above with B of ID 1. B's
       append stops the clear of ID 0, whose bit stays set with nothing
       deferred.
   * - ``peer_no_BLOCK_SAME_ROW_grants`` (``CHECK_BITS`` cleared)
     - 43,941
     - 2 s
     - ``head of a free ID deferred``. The bit of ID 0 stays set, and the
       next read of ID 0, to free peer Q, is deferred behind P's list.
   * - ``peer_buckets`` (``ID_ROWS`` cleared)
     - 44,643
     - 2 s
     - ``ID held behind another ID's list``. A of ID 0 is deferred to
       limited P. B of ID 1 is deferred for Q, which the scheduler still sees
       limited, and goes to P's list because the bucket holds A. A returns
       while P is free for a while, and P is limited again. C of ID 1 to
       free Q is then deferred behind B, held by P, to which no read of ID 1
       goes.
   * - ``peer_no_MOVE_BUSY_PORT``
     - 183,428
     - 9 s
     - ``ID order broken``. A of ID 0 is staged from P's list while the port
       stalls and is moved to the port list. B of ID 0 follows its row to
       P's list. The port recovers, B is staged and wins the round robin
       while A still waits on the port list, so B is granted first.
   * - ``peer_no_FRONT_DUE`` (``LIMITS_CLEAR`` and ``FRONT_DUE`` cleared, one
       header)
     - 600
     - 0 s
     - ``all requests granted``. A peer that becomes limited stays limited,
       so a read deferred to it never returns. The watchdog of held fronts
       rules this out.
   * - ``peer_limited_for_good`` (``LIMITS_CLEAR`` cleared, one header)
     - 916
     - 0 s
     - no error, drains from every state

The first plan's ``ID_BIT_CHECK`` correction held a head by its bucket only
when its own bit was set. Without buckets there is nothing to correct, so the
switch and its build were dropped.

What the model found
^^^^^^^^^^^^^^^^^^^^

The Return section of the chapter lets an append write the head RAM when its
old tail is loaded or moved in the append's pop cycle or append cycle. The
``peer_window_2`` build shows that this is one cycle short. A tail that leaves
in the deferral's grant cycle is still the tail that the pop reads, and its
refill can fall into the append cycle, because the pop cycle is a class pop.
The model passes when the rule also covers the grant cycle
(``LEAVE_WINDOW`` 3), and the request queue must do the same. The case needs
a read of another port deferred to the list in the cycle in which its front
is loaded, which happens when the scheduler still sees the peer limited for
one cycle. With one port it cannot happen, because a staged front keeps its
port busy and the port's heads wait. The request queue as built already
compares the old tail with the entry of its pending refill as well as with a
front that leaves in the append cycle, which covers the grant cycle.

The per-ID rows pass every check, and the bucket build shows the pinning
that made us drop the buckets (``peer_buckets``). The clear needs its block
in both cycles. With the model edited to block only for a deferral appended
in r, or only for one appended in r + 1, ``bit clear with a request
deferred`` fails in either case (91,882 and 34,039 states). These two edits
were run by hand and are not in the make rule.

No deferral is popped in r + 1, because the returned grant takes the grant
slot of r. The clear that the pop in r + 1 does not see therefore never
sends a deferral to the list the ID has just left. The bit that is still
set in r + 1 can only make a head of the ID wait, or be deferred once more,
and the pop of that deferral in r + 2 sees the bit clear.

Decisions made for the model
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

* A deferral writes its row at the append, and the pop of the same cycle
  sees the write, so rule 1 of the next deferral of the ID finds it. The
  flags show it from t + 3, and the scheduler forwards its own deferrals of
  t - 1 and t - 2 by port and ID. The bucket build counts a deferral in its
  bucket at the pop, as first planned.
* The row's list and entry are dropped (undefined) when the bit clears with
  nothing of the ID deferred. The RAM keeps the old word, but no returned
  grant reads it, and ``compared youngest entry unknown`` would fail if one
  did. With the model edited by hand to drop them at every clear, and
  ``CLEAR_BLOCK`` and ``CHECK_BITS`` cleared, that check fails (51,962
  states).
* A forwarded deferral of the head's ID makes the head ``id_deferred``, even
  when its list drains. A head that is due for a deferral and whose port
  list drains waits.
* The refill of a peer list reads the link RAM from the cycle after the load
  or move, in the first cycle without a class pop. While a refill waits, the
  scheduler grants no class head, so it waits at most one cycle more. The
  tail compare sees the append of its own cycle, and the link RAM read does
  not.
* A link word nothing will read again points at its own entry, and so does
  the word of a new tail. A refill that reads a stale word therefore returns
  the entry that left, which the front check always catches.
* The port list keeps its order in the model directly, and its drain flag
  uses the true front while its head is being read back.
* The picker reads a head RAM in the cycle the staged front leaves, or later
  while the staging register is empty, and stages the front in the next
  cycle. One read is in flight at a time.

What the model leaves out
^^^^^^^^^^^^^^^^^^^^^^^^^

* More than one class, writes, the write list and DRR. Per-ID order needs
  one class list, since every queued read of an ID is in one.
* The cap lines, the stall age, ``port_room_o`` and the load's correction for
  a class grant of t - 1. The port takes a front or not by a free choice.
* The watchdog level, the rate buckets and the sweep of ``tl_cc``. Peer limits
  are free inputs.
* The refill bypass into the staging register, the head RAM port conflict
  between lists other than the two, ``defer_ok_o`` (no deferral ever waits for
  the append slot here) and link down.
* The link words of the class lists and the port list. A peer list refill
  therefore never finds the word of its left entry rewritten, by a class list
  after the entry is freed and reused or by the port list after a move. The
  unit benches of the request queue check this with ``LinkKept_A``.
* The other port's own port list, its stalls and its order.
* At two headers, a limit on peer 1 and the class limit, so a limit never
  holds two peer lists at once and no staged front is dropped for its class.
  Both are checked at one header only.
* The folding of eight-bit IDs. Every ID has a row of its own here.
* The variant that registers the match and clears the bit in r + 2.

Tests to write
^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Counterexample
     - Stimulus
     - Expected
   * - ``peer_window_2``
     - a read of port 1 alone on P's list and staged, P's limit cleared in
       the load cycle while a read of port 0 to P is deferred in that cycle,
       and a returned grant in the cycle after
     - the deferred read is written to the head RAM and the refill dropped,
       and the loaded read is not returned twice (``rq_peer_append``)
   * - ``peer_no_APPEND_LEAVING``, ``peer_no_TAIL_COMPARE``
     - a list's only entry loaded in the pop cycle of a deferral to that
       list, and a list's only entry loaded with nothing appended
     - one return each, the ownership assertion on (``rq_peer_append``)
   * - ``peer_no_FORWARD_TWO``
     - a read deferred to a limited peer and the next read of its ID at the
       class head two cycles later
     - the second read is deferred behind the first (``sched_peer_defer``)
   * - ``peer_no_MOVE_BUSY_PORT``
     - a staged read moved to the port list by a stall, the next read of its
       ID deferred behind it, then the port released
     - the moved read is granted first (``peer_moved_port_stall``)
   * - ``peer_no_CLEAR_BLOCK``
     - read A of ID 0 on a list and read B of ID 0 deferred behind it, with
       B appended in the cycle of A's returned grant, and again with B
       appended one cycle after it
     - the bit of ID 0 stays set until B is granted, and the next read of
       ID 0 waits behind B (``rq_ids_clear``)
   * - ``peer_no_BLOCK_SAME_ROW``
     - as above, with B of ID 1
     - the bit of ID 0 is cleared in the cycle after A's grant
       (``rq_ids_clear``)
