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
  localparam int F2_BYTES = 68;
  localparam int F2_PAYLOAD_BITS = 512;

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

  // The flit as the protocol layer gives and receives it. A Format 2 view
  // holds the 64-byte payload in bits 511:0 and the protocol identifier in
  // bits 513:512; a Format 1 beat passes unchanged.
  function automatic flit_t fdi_view(int fmt, flit_t flit);
    flit_t view;
    if (fmt == FMT_RAW) return flit;
    if (fmt == FMT_68B) begin
      view                     = '0;
      view[0+:F2_PAYLOAD_BITS] = flit[16+:F2_PAYLOAD_BITS];
      view[F2_PAYLOAD_BITS+:2] = flit[6+:2];
      return view;
    end
    for (int i = 0; i < FLIT_BYTES; i++) begin
      flit[i*8+:8] = flit[i*8+:8] & ~adapter_mask(fmt, i);
    end
    return flit;
  endfunction

  // Format 2 flit from its FDI view: header, payload, CRC of bytes 0 to 65
  function automatic flit_t f2_seal(flit_t view, logic [15:0] hdr);
    flit_t flit;
    flit                      = '0;
    flit[0+:16]               = hdr;
    flit[16+:F2_PAYLOAD_BITS] = view[0+:F2_PAYLOAD_BITS];
    flit[66*8+:16]            = crc16(flit, 0, 66);
    return flit;
  endfunction

  function automatic flit_t flit_seal(int fmt, flit_t flit, logic [15:0] hdr);
    int          ofs;
    logic [15:0] crc0;
    logic [15:0] crc1;
    if (fmt == FMT_68B) return f2_seal(flit, hdr);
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
    if (fmt == FMT_68B) return crc16(flit, 0, 66) == flit[66*8+:16];
    if (fmt == FMT_STD_END || fmt == FMT_STD_START) begin
      return crc16(flit, 0, 128) == flit[242*8+:16] && crc16(flit, 128, 114) == flit[244*8+:16];
    end
    return crc16(flit, 0, 126) == flit[126*8+:16] && crc16(flit, 128, 126) == flit[254*8+:16];
  endfunction

  // ==========================================================================
  // PDS and zero fill, Format 2
  // ==========================================================================
  // With retry off the sequence field of every header, PDS included, is 0
  function automatic logic [15:0] pds_make(bit [7:0] seq);
    logic [7:0] b0;
    logic [7:0] b1;
    b0 = {3'b000, 1'b1, seq[7:4]};
    b1 = {2'b11, 2'b00, seq[3:0]};
    return {b1, b0};
  endfunction

  function automatic int pds_conditions(logic [15:0] raw, bit [7:0] expect_seq);
    int count;
    count = 0;
    if (raw[4]) count++;
    if (raw[15]) count++;
    if (raw[14]) count++;
    if (raw[13:12] == 2'b00 && {raw[3:0], raw[11:8]} == expect_seq) count++;
    return count;
  endfunction

  // Receiver's decision on the header at a flit position
  function automatic bit pds_found(logic [15:0] raw, bit retry, bit [7:0] expect_seq);
    if (!retry) return raw[4] && raw[15];
    return pds_conditions(raw, expect_seq) >= 2;
  endfunction

  // Header that a realigning Format 2 receiver takes for a first flit.
  // B1[0] stays free with retry off.
  function automatic bit realign_header_fit(logic [15:0] raw, bit retry);
    bit flit_header;
    flit_header = !raw[4] && (raw[15:14] == 2'b00) && (raw[13:12] != 2'b00);
    if (retry) return flit_header;
    return flit_header && (raw[3:0] == 4'h0) && (raw[13:12] == 2'b01) && (raw[11:9] == 3'b000);
  endfunction

  // Header that the unpacker takes for a PDS before condition 4 is known:
  // two of conditions 1 to 3, or one of them with command 00b
  function automatic bit pds_candidate(logic [15:0] raw, bit retry);
    int marks;
    if (!retry) return raw[4] && raw[15];
    marks = int'(raw[4]) + int'(raw[15]) + int'(raw[14]);
    return marks >= 2 || (marks == 1 && raw[13:12] == 2'b00);
  endfunction

  // A header that a transmitter means as a PDS carries at least one PDS mark
  function automatic bit pds_marked(logic [15:0] raw);
    return raw[4] || raw[15] || raw[14];
  endfunction

  // First data byte after the zero fill of a PDS whose header is at data
  // byte position (counted from the stream start): the rest of its block, two
  // more blocks, then up to a multiple of 256. The fill then runs on to the
  // end of its beat, which only the stream knows.
  // An implicit PDS on a 64-byte boundary has no header to close its block,
  // so its two zero blocks start at the position itself
  function automatic longint f2_fill_end(longint position, bit implicit = 1'b0);
    longint boundary;
    if (implicit) boundary = ((position + 63) / 64) * 64 + 128;
    else boundary = (position / 64 + 1) * 64 + 128;
    return ((boundary + 255) / 256) * 256;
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
    bit       retry          = 1'b1;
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

      // Retry off: no numbers, every good payload flit is taken
      if (!retry) begin
        if (!crc_ok) begin
          discards++;
          return RX_CRC_BAD;
        end
        if (raw == 16'h0000 || h.protid == 2'b00) return RX_NOP;
        accepted++;
        return RX_ACCEPT;
      end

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
    int           flit_half;
    bit           retry                          = 1'b1;

    bit     [7:0] newest_seq;
    bit     [7:0] oldest_unacked;
    int           unacked;
    int           max_unacked;
    bit           have_prev;
    bit     [7:0] prev_seq;
    bit           prev_explicit;
    bit           payload_since_active;
    bit           ack_seen_since_active;
    bit           forced_explicit;
    bit           realigned;
    bit           implicit_open;
    int           pds_sent;
    int           implicit_pds;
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

    // Replays that start at an odd flit of the write order since the last
    // clear, and replayed flits sent one flit position after the previous
    // replayed flit, with a NOP between them
    int           new_since_clear;
    int           ordinal[bit            [7:0]];
    int           replay_odd_starts;
    bit     [7:0] replay_start_seq;
    int           replay_splits;
    bit           last_replayed;
    bit           nop_after_replayed;

    // A flit time is flit_half half-lclk, 512/RDI_BYTES
    function new(string name, int retry_depth, int flit_half);
      this.name        = name;
      this.retry_depth = retry_depth;
      this.flit_half   = flit_half;
      clear();
    endfunction

    function void clear();
      newest_seq     = 8'd0;
      oldest_unacked = 8'd1;
      unacked        = 0;
      have_prev      = 1'b0;
      sent.delete();
      ordinal.delete();
      new_since_clear = 0;
      active_entry();
    endfunction

    function void active_entry();
      payload_since_active  = 1'b0;
      ack_seen_since_active = 1'b0;
      last_replayed         = 1'b0;
      nop_after_replayed    = 1'b0;
      forced_explicit       = 1'b1;
      realigned             = 1'b1;
      implicit_open         = 1'b0;
      last_hs_nop           = -1000000;
    endfunction

    // A PDS or an implicit PDS went out: the next payload flit is explicit
    // and the next flit starts a new beat
    function void pds(bit implicit, bit stream_start);
      forced_explicit = 1'b1;
      realigned       = 1'b1;
      if (implicit) implicit_pds++;
      else pds_sent++;
      if (implicit && !stream_start) implicit_open = 1'b1;
    endfunction

    // Unacknowledged flits the buffer can hold
    function int capacity(int fmt);
      int flits;
      flits = (fmt == FMT_68B) ? 4 * retry_depth : retry_depth;
      return (flits < MAX_UNACKED) ? flits : MAX_UNACKED;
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
      bit           after_fill;
      flit_t        payload;

      raw        = flit_hdr(fmt, flit);
      h          = hdr_decode(raw);
      after_fill = realigned;
      realigned  = 1'b0;
      if ((fmt == FMT_STD_END || fmt == FMT_STD_START) && flit[246*8+:80] != '0)
        return "bytes 246 to 255 not zero";
      if (raw == 16'h0000) begin
        if (flit != '0) return "all-zero header on a flit with data";
        return "";
      end
      if (h.pds || h.mark != 2'b00) return {"PDS marking on a flit, ", hdr_text(raw)};
      if (h.cmd == CMD_PDS) return {"command 00 outside a PDS, ", hdr_text(raw)};

      // Retry off: command 01b, and a sequence field of 0 but for the session
      // bit of a payload flit
      if (!retry) begin
        if (h.cmd != CMD_EXPLICIT || h.seq[7:1] != 0 || (h.protid == 2'b00 && h.seq != 0))
          return {"header with retry off is not explicit 0, ", hdr_text(raw)};
        if (h.protid == 2'b00) begin
          nop_flits++;
          if (fdi_view(fmt, flit) != '0) return "NOP carries data";
          if (h.stack_id) return "handshake NOP with retry off";
          return "";
        end
        new_flits++;
        return "";
      end
      if (h.cmd == CMD_NAK) nak_headers++;

      // NOP flits. A NOP may stand between a fill and the replay it starts,
      // where the throttle needs a gap ahead of the first replayed flit.
      if (h.protid == 2'b00) begin
        realigned = after_fill;
        nop_flits++;
        nop_after_replayed = last_replayed && !nop_after_replayed;
        last_replayed      = 1'b0;
        if (h.cmd == CMD_EXPLICIT) return {"NOP without Ack or Nak, ", hdr_text(raw)};
        if (fdi_view(fmt, flit) != '0) return "NOP carries data";
        if (h.stack_id) begin
          hs_nops++;
          if (payload_since_active) return "handshake NOP after payload in the same Active period";
          if (2 * (cycle - last_hs_nop) < 4 * flit_half)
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
        if (forced_explicit)
          return {
            "first payload flit after a PDS or implicit PDS is not explicit, ", hdr_text(raw)
          };
        if (!have_prev || !prev_explicit)
          return {"Ack/Nak payload flit after a non-explicit payload flit, ", hdr_text(raw)};
        number = seq_next(prev_seq);
      end
      payload = fdi_view(fmt, flit);

      // An implicit PDS belongs to a replay. The replay may have been purged
      // away by an Ack in the meantime, and then nothing is left to replay.
      if (implicit_open && number == seq_next(newest_seq) && unacked != 0)
        return $sformatf("implicit PDS before new flit %0d, which starts no replay", number);
      implicit_open = 1'b0;

      // An implicit flit must be the previous flit's number plus one, so it is
      // either the next new flit or the stored flit of that number
      if (!is_explicit && !(number == seq_next(
              newest_seq
          )) && !(sent.exists(
              number
          ) && sent[number] == payload))
        return $sformatf(
            "implicit flit after %0d is not flit %0d (number condition of the alternation rule)",
            prev_seq,
            number
        );
      if (number == seq_next(newest_seq)) begin
        if (number < newest_seq) begin
          wraps++;
          if (unacked + 1 > wrap_unacked_max) wrap_unacked_max = unacked + 1;
        end
        newest_seq = number;
        if (unacked == 0) oldest_unacked = number;
        unacked++;
        if (unacked > max_unacked) max_unacked = unacked;
        if (unacked == capacity(fmt) && newest_seq < oldest_unacked) full_across_wrap++;
        if (unacked > capacity(fmt))
          return $sformatf("%0d flits unacknowledged, buffer holds %0d", unacked, capacity(fmt));
        sent[number]       = payload;
        sent_cycle[number] = cycle;
        ordinal[number]    = new_since_clear;
        new_since_clear++;
        new_flits++;
        last_replayed      = 1'b0;
        nop_after_replayed = 1'b0;
      end else begin
        if (seq_behind(number, newest_seq) >= MAX_UNACKED)
          return $sformatf(
              "replayed number %0d outside the window (newest %0d)", number, newest_seq
          );
        if (!have_prev || number != seq_next(prev_seq)) begin
          if (!is_explicit)
            return $sformatf("replay of %0d starts without an explicit number", number);
          if (fmt == FMT_68B && !after_fill)
            return $sformatf("replay of %0d starts without an implicit PDS", number);
          replays++;
          replay_start_seq = number;
          if (ordinal.exists(number) && ordinal[number] % 2 == 1) replay_odd_starts++;
        end else if (nop_after_replayed) begin
          replay_splits++;
        end
        if (!sent.exists(number)) return $sformatf("replayed number %0d was never sent", number);
        if (sent[number] != payload)
          return $sformatf("replay of %0d differs from the original", number);
        replayed_flits++;
        last_replayed      = 1'b1;
        nop_after_replayed = 1'b0;
      end
      have_prev            = 1'b1;
      prev_seq             = number;
      prev_explicit        = is_explicit;
      payload_since_active = 1'b1;
      forced_explicit      = 1'b0;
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

  // ==========================================================================
  // Format 2 transmit stream
  // ==========================================================================
  typedef enum int {
    F2_FLIT,
    F2_PDS,
    F2_IMPLICIT
  } f2_kind_e;

  typedef enum int {
    ROLE_FLIT,
    ROLE_PDS,
    ROLE_FILL
  } f2_role_e;

  typedef struct {
    f2_kind_e    kind;
    logic [15:0] hdr;
    flit_t       flit;
    longint      position;
    longint      cycle;
  } f2_unit_t;

  // Walks the data blocks of a transmit stream in order and splits them into
  // flits, PDS and implicit PDS, checking every fill byte. The caller removes
  // parity slots and marks the end of each beat.
  class f2_tx_stream;
    typedef enum int {
      WAIT,
      GRID,
      FILL,
      TAIL
    } state_e;

    state_e           state;
    longint           data_bytes;
    longint           position;
    longint           fill_end;
    logic     [543:0] bytes;
    int               count;
    longint           unit_count;
    longint           pds_count;
    longint           implicit_count;
    f2_unit_t         current;
    f2_unit_t         done           [ $];
    string            errors         [ $];

    // Role, offset in its unit and unit number of each byte of the last block
    f2_role_e         role           [64];
    int               offset         [64];
    longint           unit_of        [64];

    function new();
      restart();
    endfunction

    // Active entry: the stream starts on a new beat at data byte 0
    function void restart();
      state      = WAIT;
      data_bytes = 0;
      count      = 0;
      done.delete();
    endfunction

    function bit may_pause();
      return state == WAIT;
    endfunction

    function void end_beat();
      if (state == TAIL) state = WAIT;
    endfunction

    function void block(logic [511:0] data, longint cycle);
      logic [7:0] value;
      for (int b = 0; b < 64; b++) begin
        value = data[b*8+:8];
        if (state == WAIT) begin
          state = GRID;
          count = 0;
        end
        case (state)
          GRID: begin
            if (count == 0) begin
              position = data_bytes;
              unit_count++;
              current.cycle = cycle;
            end
            bytes[count*8+:8] = value;
            role[b]           = ROLE_FLIT;
            offset[b]         = count;
            unit_of[b]        = unit_count;
            count++;

            // The header never straddles a block, because flits start on
            // multiples of 4 bytes
            if (count == 2 && (bytes[15:0] == 16'h0000 || pds_marked(bytes[15:0]))) begin
              current.kind     = (bytes[15:0] == 16'h0000) ? F2_IMPLICIT : F2_PDS;
              current.hdr      = bytes[15:0];
              current.flit     = '0;
              current.position = position;
              role[b-1]        = (current.kind == F2_PDS) ? ROLE_PDS : ROLE_FILL;
              role[b]          = role[b-1];
              if (current.kind == F2_PDS) pds_count++;
              else implicit_count++;
              done.push_back(current);
              fill_end = f2_fill_end(position, current.kind == F2_IMPLICIT);
              state    = FILL;
            end else if (count == F2_BYTES) begin
              current.kind                = F2_FLIT;
              current.hdr                 = bytes[15:0];
              current.flit                = '0;
              current.flit[0+:F2_BYTES*8] = bytes;
              current.position            = position;
              done.push_back(current);
              count = 0;
            end
          end
          default: begin
            role[b]    = ROLE_FILL;
            offset[b]  = int'(data_bytes - position);
            unit_of[b] = unit_count;
            if (value != 8'h00)
              errors.push_back($sformatf(
                               "fill byte %0d after the %s at data byte %0d is %02h",
                               data_bytes - position,
                               bytes[15:0] == 16'h0000 ? "implicit PDS" : "PDS",
                               position,
                               value
                               ));
            if (state == FILL && data_bytes + 1 == fill_end) state = TAIL;
          end
        endcase
        data_bytes++;
      end
    endfunction
  endclass

  // ==========================================================================
  // Format 2 receiver
  // ==========================================================================
  typedef enum int {
    RXE_FLIT,
    RXE_PDS,
    RXE_ZERO,
    RXE_FILL_ERROR,
    RXE_REALIGN_ERROR,
    RXE_REALIGNED
  } f2_rx_kind_e;

  typedef struct {
    f2_rx_kind_e kind;
    logic [15:0] hdr;
    flit_t       flit;
    bit          crc_ok;
    bit          bad;
    bit          on_grid;
    longint      position;
  } f2_rx_event_t;

  typedef struct {
    logic [511:0] data;
    longint       start;
    longint       beat;
    bit           first;
    bit           bad;
    bit           sof;
  } f2_block_t;

  // The receiver's rules: grid after a flit, PDS test, realignment on the
  // first data lane of a beat confirmed by the flit position after it, and
  // with retry off the fill check. A pair of windows inside flits can still
  // pass by chance, so a realignment may land off the sender's grid. on_grid
  // says whether it did, where the caller passes the channel's flit-start
  // marks.
  class f2_rx_stream;
    bit        retry;
    bit        aligned;
    bit        on_grid;
    bit        searching_first;
    bit        fill_check;
    bit        fill_bad;
    longint    fill_end;
    longint    fill_beat;
    longint    fill_position;
    int        offset;
    longint    data_bytes;
    longint    beat;
    bit        beat_fresh;
    f2_block_t blocks          [$];

    function new();
      retry = 1'b1;
      restart();
    endfunction

    function void restart();
      blocks.delete();
      aligned         = 1'b0;
      on_grid         = 1'b1;
      searching_first = 1'b1;
      fill_check      = 1'b0;
      offset          = 0;
      data_bytes      = 0;
      beat            = 0;
      beat_fresh      = 1'b1;
    endfunction

    function void end_beat();
      beat++;
      beat_fresh = 1'b1;
    endfunction

    // sof: a flit of the sender starts at byte 0 of the block
    function void block(logic [511:0] data, bit bad, bit sof = 1'b1);
      f2_block_t entry;
      entry.data  = data;
      entry.start = data_bytes;
      entry.beat  = beat;
      entry.first = beat_fresh;
      entry.bad   = bad;
      entry.sof   = sof;
      beat_fresh  = 1'b0;
      data_bytes += 64;
      blocks.push_back(entry);
    endfunction

    // 68 bytes from byte 'first' of the oldest block on
    function flit_t assemble(int first);
      flit_t flit;
      int    at;
      flit = '0;
      for (int i = 0; i < F2_BYTES; i++) begin
        at           = first + i;
        flit[i*8+:8] = blocks[at/64].data[(at%64)*8+:8];
      end
      return flit;
    endfunction

    // The position after a candidate confirms it when it is a flit that
    // would itself be a candidate, or a PDS or all-zero header with zeros
    // in the rest of its 68 bytes
    function bit follower_confirms(flit_t follower);
      logic [15:0] raw;
      raw = follower[15:0];
      if (realign_header_fit(raw, retry) && flit_crc_ok(FMT_68B, follower)) return 1'b1;
      if (raw != 16'h0000 && !pds_candidate(raw, retry)) return 1'b0;
      return follower[F2_BYTES*8-1:16] == '0;
    endfunction

    function void start_realign();
      aligned         = 1'b0;
      searching_first = 1'b1;
      offset          = 0;
    endfunction

    // Next event in stream order; 0 when more data is needed. The caller
    // applies each flit before asking again, so expect_seq is exact.
    function bit next(bit [7:0] expect_seq, output f2_rx_event_t event_out);
      logic [15:0] raw;
      bit          fit;
      event_out.flit    = '0;
      event_out.bad     = 1'b0;
      event_out.on_grid = on_grid;
      forever begin
        if (blocks.size() == 0) return 1'b0;

        // Fill of a PDS, with retry off
        if (fill_check) begin
          if (blocks[0].start >= fill_end && blocks[0].beat != fill_beat) begin
            fill_check = 1'b0;
            start_realign();
            continue;
          end
          if (blocks[0].start + 64 == fill_end) fill_beat = blocks[0].beat;

          // Reported at the first bad byte, because the link leaves Active then
          for (int i = offset; i < 64; i++) begin
            if (blocks[0].data[i*8+:8] != 8'h00 && !fill_bad) begin
              fill_bad           = 1'b1;
              event_out.kind     = RXE_FILL_ERROR;
              event_out.hdr      = 16'h0000;
              event_out.position = fill_position;
              offset             = 0;
              void'(blocks.pop_front());
              return 1'b1;
            end
          end
          offset = 0;
          void'(blocks.pop_front());
          continue;
        end

        // Realignment
        if (!aligned) begin
          if (!blocks[0].first || blocks[0].data[15:0] == 16'h0000) begin
            void'(blocks.pop_front());
            continue;
          end
          if (blocks.size() < 2) return 1'b0;
          event_out.flit = assemble(0);
          fit = realign_header_fit(event_out.flit[15:0], retry) &&
              flit_crc_ok(FMT_68B, event_out.flit);

          // A candidate waits for the last byte of its follower, which may
          // lie two data blocks on
          if (fit && blocks.size() < 3) return 1'b0;
          if (fit && follower_confirms(assemble(F2_BYTES))) begin
            aligned            = 1'b1;
            on_grid            = blocks[0].sof;
            offset             = 0;
            event_out.on_grid  = on_grid;
            event_out.kind     = RXE_REALIGNED;
            event_out.hdr      = event_out.flit[15:0];
            event_out.position = blocks[0].start;
            searching_first    = 1'b0;
            return 1'b1;
          end
          if (searching_first && !retry) begin
            searching_first    = 1'b0;
            event_out.kind     = RXE_REALIGN_ERROR;
            event_out.hdr      = event_out.flit[15:0];
            event_out.position = blocks[0].start;
            void'(blocks.pop_front());
            return 1'b1;
          end
          searching_first = 1'b0;
          void'(blocks.pop_front());
          continue;
        end

        // On the grid
        raw                = blocks[0].data[offset*8+:16];
        event_out.hdr      = raw;
        event_out.position = blocks[0].start + offset;
        if (pds_found(raw, retry, expect_seq)) begin
          event_out.kind = RXE_PDS;
          if (!retry) begin
            fill_check    = 1'b1;
            fill_bad      = 1'b0;
            fill_position = event_out.position;
            fill_end      = f2_fill_end(event_out.position);
            fill_beat     = -1;
            offset        = offset + 2;
            aligned       = 1'b0;
          end else begin
            void'(blocks.pop_front());
            start_realign();
          end
          return 1'b1;
        end
        if (blocks.size() < 2) return 1'b0;
        event_out.flit   = assemble(offset);
        event_out.crc_ok = flit_crc_ok(FMT_68B, event_out.flit);
        event_out.bad    = blocks[0].bad || (offset + F2_BYTES > 64 && blocks[1].bad);

        // Take a zero header as the end of the stream only when the flit passes
        // CRC, as an all-zero flit does. With a bad CRC it is a CRC-bad flit.
        if (raw == 16'h0000 && event_out.crc_ok) begin
          event_out.kind = RXE_ZERO;
          event_out.flit = '0;
          void'(blocks.pop_front());
          start_realign();
          return 1'b1;
        end
        event_out.kind = RXE_FLIT;
        offset += F2_BYTES;
        while (offset >= 64) begin
          offset -= 64;
          void'(blocks.pop_front());
        end
        return 1'b1;
      end
    endfunction
  endclass

endpackage
