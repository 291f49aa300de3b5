Scheduler, watchdog and congestion control
==========================================

The scheduler picks at most one request per cycle from the sixteen list heads
of the request queue (a read list and a write list for each of the eight
classes) and hands it to the tracker. It is ``tl_sched``, with its rate
buckets in ``tl_sched_rates``. Two small units feed it: the starvation
watchdog ``tl_watchdog``, which tells it which classes have waited too long,
and the congestion controller ``tl_cc``, which gives it a rate limit per
class.

The grant is combinational. In the cycle of the decision the scheduler looks
at the heads and at the tracker's status for each head, and drives
``grant_o``. The request queue pops the granted head at the end of that cycle,
the tracker debits its tag count and loads the room debit, and the deficits,
round-robin pointers and the watchdog move, so in the next cycle both the new
head and its status already reflect the grant. One class can therefore be
granted in every cycle. How the logic after the decision was kept short is
described in the timing section of the specification.

Candidates
----------

A head can be granted when it is valid, the tracker reports ``tag_ok`` and
``room_ok`` for it, the link is active and the tracker is ready. We call such
a head eligible. A head can also be held back by the watchdog reservation
described below.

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

Every cycle the first level that has a candidate makes the grant.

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
   * - 2, min rate
     - a class holding min-rate tokens that is under its cap and congestion
       limit
     - round robin
     - as far as zero
   * - 3, DRR
     - a ready class (see below); in strict-priority mode only classes of the
       lowest group that has a class under its limits
     - round robin
     - full cost

Each level has its own round-robin pointer, which moves only when that level
makes the grant.

Deficit round robin
-------------------

Each class has a deficit in bytes. A class is ready when it is eligible, under
its max-rate cap and congestion limit, and its deficit covers the cost of its
candidate. A DRR grant subtracts the cost from the deficit.

A round ends in a cycle in which no class is ready, no watchdog or min-rate
grant is made, at least one class is eligible and under its limits, so that it
is short only of deficit, and no class under its limits still has deficit for
its candidate. In that cycle every backlogged class whose
deficit is below the cost of its head gets its quantum (the quantum register
times 64 bytes). No grant is made in a round-end cycle. A class whose heads
are both empty drops its deficit to zero.

Cycles in which every backlogged class waits for a tag or for room give no
quantum, because no class is eligible then. Without that rule a class with
some deficit left that is blocked by the tracker would lose its share to
classes that keep collecting quanta. For the same reason the round waits for a
class that has deficit left but waits for a tag or room, until it is granted
or passes its DRR turn on (see below). A class that is capped, or that passed
its turn on, does not keep the round from ending, so the other classes never
idle behind it for longer than one turn.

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
head cost, which is at most 256 bytes, so every deficit stays between zero
and its quantum plus 256 bytes. An assertion checks that bound in every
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
every grant of its class, including watchdog and min-rate grants. The level
is kept between -512 and +512 bytes, so an idle class can burst at most two
full requests. An inactive bucket sits at zero.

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
backlogged (either head valid) without being granted. A grant of the class or
an empty class restarts the count. In the cycle after the count reaches
``threshold`` the class is expired, and it stays expired until it is granted.
Each expiry gives one pulse on ``status_o.expire_evt`` for the counters and
the interrupt. The count saturates at its 16-bit maximum.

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
it, for the grant and byte counters.

Verification
------------

The unit testbench ``dv/unit/sched/tb_sched.sv`` runs the scheduler and the
watchdog between a request queue model and a tracker model with a limited
number of tags and response buffer lines and a random response latency. A
rule model written from this chapter checks every cycle: the grant is an
eligible head and the class's older eligible head, an expired class goes
first, the reservation holds, a DRR grant goes to a ready class, no class
that could go is left without a grant, the deficits match, the shadow apply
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

The testbench keeps the live sequence numbers within half their range, as the
wrap-around compare needs, by holding back new requests. With starved classes
this needs short lists (one entry per starved class), because a head that
waits for its watchdog ages by the threshold while the other classes take new
sequence numbers. Note that with the default threshold of 4,096 cycles a head
can wait far longer than 512 enqueues, so the compare can then pick the
younger of a class's two heads, or the wrong head in FIFO mode. Neither breaks
a rule of AXI, because the read and write lists carry different channels.
