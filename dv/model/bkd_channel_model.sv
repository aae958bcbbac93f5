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

  import bkd_ref_pkg::*;

  localparam logic [3:0] ST_ACTIVE = 4'b0001;

  // Random flips stay in bytes 0 to 245, which the CRCs cover in every
  // 256-byte format; Formats 3 and 4 leave bytes 246 to 255 unprotected.
  localparam int COVERED_BITS = 246 * 8;

  // ==========================================================================
  // Settings
  // ==========================================================================
  int     latency = 8;
  int     error_every = 0;
  int     trdy_percent = 100;
  int     parity_n = 0;
  int     force_flits = 0;
  int     force_bits = 1;

  // Directed flips: absolute transmitted beat number and bit of the beat
  longint flip_beat             [$];
  int     flip_bit              [$];

  // Parity flip: bit 0 of one byte of the parity slot that follows
  // parity_flip_skip further parity slots; the lane used is reported back
  int     parity_flip_skip = -1;
  int     parity_flip_byte = 0;
  int     parity_flip_lane = -1;

  // Counts
  longint beats_sent = 0;
  longint active_beats = 0;
  longint beats_dropped = 0;
  int     flits_corrupted = 0;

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

  beat_t       line          [$];
  parity_slots slots;
  int          block_in_flit;
  bit          flit_bad;
  int          flips         [$];
  logic        trdy_gate;
  longint      cycle;

  initial begin
    slots         = new(0);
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
      position = $urandom_range(COVERED_BITS - 1, 0);
      fresh    = 1'b1;
      foreach (flips[i]) if (flips[i] == position) fresh = 1'b0;
      if (fresh) flips.push_back(position);
    end
  endfunction

  // ==========================================================================
  // Send side
  // ==========================================================================
  always @(posedge clk) begin
    beat_t beat;
    cycle     <= cycle + 1;
    trdy_gate <= ($urandom_range(99, 0) < trdy_percent);

    if (tx_sts != ST_ACTIVE) begin
      slots.n = parity_n;
      slots.restart();
      block_in_flit = 0;
      active_beats  = 0;
    end

    if (tx_valid && tx_trdy) begin
      beat.due    = cycle + latency - 1;
      beat.data   = tx_data;
      beat.sof    = '0;
      beat.parity = '0;
      beat.bad    = '0;
      for (int lane = 0; lane < S; lane++) begin
        if (slots.next_slot()) begin
          beat.parity[lane] = 1'b1;
          if (parity_flip_skip == 0) begin
            beat.data[lane*512+parity_flip_byte*8] ^= 1'b1;
            parity_flip_lane = lane;
          end
          if (parity_flip_skip >= 0) parity_flip_skip--;
        end else begin
          if (block_in_flit == 0) begin
            beat.sof[lane] = 1'b1;
            flit_bad       = 1'b0;
            if (force_flits > 0) begin
              force_flits--;
              flit_bad = 1'b1;
              choose_flips(force_bits);
            end else if (error_every > 0 && $urandom_range(error_every - 1, 0) == 0) begin
              flit_bad = 1'b1;
              choose_flips($urandom_range(3, 1));
            end
            if (flit_bad) flits_corrupted++;
          end
          if (flit_bad) begin
            beat.bad[lane] = 1'b1;
            foreach (flips[i]) begin
              if (flips[i] / 512 == block_in_flit) beat.data[lane*512+flips[i]%512] ^= 1'b1;
            end
          end
          block_in_flit = (block_in_flit + 1) % 4;
        end
      end
      for (int i = flip_beat.size() - 1; i >= 0; i--) begin
        if (flip_beat[i] == beats_sent) begin
          beat.data[flip_bit[i]] ^= 1'b1;
          beat.bad[flip_bit[i]/512] = 1'b1;
          flip_beat.delete(i);
          flip_bit.delete(i);
        end
      end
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
