Tartu-LSL Specification
=======================

Tartu-LSL is one endpoint of a load-store link between two accelerators. Each
instance is a requester, which turns AXI traffic from local compute engines
into link requests, and a target, which performs the peer's requests on local
memory. The two directions share nothing but the flit headers that carry
acknowledgments and credits, so traffic in one direction never waits on
traffic in the other. The whole block runs on one clock at 450 MHz with one
active-low asynchronous reset.

.. code-block:: text

   AXI4 s0..s3 -> ingress x4 -> request queue -> scheduler -> tracker -> packer -> retry TX -> PCS TX
        ^                      (shared SRAM,     (DRR, caps,   (tags,        ^  (req VC, rsp VC)
        |                       class lists)      watchdog, CC) per-ID order)|
        +-- R/B <-- tracker: response buffers <-- response VC <---+           |
                                                                  |           |
   AXI5 m <-- target engine <-- inbound queue <-- unpacker <-- retry RX <-- PCS RX
                    +----> responses -----------------------------------------+
   APB4 -> registers          link control: init, width, retrain, link down

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - Ingress
     - ``tl_ingress`` (four)
     - AXI4 slave port, burst split at 256-byte boundaries, class and node
       mapping, local errors, R and B generation
   * - Request queue
     - ``tl_req_queue``
     - 512 headers and 32 KiB of write data shared by per-class read and write
       lists
   * - Scheduler
     - ``tl_sched``
     - one grant per cycle: DRR, strict priority over groups or FIFO, rate
       buckets, congestion limit
   * - Watchdog
     - ``tl_watchdog``
     - per-class head age and expiry
   * - Congestion control
     - ``tl_cc``
     - per-class AIMD issue rate
   * - Tracker
     - ``tl_tracker``
     - read and write tags, per-ID order, response buffers
   * - Packer, unpacker
     - ``tl_flit_pack``, ``tl_flit_unpack``
     - flits from and to the two virtual channels, credits
   * - Retry
     - ``tl_retry``
     - CRC-32, sequence numbers, ack and NAK, go-back-N replay, retrain
   * - Link control
     - ``tl_link_ctrl``
     - initialization handshake, width, link down
   * - Target
     - ``tl_target``
     - inbound queue, AXI5 master, atomics, poison, congestion marks
   * - Registers
     - ``tl_csr``
     - APB4 registers, shadow registers, counters, interrupts

Common parts (RAM wrappers, FIFOs, spill registers, arbiters, CRC-32 and the
assertion macros) are in ``rtl/common``. Every array above 4,096 bits sits
behind a RAM wrapper, which maps it to ASAP7 fakeram (one port) or
fakeregfile (one read, one write) macros. Smaller arrays are flip-flops.

Chapters
--------

.. toctree::
   :maxdepth: 1

   spec/flits
   spec/ingress
   spec/req_queue
   spec/scheduler
   spec/port_isolation
   spec/tracker
   spec/link_retry
   spec/protocol_models
   spec/target
   spec/csr
   spec/peer_congestion

Area trades
-----------

The design aims at least area. These are the choices that trade area for a
feature the product needs, or a feature for area.

.. list-table::
   :header-rows: 1

   * - Choice
     - Area
     - What it buys or costs
   * - one shared header RAM and write-data SRAM with per-class linked lists
     - 512 headers and 32 KiB instead of eight FIFOs
     - a class can use the whole queue, and a per-class minimum keeps one class
       from filling it
   * - separate read and write lists per class
     - 16 list heads instead of 8, two summaries per class in the scheduler
     - a write is never stuck behind a read that waits for a tag or response
       room, which would deadlock a copy engine whose R channel waits on its
       own W channel
   * - two lists per class used in turn, with the next entry's summary in the
       link RAM
     - a wider link RAM and twice the head registers
     - one grant per cycle from a single class
   * - go-back-N retry instead of selective replay
     - one 16 KiB one-port replay buffer and no reorder buffer at the receiver
     - a lost flit costs a round trip of replayed flits
   * - retry receive staging in a register-file RAM
     - twelve 32x46 register-file macros, 2,560 flip-flops saved (the unit
       goes from 5,038 to 2,485)
     - four flit slots where one would do, because the wrapper keeps arrays
       of 4,096 bits or less in flops. No added latency, since the RAM's read
       port replaces the beat register in front of the unpacker
   * - a home for every read before it is sent
     - 4 KiB of streaming buffer per port and a 16 KiB shared response buffer,
       32 KiB in all (52 register-file macros, 12,921 um2)
     - responses never wait at the receiver, so the response channel needs only
       header credits. Only the oldest read of each port and ID streams, so
       4 KiB holds the 16 streamed reads of a port. All 256 read tags are in
       use with reads of 64 bytes, but reads of 256 bytes stop at 128 in
       flight. The 48 KiB shared buffer that kept 256 of them in flight took
       32 macros (8,989 um2) more. Larger streaming buffers would sit mostly
       unused
   * - two copies of the read tag table
     - a second 256-entry RAM
     - a response can arrive and a reserved response be released in the same
       cycle
   * - an output FIFO of two lines per tracker port, whose room check counts
       the line handed out in the same cycle
     - one 555-bit line less per port than a room check that ignores the
       ingress (2,228 flip-flops in all)
     - the port's ``rd_line_ready_i`` reaches the read of its streaming RAM
       and the release read of the shared response buffer in the same cycle
   * - 16 KiB inbound data buffer at the target
     - 16 KiB with strobes
     - writes alone can run at line rate over a 600 ns round trip
   * - W beats of each ingress port merged straight into the line register,
       with no beat storage
     - no macro, where the eight-entry RAM FIFO before it took 13
       fakeregfile_32x46 per port (52 in all, 5,311 um2)
     - ``s_wready_o`` follows the request queue's line ready in the same cycle,
       and a W beat waits until the queue has accepted its piece
   * - R of each ingress port driven from the tracker's line, with no output
       register
     - 531 flip-flops less per port, no macro
     - RREADY reaches the tracker's output FIFO through a few gates in the
       same cycle, and RDATA passes a multiplexer on its way to the port
   * - read data collected per transaction at the target
     - no per-slot read buffer, the memory must not interleave read data
     - the AXI5 master declares Read_Interleaving_Disabled
   * - target response lines in a 32-line RAM FIFO instead of 8 lines of
       flip-flops
     - twelve 32x46 register-file macros, about 2,500 flip-flops fewer.
       ``tl_target`` went from 10,012 to 7,779 registers with the atomic change
       below (``make synth SYNTH_TOP=tl_target SYNTH_LIST=rtl/tl_target.f``)
     - every target response is two cycles later, because a header waits until
       its lines have passed the RAM
   * - only the 16-byte chunk of an atomic's R data kept per slot at the target
     - a 64 x 128 RAM (two 64x64 register-file macros) instead of a full line
       per slot
     - a data-returning atomic is answered only once R and B are both in, and
       new read bursts wait up to one arbiter round for its response
   * - requests leave the target's inbound queue in arrival order
     - no bypass register and a line buffer read only in order
     - a write or atomic that waits on its block hash holds the reads behind it.
       On the ``target_hazard`` stream R moves 0.51 lines per cycle with 8 reads
       per waiting atomic pair and 0.94 with 24, against 1.00 for reads alone
       (``make -f dv/dv.mk dv-test TESTS=target_hazard``)
   * - packer write-data prefetch in a 16-line RAM ring
     - twelve 32x46 register-file macros, 2,557 fewer flip-flops in the packer
     - the first line of a write that finds the buffer empty enters the flit
       one cycle later
   * - unpacker line outputs driven by the line queue RAM, without an output
       register
     - 1,350 fewer flip-flops in the unpacker
     - the target and the tracker take each line straight from the macro read
       data and must take it in the cycle it is valid. The unpacker is one
       cycle shorter

Smaller buffer sizes are parameters of the package.

Macros or flip-flops
~~~~~~~~~~~~~~~~~~~~

A register-file macro stores a bit in 0.03 to 0.07 um2, and a flip-flop
(``DFFHQNx1_ASAP7_75t_R``, 0.2916 um2 in the ASAP7 Liberty) takes four to
eight times that before its write enable and read multiplexer are counted. A
macro only pays off when its rows are used, though, and a shallow array that
is wide (a FIFO of a few 64-byte lines, for example) needs a macro for every
46 or 64 bits of width. We therefore decided every array behind a RAM wrapper
by area, with two limits. The block must stay under 60,000 flip-flops, and
about 5,000 of them are kept free for state that is still to come (per-peer
congestion state of about 4,000 flip-flops with its rates in a macro, and
registers on the grant path), so the count we aim at is 55,000 or less.

The table lists every array that the wrappers put into macros. Macro areas
are the LEF sizes of the ASAP7 fakeram and fakeregfile macros (fakeregfile_32x46
102.1 um2, fakeregfile_64x64 234.1 um2, fakeregfile_128x64 280.9 um2,
fakeram7_256x256 2,793.0 um2). The flip-flop column is what the wrapper would
build in flip-flops, the storage and the read register, (depth + 1) x width,
and its area counts the flip-flops alone, so it is a lower bound.

.. list-table::
   :header-rows: 1

   * - Array
     - Depth x width
     - Macros
     - Macro um2
     - Flip-flops instead
     - Their um2
     - Decision
   * - ingress W beat FIFO, per port (four)
     - 8 x 577
     - none (13 fakeregfile_32x46 before)
     - 0 (1,327.9 before)
     - 5,193
     - 1,514.3
     - removed, W beats are merged straight into the line register
   * - tracker shared response buffer
     - 256 x 512
     - 16 fakeregfile_128x64
     - 4,494.3
     - 131,584
     - 38,369.9
     - macros, 16 KiB as required (48 KiB took 48 macros)
   * - tracker streaming buffer, per port (four)
     - 64 x 554
     - 9 fakeregfile_64x64
     - 2,106.7
     - 36,010
     - 10,500.5
     - macros
   * - tracker read tag table with the write tag table
     - 384 x 34
     - 3 fakeregfile_128x64
     - 842.7
     - 13,090
     - 3,817.0
     - macros
   * - tracker read tag table, second copy
     - 256 x 34
     - 2 fakeregfile_128x64
     - 561.8
     - 8,738
     - 2,548.0
     - macros
   * - tracker line map
     - 256 x 34
     - 2 fakeregfile_128x64
     - 561.8
     - 8,738
     - 2,548.0
     - macros
   * - request queue write data
     - 512 x 512
     - 32 fakeregfile_128x64
     - 8,988.7
     - 262,656
     - 76,590.5
     - macros
   * - request queue headers
     - 512 x 133
     - 12 fakeregfile_128x64
     - 3,370.8
     - 68,229
     - 19,895.6
     - macros
   * - request queue strobes
     - 512 x 64
     - 4 fakeregfile_128x64
     - 1,123.6
     - 32,832
     - 9,573.8
     - macros
   * - request queue links
     - 512 x 48
     - 4 fakeregfile_128x64
     - 1,123.6
     - 24,624
     - 7,180.4
     - macros
   * - request queue write summaries
     - 512 x 23
     - 4 fakeregfile_128x64
     - 1,123.6
     - 11,799
     - 3,440.6
     - macros
   * - request queue free header list
     - 512 x 9
     - 4 fakeregfile_128x64
     - 1,123.6
     - 4,617
     - 1,346.3
     - macros (see below)
   * - retry replay buffer (one port)
     - 256 x 512
     - 2 fakeram7_256x256
     - 5,586.0
     - 131,584
     - 38,369.9
     - macros
   * - retry receive staging
     - 16 x 512
     - 12 fakeregfile_32x46
     - 1,225.7
     - 8,704 (one flit slot: 2,560 more than now)
     - 2,538.1 (746.5)
     - macros, the flip-flops do not fit the budget
   * - packer write-data prefetch ring
     - 16 x 512
     - 12 fakeregfile_32x46
     - 1,225.7
     - 8,704 (the earlier prefetch: 2,557 more than now)
     - 2,538.1 (745.6)
     - macros, the flip-flops do not fit the budget
   * - unpacker request line ring
     - 16 x 576
     - 13 fakeregfile_32x46
     - 1,327.9
     - 9,792
     - 2,855.3
     - macros
   * - unpacker response line ring
     - 16 x 512
     - 12 fakeregfile_32x46
     - 1,225.7
     - 8,704
     - 2,538.1
     - macros
   * - target inbound line buffer
     - 256 x 576
     - 18 fakeregfile_128x64
     - 5,056.1
     - 148,032
     - 43,166.1
     - macros
   * - target inbound header FIFO
     - 256 x 80
     - 4 fakeregfile_128x64
     - 1,123.6
     - 20,560
     - 5,995.3
     - macros
   * - target response line FIFO
     - 32 x 512
     - 12 fakeregfile_32x46
     - 1,225.7
     - 16,896 (8 lines of flip-flops: about 2,500 more than now)
     - 4,926.9 (729.0)
     - macros, the flip-flops do not fit the budget
   * - target atomic data
     - 64 x 128
     - 2 fakeregfile_64x64
     - 468.2
     - 8,320
     - 2,426.1
     - macros

Two decisions change the design. The W beat FIFO of the ingress took 13
macros per port to hold eight beats of 577 bits, a quarter of their rows. We
did not go back to the one-beat skid register that it replaced, because the
2,312 flip-flops of four skids would have left the block at 56,753 by
``make flops``, above the 55,000 we aim at. Instead no beat is stored at all,
and ``s_wready_o`` follows the request queue's line ready (see the ingress
chapter). Laid out alone (``make pnr``), one port went from 1,963.3 um2 of
standard cells and 1,327.9 um2 of macros (3,291.1 um2) to 1,897.8 um2 of
standard cells and no macro, 5,573 um2 less for the four ports. The shared
response buffer went from 48 KiB to the 16 KiB of the requirements, 32 macros
(8,988.7 um2) and, with the busy flags of its lines, 573 flip-flops
(``make flops``) less.

Three arrays of 16 or 32 lines (retry receive staging, packer prefetch,
target response lines) would be a little smaller in flip-flops of the depth
they had before, since their flip-flops alone take 730 to 750 um2 against
1,225.7 um2 of macros, and the write enables and read multiplexers would take
part of the difference. They stay in macros, because each would add about
2,500 flip-flops, and any one of them would take the block past 55,000.

The free header list of the request queue uses 9 of the 64 bits of its four
macros. A free map of 512 flip-flops with a find-first, as the tracker keeps
for its tags and shared lines, would likely take less area. It is left as it
is for now, because the find-first would sit in the allocation path of the
request queue, whose routed setup slack is the smallest after the
scheduler's.

Flip-flop budget
----------------

The block must stay under 60,000 flip-flops outside the SRAM macros. Each unit
has a budget. The budgets were planned again for port isolation and per-peer
congestion control together, from the units as measured with port isolation
and the estimates of the per-peer plan (see Per-peer congestion control,
Flip-flops). The watchdog's budget covers the counts of held deferred fronts
as well (Scheduler, Watchdog). The budgets add up to 59,730. The count comes
from a generic synthesis of the whole block in which every unit keeps its
own boundary, and ``make flops`` prints each unit's share beside the total
and fails at 60,000 or more. The measured column is from ``make flops``,
which gives 59,544 for the whole block at four ID bits (``AxiIdWidth`` 4, the
default), so 456 are left under the limit. The request queue is 48 over its
budget. At eight ID bits the target is
missed (see the known issues). The ingress is one flip-flop per port over
its budget, taken by the order of reads against atomics (Ingress, Atomics).
The tracker holds more than the other units, because its per-tag arrays are
small enough that the RAM wrappers keep them in flip-flops and they are read
for all tags at once.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Budget
     - Measured
   * - ``tl_tracker``
     - 1
     - 16,700
     - 16,665
   * - ``tl_ingress``
     - 4
     - 2,650 each, 10,600 in all
     - 10,604 (2,651 each)
   * - ``tl_target``
     - 1
     - 7,800
     - 7,784
   * - ``tl_req_queue``
     - 1
     - 7,950
     - 7,998
   * - ``tl_flit_pack``
     - 1
     - 4,450
     - 4,410
   * - ``tl_flit_unpack``
     - 1
     - 3,550
     - 3,546
   * - ``tl_retry``
     - 1
     - 2,550
     - 2,510
   * - ``tl_csr``
     - 1
     - 2,760
     - 2,758
   * - ``tl_sched``
     - 1
     - 1,720
     - 1,664
   * - ``tl_cc``
     - 1
     - 1,300
     - 1,261
   * - ``tl_watchdog``
     - 1
     - 310
     - 304
   * - ``tl_link_ctrl``
     - 1
     - 40
     - 40

Timing
------

The block runs on one clock of 2,220 ps (450 MHz) at the slow corner of
ASAP7. Synthesis aims at the period less a setup margin of 222 ps, the 10%
that placement and routing are expected to use, which is set in the
synthesis-only constraints. The slack that ``make synth`` reports is therefore
the margin beyond those 222 ps, and the slack to the clock edge is 222 ps more.
We need the margin in the constraints because synthesis sizes every long path
down until it just meets the period it aims at. Without it, all long paths end
within about 50 ps of the edge whatever their depth, so the report would say
nothing about the margin the RTL leaves.

The grant path
~~~~~~~~~~~~~~

The scheduler decides from registers. The request queue offers its list heads
and the entries behind them from flip-flops, the tracker registers the fit
flags, tag levels and ready levels of the heads a cycle ahead, and the
scheduler takes its own grant of the cycle before off them (see the grant
pipeline in the Scheduler chapter). The grant then goes only into registers
or through a select in front of them: the request queue registers it and pops
the list a cycle later, the tracker selects the registered head of the
granted list and the kept or popped flag set of every list, and the
watchdog, the deficits, the round-robin pointers and the rate buckets load
their next values. Every unit port is therefore timed against the plain
budgets of the unit constraints, 666 ps on either side.

Unit synthesis against those budgets (``make tools-pnr-synth-<unit>``) meets
the clock and its 222 ps margin in the request queue (55 ps beyond it) and
the watchdog (918 ps). The scheduler misses its margin by 40 ps on the path
from a head's cost through the deficit compare, the eligibility and the DRR
round robin to the grant, and its layout misses setup at WC (see the known
issues). The readers of the grant were also synthesized
once with the grant arriving at 1,554 ps and met the clock with the margin.

Worst paths
~~~~~~~~~~~

The table gives the worst paths that ``make synth`` reported in
``synth_estimate.txt`` for the design of release 1.1 (334,967 cells, 57,310
registers). With the changes since then (340,466 cells, 57,686 registers) the
latest path runs from a class's minimum of write headers in the request
queue's space accounting (``u_space.cfg_q``) through the fit check to its
grant charge (``u_space.grant_charge_q``), and meets the clock 36 ps beyond
the margin.
Synthesis lists four paths of each kind, register to register, input to
register and register to output, so the table has twelve rows. Its
other timing report (``report_checks``) times the wide nets that layout will
buffer as they stand and puts thousands of picoseconds of negative slack on
paths that the estimate meets, so it cannot give more. The four latest paths
run from a request queue head into the scheduler's stall rule and the
tracker's fit flags.

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Slack reported
     - Slack to the edge
   * - ``u_req_queue.u_lists.deq_part_q[31]``
     - ``u_sched.u_defer.stalling_q[3]``
     - 69 ps
     - 291 ps
   * - ``u_req_queue.u_lists.deq_part_q[31]``
     - ``u_sched.u_defer.reached_q[2]``
     - 75 ps
     - 297 ps
   * - ``u_req_queue.u_lists.deq_part_q[31]``
     - ``u_sched.u_defer.reached_q[3]``
     - 81 ps
     - 303 ps
   * - ``u_req_queue.u_lists.deq_part_q[31]``
     - ``u_tracker.u_grant.head_fit_q[106]``
     - 81 ps
     - 303 ps
   * - input ``s_axi_arlen_i[16]``
     - ``g_ingress[2].u_ingress.rsv_count_q[4]``
     - 125 ps
     - 347 ps
   * - input ``s_axi_awlen_i[24]``
     - ``g_ingress[3].u_ingress.rsv_count_q[9]``
     - 136 ps
     - 358 ps
   * - input ``s_axi_arlen_i[0]``
     - ``g_ingress[0].u_ingress.rsv_count_q[4]``
     - 139 ps
     - 361 ps
   * - input ``pcs_link_up_i``
     - ``u_retry.u_tx.crc_q[2]``
     - 139 ps
     - 361 ps
   * - ``u_req_queue.u_defer.u_peer.stage_moving_q``
     - output ``s_axi_wready_o[0]``
     - 171 ps
     - 393 ps
   * - ``u_tracker.g_port[3].u_port.u_output.read_ptr_q``
     - output ``s_axi_rlast_o[3]``
     - 183 ps
     - 405 ps
   * - ``u_tracker.g_port[0].u_port.u_output.read_ptr_q``
     - output ``s_axi_rresp_o[0]``
     - 210 ps
     - 432 ps
   * - ``u_tracker.g_port[1].u_port.u_output.read_ptr_q``
     - output ``s_axi_rdata_o[517]``
     - 215 ps
     - 437 ps


The latest register paths are the retry transmitter's sequence arithmetic into
its output line, and the scheduler's response counts into its stall ages and
the request queue's settings into its reservation charges, all with about
280 ps to the edge. The latest input path is the PCS link-up into the retry
transmitter's output line and CRC, and the latest outputs are R of the ports,
with about 390 ps to the edge. Between runs the order of these paths changes
by a few tens of picoseconds.
