Request queue
=============

The request queue (``tl_req_queue``) holds every sub-request between the
ingress ports and the scheduler. All ports and classes share one header RAM of
512 entries and one write-data SRAM of 128 blocks of 256 bytes. The entries
are chained into sixteen lists, a read list and a write list for each of the
eight classes, and the scheduler sees only the head of each list. A port takes
a burst on AW or AR only once the queue has reserved the headers and blocks
of all its pieces, so a sub-request never waits for space. A class head that
its port holds up can be deferred to one of eight port lists, from which it
comes back through a returned-head register (see Port isolation and deferral).
The class lists live in ``tl_req_queue_lists``, the port lists and the
returned head in ``tl_req_queue_defer``, and the space accounting per class
and per port, with the reservations, in ``tl_req_queue_space``. The free lists
and the block owner map are in ``tl_req_queue_free``, and the header, summary
and write-data RAMs, which also give the popped entry, in
``tl_req_queue_store``.

Interfaces
----------

.. list-table::
   :header-rows: 1

   * - Signals
     - Peer
     - Use
   * - ``rsv_i``, ``rsv_open_o``, ``rsv_grant_o``
     - ingress ports
     - space reservations per port and direction (see `Reservations`_)
   * - ``req_valid_i``, ``req_ready_o``, ``req_i``, ``alloc_entry_o``,
       ``alloc_block_o``
     - ingress ports
     - one sub-request per cycle, with the entry and block it takes
   * - ``wdata_valid_i``, ``wdata_ready_o``, ``wdata_i``
     - ingress ports
     - one W line per cycle, ``last`` commits the write
   * - ``head_o``, ``head_next_o``
     - scheduler, watchdog
     - head of each class's read list and write list, and the entry behind it
   * - ``head_if_kept_o``, ``head_if_popped_o``
     - tracker
     - head the scheduler sees in the next cycle if the list is kept or
       granted in this one
   * - ``pop_i``
     - scheduler
     - grant (``grant_t``), registered. A head grant or a deferral pops its
       class list at the end of the next cycle, a returned grant frees the
       returned-head register at the end of its own cycle
   * - ``pop_valid_o``, ``pop_o``
     - tracker
     - the popped entry, ``PopLatency`` cycles after the grant
   * - ``data_rd_*``
     - packer
     - line reads, ``WdataRdLatency`` cycles
   * - ``pack_free_*``, ``flush_free_*``
     - packer, tracker
     - block returns
   * - ``port_room_i``
     - tracker
     - per port, free cap lines, free streaming lines and a write tag below the
       cap, registered
   * - ``class_limited_i``
     - scheduler
     - per class, over its max-rate cap or congestion limit, registered
   * - ``ret_head_o``
     - scheduler
     - the returned head with its class and direction, registered
   * - ``ret_if_kept_o``
     - tracker
     - the returned head of the next cycle if it is not granted in this one
   * - ``port_busy_o``, ``port_drain_o``
     - scheduler
     - per port list (2 * port + direction), registered
   * - ``defer_ok_o``, ``refill_req_o``
     - scheduler
     - a deferral may be made, no class grant or deferral may be made,
       registered
   * - ``defer_status_o``
     - registers
     - PORT_BUSY and RETURNED of DEFER_STATUS, registered

The minimums come from the registers ``RQ_MIN[i]`` (fields HEADERS,
WRITE_HEADERS and BLOCKS, one register per class), and the port caps from
``PORT_HDR_CAP[i]`` and ``PORT_LIMIT[i]`` (``cfg_rq_t``). The register block
applies the floors of the caps.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Array
     - Size
     - Written
     - Read
   * - Header RAM
     - 512 x (``rq_req_t``, port, block)
     - at enqueue
     - at grant, for the popped entry
   * - Summary RAM
     - 512 x (atomic, port, ID, cost, ``lines_m1``)
     - at enqueue of a write
     - at the write's commit
   * - Link RAM
     - 512 x (next entry, and the summary, sequence number, class and
       direction of that entry)
     - when an entry is appended behind a list tail, class or port list
     - at grant or deferral, to refill a class head, and to refill a port
       list head
   * - Data RAM, strobe RAM
     - 512 x 512 bits, 512 x 64 bits
     - one W line per cycle
     - packer reads
   * - Header free list
     - 512 x 9 bits, FIFO in a 1R1W RAM
     - one cycle after a grant
     - at enqueue
   * - Block free list
     - 128 x 7 bits, FIFO in a 1R1W RAM
     - two cycles after a block return
     - at enqueue of a write
   * - Block class and port
     - 128 x 5 bits
     - at enqueue of a write
     - one cycle after a block return

All RAMs go through ``tl_ram_1r1w``. After reset the free lists are empty and
entries and blocks are handed out from two counters in index order, so no RAM
has to be filled. Once a counter has run through its range, everything comes
from the free list. Per entry we also keep the ``sparse`` flag of a write in
512 flip-flops. The flag is
cleared when the entry is handed out and set by the commit of a sparse write,
so a read always pops with ``sparse`` clear. Without the clear, a read would
show whatever an earlier write or the power-up state left there, and that bit
goes into the request header and its CRC.

Enqueue
-------

One sub-request is taken per cycle, round robin over the ports that have one.
The queue shows the entry it would hand out on ``alloc_entry_o`` and the block
on ``alloc_block_o``, and makes ready the one port it picked. A write takes
both, a read only the entry. Every sub-request belongs to a burst whose space
is already reserved, so only the free lists can hold it back, in the few
cycles before a freed entry or block can be read from them.

A read joins its list at once. A write joins its list when the W line with
``last`` set is taken, so a granted write never waits for data. Both kinds go
through the same two-stage append pipeline, because a write's summary has to
be read back from the summary RAM. The pipeline appends one entry per cycle,
and for that reason a read is not enqueued in a cycle in which a W line
commits a write.

Every append takes the next value of one global sequence counter
(``enq_seq_t``), which the scheduler uses as the enqueue time in FIFO mode and
to order the two heads of a class.

.. list-table::
   :header-rows: 1

   * - Event in cycle t
     - Visible at
   * - read enqueued, or write committed by its last line
     - ``head_o`` in cycle t + 3 if the list was empty
   * - grant of a head
     - next head on ``head_next_o`` in cycle t + 1 and on ``head_o`` in cycle
       t + 2, entry on ``pop_o`` in cycle t + ``PopLatency`` (2)
   * - ``data_rd_en_i``
     - ``data_rd_data_o`` and ``data_rd_strb_o`` in cycle
       t + ``WdataRdLatency`` (2), held until the next read

Lists
-----

The grant reaches the queue late in the cycle, so we register it and pop the
list one cycle after the grant. The scheduler meanwhile takes the entry behind
the head on ``head_next_o`` for the list of its grant in flight, so one list
can still be granted in every cycle. A link RAM read and the register behind
it take two cycles, and with the pop a cycle late the entry two behind the
shown head has to be ready as well. We therefore keep each list as three part
lists used in turn: appends go to the parts in rotation, and so do pops. The
head of each part is kept in flip-flops (entry and summary), together with its
tail entry.

When the scheduler grants the head of part A in cycle t, the pop register
holds it in t + 1, while the queue still shows it on ``head_o`` and the
scheduler sees the head of part B on ``head_next_o``. At the end of t + 1
part A is popped, and the link RAM is read at its old head. In t + 2 part B is
shown and the RAM output refills part A at the end of that cycle. Part A is
not needed before its turn comes round again. For example, with entries 7,
9, 4 and 5 appended to the read list of class 3, part 0 holds 7 and 5, part 1
holds 9 and part 2 holds 4. Granting four times in a row shows 7, 9, 4 and 5
to the scheduler, with 5 fetched from the link entry of 7 while 9 is shown.

Appending to a part that is empty, or whose only entry is popped in the same
cycle, writes the head registers directly. Any other append writes the new
entry and its summary into the link RAM entry of the tail. A pop of the only
entry of a part empties it without a link RAM read.

The tracker registers the fit flags of a head in the cycle before the
scheduler sees it, so for each list we offer it both heads that the scheduler
can see next. We take them from the next state of the parts. The kept head is
that of the part the scheduler sees now (the part after the shown one if the
pop register holds this list), and the popped head is that of the part after
it. A part whose head is refilled in this cycle offers the link RAM output,
and an empty part offers an entry appended into it. Neither depends on the
grant. In the example above, while the scheduler is granted 9 (7 is being
popped), 4 is offered as the popped head, and in the next cycle, while 4 is
granted, 5 is offered from the link RAM output. The outputs are wires, and
the link RAM output reaches them 218 ps after the clock.

The header RAM is read once per grant, in the cycle of the pop at the head
entry of the popped list, and the popped entry is pushed to the header free
list in the same cycle. Its free list output is registered, so it can be
handed out to a new request two cycles after its grant at the earliest, as it
appears on ``pop_o``. The header read is already done by then, so the popped
contents are those of the old request. The entry on ``pop_o`` carries the
header, the port, the block and the ``sparse`` flag, and comes straight from
the header RAM output.

Port lists and the returned head
--------------------------------

A deferral pops its class list like a head grant, one cycle after the grant,
but the entry goes to the port list of its port and direction (list
2 * port + direction) instead of the tracker. It is appended in the same cycle
as the pop, from the class head registers, and its class and direction go with
its summary into the link RAM word, so one port list holds entries of every
class. The entry keeps its headers counted and its enqueue sequence number.

The append takes the single append slot of its cycle. The two-stage append
pipeline holds for that cycle, and no read is enqueued and no write committed
in it, so the summary RAM output holds as well. ``defer_ok_o`` is set unless
an append waited in the cycle before and would meet a second deferral, so
while deferrals come in every cycle the waiting appends get every other slot.
Without deferrals nothing changes, and one enqueue and one grant per cycle are
kept as before.

Each port list keeps its head entry, summary and class and its tail entry in
flip-flops. Appending to an empty list, or to one whose only entry is loaded
in the same cycle, writes the head registers directly. Any other append writes
the link RAM word of the tail.

In a cycle in which the returned-head register is empty, it is loaded with
the front of a port list, round robin over the lists that qualify:

.. list-table::
   :header-rows: 1

   * - Front
     - Port can take it when
   * - read
     - ``lines_m1`` + 1 is within ``cap_lines``
   * - write
     - ``write_tag`` is set
   * - atomic
     - ``write_tag`` is set and ``stream_lines`` is not zero

The front's class must also be clear in ``class_limited_i``. The levels of
``port_room_i`` miss the returned grant of the cycle before, so we take it off
them for its port. A streamed read takes its lines off ``stream_lines`` and a
read in the shared buffer off ``cap_lines``. A write clears ``write_tag`` for
that cycle, and an atomic also takes one streaming line. A returned grant in
the load cycle itself needs no correction, because the register is not empty
then.

A load copies the head from flip-flops. If the list held more than that
entry, its new head must come from the link RAM word of the loaded entry. We
read it in the first cycle in which the class lists do not read the RAM,
round robin over the lists that wait, and the head is valid two cycles after
the read. When a list waits and a class head is granted or deferred in the
cycle, the class pop of the next cycle will use the read port, so we set
``refill_req_o`` for that next cycle. The scheduler then makes no class grant
or deferral in it, and the read goes out in the cycle after. A list therefore
returns an entry at most every three cycles, or four with a refill request,
and the register takes a new entry at most every two cycles.

A returned grant clears the register at the end of its cycle. In the next
cycle the header RAM is read at the returned entry, the entry is pushed to the
header free list and its header is released for its class and port, exactly
as for a head grant, so the entry reaches ``pop_o`` after ``PopLatency``.

.. list-table::
   :header-rows: 1

   * - Event in cycle t
     - Visible at
   * - deferral
     - appended in t + 1, ``port_busy_o`` in t + 2
   * - load
     - ``ret_if_kept_o`` in t, ``ret_head_o`` in t + 1
   * - returned grant
     - ``ret_head_o`` empty and ``port_busy_o`` updated in t + 1, entry on
       ``pop_o`` in t + 2
   * - a port list waits for its refill read, and a class head is granted
       or deferred
     - ``refill_req_o`` in t + 1, refill read in t + 2 at the latest
   * - a deferral meets an append that waits
     - ``defer_ok_o`` clear in t + 1

``port_busy_o`` is set for a list that holds entries or whose port and
direction the returned register holds. ``port_drain_o`` is set for a busy
list whose front its port can take under the rules above and whose class is
not limited, or which is busy only through the returned register. While a
list's next head is on its way from the link RAM it keeps its last drain
flag. Both are registered from the next state, and ``defer_status_o`` carries
``port_busy_o`` and the register's valid flag.

Write data and blocks
---------------------

W lines are taken one per cycle, round robin over the ports, and written to
the data and strobe RAMs at the line ``{block, line}``. Lines outside a
sub-request's span are never written and never read.

Blocks come back on two paths. The packer returns a block on ``pack_free_*``
after reading its last line, and this is always taken. The tracker returns
the blocks of writes flushed before the packer took them on ``flush_free_*``,
which is ready in every cycle in which the packer returns nothing.

A returned block is registered first, because the packer's return comes late
in the cycle. In the next cycle the registered block reads its class and
port, which are kept in a forced register-file macro to save flip-flops. One
cycle later the block is pushed to the free list and its class and port
counts are released, so a block returned in cycle t is counted as held up to
cycle t + 2. This only delays its reuse. The block is still held while its
class and port are read, so no enqueue can write them in the same cycle.

Reservations
------------

Space is reserved for a whole burst before its port takes it on AW or AR, and
its pieces then take their entries and blocks from that reservation. Each
class has three register minimums: ``min_headers`` and ``min_write_headers``
of the header entries and ``min_blocks`` of the blocks. What the classes'
minimums leave is shared by all of them.

For each class we count its headers, its writes and its blocks from the cycle
a burst is reserved. A header stays counted until the cycle after its grant,
and a block until two cycles after its return. The "rest" of a class is every
header not covered by its write minimum::

   rest = headers - min(writes, min_write_headers)
   shared headers in use = sum over classes of max(0, rest - min_headers)
   shared blocks in use  = sum over classes of max(0, blocks - min_blocks)

A class can cover this much of a new burst from its own minimums:

* reads: ``max(0, min_headers - rest)`` headers
* writes: the same plus ``max(0, min_write_headers - writes)`` headers, and
  ``max(0, min_blocks - blocks)`` blocks

A burst of n pieces draws from the shared pool whatever of n its class can't
cover, headers for a read and both for a write. It may be reserved when those
draws fit in the shared pools, whose caps are 512 less the sum of every
class's ``min_headers`` and ``min_write_headers`` and 128 less the sum of
every ``min_blocks``, and when n fits in the free headers and blocks of the
queue. The register block keeps both caps at 16 or more, so that every class
can reach a burst of 16 pieces (Tartu-LSL Register Map, Requester).

Each pool is checked on its own. Where the class's own minimum covers all n,
the burst draws nothing from that shared pool, so it needs only the free
entries or blocks, even while the shared pool is over its cap after a change
of the minimums. The counts behind the own minimums miss the charges of the
current cycle (the grant of the cycle before and the bursts reported taken),
so a class charged in a cycle gets no reservation from its own minimums in
it. A burst taken on an open grant in the same cycle is counted as 16 shared
pieces, which covers whatever it takes beyond its class's own space.

As an example, with 8, 4 and 4 for every class and nothing granted, class 0
can take 424 reads of one piece (its own 8 and the 416 shared), after which
class 1 still takes 12 writes (4 for writes and 8 of its own) and class 2
takes 8 reads and then 4 writes. Class 0 could instead take 84 reads of five
pieces and would then have 4 headers left, too few for an 85th.

Grants
~~~~~~

Each port reports on ``rsv_i`` for its AW and its AR side:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``offer``
     - a burst waits at the port, from the cycle after the port first saw it,
       and has no grant yet
   * - ``taken``
     - the port took a burst on an open grant in the last cycle
   * - ``cls``, ``count``
     - class and pieces of that burst, zero pieces for a local error

The queue answers with two registered flags per port and side:

* ``rsv_open_o`` is an open grant. The port may take any one burst in that
  cycle, and reports it as taken in the next, when we charge it.
* ``rsv_grant_o`` grants the burst on offer, which we charge in the cycle of
  the grant. A port that can't take the burst at once keeps the grant until
  it can.

An open grant is what lets a port take a burst in every cycle, because the
next burst is not known when the grant is decided. Until the port reports it,
a burst taken on an open grant may need up to 16 pieces of any class, so we
count every open grant as 16 headers and, on AW, 16 blocks drawn from the
shared pool. The budget of a cycle is the shared cap less the shared use,
less the charges of the last two cycles (the shared use is summed from the
counts in two register stages), less the charges of this cycle and 16 for
every open grant of this cycle. The room left in the pool of 512 headers and
128 blocks is counted the same way. Every open grant given for the next cycle
takes another 16 of both, so a port that holds an open grant in every cycle
ties up 32. Open grants go first to the ports that took a burst in the last
cycle or have one on offer and then to the idle ones, as far as the budget
goes. An idle port that holds an open grant takes a lone burst at once.

Within each group the AW and AR sides are placed in one order. We number the
sides 2 * port + direction (AR is 0 and AW is 1) and place each at its number
XOR a 3-bit count that steps every cycle, lowest first. Every side then leads
once in eight cycles, and any two sides are ahead of each other in exactly
four of them. In particular the two sides of a port swap places every cycle,
so when the full shared pool leaves room for one open grant and port 0 keeps
both sides busy, the open grant goes to AR and AW in turn. A plain rotation by
one side per cycle would not do that, because AR 0 comes first whenever the
rotation starts anywhere but at AW 0, in seven cycles of eight.

A port with a burst on offer and no open grant may get a grant for exactly
that burst, from the budget that the open grants of the cycle leave. The open
grants take one 16 for every side within its port caps, up to the whole 16s
of the budget. An open grant on AW needs 16 headers as well, so while the
header budget has no whole 16 left, no blocks are set aside for the AW sides.
We make one such grant per cycle, round robin over the sides whose burst
fits, in the same numbering, starting after the side granted last. A side
that holds an open grant is left out, so with one open grant in play the
other side of a busy port gets the grant for one burst. A local error needs
no space and is granted whenever it is picked.

For example, with the reset minimums the shared pool has 96 blocks, so two or
three of the four AW sides hold an open grant at a time, the busy ones first,
while the 352 shared headers let every AR side hold one as well. A single port
sending writes of one piece takes one per cycle. With four ports writing at
once, the ports without an open grant are served with grants for one burst,
and a port on such grants takes a burst every three cycles (seen, granted,
taken). That still keeps up with writes of 256 bytes, whose four W beats take
four cycles.

A class that is below its own minimums is granted from them whatever the
shared pool holds, but not in a cycle in which it is charged. When another
class holds the whole shared pool, such a class therefore gets a burst every
other cycle over all its ports, and one port of it a burst every third cycle.
In ``rq_over_held`` (``make test``) 16 reads of one class on four ports
took 32 cycles, and 6 on one port took 17.

Bursts of one piece that keep coming can keep the shared pool from ever
emptying, and a burst that needs more of it would then never be reserved.
For example, with 16 shared headers and two ports sending single reads of a
class without minimums, a read of 16 pieces of another such class never
fits. We therefore follow one side, in the order of the open grants, whose
burst is on offer within its port caps and not granted, and note each pool,
headers or blocks, that it has been short of since. We count the cycles in
which it is passed over, that is:

* its burst fits and another side gets the grant for one burst, or
* its burst does not fit and another side gets a grant for one burst that
  needs a noted pool, or the 16 of a noted pool that the open grants of the
  cycle set aside for it.

While the followed burst lacks both pools, a draw of the second kind on one
of them counts only against an earlier draw on the other, made while the
burst did not fit, one pass for each. A pool that nobody else draws on only
drains and holds the burst in any case, and the shares of the open grants,
which come in nearly every cycle, would otherwise count every cycle. After 32
passes no other side gets an open grant or a grant that draws on a noted
pool, so the pools drain to it. A side that its port caps hold back is
dropped, because the caps decide when it goes. The passes of a cycle are
counted in the next from registers, so the hold stays a register compare in
the fit check.

A followed burst is passed over at most 32 times. Between two passes, and
after the last, a pool that it lacks gets nothing new from other sides, so
each such stretch lasts at most as long as the scheduler takes to grant what
the shared pools hold. In ``rq_shared_wait`` (``make test``) a read of 16
pieces was reserved 58 cycles after it was shown, and a write 86 to 95 cycles
after. In ``rq_shared_wait_mixed`` a write of 16 pieces took 68 cycles,
in ``rq_shared_wait_small`` a write of two pieces took 211 to 266 cycles
beside single writes and single reads that refill the two pools in turn, and
in ``rq_shared_wait_open`` a read of 15 pieces that its port cap keeps from
open grants took 65 cycles beside single reads taken on open grants.

Bursts of one size that take turns at a full pool do not pass each other
over. While the pool is full all of them lack it and none draws on it, and
when an entry comes back the followed burst fits and either is granted or
loses one turn of the round robin. For example, with three ports of single
writes whose block caps add up to one more than the shared blocks, and single
reads on 32 shared headers, ``rq_shared_turns`` takes 166 or 167 writes and
166 or 167 reads per port in 10,000 cycles at a grant in every tenth cycle.
When blocks come back slowly, the reads fill the grants that the writes leave
(934 to 946 reads and 54 to 66 writes for 1,000 grants). A burst that waits
for blocks that nobody can take is not passed over either, so when the packer
stops, the reads of the same ports still take every grant.

No grant is made while the queue is in reset or in the first four cycles
after it, so the first grants reach the ports in the sixth cycle after reset.

New register values are taken over in the cycle after they change, also
under traffic. The shared use is summed again from the per-class counts, so it
always follows the minimums in force. No grant is made for three cycles after
a change, while the sums and the caps are formed from the new values.

A change can leave the other classes holding more of the shared pool than the
new minimums allow. The pool then takes nothing until enough of it has been
granted, while every class below its minimum is still granted from free
space. For example, with 4, 2 and 2 for every class, classes 1 to 7 may hold
420 reads, 392 of them from the shared pool. If class 0's minimums are then
raised to 96 headers and 16 write headers, the shared cap falls from 464 to
358. Class 0 can take 92 reads at once, one for each free entry, and the
other 4 as soon as 4 reads of the other classes have been granted. The shared
pool takes nothing until 34 of them have been granted. In ``rq_min_change``
(``make test``, seeds 1 to 3) the new values were in force five cycles after
the write, and the 99 to 106 headers and blocks over the new cap drained
within 189 to 223 cycles at a grant rate of one half.

Port caps
~~~~~~~~~

Per port we count the headers of reads, the headers of writes and the blocks,
reserved or in the queue, the same way as the class counts. A header is
released at its grant, a head grant or a returned grant, and not at a
deferral, so deferred entries keep counting against their port. A block is
released at its return, by the port we keep for each block.

An open grant of a side is given only while the port's count of that side,
plus the burst granted in the cycle before, the burst just taken on an open
grant and the open grant in force, each counted at 16 pieces until reported,
leaves 16 more pieces within the cap. A grant for one burst needs the burst's
own pieces within it. An AW side checks the header and the block cap. The open
grants of a cycle take 16 of the shared budgets only for sides that are within
their port caps, so a port at its cap does not hold back grants for one burst
of other ports.

A new cap goes through the same settling as new minimums, so it is in force
within five cycles of the write. A lowered cap takes nothing back. The port
simply gets nothing on that side until its count is below the new cap by the
pieces it asks for.

For example, with a read cap of 20 and nothing granted, a port takes exactly
20 reads of one piece. With a read cap of 33 it takes six reads of five
pieces and then three of one piece. With a write header cap of 40 and a block
cap of 24 it takes 24 writes.

Size and timing
---------------

Synthesized alone at the slow corner with the unit constraints (every port
delayed by 30% of the 2.22 ns cycle), the queue meets 450 MHz with 39 ps
beyond the 222 ps margin (``make tools-pnr-synth-tl_req_queue``). The latest
path runs from ``rsv_i`` through the reservation budgets to the registered
grant charge. Without the port lists and caps the same target gave 34,674
cells, 6,400 flip-flops and 45 ps.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - cells
     - 42,767
   * - flip-flops
     - 7,379
   * - register-file macros (128 x 64)
     - 60: data 32, strobes 4, headers 12, summaries 4, links 4, free list 4

The flip-flops are mostly the heads and tails of the 48 part lists, the
``sparse`` flags, the block free list and the class of each block. The port
isolation added 979 of them:

.. list-table::
   :header-rows: 1

   * - State
     - Flip-flops
   * - eight port lists: head entry, summary and class, tail entry, busy and
       refill flags, refill stage
     - 500
   * - returned-head register and its returned grant of the cycle before
     - 64
   * - per-port counts (12 counters) and the port of each block (128 x 2)
     - 368
   * - flags to the scheduler, pop stage of the returned grant, round robin
       pointers of the loads and refills
     - 47

``ret_if_kept_o`` is the one new output that is not a register. It runs from
the head registers of the port lists, ``port_room_i`` and ``class_limited_i``
through the fit compares and the round robin of the loads. ``make flops``
was not run, because the top level does not yet connect the new ports.

Checks
------

The module carries assertions that the free lists never overflow and that the
free list counts plus the held entries and blocks always match what the
counters have handed out, that no entry or block is handed out while held,
that no entry is linked twice or popped unlinked, that a grant only pops a
valid head and never a part that is being refilled.

For the port lists we keep, for the checks only, the owner of every linked
entry (one class list, one port list or the returned register) and the length
of every port list. A pop, a deferral, a load and a returned grant must each
take the entry from the place it is recorded in, so an entry is always in
exactly one place. A port list holds only heads of its own port and, by its
append, its own direction. The link RAM has at most one write and one read
per cycle, a deferral or a class grant is made only when the flags allow it,
a deferral pops only a valid head, the register is loaded only while empty
and granted only while valid, and it holds its entry until the grant.

The space accounting keeps, for the checks only, the reserved and the queued
entries and blocks of every class apart. Its assertions hold that a piece is
enqueued only against a reservation of its class, that neither part ever goes
below zero and that together they equal the counts, that the headers and
blocks never exceed the queue, that the lagging shared sum with the recent
charges never falls below the true shared use, and that with the pool within
its cap every class's unused minimum is free. Two more work from the settings
alone, with the caps summed in the check and the cycles counted since the
settings last changed. A charge decided under earlier settings reaches the
counts at most two cycles after a change, so from the third cycle on a shared
pool within its cap stays there and one above its cap never grows. The
minimums must leave 16 of each pool shared. No grant is made in reset or while new settings are taken over, a port
never has an open grant and a grant for its burst at once, and a grant goes
only to a burst on offer.

For the waiting burst a check counts, in each follow, the cycles in which
another side got a grant for one burst or a share of the open grants. A side
is due only after 31 of them, so the passes cannot be counted from plain
cycles. A pool counts as drawn on only while it is noted.

No per-port count is released below zero. A count may lie above its cap only
after the cap was lowered, so the cap assertions are made once every charge
in flight was decided under the caps in force. From then on a count is within
its cap or no larger than in the cycle before.

Verification
------------

The unit testbench ``dv/unit/req_queue/tb_req_queue.sv`` drives four ports,
a random scheduler, a packer that reads back every line of every granted
write and returns blocks on both paths, and checks everything against a
reference model of the lists, the headers, the data and the reservation rule
above. Each port shows a burst of 1 to 16 pieces on each side and reports it
as the ingress does, keeps a grant it can't use at once, and sends the pieces
of its taken bursts. The model charges a burst when it is taken on an open
grant or granted, and checks after every cycle that the headers and blocks
fit in the queue and that no reservation took the shared pools past their
caps. Once a test drains, the model and the queue must count nothing. The
tests start from random register state. Every input of the queue, the
settings included, changes at the falling clock edge, because a change at the
rising edge would race with the queue's own registers.

The scheduler model also defers class heads and grants the returned head, and
drives ``port_room_i`` and ``class_limited_i`` at random, with some ports
stalled (no room at all) for a while. It defers only when ``defer_ok_o`` is
set and makes no class grant or deferral while ``refill_req_o`` is set. In
the deferral tests it keeps the port rules of the scheduler chapter: a head of
a stalled port is only deferred, a head whose port list is busy (by
``port_busy_o`` or by the model's own deferral of the cycle before) is
deferred, or waits while the list drains. The model keeps the port lists and
the returned register. Every load must take the front of a port list whose
port could take it by the levels of the load cycle, less the returned grant
of the cycle before, and whose class was not limited. The register must keep
its entry until its grant, be empty in the cycle after, and show what
``ret_if_kept_o`` offered. ``port_busy_o`` and ``defer_status_o`` are compared
with the model every cycle. Under the port rules every class, port and
direction must be granted in append order. The model also counts headers and
blocks per port and checks that no reservation takes a port side past its cap,
where a changed cap counts at the larger of the old and the new value for
five cycles after the write.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``rq_random``
     - 20,000 cycles of random bursts, enqueue, commit, grant, read back and
       block return, then 10,000 cycles with grants starved so that the queue
       runs full. Checks list order, head contents, pop contents and latency,
       data and the reservation rule on every reservation.
   * - ``rq_reserve``
     - exact counts each class gets when nothing is granted, for headers and
       for blocks, with bursts of one piece and of five
   * - ``rq_class_full``
     - class 0 fills its space, then bursts of class 0 wait on two ports
       while classes 1, 2 and 3 on the other ports get exactly what their
       minimums hold. One class 0 burst is taken once one class 0 entry has
       been granted, and not before
   * - ``rq_four_ports``
     - four ports show bursts of 16 pieces in the same cycle: of one class
       with 40 blocks free exactly two are taken, and a third once 8 more
       blocks are back. With one class per port and each class's own 16
       blocks free, all four are taken and nothing more of those classes
   * - ``rq_edge``
     - a read of 16 pieces is taken with exactly 16 headers free, and a write
       of 16 pieces waits with 15 blocks free and is taken after the 16th
       comes back
   * - ``rq_flush``
     - random traffic in which, for 400 cycles, every popped write has its
       block returned on the flush path while bursts are half enqueued. After
       the drain class 0 gets its exact 424 reads again
   * - ``rq_throughput``
     - 300 reads and 100 writes of one list granted in as many cycles, and
       reads enqueued in consecutive cycles from the free list
   * - ``rq_reset``
     - reset in mid-traffic, then traffic again
   * - ``rq_min_change``
     - new minimums for class 0 written while classes 1 to 7 hold a nearly
       full queue and nearly every block, so the change always leaves shared
       use above the new cap: they are in force within five cycles, the
       shared use above the new cap drains, the reservation rule holds on
       every reservation, and with the shared pool filled by class 1, class 0
       still gets exactly the headers left of its new minimum
   * - ``rq_defer``
     - four rounds of 4,800 cycles of random traffic with deferrals, returns,
       random port levels and class limits and randomly stalled ports, one of
       them with dense deferrals and one with grants starved, each followed by
       a drain. Then port 0 stalls for 3,500 cycles while every port keeps
       issuing: port 0 gets no grant and holds no more than its caps, and
       every other port keeps at least half the grant rate it had before.
       Checks the load rule, the register, the flags, append order per class,
       port and direction, and the per-port caps
   * - ``rq_over_held``
     - nothing granted, class 0 holds 20 headers more of the shared pool than
       a raise of class 7's minimums leaves. Exactly one of two 10-piece
       reads of class 3, then its 6 single reads, 16 of class 7 and 20 writes
       of class 5 are taken, the shared use does not grow, and writes of
       four classes racing for the last 72 entries take exactly 18 of 4
       pieces
   * - ``rq_min_lower``
     - a header and then a block minimum lowered while its class holds it
       and class 0 the whole shared pool. The shared use stays within the
       new caps and the cap assertions hold
   * - ``rq_min_random``
     - 60 rounds of random minimums that leave 16 headers and 16 blocks
       shared, written under traffic with pauses of the bursts around each
       write, then a drain
   * - ``rq_shared_wait``
     - 16 shared headers and blocks, single reads (then writes) of a class
       without minimums on two ports. A burst of 16 pieces of another such
       class must be taken within 3,000 cycles
   * - ``rq_shared_wait_mixed``
     - 16 shared headers and blocks, single writes of a class with only 16
       write headers of its own on port 2 and single reads of a class
       without minimums on port 3. A write of 16 pieces of another such
       class on port 1 must be taken within 176 cycles, while ports 2 and 3
       keep having bursts taken
   * - ``rq_shared_wait_small``
     - as ``rq_shared_wait_mixed`` with a write of two pieces and a grant in
       every fifth cycle, so that the single writes and reads refill the two
       pools in turn. The write must be taken within 496 cycles (two grants
       per pass, one grant per entry of the two pools and 16 cycles)
   * - ``rq_shared_wait_open``
     - 48 shared headers, a read of 15 pieces on a port whose read cap is 15,
       so it gets no open grant, beside single reads of two ports taken on
       open grants. The read must be taken within 96 cycles
   * - ``rq_shared_turns``
     - 95 shared blocks against three block caps of 32 and 32 shared headers,
       single writes and single reads on ports 1 to 3, a grant in every tenth
       cycle. Each port's writes and reads must lie within 10% of the mean of
       the three in 10,000 cycles, and with blocks coming back at 1% of the
       packer's rate, and again with the packer stopped, ports 1 to 3 must
       take at least 0.95 of the grants
   * - ``rq_shared_stuck``
     - as ``rq_shared_turns`` with block caps that do not bind, the packer
       stopped, writes of four pieces on port 1 beside single writes, and then
       single reads. The reads must take at least 0.95 of the grants
   * - ``rq_port_caps``
     - exact counts at the port caps when nothing is granted (reads, writes
       bound by headers or by blocks, bursts of five), a read taken only
       after a grant of its port, a deferred read still counted until its
       returned grant, a lowered cap that takes nothing back and admits the
       next read only below it, 5,200 cycles of traffic with deferrals in
       which one port's caps change every 400 cycles, and the exact counts
       again after the drain
