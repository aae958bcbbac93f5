=================================
Bankstown-D2D Protocol Models
=================================

1. Retry model
==============

1.1 Design
----------

``model/retry.m`` is a Murphi model of two adapters joined by one link, with one flit per
direction per flit time. Each adapter holds the transmit pipeline up to the link and the receive
sequence logic behind it, cycle by cycle:

* the arbiter, which picks one of replay, new payload, NOP, handshake NOP, PDS or fill and
  registers the choice,
* the formatter, which forms the header of the registered choice one flit time later from the
  receiver state of that flit time (explicit number or Ack/Nak, marked or ordinary NOP),
* the retry buffer, with purge, go-back-N replay, the stored Nak number, REPLAY_TIMEOUT_FLIT_COUNT,
  the replay count, the retrain count and the sequence-number handshake,
* the receiver, with Format 2 realignment, CRC, Ack/Nak decode from every CRC-good flit, the
  sequence rule with E, G, KNOWN, L, NAK_SCHEDULED and ACK_PENDING, and duplicate discard.

The rules are those of the interface specification, sections 12.1 to 12.7, which follow "UCIe
Data Integrity", section 3 (Retry), and "UCIe 2.0 Protocol (3): Die-to-Die Adapter", section 8
(Retry Rules). Where this page and the specification differ, section 5 says which rule the model
showed to be needed.

Each payload flit carries its index in a field that the receiver does not see, so a delivery can
be checked against the sent stream. The model starts after five flits have been sent and
acknowledged each way, so that numbers wrap inside the first buffer load.

1.2 Sizes
---------

The model runs at the sizes listed below. The scaled values keep the ratios that the rules depend
on (a duplicate window of at least the buffer depth, a timeout above the Ack delay, a handshake
timeout above the skew and round trip).

==================  =======  ==========  =====================================================
Constant            Model    Design      Note
==================  =======  ==========  =====================================================
SEQ_MAX             7        255         numbers 1 to 7, 7 followed by 1
DUP_WINDOW          3        127         (SEQ_MAX-1)/2 numbers behind E
BUFFER_DEPTH        3        32 to 192   unacknowledged flits
FLITS               4        any         payload flits sent by adapter 0
REVERSE_FLITS       1        any         payload flits sent by adapter 1
REPLAY_TIMEOUT      12       375         flit times
REPLAY_LIMIT        2        4
RETRAIN_LIMIT       2        2
HANDSHAKE_PERIOD    2        4           flit times between handshake NOPs
HANDSHAKE_TIMEOUT   6        128         handshake NOPs before Retrain
ENTRY_SKEW          2        any         flit times between the two Active entries
FAULTS              2        any         faults per run
==================  =======  ==========  =====================================================

The timeout had to be raised from 10 to 12 flit times. At 10, back-to-back replay restarts on one
side (each with a fill and a forced explicit flit) held its Ack back long enough for the partner's
timer to expire with nothing lost. At the design values 375 flit times are far above that delay.

1.3 Transmit pipeline
---------------------

Only the stalls and bypasses of the transmit path that read retry state and write it later are
modelled. They are listed below.

=======================================  ===================================================
Case                                     Model
=======================================  ===================================================
Nak arrives while the arbiter selects    the new flit is registered, written one flit time
a new flit                               later, sent ahead of the replay and included in it
Buffer write after selection             lands one flit time after selection, also when the
                                         link drops in that flit time
Replay read of a flit still being        read after the pending write (bypass), so the
written                                  replay range always ends at the newest selection
Ack purges during a replay               the replay pointer moves up to the new oldest flit,
                                         and the replay ends when nothing is left
Header of a registered flit              formed from the receiver state of the flit time it
                                         is sent, so an Ack pending set in that flit time
                                         survives the send of an older Ack
=======================================  ===================================================

1.4 Link and faults
-------------------

Each direction is one register. Up to FAULTS faults are injected anywhere, each one of:

* a flit marked CRC-bad,
* a flit turned into a PDS (a false PDS, Format 2 only), after which the receiver may skip up to
  two CRC-good flits that do not start on a beat boundary while it hunts for alignment,
* a Retrain by the PHY, which flushes both directions and may cut any replay or handshake.

A flit is never dropped silently in mid-stream, because the link is a fixed flit grid and an
implicit number cannot survive such a loss. A separate run adds a dead direction, in which every
later flit from adapter 0 arrives CRC-bad. After a Retrain the two RDIs re-enter Active up to
ENTRY_SKEW flit times apart, and flits that reach a side whose RDI is not yet Active are lost.

1.5 Checks
----------

The model checks the properties listed below. The progress checks start when the model declares
that the link has stopped losing (a choice it may make at any time), and from then on both
sources offer flits whenever they can.

==================================================  ===========================================
Property                                            Meaning
==================================================  ===========================================
delivered stream is a prefix of the sent stream     each accepted flit is the next one sent
duplicate discarded before delivery                 a flit discarded as a duplicate was
                                                    delivered before
receiver never ahead of the sender                  nothing is delivered that was not sent, and
                                                    nothing is purged that was not delivered
retry buffer within its depth                       at most BUFFER_DEPTH flits unacknowledged
more counted replays than lost flits                each replay counted toward REPLAY_LIMIT
                                                    needs a lost flit of its own
Retrain requested after the link stopped losing     no REPLAY_LIMIT Retrain without losses
                                                    (holds while FAULTS <= REPLAY_LIMIT)
handshake still running after the link stopped      a side in the handshake leaves it within
losing                                              4 more handshake NOPs
every flit delivered once the link stops losing     no 30 flit times without a delivery or
                                                    purge until all flits are acknowledged
a dead link ends in LinkError                       LinkError within 100 flit times of a dead
                                                    direction, unless all flits were done
LinkError only on a dead link                       faults alone never reach LinkError
Ack or Nak names a flit that was never sent,        every received number is in range, so
Ack or Nak behind the last acknowledged flit        every message is either handled or an error
deadlock                                            some rule applies in every state
==================================================  ===========================================

1.6 Rules the model fixes
-------------------------

The model had to decide the points listed below.

* An Ack or Nak of the number just behind the oldest unacknowledged flit purges nothing, and a Nak
  of it replays from the oldest. A number further behind never arrives, because G only grows and
  the link keeps order, so the model treats it as an error and the "ignored" case of section 12.4
  is never used.
* "An Ack or a Nak is pending" in section 12.1 means ACK_PENDING or NAK_SCHEDULED.
* A timer expiry in the flit time of a purge starts no replay. A timeout or a new Nak during a
  replay restarts it from the oldest flit.
* A Nak that leaves nothing to replay stores its number and starts nothing.
* Every Format 2 replay starts with a fill, also right after a PDS.
* PDS and fill are never corrupted in the model. A damaged PDS is still found through its fill.
* Only Retrains that the retry logic requests count toward RETRAIN_LIMIT.

1.7 Left out
------------

The model leaves out Format 2 lanes (one flit per flit time, so no Ack and Nak in one cycle),
stacks and their FIFOs, the 50% throttle, parity slots, the stall handshake of the RDI, and
receive overflow. It also leaves out the two flit slots of a 512-byte beat. The model steps one
flit time at a time, so its rules hold for a flit time of half an lclk as they do for one lclk, but
two flits decided in the same lclk, a replayed pair split by the throttle and a replay read that
starts at an odd flit are checked only by the top-level tests (verification plan, section 3.13). Flit contents other than the header fields and the index are not modelled.
Progress is a bounded check, not a liveness proof. Rumur's liveness check was tried and stopped,
because its proof phase handled a few hundred states a second at these sizes.

2. Sideband model
=================

2.1 Design
----------

``model/sideband.m`` models two adapters with two stacks each, joined by one in-order sideband
channel per direction, and one RDI per side reduced to what the adapter sees (Reset, Active,
Retrain, PM, LinkReset, Disabled, LinkError). A physical-layer process moves both RDIs, each side
with its own transition, so that the two sides can be in different states for a while. A side
leaves Retrain only after both have entered it, and messages stay in flight across the Retrain.
The model contains:

* parameter exchange (AdvCap, AdvCap stall, FinCap) with the hold-back bit and the 8 ms timer,
* per stack, LinkMgmt Req and Rsp for Active, L1, L2, LinkReset and Disabled, with PMNAK and
  Active.PMNAK,
* per stack, the protocol layer's LinkReset or Disabled request, which is held until the LSM can
  serve it, its Active request out of L1 or L2, which is held until the LSM leaves PM, and its
  Active request in LinkReset or Disabled, which takes the LSM to Reset,
* the ParityFeature Req, Ack and Nak in Retrain,
* the Active entry count of each side, carried in LM Req Active and LM Rsp Active, and the
  transmit start on a LinkMgmt Req or Rsp Active of the present Active period,
* the RDI ordering: Retrain reaches every Active LSM, Retrain exit waits for every LSM that was
  Active and for the answer to each local parity Req, PM is requested only when every stack is in
  PM, the PM exit is requested for a held request or a stack that left PM, LinkReset or Disabled
  is requested only when every stack is in one of them, and LinkError wins over Disabled, which
  wins over LinkReset.

The rules follow the interface specification, sections 9.2, 9.3, 10.2 to 10.4, 11.1, 11.3 and
17, and "UCIe 2.0 Protocol (3): Die-to-Die Adapter", sections 2 (Link Initialization), 5 (State
Machine Hierarchy), 6 (Power Management Link States) and 9 (Runtime Link Testing using Parity).

LM Req Active carries the sender's Active entry count and LM Rsp Active the count of the Req it
answers. The checks read these counts in every run, but the receive rules compare them with the
local count only while RULE_COUNT is set, so the run without it has messages that name no Active
period. The transmitter of a side is a flag. It is set by the first LM Req or Rsp Active that the
receive rules take as evidence while the RDI is Active, and cleared when the RDI leaves Active.

RULE_DOWN_SERVED selects how a LinkReset or Disabled request is served. Set, the rules of the
interface specification, section 10.3, apply (section 2.3). Clear, the earlier rules apply. The
LSM then sends LM Req LinkReset or Disabled only from Reset, Active, L1 or L2 with no Req out.
Elsewhere it keeps the request and sends no Req at all, because it sends LM Req Active only for an
Active request. The adapter does not leave PM for the request, and the LSM drops a partner's
LinkReset or Disabled Req that arrives while it keeps a partner Req Active or after it has sent
LM Rsp Active in the Active period.

RULE_DOWN_LATE selects the rules for a LinkReset or Disabled Req that a Retrain cuts short. Set, an
LM Rsp LinkReset or Disabled is dropped without an error when the LSM has sent a Req of that state
since it was last Active, and a partner's LM Req Active replaces a kept one whatever its count
(interface specification, sections 9.3 and 10.3). Clear, the earlier rules apply. Such a Rsp is
then expected only in LinkReset or Disabled or while its Req is out, and a second Req Active of
the same count is unexpected. RULE_LATE_ACTIVE, RULE_DISABLED_RSP, RULE_PM_LATE and
RULE_DROP_KEPT select the fixes of findings S4 to S7 (section 5).

A stack leaves LinkReset or Disabled for Reset when its protocol layer asks for Active. The main
run allows one such request, and the protocol layer of the partner stack asks for Active as soon as
its LSM keeps the returning side's LM Req Active, as a layer in Reset does. A flag that only a
later Rsp reads (a LinkReset or Disabled Req sent, a Req Active replaced) is cleared once no such
Rsp can arrive, so that states that differ only in it are stored once.

Time moves in ticks of 2 ms. Every message arrives within one tick, and the two RDIs reach Active
within one tick of each other. The exchange timer expires after 4 ticks (8 ms), and a side that
holds its advertisement back sends a stall every 2 ticks (4 ms) for at most 5 ticks.

The two stacks are a scalarset. No rule tells them apart, so the verifier stores one state for
each pair of states that differ only by swapping the stacks.

2.2 Sizes
---------

The main run allows the events listed below after bring-up. Every protocol-layer request but the
Active request from Reset takes one event.

===========================================  ================================================
Event                                        Budget
===========================================  ================================================
PM, LinkReset or Disabled requests, Active   2 in all, any side and stack
requests out of L1, L2, LinkReset or
Disabled
Active requests in LinkReset or Disabled     at most 1 of these 2 (RETURNS)
Active requests from Reset                   free, once per stack and side
Retrain by the PHY                           1
uncorrectable error (LinkError request)      none
parity settings                              off, on with the receiver ready, on without
===========================================  ================================================

An uncorrectable error can be raised at any step, which multiplies the states of the main run, so
the error has a run of its own (sideband_error) with 1 event and 1 Retrain by the PHY. The run
without RULE_PRIORITY keeps the 2 events of the main run and adds the error, because the RDI
enters LinkReset or Disabled only with both stacks down.

The RDI enters PM only when both stacks are in L1 or L2, which takes one event per stack, so the
main run has no event left to leave PM. The wake run (sideband_wake) therefore allows 3 events, 1
error and no Retrain by the PHY. Its PM exits go through Retrain all the same. The exchange run
allows the hold-back bit on either side and the timers, and no events.

Each sideband direction holds up to 10 messages. A Retrain can leave the Req and Rsp Active of
both stacks in flight ahead of those of the next handshake, and a LinkReset or Disabled Req that
replaces a Req Active of each stack adds two more Rsps behind them. At 9 the main run overflows.
The Active entry count reaches at most 1 + RETRAINS + EVENTS, so it is kept exact and never
reaches the wrap at 256.

2.3 Rules the model fixes
-------------------------

A message that a state does not expect is an error in the model. Each case below is handled by the
rule given.

* An AdvCap that arrives before the local RDI is Active, or while the local side holds back, is
  kept until it can be used.
* The Active handshake ends only when both halves are done. An LM Req Active that arrives in
  Reset, L1, L2, Retrain or Active is answered when the RDI is Active and the exchange is done,
  and the adapter then sends its own Req Active if it has none out.
* An LSM left in Retrain after the RDI is Active again sends LM Req Active as soon as it has no
  Req out. Without this, a PM Req still out at Retrain exit left the stack in Retrain for good
  while the partner went Active.
* A PM Req is granted only by an Active LSM whose protocol layer asks for the same state, or whose
  own Req for it is out. In every other state but LinkError it gets PMNAK at once, including an
  LSM still in Reset with its own Req Active out.
* A Rsp for L1 or L2 that arrives in Retrain is taken, as the partner is already in that state.
* A protocol layer's LinkReset or Disabled request is served in Reset, Active, Active.PMNAK,
  Retrain, L1 and L2 once the RDI is Active and the exchange is done, and only while the LSM has
  no Req out or only its own Req Active. It is held until then. The LSM sends LM Req LinkReset or
  Disabled in place of LM Req Active, and while the request is held or its Req is out the LSM
  sends no Req Active and keeps a partner Req Active unanswered.
* A LinkReset or Disabled Req follows the LSM's own Req Active without waiting for its Rsp. A Rsp
  Active to that Req in the same Active period is dropped without an error. Any other Rsp Active
  without a Req stays an error.
* A held request ends when the LSM enters LinkReset, Disabled or LinkError, whichever side started
  it, because a request for the other of LinkReset and Disabled is not served there.
* A request for Active, LinkReset or Disabled in L1 or L2 stays until the LSM leaves PM. With the
  RDI in PM, the adapter requests the PM exit for such a request, also one that raced the PM
  entry, and for a stack that a partner's LinkReset or Disabled Req took out of PM.
* A PM request of the adapter is dropped in the step in which a received message takes a stack
  out of PM, so the PHY never enters PM on it.
* A LinkReset or Disabled Req is answered in every state but LinkError, also after the LSM has
  sent LM Rsp Active in the Active period and also in that state, and it replaces a kept partner
  Req Active. The LSM enters the state as it sends the Rsp, unless its own Disabled Req is out
  (Disabled wins) or it is already in a higher state. A Req that reaches an LSM back in Reset is
  answered there, and the LSM enters the state again. With RULE_DISABLED_RSP set, an LSM in
  Disabled answers a LinkReset Req with Rsp Disabled, and the requester enters Disabled on it.
* A Rsp that arrives after its Req was overtaken by a LinkReset, Disabled or a crossing Req of the
  same state is dropped without an error (see section 5, S1). With RULE_PM_LATE set, so is a PM
  Rsp that reaches an LSM already back in Reset.
* When the RDI leaves Active, each LSM abandons its Active handshake. It forgets its Req, its Rsp
  and the partner's Rsp, and drops a kept partner Req. A PM Req stays out. A LinkReset or Disabled
  Req stays the LSM's own, so that Disabled still wins a crossing LinkReset Req, and is sent again
  once the RDI is Active. A Rsp to either copy that arrives before the second is sent is dropped,
  and one that arrives after it completes the handshake.
* With RULE_DOWN_LATE set, an LM Rsp LinkReset or Disabled is dropped without an error when the
  LSM has sent a Req of that state since it was last Active. This covers the Rsp to a copy cut
  short by a Retrain, the second Rsp to a Req sent twice, and a Rsp that reaches an LSM already
  back in Reset after crossing Reqs.
* An LM Rsp Active that arrives while the RDI is not Active is dropped without an error. With
  RULE_COUNT set, so is an LM Req or Rsp Active whose count differs from the local count while the
  RDI is Active, and a kept Req of another count when the RDI enters Active. A Req that arrives
  while the RDI is not Active replaces a kept Req of another count. With RULE_DOWN_LATE set, a Req
  of the same count replaces the kept one too. Clear, it is unexpected, and without RULE_COUNT as
  well every second Req is.
* An LM Req Active that reaches an LSM in LinkReset or Disabled is kept, and the LSM answers it
  from Reset once its protocol layer asks for Active. The Req is dropped when the LSM enters
  LinkReset or Disabled from another state, and also when it arrives with the RDI in LinkReset,
  Disabled or LinkError, because the RDI leaves these states only through Reset. With
  RULE_DROP_KEPT clear, a Req kept behind the LSM's own LinkReset or Disabled Req stays kept when
  the Rsp takes the LSM into the state.
* An LSM in Active.PMNAK stays there while its own LinkReset or Disabled Req is out, and the Rsp
  takes it to the state.
* With RULE_LATE_ACTIVE set, an LSM that enters LinkReset or Disabled on a partner's Req while its
  own Req Active has no Rsp drops one later Rsp Active of the present count that finds no local
  Req Active waiting for it.
* Every LinkMgmt and parity message is discarded in LinkError.
* A ParityFeature Req is answered in every RDI state but LinkError.

2.4 Checks
----------

The model checks the properties listed below.

=================================================  ===========================================
Property                                           Meaning
=================================================  ===========================================
no LSM Active unless the RDI is Active             no Active or Active.PMNAK LSM in any other
                                                   RDI state
Retrain exit with a stack not in Retrain,          checked when the PHY ends a Retrain
Retrain exit with a parity request unanswered
RDI PM with a stack not in PM                      checked when the PHY enters PM
LinkError ahead of Disabled ahead of LinkReset     the RDI ends in the highest state requested,
                                                   and every LSM is at least at the RDI's level
both ends agree once the link is at rest           with no message in flight and no request
                                                   open, both RDIs and each pair of LSMs match
parameter exchange never times out                 no 8 ms expiry with a live partner
transmitter starts before the partner's receiver   a side's transmitter starts only once the
runs                                               partner's RDI has entered the same Active
                                                   period
LSM Active on a Rsp of an earlier Active period    an LSM enters Active only on a Rsp that
                                                   answers a Req of its present Active period
LinkReset or Disabled request served before the    no LinkReset or Disabled request is still
link falls quiet                                   held when the link is quiet
link falls quiet only at rest                      a quiet link is at rest: no message in
                                                   flight, no request open, no LSM in Retrain
                                                   and each RDI in the state requested
unexpected messages                                every message is expected by its state or
                                                   handled by a rule of section 2.3
deadlock                                           every state that is not at rest has a move
=================================================  ===========================================

An unused error or Retrain budget always leaves a move, so a hang does not show as a deadlock.
The model names instead every move that the adapters and the PHY owe (message delivery, RDI
transitions, the requests of the adapter to the RDI, the Active handshake steps, the serving of a
held request, the second copy of a Req cut short by a Retrain, and the Active request of a
protocol layer whose LSM keeps a partner's Req Active in LinkReset or Disabled). A state in which
none of them is left is quiet, and only the protocol layers, an error or a Retrain by the PHY can
move it on. The two quiet properties require such a state to be at rest.

A run also fails unless it reaches each of the cases listed below. A run with one Active period
meets the first four at once. The others are met at once by a run without events, the fifth,
eighth and twelfth also by a run without Retrains, the sixth also by a run with no more events
than stacks, the thirteenth also by a run with fewer than 2 events or no Active request in
LinkReset or Disabled, and the fifteenth also by a run with fewer than 2 events.

=================================================  ===========================================
Cover                                              Case
=================================================  ===========================================
late LM Rsp Active reaches an Active side          a Rsp Active of an earlier Active period in
                                                   flight to a side that is Active again
late LM Req Active reaches an Active side          the same for a Req Active
kept LM Req Active of an earlier Active period     a side in Retrain keeps a Req that the
                                                   partner sent before it left Active
kept LM Req Active replaced by a newer one         a newer Req of the same stack in flight to a
                                                   side out of Active that keeps an older one
LinkReset or Disabled request held in Retrain      a protocol layer's request waits in an LSM
                                                   in Retrain
LinkReset or Disabled request wakes the link       the request is held with the RDI in PM
LM Rsp Active on its way to a replaced LM Req      the Rsp Active to a Req Active that a
Active                                             LinkReset or Disabled Req replaced is in
                                                   flight
LM Req LinkReset or Disabled reaches a side that   the Req is in flight to a side that keeps
keeps an LM Req Active                             the sender's Req Active
LM Req LinkReset or Disabled reaches a side that   the Req is in flight to a side that has
sent LM Rsp Active                                 answered the sender's Req Active
LM Req Active reaches a side with its own          the Req Active is in flight to a side whose
LinkReset or Disabled Req out                      LinkReset or Disabled Req of the stack is out
LM Req LinkReset or Disabled reaches a side        the Req is in flight to a side whose LSM is
already in that state                              already in that state
LM Req LinkReset or Disabled waits to be sent      a Req cut short by a Retrain waits for its
again with a copy in flight                        second copy while the first or its Rsp is
                                                   still in flight
LM Rsp LinkReset or Disabled on its way to a side  the Rsp is in flight to a side whose LSM is
back in Reset                                      in Reset with no such Req out or held
LM Rsp LinkReset or Disabled reaches a side that   the Rsp to a side's own Req is in flight to
keeps an LM Req Active                             it while it keeps the partner's Req Active
Active.PMNAK held behind an own LinkReset or       an LSM in Active.PMNAK has its own LinkReset
Disabled Req                                       or Disabled Req out
=================================================  ===========================================

2.5 Left out
------------

The model leaves out the LM Rsp stall messages and the 8 ms LinkMgmt timer, the exit from RDI
LinkError, LinkReset and Disabled, a Retrain during parameter exchange, the Reset step of an L2
exit (L2 leaves like L1), the retry buffer condition for Active after LinkReset or Disabled, and
message codes. The capability contents are not modelled, so the formats always resolve. Of the
transmit-start evidence only LM Req and Rsp Active are modelled, not RxRun or main-band beats, and
a transmitter that gets no such message in a period never starts. The Active entry count does not
wrap, and every message is on the sideband pins as soon as it is sent, so a queued Req counts as
sent. An LSM enters a state in the step in which the message that takes it there arrives or leaves,
so a responder always enters LinkReset or Disabled with its Rsp, and no Req Active reaches an LSM
still in Active or Active.PMNAK after the Rsp to its own LinkReset or Disabled Req. The send order
of LinkMgmt messages (interface specification, section 10.3) is not modelled, and with it the case
in which a Rsp Active overtakes the LSM's own queued LinkReset or Disabled Req. No message is lost
in a Retrain, so the model checks that the second copy of a LinkReset or Disabled Req and its Rsps
are handled, but not that the copy is needed. A PM Req cut short by a Retrain stays out instead of
being sent again. A protocol layer never withdraws or changes a held request, asks for LinkReset or
Disabled only with no Req or its own Req Active out, asks for Active in L1 or L2 only with no Req
out, and asks for Active in LinkReset or Disabled only with the RDI Active or in Retrain.

3. Runs
=======

``make model`` runs ``model/run.sh`` (included from ``model/model.mk``). It needs ``rumur`` (the
Debian package of that name) and a C compiler, and fails if either is missing. Each run copies a
model into the build folder (``MODEL_BUILD``, default ``$(BUILD)/model``) with the constants set,
builds the verifier with ``cc -std=c11 -O2 -mcx16``, runs it with a 600 s limit, and compares the
result with the expected one. A fixed run must find no error, and each run with a fix or rule taken
out must fail on the property named. Anything else, a time-out or a build failure included, fails
``make model``. The runs are not part of CI.

The runs and their results, each on at most 2 threads of a shared machine, are listed below.

========================  ==============================  ===========  =======  ================================================================
Run                       Settings                        States       Seconds  Result
========================  ==============================  ===========  =======  ================================================================
retry                     Format 2, 2 faults               11,229,823      461  pass
retry_dead                dead direction, 1 fault           1,923,577       64  pass
retry_f6                  Format 6                          1,927,829       66  pass
retry_no_dr1              FIX_DR1 off                           2,113        0  handshake still running after the link stopped losing
retry_no_dr2              FIX_DR2 off                           1,722        0  handshake still running after the link stopped losing
retry_no_dr3              FIX_DR3 off                       5,998,396      173  more counted replays than lost flits
retry_no_dr4              FIX_DR4 off                       2,304,212       69  more counted replays than lost flits
retry_no_dr14             FIX_DR14 off, dead direction      2,056,388       72  a dead link ends in LinkError
retry_no_r2               FIX_R2 off                           73,769        2  delivered stream is a prefix of the sent stream
retry_no_r3               FIX_R3 off                          522,061       11  handshake still running after the link stopped losing
retry_no_r6               FIX_R6 off                           46,813        1  more counted replays than lost flits
retry_no_m1               FIX_M1 off                        1,361,105       32  duplicate discarded before delivery
retry_no_m2               FIX_M2 off                        6,062,860      373  more counted replays than lost flits
retry_no_m3               FIX_M3 off                        3,517,610      107  more counted replays than lost flits
sideband                  events of section 2.2             4,151,045      554  pass
sideband_error            1 event, 1 error                  1,362,050      181  pass
sideband_pex              hold-back and timers                 18,054        2  pass
sideband_wake             3 events, 1 error, no Retrain     1,607,979      197  pass
sideband_no_dr14          FIX_DR14 off, hold-back               1,241        0  parameter exchange never times out
sideband_no_active        RULE_ACTIVE off                       9,307        1  no LSM Active unless the RDI is Active
sideband_no_exit          RULE_EXIT off                        19,558        1  Retrain exit with a parity request unanswered
sideband_no_priority      RULE_PRIORITY off, 1 error          513,857       29  LinkError ahead of Disabled ahead of LinkReset
sideband_no_stale         STALE_RESPONSES off                 178,410       10  PM response without a request
sideband_no_count         RULE_COUNT off                      120,359        6  transmitter starts before the partner's receiver runs
sideband_no_down          RULE_DOWN_SERVED off                  3,511        0  LinkReset or Disabled request served before the link falls quiet
sideband_no_late          RULE_DOWN_LATE off                    4,795        0  LinkReset or Disabled response without a request
sideband_no_late_active   RULE_LATE_ACTIVE off              2,616,509      189  Active response without a request
sideband_no_disabled_rsp  RULE_DISABLED_RSP off, as wake       82,227        4  both ends agree once the link is at rest
sideband_no_pm_late       RULE_PM_LATE off, as wake           358,285       21  PM response without a request
sideband_no_drop_kept     RULE_DROP_KEPT off                  491,001       33  Active response without a request
========================  ==============================  ===========  =======  ================================================================

A run with a fix taken out stops at its first counterexample and runs on one thread, so it always
reports the shortest trace and the same property. Its trace is left in ``<run>.log`` in the build
folder. The times above were taken on a machine loaded by other jobs, where the set took 53
minutes and the retry run took about five times its 87 s on a quiet machine. At that load the main
sideband run needs more than the default limit of 600 s, which ``MODEL_TIME_LIMIT`` raises.

4. Fixes checked
================

Each fix of the design review that touches these protocols is a constant in a model, and so are
the fixes of findings S3 to S7 (section 5). The run with each fix off fails. The fixes and the
property each one protects are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 50 40

   * - Finding
     - Fix taken out
     - Property that fails
   * - DR-1
     - Ack/Nak decode from NOPs
     - handshake still running after the link stopped losing
   * - DR-2
     - realignment on any CRC-good flit
     - handshake still running after the link stopped losing
   * - DR-3
     - Ack for duplicates, timer cleared at replay start
     - more counted replays than lost flits
   * - DR-4
     - replay at handshake exit, stored Nak cleared on Active entry and on purge
     - more counted replays than lost flits
   * - DR-14
     - handshake-timeout Retrains counted (retry model)
     - a dead link ends in LinkError
   * - DR-14
     - hold-back holds the local timer (sideband model)
     - parameter exchange never times out
   * - R2
     - KNOWN cleared on PDS, fill and Active entry
     - delivered stream is a prefix of the sent stream
   * - R3
     - marked NOPs make an Ack pending
     - handshake still running after the link stopped losing
   * - R6
     - replay count and timer cleared on Active entry, handshake replay not counted
     - more counted replays than lost flits
   * - S3
     - LinkReset or Disabled request served from every LSM state but the down states, also behind
       the LSM's own Req Active and out of PM
     - LinkReset or Disabled request served before the link falls quiet
   * - S3
     - Rsp LinkReset or Disabled dropped when a Req of that state was sent since the LSM was last
       Active, Req Active replacing a kept one of the same count
     - LinkReset or Disabled response without a request
   * - S4
     - one late Rsp Active dropped after a Req Active abandoned for a partner's LinkReset or
       Disabled Req
     - Active response without a request
   * - S5
     - LinkReset Req answered with Rsp Disabled in Disabled
     - both ends agree once the link is at rest
   * - S6
     - PM Rsp dropped in Reset
     - PM response without a request
   * - S7
     - Req Active kept behind an own LinkReset or Disabled Req dropped on the Rsp
     - Active response without a request

5. Findings
===========

The models show the eleven faults in the specification listed below. The models run with the fix of
each, and the run without it fails.

M1
   Section 12.1 lets a payload flit carry an implicit number whenever the previous payload flit
   was explicit. An Ack that purges during a replay can end the replay or skip flits, so the next
   flit on the link does not follow the previous one, and the receiver reads the wrong number.
   Fix: a flit carries the Ack/Nak command only if its number is the previous payload flit's number
   plus one. Otherwise it is explicit.

M2
   Section 12.4 stores the Nak number only for a Nak-started replay. A timeout replay stores
   nothing, so the Nak that the receiver sent for the same loss, crossing the replay, restarts it
   and counts a second replay toward REPLAY_LIMIT. Two losses can then force a Retrain. Fix: a
   timeout replay stores the number of the flit before its first flit.

M3
   Section 12.7 does not store the Nak that ends the handshake. The partner keeps sending that Nak
   until the replayed flit arrives, and the first copy restarts the handshake replay as a counted
   replay. Fix: the handshake replay stores the number of the flit before its first flit, like M2.

S1
   Section 9.3 expects an LM Rsp only while a local Req of that state is out. When two LinkReset
   (or Disabled) Reqs cross, each LSM enters the state as responder and its own Req is no longer
   out, so the partner's Rsp is unexpected and sets CE SB_UNEXP on a legal sequence. The same
   holds for a PM Rsp overtaken by LinkReset or Disabled, and for a LinkReset Rsp that loses to a
   crossing Disabled. Fix: keep a local Req out until its Rsp arrives, or list a Rsp of a state the
   LSM has already reached, or has left for a higher one, as expected and dropped.

S2
   LM Req Active and LM Rsp Active named no Active period, so one sent before a Retrain could reach
   a side that was Active again and count there. In the shortest trace (run sideband_no_count)
   both RDIs reach Active and finish the parameter exchange, and adapter 0 sends LM Req Active for
   stack 0. The PHY starts a Retrain with the Req in flight, both sides enter Retrain and request
   the exit, and adapter 1 re-enters Active first. The Req then reaches adapter 1, which takes it
   as evidence that the partner's receiver runs and starts its transmitter while adapter 0 is still
   in Retrain, so its first beats are lost. Fix: LM Req Active carries the sender's Active entry
   count and LM Rsp Active the count of the Req it answers, and a message of another count is
   dropped without an error or replaces a kept Req (interface specification, section 9.3).

S3
   Section 10.3 gave an LSM outside Active no Req to send but LM Req Active, and that only for an
   Active request of its protocol layer. A LinkReset or Disabled request in Reset, Retrain, L1 or
   L2, or one made after the LSM's own Req Active had gone out, was never sent. In the shortest
   trace (run sideband_no_down) both RDIs reach Active and finish the parameter exchange, and
   adapter 0 sends LM Req Active for a stack in Reset. Adapter 1 answers it and sends its own Req
   Active, and the protocol layer of adapter 0 then asks for LinkReset. Adapter 0 takes the Rsp
   Active and keeps adapter 1's Req Active unanswered, and both LSMs wait in Reset. The model has
   no Rsp stalls and no LinkMgmt timer, so the hang shows as a quiet state in which the request is
   still held. In hardware the kept Req draws a Rsp stall every 4 ms, the partner's 8 ms timer
   never expires, and the link stays so with the RDI Active. The earlier rules also lost a
   partner's LinkReset or Disabled Req that arrived while a Req Active was kept, and left one
   unanswered after a Rsp Active had gone out. The run without the fix keeps that handling as
   well, and its shortest trace is the one above.
   Fix: the request is served in Reset, Active, Active.PMNAK, Retrain, L1 and L2 once the RDI is
   Active, in place of the Active request and also behind the LSM's own Req Active, whose late
   Rsp is dropped without an error. The adapter leaves PM for it, and a partner's LinkReset or
   Disabled Req replaces a kept Req Active and is answered also after a Rsp Active (interface
   specification, sections 10.2, 10.3 and 17). The design review keeps the two faults as PR-18
   and PR-19.

   The served requests then left legal sequences that ended badly. A Req that reached a partner
   already in the state got no answer, an LSM answered a Req Active behind its own LinkReset or
   Disabled Req, and a Req cut short by a Retrain and sent again could draw two Rsps, of which the
   second was unexpected, as was a crossing Rsp that reached an LSM back in Reset. The model
   already answered in the state and kept a Req Active unanswered behind its own Req. It did not
   send a cut-short Req again and had no way back from LinkReset or Disabled, so the other cases
   never arose. With both added and RULE_DOWN_LATE clear, the shortest trace (run
   sideband_no_late) is short. Adapter 0 sends LM Req LinkReset for a stack in Reset, and adapter
   1 answers it and enters LinkReset. A Retrain by the PHY then cuts the Req short, and adapter 1's
   Rsp reaches adapter 0 in Retrain, where nothing expects it. With crossing LinkReset Reqs and no
   Retrain, the Rsp that reaches an LSM whose protocol layer has already asked for Active fails in
   the same way.
   Fix: a Req cut short by a Retrain is sent again once the RDI is Active, a Req reaching a
   partner in the state is answered and the partner stays there, an LSM does not answer LM Req
   Active while its own LinkReset or Disabled Req is queued or out, a Rsp LinkReset (Disabled) is
   dropped without an error once a Req of that state has been sent since the LSM was last Active
   or the RDI left Reset, and an LM Req Active replaces a kept one whatever its count (interface
   specification, sections 9.3, 10.3 and 17).

S4
   The fix of S3 lets an LSM enter LinkReset or Disabled twice while its own LM Req Active is out,
   and the partner can still answer that abandoned Req. In the shortest trace (run
   sideband_no_late_active) adapter 0 sends LM Req LinkReset for a stack in Reset, adapter 1
   answers it and enters LinkReset, and a Retrain makes adapter 0 send the Req again. Adapter 0
   enters LinkReset on the first Rsp. Adapter 1's protocol layer then asks for Active, so adapter
   1 moves to Reset and sends LM Req Active, which adapter 0 keeps. The second copy of the
   LinkReset Req reaches adapter 1, which answers it and enters LinkReset again with its Req
   Active abandoned. Adapter 0's protocol layer follows the partner, so adapter 0 moves to Reset,
   answers the kept Req Active and sends its own. Adapter 1 keeps that, returns to Reset in turn,
   answers it and sends a new Req Active. Adapter 1 takes the Rsp to its abandoned Req as the
   answer to the new one and enters Active, and the second Rsp Active, of the same count, then
   arrives with no Req out and sets SB_UNEXP. Fix: an LSM that enters LinkReset or Disabled on a
   partner's Req while its own Req Active has no Rsp drops without an error one later Rsp Active
   of the present count that finds no local Req Active waiting for it (interface specification,
   section 9.3, row LM Rsp Active). The specification now has this rule (sections 9.3 and 10.3).

S5
   Section 9.3 answers a LinkReset Req with Rsp LinkReset in every LSM state, and does not say
   whether an LSM in Disabled then enters LinkReset or stays. The model keeps it in Disabled,
   because Disabled wins over LinkReset (section 10.3). In the shortest trace (run
   sideband_no_disabled_rsp) both LSMs of a stack enter Disabled on adapter 0's request. Adapter
   0's protocol layer asks for Active and then for LinkReset, so adapter 0 sends LM Req Active and
   LM Req LinkReset from Reset. Adapter 1 keeps the Req Active, answers the LinkReset Req with Rsp
   LinkReset and stays in Disabled, and adapter 0 enters LinkReset. The link is at rest with the
   stack in LinkReset on one side and in Disabled on the other. Fix: an LSM in Disabled answers LM
   Req LinkReset with LM Rsp Disabled, and an LSM whose LinkReset Req gets Rsp Disabled enters
   Disabled (interface specification, sections 9.3 and 10.3).

S6
   Section 9.3 expects an LM Rsp L1, L2 or PMNAK in Retrain, LinkReset or Disabled only. A PM Req
   that a LinkReset or Disabled Req overtakes is answered after the LSM has entered that state,
   and the LSM can be back in Reset by then. In the shortest trace (run sideband_no_pm_late) the
   stack is Active on both sides, adapter 0 sends LM Req L1 and adapter 1 sends LM Req LinkReset.
   Adapter 0 enters LinkReset, adapter 1 answers the L1 Req with PMNAK, and adapter 0's protocol
   layer asks for Active before the PMNAK arrives, so the PMNAK reaches an LSM in Reset and sets
   SB_UNEXP. Fix: a PM Rsp that arrives in Reset is dropped without an error, as the LSM sends PM
   Reqs only from Active and reaches Reset from Active only through LinkReset, Disabled or an RDI
   Reset, which drops messages in flight (interface specification, section 9.3). The
   specification now lists Reset for these Rsps (sections 9.3 and 17).

S7
   Section 10.3 keeps a partner's LM Req Active when the LSM enters LinkReset or Disabled on the
   Rsp to its own Req, and answers it from Reset. A Req Active that the LSM kept behind its own
   LinkReset or Disabled Req was sent before the partner answered that Req, so the partner has
   abandoned it, and its late Rsp Active is one more than section 9.3 drops. In the shortest trace
   (run sideband_no_drop_kept) adapter 0 sends LM Req Active for a stack in Reset and adapter 1
   sends LM Req LinkReset. Adapter 0 answers the LinkReset Req and enters LinkReset with its Req
   Active abandoned. Adapter 1 keeps that Req Active behind its own Req and keeps it into
   LinkReset on the Rsp. Its protocol layer asks for Active, so adapter 1 moves to Reset, answers
   the kept Req and sends its own Req Active. Adapter 0 follows, answers that Req and sends a new
   Req Active, and its protocol layer then asks for LinkReset, which abandons the new Req as well.
   Two Rsp Actives of the present count now reach adapter 0 with no Req Active waiting. The first
   is dropped, and the second sets SB_UNEXP. With every such Rsp dropped instead, a longer trace
   has an LSM enter Active on the Rsp to an abandoned Req while the partner's LSM is in LinkReset.
   Fix: a Req Active kept while the LSM's own LinkReset or Disabled Req is out is dropped when the
   Rsp arrives, and only a Req Active that arrives after the Rsp is kept into the state (interface
   specification, section 10.3).

Two more points came out of the runs without being faults. With a Nak scheduled and nothing to
send, section 12.2 keeps the stream running with NOPs, so after a false PDS the partner realigns
only where a flit start meets a beat start (every 16*S flits), not at a pause. And the replay
timeout must stay above the Ack delay that a partner's replay restarts cause (section 1.2).

6. Directed tests
=================

Each counterexample becomes a directed top-level test. The tests are listed below, with the name
of an existing test where one covers the case. The M and S tests check rules that the
specification does not have yet.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Stimulus
     - Expected
   * - DR-1 (dr1_idle_reverse)
     - Bring-up, then traffic one way with the other side idle, so Acks travel only on NOPs.
     - Both sides leave the handshake on the partner's NOPs, and the buffer never fills.
   * - DR-2 (f2_bringup_dual, f2_bringup_w64_d32_single)
     - Format 2 bring-up with no payload offered.
     - Each receiver realigns on the partner's handshake NOP, and both handshakes end.
   * - DR-3 (dr3_nak_at_timeout)
     - Corrupt one flit, pause, then send one more flit timed so that its Nak arrives as
       REPLAY_TIMEOUT_FLIT_COUNT reaches 375. As a second case, lose the last Ack before an idle
       period (tb_lost_ack_dual).
     - Exactly one replay, the replay count is 1 and REPLAY_TIMEOUT_FLIT_COUNT restarts from 0.
       The lost-Ack case ends with one replay and the Ack of its duplicates.
   * - DR-4 (dr4_nak_replay_retrain)
     - Select a flit, then force a PHY Retrain before it is sent. As a second case, cut a Nak-
       started replay with the Retrain.
     - The handshake ends with a replay of the flit. No Nak-started replay follows, the replay
       count stays 0, and nothing waits for the timeout.
   * - DR-14 (dead direction)
     - After bring-up, corrupt every flit in one direction.
     - A REPLAY_LIMIT Retrain, then handshake-timeout Retrains that count, then LinkError with UE
       RETRAIN_LIM.
   * - DR-14 (c_pex_stall_edge)
     - Set CTRL.HOLDBACK on one side for more than 8 ms, the partner not holding back.
     - No PEX_TIMEOUT on either side. The exchange ends after the bit is cleared.
   * - R2 (r2_pds_explicit_corrupt_dual, r2_pds_explicit_corrupt_w64_single)
     - Format 2: send an explicit flit and pause (PDS), corrupt the forced explicit flit after
       the pause, and send an implicit flit next. The partner streams meanwhile, so that an Ack is
       pending, and the corrupted flit follows an Ack NOP, on which the receiver has realigned.
     - The implicit flit is discarded and Nak'd, the explicit one is replayed, and the delivered
       stream matches the sent one.
   * - R3 (r3_handshake_skew_corrupt)
     - Retrain with skew. Corrupt the late side's handshake NOP so that the early side leaves
       first, and then send only new explicit payload from the early side.
     - The early side answers the partner's marked NOPs with an Ack, and the late side leaves its
       handshake with no Retrain.
   * - R6 (r6_retrain_unsent_flit)
     - Set RETRY_CTRL.REPLAY_LIMIT to 1, count one replay, then select a flit and force a PHY
       Retrain before it is sent.
     - The handshake replay is not counted, no Retrain is requested, and the replay count reads 0
       after the Active entry.
   * - M1 (m1_ack_ends_replay)
     - Nak two flits, and let the Ack of both arrive in the flit time in which the arbiter
       selects the first replayed flit. Then offer a new flit with an Ack pending.
     - The new flit goes out explicit, the receiver delivers it once, and no flit that was never
       delivered is discarded as a duplicate.
   * - M2 (m2_timeout_crossing_nak)
     - Lose a flit at the tail, then send one more flit so that its Nak arrives just after the
       timeout replay starts.
     - One counted replay. The crossing Nak is ignored as stored, and the replay count reads 1.
   * - M3 (m3_handshake_nak_repeat)
     - Corrupt a flit so that the partner has a Nak scheduled, then force a Retrain. The
       partner's NOP with the Nak ends the handshake, and more Nak NOPs follow.
     - The handshake replay is the only replay, later copies of the Nak are ignored, and the
       replay count stays 0.
   * - S1 (s1_linkreset_crossing)
     - Both sides request LinkReset for the same stack in the same cycle. Repeat with LinkReset
       against Disabled.
     - Both LSMs enter LinkReset and CE SB_UNEXP stays 0. With Disabled crossing LinkReset, both
       end in Disabled and CE SB_UNEXP stays 0.
   * - S2 (lm_stale_rsp_*, lm_stale_close_*, lm_kept_req_*)
     - Hold the sideband from B to A so that B's LM Req and Rsp Active of an Active period cut
       short by a Retrain arrive after A's RDI is Active again, with A's new Req on the pins, and
       so that B's abandoned Req and its new Req both arrive while A's RDI is in Retrain.
     - A takes none of the old messages as an answer or as transmit-start evidence, every flit is
       delivered once, and CE SB_UNEXP stays 0 on both sides.
   * - S3 (lm_down_*, lm_cross_*, lm_restart_*)
     - A protocol layer asks for LinkReset or Disabled with its LSM in Reset, Retrain or L1,
       before or after the LSM's own LM Req Active has gone out. As a second case, a partner
       sends its LinkReset or Disabled Req right behind its Req Active.
     - The LSM sends the Req of the state once the RDI is Active, both LSMs enter the state, no
       Rsp Active to the abandoned Req counts, and CE SB_UNEXP stays 0 on both sides.
   * - Active ordering (s_active_ordering)
     - Retrain once B has answered A's Req, with the sideband slow toward A, so that B's Rsp of
       the period just left and B's Req of the next one reach A while its RDI is in Retrain.
     - No LSM reports Active until the RDI is Active, no Rsp Active of the next period reaches a
       side before its RDI is Active, and CE SB_UNEXP stays 0.
   * - Retrain exit ordering (s_exit_ordering)
     - Enable parity on both sides, Retrain, and delay the ParityFeature answer.
     - No Retrain exit request until the answer arrives.
   * - Priority (s_linkerror_priority)
     - Raise an uncorrectable error on one side while all stacks of the other side finish
       LinkReset.
     - Both RDIs and all LSMs end in LinkError.
