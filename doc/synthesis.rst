====================================
Bankstown-D2D Synthesis and Timing
====================================

1. Design and Conditions
========================

The adapter is synthesized as one flat block on the ASAP7 PDK at the slow corner, with the RVT
standard cells and their SS NLDM Liberty files, against lclk at 360 MHz (2778 ps), or at 500 MHz
(2000 ps) in the 512-byte builds. The retry buffer banks are the fakeram7_256x256 and
fakeram7_64x256 macros, taken from their own Liberty files. Their simulation models in
``rtl/common`` are left out of the synthesis file list, so the netlist instantiates the macros as
cells. Registers keep their polarity so that the netlist can be checked for equivalence. The
platform's don't-use cells (``*x1p*``, ``*xp*``, ``SDF*`` and ``ICG*``) are not used, and arrays
are built from flops only up to 4,096 bits.

The builds below are synthesized. The dual build is the full-size design on which the targets are
measured. The single, narrow and quad builds are the single-stack variant and two corners of the
parameter range. The wide build is the dual build at 512 bytes (section 11).

=======  ======  =========  =======  ===========  =======  ==========================
Build    STACKS  RDI_BYTES  MODULES  RETRY_DEPTH  Period   Target
=======  ======  =========  =======  ===========  =======  ==========================
dual     2       256        1        128          2778 ps  ``make synth``
single   1       256        1        128          2778 ps  ``make synth-corners``
narrow   2       64         1        192          2778 ps  ``make synth-corners``
quad     2       256        4        128          2778 ps  ``make synth-corners``
wide     2       512        1        192          2000 ps  ``make synth-wide``
=======  ======  =========  =======  ===========  =======  ==========================

``make synth`` runs ``make synth-dual``, and ``make synth-corners`` runs the single, narrow and
quad builds. Each build can also be run alone as ``make synth-NAME``. Reports and netlists are
written under ``build/synth``. A run fails when its worst setup slack is negative or when no path
is timed.

2. Results
==========

The table below gives the figures of each build at the slow corner, each measured by the make
target in its row on the commit in its last column. The worst setup slack is taken from the timing
report, on estimated wires and an ideal clock, and the target of that column is 0 ps or more. The
layout estimate adds a clock tree, buffers at the ports and buffers on wide nets. Cells include the
RAM macros. An entry marked "not recorded" was printed by the run but is not in its kept summary.

=======  =======================  ============  ============  ============  ============  ======  =======
Build    Target                   Cells         Worst setup   TNS (ps)      Layout        Met     Commit
                                                slack (ps)                  estimate
                                                                            slack (ps)
=======  =======================  ============  ============  ============  ============  ======  =======
dual     ``make synth``           523,409       110.4         0             4             yes     c811daa
single   ``make synth-single``    422,368       22.6          0             16            yes     c811daa
narrow   ``make synth-narrow``    241,209       212.6         0             20            yes     c811daa
quad     ``make synth-quad``      535,321       100.9         0             16            yes     c811daa
wide     ``make synth-wide``      1,392,937     -255.1        -60,761.2     17            no      c811daa
=======  =======================  ============  ============  ============  ============  ======  =======

The four builds at 360 MHz meet their clock at ideal clocks, the single build with the least
margin. The wide build misses 500 MHz and is listed in doc/known_issues.rst, section 5. The
one-stack wide build (``make synth-wide_single``) gave -189.8 ps with a total of -23,518.6 ps on
the same commit, and its latest path runs from the input rdi_pl_sb_ready into the handshake timer
of bkd_lsm_stack. The constraints are those of the head of the repository.

Synthesis spends time that a path does not need on smaller cells, so the layout estimate of the
worst path stays small by design and can move by a hundred picoseconds or more between runs of
slightly different RTL. The slack at ideal clocks is the figure that decides a run.

3. Worst Paths
==============

The latest path of each build at ideal clocks is listed below, as measured by the target of
section 2 on commit c811daa.

=======  ======================================  ======================================  ============
Build    Start                                   End                                     Slack (ps)
=======  ======================================  ======================================  ============
dual     u_retx.u_buf.rtx_rd_load_r1             u_retx.u_buf.rtx_fifo_count_q[1]        110.4
single   u_txpack.u_f2.f2_head_q[3]              u_parity.u_tx_win.win_acc_q[40]         22.6
narrow   u_rxseq.u_ack.rxs_ack_valid_q           u_arb.arb_data_q[183]                   212.6
quad     u_retx.u_buf.rtx_rd_load_r1             u_retx.u_buf.rtx_fifo_count_q[1]        100.9
wide     u_retx.u_buf.rtx_rd_load_r1             u_retx.u_buf.rtx_fifo_count_q[1]        -255.1
=======  ======================================  ======================================  ============

In the dual and quad builds the worst path runs inside the retry buffer, from the replay read
load to the prefetch count, and in the single build from the Format 2 packer's head position to
the parity window's fold. The replay lane's stack and protocol identifier are read from the side
table for both read candidates, and the registered load flag picks the result, so that the flag's
fan-out does not stand ahead of the 256-entry read on the arbiter's data path. The prefetch queue writes every read beat
at its write pointer, so the arbiter's take moves only the pointers and does not gate the enables
of the queue's flops. The parity slot masks have registers of their own, apart from the window
classes that also drive the parity fold, so the fold's fan-out stays off the lane selects of the
packer and the unpacker.

The receive sequence check (u_rxseq) evaluates up to four Format 2 flits in one stage. It
compares every header and L with registered windows of the values that the expected number can
take after the flits ahead, so that no subtract is on the path and only small selects ripple from
lane to lane. The registered distance that E moved in the last group (rxs_delta_q) picks the
windows of the current E before the compares, from registers alone, so a header or L meets one set
of compares and no select after them. The first-error log registers the failing lanes and their
headers and selects the header of the first failing lane one lclk later, with the CRC and overflow
events delayed by the same lclk, so that the select is not at the end of the lane chain. In the unpacker's Format 2 logic the
beat strobe, which carries dp_run to several hundred loads, only enables the registers and gates
the outputs, and the fill counts (fill_left_q) are kept apart from one another. The retry buffer
finds its last replay read from the remaining distance, ahead of the late load select, and each
stack's Active flag is a register of its own (bkd_lsm_stack), because it gates the arbiter and the
FDI queue.

4. Constraints
==============

The constraints are in ``syn/bkd_adapter.sdc`` and use OpenROAD's SDC commands, so the layout can
read them unchanged. Every FDI, RDI, sideband and APB port is taken to meet a register of the
neighbouring block in the same clock, which uses 30% of the period outside the adapter. The
period is 2778 ps unless the environment variable LCLK_PERIOD_PS gives another, which make sets
to 2000 ps for the 512-byte builds, so one file serves both clocks and the maximum port delays
follow the period. The values are listed below.

======================  =========  ============  ==============================================
Constraint              360 MHz    500 MHz       Applies to
======================  =========  ============  ==============================================
Clock period            2778 ps    2000 ps       lclk
Setup uncertainty       50 ps      50 ps         lclk
Hold uncertainty        20 ps      20 ps         lclk
Input delay, maximum    833.4 ps   600 ps        every input but lclk and lrst_n
Input delay, minimum    50 ps      50 ps         every input but lclk and lrst_n
Output delay, maximum   833.4 ps   600 ps        every output
Output delay, minimum   -20 ps     -20 ps        every output
Driving cell            BUFx2      BUFx2         every input but lclk and lrst_n
Load                    2 fF       2 fF          every output
======================  =========  ============  ==============================================

5. Timing Exceptions
====================

The constraints hold the two exceptions below, both on the reset. No data path carries an
exception.

===========================================  =================================================
Exception                                    Reason
===========================================  =================================================
False path from lrst_n                       lrst_n asserts asynchronously and is released
                                             through the two-flop synchronizer bkd_rst_sync,
                                             so it has no timing relation to lclk at the pin.
False path to every asynchronous set and     Synthesis leaves the synchronized reset as one
clear pin, before placement only             unbuffered net to every set and clear pin and
                                             apb_pready, so recovery on it has no meaningful
                                             delay. The exception is left out when the
                                             environment variable RESET_NET_BUFFERED is 1.
===========================================  =================================================

Note that the synchronized reset also drives apb_pready, because the APB port accepts no transfer
while the registers are in reset. Until the layout buffers it, this net is the worst of the nets
over the library's slew and capacitance limits. The layout repairs these limits, and synthesis
leaves them.

5.1 Reset Release
-----------------

The release of the synchronized reset runs from the second synchronizer stage over one net to
every set and clear pin of the adapter. Recovery and removal on that net are timed in the
segments below.

==============================  ====================  ===========================================
Segment                         Run                   Timing
==============================  ====================  ===========================================
bkd_rst_sync to the clears of   ``make reset-tree``   Recovery and removal at WC, on a placed
all units, as one net                                 model of the net after buffering (below)
rst_n port of a unit to its     ``make pnr-NAME``     Recovery and removal at WC and BC after
clears                                                routing, from the rst_n arrival of
                                                      section 8.3
bkd_rst_sync to each unit's     none                  Not timed, because the adapter is laid
rst_n port on the adapter                             out unit by unit and not as one block
layout
==============================  ====================  ===========================================

``make reset-tree`` takes the set and clear pins that the net reaches in the netlist of ``make
synth`` and places a flop for each, of the same cell and pin, on an even grid over a square die
of the netlist's cell area at 45% utilization. The two synchronizer stages are placed at the
middle of the die. The router's design repair then buffers the net, and recovery and removal are
timed at WC with ideal clocks and wires estimated from the placement, under
``syn/bkd_reset_tree.sdc``. The model keeps the number and kind of sinks and the size of the die,
but not the places of the units' flops, the clock tree skew or the BC corner. The run fails on a
negative recovery or removal slack.

The table below gives the result of ``make reset-tree`` on the netlist of ``make synth``.

==============================  ==========  =======
Figure                          Value       Commit
==============================  ==========  =======
Buffers added                   300         c811daa
Recovery slack                  1,965 ps    c811daa
Removal slack                   222 ps      c811daa
==============================  ==========  =======

The unit layouts take rst_n to arrive between 50 ps and 833.4 ps after the clock (section 8.3).
No run compares the arrivals of the model with that window.

6. Logic Arranged for Timing
============================

The places below hold logic whose form follows from a late input, so that the arbiter, the packer
and the registers do not wait for it (besides those of section 3). Each gives the same outputs in
every cycle as the plain form, apart from the transmit queue entries noted below. For bkd_retx_ctl
this holds while fewer than 255 flits are unacknowledged, which the window limit of 254 ensures.

* bkd_retx_ctl keeps the newest unacknowledged number (normalized, 0 to 254) in a register
  beside the last acknowledged one. An Ack or Nak is placed in the window by comparing it with
  the two ends, which keeps the sequence-distance subtract off the replay decision that the
  arbiter's select uses in the same cycle.
* bkd_parity_win classes the next beat's lanes (data, parity, last slot, group) for both the held
  and the advanced window position, and the packer's load signal only selects between them.
* bkd_csr_cnt increments the upper bits of each counter from the register alone, and the carry
  out of the low bits, which add the late event count, selects the result.
* bkd_retx_buf forms whether its prefetch queue is empty after this cycle for both values of the
  arbiter's take and lets the take pick one. The queue's empty flag has a register of its own,
  because it selects the queue head across the whole beat, and the bank of each replay lane is a
  one-hot select registered with the read.
* bkd_fdi_txq writes every entry within a beat of the write index on a transfer, so that the count
  of kept Format 2 lanes, which the protocol identifiers at the ports decide, stays off the
  enables. Entries past the kept lanes are free by the ready rule and take data that is never
  read.

7. Not Run
==========

The following were not run on commit c811daa:

* layout of the adapter as one block, and with it the timing of paths that cross units other
  than by the budgets of section 8.3, and of the reset release from bkd_rst_sync to the units'
  rst_n ports,
* layout of bkd_retx, bkd_txpack and bkd_rxunpack at the dual build's parameters (section 8.1),
* layout of the second bkd_fdi instance (STACK_ID = 1),
* layout of the units of the wide build but bkd_lsm (``make pnr-wide``, section 11),
* hold timing and fast-corner timing of the adapter as a whole, which synthesis does not check
  and the layout covers unit by unit only,
* DRC and LVS beyond the router's own check, and power and IR drop.

8. Layout
=========

The adapter is laid out unit by unit, because the dual build holds about 500,000 cells. Each unit
instance of ``bkd_adapter`` is synthesized alone with the libraries and rules of section 1, then
placed, given a clock tree, routed and extracted by OpenROAD-flow-scripts on the ASAP7 platform.
All units share one configuration (``syn/pnr/config.mk``) and one set of constraints
(``syn/pnr/bkd_unit.sdc``). The routed design is timed after extraction at the slow corner WC
(SS, 0.63 V, 100 C) and at the fast corner BC (FF, 0.77 V, 25 C), each on its own, with the clock
tree propagated. The routed netlist is then proved equivalent to the unit's RTL. The slack that
synthesis reports, at ideal clocks, does not decide whether a unit passes, and the routed timing
does.

``make pnr`` runs every unit in turn, and ``make pnr-NAME`` runs one (``make pnr-retx``). Results
are written under ``build/pnr/NAME``. The unit is synthesized on every call. Its layout is kept
when the netlist, the constraints, the layout settings, the layout scripts and the period all
match those of the layout on disk, and is made again otherwise. The checks and the equivalence
proof run on every call. A unit passes when all of the following hold, and a report that is
missing or cannot be read fails it:

* every net with two or more pins has wires in the final DEF, and the router reports none
  unrouted,
* the detailed router ends with no DRC violation,
* every port but lclk carries a minimum and a maximum delay in the routed constraints,
* the worst setup and hold slack are 0 ps or more at WC and at BC,
* the equivalence check of the routed netlist against the RTL ends with a proof.

8.1 Units
---------

The units and the parameters at which they are laid out are listed below. A unit whose netlist at
the dual build's parameters passes 40,000 cells is laid out at the largest RDI_BYTES that stays
below that size, from the same configuration and constraints. bkd_retx, bkd_txpack and
bkd_rxunpack are reduced. bkd_fdi is the exception to the rule. Its queues hold the same number of
bytes at every RDI_BYTES, so it is laid out whole. Of the two bkd_fdi instances, the one with
STACK_ID = 0 is laid out, and the other differs in that constant only. The cell counts are those
of the unit's synthesis in ``make pnr`` on commit f3cd572.

============  ===========================================  ===========  ==========
Unit          Parameters laid out                          Cells        Reduced
============  ===========================================  ===========  ==========
bkd_lsm       STACKS=2 LCLK_KHZ=360000                     1,327        no
bkd_pex       STACKS=2 MODULES=1 LCLK_KHZ=360000           870          no
bkd_csr       RDI_BYTES=256 MODULES=1 RETRY_DEPTH=128      1,594        no
              STACKS=2
bkd_parity    RDI_BYTES=256 MODULES=1                      4,827        no
bkd_rxseq     STACKS=2                                     9,417        no
bkd_arb       RDI_BYTES=256 STACKS=2                       26,553       no
bkd_txfmt     RDI_BYTES=256                                20,030       no
bkd_retx      RDI_BYTES=128 RETRY_DEPTH=128 STACKS=2       22,715       yes
bkd_txpack    RDI_BYTES=64                                 30,119       yes
bkd_rxunpack  RDI_BYTES=64                                 44,325       yes
bkd_fdi       RDI_BYTES=256 STACK_ID=0                     93,532       no
============  ===========================================  ===========  ==========

At 128 bytes bkd_retx keeps four of the eight RAM macros of the dual build. Note that bkd_rxunpack
takes 44,325 cells at 64 bytes, above the 40,000 of the rule. No smaller RDI_BYTES exists, so it
is laid out at 64 bytes. The reset synchronizer (bkd_rst_sync) and the parity error count
(bkd_popcount) at the top level are a few cells each and are not laid out on their own.

8.2 Floorplan
-------------

Most units have thousands of port bits (more than 8,000 in bkd_arb), more than the edge of a die
sized by cell area can hold. The die is therefore square, and its side is the larger of the side
at 45% utilization and the side whose edge holds every port bit at 0.035 um each. Pins are placed
on M4 and M6 on the left and right edges and on M5 and M7 on the top and bottom, one track apart.
The core is 2 um inside the die, and placement density is 0.60. Hold is repaired to 10 ps beyond
the constraint, so that the slack after extraction stays positive. The RAM macros of bkd_retx
(fakeram7_256x256 and fakeram7_64x256) are placed by the flow's macro placer with a halo of 2 um.

8.3 Constraints
---------------

The unit constraints take the clock, uncertainty, port delay, drive and load values of section 4.
They differ from the adapter's constraints in three points.

* Port delays count from the clock at a register of the unit (``-reference_pin``), not from lclk
  at the port. Inside the adapter, the register of the neighbouring unit that launches or
  captures the data is on the same clock tree. Counted from the port, every input bit would need
  a hold buffer as long as the tree.
* The unit's rst_n is timed like the other inputs, with no exception, because inside the adapter
  it is driven by the register of bkd_rst_sync. Recovery and removal are timed inside the unit,
  on the unit's own buffered reset net, from an rst_n arrival of 833.4 ps at most and 50 ps at
  least after the clock at a register of the unit.
* Each unit port is budgeted with 30% of the period outside the unit, as an adapter port is. A
  path through logic in two units, such as the arbiter's select on the retry buffer's replay
  decision, is therefore checked in two parts against budgets that were not derived from that
  path. The unit results do not time such a path as a whole.

The unit constraints hold no timing exception.

8.4 Results
-----------

The table below gives the layout of each unit, measured by ``make pnr`` on commit f3cd572, and for
bkd_lsm, bkd_retx and bkd_txpack, whose RTL changed after it, by ``make pnr-NAME`` on commit
c811daa. Cells
are the standard cells after layout, with buffers, tap and tie cells and without fill cells. Area
is the area of the standard cells and macros in square micrometres, and utilization is that area
over the core area. Routed nets counts the nets with wires. The nets without wires have one pin
only, such as an input bit that the unit does not read.

============  =======  ======  ======  ===========  ==================  ===  ===========  =======
Unit          Cells    Macros  Area    Utilization  Routed nets         DRC  Equivalence  Commit
============  =======  ======  ======  ===========  ==================  ===  ===========  =======
bkd_lsm       1,784    0       208     50%          1,706 of 1,715      0    proved       c811daa
bkd_pex       1,242    0       155     53%          1,210 of 1,210      0    proved       f3cd572
bkd_csr       2,036    0       254     50%          2,014 of 2,031      0    proved       f3cd572
bkd_parity    6,329    0       562     22%          6,292 of 10,277     0    proved       f3cd572
bkd_rxseq     15,329   0       1,794   59%          16,857 of 16,857    0    proved       f3cd572
bkd_arb       38,199   0       4,404   56%          43,308 of 43,314    0    proved       f3cd572
bkd_txfmt     27,457   0       3,538   53%          28,544 of 33,628    0    proved       f3cd572
bkd_retx      31,753   4       14,652  47%          30,201 of 30,210    0    proved       c811daa
bkd_txpack    36,769   0       4,775   50%          36,609 of 36,614    0    proved       c811daa
bkd_rxunpack  56,057   0       7,440   51%          54,779 of 58,868    0    proved       f3cd572
bkd_fdi       110,796  0       14,530  49%          111,775 of 111,779  0    proved       f3cd572
============  =======  ======  ======  ===========  ==================  ===  ===========  =======

The worst slack of each check after extraction is given below, in picoseconds, from the same
run. The total negative slack was 0 ps for every check at both corners in every unit, so every
unit meets setup and hold at WC and BC.

============  ============  ===========  ============  ===========  =======
Unit          WC setup      WC hold      BC setup      BC hold      Commit
============  ============  ===========  ============  ===========  =======
bkd_lsm       652.4         21.7         865.5         18.3         c811daa
bkd_pex       562.8         43.8         822.7         21.4         f3cd572
bkd_csr       528.9         42.1         804.2         22.3         f3cd572
bkd_parity    519.2         27.0         799.5         25.2         f3cd572
bkd_rxseq     639.7         35.5         1,292.3       9.4          f3cd572
bkd_arb       149.0         36.0         620.5         14.8         f3cd572
bkd_txfmt     764.1         36.5         1,345.0       14.9         f3cd572
bkd_retx      142.0         54.9         613.0         14.7         c811daa
bkd_txpack    256.9         35.3         658.9         12.1         c811daa
bkd_rxunpack  564.6         20.2         865.1         10.5         f3cd572
bkd_fdi       715.1         45.8         943.7         15.6         f3cd572
============  ============  ===========  ============  ===========  =======

The smallest setup margin is that of bkd_retx, 142.0 ps at WC.

The equivalence check compares the routed netlist, without fill and tap cells, with the unit's
RTL. The RAM macros are compared at their pins. Registers are matched freely, not one to one,
and every start state of the netlist is shown to act as some start state of the RTL. Glitches and
clock crossings are not covered by the proof.

9. Equivalence of the Synthesized Netlist
=========================================

``make eqcheck`` proves the synthesized netlist of the dual build equal to the RTL. The netlist is
synthesized once more with the inner stages of synthesis written out as hints for the checker.
The stages leave the netlist as it is, and the target fails unless this netlist is byte for byte
the one that ``make synth`` writes and ``make gl`` simulates. The reference is the RTL of the dual
build read flat, with the retry buffer RAMs kept as macros and compared at their pins. lclk is the
only clock. Registers need not pair one to one, but every power-up state of the netlist must act
as some power-up state of the RTL. An X in the reference, which the default arms of some case
statements leave, may take any value in the netlist. The run has a wall-clock budget of 3,600 s
and passes only when the checker ends with a proof, so a difference, a refused input and a run
that ends without an answer all fail it.

The check does not look for pulses on clocks and clears. With that rule on, the checker gives no
answer, because the last flop of the reset synchronizer, which drives every clear, has no partner
of its own in the reference. Since lclk is the only clock, no clock crossing goes unchecked.

The result is given below. The checker time and memory are those of the checker alone, and the
target time includes both syntheses.

==================  =======  ===========  ============  ===========  ===========
Target              Result   Checker      Peak memory   Target       Commit
                             time (s)                   time (s)
==================  =======  ===========  ============  ===========  ===========
``make eqcheck``    proved   919          9.1 GB        1,127        c811daa
==================  =======  ===========  ============  ===========  ===========

10. Sign-off Run
================

``make signoff`` runs each of its steps as its own make call, in order, and runs every step even
after one fails. On commit c811daa the same steps were run as separate make calls in three
sequences side by side, with ``make pnr-NAME`` for the three units whose RTL changed after commit
f3cd572, and the results are given below. The machine was shared with other runs, so the times are
not those of an idle machine.

==================  =======================================  =======  ========  =======
Step                What it ran                              Result   Time (s)  Commit
==================  =======================================  =======  ========  =======
synth               ``make synth`` (dual build)              pass     163       c811daa
synth-single        single build                             pass     149       c811daa
synth-narrow        narrow build                             pass     43        c811daa
synth-quad          quad build                               pass     100       c811daa
synth-wide          wide build                               fail     365       c811daa
synth-wide_single   one-stack wide build                     fail     246       c811daa
gl                  ``make gl``                              pass     31        c811daa
gl-reset            ``make gl-reset``                        pass     3         c811daa
reset-tree          ``make reset-tree``                      pass     3         c811daa
eqcheck             ``make eqcheck``                         pass     1,127     c811daa
pnr-NAME            ``make pnr-lsm``, ``pnr-retx``,          pass     642       c811daa
                    ``pnr-txpack``
pnr-NAME            ``make pnr``, all 11 units               pass     849       f3cd572
pnr-wide-NAME       ``make pnr-wide-lsm``                    pass     84        c811daa
==================  =======================================  =======  ========  =======

The other eight units keep their layouts of commit f3cd572, and their RTL has changed since only in
logic generated at 512 bytes. The failures are the setup misses of the wide builds in section 2.
``make gl`` runs gl_crc_errors_dual, the test of tb_crc_errors_dual (both stacks, 400 flits, CRC
errors and replays), on the netlist of ``make synth`` and on the RTL, and passes when the two logs
are equal. ``make gl-reset`` starts the netlist from X, holds the reset for the minimum of the
interface specification and passes when every control output is known on the 32 edges after the
release. Both used the netlist of ``make synth`` without synthesizing it again.

11. The Wide Build
==================

The wide build (STACKS = 2, RDI_BYTES = 512, MODULES = 1, RETRY_DEPTH = 192) runs lclk at 500 MHz.
``make synth-wide`` synthesizes it with the libraries and rules of section 1 and the constraints
of section 4 at 2000 ps, and its figures are in section 2. ``make pnr-wide`` lays out its units by
the method of section 8, from the same configuration and unit constraints at 2000 ps. The layouts
are written under ``build/pnr-wide/NAME`` and pass on the conditions of section 8.

The units and the parameters at which ``make pnr-wide`` lays them out are listed below. A unit
whose netlist at 512 bytes passes 40,000 cells is laid out at the largest RDI_BYTES that stays
below that size, and at 64 bytes where no width does. bkd_fdi is laid out whole at 512 bytes,
because its queues grow at that width and no width brings it below 40,000 cells. bkd_lsm and
bkd_pex have no RDI_BYTES parameter. The unit cell counts on which these widths rest were not
measured on the present RTL.

============  ===========================================  ==========
Unit          Parameters laid out                          Reduced
============  ===========================================  ==========
bkd_lsm       STACKS=2 LCLK_KHZ=500000                     no
bkd_pex       STACKS=2 MODULES=1 LCLK_KHZ=500000           no
bkd_csr       RDI_BYTES=512 MODULES=1 RETRY_DEPTH=192      no
              STACKS=2
bkd_parity    RDI_BYTES=512 MODULES=1                      no
bkd_rxseq     RDI_BYTES=512 STACKS=2                       no
bkd_txfmt     RDI_BYTES=512                                no
bkd_arb       RDI_BYTES=256 STACKS=2                       yes
bkd_retx      RDI_BYTES=128 RETRY_DEPTH=192 STACKS=2       yes
bkd_txpack    RDI_BYTES=64                                 yes
bkd_rxunpack  RDI_BYTES=64                                 yes
bkd_fdi       RDI_BYTES=512 STACK_ID=0                     no
============  ===========================================  ==========

Note that the four reduced units are laid out without the logic that exists only at S = 8, so
that logic is timed at 500 MHz only by the synthesis of the wide build. ``make pnr-wide`` was not
run on the present RTL but for bkd_lsm (``make pnr-wide-lsm`` on commit c811daa: 1,807 cells,
routed with no DRC violation, WC setup 263.1 ps and hold 30.7 ps, BC setup 575.1 ps and hold
20.4 ps, proved equal), so no other unit of the wide build has a layout on it.
