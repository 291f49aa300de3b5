Scheduler, watchdog and congestion control
==========================================

The scheduler picks at most one request per cycle from the sixteen list heads
of the request queue (a read list and a write list for each of the eight
classes) and hands it to the tracker. It is ``tl_sched``, with its rate
buckets in ``tl_sched_rates`` and its share of port isolation (the PORT_WAIT
counts and the choice of a deferral) in ``tl_sched_defer``. The view of the
heads is placed in
``tl_sched_heads``, which corrects the heads and their status for the grant
in flight, orders them by age, works out which can be granted and names the
candidate of each class. The deficits, the round end and the DRR turn are
kept in ``tl_sched_drr``. The round robins of the grant levels, the search for
the oldest head in FIFO mode and the select of the granted head are in
``tl_sched_grant``. Two small units feed the scheduler: the starvation
watchdog ``tl_watchdog``, which tells it which classes have waited too long,
and the congestion controller ``tl_cc``, which gives it a rate limit per
class.

The grant is decided from registers. In the cycle of the decision the
scheduler reads the list heads, the fit flags, tag levels and ready levels
that the tracker registered for those heads in the cycle before, and its own
state. The flags cannot yet show the grant of the cycle before, so the
scheduler keeps that grant in its in-flight register and takes it off the
flags itself. The request queue registers the grant and pops the head in the
next cycle, so for the list granted in the cycle before the scheduler looks
at the entry behind the head. The tracker takes the grant into its link
registers, and the deficits, round-robin pointers and the watchdog move. One
class can therefore be granted in every cycle. The section on the grant pipeline below
gives the stages and the corrections.

Candidates
----------

A head can be granted when it is valid, its status (see the grant pipeline
below) has ``tag_ok`` and ``room_ok`` set, the link is active and the tracker
is ready. We call such a head eligible. A head can also be held back by the
watchdog reservation described below.

Each class offers one candidate. When both of its heads are eligible, the
older one by enqueue sequence number goes first. When only one is eligible,
that one goes, so a write never waits behind a read that has no tag or no
response room, and the other way round. The sequence numbers are
``EnqSeqWidth`` bits wide and compared with wrap-around (the sign of their
difference), which is correct as long as the live entries span less than half
of the sequence range.

Every request is charged its ``cost`` in bytes: a read its response bytes, a
write its data bytes and an atomic both.

Grant order
-----------

Every cycle the first level that has a candidate takes the grant slot. The
returned head and the deferrals are described in the section on port
isolation below.

.. list-table::
   :header-rows: 1

   * - Level
     - Who can go
     - Choice among them
     - Deficit charge
   * - 1, watchdog
     - an expired class with an eligible head, whatever its deficit, cap,
       congestion limit or min-rate tokens
     - round robin; in strict-priority mode only the lowest group among the
       expired classes takes part
     - as far as zero
   * - 2, returned head
     - the returned head of the request queue, when it fits by the
       block-wide flags
     - the only one
     - as far as zero
   * - 3, deferral
     - a deferrable class list head (not a grant, nothing reaches the
       tracker)
     - round robin over the sixteen list heads
     - none
   * - 4, min rate
     - a class holding min-rate tokens that is under its cap and congestion
       limit
     - round robin
     - as far as zero
   * - 5, DRR
     - a ready class (see below); in strict-priority mode only classes of the
       lowest group that has a class under its limits
     - round robin
     - full cost

Each level has its own round-robin pointer, which moves only when that level
makes the grant. In FIFO mode the oldest eligible head takes the place of
levels 4 and 5.

Deficit round robin
-------------------

Each class has a deficit in bytes. A class is ready when it is eligible, under
its max-rate cap and congestion limit, and its deficit covers the cost of its
candidate. A DRR grant subtracts the cost from the deficit. We call a class
that is eligible and under its max-rate cap and congestion limit a contender.
A ready class is a contender whose deficit covers its candidate.

A round ends in a cycle in which no class is ready, no watchdog or min-rate
grant is made, at least one class is a contender, so that it is short only of
deficit, and no class under its limits still has deficit for
its candidate. In that cycle every backlogged class whose
deficit is below the cost of its head gets its quantum (the quantum register
times 64 bytes). A class whose heads all wait for their port lists has no live
candidate and gets nothing, because comparing the deficit with a head that is
not scheduled would add a quantum at every round end. The same cycle grants, by the DRR round robin, among the
classes in scope and under their limits whose refilled deficit covers their
candidate, and the winner's deficit becomes its refill less the cost. Only a
round end that applies new quanta from the shadow registers grants nothing. A
class whose heads are both empty drops its deficit to zero.

For example, with the reset quanta (256 bytes) and one class of 64-byte reads
backlogged, the class is granted four times from its deficit and once more in
the round-end cycle, so it is granted in every cycle. The unit tests
``gp_reads_reset_quanta`` and ``gp_writes_reset_quanta`` measure 1,000 grants
in 1,000 cycles with 249 round ends.

Cycles in which every backlogged class waits for a tag or for room give no
quantum, because no class is eligible then. Without that rule a class with
some deficit left that is blocked by the tracker would lose its share to
classes that keep collecting quanta. For the same reason the round waits for a
class that has deficit left but waits for a tag or room, until it is granted
or passes its DRR turn on (see below). The same holds for a class held by a
draining port (see Heads held by their port). A class that is capped, or that
passed its turn on, does not keep the round from ending, so the other classes
never idle behind it for longer than one turn.

For example, with quanta 8, 4, 2 and 1 for four backlogged classes (512, 256,
128 and 64 bytes per round) and 256-byte requests, the fourth class is short
for three rounds and sends one request every fourth round, and over many
rounds the byte shares come out as 8:4:2:1.

The DRR turn
~~~~~~~~~~~~

A class whose deficit covers its head but which waits for a tag or for room
would lose its share to classes whose smaller requests fit whatever frees
first. The scheduler therefore gives the DRR turn to one such class (round
robin among them, registered), and the class keeps the turn while its deficit
covers a valid head and it is under its limits. While the turn holder has no
eligible head, it holds what it waits for exactly as an expired class does
(see the watchdog below): no other class gets a tag of that kind, or a request
with ``shared_room`` set. When the turn holder is ready, it is granted ahead
of the round robin. The turn gives no quantum, so a round still ends only on
a class that is eligible and short of deficit.

A turn holder that waits ``TurnWaitCycles`` (1,023) cycles without a grant
passes the turn on and takes no turn again before its next grant. This bounds
the stall that a head which can never fit (for example a read above the
port's cap) imposes on the other classes to one wait, in ``sched_turn_unfit``
1,023 cycles. The wait is well above a response round trip, so in normal
operation the turn ends by a grant.

For example, with weights 8:4:2:1:1:1:1:1, 40 lines of room and reads of 1 to
256 bytes, class 0 (mostly 4-line reads) takes the turn while it waits for
four lines. The classes with one-line reads may not take the lines that free
meanwhile, and once four are free class 0 is granted. Without the turn, class
0 got 24% of the bytes against a weight share of 42%. With the turn alone,
rounds still ended while a class with deficit left waited for room, and the
shares were off by up to 3.7% (``make coverage``, seed 1). With the round
also waiting for that class, every class is within 0.7% of its share
(``make test``, seeds 1 to 3). The held room is idle while it collects, which
in that test costs 19% of the granted requests (9,725 against 12,069 in
100,000 cycles, seed 1).

Watchdog and min-rate grants charge the deficit only as far as zero. A new
quantum from the shadow registers clamps the deficit to the new quantum plus
256 bytes when it is applied. A quantum is only added to a deficit below the
head cost, which is at most 256 bytes, and a round-end grant takes the cost
off again, so every deficit stays between zero and its quantum plus 256
bytes. An assertion checks that bound in every
cycle.

Strict priority and FIFO
------------------------

In strict-priority mode each class belongs to one of eight groups. The lowest
group with a class under its cap and congestion limit runs DRR among its own
classes, and its round ends as above with quanta only for the classes of that
group. Higher groups run only when the lower ones have nothing that can go.

FIFO mode is meant for bring-up. The oldest eligible head over all sixteen
wins, and deficits, buckets and limits are ignored. The deficits are left as
they are. The watchdog level still comes first.

Rate buckets
------------

Each class has three buckets, all in bytes with eight fraction bits:

.. list-table::
   :header-rows: 1

   * - Bucket
     - Rate
     - Active when
     - Effect
   * - min rate
     - ``min_rate``
     - ``min_rate`` is not zero
     - the class holds tokens while the level is zero or above
   * - max rate
     - ``max_rate``
     - ``max_rate`` is below ``RateOne``
     - the class is under its cap while the level is zero or above
   * - congestion
     - ``cc_rate_i``
     - ``cc_rate_i`` is below ``RateOne``
     - the class is under its congestion limit while the level is zero or
       above

Rates are fractions of the current link bandwidth, where ``RateOne`` (1024)
is the full rate. Every cycle each active bucket gains its fill, the rate
times the link's bytes per cycle at the current width, and loses the cost of
every grant of its class, including watchdog, min-rate and returned grants.
The level stays at or below +512 bytes, so an idle class can burst at most two
full requests. The max-rate and congestion levels stay at or above
-(128 KiB + 512) bytes, enough for the cost of every request the queue can
hold, so the debt of grants made past the class's limits (deferred requests
that return whatever the limits, among them) is repaid in full before the
class is under its limits again. The min-rate level stays at or above -512
bytes, so a class that took more than its minimum soon holds tokens again. An
inactive bucket sits at zero.

.. list-table::
   :header-rows: 1

   * - Width
     - Link bytes per cycle
     - Fixed-point value
   * - x4
     - 55.6 (64 x 125 / 144)
     - 14222
   * - x2
     - 27.8
     - 7111
   * - x1
     - 13.9
     - 3555

The 24 fills come from one 11 x 14 bit multiplier that sweeps over all
classes and buckets without stopping, one product per cycle. A width change,
a newly applied rate or a new congestion rate therefore reaches every fill
within 26 cycles. The cost of a grant reaches the buckets one cycle after the
grant, which keeps the bucket arithmetic off the grant path. A class can thus
be granted once more just after its level went negative, and it repays that
before its next grant, so the long-term rate is exact.

Watchdog
--------

For each class the watchdog counts the cycles in which the class is
backlogged (either head valid) without a change of its list heads. A grant or
a deferral of one of its heads, or an empty class, restarts the count. A grant
of the returned head does not, because no class list moves. In the cycle after the count reaches
``threshold`` the class is expired, and it stays expired until it is granted.
A deferral of an expired class's head leaves the class expired and its count
running, because the class has still not been served. Otherwise every further
head of the class that waits for the same busy port list would wait a whole
threshold again.
Each expiry gives one pulse on ``status_o.expire_evt`` for the counters and
the interrupt. The count saturates at its 16-bit maximum.

A second count per class times the deferred fronts of the class that a limit
holds in per-peer mode: a peer list front whose peer is limited or whose class
is over its limits, or a port list front whose peer is limited. It rises in
every cycle in which such a front exists, and restarts when none does or when
one of them is loaded past its limits. Once it reaches ``threshold`` the
class's held fronts are due. The request queue then treats them as free and
takes them ahead of its round robins, and the first one it loads restarts
the count. A class whose peer sits at rate 0 for good therefore gets one deferred
request back per threshold, as a class at rate 0 gets one grant per threshold
from its class head. Each time a class becomes due gives one pulse on
``status_o.front_evt``. WD_EXPIRIES and the watchdog interrupt count it as an
expiry, so a head expiry and a due class in the same cycle count two.

While an expired class waits only for a tag or for response buffer room, no
other class may take that resource, so freed tags and room collect for it.
The class whose DRR turn it is gets the same hold.
Concretely, when an expired class has no eligible head:

* if a valid read head lacks a read tag, no other class gets a read;
* if a valid write head lacks a write tag, no other class gets a write or an
  atomic;
* if a valid head lacks room, no other class gets a request whose status has
  ``shared_room`` set.

This applies at every level, so a large read of an expired class cannot be
starved by small reads of other classes that take each response buffer line
as it frees. A granted expired class waits at most its threshold plus the time
the tracker needs to free what it waits for, plus one cycle for each other
expired class ahead of it in the round robin.

The watchdog looks at the class as a whole. A read head that waits for room
while younger writes of the same class keep being granted does not expire its
class.

Port isolation
--------------

A port whose R or B channel stalls must hold up only its own traffic. The
scheduler's part in this is to notice a class list head that its own port
holds, to take such a head off its class list after PORT_WAIT cycles (a
deferral), to send every later head of that port and direction after it, and
to grant the returned head that the request queue brings back from the port
lists. The lists themselves, and the choice of the returned head, belong to
the request queue.

Heads held by their port
~~~~~~~~~~~~~~~~~~~~~~~~

A head is held by its port when it lacks room under one of its port's caps,
whatever block-wide resource it lacks as well. For a read this is a read that
cannot stream and whose cap flag is clear. For a write or an atomic it is the
write cap flag, which the tracker now sets when the port's write tags in use
plus one plus e stay within its WRITE_TAGS cap. A write or atomic of the same
port in flight selects flag 1, as a read in flight selects the read cap flag
by its lines. The write cap flag is now part of a write head's ``room_ok``.

A head held by its port holds only against its own port. When its class is
expired or holds the DRR turn, no other class gets a head of that port and
direction that would take the same cap (a read with ``shared_room`` set, or
any write), and the heads of the other ports go on as usual. The hold is
formed from pairs of heads whose ports match, compared from the head
registers, so only the waiting flags pass through it late in the cycle.

A class whose candidate is held by its port, or is kept back only by such a
hold of another class, keeps the DRR round from ending like any other class
that has deficit left, as long as the stall age of that port and direction
(see Stall ages and PORT_WAIT) is below PORT_WAIT / 4. A port that drains
normally stays far below that, and its classes then get exactly their quanta.
If we let the round end past them, a class of the same port with a small
quantum would get a new quantum in every short round and take far more than
its share. Once the age has reached PORT_WAIT / 4 the port counts as stalling,
and its held classes no longer keep the round, so the classes of the other
ports do not idle behind it while it ages on to PORT_WAIT. The second case
matters there, because one class with a small read on a stalled port would
otherwise keep the round, and with it every other port, waiting
(``sched_port_hold`` found this). With the reset PORT_WAIT of 1,024 a port
stops keeping the round after 256 cycles of holding a due head without taking
a response.

A turn holder whose candidate is held by its port keeps the turn without
counting towards ``TurnWaitCycles``, until the head is granted or deferred,
whatever its port's age.

Busy and draining port lists
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The request queue registers ``port_busy_i`` and ``port_drain_i`` per port
list (index 2 x port + direction, reads 0). A deferral of cycle t shows in
``port_busy_i`` only in t + 2, so the scheduler keeps its own deferrals for
one cycle (``sent_q``) and counts that list as busy in t + 1. A head whose
list is busy waits: it is neither granted nor deferred, takes no turn, forms no
hold and does not keep the round from ending. We call the other valid heads
live. A waiting head becomes deferrable when its class has expired, or when its
list does not drain and either the age of its port and direction has reached
PORT_WAIT, a peer limit holds the list's front (``port_limited_i``) or peer
limits are on. Outside per-peer mode a port held at its caps by ordinary
saturation takes responses, so its age stays below PORT_WAIT, its heads wait
and its list only shrinks.

Stall ages and PORT_WAIT
~~~~~~~~~~~~~~~~~~~~~~~~

Each port and direction has a 16-bit stall age (``age_q``, index 2 x port +
direction, as for the port lists). The age rises by one in a cycle in which
some live class list head of that port and direction is held by its port and
its class is due, or, while ``reached_q`` is clear, in which the port list is
busy and not draining and no peer limit holds its front (``port_busy_i``,
``port_drain_i`` and ``port_limited_i``). The second term
stops at PORT_WAIT, so one response taken after a stall brings the age below
it again. A class is due when it is expired, or when it is in scope,
under its max-rate cap and congestion limit and its deficit covers the head,
or, in FIFO mode, when the head is the oldest live head. In strict priority
the scope for the age is the lowest group with a class under its limits that
is either eligible or held by its port, because a held class of the lowest
group is never in the DRR scope. Such a class, outside the DRR scope, is due
without the deficit test, since no round end of another group gives it a
quantum. For the same reason a class in scope is due without the deficit test
in a cycle in which no class is a contender, because then no round can end.
Expired classes, the returned head and deferrals can still go in such a cycle.

The tracker registers ``port_take_i`` per port and direction: the port took a
read line, or for writes a B or an atomic's R, in the cycle before. In a cycle
with ``port_take_i`` set the age falls by 8, after the rise of the same cycle,
and stops at zero. The age saturates at 65,535. It restarts at zero in the
cycle in which its port list is no longer busy after having been busy, with
our own deferral in flight (``sent_q``) counted as busy. The table gives the
steps.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cycle
     - Next age
   * - port list emptied after a busy spell
     - 0
   * - held and due head, or stuck list below PORT_WAIT, no response taken
     - age + 1
   * - response taken, neither of those
     - age - 8, at least 0
   * - both
     - age + 1 - 8, at least 0
   * - neither
     - age

The comparisons with PORT_WAIT and PORT_WAIT / 4 are registered per port list
(``reached_q`` and ``stalling_q``). The first decides deferrals and the second
the round end above. The PORT_WAIT comparison is such that
a port that held a due head for PORT_WAIT cycles without taking a response
makes its held heads deferrable in the next cycle. For example, with PORT_WAIT
at 300, a read held from cycle 100 on in a class that stays due, on a port
that takes nothing, is deferred in cycle 400, provided no higher level takes
that slot. In the cycle of a restart both registered flags are masked,
because they still show the age before the drain. The flags of a list are
selected by the head's port, a 4-to-1 select from registers, so the ages
themselves stay off the path to ``grant_o``.

With eight classes sharing one port at its caps, the port takes a line in
nearly every cycle while the heads wait their turn, so its age stays at zero.
A port whose R is taken in bursts of 30 cycles between stalls of 1,000 gains
about 715 per stall and loses 240 per burst, so it is deferred in its second
stall.

Deferrals
~~~~~~~~~

A head is deferrable for its port when it is held by its port and the age of
its port and direction has reached PORT_WAIT, or when it waits for its busy
list under the rules above. At most one head is
deferred per cycle, round robin over the sixteen heads. A deferral is made
only with ``defer_ok_i`` set and ``refill_req_i`` clear, and only when no
watchdog grant and no returned grant takes the slot. It is driven on
``grant_o`` with ``kind`` set to ``GrantDefer`` and ``stream`` clear. It needs
neither the link nor the tracker, charges no deficit and no rate bucket,
restarts the class's watchdog unless the class has expired, and ends no DRR
round. ``status_o.defer``
repeats it for the DEFERRALS counters. All of this holds in every mode, FIFO
included.

With ``refill_req_i`` set the scheduler makes no class grant and no deferral
in that cycle. The returned head may still be granted.

The returned head
~~~~~~~~~~~~~~~~~

``ret_head_i`` and its fit flags ``ret_fit_i`` get the same corrections for
the grant in flight as the class heads, but the head is granted on the
block-wide flags alone: the tag level, the streaming flags and the shared
flags, with both cap flags ignored. The request queue loaded it only when its
port could take it, and a cap lowered after the load must not keep the
register. When it fits, the link is active and the tracker is ready, and no
watchdog grant is made, it is granted with ``kind`` set to ``GrantReturn``
and its own class and direction. In the cycle after its grant the scheduler
treats the returned head as empty, because the request queue clears it at
the end of the grant cycle.

A returned grant charges its class's deficit only as far as zero (not in FIFO
mode) and the rate buckets in full, counts as a grant in ``status_o`` and
does not restart the watchdog. A returned head that lacks room holds it as an
expired class does: no class head with ``shared_room`` set is granted. In turn
a room hold of an expired class or the turn holder keeps a returned read back.
No DRR round ends in a cycle taken by a returned grant.

Assertions in the scheduler check that no head of a busy or draining port
list is granted, that a deferral is made only of a deferrable head with
``defer_ok_i`` set, that no class grant or deferral is made with
``refill_req_i`` set, and that the returned head is granted only when its
corrected block-wide status fits.

The scheduler registers ``class_limited_o`` per class, set while the class is
over its max-rate cap or congestion limit and clear in FIFO mode, for the
request queue's peer list fronts.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Port
     - Type
     - Meaning
   * - ``cfg_defer_i``
     - ``cfg_defer_t``
     - PORT_WAIT, at least 16 by the registers
   * - ``ret_head_i``
     - ``rq_ret_head_t``
     - the returned head with its class and direction, registered
   * - ``ret_fit_i``
     - ``head_fit_t``
     - fit flags of the returned head, registered by the tracker
   * - ``port_busy_i``, ``port_drain_i``
     - 8
     - per port list: busy, and busy with a front its port can take
   * - ``port_limited_i``
     - 8
     - per port list: busy with a front that its peer's limit holds
   * - ``port_take_i``
     - 8
     - per port list: the port took a response of that direction, registered
       by the tracker
   * - ``defer_ok_i``
     - 1
     - a deferral in this cycle finds the append slot free
   * - ``refill_req_i``
     - 1
     - no class grant and no deferral in this cycle
   * - ``class_limited_o``
     - 8
     - per class, over its cap or congestion limit, registered
   * - ``grant_o.kind``
     - ``grant_kind_e``
     - ``GrantHead``, ``GrantDefer`` or ``GrantReturn``

The stall ages, their registered PORT_WAIT and PORT_WAIT / 4 flags and busy
flags, the deferral pointer, the deferral in flight and the class limit flags
hold about 190 flip-flops. ``make flops`` counts 1,528 flip-flops in the
scheduler, 329 fewer than with the sixteen PORT_WAIT counts and the per-head
counts they replace, and 57,674 for the whole design.

The unit synthesis (``make tools-pnr-synth-tl_sched``) estimates that the
clock is missed by 149 ps after layout, against 63 ps for the scheduler
before this change by the same estimate. The latest path still starts at a
list head and ends at ``grant_o.dir``. The per-port holds, the class held
test of the round end and the last select of the returned head and the
deferral lengthen it. The deferrable mask, the busy and draining heads and the
returned head's status are all formed from registers beside that path.

Congestion controller
---------------------

``tl_cc`` keeps an issue rate per class, starting at full rate. A marked
response (``mark_valid_i`` with its class) is registered first and then lowers
its class's rate by rate >> ``shift``, but only when at least ``window``
cycles have passed since the last decrease of that class. Any mark, also one
inside the window, restarts the class's period count. After ``period`` cycles
without a mark the rate rises by ``step``, up to full rate. The rate never
goes below ``min_rate``. With ``enable`` low every rate is held at full rate
and the counts are cleared, so the scheduler's congestion buckets are
inactive. ``status_o`` shows every mark and the current rates.

Shadow registers
----------------

The scheduler runs on its own copy of mode, quanta, groups and rates. The
register block drives the new values on ``cfg_i`` with ``update`` set and
keeps ``update`` set until ``cfg_applied_o`` pulses. The scheduler copies
``cfg_i`` at a round boundary, which is a round-end cycle, a cycle in which
no class is backlogged, a cycle in which the link is not active, or any cycle
in FIFO mode. ``cfg_applied_o`` pulses in the next cycle, and ``update`` is
ignored in that cycle, because the register block clears it only then.

At a round end with a pending update, the new quanta are the ones added, and
every other deficit is clamped to its new quantum plus 256 bytes.

The copy resets to DRR mode, quantum 4 (256 bytes) for every class, class i
in group i, no minimum rate and no cap. These are also the register reset
values.

Status
------

``status_o`` repeats every grant (class, direction and cost) one cycle after
it, for the grant and byte counters. A grant of the returned head counts like
any other. A deferral sets ``defer`` in place of ``valid``, for the DEFERRALS
counters.

Grant pipeline
--------------

A grant in cycle t is prepared in cycle t-1. In that cycle the request queue
offers, for each list, the head the scheduler will see in t if the list is not
granted in t-1 (``head_if_kept_o``) and the head it will see if it is
(``head_if_popped_o``). The tracker works out the fit flags of both from its
own registers, and at the end of t-1 it registers the set of the head that
the list will really show, which it picks with the grant of t-1. With the set
it registers the port, ID, atomic flag and ``lines_m1`` of that head, from
which it takes the granted head in t. Its tag and ready levels are registered
in the same cycle. In cycle t the scheduler reads only registers: the heads,
these flags and levels, the watchdog's expiry, the congestion rates and its
own state.

The grant itself carries only valid, class, direction and home
(``grant_t``). Every unit that reads it either registers it first or puts no
more than a select in front of its flip-flops. The request queue registers
it and pops the list in the next cycle, so in cycle t its head registers still
show the head granted in t-1. It therefore offers the entry behind each head
as well (``head_next_o``), and the scheduler and the watchdog take that one
for the list of the grant in flight. To have the entry two behind the shown
head ready for the tracker in every cycle, each list is kept as three parts
(see the request queue chapter).

The tracker already forwards the grant in its link stage into the flags it
works out, so the registers that the scheduler reads in t show every grant up
to t-2. They miss the grant of t-1, which the scheduler holds in its in-flight
register ``inflight_q`` and takes off the flags itself. They also miss the
room returned and the tags retired in t-1, which show one cycle later.
Returns and retirements only ever add room, tags or idle IDs, so seeing them
late can hold a head back for a cycle but never overdraws anything.

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - Stage
     - Reads
     - Registers at the end of the cycle
   * - F, cycle t-1
     - tracker: both offered heads of each list, room levels, debit
       registers, ID busy bits, link stage, free tag counts, message FIFO
       count, and the grant of t-1 to pick between the two offered heads
     - tracker: ``head_fit_o`` of the head each list shows in t,
       ``tags_free_o``, ``ready_o``
   * - G, cycle t
     - scheduler: ``head_i``, ``head_fit_i``, ``tags_free_i``,
       ``trk_ready_i``, ``inflight_q``, deficits, buckets, pointers, turn,
       watchdog expiry
     - request queue: pop register. Tracker: tag count, the granted head and
       its home into the link stage. Scheduler: ``inflight_q`` (with the
       granted head's port, ID and lines), deficits, pointers, turn, status
       and bucket charge. Watchdog: counts and the list in flight.
   * - L, cycle t+1
     - tracker: link stage, with the room debit taken from the registered
       grant. Request queue: the list's head entry, for the pop, the header
       RAM read and the link RAM read
     - ID table and chain, room counts with the debit. Request queue: list
       state after the pop
   * - S, cycle t+2
     - tracker: popped entry on ``pop_o``
     - message FIFO, tag tables

Each stage takes the next grant in the next cycle, so the F stage of one
grant is the G stage of the grant before it. The L and S stages are the ones
described in the tracker chapter and do not change.

Corrections for the grant in flight
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``inflight_q`` holds the grant of the previous cycle: valid, class,
direction, home, port, ID and lines (``lines_m1`` plus one for a read, one for an atomic). Each
fit field of the tracker is a window of five flags, where flag e says that
the head fits with e more lines taken first. The scheduler picks the flag
whose e is what the grant in flight took from that buffer, and reads the tag
and ready levels one step further when the grant in flight took one. These
selects are driven from ``inflight_q`` and are settled long before the flags
arrive, and only the compare of the head's port and ID with ``inflight_q``
depends on the head.

.. list-table::
   :header-rows: 1
   :widths: 35 35 30

   * - Grant in flight
     - Correction
     - Without it
   * - any grant of list l
     - the head of l is ``head_next_i``, the entry behind the one the request
       queue still shows
     - the granted head is granted again
   * - a read
     - read heads take ``tag_ok`` from ``read_two``
     - a read is granted with no read tag left
   * - a write or an atomic
     - write heads take ``tag_ok`` from ``write_two``
     - the same with write tags
   * - home in the streaming buffer of port p (a streamed read or an atomic)
     - heads of port p use stream flag e = its lines
     - the streaming buffer is overdrawn
   * - a read with its home in the shared buffer, port p
     - every read head uses shared flag e = its lines, and read heads of port
       p use cap flag e = its lines
     - the shared buffer or the port's cap is overdrawn
   * - a read of port p and ID i
     - a read head of port p and ID i is not the oldest of its ID
     - the second of two reads of one ID streams, and its data can reach R
       before the first one's
   * - any grant
     - the tracker is ready when ``trk_ready_i[1]`` is set
     - the message FIFO can overflow

The status of a head is then formed as follows, with e taken from the table
above (zero when nothing is in flight or the grant in flight took nothing from
that buffer).

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Field
     - Read head
     - Write head
   * - ``tag_ok``
     - ``read_two`` if a read is in flight, else ``read_one``
     - ``write_two`` if a write or atomic is in flight, else ``write_one``
   * - oldest
     - ``idle``, and no read of the same port and ID in flight
     - not used
   * - ``room_ok``
     - oldest and ``stream[e]``, or ``shared[e]`` and ``cap[e]``
     - not an atomic, or ``stream[e]``
   * - ``shared_room``
     - not (oldest and ``stream[e]``)
     - 0
   * - home (``grant_o.stream``)
     - oldest and ``stream[e]``
     - atomic

The home travels with the grant, and the tracker debits the buffer that the
scheduler checked. The tracker no longer works out a status of its own in the
grant cycle.

Worked cases
~~~~~~~~~~~~

One class of 64-byte reads, all of port 0 and ID 3, with room to spare. In
cycle 0 head r0 has ``idle`` set and is granted into the streaming buffer. In
cycle 1 head r1, offered as the popped head in cycle 0, still has ``idle``
set, because r0 was not granted when its flags were worked out. r0 is in
``inflight_q`` with the same port and ID, so r1 is not the oldest and goes to
the shared buffer, at shared and cap flag 0 because r0 took streaming lines.
In cycle 2 the flags of r2 were worked out with r0 in the link stage, so
``idle`` is clear, and r1 is in flight as a one-line shared read of port 0.
r2 therefore needs shared flag 1 and cap flag 1, two free lines counted
before r1. From then on the class is granted in every cycle while the shared
buffer and port 0's cap have two free lines and two read tags are free.

One class of 64-byte writes. Writes take no room, and each grant after the
first reads ``write_two``, so the class is granted in every cycle while two
write tags are free.

A list granted three cycles in a row. The head shown in the third cycle is
refilled from the link RAM in the second cycle. The request queue offers it as
the popped head straight from the RAM output, so its flags are registered at
the end of the second cycle, in time.

Two classes whose reads share port 0 and ID 3, granted back to back. The ID
correction looks at port and ID only, so the second read goes to the shared
buffer whatever its class. A read and a write of one class granted back to
back take tags of different kinds, so neither changes the other's tag level,
and only an atomic in flight changes the stream flags of its port.

The last lines of the shared buffer. Three lines are free as the flags count
them, and every port is below its cap. Class 1 is granted a two-line shared read of port 0 in cycle
t. In cycle t+1 a two-line read of port 1 looks at shared flag 2 (four lines
against three, no room) and cap flag 0, because port 1's cap was not touched.
A one-line read of port 1 fits at shared flag 2 and is granted.

An expired class, or the class whose DRR turn it is. The holds are formed from
the corrected status, so a head that lacks room only because of the grant in
flight also holds in that cycle. While an expired class waits for shared room,
no other class is granted a request with ``shared_room`` set, so from the
second cycle of the hold no shared read is in flight and its head reads shared
flag 0. Freed lines reach the flags two cycles after they are returned, one
cycle later than the combinational status did, so each such wait can grow by
one cycle. The same holds for tags.

The port cap. The cap flags come from the tracker's headroom levels. A new
PORT_CAP reaches the levels one cycle after the register changes, and the
decision one cycle after that. The cap correction is made only for a grant
in flight of the head's own port, because a grant of another port does not
use this port's cap.

A link flush. ``ready_o`` is registered from the tracker's next flush state,
so the tracker is not ready from the cycle after ``link_flush_i``, as before.
No grant is made during the flush, so ``inflight_q`` is clear when the link is
active again. The flags go on being worked out through the flush, and a
flushed read keeps its room until its lines are released.

Reset. The new registers reset to no fit, no free tag, not ready and nothing
in flight. The tag and ready levels and the room levels are filled at the end
of the first cycle after reset, and the fit flags at the end of the second. A
write can therefore be granted in the second cycle after reset, as before,
and a read or an atomic from the third.

An append to an empty list. The head kept is offered from the append register
in the cycle of the append, so its flags are registered in time and the new
head is eligible in the cycle it shows, as before.

A retirement. A read that retires in cycle t is seen as idle by the scheduler
in t+2. A read of its ID granted in t+1 goes to the shared buffer, which costs
some room but is never wrong. Before, only a retirement in the grant cycle
itself was missed.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Port
     - Width
     - Meaning
   * - ``tl_req_queue.head_o``, ``tl_sched.head_i``, ``tl_watchdog.head_i``
     - ``rq_head_t`` [8][2]
     - head of each list in the request queue's registers, which still shows
       the head granted in the cycle before
   * - ``tl_req_queue.head_next_o``, ``tl_sched.head_next_i``,
       ``tl_watchdog.head_next_i``
     - ``rq_head_t`` [8][2]
     - the entry behind that head
   * - ``tl_req_queue.head_if_kept_o``
     - ``rq_head_t`` [8][2]
     - head the scheduler sees in the next cycle if the list is not granted in
       this one
   * - ``tl_req_queue.head_if_popped_o``
     - ``rq_head_t`` [8][2]
     - head the scheduler sees in the next cycle if the list is granted in
       this one
   * - ``tl_tracker.head_if_kept_i``, ``head_if_popped_i``
     - ``rq_head_t`` [8][2]
     - the two offered heads, of which the tracker uses port, ID, atomic and
       ``lines_m1``
   * - ``tl_tracker.head_fit_o``, ``tl_sched.head_fit_i``
     - ``head_fit_t`` [8][2], 16 bits each
     - fit flags of the head shown, registered (fields below)
   * - ``tl_tracker.tags_free_o``, ``tl_sched.tags_free_i``
     - ``tags_free_t``, 4 bits
     - at least one and at least two read tags free, and the same for write
       tags, registered
   * - ``tl_tracker.ready_o``, ``tl_sched.trk_ready_i``
     - 2
     - bit k set: the tracker takes a grant while k grants are in flight,
       registered
   * - ``grant_t``
     - 6
     - valid, class, direction and ``stream``, the home of the granted head (a
       read streams, or it is an atomic)

``head_status_i`` of the scheduler, ``head_i`` and ``head_status_o`` of the
tracker and the head copy in the grant are removed, and ``head_status_t``
stays as the scheduler's internal status.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - ``head_fit_t`` field
     - Bits
     - Flag e set (e from 0 to 4)
   * - ``idle``
     - 1
     - no read of the head's port and ID is outstanding or in the link stage
   * - ``stream``
     - 5
     - the head's lines plus e fit the streaming buffer of its port, counted
       after the debit in the link stage (a write head counts one line)
   * - ``shared``
     - 5
     - the head's lines plus e fit the free shared lines
   * - ``cap``
     - 5
     - the port's shared lines in use plus the head's lines plus e stay within
       its cap

For a write head only ``stream`` is used, and the other fields are tied to
zero. The room levels of the tracker grow from 8 to 12 because the largest
index is now the debit in the link stage, plus the head's lines, plus e.

Timing
~~~~~~

Every port of every unit takes the plain budgets of the unit constraints,
666 ps on either side, and the crossing times of the grant path are gone.
That is valid because the scheduler's inputs all leave a register early in
the cycle, and every reader of the grant registers it or puts only a select
in front of its flip-flops. The results below are unit syntheses at the slow
corner (``make tools-pnr-synth-<unit>``), whose slack is the time left beyond
the 222 ps margin of the pre-layout constraints.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Unit
     - Slack beyond the margin
     - Latest path
   * - ``tl_sched``
     - -40 ps
     - ``head_next_i`` (a head's cost) through the deficit compare, the
       candidate and the DRR round robin to ``grant_o.dir``
   * - ``tl_tracker``
     - 6 ps
     - inside the release engine, as before
   * - ``tl_req_queue``
     - 32 ps
     - from the space accounting to ``req_ready_o``
   * - ``tl_watchdog``
     - 918 ps
     - from ``cfg_i`` to the expiry event

The scheduler misses by 40 ps. The deficit and age compares are made for the
head and for the entry behind it before the select of the grant in flight, and
the port and ID compares of the corrections likewise. The DRR turn reads the
same deficit compares rather than comparing its head's cost again. The three
round robins of the grant levels search for a one-hot winner and encode it
after, and the ready and round-end requests of the DRR level are searched
apart from the same pointer, so the test for a ready class comes after the
search. The deficit charge is formed for both directions of a class and picked
after. What is left is the compare of the deficit with the head's cost, the
eligibility and the round robin in series. Closing it needs the compares made
one cycle ahead, which takes the request queue's offered heads as scheduler
inputs.

The readers of the grant were also synthesized once with the grant arriving
at 1,554 ps, the latest time at which the scheduler's output budget lets it
leave, by adding that input delay to the unit constraints for that run only.
``tl_req_queue`` (``pop_i``) met the clock with 32 ps beyond the margin,
``tl_tracker`` (``grant_i``) with 3 ps, its latest path still in the release
engine, and ``tl_watchdog`` (``grant_i``) with 204 ps, its latest path from
``grant_i`` to the wait counts.

Flip-flops
~~~~~~~~~~

The registered grant path added the registers below, and ``make flops``
counted 55,828 for the block with it, before port isolation (57,674 with port
isolation, see the Port isolation and deferral chapter):

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Registers
     - Unit
     - Flip-flops
   * - heads and tails of the third part of every list, and the pop register
     - request queue
     - 835
   * - ``head_fit_o``, the shown heads, ``tags_free_o``, ``ready_o``, the
       room levels from 8 to 12, the free tag copies and the link stage of
       the grant
     - tracker
     - 314
   * - ``inflight_q``
     - scheduler
     - 14
   * - the list in flight
     - watchdog
     - 16

Checks
~~~~~~

The pipeline, with every correction of this section and the tracker's
forwarding of its link stage, is model-checked as described in the Grant
pipeline model section of the Protocol models chapter. In the RTL the tracker
checks every grant against its own counts, which do not depend on the flags:
a tag of the kind is free, the lines fit the buffer of the home and the
port's cap, and a streamed read has no older read of its port and ID
(``GrantStreamOldest_A``). The cap in that check is the one of two cycles
before the grant, as the flags see it. The scheduler keeps its check that a
granted head has ``tag_ok`` and ``room_ok`` in its corrected status. In
simulation ``tl_fit_check`` keeps its own copy of the head that each
registered flag set was worked out for and checks that it matches the head
that the scheduler sees (``FitMatchesHead_A``). The top level instantiates it,
and the grant path testbench binds it to its units.

Verification
------------

The unit testbench ``dv/unit/sched/tb_sched.sv`` runs the scheduler and the
watchdog between a request queue model and a tracker model with a limited
number of tags and response buffer lines and a random response latency. The
tracker model registers fit flags and tag levels without the grant of the
previous cycle, and the queue model pops a cycle late, so the rule model's
status is the scheduler's corrected one. A
rule model written from this chapter checks every cycle: the grant is an
eligible head and the class's older eligible head, an expired class goes
first, the reservation holds, a DRR grant goes to a ready class or, in a
round-end cycle, to a class whose refill covers its head, no class that could
go is left without a grant, the deficits match, the shadow apply
happens at the predicted cycle and the watchdog expires at the predicted
cycle. The model takes the bucket flags from the rate unit, and the tests
check the buckets by the byte rates they allow. ``dv/unit/sched/tb_cc.sv``
checks ``tl_cc`` against a cycle model.

.. list-table::
   :header-rows: 1

   * - Test
     - Setup
     - Result (seed 1)
   * - ``sched_drr_share``
     - weights 8:4:2:1:1:1:1:1, all classes backlogged with mixed reads,
       writes and atomics of 1 to 256 bytes, 100,000 cycles
     - every share within 0.03% of its weight share
   * - ``sched_drr_tags``
     - reads only, 24 read tags, latency 60 to 240 cycles
     - every share within 0.2%
   * - ``sched_drr_room``
     - 256-byte reads, 40 response buffer lines
     - every share within 0.1%
   * - ``sched_drr_room_mixed``
     - reads of 1 to 256 bytes, 40 response buffer lines
     - every share within 0.5%
   * - ``sched_turn_unfit``
     - class 0 sends 4-line reads with 3 lines of room, watchdog out of reach
     - class 0 holds the turn once for 1,023 cycles, every other class served
   * - ``sched_drr_cap``
     - class 0 capped at 1/4, class 2 congestion limit 1/8, at x4 and x2
     - capped rates within 0.2% of the limit, other shares within 0.03%
   * - ``sched_quantum_change``
     - a large deficit clamped, quanta reversed while backlogged, an update
       while the link is down
     - new shares within 0.1%, deficits as predicted
   * - ``sched_strict_watchdog``
     - strict priority, two starved classes expire in the same cycle
     - both served, lower group first, waits within threshold + 64
   * - ``sched_watchdog_room``
     - a class of 256-byte reads among classes of 32-byte reads, 8 lines
     - served after every expiry, waits within threshold + 64
   * - ``sched_fifo``
     - FIFO mode with tag, room and tracker stalls
     - oldest eligible head every cycle
   * - ``sched_min_rate``
     - class 7 with a min rate of 1/4, above its weight share
     - 13.89 bytes per cycle against 13.89
   * - ``cc_rates``
     - random marks, enable toggled
     - rates equal to the model every cycle

The rule model reads the turn holder from the scheduler and applies its hold
and its priority like those of an expired class.

For port isolation the testbench gives each port a read cap and a write tag
cap and can stall a port (nothing of it is released), slow it, or let it take
at most one response per direction in a given number of cycles. Every release
is a response taken, which the testbench drives on ``port_take_i`` in the
next cycle. The queue
model keeps the eight port lists, appends a deferral a cycle late, loads the
returned head round robin with a front that fits its port's caps and whose
class is not limited, and drives ``port_busy_i``, ``port_drain_i``,
``defer_ok_i`` and ``refill_req_i`` with the agreed latencies. A list whose
only request is in the returned register counts as draining. The rule model
checks in every cycle that a deferral is of a deferrable head and a returned
grant fits by the block-wide status, that the levels come in their order, that
no head of a busy or draining list is granted, that the per-port holds keep
their port's heads back and no others, that the returned head is charged only
down to zero, that each stall age equals its own age, and that a round ends
as the rule for held classes in Heads held by their port says. It also
checks ``status_o`` and ``class_limited_o``. The port tests do not check the
wait bound of the watchdog, because a head may wait for its port list to
drain.

.. list-table::
   :header-rows: 1

   * - Test
     - Setup
     - Result (seed 1)
   * - ``sched_port_wait``
     - port 0 stalled at caps of 8 lines and 4 write tags, PORT_WAIT 300,
       12,000 cycles each in DRR, strict priority and FIFO mode, then 12,000
       cycles in DRR with port 0 taking a response per direction every six
       cycles, then class 6 alone on port 0 in group 3 while class 0 of group
       0 starts
     - first heads deferred at exactly PORT_WAIT in each mode (22, 18 and 22
       more behind the busy list), the other ports granted in over 95% of
       the cycles; with responses taken no deferral, 3,494 held and due list
       cycles, largest age 9; port 0 ages to 3,068 while class 6 is due and
       then stops
   * - ``sched_port_age``
     - PORT_WAIT 200, four times: port 0 stalled for 1,000 cycles, draining
       at one response per direction in three cycles, 1,000 cycles more,
       stalled for 100, then one response in six for 1,000 cycles
     - 8,209 rises, 567 falls, 172 cycles with both, 537 falls stopped at
       zero and 8 restarts of a nonzero age as the lists emptied, all equal
       to the model; 8 deferrals at PORT_WAIT, 7 of them exactly at it
   * - ``sched_port_round``
     - PORT_WAIT 400, port 0 at caps of 8 lines and 4 write tags, 12,000
       cycles taking a response per direction every six cycles, then 12,000
       cycles stalled
     - draining: held classes alone keep the round open in 177 cycles, no
       round ends past a held class, largest age 10; stalling: 3 rounds end
       past a held class of port 0, 11,605 grants in 12,000 cycles
   * - ``sched_two_stalled_short``
     - ports 0 and 1 stalled with their read caps (8 lines) filled by class
       7, then classes 0 to 3 send 256-byte reads to port 0 and classes 4 to
       6 to port 1, every quantum 64 bytes, PORT_WAIT 300, 400 cycles
     - no grant and no round end, ages of 301 and 305, one head of each port
       deferred at PORT_WAIT (one of them exactly at it) and 97 more behind
       the busy lists. With
       the deficit test alone (no exception for cycles without a contender)
       both ages stay at zero and the test fails
   * - ``sched_two_stalled_contender``
     - the same, with class 7 sending 1-byte reads to port 2 at the largest
       quantum meanwhile, 600 cycles
     - class 7 granted 599 times, one round end, so the held classes stay
       short of their heads, both ages stay at zero and nothing is deferred
   * - ``sched_port_hold``
     - port 0 slow with a cap of 8 lines, class 7 sends 256-byte reads to
       port 0 only, watchdog 300
     - while class 7 is expired and held (265 cycles), a read of another
       port is granted in every one of them, class 7 granted 127 times
   * - ``sched_returned``
     - port 0 stalls and recovers every 2,000 cycles, PORT_WAIT 100,
       ``defer_ok_i`` at 90% and ``refill_req_i`` at 5%, DRR and FIFO mode
     - 669 returned grants in DRR mode, 269 of them charged down to zero,
       and 604 in FIFO mode

The testbench keeps the live sequence numbers within half their range, as the
wrap-around compare needs, by holding back new requests. With starved classes
this needs short lists (one entry per starved class), because a head that
waits for its watchdog ages by the threshold while the other classes take new
sequence numbers. Note that with the default threshold of 4,096 cycles a head
can wait far longer than 512 enqueues, so the compare can then pick the
younger of a class's two heads, or the wrong head in FIFO mode. Neither breaks
a rule of AXI, because the read and write lists carry different channels.
