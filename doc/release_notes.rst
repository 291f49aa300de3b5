Release notes
=============

Since release 1.0
-----------------

The next release, 1.1, carries port isolation and per-peer congestion
control, the first of the later features of the requirements, on top of
release 1.0. It is not tagged yet, because the routed netlist of the whole
block has not been proved equal to its RTL and ``make coverage`` misses eight
cover points (see the known issues). Both park requests on
deferred lists in the request queue's link RAM and return them through one
returned-head register, so they share one deferral engine.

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
* ``make pnr-top`` lays out the whole block flat at both corners.

The figures are in the README (Measured results and Layout),
each with the make target that measured it. Every known issue is listed in
``doc/known_issues.rst``.
