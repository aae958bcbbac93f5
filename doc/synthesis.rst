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

The table below gives the figures of each build at the slow corner, measured on the RTL as it
stands, each by the make target in its row. Area is in square micrometres and includes the macros.
The worst setup slack is taken from the timing report, on estimated wires and an ideal clock. The
layout estimate adds a clock tree of about 260 ps of latency and buffers at the ports and on wide
nets. The target of every column of slack is 0 ps or more.

=======  ======================  =======  ======  ======  ======  ============  ============  ========
Build    Target                  Cells    Flops   Macros  Area    Worst setup   Layout        TNS (ps)
                                                                  slack (ps)    estimate
                                                                                slack (ps)
=======  ======================  =======  ======  ======  ======  ============  ============  ========
dual     ``make synth-dual``     503,241  83,892  8       96,169  29            16            0
single   ``make synth-single``   414,081  63,163  8       82,157  137           47            0
narrow   ``make synth-narrow``   228,994  63,397  6       54,959  162           6             0
quad     ``make synth-quad``     498,313  84,394  8       96,708  38            36            0
=======  ======================  =======  ======  ======  ======  ============  ============  ========

All four builds meet 360 MHz at the slow corner. At ideal clocks the worst path of the dual build
runs from the retry buffer's FIFO count (rtx_fifo_count_q) into the arbiter's data register, and
that of the quad build from the retry enable (rtx_on_q) to the buffer's read number. The smallest
layout estimate, 6 ps in the narrow build, runs from the receive Ack register (rxs_ack_valid_q) into
the arbiter's data register. A run of the same RTL without the L1 request hold of bkd_lsm gave
+135, +151, +114 and +199 ps in the four builds, and section 3 gives its paths.
The Format 2 datapath (the packer's word rotator and six-way residue writes, the lane selection of
the arbiter, one CRC per lane in the formatter and the unpacker's Format 2 grid and realignment)
raised the dual build's area from about 70,000 to about 96,000 square micrometres. The split of the
flops among the units was not measured again.

Synthesis spends time that a path does not need on smaller cells, so the layout estimate of the
worst path stays small by design and can move by a hundred picoseconds or more between runs of
slightly different RTL. While the Format 2 datapath was closed, runs of nearly the same RTL gave
-145 to +18 ps in the dual build, and each failing path was fixed in the RTL. Its estimate for a
build aimed at speed leaves about 680 ps to spare, and that is the margin to compare against the
layout.

3. Worst Paths
==============

The worst path of each kind in the dual build is listed below, as measured by
``make synth-dual`` in the run without the L1 request hold. Slacks are layout estimates.

=================  =====================  ===========================  ========================================  ==========
Kind               Start                  End                          Logic                                     Slack (ps)
=================  =====================  ===========================  ========================================  ==========
register-register  u_txpack.u_f2          u_parity.u_tx_win            Format 2 head of the packer into the      5
                   .f2_head_q             .win_acc_q                   parity slot classes, window accumulate
register-output    u_fdi.u_rxq read       fdi_pl_data                  receive FIFO read select                  213
                   pointer
input-output       apb_paddr              apb_prdata                   register address decode and read select   218
input-register     fdi_lp_protid          u_fdi.u_txq entry            transmit queue lane check and write       568
=================  =====================  ===========================  ========================================  ==========

The receive sequence check (u_rxseq) evaluates up to four Format 2 flits in one stage. It
compares every header and L with registered windows of the values that the expected number can
take after the flits ahead, so that no subtract is on the path and only small selects ripple from
lane to lane. The registered distance that E moved in the last group picks the windows of the
current E before the compares, from registers alone, so a header or L meets one set of compares
and no select after them. At ideal clocks the worst path of the unit is from a received header
(rxu_out_hdr_u3) to the first-error log (rxs_err_hdr_q) at +145 ps in the dual build and from a
header to L at +215 ps in the quad build. In the single and narrow builds no register of the unit
is among the ten worst endpoints, so its paths leave more than 153 and 144 ps. The first-error
log takes
the header of the first failing lane through a one-hot select rather than a priority chain. In the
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
and the registers do not wait for it (besides those of section 3). Each gives the same outputs in every cycle as the plain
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
