// ============================================================================
// bkd_rxseq_tb.sv : receive sequence unit testbench
// ============================================================================

module bkd_rxseq_tb #(
    parameter int STACKS    = 2,
    parameter int RDI_BYTES = 256
);

  `include "bkd_defs.vh"

  localparam int S = RDI_BYTES / 64;
  localparam int LANES = (S > 4) ? S : 4;
  localparam int SLOTS = LANES / 4;
  localparam int BLOCK = 512;

  // ==========================================================================
  // Clock and design
  // ==========================================================================
  logic                    lclk;
  logic                    rst_n;
  logic [             2:0] cfg_fmt;
  logic                    cfg_retry;
  logic                    lsm_clear;
  logic [      STACKS-1:0] lsm_rx_keep;
  logic [      STACKS-1:0] lsm_rx_session;
  logic                    rxu_valid_u3;
  logic [       LANES-1:0] rxu_lanes_u3;
  logic [ LANES*BLOCK-1:0] rxu_data_u3;
  logic [    16*LANES-1:0] rxu_hdr_u3;
  logic [       LANES-1:0] rxu_crc_ok_u3;
  logic                    rxu_resync_u3;
  logic [       LANES-1:0] rxu_pds_u3;
  logic [             7:0] rxs_expect_seq;
  logic [      STACKS-1:0] rxq_wr;
  logic [STACKS*LANES-1:0] rxq_lanes;
  logic [ LANES*BLOCK-1:0] rxq_data;
  logic [     2*LANES-1:0] rxq_protid;
  logic [      STACKS-1:0] rxq_room;
  logic                    rxs_ack_valid;
  logic                    rxs_ack_nak;
  logic [             7:0] rxs_ack_seq;
  logic [             3:0] rxs_nak_cnt;
  logic                    rxs_ack_pend;
  logic                    rxs_nak_sched;
  logic [             7:0] rxs_good_seq;
  logic                    txf_ack_sent;
  logic                    rxs_ce_crc;
  logic                    rxs_ue_crc;
  logic                    rxs_ce_overflow;
  logic                    rxs_ue_overflow;
  logic [            15:0] rxs_err_hdr;
  logic [             3:0] rxs_crc_cnt;

  initial lclk = 1'b0;
  always #1 lclk = ~lclk;

  bkd_rxseq #(
      .STACKS   (STACKS),
      .RDI_BYTES(RDI_BYTES)
  ) u_rxseq (
      .lclk           (lclk),
      .rst_n          (rst_n),
      .cfg_fmt        (cfg_fmt),
      .cfg_retry      (cfg_retry),
      .lsm_clear      (lsm_clear),
      .lsm_rx_keep    (lsm_rx_keep),
      .lsm_rx_session (lsm_rx_session),
      .rxu_valid_u3   (rxu_valid_u3),
      .rxu_lanes_u3   (rxu_lanes_u3),
      .rxu_data_u3    (rxu_data_u3),
      .rxu_hdr_u3     (rxu_hdr_u3),
      .rxu_crc_ok_u3  (rxu_crc_ok_u3),
      .rxu_resync_u3  (rxu_resync_u3),
      .rxu_pds_u3     (rxu_pds_u3),
      .rxs_expect_seq (rxs_expect_seq),
      .rxq_wr         (rxq_wr),
      .rxq_lanes      (rxq_lanes),
      .rxq_data       (rxq_data),
      .rxq_protid     (rxq_protid),
      .rxq_room       (rxq_room),
      .rxs_ack_valid  (rxs_ack_valid),
      .rxs_ack_nak    (rxs_ack_nak),
      .rxs_ack_seq    (rxs_ack_seq),
      .rxs_nak_cnt    (rxs_nak_cnt),
      .rxs_ack_pend   (rxs_ack_pend),
      .rxs_nak_sched  (rxs_nak_sched),
      .rxs_good_seq   (rxs_good_seq),
      .txf_ack_sent   (txf_ack_sent),
      .rxs_ce_crc     (rxs_ce_crc),
      .rxs_ue_crc     (rxs_ue_crc),
      .rxs_ce_overflow(rxs_ce_overflow),
      .rxs_ue_overflow(rxs_ue_overflow),
      .rxs_err_hdr    (rxs_err_hdr),
      .rxs_crc_cnt    (rxs_crc_cnt)
  );

  // ==========================================================================
  // Verdict
  // ==========================================================================
  string test_name;
  int    errors;
  int    checks;
  int    cycle;

  function automatic void check(input bit condition, input string reason);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("[%0d] ERROR %s", cycle, reason);
    end
  endfunction

  // ==========================================================================
  // Sequence arithmetic
  // ==========================================================================
  function automatic int seq_next(input int value);
    return (value == 255) ? 1 : value + 1;
  endfunction

  // Distance on the 255-number cycle, on which 0 and 255 share a position
  function automatic int seq_dist(input int later, input int earlier);
    return ((later % 255) - (earlier % 255) + 255) % 255;
  endfunction

  // ==========================================================================
  // Reference receiver
  // ==========================================================================
  typedef struct {
    int expect_n;
    int good;
    int last;
    bit known;
    bit nak;
    bit pend;
  } rx_state_t;

  typedef struct {
    logic [15:0] hdr;
    bit          crc_ok;
    bit          cand;
  } lane_t;

  // What one group does, in stream order
  typedef struct {
    bit                    ack_seen;
    bit                    ack_nak;
    int                    ack_number;
    bit                    pend_set;
    int                    crc_bad;
    int                    naks;
    bit                    overflow;
    bit                    err_seen;
    logic [15:0]           err_hdr;
    bit [STACKS*LANES-1:0] lanes;
  } group_t;

  rx_state_t model;
  bit        retry_on;
  bit        f2;
  bit        debug;

  function automatic int pds_conditions(input logic [15:0] hdr, input int expect_n);
    int hits;
    hits = int'(hdr[4]) + int'(hdr[15]) + int'(hdr[14]);
    if (hdr[13:12] == 2'b00 && {hdr[3:0], hdr[11:8]} == 8'(expect_n)) hits++;
    return hits;
  endfunction

  // A Format 2 flit takes its lane, a 256-byte flit the four of its slot
  function automatic void mark(inout group_t grp, input bit stack, input int lane);
    for (int k = 0; k < (f2 ? 1 : 4); k++) grp.lanes[LANES*stack+lane+k] = 1'b1;
  endfunction

  // Section 12.3 of the interface specification, one flit
  function automatic void step(inout rx_state_t st, input lane_t ln, input int lane,
                               input int stack_keep, input int stack_room, input int stack_session,
                               inout group_t grp);
    logic [1:0] protid;
    bit         stack;
    logic [1:0] cmd;
    int         field;
    bit         numbered;
    int         number;
    bit         bad;
    protid = ln.hdr[7:6];
    stack  = ln.hdr[5];
    cmd    = ln.hdr[13:12];
    field  = {ln.hdr[3:0], ln.hdr[11:8]};
    bad    = !ln.crc_ok;

    if (ln.cand) begin
      if (!retry_on || pds_conditions(ln.hdr, st.expect_n) >= 2) begin
        st.known = 1'b0;
        return;
      end
      bad = 1'b1;
    end
    if (bad) begin
      grp.crc_bad++;
      if (!grp.err_seen) begin
        grp.err_seen = 1'b1;
        grp.err_hdr  = ln.hdr;
      end
      if (retry_on) begin
        st.known = 1'b0;
        st.nak   = 1'b1;
      end
      return;
    end

    if (retry_on && (cmd == 2'b10 || cmd == 2'b11)) begin
      grp.ack_seen   = 1'b1;
      grp.ack_nak    = cmd[0];
      grp.ack_number = field;
      if (cmd[0]) grp.naks++;
    end
    if (protid == 2'b00) begin
      if (stack && retry_on) grp.pend_set = 1'b1;
      return;
    end

    // Payload flit
    begin
      bit keep;
      bit room;
      keep = (stack == 1'b0 || STACKS > 1) && stack_keep[stack] &&
          (retry_on || ln.hdr[8] == stack_session[stack]);
      room = stack_room[stack];
      if (keep && !room) begin
        grp.overflow = 1'b1;
        if (!grp.err_seen) begin
          grp.err_seen = 1'b1;
          grp.err_hdr  = ln.hdr;
        end
        if (retry_on) begin
          st.known = 1'b0;
          st.nak   = 1'b1;
        end
        return;
      end
      if (!retry_on) begin
        if (keep) mark(grp, stack, lane);
        return;
      end
      numbered = (cmd == 2'b01) || st.known;
      number   = (cmd == 2'b01) ? field : seq_next(st.last);
      if (numbered && number == st.expect_n) begin
        st.expect_n  = seq_next(st.expect_n);
        st.good      = number;
        st.last      = number;
        st.known     = 1'b1;
        st.nak       = 1'b0;
        grp.pend_set = 1'b1;
        if (keep) mark(grp, stack, lane);
      end else if (numbered && seq_dist(
              st.expect_n, number
          ) >= 1 && seq_dist(
              st.expect_n, number
          ) <= 127) begin
        st.last      = number;
        st.known     = 1'b1;
        grp.pend_set = 1'b1;
      end else begin
        st.known = 1'b0;
        st.nak   = 1'b1;
      end
    end
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  int    room_percent;
  int    keep_percent;
  int    bad_percent;
  int    pds_percent;
  int    ack_percent;
  int    groups;
  int    sender_next;  // the partner's next number, as it would send it
  bit    sender_explicit;

  lane_t next_lanes                                                     [LANES];
  int    next_count;
  bit    next_resync;

  function automatic logic [15:0] header(input logic [1:0] protid, input bit stack,
                                         input logic [1:0] cmd, input int field);
    logic [7:0] value;
    value = 8'(field);
    return {2'b00, cmd, value[3:0], protid, stack, 1'b0, value[7:4]};
  endfunction

  // A PDS header for number n, with up to two of its conditions 1 to 3 broken
  function automatic logic [15:0] pds_header(input int n, input int breaks);
    logic [15:0] hdr;
    logic [ 7:0] value;
    value = 8'(n);
    hdr   = {2'b11, 2'b00, value[3:0], 3'b000, 1'b1, value[7:4]};
    for (int k = 0; k < breaks; k++) begin
      case ($urandom_range(
          2
      ))
        0:       hdr[4] = 1'b0;
        1:       hdr[15] = 1'b0;
        default: hdr[14] = 1'b0;
      endcase
    end
    return hdr;
  endfunction

  // A flit as the partner would send it. The expected number is taken from
  // a copy of the reference receiver, so that PDS numbers and duplicates land
  // where the receiver stands at that lane.
  function automatic lane_t random_lane(input rx_state_t at);
    lane_t ln;
    int    pick;
    bit    stack;
    int    ack_field;
    stack     = (STACKS > 1) ? 1'($urandom) : 1'b0;
    ack_field = $urandom_range(255);
    pick      = $urandom_range(99);
    ln.crc_ok = ($urandom_range(99) >= bad_percent);
    ln.cand   = 1'b0;
    if (f2 && pick < pds_percent) begin
      ln.cand = 1'b1;
      ln.hdr = pds_header(($urandom_range(3) == 0) ? $urandom_range(255) : at.expect_n,
                          $urandom_range(2));
      // A candidate needs two of conditions 1 to 3, or one with command 00
      if (int'(ln.hdr[4]) + int'(ln.hdr[15]) + int'(ln.hdr[14]) == 0) ln.hdr[4] = 1'b1;
    end else if (pick < 40) begin
      ln.hdr = header(2'($urandom_range(3, 1)), stack, 2'b01, at.expect_n);
    end else if (pick < 60) begin
      ln.hdr = header(2'($urandom_range(3, 1)), stack, 2'($urandom_range(3, 2)), ack_field);
    end else if (pick < 68) begin
      ln.hdr = header(
          2'($urandom_range(
              3, 1
          )),
          stack,
          2'b01,
          (at.expect_n + 255 - $urandom_range(
              4, 1) - 1) % 255 + 1
      );
    end else if (pick < 72) begin
      ln.hdr = header(2'($urandom_range(3, 1)), stack, 2'b01, $urandom_range(255, 1));
    end else if (pick < 86) begin
      ln.hdr = header(2'b00, 1'($urandom), 2'($urandom_range(3, 2)), ack_field);
    end else begin
      ln.hdr = header(2'b00, 1'b0, 2'b01, 0);
    end
    return ln;
  endfunction

  // A 256-byte flit takes the first lane of its slot, and with two slots a
  // resync lies between them
  function automatic bit resync_here(input int lane);
    return !f2 && (lane == ((SLOTS > 1) ? 4 : 0));
  endfunction

  task automatic drive_group();
    rx_state_t probe;
    group_t    scratch;
    bit        used    [LANES];
    int        heads;
    next_resync = ($urandom_range(99) < 3);
    probe       = model;
    used        = '{default: 0};
    if (f2) begin
      next_count = $urandom_range(LANES, 1);
      for (int lane = 0; lane < next_count; lane++) used[lane] = 1'b1;
    end else begin
      // One flit, in either slot, or two
      heads = (SLOTS > 1) ? $urandom_range(3, 1) : 1;
      for (int slot = 0; slot < SLOTS; slot++) used[4*slot] = heads[slot];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (next_resync && resync_here(lane)) probe.known = 1'b0;
      if (!used[lane]) continue;
      next_lanes[lane] = random_lane(probe);
      scratch          = '{default: 0};
      step(probe, next_lanes[lane], lane, '1, '1, lsm_rx_session, scratch);
      if (next_lanes[lane].cand) begin
        for (int later = lane + 1; later < LANES; later++) used[later] = 1'b0;
        next_resync = 1'b1;
      end
    end
    rxu_valid_u3  = 1'b1;
    rxu_lanes_u3  = '0;
    rxu_hdr_u3    = '0;
    rxu_crc_ok_u3 = '0;
    rxu_pds_u3    = '0;
    for (int w = 0; w < LANES * BLOCK / 32; w++) rxu_data_u3[w*32+:32] = $urandom;
    for (int lane = 0; lane < LANES; lane++) begin
      if (!used[lane]) continue;
      for (int k = 0; k < (f2 ? 1 : 4); k++) begin
        rxu_lanes_u3[lane+k]        = 1'b1;
        rxu_hdr_u3[16*(lane+k)+:16] = next_lanes[lane].hdr;
        rxu_crc_ok_u3[lane+k]       = next_lanes[lane].crc_ok;
      end
      if (f2) rxu_pds_u3[lane] = next_lanes[lane].cand;
    end
    rxu_resync_u3 = next_resync;
  endtask

  // ==========================================================================
  // Formatter model
  // ==========================================================================
  // The formatter reads G in the cycle it forms a header and reports the send
  // one cycle later, as bkd_txfmt does. A NOP carries the command whether or
  // not anything is pending.
  bit send_next;
  int formed_good;
  int pulse_good;

  always @(negedge lclk) begin
    if (!rst_n) begin
      txf_ack_sent = 1'b0;
      send_next    = 1'b0;
    end else begin
      txf_ack_sent = send_next;
      pulse_good   = formed_good;
      send_next    = ($urandom_range(99) < ack_percent);
      formed_good  = rxs_good_seq;
    end
  end

  // Inputs of the group that was compared, one cycle back
  logic [LANES*BLOCK-1:0] past_data;
  logic [   16*LANES-1:0] past_hdr;

  always @(posedge lclk) begin
    past_data <= rxu_data_u3;
    past_hdr  <= rxu_hdr_u3;
  end

  // Bits of a 256-byte flit byte that reach the protocol layer
  int flit_format;

  function automatic logic [7:0] kept_bits(input int offset);
    int header;
    header = (flit_format == 3) ? 236 : 0;
    if (offset == header) return 8'hC0;
    if (offset == header + 1) return 8'h00;
    if (flit_format <= 4) return (offset >= 242) ? 8'h00 : 8'hFF;
    if (offset == 126 || offset == 127 || offset >= 254) return 8'h00;
    return 8'hFF;
  endfunction

  // ==========================================================================
  // Reference run and compare
  // ==========================================================================
  group_t expect_group;
  bit     expect_valid;
  bit     group_in;
  int     stack_keep_bits;
  int     stack_room_bits;
  int     stack_session_bits;
  int     delivered;
  int     pds_seen;
  int     lost_ack_saves;
  int     multi_ack;
  int     two_flits;

  always @(posedge lclk) begin
    cycle++;
    if (rst_n) reference();
  end

  task automatic reference();
    group_t grp;
    int     acks;
    int     flits;
    grp                = '{default: 0};
    acks               = 0;
    flits              = 0;
    stack_keep_bits    = lsm_rx_keep;
    stack_room_bits    = rxq_room;
    stack_session_bits = lsm_rx_session;
    if (lsm_clear) begin
      model        = '{expect_n: 1, good: 0, last: 0, known: 0, nak: 0, pend: 0};
      expect_valid = 1'b1;
      expect_group = grp;
      return;
    end
    // A resync clears KNOWN ahead of a 256-byte flit, or between two of
    // them, and after the lanes of a Format 2 group, with or without a group
    for (int lane = 0; lane < LANES; lane++) begin
      if (rxu_resync_u3 && resync_here(lane)) model.known = 1'b0;
      if (rxu_valid_u3 && (f2 || lane % 4 == 0)) begin
        lane_t ln;
        if (!rxu_lanes_u3[lane]) continue;
        flits++;
        ln.hdr    = rxu_hdr_u3[16*lane+:16];
        ln.crc_ok = rxu_crc_ok_u3[lane];
        ln.cand   = rxu_pds_u3[lane];
        if (ln.cand && (!retry_on || pds_conditions(ln.hdr, model.expect_n) >= 2)) pds_seen++;
        if (retry_on && ln.crc_ok && !ln.cand && ln.hdr[13]) acks++;
        step(model, ln, lane, stack_keep_bits, stack_room_bits, stack_session_bits, grp);
        if (debug)
          $display(
              "[%0d] lane %0d hdr %h crc %0d cand %0d keep %b room %b: E %0d G %0d L %0d K %0d N %0d",
              cycle,
              lane,
              ln.hdr,
              ln.crc_ok,
              ln.cand,
              stack_keep_bits[1:0],
              stack_room_bits[1:0],
              model.expect_n,
              model.good,
              model.last,
              model.known,
              model.nak
          );
        if (debug)
          $display(
              "      design: known_in %0d stray %b dup %b accept %b resync %0d last %0d",
              u_rxseq.u_decide.rxs_known_chain[0],
              u_rxseq.rxs_stray_of,
              u_rxseq.rxs_dup_of,
              u_rxseq.rxs_accept_of,
              rxu_resync_u3,
              u_rxseq.u_decide.rxs_last_q
          );
      end
    end
    if (f2 && rxu_resync_u3) model.known = 1'b0;
    if (acks > 1) multi_ack++;
    if (!f2 && flits > 1) two_flits++;

    // ACK_PENDING: a set wins, and a sent Ack clears it only when it named
    // the newest good number
    if (grp.pend_set) begin
      model.pend = 1'b1;
    end else if (txf_ack_sent && pulse_good == model.good) begin
      model.pend = 1'b0;
    end else if (txf_ack_sent && model.pend) begin
      lost_ack_saves++;
    end
    expect_group = grp;
    expect_valid = 1'b1;
  endtask

  // The CRC and overflow events and the error header come one lclk after the
  // other results of their group
  group_t        event_group;
  bit            event_valid;
  logic   [15:0] logged_hdr;

  always @(negedge lclk) begin
    if (!rst_n) begin
      event_valid = 1'b0;
      logged_hdr  = 16'h0000;
    end
    if (rst_n && event_valid) compare_events();
    if (rst_n && expect_valid) compare();
    event_group  = expect_group;
    event_valid  = rst_n && expect_valid;
    expect_valid = 1'b0;
  end

  task automatic compare_events();
    check(
        rxs_ce_crc == (retry_on && event_group.crc_bad > 0) &&
          rxs_ue_crc == (!retry_on && event_group.crc_bad > 0),
        "CRC event differs");
    check(
        rxs_ce_overflow == (retry_on && event_group.overflow) &&
            rxs_ue_overflow == (!retry_on && event_group.overflow),
        "overflow event differs");
    if (event_group.err_seen) logged_hdr = event_group.err_hdr;
    check(rxs_err_hdr == logged_hdr, $sformatf(
          "error header %h, expected %h", rxs_err_hdr, logged_hdr));
  endtask

  task automatic compare();
    bit [STACKS-1:0] wr;
    for (int s = 0; s < STACKS; s++) wr[s] = |expect_group.lanes[LANES*s+:LANES];
    check(rxq_wr == wr, $sformatf("rxq_wr %b, expected %b", rxq_wr, wr));
    for (int s = 0; s < STACKS; s++) begin
      if (!wr[s]) continue;
      check(rxq_lanes[LANES*s+:LANES] == expect_group.lanes[LANES*s+:LANES], $sformatf(
            "stack %0d lanes %b, expected %b",
            s,
            rxq_lanes[LANES*s+:LANES],
            expect_group.lanes[LANES*s+:LANES]
            ));
    end
    for (int lane = 0; lane < LANES; lane++) begin
      bit used;
      used = 1'b0;
      for (int s = 0; s < STACKS; s++) used |= expect_group.lanes[LANES*s+lane];
      if (!used) continue;
      if (f2 || lane % 4 == 0) delivered++;
      if (f2) begin
        check(rxq_data[lane*BLOCK+:BLOCK] == past_data[lane*BLOCK+:BLOCK], $sformatf(
              "lane %0d payload differs", lane));
        check(rxq_protid[2*lane+:2] == past_hdr[16*lane+6+:2], $sformatf(
              "lane %0d protocol identifier %0d, expected %0d",
              lane,
              rxq_protid[2*lane+:2],
              past_hdr[16*lane+6+:2]
              ));
      end else begin
        for (int b = 0; b < 64; b++) begin
          logic [7:0] want;
          want = past_data[lane*BLOCK+8*b+:8] & kept_bits(64 * (lane % 4) + b);
          check(rxq_data[lane*BLOCK+8*b+:8] == want, $sformatf(
                "lane %0d byte %0d is %h, expected %h", lane, b, rxq_data[lane*BLOCK+8*b+:8], want
                ));
        end
      end
    end

    check(rxs_ack_valid == expect_group.ack_seen, $sformatf(
          "rxs_ack_valid %0d, expected %0d", rxs_ack_valid, expect_group.ack_seen));
    if (expect_group.ack_seen) begin
      check(rxs_ack_nak == expect_group.ack_nak && rxs_ack_seq == expect_group.ack_number,
            $sformatf(
            "%s %0d passed, expected %s %0d",
            rxs_ack_nak ? "Nak" : "Ack",
            rxs_ack_seq,
            expect_group.ack_nak ? "Nak" : "Ack",
            expect_group.ack_number
            ));
    end
    check(rxs_nak_cnt == expect_group.naks, $sformatf(
          "rxs_nak_cnt %0d, expected %0d", rxs_nak_cnt, expect_group.naks));
    check(rxs_crc_cnt == expect_group.crc_bad, $sformatf(
          "rxs_crc_cnt %0d, expected %0d", rxs_crc_cnt, expect_group.crc_bad));

    check(rxs_expect_seq == 8'(model.expect_n), $sformatf(
          "E %0d, expected %0d", rxs_expect_seq, model.expect_n));
    check(rxs_good_seq == 8'(model.good), $sformatf("G %0d, expected %0d", rxs_good_seq, model.good
          ));
    check(rxs_nak_sched == model.nak, $sformatf(
          "NAK_SCHEDULED %0d, expected %0d", rxs_nak_sched, model.nak));
    check(rxs_ack_pend == (model.pend || model.nak), $sformatf(
          "rxs_ack_pend %0d, expected %0d", rxs_ack_pend, model.pend || model.nak));
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    errors         = 0;
    checks         = 0;
    cycle          = 0;
    delivered      = 0;
    pds_seen       = 0;
    lost_ack_saves = 0;
    multi_ack      = 0;
    two_flits      = 0;
    formed_good    = 0;
    pulse_good     = 0;
    expect_valid   = 1'b0;
    model          = '{expect_n: 1, good: 0, last: 0, known: 0, nak: 0, pend: 0};
    if (!$value$plusargs("NAME=%s", test_name)) test_name = "rxseq";
    if (!$value$plusargs("GROUPS=%d", groups)) groups = 20000;
    if (!$value$plusargs("ROOM_PERCENT=%d", room_percent)) room_percent = 95;
    if (!$value$plusargs("KEEP_PERCENT=%d", keep_percent)) keep_percent = 98;
    if (!$value$plusargs("BAD_PERCENT=%d", bad_percent)) bad_percent = 4;
    if (!$value$plusargs("PDS_PERCENT=%d", pds_percent)) pds_percent = 5;
    if (!$value$plusargs("ACK_PERCENT=%d", ack_percent)) ack_percent = 50;
    f2       = $test$plusargs("F2");
    debug    = $test$plusargs("DEBUG");
    retry_on = !$test$plusargs("RETRY_OFF");

    rst_n    = 1'b0;
    if (!$value$plusargs("FORMAT=%d", flit_format)) flit_format = 6;
    cfg_fmt        = f2 ? BKD_FMT_68B : 3'(flit_format);
    cfg_retry      = retry_on;
    lsm_clear      = 1'b1;
    lsm_rx_keep    = '1;
    lsm_rx_session = '0;
    rxq_room       = '1;
    rxu_valid_u3   = 1'b0;
    rxu_lanes_u3   = '0;
    rxu_data_u3    = '0;
    rxu_hdr_u3     = '0;
    rxu_crc_ok_u3  = '0;
    rxu_resync_u3  = 1'b0;
    rxu_pds_u3     = '0;
    repeat (3) @(negedge lclk);
    rst_n = 1'b1;
    repeat (3) @(negedge lclk);
    lsm_clear = 1'b0;
    @(negedge lclk);

    for (int g = 0; g < groups; g++) begin
      for (int s = 0; s < STACKS; s++) begin
        lsm_rx_keep[s]    = ($urandom_range(99) < keep_percent);
        lsm_rx_session[s] = 1'($urandom);
        rxq_room[s]       = ($urandom_range(99) < room_percent);
      end
      if ($urandom_range(99) < 70) drive_group();
      else begin
        rxu_valid_u3  = 1'b0;
        rxu_lanes_u3  = '0;
        rxu_pds_u3    = '0;
        rxu_resync_u3 = ($urandom_range(99) < 2);
      end
      @(negedge lclk);
    end
    rxu_valid_u3 = 1'b0;
    repeat (4) @(negedge lclk);

    $display("%0d groups, %0d checks, %0d flits delivered, %0d PDS, E %0d", groups, checks,
             delivered, pds_seen, model.expect_n);
    $display("%0d groups with two or more Acks, %0d Acks sent with an older G", multi_ack,
             lost_ack_saves);
    check(delivered > groups / 20, "too few flits delivered to judge the run");
    if (retry_on) check(lost_ack_saves > 0, "no Ack was sent with an older G");
    if (f2 && retry_on) check(pds_seen > 0 && multi_ack > 0, "no PDS or no group with two Acks");
    if (!f2 && SLOTS > 1) begin
      $display("%0d groups with two flits", two_flits);
      check(two_flits > groups / 10, "too few groups with two flits");
      if (retry_on) check(multi_ack > 0, "no group with two Acks");
    end
    if (errors == 0 && checks > 0) begin
      $display("BKD_TEST PASS %s", test_name);
    end else begin
      $error("%0d errors in %0d checks", errors, checks);
      $display("BKD_TEST FAIL %s %0d errors in %0d checks", test_name, errors, checks);
    end
    $finish;
  end

endmodule
