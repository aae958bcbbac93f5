===============================
Bankstown-D2D Verification Plan
===============================

1. Approach
===========

The adapter is verified at the top level in partner mode. Two ``bkd_adapter`` instances (A and B)
are joined through an RDI PHY model, a bit-error channel and a sideband channel, and every stack
of each side has an FDI source and sink. A transaction-level reference model, written from the
interface specification alone, decodes every RDI beat in both directions and supplies every
expected value. Per-stack scoreboards check that each stack's delivered stream equals its sent
stream, with nothing lost, duplicated, reordered or altered. The retry buffer and the CRC engine
also have testbenches of their own. Every unit has a bound checker with concurrent assertions on
its handshakes, FIFOs and invariants, and the checkers are on in every simulation.

Every test has a cycle watchdog and ends by printing ``BKD_TEST PASS <name>`` or
``BKD_TEST FAIL <name> <reason>``. A test passes only when the simulator exits with 0, the pass
line is present and no fail line is. A hang is a failure through the watchdog. Tests run on fixed
seeds. Where the design and the model disagree, the specification decides which is fixed.

The CI tier of ``dv/tests.list`` runs in ``make test`` and every line in ``make regress``
(section 8.1). A line marked ``known:`` runs and is reported
but does not fail the target, and each such line is listed in doc/known_issues.rst. The CRC proof
and the four other proofs run in ``make formal`` in CI (section 9.1), and line, branch and cover
point coverage runs in ``make coverage`` in CI over the tests chosen in ``dv/cov/selection.txt``
(section 9.2). The
Murphi models run in ``make model`` outside CI. They pass, and each run with a review fix taken
out fails as expected (doc/models.rst). The 37 mutants of the table run in ``make mutants`` and
are all settled (section 8).

2. Testbench components
=======================

The components of the top-level testbench are listed below.

==================  ================================  ===========================================================
Component           File                              Function
==================  ================================  ===========================================================
reference model     dv/model/bkd_ref_pkg.sv           CRC by a bitwise LFSR, header encode and decode, flit build
                                                      and check for Formats 2 to 6, PDS encode and the four PDS
                                                      conditions, the zero fill of a PDS, the Format 2 transmit
                                                      stream split into flits, PDS and implicit PDS, the Format 2
                                                      receiver with its realignment and fill check, the
                                                      receiver's sequence rules and the transmitter's alternation
                                                      rule as checkers, with retry on and off, parity slot
                                                      placement. Flit times are counted in half-lclk
                                                      (512/RDI_BYTES), so that the half-lclk flit time of the
                                                      512-byte build is exact
PHY model           dv/model/bkd_phy_model.sv         RDI state machine for both sides (Reset, Active, Retrain,
                                                      L1, L2, LinkReset, LinkError, Disabled), stall handshake
                                                      before it leaves Active, training delay, skew between the
                                                      two sides' Active entry (+SKEW) and between their exits
                                                      from Active (+EXIT_SKEW). Neither side returns to Active
                                                      before both have left it
channel model       dv/model/bkd_channel_model.sv     one direction of the main band: latency (default 8 lclk,
                                                      +LAT sets it), corruption of one flit in N by one to three
                                                      bits, or of chosen flits and beats. Random flips stay in
                                                      bytes 0 to 245, which every 256-byte format covers by CRC.
                                                      In Format 2 the channel follows the sender's 68-byte grid,
                                                      places flips anywhere in a flit, and corrupts chosen header
                                                      bits of the next PDS or payload flit, or one byte of a PDS
                                                      fill, or forges a window inside a flit that passes CRC. Each
                                                      received block is marked when a bit of it flipped, and in
                                                      Format 2 also when a flit starts at its byte 0. The testbench
                                                      top drops the beats on the line while the receiving RDI is
                                                      out of Active, so no beat crosses a Retrain
sideband channel    dv/model/bkd_sb_channel.sv        configurable latency, its own valid and ready
partner model       dv/model/bkd_partner_model.sv     behavioral adapter with the ports of bkd_adapter, written
                                                      from the reference model's rules (Formats 2 to 6 with
                                                      retry, both stacks, the 50% throttle, software retrain,
                                                      L1, stack LinkReset and Disabled from every LSM state
                                                      but LinkError, and in Format 2 also retry off
                                                      and parity with N = 1, 2 or 4). At 512 bytes it takes
                                                      and delivers one or two flits per FDI transfer and
                                                      sends two flit slots per beat, a NOP filling slot 1
                                                      where only one flit is ready. Its LSMs keep a partner's
                                                      LM Req Active while their own LinkReset or Disabled Req
                                                      is out and across the entry to that state, answer it
                                                      from Reset, and send an LM Rsp stall for it every 4 ms
                                                      of RDI Active time. As responder an LSM enters
                                                      LinkReset or Disabled once its Rsp is taken. It fails
                                                      the run when the adapter's LM Req Active names an
                                                      Active period ahead of its own, or an LM Rsp Active a
                                                      count that no Req of it carried
FDI source, sink    dv/tb/bkd_tb_fdi_src.sv, _snk.sv  per stack, random and directed backpressure, source gaps in
                                                      mid-flit, sink stalls of a set length. In Format 2 a
                                                      transfer holds one to S flits with random protocol
                                                      identifiers, and the sink takes the lanes and identifiers
                                                      of fdi_pl_lanes and fdi_pl_protid. In Format 1 each
                                                      transfer is one raw beat of stack 0. A source holds an
                                                      offered transfer until it is taken and keeps a part flit
                                                      across state changes. It starts again with the first
                                                      transfer of a flit only after an adapter reset or when
                                                      the format returns to 0 (RDI Reset). At 512 bytes a
                                                      transfer of a 256-byte format holds one flit in slot 0
                                                      (fdi_lp_lanes 0Fh) or two (FFh), two by the source's
                                                      pair share, which is 100% when the source is saturated
                                                      and its valid share otherwise. Slot 1 of a one-flit
                                                      transfer carries the inverse of slot 0, which the
                                                      adapter must ignore. The sink accepts 0Fh and FFh only
APB master          dv/tb/bkd_tb_apb.sv               register access with offsets from bkd_regs.vh
wire monitor        dv/tb/bkd_tb_wire_mon.sv          decodes every RDI beat with the reference model: flit
                                                      boundaries, pauses, CRC of every flit at the sender's
                                                      output, CRC of every flit that the channel left clean and
                                                      the reference receiver frames on the sender's grid, header
                                                      fields, numbering and alternation, payload share. In Format
                                                      2 also PDS headers and fill, implicit PDS at replays, the
                                                      receiver's realignment points and the PDS test. In Format 1
                                                      every beat against the FDI stream
sideband monitor    dv/tb/bkd_tb_sb_mon.sv            one per side, checks every word on rdi_lp_sb_data in each
                                                      lclk of rdi_lp_sb_valid against the message table of the
                                                      interface specification, section 9.2, and each answer
                                                      against the Reqs the side received (section 3.19), and
                                                      counts the words taken of each kind
scoreboards         dv/tb/bkd_tb_pkg.sv               per-stack stream boards of 256-byte flits, Format 2 flits
                                                      (payload and protocol identifier) or Format 1 beats (two
                                                      256-byte halves each at 512 bytes), and the controls of
                                                      the sources, sinks and monitors
top                 dv/tb/bkd_tb_top.sv               test selection (+TEST=name), watchdog, latency and
                                                      efficiency measurement, register checks. Waits of n flit
                                                      times are n*512/RDI_BYTES half-lclk rounded up, and
                                                      receive stalls within a bound of n flit times are
                                                      rounded down
bound checkers      dv/checkers/bkd_<unit>_chk.sv     one per unit, bound by bkd_<unit>_bind.sv, with the
                                                      assertions and cover properties of the unit
==================  ================================  ===========================================================

By default both sides are RTL, so every test checks the transmitter and the receiver of each side.
With PARTNER = 1 side B is the partner model, which checks the RTL against an independent
implementation of the same rules. With PARTNER = 2 both sides are partner models, which checks the
testbench itself.

The retry checker asserts the progress bound of the interface specification, section 12.6.1
(a_progress_bound), in every top-level test. Its count of lclk starts again at every purge,
whenever the retry buffer is empty and in every lclk in which the bound is not armed, so every
event that disarms it also starts a new interval. The count leaves out the lclk in which
rdi_pl_trdy is low on either side, and the bound takes the channel latencies of the run
(link_latency). The bound is armed in an lclk in which all of the conditions below hold. The
testbench top combines the last four into link_clean.

===================================================  ======================================================
Condition                                            Keeps out
===================================================  ======================================================
retry on, Formats 2 to 6, datapath running,          retry off, Format 1, the RDI out of Active
lsm_clear low
sequence-number handshake over                       the handshake after each Active entry
no Retrain or LinkError requested by the             escalation while the PHY has not yet served it
transmitter since the datapath started
both RDIs Active                                     Retrain, L1, L2, LinkReset and LinkError once entered
no rdi_pl_stallreq at either side                    the PHY stall before it leaves Active (L1 or L2 entry,
                                                     Retrain)
no corrupted beat sent by either channel             random, forced, header, PDS, fill and parity flips
no flit dropped for a full receive FIFO at either    receive backpressure beyond the FIFO bound
side (CE or UE OVERFLOW)
===================================================  ======================================================

An L1 or L2 request needs an empty retry buffer, so the bound has nothing to check while one is
held. The partner model's FIFOs do not overflow. The checker prints the longest armed wait of each
run with its bound.

The 349 top-level lines outside the random and stress blocks were run with the bound in place
(``make test`` with those names) and it did not fire. The longest armed wait was 1527 lclk against
a bound of 1562, in tb_lost_ack_w64_dual, where only the replay timer recovers a lost Ack. Of the 141
random and stress lines, the 16 of the ``rs_`` block and rnd_000 to rnd_005 passed with it, as did 46 more
random lines in a second run that was stopped for time. The rest have not been run with it. With the replay timer turned off in a copy
of bkd_retx_ctl, the assertion fired in tb_lost_ack_dual.

3. Top-level tests
==================

3.1 Base tests and parameter corners
------------------------------------

The base tests are listed below. They run in Format 3 with retry, forced by CTRL.FMT_EN, unless
the intent names another format, and the build column gives STACKS, RDI_BYTES, MODULES and RETRY_DEPTH. Together they cover the corners of
the parameter range: 64, 128 and 256 bytes, one and four modules, depths of 32 and 192, and both
stack counts. The 512-byte corners are listed in section 3.13.

==========================  =============================  =============================================================================================
Test                        Stacks, bytes, modules, depth  Intent
==========================  =============================  =============================================================================================
tb_bringup_dual             2, 256, 1, 128                 reset to Active on both sides, Format 3 and capabilities read over APB, traffic drains
tb_bringup_skew_dual        2, 256, 1, 128                 sources start at their own Active, PHY Active skew of 100 lclk, 40 lclk sideband
tb_saturated_dual           2, 256, 1, 128                 both directions saturated, payload share at least 99%
tb_random_bp_dual           2, 256, 1, 128                 random source gaps and sink stalls on both sides, streams exact
tb_crc_errors_dual          2, 256, 1, 128                 one flit in 20 corrupted, Naks and replays, streams exact
tb_seq_wrap_dual            2, 256, 1, 128                 over 255 flits with slow Acks, full buffer and number wrap
tb_reset_mid_dual           2, 256, 1, 128                 adapter A reset in traffic, FDI and APB access right after release, restart
tb_bringup_single           1, 256, 1, 128                 reset to Active on both sides, Format 3 and capabilities read over APB, traffic drains
tb_bringup_skew_single      1, 256, 1, 128                 sources start at their own Active, PHY Active skew of 100 lclk, 40 lclk sideband
tb_saturated_single         1, 256, 1, 128                 both directions saturated, payload share at least 99%
tb_random_bp_single         1, 256, 1, 128                 random source gaps and sink stalls on both sides, streams exact
tb_crc_errors_single        1, 256, 1, 128                 one flit in 20 corrupted, Naks and replays, streams exact
tb_seq_wrap_single          1, 256, 1, 128                 over 255 flits with slow Acks, full buffer and number wrap
tb_reset_mid_single         1, 256, 1, 128                 adapter A reset in traffic, FDI and APB access right after release, restart
tb_latency_f6               2, 256, 1, 128                 Format 6, empty link, FDI to RDI 4 lclk and RDI to FDI 6 lclk
tb_goodput_f3               2, 256, 1, 128                 share error-free, then with one flit in 1,000 corrupted, 100-lclk round trip, ratio at least 85%
tb_goodput_f6               2, 256, 1, 128                 as tb_goodput_f3, in Format 6
tb_saturated_w64_dual       2, 64, 1, 128                  both directions saturated, payload share at least 99%
tb_crc_errors_w64_dual      2, 64, 1, 128                  one flit in 20 corrupted, Naks and replays, streams exact
tb_reset_mid_w64_dual       2, 64, 1, 128                  adapter A reset in traffic, FDI and APB access right after release, restart
tb_seq_wrap_w64_d32_single  1, 64, 1, 32                   over 255 flits with slow Acks, full buffer and number wrap
tb_random_bp_w64_m4_single  1, 64, 4, 128                  random source gaps and sink stalls on both sides, streams exact
tb_bringup_w128_single      1, 128, 1, 128                 reset to Active on both sides, Format 3 and capabilities read over APB, traffic drains
tb_saturated_w128_dual      2, 128, 1, 128                 both directions saturated, payload share at least 99%
tb_crc_errors_w128_single   1, 128, 1, 128                 one flit in 20 corrupted, Naks and replays, streams exact
tb_reset_mid_w128_dual      2, 128, 1, 128                 adapter A reset in traffic, FDI and APB access right after release, restart
tb_seq_wrap_d32_dual        2, 256, 1, 32                  over 255 flits with slow Acks, full buffer and number wrap
tb_seq_wrap_d192_dual       2, 256, 1, 192                 over 255 flits with slow Acks, full buffer and number wrap
tb_crc_errors_d192_m4_dual  2, 256, 4, 192                 one flit in 20 corrupted, Naks and replays, streams exact
tb_crc_errors_w64_d32_dual  2, 64, 1, 32                   one flit in 20 corrupted, Naks and replays, streams exact
tb_saturated_m4_dual        2, 256, 4, 128                 both directions saturated, payload share at least 99%
tb_reset_mid_d32_m4_single  1, 256, 4, 32                  adapter A reset in traffic, FDI and APB access right after release, restart
tb_retrain_dual             2, 256, 1, 128                 CRC errors with a PHY retrain in mid-traffic, streams exact
tb_retrain_w64_dual         2, 64, 1, 128                  as tb_retrain_dual, at 64 bytes
tb_lost_ack_dual            2, 256, 1, 128                 Acks of an idle tail lost, timer replay recovers, NOPs only with an Ack pending
tb_lost_ack_w64_dual        2, 64, 1, 128                  Acks of an idle tail lost, timer replay recovers, NOPs only with an Ack pending
tb_saturated_m2_dual        2, 256, 2, 128                 both directions saturated, payload share at least 99%
tb_saturated_w64_m2_dual    2, 64, 2, 128                  both directions saturated, payload share at least 99%
tb_crc_errors_m2_dual       2, 256, 2, 128                 one flit in 20 corrupted, Naks and replays, streams exact
tb_crc_errors_w64_m2_dual   2, 64, 2, 128                  one flit in 20 corrupted, Naks and replays, streams exact
==========================  =============================  =============================================================================================

The start skew tests below delay the sideband from B to A alone, by 20, 200 or 2,000 lclk over the
16 lclk of the other direction, so that one side resolves the format and starts its datapath that
much earlier. They run at each width with the build 2, W, 1, 128, with and without parity (N = 1,
set up by a software retrain in mid-traffic over the same skewed sideband). Every flit must be
delivered once, the wire monitor checks the framing, and CNT_CRC and CNT_PARITY must read 0 on
both sides because no bit error is injected.

=========================  ==========  =========================================================
Tests                      Skew        Runs
=========================  ==========  =========================================================
tb_bringup_sbskew20_*      20 lclk     _w64, _w128 and _w256, each also with parity (``_par``)
tb_bringup_sbskew200_*     200 lclk    as for 20 lclk
tb_bringup_sbskew2000_*    2,000 lclk  as for 20 lclk
=========================  ==========  =========================================================

3.2 Formats 4 to 6
------------------

The tests that run the other 256-byte formats are listed below.

===========================  =============================  ===================================================================
Test                         Stacks, bytes, modules, depth  Intent
===========================  =============================  ===================================================================
tb_saturated_f4_dual         2, 256, 1, 128                 both directions saturated, payload share at least 99%, Format 4
tb_crc_errors_f4_w64_single  1, 64, 1, 32                   one flit in 20 corrupted, Naks and replays, streams exact, Format 4
tb_saturated_f5_w128_dual    2, 128, 1, 128                 both directions saturated, payload share at least 99%, Format 5
tb_crc_errors_f5_dual        2, 256, 1, 192                 one flit in 20 corrupted, Naks and replays, streams exact, Format 5
tb_crc_errors_f6_w64_dual    2, 64, 1, 128                  one flit in 20 corrupted, Naks and replays, streams exact, Format 6
===========================  =============================  ===================================================================

3.3 Partner model runs
----------------------

The runs with the partner model (section 2) are listed below.

==============================  =============================  =======================================================
Test                            Stacks, bytes, modules, depth  Intent
==============================  =============================  =======================================================
tb_partner_crc_errors_dual      2, 256, 1, 128                 partner model as side B, CRC errors and replays
tb_partner_reset_mid_dual       2, 256, 1, 128                 partner model as side B, side A reset in traffic
tb_partner_seq_wrap_w64_single  1, 64, 1, 128                  partner model as side B, number wrap with a full buffer
tb_self_crc_errors_dual         2, 256, 1, 128                 partner models on both sides, CRC errors and replays
tb_self_reset_mid_w64_dual      2, 64, 1, 128                  partner models on both sides, side A reset in traffic
tb_self_bringup_skew_dual       2, 256, 1, 128                 partner models on both sides, skewed bring-up
==============================  =============================  =======================================================

The runs listed below put the partner model in Format 2 with parity or with retry off (+TEST=f2_modes).
Each checks both streams in full, STATUS.RETRY, PAR_TX and PAR_RX on both sides and UE_STATUS clear.
Without channel errors the parity counters of both sides must read 0, and with errors and parity
both must count, because a flipped bit 0 of a data byte breaks its group. Each parity run must send
at least one parity group in each direction, which sets its flit count.

============================================  =============================  ==========================================
Test                                          Stacks, bytes, modules, depth  Intent
============================================  =============================  ==========================================
tb_partner_f2_parity_w64_m2_dual              2, 64, 2, 128                  partner as side B, parity N = 2
tb_partner_f2_parity_err_w64_d32_dual         2, 64, 1, 32                   partner as side B, parity N = 1, one flit
                                                                             in 30 corrupted, replays
tb_partner_f2_parity_w256_m4_dual             2, 256, 4, 128                 partner as side B, parity N = 4
tb_partner_f2_parity_err_w256_m2_d192_single  1, 256, 2, 192                 partner as side B, parity N = 2, one flit
                                                                             in 30 corrupted, replays
tb_partner_f2_noretry_w64_single              1, 64, 1, 32                   partner as side B, retry off
tb_partner_f2_noretry_w256_dual               2, 256, 1, 128                 partner as side B, retry off
tb_partner_f2_noretry_par_w64_m2_dual         2, 64, 2, 128                  partner as side B, retry off, N = 2
tb_partner_f2_noretry_par_w256_m4_dual        2, 256, 4, 128                 partner as side B, retry off, N = 4
tb_self_f2_parity_err_w128_m4_dual            2, 128, 4, 128                 partner models on both sides, N = 4,
                                                                             one flit in 30 corrupted
tb_self_f2_noretry_par_w64_m2_single          1, 64, 2, 32                   partner models on both sides, retry off,
                                                                             N = 2
============================================  =============================  ==========================================

The runs listed below check the partner model in Formats 3 to 6 with parity, in L2, in Disabled and
with the advertisement hold-back. The parity runs (+TEST=partner_parity) need two parity windows in
each direction with both counters at 0, and with +FLIP_BYTE one flipped parity byte in each
direction must be counted once against its module. With +ERR_N both counters must count. The L2 and
Disabled runs watch every lclk that a side asks the RDI for L1, L2, LinkReset or Disabled only while
its own stacks are in that state, and that the RDI stays in L2 or Disabled until both protocol
layers ask for Active. The hold-back runs build with LCLK_KHZ = 50, so 4 ms is 200 lclk.

============================================  =============================  ==========================================
Test                                          Stacks, bytes, modules, depth  Intent
============================================  =============================  ==========================================
tb_partner_parity_f3_w64_dual                 2, 64, 1, 128                  Format 3, N = 1, a flip each way
tb_partner_parity_f4_w128_m2_single           1, 128, 2, 128                 Format 4, N = 2, a flip each way
tb_partner_parity_f5_s4_n1_dual               2, 256, 4, 128                 Format 5, N = 1, flit grid off the beat
                                                                             grid, a flip each way
tb_partner_parity_f6_w256_m4_dual             2, 256, 4, 128                 Format 6, N = 4, a flip each way
tb_partner_parity_err_f3_w256_m2_d192_single  1, 256, 2, 192                 Format 3, N = 2, one flit in 30 corrupted
tb_partner_parity_err_f4_w64_m4_dual          2, 64, 4, 128                  Format 4, N = 4, one flit in 30 corrupted
tb_partner_parity_l1_w64_dual                 2, 64, 1, 128                  parity kept across L1 (+TEST=parity_l1)
tb_partner_parity_retrain_dual                2, 256, 1, 128                 Retrain with a flit across beats
                                                                             (+TEST=parity_retrain)
tb_partner_l2_w64_dual                        2, 64, 1, 128                  L2 in traffic, A wakes first, refusals
tb_partner_l2_w128_single                     1, 128, 1, 128                 L2 in traffic, B wakes first, refusals
tb_partner_l2_w256_dual                       2, 256, 1, 128                 as above in Format 6
tb_partner_disabled_w64_single                1, 64, 1, 128                  B asks for Disabled first
tb_partner_disabled_w128_dual                 2, 128, 1, 128                 A asks 8 lclk before B, crossing Reqs
tb_partner_disabled_mixed_w256_dual           2, 256, 1, 128                 stack 1 asks for LinkReset, Disabled wins
tb_partner_holdback_a_w256_dual               2, 256, 1, 128                 A holds back for 30 ms, stalls every 4 ms
tb_partner_holdback_b_w64_single              1, 64, 1, 128                  B holds back for 30 ms
tb_partner_holdback_b_w128_dual               2, 128, 1, 128                 B holds back, Format 5
tb_partner_holdback_expire_b_w128_dual        2, 128, 1, 128                 stalls to B cut, B times out at 10 ms
tb_partner_holdback_expire_a_w256_single      1, 256, 1, 128                 stalls to A cut, A times out in 8 to 12 ms
============================================  =============================  ==========================================

The partner model inserts and checks parity in every format it carries and counts mismatches per
module. Its exchange timer expires after 10*LCLK_KHZ lclk of RDI Active time, the middle of the 8 to
12 ms window, and it sends AdvCap stalls every 4*LCLK_KHZ lclk while CTRL.HOLDBACK is 1. Its
transmit side starts only on evidence that the partner's receiver runs, and it sends RxRun at each
datapath start. It has no LinkMgmt or ParityFeature timer, and it sends an LM Rsp stall every
4*LCLK_KHZ lclk of RDI Active time while it keeps a partner's LM Req Active. Its own
handshake NOPs are spaced from the lclk in which the RDI took the previous one, because a Format 2
NOP can wait in its byte queue and behind rdi_pl_trdy. With PARTNER = 1 both random tasks also draw
a hold-back at bring-up and an L2 or Disabled event when no parity is drawn, because the way out of
L2 and Disabled passes through RDI Reset and the next Active period starts without parity.

3.4 Design review and corner cases
----------------------------------

The tests written for the design review findings (doc/design_review.rst) and for the corner cases
of the requirements are listed below.

=========================  =============================  ===========================================================================================
Test                       Stacks, bytes, modules, depth  Intent
=========================  =============================  ===========================================================================================
dr1_idle_reverse           2, 256, 1, 128                 one direction saturated, the other idle, Acks on NOPs, share at least 99%
dr4_nak_replay_retrain     2, 256, 1, 128                 Nak inside a replay, then a retrain inside the next replay, nothing lost
dr7_rx_backpressure        2, 256, 1, 128                 sink stalls of 5 flit times without replay, then a far longer one recovered
dr8_stack_linkreset        2, 256, 1, 128                 LinkReset of stack 1 by side A under CRC errors, new session exact
dr8_stack_linkreset_both   2, 256, 1, 128                 as dr8_stack_linkreset, with both sides taking the stack down
dr8_stack_linkreset_stall  2, 256, 1, 128                 as dr8_stack_linkreset with LCLK_KHZ = 40, so LM Rsp stalls must hold off the 8 ms timer
r1_retrain_no_loss         2, 256, 1, 128                 PHY and software retrains under saturation, then L1 entry and exit
r3_handshake_skew          2, 256, 1, 128                 B Active 60 lclk before A, B's handshake NOP reaches A before A's handshake starts
r3_handshake_skew_corrupt  2, 256, 1, 128                 as r3_handshake_skew, with handshake flits corrupted
r5_linkreset_old_flits     2, 256, 1, 128                 stack 0 LinkReset behind a stack 1 overflow, no stale flit delivered
ss_noretry_f2_w64_dual     2, 64, 1, 128                  retry off, stack 0 LinkReset with flits of the old session on a 300-lclk channel, Format 2
ss_noretry_f2_w256_dual    2, 256, 1, 128                 as ss_noretry_f2_w64_dual at 256 bytes
ss_noretry_f6_w64_dual     2, 64, 1, 128                  as ss_noretry_f2_w64_dual in Format 6
ss_noretry_f6_w256_dual    2, 256, 1, 128                 as ss_noretry_f6_w64_dual at 256 bytes
ss_noretry_*_p             2, 64 and 256, 1, 128          the four lines above with the partner model as side B
r6_replay_limit_recovers   2, 256, 1, 128                 every flit corrupted until Retrain, then recovery
r6_replay_limit_linkerror  2, 256, 1, 128                 every flit corrupted for ever, RETRAIN_LIM and LinkError
c_seq_wrap_nak_d192_dual   2, 256, 1, 192                 number wrap with a full 192-flit buffer and a Nak
c_pex_stall_edge           2, 256, 1, 128                 AdvCap stall one lclk before the exchange timeout, no PEX_TIMEOUT
c_pex_stall_expire         2, 256, 1, 128                 AdvCap stalls stop, PEX_TIMEOUT and LinkError
c_parity_retrain_midflit   2, 256, 1, 128                 PHY retrain while parity has moved the flit grid
c_parity_s4_n1             2, 256, 4, 128                 parity on, then one flipped parity bit on a chosen module, logged and counted
c_parity_w64_n4_m4         2, 64, 4, 128                  parity on, then one flipped parity bit on a chosen module, logged and counted
c_parity_eff_f3            2, 256, 1, 128                 saturated with parity N = 1, share at least 99%
c_parity_eff_f6            2, 256, 1, 128                 as c_parity_eff_f3, in Format 6
c_parity_stop_s4_n1        2, 256, 1, 128                 parity N = 1, sources stop while the grid has moved, no pause in a flit
c_parity_stop_w128_n1      2, 128, 1, 128                 as c_parity_stop_s4_n1, at 128 bytes
m2_timeout_crossing_nak    2, 256, 1, 128                 a Nak that lands just after a timeout replay starts, one counted replay
m3_handshake_nak_repeat    2, 256, 1, 128                 the handshake ends on a Nak, its repeats ignored, one replay counted
dr3_nak_at_timeout         2, 256, 1, 128                 a Nak and the replay timer reach the decision in the same lclk, one replay
r6_retrain_unsent_flit     2, 256, 1, 128                 REPLAY_LIMIT 1 with a replay counted, retrain with flits unsent, no escalation
s1_linkreset_crossing      2, 256, 1, 128                 crossing LinkReset requests for one stack, both end in LinkReset, no SB_UNEXP
=========================  =============================  ===========================================================================================

The tests listed below were added for the retry rules of the interface specification (section 12),
the ordering rules of doc/models.rst (section 6), the escalation and the handshake spacing, and the
corner cases of parity, sideband and modules.

==============================  =============================  =============================================================================
Test                            Stacks, bytes, modules, depth  Intent
==============================  =============================  =============================================================================
m1_ack_ends_replay              2, 256, 1, 128                 timeout replays of an 80-flit burst whose first clean Ack ends the replay (4
                                                               rounds) or lands ahead of it (4 rounds, A to B latency 100 flit times). One
                                                               counted replay per round, any flit that skips ahead explicit (M1)
m1_ack_ends_replay_w64          2, 64, 1, 128                  as m1_ack_ends_replay
dr3_nak_at_timeout_probe        2, 256, 1, 128                 as dr3_nak_at_timeout with the Nak one lclk before the timer, one replay
s1_linkreset_crossing_disabled  2, 256, 1, 128                 Disabled from A crosses LinkReset from B, both end in Disabled, no SB_UNEXP
s_active_ordering               2, 256, 1, 128                 stack 1 restarts across a Retrain taken once B has answered A's Req, with the
                                                               sideband at 2 lclk toward B and 100 back and B Active 300 lclk before A.
                                                               B's Rsp of the period left and Req of the next reach A in Retrain. No
                                                               SB_UNEXP, no Rsp Active of the next period before the RDI is Active, and no
                                                               LSM Active unless the registered RDI is Active or without a whole exchange
s_exit_ordering                 2, 256, 1, 128                 parity Req answers held 3,000 lclk on the sideband, no Retrain exit
                                                               request before the answer, parity in effect after
s_linkerror_priority            2, 256, 1, 128                 A's protocol layer raises LinkError as B's stacks finish LinkReset. Both
                                                               RDIs and every LSM stay in LinkError while it is held
sb_unexpected_lm                2, 256, 1, 128                 LM Rsp Active with the count of the period before sets nothing. LM Rsp
                                                               Active with the present count and Rsp L1, no Req out, masked and unmasked:
                                                               CE SB_UNEXP, CE_LOG, irq only when unmasked, released by W1C, no reply, no
                                                               state change
r6_retrain_late                 2, 256, 1, 128                 every A to B flit corrupted until the RDI leaves Active, the PHY serves the
                                                               Retrain 5,000 lclk late: one Retrain, no LinkError, streams exact
r6_retrain_late_w64             2, 64, 1, 128                  as r6_retrain_late
dr10_handshake_spacing          2, 256, 1, 128                 rdi_pl_trdy high in 50% of lclk from reset, PHY skew, three retrains.
                                                               Handshake NOPs at least 4 flit times apart where the RDI takes them
dr10_handshake_spacing_w64      2, 64, 1, 128                  as dr10_handshake_spacing
c_parity_l1                     2, 256, 1, 128                 parity N = 1, L1 entry and exit in saturated traffic, STATUS.PAR_TX and
                                                               PAR_RX set in L1 and after it, two parity windows, no parity error
c_parity_l1_w64                 2, 64, 1, 128                  as c_parity_l1
c_parity_m2_n1, _n2             2, 256, 2, 128                 parity N = 1 and 2, one flipped parity bit on module 1, logged and counted
c_parity_w64_m2_n1, _n2         2, 64, 2, 128                  as c_parity_m2_n1, on module 1 (N = 1) and module 0 (N = 2)
==============================  =============================  =============================================================================

The corner cases named in the requirements are covered as listed below. Section 3.12 runs them
at the ends of the parameter range and lists the earlier tests that do not reach their corner.

=========================================================  ==================================================
Corner case                                                Test
=========================================================  ==================================================
PDS header with two bits corrupted, and with three         f2_pds_2bit_*, f2_pds_3bit_* (section 3.8),
                                                           corner_pds_*
Nak during a replay, then retrain and realignment          corner_nak_replay_retrain_*
sequence wrap with a full buffer                           tb_seq_wrap_* runs, c_seq_wrap_nak_d192_dual,
                                                           corner_seq_wrap_*
parity window ending mid-flit as the RDI leaves Active     corner_parity_cut_*
stall at the edge of the timeout                           c_pex_stall_edge, c_pex_stall_expire,
                                                           lk_pex_edge_*, lk_lsm_edge_*
=========================================================  ==================================================

3.5 Tests added for surviving mutants
-------------------------------------

The tests listed below were added because a mutant of the table in ``dv/mutants/`` survived the
tests first named for it.

================================  =============================  ==============================================================
Test                              Stacks, bytes, modules, depth  Intent
================================  =============================  ==============================================================
retx_handshake_timeout_w64_d32    unit, 64 bytes, depth 32       handshake timeout on exactly the 128th NOP, each escalation step
retx_handshake_timeout_w256_d192  unit, 256 bytes, depth 192     as retx_handshake_timeout_w64_d32
c_error_log_pex_expire            2, 256, 1, 128                 exchange timeout, UE log and interrupt held until cleared
c_parity_trdy_s4_n1               2, 256, 4, 128                 as c_parity_s4_n1 with rdi_pl_trdy high in 70% of cycles
c_parity_trdy_s4_n4               2, 256, 4, 128                 parity N = 4 with rdi_pl_trdy high in 70% of cycles
sb_unexpected_retrain             2, 256, 1, 128                 LM Rsp Active injected while stack 0 is in Retrain sets nothing,
                                                                 LM Rsp LinkReset sets CE SB_UNEXP, and the streams then finish
                                                                 exactly
================================  =============================  ==============================================================

3.6 Random initial state
------------------------

The tests listed below start the adapters, or bkd_retx in its unit testbench, from a random state
of every flop in the simulator's two-state mode. They show that control state is reset and that
nothing relies on an initial value.

=======================  =============================  ===========================================
Test                     Stacks, bytes, modules, depth  Intent
=======================  =============================  ===========================================
ri_crc_errors_dual       2, 256, 1, 128                 as tb_crc_errors_dual
ri_reset_mid_w64_single  1, 64, 1, 32                   as tb_reset_mid, at 64 bytes and depth 32
ri_seq_wrap_w128_dual    2, 128, 4, 192                 as tb_seq_wrap, at 128 bytes and depth 192
ri_parity_s4_n1          2, 256, 4, 128                 as c_parity_s4_n1
ri_retx_random_w64_d32   unit, 64 bytes, depth 32       as retx_random_w64_d32
=======================  =============================  ===========================================

3.7 Planned tests
-----------------

The top-level tests listed below do not exist yet.

======================  ========================================================================
Test                    Stimulus and expected result
======================  ========================================================================
hs_timeout              partner never answers the handshake: Retrain after 128 NOPs, then
                        LinkError at the retrain limit (DR-10, DR-14)
reset_phy               PHY model reset alone in mid-traffic, both sides restart
======================  ========================================================================

3.8 Format 2 and the format corners
-----------------------------------

The tests listed below run Format 2 over the corners of the parameter range, and Formats 1, 4, 5
and 6 at S = 1, 2 and 4. A Format 2 test writes CTRL.FMT_EN with Format 2 alone while the PHY
trains, so that the exchange resolves it, and checks STATUS before the traffic starts. Its FDI
transfers carry one to S flits with random protocol identifiers, except in the saturated runs,
which fill every lane. The sinks read fdi_pl_lanes and fdi_pl_protid, so the testbench top must
connect both, and fdi_lp_lanes and fdi_lp_protid, to the FDI agents. A test stops with that reason
while they are not connected. Every test checks its streams on both scoreboards and ends with the
end-of-test checks.

=================================  =============================  ================================================================
Test                               Stacks, bytes, modules, depth  Intent
=================================  =============================  ================================================================
f2_model, f2_model_w64, _w128      2/1/2, 256/64/128              reference model alone: CRC check values, PDS encode and
                                                                  conditions, fill ends, and a built stream of flits, PDS and an
                                                                  implicit PDS through the transmit and receive models
f2_bringup_dual, _single           2 or 1, 256, 1, 128            Format 2 bring-up, handshake NOPs, realignment on both sides,
                                                                  FMT_SUP bit 1, traffic exact without a replay (DR-2)
f2_bringup_w64_d32_single          1, 64, 1, 32                   as f2_bringup_dual
f2_bringup_w128_m4_dual            2, 128, 4, 128                 as f2_bringup_dual
f2_saturated_dual, _single         2 or 1, 256, 1, 128            all lanes saturated, payload share at least 93% (DR-11)
f2_saturated_w64_m4_d192_single    1, 64, 4, 192                  as f2_saturated_dual
f2_saturated_w128_dual             2, 128, 1, 128                 as f2_saturated_dual
f2_bursty_dual                     2, 256, 1, 128                 source gaps after every transfer: PDS on every pause, Acks
                                                                  pending across pauses, no replay and no CRC error (DR-2)
f2_bursty_w64_d32_dual             2, 64, 1, 32                   as f2_bursty_dual
f2_bursty_w128_m4_single           1, 128, 4, 128                 as f2_bursty_dual
f2_random_bp_dual                  2, 256, 1, 128                 random source gaps, lanes and sink stalls, streams exact
f2_random_bp_w64_single            1, 64, 1, 128                  as f2_random_bp_dual
f2_random_bp_w128_d192_dual        2, 128, 1, 192                 as f2_random_bp_dual
f2_crc_errors_dual                 2, 256, 1, 128                 one flit in 20 corrupted, replays behind an implicit PDS,
                                                                  realignment, counters, streams exact
f2_crc_errors_w64_d32_single       1, 64, 1, 32                   as f2_crc_errors_dual
f2_crc_errors_w128_m4_d192_dual    2, 128, 4, 192                 as f2_crc_errors_dual
f2_crc_errors_m4_d192_single       1, 256, 4, 192                 as f2_crc_errors_dual
f2_crc_errors_par_w128_m4_dual     2, 128, 4, 128                 as f2_crc_errors_dual with parity N = 2
f2_pds_2bit_dual, _w64_single      2, 256 or 1, 64                two PDS with exactly two header bits flipped (conditions 3 and
                                                                  4 left, then 1 and 2): no CRC error, no Nak, no replay
f2_pds_3bit_dual, _w128_single     2, 256 or 1, 128               a PDS with three header bits flipped: one CRC error as the
                                                                  reference counts it, a Nak, streams exact (R2)
f2_false_pds_dual, _w64_single     2, 256 or 1, 64                two header bits of a payload flit make a false PDS: realignment,
                                                                  a replay, streams exact (R2)
r2_pds_explicit_corrupt_dual       2, 256 or 1, 64                B streams to A while A sends short bursts. The first payload flit
                                                                  after a PDS, behind an Ack NOP, loses one header bit and an
                                                                  implicit flit follows. One CE CRC, the implicit flit discarded,
                                                                  a Nak, one replay, streams exact (R2). The stimulus is checked
                                                                  on the wire over 64 rounds with swept start times, and the
                                                                  _w64_single run repeats it at S = 1
txcrc_false_lock_dual, _w128_dual  2, 256 or 128, 1, 128          the first flit after a pause from A is corrupted and a window
                                                                  inside a flit two beats later is forged to pass CRC. Its
                                                                  follower fails, so both receivers pass it by: no realignment
                                                                  off the grid, no CRC error in the reference, CNT_CRC of B 0,
                                                                  a replay, streams exact. The channel cannot forge at 64 bytes
realign2_pair_dual, _w128_dual     2, 256 or 128, 1, 128          as txcrc_false_lock, with the follower also forged into a NOP
                                                                  that passes CRC and the position after it given a NOP header
                                                                  and a bad CRC: the pair is taken, exactly one realignment off
                                                                  the grid in the reference, CNT_CRC of B from 1 to the
                                                                  reference count, a replay, streams exact
realign2_time_dual, _w128, _w64    2, 256, 128 or 64, 1, 128      realignments after PDS of a sparse stream, after replays, after
                                                                  a retrain and after a LinkReset of stack 1, each first flit
                                                                  that the reference accepts timed from the RDI receive edge of
                                                                  the beat that holds the follower's last byte to its FDI
                                                                  transfer at B: at most 6 lclk, and 7 lclk for a
                                                                  later flit inside the backlog of section 8.2
realign2_time_noretry_*            2, 256, 128 or 64, 1, 128      as realign2_time, retry off, without the replay step
realign_refused_w128_dual, _cmd    2, 128 or 256, 1, 128          as txcrc_false_lock, but the forged window has B1[7:6] = 01b
                                                                  (_w128_dual) or command 00b (_cmd_dual), which the
                                                                  realignment header rule refuses: no realignment off the grid,
                                                                  CNT_CRC of B is 0, a replay, streams exact
f2_nak_replay_retrain_dual, _w64   2, 256 or 64, 1, 128           Nak inside a replay, then a retrain inside the next replay and
                                                                  realignment at the Active entry, nothing lost (DR-4)
f2_lost_ack_dual, _w64_single      2, 256 or 1, 64                Acks of an idle tail lost, timer replay recovers, no retrain
                                                                  (DR-3)
f2_noretry_crc_dual                2, 256, 1, 128                 retry off, one corrupted flit: UE CRC logged, LinkError, restart
f2_noretry_crc_w64_single          1, 64, 1, 128                  as f2_noretry_crc_dual
f2_noretry_realign_dual            2, 256, 1, 128                 retry off, one non-zero PDS fill byte: UE REALIGN logged,
                                                                  LinkError, restart (R4)
f2_noretry_realign_w64_single      1, 64, 1, 128                  as f2_noretry_realign_dual
f2_efficiency_dual                 2, 256, 1, 128                 both stacks saturated, parity N = 1, no bit errors, payload
                                                                  share at least 93% (DR-6)
f2_goodput_dual                    2, 256, 1, 128                 100-lclk Ack round trip, one flit in 1,000 corrupted by one to
                                                                  three bits, goodput at least 85% of the error-free figure
                                                                  measured in the same run (DR-6)
fmt4_errors_w64_single             1, 64, 1, 32                   Format 4 bring-up, saturated traffic with one flit in 20
                                                                  corrupted, CNT_CRC equal to the reference count
fmt4_errors_w128_dual              2, 128, 1, 128                 as fmt4_errors_w64_single
fmt4_errors_w256_dual              2, 256, 1, 192                 as fmt4_errors_w64_single
fmt5_errors_w64, _w128, _w256      as the Format 4 runs           as fmt4_errors_w64_single, in Format 5
fmt6_errors_w64, _w128, _w256      as the Format 4 runs           as fmt4_errors_w64_single, in Format 6
f1_raw_w64, _w128, _w256_single    1, 64, 128 or 256, 1, 128      Format 1 raw beats of stack 0 both ways with one beat group in
                                                                  20 corrupted, every beat delivered as it arrived, no CRC count
f1_two_stacks_dual                 2, 256, 1, 128                 Format 1 alone with both sides multiplexing: UE NO_FORMAT and
                                                                  LinkError, then without multiplexing Format 1 on stack 0
f2_self_crc_errors_dual            2, 256, 1, 128                 as f2_crc_errors_dual with partner models on both sides
f2_self_bursty_w64_dual            2, 64, 1, 32                   as f2_bursty_dual with partner models on both sides
f2_self_pds_3bit_w128_single       1, 128, 1, 128                 as f2_pds_3bit_w128_single with partner models on both sides
f2_partner_false_pds_dual          2, 256, 1, 128                 as f2_false_pds_dual with the partner model as side B
=================================  =============================  ================================================================

The Format 2 payload share counts 64 bytes for each new flit over the RDI bytes of the window, in
both directions. The goodput test measures the error-free share over one window and the share
with errors over a later window of the same run, and reports both and their ratio.

The Format 2 runs listed above run with the FDI lanes and identifiers connected to the agents.
On the release RTL every one of them passes except f2_goodput_dual, a known miss (DR-6).
f2_efficiency_dual measures 94.03%, and f2_goodput_dual 79.90% and 80.71% of its error-free share
with 133 and 128 corrupted flits in its window (architecture, section 7).

3.9 Stack multiplexing
----------------------

The tests listed below run both stacks (section 13 of the interface specification). CTRL.STACK_HALF
is set on each side by +HALF_A and +HALF_B, and every test with a bit set checks on the wire that
the partner never sends two consecutive flits of that stack, across pauses and replays included,
and that STATUS.THROTTLE shows the partner's bits. The share tests measure the payload share and
the split between stacks over the middle three quarters of the traffic. A lone throttled stack
must fill half the flit positions, and two saturated stacks must each take 45% to 55%. A test that
runs with +TEST=mux chooses its variant with +MUX (share by default, rx_stall, f2_rx_stall,
stack_linkreset or goodput).

===============================  =====  ====  ================================================================
Test                             Bytes  Fmt   Intent
===============================  =====  ====  ================================================================
mux_saturated_f3                 256    3     both stacks saturated, share at least 99%, even split
mux_saturated_f6_w64             64     6     as mux_saturated_f3
mux_half_s0_f3                   256    3     stack 0 at 50% both ways, both stacks saturated, share at least
                                              99%
mux_half_s1_f3_w64               64     3     as mux_half_s0_f3, with stack 1 at 50%
mux_half_both_f6                 256    6     both stacks at 50% both ways, share at least 99%, even split
mux_half_both_f3_w64             64     3     as mux_half_both_f6
mux_half_idle_f3                 256    3     stack 0 at 50%, stack 1 idle, share 50%
mux_half_idle_f6_w64             64     6     stack 1 at 50%, stack 0 idle, share 50%
mux_idle_f3                      256    3     stack 1 idle, no throttle, share at least 99%
mux_idle_f6_w64                  64     6     as mux_idle_f3, with stack 0 idle
mux_half_replay_f3               256    3     throttle on both sides, one flit in 20 corrupted, replays keep
                                              the rule, and on each side a replayed flit follows a flit of its
                                              own throttled stack at least once
mux_half_replay_f6_w64           64     6     as mux_half_replay_f3
mux_pause_f3                     256    3     single stack 0 flits between pauses, throttled, each restart
                                              after a NOP, no replay, and at least one pause directly behind a
                                              stack 0 flit
mux_pause_f6_w64                 64     6     as mux_pause_f3
mux_rx_backpressure_half         256    3     stack 0 at 50%, sink stalls of 12 flit times without replay,
                                              then a far longer one recovered by replay
mux_rx_backpressure_half_w64     64     3     as mux_rx_backpressure_half
mux_rx_backpressure_full         256    3     stack 0 alone at 100%, sink stalls of the bound (5 flit times),
                                              three alone and one split in two with the arrivals running
                                              between: no replay, CE OVERFLOW clear, every flit delivered.
                                              Then a stall of 50 times the bound with stack 1 running:
                                              CE OVERFLOW, a replay, streams exact, no LinkError
mux_rx_backpressure_full_w64     64     3     as mux_rx_backpressure_full
mux_stack_linkreset_f6           256    6     LinkReset of stack 1 under CRC errors while stack 0 runs,
                                              throttled
mux_stack_linkreset_f3           256    3     as mux_stack_linkreset_f6 without throttle, also checking
                                              corrupted flits, replays on both sides and exactly one closure
                                              of the stack 1 session
mux_stack_linkreset_w64          64     3     as mux_stack_linkreset_f3, with stack 1 at 50% from A and stack 0
                                              from B, and throttled flits checked to reach the wire
mux_goodput_f3, _f6              256    3, 6  as tb_goodput_f3 and tb_goodput_f6, and a mean Ack round trip of
                                              at least 100 lclk on both sides
f2_mux_saturated_dual            256    2     both stacks saturated, no throttle, share at least 98% of the
                                              ceiling, even split
f2_mux_saturated_w64_dual        64     2     as f2_mux_saturated_dual
f2_mux_half_s0_dual              256    2     stack 0 at 50% both ways, both stacks saturated, share and split
                                              as f2_mux_saturated_dual
f2_mux_half_s1_w64_dual          64     2     as f2_mux_half_s0_dual, with stack 1 at 50%
f2_mux_half_both_dual            256    2     both stacks at 50% both ways, share and split as
                                              f2_mux_saturated_dual
f2_mux_half_both_w64_dual        64     2     as f2_mux_half_both_dual
f2_mux_half_idle_dual            256    2     stack 0 at 50%, stack 1 idle, at most half the flit positions,
                                              share at least 98% of half the ceiling
f2_mux_half_idle_w64_dual        64     2     as f2_mux_half_idle_dual, with stack 1 at 50% and stack 0 idle
f2_mux_idle_dual                 256    2     stack 1 idle, no throttle, share at least 98% of the ceiling, no
                                              flit of stack 1
f2_mux_idle_w64_dual             64     2     as f2_mux_idle_dual, with stack 0 idle
f2_mux_half_replay_dual          256    2     both stacks at 50% both ways, one flit in 20 corrupted, replayed
                                              flits behind a flit of their own stack keep the rule
f2_mux_half_replay_w64_dual      64     2     as f2_mux_half_replay_dual, with only stack 0 at 50% from B to A
f2_mux_pause_dual                256    2     side A stack 0 in bursts of 1 to S flits between pauses,
                                              throttled, restarts after a PDS with the same stack, no replay
f2_mux_pause_w64_dual            64     2     as f2_mux_pause_dual
f2_mux_rx_backpressure_full      256    2     as mux_rx_backpressure_full, in Format 2 with every lane filled
f2_mux_rx_backpressure_full_w64  64     2     as f2_mux_rx_backpressure_full
f2_mux_rx_backpressure_half      256    2     as f2_mux_rx_backpressure_full with stack 0 at 50% and stalls of
                                              10 flit times, none split
f2_mux_rx_backpressure_half_w64  64     2     as f2_mux_rx_backpressure_half
===============================  =====  ====  ================================================================

In Formats 3 to 6 a wire watch of the test group cuts each side's transmit stream into flits from
reset and counts the positions where the throttle rule has work to do. These are a replayed flit
of a throttled stack whose previous payload flit was of the same stack, and the first payload flit
after a pause when the flit just before the pause was of that stack. A replay run fails when no
replayed flit of a side followed its own stack, and a pause run when no pause followed a stack 0
flit directly, because a NOP there meets the rule by itself.

The stall tests hold the sink of side B stack 0 low while side A sends stack 0 alone at the full
rate that B advertises, and take the bound from the table of the interface specification, section
13.2, with +STALL_FLITS to override it. Between stalls the source stops for 60 lclk and then runs
for 80 lclk. Before the long stall the source stops and every flit sent so far must be delivered.
The long stall lasts 50 times the bound, while side A stack 1 sends at half rate beside it.

The Format 2 runs write CTRL with Format 2 alone and each side's STACK_HALF while the PHY trains.
The flit tap of the testbench cuts 256-byte flits only, so these runs decode each transmit stream
again with the reference Format 2 stream model. The throttle rule is applied to every flit
position, and the last stack is kept across PDS and implicit PDS. A payload flit whose payload was
already sent is counted as replayed. The payload share counts 64 bytes for each new flit, so the
ceiling is 64/68 (94.1%) with a payload flit in every position, and half of that for a lone
throttled stack. A run fails when no flit of a throttled stack reached the wire check, a replay run
when no replayed flit followed a flit of its own stack, and a pause run when fewer than FLITS/(2S)
bursts restarted with the stack sent before the PDS.

The requirements on multiplexing map to the tests as listed below. Each test named was read to
confirm that it fails when its item is not met.

======================  ======================================  ====================================
Requirement             Tests                                   Asserted
======================  ======================================  ====================================
Shares, S = 4           mux_saturated_f3, mux_half_s0_f3,       payload share against the ceiling, a
                        mux_half_both_f6, mux_half_idle_f3,     split of 45% to 55% with both stacks
                        mux_idle_f3, f2_mux_saturated_dual,     running, no flit of an idle stack,
                        f2_mux_half_s0_dual,                    the throttle on every flit,
                        f2_mux_half_both_dual,                  STATUS.THROTTLE, streams exact
                        f2_mux_half_idle_dual,
                        f2_mux_idle_dual
Shares, S = 1           mux_saturated_f6_w64,                   as at S = 4
                        mux_half_s1_f3_w64,
                        mux_half_both_f3_w64,
                        mux_half_idle_f6_w64, mux_idle_f6_w64,
                        f2_mux_saturated_w64_dual,
                        f2_mux_half_s1_w64_dual,
                        f2_mux_half_both_w64_dual,
                        f2_mux_half_idle_w64_dual,
                        f2_mux_idle_w64_dual
Throttled replays       mux_half_replay_f3,                     the throttle on every replayed flit,
                        mux_half_replay_f6_w64,                 replays on both sides, a replayed
                        f2_mux_half_replay_dual,                flit behind a flit of its own
                        f2_mux_half_replay_w64_dual             throttled stack at least once,
                                                                streams exact
Pause and restart       mux_pause_f3, mux_pause_f6_w64,         the throttle across every pause, a
                        f2_mux_pause_dual,                      restart with the stack sent before
                        f2_mux_pause_w64_dual                   the pause in at least half the
                                                                pauses (FLITS/(2S) bursts in
                                                                Format 2), at least one pause
                                                                directly behind a stack 0 flit in
                                                                Formats 3 and 6, no replay
Stall bound, 100%       dr7_rx_backpressure,                    within the bound: sink held low for
                        mux_rx_backpressure_full,               exactly the bound, no replay,
                        mux_rx_backpressure_full_w64            CNT_REPLAY at 0, CE OVERFLOW clear.
                                                                Past it: CE OVERFLOW set, CNT_REPLAY
                                                                above 0, UE_STATUS clear, no
                                                                LinkError. Streams exact at the end,
                                                                and in the mux_rx_backpressure_full
                                                                runs also before the long stall
Stall bound, 50%        mux_rx_backpressure_half,               as dr7_rx_backpressure
                        mux_rx_backpressure_half_w64
Stall bound, Format 2   f2_mux_rx_backpressure_full,            as mux_rx_backpressure_full, with
                        f2_mux_rx_backpressure_full_w64,        the Format 2 throttle check on the
                        f2_mux_rx_backpressure_half,            wire
                        f2_mux_rx_backpressure_half_w64
Stack LinkReset (DR-8)  dr8_stack_linkreset,                    stack 1 reaches LinkReset, stack 0
                        dr8_stack_linkreset_both,               keeps sending and stays Active on
                        mux_stack_linkreset_f6,                 both sides, no flit of the closed
                        mux_stack_linkreset_f3,                 session delivered, the new session
                        mux_stack_linkreset_w64                 carries flits, no retrain, UE_STATUS
                                                                clear, streams exact. Only
                                                                mux_stack_linkreset_f3 and _w64 also
                                                                check that flits were corrupted and
                                                                replayed
Efficiency with parity  c_parity_eff_f3, c_parity_eff_f6,       both stacks of both sides saturated
                        f2_efficiency_dual                      on the 256-byte dual build, parity
                                                                on in STATUS, no bit errors, a
                                                                payload share of at least 99% (93%
                                                                in Format 2) on both sides
Goodput                 tb_goodput_f3, tb_goodput_f6,           47 lclk channel latency each way,
                        mux_goodput_f3, mux_goodput_f6,         one flit in 1,000 corrupted by one
                        f2_goodput_dual                         to three bits, a ratio to the
                                                                error-free share of at least 85%
                                                                with at least 30 flits corrupted
                                                                each way. The mux_goodput runs also
                                                                check a mean Ack round trip of at
                                                                least 100 lclk. f2_goodput_dual
                                                                measures and reports the Format 2
                                                                ratio, which misses 85% (a known
                                                                issue)
======================  ======================================  ====================================

Every test listed in this section and in the table above was run against the RTL. Every Formats 3
and 6 run passes, mux_rx_backpressure_half included. In the pause runs a pause followed a stack 0
flit directly in 198 of 200 bursts at 256 bytes and in 98 of 100 at 64 bytes. With +STALL_FLITS one
flit time past the bound, the 100% runs at 256 bytes in Formats 3 and 2 replay, so the bound is
sharp there. The other rows pass one flit time past their bound. The mux_goodput runs measure a
goodput of 90.7% (Format 3) and 90.9% (Format 6) with a mean Ack round trip of 109 lclk, and
c_parity_eff_f3 and c_parity_eff_f6 measure a payload share of 99.9%.

Every Format 2 run listed above passes as well, f2_mux_half_replay_dual included. In the pause runs
at 256 bytes the flit position before each PDS held a fill NOP, and the same was seen in one run at
128 bytes outside the list, so the restarts there were checked but the fill alone met the rule. At
64 bytes the PDS followed a stack 0 flit in 199 of the 200 bursts. f2_efficiency_dual measures
94.03%, and f2_goodput_dual stays a known miss (DR-6).

3.10 Random runs
----------------

The random runs draw the build of each line once (width, modules, depth from 32 to 192 and stacks,
with the generator named in ``dv/tests.list``) and everything else from the run's seed: the format
(3 to 6), the 50% bits, the flit count, source rates and gaps, sink rates, rdi_pl_trdy gaps,
corruption of one flit in 20 to 400 or none, channel latency, parity, and up to four events among
PHY retrain, software retrain, L1, LinkReset of a stack and a sink stall. Every run is checked by
the scoreboards, the wire monitor and the reference model, and ends with no LinkError and
UE_STATUS clear. The 120 runs are named rnd_<n>_w<bytes>_m<modules>_d<depth>_s<stacks>. They draw
Formats 3 to 6 only, and their draws are those of the seeds listed.

The channel latency is drawn from 4 to 200 lclk. The sources keep offering the rest of a part flit
through every event, so a Retrain, L1 or LinkReset can fall between the transfers of a flit, and a
stack LinkReset can fall while the arbiter sends a flit over several beats (rnd_083 meets the
second case). One limit of the testbench shapes the draws: rdi_pl_trdy gaps are off around each
Active entry, because dr10_handshake_spacing covers the handshake under those gaps.

The stress task (``bkd_tb_tests_stress.svh``) draws what the random task draws and adds Format 2
in about a third of its runs. Each draw can be pinned by a +PIN_ plusarg, which is how a failing
run is cut down. The ``rs_`` block of ``dv/tests.list`` runs 7 random and 5 stress seeds at depths 32
and 192 over 64, 128 and 256 bytes, one, two and four modules and both stack counts, and two
stress_l1_nak runs, which corrupt an Ack NOP and then a Nak NOP on a drained link and require L1
entry and the return of traffic. About 680 further seeds were run once outside the list: 300
random runs over 36 builds passed, and of 240 stress runs 7 did not enter L1. One run that still
fails is kept as a known failure (doc/known_issues.rst).

The progress task (``bkd_tb_tests_progress.svh``, test l1_nak_only) builds on a drained link the
state in which side A repeats a Nak after side B's last flit, and then asks both sides for L1.
Corrupted flits are placed by count, and each forced flip lies in byte 20, away from the Format 2
header. A loss on either of the first two flit positions after a PDS is passed by in
realignment without a Nak (interface specification, section 8.2), so the loss from B is placed
at the third position or later of its run. Two orders are used. In the first, B's third Ack NOP
is corrupted (+B_SKIP=2). In the second, B sends three flits, A's Ack NOP for them is corrupted,
B's timer replays them, and the third copy is corrupted (+B_BURST=3, +A_SKIP=0, +B_SKIP=6, and at
64 bytes +A_FLITS=2 and +B_SKIP=5). The test fails unless A still sends
Nak NOPs before the L1 request, and then requires L1 within 20,000 lclk, the exit and one more
round of traffic. The pg_l1_nak lines are listed below. Each was also run on the RTL before the
L1 request of the interface specification, section 10.2, took the Nak case.

======================  ==========================  ======  ==================  ==================
Test                    Build                       Format  Order, trdy         Before the change
======================  ==========================  ======  ==================  ==================
pg_l1_nak_f2_w64_s1     single, 64 bytes, depth 32  2       replay              L1 not entered
pg_l1_nak_f2_w128_s1    single, 128, depth 32       2       replay              L1 not entered
pg_l1_nak_f2_w128_dual  dual, 128, depth 128        2       replay              L1 not entered
pg_l1_nak_f2_w256_s1    single, 256, depth 32       2       lost Ack, 40%       L1 not entered
pg_l1_nak_f6_w64_s1     single, 64, depth 32        6       replay              passes
pg_l1_nak_f6_w128_dual  dual, 128, depth 128        6       replay              passes
pg_l1_nak_f6_w256_dual  dual, 256, depth 128        6       replay, 40%         passes
======================  ==========================  ======  ==================  ==================

In Format 6 the Nak NOPs leave idle lclk between them at every width, so the stream pauses and the
old request rule was met as well. These lines check the new rule in the 256-byte formats but do
not show the hang. In Format 2 at 256 bytes with rdi_pl_trdy always high the stream also pauses
between the NOPs, so that line holds rdi_pl_trdy at 40% while L1 is asked for.

The Format 2 random task (+TEST=random_f2, ``bkd_tb_tests_f2random.svh``) runs Format 2 in every
run and draws from the seed: retry on (70%) or off, the 50% bits of each side (25%), the lane mix
of the sources, 200 to 1000 flits per stack and side (or up to +FLITS_MAX), source, sink and
rdi_pl_trdy rates, source gaps, corruption of one flit in 20 to 400 in 60% of the runs with retry
on, channel latency from 4 to 200 lclk, parity with N = 1, 2 or 4 up to MODULES in 40% of the
runs, and up to four events among PHY retrain, software retrain, L1, LinkReset of a stack and a
sink stall. L1 is drawn with parity as well. With retry off no flit is corrupted, the sinks take
every transfer and a sink stall lasts at most four flit times, because an overflow or a CRC error
then takes the link to LinkError. Every flit pending when an RDI leaves Active may then be lost,
since nothing recovers the beats still on the channel. The draws of the stress task can be pinned
by the same +PIN_ plusargs, and +PIN_RETRY pins retry. The wire decoders of the Format 2 tests
check the 50% throttle of both sides. Each Ack or Nak header that an RTL side sends is checked
against the Nak state of its reference receiver at that time: a Nak must name a number for which
a Nak is due, no Ack may follow a Nak of the same number, and a Nak that stays due while the
sender moves on by 24 beats must have been sent. A Nak that the next accepted payload flit clears
(interface specification, section 12.2) is counted and not required. After a receive FIFO
overflow or an exit from Active, headers are judged again only from the first number that both
receivers accepted together. A run ends with both streams checked, UE_STATUS clear and, without
errors, both parity counters at 0. With PARTNER = 1 side B is the partner model, whose headers are
not judged.

Every random source of the testbench draws from its own stream (``dv/model/bkd_rand_pkg.sv``),
seeded from the line's seed, which the runners pass as +SEED, and from the source's name: the
instance path and a role word for a module, the task name and a role word for a test task. A line
therefore repeats its run after a change elsewhere in the testbench. This was checked with rnd_000
and rf2_004, run before and after a scratch change that added a drawn stream and $urandom draws to
the top: the whole logs matched apart from the added line, while the same change on the testbench
before the named streams moved both runs. Every seed line drew a new run when the streams were
introduced, and the failures that this exposed are listed in the design review record, section
7, and in the lines that the table below names.

The ``rf2_`` block of ``dv/tests.list`` runs one seed on each of 24 builds (64, 128 and 256 bytes, one
and two stacks, one and four modules, depths 32 and 192), with the partner model as side B on six.
rf2_009 and rf2_010 failed before the L1 request for a receiver that owes only a Nak (design
review RV-1) and pass on the release RTL. The 24 lines took 309 s of simulator time in all, and the ten
runs of section 3.3 with f2_modes 89 s, each measured in one run with three jobs while the
machine's load average was 50 to 70. A second run of the 24 lines with two jobs at a load average
near 90 took 772 s. The ``rs_f2_`` lines are the failures of the task, cut down with +PIN_ plusargs
where their line carries them. The seven of them took about 220 s in all, from runs at load
averages between 50 and 90, most of it in the L1 runs, which wait 50,000 lclk. A quiet machine
takes less for all of these.

``make sweep N=... FIRST=... GROUP=...`` (scripts/sweep.py, not in CI) runs the seeds FIRST to
FIRST+N-1 of the Format 2 random task (GROUP=f2, the default) or of the Formats 3 to 6 random task
(GROUP=f36), each on a build drawn from its seed: width (64, 128, 256 or 512 bytes, or the one
WIDTH gives, with LCLK_KHZ = 500000 at 512), modules, depth of 32, 192 or one drawn from 32 to
192, stacks, and PARTNER = 1 in a quarter of the runs. A width of 512 bytes is drawn since the
512-byte build was added, so a seed draws another build than in the first three sweeps below. It runs at most 500 flits per
stack and side in Format 2 (FLITS_MAX changes it, and CYCLES the watchdog) with a 400,000-lclk
watchdog, and writes build/sweep-GROUP/summary.txt, which groups the failures by first message,
gives the mean wall time of a run and the widths, stacks, formats and events reached, and gives
each failing seed's line with the draws pinned where the task prints them.

The first sweep ran seeds 100000 to 101999 with four jobs, 2,000 seeds over 670 distinct builds,
511 of the runs with the partner model, in 108 minutes while the machine's load average was 50 to
90. It ran on the RTL and testbench before the fixes RV-1, RV-2, RV-4 and RV-5 of the design review
record.
1,914 runs passed and 86 failed. The failures are listed below by first message with their cause.
Every cause but the replay start is fixed, and the ``rs_f2_`` lines that pin them pass on the
release RTL. The replay start past the bound (RV-3) stays a known failure. The seed lines
among them draw other runs there (known issues, section 1), so the three lines that pin every
draw of the test (rs_f2_l1_nak_4, rs_f2_stale_4 and rs_f2_replay_bound_2) carry the cases. The
first two failed on the RTL of the first sweep and pass on the release RTL.

=================================================  =====  ===================================================
First failure                                      Runs   Cause
=================================================  =====  ===================================================
flit of a closed session delivered (A or B side)   50     29 with retry off, a flit still on the channel
                                                          after a stack LinkReset (RV-4). 21 with retry on
                                                          and the partner model, which took an FDI transfer
                                                          in the cycle its stack entered LinkReset (RV-5)
L1 not entered                                     32     27 with the RTL on both sides (24 at 128 bytes, 3
                                                          at 64 bytes), 5 with the partner model at 64
                                                          bytes, a Nak that no flit clears (RV-1)
flits corrupted but nothing replayed               3      an end check of the test that does not hold in
                                                          Format 2, replaced
simulator exit code 1 (a_prop_replay_start_f2)     1      replay start past the Format 2 bound at 128 bytes
                                                          with parity (RV-3)
=================================================  =====  ===================================================

A second sweep of seeds 200000 to 200599 ran with three jobs on the RTL with the fixes and with a
packer credit that counted the fill owed after closing entries (section 9.1). It was stopped after
512 runs, of which 510 passed. One run at 128 bytes found the RDI idle inside a stream without a
PDS, which led to the credit change being withdrawn, and its line rs_f2_gap_1_w128_m1_d192_s1
passes on the release RTL. The other, rs_f2_nak_check_1_w256_m4_d32_s1, is a known failure of the
end check (doc/known_issues.rst, section 3).

A third sweep of seeds 300000 to 300399 ran with two jobs on the release RTL, 400 seeds in all.
399 passed, and the one failure, rs_f2_nak_check_2_w128_m4_d192_s1, is the same false failure of
the end check. No data loss, corruption or hang was seen in it.

The sweeps below ran from seed 0 on commit dd5f259, whose RTL differs from the present one in the
unpacker's mask after a format clear, the retry buffer's empty flag and bank select, the FDI
transmit queue's write enables and the 512-byte timing changes of bkd_rxseq and bkd_txpack. At
most two runs ran at a time, while the machine's load average was 18 to 58.

=======  =====================  ===========  ======  ======  =========
Group    Widths                 Seeds        Passed  Failed  Wall (s)
=======  =====================  ===========  ======  ======  =========
f2       512 (``WIDTH=512``)    0 to 499     499     1       1,078
f2       drawn, 64 to 512       0 to 1499    1,490   10      3,351
f36      drawn, 64 to 512       0 to 999     996     4       7,871
=======  =====================  ===========  ======  ======  =========

Every failure repeats from its seed and is pinned in ``dv/tests.list``, and none is a behaviour of
the RTL against the interface specification. Nine were false failures of the Format 2 Nak field
check (rs_f2_nak_check_3 to _11): after a loss the receiver accepts replayed copies that the
reference receiver, more than 127 numbers ahead, discards, and the check took the receiver's next
Ack as catching up. The check now stays behind while the reference discards copies of a number it
has passed. Five were the partner model's replay after an Ack during the replay, which left the
replay pointer behind the purged flits (rs_f2_partner_replay_1, rs_rnd_partner_3 to _6). The model
now moves the pointer, restarts the replay where it skips, and faults on a replayed flit already
purged. One was the retry checker's replay-start count (rs_f2_start_count_1), which counted lclk
that section 12.9 of the interface specification leaves out and was armed in Format 2, whose bound
the Format 2 replay property checks. All 15 lines pass on the present RTL and testbench.

3.11 Link states, parity and registers
--------------------------------------

The tests listed below check the link states, runtime parity, the error reporting and the
registers at the top level. The build column gives STACKS, RDI_BYTES, MODULES and RETRY_DEPTH,
and the exchange, handshake and parity timer tests build with LCLK_KHZ = 50, and the _k40 and
_k64 lines with 40 and 64. The 8 ms timeout is counted as 10 ms nominal, so it expires after
10*LCLK_KHZ lclk (500 lclk at 50), in the middle of its 8 to 12 ms window.
Sideband messages that a test places on an exact edge are put on the adapter's input while the
partner's line is held. The timer tests count from the edge that restarts the timer (the stall's
arrival, or the edge on which the LM Req is taken by the sideband), and a stall on the edge that
ends 10*LCLK_KHZ lclk must still win. An expiry must fall between 8*LCLK_KHZ and 12*LCLK_KHZ lclk
after that edge and at 10*LCLK_KHZ, with up to 4 lclk more for the LinkError request. Expected register values come from the specification's
tables, and the parity counts from the module map of section 8.4 applied to the flipped bytes.

==============================  ===============  ================================================================
Test                            Build            Intent
==============================  ===============  ================================================================
lk_parity_modules_m1            2, 256, 1, 128   parity N = 1, bit 0 of bytes 0 and 40 of one parity slot and of
                                                 byte 63 of another flipped, bit 3 of a third: CNT_PAR_MOD0 and
                                                 CNT_PARITY 2, CE PARITY and its log, irq once unmasked, clears
lk_parity_modules_m4_n4         2, 256, 4, 128   N = 4, one group with flips on modules 1 and 3 (two bytes on 3)
                                                 and bit 5 on module 0, a later one on module 2: 0, 1, 1, 1 per
                                                 module and CNT_PARITY 3
lk_parity_modules_w64_m4_n4     2, 64, 4, 128    as lk_parity_modules_m4_n4 at S = 1, group spread over four beats
lk_parity_cut_g0                2, 256, 1, 128   PHY retrain 8 beats before the first parity group: window cut
                                                 with the grid aligned, no group, no error, parity on again after
lk_parity_cut_g0_late           2, 256, 1, 128   retrain 4 beats before the first group, inside the window's last
                                                 flits: the stream runs on to the return of the grid
lk_parity_cut_g1                2, 256, 1, 128   retrain 1 beat before the second group, whose last data slot
                                                 shares a beat with parity and the next flit
lk_parity_cut_w64_m4_n4         2, 64, 4, 128    retrain 2 beats before a group of N = 4 at S = 1
lk_parity_cut_w128_m2_n2        2, 128, 2, 128   retrain 1 beat before the second group at N = S = 2
lk_parity_nak_m4                2, 256, 4, 128   A asks for N = 2 and B for N = 4: both Nak, CE PARITY_NAK and
                                                 its log on both, PAR_TX and PAR_RX 0, irq only where unmasked,
                                                 traffic without parity slots
lk_parity_nak_off               2, 256, 1, 128   B has parity off: A gets the Nak, B sets no CE bit
lk_pex_edge_before              2, 256, 1, 128   AdvCap stall 1 lclk before the exchange timer expires
lk_pex_edge_at                  2, 256, 1, 128   AdvCap stall on the expiry edge: the stall wins, no PEX_TIMEOUT
lk_pex_edge_after               2, 256, 1, 128   stall 1 lclk late: PEX_TIMEOUT, log, irq, LinkError 10 ms after
                                                 the restart, masking drops irq and keeps the status and log
lk_lsm_edge_before              2, 256, 1, 128   LM Rsp stall 1 lclk before the handshake timer expires
lk_lsm_edge_at                  2, 256, 1, 128   LM Rsp stall on the expiry edge wins
lk_lsm_edge_after               2, 256, 1, 128   stall 1 lclk late: LSM_TIMEOUT, log, irq and LinkError
lk_parity_timer_before          2, 256, 1, 128   ParityFeature Ack 1 lclk before the Req timer expires, B's own
                                                 answer then unexpected (SB_UNEXP), parity on
lk_parity_timer_at              2, 256, 1, 128   Ack on the expiry edge wins, no LSM_TIMEOUT
lk_parity_timer_after           2, 256, 1, 128   Ack 1 lclk late: LSM_TIMEOUT, log, irq and LinkError
lk_*_before_k40, _after_k40     2, 256, 1, 128   the before and after lines of the three timers at LCLK_KHZ = 40
lk_*_before_k64, _after_k64     2, 256, 1, 128   the same at LCLK_KHZ = 64 (expiry 640 lclk)
lk_pm_dual, lk_pm_w64_single    2 or 1, 256      L1 asked for under traffic with slow sinks: no flit unacknowledged
                                or 64, 1, 128    at RDI L1, none taken in L1, exit with traffic waiting, then L2
                                                 entry and exit through Reset, then PMNAK and the return to Active
                                                 without a message
lk_pm_crossing_dual             2, 256, 1, 128   PM Reqs crossing a LinkReset and a Disabled Req, then PM Reqs
                                                 overtaken by a PHY retrain: every PM Req answered, no SB_UNEXP,
                                                 Active again and L1 reached
lk_state_priority_dual          2, 256, 1, 128   Disabled, LinkReset and LinkError asked for in one cycle: every
                                                 LSM and RDI in LinkError; then Disabled and LinkReset: Disabled
lk_escalation_zero              2, 256, 1, 128   both limits 0 and one lost flit: RETRAIN_LIM and LinkError with
                                                 no replay and no Retrain
lk_escalation_progress          2, 256, 1, 128   REPLAY_LIMIT 1 and two losses far apart: two counted replays, no
                                                 Retrain
lk_err_crc_dual                 2, 256, 1, 128   one corrupted payload byte: CE CRC logged with the header sent,
                                                 CNT_CRC 1, CE REPLAY on the sender, irq once unmasked
lk_err_crc_noretry_dual         2, 256, 1, 128   as lk_err_crc_dual with retry off: UE CRC with the header, irq,
                                                 LinkError, restart
lk_err_overflow_dual            2, 256, 1, 128   retry off, a sink held: UE OVERFLOW logged with a stack 0
                                                 header, LinkError
lk_err_overflow_retry_dual      2, 256, 1, 128   as lk_err_overflow_dual with retry on: CE OVERFLOW logged with a
                                                 stack 0 header, no LinkError
lk_err_no_format_dual           2, 256, 1, 128   Format 3 against Format 4: NO_FORMAT on both sides, log, irq
lk_err_tx_hdr_dual              2, 256, 1, 128   one transfer with header bits [7:6] = 00b: one fdi_pl_error
                                                 pulse, TX_HDR logged with the header as sent, no LinkError,
                                                 numbering goes on (known failure of the stream checker)
lk_err_tx_hdr_w64_single        1, 64, 1, 128    as lk_err_tx_hdr_dual, the header in the last of four transfers
lk_reg_reset_dual               2, 256, 1, 128   both adapters reset with the RDI in Reset: every register reads
                                                 its reset value, and bkd_regs.vh matches the specification
lk_reg_reset_w64_m4_d32_single  1, 64, 4, 32     as lk_reg_reset_dual
lk_reg_reset_w128_m2_d192_dual  2, 128, 2, 192   as lk_reg_reset_dual
lk_reg_access_dual              2, 256, 1, 128   unmapped offsets and RO writes answer PSLVERR and change
                                                 nothing, PADDR[1:0] and PPROT ignored, PSTRB on RW, W1C and
                                                 SW_RETRAIN, WC whatever the strobes, PAR_N and FLIT_TIME keep
                                                 their values on illegal writes
lk_reg_access_m4_single         1, 256, 4, 128   as lk_reg_access_dual, with PAR_N 2 and 4 legal
lk_reg_races_dual               2, 256, 1, 128   W1C of SB_UNEXP with a new event one edge before, on and after
                                                 the clear, the log released and retaken; CNT_PARITY read and
                                                 cleared on its increment edge, and cleared one edge later
lk_reg_race_events_dual         2, 256, 1, 128   CE PARITY and SB_UNEXP set on one edge: both bits, PARITY
                                                 logged, and SB_UNEXP first when it comes one edge earlier. W1C of
                                                 the logged SB_UNEXP on the edge of a parity event: the log takes
                                                 PARITY
lk_reset_first_dual             2, 256, 1, 128   A reset in traffic: the APB read held in reset ends in the first
                                                 cycle out of reset, a beat from B and a ParityFeature Req arrive
                                                 in that cycle, the FDI takes and delivers nothing, the Req gets
                                                 a Nak, LinkError, restart, streams exact
lk_reset_first_w64_single       1, 64, 1, 128    as lk_reset_first_dual
bkd_regs_header                 none             sw/bkd_regs.h and bkd_regs.vh against the specification's
                                                 offsets, reset values, fields, codes and error bits (100 values)
==============================  ===============  ================================================================

The parity cut tests show where the transmitter pauses. At S = 4 and N = 1, a retrain requested
8 beats before the first group is acknowledged before it, and one requested 7 beats or fewer before
it is acknowledged only when the flit grid is back on the beat grid, about 775 lclk later. In the
256-byte formats a window always ends on a flit boundary, because it holds a whole number of
flits, so the cut window ends inside a flit only in the beat sense, where its last data slot shares
a beat with parity and the next flit.

3.12 Corner cases across the parameter range
--------------------------------------------

The corner cases named in the requirements are run at the ends of the parameter range by the
corner block of ``dv/tests.list`` and by earlier tests whose own checks show that the corner was
met. The tasks written for the block are in ``bkd_tb_tests_corner.svh`` and are listed below. Each
stops with "window missed" when its stimulus did not meet the corner, so a pass shows that the
corner was reached.

=========================  ======================================================================
Task                       Stimulus and checks
=========================  ======================================================================
corner_nak_replay_retrain  One flit from A to B is lost at a channel latency of 40 lclk. While A
                           replays, rdi_pl_trdy of A is high in 25% of lclk, so the replay
                           outlasts the round trip, and the third replayed flit is lost too. The
                           next replay must begin while the first still has flits to go, at n+1
                           of B's Nak, where n is B's last good number (interface specification,
                           section 17). A PHY retrain is then requested, and the RDI of A must
                           leave Active with replayed flits still to go. After the retrain A must
                           replay and send handshake NOPs, in Format 2 B must realign, CNT_REPLAY
                           must be at least 2 and UE_STATUS 0
corner_seq_wrap            A sends while B's Acks come back late. For at least one lclk the
                           unacknowledged flits must be at the buffer's limit with the window
                           across the wrap from 255 to 1. The limit is RETRY_DEPTH, and in Format 2
                           it is 4*RETRY_DEPTH, at most 254, less 2S-1 (section 12.4). With
                           +WRAP_NAK the flit after number 250 is lost and replayed across the wrap
corner_parity_cut          Parity on, then a PHY retrain requested a few beats before the first
                           parity slot of a chosen group. The corner is met when that slot leaves
                           A while the stall request is pending and the window ends inside a
                           68-byte flit of the stream (Format 2) or inside a beat (256-byte
                           formats). An attempt that misses is repeated after the retrain with the
                           request moved by one beat, up to 10 times. Parity counters must stay 0,
                           CE PARITY clear, and PAR_TX and PAR_RX set after every retrain
corner_reset               Reset of A, of B, or of the PHY with its channels, for 12 lclk in
                           traffic. In the first cycle after the reset an APB read of CE_MASK has
                           its access phase, stack 0 of the side offers an FDI transfer and, after
                           an adapter reset, a beat of the partner arrives. CE_MASK must read its
                           reset value after an adapter reset and the value written before after a
                           PHY reset (section 3), the read must end in that cycle, the FDI must
                           take nothing until the stack is Active, and LinkError must follow an
                           adapter reset only
=========================  ======================================================================

The PDS lines run the f2_pds_2bit and f2_pds_3bit tasks, which fail unless the channel flipped the
planned header bits of exactly two PDS (one PDS) and B's CRC, Nak and replay counts match the
reference. The timeout lines run lk_pex_edge and lk_lsm_edge with LCLK_KHZ = 50, which fail when a
stall misses its planned edge.

The matrix below gives, for each corner case and format, whether a passing test meets the corner
at each end of the range (yes), only a known failure does (known), no test does (no), or the case
cannot arise (n/a). Each column is taken alone, so a yes names one test at that value and not
every combination of values. PDS exist in Format 2 only, the exchange ends before a format is in
effect, and at S = 1 a window of a 256-byte format ends on both a flit and a beat boundary.

==========================  ======  ======  ======  ======  ======  ======  ======  ======  ======
Corner case                 Format  64 B    256 B   M = 1   M = 4   D 32    D 192   single  dual
==========================  ======  ======  ======  ======  ======  ======  ======  ======  ======
PDS with two bits flipped   2       yes     yes     yes     yes     yes     yes     yes     yes
PDS with three bits         2       yes     yes     yes     yes     yes     yes     yes     yes
Nak in a replay, retrain    2       yes     yes     yes     yes     yes     yes     yes     yes
Nak in a replay, retrain    3       yes     yes     yes     yes     yes     yes     yes     yes
sequence wrap, full buffer  2       yes     yes     yes     yes     yes     yes     yes     yes
sequence wrap, full buffer  3       yes     yes     yes     yes     yes     yes     yes     yes
parity window cut           2       yes     yes     yes     yes     yes     yes     yes     yes
parity window cut           3       n/a     yes     yes     yes     yes     yes     yes     yes
stall at the timeout edge   2       n/a     n/a     n/a     n/a     n/a     n/a     n/a     n/a
stall at the timeout edge   3       yes     yes     yes     yes     yes     yes     yes     yes
reset of A                  2       yes     no      yes     no      no      no      no      yes
reset of A                  3       yes     yes     yes     yes     yes     yes     yes     yes
reset of B                  2       no      yes     no      yes     no      yes     yes     no
reset of B                  3       yes     yes     yes     yes     yes     yes     yes     yes
reset of the PHY            2       yes     no      yes     no      no      no      no      yes
reset of the PHY            3       yes     yes     no      yes     yes     yes     yes     yes
==========================  ======  ======  ======  ======  ======  ======  ======  ======  ======

The tests behind each row are listed below. A name without w, m or d runs at 256 bytes, MODULES 1
and depth 128, and the builds of the earlier tests are given in sections 3.1, 3.4, 3.8 and 3.11.
In Format 2 at depth 192 the 254-number window is reached before the buffer fills.

==========================  ======  ==============================================================
Corner case                 Format  Tests
==========================  ======  ==============================================================
PDS with two bits flipped   2       f2_pds_2bit_dual, f2_pds_2bit_w64_single,
                                    corner_pds_2bit_w128_single, corner_pds_2bit_w64_m4_d32_dual,
                                    corner_pds_2bit_m4_d192_single
PDS with three bits         2       f2_pds_3bit_dual, f2_pds_3bit_w128_single,
                                    corner_pds_3bit_w64_single, corner_pds_3bit_w64_m4_d32_dual,
                                    corner_pds_3bit_m4_d192_single
Nak in a replay, retrain    2       corner_nak_replay_retrain_f2_m4_d192_dual, _f2_w128_dual,
                                    _f2_w64_d192_dual, _f2_w128_d32_single,
                                    _f2_w64_m4_d32_single
Nak in a replay, retrain    3       corner_nak_replay_retrain_w64_m4_d32_single, _m4_d192_dual,
                                    _w128_dual
sequence wrap, full buffer  2       corner_seq_wrap_f2_w64_m4_d32_single, _f2_m4_d192_dual,
                                    _f2_w128_dual
sequence wrap, full buffer  3       tb_seq_wrap_dual, _single, _w64_d32_single, _d32_dual,
                                    _d192_dual, c_seq_wrap_nak_d192_dual, ri_seq_wrap_w128_dual
                                    (128, 4, 192), corner_seq_wrap_w64_m4_d192_dual,
                                    corner_seq_wrap_nak_m4_d32_single
parity window cut           2       corner_parity_cut_f2_w64_m4_d32_single (N = 4),
                                    _f2_m4_d192_dual, _f2_w128_dual (N = 1)
parity window cut           3       corner_parity_cut_dual, _m4_d192_dual, _w128_m4_d32_single
                                    (N = 1, group 1)
stall at the timeout edge   3       lk_pex_edge_before, _at, _after, c_pex_stall_edge,
                                    lk_lsm_edge_before, _at, _after, corner_pex_edge_at and
                                    _after at _w64_m4_d32_single and _m4_d192_dual,
                                    corner_lsm_edge_at_w64_m4_d32_dual
reset of A                  2       corner_reset_a_f2_w64_dual
reset of A                  3       lk_reset_first_dual, _w64_single,
                                    corner_reset_a_w64_m4_d32_single, _a_m4_d192_dual
reset of B                  2       corner_reset_b_f2_m4_d192_single
reset of B                  3       corner_reset_b_w64_m4_d32_single, _b_m4_d192_dual,
                                    _b_w128_dual
reset of the PHY            2       corner_reset_phy_f2_w64_dual
reset of the PHY            3       corner_reset_phy_w64_m4_d32_single,
                                    corner_reset_phy_m4_d192_dual
==========================  ======  ==============================================================

The earlier tests below were named for these corner cases but are not counted, for the reasons
given.

=================================  =============================================================
Tests                              Reason
=================================  =============================================================
dr4_nak_replay_retrain             A watch of A's replays found the retrain inside a replay (23
                                   flits to go), but the Nak of the second loss arrived after the
                                   first replay had ended. The test checks neither point
f2_nak_replay_retrain_dual, _w64   as dr4_nak_replay_retrain, with 98 and 22 flits to go
lk_parity_cut_g1, _w128_m2_n2      the group ends inside a beat with the stall pending by
                                   construction, which the tests do not check
lk_parity_cut_g0, _g0_late         group 0 starts a beat, so the window ends on a beat boundary
lk_parity_cut_w64_m4_n4            at S = 1 the window ends on a flit and a beat boundary
c_parity_retrain_midflit           the retrain is placed by the flit grid, not by a window end
tb_reset_mid_* (section 3.1)       the APB access after the release is not checked to fall in
                                   the first cycle
=================================  =============================================================

All 40 tests of the corner block and the earlier tests counted above were run against the RTL,
and all pass. The corner block takes about 210 CPU seconds. A PHY reset first failed
corner_reset_phy_m4_d192_dual in the formatter's checker, which took the layout of a finished flit
from cfg_fmt a cycle after its last beat, when the reset had already cleared it. The checker now
keeps the format of each flit with its data.

3.13 The 512-byte build
-----------------------

The lines of the 512-byte build carry the tag w512 (``make test TAGS=w512``). Their names end in
_wide for the wide build (STACKS 2, MODULES 1, RETRY_DEPTH 192) and in _w512 with the usual m, d
and stack suffixes otherwise. Every 512-byte line runs with LCLK_KHZ = 500000, except the timeout
edge lines, which take LCLK_KHZ = 50 as at the other widths. The base and format tests below run
the tasks of sections 3.1, 3.2 and 3.8 unchanged, at the corners of the build: one and four
modules, depths 32 and 192, and both stack counts.

=================  ===========================================  ================================================
Task               Tests                                        Checks
=================  ===========================================  ================================================
bringup            tb_bringup_wide, tb_bringup_w512_single      as tb_bringup_dual
saturated          tb_saturated_wide                            payload share at least 99% both ways
random_bp          tb_random_bp_w512_m4_d32_dual                as tb_random_bp_dual
crc_errors         tb_crc_errors_wide, _w512_m4_d32_single,     one flit in 20 corrupted, Naks and replays,
                   _f4_w512_m4_d192_single,                     streams exact, in Formats 3 to 6
                   _f5_w512_d32_dual, _f6_w512_m4_d32_single
seq_wrap           tb_seq_wrap_w512_d32_single,                 over 255 flits with slow Acks, full buffer and
                   _w512_m4_d192_dual                           number wrap
reset_mid          tb_reset_mid_w512_m4_d192_dual,              adapter A reset in traffic, FDI and APB access
                   _w512_d32_single                             right after release, restart
retrain, lost_ack  tb_retrain_wide, tb_lost_ack_wide            as tb_retrain_dual and tb_lost_ack_dual
partner model      tb_partner_crc_errors_wide,                  side B is the partner model (PARTNER = 1), or
                   tb_partner_seq_wrap_w512_single,             both sides are (PARTNER = 2), which checks the
                   tb_self_crc_errors_wide,                     testbench at 512 bytes
                   tb_self_f2_crc_errors_w512_m4_d32_single
parity             c_parity_w512_m4_n1, _n4                     a flipped parity bit with N = 1 and 4, module
                                                                counters exact
Format 2           f2_bringup_w512_m4_d32_single,               the Format 2 tasks of section 3.8. The saturated
                   f2_saturated_noretry_w512_m4_d192_single,    line runs with retry off and needs 93% or more
                   f2_bursty_w512_m4_single,
                   f2_random_bp_wide,
                   f2_crc_errors_w512_d32_dual,
                   _w512_m4_d192_single, _par_w512_m4_dual,
                   f2_false_pds_wide, f2_lost_ack_w512_single,
                   f2_noretry_crc_w512_single,
                   f2_noretry_realign_wide
format errors      fmt4_errors_w512_m4_d32_single,              the format error tasks of section 3.2
                   fmt5_errors_wide, fmt6_errors_w512_d32_dual
Format 1           f1_raw_w512_single, _w512_m4_d32_single,     raw beats, each checked as two 256-byte halves,
                   f1_two_stacks_wide                           and Format 1 refused with two stacks
registers          lk_reg_reset_wide,                           reset values over APB, CAP0 RDI_BYTES = 512 and
                   lk_reg_reset_w512_m4_d32_single              RETRY_CTRL.FLIT_TIME = 1
=================  ===========================================  ================================================

The tests written for the findings of the design review of the 512-byte build are listed below.

===================================  ==========  ==========================================================================
Tests                                Finding     Stimulus and checks
===================================  ==========  ==========================================================================
mux_half_sparse_f3_wide,             DR-16       stack 0 throttled on both sides and saturated, stack 1 sparse (5% and 10%
mux_half_sparse_f6_w512_m4_d32_dual              of lclk, one flit per transfer), so that a lone stack 1 flit falls between
                                                 stack 0 flits in either slot. The tap fails on two stack 0 flits in a
                                                 row on the wire, within a beat or across two
mux_half_replay_split_f3_wide,       DR-16,      a throttled stack alone with one flit in 20 corrupted. Each run must show
_f6_w512_d32_dual,                   DR-19       a replayed flit sent after a NOP that follows the replayed flit before it
mux_half_replay_sparse_f3_wide                   (a split pair) and a replay that starts at an odd flit of the write order,
                                                 and every replayed flit must equal the flit first sent with its number
tb_timer_none_wide,                  DR-17       the B to A latency keeps every Ack away past the timeout. A sends one flit
tb_timer_one_wide                                and then nothing (beats with no flit) or 170 flits one per lclk (beats
                                                 with one flit). The timeout replay must leave A 188 to 200 lclk after the
                                                 first flit, against 375 lclk for a timer that counts a beat with one flit
                                                 once. CNT_REPLAY rises by exactly 1
corner_seq_wrap_w512_d33_single,     DR-20       RETRY_DEPTH = 33: the buffer full at 33 flits with the window across the
corner_seq_wrap_nak_w512_d33_dual                wrap, and in the second line a replay across the wrap
tb_goodput_f3_wide, _f6_wide,        DR-18       payload and goodput on the wide build, section 7
c_parity_eff_f3_wide to _f6_wide,
f2_efficiency_noretry_wide,
f2_efficiency_window_wide
tb_latency_f6_wide                   section 14  Format 6, link empty, FDI to RDI at most 5 lclk and RDI to FDI at most 8
===================================  ==========  ==========================================================================

The corner cases of the requirements run at 512 bytes on the tasks of section 3.12, as listed below.

==========================  ======  =============================================================================
Corner case                 Format  Tests
==========================  ======  =============================================================================
PDS with two bits flipped   2       corner_pds_2bit_w512_single, _w512_m4_d32_dual
PDS with three bits         2       corner_pds_3bit_wide, _w512_m4_d32_single
Nak in a replay, retrain    2       corner_nak_replay_retrain_f2_wide, _f2_w512_m4_d32_single
Nak in a replay, retrain    3       corner_nak_replay_retrain_wide, _w512_m4_d32_single
sequence wrap, full buffer  2       corner_seq_wrap_f2_wide, _f2_w512_m4_d32_single
sequence wrap, full buffer  3       corner_seq_wrap_w512_m4_d192_dual, _nak_w512_m4_d32_single, _w512_d33_single,
                                    _nak_w512_d33_dual
parity window cut           2       corner_parity_cut_f2_wide (N = 1), _f2_w512_m4_d32_single (N = 4)
parity window cut           3       corner_parity_cut_w512_m4_d192_dual, _w512_m4_d32_single (N = 1, group 1)
stall at the timeout edge   3       corner_pex_edge_at and _after_w512_m4_d32_single,
                                    corner_pex_edge_at_wide_khz50, corner_lsm_edge_at_w512_m4_d32_dual
reset of A                  3       corner_reset_a_w512_m4_d32_single
reset of the PHY            2       corner_reset_phy_f2_wide
==========================  ======  =============================================================================

The random lines rnd_019 to rnd_021 (Formats 3 to 6) and rf2_024 to rf2_027 (Format 2) run the
random tasks of section 3.10 at 512 bytes with fixed seeds. Their builds and seeds were drawn once
with Python's random module, as their comment in ``dv/tests.list`` states. ``make sweep`` draws its
width from all four, or takes the one that WIDTH gives (section 3.10).

Every 512-byte line was first run with both sides as partner models (PARTNER = 2), which checks the
testbench at 512 bytes. All pass there except those that need what the partner model leaves out
(parity errors and their counters, UE logs, Format 1, the register map, receive overflow), and the
same tests fail in the same way at 256 bytes with PARTNER = 2. Against the RTL, every 512-byte line
passes. In corner_nak_replay_retrain_f2_w512_m4_d32_single the first forced flip hits the first
flit after a PDS, which the realigning receiver passes by without a CRC error (interface
specification, section 8.2), so the test counts a loss as a CRC-bad flit or a gap in the numbers
that the wire monitor's reference receiver sees.

3.14 Port-level repairs
-----------------------

The tests below drive the ports with the inputs under which faults PR-1 to PR-11 of the design
review (section 9) were found. Each failed on the RTL before its fix. They run on the dual build
and, where the line name says so, on the single, 64-byte, 128-byte and wide_single builds, and
check the outcome at the ports, the registers and the sideband.

==================================  ====================================================================
Lines                               Checks
==================================  ====================================================================
rl_handshake_cut_*                  the RDI leaves Active during the Active handshake (parity Retrain,
                                    sideband 4 to 12 and 16 to 24 lclk). Req and Rsp are sent again after
                                    the return, no LSM enters Active without them, and traffic follows
rl_linkreset_stall_*                no LinkMgmt Req or Rsp Active is sent while the RDI is out of Active
rl_req_in_active_*                  LM Rsp Active with the Req's count within 64 lclk of a Req Active of
                                    the present Active period to an Active LSM
rl_fdi_retrain_*                    rdi_lp_state_req shows Retrain within 200 lclk of a protocol layer's
                                    Retrain request, and one Retrain completes
rl_f1_half_*                        Format 1 with the partner's S0_HALF: STATUS.THROTTLE reads 0 and beats
                                    go back to back
rl_advcap_retrain_*                 the partner's AdvCap arrives while the RDI is in Retrain, the link
                                    comes up and carries traffic with the exchange checker on
rp_retrain_beats_*                  every flit of the last beats before a Retrain is delivered (retry
                                    off) or acknowledged by the first Ack after it (retry on)
rp_zero_header_*                    a flit whose header bits are cleared gives UE CRC and LinkError
                                    (retry off), or CE CRC, CNT_CRC and a Nak (retry on)
rp_f2_zero_header_*                 the same in Format 2, with nothing lost and the header logged as 0000h
rp_timer_retrain_*                  a timer reaching 375 at each of 13 offsets around a Retrain. Only
                                    marked NOPs follow the Active entry until an Ack, then one replay
rp_stall_trdy_*                     stall acknowledge within the bound of the interface specification,
                                    section 4.5, with rdi_pl_trdy high 30 to 60% of lclk
rp_stall_measure_*                  the same bound for Formats 2, 3 and 6 at every width, with
                                    rdi_pl_trdy at 1 and under backpressure, printing the longest wait
rp_limit_lowered_*                  REPLAY_LIMIT lowered during replays. Retrain at the next step and no
                                    counted replay before it
f2_efficiency_noretry_w512_single   Format 2 payload share at least 94% with parity on the wide_single
                                    build
==================================  ====================================================================

The unit tests rxunpack_drain_*, rxunpack_zero_bad_*, retx_timer_stop_*, txpack_*_stall_bound_*
and front_f6_pack_par_w512_* drive the same cases at the unit ports.

3.15 LinkMgmt messages of an earlier Active period
--------------------------------------------------

These tests hold the sideband line from B to A so that LM Req Active and LM Rsp Active of one
Active period arrive in the next, as the interface specification, section 9.3, allows. Each runs
two rounds on the wide_single, dual, single and 64-byte dual builds, with two adapters and with
the partner model as side B (lines named \*_partner_\*). The testbench records each side's Active
entry count from its RDI status and tags every sideband word with the sender's count, so that a
test fails when the stimulus did not take place. The cases are listed below.

=================  ==========================================  ==========================================
Lines              Stimulus                                    Checks
=================  ==========================================  ==========================================
lm_stale_rsp_*     retry off, Format 6, only A sends. B's      every flit delivered once and in order,
                   Req and Rsp of a period cut short by a      so a beat that B's RDI drops in Retrain
                   Retrain arrive after A, which the PHY       fails the line
                   moves 19 lclk ahead of B, is Active again
                   with its new Req on the pins
lm_stale_close_*   retry on, Formats 3 to 6, both sides        B's old Rsps close no handshake, and B's
                   change state together. B's Rsps of the      Rsps of the new period are expected
                   period cut short arrive after A's new Reqs
lm_kept_req_*      retry on, parity with N = 1. A leaves       the second Req replaces the kept one
                   Active 19 lclk before B and returns 29
                   lclk after it. B's old Req and its new Req
                   both arrive while A's RDI is in Retrain
=================  ==========================================  ==========================================

Every line also checks the following:

* CE SB_UNEXP and UE LSM_TIMEOUT are clear on both sides at the end,
* every LSM of both sides is Active within 2(SB_LAT_AB + SB_LAT_BA) + skew + 64 lclk of both RDIs
  being Active, once in each round,
* the count of every LM Req Active and LM Rsp Active equals the sender's Active entry count.

3.16 Counters of beats drained at an RDI exit
---------------------------------------------

The nak_drain task (``bkd_tb_tests_nak_drain.svh``) places Naks and CRC-bad flits in the last beats
that a receiver takes before a Retrain, so that they pass the receive pipeline after the RDI has
left Active. Each round corrupts the flits of one direction and stops the sources of the other
side, which then sends NOPs with a Nak. The PHY changes the state once both channels are empty, and
one channel is given a longer latency just before the stall request so that its beats arrive up to
the change. In Format 2 the last beats before a stall are the PDS and its fill, so the PHY drops a
drawn 0 to 3 trailing beats of that channel at the change. Every flit is corrupted in Formats 3 to
6, and one in three in Format 2, where a receiver that has lost the grid discards without a CRC
error or a Nak.

At the end CNT_NAK_RX, CNT_NAK_TX and CNT_CRC must equal the counts of the wire monitors, which
decode every beat taken while the registered RDI status is Active (interface specification,
sections 4.4, 12.3 and 16.9). CNT_REPLAY may exceed the replays on the wire by up to one per exit,
because a replay counts when it is decided (section 12.5). Every flit must be delivered once. A run
fails when either side took no Nak in the lclk before an exit, or no CRC-bad flit in the last four.
The lines are listed below.

=========================  ===================  ==========================
Lines                      Build                Formats and rounds
=========================  ===================  ==========================
nd_f3_dual to nd_f6_dual   dual                 3, 4, 5 and 6, 8 rounds
nd_f6_wide_single          wide_single          6, 8 rounds
nd_f2_w64_single           64 bytes, 1 stack    2, 24 rounds
nd_f2_wide_single          wide_single          2, 24 rounds
=========================  ===================  ==========================

In nd_f2_w64_single no CRC-bad flit falls in the very last lclk before an exit, only in the last
four.

3.17 Stall requests near a parity window end
--------------------------------------------

The task parity_stall (``bkd_tb_tests_parity_stall.svh``) places a stall request where side A's
stream stops or runs within the last data blocks of a parity window, with parity on and N below S.
Stack 0 of side A is the only source. Without +SATURATED the source sends just enough flits for
the last one to end at the chosen distance from the window end, and the PHY's Retrain, or L1 asked
for by every protocol layer, follows at once. With +SATURATED the request is made as the running
stream passes that distance. Distances are counted in data blocks by the slot numbering of the
interface specification, section 8.3. A round in which the stop or the request falls outside the
last 64 data blocks of the window (72 at 512 bytes) fails. The PHY changes state only once the
acknowledged stream has left the line, so that no flit is dropped with retry off.

Both sides must acknowledge every stall within a bound taken from section 4.5. A flit boundary lies
on a beat boundary again once the grid has moved by a multiple of G = min(S, 4) blocks, which
takes G/gcd(N, G) window ends, 1025*N/S beats apart. One more window is allowed for a request made
before the first of those ends, and 16 lclk for the fixed terms of the bound. The bound is 1301
lclk at 256 bytes, 1555 lclk at 128 bytes and 661 lclk at 512 bytes, all at N = 1. The state change
must complete and every flit must be delivered once, and the wire monitor checks that the stream
pauses and acknowledges only on the grid (section 8.1).

The lines are listed below. The build follows the line name as elsewhere in the test list, and the
distances are given in data blocks before the window end.

================================  =====  ======  =====  ======  ==================================
Line                              Bytes  Format  Retry  Window  Stimulus
================================  =====  ======  =====  ======  ==================================
ps_idle_noretry_dual              256    3       off    0       stop at 56 to 4, step 4
ps_idle_dual                      256    3       on     4       stop at 60 to 4, step 8
ps_idle_f4_noretry_dual           256    4       off    0       stop at 60 to 4, step 8
ps_idle_f5_dual                   256    5       on     0       stop at 58 to 4, step 6
ps_idle_f6_noretry_dual           256    6       off    8       stop at 52 to 4, step 8
ps_idle_f2_noretry_dual           256    2       off    0       stop at 56 to 4, step 4
ps_idle_f2_dual                   256    2       on     4       stop at 56 to 4, step 4
ps_idle_n2_m2_dual                256    6       off    2       N = 2, stop at 60 to 4, step 8
ps_idle_noretry_w128_dual         128    3       off    0       stop at 62 to 4, step 6
ps_idle_f2_w128_dual              128    2       on     2       stop at 56 to 4, step 4
ps_l1_f5_noretry_wide_single      512    5       off    8       L1, stop at 72 to 8, step 8
ps_l1_f5_wide_single              512    5       on     8       L1, stop at 68 to 4, step 4
ps_idle_f3_noretry_wide           512    3       off    0       stop at 72 to 8, step 8
ps_idle_n4_m4_w512_dual           512    6       on     1       N = 4, stop at 72 to 8, step 8
ps_idle_f2_noretry_wide_single    512    2       off    4       stop at 64 to 4, step 4
ps_sat_f3_dual                    256    3       on     0       saturated, 64 to 4, step 3
ps_sat_f6_wide                    512    6       on     0       saturated, 72 to 8, step 3
ps_sat_f6_w4_wide                 512    6       on     4       saturated, 72 to 10, step 2
================================  =====  ======  =====  ======  ==================================

The saturated lines at 512 bytes request the stall as the stream runs into the window end, where a
held stream once drained past the parity slot and paused inside a flit (design review, PR-8). At
64 bytes S is 1, so N is never below S and no line runs there.

3.18 Beats in the receive pipeline at RDI Reset entry
-----------------------------------------------------

The task pds_reset (``bkd_tb_tests_pds_reset.svh``) runs Format 2 traffic both ways with gaps, so
that the streams pause with PDS flits, while the channels hold 40 lclk of beats. In each round one
side's protocol layer takes its stacks to LinkReset, and 0 to 8 lclk after its LSMs are there asks
for Active again, so the RDI goes from LinkReset to Reset while the PHY still delivers the beats on
its channel. The PHY's drain hold and the LinkReset dwell are stepped over the rounds, and a round
counts only if a PDS reached each side at most 2 lclk before a Reset entry. Delivery is checked
against the FDI scoreboards and the reference receiver. Only flits pending at a Reset entry may be
lost (interface specification, sections 4.4 and 10.2), and the unpacker checker's a_cleared_quiet
and a_f2_pds_in_lanes must hold. On the RTL before the PDS mask of design review PR-16 every line
fails with a_pds_only_f2 and a_f2_pds_in_lanes of the unpacker checker.

Each line below has a twin with retry off, named with pds_reset_noretry\_ in place of pds_reset\_.

======================  =====  ======
Line                    Bytes  Stacks
======================  =====  ======
pds_reset_wide_single   512    1
pds_reset_dual          256    2
pds_reset_single        256    1
pds_reset_w128_dual     128    2
pds_reset_w64_single    64     1
======================  =====  ======

The unit lines rxunpack_clear_* cut each unpacker session as the RDI enters Reset, with a PDS lane,
a kept flit, realignment errors or a zero header in the stages, after a LinkError dwell of 0 to
DEPTH - 1 lclk, and check that nothing leaves u3 while the format is cleared and that the next
session matches the reference. The rxunpack_clear1_* lines hold the format cleared for one lclk
and start the next run in the cycle it is set again (PR-17). Both sets run at 64, 128, 256 and 512
bytes, and the Format 2 lines with retry on and off.

3.19 Sideband words
-------------------

A receiver ignores the fields of a sideband word that carry no information, such as the data of an
AdvCap stall or bits 15:10 of AdvCap, so a wrong value there shows only on the sender's
rdi_lp_sb_data. The sideband monitor checks every word that either side presents, the partner
model included, in every top-level test and in the gate-level test. The rules are taken from the
interface specification, section 9.2, and from the build parameters, and are listed below. A word
that breaks one ends the test with the side, the lclk and the word.

==================  ================================================================================
Message             Rule
==================  ================================================================================
every word          rdi_lp_sb_valid known, no unknown bit in the word, and a code of section 9.2
AdvCap              sub-code 00h or 01h, bits 15:10 zero, ENH_MUX and S1_HALF zero when STACKS = 1
AdvCap stall        data zero
LinkMgmt Req        sub-code Active, L1, L2, LinkReset or Disabled
LinkMgmt Rsp        sub-code Active, L1, L2, LinkReset, Disabled, PMNAK or the stall (FFh)
LinkMgmt data       bits 15:8 zero for Active, the whole field zero for the other sub-codes, no stack
                    1 word when STACKS = 1
ParityFeature       sub-code 01h to 03h, bits 15:3 zero, N of a Req or Ack 1, 2 or 4 and at most
                    MODULES
RxRun               sub-code 00h, bits 15:8 zero
Parity Ack or Nak   N of a Parity Req that the side received and has not yet answered
LinkMgmt Rsp        the state of a Req of its stack that the side received and has not yet answered,
                    or PMNAK for an L1 or L2 Req. A Rsp Active carries the count of that Req, which
                    equals the local Active entry count
==================  ================================================================================

The answer rules follow the receiver's handling of section 9.3 of the interface specification.
The monitor records every Req on the side's rdi_pl_sb_data and checks an answer in the lclk in
which it is first offered. A LinkMgmt Req that arrives while the registered RDI status is Reset is
not recorded, and neither is a Req Active that arrives in Active with a count other than the local
Active entry count. The recorded LinkMgmt Reqs are dropped when the registered RDI status enters
Reset. An answer takes the oldest recorded Req that it fits, and the older Reqs of the same row
go with it, because the receiver drops a second copy of a waiting Req. A Rsp LinkReset or Disabled
also takes the older Reqs Active of its stack, whose Rsp may go out only ahead of it. A Rsp stall
answers no Req and is not checked against them.

The task sb_words (``bkd_tb_tests_sb_words.svh``) sets CTRL.HOLDBACK on side A before the
exchange. A's first AdvCap stall must be offered less than one stall period (4*LCLK_KHZ lclk)
after its RDI status turns Active, and the next two exactly one period apart, counted from the
lclk in which each is first offered. Each must read exactly 01010000h, and after the third
STATUS.PEX_DONE must read 0 on both sides. After the release the link must come up without
SB_UNEXP, a Retrain sets up parity with N = MODULES, and traffic runs to the end. Then A must
have sent exactly three stalls and B none, neither side may show SB_UNEXP, and A's monitor must
have counted at least one taken AdvCap, RxRun, Parity Req, Parity Ack, LM Req Active and LM Rsp
Active of each stack. The partner model keeps no CE registers (doc/known_issues.rst, section 1),
so in sb_words_partner_dual the SB_UNEXP check covers side A only.

Every line runs with LCLK_KHZ = 50, so the stall period is 200 lclk. In
sb_words_w64_m4_d32_single the sideband takes a word in half of the lclk (+SB_READY_PCT=50).

============================  =====  ======  =======  =====  =======
Line                          Bytes  Stacks  Modules  Depth  Side B
============================  =====  ======  =======  =====  =======
sb_words_dual                 256    2       1        128    RTL
sb_words_w64_m4_d32_single    64     1       4        32     RTL
sb_words_w512_m4_d32_single   512    1       4        32     RTL
sb_words_partner_dual         256    2       1        128    model
============================  =====  ======  =======  =====  =======

With the AdvCap stall data set to 0001h in a copy of bkd_pex (mutant 46), the four lines fail
with the monitor's message, and so do c_pex_stall_edge and c_pex_stall_expire. On the RTL all six
pass. With an AdvCap stall put on B's input
after the bring-up, in a copy of the test, the three lines with two RTL sides fail on B's
SB_UNEXP.

The task sb_hold (``bkd_tb_tests_sb_hold.svh``) makes LinkMgmt words while the exchange is held
back (interface specification, section 11.1). Side A sets CTRL.HOLDBACK before its RDI is Active,
and the sideband takes a word in 30% of the lclk (+SB_READY_PCT=30). In each of 12 rounds an LM Req
L1 or L2 of every stack is put on A's input 1 to 12 lclk before the AdvCap stall that A should
offer next, so that the PMNAKs and the stalls contend for A's pins. The Reqs stand for a partner
other than B, so A's PMNAKs are taken off the line to B. Each PMNAK must be taken on A's pins within
100 lclk, A must send exactly one PMNAK for each Req and no other LinkMgmt word, B must send none,
and STATUS.PEX_DONE and CE SB_UNEXP must read 0 on both sides. After the release both sides must
send exactly one LM Req Active and one LM Rsp Active of each stack, every stack must come up Active
and carry traffic to the end, and neither side may show a UE or CE SB_UNEXP. The lines are listed
below, all with LCLK_KHZ = 50 and side B an RTL adapter.

============================  =====  ======  =======  =====
Line                          Bytes  Stacks  Modules  Depth
============================  =====  ======  =======  =====
sb_hold_dual                  256    2       1        128
sb_hold_w64_m4_d32_single     64     1       4        32
sb_hold_w512_m4_d32_single    512    1       4        32
============================  =====  ======  =======  =====

3.20 LinkReset and Disabled outside Active
------------------------------------------

These tests drive the sequences of faults PR-18 to PR-30 of the design review (section 9), in which
a protocol layer asks for LinkReset or Disabled while its LSM is in Retrain, L1, L2 or Reset, a
partner sends such a Req right behind its LM Req Active, or a LinkReset or Disabled Req meets a
partner that has already answered one. Every line failed on the RTL before the mend of PR-18 and
PR-19, and the lm_restart lines with one stack also failed before that of PR-20.
The expected words and states come from the interface specification, sections 9.3, 10.2, 10.3 and
17, and every wait ends on a bound in lclk.

The task lm_down (``bkd_tb_tests_lm_down.svh``) holds the request of one stack of side A from the
point that +WHEN names: in Retrain before the RDI returns to Active (retrain_early), after A's own
LM Req Active has been taken on its pins (retrain_late), in L1 with both sides' protocol layers in
L1, or in Reset after a return from LinkReset. A must send exactly one LM Req of the state for
that stack within 64 lclk of its RDI Active entry, or within 200 lclk of the request in L1 for
the wake, and no LM Req or Rsp Active for it afterwards. Both LSMs of the stack must enter the
state, A on B's Rsp. With two stacks the request is held for three 8 ms timeouts, during which
B's kept Req Active must draw one LM Rsp stall from A every 4 ms and the other stack must carry
traffic, and with one stack it is held for 1,000 lclk. Neither side may set SB_UNEXP or any UE
bit. The stack must then return through Reset to Active and carry traffic.

The task lm_cross (``bkd_tb_tests_lm_cross.svh``) gives A an LM Req Active of its present count and
then a LinkReset or Disabled Req of the same stack, +GAP lclk apart, on its input with the line from
B held (lm_cross_inject), or lets the partner model turn its stack down right after its Req
Active is on its pins (lm_cross_partner). The gaps put the down Req before, at, and after the load
and the take of A's Rsp Active (+AFTER_RSP). A may send at most one Rsp Active with the Req's count
and must send the Rsp of the down state within 64 lclk of the down Req, must show the state within
8 lclk of that Rsp being taken, and must not send a Rsp Active after it. Both stacks must come back
with traffic, with no SB_UNEXP, UE bit or LinkError.

The task lm_restart (``bkd_tb_tests_lm_restart.svh``) measures the sideband and reply delays in a
first Retrain and places B's turn from a held request to Active, in a second Retrain, one lclk
before A's LinkReset or Disabled Req reaches B. B then sends Rsp Active, Req Active, the Rsp of the
state, and after its restart from Reset a second Req Active of the same count. The PHY takes A out
of Active first (+EXIT_SKEW=12) and the sideband from B is slow (+SB_LAT_BA=18), so that with one
stack both copies reach A out of Active, and A must keep the second in place of the first with no
SB_UNEXP. With two stacks the first copy reaches A in Retrain and is dropped as A enters the state,
and the second draws one Rsp stall every 4 ms, counted from the second. The test ends with
"window missed" when the copies do not reach A as planned. The word lists on both sideband pins,
the LSM paths, SB_UNEXP, UE and traffic are checked.

The task lm_again (``bkd_tb_tests_lm_again.svh``) takes stack 0 to the state that +REQ names (9 or
12) and lets the Req of that state meet the partner a second time or meet a PM handshake, in one
of seven cases:

* lm_again_reset: both sides take the stack down, and A's protocol layer asks for Active and then
  for the state again, so A sends LM Req Active and then the Req of the state from Reset. B, whose
  protocol layer holds the state, must keep the Req Active and send an LM Rsp stall for it within
  4 ms and 64 lclk of its arrival plus the sideband latency. B must answer the Req of the state
  and stay in it, A must enter the state on that Rsp, and B must send no further Rsp stall,
  because that Req replaced the kept Req Active.
* lm_again_retrain: in a PHY Retrain, B's protocol layer asks for NOP and A's for the state. B
  answers A's Req and enters the state, and a second Retrain starts as soon as B's Rsp is on its
  pins. The sideband toward A is slower than the Retrain stall (+SB_LAT_BA=60), so the Rsp reaches
  A out of Active, and A must send its Req again after the Retrain. B must answer that copy in the
  state and stay there. A may send only its two Reqs, and B only its two Rsps and at most the LM
  Req Active of the first Retrain exit ahead of them.
* lm_again_turn: A's protocol layer asks for the state in a Retrain and turns back to Active +GAP
  lclk after A's Req is on its pins. A must send no LM Rsp Active while its own Req is out, must
  enter the state no earlier than B's Rsp and must then return through Reset to Active. B's first
  state after A's Req must be the state or Reset.
* lm_again_cut: a PHY Retrain starts as soon as A's Req is on its pins, and the sideband from A is
  slower than the Retrain stall (+SB_LAT_AB=120), so B keeps the Req out of Active and answers it
  once the RDI is Active. B's protocol layer asks for Active, and A's asks for Active once A has
  entered the state on B's first Rsp, so B's answer to A's second copy reaches A in Reset. A must
  send its Req and B its Rsp exactly twice, and A's stack must take the path Retrain, the state,
  Reset and Active.
* lm_again_cross: both protocol layers ask for the state in the same lclk, so the Reqs cross. B's
  protocol layer turns to Active as soon as B shows the state, so A's crossing Rsp reaches B in
  Reset with B's LM Req Active loaded. With two stacks A's protocol layer holds the state, and A
  must keep B's Req Active and send an LM Rsp stall for it every 4 ms. Each side must send its Req
  and its Rsp of the state once, and B its Req Active once.
* lm_again_pm: A's protocol layer asks for L1 while B's asks for Active, so B answers PMNAK. With
  +CASE=held A's protocol layer asks for the state +GAP lclk after A's L1 Req is on its pins, and A
  must hold its Req of the state until B's PMNAK has arrived and send it within 72 lclk of that
  arrival (64 lclk for the send and 8 for the state register). With +CASE=pmnak it asks for the
  state once A shows Active.PMNAK. It then asks for Active, in the held case once A's Req of the
  state is on its pins and in the pmnak case +GAP lclk after it, and A must stay in Active.PMNAK
  until B's Rsp, enter the state on it and return through Reset (path Active.PMNAK, the state,
  Reset, Active), sending its L1 Req and its Req of the state once each. With +CASE=cross A asks
  for L1 and B for the state in the same lclk. A must answer B's Req, its protocol layer turns to
  Active once A shows the state, and B's PMNAK then reaches A in Reset, where it must not set
  SB_UNEXP (checked 8 lclk after its arrival). With two stacks B holds the state, keeps A's Req
  Active and sends Rsp stalls.
* lm_again_drop: in a PHY Retrain B's protocol layer asks for the state and A's for NOP, which
  counts as Active in Retrain only. At the exit A sends LM Req Active and B its Req of the state.
  A answers, enters the state and stays there, and B keeps A's Req Active behind its own Req and
  must drop it when A's Rsp arrives. B's protocol layer then asks for Active, and B must send only
  its Req Active from Reset, with no Rsp Active. A's protocol layer asks for Active next, A answers
  B's Req and sends a new Req Active, and +GAP lclk after that Req is on its pins A asks for the
  state again. B must send no Rsp Active before A's new Req reaches it, and at most one LM Rsp
  Active of a count may reach A while no Req Active of A with that count waits. A's stack must
  take the path Retrain, the state, Reset, the state, Reset and Active. With one stack the RDI
  follows the LSMs into the state and through Reset, and only the count of such Rsps, the return
  and the error bits are checked.

The cases lm_again_reset, lm_again_retrain, lm_again_cut and the held and pmnak cases of lm_again_pm
need two stacks, so that the other stack keeps the RDI Active. With two stacks the state is held
for three 8 ms timeouts in lm_again_reset, lm_again_retrain, lm_again_cross and the cross case of
lm_again_pm, while the other stack carries flits. In every case neither RTL side may set SB_UNEXP
or any UE bit, every LinkMgmt Active count must name the right Active period, and both protocol
layers then ask for Active and every stack must carry flits. A case ends with "window missed" when the words do not meet as planned. With the partner
model as side B, the model keeps A's Req Active with its Rsp stalls (lm_again_reset), answers a
Req that reached it out of Active once the RDI is Active (lm_again_cut), enters the state as
responder once its Rsp is on its pins, taken or not (lm_again_retrain), and drops a Req Active
kept behind its own Req of the state when it enters that state (lm_again_drop), as the interface
specification, section 10.3, requires. The self lines run the model on both sides, so that
lm_again_turn checks the model's own rule not to answer LM Req Active while its Req of the state
is out, and lm_again_pm its wait for the PMNAK to its own L1 Req before that Req and its stay in
Active.PMNAK behind it.

The tasks lm_edge (``bkd_tb_tests_lm_edge.svh``) place the LinkMgmt words of faults PR-25 to
PR-28 at their lclk edges, with two RTL adapters, the sideband's ready share and hold, the PHY's
held Retrain stall with an exit skew, or a word put on A's input at a chosen lclk. Each line runs
several rounds and checks in each that its window was reached, and a round that breaks a rule is
reported with its words and states while the sweep goes on. lm_edge_exit lets B's registered RDI
status leave Active 0 to 3 lclk after the take of B's Rsp LinkReset or Disabled, and in a last
round holds that Rsp on B's pins for 16 lclk. B must enter the state once its Rsp is on its pins
and keep the word there until it is taken, and A must enter it on the Rsp. lm_edge_pmnak makes
B's LinkReset Req cross A's L1 Req so that B's PMNAK reaches A back in Reset, and lm_edge_kept
sends B's Req Active 1 to 4 lclk after B's Rsp to A's LinkReset or Disabled Req, with A in Active
and in Active.PMNAK. A must keep that Req into the state and answer it from Reset. lm_edge_again
makes B's LinkReset Req reach A as A moves from LinkReset to Reset, and A must answer it from Reset
and enter the state again. lm_edge_hold asks A for Active while its LinkReset Req from
Active.PMNAK is out, and A must stay in Active.PMNAK until the Rsp. lm_edge_abandon puts a Rsp
Active to A's abandoned Req Active on A's input after A has answered B's LinkReset Req in
Retrain, and A must drop it. No case may set SB_UNEXP or LSM_TIMEOUT, and every stack must return
and carry flits. On the RTL before the mends of PR-25, PR-27 and PR-28 the exit, kept and pmnak
lines failed, and the again, hold and abandon lines passed.

The lines are listed below. Side B is the second adapter (RTL), the partner model, or held (no
word from B reaches A but those the test puts on A's input).

============================================  =====  ======  =======  =====  ======  ===============
Line                                          Bytes  Stacks  Modules  Depth  Side B  Case
============================================  =====  ======  =======  =====  ======  ===============
lm_down_linkreset_early_f2_noretry_dual       256    2       1        128    RTL     Retrain, early
lm_down_disabled_early_f2_noretry_dual        256    2       1        128    RTL     Retrain, early
lm_down_disabled_late_s1_f6_dual              256    2       1        128    RTL     Retrain, late
lm_down_linkreset_late_f4_noretry_m4_d32      256    2       4        32     RTL     Retrain, late
lm_down_linkreset_late_f2_wide_single         512    1       1        192    RTL     Retrain, late
lm_down_disabled_early_f5_single              256    1       1        128    RTL     Retrain, early
lm_down_linkreset_l1_s1_f2_dual               256    2       1        128    RTL     L1
lm_down_disabled_reset_f3_dual                256    2       1        128    RTL     Reset
lm_down_linkreset_early_s1_f6_partner         256    2       1        128    model   Retrain, early
lc_inject_gap0_s0_dual                        256    2       1        128    held    gap 0
lc_inject_gap1_s1_dual                        256    2       1        128    held    gap 1
lc_inject_gap2_dis_s0_dual                    256    2       1        128    held    gap 2
lc_inject_gap3_s1_m4_d32_dual                 256    2       4        32     held    gap 3
lc_inject_gap0_f2_wide_single                 512    1       1        192    held    gap 0
lc_inject_after_f2_wide_single                512    1       1        192    held    after the Rsp
lc_inject_after_dis_single                    256    1       1        128    held    after the Rsp
lc_partner_f2_wide_single                     512    1       1        192    model   gap 0
lc_partner_dis_s1_dual                        256    2       1        128    model   gap 0
lc_partner_gap1_single                        256    1       1        128    model   gap 1
lm_restart_linkreset_single                   256    1       1        128    RTL     restart
lm_restart_disabled_f6_single                 256    1       1        128    RTL     restart
lm_restart_linkreset_f4_wide_single           512    1       1        192    RTL     restart
lm_restart_disabled_f5_wide_single            512    1       1        192    RTL     restart
lm_restart_linkreset_dual                     256    2       1        128    RTL     restart
lm_restart_disabled_f6_dual                   256    2       1        128    RTL     restart
lm_again_reset_linkreset_dual                 256    2       1        128    RTL     reset
lm_again_reset_disabled_f6_dual               256    2       1        128    RTL     reset
lm_again_retrain_linkreset_dual               256    2       1        128    RTL     retrain
lm_again_turn_linkreset_dual                  256    2       1        128    RTL     turn, gap 2
lm_again_turn_disabled_f5_dual                256    2       1        128    RTL     turn, gap 40
lm_again_turn_linkreset_wide_single           512    1       1        192    RTL     turn, gap 20
lm_again_cut_linkreset_dual                   256    2       1        128    RTL     cut
lm_again_cut_disabled_f4_dual                 256    2       1        128    RTL     cut
lm_again_cross_disabled_dual                  256    2       1        128    RTL     cross
lm_again_cross_linkreset_single               256    1       1        128    RTL     cross
lm_again_reset_linkreset_partner_dual         256    2       1        128    model   reset
lm_again_reset_disabled_f6_partner_dual       256    2       1        128    model   reset
lm_again_retrain_linkreset_partner_dual       256    2       1        128    model   retrain
lm_again_turn_linkreset_partner_dual          256    2       1        128    model   turn, gap 2
lm_again_turn_disabled_f5_partner_dual        256    2       1        128    model   turn, gap 40
lm_again_turn_linkreset_partner_wide_single   512    1       1        192    model   turn, gap 20
lm_again_cut_linkreset_partner_dual           256    2       1        128    model   cut
lm_again_cut_disabled_f4_partner_dual         256    2       1        128    model   cut
lm_again_cross_disabled_partner_dual          256    2       1        128    model   cross
lm_again_cross_linkreset_partner_single       256    1       1        128    model   cross
lm_again_reset_linkreset_self_dual            256    2       1        128    model   reset, self
lm_again_retrain_linkreset_self_dual          256    2       1        128    model   retrain, self
lm_again_turn_linkreset_self_dual             256    2       1        128    model   turn, self
lm_again_turn_disabled_f5_self_dual           256    2       1        128    model   turn, self
lm_again_cut_linkreset_self_dual              256    2       1        128    model   cut, self
lm_again_pm_held_linkreset_dual               256    2       1        128    RTL     PM, held
lm_again_pm_held_disabled_f5_dual             256    2       1        128    RTL     PM, held
lm_again_pm_pmnak_linkreset_dual              256    2       1        128    RTL     PM, PMNAK
lm_again_pm_pmnak_disabled_f6_dual            256    2       1        128    RTL     PM, PMNAK
lm_again_pm_cross_linkreset_dual              256    2       1        128    RTL     PM, cross
lm_again_pm_cross_disabled_single             256    1       1        128    RTL     PM, cross
lm_again_pm_held_linkreset_partner_dual       256    2       1        128    model   PM, held
lm_again_pm_cross_disabled_partner_dual       256    2       1        128    model   PM, cross
lm_again_pm_pmnak_linkreset_partner_dual      256    2       1        128    model   PM, PMNAK
lm_again_pm_held_linkreset_self_dual          256    2       1        128    model   PM, held, self
lm_again_drop_linkreset_dual                  256    2       1        128    RTL     drop
lm_again_drop_disabled_f5_dual                256    2       1        128    RTL     drop
lm_again_drop_linkreset_single                256    1       1        128    RTL     drop
lm_again_drop_linkreset_partner_dual          256    2       1        128    model   drop
lm_again_drop_linkreset_self_dual             256    2       1        128    model   drop, self
lm_edge_exit_f2_dual                          256    2       1        128    RTL     exit
lm_edge_exit_f6_single                        256    1       1        128    RTL     exit
lm_edge_pmnak_f6_dual                         256    2       1        128    RTL     PMNAK in Reset
lm_edge_pmnak_f2_single                       256    1       1        128    RTL     PMNAK in Reset
lm_edge_kept_linkreset_f2_dual                256    2       1        128    RTL     kept
lm_edge_kept_disabled_f6_single               256    1       1        128    RTL     kept
lm_edge_again_f6_dual                         256    2       1        128    RTL     again
lm_edge_again_f2_single                       256    1       1        128    RTL     again
lm_edge_hold_f2_dual                          256    2       1        128    RTL     hold
lm_edge_hold_f6_single                        256    1       1        128    RTL     hold
lm_edge_abandon_f6_dual                       256    2       1        128    RTL     abandon
lm_edge_abandon_f2_single                     256    1       1        128    RTL     abandon
============================================  =====  ======  =======  =====  ======  ===============

Every line runs with LCLK_KHZ = 50 except lm_down_linkreset_late_f2_wide_single,
lm_down_disabled_early_f5_single and the four lm_restart lines with one stack.
lm_down counts the Rsp stalls of RTL
sides only. The LSM checker's
a_down_no_active fires when an LSM enters Active from the state in which its LinkReset or Disabled
Req was taken, within that Active period.

4. Unit tests
=============

The retry buffer and the CRC engine have testbenches of their own, which check the unit against a
model in the testbench. The CRC engine tests are listed below.

============  ===============================================================================
Test          Intent
============  ===============================================================================
crc_values    engine against the bitwise LFSR: table values, single bits, random messages and
              the flit message lengths, zero extended
crc_detect    every one- and two-bit error and 20,000 random three-bit errors detected
crc_property  the CRC proof's property, run in simulation
============  ===============================================================================

The retry buffer tests are listed below with their RDI_BYTES and RETRY_DEPTH. Every replay they
start is also checked against the replay-start figure of the interface specification (section
12.9).

==============================  ============  ==================================================================================
Test                            Bytes, depth  Intent
==============================  ============  ==================================================================================
retx_basic_w64_d32              64, 32        numbering, wrap and Ack purge with a lagging receiver, out-of-window numbers
retx_fill_w64_d32               64, 32        full buffer and wrap with the buffer kept full
retx_nak_w64_d32                64, 32        go-back-N on Naks, with new flits racing the decision
retx_stored_nak_w64_d32         64, 32        repeated Nak ignored, cleared by a purge and by Active entry
retx_nak_restart_w64_d32        64, 32        a new Nak during a replay restarts it
retx_timeout_w64_d32            64, 32        timer replays, four counted replays, Retrain, then RETRAIN_LIMIT
retx_timeout_nop_w64_d32        64, 32        as the timeout test, with NOPs sent while the timer runs
retx_limits_w64_d32             64, 32        limits of 0 and 1, a Nak racing the timer
retx_handshake_w64_d32          64, 32        handshake NOP spacing, early Ack, exit replay, 128-flit timeout
retx_clear_w64_d32              64, 32        link state cleared in mid-traffic
retx_retry_off_w64_d32          64, 32        retry off, nothing written, no handshake or replay
retx_random_w64_d32             64, 32        random mix of traffic, Acks, Naks and retrains against the model
retx_basic_w256_d192            256, 192      numbering, wrap and Ack purge with a lagging receiver, out-of-window numbers
retx_fill_w256_d192             256, 192      full buffer and wrap with the buffer kept full
retx_nak_w256_d192              256, 192      go-back-N on Naks, with new flits racing the decision
retx_stored_nak_w256_d192       256, 192      repeated Nak ignored, cleared by a purge and by Active entry
retx_nak_restart_w256_d192      256, 192      a new Nak during a replay restarts it
retx_timeout_w256_d192          256, 192      timer replays, four counted replays, Retrain, then RETRAIN_LIMIT
retx_timeout_nop_w256_d192      256, 192      as the timeout test, with NOPs sent while the timer runs
retx_limits_w256_d192           256, 192      limits of 0 and 1, a Nak racing the timer
retx_handshake_w256_d192        256, 192      handshake NOP spacing, early Ack, exit replay, 128-flit timeout
retx_clear_w256_d192            256, 192      link state cleared in mid-traffic
retx_retry_off_w256_d192        256, 192      retry off, nothing written, no handshake or replay
retx_random_w256_d192           256, 192      random mix of traffic, Acks, Naks and retrains against the model
retx_fill_w64_d192              64, 192       full buffer and wrap with the buffer kept full
retx_random_w64_d192            64, 192       random mix of traffic, Acks, Naks and retrains against the model
retx_fill_w256_d32              256, 32       full buffer and wrap with the buffer kept full
retx_random_w256_d32            256, 32       random mix of traffic, Acks, Naks and retrains against the model
retx_fill_w128_d128             128, 128      full buffer and wrap with the buffer kept full
retx_random_w128_d128           128, 128      random mix of traffic, Acks, Naks and retrains against the model
retx_timeout_ft2_w256_d192      256, 192      timer replays, four counted replays, Retrain, then RETRAIN_LIMIT, flit time 2 lclk
retx_timeout_nop_ft2_w256_d192  256, 192      as the timeout test, with NOPs sent while the timer runs, flit time 2 lclk
retx_timeout_ft8_w64_d32        64, 32        timer replays, four counted replays, Retrain, then RETRAIN_LIMIT, flit time 8 lclk
retx_handshake_ft8_w64_d32      64, 32        handshake NOP spacing, early Ack, exit replay, 128-flit timeout, flit time 8 lclk
==============================  ============  ==================================================================================

The retx_hs_mimic_bp and retx_f2_hs_mimic_bp tests place an untagged beat with the header
pattern of a handshake NOP ahead of 60% of the handshake NOPs, with rdi_pl_trdy high in 40% of
lclk, and check the NOP spacing, which is timed from the packer's tag alone. bkd_txpack and
bkd_rxunpack have testbenches of their own as well (``dv/unit/txpack``, ``dv/unit/rxunpack``),
whose tests carry the unit's tag in ``dv/tests.list``. Every txpack unit test sends a tagged NOP
in every eleventh flit and the NOP header pattern in the payload of every third other flit, and
checks that each tag leaves with its NOP header.

The txpack_stall_start and txpack_f6_stall_start tests start the transmitter under a stall
request raised 3 lclk before to 1 lclk after the start, in Format 2 at 64 to 512 bytes and in
Format 6 at 64, 256 and 512 bytes. Once given, rdi_lp_stallack must stay 1 while rdi_pl_stallreq
does, and no beat may follow it (interface specification, section 4.5). The testbench checks the
hold in every packer test, and the Format 2 lines failed before the mend of PR-29.

The txpack_nak_sparse tests at 64, 128 and 256 bytes follow the event order of the replay proof's
counterexample at 128 bytes (section 9.1). The arbiter model sends a flit in every first to third
credit cycle, short stall requests make it close the stream with PDS beats, and the PHY holds its
beats for up to 6 lclk just before a Nak. From the Nak on, rdi_pl_trdy is 1 and no stall is
requested, and the model sends the restart beat in the first credit cycle from 2 lclk after the
Nak, as the replay decision and the retry buffer read allow. Each of 3,000 replays is timed from
the Nak to the load of its first block and checked against the Format 2 bound of the interface
specification, section 12.9, less the 4 lclk up to the Ack/Nak register (21, 16 and 14 lclk).
All three pass on the release RTL, with longest starts of 19, 14 and 10 lclk. Before the packer
counted the owed fill beyond one closing entry (section 9.1), txpack_nak_sparse_w128 saw starts of
17 lclk.

The retx_nak_drain and retx_f2_nak_drain tests at 64, 128, 256 and 512 bytes deliver four Naks on
the receive side after dp_run has fallen, as beats taken before an RDI exit drain (interface
specification, section 4.4). Each checks that all four reach CNT_NAK_RX, that none starts a
replay, and that the replay at the next Active entry starts from the last Ack applied before the
exit.

The txpack stall_window tests stop the source at every flit position in the last 128 data blocks
of a parity window and at a few just past its end. Once the packer has drained, which near a
window end takes NOP fill up to the next point where the stream may pause, a stall request is
raised and must be acknowledged within 24 lclk. They run in Formats 2 and 4 to 6, with N = 1, 2
and 4 where N is below S, at 64 to 512 bytes. The packer checker's a_stall_refusal_fills and
a_stall_ends check the same rule in every test.

The rxunpack unit tests whose names contain _hdr_ give 20% of the first flits after a PDS a header
that the realignment header rule refuses (interface specification, section 8.2) and a good CRC. The
testbench checks that none of them ends a realignment, and with retry off that each one the
receiver judges first reports UE REALIGN.

5. Proofs and model checking
============================

The formal proofs run at small sizes and state their depth when bounded. Each property is also
written as a concurrent assertion or a simulation check and run in simulation. The proofs and
models are listed below.

=====================  =================================================================  =========
Check                  Property                                                           Status
=====================  =================================================================  =========
formal crc             the CRC engine detects every pattern of one to three bit errors    passes
                       in a 128-byte message
formal order           at RETRY_DEPTH = 4, each stack's delivered stream equals its sent  passes
                       stream under arbitrary corruption
formal throttle        a throttled stack never sends two consecutive flits                passes
formal lsm_active      no LSM is Active unless the registered RDI status is Active        passes
formal replay_bound    a replay starts within the bound of the interface specification    passes,
                                                                                          but
                                                                                          Format 2
                                                                                          fails at
                                                                                          128 bytes
model retry            Murphi model of the Ack/Nak replay over a lossy channel and of     passes
                       the transmit pipeline, with each review fix removable
model sideband         Murphi model of the exchange, LinkMgmt and parity handshakes       passes
=====================  =================================================================  =========

The CRC proof (``formal/crc``) compares the CRC engine, the Format 2 lane and the 256-byte
formatter with the bitwise LFSR one message bit at a time, proves every two-bit error detected,
and derives the one- and three-bit cases from linearity (section 9.1). The same properties run in
simulation in ``bkd_prop_crc.sv``, and the detection assertion of the harness also runs as
crc_property. The other proofs, their depths and abstractions are described in section 9.

The models are run by ``make model`` outside CI. Their sizes, omissions, runs and counterexamples
are described in doc/models.rst, and each counterexample becomes a directed top-level test.

6. Cover points
===============

The bound checkers carry the cover properties listed below. They are evaluated in every
simulation, and ``make coverage`` collects their hits (section 9).

=================  ========================================================================
Checker            Cover properties and the event each one covers
=================  ========================================================================
bkd_fdi_chk        c_tx_drop (header-check drop), c_tx_full (transmit queue full), c_rx_full
                   (receive FIFO full), c_rx_stall (ready low for 4 cycles with a transfer
                   offered), c_rx_no_room (room withdrawn), c_rx_room_behind_write (room
                   given for one group behind a write)
bkd_arb_chk        c_replay (replay flit), c_hs_nop (handshake NOP), c_throttle_gap (gap after
                   a throttled stack), c_both_stacks (stack change), c_drain (stack flit cut
                   by the datapath stopping), c_fill_nop (NOP sent for txp_need_fill)
bkd_retx_chk       c_replay, c_restart (decision during a replay), c_hs_exit_replay,
                   c_timeout, c_retrain, c_retrain_limit, c_full (rtx_room low), c_wrap
                   (number 255 sent), c_prefetch_full, c_purge (purge during a replay),
                   c_ack_in_hs (Ack during the handshake), c_progress_purge (purge after a
                   wait while the progress bound is armed)
bkd_txfmt_chk      c_implicit (payload flit with an Ack/Nak command), c_nak_nop (NOP carrying
                   a Nak), c_multi_beat (flit over several beats)
bkd_txpack_chk     c_residue, c_parity_lane, c_need_fill, c_trdy_hold (rdi_pl_trdy low),
                   c_stallack, c_stall_mid_flit (stall request inside a flit), c_rescue (credit owed
                   after the arbiter stopped)
bkd_parity_chk     c_tx_parity, c_tx_parity_last_lane, c_tx_parity_mid, c_rx_error,
                   c_group_spans_beats
bkd_rxunpack_chk   c_straddle (flit across beats), c_parity_removed, c_crc_bad,
                   c_zero_header
bkd_rxseq_chk      c_accept_implicit, c_duplicate, c_stray (out-of-sequence flit),
                   c_overflow, c_crc, c_marked_nop, c_ack_sent_with_pend, c_wrap
bkd_lsm_chk        c_active (Reset to Active), c_retrain_back (Retrain to Active), c_pmnak,
                   c_l1, c_stall (LM Rsp stall sent), c_retrain_req, c_linkerror
bkd_pex_chk        c_done, c_par_tx (transmit parity on), c_par_nak, c_stall (stall message
                   sent), c_unexp (unexpected message)
bkd_csr_chk        c_saturate (each counter), c_irq, c_slverr
=================  ========================================================================

The test plan also asks for the cover points below, which have no property yet.

==========================================================  =====================================
Cover point                                                 Expected in
==========================================================  =====================================
every format resolved (1 to 6)                              format tests, format1_raw
every RDI state and every LSM state entered                 r1_retrain_no_loss, dr8 and r6 tests,
                                                            lk_pm_*, lk_state_priority_dual
handshake NOP received after the local handshake ended      r3_handshake_skew
Nak with the stored number ignored                          dr4_nak_replay_retrain
throttled stack followed by a NOP and by the other stack    mux_half_* (section 3.9)
parity window ending inside a flit with N > S               c_parity_w64_n4_m4
stall acknowledged while parity has moved the grid          c_parity_retrain_midflit
every UE and CE status bit set                              lk_err_*, lk_parity_*, lk_pex_edge_*,
                                                            lk_lsm_edge_*, lk_escalation_zero
W1C racing a new event, counter clear racing an increment   lk_reg_races_dual
==========================================================  =====================================

7. Measurement of the targets
=============================

The targets are the requirements' figures. The wire monitor measures the payload share as the
blocks of new payload flits (first transmissions only, 4 blocks per 256-byte flit) divided by S
times the lclk cycles of the window in which the RDI is Active. The window runs from the
cycle one eighth of the flits have been sent to the cycle seven eighths have. The targets are
measured as listed below, on the 256-byte dual build unless stated.

==========================  ============  =====================================================  ==============================
Target                      Figure        Conditions and method                                  Test
==========================  ============  =====================================================  ==============================
efficiency, Formats 3 to 6  99% or more   both stacks saturated, parity on (N = 1), no bit       c_parity_eff_f3,
                                          errors, 8 lclk channel latency each way, payload       c_parity_eff_f6. Without
                                          share of the window                                    parity: tb_saturated_dual,
                                                                                                 tb_saturated_f4_dual
efficiency, Format 2        93% or more   the same, a Format 2 flit counting one block           f2_efficiency_dual

FDI to RDI latency          4 lclk        Format 6, link empty, handshake edge to handshake      tb_latency_f6
                                          edge, largest value over at least 20 flits
RDI to FDI latency          6 lclk        the same                                               tb_latency_f6
goodput with errors         85% or more   47 lclk channel latency each way (a 100-lclk Ack       tb_goodput_f3, tb_goodput_f6
                            of the        round trip), Formats 3 and 6. The share is measured
                            error-free    first without errors over 4,000 flits per stack,
                            rate          then with one flit in 1,000 corrupted by one to three
                                          bits over 32,000 more, each over the middle three
                                          quarters of its phase. The ratio of the two must
                                          reach 85%, and at least 30 flits must have been
                                          corrupted in each direction within the measurement
==========================  ============  =====================================================  ==============================

Format 2 at a 100-lclk round trip is limited by the 254-number window to about 2.5 flits per lclk,
so its goodput is near 79% by calculation. f2_goodput_dual measures and reports it under the same
conditions, and its miss is a known issue with that reason.

The 512-byte build is measured on the wide build (STACKS 2, 512 bytes, MODULES 1, RETRY_DEPTH 192,
LCLK_KHZ 500000) under the same methods, and the mission's targets remain those of the 256-byte dual
build. The go-back-N calculation of the goodput rows takes the smallest of twice the round trip in
lclk, RETRY_DEPTH and 254 as the flits in flight W, each of which a corrupted flit sends again, so
the goodput is 1/(1 + W/1000), 83.9% at W = 192. The tests pass at 95% of that figure, which is the
testbench's own margin. The Format 2 window row takes the share that 254 flits allow over the mean
Ack round trip measured, at most 93%, and passes at 90% of it. The figures below come from one run
of ``make test TAGS=w512 JOBS=2`` on the tree of the integration merge (commit 081af3a) in a scratch
copy whose replay-start checker (bkd_prop_replay.sv) had its bounds widened for S = 8, because that
checker still takes the bounds of 64 to 256 bytes (section 3.13). The goodput lines ran there with
32,000 flits a stack and now run with 24,000.

==========================  ===============================================  ==========================
Test                        Measured                                         Outcome
==========================  ===============================================  ==========================
tb_saturated_wide           100.00% payload share both ways, no parity       pass (99%)
c_parity_eff_f3_wide,       99.90% both ways with parity N = 1               share met, but the stream
c_parity_eff_f6_wide                                                         paused inside a flit
                                                                             (known)
f2_efficiency_noretry_wide  94.02% both ways, Format 2, retry off            pass (93%)
f2_efficiency_window_wide   75.55% both ways, Format 2 with retry, 139 PDS,  known miss: the window
                            mean Ack round trip 26.5 lclk, window 254 flits  allows the full rate
tb_goodput_f3_wide          error-free 84.75%, goodput 85.17% and 84.11%,    pass, calculation 83.9%
                            67 and 69 flits corrupted, round trip 114 lclk
tb_goodput_f6_wide          error-free 84.75%, goodput 82.63% and 83.95%,    pass, calculation 83.9%
                            71 and 69 flits corrupted, round trip 115 lclk
tb_latency_f6_wide          FDI to RDI 8 lclk, RDI to FDI 8 lclk             known miss of 5 lclk FDI
                                                                             to RDI (idle Ack NOPs)
tb_timer_none_wide,         timeout replay 191 and 190 lclk after the first  pass (188 to 200)
tb_timer_one_wide           flit
==========================  ===============================================  ==========================

The error-free share of the goodput runs is the buffer's limit at that round trip: 192 flits in
flight over 114 lclk at two flits per lclk allow 84%.

8. Regression and plan
======================

CI runs ``make lint``, ``make test``, ``make elab``, ``make mutants``, ``make coverage`` and
``make formal`` on every change. The mutants of ``dv/mutants/mutants.tsv`` are one-line RTL
faults. The first 30 were drawn once across the units, half in control logic, five more were added
later, and ten (rows 36 to 45) were drawn on the lines that the 512-byte build added. Rows whose
lines the RTL no longer holds have left the table, as its header states. Row 46 was placed by
hand, not drawn, on the data field of the AdvCap stall word, which only the sideband monitor of
section 3.19 reads. The table holds 37 rows. The
first draw placed no row in bkd_rxseq, and the later draws placed rows in bkd_arb. Each mutant
is killed by the test named in the table (some of them added for it, section 3.5), or it is proved
equivalent at the ports by a proof in ``formal/mutants/``. Two of them (20 and 28) are waived with
a reason, because their proofs finished only at some widths or only the base case.

Place and route with the equivalence check of each routed netlist (``make pnr``), the gate-level
test and the reset from X on the synthesized netlist (section 11) belong to a release and run
outside CI. All 11 units pass one ``make pnr`` call on the release RTL (doc/synthesis.rst, section
10). ``make signoff`` runs synthesis, the corner builds, every unit's layout, both gate-level runs
and the equivalence proof in that order and tabulates the result and wall time of each.

A check that cannot run fails.

8.1 Test tiers
--------------

``make test`` runs the CI tier, the lines of ``dv/tests.list`` tagged ``ci``, and ``make regress``
runs every line outside CI. ``make test`` with T or TAGS selects from the whole list. The tier is
set by ``scripts/test_tier.py`` (``make tier``), which only edits the tags field, so the tags can
be made again after lines are added. The rule is the following:

1. Every line that measures a stated target is in the tier. These are the names tb_latency_*,
   \*_eff_*, \*goodput* and f2_efficiency*, and the lines with +EFF_MIN, +GOODPUT_MIN or
   +STALL_LIMIT.
2. Every line that replays a pinned draw (+PIN_ or +FLITS_MAX plusargs) or a sweep seed (seed
   100000 or above) is in the tier.
3. Further lines are taken, cheapest first by ``dv/times.tsv``, until every testbench task
   (+TEST), every parameter set of a directed line and of a unit testbench, every repair line
   (``rl_`` and ``rp_``, without its build words) and every random task at each RDI_BYTES has one
   line in the tier.

``make test`` checks the tags against items 1 to 3 before it runs and fails when a line is missing,
and its summary gives the number of lines run. A ``known:`` line runs in either target and does
not fail it. The tier holds 348 of 1,276 lines, with 2,023 of 6,411 processor seconds by the
table (the tier check that ``make test`` runs first), as listed below.

============  =====  ============================================
Reason        Lines  Content
============  =====  ============================================
target        19     latency, efficiency and goodput names
bound         63     efficiency, goodput and stall bounds
pinned        36     pinned draws and sweep seeds
cover         230    one line for each task, build and repair line
============  =====  ============================================

8.2 Run time of CI
------------------

The aim is a ``.ci/run`` of about 30 minutes on an idle 8-core machine, with ``make test`` near
eight minutes. The longest proof tasks, f128 and tf128 of the replay proof, each take about as
long as all other targets together, so ``.ci/run`` starts ``make formal`` first, on a quarter of
the cores, and runs ``make lint``, ``make test``, ``make elab`` and ``make mutants`` in turn on
the other cores. ``make coverage`` follows, while formal holds a third of the cores, rounded up,
and coverage gets the others and one more. Once coverage has ended, formal takes every core.
``formal/run.sh`` reads its share from the file named by JOBS_FILE, which ``.ci/run`` rewrites,
before it starts each task. No core is given twice, so the tests and proofs keep their time
limits. The script prints the result and wall time of each target as it ends, formal last, and a
summary at the close.

The prove tasks of the replay proof at 128 bytes and of the stream proof give Yices the model
after gate-level synthesis (``smtbmc --syn``), with the same depth, assertions and assumptions.
Their times on the two models are listed below, from runs side by side on the shared machine at
a load average of 40 to 130. In the last ``.ci/run`` on the word-level model f128 ran for about
2,070 s. On the synthesized model ``make formal PROOFS=replay JOBS=3`` passed in 1,098 s of wall
time and 2,317 s of processor time at a load average of 11 to 34, with tf128 the longest task
(992 s) and f128 next (735 s).

==============  ====================  =====================  ======
Task            Word-level model, s   Synthesized model, s   Result
==============  ====================  =====================  ======
replay f128     1,737                 1,084                  pass
replay tf128    2,226                 1,225                  pass
stream prove    306                   189                    pass
==============  ====================  =====================  ======

With the processor times of ``dv/times.tsv``, ``scripts/ci_times.py estimate --before 106 --test
225`` gives 1,565 s for the whole run on 8 idle cores, against 2,883 s for the earlier schedule
and the word-level model. The margin is small, because the targets together keep the 8 cores
busy for most of the half hour, and the run has not yet been measured on an idle machine.

The coverage builds compile the fast classes in eight groups, so that the testbench top compiles
alone beside the rest. The testbench top now takes up to 8 GB in one C++ job, and three
compiles at once ran the 24 GB machine out of memory in a ``.ci/run`` of commit 616580b. The
coverage script therefore runs one compile for each 9 GB available at its start, at most three,
which on that machine is two. With the test tasks of the LSM lines added, the top took about
12 minutes to compile alone on an idle machine, so coverage now sets the length of the run and
the 1,565 s estimate above does not hold.

The run below was made from a clean clone of commit 174de69 with an empty HOME, on the 8-core
machine with nothing else running. It passed in 2,026 s, so it misses the 30-minute aim by 226 s.
The formal target ends last, and its longest task (tf128 of the replay proof) took 1,651 s of the
1,688 s.

=================  ========  ======  =================================================================
Target             Wall s    Result  Notes
=================  ========  ======  =================================================================
lint               44        pass
test (CI tier)     235       pass    346 lines passed and 2 known lines ran
elab               16        pass
mutants            43        pass    37 of 37 killed or waived
coverage           785       pass    six builds, 65 tests, lines 96.1%, branches 95.9%
formal             1,688     pass    full depths, three jobs, beside coverage
total              2,026     pass
=================  ========  ======  =================================================================

Each runner starts its longest jobs first, from the processor times listed below.

=============  ==================================  ===============================================
Runner         Order                               Times
=============  ==================================  ===============================================
make test      tests, longest first                ``dv/times.tsv``, or a tenth of the line's limit
                                                   for a test that the table lacks
make formal    proof tasks, longest first          ``dv/times.tsv``, or the proof's limit for a
                                                   task that the table lacks, ties in the order
                                                   of PROOFS
make coverage  builds by the time of their tests,  ``dv/cov/selection.txt`` (section 9.2.5)
               then their tests, longest first
=============  ==================================  ===============================================

``scripts/ci_times.py table`` writes ``dv/times.tsv`` from the ``results.tsv`` of ``make test`` or
``make regress``, which holds each test's processor time, and from the ``cpu.txt`` of ``make
formal``. The table holds the times of the ``make regress`` run on commit 970b6db for every line
that passed there. ``scripts/ci_times.py estimate`` places the coverage builds and tests and the
proof tasks on the cores that ``.ci/run`` gives each target, in the order in which the runners
start them, each job holding its core for its measured processor time. It stretches the given
wall times of lint, test, elab and mutants to the cores that formal leaves them. It was not run
for the measured run above.

The random lines keep their length. The random task draws 800 to 4,000 flits a stack from the
seed and reads no plusarg for the count, and +CYCLES is only its watchdog, which a passing run
stays far below (rnd_008_w128_m1_d179_s2 ended at lclk 10,224 of 4,000,000). A smaller CYCLES
therefore saves no time. The Format 2 random task takes +FLITS_MAX, which was measured on a copy
of the 24 ``rf2_`` lines with ``scripts/run_tests.py``, as listed below.

============  =============  ===================================  =================================
FLITS_MAX     Processor s    Lines with a sequence number wrap    Events and replays
============  =============  ===================================  =================================
1,000         287            16 of 24                             as drawn
500           207            9 of 24                              the same events, fewer replays
============  =============  ===================================  =================================

The gain is about 10 s on 8 cores, and rf2_001, rf2_008, rf2_010, rf2_011, rf2_016, rf2_017 and
rf2_018 no longer wrap on either side at 500, so the lines were left at the default. The five
``rs_f2x_`` stress lines used 151 s together and were not shortened either. No long-form list is
kept for that reason.

9. Proofs and coverage
======================

9.1 Proofs
----------

``make formal`` runs the SymbiYosys proofs listed below through ``formal/run.sh``. Each proof has
a folder in ``formal/`` with a harness and a ``.sby`` file. A harness reads the units under proof
from their folders in ``rtl/`` and drives only the ports that it constrains, and the script makes
every other input free, so a port added to a unit becomes a free input of the proof. The script
runs ``JOBS`` tasks at a time over all proofs and starts the longest task first, by the processor
times of ``dv/times.tsv`` or, for a task that the table lacks, by its proof's time limit, with the
order of ``PROOFS`` breaking ties. It fails when a task fails, ends in an error, stays undecided or
passes its time limit, and when a tool or a ``.sby`` file is missing. It prints one verdict line
per proof with the method and depth of its proof tasks, the wall time from the first task's start
to the last task's end, and the processor time of its tasks. The last line gives the totals and an
estimate of the wall time on 8 idle cores, made from the processor times with the tasks started
in the same order.

Every harness that constrains its inputs also has cover tasks, which must reach an LSM entering
Active, a throttled flit after a payload flit, a throttled replay and a gap in each format group,
a replay behind a new flit, a Format 2 replay behind packer residue and fill, a delivery after a
CRC-bad flit and its replay, a replay of a full retry buffer, a Nak during a replay, two replays
back to back, and a whole flit on f1 of the formatter, so an assumption that hid the property would fail the run.

The proofs are listed below with the results of one run of ``make formal JOBS=3``. The time is
the processor time of all tasks of the proof, cover tasks included.

=========  ==============================================  ===================  ====================  ======  ========
Proof      Property                                        Units, build         Method                Result  Time
=========  ==============================================  ===================  ====================  ======  ========
lsm        no LSM is Active unless lsm_rdi_sts is Active,  bkd_lsm, STACKS 2,   k-induction,          pass    3 s
           and lsm_tx_en is 0 unless lsm_rdi_active is 1   LCLK_KHZ 1           depth 8 (complete)
throttle   no two consecutive flit positions on a1 carry   bkd_arb, STACKS 2,   k-induction,          pass    140 s
           the same throttled stack, within a beat and     Formats 3 to 6 at    depth 4
           across beats, pauses and replays, and the       RDI_BYTES 64, 256,
           eight-lane walk of bkd_arb_walk gives every     512, Format 2 at
           output of the serial walk (e8_walk)             64, 128, 256, 512
replay     the first replayed beat is on a1 within 2F+1    bkd_retx and         bounded, depth 32     pass    1674 s
           lclk of the Ack or Nak on rxs_ack_* that        bkd_arb,             (64), 28 (128) and
           starts the replay, 3F+1 with a throttled        RETRY_DEPTH 4.       24 (256). Format 2:
           stack. In Format 2 the RDI output register      Format 2 adds        33 (64), 28 (128)
           loads it within the Format 2 bound of section   bkd_txfmt and        and 24 (256)
           12.9 of the interface specification, less 4     bkd_txpack at
           lclk                                            RDI_BYTES 64, 128,
                                                           256
replay     at 512 bytes the first replayed beat is on a1   bkd_retx and         bounded, depth 20     pass    239 s, run
           within 4 lclk of the Ack or Nak, 5 with a       bkd_arb,                                           alone
           throttled stack (p512, t512, c512)              RETRY_DEPTH 4,
                                                           RDI_BYTES 512
retx       every lane of a replay beat that the arbiter    bkd_retx,            bounded, depth 10     pass    329 s, run
           takes carries the tag of the flit written with  RDI_BYTES 512,       (256-byte formats),           alone
           its number, for any start and grant pattern,    RETRY_DEPTH 4,       8 (Format 2), 9 with
           and its stack and protocol identifier           blocks cut to 10     the side table
                                                           tag bits. 256-byte
                                                           formats and
                                                           Format 2
stream     each stack's delivered stream equals its sent   bkd_arb, bkd_retx,   bounded, depth 19,    pass    914 s
           stream, nothing lost, duplicated or reordered   bkd_txfmt,           window invariants
                                                           bkd_rxseq,           to depth 13
                                                           RETRY_DEPTH 4
crc        every error of one to three bits in a 128-byte  bkd_crc16_blk,       bounded, depth 2      pass    666 s
           message is detected, and the engine, the        bkd_txfmt_lane,      (complete), flits
           Format 2 lane and the 256-byte formatter        bkd_txfmt at         to the first after
           compute the CRC of section 7 of the interface   RDI_BYTES 64, 128,   reset
           specification                                   256
=========  ==============================================  ===================  ====================  ======  ========

The throttle and stream rows give a later run of those two proofs alone, described with each proof
below. The run took 485 s of wall time with 3 jobs while the shared machine carried a load average
of about 10 to 30 on its 8 cores, so these wall times are those of a loaded machine. The tasks used
1332 s of processor time in all, and the longest task (f64 of the CRC proof) used 311 s. The
script's estimate for 8 idle cores is 311 s, set by that task. In a run of ``.ci/run`` from a clean
clone with JOBS=8, ``make formal`` took 295 s of wall time and 1230 s of processor time. The
previous form of the proofs took 725 s on the 8 cores, most of it in 32 CRC tasks over all three-bit
patterns and in the stream proof at depth 20. These figures predate the Format 2 replay tasks. The
replay row gives the Format 2 tasks of the replay proof, run one at a time as described with the
replay proof below, and its time is theirs. In an earlier run of ``.ci/run`` from a clean clone,
with the Format 2 replay tasks, ``make formal`` took 353 s of wall time and 2,167 s of processor
time, and reported f128 and tf128 of the replay proof as known failures.

The proofs assume only what the specification guarantees of the neighbours of the units, as
listed below. Every input not named is free in every cycle.

=========  ==========================================================================================
Proof      Environment
=========  ==========================================================================================
lsm        reset in the first cycle. The RDI status, the sideband, the protocol layer requests and
           every other input are free
throttle   reset in the first cycle, Format 2 in the f2 tasks and Formats 3 to 6 in the others,
           cfg_fmt, cfg_stack_en and cfg_throttle held while cfg_run is 1, txp_credit at most S,
           txq_count at most 8 per stack (24 at RDI_BYTES 512). The replay stream, the handshake
           requests, txp_level and the credit are free. Every input of the e8_walk task is free
replay     reset in the first cycle, Formats 3 to 6 with retry, full credit and no parity (P = 0),
           every a1 beat taken on the RDI two lclk later, no further Ack or Nak and no stop of the
           datapath while a start is timed, and no stop inside a new flit (the PHY leaves Active
           only after the stall handshake of section 4.5 of the interface specification). The
           Format 2 tasks run Format 2 through the formatter and the packer, with the packer's
           credit and no parity. The formatter's Ack state and the handshake NOP departures are
           free, and so is txp_level in the other tasks. rdi_pl_trdy and rdi_pl_stallreq are
           free, except 1 and 0 while a start is timed
stream     listed below
crc        none in the single, double and lane tasks, whose harness holds no state. The flit tasks
           have reset in the first cycle, a fixed cfg_fmt of 3 to 6, cfg_run at 1 and no dp_start,
           the first a1 beat once the format is registered, and arb_sof_a1 and arb_eof_a1 by the
           beat count. A flit carries either one payload bit at a free position and a fixed header
           (an explicit NEW flit of protocol 01b and stack 0 with retry off) or no payload and a
           free header. Every other input of bkd_txfmt is free
=========  ==========================================================================================

The CRC proof checks the engine (``bkd_crc16_blk``, the two 64-byte terms of a 128-byte message),
the Format 2 lane (``bkd_txfmt_lane``) and the CRC bytes of the 256-byte formats in
``bkd_txfmt``. Each CRC bit of these is the parity of a fixed set of message bits, so all are
linear over GF(2), and two linear functions that agree on every single-bit message agree on every
message. The tasks of the proof are listed below.

=======  ===========================================================================================
Task     Assertions
=======  ===========================================================================================
single   for each of the 1024 single-bit messages, the engine gives the CRC of the bitwise LFSR of
         section 7 of the interface specification, and that CRC has an odd number of ones
double   every pattern of two bit errors gives a CRC other than 0
lane     for each of the 528 single-bit messages in flit bytes 0 to 65, the lane passes bytes 0 to
         65 unchanged and writes the LFSR's CRC of those bytes into bytes 66 and 67
f256,    for each single payload bit of a flit with a fixed header, and for every header with no
f128,    payload, both CRCs of the flit on f1 are the LFSR's CRCs of its two messages as sent
f64      (interface specification, section 5.1), in Formats 3 to 6 at RDI_BYTES 256, 128 and 64
=======  ===========================================================================================

Detection of one- and three-bit errors follows from the single task rather than from a solver
run. By linearity the CRC of an error pattern is the XOR of the CRCs of its bits, and with an odd
number of ones in each, the CRC of one or three flipped bits has an odd number of ones and cannot
be 0. The ones are odd because the polynomial x^16 + x^15 + x^2 + 1 has the factor x + 1. A solver
run over all three-bit patterns took about 12 minutes on 8 cores in 32 tasks. Two more direct
forms did not finish within 4 and 5 minutes, because parity trees are hard for SAT solvers: the
engine against the LFSR on a free 64-byte block, and a flit task with a payload bit and a free
header together. The formatter adds the header term apart from the payload terms, so the two
cases of the flit tasks reach every flit by linearity. The flit tasks are bounded to depth 5 at
256 bytes, 6 at 128 and 8 at 64, which reaches the check of the first flit after reset. The
formatter restarts its CRC sums at every first beat, so a later flit differs from the first only
in a header value that the first can carry. The check of the CRC in the receivers
(``bkd_rxunpack``, ``bkd_rxunpack_f2``) is not proved. It is checked in simulation by the
testbench's reference model and the CRC error tests.

The throttle proof counts a flit position at the first beat of each 256-byte flit and at each
Format 2 lane, so two lanes of one beat are consecutive positions, and REPLAY lanes count like NEW
ones. It keeps the last stack across pauses and forgets it when cfg_run falls, as section 13.1 of
the interface specification states. The prove tasks close by k-induction at depth 4, so the rule
holds at every depth of run for these builds, where it was bounded at depth 40 before. The rule alone is not
inductive, because it does not fix the arbiter's own memory of the last position, so the harness
asserts the invariants below and the induction proves them together with the rule.

=================  ==========================================================================
Invariant          Assertion
=================  ==========================================================================
ai_last            while cfg_run is 1, the arbiter's last-position register (arb_last_vld and
                   arb_last_stack, or lane_last_vld_q and lane_last_stack_q in Format 2) equals
                   the last position seen on a1, the beat on a1 included
ai_format          the format flops of bkd_arb decode cfg_fmt while the datapath runs
ai_lane_path       in Format 2 the flit path is idle (arb_busy is 0)
ai_lane_order      in Format 2 the lanes of an a1 beat run from lane 0 without a hole
=================  ==========================================================================

The simulation checker ``bkd_prop_throttle`` asserts the same four in Formats 2 to 6
(a_prop_throttle_last, a_prop_throttle_format, a_prop_throttle_lane_path and
a_prop_throttle_lane_order), reading the arbiter's registers through the instance it is bound into.
With the throttle of stack 1 removed in a copy of bkd_arb and bkd_arb_lanes, w256_flit and w128_f2
fail in the base case. The throttle proof alone took 34 s of processor time in its 10 tasks
(``make formal PROOFS=throttle JOBS=1``), the longest 6 s, and 55 s of wall time at a load average
of about 40. The replay proof does not close by induction at the ports, because the retry buffer's
state is not visible there.

The replay proof starts the count in the cycle in which an Ack or Nak on rxs_ack_* raises
rtx_replay. In Formats 3 to 6 it stops the count at the first beat of a REPLAY flit on a1. A replay
that ends with rtx_empty at 1 had nothing to send (the handshake ended on the newest number) and
ends the count. The bound is the figure at the arbiter stage of the interface specification,
section 12.9, with F = 256/RDI_BYTES, plus F for a throttled stack.

The Format 2 tasks (f64, f128 and f256, and tf64 and tf128 with throttled stacks) follow the
replay to the RDI output register. The restart beat places its lane k in block k of a new beat,
and k is 1 when a throttle NOP comes first. When that beat enters the packer, the harness takes
the residue count, the closing entry and k as the number of entries ahead of the replayed flit's
first block, and subtracts the entries that each load takes. The count stops at the load that
takes that block. The bound is the Format 2 figure of section 12.9 less the 4 lclk up to the
Ack/Nak register, which gives 21 lclk at 64 bytes, 16 at 128 and 14 at 256, plus F with a
throttled stack. The earliest start is at step 5, and a start is followed over its whole bound
when it comes by step 12 (depth 33 at 64 bytes and 28 at 128) or step 10 (depth 24 at 256).

At 64 bytes and depth 30 the longest start without a throttled stack is 19 lclk, 2 below the
bound: f64 fails at step 27 with the bound cut to 18 lclk and passes with it cut to 19. At depth
36, which took 242 s of processor time, f64 passes with the full bound and with the bound cut to
20. With a throttled stack and no throttle term in the bound, tf64 fails at step 31. In its trace
a Nak arrives while the packer still owes the fill of a PDS. The arbiter closes the stream with
another PDS while the replay is read, and the packer withholds credit for 8 lclk while the fill
leaves. The throttle NOP then takes a beat of its own and reopens the stream, so the restart owes
a second fill, and the first replayed block is not loaded 21 lclk after the Ack/Nak register.
With the bound raised by 2 lclk tf64 passes. The throttle term of F lclk in section 12.9 covers
these starts, and the interface specification states that it applies in Format 2.

On the release RTL the proof failed at 128 bytes. In the trace of f128 the PHY raised
rdi_pl_stallreq in every other cycle and dropped it again, so a1 alternated between a beat of a
NEW flit and a PDS beat, and every short stream left a closing entry that owed up to 6 blocks of
fill for 3 residue entries. The credit counted entries only, and the first replayed block was
loaded 17 lclk after the Ack/Nak register against the bound of 16. The packer now counts the fill
owed by closed streams, less the fill of one closing entry, against its credit, and the arbiter
closes a dry stream with a PDS that needs no credit and holds back its idle PDS while a replay is
pending (architecture, section 4.3). While that fill holds credit back, the credit is a whole
beat or nothing, because a part beat on a part credit left the RDI idle one lclk inside a stream in
rf2_020_w256_m1_d32_s2. txpack_nak_sparse_w128, which reproduces the event order of the trace in
simulation, rf2_020_w256_m1_d32_s2 and rs_f2_gap_1_w128_m1_d192_s1 pass on this RTL, and the packer
checker's a_f2_no_idle_in_stream finds no idle RDI beat inside a stream in the Format 2 top-level
tests. f64, tf64, f128, tf128 and f256 pass on it. On the form before the whole-beat credit and a
machine with a load average of 30 to 60, f128 took 1,321 s of wall time and 825 s of processor
time, and tf128 1,705 s and 1,198 s. On the release form tf128 took 3,552 s of wall time and
1,388 s of processor time on a machine loaded by other runs, and in a ``.ci/run`` from a clean
clone on the first form 1,597 s and 1,163 s, so the replay tasks have a limit of 3,600 s in
``formal/run.sh``.

The proof leaves out parity, RDI back-pressure and stalls while a start is timed, throttled
stacks at 256 bytes, and every start after step 12.

The longest start was searched with the cover tasks of ``formal/replay/bkd_replay_longest.sby``
(``sby -f formal/replay/bkd_replay_longest.sby l128``, and l64, l256, tl64, tl128 and tl256), whose
harness covers each start length from 5 lclk to one past the bound with a throttled stack. On the
RTL before the credit change, within the steps searched (0 to 14, 0 to 27 and 0 to 14), the longest
starts without a throttled stack were 9, 16 and 7 lclk at 64, 128 and 256 bytes against bounds of
21, 16 and 14. The search has not been run on the current RTL, and the throttled tasks have not
been run at all.

The simulation version adds the parity term and skips the cycles after a held beat or a stall
request. In Format 2 it counts from the replay decision to the load that takes the replayed flit's
first block, found as in the proof, and a second assertion (a_prop_replay_block_f2) checks that this
load carries the block that the formatter sent with the restart.

The stream proof keeps the retry logic real and abstracts the rest of the link as listed below.

- Both stacks always hold two whole flits. Byte 2 of block 0 of every flit carries the stack and a
  4-bit flit count, and every other payload bit is 0. Above the tag the payload is also tied to 0
  between the arbiter, the retry buffer and the formatter. The retry buffer holds at most 4
  flits, so the 4-bit count cannot alias.
- The packer, the PHY and the unpacker are one register per 256-byte flit. Each flit arrives
  intact, marked CRC-bad or lost, by a free choice per flit. A lost flit reaches bkd_rxseq as the
  unpacker shows a flit with a zeroed header, with no lane and a resync pulse. A flit that
  vanished without any trace would make the next implicit number unreadable to any receiver, and
  the fixed beat grid of the 256-byte formats does not allow it.
- The datapath stops only after the stall handshake, so credit has been withheld for two lclk and
  nothing is on a1 or f1 when it stops. The flits already on the link are then dropped.
- The receiving side returns its Ack or Nak state (NAK_SCHEDULED, G) in a header at any cycle it
  chooses. The header reaches the transmitter one lclk later or is lost.
- The credit, the receive FIFO room, lsm_tx_en, the local receiver's Ack state and the times
  at which the datapath stops and restarts are free. Both LSMs keep their flits, and no RDI Reset follows
  the first Active entry, because flits lost in a reset are lost by the specification.
- RETRY_DEPTH = 4, RDI_BYTES = 256 and Formats 4 to 6, with FLIT_TIME = 1. The replay timer needs
  375 flit times and the sequence numbers 255 flits, so neither a timeout replay nor a wrap is
  reached within the depth.

The depth of 4 in the stream property is RETRY_DEPTH, the number of flits that the retry buffer
holds, so at most four flits are sent and not yet acknowledged. The bound of the proof is counted
in lclk, and depth 19 checks steps 0 to 18. The cover point cp_full_replay reaches, at step 17, a
replay that starts with four flits sent and none delivered and ends with all four delivered from
the replay, so every such trace that completes within the bound is checked. cp_nak_in_replay
reaches, at step 13, a Nak that restarts a replay while the replay still offers flits (in the
trace found, the second of three replayed flits was corrupted), and cp_nak_in_replay_delivered
the delivery of every flit sent after it at step 16. cp_replay_pair reaches, at step 13, a second
replay decided after the first has ended with no NEW flit between them, and
cp_replay_pair_delivered the delivery of every flit after it at step 18. In that trace a single
flit is replayed twice. Each further step costs about twice the one before, and depth 20 took about
450 s of processor time against about 200 s for depth 19 on a quiet machine. The stream proof alone
(``make formal PROOFS=stream JOBS=3``) took 914 s of processor time, 459 s in the prove task, 221 s
in the lemma task and 234 s in the cover task, and 666 s of wall time at a load average of about
40 to 60. A delivered flit must carry its stack and the next count of that stack. The
stream proof runs on Yices, which decides it several times faster than Bitwuzla. It leaves out
Formats 2 and 3, the 64- and 128-byte builds, timeout replays, sequence wrap and every trace
longer than 19 lclk.

The stream rule was not closed by induction. The harness holds the invariants that were written
for it, and the lemma task checks them and the rule to depth 13, because they make the bounded
check several times slower (13 steps took about 4 minutes, 15 steps 17 minutes). They are listed
below.

==============  ===============================================================================
Invariant       Assertion
==============  ===============================================================================
ai_next         T follows the next number, A is normalized, and no flit is half written
ai_unacked      the unacknowledged count is the distance from A to T, at most RETRY_DEPTH, and
                registered room means at most two held
ai_wr_pos       the write position is the oldest position plus four per held flit
ai_expect       E lies between A+1 and the next number, and G is E less one
ai_return       an Ack or Nak on its way back, or held for the handshake, names no number past G
ai_sent         per stack, sent less delivered (counting a write in this cycle) equals the held
                flits of that stack at or past E, plus a NEW flit on a1
ai_held         each held flit's bank tag is its stack and the count that its place in the stream
                gives, and its side memory entry names protocol 01b
ai_write        a write to the receive FIFO carries the flit numbered G, of the stack it names
ai_fly          every payload flit on a1, in the replay queue, on f1 and on the link carries
                protocol 01b and a number at most RETRY_DEPTH (plus its stage) behind the next,
                with the held tag of that number while it is held
ai_f1_number,   an explicit header carries the flit's own number, an implicit one follows the
ai_link_number  payload flit ahead of it on the link
ai_prev_number  the formatter's last number is that of the newest payload flit in flight or past
ai_known        while the receiver knows its last number, it is that of the last payload flit
                from the link
ai_read,        the replay read number and position agree, the queue pointers and count agree,
ai_fifo,        the queued flits run in order up to the read number, and every entry is a whole
ai_order        flit
ai_room,        a NEW flit on a1 was started with room, no replay is active at the same time,
ai_replay_only  and every flit is one beat (ai_beat, ai_positions)
==============  ===============================================================================

Two attempts were made. The first added the invariants one by one against the counterexamples of
the induction step at depths 4 and 6 with Yices. Each counterexample began in a state that no run
reaches from reset: a window whose top did not follow the next number, flits on a1 or the link
whose header stack or protocol disagreed with the tag, a formatter whose last number was not that
of the last flit sent, a replay queue pointer of 3, a replay read beat count of 1 in a one-beat
flit, or a replayed flit whose number had fallen out of the window after new flits followed it.
After the last of these the induction step at depth 6 had not finished after 13 minutes. The
second attempt added ai_return, after a counterexample at depth 3 in which an Ack on the return
path named a number that the receiver had not yet accepted, and narrowed the spans of the flits in
flight. At depth 4 the step was then still undecided after 10 minutes. The state not yet covered by any
invariant is the sequence-number handshake (bkd_retx_hs), the stored Nak, the replay and retrain
counts, the receiver's Nak and Ack-pending flags and the arbiter's handshake and Ack-hold state.
A run of abc pdr on the model without invariants reached frame 10 in 45 minutes without a result.

The simulation version of the stream rule (``a_prop_stream``) works on the FDI ports of both
adapters in Formats 3 to 6. It assembles each sent flit from the transfers taken (at 512 bytes a
transfer gives one flit per slot whose first lane is set, and a run stops at time 0 if the parts
do not tile a flit), keeps a part flit
across every state change and drops it only at an adapter reset or when the format returns to 0
(RDI Reset). Each delivered flit must equal the oldest sent flit of its stack that has not been
delivered. A flit may be skipped only when it was pending at a reset of either adapter, at the entry
of the receiving stack to Reset, LinkReset, LinkError or Disabled, or at the entry of the sending
stack to Reset, or when it was sent while the receiving stack was in LinkReset, LinkError or
Disabled, and a delivered flit may skip a lost one in the lclk before the receiving adapter
requests LinkError, where at 512 bytes the second flit of a beat whose first failed its CRC with
retry off is delivered. A part of a delivered flit is dropped on the same entries of the receiving
stack. The
receiving stack keeps and delivers its flits in Reset from the cycle in which it sends LM Rsp Active
(interface specification, section 10.3), so the time in Reset alone neither drops transfers nor
allows a loss. A transfer removed in that window of tb_bringup_sbskew200_w64 makes the rule fire.

Every proved property also runs in simulation as a concurrent assertion in
``dv/checkers/bkd_prop_*.sv``. ``bkd_prop_bind.sv`` binds the versions in the top-level testbench,
so every top-level test runs them, and ``bkd_prop_front_bind.sv`` binds the throttle and CRC
versions in the front testbench, whose Format 2 tests run throttled stacks. The versions are
listed below.

=========  ===================================  ============  ==================================================
Proof      Simulation property                  Bound to      Difference from the proof
=========  ===================================  ============  ==================================================
lsm        a_prop_lsm_active, a_prop_lsm_tx_en  bkd_lsm       none
throttle   a_prop_throttle                      bkd_arb       none, in every format and build
replay     a_prop_replay_start,                 bkd_adapter   counts from the replay decision, adds the parity
           a_prop_replay_start_f2,                            term and skips cycles after a held beat or a
           a_prop_replay_restart_f2,                          stall request. In Format 2 also checks that the
           a_prop_replay_block_f2                             restart reaches the packer and that the load
                                                              found carries the replayed flit's first block
stream     a_prop_stream                        bkd_tb_top    works on the FDI ports of both adapters
crc        a_prop_crc_engine,                   bkd_txfmt     compares the engine with the LFSR on the f1 data
           a_prop_crc_detect,                                 of every beat, checks one pattern of one to three
           a_prop_crc_lane                                    bits in each lclk and every Format 2 lane on f1
=========  ===================================  ============  ==================================================

With the versions bound, the CRC unit tests, the 11 front tests and the top-level tests
tb_saturated_dual, tb_crc_errors_dual, tb_crc_errors_w64_dual, f2_crc_errors_dual and
f2_crc_errors_w64_d32_single pass. The CRC version fired on a copy of the CRC table with one bit
flipped, and the throttle version and the w64_f2 proof task both fired on a copy of
``bkd_arb_lanes.v`` without the Format 2 throttle gap, as did the f256 proof task on copies of
``bkd_txfmt.v`` with the header term or a lane term taken from the wrong half of the table.
Earlier runs of the lsm, replay and stream versions held in 17 top-level tests (among them
tb_saturated_dual, tb_crc_errors_dual, r6_replay_limit_recovers, the mux_half_replay tests and the
LinkReset and reset tests), and each fired when its rule was broken in a copy. The crc_property
unit test also runs the detection assertion of the CRC harness on 50,000 random patterns.

The Format 2 replay versions run in every top-level Format 2 test that has an RTL side, which
leaves out only the f2_self tests with the partner model on both sides. A copy that prints each
timed replay ran all 68 Format 2 tests. It timed 1,152 replays in 28 of them, and every one met the
bound. The longest starts seen, counted from the Ack/Nak register to the load of the RDI output
register, are listed below.

=========  ======  ========  =======  ================================  ============
RDI bytes  Parity  Throttle  Longest  Test                              Bound (lclk)
=========  ======  ========  =======  ================================  ============
64         off     on        14       f2_mux_half_replay_w64_dual       25
64         off     off       11       f2_crc_errors_w64_d32_single      21
128        off     off       13       f2_crc_errors_w128_m4_d192_dual   16
128        N = 2   off       13       f2_crc_errors_par_w128_m4_dual    17
256        off     off       7        f2_crc_errors_dual and 2 others   14
=========  ======  ========  =======  ================================  ============

No test reaches its bound, so a copy with the bound one lclk short still passed in the three tests
with the longest starts. A copy with the 128-byte bound cut to 12 lclk, one below the longest
start seen, made a_prop_replay_start_f2 fire in f2_crc_errors_w128_m4_d192_dual.

The harnesses that read whole units read the RTL with every function made automatic, because
read_slang keeps the variables of a static function as module storage and then reports multiple
drivers where the function is called in a loop (``bkd_arb_lanes.v``). The RTL functions keep no
value from one call to the next, so the logic is the same.

9.2 Coverage
------------

``make coverage`` runs ``scripts/coverage.py``. The script builds the top-level testbench in
Verilator with line, branch and user coverage once for each build of the choice in
``dv/cov/selection.txt`` (section 9.2.5), runs the chosen tests of each build with their seeds,
their plusargs and +SEED set to the seed, and merges the counts of all runs with
``verilator_coverage`` into ``$(BUILD)/coverage/merged.dat``. Only points in ``rtl/`` count toward
the line and branch figures. ``dv/cov/bkd_cov.vlt`` turns coverage off in the models and the
testbench, and the points of the bound checkers are read for their cover properties alone. A line
counts as covered when a block that holds it has run, and a branch when its arm has run. The
points of one source line are merged over instances and builds. The report,
``$(BUILD)/coverage/report.txt``, gives lines and branches per file, per unit and in total, and
then the cover properties that were not hit.

Each build is verilated on one core with Verilator's gate optimization off, which took 395 of the
440 s of verilation and leaves the same coverage points, and is compiled without C++
optimization. The testbench top with its tests becomes one function of over 30 MB of C++, which
gcc compiles on one core in about 3.5 minutes and in about 5 GB, so a build costs about 5 CPU
minutes. The builds and the runs share the JOBS cores. The compile of a build takes two of them,
and at most three builds compile at a time.

9.2.1 Builds and tests
~~~~~~~~~~~~~~~~~~~~~~

The builds are listed below with the number of tests that ran in each in the run of
section 9.2.4. Together they take every value of STACKS, RDI_BYTES and MODULES, retry buffers of
short and of tall macro tiles, and the short millisecond timers, and they include the two shipped
builds.

======  ======  =========  =======  ===========  ========  =====
Build   STACKS  RDI_BYTES  MODULES  RETRY_DEPTH  LCLK_KHZ  Tests
======  ======  =========  =======  ===========  ========  =====
dual    2       256        1        128          360000    130
single  1       256        1        128          360000    10
w64     2       64         1        128          360000    41
w128    2       128        1        128          360000    15
quad    2       256        4        128          360000    9
w64_m2  2       64         2        128          360000    4
timers  2       256        1        128          50        15
d32     2       256        1        32           360000    1
======  ======  =========  =======  ===========  ========  =====

A top-level test of ``dv/tests.list`` runs when its parameters equal those of one build, it is not
marked known and it sends at most 10,000 flits a stack. The rule is written in
``scripts/coverage.py``. The top-level tests left
out of that run are listed below with the reason for each.

============================  =====  ==============================================================
Left out                      Tests  Reason
============================  =====  ==============================================================
other parameter sets          193    each further build costs about 5 CPU minutes, and the builds
                                     above already hold every value that selects RTL
longer than 10,000 flits      4      tb_goodput_f3, tb_goodput_f6, mux_goodput_f3 and
                                     mux_goodput_f6 take over 3 CPU minutes each in Verilator
marked known                  2      a failing run ends before Verilator writes its counts
============================  =====  ==============================================================

``make coverage`` also builds the retx unit testbench at RDI_BYTES = 256 and RETRY_DEPTH = 32 and
runs its 16 tests, because they reach points that no top-level test reaches: the Ack or Nak held
until the transmit side runs (``bkd_retx_ctl.v``, lines 258 to 261) and the read branch of the
64-entry RAM model. The unit builds compile after the top-level builds. The gain and cost of the
unit testbenches were measured against the counts of the run of section 9.2.4, as listed below.
The build CPU time covers verilation and compile.

====================  ======  =====  ===========  ==============  =====================================
Unit testbench        Builds  Tests  Build CPU s  Gain            Outcome
====================  ======  =====  ===========  ==============  =====================================
retx, 256 bytes,      1       16     44           4 lines,        all pass, built by make coverage
32 flits                                          1 branch
retx, all five        5       102    about 200    the same        the other four builds add no point
parameter sets
rxunpack, 64, 128     3       21     about 100    2 branches      all 21 fail in Verilator 5.052 and
and 256 bytes                                     with the        pass in the simulator, not run
                                                  workaround
====================  ======  =====  ===========  ==============  =====================================

In a run on an earlier RTL the retx build raised the totals from 98.4% to 98.7% of lines and from
98.0% to 98.1% of branches. The 16 unit tests take about 1 CPU second in all.

The rxunpack unit testbench dropped the head of its byte queues with slices such as
``pending[64:$]``. Verilator 5.052 returns one element for such a slice when the queue holds
exactly 64 entries, where the standard gives an empty queue (Verilator issue 7355), so every
later flit was shifted by one byte. In a copy with the two slices replaced by ``pop_front`` calls
all 21 tests passed in Verilator, and the 64-byte build alone reached the two branches of
``bkd_rxunpack_f2.v`` that no top-level test reaches. The testbench now pops, and its tests pass
in the simulator, but the rxunpack unit build is not yet part of ``make coverage``. The txpack
unit testbench was built once at 64 bytes with the same options, and none of its ten tests
reached c_stall_mid_flit or c_rescue. The other unit testbenches were not measured.

The tests below were added in the coverage block of ``dv/tests.list`` for points that the other
tests did not reach. Their expected values come from the interface specification.

==========================  ======  ==================================================================
Test                        Build   Intent
==========================  ======  ==================================================================
cov_counter_limit_dual      dual    CNT_CRC and CNT_REPLAY forced to FFFF_FFFCh for one cycle, then
                                    one flit in 20 corrupted: both read FFFF_FFFFh (interface
                                    specification, section 16.9),
                                    then 0 after a write of any value
cov_refused_access_dual     dual    unmapped read and write and writes of CAP0 and STATUS answered
                                    with PSLVERR, read data 0, CAP0 and CTRL unchanged (interface
                                    specification, section 16.1)
cov_stack_linkreset_stall   timers  the stack LinkReset test with short timers, which reaches the LM
                                    Rsp stall message
==========================  ======  ==================================================================

9.2.2 Differences between Verilator and the simulator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Verilator and the simulator draw different random streams from the same seed, so one test line
runs different data, gaps and bit errors in each. Two tests that once passed in the simulator and
failed in Verilator were traced to this. Both failed in the simulator too under other seeds, and
both now pass in both simulators and run in the coverage build.

==============================  ================================================================
Test                            Cause of the failure in Verilator
==============================  ================================================================
dr10_handshake_spacing_f2_par   RTL fault. a_f2_pds_in_lanes of bkd_rxunpack_chk fired at
                                lclk 2619, when a PHY Retrain stopped the datapath while a
                                Format 2 group with a PDS candidate moved from u2 to u3, and the
                                PDS flags marked lanes of a group that was not presented. Before
                                the correction of the flags (architecture, section 4.9) the
                                same assertion fired in the simulator with 12 of 30 seeds.
dr8_stack_linkreset             Test window. The test gave stack 0 of side A 400 lclk to move
                                after stack 1 reached LinkReset. When the first flit of a replay
                                is lost again, the Nak for it repeats the stored number and
                                only the replay timer sends the flit again (interface
                                specification, sections 12.4 and 12.5), so a full retry buffer
                                can hold stack 0 for 375 flit times and a replay. The test now
                                waits for 16 stack 0 flits for up to two such timer replays of
                                a full buffer. Seed 9 failed the old window in the simulator.
==============================  ================================================================

Two later tests, pg_l1_nak_f2_w128_dual and txcrc_false_lock_w128_dual, place their event by the
testbench's random draws and fail when they did not reach it. In Verilator the first ended with
"side A sends no Nak NOPs, so the state under test was not reached" and the second with "no
window after the false lock failed its CRC", with both streams exact and no assertion fired.
They carry the tag simonly in ``dv/tests.list``, and ``make coverage`` leaves them out with that
reason. Both run and pass in ``make test``, and pg_l1_nak_f6_w128_dual and txcrc_false_lock_dual
run in coverage.

Verilator keeps the earlier of two nonblocking writes to one variable made in one time step by a
task that waits on a clock, where the standard applies the later one (Verilator issue 8346). The
APB master of ``dv/tb/bkd_tb_apb.sv`` therefore drives PSEL from counts of started and ended
accesses, so that back-to-back accesses write each variable once per time step. Before that
change eleven register and parity tests read 0 from the second register of a loop in Verilator,
and all eleven pass in it now.

9.2.3 Pass criteria and exclusions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The target fails when a build fails, when a chosen test fails, times out or writes no counts, when
a line of the data cannot be parsed, when an RTL unit of ``rtl/bkd_adapter.f`` has no points,
when lines or branches stay under 90%, when a cover property of ``dv/cov/plan_points.txt`` is
missing from the builds or not hit, when an exclusion matches nothing or an excluded cover
property is hit, when a line of ``dv/cov/selection.txt`` names a build or test that is no longer
a coverage build or test of that build, and when only part of the chosen builds or tests ran.
The plan points are the cover properties of section 6 and those of the proof checkers. The other
cover properties of the checkers are reported and do not fail the target.

Exclusions are kept in ``dv/cov/exclusions.txt``, one a line with its reason, as a range of RTL
lines (``FILE:FIRST-LAST``) or as a cover property (``cover CHECKER.PROPERTY``). No RTL line is
excluded. The one excluded cover property is listed below.

======================  ==========================================================================
Cover property          Reason
======================  ==========================================================================
bkd_txpack_chk.         the arbiter sends the remaining beats of a started flit back to back
c_rescue                without credit (architecture, section 4.3), so the packer never owes
                        credit to a stopped flit
======================  ==========================================================================

9.2.4 Results
~~~~~~~~~~~~~

The figures below were measured by ``make coverage`` in the run of ``.ci/run`` from a clean clone
of commit 174de69 (section 8.2). The 65 tests of ``dv/cov/selection.txt`` ran in the six builds
listed there, five top-level builds and the retx unit build, and all passed.

=========  =====  ======  ========  =========
Unit       Lines  Line %  Branches  Branch %
=========  =====  ======  ========  =========
arb        244    86.5    212       91.5
common     15     100.0   10        100.0
csr        101    100.0   56        96.4
fdi        127    92.1    74        91.9
include    19     100.0   6         100.0
lsm        171    100.0   138       94.9
parity     38     89.5    38        97.4
pex        119    100.0   70        98.6
retx       261    98.1    206       97.1
rxseq      202    94.6    106       96.2
rxunpack   195    100.0   144       97.9
top        0      none    8         87.5
txfmt      138    95.7    94        100.0
txpack     139    100.0   192       96.9
all        1769   96.1    1354      95.9
=========  =====  ======  ========  =========

Both totals are above the 90% target. By unit, the lines of arb and parity and the eight branches
of the top level are below it in this selection, which has no build at 512 bytes. Of the 131
cover properties in the builds, 113 were hit, among them every plan point but the excluded
c_rescue. The 17 others not hit are not plan points. The selection was made before the changes
of this release. bkd_rxseq now counts 202 lines against 185 in the run before, and its line share
fell from 100% to 94.6%. Which of its lines are not hit was not examined.

The run took 785 s of wall time and 2,921 CPU seconds in builds and runs, beside ``make
formal``.

9.2.5 Choice of builds and tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each build costs about 5 CPU minutes before its first test runs, and a test that reaches only
points that other tests also reach adds nothing to the totals. ``make coverage`` therefore runs
only the builds and tests named in ``dv/cov/selection.txt``, which is chosen by measurement.

``make coverage-all`` runs every test of section 9.2.1 in every build and keeps the counts of each
test in ``$(BUILD)/coverage-all/run/TEST/coverage.dat``, with the processor time of each build and
test in ``times.txt``. It fails as ``make coverage`` does. ``make coverage-select`` then runs
``scripts/cov_select.py``, which reads the counts of each test with the exclusions of section
9.2.3 applied, and takes as points every RTL line, RTL branch and checker cover property that
the full run reached. It chooses tests by a greedy set cover, each step taking the test with the
most points still wanted per processor second, where the first test of a build also pays for
the build. It stops once every plan cover point is hit and lines and branches each reach 94%, a
margin over the 90% goal (``--every-point`` keeps every point of the full run instead). Directed
lines are chosen first. Lines tagged random are then added only for the
points that no directed line reaches, because their draws change with their seeds. Of the
coverage tests, rs_l1_nak_w256_s2 and rf2_020_w256_m1_d32_s2 carry that tag. Further tests of
the chosen builds are then added until each point is reached by two chosen tests wherever those
builds reach it in two or more, so that a changed draw in one test does not lose it. This margin
adds tests but no build. The script writes the choice with the processor time of each build and test and the list of points that only
random lines reach. The first line of the file says that it is generated.

The choice holds for the tests and RTL it was made on. A test added to ``dv/tests.list`` is not
run by ``make coverage`` until the choice is made again, and a change of the RTL or of a test's
stimulus can move points to tests outside the choice. The totals can then fall without any test
failing, so the choice must be made again after such changes. A test named in
the choice that is removed or moved to another build fails the target. Where
``dv/cov/selection.txt`` is missing, ``make coverage`` runs every test of section 9.2.1.

The choice in the repository was made on the current RTL from the per-test counts of seven
builds of a clean-clone CI run and of the 128-byte and depth-32 builds, whose compiles had been
killed in that run and were repeated. It holds 65 tests in six builds (dual, w64, w128, w64_m2,
timers and the retx unit build), which reach 1,679 of 1,724 lines and 1,279 of 1,322 branches in
the full run's counts, with 5,624 of 12,288 processor seconds. The totals of ``make coverage`` on
this choice have not been measured yet.

10. Error cases and registers
=============================

Each error event of the interface specification (section 15) sets its bit in UE_STATUS or
CE_STATUS, is captured by the first-error log of its class with the flit header where section 16.7
gives one, and raises irq unless its mask bit is 1. The tests of this section check these outcomes
at the top level. Expected register values come from the tables of the specification, and every
count comes from the wire monitors and the reference model.

The error tests share one check. It reads the status bit and the other bits of the class,
IRQ_STATUS, and irq as the status and mask registers imply. It then flips the event's mask bit,
checks that irq follows in the next cycle, restores the mask and reads the log last. With
``+MASKED`` a UE test sets the event's mask bit before the event, and with ``+UNMASKED`` a CE test
clears it. A masked event must not raise irq at any time. Every test of the group also fails on an
APB access phase with PREADY at 0 from the third edge after lrst_n rises, because the registers add
no wait states.

10.1 Error events
-----------------

The error events are mapped to their tests in the table below. The unmasked and masked columns name
the tests in which the event occurs with its mask bit at 0 and at 1.

===============  ======  ==================================  =================================
Event            Header  Unmasked                            Masked
===============  ======  ==================================  =================================
UE PEX_TIMEOUT   no      lk_pex_edge_after,                  lk_pex_edge_after_masked
                         c_error_log_pex_expire
UE LSM_TIMEOUT   no      lk_lsm_edge_after,                  lk_lsm_edge_after_masked
                         lk_parity_timer_after
UE NO_FORMAT     no      lk_err_no_format_dual               lk_err_no_format_masked_dual
UE CRC           yes     lk_err_crc_noretry_dual             lk_err_crc_noretry_masked_dual
UE OVERFLOW      yes     lk_err_overflow_dual                lk_err_overflow_masked_dual
UE RETRAIN_LIM   no      lk_escalation_zero,                 lk_escalation_zero_masked
                         r6_replay_limit_linkerror
UE TX_HDR        yes     lk_err_tx_hdr_dual,                 lk_err_tx_hdr_masked_dual
                         lk_err_tx_hdr_w64_single
UE REALIGN       yes     lk_err_realign_dual,                lk_err_realign_masked_dual
                         lk_err_realign_fill_dual
CE CRC           yes     lk_err_crc_unmasked_dual            lk_err_crc_dual
CE REPLAY        no      lk_err_crc_unmasked_dual            lk_err_crc_dual
CE OVERFLOW      yes     lk_err_overflow_unmasked_dual       lk_err_overflow_retry_dual
CE PARITY        no      lk_reg_race_events_dual             lk_parity_modules_m1, _m4_n4,
                                                             _w64_m4_n4
CE PARITY_NAK    no      lk_parity_nak_m4 (side A)           lk_parity_nak_m4 (side B)
CE SB_UNEXP      no      sb_unexpected_lm                    sb_unexpected_lm
===============  ======  ==================================  =================================

Each UE test also checks the action of section 15. Every UE event but TX_HDR takes the link to
LinkError and the link comes back, TX_HDR pulses fdi_pl_error once and keeps the link up, and no CE
event causes a LinkError. The logged header is compared whole with the header that the sender put
on the wire (CRC, TX_HDR) or that the receiver took (REALIGN, with the PDS header C010h for a bad
fill). For OVERFLOW the log must hold a stack 0 payload header. With retry off every such header is
{10h, B0} with B0[5:0] at 0, so only the protocol identifier is left open. With retry on the
sequence number of the refused flit is not predicted, and only the stack and the command are
checked.

10.2 Registers
--------------

The register checks are mapped to their tests in the table below.

=================================================  ===================================================
Check                                              Tests
=================================================  ===================================================
reset value of every register over APB, and        lk_reg_reset_dual, lk_reg_reset_w64_m4_d32_single,
bkd_regs.vh against the map, RETRY_CTRL.FLIT_TIME  lk_reg_reset_w128_m2_d192_dual, lk_reg_reset_wide,
at 512/RDI_BYTES half-lclk (8, 4, 2 and 1)         lk_reg_reset_w512_m4_d32_single
sw/bkd_regs.h and bkd_regs.vh against the          bkd_regs_header
offsets, reset values, fields and codes
every register at its reset value from the first   lk_reg_reset_mid_dual
access phase after a reset in traffic, having
held other values
RO registers refuse writes with PSLVERR, also      lk_reg_access_dual, lk_reg_access_m4_single,
while the logs hold events                         lk_reg_reset_mid_dual
unmapped offsets, PADDR[1:0], PPROT                lk_reg_access_dual, lk_reg_access_m4_single
PSTRB on RW, W1C, WC and W1S, reserved bits        lk_reg_access_dual, lk_reg_access_m4_single,
                                                   lk_reg_reset_mid_dual
W1C clears the bit and releases the log            lk_reg_races_dual, lk_err_crc_dual,
                                                   lk_parity_modules_m1
PAR_N and FLIT_TIME keep their values on illegal   lk_reg_access_dual, lk_reg_access_m4_single
writes, FLIT_TIME five bits wide
PREADY 0 in reset, access completed in the first   bkd_tb_top (a_apb_ready_in_reset),
cycle out of reset, no wait state                  lk_reset_first_dual, every test of the group
CNT_REPLAY, CNT_NAK_TX, CNT_NAK_RX and CNT_CRC     lk_counters_dual, lk_counters_w64_single
equal to the wire counts, errors in both
directions
CNT_PARITY and CNT_PAR_MODm exact per module       lk_parity_modules_m1, _m4_n4, _w64_m4_n4
counters stop at FFFF_FFFFh, CNT_PARITY also when  lk_cnt_saturate_m4 (CNT_NAK_TX, CNT_NAK_RX,
one beat adds 4                                    CNT_PARITY), cov_counter_limit_dual (CNT_CRC,
                                                   CNT_REPLAY)
=================================================  ===================================================

In lk_counters_* the counters are cleared with the link idle and read once it is quiet again.
CNT_CRC is compared with the CRC-bad flits that the partner's wire monitor saw arrive, CNT_NAK_TX
with the Nak headers sent, CNT_NAK_RX with the CRC-good Nak headers received and CNT_REPLAY with the
replays that the transmit checker found on the wire. A lost NOP leaves a Nak scheduled on an idle
link, so the run ends with a few clean flits each way and fails if Nak headers still flow. The
256-byte run counts 62 replays, 1,727 Nak headers sent, 1,647 received and 217 CRC errors on each
side, all equal to the reference.

No traffic takes a 32-bit counter to its limit, so lk_cnt_saturate_m4 forces the counter's register
to a value near FFFF_FFFFh for one cycle and releases it, and reads the value back before it counts
on. CNT_PARITY starts 3 below the limit and one beat then carries a mismatch on all four modules,
so a counter that wrapped would read 0000_0000h. The preload names the counter registers inside
bkd_csr, so the test runs only with the RTL on both sides.

10.3 Concurrent requests
------------------------

The rows of section 17 of the interface specification are mapped to their tests in the table below.
The last column says whether the test places both requests on one edge and checks that it did
(window check), or whether the requests only meet in the course of the run.

==================================================  ===================================  ==========
Requests in one cycle                               Tests                                One edge
==================================================  ===================================  ==========
W1C of a status bit and a new event of that bit     lk_reg_races_dual                    yes
W1C of the logged bit and a new event of any bit    lk_reg_races_dual,                   yes
                                                    lk_reg_race_events_dual
two or more events of one class                     lk_reg_race_events_dual              yes
a UE event and a CE event                           lk_race_ue_ce_dual                   yes
counter read and increment                          lk_reg_races_dual (CNT_PARITY)       yes
counter clear and increment                         lk_reg_races_dual (CNT_PARITY)       yes
write to CTRL and the exchange sampling it          lk_race_ctrl_before, _at, _after     yes
SW_RETRAIN and a retry Retrain request              lk_sw_retrain_race_dual              yes
SW_RETRAIN while the RDI is not Active              lk_sw_retrain_idle_dual              yes
parity Req timer expiry and its Ack or Nak          lk_parity_timer_at                   yes
LM Rsp stall and handshake timer expiry             lk_lsm_edge_at                       yes
RxRun, a received beat and LM Req or Rsp Active     tb_bringup_sbskew* (section 3.1)     no
Ack and Nak decoded together (Format 2 lanes)       rxseq_f2_dual (unit)                 no
Nak and timer reaching 375                          dr3_nak_at_timeout,                  yes
                                                    dr3_nak_at_timeout_probe
AdvCap stall and exchange timer expiry              lk_pex_edge_at, c_pex_stall_edge     yes
Nak during a replay, new number                     retx_nak_restart_* (unit),           unit only
                                                    dr4_nak_replay_retrain
Nak during a replay, stored number                  retx_stored_nak_* (unit)             unit only
Ack during a replay                                 m1_ack_ends_replay                   no
Nak or Ack during the handshake                     m3_handshake_nak_repeat,             no
                                                    r3_handshake_skew
replay decided while a new flit is being sent       retx_nak_* (unit)                    unit only
stall request during a PDS or in mid-flit           c_parity_retrain_midflit,            no
                                                    lk_parity_cut_*
stall request while a replay is pending             dr4_nak_replay_retrain               no
RDI LinkError and LinkReset or Disabled             lk_state_priority_dual               yes
LinkError request and LinkReset or Disabled Req     lk_state_priority_dual,              yes
                                                    s_linkerror_priority
Disabled and LinkReset                              lk_state_priority_dual               yes
LM Req Active from both sides                       tb_bringup_dual                      no
LM Req LinkReset or Disabled from both sides        s1_linkreset_crossing,               no
                                                    s1_linkreset_crossing_disabled
LM Req L1 or L2 crossing a LinkReset or Disabled    lk_pm_crossing_dual                  yes
Req
LinkReset or Disabled request with the LSM's own    lm_down_*_late_*                     no
LM Req Active on the sideband
partner's LM Req LinkReset or Disabled and the      lc_inject_* (gaps 0 to 3 and after   no
LSM's Rsp Active to its earlier Req Active          the take), lc_partner_*
RDI leaves Active during a LinkMgmt handshake       lk_pm_crossing_dual                  no
FIFO write and FDI read of one stack                lk_race_fifo_dual,                   yes
                                                    lk_race_fifo_w64_single
APB access during reset                             bkd_tb_top (a_apb_ready_in_reset)    yes
FDI transfer during reset                           bkd_tb_top (a_fdi_ready_in_reset)    yes
APB access in the first cycle after reset           lk_reset_first_dual,                 yes
                                                    lk_reset_first_w64_single
==================================================  ===================================  ==========

The races of the register rows are placed from latencies that each test measures first, from irq
or from the ports, and each test stops with "window missed" when the planned edge is not hit. In
lk_race_ctrl_* the exchange samples CTRL on the edge that loads AdvCap onto rdi_lp_sb_data, so a
write on that edge or after it must leave Formats 3 and 4 advertised and resolve Format 4, and a
write one edge earlier must resolve Format 3. In lk_sw_retrain_race_dual REPLAY_LIMIT is 0 and
RETRAIN_LIMIT 2 on side A, and every flit to B is lost after the merged Retrain, so exactly one
more Retrain and then LinkError with UE RETRAIN_LIM show that the merged request counted once. In
lk_race_fifo_* retry is off and the sink stalls for the 5 flit times of section 13.2, after which
the FIFO stays at its fullest with a write and a read on every edge for 40 flit times, and any loss
would end in UE OVERFLOW.

10.4 Reset
----------

The reset checks are mapped to their tests in the table below.

=================================================  ===================================================
Check                                              Tests
=================================================  ===================================================
outputs and ports quiet in reset                   bkd_tb_top (a_*_in_reset), every top-level test
adapter reset alone in traffic, LinkError          tb_reset_mid_* (section 3.1), lk_reset_first_dual,
requested with the RDI Active (DR-15), restart     lk_reset_first_w64_single, lk_reg_reset_mid_dual
APB read, RDI beat, ParityFeature Req and FDI      lk_reset_first_dual, lk_reset_first_w64_single
transfer offered in the first cycle after reset
reset with the RDI in Reset, bring-up from the     lk_reg_reset_dual, lk_reg_reset_w64_m4_d32_single,
reset values                                       lk_reg_reset_w128_m2_d192_dual
no exchange before the RDI has reported Reset      lk_reset_exchange_dual
PHY reset alone                                    reset_phy (planned, section 3.7)
=================================================  ===================================================

In lk_reset_first_* the test stops with "window missed" unless the beat from B and the FDI offer
of A's stack 0 are present in the first cycle, and it fails when A's fdi_pl_ready is 1 there.

10.5 Tests added
----------------

The tests added for this section are listed below. All run on the build 2, 256, 1, 128 unless the
name says otherwise.

================================  ===================================================================
Test                              Intent
================================  ===================================================================
lk_err_*_masked_*, lk_*_masked    the error test of the same name with the event's UE mask bit set
                                  first: status and log set, irq never rises, rises when unmasked
lk_err_*_unmasked_dual            the CE test of the same name with the event's mask bit cleared
lk_err_realign_dual               Format 2, retry off, first flit after a PDS hit by one bit: UE
                                  REALIGN with the flit header as B took it, LinkError, restart
lk_err_realign_fill_dual          as lk_err_realign_dual with one non-zero fill byte instead, the PDS
                                  header logged
lk_counters_dual, _w64_single     one flit in 20 (15 at 64 bytes) corrupted both ways, the four
                                  retry counters equal to the wire counts, parity counters 0
lk_race_ue_ce_dual                TX_HDR and SB_UNEXP set on one edge: each class logs its own event
lk_race_ctrl_before, _at, _after  CTRL written one edge before, on and after the AdvCap load edge
lk_sw_retrain_idle_dual           SW_RETRAIN in RDI Reset and in a PHY retrain dropped, in Active one
                                  Retrain
lk_sw_retrain_race_dual           SW_RETRAIN on the edge of a retry Retrain request: one Retrain,
                                  counted once toward RETRAIN_LIMIT
lk_reg_reset_mid_dual             every register set away from its reset value, RO writes and
                                  UE strobes, then a reset of A in traffic and every register at
                                  its reset value from the first access phase
lk_reset_exchange_dual            reset of A in traffic: no AdvCap before A's RDI reports Reset, no
                                  SB_UNEXP on B
lk_race_fifo_dual, _w64_single    retry off, a sink stall at the bound, then a FIFO write and read
                                  on every edge at the fullest level, no loss and no overflow
lk_cnt_saturate_m4                4 modules, parity N = 4: CNT_PARITY 3 below the limit takes 4 in
                                  one beat and stops at FFFF_FFFFh, CNT_NAK_TX and CNT_NAK_RX 4
                                  below it stop there under corruption
================================  ===================================================================

10.6 Results
------------

The 66 tests of ``dv/tests.list`` that ``bkd_tb_tests_link.svh`` dispatches and bkd_regs_header
were run in the simulator. 63 pass and the 4 listed below fail. They are marked known in
``dv/tests.list``. Of the tests of other groups named above, sb_unexpected_lm,
c_error_log_pex_expire, r6_replay_limit_linkerror, tb_reset_mid_dual, tb_reset_mid_single and
cov_counter_limit_dual were run as well and pass. The others were not run for this section.

==========================  ========================================================================
Test                        Failure
==========================  ========================================================================
lk_err_realign_dual         UE_LOG reads 8007_0000h, so UE REALIGN is logged with header 0 where the
                            flit header is specified (10C0h in this run)
lk_err_realign_masked_dual  as lk_err_realign_dual. Status, mask and irq are correct
lk_err_realign_fill_dual    as lk_err_realign_dual, with the PDS header C010h expected
lk_reset_exchange_dual      after a reset of A with the RDI Active, A sends AdvCap 9 lclk before
                            its RDI reports Reset, and B sets CE SB_UNEXP
==========================  ========================================================================

The points below are not covered by a test.

* CNT_PAR_MOD0 to CNT_PAR_MOD3 are not taken to their limit.
* The RxRun, LM Req Active and Ack during a replay rows of section 10.3, and the others marked
  "no" there, meet in the course of their runs and are not placed on one edge.
* The PHY reset alone waits for reset_phy (section 3.7).

11. Gate level
==============

11.1 Set-up
-----------

The synthesized netlist of the dual build (``make synth``) is simulated in place of the RTL, with
the PDK's behavioural models of the RVT standard cells and the RAM models of ``rtl/common``. The
timing paths and checks of the cell models are turned off, so the netlist runs on zero delays.
Nothing is given a start value, so every flop and every RAM word begins at X and only the reset
clears it. The targets below reuse the netlist while it is newer than the RTL, the constraints
and the synthesis script, and synthesize it again otherwise. A netlist that misses setup is still
simulated, and the run says so. Each run first checks that the netlist, every model named in
``dv/gl/bkd_gl.f`` and the simulator are present, and fails naming what is missing.

11.2 Top-level test
-------------------

``make gl`` runs the top-level testbench of section 2 with the dual netlist on both sides (file list
``dv/gl/bkd_gl_tb.f``, define ``BKD_GL``). The test is gl_crc_errors_dual, which is
tb_crc_errors_dual with the same plusargs and seed: each stack of each side sends 400 flits while
both channels corrupt one flit in 20, so the run carries data on both stacks, detects CRC errors,
sends Naks and replays in both directions. The reference model, the scoreboards, the wire monitors
and the port checks of the testbench stay. The bound checkers of ``dv/checkers`` are left out,
because they bind into the internals of RTL units that the flat netlist no longer has. The same
test then runs on the RTL, and the logs of the two runs must agree line by line from the
testbench's first line on. This compares every counter, flit count, replay count and latency that
the test prints.

The places where the testbench reaches into the design are listed below, with what ``BKD_GL`` does
with each. Every other hierarchical reference of the testbench goes into its own models (PHY,
channels, sideband channels, APB masters) and is kept.

=====================================  ==================================  ====================================
File                                   Reference into the design           Under BKD_GL
=====================================  ==================================  ====================================
``dv/tb/bkd_tb_top.sv``                parameters of the adapter instance  left out, the netlist has the dual
                                       ``g_side[x].g_rtl.u_dut``           build's values built in
``dv/tb/tests/bkd_tb_tests_cov.svh``   force and release of                hook left out, and a test that calls
                                       ``u_csr.g_cnt[i].u_cnt.cnt_q``      cov_preload fails
                                       (counter preload)
``dv/tb/tests/bkd_tb_tests_link.svh``  the same, for link_preload          hook left out, and a test that calls
                                                                           link_preload fails
``dv/checkers/*_bind.sv``              bind into unit internals            not in the file list
=====================================  ==================================  ====================================

11.3 Reset from X
-----------------

``make gl-reset`` runs ``dv/gl/bkd_gl_reset_tb.sv`` on one netlist. The control inputs are held
idle: the valids, fdi_lp_ready, the stall request, the LinkError requests, PSEL and PENABLE at 0,
fdi_lp_state_req at NOP and rdi_pl_state_sts at Reset. Every data input whose qualifier is 0 (FDI
and RDI data, lanes and identifiers, the sideband word, PWRITE, PADDR, PWDATA, PSTRB and PPROT) is
driven to X. The test runs the steps below and fails on any X or Z that they find.

1. Before the first edge, with lrst_n at 1, the control outputs are sampled. At least one of them
   must be X, which shows that the netlist started from X.
2. lrst_n falls between two edges and stays at 0 for two rising edges of lclk, the minimum of the
   interface specification, section 3. Just after it falls and after each of the two edges,
   every output of the reset table there must hold its reset value.
3. lrst_n rises. On each of the 32 edges from the first edge after lrst_n rises, which include
   the edge on which the logic leaves reset, every control output must be 0 or 1. The outputs are
   sampled between edges. The control outputs are fdi_pl_ready, fdi_pl_valid, fdi_pl_state_sts,
   fdi_pl_inband_pres, fdi_pl_error, fdi_pl_format, rdi_lp_valid, rdi_lp_state_req,
   rdi_lp_linkerror, rdi_lp_stallack, rdi_lp_sb_valid, apb_pready, apb_pslverr, irq and
   apb_prdata, 62 bits in all. apb_prdata is held to this rule because the specification gives it
   a reset value and no cycles in which it is not defined.
4. The data outputs fdi_pl_data, fdi_pl_lanes and fdi_pl_protid of each stack, rdi_lp_data and
   rdi_lp_sb_data may be X only while their valid is 0, as section 3 of the interface
   specification allows. Their X bits are counted in those cycles, and an X bit while the valid is
   1 fails the test.

The test prints what it checked and every failed check. In a copy of the bench that never asserts
lrst_n it failed with 227 failed checks.

11.4 Results
------------

The runs below were made on three netlists of the dual build, each synthesized by a target from
the RTL as it stood at the time, within about 80 minutes: netlist 1 (495,560 cells, 83,915
flops), netlist 2 (503,302 cells, 83,907 flops) and netlist 3 (502,474 cells, 83,892 flops). They
miss setup at ideal clocks by 56, 20 and 173 ps, a synthesis figure that does not bear on these
runs. Netlists 1 and 3 were also checked for equivalence with the RTL (doc/synthesis.rst,
section 9). The machine was heavily loaded, so the wall times are upper bounds. On a lightly
loaded machine the netlist run of gl_crc_errors_dual took 26 s and up to 1.6 GB of memory, and
the synthesis about 3 minutes.

==================  =======  ============================  ======  ======================================  =========
Target              Netlist  Run                           Result  Figures                                 Wall time
==================  =======  ============================  ======  ======================================  =========
``make gl``         1        synthesis of the dual build   done    495,560 cells                           10.5 min
``make gl``         1        gl_crc_errors_dual, netlist   pass    400 flits per stack and side            58 s
                                                                   delivered, 50 and 52 replays, 159 and
                                                                   167 flits corrupted
``make gl``         1        the same test on the RTL      pass    logs of the two runs equal on all 30    14 s
                                                                   lines
``make gl-reset``   1        gl_reset_dual                 pass    29 of 62 control output bits X at       10 s
                                                                   power-up, the reset values held at 3
                                                                   points, 62 bits known on 32 edges,
                                                                   data buses X only while their valid
                                                                   was 0
``make gl-reset``   2        gl_reset_dual                 pass    as on netlist 1                         5 s
``make gl``         2        gl_crc_errors_dual, netlist   pass    as on netlist 1, logs equal to the RTL  72 s
                                                                   run on all 30 lines
``make gl-reset``   3        gl_reset_dual                 pass    as on netlist 1                         3 s
``make gl``         3        gl_crc_errors_dual, netlist   pass    as on netlist 1, logs equal to the RTL  49 s
                                                                   run on all 30 lines
``make gl``         release  gl_crc_errors_dual, netlist   pass    logs equal to the RTL run on all 30     not kept
                                                                   lines outside the bound checkers
``make gl-reset``   release  gl_reset_dual                 pass    29 of 62 control output bits X at       not kept
                                                                   power-up, 62 bits known on 32 edges
``make gl``         970b6db  gl_crc_errors_dual, netlist   pass    logs equal to the RTL run on all 31     22 s
                                                                   lines outside the bound checkers
``make gl-reset``   970b6db  gl_reset_dual                 pass    29 control output bits X at power-up,   3 s
                                                                   62 bits known on 32 edges
``make gl``         f3cd572  gl_crc_errors_dual, netlist   pass    logs equal to the RTL run on all 30     19 s
                                                                   lines outside the bound checkers
``make gl-reset``   f3cd572  gl_reset_dual                 pass    29 control output bits X at power-up,   4 s
                                                                   62 bits known on 32 edges
==================  =======  ============================  ======  ======================================  =========

The netlist of commit f3cd572 (509,560 cells, 84,621 flops) is the one of ``make synth`` on the
present RTL (doc/synthesis.rst, section 2), and that of commit 970b6db (539,641 cells, 84,605
flops) the one of an earlier form of it. The release netlist above (501,270 cells, 83,897
flops) is the one of ``make synth`` on the RTL of an earlier release. Its first ``make gl`` failed on the comparison alone, because the
retry checker's end-of-run line appears only in the RTL log. The comparison now leaves the bound
checkers' lines out, and the run then passed.

``make gl-reset`` failed, naming what was missing, when it was given a cell model folder that does
not exist or a simulator that is not installed, and the test script failed in the same way on a
netlist that does not exist. In a copy of the netlist where the inverter that drives
rdi_lp_data[100] was replaced by a buffer, gl_crc_errors_dual failed on the first flit, which the
wire monitor found with a wrong CRC.
