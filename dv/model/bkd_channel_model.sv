// ============================================================================
// bkd_channel_model.sv : RDI main band, one direction, with bit errors
// ============================================================================

module bkd_channel_model #(
    parameter int S = 4
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             tx_valid,
    input  logic [S*512-1:0] tx_data,
    output logic             tx_trdy,
    input  logic [      3:0] tx_sts,
    input  logic [      3:0] rx_sts,
    output logic             rx_valid,
    output logic [S*512-1:0] rx_data,
    output logic [    S-1:0] rx_sof,
    output logic [    S-1:0] rx_parity,
    output logic [    S-1:0] rx_bad
);

  import bkd_rand_pkg::*;
  import bkd_ref_pkg::*;

  localparam logic [3:0] ST_ACTIVE = 4'b0001;

  // Random flips stay in bytes 0 to 245, which the CRCs cover in every
  // 256-byte format; Formats 3 and 4 leave bytes 246 to 255 unprotected.
  localparam int COVERED_BITS = 246 * 8;

  // ==========================================================================
  // Settings
  // ==========================================================================
  int            latency = 8;
  int            error_every = 0;
  int            trdy_percent = 100;
  int            parity_n = 0;
  int            force_flits = 0;
  int            force_bits = 1;
  int            force_at = -1;
  int            force_skip = 0;

  // Format 2: the channel follows the sender's 68-byte grid. Each queued
  // mask is XORed into the header {B1, B0} of the next payload flit, or of
  // the next PDS after a payload flit (clear payload_seen when queueing), and
  // each fill flip sets a bit in byte 10 of the next PDS. rx_sof marks a block
  // whose byte 0 starts a flit on that grid.
  int            format = 0;
  bit            payload_seen = 1'b0;
  logic   [15:0] pds_flips               [$];
  logic   [15:0] hdr_flips               [$];
  int            fill_flips = 0;

  // Formats 3 to 6: the next flit whose header {B1, B0} equals the first
  // entry of header_match has that header XORed with the first entry of
  // header_xor. header_offset is the header's byte in the flit (236 in
  // Format 3, else 0).
  int            header_offset = 0;
  logic   [15:0] header_match            [$];
  logic   [15:0] header_xor              [$];
  int            headers_matched = 0;

  // Format 2: while zero_headers is above 0, the header of each payload flit
  // after zero_skip more is cleared to 0000h. With zero_aligned set, only a
  // flit whose next beat starts with a later flit is taken, so a receiver
  // that reads the cleared header as an all-zero one can realign on that
  // flit at once. Without parity only.
  int            zero_headers = 0;
  int            zero_skip = 0;
  bit            zero_aligned = 1'b0;
  int            headers_zeroed = 0;
  longint        zeroed_cycle = -1;

  // Directed flips: absolute transmitted beat number and bit of the beat
  longint        flip_beat               [$];
  int            flip_bit                [$];

  // Parity flip: bit 0 of one byte of the parity slot that follows
  // parity_flip_skip further parity slots; the lane used is reported back
  int            parity_flip_skip = -1;
  int            parity_flip_byte = 0;
  int            parity_flip_lane = -1;

  // Format 2 false lock, one shot, S of 2 or more and no parity. The first
  // flit after the next pause is corrupted, so the receiver realigns, and the
  // window at byte 0 of lane 0 of the beat false_lock_beats beats later,
  // which lies inside a flit, is rewritten into an unmarked NOP whose CRC
  // matches. A realigning receiver then locks off the sender's grid.
  // false_lock_hdr can replace the NOP header.
  int            false_lock_beats = 0;
  int            false_lock_hdr = 'h1000;
  int            false_lock_wait = -1;
  int            false_locks = 0;

  // Counts
  longint        beats_sent = 0;
  longint        active_beats = 0;
  longint        beats_dropped = 0;
  int            flits_corrupted = 0;
  longint        beats_corrupted = 0;
  int            headers_corrupted = 0;
  int            pds_corrupted = 0;
  int            fills_corrupted = 0;

  // ==========================================================================
  // State
  // ==========================================================================
  typedef struct {
    longint           due;
    logic [S*512-1:0] data;
    logic [S-1:0]     sof;
    logic [S-1:0]     parity;
    logic [S-1:0]     bad;
  } beat_t;

  beat_t              line                                           [$];
  parity_slots        slots;
  f2_tx_stream        stream;
  longint             bad_unit;
  longint             fill_unit;
  logic        [15:0] header_mask;
  longint             header_unit;
  int                 block_in_flit;
  bit                 flit_bad;
  int                 flips                                          [$];
  logic               trdy_gate;
  longint             cycle;

  // Random streams
  int unsigned        trdy_stream = bkd_seed($sformatf("%m.trdy"));
  int unsigned        error_stream = bkd_seed($sformatf("%m.error"));
  int unsigned        flip_stream = bkd_seed($sformatf("%m.flip"));

  initial begin
    slots         = new(0);
    stream        = new();
    bad_unit      = -1;
    fill_unit     = -1;
    header_unit   = -1;
    block_in_flit = 0;
    flit_bad      = 1'b0;
    trdy_gate     = 1'b1;
    cycle         = 0;
  end

  assign tx_trdy = (tx_sts == ST_ACTIVE) && trdy_gate;

  task automatic corrupt_beat(longint beat, int bit_index);
    flip_beat.push_back(beat);
    flip_bit.push_back(bit_index);
  endtask

  // Pick distinct bit positions in one flit
  function automatic void choose_flips(int count);
    int position;
    bit fresh;
    flips.delete();
    while (flips.size() < count) begin
      position =
          bkd_range(flip_stream, (format == FMT_68B) ? F2_BYTES * 8 - 1 : COVERED_BITS - 1, 0);
      fresh = 1'b1;
      foreach (flips[i]) if (flips[i] == position) fresh = 1'b0;
      if (fresh) flips.push_back(position);
    end
  endfunction

  // The forced flits follow force_skip flits that pass intact, and each takes
  // the bit force_at when it is set, so that a test can keep a flip off the
  // Format 2 header, where it can read as a PDS
  function automatic void choose_forced();
    if (force_at >= 0) begin
      flips.delete();
      flips.push_back(force_at);
    end else begin
      choose_flips(force_bits);
    end
  endfunction

  // Format 2 block: flips by byte role on the sender's grid. Returns 1 when
  // a bit of the block was flipped.
  function automatic bit corrupt_f2(ref logic [511:0] data);
    logic [511:0] original;
    logic [ 15:0] raw;
    int           zero_gap;
    original = data;
    stream.block(data, cycle);
    for (int b = 0; b < 64; b++) begin
      case (stream.role[b])
        ROLE_FLIT: begin
          if (stream.offset[b] == 0) begin
            raw = data[b*8+:16];
            if (force_flits > 0 && force_skip > 0) begin
              force_skip--;
            end else if (force_flits > 0) begin
              force_flits--;
              bad_unit = stream.unit_of[b];
              choose_forced();
            end else if (error_every > 0 && bkd_range(error_stream, error_every - 1, 0) == 0) begin
              bad_unit = stream.unit_of[b];
              choose_flips(bkd_range(error_stream, 3, 1));
            end
            if (bad_unit == stream.unit_of[b]) flits_corrupted++;
            if (raw[7:6] != 2'b00) payload_seen = 1'b1;
            if (raw[7:6] != 2'b00 && hdr_flips.size() > 0) begin
              header_mask = hdr_flips.pop_front();
              header_unit = stream.unit_of[b];
              if (header_mask != 0) headers_corrupted++;
            end
            zero_gap = S * 64 - int'((stream.data_bytes - 64 + b) % (S * 64));
            if (raw[7:6] != 2'b00 && zero_headers > 0 && (!zero_aligned || zero_gap % F2_BYTES == 0))
            begin
              if (zero_skip > 0) begin
                zero_skip--;
              end else begin
                zero_headers--;
                header_mask = raw;
                header_unit = stream.unit_of[b];
                headers_zeroed++;
                zeroed_cycle = cycle;
              end
            end
          end
          if (bad_unit == stream.unit_of[b]) begin
            foreach (flips[i]) begin
              if (flips[i] / 8 == stream.offset[b]) data[b*8+flips[i]%8] ^= 1'b1;
            end
          end
          if (header_unit == stream.unit_of[b] && stream.offset[b] < 2)
            data[b*8+:8] ^= header_mask[stream.offset[b]*8+:8];
        end
        ROLE_PDS: begin
          if (stream.offset[b] == 0) begin
            header_mask = 16'h0000;
            if (pds_flips.size() > 0 && payload_seen) begin
              header_mask  = pds_flips.pop_front();
              payload_seen = 1'b0;
            end
            header_unit = stream.unit_of[b];
            if (header_mask != 0) pds_corrupted++;
            if (fill_flips > 0) begin
              fill_flips--;
              fill_unit = stream.unit_of[b];
              fills_corrupted++;
            end
          end
          data[b*8+:8] ^= header_mask[stream.offset[b]*8+:8];
        end
        default: begin
          if (fill_unit == stream.unit_of[b] && stream.offset[b] == 10) data[b*8+1] ^= 1'b1;
        end
      endcase
    end
    return data != original;
  endfunction

  // Lane 0 of a beat that starts the stream again carries the first flit, and
  // a later lane 0 whose byte 0 is inside a flit carries the forged window
  function automatic void false_lock(ref beat_t beat, input bit restart_beat,
                                     input bit second_in_flit);
    flit_t        window;
    logic  [15:0] crc;
    if (false_lock_beats == 0) return;
    if (false_lock_wait < 0) begin
      if (restart_beat && beat.sof[0]) begin
        beat.data[2*8] ^= 1'b1;
        beat.bad[0] = 1'b1;
        flits_corrupted++;
        false_lock_wait = false_lock_beats;
      end
      return;
    end
    false_lock_wait--;
    if (false_lock_wait > 0) return;
    false_lock_beats = 0;
    false_lock_wait  = -1;
    if (restart_beat || beat.sof[0] || !second_in_flit) return;
    beat.data[0+:16]   = false_lock_hdr[15:0];
    window             = '0;
    window[0+:528]     = beat.data[0+:528];
    crc                = crc16(window, 0, 66);
    beat.data[528+:16] = crc;
    beat.bad[1:0]      = 2'b11;
    false_locks++;
  endfunction

  // ==========================================================================
  // Send side
  // ==========================================================================
  always @(posedge clk) begin
    beat_t beat;
    cycle     <= cycle + 1;
    trdy_gate <= (bkd_range(trdy_stream, 99, 0) < trdy_percent);

    if (tx_sts != ST_ACTIVE) begin
      slots.n = parity_n;
      slots.restart();
      stream.restart();
      block_in_flit = 0;
      active_beats  = 0;
    end

    if (tx_valid && tx_trdy) begin
      bit restart_beat;
      bit second_in_flit;
      restart_beat   = stream.may_pause();
      second_in_flit = 1'b0;
      beat.due       = cycle + latency - 1;
      beat.data      = tx_data;
      beat.sof       = '0;
      beat.parity    = '0;
      beat.bad       = '0;
      for (int lane = 0; lane < S; lane++) begin
        if (slots.next_slot()) begin
          beat.parity[lane] = 1'b1;
          if (parity_flip_skip == 0) begin
            beat.data[lane*512+parity_flip_byte*8] ^= 1'b1;
            parity_flip_lane = lane;
          end
          if (parity_flip_skip >= 0) parity_flip_skip--;
        end else if (format == FMT_68B) begin
          logic [511:0] block;
          block                    = beat.data[lane*512+:512];
          beat.bad[lane]           = corrupt_f2(block);
          beat.data[lane*512+:512] = block;
          beat.sof[lane]           = (stream.role[0] == ROLE_FLIT && stream.offset[0] == 0);
          if (lane == 1)
            second_in_flit = (stream.role[2] == ROLE_FLIT && stream.role[3] == ROLE_FLIT);
        end else begin
          if (block_in_flit == 0) begin
            beat.sof[lane] = 1'b1;
            flit_bad       = 1'b0;
            if (force_flits > 0 && force_skip > 0) begin
              force_skip--;
            end else if (force_flits > 0) begin
              force_flits--;
              flit_bad = 1'b1;
              choose_forced();
            end else if (error_every > 0 && bkd_range(error_stream, error_every - 1, 0) == 0) begin
              flit_bad = 1'b1;
              choose_flips(bkd_range(error_stream, 3, 1));
            end
            if (flit_bad) flits_corrupted++;
          end
          if (flit_bad) begin
            beat.bad[lane] = 1'b1;
            foreach (flips[i]) begin
              if (flips[i] / 512 == block_in_flit) beat.data[lane*512+flips[i]%512] ^= 1'b1;
            end
          end
          if (header_match.size() > 0 && block_in_flit == header_offset / 64 &&
              beat.data[lane*512+(header_offset%64)*8+:16] == header_match[0]) begin
            beat.data[lane*512+(header_offset%64)*8+:16] ^= header_xor[0];
            beat.bad[lane] = 1'b1;
            void'(header_match.pop_front());
            void'(header_xor.pop_front());
            headers_matched++;
          end
          block_in_flit = (block_in_flit + 1) % 4;
        end
      end
      if (format == FMT_68B && S > 1 && beat.parity == '0)
        false_lock(beat, restart_beat, second_in_flit);
      for (int i = flip_beat.size() - 1; i >= 0; i--) begin
        if (flip_beat[i] == beats_sent) begin
          beat.data[flip_bit[i]] ^= 1'b1;
          beat.bad[flip_bit[i]/512] = 1'b1;
          flip_beat.delete(i);
          flip_bit.delete(i);
        end
      end
      if (format == FMT_68B) stream.end_beat();
      if (beat.data != tx_data) beats_corrupted++;
      beats_sent++;
      active_beats++;
      line.push_back(beat);
    end
  end

  // ==========================================================================
  // Receive side
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid  <= 1'b0;
      rx_data   <= '0;
      rx_sof    <= '0;
      rx_parity <= '0;
      rx_bad    <= '0;
    end else begin
      rx_valid <= 1'b0;
      if (line.size() > 0 && line[0].due <= cycle) begin
        beat_t beat;
        beat = line.pop_front();
        if (rx_sts == ST_ACTIVE) begin
          rx_valid  <= 1'b1;
          rx_data   <= beat.data;
          rx_sof    <= beat.sof;
          rx_parity <= beat.parity;
          rx_bad    <= beat.bad;
        end else begin
          beats_dropped++;
        end
      end
    end
  end

endmodule
