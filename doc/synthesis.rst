====================================
Bankstown-D2D Synthesis and Timing
====================================

1. Design and Conditions
========================

The adapter is synthesized as one flat block on the ASAP7 PDK at the slow corner, with the RVT
standard cells and their SS NLDM Liberty files, against lclk at 360 MHz (2778 ps), or at 500 MHz
(2000 ps) in the 512-byte builds. The retry
buffer banks are the fakeram7_256x256 and fakeram7_64x256 macros, taken from their own Liberty
files. Their simulation models in ``rtl/common`` are left out of the synthesis file list, so the
netlist instantiates the macros as cells. Registers keep their polarity so that the netlist can be
checked for equivalence. The platform's don't-use cells (``*x1p*``, ``*xp*``, ``SDF*`` and
``ICG*``) are not used, and arrays are built from flops only up to 4,096 bits.

The builds below are synthesized. The dual build is the full-size design on which the targets are
measured. The single, narrow and quad builds are the single-stack variant and two corners of the
parameter range. The wide build is the dual build at 512 bytes, which runs lclk at 500 MHz
(2000 ps), and its figures are given in section 12.

=======  ======  =========  =======  ===========  =======  ==========================
Build    STACKS  RDI_BYTES  MODULES  RETRY_DEPTH  Period   Target
=======  ======  =========  =======  ===========  =======  ==========================
dual     2       256        1        128          2778 ps  ``make synth``
single   1       256        1        128          2778 ps  ``make synth-corners``
narrow   2       64         1        192          2778 ps  ``make synth-corners``
quad     2       256        4        128          2778 ps  ``make synth-corners``
wide     2       512        1        192          2000 ps  ``make synth-wide``
=======  ======  =========  =======  ===========  =======  ==========================

Each build can also be run alone as ``make synth-NAME``. Reports and netlists are written under
``build/synth``. A run fails when its worst setup slack is negative or when no path is timed.

2. Results
==========

The figures of this section and of sections 3, 8.4, 9 and 10 were measured on commit 88f42d6,
whose RTL differs from release 1.0 in bkd_rxunpack, bkd_arb, bkd_txpack, bkd_lsm, bkd_pex and
``rtl/include/bkd_defs.vh``. Every step ran once, in one ``make signoff`` call (section 10). The
release RTL differs from that commit only in the Format 2 credit of bkd_txpack_f2, and the steps
that it changes were run again on it (section 11). Section 11 gives the figures that stand for
the release.

The table below gives the figures of each build at the slow corner, each measured by the make
target in its row. ``make synth`` runs ``make synth-dual``, and ``make synth-corners`` runs the
other three. Area is in square micrometres and includes the macros. The worst setup slack is
taken from the timing report, on estimated wires and an ideal clock. The layout estimate adds a
clock tree of about 270 ps of latency and buffers at the ports and on wide nets. The target of
every column of slack is 0 ps or more.

=======  ======================  =======  ======  ======  ======  ============  ============  ========
Build    Target                  Cells    Flops   Macros  Area    Worst setup   Layout        TNS (ps)
                                                                  slack (ps)    estimate
                                                                                slack (ps)
=======  ======================  =======  ======  ======  ======  ============  ============  ========
dual     ``make synth-dual``     517,697  84,419  8       97,154  95            7             0
single   ``make synth-single``   422,847  63,688  8       83,812  41            15            0
narrow   ``make synth-narrow``   242,728  63,926  6       56,173  186           42            0
quad     ``make synth-quad``     507,189  84,921  8       97,962  83            18            0
=======  ======================  =======  ======  ======  ======  ============  ============  ========

All four builds meet 360 MHz at the slow corner. The latest path of each build is listed below,
once at ideal clocks and once by the layout estimate.

=======  ==============  ==============================  ======================================  ==========
Build    Timing          Start                           End                                     Slack (ps)
=======  ==============  ==============================  ======================================  ==========
dual     ideal clock     u_rxseq.u_ack.rxs_ack_valid_q   u_arb.arb_seq_q                         95
dual     layout          u_txpack.txp_f2                 u_parity.u_tx_win.win_acc_q             7
         estimate
single   ideal clock     apb_paddr                       apb_prdata                              41
single   layout          u_txpack.txp_f2                 u_parity.u_tx_win.win_acc_q             15
         estimate
narrow   ideal clock     u_rxseq.u_ack.rxs_ack_valid_q   u_arb.arb_data_q                        186
narrow   layout          u_arb.arb_sof_q                 u_txfmt.txf_data_q                      42
         estimate
quad     ideal clock     u_rxseq.u_ack.rxs_ack_valid_q   u_arb.arb_protid_q                      83
quad     layout          u_txpack.txp_f2                 u_parity.u_tx_win.win_acc_q             18
         estimate
=======  ==============  ==============================  ======================================  ==========

By the layout estimate the dual, single and quad builds end on the same path, from the packer's
Format 2 flag (txp_f2) into the parity window accumulator. At ideal clocks the worst path of the
dual, narrow and quad builds starts at the receive Ack register (rxs_ack_valid_q) and ends in the
arbiter's flit registers. In the single build it is the APB read from apb_paddr to apb_prdata.
Such a path from an input to an output has 40% of the period inside the adapter, because the port
budgets of section 4 take 30% outside it at each end. The release RTL gave 50, 98, 228 and 178 ps
at ideal clocks and 3, 20, 98 and 21 ps by the layout estimate in the four builds.

The Format 2 datapath (the packer's word rotator and six-way residue writes, the lane selection of
the arbiter, one CRC per lane in the formatter and the unpacker's Format 2 grid and realignment)
raised the dual build's area from about 70,000 to about 97,000 square micrometres. The split of the
flops among the units was not measured again.

Synthesis spends time that a path does not need on smaller cells, so the layout estimate of the
worst path stays small by design and can move by a hundred picoseconds or more between runs of
slightly different RTL. While the Format 2 datapath was closed, runs of nearly the same RTL gave
-145 to +18 ps in the dual build, and each failing path was fixed in the RTL. Its estimate for a
build aimed at speed leaves about 686 ps to spare, and that is the margin to compare against the
layout.

3. Worst Paths
==============

The worst path of each kind in the dual build is listed below, as measured by ``make synth-dual``
on commit 88f42d6. Slacks are layout estimates.

=================  =====================  ===========================  ========================================  ==========
Kind               Start                  End                          Logic                                     Slack (ps)
=================  =====================  ===========================  ========================================  ==========
register-register  u_txpack.txp_f2        u_parity.u_tx_win            Format 2 flag of the packer into the      7
                                          .win_acc_q                   parity slot classes, window accumulate
register-output    u_fdi.u_rxq read       fdi_pl_data                  receive FIFO read select                  173
                   pointer
input-output       apb_paddr              apb_prdata                   register address decode and read select   185
input-register     fdi_lp_protid          u_fdi.u_txq entry            transmit queue lane check and write       573
=================  =====================  ===========================  ========================================  ==========

The receive sequence check (u_rxseq) evaluates up to four Format 2 flits in one stage. It
compares every header and L with registered windows of the values that the expected number can
take after the flits ahead, so that no subtract is on the path and only small selects ripple from
lane to lane. The registered distance that E moved in the last group picks the windows of the
current E before the compares, from registers alone, so a header or L meets one set of compares
and no select after them. At ideal clocks the worst path of the unit in the dual build runs from
a received header (rxu_out_hdr_u3) to the last-number register (rxs_last_q) at +127 ps. In the
single build it runs from the registered distance (rxs_delta_q) to the first-error log
(rxs_err_hdr_q) at +115 ps. In the narrow and quad builds no register of the unit is among the ten
worst endpoints, so its paths leave more than 208 and 109 ps. The first-error log takes the
header of the first failing lane through a one-hot select rather than a priority chain. In the
unpacker's Format 2 logic the beat strobe, which carries dp_run to several hundred loads, only
enables the registers and gates the outputs, and the fill counts are kept apart from one another,
so the fill count (fill_left_q) is off the worst paths. The retry buffer finds its last replay read
from the remaining distance, ahead of the late load select, and each stack's Active flag is a
register of its own (bkd_lsm_stack), because it gates the arbiter and the FDI queue.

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
clear pin, before placement only             unbuffered net to 2,213 set and clear pins and
                                             apb_pready, so recovery on it has no meaningful
                                             delay. The exception is left out when the
                                             environment variable RESET_NET_BUFFERED is 1.
===========================================  =================================================

Note that the synchronized reset also drives apb_pready, because the APB port accepts no transfer
while the registers are in reset. Until the layout buffers it, this net is the worst of the nets
over the library's limits. In the dual build ``make synth`` finds 1,972 nets over the slew limit
and 4 over the capacitance limit. The layout repairs these limits, and synthesis leaves them.

5.1 Reset Release
-----------------

The release of the synchronized reset runs from the second synchronizer stage over one net to
every set and clear pin of the adapter. Recovery and removal on that net are timed in the
segments below.

==============================  ====================  ===========================================
Segment                         Run                   Timing
==============================  ====================  ===========================================
bkd_rst_sync to the clears of   ``make reset-tree``   Recovery and removal at WC, on a model of
all units, as one net                                 the net after buffering (below)
rst_n port of a unit to its     ``make pnr-NAME``     Recovery and removal at WC and BC after
clears                                                routing, from the rst_n arrival of
                                                      section 8.3
bkd_rst_sync to each unit's     none                  Not timed on a placed adapter, because
rst_n port                                            the adapter is not laid out as one block
==============================  ====================  ===========================================

``make reset-tree`` takes the set and clear pins that the net reaches in the netlist of ``make
synth`` and places a flop for each, of the same cell and pin, on an even grid over a square die
of the netlist's cell area at 45% utilization. The two synchronizer stages are placed at the
middle of the die. The router's design repair then buffers the net, and recovery and removal are
timed at WC with ideal clocks and wires estimated from the placement, under
``syn/bkd_reset_tree.sdc``. The model keeps the number and kind of sinks and the size of the die,
but not the places of the units' flops, the clock tree skew or the BC corner. The run fails on a
negative recovery or removal slack.

The table below gives the result of ``make reset-tree`` on the netlist of ``make synth`` at commit
4d2f427.

==============================  ==========
Figure                          Value
==============================  ==========
Set and clear pins              2,213
Buffers added                   295
Latest arrival at a clear       751 ps
Recovery slack                  2,001 ps
Earliest arrival at a clear     227 ps
Removal slack                   172 ps
Run time                        4 s
==============================  ==========

The latest arrival stays below the 833.4 ps that the unit layouts take for rst_n (section 8.3),
so the two runs together cover the release from the synchronizer to every clear, within the
limits of the model.

6. Logic Arranged for Timing
============================

Three places hold logic whose form follows from a late input, so that the arbiter, the packer
and the registers do not wait for it (besides those of section 3). Each gives the same outputs in
every cycle as the plain form. For bkd_retx_ctl this holds while fewer than 255 flits are
unacknowledged, which the window limit of 254 ensures.

* bkd_retx_ctl keeps the newest unacknowledged number (normalized, 0 to 254) in a register
  beside the last acknowledged one. An Ack or Nak is placed in the window by comparing it with
  the two ends, which keeps the sequence-distance subtract off the replay decision that the
  arbiter's select uses in the same cycle.
* bkd_parity_win classes the next beat's lanes (data, parity, last slot, group) for both the held
  and the advanced window position, and the packer's load signal only selects between them.
* bkd_csr_cnt increments the upper bits of each counter from the register alone, and the carry
  out of the low bits, which add the late event count, selects the result.

7. Not Run
==========

The sign-off run of section 10 covers synthesis of the four builds, the layout of each unit with
its corner timing and routed equivalence, the two netlist runs of the dual build and its
equivalence proof. The following were not run on commit 88f42d6:

* layout of the adapter as one block, of the second bkd_fdi instance and of the three reduced
  units at full size (sections 8.5 and 8.6),
* hold timing and fast-corner timing of the adapter as a whole, which synthesis does not check
  and the layout covers unit by unit only,
* power.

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
are written under ``build/pnr/NAME``. A unit passes when all of the following hold, and a report
that is missing or cannot be read fails it:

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
below that size, from the same configuration and constraints. bkd_fdi is the exception. Its
queues hold the same number of bytes at every RDI_BYTES (76,856 cells at 64 bytes), so it is laid
out whole. Of the two bkd_fdi instances, the one with STACK_ID = 0 is laid out, and the other
differs in that constant only.

============  ===========================================  ============  ============  ==========
Unit          Parameters laid out                          Cells, dual   Cells, laid   Reduced
                                                           build         out size
============  ===========================================  ============  ============  ==========
bkd_lsm       STACKS=2 LCLK_KHZ=360000                     1,153         1,153         no
bkd_pex       STACKS=2 MODULES=1 LCLK_KHZ=360000           868           868           no
bkd_csr       RDI_BYTES=256 MODULES=1 RETRY_DEPTH=128      1,622         1,622         no
              STACKS=2
bkd_parity    RDI_BYTES=256 MODULES=1                      4,799         4,799         no
bkd_rxseq     STACKS=2                                     8,788         8,788         no
bkd_arb       RDI_BYTES=256 STACKS=2                       26,248        26,248        no
bkd_txfmt     RDI_BYTES=256                                21,818        21,818        no
bkd_retx      RDI_BYTES=128 RETRY_DEPTH=128 STACKS=2       42,105        21,678        yes
bkd_txpack    RDI_BYTES=64                                 153,384       30,150        yes
bkd_rxunpack  RDI_BYTES=64                                 70,352        46,550        yes
bkd_fdi       RDI_BYTES=256 STACK_ID=0                     93,542        93,542        no
============  ===========================================  ============  ============  ==========

Cell counts are those of synthesis in ``make pnr`` on commit 88f42d6. The dual-build counts of
the reduced units are those of section 8.5, which were measured before the release. At 128 bytes
bkd_retx keeps four of the eight RAM macros of the dual build. The reset synchronizer
(bkd_rst_sync) and the parity error count (bkd_popcount) at the top level are a few cells each
and are not laid out on their own.

Note that bkd_rxunpack now takes 46,550 cells at 64 bytes, above the 40,000 of the rule. It grew
by about 7,500 cells since the release, with the RTL that holds a realignment candidate until
its follower confirms it. No smaller RDI_BYTES exists, so the unit is still laid out at 64 bytes.

8.2 Floorplan
-------------

Most units have thousands of port bits (8,387 in bkd_arb), more than the edge of a die sized by
cell area can hold. The die is therefore square, and its side is the larger of the side at 45%
utilization and the side whose edge holds every port bit at 0.035 um each. Pins are placed on M4
and M6 on the left and right edges and on M5 and M7 on the top and bottom, one track apart. The
core is 2 um inside the die, and placement density is 0.60. Hold is repaired to 10 ps beyond the
constraint, so that the slack after extraction stays positive. The RAM macros of bkd_retx
(fakeram7_256x256 and fakeram7_64x256) are placed by the flow's macro placer with a halo of 2 um.

8.3 Constraints
---------------

The unit constraints take the clock, uncertainty, port delay, drive and load values of section 4.
They differ from the adapter's constraints in three points.

* Port delays count from the clock at a register of the unit (``-reference_pin``), not from lclk
  at the port. Inside the adapter, the register of the neighbouring unit that launches or
  captures the data is on the same clock tree. Counted from the port, every input bit would need
  a hold buffer as long as the tree. In bkd_rxseq the hold repair then found 2,389 failing
  endpoints, reached its buffer limit and left -69 ps of hold slack at WC.
* The unit's rst_n is timed like the other inputs, with no exception, because inside the adapter
  it is driven by the register of bkd_rst_sync. Recovery and removal are timed inside the unit,
  on the unit's own buffered reset net, from an rst_n arrival of 833.4 ps at most and 50 ps at
  least after the clock at a register of the unit. The net from bkd_rst_sync to that port is
  covered by section 5.1 only.
* Each unit port is budgeted with 30% of the period outside the unit, as an adapter port is. A
  path through logic in two units, such as the arbiter's select on the retry buffer's replay
  decision, is therefore checked in two parts against budgets that were not derived from that
  path. The unit results do not time such a path as a whole.

The unit constraints hold no timing exception.

8.4 Results
-----------

The tables below give the figures of each unit on commit 88f42d6, measured by ``make pnr-NAME``.
The 11 targets ran back to back in the order of PNR_UNITS, as the steps of ``make signoff``, which
are the targets that ``make pnr`` runs. Each run used 3 cores for the flow and 3 threads for
synthesis and equivalence. Cells are the standard cells after layout, with buffers, tap and tie
cells and without fill cells. Area is the area of the standard cells and macros in square
micrometres, and utilization is that area over the core area. Routed nets counts the nets with
wires. The nets without wires have one pin only, such as an input bit that the unit does not
read. Run time is that of the whole target, synthesis and equivalence included, on a machine
shared with other runs (section 10).

============  =======  ======  ======  ===========  ==================  ===  ===========  ============
Unit          Cells    Macros  Area    Utilization  Routed nets         DRC  Equivalence  Run time (s)
============  =======  ======  ======  ===========  ==================  ===  ===========  ============
bkd_lsm       1,446    0       170     50%          1,366 of 1,383      0    proved       94
bkd_pex       1,227    0       154     52%          1,195 of 1,195      0    proved       72
bkd_csr       2,056    0       256     51%          2,024 of 2,041      0    proved       77
bkd_parity    6,187    0       554     22%          6,246 of 10,237     0    proved       148
bkd_rxseq     14,073   0       1,673   58%          15,627 of 15,627    0    proved       159
bkd_arb       37,802   0       4,396   56%          42,912 of 42,916    0    proved       383
bkd_txfmt     29,180   0       3,782   52%          30,224 of 35,255    0    proved       316
bkd_retx      30,090   4       14,535  47%          28,538 of 28,542    0    proved       218
bkd_txpack    36,593   0       4,760   50%          36,428 of 36,432    0    proved       316
bkd_rxunpack  57,588   0       7,637   50%          56,279 of 58,444    0    proved       473
bkd_fdi       112,048  0       14,538  49%          113,026 of 113,030  0    proved       648
============  =======  ======  ======  ===========  ==================  ===  ===========  ============

The 11 targets took 2,904 s in all. The timing of each unit after extraction is given below, in
picoseconds. Each WNS column is the worst slack of one check at one corner, and the TNS column
after it is the total negative slack of the same check. Every unit meets setup and hold at both
corners.

============  ============  ===  ===========  ===  ============  ===  ===========  ===
Unit          WC setup WNS  TNS  WC hold WNS  TNS  BC setup WNS  TNS  BC hold WNS  TNS
============  ============  ===  ===========  ===  ============  ===  ===========  ===
bkd_lsm       690.4         0    30.1         0    883.2         0    19.9         0
bkd_pex       628.6         0    30.0         0    851.5         0    19.5         0
bkd_csr       497.1         0    39.6         0    791.2         0    24.4         0
bkd_parity    648.3         0    81.8         0    864.3         0    27.1         0
bkd_rxseq     210.9         0    37.1         0    1081.3        0    11.5         0
bkd_arb       121.8         0    33.2         0    605.0         0    14.4         0
bkd_txfmt     687.0         0    27.5         0    1305.0        0    12.3         0
bkd_retx      257.0         0    45.3         0    669.5         0    13.8         0
bkd_txpack    276.2         0    46.6         0    668.8         0    13.5         0
bkd_rxunpack  523.6         0    16.5         0    1236.6        0    12.7         0
bkd_fdi       756.4         0    31.6         0    952.8         0    14.5         0
============  ============  ===  ===========  ===  ============  ===  ===========  ===

The smallest setup margin is that of bkd_arb, 122 ps at WC, on the path from txq_count to
txq_pop, which gives the number of blocks taken from the FDI queue in the same cycle. Both ends
are ports, so the path is the arbiter's share of a path that starts and ends in bkd_fdi (section
8.3). bkd_csr, bkd_parity, bkd_rxseq, bkd_txfmt, bkd_retx and bkd_fdi gave the same layout and
timing figures as on the release RTL.

The equivalence check compares the routed netlist, without fill and tap cells, with the unit's
RTL. The RAM macros are compared at their pins. Registers are matched freely, not one to one,
and every start state of the netlist is shown to act as some start state of the RTL. Glitches and
clock crossings are not covered by the proof.

8.5 Units at Full Size
----------------------

The three reduced units were also laid out at the dual build's parameters, outside ``make pnr``,
with the same target and a parameter override, such as ``make pnr-retx
PNR_PARAMS_retx="RDI_BYTES=256 RETRY_DEPTH=128 STACKS=2"``. bkd_retx then holds the eight RAM
macros of the dual build. The figures are given below, in the form of section 8.4. They were
measured before the release, and the bkd_rxunpack row predates its realignment header rule and
its held realignment candidates. The full-size layouts were not run again on the release RTL or
on commit 88f42d6.

============  =======  ======  ======  ===========  ==================  ===  ===========  ============
Unit          Cells    Macros  Area    Utilization  Routed nets         DRC  Equivalence  Run time (s)
============  =======  ======  ======  ===========  ==================  ===  ===========  ============
bkd_retx      64,876   8       29,620  48%          62,069 of 62,073    0    proved       365
bkd_rxunpack  93,352   0       11,475  52%          92,944 of 95,651    0    proved       602
bkd_txpack    200,932  0       25,320  53%          200,345 of 200,348  0    proved       1816
============  =======  ======  ======  ===========  ==================  ===  ===========  ============

============  ============  ===  ===========  ===  ============  ===  ===========  ===
Unit          WC setup WNS  TNS  WC hold WNS  TNS  BC setup WNS  TNS  BC hold WNS  TNS
============  ============  ===  ===========  ===  ============  ===  ===========  ===
bkd_retx      89.4          0    30.9         0    576.3         0    13.9         0
bkd_rxunpack  165.4         0    15.3         0    1042.5        0    10.7         0
bkd_txpack    1.6           0    35.3         0    503.8         0    10.4         0
============  ============  ===  ===========  ===  ============  ===  ===========  ===

At full size the smallest margin of bkd_retx is 89 ps at WC, on the path from rxs_ack_seq to
rtx_replay. This is the replay decision that the arbiter's select uses in the same cycle (section
6), so its other part lies in bkd_arb and the whole path is not timed here. bkd_txpack meets the
clock by 1.6 ps at WC, on the path from txf_valid_f1 to txp_next_data, which feeds bkd_parity.
Its synthesis estimate missed the clock by 20 ps, and the layout's repair closed it. A small
change of the packer or of its budget can open this path again.

8.6 Not Run
-----------

The following were not run:

* layout of the adapter as one block, and timing of paths that cross units other than by the
  budgets of section 8.3,
* the second bkd_fdi instance (STACK_ID = 1),
* DRC and LVS beyond the router's own check, and power and IR drop.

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

The check does not look for pulses on clocks and clears. With that rule on, the run ended without
an answer, because the last flop of the reset synchronizer, which drives every clear, has no
partner of its own in the reference. Since lclk is the only clock, no clock crossing goes
unchecked.

The runs of the check are listed below. Netlists 1 and 3 are those of doc/verification.rst,
section 11, each synthesized from the RTL as it stood at the time. The machine was heavily loaded
during all of them. The wall time is that of the checker alone. The whole ``make eqcheck`` run on
netlist 3 took 1,264 s, because it synthesized the netlist twice, once as ``make synth`` does and
once with the stages. A run with the control rule on and the clocks and clears held to plain
structures (buffers and one synchronizer) was stopped undecided after 1,260 s to free the machine.

============================  =======  ============  ============================  =========  ===========
Target                        Netlist  Control rule  Result                        Wall time  Peak memory
============================  =======  ============  ============================  =========  ===========
``make eqcheck``              1        on            no answer, for the reason     1,853 s    9.0 GB
                                                     given above
the job of ``make eqcheck``,  1        off           proved                        882 s      6.2 GB
run on the same inputs
``make eqcheck``              3        off           proved                        809 s      8.9 GB
``make eqcheck``, sign-off    88f42d6  off           proved                        1,391 s    9.0 GB
============================  =======  ============  ============================  =========  ===========

The last row is the netlist of ``make synth`` on commit 88f42d6 (517,697 cells), checked in the
sign-off run of section 10 after the layouts, with the 8 RAM macros compared at their pins. The
whole target took 1,592 s. The release RTL gave a proof in 1,402 s and 9.0 GB.

10. Sign-off Run
================

The figures of sections 2, 3, 8.4 and 9 come from one ``make signoff`` call on commit 88f42d6,
run with ``nice``. It runs each step below as its own make call, in the order given, and the
layout steps are the targets that ``make pnr`` runs over all 11 units. The machine was shared
with other runs throughout, with a load average between about 8 and 58 on its 8 cores, so the
times are not those of an idle machine. The step times are the summary of ``make signoff``.

==================  =======================================  ======  ===========
Step                What it ran                              Result  Time (s)
==================  =======================================  ======  ===========
synth               ``make synth`` (dual build)              pass    316
synth-single        single build                             pass    499
synth-narrow        narrow build                             pass    101
synth-quad          quad build                               pass    232
pnr-NAME, 11 steps  ``make pnr-NAME`` for each unit of       pass    2,906
                    section 8.4
gl                  ``make gl``                              pass    39
gl-reset            ``make gl-reset``                        pass    4
eqcheck             ``make eqcheck``                         pass    1,592
all                 18 steps                                 pass    5,689
==================  =======================================  ======  ===========

The two netlist runs used the netlist of ``make synth`` (517,697 cells), which was not
synthesized again. Their figures are given below, in the form of doc/verification.rst,
section 11.4.

==================  ============================  ======  ======================================  =========
Target              Run                           Result  Figures                                 Wall time
==================  ============================  ======  ======================================  =========
``make gl``         gl_crc_errors_dual, netlist   pass    400 flits per stack and side            33 s
                                                          delivered, 50 and 52 replays, 159 and
                                                          167 flits corrupted
``make gl``         the same test on the RTL      pass    logs of the two runs equal on all 30    6 s
                                                          lines
``make gl-reset``   gl_reset_dual                 pass    29 of 62 control output bits X at       3 s
                                                          power-up, the reset values of 15
                                                          outputs held at 3 points, 62 bits
                                                          known on 32 edges, data buses X only
                                                          while their valid was 0
==================  ============================  ======  ======================================  =========

11. Runs on the Release RTL
===========================

The release RTL gives the packer a whole-beat Format 2 credit while owed fill holds the credit
back (architecture, section 4.3). Only ``rtl/txpack/bkd_txpack_f2.v`` differs from commit 88f42d6,
so the four syntheses, the layout of bkd_txpack, both netlist runs and the equivalence proof were
run again on it, each as its own make call with ``nice``, on a machine shared with other runs at
load averages of about 30 to 45. The other ten units keep the layout figures of section 8.4,
because their RTL is that of commit 88f42d6.

The synthesis figures are listed below, each against a target of 0 ps or more.

=======  =======================  =======  ======  ============  ============  ======
Build    Target                   Cells    Flops   Worst setup   Layout        Met
                                                   slack (ps)    estimate
                                                                 slack (ps)
=======  =======================  =======  ======  ============  ============  ======
dual     ``make synth``           518,111  84,419  100           18            yes
single   ``make synth-single``    423,139  63,688  -16           18            no
narrow   ``make synth-narrow``    242,728  63,926  186           42            yes
quad     ``make synth-quad``      512,927  84,921  180           2             yes
=======  =======================  =======  ======  ============  ============  ======

The single build misses 360 MHz at ideal clocks by 16 ps. Its worst path runs from the header
register of the unpacker's output (rxu_out_hdr_u3, bit 8) through the sequence check of the lanes
to the error header log of bkd_rxseq_ack (rxs_err_hdr_q). The start register drives ten loads and
an inverter with 22 more at a slew of 288 ps. That path and the RTL of both units are the same as
in commit 88f42d6, where the single build met the clock with 41 ps on another path, so the change
comes from the way synthesis placed the logic, not from the credit. The miss is listed in
doc/known_issues.rst and is not fixed in this release. By the layout estimate the build meets the
clock with 18 ps. The dual build's worst path at ideal clocks is now in the unpacker's residue
(u_rxunpack.u_f2.residue_q), and by the layout estimate it runs from the parity receive window to
the same residue.

The runs of the other steps on the release RTL are listed below.

====================  ================================  ======  =======================================
Target                Run                               Result  Figures
====================  ================================  ======  =======================================
``make pnr-txpack``   bkd_txpack at RDI_BYTES=64        pass    36,563 cells, 36,401 nets routed and
                                                                none unrouted, 0 DRC, WC setup
                                                                258.7 ps, WC hold 49.1 ps, BC setup
                                                                661.6 ps, BC hold 19.5 ps, routed
                                                                netlist proved equal, 565 s
``make gl``           gl_crc_errors_dual, netlist       pass    netlist and RTL logs equal on all 30
                                                                lines
``make gl-reset``     gl_reset_dual                     pass    29 control output bits X at power-up,
                                                                all 62 known on the 32 edges after
                                                                reset, data buses X only while their
                                                                valid was 0
``make eqcheck``      dual netlist against the RTL      pass    equivalent, control rule off as in
                                                                section 9, 1,840 s and 8.9 GB
====================  ================================  ======  =======================================

12. The Wide Build
==================

The wide build (STACKS = 2, RDI_BYTES = 512, MODULES = 1, RETRY_DEPTH = 192) runs lclk at 500 MHz.
``make synth-wide`` synthesizes it with the libraries and rules of section 1 and the constraints
of section 4 at 2000 ps, and ``make pnr-wide`` lays out its units by the method of section 8, from
the same configuration and unit constraints at 2000 ps. The layouts are written under
``build/pnr-wide/NAME`` and pass on the conditions of section 8.

12.1 Synthesis
--------------

``make synth-wide`` was run twice, with ``nice`` on a machine shared with other runs: first on the
first merge of the 512-byte RTL (commit 081af3a), and again after the packer took its own copy of
the parity mask and registered its read positions (commit d30ff29). The figures are listed below,
against a target of 0 ps or more for each slack.

=======  =====================  =========  =======  ======  =======  ============  ============  ======
Build    Target                 Cells      Flops    Macros  Area     Worst setup   Layout        Met
                                                                     slack (ps)    estimate
                                                                                   slack (ps)
=======  =====================  =========  =======  ======  =======  ============  ============  ======
wide     ``make synth-wide``    1,348,303  174,505  16      234,577  -253.9        16            no
wide     ``make synth-wide``    1,352,705  174,603  16      234,037  -237.2        13            no
=======  =====================  =========  =======  ======  =======  ============  ============  ======

The second run is the best figure. It misses 500 MHz at ideal clocks by 237.2 ps, with a total
negative slack of 646,290 ps, and meets it by the layout estimate with 13 ps. Its worst paths now
run inside bkd_rxseq, from the registered lane anchor (u_rxseq.u_decide.rxs_anchor_q) to the CRC
error count, the count of flits since the anchor, the last good number and the error header log
(-237.2 ps to -201.2 ps), and next in bkd_txpack from the Format 2 flag to the residue entries
(-152.5 ps). The fixes left open are a register for each candidate anchor value in bkd_rxseq and
one-hot residue positions in bkd_txpack. The paths of the first run are described below.

The first run misses 500 MHz at ideal clocks by 253.9 ps, with a total negative slack of 768,641 ps,
and the target fails. The log lists the first 5,000 failing endpoints, which is the limit of the
report, so more endpoints fail. By the layout estimate, which buffers the wide nets, it meets the clock
with 16 ps. The worst endpoints at ideal clocks are listed below. Most start at the head of the
packer's Format 2 queue (u_txpack.u_f2.f2_head_q) and end in the parity window accumulator, the
packer's handshake flags, its next RDI data and its Format 2 credit. The next group runs inside
bkd_rxseq, from the registered lane anchor to the CRC error count.

================================  ===================================  ==========
Start                             End                                  Slack (ps)
================================  ===================================  ==========
u_txpack.u_f2.f2_head_q[0]        u_parity.u_tx_win.win_acc_q[15]      -253.9
u_txpack.u_f2.f2_head_q[0]        u_parity.u_tx_win.win_acc_q[33]      -253.5
u_rxseq.u_decide.rxs_anchor_q     u_rxseq.u_ack.rxs_crc_cnt_q[1]       -242.1
u_txpack.u_f2.f2_head_q[0]        u_txpack.txp_hs_q[5]                 -234.0
u_txpack.u_f2.f2_head_q[0]        u_txpack.txp_data_p1                 -230.9
u_txpack.u_f2.f2_head_q[0]        u_txpack.u_f2.f2_credit_q            -230.5
================================  ===================================  ==========

By the layout estimate the latest paths run from the packer's head offset (u_txpack.txp_head_q)
to its handshake flags (16 ps) and to the parity window accumulator (21 ps), and from the lane
anchor of bkd_rxseq to its CRC error count (19 ps). The macro count of 16 is that of the
architecture, section 5, for eight banks of 96 rows. The run took 1,729 s of processor time and
6.2 GB.

12.2 Units of the Wide Build
----------------------------

The units and the parameters at which ``make pnr-wide`` lays them out are listed below. A unit
whose netlist at 512 bytes passes 40,000 cells is laid out at the largest RDI_BYTES that stays
below that size, and at 64 bytes where no width does. bkd_fdi is laid out whole at 512 bytes.
Its transmit queue of 24 blocks and its receive FIFO of 64 blocks exist only at that width, and
no width brings it below 40,000 cells. The cell counts come from synthesis of each unit alone at
2000 ps, with the libraries and rules of section 1, on the unit RTL of the 512-byte work just
before it was merged. bkd_lsm and bkd_pex have no RDI_BYTES parameter.

============  ===========================================  ============  ============  ==========
Unit          Parameters laid out                          Cells at      Cells, laid   Reduced
                                                           512 bytes     out size
============  ===========================================  ============  ============  ==========
bkd_lsm       STACKS=2 LCLK_KHZ=500000                     1,176         1,176         no
bkd_pex       STACKS=2 MODULES=1 LCLK_KHZ=500000           879           879           no
bkd_csr       RDI_BYTES=512 MODULES=1 RETRY_DEPTH=192      1,602         1,602         no
              STACKS=2
bkd_parity    RDI_BYTES=512 MODULES=1                      8,967         8,967         no
bkd_rxseq     RDI_BYTES=512 STACKS=2                       21,378        21,378        no
bkd_txfmt     RDI_BYTES=512                                39,508        39,508        no
bkd_arb       RDI_BYTES=256 STACKS=2                       85,789        27,202        yes
bkd_retx      RDI_BYTES=128 RETRY_DEPTH=192 STACKS=2       92,710        22,461        yes
bkd_txpack    RDI_BYTES=64                                 not run       30,676        yes
bkd_rxunpack  RDI_BYTES=64                                 177,950       47,215        yes
bkd_fdi       RDI_BYTES=512 STACK_ID=0                     227,056       227,056       no
============  ===========================================  ============  ============  ==========

bkd_retx is 43,209 cells at 256 bytes and bkd_txpack 61,616 at 128, so both go one width lower.
The counts of bkd_lsm, and those at the laid-out size of bkd_arb, bkd_retx, bkd_txpack and
bkd_rxunpack, are those of section 12.2, on the RTL before the 512-byte work. bkd_txfmt stays below 40,000 cells by 492, so a
small change of the formatter can move it to 256 bytes. Note that the four reduced units are laid
out without the logic that exists only at S = 8, so that logic is timed at 500 MHz only by the
synthesis of the wide build.

12.3 Layouts of the Wide Build
------------------------------

``make pnr-wide-NAME`` was run on commit 081af3a for the units below, one after another with
``nice``, while the machine was shared at a load average of about 75. All five passed, with no
DRC violation, no unrouted net, a total negative slack of 0 ps at both corners and the routed netlist
proved equal to its RTL.

============  =======  ============  ===========  ============  ===========  ============
Unit          Cells    WC setup WNS  WC hold WNS  BC setup WNS  BC hold WNS  Run time (s)
============  =======  ============  ===========  ============  ===========  ============
bkd_lsm       1,176    194.3         30.0         581.4         19.4         147
bkd_pex       879      337.0         26.0         552.2         18.4         414
bkd_csr       1,581    221.2         43.1         494.5         23.6         174
bkd_parity    8,967    345.0         74.8         554.4         23.1         524
bkd_rxseq     21,378   57.5          34.1         719.4         13.1         249
============  =======  ============  ===========  ============  ===========  ============

The other six units were not laid out on the 512-byte RTL. Cells are those of the unit's
synthesis, and slacks are in ps.

12.4 Units at 64 to 256 Bytes at 500 MHz
----------------------------------------

Before the 512-byte RTL was built, the units that section 8.1 lays out at a reduced width and
bkd_lsm were laid out at 2000 ps on the RTL of commit 1e9faf9 (release 1.0 with the 512-byte
specification), each by ``make pnr-wide-NAME`` with the parameters below, one after another with
``nice`` on a shared machine. Every one passed. These layouts show that the logic of 64 to 256
bytes, which the wide layouts of the reduced units contain, meets 500 MHz by itself. They do not
time any logic that exists only at S = 8.

============  ===========================================  =======  ======  ======  ============  ============
Unit          Parameters                                   Cells    Macros  DRC     Unrouted      Run time (s)
                                                                                    nets
============  ===========================================  =======  ======  ======  ============  ============
bkd_lsm       STACKS=2 LCLK_KHZ=500000                     1,176    0       0       0             73
bkd_arb       RDI_BYTES=256 STACKS=2                       27,202   0       0       0             429
bkd_txfmt     RDI_BYTES=256                                22,126   0       0       0             412
bkd_retx      RDI_BYTES=128 RETRY_DEPTH=192 STACKS=2       22,461   8       0       0             312
bkd_txpack    RDI_BYTES=64                                 30,676   0       0       0             631
bkd_rxunpack  RDI_BYTES=64                                 47,215   0       0       0             715
============  ===========================================  =======  ======  ======  ============  ============

Cells are those of the unit's synthesis at 2000 ps. Each routed netlist was proved equal to its
RTL. The slacks after extraction, in ps, are listed below.

============  ============  ===========  ============  ===========
Unit          WC setup WNS  WC hold WNS  BC setup WNS  BC hold WNS
============  ============  ===========  ============  ===========
bkd_lsm       194.3         30.0         581.4         19.4
bkd_arb       193.4         27.3         482.4         12.8
bkd_txfmt     271.2         29.9         829.5         13.1
bkd_retx      39.3          45.1         397.7         13.9
bkd_txpack    78.1          48.1         409.8         15.4
bkd_rxunpack  92.7          23.2         742.1         10.6
============  ============  ===========  ============  ===========

The total negative slack was 0 ps at both corners in every unit.
