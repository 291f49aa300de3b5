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
   * - ``tb_basic_rw_xstart``
     - Started from unknown register values instead of random ones, both
       endpoints send only init flits and the link never becomes active. Some
       state that decides the handshake still depends on unwritten storage.

Missed targets and unmeasured figures
-------------------------------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Status
   * - under 60,000 flip-flops outside SRAM macros (``make flops``)
     - Missed. The unit syntheses count about 30,400 in the tracker, 20,400 in
       the four ingress ports, 13,300 in the unpacker, 8,800 in the packer and
       5,400 in the retry unit, well over the target in total.
   * - 450 MHz at the slow corner for the whole block (``make synth``)
     - Each unit alone was synthesized and timed by its designer. The full
       block has not been timed yet.
   * - routed layout, equivalence of the routed netlist and the gate-level run
       (``make pnr``)
     - Not run. ``make pnr`` fails with a message saying so.

Weaknesses
----------

* When reads are limited by response room and the classes use reads of
  different sizes, the classes whose smaller reads fit take the freed room
  first, so DRR byte shares drift from the weights (``sched_drr_room_mixed``
  measured 24% for a class whose weight share is 42%). That test checks the
  scheduling rules every cycle but not the shares. The round-end rule cannot
  fix this without bringing back review case 4.
* The enqueue sequence numbers that order a class's read and write heads, and
  all heads in FIFO mode, are 16 bits wide. A head that has waited past 32,768
  younger enqueues is ordered as the younger one, which changes preference
  only, never correctness.
* The target takes requests from its inbound queue in arrival order, so a
  write or atomic that waits on a block-hash hazard also holds every request
  behind it, reads included.
* For AtomicLoad, AtomicSwap and AtomicCompare the target returns the R
  response code. An error that the memory reports on B alone is not passed to
  the requester.
* New per-class reservations (``RQ_MIN``) take effect only when the request
  queue holds no entry and no block, which can take a long time under
  continuous traffic.
* A locally refused burst holds back both directions of its port and ID until
  its response has been delivered, which is stricter than the specification
  requires.
* A flush in the middle of a flit cuts that flit on the wire. The receiver
  drops the partial flit when the next start of flit arrives, but the PCS beat
  stream is not flit-aligned across a link down.
* The link protocol model checks data flowing one way only in its regular run.
  With data both ways the safety checks pass but the liveness check does not
  finish within five minutes. The grant pipeline model leaves out multi-line
  reads, writes, the port cap and link flush.
* The retrain count of NAKs and replay-timer expiries is covered by the retry
  unit test only, because the count cannot be expressed in the model.
