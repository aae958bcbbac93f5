===============================
Bankstown-D2D Microarchitecture
===============================

1. Structure
============

The adapter is one top module, ``bkd_adapter``, that holds eleven units and no logic of its own
beyond the error collection. All units run on lclk and on the synchronized reset. The datapath
moves 64-byte blocks, S = RDI_BYTES/64 of them per beat, and each unit works on S block lanes
per clock. The units are listed below, with their stage counts at RDI_BYTES = 256. Section 4.10
gives the stages and buses of the 512-byte build.

============  ================================================================  ==================
Unit          Function                                                          Stages
============  ================================================================  ==================
bkd_fdi       per-stack FDI, transmit queue with header check, receive FIFO     TX 1, RX 1
bkd_arb       per-flit choice among replay, NOP and stack flits, throttle       1 (a1)
bkd_retx      retry buffer, purge, go-back-N replay, timer, escalation          read 1
bkd_txfmt     header, sequence and Ack/Nak fields, CRC                          1 (f1)
bkd_txpack    gearbox from flit lanes to beats, PDS, parity slots, stall        1 (RDI register)
bkd_parity    parity window count, accumulation, insertion and check            beside the path
bkd_rxunpack  input register, parity removal, flit extraction, CRC check        4 (u0 to u3)
bkd_rxseq     Ack/Nak decode, sequence check, stack demultiplexing              1 (s1)
bkd_lsm       registered RDI status, one Adapter LSM per stack, RDI requests    control
bkd_pex       sideband owner, parameter exchange, parity handshake              control
bkd_csr       APB4 registers, logs, counters, interrupt                         control
============  ================================================================  ==================

Shared definitions (header fields, formats, states, message codes, widths) are localparams in
``rtl/include/bkd_defs.vh``, which every module includes after its port list. Register offsets
and fields are in ``rtl/include/bkd_regs.vh``.

2. Pipeline
===========

The transmit path is bkd_fdi, bkd_arb, bkd_txfmt and bkd_txpack, whose output register drives
the RDI pins. The retry buffer is written beside the arbiter output and read back into the
arbiter. The receive path is the RDI input register in bkd_rxunpack, its three extraction stages,
bkd_rxseq and the bkd_fdi output register. The figure below shows the stages for Format 6 at 256
bytes. The number under each register is the clock edge at which it loads, counted from the
interface handshake.

.. code-block:: text

   Transmit, edges counted from the FDI transfer

   FDI --> [fdi queue] --> [a1 arb] --> [f1 fmt] --> [RDI reg] --> RDI transfer
               0              1            2            3              4
                              |  ^
                              v  |
                        [retx RAM, read 1]

   Receive, edges counted from the RDI receive edge

   RDI --> [u0] --> [u1] --> [u2] --> [u3 CRC] --> [s1 rxseq] --> [fdi FIFO] --> FDI transfer
            0        1        2         3             4              5              6

   Replay after a Nak, same count

   [s1 rxseq] --> [retx decide] --> [RAM read] --> [a1] --> [f1] --> [RDI reg]
       4               5                6            7        8         9

With the link empty, a flit taken from the FDI at an edge is in the arbiter register at the next
edge and in the RDI register at the third, so its first RDI beat transfers 4 lclk after the FDI
transfer. A received beat taken into u0 at an edge is transferred on the FDI 6 lclk later. A Nak
in the last beat of a received flit gives the first replayed beat in the RDI register 9 lclk after
that beat was taken, which is the base of the replay-start bound in the interface specification.

3. Global control
=================

bkd_lsm and bkd_pex drive the signals listed below, which every datapath unit reads. The
configuration changes only while dp_run is 0.

==============  =======  ==========================================================================
Signal          From     Meaning
==============  =======  ==========================================================================
dp_run          lsm      registered: RDI status Active and pex_done. The datapath sends and counts
                         only while it is 1, and its framing state resets when it falls
dp_start        lsm      one-cycle pulse in the first cycle of dp_run, the Active entry
dp_tx_run       lsm      registered: dp_run and the partner's receiver known to run in this Active
                         period. The transmit units (arb, txfmt, txpack, retx, parity transmit)
                         send and count only while it is 1
dp_tx_start     lsm      one-cycle pulse in the first cycle of dp_tx_run
lsm_clear       lsm      level while the registered RDI status is Reset, and in the first cycle
                         after adapter reset. Clears the retry buffer, the sequence state, the
                         exchange and the part flit of each FDI transmit queue
lsm_tx_en[s]    lsm      stack s's LSM is Active. bkd_fdi and bkd_arb take its flits only then
lsm_rx_keep[s]  lsm      stack s's LSM is in Active, Active.PMNAK, Retrain or L1, or has sent its LM
                         Rsp Active, so its flits are stored
lsm_session[s]  lsm      registered: stack s's session bit, 0 while the RDI status is Reset, toggled
                         on the first Active entry after LinkReset or Disabled. bkd_txfmt writes
                         it into B1[0] of stack s's payload flits with retry off
lsm_rx_session  lsm      per stack s, the session bit that bkd_rxseq expects with retry off. It is
                         already the new value while the LM Rsp Active is out on the way from
                         LinkReset or Disabled, so a flit of the old session is dropped as soon
                         as lsm_rx_keep[s] rises
lsm_flush[s]    lsm      flush of stack s's FIFOs on paths through Reset, LinkReset, Disabled or
                         LinkError, never while lsm_rx_keep[s] is 1. bkd_fdi holds fdi_pl_valid
                         at 0 during a flush and abandons a partly delivered flit
cfg_fmt         pex      resolved format, BKD_FMT_* code
cfg_retry       pex      retry in effect
cfg_stack_en    pex      stacks brought up, 01b or 11b
cfg_throttle    pex      per stack, the partner takes only 50%
cfg_par_tx/rx   pex      parity in effect per direction, from the next dp_start
cfg_par_n       pex      parity N, 1, 2 or 4
==============  =======  ==========================================================================

The receive units (rxunpack, rxseq, parity receive) run on dp_run and the transmit units on
dp_tx_run, so the transmit side starts up to one sideband latency after the receive side. The
evidence that starts it is a beat taken by the receiver (rxu_beat_valid_u0), the partner's RxRun
with a matching Active entry count (pex_rx_run), or a LinkMgmt Req or Rsp Active with a matching
count received while the registered RDI status is Active. dp_tx_run is 1
only while dp_run is 1, and both fall together. bkd_retx times its transmit side from dp_tx_run
and dp_tx_start, and an Ack that the receive side delivers before dp_tx_start must still end the
sequence-number handshake.

When dp_run falls, the packer residue, the receive alignment, the parity counts and accumulators,
the formatter's CRC accumulation and the arbiter's partial flit are dropped. The retry buffer, the
sequence state and the FIFOs are kept unless lsm_clear or lsm_flush says otherwise.

4. Inter-unit interfaces
========================

4.1 Stack queues
----------------

Each bkd_fdi instance offers its transmit queue to the arbiter and takes received groups from
bkd_rxseq through the signals listed below. G is the group width in blocks, 4 up to 256 bytes and
8 at 512 bytes.

===========  ======  ============  ==================================================================
Signal       Bits    Direction     Meaning
===========  ======  ============  ==================================================================
txq_count    5       fdi to arb    blocks the arbiter may take, 0 to 24. In the 256-byte formats only
                                   whole flits that passed the header check count. In Format 2 each
                                   lane counts 1
txq_data     S*512   fdi to arb    the S oldest visible blocks, lane 0 oldest
txq_protid   2*S     fdi to arb    their protocol identifiers
txq_pop      4       arb to fdi    blocks taken in this cycle, 0 to S. The queue advances at the same
                                   edge
rxq_wr       1       rxseq to fdi  write one group into this stack's FIFO (registered in bkd_rxseq)
rxq_lanes    G       rxseq to fdi  valid lanes of the group, in any pattern. A 256-byte flit fills
                                   lanes 0 to 3, or at 512 bytes lanes 0 to 3 or 4 to 7
rxq_data     G*512   rxseq to fdi  group data, the block of lane i in block i, shared by both stacks
rxq_protid   2*G     rxseq to fdi  Format 2 protocol identifier of each lane, shared by both stacks
rxq_room     1       fdi to rxseq  room for a group of G blocks beside the write on rxq_wr, one gate
                                   after registers (room for two groups, or for one with rxq_wr low)
===========  ======  ============  ==================================================================

The transmit queue holds 8 blocks, or 24 at 512 bytes, and offers a 256-byte flit only when all
four of its blocks are held, so the header check comes before selection and a source stall never
splits a flit on the link. The queue head is the storage itself, which keeps the queue to one
stage at every width. In Format 2 the kept lanes of a transfer are written packed from the write
index, so a queue entry is always one flit. fdi_pl_ready asks for room for S blocks in every
format, so S flits a clock pass at full rate, and two 256-byte flits at 512 bytes. Because that
room is known, a transfer writes all S entries from the write index, and the write index moves by
the kept lanes only, which keeps the protocol identifiers at the ports off the entries' enables.

At 512 bytes a transfer of the 256-byte formats holds whole flits, slot 0 in lanes 0 to 3 and
slot 1 in lanes 4 to 7 when fdi_lp_lanes[4] is set. Each slot's header bits [7:6] are checked
alone, and the kept slots are written packed from the write index in the same way as Format 2
lanes, four blocks each, with the identifier of the slot's own header. A dropped slot is logged as
in the interface specification, section 4.1, with the header of slot 0 when both fail. txq_pop is
then 0, 4 or 8 and never splits a flit.

A flush (lsm_flush) drops the whole flits that the arbiter has not started. At 64 and 128 bytes
the arbiter takes a 256-byte flit over several cycles and does not ask the queue again after the
first beat, so the rest of a started flit stays visible until the arbiter has taken it. Committed
flits behind it are dropped as well. They stay in the storage until the started flit has been
taken, count as used until then, and the read index then skips them. The blocks of a part flit
stay in place, together with its transfer count and the header of its first transfer, and the
protocol layer finishes that flit once the stack is Active again. Only lsm_clear, that is an
adapter reset or an RDI Reset, drops the part flit. The LSM is not Active in the cycle after a
flush, and the queue has room for the next transfer again once the arbiter has finished the
started flit.

The receive FIFO holds 32 blocks in four banks, block b in bank b mod 4, or 64 blocks in eight
banks at 512 bytes. Each group is written with its marked lanes packed in lane order, so a group
of any pattern takes one block per lane. The FIFO offers S blocks per FDI transfer, in Format 2 as
many flits as it holds up to S, and at 512 bytes in the 256-byte formats one flit in slot 0
(fdi_pl_lanes 0Fh) when it holds only one. It keeps the offered lane count until the transfer so
that a later write does not change the offer. A group let in by rxq_room lands two edges after
the check, behind the write then on rxq_wr, which the count does not hold yet. rxq_room
therefore takes rxq_wr into account, counts that write as a whole group whatever its lanes, and
stays one gate after registers because rxq_wr is the bkd_rxseq register itself.

At 512 bytes two paths are shortened for 500 MHz. The FIFO computes its next offer and room for
every block count that a group can add and picks them by the count of rxq_lanes, so no adder
follows that count. The transmit queue picks the source lane of each write one-hot, each lane
comparing the kept lanes or slots below it with the entry's rank.

4.2 Arbiter stage a1
--------------------

bkd_arb registers one beat per cycle onto the a1 bus, which feeds bkd_txfmt and the retry buffer
write. Its fields are listed below. Per-lane fields are equal in every lane and beat of a 256-byte
flit, and consumers read lane 0 (lanes 0 and 4 at S = 8).

=================  ===========================================================================
Signal             Meaning
=================  ===========================================================================
arb_valid_a1       a beat is present
arb_lanes_a1       valid lanes. All ones in the 256-byte formats, one flit per lane in Format 2
arb_data_a1        beat data
arb_sof_a1/eof_a1  first and last beat of a flit (both set in Format 2 and at S = 4 and 8)
arb_kind_a1        per lane: NEW payload (takes a number), REPLAY, or NOP
arb_seq_a1         per lane: the number (NEW from rtx_next_seq plus the NEW lanes ahead of it,
                   REPLAY from the buffer, 0 for a NOP)
arb_explicit_a1    per lane: forced explicit
arb_hs_a1          per lane: handshake NOP, header B0[5] set
arb_stack_a1       per lane: stack of a payload flit
arb_protid_a1      per lane: protocol identifier (Format 2), header B0[7:6] otherwise
=================  ===========================================================================

A 256-byte flit occupies 4/S consecutive beats with no gap up to S = 4, and at S = 8 a beat holds
one or two flits (section 4.10). The selection priority per flit is replay beats, then a handshake
NOP, then stack flits by round robin with the throttle, then a NOP carrying a pending Ack or Nak,
then a fill NOP. arb_rp_take pulses when the arbiter consumes the current replay beat. The Format
2 lane selection is in ``bkd_arb_lanes``, its per-lane replay and stack walks are in
``bkd_arb_walk``, its lane data muxes in ``bkd_arb_fields`` and the replay flits it holds in
``bkd_arb_held``. At S = 8 a second instance of ``bkd_arb_lanes`` selects the two flit slots of the
256-byte formats. A fill NOP is sent during
the sequence-number handshake too. A handshake that runs past its timeout while a Retrain waits
can meet a parity group, and a handshake NOP would otherwise stay in the packer residue until the
next one pushed it out.

bkd_fdi, bkd_arb and bkd_txfmt each decode cfg_fmt into format class flags held in their own
registers, which load every cycle. cfg_fmt is set one cycle before dp_run rises and changes only
while dp_run is 0, so the flags are settled when the datapath starts, and the format decode stays
off the selection and header paths.

4.3 Credit
----------

The only backpressure inside the transmit path is a credit from bkd_txpack to bkd_arb, counted in
flit lanes, because sixteen 68-byte flits fill seventeen blocks and parity slots take lanes.
txp_credit is registered and derived from the packer's free space. The arbiter may send a beat in
cycle t+1 with up to txp_credit(t) lanes. In the 256-byte formats txp_credit is 0 or S. Below 512
bytes it is S only while at most one beat stays in the residue, so a stall finds at most that beat
and the two in flight (a1 and f1) ahead of it. While parity has moved the flit grid the stream
cannot pause, and credit is S while the residue has room for a whole flit plus the two beats in
flight, as at 512 bytes. The credit gates the first beat of a flit only. Once a flit has started,
its remaining beats follow back to back without waiting for credit, and the packer takes them
because its room was reserved for the whole flit. Should a flit stop part way, the packer grants
exactly the credit still owed to it.

In Format 2 txp_credit counts flit lanes from 0 to S. A credit below S normally means that the
residue buffer is nearly full, so the beats it holds keep the RDI busy while a short beat arrives.
The fill still owed by closed streams beyond one closing entry also counts against the room
(section 4.6), and it can cut the credit while the residue is short. While such fill is counted,
the credit is therefore S or 0. A running stream is then either fed whole beats or closed by the
arbiter's PDS without credit (section 4.9), because a beat of fewer than S flits behind a short
residue leaves the RDI idle inside the stream.

At 512 bytes a beat holds one or two 256-byte flits, and txp_credit is 0, 4 or 8 in these formats.
Every f1 beat passes through the residue (section 4.6), so the credit is counted against the free
entries less the blocks of the credit given in the two previous cycles, a credit of 4 counting 4
blocks. The credit is 4 where only one more flit fits, and also where the residue and the credit
on its way end one flit off the beat grid, so that a beat filled to that credit completes the last
beat. A stall hold that is left with one flit in its last beat once the credit on its way has
arrived gets a credit of 4 for the flit that completes the beat.

txp_need_fill is registered and tells the arbiter that the stream cannot pause now, so the arbiter
sends a NOP flit when it has nothing else. At 512 bytes the arbiter then fills each beat to its
credit with NOP flits, because a beat of one flit behind a short residue leaves the RDI idle inside
a flit. It is 1 while the residue buffer holds a number of blocks that is not a multiple of S,
because such a residue cannot leave without more data. At 512 bytes this includes a lone flit of
four blocks. Only a parity slot changes the residue modulo S, and it does so only while par_tx_shift
is 1. That signal comes from bkd_parity and is 1 while parity insertion runs with N below S. While
it is 1, txp_need_fill is also raised in the last data blocks before every multiple of 1024 data
blocks and stays raised until data continues after it. The distance is 16 blocks at 128 bytes, 24
at 256 bytes and 68 at 512 bytes. It covers the beats on their way (a1, f1 and, at 512 bytes, the
beat in the residue) when the arbiter sees the signal, and it is never shorter than the distance at
which the stall hold is refused (section 4.6), so a stream that idles there still moves on to a
point where it may pause.
Without parity, and whenever N is at least S, txp_need_fill stays 0 at 64 to 256 bytes, so an idle
link pauses. The arbiter acts on it in every cycle, including cycles in which its own beats are
still on their way.

4.4 Retry buffer
----------------

bkd_retx exchanges the signals listed below with the arbiter, bkd_rxseq and the RDI pins.

====================  =======================  ======================================================
Signal                Direction                Meaning
====================  =======================  ======================================================
rtx_next_seq          retx to arb              number for the next NEW flit (lane 0). It already
                                               counts the NEW flits on a1 in the same cycle
rtx_room              retx to arb              registered: four more flits fit at 512 bytes, two
                                               more at 256 bytes, one more at 64 and 128 bytes,
                                               counting blocks, the 254-flit
                                               window and a new flit starting on a1 this cycle. In
                                               Format 2: 2S more flits fit in 4*RETRY_DEPTH and the
                                               254-flit window, counting the flits on a1 in the cycle
                                               it is computed, so a beat of S NEW flits may follow
                                               while one more such beat is on a1
rtx_replay            retx to arb              from the replay decision, in the decision cycle
                                               itself, until its last beat is taken. No NEW flit is
                                               sent while it is 1
rtx_rp_*              retx to arb              replay beat stream in the a1 layout, held until
                                               arb_rp_take. rtx_rp_first is set on every beat of a
                                               replay's first flit
rtx_hs, rtx_hs_nop    retx to arb              handshake in progress, and a one-cycle request for one
                                               handshake NOP (one per 4 flit times)
rxs_ack_*             rxseq to retx            one Ack or Nak number per cycle, registered, the
                                               last of its group in stream order
rxs_nak_cnt           rxseq to retx            Naks in the group, 0 to 8, for CNT_NAK_RX
arb_hs_a1             arb to retx              per lane: handshake NOP on a1
rdi_lp_valid,         pins to retx             RDI transfers, to space handshake NOPs where they
rdi_pl_trdy                                    leave
txp_hs_p1             txpack to retx           per lane of the RDI output register: the lane
                                               holds the header of a handshake NOP
dp_run                lsm to retx              receive run. An Ack that arrives while it is 1 and
                                               the transmit run is not yet 1 is held for the
                                               handshake
rtx_retrain_req       retx to lsm              pulse: REPLAY_LIMIT reached or handshake timeout
rtx_ue_retrain_limit  retx to lsm, csr         pulse: RETRAIN_LIMIT reached
rtx_empty             retx to lsm              no unacknowledged flit
rtx_stack_pend        retx to lsm              per stack: an unacknowledged flit of that stack exists
====================  =======================  ======================================================

The buffer holds 4*RETRY_DEPTH blocks in S single-port banks, and block g of the stream is placed
in bank g mod S. A 256-byte flit takes four blocks and a 68-byte flit one. At 512 bytes the eight
banks hold ceil(RETRY_DEPTH/2) rows, so the stream wraps after 8*ceil(RETRY_DEPTH/2) blocks, an
even number of 256-byte flits, while the occupancy stays capped at RETRY_DEPTH flits. Flit k then
takes banks 0 to 3 when k is even and 4 to 7 when it is odd, in row k/2 rounded down. It is written only
outside a replay and read only during one, because the arbiter sends no NEW flit while rtx_replay
is 1, so one port per bank is enough. The replay address of number q is computed from the oldest
flit's position and the distance (q - oldest) mod 255, with no search. The stack and protocol
identifier of each flit are kept in flops indexed by sequence number.

In Format 2 the NEW lanes of an a1 beat are ranked in lane order, NOP lanes between them skipped,
and the flit of rank j is written at position p+j, so each bank has its own row in that cycle. A
replay beat reads the next min(S, flits left) positions, one per bank, and turns them back into
lane order. Its lanes are contiguous from lane 0, with rtx_rp_sof and rtx_rp_eof set on every
beat and rtx_rp_first on the first. At 512 bytes the 256-byte formats use the same ranking with
the four lanes of each NEW slot, so the two flits of a beat go to the two halves of the banks,
and a replay beat reads min(2, flits left) flits from any start flit. The second flit of a read
from an odd flit lies in the next row. The beat has lanes 0Fh or FFh and is taken whole.

The replay read forms its next number, position and bank rows both for the oldest flit and for
the read pointer, from registers, and the load decision only selects one. The flits left from the
oldest flit are the unacknowledged count. The stack and protocol identifier of the lanes are
looked up in the cycle after the bank read, for the numbers of both read candidates, because no NEW
flit is written while a replay reads, and the registered load decision picks one result.

bkd_retx is built from the submodules listed below.

==============  ===================================================================================
Submodule       Function
==============  ===================================================================================
bkd_retx_ctl    window, Ack and Nak handling, replay and retrain decisions, replay timer, stacks
bkd_retx_hs     sequence-number handshake, handshake NOP requests and their spacing, timeout
bkd_retx_buf    banks, buffer write, replay reads and the prefetch queue
==============  ===================================================================================

A handshake NOP is requested only after the previous one has transferred on the RDI and 4 flit
times less 4 lclk more have passed, because a request takes at least 4 lclk to reach the RDI. This
keeps the spacing at the RDI under rdi_pl_trdy backpressure, behind the packer residue and across
parity slots. In Format 3 the header leaves with the last beat of its flit, so the wait is
shortened by the 4/S - 1 beats ahead of it. Where 4 flit times are no longer than those 4 lclk
(RETRY_CTRL.FLIT_TIME of 2 or less, in half-lclk), the request is made in the cycle of the
transfer itself, so the NOPs leave 4 lclk apart at 512 bytes.

The transfer is found from a tag that travels with the NOP, not from the bytes on the RDI. As the
design stands, no other word that can reach the RDI during the handshake matches a marked NOP
header, because NOP payload is zero and a parity byte carries only bit 0. The tag keeps the
spacing independent of what the other words hold. The tag is one
bit per lane and moves in step with the bytes of the header, so it follows the flit through
rdi_pl_trdy stalls, parity slots, PDS and restart fill and the Format 2 word rotator. bkd_retx
takes a transfer with any bit of txp_hs_p1 set as the departure, so only rdi_pl_trdy and an OR
over the lanes lie ahead of the request register. The tag's path is listed below.

==========  ==================  ==========================================================
Unit        Tag                 Lane or block that carries it
==========  ==================  ==========================================================
bkd_arb     arb_hs_a1           every lane of the NOP, and every beat of a 256-byte NOP
bkd_txfmt   txf_hs_f1           the f1 lane that holds the header: lane 0 of the first beat,
                                in Format 3 lane S-1 of the last beat, in Format 2 the NOP's
                                own lane
bkd_txpack  residue entry bit   the block that holds the header, through the residue buffer
bkd_txpack  word bit            Format 2: the header's word, through the word rotator into the
                                block that holds it
bkd_txpack  txp_hs_p1           the lane of the RDI output register, 0 in parity and fill lanes
                                and while rdi_lp_valid is 0
==========  ==================  ==========================================================

A 68-byte flit is longer than a block, so a block holds the header of at most one flit and one
bit per block is enough. For the same reason the first word of a flit never waits in the carry
register, which therefore has no tag. When the transmit run falls, the tags in the residue buffer and the
output register are dropped with the data, and bkd_retx restarts its handshake state in the same
cycle.

An Ack or Nak that arrives while only the receive side runs, or in the dp_start cycle, is held and
handled in the first cycle of the handshake, which it ends. Once retry has requested Retrain or
LinkError, the replay and retrain counts no longer grow and the handshake timeout is off until the
transmit run falls.

With retry on, rxs_nak_cnt goes to CNT_NAK_RX in every cycle, dp_run or not. Groups of beats taken
before dp_run fell still pass the receive pipeline and their Naks are counted, although their Ack
or Nak is no longer applied (Known Issues, section 4).

A replay is decided in the cycle the Ack or Nak arrives on rxs_ack_*, and a timeout replay reads
the bank in its own decision cycle. The first beat is on rtx_rp_valid two cycles after the Ack or
Nak and in the a1 register one cycle later. A new flit that is still being written keeps the port
until its last beat is in, and the replay then starts from the oldest flit. Replay beats pass
through a prefetch queue of three beats, so that the arbiter can take a beat every cycle while the
bank read takes one. A beat read into an empty queue is offered straight from the bank and counted
in the queue only when it is not taken at once. Every read beat is written at the write pointer,
which is always free because a read is issued only with room for it, so the arbiter's take moves
the pointers but never gates the queue's data enables. When a Nak restarts a replay, the prefetched beats of the old
order are dropped and rtx_rp_valid can fall without a take while the new order loads. A restart
waits until no replay flit is half taken, and reads of the old order go on until then so that the
rest of that flit arrives back to back.

4.5 Formatter stage f1
----------------------

bkd_txfmt builds the header of each flit from the a1 fields and the receiver's Ack state
(rxs_ack_pend, rxs_nak_sched, rxs_good_seq), computes the CRCs and registers the result on the f1
bus. Each f1 lane is 544 bits. In the 256-byte formats the low 512 bits are the block with its
header and CRC bytes filled in. In Format 2 a lane is one whole 68-byte flit. txf_ack_sent pulses
when a header that carries the Ack/Nak command leaves, and txf_nak_sent_cnt counts the headers of
the beat that carry a Nak. txf_restart_f1 marks a Format 2 implicit PDS before the beat, and
txf_hs_f1 marks the lane that holds the header of a handshake NOP (section 4.4). Each CRC is the XOR
of two 64-byte block contributions (``rtl/common/bkd_crc16_blk.v``, one instance per 128-byte half),
because a CRC that starts from 0000h is linear. At S = 1 and 2 the contributions are accumulated
across the beats of a flit. At 512 bytes each slot has its own header, its two CRC engines and its
handshake tag (lane 4 for slot 1, or lane 7 in Format 3), and txf_nak_sent_cnt counts up to two Nak
headers in these formats and up to eight in Format 2.

The formatter keeps the explicit state and the number of the last payload flit sent, so a flit
carries the Ack/Nak command only when its number is that number plus one (interface specification,
section 12.1). The rules run over the slots of a 512-byte beat in order, and once slot 0 has carried
the command a payload flit in slot 1 carries its number. In Format 2 only the first lane of a beat
that carries the command can be implicit, because the command clears the pending Ack for the lanes
after it. Each lane therefore decides from the registered state and its nearest payload lane ahead,
a prefix OR finds the first carrier, and each lane computes the CRC term of both headers it can
take, so that only a final select waits for the choice. In every format the header enters the CRC
through its own 16-bit term, so the Ack decision stays off the XOR trees of the data. A Format 2
lane (``bkd_txfmt_lane``) takes three terms: payload bytes 0 to 61 in the first message half,
payload bytes 62 and 63 in the second, and the header, whose term is formed for the explicit and
the Ack/Nak header and selected by the lane's decision.

4.6 Packer and parity
---------------------

bkd_txpack owns the RDI output register. It fills each beat it loads with flit blocks in stream
order and leaves the lanes that bkd_parity marks in par_tx_mask for parity. It presents the beat
being loaded on txp_next_data with txp_load, and bkd_parity returns the parity blocks
combinationally on par_tx_data, including the data blocks earlier in the same beat that close the
window. Blocks displaced by parity slots wait in a residue buffer of 5S+4 blocks, which is sized for
one whole flit, the two beats in flight and the blocks that parity has pushed into later beats.
The buffer is built from flops, and its cost is listed below.

=========  ============  ===========
RDI bytes  Blocks        Flops
=========  ============  ===========
64         9             4,608
128        14            7,168
256        24            12,288
512        44            22,528
=========  ============  ===========

At 512 bytes the residue is the rotation stage p0. Every f1 beat is written into it in the cycle it
arrives, and the output register takes only entries written in earlier cycles, so the rotation
of the incoming lanes into residue order and the head select lie in separate stages and a flit
leaves the packer 2 lclk after f1. The head offset, the count and the tail are updated in one cycle
from the registered state, as at the other widths. A part beat (a lone flit, or blocks moved by a
parity slot) waits in the residue, the stream may pause behind any whole number of beats there,
and a drain of the residue withholds credit only while a whole beat more than the beat in flight
remains after the next load, counting a credit of 4 on its way as half a beat.

At 512 bytes the lane plan does not wait for par_tx_mask. bkd_parity also drives both candidates
of the mask for the next cycle, and the packer loads its own copy of the mask from them with
txp_load, so the copy equals par_tx_mask in every cycle and the ranks of the data lanes come from a
register of the packer. The candidates are listed below. With the ranks known a cycle ahead, the
residue entry of every output lane (the head plus the lane's rank) is formed for both outcomes of
the load and registered, and the late load decision picks one of the two. In Format 2 every rank
keeps its own residue position as a one-hot register, which moves with the head. Every free residue
entry that a beat can reach is written in every cycle, so its enable comes from registers alone,
and the valid and slot flags of the incoming beat decide only how far the tail moves. Free entries
therefore hold stale blocks, which txp_next_data shows only in cycles without txp_load, where
bkd_parity does not read it. Below 512 bytes the packer uses par_tx_mask and leaves the candidates
unread.

==================  ====  ========================================================================
Signal              Bits  Value
==================  ====  ========================================================================
par_tx_mask_step    S     par_tx_mask of the next cycle when txp_load is 1 in this cycle
par_tx_mask_hold    S     par_tx_mask of the next cycle when txp_load is 0 in this cycle
==================  ====  ========================================================================

With parity at S = 4 every flit leaves residue once the grid has moved, and the residue does not
shrink while whole flits flow. The packer runs the stall handshake. On rdi_pl_stallreq it stops
granting credit at the next point where the stream may pause (below 512 bytes in the cycle of the
request, unless parity has moved the grid), raises rdi_lp_stallack once
everything in flight has drained, holds it also when the transmitter starts under the request,
and drops it in the cycle after rdi_pl_stallreq falls. A held
stream still takes in its residue and the credit on its way, up to 5S+4 blocks and at 512 bytes
three beats more. A parity slot in that drain would move the grid under the held stream, so the
hold is not taken within that many data blocks of a multiple of 1024 while par_tx_shift is 1
(14 at 128 bytes, 24 at 256 bytes and 68 at 512 bytes). txp_need_fill is raised over these
blocks, and the stream runs on with NOP flits past the parity slot to the next pause point. It
reports txp_paused when the stream is stopped at a flit boundary on a beat boundary with nothing
held. Format 1 beats pass straight through, and an unresolved format gets no credit. The format
class is decoded from cfg_fmt into registered flags, which are settled before dp_run rises.

In Format 2 the same residue entries hold the stream in whole blocks, and a word rotator places
the incoming flits behind a carry register of up to 15 words (60 bytes) that holds the block not
yet complete. Every flit, PDS header and fill starts on a 4-byte boundary, so the rotator shifts
by 32-bit words. In one stage the f1 lanes pass through the rotator and, when the residue is
short, straight into the RDI register, so the packer stays at 1 lclk as the interface
specification, section 12.9, counts it. A PDS or restart closes the stream by writing the
carry (padded with zeros) or a zero block as one entry tagged with the number of zero blocks
owed after it. The fill up to the next multiple of 256 data bytes and to the end of the beat is
produced on the output side, from the data slot count modulo 4 and the lanes left in the beat,
so it takes no residue space. At 512 bytes the new entries reach the output register from the
residue only, and txp_level leaves out the beat that loads next, which the arbiter's fill rule
counts on f1 (section 4.9). The Format 2 additions are listed below.

==================  =========  ====================================================================
Item                Bits       Use
==================  =========  ====================================================================
carry register      480        words of the incomplete block, with a 4-bit count
entry tags          2 each     zero blocks owed after a closing entry (0, 1 or 2)
fill count          3          zero blocks still owed by a closed stream
slot count          2          data slots since the transmit datapath started, modulo 4
==================  =========  ====================================================================

In every framed format each residue entry also holds one handshake tag bit, set when its block
holds the header of a handshake NOP (section 4.4).

The fill sizes that follow from this are listed below, in data blocks after the block that holds
the PDS header or ends the closed stream.

==========================================  ================  ===============================
Part                                        Blocks            Note
==========================================  ================  ===============================
two whole zero blocks                       2                 1 after a restart with no carry
up to a multiple of 256 data bytes          0 to 3
to the end of the beat                      0 to S-1          0 without parity
==========================================  ================  ===============================

A beat of k flits adds at most k+2 entries (one for the block its carry completes and one for a
closing entry), and three such beats can be on their way when credit is given. txp_credit is
therefore the number of free entries of the 5S+4, less 6 and less the credit of the two previous
cycles, capped at S. The free entries are counted after the current cycle with no beat assumed to
leave, so a PHY that holds rdi_pl_trdy low cannot overrun the buffer. The credit is 0 while
txp_pause_req is 1. Under saturation at S = 4 the unit testbench measured 3.766 flits per lclk
(94.15% payload) without parity and 3.761 (94.03%) with N = 1, which is the rate of the RDI itself.
At S = 8 it measured 7.529 flits per lclk (94.11%) without parity and 7.522 (94.03%) with N = 1
(``make test T=txpack_sat_w512,txpack_sat_par_w512_n1``). txp_paused is 1 in Format 2 when the
stream is closed, the residue is empty, no fill is owed and the output register is empty.

A restart waits behind the flits already held and behind the fill of every closing entry among
them. The fill still owed by closed streams therefore also counts against the credit, each closing
entry at its whole zero blocks and the largest pad to four data blocks, less the fill of one
closing entry. A stream opened behind a single PDS gets its credit as if no fill were owed, and
several PDS in quick succession cannot queue more than one uncounted fill ahead of a restart.

Both masks, par_tx_mask and par_rx_mask, come from registers of their own, loaded with the
classes of the next beat's lanes, so that the lane selects they drive are not loaded by the
fan-out of the parity fold. On the receive side bkd_parity marks the parity lanes of each input
beat in par_rx_mask, checks them and registers the result, so par_err_module pulses for the module that carried a mismatching
byte one cycle after u0. The slot count, the parity accumulators and the error check all stay
cleared while dp_run is 0 or parity is off for that direction.

4.7 Receive path
----------------

bkd_rxunpack has four stages up to 256 bytes and six at 512 bytes. u0 registers the RDI beat
while dp_run is 1. u1 removes the parity lanes. In the 256-byte formats it assembles flits from
the remaining blocks, holding at most three blocks of a flit that continues in the next beat, and
a beat that holds only parity produces nothing. In Format 2 (``bkd_rxunpack_f2``) it cuts 68-byte
flits from a span of up to 32 held words followed by the data blocks of the beat, judges each
header and runs the realignment of section 4.9. u2 runs the CRC engines, four on a 256-byte flit,
and in Format 2 one low-half engine per lane with a small term for flit bytes 64 and 65. u3 drops
256-byte flits with an all-zero header and presents one group per cycle on the bus listed below.
rxu_resync_u3 also pulses three cycles after dp_start, five at 512 bytes. The header and the CRC
result are copied to every lane of a 256-byte flit, and a Format 1 beat is one group. The format class is decoded from cfg_fmt into registered flags,
which are settled before dp_run rises.

At 512 bytes a stage after u0 packs the data lanes toward lane 0, so the flit assembly and the
Format 2 grid take registered lanes, and a register splits the CRC engines from their compares.
The parity lanes of a beat form one run of at most four lanes there (interface specification,
section 8.3), so the packing stage gives each slot its own lane below the run and the lane one
run length above it from the run on. The run length is decoded from shifted copies of
par_rx_mask, and the checker asserts the single run.
Only the state carried from beat to beat (the held blocks, the grid and the realignment state)
stays in one stage. cfg_retry is registered there as well, like the format flags. The stages at each width are listed below. The output ports keep their u3
names at every width.

==========================================================  ===============  ===============
Function                                                    64 to 256 bytes  512 bytes
==========================================================  ===============  ===============
RDI input register                                          u0               u0
parity lane removal and packing                             u1               u1
flit assembly, Format 2 grid and realignment                u1               u2
CRC engines                                                 u2               u3
CRC compare                                                 u2               u4
all-zero header drop and output group                       u3               u5
==========================================================  ===============  ===============

The group has eight lanes at 512 bytes. In the 256-byte formats a beat then completes up to two
flits, which take slots 0 and 1 of the group in stream order, so rxu_lanes_u3 is 0Fh, F0h or FFh.
A CRC-good flit with an all-zero header is dropped from its slot, the other flit keeps its slot, and the
resync comes with the group. bkd_rxseq takes it between the two slots, which is where the dropped
flit lay in the stream whichever slot it held. In Format 2 a beat at 512 bytes holds at least
four data lanes, so a candidate is always decided in its own beat, no candidate is held and no
beat completes more than eight positions.

The Format 2 grid is cut in 4-byte words, because every flit, PDS header and fill starts on a
4-byte boundary. A realignment candidate is tested before the beat's group is registered, so u1
holds its own CRC engines for it. The candidate at the first data lane uses a low-half engine on
that lane. Its follower starts at byte 4 of the next block and ends at byte 7 of the block after,
so each follower check sums a low-half engine on the 60 head bytes, shifted down by one word, with
small terms for the 6 tail bytes, and compares the result with tail bytes 6 and 7. Three such
checks cover the places a follower can lie in: the held second block with the first data lane of
the beat, data lanes 0 and 1, and data lanes 1 and 2. Only the checks whose lanes exist in the
build are generated. The header rules take a few gates on the header bits and join the CRC
compares only at their final AND.

A candidate whose follower is not complete in its beat is held in the residue. When only its
first block has arrived, the block is held with its low-half CRC and header result, and the next
beat completes the candidate. When the candidate and the first 60 bytes of its follower have
arrived, both blocks are held and the next beat decides it. At 64 bytes a held second block also
started a beat, so it is kept as a second candidate and is tested in turn when the first fails.
Once a held candidate is confirmed, the continued grid starts from it, and positions that complete
beyond S lanes stay in the residue for the next beat. The residue therefore holds up to 32 words
and the span shifter takes shifts of 0 to 32 words.

The header for rxu_ue_realign is chosen one stage later from registered cause flags, the header
of the held candidate and the header of the last PDS lane, which keeps the choice off the u0 to u1
path. The choice between the continued and the fresh grid, the fill count and the residue are
computed from the beat's data and the state alone. The beat strobe, which carries dp_run and the
format flag to several hundred loads, only gates the outputs to u1 and enables the state
registers, so it is never ahead of the grid arithmetic. The fill count of each flit position and
the decrement of fill_left_q carry a keep attribute, because synthesis would otherwise merge them
into one subtract behind the late PDS and grid selects. The Format 2 state of u1 is listed below.

================  =====  ========================================================================
Register          Bits   Use
================  =====  ========================================================================
aligned_q         1      the grid runs
pending_q         1      a realignment candidate waits for its own bytes or for its follower
follow_held_q     1      the candidate and the first 60 bytes of its follower are held
second_q          1      the held second block started a beat and is the next candidate
residue_q         1024   words of positions that continue in the next beat, or held candidates
residue_len_q     6      words held, 0 to 32
residue_words_q   6      copy of residue_len_q for the flit positions, off the shifter's fanout
held_crc_q        16     low-half CRC of the first data lane of the last beat
held_fit_q        1      that lane's header meets the realignment header rule
phase_q           2      data blocks since dp_start, modulo 4, for the fill length
fill_left_q       3      blocks of PDS fill still to check, retry off
armed_q           1      no non-zero first-lane header judged yet in this realignment
================  =====  ========================================================================

===============  ===========================================================================
Signal           Meaning
===============  ===========================================================================
rxu_valid_u3     a group is present
rxu_lanes_u3     valid lanes. All four for a 256-byte flit, one flit per lane in Format 2
rxu_data_u3      group data as received, header and CRC bytes still in place
rxu_hdr_u3       per lane, the 16-bit header {B1, B0}
rxu_crc_ok_u3    per lane, every CRC of the flit matched
rxu_resync_u3    pulse on a PDS, an all-zero header or dp_start
rxu_pds_u3       per lane, Format 2: the lane is a PDS candidate (header only)
rxu_ue_realign   pulse with the group of the beat that shows a realignment error, retry off
rxu_ue_hdr_u3    header {B1, B0} for UE_LOG while rxu_ue_realign is 1, otherwise 0
===============  ===========================================================================

bkd_rxseq applies the receive rules to each valid lane in stream order in one stage, passes every
Ack or Nak found in a CRC-good flit (NOPs included) to bkd_retx, zeroes the adapter bytes and
writes accepted payload to the stack's FIFO.

bkd_rxseq registers the format decode of cfg_fmt and is built from the submodules listed below.
Their registers all load at the s1 edge, so the split adds no stage.

==================  ============================================================================
Submodule           Function
==================  ============================================================================
bkd_rxseq_decide    compares each lane header with E and L, chains the lanes in stream order and
                    holds E, G, L, KNOWN, the scheduled Nak and ACK_PENDING
bkd_rxseq_lane      receive rules of one flit, selected by the state the lanes ahead left
bkd_rxseq_ack       last Ack or Nak of a group for bkd_retx, Nak count, CRC and overflow events
bkd_rxseq_demux     adapter byte masks, one lane mask per stack and the rxq_* registers
==================  ============================================================================

bkd_rxseq_decide has no subtract on the path from a lane header to the lane chain. Each cycle it
registers, from E, every number E + k (modulo 255) in use and the first number of the duplicate
span behind it, and it registers one-hot how far E moves in the group (rxs_delta_q). The
registered distance selects from these registers the windows that stand for the current E, and
each header and L are compared with every selected window in parallel by equality and magnitude
compares, so no select follows a compare. L is held as its anchor (rxs_source_q) and the implicit
flits taken since (rxs_since_q), both one-hot, beside the anchors of the last group
(rxs_anchor_q), and it is formed from them early in the next cycle, which keeps the wide select
of L off the end of the lane chain. The group valid and cfg_run select the results of the lanes
only at the registers.

Each bkd_rxseq_lane moves the one-hot accept count bit by bit, selects its other outputs by a lane
class taken from the header alone, and hands on to the next lane whether an implicit flit there
would be accepted or repeated, so the distance from L+1 to E is decoded once per lane and off the
chain. The proof in ``formal/rxseq_split`` (run by hand with its ``run.sh``) shows the five
modules equal at the bkd_rxseq ports, cycle for cycle, to those of commit b1ab546, which took one
subtract per anchor, by k-induction for both stack counts. It covers the four-lane group of the
64- to 256-byte builds only, because the reference has no eight-lane group. It also shows that E
is never 0 after reset. bkd_rxseq_ack
takes the header of the first failing lane for the error log through a one-hot select, so the late
lanes of the chain only gate an AND-OR of the headers.

4.8 Link control
----------------

bkd_lsm registers rdi_pl_state_sts (lsm_rdi_sts) and computes every LSM's next state from that
same sample, so no LSM is Active unless the registered status is Active. bkd_pex owns the
sideband. bkd_lsm sends its LinkMgmt messages through bkd_pex (lsm_sb_valid and lsm_sb_msg, held
until pex_sb_taken) and receives them on pex_lm_valid and pex_lm_msg. bkd_pex flags unexpected
messages of every other kind, and each LSM judges its own LinkMgmt messages against the interface
specification, section 9.3. Their other control signals are listed below.

==================  ==========  ==================================================================
Signal              Direction   Meaning
==================  ==========  ==================================================================
lsm_rdi_sts         lsm to pex  registered RDI status, for the parity answer
lsm_pm_exit         lsm to pex  the RDI is in L1 or L2 and a stack wakes. Opens the parity
                                handshake like Retrain entry
rxu_beat_valid_u0   rxunpack    a beat taken by the receiver, one of the signs that the partner's
                    to lsm      receiver runs
pex_par_done        pex to lsm  no local ParityFeature Req waits for its answer. Retrain exit and
                                PM exit wait for it
pex_par_first       pex to lsm  level from a resolution with CTRL.PAR_EN set until a parity
                                handshake starts. bkd_lsm requests Retrain while it is 1 and the
                                RDI is Active
pex_rx_run          pex to lsm  the partner's RxRun matches the local Active entry count
pex_entry_cnt       pex to lsm  the local Active entry count, 8 bits, already the new value in the
                                first cycle of registered RDI Active. The LSMs send it in LM Req
                                and Rsp Active and compare received ones with it
pex_sb_sent         pex to lsm  pulse: the LinkMgmt message taken last leaves on the sideband
                                pins. The LSM handshake timers start from it
rxs_nak_only        rxseq to    NAK_SCHEDULED set and ACK_PENDING clear, so that the stream
                    lsm         carries only repeats of the Nak. Lets the L1 or L2 request be
                                made while the stream runs
pex_ue_par_timeout  pex to top  pulse: a ParityFeature Req reached the 8 ms timeout, joins UE
                                LSM_TIMEOUT
lsm_ce_sb_unexp     lsm to top  registered pulse: an LSM dropped an unexpected LinkMgmt message,
                                joins CE SB_UNEXP with pex_ce_sb_unexp
==================  ==========  ==================================================================

The top collects every unit's uncorrectable event pulses on ue_event, and bkd_lsm requests
LinkError for every bit except TX_HDR.

lsm_clear is also 1 in the first cycle after adapter reset, which is not a sample of the RDI.
bkd_pex therefore sends no AdvCap or AdvCap stall and holds the exchange timer until it has seen
lsm_clear in a later cycle. After an adapter reset with the RDI out of Reset, the exchange then
starts only once the link has passed through Reset (interface specification, section 11.1).

The millisecond timers count lclk, and each counter is sized from its own count in LCLK_KHZ, so
no width changes by hand between builds. The timers and their sizes at 500 MHz are listed below.

=========================  ========  ===========  ================  ====
Timer                      Unit      Count        Count at 500 MHz  Bits
=========================  ========  ===========  ================  ====
LinkMgmt Req timeout       bkd_lsm   10*LCLK_KHZ  5,000,000         23
LinkMgmt Rsp stall period  bkd_lsm   4*LCLK_KHZ   2,000,000         21
exchange timeout           bkd_pex   10*LCLK_KHZ  5,000,000         23
AdvCap stall period        bkd_pex   4*LCLK_KHZ   2,000,000         23
ParityFeature timeout      bkd_pex   10*LCLK_KHZ  5,000,000         23
=========================  ========  ===========  ================  ====

The AdvCap stall period runs on a counter of the exchange timer's width.

4.9 Format 2 lanes
------------------

In Format 2 every lane of a bus between units carries one whole 68-byte flit, and the lanes of a
beat are in stream order with lane 0 first. The rules below fix how each unit fills and reads
its lanes, so that the units can be built and tested apart.

* bkd_fdi. An FDI transfer holds up to S flits in lanes contiguous from lane 0. txq_count counts
  flits, txq_data holds the payload blocks of the S oldest flits, txq_protid their protocol
  identifiers and txq_pop takes 0 to S flits. A lane whose identifier is 00b is dropped at the
  queue input, with fdi_pl_error and UE TX_HDR logging the header {00h, identifier in bits 7:6}.
  Several dropped lanes of one transfer give one pulse and one log entry.
* bkd_arb. A beat on a1 holds up to the granted number of lanes, contiguous from lane 0, each
  NEW, REPLAY or NOP, and arb_sof_a1 and arb_eof_a1 are 1 on every beat. A NEW lane takes
  rtx_next_seq plus the number of NEW lanes ahead of it in the beat. A beat never holds both NEW
  and REPLAY lanes. arb_restart_a1 is 1 on the first beat of every replay, the handshake replay
  included, and asks for an implicit PDS ahead of that beat's lanes. arb_pds_a1 is 1 when a PDS
  follows the beat's lanes (a PDS beat may hold no lane), and arb_pds_seq_a1 then holds the next
  new number after those lanes (0 with retry off). The stream runs from the first lane after
  dp_start, a restart or a PDS. The arbiter sends a PDS when the stream runs and, in a cycle with
  credit, it has no lane to send, and also when txp_pause_req is 1. It also sends one with no
  credit when txp_level and the lanes on a1 and f1 add up to at most 3S, because the packer can
  withhold credit for owed fill and the stream would otherwise run dry. The packer then gives
  credit in whole beats, so a beat with lanes in a short stream is filled to S lanes and the PDS
  follows in time. While rtx_replay is 1 the PDS of a credit cycle is held back, so the restart
  closes the stream, and a stream that is that short is kept running with a fill NOP lane
  instead. While txp_pause_req is 1 it sends no lane. A PDS beat holds no lane, and a PDS during
  a pause request needs no credit. Every flit position counts for the throttle, so a flit of a
  throttled stack that would follow its own stack's flit, in the same beat or across a beat,
  replay or pause, is preceded by a NOP lane.
  A replay beat is taken whole, and its flits that do not fit the credit or wait behind such a NOP
  are held in the arbiter and sent ahead of anything else. A handshake NOP and an Ack NOP each take
  one lane. rtx_room = 1 allows a beat of up to S NEW lanes, and a zero rtx_next_seq (retry off)
  gives every NEW lane and the PDS the number 0. A beat with at least one lane is filled to its
  credit with NOP lanes when txp_level, the lanes on a1 and f1 and one lane of the beat add up
  to fewer than 3S. Three beats leave the packer before the beat arrives, so the packer then
  never runs dry inside a running stream, while a saturated source keeps the sum far above 3S
  and sends no fill NOP.
* bkd_txfmt. Lane data on f1 is the flit itself: bytes 0 and 1 the header, bytes 2 to 65 the
  payload block from a1, bytes 66 and 67 the CRC of bytes 0 to 65. The header rules of the
  interface specification, section 12.1, run over the lanes in order, and the first payload flit
  after dp_start, a restart or a PDS is explicit. txf_restart_f1, txf_pds_f1 and txf_pds_hdr_f1
  follow arb_restart_a1 and arb_pds_a1 by one stage. The PDS header is B0 = {000b, 1, n[7:4]} and
  B1 = {11b, 00b, n[3:0]} with n = arb_pds_seq_a1. Once a lane has carried the Ack/Nak command, the
  later payload lanes of the same beat carry explicit numbers, while NOP lanes always carry it.
  txf_hs_f1 is set in the lane of each handshake NOP.
* bkd_txpack. The flits of a stream follow each other in the data slots with no gap. On
  txf_pds_f1 the PDS header takes the next flit position and the fill of the interface
  specification, section 8.1, follows. On txf_restart_f1 the stream running is closed with the
  same fill and no header, and the beat's lanes start in the first data lane of a new beat.
  txp_hs_p1 is set in the RDI lane that holds the first word of a flit that came with txf_hs_f1.
  txp_credit counts flit lanes from 0 to S and is given only where the packer can take that many
  flits and the fill that may follow them, with the fill owed by closed streams beyond one closing
  entry counted against it. While that fill is counted the credit is S or 0 (section 4.3).
  txp_need_fill stays 0, and txp_level reports the blocks held in the residue buffer
  (registered) for the arbiter's fill rule. On rdi_pl_stallreq the packer raises txp_pause_req,
  waits for the PDS that closes the stream and for its output to drain, and then raises
  rdi_lp_stallack. A beat that carries only a PDS or a restart has txf_valid_f1 set
  and no lane. A PDS or restart that finds the stream already closed (no lane since the datapath
  started or since the last PDS or restart) is dropped with no header and no fill, so an arbiter
  that repeats its PDS while txp_pause_req is 1 does no harm. The packer cannot fill a partial
  beat itself, so a running stream stays on the RDI with no idle beat because the arbiter fills
  its beats with NOP lanes whenever the residue could run dry, and closes a dry stream that has no
  credit (bkd_arb above).
* bkd_rxunpack. Flits are taken on the 68-byte grid from the data slots, parity slots removed.
  Lane data on u3 is the payload (flit bytes 2 to 65), rxu_hdr_u3 the header and rxu_crc_ok_u3
  the CRC result, up to S lanes per group in stream order. A flit position whose header meets the
  PDS candidate rule below is presented as a lane with rxu_pds_u3 set and no payload, closes its
  group, and starts realignment. A position whose 68 bytes are all zero produces no lane and
  starts realignment. Any other position whose header reads zero is a lane, which the CRC check
  marks bad unless it holds at least four bit errors.
  Either pulses rxu_resync_u3 with its group, which takes effect after the group's lanes. While
  realigning, the unpacker discards data until a candidate of the specification's section 8.2
  is confirmed by its follower, and then continues the grid from the candidate. It
  reports rxu_ue_realign with retry off as the specification's section 8.2 says, with the logged
  header on rxu_ue_hdr_u3. That header is never 0 while rxu_ue_realign is 1 and is 0 in every
  other cycle. When one beat shows several errors, it is taken from the first of these: the PDS
  for a non-zero fill of an earlier PDS, a failed candidate held from an earlier beat, a failed
  candidate at the first data lane of the beat, and the PDS for a non-zero fill of a PDS in the
  beat. A flit position
  is judged once all 68 of its bytes are in, so a PDS or an all-zero header whose position ends
  in the next beat comes with that beat's group, and a group never holds more than S lanes. A PDS
  lane carries rxu_crc_ok_u3 = 0 and no defined data. rxu_pds_u3 is 0 in every lane outside
  rxu_lanes_u3 and in every cycle in which rxu_valid_u3 is 0. A group that is still in the
  pipeline when dp_run falls is dropped with its PDS flags. No lane of a candidate or its
  follower is presented before the candidate is confirmed. The confirmed candidate is lane 0 of
  the group of the beat that holds its follower's last byte, and the follower is the next lane.
  Positions of that beat beyond S lanes come with later groups. The candidate's header meets
  none of PDS conditions 1 to 3 and has a command other than 00b, so it is never a PDS lane.
* PDS candidate rule. With retry on, a header is a candidate when it meets at least two of
  conditions 1 to 3, or at least one of them with B1[5:4] = 00b. Every PDS with up to two bit
  errors is then a candidate. With retry off it is a candidate when conditions 1 and 2 hold.
* bkd_rxseq. Lanes are handled in order in one stage. A candidate lane is a PDS when, with retry
  on, it meets two of the four conditions with condition 4 taken against E after the lanes ahead
  of it, and with retry off always. A PDS is dropped and clears KNOWN. A candidate that is not a
  PDS is handled as a CRC-bad flit. rxq_lanes holds one lane mask per stack, in any pattern, and
  each stack's FIFO stores its marked lanes in lane order. rxq_data holds the payload of lane i in
  block i for both stacks. Of several Acks and Naks in one group only the last is passed on
  rxs_ack_*, and rxs_nak_cnt counts them all.
* bkd_fdi receive. A transfer delivers up to S flits in lanes contiguous from lane 0, with
  fdi_pl_protid per lane. The offered lanes stay the same until the transfer.
* bkd_retx. A Format 2 flit is one block, so flit g of the buffer stream is in bank g mod S and a
  replay beat reads up to S consecutive flits, in lanes contiguous from lane 0 with
  rtx_rp_sof and rtx_rp_eof set. The buffer holds up to 4*RETRY_DEPTH such flits, never more than
  254 unacknowledged. NEW lanes need not be contiguous, and NOP lanes between them are skipped.

The condition 4 test sits in bkd_rxseq because only there is E exact for a header that follows
flits still in the receive pipeline. The unpacker cannot know E, so it realigns after every
candidate, and a candidate that proves not to be a PDS costs a Nak and a replay.

4.10 The 512-byte build
-----------------------

At RDI_BYTES = 512 (S = 8) the block lanes stay as they are, and a beat holds two 256-byte flit
slots in the formats of 256 bytes: slot 0 in lanes 0 to 3 and slot 1 in lanes 4 to 7. Format 2
keeps the rules of section 4.9 with S = 8. The build runs at 500 MHz, and the rules below fix
how each unit fills and reads its buses at this width, so that the units can be built and tested
apart.

* Stage counts. bkd_txpack has a rotation stage p0 ahead of its RDI output register, and
  bkd_rxunpack has stages u0 to u5, the two added stages lying in its byte shifter and CRC check.
  Every other unit keeps its stages. FDI to RDI is 5 lclk and RDI to FDI 8 lclk in Format 6 with
  the link empty (interface specification, section 14).
* Carried state. The state that one beat hands to the next is updated in one cycle: the last
  stack and throttle flag and the Ack-due flag in bkd_arb, E and KNOWN in bkd_rxseq, the replay
  read pointer in bkd_retx, the head offset in bkd_txpack and the window count in bkd_parity. A
  lane or slot decision is computed for every value of the small carried state and selected by
  its registered value, and the expected number and read pointer move by prefix counts of the
  lanes. Extra stages are placed only on feed-forward logic (data and head-select muxes, CRC trees
  and the byte shifter).
* Generated from S. Logic that exists only at S = 8 is generated from S inside the existing
  modules, never in a second copy of a module.
* Stack queues. The transmit queue holds 24 blocks at S = 8. fdi_pl_ready is registered and
  asks for a whole beat of room after the pop, and after each parity slot the packer takes seven
  lanes a beat, so a queue of two beats would refuse every other transfer and run dry. txq_count is 5 bits and txq_pop 4 bits at every width, and in the 256-byte formats they
  count blocks of whole flits as before (0, 4 or 8 per pop at S = 8). Each slot of a transfer is
  checked for header bits [7:6] alone. The receive FIFO holds 64 blocks in eight banks, and a
  group on rxq_* holds up to eight blocks (two 256-byte flits or eight Format 2 flits).
  rxq_room reports room for a group of eight blocks beside the write on rxq_wr.
* bkd_arb. In the 256-byte formats an a1 beat holds one flit in slot 0 (arb_lanes_a1 = 0Fh) or
  two (FFh), and arb_sof_a1 and arb_eof_a1 are 1 on every beat. Per-lane fields are equal in the
  four lanes of a slot, and consumers read lanes 0 and 4. Each slot is NEW, REPLAY or NOP, a NEW
  flit in slot 1 takes rtx_next_seq plus the NEW flits ahead of it, and a beat never holds both
  NEW and REPLAY flits. Round robin, throttle and Ack/Nak placement run per slot in stream order
  (interface specification, section 13.1). txp_credit is 0, 4 or 8 in these formats. The slots
  are two lanes of four blocks each in a second instance of ``bkd_arb_lanes``, so they follow the
  Format 2 lane rules: a replay beat is taken whole, its second flit is held in the arbiter where
  the throttle or the credit leaves no slot for it and is sent in slot 0 of a later beat, and a
  handshake NOP, an Ack NOP and a fill NOP (on txp_need_fill) each take slot 0 alone. The slots
  send no PDS and no restart, and txq_pop is 0, 4 or 8. In Format 2 the eight-lane walks place
  each flit at its index plus the NOPs ahead of it, counted by prefix sums, and drive the data
  muxes by one-hot selects. The packer level meets a bound made from registers, and the lane
  fields load in every cycle of these modes, so a1 fields are zero in a beat with no lane.
* bkd_retx. The buffer has eight banks of ceil(RETRY_DEPTH/2) rows, block g of the stream in bank
  g mod 8, so flit k of the 256-byte formats takes banks 0 to 3 when k is even and 4 to 7 when it
  is odd, in row k/2 rounded down. The flit index wraps at 2*ceil(RETRY_DEPTH/2), so the two flits
  of one write or read never need two rows of one bank, and occupancy is still capped at
  RETRY_DEPTH. Two flits are written per clock, and a replay beat reads two flits, or one where
  one is left, from any start flit, so the two flits of one read may lie in two rows. A replay beat
  on rtx_rp_* has the a1 layout with lanes 0Fh or FFh, and arb_rp_take takes the whole beat. Where
  the throttle splits a replayed pair, bkd_arb keeps the second flit and sends it in slot 0 of a
  later beat, as it keeps Format 2 lanes that do not fit. rtx_room means room for four more
  flits in these formats, and 2S = 16 more in Format 2. The replay timer adds one per 256-byte
  slot of each beat, a flit or an idle flit time, with RETRY_CTRL.FLIT_TIME in half-lclk.
* bkd_txfmt. Four 128-byte CRC engines run per beat, two per slot, and in Format 2 one lane
  engine per lane. txf_nak_sent_cnt is 4 bits and counts the Nak headers of the beat.
* bkd_rxunpack and bkd_rxseq. A u5 group holds up to two 256-byte flits, the header and CRC
  result of each copied to its four lanes, or up to eight Format 2 lanes. bkd_rxseq checks both
  flits, or all eight lanes, in one stage and in stream order, and rxs_nak_cnt is 4 bits.
* bkd_rxseq. The group bus is eight lanes wide (rxu_lanes_u3, rxu_pds_u3 and rxu_crc_ok_u3 8
  bits, rxu_hdr_u3 128 bits, rxu_data_u3 4,096 bits), and bkd_rxseq takes RDI_BYTES to size it.
  In the 256-byte formats each flit keeps its slot, so rxu_lanes_u3 is 0Fh, F0h or FFh, and the
  flit is judged in the first lane of its slot (lane 0 or 4). rxu_resync_u3 then takes effect
  after slot 0 and ahead of slot 1, where the dropped all-zero flit lay. A flit that follows a
  dropped flit in the same beat is therefore presented in slot 1, and the resync of dp_start never
  comes with a flit. dp_start clears KNOWN ahead of both slots. Format 2 keeps the rules of
  section 4.9 with eight lanes. At eight lanes bkd_rxseq_decide has nine anchors and sixteen
  window shifts, and its lanes are not chained. Each lane takes its count, kept as a thermometer,
  and its implicit compares from the last lane before it that took an explicit number. Each anchor
  candidate of L is compared with E in the cycle it arrives and the result is registered, so the
  next cycle only selects among stored compares. The group is folded into E, G, L, KNOWN, the Nak
  state and ACK_PENDING in the next cycle from the registered lane results, and G is registered
  for every distance E can move. The CRC count, the error events and rxq_wr are likewise formed
  behind registers. The ports act cycle for cycle as those of the chained form, which was shown by
  an equivalence proof by k-induction at 512 bytes for both stack counts, run by hand and not kept
  in ``formal/``.
* Receive queue writes. rxq_wr, rxq_lanes, rxq_data and rxq_protid are bkd_rxseq registers that
  load at s1, and their widths are listed below. A stack's FIFO stores the marked lanes of its
  mask packed in lane order, in every format, so a flit of slot 1 alone is written as that
  stack's next flit. Each slot of the 256-byte formats goes to the stack named in its own header,
  so one group may write both stacks. rxq_room is sampled once per group for each stack, and it
  must mean room for eight blocks beside the write on rxq_wr. A flit refused for lack of room is
  handled as a CRC-bad flit, and both flits of a group for the same stack are refused together.
  rxq_lanes is read only with rxq_wr. It loads in every cycle at 512 bytes and holds its last
  write below.
* Counters. BKD_CNT_INC_W is 4, so a counter can add up to eight events per clock.

The receive queue signals of the 512-byte build are listed below.

===========  =====================  ========================================================
Signal       Bits                   Content
===========  =====================  ========================================================
rxq_wr       STACKS                 write the group into this stack's FIFO
rxq_lanes    8 per stack            lane mask. 0Fh, F0h or FFh in the 256-byte formats, any
                                    pattern in Format 2
rxq_data     4,096, shared          lane i in block i. In the 256-byte formats slot 0 is
                                    blocks 0 to 3, with the adapter bytes cleared per slot
rxq_protid   2 per lane, shared     Format 2: identifier of lane i. In the 256-byte formats
                                    the identifier of the slot's flit in each of its lanes
rxq_room     STACKS, to bkd_rxseq   room for eight blocks beside the write on rxq_wr
===========  =====================  ========================================================

5. Storage
===========

The retry buffer is the only RAM. Each bank is one block (512 bits) wide and 4*RETRY_DEPTH/S rows
deep, or ceil(RETRY_DEPTH/2) rows at 512 bytes, behind the single-port wrapper
``rtl/common/bkd_ram_sp.v``. The wrapper keeps arrays of up to
4,096 bits in flops and builds larger ones from ASAP7 fakeram tiles, each 256 bits wide and 256 or
64 rows deep, two tiles side by side per 512-bit row. A remainder of more than 64 rows takes a
256-row tile. The banks, their rows and the resulting macro counts are listed below.

=========  ===========  =====  ============  ==========================  =================
RDI bytes  RETRY_DEPTH  Banks  Rows          Tiles per bank              Macros in total
=========  ===========  =====  ============  ==========================  =================
512        128          8      64            2 x fakeram7_64x256         16
512        192          8      96            2 x fakeram7_256x256        16
512        32           8      16            2 x fakeram7_64x256         16
512        33           8      17            2 x fakeram7_64x256         16
256        128          4      128           2 x fakeram7_256x256        8
256        192          4      192           2 x fakeram7_256x256        8
256        32           4      32            2 x fakeram7_64x256         8
128        128          2      256           2 x fakeram7_256x256        4
64         128          1      512           4 x fakeram7_256x256        4
64         192          1      768           6 x fakeram7_256x256        6
64         32           1      128           2 x fakeram7_256x256        2
256        4            4      4             flops                       0
512        4            8      2             flops                       0
=========  ===========  =====  ============  ==========================  =================

The macros are single-port with no write mask, which suits the buffer because it writes whole
blocks and never reads and writes in one cycle. Their simulation models are project files under
``rtl/common/``. Per-flit side information, the transmit queues, the receive FIFOs, the replay
prefetch queue (three beats) and the packer's residue buffer (section 4.6) are flops. Each receive
FIFO is 32 blocks (16 Kbit per stack).

6. Clocking and reset
=====================

There is one clock. The reset input passes through ``bkd_rst_sync`` (two stages, asynchronous
assertion, synchronous release) and every flop is reset by its output. Control state is reset
and nothing relies on initial values. The RAM contents are not reset, and the buffer pointers make
stale contents unreachable.

7. Format 2 goodput
===================

Go-back-N retry with the 254-number window sets the goodput of Format 2 at the round trip of the
goodput measurement, 100 lclk, which is 47 lclk of channel latency each way and the adapter
stages. The figures below follow from the interface specification and are set beside the
measurement of ``make test T=f2_goodput_dual``.

At 256 bytes the RDI carries up to 256/68 = 3.76 Format 2 flits per lclk, so full rate needs 376
flits in flight over one round trip. A sequence number is reused only after its Ack is back, and
at most 254 flits are unacknowledged (interface specification, section 12.1). Without errors the
transmitter therefore sends at most 254 flits per round trip, which is 2.54 flits per lclk or a
payload share of 63.5%.

When a flit that the receiver would accept is corrupted, the receiver discards it and every later
flit until the replay. The Nak comes back one round trip later, as an Ack would, and by then the
transmitter has filled the window, so all 254 flits in flight are replayed and hold the window for
one more round trip. The replay also starts later than a new flit does after an Ack. The
replay-start bound of the interface specification, section 12.9, is 18 lclk at 256 bytes without
parity. The 9 lclk of a replay with nothing ahead of it (section 2) are taken as the path of a new
flit after an Ack, and the other 9 lclk are the residue drain and the implicit PDS fill. A
corrupted flit therefore costs L = 254 + 2.54t flits, with t from 0 to 9 lclk, and with one such
flit in 1,000 the goodput is 1/(1 + L/1000) of the error-free figure.

The terms and the result are listed below.

==============================  =================  ============================================
Term                            Value              Source
==============================  =================  ============================================
Round trip R                    100 lclk           test setting, 47 lclk each way
RDI rate                        3.76 flits/lclk    256-byte beat, 68-byte flit
Window W                        254 flits          interface specification, section 12.1
Error-free rate W/R             2.54 flits/lclk    calculated, payload share 63.5%
Replay start past a new flit t  0 to 9 lclk        estimate, bound of section 12.9 less 9 lclk
Flits lost per corrupted flit   254 to 277         estimate, W + tW/R
Corrupted flits p               1 in 1,000         test setting
Ratio to error-free             78.3% to 79.7%     calculated, 1/(1 + pL)
Measured ratio                  79.90% and 80.71%  ``make test T=f2_goodput_dual``, sides 0, 1
==============================  =================  ============================================

The loss per corrupted flit is one window whatever the round trip, so a longer round trip lowers
the error-free rate but hardly the ratio. The ratio reaches 85% only when at most 176 flits are
lost per corrupted flit, which needs fewer flits in flight or a retry that replays less than the
window. In Formats 3 and 6 the RDI rather than the window limits the flits in flight, to one per
lclk over the mean Ack round trip of 110 lclk and the 9-lclk replay start, and the same count
gives 1/(1 + 0.119) = 89%, against 89.22% and 91.31% measured (``make test T=tb_goodput_f3`` and
``make test T=tb_goodput_f6``).

The calculation leaves out the effects below, which is why L is an estimate.

* The window is taken as full at each error. The Format 2 credit stops new flits up to 2S-1 = 7
  flits below it (section 4.4).
* The channel corrupts one in 1,000 of every flit on the wire, replayed, discarded and NOP flits
  included. A corrupted flit that is already due for replay costs nothing, so the run counts more
  corrupted flits than cost a window. In the error window of the run about half the flits on the
  wire are replays.
* A replayed flit whose number the receiver has passed by more than 127 is taken as out of order
  rather than as a duplicate (interface specification, section 12.3). It draws a Nak with a newer
  number and a further replay. At 2.5 flits per lclk more than 127 flits are accepted in a round
  trip, so a Nak that a corrupted NOP leaves behind can start such a chain. The run counts 316 and
  313 replays for 133 and 128 corrupted flits.

The measured ratio lies 0.2 to 1.0 points above the calculated range, so the last two effects
roughly cancel at this error rate, but neither was measured apart. The measured error-free share is
55.08% and 54.99%, below the calculated 63.5%, which corresponds to 254 flits per 115 lclk. The
testbench measures a mean Ack round trip of 101 lclk from the first beat of a flit on the wire to
the arrival of its Ack at the RDI, and the receive stages, the path to the next new flit, the
credit stop and the PDS fill at each pause make up the rest.
