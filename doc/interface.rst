Tartu-LSL interface specification
=================================

Tartu-LSL is one endpoint of a load-store link. Local compute engines send AXI
reads, writes and atomics into four AXI4 slave ports, and the block carries them
over the link to its peer, which performs them on its own memory through its
AXI5 master. This document gives everything that can be seen at the ports and
registers of one instance, so that a testbench can be written from it. The
inner workings are in the Tartu-LSL Specification. The registers are listed in
the Tartu-LSL Register Map.

Clock and reset
---------------

The block has one clock, ``clk_i``, designed for 450 MHz, and one active-low
asynchronous reset, ``rst_ni``. It may fall at any time, but must rise
synchronously to ``clk_i`` (for example from the integrator's reset
synchronizer), within the input delay that the constraints give every input
(30% of the period). The block has no reset synchronizer of its own, and the
constraints time ``rst_ni`` as a data input. Every output is driven to its
idle value while ``rst_ni`` is low: every ``valid`` and ``ready`` output is
low, ``irq_o`` is low and ``pcs_retrain_o`` is low. No port accepts a
transfer while the block is in reset, and the first transfer can be accepted in the first cycle after
``rst_ni`` rises. AW and AR accept nothing in the first five cycles after
reset (see `Acceptance on AW and AR`_).

A reset of one endpoint alone loses everything that endpoint held: requests in
its queues (deferred ones included), outstanding requests and their
responses, and the link state. The peer sees the reset as a link down (see
`Link down`_) and completes its own outstanding requests with SLVERR.
Requests that the reset endpoint had accepted on its AXI4 ports get no
response after the reset, because the AXI4 masters that issued them share the
reset.

Ports
-----

All AXI4 slave signals are packed per port, so ``s_axi_awaddr_i[p]`` is the
write address of port ``p``. ``AxiIdWidth`` is a parameter of ``tl_top`` with
a default of 4. The block meets the flip-flop target of the requirements
(under 60,000) at four ID bits only (see the known issues).

.. list-table:: AXI4 slave ports (four)
   :header-rows: 1

   * - Signal
     - Width per port
     - Direction
     - Notes
   * - ``s_axi_aw{valid,ready}``
     - 1
     - in, out
     -
   * - ``s_axi_awid_i``, ``s_axi_arid_i``
     - AxiIdWidth
     - in
     -
   * - ``s_axi_awaddr_i``, ``s_axi_araddr_i``
     - 48
     - in
     - byte address
   * - ``s_axi_awlen_i``, ``s_axi_arlen_i``
     - 8
     - in
     - beats minus one
   * - ``s_axi_awsize_i``, ``s_axi_arsize_i``
     - 3
     - in
     - 1 to 64 bytes per beat
   * - ``s_axi_awburst_i``, ``s_axi_arburst_i``
     - 2
     - in
     - FIXED, INCR, WRAP
   * - ``s_axi_awprot_i``, ``s_axi_arprot_i``
     - 3
     - in
     - carried to the peer's memory
   * - ``s_axi_awqos_i``, ``s_axi_arqos_i``
     - 4
     - in
     - selects the traffic class
   * - ``s_axi_awatop_i``
     - 6
     - in
     - AXI5 atomic operation, zero for a plain write
   * - ``s_axi_w{valid,ready,data,strb,last}``
     - 1, 1, 512, 64, 1
     -
     -
   * - ``s_axi_b{valid,ready,id,resp}``
     - 1, 1, AxiIdWidth, 2
     -
     -
   * - ``s_axi_ar{valid,ready}``
     - 1
     - in, out
     -
   * - ``s_axi_r{valid,ready,id,data,resp,last}``
     - 1, 1, AxiIdWidth, 512, 2, 1
     -
     -

The ports carry no lock, cache, region or user signals. A master that drives
AxLOCK must expect that an exclusive access is performed as a normal one and
answered with OKAY, which AXI reads as a failed exclusive.

.. list-table:: AXI5 memory master
   :header-rows: 1

   * - Signal
     - Width
     - Notes
   * - ``m_axi_aw{valid,ready,id,addr,len,size,burst,prot,atop}``
     - 1, 1, 7, 48, 8, 3, 2, 3, 6
     - IDs 0 to 63 are reads and atomics, 64 to 79 are writes
   * - ``m_axi_w{valid,ready,data,strb,last}``
     - 1, 1, 512, 64, 1
     - W follows AW order
   * - ``m_axi_b{valid,ready,id,resp}``
     - 1, 1, 7, 2
     -
   * - ``m_axi_ar{valid,ready,id,addr,len,size,burst,prot}``
     - 1, 1, 7, 48, 8, 3, 2, 3
     -
   * - ``m_axi_r{valid,ready,id,data,resp,last}``
     - 1, 1, 7, 512, 2, 1
     -

The master keeps at most 64 transactions outstanding. It declares the AXI5
property Read_Interleaving_Disabled, so the memory must return the beats of one
read burst without beats of another read between them. Responses of different
IDs may return in any order.

.. list-table:: PCS and sideband
   :header-rows: 1

   * - Signal
     - Width
     - Direction
     - Notes
   * - ``pcs_tx_{valid,ready,data,sof}``
     - 1, 1, 512, 1
     - out, in, out, out
     - one flit is four beats, ``sof`` on the first
   * - ``pcs_rx_{valid,data,sof}``
     - 1, 512, 1
     - in
     - no ready, the PCS cannot be stalled
   * - ``pcs_link_up_i``
     - 1
     - in
     - the lanes are trained
   * - ``pcs_width_i``
     - 2
     - in
     - current width: 0 is x1, 1 is x2, 2 is x4
   * - ``pcs_width_req_o``
     - 2
     - out
     - width the PCS should apply at a flit boundary
   * - ``pcs_retrain_o``
     - 1
     - out
     - asks the PCS to retrain the lanes

.. list-table:: APB4 register port and interrupt
   :header-rows: 1

   * - Signal
     - Width
     - Notes
   * - ``apb_p{sel,enable,write}_i``
     - 1
     -
   * - ``apb_paddr_i``
     - 12
     - byte address, registers are 32-bit aligned
   * - ``apb_pwdata_i``, ``apb_prdata_o``
     - 32
     -
   * - ``apb_pstrb_i``
     - 4
     - honored on every writable register
   * - ``apb_pprot_i``
     - 3
     - ignored
   * - ``apb_pready_o``, ``apb_pslverr_o``
     - 1
     - PSLVERR for an unmapped address or a write to a read-only register
   * - ``irq_o``
     - 1
     - level, high while any enabled interrupt status bit is set

Requests at the AXI4 ports
--------------------------

Every accepted AXI request gets exactly one response: one B for a write burst,
the full R burst with RLAST on its last beat for a read, and both B and R for
an atomic that returns data. Responses of one port and ID come back in request
order, separately for reads and writes, as AXI requires. Responses of
different IDs, or of different ports, may come back in any order.

Each burst is cut into pieces of at most 256 bytes that never cross a 256-byte
boundary. Every piece is performed by the peer as one AXI5 transaction, so a
burst is not atomic as a whole. A B response carries the worst response code of
the burst's pieces (DECERR over SLVERR over OKAY). The R beats of a piece that
failed carry that piece's code, and the other beats of the same burst keep
their own.

Traffic class and destination
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The class of a request is the class map entry selected by its AxQOS. A request
whose port, ID and direction still have an older request queued or
outstanding joins the class of that older request instead, so a QoS change on
a busy ID takes effect once the ID drains. A request answered locally (see
`Local errors`_) passes no class on to younger requests of its ID. The
destination node is the 10-bit address field starting at the node field
position register.

Acceptance on AW and AR
~~~~~~~~~~~~~~~~~~~~~~~

A burst is accepted on AW or AR only once the request queue has reserved
space for all its pieces: one header entry per piece and, for a write, one
256-byte block per piece as well. Once a write is accepted its W beats are
taken at the W path's own rate and never wait for space. The pieces of a burst
are the 256-byte blocks that its bytes touch, counted once more where a WRAP
burst comes back round into a block it started in. For example, an INCR
burst of 4 KiB from a page boundary has 16 pieces, a WRAP burst of 16 beats
of 64 bytes at ``0x...5c0`` has 5, an atomic has 1, and a request answered
with a local error has none. Each class has minimums of its own (RQ_MIN), and
what all the minimums leave is shared, as the Tartu-LSL Register Map
describes. A burst fits when what is left of its class's minimums and of the
shared space covers it, less the open grants' share. An open grant lets an AW
or AR side take its next burst before the request queue knows its size, and
each side that holds one, idle sides included, keeps 16 pieces of the shared
space (headers, and on AW blocks too) and 16 of its port's caps for that side,
up to 32 of each while it keeps one in every cycle (Tartu-LSL Specification,
Request queue, Grants). A port can therefore take fewer bursts than its
class's minimums, the free shared space and its caps would cover. The
minimums always leave at least 16 headers and 16 blocks shared, so every
class can reach a burst of 16 pieces. A burst that its class's own minimums
cover fits whenever the queue has that many free entries and blocks, also
while other classes hold more than the shared space after a change of RQ_MIN.

AWREADY and ARREADY are driven from registers. Each is low:

* in reset and in the first five cycles after it,
* while the burst waiting on that channel does not fit. It is accepted once
  enough of its class or of the shared space has been granted to the link,
  or for blocks sent on it,
* while the two bursts that the port holds ahead of splitting for that
  channel have not started, for example behind an atomic that waits for the
  older requests of its ID,
* while the burst would take its port over the port's header cap of that
  direction (PORT_HDR_CAP), or a write over the port's block cap
  (PORT_LIMIT.BLOCKS). The port's count goes down as its pieces are granted
  and its blocks come back,
* for at most three cycles after a write to RQ_MIN.

A burst that does not fit holds back the bursts behind it on its channel, but
not the other channel of its port or the other ports, so bursts of other
classes that fit are still accepted there. So that small bursts cannot keep a
large one out, one waiting burst within its port's caps at a time counts how
often it is passed over. It is passed over in a cycle in which it fits and
another burst is granted instead, or in which it does not fit and another
burst is granted shared headers or blocks of a kind that it has lacked, or
has 16 of them set aside for an open grant. While it lacks both kinds, a draw
on one kind counts only once for each earlier draw on the other kind. After
32 passes no other burst takes any of the shared space that it has lacked
until it is accepted. Between two passes, and after the last, it waits at
most as long as the link takes to carry what the shared space holds. Bursts
that take turns at full shared space, as bursts of one size do, do not pass
each other over, so they do not hold each other back.

While space is plentiful a port can accept a burst in every cycle on each
channel, and AWREADY and ARREADY are often high before the master raises
valid. When space runs short, a channel may take a burst only every third
cycle. A class that still has its own minimums while another class holds all
of the shared space takes a burst at most every other cycle over all ports.

Stalled ports
~~~~~~~~~~~~~

A port whose master stops taking R or B, for however long and while it keeps
issuing, holds up only its own traffic once its held heads have been deferred
(below). Until then, which takes PORT_WAIT cycles in which their classes would
be served, the stalled port holds those classes back on every port. With
PORT_WAIT at 65,535 the other ports moved 2.4 (B held) and 6.4 (R held) bytes
per cycle, against about 38.8 before the stall, until the deferral some 66,000
cycles into it. These figures were measured outside the registered tests. The
port isolation figures of the Tartu-LSL README (Measured results) are at the
reset PORT_WAIT of 1,024.

The stalled port's requests stop at per-port caps on every resource they hold
while they wait for the port (see the Tartu-LSL Register Map, Port caps).
With the reset caps, a port whose R channel is stalled stops accepting reads
once 128 headers of its reads are queued, and ARREADY then stays low. Its AW
channel keeps working, because reads and writes have separate header caps,
and the other ports keep accepting.

A request of the stalled port that reaches the head of its class and cannot
be granted for its port's caps stays there until it has been passed over for
PORT_WAIT cycles (1,024 after reset) in which its class would have been
served. It is then deferred, that is moved off its class to a list of its
port and direction, and while that list holds requests and the port stays
stalled every later request of the same port and direction joins it. The
other ports' requests of every class keep flowing, with the resources that the
stalled port's caps leave them. Once the master takes responses again, the
deferred requests are sent in list order, whatever the rate caps and
congestion limits of their classes, while the port's new requests
wait at their classes until the list is empty, and then go by their classes
again. The Tartu-LSL Specification, Port isolation and deferral, gives the
bound on how long the list takes to empty. In per-peer mode a request whose
peer is limited is deferred to a list of that peer instead, and the port's
list waits for the peer of its front only in the case that the next section
describes.

Deferral keeps the AXI order. Requests of one port, ID and direction are sent
and answered in request order across a deferral and the return. The order
between a deferred request and the requests of other ports is free, so a
later request of another port can be performed at the peer before it.
DEFER_STATUS shows which port lists hold requests and whether any peer list
does (PEER_BUSY), and DEFERRALS counts the deferrals of each class.

Congestion at a peer
~~~~~~~~~~~~~~~~~~~~

The switch behind the link reaches up to 64 peers, and the block can slow the
traffic to one congested peer without slowing the rest. CC_CTRL.MODE selects
off, per class or per peer, and may be changed under traffic. A peer is the
6-bit field of the destination node that starts at PEER_FIELD.SHIFT, taken
when the request is queued, so nodes that differ only outside the field share
a peer.

A response is marked when the far target's queue is over its TGT_CONG
thresholds or when its request arrived with the congestion-experienced bit
set. The block always sends that bit clear, and a switch that sets it must
rewrite the flit CRC (Tartu-LSL Specification, Flits). In per-peer mode a
mark lowers the rate of the peer the request went to, and each peer has a
token bucket filled at its rate. A request whose peer is over its bucket is
deferred to a list of that peer, as a stalled port's requests are deferred to
a list of their port, and the requests of the same class to other peers keep
their class's share. A peer whose rate has fallen to 0 (MIN_RATE 0) still
returns one deferred request of each class per watchdog threshold, as a class
at rate 0 is served by its watchdog. In per-class mode a mark lowers the rate
of the whole class.

Deferral keeps the AXI order here too. A request whose port, ID and direction
has deferred requests is sent after them, whatever its own peer, so an ID
that alternates between a congested and a free peer runs at the congested
peer's pace, while the other IDs of the port go at full rate. The block keeps
this state per port, direction and ID. At eight ID bits the ID is folded to
four bits by an XOR of its halves, and the IDs of one fold share the state,
so one of them can wait behind the deferred requests of another.

A request to a limited peer waits on that peer's list, not on its port's
list, so it does not hold the port's requests to other peers. A request can
still reach its port's list when its peer was free at the time, for example
when its port was at its caps or stalled. Such a request waits for its peer
only until the peer is next free, and meanwhile the port's requests of IDs
with nothing deferred go past the list. While the port is stalling (its stall
age at PORT_WAIT / 4 or more), the list does not wait for a peer whose debt
is under 2,048 bytes, so a port that keeps its list busy for a long time,
such as a port at a small PORT_CAP with a long round trip, still moves its
requests to free peers. A peer with a larger debt holds the front as usual,
which bounds what a stalled port can send to a limited peer once it is
released. For
example, with PORT_CAP(3) at 8 lines and one read in three of port 3 going to
a peer at its floor, port 3's reads to other peers keep their rate, and only
the reads of the ID that goes to the limited peer wait for it.

When per-peer mode is left, or the scheduler goes to FIFO mode, every
deferred request is sent in list order, and later requests of their IDs wait
for them, so the lists empty even while the IDs keep issuing. DEFER_STATUS
reads nonzero while any request is deferred, so software that changes the mode
waits for it to read 0 before it relies on the new mode. A deferral is shown
only once it reaches its list, and one granted in cycle t sets PORT_BUSY from
cycle t + 3 and PEER_BUSY from cycle t + 4. CC_PEER_INDEX and CC_PEER_RATE
read the rate of one peer at a time.

Local errors
~~~~~~~~~~~~

Some requests are answered by the ingress without reaching the link.

.. list-table::
   :header-rows: 1

   * - Request
     - Response
   * - FIXED burst longer than one beat
     - SLVERR
   * - INCR burst that crosses a 4 KiB boundary
     - SLVERR
   * - address outside the aperture, ``(addr & mask) != base``
     - DECERR
   * - atomic with AWLEN other than 0, an unsupported AWATOP, a size the
       operation does not allow, or an address not aligned to the operand
     - SLVERR

An address outside the aperture gives DECERR whatever else applies to the
burst. The W data of a refused write is taken and dropped, and a refused
read gets its full burst of beats with the error code and zero data. A local
error keeps its place in the per-ID order: it is answered only after every older request of
its port, ID and direction has been answered, and younger requests of that
port, ID and direction are held until its B has entered the port's B output
register, or the master has taken the last beat of its R burst. The B output
register is a queue, so per-ID order holds while B waits there for BREADY.

Atomics
~~~~~~~

AtomicStore, AtomicLoad, AtomicSwap and AtomicCompare are supported with every
AXI5 operation and both endiannesses, as single-beat transactions. The peer's
memory performs them. An AtomicCompare whose address is at the upper half of
its outbound data is a WRAP burst on the port and on the memory master, with
the swap value in the lower half, as AXI5 defines it. AtomicStore returns a B
only. The others return a B and a single R beat with the original data and the
same ID. An atomic is held at the ingress until no other transaction of its
port and ID is outstanding in either direction, and younger transactions of
that ID wait until both of its responses are done. In both rules a write is
done, and no longer outstanding, once its B has entered the port's B output
register, where it may still wait for BREADY, and a read once the master has
taken its last R beat. A read accepted in the same cycle as an atomic of its
ID counts as the older of the two.

Responses from the peer
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Event at the peer
     - Response at the requester
   * - memory returns SLVERR
     - SLVERR, read data unspecified
   * - memory returns DECERR
     - DECERR, read data unspecified
   * - destination node is not the peer's node ID
     - DECERR, no memory access at the peer
   * - link down while the request is outstanding
     - SLVERR, see `Link down`_

A read piece whose memory beats come back with different codes is answered
on every beat with the first error code among them (OKAY only when every beat
was OKAY), so SLVERR followed by DECERR gives SLVERR.

Requests that meet
------------------

Where requests can meet on one address or resource, the outcome is as follows.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - two writes of one port and ID to one address
     - performed in request order, so the later data remains
   * - two writes of different IDs or ports to one address
     - order free: memory holds the bytes of either write, chosen per byte
   * - a read and a write to one address, any IDs
     - order free: each byte read is either its value before or after the write
   * - AtomicCompare racing a write to the same bytes from another ID or port
     - either the atomic is performed first (it compares against the old value
       and the write then lands) or the write is performed first (the atomic
       compares against the written value); nothing else
   * - a class change on an ID with requests outstanding
     - the new request joins the class of the outstanding ones
   * - requests of one ID across a link down
     - every outstanding one completes with SLVERR in per-ID order, and
       younger queued ones are sent after the link is back
   * - a deferred request and requests of other ports
     - order free: requests of other ports can be performed before it
   * - requests of one port, ID and direction, one of them deferred
     - performed and answered in request order
   * - requests of one port, ID and direction to different peers, one of
       them deferred for its peer
     - performed and answered in request order

A read that overlaps a write of the same port and ID is not ordered against it,
because AXI does not order the read and write channels.

Link down
---------

The link goes down when ``pcs_link_up_i`` falls or when the peer is reset. A
retrain that keeps link up only loses flits, and the retry recovers them. Every request that has left the request queue and has not
completed is answered with SLVERR, exactly once and in per-ID order. A write
answered this way may or may not have been performed at the peer, and an
atomic likewise. A read has no effect on memory. A read whose response is cut
by the link down gets SLVERR on every beat not yet delivered, also where its
data had arrived, so one piece can carry OKAY and then SLVERR. Requests
still in the request queue stay there and are sent once the link is active
again. Deferred requests are queued requests as well. They stay on their port lists and wait
for the link, also when the link goes down because the peer was reset. At the
target side, transactions already on the AXI5 master complete to memory and
their responses are dropped, and requests still in the inbound queue are dropped
without a memory access.

After a reset or a link down the endpoint waits for the quiet time set in the
link registers before it accepts the peer's initialization, so that flits
still on the wire from before are not taken as a new handshake.

Flits on the PCS ports
----------------------

A flit is 256 bytes sent as four 512-bit beats. Byte k of a flit is byte k mod
64 of beat k/64, and byte 0 of a beat is bits 7:0. Slot 0 holds the flit header
(``flit_hdr_t``), slots 1 to 14 the message stream and slot 15 the CRC-32 of
bytes 0 to 251 in bytes 252 to 255, least significant byte first, as zlib's
``crc32`` computes it. The header, message and credit formats are given with
their bit positions in the Tartu-LSL Specification, Flits and messages.

Performance
-----------

.. list-table::
   :header-rows: 1

   * - Figure
     - Requirement
   * - flit bytes carrying write data, 256-byte writes in all classes at x4
     - at least 75%
   * - each class's memory bytes, weights 8:4:2:1:1:1:1:1, 100,000 cycles
     - within 3% of its weight share
   * - wait of a backlogged class's head
     - at most its watchdog threshold plus 64 cycles
   * - reads in flight
     - 256, whose responses fit the response buffers (256 reads of 64 bytes,
       128 of 256 bytes)
   * - writes in flight
     - 128
