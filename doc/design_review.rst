===========================
Bankstown-D2D Design Review
===========================

1. Scope
========

The architecture was reviewed against the requirements before design work began, by readers who
had no part in it. Each finding below was shown with a concrete failing case and then fixed in
the architecture. A second review of the revised rules found six more cases, which were fixed by
the decisions now written into the interface specification. The tests then found six more faults,
listed in section 4, and all six are fixed. Section numbers in the "Fix" columns refer to the
interface specification. The "Covered by" column names tests of ``dv/tests.list``, unit tests by
their name pattern, and the Murphi models (the retry and sideband models, described in
doc/models.rst). A test marked "planned" does not exist yet, and a known failure is listed in
doc/known_issues.rst. Section 5 lists the faults found while the Format 2 datapath was built,
section 6 those found by the release verification of Format 2, the proofs and the seed sweep,
section 7 those found in the closure of the release, section 8 the review of the 512-byte
build and the faults found while it was built, and section 9 the faults found at the ports of the
release.

2. First review
===============

The findings of the first review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-1
     - serious
     - Acks travel on NOP flits during the handshake and whenever the partner has no payload, but
       NOPs were dropped before the sequence checker. No Ack was ever decoded, the handshake never
       ended and an idle partner let the retry buffer fill.
     - Every CRC-good flit, NOPs included, reaches the sequence checker for Ack/Nak decode, and
       NOPs are dropped after it (12.3).
     - dr1_idle_reverse, tb_bringup_dual, tb_bringup_single, retry model
   * - DR-2
     - serious
     - Format 2 realignment accepted only a first flit with an explicit number. Handshake NOPs
       and Ack-carrying flits after a pause were refused, so the handshake never ended and each
       pause cost a replay.
     - Realign on the first non-zero first-lane header whose flit passes CRC, whatever its
       command, and accept payload only by the sequence rule. The first payload flit after a PDS
       or implicit PDS is explicit (8.2).
     - f2_bringup_dual, f2_bursty_dual, f2_nak_replay_retrain_dual, f2_crc_errors_dual,
       rxunpack_f2_* unit tests, retry model
   * - DR-3
     - serious
     - The last Ack before an idle period is lost. The timeout replay sent duplicates that were
       discarded without an Ack, and REPLAY_LIMIT forced a Retrain.
     - A duplicate makes an Ack of the last good number pending, and the replay timer clears
       when a replay starts (12.3, 12.5).
     - tb_lost_ack_dual, tb_lost_ack_w64_dual, retx_timeout_* unit tests,
       retry model
   * - DR-4
     - serious
     - A Retrain cuts a Nak-started replay. The partner's repeated Nak of the same number was
       ignored as already served, so nothing moved until the timeout, and again one sequence lap
       later.
     - Leaving the handshake always replays from the oldest unacknowledged flit. The stored Nak
       number is cleared on Active entry and on every purge (12.4, 12.7).
     - dr4_nak_replay_retrain, retx_stored_nak_* and retx_nak_restart_* unit tests, retry model
   * - DR-5
     - serious
     - FDI to RDI passed five registers (FDI, arbiter, formatter, packer and a separate RDI
       register), one over the 4 lclk target.
     - The packer's register drives the RDI pins (14).
     - tb_latency_f6
   * - DR-6
     - serious
     - Format 2 at a 100-lclk round trip needs 376 unacknowledged flits for full rate, more than
       the 254-number window, so it cannot meet the efficiency or goodput figures there.
     - Efficiency is measured at the channel model's default 8 lclk each way. Goodput is measured
       in Formats 6 and 3, and Format 2 goodput is measured and reported, a miss being a known
       issue with the window as its reason.
     - tb_goodput_f3, tb_goodput_f6, tb_saturated_dual, c_parity_eff_f3, c_parity_eff_f6.
       f2_efficiency_dual, f2_goodput_dual (a known miss, doc/known_issues.rst)
   * - DR-7
     - serious
     - One stack's sink stalls. Overflow discards and go-back-N replays hit the same full FIFO,
       held up the other stack and escalated to LinkError.
     - The receive FIFO is sized for a stated stall bound at the advertised rate. Longer stalls
       cost replays, and the effect on the other stack is specified (13.2).
     - dr7_rx_backpressure, mux_rx_backpressure_full (100% rate), mux_rx_backpressure_half
       (50% rate), f2_mux_rx_backpressure_full and _half (Format 2)
   * - DR-8
     - serious
     - One stack goes through LinkReset with flits in flight or in replay. A replayed flit
       reached the stack from a stale FIFO after it came back up, or was replayed forever.
     - In-sequence flits for a stack that does not keep its flits are accepted, acknowledged and
       dropped, and FIFOs are flushed on the paths through LinkReset (10.3, with R1 and R5 below).
     - dr8_stack_linkreset, dr8_stack_linkreset_both
   * - DR-9
     - minor
     - The Format 2 CRC in the arbiter stage (four-lane choice, 9:1 select, XOR tree) came to
       about 2.95 ns against a 2.78 ns period.
     - The CRC is computed in the formatter, with per-lane partial CRCs ahead of the select
       where needed.
     - make synth of the dual build (doc/synthesis.rst)
   * - DR-10
     - minor
     - The 128-flit handshake timeout at one NOP per lclk left about one sideband message of
       margin for the skew between the two sides' Active entry.
     - Handshake NOPs go at most one per 4 flit times, and an Ack received before the local
       handshake starts still ends it (12.7). The spacing is timed at the RDI from a tag that
       travels with each NOP, not from its header bits (architecture, section 4.4).
     - r3_handshake_skew, tb_bringup_skew_dual, tb_bringup_skew_single, retx_handshake_* unit
       tests (handshake timeout), retx_*hs_mimic_* unit tests (header pattern in untagged beats)
   * - DR-11
     - minor
     - The packing ratio was stated as 17 flits per 16 blocks. A credit built on it overflows the
       packer.
     - Sixteen 68-byte flits fill seventeen blocks, and the credit follows the packer's free
       space.
     - f2_saturated_dual, f2_efficiency_dual, txpack_sat_w256 with the packer assertions
   * - DR-12
     - minor
     - Parity placed "in the beat where the window ends" fails when N > S or when the window ends
       in the last lane, and module attribution by X/64 was wrong when modules share a beat.
     - Parity takes the next N slots in stream order across beats, N is 1, 2 or 4 and at most
       MODULES, and errors go to the module of the byte's RDI lane (8.3, 8.4).
     - c_parity_w64_n4_m4, c_parity_s4_n1, c_parity_trdy_s4_n1, c_parity_trdy_s4_n4
   * - DR-13
     - minor
     - At 64 and 128 bytes the Format 3 header comes in the last beat, after the flit has taken a
       number and reached the RDI, so a bad header could not be dropped cleanly. A source stall
       could also split a flit on the link.
     - The FDI queue offers a 256-byte flit only when all its blocks are held (4.1).
     - tb_random_bp_w64_m4_single (source gaps in mid-flit). Planned: tx_hdr at 64 bytes
   * - DR-14
     - minor
     - The hold-back bit let the local 8 ms timer expire while the adapter itself held the
       exchange back. Handshake-timeout retrains did not count, so a dead handshake retrained
       forever.
     - Hold-back holds the local timer, and handshake-timeout retrains count toward
       RETRAIN_LIMIT (11.1, 12.6).
     - c_pex_stall_edge, c_pex_stall_expire, retx_limits_* and retx_handshake_* unit tests,
       retry model, sideband model
   * - DR-15
     - minor
     - An adapter reset in mid-traffic with the PHY staying Active left every LSM in Reset,
       waiting for an Active entry that never came.
     - On reset release with the RDI not in Reset, the adapter requests LinkError (3).
     - tb_reset_mid_dual, tb_reset_mid_single and their corner runs

3. Second review
================

The cases of the second review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - R1
     - serious
     - A Retrain flushed a stack's receive FIFO, losing flits that had already been acknowledged,
       which the partner then never replays.
     - The FIFO is kept through Active, Active.PMNAK, Retrain and L1, and flushed only on paths
       through Reset, LinkReset, Disabled or LinkError (10.3, 13.3).
     - r1_retrain_no_loss, tb_retrain_dual
   * - R2
     - serious
     - A false PDS (three header bit errors) moved the grid, and a following implicit-number flit
       was accepted under a number it did not carry.
     - Every PDS, all-zero header and Active entry clears KNOWN, so no implicit flit is accepted
       until an explicit number has matched (12.3).
     - f2_false_pds_dual, f2_false_pds_w64_single, f2_pds_3bit_dual, retry model
   * - R3
     - serious
     - One side leaves the handshake on the partner's NOP while the partner, having nothing
       pending, never gets an Ack back and times out into Retrain.
     - Handshake NOPs carry a mark (B0[5] = 1), and every CRC-good marked NOP makes an Ack
       pending at its receiver, even after it has left its own handshake (12.7).
     - r3_handshake_skew, r3_handshake_skew_corrupt, retry model
   * - R4
     - serious
     - With retry off, a Format 2 realignment after a corrupted fill or first flit silently
       discarded data.
     - With retry off, non-zero PDS fill or a first realigned flit that fails CRC is UE REALIGN
       and takes the link to LinkError (8.2).
     - f2_noretry_realign_dual, f2_noretry_realign_w64_single, f2_noretry_crc_dual
   * - R5
     - serious
     - Flits a stack sent before its LinkReset were replayed after it and delivered to the
       stack once it was Active again.
     - A stack's LSM sends or answers an Active request after LinkReset or Disabled only when the
       retry buffer holds no unacknowledged flit of that stack (13.3).
     - r5_linkreset_old_flits
   * - R6
     - minor
     - The replay count survived a Retrain, so the first replay after it could escalate again at
       once and reach LinkError early.
     - Every Active entry clears the replay count, the replay timer and the stored Nak number,
       and the handshake replay is not counted (12.6).
     - r6_replay_limit_recovers, r6_replay_limit_linkerror, retx_limits_* unit tests, retry model

4. Faults found by the tests
============================

The top-level tests found the faults listed below, which no review had shown. Each fix is now a
rule of the interface specification or of the architecture.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - T1
     - serious
     - Bring-up with sideband latency. The side that answers the LinkMgmt handshake last enters
       Active up to one sideband latency after its partner, which starts sending at once. Its
       LSM was still in Reset, so the first flits were accepted, acknowledged and dropped, and
       never replayed.
     - A stack stores in-sequence flits from the cycle it sends LM Rsp Active (10.3).
     - tb_bringup_skew_dual, tb_bringup_skew_single
   * - T2
     - serious
     - One side alone takes a stack through LinkReset and back. The partner's LSM returns to
       Reset at once and sends LM Req Active, which arrives while the local LSM is still in
       LinkReset and was dropped on its move to Reset. Both LSMs then waited in Reset until the
       partner's 8 ms timer took the link to LinkError.
     - A Req Active that cannot be answered yet is kept across the move to Reset and answered
       from there, with LM Rsp stall every 4 ms while it waits (10.3).
     - dr8_stack_linkreset, dr8_stack_linkreset_both, dr8_stack_linkreset_stall
   * - T3
     - serious
     - Parity at 256 bytes with N = 1 and saturated traffic. The sources stop while parity has
       moved the flit grid off the beat grid, and rdi_lp_valid falls with part of a flit sent,
       against the rule that the stream pauses only at a flit boundary on a beat boundary.
     - The packer asks for fill NOPs while its residue is not a whole number of beats and ahead
       of a parity slot that moves the grid, and the arbiter acts on the request at once, so the
       stream pauses only where a flit boundary falls on a beat boundary (8.1).
     - c_parity_stop_s4_n1, c_parity_stop_w128_n1, c_parity_s4_n1, c_parity_eff_f3,
       c_parity_eff_f6, c_parity_retrain_midflit
   * - T4
     - minor
     - The receive stall bound was derived as 6 flit times at the 100% rate from the FIFO size.
       A sink stall of 6 flit times at full rate overflowed the FIFO and cost three replays.
     - The bound is 5 flit times at 100%, counted as a total over stalls until the arrival rate
       drops, and 12 at 50% (13.2).
     - dr7_rx_backpressure
   * - T5
     - serious
     - PHY stall at 64 bytes during traffic with CRC errors. The arbiter stopped inside a flit
       across the stall, so the flit's beats were not back to back.
     - The credit gates only the first beat of a flit, and the arbiter always finishes a flit
       it has started (architecture, section 4.3).
     - tb_retrain_w64_dual
   * - T6
     - minor
     - Idle 64-byte link after a lost Ack. The adapter sent NOPs carrying Ack 0 every flit time
       without a pending Ack, and the partner repeated its Ack NOPs, instead of pausing the stream.
     - Fill NOPs are asked for only while parity has moved the grid or is about to, so an idle
       link without parity pauses and sends NOPs only for a pending Ack or Nak (12.2, 13.1).
     - tb_lost_ack_w64_dual

5. Faults found while building Format 2
=======================================

The Format 2 datapath, the retry model findings and a review of the link control raised the
faults listed below. Each was shown by a failing case and fixed at its cause.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - F2-1
     - serious
     - Format 2 at 128 or 256 bytes with a source that supplies fewer flits than the credit. The
       packer cannot present a partial beat, so rdi_lp_valid fell inside a running stream with
       no PDS, against the pause rule.
     - The packer reports its residue on txp_level, and the arbiter fills a beat with NOP lanes
       to its credit while the residue and the lanes on their way could run dry (8.1,
       architecture 4.9). A saturated source sends no fill NOP.
     - f2_bursty_dual, f2_random_bp_dual, f2_pds_2bit_dual, txpack_nogap_w256; the packer's own
       behaviour without the rule stays shown by txpack_gap_partial_w128 and _w256
   * - F2-2
     - minor
     - Format 2 replay at 64 bytes. The implicit PDS waits behind the flits that the packer
       already holds, so the first replayed flit was loaded up to 12 lclk after the restart
       reached the packer, against the 7 that the replay-start bound allowed.
     - The bound adds the residue drain of ceil((5S+4)/S) beats (12.9).
     - txpack_restart_w64, txpack_restart_w128, txpack_restart_w256
   * - F2-3
     - serious
     - One-way sideband skew of 200 lclk or more. The early side started its main band before the
       late side's receiver ran, so the first beats were dropped, the flit grid stayed wrong at
       64 and 128 bytes and the parity count was off by one window.
     - The transmitter starts only after a sign that the partner's receiver runs: a received beat,
       an RxRun message of the same Active period or an LM Req or Rsp Active (11.3).
     - tb_bringup_sbskew20_w64 to tb_bringup_sbskew2000_w256_par, start_skew_parity_w128_dual,
       start_skew_parity_s4_m4_dual, start_skew_parity_w128_single
   * - F2-4
     - serious
     - An Ack that ends or shortens a replay (model finding M1). The next flit carried an implicit
       number that was not the previous payload number plus one, and the receiver read it
       wrongly.
     - A payload flit carries the Ack/Nak command only when its number is the previous payload
       number plus one (12.1).
     - front_f6_m1_w256_dual, the txfmt checker in every test, m1_ack_ends_replay
   * - F2-5
     - minor
     - A timeout replay and the handshake replay stored no Nak number (M2, M3), so the partner's
       Nak for the same loss started a second counted replay.
     - Both store the number of the flit before their first flit (12.4, 12.7).
     - m2_timeout_crossing_nak, m3_handshake_nak_repeat
   * - F2-6
     - minor
     - A Nak one lclk before the replay timer expires. The receiver cleared an Ack made pending in
       one flit time by sending an older Ack, which cost a counted replay.
     - A sent Ack clears ACK_PENDING only if it carries the receiver's current G (12.2).
     - dr3_nak_at_timeout_probe
   * - F2-7
     - serious
     - REPLAY_LIMIT reached on a bad link while the PHY serves the Retrain 5,000 lclk late.
       Further timeouts counted on to RETRAIN_LIMIT and LinkError before the Retrain.
     - After a Retrain or LinkError request, replays still run but are not counted until the RDI
       leaves Active (12.6).
     - r6_retrain_late, r6_retrain_late_w64
   * - F2-8
     - minor
     - Parity on, then L1 entry and exit. The exit ran without parity until software retrained.
     - Every Retrain and every L1 or L2 exit runs the ParityFeature handshake, and the first
       bring-up with parity enabled requests one Retrain (10.4).
     - c_parity_l1, c_parity_l1_w64
   * - F2-9
     - minor
     - An LM Rsp that the LSM's state does not expect was kept and never flagged.
     - It sets CE SB_UNEXP, and the crossings of the sideband model are listed as expected (9.3).
     - sb_unexpected_lm, s1_linkreset_crossing
   * - F2-10
     - minor
     - Handshake NOPs under rdi_pl_trdy backpressure at 256 bytes reached the RDI 1 to 3 lclk
       apart.
     - In the 256-byte formats without parity the next handshake NOP is selected only after the
       previous one has transferred (12.7).
     - dr10_handshake_spacing, dr10_handshake_spacing_w64
   * - F2-11
     - minor
     - An LM Rsp stall arriving 8 ms after the Req, in the expiry cycle. The LSM timer had started
       when the Req was queued, not sent, and expired one lclk early.
     - The LSM timer starts when the Req leaves on the sideband, and a stall or Rsp in the expiry
       cycle wins (10.3).
     - lk_lsm_edge_before, lk_lsm_edge_at, lk_lsm_edge_after
   * - F2-12
     - minor
     - Both sides request L1 and the PHY retrains. The partner's Req arrived in Retrain and got no
       answer.
     - PMNAK is sent at once in every state but LinkError (9.3).
     - lk_pm_crossing_dual
   * - F2-13
     - serious
     - The protocol layer holds fdi_lp_linkerror. The adapter dropped rdi_lp_linkerror after the
       first LinkError, and the link cycled through Reset five times.
     - rdi_lp_linkerror is held while any protocol layer holds its request (4.3).
     - s_linkerror_priority
   * - F2-14
     - minor
     - Format 2 at 256 bytes with both stacks throttled and CRC errors. After a PDS the restart
       beat held a throttle NOP in lane 0 and the first replayed flit in lane 1, and the
       specification did not say whether a flit may stand between the implicit PDS and the
       replay it starts.
     - The NOP is allowed there, because the throttle needs the gap and the receiver realigns on
       the NOP (8.2). The design was right and the reference model now follows the rule.
     - f2_mux_half_replay_dual, f2_mux_half_replay_w64_dual

6. Faults found in release verification
=======================================

The stress runs, the seed sweep of the Format 2 random task, the replay proof and the goodput
measurement raised the cases listed below. Four were fixed at their cause. RV-3 was fixed in the
closure of the release (section 7, RC-2 and RC-3), after a first fix broke another rule, and RV-6
is a property of the retry rules.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - RV-1
     - serious
     - L1 requested while side B's last flit reaches side A corrupted. A schedules a Nak that no
       later flit clears, because B sends no more payload, and repeats it in NOP flits. In
       Format 2 these NOPs come too close for A's stream to pause, and the first L1 request
       waited for a paused stream, so the link stayed Active and both sides sent Nak NOPs for
       good (rs_l1_nak_phase_f2_w128_s1 and 20 sweep seeds).
     - The L1 or L2 request is also made while the receiver owes nothing but a scheduled Nak
       (10.2, 12.2). The progress rule of 12.6.1 bounds the wait for a purge on a clean channel,
       and the retry checker asserts it in every top-level test.
     - pg_l1_nak_f2_w64_s1, pg_l1_nak_f2_w128_s1, pg_l1_nak_f2_w128_dual, pg_l1_nak_f2_w256_s1,
       pg_l1_nak_f6_*, rs_l1_nak_phase_f2_w128_s1, rs_f2_l1_nak_1 to _3, a_progress_bound
   * - RV-2
     - serious
     - A Format 2 receiver that lost the first flit after a pause hunts at beat starts that lie
       inside the sender's flits. A window there passes CRC about once in 65,536 beats, and the
       receiver then locked off the grid, applied the window's Ack or Nak (a purge in range loses
       flits that the partner has not received) and could deliver the window. In
       rs_f2_crc_w128_s2 the wire monitor took the flits framed after such a lock for transmit
       faults.
     - A realignment header must meet B0[4] = 0, B1[7:6] = 00b and a command other than 00b, and
       with retry off command 01b and a zero sequence field apart from B1[0] (8.2). The
       1.4 x 10^-6 per hunted beat that this left with retry on is closed by RC-1 of section 7.
       The wire monitor checks the transmit CRC at the sender and the receive CRC on the sender's
       grid.
     - realign_refused_w128_dual, realign_refused_cmd_dual, txcrc_false_lock_dual,
       txcrc_false_lock_w128_dual, rxunpack_f2_*_hdr_*, rs_f2_crc_w128_s2
   * - RV-3
     - minor
     - Format 2 replay at 128 bytes after sparse traffic whose stream the arbiter closes with a
       PDS in every idle credit cycle. The packer's credit counted residue entries but not the
       fill owed after each closing entry, and the first replayed block reached the RDI output
       register 17 lclk after the Ack/Nak register against the bound of 16 (replay proof).
     - A credit that counted the owed fill while the residue held at least 2S entries met the
       bound, but left the RDI idle inside a stream in a random run, and was withdrawn. The fix
       that stands is RC-2 with RC-3 of section 7.
     - replay proof tasks f128 and tf128, txpack_nak_sparse_w128,
       rs_f2_replay_bound_2_w128_m2_d111_s1, rs_f2_gap_1_w128_m1_d192_s1
   * - RV-4
     - serious
     - Stack LinkReset with retry off while flits of the stack are still on the main band and the
       sideband is faster. Both LSMs re-entered Active before the last old flit arrived, and the
       receiver delivered it into the new session (rs_f2_stale_1 to _3 and 36 sweep seeds).
     - Each side keeps a session bit per stack, toggled on the first Active entry after LinkReset
       or Disabled. With retry off it is sent in B1[0] of payload flits, and the receiver drops a
       payload flit whose bit differs from its own (6.1, 12.8, 13.3).
     - ss_noretry_f2_w64_dual, ss_noretry_f2_w256_dual, ss_noretry_f6_w64_dual,
       ss_noretry_f6_w256_dual and their _p lines, rs_f2_stale_1 to _3
   * - RV-5
     - minor
     - The partner model took an FDI transfer in the cycle its stack's queue was flushed, and
       spaced its handshake NOPs from the wrong lclk. Both were testbench faults shown by the
       sweep.
     - The partner model drops that transfer and spaces the NOPs from the lclk in which the RDI
       took the last one.
     - tb_partner_f2_* lines, rf2_*_p lines
   * - RV-6
     - minor
     - Format 2 at 256 bytes with one flit in 1,000 corrupted and a 100-lclk round trip. A replayed
       flit that the receiver has passed by more than 127 numbers is taken as out of order, and its
       Nak starts a further replay of flits already delivered. f2_goodput_dual counts about 2.4
       replays per corrupted flit.
     - None in this release. The duplicate window of 127 numbers is the rule of 12.3, and nothing
       is lost or delivered twice. The effect is listed in doc/known_issues.rst, section 4, and the
       goodput that go-back-N allows is calculated in the architecture, section 7.
     - f2_goodput_dual (known failure, goodput below 85%)

7. Faults found in the release closure
======================================

The closure of release 1.0 fixed the open items of section 6 at their cause and raised the cases
listed below. Each is fixed.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - RC-1
     - serious
     - A Format 2 receiver that lost the first flit after a pause tests beats whose first data
       lane lies inside a flit. A window there that meets the header rule and passes CRC, about
       1.4 x 10^-6 per tested beat with retry on, was taken at once. Its Ack or Nak was applied,
       and a false Ack in range purges flits that the partner never received (RV-2).
     - A candidate is confirmed only by the flit position that follows it on its grid, and
       neither flit's Ack or Nak is applied nor payload delivered before then. A candidate whose
       follower fails is passed by (8.2). About 2.0 x 10^-12 per tested beat remains.
     - txcrc_false_lock_dual, txcrc_false_lock_w128_dual, realign2_pair_dual,
       realign2_pair_w128_dual, realign2_time_*, rxunpack_*_follow* unit tests,
       the unpacker checker
   * - RC-2
     - minor
     - RV-3: a Format 2 replay at 128 bytes after sparse traffic started 17 lclk after the Ack/Nak
       register against the bound of 16, behind the fill of several PDS closing entries.
     - The packer counts the fill owed by closed streams, less that of one closing entry, against
       its credit. The arbiter closes a dry stream with a PDS that needs no credit and holds back
       its idle PDS while a replay is pending, so the restart closes the stream (12.9).
     - replay proof tasks f64, tf64, f128, tf128 and f256, txpack_nak_sparse_w128,
       rs_f2_replay_bound_2_w128_m2_d111_s1, rs_f2_gap_1_w128_m1_d192_s1
   * - RC-3
     - minor
     - The first form of the RC-2 fix cut the Format 2 credit below a beat while owed fill held it
       back. Two streams closed back to back, the arbiter opened a new one with a short beat, and
       the RDI idled one lclk inside the stream (rf2_020_w256_m1_d32_s2 on the named streams).
     - While owed fill holds the credit back, the packer gives credit in whole beats, so a
       stream is either fed whole beats or closed by the arbiter's dry close (architecture,
       section 4.3).
     - rf2_020_w256_m1_d32_s2, a_f2_no_idle_in_stream of the packer checker in every test
   * - RC-4
     - minor
     - The exchange, LinkMgmt and ParityFeature timers expired after exactly 8*LCLK_KHZ lclk,
       the -0% edge of the 8 ms (-0%/+50%) timeout, so a slightly fast clock or an early compare
       expires under 8 ms.
     - Each timer counts 10*LCLK_KHZ lclk, the middle of the window, with the stall messages still
       every 4 ms (10.3, 10.4, 11.1).
     - lk_pex_edge_*, lk_lsm_edge_* and lk_parity_timer_* at LCLK_KHZ 40, 50 and 64,
       the exchange and LSM checkers
   * - RC-5
     - minor
     - The end check of the Format 2 random task wanted a Nak for every flit that arrived with a
       bad CRC. A Nak scheduled for a corrupted NOP is cleared by the next accepted payload flit
       (12.2), so two sweep seeds failed on a correct design.
     - Each Ack or Nak header that the RTL sends is checked against the reference receiver's Nak
       state at that time, and a Nak that stays due is required.
     - rs_f2_nak_check_1_w256_m4_d32_s1, rs_f2_nak_check_2_w128_m4_d192_s1, rf2_* lines
   * - RC-6
     - minor
     - A seed line drew another run after any testbench change, because every source drew from
       the simulator's shared random streams, so a recorded failing seed did not repeat.
     - Every random source draws from its own stream, seeded from the line's seed and the
       source's name (``dv/model/bkd_rand_pkg.sv``).
     - every ``rnd_``, ``rf2_`` and ``rs_`` line, and the repeat check of the test plan, section 3.10
   * - RC-7
     - minor
     - With the realignment rule of RC-1, the L1 runs behind a Nak corrupted the flit that follows
       the first flit after a PDS. That flit is now the follower, so both are passed by with no
       Nak, and the runs no longer reached the case of RV-1.
     - The runs corrupt the third flit position after the PDS.
     - pg_l1_nak_f2_w64_s1, pg_l1_nak_f2_w128_s1, pg_l1_nak_f2_w128_dual, pg_l1_nak_f2_w256_s1
   * - RC-8
     - minor
     - The arbiter checker's binding left the packer level (txp_level) unconnected. The
       four-state simulator read it as z, so the dry-stream term of a_lane_pds_due and
       a_lane_pds_held never held and the two assertions checked less than they state. Verilator,
       which reads it as 0, failed 18 Format 2 lines of the coverage run on it.
     - The binding connects txp_level. The Format 2 lines pass with the term in force.
     - f2_crc_errors_dual, realign2_time_dual, rf2_020_w256_m1_d32_s2 and the other Format 2
       lines, in the simulator and in make coverage
   * - RC-9
     - minor
     - The forged-window task wrote a lane flag at a constant index past the beat of a 64-byte
       build, which Verilator could not compile, so three coverage builds failed.
     - The index is a variable and the write is made only inside the beat.
     - make coverage, builds w64, w64_m2 and timers

8. The 512-byte build
=====================

The plan for the 512-byte build (architecture specification, section 4.10) was reviewed by one
reader who had no part in it, against the requirements and the whole plan. The findings are listed
below with their fixes, which the interface specification and the architecture specification now
state.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-16
     - serious
     - The plan let the arbiter's lane walk, the sequence check, the replay read pointer, the
       packer head select and the parity slot classes be split across a stage. With stack A
       throttled and saturated and stack B sending one flit, a split arbiter puts A in slot 1 of
       beat t from its second stage and A in slot 0 of beat t+1 from its first stage, which still
       sees B as the last stack. The link carries A then A.
     - State carried into the next beat is updated in one cycle. Lane and slot decisions are
       computed for every value of the small carried state and selected by its registered value,
       and the expected number and read pointer move by prefix counts. Extra stages go only on
       feed-forward logic: the packer's data rotation (p0) and the unpacker's shifter and CRC
       check (u4, u5) (14).
     - throttle proof tasks w512_flit and w512_f2, mux_half_sparse_f3_wide,
       mux_half_sparse_f6_w512_m4_d32_dual, tb_latency_f6_wide, ``make synth-wide``
   * - DR-17
     - moderate
     - The replay timer at S = 8, where a flit time is half an lclk. A beat with one flit and an
       empty slot would count once, which doubles the replay bound in lclk. In Format 2 with retry
       the count reaches 375 at about 94 lclk of a 100-lclk round trip, before the first Ack.
     - Each 256-byte slot of a beat counts once, as a flit sent or as an idle flit time, and
       RETRY_CTRL.FLIT_TIME counts half-lclk, with its reset value 512/RDI_BYTES at every width.
       The Format 2 early expiry follows from the rule of the reference and is reported with the
       window limit (12.5, 16.5).
     - replay proof tasks p512 and t512, tb_timer_one_wide, tb_timer_none_wide,
       retx_timeout_w512_*, retx_timeout_ft2_w512_d128, retx_timeout_ft3_w512_d33,
       lk_reg_reset_wide
   * - DR-18
     - moderate
     - No depth covered the round trip at two flits per lclk. Depth 32 at 512 bytes allows about
       53% of the link at a 30-lclk round trip, and the 99% figure named no depth.
     - The 512-byte builds take depth 192, the round trip that each depth covers at each width is
       stated (2), the 99% figure is measured at depth 192, and goodput is reported against the
       smallest of twice the round trip, RETRY_DEPTH and 254.
     - c_parity_eff_f3_wide to c_parity_eff_f6_wide, f2_efficiency_noretry_wide,
       f2_efficiency_window_wide, tb_goodput_f3_wide, tb_goodput_f6_wide
   * - DR-19
     - moderate
     - A replay at 512 bytes may start at an odd flit, whose two halves lie in different rows. A
       one-line fault that reads the second flit from the wrong row returns an old flit under a new
       number with a fresh CRC, which only an end-to-end data check sees, and the stream proof
       does not run at this width.
     - bkd_retx has its own proof at S = 8 and depth 4, with tag-sized blocks, that every
       replayed flit equals the flit written with that number for any start and grant pattern.
     - formal/retx, mux_half_replay_split_f3_wide, mux_half_replay_split_f6_w512_d32_dual,
       retx_nak_w512_*, retx_random_w512_*
   * - DR-20
     - minor
     - An odd RETRY_DEPTH such as 33 gives 16.5 rows per bank at S = 8, and a flit pair across the
       wrap needs two rows of the same banks in one clock.
     - Each bank has ceil(RETRY_DEPTH/2) rows, the flit index wraps at an even count, and
       occupancy stays capped at RETRY_DEPTH (architecture, section 4.10).
     - retx_*_w512_d33 unit tests, corner_seq_wrap_w512_d33_single,
       corner_seq_wrap_nak_w512_d33_dual
   * - DR-21
     - minor
     - The 8 ms timers counted exactly 8.000 ms, the -0% limit, so a fast clock or an off-by-one
       compare brings them under 8 ms, at 360 MHz as well.
     - The timers count 10 ms nominal from LCLK_KHZ, the middle of the 8 to 12 ms window (RC-4),
       5,000,000 lclk at 500 MHz.
     - lk_pex_edge_*, lk_lsm_edge_*, corner_pex_edge_at_w512_m4_d32_single,
       corner_pex_edge_after_w512_m4_d32_single, corner_pex_edge_at_wide_khz50,
       corner_lsm_edge_at_w512_m4_d32_dual

The faults below were found while the 512-byte build was built and tested. The first lies in the
release builds as well.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - WB-1
     - serious
     - At 64 and 128 bytes a flush of a stack's transmit queue behind a flit that the arbiter had
       started did not skip the whole flits committed behind it, so stale blocks were sent after
       the started flit and newer writes could overwrite its remaining blocks. The queue checker's
       head assertion fired as well.
     - The flush skips the committed flits behind a started flit and keeps the started flit whole.
       The logic exists only below 256 bytes.
     - fdiq_flush_f6_w64 and the other fdiq_* lines, the FDI checker
   * - WB-2
     - minor
     - The transmit parity shift flag compared the lane count in three bits, so it was always 0 at
       S = 8 and the packer did not hold the stream while parity moved the flit grid.
     - The compare takes the width of S.
     - rxunpack_par_* unit tests, c_parity_w512_m4_n1, c_parity_w512_m4_n4
   * - WB-3
     - minor
     - At 512 bytes a slot beat with one flit left slot 1 empty, so the packer fell off the beat
       grid and the stream paused inside a flit, and FDI to RDI took 8 lclk.
     - The arbiter fills a slot beat to its credit with NOP slots.
     - tb_latency_f6_wide, c_parity_eff_f3_wide, c_parity_eff_f6_wide

9. Faults found at the ports of the release
===========================================

The faults below were found by driving the ports of the dual, wide_single and quad builds with
inputs that the interface specification allows, apart from PR-17, which the unpacker's unit
testbench found at the unit's ports. Each is fixed at its cause at every width and stack count,
and each test named below fails on the RTL before the fix.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - PR-1
     - serious
     - The RDI leaves Active while the LinkMgmt Active handshake runs, as it does in the parity
       Retrain of the first bring-up with a slow sideband. The handshake flags survive the
       Retrain, a Rsp that arrives in Retrain is used, and an LSM enters Active after the RDI
       returns with no message exchanged, while the partner sends its Req again. Queued LM
       messages also went out with the RDI in LinkReset or Reset.
     - While the registered RDI status is out of Active the handshake flags are cleared, a kept
       Req is dropped, and LinkMgmt messages not yet on the pins are dropped, except PMNAK. A Rsp
       counts only with the RDI Active and the LSM's own Req of that Active period sent (10.3).
     - rl_handshake_cut_dual, _single, _wide_single, rl_linkreset_stall_dual, _single,
       _wide_single, the LSM checker's a_sb_active
   * - PR-2
     - moderate
     - A partner's LM Req Active reaches an Active LSM. Section 9.3 expects it there, but the LSM
       sent no answer, so the partner's 8 ms timer would end in LSM_TIMEOUT.
     - An Active LSM whose protocol layer requests Active answers with LM Rsp Active (10.3).
     - rl_req_in_active_s0_dual, _s1_dual, _single, _wide_single
   * - PR-3
     - serious
     - The PHY changes rdi_pl_state_sts right after the last beats on its channel. Beats taken in
       the last Active cycles were discarded in the unpacker and the sequence check, so with
       retry off flits were lost with no error, and with retry on they were not acknowledged.
     - Only the framing state is dropped when the RDI leaves Active. Beats taken while the
       registered status was Active drain through every receive stage, and the start resync
       that clears KNOWN follows them (4.4, 10.2).
     - rp_retrain_beats_dual, _wide, rp_retrain_beats_noretry_dual, _w64_dual, _single, _wide,
       rxunpack_drain_* unit tests, stream proof cover cp_drained
   * - PR-4
     - serious
     - Bit errors clear the header of a flit. The unpacker dropped it as an all-zero flit before
       its CRC was used, so with retry off the flit was lost with no error, and with retry on no
       CE CRC or Nak followed. In Format 2 the zero header started a realignment that could lock
       on a later flit.
     - A flit is all-zero only when its CRC passes. In Format 2 the grid ends only at a position
       whose 68 bytes are all zero, and any other zero header is a lane that the CRC check marks
       bad (8.2).
     - rp_zero_header_*, rp_f2_zero_header_*, rxunpack_zero_bad_* unit tests, the unpacker
       checker's a_group_framed and a_f2_zero_header
   * - PR-5
     - moderate
     - A protocol layer holds fdi_lp_state_req at Retrain with its LSM Active. The adapter never
       requested Retrain.
     - The request of an enabled stack whose LSM is Active or Active.PMNAK requests Retrain
       (10.2).
     - rl_fdi_retrain_s0_dual, _s1_dual, _both_dual, _single, _wide_single
   * - PR-6
     - serious
     - The replay timer reaches 375 just after the RDI leaves Active. The count was kept across
       the Retrain and the trigger was not masked in the cycle the datapath starts, so a replay
       started before the sequence-number handshake, with payload ahead of the marked NOPs.
     - The timer is cleared while the transmit side is stopped and its trigger is masked in the
       start cycle (12.5).
     - rp_timer_retrain_dual, _single, _wide, retx_timer_stop_* unit tests, the retry checker's
       a_timer_stopped and a_start_no_replay
   * - PR-7
     - moderate
     - A stall request under rdi_pl_trdy backpressure at 64 to 256 bytes with a saturated source.
       The packer took its hold only with an empty residue and kept giving credit, so it passed
       several pause points, and after a spell of backpressure its residue held more beats than
       the bound allows.
     - The hold is taken at the first flit boundary on a beat boundary, credit stops in the
       request cycle where the stream can pause, and credit below 512 bytes is given only while
       at most one beat stays in the residue (4.5).
     - rp_stall_trdy_dual, _f6_dual, _single, _wide, rp_stall_measure_*,
       txpack_*_stall_bound_* unit tests, the packer checker's a_stall_stops_credit and
       a_credit_one_beat
   * - PR-8
     - moderate
     - 512 bytes with parity N = 1 and a stall request shortly before a parity slot. The held
       stream drained past the slot, which moved the grid, and the stream paused with part of a
       flit sent.
     - The hold is refused from the residue and the credit on their way (68 data blocks at
       512 bytes, DEPTH below) before every point where a parity window can end (8.1).
     - front_f6_pack_par_w512_dual, the packer checker's a_wide_no_idle_in_flit
   * - PR-9
     - minor
     - wide_single, Format 2 with parity and a saturated source. The 16-block transmit queue,
       whose registered ready asks for a whole beat of room, refused every other transfer after
       each parity slot, and the arbiter padded beats with fill NOPs. The payload share fell to
       92.9%.
     - The transmit queue holds 24 blocks at 512 bytes.
     - f2_efficiency_noretry_w512_single
   * - PR-10
     - minor
     - Format 1 with a partner that advertises S0_HALF. STATUS.THROTTLE showed the throttle,
       which Format 1 cannot apply, and the throttle property fired.
     - The throttle resolves to 0 in Format 1 (11.2).
     - rl_f1_half_dual, _single, _wide_single
   * - PR-11
     - minor
     - Three checkers fired on legal input: a_done_needs_exchange on an AdvCap received in
       Retrain, a_replay_count after software lowered REPLAY_LIMIT, and a_lsm_expiry_count in
       Verilator, whose $past in a generate loop read another instance.
     - The properties state the rules of sections 11.1 and 12.6, and the expiry count reads its
       previous cycle from a register of its own instance.
     - rl_advcap_retrain_*, rp_limit_lowered_dual, _w64_dual, _single, _wide,
       lk_lsm_edge_after, lk_lsm_edge_after_masked
   * - PR-12
     - moderate
     - The dual build missed 360 MHz by 168.9 ps in synthesis on the paths from the Ack register
       of the sequence check into the arbiter's lane fields, and no run timed recovery and
       removal on the release net from the reset synchronizer.
     - The arbiter's fields load in every cycle outside a multi-beat flit, so the send decision
       leaves their enables. The asynchronous pins are cut only before placement, and the
       buffered release net is timed on a placed model (doc/synthesis.rst, section 5).
     - ``make synth``, ``make reset-tree``
   * - PR-13
     - serious
     - wide_single, retry off, the PHY moving the partner's side 19 lclk after the adapter's and
       a sideband 40 lclk slow toward the adapter. The partner's LM Req and Rsp Active of an Active
       period cut short by a Retrain arrived after the adapter's RDI was Active again. They closed
       the new handshake and counted as evidence that the partner's receiver ran, so the adapter
       sent beats that the partner's RDI, still in Retrain, dropped. In the dual build such old
       Rsps closed the new handshakes and the fresh Rsps set CE SB_UNEXP, and a Req that replaced
       an abandoned kept one set it too.
     - LM Req and Rsp Active carry the Active entry count, and a Req or Rsp Active of an earlier
       period is dropped without an error and is no evidence (9.2, 9.3, 11.3). The PHY returns
       neither side to Active before both have left it (10.2).
     - lm_stale_rsp_*, lm_stale_close_* and lm_kept_req_* without the partner model, the LSM
       checker's count properties, and the sideband model's run without the count
       (doc/models.rst)
   * - PR-14
     - serious
     - Parity with N below S, dual and wide_single. A stream that went idle between the point
       where the packer refuses the stall hold ahead of a window end (1000 data blocks at 256
       bytes, 956 at 512) and the point where it asks for fill (1008, 992) neither paused nor
       moved, so a stall request was never acknowledged and the RDI could not leave Active.
     - The packer asks for fill from the point where it refuses the hold (4.5, 8.1).
     - ps_idle_dual, _noretry_dual, _f4_noretry_dual, _f5_dual, _f6_noretry_dual, _n2_m2_dual,
       _f3_noretry_wide, _n4_m4_w512_dual, ps_l1_f5_wide_single, _noretry_wide_single, the
       txpack_*stall_window_par_w256_* and _w512_* unit tests, the packer checker's
       a_stall_refusal_fills and a_stall_ends
   * - PR-15
     - minor
     - Beats taken in the last lclk before an RDI exit carried Naks in CRC-good headers. They
       passed the receive side after dp_run fell, and CNT_NAK_RX did not count them.
     - The Nak count is no longer gated by dp_run. The fields of such beats are still not applied
       to the transmitter (12.3).
     - nd_*, retx_nak_drain_* and retx_f2_nak_drain_* unit tests
   * - PR-16
     - minor
     - Format 2 at every width. Beats with PDS flits were still in the receive stages when the
       RDI went from LinkReset to Reset. The format clear dropped their groups but not their PDS
       flags, which reached the sequence check with no valid lane, and two properties of the
       unpacker checker fired. No data was affected.
     - The PDS flags of a dropped group are masked with its valid (4.4, 10.2).
     - pds_reset_* (ten lines, 64 to 512 bytes, retry on and off), rxunpack_clear_f2_* unit
       tests, the unpacker checker's a_cleared_quiet
   * - PR-17
     - moderate
     - The format is set again within three lclk of its clear, five at 512 bytes, which the
       exchange allows when the RDI stays in Reset for one lclk. A group still in the unpacker's
       stages at the clear left them under the new format as a group without a beat, and a
       realignment error of the old run could reach the UE log.
     - The unpacker's outputs stay masked for three lclk after the clear ends, five at 512 bytes.
       The first beat of a run that starts in the cycle the format is set reaches u3 later.
     - rxunpack_clear1_* unit tests (one-lclk clear, run started as the format returns), which
       fail without the mask and with a mask two lclk longer, the unpacker checker's
       a_group_needs_beat
   * - PR-18
     - serious
     - A protocol layer asks for LinkReset or Disabled while its LSM is in Retrain, L1, L2 or
       Reset, before or after the LSM's own LM Req Active has gone out. The LSM sent no Req but
       Active there and did not answer the partner's Req Active either, whose Rsp stalls then held
       off the partner's 8 ms timer, so the stack stayed in Retrain with the RDI Active.
     - The request takes the place of the Active request once the RDI is Active, also after the
       own Req Active is out, whose late Rsp Active is dropped without an error and completes no
       handshake. The adapter leaves L1 or L2 for it, and a NOP request counts as Active only for
       the return from Retrain, L1 and L2 (10.2, 10.3).
     - lm_down_* (nine lines: Retrain before and after the own Req Active, L1, Reset, with RTL and
       model partners), the LSM checker's a_down_no_active, the sideband model's run without the
       rule (doc/models.rst, S3)
   * - PR-19
     - serious
     - The partner's LM Req Active and then its LM Req LinkReset or Disabled arrive while the LSM
       answers the first. The down Req took the place of the kept Req in the LSM's one Req
       register and the take of the Rsp Active then cleared it, or it came after a Rsp Active of
       the same Active period and was never answered. Both 8 ms timers ended in LinkError.
     - A Rsp Active clears the kept Req only while that is still the Req Active it answered, a
       down Req is answered also after a Rsp Active, and a kept down Req is answered before the
       LSM may enter Active, whose state change would drop it (9.3, 10.3, 17).
     - lc_inject_* (down Req 0 to 3 lclk after the Req Active and after the Rsp's take),
       lc_partner_*, the sideband model's run without the rule
   * - PR-20
     - minor
     - One stack, with the mends of PR-18 and PR-19. The partner answers a LinkReset Req in
       Retrain after sending its own Req Active, restarts from Reset and sends a second Req Active
       of the same count, and the RDIs leave Active before the first copy arrives. Both copies
       were kept out of Active, and the second set CE SB_UNEXP as a duplicate.
     - A Req Active that arrives while the registered RDI status is not Active replaces a kept
       one whatever its count, and one that arrives in the cycle in which the kept one is dropped
       takes its place (9.3).
     - lm_restart_*_single and lm_restart_*_wide_single (both copies out of Active). The two
       lm_restart lines with two stacks, where the first copy is dropped in Retrain, pass with
       and without this fix and fail only without that of PR-18
   * - PR-21
     - serious
     - With the mend of PR-18, a LinkReset or Disabled Req reaches a partner LSM already in that
       state: sent from Reset after the stack came back from LinkReset while the partner's layer
       still held it, or sent again after a Retrain had stopped the partner's Rsp from counting.
       The partner answered only from another state, so the Req timed out in LSM_TIMEOUT and the
       link went to LinkError.
     - The responder answers also in the state and stays in it, and that Rsp clears the kept Req
       (9.3, 10.3).
     - lm_again_reset_*, lm_again_retrain_*
   * - PR-22
     - moderate
     - With the mend of PR-18, a protocol layer asks for LinkReset in Retrain and turns back to
       Active while its Req is out. The LSM answered the kept Req Active behind its own Req, and
       the partner, restarting from Reset after the LinkReset handshake, took that early Rsp as
       the answer to its new Req and flagged the real one (CE SB_UNEXP).
     - An LSM whose LinkReset or Disabled Req is queued or sent does not answer LM Req Active
       (10.3, 17).
     - lm_again_turn_*
   * - PR-23
     - moderate
     - With the mend of PR-18, a Retrain cuts a LinkReset or Disabled handshake after the Req is
       on the pins, with a slow sideband, so the partner keeps the first copy and answers both.
       The second Rsp reached the requester back in Reset, and the partner's second Req Active of
       the same count was a duplicate, both setting CE SB_UNEXP.
     - A Rsp of a state whose Req the LSM has sent since it was last Active or the RDI left Reset
       is dropped without an error, and an LM Req Active replaces a kept one whatever its count
       (9.3, 10.3). This takes the place of the same-count rule of PR-20.
     - lm_again_cut_*, lm_restart_*
   * - PR-24
     - minor
     - Crossing LinkReset or Disabled Reqs, and the responder's protocol layer asks for Active at
       once. The crossing Rsp reached the responder in Reset, with its new Req Active loaded, and
       set CE SB_UNEXP. This was reachable from Active before PR-18 and from Retrain and Reset
       after it.
     - The rule of PR-23 drops it without an error (9.3, 17).
     - lm_again_cross_*
   * - PR-25
     - serious
     - Two LSMs in a unit harness. A responder's Rsp LinkReset or Disabled was taken in the lclk
       before the registered RDI status left Active. The LSM went to Retrain from Active or
       Active.PMNAK, and stayed where it was in Reset, Retrain, L1 and L2, while the partner
       entered the state on that Rsp and then held the link there.
     - The responder enters the state once its Rsp is on rdi_lp_sb_valid, also when the RDI
       leaves Active before the entry. Only RDI LinkError, Reset, LinkReset and Disabled take
       priority (10.3, 17).
     - lm_edge_exit_* (the RDI leaves Active 0 to 3 lclk after the take, and a Rsp held on the
       pins), the LSM checker's a_rsp_down_enter
   * - PR-26
     - serious
     - Two LSMs in a unit harness. The Rsp LinkReset or Disabled of a responder waited in the send
       register while the LSM moved from Active.PMNAK to Active on its protocol layer's request,
       or from Active to Active.PMNAK on a crossing PMNAK. The state change made the Rsp stale,
       so it went out and the partner entered the state, but the LSM did not.
     - A pending Rsp LinkReset or Disabled stays valid across every state change but the move
       from LinkReset or Disabled to Reset, and one taken in the cycle of a change still moves
       the LSM (10.3).
     - the LSM checker's a_rsp_down_enter. No line of dv/tests.list reaches the case yet
   * - PR-27
     - serious
     - Two LSMs in a unit harness with PM requests. An LM Req Active reached an LSM still in
       Active.PMNAK one lclk after the Rsp to its own LinkReset Req. It set CE SB_UNEXP and was
       lost, so the partner, which had restarted from Reset, would end in LSM_TIMEOUT.
     - LM Req Active is expected in Active.PMNAK. Such a Req is kept into the state and Reset and
       answered from there, as one that reaches an Active LSM in that lclk already was (9.3,
       10.3, 17).
     - lm_edge_kept_* (the Req Active 1 to 4 lclk after the Rsp, from Active and Active.PMNAK),
       the LSM checker's a_unexp_cause and a_stall_period
   * - PR-28
     - minor
     - Two LSMs in a unit harness with PM requests. A Rsp PMNAK to a PM Req that a LinkReset had
       overtaken reached the LSM back in Reset, after it had answered the LinkReset Req and
       loaded a new Req Active, and set CE SB_UNEXP.
     - A PM Rsp is dropped without an error in Reset, as in Retrain, LinkReset and Disabled (9.3,
       17).
     - lm_edge_pmnak_*, lm_again_pm_cross_*, the LSM checker's a_unexp_cause
   * - PR-29
     - moderate
     - One-stack 512-byte build, Format 2. The PHY raised a stall request in the lclk in which
       the transmitter started on the partner's RxRun. The Format 2 packer had acknowledged the
       stall while stopped, and then dropped rdi_lp_stallack for one lclk, because once the stream
       ran it acknowledged only with its pause register set, one lclk after the start.
     - The acknowledge holds until rdi_pl_stallreq falls. No credit is given from the acknowledge
       on, so no beat can follow it (4.5).
     - lc_inject_gap0_f2_wide_single, txpack_stall_start_* and txpack_f6_stall_start_* unit
       tests (request 3 lclk before to 1 lclk after the start), the packer checker's
       a_stallack_holds and a_stallack_stopped
   * - PR-30
     - moderate
     - The sideband model. An LSM keeps a partner's Req Active behind its own LinkReset Req and,
       by the rule of PR-27, keeps it into the state and answers it from Reset. The partner had
       abandoned that Req when it answered the LinkReset Req, so a second Rsp Active of one count
       reached it later and set CE SB_UNEXP.
     - Only a Req Active that arrives after the Rsp to the LSM's own LinkReset or Disabled Req is
       kept into the state. One kept from before that Rsp is dropped at the entry, which the LSM
       already did (10.3, 17).
     - lm_again_drop_*, the sideband model's run sideband_no_drop_kept (doc/models.rst, S7)
