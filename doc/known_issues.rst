============================
Bankstown-D2D Known Issues
============================

1. Features
===========

Every feature of the interface specification is built: Formats 1 to 6 at 64, 128 and 256 bytes,
retry, both stacks with the 50% throttle, parity, the Adapter LSMs, the parameter exchange and the
registers. The items below are limits of the testbench rather than of the design.

* The partner model carries Format 2 with retry on and without parity only. Format 2 runs with
  parity or with retry off are checked against the RTL of the other side and the reference model.
* The random top-level runs draw Formats 3 to 6 only. Format 2 is covered by its directed tests.
* Coverage (``make coverage``) runs the top-level tests of eight builds that together take
  every parameter value that selects RTL, not the whole suite, and of the unit testbenches only
  that of retx at 256 bytes and 32 flits. The 21 rxunpack unit tests fail in Verilator 5.052,
  which returns one element for a queue slice that should be empty, and pass in the simulator
  (doc/verification.rst, section 9.2.1). One plan cover point, c_rescue of the packer, is excluded
  as unreachable.
* The Format 2 replay bound of the interface specification, section 12.9, is checked in every
  top-level Format 2 test, but its proof is bounded. It leaves out parity and throttled stacks at
  256 bytes, and covers only replays that start by 12 lclk after reset, 10 at 256 bytes. The
  longest start seen in a top-level test is 3 lclk below the bound. Section 5 lists the start
  that the proof found past the bound at 128 bytes.
* The stream proof is bounded at 19 lclk with a retry buffer of four flits, and the proofs of a
  whole flit's CRC in the formatter cover the first flit after reset (doc/verification.rst,
  section 9.1). The receive CRC check is checked in simulation only.

2. Sign-off checks not complete
===============================

The checks below are not complete, as the verification plan describes in its section 8.

* Place and route runs unit by unit (doc/synthesis.rst, section 8). Each of the 11 units passed
  ``make pnr-NAME`` on its own, bkd_retx, bkd_txpack and bkd_rxunpack at reduced RDI_BYTES, but
  one ``make pnr`` call over all units has not run to its end. The adapter is not laid out as one
  block, so a path through two units is timed only in two parts against port budgets, and the
  second bkd_fdi instance, DRC and LVS beyond the router's own check, and power were not run.
* The equivalence proof of the synthesized dual netlist (``make eqcheck``) runs with the check
  for pulses on clocks and resets turned off, because with it on the checker gave no answer
  (doc/synthesis.rst, section 9).
* Mutant 20 of ``dv/mutants/mutants.tsv`` is waived because its equivalence proof finished at 64
  bytes only. Mutant 28 is waived because its proof finished the base case at 64 and 256 bytes
  and not the induction step. Mutant 21 is proved at 64 and 256 bytes, not at 128. Mutant 24 is
  proved at 64 and 128 bytes on the current bkd_txpack, and at 256 bytes only on the form before
  the handshake tag, because the task did not finish in 60 minutes (formal/mutants/README.rst).

3. Failing tests
================

The tests below are in the suite, marked ``known:`` in ``dv/tests.list``, and fail as the design
and the testbench stand. Each line gives the reason.

* f2_goodput_dual: the Format 2 goodput ratio at a 100-lclk round trip is 79.90% (side 0) and
  80.71% (side 1) against 85%, with 133 and 128 flits corrupted in the measurement. Go-back-N with
  the 254-number window allows 78.3% to 79.7% there by calculation (architecture, section 7, and
  design review DR-6). Without errors the window holds Format 2 to about 55% payload, and each
  corrupted flit costs a replay of the whole window.
* r2_pds_explicit_corrupt_dual: the stimulus of the retry model's counterexample R2 cannot be
  reached at 256 bytes, because the Ack NOP that opens the first beat after a PDS makes the later
  payload lanes of that beat explicit (interface specification, section 12.1). The 64-byte line
  reaches it and passes.
* txpack_gap_partial_w128 and txpack_gap_partial_w256: the packer unit testbench drives beats with
  fewer lanes than the credit and no fill NOPs, which the arbiter no longer sends (architecture,
  section 4.9). The packer then leaves the RDI idle inside the stream. The tests stay to show the
  packer's behaviour on such input.
* rs_f2_crc_w128_s2: in a Format 2 stress run at 128 bytes with retrains, LinkReset, a stall and
  L1, the wire monitor finds a flit from side A with a bad CRC and no channel error. The receiver
  drops the flit by its CRC and no wrong data is delivered, but whether the transmitter or the
  monitor's framing is at fault has not been found.

4. Weaknesses
=============

The weaknesses below were found by reasoning or during the design. No test fails because of them.
Each line gives the effect and its cause.

* Fill NOPs while parity has moved the grid. In the 256-byte formats with parity the stream may
  pause only when the flit grid is back on the beat grid, which at S = 4 and N = 1 can take about
  three parity windows. An idle link sends fill NOPs for that long, and a PHY stall waits as long
  for its acknowledge (896 lclk is the longest seen).
* Packer residue buffer area. The residue buffer holds 5S+4 blocks in flops, 12,288 flops at 256
  bytes, and the Format 2 path doubles the packer's area with its word rotator and the six-way
  write choice per entry.
* The M1 case at the top level. m1_ack_ends_replay passes, but the RTL replays flits that an Ack
  has already purged, so a replay never skips ahead there and the number condition of the
  interface specification, section 12.1, is reached only by the front-end unit test
  (front_f6_m1_w256_dual) and checked by the formatter's checker in every test.
* The four-lane sequence check in bkd_rxseq and the replay lane walk in bkd_retx and bkd_arb run
  one flit after another in one cycle. The synthesis of the dual build meets 360 MHz with them,
  but their layout margin is small (doc/synthesis.rst).
* Replay chains in Format 2. A replayed flit whose number the receiver has passed by more than 127
  is taken as out of order rather than as a duplicate (interface specification, section 12.3), and
  its Nak carries a newer number, which starts a further replay. In Format 2 at 256 bytes more than
  127 flits are accepted in one round trip, so a Nak that was not needed, such as one sent for a
  corrupted NOP before the next flit is accepted, can start a chain of replays of flits already
  delivered. A trace of f2_goodput_dual shows such chains, and the run counts 316 and 313 replays
  for 133 and 128 corrupted flits. No flit is lost or delivered twice, but the chains take RDI time
  (architecture, section 7).

5. Missed targets
=================

The targets below are measured and missed. Each names the make target that measured it.

* The Format 2 replay-start bound of the interface specification, section 12.9, at 128 bytes. The
  replay proof (``make formal``, tasks f128 and tf128 of the replay proof, reported as known
  failures) loads the first replayed block 17 lclk after the Ack/Nak register against 16, with
  two PDS closing entries in the packer's residue ahead of the restart. The packer's credit counts
  residue entries but not the fill owed after each closing entry, and the arbiter closes the
  stream with a PDS in every idle credit cycle, so with sparse traffic several fills can wait
  ahead of a replay. The bound of section 12.9 allows one fill. Counting owed fill in txp_credit,
  or holding back the PDS while a replay is read, would bound the wait; neither is built, and no
  deeper search for the longest wait was run.

* Format 2 goodput with errors at a 100-lclk round trip: 79.90% and 80.71% of the error-free figure
  against 85%, with 133 and 128 flits corrupted (``make test T=f2_goodput_dual``). Go-back-N with
  the 254-number window allows 78.3% to 79.7% at that round trip by calculation (architecture,
  section 7), so the target is out of reach of this retry scheme (DR-6).
