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

The chapter was written as the plan and reviewed before the RTL, and it has
been brought up to date with what was built. Where the build differs from the
plan, the section As built near the end says how. Every flip-flop and area
figure is an estimate unless a make target is named.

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
   * - summary RAM, from which a write's link word is built at its commit
     - 6, from 23 to 29 bits
     - none, the same four macros
   * - two-stage append pipeline of the commit
     - 6 per stage
     - 12 flip-flops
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
exactly that for requests to chosen peers. The stage is placed before the
lane model's error injection, so a flit that the injection corrupts still
arrives with a bad CRC. The target carries ``ce`` in its
inbound header FIFO (80 to 81 bits, still two macro columns) and ORs it into
the mark that it already takes as the request leaves the inbound queue.
TGT_MARKS counts both kinds.

The tracker writes the peer of every granted request into the first copy of
its tag table with the rest of the entry. A response header reads that copy
in its arrival cycle, which it already does for reads and atomics. Write
responses now use the same read port at the write tag's row. The port is
free for them, because one response header is processed per cycle. One cycle after the header is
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

The epoch counts of WINDOW and PERIOD are clamped to 1,023, the value at
which the ages saturate. Without the clamp a WINDOW or PERIOD of 65,473 to
65,535 cycles would round up to 1,024 epochs, which an age never reaches, and
a peer would never be cut again after its first cut, or never rise. The clamp
shortens such a window by less than one epoch.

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
write that changes CC_PEER_INDEX clears VALID, and the rate of the new peer
is there within 67 cycles. VALID is also held low in the first cycle that
shows the new index, before the registered clear, because the next APB
transfer samples its read data in that cycle. The sweep never stops for a register read, so the epochs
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
Entering it starts every peer at full rate with an empty bucket.

The entry macro has no reset. After reset, and on every entry into per-peer
mode, the sweep therefore spends one whole epoch writing full rate, saturated
ages and a zero residue into every entry, and marks and limits stay off until
that epoch ends (one flag, with the sweep pointer). Otherwise a MODE written
in the first cycle after reset would let the sweep read power-up contents
(a rate above 1,024 that no mark brings down, or X on the limited flags in
simulation), and leaving and entering the mode within 64 cycles would keep
the old rates of the peers not yet visited. The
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
order kept within one port, ID and direction. The rule is that a class head
whose port, ID and direction has deferred requests goes behind them on their
list, whatever its own peer. A peer list may therefore hold requests to other
peers, and they return with it. A head that has nothing deferred for its
port, ID and direction and whose peer is not limited is granted from its
class list as before.

The request queue keeps one row of state per port, direction and ID, 128
rows at AxiIdWidth 4. At eight ID bits the ID is folded to four bits by an
XOR of its halves, so there are still 128 rows, and the IDs of one row are
treated as one ID. A row holds a bit that is set while the ID has deferred
requests, the 7-bit number of the list that holds its youngest deferred
request, and the 9-bit entry number of that request. The bits and the list
numbers are flip-flops, and the entry numbers are kept in a register-file
macro. A deferral sets the bit and writes the list and the entry, and the bit
is cleared when the youngest deferred request has been granted from the
returned-head register.

A head is held behind deferred requests only when its own bit is set. For
example, port 0 reads with IDs 0 to 7 from a marked peer A and with IDs 8 to
15 from a free peer B. The reads of IDs 0 to 7 are deferred to A's list, but
the heads to B have their bits clear and are granted directly.

.. list-table::
   :header-rows: 1

   * - Per-ID state
     - Entries
     - Flip-flops
   * - count and list per ID, AxiIdWidth 4
     - 4 x 2 x 16 = 128
     - 2,176
   * - count and list per ID, AxiIdWidth 8
     - 4 x 2 x 256 = 2,048
     - 34,816
   * - count and list per hashed bucket, and a bit per ID
     - 32 + 128
     - 672
   * - bit and list per row, youngest entry in a macro
     - 128
     - 1,044 and one fakeregfile_128x64

Counts per ID do not fit the budget at four ID bits, and at eight bits they
would be a table too large for flip-flops that 33 heads must look up in
every cycle. The youngest entry number tells as well as a count when the last
deferred request of an ID has left, and it is read only at a returned grant,
so a macro can hold it.

We first planned 32 buckets, each with a count and a list shared by the IDs
of one port and direction whose hash ``id[1:0] ^ id[3:2]`` is equal. That
kept the order, but an ID deferred while another ID of its bucket had
deferred requests went to that ID's list. It then stayed there as long as
each of its new heads found one of its older requests on that list, even with
an exact clear of its bit. For example, IDs 3 and
6 of port 2 share a bucket and go to peers 35 and 38, both marked, and both
are deferred to 38's list. When the marks on 35 stop, every new read of ID 3
still finds an older one on 38's list, is deferred behind it because the
list does not drain, and becomes the youngest again. ID 3 then runs at 38's
rate for as long as 38 is marked. The rows cost 372 flip-flops more than the
buckets, which is paid for in the flip-flop plan below. At eight ID bits the
16 IDs of a folded row still share a list, and one of them can wait for the
peer of another in the same way.

Clearing an ID's bit
~~~~~~~~~~~~~~~~~~~~

A bit that stays set after the ID's last deferred request has left sends the
ID's next heads behind a list that holds nothing of it. We therefore keep,
per row, the entry number of the youngest deferred request in a forced
register-file macro of 128 x 9 bits (one fakeregfile_128x64). Only a
deferral's append (``defer_i`` of ``tl_req_queue_ids``) writes it. A returned
grant (``return_i``) reads the row of its request, and when the row still
names the granted entry, nothing of the ID is left and the bit is cleared.

This is exact because the requests of one row return in the order in which
they were deferred. While the bit is set they all go to the row's list
(rule 1 below). A move takes only the front of a peer list to its port list,
where it stays ahead of the rest, and the returned-head register takes one
request at a time. When the youngest returns, every older one has returned
before it, and a younger deferral would have written its own entry.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - r
     - ``return_i``, the row of the returned request is read, and the row,
       the entry and a ``defer_i`` of the same row are registered
   * - r + 1
     - the RAM output is compared with the entry. On a match, and with no
       ``defer_i`` of the same row in r or r + 1, the bit is cleared

A deferral of the row in r is written in the cycle of the read, and the RAM
returns the old word, which can match. A deferral in r + 1 sets the bit in
the cycle that would clear it. The bit must stay set in both cases, and the
registered flag and the compare in r + 1 see to that. A deferral in r - 1 is
in the RAM at the read and does not match. The same row means the same port,
direction and folded ID, because at eight ID bits another ID of the row
writes the same word. Moves, drops, refills and loads never write the RAM.
A moved front is older than the requests behind it on its list, and writing
it would let the row name an entry that returns before them.

A deferral granted in r or later is appended in r + 2 or later and sets the
bit again after the clear. The head flags then show the bit clear in r + 2
only, and the scheduler already covers that cycle, because it forwards its
own deferrals of the last two cycles. The bit stays set in r + 1, one cycle
after the last request has left, so a head of the ID can be deferred once
more with nothing ahead of it. That costs one deferral and keeps the order.
If the compare does not fit in front of the bits at 450 MHz, the match may be
registered and the bit cleared in r + 2, and a deferral of the row in r + 2
then stops the clear as well.

The list choice at a pop reads the row's bit and list with the deferral of
the same cycle forwarded, as the buckets did. It now selects among 128 rows
instead of 32 buckets, which adds one level of multiplexers in front of the
tail RAM address. A clear in the same cycle is not forwarded, to keep the RAM
output off that path, so at worst one deferral goes to the list the ID has
just left. Besides the IDs it has now, ``tl_req_queue_ids`` gets the entry of
the deferral and of the returned grant.

The macro has no reset. A row is read only at a returned grant, and the
returned request wrote its row at its own deferral at least three cycles
before (append, load and returned grant), so a row that was never written, or
was written before a reset, is never compared. The RAM is read only with
``return_i``, and the compare is qualified by its registered valid, so X from
the macro in simulation never reaches the bits. An entry that is freed at its
returned grant can be allocated and deferred again only after its old row
has been compared, and its next deferral writes its new row. A link down
changes nothing here, because deferred requests stay on their lists and leave
only through a returned grant.

Without the buckets there is no count that reaches zero, so this compare is
the only clear, and ``IdBitExact_A`` (see Assertions) checks that no bit stays
set after its row's last request has left. The clear costs about 20
flip-flops (the returned row, entry and valid for one cycle, and the
deferral flag) and the macro of 280.9 um2.

Draining and waiting
~~~~~~~~~~~~~~~~~~~~

A peer list drains unless a limit holds its front. A limit holds it while
peer limits are on, its peer is limited or its front's class is over its
limits (the class of every peer list's front is kept in flip-flops, 64 x 3
bits), and the class is not due (Watchdog below). With peer limits off, nothing new stays on a peer
list, so the lists only shrink and return whatever the class limits. A port
list drains when its port can take its front, as in the port isolation
chapter, whatever its front's class. While peer limits are on, a front to a
limited peer whose class is not due holds the list only until the peer is
first free while it is the front (it claims the peer then). While its port
is stalling (its stall age at PORT_WAIT / 4 or more) it does not hold the
list unless the peer's level is below -2,048 bytes (Return).

A head whose bit is set waits at its class head, neither granted nor
deferred, until its bit clears, unless its ID's list is a peer list that a
limit holds. The waiting head takes no DRR turn, forms no hold and does not
keep the round from ending. Without this rule an ID that keeps issuing faster
than its list returns would never get its list empty again, and would run at
the list's return rate for good, also after per-peer mode is left.

A head whose ID's list a limit holds is deferred behind it instead, because a
waiting head stops its whole class for every port. For example, read r1 (port
0, ID 5) is on P's list with P at its floor. If r2 (port 0, ID 5) waited, its
class would stop for ports 1 to 3 until P refills, about 1,300 cycles at the
reset floor with a debt of 4,096 bytes. The same holds for a peer list whose
front belongs to a class over its MAX_RATE cap.

A head whose port list is busy follows the port isolation rules. When the
list's front waits for its peer, a head whose bit is set is deferred behind
the list at once, since it must follow its ID and a waiting head would hold
its class for the other ports while the peer refills, and a head whose bit is
clear passes the list (Port isolation and deferral, Deferral to a port list).
Otherwise a head of a busy list that does not drain waits until its class
expires or its port has aged to PORT_WAIT, in per-peer mode as outside it, so
a list that no stall holds only shrinks. Rule 1 below then sends it to its
ID's list, and a staged front is moved to the port list behind the requests of
its ID. For example, read r1 (port 0, ID 5, class 2) is staged from P's list
while port 0 holds R low, and is moved to port list 0. Read r2 (port 0, ID 5,
class 2) waits at the head of class 2 until port 0's age is at PORT_WAIT,
which a list that cannot return its front brings about, and is then deferred
behind r1.

For example, port 3 has PORT_CAP 8 and reads ID 1 from a limited peer A and
IDs 2 to 5 from a free peer B. A front of A's list from port 3 that port 3
cannot take is moved to port 3's read list. While it waits there for A, the
reads of IDs 2 to 5 pass the list, and only ID 1 waits for A.

Choosing the list
~~~~~~~~~~~~~~~~~

The scheduler decides that a head is deferred, and the request queue decides
where it goes, at the pop, from its own state, which includes every
deferral and returned grant before it:

#. If the head's ID has deferred requests (its bit is set), it goes to the
   list of the ID's youngest deferred request, unless that list is a port
   list and the head's peer is limited.
#. Otherwise, if its peer is not limited and its port list holds requests or
   the grant kind is ``GrantDeferPort``, it goes to its port list.
#. Otherwise it goes to its peer's list.

The deferral then sets the ID's bit and records the list and its entry in
the ID's row. Peer limits count here only while they are on, and they are
taken at the pop. A head whose peer is limited therefore never goes to a port
list, where it would hold every later request of its port, and waits for its
peer on its peer's list. When its ID's youngest request is on the port list,
its staged front is moved behind the port list, so the ID's order holds.

The PORT_WAIT counts live in the scheduler, so it tells the request queue why
it defers. A deferral for the port is granted as ``GrantDeferPort``, the
fourth value of ``grant_kind_e``, when the port isolation rules defer the
head for its port (PORT_WAIT) or its port list is busy. Every other deferral
stays ``GrantDefer``. Without the kind a stalled port's read to a free peer
would go to the peer's list, the port list would stay empty, and every later
read of that port would hold its class for another full PORT_WAIT before it
is deferred. A stalled port's read to a limited peer does go to the peer's
list, and the scheduler does not count that deferral as making the port list
busy (``to_peer``), or the list would look emptied two cycles later and
restart the port's age.

Deferral timing
~~~~~~~~~~~~~~~

The peer list tails are in a RAM, and its read address is known only at the
registered grant. Every deferral, to any list, is therefore appended two
cycles after its grant (one cycle later than the port lists now). The tail
RAM is read in the pop cycle and the append writes the link RAM word of the
old tail and the new tail in the cycle after. A second deferral to the same
list in the next cycle takes the tail from the append in flight.
``port_busy_o`` and the head flags show a deferral in t + 3, and the
scheduler forwards its own deferrals of the last two cycles (port list and
ID) instead of one.

A deferral still takes the grant slot of its cycle and the append slot, so
the link RAM keeps one read and one write per cycle, and while nothing is
deferred one grant and one enqueue per cycle are kept. The request queue
plans its append slots two cycles ahead, so ``defer_ok_o`` in cycle t says
that a deferral granted in t finds the append slot of t + 2 free. An enqueue
or commit whose append would meet that deferral waits. A move (see Return)
that wants the same slot as a deferral waits a cycle in the staging register,
because the scheduler cannot take a deferral back.

Peer list storage
~~~~~~~~~~~~~~~~~

A port list keeps its head in about 62 flip-flops. For 64 peer lists that
would be about 4,000, so the head and the tail of each peer list are kept in
two forced macros. Only ``nonempty``, ``ready`` (the head RAM holds the
valid front) and the 3-bit class of the front remain in flip-flops per list.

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
such an append never write the head RAM in the same cycle. The refill's read
is granted only in a cycle without a class pop, and a deferral appends in the
cycle after its pop, so nothing appends in the cycle in which the refill's
data returns. ``tl_req_queue_peer`` asserts this.

Return
------

The returned-head register is loaded round robin over the 72 lists. The
port lists offer their fronts from flip-flops as now. The peer lists offer
theirs through one staging register. A picker takes the next peer list after
the round-robin pointer that drains and is ``ready``, reads its head RAM, and
registers the front two cycles later. It keeps at most one head RAM read in
flight and skips the list that is staged, so one list is never staged twice.
The load then takes the first candidate from the pointer, where the staged
front counts as the candidate of its own list. A staged front is checked as
follows:

.. list-table::
   :header-rows: 1

   * - Staged front
     - Action
   * - its peer has become limited, with peer limits on
     - dropped from the stage, the list keeps it
   * - its port list (port and direction) holds requests
     - moved to the port list
   * - its port cannot take it (the port isolation rules)
     - moved to the port list
   * - its class is limited, with peer limits on
     - dropped from the stage, the list keeps it
   * - otherwise
     - loaded when it wins the round robin and the register is empty

A move is a deferral inside the request queue. It takes the append slot (an
enqueue waits) and the refill read of the peer list, as a load does, and
neither the grant slot nor a DEFERRALS count. Moving the front of a busy port
list's port keeps that port and direction in order behind the port list, and
moving a front that its port cannot take keeps a stalled port from holding a
list that every port shares. A limit does not hold a staged front whose class
is due. A port list front is loaded whatever its class's limits. While peer
limits are on, a front to a limited peer whose class is not due is held
until it claims its peer, that is until its peer is free in a cycle in which
it is the front. While its port is stalling it is held only while its
peer is deep, that is while the peer's level is below -2,048 bytes. Every
request on a port list had its peer free when it got there (rules 1 and 2,
and a move only of a free front), so the claim only bounds how far a list
returns ahead of a peer that became limited later. Without it a front needs
its peer free and its port's room in the same cycle, and the heads that pass
the list take the room first. In a copy of the testbench run outside the
registered tests, with PORT_CAP(3) at 8 lines, a lane delay of 20 cycles and
one read of port 3 in three to a peer A at its floor, port 3's ID 1 got 0.06
to 0.09 bytes per cycle of A against 0.77 to 0.81 for port 0 without the
claim, and 0.41 to 0.43 against 0.43 with it. A claim is made only
while peer limits are on and the peer itself is free, so a due class still
releases one front, and a load of a claimed front does not count as taken
past its limits for the watchdog. A stalling port's list is the only place
where its requests can wait, and a front held there for its peer would hold
every other request of the port. The deep mark keeps such a list from taking
a limited peer's level down to its floor (Grant levels). A stalling list's
front to a limited peer still counts as held for the watchdog, since its
port may have no room for it, and its load past the peer does not restart
its class's count. A port list front is never moved to a peer list, because
a later request of its ID on the port list could then pass it.

While a port list's front is held for its peer and the returned-head register
holds nothing of the port and direction, the list passes: the request queue
sets ``port_pass`` in the head flags of the heads of that port and direction
whose row has nothing deferred, and the scheduler treats them as if the list
were empty (Port isolation and deferral, Deferral to a port list). The list
is not loaded while its registered pass flag is set.

A staged front, or a loaded one from a peer list, counts in ``port_busy`` of
its port and direction for the class heads. Such a port drains, since a front
that its port cannot take is moved at once, so its class heads wait the few
cycles until the front is granted instead of taking the same cap room. At the
load the request queue takes a class grant of t - 1 to the front's port off
``port_room_o``, as it does for a returned grant. Without this a class read
granted in t - 1 with exactly the port's free lines and a front of the same
port loaded in t would both be granted, and the port would end over its
PORT_CAP. Rule 2 and the move check look only at whether the port list holds
requests, so two peer lists of one port that both drain never send each other
through the port list.

After a load or a move the peer list's next head is read from the link RAM
in a cycle without a class pop, with the refill request of the port lists,
and written to the head RAM. One peer list returns a request at most every
six cycles (refill read, two cycles to the registered link word, the head
RAM write, pick and stage), and the register takes one at most every two
cycles from all lists together. When the refilled list is the picker's next
choice, the link word is written into the staging register as well, which
saves the head RAM read and brings a lone list to about four cycles. The
bypass costs about 60 flip-flops. The wait bound keeps six cycles, because
the bypass helps only when no other list is picked first.

The refill must know whether the entry that left was the list's last, since
nothing in flip-flops says so. In the refill cycle the tail RAM is read,
which is free then because a refill takes a cycle without a class pop, and
compared with the entry that left, with the appends of that cycle and the
cycle before forwarded. A match means the list is empty, and ``nonempty`` and
``ready`` are cleared. An append whose old tail is loaded or moved in the
append's pop cycle or append cycle writes the head RAM and sets ``ready``,
as an append to an empty list does, and the refill of that list is dropped.
Without the compare a refill would copy the stale link word of the last
entry and return a free or granted entry a second time, and without the
append rule a deferral would write the link word of an entry that has left
and be on no list at all.

For example, reads r1 (port 0, ID 5, peer P) and r2 (port 0, ID 5, peer Q)
are at the heads of classes 1 and 2, with P limited and Q not. r1 is
deferred to P's list, and its row records P's list. r2 is then deferred
behind it on P's list, though Q is free. When P's bucket refills, r1 is
staged, loaded and granted, then r2. A read r3 (port 0, ID 0, peer Q) has
nothing deferred and is granted directly in the meantime.

Grant levels
------------

The scheduler's levels stay as in the port isolation chapter: watchdog,
returned head, deferral, min rate, DRR. The request queue registers four
flags for every head it shows (both heads of each list), from the next-head
offers it already makes for the tracker: ``peer_limited``, ``id_deferred``,
``id_waits`` and ``port_pass``. A head is ``id_waits`` when its ID's bit is
set and its ID's list drains, where a port list always counts as draining
because the port rules decide for a head of a busy port list. A head with its
bit set that is not ``id_waits`` is ``id_deferred``. A head is ``port_pass``
when its bit is clear and its port list passes (Return).

A head is deferrable when it is ``id_deferred``, or ``peer_limited`` with
``peer_limits_on``, or under the port isolation rules. It waits when it is
``id_waits``, or under the port isolation drain rule. A head with
``peer_limited`` set is not ready for min-rate and DRR grants, so it never
holds its class or a DRR turn. An expired class's head is granted on the
watchdog level whatever its peer's limit, but an ``id_deferred`` head of an
expired class is deferred and an ``id_waits`` head waits, because the order
of its ID comes first.

A returned head was loaded while its list's peer was not limited or its class
was due. It is granted on the block-wide flags alone, and a peer that
becomes limited after the load does not hold the register. A returned grant
charges its class's deficit only as far as zero and its peer's bucket in full.

The flags are one cycle behind the head and the limited flags two more
behind the grant, so up to four requests to a peer can be granted after its
level went below zero. With the returned head loaded while the peer was free
and one claimed front on each of the eight port lists, up to 13 requests of
256 bytes (3,328 bytes) can be granted past the level in this way. The level
takes them, down to -4,096 bytes, and the peer pays them back before it is
free again.

A stalling port's list loads a front past its limited peer only while the
peer's deep flag is clear. ``tl_cc_peer`` sets that flag while the
limited flag is set and the level is below -2,048 bytes, half the floor. It
is decoded from the level flip-flops, so it changes in the same cycle as the
limited flag and costs no flip-flops. Only one returned head is loaded at a time, and the flag
trails the grant by three cycles, so at most two such requests are granted
beyond the mark. A stalling list therefore sends a limited peer no more than
its level above -2,048 bytes, plus the fill of the span, plus 512 bytes, and
never takes the level below -2,560 bytes by itself. For example, a peer at
rate 0 with a level of 0 gets at most 2,560 bytes from stalling lists, and
after that one request of each class per threshold from its watchdog. In
``tb_peer_stall_return_floor`` a peer at rate 0 took 2,048 bytes in the
3,000 cycles after a stalled port with 64 reads to it on its list was
released, at PORT_WAIT 1,024 and at 4,096, where the model allows 5,120.

Modes and order
---------------

Deferral never reorders requests of one port, ID and direction, in any
scheduler or CC mode. Per-peer limits apply only in per-peer mode outside
FIFO mode. In the other modes no head is deferred for its peer, but heads of
an ID with deferred requests are still deferred behind them or wait, and the
returned level keeps serving the lists.

When per-peer mode is left, or the scheduler goes to FIFO mode, every peer
list drains at once: no peer or class limit holds a front, so every staged
front is loaded or moved, and heads of IDs with deferred requests wait, even
while their IDs keep issuing. DEFER_STATUS is
nonzero while any of the 72 lists or the returned-head register holds a
request, and software waits for it to read 0 before it relies on the new
mode. Going back to per-peer mode while the lists drain is allowed, and the
lists then hold their fronts again as their peers fill.

Watchdog
~~~~~~~~

The watchdog times the class list head as in the Scheduler chapter, and a
deferral restarts the count, since the head changes. The list fronts of a
class that a limit holds have a count of their own, which makes the class
due at the threshold (Scheduler, Watchdog). The picker then searches the
lists with a due front first, and a due staged front loads ahead of the port
lists. A peer at rate 0 for good (MIN_RATE 0 and STEP 0) therefore gets one
request of each class held on its lists back per threshold. A head to a
limited peer is deferred within a few cycles (the deferral level is above min rate and DRR), so a
class rarely expires on it, and if it does its head is granted on the
watchdog level. A waiting head is timed and can expire its class, but it is
not granted until its ID's bit clears. The watchdog target of the threshold
plus 64 cycles therefore does not hold for a waiting head, as it does not for
one that waits on a port list. Its wait is bounded by the drain of its list
(below) instead.

Wait bound
~~~~~~~~~~

A deferred request at position n of peer P's list, with B bytes in the n
requests up to and including it, returns within

.. code-block:: text

   (B + D) / (rate_P / 1024 * bytes_per_cycle) + 64 + max(6, 2k) * n

cycles once its port can take each front, where D is P's debt when the
request was deferred (at most 4,096 bytes), 64 is one epoch of fill, and k is
the number of lists that can be loaded meanwhile. Grants to P by expired
classes, and direct grants to P of IDs with nothing deferred while P is not
limited, add their bytes to B. The tracker's time to free block-wide
resources for each front comes on top, as for port lists. For example, with
P at the reset floor (MIN_RATE 64, 1/16 of the link) at x4, the 16th read of
64 bytes on P's list with a debt of 256 bytes returns within
(1,024 + 256) / 3.47 + 64 + 96, about 530 cycles.

While a limit holds P's fronts for good, each class with a held front gets one
of them back within its threshold plus 32 cycles (the pick, the staging and a
turn of the nine load candidates) of the last one loaded past its limits, plus
the tracker's time, so such a class is served at least once per threshold, as
by its own watchdog. A front on a stalling port's list counts as held while
its peer is limited, so this holds for it as well.

With per-peer mode off the same bound holds with the first term dropped, so
a list of n requests drains within max(6, 2k) x n cycles plus the tracker's
time, whatever the class limits.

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
   * - ``grant_t.kind``
     - scheduler to request queue, tracker, watchdog
     - adds ``GrantDeferPort`` (2'd3), a deferral for the head's port
   * - ``defer_ok_o``
     - request queue to scheduler
     - a deferral granted in this cycle finds the append slot two cycles
       later free, registered
   * - ``peer_limited_i``
     - ``tl_cc`` to request queue
     - 64 limited flags, registered, two cycles after the charging grant's
       status
   * - ``peer_deep_i``
     - ``tl_cc`` to request queue
     - 64 flags, set while a peer is limited and its level is below -2,048
       bytes, decoded from flip-flops in step with ``peer_limited_i``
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
   * - ``defer_status_o.peer_busy``
     - request queue to registers
     - DEFER_STATUS.PEER_BUSY, registered
   * - ``front_held_o``
     - request queue to watchdog
     - per class: a list front of the class is held by a limit, or is a
       stalling port list's front to a limited peer, registered
   * - ``front_taken_o``
     - request queue to watchdog
     - per class: a front of the class was loaded past its limits in the
       cycle before, registered
   * - ``front_due_o``
     - watchdog to request queue
     - per class: held fronts of the class go past their limits, registered
   * - ``port_limited_o``
     - request queue to scheduler
     - per port list: busy with a front that its peer's limit holds,
       registered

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
     - MODE [1:0], SHIFT [7:4]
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
any peer list holds a request, so DEFER_STATUS is nonzero whenever anything
is deferred. CC_CTRL gets no status bit of its own. DEFERRALS counts per class every class list head moved to a port or peer
list. Moves from a peer list to a port list are not counted.

Assertions
----------

The request queue asserts that an entry is in exactly one of the 72 lists, a
class list or the returned register, with 72 list values in the ownership
bits of the checks. An ID with any entry on a list, staged, moving or in the
register has its bit set (``IdBitSet_A``), and a set bit has such an entry
or had a returned grant of its row in the cycle before (``IdBitExact_A``).
The youngest entry read for the compare is known and its row was written
since reset. Every entry of an ID sits on the ID's list or on its port list
ahead of it, and entries of one ID are appended in sequence order. A move
takes only a staged
front whose port list holds requests or whose port refuses it, and a load
only a front whose port can take it, and from a peer list while peer limits
are on only one whose class is not limited or is due. A port list front goes
past a limited peer only when its class is due, it has claimed the peer, or
its port is stalling and the peer is not deep. For a staged front the peer rule is covered by the unit test
``rq_defer_peer`` instead. The staging register and the returned-head
register each hold at most one front, by counts kept apart from their valid
flags. A refill never reads the link word of its list's tail. The link RAM
has at most one write and one read per cycle, and the head RAM at most one
write.

The scheduler asserts that no ``id_deferred`` or ``id_waits`` head is granted
on any level, the watchdog included, counting its own deferrals in flight,
and that a deferral for the port is made only at PORT_WAIT.
A deferral is ``GrantDeferPort`` exactly when the head is deferred for its
port.
No ``peer_limited`` head is granted at the min-rate or DRR level while
``peer_limits_on`` is set, and no head is deferred for its peer without it.

``tl_cc_peer`` asserts that every level stays within -256 and 255 units, that
an inactive bucket is at zero and no limited flag is set outside per-peer
mode, that the rate stays at or above MIN_RATE in per-peer mode, and at or
below full rate unless MIN_RATE has been above full rate since the epoch
that last wrote every entry, that a peer is cut at most once in any WINDOW rounded up to epochs and
clamped to 1,023, that the sweep visits every entry once in 64 cycles, and
that no limited flag is set during the epoch that writes every entry. A deep
flag is set only with its limited flag.

As built
--------

The controller, the request queue and the scheduler follow the sections
above with the differences below. Each was tested by the unit and top-level
tests of the next section.

.. list-table::
   :header-rows: 1

   * - Unit
     - Difference from the plan
   * - ``tl_cc_peer``
     - The sweep stages do not carry the peer number. Each stage takes it from
       the sweep pointer less its offset, so s1 to s3 hold 2, 43 and 48 bits.
       The residue is added into the product in s2, and s3 only adds the fill
       and the charges to the level.
   * - ``tl_cc_peer``
     - A bucket gets no fill for an epoch in which it was inactive. A bucket
       that becomes active starts at level 0 with no residue, and one whose
       rate returns to full goes to 0. A MIN_RATE above full rate is held
       as the rate of every peer, which CC_PEER_RATE shows, and leaves every
       peer inactive and never limited. Such a rate stays after MIN_RATE is
       lowered until the peer's next raise or cut.
   * - ``tl_cc_peer``
     - The epoch that writes every entry is marked by a flag and the sweep
       pointer at which it ends, so the sweep never jumps. s2 and s3 look at
       the mode again, so an entry written back in the cycle after per-peer
       mode is left is already at full rate.
   * - ``tl_cc``
     - Marks reach the peer entries through the controller's mark register,
       one cycle after the tracker gives them. CC_PEER_RATE is valid within
       64 cycles of a write to CC_PEER_INDEX.
   * - ``tl_cc_peer``
     - A 9-bit level cannot leave -256 to 255, so that check is replaced by
       two that can fail: a charge never raises a level and a fill never
       lowers it.
   * - ``tl_tracker``
     - The class of a response comes from its header, which echoes the
       request's class. Only the peer is read from the tag table.
   * - ``tl_sched``
     - A head to a limited peer that its own port holds at a cap is not
       deferred for its peer. It stays under the port isolation rules, ages
       its port and goes to its port list at PORT_WAIT as ``GrantDeferPort``,
       which review case "a stalled port's read to a limited peer" asks for.
       The port list rules of Draining and waiting decide for a head whose
       port list is busy, and ``id_waits`` makes a head wait, before
       ``id_deferred`` and the peer limit are looked at.
   * - ``tl_sched``
     - An expired class's head to a limited peer is granted on the watchdog
       level only when it is otherwise eligible. While it waits for a tag or
       room it can still be deferred for its peer.
   * - ``tl_req_queue``
     - The refill does not forward appends into its tail compare. An append
       whose old tail is the entry that leaves goes to the head RAM and drops
       the refill, and a peer list refill is only made in a cycle without a
       class pop, so no deferral appends in the compare cycle. The append
       rule also covers an old tail that leaves in the deferral's grant
       cycle, which the protocol model showed is needed.
   * - ``tl_req_queue``
     - The list to load is picked without the peer limits, and a pick whose
       list's peer has become limited loads nothing in that cycle while the
       pointer moves on. A staged front is dropped or loaded by the peer of
       its list, not by its own peer, so requests that rule 1 put on another
       peer's list return with that list.
   * - ``tl_req_queue``
     - A move appends one cycle after it is decided, and an enqueue that lost
       its slot gets the next one, so it waits at most three cycles. A port
       list keeps its drain flag for one more cycle when a refilled front
       arrives, so the RAM output does not drive the peer limit select.
       PEER_BUSY rises one cycle after ``port_busy_o``, four cycles after the
       deferral's grant.
   * - ``tl_req_queue``
     - The assertion that the entries of one ID are appended in sequence
       order is not built, because sequence numbers are per class.
   * - ``tl_req_queue``
     - The peer picker reads the next list's front in the cycle the staged
       front leaves, and a second refill register lets the next list load
       while the last one waits for its link read, so a peer list front is
       staged every two cycles as on the port lists. A move still waits for
       a free refill register, because the next append to its port list
       rewrites the moved entry's link word.

Tests
-----

Unit tests join the existing benches, and the request queue's peer behaviour
has a bench of its own (``dv/unit/rq_peer``) that drives only the request
queue's ports. Its model keeps the 72 lists, the per-ID rows and the staged
front, and checks every return and move against the rules above. The
top-level tests below carry the prefix ``tb_`` in ``dv/tests.list``.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``rq_peer_lists``
     - random deferrals to 64 peers with random limited flags and port
       levels, loads, moves and refills, with writes among them. Checks
       per-ID order, one list per entry, the load and move rules, the
       head RAM port and the peer of every committed write head. Class
       grants of the front's port come in the two cycles before each load,
       and port 0 reads from P and Q with both lists draining, which must
       send neither list through port list 0
   * - ``rq_peer_id_order``
     - ID 5 alternating between a limited and a free peer, with ID 0 of the
       same port never deferred. The free-peer heads of ID 5 follow the
       limited one, and ID 0 is granted directly
   * - ``rq_peer_drain``
     - all limits cleared with 300 requests deferred over 20 peers. The lists
       empty in the stated bound while the ports keep issuing, and the
       waiting heads go only after their bits clear
   * - ``rq_peer_append``
     - a deferral and an enqueue in the same cycle, back-to-back deferrals to
       one peer list (tail forwarding), a move meeting a deferral, and a load
       and a move of a list's only entry in the pop cycle and in the append
       cycle of a deferral to that list, with the ownership assertion on
   * - ``rq_peer_front_due``
     - peers 20 to 39 limited for good with 100 or more requests deferred.
       Nothing returns in 500 cycles while no class is due and the held
       fronts are reported in every cycle, and with every class due all
       lists empty, each load reported as taken past its limits
   * - ``rq_defer_limited``
     - port 0 stalls and runs again with every class limited, and in
       alternate rounds every peer limited with peer limits on. Its port
       lists return everything whatever the class limits, and with peer
       limits on nothing while no class is due and everything once all are
   * - ``sched_front_watchdog``
     - a class with a held front is due within its threshold plus three
       cycles and stays due, a front taken past its limits restarts the
       count, a free front restarts it too, and each rise is one expiry
   * - ``sched_busy_wait``
     - port 0 stalls until its lists are busy and then runs again while its
       master keeps issuing. No head of a busy list is deferred below
       PORT_WAIT, and the lists empty
   * - ``sched_expired_defer``
     - an expired class with two to four reads of port 0 behind its busy,
       undrained read list and two of port 1 behind them. The port 0 reads
       are deferred, the first port 1 read is granted within WD_THRESHOLD
       plus one cycle per port 0 read and four more, and the class expires
       once
   * - ``tb_defer_zero_peer``
     - peer 5 cut to rate 0 for good (SHIFT 0, STEP 0, MIN_RATE 0) with 48
       class 2 reads. Every read is answered within 48 times WD_THRESHOLD
       plus 256 cycles
   * - ``tb_defer_mode_left``
     - ID 5 of port 2 issuing to peers 1 and 2 with PORT_CAP 256 while
       per-peer mode is left for off, per class and FIFO. DEFER_STATUS reads
       0 within the drain bound each time
   * - ``rq_peer_drain_bound``
     - 1, 2, 3, 4 and 8 peer lists (and port lists with per-peer mode off) of
       4 and 16 requests, limits lifted at once, quiet and beside class
       traffic. Every request returns within max(6, 2k) times its position
       plus 64 cycles
   * - ``rq_peer_link_reuse``
     - three or fewer free headers for most of 30,000 cycles with peer lists
       loading back to back. No link word of a pending refill's entry is
       written before the refill reads it (``LinkKept_A`` in the bench)
   * - ``rq_peer_drop_pick``
     - a staged front dropped for its peer in a cycle in which another list
       is picked, 24 times per seed. Every dropped front returns later
   * - ``rq_peer_queued_append``
     - deferrals to a list whose front waits in the queued refill slot, in
       the pop and the append cycle. Refills are queued and no append meets
       one (``NoAppendWhileQueued_A``)
   * - ``rq_ids_clear``
     - a returned grant of a row's youngest request with a deferral of the
       same row in r - 1, r, r + 1 and r + 2, two IDs of one folded row at
       eight ID bits, a move of a row's front with younger requests behind
       it, an entry freed and deferred again under another row, and a reset
       under traffic with random macro contents. The bit clears in r + 1
       exactly when nothing of the row is left, with ``IdBitSet_A`` and
       ``IdBitExact_A`` on
   * - ``sched_peer_defer``
     - a limited head is deferred within three cycles while other classes
       are granted every cycle. ``id_deferred`` heads are deferred in every
       scheduler mode and ``id_waits`` heads never granted
   * - ``sched_peer_expired``
     - an expired class's head to a limited peer is granted on the watchdog
       level, and one whose ID has deferred requests is not
   * - ``sched_port_wait_peer``
     - the stalled port's reads go to a limited peer. The first deferral is
       ``GrantDeferPort`` at PORT_WAIT and lands on the peer's list, and later
       heads follow at once, without restarting the port's age
   * - ``sched_peer_pass``
     - a read list holding reads to a limited peer: class heads of the port
       with nothing deferred are granted past it, and none of them is
       deferred behind it; once the peer is free its front claims it and the
       list empties; a moved front that its port cannot take makes such heads
       wait, not join the list
   * - ``tb_peer_capped_port_list`` (seeds 1 to 4)
     - port 3 at PORT_CAP 8 lines with one read in three to a peer at its
       floor keeps at least 0.90 of its rate to a free peer, and the limited
       ID keeps its order
   * - ``tb_peer_stall_return_floor``, ``tb_peer_stall_return_floor_long``
     - a port held with 64 reads to a peer on its read list, the peer cut to
       rate 0 for good, then the port released at PORT_WAIT 1,024 and 4,096.
       The peer's bytes over the next 3,000 cycles stay within the model's
       bound
   * - ``trk_returned`` with peer lists
     - class grants of the front's port in the two cycles before each load,
       with ``ReturnWithinLoadCap_A`` on
   * - ``cc_peer_aimd``
     - cut, window, period and floor of one peer against a model of the
       rules in epochs, with marks arriving in the take cycle. Runs from
       random macro contents with MODE written in the first cycle after
       reset, with per peer to off and back within one epoch, and with
       WINDOW and PERIOD at 0xFFFF
   * - ``cc_peer_bucket``
     - fill per epoch at x4, x2 and x1, the residue, charges rounded to 16
       bytes, the cap and the floor, limited and active flags
   * - ``cc_peer_window``
     - CC_PEER_INDEX and CC_PEER_RATE with VALID, under traffic, and VALID
       low in the first cycle of a new index
   * - ``cc_peer_high_floor``
     - a MIN_RATE of 1,025 to 2,047 under marks and charges. Every rate and
       CC_PEER_RATE read MIN_RATE and no peer is active or limited. After
       MIN_RATE is lowered to 64 every peer returns to full rate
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
       A, first on separate ports and then from one port with IDs 0 to 7 to
       A and 8 to 15 to B. B keeps at least 90% of its rate without marks,
       and A stays within its rate bound
     - the feature's aim, per-ID bits
   * - ``peer_many_marked``
     - 64 peers, the marked subset changing every 20,000 cycles. The rates
       follow the model and unmarked peers keep their share. With
       ``+MANY_SPLIT`` the phases mark halves and then the even peers, so
       the marked and unmarked IDs of a port mix
     - sweep, marks, per-ID rows and their clear
   * - ``peer_id_alternate``
     - one ID alternating between a limited and a free peer, other IDs of
       the same port to the free peer at full rate, then no marks, where the
       alternating ID runs at line rate
     - review case 16
   * - ``peer_mode_switch``
     - per peer to per class, to off and back, and the scheduler to FIFO,
       under traffic with deferred requests on shared IDs. DEFER_STATUS
       reads 0 within the drain bound
     - review case 13
   * - ``peer_strict_low_first``
     - strict priority, groups 0 to 6 busy, a class-7 write deferred to P
       ahead of class-0 reads, at the reset CC_STEP. The reads return within
       the wait bound (about 530 cycles for the 16th)
     - review case 14, the wait bound
   * - ``peer_one_congested``
     - the far target marks by its thresholds, 64-byte reads and writes to
       the single peer. The rate recovers to full and the last deferred
       request returns within the bound, with the link RAM port assertion on
     - review case 17
   * - ``peer_moved_port_stall``
     - a read of port 0 moved from P's list to port list 0 while port 0
       holds R low, with the next read of its ID at the head of class 2.
       Class-2 reads of ports 1 to 3 keep their rate, and then CC off drains
       P's list
     - busy port list before a waiting head
   * - ``peer_port_list_limited``
     - port 0 stalled past PORT_WAIT with reads to P and Q deferred, then
       released while P is at its floor. Reads of ports 1 to 3 in the same
       classes keep their rate
     - port list drain with a limited front
   * - ``peer_capped_front``
     - class 7 capped, with its read first on P's list, a read of the same
       ID to another limited peer deferred behind it, more reads of that ID
       to a free peer, and fronts on ten other peer lists. The ingress keeps
       the later reads of the ID in class 7. Class 1 and the other lists keep
       moving, and r7 leaves through the watchdog of its held front while
       class 7 stays over its cap
     - peer list drain with a limited class
   * - ``peer_link_events``
     - peers limited with full lists, a link down and up, then x4 to x2.
       Nothing is lost or duplicated and the limited peers' bytes follow the
       new width within one epoch
     - link down, width change

The review cases named above are those of the Design review, section
Per-peer congestion control review, where the fix of each is summed up.
Review case 15 (the budget) is covered by ``make flops`` with the feature in,
which must stay under 60,000 in all and within each unit's budget.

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
   * - peer in the append pipeline of the commit
     - request queue
     - 12
   * - ``nonempty`` and ``ready`` of 64 peer lists
     - request queue
     - 128
   * - class of the 64 peer list fronts
     - request queue
     - 192
   * - peer list staging, picker, tail forwarding, list pointers
     - request queue
     - 115
   * - refill bypass into the staging register
     - request queue
     - 60
   * - class grant of t - 1 for the load check
     - request queue
     - 8
   * - per-ID bits and list numbers (128 x 8)
     - request queue
     - 1,024
   * - clear of the per-ID bits (returned row, entry and valid, deferral
       flag)
     - request queue
     - 20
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
   * - sweep pipeline (s1 46 bits, s2 70), charge and response registers,
       rate window, sweep pointer, first-epoch flag
     - ``tl_cc``
     - 160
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
     - 3,085

That is 872 more than is left. We make room by moving the request queue's
block free list (128 x 7 bits, now a flip-flop FIFO) into a RAM FIFO with a
forced macro, like the header free list. Its output is already taken from a
prefetch register, so the allocation path sees no change. That gives about
880 back. The per-ID rows take the rest, so the per-block class and port map
below goes into a forced macro as well, for another 640. The block then comes
to about 59,350, with about 650 left for timing closure.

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
   * - per-block class and port
     - 128 x 5
     - one fakeregfile_128x64
     - 280.9
     - 640
     - 186.6
     - macro, for the budget
   * - youngest deferred entry per ID
     - 128 x 9
     - one fakeregfile_128x64
     - 280.9
     - 1,152
     - 335.9
     - macro

The peer list tails and the block free list cost about 81 um2 of macro over
the bare flip-flops and save their write enables and read multiplexers, so they are
about even in area. The per-block class and port map costs about 94 um2
more. It is read at every block return, and as a RAM it is read with the
registered return, so the release of the block's count comes one cycle later.
That only delays the block's reuse.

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
     - 552 (2,072 less 880 and 640)
     - 7,950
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
     - 930
     - 1,300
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
     - 1,567
     - 59,580

The budgets add up to 59,580 and leave 420 of the 60,000 unassigned. The
estimates come to about 59,350, so about 650 flip-flops are left for timing
closure.

With the request queue built (buckets, per-ID bits and the block free list
in its macro), ``make flops`` gives 59,405 in all and 8,160 for
``tl_req_queue``. The per-ID rows add about 372 to that and the per-block map
takes off 640, so the request queue comes to about 7,890 and the block to
about 59,140.

With everything built, the count of each unit and of the block is in the
Flip-flop budget section of the Tartu-LSL Specification (``make flops``). The
watchdog of held deferred fronts takes 144 flip-flops in the watchdog, the
deeper max-rate and congestion levels 112 in the scheduler, and the held,
loaded and peer-limited front flags 24 in the request queue.

