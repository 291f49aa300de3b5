Ingress
=======

Each of the four AXI4 slave ports has its own ingress (``tl_ingress``). It
checks every burst, cuts it into sub-requests of at most 256 bytes that never
cross a 256-byte boundary and hands them to the request queue, one per cycle.
W beats follow into the lines of the blocks that the queue gave the write
pieces. On the way back it turns the tracker's lines into R beats and its
write completions into one B per burst, and it answers locally the bursts that
must never reach the link. The parts are ``tl_ingress_split`` (one per address
channel), ``tl_ingress_wdata`` and ``tl_ingress_rsp``.

AW and AR are checked as they arrive, and a burst is taken only once the
request queue has reserved the header entries and blocks of all its pieces.
It then waits in a two-entry queue per channel until it is split. AWREADY and
ARREADY are formed from registers alone: the queue's registered not-full flag
and the request queue's registered grants. B leaves through a spill register
(``tl_spill``). W and R run combinationally through the port. W beats are not
stored but merged straight into the line for the request queue, and R is
driven from the tracker's line (both below). No channel takes a transfer while
the port is in reset or in the first cycle after it.

Interfaces
----------

.. list-table::
   :header-rows: 1

   * - Signals
     - Peer
     - Use
   * - ``s_aw*``, ``s_w*``, ``s_b*``, ``s_ar*``, ``s_r*``
     - AXI master
     - AXI4 slave port, with ``AWATOP`` added
   * - ``rq_req_*``, ``rq_alloc_entry_i``, ``rq_alloc_block_i``
     - request queue
     - sub-requests, held stable while valid
   * - ``rq_wdata_*``
     - request queue
     - W lines of accepted write pieces
   * - ``rsv_o``, ``rsv_open_i``, ``rsv_grant_i``
     - request queue
     - space reservations of the AR and AW sides
   * - ``rd_line_*``
     - tracker
     - read lines, whole pieces in order per ID
   * - ``wr_done_*``
     - tracker
     - one completion per write piece
   * - ``status_o``
     - registers
     - number of bursts answered locally in the cycle before (0 to 2, one
       per address channel), added to ``LOCAL_ERRORS[i]``

The port reads the registers CLASS_MAP0/1, APERTURE_BASE, APERTURE_MASK and
NODE_FIELD.

Sub-requests
------------

A burst covers one run of bytes, or two for a WRAP burst that does not start
at its wrap boundary (from the start address to the end of the wrap container,
then from the container start up to the start address). The first beat of an
INCR burst may be unaligned and then covers only the bytes from its address to
the end of its ``2**AxSIZE`` chunk. We walk each run from its first byte and
end a piece at the run's end or at the next 256-byte boundary, whichever comes
first. Beats never straddle a boundary because they are at most 64 bytes.

For example, a read of ID 3 at ``0x...2f2`` with ``ARSIZE`` = 2 and
``ARLEN`` = 20 covers bytes ``0x2f2`` to ``0x343`` and gives two pieces:
``0x2f2`` to ``0x2ff`` (4 beats, the first one of 2 bytes) and ``0x300`` to
``0x343`` (17 beats). A WRAP read of 16 beats of 64 bytes at ``0x5c0`` has the
1 KiB container ``0x400`` to ``0x7ff`` and covers ``0x5c0`` to ``0x7ff``, then
``0x400`` to ``0x5bf``. That gives five pieces in beat order:
``0x5c0``-``0x5ff``, ``0x600``-``0x6ff``, ``0x700``-``0x7ff``,
``0x400``-``0x4ff`` and ``0x500``-``0x5bf``.

.. list-table::
   :header-rows: 1

   * - Field of ``rq_req_t``
     - Value
   * - ``addr``, ``bytes_m1``
     - first byte of the piece and its length minus one
   * - ``lines_m1``
     - 64-byte lines the piece touches, minus one
   * - ``cost``
     - ``bytes_m1 + 1``, or for an atomic its outbound plus inbound bytes
   * - ``piece.offset``
     - ``addr[7:0]``, the address of the piece's first beat
   * - ``piece.beats_m1``
     - AXI beats in the piece minus one
   * - ``piece.first``, ``piece.last``
     - first and last piece of the burst
   * - ``cls``
     - see below, the same for every piece of a burst
   * - ``dst_node``
     - 10 bits of the address from bit ``node_lsb`` up
   * - ``id``, ``size``, ``prot``, ``atop``
     - from the address channel

An atomic is always one piece with ``addr`` = ``AWADDR``,
``bytes_m1`` = ``2**AWSIZE - 1``, ``lines_m1`` = 0 and one beat. Its
outbound data is the window of ``2**AWSIZE`` bytes aligned to that size that
holds ``AWADDR``, and the target issues it with the same address, size and
burst type (Atomics, below).

The AR and AW splitters take turns at the queue. A write piece goes only when
the W path has room to note it (eight pieces), and when the queue accepts it
the W path learns its entry, block, class and beat layout.

Space reservations
------------------

Before a burst is taken, the request queue reserves one header entry for each
of its pieces and, for a write, one block each (see Reservations in the
request queue chapter). The count is worked out from AxADDR, AxLEN and AxSIZE
as the burst arrives, with the same runs as the walk above: for each run, the
256-byte block of its last byte less the block of its first byte, plus one.
The block numbers are address bits 11:8, so no divide is needed. The count is
exact for every burst type. A FIXED burst has one beat and one piece, and a
WRAP burst has one or two runs inside its container, so the example above
counts 3 + 2 = 5. An atomic counts one piece, and a burst that is answered
locally counts none and reserves nothing. A burst never crosses 4 KiB, so no
burst needs more than 16 pieces.

The port reports the burst on each side to the queue on ``rsv_o``. From the
cycle after it first sees the burst it offers it with its class and count.
The queue answers with a registered open grant, with which the port may take
any one burst, or with a grant for the burst on offer. A burst taken on an
open grant is reported as taken in the next cycle, and the queue charges it
then. A granted burst was charged at its grant, and if the two-entry queue is
full the port keeps the grant until it can take the burst. AWREADY is
therefore high when the two-entry queue has room and the port has an open
grant, a grant in this cycle or a grant it kept. The class and count are
noted in the cycle the port first sees the burst and used until it is taken,
so the queue charges exactly what it granted.

Local errors
------------

These bursts are answered by the port and never sent:

.. list-table::
   :header-rows: 1

   * - Condition
     - Response
   * - ``(addr & aperture_mask) != aperture_base``
     - DECERR
   * - FIXED burst of more than one beat, reserved burst type, or
       ``AxSIZE`` above 64 bytes
     - SLVERR
   * - INCR burst whose last byte lies in another 4 KiB page
     - SLVERR
   * - WRAP burst of a length other than 2, 4, 8 or 16 beats, or with an
       unaligned address
     - SLVERR
   * - write whose ``AWATOP`` has bits 5:4 clear but is not zero
     - SLVERR
   * - malformed atomic (next table)
     - SLVERR

A refused read gets its whole burst of ``ARLEN + 1`` beats with the error and
RLAST on the last. A refused write has its W beats taken up to WLAST and
dropped, and then gets one B. A refused AtomicLoad, AtomicSwap or
AtomicCompare, or one with an undefined ``AWATOP``, gets its B and one R beat.

A refused burst is answered only once no older burst of its port, ID and
direction is still queued or outstanding (for an atomic, of either
direction), and no younger burst of that ID starts until the answer has been
handed out (a B to the B spill register, an R burst to the master with its
last beat). The answer of a read waits for the tracker to
finish the burst it is sending, so it is never slipped into another burst.

Atomics
-------

An atomic is a write whose ``AWATOP`` bits 5:4 are not zero. We carry AtomicStore,
AtomicLoad, AtomicSwap and AtomicCompare, each single-beat as AXI5 requires:

.. list-table::
   :header-rows: 1

   * - Kind
     - ``AWATOP``
     - Size
     - Address and burst
     - Cost
   * - AtomicStore
     - ``01xxxx``
     - 1 to 8 bytes
     - aligned to the size, INCR
     - size
   * - AtomicLoad
     - ``10xxxx``
     - 1 to 8 bytes
     - aligned to the size, INCR
     - 2 x size
   * - AtomicSwap
     - ``110000``
     - 1 to 8 bytes
     - aligned to the size, INCR
     - 2 x size
   * - AtomicCompare
     - ``110001``
     - 2 to 32 bytes
     - aligned to half the size, INCR when aligned to the size, else WRAP
     - 1.5 x size

``AWLEN`` must be zero. An atomic starts only when no other transaction of
its ID is outstanding in either direction, and no transaction of its ID starts
until its B and, except for AtomicStore, its R have been handed out. The W
line of an atomic carries the strobes of its whole aligned container, which
for a wrapped AtomicCompare starts below ``AWADDR``.

These rules follow the order in which AW and AR took the bursts, so the R
beats of an ID come back in that order. The two queues keep no common order,
so for each read in the AR queue we count the atomics of its ID that AW took
before it and still holds (two bits per entry). The count is taken when the
read is accepted and goes down whenever such an atomic leaves the AW queue. A
read at the AR head waits while its count is not zero, and an atomic at the AW
head also waits while a read of its ID with a zero count, which is older, is
queued. A read taken in the same cycle as an atomic counts as the older. For
example, with a write of ID 1 outstanding, an AtomicLoad of ID 1 waits for it
at the AW head, and a read of ID 1 taken after the atomic waits behind it,
whereas a read taken before the atomic goes first.

Class and node
--------------

The class is ``class_map[AxQOS]``. While any older burst of the same port, ID
and direction has been accepted and not yet answered, a burst takes that
burst's class instead, so a change of QoS can never let one ID overtake itself
through another class list. The class is fixed in the first cycle the port
sees the burst, because its space is reserved in that class, and kept for all
its pieces. Until the handshake older bursts can only finish, and no new one
can appear, because the burst holds its channel.

Per ID and direction we keep the number of started bursts that are not yet
answered (2 x 16 counters of 10 bits at ``AxiIdWidth`` = 4) and their class.
A count goes up when a burst starts and down when its B is handed to the
B spill register, or when the master takes its last R beat, which is also the
cycle its last line is released to the tracker. Atomics and local errors are
tracked by their own flags instead of these counts. Older bursts that are
accepted but not yet started wait in the two-entry queue, so we also keep the
ID, class and kind of the last two bursts taken and look the new burst's ID
up there. All older bursts of one ID and direction that are left share one
class, so any match gives it.

Write data
----------

The W path takes beats in the order of the pieces the queue accepted. Each
beat's strobes are cut to the bytes the beat covers, and beats that fall into
one line are merged, so a line leaves for the queue when the next beat moves
to another line or the piece ends. The last line of a piece carries ``last``,
which commits the write, and ``sparse``, which is set unless every byte from
``addr`` to ``addr + bytes_m1`` was strobed. A line is taken by the queue in
the same cycle as the next beat enters, so full-width beats flow at one per
cycle.

No W beat is stored on its own. The line register is the only W storage, and
``s_wready_o`` says in the same cycle whether the beat can go into it: the
piece of the beat is at the head of the write piece queue, and the line is
being filled or leaves for the queue in this cycle. ``s_wready_o`` never looks
at ``s_wvalid_i``, but it follows the request queue's ``rq_wdata_ready_i`` of
the same cycle through a few gates. A beat taken on W in cycle 0 is merged in
cycle 0, and its line is offered on ``rq_wdata_o`` in cycle 1 when the beat
ends the line.

W is therefore not taken before the queue has accepted the piece that the
beat belongs to, and it stops in every cycle in which the queue holds a full
line back. AXI allows a slave to wait for AW before it takes W, so a master
that follows the protocol never deadlocks on this. It is the price of an area
trade (Area trades, in the overview): the eight-entry RAM FIFO that held W
beats before used 13 register-file macros per port (1,328 um2), two thirds of
the area of the port's standard cells.

Read data and B
---------------

The tracker sends each piece as whole 64-byte lines in order, and keeps the
lines of one piece together. For every beat of the piece we output the line
that holds the beat's address, so a narrow beat finds its bytes on its own
lanes, and we move to the next line when the next beat's address leaves the
current line. RLAST is set on the last beat of the last piece of the burst.
R beats of different IDs may follow each other at piece boundaries, as AXI4
read interleaving allows.

R has no register of its own. The tracker holds a line stable until it is
taken, so RDATA, RID and RRESP come from ``rd_line_i`` through a multiplexer
and RLAST from the beat counter. The line is taken at the R handshake of the
last beat it serves. This makes ``rd_line_ready_o`` follow ``s_rready_i``
through a few gates, and the tracker must take it as an input of the same
cycle. With ``s_rready_i`` high R moves one beat per cycle, and a line
reaches the port in the cycle the tracker offers it.

A locally answered read shows zero data. It is multiplexed in only between
tracker bursts and only by a registered flag that changes in a cycle where no
tracker beat is shown and not taken, so a stalled beat is never swapped for
another.

Each write piece comes back as one completion. We keep the worst response so
far per ID (DECERR above SLVERR above OKAY) and send one B with it when the
completion with ``last`` arrives. An atomic's B and R come back the same way,
marked ``atomic``.

Size and timing
---------------

``make flops`` counts 2,651 flip-flops per port, and the port has no
macro. Laid out alone (``make pnr``), one port meets 450 MHz at both corners
with 14,536 cells and 1,897.8 um2 of standard cells. The largest groups are listed below.

.. list-table::
   :header-rows: 1

   * - Storage
     - Flip-flops
   * - line being merged from W beats (``rq_wdata_o``)
     - 599
   * - AW and AR queues after the checks
     - 486
   * - write piece queue (8 entries)
     - 424
   * - per-ID burst counts and classes
     - 416
   * - spill register of the sub-request
     - 216
   * - reservation reports of both sides and the last two bursts taken on
       each
     - 54
   * - W beat FIFO (pointers and count, the beats are in RAM)
     - 12

Verification
------------

The unit testbench ``dv/unit/ingress/tb_ingress.sv`` drives the port with an
AXI master and stands in for the request queue and the tracker. Its reference
model lists every beat address of a burst from the AXI rules and groups the
beats into pieces at 256-byte boundaries and wrap jumps, which is a different
method from the splitter's walk over runs. It checks every sub-request field,
every W line with its strobes, ``last`` and ``sparse``, every R byte on the
beat's lanes against a memory pattern, RLAST, the RRESP of every beat against
errors injected per piece, every B code including the worst of injected piece
errors, per-ID response order in the order AW and AR took the bursts, the local
error codes and their count on ``status_o``, the class rule, that an atomic
never overlaps another transaction of its ID and that no burst overtakes an
older one of its ID when either is an atomic. Directed bursts cover
narrow and unaligned INCR, WRAP from the container start and from its middle,
FIXED, 4 KiB crossings, the aperture, oversized beats and every atomic kind,
well formed and malformed. In place of the queue's space accounting the
testbench hands out open grants and grants for the burst on offer at random.
It checks that every offered and reserved count is the number of pieces of its
model, that no burst is taken without a grant, that a taken report follows
exactly the bursts taken on an open grant, and that every sub-request has a
reservation of its own class. The pieces reserved per class must come back to
zero whenever the port is idle. Every test ends with 600 random bursts and
starts from random register state.

.. list-table::
   :header-rows: 1

   * - Test
     - What it adds
   * - ``ingress_split``
     - the directed bursts once without and once with backpressure, and an
       atomic that arrives while a read of its ID is out
   * - ``ingress_reset``
     - four resets with bursts in every stage, with valid already high in the
       first cycle after each reset, and no channel ready during reset
   * - ``ingress_stall``
     - 400 random bursts while R and B, the queue's W line input, the tracker
       and the grants are stalled in turn for 20 to 60 cycles, so that W is
       held at the port and local answers meet stalled tracker beats
   * - ``ingress_atomic_order``
     - atomics, refused ones too, that wait at the AW head behind a held
       write, with reads of their ID taken before and after them, two
       atomics in a row, and atomics and reads of one ID taken in the same
       cycle
   * - ``ingress_rate``
     - with an open grant in every cycle, 64 single-line reads, then 64
       single-line writes, each reaching the queue in 64 consecutive cycles,
       then four 16-beat reads and four 16-beat writes of full lines, whose
       64 R beats leave in 64 consecutive cycles and whose W beats after the
       first piece are taken in 60 consecutive cycles

A second testbench, ``dv/unit/ingress/tb_ingress_queue.sv`` (test
``ingress_queue``), joins the four ports to the real request queue, with a
random scheduler and models of the tracker and the packer. It runs 1,500
random INCR and WRAP bursts of every size over the four ports and checks every
R byte, one B per write burst in ID order, that memory ends up holding
exactly the strobed bytes of every write, and that the queue counts no header
or block once the traffic is done. The scheduler model grants only valid heads, taking
the entry on ``head_next_o`` for the list of its grant in flight, and the test
checks that every grant pops the granted head on ``pop_o`` two cycles later
and that the heads offered on ``head_if_kept_o`` and ``head_if_popped_o`` are
the ones shown in the next cycle.
