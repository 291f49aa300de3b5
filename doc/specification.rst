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
   spec/tracker
   spec/link_retry
   spec/protocol_models
   spec/target
   spec/csr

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
     - 4 KiB of streaming buffer per port and a 48 KiB shared response buffer,
       64 KiB in all
     - responses never wait at the receiver, so the response channel needs only
       header credits. Only the oldest read of each port and ID streams, so
       4 KiB holds the 16 streamed reads of a port and the shared buffer holds
       the other 192 of the 256 reads of 256 bytes in flight. Larger streaming
       buffers would sit mostly unused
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
   * - W beats of each ingress port wait in an eight-entry RAM FIFO
     - 13 fakeregfile_32x46 per port (52 in all, about 5,300 um2) for 566
       flip-flops less per port (about 165 um2 of flip-flop cells)
     - two more cycles from a W beat to its line at the request queue, and
       much more area than it saves, which only the flip-flop target pays for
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

Flip-flop budget
----------------

The block must stay under 60,000 flip-flops outside the SRAM macros. Each unit
has a budget, and the budgets add up to 53,000, so about 7,000 are left for the
pipeline registers that timing closure after layout may need. The count comes
from a generic synthesis of the whole block in which every unit keeps its own
boundary, and ``make flops`` prints each unit's share beside the total and
fails at 60,000 or more. The measured column is from ``make flops``, which
gives 55,350 for the whole block. The tracker is over its budget, because its
per-tag arrays are small enough that the RAM wrappers keep them in flip-flops
and they are read for all tags at once.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Budget
     - Measured
   * - ``tl_tracker``
     - 1
     - 11,000
     - 16,862
   * - ``tl_ingress``
     - 4
     - 2,750 each, 11,000 in all
     - 10,624 (2,656 each)
   * - ``tl_target``
     - 1
     - 8,000
     - 7,779
   * - ``tl_req_queue``
     - 1
     - 5,500
     - 5,460
   * - ``tl_flit_pack``
     - 1
     - 5,000
     - 4,410
   * - ``tl_flit_unpack``
     - 1
     - 3,800
     - 3,546
   * - ``tl_retry``
     - 1
     - 3,800
     - 2,486
   * - ``tl_csr``
     - 1
     - 2,400
     - 2,324
   * - ``tl_sched``
     - 1
     - 1,800
     - 1,327
   * - ``tl_cc``
     - 1
     - 400
     - 348
   * - ``tl_watchdog``
     - 1
     - 200
     - 144
   * - ``tl_link_ctrl``
     - 1
     - 100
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

The longest logic of the block runs from the list heads of the request queue
and the tracker's L stage, through the head status and the scheduler's
decision, into the state that the decision moves. Two changes keep the logic
after the decision short:

* The tracker's room debit moved into the L stage. The decision only loads
  3-bit debit registers, and the head status of the next cycle takes that
  debit off through the room levels (see the tracker chapter). Before, the
  decision selected one of eight precomputed sets of fit flags per port.
* The deficit refills (deficit plus active or shadow quantum) are summed from
  registers, and the shadow apply, which waits for the round end and so for
  the whole decision, only selects one. The charge of a granted class is
  selected by the class's own pick, which is known before the grant.

The request queue pop, the tag counts and the L stage of the tag chains, the
DRR deficits and round-robin pointers, the rate buckets and the watchdog still
take the decision in its own cycle. Their logic after the decision is a
select, a step of a count or a register load. Moving any of them into a later
stage would need forwarding in front of the decision that costs more than it
saves. A delayed pop, for example, would have to pass the link RAM's read data
(218 ps after the clock) into the head of a list that is granted for the third
cycle in a row.

Worst paths
~~~~~~~~~~~

The table gives the worst paths that ``make synth`` reports in
``synth_estimate.txt`` for the current design (273,299 cells, 53,212
registers). Synthesis lists four paths of each kind, register to register,
input to register and register to output, so the table has twelve rows. Its
other timing report (``report_checks``) times the wide nets that layout will
buffer as they stand and puts thousands of picoseconds of negative slack on
paths that the estimate meets, so it cannot give more.

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Slack reported
     - Slack to the edge
   * - tracker port 2 release count (``u_release.count_q[1]``)
     - tracker release, flushed flag (``u_release.s1_flushed_q``)
     - 59 ps
     - 281 ps
   * - tracker port 2 release count (``u_release.count_q[1]``)
     - tracker release in flight (``inflight_q[2][2]``)
     - 63 ps
     - 285 ps
   * - tracker port 3 output FIFO read pointer (``u_output.read_ptr_q``)
     - tracker headroom (``headroom_q[14]``)
     - 77 ps
     - 299 ps
   * - tracker port 2 release count (``u_release.count_q[1]``)
     - tracker release in flight (``inflight_q[0][2]``)
     - 77 ps
     - 299 ps
   * - input ``pcs_link_up_i``
     - retry TX CRC (``u_tx.crc_q[1]``)
     - 117 ps
     - 339 ps
   * - input ``s_axi_awsize_i[5]``
     - port 1 AW queue (``u_aw_split.u_queue.storage_q[1][1]``)
     - 156 ps
     - 378 ps
   * - input ``s_axi_awsize_i[1]``
     - port 0 AW queue (``u_aw_split.u_queue.storage_q[0][1]``)
     - 183 ps
     - 405 ps
   * - input ``s_axi_awsize_i[5]``
     - port 1 AW queue (``u_aw_split.u_queue.storage_q[0][1]``)
     - 186 ps
     - 408 ps
   * - port 2 local response flag (``u_rsp.local_show_q``)
     - output ``s_axi_rresp_o[5]``
     - 194 ps
     - 416 ps
   * - target W FIFO read pointer (``u_w_out.read_ptr_q[1]``)
     - output ``m_axi_wdata_o[324]``
     - 199 ps
     - 421 ps
   * - target W FIFO read pointer (``u_w_out.read_ptr_q[1]``)
     - output ``m_axi_wdata_o[375]``
     - 199 ps
     - 421 ps
   * - target W FIFO read pointer (``u_w_out.read_ptr_q[1]``)
     - output ``m_axi_wdata_o[370]``
     - 199 ps
     - 421 ps

The worst paths now run from the tracker's per-port release counts into its
release stage, with 281 ps to the edge. The grant path, which led the list
before the scheduler's select was reworked for the unit layout, is no longer
among the four worst register-to-register paths. Between runs the order of
these paths changes by a few tens of picoseconds.

Before these changes the worst path was the grant path into the tracker's fit
flags with 52 ps to the edge, synthesized without the margin. The same RTL
synthesized with the margin met it with 10 ps to spare (232 ps to the edge),
and its four worst paths also ended in the deficits.
