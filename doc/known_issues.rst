Known issues
============

Each line is a failing test, a missed target, a feature not yet built or a
weakness found by a test, a review or by reading the design, with its reason.
Failing tests are also listed in ``dv/known_failures.txt``, which lets
``make test`` run them without failing.

Failing tests
-------------

No test of ``make test`` fails at present. ``dv/known_failures.txt`` lists a
test here and in that file whenever one does.

Missed targets and unmeasured figures
-------------------------------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Status
   * - 450 MHz at the slow corner for the whole block after layout
     - Not measured. The block is laid out unit by unit and has not been
       assembled from its routed units, so the paths between units are timed
       only against the port budgets of the unit constraints. The synthesis
       estimate of the whole block (``make synth``) meets the clock with
       281 ps to spare, 59 ps beyond the 222 ps margin that synthesis aims
       for (273,299 cells, 53,212 registers).
   * - routed layout of every unit with no negative slack at either corner,
       and equivalence of each routed netlist (``make pnr``)
     - Every unit is routed with no unrouted net and no router DRC violation,
       and every routed netlist is proved equal to its RTL. Eleven of the
       twelve units have no negative slack at either corner, and
       ``tl_sched`` misses setup at WC (next row). Several units keep less
       setup slack at WC than the 222 ps that synthesis aims for, all on
       paths to an output port: ``tl_req_queue`` 42 ps (``head_o``),
       ``tl_link_ctrl`` 61 ps (``link_active_o``), ``tl_tracker`` 76 ps
       (``head_status_o``),
       ``tl_cc`` 94 ps (``rate_o``), ``tl_csr`` 116 ps (``cfg_sched_o``) and
       ``tl_watchdog`` 138 ps (``expired_o``). The hold slack at BC is
       thin in ``tl_target`` (6 ps) and ``tl_flit_pack`` (10 ps).
   * - ``tl_sched`` laid out on its own with no negative setup slack at the
       slow corner (``make pnr``)
     - Missed after two changes to the scheduler's RTL. The grant path runs
       in one cycle from the request queue's registers through the tracker
       and the scheduler back into the request queue. The unit constraints
       give its ports budgets that add up to one period along that path, and
       the scheduler's share is the 570 ps between the tracker's tag and room
       state (810 ps) and the granted class and direction (1380 ps). Best
       figure after layout, with the port clock at the tree delay of each
       corner: -126.45 ps at WC from ``head_status_i`` to ``grant_o[40]``
       (the direction), with hold, the BC corner, routing, router DRC and
       equivalence passing (``make pnr``, through ``syn/pnr/pnr_report.py``
       and ``make tools-equivalence-tl_sched``). Unit synthesis misses by
       181 ps. ``make pnr`` lays the unit out all the same and fails on this
       slack. The whole block meets the path in ``make synth``, where the
       units are optimized together and no buffers sit at their ports.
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

* Space in the request queue is taken after the AXI handshake, not at it. With
  the queue full, a port still accepts about five write bursts into its AW
  queue and sub-request registers before AWREADY falls, and their W beats
  then wait in the W FIFO. We saw it in a copy of ``rq_reserve`` with every
  RQ_MIN at zero, where port 3 accepted five writes of class 1 and refused
  the rest while class 0 held the queue.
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
  ``retry_replay_count`` does, 6 to 16 times per seed.
* Holding freed room for the class whose DRR turn it is keeps the byte shares
  when reads of different sizes are limited by response room, but the held
  lines are idle while they collect. In ``sched_drr_room_mixed`` (seed 1)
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
  (``target_rate``, R and W together 1.24). Each write response takes a cycle
  of its own on the response VC, and no line moves in that cycle.
* A locally refused burst holds back both directions of its port and ID until
  its response has been delivered, which is stricter than the specification
  requires.
* A reset of the transmitting side, or PCS link-up falling, cuts the flit in
  progress on the wire, so the PCS beat stream is flit-aligned across a link
  flush but not across those two events. The stream restarts with a start of
  flit, and the peer counts one bad flit.
* The link protocol model checks liveness with data both ways only when no
  link goes down, because with link downs its liveness pass runs past five
  minutes. With data both ways and one link down it checks safety only. The
  grant pipeline model leaves out multi-line reads, writes, the port cap and
  link flush.
* The retrain count of NAKs and replay-timer expiries is left out of the
  protocol model, because the count cannot be expressed there. The retry
  unit test and the top-level ``retrain_count`` test cover it.
* The retrain count starts again after QUIET_TIME cycles with nothing
  unacknowledged and no NAK. A lane that corrupts everything we send is kept
  from starting it again only by the peer's receive timeout, which takes the
  link down first while the peer's quiet time is no longer than ours.
* The room check of each tracker port counts the line handed out in the same
  cycle, so ``rd_line_ready_i`` reaches the read enables of the streaming RAMs
  and the read address of the shared response buffer. With the ingress driving
  R from the tracker's line, the path starts at RREADY. Synthesis of the whole
  block (``make synth``) leaves 64 ps beyond its margin on the latest path from
  an input (``pcs_link_up_i``), so the paths from RREADY have more than that.
* The tracker holds 16,862 flip-flops against its unit budget of 11,000
  (``make flops``). Its per-tag arrays are 4,096 bits or less each and are
  read for all tags at once, so the RAM wrappers keep them in flip-flops. The
  block as a whole is under 60,000 because the other units are under their
  budgets. Dropping the tracker's port output FIFOs would save about 4,450
  more, but needs the ingress to take R lines against credits.
* The ingress W FIFO uses 13 register-file macros per port (52 in all, about
  5,300 um2) to save about 565 flip-flops per port (about 165 um2 each), which
  costs far more area than it saves. It is kept because the ports are over
  their flip-flop budget without it.
* Three RAM FIFOs of similar shape stand side by side: the common ring
  (``tl_ring``) used by the unpacker and the packer's prefetch, the ingress W
  FIFO (``tl_ingress_ram_fifo``), whose RAM read data is the FIFO head, and the
  packer's own head logic around its ring, which does the same as the ingress
  FIFO. One common FIFO whose read data is the head would serve all three.
* The unit constraints give every input and output port of a unit 30% of the
  clock period on the far side and 5% for hold, except on the grant path,
  where each net has a crossing time measured by unit synthesis of both
  sides. The default shares have not been checked against the neighbouring
  units' real paths.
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
