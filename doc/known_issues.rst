============================
Bankstown-D2D Known Issues
============================

1. Features
===========

Every feature of the interface specification is built: Formats 1 to 6 at 64, 128, 256 and 512
bytes, retry, both stacks with the 50% throttle, parity, the Adapter LSMs, the parameter exchange
and the registers. The 512-byte build is the first item of the later work. It runs end to end and
passes its tests, and its open items (timing at 500 MHz, layout, proof depths and the seed sweep)
are listed in section 6. The items below are limits of the testbench and of the proofs rather than
of the design.

* The partner model carries Formats 2 to 6 with retry, both stacks, the 50% throttle, parity in
  every format, software retrain, L1, L2, Disabled, stack LinkReset and the advertisement
  hold-back, and Format 2 also with retry off. It sends an LM Rsp stall every 4 ms for a kept
  Req Active, but it has no LinkMgmt or ParityFeature Req timer and no CE registers, so those are
  checked on the RTL side only. Its
  L2 runs leave the session watch of the testbench off. A replay that it starts on its timer does
  not store the purged number as the stored Nak of the interface specification, section 12.4, so
  the matching Nak could start a second replay there, which no test was seen to reach. When an Ack
  during a replay purges flits not yet resent, it skips them and restarts the replay, which the
  transmit checker of the reference requires, although the specification leaves it free whether
  such flits are still replayed.
* The Formats 3 to 6 random task (the ``rnd_`` lines and ``make sweep GROUP=f36``) takes only
  +CYCLES. It has no +PIN_ plusargs and draws no retry-off run, so a failing seed of that group is
  kept by its seed alone. +PIN_EVENTS of the Format 2 task takes the events 0 to 4, so a run whose
  events include L2 or Disabled is also kept by its seed.
* Every random source of the testbench draws from its own stream, seeded from the line's seed and
  the source's name, so a seed line repeats its run after a change elsewhere in the testbench. A
  change to the draws of a source itself, or to the build of the line, still gives a new run.
* Coverage (``make coverage``) runs the 65 tests of ``dv/cov/selection.txt`` in six builds, not
  the whole suite, and of the unit testbenches only that of retx at 256 bytes and 32 flits. The
  selection was made from the per-test counts of the full coverage run on the RTL before the last
  change to bkd_rxseq_ack. The rxunpack unit tests now pass in Verilator 5.052 (80 lines over nine
  parameter sets), but no rxunpack unit build is in ``make coverage``. One plan cover point,
  c_rescue of the packer, is excluded as unreachable.
* The Format 2 replay bound of the interface specification, section 12.9, is checked in every
  top-level Format 2 test and proved by bounded model checking at 64, 128 and 256 bytes. The proof
  leaves out parity and throttled stacks at 256 bytes, and covers only replays that start by 12
  lclk after reset, 10 at 256 bytes.
* The stream proof is bounded at 19 lclk with a retry buffer of four flits at RDI_BYTES 256 in
  Formats 4 to 6. Within that bound it reaches a replay of a full buffer, a Nak during a replay and
  two replays back to back, but not sequence wrap or a timeout replay. k-induction did not close.
  The handshake, stored Nak and Ack-pending state are not covered by an invariant
  (doc/verification.rst, section 9.1). The proofs of a whole flit's CRC in the formatter cover the
  first flit after reset, and the receive CRC check is checked in simulation only.
* The Format 2 unpacker has no proof of its own. Its earlier equivalence proof compared it with a
  form that predates the realignment rules of the interface specification, section 8.2, and was
  removed. A reference with the second-flit rule would be a copy of the same RTL, and a proof
  against an independent model needs invariants over the 1,024-bit residue that were not written.
  The rule is checked by the unpacker unit tests, the unpacker checker and the reference receiver
  in every top-level Format 2 test.
* The Murphi model of the sideband (doc/models.rst) counts the exchange timer as 8 ms in ticks of
  2 ms, not as the 10 ms count of the interface specification, sections 10.3 and 11.1.

2. Sign-off checks not complete
===============================

The checks below are not complete, as the verification plan describes in its section 8.

* Place and route runs unit by unit (doc/synthesis.rst, section 8), with bkd_retx, bkd_txpack and
  bkd_rxunpack at reduced RDI_BYTES. ``make pnr`` on commit f3cd572 routed all 11 units with no DRC
  violation, met setup and hold at WC and BC and proved every routed netlist equal to its RTL.
  bkd_rxunpack synthesizes to 44,325 cells at 64 bytes, its smallest width, so it is laid out
  above the 40,000 cells at which a unit is reduced. The three reduced units were not laid out at
  full size on this RTL. The adapter is not laid out as one block, so a path through two units is
  timed only in two parts against port budgets, and the reset release from bkd_rst_sync to the
  units' rst_n ports is timed by no run. The second bkd_fdi instance, DRC and LVS beyond the
  router's own check, and power were not run.
* Layout of the wide build. ``make pnr-wide`` lays out the units of the wide build at 2000 ps
  (doc/synthesis.rst, section 11). It was not run on the present RTL, so no unit of the wide build
  has a layout on it. bkd_arb, bkd_retx, bkd_txpack and bkd_rxunpack are laid out at 256,
  128, 64 and 64 bytes, so the logic that exists only at S = 8 in these units is timed at 500 MHz
  by synthesis alone.
* Seed sweeps. On commit 25a668e, whose RTL is that of commit dac8e78, 300 Format 2 seeds at 256
  bytes (``make sweep GROUP=f2 N=300 FIRST=400000``), 80 at 512 bytes (``make sweep GROUP=f2
  WIDTH=512 N=80``), 200 seeds of Formats 3 to 6 (``make sweep GROUP=f36 N=200``) and 280 Format 2
  runs with L1 and LinkReset pinned among their events passed. One 512-byte run (seed 100019)
  ran into the wall-clock limit after the simulator restarted it, and passed when run alone. The
  sweeps were not run on the later changes of bkd_lsm, the Format 2 packer's stall acknowledge
  and the replay side lookup of bkd_retx_buf.
* CI time. ``.ci/run`` misses the 30-minute aim. On a clean clone of commit 616580b it took
  3,183 s and failed in coverage, where three coverage compiles at once ran the machine out of
  memory. With the compiles limited by memory, coverage waits on the compile of the testbench top,
  which the LSM tests have made larger, about 12 minutes each (doc/verification.rst, section 8.2).
  On a clean clone of commit 949f67e, with nothing else running, ``.ci/run`` passed in 3,460 s,
  with coverage 3,090 s and formal 1,872 s side by side. Splitting the test tasks over several
  compile units was not tried.
* Longest replay start. The cover search of ``formal/replay/bkd_replay_longest.sby``, which looks
  for the longest Format 2 replay start at 64, 128 and 256 bytes, has not reached its full depth
  and was not run on the present RTL. The bound itself is proved at 128 bytes by the replay task
  f128 of ``make formal``, to a depth of 28 lclk, which passed in ``.ci/run`` on commit 949f67e.
* The equivalence proof of the synthesized dual netlist (``make eqcheck``) runs with the check
  for pulses on clocks and resets turned off, because with it on the checker gives no answer
  (doc/synthesis.rst, section 9). With it off the netlist of commit f3cd572 is proved equal.
* Mutant 20 of ``dv/mutants/mutants.tsv`` is waived because its equivalence proof finished at 64
  bytes only, and at 128 and 256 bytes the induction stayed at step 2 after 40 minutes. Mutant 28
  is waived because the reset value it flips reaches the unpacker's output only while the format
  is unresolved, where the output valid is masked. That was argued from the contract of bkd_pex
  and not proved. Mutant 21 is proved at
  64 and 256 bytes, not at 128. Mutant 24 is proved at 64 and 128 bytes on the current bkd_txpack,
  and at 256 bytes only on the form before the handshake tag (formal/mutants/README.rst).

3. Failing tests
================

The tests below are in the suite, marked ``known:`` in ``dv/tests.list``, and fail as the design
and the testbench stand. Each line gives the reason.

* f2_goodput_dual: the Format 2 goodput ratio at a 100-lclk round trip is 79.79% (side 0) and
  80.23% (side 1) against 85%, with 126 and 141 flits corrupted in the measurement. Go-back-N with
  the 254-number window allows 78.3% to 79.7% there by calculation (architecture, section 7, and
  design review DR-6). Without errors the window holds Format 2 to about 55% payload, and each
  corrupted flit costs a replay of the whole window.
* r2_pds_explicit_corrupt_dual and r2_pds_explicit_corrupt_w64_single: the stimulus of the retry
  model's counterexample R2 cannot be reached. At 256 bytes the Ack NOP that opens the first beat
  after a PDS makes the later payload lanes of that beat explicit (interface specification,
  section 12.1). At 64 bytes every Ack or Nak NOP closes its stream, so the explicit flit is the
  first or second after a PDS, where a corrupted flit is passed by in realignment without a Nak
  (section 8.2). Two attempts at 64 bytes reached the stimulus in none of 64 rounds.
* txpack_gap_partial_w128, txpack_gap_partial_w256 and txpack_gap_partial_w512: the packer unit testbench drives beats with
  fewer lanes than the credit and no fill NOPs, which the arbiter never sends (architecture,
  section 4.9). The packer then leaves the RDI idle inside the stream, and the packer checker's
  a_f2_no_idle_in_stream fires. The tests stay to show the packer's behaviour on such input.

4. Weaknesses
=============

The weaknesses below were found by reasoning, by one-line faults in copies of the RTL or during
the design. No test fails because of them.
Each line gives the effect and its cause.

* Fill NOPs while parity has moved the grid. In the 256-byte formats with parity the stream may
  pause only when the flit grid is back on the beat grid, which at S = 4 and N = 1 can take about
  three parity windows. An idle link sends fill NOPs for that long, and a PHY stall waits as long
  for its acknowledge (896 lclk is the longest seen). A stream that goes idle within the packer's
  hold distance of a window end (24 data blocks at 256 bytes, 68 at 512) also runs on with NOPs
  past the window end.
* Packer and unpacker buffer area. The packer's residue buffer holds 5S+4 blocks in flops, 12,288
  flops at 256 bytes, and the Format 2 path doubles the packer's area with its word rotator and
  the six-way write choice per entry. The unpacker holds a pending realignment candidate with its
  follower in a residue of 1,024 bits, which added about 18% to its area at 256 bytes.
* The M1 case at the top level. m1_ack_ends_replay passes, but the RTL replays flits that an Ack
  has already purged, so a replay never skips ahead there and the number condition of the
  interface specification, section 12.1, is reached only by the front-end unit test
  (front_f6_m1_w256_dual) and checked by the formatter's checker in every test.
* False realignment in Format 2. A realigning receiver that lost the first flit after a pause
  tests beats whose first data lane lies inside a flit. A window there is taken only when the
  flit position after it confirms it, so for random flit bytes a tested beat is taken with a
  chance of about 2.0 x 10^-12 with retry on and 1.4 x 10^-17 with retry off (interface
  specification, section 8.2). Such a realignment would apply the window's Ack or Nak field, which
  in range purges flits not yet received. txcrc_false_lock_dual and _w128_dual show a single
  forged window refused, and realign2_pair_dual and _w128_dual show a forged pair taken.
* Realignment delay. A true Format 2 realignment completes up to one beat later than under a
  test of the first flit alone, and for up to 15 beats at 64 bytes (7 at 128, 3 at 256) after it
  a flit can reach the FDI one lclk later than the 6 lclk of the empty-link latency. At 64 bytes a
  first-lane flit is passed by untested when a one-lane beat left an earlier candidate pending and
  the next beat has two or more data lanes, a case that the parity slots never produce.
* The four-lane sequence check in bkd_rxseq and the replay lane walk in bkd_retx and bkd_arb run
  one flit after another in one cycle. The synthesis of the dual build meets 360 MHz with them,
  but their layout margin is small (doc/synthesis.rst).
* Replay chains in Format 2. A replayed flit whose number the receiver has passed by more than 127
  is taken as out of order rather than as a duplicate (interface specification, section 12.3), and
  its Nak carries a newer number, which starts a further replay. In Format 2 at 256 bytes more than
  127 flits are accepted in one round trip, so a Nak that was not needed, such as one sent for a
  corrupted NOP before the next flit is accepted, can start a chain of replays of flits already
  delivered. A trace of f2_goodput_dual shows such chains, and the run counts 310 and 315 replays
  for 126 and 141 corrupted flits. No flit is lost or delivered twice, but the chains take RDI time
  (architecture, section 7).
* A Format 2 position whose header reads zero ends the flit grid only when all 68 of its bytes are
  zero. A position whose header bit errors cleared and whose other bytes then pass CRC, which
  takes at least four bit errors, is dropped as an unmarked NOP and does not clear the last good
  number (interface specification, section 8.2). It is a CRC escape like any other of four or
  more bits, and the next flit's sequence number still shows the loss with retry on.
* Acks drained after the RDI leaves Active. Beats taken in the last Active cycles drain through
  the receive side, and their Ack or Nak fields reach the transmitter while it is stopped, where
  they are not applied. The handshake of the next Active entry purges and replays from the Ack it
  receives, so nothing is lost, but flits that those fields acknowledged may be replayed once.
* LinkMgmt Rsp stall carries no Active entry count. A stall that the partner sent for a Req
  abandoned in a Retrain can arrive after the local Req of the next Active period is on the
  sideband pins, and then restarts that Req's handshake timer (interface specification, section
  10.3). A UE LSM_TIMEOUT can therefore come up to one timeout later than the rule states. No test
  drives this case.
* Limits of the sideband monitor. The testbench's sideband monitor checks each ParityFeature
  answer and each LM Rsp against the Reqs that its side received (interface specification,
  section 9.3). It does not match an LM Rsp stall to a Req, and it models neither LinkError nor
  a disabled stack, so a Req that arrives there still counts as answerable. The AdvCap stalls of a
  held-back exchange keep a fixed grid from the first one, so a stall that a LinkMgmt word delays
  is followed by the next one less than 4 ms later (195 lclk at LCLK_KHZ = 50 in sb_hold_dual),
  which the exact spacing check of the sb_words lines would not accept under such contention.
* LinkMgmt cases left in the LSM. The Req choice of bkd_lsm_stack decodes the state changes that
  the RDI sample causes instead of reading the next state, for timing. A bounded equivalence run
  against the next-state form differs only when the RDI sample shows Reset for exactly one lclk
  with a responder's Rsp LinkReset or Disabled sent, where the decode loads no Req and the
  next-state form loads one that the send register drops. With the RDI in Reset for two lclk or
  more the forms agree to depth 14. The RDI sequence of section 10.2 never holds Reset for one
  lclk only. A responder's Rsp LinkReset or Disabled that waits to be sent while the LSM moves
  between Active and Active.PMNAK now keeps its effect, but no top-level line places a move
  there. When both ends of a stack are in Disabled and one protocol layer asks for Active and
  then LinkReset, the other end answers the LinkReset Req and stays in Disabled, so the stack
  rests in LinkReset on one side and Disabled on the other until a protocol layer asks for
  Active (``doc/models.rst``, finding S5). The specification does not say whether a Rsp to the
  first copy of a LinkReset or Disabled Req that arrives between a Retrain and the second copy
  completes the handshake. No test fails because of these cases.
* Credit after backpressure. Below 512 bytes the packer gives credit only while at most one beat
  stays in its residue, so that a stall finds at most that beat ahead of it. After a spell of
  rdi_pl_trdy low, the next beat then reaches the packer two lclk after the credit, and the output
  can stay empty for one or two lclk with rdi_pl_trdy high. The payload share under random
  rdi_pl_trdy was not measured before and after this rule.
* The stream property (dv/checkers/bkd_prop_stream.sv) lets any flit be lost while the receiving
  adapter requests LinkError, and takes a delivered flit that skips a lost one in the lclk before
  that request. Both are needed for a UE CRC or OVERFLOW with retry off, whose flit is lost while
  later flits are still delivered (at 512 bytes the other flit of the same beat comes one lclk
  before the request), but they also cover the other LinkError causes, so a loss in the lclk
  before such a LinkError flushes the FIFOs is not flagged.
* Format 2 credit under owed fill. While closed streams owe more than one fill, the packer gives
  its credit in whole beats only, so a source that could fill part of a beat waits for the fill to
  leave. This costs RDI time only after two or more pauses in quick succession. A part credit with
  no such fill held is given only when the residue is nearly full, so the stream stays fed. That
  was argued from the credit rule and not proved, and a_f2_no_idle_in_stream of the packer
  checker checks it in every test.
* Synthesis margin. The slack of the builds at ideal clocks moves by up to 250 ps between forms of
  the same logic, also for a change in a unit that the worst path does not cross, and the layout
  estimate leaves 4 ps in the dual build and 16 ps in the single build (doc/synthesis.rst, section
  2). A three-bit counter added to bkd_rxunpack moved the dual build from +160 to -132 ps on a
  path in bkd_retx, and the mends of that path moved the single and quad builds to -49 and -97 ps
  and then the quad build to -108 ps on a path in bkd_fdi, each mended in the RTL. A small change
  anywhere in the RTL can open the clock again, so every change is synthesized in all four builds
  at 360 MHz.

5. Missed targets
=================

The targets below are measured and missed. Each names the make target that measured it.

* Setup slack of the wide build at 500 MHz: -255.1 ps at ideal clocks at the slow corner against
  0 ps, with a total negative slack of -60,761.2 ps over 1,705 listed endpoints (``make
  synth-wide`` on commit c811daa). The worst paths run in bkd_retx from the replay read load
  (rtx_rd_load_r1) to the prefetch count and the arbiter's lane flags, and in bkd_rxseq from the
  registered group flag of the eight-lane sequence check. Most failing endpoints are in the first
  bkd_fdi (1,190) and in bkd_arb (362), and bkd_rxseq (81), bkd_txpack (40), bkd_retx (17),
  bkd_parity (13) and the second bkd_fdi (2) miss as well. The build meets the clock by the layout
  estimate with 17 ps (doc/synthesis.rst, section 2). The unit synthesis of bkd_rxseq at 512 bytes
  and 2000 ps misses by -106.4 ps on paths from its input ports (commit 37baad6), so the flat
  figure of a unit differs from its own by several hundred picoseconds.
* Setup slack of the one-stack wide build at 500 MHz: -189.8 ps, total -23,518.6 ps (``make
  synth-wide_single`` on commit c811daa). Most failing endpoints are in bkd_retx (397), and 26
  are in bkd_lsm, on paths from the input rdi_pl_sb_ready through the take of a responder's Rsp
  LinkReset or Disabled into the LSM's next state and its handshake timer. The specification now
  lets the responder enter the state once its Rsp is on rdi_lp_sb_valid (interface
  specification, section 10.3), so the take could leave that path, which was not done.

* Format 2 goodput with errors at a 100-lclk round trip: 79.79% and 80.23% of the error-free figure
  against 85%, with 126 and 141 flits corrupted (``make test T=f2_goodput_dual`` on commit
  c811daa). Go-back-N with the 254-number window allows 78.3% to 79.7% at that round trip by
  calculation (architecture, section 7), so the target is out of reach of this retry scheme
  (DR-6).

6. The 512-byte build
=====================

The 512-byte build (interface specification, section 2) runs end to end, and ``dv/tests.list``
holds 130 top-level lines and 151 unit lines at 512 bytes. The items below are open.

* Timing at 500 MHz. ``make synth-wide`` misses 2,000 ps at ideal clocks by 255.1 ps on commit
  c811daa (section 5), and meets it by the layout estimate. Of the unit syntheses at 2,000 ps only
  those of bkd_txpack (-123.5 ps, on the Format 2 credit), bkd_rxseq (-106.4 ps) and bkd_fdi
  (-130.4 ps, before the transmit queue change of commit f3cd572) were run on the 512-byte RTL of
  this release.
* Size. The wide build synthesizes to 1,392,937 cells (``make synth-wide`` on commit c811daa).
  bkd_txpack, bkd_fdi and bkd_rxunpack are far above the 40,000 cells at which a unit is laid out
  at a reduced size. Most of the packer's area lies in the Format 2 residue write and the two
  44-to-1 head selects.
* 64 to 256 bytes after the 512-byte changes. The units changed for S = 8 generate their new
  logic from S. Every line of ``dv/tests.list`` passes on the RTL and testbench of commit c811daa
  apart from the known lines of section 3 (``make regress``, 1,357 passed, 6 known). The 512-byte
  forms of bkd_txpack, bkd_rxseq and bkd_fdi added in this release leave the netlists at 64 to
  256 bytes byte for byte as they were. No equivalence check of the changed units against their form before the 512-byte
  work was run at 64 to 256 bytes.
* Proofs at S = 8. The retry buffer proof (formal/retx) is bounded at 10 steps in the 256-byte
  formats, 8 in Format 2 and 9 with the side table, which reach a two-flit beat that wraps into
  row 0. The replay-bound proof runs at 512 bytes in the 256-byte formats only (p512 and t512,
  depth 20), not in Format 2. The stream proof stays at 256 bytes, and the equivalence proof of the
  split sequence check (formal/rxseq_split) covers the four-lane group only, so the eight-lane
  check of bkd_rxseq is checked by simulation and its checker alone.
* Seed sweep. The sweep of 500 Format 2 seeds at 512 bytes (``make sweep GROUP=f2 WIDTH=512
  N=500``) ran on commit dd5f259, before the 512-byte timing changes, with one failure of the
  testbench's Nak check, now mended. It was not run on the present RTL.
* Coverage. ``make coverage`` takes no build at 512 bytes, so the logic that exists only at S = 8
  is not in the coverage figures. The two 512-byte builds would add about 2,800 CPU seconds to the
  run (a compile of about 6 to 10 minutes and 6.7 GB each, and 1,470 CPU seconds for their 68
  eligible lines, measured on a loaded machine), which CI has no room for. With the stream rule's
  flit slots at 512 bytes, Verilator builds of the wide and wide_single testbench with coverage ran
  those 68 lines without a crash, and 67 passed. The one failure, rp_zero_header_noretry_wide, was
  the lclk before LinkError that the stream rule now allows (section 4), and that run was not
  repeated in Verilator.
* Format 2 with retry at 512 bytes holds about 76% payload at the default channel latency
  (75.96%, ``make test T=f2_efficiency_window_wide`` on commit c811daa), because the 254-number
  window is shorter than the transmitter's loop of about 37 lclk from the arbiter to the purge
  (interface specification, section 2). The window calculation gives 82.08%.
* Test time. The 512-byte lines take 1,376 of the 5,655 processor seconds of ``make regress`` by
  ``dv/times.tsv``.
* Mutant 42 (a read past the beat in the unpacker's lane packing) changes only the data of lanes
  outside the flits, whose value the contract leaves free. It is killed by the unpacker unit
  testbench's check that those lanes carry no unknown value, not by a check of delivered data.
