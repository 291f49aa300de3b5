Register map
============

The register block sits on a 4 KiB APB4 port with 32-bit registers at word
offsets. Every transfer completes without wait states (PREADY is always high).
PSTRB is honored on writes, so a write with a byte strobe low leaves that byte
unchanged. An unaligned or unmapped address, and a write to a read-only
register, end with PSLVERR and change nothing. Bits outside the fields read as
zero and ignore writes.

Access types are RW (read and write), RO (read only) and W1C (read, and write
one to clear a bit). A register marked live mirrors state of another unit and
has no reset value of its own. Every counter is 32 bits wide, counts from zero
after reset and wraps.

The C header ``sw/tl_regs.h`` gives each register's offset, access type,
implemented bits, reset value and field positions. It is written by
``sw/gen_tl_regs.py`` from the table in that script, which must be kept equal
to this document. The script stops with an error when two registers, or two
elements of a register array, share an offset. For a field with a floor or a
ceiling the header also gives them (``_MIN`` and ``_MAX``). The register test
reads the header and checks every reset value, access type and
write-one-to-clear bit against the RTL over APB.

With the reset values the link comes up between two nodes that both have
node ID 0 and addresses below 2^38, at width x4, with DRR over equal quanta,
congestion control off and port caps that suit four busy ports.

Link and interrupts
-------------------

.. list-table::
   :header-rows: 1
   :widths: 12 22 8 14 44

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - LINK_CTRL
     - RW
     - 0x00080221
     - ENABLE [0], MAX_WIDTH [5:4], REQ_WIDTH [9:8], RETRAIN_COUNT [21:16]
   * - 0x004
     - NODE_ID
     - RW
     - 0x00000000
     - NODE [9:0]
   * - 0x008
     - LINK_TIMERS
     - RW
     - 0x04000200
     - REPLAY_TIMEOUT [15:0], QUIET_TIME [31:16]
   * - 0x00C
     - LINK_STATUS
     - RO
     - live
     - STATE [2:0], WIDTH [5:4], PEER_NODE [25:16]
   * - 0x010
     - INTR_STATUS
     - W1C
     - 0x00000000
     - LINK_DOWN [0], LINK_UP [1], RETRAIN [2], WATCHDOG [3], NODE_ERROR [4], POISON [5]
   * - 0x014
     - INTR_ENABLE
     - RW
     - 0x00000000
     - ENABLE [5:0]
   * - 0x018
     - WD_THRESHOLD
     - RW
     - 0x00001000
     - CYCLES [15:0]
   * - 0x01C
     - WD_EXPIRED
     - RO
     - live
     - CLASS [7:0]
   * - 0x020
     - CRC_ERRORS
     - RO
     - 0x00000000
     - COUNT [31:0]
   * - 0x024
     - NAKS_SENT
     - RO
     - 0x00000000
     - COUNT [31:0]
   * - 0x028
     - NAKS_RECEIVED
     - RO
     - 0x00000000
     - COUNT [31:0]
   * - 0x02C
     - REPLAYS
     - RO
     - 0x00000000
     - COUNT [31:0]
   * - 0x030
     - TIMEOUTS
     - RO
     - 0x00000000
     - COUNT [31:0]
   * - 0x034
     - RETRAINS
     - RO
     - 0x00000000
     - COUNT [31:0]
   * - 0x038
     - LINK_DOWNS
     - RO
     - 0x00000000
     - COUNT [31:0]

MAX_WIDTH and REQ_WIDTH use the width code of the link (0 for x1, 1 for x2,
2 for x4). Code 3 is reserved and must not be written to either field.
REQ_WIDTH asks the PCS for a narrower link, and MAX_WIDTH is the width
advertised in init flits. RETRAIN_COUNT is the number of NAKs and replay
timer expiries in a row at which a retrain is requested. The count starts
again when the ack advances (a NAK in that same header is the first event of
the new count) and after QUIET_TIME cycles with no flit unacknowledged and no
NAK received. The first NAK or expiry after a retrain request is not counted,
because the replay sent with the request is lost in the retrain (see the
Tartu-LSL specification, Retry and link control, Retrain request).
REPLAY_TIMEOUT and QUIET_TIME are in clock cycles. The reset replay timeout of
512 cycles covers the 600 ns round trip (270 cycles at 450 MHz) with the time
to send a flit and a margin. The quiet time after reset or link down must be
longer than twice the largest round trip, because an active side that receives
no good flit for half the quiet time takes the link down, and one that receives
none for a quarter of it requests a retrain. Its reset value is 1024 cycles.

REPLAYS counts the replays that show on the link, one for each replayed data
flit that does not follow the data flit sent before it. A rewind that changes
nothing on the link, such as one to the flit that a running replay would send
next anyway, is not counted.

NODE_ID is used by the link (init flits), by the tracker and by the target,
which answers a request for any other node with DECERR.

An interrupt status bit is set by its event and cleared by writing one to it.
An event in the same cycle as the clear wins, so no event is lost. ``irq_o``
is high while any bit is set in both INTR_STATUS and INTR_ENABLE. WATCHDOG is
set by the expiry of any class, and WD_EXPIRED shows which classes are expired
now. LINK_STATUS.STATE is the link control state (0 down, 1 quiet, 2 init,
3 active, 4 retrain).

Requester
---------

.. list-table::
   :header-rows: 1
   :widths: 12 22 8 14 44

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x100
     - CLASS_MAP0
     - RW
     - 0x76543210
     - QOS0 [2:0], QOS1 [6:4], QOS2 [10:8], QOS3 [14:12], QOS4 [18:16], QOS5 [22:20], QOS6 [26:24], QOS7 [30:28]
   * - 0x104
     - CLASS_MAP1
     - RW
     - 0x76543210
     - QOS8 [2:0], QOS9 [6:4], QOS10 [10:8], QOS11 [14:12], QOS12 [18:16], QOS13 [22:20], QOS14 [26:24], QOS15 [30:28]
   * - 0x108
     - APERTURE_BASE_LO
     - RW
     - 0x00000000
     - ADDR [31:0]
   * - 0x10C
     - APERTURE_BASE_HI
     - RW
     - 0x00000000
     - ADDR [15:0]
   * - 0x110
     - APERTURE_MASK_LO
     - RW
     - 0x00000000
     - ADDR [31:0]
   * - 0x114
     - APERTURE_MASK_HI
     - RW
     - 0x00000000
     - ADDR [15:0]
   * - 0x118
     - NODE_FIELD
     - RW
     - 0x00000026
     - LSB [5:0]
   * - 0x120 + 4i
     - PORT_CAP[i], i < 4
     - RW
     - 0x00000040
     - LINES [8:0]
   * - 0x130 + 4i
     - LOCAL_ERRORS[i], i < 4
     - RO
     - 0x00000000
     - COUNT [31:0]
   * - 0x140 + 4i
     - RQ_MIN[i], i < 8
     - RW
     - 0x00404010
     - HEADERS [8:0], BLOCKS [18:12], WRITE_HEADERS [28:20]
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
     - PORT_BUSY [7:0], RETURNED [8], PEER_BUSY [9]
   * - 0x188
     - PEER_FIELD
     - RW
     - 0x00000000
     - SHIFT [2:0]

The class of an AXI request is CLASS_MAP[QoS]. The reset table maps QoS q to
class q mod 8. A request is inside the aperture when
``(addr & APERTURE_MASK) == APERTURE_BASE``, so the reset mask of zero lets
every address through. The destination node is the 10-bit address field that
starts at bit NODE_FIELD.LSB (reset 38, address bits 47:38).

PORT_CAP is the number of 64-byte lines of the shared response buffer (256
lines, 16 KiB) that one port may hold. The reset value of 64 lines gives each
port a quarter, so a port with a stalled R channel fills only its own quarter
and the other ports keep their room. With four busy ports the shared buffer
then holds 256 reserved reads of 64 bytes or 64 of 256 bytes. A cap of 256 or
more leaves the port limited by the buffer alone, and software can raise the
cap of a port that way when fewer ports are in use. LINES has nine bits and
the bits above it are not stored, so a write of 768 (0x300) stores 256.

The smallest cap is 4 lines, the size of a 256-byte read. A write that would
leave LINES under 4 stores 4 instead, so a write of 0 or 1 reads back as 4,
and a write of 5 reads back as 5. With a smaller cap a large read of the port
could never be given shared room, and its class would hold back the shared
room of every other class once past its watchdog threshold.

RQ_MIN gives per class the request queue headers and write blocks that only
that class may use, and the headers kept for its writes. They count from the
cycle a burst is accepted at its AXI4 port, one header and for a write one
block for each 256-byte piece, until the piece is granted (the header) or its
write data has been packed into a flit or dropped at a link down (the block).
A new value is in force five cycles after the write, also under traffic, and
no new space is reserved in the last three of them. If the other classes then
hold more of the shared pool than the new minimums leave, the shared pool
takes nothing until enough of their entries have been granted (or their
blocks returned). Meanwhile every class can still fill its own minimum from
free space, and a class finds fewer free entries than its minimum only while
the others' excess is held.

The minimums of all classes together always leave at least 16 headers and 16
blocks shared, because a 4 KiB burst has 16 pieces and every class must be
able to take one. After PSTRB has merged the written bytes, HEADERS is lowered
to what the other classes' HEADERS and WRITE_HEADERS leave of 496 headers,
WRITE_HEADERS to what is then left, and BLOCKS to what the other classes'
BLOCKS leave of 112 blocks. No PSLVERR is given, and the register reads back
the value in force. For example, with the other classes at their reset values
(20 headers and 4 blocks each), a write of 0x00464010 to RQ_MIN[0] (100
blocks) reads back as 0x00454010 (84 blocks), and a write of 0xFFFFFFFF as
0x00054164 (356 headers, 84 blocks). The limit depends on the values already
stored, so software that moves minimums from one class to another lowers the
first class before it raises the second. A raise written first stays
lowered.

A port whose R or B channel stalls can keep as much of the shared pools as
its caps allow (see Port caps below). The other ports keep their bursts going
only while the shared pools exceed one port's header and block caps by the
bursts they need, or while their classes' own minimums cover those bursts.
Otherwise a burst of another port waits for shared space as long as the
stall lasts, and once other bursts have passed it over 32 times by taking
shared space it lacks, every other side also goes without open grants on
those pools. The reset values leave 352 shared headers and 96 shared blocks against caps
of 192 headers and 32 blocks.

LOCAL_ERRORS counts the requests each port answered locally. A refused write
and a refused read that the port drops in the same cycle count two.

Port caps
~~~~~~~~~

A port whose R or B channel stalls keeps everything its requests have taken,
for as long as the stall lasts. We therefore cap, per port, every resource
that such requests hold while they wait for their port. PORT_CAP covers the
shared response buffer, and PORT_HDR_CAP and PORT_LIMIT cover the rest.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Field
     - Resource
     - Taken at
     - Given back at
   * - PORT_HDR_CAP.READS
     - request queue headers of reads
     - AR handshake
     - grant of the piece
   * - PORT_HDR_CAP.WRITES
     - request queue headers of writes and atomics
     - AW handshake
     - grant of the piece
   * - PORT_LIMIT.BLOCKS
     - write data blocks
     - AW handshake
     - return of the block by the packer or by a link down flush
   * - PORT_LIMIT.WRITE_TAGS
     - write tags
     - grant of a write or atomic
     - its B (or an atomic's R) handed to the port. The port's B path holds
       up to four B responses that the master has not taken, so with BREADY
       low up to WRITE_TAGS + 4 writes of the port are performed and
       unanswered
   * - PORT_CAP.LINES
     - shared response buffer lines
     - grant of a read that does not stream
     - its last line handed to the port

The header and block caps are checked at the AW and AR handshake beside the
class minimums, counting pieces as RQ_MIN does. A burst is accepted only when
the port's count plus the burst's pieces stays within the cap, and a burst
taken on an open grant counts as 16 pieces, as it does for the class pools. Reads and
writes have separate header caps, so deferred reads never stop the port's own
writes, and the reverse. Read tags have no cap, because the streaming buffer
and PORT_CAP already bound the reads that a stalled port holds.

The reset values give each of the four ports a quarter of the blocks, write
tags and response lines, and 64 write headers and 128 read headers. The read
cap is larger because one port must keep eight classes of 256-byte reads
queued for the DRR shares, which takes about 100 read headers at weights
8:4:2:1:1:1:1:1. A stalled port then holds at most 192 of the 512 headers,
and the other three ports keep the rest. A system that uses a single port
reaches the reads and writes in flight given in the Tartu-LSL interface
specification (Performance) only with the caps raised, for example to 512
headers of each direction, 128 blocks, 128 write tags and 256 lines. With the
reset caps one port alone keeps 32 writes of 256 bytes (8 KiB) in flight,
which is about half of the round trip at x4.

A cap of zero would stop its port for good. After PSTRB has merged the written
bytes, a READS, WRITES or BLOCKS under 16 is stored as 16, because a 4 KiB
burst has 16 pieces and must always fit, and a WRITE_TAGS of 0 is stored as 1.
The fields are wider than their pools, and a value above the pool (512
headers, 128 blocks or 128 write tags) is stored as the pool size. No PSLVERR
is given, and the register reads back the value in force. For example, a
write of 0 to PORT_LIMIT[0] reads back as 0x00010010, and a write of
0xFFFFFFFF to PORT_HDR_CAP[0] as 0x02000200. A new cap is in force within five
cycles. A lowered cap takes nothing back. It only stops new reservations or
grants of the port until the port's count is below it.

Port wait and deferral
~~~~~~~~~~~~~~~~~~~~~~

When a class list head has been held by its own port's caps for PORT_WAIT
cycles, in cycles in which its class would otherwise be served, the scheduler
moves it to the deferred list of its port and direction, where it waits
without holding back other ports. Cycles in which that list holds requests
that the port cannot take count the same way, up to PORT_WAIT. The Tartu-LSL
Specification, Port isolation and deferral, gives the rules by which a later
head of the port joins the list or waits for it. The reset value of 1,024 cycles is longer
than a round trip plus the memory latency, so ordinary saturation never
reaches it and heads are not taken out of DRR order. A PORT_WAIT under 16 is
stored as 16. PORT_WAIT is not a shadow register and applies without waiting
for a round boundary. The Tartu-LSL Specification, Port isolation and
deferral, describes the lists and how deferred requests return.

DEFER_STATUS shows the eight port lists. Bit 2p + d of PORT_BUSY is set while
the list of port p and direction d (0 for reads, 1 for writes and atomics)
holds requests, or while the returned-head register holds one of its
requests. RETURNED is set while the returned-head register holds a request.
PEER_BUSY is set while any of the 64 peer lists of per-peer congestion control
holds a request. With it DEFER_STATUS reads nonzero whenever anything is
deferred, so software that leaves per-peer mode waits for DEFER_STATUS to read
0 before it relies on the new mode. A deferral granted in cycle t is not
shown until it reaches its list, which sets PORT_BUSY from cycle t + 3 and
PEER_BUSY from cycle t + 4. All three read as zero after reset.

Peer field
~~~~~~~~~~

The peer of a request, which per-peer congestion control charges and defers
under, is the 6-bit field of its 10-bit destination node starting at bit
PEER_FIELD.SHIFT. A SHIFT above 4 is stored as 4, because the field must lie
inside the node ID. The reset value 0 takes the low six bits, which tell 64
nodes apart. The peer is computed when a request enters the request queue, so
a new SHIFT applies to requests queued after the write. For example, with
SHIFT 4 the nodes 0x010 and 0x01F are both peer 1.

Scheduler
---------

.. list-table::
   :header-rows: 1
   :widths: 12 22 8 14 44

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x200
     - SCHED_MODE
     - RW
     - 0x00000000
     - MODE [1:0]
   * - 0x204
     - SCHED_STATUS
     - RO
     - live
     - PENDING [0]
   * - 0x208
     - QUANTUM0
     - RW
     - 0x04040404
     - CLASS0 [7:0], CLASS1 [15:8], CLASS2 [23:16], CLASS3 [31:24]
   * - 0x20C
     - QUANTUM1
     - RW
     - 0x04040404
     - CLASS4 [7:0], CLASS5 [15:8], CLASS6 [23:16], CLASS7 [31:24]
   * - 0x210
     - GROUP
     - RW
     - 0x76543210
     - CLASS0 [2:0], CLASS1 [6:4], CLASS2 [10:8], CLASS3 [14:12], CLASS4 [18:16], CLASS5 [22:20], CLASS6 [26:24], CLASS7 [30:28]
   * - 0x220 + 4i
     - RATE[i], i < 8
     - RW
     - 0x04000000
     - MIN_RATE [10:0], MAX_RATE [26:16]

The scheduler registers are shadow registers. Any write to one of them with a
byte strobe set raises SCHED_STATUS.PENDING (the ``update`` flag of the
scheduler configuration), and the scheduler takes the new values at its next
round boundary and then clears the flag. PENDING is also set by reset, so the
scheduler loads the reset values at its first round boundary. MODE is 0 for
DRR, 1 for strict priority over DRR groups and 2 for FIFO, and a MODE of 3
acts as 0 (DRR). Quanta are in 64-byte units. Rates are fractions of the
current link bandwidth where 1024 stands for the full rate, so MAX_RATE =
1024 means no cap and MIN_RATE = 0 means no minimum. GROUP gives the
strict-priority group of each class, where the lowest group number wins.

Requests deferred to a stalled port's list return past MAX_RATE, so a class
can run above its cap while that list drains, by at most the list's
requests. It repays them before it is under its cap again (Tartu-LSL
Specification, Port isolation and deferral, Return).

Congestion
----------

.. list-table::
   :header-rows: 1
   :widths: 12 22 8 14 44

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x300
     - CC_CTRL
     - RW
     - 0x00000010
     - MODE [1:0], SHIFT [7:4]
   * - 0x304
     - CC_TIMING
     - RW
     - 0x04000100
     - WINDOW [15:0], PERIOD [31:16]
   * - 0x308
     - CC_STEP
     - RW
     - 0x00400010
     - STEP [10:0], MIN_RATE [26:16]
   * - 0x30C
     - TGT_CONG
     - RW
     - 0x003000C0
     - DATA_LINES [8:0], OUTSTANDING [22:16]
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
   * - 0x320 + 4i
     - CC_CLASS_RATE[i], i < 8
     - RO
     - live
     - RATE [10:0]

CC_CTRL.MODE selects the requester's rate limit: 0 turns it off, 1 limits per
class and 2 per peer. A MODE of 3 is stored as 2, so the register always reads
back the mode in force. A MODE of 1 sets bit 0 alone, so software written for
a single enable bit at bit 0 still gets per-class control. MODE is not a
shadow register and can be changed under traffic. It resets to 0, so
congestion control is off until software sets it.

In per-class mode a marked response lowers its class's rate by rate >> SHIFT
at most once per WINDOW cycles, and every PERIOD cycles without a mark raise
it by STEP, never below MIN_RATE. Rates use the same scale as the scheduler
rates. CC_CLASS_RATE shows the current rate of each class. In per-peer mode
the same registers apply to each of the 64 peers instead, with WINDOW and
PERIOD taken in epochs of 64 cycles, rounded up. The Tartu-LSL Specification,
Per-peer congestion control, gives the rules. A WINDOW of 0 allows a cut on
every marked response, and a PERIOD of 0 raises the rate by STEP in every
cycle without a mark (in per-peer mode, at every visit of the peer's entry,
one in 64 cycles).

The 64 peer rates are read one at a time, because a register for each would
take 64 words of the map. Software writes the peer to CC_PEER_INDEX (reset 0)
and reads CC_PEER_RATE. A write that changes CC_PEER_INDEX clears VALID for
every later read, and the controller copies the rate of the new peer and sets
VALID within 67 cycles, when its sweep passes that peer. A write of the value already held
does not clear VALID. RATE is meaningful only while VALID is set.

TGT_CONG holds the target's marking thresholds. A response is marked when, as
its request left the inbound queue, the queue held DATA_LINES or more 64-byte
lines, or OUTSTANDING or more transactions were open on the memory master. A
transaction is open there from the cycle its request leaves the inbound queue
until its last response. It is also marked when its request arrived with the
congestion-experienced bit (``ce``) set by a switch on the path, whatever the
thresholds. Setting a threshold above its range (511 lines or 127
transactions) turns that test off, and a threshold of zero marks every response.

Counters
--------

.. list-table::
   :header-rows: 1
   :widths: 12 22 8 14 44

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x400 + 4i
     - GRANTS[i], i < 8
     - RO
     - 0x00000000
     - COUNT [31:0]
   * - 0x420 + 4i
     - GRANT_BYTES[i], i < 8
     - RO
     - 0x00000000
     - COUNT [31:0]
   * - 0x440 + 4i
     - WD_EXPIRIES[i], i < 8
     - RO
     - 0x00000000
     - COUNT [31:0]
   * - 0x460 + 4i
     - CC_MARKS[i], i < 8
     - RO
     - 0x00000000
     - COUNT [31:0]
   * - 0x480
     - TGT_NODE_ERRORS
     - RO
     - 0x00000000
     - COUNT [31:0]
   * - 0x484
     - TGT_POISON
     - RO
     - 0x00000000
     - COUNT [31:0]
   * - 0x488
     - TGT_MARKS
     - RO
     - 0x00000000
     - COUNT [31:0]
   * - 0x490 + 4i
     - DEFERRALS[i], i < 8
     - RO
     - 0x00000000
     - COUNT [31:0]

GRANTS and GRANT_BYTES count the scheduler's grants of each class and the
bytes charged for them. WD_EXPIRIES counts watchdog expiries per class.
Both the expiry of the class list head and the expiry of the class's
deferred fronts that a limit holds count, and the two count two when they
fall in the same cycle (Tartu-LSL Specification, Scheduler, Watchdog).
CC_MARKS counts the marked responses received per class. The target
counters count requests answered for another node, error responses from memory
and requests that left the inbound queue marked, by a threshold or by ``ce``.
DEFERRALS counts per class the class list heads moved to a port or peer list.
Moves from a peer list to a port list are not counted, because the request was
already counted when it left its class list. A deferred request is counted in GRANTS and
GRANT_BYTES once, when it is granted from the returned-head register.
