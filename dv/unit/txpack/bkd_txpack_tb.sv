// ============================================================================
// bkd_txpack_tb.sv : packer unit testbench, Format 2 and 256-byte formats
// ============================================================================

module bkd_txpack_tb #(
    parameter int RDI_BYTES = 256
);

  `include "bkd_defs.vh"

  localparam int S = RDI_BYTES / 64;
  localparam int CREDIT_W = (S > 4) ? 4 : 3;
  localparam int LEVEL_W = (S > 4) ? 6 : 5;
  localparam int W = RDI_BYTES * 8;
  localparam int FLIT_BYTES = 68;
  localparam int CLOSE = -1;

  // At 512 bytes an f1 beat reaches the output register one lclk later,
  // through the packer's rotation stage p0
  localparam bit P0 = S > 4;

  // Stall acknowledge bound with rdi_pl_trdy high, in lclk
  localparam int STALL_BOUND = 24;

  // Beats of one 256-byte-format flit
  localparam int FLIT_BEATS = (S < BKD_FLIT_BLOCKS) ? BKD_FLIT_BLOCKS / S : 1;

  // ==========================================================================
  // Design ports
  // ==========================================================================
  logic                        lclk;
  logic                        rst_n;
  logic [                 2:0] cfg_fmt;
  logic                        cfg_run;
  logic                        dp_start;
  logic                        txf_valid_f1;
  logic [               S-1:0] txf_lanes_f1;
  logic [ S*BKD_LANE_BITS-1:0] txf_data_f1;
  logic                        txf_sof_f1;
  logic                        txf_eof_f1;
  logic                        txf_restart_f1;
  logic                        txf_pds_f1;
  logic [                15:0] txf_pds_hdr_f1;
  logic [               S-1:0] txf_hs_f1;
  logic [        CREDIT_W-1:0] txp_credit;
  logic                        txp_need_fill;
  logic                        txp_paused;
  logic                        txp_pause_req;
  logic [         LEVEL_W-1:0] txp_level;
  logic [               S-1:0] par_tx_mask;
  logic [               S-1:0] par_tx_mask_step;
  logic [               S-1:0] par_tx_mask_hold;
  logic                        par_tx_shift;
  logic                        txp_load;
  logic [S*BKD_BLOCK_BITS-1:0] txp_next_data;
  logic [S*BKD_BLOCK_BITS-1:0] par_tx_data;
  logic                        rdi_lp_valid;
  logic [               W-1:0] rdi_lp_data;
  logic [               S-1:0] txp_hs_p1;
  logic                        rdi_pl_trdy;
  logic                        rdi_pl_stallreq;
  logic                        rdi_lp_stallack;

  initial lclk = 1'b0;
  always #1 lclk = ~lclk;

  bkd_txpack #(
      .RDI_BYTES(RDI_BYTES)
  ) u_dut (
      .lclk            (lclk),
      .rst_n           (rst_n),
      .cfg_fmt         (cfg_fmt),
      .cfg_run         (cfg_run),
      .dp_start        (dp_start),
      .txf_valid_f1    (txf_valid_f1),
      .txf_lanes_f1    (txf_lanes_f1),
      .txf_data_f1     (txf_data_f1),
      .txf_sof_f1      (txf_sof_f1),
      .txf_eof_f1      (txf_eof_f1),
      .txf_restart_f1  (txf_restart_f1),
      .txf_pds_f1      (txf_pds_f1),
      .txf_pds_hdr_f1  (txf_pds_hdr_f1),
      .txf_hs_f1       (txf_hs_f1),
      .txp_credit      (txp_credit),
      .txp_need_fill   (txp_need_fill),
      .txp_paused      (txp_paused),
      .txp_pause_req   (txp_pause_req),
      .txp_level       (txp_level),
      .par_tx_mask     (par_tx_mask),
      .par_tx_mask_step(par_tx_mask_step),
      .par_tx_mask_hold(par_tx_mask_hold),
      .par_tx_shift    (par_tx_shift),
      .txp_load        (txp_load),
      .txp_next_data   (txp_next_data),
      .par_tx_data     (par_tx_data),
      .rdi_lp_valid    (rdi_lp_valid),
      .rdi_lp_data     (rdi_lp_data),
      .txp_hs_p1       (txp_hs_p1),
      .rdi_pl_trdy     (rdi_pl_trdy),
      .rdi_pl_stallreq (rdi_pl_stallreq),
      .rdi_lp_stallack (rdi_lp_stallack)
  );

  // ==========================================================================
  // Test settings
  // ==========================================================================
  string  test_name = "txpack";
  string  test = "random";
  int     parity_n = 0;
  int     trdy_percent = 100;
  int     flits_total = 2000;
  int     lane_percent = 100;
  int     restart_percent = 0;
  int     pds_percent = 0;
  int     stray_percent = 0;
  int     stall_percent = 0;
  int     run_drop_percent = 0;
  int     eff_min = 0;
  int     restart_max = -1;
  int     replay_max = -1;
  int     episodes = 0;
  bit     gap_check = 1'b0;
  bit     raw_lanes = 1'b0;
  int     format = 2;
  bit     framed = 1'b0;
  int     pair_percent = 50;
  int     gaps = 0;

  int     errors = 0;
  int     checks = 0;
  longint cycle = 0;

  function automatic void error(string text);
    errors++;
    if (errors <= 20) $display("ERROR at lclk %0d: %s", cycle, text);
  endfunction

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) error(text);
  endfunction

  // ==========================================================================
  // Parity slot model
  // ==========================================================================
  // Slot j = S*k + l is parity when j mod 1025N is at least 1024N
  longint beats_loaded = 0;

  function automatic logic [S-1:0] parity_lanes(longint beat);
    logic [S-1:0] mask = '0;
    if (parity_n != 0) begin
      for (int l = 0; l < S; l++) begin
        longint slot = beat * S + l;
        mask[l] = (slot % (1025 * parity_n)) >= (1024 * parity_n);
      end
    end
    return mask;
  endfunction

  function automatic logic [BKD_BLOCK_BITS-1:0] parity_block(longint beat, int lane);
    logic [BKD_BLOCK_BITS-1:0] value;
    for (int w = 0; w < BKD_BLOCK_BYTES / 4; w++) value[w*32+:32] = {beat[23:0], 4'hc, lane[3:0]};
    return value;
  endfunction

  // ==========================================================================
  // Byte stream model
  // ==========================================================================
  // The pending stream holds flit and header bytes and CLOSE marks where a
  // PDS or restart fill begins. Fill runs to a 64-byte boundary, two more
  // blocks, a multiple of 256 data bytes since dp_run rose, and the end of
  // the beat. The first byte of a handshake NOP carries HS_TAG beside its
  // value, so the model knows the lane that must show txp_hs_p1.
  localparam int HS_TAG = 256;

  int             stream                [$];
  int             fill_phase = 0;
  int             fill_left = 0;
  longint         data_bytes = 0;
  bit             model_running = 1'b0;
  logic   [W-1:0] expected              [$];
  logic   [S-1:0] expected_hs           [$];

  // Restart delay: lclk from a restart beat on f1 to the load of its first flit
  longint         bytes_pushed = 0;
  longint         bytes_popped = 0;
  longint         restart_byte          [$];
  longint         restart_cycle         [$];
  longint         restart_delay_max = 0;

  // Replay start: lclk from the Nak to the load of the replayed flit's first
  // block, counted as the replay proof counts from the Ack/Nak register
  longint         replay_byte           [$];
  longint         replay_nak            [$];
  longint         replay_delay_max = 0;
  int             replays_timed = 0;
  int             closes_ahead_max = 0;
  bit             trdy_force = 1'b0;
  bit             trdy_arm = 1'b0;
  bit             trdy_low = 1'b0;

  function automatic void model_clear();
    stream.delete();
    expected.delete();
    expected_hs.delete();
    restart_byte.delete();
    restart_cycle.delete();
    replay_byte.delete();
    replay_nak.delete();
    trdy_force    = 1'b0;
    trdy_arm      = 1'b0;
    bytes_pushed  = 0;
    bytes_popped  = 0;
    fill_phase    = 0;
    fill_left     = 0;
    data_bytes    = 0;
    model_running = 1'b0;
    beats_loaded  = 0;
  endfunction

  function automatic void fill_advance();
    forever begin
      if (fill_phase == 1 && data_bytes % 64 == 0) begin
        fill_phase = 2;
        fill_left  = 128;
      end else if (fill_phase == 2 && fill_left == 0) begin
        fill_phase = 3;
      end else if (fill_phase == 3 && data_bytes % 256 == 0) begin
        fill_phase = 4;
      end else begin
        break;
      end
    end
  endfunction

  function automatic int next_byte();
    if (fill_phase == 0 && stream.size() != 0 && stream[0] == CLOSE) begin
      void'(stream.pop_front());
      fill_phase = 1;
    end
    fill_advance();
    data_bytes++;
    if (fill_phase == 2) fill_left--;
    if (fill_phase != 0) return 0;
    if (stream.size() == 0) begin
      error("beat loaded without the data to fill it");
      return 0;
    end
    if (restart_byte.size() != 0 && restart_byte[0] == bytes_popped) begin
      if (cycle - restart_cycle[0] > restart_delay_max) begin
        restart_delay_max = cycle - restart_cycle[0];
      end
      void'(restart_byte.pop_front());
      void'(restart_cycle.pop_front());
    end
    if (replay_byte.size() != 0 && replay_byte[0] == bytes_popped) begin
      if (cycle - replay_nak[0] > replay_delay_max) replay_delay_max = cycle - replay_nak[0];
      if (replay_max >= 0) begin
        check(cycle - replay_nak[0] <= replay_max, $sformatf(
              "replay start %0d lclk after the Nak, bound %0d", cycle - replay_nak[0], replay_max));
      end
      void'(replay_byte.pop_front());
      void'(replay_nak.pop_front());
      replays_timed++;
      trdy_force = 1'b0;
    end
    bytes_popped++;
    return stream.pop_front();
  endfunction

  // Whether the stream can supply a full beat with this many data lanes
  function automatic bit beat_ready(int data_lanes);
    int bytes = 0;
    if (fill_phase != 0) return 1'b1;
    if (data_lanes == 0) return stream.size() != 0;
    foreach (stream[i]) begin
      if (stream[i] == CLOSE) return 1'b1;
      bytes++;
      if (bytes >= 64 * data_lanes) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [W-1:0] model_beat(logic [S-1:0] mask, longint beat,
                                              output logic [S-1:0] tag);
    logic [W-1:0] value;
    int           item;
    tag = '0;
    for (int l = 0; l < S; l++) begin
      if (mask[l]) begin
        value[l*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] = parity_block(beat, l);
      end else begin
        for (int b = 0; b < BKD_BLOCK_BYTES; b++) begin
          item = next_byte();
          if (item >= HS_TAG) tag[l] = 1'b1;
          value[(l*BKD_BLOCK_BYTES+b)*8+:8] = 8'(item);
        end
      end
    end
    fill_advance();
    if (fill_phase == 4) fill_phase = 0;
    return value;
  endfunction

  function automatic int mask_data_lanes(logic [S-1:0] mask);
    int count = 0;
    for (int l = 0; l < S; l++) count += !mask[l];
    return count;
  endfunction

  // ==========================================================================
  // Arbiter model
  // ==========================================================================
  typedef struct {
    bit                         valid;
    int                         lanes;
    bit                         restart;
    bit                         pds;
    logic [15:0]                pds_hdr;
    logic [S*BKD_LANE_BITS-1:0] data;
    logic [S-1:0]               hs;
    bit                         timed;
    longint                     nak;
    bit                         first;
    bit                         last;
  } beat_t;

  beat_t  choice_beat;
  beat_t  a1_beat;
  beat_t  f1_beat;
  beat_t  p0_beat;
  bit     arb_running = 1'b0;
  int     flits_sent = 0;
  int     flits_left = 0;
  bit     source_on = 1'b0;
  int     credit_overrun = 0;
  longint window_start = -1;
  longint window_end = -1;
  int     window_flits = 0;
  int     flit_serial = 0;
  int     hs_flits = 0;
  int     hs_tags_seen = 0;

  // Sparse source and replay request
  int     sparse_period = 0;
  int     credit_turn = 0;
  bit     nak_request = 1'b0;
  int     stall_pulses = 0;
  bit     replay_wait = 1'b0;
  longint replay_nak_cycle = 0;

  function automatic beat_t idle_beat();
    beat_t value;
    value.valid   = 1'b0;
    value.lanes   = 0;
    value.restart = 1'b0;
    value.pds     = 1'b0;
    value.pds_hdr = '0;
    value.data    = '0;
    value.hs      = '0;
    value.timed   = 1'b0;
    value.nak     = 0;
    value.first   = 1'b0;
    value.last    = 1'b0;
    return value;
  endfunction

  function automatic logic [15:0] random_pds_header();
    logic [15:0] value = 16'($urandom);
    value[4]     = 1'b1;
    value[7:5]   = 3'b000;
    value[15:12] = 4'b1100;
    return value;
  endfunction

  // Formats 4 to 6 at 256 and 512 bytes: whole 256-byte flits, one or two a
  // beat at 512 bytes. A beat's lanes count blocks. While the packer asks for
  // fill, NOP flits fill each beat to its credit, as the arbiter does. A lone
  // flit at 512 bytes is paired with a NOP flit in the same beat for
  // pair_percent of the beats.
  longint framed_sent = 0;
  int     nop_flits = 0;
  int     lone_flits = 0;

  // Below 256 bytes a flit takes FLIT_BEATS beats. Its first beat needs
  // credit and the others follow in the next cycles without it, as the
  // arbiter reserves room for the whole flit with the first grant.
  int     flit_beats_left = 0;

  function automatic beat_t framed_beat(int credit);
    beat_t value = idle_beat();
    bit    want;
    if (!cfg_run) begin
      flit_beats_left = 0;
      return value;
    end
    if (flit_beats_left == 0) begin
      if (credit != S) return value;
      want = source_on && flits_left > 0 && ($urandom_range(99) < lane_percent);
      if (!want && !txp_need_fill) return value;
      value.first      = 1'b1;
      value.data[15:0] = {4'h0, 4'(flit_serial), 4'h6, 4'(flit_serial >> 4)};
      if ((flit_serial % 23 == 7) || (!want && flit_serial % 5 == 2)) begin
        value.hs[0]      = 1'b1;
        value.data[15:0] = {4'h0, 4'(flit_serial), 4'h2, 4'(flit_serial >> 4)};
        hs_flits++;
      end
      flit_serial++;
      if (want) begin
        flits_left--;
        flits_sent++;
      end else begin
        nop_flits++;
      end
      flit_beats_left = FLIT_BEATS;
    end
    for (int l = 0; l < S; l++) begin
      for (int w = (value.first && l == 0) ? 1 : 0; w < 16; w++) begin
        value.data[l*BKD_LANE_BITS+w*32+:32] = $urandom;
      end
    end
    flit_beats_left--;
    value.last  = flit_beats_left == 0;
    value.lanes = S;
    value.valid = 1'b1;
    framed_sent += S;
    return value;
  endfunction

  function automatic beat_t framed_choice(int credit);
    beat_t value = idle_beat();
    int    slots = credit / BKD_FLIT_BLOCKS;
    int    want = 0;
    int    nops = 0;
    if (S < BKD_FLIT_BLOCKS) return framed_beat(credit);
    if (!cfg_run || slots == 0) return value;
    if (source_on && flits_left > 0 && ($urandom_range(99) < lane_percent)) begin
      want = (lane_percent == 100) ? slots : $urandom_range(slots, 1);
      if (want > flits_left) want = flits_left;
    end
    if (txp_need_fill) begin
      nops = slots - want;
    end else if (want == 1 && slots == 2) begin
      if ($urandom_range(99) < pair_percent) nops = 1;
      else lone_flits++;
    end
    value.lanes = (want + nops) * BKD_FLIT_BLOCKS;
    value.valid = value.lanes != 0;
    for (int f = 0; f < want + nops; f++) begin
      for (int l = f * BKD_FLIT_BLOCKS; l < (f + 1) * BKD_FLIT_BLOCKS; l++) begin
        for (int w = 0; w < 16; w++) value.data[l*BKD_LANE_BITS+w*32+:32] = $urandom;
      end

      // Header in byte 0 of the first block: a payload header has a protocol
      // identifier, and a handshake NOP a marked header with the tag
      value.data[f*BKD_FLIT_BLOCKS*BKD_LANE_BITS+:16] = {
        4'h0, 4'(flit_serial), 4'h6, 4'(flit_serial >> 4)
      };
      if ((flit_serial % 23 == 7) || (f >= want && flit_serial % 5 == 2)) begin
        value.hs[f*BKD_FLIT_BLOCKS] = 1'b1;
        value.data[f*BKD_FLIT_BLOCKS*BKD_LANE_BITS+:16] = {
          4'h0, 4'(flit_serial), 4'h2, 4'(flit_serial >> 4)
        };
        hs_flits++;
      end
      flit_serial++;
    end
    value.first = 1'b1;
    value.last  = 1'b1;
    nop_flits += nops;
    framed_sent += value.lanes;
    flits_left -= want;
    flits_sent += want;
    return value;
  endfunction

  function automatic beat_t arbiter_choice(int credit, bit pause);
    beat_t value = idle_beat();
    if (framed) return framed_choice(credit);
    bit sparse_skip;
    int source_lanes = 0;
    if (!cfg_run) return value;
    if (pause) begin
      if (arb_running || ($urandom_range(99) < stray_percent)) begin
        value.valid   = 1'b1;
        value.pds     = 1'b1;
        value.pds_hdr = random_pds_header();
        arb_running   = 1'b0;
      end
      return value;
    end
    if (credit == 0) begin
      // The arbiter closes a stream that runs short while credit is withheld
      if (arb_running && (int'(txp_level) + a1_beat.lanes + f1_beat.lanes < 3 * S)) begin
        value.valid   = 1'b1;
        value.pds     = 1'b1;
        value.pds_hdr = random_pds_header();
        arb_running   = 1'b0;
      end
      return value;
    end

    // Replay: no new flits while it is read, then a restart beat of replayed
    // flits in the first credit cycle from two lclk after the Nak
    if (replay_wait) begin
      if (cycle >= replay_nak_cycle + 2) begin
        value.restart = 1'b1;
        value.lanes   = credit;
        source_lanes  = credit;
        value.timed   = 1'b1;
        value.nak     = replay_nak_cycle;
        replay_wait   = 1'b0;
        arb_running   = 1'b1;
      end else begin
        // The arbiter holds the PDS back while the replay is read, unless
        // the packer could run dry
        value.pds = arb_running && (int'(txp_level) + a1_beat.lanes + f1_beat.lanes < 3 * S);
      end
    end else begin
      credit_turn++;
      sparse_skip = (sparse_period != 0) && (credit_turn % sparse_period != 0);
      if (source_on && flits_left > 0 && !sparse_skip && ($urandom_range(99) < lane_percent)) begin
        value.lanes = (lane_percent == 100) ? credit : $urandom_range(credit, 1);
        if (value.lanes > flits_left) value.lanes = flits_left;
      end
      source_lanes = value.lanes;

      // As the arbiter does, a beat with a lane is filled to its credit with
      // NOP flits while the packer could run dry
      if (!raw_lanes && value.lanes != 0 &&
          (int'(txp_level) + a1_beat.lanes + f1_beat.lanes + 1 < 3 * S)) begin
        value.lanes = credit;
      end
      value.restart = $urandom_range(99) < restart_percent;
      if (value.restart) arb_running = 1'b0;
      if (value.lanes != 0) arb_running = 1'b1;
      value.pds = arb_running && ((value.lanes == 0) || ($urandom_range(99) < pds_percent));
      if (!value.pds && !arb_running && value.lanes == 0 && ($urandom_range(
              99
          ) < stray_percent)) begin
        value.pds = 1'b1;
      end
    end
    if (value.pds) begin
      value.pds_hdr = random_pds_header();
      arb_running   = 1'b0;
    end
    value.valid = value.lanes != 0 || value.restart || value.pds;
    for (int l = 0; l < value.lanes; l++) begin
      for (int w = 0; w < FLIT_BYTES / 4; w++) value.data[l*BKD_LANE_BITS+w*32+:32] = $urandom;
      value.data[l*BKD_LANE_BITS+:16]    = 16'(flit_serial) | 16'h0001;
      value.data[l*BKD_LANE_BITS+16+:16] = 16'(flit_serial >> 16);

      // Every eleventh flit is a handshake NOP with a marked header. Every
      // third other flit carries the same header pattern in a payload word,
      // which must not take the tag.
      if (flit_serial % 11 == 5) begin
        value.hs[l]                     = 1'b1;
        value.data[l*BKD_LANE_BITS+:16] = {4'h0, 4'(flit_serial), 4'h2, 4'(flit_serial >> 4)};
        hs_flits++;
      end else if (flit_serial % 3 == 0) begin
        value.data[l*BKD_LANE_BITS+32*(1+flit_serial%16)+:16] = {
          4'h0, 4'(flit_serial), 4'h2, 4'(flit_serial >> 4)
        };
      end
      flit_serial++;
    end
    for (int l = value.lanes; l < S; l++) begin
      for (int w = 0; w < FLIT_BYTES / 4; w++) value.data[l*BKD_LANE_BITS+w*32+:32] = $urandom;
    end
    flits_left -= source_lanes;
    flits_sent += source_lanes;
    return value;
  endfunction

  // Stream bytes of one f1 beat
  int     restart_closes = 0;
  int     pds_closes = 0;
  int     parity_slots = 0;
  longint beats_total = 0;

  function automatic void model_append(beat_t value, longint on_f1);
    if (value.restart && model_running) begin
      stream.push_back(CLOSE);
      model_running = 1'b0;
      restart_closes++;
      if (value.lanes != 0) begin
        restart_byte.push_back(bytes_pushed);
        restart_cycle.push_back(on_f1);
      end
    end
    if (value.timed) begin
      int closes = (fill_phase != 0) ? 1 : 0;
      foreach (stream[i]) closes += (stream[i] == CLOSE) ? 1 : 0;
      if (closes > closes_ahead_max) closes_ahead_max = closes;
      replay_byte.push_back(bytes_pushed);
      replay_nak.push_back(value.nak);
    end
    for (int l = 0; l < value.lanes; l++) begin
      for (int b = 0; b < (framed ? BKD_BLOCK_BYTES : FLIT_BYTES); b++) begin
        stream.push_back(
            int'(value.data[l*BKD_LANE_BITS+b*8+:8]) + ((b == 0 && value.hs[l]) ? HS_TAG : 0));
        bytes_pushed++;
      end
      model_running = 1'b1;
    end
    if (value.pds && model_running) begin
      stream.push_back(int'(value.pds_hdr[7:0]));
      stream.push_back(int'(value.pds_hdr[15:8]));
      stream.push_back(0);
      stream.push_back(0);
      stream.push_back(CLOSE);
      bytes_pushed += 4;
      model_running = 1'b0;
      pds_closes++;
    end
  endfunction

  // ==========================================================================
  // Drive, at the falling edge
  // ==========================================================================
  int credit_seen;
  int stall_wait = 0;
  int stall_max = 0;
  int stall_episodes = 0;
  int stall_hold = 0;
  int stall_limit = 2000;
  int run_gap = 0;

  task automatic drive_f1(beat_t value);
    txf_valid_f1 = value.valid && cfg_run;
    txf_lanes_f1 = '0;
    for (int l = 0; l < value.lanes; l++) txf_lanes_f1[l] = 1'b1;
    txf_data_f1    = value.data;
    txf_restart_f1 = value.restart;
    txf_pds_f1     = value.pds;
    txf_pds_hdr_f1 = value.pds_hdr;
    txf_hs_f1      = cfg_run ? value.hs : '0;
    txf_sof_f1     = 1'b1;
    txf_eof_f1     = 1'b1;
    if (framed) begin
      txf_restart_f1 = 1'b0;
      txf_pds_f1     = 1'b0;
      txf_sof_f1     = value.first;
      txf_eof_f1     = value.last;
    end
  endtask

  always @(negedge lclk) begin
    if (rst_n) begin
      // Credit seen now governs the beat on f1 two cycles later
      credit_seen = int'(txp_credit);
      f1_beat     = a1_beat;
      a1_beat     = choice_beat;
      if (nak_request && cfg_run) begin
        nak_request      = 1'b0;
        replay_wait      = 1'b1;
        replay_nak_cycle = cycle;
        trdy_arm         = 1'b1;
      end
      choice_beat = arbiter_choice(credit_seen, txp_pause_req);
      if (!cfg_run) begin
        choice_beat = idle_beat();
        a1_beat     = idle_beat();
        f1_beat     = idle_beat();
      end
      drive_f1(f1_beat);
      par_tx_mask      = parity_lanes(beats_loaded);
      par_tx_mask_step = parity_lanes(beats_loaded + 1);
      par_tx_mask_hold = parity_lanes(beats_loaded);
      for (int l = 0; l < S; l++) begin
        par_tx_data[l*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] = parity_block(beats_loaded, l);
      end
      rdi_pl_trdy = trdy_force || (!trdy_low && ($urandom_range(99) < trdy_percent));

      // Short stall requests, dropped before their acknowledge, make the
      // arbiter close the stream with a PDS
      if (test == "nak_sparse") begin
        case (stall_pulses)
          1:       rdi_pl_stallreq = !trdy_force && ($urandom_range(1) == 0);
          2:       rdi_pl_stallreq = !trdy_force && !rdi_pl_stallreq;
          default: rdi_pl_stallreq = 1'b0;
        endcase
      end

      // As in the replay proof, the PHY is free in the cycle of the Nak
      trdy_force = trdy_force || trdy_arm;
      trdy_arm   = 1'b0;
    end
  end

  // ==========================================================================
  // Check, at the rising edge
  // ==========================================================================
  logic   [       S-1:0] load_mask;
  longint                data_blocks_loaded = 0;
  bit                    load_ready;
  logic   [       W-1:0] want;
  logic   [       S-1:0] want_hs;
  logic   [       S-1:0] load_hs;
  logic   [CREDIT_W-1:0] txp_credit_d1;
  logic   [CREDIT_W-1:0] txp_credit_d2;
  logic                  stallreq_d1;
  logic                  stallack_d1;
  logic                  run_d1;
  logic                  pause_d1;

  // Stall bound in the 256-byte formats. A pause point is a flit boundary on
  // f1 while the request is up. Where parity cannot move the grid, no credit
  // may follow the request. The RDI then sends at most the beats on their way
  // at the request, the rest of the flit in progress and one flit started by
  // the credit already given. Counted in lclk with rdi_pl_trdy high, the
  // acknowledge comes within one flit time, the two beats in flight and the
  // request and acknowledge registers, however full rdi_pl_trdy backpressure
  // has left the packer.
  localparam int TRDY_BOUND = FLIT_BEATS + 4;
  longint f1_blocks = 0;
  bit     bound_watch = 1'b0;
  bit     bound_pause = 1'b0;
  bit     bound_aligned = 1'b0;
  longint bound_loaded = 0;
  int     bound_on_way = 0;
  int     bound_sent = 0;
  int     bound_trdy = 0;
  int     bound_trdy_max = 0;
  int     trdy_bounds = 0;
  int     bound_checked = 0;
  int     bound_skipped = 0;
  int     bound_margin = 0;
  int     pause_points = 0;

  always @(posedge lclk) begin
    txp_credit_d1 <= txp_credit;
    txp_credit_d2 <= txp_credit_d1;
    stallreq_d1   <= rdi_pl_stallreq;
    stallack_d1   <= rdi_lp_stallack;
    run_d1        <= cfg_run;
    pause_d1      <= rdi_pl_stallreq && cfg_run;
  end

  always @(posedge lclk) begin
    if (rst_n) begin
      cycle++;
      if (P0) begin
        if (cfg_run && p0_beat.valid) model_append(p0_beat, cycle - 1);
        p0_beat = (cfg_run && txf_valid_f1) ? f1_beat : idle_beat();
      end else if (cfg_run && txf_valid_f1) begin
        model_append(f1_beat, cycle);
        if (framed) f1_blocks += f1_beat.lanes;
      end

      // Credit limit, one grant to one beat or to one flit below 256 bytes
      if (cfg_run && txf_valid_f1 && (f1_beat.lanes > 0) && (!framed || f1_beat.first)) begin
        check(txp_credit_d2 >= f1_beat.lanes, $sformatf(
              "beat of %0d lanes on credit %0d", f1_beat.lanes, txp_credit_d2));
      end

      // RDI transfer
      if (rdi_lp_valid && rdi_pl_trdy) begin
        if (expected.size() == 0) begin
          error("RDI beat with no beat expected");
        end else begin
          want    = expected.pop_front();
          want_hs = expected_hs.pop_front();
          check(txp_hs_p1 === want_hs, $sformatf(
                "txp_hs_p1 %b, handshake NOP headers in lanes %b", txp_hs_p1, want_hs));
          hs_tags_seen += $countones(txp_hs_p1);
          checks++;
          if (want !== rdi_lp_data) begin
            for (int b = 0; b < RDI_BYTES; b++) begin
              if (want[b*8+:8] !== rdi_lp_data[b*8+:8]) begin
                error($sformatf(
                      "RDI byte %0d is %02h, expected %02h", b, rdi_lp_data[b*8+:8], want[b*8+:8]));
                break;
              end
            end
          end
        end
      end

      // Beat load: full, and never withheld
      load_mask = parity_lanes(beats_loaded);
      if (cfg_run && (!rdi_lp_valid || rdi_pl_trdy)) begin
        load_ready = beat_ready(mask_data_lanes(load_mask));
        check(txp_load == load_ready, $sformatf(
              "txp_load %0d with the model %0s a beat (%0d bytes pending, fill phase %0d)",
              txp_load,
              load_ready ? "ready for" : "short of",
              stream.size(),
              fill_phase
              ));

        // A running stream with no beat to send pauses without a PDS, and
        // a 256-byte-format stream pauses only at a flit boundary
        if (framed) begin
          if (!txp_load) begin
            check(data_blocks_loaded % BKD_FLIT_BLOCKS == 0, $sformatf(
                  "pause after %0d data blocks, inside a flit", data_blocks_loaded));
          end
        end else if (!txp_load && (model_running || stream.size() != 0 || fill_phase != 0)) begin
          gaps++;
          if (gap_check) error("rdi_lp_valid falls inside a running stream");
        end
      end
      if (txp_load) begin
        expected.push_back(model_beat(load_mask, beats_loaded, load_hs));
        expected_hs.push_back(load_hs);
        beats_loaded++;
        beats_total++;
        data_blocks_loaded += mask_data_lanes(load_mask);
        parity_slots += S - mask_data_lanes(load_mask);
      end

      // Stall handshake
      if (rdi_lp_stallack) begin
        check(!framed || data_blocks_loaded % BKD_FLIT_BLOCKS == 0, "stallack inside a flit");
        check(!rdi_lp_valid, "rdi_lp_valid with rdi_lp_stallack");
        check(stallreq_d1, "stallack without a request in the cycle before");
      end
      if (stallreq_d1 && stallack_d1) begin
        check(rdi_lp_stallack, "stallack fell while the request stayed");
      end
      if (stallreq_d1 && !run_d1) begin
        check(rdi_lp_stallack, "no stallack in the lclk after a request to a stopped transmitter");
      end
      if (rdi_lp_stallack) begin
        check(
            stream.size() == 0 && fill_phase == 0 && expected.size() == 0 &&
                  !(p0_beat.valid && (p0_beat.lanes != 0 || p0_beat.restart)),
            "stallack with stream bytes pending");
      end
      if (cfg_run && !framed) begin
        check(txp_pause_req == pause_d1, "txp_pause_req timing");
        check(txp_need_fill == 1'b0, "txp_need_fill in Format 2");
      end
      if (cfg_run && framed) begin
        check(txp_pause_req == 1'b0, "txp_pause_req outside Format 2");
        check(
            txp_credit == 0 || txp_credit == S ||
                  (S > BKD_FLIT_BLOCKS && txp_credit == BKD_FLIT_BLOCKS),
            $sformatf("credit %0d", txp_credit));
      end

      if (framed && !P0) stall_bound_step();

      // Run drop clears every stream state
      if (!cfg_run) begin
        model_clear();
        data_blocks_loaded = 0;
        framed_sent        = 0;
        f1_blocks          = 0;
        p0_beat            = idle_beat();
        arb_running        = 1'b0;
      end

      // Throughput window
      if (window_start >= 0 && window_end < 0 && txf_valid_f1) window_flits += f1_beat.lanes;
    end
  end

  function automatic void stall_bound_step();
    int bound;
    bit clear;
    if (!cfg_run || !rdi_pl_stallreq) begin
      bound_watch = 1'b0;
      bound_pause = 1'b0;
      return;
    end

    // Credit seen now was given in the cycle after the pause point
    if (bound_pause) begin
      check(txp_credit == 0, $sformatf(
            "credit %0d after a pause point under a stall request", txp_credit));
    end

    if (!stallreq_d1) begin
      bound_watch = 1'b1;
      bound_sent = 0;
      bound_trdy = 0;
      bound_loaded = data_blocks_loaded;
      bound_on_way  = expected.size() + (stream.size() / 64 + S - 1) / S + int'(a1_beat.valid) +
          int'(choice_beat.valid);
      bound_aligned = (data_blocks_loaded % S == 0) && ((stream.size() / 64) % S == 0);
    end else if (bound_watch) begin
      if (rdi_lp_valid && rdi_pl_trdy) bound_sent++;
    end
    if (bound_watch && !rdi_lp_stallack && rdi_pl_trdy) bound_trdy++;

    if (!par_tx_shift && !bound_pause && f1_blocks % BKD_FLIT_BLOCKS == 0) begin
      bound_pause = 1'b1;
      pause_points++;
    end

    if (bound_watch && rdi_lp_stallack) begin
      bound = bound_on_way + 2 * FLIT_BEATS;
      // With parity moving the grid, the bound holds only where the stream
      // stayed clear of every multiple of 1024 data blocks
      clear = (bound_loaded % 1024 != 0) && (bound_loaded / 1024 == data_blocks_loaded / 1024);
      if (!par_tx_shift || (bound_aligned && clear)) begin
        check(bound_sent <= bound, $sformatf(
              "%0d beats sent between the stall request and its acknowledge, bound %0d",
              bound_sent,
              bound
              ));
        if (bound - bound_sent > bound_margin) bound_margin = bound - bound_sent;
        if (!par_tx_shift) begin
          check(bound_trdy <= TRDY_BOUND, $sformatf(
                "stall acknowledge after %0d lclk with rdi_pl_trdy high, bound %0d",
                bound_trdy,
                TRDY_BOUND
                ));
          if (bound_trdy > bound_trdy_max) bound_trdy_max = bound_trdy;
          trdy_bounds++;
        end
        bound_checked++;
      end else begin
        bound_skipped++;
      end
      bound_watch = 1'b0;
    end
  endfunction

  // ==========================================================================
  // Sequences
  // ==========================================================================
  task automatic clocks(int count);
    repeat (count) @(negedge lclk);
  endtask

  task automatic start_run();
    @(negedge lclk);
    cfg_run  = 1'b1;
    dp_start = 1'b1;
    @(negedge lclk);
    dp_start = 1'b0;
  endtask

  task automatic stop_run();
    @(negedge lclk);
    cfg_run  = 1'b0;
    dp_start = 1'b0;
    clocks(2);
  endtask

  // Stop the source and wait until the stream is closed and sent
  task automatic drain(int limit);
    int waited = 0;
    source_on = 1'b0;
    while (waited < limit && !(txp_paused && expected.size() == 0 && stream.size() == 0 &&
                               fill_phase == 0 && !arb_running && !choice_beat.valid &&
                               !a1_beat.valid && !f1_beat.valid && !p0_beat.valid)) begin
      clocks(1);
      waited++;
    end
    check(waited < limit, $sformatf("stream not drained in %0d lclk", limit));
    check(txp_paused, "txp_paused low after the drain");
  endtask

  // Stall requests at random points of the stream
  task automatic stall_episode();
    int waited = 0;
    int early = $urandom_range(99) < 20;
    @(negedge lclk);
    if (test == "stall_bound") trdy_percent = $urandom_range(60, 30);
    rdi_pl_stallreq = 1'b1;
    stall_episodes++;
    if (early) begin
      clocks($urandom_range(3, 1));
      rdi_pl_stallreq = 1'b0;
      return;
    end
    while (!rdi_lp_stallack && waited < stall_limit) begin
      clocks(1);
      waited++;
    end
    check(rdi_lp_stallack, "no stallack");
    if (waited > stall_max) stall_max = waited;
    if (trdy_percent == 100) begin
      check(waited <= STALL_BOUND, $sformatf("stallack after %0d lclk", waited));
    end
    clocks($urandom_range(5, 1));
    rdi_pl_stallreq = 1'b0;
    @(posedge lclk);
    @(posedge lclk);
    check(!rdi_lp_stallack, "stallack one cycle after the request fell");
  endtask

  task automatic run_traffic(int flits);
    longint start_cycle = cycle;
    flits_left = flits;
    source_on  = 1'b1;
    while (flits_left > 0 && cycle - start_cycle < 40 * flits + 1000) begin
      clocks(1);
      if (stall_percent != 0 && ($urandom_range(999) < stall_percent)) stall_episode();
      if (run_drop_percent != 0 && ($urandom_range(999) < run_drop_percent)) begin
        stop_run();
        clocks($urandom_range(4, 1));
        start_run();
      end
    end
    check(flits_left == 0, $sformatf("%0d flits never got credit", flits_left));
  endtask

  // Saturated: every credit used, throughput over the middle of the run
  task automatic test_saturated();
    longint first_cycle;
    longint last_cycle;
    flits_left = 32'h7fff_ffff;
    source_on  = 1'b1;
    clocks(200);
    first_cycle  = cycle;
    window_start = cycle;
    clocks(flits_total / S);
    window_end = cycle;
    last_cycle = cycle;
    begin
      real rate = real'(window_flits) / real'(last_cycle - first_cycle);
      real eff = 100.0 * rate * 64.0 / real'(RDI_BYTES);
      $display("credit-limited throughput %0.4f flits per lclk, payload efficiency %0.2f%%", rate,
               eff);
      if (eff_min != 0) begin
        check(eff >= real'(eff_min), $sformatf("efficiency %0.2f%% below %0d%%", eff, eff_min));
      end
    end
  endtask

  // Nak behind sparse traffic: a flit in every first to third credit cycle
  // and short stall requests, so that PDS closing entries gather in the
  // residue. rdi_pl_trdy is low at random up to the Nak and high from the
  // next lclk until the replay's first block loads, with no stall request.
  task automatic test_nak_sparse();
    int waited;
    flits_left = 32'h7fff_ffff;
    for (int episode = 0; episode < episodes; episode++) begin
      sparse_period = $urandom_range(3, 1);
      trdy_percent  = ($urandom_range(2) == 0) ? 100 : $urandom_range(70, 30);
      stall_pulses  = $urandom_range(2);
      source_on     = 1'b1;
      clocks($urandom_range(24, 3));

      // The residue grows while the PHY holds its beats just before the Nak
      trdy_low = 1'b1;
      clocks($urandom_range(6));
      nak_request = 1'b1;
      clocks(1);
      trdy_low = 1'b0;
      waited   = 0;
      while (replays_timed <= episode && waited < 200) begin
        clocks(1);
        waited++;
      end
      check(replays_timed > episode, "replayed flit never loaded");
      clocks($urandom_range(6));
      if ($urandom_range(1) == 0) begin
        source_on = 1'b0;
        clocks($urandom_range(12, 2));
      end
    end
    trdy_percent = 100;
    stall_pulses = 0;
    flits_left   = 0;
  endtask

  // Stall requests while the stream idles at each flit position of the last
  // blocks ahead of a parity window end. A stream that may not pause there
  // must run on with NOP flits, so it is acknowledged wherever it idles.
  localparam int WINDOW_BLOCKS = 1024;
  localparam int WINDOW_SWEEP = 128;
  localparam int WINDOW_STEPS = (WINDOW_SWEEP + 32) / BKD_FLIT_BLOCKS;
  int late_stalls = 0;
  int late_position_max = -1;

  task automatic idle_stall();
    int waited = 0;
    @(negedge lclk);
    rdi_pl_stallreq = 1'b1;
    stall_episodes++;
    while (!rdi_lp_stallack && waited < stall_limit) begin
      clocks(1);
      waited++;
    end
    check(rdi_lp_stallack, $sformatf(
          "no stallack with the stream idle at block %0d of the window",
          data_blocks_loaded % WINDOW_BLOCKS
          ));
    check(waited <= STALL_BOUND, $sformatf("stallack of an idle stream after %0d lclk", waited));
    if (waited > stall_max) stall_max = waited;
    clocks($urandom_range(5, 1));
    rdi_pl_stallreq = 1'b0;
    clocks(2);
  endtask

  task automatic test_stall_window();
    int target;
    int position;
    int blocks;
    int waited;
    for (int step = 0; step < WINDOW_STEPS; step++) begin
      // Run to the target, or round to the next window where it has passed.
      // The last targets lie just behind the window end.
      target     = (WINDOW_BLOCKS - WINDOW_SWEEP + step * BKD_FLIT_BLOCKS) % WINDOW_BLOCKS;
      position   = int'(data_blocks_loaded % WINDOW_BLOCKS);
      blocks     = (target - position + WINDOW_BLOCKS) % WINDOW_BLOCKS;
      flits_left = framed ? blocks / BKD_FLIT_BLOCKS : blocks * BKD_BLOCK_BYTES / FLIT_BYTES;
      source_on  = 1'b1;
      waited     = 0;
      while (flits_left > 0 && waited < 4 * WINDOW_BLOCKS) begin
        clocks(1);
        waited++;
      end
      check(flits_left == 0, $sformatf("%0d flits never got credit", flits_left));
      drain(8 * WINDOW_BLOCKS);

      position = int'(data_blocks_loaded % WINDOW_BLOCKS);
      if (position >= WINDOW_BLOCKS - WINDOW_SWEEP) late_stalls++;
      if (position > late_position_max) late_position_max = position;
      idle_stall();
    end
  endtask

  // Stall requests from three lclk before the start of the transmitter to
  // one lclk after it, each held for a while and followed by traffic. An
  // acknowledge given to the stopped transmitter must stay through its start.
  localparam int START_OFFSETS = 5;
  int start_held = 0;
  int start_acked = 0;

  task automatic test_stall_start();
    int offset;
    int request_at;
    int run_at;
    int waited;
    for (int episode = 0; episode < episodes; episode++) begin
      drain(4000);
      stop_run();
      offset     = episode % START_OFFSETS - 3;
      request_at = (offset > 0) ? offset : 0;
      run_at     = (offset < 0) ? -offset : 0;
      for (int step = 0; step <= request_at || step <= run_at; step++) begin
        @(negedge lclk);
        dp_start = 1'b0;
        if (step == request_at) begin
          rdi_pl_stallreq = 1'b1;
          stall_episodes++;
        end
        if (step == run_at) begin
          if (rdi_lp_stallack) start_held++;
          cfg_run  = 1'b1;
          dp_start = 1'b1;
        end
      end
      clocks(1);
      dp_start = 1'b0;

      waited   = 0;
      while (!rdi_lp_stallack && waited < STALL_BOUND) begin
        clocks(1);
        waited++;
      end
      check(rdi_lp_stallack, $sformatf(
            "no stallack with the request %0d lclk from the start", offset));
      if (rdi_lp_stallack) start_acked++;
      clocks($urandom_range(12, 3));
      rdi_pl_stallreq = 1'b0;
      clocks(2);
      check(!rdi_lp_stallack, "stallack one cycle after the request fell");

      run_traffic($urandom_range(60, 20));
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin : main
    void'($value$plusargs("NAME=%s", test_name));
    void'($value$plusargs("TEST=%s", test));
    void'($value$plusargs("PARITY_N=%d", parity_n));
    void'($value$plusargs("TRDY_PCT=%d", trdy_percent));
    void'($value$plusargs("FLITS=%d", flits_total));
    void'($value$plusargs("EFF_MIN=%d", eff_min));
    void'($value$plusargs("RESTART_MAX=%d", restart_max));
    void'($value$plusargs("REPLAY_MAX=%d", replay_max));
    void'($value$plusargs("EPISODES=%d", episodes));
    gap_check = $test$plusargs("GAP_CHECK");
    void'($value$plusargs("FORMAT=%d", format));
    void'($value$plusargs("PAIR_PCT=%d", pair_percent));
    framed    = format != 2;
    raw_lanes = $test$plusargs("RAW_LANES");

    case (test)
      "saturated": begin
        lane_percent = 100;
      end
      "random": begin
        lane_percent    = 70;
        restart_percent = 3;
        pds_percent     = 5;
        stray_percent   = 5;
      end
      "restart": begin
        lane_percent    = 100;
        restart_percent = 2;
        pds_percent     = 1;
      end
      "stall_full": begin
        lane_percent    = 100;
        restart_percent = 2;
        stall_percent   = 10;
      end
      "stall": begin
        lane_percent    = 85;
        restart_percent = 2;
        pds_percent     = 2;
        stray_percent   = 5;
        stall_percent   = 10;
      end
      "nak_sparse": begin
        lane_percent = 100;
      end
      "stall_bound": begin
        lane_percent  = 100;
        stall_percent = 10;
        trdy_percent  = $urandom_range(60, 30);
        stall_limit   = 40000;
      end
      "stall_window": begin
        lane_percent = 100;
      end
      "stall_start": begin
        lane_percent    = 85;
        restart_percent = 2;
        pds_percent     = 2;
        stray_percent   = 5;
      end
      "rundrop": begin
        lane_percent     = 80;
        restart_percent  = 3;
        pds_percent      = 3;
        run_drop_percent = 5;
      end
      default: error($sformatf("unknown test %s", test));
    endcase

    cfg_fmt          = framed ? 3'(format) : BKD_FMT_68B;
    cfg_run          = 1'b0;
    dp_start         = 1'b0;
    rdi_pl_trdy      = 1'b1;
    rdi_pl_stallreq  = 1'b0;
    par_tx_shift     = framed && parity_n != 0 && parity_n < S;
    par_tx_mask      = '0;
    par_tx_mask_step = '0;
    par_tx_mask_hold = '0;
    par_tx_data      = '0;
    choice_beat      = idle_beat();
    a1_beat          = idle_beat();
    f1_beat          = idle_beat();
    p0_beat          = idle_beat();
    drive_f1(f1_beat);
    rst_n = 1'b1;
    #0 rst_n = 1'b0;
    clocks(3);
    rst_n = 1'b1;
    clocks(3);
    start_run();

    fork
      begin
        if (test == "saturated") begin
          test_saturated();
        end else if (test == "nak_sparse") begin
          test_nak_sparse();
        end else if (test == "stall_window") begin
          test_stall_window();
        end else if (test == "stall_start") begin
          test_stall_start();
        end else begin
          run_traffic(flits_total);
        end
        drain(4000);
      end
      begin
        clocks(400 * flits_total + 20000);
        error("watchdog");
      end
    join_any
    disable fork;

    $display("%0d lclk, %0d flits, %0d beats, %0d checks, %0d stall episodes (longest %0d lclk)",
             cycle, flits_sent, beats_total, checks, stall_episodes, stall_max);
    $display("%0d PDS, %0d restarts closing a stream, %0d parity slots", pds_closes,
             restart_closes, parity_slots);
    $display("restart to first flit loaded: at most %0d lclk", restart_delay_max);
    if (test == "nak_sparse") begin
      $display("%0d replays, Nak to first replayed block loaded: at most %0d lclk", replays_timed,
               replay_delay_max);
      $display("closing entries ahead of a restart: at most %0d", closes_ahead_max);
    end
    $display("%0d lclk with the output idle inside a running stream", gaps);
    $display("%0d handshake NOPs sent, %0d tags seen on the RDI", hs_flits, hs_tags_seen);
    if (restart_max >= 0) begin
      check(restart_delay_max <= restart_max, $sformatf(
            "restart to first flit loaded took %0d lclk, bound %0d", restart_delay_max, restart_max
            ));
    end

    // Each test must have reached what it is about
    check(framed || pds_closes > 0, "no PDS closed a stream");
    if (framed) begin
      $display("%0d NOP flits, %0d lone flits at 512 bytes", nop_flits, lone_flits);
    end
    check(hs_tags_seen > 0, "no handshake NOP tag reached the RDI");
    if (parity_n != 0) check(parity_slots > 0, "no parity slot in the run");
    if (restart_percent != 0 && !framed) check(restart_closes > 0, "no restart closed a stream");
    if (stall_percent != 0) check(stall_episodes > 0, "no stall request");
    if (test == "stall_bound") begin
      $display("%0d stall bounds checked with %0d beats to spare at most, %0d skipped for parity",
               bound_checked, bound_margin, bound_skipped);
      $display("%0d acknowledges after at most %0d lclk with rdi_pl_trdy high, bound %0d",
               trdy_bounds, bound_trdy_max, TRDY_BOUND);
      check(framed && bound_checked > 0, "no stall bound checked");
      check(par_tx_shift || pause_points > 0, "no pause point under a stall request");
      check(par_tx_shift || trdy_bounds > 0, "no acknowledge timed with rdi_pl_trdy high");
    end
    if (test == "stall_window") begin
      $display(
          "%0d stalls of a stream idle in the last %0d blocks of a window, latest at block %0d",
          late_stalls, WINDOW_SWEEP, late_position_max);
      check(late_stalls > 0, "no stall with the stream idle near a window end");
    end
    if (test == "stall_start") begin
      $display("%0d stalls around the start, %0d acknowledged, %0d acknowledged before it",
               episodes, start_acked, start_held);
      check(episodes >= START_OFFSETS && start_acked == episodes, "stall around the start missed");
      check(start_held > 0, "no acknowledge given before the start");
    end
    if (test == "nak_sparse") begin
      check(replays_timed == episodes && episodes > 0, $sformatf(
            "%0d of %0d replays timed", replays_timed, episodes));
      check(closes_ahead_max > 0, "no replay waited behind a PDS closing entry");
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
