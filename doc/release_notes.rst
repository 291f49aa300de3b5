Release notes
=============

Since release 1.1
-----------------

The following has changed since release 1.1, each change with its tests:

* Reads and atomics of one ID are sent and answered in the order AW and AR
  took them (``tb_atomic_read_order``, ``ingress_atomic_order``).
* An AtomicCompare at the upper half of its window leaves the memory master
  as WRAP with strobes on its window (``tb_atomic_compare_upper``).
* A refused write and a refused read of one port in the same cycle count two
  in LOCAL_ERRORS (``tb_local_errors_same_cycle``).
* CC_PEER_RATE shows VALID only for the peer in CC_PEER_INDEX, from the first
  cycle of a new index (``tb_peer_rate_index``, ``cc_peer_window``).
* An RQ_MIN write is limited so that the minimums leave 16 headers and 16
  blocks shared (``tb_rq_min_clamp``, ``rq_min_random``).
* A class below its own minimums is granted from them while the shared pool
  is over-held (``rq_over_held``, ``tb_space_min_own_first``).
* A burst that other bursts have passed over 32 times for shared space keeps
  every other burst from drawing on the space it lacks, and bursts that take
  turns at a full shared pool do not hold each other back
  (``rq_shared_wait``, ``rq_shared_wait_small``, ``rq_shared_turns``).
* Port list fronts return whatever their class's limits, and the max-rate and
  congestion levels keep the debt of every queued request
  (``tb_review_capped_class_return``, ``tb_defer_capped_front``).
* A per-class watchdog returns a deferred front that a limit holds within
  WD_THRESHOLD (``sched_front_watchdog``, ``rq_peer_front_due``,
  ``tb_defer_zero_peer``).
* A head behind a busy port list waits for the list to empty unless its port
  stalls, per-peer mode is on or its class has expired
  (``sched_busy_wait``, ``tb_defer_mode_left``).
* WD_EXPIRIES counts the expiries of a class's head and of its held fronts,
  two when both fall in one cycle.
* ``make flops`` takes the ID width from ``FLOPS_ID_WIDTH``, and the
  flip-flop target is met at four ID bits and missed at eight.
* A deferral of an expired class's head leaves the class expired
  (``sched_expired_defer``), and a burst waiting for shared space holds every
  pool it has been short of until it goes.
* In per-peer mode, while a port list's front waits for its peer alone, the
  port's heads whose ID has nothing deferred pass the list, and a front waits
  for its peer only until the peer is first free while it is the front. A
  head whose peer is limited is deferred to a peer list, never to its port's
  list, and a stalling port's list returns its fronts past a limited peer
  while the peer's level is at -2,048 bytes or above
  (``tb_peer_capped_port_list``, ``tb_peer_capped_front``,
  ``tb_peer_stall_return_floor``, ``sched_peer_pass``).
* The peer controller shows, beside each peer's limited flag, whether its
  level is below -2,048 bytes.
* Three top-level tests of the deferred list returns fail on their check of
  WD_EXPIRIES, and the top-level tests of a B stall at a long PORT_WAIT
  (``tb_isolation_long_wait_*``) fail their rate checks when the other
  ports' masters issue reads only after their writes. They are listed in the
  known issues with their causes.
* A plusarg of the testbench sets the lane delay (``+LANE_DELAY``).
* The whole block is laid out again on the present RTL (``make pnr-top``,
  worst setup slack 165.75 ps at WC, worst hold slack 12.84 ps at BC, routed
  netlist proved equal), with the three changed units (``make pnr``).

Release 1.1
-----------

Release 1.1 (tag ``v1.1``) carries port isolation and per-peer congestion
control, the first of the later features of the requirements, on top of
release 1.0. Both park requests on deferred lists in the request queue's link
RAM and return them through one returned-head register, so they share one
deferral engine.

New in this release:

* Port isolation. Every resource that a port's requests hold while they wait
  for that port has a per-port cap (PORT_HDR_CAP, PORT_LIMIT, PORT_CAP). A
  head that its own port has held at a cap for PORT_WAIT cycles of stall
  moves to a list of its port and direction, and the other ports keep their
  service while one master holds R or B low.
* Per-peer congestion control. CC_CTRL.MODE selects off, per class or per
  peer. Each of 64 peers (PEER_FIELD) has an AIMD rate and a token bucket,
  kept in a register-file macro and swept one peer per cycle, and a head
  whose peer is over its bucket moves to a list of that peer. A head whose
  port, ID and direction has deferred requests goes behind them, so per-ID
  order holds in every mode. CC_PEER_INDEX and CC_PEER_RATE read one peer's
  rate, DEFER_STATUS shows what is deferred and DEFERRALS counts per class.
* A congestion-experienced bit in the request header, sent clear, which a
  switch may set and the far target turns into a marked response.
* The scheduler decides from registers, the shared response buffer is the
  16 KiB of the requirements, and request queue space is reserved at the AXI
  handshake.
* The reset read header cap of a port is 128, so one port alone keeps eight
  classes backlogged for the DRR shares.
* ``make pnr-top`` lays out the whole block flat at both corners and proves
  its routed netlist equal to the RTL.

Changed late in the release, each with its tests:

* Peer lists are staged one front every two cycles, as port lists are, with
  a second refill slot, so a deferred request returns within the wait bound
  of the specification (Per-peer congestion control, Wait bound), which
  ``rq_peer_drain_bound`` checks in ``make test``. Before,
  a peer list got a turn only every three cycles per list, and every four
  beside class traffic.
* While no class is eligible and under its limits, a head held by its port
  counts as due, so ports that stall together still reach PORT_WAIT instead
  of every class waiting for its watchdog (``sched_two_stalled_short`` and
  ``tb_isolation_two_stalled`` in ``make test``).
* The per-class and per-peer rate checks allow a MIN_RATE above full rate,
  which the registers accept (``cc_peer_high_floor`` in ``make test``).
* Assertions that restated the logic they guard were rewritten against
  independent state or removed, a dead retry of the peer head RAM write was
  removed, and ``tl_req_queue.sv``, ``tl_sched.sv`` and ``tl_csr.sv`` were
  split below the split size of the requirements (about 600 lines of logic).
* The test runner caps a test's log and stops a timed-out test with every
  process it started, and a mutant run that ends without the runner's verdict
  no longer counts as a kill.
* Every test also passes in the Verilator build of ``make coverage``. The
  request queue's peer bench and the scheduler bench drove the design in ways
  that only the simulator forgave (an input written at the clock edge, and
  packed inputs written element by element from a timed task), two cover
  names were padded, the per-peer model took marks too early, and one test's
  traffic let the far target mark a peer it meant to keep free.

Figures
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Make target
   * - simulation tests
     - 421 passed, 0 failed
     - ``make test``
   * - flip-flops outside SRAM macros
     - 59,151 at four ID bits (under 60,000)
     - ``make flops``
   * - clock at the slow corner, estimated before layout
     - 450 MHz met with 291 ps to spare (69 ps beyond the 222 ps margin),
       334,967 cells
     - ``make synth``
   * - units laid out at WC and BC, 450 MHz
     - every unit routed with no router DRC violation and proved equal to
       its RTL, 11 of 12 with no negative slack (``tl_sched`` misses setup at
       WC by 185.60 ps against its port budgets)
     - ``make pnr`` (the units changed for the release with
       ``make tools-pnr`` and ``make tools-equivalence-<unit>``)
   * - whole block laid out flat at WC and BC, 450 MHz
     - every net routed, no router DRC violation, worst setup slack
       162.68 ps (WC), worst hold slack 11.66 ps (BC), 390,541 cells, routed
       netlist proved equal to the RTL
     - ``make pnr-top``
   * - gate-level runs of the full netlist
     - reset from unknown state and ``basic_rw`` pass
     - ``make pnr`` (after ``make synth``)
   * - bytes per cycle of the other three ports with one port stalled, as a
       share of the same with that port idle
     - 0.980 to 1.003 (target at least 0.90)
     - ``make test`` (``tb_isolation_*``)
   * - bytes of an unmarked peer with another peer of its class marked, as a
       share of the same with no marks
     - 0.997 to 1.000 (target within 3%)
     - ``make test`` (``tb_peer_two_ratio``)
   * - sign-off checks of CI
     - lint, elaboration, flip-flops, 68 of 71 planted faults killed with 1
       proved equivalent and 2 waived, coverage (99.9% of lines, 99.5% of
       branches, 135 of 135 cover points) and 8 of 8 proofs pass
     - ``.ci/run``

The README gives every figure in full (Measured results and Layout).

Known issues
~~~~~~~~~~~~

No test is known to fail. The known issues give each of the following with
its reason and figures:

* ``tl_sched`` laid out on its own misses setup at WC (185.60 ps) against the
  unit port budgets.
* Some units keep less than the 222 ps setup margin of synthesis at WC, and
  hold at BC is 8 to 19 ps in six units and thin on macro inputs in the
  whole block.
* The go-back-N delivery proof is bounded at 28 cycles, and the credit
  conservation proof through packer and unpacker at 16.
* A port takes a burst on an open grant only while the shared pool covers 16
  pieces for every open grant, and reservation charges count in full for
  about three cycles.
* The W ready of every ingress port follows the request queue's W line
  arbiter in the same cycle.
* ``counters_random`` reaches a NAK in an init flit only on some seeds.
* Holding freed room for the DRR turn costs about 19% of the grants in
  ``sched_drr_room_mixed``, and a class held by its cap or congestion limit
  gets less than its limit when other rounds are long.
* Enqueue sequence numbers are 16 bits wide, which can change preference
  after 32,768 younger enqueues.
* R at the target moves 0.93 lines per cycle on a mix of three reads to one
  write.
* A locally refused burst holds back both directions of its port and ID.
* A reset of the transmitting side, or link-up falling, cuts the flit in
  progress.
* The protocol, grant pipeline and deferral models leave out parts of the
  design (listed there), and the retrain count is left out of the protocol
  model.
* A lane that corrupts everything is kept from restarting the retrain count
  only by the peer's receive timeout.
* At eight ID bits, 16 IDs share a per-ID deferral row, an atomic front could
  wait in the returned-head register for streaming room, and neither has a
  test at that width.
* An ID's deferral bit clears one cycle late, which costs one deferral.
* ``tb_peer_strict_low_first`` keeps one cycle of margin on the watchdog
  target (4,159 against 4,160).
* The per-peer controller's unit test reads internal signals and fills its
  macro model by hierarchy.
* One port alone at the reset caps reaches a write data fraction of 0.425,
  and the figures of the requirements need raised caps or four ports.
* A port whose responses come back less than once in eight cycles while held
  ages like a stalled port, and now sooner when no class is a contender.
* Returned requests go ahead of DRR and strict priority while a list drains.
* A class short of deficit whose head its port holds is not due while
  another class can go.
* The drain flag of a port list is not set by the load that takes its front.
* The queued-entry compare of the peer lists' leaving-tail rule cannot act in
  the block, so a fault in it is caught by no test.
* ``tl_top.sv`` holds 619 lines of logic, all of it instances and wiring.
* The tracker's RREADY path reaches its streaming RAMs, the tracker holds
  16,665 flip-flops against its first budget of 11,000, and it releases one
  reserved read and loads one write completion per cycle for all ports.
* Two RAM FIFOs of similar shape stand side by side in the packer.
* The unit constraints' 30% port budgets are checked on the grant path only.
* ``NoReadWhileDraining_A``'s ready half cannot fail, and some ports of split
  modules exist only for their assertions.
* The SRAM macros have one Liberty file for both corners, some layout steps
  run in the slow corner's mode only, only the router's DRC runs, and there
  is no LVS.
* The gate-level runs use cell models without timing and need the testbench
  width to equal the RTL default.

Release 1.0
-----------

Release 1.0 (tag ``v1.0``) has every feature of the requirements built and
tested at the top level.
