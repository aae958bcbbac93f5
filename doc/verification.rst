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
stream, with nothing lost, duplicated, reordered or altered. Only the hardest units (retx, the CRC
engine, txpack and rxunpack) get testbenches of their own. Every unit has a bound checker with
concurrent assertions on its handshakes, FIFOs and invariants, and the checkers are on in every
simulation.

Every test has a cycle watchdog and ends by printing ``BKD_TEST PASS <name>`` or
``BKD_TEST FAIL <name> <reason>``. A test passes only when the simulator exits with 0, the pass
line is present and no fail line is. A hang is a failure through the watchdog. Tests run on fixed
seeds. Where the design and the model disagree, the specification decides which is fixed.

At the time of writing the testbench, the reference model and the retry model are written, and
no test has yet run against a complete design. The Status columns below say "written" for a test
that exists in the testbench and "planned" for one that does not exist yet. Results are recorded
in the README, not here.

2. Testbench components
=======================

The components of the top-level testbench are listed below.

==================  =============================  ==============================================================
Component           File                           Function
==================  =============================  ==============================================================
reference model     dv/model/bkd_ref_pkg.sv        CRC by a bitwise LFSR, header encode and decode, flit build
                                                   and check for Formats 3 to 6, the receiver's sequence rules
                                                   and the transmitter's alternation rule as checkers, parity
                                                   slot placement
PHY model           dv/model/bkd_phy_model.sv      RDI state machine for both sides (Reset, Active, Retrain, L1,
                                                   L2, LinkReset, LinkError, Disabled), stall handshake before it
                                                   leaves Active, training delay, skew between the two sides'
                                                   Active entry
channel model       dv/model/bkd_channel_model.sv  latency per direction (default 8 lclk, and a setting for a
                                                   100-lclk Ack round trip), corruption of a chosen share of
                                                   flits by one to three bits, or of chosen bits of chosen beats
sideband channel    dv/model/bkd_sb_channel.sv     configurable latency, its own valid and ready
FDI source, sink    dv/tb/bkd_tb_fdi_src.sv, _snk  per stack, random and directed backpressure, source stalls
                                                   in mid-flit
APB master          dv/tb/bkd_tb_apb.sv            register access with offsets from bkd_regs.vh
wire monitor        dv/tb/bkd_tb_wire_mon.sv       decodes every RDI beat with the reference model: flit
                                                   boundaries, CRC of every uncorrupted flit, header fields,
                                                   numbering and alternation
top                 dv/tb/bkd_tb_top.sv            test selection (+TEST=name), watchdog, scoreboards, latency
                                                   and efficiency measurement
==================  =============================  ==============================================================

The partner is the second adapter, so every test checks both the transmitter and the receiver of
each side.

3. Top-level tests
==================

3.1 Base tests
--------------

The base tests are listed below. They run in Format 3 with retry on the dual and single builds
unless the table says otherwise. The format is forced by the CTRL.FMT_EN register.

==================  ================================================================  ========
Test                Intent                                                            Status
==================  ================================================================  ========
bringup             reset to Active on both sides, Format 3 resolved (STATUS read     written
                    over APB), handshake exit
saturated           both stacks saturated in both directions, payload share measured  written
random_bp           random traffic with FDI backpressure on both sides                written
crc_errors          one flit in N corrupted, Naks and replays, scoreboards exact      written
seq_wrap            more than 255 flits with the partner's Acks delayed, so the       written
                    buffer fills and the numbers wrap with a full buffer
reset_mid           adapter A reset in mid-traffic, then an FDI transfer and an APB   written
                    access in the first cycle after reset, link restarts
reset_phy           PHY model reset alone in mid-traffic, both sides restart          planned
latency             Format 6 at 256 bytes, link empty: FDI to RDI at most 4 lclk,     written
                    RDI to FDI at most 6 lclk
==================  ================================================================  ========

3.2 Parameter corners
---------------------

The base tests saturated, random_bp, crc_errors and seq_wrap also run at the parameter corners
listed below.

==========  =========  =======  ===========  ======  =========================================
Corner      RDI_BYTES  MODULES  RETRY_DEPTH  STACKS  Status
==========  =========  =======  ===========  ======  =========================================
w64         64         1        128          2       planned in the test list
w128        128        1        128          2       planned in the test list
w256        256        1        128          2       planned in the test list
d32         256        1        32           2       planned in the test list
d192        256        1        192          2       planned in the test list
w64_d32     64         4        32           1       planned in the test list
w64_d192    64         4        192          2       planned in the test list
==========  =========  =======  ===========  ======  =========================================

3.3 Corner cases of the requirements
------------------------------------

The corner cases named in the requirements are listed below, each with its stimulus and the
expected result.

====================  ==============================================================  ========
Test                  Stimulus and expected result                                    Status
====================  ==============================================================  ========
pds_2bit              Format 2 PDS header with exactly two bits corrupted: PDS still  planned
                      found, no data lost, no replay needed
pds_3bit              PDS header with three bits corrupted (false or missed PDS):     planned
                      recovered by retry, scoreboards exact
nak_replay_retrain    Nak during a replay, then Retrain and realignment: replay from  planned
                      the oldest unacknowledged flit, nothing lost
seq_wrap              sequence wrap with a full buffer (base test)                    written
parity_exit_midflit   parity window ending inside a flit as the RDI leaves Active:    planned
                      window dropped, counts restart, no false parity error
stall_at_timeout      stall message received at the edge of the 8 ms exchange         planned
                      timeout: timer restarts, no PEX_TIMEOUT
====================  ==============================================================  ========

3.4 Design review tests
-----------------------

The tests that cover the design review findings (doc/design_review.rst) are listed below.

======================  ==================================================================  ========
Test                    Stimulus and expected result                                        Status
======================  ==================================================================  ========
idle_ack                one direction saturated, the other idle: Acks on NOPs, the          planned
                        buffer never stays full (DR-1)
f2_bringup              Format 2 bring-up, handshake exits (DR-2)                           planned
f2_pause_ack            Format 2 pause and restart with an Ack pending, no replay (DR-2)    planned
f2_replay_realign       Format 2 replay with implicit PDS and realignment (DR-2)            planned
lost_tail_ack           the last Ack before idle corrupted: timeout replay, duplicate       planned
                        Acked, no Retrain (DR-3)
efficiency_f3 to _f6    payload share with both stacks saturated and parity on (DR-6)       planned
efficiency_f2           the same in Format 2 (DR-6)                                         planned
goodput_f6, goodput_f3  one flit in 1,000 corrupted, 100-lclk round trip (DR-6)             planned
goodput_f2              the same in Format 2, reported (DR-6)                               planned
rx_stall_within         sink stall within the stated bound: no replay (DR-7)                planned
rx_stall_beyond         longer sink stall: replays recover, other stack delayed (DR-7)      planned
stack_linkreset_errors  LinkReset of one stack under traffic with channel errors (DR-8)     planned
hs_skew                 bring-up with long sideband latency and Active skew (DR-10)         planned
hs_timeout              partner never answers the handshake: Retrain after 128 NOPs,        planned
                        then LinkError at the retrain limit (DR-10, DR-14)
f2_saturated            Format 2 saturated at S = 4 with the packer assertions (DR-11)      planned
parity_s1_n4            parity at 64 bytes with N = 4, errors injected per module (DR-12)   planned
parity_s4_n1            parity at 256 bytes with N = 1, errors injected (DR-12)             planned
tx_hdr                  header bits [7:6] = 00b at 64 bytes: flit dropped, TX_HDR logged,   planned
                        fdi_pl_error, numbering continues (DR-13)
src_stall               FDI source stalls in mid-flit: no split flit on the RDI (DR-13)     planned
holdback_stall          hold-back set for longer than 8 ms: stall messages, no timeout      planned
                        (DR-14)
retrain_keeps_acked     Retrain with acknowledged flits in the FIFO and the sink stalled:   planned
                        nothing lost (R1)
false_pds_implicit      false PDS followed by an implicit-number flit: not accepted (R2)    planned
hs_one_sided            one side leaves the handshake first: both leave, no Retrain (R3)    planned
f2_noretry_realign      retry off, corrupted fill: UE REALIGN and LinkError (R4)            planned
stack_reset_stale       one stack through LinkReset with flits in the buffer: no stale      planned
                        flit delivered afterwards (R5)
retrain_replay_count    replays up to the limit, Retrain, then one replay: no early         planned
                        escalation (R6)
======================  ==================================================================  ========

3.5 Registers, errors and states
--------------------------------

The register and state tests are listed below.

==================  ================================================================  ========
Test                Stimulus and expected result                                      Status
==================  ================================================================  ========
reg_reset           every register read after reset equals its reset value            planned
reg_access          RO write and unmapped offset give PSLVERR, PSTRB honoured,        planned
                    PAR_N and FLIT_TIME refuse illegal values
reg_races           W1C racing a new event, counter read and clear racing an          planned
                    increment, log release racing an event, irq level
no_format           no common format: NO_FORMAT, LinkError                            planned
noretry_crc         retry off with a CRC error: UE CRC, LinkError                     planned
pm_l1, pm_l2        L1 and L2 entry and exit, PMNAK when one side refuses             planned
linkreset_disabled  LinkReset and Disabled per stack and on the RDI, priorities       planned
sw_retrain          CTRL.SW_RETRAIN in Active and outside it                          planned
parity_setup        PAR_EN with Retrain: Req, Ack, parity in effect, Nak logged       planned
==================  ================================================================  ========

4. Unit tests
=============

The unit testbenches are listed below. Each checks its unit against the reference model or an
independent implementation.

========  ======================  ===========================================================  ========
Unit      Folder                  Content                                                      Status
========  ======================  ===========================================================  ========
crc16     dv/unit/crc/            block CRC engine against the bitwise LFSR, random messages   planned
retx      dv/unit/retx/           purge, replay ranges, stored Nak, timer, escalation, wrap    planned
txpack    dv/unit/txpack/         packing at S = 1, 2, 4, parity slots, credit, stall          planned
rxunpack  dv/unit/rxunpack/       extraction, parity removal, CRC check, all-zero headers      planned
========  ======================  ===========================================================  ========

5. Proofs and model checking
============================

The formal proofs run at small sizes and state their depth when bounded. Each property is also
written as a concurrent assertion and run in simulation. The proofs and models are listed below.

=====================  =================================================================  ========
Check                  Property                                                           Status
=====================  =================================================================  ========
formal crc             the CRC detects every pattern of up to three bit errors in a       planned
                       128-byte message
formal order           at RETRY_DEPTH = 4, each stack's delivered stream equals its sent  planned
                       stream under arbitrary corruption
formal throttle        a throttled stack never sends two consecutive flits                planned
formal lsm_active      no LSM is Active unless the registered RDI status is Active        planned
formal replay_bound    a replay starts within the bound of the interface specification    planned
model retry            Murphi model of the Ack/Nak replay over a lossy channel and of     written
                       the transmit pipeline, with each review fix removable
model sideband         Murphi model of the exchange, LinkMgmt and parity handshakes       planned
=====================  =================================================================  ========

The models are run by ``make model`` outside CI. Their sizes, omissions and counterexamples are
described in doc/models.rst, and each counterexample becomes a directed top-level test.

6. Cover points
===============

The cover points below must each be hit at least once in the test suite.

==========================================================  =====================================
Cover point                                                 Expected in
==========================================================  =====================================
every format resolved (1 to 6)                              bringup with format enables
every RDI state entered, every LSM state entered            state tests
Ack and Nak carried by a payload flit and by a NOP          crc_errors
handshake NOP received after the local handshake ended      hs_one_sided
duplicate flit discarded and Acked                          lost_tail_ack
Nak with the stored number ignored                          nak_replay_retrain
replay by timeout, by Nak and at handshake exit             crc_errors, lost_tail_ack
REPLAY_LIMIT reached, RETRAIN_LIMIT reached                 retrain_replay_count, hs_timeout
sequence number wrap with 254 flits unacknowledged          seq_wrap
retry buffer full, rtx_room low for a full flit time        seq_wrap
receive FIFO overflow with retry on                         rx_stall_beyond
throttled stack followed by a NOP and by the other stack    saturated with STACK_HALF
parity window ending inside a flit, N > S                   parity_s1_n4
stall acknowledged at a pause, stall during a fill NOP      pm_l1, parity_exit_midflit
every UE and CE status bit set                              error tests
W1C racing a new event, counter clear racing an increment   reg_races
==========================================================  =====================================

7. Measurement of the targets
=============================

The targets are the requirements' figures and are measured as listed below, on the 256-byte dual
build unless stated.

==========================  ===========  ============================================================
Target                      Figure       Conditions and method
==========================  ===========  ============================================================
efficiency, Formats 3 to 6  99% or more  both stacks saturated, parity on (N = 1), no bit errors,
                                         8 lclk channel latency each way. Share of RDI bytes in a
                                         steady-state window that carry first-transmission
                                         payload, a 256-byte payload flit counting 256 bytes
efficiency, Format 2        93% or more  the same, a Format 2 flit counting 64 bytes
FDI to RDI latency          4 lclk       Format 6, link empty, handshake edge to handshake edge
RDI to FDI latency          6 lclk       Format 6, link empty, handshake edge to handshake edge
goodput with errors         85% or more  one flit in 1,000 corrupted by one to three bits, 100-lclk
                            of the       round trip, Formats 6 and 3. Delivered payload per lclk
                            error-free   against the same run without errors. Format 2 reported
==========================  ===========  ============================================================

Format 2 at a 100-lclk round trip is limited by the 254-number window to about 2.5 flits per lclk,
so its goodput is near 79% by calculation, and a miss there is listed as a known issue with that
reason.

8. Regression
=============

CI runs ``make lint``, ``make test`` and ``make elab`` on every change. Once every unit runs at the
top level it adds ``make coverage`` (90% of lines and branches, every exclusion with a reason, and
the cover points of section 6), ``make formal`` (section 5) and ``make mutants`` (30 one-line RTL
faults drawn once across the units, each run against the test named in the mutant table, at most
two survivors waived with a reason). A check that cannot run fails.
