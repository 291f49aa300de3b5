Tartu-LSL verification plan
===========================

The top-level testbench connects two ``tl_top`` instances back to back through
a behavioral model of the lanes and PCS, and drives both directions at once.
Each instance has four AXI4 masters on its ingress ports, an AXI5 memory model
on its master port and an APB4 requester on its register port. Every request
is predicted by a transaction-level reference model written from the
Tartu-LSL Interface Specification, and every response seen at an AXI4 port is
checked against it as it arrives. The unit testbenches of the designers run
through the same runner (see ``dv/README.rst``).

Testbench
---------

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/tb/tl_tb_top.sv``
     - two endpoints, their models, the lanes, checks on the master and reset
       behavior
   * - ``dv/tb/tl_tb_pkg.sv``
     - transactions, memory images, the reference model, knobs of the models
   * - ``dv/tb/tl_tb_tests.svh``
     - traffic generators and the tests, selected with ``+TEST=name``
   * - ``dv/tb/tl_tb_tests_corner.svh``
     - tests of congestion control, response room, link widths, interrupts,
       counters and errors on B
   * - ``dv/tb/tl_axi_master_bfm.sv``
     - AXI4 master per ingress port, random BREADY and RREADY
   * - ``dv/tb/tl_axi_mem_model.sv``
     - AXI5 memory with latency, stalls, per-ID reordering, error windows and
       the four atomic transactions, errors on B alone, B responses held on
       request
   * - ``dv/tb/tl_apb_bfm.sv``
     - APB4 read, write with strobes, expected error, a write and a read back
       to back
   * - ``dv/tb/tl_lane_model.sv``, ``dv/tb/tl_lane_pipe.sv``
     - delay, pacing by width, bit errors, dropped flits, burst corruption,
       corruption of the next flits of one kind (data, control or init),
       retrain, width changes, link up and down
   * - ``dv/tb/tl_flit_monitor.sv``
     - CRC, sequence and replay checks on the wire, message decoding,
       flit statistics
   * - ``dv/tb/tl_tb_service_pkg.sv``
     - per-class service model of the scheduler
   * - ``dv/tb/tl_tb_tests_sched.svh``
     - scheduler tests, per-class traffic, bytes per class at the peer memory
   * - ``dv/tb/tl_tb_tests_release.svh``
     - tests of the register reset values, the class map, node IDs, AxPROT,
       request queue room, writes in flight, the watchdog over a cap and the
       retrain count
   * - ``dv/tb/tl_tb_tests_inflight.svh``
     - reads in flight
   * - ``dv/tb/tl_tb_tests_space.svh``
     - request queue space at the AW and AR handshake, with a model of the
       reservation rule
   * - ``dv/tb/tl_tb_tests_retrain.svh``
     - the retrain count under isolated flit errors and under a lane that
       corrupts every flit
   * - ``dv/tb/tl_tb_tests_isolation_modes.svh``
     - port isolation in each scheduler mode and with congestion control,
       the wait of a deferred read, DRR shares from one port and the
       single-port figures at both cap settings
   * - ``dv/tb/tl_tb_tests_isolation_review.svh``
     - port isolation with the shared buffer or the write tags full, bursty
       and busy ports, drains, lowered caps, limited classes and a large
       PORT_WAIT
   * - ``dv/tb/tl_tb_tests_isolation_atomic.svh``
     - port isolation with an atomic at the front of a port list, returned
       past its class's cap
   * - ``dv/tb/tl_tb_tests_faults.svh``
     - atomic and read order on one ID, AtomicCompare at the AXI5 master,
       LOCAL_ERRORS for refused bursts on AW and AR, CC_PEER_RATE after an
       index change
   * - ``dv/tb/tl_tb_tests_space_min.svh``
     - request queue minimums at and over the pool size, raised, lowered and
       rewritten under traffic
   * - ``dv/tb/tl_tb_tests_defer_return.svh``
     - return of deferred fronts whose class or peer is limited, and list
       drains after per-peer mode is left
   * - ``dv/tb/tl_tb_tests_defer_limits.svh``
     - a stalled port's list with a class capped at zero, a peer at rate 0
       for good, and lists that one ID keeps busy when per-peer mode is left
   * - ``dv/tb/tl_tb_tests_slow_port.svh``
     - port isolation with B held for good at a PORT_WAIT above its reset
       value
   * - ``dv/tb/tl_lane_switch.sv``
     - the switch stage in each direction of the lanes, ahead of the error
       injection: sets ``ce`` on requests to chosen peers, can send every
       request to the far endpoint's node, and mends the flit CRC
   * - ``dv/tb/tl_tb_peer_pkg.sv``
     - per-peer reference model: AIMD rate of each peer in epochs from the
       marks seen on the responses, and the bytes a peer may take
   * - ``dv/tb/tl_tb_tests_peer.svh``
     - per-peer rates and shares with two and with 64 peers, one congested
       peer, link down and a width change with peers limited
   * - ``dv/tb/tl_tb_tests_peer_order.svh``
     - per-ID order across peers, mode changes, strict priority with a
       deferred low class, moved and port-list fronts, a capped front and a
       peer list shared by two ports

The lanes accept 125 beats in every 144 cycles at x4, half of that at x2 and a
quarter at x1. The one-way delay is 135 cycles by default, so the round trip
is the 270 cycles (600 ns) of the specification. Each direction applies a
width change from its sender's ``pcs_width_req_o`` at its next flit boundary
and reports it on that sender's ``pcs_width_i``. A retrain request keeps link up and loses
every beat on both directions for 300 cycles.

The memory model performs a write when it picks the write's B response, and
returns the beats of one read burst without interleaving. Responses of
different IDs come back in random order after a latency of 20 to 28 cycles,
and the ready signals stall 10% of the cycles by default. A transaction that
touches an error window gets that window's response and does not change the
memory.

Reference model
---------------

The reference model keeps an expected image of each memory and a queue of
outstanding requests per port, ID and direction. When a request is submitted
it predicts the response code of every R beat and of the B response, the read
data, and the memory contents after the write or atomic. The predictions
follow the interface specification:

* a local error (FIXED burst over one beat, INCR across 4 KiB, address outside
  the aperture, illegal atomic) gives SLVERR or DECERR, zero read data and no
  memory access;
* every piece of at most 256 bytes is performed on its own, so an R beat
  carries the code of its own piece and a B response the worst code of the
  burst;
* an atomic returns the original operand and leaves the result of its AXI5
  operation in memory, for every operation and both endiannesses.

A response must belong to the oldest outstanding request of its port, ID and
direction, and the R beat of an atomic takes its place among the reads of its
ID in acceptance order. A response out of per-ID order, a second response, or
a response with nothing outstanding is therefore an error. At the end of a test every
request must have had exactly one response and every byte that the model
knows must match the memory model.

Where the specification leaves an order free, the generators avoid the race or
the test accepts exactly the allowed outcomes. The random generators never
issue a request that touches a 64-byte line with another request outstanding,
so the result of every request is defined. The AtomicCompare race test
accepts the two orders listed in the specification and nothing else. After a
link down or a reset, a request that was outstanding may complete with SLVERR,
and a write that fails this way leaves its bytes unknown until they are
written again.

Per-class service
~~~~~~~~~~~~~~~~~

The scheduler tests use a second model, ``tl_service_model``, which is written
from the scheduler chapter and predicts how the link is split among the
classes over a long window. It takes the mode, quanta, groups, min and max
rates, congestion rates, watchdog threshold, link width, which classes are
backlogged and the mean cost of their requests. It then shares out a total of
memory bytes per cycle. A class whose weighted share is above its cap is held
at the cap, a class whose weighted share is below its min rate is raised to
it, and the other classes split the rest by quantum. In strict priority the
groups take what is left in turn from the lowest number, and a class of a
group that is never reached gets one request per watchdog threshold. For
FIFO mode the model predicts the order of grants instead, which is the order
of enqueue when every head waits for the same resource. A cap or min rate is
the bucket fill at the current width, for example 1/4 at x4 is
256 x 14222 / 1024 / 256 = 13.887 bytes per cycle.

The total depends on the message sizes and on which direction of the link
carries the data, so the tests measure it and hand it to the model. The model
also estimates it from the flit format (a header slot and four data slots per
line, 14 payload slots per flit), and the tests print that estimate next to
the measurement. For 256-byte messages at x4 it is 45.75 bytes per cycle.

Each class has its own port (class mod 4), its own ID (the class number) and
its own 1 MiB of the peer memory, so the peer's master port tells the classes
apart by address. Every test compares two rates per class with the model: the
bytes that the peer memory accepts on AR and AW, and the growth of
GRANT_BYTES. After the traffic drains, GRANTS and GRANT_BYTES must equal the
number and cost of the requests submitted for each class.

The model holds only while every class really is backlogged at the
scheduler, and getting there took some care. The generator keeps a number of
requests of each class between its AXI handshake and the wire (6 plus 56
times the class's weight share) and up to four more in the master model. We
bound what waits rather than what is outstanding for two reasons. With a
fixed outstanding limit, the shares follow the limits whenever the bottleneck
lies past the scheduler, as it does for reads. And many waiting writes use up
the request queue's write blocks, so a blocked AW holds the other class of
its port. With reads and writes together each kind is bounded on its own,
counted to the peer memory. Every window prints the cycles in which a class
had nothing waiting. The read tests also set PORT_CAP to 256 (the whole
shared buffer) on every port,
because with a quarter of the response buffer per port the port of class 0
(42% of the reads) runs out of room first, and then the port caps rather than
the scheduler set the shares.

Checks on the wire
------------------

The flit monitor checks every flit that an endpoint sends: the CRC against
its own zlib-compatible table, bytes 240 to 251 zero, ``sof`` on the first beat
only, new data flits numbered one after another, and every replayed flit equal
in slots 1 to 14 to the flit first sent with that sequence number. On the
receiving side it tracks the sequence number that the receiver can have
accepted, and an ack that runs ahead of it is an error, which catches a flit
taken twice or skipped. The message stream of new data flits is decoded, so an
unknown opcode is an error, and the write-data slots and the requests per
class are counted.

Beats are counted at the ``pcs_tx`` handshake, and a ``sof`` must come on
every fourth beat, across flushes as well. A PCS link down and the sender's
own reset end the flit in progress, and the next beat must then carry
``sof``. A flit that ends with a wrong CRC while a
link down is being handled is taken as the padded end of a flushed flit and
is not decoded. Every link down and reset test therefore checks that the
stream stays flit-aligned.

The monitor also counts what the link counters of the register map count:
bad flits at each receiver (a CRC error, or a break in the beats, which the
lanes cause when a retrain loses beats), headers sent and received intact with
the NAK bit, rewinds (a replayed flit that does not follow the previous data
flit), the cost of each request per class and the congestion marks and poison
of each response.

Credits are checked from the same decoding. Each endpoint advertises a free
space sample in its init flits and cumulative returns in every header. When a
message header leaves an endpoint, the credits it has used since its own
handshake started (one header per message, one data credit per 64-byte line of
a write or atomic, one response header per response) must not exceed the
peer's sample plus the peer's latest returns, and the difference must not
exceed the peer's buffer size (256 headers and 256 lines in the request VC,
256 response headers). So a credit used twice or returned twice is caught.

A sender's credits are defined only within its own session, so the check
follows the sessions of each pair. A session of an endpoint starts with its
first seen-clear init flit. Its first data or control flit after that, which
it can only send once active, pairs it with the peer's session of that
moment. When the peer restarts, for example after its own reset, the sender
stays in the finished session until its link goes down and it sends its own
seen-clear init. Its messages in between are still decoded but not checked
against the peer's new sample and returns. The ack check on the wire skips the
same span.

The master port checks include read data interleaving, IDs outside the read
and write ranges, an ID reused while outstanding by a read or atomic, more
than 64 outstanding transactions, a burst crossing 4 KiB and write strobes
outside the active lanes. Every output must be idle while its endpoint is in
reset. A test ends as a failure when no response arrives for 30,000 cycles
while requests are outstanding, or when it reaches its cycle limit.

Tests
-----

No test assumes how long a handshake takes. A test that needs traffic on the
link first reads ``LINK_STATUS.STATE`` of both endpoints over APB until each
shows active (3) or retrain (4), and counts its own cycles from there. The
handshake takes about ``QUIET_TIME`` plus a round trip, so any legal quiet
time works. Three plusargs change the link and its setup:

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Effect
   * - ``+QUIET=N``
     - after every reset the endpoint's link is disabled, ``QUIET_TIME`` is
       set to N and read back, and the link is enabled again, so every
       handshake runs with N
   * - ``+RESET_AFTER=N``
     - ``reset_0`` and ``reset_1`` reset their endpoint N cycles after the link
       is active (4,000 by default)
   * - ``+LANE_DELAY=N``
     - both lane directions delay every beat by N cycles instead of 135, for
       the whole test

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``basic_rw``
     - one write and one read of 64 and 256 bytes on every port of both
       endpoints
   * - ``basic_rw_xstart``
     - ``basic_rw`` started from unknown register values rather than random
       ones, so logic that needs a value before its reset shows up
   * - ``random`` (four seeds)
     - random reads, writes and atomics on all eight ports, every burst type,
       narrow sizes, sparse strobes, random BREADY and RREADY
   * - ``random_errors`` (three seeds)
     - random traffic with local errors of every kind and 256-byte memory
       error windows (SLVERR and DECERR) spread over every port's region, so
       error responses meet good ones on the same IDs
   * - ``bursts``
     - INCR of every size with lengths up to 256 beats and unaligned starts,
       WRAP of 2, 4, 8 and 16 beats, single-beat FIXED
   * - ``local_errors``
     - FIXED over one beat, 4 KiB crossing, reserved burst type, size over 64
       bytes, WRAP of a bad length or address, and malformed atomics (two
       beats, wrong burst, undefined ``AWATOP``, unaligned), between good
       requests of the same ID, so the per-ID order of local errors is checked
   * - ``local_errors_same_cycle``
     - a FIXED write and a FIXED read of four beats, both refused, accepted
       in the same cycle on each port and 1 to 7 cycles apart on port 0.
       LOCAL_ERRORS of the port must rise by 2 each time and the other ports'
       counts must not move
   * - ``csr_access``
     - register reset values, a write with half of its strobes, PSLVERR for an
       unmapped address and a write to a read-only register, then traffic
       with the changed quanta
   * - ``port_cap_floor``
     - PORT_CAP of port 0 written as 1 (as 0 in ``port_cap_floor_zero``) must
       read back 4. With the watchdog threshold at 256 cycles and the peer
       memory at 1,000, every port then sends 64 reads of 256 bytes, four per
       ID, each port in a class of its own. Every read must complete, port 0's
       class must expire at least once, and PORT_CAP must still read 4
   * - ``aperture``
     - DECERR for addresses outside a programmed aperture, mixed with good
       requests of the same ID
   * - ``atomics``
     - AtomicStore and AtomicLoad with all eight operations and both
       endiannesses, AtomicSwap and AtomicCompare of every legal size, compares
       that match and that do not
   * - ``atomic_race`` (two seeds)
     - AtomicCompare racing a write to the same bytes from another port
   * - ``atomic_read_order`` (two seeds)
     - an AtomicLoad held behind a write of its ID whose B the far memory
       holds, then a read of that ID, once with the atomic performed and once
       refused as misaligned. The R beats of the ID must come back atomic
       first with its code and data, and the read may reach the far memory
       only after the atomic's B and R have been delivered
   * - ``atomic_compare_upper``
     - AtomicCompare of 2 to 32 bytes at the upper and the lower half of its
       window, matching and not. At the far AXI5 master AWBURST must be WRAP
       for the upper half and INCR otherwise, AWADDR, AWSIZE and AWLEN as
       issued and WSTRB exactly the window. The addressed half must hold the
       swap value after a match and be unchanged otherwise, and R must carry
       its original value
   * - ``memory_errors``
     - SLVERR and DECERR from memory for whole bursts, one piece of a burst,
       narrow reads and atomics
   * - ``link_errors`` (three seeds)
     - one flit in 25 corrupted and one in 40 dropped, with random traffic
   * - ``seq_wrap``
     - more than 3,000 new data flits per direction with occasional errors,
       so the sequence number wraps many times
   * - ``burst_corruption``
     - every flit of one direction corrupted for 20,000 cycles, starting
       1,000 cycles after activation, a retrain must be requested and all
       traffic must complete. Requests may fail from the start of the burst
       until 64 cycles after both sides are active again
   * - ``burst_corruption_quiet``
     - ``burst_corruption`` with a quiet time of 4,096 cycles
   * - ``link_bringup``
     - one init flit in three corrupted and one in four dropped until the
       link has come up
   * - ``link_down`` (two seeds)
     - link down for 500 and 50 cycles in mid-traffic
   * - ``reset_0``, ``reset_1`` (two seeds each)
     - each endpoint reset alone in mid-traffic, with a request on every port
       presented in the first cycle after the reset ends
   * - ``link_down_quiet`` (two seeds)
     - ``link_down`` with a quiet time of 4,096 cycles
   * - ``reset_0_quiet``, ``reset_1_quiet`` (two seeds each)
     - the reset tests with a quiet time of 4,096 cycles and the reset 700
       cycles after activation, while the peer still works through the
       backlog. The peer goes on sending messages of its old session for
       about 150 cycles after the reset side's first seen-clear init
   * - ``rready_low``
     - RREADY held low on one port of each endpoint while the other ports
       finish their traffic
   * - ``copy_engine``
     - a port that accepts read data only while it has few writes outstanding
       and writes back what it read
   * - ``isolation_r_stall``
     - port 0 of endpoint 0 holds R low while its master issues reads of 64
       bytes to 1 KiB on all IDs until ARREADY stays low for 2,048 cycles,
       and ports 1 to 3 keep 24 reads and writes of 256 bytes outstanding in
       the same classes. Their bytes per cycle over 20,000 cycles, taken
       3,000 cycles after port 0's read list shows busy in DEFER_STATUS, must
       be at least 90% of the same window with port 0 idle. After R is
       released with 64 more reads issued, the list must be empty within 4n
       cycles plus one latency of the measured traffic per PORT_CAP of lines
       still needed, n counted by DEFERRALS
   * - ``isolation_b_stall``
     - the same with B held low and writes issued until AWREADY stays low.
       Port 0 also sends 32 reads of 256 bytes, which must be answered while
       B is still held, and the tracker time counts one latency per
       WRITE_TAGS cap of pieces
   * - ``isolation_copy_engine``
     - at the reset caps, which are read back first, port 0 reads 96 bursts
       of 1 KiB back to back and writes each one elsewhere once it has
       arrived, taking R only while every write it has made has been accepted
       on AW
   * - ``isolation_two_stalled``
     - port 0 holds R and port 1 holds B, both with the ingress stopped and
       their lists busy, while ports 2 and 3 each complete 400 reads and
       writes of 256 bytes in the same classes. WD_EXPIRIES must not rise
       before both lists are busy, and both lists must empty after the
       release
   * - ``isolation_link_down``
     - port 0 holds R until its read list is busy, with ports 1 to 3
       running, and the link goes down for 500 cycles. The list must still
       be busy once the link is back, and empty after R is released. Then
       every port takes a 4 KiB burst of each direction within 32 cycles
       with PORT_HDR_CAP and PORT_LIMIT.BLOCKS at 16, and a second burst on
       the same ID behind each completes with PORT_CAP at 4 and
       PORT_LIMIT.WRITE_TAGS at 1, which holds only with every count of
       the port back at zero
   * - ``width_change``
     - x4 to x2 by register write under full traffic, lane rate checked after
       the change
   * - ``write_fraction``
     - 256-byte writes backlogged in all classes at x4
   * - ``write_fraction_quiet``
     - ``write_fraction`` with a quiet time of 4,096 cycles
   * - ``drr_shares``
     - weights 8:4:2:1:1:1:1:1 for 100,000 cycles
   * - ``watchdog_bound``
     - strict priority with class 0 saturating the link, waits of classes 4
       and 7, which only their watchdogs serve
   * - ``reads_in_flight``
     - 384 reads of 64 bytes and then 384 of 256 bytes on every port and ID
       against a 4,000-cycle memory, with the reset PORT_CAP. The peak on the
       link must be 256 for 64-byte reads, where the read tags are the limit,
       and 128 for 256-byte reads. The 128 are the oldest read of each ID of
       each port, which streams into the port's 64-line streaming buffer (64
       reads in all), and 64 reads that take the 256 lines of the 16 KiB
       shared buffer, which the reset caps of 64 lines per port fill together
   * - ``atomic_b_errors``
     - AtomicLoad, AtomicSwap, AtomicCompare and AtomicStore, each with OKAY,
       SLVERR or DECERR on R and on B alone (nine pairs), and a write with SLVERR
       on B alone. Both responses must carry the worse code, and TGT_POISON
       must count each errored transaction once
   * - ``intr_sources``
     - LINK_UP at bring-up, POISON from a memory error, NODE_ERROR from a read
       for node 1, WATCHDOG at a threshold of 32 cycles, RETRAIN from one NAK
       with ``RETRAIN_COUNT`` at 1. For each source ``irq_o`` is checked with
       its enable off and on, after a write of zero and after write one to
       clear. Then POISON events are timed against a clear, so that the event
       lands before, in and after the cycle of the clear
   * - ``intr_link_down``
     - LINK_DOWN and LINK_UP after a link down in mid-traffic and after a
       reset of the peer, and ``LINK_DOWNS`` on both sides
   * - ``counters_random`` (two seeds)
     - 25,000 cycles of random traffic with local errors, node errors, memory
       error windows, corrupted and dropped flits and low marking thresholds,
       then every per-class, target and link counter against the flit
       monitor, the memory models and the generators. The variant
       ``counters_handshake_nak`` first forces a NAK that endpoint 0 sends in
       an init flit during the handshake, which endpoint 1 counts in
       NAKS_RECEIVED
   * - ``blocked_read``
     - ports 1 to 3 hold R low with their streaming buffers and the shared
       response buffer full. On port 0 a second read of one ID is not sent
       until the oldest has retired, and with port 0's R held it is sent only
       when port 1 frees shared lines
   * - ``congestion``
     - 256-byte writes of class 2 with congestion control on (shift 1, window
       256, period 1,024, step 32, min rate 64), peer memory slowed to 1,500
       cycles for 12,000 cycles. CC_CLASS_RATE is read every few cycles, and
       every change must be one decrease or one step up. The rate must fall to
       a quarter or less and recover to full rate one step per period. The
       class's bytes in each 2,048-cycle window must stay within its rate, and
       the first window after the stall must carry at most half of the bytes
       of the window before it and of the last one
   * - ``congestion_off``
     - the same traffic with congestion control off. The rate must never
       change, marks must be sent, and the class's bytes after the stall must
       be at least 70% of those later on
   * - ``width_steps``
     - x4 to x2 to x1 by register write, every port of both endpoints at 48
       outstanding requests in all classes, lane rate measured at each width
   * - ``width_x1_bringup``
     - endpoint 0 advertises x1 as ``MAX_WIDTH`` from reset, so both
       directions come up at x1
   * - ``sched_drr_reads``
     - 256-byte reads in every class at quanta 32:16:8:4:4:4:4:4 lines
       (weights 8:4:2:1:1:1:1:1) for 100,000 cycles
   * - ``sched_drr_writes``
     - the same with 256-byte writes
   * - ``sched_drr_mixed``
     - reads and writes of 64 and 256 bytes at quanta 8:4:2:1:1:1:1:1 lines,
       so the weight-1 classes wait out rounds for a 256-byte head
   * - ``sched_strict``
     - strict priority, classes 1, 2 and 5 in group 2 at 4:2:1 keep the link
       busy, and classes 0, 3, 4, 6 and 7 in groups 3 to 7 get only watchdog
       grants at a threshold of 2,000 cycles. Each of those has as many
       grants as watchdog expiries, 47 to 50 in 100,000 cycles
   * - ``sched_fifo``
     - FIFO mode, 1,600 reads of 64 bytes of random classes on one port
       against a 1,000-cycle memory, with uneven quanta, a cap and a min rate
       that FIFO ignores. The peer memory must see the reads in AR order,
       and at least 512 must have waited at once
   * - ``sched_rates``
     - class 0 capped at 1/8 with the largest quantum, class 7 with a min
       rate of 1/4, at x4, x2 and x1 in turn
   * - ``sched_cc``
     - the peer's target marks every response (TGT_CONG = 0), so every
       class's congestion rate falls to a floor of 1/4 and limits class 0,
       at quanta 255:4:2:1:1:1:1:1 lines. CC_CLASS_RATE is read before and
       after the window
   * - ``sched_watchdog_pair``
     - strict priority with class 0 filling the link. Six times the
       threshold drops from 65,535 to 2,000 below the counts of classes 5 and
       6, which sit in groups 2 and 4, swapped each time. The class of the
       lower group must reach the peer first and each must expire once. Then
       40,000 cycles of waits at a threshold of 2,000
   * - ``sched_quantum_change``
     - writes of 64 and 256 bytes at 8:4:2:1:1:1:1:1, then the quanta
       reversed while every class is backlogged, 50,000 cycles each
   * - ``class_map``
     - CLASS_MAP0 and CLASS_MAP1 programmed with a table that differs from
       the reset one and between QoS q and q + 8. Each of the 16 QoS values
       sends a read and a write, and only its mapped class may count them on
       the wire. Then a read on an ID with a read outstanding keeps the older
       read's class, a write on that ID takes its own, and once the ID has
       drained a read takes its own class again. GRANTS must match
   * - ``node_map``
     - NODE_ID 0x11a and 0x2a5, NODE_FIELD of endpoint 0 at bit 30. Both
       sides must show the other in LINK_STATUS.PEER_NODE, and requests for
       the peer's node are performed. Reads and writes for node 0, and for
       the peer's node at the old field position, get DECERR without a memory
       access and are counted in TGT_NODE_ERRORS
   * - ``prot``
     - a write, a read and an AtomicSwap with each AxPROT value on every
       port of both endpoints. Every AW and AR at the peer's memory must carry
       the AxPROT of its request
   * - ``rq_reserve``
     - every port cap is raised to the queue's size, so only the class
       reservations limit. RQ_MIN of class 1 at 12 blocks and 12 write
       headers, then 288 writes
       of 256 bytes in class 0 on ports 0 to 2 while the peer's memory holds
       every B. Once class 0 fills the queue and has writes refused, it must
       hold exactly its 4 blocks and the 88 shared ones at the requester, and
       no more of its writes may be accepted until the B are released. 12
       writes of class 1 on port 3 must all be accepted, and a thirteenth
       only after the release
   * - ``rq_headers``
     - 896 reads of 64 bytes in all classes against an 8,000-cycle peer
       memory, with no headers kept for writes and every port cap raised to
       the queue's size. After the 256 reads that the
       tracker holds, exactly 512 must be accepted and held, one for each
       header of the queue
   * - ``writes_in_flight``
     - 192 writes of 64 bytes on every port and ID against a 4,000-cycle
       peer memory. At least 128 writes on the link at once, and the peer's
       memory master must reach 64 open transactions
   * - ``watchdog_cap``
     - DRR with every class backlogged and class 3 capped at MAX_RATE 1
       (1/1024 of the link), threshold 2,000. Class 3 must be served by its
       watchdog, with no wait over 2,064 cycles and WD_EXPIRIES above zero
   * - ``csr_reset``
     - every register of both endpoints read against its reset value before
       the link comes up, with counters at zero, WD_EXPIRED clear and every
       CC_CLASS_RATE at full rate. Then a write to each read-only register
       and a read of an unaligned address must end with PSLVERR
   * - ``retrain_count`` (three seeds)
     - one corrupted flit with RETRAIN_COUNT at 2 gives one NAK and no
       retrain, the same with RETRAIN_COUNT at 1 gives a retrain, and 600
       cycles of corrupted flits at 2 give a retrain. Every write must
       complete, and RETRAINS must match the requests seen at the PCS port
   * - ``rq_accept_writes``
     - endpoint 0 keeps its link disabled, so nothing is granted, every
       RQ_MIN is 16 headers, 4 blocks and 4 write headers, and every port cap
       is raised to the queue's size. Class 0 sends 120
       writes of 256 bytes on ports 0 to 2, and exactly 100 must be accepted
       (its own 4 blocks and the 96 shared ones). On port 3 a class 1 write
       of 768 bytes must then be accepted from the class's own blocks and the
       512-byte write behind it must not, while eight class 2 reads of 1 KiB
       are all accepted. The counts come from a model of the reservation
       rule applied to whole bursts at the handshake. Once the link is
       enabled every burst must be accepted and completed
   * - ``rq_accept_reads``
     - the same set-up with reads. Class 2 sends 420 reads of 64 bytes on
       ports 0 to 2, and exactly 368 must be accepted (its own 16 headers and
       the 352 shared ones). On port 3, class 3 then gets a 1 KiB read (four
       pieces) and eleven 64-byte reads from its own 16 headers, the 512-byte
       read after them must wait, and two class 3 writes go in on the headers
       kept for writes
   * - ``rq_min_clamp``
     - RQ_MIN0 is written 0x00464010 (100 blocks) and must read back
       0x00454010, so 16 blocks stay shared. A class 1 write of five pieces
       on port 1 and a class 2 write on port 2 must be accepted within 2,000
       cycles and complete
   * - ``retrain_spacing`` (two seeds)
     - RETRAIN_COUNT at 2 and a quiet time of 16,384 cycles. Four rounds,
       with the two endpoints sending in turn, corrupt one flit at a time
       with the quiet time and eight replay timeouts of quiet before each
       (the count starts again after the quiet time): a control flit with
       nothing outstanding, the first data flit after the quiet, a control
       flit while reads wait at the peer's memory, and a data flit in the
       middle of steady writes. Each control flit must give exactly one NAK,
       each data flit a NAK or a timeout, and no endpoint may ask for a
       retrain. Note that the peer's NAK episode is still open from the
       control flit, so the first data flit is recovered by a timeout, and
       with the earlier NAK that reaches a count of 2 unless the quiet has
       restarted the count. Then every flit of endpoint 0 is corrupted until
       it asks for a retrain, at RETRAIN_COUNT 2 and 3. The request must come
       with the NAK or timeout that reaches the count (within 16 cycles, with
       TIMEOUTS polled over APB), and the writes and then random traffic on
       both endpoints must complete
   * - ``isolation_modes_drr``, ``_strict``, ``_fifo``, ``_cc``
     - port 0 holds R low and then B low while its master keeps a request
       waiting, and ports 1 to 3 send 256-byte reads and writes of every
       class, in DRR, strict priority, FIFO and DRR with per-class congestion
       control. In each 15,000-cycle window the other ports must move at
       least 90% of the bytes per cycle they move with port 0 idle in the
       same run, every class of theirs must be served, and port 0 must hold
       more than its 32 response homes or write tags
   * - ``isolation_watchdog``
     - the same with a watchdog threshold of 256 and port 0 stalled on R with
       class 2 alone. Once the stalled head has been deferred, class 2 of the
       other ports keeps 90% of its bytes, and no class of the other ports
       waits past 320 cycles between being backlogged and its next request
       on the wire
   * - ``drr_shares_one_port``
     - 256-byte reads of every class from port 0 alone at the reset caps,
       weights 8:4:2:1:1:1:1:1, 100,000 cycles. Each class within 3% of its
       weight share at the peer memory and in GRANT_BYTES
   * - ``isolation_deferred_wait``
     - FIFO mode, class 0 keeps port 0 at its PORT_CAP with 64-byte reads on
       ID 6, and a 256-byte read of class 3 waits behind an older read of ID
       5. It must be deferred at most PORT_WAIT plus 64 cycles after it is
       accepted, but not before PORT_WAIT cycles have passed since the read
       that filled the cap was accepted. The held class 0 heads count
       towards PORT_WAIT as well, so class 0 can be deferred first and the
       large read then follows it onto the busy list at once. It must be
       granted within 4 cycles plus 64 of slack after port 0 has freed four
       shared lines. DEFERRALS of class 3 must read 1 and DEFER_STATUS 0 at
       the end
   * - ``single_port_figures``
     - from port 0 alone: 384 reads of 64 bytes against a 4,000-cycle
       memory, then backlogged 256-byte reads and writes, first at the reset
       caps and then with the caps raised. With raised caps 256 reads must be
       in flight and at least 75% of the flit rate must carry write data.
       The reset-cap figures are printed only
   * - ``review_held_at_shared_full``
     - DRR at the reset caps. Ports 1 to 3 keep 48 reads of 256 bytes in
       every class outstanding, so the shared buffer is full with port 0 at
       its cap, and port 0 holds R low while it reads in every class. No
       class may send nothing for more than PORT_WAIT plus 128 cycles, and
       one class (the held head's) must send nothing for at least PORT_WAIT
       less 52 cycles. The 52 cycles are the most that the class's last
       write before the hold can queue between grant and wire: nine writes
       of 17 slots in the tracker's message FIFO and the packer's queues and
       24 slots in the slot buffer and beat queue, 13 flits in all. Port 0's
       list must not turn busy before PORT_WAIT, DEFERRALS must rise and
       WD_EXPIRIES must not. Then the same with writes and B held,
       where the four ports use all 128 write tags
   * - ``review_bursty_r``
     - port 0 reads 256 bytes of class 3 with R low for 1,000 cycles and
       high for 30, while ports 1 to 3 send 256-byte reads and writes of
       every class. A class 3 read must be deferred within two such periods,
       and each of ports 1 to 3 must move within 10% of its bytes per cycle
       with port 0 idle over 15,000 cycles
   * - ``review_strict_busy_port``
     - port 0 never stalls R. Class 0 keeps it at its PORT_CAP with 64-byte
       reads on IDs 0 to 14, and class 3 sends 256-byte reads on ID 15. In strict
       priority, class 0 must keep 97% of its bytes per cycle without class
       3 and never expire. With ``+REVIEW_DRR`` and quanta 255 and 1, class
       3's share of the bytes sent between its own grants must be within 3%
       of 1/256. DEFERRALS must stay zero and GRANTS and GRANT_BYTES must
       match the requests
   * - ``review_drain_wait``
     - DRR with WD_THRESHOLD 512, and 4,096 with ``+REVIEW_WD=4096``. Port 0
       holds R with 65 one-line reads of class 3 on ID 0 sent and two more
       deferred, then takes three R beats, which frees two shared lines. It
       then issues a one-line read of class 0 on ID 1, which streams, and a
       256-byte read of class 0 behind it. The two deferred reads must be sent
       within 256 cycles and the class 0 read deferred between PORT_WAIT and
       PORT_WAIT plus 128 cycles after it was accepted. Ports 1 to 3 must
       keep 90% of their read bytes per cycle meanwhile. Class 0 must expire
       at 512 and nothing at 4,096, and DEFERRALS must end at 2 and 1
   * - ``review_cap_lowered``
     - ports 0 and 3 have twice the reset WRITE_TAGS and PORT_CAP and keep
       every tag or shared line busy, and ports 1 and 2 hold B with their
       lists busy. Port 1 takes one burst at a time until its list returns a
       request, and its WRITE_TAGS is then lowered to 8. Port 2 is released
       and its list must empty and 32 more bursts complete within 20,000
       cycles, and port 1 may send at most one request after the new cap is
       in force. Then the same with reads, R held and PORT_CAP lowered to 16
   * - ``review_capped_class_return``
     - class 7 with MAX_RATE 64 and port 0 holding R with its class 7 reads
       deferred until AR stays low. Over 30,000 cycles after R is released,
       GRANT_BYTES of class 7 must be within 0.2% of the bucket fill plus
       1,024 bytes (a full bucket at the start and a level down to -512 at
       the end), the reads that the port list returns past the cap being
       charged in full. Then the same under the congestion limit, with every
       response marked by the target and CC_STEP at STEP 0 and MIN_RATE 64
   * - ``review_all_lists_drain``
     - every port holds R and B with bursts of 64 bytes to 1 KiB until no
       address channel takes more, list p, d carrying class 2p + d alone.
       All eight lists must then be busy within WD_THRESHOLD plus PORT_WAIT
       (5,120 cycles at reset), because a held class short of deficit only
       ages its port once the watchdog has expired it.
       After all are released at once, each list must be empty within 16n
       cycles (n from DEFERRALS of its class) plus one latency of that kind
       with no port stalled per cap of units still needed
   * - ``review_port_wait_large``
     - FIFO mode, port 0 alone with R held. With PORT_WAIT 4,096 its held
       read must be deferred between 4,096 and 4,160 cycles after it was
       accepted. With ``+PORT_WAIT=65535`` the register must read back and
       nothing may be deferred in the first 4,160 cycles
   * - ``review_three_ports_64b``
     - ports 1 to 3 keep 160 reads of 64 bytes outstanding, and port 0
       holds R with the same traffic. Over 10,000 cycles they must keep 90%
       of their bytes per cycle without the stall at a memory latency of 24
       cycles and 70% at 100 cycles
   * - ``isolation_atomic_front``
     - port 0 holds R and B with WRITE_TAGS at 1, and an AtomicSwap of class
       5 is deferred behind as many writes as the port takes with B held.
       Port 0 then sends 256-byte reads of class 5 on its other 15 IDs under
       a MAX_RATE of 32, and B is released once 13 of them are on the wire,
       while the class is over its cap. The atomic must be on the wire
       within 64 cycles of the release, past the cap, with at least 13
       reads of port 0 before it, and must get its B with R still held. Ports 1
       and 2 hold B and R with their lists busy, and after their release
       each list must be empty within 4(n + 1) cycles (n from DEFERRALS of
       its class) plus one latency of that kind with no port stalled per cap
       of units still needed, while port 3 never waits more than 1,024
       cycles for a response. DEFERRALS of class 5 must rise by exactly 1.
       Note that the other 15 IDs hold at most 60 streaming lines, so at
       this ID width the returned atomic always finds its streaming line
   * - ``peer_rate_index`` (two seeds)
     - per-peer mode with peer 9 marked down to a MIN_RATE of 256 and STEP 0,
       then CC_PEER_INDEX written 24 times between peers 9 and 20 at random
       points of the sweep, each write followed at once by a read of
       CC_PEER_RATE. Every read with VALID set must show the indexed peer's
       rate, and VALID must be set within 67 cycles plus the register reads
   * - ``isolation_b_long_wait``
     - ports 1 to 3 keep six 256-byte reads and six writes waiting at their
       masters, every ID in one class and the classes stepping through all
       eight. Port 0 keeps six 64-byte reads of every class waiting, and
       after 18,000 cycles six writes as well with B held for good. With
       PORT_WAIT 4,096 (and 65,535 in ``isolation_b_long_wait_max``) ports 1
       to 3 must keep 90% of their bytes per cycle before the stall over
       20,000 cycles after port 0's write list is busy, every class of
       theirs must send, and port 0 must go on reading.
       ``isolation_b_long_wait_mixed`` (three seeds) gives ID k of ports 1
       to 3 the classes k and k + 4 and checks the bytes only, because each
       ID then stays in one of its two classes
   * - ``isolation_long_wait`` (two seeds)
     - far end at 10 to 60 cycles. Ports 1 to 3 keep six 256-byte bursts
       waiting at their masters, a read and a write in turn, reads on IDs 4
       and 6 in classes 0 and 2 and writes on IDs 1 and 3 in classes 1 and
       3. Port 0 keeps six single-beat reads of every class waiting on IDs 8
       to 15, and after 20,000 cycles of reference six single-beat writes as
       well with B held for good. Ports 1 to 3 must keep 90% of their bytes
       per cycle before the stall over 20,000 cycles from 3,000 cycles after
       port 0's write list is busy, and again over 20,000 cycles once B has
       been released, port 0's lists have emptied and its writes have
       completed, with every class of theirs sending and port 0 reading in
       both. Each window prints the mean pieces that each port holds
       accepted and not yet on the wire. It runs at PORT_WAIT 4,096
       (``tb_isolation_long_wait_one_class``) and 1,024
       (``tb_isolation_long_wait_one_class_reset``), and at 65,535 with every
       second burst of an ID asking for the class four above
       (``tb_isolation_long_wait_two_classes_max``, bytes only)
   * - ``isolation_shared_blocks`` (two seeds)
     - every register at its reset value and the far memory answering 10 to
       60 cycles after a request. Ports 1 to 3 keep six 256-byte bursts
       waiting at their masters, reads and writes in turn with the QoS
       stepping through 0 to 7, so reads stay in classes 0 and 2 (IDs 4 and
       6) and writes in classes 1 and 3 (IDs 1 and 3). Port 0 keeps six
       64-byte reads of every class waiting on IDs 8 to 15, and after a
       reference window of 15,000 cycles six 64-byte writes of every class
       as well, with B held for good. From 6,000 cycles into the stall ports
       1 to 3 must keep 90% of their bytes per cycle over 15,000 cycles and
       each of their classes must send. Port 0 must go on reading,
       DEFER_STATUS must read 0x002 and DEFERRALS must have risen by 32,
       the block cap of port 0
   * - ``isolation_shared_blocks_strict`` (two seeds)
     - the traffic of ``isolation_shared_blocks`` in strict priority with
       GROUP 0x33221100 and congestion control per class, with R of port 0
       held instead of B. Only the bytes and classes of ports 1 to 3 are
       checked, because port 0's low groups are then served by the watchdog
       alone and the port need not reach its caps
   * - ``isolation_shared_blocks`` with short lanes (two seeds)
     - ``isolation_shared_blocks`` with ``+LANE_DELAY=5``, registered as
       ``tb_isolation_shared_blocks_short_lanes``. A read of port 0 then
       comes back within a few tens of cycles, and its capped reads in
       flight turn over fast enough for its read rate to rise during the
       stall, which the 135-cycle lanes do not allow.
       The checks and the 90% floor are those of the 135-cycle run
   * - ``isolation_long_wait`` with short lanes (two seeds)
     - ``isolation_long_wait`` with ``+LANE_DELAY=5`` at PORT_WAIT 4,096
       (``tb_isolation_long_wait_one_class_short_lanes``) and 1,024
       (``tb_isolation_long_wait_one_class_reset_short_lanes``), with the
       checks and floors of the 135-cycle runs
   * - ``isolation_ordered_masters``
     - every register at its reset value but PORT_WAIT, far end at 10 to 60
       cycles. The masters of ports 1 to 3 each keep one ordered queue of
       256-byte bursts, a read and a write in turn, reads on IDs 4 and 6
       with QoS 0 and 2 and writes on IDs 1 and 3 with QoS 1 and 3. With
       ``+ORDERED_EITHER`` a master adds the next burst while either address
       channel has fewer than six waiting and fewer than 24 wait on both, so
       a stopped AW can grow past six while its reads go on. Without it the
       next burst waits until both channels have fewer than six. Port 0
       keeps six single-beat reads waiting on IDs 8 to 15, and from 18,000
       cycles into the traffic single-beat writes on IDs 0 to 7 as well, in
       turn with its reads, with B held. Ports 1 to 3 are measured
       from 3,000 to 18,000 cycles, over 20,000 cycles from 2,000 cycles after
       port 0's write list is busy, and, once B is taken again, port 0 reads
       alone and DEFER_STATUS reads 0, over four windows of 20,000 cycles.
       They must keep 90% of their bytes per cycle before the stall in the
       stall and 95% in every window after it. At PORT_WAIT 16 port 0's
       reads are deferred before the stall too, so its read list may stay
       busy after it. Every window after the reference also prints each of
       ports 1 to 3 as a share of its own rate before the stall. These
       shares are not checked, because the 90% and 95% apply to the three
       ports together. Registered with ``+ORDERED_EITHER`` at PORT_WAIT 16,
       1,024, 4,096 (two seeds) and 65,535, and with the QoS of ports 1 to 3
       stepping through 0 to 7 (``+B_STALL_TWO_QOS``) at 1,024 (four seeds),
       256, 4,096 (two seeds) and 65,535. With ``+ORDERED_QUANTA`` QUANTUM0
       is set to 0x05060707 and QUANTUM1 to 0x12061708 (quanta of 7, 7, 6,
       5, 8, 23, 6 and 18 for classes 0 to 7) and WD_THRESHOLD to 5,093 after
       link up. The registers are read back, and SCHED_STATUS.PENDING must
       clear before the traffic starts. This runs at the reset PORT_WAIT with
       one and with two QoS values per ID
       (``tb_isolation_ordered_masters_quanta`` and ``_quanta_two_qos``, two
       seeds each). The ``tb_isolation_ordered_masters_each_*`` runs use the
       other master at PORT_WAIT 16, 4,096 (two seeds) and 65,535 and with
       two QoS values at 1,024 (four seeds). With ``+ORDERED_SHARED_READS``
       port 0 uses only the classes of ports 1 to 3, reads with QoS 0 and 2
       on IDs 8 and 10 and writes with QoS 1 and 3 on IDs 1 and 3, so its
       held writes wait in the other ports' write classes. It runs at
       PORT_WAIT 4,096 with 5-cycle lanes
       (``tb_isolation_ordered_masters_shared_reads``) and with the default
       lanes (``tb_isolation_ordered_masters_shared_reads_long``), two seeds
       each
   * - ``isolation_ordered_masters`` without a stall
     - the traffic, settle time and reference window of
       ``isolation_ordered_masters`` with ``+ORDERED_NO_STALL``. Port 0 goes
       on reading alone, B is never held, and seven windows of 20,000 cycles
       follow the reference window, a few cycles apart for the status reads. In every window ports 1 to
       3 together must move 95% to 105% of their bytes per cycle in the
       reference window and port 0 90% to 110% of its own. The run is a
       control for the stall windows, because it shows how far the rates
       drift with the same traffic. Registered with ``+ORDERED_EITHER`` at
       the reset PORT_WAIT (``tb_isolation_ordered_masters_no_stall``, two
       seeds) and at 16 (``tb_isolation_ordered_masters_no_stall_wait16``)
   * - ``defer_return_class``
     - RATE3 at 0, WD_THRESHOLD 1,000 and PORT_WAIT 64. Port 0 keeps six
       256-byte reads queued, read n on ID and class n mod 8, 200 in all,
       with R held until its read list is busy and 500 cycles more. After
       the release the list must empty within 4(n + 1) cycles (n from
       DEFERRALS) plus one tracker turn per PORT_CAP of lines still needed,
       each turn the longest latency of 16 reads with no port stalled plus 4
       beats. Every read must be answered within 28,000 cycles, no class may
       wait past 1,064 cycles and WD_EXPIRIES[3] must rise. The same with
       MAX_RATE 1 (``+RETURN_MAX_RATE_ONE``) and with class 3 cut to rate 0
       by one marked response in per-class mode at SHIFT 0 and MIN_RATE 0
       (``+RETURN_CC``). They are registered as ``tb_defer_return_rate_zero``,
       ``tb_defer_return_max_rate_one`` and ``tb_defer_return_cc``, and fail
       on the check of WD_EXPIRIES (see the known issues)
   * - ``defer_return_peer``
     - per-peer mode at SHIFT 0 with STEP 0 and MIN_RATE 0, and peer 5 cut to
       rate 0 by one marked response. 49 class 2 reads to peer 5 must all be
       answered within 49 times 1,064 cycles, and the longest wait is printed
   * - ``defer_leave_peer``
     - port 2 keeps six 256-byte reads of ID 5 queued to peers 1 and 2 in
       turn, with PORT_CAP 256. Peer 1 is marked down to rate 128 with a
       peer list busy, and per-peer mode is then left for MODE 0
       (``tb_defer_leave_peer_off``), MODE 1 (``+LEAVE_CLASS``,
       ``tb_defer_leave_peer_class``) or FIFO with MODE 0 (``+LEAVE_FIFO``,
       ``tb_defer_leave_peer_fifo``) while port 2 keeps issuing. DEFER_STATUS must read 0 within 6n cycles plus one
       tracker turn (as in ``defer_return_class``) per 256 lines, n being
       the reads accepted and not on the wire at the change plus later
       deferrals, and every read must reach the far memory in ID order
   * - ``defer_capped_front``
     - RATE3 at 0, WD_THRESHOLD 1,000 and PORT_WAIT 64, with port 0's R held
       until its read list is busy and 500 cycles more, as in
       ``defer_return_class``. The list must empty within 4(n + 1) cycles
       plus one turn of the longest of 32 reference reads per 64 lines, all
       200 reads must be answered within 30,000 cycles, and four class 3
       reads sent after that must each be served by the class's watchdog
   * - ``defer_zero_peer``, ``defer_mode_left``
     - listed in the Tartu-LSL Specification, Per-peer congestion control,
       Tests
   * - ``peer_capped_port_list`` (four seeds)
     - per-peer mode with CC_CTRL.SHIFT 1, MIN_RATE 16, PEER_FIELD.SHIFT 4
       and PORT_CAP of port 3 at 8 lines. Port 3 keeps six 256-byte reads of
       class 1 queued, one in three on ID 1 to peer 30 (A, at most 16 of
       them open) and the others on IDs 2 to 5 to peer 31 (B). Port 0 reads
       from A and port 1 from B. A is then marked down to its floor and kept
       there. Over 12,000 cycles port 3's reads to B must move at least 90%
       of the bytes per cycle they moved in 10,000 cycles before the marks,
       DEFERRALS of class 1 must rise, ID 1's reads must be answered in
       order, and everything must drain once per-peer mode is left
   * - ``peer_stall_return_floor`` (PORT_WAIT 1,024 and 4,096)
     - per-peer mode with CC_CTRL.SHIFT 0, STEP 0 and MIN_RATE 0. Port 0
       keeps 64 reads of 256 bytes open to peer 9 with its R held until its
       read list is busy and 3,000 cycles more. Port 1 then reads peer 9 with
       every response marked for 4,000 cycles, and 2,000 cycles later the
       model must show rate 0 and port 0's read list must still be busy.
       Port 0's R is released, and peer 9's bytes over the next 3,000 cycles
       must stay within the model's bound. Everything must drain once
       per-peer mode is left
   * - ``space_min_full_blocks``
     - RQ_MIN0 is written 0x00464010, which asks for block minimums that add
       up to the 128 blocks. A class 1 write of five pieces on port 1 and a class 3
       write of 16 pieces on port 3 must be accepted within 2,000 cycles and
       complete. RQ_MIN0 is read back and printed, and ``rq_min_clamp``
       checks the value
   * - ``space_min_over_pool``
     - RQ_MIN0 and RQ_MIN1 at 300 headers and 60 blocks, then random traffic
       on every port. Every request must be answered and no assertion may fire
   * - ``space_min_own_first``
     - link disabled, class 0 holds 388 single reads after class 7 lent it
       its minimums and took them back, so the shared pool is over-held by
       20. Classes 3 and 7 must each take exactly their own 16 single reads
       within 400 cycles. With ``+OWN_WRITES``
       (``tb_space_min_own_first_writes``) class 0 holds 368 and RQ_MIN5 is
       raised to 40 headers, and class 5 must take exactly 44 single
       writes. The counts come from the reservation model of
       ``rq_accept_writes`` with a minimum per class
   * - ``space_min_lowered``
     - link disabled, class 0 holds its minimum and the shared pool, class 3
       its own 16 reads, and RQ_MIN3.HEADERS is lowered to 10. With
       ``+LOWER_BLOCKS`` (``tb_space_min_lowered_blocks``) the same with
       writes and BLOCKS lowered from 4 to 2. No assertion may fire, no burst may be accepted after the change, and
       everything completes once the link is enabled
   * - ``space_min_random`` (four seeds)
     - random traffic with atomics against a 400-cycle memory, while
       RQ_MIN of a random class is rewritten every 0 to 150 cycles with sums
       16 below the pools. Every request must be answered and no assertion
       may fire

Per-peer congestion control
---------------------------

The per-peer tests are listed with what each checks in the Tartu-LSL
Specification, Per-peer congestion control (Tests), and carry the prefix
``tb_`` in ``dv/tests.list``. They run in the two-instance bench with the
lanes' switch stage. For the tests with many peers the switch sends every
request to the far endpoint's node, so one target serves all 64 peers, and
the test sets PEER_FIELD.SHIFT and the node field so that the address picks
the peer. A marked peer is chosen through ``switch_ce_peers``, and the far
target's thresholds mark as well.

The per-peer model takes its marks from the response headers as the far
target sends them, seen by the switch on the return direction and delayed to
the cycle the tracker gets them. It checks each peer's rate read back through
CC_PEER_INDEX and CC_PEER_RATE, a few epochs after the read, and each peer's
bytes over a window against its fill, the 4,096-byte cap and four grants of
overshoot. The order tests check every request at the far memory, exactly
once and in the order of its port, ID and direction, and take their bounds
from the specification's formulas, which they print with their inputs.

``tb_peer_many_marked_split`` runs ``peer_many_marked`` with the marked
peers chosen by halves and then by parity. It shows that an ID whose peer
recovers is not held behind another ID of its port and direction that is
still marked.

Grant path unit test
--------------------

The grant rate cannot be seen at the ports of the block, so the unit test in
``dv/unit/grant_path`` runs the request queue, the scheduler, the watchdog,
the congestion controller and the tracker together, wired as in the block.
The nets between the queue, the scheduler and the tracker are declared and
connected only in ``grant_path_units.sv``. The testbench drives and checks
the outer ports of the five units alone, so a change of the grant stage is
rewired in that file and the checks stay as they are.

A driver plays the ingress ports, a packer model reads every write's line
back from the queue and returns its block, and a responder answers each
request message after 8 to 40 cycles, oldest due answer first, with a read's
line in the cycle after its header. The R and B ports are always ready. All
requests are of 64 bytes. The queue is filled with the link down and the
link is then brought up, and the window is the 1,000 cycles from the first
request message.

Every request is a burst of one piece, and the driver reserves it as the
ingress does. Each port shows a burst on its AR side, its AW side or both,
reports it to the queue from the next cycle and takes it on an open grant,
on a grant for that burst, or on a grant it kept because two taken bursts of
that side were still waiting. The two sides then take turns with their
pieces at the queue. The testbench fails a grant to a side with no burst on
offer and an open grant together with a grant, and the queue's own
assertions check that every piece goes in against a reservation of its
class. Because the preload fills the queue up to what its reservations
allow, the shared pools are at their caps when the window starts.

While the packer is always ready, a message leaves in exactly the cycles of
the grants, so every cycle of the window is compared with a model of the DRR
rules. A class with deficit for its head must be granted, a round end adds a
quantum to every class and grants in the same cycle, and two classes with
deficit alternate. In FIFO mode every cycle must carry a grant, and the grants must
follow the enqueue order. In every test each request must leave the tracker
exactly once, request messages must keep the enqueue order of their port, ID
and direction, and R lines and write completions must come back in that
order with the responder's data. With backpressure no cycle may leave the
packer ready with no message waiting, and the message queue must fill far
enough that the tracker takes a grant only when none is in flight. The
testbench binds ``tl_fit_check`` to its units, so ``FitMatchesHead_A`` runs in
every test.

.. list-table::
   :header-rows: 1

   * - Test
     - Traffic
     - Grants in the window (seed 1)
   * - ``gp_reads``
     - reads of class 0 at quantum 255 from four ports, 16 IDs each, two
       requests per ID in a row
     - 1,000 of 1,000 predicted (three round ends)
   * - ``gp_writes``
     - the same with writes
     - 1,000 of 1,000
   * - ``gp_alternate``
     - reads of class 0 and writes of class 1
     - 1,000 of 1,000, alternating
   * - ``gp_alternate_fifo``
     - the same in FIFO mode
     - 1,000 of 1,000, in enqueue order
   * - ``gp_reads_reset_quanta``
     - ``gp_reads`` at the reset quantum of 4
     - 1,000 of 1,000 (249 round ends)
   * - ``gp_writes_reset_quanta``
     - ``gp_writes`` at the reset quantum of 4
     - 1,000 of 1,000 (249 round ends)
   * - ``gp_backpressure`` (three seeds)
     - ``gp_alternate`` with the packer ready in 70% of the cycles
     - a message in every cycle with the packer ready
   * - ``gp_backpressure_one_id`` (two seeds)
     - reads and writes of port 0 and ID 0 with the same backpressure, so
       that grants of one port and ID follow each other
     - a message in every cycle with the packer ready
   * - ``gp_backpressure_reads`` (two seeds)
     - ``gp_reads_reset_quanta`` with the packer ready in 40% of the cycles
     - a message in every cycle with the packer ready
   * - ``gp_reads_one_id``
     - reads of port 0 and ID 0
     - 1,000 of 1,000
   * - ``gp_writes_one_id``
     - writes of port 0 and ID 0
     - 1,000 of 1,000
   * - ``gp_alternate_one_id``
     - reads and writes of port 0 and ID 0
     - fails, class 1 runs out of writes (below)
   * - ``gp_reads_one_port``
     - reads of port 0 on 16 IDs
     - 1,000 of 1,000

The rates come from ``make test``. The single-port tests also need the
tracker to return one R line and one B per cycle on one port, or the response
room or the write tags run out and the grants follow the returns. In the
window, port 0 hands out 940 R lines in ``gp_reads_one_id``, 950 in
``gp_reads_one_port`` and 944 write completions in ``gp_writes_one_id``. The
first responses come 8 to 40 cycles after the first request, which is why
these counts stay below the grants.

Each test prints how the bursts of the window were reserved. With four
ports and the shared pool full, ``gp_reads`` and ``gp_writes`` take every
burst on a grant for that burst (998 reads and 991 writes). Such grants come
one per cycle, and a port on them takes a burst every third cycle, so four
ports just keep one class backlogged. One port alone lets its backlog fall
from 368 to 335 until open grants fit, and from then on it holds one nearly
every cycle (959 reads taken on open grants in
``gp_reads_one_id``, 952 writes in ``gp_writes_one_id``).

``gp_alternate_one_id`` fails on this. In its window the AR side of port 0
holds an open grant in 780 cycles and the AW side in 163, because the class 0
reads keep the shared header pool so full that mostly one open grant fits,
and it goes to the AR side. The AW side takes 163 writes on open grants and 184
on grants for the burst, about one every three cycles, while DRR grants
class 1 every other cycle. Class 1 runs dry (its backlog falls to 2), port 0
hands out 570 R lines and 383 write completions, and the DRR check reports
class 0 granted twice in a row while class 1 still has deficit.

Features and their tests
------------------------

Every feature and figure that the block must have is listed below with the
top-level tests that would fail if it were broken. Checks that run in every
test (the reference model, the flit monitor and the idle outputs in reset)
are named as such. Where no top-level test can see a feature, the row says
so and names where it is checked instead.

.. list-table::
   :header-rows: 1

   * - Feature
     - Top-level tests
   * - both directions at once, requests performed at the peer's memory
     - ``basic_rw``, ``random``
   * - four AXI4 ports, 512-bit data, 48-bit addresses, every burst type,
       size and length
     - ``bursts``, ``random``
   * - bursts cut at 256-byte boundaries, each piece answered on its own
     - ``bursts``, ``memory_errors``, ``random_errors``
   * - class from AxQOS through CLASS_MAP0 and CLASS_MAP1, a busy ID keeping
       its class
     - ``class_map``
   * - destination node from the address, NODE_ID, NODE_FIELD, PEER_NODE,
       DECERR for another node
     - ``node_map``, ``intr_sources``, ``counters_random``
   * - aperture
     - ``aperture``
   * - local errors, in per-ID order, and counted per port
     - ``local_errors``, ``random_errors``, ``counters_random``,
       ``local_errors_same_cycle``
   * - AxPROT carried to the peer's memory
     - ``prot``
   * - request queue of 512 headers
     - ``rq_headers``
   * - request queue space reserved by count at the AW and AR handshake,
       other classes still accepted while one class is full
     - ``rq_accept_writes``, ``rq_accept_reads``
   * - per-class minimums, so that one class cannot fill the write blocks
     - ``rq_reserve``
   * - space reserved when a burst is accepted, and AWREADY low while its
       class cannot cover it
     - ``rq_reserve``, ``rq_headers``
   * - DRR over eight classes, charged in memory bytes, quanta in 64-byte
       units
     - ``drr_shares``, ``sched_drr_reads``, ``sched_drr_writes``,
       ``sched_drr_mixed``
   * - min rates and caps as fractions of the link, rescaled by the width
     - ``sched_rates``
   * - strict priority over DRR groups
     - ``sched_strict``, ``watchdog_bound``
   * - FIFO mode
     - ``sched_fifo``
   * - scheduler registers taken from the shadow copy at a round boundary
     - every ``sched_*`` test waits for SCHED_STATUS.PENDING to clear,
       ``sched_quantum_change``, ``drr_shares``. The cycle of the copy is
       checked by the scheduler unit test only
   * - one grant per cycle
     - none. The link carries less than one message per cycle, so the grant
       rate cannot be seen at the ports. Grant path unit tests (``gp_reads``,
       ``gp_writes``, ``gp_alternate``, ``gp_alternate_fifo``), scheduler and
       request queue unit tests
   * - watchdog, ahead of deficit and cap, counted and raising its interrupt
     - ``watchdog_bound``, ``watchdog_cap``, ``sched_strict``,
       ``sched_watchdog_pair``, ``intr_sources``
   * - congestion marks at the target, by queued lines or open transactions
     - ``congestion``, ``counters_random``, ``sched_cc``
   * - rate lowered by a shift and raised by a step, control on and off
     - ``congestion``, ``congestion_off``, ``sched_cc``
   * - 256 reads in flight, and the figure for 256-byte reads that the
       response buffers give
     - ``reads_in_flight``
   * - 128 writes in flight, 64 transactions on the memory master
     - ``writes_in_flight``
   * - exactly one response per request, in per-ID order
     - the reference model, in every test, and ``atomic_read_order`` for an
       atomic and a younger read of its ID
   * - the oldest read of an ID streams, others wait for shared response room
     - ``blocked_read``, ``rready_low``, ``copy_engine``
   * - PORT_CAP, each port's share of the response buffer, and its floor of
       four lines
     - ``blocked_read``, ``port_cap_floor``, ``port_cap_floor_zero``
   * - flit format, CRC-32, slots and sequence numbers
     - the flit monitor, in every test, and ``seq_wrap``
   * - separate credits per virtual channel, credits conserved
     - the flit monitor's credit check, in every test. The tracker unit test
       also checks in every cycle that the response header credits are
       neither lost nor returned beyond the headers taken, across link
       flushes
   * - go-back-N with ack and NAK, no flit taken twice or skipped
     - ``link_errors``, ``seq_wrap``, ``burst_corruption``,
       ``counters_random``
   * - retrain request after RETRAIN_COUNT NAKs and timeouts, and none for
       isolated errors far apart
     - ``intr_sources``, ``burst_corruption``, ``retrain_count``,
       ``retrain_spacing``
   * - the four atomics on the AXI5 master, AtomicCompare as WRAP at the
       upper half of its window
     - ``atomics``, ``atomic_race``, ``random``, ``atomic_compare_upper``
   * - poison on SLVERR and DECERR
     - ``memory_errors``, ``atomic_b_errors``, ``counters_random``
   * - APB4 register port, strobes and PSLVERR
     - ``csr_access``, ``csr_reset``
   * - initialization handshake with credits and width
     - ``link_bringup``, ``width_x1_bringup``, ``counters_handshake_nak``
   * - per-class, target and link counters
     - ``counters_random``, ``counters_handshake_nak``, the ``sched_*`` tests
   * - interrupts
     - ``intr_sources``, ``intr_link_down``
   * - widths x4, x2 and x1 and their lane rates
     - ``width_change``, ``width_steps``, ``width_x1_bringup``
   * - reset of each endpoint alone in mid-traffic, an access in the first
       cycle after it, no transfer taken in reset
     - ``reset_0``, ``reset_1`` and their quiet variants, the idle check on
       the outputs in every test, ``basic_rw_xstart``
   * - link down
     - ``link_down``, ``link_down_quiet``, ``intr_link_down``
   * - write-data fraction, DRR shares and watchdog bound
     - ``write_fraction``, ``drr_shares``, ``watchdog_bound``
   * - corner cases: x4 to x2 under full traffic, a quantum changed while
       its class is backlogged, two watchdogs firing in one cycle in strict
       priority, a non-oldest read held by a full response buffer, and
       AtomicCompare racing a write
     - ``width_change``, ``sched_quantum_change``, ``sched_watchdog_pair``,
       ``blocked_read``, ``atomic_race`` in that order
   * - every DRR deficit between zero and its quantum plus 256 bytes
     - none. The deficit cannot be seen at the ports, and the bound is
       checked by the scheduler's own assertion and its unit test
   * - flip-flops outside the SRAM macros
     - not a test, measured by ``make flops``

Measured targets
----------------

The target tests print one line each, which ``grep MEASURE`` collects from
the logs in ``build/dv``.

.. list-table::
   :header-rows: 1

   * - Test
     - Line
     - Target
   * - ``write_fraction``
     - ``MEASURE write_data_fraction F target 0.750 flits N``
     - F at least 0.75, over 10,000 cycles from 4,000 cycles after the
       first write data on the wire
   * - ``drr_shares``
     - ``MEASURE drr_share class C share S expected E deviation D%``
     - every D within 3% of E, over 100,000 cycles from 20,000 cycles after
       the weights are written
   * - ``watchdog_bound``
     - ``MEASURE watchdog_max_wait W bound B threshold T waits N``
     - W at most T + 64 with T = 2,000
   * - ``width_change``
     - ``MEASURE x2_beats_per_cycle R limit L``
     - R at most 125/288 per direction
   * - ``width_steps``, ``width_x1_bringup``
     - ``MEASURE x4_beats_per_cycle R limit L``, likewise ``x2``, ``x1`` and
       ``x1_bringup``
     - R at most L (125/144 at x4, half at x2, a quarter at x1) and at least
       0.9 L under full load
   * - ``congestion``
     - ``MEASURE cc_recovery class C rate R bytes B cycles N``
     - B at most R/1024 x 55.6 x N + 768 bytes
   * - ``sched_*``
     - ``MEASURE sched_rate W S class C R predicted P deviation D% (how)``
     - every D within 3%, except classes served only by the watchdog, for
       window W and source S (``memory`` or ``granted``)
   * - ``sched_rates``
     - ``MEASURE sched_cap W class 0 R cap L, class 7 R min L``
     - class 0 at most 3% over its cap, class 7 at most 3% under its min
   * - ``sched_watchdog_pair``
     - ``MEASURE sched_watchdog_pair_max_wait W bound B threshold T waits N``
     - W at most T + 64 with T = 2,000
   * - ``sched_fifo``
     - ``MEASURE sched_fifo reads N out of order M backlog peak B``
     - M = 0 and B at least 512
   * - ``writes_in_flight``
     - ``MEASURE writes_in_flight W target 128`` and
       ``MEASURE master_outstanding M target 64``
     - W at least 128, M equal to 64
   * - ``rq_headers``
     - ``MEASURE rq_headers_held H target 512``
     - H equal to 512
   * - ``reads_in_flight``
     - ``MEASURE reads_in_flight bytes B peak P target T``
     - P equal to T, which is 256 for B = 64 and 128 for B = 256
   * - ``rq_reserve``
     - ``MEASURE rq_class0_held H target 92``
     - H equal to 92
   * - ``watchdog_cap``
     - ``MEASURE watchdog_cap_max_wait W bound B threshold T waits N expiries E``
     - W at most T + 64 with T = 2,000
   * - ``peer_capped_port_list``
     - ``MEASURE peer_capped_port_list port 3 to B R bytes per cycle, P before, ratio Q floor 0.90``
     - Q at least 0.90

The write fraction counts the write-data slots of new data flits against all
flits sent, control and replayed flits included. The DRR shares are the bytes
of completed writes per class at the requester. The watchdog wait is the gap
between consecutive requests of class 4 or 7 seen on the wire, so it includes the
time from grant to wire, which makes the check stricter than the
specification's.

Results
~~~~~~~

These figures come from the top-level list with each test at its registered
seed and the reset quiet time. The ``write_fraction_quiet`` run gives the same
write-data fraction.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Target
   * - write-data fraction at x4
     - 0.824 over 2,170 flits
     - at least 0.75
   * - DRR shares, 8:4:2:1:1:1:1:1
     - class 0 0.4211 against 0.4211, class 1 0.2106, class 2 0.1053,
       classes 3 to 7 0.0526 or 0.0527 against 0.0526, every class within
       0.06%
     - within 3%
   * - longest wait of a starved class
     - 2,005 cycles over 60 waits
     - 2,064 cycles (threshold 2,000 plus 64)
   * - lane rate after the change to x2
     - 0.434 beats per cycle
     - at most 0.434
   * - lane rate at x4, x2 and x1 (``width_steps``)
     - 0.863, 0.434 and 0.217 beats per cycle
     - at most 0.868, 0.434 and 0.217
   * - lane rate at x1 from bring-up (``width_x1_bringup``)
     - 0.217 beats per cycle
     - at most 0.217
   * - class bytes while the rate recovers (``congestion``)
     - 8,448 bytes at rate 96 in the first window after the stall, 93,696
       before the stall and after recovery, every window within its rate. The rate fell in 7 steps to 64 and rose
       in 36 steps at least 1,023 cycles apart
     - within the rate of each window
   * - largest deviation from the service model, ``sched_drr_reads``,
       ``sched_drr_writes``, ``sched_drr_mixed``
     - 0.11%, 0.07% and 0.08%, with 45.8, 45.8 and 62.2 bytes per cycle in
       all
     - within 3%
   * - the same, ``sched_strict`` (group 2), ``sched_quantum_change`` (both
       windows), ``sched_rates`` (every width), ``sched_cc``
     - 0.02%, 0.17%, 0.18%, 0.05%
     - within 3%
   * - watchdog grants of the classes held back in ``sched_strict``
     - 50 grants and 50 expiries for each of the five classes
     - 47 to 50, grants equal to expiries
   * - capped class 0 and min-rate class 7 in ``sched_rates``
     - 6.938, 3.469 and 1.734 bytes per cycle against caps of 6.941, 3.469
       and 1.734, and 13.888, 6.938 and 3.469 against min rates of 13.887,
       6.941 and 3.469, at x4, x2 and x1
     - within 3%
   * - class 0 under the congestion floor in ``sched_cc``
     - 13.885 bytes per cycle against 13.887, the others within 0.05%
     - within 3%
   * - ``sched_watchdog_pair``
     - lower group first in all six events, each class expired once, longest
       wait 2,005 cycles over 40 waits
     - 2,064 cycles
   * - ``sched_fifo``
     - 1,600 reads, none out of order, up to 672 waiting
     - none out of order, at least 512 waiting
   * - writes in flight (``writes_in_flight``)
     - 128 on the link, 64 open on the peer's master
     - at least 128, and 64
   * - reads held by the request queue (``rq_headers``)
     - 512
     - 512
   * - reads in flight (``reads_in_flight``)
     - 256 of 64 bytes and 128 of 256 bytes
     - 256 of 64 bytes and 128 of 256 bytes
   * - writes of a full class held at the requester (``rq_reserve``)
     - 92
     - 92
   * - longest wait of the capped class (``watchdog_cap``)
     - 2,005 cycles over 20 waits, 24 expiries
     - 2,064 cycles

Cover points
------------

The tests are written so that each of the following happens at least once.
The testbench counts them and prints one ``COVER name count`` line per point
at the end of each test.

* every burst type, every size from 1 to 64 bytes and lengths of 1, 2, 4, 8,
  16, 64 and 256 beats;
* each atomic transaction, each AtomicLoad and AtomicStore operation in both
  endiannesses, AtomicCompare of 2 to 32 bytes;
* each local error kind, SLVERR and DECERR from memory;
* a corrupted flit, a dropped flit, a replay, a retrain, a link down, a reset
  of each endpoint, a width change;
* isolated flit errors far apart with no retrain, and a lane that corrupts
  every flit until the retrain at RETRAIN_COUNT 2 and at 3;
* a port with RREADY low while other ports complete;
* each data-returning atomic and AtomicStore with an error on B alone;
* each of the six interrupt sources, and an event in the cycle of its clear;
* a read held back by a full response buffer while the oldest read of its ID
  streams, and one sent when another port frees shared lines;
* the read tags full with 64-byte reads, and the response buffers full with
  256-byte reads;
* a full class whose writes and reads are refused at the handshake while
  other classes are still accepted;
* a congestion mark followed by recovery, and marks with congestion control
  off;
* each link width;
* a port stalled on R and on B while the other ports keep their service, in
  every scheduler mode and with congestion control, also with the stalled
  port's deferred writes holding its whole block cap, a deferred read granted
  within its bound, an atomic returned from its port list right behind a read
  of its port, and the single-port figures with raised caps;
* a port that holds B at a PORT_WAIT of 1,024, 4,096 and 65,535, with the
  other ports measured once its heads are deferred and after its release
  (covered whatever their shares, which the tests check);
* each scheduler mode taken by the scheduler, a min rate that lifts its class
  above its weight share, a cap and a congestion limit that hold their class
  below it, x2 and x1 with classes capped, and two watchdogs that fire in the
  same cycle;
* in per-peer mode, reads of one ID deferred for a limited peer on a port
  whose cap is full, while the port's reads to a free peer keep their rate.

Proofs
------

``make formal`` runs the proof jobs in ``dv/formal``. Each harness also runs
in the simulator as a ``props_*`` unit test with the same properties written
as concurrent assertions. A bounded proof counts only together with its cover
job, which shows that the events the proof is meant to include happen within
its depth. The cover steps and run times are given in the Proofs document
of ``dv/formal``, section Depths and times.

.. list-table::
   :header-rows: 1

   * - Job
     - Unit and size
     - Kind
   * - ``fifo``
     - FIFOs and spill register, 3 to 5 words of 4 bits
     - unbounded (PDR)
   * - ``arb``
     - round-robin arbiter, 3 and 4 requesters
     - unbounded (PDR)
   * - ``chain``
     - tracker tag chain, 2 tags and 2 IDs
     - unbounded (PDR)
   * - ``credit``
     - packer against an abstract peer, buffers of up to 5 entries, both
       virtual channels and our own free-space sample
     - unbounded (k-induction)
   * - ``credit_link``, ``credit_link_cover``
     - packer into the peer's unpacker, peer buffers of 2 request headers,
       1 data line and 2 response headers, link downs with entries held at
       the peer and its free-space sample
     - bounded, 16 cycles, in which every buffer fills again after such a
       link down
   * - ``retry``, ``retry_cover``
     - two retry units, 3-bit sequence, 4-flit replay buffer, one beat per
       flit, lossy channel both ways
     - bounded, 28 cycles, in which a NAK arrives during a replay and the
       sequence wraps after a loss whose replay has gone out

Planted faults
--------------

We check that the unit tests notice real faults by planting one-line faults
(mutants) in the RTL. They are deliberate test bugs and are kept in the table
``dv/mutants/mutants.csv``, one row each with the line's old and new text,
its unit, whether the line is control or datapath logic, and the unit test
that should catch it. ``make mutants`` applies every row to its own copy of
the committed tree in the build folder and runs the row's test there, so the
product is never changed.

The lines are drawn by ``dv/mutants/draw.py``, one unit or one file (and
optionally a line range of it) at a time. It lists every line that one of its
fault operators can change, shuffles the list with ``shuf`` from a fixed
random source and takes lines so that a drawn file gets both kinds where it
has both, and about half the table is control logic. The operators swap a comparison, a
logical or bitwise operator or an add and a subtract, move a constant by one,
invert an ``if`` condition or drop the last term of a condition. Each new row
is committed before it is first run. A row leaves the table only when its
line is gone or it no longer builds, and a later draw only adds rows with new
numbers, so the numbers have gaps.

Before the rows, every named test is run on the unchanged tree, and the rows
of a test that fails there count as failures. A row is then found by its text
(the match nearest its recorded line), so a row whose line has only moved
keeps its recorded number. It is elaborated with its unit, or with the top
level when its file is not part of the unit's build, and run. A row
is killed when its test fails, which includes an assertion in the RTL and the
testbench's own cycle limit. A row that does not build, runs into the
runner's wall-clock limit or ends without a verdict of the runner is not
killed. A row whose test passes must either
be proved equivalent to the design with eqy (its job is listed in
``dv/mutants/equivalent``) or be waived with a written reason in
``dv/mutants/waivers``. At most two rows may be waived.

Outcomes
~~~~~~~~

The table holds 71 rows, 36 in control logic and 35 in datapath logic, over
all twelve units. ``make mutants`` gives the following for all of them:

.. list-table::
   :header-rows: 1

   * - Outcome
     - Rows
   * - killed by the row's test
     - 68
   * - proved equivalent
     - 1 (M06)
   * - waived
     - 2 (M13, M32)

M06 narrows a zero-extending cast of a scheduler fill level to a width that
still holds every bit of it. The waived rows are:

.. list-table::
   :header-rows: 1

   * - Row
     - Reason
   * - M13 (``tl_csr``)
     - The mutant loads the read data and the error flag again at the end of
       the access phase, after the requester has taken them. The next
       transfer loads them afresh in its own setup phase, so no APB requester
       can tell.
   * - M32 (``tl_link_ctrl``)
     - The mutant differs only when half the quiet time is one cycle
       (``QUIET_TIME`` of 2 or 3). The register rules require a quiet time
       longer than twice the round trip, so no legal setting tells it apart.

Rows M36 to M49 were drawn file by file after port isolation, to cover the
request queue's deferral, space and list modules, the tracker's grant and
release stages, its write tag and port room levels, and the fit check. The
draw gave the deferral and list modules and the fit check control rows only.
Their datapath rows were written by hand later (M70, M72 to M76). All fourteen
are killed:

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Test
   * - M36, M37
     - deferral: head known for the drain flag, single-entry load
     - ``rq_defer.s1``
   * - M38 to M40
     - space: settle count, model header count, header charge
     - ``rq_port_caps.s1``, ``rq_random.s1``
   * - M41
     - lists: head kept for a list not popped
     - ``rq_random.s1``
   * - M42, M43, M44
     - grant: streaming window, shared level, shared window
     - ``tracker_chain_rate``, ``tracker_full_buffer``, ``tracker_random.s1``
   * - M45, M46
     - grant: write tags held per port, cap lines of the port room
     - ``trk_write_cap.s1``, ``trk_port_room.s1``
   * - M47, M48
     - release: room left in a port's release list
     - ``tracker_slow_port``
   * - M49
     - fit check: returned grant
     - ``trk_returned.s1``

Three rows first survived. M36 lets a port list take its drain flag from the
old front while the next head is still read from the link RAM, and the
request queue test now checks that the flag is kept for the two cycles after
such a load. M43 leaves the last free line of the response buffer unused, and
the full buffer test now checks that its one-line reads fill the buffer to
the last line. M42 passed ``tracker_random.s1`` and is caught by
``tracker_chain_rate``, whose first read of every chain must stream, so that
test is named in its row. M43's row names ``tracker_full_buffer`` for the
same reason.

Rows M50 to M54 cover the scheduler's port isolation. Two were drawn in each
of the deferral and head modules, one of each kind, and one in the returned
head and deferral section of the scheduler itself, aimed there with a line
range. The draw counts only two lines of the deferral module and one of the
head module as datapath logic (the reached flag, the pending classes and the
age compare of two sequence numbers). All five are killed:

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Test
   * - M50
     - deferral: reached flag masked in the cycle the list empties
     - ``sched_port_wait.s1``
   * - M51
     - deferral: a port holding a due head counts as stalled
     - ``sched_port_wait.s1``
   * - M52
     - heads: age order of two sequence numbers
     - ``sched_port_wait.s1``
   * - M53
     - heads: only heads that take shared room wait behind a room hold
     - ``sched_returned.s1``
   * - M54
     - scheduler: a refill request stops class grants
     - ``sched_returned.s1``

M53 first survived, because the response buffer never ran short in the
returned-head test, so no head ever waited for room. That test now ends with
a DRR pass in which the testbench's buffer shrinks to eight lines. It checks
that writes, which take no response buffer room, are granted while the
returned head or the DRR turn holder waits for room, and the mutant fails the
rule model there.

Rows M55 to M71 cover per-peer congestion control. ``tl_cc_peer``, the peer
list module, the per-ID module, the deferral list choice, the scheduler's head
flags, the tracker's peer per tag and the target's ``ce`` mark each have at
least one row of each kind. The rows of ``tl_cc_peer``, the peer list module
and the per-ID module were drawn from the whole file, and those of the list
choice, the scheduler's head flags and the tracker's response lookup with a
line range. Seven rows were written by hand, because the draw counts no line
of that logic as datapath logic or has no operator for it: the list number
of an ID's row (M62), the head flags taken for the entry behind a popped head (M63),
the peer written into the tag table (M64), the target's ``ce`` term and the
``ce`` bit of its inbound header (M65, M66), the kind of a deferral for its
port (M69) and the peer list of rule 3 (M70). M71 makes the bit clear
without the compare of the youngest entry. All seventeen are killed, each by
an error of its test or an assertion of the RTL:

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Test
   * - M77, M56
     - ``tl_cc_peer``: peer in the register window, mark taken into the vector
     - ``cc_peer_window.s1``, ``cc_peer_aimd.s1``
   * - M57, M78
     - peer lists: picker's search after the pointer, refill written to the
       head RAM
     - ``rq_peer_lists.s1``
   * - M59, M62
     - per-ID state: bit set at a deferral, row's list at a deferral
     - ``rq_ids_state.s1``
   * - M71
     - per-ID state: the bit cleared at a returned grant without the compare
       of the youngest entry
     - ``rq_ids_clear.s1``
   * - M67, M68, M70
     - deferral: rule 1 of the list choice, deferral taken at the pop, peer
       list of rule 3
     - ``rq_peer_lists.s1``
   * - M60, M63
     - scheduler heads: ID of a forwarded deferral, flags of the entry behind
       a popped head
     - ``sched_peer_defer.s1``
   * - M69
     - scheduler: ``GrantDeferPort`` for a deferral for the port
     - ``sched_port_wait_peer.s1``
   * - M61, M64
     - tracker: tag table read for write responses, peer in the tag table
     - ``trk_peer_marks.s1``
   * - M65, M66
     - target: ``ce`` in the mark, ``ce`` kept in the inbound header
     - ``target_ce_mark.s1``

The command was ``python3 dv/mutants/run.py --ids M55,...,M70 --jobs 2``, and
each row's test took from one to about thirty seconds. M55 and M58 later left
the table, because the stage offsets of the register window got names and
the head RAM write lost a term that could never act. M77 and M78 put the same
faults on the new lines, and both are killed.

Rows M72 to M76 are datapath faults written by hand in the port isolation
modules. Of their lines the draw can change only M72's, which it counts as
control logic because of its constant. It skips the return line of M74 and
has no operator for the addresses and the head select of the others. All
five are killed:

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Test
   * - M72
     - deferral: lines of the class grant of the cycle before, in the room
       check of a load
     - ``rq_defer_peer.s3``
   * - M73
     - deferral: link RAM read address of a port list refill
     - ``rq_defer.s1``
   * - M74
     - lists: part after a given part
     - ``rq_random.s1``
   * - M75
     - lists: link RAM write address of an append
     - ``rq_random.s1``
   * - M76
     - fit check: head shown in the cycle after a pop
     - ``gp_reads``

M76 first survived ``trk_returned.s1``. The tracker bench shows the fit check
heads that already include the pop and wires the same signal to its current
and next heads, so the mutated select changes nothing there. The grant path
bench wires the request queue's own heads, and ``gp_reads`` fails there on
``FitMatchesHead_A``, so that test is named in its row. The rows were run
with ``python3 dv/mutants/run.py --ids M72,M73,M74,M75,M76 --jobs 2``, then
M76 alone after its test changed and all five once more. Each row's test took
from 1 to 40 seconds. The rest of the table was not run again for them.

Since the peer list picker stages a front every two cycles, seed 1 of
``rq_defer_peer`` no longer puts a staged front beside a class grant of its
own port, and M72 survived it. Seeds 3 and 4 still reach that case and fail
on ``StageFitsRoom_A``, so the row names seed 3. The testbench's own model of
a load counts only the returned grant of the cycle before, so only the
assertion checks this rule.

These rows left the table because their lines are gone:

.. list-table::
   :header-rows: 1

   * - Row
     - Line
   * - M10, M11
     - line counter of the unpacker's request queue
   * - M16
     - target line valid of the unpacker, now driven by its read stage
   * - M22
     - shared header use in the request queue's space accounting
   * - M28
     - sequence offset of a received flit in the retry receiver
   * - M55
     - peer of the register window in ``tl_cc_peer``, now written with a
       named offset (M77)
   * - M58
     - refill write of the peer head RAM, whose term for a direct append
       could never act (M78)

A full run took between 4 and 7 minutes with ``JOBS=2`` on a shared machine,
and most of that is the equivalence proof of M06. A row's test takes from one
to about thirty seconds.

Design review findings
----------------------

.. list-table::
   :header-rows: 1

   * - Finding
     - Covered by
   * - 1, init flits on the wire after activation
     - ``link_bringup``, ``link_down``, ``reset_0``, ``reset_1``
   * - 2, link down with a write half packed
     - ``link_down``, ``reset_0``, ``reset_1`` with 256-byte writes in flight
   * - 3, a lane corrupting every flit
     - ``burst_corruption``
   * - 4, capped or blocked class holding up the round, quantum change
     - ``drr_shares`` (quanta written while backlogged),
       ``sched_quantum_change``, ``sched_rates`` (a capped class), scheduler
       unit test
   * - 5, expired class starved of response room
     - ``watchdog_bound``, scheduler unit test
   * - 6, one grant per cycle from one class
     - ``write_fraction``, request queue unit test, ``gp_reads``,
       ``gp_writes``
   * - 7, same-block writes at full rate
     - ``write_fraction``, ``random`` (same-block write order is checked by
       the memory image)
   * - 8, response release rate
     - ``random``, tracker unit test
   * - 9, back-to-back grants of one ID
     - ``random``, ``bursts`` (multi-piece bursts on one ID), tracker unit test
   * - 10, slow R channel
     - ``rready_low``, ``copy_engine``
   * - 11, min-rate grants and the deficit
     - ``sched_rates`` (shares around a min-rate class), scheduler unit test
   * - 12, read data interleaving at the memory
     - interleaving check on every master port, the memory model never
       interleaves

Open issues
-----------

The top-level tests that fail are listed in the known issues with their
reasons, and in ``dv/known_failures.txt``. The quiet time runs cover 4,096 cycles only. Other legal values
should behave the same, because no test counts cycles from reset to the
first traffic, but they are not run.

Line and branch coverage is collected by ``make coverage``, which builds every
registered test in Verilator and merges the cover points of all tests. The
byte-lane loops of the testbench run to variable bounds so that Verilator does
not unroll them, and even so the coverage build of the top-level testbench is
the largest of the suite (about ten minutes on a loaded machine). Two
watchdogs firing in the same cycle and a min rate above the weight share are
run at the top level by ``sched_watchdog_pair`` and ``sched_rates``.

Two counters cannot be predicted from the wire. TIMEOUTS is only checked to be
at most REPLAYS and at least REPLAYS minus NAKS_RECEIVED, and WD_EXPIRIES only
against the WATCHDOG interrupt, except in the scheduler tests, which check
it against the grants of classes that only the watchdog serves. REPLAYS is
defined the way the monitor counts rewinds, by the replayed flits that do not
follow the data flit before them, so the two must agree exactly.
