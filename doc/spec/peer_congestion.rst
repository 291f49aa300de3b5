Per-peer congestion control
===========================

Congestion at one peer must slow only the traffic to that peer. The
per-class controller cannot do that, because a mark from one peer lowers the
rate of the whole class. We add a second controller with 64 peer entries,
each with its own rate and token bucket, and a head whose peer is over its
bucket is taken off its class list and parked on a deferred list of that
peer. The requests of the same class to other peers then keep their share.
The parking is done by the deferral engine of port isolation, which we
extend from eight port lists to 72 lists in the same link RAM. CC_CTRL
selects off, per class or per peer at run time.

This chapter is the plan of the change, to be reviewed before the RTL is
written. All flip-flop and area figures in it are estimates unless a make
target is named.

Peers
-----

A peer is a 6-bit field of the 10-bit destination node, starting at bit
PEER_FIELD.SHIFT (0 to 4, reset 0). Nodes that differ only outside the field
share a peer entry. This is an area trade against a map of 1,024 nodes, which
would need a 1,024 x 6 table and 1,024 rate entries.

The peer is computed once, at the request queue's enqueue, from the
``dst_node`` of the sub-request, and travels with the entry from then on. A
new SHIFT therefore applies to requests enqueued after the write, and a
request already queued keeps the peer it was charged and deferred under.

.. list-table::
   :header-rows: 1

   * - Where the peer is kept
     - Added bits
     - Cost
   * - summary in the link RAM word (``link_t``)
     - 6, the word goes from 52 to 58 bits
     - none, the four 128 x 64 macros have the room
   * - header RAM word, for ``pop_o`` and the tracker
     - 6, from 133 to 139 bits
     - none, three columns of 64 bits
   * - ``rq_head_t`` of the 48 class part heads
     - 6 each
     - 288 flip-flops
   * - port list heads, returned-head register, returned grant stage
     - 6 each
     - about 60 flip-flops
   * - scheduler grant in flight and grant status
     - 6 each
     - 12 flip-flops
   * - tracker tag table, first copy (read and write tags)
     - 6, from 34 to 40 bits
     - none, three 128 x 64 macros

Marks
-----

A response is marked when the target's inbound queue or outstanding count
is at or above its TGT_CONG threshold, as now, or when its request arrived
with the congestion-experienced bit set. The bit is ``ce``, bit 106 of the
request header, taken from the reserved field (which becomes 127:107). The
packer always sends it clear. A switch on the path may set it, and must then
rewrite the flit CRC. In the testbench a switch stage of the lane model does
exactly that for requests to chosen peers. The target carries ``ce`` in its
inbound header FIFO (80 to 81 bits, still two macro columns) and ORs it into
the mark that it already takes as the request leaves the inbound queue.
TGT_MARKS counts both kinds.

The tracker writes the peer of every granted request into the first copy of
its tag table with the rest of the entry. A response header reads that copy
in its arrival cycle, which it already does for reads and atomics, and now
also for plain writes at the write tag's row. One cycle after the header is
processed the tracker hands the controller the class, the peer and the mark
of the response. The response's ``src_node`` is not used, because the switch
may deliver several nodes to one target (the testbench does) and because a
SHIFT changed under traffic would credit the mark to another entry than the
one that was charged.

The controller
--------------

``tl_cc`` keeps its per-class rates unchanged and gains ``tl_cc_peer`` for the
64 peer entries. Only the controller of the selected mode sees marks. The
other one holds every rate at full rate.

Rates
~~~~~

Each peer entry follows the per-class rules with the same registers. A mark
lowers the rate by rate >> CC_CTRL.SHIFT, but only when the last cut is at
least WINDOW cycles old. Every mark restarts the quiet period, and after
PERIOD cycles without a mark the rate rises by CC_STEP.STEP, up to full rate.
The rate never goes below CC_STEP.MIN_RATE.

The 64 rates live in a register-file macro with the state that goes with
them. A sweep visits one entry per cycle, so every entry is visited exactly
every 64 cycles, and we call those 64 cycles an epoch. Instead of cycle
counters each entry keeps two ages in epochs, which the visit advances:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``rate``
     - 11
     - current rate, ``RateOne`` (1024) is full rate
   * - ``cut_age``
     - 10
     - epochs since the last cut, saturating at 1,023
   * - ``quiet_age``
     - 10
     - epochs since the last mark or raise
   * - ``residue``
     - 8
     - fraction of a bucket unit not yet added to the level

WINDOW and PERIOD are taken in epochs, rounded up (the reset 256 and 1,024
cycles are 4 and 16 epochs). A mark therefore takes effect at the next visit
of its peer, at most 64 cycles later, and a peer is cut at most once per
window. Ages rather than stamps against a global epoch count need no wrap
rule, and cost nothing, because the sweep writes every entry back anyway.

The marks of one epoch are collected in a 64-bit vector. A marked response
sets its peer's bit. The visit of a peer takes the bit and clears it, and a
mark that arrives in the cycle of the take stays set for the next visit.

The wrappers put only arrays over 4,096 bits into macros, and the 64 x 39
bits of the peer entries are 2,496. ``tl_ram_1r1w`` gains a parameter
``ForceMacro`` (default 0) that selects the macro tiles whatever the size.
Here it gives one ``fakeregfile_64x64`` (234.1 um2), where flip-flops would
take 2,535 (739.2 um2 before write enables and read multiplexers). The same
parameter is used for the peer list RAMs and the block free list below.

Buckets
~~~~~~~

Each peer has a token bucket whose level is kept in flip-flops, in units of
16 bytes, as a 9-bit signed value (-4,096 to 4,080 bytes). A grant of any
kind charges its peer the request's remote-memory bytes rounded up to 16
(``ceil(cost / 16)`` units), saturating at the bottom. The visit of the peer
adds the fill of its epoch

.. code-block:: text

   units = (rate * bytes_per_cycle + residue * 256) >> 16

where ``bytes_per_cycle`` is the fixed-point value of the scheduler's rate
buckets (14222, 7111 or 3555 for x4, x2 and x1) at the current width, and
keeps bits 15:8 of the sum as the new residue. The level is capped at 255
units. At full rate and x4 an epoch brings 222 units (3,555 bytes), so the
cap never clips a fill. A width change reaches every peer within one epoch.

A bucket is active while its rate is below full rate. An inactive bucket sits
at zero and takes no charges, as the class buckets do. A peer is limited
while its bucket is active and below zero, in per-peer mode only. The 64
active flags and the 64 limited flags are registered, so the controller
holds 192 flag bits in all with the marks.

The rounding to 16 bytes overcharges requests under 16 bytes, which the
memory serves as a full burst in any case. Requests of 64 and 256 bytes are
charged exactly.

Sweep
~~~~~

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - s0
     - read the entry at the sweep pointer, take and clear its mark bit
   * - s1
     - the macro output is registered
   * - s2
     - new rate and ages, the product ``rate * bytes_per_cycle`` of the old
       rate (one 11 x 14 bit multiplier), registered
   * - s3
     - fill and charge into the level, limited and active flags, write the
       entry back

The fill uses the rate that held during the epoch, and the new rate applies
from the next one. A charge and a fill that meet on one peer in s3 are
added together. The read in s0 and the write in s3 of one entry are 64
cycles apart from those of the next visit, so nothing needs forwarding.

Register window
~~~~~~~~~~~~~~~

Software reads one peer's rate at a time. When the sweep passes the peer in
CC_PEER_INDEX, s2 copies its new rate into CC_PEER_RATE and sets VALID. A
write to CC_PEER_INDEX clears VALID, and the rate of the new peer is there
within 67 cycles. The sweep never stops for a register read, so the epochs
stay exact.

Modes
~~~~~

CC_CTRL.MODE is 0 (off), 1 (per class) or 2 (per peer). The value 1 keeps
the meaning of the old ENABLE bit. MODE is not a shadow register and may be
changed under traffic.

.. list-table::
   :header-rows: 1

   * - Mode
     - Class rates
     - Peer rates and buckets
     - Peer limits
   * - off
     - held at full
     - held at full, levels at zero
     - none
   * - per class
     - marks apply
     - held at full, levels at zero
     - none
   * - per peer
     - held at full
     - marks apply
     - limited flags as above, except in FIFO scheduler mode

Leaving per-peer mode clears every limited flag in the next cycle, and the
visits set the rates to full rate and the levels to zero within one epoch.
Entering it starts every peer at full rate with an empty bucket. The
scheduler registers ``peer_limits_on`` (per-peer mode and not FIFO mode) for
the request queue, so FIFO mode never defers for a peer and lets the peer
lists drain.

Deferral to a peer list
-----------------------

The deferral engine gets 64 peer lists beside the eight port lists. All 72
are linked through the request queue's link RAM, as the class lists are, so
one entry is on exactly one list. List numbers 0 to 7 are the port lists
(2 x port + direction) and 8 + p is the list of peer p.

Per-ID state
~~~~~~~~~~~~

A deferral reorders a class list across peers and IDs, and AXI needs the
order kept within one port, ID and direction. The request queue keeps, for
each port, ID and direction, the number of its deferred requests (on any
list or in the returned-head register) and the list that holds its youngest
deferred request. The count goes up at a deferral and down at the returned
grant.

The rule is that a class head whose port, ID and direction has deferred
requests goes behind them on that list, whatever its own peer. A peer list
may therefore hold requests to other peers, and they return with it. A head
that has nothing deferred for its port, ID and direction and whose peer is
not limited is granted from its class list as before.

A head whose port, ID and direction has deferred requests on a list that is
draining waits at its class head, neither granted nor deferred, until its
count is zero. A peer list drains while its peer is not limited, and a port
list as in the port isolation chapter. The waiting head takes no DRR turn,
forms no hold and does not keep the round from ending. Without this rule an
ID that keeps issuing faster than its list returns would never get its list
empty again, and would run at the list's return rate for good.

The per-ID state is kept in 32 buckets of flip-flops, indexed by the port,
the direction and a 2-bit hash of the ID (``id[1:0] ^ id[3:2]``, folded the
same way from eight bits). Each bucket holds a 10-bit count (up to the 512
headers) and a 7-bit list number.

.. list-table::
   :header-rows: 1

   * - Per-ID state
     - Entries
     - Flip-flops
   * - exact, AxiIdWidth 4
     - 4 x 2 x 16 = 128
     - 2,176
   * - exact, AxiIdWidth 8
     - 4 x 2 x 256 = 2,048
     - 34,816
   * - hashed, any ID width
     - 32
     - 544

The exact state at four ID bits does not fit the budget, and at eight bits
it would be a table too large for flip-flops that 33 heads must look up in
every cycle, which no macro can serve. The hash keeps the order, because
every ID of a bucket is then handled as one ID. Its weakness is that an ID
sharing a bucket with a deferred ID is deferred behind it, to a peer it may
not use, and waits for that peer's rate. The hash sends IDs 0 to 3, and 0,
4, 8 and 12, to different buckets, so a DMA engine with a few consecutive or
strided IDs does not meet itself. IDs 0 and 5 share a bucket.

Choosing the list
~~~~~~~~~~~~~~~~~

The scheduler decides that a head is deferred, and the request queue decides
where it goes, at the pop, from its own state, which includes every
deferral and returned grant before it:

#. If the head's bucket has deferred requests, it goes to the bucket's list.
#. Otherwise, if its port list is busy or the head was held by its port for
   PORT_WAIT, it goes to its port list.
#. Otherwise it goes to its peer's list.

The deferral then records the list in the bucket and counts it.

Deferral timing
~~~~~~~~~~~~~~~

The peer list tails are in a RAM, and its read address is known only at the
registered grant. Every deferral, to any list, is therefore appended two
cycles after its grant (one cycle later than the port lists now). The tail
RAM is read in the pop cycle and the append writes the link RAM word of the
old tail and the new tail in the cycle after. A second deferral to the same
list in the next cycle takes the tail from the append in flight.
``port_busy_o`` and the bucket flags show a deferral in t + 3, and the
scheduler forwards its own deferrals of the last two cycles (port list and
bucket) instead of one.

A deferral still takes the grant slot of its cycle and the append slot, so
the link RAM keeps one read and one write per cycle, and while nothing is
deferred one grant and one enqueue per cycle are kept.

Peer list storage
~~~~~~~~~~~~~~~~~

A port list keeps its head in about 62 flip-flops. For 64 peer lists that
would be about 4,000, so the head and the tail of each peer list are kept in
two forced macros. Only two vectors of flip-flops remain per list:
``nonempty`` and ``ready`` (the head RAM holds the valid front).

.. list-table::
   :header-rows: 1

   * - RAM
     - Depth x width
     - Macro
     - Flip-flops instead
   * - peer list heads: entry, summary with peer, sequence, class,
       direction
     - 64 x 58
     - one fakeregfile_64x64, 234.1 um2
     - 3,770 (1,099.3 um2)
   * - peer list tails
     - 64 x 9
     - one fakeregfile_64x64, 234.1 um2
     - 585 (170.6 um2)

The tail RAM uses 9 of 64 bits. It costs about as much as its flip-flops
with their read multiplexer, and we take it for the budget. An append to an
empty peer list writes the head RAM as well and sets ``ready``. A refill and
an append to an empty list may both want the head RAM's write port, and the
refill then waits a cycle in its register, since the link RAM output holds
until the next read.

Return
------

The returned-head register is loaded round robin over the 72 lists. The
port lists offer their fronts from flip-flops as now. The peer lists offer
theirs through one staging register: a picker takes the next peer list after
the round-robin pointer that is ``ready`` and whose peer is not limited,
reads its head RAM, and registers the front two cycles later. The load then
takes the first candidate from the pointer, where the staged front counts as
the candidate of its own list. A staged front is checked as follows:

.. list-table::
   :header-rows: 1

   * - Staged front
     - Action
   * - its peer has become limited
     - dropped from the stage, the list keeps it
   * - its port list (port and direction) is busy
     - moved to the port list
   * - its port cannot take it (the port isolation rules)
     - moved to the port list
   * - its class is limited
     - dropped from the stage, the list keeps it
   * - otherwise
     - loaded when it wins the round robin and the register is empty

A move is a deferral inside the request queue. It takes the append slot (an
enqueue waits) and the refill read of the peer list, as a load does, and
neither the grant slot nor a DEFERRALS count. Moving the front of a busy port
list's port keeps that port and direction in order behind the port list, and
moving a front that its port cannot take keeps a stalled port from holding a
list that every port shares. A port list front is loaded only when its peer
is not limited, besides the port isolation conditions. It is never moved to
a peer list, because a later request of its bucket on the port list could
then pass it.

After a load or a move the peer list's next head is read from the link RAM
in a cycle without a class pop, with the refill request of the port lists,
and written to the head RAM. One peer list returns a request at most every
six cycles (refill read, two cycles to the registered link word, the head
RAM write, pick and stage), and the register takes one at most every two
cycles from all lists together.

For example, reads r1 (port 0, ID 5, peer P) and r2 (port 0, ID 5, peer Q)
are at the heads of classes 1 and 2, with P limited and Q not. r1 is
deferred to P's list, and its bucket records P's list. r2 is then deferred
behind it on P's list, though Q is free. When P's bucket refills, r1 is
staged, loaded and granted, then r2. A read r3 (port 0, ID 6, peer Q) in a
bucket with nothing deferred is granted directly in the meantime.

Grant levels
------------

The scheduler's levels stay as in the port isolation chapter: watchdog,
returned head, deferral, min rate, DRR. The request queue registers three
flags for every head it shows (both heads of each list), from the next-head
offers it already makes for the tracker: ``peer_limited``, ``id_deferred``
(its bucket has deferred requests on a list that is not draining) and
``id_waits`` (its bucket has deferred requests on a list that drains).

A head is deferrable when it is ``id_deferred``, or ``peer_limited`` with
``peer_limits_on``, or under the port isolation rules. It waits when it is
``id_waits``, or under the port isolation drain rule. A head with
``peer_limited`` set is not ready for min-rate and DRR grants, so it never
holds its class or a DRR turn. An expired class's head is granted on the
watchdog level whatever its peer's limit, but an ``id_deferred`` head of an
expired class is deferred and an ``id_waits`` head waits, because the order
of its ID comes first.

The returned head's peer was not limited at its load. It is granted on the
block-wide flags alone, as now, and a peer that becomes limited after the
load does not hold the register. A returned grant charges its class's
deficit only as far as zero and its peer's bucket in full.

The flags are one cycle behind the head and the limited flags two more
behind the grant, so up to four requests to a peer can be granted after its
level went below zero. The level takes them, down to -4,096 bytes, and the
peer pays them back before it is free again.

Modes and order
---------------

Deferral never reorders requests of one bucket, so never those of one port,
ID and direction, in any scheduler or CC mode. Per-peer limits apply only in
per-peer mode outside FIFO mode. In the other modes no head is deferred for
its peer, but heads of a bucket that has deferred requests are still
deferred behind them or wait, and the returned level keeps serving the
lists.

When per-peer mode is left, or the scheduler goes to FIFO mode, every peer
list drains at once: no peer is limited, so every staged front is loaded or
moved, and heads of buckets with deferred requests wait. CC_CTRL.DEFERRED
reads 1 while any of the 72 lists or the returned-head register holds a
request, and software waits for it to read 0 before it relies on the new
mode. Going back to per-peer mode while the lists drain is allowed, and the
lists then hold their fronts again as their peers fill.

Watchdog
~~~~~~~~

The watchdog times the class list head as before, and a deferral restarts
the count, since the head changes. A head to a limited peer is deferred
within a few cycles (the deferral level is above min rate and DRR), so a
class rarely expires on it, and if it does its head is granted on the
watchdog level. A waiting head is timed and can expire its class, but it is
not granted until its bucket is clear, and its wait is then bounded by the
drain of its list (below) rather than by the threshold.

Wait bound
~~~~~~~~~~

A deferred request at position n of peer P's list, with B bytes in the n
requests up to and including it, returns within

.. code-block:: text

   (B + D) / (rate_P / 1024 * bytes_per_cycle) + 64 + max(6, 2k) * n

cycles once its port can take each front, where D is P's debt when the
request was deferred (at most 4,096 bytes), 64 is one epoch of fill, and k is
the number of lists that can be loaded meanwhile. Grants to P by expired
classes add their bytes to B. The tracker's time to free block-wide
resources for each front comes on top, as for port lists. For example, with
P at the reset floor (16, 1/64 of the link) at x4, the 16th read of 64 bytes
on P's list with a debt of 256 bytes returns within (1,024 + 256) / 0.87 + 64
+ 96, about 1,630 cycles.

With per-peer mode off the same bound holds with the first term dropped, so
a list of n requests drains within max(6, 2k) x n cycles plus the tracker's
time.

Link down and width changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Deferred requests stay on their lists across a link down, as the port lists
do, and the returned-head register keeps its request. The sweep goes on, so
buckets fill up to their cap during the outage, and no marks come in. A
width change reaches every bucket's fill within one epoch.

Interfaces
----------

.. list-table::
   :header-rows: 1

   * - Signal
     - From, to
     - Meaning and timing
   * - ``rq_head_t.peer``
     - request queue to scheduler, tracker
     - peer of a head, registered with the head
   * - ``head_flags_o``
     - request queue to scheduler
     - per head and next head of each list: ``peer_limited``,
       ``id_deferred``, ``id_waits``, registered
   * - ``peer_limited_i``
     - ``tl_cc`` to request queue
     - 64 limited flags, registered, two cycles after the charging grant's
       status
   * - ``peer_limits_on_o``
     - scheduler to request queue
     - per-peer mode and not FIFO mode, registered
   * - ``status_o.peer``
     - scheduler to ``tl_cc``, counters
     - peer of each grant, one cycle after it with class and cost
   * - ``rsp_valid_o``, ``rsp_cls_o``, ``rsp_peer_o``, ``rsp_mark_o``
     - tracker to ``tl_cc``
     - every response, one cycle after its header is processed (replaces
       ``mark_valid_o``)
   * - ``rq_pop_t.peer``
     - request queue to tracker
     - peer of the popped entry, for the tag table, ``PopLatency`` after the
       grant
   * - ``cfg_cc_t.mode``, ``cfg_cc_t.peer_index``, ``cfg_rq_t.peer_shift``
     - registers
     - CC_CTRL.MODE, CC_PEER_INDEX, PEER_FIELD.SHIFT
   * - ``cc_status_t.peer_rate``, ``.peer_rate_valid``
     - ``tl_cc`` to registers
     - CC_PEER_RATE
   * - ``defer_status_o.peer_busy``, ``.deferred``
     - request queue to registers
     - DEFER_STATUS.PEER_BUSY, CC_CTRL.DEFERRED, registered

Registers
---------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x184
     - DEFER_STATUS
     - RO
     - live
     - PORT_BUSY [7:0], RETURNED [8], PEER_BUSY [9]
   * - 0x188
     - PEER_FIELD
     - RW
     - 0x00000000
     - SHIFT [2:0]
   * - 0x300
     - CC_CTRL
     - RW
     - 0x00000010
     - MODE [1:0], SHIFT [7:4], DEFERRED [8] (read only)
   * - 0x310
     - CC_PEER_INDEX
     - RW
     - 0x00000000
     - PEER [5:0]
   * - 0x314
     - CC_PEER_RATE
     - RO
     - live
     - RATE [10:0], VALID [16]

A SHIFT above 4 is stored as 4, and a MODE of 3 as 2. PEER_BUSY is set while
any peer list holds a request. DEFERRED is a read-only field of a read-write
register, so ``sw/gen_tl_regs.py`` gets an access type per field for it.
DEFERRALS counts per class every class list head moved to a port or peer
list. Moves from a peer list to a port list are not counted.

Assertions
----------

The request queue asserts that an entry is in exactly one of the 72 lists, a
class list or the returned register, with 72 list values in the ownership
bits of the checks. A bucket's count equals its entries on lists and in the
register. Every entry of a bucket sits on the bucket's list or on a port list
ahead of it, and entries of one bucket are appended in sequence order. A move
takes only a staged front whose port list is busy or whose port refuses it,
and a load only a front whose peer and class are not limited and whose port
can take it. The link RAM has at most one write and one read per cycle, and
the head RAM at most one write.

The scheduler asserts that no ``id_deferred`` or ``id_waits`` head is granted
on any level, the watchdog included, counting its own deferrals in flight.
No ``peer_limited`` head is granted at the min-rate or DRR level while
``peer_limits_on`` is set, and no head is deferred for its peer without it.

``tl_cc_peer`` asserts that every level stays within -256 and 255 units, that
an inactive bucket is at zero and no limited flag is set outside per-peer
mode, that the rate stays between MIN_RATE and full rate in per-peer mode,
that a peer is cut at most once in any WINDOW rounded up to epochs, and that
the sweep visits every entry once in 64 cycles.

Tests
-----

Unit tests join the existing benches. The request queue model keeps the 72
lists, the buckets and the staged front, and checks every return and move
against the rules above.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``rq_peer_lists``
     - random deferrals to 64 peers with random limited flags and port
       levels, loads, moves and refills. Checks per-bucket order, one list
       per entry, the load and move rules and the head RAM port
   * - ``rq_peer_id_order``
     - one ID alternating between a limited and a free peer, with ID 0 and 5
       sharing a bucket. The free-peer heads follow the limited one, and an
       ID of another bucket is granted directly
   * - ``rq_peer_drain``
     - all limits cleared with 300 requests deferred over 20 peers. The lists
       empty in the stated bound while the ports keep issuing, and the
       waiting heads go only after their bucket is clear
   * - ``rq_peer_append``
     - a deferral and an enqueue in the same cycle, back-to-back deferrals to
       one peer list (tail forwarding), and a move meeting a deferral
   * - ``sched_peer_defer``
     - a limited head is deferred within three cycles while other classes
       are granted every cycle. ``id_deferred`` heads are deferred in every
       scheduler mode and ``id_waits`` heads never granted
   * - ``sched_peer_expired``
     - an expired class's head to a limited peer is granted on the watchdog
       level, and one with its bucket deferred is not
   * - ``cc_peer_aimd``
     - cut, window, period and floor of one peer against a model of the
       rules in epochs, with marks arriving in the take cycle
   * - ``cc_peer_bucket``
     - fill per epoch at x4, x2 and x1, the residue, charges rounded to 16
       bytes, the cap and the floor, limited and active flags
   * - ``cc_peer_window``
     - CC_PEER_INDEX and CC_PEER_RATE with VALID, under traffic
   * - ``trk_peer_marks``
     - class, peer and mark of every read, write and atomic response
   * - ``target_ce_mark``
     - ``ce`` marks a response below the thresholds, and TGT_MARKS counts it

The top-level tests run in the two-instance bench. For the tests with many
peers the lane model's switch stage rewrites the destination node of every
request to the far instance's node and the CRC, so one target serves all 64
peers, and it sets ``ce`` on requests to the peers a test chooses. The
reference model checks per-ID order on every port, and a peer's bytes over
any window against its rate with the 4,096-byte cap and four grants of
overshoot.

.. list-table::
   :header-rows: 1

   * - Test
     - Traffic and check
     - Covers
   * - ``peer_two_ratio``
     - one class to peers A and B, in the ratios 1:1 and 9:1, with marks on
       A. B keeps at least 90% of its rate without marks, and A stays within
       its rate bound
     - the feature's aim
   * - ``peer_many_marked``
     - 64 peers, the marked subset changing every 20,000 cycles. The rates
       follow the model and unmarked peers keep their share
     - sweep, marks, buckets
   * - ``peer_id_alternate``
     - one ID alternating between a limited and a free peer, other IDs of
       the same port to the free peer at full rate, then no marks, where the
       alternating ID runs at line rate
     - review case 16
   * - ``peer_mode_switch``
     - per peer to per class, to off and back, and the scheduler to FIFO,
       under traffic with deferred requests on shared IDs. DEFERRED goes to
       0 within the drain bound
     - review case 13
   * - ``peer_strict_low_first``
     - strict priority, groups 0 to 6 busy, a class-7 write deferred to P
       ahead of class-0 reads. The reads return within the wait bound
     - review case 14
   * - ``peer_one_congested``
     - the far target marks by its thresholds, 64-byte reads and writes to
       the single peer. The rate recovers to full and the last deferred
       request returns within the bound, with the link RAM port assertion on
     - review case 17
   * - ``peer_link_events``
     - peers limited with full lists, a link down and up, then x4 to x2.
       Nothing is lost or duplicated and the limited peers' bytes follow the
       new width within one epoch
     - link down, width change

Review case 15 (the budget) is covered by ``make flops`` with the feature in,
which must stay under 60,000.

Review cases
------------

.. list-table::
   :header-rows: 1

   * - Case
     - How the plan answers it
   * - 13, mode switch lifts the hold on a deferred ID
     - the bucket rule applies in every mode, and the lists drain with heads
       of their buckets waiting. CC_CTRL.DEFERRED reports the end
   * - 14, a low class deferred ahead of a high class
     - returned heads go on their own level above min rate and DRR, charged
       only as far as zero
   * - 15, the budget
     - rates and ages in a forced macro, peer list heads and tails in forced
       macros, per-ID state hashed into 32 buckets, the block free list moved
       into a macro (see Flip-flops)
   * - 16, one ID alternating between peers
     - no hold at the ingress. The bucket rule defers the free-peer head
       behind the limited one, and other buckets go directly
   * - 17, append clash and one-peer throughput
     - a deferral takes the grant slot and the append slot. A head to a free
       peer with nothing deferred in its bucket is granted directly, and
       waiting heads let a draining list empty

Flip-flops
----------

``make flops`` gives 57,787 for the block before this change, 2,213 under the
limit. The new state, estimated per unit:

.. list-table::
   :header-rows: 1

   * - State
     - Unit
     - Flip-flops
   * - peer in the 48 class part heads
     - request queue
     - 288
   * - peer in the port list heads, returned register and its stage
     - request queue
     - 64
   * - ``nonempty`` and ``ready`` of 64 peer lists
     - request queue
     - 128
   * - peer list staging, picker, tail forwarding, list pointers
     - request queue
     - 115
   * - 32 per-ID buckets
     - request queue
     - 544
   * - head flags (three per shown head)
     - request queue
     - 96
   * - deferral append stage (one more cycle)
     - request queue
     - 65
   * - 64 bucket levels of 9 bits
     - ``tl_cc``
     - 576
   * - active, limited and mark flags
     - ``tl_cc``
     - 192
   * - sweep pipeline, charge and response registers, rate window
     - ``tl_cc``
     - 110
   * - peer in the grant in flight and status, two-cycle deferral forwarding
     - scheduler
     - 50
   * - response output to the controller
     - tracker
     - 20
   * - PEER_FIELD, MODE, CC_PEER_INDEX, status bits
     - registers
     - 15
   * - in all
     -
     - 2,263

That is 50 more than is left, with nothing kept for timing closure. We make
room by moving the request queue's block free list (128 x 7 bits, now a
flip-flop FIFO) into a RAM FIFO with a forced macro, like the header free
list. Its output is already taken from a prefetch register, so the
allocation path sees no change. That gives about 880 back, and the block
comes to about 59,170, with about 830 left.

.. list-table::
   :header-rows: 1

   * - Array
     - Depth x width
     - Macro
     - Macro um2
     - Flip-flops instead
     - Their um2
     - Decision
   * - ``tl_cc`` peer rates, ages and residues
     - 64 x 39
     - one fakeregfile_64x64
     - 234.1
     - 2,535
     - 739.2
     - macro
   * - peer list heads
     - 64 x 58
     - one fakeregfile_64x64
     - 234.1
     - 3,770
     - 1,099.3
     - macro
   * - peer list tails
     - 64 x 9
     - one fakeregfile_64x64
     - 234.1
     - 585
     - 170.6
     - macro, for the budget
   * - request queue block free list
     - 128 x 7
     - one fakeregfile_128x64
     - 280.9
     - 903
     - 263.3
     - macro, for the budget
   * - per-block class and port (held in reserve)
     - 128 x 5
     - one fakeregfile_128x64
     - 280.9
     - 640
     - 186.6
     - flip-flops, the next step if layout needs registers

The two budget moves cost about 65 um2 of macro over the bare flip-flops and
save their write enables and read multiplexers, so they are about even in
area. The per-block class and port map is read at every block return, and a
RAM would delay the release of the count by a cycle. It stays in flip-flops
unless timing closure needs the 640.

The unit budgets are planned again as follows. The old budgets add up to
53,000 and no longer match the units after port isolation, so the new ones
start from what ``make flops`` measures now (57,787 in all) and add the
estimates with some rounding.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Measured now
     - Added (estimate)
     - New budget
   * - ``tl_tracker``
     - 1
     - 16,651
     - 20
     - 16,700
   * - ``tl_ingress``
     - 4
     - 10,576 (2,644 each)
     - 0
     - 10,600
   * - ``tl_target``
     - 1
     - 7,779
     - 0
     - 7,800
   * - ``tl_req_queue``
     - 1
     - 7,386
     - 420 (1,300 less 880)
     - 7,850
   * - ``tl_flit_pack``
     - 1
     - 4,410
     - 0
     - 4,450
   * - ``tl_flit_unpack``
     - 1
     - 3,546
     - 0
     - 3,550
   * - ``tl_csr``
     - 1
     - 2,732
     - 15
     - 2,760
   * - ``tl_retry``
     - 1
     - 2,510
     - 0
     - 2,550
   * - ``tl_sched``
     - 1
     - 1,649
     - 50
     - 1,720
   * - ``tl_cc``
     - 1
     - 348
     - 880
     - 1,250
   * - ``tl_watchdog``
     - 1
     - 160
     - 0
     - 160
   * - ``tl_link_ctrl``
     - 1
     - 40
     - 0
     - 40
   * - block
     -
     - 57,787
     - 1,385
     - 59,430, with about 570 left for timing closure

Open points
-----------

The hash of the per-ID state trades false deferrals for about 1,600
flip-flops. With 64 buckets (1,088 flip-flops) the block would leave about
290 under the limit, or about 930 with the per-block map moved as well.

A peer list returns at most one request every six cycles, which bounds how
fast one peer recovers from a long list. Writing the refilled head straight
into the staging register when its list is next would bring that to about
four cycles for some 60 flip-flops more.
