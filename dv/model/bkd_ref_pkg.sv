// ============================================================================
// bkd_ref_pkg.sv : transaction-level reference model of the adapter
// ============================================================================

package bkd_ref_pkg;

  // ==========================================================================
  // Encodings
  // ==========================================================================
  localparam int FMT_NONE = 0;
  localparam int FMT_RAW = 1;
  localparam int FMT_68B = 2;
  localparam int FMT_STD_END = 3;
  localparam int FMT_STD_START = 4;
  localparam int FMT_LAT_OPT = 5;
  localparam int FMT_LAT_FULL = 6;

  localparam bit [1:0] CMD_PDS = 2'b00;
  localparam bit [1:0] CMD_EXPLICIT = 2'b01;
  localparam bit [1:0] CMD_ACK = 2'b10;
  localparam bit [1:0] CMD_NAK = 2'b11;

  localparam int FLIT_BYTES = 256;
  localparam int FLIT_BITS = 2048;
  localparam int BLOCK_BITS = 512;
  localparam int SEQ_SPAN = 255;
  localparam int DUP_SPAN = 127;
  localparam int MAX_UNACKED = 254;

  typedef logic [FLIT_BITS-1:0] flit_t;

  typedef struct packed {
    bit [1:0] protid;
    bit       stack_id;
    bit       pds;
    bit [1:0] mark;
    bit [1:0] cmd;
    bit [7:0] seq;
  } hdr_t;

  // ==========================================================================
  // CRC
  // ==========================================================================
  // Bitwise LFSR, bit 0 of byte 0 first, message zero-extended to 128 bytes
  function automatic logic [15:0] crc16(flit_t flit, int first, int count);
    logic [15:0] c;
    logic [ 7:0] b;
    logic        fb;
    c = 16'h0000;
    for (int i = 0; i < 128; i++) begin
      b = (i < count) ? flit[(first+i)*8+:8] : 8'h00;
      for (int k = 0; k < 8; k++) begin
        fb = c[15] ^ b[k];
        c  = {c[14:0], 1'b0};
        if (fb) c = c ^ 16'h8005;
      end
    end
    return c;
  endfunction

  // ==========================================================================
  // Header
  // ==========================================================================
  function automatic int hdr_offset(int fmt);
    return (fmt == FMT_STD_END) ? 236 : 0;
  endfunction

  function automatic logic [15:0] hdr_make(bit [1:0] protid, bit stack, bit [1:0] cmd,
                                           bit [7:0] seq);
    logic [7:0] b0;
    logic [7:0] b1;
    b0 = {protid, stack, 1'b0, seq[7:4]};
    b1 = {2'b00, cmd, seq[3:0]};
    return {b1, b0};
  endfunction

  function automatic hdr_t hdr_decode(logic [15:0] raw);
    hdr_t h;
    h.protid   = raw[7:6];
    h.stack_id = raw[5];
    h.pds      = raw[4];
    h.mark     = raw[15:14];
    h.cmd      = raw[13:12];
    h.seq      = {raw[3:0], raw[11:8]};
    return h;
  endfunction

  function automatic logic [15:0] flit_hdr(int fmt, flit_t flit);
    int ofs;
    ofs = hdr_offset(fmt);
    return {flit[(ofs+1)*8+:8], flit[ofs*8+:8]};
  endfunction

  function automatic string hdr_text(logic [15:0] raw);
    hdr_t h;
    h = hdr_decode(raw);
    return $sformatf(
        "hdr %04h (prot %0d stack %0d pds %0d mark %0d cmd %0d seq %0d)",
        raw,
        h.protid,
        h.stack_id,
        h.pds,
        h.mark,
        h.cmd,
        h.seq
    );
  endfunction

  // ==========================================================================
  // Flit build and check, Formats 3 to 6
  // ==========================================================================
  // Bits of a byte that the adapter owns; the protocol layer owns the rest
  function automatic logic [7:0] adapter_mask(int fmt, int index);
    int ofs;
    ofs = hdr_offset(fmt);
    if (index == ofs) return 8'h3F;
    if (index == ofs + 1) return 8'hFF;
    if (fmt == FMT_STD_END || fmt == FMT_STD_START) begin
      if (index >= 242) return 8'hFF;
    end else begin
      if (index == 126 || index == 127 || index == 254 || index == 255) return 8'hFF;
    end
    return 8'h00;
  endfunction

  // The flit as the protocol layer gives and receives it
  function automatic flit_t fdi_view(int fmt, flit_t flit);
    for (int i = 0; i < FLIT_BYTES; i++) begin
      flit[i*8+:8] = flit[i*8+:8] & ~adapter_mask(fmt, i);
    end
    return flit;
  endfunction

  function automatic flit_t flit_seal(int fmt, flit_t flit, logic [15:0] hdr);
    int          ofs;
    logic [15:0] crc0;
    logic [15:0] crc1;
    ofs                = hdr_offset(fmt);
    flit               = fdi_view(fmt, flit);
    flit[ofs*8+:8]     = hdr[7:0];
    flit[(ofs+1)*8+:8] = hdr[15:8];
    if (fmt == FMT_STD_END || fmt == FMT_STD_START) begin
      crc0            = crc16(flit, 0, 128);
      crc1            = crc16(flit, 128, 114);
      flit[242*8+:16] = crc0;
      flit[244*8+:16] = crc1;
    end else begin
      crc0            = crc16(flit, 0, 126);
      crc1            = crc16(flit, 128, 126);
      flit[126*8+:16] = crc0;
      flit[254*8+:16] = crc1;
    end
    return flit;
  endfunction

  function automatic bit flit_crc_ok(int fmt, flit_t flit);
    if (fmt == FMT_STD_END || fmt == FMT_STD_START) begin
      return crc16(flit, 0, 128) == flit[242*8+:16] && crc16(flit, 128, 114) == flit[244*8+:16];
    end
    return crc16(flit, 0, 126) == flit[126*8+:16] && crc16(flit, 128, 126) == flit[254*8+:16];
  endfunction

  // ==========================================================================
  // Sequence numbers
  // ==========================================================================
  function automatic bit [7:0] seq_next(bit [7:0] n);
    return (n == 8'd255) ? 8'd1 : n + 8'd1;
  endfunction

  // How far a lies behind b in the 1..255 space (0 when equal)
  function automatic int seq_behind(bit [7:0] a, bit [7:0] b);
    return (int'(b) - int'(a) + SEQ_SPAN) % SEQ_SPAN;
  endfunction

  // ==========================================================================
  // Receiver sequence rules
  // ==========================================================================
  typedef enum int {
    RX_NOP,
    RX_ACCEPT,
    RX_DUPLICATE,
    RX_DISCARD,
    RX_CRC_BAD
  } rx_action_e;

  class rx_seq_model;
    bit [7:0] expect_seq;
    bit [7:0] good_seq;
    bit [7:0] last_seq;
    bit       known;
    bit       nak_scheduled;
    bit       ack_pending;
    int       accepted;
    int       duplicates;
    int       discards;

    function new();
      clear();
    endfunction

    // Path through RDI Reset
    function void clear();
      expect_seq    = 8'd1;
      good_seq      = 8'd0;
      last_seq      = 8'd0;
      known         = 1'b0;
      nak_scheduled = 1'b0;
      ack_pending   = 1'b0;
    endfunction

    // PDS, all-zero header or Active entry
    function void resync();
      known = 1'b0;
    endfunction

    function rx_action_e take(bit crc_ok, logic [15:0] raw);
      hdr_t       h;
      bit   [7:0] number;
      h = hdr_decode(raw);
      if (!crc_ok) begin
        known         = 1'b0;
        nak_scheduled = 1'b1;
        discards++;
        return RX_CRC_BAD;
      end
      if (raw == 16'h0000) begin
        resync();
        return RX_NOP;
      end
      if (h.protid == 2'b00) begin
        if (h.stack_id) ack_pending = 1'b1;
        return RX_NOP;
      end
      if (h.cmd == CMD_EXPLICIT) begin
        number = h.seq;
      end else if (known) begin
        number = seq_next(last_seq);
      end else begin
        nak_scheduled = 1'b1;
        discards++;
        return RX_DISCARD;
      end
      if (number == expect_seq) begin
        good_seq      = number;
        expect_seq    = seq_next(number);
        last_seq      = number;
        known         = 1'b1;
        ack_pending   = 1'b1;
        nak_scheduled = 1'b0;
        accepted++;
        return RX_ACCEPT;
      end
      if (number != 0 && seq_behind(
              number, expect_seq
          ) >= 1 && seq_behind(
              number, expect_seq
          ) <= DUP_SPAN) begin
        last_seq    = number;
        known       = 1'b1;
        ack_pending = 1'b1;
        duplicates++;
        return RX_DUPLICATE;
      end
      known         = 1'b0;
      nak_scheduled = 1'b1;
      discards++;
      return RX_DISCARD;
    endfunction
  endclass

  // ==========================================================================
  // Transmitter rules: numbering, alternation, handshake, replay contents
  // ==========================================================================
  class tx_seq_checker;
    string        name;
    int           retry_depth;
    int           flit_time;

    bit     [7:0] newest_seq;
    bit     [7:0] oldest_unacked;
    int           unacked;
    int           max_unacked;
    bit           have_prev;
    bit     [7:0] prev_seq;
    bit           prev_explicit;
    bit           payload_since_active;
    bit           ack_seen_since_active;
    longint       last_hs_nop;
    flit_t        sent[bit               [7:0]];
    longint       sent_cycle[bit         [7:0]];
    longint       round_trip_max;
    longint       round_trip_sum;
    int           round_trips;

    int           new_flits;
    int           replayed_flits;
    int           replays;
    int           nop_flits;
    int           hs_nops;
    int           nak_headers;
    int           wraps;
    int           wrap_unacked_max;
    int           full_across_wrap;

    function new(string name, int retry_depth, int flit_time);
      this.name        = name;
      this.retry_depth = retry_depth;
      this.flit_time   = flit_time;
      clear();
    endfunction

    function void clear();
      newest_seq     = 8'd0;
      oldest_unacked = 8'd1;
      unacked        = 0;
      have_prev      = 1'b0;
      sent.delete();
      active_entry();
    endfunction

    function void active_entry();
      payload_since_active  = 1'b0;
      ack_seen_since_active = 1'b0;
      last_hs_nop           = -1000000;
    endfunction

    // A CRC-good Ack or Nak arrived at this side's receiver
    function void ack_received(bit [7:0] number, longint cycle);
      int distance;
      ack_seen_since_active = 1'b1;
      if (unacked == 0 || number == 0) return;
      distance = seq_behind(number, newest_seq);
      if (distance < unacked) begin
        if (sent_cycle.exists(number)) begin
          round_trip_sum += cycle - sent_cycle[number];
          round_trips++;
          if (cycle - sent_cycle[number] > round_trip_max)
            round_trip_max = cycle - sent_cycle[number];
        end
        unacked        = distance;
        oldest_unacked = seq_next(number);
      end
    endfunction

    // Returns an empty string or the rule broken by a transmitted flit
    function string take(int fmt, flit_t flit, longint cycle);
      logic  [15:0] raw;
      hdr_t         h;
      bit    [ 7:0] number;
      bit           is_explicit;
      flit_t        payload;

      raw = flit_hdr(fmt, flit);
      h   = hdr_decode(raw);
      if (!flit_crc_ok(fmt, flit)) return {"transmitted CRC wrong, ", hdr_text(raw)};
      if ((fmt == FMT_STD_END || fmt == FMT_STD_START) && flit[246*8+:80] != '0)
        return "bytes 246 to 255 not zero";
      if (raw == 16'h0000) begin
        if (flit != '0) return "all-zero header on a flit with data";
        return "";
      end
      if (h.pds || h.mark != 2'b00) return {"PDS marking in a 256-byte format, ", hdr_text(raw)};
      if (h.cmd == CMD_PDS) return {"command 00 outside a PDS, ", hdr_text(raw)};
      if (h.cmd == CMD_NAK) nak_headers++;

      // NOP flits
      if (h.protid == 2'b00) begin
        nop_flits++;
        if (h.cmd == CMD_EXPLICIT) return {"NOP without Ack or Nak, ", hdr_text(raw)};
        if (fdi_view(fmt, flit) != '0) return "NOP carries data";
        if (h.stack_id) begin
          hs_nops++;
          if (payload_since_active) return "handshake NOP after payload in the same Active period";
          if (cycle - last_hs_nop < 4 * flit_time)
            return $sformatf(
                "handshake NOPs %0d lclk apart, below 4 flit times", cycle - last_hs_nop
            );
          last_hs_nop = cycle;
        end
        return "";
      end

      // Payload flits
      is_explicit = (h.cmd == CMD_EXPLICIT);
      if (!ack_seen_since_active) return "payload sent before the sequence-number handshake ended";
      if (is_explicit) begin
        number = h.seq;
        if (number == 0) return "explicit sequence number 0";
      end else begin
        if (!payload_since_active) return "first payload flit after Active entry is not explicit";
        if (!have_prev || !prev_explicit)
          return {"Ack/Nak payload flit after a non-explicit payload flit, ", hdr_text(raw)};
        number = seq_next(prev_seq);
      end
      payload = fdi_view(fmt, flit);
      if (number == seq_next(newest_seq)) begin
        if (number < newest_seq) begin
          wraps++;
          if (unacked + 1 > wrap_unacked_max) wrap_unacked_max = unacked + 1;
        end
        newest_seq = number;
        if (unacked == 0) oldest_unacked = number;
        unacked++;
        if (unacked > max_unacked) max_unacked = unacked;
        if (unacked == ((retry_depth < MAX_UNACKED) ? retry_depth : MAX_UNACKED) &&
            newest_seq < oldest_unacked)
          full_across_wrap++;
        if (unacked > retry_depth || unacked > MAX_UNACKED)
          return $sformatf("%0d flits unacknowledged, buffer holds %0d", unacked, retry_depth);
        sent[number]       = payload;
        sent_cycle[number] = cycle;
        new_flits++;
      end else begin
        if (seq_behind(number, newest_seq) >= MAX_UNACKED)
          return $sformatf(
              "replayed number %0d outside the window (newest %0d)", number, newest_seq
          );
        if (!have_prev || number != seq_next(prev_seq)) begin
          if (!is_explicit)
            return $sformatf("replay of %0d starts without an explicit number", number);
          replays++;
        end
        if (!sent.exists(number)) return $sformatf("replayed number %0d was never sent", number);
        if (sent[number] != payload)
          return $sformatf("replay of %0d differs from the original", number);
        replayed_flits++;
      end
      have_prev            = 1'b1;
      prev_seq             = number;
      prev_explicit        = is_explicit;
      payload_since_active = 1'b1;
      return "";
    endfunction
  endclass

  // ==========================================================================
  // Parity slot placement
  // ==========================================================================
  // N parity blocks follow every 1024*N data blocks counted from Active
  // entry; they take the next N block slots in stream order.
  class parity_slots;
    int n;
    int data_blocks;
    int parity_left;

    function new(int n);
      this.n = n;
      restart();
    endfunction

    function void restart();
      data_blocks = 0;
      parity_left = 0;
    endfunction

    // Call once per block slot in stream order; returns 1 for a parity slot
    function bit next_slot();
      if (n == 0) return 1'b0;
      if (parity_left > 0) begin
        parity_left--;
        return 1'b1;
      end
      data_blocks++;
      if (data_blocks == 1024 * n) begin
        data_blocks = 0;
        parity_left = n;
      end
      return 1'b0;
    endfunction
  endclass

endpackage
