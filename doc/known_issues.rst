============================
Bankstown-D2D Known Issues
============================

1. Features not yet built
=========================

The features below are specified in doc/interface.rst but not yet built. Each line gives the
reason.

* Format 2 (68-byte flits, 4-byte shift, PDS, zero fill and realignment): the 256-byte path with
  retry is built first, and the lane structure is kept ready for it. Until then Format 2 is left
  out of the capability advertisement.
* Formats 1, 4, 5 and 6 datapath: they follow Format 3 in the build order and differ from it only
  in header and CRC positions, or in having none.
* Parity negotiation details (ParityFeature handshake in Retrain, N checked against the partner):
  parity comes after multiplexing in the build order.
* Power states (L1, L2, Active.PMNAK and the PM sideband handshake): they come after parity in the
  build order.
* Coverage and formal targets (make coverage, make formal): they join CI once every unit runs at
  the top level.
* Place and route (make pnr) and the routed equivalence check: they run for a release, after the
  RTL is complete.

2. Failing tests
================

The tests below are in the suite and known to fail. Each line gives the reason.

* latency: Format 6 is not built yet, so the latency figures cannot be measured in that format.

3. Missed targets
=================

No target has been measured yet.
