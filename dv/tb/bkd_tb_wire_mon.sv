// ============================================================================
// bkd_tb_wire_mon.sv : RDI decoder and checker for one direction
// ============================================================================

module bkd_tb_wire_mon #(
    parameter int S      = 4,
    parameter int TX     = 0,
    parameter int STACKS = 2
) (
    input logic             clk,
    input logic             tx_rst_n,
    input logic             rx_rst_n,
    // Sender's RDI output
    input logic             tx_valid,
    input logic [S*512-1:0] tx_data,
    input logic             tx_trdy,
    input logic [      3:0] tx_sts,
    input logic             tx_stallack,
    input logic [      2:0] tx_format,
    // Receiver's RDI input, with the channel's tags
    input logic             rx_valid,
    input logic [S*512-1:0] rx_data,
    input logic [    S-1:0] rx_sof,
    input logic [    S-1:0] rx_parity,
    input logic [    S-1:0] rx_bad,
    input logic [      3:0] rx_sts,
    input logic [      2:0] rx_format
);

  import bkd_ref_pkg::*;
  import bkd_tb_pkg::*;

  localparam int RX = 1 - TX;

  // A Format 1 beat of 512 bytes goes to the boards as two 256-byte halves
  localparam int HALVES = (S == 8) ? 2 : 1;
  localparam int HALF_BITS = S * 512 / HALVES;
  localparam logic [3:0] ST_RESET = 4'b0000;
  localparam logic [3:0] ST_ACTIVE = 4'b0001;

  // ==========================================================================
  // Settings and counts
  // ==========================================================================
  int                tx_flits = 0;
  int                rx_flits = 0;
  int                rx_crc_bad = 0;
  int                rx_gaps = 0;
  int                rx_off_grid = 0;
  int                rx_off_grid_expected = 0;
  int                idle_nops = 0;

  f2_tx_stream       tx_stream;
  f2_rx_stream       rx_stream;

  longint            cycle = 0;
  parity_slots       tx_slots;
  flit_t             tx_flit;
  int                tx_blocks;
  longint            tx_first_cycle;
  int                tx_start_lane;
  longint            tx_position;
  longint            tx_data_bytes;
  logic        [3:0] tx_sts_last;
  logic              tx_stallack_last;
  bit                tx_rst_seen;
  bit          [7:0] last_ack;
  bit                last_ack_valid;
  longint            last_ackhdr_cycle;
  int                window;

  flit_t             rx_flit;
  int                rx_blocks;
  bit                rx_flit_bad;
  logic        [3:0] rx_sts_last;
  logic        [3:0] rx_sts_held;

  bit                trace;
  bit                nop_check;

  // Realignment timing: for the first flits of each realignment, the lclk of
  // the beat from which the flit may be delivered, keyed like the FDI probes
  typedef struct {
    logic [63:0] key;
    longint      ready_cycle;
    int          index;
  } realign_probe_t;

  bit             realign_watch = 1'b0;
  int             realign_count = 0;
  realign_probe_t realign_probes       [$];
  longint         rx_block_cycle       [longint];
  longint         realign_start;
  int             realign_index = -1;

  initial begin
    trace             = $test$plusargs("TRACE");
    nop_check         = $test$plusargs("NOP_CHECK");
    tx_slots          = new(0);
    tx_stream         = new();
    rx_stream         = new();
    tx_blocks         = 0;
    tx_data_bytes     = 0;
    rx_blocks         = 0;
    tx_sts_last       = ST_RESET;
    rx_sts_last       = ST_RESET;
    rx_sts_held       = ST_RESET;
    tx_stallack_last  = 1'b0;
    last_ack_valid    = 1'b0;
    last_ackhdr_cycle = 0;
  end

  // A test that forges windows on purpose sets rx_off_grid_expected first and
  // calls this at its end
  function automatic void check_off_grid();
    if (rx_off_grid != rx_off_grid_expected)
      report_error($sformatf(
                   "the reference receiver of side %0d realigned off the grid %0d times, expected %0d",
                   RX,
                   rx_off_grid,
                   rx_off_grid_expected
                   ));
  endfunction

  function automatic bit format_known(logic [2:0] format);
    return format >= FMT_RAW && format <= FMT_LAT_FULL;
  endfunction

  function automatic bit format_256(logic [2:0] format);
    return format >= FMT_STD_END && format <= FMT_LAT_FULL;
  endfunction

  // ==========================================================================
  // Transmit side
  // ==========================================================================
  function automatic void tx_complete(int fmt);
    string        error;
    int           new_before;
    int           replays_before;
    logic  [15:0] raw;
    hdr_t         h;
    logic  [63:0] key;

    tx_flits++;
    raw = flit_hdr(fmt, tx_flit);
    h   = hdr_decode(raw);

    // The number in an Ack or Nak is the receiver's last good number, so it
    // never moves backwards and never runs ahead of what the reference took
    // in. The reference can be ahead, by up to one window, when the receiver
    // discards flits on overflow.
    if (raw != 0 && (h.cmd == CMD_ACK || h.cmd == CMD_NAK) && h.seq != 0) begin
      if (rx_model[TX].good_seq == 0 || seq_behind(h.seq, rx_model[TX].good_seq) > window)
        report_error($sformatf(
                     "side %0d sends %s of %0d but has taken in only up to %0d",
                     TX,
                     h.cmd == CMD_ACK ? "Ack" : "Nak",
                     h.seq,
                     rx_model[TX].good_seq
                     ));
      if (last_ack_valid && seq_behind(last_ack, h.seq) > window)
        report_error($sformatf(
                     "side %0d sends %s of %0d after one of %0d",
                     TX,
                     h.cmd == CMD_ACK ? "Ack" : "Nak",
                     h.seq,
                     last_ack
                     ));
      last_ack       = h.seq;
      last_ack_valid = 1'b1;
    end

    // Without parity the stream can pause at every flit boundary that is a
    // beat boundary, so an unmarked NOP with an Ack there needs a receive
    // event since the previous Ack/Nak header (the slack covers the receive
    // pipeline). A NOP in slot 1 of a 512-byte beat fills the beat. A Nak
    // stays scheduled, so Nak NOPs may repeat.
    if (raw != 0 && h.protid == 2'b00 && !h.stack_id && h.cmd == CMD_ACK && tx_start_lane == 0 &&
        monitor[TX].parity_n == 0 && rx_event_cycle[TX] + 32 < last_ackhdr_cycle) begin
      idle_nops++;
      if (nop_check)
        report_error($sformatf(
                     "side %0d sends an Ack NOP at lclk %0d with no Ack pending", TX, tx_first_cycle
                     ));
    end
    if (raw != 0 && (h.cmd == CMD_ACK || h.cmd == CMD_NAK)) last_ackhdr_cycle = tx_first_cycle;
    if (h.protid != 0 && h.stack_id >= STACKS)
      report_error($sformatf("side %0d sends a flit of stack %0d", TX, h.stack_id));

    if (monitor[TX].first_tx < 0) monitor[TX].first_tx = tx_first_cycle;
    if (raw != 0 && h.protid == 2'b00 && h.stack_id && monitor[TX].first_hs_tx < 0)
      monitor[TX].first_hs_tx = tx_first_cycle;
    if (trace) $display("[%0d] tx %0d %s", cycle, TX, hdr_text(raw));

    // Bad CRC at the source. The channel has not touched the flit yet, and
    // PDS, fill and parity slots never reach this point.
    if (!flit_crc_ok(fmt, tx_flit)) begin
      report_error($sformatf(
                   "side %0d sends a bad CRC at lclk %0d, format %0d, data byte %0d, %s",
                   TX,
                   tx_first_cycle,
                   fmt,
                   tx_position,
                   hdr_text(
                       raw
                   )
                   ));
      return;
    end

    new_before     = tx_check[TX].new_flits;
    replays_before = tx_check[TX].replays;
    error          = tx_check[TX].take(fmt, tx_flit, tx_first_cycle);
    if (tx_check[TX].replays != replays_before)
      monitor[TX].replay_tx_cycles.push_back(tx_first_cycle);
    if (error != "") report_error($sformatf("side %0d transmit: %s", TX, error));
    if (tx_check[TX].new_flits != new_before) begin
      if (monitor[TX].measure) monitor[TX].payload_blocks += (fmt == FMT_68B) ? 1 : 4;
      // A flit numbered as new must be one the FDI has just handed over;
      // anything else is a replay that lost its explicit number
      key = flit_key(fdi_view(fmt, tx_flit));
      if (!fdi_in_cycle[TX].exists(key)) begin
        report_error(
            $sformatf(
            "side %0d sends %s as a new flit, but it is not a new FDI flit", TX, hdr_text(raw)));
      end else begin
        if (tx_first_cycle - fdi_in_cycle[TX][key] > fdi_to_rdi_max)
          fdi_to_rdi_max = tx_first_cycle - fdi_in_cycle[TX][key];
        fdi_in_cycle[TX].delete(key);
      end
    end
  endfunction

  // Format 1: every beat is the next beat of stack 0, unchanged
  function automatic void tx_raw_beat();
    flit_t beat;
    tx_flits++;
    if (monitor[TX].measure) monitor[TX].payload_blocks += S;
    for (int half = 0; half < HALVES; half++) begin
      beat               = '0;
      beat[0+:HALF_BITS] = tx_data[half*HALF_BITS+:HALF_BITS];
      model_board[TX][0].take(beat);
    end
  endfunction

  // Format 2: flits, PDS and implicit PDS found in the beat just taken
  function automatic void tx_f2_drain();
    f2_unit_t        unit;
    logic     [15:0] expected;
    while (tx_stream.errors.size() > 0)
    report_error($sformatf("side %0d transmit: %s", TX, tx_stream.errors.pop_front()));
    while (tx_stream.done.size() > 0) begin
      unit = tx_stream.done.pop_front();
      case (unit.kind)
        F2_FLIT: begin
          tx_flit        = unit.flit;
          tx_first_cycle = unit.cycle;
          tx_start_lane  = 0;
          tx_position    = unit.position;
          tx_complete(FMT_68B);
        end
        F2_PDS: begin
          monitor[TX].tx_pds++;
          expected = pds_make(monitor[TX].retry ? seq_next(tx_check[TX].newest_seq) : 8'd0);
          if (trace) $display("[%0d] tx %0d PDS %04h at %0d", cycle, TX, unit.hdr, unit.position);
          if (unit.hdr != expected)
            report_error($sformatf(
                         "side %0d sends PDS %04h at data byte %0d, expected %04h",
                         TX,
                         unit.hdr,
                         unit.position,
                         expected
                         ));
          tx_check[TX].pds(1'b0, 1'b0);
        end
        default: begin
          monitor[TX].tx_implicit++;
          if (trace) $display("[%0d] tx %0d implicit PDS at %0d", cycle, TX, unit.position);
          tx_check[TX].pds(1'b1, unit.position == 0);
        end
      endcase
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (monitor[TX].measure && tx_sts == ST_ACTIVE) monitor[TX].measure_cycles++;

    if (!tx_rst_n) begin
      if (!tx_rst_seen) begin
        tx_check[TX].clear();
        rx_model[TX].clear();
        last_ack_valid = 1'b0;
      end
      tx_rst_seen = 1'b1;
    end else begin
      tx_rst_seen = 1'b0;
    end

    if (tx_sts == ST_RESET && tx_sts_last != ST_RESET) begin
      tx_check[TX].clear();
      last_ack_valid = 1'b0;
    end
    window             = tx_check[TX].capacity(int'(tx_format));
    monitor[TX].format = int'(tx_format);
    tx_check[TX].retry = monitor[TX].retry;
    rx_model[RX].retry = monitor[TX].retry;
    rx_stream.retry    = monitor[TX].retry;
    if (tx_sts == ST_ACTIVE && tx_sts_last != ST_ACTIVE) tx_check[TX].active_entry();
    if (tx_sts != ST_ACTIVE || !tx_rst_n) begin
      tx_slots.n = monitor[TX].parity_n;
      tx_slots.restart();
      tx_stream.restart();
      tx_blocks     = 0;
      tx_data_bytes = 0;
    end

    if (tx_stallack && !tx_stallack_last && (tx_blocks != 0 || !tx_stream.may_pause()))
      report_error($sformatf("side %0d acknowledges a stall inside a flit or a fill", TX));
    if (tx_stallack && tx_valid)
      report_error($sformatf("side %0d drives valid while acknowledging a stall", TX));

    if (tx_valid && tx_trdy && tx_rst_n) begin
      if (!format_known(tx_format)) begin
        report_error(
            $sformatf(
            "side %0d sends beats in format %0d, which the monitor cannot decode", TX, tx_format));
      end else begin
        if (tx_format == FMT_RAW) begin
          tx_raw_beat();
        end else if (tx_format == FMT_68B) begin
          for (int lane = 0; lane < S; lane++) begin
            if (!tx_slots.next_slot()) tx_stream.block(tx_data[lane*512+:512], cycle);
          end
          tx_stream.end_beat();
          tx_f2_drain();
        end else begin
          for (int lane = 0; lane < S; lane++) begin
            if (!tx_slots.next_slot()) begin
              if (tx_blocks == 0) begin
                tx_first_cycle = cycle;
                tx_start_lane  = lane;
                tx_position    = tx_data_bytes;
              end
              tx_flit[tx_blocks*512+:512] = tx_data[lane*512+:512];
              tx_blocks++;
              tx_data_bytes += 64;
              if (tx_blocks == 4) begin
                tx_complete(int'(tx_format));
                tx_blocks = 0;
              end
            end
          end
        end
      end
    end else if (!tx_valid && tx_blocks != 0 && tx_sts == ST_ACTIVE && tx_rst_n) begin
      report_error($sformatf("side %0d pauses its stream inside a flit", TX));
    end else if (!tx_valid && tx_format == FMT_68B && !tx_stream.may_pause() &&
                 tx_sts == ST_ACTIVE && tx_rst_n) begin
      report_error($sformatf(
                   "side %0d pauses its Format 2 stream at data byte %0d without a PDS and its fill",
                   TX,
                   tx_stream.data_bytes
                   ));
    end

    tx_sts_last              = tx_sts;
    tx_stallack_last         = tx_stallack;
    monitor[TX].tx_may_pause = tx_stream.may_pause();
  end

  // ==========================================================================
  // Receive side
  // ==========================================================================
  function automatic void mark_link_lossy();
    for (int s = 0; s < 2; s++) begin
      dut_board[TX][s].mark_lossy();
      model_board[TX][s].mark_lossy();
    end
  endfunction

  function automatic void rx_complete(int fmt, bit on_grid);
    bit                crc_ok;
    logic       [15:0] raw;
    hdr_t              h;
    rx_action_e        action;
    bit                nak_before;

    rx_flits++;
    crc_ok = flit_crc_ok(fmt, rx_flit);
    raw    = flit_hdr(fmt, rx_flit);
    h      = hdr_decode(raw);
    // Format 2 flits share blocks, and the channel marks blocks, so only a bad
    // CRC without a marked block is certain. After a realignment off the
    // sender's grid the windows fail without a flip, so they are not checked,
    // and the realignment itself is an error unless the test forged it.
    if (rx_flit_bad && crc_ok && fmt != FMT_68B)
      report_error($sformatf("reference CRC passes a flit corrupted by the channel, side %0d", RX));
    if (!rx_flit_bad && !crc_ok && on_grid)
      report_error($sformatf("flit from side %0d arrives with a bad CRC and no channel error", TX));
    if (!crc_ok) begin
      rx_crc_bad++;
      monitor[TX].rx_crc_bad++;
    end

    nak_before = rx_model[RX].nak_scheduled;
    action     = rx_model[RX].take(crc_ok, raw);

    // A CRC-good flit discarded with no Nak scheduled shows a gap in the
    // numbers. A flip in the first flit after a PDS is found only this way,
    // because the receiver is still realigning there and passes the flit by
    // with no CRC error, then discards the explicit flit it locks on.
    if (action == RX_DISCARD && !nak_before) rx_gaps++;

    // With retry off the flit is lost and the link goes to LinkError, which
    // may take anything still pending with it
    if (action == RX_CRC_BAD && !monitor[TX].retry) mark_link_lossy();
    if (!crc_ok || (raw != 0 && (h.protid != 2'b00 || h.stack_id))) rx_event_cycle[RX] = cycle;
    if (trace)
      $display(
          "[%0d] rx %0d crc %0d %s %s E %0d",
          cycle,
          RX,
          crc_ok,
          hdr_text(
              raw
          ),
          action.name(),
          rx_model[RX].expect_seq
      );
    if (crc_ok && raw != 0 && (h.cmd == CMD_ACK || h.cmd == CMD_NAK))
      tx_check[RX].ack_received(h.seq, cycle);
    if (crc_ok && raw != 0 && h.cmd == CMD_NAK) monitor[RX].nak_rx_cycles.push_back(cycle);
    if (action == RX_ACCEPT) begin
      if (h.stack_id >= STACKS) begin
        report_error($sformatf("side %0d receives a flit of stack %0d", RX, h.stack_id));
      end else begin
        model_board[TX][h.stack_id].take(fdi_view(fmt, rx_flit));
        rdi_in_cycle[RX][flit_key(fdi_view(fmt, rx_flit))] = cycle;
      end
    end
  endfunction

  // A candidate is decided in the beat that holds the last byte of its
  // follower, and any later flit of the realignment in the beat that holds
  // its own last byte. Only flits that the reference accepts are timed.
  function automatic void realign_probe(flit_t flit, bit taken);
    realign_probe_t probe;
    longint         last;
    if (realign_index < 0) return;
    last = realign_start + ((realign_index == 0) ? 2 * F2_BYTES : (realign_index + 1) * F2_BYTES) - 1;
    last = (last / 64) * 64;
    if (taken && rx_block_cycle.exists(last)) begin
      probe.key         = flit_key(fdi_view(FMT_68B, flit));
      probe.ready_cycle = rx_block_cycle[last];
      probe.index       = realign_index;
      realign_probes.push_back(probe);
    end
    realign_index = (realign_index < 3) ? realign_index + 1 : -1;
  endfunction

  // Format 2: the receiver's rules over the data lanes of the beat just taken
  function automatic void rx_f2_beat();
    f2_rx_event_t event_in;
    int           accepted;
    for (int lane = 0; lane < S; lane++) begin
      if (!rx_parity[lane]) begin
        if (realign_watch) rx_block_cycle[rx_stream.data_bytes] = cycle;
        rx_stream.block(rx_data[lane*512+:512], rx_bad[lane], rx_sof[lane]);
      end
    end
    rx_stream.end_beat();
    while (rx_stream.next(
        rx_model[RX].expect_seq, event_in
    )) begin
      case (event_in.kind)
        RXE_FLIT: begin
          rx_flit     = event_in.flit;
          rx_flit_bad = event_in.bad;
          accepted    = rx_model[RX].accepted;
          rx_complete(FMT_68B, event_in.on_grid);
          realign_probe(event_in.flit, rx_model[RX].accepted != accepted);
        end
        RXE_PDS: begin
          realign_index = -1;
          monitor[TX].rx_pds++;
          rx_model[RX].resync();
          if (trace) $display("[%0d] rx %0d PDS %04h", cycle, RX, event_in.hdr);
        end
        RXE_ZERO: begin
          realign_index = -1;
          monitor[TX].rx_zero++;
          rx_model[RX].resync();
        end
        RXE_REALIGNED: begin
          monitor[TX].rx_realigns++;
          if (realign_watch) begin
            realign_count++;
            realign_start = event_in.position;
            realign_index = 0;
          end
          if (!event_in.on_grid) begin
            rx_off_grid++;
            if (trace)
              $display("[%0d] rx %0d realigned off the grid at %0d", cycle, RX, event_in.position);
            if (rx_off_grid > rx_off_grid_expected)
              report_error($sformatf(
                           "the reference receiver of side %0d realigns off the grid at data byte %0d, header %04h",
                           RX,
                           event_in.position,
                           event_in.hdr
                           ));
          end
        end
        RXE_FILL_ERROR: begin
          monitor[TX].rx_fill_errors++;
          mark_link_lossy();
        end
        default: begin
          monitor[TX].rx_realign_errors++;
          mark_link_lossy();
        end
      endcase
    end
  endfunction

  // Format 1: each beat is delivered to stack 0 as it arrived
  function automatic void rx_raw_beat();
    flit_t beat;
    rx_flits++;
    if (rx_bad != '0) monitor[TX].rx_raw_corrupted++;
    for (int half = 0; half < HALVES; half++) begin
      beat               = '0;
      beat[0+:HALF_BITS] = rx_data[half*HALF_BITS+:HALF_BITS];
      dut_board[TX][0].push(beat, cycle);
    end
  endfunction

  always @(posedge clk) begin
    if (!rx_rst_n) begin
      rx_blocks = 0;
      rx_stream.restart();
    end

    // The adapter takes a beat by its registered copy of the RDI status,
    // which is the status of the cycle before
    if (rx_sts_last == ST_RESET && rx_sts_held != ST_RESET) rx_model[RX].clear();
    if (rx_sts_last == ST_ACTIVE && rx_sts_held != ST_ACTIVE) rx_model[RX].resync();
    if (rx_sts_last != ST_ACTIVE || !format_known(rx_format)) begin
      rx_blocks = 0;
      rx_stream.restart();
    end

    if (rx_valid && rx_rst_n && rx_sts_last == ST_ACTIVE && rx_format == FMT_RAW) begin
      rx_raw_beat();
    end else if (rx_valid && rx_rst_n && rx_sts_last == ST_ACTIVE && rx_format == FMT_68B) begin
      rx_f2_beat();
    end else if (rx_valid && rx_rst_n && rx_sts_last == ST_ACTIVE && format_256(rx_format)) begin
      for (int lane = 0; lane < S; lane++) begin
        if (!rx_parity[lane]) begin
          if (rx_sof[lane]) begin
            rx_blocks   = 0;
            rx_flit_bad = 1'b0;
          end
          if (rx_sof[lane] || rx_blocks != 0) begin
            rx_flit[rx_blocks*512+:512] = rx_data[lane*512+:512];
            rx_flit_bad |= rx_bad[lane];
            rx_blocks++;
            if (rx_blocks == 4) begin
              rx_complete(int'(rx_format), 1'b1);
              rx_blocks = 0;
            end
          end
        end
      end
    end

    rx_sts_held = rx_sts_last;
    rx_sts_last = rx_sts;
  end

endmodule
