Target engine
=============

The target engine performs the peer's requests on local memory. Requests
arrive on the request VC, wait in the inbound queue, leave it in arrival order
at up to one per cycle and go out on the AXI5 master. Their responses are
collected and handed to the packer on the response VC. The engine is
``tl_target``, which holds the atomic data RAM and connects its parts:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Job
   * - ``tl_target_inbound``
     - inbound queue and W streamer
   * - ``tl_target_issue``
     - issue from the queue head, AR and AW
   * - ``tl_target_slots``
     - slot table, write-ID lists and atomic counts
   * - ``tl_target_complete``
     - R and B, response arbitration, atomic responses
   * - ``tl_target_rsp``
     - response assembly

The types they share are in ``tl_target_pkg``.

Inbound queue
-------------

The inbound queue is the request VC buffer. It holds 256 request headers in a
RAM FIFO and 256 lines of 64 bytes with their strobes (16 KiB) in a circular
line buffer, both in 1R1W RAMs, so one request can arrive and one can leave
in every cycle. A header is queued as it arrives, with the node check and the
block hash already worked out and its ``ce`` bit kept (81 bits, two macro
columns). The lines of a write follow it into the line
buffer in order.

A write or an atomic may leave the queue only when all its lines are in the
line buffer, so an AW never goes out before its data is complete. When it
leaves, it claims its lines, and the W streamer reads them out in AW order,
one line per cycle, through a three-line output FIFO. W may therefore reach
the memory before its AW has been accepted, which AXI allows, but W bursts are
always in AW order.

Credits
~~~~~~~

The free space of the queue is the request VC credit. A header credit is
returned when a request leaves the queue, and a data credit when a line has
been read for W or was dropped at arrival (the lines of a write for another
node are never stored). ``req_hdr_credit_o`` and ``req_data_credit_o`` pulse
once per credit, at most once per cycle each, and data credits that meet in one
cycle wait in a small count. ``req_hdr_free_o`` and ``req_data_free_o`` give
the free space without the credits still to be pulsed, including the one
pulsed in the same cycle. A free-space sample taken in some cycle plus every
pulse from that cycle on is therefore exactly the space that the peer may
use.

Issue
-----

The oldest request leaves the queue when it can be issued:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Request
     - Needs
   * - read
     - a free slot and room in the AR register
   * - write
     - a free slot, all lines in the buffer, room in the AW register and in
       the claim FIFO, and no atomic outstanding on its block hash
   * - atomic
     - as a write, and also no write outstanding on its block hash
   * - other node
     - room in the response queue

Up to 64 transactions are outstanding on the master, one per slot. The slot
table keeps, per slot, what the response needs (tag, class, kind, line count,
congestion mark, and for an atomic its chunk position and response code) in
flip-flops. At about 22 bits per slot the table is well under the 4,096 bits
that would take it into a RAM macro, so it stays in flip-flops. The lowest free
slot is taken.

Because requests leave in order, a write or atomic that waits for a hazard
also holds the requests behind it. Reads never wait for a hazard of their
own. An atomic waits while a write or atomic to its block hash is outstanding,
and a write waits while an atomic to its block hash is outstanding. Same-block
writes never wait (see below).

We measured what this costs with ``target_hazard``: pairs of AtomicSwap to one
block, so that the second waits for the first, each followed by whole-block
reads of other blocks, with a memory of 40 cycles that never stalls. R moves
0.51 lines per cycle with 8 reads per pair and 0.94 with 24, against 1.00 for
reads alone. We also built a park register that takes a waiting write or
atomic out of the queue and lets reads and node errors pass it. It was slower
on the same stream (0.44 and 0.74) and was not kept: the reads that pass reach
the memory first and delay the atomic's own R, and the atomic chain on the
block is what limits the stream. Only requests without W data could pass a
parked one, because W leaves the line buffer in AW order, so a deeper bypass
would need a line buffer that can be read out of order.

AXI IDs
~~~~~~~

A read or an atomic uses its slot number as AXI ID (0 to 63), so no other
outstanding transaction has its ID, as AXI5 requires of atomics. A write uses
ID 64 + h, where h is the block hash of its address. The hash is the XOR of
the 4-bit pieces of address bits 47:8, starting at bit 8, so two writes to one
256-byte block always share an ID and the memory keeps them in order without
the engine waiting. For example, address 0x0000_0012_3400 has block bits
0x0000_1234, and h = 0x4 ^ 0x3 ^ 0x2 ^ 0x1 = 0x4, so its write ID is 68.

B responses of writes find their slot through a FIFO per write ID. The FIFOs
are linked lists in flip-flops, with a head and tail per write ID and a next
pointer per slot, because sixteen separate FIFOs of 64 entries would cost
sixteen times the storage.

Memory master
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Transaction
     - Fields
   * - read
     - ARADDR = request address, ARLEN = lines - 1, ARSIZE = 64 bytes, INCR
   * - write
     - AWADDR = request address, AWLEN = lines - 1, AWSIZE = 64 bytes, INCR,
       AWATOP = 0, W strobes as received
   * - atomic
     - AWADDR, AWSIZE and AWATOP as received, AWLEN = 0, one W beat, WRAP
       for an AtomicCompare whose address is not aligned to its size, else
       INCR

The start address is not aligned to 64 bytes, so the first beat carries only
the bytes from the start address on, and each beat lands on the absolute byte
lanes of its line. The response lines are passed back as whole lines, and the
requester picks the bytes it asked for. AxPROT is passed through. Every AR and
AW leaves from a spill register, and R and B enter through one.

The master declares the Read_Interleaving_Disabled property: the memory must
return all beats of one read burst before any beat of another. The assertion
``ReadNotInterleaved_A`` checks it on the R channel. We rely on it because
read data is collected per transaction in one small FIFO, and a per-slot read
buffer would cost far more area.

AtomicStore, AtomicLoad (every operation, both endiannesses), AtomicSwap and
AtomicCompare go to memory unchanged and the memory performs them. AtomicStore
has no R, and its response is sent at B.

AtomicLoad, AtomicSwap and AtomicCompare return their data on R and also a B,
in either order, and their response waits for both. The returned operand is at
most 16 bytes and aligned to its size, so it always lies in the 16-byte chunk
of the line at address bits 5:4. When R arrives we keep only that chunk, in a
64 x 128 RAM indexed by slot (``u_atomic_data``), and the R response code in the
slot table. B merges its code into the same entry. Once both are in, the slot
is picked (lowest first), the RAM is read, and in a following cycle the
response header and one line go into the response FIFOs together, like the
last beat of a read. The line carries the chunk in all four chunk positions,
so the requester finds its bytes on the lanes it asked for. For example, an
AtomicLoad of 4 bytes at address 0x1234 keeps bytes 48 to 63 of the R line (address
bits 5:4 are 3) and returns them at bytes 0, 16, 32 and 48 of the response
line, of which the requester reads bytes 52 to 55.

The atomic line must not land between the lines of one read burst in the line
FIFO, because the burst's header is queued only at RLAST. It is therefore
pushed only between bursts, and while it waits no new burst is taken from R.
The slot is freed and the block hash released at this push.

Responses
---------

A response header is queued only once all its data lines are in the response
line FIFO, so the packer can take the header and then every line without
waiting. R beats are written into the FIFO as they arrive, and the header
follows at RLAST. B responses of writes queue a header with no lines.
Responses that come from R, from B, from an atomic that returns data and from a
request for another node are merged round robin into an eight-entry header
FIFO.

The line FIFO holds 32 lines in a RAM with a three-line prefetch in
flip-flops. A line written into it can take three cycles to reach the output
when the prefetch is busy, so every header passes a two-stage delay before it
joins the header FIFO, and the room check counts the headers in the delay.
This adds two cycles to every response. The next header is offered already in
the cycle in which the packer takes the last line of the message before it,
because the packer can start a message in that cycle. With a memory that never
stalls, R and W then move one line per cycle (``target_rate``).

.. list-table::
   :header-rows: 1
   :widths: 22 22 16 40

   * - Request
     - Response op
     - Lines
     - Data
   * - read
     - MsgReadRsp
     - lines_m1 + 1
     - R data
   * - write
     - MsgWriteRsp
     - none
     -
   * - atomic with data
     - MsgAtomicRsp
     - 1
     - R data
   * - AtomicStore
     - MsgAtomicRsp
     - 1
     - zero
   * - any, other node
     - as above
     - as above
     - zero

The response carries the request's tag and class, our node ID as source node,
and the congestion mark. ``lines_m1`` is that of the request for a read and
zero otherwise.

Errors and poison
~~~~~~~~~~~~~~~~~

OKAY and EXOKAY from memory give resp = OKAY. SLVERR or DECERR gives a
poisoned response with the same code (the first error code of a read burst).
An atomic that returns data gets the worse of its R and B codes, DECERR over
SLVERR over OKAY, so an error reported on B alone is not lost.
A request whose destination node is not our node ID is answered with DECERR,
poisoned, without a memory access. It is counted in TGT_NODE_ERRORS and sets
the NODE_ERROR interrupt. Error responses from memory are counted in
TGT_POISON and set the POISON interrupt.

Congestion marks
~~~~~~~~~~~~~~~~

A response is marked (``cmark``) when, in the cycle its request left the
inbound queue, the line buffer held at least ``cong_data_threshold`` lines or
at least ``cong_outstanding_threshold`` transactions were outstanding on the
master. It is marked as well when its request arrived with ``ce`` set, which a
switch on the path sets for a congested peer. The mark goes back with the
request's class, and TGT_MARKS counts the marked requests of both kinds, each
once.

Link down
---------

``link_flush_i`` pulses once at link down. In that cycle:

- every request still in the inbound queue, and the message being received, is
  dropped, and so are the lines of writes that have not left the queue;
- transactions already on the master run to completion in memory, including
  the W data of writes whose AW has been issued, and their responses are
  dropped;
- responses waiting for the packer are dropped;
- no request leaves the queue.

No credit pulse is given for anything dropped. The free space shows the
result from the next cycle on, and lines still held for W come back later as
normal credit pulses, which fits the rule that the receiver samples its free
space once after the flush.

A requester sees every one of these requests complete with SLVERR through the
tracker's flush, and never sees their responses. A write or atomic that was on
the master at link down may or may not have been performed in memory, so
software must not rely on the memory contents of a flushed write.

Verification
------------

The unit testbench ``dv/unit/target/tb_target.sv`` drives request headers and
lines as the unpacker does, including a header in the same cycle as the last
line before it, and keeps the request VC credits itself. An AXI5 memory model
with random latency and ready stalls performs the transactions on its own
memory, reorders responses of different IDs, never interleaves read data,
answers SLVERR and DECERR in two address windows and performs the atomics. In
two further windows it performs writes and atomics and reports SLVERR or
DECERR on B alone, with R at OKAY. A
reference model applies writes and atomics in arrival order and predicts every
response (op, class, code, poison, data and, where set, the mark). The
testbench also checks the AW and AR order and fields (WRAP for an
AtomicCompare at the upper half of its window), that no AW leaves before
its last line arrived, the write IDs, the atomic hazards, that no slot ID is
reused while outstanding, credit conservation, and the final memory contents.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it covers
   * - target_random
     - mixed reads, writes (dense and sparse), atomics of every kind, node
       errors, memory errors on R and B, and errors on B alone, on 44 blocks
   * - target_same_block
     - the same mix on three blocks with a fast memory, so writes and atomics
       meet on one block hash
   * - target_backpressure
     - slow memory (up to 300 cycles) and ready at 25 to 30 percent on every
       channel
   * - target_marks
     - marks at threshold zero and none under the thresholds, for both tests,
       and 80 reads against a held memory with the outstanding threshold at
       40: exactly the 41st to 64th are marked, and at most 64 are
       outstanding
   * - target_ce_mark
     - random traffic with ``ce`` on 30% of the requests, node errors
       included. Under thresholds out of reach exactly the ``ce`` requests
       are marked and counted by ``status_o.mark_evt``, and at threshold
       zero every request is marked and counted once
   * - target_flush
     - three link downs in mid-traffic, including inside a message, with
       credits checked after each and traffic resumed
   * - target_rate
     - a memory and packer that never stall: streams of 256-byte reads,
       256-byte writes and three reads to one write. Lines per cycle at the
       master from the first to the last beat must be at least 0.98 (R for
       reads, W for writes, R and W together for the mix). Then 80 reads
       against a memory of 400 cycles must reach exactly 64 outstanding
   * - target_atomic_b_errors
     - mostly atomics, half of them on the blocks that fail on R or on B
       alone. Every data-returning atomic kind must see a B-only error, and
       both orders of R and B must occur
   * - target_hazard
     - the hazard stream above, with 8 and 24 reads per atomic pair. Checks
       that no read is issued ahead of an older write or atomic and that an
       atomic response follows its later R or B within 20 cycles while read
       bursts run back to back

Every test runs on two or three seeds in the simulator with the design
started from random register state, and the testbench also builds and passes
in Verilator. The assertions of the design are on in every run.
