Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and again later by reading the plan against the
requirements. Each row below is a case that broke the plan as it stood, the
change made to the plan, and the test or run that covers it. The status of
every test named here is in the known-issues list when it does not pass.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Init flits still on the wire reach a side that has just gone active.
       Taking any init as a peer reset drops the link again, and sending init
       only once deadlocks on one corrupted init.
     - critical
     - Only an init with the seen bit clear means a peer reset. Init with the
       seen bit set is ignored while active, and init is repeated until the
       first non-init flit arrives.
     - ``tb_link_bringup``, ``lc_seen_set_ignored``, message model
       (``make model``, setting ``any_init_is_reset``)
   * - Link down while a write is half packed. The rest of the flit goes out as
       sequence 0 after reactivation and the peer reads write data as a
       header. A granted read still in the packer goes out with a tag that has
       already completed.
     - critical
     - Link down flushes everything between tracker and PCS. Flushed tags
       complete with SLVERR once, their blocks and headers are freed, and the
       packer restarts at a message boundary.
     - ``tb_link_down``, ``tb_reset_0``, ``tb_reset_1``, ``retry_link_down``,
       ``pack_loop_flush``, message model (setting ``no_flush``)
   * - A lane corrupts every flit. The receiver sends one NAK and then only
       timer replays follow, so a count of consecutive NAKs never reaches the
       retrain threshold.
     - critical
     - The sender counts NAKs and replay-timer expiries in a row and requests
       a retrain at the register count. The count starts again when the ack
       advances, or after the quiet time with nothing unacknowledged, which a
       dead lane cannot reach.
     - ``tb_burst_corruption``, ``tb_retrain_spacing``, ``retry_retrain``,
       ``retry_retrain_exact``, ``lc_rx_timeout``
   * - A class whose deficit covers its head but which is capped, congested or
       blocked by the tracker keeps the round from ending. Lowering a quantum
       while a capped class holds a large deficit breaks the deficit bound.
     - major
     - A class is ready only when it is also eligible and under its limits. A
       new quantum clamps the deficit to the quantum plus 256 bytes.
     - ``sched_drr_cap``, ``sched_quantum_change``, deficit-bound assertion in
       ``tl_sched``
   * - An expired class whose head needs four response-buffer lines never sees
       four free, because other classes take each line as it frees.
     - major
     - While an expired class waits only for a tag or response-buffer room, no
       other class is granted a request that takes that resource.
     - ``sched_watchdog_room``, ``tb_watchdog_bound``
   * - Each grant reads the header RAM twice and the pointer chase takes two
       cycles, so grants are capped at one every other cycle.
     - major
     - One header read per grant. The link RAM carries the summary of the next
       entry, and each class is kept as two lists used in turn.
     - ``rq_throughput``, ``tb_write_fraction``
   * - The target waits on an outstanding write to the same 256-byte block, so
       sequential 64-byte writes run at one per memory latency.
     - major
     - Writes take an AXI ID from a hash of their block, so same-block writes
       share an ID and memory keeps their order. Only atomics and writes behind
       atomics wait.
     - ``target_same_block``, ``tb_random``
   * - A reserved response reads the tag table on arrival and again on
       release, so release runs at half rate.
     - major
     - Two copies of the tag table, with per-tag next pointers and done flags
       in flip-flops.
     - ``tracker_one_id``, ``tracker_random``
   * - Two pieces of one burst granted in consecutive cycles both look like the
       oldest of their ID, so data returns out of order. A retirement in the
       same cycle as a new link loses a response.
     - critical
     - The grant pipeline forwards grants in flight and same-cycle retirements
       into the oldest-of-ID status and predecessor tag. Counts are debited in
       the grant cycle.
     - pipeline model (``make model``), ``tracker_back_to_back``,
       ``tracker_retire_link``, ``tb_bursts``
   * - Streaming responses of a port with a slow R channel fill the shared
       response channel buffer and block every other port, and a copy engine
       whose RREADY waits on its own writes deadlocks.
     - critical
     - Every read has a home before it is sent, so the response channel needs
       header credits only, with a per-port cap on the shared buffer.
     - ``tb_rready_low``, ``tb_copy_engine``, ``tracker_slow_port``
   * - A min-rate grant charges a class already at zero deficit, so the
       deficit goes negative and can wrap.
     - major
     - Watchdog and min-rate grants charge the deficit only as far as zero.
     - ``sched_min_rate``, deficit-bound assertion
   * - A memory that interleaves read data of two IDs mixes two responses or
       hangs the target.
     - critical
     - The AXI5 master declares Read_Interleaving_Disabled, and an assertion
       checks it. No per-slot read buffer is built.
     - interleaving assertion in ``tl_target`` and the testbench's check on
       every memory port

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The inbound queue is full of stalled requests when the link drops. An
       init that advertises the buffer size overflows it, and one that
       advertises the free space loses the credits freed during the handshake,
       because activation zeroes the return counter.
     - critical
     - At link down, after the flush, the free space is sampled once and the
       return counter zeroed in the same cycle. The sample is sent in every
       init flit, and activation does not zero the counter again.
     - message model (setting ``credit_sample_at_activation``),
       ``lc_credit_sample``, ``tb_link_down``
   * - A short reset of one side while stale init flits with the seen bit set
       are still arriving completes the handshake before the reset side has
       sent a seen-clear init. The peer never goes down and its lost request
       is never answered.
     - critical
     - After reset or link down a side sends init with the seen bit clear and
       ignores every received flit for the quiet time. The message model
       showed this is not enough when every seen-clear init is lost, so an
       active side that receives no good flit for half the quiet time also
       takes the link down, and the quiet time must exceed twice the round
       trip.
     - message model (settings ``no_quiet_time`` and ``no_receive_timeout``),
       ``lc_stale_init``, ``lc_rx_timeout``, ``tb_reset_0``, ``tb_reset_1``
   * - A copy engine takes R data only while its W channel moves. Its writes
       fill every block behind queued reads that wait for a tag, so R, W and
       the tags wait on each other.
     - critical
     - Separate read and write lists per class. A class offers its write head
       when its read head lacks a tag or room, and some headers are reserved
       for writes.
     - ``tb_copy_engine``
   * - With reads limited by response room, every idle cycle ends a DRR round
       and refills every deficit, so all classes get an equal share.
     - major
     - A round ends only when no class is ready and at least one class is
       eligible, under its limits, and short only of deficit.
     - ``sched_drr_room``, ``sched_drr_tags``, ``tb_drr_shares``
   * - A locally answered error is returned while an older request of the same
       ID is still outstanding, so the master pairs the responses wrongly.
     - critical
     - A local error waits until every older request of its port, ID and
       direction is answered, and younger ones wait for the error response.
     - ``tb_local_errors``, ``ingress_split``
   * - Storage for read data admits only 128 reads of 256 bytes, against the
       required 256 in flight.
     - major
     - The 64 KiB of read storage is split as 4 KiB of streaming buffer per
       port, enough for the oldest read of each of 16 IDs, and a 48 KiB shared
       response buffer with a per-port cap of 192 lines. Together they hold
       256 reads of 256 bytes. A first fix with 12 KiB streaming buffers
       reached only 128, because only the oldest read of an ID streams.
       The shared buffer was later brought to the 16 KiB of the
       requirements, with a cap of 64 lines per port, so 256 reads are in
       flight when they are 64-byte reads, and 128 when they are 256-byte
       reads.
     - ``tb_reads_in_flight``

Storage and grant path review
-----------------------------

The moves of storage out of flip-flops and the new stage of the grant path
were reviewed before their RTL was written. Each unit wrote its plan, and the
plans were read against the requirements and worked through with the cases
below by a reviewer who had not written them but knew the existing design.
Each section lists the cases that broke a plan.

Grant path, request queue minimums and the DRR turn
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The room debit moved into the link stage of the grant pipeline, new request
queue minimums are taken over under traffic, and the class whose DRR turn it
is holds freed room.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Port 0 holds 150 shared lines and PORT_CAP is lowered to 100. A headroom
       level built as ``cap - used >= k`` wraps, every level reads true, and the
       port keeps reserving shared lines past its cap.
     - major
     - The headroom levels compare ``used + k <= cap`` with no subtraction.
     - ``grant_cap_lowered`` (a copy of the RTL with the wrapping form grants
       20 reads above the lowered cap there), and ``GrantWithinCap_A`` in
       ``tl_tracker_grant`` on every test that runs the tracker
   * - PORT_CAP is written as 2 lines and the class whose DRR turn it is has a
       4-line read that is not the oldest of its ID, so it can never fit. The
       class holds all freed room, and every other class stops.
     - medium
     - The turn passes on after 1,023 cycles without a grant, and that class
       takes no turn again before its next grant. The register block now
       stores a PORT_CAP written under 4 lines as 4, so every read fits its
       port's cap and an expired class can no longer hold the room for good.
     - ``sched_turn_unfit``, ``csr_regs``, ``tb_port_cap_floor`` and
       ``tb_port_cap_floor_zero``
   * - New RQ_MIN values held enqueue until the queue drained. With a class
       capped at 1% holding 200 entries, every port is refused for as long as
       that class needs, and with the link down for ever.
     - medium
     - New minimums are taken over in the cycle after the write. The shared
       use is summed again from the per-class counts (two register stages,
       with the shared draws of those two cycles added back), so enqueue waits
       only three cycles. Shared use above the new cap drains by grants, and
       only the shared pool is refused meanwhile.
     - ``rq_min_change``, ``HdrStaysWithinCap_A``, ``BlkStaysWithinCap_A``
   * - The setup uncertainty of 222 ps in the synthesis-only constraints makes
       the reported slack the margin beyond 222 ps, which can be misread.
     - low
     - The constraint file says so, and the timing section gives every slack
       both as reported and with the 222 ps added.
     - ``make synth``


Target rate, atomic errors and storage
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The target offers its next response header in the cycle in which the
       packer takes the last line, so the header valid depends on the packer's
       data ready in the same cycle, a path through both units.
     - minor
     - No change. There is no loop, because the packer's data ready does not
       depend on the header valid. The path is named for timing.
     - ``target_rate``, ``make elab`` (no loop)
   * - A line pushed into the RAM line FIFO can take three cycles to reach its
       output, while the header pushed with it could be taken one cycle later,
       so the packer took a header whose first line was still in the RAM.
       Found by ``BufferedLinesThere_A`` in simulation.
     - major
     - Headers pass a two-stage delay before the header FIFO, and the room
       check counts the delayed headers.
     - ``BufferedLinesThere_A`` in every target unit test, ``target_rate``
   * - A write parked on a hazard is passed by a read of the same block, which
       returns the data from before the write.
     - minor
     - The park register was built and measured slower on the hazard stream,
       so it was not kept. Requests leave the queue in order.
     - ``target_hazard`` (no read issued ahead of an older write or atomic)
   * - An atomic response waits for a gap in the R stream while the memory
       returns read bursts back to back, and a burst could start in a cycle in
       which the arbiter served another source.
     - minor
     - No R burst starts while an atomic response waits for the line FIFO, and
       ``AtomicNotStarved_A`` bounds the wait to one arbiter round.
     - ``target_hazard`` (response within 20 cycles), ``AtomicNotStarved_A``
   * - The two-stage header delay makes every target response two cycles
       later, which adds to the round trip that 256 reads in flight must cover.
     - minor
     - Stated in the area trades. The top-level rate tests were run again.
     - ``tb_reads_in_flight``, ``tb_write_fraction``


Ingress line storage
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The W skid and the R output register each move into an eight-entry
       RAM FIFO of 32x46 register files, 25 macros per port using 8 of their
       32 rows. That is about eight times the area of the flip-flops saved,
       and the R FIFO holds again the lines that the tracker's output FIFO
       already holds stable.
     - medium
     - R keeps no copy. RDATA, RID and RRESP come from the tracker's line and
       the line is taken at the R handshake of its last beat. The W FIFO
       stays, because the port is still over its flip-flop budget without
       it, and its macro area is given in the area trades.
     - ``ingress_rate``, ``ingress_stall``, ``tb_rready_low``
   * - RDATA could change under a stalled beat once it comes from the
       tracker's line and a local answer is multiplexed in.
     - low
     - The local answer is switched in only by a registered flag that
       changes in a cycle where no tracker beat is shown and not taken.
       An assertion checks RDATA while RVALID is high and RREADY low.
     - ``RdataHeld_A`` and ``OutputHeld_A`` in ``ingress_stall`` and
       ``ingress_split``
   * - Without the AW and AR spill registers the burst checks run behind the
       input delay into the burst queues.
     - low
     - The port was synthesized alone at the slow corner before the change
       was kept. It meets 450 MHz, and its latest path is still the one from
       the AW queue head to the per-ID counts, not a path from the address
       inputs.
     - ``make synth SYNTH_TOP=tl_ingress SYNTH_LIST=rtl/tl_ingress.f``


Flit line storage
~~~~~~~~~~~~~~~~~

The packer's write-data prefetch moved from flip-flops into a RAM ring, and
the unpacker's line outputs now come straight from its line queue RAM.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A full ring gets a push and a pop in the same cycle, so the write and
       the read address are equal. The old word is returned only by the
       wrapper's rule, and the macro views do not state it.
     - low
     - The ring refuses a push when full, even in a cycle that pops, and
       asserts that a read and a write never meet at one address. Neither
       flit unit comes near full.
     - ``common_ring``, assertion ``NoSameAddress_A`` in every ring during the
       pack and unpack unit tests
   * - A consumer that is held up while an unpacker line is valid would lose
       the line, because it sits in the RAM read data only until the next
       read.
     - low
     - No change. The unpacker outputs have no ready, and the target and the
       tracker take every header and line in the cycle it is valid. The flit
       chapter states this rule.
     - ``unpack_*``, ``pack_loop_*``, ``tb_basic_rw``, ``tb_random``,
       ``tb_link_down``
   * - A write that finds the prefetch buffer empty enters the flit one cycle
       later, which could lower the write-data fraction.
     - low
     - No change. The fraction stays at 82.35% with the retry unit ready
       always, 87% and 25% of the time, and at 0.824 at x4 in the top-level
       test. The top-level test has no x1 setting, so x1 is measured only
       through the unit loop.
     - ``pack_loop_wstream``, ``pack_loop_wstream_paced``,
       ``pack_loop_wstream_x1``, ``tb_write_fraction``


Retry staging and link down
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The receive staging of the retry unit moved into a RAM, and a flit that a
link flush cuts is finished. The staging move held in every case tried, so
all three rows concern the link down.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - PCS link-up falls while a flit is half sent. The pad beats wait in the
       output register, and when link-up returns they go out first without
       ``sof``, so the stream starts in the middle of a flit.
     - medium
     - Nothing is loaded while link-up is low. With link-up low and the link
       down, the waiting beat and the flit in progress are dropped, so the
       first beat after link-up returns starts a flit.
     - ``retry_link_down_pcs``
   * - A reset of the transmitting side cuts its flit in progress, and an
       alignment check across reset tests fails on it.
     - low
     - None in the logic, which cannot run in reset. The link retry chapter
       states that a reset of the transmitter cuts the flit and that the
       stream restarts with ``sof``.
     - not covered by a retry unit test, which has no reset in mid-flit
   * - A peer still active in the old session takes the padded flit as a bad
       flit and opens a NAK episode, which with a retrain count of 1 asks for
       a retrain.
     - low
     - None, because the cut flit had the same effect before. The chapter
       states that the pad counts as one bad flit and why its CRC is
       inverted.
     - ``retry_link_down``, ``retry_link_down_data`` (CRC of every padded
       flit)


Tracker storage
~~~~~~~~~~~~~~~

The plan to shorten the port output FIFOs and the response arrival delay of
the tracker was reviewed before the RTL change.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Once the room check of a port counts the line handed out in the same
       cycle, ``rd_line_ready_i`` reaches the read enable of the streaming RAM,
       the release request, the round robin over the ports and the shared
       buffer read address. If the ingress drives R straight from the FIFO
       head, the path starts at the port's RREADY input.
     - minor
     - Kept. The FIFO head holds until it is handed out (``LineHeld_A``).
       Synthesis of the tracker alone, with the input delay of the block's
       ports on ``rd_line_ready_i``, meets the clock and its margin. Its latest
       path is in the release pick, as before the change, and its latest path
       from an input starts at ``rsp_line_valid_i`` with 395 ps beyond the
       margin, so the paths from ``rd_line_ready_i`` have more.
     - ``tracker_line_rate``, ``tb_rready_low``,
       ``make synth SYNTH_TOP=tl_tracker SYNTH_LIST=rtl/tl_tracker.f``
   * - A read is answered right after a link flush, with its first line in
       the cycle after the header. That line meets its context on the table
       RAM output and never passes a line register.
     - minor
     - A line uses the RAM output only in the cycle its header is processed.
       Assertions check that this RAM output was read for the same tag in the
       cycle before and that no header is processed in the middle of a
       response.
     - ``tracker_after_flush``, ``ReadContextFresh_A``,
       ``AtomicContextFresh_A``, ``NoHeaderMidResponse_A``
   * - The tracker stays far above its flip-flop budget of 11,000, because its
       per-tag arrays are 4,096 bits or less each and are read for all tags
       at once.
     - note
     - None in the tracker. The Storage section of the Tracker chapter gives
       the measured count and what is left.
     - ``make flops``

Registered grant path review
----------------------------

The scheduler now decides from registers, the tracker registers the fit flags
of the head each list shows next, and the request queue pops a cycle after the
grant. The review of that plan found the cases below.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - With the reset quanta (4, 256 bytes) and one class of 64-byte reads
       backlogged, the round-end cycle gives no grant, so the class gets 4
       grants in 5 cycles.
     - major
     - The round-end cycle also grants, by the DRR round robin, among the
       contenders in scope whose refilled deficit covers their head, and the
       winner is charged the refill less its cost. A round end that applies
       new quanta still grants nothing. The deficit bound is unchanged.
     - ``gp_reads_reset_quanta``, ``gp_writes_reset_quanta``,
       ``tb_drr_shares``, ``tb_sched_*``, ``sched_*``, ``RoundEndGrant_A``,
       ``RoundEndApplyNoGrant_A``, ``DeficitBound_A``
   * - The granted head in the grant (40 bits) would miss the output budget of
       the scheduler.
     - major
     - The grant carries only valid, class, direction and home. The tracker
       registers port, ID, atomic and ``lines_m1`` of the head each list
       shows, and the scheduler keeps the cost and the head fields it needs
       in its own registers after the grant.
     - ``grant_room_forward``, ``tracker_*``, ``FitMatchesHead_A``,
       ``GrantAtomicHome_A``
   * - The grant leaves the scheduler late in the cycle, and the request
       queue's pop (list select, link RAM address and read enable) is too deep
       to follow it within the plain input budget.
     - major
     - The request queue registers the pop and pops a cycle later. Each list
       is kept as three parts, so the entry two behind the shown head is in
       registers or on the link RAM output when the tracker needs it. The
       scheduler and the watchdog look behind the head of the list granted in
       the cycle before. The tracker and the watchdog register the grant or
       put only a select in front of their flip-flops. The check with the
       grant arriving at 1,554 ps is described in the Scheduler chapter.
     - ``rq_*``, ``gp_*``, ``GrantHeadValid_A``, ``FitMatchesHead_A``, unit
       synthesis of ``tl_req_queue``, ``tl_tracker`` and ``tl_watchdog``
   * - At two tags the grant pipeline model cannot see a wrong choice between
       the kept and the popped head's flags.
     - major
     - The model runs at three tags, and the switch ``SELECT_POPPED`` must
       end in ``streamed read behind an older read of its ID``.
     - ``make model`` (``no_SELECT_POPPED``)
   * - ``FitMatchesHead_A`` lives at the top level, so the grant path unit
       tests, which wire the units directly, never run it.
     - minor
     - The check is its own module, ``tl_fit_check``, which the top level
       instantiates and the grant path testbench binds.
     - ``gp_*``
   * - The corrections for the grant in flight need directed tests: the cap
       correction and the port compare, multi-line reads at flags 2 to 4,
       atomics of one port back to back, the ready levels at a full message
       queue, and a cap lowered under traffic.
     - minor
     - The grant stage testbench runs the scheduler and the tracker together
       and checks the scheduler's corrected status of every head in every
       cycle against an exact model of tags and room.
     - ``grant_room_forward`` (ports 0 and 1 at their caps, 4-line reads back
       to back), ``grant_atomics``, ``grant_cap_lowered`` (cap of two cycles
       before), ``gp_backpressure``, ``gp_backpressure_reads``

Port isolation review
---------------------

The plan for port isolation was reviewed twice. The first review, of the
architecture, had the requirements and the plan and found cases 18 to 22
below. The second had the requirements, the architecture, the earlier cases,
the design chapters and the detailed plan in the Port isolation and deferral
chapter, and no RTL, and found the rest. Each fix is in that chapter.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Per-peer mode with one peer list shared by two ports. Port 0 stalls
       after its reads were deferred to the peer, its front is loaded, refused
       and pushed back again, and port 1 hangs behind it.
     - critical
     - A front is loaded only when its port can take it, and a peer-list
       front that its port cannot take moves to its port list.
     - ``tb_isolation_peer_shared``, with the loading rule for port lists in
       ``tb_isolation_two_stalled`` and ``rq_defer``
   * - A copy engine whose R waits for its own AW fills one header cap with
       deferred reads, and that cap then refuses its next AW. The mirror case
       is a stalled B channel refusing the port's own AR.
     - critical
     - Separate header caps per port for reads and for writes.
     - ``tb_isolation_copy_engine``, ``tb_isolation_b_stall`` (the stalled
       port's own reads finish)
   * - A port kept at its cap by small reads of one class. A large read of
       another class is deferred, and every freed line goes to the small
       reads, so the deferred read waits without bound.
     - major
     - A port list returns its front only when it fits, and while the list
       is busy every head of its port and direction follows it onto the list.
     - ``tb_isolation_deferred_wait``
   * - DRR shares from a single port at its caps. Ordinary saturation would
       defer every head on its turn and return it above DRR.
     - major
     - A head is deferred for its port only after PORT_WAIT cycles, above a
       round trip and the memory latency.
     - ``tb_drr_shares_one_port`` at the reset caps (a read header cap of
       128 per port), ``sched_drr_room_mixed`` unchanged
   * - One port alone at the reset caps cannot keep a round trip of reads or
       writes in flight, and caps high enough for that leave the other ports
       nothing behind a stalled port.
     - major
     - The reset caps protect four busy ports, and the specification gives the
       single-port figures with raised caps.
     - ``tb_single_port_figures``
   * - The new registers were placed on top of RQ_MIN[4] to RQ_MIN[7].
     - major
     - The registers start at 0x160, and the header generator refuses two
       registers at one offset.
     - ``csr_regs``, ``tb_csr_access``, ``tb_csr_reset``, the generator's
       offset check
   * - At the reset caps the shared buffer is full whenever three ports sit at
       their caps. A stalled port's head then also lacks shared room, never
       counts as held by its port, and is deferred only long after its class
       expired, while the expired hold keeps every port's shared room.
     - major
     - A head is held by its port whenever it lacks room under its port's cap,
       whatever block-wide resource it also lacks.
     - ``tb_review_held_at_shared_full``, ``sched_port_wait``
   * - R taken in short bursts. The stalled port's next head lacks only its
       cap, takes the DRR turn, holds shared room for every class and keeps
       the round from ending, and each short burst grants it, so PORT_WAIT is
       never reached and the other ports idle.
     - critical
     - A head held by its port holds room only against its own port. It keeps
       the round from ending only while its port's stall age is below
       PORT_WAIT / 4, which a stalled port soon passes. Its PORT_WAIT count is
       kept while the next head of the same port replaces it.
     - ``tb_review_bursty_r``, ``sched_port_hold``
   * - Strict priority with a busy port that never stalls. A high-group
       class's head counts to PORT_WAIT while it is not due, and from then on
       every read of the port goes through its list.
     - major
     - A cycle counts toward PORT_WAIT only when the head's class would
       otherwise be served.
     - ``tb_review_strict_busy_port``, ``sched_port_wait``
   * - A head waiting for its port list to drain takes the DRR turn and
       expires, and both holds keep shared room from the returned read that
       the drain waits for.
     - critical
     - A head that waits for its list to drain takes no turn, forms no hold
       and does not keep the round from ending.
     - ``tb_review_drain_wait``
   * - A cap lowered below the use of a port whose front is in the returned
       register keeps the register for good, and every other port list
       waits.
     - critical
     - Caps are checked when a front is loaded, and the returned head is
       granted on the block-wide flags alone.
     - ``tb_review_cap_lowered``
   * - Deferred requests of a capped class return above DRR at up to one in
       four cycles, far above the class's cap.
     - major
     - A front is loaded only while its class is under its cap and congestion
       limit.
     - ``tb_review_capped_class_return``
   * - Eight loadable lists share one returned-head register, so the stated
       drain bound of 4n cycles is wrong.
     - major
     - The bound is max(4, 2k) x n cycles for k loadable lists.
     - ``tb_review_all_lists_drain``
   * - Sixteen PORT_WAIT counts of 11 bits never reach a PORT_WAIT above
       2,047.
     - minor
     - The counts have 16 bits.
     - ``tb_review_port_wait_large``
   * - A stalled port keeps up to 80 read tags of 64-byte reads, so three
       busy ports of 64-byte reads reach 90% only over a short round trip.
     - minor
     - No read tag cap. The specification states the three-port figure.
     - ``tb_review_three_ports_64b``
   * - Read headers of two stalled ports at a cap of 128 each could take every
       header of a class.
     - critical
     - Header caps of 64 for reads and for writes, so the four ports' caps add
       up to the 512 headers.
     - In part by ``tb_isolation_two_stalled`` (one port with R and one with
       B held, the other two finish) and ``tb_review_held_at_shared_full``.
       Their classes are spread over the ports, and the case of all four
       ports in one class has no test of its own.

Per-peer congestion control review
----------------------------------

The plan for per-peer congestion control was reviewed twice before any RTL
was written. The review of the architecture found cases 13 to 17, the first
five rows below. The second had the detailed plan in the Per-peer congestion
control chapter and found the rest. Each fix is in that chapter, and the
feature was then built with the tests below (top-level tests carry the
prefix ``tb_`` in ``dv/tests.list``).

A third review, made after the request queue was built, held the plan for
clearing an ID's bit against that RTL and found the last eight rows. Its figures come from
``make -f dv/dv.mk dv-test`` runs on the built request queue with three trial
changes, none of which is kept. With the planned clear added,
``tb_peer_many_marked_split`` (seed 1) failed as before. With the per-ID
rows and the clear, and the bucket count kept for its checks, it passed, as
did ``tb_peer_many_marked``, and ``tb_peer_capped_front`` (seeds 1 and 2)
failed on its check of the bucket order. With the rows and the clear alone,
``tb_peer_many_marked_split`` and ``tb_peer_id_alternate`` (seeds 1 and 2)
met all their own checks and ``IdBitExact_A``, and were failed only by
``BitImpliesCount_A``, which expects the bit clear in the cycle the bucket's
count reaches zero. A deferral and a returned grant of one row in the same
or adjacent cycles, an entry reused after its return, and a link down need
nothing beyond the rows below.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - P is limited and read r1 (port 0, ID 5) is deferred to it. Software
       turns per-peer control off or the scheduler to FIFO mode, the hold on
       ID 5 lifts, and r2 (ID 5, to Q) is granted before r1 returns.
     - critical
     - In every scheduler and CC mode, heads of an ID with deferred requests
       are deferred behind them or wait, and the returned level keeps
       draining the lists. DEFER_STATUS reads 0 once they are empty.
     - ``peer_mode_switch``
   * - Strict priority with groups 0 to 6 busy. P's list holds a class-7
       write ahead of class-0 reads, and returned requests granted through
       their own class leave the reads behind a write that only the watchdog
       serves.
     - critical
     - Returned heads are granted on a level of their own above min rate and
       DRR, from one returned-head register, and charge their deficit only
       as far as zero.
     - ``peer_strict_low_first``
   * - The new state needed about 5,700 flip-flops against 4,930 left, all in
       arrays below the wrappers' macro threshold.
     - major
     - Rates and ages go into a forced register-file macro visited by a
       sweep, one returned-head register replaces sixteen, and the unit
       budgets are planned again before the RTL.
     - ``make flops`` with the feature in, under 60,000 and within each
       unit's budget
   * - An ID alternating between two peers was held at the ingress at each
       switch, a round trip with no congestion at all, and a held AW stopped
       the port's whole W channel.
     - major
     - No hold at the ingress. A head whose port, ID and direction has
       deferred requests is deferred behind them.
     - ``peer_id_alternate``
   * - A deferral and a completed write append to the 1R1W link RAM in the
       same cycle. With one peer, every request to it was deferred and
       returned, at most one grant every other cycle.
     - major
     - A deferral takes its cycle's grant slot and the append slot, and a
       head to a free peer is granted directly unless its ID has deferred
       requests.
     - ``rq_peer_append`` with the link RAM port assertion,
       ``peer_one_congested``
   * - A peer list's only entry is loaded, and its refill copies the stale
       link word and returns a free or granted entry again. Or a deferral
       appends behind an entry that leaves in its pop or append cycle and is
       then on no list.
     - critical
     - The refill compares the tail RAM with the entry that left, with two
       cycles of appends forwarded. An append whose old tail leaves writes
       the head RAM, and the refill is dropped.
     - ``rq_peer_append`` with loads and moves of a list's only entry, the
       ownership assertion on
   * - A read moved from P's list to port list 0 while port 0 holds R low.
       The next read of its ID waits for P's list, which drains, and holds
       its class for every port as long as port 0 stalls.
     - critical
     - A head whose port list is busy without draining is deferred, not kept
       waiting, and is moved behind its ID when staged.
     - ``peer_moved_port_stall``
   * - A port list whose front goes to a limited peer counts as draining, so
       every read head of that port waits at its class head until the peer
       refills, about 1,300 cycles.
     - major
     - While peer limits are on, a port list drains only when its front's
       peer is not limited.
     - ``peer_port_list_limited``
   * - A peer list whose front's class is over its cap counts as draining,
       and the next head of an ID deferred behind it stops its class until
       the cap admits the front. The picker stages that front again and again.
     - major
     - The class of each peer list's front is kept in flip-flops. Such a list
       does not drain and the picker skips it.
     - ``peer_capped_front``
   * - IDs 0 to 7 to a marked peer fill all four buckets of a port, so the
       port's reads of IDs 8 to 15 to a free peer run at the marked peer's
       rate.
     - major
     - One bit per port, direction and ID. A head is held by its bucket only
       when its own bit is set.
     - ``peer_two_ratio`` with split IDs on one port, ``rq_peer_id_order``
   * - A class grant in t - 1 and a loaded front of the same port in t both
       take the port's last free lines, and the port ends over its PORT_CAP.
     - major
     - A staged or loaded front counts in its port's ``port_busy`` for class
       heads, and the load takes the class grant of t - 1 off the port's
       room.
     - ``rq_peer_lists``, ``trk_returned`` with peer lists and
       ``ReturnWithinLoadCap_A`` on
   * - A stalled port's read to a limited peer reaches PORT_WAIT and goes to
       the peer's list, since the grant carries no reason. Every later read
       of the port then waits another PORT_WAIT.
     - major
     - A deferral for the port is granted as ``GrantDeferPort`` and goes to
       the port list.
     - ``sched_port_wait`` in per-peer mode
   * - MODE set in the first cycle after reset. The sweep reads unwritten
       entries of the peer macro, and a rate above full or an X limited flag
       follows.
     - major
     - The first epoch after reset and after every entry into per-peer mode
       writes every entry, with marks and limits off.
     - ``cc_peer_aimd`` from random macro contents
   * - A WINDOW or PERIOD above 65,472 cycles rounds up to 1,024 epochs,
       which a 10-bit age never reaches.
     - minor
     - The epoch counts are clamped to 1,023.
     - ``cc_peer_aimd`` at 0xFFFF
   * - A committed write has no peer for its list entry, because the summary
       RAM and the append pipeline do not carry one.
     - minor
     - Six bits more in the summary RAM and the append pipeline.
     - ``rq_peer_lists`` with writes
   * - The wait bound's example took STEP for the reset floor, and the
       controller's registers and the macro area of the budget moves were
       underestimated.
     - minor
     - The example is about 530 cycles at MIN_RATE 64, ``tl_cc`` gets 1,300
       flip-flops and the moves cost 81 um2.
     - ``peer_strict_low_first``, ``make flops`` per unit
   * - The first plan for clearing an ID's bit kept the hashed buckets and
       cleared the bit at the returned grant of the ID's youngest deferred
       request. IDs 3 and 6 of port 2 share a bucket whose list is 38's.
       Once 35 is free, every new read of ID 3 still finds an older one on
       38's list, is deferred behind it because the list does not drain, and
       becomes the youngest again. Eight unmarked peers took 2,048 to 2,240
       bytes in phase 2 against 5,200 to 5,280 without marks, with that
       clear as without it.
     - critical
     - One row per port, direction and folded ID, with its own bit and list
       number in flip-flops and its youngest entry in a macro. The buckets
       go, and the per-block class and port map moves into a macro to pay for
       the 372 flip-flops more. ``tb_peer_capped_front`` checks the bucket
       order and must defer r1 with r7's ID instead.
     - ``tb_peer_many_marked_split``, which passed with a trial of the rows,
       and ``rq_ids_clear``
   * - The clear is stopped by a deferral "in the grant's cycle or the one
       after". Read as the scheduler's grant (r - 1), a deferral appended in
       r + 1 sets the bit in the cycle of the clear, the clear wins, and the
       next head of the ID is granted past a request still on a list.
     - major
     - The rule is given in cycles of ``return_i``. A ``defer_i`` of the same
       row in r or r + 1 stops the clear, which is decided in r + 1.
     - ``rq_ids_clear`` with deferrals in r - 1 to r + 2, ``IdBitSet_A``,
       ``tb_peer_many_marked_split``
   * - At eight ID bits, ID 0x12 is deferred in r while ID 0x03 of the same
       port and direction returns its youngest request. Both fold to row 3,
       the RAM returns the old word with 0x03's entry, and a check on the
       full ID lets the clear through while 0x12 is deferred.
     - major
     - The deferral check compares rows (port, direction and folded ID).
     - ``rq_ids_clear`` at eight ID bits
   * - A move is described as a deferral inside the request queue. If it
       wrote the row, then with r1 and r2 of ID 5 on P's list, moving r1 to
       port list 0 makes the row name r1, and its return clears the bit
       while r2 is still on P's list.
     - major
     - Only ``defer_i`` writes the RAM. Moves, drops, refills and loads never
       do.
     - ``rq_ids_clear`` with a moved front, ``IdBitSet_A``
   * - No check finds a bit that is never cleared. ``IdBitSet_A`` catches a
       bit cleared too early, but a bit left set, the fault behind the
       failing test, shows only as lost bandwidth.
     - major
     - ``IdBitExact_A`` checks that a set bit has a request of its row on a
       list, staged, moving or in the returned register, or that its row had
       a returned grant in the cycle before. ``BitImpliesCount_A`` and the
       bucket count checks go with the buckets.
     - ``rq_ids_clear``, ``tb_peer_many_marked_split`` and every test with
       the request queue assertions on
   * - The macro has no reset, and the plan did not say whether a row that
       was never written can be compared. It cannot, because a returned
       request wrote its row at least three cycles before its ``return_i``,
       but X from the macro would reach the bits through a compare that is
       not qualified.
     - minor
     - The RAM is read only with ``return_i`` and the compare is qualified
       by its registered valid. Assertions check that the compared word is
       known and that its row was written since reset.
     - ``rq_ids_clear`` from random macro contents and with a reset under
       traffic
   * - The plan said the bit is set exactly while the ID has anything
       deferred. It stays set one cycle after the last return, and it is
       still clear while a deferral is on its way to the append.
     - minor
     - Both windows are stated. The scheduler's forwarding of its own
       deferrals of the last two cycles covers the second, and
       ``IdBitExact_A`` allows the first.
     - ``rq_ids_clear``, ``tb_peer_many_marked_split``
   * - The clear's flip-flops and macro were left out of the flip-flop plan
       and the macro table.
     - minor
     - The rows are 1,044 flip-flops and one macro, 372 more than the
       buckets, and the per-block class and port map goes into a macro. On
       the 8,160 that ``make flops`` gives for the request queue as built,
       that comes to about 7,890 against a budget of 7,950.
     - ``make flops`` with the rows in

Peer list picker review
-----------------------

A test of the wait bound of the Per-peer congestion control chapter showed
that peer lists were staged only one front every three cycles, and every
four beside class traffic, where the bound counts on one every two. The plan
to pick the next list in the cycle the staged front leaves, with a second
refill slot, was reviewed before the RTL by an engineer who had not written
it. The review found one blocker and five changes, all taken into the
design. Its cases and their tests are below.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The staged list keeps its ready bit until its front leaves, so it
       could be picked again in its own leave or drop cycle.
     - major
     - The staged list is left out of the search.
     - ``rq_peer_lists``, ``rq_peer_link_reuse`` (both fail with the mask
       removed), ``PickNotStaged_A``
   * - Picking in the leave cycle put the late load decision of the
       deferral module into the staging register's enable and the port busy
       compares.
     - major
     - The bypass and the picked peer's register use only the search and
       flip-flops. The late stage action reaches only the registered pick.
     - ``make pnr`` of ``tl_req_queue`` (timing)
   * - A move with nothing found in its own cycle cost one more cycle.
     - minor
     - The moving cycle counts as a leave.
     - ``rq_peer_drain_bound`` per-turn figures
   * - A front dropped for its peer in the cycle another list is picked.
     - minor
     - The dropped list is masked in that cycle and keeps its head word.
     - ``StageOnce_A`` in every request queue test, ``rq_peer_drop_pick``
   * - The search base after a drop or move passes the list that did not
       load, so a limited list goes to the back.
     - minor
     - As planned.
     - ``rq_peer_drain_bound``, ``tb_peer_one_congested``
   * - Two fronts could target the refill register in the cycle the first
       refill completes, and a lost refill leaves its list busy for good.
     - critical
     - The two refill slots are a FIFO, and the queued slot always moves
       first. Every list that holds requests and is not ready is in exactly
       one slot.
     - ``RefillTracked_A``, ``RefillsDistinct_A`` in ``rq_peer_lists`` and
       ``rq_peer_link_reuse``
   * - A refill dropped in its grant cycle leaves its read in flight, which
       a later edit could pair with the queued entry.
     - minor
     - The done refill must be the one granted a cycle before.
     - ``RefillRead_A``
   * - The queued refill could read the link word of an entry that was
       returned, freed and enqueued again with a new successor.
     - blocker
     - The queued read is requested in the fetch cycle of the first, and
       the deferral module counts it in its refill request. A moved front
       waits until a refill can start at once, because the next append to
       its port list rewrites its link word.
     - ``rq_peer_link_reuse`` (3 or fewer free headers for most of 30,000
       cycles, refill read at most 2 cycles after a load, link word
       rewritten 17 or more cycles after), ``LinkKept_A`` and
       ``MoveNotQueued_A`` in the request queue testbenches
   * - An append to a list whose leaving front sits in the queued slot.
     - major
     - The leaving-tail rule also compares the queued entry. A later proof
       showed that no append can meet a queued refill in the block, so the
       compare is a safeguard (see the known issues).
     - ``NoAppendWhileQueued_A`` in every request queue test,
       ``rq_peer_queued_append``
   * - A list emptied and refilled while its refill is queued.
     - minor
     - The direct append clears the slot.
     - ``RefillTracked_A``, ``rq_peer_append``
   * - The tail compare of the queued entry adds a level to the path from
       the tail RAM to the head RAM's write enable.
     - minor
     - None needed if the unit meets timing.
     - ``make pnr`` of ``tl_req_queue``
   * - A speculative head RAM read could meet a write of the same list.
     - minor
     - A written list is not ready or is masked.
     - ``HeadReadNotWritten_A`` on every read enable,
       ``InFlightNotWritten_A``
   * - Link down with a refill queued.
     - minor
     - The queued slot is reset with the others and refills go on while
       the link is down.
     - ``tb_peer_link_events``
   * - Two refills outstanding slow a list's next turn.
     - minor
     - Measured, 16 cycles per turn with eight lists, quiet and beside
       class traffic.
     - ``rq_peer_drain_bound``
   * - Per-ID rows with loads every two cycles.
     - minor
     - Loads still wait for the returned-head register's grant, the rate
       port lists already had.
     - ``rq_ids_state``, ``rq_ids_clear``, ``rq_peer_id_order``

Stall ages while nothing can go
-------------------------------

A Verilator run of ``tb_isolation_two_stalled`` showed that two ports that
stall together can hold every class head with every deficit short of its
head. No class is then eligible, no DRR round ends to refill a deficit, no
held head is due, the ports stop ageing and every class waits for its
watchdog threshold. The fix counts a held head of a class in scope and under
its limits as due while no class is eligible and under its limits (a
contender, in the Scheduler chapter). It was made to the RTL first, because
the freeze was found in a test, and then reviewed by an engineer who had not
written it.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Two ports stalled together, every class head held, every deficit
       short. Every class waits for its watchdog.
     - critical
     - Held heads are due while there is no contender.
     - ``sched_two_stalled_short`` (fails with the old rule),
       ``tb_isolation_two_stalled`` (seed 1 fails with the old rule on
       its new check of WD_EXPIRIES)
   * - The scheduler bench's model took the same new term as the RTL, so
       the existing tests could not tell whether the rule is right.
     - major
     - Directed tests check observable ages and deferrals.
     - ``sched_two_stalled_short``, ``sched_two_stalled_contender``
   * - A port held at its caps beside a contender must still never age
       from a short head.
     - major
     - The old rule applies while any class is a contender.
     - ``sched_two_stalled_contender``, ``tb_review_strict_busy_port_drr``,
       ``tb_drr_shares_one_port``
   * - Strict priority, FIFO mode, per-class limits and per-peer limits.
     - minor
     - The term is redundant in strict priority, outside the FIFO branch,
       and gated by the class limits. Heads to limited peers are never
       contenders.
     - ``tb_isolation_modes_strict``, ``tb_isolation_modes_fifo``,
       ``tb_isolation_modes_cc``, ``sched_peer_defer``,
       ``tb_isolation_peer_shared``
   * - With no contender for other reasons (every class over its limits,
       every head short of a tag or room, every head of a limited peer), a
       port that takes a response less often than once in eight cycles
       while held now ages sooner.
     - minor
     - None. The Port isolation chapter already says such a port is
       deferred like a stalled one.
     - Measured in a copy of a write test with a memory latency of 2,000
       cycles: deferrals 1,117 against 1,080 at x1 and 1,103 against 944
       at x4, with the same bytes per cycle. Listed in the known issues.
   * - The chapter and the RTL comment said "no class can be granted at
       all", although expired classes, the returned head and deferrals can
       still go.
     - minor
     - Reworded, and the Scheduler chapter defines a contender.
     - none needed
   * - The deferral models make every class due in every cycle, so they
       cover the old and the new rule alike.
     - minor
     - None.
     - ``make model``

Request queue minimums review
-----------------------------

The plan to limit RQ_MIN so that the minimums leave 16 headers and 16 blocks
shared, to grant a class's own minimums while the shared pool is over its
cap, and to check the shared caps from the settings alone was reviewed before
the RTL by an engineer who had not written it. The review found one major
case and three minor ones, all taken into the design or the documents.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - With 16 shared headers, single reads of a class without minimums on
       two ports keep the shared use and the charges in flight above zero,
       so a read of 16 pieces of another such class never fits.
     - major
     - One side whose burst is on offer within its port caps is followed.
       After 32 cycles no other side draws on the shared pools that it is
       short of.
     - ``rq_shared_wait``, and ``tb_rq_accept_writes`` for a waiting side
       that holds back only the pools it lacks
   * - A stalled port can hold the whole shared pool of 16 headers, and every
       burst of another port that needs shared headers then waits as long
       as the stall.
     - minor
     - None in the logic. The Register Map states how far the shared pools
       must exceed one port's caps.
     - none needed
   * - The planned 32 flip-flops of the limit took the register block over
       its budget of 2,760.
     - minor
     - The room of the class that PADDR addresses is summed and registered
       in every cycle, 16 flip-flops.
     - ``make flops``
   * - The plan left out the documents and the request queue bench, which
       drives the minimums itself.
     - minor
     - The Register Map, the Interface Specification and the Request queue
       chapter give the limit. The bench keeps 16 headers and 16 blocks
       shared, and the queue asserts it.
     - ``rq_min_random``, ``MinimumsLeaveBurst_A``
   * - Built design. The waiting burst holds back only the pools it was short
       of in the cycle before, so with 16 shared headers and 16 shared
       blocks, single writes and single reads of other ports could refill
       the two pools in turn and a 4 KiB write would never fit.
     - major
     - Every pool that the waiting burst has been short of stays held back
       until it goes.
     - ``rq_shared_wait_mixed``, which passes with and without the fix,
       because in it a 16-piece burst is short of both pools in every cycle
       (see the known issues)
   * - Built design. A stalled port that holds a 16-header shared pool also
       costs every other side its open grants behind a due waiting burst.
     - minor
     - None in the logic. The Register Map states the condition on the pool
       sizes and the port caps.
     - none needed


Deferred list drain review
--------------------------

The deferral rules of release 1.1 have two faults. A list front held by its
class's or its peer's limit, at a rate of 0 or close to it, never returns and
holds its whole port behind it. And a head of an ID or port with a busy list
is deferred behind it in every cycle in which the list does not drain, so an
ID that keeps issuing keeps its list busy for good, after per-peer mode is
left or at a port held at its caps. The plan for the return and wait rules
that mend them was reviewed before the RTL by an engineer who had not written
it. The review found five major and two minor cases, all taken into the
design, and the fixes below are those of the built design.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A busy list that ages its port only while it cannot return its front.
       A port that takes R in one cycle of eight loses that age as fast as it
       gains it, so its heads wait for the whole drain of up to 128 reads,
       and every read class of the other ports stops about 2,300 cycles, or
       past 12,000 with the caps raised.
     - major
     - A waiting head goes behind its busy list once its class has expired,
       so no class waits past its threshold behind it, or once the list does
       not drain and its port has aged to PORT_WAIT, where a stuck list holds
       the age. A count of cycles without a return, or without a response
       taken, does not serve, because a port at its caps behind a long memory
       latency under contention goes more than 32 cycles without either. Its
       capped heads would then be deferred and returned past the cap for good
       (class 7 at 327 KiB in 30,000 cycles against 104 KiB).
     - ``sched_busy_wait``, ``tb_defer_mode_left``,
       ``tb_review_capped_class_return``, ``tb_peer_moved_port_stall``
   * - Port list fronts that ignore their peer's limit return a whole list to
       a peer at its floor, and the peer's level stops at -4,096 bytes, so
       about 26 KiB of its debt is lost.
     - major
     - In per-peer mode a port list front waits for its peer, and the
       watchdog of held fronts bounds that wait. The heads of its port go
       behind such a list at once, since a limit holds it. Heads that waited
       for it instead held the other ports' classes at 0.83 of their rate in
       ``tb_peer_port_list_limited``.
     - ``tb_peer_port_list_limited``, ``rq_defer_limited``
   * - A capped class's port list fronts return at once. With a cap of 0 the
       class's 16 reads on a stalled port's list go past the cap, and the
       case "Deferred requests of a capped class return above DRR" of the
       port isolation review comes back.
     - major
     - Kept in a bounded form. Port list fronts return whatever their class's
       limits, because a class at rate 0 would otherwise hold its port's
       whole list for a threshold per front. The returns charge the buckets
       in full and the max-rate and congestion levels hold the debt of every
       queued request, so the cap holds over long windows (Tartu-LSL
       Specification, Port isolation and deferral, Return).
     - ``tb_review_capped_class_return`` (30,000-cycle window within its
       bound), ``tb_defer_capped_front``
   * - The deeper floor applied to the min-rate bucket as well, so a class
       that ran alone above its minimum for a while got no min-rate grant
       for about 23,700 cycles after.
     - major
     - Only the max-rate and congestion levels go down to the debt of every
       queued request. The min-rate level keeps its floor of -512 bytes.
     - ``sched_min_rate``
   * - With more than 32 lists that drain, the round robins delay a due
       front past the requirements' threshold plus 64 cycles.
     - major
     - The peer picker searches the lists with a due front first, and a due
       staged front loads ahead of the port lists.
     - ``rq_peer_front_due`` (every class due); no test with 64 lists
       draining at once
   * - The watchdog and the scheduler have no flip-flops left in their
       budgets for the new counts.
     - minor
     - The budgets of ``tl_watchdog`` and ``tl_sched`` are planned again
       within the 60,000 of the block (Tartu-LSL Specification, Flip-flop
       budget).
     - ``make flops``
   * - The head r2 behind a moved front on a stalled port's list waits until
       the port ages to PORT_WAIT, so the case "A read moved from P's list to
       port list 0 while port 0 holds R low" comes back.
     - minor
     - In per-peer mode a head of a busy port list that does not drain is
       deferred at once. Moves keep port lists busy under ordinary
       saturation too, and heads that waited there held class 1 of ports 1
       to 3 at 0.80 of its rate in ``tb_peer_capped_front``.
     - ``tb_peer_moved_port_stall``, ``tb_peer_capped_front``
   * - Built design. A deferral of an expired class's head restarts the
       class's watchdog, so with PORT_WAIT at 65,535 and class 2 holding
       three heads of port 0 ahead of port 1's reads, port 1 waits about
       three thresholds with no class 2 grant.
     - major
     - A deferral of an expired class's head leaves the class expired until
       its next grant (Tartu-LSL Specification, Scheduler, Watchdog).
     - ``sched_expired_defer`` (fails without the fix)
   * - Built design. In per-peer mode every busy port list defers its port's
       heads at once, so a port that recovers from a stall while its master
       keeps issuing sends everything through its list, above DRR, and
       DEFER_STATUS stays set.
     - major
     - None in the logic. Waiting on a list that drains in per-peer mode
       held the other ports' classes at 0.80 of their rate under ordinary
       saturation (row above). Listed in the known issues.
     - ``tb_defer_mode_left`` (the lists empty once per-peer mode is left)
   * - Built design. A port that takes one response in eight cycles never
       reaches PORT_WAIT, so its heads wait for the whole drain of its list.
     - major
     - Bounded by the expiry rule: a waiting head goes behind the list once
       its class has expired. Listed in the known issues.
     - ``sched_busy_wait``, ``sched_expired_defer``


Faults found in the released design
-----------------------------------

A reading of release 1.1 against its documents found the faults below. They
are slips in the RTL rather than in a plan, so each is mended at its cause
without a plan review. The request queue minimums and the deferred list drains
of the same reading are in the two sections above.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A write of port 0, ID 1 is held at the far end. An AtomicLoad of ID 1
       waits at the AW head for it, and a read of ID 1 accepted 50 cycles
       later goes out first. Its R beat reaches the master where the
       atomic's original value is due, also when the atomic is refused.
     - critical
     - Every queued read counts the atomics of its ID that AW took before
       it and still holds, and waits while its count is not zero. An atomic
       waits for a queued read of its ID that is older. A read taken in the
       same cycle as an atomic counts as the older.
     - ``tb_atomic_read_order``, ``ingress_atomic_order``
   * - An AtomicCompare of 2 bytes at 0x...1041 leaves the memory master as
       INCR with strobes on 0x41 and 0x42, where AXI5 requires WRAP and
       strobes on the window 0x40 and 0x41.
     - critical
     - The target strobes the window aligned to the outbound size, and the
       memory master issues WRAP for an AtomicCompare whose address is not
       aligned to its outbound size.
     - ``tb_atomic_compare_upper``, ``unpack_mixed``, ``target_random``
   * - A refused write and a refused read of one port accepted in the same
       cycle count one in LOCAL_ERRORS.
     - minor
     - The ingress reports a count of 0 to 2 per cycle.
     - ``tb_local_errors_same_cycle``, ``ingress_split``
   * - A read of CC_PEER_RATE in the APB transfer right after a write of
       CC_PEER_INDEX shows VALID with the rate of the previous peer.
     - minor
     - VALID is shown only while the registered index equals the written
       index, from the first cycle of the new index.
     - ``tb_peer_rate_index``, ``cc_peer_window``
   * - With B held and PORT_WAIT at 4,096, ports 1 to 3 keep 0.77 of their
       rate after port 0's write list turns busy.
     - major
     - Not mended. The drop is the same with IDs that keep one class, so it
       does not follow a changed class mix. The held phase stops the other
       ports' writes of the held classes for up to PORT_WAIT counted cycles,
       and when their masters issue reads only after their writes, the
       request queue comes out of it shared differently and the loss stays
       after B is released. The two ways it costs the other ports, the
       traffic that avoids it and the changes tried are in the known issues.
     - ``tb_isolation_long_wait_one_class``,
       ``tb_isolation_long_wait_one_class_short_lanes``,
       ``tb_isolation_long_wait_two_classes_max`` (failing),
       ``tb_isolation_b_long_wait``, ``tb_isolation_b_long_wait_mixed``

Waiting burst passes review
---------------------------

A waiting burst of the request queue became due after 32 cycles of waiting,
also when the other ports' bursts only took turns with it at a full block
pool, and it then held back the other ports' draws on every pool it had
lacked. While a stalled port's caps left the shared blocks just full, that
cost the other ports part of their rate. The plan to count the times it is
passed over instead of cycles was reviewed before the RTL by an engineer who
had not written it. The review found one critical, two major and four minor
cases. All were taken into the design, the tests or the documents.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - With the link held and the shared headers full, the four AW sides
       keep 64 shared blocks aside for open grants that need a header token
       and can never be made. Class 5 takes 36 of the 44 writes its
       minimums allow, because the followed AR side is never passed over
       and so never clears the open grants.
     - critical
     - No blocks are set aside for AW sides while the header budget has no
       whole 16. Shares of header tokens that AR sides use first are left,
       and listed in the known issues.
     - ``tb_space_min_own_first_writes``
   * - One draw on the pool that holds the waiter opened the gate for the
       rest of the follow, so the header shares of the open grants counted
       in every cycle again. A write of four pieces beside single writes
       with no block coming back became due and stopped every read.
     - major
     - Each draw on a pool that the waiter lacks opens the gate for one pass
       only.
     - ``rq_shared_stuck``
   * - The planned unit test failed on the present design only where blocks
       never come back, which stands for the link being down, and not for
       the loss of rate.
     - major
     - The scheduler grants at a fixed rate, and a phase with blocks coming
       back slowly asks ports 1 to 3 to take 0.95 of the grants. Counting
       cycles, they took 0.88 to 0.94.
     - ``rq_shared_turns``
   * - An assertion planned to require another side's draw for every pass
       compared the mask of the other sides with zero before the AND, so it
       would have fired on legal passes.
     - minor
     - The assertion as built counts those cycles with the parentheses in
       place.
     - ``DueAfterPasses_A``
   * - The shares of the open grants counted as passes in the three cycles
       after an RQ_MIN write, in which nothing is granted.
     - minor
     - The shares count only while no settings are being taken over.
     - none needed
   * - The plan added hand-picked rows to the mutant table.
     - minor
     - No row was added. Each part of the rule was dropped in a copy, and a
       registered test failed for every part except the round robin losses
       and the settling condition. Without the flags that let a draw on one
       pool count against an earlier draw on the other, no unit test fails
       but two top-level isolation runs do (see the known issues).
     - ``rq_shared_*``, ``tb_space_min_own_first_writes``
   * - The bound checked by ``rq_shared_wait_small`` (10,032 cycles) was 30
       to 50 times the wait.
     - minor
     - A bound derived for the test's traffic, 496 cycles.
     - ``rq_shared_wait_small``

Long PORT_WAIT review
---------------------

The cause of the loss after a B stall at a PORT_WAIT above its reset value
was reviewed by an engineer who had not looked for it, against the registered
long-wait tests and variants of their traffic. The review found the cases
below. None of them is mended in the RTL, and the known issues carry the cause.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The cause named the request queue alone. With reads of ports 1 to 3
       that do not wait for their writes and at most 40 outstanding per port,
       the same stall keeps 0.964 to 0.983 of their rate in the stall and
       0.965 to 1.024 after it, at both lane delays.
     - major
     - The known issue names the traffic that shows the loss (reads issued
       only after the previous write was taken, with no bound on outstanding
       reads) and the traffic that avoids it.
     - a testbench variant outside the registered tests
   * - The cause took the split of the stalled port's queued reads as the
       loss at both lane delays. With 135-cycle lanes the stalled port keeps
       10.9 bytes per cycle, the four ports together fall from 49.6 to 45.9,
       and at 1,024 the split comes back after the release.
     - major
     - The known issue gives two mechanisms: with long lanes the DRR round
       held open by the stalled port's reads at its PORT_CAP, with short
       lanes the split that nothing brings back.
     - ``tb_isolation_long_wait_one_class``,
       ``tb_isolation_long_wait_one_class_reset``,
       ``tb_isolation_long_wait_one_class_short_lanes``
   * - Closing the loss by a rule in the interface that isolation holds only
       while the other ports' queued entries are not displaced would weaken
       the requirement to fit the result.
     - major
     - The interface and the specification keep their rule. The failing runs
       are listed as known failures, and the loss as a weakness.
     - ``tb_isolation_long_wait_*`` (failing)
   * - The writes of each other port were given as 16 in the counts of the
       cause. Each port holds about 31 writes of one block each, about 16 in
       each of classes 1 and 3.
     - minor
     - Corrected in the figures of the known issue.
     - counters in a copy of the RTL
   * - Port 0's reads were thought to be deferred at 1,024 and not at 4,096.
       Every run at both values defers exactly port 0's 32 writes and no
       read.
     - minor
     - None needed. The known issue states that the stalled port is
       deferred only for its writes.
     - ``tb_isolation_long_wait_one_class``,
       ``tb_isolation_long_wait_one_class_reset`` (32 deferrals in all)

Port lists in per-peer mode
---------------------------

The plan to keep a port's reads to free peers going while its port list waits
for a limited peer was reviewed before its RTL was written. The reviewer ran
two cases of their own in the peer list bench against a prototype. The
registered test ``tb_peer_capped_port_list`` then showed a second regime, and two rules were added for
it, the peer-first list choice and the return of a stalling port's list past
its peers. Those two were reviewed by a second engineer while their RTL was
being written, and the last three rows come from that review.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A class becomes due while every port list has a front of it to a
       limited peer. Each front claims its peer at once, and after the first
       load has cleared the due state the others still load past their
       peers' limits, so a peer at rate 0 gets more than one request of the
       class per threshold.
     - major
     - A claim is made only while peer limits are on and the front's own
       peer is free. A due front is released by the due state alone.
     - ``LoadPeerFree_A``, ``rq_peer_front_due``
   * - A claimed front loads after its peer is limited again and counts as
       taken past its limits, so the held-front count of its class restarts.
       A class with fronts claimed more often than once per threshold never
       becomes due, and a front of that class held for good on another list
       waits without bound.
     - major
     - Only a load that needed the due state raises ``front_taken``.
     - ``rq_peer_front_due``, ``tb_peer_capped_front``
   * - The candidate of a passing head was written so that the pass flag
       bypassed the ID flags, which left the order to the row bit alone.
     - major
     - The pass only widens the port test; the ID flags keep holding a head
       whose ID has deferred requests or a deferral in flight.
     - ``sched_peer_pass``, ``rq_peer_id_order``, per-peer model
   * - The pass adds one level after the list select on the way from a
       head's input to its candidate.
     - minor
     - Measured once with ``make synth`` on the whole block.
     - ``make synth``
   * - The bound of requests past a peer's level left out the returned head.
     - minor
     - The bound is 13 requests of 256 bytes, 3,328 bytes.
     - Tartu-LSL Specification, Per-peer congestion control, Grant levels
   * - ``tb_peer_capped_port_list``. Port 3 at PORT_CAP 8 lines takes fewer than one
       line in eight cycles, so it ages to PORT_WAIT and every read of it goes
       through its read list. A read to the limited peer at the list's front
       then stops the reads to the free peer behind it (0.50 to 0.55 of their
       rate with the pass alone).
     - major
     - A head whose peer is limited at its pop goes to a peer list, and the
       list of a stalling port returns its fronts past their peers while
       the peers' levels are at -2,048 bytes or above.
     - ``tb_peer_capped_port_list``, ``sched_port_wait_peer``
   * - After a stall the list of a stalling port returned its fronts past
       their peers until the port's age fell below PORT_WAIT / 4, whatever
       the peers' levels. A peer at rate 0 took 8,192 bytes in 3,000 cycles
       at PORT_WAIT 1,024 and 10,496 at 4,096, against 5,120 that the model
       allows.
     - major
     - A stalling list goes past a limited peer only while the peer is not
       deep (level at -2,048 bytes or above), which bounds it to two
       requests below that mark.
     - ``tb_peer_stall_return_floor``, ``tb_peer_stall_return_floor_long``,
       ``LoadPeerFree_A``, ``cc_peer_bucket``
   * - A stalling list's front was left out of the held-front count even when
       its port had no room for it, so the count of its class could restart
       at every stalling spell and the front wait past the threshold.
     - minor
     - The front counts as held while its peer is limited, and its load past
       the peer under the stall rule still does not restart the count.
     - no test that fails without it
   * - With the port list empty early in a stall, a deferral whose peer
       turned limited after the scheduler's flag, or a staged front dropped
       after its pick, makes the list look busy for a cycle or two and
       restarts the port's stall age.
     - minor
     - Not changed. Listed in the known issues.
     - none

Shared class split review
-------------------------

Three plans to give the shared class lists one split after a B stall were
reviewed by engineers who had no part in them. None is built (see the known
issues, weakness on held heads). Their findings stand for any later plan.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Held classes keep the round only beside a contender of their own
       port. Port 0 at its PORT_CAP with classes 0 and 3 at quanta 255 and 1,
       and a busy class on port 1: rounds end on port 1's class and refill
       class 3, which takes 0.059 of port 0's bytes against 0.0039.
     - major
     - A round may end past a held class, but the classes of its port and
       direction get no quantum while it has deficit left.
     - ``tb_review_strict_busy_port_drr_other``
   * - A class taking the head of a port it has not served first delays the
       fill of a bursty port's PORT_CAP by a stall, and its first deferral
       misses the bound of the chapter's first example.
     - critical
     - The rule is not taken.
     - ``tb_review_bursty_r``
   * - A choice between a class's read and write heads cannot act when one
       read list holds the reads of several ports.
     - major
     - A mend must act on a port's share of a list.
     - ``tb_isolation_ordered_masters_shared_reads``
   * - A cap on how far one port's headers of a class lead the others'. One
       burst of another port joining a class that port 0 had to itself stops
       port 0's AR side until 200 reads of that class are granted, and under
       strict priority for good. A crowded side also loses its waiting-burst
       passes.
     - major
     - Refuse only while another port's burst of that class is on offer,
       with hysteresis, and keep the pass count of a crowded side.
     - none, not built
   * - A round ends in every cycle when every contender is kept from its
       quantum, and classes waiting for tags are refilled each cycle.
     - major
     - A round ends only when a contender in scope can take a quantum.
     - none, not built
   * - The release check has only a lower bound, so a split moved the other
       way passes.
     - major
     - Not changed. The test reports the rate of every port in every window.
     - ``tb_isolation_ordered_masters``
   * - Held classes never keep the round, with the refill hold of their
       port. In strict priority port 0's reads enter the shared read lists
       and are held there when R is held, the write IDs of ports 1 to 3
       drain and come back in classes 5 and 7, which the strict groups serve
       last. Ports 1 to 3 keep 0.811 to 0.898.
     - critical
     - The rule is not taken.
     - ``tb_isolation_shared_blocks_strict``
   * - The same rule with 5-cycle lanes. Port 0 reads more in the B stall and
       ports 1 to 3 keep 0.809 to 0.864.
     - critical
     - The rule is not taken.
     - ``tb_isolation_shared_blocks_short_lanes``
   * - With the same rule the ordered-masters traffic moves from its
       reference window to another split with no stall at all, so a pass or
       a failure of the ordered-masters test can follow the start and not
       the stall.
     - critical
     - A run of the same traffic without a stall, with the same windows, is
       registered beside the test and must hold its reference.
     - ``tb_isolation_ordered_masters_no_stall``
   * - The refill hold lies on the scheduler's grant path behind the
       direction select of every class pair and costs 55 ps in the unit
       synthesis. Registered one cycle late it breaks the quantum share of
       a port at its cap (0.053 against 0.0039).
     - major
     - The rule is not taken.
     - none, not built
   * - Grants for one burst made by direction lose isolation with 5-cycle
       lanes (0.891 to 0.896 alone).
     - major
     - The rule is not taken.
     - none, not built
   * - A lead cap that refuses a port while another port offers a burst of
       the class also refuses it for the stuck offer of a stalled port, so
       the stalled port bounds the other ports' share of its classes.
     - major
     - Count only offers within the offering port's caps and not from a
       port whose list of that direction is busy.
     - none, not built
