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

No path runs combinationally from one side of the port to the other. AW, AR
and B pass a spill register (``tl_spill``). W and R have their own two-stage
buffers that keep only one 512-bit copy of the data, described below. AW and
AR each go into a two-entry queue after their checks. No channel takes a
transfer while the port is in reset or in the first cycle after it.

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
   * - ``rd_line_*``
     - tracker
     - read lines, whole pieces in order per ID
   * - ``wr_done_*``
     - tracker
     - one completion per write piece
   * - ``status_o``
     - registers
     - pulse a cycle after each locally answered burst, counted in
       ``LOCAL_ERRORS[i]``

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
``bytes_m1`` = ``2**AWSIZE - 1``, ``lines_m1`` = 0 and one beat.

The AR and AW splitters take turns at the queue. A write piece goes only when
the W path has room to note it (eight pieces), and when the queue accepts it
the W path learns its entry, block, class and beat layout.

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
direction), and until its answer has been handed to the output register no
younger burst of that ID starts. The answer of a read waits for the tracker to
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

Class and node
--------------

The class is ``class_map[AxQOS]``. While any older burst of the same port, ID
and direction is still queued or outstanding, a burst takes that burst's class
instead, so a change of QoS can never let one ID overtake itself through
another class list. The class is fixed when the burst starts and kept for all
its pieces.

Per ID and direction we keep the number of started bursts that are not yet
answered (2 x 16 counters of 10 bits at ``AxiIdWidth`` = 4) and their class.
A count goes up when a burst starts and down when its B is handed to the
output register, or when its last R beat is handed over and its line is
released to the tracker. The two differ only for a beat that waited in the R
skid stage. Atomics and local errors are tracked by their
own flags instead of these counts.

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

The line register takes the place of the output stage of a spill register.
W beats enter it directly, and a beat that arrives while its line is still
waiting for the queue, or before its piece is known, is parked in a skid stage.
``s_wready_o`` is the registered empty flag of the skid stage. After a stall
the skidded beat is used first, so W loses one cycle each time the queue
holds a line back.

Read data and B
---------------

The tracker sends each piece as whole 64-byte lines in order, and keeps the
lines of one piece together. For every beat of the piece we output the line
that holds the beat's address, so a narrow beat finds its bytes on its own
lanes, and we move to the next line when the next beat's address leaves the
current line. RLAST is set on the last beat of the last piece of the burst.
R beats of different IDs may follow each other at piece boundaries, as AXI4
read interleaving allows.

R leaves through an output register with a skid stage behind it, and
``rd_line_ready_o`` depends only on flip-flops. The skid stage keeps the beat's
ID, response and RLAST but no data. Its data is still on ``rd_line_i``,
because a line that ended in the skid stage is not released to the tracker
yet. When the skidded beat moves to the output register it takes the data from
the tracker's line, and the line is released in the next cycle. No beat is
taken in that cycle, so R loses one cycle after a stall that ended a line in
the skid stage. With ``s_rready_i`` high R moves one beat per cycle.

Each write piece comes back as one completion. We keep the worst response so
far per ID (DECERR above SLVERR above OKAY) and send one B with it when the
completion with ``last`` arrives. An atomic's B and R come back the same way,
marked ``atomic``.

Size and timing
---------------

Synthesized alone at the slow corner with the project's constraints (every
port delayed by 30% of the 2.22 ns cycle), one port meets 450 MHz with 15,736
cells, of which 4,010 are flip-flops. The generic synthesis used for the
flip-flop target counts 4,007 per port. The largest groups are listed below.
The tracker's read lines are used in place, without a register of their own,
because the tracker holds a line stable until it is taken.

.. list-table::
   :header-rows: 1

   * - Storage
     - Flip-flops
   * - line being merged from W beats (``rq_wdata_o``)
     - 599
   * - W skid stage (data and strobes)
     - 577
   * - R output register
     - 519
   * - write piece queue (8 entries)
     - 424
   * - per-ID burst counts and classes
     - 416
   * - AW and AR queues after the checks
     - 494
   * - spill registers of AW, AR and the sub-request
     - 516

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
errors, per-ID response order, the local error codes,
the class rule and that an atomic never overlaps another transaction of its
ID. Directed bursts cover narrow and unaligned INCR, WRAP from the container
start and from its middle, FIXED, 4 KiB crossings, the aperture, oversized
beats and every atomic kind, well formed and malformed. Every test ends with
600 random bursts and starts from random register state.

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
   * - ``ingress_rate``
     - 64 single-line reads, then 64 single-line writes, each reaching the
       queue in 64 consecutive cycles, then four 16-beat reads and four
       16-beat writes of full lines, whose 64 R beats leave in 64 consecutive
       cycles and whose W beats after the first piece are taken in 60
       consecutive cycles

A second testbench, ``dv/unit/ingress/tb_ingress_queue.sv`` (test
``ingress_queue``), joins the four ports to the real request queue, with a
random scheduler and models of the tracker and the packer. It runs 1,500
random INCR and WRAP bursts of every size over the four ports and checks every
R byte, one B per write burst in ID order, and that memory ends up holding
exactly the strobed bytes of every write.
