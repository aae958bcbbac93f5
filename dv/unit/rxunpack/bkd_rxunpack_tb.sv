// ============================================================================
// bkd_rxunpack_tb.sv : unpacker unit testbench
// ============================================================================

module bkd_rxunpack_tb #(
    parameter int RDI_BYTES = 256,
    parameter int MODULES   = 1
);

  `include "bkd_defs.vh"

  localparam int S = RDI_BYTES / 64;
  localparam int W = RDI_BYTES * 8;
  localparam int FLIT_BYTES = 68;
  localparam int LANES = (S > BKD_GROUP_LANES) ? S : BKD_GROUP_LANES;
  localparam int SLOTS = LANES / 4;

  // Cycles from the u0 register to the output register
  localparam int DEPTH = (S > 4) ? 5 : 3;

  typedef byte unsigned bytes_t[$];

  // ==========================================================================
  // Knobs
  // ==========================================================================
  string                 name;
  int                    format;
  int                    zero_pct;
  int                    retry;
  int                    parity_n;
  int                    slot_start;
  int                    window;
  int                    beats_min;
  int                    sessions;
  int                    gap_pct;
  int                    pds_flip2_pct;
  int                    pds_flip3_pct;
  int                    false_pds_pct;
  int                    crc_err_pct;
  int                    first_err_pct;
  int                    first_hdr_pct;
  int                    fill_err_pct;
  int                    fill_flit_pct;
  int                    fill_flits;
  int                    rule_errors;
  int                    follow_err_pct;
  int                    follow_hdr_pct;
  int                    lone_pct;
  int                    decoy_pct;
  int                    parity_check;
  int                    par_flip_pct;
  int                    run_tail;
  int                    run_gap;
  int                    zero_bad_pct;
  int                    clear;
  int                    clear_hold;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                  lclk;
  logic                  rst_n;
  logic  [          2:0] cfg_fmt;
  logic                  cfg_retry;
  logic                  cfg_run;
  logic                  dp_start;
  logic                  rdi_pl_valid;
  logic  [        W-1:0] rdi_pl_data;
  logic                  rxu_beat_valid_u0;
  logic  [        W-1:0] rxu_beat_data_u0;
  logic  [        S-1:0] par_rx_mask;
  logic                  rxu_valid_u3;
  logic  [    LANES-1:0] rxu_lanes_u3;
  logic  [LANES*512-1:0] rxu_data_u3;
  logic  [ 16*LANES-1:0] rxu_hdr_u3;
  logic  [    LANES-1:0] rxu_crc_ok_u3;
  logic                  rxu_resync_u3;
  logic  [    LANES-1:0] rxu_pds_u3;
  logic                  rxu_ue_realign;
  logic  [         15:0] rxu_ue_hdr_u3;

  bkd_rxunpack #(
      .RDI_BYTES(RDI_BYTES)
  ) u_dut (
      .lclk             (lclk),
      .rst_n            (rst_n),
      .cfg_fmt          (cfg_fmt),
      .cfg_retry        (cfg_retry),
      .cfg_run          (cfg_run),
      .dp_start         (dp_start),
      .rxs_expect_seq   (8'd0),
      .rdi_pl_valid     (rdi_pl_valid),
      .rdi_pl_data      (rdi_pl_data),
      .rxu_beat_valid_u0(rxu_beat_valid_u0),
      .rxu_beat_data_u0 (rxu_beat_data_u0),
      .par_rx_mask      (par_rx_mask),
      .rxu_valid_u3     (rxu_valid_u3),
      .rxu_lanes_u3     (rxu_lanes_u3),
      .rxu_data_u3      (rxu_data_u3),
      .rxu_hdr_u3       (rxu_hdr_u3),
      .rxu_crc_ok_u3    (rxu_crc_ok_u3),
      .rxu_resync_u3    (rxu_resync_u3),
      .rxu_pds_u3       (rxu_pds_u3),
      .rxu_ue_realign   (rxu_ue_realign),
      .rxu_ue_hdr_u3    (rxu_ue_hdr_u3)
  );

  // Parity windows of the specification, transmit and receive side by side
  logic               par_on;
  logic               txp_load;
  logic [      S-1:0] par_tx_mask;
  logic               par_tx_shift;
  logic [      W-1:0] par_tx_data;
  logic [      S-1:0] par_rx_mask_dut;
  logic [MODULES-1:0] par_err_module;

  bkd_parity #(
      .RDI_BYTES(RDI_BYTES),
      .MODULES  (MODULES)
  ) u_parity (
      .lclk             (lclk),
      .rst_n            (rst_n),
      .cfg_run          (cfg_run),
      .cfg_tx_run       (cfg_run),
      .cfg_par_tx       (par_on),
      .cfg_par_rx       (par_on),
      .cfg_par_n        (3'(parity_n)),
      .par_tx_mask      (par_tx_mask),
      .par_tx_shift     (par_tx_shift),
      .txp_load         (txp_load),
      .txp_next_data    (rdi_pl_data),
      .par_tx_data      (par_tx_data),
      .rxu_beat_valid_u0(rxu_beat_valid_u0),
      .rxu_beat_data_u0 (rxu_beat_data_u0),
      .par_rx_mask      (par_rx_mask_dut),
      .par_err_module   (par_err_module)
  );

  assign par_on   = (parity_check != 0);
  assign txp_load = par_on && cfg_run && rdi_pl_valid;

  initial lclk = 1'b0;
  always #5 lclk = ~lclk;

  // ==========================================================================
  // CRC, bitwise over a 128-byte message
  // ==========================================================================
  function automatic logic [15:0] crc_of(input bytes_t message);
    logic         [15:0] c;
    logic                feedback;
    byte unsigned        value;
    c = 16'h0000;
    for (int index = 0; index < 128; index++) begin
      value = (index < message.size()) ? message[index] : 8'h00;
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        feedback = c[15] ^ value[bit_index];
        c        = {c[14:0], 1'b0};
        if (feedback) c = c ^ 16'h8005;
      end
    end
    return c;
  endfunction

  // PDS candidate rule: conditions 1 to 3 of the header, and the command
  function automatic bit pds_candidate(input logic [15:0] header, input bit retry_on);
    int met;
    met = int'(header[4]) + int'(header[15]) + int'(header[14]);
    if (retry_on) return (met >= 2) || ((met >= 1) && (header[13:12] == 2'b00));
    return header[4] && header[15];
  endfunction

  // ==========================================================================
  // Parity slots
  // ==========================================================================
  // The slot count starts at SLOT_START rather than 0, so that a parity group
  // comes early in the test, and WINDOW can shorten the 1024 data slots of a
  // window to place parity slots densely. The unpacker follows par_rx_mask
  // only, so neither changes what it must do.
  function automatic bit parity_slot(input longint beat, input int lane);
    longint slot;
    longint period;
    if (parity_n == 0) return 1'b0;
    slot   = longint'(slot_start) + longint'(S) * beat + longint'(lane);
    period = (window + 1) * parity_n;
    return (slot % period) >= longint'(window * parity_n);
  endfunction

  function automatic bit parity_beat(input longint beat);
    for (int lane = 0; lane < S; lane++) begin
      if (!parity_slot(beat, lane)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // Beat stream
  // ==========================================================================
  // Each session starts at dp_start. Beats are numbered within the session
  // for the slot count and across the test for the expectations.
  logic   [      W-1:0] beat_data        [$];
  bit     [      S-1:0] beat_parity      [$];
  int                   beat_session     [$];
  int                   beat_gap         [$];
  int                   session_first    [$];
  int                   run_start_good   [$];
  int                   run_start_refused[$];
  int                   run_start_passed [$];
  int                   decoy_beats      [$];
  int                   decoy_next       [$];

  logic   [      W-1:0] build_beat;
  int                   build_slot;

  // Parity blocks as the specification computes them, with the bits that a
  // receiver must catch or pass by recorded per beat
  logic   [      W-1:0] beat_flip        [$];
  logic   [MODULES-1:0] beat_par_err     [$];
  logic   [      W-1:0] build_flip;
  logic   [MODULES-1:0] build_par_err;
  logic   [       63:0] par_acc          [4];
  int                   par_flips;
  int                   par_mid_flit;
  longint               build_index;
  longint               data_pos;
  bytes_t               pending;
  bytes_t               decoy_overlap;
  int                   this_session;

  function automatic void close_beat_if_full();
    if (build_slot == S) begin
      beat_data.push_back(build_beat);
      beat_parity.push_back('0);
      for (int lane = 0; lane < S; lane++) begin
        beat_parity[$][lane] = parity_slot(build_index, lane);
      end
      beat_session.push_back(this_session);
      beat_gap.push_back(($urandom_range(99) < gap_pct) ? $urandom_range(1, 3) : 0);
      beat_flip.push_back(build_flip);
      beat_par_err.push_back(build_par_err);
      build_flip    = '0;
      build_par_err = '0;
      build_beat    = '0;
      build_slot    = 0;
      build_index   = build_index + 1;
    end
  endfunction

  // Position of the slot being built within its parity period
  function automatic longint period_pos();
    longint period;
    period = longint'(window + 1) * longint'(parity_n);
    return (longint'(slot_start) + longint'(S) * build_index + longint'(build_slot)) % period;
  endfunction

  function automatic void clear_parity();
    foreach (par_acc[group]) par_acc[group] = '0;
    build_flip    = '0;
    build_par_err = '0;
  endfunction

  // A parity slot carries the parity of its group in bit 0 of each byte.
  // Bits 7:1 are noise, and a flipped bit 0 is an error of the module that
  // carries the byte.
  function automatic void parity_block();
    int group;
    int flip_byte;
    int beat_byte;
    group     = int'(period_pos() - longint'(window) * longint'(parity_n));
    flip_byte = ($urandom_range(99) < par_flip_pct) ? $urandom_range(63) : -1;
    for (int byte_index = 0; byte_index < 64; byte_index++) begin
      beat_byte                    = build_slot * 64 + byte_index;
      build_beat[beat_byte*8+:8]   = {7'd0, par_acc[group][byte_index]};
      build_flip[beat_byte*8+1+:7] = 7'($urandom);
      if (byte_index == flip_byte) begin
        build_flip[beat_byte*8]                      = 1'b1;
        build_par_err[beat_byte/(RDI_BYTES/MODULES)] = 1'b1;
        par_flips++;
      end
      build_beat[beat_byte*8+:8] ^= build_flip[beat_byte*8+:8];
    end
    par_acc[group] = '0;
    if (build_slot % 4 != 0 && !parity_slot(build_index, build_slot - 1)) par_mid_flit++;
  endfunction

  function automatic void skip_parity();
    while (parity_slot(
        build_index, build_slot
    )) begin
      if (parity_check != 0) begin
        parity_block();
      end else begin
        for (int byte_index = 0; byte_index < 64; byte_index++) begin
          build_beat[(build_slot*64+byte_index)*8+:8] = 8'($urandom);
        end
      end
      build_slot++;
      close_beat_if_full();
    end
  endfunction

  function automatic void place_block(input bytes_t block);
    int group;
    skip_parity();
    if (parity_n != 0) begin
      group = int'(period_pos() % longint'(parity_n));
      for (int byte_index = 0; byte_index < 64; byte_index++) begin
        par_acc[group][byte_index] ^= block[byte_index][0];
      end
    end
    for (int byte_index = 0; byte_index < 64; byte_index++) begin
      build_beat[(build_slot*64+byte_index)*8+:8] = block[byte_index];
    end
    build_slot++;
    data_pos += 64;
    close_beat_if_full();
  endfunction

  function automatic void drain();
    bytes_t block;
    while (pending.size() >= 64) begin
      block = pending[0:63];
      repeat (64) void'(pending.pop_front());
      place_block(block);
    end
  endfunction

  function automatic void pad_beat();
    bytes_t zero_block;
    zero_block = {};
    repeat (64) zero_block.push_back(8'h00);
    while (build_slot != 0) begin
      if (parity_slot(build_index, build_slot)) begin
        skip_parity();
      end else begin
        place_block(zero_block);
      end
    end
  endfunction

  function automatic longint round_up(input longint value, input longint step);
    return ((value + step - 1) / step) * step;
  endfunction

  // Fill of an explicit or implicit PDS from stream position start
  function automatic void push_fill(input longint start);
    longint fill_end;
    fill_end = round_up(start, 64);
    fill_end = round_up(fill_end + 128, 256);
    while (data_pos + pending.size() < fill_end) pending.push_back(8'h00);
    drain();
    pad_beat();
  endfunction

  // A cleared header is set to zero after the CRC is made, as bit errors on
  // the channel would leave it
  function automatic bytes_t make_flit(input int number, input bit corrupt_crc, input bit false_pds,
                                       input bit refused, input bit cleared = 1'b0);
    bytes_t        flit;
    logic   [15:0] crc;
    logic   [ 7:0] b0;
    logic   [ 7:0] b1;
    logic   [ 1:0] protocol;
    logic   [ 1:0] command;
    int            bit_index;
    protocol = 2'($urandom_range(0, 3));
    command  = retry ? 2'($urandom_range(1, 3)) : 2'b01;
    b0       = {protocol, 1'($urandom), 1'b0, retry ? 4'(number >> 4) : 4'h0};
    b1       = {2'b00, command, retry ? 4'(number) : 4'h0};
    flit     = {};
    if (refused) {b1, b0} = refused_header({b1, b0});
    flit.push_back(b0);
    flit.push_back(b1);
    for (int index = 0; index < 64; index++) begin
      flit.push_back(($urandom_range(9) == 0) ? 8'h00 : 8'($urandom));
    end
    crc = crc_of(flit);
    flit.push_back(crc[7:0]);
    flit.push_back(crc[15:8]);
    if (corrupt_crc) begin
      bit_index                      = $urandom_range(2 * 8, 66 * 8 - 1);
      flit[bit_index/8][bit_index%8] = ~flit[bit_index/8][bit_index%8];
    end
    if (false_pds) begin
      flit[0][4] = 1'b1;
      flit[1][7] = 1'b1;
    end
    if (cleared) begin
      flit[0] = 8'h00;
      flit[1] = 8'h00;
    end
    return flit;
  endfunction

  // Header rule of the first flit of a realignment
  function automatic bit first_fit(input logic [15:0] header);
    bit flit_header;
    flit_header = !header[4] && (header[15:14] == 2'b00) && (header[13:12] != 2'b00);
    if (retry) return flit_header;
    return flit_header && (header[3:0] == 4'h0) && (header[13:12] == 2'b01) &&
        (header[11:9] == 3'b000);
  endfunction

  // A first flit with a good CRC whose header the realignment must refuse
  function automatic logic [15:0] refused_header(input logic [15:0] header);
    logic [15:0] value;
    int          rules;
    int          rule;
    rules = retry ? 2 : 5;
    forever begin
      value = header;
      rule  = $urandom_range(rules);
      case (rule)
        0:       value[15:14] = 2'($urandom_range(1, 3));
        1:       value[13:12] = 2'b00;
        2:       value[4] = 1'b1;
        3:       value[3:0] = 4'($urandom_range(1, 15));
        4:       value[11:9] = 3'($urandom_range(1, 7));
        default: value[13:12] = 2'($urandom_range(2, 3));
      endcase
      if (value != 16'h0000 && !first_fit(value)) return value;
    end
  endfunction

  // Half of the flips fall on the bits that the PDS rule reads
  function automatic logic [15:0] flip_bits(input logic [15:0] value, input int count);
    int chosen   [$];
    int pick;
    int rule_bits[5] = '{4, 15, 14, 13, 12};
    while (chosen.size() < count) begin
      pick = $urandom_range(1) ? rule_bits[$urandom_range(0, 4)] : $urandom_range(0, 15);
      if (!(pick inside {chosen})) chosen.push_back(pick);
    end
    foreach (chosen[index]) value[chosen[index]] = ~value[chosen[index]];
    return value;
  endfunction

  function automatic bit flit_is_pds(input bytes_t flit);
    return pds_candidate({flit[1], flit[0]}, retry != 0);
  endfunction

  // Data slots left in the beat being built
  function automatic int beat_room();
    int room;
    room = 0;
    for (int lane = build_slot; lane < S; lane++) begin
      if (!parity_slot(build_index, lane)) room += 64;
    end
    return room;
  endfunction

  // A lone good flit at the first data lane of a beat, with noise up to the
  // end of the beat, so its follower fails. The next beat then starts with a
  // flit whose header has no PDS condition. Where the decoy runs into that
  // beat, the flit's bytes 2 and 3 are chosen to carry the decoy's CRC.
  function automatic void add_decoy(input int number);
    bytes_t        decoy;
    bytes_t        next_header;
    logic   [15:0] crc;
    int            room;
    if (pending.size() != 0) return;
    skip_parity();
    for (int lane = 0; lane < build_slot; lane++) begin
      if (!parity_slot(build_index, lane)) return;
    end
    room = beat_room();
    decoy_beats.push_back(beat_data.size());
    decoy = make_flit(number, 1'b0, 1'b0, 1'b0);
    if (room >= FLIT_BYTES) begin
      foreach (decoy[byte_index]) pending.push_back(decoy[byte_index]);
      repeat (room - FLIT_BYTES) pending.push_back(8'($urandom));
      drain();
      decoy_overlap = {};
    end else begin
      next_header = make_flit(number, 1'b0, 1'b0, 1'b0);
      decoy[64]   = next_header[0];
      decoy[65]   = next_header[1];
      crc         = crc_of(decoy[0:65]);
      for (int index = 0; index < 64; index++) pending.push_back(decoy[index]);
      drain();
      decoy_overlap = {next_header[0], next_header[1], crc[7:0], crc[15:8]};
    end
    skip_parity();
  endfunction

  // One session: an implicit PDS at Active entry, then runs of flits, each
  // closed by a PDS or an implicit PDS
  function automatic void build_session();
    int            number;
    int            flits;
    bytes_t        flit;
    logic   [15:0] header;
    longint        header_pos;
    longint        fill_pos;
    logic   [15:0] fill_crc;
    int            fill_bytes;
    int            pick;
    int            first_beat;
    bit            seen_close;
    bit            refused;
    bit            start_good;
    bit            follow_bad;
    bit            fill_touched;
    int            follow_pick;
    bit            cleared;

    build_beat  = '0;
    build_slot  = 0;
    build_index = 0;
    data_pos    = 0;
    pending     = {};
    clear_parity();
    session_first.push_back(beat_data.size());
    // The fill of the implicit PDS at Active entry may be left out
    if ($urandom_range(1)) push_fill(0);
    number     = $urandom_range(1, 255);
    seen_close = 1'b1;

    while (build_index < beats_min) begin
      if (seen_close && decoy_pct != 0 && $urandom_range(99) < decoy_pct) add_decoy(number);
      first_beat = beat_data.size();
      for (longint ahead = build_index; parity_beat(ahead); ahead++) first_beat++;
      flits = ($urandom_range(3) == 0) ? $urandom_range(17, 60) : $urandom_range(1, 12);
      if (lone_pct != 0 && $urandom_range(99) < lone_pct) flits = 1;
      start_good = 1'b0;
      for (int index = 0; index < flits; index++) begin
        pick = $urandom_range(99);
        refused = (index == 0) && seen_close && (first_hdr_pct != 0) &&
            ($urandom_range(99) < first_hdr_pct);
        follow_bad = 1'b0;
        if (index == 1 && start_good) begin
          follow_pick = $urandom_range(99);
          if (follow_pick < follow_err_pct) begin
            follow_bad = 1'b1;
            pick       = 0;
          end else if (follow_pick < follow_err_pct + follow_hdr_pct) begin
            follow_bad = 1'b1;
            pick       = 99;
          end
        end
        // Behind the first flit of a run, a CRC-bad flit whose header reads
        // zero, which the grid must take as a flit
        cleared = (index != 0) && !follow_bad && (zero_bad_pct != 0) &&
            ($urandom_range(99) < zero_bad_pct);
        if (cleared) pick = 0;
        flit = make_flit(
            number,
            !cleared && ((index == 0) ? (pick < first_err_pct) : (pick < crc_err_pct)),
            (index != 0) && !follow_bad && !cleared && ($urandom_range(
                99
            ) < false_pds_pct),
            refused || (follow_bad && pick == 99),
            cleared
        );
        if (index == 0 && decoy_overlap.size() != 0) begin
          for (int byte_index = 0; byte_index < 4; byte_index++) begin
            flit[byte_index] = decoy_overlap[byte_index];
          end
          fill_crc      = crc_of(flit[0:65]);
          flit[66]      = fill_crc[7:0];
          flit[67]      = fill_crc[15:8];
          pick          = 99;
          refused       = 1'b0;
          decoy_overlap = {};
        end
        if (index == 0 && decoy_beats.size() > decoy_next.size()) decoy_next.push_back(first_beat);
        if (refused && pick >= first_err_pct) run_start_refused.push_back(first_beat);
        if (index == 0 && pick >= first_err_pct && !refused && seen_close) start_good = 1'b1;
        // A good first flit of a run that starts on a beat is taken when its
        // follower confirms it
        if (index == 1 && start_good) begin
          if (pick >= crc_err_pct && !follow_bad && !flit_is_pds(flit)) begin
            run_start_good.push_back(first_beat);
          end else if (pick < crc_err_pct || follow_bad) begin
            run_start_passed.push_back(first_beat);
          end
        end
        foreach (flit[byte_index]) pending.push_back(flit[byte_index]);
        drain();
        number = (number % 255) + 1;
      end

      if ($urandom_range(99) < 60) begin
        header = {
          2'b11, 2'b00, retry ? 4'(number) : 4'h0, 3'b000, 1'b1, retry ? 4'(number >> 4) : 4'h0
        };
        pick = $urandom_range(99);
        if (pick < pds_flip2_pct) begin
          header = flip_bits(header, 2);
          if (retry && !pds_candidate(header, 1'b1)) begin
            $display("ERROR: PDS header %h with two flipped bits is no candidate", header);
            rule_errors++;
          end
        end else if (pick < pds_flip2_pct + pds_flip3_pct) begin
          header = flip_bits(header, 3);
        end
        // A PDS header that misses the receive rule is taken as a flit, and
        // the zeros after it may then reach into the next run's first beat
        seen_close = pds_candidate(header, retry != 0);
        header_pos = data_pos + pending.size();
        pending.push_back(header[7:0]);
        pending.push_back(header[15:8]);
        fill_bytes = int'(round_up(round_up(header_pos + 2, 64) + 128, 256) - header_pos - 2);
        repeat (fill_bytes) pending.push_back(8'h00);
        fill_touched = ($urandom_range(99) < fill_err_pct);
        if (fill_touched) begin
          pending[pending.size()-1-$urandom_range(0, fill_bytes-1)] = 8'($urandom_range(1, 255));
        end
        // A good flit with a PDS header opens the last beat of the fill, so
        // that beat shows a dirty fill of both the old and the new PDS
        fill_pos = header_pos + 2 + fill_bytes - 64 * S;
        if (!retry && parity_n == 0 && S > 1 && fill_pos >= header_pos + 2 && $urandom_range(
                99
            ) < fill_flit_pct) begin
          flit       = make_flit(number, 1'b0, 1'b0, 1'b0);
          flit[0][4] = 1'b1;
          flit[1][7] = 1'b1;
          fill_crc   = crc_of(flit[0:65]);
          flit[66]   = fill_crc[7:0];
          flit[67]   = fill_crc[15:8];
          foreach (flit[byte_index]) pending[fill_pos-data_pos+byte_index] = flit[byte_index];
          fill_flits++;
          fill_touched = 1'b1;
        end
        // A lone first flit is confirmed by a PDS and clean fill
        if (flits == 1 && start_good && pds_candidate(header, retry != 0) && !fill_touched) begin
          run_start_good.push_back(first_beat);
        end
        drain();
        pad_beat();
      end else begin
        if (flits == 1 && start_good) run_start_good.push_back(first_beat);
        seen_close = 1'b1;
        push_fill(data_pos + pending.size());
      end
    end
    this_session++;
  endfunction


  // ==========================================================================
  // 256-byte formats
  // ==========================================================================
  function automatic int header_offset();
    return (format == 3) ? BKD_HDR_OFS_F3 : BKD_HDR_OFS_OTHER;
  endfunction

  // CRC0 and CRC1 as the format places them
  function automatic void framed_crcs(input bytes_t flit, output logic [15:0] crc0,
                                      output logic [15:0] crc1, output int crc0_at,
                                      output int crc1_at);
    if (format == 3 || format == 4) begin
      crc0    = crc_of(flit[0:127]);
      crc1    = crc_of(flit[128:241]);
      crc0_at = BKD_F34_CRC0_OFS;
      crc1_at = BKD_F34_CRC1_OFS;
    end else begin
      crc0    = crc_of(flit[0:125]);
      crc1    = crc_of(flit[128:253]);
      crc0_at = BKD_F56_CRC0_OFS;
      crc1_at = BKD_F56_CRC1_OFS;
    end
  endfunction

  // A cleared header is set to zero after the CRCs are made, as bit errors
  // on the channel would leave it
  function automatic bytes_t make_framed_flit(input bit zero_header, input bit corrupt_crc,
                                              input bit cleared_header);
    bytes_t        flit;
    logic   [15:0] crc0;
    logic   [15:0] crc1;
    int            crc0_at;
    int            crc1_at;
    int            header_at;
    int            bit_index;
    flit = {};
    repeat (256) flit.push_back(($urandom_range(9) == 0) ? 8'h00 : 8'($urandom));
    header_at = header_offset();
    if (zero_header) begin
      flit[header_at]   = 8'h00;
      flit[header_at+1] = 8'h00;
    end else if (flit[header_at] == 8'h00 && flit[header_at+1] == 8'h00) begin
      flit[header_at] = 8'h01;
    end
    framed_crcs(flit, crc0, crc1, crc0_at, crc1_at);
    flit[crc0_at]   = crc0[7:0];
    flit[crc0_at+1] = crc0[15:8];
    flit[crc1_at]   = crc1[7:0];
    flit[crc1_at+1] = crc1[15:8];
    // Bytes 2 to 125 lie in the first message of every format
    if (corrupt_crc) begin
      bit_index                      = $urandom_range(2 * 8, 126 * 8 - 1);
      flit[bit_index/8][bit_index%8] = ~flit[bit_index/8][bit_index%8];
    end
    if (cleared_header) begin
      flit[header_at]   = 8'h00;
      flit[header_at+1] = 8'h00;
    end
    return flit;
  endfunction

  function automatic bit framed_good(input bytes_t flit);
    logic [15:0] crc0;
    logic [15:0] crc1;
    int          crc0_at;
    int          crc1_at;
    framed_crcs(flit, crc0, crc1, crc0_at, crc1_at);
    return (crc0 == {flit[crc0_at+1], flit[crc0_at]}) && (crc1 == {flit[crc1_at+1], flit[crc1_at]});
  endfunction

  // One session of back-to-back flits, ended by noise blocks up to the end
  // of the last beat, which the reference cuts into flits like any others
  function automatic void build_framed_session();
    bytes_t flit;
    bytes_t noise;
    build_beat  = '0;
    build_slot  = 0;
    build_index = 0;
    data_pos    = 0;
    pending     = {};
    clear_parity();
    session_first.push_back(beat_data.size());
    while (build_index < beats_min) begin
      flit = make_framed_flit(
          $urandom_range(
              99
          ) < zero_pct,
          $urandom_range(
              99
          ) < crc_err_pct,
          $urandom_range(
              99) < zero_bad_pct
      );
      foreach (flit[byte_index]) pending.push_back(flit[byte_index]);
      drain();
    end
    while (build_slot != 0) begin
      noise = {};
      repeat (64) noise.push_back(8'($urandom));
      if (parity_slot(build_index, build_slot)) skip_parity();
      else place_block(noise);
    end
    this_session++;
  endfunction

  // ==========================================================================
  // Reference receiver
  // ==========================================================================
  typedef struct {
    bit [15:0]  header;
    bit         pds;
    bit         crc_ok;
    bit [511:0] payload;
  } lane_t;

  lane_t        expect_lanes    [int] [$];
  bit           expect_resync   [int];
  bit           expect_ue       [int];
  int           realign_beats   [$];
  int           confirm_beats   [$];
  int           passed_beats    [$];
  int           follow_ue;

  // Header logged with a realignment error. Of several errors in one beat
  // the first in the stream is logged: the fill of an earlier PDS (rank 0),
  // a failed first-lane flit (rank 1), the fill of a PDS in the beat (rank 2).
  logic  [15:0] expect_ue_hdr   [int];
  int           expect_ue_rank  [int];
  bit    [ 2:0] expect_ue_causes[int];

  function automatic void set_ue(input int beat, input logic [15:0] header, input int rank);
    if (!expect_ue[beat] || rank < expect_ue_rank[beat]) begin
      expect_ue_hdr[beat]  = header;
      expect_ue_rank[beat] = rank;
    end
    if (!expect_ue[beat]) expect_ue_causes[beat] = 3'b000;
    expect_ue_causes[beat][rank] = 1'b1;
    expect_ue[beat]              = 1'b1;
  endfunction

  function automatic bytes_t beat_bytes(input int beat);
    bytes_t data;
    data = {};
    for (int lane = 0; lane < S; lane++) begin
      if (!beat_parity[beat][lane]) begin
        for (int byte_index = 0; byte_index < 64; byte_index++) begin
          data.push_back(beat_data[beat][(lane*64+byte_index)*8+:8]);
        end
      end
    end
    return data;
  endfunction

  function automatic bit flit_good(input bytes_t flit);
    logic [15:0] crc;
    crc = crc_of(flit[0:65]);
    return (crc == {flit[67], flit[66]});
  endfunction

  // A follower confirms as a flit, or as a PDS or all-zero header with zeros
  function automatic bit follower_ok(input bytes_t position);
    logic [15:0] header;
    bit          rest_zero;
    header    = {position[1], position[0]};
    rest_zero = 1'b1;
    for (int index = 2; index < FLIT_BYTES; index++) begin
      if (position[index] != 0) rest_zero = 1'b0;
    end
    if (first_fit(header) && flit_good(position)) return 1'b1;
    return ((header == 0) || pds_candidate(header, retry != 0)) && rest_zero;
  endfunction

  function automatic void reference();
    bit            aligned;
    bit            armed;
    bytes_t        span;
    bytes_t        data;
    bytes_t        look;
    bytes_t        flit;
    bytes_t        ahead;
    longint        span_pos;
    longint        dpos;
    longint        fill_from;
    longint        fill_end;
    logic   [15:0] header;
    logic   [15:0] pds_header;
    int            next_data;
    int            decide;
    int            fill_last;
    int            follow;
    int            confirm_beat;
    longint        confirm_pos;
    bytes_t        stream;
    longint        stream_pos;
    lane_t         lane;
    bit            stop;

    for (int beat = 0; beat < beat_data.size(); beat++) begin
      expect_lanes[beat]  = {};
      expect_resync[beat] = 1'b0;
      expect_ue[beat]     = 1'b0;
    end

    for (int beat = 0; beat < beat_data.size(); beat++) begin
      if (session_first.size() != 0 && beat == session_first[0]) begin
        void'(session_first.pop_front());
        aligned      = 1'b0;
        armed        = 1'b1;
        span         = {};
        stream       = {};
        stream_pos   = 0;
        confirm_beat = -1;
        dpos         = 0;
        fill_from    = 0;
        fill_end     = 0;
        fill_last    = -1;
      end
      data = beat_bytes(beat);

      if (data.size() == 0) continue;

      // Fill of an earlier PDS, which runs to the end of the beat that holds
      // its last byte
      if (!retry && dpos < fill_end) begin
        for (int index = 0; index < data.size(); index++) begin
          if (dpos + index >= fill_from && data[index] != 0) set_ue(beat, pds_header, 0);
        end
      end
      if (beat == fill_last) fill_end = 0;

      stream = {stream, data};
      if (!aligned && confirm_beat < 0) begin
        header = {data[1], data[0]};
        if (header != 0) begin
          // Decision beats of the candidate's 68 bytes and of its follower
          look      = data;
          decide    = -1;
          follow    = -1;
          next_data = beat + 1;
          if (look.size() >= FLIT_BYTES) decide = beat;
          if (look.size() >= 2 * FLIT_BYTES) follow = beat;
          while (follow < 0 && next_data < beat_data.size() &&
                 beat_session[next_data] == beat_session[beat]) begin
            ahead = beat_bytes(next_data);
            look  = {look, ahead};
            if (decide < 0 && look.size() >= FLIT_BYTES) decide = next_data;
            if (follow < 0 && look.size() >= 2 * FLIT_BYTES) follow = next_data;
            next_data++;
          end
          if (decide >= 0 && !(first_fit(header) && flit_good(look[0:67]))) begin
            if (armed && !retry) set_ue(decide, header, 1);
            armed = 1'b0;
          end else if (follow >= 0 && !follower_ok(look[68:135])) begin
            if (armed && !retry) begin
              set_ue(follow, header, 1);
              follow_ue++;
            end
            armed = 1'b0;
            passed_beats.push_back(beat);
          end else if (follow >= 0) begin
            confirm_beat = follow;
            confirm_beats.push_back(follow);
            confirm_pos = dpos;
            realign_beats.push_back(beat);
          end
        end
      end

      // The grid starts at the candidate in the beat that confirms it, and
      // the fill check runs up to that beat
      if (confirm_beat == beat) begin
        aligned      = 1'b1;
        span_pos     = confirm_pos;
        confirm_beat = -1;
        fill_last    = -1;
        fill_end     = 0;

        // Copied by index, not by a slice to the end, because Verilator
        // returns one element for a queue slice that should be empty
        span         = {};
        for (longint index = confirm_pos - stream_pos; index < stream.size(); index++) begin
          span.push_back(stream[index]);
        end
      end

      if (aligned && span_pos + span.size() < dpos + data.size()) begin
        span = {span, data};
      end
      if (aligned) begin
        stop = 1'b0;
        while (!stop && span.size() >= FLIT_BYTES && expect_lanes[beat].size() < S) begin
          flit   = span[0:67];
          header = {flit[1], flit[0]};
          // A zero header ends the grid only on a flit that passes CRC
          if (header == 0 && flit_good(flit)) begin
            stop = 1'b1;
          end else if (pds_candidate(header, retry != 0)) begin
            stop         = 1'b1;
            lane.header  = header;
            lane.pds     = 1'b1;
            lane.crc_ok  = 1'b0;
            lane.payload = '0;
            expect_lanes[beat].push_back(lane);
            if (!retry) begin
              for (int index = 2; index < span.size(); index++) begin
                if (span[index] != 0) set_ue(beat, header, 2);
              end
              pds_header = header;
              fill_from  = span_pos + 2;
              fill_end   = round_up(round_up(span_pos + 2, 64) + 128, 256);
            end
          end else begin
            lane.header = header;
            lane.pds    = 1'b0;
            lane.crc_ok = flit_good(flit);
            for (int index = 0; index < 64; index++) lane.payload[index*8+:8] = flit[2+index];
            expect_lanes[beat].push_back(lane);
            repeat (68) void'(span.pop_front());
            span_pos += 68;
          end
        end
        if (stop) begin
          expect_resync[beat] = 1'b1;
          aligned             = 1'b0;
          armed               = 1'b1;
          span                = {};
        end
      end
      dpos += data.size();
      // Keep the stream from the oldest byte a pending candidate can need
      while (stream.size() > 4 * 64 * S + 2 * FLIT_BYTES) begin
        void'(stream.pop_front());
        stream_pos++;
      end
    end
  endfunction


  // ==========================================================================
  // Drive and compare
  // ==========================================================================
  int                 drive_index;
  int                 index_u0 = -1;
  int                 index_pipe        [DEPTH] = '{default: -1};
  int                 index_out;
  logic   [DEPTH-1:0] start_pipe = '0;
  logic               start_out;
  longint             mask_beat;
  int                 errors;
  int                 lanes_seen;
  int                 pds_seen;
  int                 resync_seen;
  int                 ue_seen;
  int                 ue_rank_seen      [    3];
  int                 ue_several_seen;
  int                 crc_bad_seen;
  int                 zero_bad_seen;
  int                 realign_seen;
  int                 clears;
  int                 lanes_after_clear;

  always_comb begin
    par_rx_mask = '0;
    for (int lane = 0; lane < S; lane++) par_rx_mask[lane] = parity_slot(mask_beat, lane);
  end

  always_ff @(posedge lclk) begin
    index_u0      <= (cfg_run && rdi_pl_valid) ? drive_index : -1;
    index_pipe[0] <= index_u0;
    for (int stage = 1; stage < DEPTH; stage++) index_pipe[stage] <= index_pipe[stage-1];
    start_pipe <= {start_pipe[DEPTH-2:0], dp_start};
    if (!cfg_run) mask_beat <= 0;
    else if (rxu_beat_valid_u0) mask_beat <= mask_beat + 1;

    // Beats and starts still in the stages at a format clear are dropped
    if (cfg_fmt == BKD_FMT_NONE) begin
      index_u0 <= -1;
      foreach (index_pipe[stage]) index_pipe[stage] <= -1;
      start_pipe <= '0;
    end
  end

  // The transmit window marks the beat being loaded and returns its parity
  // blocks, the receive window marks the beat in u0 and reports each module
  // with a flipped parity bit one cycle later
  int par_tx_beats;
  int par_err_seen;

  always @(posedge lclk) begin
    if (rst_n && par_on) check_parity();
  end

  task automatic check_parity();
    logic [      W-1:0] clean;
    logic [      S-1:0] model;
    logic [MODULES-1:0] expect_err;
    if (txp_load && drive_index >= 0) begin
      clean = beat_data[drive_index] ^ beat_flip[drive_index];
      model = beat_parity[drive_index];
      if (par_tx_mask != model) begin
        fail($sformatf(
             "beat %0d: transmit parity lanes %b, expected %b", drive_index, par_tx_mask, model));
      end
      for (int lane = 0; lane < S; lane++) begin
        if (model[lane] && par_tx_data[lane*512+:512] != clean[lane*512+:512]) begin
          fail($sformatf("beat %0d lane %0d: transmit parity block differs", drive_index, lane));
        end
      end
      if (par_tx_shift != (parity_n < S)) fail("transmit grid shift");
      par_tx_beats++;
    end
    if (rxu_beat_valid_u0 && par_rx_mask_dut != par_rx_mask) begin
      fail($sformatf("receive parity lanes %b, expected %b", par_rx_mask_dut, par_rx_mask));
    end
    expect_err = (index_pipe[0] >= 0) ? beat_par_err[index_pipe[0]] : '0;
    if (par_err_module != expect_err) begin
      fail($sformatf(
           "beat %0d: parity errors %b, expected %b", index_pipe[0], par_err_module, expect_err));
    end
    par_err_seen += $countones(par_err_module);
  endtask

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, text);
  endtask

  assign index_out = index_pipe[DEPTH-1];
  assign start_out = start_pipe[DEPTH-1];

  always @(posedge lclk) begin
    if (rst_n && cfg_fmt == BKD_FMT_NONE) check_cleared();
    else if (rst_n && format == 2) check_outputs();
    else if (rst_n) check_framed();
  end

  task automatic check_outputs();
    int    count;
    bit    last_realign;
    lane_t lane;
    if (index_out < 0) begin
      if (rxu_valid_u3) fail("group without a beat");
      if (rxu_ue_realign) fail("realignment error without a beat");
      if (rxu_ue_hdr_u3 != 16'd0) fail($sformatf("error header %h without a beat", rxu_ue_hdr_u3));
      if (rxu_resync_u3 != start_out)
        fail($sformatf("resync %0b, start %0b", rxu_resync_u3, start_out));
      return;
    end
    count = expect_lanes[index_out].size();
    if (rxu_valid_u3 != (count != 0)) begin
      fail($sformatf("beat %0d: valid %0b, expected %0d lanes", index_out, rxu_valid_u3, count));
    end
    if (rxu_valid_u3 && rxu_lanes_u3 != LANES'((1 << count) - 1)) begin
      fail($sformatf("beat %0d: lanes %b, expected %0d", index_out, rxu_lanes_u3, count));
    end
    if (rxu_valid_u3) begin
      for (int index = 0; index < count && index < LANES; index++) begin
        lane = expect_lanes[index_out][index];
        if (rxu_hdr_u3[index*16+:16] != lane.header) begin
          fail($sformatf(
               "beat %0d lane %0d: header %h, expected %h",
               index_out,
               index,
               rxu_hdr_u3[index*16+:16],
               lane.header
               ));
        end
        if (rxu_pds_u3[index] != lane.pds) begin
          fail($sformatf(
               "beat %0d lane %0d: pds %0b, expected %0b",
               index_out,
               index,
               rxu_pds_u3[index],
               lane.pds
               ));
        end
        if (!lane.pds && rxu_crc_ok_u3[index] != lane.crc_ok) begin
          fail($sformatf(
               "beat %0d lane %0d: crc_ok %0b, expected %0b",
               index_out,
               index,
               rxu_crc_ok_u3[index],
               lane.crc_ok
               ));
        end
        if (!lane.pds && rxu_data_u3[index*512+:512] != lane.payload) begin
          fail($sformatf("beat %0d lane %0d: payload differs", index_out, index));
        end
        lanes_seen++;
        if (clears != 0) lanes_after_clear++;
        if (lane.pds) pds_seen++;
        if (!lane.pds && !lane.crc_ok) crc_bad_seen++;
        if (!lane.pds && !lane.crc_ok && lane.header == 16'd0) zero_bad_seen++;
      end
      if (rxu_pds_u3 & ~rxu_lanes_u3) fail("pds flag outside the lanes");
    end
    if (rxu_resync_u3 != (expect_resync[index_out] || start_out)) begin
      fail($sformatf(
           "beat %0d: resync %0b, expected %0b", index_out, rxu_resync_u3, expect_resync[index_out]
           ));
    end
    if (rxu_ue_realign != expect_ue[index_out]) begin
      fail($sformatf(
           "beat %0d: realignment error %0b, expected %0b",
           index_out,
           rxu_ue_realign,
           expect_ue[index_out]
           ));
    end
    if (rxu_ue_realign && expect_ue[index_out]) begin
      if (rxu_ue_hdr_u3 != expect_ue_hdr[index_out]) begin
        fail($sformatf(
             "beat %0d: error header %h, expected %h (rank %0d)",
             index_out,
             rxu_ue_hdr_u3,
             expect_ue_hdr[index_out],
             expect_ue_rank[index_out]
             ));
      end
      ue_rank_seen[expect_ue_rank[index_out]]++;
      if ($countones(expect_ue_causes[index_out]) > 1) ue_several_seen++;
    end else if (rxu_ue_hdr_u3 != 16'd0) begin
      fail($sformatf("beat %0d: error header %h without an error", index_out, rxu_ue_hdr_u3));
    end
    if (rxu_resync_u3) resync_seen++;
    if (rxu_ue_realign) ue_seen++;
  endtask

  // ==========================================================================
  // Reference receiver, 256-byte formats
  // ==========================================================================
  // Flits are cut from the data slots of each session every 256 bytes and
  // come with the beat that completes them, in slots 0 and 1 at S = 8. A
  // CRC-good flit with an all-zero header is dropped from its slot with a
  // resync, and the other flit keeps its slot. A CRC-bad flit is kept.
  typedef struct {
    bit          kept;
    bit [15:0]   header;
    bit          crc_ok;
    bit [2047:0] data;
  } flit_t;

  flit_t expect_flits        [int][$];
  int    framed_second_alone;
  int    framed_first_alone;

  function automatic void reference_framed();
    bytes_t        held;
    bytes_t        data;
    bytes_t        flit;
    flit_t         entry;
    logic   [15:0] header;
    int            header_at;

    header_at = header_offset();
    for (int beat = 0; beat < beat_data.size(); beat++) begin
      expect_flits[beat]  = {};
      expect_resync[beat] = 1'b0;
    end
    for (int beat = 0; beat < beat_data.size(); beat++) begin
      if (session_first.size() != 0 && beat == session_first[0]) begin
        void'(session_first.pop_front());
        held = {};
      end
      data = beat_bytes(beat);
      held = {held, data};
      while (held.size() >= 256) begin
        flit = held[0:255];
        repeat (256) void'(held.pop_front());
        header       = {flit[header_at+1], flit[header_at]};
        entry.header = header;
        entry.crc_ok = framed_good(flit);
        entry.kept   = (header != 16'd0) || !entry.crc_ok;
        for (int index = 0; index < 256; index++) entry.data[index*8+:8] = flit[index];
        if (!entry.kept) expect_resync[beat] = 1'b1;
        expect_flits[beat].push_back(entry);
      end
      if (expect_flits[beat].size() > SLOTS) begin
        $display("ERROR: beat %0d completes %0d flits", beat, expect_flits[beat].size());
        rule_errors++;
      end
      if (expect_flits[beat].size() == 2) begin
        if (!expect_flits[beat][0].kept && expect_flits[beat][1].kept) framed_second_alone++;
        if (expect_flits[beat][0].kept && !expect_flits[beat][1].kept) framed_first_alone++;
      end
    end
  endfunction

  int framed_flits_seen;
  int framed_pairs_seen;

  task automatic check_framed();
    int                kept;
    bit                resync_expected;
    logic  [LANES-1:0] lanes_expected;
    flit_t             entry;
    int                lane;
    resync_expected = start_out || (index_out >= 0 && expect_resync[index_out]);
    if (rxu_resync_u3 != resync_expected) begin
      fail($sformatf("beat %0d: resync %0b, expected %0b", index_out, rxu_resync_u3, resync_expected
           ));
    end
    if (rxu_resync_u3) resync_seen++;
    if (rxu_ue_realign || rxu_ue_hdr_u3 != 16'd0 || rxu_pds_u3 != '0) begin
      fail("realignment output outside Format 2");
    end
    if (index_out < 0) begin
      if (rxu_valid_u3) fail("group without a beat");
      return;
    end
    kept           = 0;
    lanes_expected = '0;
    foreach (expect_flits[index_out][slot]) begin
      if (expect_flits[index_out][slot].kept) begin
        kept++;
        lanes_expected[slot*4+:4] = 4'b1111;
      end
    end
    if (SLOTS == 1 && kept != 0) lanes_expected = '1;
    if (rxu_valid_u3 != (kept != 0)) begin
      fail($sformatf("beat %0d: valid %0b, expected %0d flits", index_out, rxu_valid_u3, kept));
    end
    if (!rxu_valid_u3) return;
    if (rxu_lanes_u3 != lanes_expected) begin
      fail($sformatf("beat %0d: lanes %b, expected %b", index_out, rxu_lanes_u3, lanes_expected));
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      entry.kept = 1'b0;
      if (slot < expect_flits[index_out].size()) entry = expect_flits[index_out][slot];
      for (int block = 0; block < 4; block++) begin
        lane = slot * 4 + block;
        if (entry.kept) begin
          if (rxu_hdr_u3[lane*16+:16] != entry.header) begin
            fail($sformatf(
                 "beat %0d lane %0d: header %h, expected %h",
                 index_out,
                 lane,
                 rxu_hdr_u3[lane*16+:16],
                 entry.header
                 ));
          end
          if (rxu_crc_ok_u3[lane] != entry.crc_ok) begin
            fail($sformatf(
                 "beat %0d lane %0d: crc_ok %0b, expected %0b",
                 index_out,
                 lane,
                 rxu_crc_ok_u3[lane],
                 entry.crc_ok
                 ));
          end
          if (rxu_data_u3[lane*512+:512] != entry.data[block*512+:512]) begin
            fail($sformatf("beat %0d lane %0d: data differs", index_out, lane));
          end
        end else if (rxu_hdr_u3[lane*16+:16] != 16'd0 || rxu_crc_ok_u3[lane]) begin
          fail($sformatf(
               "beat %0d lane %0d: header or CRC result outside the flits", index_out, lane));
        end else if ($isunknown(rxu_data_u3[lane*512+:512])) begin
          // The value outside the flits is free, but an unknown there shows a
          // read past the beat
          fail($sformatf("beat %0d lane %0d: unknown data outside the flits", index_out, lane));
        end
      end
      if (entry.kept && !entry.crc_ok) crc_bad_seen++;
      if (entry.kept && entry.header == 16'd0) zero_bad_seen++;
    end
    framed_flits_seen += kept;
    if (clears != 0) lanes_after_clear += kept;
    if (kept == 2) framed_pairs_seen++;
  endtask


  // ==========================================================================
  // Format clear
  // ==========================================================================
  // With CLEAR set every session ends as the RDI enters Reset. cfg_run falls
  // after the cut beat, the format and retry are cleared one cycle later, or
  // later by a LinkError dwell of up to DEPTH - 1 cycles, and both are set
  // again CLEAR_HOLD cycles after that. Whatever the stages hold at the clear
  // is dropped, and the next session must run as after reset.
  //
  // The unpacker keeps its outputs masked for DEPTH cycles after the clear
  // ends, so the shortest CLEAR_HOLD of one cycle must drop everything, and
  // with RUN_GAP at 0 the next run starts in the cycle the format is set.
  // The default of 2 * DEPTH stands for the RDI training time.
  int cut_beat         [int];
  int cut_lag          [int];
  int dropped_beats;
  int dropped_groups;
  int dropped_lanes;
  int dropped_pds;
  int dropped_resyncs;
  int dropped_ue;
  int dropped_confirms;
  int dropped_flits;
  int dropped_starts;

  function automatic bit cut_anchor(input int beat);
    if (format == 2) begin
      for (int lane = 0; lane < expect_lanes[beat].size(); lane++)
      if (expect_lanes[beat][lane].pds) return 1'b1;
    end else begin
      for (int slot = 0; slot < expect_flits[beat].size(); slot++)
      if (expect_flits[beat][slot].kept) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int cut_score(input int beat);
    int score;
    score = 0;
    if (format == 2) begin
      for (int lane = 0; lane < expect_lanes[beat].size(); lane++)
      if (expect_lanes[beat][lane].pds) score += 1;
      if (expect_ue[beat]) score += 4;
      if (beat inside {confirm_beats}) score += 2;
    end else begin
      for (int slot = 0; slot < expect_flits[beat].size(); slot++)
      if (expect_flits[beat][slot].kept) score += 1;
      if (expect_resync[beat]) score += 2;
    end
    return score;
  endfunction

  // Session 1 is cut right after its start, before any beat is sent, so that
  // the stages hold its start resync alone. Every other session is cut at a
  // beat with a PDS lane or a kept flit, the last one that ends the best
  // window of beats still in the stages at the clear.
  task automatic choose_cuts();
    int first;
    int last;
    int span;
    int best;
    int best_score;
    int score;

    first = 0;
    for (int session = 0; session < sessions; session++) begin
      last = first;
      while (last + 1 < beat_data.size() && beat_session[last+1] == session) last++;
      if (session == 1 && sessions > 2) begin
        cut_lag[session]  = 0;
        cut_beat[session] = first - 1;
      end else begin
        cut_lag[session] = session % DEPTH;
        span             = DEPTH - cut_lag[session];
        best             = -1;
        best_score       = 0;
        for (int beat = first + 2 * DEPTH; beat <= last; beat++) begin
          if (!cut_anchor(beat)) continue;
          score = 0;
          for (int back = 0; back < span; back++) score += cut_score(beat - back);
          if (score >= best_score) begin
            best       = beat;
            best_score = score;
          end
        end
        if (best < 0) begin
          fail($sformatf("session %0d has no beat to cut at", session));
          best = last;
        end
        cut_beat[session] = best;

        // No gaps ahead of the cut, so that its window fills the stages
        for (int beat = best - DEPTH; beat <= best; beat++) beat_gap[beat] = 0;
      end
      first = last + 1;
    end
  endtask

  task automatic clear_format(input int session);
    cfg_run = 1'b0;
    repeat (cut_lag[session] + 1) @(negedge lclk);
    cfg_fmt   = BKD_FMT_NONE;
    cfg_retry = 1'b0;
    repeat (clear_hold) @(negedge lclk);
    cfg_fmt   = 3'(format);
    cfg_retry = retry[0];
    clears++;
  endtask

  function automatic void count_dropped(input int beat);
    int kept;
    if (beat < 0) return;
    dropped_beats++;
    if (expect_resync[beat]) dropped_resyncs++;
    if (format == 2) begin
      if (expect_lanes[beat].size() != 0) dropped_groups++;
      dropped_lanes += expect_lanes[beat].size();
      for (int lane = 0; lane < expect_lanes[beat].size(); lane++)
      if (expect_lanes[beat][lane].pds) dropped_pds++;
      if (expect_ue[beat]) dropped_ue++;
      if (beat inside {confirm_beats}) dropped_confirms++;
    end else begin
      kept = 0;
      for (int slot = 0; slot < expect_flits[beat].size(); slot++)
      if (expect_flits[beat][slot].kept) kept++;
      if (kept != 0) dropped_groups++;
      dropped_flits += kept;
    end
  endfunction

  // Nothing leaves u3 while the format is cleared
  task automatic check_cleared();
    if (rxu_valid_u3 || rxu_resync_u3 || rxu_pds_u3 != '0 || rxu_ue_realign ||
        rxu_ue_hdr_u3 != 16'd0) begin
      fail($sformatf(
           "format cleared: valid %0b, resync %0b, pds %b, realignment error %0b, header %h",
           rxu_valid_u3,
           rxu_resync_u3,
           rxu_pds_u3,
           rxu_ue_realign,
           rxu_ue_hdr_u3
           ));
    end
    dropped_starts += $countones(start_pipe);
    count_dropped(index_u0);
    foreach (index_pipe[stage]) count_dropped(index_pipe[stage]);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int beat;
    int intent_missed;
    int parity_beats;
    int decoy_taken;

    if (!$value$plusargs("NAME=%s", name)) name = "rxunpack";
    if (!$value$plusargs("FORMAT=%d", format)) format = 2;
    if (!$value$plusargs("ZERO_PCT=%d", zero_pct)) zero_pct = 8;
    if (!$value$plusargs("RETRY=%d", retry)) retry = 1;
    if (!$value$plusargs("PARITY_N=%d", parity_n)) parity_n = 0;
    if (!$value$plusargs("SLOT_START=%d", slot_start)) slot_start = 0;
    if (!$value$plusargs("WINDOW=%d", window)) window = 1024;
    if (!$value$plusargs("BEATS=%d", beats_min)) beats_min = 600;
    if (!$value$plusargs("SESSIONS=%d", sessions)) sessions = 2;
    if (!$value$plusargs("GAP_PCT=%d", gap_pct)) gap_pct = 20;
    if (!$value$plusargs("PDS_FLIP2_PCT=%d", pds_flip2_pct)) pds_flip2_pct = 30;
    if (!$value$plusargs("PDS_FLIP3_PCT=%d", pds_flip3_pct)) pds_flip3_pct = 10;
    if (!$value$plusargs("FALSE_PDS_PCT=%d", false_pds_pct)) false_pds_pct = 2;
    if (!$value$plusargs("CRC_ERR_PCT=%d", crc_err_pct)) crc_err_pct = 3;
    if (!$value$plusargs("FIRST_ERR_PCT=%d", first_err_pct)) first_err_pct = 10;
    if (!$value$plusargs("FIRST_HDR_PCT=%d", first_hdr_pct)) first_hdr_pct = 0;
    if (!$value$plusargs("FILL_ERR_PCT=%d", fill_err_pct)) fill_err_pct = retry ? 0 : 10;
    if (!$value$plusargs("FILL_FLIT_PCT=%d", fill_flit_pct)) fill_flit_pct = retry ? 0 : 10;
    if (!$value$plusargs("FOLLOW_ERR_PCT=%d", follow_err_pct)) follow_err_pct = 0;
    if (!$value$plusargs("FOLLOW_HDR_PCT=%d", follow_hdr_pct)) follow_hdr_pct = 0;
    if (!$value$plusargs("LONE_PCT=%d", lone_pct)) lone_pct = 0;
    if (!$value$plusargs("DECOY_PCT=%d", decoy_pct)) decoy_pct = 0;
    if (!$value$plusargs("PARITY_CHECK=%d", parity_check)) parity_check = 0;
    if (!$value$plusargs("PAR_FLIP_PCT=%d", par_flip_pct)) par_flip_pct = 0;
    if (!$value$plusargs("RUN_TAIL=%d", run_tail)) run_tail = 6;
    if (!$value$plusargs("RUN_GAP=%d", run_gap)) run_gap = 4;
    if (!$value$plusargs("ZERO_BAD_PCT=%d", zero_bad_pct)) zero_bad_pct = 0;
    if (!$value$plusargs("CLEAR=%d", clear)) clear = 0;
    if (!$value$plusargs("CLEAR_HOLD=%d", clear_hold)) clear_hold = 2 * DEPTH;
    if (run_gap < 1) begin
      $display("ERROR: cfg_run must be low for at least one cycle between sessions");
      rule_errors++;
    end
    par_flips    = 0;
    par_mid_flit = 0;
    par_tx_beats = 0;
    par_err_seen = 0;
    if (parity_check != 0 && (slot_start != 0 || window != 1024 || parity_n == 0 ||
                              parity_n > MODULES)) begin
      $display("ERROR: the parity check needs windows of 1024*N slots from slot 0, N <= MODULES");
      rule_errors++;
    end

    this_session = 0;
    rule_errors  = 0;
    fill_flits   = 0;
    if (format != 2) begin
      repeat (sessions) build_framed_session();
      reference_framed();
      errors = rule_errors;
    end else begin
      repeat (sessions) build_session();
      reference();
      errors        = rule_errors;

      // Every run that starts with a good flit after a PDS or implicit PDS
      // that the receiver sees is a realignment point
      intent_missed = 0;
      parity_beats  = 0;
      foreach (run_start_good[index]) begin
        if (!(run_start_good[index] inside {realign_beats})) intent_missed++;
      end
      if (intent_missed != 0) begin
        fail($sformatf("%0d good run starts not taken for realignment", intent_missed));
      end

      // A first flit with a good CRC and a refused header is never one
      if (first_hdr_pct != 0 && run_start_refused.size() == 0) begin
        fail("no run start with a refused header was built");
      end
      foreach (run_start_refused[index]) begin
        if (run_start_refused[index] inside {realign_beats}) begin
          fail($sformatf(
               "run start at beat %0d with a refused header taken for realignment",
               run_start_refused[index]
               ));
        end
      end
      $display("  %0d run starts with a good CRC and a refused header", run_start_refused.size());

      // A good first flit whose follower fails is passed by
      foreach (run_start_passed[index]) begin
        if (run_start_passed[index] inside {realign_beats}) begin
          fail($sformatf(
               "run start at beat %0d with a failed follower taken for realignment",
               run_start_passed[index]
               ));
        end
      end
      if (follow_err_pct + follow_hdr_pct != 0 && run_start_passed.size() == 0) begin
        fail("no run start with a failed follower was built");
      end

      // After a decoy the search goes on with the next beat
      decoy_taken = 0;
      foreach (decoy_beats[index]) begin
        if (decoy_beats[index] inside {realign_beats}) begin
          fail($sformatf("decoy at beat %0d taken for realignment", decoy_beats[index]));
        end
        if (!(decoy_beats[index] inside {passed_beats})) begin
          fail($sformatf("decoy at beat %0d not passed by its follower", decoy_beats[index]));
        end
        if (index < decoy_next.size() && decoy_next[index] == decoy_beats[index] + 1 &&
            (decoy_next[index] inside {realign_beats})) begin
          decoy_taken++;
        end
      end
      if (decoy_pct != 0 && decoy_taken == 0) fail("no run start after a decoy was taken");
      $display("  %0d run starts with a failed follower, %0d decoys, %0d taken in the next beat",
               run_start_passed.size(), decoy_beats.size(), decoy_taken);
    end

    if (clear != 0) begin
      if (clear_hold < 1) begin
        $display("ERROR: the format must stay cleared for at least one cycle");
        errors++;
      end
      choose_cuts();
    end

    // Reset and run each session
    cfg_fmt      = 3'(format);
    cfg_retry    = retry[0];
    cfg_run      = 1'b0;
    dp_start     = 1'b0;
    rdi_pl_valid = 1'b0;
    rdi_pl_data  = '0;
    drive_index  = -1;
    rst_n        = 1'b0;
    repeat (3) @(negedge lclk);
    rst_n = 1'b1;

    beat  = 0;
    // With RUN_TAIL at 0 cfg_run falls right after the last beat of a
    // session, which must still drain, and RUN_GAP at 1 starts the next
    // session while it does
    for (int session = 0; session < sessions; session++) begin
      repeat (run_gap) @(negedge lclk);
      cfg_run  = 1'b1;
      dp_start = 1'b1;
      @(negedge lclk);
      dp_start = 1'b0;
      while (beat < beat_data.size() && beat_session[beat] == session) begin
        // Beats behind the cut are never sent
        if (clear != 0 && beat > cut_beat[session]) begin
          beat++;
          continue;
        end
        repeat (beat_gap[beat]) begin
          rdi_pl_valid = 1'b0;
          rdi_pl_data  = W'({$urandom, $urandom});
          drive_index  = -1;
          @(negedge lclk);
        end
        rdi_pl_valid = 1'b1;
        rdi_pl_data  = beat_data[beat];
        drive_index  = beat;
        @(negedge lclk);
        beat++;
      end
      rdi_pl_valid = 1'b0;
      drive_index  = -1;
      if (clear != 0) begin
        clear_format(session);
      end else begin
        repeat (run_tail) @(negedge lclk);
        cfg_run = 1'b0;
      end
    end
    repeat (DEPTH + 3) @(negedge lclk);

    foreach (beat_parity[index]) if (beat_parity[index] != 0) parity_beats++;
    if (format != 2) begin
      $display(
          "%s: %0d beats (%0d with parity), %0d flits, %0d groups of two, %0d CRC-bad flits, %0d resyncs",
          name, beat_data.size(), parity_beats, framed_flits_seen, framed_pairs_seen, crc_bad_seen,
          resync_seen);
      $display("%s: %0d flits alone in slot 1, %0d alone in slot 0 with a dropped flit behind",
               name, framed_second_alone, framed_first_alone);
      if (framed_flits_seen == 0) fail("no flit was presented");
      if (crc_err_pct != 0 && crc_bad_seen == 0) fail("no CRC-bad flit was presented");
      if (zero_pct != 0 && resync_seen <= sessions) fail("no all-zero header was dropped");
      if (SLOTS > 1 && framed_pairs_seen == 0) fail("no group of two flits was presented");
      if (SLOTS > 1 && zero_pct != 0 && (framed_second_alone == 0 || framed_first_alone == 0)) begin
        fail("an all-zero header was not met in each slot of a pair");
      end
    end else begin
      $display(
          "%s: %0d beats (%0d with parity), %0d lanes, %0d PDS lanes, %0d CRC-bad lanes, %0d resyncs, %0d realignments, %0d realignment errors",
          name, beat_data.size(), parity_beats, lanes_seen, pds_seen, crc_bad_seen, resync_seen,
          realign_beats.size(), ue_seen);
      $display(
          "%s: realignment error headers from an earlier fill %0d, a first flit %0d, a PDS fill %0d",
          name, ue_rank_seen[0], ue_rank_seen[1], ue_rank_seen[2]);
      $display("%s: %0d beats with several realignment errors, %0d PDS flits placed in a fill",
               name, ue_several_seen, fill_flits);
      if (lanes_seen == 0 || realign_beats.size() == 0) fail("nothing was presented");
      if (pds_seen == 0) fail("no PDS lane was presented");
      if (!retry && ue_seen == 0) fail("no realignment error was reported");
      if (!retry && (follow_err_pct + follow_hdr_pct + decoy_pct) != 0 && follow_ue == 0) begin
        fail("no realignment error for a failed follower was expected");
      end
      $display("%s: %0d realignment errors for a failed follower expected", name, follow_ue);
    end
    $display("%s: %0d CRC-bad flits with a zero header", name, zero_bad_seen);
    if (clear != 0) begin
      $display(
          "%s: %0d format clears, %0d beats dropped in the stages, %0d groups, %0d lanes, %0d PDS lanes, %0d resyncs, %0d starts",
          name, clears, dropped_beats, dropped_groups, dropped_lanes, dropped_pds, dropped_resyncs,
          dropped_starts);
      $display(
          "%s: dropped %0d realignment errors, %0d first groups of a realignment, %0d flits; %0d lanes or flits presented after a clear",
          name, dropped_ue, dropped_confirms, dropped_flits, lanes_after_clear);
      if (clears != sessions) fail("a session ended without a format clear");
      if (dropped_groups == 0) fail("no group was dropped by a format clear");
      if (dropped_resyncs + dropped_starts == 0) fail("no resync was dropped by a format clear");
      if (sessions > 2 && dropped_starts == 0) fail("no start resync was dropped");
      if (lanes_after_clear == 0) fail("nothing was presented after a format clear");
      if (format == 2 && dropped_pds == 0) fail("no PDS lane was dropped");
      if (format == 2 && dropped_ue + dropped_confirms == 0) fail("no realignment was dropped");
      if (format != 2 && dropped_flits == 0) fail("no flit was dropped");
    end
    if (zero_bad_pct != 0 && zero_bad_seen == 0) fail("no CRC-bad flit with a zero header");
    if (parity_n != 0 && parity_beats == 0) fail("no parity slot was placed");
    if (parity_check != 0) begin
      $display(
          "%s: parity on %0d transmit beats, %0d flipped bits, %0d module errors, %0d windows ending inside a flit",
          name, par_tx_beats, par_flips, par_err_seen, par_mid_flit);
      if (par_tx_beats == 0) fail("no beat was loaded on the transmit side");
      if (par_flip_pct != 0 && par_err_seen == 0) fail("no parity error was reported");
    end
    if (errors == 0) $display("BKD_TEST PASS %s", name);
    else $display("BKD_TEST FAIL %s: %0d errors", name, errors);
    $finish;
  end

endmodule
