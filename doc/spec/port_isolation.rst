Port isolation and deferral
===========================

A port whose R or B channel stalls, for however long and while its master
keeps issuing, must hold up only its own traffic. With one list per class and
direction, a stalled port's next read would stay at the head of its class list
once the port reached its PORT_CAP, and every other port's request of that
class would wait behind it. We therefore take such a head off its class list
and park it on a deferred list of its own port and direction, where it waits
without holding anything that other ports need. The same lists and one returned-head register form the deferral
engine, which per-peer congestion control will use as well with a list per
peer. A port list keeps the order of its port and direction, so with port
lists alone no per-ID state is needed.

This chapter gives the rules that the units share. The request queue,
scheduler and tracker chapters say how each part is built, and the cases that
broke earlier forms of these rules are in the design review (Port isolation
review).

What a stalled port holds
-------------------------

Every resource that a port's requests hold while they wait for that port has a
per-port cap, set by register:

.. list-table::
   :header-rows: 1

   * - Resource
     - Held from
     - Held until
     - Cap (register, reset)
   * - shared response buffer lines
     - grant of a read that does not stream
     - the read's last line is handed to the port
     - PORT_CAP.LINES, 64 of 256
   * - write tags
     - grant of a write or atomic
     - its B (or an atomic's R) is handed to the port
     - PORT_LIMIT.WRITE_TAGS, 32 of 128
   * - request queue headers of reads
     - AR handshake (reservation)
     - grant of the piece
     - PORT_HDR_CAP.READS, 128 of 512
   * - request queue headers of writes and atomics
     - AW handshake (reservation)
     - grant of the piece
     - PORT_HDR_CAP.WRITES, 64 of 512
   * - write data blocks
     - AW handshake (reservation)
     - the block is returned by the packer or the flush
     - PORT_LIMIT.BLOCKS, 32 of 128

Read tags need no cap of their own, because the streaming buffer and PORT_CAP
already bound the reads that a stalled port holds. Header caps are kept apart
for reads and for writes, so that deferred reads never stop the port's own
writes (a copy engine's R waits for its W) and the reverse.

The request queue caps are checked at the AW and AR handshake, beside the
class reservations. A burst is reserved only when the port's count plus the
burst's pieces stays within the cap, and an open grant counts as 16 pieces as
it does for the class pools. While a port is at a cap, AWREADY or ARREADY stays
low for that side. The count of a port goes down when a header is granted and
when a block comes back, so deferred requests keep counting against their
port.

The reset caps give each of the four ports a quarter of every resource (the
read and write header caps of the four ports add up to the 512 headers), which
protects four busy ports from each other. With the reset class minimums, two
stalled ports of one class can hold at most 256 headers, and the class keeps
at least 116 of its 372 for the other ports. A system that uses a single port
reaches the full figures only with the caps raised. With the reset caps one
port alone keeps 32 writes of 256 bytes (8 KiB) in flight, about half of the
round trip at x4, and 64 shared lines of reads besides its streaming buffer.
Reads have no tag cap, so a stalled port keeps up to 80 read tags of 64-byte
reads (16 streamed and 64 reserved), and three busy ports of 64-byte reads
share the other 176. That holds 90% of their rate only while the round trip
stays under about 320 cycles, so with 100 cycles of memory latency they reach
about three quarters of it. Requests of 256 bytes, writes, headers, blocks and
shared lines all stay above 90%. The measured single-port figures at both
settings are in the README.

Deferral to a port list
-----------------------

A head is held by its own port when it is valid and lacks room under one of
its port's caps, whatever block-wide resource it may lack as well: a read that
cannot stream and does not fit the port's PORT_CAP, or a write or atomic whose
port is at its WRITE_TAGS cap. A head that waits only for a block-wide resource
(no free tag of its kind, or a shared buffer full below the port's cap) is not
held by its port and stays at its class head as before. A cap as large as its
pool (PORT_CAP of 256 lines or more, WRITE_TAGS of 128) holds nothing back, so
its cap flags stay set and no head of that port is held by it. Raising a
port's caps to the pool sizes therefore turns deferral for that port off,
which suits a system that uses a single port.

A head held by its port holds room only against requests of its own port. When
its class is expired or holds the DRR turn, no other request of that port takes
the port's cap room or write tags, but requests of other ports go on as usual.
A turn holder whose head is held by its port keeps the turn (it does not pass
it on after ``TurnWaitCycles``) until the head is granted or deferred. This is
what lets a large read collect its port's freed lines against small reads of
another class of the same port, without touching the other ports.

A class whose head is held by its port keeps the DRR round from ending, like
any class that has deficit left but lacks a tag or room, while the stall age
of its port and direction (below) is under PORT_WAIT / 4. A busy port that
drains normally stays there, and its classes get their shares. If rounds
ended past its held classes, a class of the same port with a small quantum
would be refilled in every short round and take far more than its share. Once
the age has reached PORT_WAIT / 4 the port is taken to be stalling and its
held classes no longer keep the round, so the classes of the other ports do
not idle behind it. With the reset PORT_WAIT this happens after 256 cycles in
which the port holds a due head and takes nothing.

The scheduler keeps a 16-bit stall age for each port and direction, eight in
all. The age rises by one in a cycle in which some class list head of that port
and direction is held by its port and its class would otherwise be served: the
class is expired, or it is in scope (its strict-priority group) and under its
limits with a deficit that covers the head, or, in FIFO mode, the head is the
oldest valid head. It also rises by one, but not past PORT_WAIT, in a cycle in
which the port list of that port and direction is busy and the port cannot
take its front. In a cycle in which no class is eligible and under its
limits, a held head of a class in scope and under its limits counts as due even
when its deficit falls short, because no DRR round can end to refill the class.
The age falls by 8, but not below zero, in a cycle in which the port took a
response of that direction. For reads this is a read line
handed to the port, and for writes a B or an atomic's R. In a cycle with both
the age rises by one and falls by 8, and in every other cycle it stays. A
port that takes a response in at least one cycle of eight therefore never ages,
and a stalled port ages by one for each cycle in which it holds a due head.

Once the age of a port and direction has reached PORT_WAIT (reset 1,024
cycles, at least 16), a head held by that port is deferred. It is taken off
its class list and appended to the deferred list of its port and direction,
one of eight port lists. The age restarts at zero when the port list becomes
empty after having been busy, so a drained list starts afresh. Two examples
show the range of the rule:

* R taken in bursts, 1,000 cycles with RREADY low and then 30 cycles high.
  The port's age gains about 715 in each stall (the cycles in which one of its
  heads is due) and loses 240 in each burst, so it passes 1,024 during the
  second stall and the port is deferred from then on.
* Eight classes of 256-byte reads from one port at its caps, with R drained
  at the link rate. The port takes a line in nearly every cycle, so its age
  stays at zero however long each head waits for its DRR turn, and nothing is
  deferred.

A busy port held at its caps by ordinary saturation therefore never reaches
PORT_WAIT, and heads are not taken out of DRR order. A class that is not due
(a high group in strict priority, or a class short of deficit while another
class is eligible and under its limits) never adds to the age, so a busy but
healthy port is not sent through its list. Without the exception for cycles in
which no class is eligible and under its limits,
two ports that stall together could hold every class head with every deficit
short of its head. No round would then end, neither port would age, and every
class would wait for its watchdog threshold (4,096 cycles at reset). Note that a
port whose responses come back less often than one in eight cycles while its
heads wait at its caps, for example behind a long memory latency, ages as well
and is deferred like a stalled port.

While a port list is busy (it holds requests, or the returned-head register
holds one of its requests), no head of that port and direction is granted. A
new head waits at its class head until the list and the returned-head register
hold nothing of the port and direction, after which the port's heads go by DRR
again. Such a waiting head takes no DRR turn, forms no hold and does not keep
the round from ending. This keeps the port's own order across the list and
leaves the lines and tags that the port frees for the list's front. The rule
holds in every scheduler mode, FIFO included.

A waiting head is deferred onto the busy list in three cases:

* the list cannot return its front and the stall age of its port and
  direction has reached PORT_WAIT, that is while the port stalls,
* the list's front waits for its peer (per-peer mode) and the head's port, ID
  and direction has deferred requests, which it must follow, or
* its class has expired, so that the class gets its next head within its
  watchdog threshold, whatever the list does.

A head whose port, ID and direction has nothing deferred does not wait for a
list whose front waits only for its peer. It is scheduled as if the list were
empty, so it can be granted, held by its port's caps (and age the port), or
deferred for its own peer. The request queue shows this per head in the
``port_pass`` flag, set while the list's front waits for its peer, the
returned-head register holds nothing of the port and direction, and the
head's row has no deferred requests; the scheduler adds its own deferrals of
the last two cycles. A list is not loaded in a cycle in which its registered
pass flag is set, so a class grant that passes the list is never beside a
load of its front, whose room check takes off the class grant of the cycle
before.

A busy list that cannot return its front keeps its port's age at PORT_WAIT,
so during a stall every head of the port joins the list at once. The first
responses that the port takes afterwards bring the age below PORT_WAIT, and
from then on its new heads wait, so a list that no stall holds only shrinks,
but for the heads that follow their ID behind a front that waits for its
peer.

Without this rule a master that keeps issuing at full rate would keep the list
from ever emptying, for example a port held at its caps by ordinary
saturation, whose list cannot return its front in many cycles while the port
takes responses in most of them. A head that waits while its port drains
slowly (one response in eight cycles, say) holds its class for the other
ports until the list is empty or the class expires, at most WD_THRESHOLD
cycles.

A deferral takes the grant slot of its cycle (no request is granted in it) and
the request queue's append slot of the cycle after, so the link RAM keeps one
read and one write per cycle. An enqueue or commit whose append would meet a
deferral waits, so a deferral never waits for an append. Deferrals go ahead of min-rate and DRR grants and
after watchdog grants and returned grants. A deferral charges no deficit and no
rate bucket, and restarts the class's watchdog count, since the class head
changes. No DRR round ends in a cycle taken by a deferral or a returned grant.
Each deferral is counted per class (DEFERRALS). The class of a deferred entry
is kept beside its summary in the link RAM word, three bits more.

Return
------

Deferred requests come back through one returned-head register in the request
queue. In a cycle in which the register is empty, it is loaded with the front
of a port list whose port can take it, round robin over the eight lists,
whatever the front's class limits. A port list holds up to the port's header
cap of requests, and a class limit that held them (a MAX_RATE or congestion
rate of 0, say) would keep the whole port behind its front. The returned
grants charge the rate buckets in full, and the class repays the debt before
it is under its limits again (Tartu-LSL Specification, Scheduler, Rate
buckets), so a class runs above its cap only while its port's lists drain, by
at most the requests they hold. In per-peer mode a front to a limited peer
waits for its peer in the cases that the Per-peer congestion control chapter
describes (Return). The
port can take its front when the front fits under the port's caps by the
tracker's registered per-port levels: a read's lines within the port's free
PORT_CAP lines, a write or atomic with the port below its WRITE_TAGS cap (and an
atomic with streaming room). The request queue takes the returned grants that
those levels do not show yet off them, so a front that is loaded always fits
its port's caps. A port list returns its front only then, so a stalled port
never holds the register. Once loaded, the returned head is granted on the
block-wide flags alone, ignoring its port's caps: no other request of its port
and direction can go before it, and a cap lowered after the load must not keep
the register for good. A lowered cap therefore applies from the next load, and
the port may hold one request over a cap lowered that late.

The scheduler grants the returned head on a level of its own, after watchdog
grants and before deferrals, min-rate and DRR grants, when the tracker can take
it. The tracker registers fit flags for the returned head as it does for the
class heads, one cycle ahead, and the scheduler corrects them for its grant in
flight the same way. A returned head that waits for a block-wide resource holds
it as an expired class does: no other request takes a tag of its kind or shared
room while it waits. A returned grant charges its class's deficit only as far
as zero, charges the rate buckets in full, counts as a grant of its class in
GRANTS and GRANT_BYTES, and does not restart the watchdog, because its class
list head has not changed.

The link RAM has one read port, which the pop of a class list uses in the cycle
after each grant or deferral. Loading the returned register copies the list's
head from flip-flops, and refilling the list's head from the link RAM needs the
read port in a cycle without a class pop. The request queue asks for that slot
with a registered flag, and the scheduler then makes no class grant or deferral
in that cycle (a returned grant is still allowed, as it pops no class list).
Appending to an empty port list, or to one whose only entry is loaded into the
register in the same cycle, writes the list's head registers directly, as for
the class lists.

The wait of a deferred request is bounded. Each return holds the register for
a load and a grant and may need one refill bubble, so one list returns a
request at least every four cycles. With k lists loadable at once the round
robin gives each a turn every 2k cycles. A list holds at most n requests, n
being the port's header cap of its direction (128 reads or 64 writes at the
reset caps), but it may return one more while it drains. Its drain flag is
registered, so in the load cycle of a port that has just started to take its
front again the flag still shows the older room and is clear, and the list
keeps that flag until its next head is back from the link RAM. A read of the
port that reaches its class head in those cycles is deferred behind the list
while the port's age is still at PORT_WAIT.
Every queued read of the port already counts in n, and only the returned grant
of those cycles frees a header, so the read that was just returned, granted
and issued again is the one request that can be added this way. The port
deferral model (Protocol models, Port deferral and return) found it at a
PORT_WAIT of 2 and without the wait of heads behind a busy list, with a list
of three requests busy for 14 cycles, 4n + 2. With that wait and a PORT_WAIT
of 4, the same list stays busy for at most 10 cycles. Once its port can take
its front, a port list therefore empties within max(4, 2k) x (n + 1) cycles
(16(n + 1) with all eight lists loadable), plus the time the tracker needs to
free block-wide resources for each front, whatever the limits of the fronts'
classes.

Link down
---------

Deferred requests are queued requests: on a link down they stay on their lists
and wait for the link, like requests on class lists. The returned-head register
keeps its request. After the link is active again, they return and are granted
as above.

Interfaces
----------

.. list-table::
   :header-rows: 1

   * - Signal
     - From, to
     - Meaning
   * - ``grant_t.kind``
     - scheduler to request queue, tracker, watchdog
     - ``GrantHead`` (a class list head is granted, as before), ``GrantDefer``
       (the class list head is deferred to its port list) or ``GrantReturn``
       (the returned head is granted; ``cls`` and ``dir`` are its own)
   * - ``ret_head_o``
     - request queue to scheduler, registered
     - the returned head (``rq_ret_head_t``: head, class, direction)
   * - ``ret_if_kept_o``
     - request queue to tracker
     - the returned head the scheduler sees in the next cycle if the returned
       head is not granted in this one
   * - ``ret_fit_o``
     - tracker to scheduler, registered
     - fit flags of the returned head (``head_fit_t``)
   * - ``port_busy_o``
     - request queue to scheduler, registered
     - per port and direction: the port list holds requests or the returned
       register holds one of its requests
   * - ``port_drain_o``
     - request queue to scheduler, registered
     - per port and direction: busy, and the port can take its list's front
   * - ``defer_ok_o``
     - request queue to scheduler, registered
     - a deferral made in this cycle finds the append slot free
   * - ``refill_req_o``
     - request queue to scheduler, registered
     - make no class grant or deferral in this cycle
   * - ``port_room_o``
     - tracker to request queue, registered
     - per port: free PORT_CAP lines (saturating at the largest read), free
       streaming lines (saturating likewise) and write tags below the cap
   * - ``port_take_o``
     - tracker to scheduler, registered
     - per port and direction (bit 2p + d): the port took a response in the
       cycle before, a read line for reads, a B or an atomic's R for writes
   * - ``class_limited_o``
     - scheduler to request queue, registered
     - per class: over its max-rate cap or congestion limit (never set in FIFO
       mode), for peer list fronts only
   * - ``head_fit_t.cap`` of a write head
     - tracker to scheduler
     - flag e set: the port's write tags plus one plus e stay within its
       WRITE_TAGS cap (it was tied to zero for writes)

The returned-head register is cleared at the end of the cycle of its grant,
and ``port_busy_o`` and ``port_drain_o`` are registered from the next state of
the lists and the register, so a returned grant in cycle t shows in them in
t + 1. A deferral in cycle t is appended in t + 1 and shows in t + 2, so the
scheduler forwards its own deferral in flight: for one cycle it counts the
deferred head's port and direction as busy. ``port_room_o`` in cycle t
includes every grant of cycle t - 2 and earlier, and the request queue takes
a returned grant of cycle t - 1 off it (a returned grant in cycle t leaves the
register busy, so no load can meet it).

Registers
---------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x160 + 4i
     - PORT_HDR_CAP[i], i < 4
     - RW
     - 0x00400080
     - READS [9:0], WRITES [25:16]
   * - 0x170 + 4i
     - PORT_LIMIT[i], i < 4
     - RW
     - 0x00200020
     - BLOCKS [7:0], WRITE_TAGS [23:16]
   * - 0x180
     - PORT_WAIT
     - RW
     - 0x00000400
     - CYCLES [15:0]
   * - 0x184
     - DEFER_STATUS
     - RO
     - live
     - PORT_BUSY [7:0] (bit 2p + d, d = 0 for reads), RETURNED [8]
   * - 0x490 + 4i
     - DEFERRALS[i], i < 8
     - RO
     - 0x00000000
     - COUNT [31:0]

A cap of zero would stop the port for good, so a write that leaves READS or
WRITES under 16, BLOCKS under 16 or WRITE_TAGS under 1 stores that floor (a
burst of 16 pieces must always fit), and a PORT_WAIT under 16 stores 16. A new cap is in force within five cycles;
a lowered cap never takes anything back, it only stops new reservations or
grants until the port's count is below it.

Checks
------

Assertions in the request queue: a request is in exactly one list or the
returned register (entry ownership bits), a port list holds only requests of
its own port and direction, a deferral and an append never write the link RAM
in the same cycle, no per-port count goes above its cap or below zero. In the
scheduler: no class head of a busy, non-draining port and direction is granted
unless it passes the list,
a deferral for the port is made only of a head whose port and direction has
aged to PORT_WAIT or whose port list is busy, an age is zero after its list has
emptied, and the returned head is granted only when its corrected status fits.

Flip-flops
----------

.. list-table::
   :header-rows: 1

   * - State
     - Unit
     - Flip-flops
   * - eight port lists: head entry and summary, tail entry, state
     - request queue
     - about 560
   * - returned-head register
     - request queue
     - about 75
   * - per-port header and block counts, block port map
     - request queue
     - about 370
   * - eight 16-bit stall ages with their flags, class limit flags
     - scheduler
     - about 150
   * - 7 more bits in each max-rate and congestion level, for the debt of
       returns past the limits
     - scheduler
     - 112
   * - eight 16-bit counts of held deferred fronts, due and event flags
     - watchdog
     - 144
   * - per-class held and loaded front flags, per-list peer-limited flags
     - request queue
     - 24
   * - per-port write tag counts, returned-head fit flags and shown head,
       response taken flags
     - tracker
     - about 90
   * - caps, PORT_WAIT, DEFERRALS counters
     - registers
     - about 450

With port isolation ``make flops`` counts 57,674 flip-flops, about 1,850 more
than the 55,828 before it, which leaves about 2,300 under the limit for
per-peer congestion state. The
per-peer plan keeps its rates and stamps in a register-file macro for that
reason.
