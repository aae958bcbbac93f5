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

The tests of ``dv/tests.list`` run in ``make test``. A line marked ``known:`` runs and is reported
but does not fail the target, and each such line is listed in doc/known_issues.rst. The CRC proof
has been run outside CI and passes. The Murphi models run in ``make model`` outside CI. They pass,
and each run with a review fix taken out fails as expected (doc/models.rst). Line and branch
coverage and the other proofs have not been run yet. The 30 mutants run in ``make mutants`` and are
all settled (section 8).

2. Testbench components
=======================

The components of the top-level testbench are listed below.

==================  ================================  ===========================================================
Component           File                              Function
==================  ================================  ===========================================================
reference model     dv/model/bkd_ref_pkg.sv           CRC by a bitwise LFSR, header encode and decode, flit build
                                                      and check for Formats 3 to 6, the receiver's sequence rules
                                                      and the transmitter's alternation rule as checkers, parity
                                                      slot placement
PHY model           dv/model/bkd_phy_model.sv         RDI state machine for both sides (Reset, Active, Retrain,
                                                      L1, L2, LinkReset, LinkError, Disabled), stall handshake
                                                      before it leaves Active, training delay, skew between the
                                                      two sides' Active entry
channel model       dv/model/bkd_channel_model.sv     one direction of the main band: latency (default 8 lclk,
                                                      +LAT sets it), corruption of one flit in N by one to three
                                                      bits, or of chosen flits and beats. Random flips stay in
                                                      bytes 0 to 245, which every 256-byte format covers by CRC
sideband channel    dv/model/bkd_sb_channel.sv        configurable latency, its own valid and ready
partner model       dv/model/bkd_partner_model.sv     behavioral adapter with the ports of bkd_adapter, written
                                                      from the reference model's rules (Formats 3 to 6 with
                                                      retry, both stacks, no parity and no power states)
FDI source, sink    dv/tb/bkd_tb_fdi_src.sv, _snk.sv  per stack, random and directed backpressure, source gaps in
                                                      mid-flit, sink stalls of a set length
APB master          dv/tb/bkd_tb_apb.sv               register access with offsets from bkd_regs.vh
wire monitor        dv/tb/bkd_tb_wire_mon.sv          decodes every RDI beat with the reference model: flit
                                                      boundaries, pauses, CRC of every uncorrupted flit, header
                                                      fields, numbering and alternation, payload share
scoreboards         dv/tb/bkd_tb_pkg.sv               per-stack stream boards and the controls of the sources,
                                                      sinks and monitors
top                 dv/tb/bkd_tb_top.sv               test selection (+TEST=name), watchdog, latency and
                                                      efficiency measurement, register checks
bound checkers      dv/checkers/bkd_<unit>_chk.sv     one per unit, bound by bkd_<unit>_bind.sv, with the
                                                      assertions and cover properties of the unit
==================  ================================  ===========================================================

By default both sides are RTL, so every test checks the transmitter and the receiver of each side.
With PARTNER = 1 side B is the partner model, which checks the RTL against an independent
implementation of the same rules. With PARTNER = 2 both sides are partner models, which checks the
testbench itself.

3. Top-level tests
==================

3.1 Base tests and parameter corners
------------------------------------

The base tests are listed below. They run in Format 3 with retry, forced by CTRL.FMT_EN, unless
the intent names another format, and the build column gives STACKS, RDI_BYTES, MODULES and RETRY_DEPTH. Together they cover the corners of
the parameter range: 64, 128 and 256 bytes, one and four modules, depths of 32 and 192, and both
stack counts.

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
tb_goodput_f3               2, 256, 1, 128                 one flit in 1,000 corrupted, 100-lclk round trip, share at least 85%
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
==========================  =============================  =============================================================================================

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
r3_handshake_skew          2, 256, 1, 128                 partner handshake NOPs arrive before the local handshake starts
r3_handshake_skew_corrupt  2, 256, 1, 128                 as r3_handshake_skew, with handshake flits corrupted
r5_linkreset_old_flits     2, 256, 1, 128                 stack 0 LinkReset behind a stack 1 overflow, no stale flit delivered
r6_replay_limit_recovers   2, 256, 1, 128                 every flit corrupted until Retrain, then recovery
r6_replay_limit_linkerror  2, 256, 1, 128                 every flit corrupted for ever, RETRAIN_LIM and LinkError
c_seq_wrap_nak_d192_dual   2, 256, 1, 192                 number wrap with a full 192-flit buffer and a Nak
c_pex_stall_edge           2, 256, 1, 128                 AdvCap stall one lclk before the 8 ms exchange timeout, no PEX_TIMEOUT
c_pex_stall_expire         2, 256, 1, 128                 AdvCap stalls stop, PEX_TIMEOUT and LinkError
c_parity_retrain_midflit   2, 256, 1, 128                 PHY retrain while parity has moved the flit grid
c_parity_s4_n1             2, 256, 4, 128                 parity on, then one flipped parity bit on a chosen module, logged and counted
c_parity_w64_n4_m4         2, 64, 4, 128                  parity on, then one flipped parity bit on a chosen module, logged and counted
c_parity_eff_f3            2, 256, 1, 128                 saturated with parity N = 1, share at least 99%
c_parity_eff_f6            2, 256, 1, 128                 as c_parity_eff_f3, in Format 6
c_parity_stop_s4_n1        2, 256, 1, 128                 parity N = 1, sources stop while the grid has moved, no pause in a flit
c_parity_stop_w128_n1      2, 128, 1, 128                 as c_parity_stop_s4_n1, at 128 bytes
m2_timeout_crossing_nak    2, 256, 1, 128                 a Nak that lands just after a timeout replay starts, one counted replay (known failure)
m3_handshake_nak_repeat    2, 256, 1, 128                 the handshake ends on a Nak, its repeats ignored, one replay counted (known failure)
dr3_nak_at_timeout         2, 256, 1, 128                 a Nak and the replay timer reach the decision in the same lclk, one replay
r6_retrain_unsent_flit     2, 256, 1, 128                 REPLAY_LIMIT 1 with a replay counted, retrain with flits unsent, no escalation
s1_linkreset_crossing      2, 256, 1, 128                 crossing LinkReset requests for one stack, both end in LinkReset, no SB_UNEXP
=========================  =============================  ===========================================================================================

The corner cases named in the requirements are covered as listed below.

=========================================================  ==================================================
Corner case                                                Test
=========================================================  ==================================================
PDS header with two bits corrupted, and with three         planned (pds_2bit, pds_3bit), Format 2 not built
Nak during a replay, then retrain and realignment          dr4_nak_replay_retrain
sequence wrap with a full buffer                           tb_seq_wrap_* runs, c_seq_wrap_nak_d192_dual
parity window ending mid-flit as the RDI leaves Active     c_parity_retrain_midflit
stall at the edge of the timeout                           c_pex_stall_edge, c_pex_stall_expire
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
f2_bringup              Format 2 bring-up, handshake exits (DR-2)
f2_pause_ack            Format 2 pause and restart with an Ack pending, no replay (DR-2)
f2_replay_realign       Format 2 replay with implicit PDS and realignment (DR-2)
f2_saturated            Format 2 saturated at S = 4 with the packer assertions (DR-11)
f2_noretry_realign      retry off, corrupted fill: UE REALIGN and LinkError (R4)
pds_2bit, pds_3bit      PDS header with two and with three bits corrupted, recovered by retry
false_pds_implicit      false PDS followed by an implicit-number flit, not accepted (R2)
efficiency_f2           Format 2 saturated with parity on, payload share at least 93%
goodput_f2              Format 2 goodput at a 100-lclk round trip, reported
format1_raw             Format 1 resolved on the single build, raw beats both ways
throttle_half           stack 0 advertised at 50% under saturation: no two consecutive stack 0
                        flits on the RDI, replays included, and a sink stall of 12 flit times
                        without replay
tx_hdr                  header bits [7:6] = 00b at 64 bytes: flit dropped, TX_HDR logged with
                        its header, fdi_pl_error, numbering continues (DR-13)
hs_timeout              partner never answers the handshake: Retrain after 128 NOPs, then
                        LinkError at the retrain limit (DR-10, DR-14)
reset_phy               PHY model reset alone in mid-traffic, both sides restart
reg_reset               every register read after reset equals its reset value
reg_access              RO write and unmapped offset give PSLVERR, PSTRB honoured, PAR_N and
                        FLIT_TIME refuse illegal values
reg_races               W1C racing a new event, counter read and clear racing an increment, log
                        release racing an event, irq level
no_format               no common format: NO_FORMAT, LinkError
noretry_crc             retry off with a CRC error: UE CRC, LinkError
pm_l2                   L2 entry and exit, PMNAK when one side refuses
linkreset_disabled      LinkReset and Disabled per stack and on the RDI, priorities
parity_nak              parity requested with a different N on each side: Nak, CE PARITY_NAK
sb_unexpected           sideband messages that the state does not expect: CE SB_UNEXP
======================  ========================================================================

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

Testbenches for bkd_txpack (packing at S = 1, 2 and 4, parity slots, credit, stall) and for
bkd_rxunpack (extraction, parity removal, CRC check, all-zero headers) are planned.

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
formal order           at RETRY_DEPTH = 4, each stack's delivered stream equals its sent  planned
                       stream under arbitrary corruption
formal throttle        a throttled stack never sends two consecutive flits                planned
formal lsm_active      no LSM is Active unless the registered RDI status is Active        planned
formal replay_bound    a replay starts within the bound of the interface specification    planned
model retry            Murphi model of the Ack/Nak replay over a lossy channel and of     passes
                       the transmit pipeline, with each review fix removable
model sideband         Murphi model of the exchange, LinkMgmt and parity handshakes       passes
=====================  =================================================================  =========

The CRC proof (``formal/crc``) checks ``rtl/common/bkd_crc16_blk.v`` in a harness that holds no
state. The free inputs of the first step reach every message and every error pattern, so bounded
model checking at depth 2 is a complete proof. The error patterns are split by the position of the
first flipped bit into 32 tasks of equal work, and every task must report a pass. The run takes
about 10 minutes on 8 idle cores and about 40 minutes on 2, so ``make formal`` runs it outside CI
for now. The same property runs in simulation as crc_property, and the replay-start figure is checked in the
retx unit testbench until the replay-bound proof exists.

The models are run by ``make model`` outside CI. Their sizes, omissions, runs and counterexamples
are described in doc/models.rst, and each counterexample becomes a directed top-level test.

6. Cover points
===============

The bound checkers carry the cover properties listed below. They are evaluated in every
simulation, but their hits are not yet collected or checked, which ``make coverage`` is to do
(section 8).

=================  ========================================================================
Checker            Cover properties and the event each one covers
=================  ========================================================================
bkd_fdi_chk        c_tx_drop (header-check drop), c_tx_full (transmit queue full), c_rx_full
                   (receive FIFO full), c_rx_stall (ready low for 4 cycles with a transfer
                   offered), c_rx_no_room (room for two groups lost)
bkd_arb_chk        c_replay (replay flit), c_hs_nop (handshake NOP), c_throttle_gap (gap after
                   a throttled stack), c_both_stacks (stack change), c_drain (stack flit cut
                   by the datapath stopping), c_fill_nop (NOP sent for txp_need_fill)
bkd_retx_chk       c_replay, c_restart (decision during a replay), c_hs_exit_replay,
                   c_timeout, c_retrain, c_retrain_limit, c_full (rtx_room low), c_wrap
                   (number 255 sent), c_prefetch_full, c_purge (purge during a replay),
                   c_ack_in_hs (Ack during the handshake)
bkd_txfmt_chk      c_implicit (payload flit with an Ack/Nak command), c_nak_nop (NOP carrying
                   a Nak), c_multi_beat (flit over several beats)
bkd_txpack_chk     c_residue, c_parity_lane, c_need_fill, c_trdy_hold (rdi_pl_trdy low),
                   c_stallack, c_held (partial flit held in a stall), c_rescue (credit owed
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
                                                            pm_l2, linkreset_disabled
handshake NOP received after the local handshake ended      r3_handshake_skew
Nak with the stored number ignored                          dr4_nak_replay_retrain
throttled stack followed by a NOP and by the other stack    throttle_half
parity window ending inside a flit with N > S               c_parity_w64_n4_m4
stall acknowledged while parity has moved the grid          c_parity_retrain_midflit
every UE and CE status bit set                              error and register tests
W1C racing a new event, counter clear racing an increment   reg_races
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
efficiency, Format 2        93% or more   the same, a Format 2 flit counting one block           efficiency_f2 (planned,
                                                                                                 Format 2 not built)
FDI to RDI latency          4 lclk        Format 6, link empty, handshake edge to handshake      tb_latency_f6
                                          edge, largest value over at least 20 flits
RDI to FDI latency          6 lclk        the same                                               tb_latency_f6
goodput with errors         85% or more   one flit in 1,000 corrupted by one to three bits,      tb_goodput_f3, tb_goodput_f6
                            of the        47 lclk channel latency each way (a 100-lclk Ack
                            error-free    round trip), Formats 3 and 6. The payload share must
                            rate          reach 85%, which bounds the goodput from below
                                          because the error-free share cannot exceed 100%
==========================  ============  =====================================================  ==============================

Format 2 at a 100-lclk round trip is limited by the 254-number window to about 2.5 flits per lclk,
so its goodput is near 79% by calculation. It will be measured and reported by goodput_f2 once
Format 2 is built, and a miss there will be a known issue with that reason.

8. Regression and plan
======================

CI runs ``make lint``, ``make test``, ``make elab`` and ``make mutants`` on every change. The
mutants of ``dv/mutants/mutants.tsv`` are 30 one-line RTL faults drawn once across the units, half
in control logic, and every unit takes part. Each mutant is killed by the test named in the table
(some of them added for it, section 3.5), or it is proved equivalent at the ports by a proof in
``formal/mutants/``. Two of them (20 and 21) are waived with a reason, because their proofs
finished only at some widths. The work that remains is listed below.

=================  ===============================================================================
Item               Plan
=================  ===============================================================================
Format 2 tests     the f2_*, pds_*, false_pds_implicit, efficiency_f2 and goodput_f2 tests of
                   section 3.7, written with the Format 2 datapath
other tests        the remaining tests of section 3.7 (registers, errors, power states, throttle)
coverage           ``make coverage``: the testbench in Verilator, 90% of lines and branches, every
                   exclusion with a reason, and every cover point of section 6 hit
proofs             ``make formal`` runs the CRC proof. To be added: the order proof at
                   RETRY_DEPTH = 4 and the throttle, LSM ordering and replay-start proofs, each
                   bounded proof with its depth stated, and the target joins CI
=================  ===============================================================================

Coverage and formal join CI once every unit runs at the top level. A check that cannot run fails.
