============================
Bankstown-D2D Known Issues
============================

1. Features not yet built
=========================

The features below are specified in doc/interface.rst but not yet built. Each line gives the
reason.

* Format 2 (68-byte flits, the 4-byte shift, PDS, zero fill, implicit PDS, the receive byte
  shifter, realignment and UE REALIGN): the 256-byte formats with retry were built first, and the
  lane structure is kept ready for it. The capability advertisement leaves Format 2 out, while
  CAP1.FMT_SUP still reads 3Fh and so reports all six formats as supported.

The sign-off checks below are not complete yet, as the verification plan describes in its
section 8.

* Line and branch coverage (``make coverage``): the target is not written yet.
* Proofs other than the CRC proof: the order, throttle, LSM ordering and replay-start proofs are
  not written yet. The CRC proof passes in ``make formal`` but stays outside CI because it takes
  about 40 minutes on 2 cores.
* Mutants 20 and 21 of ``dv/mutants/mutants.tsv`` are waived: their equivalence proofs finished
  at some widths only (20 at 64 and 128 bytes, 21 at 256 bytes) within 15 minutes.
* Place and route (``make pnr``) and the routed equivalence check: they run for a release.

2. Failing tests
================

The tests below are in the suite, marked ``known:`` in ``dv/tests.list``, and fail on the RTL as
it stands. Each line gives the reason.

* m2_timeout_crossing_nak: the RTL stores no Nak number on a timeout replay, so the crossing Nak
  restarts it as a second counted replay.
* m3_handshake_nak_repeat: the RTL stores no Nak number on the handshake replay, so later copies
  of the handshake-ending Nak restart it as counted replays.

3. Weaknesses
=============

The weaknesses below were found by reasoning or during the design. No test fails because of them.
Each line gives the effect and its cause.

* Start skew drops first beats. Each side's RDI input register takes beats only while its own
  datapath runs. If one side resolves the format more than about 11 lclk before the other, the
  other drops the first beats it receives. At 64 and 128 bytes this misaligns the flit framing for
  the rest of the Active period, and with parity it also shifts the parity count. It has not been
  seen failing, and tb_bringup_skew_dual and tb_bringup_skew_single pass with a 100-lclk PHY skew.
* Unexpected LinkMgmt messages are kept and never flagged. A LinkMgmt message that the LSM's state
  does not expect is kept until the LSM changes state and is never answered. It does not set CE
  SB_UNEXP, as the interface specification (section 9.3) asks, because bkd_lsm has no port for
  that event.
* Fill NOPs while parity has moved the grid. With parity in effect the stream may pause only when
  the flit grid is back on the beat grid, which at S = 4 and N = 1 can take about three parity
  windows. An idle link sends fill NOPs for that long, and a PHY stall waits as long for its
  acknowledge (896 lclk is the longest seen).
* Packer residue buffer area. The residue buffer holds 5S+4 blocks in flops, 12,288 flops at 256
  bytes, because the credit rule reserves a whole flit and the two beats in flight on top of the
  blocks that parity displaces. No smaller sizing has been worked out.
* Parity lapses after L1 and after the first bring-up. Parity settings take effect only at an
  Active entry that follows a parity handshake in Retrain. An Active entry without one (first
  bring-up, L1 exit) runs without parity until software writes CTRL.SW_RETRAIN again.
* Escalation runs on while the PHY is slow to retrain. The retry logic does not wait after a
  Retrain request. If the PHY keeps the RDI Active, further replay timeouts keep escalating and
  can reach RETRAIN_LIMIT and LinkError before the first Retrain is served.
* Untested rules. Format 1, the 50% throttle (with its stall bound of 12 flit times) and the
  register access rules (PSLVERR, byte strobes, concurrent requests) have no test yet. The planned
  tests are listed in the verification plan, section 3.7.

* Retry rules that the retry model showed unsafe. The Murphi retry model (doc/models.rst) found
  three rules of the specification's section 12 that the RTL follows and that are wrong. An Ack
  that ends or shortens a replay can leave the next flit carrying an implicit number that is not
  the previous payload number plus one, so the receiver reads the wrong number (M1). A timeout
  replay stores no Nak number, so the partner's Nak for the same loss restarts it as a second
  counted replay (M2). The Nak that ends the sequence-number handshake is not stored, so its
  repeats restart the handshake replay as a counted replay (M3). M2 and M3 cost extra replays and
  can bring a Retrain early. M1 can deliver a flit under the wrong number. The fixes are in
  doc/models.rst and are not yet in the specification or the RTL.
* Crossing LinkMgmt requests. The sideband model found that two crossing LinkReset or Disabled
  requests each make their LSM a responder, so the partner's later response is unexpected (S1).
  The RTL drops it without a flag, so the effect is only that the specification's table lists a
  legal sequence as unexpected.
* Directed test for M1. The tests for the counterexamples M2, M3, S1, the timer half of DR-3 and
  the unsent-flit case of R6 are in the suite; the one for M1 is not written yet.
* A lost Ack near the replay timeout. With a Nak that arrives one lclk before the replay timer
  expires (dr3_nak_at_timeout with +NAK_LEAD=20 and no +NAK_DELAY), side B accepted flits 3 and 4
  by the reference receiver's account but sent only an Ack of 3, and side A replayed flit 4 once
  more after 375 flit times. It looks like the hazard of doc/models.rst, section 1.3, where an Ack
  made pending in one flit time is cleared by sending an older Ack. It costs one counted replay and
  loses no data. No test holds this case yet.

4. Missed targets
=================

No target has been measured as missed. The efficiency target in Format 2, and its goodput report,
wait for the Format 2 datapath.
