// ============================================================================
// bkd_tb_tests_nak_drain.svh : Counters of beats drained at an RDI exit
// ============================================================================

// Included inside bkd_tb_top. Sets found when the test name belongs here.

// ============================================================================
// Receive record near each exit
// ============================================================================
// The wire monitors decode every beat that a side takes while its registered
// RDI status is Active. Their CRC-bad flits are noted here on the falling
// edge, once the monitors have handled the rising one, with the lclk of the
// beat that completed them.
longint drain_crc_cycles[2]           [$];
int     drain_crc_seen  [2] = '{0, 0};

always @(negedge clk) begin
  for (int x = 0; x < 2; x++) begin
    while (drain_crc_seen[x] < monitor[1-x].rx_crc_bad) begin
      drain_crc_cycles[x].push_back(cycle - 1);
      drain_crc_seen[x]++;
    end
  end
end

function automatic int drain_count_in(longint events[$], longint first, longint last);
  int count;
  count = 0;
  foreach (events[i]) if (events[i] >= first && events[i] <= last) count++;
  return count;
endfunction

// ============================================================================
// Naks and CRC errors in the last beats before a Retrain
// ============================================================================
// Each round corrupts the flits of one direction, alternately A to B and B
// to A, and stops the sources of the receiving side. Every flit is corrupted
// in Formats 3 to 6. In Format 2 one in +F2_ERR_N is (3 unless given),
// because a receiver that has lost the grid realigns and discards with no
// CRC error and no Nak until a flit arrives intact. That side then sends
// only NOPs with a Nak. The PHY retrains and changes the RDI state in the
// lclk after the last beat on either channel. Just before the stall request
// one channel gets a longer latency, the Nak direction in rounds 0, 1, 4,
// 5 and so on and the corrupted one in the others, so that its beats arrive
// right up to the change and pass the receive pipeline after it. In Format
// 2 the late channel's trim is drawn from 0 to 3 beats. Both
// channels are clean and at their own latency again from the change on. At
// the end every counter must equal its count from the wire monitors, and
// every flit must be delivered.
task automatic test_nak_drain();
  logic   [11:0] address      [5];
  string         names        [5];
  longint        count_before [2]           [5];
  longint        count_after  [2]           [5];
  logic   [31:0] value;
  logic   [31:0] counters     [2]           [5];
  int            rounds;
  int            hold;
  int            sender;
  int            exits_before;
  longint        exit_cycle;
  int            naks_last    [2] = '{0, 0};
  int            naks_near    [2] = '{0, 0};
  int            crc_last     [2] = '{0, 0};
  int            crc_near     [2] = '{0, 0};
  int            naks_round;
  int            crc_round;
  int            naks_sent;
  int            late;
  int            trim;
  int            corrupt;
  bit            f2;
  int            latency      [2];
  address = '{
      BKD_REG_CNT_REPLAY,
      BKD_REG_CNT_NAK_TX,
      BKD_REG_CNT_NAK_RX,
      BKD_REG_CNT_CRC,
      BKD_REG_CNT_PARITY
  };
  names = '{"CNT_REPLAY", "CNT_NAK_TX", "CNT_NAK_RX", "CNT_CRC", "CNT_PARITY"};
  f2 = $test$plusargs("F2");
  rounds = f2 ? 24 : 8;
  corrupt = f2 ? 3 : 1;
  void'($value$plusargs("ROUNDS=%d", rounds));
  void'($value$plusargs("F2_ERR_N=%d", corrupt));

  if (f2) f2_start(1'b1, 0);
  else repair_start(1'b1);
  wait_cycles(200);

  // Clear with the link idle
  for (int x = 0; x < 2; x++) for (int c = 0; c < 5; c++) apb_write(x, address[c], 32'hFFFF_FFFF);
  wait_cycles(2);
  for (int x = 0; x < 2; x++) begin
    link_reference_counts(x, count_before[x]);
    for (int c = 0; c < 5; c++) expect_register(x, address[c], '1, 0, {names[c], " cleared"});
  end

  latency[0]   = g_link[0].u_channel.latency;
  latency[1]   = g_link[1].u_channel.latency;
  repair_drain = 1'b1;
  start_sources(3, 1 << 20, 100);
  wait_until_sent(0, 0, 40, 50000, "traffic");

  for (int round = 0; round < rounds; round++) begin
    sender = round % 2;
    wait_cycles(bkd_range(repair_stream, 160, 60));

    // Receiver idle, every flit of the sender corrupted
    naks_sent = tx_check[1-sender].nak_headers;
    for (int s = 0; s < STACKS; s++) source[1-sender][s].limit = source[1-sender][s].sent;
    if (!f2) corrupt = 1;
    if (sender == 0) g_link[0].u_channel.error_every = corrupt;
    else g_link[1].u_channel.error_every = corrupt;
    hold = link_latency + flit_cycles(24) + 40;
    wait_cycles(hold);
    if (tx_check[1-sender].nak_headers == naks_sent)
      finish_test(1'b0, $sformatf("round %0d: side %0d sent no Nak", round, 1 - sender));

    // The channel that carries the last beats
    late                    = ((round / 2) % 2 == 0) ? 1 - sender : sender;
    trim                    = f2 ? bkd_range(repair_stream, 3, 0) : 0;
    repair_drain_trim[late] = trim;
    if (late == 0) g_link[0].u_channel.latency = latency[0] + 12 + flit_cycles(2);
    else g_link[1].u_channel.latency = latency[1] + 12 + flit_cycles(2);

    exits_before = repair_exits[0];
    u_phy.request_retrain();
    repair_wait_exit(0, exits_before, 20000, "retrain");
    g_link[0].u_channel.error_every = 0;
    g_link[1].u_channel.error_every = 0;
    g_link[0].u_channel.latency     = latency[0];
    g_link[1].u_channel.latency     = latency[1];
    repair_drain_trim[late]         = 0;
    exit_cycle                      = repair_exit_cycle[0];
    if (repair_exit_cycle[1] != exit_cycle)
      finish_test(
          1'b0, $sformatf(
          "round %0d: the RDIs left Active at %0d and %0d", round, exit_cycle, repair_exit_cycle[1]
          ));
    wait_cycles(4);

    // Naks and CRC errors in the beats of the last lclk, and of the last four
    naks_round = drain_count_in(monitor[sender].nak_rx_cycles, exit_cycle - 1, exit_cycle - 1);
    crc_round  = drain_count_in(drain_crc_cycles[1-sender], exit_cycle - 1, exit_cycle - 1);
    naks_last[sender] += naks_round;
    crc_last[1-sender] += crc_round;
    naks_near[sender] += drain_count_in(
        monitor[sender].nak_rx_cycles, exit_cycle - 4, exit_cycle - 1
    );
    crc_near[1-sender] += drain_count_in(
        drain_crc_cycles[1-sender], exit_cycle - 4, exit_cycle - 1
    );
    $display(
        "[%0d] round %0d: RDI left Active at %0d, trim %0d, side %0d took %0d Naks and side %0d %0d CRC errors in the lclk before",
        cycle, round, exit_cycle, trim, sender, naks_round, 1 - sender, crc_round);

    wait_link_up(40000, "retrain exit");
    for (int s = 0; s < STACKS; s++) source[1-sender][s].limit = 1 << 20;
    wait_cycles(flit_cycles(40));
  end

  // The stimulus must have placed Naks and CRC errors in the last beats
  for (int x = 0; x < 2; x++)
    $display(
        "  side %0d: %0d Naks and %0d CRC errors in the lclk before an exit, %0d and %0d in the last four",
        x,
        naks_last[x],
        crc_last[x],
        naks_near[x],
        crc_near[x]
    );
  for (int x = 0; x < 2; x++) begin
    if (naks_last[x] == 0)
      finish_test(1'b0, $sformatf("side %0d took no Nak in the lclk before an exit", x));
    if (crc_near[x] == 0)
      finish_test(1'b0, $sformatf(
                  "side %0d took no CRC-bad flit in the last four lclk before an exit", x));
  end
  repair_drain      = 1'b0;
  u_phy.change_hold = 1'b0;

  // Quiet link, then every counter against the wire
  repair_stop_sources();
  link_clean_tail();
  for (int x = 0; x < 2; x++) begin
    link_reference_counts(x, count_after[x]);
    for (int c = 0; c < 5; c++) begin
      apb_read(x, address[c], value);
      counters[x][c] = value;
      $display("  side %0d %s %0d, wire %0d", x, names[c], value,
               count_after[x][c] - count_before[x][c]);
    end
  end

  // Every counter is shown before the first mismatch ends the run. A replay
  // counts when it is decided, and a stall can hold a decided replay until
  // the RDI leaves Active, so CNT_REPLAY may exceed the replays on the wire
  // by up to one for each exit.
  for (int x = 0; x < 2; x++) begin
    if (longint'(counters[x][0]) < count_after[x][0] - count_before[x][0] ||
        longint'(counters[x][0]) > count_after[x][0] - count_before[x][0] + rounds)
      report_error($sformatf(
                   "side %0d CNT_REPLAY reads %0d, the wire shows %0d replays and %0d exits",
                   x,
                   counters[x][0],
                   count_after[x][0] - count_before[x][0],
                   rounds
                   ));
    for (int c = 1; c < 5; c++) begin
      if (longint'(counters[x][c]) != count_after[x][c] - count_before[x][c])
        report_error($sformatf(
                     "side %0d %s reads %0d, the wire monitors count %0d",
                     x,
                     names[c],
                     counters[x][c],
                     count_after[x][c] - count_before[x][c]
                     ));
    end
  end
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

task automatic run_tests_nak_drain(input string name, output bit found);
  found = 1'b1;
  case (name)
    "nak_drain": test_nak_drain();
    default:     found = 1'b0;
  endcase
endtask
