=====================================
Bankstown-D2D Interface Specification
=====================================

1. Overview
===========

Bankstown-D2D is a die-to-die adapter between one or two fabric stacks on the flit-aware
interface (FDI) and a PHY on the raw die-to-die interface (RDI). It carries Formats 1 to 6 with
CRC-16, go-back-N retry over one retry buffer shared by both stacks, stack multiplexing and
runtime parity. The adapter follows "UCIe 2.0 Protocol (3): Die-to-Die Adapter", sections 1 to 9,
and "UCIe Data Integrity", sections 2 and 3, wherever they state a rule. Where they leave a bit
position, a message code, a limit or a decision table open, this specification fixes the value,
and such values are the specification's own choice. The protocol layer is the project's streaming
protocol only. PCIe and CXL mappings, DLLP and ALMP handling and retimer operation are not
supported, so the adapter implements a subset and claims no compliance.

This document describes what is seen at the ports and registers of ``bkd_adapter``, fully enough
to build a reference model and tests from it. The microarchitecture is in the architecture
document. Throughout, a block is 64 bytes, S = RDI_BYTES/64 is the number of block lanes per beat,
and a flit time is the time that one 256-byte flit takes on the RDI, 256/RDI_BYTES lclk. At 512
bytes a flit time is half an lclk, and a beat holds two 256-byte flit slots: slot 0 in block lanes
0 to 3 and slot 1 in block lanes 4 to 7.

2. Parameters and builds
========================

The top module has the parameters listed below. Each shipped build is a parameter set of this
one top.

===========  ==============  =======  ==========================================================
Parameter    Range           Default  Meaning
===========  ==============  =======  ==========================================================
RDI_BYTES    64 to 512       256      RDI beat width in bytes (64, 128, 256 or 512), also the
                                      FDI width
MODULES      1, 2, 4         1        PHY modules behind the RDI, and the largest parity N
RETRY_DEPTH  32 to 192       128      retry buffer capacity in 256-byte flits (4 for proofs)
STACKS       1, 2            2        fabric stacks
LCLK_KHZ     1 to 214748364  360000   lclk frequency, the base of the millisecond timers
===========  ==============  =======  ==========================================================

MODULES = 3 is not supported, because the beat must divide evenly among the modules
(section 8.4). The 8 ms timers count 10*LCLK_KHZ lclk and the stall period is 4*LCLK_KHZ lclk
(sections 10.3, 10.4 and 11.1). The upper bound of LCLK_KHZ keeps 10*LCLK_KHZ within a 32-bit
integer. Tests shorten the timers by building with a small LCLK_KHZ.

Two builds ship, and two 512-byte builds follow them. All four are listed below. The 512-byte
builds serve one 64-lane module at 32 GT/s and run lclk at 500 MHz (LCLK_KHZ = 500000), at which
512 bytes per lclk equal the PHY's rate. The other builds run at 360 MHz.

===========  ======  =========  =======  ===========  ============================================
Build        STACKS  RDI_BYTES  MODULES  RETRY_DEPTH  Notes
===========  ======  =========  =======  ===========  ============================================
dual         2       256        1        128          enhanced multiplexing of the two stacks
single       1       256        1        128          no stack arbitration logic
wide         2       512        1        192          dual at 512 bytes, 500 MHz
wide_single  1       512        1        192          single at 512 bytes, 500 MHz
===========  ======  =========  =======  ===========  ============================================

At two flits per lclk a retry depth covers an Ack round trip of RETRY_DEPTH/2 lclk, so the
512-byte builds take a depth of 192. The Ack round trip that a depth keeps at full rate, before
the transmitter stops for a full buffer or the 254-number window, is listed below in lclk for the
256-byte formats (RETRY_DEPTH or 254 flits, whichever is smaller, times the flit time) and for
Format 2 (4*RETRY_DEPTH or 254 flits at RDI_BYTES/68 flits per lclk).

===========  ==========  ==========  ==========  ==========  ==========  ==========
RETRY_DEPTH  64 bytes    128 bytes   256 bytes   512 bytes   F2, 256 B   F2, 512 B
===========  ==========  ==========  ==========  ==========  ==========  ==========
32           128         64          32          16          34          17
128          512         256         128         64          67          33
192          768         384         192         96          67          33
===========  ==========  ==========  ==========  ==========  ==========  ==========

In Format 2 at 64 and 128 bytes the window of 254 flits covers 270 and 135 lclk, and a depth of
32 covers 128 flits there.

The round trip in this table is the transmitter's own loop, from the arbiter stage that sends a
flit to the purge by its Ack. It is longer than the round trip on the RDI by at least the adapter
stages on the path, which are 7 lclk at 64 to 256 bytes and 10 lclk at 512 bytes (a1 to the RDI
output register, the receive stages up to the Ack/Nak register and the room register). The flit
that carries the Ack must also arrive whole and pass its CRC check before the purge. Because new
payload stops while fewer than 2S more flits fit (section 12.4), a saturated Format 2 transmitter
at 512 bytes is held by the window once its loop exceeds about 32 lclk.

3. Clock and reset
==================

The adapter has one clock, lclk, at 360 MHz (500 MHz in the 512-byte builds), and all ports are
synchronous to its rising edge.
There is one reset input, lrst_n, active low. It is asserted asynchronously and released
synchronously through a two-stage synchronizer, so the logic leaves reset on the second rising
edge of lclk after lrst_n rises. lrst_n must be held at 0 for at least two rising edges of lclk.
The adapter needs no defined state at power-up, because the reset alone brings the outputs to the
values below, and every output but the data buses named after the table is 0 or 1 from then on.
The adapter forms a single clock and reset domain. The PHY and
the link partner have separate resets, which the adapter sees only through the RDI state.

While the adapter is in reset, no port accepts a transfer and the outputs hold the values
listed below.

==============================  ==================================================================
Output                          Value in reset
==============================  ==================================================================
fdi_pl_ready, fdi_pl_valid      0
fdi_pl_state_sts                Reset (0h)
fdi_pl_inband_pres              0
fdi_pl_error                    0
fdi_pl_format                   0 (no format)
rdi_lp_valid                    0
rdi_lp_state_req                NOP (0h)
rdi_lp_linkerror                0
rdi_lp_stallack                 0
rdi_lp_sb_valid                 0
apb_pready, apb_pslverr         0
apb_prdata                      0
irq                             0
==============================  ==================================================================

The data outputs (fdi_pl_data, fdi_pl_lanes, fdi_pl_protid, rdi_lp_data, rdi_lp_sb_data) are not
defined while their valid signal is 0, in reset or later. Beats on the RDI
receive port and sideband messages that arrive during reset are dropped, because these ports have
no ready signal. An APB access is not completed in reset (PREADY stays 0). An access whose access
phase falls in the first cycle after release completes normally.

A reset clears the registers, the retry buffer pointers, the sequence state, the FIFOs, the
error status, the logs and the counters. Only an adapter reset clears the registers of section 16.
What follows a reset depends on the RDI state at release:

* If the RDI reports Reset, the adapter requests Active and bring-up runs as in section 11.
* If the RDI reports any other state (the adapter alone was reset in mid-traffic), the adapter
  raises rdi_lp_linkerror so that the PHY takes the link through LinkError to Reset, and bring-up
  then starts again from Reset. Flits not yet delivered at the reset are lost in both
  directions, because the partner also clears its retry buffer when the RDI enters Reset.

A reset of the PHY alone appears as the RDI entering Reset. The adapter then clears its retry
buffer, sequence state and FIFOs, returns the LSMs to Reset and runs bring-up again. A reset of
the link partner reaches the adapter through the PHY in the same way.

4. Ports
========

4.1 FDI transmit
----------------

Each stack has a separate FDI. A port written ``x[s]`` is the slice of stack s, and the per-stack
buses are concatenated with stack 0 in the low bits. The transmit ports are listed below.

=================  ======  ==============  =========================================================
Port               Dir     Width           Description
=================  ======  ==============  =========================================================
fdi_lp_valid       in      STACKS          the protocol layer offers a transfer
fdi_lp_lanes       in      STACKS*S        Format 2: valid 68-byte flit lanes, contiguous from lane 0
fdi_lp_data        in      STACKS*W        transfer data, W = RDI_BYTES*8
fdi_lp_protid      in      STACKS*2*S      Format 2: protocol identifier of each lane, never 00b
fdi_pl_ready       out     STACKS          the adapter accepts the offered transfer
=================  ======  ==============  =========================================================

A transfer takes place on a rising edge where fdi_lp_valid and fdi_pl_ready are both 1. Once the
protocol layer raises fdi_lp_valid it must hold it, and the data, lanes and identifiers, until
the transfer. fdi_pl_ready does not depend on fdi_lp_valid in the same cycle. fdi_pl_ready is 0
in reset and whenever the stack's LSM is not Active, so a stack transmits only in Active.

Block lane i of a transfer is bits [i*512 +: 512], and byte b of a block is bits [b*8 +: 8]. The
transfers of each format are the following:

* Formats 3 to 6: a 256-byte flit is 256/RDI_BYTES transfers in order, and transfer k carries
  flit blocks k*S to k*S+S-1. The protocol layer should drive the adapter's bytes (header and CRC
  bytes, and bytes 246 to 255 in Formats 3 and 4) as 0, except header byte 0 bits [7:6], which
  hold its protocol identifier and must not be 00b. The adapter takes the protocol identifier from
  those two bits and overwrites the rest of the header, both CRCs and bytes 246 to 255 whatever the
  protocol layer sent there. fdi_lp_lanes and fdi_lp_protid are ignored.
* Formats 3 to 6 at 512 bytes: a transfer holds one flit in slot 0 or two flits in slots 0 and 1,
  slot 0 first in stream order. fdi_lp_lanes[4k] is the valid bit of slot k, so the protocol layer
  drives 0Fh for one flit and FFh for two. The adapter reads bits 0 and 4 only, and a transfer
  with bit 0 at 0 is not allowed.
* Format 2: each valid lane holds the 64-byte payload of one 68-byte flit. fdi_lp_lanes marks the
  valid lanes, which are contiguous from lane 0 with lane 0 set, and fdi_lp_protid[2i+1:2i] gives
  the protocol identifier of lane i.
* Format 1: the S blocks pass to the RDI unchanged, stack 0 only, and all lanes must be valid.

A flit whose header byte 0 bits [7:6] are 00b is dropped whole. The adapter then pulses
fdi_pl_error for one cycle and logs UE TX_HDR with the dropped flit's header {B1, B0} as the
protocol layer sent it (section 15). At 512 bytes each slot is checked alone, and a good flit in
the other slot of the same transfer is kept. Where both slots fail, one pulse is given and the
header of slot 0 is logged. fdi_pl_error pulses for no other event. The dropped flit takes
no number and causes no state change. A flit is offered to the link only when all of its transfers
have been taken, so a source that pauses in mid-flit never splits a flit on the RDI.

A flit of which only some transfers have been taken stays in the stack's transmit queue when the
LSM leaves Active, whatever state it enters (Retrain, L1, L2, LinkReset, Disabled or LinkError).
The protocol layer keeps offering the next transfer of that flit, as the handshake rule above
requires, and the adapter takes it once the LSM is Active again. Only an adapter reset and the
entry of the RDI to Reset drop the part flit, and the protocol layer then starts again with the
first transfer of a flit.

4.2 FDI receive
---------------

The receive ports are listed below.

=================  ======  ==============  =========================================================
Port               Dir     Width           Description
=================  ======  ==============  =========================================================
fdi_pl_valid       out     STACKS          the adapter offers a transfer
fdi_pl_lanes       out     STACKS*S        Format 2: valid flit lanes, contiguous from lane 0
fdi_pl_data        out     STACKS*W        transfer data
fdi_pl_protid      out     STACKS*2*S      Format 2: protocol identifier of each lane
fdi_lp_ready       in      STACKS          the protocol layer accepts the offered transfer
=================  ======  ==============  =========================================================

The handshake mirrors the transmit side. The adapter holds fdi_pl_valid and the data until the
transfer, and fdi_lp_ready may change in any cycle. A delivered 256-byte flit has the same layout
as on transmit. Its adapter bytes are 0 except header byte 0 bits [7:6], whatever was received in
them, so it equals what the sending protocol layer gave when that layer drove them as 0. Bytes 246
to 255 of Formats 3 and 4 lie outside both CRCs, and a bit error there is neither detected nor
delivered. In the 256-byte formats fdi_pl_lanes is all ones and fdi_pl_protid is not defined. At
512 bytes fdi_pl_lanes is 0Fh for a transfer of one flit, which is always in slot 0, and FFh for
two. NOP flits and PDS are never delivered.

Each stack has a receive FIFO of 32 blocks (8 flits of 256 bytes), or 64 blocks (16 flits) at
512 bytes. A flit that arrives while the
FIFO cannot take it is discarded and handled as an overflow (sections 12.3 and 13.2). While the
FIFO is flushed (section 10.3) fdi_pl_valid is held at 0, and a flit of which only some transfers
were delivered is abandoned, so the protocol layer never receives its remaining transfers.

4.3 FDI state
-------------

The FDI state ports are listed below. The state and request codes are those of section 10.1.

===================  ======  ========  =============================================================
Port                 Dir     Width     Description
===================  ======  ========  =============================================================
fdi_lp_state_req     in      STACKS*4  state request of the protocol layer, BKD_REQ_* code, level
fdi_pl_state_sts     out     STACKS*4  state of the stack's Adapter LSM, BKD_ST_* code
fdi_pl_inband_pres   out     STACKS    parameter exchange done and the stack brought up
fdi_pl_error         out     STACKS    one-cycle pulse when a transmit flit was dropped (TX_HDR)
fdi_lp_linkerror     in      STACKS    the protocol layer requests LinkError, level
fdi_pl_format        out     3         resolved format number, 1 to 6, and 0 before resolution
===================  ======  ========  =============================================================

fdi_pl_inband_pres[s] is 1 from the cycle after the exchange resolves (pex_done) while stack s is
enabled, and 0 again when the RDI enters Reset. It therefore rises one lclk after fdi_pl_format
shows the format. The protocol layer requests Active only after it sees fdi_pl_inband_pres.
While fdi_lp_linkerror[s] is 1 the adapter raises rdi_lp_linkerror.

4.4 RDI main band
-----------------

The RDI data ports are listed below.

=================  ======  =========  ==============================================================
Port               Dir     Width      Description
=================  ======  =========  ==============================================================
rdi_lp_valid       out     1          the adapter presents a beat
rdi_lp_data        out     W          transmit beat, driven from a register
rdi_pl_trdy        in      1          the PHY takes the beat
rdi_pl_valid       in      1          the PHY presents a received beat
rdi_pl_data        in      W          received beat
=================  ======  =========  ==============================================================

A transmit beat transfers on an edge where rdi_lp_valid and rdi_pl_trdy are both 1. The adapter
holds the beat until then. rdi_lp_valid is 0 while rdi_lp_stallack is 1. A received beat is taken
in each cycle where rdi_pl_valid is 1, since the receive side has no backpressure. A beat is used
when it arrives while the datapath runs (registered RDI status Active and the format resolved),
and other beats are dropped. A beat once used is handled in full, delivered or acknowledged, also
when the RDI leaves Active before its flits have passed the receive pipeline, unless the RDI enters
Reset first. Entry to Reset drops them, and their flits, Naks and CRC errors are neither delivered
nor counted.

4.5 RDI state and stall
-----------------------

The RDI state and stall ports are listed below.

=================  ======  =========  ==============================================================
Port               Dir     Width      Description
=================  ======  =========  ==============================================================
rdi_lp_state_req   out     4          state request to the PHY, BKD_REQ_* code, level
rdi_pl_state_sts   in      4          RDI state reported by the PHY, BKD_ST_* code, level
rdi_lp_linkerror   out     1          LinkError request, level
rdi_pl_stallreq    in      1          the PHY asks the transmitter to stop, level
rdi_lp_stallack    out     1          the transmitter has stopped, level
=================  ======  =========  ==============================================================

The adapter registers rdi_pl_state_sts once, and all decisions in the adapter use that
registered copy (STATUS.RDI_STS). The stall handshake runs as follows. The PHY raises
rdi_pl_stallreq before it leaves Active. The adapter stops taking flits at the next point where
the stream may pause (section 8.1), waits until its output register is empty, and raises
rdi_lp_stallack. The PHY then changes state and drops rdi_pl_stallreq, and the adapter drops
rdi_lp_stallack in the cycle after it sees the drop. If the PHY drops rdi_pl_stallreq before the
acknowledge, the adapter resumes without raising it. A transmitter that has not started yet
(section 11.3) acknowledges in the cycle after the request.

The time from rdi_pl_stallreq to rdi_lp_stallack depends on where the next pause point lies, and
the PHY must allow for the bounds listed below. Each is counted from the lclk in which
rdi_pl_stallreq is 1 to the lclk in which rdi_lp_stallack is 1, and every lclk with rdi_pl_trdy low
adds one to it. Without parity, or with N at least S, the bound is the request register, the flit
in progress, the two beats already granted and the acknowledge register, and at 512 bytes the
rotation stage and the beat that completes the last flit as well. In Format 2 the PDS and its fill
of at most six blocks (section 8.1) take the place of the flit in progress.

======================  ==========  ======  ======  ======  ======
Condition               Formats     64 B    128 B   256 B   512 B
======================  ==========  ======  ======  ======  ======
no parity, or N >= S    3 to 6      8       6       5       9
no parity, or N >= S    2           11      8       7       9
parity with N below S   2 to 6      grid    grid    grid    grid
======================  ==========  ======  ======  ======  ======

In the table, grid stands for the next return of the flit grid to the beat grid. With parity and
N below S the wait can reach about three parity windows at S = 4 and N = 1 (896
lclk is the longest seen). The longest waits measured with rdi_pl_trdy held at 1 without parity
are 7, 5, 4 and 5 lclk in Formats 3 and 6, and 11, 8, 7 and 7 lclk in Format 2, at 64, 128, 256
and 512 bytes (``make test T='rp_stall_measure_*'``, which also checks the bounds under
rdi_pl_trdy backpressure).

With N below S, every parity window moves the flit grid by N blocks against the beat grid, and the
stream may pause only once a flit boundary falls on a beat boundary again (section 8.1). Until
then the adapter goes on sending flits, and NOP flits where it has none, and acknowledges
nothing. At 512 bytes N is always below S, and a flit boundary falls on a beat boundary again after
up to four windows at N = 1.

The 9 lclk at 512 bytes in the 256-byte formats are the request register (1), the two beats
already granted (2), one flit that completes the last beat where those beats leave it one flit
short (3, from the credit to the residue), the rotation stage and the output register (2) and the
acknowledge register (1). The packer unit testbench measures at most 9 lclk without parity with
rdi_pl_trdy held at 1 (``make test T=txpack_f6_stall_w512``).

4.6 RDI sideband
----------------

The sideband ports are listed below. The message word is described in section 9.

=================  ======  =========  ==============================================================
Port               Dir     Width      Description
=================  ======  =========  ==============================================================
rdi_lp_sb_valid    out     1          the adapter sends a message
rdi_lp_sb_data     out     32         message word
rdi_pl_sb_ready    in      1          the PHY takes the message
rdi_pl_sb_valid    in      1          a received message, one cycle per message
rdi_pl_sb_data     in      32         received message word
=================  ======  =========  ==============================================================

A message is sent on an edge where rdi_lp_sb_valid and rdi_pl_sb_ready are both 1, and the
adapter holds the word until then. Received messages are always accepted, one per cycle.

4.7 APB4
--------

The register port is an APB4 completer, listed below. Its behaviour is given in section 16.1.

=================  ======  =========  ==============================================================
Port               Dir     Width      Description
=================  ======  =========  ==============================================================
apb_psel           in      1          select
apb_penable        in      1          access phase
apb_pwrite         in      1          1 for a write
apb_paddr          in      12         byte address
apb_pwdata         in      32         write data
apb_pstrb          in      4          write byte strobes
apb_pprot          in      3          protection type, ignored
apb_prdata         out     32         read data, valid in the access phase
apb_pready         out     1          1 in each access phase, 0 in reset
apb_pslverr        out     1          error response, valid in the access phase
=================  ======  =========  ==============================================================

4.8 Interrupt, clock and reset
------------------------------

The remaining ports are listed below.

=================  ======  =========  ==============================================================
Port               Dir     Width      Description
=================  ======  =========  ==============================================================
irq                out     1          interrupt, a level (section 16.8)
lclk               in      1          clock, 360 MHz, or 500 MHz at 512 bytes
lrst_n             in      1          reset, active low, asynchronous assertion
=================  ======  =========  ==============================================================

5. Flit formats
===============

5.1 Byte maps
-------------

The adapter carries the six formats of "UCIe 2.0 Protocol (3): Die-to-Die Adapter", section 3
(Operating Formats). Flits are placed on the RDI as one byte stream, in byte order within a block,
lane order within a beat and beat order, with parity slots skipped (section 8.3). In the 256-byte
formats without parity, byte 0 of each flit is byte 0 of lane 0 of a beat. The byte maps are
listed below. Payload bytes come from the protocol layer, and the header, CRC and
zero bytes are the adapter's.

======  ==========  =========  ========  ==========  ===============  =====================================
Format  Flit bytes  Header     CRC0      CRC1        Zero             Payload
======  ==========  =========  ========  ==========  ===============  =====================================
1       none        none       none      none        none             all bytes, raw
2       68          0, 1       66, 67    none        none             2 to 65
3       256         236, 237   242, 243  244, 245    246 to 255       0 to 235, 238 to 241
4       256         0, 1       242, 243  244, 245    246 to 255       2 to 241
5       256         0, 1       126, 127  254, 255    none             2 to 125, 128 to 253
6       256         0, 1       126, 127  254, 255    none             2 to 125, 128 to 253
======  ==========  =========  ========  ==========  ===============  =====================================

The CRC messages of each format are listed below. Message byte 0 is the first flit byte of the
range.

======  ======================  ======================
Format  CRC0 message            CRC1 message
======  ======================  ======================
2       bytes 0 to 65           none
3, 4    bytes 0 to 127          bytes 128 to 241
5, 6    bytes 0 to 125          bytes 128 to 253
======  ======================  ======================

Formats 5 and 6 are identical at the adapter. They differ only in whether the protocol layer fills
its optional bytes, which the adapter carries like any payload byte. Format 1 has no header, CRC,
retry, NOP or parity, and only stack 0 uses it. In Format 1 each received beat is delivered to stack
0 as it is, and a beat that finds the FIFO full sets UE OVERFLOW. In Format 2 a flit is 68 bytes and
the flits follow each other with no gap, so each flit starts 4 bytes later in its block than the one
before. A 256-byte flit is 4 blocks and takes 4/S beats, or half a beat at 512 bytes.

5.2 NOP flits
-------------

A NOP flit is an adapter flit with protocol identifier 00b. Its payload bytes are 0, its header
carries an Ack or a Nak when retry is on (section 12.2), and its CRCs are computed as for any flit.
It takes no sequence number, is never written to the retry buffer and is never delivered. NOP flits
are sent to carry an Ack or Nak, to fill the gap a throttled stack needs, to keep the stream going
where it cannot pause, and during the sequence-number handshake.

6. Flit header and PDS
======================

6.1 Header layout
-----------------

The flit header is two bytes, B0 at the lower address. The layout is the specification's own and
is listed below. No flit header is all zero, so zero fill cannot be taken for a flit.

=======  ================================================  ===============================================
Bits     With retry                                        Without retry
=======  ================================================  ===============================================
B0[7:6]  protocol identifier, 00b for an adapter flit      same
B0[5]    stack (payload flit), handshake mark (NOP)        same
B0[4]    0 in a flit, 1 in a PDS                           same
B0[3:0]  sequence field bits [7:4]                         0
B1[7:6]  00b in a flit, 11b in a PDS                       same
B1[5:4]  command: 01b explicit, 10b Ack, 11b Nak           01b
B1[3:1]  sequence field bits [3:1]                         0
B1[0]    sequence field bit 0                              session bit of the flit's stack (payload flit),
                                                           0 in a NOP
=======  ================================================  ===============================================

The sequence field holds the flit's number when the command is explicit, and the receiver's
last good number when it is Ack or Nak. B0[5] is the stack of a payload flit. In a NOP it is 1 for
a NOP sent during the sequence-number handshake and 0 otherwise (section 12.7). The header's
16-bit value, as logged and as used on internal buses, is {B1, B0}.

6.2 PDS header
--------------

A PDS header has B0[4] = 1, B1[7:6] = 11b, B1[5:4] = 00b and the transmitter's next new sequence
number in the sequence field. Its B0[7:5] are 0. The receiver tests the four conditions below on
the header found at a flit position.

===  ======================================================================
No.  Condition
===  ======================================================================
1    B0[4] = 1
2    B1[7] = 1
3    B1[6] = 1
4    B1[5:4] = 00b and the sequence field equals the receiver's expected number
===  ======================================================================

With retry on, a header that meets any two conditions is a PDS. With retry off, conditions 1 and
2 must both hold, so the session bit in B1[0] has no part in it. A normal flit header meets none of them, so a false PDS needs at least two bit
errors, and a PDS with up to two bit errors is still found. A false PDS, or a PDS missed because
of three bit errors, is recovered by retry, because the receiver then realigns and discards until
an explicit number matches (section 12.3). PDS are used in Format 2 only.

7. CRC
======

Each CRC is computed over a 128-byte message. A shorter message is extended with zero bytes at
the end. The register c[15:0] starts at 0000h and the message bits enter in the order byte 0 bit
0, byte 0 bit 1, up to byte 127 bit 7, as the pseudo code below states.

.. code-block:: text

   c = 0
   for each message bit m, in order:
       fb = c[15] ^ m
       c  = (c << 1) & FFFFh
       if fb: c = c ^ 8005h

The polynomial is x^16 + x^15 + x^2 + 1. The first CRC byte (the lower flit address) is c[7:0]
and the second is c[15:8]. The CRC covers the header as transmitted, after the adapter has filled
it. The check values listed below are computed with this definition.

=========================================  =======  ==========  ==========
Message (128 bytes)                        c        CRC byte 0  CRC byte 1
=========================================  =======  ==========  ==========
all zero                                   0000h    00h         00h
byte 0 = 01h, others 0                     8039h    39h         80h
byte 127 = 01h, others 0                   8303h    03h         83h
byte i = i (00h to 7Fh)                    249Fh    9Fh         24h
all bytes FFh                              002Eh    2Eh         00h
=========================================  =======  ==========  ==========

A 256-byte flit passes the check only when both of its CRCs match. A flit that fails is handled as
in section 12.3 with retry on and as in section 15 with retry off. The CRC detects all error
patterns of up to three bits within one message, which the formal CRC proof shows for the
adapter's CRC engine.

8. Byte stream
==============

8.1 Pauses
----------

The transmit stream is the sequence of blocks in the beats that the adapter presents while the
datapath runs. A stream pauses (rdi_lp_valid 0) only at a beat boundary, and in the 256-byte
formats only where a flit boundary falls on a beat boundary. While parity has moved the flit
boundaries off the beat grid, the adapter sends NOP flits instead of pausing. A beat that is
presented is always full: each lane holds flit bytes, NOP bytes, fill or parity.

In Format 2 a pause is marked by a PDS. The transmitter places the PDS header at the next flit
position and then sends zeros in this order:

1. to the next 64-byte boundary of the data stream,
2. two more whole zero blocks,
3. to the next multiple of 256 data bytes counted since the stream started (Active entry),
4. to the end of the beat.

The next flit starts in the first data lane of a later beat. PDS and its fill are never delivered
and take no sequence number.

A stall request in Format 2 closes the stream with a PDS, and rdi_lp_stallack is raised only after
the PDS and its fill have been sent.

In Format 2 a beat cannot be presented until enough flit bytes have arrived to fill it. While a
stream runs and the flits on their way could not fill the beats ahead, the transmitter adds
unmarked NOP flits (B0[5] = 0) after the flits it has, so the RDI never idles inside a stream. A
saturated source needs no such NOP.

8.2 Implicit PDS and realignment
--------------------------------

In Format 2 the transmitter applies an implicit PDS at each replay and at each Active entry.
It fills with zeros by the steps of section 8.1, counted from the flit position that the header
would have taken. At a 64-byte boundary step 1 adds nothing, so the two whole zero blocks start at
that position. The next flit starts in the first data lane of a new beat. The first payload flit
after a PDS or an implicit PDS carries an explicit number. The first flit after an Active entry,
and a replay that starts after a pause, already start in the first data lane of a beat, so the
fill of their implicit PDS may be left out. Anywhere else the fill is sent in full. The next flit may be a NOP ahead of the first replayed flit, where the
50% throttle needs a gap after a flit of the same stack (section 13.1).

After a PDS, an all-zero header or an Active entry, the Format 2 receiver discards data until a
realignment candidate is confirmed by the flit position that follows it. A candidate is a beat
whose first data lane starts with a flit that meets the header rule below and passes CRC. Its
follower is the 68-byte position that comes right after the candidate on the candidate's grid,
counted over data slots. The follower confirms the candidate when either of these holds:

1. The follower meets the header rule and passes CRC.
2. The follower header is all zero or meets the PDS candidate rule (architecture specification,
   section 4.9), and the other 66 bytes of the position are zero. With retry off the follower
   header must instead be all zero or a PDS by the test of section 6.2.

The second case lets a lone flit that is followed by a PDS and its fill, or by the zeros of an
implicit PDS of a replay, end a realignment. Until the candidate is confirmed, neither the Ack or
Nak of the candidate nor that of the follower is applied, and neither payload is delivered. Once
it is confirmed, the candidate is the first flit of the realignment. Its Ack or Nak is applied,
its payload is accepted only by the sequence rule of section 12.3, and the grid continues from it.
The follower is then handled as the next position on the grid, and a PDS or all-zero follower
starts a new realignment after it. Every flit header of section 6.1 meets the header rule, which
is listed below. B1[0] is not tested with retry off.

=========  ==================  ==================
Field      With retry          Without retry
=========  ==================  ==================
B0[4]      0                   0
B0[3:0]    any                 0
B1[7:6]    00b                 00b
B1[5:4]    01b, 10b or 11b     01b
B1[3:1]    any                 000b
=========  ==================  ==================

A candidate is decided in the beat that holds the last byte of its follower, which is byte 135
counted from the first byte of the candidate. A true realignment therefore completes later than
under a test of the first flit alone, by the number of beats in the table below. The pipeline
after the decision is unchanged, so at one beat per lclk each beat is one lclk.

===========  ==============================  ================  ============
Width        Data lanes in candidate's beat  Decided in        Extra beats
===========  ==============================  ================  ============
64 bytes     1                               second next beat  1
128 bytes    2                               next beat         1
128 bytes    1                               next beat         0
256 bytes    3 or 4                          same beat         0
256 bytes    2                               next beat         1
512 bytes    4 to 8                          same beat         0
===========  ==============================  ================  ============

The candidate and the follower are presented with the group of the deciding beat, which holds at
most S lanes. Positions that complete in that beat beyond S lanes are held and presented with
later groups. Until that backlog is cleared, a flit can be presented one beat after the beat that
completes it, for up to 15 beats after the realignment at 64 bytes, 7 at 128 bytes and 3 at 256
bytes. At 512 bytes a candidate is always decided in its own beat and no beat completes more than
eight positions, so no backlog arises.

A candidate whose follower fails is passed by, with no CRC error and no Nak, and the search goes
on with the beat after the candidate's beat. A candidate in a beat that arrived while an earlier
candidate was pending is therefore tested as well. The only first-lane flit that is passed by
untested is one that arrived in a beat with one data lane that left an earlier candidate still
pending, and that is followed by a beat with two or more data lanes. The parity slots of section 8.3 never
produce these beats, because beats with one data lane follow each other only at 64 bytes.

While a flit is lost, the receiver tests beats whose first data lane lies inside a flit. As
calculated for random flit bytes, such a window passes the header rule with a chance of 3/32 with
retry on and 1/4096 with retry off, and its CRC with a chance of 1/65,536. The follower is a
second such window, so a tested beat is taken with a chance of about (3/32 x 2^-16)^2 =
2.0 x 10^-12 with retry on and (2^-12 x 2^-16)^2 = 1.4 x 10^-17 with retry off. A follower that
confirms as a zero or PDS position needs 66 zero bytes, which adds a term below 2^-500.

With retry off the receiver reports UE REALIGN if the fill of a PDS contains a non-zero byte, or
if the first non-zero first-lane header found while realigning fails the header rule, belongs to
a flit that fails CRC, or belongs to a candidate whose follower fails. The header logged with UE
REALIGN is that first-lane header as received, or for a non-zero fill the header of the PDS.
Where one beat shows several such errors, the log takes the one earliest in the stream: a bad
fill after a PDS of an earlier beat, then a failed candidate held from an earlier beat, then a
failed flit at the first data lane, then a bad fill after a PDS of the same beat.

The fill that is checked runs from the byte after the PDS header to the end of the beat in which
the fill of section 8.1 ends, with the multiples of 256 data bytes counted over data slots since
Active entry. The check ends with the beat in which the first flit of the realignment is
confirmed. Each realignment reports the header error at most once, for its first non-zero
first-lane header. The zeros after an all-zero header, which include the fill of an implicit PDS,
are not checked.

In the 256-byte formats the receiver keeps the flit grid from Active entry. A CRC-good flit with
an all-zero header is dropped, and it clears the receiver's knowledge of the last good number as a
PDS does (section 12.3). A flit whose header reads zero and whose CRC fails is a CRC-bad flit.

In Format 2 an all-zero header ends the grid only where all 68 bytes of the position are zero,
which passes CRC. A position whose header reads zero and whose other bytes are not all zero is
handled as a flit, so bit errors that clear a header give a CRC-bad flit. Such a position passes
CRC only with at least four bit errors, and it is then dropped as an unmarked NOP without
clearing the last good number.

8.3 Parity slots
----------------

Parity is in effect for transmit when STATUS.PAR_TX is 1 and for receive when STATUS.PAR_RX is 1
(section 10.4). Both ends number the block slots of the stream from 0 at the start of the
datapath (section 10.2). Slot j = S*k + l is lane l of beat k, where the transmitter counts the
beats loaded into its RDI output register and the receiver counts the beats taken from
rdi_pl_valid, in both cases from the start of the datapath and through pauses. A window is 1024*N
data slots and is followed by N parity slots, so the slot pattern repeats every 1025*N slots:

* slot j is a parity slot when j mod (1025*N) is at least 1024*N, and it carries parity block
  p = (j mod (1025*N)) - 1024*N of the group,
* all other slots are data slots.

The parity slots take the next N slots in stream order and may cross into the next beat, and
data continues in the slot after them. A parity window can therefore end inside a flit, and the
flit continues after the parity slots. Two examples:

* S = 4, N = 1: slot 1024 (beat 256, lane 0) is parity, then slot 2049 (beat 512, lane 1), then
  slot 3074 (beat 768, lane 2).
* S = 1, N = 4: slots 4096 to 4099 (beats 4096 to 4099) are parity, then slots 8196 to 8199.
* S = 8, N = 4: slots 4096 to 4099 (beat 512, lanes 0 to 3) are parity, then slots 8196 to 8199
  (beat 1024, lanes 4 to 7).

At 512 bytes the parity slots of one window lie in one beat or in two, and a window can end in
either flit slot of a beat. With N = 1 the parity slot of the second window is lane 1, inside the
flit of slot 0.

The data blocks of a window are numbered 0 to 1024*N-1 in stream order. Byte b of parity block p
has bit 0 equal to the XOR of bit 0 of byte b of every data block i of the window with
i mod N = p, and bits 7:1 equal to 0. All data slots count, including NOP flits and fill. The
counts and accumulators stay at 0 while the datapath is stopped or parity is not in effect, so a
window cut short by a Retrain is dropped without a parity group. An N that is not legal for the
build is reduced to the largest of 1, 2 and 4 that does not exceed MODULES.

The receiver removes the parity slots before it extracts flits and compares bit 0 of each
received parity byte with the XOR it computed. Bits 7:1 are not checked.

8.4 Lanes and modules
---------------------

Byte b of a beat (b = 0 to RDI_BYTES-1) is carried by module b div (RDI_BYTES/MODULES). A parity
mismatch in byte c of lane l of a received beat is logged against the module that carries beat
byte 64*l + c. The error is registered, and CE PARITY and the counters of section 16.9 are
updated from a pulse two cycles after the beat was on rdi_pl_valid. The map is listed below for
256 and 512 bytes.

=====  =======  ===================  ===================  ===================  ===================
Width  MODULES  Module 0             Module 1             Module 2             Module 3
=====  =======  ===================  ===================  ===================  ===================
256    1        bytes 0 to 255       none                 none                 none
256    2        bytes 0 to 127       bytes 128 to 255     none                 none
256    4        bytes 0 to 63        bytes 64 to 127      bytes 128 to 191     bytes 192 to 255
512    1        bytes 0 to 511       none                 none                 none
512    2        bytes 0 to 255       bytes 256 to 511     none                 none
512    4        bytes 0 to 127       bytes 128 to 255     bytes 256 to 383     bytes 384 to 511
=====  =======  ===================  ===================  ===================  ===================

One beat with mismatches on several modules counts once per module (section 16.9).

9. Sideband messages
====================

9.1 Message word
----------------

A sideband message is one 32-bit word, laid out as listed below. The codes are the
specification's own.

=========  ======  ===========================================================================
Bits       Field   Meaning
=========  ======  ===========================================================================
[31:24]    code    message type
[23:16]    sub     sub-code
[15:0]     data    message data, 0 where the message has none
=========  ======  ===========================================================================

9.2 Codes
---------

The messages are listed below. Link state values in the sub-code are the BKD_ST_* codes of
section 10.1.

=====  =====  =====================  =====================================================
Code   Sub    Name                   Data and use
=====  =====  =====================  =====================================================
01h    00h    AdvCap                 capability bits (below), sent once per bring-up
01h    01h    AdvCap stall           0, sent every 4 ms while CTRL.HOLDBACK is 1
10h    state  LinkMgmt Req, stack 0  request for state Active, L1, L2, LinkReset or Disabled,
                                     [7:0] = Active entry count for Active, else 0
11h    state  LinkMgmt Req, stack 1  as for stack 0
12h    state  LinkMgmt Rsp, stack 0  answer: the requested state, or PMNAK (03h), [7:0] = the
                                     count of the Req answered for Active, else 0
12h    FFh    LinkMgmt Rsp stall     0, the answer is not ready yet, sent every 4 ms
13h    state  LinkMgmt Rsp, stack 1  as for stack 0 (FFh is the stall)
20h    01h    ParityFeature Req      [2:0] = N of the requester
20h    02h    ParityFeature Ack      [2:0] = N of the Req it answers
20h    03h    ParityFeature Nak      [2:0] = N of the Req it answers
30h    00h    RxRun                  [7:0] = Active entry count, once per datapath start
=====  =====  =====================  =====================================================

RxRun tells the partner that the local receiver runs (section 11.3). Its count is the number of
entries of the registered RDI status to Active since the RDI left Reset, the first being 1, taken
modulo 256. Both sides count the same entries, because the PHY moves the two RDIs together and
returns neither side to Active before both have left it (section 10.2).

LM Req Active carries the sender's Active entry count of the Active period in which it is sent,
and LM Rsp Active carries the count of the Req Active that it answers. An LSM answers only a Req
of its own Active period, so both counts name the same period on both sides. Bits 15:8 of these
messages are 0.

The capability bits of AdvCap are listed below. Bits 15:10 are 0.

====  =========  ==================================================================
Bit   Name       Set when
====  =========  ==================================================================
0     FMT1       CTRL.FMT_EN bit 0 (Format 1)
1     FMT2       CTRL.FMT_EN bit 1
2     FMT3       CTRL.FMT_EN bit 2
3     FMT4       CTRL.FMT_EN bit 3
4     FMT5       CTRL.FMT_EN bit 4
5     FMT6       CTRL.FMT_EN bit 5
6     RETRY      CTRL.RETRY_EN
7     ENH_MUX    STACKS = 2 and CTRL.MUX_EN
8     S0_HALF    CTRL.STACK_HALF bit 0: our stack 0 receiver takes 50%
9     S1_HALF    STACKS = 2 and CTRL.STACK_HALF bit 1
====  =========  ==================================================================

9.3 Expected and unexpected messages
------------------------------------

Each received message is handled as listed below. A message that arrives outside the states in
the "Expected" column, or that carries a code or sub-code not listed in section 9.2, is unexpected.
An unexpected message is dropped with no reply and no state change, and it sets CE SB_UNEXP. A
LinkMgmt message that arrives while the registered RDI status is Reset is dropped without an error.
An LM Req Active or LM Rsp Active of an earlier Active period is also dropped without an error, as
described after the table.

==================  ====================================================  ==========================================
Message             Expected                                              Handling
==================  ====================================================  ==========================================
AdvCap              first one since the RDI left Reset, before            kept, used for the resolution
                    pex_done while the exchange runs (it may arrive
                    before the local RDI status is Active, and is then
                    kept until then). After the exchange stops
                    (sections 11.1 and 11.2, row 7) it is unexpected
AdvCap stall        before pex_done while the exchange runs. After it     restarts the local 8 ms exchange timer
                    stops (sections 11.1 and 11.2, row 7) it is
                    unexpected
RxRun               always                                                kept until the next one, starts the
                                                                          transmitter when its count equals the
                                                                          local Active entry count (section 11.3)
LM Req Active       stack enabled, LSM in Reset, Retrain, L1, L2,         Rsp Active under the conditions of
                    LinkReset, Disabled, Active or Active.PMNAK (it may   section 10.3, and Rsp stall every 4 ms
                    arrive before pex_done, and is then kept until then)  while it waits. Replaces a kept Req
                                                                          Active of the stack
LM Req L1 or L2     stack enabled, any LSM state but LinkError            Rsp of the same state when the LSM is
                                                                          Active and its protocol layer requests
                                                                          that state, else Rsp PMNAK at once
LM Req LinkReset    stack enabled, any LSM state but LinkError            Rsp of the same state, the LSM enters it
or Disabled                                                               or stays in it. Replaces a kept Req
                                                                          Active of the stack
LM Rsp              a local Req of the same stack has been sent and has   completes the handshake, or is dropped
                    no Rsp yet, and the Rsp names its state, or PMNAK     when the LSM has already left the state
                    for an L1 or L2 Req, and for a Rsp Active its count   the Req was sent from. A Rsp Active
                    equals the local Active entry count                   counts only while the RDI is Active and
                                                                          the local Req of that Active period has
                                                                          been on rdi_lp_sb_valid
LM Rsp LinkReset    LSM in LinkReset or Disabled, or a LinkReset Req of   dropped, a crossing Req made this LSM the
                    the stack has been on rdi_lp_sb_valid since the LSM   responder, or the partner answered a Req
                    was last Active or the RDI left Reset                 sent again after a Retrain
LM Rsp Disabled     LSM in Disabled, or as for LinkReset with a           dropped, as for LinkReset
                    Disabled Req
LM Rsp L1, L2 or    LSM in Reset, Retrain, LinkReset or Disabled          dropped, the PM handshake was overtaken
PMNAK
LM Rsp Active       the local Req Active of this Active period was        dropped, the LSM abandoned that Req
                    followed by a LinkReset or Disabled Req or Rsp of     (section 10.3)
                    the stack, and has no Rsp yet
LM Rsp stall        a local Req of the same stack has been sent and has   restarts the local 8 ms handshake timer
                    no Rsp yet
Parity Req          any registered RDI status (it may arrive in Active    Ack when CTRL.PAR_EN is 1, the Req's N
                    when the partner left Active first, and then counts   equals CTRL.PAR_N and the RDI status is
                    for the next Active entry)                            neither Reset nor LinkError, else Nak
Parity Ack or Nak   a local Parity Req is outstanding                     completes the parity handshake
==================  ====================================================  ==========================================

The rows for LM Rsp LinkReset, Disabled, L1, L2 and PMNAK cover the crossings of "Bankstown-D2D
Protocol Models", section 5 (S1). Two LinkReset or Disabled Reqs that cross make both LSMs
responders, and each partner Rsp then arrives after its LSM has already entered the state. A PM
Rsp can likewise arrive after a LinkReset, Disabled or Retrain has overtaken the PM handshake,
also once the LSM has left LinkReset or Disabled for Reset. These legal sequences do not set
SB_UNEXP.

Before pex_done every stack counts as enabled in this table. At most one message of each row and
stack is kept while it waits for its state, and a second copy before the first is used is
unexpected, except for an LM Req Active or an LM Req LinkReset or Disabled, which replaces the
kept one. Kept messages and outstanding Reqs are dropped when the RDI enters Reset.

A handshake that a Retrain or a PM exit cuts short leaves messages on the sideband that arrive in
the next Active period, because the two sides may leave and enter Active some cycles apart and a
sideband latency can be longer than the Retrain. The count in LM Req Active and LM Rsp Active tells
them apart, and the local Active entry count (section 9.2) is the reference:

* An LM Rsp Active that arrives while the registered RDI status is not Active, or whose count
  differs from the local count, is dropped without an error. It answers a local Req that was
  abandoned.
* An LM Req Active that arrives while the registered RDI status is Active and whose count differs
  from the local count is dropped without an error. The partner sent it before the RDI last left
  Active and has abandoned it.
* An LM Req Active that arrives while the registered RDI status is not Active is kept whatever its
  count, and replaces a Req Active kept before it, because the partner sends a new Req only after
  abandoning the earlier one. A kept Req whose count differs from the local count once the
  registered RDI status is Active is dropped without an error. Two Reqs of one Active period can
  carry the same count, because a partner that answered a LinkReset or Disabled Req can restart
  from Reset in that period, and the later one replaces the earlier one then too.

Such a message is neither an answer nor evidence that the partner's receiver runs (section 11.3).

10. Link states
===============

10.1 Encodings
--------------

The RDI status, the FDI status and each Adapter LSM use the state codes listed below.

=====  ==============  ===============================================================
Code   State           Notes
=====  ==============  ===============================================================
0h     Reset
1h     Active
3h     Active.PMNAK    LSM and FDI only: the partner refused a PM request
4h     L1
8h     L2
9h     LinkReset
Ah     LinkError
Bh     Retrain
Ch     Disabled
=====  ==============  ===============================================================

The state requests on fdi_lp_state_req and rdi_lp_state_req use the codes listed below. Any
other value is taken as NOP.

=====  ==============
Code   Request
=====  ==============
0h     NOP
1h     Active
4h     L1
8h     L2
9h     LinkReset
Bh     Retrain
Ch     Disabled
=====  ==============

10.2 RDI sequence
-----------------

The PHY and the adapter follow the rules below. The testbench PHY model implements the PHY side.

* After its reset the PHY reports Reset. The adapter requests Active while the RDI is in Reset,
  unless all enabled LSMs are held in LinkReset or Disabled. The PHY brings the RDI to Active once
  both sides request Active, after its training delay, and the two sides may enter Active some
  cycles apart. They may also leave Active some cycles apart, but the PHY returns neither side to
  Active before both have left it.
* The adapter requests Retrain while the RDI is Active, for a replay-limit or handshake-timeout
  request of the retry logic, for CTRL.SW_RETRAIN, for a protocol layer that requests Retrain
  while its LSM is Active or Active.PMNAK, or once after the first bring-up when CTRL enables
  parity (section 10.4).
  The PHY may also enter Retrain by itself. The adapter requests Active again (Retrain exit) only
  when each enabled LSM that was Active is in Retrain and each local ParityFeature Req has its
  answer.
* The adapter raises rdi_lp_linkerror for an uncorrectable error other than TX_HDR, for
  RETRAIN_LIMIT, while a protocol layer holds fdi_lp_linkerror, and after reset release with the
  RDI not in Reset. The PHY moves both sides to LinkError. The adapter drops rdi_lp_linkerror once
  every LSM is in LinkError and no protocol layer holds fdi_lp_linkerror. The PHY goes to Reset
  when neither side asserts rdi_lp_linkerror.
* The adapter requests L1 or L2 only when all enabled LSMs are in that state, the retry buffer is
  empty, and either the transmit stream is paused or the receiver owes nothing but a scheduled Nak
  (NAK_SCHEDULED set and ACK_PENDING clear). The second case is needed because a Nak scheduled on
  an idle link is sent in NOP flits until a flit is accepted (section 12.2). Once the partner has
  nothing left to send, no flit is accepted, and in Format 2 these NOPs follow each other too
  closely for the stream to pause. Once made, the request is held while the LSMs and the retry
  buffer stay so, also when the stream starts again. The PHY enters the state when both sides
  request it, after the stall handshake.
  The adapter leaves it by requesting Active, which it does as soon as an enabled LSM is no
  longer in that state or a protocol layer of a stack in that state requests Active, LinkReset or
  Disabled, and each local ParityFeature Req sent on the way out has its answer. The RDI re-enters
  Active as after a Retrain. While any protocol layer in a PM state requests one of those three,
  the adapter does not request L1 or L2.
* The adapter requests LinkReset or Disabled only when all enabled LSMs are in one of them, and
  requests Disabled if any of them is in Disabled.
* Before the PHY leaves Active it runs the stall handshake of section 4.5.
* A sideband message sent before the RDI enters Reset reaches the other side before the RDI
  leaves Reset.

Each entry of the registered RDI status to Active (first bring-up, Retrain exit, L1 or L2 exit)
with the format resolved starts the datapath. The receive side starts at once: Format 2
realigns, and the receiver forgets the last good number once the beats used before the entry have
passed it. The transmit side starts when the partner's
receiver is known to run (section 11.3): the sequence-number handshake runs (section 12.7) and
the next payload flit is explicit. Whenever the RDI is not Active both sides stop and their framing
state (packer residue, receive alignment, parity counts, partial CRC) is dropped. Beats already
used still pass through the receive side (section 4.4). The retry
buffer, the sequence state and the FIFOs are kept, except that entry to RDI Reset clears them.

10.3 Adapter LSM
----------------

Each stack has one Adapter LSM. It moves to Active through a LinkMgmt Req and Rsp exchange with
the partner's LSM of the same stack:

1. The stack is enabled, the exchange is done, and the protocol layer requests Active.
2. The LSM sends LM Req Active. For a stack leaving LinkReset or Disabled it waits first until the
   retry buffer holds no unacknowledged flit of this stack.
3. The LSM answers the partner's LM Req Active with LM Rsp Active, under the conditions of steps 1
   and 2.
4. The LSM enters Active in the cycle after it has both sent its Rsp and received the partner's
   Rsp. Its own Rsp counts as sent once it is on rdi_lp_sb_valid, taken or not, and the LSM shows
   Active 3 lclk after the partner's Rsp is on rdi_pl_sb_valid. The same holds for L1 and L2.

When the registered RDI status leaves Active the handshake is abandoned. The LSM forgets that it
sent its Req or Rsp and that it received the partner's Rsp, drops a partner Req kept at that
moment, and drops a LinkMgmt message not yet on rdi_lp_sb_valid, except a PMNAK. A partner Req
that arrives while the RDI is out of Active is kept, because the partner's RDI may return to
Active first. Both sides then run steps 2 to 4 again. A Req Active or Rsp Active of the abandoned
handshake that arrives later carries the count of the earlier Active period and is dropped
(section 9.3). Every LM Req Active gets its own LM Rsp
Active, also one that arrives after the LSM has answered an earlier Req Active, because the
partner sends a second Req only after abandoning the first. An Active LSM answers LM Req Active
with LM Rsp Active while its protocol layer requests Active, and sends no Req of its own. The
partner has by then answered the Active LSM's Req of the same Active period, so the Rsp completes
its step 4.

A Req that gets no Rsp within the 8 ms timeout sets UE LSM_TIMEOUT. The timer starts in the cycle in
which the Req is taken on the sideband pins (rdi_lp_sb_valid and rdi_pl_sb_ready both 1), runs only
while the RDI is Active and stops when the Rsp arrives. Each Rsp stall restarts it from the cycle in
which the stall is on rdi_pl_sb_valid. It expires when 10*LCLK_KHZ lclk (10 ms nominal) have passed
since the send or the last stall, so a Rsp or a Rsp stall that arrives exactly 10*LCLK_KHZ lclk
after them still wins. The same exchange takes an LSM from Retrain or L1 back to Active after the
RDI returns to Active, and from L2 as well, and in these three states a NOP request of the
protocol layer counts as a request for Active in steps 1 and 3. L1, L2, LinkReset and Disabled
are requested by the protocol layer and use the same pattern with the state in the sub-code.

A protocol layer's LinkReset or Disabled request is served in Reset, Active, Active.PMNAK,
Retrain, L1 and L2, once the exchange has enabled the stack and the registered RDI status is
Active. The adapter leaves L1 or L2 for it as it does for an Active request (section 10.2). In
Reset, Retrain, L1 and L2 the request takes the place of the Active request, so the LSM sends LM
Req LinkReset or Disabled instead of LM Req Active and does not answer a partner's LM Req Active.
When the LSM's own LM Req Active is already on the sideband, the LinkReset or Disabled Req
follows it without waiting for its Rsp, and that Req Active is abandoned. A Rsp Active that
answers it later in the same Active period is dropped without an error. A request for LinkReset
in Disabled, or for Disabled in LinkReset, is not served, and neither is one in LinkError. The
protocol layer requests Active first.

An LSM enters L1 or L2 only after a Req and a Rsp of that state have passed in both directions. It
answers a PM Req with the same state only when it is Active and its own protocol layer requests that
state, or its own Req for it is already out, and with PMNAK otherwise. An LSM in Active.PMNAK
answers every PM Req with PMNAK. The PMNAK is sent at once in every LSM state but LinkError, also
while the RDI is out of Active, so a PM handshake that a Retrain overtakes is still closed. An LSM
that receives Rsp PMNAK enters Active.PMNAK and returns to Active when its protocol layer requests
Active, with no message. While its own LinkReset or Disabled Req is queued or on the sideband it
stays in Active.PMNAK, and the Rsp to that Req takes it to the state. LinkReset and Disabled take
one Req and one Rsp. The responder answers and enters the state once its Rsp has been taken by the
sideband, also when the registered RDI status leaves Active in the cycles between the take and the
entry, because the partner enters the state on that Rsp. The requester enters it on the Rsp. The
responder answers also when it has sent LM Rsp Active in the same Active period, because a partner
that is not yet Active can still turn to LinkReset or Disabled, and also when it is already in the
state, where it stays. Such a Req replaces a kept LM Req Active of the stack, which the partner has
abandoned. A Rsp Active to that Req may still go out ahead of the new Rsp, and the partner drops it
without an error. A responder whose own LM Req Active is on the sideband abandons it, and drops a
Rsp Active that answers it later in the same Active period without an error. While its own LinkReset
or Disabled Req is queued or on the sideband, an LSM does not answer LM Req Active. Disabled wins
over a LinkReset Req that crosses it. An LSM in LinkReset or Disabled moves to Reset when its
protocol layer requests Active, and an LSM in L2 moves to Reset when the RDI enters Reset. Both then
start again from step 1.

A LinkReset or Disabled Req that a Retrain cuts short is sent again once the RDI is Active, as
every LinkMgmt Req is. The partner may have kept the first copy, so it can answer both copies,
and a Rsp of the state that arrives after the LSM has left it for Reset is dropped without an
error (section 9.3). When the partner's protocol layer requests Active between the two copies, the
partner enters the state a second time.

A partner's LM Req Active that the LSM cannot answer yet is kept until it can. The partner leaves
LinkReset or Disabled as soon as its own protocol layer requests Active, so its Req can arrive while
the local LSM is still in LinkReset or Disabled, or still in Active or Active.PMNAK in the cycles
after the Rsp to its own LinkReset or Disabled Req has arrived. That Req is kept when the LSM enters
LinkReset or Disabled and when it moves on to Reset, and it is answered from Reset under the
conditions of steps 1 to 3. A partner's LinkReset or Disabled Req that has no Rsp loaded when the
LSM moves from LinkReset or Disabled to Reset is kept as well, because the partner's timer runs. The
LSM answers it from Reset and enters the state again. While a kept Req waits and the RDI is Active,
the LSM queues an LM Rsp stall of its stack when the Req has waited 4 ms of RDI Active time
(4*LCLK_KHZ lclk), and another one 4 ms after each stall. The partner's 8 ms timer therefore does
not expire while the local protocol layer or the retry buffer holds the answer back. The count
pauses while the RDI is not Active, and no stall is sent for a stack that the exchange did not
enable. The kept Req and its count are dropped when the RDI enters Reset, when the registered RDI
status leaves Active, and on every other state change of the LSM than those named above. The LSMs
send their LinkMgmt messages one at a time, with Rsps first, Rsp stalls second and Reqs last, and
stack 0 ahead of stack 1 within each kind.

The LSMs follow the RDI as listed below.

=========================  ==================================================================
RDI event                  LSM action
=========================  ==================================================================
enters Retrain             LSMs in Active or Active.PMNAK enter Retrain
enters LinkError           all LSMs enter LinkError, and stay there while the RDI is in it
enters LinkReset           enabled LSMs not in Disabled enter LinkReset
enters Disabled            all enabled LSMs enter Disabled
enters Reset               all LSMs enter Reset, except an LSM in LinkReset or Disabled
                           whose protocol layer does not request Active
enters L1 or L2            none, the enabled LSMs are already in that state
=========================  ==================================================================

The following ordering and priority rules hold in each cycle:

* No LSM is Active unless the registered RDI status is Active. The LSMs take their next state from
  the same registered sample of rdi_pl_state_sts that STATUS.RDI_STS shows.
* LinkError takes priority over Disabled, and Disabled over LinkReset. A LinkError request or RDI
  LinkError in the same cycle as a LinkReset or Disabled event gives LinkError.
* Retrain reaches all Active LSMs before Retrain exit is requested.
* All enabled LSMs are in a PM state before the RDI is asked for that PM state.

A stack's transmit queue accepts data only while its LSM is Active. Its receive FIFO is kept, and
in-sequence flits for it are stored, while the LSM is in Active, Active.PMNAK, Retrain or L1, and
also from the cycle in which the LSM sends LM Rsp Active on its way to Active. The partner can
enter Active up to one sideband latency before the local LSM and send flits at once, and those
flits must not be dropped. In any other state its in-sequence flits are accepted, acknowledged and
dropped. The FIFOs are flushed only on paths through Reset, LinkReset, Disabled or LinkError, and
never while the FIFO keeps its flits. In L2 a FIFO stores no new flit, but the flits that it
already holds were acknowledged and are still delivered until such a path flushes it.

10.4 Parity handshake
---------------------

Parity is set up while the RDI is out of Active, in Retrain and on the way out of L1 or L2. Each
Active entry uses the answers exchanged since the previous one, so every Retrain and every L1 or
L2 exit runs its own handshake, and a direction without an Ack in it runs without parity. On each
entry to Retrain, and when the adapter decides to leave L1 or L2:

* If CTRL.PAR_EN is 1 and the resolved format is not Format 1, the adapter sends ParityFeature Req
  with N = CTRL.PAR_N. An Ack turns transmit parity on (STATUS.PAR_TX) and a Nak sets CE
  PARITY_NAK.
* The adapter answers the partner's Req as section 9.3 says. Its Ack turns receive parity on
  (STATUS.PAR_RX) with the N of the Req, which equals the local PAR_N.

Parity takes effect at the next Active entry. While the RDI is in L1 or L2, STATUS.PAR_TX and PAR_RX
keep the values of the Active period before it until the adapter decides to leave, and then follow
the handshake on the way out. Retrain exit, and the Active request that leaves L1 or L2, wait until
each local Req has its answer. A Req that gets no answer within the 8 ms timeout, counted as
10*LCLK_KHZ lclk from the cycle in which it is taken on the sideband pins, sets UE LSM_TIMEOUT, and
an answer that arrives in the last of those cycles wins. This timer runs while the RDI is out of
Active, because the handshake takes place there. Parity is never in effect in Format 1.

The first bring-up from Reset enters Active before any handshake can run, because the format is
resolved only in Active. When CTRL.PAR_EN is 1 and PAR_N is legal at the resolution of a format
other than Format 1, the adapter therefore requests one Retrain as soon as the registered RDI
status is Active, and parity is in effect from the Active entry that follows it. A later change of
PAR_EN or PAR_N takes effect at the next Retrain or L1 or L2 exit, so software that enables parity
on a running link writes CTRL.SW_RETRAIN after it.

11. Bring-up and format decision
================================

11.1 Parameter exchange
-----------------------

Bring-up follows "UCIe 2.0 Protocol (3): Die-to-Die Adapter", section 2 (Link Initialization),
with the streaming protocol only. When the registered RDI status first becomes Active after Reset,
the adapter sends AdvCap with its capability bits (section 9.2). While CTRL.HOLDBACK is 1 it sends
AdvCap stall instead, the first at once and then every 4 ms, and holds the local exchange timer. The
adapter resolves the configuration in the cycle after it has both presented its AdvCap on
rdi_lp_sb_valid, taken or not, and received the partner's. STATUS.PEX_DONE then stays 1 until
the RDI enters Reset, and the configuration changes only while the datapath is stopped.

"Reset" above is the RDI state. After an adapter reset with the RDI in any other state, the
adapter sends neither AdvCap nor AdvCap stall until rdi_pl_state_sts has shown Reset, because
that bring-up starts from RDI Reset (section 3) and the partner, whose exchange is done, would
take the message as unexpected. The exchange samples CTRL on the edge that loads AdvCap onto
rdi_lp_sb_data, so a CTRL write that ends its access phase on that edge or later is not
advertised (section 17).

The exchange timer starts when the RDI enters Active and runs only while it is Active. Each AdvCap
stall received restarts it. The 8 ms timeout of the reference has a tolerance of -0%/+50%
(8*LCLK_KHZ to 12*LCLK_KHZ lclk). The adapter counts it as 10 ms nominal, the middle of that window,
to avoid an early expiry on a fast clock. The timer counts lclk of RDI Active time without
resolution and without the local hold-back, from t0, the first lclk in which the registered RDI
status is Active. It expires in lclk t0 + 10*LCLK_KHZ - 1, so a stall on rdi_pl_sb_valid in that
lclk wins and restarts the timer, and one in lclk t0 + 10*LCLK_KHZ comes after the expiry. After a
stall received in lclk ts, a stall in lclk ts + 10*LCLK_KHZ still wins. On expiry the adapter
sets UE PEX_TIMEOUT once, the exchange stops until the RDI enters Reset, and the link goes to
LinkError. The stall period is 4*LCLK_KHZ lclk.

11.2 Decision table
-------------------

Let C be the bitwise AND of the local CTRL.FMT_EN and the partner's format bits, and let M be 1
when both sides advertise ENH_MUX. The format is the first row of the table below whose condition
holds.

====  =======  ================================  ================================================
Row   Format   Condition                         Notes
====  =======  ================================  ================================================
1     6        C bit 5                           latency-optimized, optional bytes filled
2     5        C bit 4                           latency-optimized
3     4        C bit 3                           standard, header at the start
4     3        C bit 2                           standard, header at the end
5     2        C bit 1                           68-byte flits
6     1        C bit 0 and M = 0                 raw, not with two stacks
7     none     otherwise                         UE NO_FORMAT, LinkError
====  =======  ================================  ================================================

The other fields of the configuration are resolved as listed below.

==================  =========================================================================
Field               Value
==================  =========================================================================
retry (RETRY)       1 when both sides advertise RETRY and the format is not 1
multiplexing        M (both sides advertise ENH_MUX)
stacks (STACK_EN)   11b when M = 1, else 01b
throttle[s]         the partner's S<s>_HALF bit, for an enabled stack s in Formats 2 to 6, else 0
parity              off (section 10.4)
==================  =========================================================================

Under row 7 nothing is resolved, so STATUS.PEX_DONE, FMT, RETRY, STACK_EN and THROTTLE stay 0.

The partner's S<s>_HALF bit says that its stack s receiver takes 50%, so the local transmitter then
does not send two consecutive flits of stack s (section 13.1).

Format 1 carries no stack identifier, so when both sides advertise ENH_MUX and Format 1 is the only
common format, row 7 applies and the link goes to LinkError. Format 2 is chosen with one or two
stacks. Stack 1 is brought up only when M = 1, which needs STACKS = 2 and CTRL.MUX_EN on both sides.

11.3 Transmit start
-------------------

A side whose RDI reaches Active before its partner's, or whose exchange resolves first, must not
send main-band beats before the partner's receiver runs, or the partner drops them and loses the
flit grid. The adapter therefore starts its receive side with the datapath (section 10.2) and its
transmit side only when it has evidence, received since the registered RDI status entered Active,
that the partner's receiver runs. Any of the following is such evidence:

* a main-band beat taken by the receiver (rdi_pl_valid while the datapath runs),
* an RxRun whose count equals the local Active entry count, received in this Active period or
  kept from before it (section 9.3),
* a LinkMgmt Req Active or Rsp Active of either stack whose count equals the local Active entry
  count, received while the registered RDI status is Active.

The partner sends each of them only once its own datapath runs, because its transmitter waits in
the same way. Every Active entry with the format resolved carries an RxRun from each side, sent in
the first free sideband slot after the datapath starts, so each transmitter starts within one
sideband latency of the later side's datapath start, whether or not an LSM runs the Active
handshake in that period. When the sideband is slow in one direction, the first beat of the side
that started first starts the other side at once, so the partner's handshake and replay timers
do not wait on the slow direction. The LinkMgmt evidence lets a partner that does not send RxRun
start the transmitter all the same.

Until the transmit side starts, rdi_lp_valid stays 0, no credit is given, the parity count of
the transmit direction stays at 0 and a stall request is acknowledged in the cycle after it is
seen. The transmit parity count (section 8.3) and the sequence-number handshake (section 12.7)
start with the transmit side, and the receive parity count with the receive side. Because no beat
is on the link before the partner's transmitter starts, both ends still number the same slots.

12. Retry
=========

Retry follows "UCIe 2.0 Protocol (3): Die-to-Die Adapter", section 8 (Retry Rules), and "UCIe
Data Integrity", section 3 (Retry), in the simplified form those documents give. The rules of this
section apply when STATUS.RETRY is 1. Section 12.8 covers retry off.

12.1 Sequence numbers
---------------------

Sequence numbers run from 1 to 255 and 255 is followed by 1. Each payload flit takes the next
number when it is first sent and keeps it in all replays. The transmitter's next number is 1 after
the RDI leaves Reset and is kept across Retrain and PM states. At most 254 flits are unacknowledged
at any time. All arithmetic on numbers below is modulo this 1-to-255 cycle, and 0 means no number.

A payload flit carries the Ack/Nak command (an implicit number) instead of its explicit number
when all of the following hold:

* the previous payload flit sent carried an explicit number (NOPs are skipped when looking back),
* the flit's number is the previous payload flit's number plus one,
* an Ack or a Nak is pending at the local receiver (section 12.3),
* the flit is not forced explicit.

Otherwise it carries its explicit number. Forced explicit are the first payload flit of each
replay, the first payload flit after each Active entry, and in Format 2 the first payload flit
after a PDS or implicit PDS. Later flits of a replay follow the same alternation as new flits.
The pending state is sampled once per beat. In Format 2, once a lane of a beat has carried the
Ack/Nak command (a NOP or a payload flit), the later payload lanes of that beat carry explicit
numbers, while later NOP lanes still carry the command.

The second condition matters when an Ack purges during a replay. The replay can then end or skip
flits, and the next flit on the link does not follow the previous one, so an implicit number would
be read wrongly by the receiver.

12.2 Ack and Nak fields
-----------------------

A header that carries the Ack/Nak command names the receiver's last good number G. It is Nak while
a Nak is scheduled and Ack otherwise. A NOP flit always carries the command. A sent header with
the command clears ACK_PENDING only if the G it carries is still the receiver's G when it is sent.
A flit accepted between the flit time in which the header was formed and the one in which it was
sent leaves ACK_PENDING set, so the next header acknowledges it. A sent Nak leaves NAK_SCHEDULED
set. When nothing else is
to be sent and ACK_PENDING or NAK_SCHEDULED is set, the adapter sends a NOP flit to carry it.
Because a sent Nak stays scheduled, an otherwise idle link carries NOPs with the Nak until a flit
is accepted. When the partner has nothing left to send, that lasts as long as the RDI stays Active,
so an L1 or L2 request does not wait for the stream to pause in this state (section 10.2).

12.3 Receiver
-------------

The receiver keeps the state listed below.

=============  =====================================  ==========================================
Name           Meaning                                After RDI Reset
=============  =====================================  ==========================================
E              next payload number expected           1
G              last good number, E-1 (0 for none)     0
KNOWN, L       L is the number of the last CRC-good   KNOWN = 0
               payload flit, valid when KNOWN is 1
NAK_SCHEDULED  a Nak is to be sent                    0
ACK_PENDING    an Ack is to be sent                   0
=============  =====================================  ==========================================

Each received flit is handled in stream order as listed below, and the rows after the first
apply to CRC-good flits. A payload flit for a stack whose FIFO cannot take it is handled as a
CRC-bad flit, except that its Ack/Nak command is still used and it sets CE OVERFLOW instead of CE
CRC.

================================  ================================================================
Flit                              Action
================================  ================================================================
CRC bad                           discard. KNOWN = 0, NAK_SCHEDULED = 1, CE CRC
explicit n, n = E                 accept. E = E+1, L = n, KNOWN = 1, ACK_PENDING = 1,
                                  NAK_SCHEDULED = 0
explicit n, 1 to 127 behind E     duplicate, discard. L = n, KNOWN = 1, ACK_PENDING = 1
explicit n, otherwise             discard. KNOWN = 0, NAK_SCHEDULED = 1
implicit, KNOWN = 1               handled as explicit with n = L+1
implicit, KNOWN = 0               discard. NAK_SCHEDULED = 1
NOP marked (B0[5] = 1)            ACK_PENDING = 1, never delivered
NOP not marked                    never delivered
PDS, all-zero header              dropped. KNOWN = 0
================================  ================================================================

Each Active entry also sets KNOWN = 0, so no implicit flit is accepted after a false PDS, an
all-zero header or a restart until an explicit number has matched. Each CRC-good flit, NOPs
included, whose command is Ack or Nak passes its number to the local transmitter (section 12.4).
An accepted flit is stored in its stack's FIFO, or dropped when that stack's LSM does not keep its
flits (section 10.3). A payload flit whose stack is not enabled is accepted and dropped.

In Format 2 the receiver takes up to S flits per lclk (eight at 512 bytes), and in the 256-byte
formats at 512 bytes two flits per lclk. It handles them in stream order, each
from the state that the flits ahead of it left. A header at a flit position that meets at least
two of conditions 1 to 3 of section 6.2, or one of them with B1[5:4] = 00b, is a PDS candidate.
With retry on, a candidate is a PDS when it meets two of the four conditions, with condition 4
taken against E as the flits ahead of it left it. With retry off it is a PDS when conditions 1
and 2 both hold. A candidate that is not a PDS is handled as a CRC-bad flit. A PDS or an all-zero
header takes effect after the flits ahead of it.

When several flits taken in the same lclk carry the Ack/Nak command, only the last of them in
stream order is passed to the transmitter. A receiver sends Nak until it accepts a flit, so an Ack
that follows a Nak names a newer number and shows the loss recovered, and a Nak is never hidden by
an older Ack. CNT_NAK_RX counts every Nak in a CRC-good header that the receiver handles, also
one that a later header of the same lclk supersedes, and that of a Format 2 realignment candidate
only once the candidate is confirmed.

12.4 Transmitter
----------------

Each payload flit is written to the retry buffer as it is first sent. The buffer holds
RETRY_DEPTH flits of 256 bytes, or 4*RETRY_DEPTH Format 2 flits, and never more than 254
unacknowledged flits. New payload stops while the buffer is full or a replay is pending. In
Format 2 it also stops while fewer than 2S more flits fit, so the buffer can stop up to 2S-1 flits
below its capacity. At 512 bytes the 256-byte formats stop while fewer than four more flits fit,
up to three flits below the capacity.

Let A be the newest acknowledged number (the last number purged) and T the newest number sent.
After the RDI leaves Reset both are 0, which counts as the number before 1. An Ack or Nak of n is
in range when n lies from A to T going forward. It is handled as follows:

* In range, the transmitter purges the flits up to and including n. A purge of at least one flit
  clears REPLAY_TIMEOUT_FLIT_COUNT, the replay count, the retrain count and the stored Nak number.
* A Nak in range starts a replay from n+1 to T, unless n equals the stored Nak number (the Nak
  that started the replay in progress or the last one completed), and n is stored. With n = T
  there is nothing to replay, but n is still stored.
* Out of range (behind A), it is ignored.

A replay started by the timer stores A, the number of the flit just before its first flit, as the
stored Nak number. The Nak that the receiver sends for the same loss then finds its number stored
and does not restart the replay or count a second one.

A replay sends the flits of its range in order, at up to one flit per flit time, with their
original numbers, stacks and payload. Their headers are formed anew by the rules of section 12.1.
A replay is decided at a flit boundary of the transmit stream. A new flit already started is
finished, written and included in the replay range.

12.5 Replay timer
-----------------

REPLAY_TIMEOUT_FLIT_COUNT is 9 bits wide and saturates at 1FFh. While the retry buffer is not
empty, the RDI is Active and the sequence-number handshake is over, it increments once per flit
sent (payload or NOP) and once per flit time in which nothing is sent. A replay of all
unacknowledged flits starts when it is 375 or more. It is cleared when any replay starts, on a purge
and while the transmit side is stopped, so a count from before the RDI left Active never starts a
replay after the next Active entry. During the handshake it stays at 0, so a timeout replay cannot compete
with handshake NOPs. A flit time is RETRY_CTRL.FLIT_TIME half-lclk.

A payload flit counts as sent, for the retry buffer and for the timer, in the lclk in which the
arbiter takes it. The timer goes on counting flit times while rdi_pl_trdy holds that flit back.
A replay counts, in CNT_REPLAY and CE REPLAY, when it is decided, also when a stall then holds the
stream and the RDI leaves Active before any of its flits is sent.

At 512 bytes with the reset FLIT_TIME an lclk holds two flit times. In the 256-byte formats each
slot of a beat then counts once, as a flit sent or as a flit time with nothing sent, so the timer
adds 2 per lclk whether the beat holds two flits, one or none. In Format 2 an lclk that sends
flits adds their number, up to eight, and an lclk that sends none adds 2. A saturated Format 2
transmitter sends its 254 flits in about 34 lclk and then adds 2 per lclk, so the count reaches 375
about 94 lclk after the oldest unacknowledged flit was sent, before its Ack returns at a 100-lclk
round trip. That early expiry follows from the rule of the reference and is reported with the
window limit (section 2).

12.6 Escalation
---------------

The replay count counts the replays started by a Nak or by the timer. The replay that ends the
handshake is not counted. Before a counted replay starts, the transmitter compares the replay count
with RETRY_CTRL.REPLAY_LIMIT, and when the count is equal or higher it requests Retrain instead of
replaying. The retrain count counts these Retrain requests and those of the handshake timeout.
Before such a request, it is compared with RETRY_CTRL.RETRAIN_LIMIT in the same way, and when equal
or higher the adapter sets UE RETRAIN_LIM and requests LinkError instead.

With the reset values, four replays without progress are followed by a Retrain, and a third
escalation to Retrain without progress goes to LinkError. Each Active entry clears the replay
count, the timer and the stored Nak number. The retrain count is kept until a purge shows
progress. Retrains requested by software, by a protocol layer or by the PHY do not count.

Once the transmitter has requested Retrain or LinkError, Naks and timeouts still start replays,
but these replays are not counted and request nothing more until the datapath stops, that is,
until the RDI leaves Active. A PHY that is slow to serve the Retrain therefore sees one request,
and the escalation does not run on to LinkError in the meantime.

12.6.1 Progress
~~~~~~~~~~~~~~~

Retry makes progress on a clean channel whatever Naks arrive. While the RDI is Active on both
sides, the sequence-number handshake is over, no stall is requested, the transmitter has requested
neither Retrain nor LinkError since the RDI entered Active, and no flit is corrupted on the channel
or dropped by a receiver for a full FIFO, the transmitter purges its oldest unacknowledged flit, or
requests Retrain or LinkError, within B lclk of the latest of these three moments: the start of
these conditions, the previous purge, and the moment its retry buffer stopped being empty.

B = 375 T + 2 S + 4 F + L_AB + L_BA

T is the flit time in lclk (RETRY_CTRL.FLIT_TIME/2) and F = 256/RDI_BYTES, which are 1/2 at
512 bytes, where B is rounded up. S is the replay-start bound of section 12.9 for the format in
use, which in Formats 3 to 6 is 2F + 7 lclk at 64 to 256 bytes and 13 lclk at 512 bytes, and the
Format 2 bound in Format 2, with P and the throttle term where they apply. L_AB and L_BA are the channel
latencies in lclk from the RDI transfer at one side to the receive port of the other. An lclk in
which rdi_pl_trdy is low at either side is not counted. Because every unacknowledged flit becomes
the oldest in turn, each is acknowledged within B times one more than the number of flits ahead of
it. With reset values, no parity, no throttled stack and zero channel latency B is as listed below.

=========  ===  ==============  ==============
RDI bytes  T    Formats 3 to 6  Format 2
=========  ===  ==============  ==============
64         4    1546            1566
128        2    780             798
256        1    397             415
512        1/2  216             230
=========  ===  ==============  ==============

The bound is derived as follows. The replay timer counts at least once per flit time while the
buffer holds a flit, and only a purge, a replay decision or an escalation clears it, so a decision
falls at most 375 T after the start. A Nak can only bring it forward, because a Nak whose number is
stored is ignored and any other Nak in range starts a replay at once. The limits decide what the
decision is, not when it falls. With the replay count at REPLAY_LIMIT it is a Retrain request, and
with the retrain count at RETRAIN_LIMIT a LinkError request. A replay decided on a clean channel
sends the oldest unacknowledged flit first and explicit, and loads its first beat into the RDI
output register within S - R lclk, where R is the 4 lclk of the receive stages and the Ack/Nak
register (6 at 512 bytes). Its last beat follows F - 1 lclk later (in the same beat at 512 bytes)
and reaches the partner after L_AB. The partner accepts the flit or takes it as a
duplicate, and either way its next header carries the Ack. That header is a NOP within
F + 1 lclk or one of the partner's next two payload flits, one flit position more with a
throttled stack, so it is at most 3F lclk later than a replayed flit would be, and it takes the
replay-start path of section 12.9 from the partner's receive port to its RDI output register
within S + 3F lclk. It arrives after L_BA and purges the flit at the Ack/Nak register R lclk
later. The sum is 375 T + 2S + 4F + L_AB + L_BA - 1 lclk. On a channel that keeps corrupting, the
same timer argument still gives a purge or an escalation request within (REPLAY_LIMIT + 1)
timer periods, because each counted replay without a purge raises the replay count.

12.7 Sequence-number handshake
------------------------------

On each Active entry the transmitter runs the sequence-number handshake. It sends one NOP flit
marked with B0[5] = 1 every 4 flit times of RETRY_CTRL.FLIT_TIME, and no payload. The spacing
holds at the RDI in every format, with and without parity: the first beats of two handshake NOPs transfer (rdi_lp_valid and
rdi_pl_trdy both 1) at least 4 flit times apart, also under rdi_pl_trdy backpressure, because the
next NOP is selected only after the previous one has transferred. In Format 2 the first beat is the
one that holds the NOP's header, and a flit time is still that of a 256-byte flit. The transmitter
leaves the handshake on the first CRC-good flit carrying an Ack or a Nak that was received since the
RDI entered Active, even one received before the local handshake began. On leaving it purges as that flit says and then replays
from the oldest unacknowledged flit, if any. This replay is not counted, and it stores the number
of the flit just before its first flit as the stored Nak number, as a timeout replay does. Later
copies of a Nak that ended the handshake are therefore ignored. If the handshake has sent 128
marked NOPs without leaving, the transmitter requests Retrain, and the request counts toward
RETRAIN_LIMIT. Unmarked fill NOPs (section 8.1) do not count. In Format 2 they can share a beat
with a handshake NOP, and in the 256-byte formats they follow a handshake NOP where parity has
moved the flit grid.

Because each CRC-good marked NOP makes an Ack pending at its receiver, each side answers the
other's handshake NOPs, and both sides leave the handshake even when one of them leaves first.

12.8 Retry off
--------------

With retry off, flits take no number and are not stored. Payload flits and NOPs carry command
01b, and there is no handshake, replay or timer. The sequence field of a NOP is 0, and that of a
payload flit is 0 but for B1[0], which carries the session bit of the flit's stack (section 13.3).
A CRC-bad flit is not delivered and sets UE CRC. A flit for a full FIFO sets UE OVERFLOW. Both
take the link to LinkError.

The receiver drops a payload flit whose B1[0] differs from its own session bit for the flit's
stack. The drop is made before delivery and before the FIFO room check, sets no error bit and is
counted nowhere, in the same way as a flit for a stack that does not keep its FIFO.

12.9 Replay-start bound
-----------------------

The replay-start time is counted from the edge at which the RDI receive port takes the last beat of
the flit that carries the Nak, to the edge at which the first beat of the replayed flit is loaded
into the RDI output register. The stages on this path are the receive stages u1 to u3 (3 lclk),
the Ack/Nak register in the sequence checker (1), the replay decision and the retry buffer read
(2), the arbiter (1), the formatter (1) and the packer (1), 9 lclk in all. At 512 bytes the
receive side has two more stages and the packer one more (section 14), 12 lclk in all, and no
flit spans beats, so no flit in progress delays a replay. The bound at 512 bytes allows one
further lclk, and a replayed flit that waits one flit position for the throttle adds 1 lclk. A flit that the arbiter
has already started is finished first, and with F = 256/RDI_BYTES the first replayed beat then
reaches the arbiter stage at most F+2 lclk after the Ack/Nak register, against 3 lclk with nothing
in progress. The stated bound allows one further flit time, 2F+1 lclk to the arbiter stage. When
parity is in effect a parity group in the way adds P = ceil(N/S) lclk, and a replayed flit that
waits one flit position for the 50% throttle (section 13.1) adds F lclk. Cycles with rdi_pl_trdy
low and a stall are not counted.

The figures are listed below in lclk. The retx unit testbench checks the F+2 figure at the
Ack/Nak port for every replay it starts, in all of its tests at 64, 128 and 256 bytes, and the
3 lclk of a replay with nothing in progress in its tests at 512 bytes. The retry checker asserts
the 2F+1 figure, or 4 lclk at 512 bytes, with P and the throttle term at the Ack/Nak port for
every replay decided in a cycle with an Ack or Nak on that port, in every top-level test of
Formats 3 to 6. It
does not count an lclk that follows a held RDI beat or a stall request by up to three lclk,
because the packer's credit passes these on to the arbiter that late.

=========  ======  ===================  ====================  ===========================
RDI bytes  F       Nothing in progress  A flit in progress    Bound
=========  ======  ===================  ====================  ===========================
64         4       9 + P                12 + P                15 + P
128        2       9 + P                10 + P                11 + P
256        1       9 + P                9 + P                 9 + P
512        1/2     12 + P               12 + P                13 + P
=========  ======  ===================  ====================  ===========================

A timeout replay has its first beat in the arbiter stage 2 lclk after REPLAY_TIMEOUT_FLIT_COUNT
first reads 375, and in the RDI output register 2 lclk after that, with the same waits for a flit
in progress and a parity group.

In Format 2 a replay beat holds whole flits, so no flit in progress delays it in the arbiter, but
the implicit PDS waits behind the flits that the packer already holds. The packer's credit keeps
its residue entries and the fill owed by closed streams, less the fill of one closing entry, within
5S+4 blocks, which leave in at most ceil((5S+4)/S) beats. While a replay is pending, the arbiter
closes the stream with the restart and not with a PDS of its own, unless the stream would run dry.
The one fill left out of the credit then needs at most ceil(6/S) beats, and one more beat starts
the replay on a new beat. The Format 2 bound is therefore 9 + ceil((5S+4)/S) + ceil(6/S) + 1 lclk,
listed below.

=========  ==============  ==================  ===========================
RDI bytes  Residue drain   Implicit PDS fill   Format 2 bound
=========  ==============  ==================  ===========================
64         9 beats         6 beats             25 + P
128        7 beats         3 beats             20 + P
256        6 beats         2 beats             18 + P
512        6 beats         1 beat              20 + P
=========  ==============  ==================  ===========================

At 512 bytes the base is the 12 lclk above, so the Format 2 bound is
12 + ceil((5S+4)/S) + ceil(6/S) + 1 lclk. The residue of the 512-byte packer is the 5S+4 = 44
blocks of the credit, and the rotation stage p0 is part of the packer's 2 lclk in the base, so the
figure holds as written.

The first beat of the replayed flit is the beat that holds its header. A replayed flit that waits
for the 50% throttle adds F lclk in Format 2 as well. The throttle NOP lane ahead of it can reopen
a stream that a PDS closed while the replay was read from the retry buffer, and the restart then
closes the stream again with a second fill.

The packer unit testbench checks the residue and fill part for every restart it sends, from the
Ack/Nak register on, against 14 lclk at 256 and at 512 bytes (the bound less the 4 lclk, or 6 at
512 bytes, up to and including that register), and measures at most 10 lclk at both widths
(``make test T=txpack_nak_sparse_w256,txpack_nak_sparse_w512``). The retry checker asserts the
Format 2 figure less the 4 lclk up to the Ack/Nak register (6 at 512 bytes), from the Ack/Nak
port to the load of the RDI output register, for every replay decided there in every top-level
Format 2 test. It adds P and leaves out the same cycles as above. The replay proof checks the
same figure without parity at 64, 128 and 256 bytes, bounded in depth (verification plan, section
9.1).

13. Stacks
==========

13.1 Transmit arbitration
-------------------------

With two stacks enabled, the adapter chooses per flit, and the stack served last has the lower
priority of the two. A stack takes part when its LSM is Active and a whole flit of it is held (in
Format 2, a lane). The choice per flit position follows this priority:

1. replay flits, while a replay is in progress,
2. a handshake NOP, when the handshake asks for one,
3. stack flits by round robin, while no replay or handshake is in progress and the retry buffer
   has room,
4. a NOP carrying a pending Ack or Nak,
5. a fill NOP, where the stream cannot pause.

For a throttled stack (STATUS.THROTTLE), no two consecutive flits on the RDI carry that stack. This
includes replayed flits and the flits on either side of a pause, and the gap is filled by the other
stack's flit or a NOP. The last stack sent is kept across pauses and forgotten when the RDI leaves
Active. A replay does not change its order to meet the rule: a replayed flit that would follow a
flit of the same throttled stack waits one flit position, filled with a NOP.

At 512 bytes in the 256-byte formats a beat holds two flit positions, slot 0 and then slot 1 in
stream order, and the choice above is made per slot, as it is per lane in Format 2. A beat carries
two flits, one flit in slot 0, or none. The round robin and the throttle run across the slots of a
beat and across beats, so slot 1 of a beat and slot 0 of the next beat are consecutive positions.
Two replayed flits of a throttled stack that follow each other are split by a NOP, and the next
beat then continues the replay with the second of them.

13.2 Receive
------------

Each accepted payload flit goes to the FIFO of the stack named in its header. The FIFO of 32
blocks (section 4.2) holds 8 flits of 256 bytes or 32 Format 2 flits. The flits that one RDI beat
completes for a stack are written together as a group of up to four blocks, two lclk after the
room check that let them in, so one earlier group can still be on its way in at that check. The
FIFO reports room while four more blocks fit beside that group, which is counted as four blocks
whatever it holds. A flit is written only while room is reported, so every write fits. A flit
refused for lack of room is handled as a CRC-bad flit (section 12.3) and sets CE OVERFLOW, or UE
OVERFLOW with retry off.

From normal flow, the sink may hold fdi_lp_ready low without any loss for the number of
consecutive flit times listed below, at the rate the adapter advertised for that stack. The
bounds hold at 64, 128 and 256 bytes. At 100% the arrivals keep pace with delivery, so the FIFO
does not recover between stalls and the figure is a total over all stalls until the arrival rate
drops.

==================  ================  ===========================================
Advertised rate     Stall bound       Checked by
==================  ================  ===========================================
100%                5 flit times      dr7_rx_backpressure, mux_rx_backpressure_full,
                                      mux_rx_backpressure_full_w64
50%                 12 flit times     mux_rx_backpressure_half,
                                      mux_rx_backpressure_half_w64
100%, Format 2      5 flit times      f2_mux_rx_backpressure_full,
                                      f2_mux_rx_backpressure_full_w64
50%, Format 2       10 flit times     f2_mux_rx_backpressure_half,
                                      f2_mux_rx_backpressure_half_w64
==================  ================  ===========================================

The bounds of the table hold at 512 bytes with margin, as derived below.

A longer stall discards flits as overflow, and the replay recovers them (correctable with retry
on). Because both stacks share one sequence space, such a stall holds up the other stack as well,
and a sink that stalls past the replay and retrain limits takes the link to LinkError.

The rows for the 256-byte formats are derived at 256 bytes, where a flit time is one lclk. When
the stall begins, the FIFO holds at most one flit and one more can be on its way in. The room
check sees a transfer one lclk late, so the flits of the stall and of the flit time of the first
transfer after it are let in against a count that has not dropped. A stall of L flit times is
therefore lossless while the flits of L + 3 consecutive flit positions fit in 8 flits. At 100%
this allows L = 5. At 50% at most half of those positions, rounded up, carry the stack, which
allows L = 13 and leaves one flit time above the table. At 128 and 64 bytes the room check lags
by less than a flit time, and the same bounds hold with margin.

In Format 2 a group is written in nearly every lclk, so the room check leaves 8 blocks beside the
count, which is two groups of four lanes. From normal flow the FIFO holds at most one group, so at
least 20 more flits are taken without loss. The RDI carries at most 256/68 such flits per flit
time, which gives the Format 2 rows of the table.

At 512 bytes the FIFO holds 64 blocks, 16 flits of 256 bytes or 64 Format 2 flits, and a group
holds up to eight blocks: two 256-byte flits or eight Format 2 flits. The FIFO reports room while
eight more blocks fit beside the group on its way, which is again counted as eight blocks. A flit
time is half an lclk and the FDI delivers a whole group per transfer, so the derivation runs in
lclk with g blocks arriving per lclk. With a write on its way in every lclk, a group is let in
while the FIFO holds at most 64 - 16 = 48 blocks. From normal flow the FIFO holds one group when a
stall of M lclk begins, and after the stall one transfer a lclk takes what one lclk brings, so the
count stays at (M + 1)g. The stall is lossless while (M + 1)g is at most 48.
The resulting bounds are listed below, in lclk and in flit times.

==================  ===========  ===========  ===========  ================================
Advertised rate     Blocks a     Bound, lclk  Bound, flit  Checked by
                    lclk                      times
==================  ===========  ===========  ===========  ================================
100%                8            5            10           fdiq_rxstall_f6_w512,
                                                           fdiq_rxstall_over_f6_w512
50%                 4            11           22           fdiq_rxstall_half_f6_w512
100%, Format 2      7 or 8       5            10           fdiq_rxstall_f2_w512
50%, Format 2       3 or 4       11           22           fdiq_rxstall_half_f2_w512
==================  ===========  ===========  ===========  ================================

At 50% a stack holds at most one of the two slots of a beat, and the room check still counts the
group on its way as eight blocks. Every bound is at least that of the table above, so the table
holds at 512 bytes. A transfer of one flit (fdi_pl_lanes 0Fh) holds its offer until it is taken,
which leaves the count after the stall unchanged, because the FIFO then held one flit less when
the stall began. The checks run the receive FIFO alone against a writer that follows the rxq_room
rule at the advertised rate, with one stall of the bound, and fdiq_rxstall_over_f6_w512 shows
that one lclk more loses a group.

13.3 Stack state and the retry buffer
-------------------------------------

The rules below keep flits sent before a stack goes down out of its traffic after it comes back:

* A stack's FIFO is kept across Retrain and L1, and flushed only on paths through Reset,
  LinkReset, Disabled or LinkError. Flits acknowledged by the receiver are therefore never lost
  in a Retrain.
* A stack's LSM sends or answers an Active request after LinkReset or Disabled only when the local
  retry buffer holds no unacknowledged flit of that stack. Until the stack is Active again, the
  partner's receiver accepts, acknowledges and drops its flits.
* With retry off no flit is held back, and the sideband handshake can overtake payload flits still
  on the main band. Each side therefore keeps a session bit per stack, which is 0 after the RDI
  has been in Reset and toggles each time that stack's LSM enters Active for the first time after
  LinkReset or Disabled. Entries from Retrain, L1, L2 or Active.PMNAK, and the first entry after
  the RDI has been in Reset, leave it unchanged. The transmitter writes the bit into B1[0] of
  every payload flit of the stack (section 6.1), and the receiver drops a flit whose bit differs
  from its own (section 12.8).

Both LSMs of a stack enter Active through the same LM Req and Rsp exchange, so the two bits agree
in every session. The receiver compares against the new value from the cycle in which the LSM
sends its LM Rsp Active, when its FIFO starts to keep flits (section 10.3), because the partner
can enter Active and send in the new session up to one sideband latency before the local LSM
enters Active. The bit itself toggles in the cycle in which the LSM enters Active. A flit of the
new session cannot arrive before that Rsp has been sent, because the partner enters Active only
after receiving it, and a flit of the old session that arrives before it is dropped because the
stack does not keep its FIFO.

14. Latency
===========

The latency bounds below hold with the link empty (no other flit, no pending Ack or Nak, no
replay and the handshake over), in Format 6, with rdi_pl_trdy and fdi_lp_ready held at 1. They
are counted from the handshake edge at one interface to the handshake edge at the other. The
bounds of 64 to 256 bytes are stated at 256 bytes and hold at every width up to 256 bytes, and
the 512-byte build has bounds of its own, no longer in time at 500 MHz.

==============  ===============  ===============  ==========================================================
Path            64 to 256 bytes  512 bytes        Counted
==============  ===============  ===============  ==========================================================
FDI to RDI      4 lclk           5 lclk           from the FDI transfer of the flit to the RDI transfer of
                                                  its first beat
RDI to FDI      6 lclk           8 lclk           from the RDI receive edge of the flit's last beat to its
                                                  FDI transfer
==============  ===============  ===============  ==========================================================

The stages of each unit at each width are listed below. The 512-byte build adds one stage to the
packer's data rotation and two to the unpacker's byte shifter and CRC check. Every other unit keeps
its stages, and state carried from one beat to the next is updated in one lclk at every width.

============  ===============  =========================================
Unit          64 to 256 bytes  512 bytes
============  ===============  =========================================
bkd_fdi       TX 1, RX 1       TX 1, RX 1
bkd_arb       1                1
bkd_txfmt     1                1
bkd_txpack    1                2 (rotation p0, RDI output register)
bkd_rxunpack  4 (u0 to u3)     6 (u0 to u5)
bkd_rxseq     1                1
============  ===============  =========================================

The bounds are checked by tb_latency_f6, which measures 4 and 6 lclk at 256 bytes, and by
tb_latency_f6_wide, which measures the 512-byte build.

15. Errors
==========

Errors are reported in two classes. Each event sets its status bit in UE_STATUS or CE_STATUS
(section 16.7), and each uncorrectable error except TX_HDR takes the link to LinkError. The events
and their actions are listed below.

==============  =====  =============================================  ==============================
Event           Class  Cause                                          Action
==============  =====  =============================================  ==============================
PEX_TIMEOUT     UE     exchange not resolved in the 8 ms timeout      LinkError
LSM_TIMEOUT     UE     LinkMgmt or parity Req past the 8 ms timeout   LinkError
NO_FORMAT       UE     no common format                               LinkError
CRC             UE     CRC error with retry off                       flit not delivered, LinkError
OVERFLOW        UE     FIFO full with retry off                       flit dropped, LinkError
RETRAIN_LIM     UE     retrain limit reached                          LinkError
TX_HDR          UE     transmit header bits [7:6] = 00b               flit dropped, fdi_pl_error
REALIGN         UE     Format 2 realignment failed, retry off         LinkError
CRC             CE     CRC error with retry on                        discard, Nak
REPLAY          CE     replay decided                                 counted in CNT_REPLAY
OVERFLOW        CE     FIFO full with retry on                        discard, Nak
PARITY          CE     parity mismatch                                counted per module
PARITY_NAK      CE     the partner refused parity                     parity stays off
SB_UNEXP        CE     unexpected sideband message                    message dropped
==============  =====  =============================================  ==============================

Both timeouts are counted as 10*LCLK_KHZ lclk (10 ms nominal), as sections 10.3, 10.4 and 11.1
describe.

16. Registers
=============

16.1 Access
-----------

The registers sit on the APB4 port in a 4 KB space. Each register is 32 bits wide at a word
offset, and the offsets and fields below are also given in ``rtl/include/bkd_regs.vh`` and
``sw/bkd_regs.h``, which must match this section. The access types are the following:

=======  ================================================================================
Access   Meaning
=======  ================================================================================
RO       Read only. A write is refused with PSLVERR and changes nothing.
RW       Read and write. Bytes whose PSTRB bit is 0 are not written.
W1C      Write 1 to clear. A 1 in a byte whose PSTRB bit is 1 clears the bit.
WC       Any write clears the whole register, whatever PWDATA and PSTRB hold.
W1S      Write 1 to start an action. The bit always reads 0.
=======  ================================================================================

Each access completes in its access phase (PREADY is 1 there, no wait states). A write takes effect
at the clock edge that ends its access phase, and a read returns the register values of its access
phase. An access to an
offset not listed in section 16.2 reads 0, writes nothing and is answered with PSLVERR. PADDR[1:0]
are ignored. PPROT is ignored. Reserved bits read 0 and ignore writes. While the adapter is in reset
PREADY is held at 0, so no access is accepted, and the first access phase after reset release is
served normally.

16.2 Map
--------

The registers and their reset values are listed in the table below.

======  ==============  ======  =================  ==============================================
Offset  Name            Access  Reset              Content
======  ==============  ======  =================  ==============================================
000h    CAP0            RO      build              RDI_BYTES, MODULES, STACKS
004h    CAP1            RO      build              RETRY_DEPTH, supported formats, multiplexing
010h    CTRL            RW      0100_033Fh         link parameters for the next exchange
014h    RETRY_CTRL      RW      00XX_0204h         replay and retrain limits, flit time
020h    STATUS          RO      live               link states and resolved configuration
030h    UE_STATUS       W1C     0000_0000h         uncorrectable error status
034h    UE_MASK         RW      0000_0000h         uncorrectable error interrupt mask
038h    UE_LOG          RO      0000_0000h         first uncorrectable error
040h    CE_STATUS       W1C     0000_0000h         correctable error status
044h    CE_MASK         RW      0000_003Fh         correctable error interrupt mask
048h    CE_LOG          RO      0000_0000h         first correctable error
050h    IRQ_STATUS      RO      0000_0000h         interrupt sources
060h    CNT_REPLAY      WC      0000_0000h         replays decided
064h    CNT_NAK_TX      WC      0000_0000h         headers sent carrying Nak
068h    CNT_NAK_RX      WC      0000_0000h         Naks received
06Ch    CNT_CRC         WC      0000_0000h         received flits with a CRC error
070h    CNT_PARITY      WC      0000_0000h         parity errors, all modules
080h    CNT_PAR_MOD0    WC      0000_0000h         parity errors on module 0
084h    CNT_PAR_MOD1    WC      0000_0000h         parity errors on module 1
088h    CNT_PAR_MOD2    WC      0000_0000h         parity errors on module 2
08Ch    CNT_PAR_MOD3    WC      0000_0000h         parity errors on module 3
======  ==============  ======  =================  ==============================================

The RETRY_CTRL reset value depends on the build, because its flit time field resets to
512/RDI_BYTES half-lclk (XX is 08h, 04h, 02h or 01h at 64, 128, 256 or 512 bytes). STATUS follows the link state and reads 0
after reset only while the PHY reports Reset. CNT_PAR_MOD1 to CNT_PAR_MOD3 exist in all
builds and read 0 for modules at or above MODULES.

16.3 CAP0 and CAP1
------------------

The capability registers report the build parameters, as listed below.

========  =======  ============  =============================================================
Register  Bits     Field         Value
========  =======  ============  =============================================================
CAP0      [9:0]    RDI_BYTES     64, 128, 256 or 512
CAP0      [18:16]  MODULES       1 to 4
CAP0      [25:24]  STACKS        1 or 2
CAP1      [7:0]    RETRY_DEPTH   retry buffer capacity in 256-byte flits
CAP1      [21:16]  FMT_SUP       bit f-1 set when Format f is supported, 3Fh in all builds
CAP1      [24]     MUX_SUP       1 when STACKS = 2 (enhanced multiplexing can be advertised)
========  =======  ============  =============================================================

16.4 CTRL
---------

CTRL holds the parameters that the adapter advertises and the parity setup. The exchange samples the
advertisement fields when it sends the capability message (section 11), and the parity fields when
it starts the parity handshake in Retrain (section 10.4). A write while the link is up therefore
takes effect at the next bring-up or Retrain. HOLDBACK acts at once. The fields are listed below.

=======  ===========  =====  ==================================================================
Bits     Field        Reset  Meaning
=======  ===========  =====  ==================================================================
[5:0]    FMT_EN       3Fh    bit f-1 enables Format f in the advertisement (csr_fmt_en)
[8]      RETRY_EN     1      advertise retry (csr_retry_en)
[9]      MUX_EN       1      advertise enhanced multiplexing, no effect when STACKS = 1
                             (csr_mux_en)
[13:12]  STACK_HALF   0      bit s: stack s receives at 50%, advertised to the partner
                             (csr_stack_half)
[16]     HOLDBACK     0      hold the capability message back and send stall messages
                             (csr_holdback)
[20]     PAR_EN       0      request parity insertion in Retrain (csr_par_en)
[26:24]  PAR_N        1      parity N, the value 1, 2 or 4 (csr_par_n)
[31]     SW_RETRAIN   0      W1S: request Retrain (csr_sw_retrain)
=======  ===========  =====  ==================================================================

PAR_N accepts only 1, 2 or 4 and only values not above MODULES. A write with another value leaves
PAR_N unchanged while the other fields of the same write take effect, and it is not an error.
SW_RETRAIN gives csr_sw_retrain as a one-cycle pulse in the cycle after the access phase, and only
when PSTRB[3] is 1. The pulse requests Retrain only while the registered RDI status is Active, and
it is ignored in any other state.

16.5 RETRY_CTRL
---------------

RETRY_CTRL sets the retry escalation and the flit time. The retry logic reads these fields
continuously, so a write takes effect from the next cycle. The fields are listed below.

=======  ==============  ==========  ==============================================================
Bits     Field           Reset       Meaning
=======  ==============  ==========  ==============================================================
[3:0]    REPLAY_LIMIT    4           replays without progress before Retrain is requested
                                     (csr_replay_limit)
[11:8]   RETRAIN_LIMIT   2           retrains without progress before LinkError is requested
                                     (csr_retrain_limit)
[20:16]  FLIT_TIME       512/RB      half-lclk per flit time, RB = RDI_BYTES (csr_flit_time)
=======  ==============  ==========  ==============================================================

A limit is tested when the next escalation step would begin (section 12.6), so REPLAY_LIMIT = 4
allows four counted replays and turns the fifth into a Retrain request. A limit of 0 escalates at
the first step. A write of 0 to FLIT_TIME leaves the field unchanged. FLIT_TIME counts half an lclk
so that the flit time of the 512-byte build, half an lclk, can be written, and odd values at the
other widths count a flit time that ends in mid-lclk as ended in that lclk.

16.6 STATUS
-----------

STATUS shows the link state and the configuration in effect, as listed below. Its fields follow
the adapter's registered copies and are at most one lclk old when read.

=======  ==========  ===========================================================================
Bits     Field       Meaning
=======  ==========  ===========================================================================
[3:0]    RDI_STS     registered RDI state, BKD_ST_* code (lsm_rdi_sts)
[7:4]    LSM0        Adapter LSM state of stack 0, BKD_ST_* code
[11:8]   LSM1        Adapter LSM state of stack 1, 0 when STACKS = 1
[12]     PEX_DONE    parameter exchange complete, format resolved (pex_done)
[18:16]  FMT         resolved format number, 1 to 6, and 0 before resolution (cfg_fmt)
[19]     RETRY       retry in effect (cfg_retry)
[21:20]  STACK_EN    stacks brought up (cfg_stack_en)
[23:22]  THROTTLE    bit s: transmit to stack s throttled to 50% (cfg_throttle)
[24]     PAR_TX      parity inserted on transmit (cfg_par_tx)
[25]     PAR_RX      parity checked on receive (cfg_par_rx)
=======  ==========  ===========================================================================

16.7 Error status, masks and logs
---------------------------------

Each error class has a status register, a mask and a first-error log. A status bit is set in the
cycle after its event, whatever the mask holds, and stays set until software clears it. The bits
of UE_STATUS and UE_MASK are listed below.

===  ==============  =======  ===================================================================
Bit  Event           Header   Cause
===  ==============  =======  ===================================================================
0    PEX_TIMEOUT     no       parameter exchange not complete within the 8 ms timeout
1    LSM_TIMEOUT     no       LinkMgmt or ParityFeature Req unanswered within the 8 ms timeout
2    NO_FORMAT       no       no common format in the exchange
3    CRC             yes      CRC error with retry off
4    OVERFLOW        yes      receive FIFO full with retry off
5    RETRAIN_LIM     no       RETRAIN_LIMIT reached
6    TX_HDR          yes      transmit flit with header byte 0 bits [7:6] = 00b, dropped
7    REALIGN         yes      Format 2 with retry off, bad fill, first flit or follower in realignment
===  ==============  =======  ===================================================================

The bits of CE_STATUS and CE_MASK are listed below.

===  ==============  =======  ===================================================================
Bit  Event           Header   Cause
===  ==============  =======  ===================================================================
0    CRC             yes      CRC error with retry on
1    REPLAY          no       replay decided (Nak, timeout or handshake exit)
2    OVERFLOW        yes      receive FIFO full with retry on
3    PARITY          no       parity mismatch on any module
4    PARITY_NAK      no       the partner answered ParityFeature.Req with Nak
5    SB_UNEXP        no       sideband message the current state does not expect
===  ==============  =======  ===================================================================

UE_LOG and CE_LOG share the layout listed below.

=======  ======  ==============================================================================
Bits     Field   Meaning
=======  ======  ==============================================================================
[15:0]   HDR     flit header {B1, B0} of the logged event, 0 for an event without a header
[18:16]  ERR     bit number of the logged event in the status register
[31]     VALID   the log holds an event
=======  ======  ==============================================================================

A log captures an event only while VALID is 0. When several events of one class arrive in the same
cycle, the lowest bit number is logged. The log is released (all fields 0) when a write clears the
status bit that ERR points to, and an event arriving in that same cycle is captured. A mask bit of 1
keeps its status bit from raising the interrupt and does not affect the status bit or the log.
UE_MASK resets to all unmasked. CE_MASK resets to all masked because replays and CRC errors are
expected events, which is the specification's own choice.

16.8 Interrupt
--------------

The irq output is a level. It is 1 while any status bit is set with its mask bit 0, and it is
computed from the status and mask registers without a further register, so it rises in the cycle
after the event and falls in the cycle after the clearing write. IRQ_STATUS shows the two sources,
as listed below.

=====  ======  ====================================================
Bit    Field   Meaning
=====  ======  ====================================================
[0]    UE      UE_STATUS & ~UE_MASK is not zero
[1]    CE      CE_STATUS & ~CE_MASK is not zero
=====  ======  ====================================================

16.9 Counters
-------------

The counters are 32 bits wide and saturate at FFFF_FFFFh. Each adds the number of events in a cycle
(0 to S for the counters fed by several flit lanes, at most 8), and the registers are listed in section 16.2.
Any write clears a counter, and section 17 gives the outcome of a read or a clear in the cycle of
an increment. CNT_PARITY counts each mismatching module in a beat, so one beat with errors on two modules adds 2,
and CNT_PAR_MODm adds 1 per beat with a mismatch on module m. Apart from a write, only an adapter
reset clears the counters, and they keep counting in all link states.


17. Concurrent requests
=======================

Where two requests meet on one register, counter, state or resource in the same cycle, the outcome
is the one listed below. Where the table says the order is free, a model must accept any order.

==================================================  ==============================================
Requests in one cycle                               Outcome
==================================================  ==============================================
W1C of a status bit and a new event of that bit     the bit stays set
W1C of the logged bit and a new event of any bit    the log is released and takes the new event
two or more events of one class                     all bits set, the lowest bit number is logged
a UE event and a CE event                           each class logs its event
counter read and increment                          the read returns the value before the increment
counter clear and increment                         the counter holds that cycle's increment
write to CTRL and the exchange sampling it          the exchange uses the value before the write
SW_RETRAIN and a retry Retrain request              one Retrain, counted toward RETRAIN_LIMIT
SW_RETRAIN while the RDI is not Active              ignored
parity Req timer expiry and its Ack or Nak          the answer wins, no LSM_TIMEOUT
LM Rsp stall and handshake timer expiry             the stall wins and restarts the timer
RxRun, a received beat and LM Req or Rsp Active     the first of them starts the transmitter
Ack and Nak decoded together (Format 2 lanes)       the one later in stream order wins
Nak and timer reaching 375                          one counted replay, from the Nak's n+1
AdvCap stall and exchange timer expiry              the stall wins and restarts the timer
Nak during a replay, new number                     purge, replay restarts from n+1 at the next
                                                    flit boundary, counted
Nak during a replay, stored number                  purge only, the replay continues
Ack during a replay                                 purge, and whether flits already purged are
                                                    still replayed is free
Nak or Ack during the handshake                     it ends the handshake (section 12.7)
replay decided while a new flit is being sent       the flit is finished and included in the replay
stall request during a PDS or in mid-flit           acknowledged at the next point where the stream
                                                    may pause, within the bounds of section 4.5
stall request while a replay is pending             the stall is served first, the replay follows
RDI LinkError and LinkReset or Disabled             LinkError
LinkError request and LinkReset or Disabled Req     LinkError
Disabled and LinkReset                              Disabled
LM Req Active from both sides                       both answer, both LSMs enter Active
LM Req LinkReset or Disabled from both sides        both LSMs enter the state (Disabled if either
                                                    asked for it), the crossing Rsps are dropped
                                                    without SB_UNEXP, also one that reaches an LSM
                                                    that has left the state for Reset
partner's LM Req Active and the LSM's own           the Req Active is kept unanswered, the
LinkReset or Disabled Req queued or sent            LinkReset or Disabled handshake proceeds
LM Req L1 or L2 crossing a LinkReset or Disabled    the PM Req is answered PMNAK, the LinkReset or
Req                                                 Disabled handshake proceeds, and the PMNAK is
                                                    dropped without SB_UNEXP also in Reset
LinkReset or Disabled request with the LSM's own    the LSM sends LM Req LinkReset or Disabled
LM Req Active on the sideband                       without waiting for the Rsp Active, and drops
                                                    that Rsp without SB_UNEXP
partner's LM Req LinkReset or Disabled and the      the Rsp of the same state follows, whether or
LSM's Rsp Active to its earlier Req Active          not the Rsp Active has gone out, and the LSM
                                                    enters the state
RDI leaves Active during a LinkMgmt handshake       the Req is abandoned and sent again when the
                                                    RDI returns to Active
RDI leaves Active after the take of a responder's   the responder enters LinkReset or Disabled
Rsp LinkReset or Disabled
partner's LM Req Active and the Rsp to the LSM's    the Req Active is kept into LinkReset or
own LinkReset or Disabled Req                       Disabled and answered from Reset
FIFO write and FDI read of one stack                both take place
APB access during reset                             not accepted, PREADY stays 0
FDI transfer during reset                           not accepted, fdi_pl_ready stays 0
APB access in the first cycle after reset           completed normally
==================================================  ==============================================
