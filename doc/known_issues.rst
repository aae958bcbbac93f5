============================
Bankstown-D2D Known Issues
============================

1. Features
===========

Every feature of the interface specification is built: Formats 1 to 6 at 64, 128 and 256 bytes,
retry, both stacks with the 50% throttle, parity, the Adapter LSMs, the parameter exchange and the
registers. The items below are limits of the testbench rather than of the design.

* The partner model carries Formats 2 to 6 with retry, both stacks, the 50% throttle, software
  retrain, L1 and stack LinkReset, and Format 2 also with retry off and with parity. It sets up
  parity in Format 2 only, answers a ParityFeature Req in Formats 3 to 6 with a Nak, and has no
  L2, Disabled or hold-back.
* The ``rnd_`` random runs draw Formats 3 to 6. The Format 2 random task (the ``rf2_`` lines and
  ``make sweep``) draws Format 2 at every width with retry on and off, parity, both stack counts,
  the 50% throttle and every link event, also with the partner model as side B. With retry off it
  corrupts no flit, keeps the sinks at 100% and stalls a sink for at most four flit times, because
  the link would go to LinkError. Its first sweep of 2,000 seeds ran on the RTL before the fixes
  RV-1, RV-2, RV-4 and RV-5 of the design review record and found 86 failures. A third sweep of 400
  seeds on the release RTL found only a false failure of an end check (section 3, and
  doc/verification.rst, section 3.10).
* A seed line of ``dv/tests.list`` repeats its run only on the testbench it was recorded on. A
  change of the testbench shifts the simulator's random streams, so after one the line draws a
  different run. The failing sweep seeds are therefore also kept as lines with every draw pinned
  by a +PIN_ plusarg (the ``rs_f2_`` lines), which repeat on any testbench.
* Coverage (``make coverage``) runs the top-level tests of eight builds that together take
  every parameter value that selects RTL, not the whole suite, and of the unit testbenches only
  that of retx at 256 bytes and 32 flits. The 21 rxunpack unit tests fail in Verilator 5.052,
  which returns one element for a queue slice that should be empty, and pass in the simulator
  (doc/verification.rst, section 9.2.1). One plan cover point, c_rescue of the packer, is excluded
  as unreachable.
* The Format 2 replay bound of the interface specification, section 12.9, is checked in every
  top-level Format 2 test, but its proof is bounded. It leaves out parity and throttled stacks at
  256 bytes, and covers only replays that start by 12 lclk after reset, 10 at 256 bytes. At 128
  bytes the proof and two tests miss the bound by 1 lclk (sections 3 and 5).
* The stream proof is bounded at 19 lclk with a retry buffer of four flits at RDI_BYTES 256 in
  Formats 4 to 6. Within that bound it reaches a replay of a full buffer, a Nak during a replay and
  two replays back to back, but not sequence wrap or a timeout replay. k-induction did not close:
  with the window invariants of the harness the induction step stayed undecided after 10 minutes
  at depths 4 and 6, and its earlier counterexamples started from states that the invariants then
  excluded. The handshake, stored Nak and Ack-pending state are not yet covered by an invariant
  (doc/verification.rst, section 9.1). The proofs of a whole flit's CRC in the formatter cover the
  first flit after reset, and the receive CRC check is checked in simulation only.

2. Sign-off checks not complete
===============================

The checks below are not complete, as the verification plan describes in its section 8.

* Place and route runs unit by unit (doc/synthesis.rst, section 8), bkd_retx, bkd_txpack and
  bkd_rxunpack at reduced RDI_BYTES. One ``make pnr`` call over all 11 units ran to its end with
  every unit passing, in 2,948 s on a heavily loaded machine, on the RTL before the release fixes.
  The five units whose RTL changed since (bkd_lsm, bkd_rxseq, bkd_txfmt, bkd_txpack and
  bkd_rxunpack) were laid out again one by one on the release RTL and pass, but no single ``make
  pnr`` call was run over the release RTL. The adapter is not laid out as one block, so a path
  through two units is timed only in two parts against port budgets, and the second bkd_fdi
  instance, DRC and LVS beyond the router's own check, and power were not run.
* The equivalence proof of the synthesized dual netlist (``make eqcheck``) runs with the check
  for pulses on clocks and resets turned off, because with it on the checker gave no answer
  (doc/synthesis.rst, section 9).
* Three proofs that run by hand, outside ``make formal``, were not run on the release RTL.
  formal/rxunpack_f2 proves bkd_rxunpack_f2 equal to an earlier form that predates the
  realignment header rule of the interface specification, section 8.2, so it no longer applies
  and needs a new reference. formal/rxseq_split and the proof of mutant 21 had their harnesses
  connected to the stack session bits, and the rxseq_split proof now assumes B1[0] = 0 with retry
  off because its reference predates the bit.
* CI time. The run of ``.ci/run`` on the release RTL took 4,321 s on a machine loaded by the
  sign-off runs (test 1,383 s, then coverage 2,723 s and formal 1,751 s side by side). Coverage
  used 9,005 s and formal 3,407 s of processor time, so an idle 8-core machine needs about 35 to
  40 minutes, over the half-hour aim. That run failed coverage only on the two tests now tagged
  simonly (doc/verification.rst, section 9.2.2), and the full run was not repeated after the change.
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

* txpack_nak_sparse_w128 and rs_f2_replay_bound_2_w128_m2_d111_s1: a Format 2 replay at 128 bytes
  after sparse traffic starts 17 lclk after the Ack/Nak register against the bound of 16, behind the
  fill owed after PDS closing entries in the packer's residue (section 5). The second line has
  parity on and was found by the seed sweep.

* rs_f2_nak_check_1_w256_m4_d32_s1 and rs_f2_nak_check_2_w128_m4_d192_s1: seeds of the second and
  third sweeps. The end check of the Format 2 random task wants a Nak for every flit that reached
  the reference receiver with a bad CRC. In both the corrupted flit was a NOP, and the next
  payload flit was accepted before any header carried the scheduled Nak, which clears it
  (interface specification, section 12.2). Both streams are exact and a lost Ack was recovered by
  the replay timer, so the check, not the design, is wrong. It needs the reference receiver's Nak
  state at each header the RTL sends.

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
* False realignment in Format 2. A realigning receiver takes the first beat whose first data
  lane starts with a header that meets the realignment header rule and a 68-byte window that
  passes CRC (interface specification, section 8.2). After a lost first flit it tests beats whose
  first data lane lies inside a flit, and such a window is taken, as calculated for random flit
  bytes, with a chance of about 1.4 x 10^-6 per tested beat with retry on and 3.7 x 10^-9 with
  retry off, against 1/65,536 before the rule. The receiver then locks off the sender's grid. It
  applies the window's Ack/Nak field, which in range would purge flits not yet received, and
  delivers the window when it reads as a payload flit with an explicit number equal to E. The
  flits after it fail CRC and are recovered by a Nak. In rs_f2_crc_w128_s2 the RTL receiver of
  side B and the reference receiver both realigned so on the beat received at lclk 42711, on a
  window that read as a marked NOP, with no effect beyond the Nak. That run predates the rule and
  has not been repeated. The wire monitor counts these realignments and leaves the flits framed
  after them unchecked for CRC. txcrc_false_lock_dual and _w128_dual show a forged window that
  meets the rule still taken, and realign_refused_w128_dual and _cmd_dual show one that misses it
  passed by.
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
  replay proof (``make formal``, tasks f128 and tf128, reported as known failures) loads the first
  replayed block 17 lclk after the Ack/Nak register against 16, with two PDS closing entries in the
  packer's residue ahead of the restart. The packer's credit counts residue entries but not the
  fill owed after each closing entry, and the arbiter closes the stream with a PDS in every idle
  credit cycle, so with sparse traffic several fills can wait ahead of a replay, where the bound
  allows one. A credit that counted the owed fill while the residue held at least 2S entries met
  the bound in every task of the proof and in txpack_nak_sparse_w128, but a Format 2 random run at
  128 bytes then found the RDI idle inside a stream without a PDS (rs_f2_gap_1_w128_m1_d192_s1,
  which passes on the release RTL), so it was withdrawn. Holding back the PDS while a replay is read
  is the other way, and it is not built. The start is late by one lclk and no flit is lost.

* Format 2 goodput with errors at a 100-lclk round trip: 79.90% and 80.71% of the error-free figure
  against 85%, with 133 and 128 flits corrupted (``make test T=f2_goodput_dual``). Go-back-N with
  the 254-number window allows 78.3% to 79.7% at that round trip by calculation (architecture,
  section 7), so the target is out of reach of this retry scheme (DR-6).
