Register block
==============

``tl_csr`` is the APB4 slave that holds the configuration of every unit, the
status and event counters, and the interrupt. Its registers are listed in the
Tartu-LSL register map, and this chapter describes how the block behaves.
The status words, the event counters and the interrupt status are kept in
the submodule ``tl_csr_status``, which decodes their addresses and returns
their read data to ``tl_csr``.

Bus timing
----------

The block decodes the address in the setup phase of every transfer and
registers the read data and the error flag there, so the access phase always
completes in its first cycle (PREADY is high from the first clock edge after
reset). A write takes effect at the
end of the access phase. PSLVERR is set for an unaligned or unmapped address
and for a write to a read-only register. Such a write changes nothing. PSTRB
selects the bytes a write changes, and PPROT is ignored.

Configuration
-------------

The read-write registers are kept as masked 32-bit words, and the
configuration structures of the units are wired from their fields. Bits
outside the fields are constant zero. The node ID goes to the link, the
tracker and the target from one register.

The per-port caps and PORT_WAIT are held between a floor and the size of
their pool. After PSTRB has merged the written bytes into the old value, a
PORT_CAP under 4 lines is stored as 4, because the tracker could never give a
256-byte read of that port shared room. For example, clearing only the second
byte of a cap of 256 leaves 4, not 0. The header caps are held between 16 and
512, BLOCKS between 16 and 128, WRITE_TAGS between 1 and 128, and PORT_WAIT
is at least 16, so a burst of 16 pieces always fits. PEER_FIELD.SHIFT is held
at 4 or below, so the 6-bit peer field stays inside the node ID, and a
CC_CTRL.MODE of 3 is stored as 2 (per peer). No PSLVERR is given, and each
register reads back the value in force.

An RQ_MIN write is limited so that the minimums of all classes leave 16
headers and 16 blocks shared, HEADERS first, then WRITE_HEADERS and BLOCKS
(Tartu-LSL Register Map, Requester). The room of a class is what the other seven
stored values leave of 496 headers and 112 blocks. Summing seven words is too
long a path in front of the compares, so we sum in every cycle the stored
values of every class but the one PADDR addresses and register the two
results (16 flip-flops). In the access phase of a write they therefore hold
the room of the addressed class as of the setup phase, which already shows a
write in the access phase just before it, and the write only compares the new
fields with them.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Output
     - Registers
   * - ``cfg_ingress_o``
     - CLASS_MAP0, CLASS_MAP1, APERTURE_BASE_LO/HI, APERTURE_MASK_LO/HI,
       NODE_FIELD
   * - ``cfg_rq_o``
     - RQ_MIN, PORT_HDR_CAP, PORT_LIMIT.BLOCKS, PEER_FIELD
   * - ``cfg_sched_o``
     - SCHED_MODE, QUANTUM0, QUANTUM1, GROUP, RATE, and SCHED_STATUS.PENDING
       as ``update``
   * - ``cfg_wd_o``
     - WD_THRESHOLD
   * - ``cfg_cc_o``
     - CC_CTRL, CC_TIMING, CC_STEP, CC_PEER_INDEX
   * - ``cfg_trk_o``
     - NODE_ID, PORT_CAP, PORT_LIMIT.WRITE_TAGS
   * - ``cfg_defer_o``
     - PORT_WAIT
   * - ``cfg_link_o``
     - NODE_ID, LINK_CTRL, LINK_TIMERS
   * - ``cfg_tgt_o``
     - NODE_ID, TGT_CONG

The scheduler fields are shadow registers. The scheduler reads them only
while ``update`` is set, at its next round boundary, and pulses
``sched_applied_i`` when it has taken them. A write with any byte strobe set to
a scheduler register sets ``update``, and ``sched_applied_i`` clears it. The
scheduler copies the registers one cycle before it pulses
``sched_applied_i``, so a write in that cycle or in the pulse cycle itself is
not in the copy. Such a write keeps ``update`` set, and the scheduler takes
the new value at the following boundary. ``update`` is also set by
reset, so the scheduler starts from the register reset values whatever its own
reset state is.

Counters and interrupts
-----------------------

Each counter adds its event in the cycle after the event and wraps at 2^32.
GRANT_BYTES adds the ``bytes`` field of the scheduler status, and DEFERRALS
counts the scheduler status's ``defer`` pulses of each class. DEFER_STATUS
shows ``defer_status_i`` of the request queue as it is, and CC_PEER_RATE shows
``peer_rate`` and ``peer_rate_valid`` of ``cc_status_i`` in the same way. Link counters
come from the retry unit (CRC errors, NAKs sent and received, replays,
timeouts) and from link control (retrains, link downs).

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Bit
     - Event
   * - 0
     - link down (``link_status_i.link_down_evt``)
   * - 1
     - link up (``link_status_i.link_up_evt``)
   * - 2
     - retrain request (``link_status_i.retrain_evt``)
   * - 3
     - watchdog expiry of any class, of its head or of its held fronts
       (``wd_status_i.expire_evt``, ``wd_status_i.front_evt``)
   * - 4
     - request for another node at the target (``tgt_status_i.node_error_evt``)
   * - 5
     - error response from memory at the target (``tgt_status_i.poison_evt``)

An event sets its bit in INTR_STATUS, and a write of one clears it. An event
and a clear in the same cycle leave the bit set. ``irq_o`` is the OR of the
bits set in both INTR_STATUS and INTR_ENABLE.

Verification
------------

The test ``csr_regs`` (``dv/unit/target/tb_csr.sv``) takes the register list
from the C header, through ``dv/unit/target/csr_vectors.py``, so the header
and the RTL are checked against each other. It checks over APB:

- the reset value of every register with a fixed reset, and a read in the first
  cycle after reset;
- every read-write register with random data and random strobes, all ones
  (which shows the implemented bits) and zero strobes;
- PORT_CAP of every port written as 0 to 3, with unimplemented bits set and
  with only its second byte cleared, reading back 4 at the register and at
  ``cfg_trk_o``, and 5 and small low bytes kept as written;
- every configuration output field against the data written;
- PEER_FIELD.SHIFT written as 0 to 7 and CC_CTRL.MODE as 0 to 3, reading back
  and driving ``cfg_rq_o.peer_shift`` and ``cfg_cc_o.mode`` as 4 and 2 above
  the ceilings, every CC_PEER_INDEX value at ``cfg_cc_o.peer_index``, and
  CC_PEER_RATE following ``cc_status_i`` with and without VALID while writes
  to it give PSLVERR and change nothing;
- that every read-only register gives PSLVERR on a write and keeps its value;
- PSLVERR on 64 random unmapped addresses and on unaligned accesses;
- each interrupt bit alone, its enable, write one to clear, a clear without
  strobes and a write of zero;
- every counter against a count of 2,000 cycles of random events;
- the live status registers against random unit status;
- the scheduler update flag at reset, after ``sched_applied_i``, after writes
  with and without strobes, and after a write in the cycle before
  ``sched_applied_i``.

It passes on two seeds in the simulator, from random register state, and in
Verilator.
