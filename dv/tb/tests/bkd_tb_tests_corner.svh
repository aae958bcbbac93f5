// ============================================================================
// bkd_tb_tests_corner.svh : Requirement corner cases across the parameter range
// ============================================================================
// verilog_syntax: parse-as-module-body

// ============================================================================
// Set-up
// ============================================================================
// +F2 runs the test in Format 2, otherwise in the format of the harness
bit corner_f2 = 1'b0;

task automatic corner_start();
  corner_f2 = $test$plusargs("F2");
  if (corner_f2) f2_start(1'b1);
  else wait_link_up(20000, "bring-up");
endtask

task automatic corner_limit(int waited, int limit, string what);
  if (waited >= limit) finish_test(1'b0, $sformatf("%s: not seen within %0d lclk", what, limit));
endtask

// Flits of side x still to go in the replay on its wire, 0 outside a replay
function automatic int corner_replay_left(int x);
  if (!tx_check[x].have_prev) return 0;
  return seq_behind(tx_check[x].prev_seq, tx_check[x].newest_seq);
endfunction

// ============================================================================
// Replay watch of side A
// ============================================================================
// Taken at each falling edge, after the monitors have handled the edge.
// A restart is a replay that begins while the previous one still had flits
// to go in the same Active period. The Nak number is B's last good number
// when its reference receiver finds a loss of flits from A, as a CRC-bad flit
// or as a gap in the numbers. A flip in the first flit after a PDS gives no
// CRC error, because B is still realigning there, so only the gap shows it.
bit           corner_replay_watch = 1'b0;
int           corner_last_replays = 0;
int           corner_last_left = 0;
int           corner_last_losses = 0;
bit     [7:0] corner_nak_number = 8'd0;
int           corner_nak_losses = 0;
int           corner_restarts = 0;
bit     [7:0] corner_restart_seq         [$];
int           corner_restart_left        [$];
bit     [7:0] corner_restart_nak         [$];
longint       corner_restart_cycle       [$];

function automatic int corner_losses();
  return g_link[0].u_monitor.rx_crc_bad + g_link[0].u_monitor.rx_gaps;
endfunction

always @(negedge clk) begin
  if (corner_replay_watch) begin
    if (corner_losses() != corner_last_losses) begin
      corner_nak_number = rx_model[1].good_seq;
      corner_nak_losses++;
    end
    if (tx_check[0].replays != corner_last_replays && corner_last_left > 0) begin
      corner_restarts++;
      corner_restart_seq.push_back(tx_check[0].replay_start_seq);
      corner_restart_left.push_back(corner_last_left);
      corner_restart_nak.push_back(corner_nak_number);
      corner_restart_cycle.push_back(cycle);
    end
  end
  corner_last_losses  = corner_losses();
  corner_last_replays = tx_check[0].replays;
  corner_last_left    = (rdi_pl_state_sts[0] == BKD_ST_ACTIVE) ? corner_replay_left(0) : 0;
end

// ============================================================================
// Nak during a replay, then retrain and realignment
// ============================================================================
// A loses one flit and replays. While the replay runs, rdi_pl_trdy of A is
// high in a quarter of the lclk only, so the replay outlasts the round trip
// and the Nak for a second loss, a replayed flit, arrives inside it. The
// replay must restart from that Nak's n+1 (interface specification, section
// 17). A PHY retrain is then requested while the restarted replay runs, and
// the RDI of A must leave Active with replayed flits still to go. After the
// retrain the rest is replayed, in Format 2 behind B's realignment.
task automatic test_corner_nak_replay_retrain();
  int          replays_before;
  int          replayed_before;
  int          restarts_before;
  int          realigns_before;
  int          replays_at_exit;
  int          hs_at_exit;
  int          left_at_exit;
  int          waited;
  int          tolerance;
  int          distance;
  int          replay_trdy;
  logic [31:0] value;
  replay_trdy = 25;
  void'($value$plusargs("REPLAY_TRDY=%d", replay_trdy));
  corner_start();
  tolerance = corner_f2 ? S : 1;
  set_sinks(100);
  start_sources(3, flits, 100);
  wait_until_sent(0, 0, flits / 4, 80000, "traffic");
  corner_replay_watch             = 1'b1;

  // First loss
  replays_before                  = tx_check[0].replays;
  g_link[0].u_channel.force_flits = 1;
  for (waited = 0; tx_check[0].replays == replays_before && waited < 20000; waited++)
    @(posedge clk);
  corner_limit(waited, 20000, "first replay");
  $display("  [%0d] first replay, %0d flits to go", cycle, corner_replay_left(0));

  // Slow replay, and a second loss inside it
  g_link[0].u_channel.trdy_percent = replay_trdy;
  replayed_before                  = tx_check[0].replayed_flits;
  for (waited = 0; tx_check[0].replayed_flits < replayed_before + 2 && waited < 20000; waited++)
    @(posedge clk);
  corner_limit(waited, 20000, "replayed flits");
  restarts_before                 = corner_restarts;
  g_link[0].u_channel.force_flits = 1;
  for (waited = 0; corner_restarts == restarts_before && waited < 40000; waited++) begin
    if (corner_replay_left(0) == 0)
      finish_test(1'b0, "window missed: the replay ended before the Nak of the second loss");
    @(posedge clk);
  end
  corner_limit(waited, 40000, "replay restart inside the replay");
  distance = seq_behind(seq_next(corner_restart_nak[$]), corner_restart_seq[$]);
  $display("  [%0d] replay restarted at %0d, %0d flits of the previous one to go, Nak of %0d",
           corner_restart_cycle[$], corner_restart_seq[$], corner_restart_left[$],
           corner_restart_nak[$]);
  if (corner_nak_losses < 2)
    finish_test(1'b0, $sformatf("B found %0d lost flits, 2 planned", corner_nak_losses));
  if (distance >= tolerance)
    report_error($sformatf(
                 "replay restarted at %0d, the Nak of %0d restarts it at %0d",
                 corner_restart_seq[$],
                 corner_restart_nak[$],
                 seq_next(
                     corner_restart_nak[$]
                 )
                 ));

  // Retrain while the restarted replay runs
  if (corner_replay_left(0) < 2)
    finish_test(1'b0, "window missed: the restarted replay ended before the retrain request");
  u_phy.request_retrain();
  left_at_exit = 0;
  for (waited = 0; rdi_pl_state_sts[0] == BKD_ST_ACTIVE && waited < 5000; waited++) begin
    left_at_exit = corner_replay_left(0);
    @(posedge clk);
  end
  corner_limit(waited, 5000, "RDI leaving Active");
  g_link[0].u_channel.trdy_percent = 100;
  replays_at_exit                  = tx_check[0].replays;
  hs_at_exit                       = tx_check[0].hs_nops;
  realigns_before                  = monitor[0].rx_realigns;
  $display("  [%0d] RDI of A leaves Active with %0d replayed flits to go", cycle, left_at_exit);
  if (left_at_exit == 0)
    finish_test(1'b0, "window missed: the RDI left Active after the replay had ended");

  // The replay follows the retrain
  wait_link_up(40000, "Active after the retrain");
  wait_drain(400000);
  $display("  after the retrain: replays %0d, handshake NOPs %0d, B realigned %0d times",
           tx_check[0].replays - replays_at_exit, tx_check[0].hs_nops - hs_at_exit,
           monitor[0].rx_realigns - realigns_before);
  if (tx_check[0].replays == replays_at_exit) report_error("A sent no replay after the retrain");
  if (tx_check[0].hs_nops == hs_at_exit) report_error("A sent no handshake NOP after the retrain");
  if (corner_f2 && monitor[0].rx_realigns == realigns_before)
    report_error("B never realigned after the retrain");
  if (u_phy.retrains != 1)
    report_error($sformatf("%0d retrains, the PHY asked for 1", u_phy.retrains));
  apb_read(0, BKD_REG_CNT_REPLAY, value);
  $display("  side 0 CNT_REPLAY %0d", value);
  if (value < 2) report_error($sformatf("CNT_REPLAY %0d, two counted replays expected", value));
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

// ============================================================================
// Sequence number wrap with a full buffer
// ============================================================================
// A sends while B's Acks come back late, so the unacknowledged flits reach
// the buffer's limit with the window across the wrap from 255 to 1. In
// Format 2 the transmitter may stop up to 2S-1 flits below the capacity
// (interface specification, section 12.4), so a full buffer is counted from
// there. At 512 bytes the 256-byte formats stop while fewer than four more
// flits fit, up to three below the capacity, so an odd depth stops one flit
// short. At depths above 63 the 254-number window is the limit in Format 2.
int corner_full_wraps = 0;
int corner_full_level = 0;
bit corner_wrap_watch = 1'b0;

always @(negedge clk) begin
  if (corner_wrap_watch && corner_full_level > 0 && tx_check[0].unacked >= corner_full_level &&
      tx_check[0].newest_seq < tx_check[0].oldest_unacked)
    corner_full_wraps++;
end

task automatic test_corner_seq_wrap();
  int capacity;
  corner_start();
  capacity = tx_check[0].capacity(corner_f2 ? FMT_68B : FMT_STD_END);
  if (corner_f2) corner_full_level = capacity - (2 * S - 1);
  else if (S == 8) corner_full_level = capacity - 3;
  else corner_full_level = capacity;
  if (slow_latency == 0) slow_latency = (capacity + 64) * (corner_f2 ? 1 : 4) / S;
  g_link[1].u_channel.latency = slow_latency;
  corner_wrap_watch           = 1'b1;
  start_sources(1, flits, 100);
  start_sources(2, flits / 8, 50);
  if ($test$plusargs("WRAP_NAK")) begin
    while (tx_check[0].newest_seq < 250) @(posedge clk);
    g_link[0].u_channel.force_flits = 1;
  end
  wait_drain(800000);
  $display("  side 0 wrapped %0d times, at most %0d unacknowledged of %0d, B to A latency %0d",
           tx_check[0].wraps, tx_check[0].max_unacked, capacity, slow_latency);
  $display("  lclk with at least %0d unacknowledged and the window across the wrap: %0d",
           corner_full_level, corner_full_wraps);
  if (tx_check[0].wraps == 0) finish_test(1'b0, "sequence number never wrapped");
  if (corner_full_wraps == 0)
    finish_test(1'b0, "the buffer never filled with its window across the wrap");
  if ($test$plusargs("WRAP_NAK") && tx_check[0].replays == 0)
    finish_test(1'b0, "no replay across the wrap");
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

// ============================================================================
// Parity window ending mid-flit as the RDI leaves Active
// ============================================================================
// The beats of A are cut into parity slots and flits as the wire monitor
// does. At the first parity slot of each group the watch notes whether a
// stall request of the PHY was pending, and whether the window ended inside
// a flit: in Format 2 inside a 68-byte flit of the stream, in the 256-byte
// formats inside a beat, since a window there holds whole flits.
parity_slots       corner_slots = new(0);
f2_tx_stream       corner_stream = new();
int                corner_blocks = 0;
int                corner_group = 0;
logic        [3:0] corner_last_sts = BKD_ST_RESET;
int                corner_end_group               [$];
bit                corner_end_stall               [$];
bit                corner_end_mid                 [$];
int                corner_end_lane                [$];
longint            corner_end_cycle               [$];
int                corner_exit_blocks = -1;
longint            corner_exit_cycle = -1;

always @(posedge clk) begin
  if (rdi_pl_state_sts[0] != BKD_ST_ACTIVE && corner_last_sts == BKD_ST_ACTIVE) begin
    corner_exit_blocks = corner_slots.data_blocks;
    corner_exit_cycle  = cycle;
  end
  corner_last_sts = rdi_pl_state_sts[0];
  if (rdi_pl_state_sts[0] != BKD_ST_ACTIVE || !adapter_rst_n[0]) begin
    corner_slots.n = monitor[0].parity_n;
    corner_slots.restart();
    corner_stream.restart();
    corner_blocks = 0;
    corner_group  = 0;
  end
  if (rdi_lp_valid[0] && rdi_pl_trdy[0] && adapter_rst_n[0]) begin
    for (int lane = 0; lane < S; lane++) begin
      if (corner_slots.next_slot()) begin
        if (corner_slots.parity_left == corner_slots.n - 1) begin
          corner_end_group.push_back(corner_group);
          corner_end_stall.push_back(rdi_pl_stallreq[0] && !rdi_lp_stallack[0]);
          if (corner_f2)
            corner_end_mid.push_back(
                corner_stream.state == f2_tx_stream::GRID && corner_stream.count != 0);
          else corner_end_mid.push_back(lane != 0);
          corner_end_lane.push_back(lane);
          corner_end_cycle.push_back(cycle);
          if (!corner_f2 && corner_blocks != 0)
            report_error($sformatf("parity window ends at block %0d of a flit", corner_blocks));
          corner_group++;
        end
      end else if (corner_f2) begin
        corner_stream.block(rdi_lp_data[0][lane*512+:512], cycle);
      end else begin
        corner_blocks = (corner_blocks + 1) % 4;
      end
    end
    if (corner_f2) corner_stream.end_beat();
  end
end

// Each attempt requests a PHY retrain +CUT_LEAD beats before the first
// parity slot of group +CUT_GROUP and follows the RDI of A out of Active.
// An attempt that misses moves the request by one beat for the next one.
task automatic test_corner_parity_cut();
  int            n;
  int            group;
  int            lead;
  int            attempts;
  int            waited;
  int            first_end;
  int            hit;
  longint        request_cycle;
  logic   [31:0] status_mask;
  corner_start();
  n     = parity_n > 0 ? parity_n : 1;
  group = 0;
  lead  = 2;
  void'($value$plusargs("CUT_GROUP=%d", group));
  void'($value$plusargs("CUT_LEAD=%d", lead));
  if (!corner_f2 && S == 1) finish_test(1'b0, "a 256-byte flit window at S = 1 ends on a flit");
  enable_parity(n);
  start_sources(3, flits, 100);
  status_mask = (32'd1 << BKD_STATUS_PAR_TX_BIT) | (32'd1 << BKD_STATUS_PAR_RX_BIT);
  hit         = -1;
  for (attempts = 0; attempts < 10 && hit < 0; attempts++) begin
    for (int x = 0; x < 2; x++) begin
      for (int s = 0; s < STACKS; s++) begin
        if (source[x][s].limit < source[x][s].sent + flits)
          source[x][s].limit = source[x][s].sent + flits;
      end
    end
    link_wait_beats(0, link_parity_beat(n, group, 0) - lead, 200000, "window end");
    first_end     = corner_end_group.size();
    request_cycle = cycle;
    u_phy.request_retrain();
    for (waited = 0; rdi_pl_state_sts[0] == BKD_ST_ACTIVE && waited < 5000; waited++) begin
      @(posedge clk);
    end
    corner_limit(waited, 5000, "RDI leaving Active");
    @(negedge clk);

    // Group ends sent between the request and the exit
    for (int i = first_end; i < corner_end_group.size(); i++) begin
      $display(
          "  lead %0d: group %0d ends on lane %0d at lclk %0d, stall pending %0d, inside a %0s %0d",
          lead, corner_end_group[i], corner_end_lane[i], corner_end_cycle[i], corner_end_stall[i],
          corner_f2 ? "flit" : "beat", corner_end_mid[i]);
      if (hit < 0 && corner_end_group[i] == group && corner_end_stall[i] && corner_end_mid[i])
        hit = i;
    end
    $display(
        "  lead %0d: retrain asked at lclk %0d, A left Active at %0d, %0d blocks into a window",
        lead, request_cycle, corner_exit_cycle, corner_exit_blocks);
    wait_retrain(u_phy.retrains - 1, "retrain at the window end");
    for (int x = 0; x < 2; x++) begin
      expect_register(x, BKD_REG_STATUS, status_mask, status_mask, "STATUS after the retrain");
    end
    if (hit < 0) begin
      // Group passed before the stall, or no group before the exit
      if (corner_end_group.size() > first_end && !corner_end_stall[first_end]) lead++;
      else lead = (lead > 0) ? lead - 1 : 0;
    end
  end
  if (hit < 0)
    finish_test(1'b0, $sformatf(
                "window missed: group %0d never ended inside a %0s, stall pending, in %0d retrains",
                group,
                corner_f2 ? "flit" : "beat",
                attempts
                ));
  $display("  corner reached on retrain %0d, lead %0d", attempts, lead);
  wait_drain(400000);
  for (int x = 0; x < 2; x++) begin
    check_parity_counters(x, 0, 0);
    expect_register(x, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_PARITY, 0, "CE_STATUS");
    expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  end
endtask

// ============================================================================
// Each reset alone in mid-traffic, and an access in its first cycle
// ============================================================================
// +RESET_SIDE=0 resets adapter A, 1 adapter B and 2 the PHY with its
// channels. An APB read of CE_MASK has its access phase, and stack 0 of the
// side offers an FDI transfer, in the first cycle after the reset ends. B's
// or A's beats must also arrive in that cycle when an adapter was reset.
// CE_MASK was written away from its reset value before, so an adapter reset
// must show the reset value and a PHY reset the written one (interface
// specification, section 3). +PARTNER_PAIR sets the share of the other
// side's transfers that carry two flits, default 100, and +PARTNER_VALID
// the share of cycles in which it offers, default 100. At 512 bytes a
// partner sending every cycle fills a 32-flit buffer within the Ack round
// trip and stops sending before the first cycle.
// Sampled at the falling edge, where the access phase that completes on the
// next rising edge is stable. The count of that edge is the one cycle holds
// until it rises. Sampling on the rising edge itself raced with the APB
// master in Verilator.
longint corner_apb_done[2][$];
always @(negedge clk) begin
  for (int x = 0; x < 2; x++) begin
    if (apb_psel[x] && apb_penable[x] && apb_pready[x]) corner_apb_done[x].push_back(cycle);
  end
end

function automatic bit corner_any_active(int x);
  for (int s = 0; s < STACKS; s++) if (fdi_pl_state_sts[x][s*4+:4] == BKD_ST_ACTIVE) return 1'b1;
  return 1'b0;
endfunction

task automatic test_corner_reset();
  int            target;
  int            side;
  logic   [31:0] written;
  logic   [31:0] expected;
  logic   [31:0] value;
  longint        release_edge;
  longint        first_edge;
  longint        done_edge;
  bit            beat_in_first;
  bit            offer_in_first;
  bit            ready_in_first;
  int            sent_before;
  int            waited;
  int            partner_pair;
  int            partner_valid;
  target        = 0;
  partner_pair  = 100;
  partner_valid = 100;
  void'($value$plusargs("RESET_SIDE=%d", target));
  void'($value$plusargs("PARTNER_PAIR=%d", partner_pair));
  void'($value$plusargs("PARTNER_VALID=%d", partner_valid));
  side = (target == 1) ? 1 : 0;
  corner_start();
  written = BKD_CE_MASK_RESET & ~32'h0000_0015;
  for (int x = 0; x < 2; x++) apb_write(x, BKD_REG_CE_MASK, written);
  expected            = (target == 2) ? written : BKD_CE_MASK_RESET;
  link_errors_allowed = (target == 2) ? 0 : 1;
  set_sinks(90);
  start_sources(3, flits, 100);
  for (int s = 0; s < STACKS; s++) begin
    source[1-side][s].pair_percent  = partner_pair;
    source[1-side][s].valid_percent = partner_valid;
  end
  wait_until_sent(side, 0, flits / 4, 80000, "traffic");

  // Reset in mid-traffic, with the side's stack 0 offering throughout.
  // A PHY reset reaches the stacks through the registered RDI status, so an
  // FDI may still take a transfer until its stack has left Active. Such a
  // flit is taken at the reset and may be lost as well.
  @(negedge clk);
  source[side][0].offer = 1'b1;
  mark_all_lossy();
  if (target == 2) tb_rst_n = 1'b0;
  else adapter_rst_n[side] = 1'b0;
  for (
      waited = 0; corner_any_active(side) || (target == 2 && corner_any_active(1 - side)); waited++
  ) begin
    if (waited >= 12) finish_test(1'b0, "a stack still Active 12 lclk into the reset");
    @(negedge clk);
  end
  mark_all_lossy();
  sent_before = source[side][0].sent;
  repeat (12 - waited) begin
    if (fdi_pl_ready[side][0]) report_error("FDI ready with the stack out of Active in the reset");
    @(negedge clk);
  end

  // An adapter leaves reset on the second rising edge after lrst_n rises
  // and the PHY on the first, and an access started now has its access
  // phase on the second
  if (target == 2) begin
    release_edge = cycle + 1;
    first_edge   = release_edge;
  end else begin
    adapter_rst_n[side] = 1'b1;
    release_edge        = cycle;
    first_edge          = release_edge + 2;
  end
  fork
    begin
      bit error;
      link_apb(side, 1'b0, BKD_REG_CE_MASK, 32'd0, 4'h0, value, error);
      if (error) report_error("APB read in the first cycle answered with PSLVERR");
    end
    begin
      if (target == 2) begin
        link_to_edge(release_edge, "PHY release");
        tb_rst_n = 1'b1;
      end
    end
    begin
      link_to_edge(first_edge, "first cycle");
      @(posedge clk);
      beat_in_first  = rdi_pl_valid[side];
      offer_in_first = fdi_lp_valid[side][0];
      ready_in_first = fdi_pl_ready[side][0];
    end
  join
  done_edge = -1;
  for (int i = 0; i < corner_apb_done[side].size(); i++)
    if (done_edge < 0 && corner_apb_done[side][i] >= release_edge - 1)
      done_edge = corner_apb_done[side][i];
  $display("  reset %0d released for edge %0d, APB read done on edge %0d, beat %0d, offer %0d",
           target, release_edge, done_edge, beat_in_first, offer_in_first);
  if (done_edge != first_edge)
    report_error($sformatf(
                 "the APB read ended on edge %0d, the first access phase after the reset is %0d",
                 done_edge,
                 first_edge
                 ));
  if (value != expected)
    report_error($sformatf("CE_MASK reads %08h in the first cycle, expected %08h", value, expected
                 ));
  if (!offer_in_first)
    finish_test(1'b0, "window missed: no FDI transfer offered in the first cycle");
  if (target != 2 && !beat_in_first)
    finish_test(1'b0, "window missed: no beat from the partner in the first cycle");
  if (ready_in_first) report_error("FDI ready in the first cycle after the reset");

  // Nothing taken until the stack is Active again
  waited = 0;
  while (fdi_pl_state_sts[side][3:0] != BKD_ST_ACTIVE && waited < 40000) begin
    if (fdi_pl_ready[side][0]) report_error("stack 0 takes an FDI transfer before it is Active");
    @(posedge clk);
    waited++;
  end
  source[side][0].offer = 1'b0;
  if (source[side][0].sent != sent_before)
    report_error("the FDI accepted a flit before the link came back");
  wait_link_up(40000, "restart after the reset");
  if (target != 2 && first_linkerror[side] < 0)
    report_error("no LinkError after an adapter reset with the RDI Active");
  if (u_phy.link_errors != link_errors_allowed)
    report_error($sformatf(
                 "%0d LinkError entries, expected %0d", u_phy.link_errors, link_errors_allowed));
  wait_drain(400000);
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  expect_register(side, BKD_REG_CE_MASK, '1, expected, "CE_MASK at the end");
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_tests_corner(input string name, output bit found);
  found = 1'b1;
  case (name)
    "corner_nak_replay_retrain": test_corner_nak_replay_retrain();
    "corner_seq_wrap":           test_corner_seq_wrap();
    "corner_parity_cut":         test_corner_parity_cut();
    "corner_reset":              test_corner_reset();
    default:                     found = 1'b0;
  endcase
endtask
