====================================
Bankstown-D2D Synthesis and Timing
====================================

1. Design and Conditions
========================

The adapter is synthesized as one flat block on the ASAP7 PDK at the slow corner, with the RVT
standard cells and their SS NLDM Liberty files, against lclk at 360 MHz (2778 ps). The retry
buffer banks are the fakeram7_256x256 and fakeram7_64x256 macros, taken from their own Liberty
files. Their simulation models in ``rtl/common`` are left out of the synthesis file list, so the
netlist instantiates the macros as cells. Registers keep their polarity so that the netlist can be
checked for equivalence. The platform's don't-use cells (``*x1p*``, ``*xp*``, ``SDF*`` and
``ICG*``) are not used, and arrays are built from flops only up to 4,096 bits.

The builds below are synthesized. The dual build is the full-size design on which the targets are
measured. The other three are the single-stack variant and two corners of the parameter range.

=======  ======  =========  =======  ===========  ==========================
Build    STACKS  RDI_BYTES  MODULES  RETRY_DEPTH  Target
=======  ======  =========  =======  ===========  ==========================
dual     2       256        1        128          ``make synth``
single   1       256        1        128          ``make synth-corners``
narrow   2       64         1        192          ``make synth-corners``
quad     2       256        4        128          ``make synth-corners``
=======  ======  =========  =======  ===========  ==========================

Each build can also be run alone as ``make synth-NAME``. Reports and netlists are written under
``build/synth``. A run fails when its worst setup slack is negative or when no path is timed.

2. Results
==========

The table below gives the figures of each build at the slow corner. The dual row was measured by
``make synth`` and the other rows by ``make synth-corners``. Area is in square micrometres and
includes the macros. The worst setup slack is taken from the timing report, on estimated wires
and an ideal clock. The layout estimate adds a clock tree of 260 to 270 ps of latency and buffers
at the ports and on wide nets.

=======  =======  ======  ======  ======  ===============  ===============  ========
Build    Cells    Flops   Macros  Area    Worst setup      Layout estimate  TNS (ps)
                                          slack (ps)       slack (ps)
=======  =======  ======  ======  ======  ===============  ===============  ========
dual     322,516  79,555  8       69,520  241              130              0
single   242,668  58,845  8       58,493  308              309              0
narrow   223,163  61,191  6       49,917  264              16               0
quad     331,158  80,057  8       70,649  296              3                0
=======  =======  ======  ======  ======  ===============  ===============  ========

Every build meets 360 MHz at the slow corner. The macros take 22,015 square micrometres in the
builds with 8 and 16,511 in the narrow build. Flops take a third of the total area. In the dual
build 52% of them are in the two bkd_fdi instances (transmit queues and receive FIFOs), 18% in
bkd_txpack, 12% in bkd_rxunpack and 9% in bkd_retx.

Synthesis spends time that a path does not need on smaller cells, so the layout estimate of the
worst path stays small by design and can move by a few hundred picoseconds between runs of
slightly different RTL. Its estimate for a build aimed at speed leaves 680 to 710 ps to spare in
every build, and that is the margin to compare against the layout.

3. Worst Paths
==============

The worst path of each kind in the dual build is listed below, as measured by ``make synth``.
Slacks are layout estimates. The worst path of the timing report is the input-to-output path,
with 241 ps.

=================  =====================  ===========================  ========================================  ==========
Kind               Start                  End                          Logic                                     Slack (ps)
=================  =====================  ===========================  ========================================  ==========
register-register  u_pex.cfg_fmt_q        u_parity.u_tx_win.win_acc_q  format decode, packer lane select and     130
                                                                       load, parity fold into the accumulator
input-output       apb_paddr              apb_prdata                   register address decode and read select   270
register-output    u_fdi.u_rxq read row   fdi_pl_data                  receive FIFO read select                  455
input-register     apb_paddr              u_csr.ue_log_hdr_q           register write decode                     1,043
=================  =====================  ===========================  ========================================  ==========

The format register (u_pex.cfg_fmt_q) starts the latest register path of the dual, single and
quad builds, because it selects the framing in the arbiter, formatter, packer and parity units.
It changes only while the datapath is idle, but it is still timed as a single-cycle path and
carries no exception. In the narrow build the latest path runs from the arbiter output register
through the formatter's CRC XOR tree to u_txfmt.txf_data_q.

4. Constraints
==============

The constraints are in ``syn/bkd_adapter.sdc`` and use OpenROAD's SDC commands, so the layout can
read them unchanged. Every FDI, RDI, sideband and APB port is taken to meet a register of the
neighbouring block in the same clock, which uses 30% of the period outside the adapter. The
values are listed below.

======================  =========  ==============================================
Constraint              Value      Applies to
======================  =========  ==============================================
Clock period            2778 ps    lclk
Setup uncertainty       50 ps      lclk
Hold uncertainty        20 ps      lclk
Input delay, maximum    833.4 ps   every input but lclk and lrst_n
Input delay, minimum    50 ps      every input but lclk and lrst_n
Output delay, maximum   833.4 ps   every output
Output delay, minimum   -20 ps     every output
Driving cell            BUFx2      every input but lclk and lrst_n
Load                    2 fF       every output
======================  =========  ==============================================

5. Timing Exceptions
====================

The design has the two exceptions below, both on the reset. No data path carries an exception.

===========================================  =================================================
Exception                                    Reason
===========================================  =================================================
False path from lrst_n                       lrst_n asserts asynchronously and is released
                                             through the two-flop synchronizer bkd_rst_sync,
                                             so it has no timing relation to lclk at the pin.
False path to every asynchronous set and     The synchronized reset reaches about 1,300 flops
clear pin                                    over one net that stays unbuffered until
                                             placement, so recovery and removal have no
                                             meaningful delay before then. The layout must
                                             time them once that net is buffered.
===========================================  =================================================

Note that the synchronized reset also drives apb_pready, because the APB port accepts no transfer
while the registers are in reset. Until the layout buffers it, this net is the largest of the
nets over the library's slew and capacitance limits (155 nets in the dual build). The layout
repairs these limits, and synthesis leaves them.

6. Logic Arranged for Timing
============================

Three places hold logic whose form follows from a late input, so that the arbiter, the packer
and the registers do not wait for it. Each gives the same outputs in every cycle as the plain
form. For bkd_retx_ctl this holds while fewer than 255 flits are unacknowledged, which the window
limit of 254 ensures.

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

The following steps were not run on these figures:

* place and route (``make pnr``), with real wires, a real clock tree and a buffered reset net,
* hold timing, which synthesis does not check, and any timing at the fast corner,
* equivalence of the netlist with the RTL, and simulation of the netlist,
* power.
