Known issues
============

Each line is a failing test, a missed target, a feature not yet built or a
weakness found by a test, a review or by reading the design, with its reason.
Failing tests are also listed in ``dv/known_failures.txt``, which lets
``make test`` run them without failing.

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - Test
     - Reason
   * - ``tb_defer_return_rate_zero``
     - WD_EXPIRIES[3] does not rise, because every class 3 read returns with
       port 0's read list past the cap and none waits for the class watchdog.
   * - ``tb_defer_return_max_rate_one``
     - The same as ``tb_defer_return_rate_zero``, with MAX_RATE 1.
   * - ``tb_defer_return_cc``
     - The same as ``tb_defer_return_rate_zero``, with class 3 cut to rate 0
       by congestion control.
   * - ``tb_isolation_long_wait_one_class`` (seeds 1 and 2)
     - With B of port 0 held at PORT_WAIT 4,096, ports 1 to 3 keep 0.815 and
       0.814 of their rate in the stall, against the 0.90 the test asks, and
       0.932 and 0.995 after B is released. The cause is in the weakness on
       held heads below.
   * - ``tb_isolation_long_wait_one_class_short_lanes`` (seeds 1 and 2)
     - The same with 5-cycle lanes: 0.731 and 0.745 in the stall, 0.828 and
       0.858 after the release.
   * - ``tb_isolation_long_wait_one_class_reset_short_lanes`` (seeds 1 and 2)
     - The same at PORT_WAIT 1,024: 0.878 and 0.881 in the stall, 0.933 and
       0.937 after the release. With the reset lane delay the test passes.
   * - ``tb_isolation_shared_blocks_short_lanes`` (seed 1, in the Verilator
       build of ``make coverage`` only)
     - Ports 1 to 3 keep 0.872 of their rate during port 0's B stall, against
       the 0.90 the test asks. The same seed keeps 0.909 in ``make test`` and
       seed 2 keeps 0.906 and 0.920, because the two simulators draw other
       random streams from one seed. Port 3 falls to 7.6 bytes per cycle
       while ports 1 and 2 keep about 13.8, the uneven shares of the weakness
       below.
   * - ``tb_isolation_long_wait_two_classes_max`` (seeds 1 and 2)
     - The same at PORT_WAIT 65,535 with two classes on every ID of ports 1
       to 3: 0.705 and 0.830 in the stall, 0.715 and 0.810 after the release.
   * - ``tb_isolation_ordered_masters`` and its ``_two_qos`` runs (seeds 1
       to 4)
     - Ports 1 to 3 issue a write and a read in turn from one queue, adding a
       burst while a channel has fewer than six waiting and fewer than 24
       wait in all. With B of port 0 held at the reset PORT_WAIT they keep
       0.868 to 0.913 of their rate in the stall and 0.892 to 0.938 after the
       release, against 0.90 and 0.95. The cause is in the weakness on held
       heads below.
   * - ``tb_isolation_ordered_masters_wait4096`` (seeds 1 and 2) and ``_max``
     - The same at PORT_WAIT 4,096 and 65,535: 0.756 to 0.816 in the stall,
       0.698 to 0.871 after the release.
   * - ``tb_isolation_ordered_masters_two_qos_wait4096`` (seeds 1 and 2) and
       ``_two_qos_max``
     - The ``_two_qos`` traffic at PORT_WAIT 4,096 and 65,535: 0.694 to 0.756
       in the stall and 0.731 to 0.871 after the release. In the stall port
       3 keeps 0.423 to 0.485 of its own rate before the stall, while ports
       1 and 2 keep 0.827 to 0.897 of theirs.
   * - ``tb_isolation_ordered_masters_quanta`` and ``_quanta_two_qos`` (seeds
       1 and 2)
     - The traffic of ``tb_isolation_ordered_masters`` and its ``_two_qos``
       runs with QUANTUM0 0x05060707, QUANTUM1 0x12061708 (quanta of 7, 7,
       6, 5, 8, 23, 6 and 18) and WD_THRESHOLD 5,093. Ports 1 to 3 move
       about 33 bytes per cycle before the stall, against 43 with the reset
       quanta. They keep 0.914 to 0.952 in the stall, which meets the 0.90,
       but only 0.808 to 0.880 in the first window after the release, against
       0.95. Seed 2 of the one-QoS run stays under 0.95 in all four windows
       (0.808 to 0.947), and the other runs reach it by the third or second.
   * - ``tb_isolation_ordered_masters_shared_reads`` and ``_shared_reads_long``
       (seeds 1 and 2)
     - Port 0 reads in the other ports' read classes and writes in their
       write classes. With 5-cycle lanes 0.905 to 0.943 after the release, with
       the reset lanes 0.876 and 0.878 in the stall, where port 3 falls to 15.0
       bytes per cycle.
   * - ``tb_isolation_ordered_masters_each_*`` (``_wait16``, ``_wait4096``
       seeds 1 and 2, ``_max``, ``_two_qos`` seed 3)
     - Masters that add a burst only while both channels have fewer than six
       waiting: 0.829 to 0.865 in the stall at 4,096 and 65,535, and 0.840 to
       0.949 after the release. At PORT_WAIT 16 port 0's reads are deferred
       before the stall as well, and the other ports keep 0.909 to 0.913
       after it.
   * - ``tb_isolation_ordered_masters_wait16`` (in the Verilator build of
       ``make coverage`` only)
     - At PORT_WAIT 16 the reads of busy ports are deferred in ordinary
       traffic. In that build port 1's read list is still busy 100,000 cycles
       after the release, where the test waits for every list that was not
       busy before the stall to empty. It passes in ``make test``.
   * - ``tb_isolation_ordered_masters_no_stall_wait16``
     - The ordered-masters traffic at PORT_WAIT 16 with no stall. During the
       run the rates switch to a second level, where ports 1 to 3 move more
       and unevenly (about 20.6, 18.5 and 16.4 bytes per cycle against 17.5
       each) and port 0 less, after a window in which port 0 falls to about
       0.7 of its reference rate. In ``make test`` the switch comes in the
       first window after the reference: ports 1 to 3 move 1.179 of their
       reference rate there and 1.050 to 1.059 in the other six, of which
       only the last stays under the ceiling of 1.05, and port 0 moves 0.715
       in the first window and 0.916 to 0.930 after it, against a floor of
       0.90. In the Verilator build of ``make coverage`` the first four
       windows are within the bands and the switch comes in the fifth (1.174,
       1.081 and 1.061 for ports 1 to 3 in windows 5 to 7, 0.680 and 0.878
       for port 0 in windows 5 and 6). The stalled run at PORT_WAIT 16
       (``tb_isolation_ordered_masters_wait16``) keeps 1.186 in the stall and
       1.048 to 1.062 after the release in ``make test``, close to the levels
       of this run.

The three ``tb_defer_return`` tests expect the class watchdog to serve class 3, but the port
list returns its fronts whatever their class's limits (Tartu-LSL
Specification, Port isolation and deferral, Return). Their other checks pass
in ``make test``, among them the drain bound, the answers and the class
waits (331 cycles at most against 1,064).

Missed targets and unmeasured figures
-------------------------------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Status
   * - routed layout of every unit with no negative slack at either corner,
       and equivalence of each routed netlist (``make pnr``)
     - Every unit is routed with no unrouted net and no router DRC violation.
       Eleven of the twelve units have no negative slack at either corner,
       and ``tl_sched`` misses setup at WC (next row). Every routed netlist
       is proved equal to its RTL. Some units keep less setup slack at WC
       than the 222 ps that synthesis aims for: ``tl_req_queue`` 80 ps and
       ``tl_tracker`` 199 ps. The hold slack at BC is
       thin in ``tl_retry`` (8 ps), ``tl_target`` (10 ps), ``tl_cc``
       (14 ps), ``tl_tracker`` (15 ps), ``tl_req_queue`` (17 ps) and
       ``tl_flit_unpack`` (19 ps).
   * - hold slack of the whole block laid out flat (``make pnr-top``)
     - Met at both corners, but thin at BC: 12.84 ps into the receive
       staging register file of ``tl_retry``, 23.28 ps from ``tl_tracker``
       into the mark register of ``tl_cc``, 23.96 ps from ``tl_flit_unpack``
       into the target's header FIFO and 24.23 ps from ``tl_flit_pack`` into
       the replay RAM of ``tl_retry``. Setup at WC keeps 165.75 ps. The block meets setup only with the request queue's
       macros in the order of the floorplan script, and missed by 67.79 ps
       at WC with the order that its submodule names gave.
   * - ``tl_sched`` laid out on its own with no negative setup slack at the
       slow corner (``make pnr``)
     - Missed by 155.70 ps at WC after layout. Hold, the BC corner, routing,
       router DRC and equivalence pass. The latest path runs from a class
       head's input, which the unit constraints give 30% of the period,
       through the due rule to the stalling flags. The path from a head's
       registers to ``grant_o`` passes the per-port holds, the held-by-port
       flags, the port list masks and the returned and deferral levels, and
       in per-peer mode the head flags and the compare of each head's port
       and ID with the deferrals of the last two cycles. The path to the
       stall flags also takes the eligibility of every class.
       Two attempts in the RTL of the held-head logic took
       unit synthesis from 168 ps to 149 ps short of its 222 ps margin, and a
       third, which registered the deficit compares a cycle ahead from the
       request queue's offered heads and the port and ID matches of the grant
       in flight (with the grant pipeline model extended and its new switches
       shown to fail), reached 125 ps short and was not kept, because the
       registered matches did not predict the next heads and the grant path
       tests failed. The compare of a head's ID bits with the deferrals and
       the grant in flight could be done in the request queue and registered
       with the head flags, as ``id_deferred`` already is, which would take the ID
       bits off the path; it was not tried. The whole block, laid out flat, meets the
       clock at both corners (``make pnr-top``), so the miss is that of the
       unit's port budgets, not of the block.
   * - flip-flops outside SRAM macros at eight ID bits, under 60,000
       (``make flops FLOPS_ID_WIDTH=8``)
     - Missed with 105,768. The ingress and the tracker keep state for every
       AXI ID, 1 << ``AxiIdWidth`` entries, so eight ID bits take 16 times as
       many entries as four. ``tl_ingress`` has 39,852 flip-flops in its four
       instances against 10,604 at four ID bits, and ``tl_tracker`` 33,641
       against 16,665. The other units keep their counts. The target is met
       at four ID bits only (59,544, ``make flops``).
   * - unbounded proof of go-back-N delivery (``make formal``, ``retry``)
     - Not reached. The proof runs at a reduced size and is bounded at 28
       cycles, the depth at which the sequence first wraps after a loss whose
       replay has gone out. An
       unbounded run proved two of its six properties in 15 minutes. The
       same properties pass at full size in simulation
       (``props_retry_full``).
   * - credit conservation through the packer and unpacker (``make formal``,
       ``credit_link``)
     - Bounded at 16 cycles, because the packer and unpacker have no size
       parameters and run at full size. The packer alone is proved unbounded
       (``credit``).

Weaknesses
----------

* A class runs above its MAX_RATE or congestion limit while its port's lists
  drain after a stall, by at most the requests on them (the port's header cap
  of 256-byte requests per list). The buckets keep the debt, so the rate comes
  back to the limit over a long window (104,704 bytes in 30,000 cycles
  against 104,073 in ``tb_review_capped_class_return``, ``make test``), but
  at a rate of 0 these requests go past the limit for good.
* A head that waits for a port list that drains slowly, for example while its
  port takes one response in eight cycles, holds its class for the other
  ports until the list is empty or the class expires, at most WD_THRESHOLD
  cycles. This has not been measured.
* In per-peer mode a port list front to a limited peer holds its list until
  the peer is first free while it is the front, or its class is due, so at
  rate 0 the list returns one front per WD_THRESHOLD. The port's heads of IDs
  with nothing deferred pass the list meanwhile; an ID with requests behind
  the front waits for it, and while it keeps issuing to the limited peer its
  new heads join the list at that peer's pace.
* The list of a stalling port (stall age at PORT_WAIT / 4 or more) returns its
  fronts past a limited peer while the peer's level is at -2,048 bytes or
  above. Each of them had its peer free when it was deferred or moved, but
  the peer may have become limited since. Such returns take a peer at most
  two requests below that mark, so after a stall a peer at rate 0 can get
  up to 2,560 bytes beyond its level before its watchdog serves it again
  (``tb_peer_stall_return_floor``, ``make test``: 2,048 bytes in 3,000
  cycles at PORT_WAIT 1,024 and 4,096). A port that stays slow (at a small
  PORT_CAP with a long round trip) is stalling for good, so its list returns
  at its own pace within the same mark. In ``tb_peer_capped_port_list``
  the limited peer A got 0.83 to 0.92 bytes per cycle in all against its
  floor of about 0.87. A port list's claims allow up to eight more requests
  past a peer's level beside the four of the flag delay and the returned
  head, 3,328 bytes in all, within the 4,096 bytes that the level takes.
* In per-peer mode a stalled port's deferrals to a limited peer go to that
  peer's list, so its port list can stay empty through the first part of a
  stall. Two short busy spells of the empty list can then restart the port's
  stall age. A deferral whose peer turns limited between the scheduler's
  flag and the pop is counted by the scheduler for the port list but lands
  on the peer's list, and a staged front of the port that is dropped in the
  cycle after its pick marks the port busy for a cycle. Each restart costs
  one more PORT_WAIT in which the port's heads hold their classes. A run of
  this case with a peer that turns limited and free under a held port
  showed no restart, and no registered test covers it. Carrying the
  scheduler's list choice with the deferral, and taking the restart from
  the port list and the returned register alone, would remove both. That
  change touches the age that every port isolation test measures, so it was
  left out.
* Requests that a limited peer shares between a fast and a slow port go by
  the order of the peer's list and the slow port's list. In
  ``tb_peer_capped_port_list`` port 3's ID 1 got 0.11 to 0.17 bytes per cycle
  of peer A against 0.66 to 0.77 for port 0, because port 3's reads to A are
  moved to its slow read list when A frees. No fairness between ports for one
  peer is specified.
* No test puts more than a few peer lists behind a due front, so the
  priority of due fronts in the picker is covered only by
  ``rq_peer_front_due`` with every class due.
* A port takes a burst on an open grant of the request queue only while the
  shared pool covers 16 pieces for every open grant, and a port that keeps
  one ties up 32. With the reset minimums two or three of the four AW sides
  hold one at a time, and the others take a burst every third cycle. In
  ``ingress_queue`` (``make test``, seeds 1 to 8) 1,500 random bursts took 5.4% more cycles
  than with space taken at enqueue, and the top-level throughput figures did
  not move.
* If a waiting burst of the request queue noted only the shared pools it was
  short of in the cycle before, instead of every pool it has been short of
  since it was followed, only the assertion ``DrawnOnlyNoted_A`` would fail
  (in ``rq_shared_stuck``, ``rq_shared_wait_open`` and
  ``rq_shared_wait_small``, ``make test``). The checks of the waiting tests
  pass either way.
* Without the flags that let a draw on one pool count against an earlier
  draw on the other, no unit test of the request queue fails, but the waits
  grow. With ``make test`` on a copy of the RTL without them,
  ``rq_shared_wait_mixed`` took 111 to 113 cycles against 68 with them, and
  ``rq_shared_wait_small`` 335 to 370 against 211 to 266 (seeds 1 to 3).
  Two top-level runs of that copy failed, because ports 1 to 3 kept less
  than the 0.90 of their rate that the tests ask.
  ``tb_isolation_long_wait_one_class_reset`` (seed 2) kept 0.866 in the
  stall against 0.958 with the flags, and
  ``tb_isolation_shared_blocks_short_lanes`` (seed 2) 0.870 against 0.920.
  Every other registered test passed, apart from the failures listed above.
* The counts of the request queue miss the charges of the current cycle, so
  a class charged in a cycle gets no grant from its own minimums in it. While
  another class holds the whole shared pool, a class below its own minimums
  therefore takes a burst at most every other cycle over all its ports. In
  ``rq_over_held`` (``make test``) 16 reads on four ports took 32 cycles,
  and 6 on one port took 17.
* A burst that has been passed over 32 times holds back every other burst's
  draws on the shared space it has lacked until it is accepted. If the link
  goes down, or the far end gives no credits, while it holds them back,
  nothing frees, so the other classes then get only their own minimums of
  that space until the link carries traffic again.
* The bound on a waiting burst's wait is 32 passes and, between them and
  after the last, the time the scheduler takes to grant what the shared
  pools hold, so in the worst case 33 such times. The tests take their
  bursts much sooner, because a pass comes with nearly every burst of
  another port (``rq_shared_wait``, ``make test``: 58 to 95 cycles).
* A followed burst that fits and loses the round robin to another side is
  passed over. No registered test fails when such losses are not counted,
  although the bound relies on them, and none fails when the open grant
  shares count as passes in the three cycles after an RQ_MIN write, which
  they do not.
* While port 0's B is held, the other ports do not share alike. In
  ``tb_isolation_shared_blocks_short_lanes`` (seeds 1 and 2) ports 1 and 2
  move 14.2 to 14.5 bytes per cycle and port 3 8.2, against 13.5 each before
  the stall, and in the ordered-masters runs port 3 keeps 0.42 to 0.59 of its
  own rate while ports 1 and 2 keep or gain. The cause is the round robin of
  the request queue's grants for one burst, which runs over all eight sides
  from the side after the last grant. The AR sides of ports 1 to 3 hold open
  grants, and their AW sides get only grants for one burst, because port 0's
  deferred writes keep their blocks. Port 0's AR side gets a grant for one
  burst about every six cycles, about half of them from its class's own
  minimums and half from the shared pool, and each puts the pointer just
  behind side 0. A block comes back about every 20 cycles, and by then the
  AW sides are scanned in the order 1, 2, 3. Counters in a copy of the
  testbench (``tb_isolation_ordered_masters_two_qos_wait4096``, seed 1)
  show AW sides 1, 2 and 3 winning 110 to 125, 113 to 126 and 20 to 27 of
  the contested grants in 5,000 cycles. Ports 1 and 2 then hold their 32
  blocks and port 3 about 16, and since the write lists serve in enqueue
  order, each port's rate follows its blocks (12.3, 12.3 and 6.4 bytes per
  cycle). A copy with one round robin for the AR sides and one for the AW
  sides, taking turns when both fit, shares exactly evenly, passes
  ``tb_isolation_ordered_masters`` and its four ``_two_qos`` seeds (0.904 to
  0.930 in the stall, 0.983 to 0.997 after the release) and every request
  queue unit test, but it was not kept.
  ``tb_isolation_shared_blocks_short_lanes`` then keeps 0.896 and 0.891
  against 0.90 (0.909 and 0.920 now), and the runs with uneven quanta keep
  0.855 to 0.880 in the stall against 0.914 to 0.952. Over seeds 1 to 8 that
  short-lane test keeps 0.882 to 0.924 on the present design (mean 0.903,
  seeds 3, 6 and 7 under 0.90) and 0.886 to 0.911 with the change (mean
  0.900), because the link's pace moves by about 1.5% from seed to seed and
  the ports' total is set by the DRR rounds, not by the blocks.
* An AW side within its port caps takes 16 of the block budget for an open
  grant whenever the header budget has a whole 16 left, also when the AR
  sides ahead of it in the order take every header 16. In such a cycle the
  grants for one burst find up to 16 blocks fewer per such AW side than the
  open grants use. This has not been measured.
* The W ready of every ingress port follows the request queue's W line
  arbiter in the same cycle, and a W beat is taken only once its piece has
  been accepted, because no W beat is stored at the port.
* ``counters_random`` checks a NAK carried by an init flit only when the lanes
  happen to corrupt a flit in the few flits after activation. In the
  simulator seed 3 does and seeds 1 and 2 do not. Its variant
  ``counters_handshake_nak`` corrupts the flits after endpoint 1's first
  seen-set init, so that endpoint 0 sends its NAK in an init, and passes with
  seeds 1 and 2. An earlier form of it, now run as
  ``counters_init_nak_early``, read REPLAYS one above the monitor's rewinds,
  because a NAK had rewound to the flit that a running replay was about to
  send. REPLAYS now counts only the replays that show on the link. The seeds
  of that test no longer reach the case, but the retry unit test
  ``retry_replay_count`` does, 6 to 16 times per seed (``make test``).
* Holding freed room for the class whose DRR turn it is keeps the byte shares
  when reads of different sizes are limited by response room, but the held
  lines are idle while they collect. In ``sched_drr_room_mixed`` (``make test``, seed 1)
  this costs about 19% of the granted requests, 9,725 against the 12,069 of
  the design before the hold, in 100,000 cycles.
* A class held back by its cap or its congestion limit gets less than that
  limit when the other classes' rounds are long. Once its deficit runs out
  it waits for the round end, and its bucket carries over at most 512 bytes
  of the time it waited. At a round end it gets no quantum while it still
  holds deficit, so with a quantum close to what it may send in a round it
  runs short every other round. We measured it on the current design with
  other settings of ``sched_rates`` and ``sched_cc`` in a copy of the
  testbench:

  .. list-table::
     :header-rows: 1

     * - Limit of class 0
       - Quanta in lines
       - Class 0, bytes per cycle at x4
     * - cap 1/4, class 7 min rate 1/4
       - 32:16:8:4:4:4:4:4
       - 9.1 against 13.9 (-34%, the same at x2 and x1)
     * - cap 1/8, class 7 min rate 1/4
       - 32:16:8:4:4:4:4:4
       - 6.71 against 6.94 (-3.4%)
     * - congestion floor 1/4
       - 255:16:8:4:4:4:4:4
       - 13.48 against 13.89 (-3.0%)
     * - congestion floor 1/4
       - 255:4:2:1:1:1:1:1
       - 13.885 against 13.887

  The tests now run the last kind of setting, in which the limited class
  has the largest quantum and the rounds of the others are short.
* The enqueue sequence numbers that order a class's read and write heads, and
  all heads in FIFO mode, are 16 bits wide. A head that has waited past 32,768
  younger enqueues is ordered as the younger one, which changes preference
  only, never correctness.
* On a mix of three 256-byte reads to one 256-byte write, with a memory and a
  packer that never stall, R at the target moves 0.93 lines per cycle
  (``target_rate`` in ``make test``, R and W together 1.24). Each write response takes a cycle
  of its own on the response VC, and no line moves in that cycle.
* A locally refused burst holds back both directions of its port and ID until
  its B has entered the port's B output register, or the master has taken the
  last beat of its R burst, which is stricter than the specification requires.
* A reset of the transmitting side, or PCS link-up falling, cuts the flit in
  progress on the wire, so the PCS beat stream is flit-aligned across a link
  flush but not across those two events. The stream restarts with a start of
  flit, and the peer counts one bad flit.
* The link protocol model checks liveness with data both ways only when no
  link goes down, because with link downs its liveness pass runs past five
  minutes. With data both ways and one link down it checks safety only. The
  grant pipeline model checks one-line reads of one port only. It leaves out
  reads of more than one line, writes and atomics, the port cap, the ready
  levels and the link flush. The deferral model follows the reads of one
  port only, so isolation between ports and the round robin of loads over
  the lists are not model-checked, and it leaves out writes, atomics, DRR
  and the round-end rule, the header caps, cap changes and link down. The
  per-peer deferral model checks one class of reads of one port at two
  headers and two peers, of which only one can become limited, and without
  the class limit, because with both its design build ran for 817 s. A
  limit on two peer lists at once and the class limit are checked at one
  header, as is a second port that only defers to the peer lists. It leaves
  out the cap lines, writes, the class head watchdog, the rate buckets and
  the refill bypass. It has no stall age, so a port may count as stalling in
  any cycle, and the pass of heads past a port list whose front waits for its
  peer has no build that must fail: a head that passed with its ID's bit set
  or a deferral in flight would still be held by the ID rules behind the
  flag, which the model checks.
* In the deferral model the drain wait (``DRAIN_WAIT``) no longer changes
  anything. With the wait of heads behind a busy list, a head is deferred
  behind the list only once its port has aged to PORT_WAIT, and a draining
  port never has. With the switch cleared the model explores the design's own
  1,055,056 states without an error, so ``make model`` no longer runs the
  ``no_DRAIN_WAIT`` build, and the drain wait of the design has no fault of
  its own that the model catches. With both waits cleared no counterexample
  turned up within 3.6 million states.
* The retrain count of NAKs and replay-timer expiries is left out of the
  protocol model, because the count cannot be expressed there. The retry
  unit test and the top-level ``retrain_count`` test cover it.
* The retrain count starts again after QUIET_TIME cycles with nothing
  unacknowledged and no NAK. A lane that corrupts everything we send is kept
  from starting it again only by the peer's receive timeout, which takes the
  link down first while the peer's quiet time is no longer than ours.
* At eight ID bits the 16 IDs of one folded row share their per-ID deferral
  state, so an ID can be deferred behind a request of another ID of its row
  and wait for that request's peer. At four ID bits every ID has its own row.
  That width has no test.
* An ID's deferral bit clears one cycle after its last deferred request is
  granted from the returned-head register, so a head of that ID can be
  deferred once more in that cycle with nothing ahead of it. That costs one
  deferral and keeps the order.
* In ``tb_peer_strict_low_first`` (``make test``) the longest wait of a class, counted from
  the acceptance of its first read at the ingress, is 4,159 cycles against
  the target of 4,160. The 64 cycles of the target hold about 20 cycles from
  acceptance to the class list and 42 from grant to the wire, so the margin
  of this figure is one cycle.
* The per-peer controller's unit test reads internal signals of
  ``tl_cc_peer`` and writes random words into its macro model by hierarchy
  before reset, so it depends on the generate block names of the RAM wrapper.
* The reset caps protect four busy ports, so one port alone at the reset caps
  keeps 32 writes of 256 bytes and 80 reads of 64 bytes in flight and reaches
  22.9 bytes per cycle of writes (write data fraction 0.425) and 12.4 of
  256-byte reads, against 45.7 and 45.2 with the caps raised to the pool sizes
  (``tb_single_port_figures`` in ``make test``). The write data fraction of the requirements is
  met with four ports (``tb_write_fraction``) or with raised caps. A port that
  carries more than about a quarter of the write bytes is held at its write
  tag cap, so the share tests whose traffic puts two classes' writes on one
  port raise the caps.
* A port whose responses come back less often than one cycle in eight while
  its heads wait at its caps (for example behind a long memory latency) ages
  like a stalled port and is deferred after PORT_WAIT, although nothing is
  stalled. Its requests then return above DRR one at a time. Raising its caps
  to the pool sizes turns deferral off for that port.
  Because a held head also counts as due while no class is eligible and
  under its limits, such a port ages sooner when every other class is
  limited or short of room. In a copy of a write test with a memory latency
  of 2,000 cycles this raised the deferrals from 1,080 to 1,117 at x1 and
  from 944 to 1,103 at x4, with the same bytes per cycle.
* Until a held head is deferred, the other ports' requests of its class and
  direction wait behind it, for up to PORT_WAIT cycles in which the class is
  due. With B held and PORT_WAIT at 4,096 the AW channels of the other ports,
  whose writes of the held classes waited, stopped for up to 2,123 cycles (398
  to 663 cycles at 1,024). When the masters of the other ports issue each read
  only after their previous write has been taken (ordered masters), their
  reads stop as well and drain from the request queue. Nothing in the design
  brings them back. How many of their reads are queued is pinned by nothing,
  and the split of the shared class lists, and with it their rate, stays
  where the held phase left it. In a copy with counters
  (``tb_isolation_long_wait_one_class``, seed 1) ports 1 to 3 held 108.7
  queued reads before the stall and 40.6 after it (35.9 bytes per cycle
  against 38.6). Masters that issued only reads for 181 cycles after the
  release raised them to 161 and 44.2 bytes per cycle. Each level held for
  as long as it was measured (up to 280,000 cycles). Two things tie the rate
  to that split.

  * With the reset lane delay about half of all cycles are idle with the DRR
    round held open by port 0's read heads at its PORT_CAP. Port 0 drains
    and is held only by its own cap (Tartu-LSL Specification, Port isolation
    and deferral, Deferral to a port list), but the other ports' classes
    wait for their refill meanwhile, so their rate follows the round ends,
    which follow the mix of the class lists. The same hold costs a class of
    another port more when it shares no list with port 0. In
    ``tb_review_strict_busy_port_drr_other`` (``make test``) port 1's class 5
    moves 0.19 bytes per cycle, its quantum share of the rounds that port
    0's class 0 (quantum 255) holds open, while the link is mostly idle.
  * With 5-cycle lanes no round is held, and each class serves its entries in
    enqueue order, so each port's share of a class follows its share of the
    class's entries.

  The failing ``tb_isolation_ordered_masters_*`` and
  ``tb_isolation_long_wait_*`` runs in the table above measure it. The
  changes below were tried in copies of the design and not kept.

  * Held classes never keep the round. This gives one state with the reset
    lanes, but port 0 falls from 10.9 to 6 or 7 bytes per cycle, and
    ``tb_review_strict_busy_port_drr`` fails (class 3 takes 15 times its
    share of port 0's bytes).
  * Held classes keep the round only beside a contender of their own port
    and direction. That test passes, but with a busy class on another port
    class 3 takes 0.059 against 0.0039, and
    ``tb_isolation_shared_blocks_strict`` fails (0.873 and 0.875).
  * Added to the above, with the grants for one burst made by direction, a
    class takes the head of a port it has not served in its pass before the
    older one. 15 of the 18 ordered-masters runs pass, but port 0's PORT_CAP in ``tb_review_bursty_r`` fills a stall
    later, so its first deferral comes after about 3,600 cycles against the
    bound of 3,090. The rule only chooses between a class's read and write
    heads, not within one list.
  * Held classes never keep the round, but the classes of their port and
    direction get no quantum while they have deficit left, and a port's
    headers of a class may lead every other port's by 16 at most, with the
    grants for one burst made by direction. 16 of 18 ordered-masters runs and
    all long-wait runs but one pass, and so do the review tests above, but
    ``tb_isolation_ordered_masters_wait16`` (which passes now) keeps 0.89 to
    0.90 after the release, ``tb_isolation_shared_blocks_strict`` seed 2
    fails its check that classes 0 to 3 of ports 1 to 3 send, the split still moves after a stall (port 0 from
    8.7 to about 6 bytes per cycle), and a review showed that the lead cap
    can stop a port's AR side for tens of thousands of cycles when one burst
    of another port joins a class it had to itself, and that a round can end
    in every cycle when every contender is kept from its quantum.
  * Deferring a held head of a list shared with other ports after 256
    counted cycles without a response, whatever PORT_WAIT, passes the runs at
    4,096 and 65,535. It changes what ``tb_review_held_at_shared_full``
    checks and leaves the split free. A class taking its read and write
    heads in turn passed the long-wait runs in one form but moved the split
    before the stall (other ports 32 to 34 bytes per cycle against 40.5).
  * Held classes never keep the round, the classes of their port and
    direction get no quantum while one of them has deficit left, and a round
    ends only for a contender that may take its quantum. This was tried
    alone, with the grants for one burst made by direction, and with both
    and a lead cap that refuses only while another port offers a burst of
    the class (+352 flip-flops). With the rule alone the ordered-masters
    traffic moves with no stall at all (1.10 to 1.17 of its reference at
    PORT_WAIT 4,096). With all three it holds its reference without a stall
    at PORT_WAIT 1,024 and 4,096 (0.994 to 1.031 over twelve windows of
    20,000 cycles), ports 1 to 3 keep their rate or more in and after the
    stall in most runs, and 14 of the 17 listed ordered-masters runs pass. But the stall
    still moves the split for good, the other way: after the release port 0
    reads about 6 bytes per cycle against 8.4 to 9.1 before, and ports 1 to
    3 become uneven (about 21.0, 17.7 and 15.1). Port 0 reads 5 to 9 bytes
    per cycle before any stall, against 10.7 now. At PORT_WAIT 16 the
    traffic sinks from its reference without a stall (0.888 after 240,000
    cycles), so ``tb_isolation_ordered_masters_wait16`` fails (0.89 to 0.90
    after the release). ``tb_isolation_shared_blocks_strict`` fails (0.811
    to 0.898), because port 0's reads now stand in the shared read lists of
    classes 0 and 2, are held there when R is held, and the write IDs of
    ports 1 to 3 drain meanwhile and come back at QoS 5 and 7, whose groups
    are served only when groups 0 and 1 have nothing to send. With the rule
    alone, keeping the present rule in strict priority mends that test but
    no other. Without the lead cap
    ``tb_isolation_shared_blocks_short_lanes`` fails (0.809 to 0.864). The
    scheduler's grant path gains 55 ps in its unit synthesis.

  Counters in a copy of the testbench (``tb_isolation_ordered_masters`` and
  ``_max``) show how the rate is tied to the split. Before the stall the
  scheduler makes no grant in about 65% of the cycles although requests are
  queued. Port 0 has no room under its PORT_CAP in about half of them, its
  read heads stand at the heads of the shared read lists, and its held
  classes keep the DRR round open, so every class is refilled at the pace at
  which port 0 frees lines. Ports 1 to 3 wait at AWREADY in about 97% of
  the cycles, with their writes at their 32-block caps. After a stall at
  PORT_WAIT 65,535 port 0's reads in the read lists of classes 1 and 3 rose
  from about 24 to between 35 and 54, and ports 1 to 3 moved about 10 bytes
  per cycle each against 14.4, for as long as they were measured.

  These further forms were tried in copies and not kept.

  * Rounds per port: a class held by its port never keeps the round (outside
    strict priority), a class whose candidate has the port and direction of
    a held class with deficit left gets no refill, and a round ends only
    when some contender is refilled. The capped port then paces nobody
    (port 1's class 5 in ``tb_review_strict_busy_port_drr_other`` moves 5.75
    bytes per cycle against 0.19), the shares of the capped port's own
    classes hold, and 13 of the 15 ordered-masters runs of the issue cases
    pass, among them every run at 4,096 and 65,535 and with uneven quanta.
    But ports 1 to 3 then reach their own PORT_CAP, a held read of one of
    them blocks the others in a shared read list, and the split settles at
    about 7, 21, 18 and 16 bytes per cycle for ports 0 to 3 with or without
    a stall. Four runs that pass now fail: ``_each_two_qos`` seeds 1 and 4
    (0.939 to 0.946 after the release), ``_no_stall`` seed 1 (port 0 at 1.11
    to 1.16 of its reference against 1.10) and
    ``tb_isolation_shared_blocks_short_lanes`` (0.840 and 0.841). In strict
    priority the same rule fails ``tb_isolation_shared_blocks_strict`` (0.850
    and 0.795). Six additions to this rule (a held class keeping the round
    while another port's request is behind it, the old rule for writes, a
    header cap of 16 for a port at its line cap, the grants by direction
    above, and pairs of these) each failed at least one of the runs that
    pass now.
  * Deferring a held head that has another port's request behind it once
    its port's age reaches PORT_WAIT or 256, whichever is less. The other
    ports keep 0.91 to 0.93 in the stall at every PORT_WAIT, but 0.86 to
    0.95 after the release, and ``tb_review_held_at_shared_full`` fails,
    because heads are deferred before PORT_WAIT. With a count of 32 cycles
    the split becomes bistable without a stall.
  * A port at its caps keeping at most 16 to 64 requests of that direction
    queued, or at most 20 or 28 reads of each class. The limits that bind
    cut the rate before the stall (port 0 to 3.3 and ports 1 to 3 to 9.3
    bytes per cycle at 16), the per-class limit stops a port's single AR
    channel (``tb_review_strict_busy_port_drr`` fails), and with port 0's
    reads of classes 1 and 3 held to their level before the stall the runs
    at 65,535 still keep 0.66 to 0.74 after the release.

  A mend needs the requests of one port in a class to be served apart from
  the others', so that a held head holds only its own port's requests: a
  list per class, direction and port (64 in place of 16) with a choice
  among the ports of a class. The 48 more list heads take about 3,000 to
  7,000 flip-flops by estimate (70 to 140 each), against the 456 left under
  the limit of 60,000, and the change takes four times
  the heads that the scheduler compares in a cycle (its unit already misses
  timing) and fit flags from the tracker for each of them. It is not built.

  The same traffic without a stall holds its reference on the present design
  at PORT_WAIT 1,024 and 4,096 (0.998 to 1.020 over twelve windows, port 0
  at 10.7 bytes per cycle), so the listed failures are the stall's. At
  PORT_WAIT 16, where the reads of busy ports are deferred in ordinary
  traffic, it does not: it rises to 1.18 of its reference in the first
  window and settles at 1.06, on the uneven split that the test reaches
  after the release. ``tb_isolation_ordered_masters_wait16`` passes for that
  drift, not because the stall leaves no trace.
* Returned requests are granted on a level above min-rate, DRR and strict
  priority, so while a port list drains its requests go ahead of higher
  priority classes of other ports, at most one in every two cycles and only
  as fast as the port takes them. While a list drains, a new head of its port
  and direction waits at its class head and holds that class for the other
  ports until the list is empty, within the drain bound of the specification.
* A class whose head is held by its port and is short of deficit is not due
  while another class is eligible and under its limits, so its port does not
  age, and it gets a quantum only at a round end. When no class is eligible
  and under its limits, its held head counts as due, so ports that stall
  together still reach PORT_WAIT (``sched_two_stalled_short``,
  ``tb_isolation_two_stalled``).
* An atomic front is loaded into the returned-head register when its port has
  streaming room by the tracker's levels, which do not yet show a read of the
  same port granted from a class list in the cycle before. With four ID bits
  this cannot leave the atomic without a line, because an atomic is alone on
  its ID and the other 15 IDs of its port stream at most 60 of the 64 lines.
  ``tb_isolation_atomic_front`` loads an atomic right behind such a read with
  all 60 lines in use, and the atomic goes ahead while its port's R is held.
  With eight ID bits the other IDs can hold every line, so the atomic could
  wait in the register and, while its port's R is held low, keep the other
  port lists from returning. That width has no test.
* The leaving-tail rule of the peer lists also compares the front waiting in
  the queued refill slot, but no append can meet a queued refill in the
  block. A front is queued only when it loads while the refill register still
  waits for its read, a load needs the returned register empty, and the grant
  of the previous returned head takes the cycle that an append's class pop
  would need. An unbounded proof of this (PDR in SymbiYosys) and a cover
  search to 30 cycles that does not reach the case were run by hand on the
  peer list module, with the block's rules as assumptions and the RAMs and
  unreset registers starting at zero. They are not part of ``make formal``. ``NoAppendWhileQueued_A`` states it in every simulation,
  and ``rq_peer_queued_append``, whose stimulus aims at the case, checks that
  it stays unreached. The compare is kept as a safeguard, so a fault that
  removes it is caught by no test.
* The drain flag of a port list is not set by the load that takes its front,
  so new heads of the port can be deferred onto a list that is already
  draining. The deferral model (``make model``) showed the list busy up to
  14 cycles for three requests, against 12 with the flag set at the load, at
  a PORT_WAIT of 2 and without the wait of heads behind a busy list. With
  that wait and a PORT_WAIT of 4 it finds at most 10.
* Counted without blank and comment lines, four RTL files are over 600
  lines of logic, the split size of the requirements (RTL style):
  ``tl_req_queue_space.sv`` has 766 (608 without its assertion block),
  ``tl_req_queue_defer.sv`` 655 (578), ``tl_top.sv`` 637, all of it the
  instances and wiring of the units, and ``tl_ingress.sv`` 618. Every other
  file is within 600.
* The room check of each tracker port counts the line handed out in the same
  cycle, so ``rd_line_ready_i`` reaches the read enables of the streaming RAMs
  and the read address of the shared response buffer. With the ingress driving
  R from the tracker's line, the path starts at RREADY. Synthesis of the whole
  block (``make synth``) leaves 102 ps beyond its margin on the latest path
  from an input (``s_axi_arlen_i``), so the paths from RREADY have more than
  that.
* The tracker holds 16,665 flip-flops, more than a quarter of the block
  (``make flops``). Its per-tag arrays are 4,096 bits or less each and are
  read for all tags at once, so the RAM wrappers keep them in flip-flops. The
  block as a whole is under 60,000 at four ID bits because the other units
  are under their budgets. Dropping the tracker's port output FIFOs would save about 4,450
  more, but needs the ingress to take R lines against credits.
* The tracker releases one reserved read per cycle and loads one write
  completion per cycle for all ports together, which matches the one line
  and one header per cycle that arrive but is shared when four ports are
  busy. A read linked a cycle or more after its predecessor was taken for
  release still waits for that predecessor to retire, about six cycles, which
  costs only when a chain runs short.
* Two RAM FIFOs of similar shape stand side by side: the common ring
  (``tl_ring``) used by the unpacker and the packer's prefetch, and the
  packer's own head logic around its ring, whose RAM read data is the FIFO
  head. One common FIFO whose read data is the head would serve both.
* The unit constraints give every input and output port of a unit 30% of the
  clock period on the far side and 5% for hold. On the grant path this holds
  because every unit that takes the grant uses it only through a shallow
  select in front of its registers, or registers it first, which a one-off
  synthesis with the grant arriving at 1,554 ps showed for the request queue,
  the tracker and the watchdog. The default shares have not been checked
  against the other neighbouring units' real paths.
* The ready half of ``NoReadWhileDraining_A`` in the flit packer cannot fail,
  because the ready it checks is derived from the same draining flag. Some ports
  of the split target and packer modules exist only for their assertions.
* The SRAM macros come with one Liberty file each, with the same figures for
  every corner. The layout reads a renamed copy per corner, so both corners
  time the macros, but at the fast corner with the figures of that one file.
  The report check shows that each corner's copies were read, not which copy
  the timer bound at that corner.
* The layout steps without a timing hook (macro placement, taps, power grid,
  pin placement and fill) run in the slow corner's mode only.
* Only the router's own DRC check runs on the routed units. There is no
  sign-off DRC deck for ASAP7 beyond the flow's, and no LVS.
* The gate-level runs use the cell models without timing (``-nospecify``),
  so they check function and reset from unknown state, not delays. They
  compile a copy of the testbench top without its ``AxiIdWidth`` override,
  because a netlist has no parameters. This is only valid while the
  testbench width equals the RTL default of 4, which the run checks first.
