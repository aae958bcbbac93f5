// ============================================================================
// bkd_tb_pkg.sv : scoreboards and shared state of the testbench
// ============================================================================

package bkd_tb_pkg;

  import bkd_ref_pkg::*;

  // ==========================================================================
  // Error record
  // ==========================================================================
  int error_count = 0;
  string first_error = "";

  function automatic void report_error(string text);
    error_count++;
    if (error_count == 1) first_error = text;
    if (error_count <= 20) $display("[%0t] BKD_TB ERROR %s", $time, text);
  endfunction

  // Key of a flit for the latency probes and history: bytes 8..15 of its payload
  function automatic logic [63:0] flit_key(flit_t data);
    return data[127:64];
  endfunction

  // ==========================================================================
  // Stream scoreboard
  // ==========================================================================
  class flit_record;
    flit_t  data;
    longint sent_cycle;
    bit     may_lose;
  endclass

  // The delivered stream must equal the sent one, in order. Flits sent before
  // a reset or a path through RDI Reset may be lost, but only as a whole: a
  // delivered flit is never duplicated, reordered or altered.
  class stream_board;
    string      name;
    flit_record pending      [$];
    flit_record stale        [$];
    int         sent;
    int         matched;
    int         lost;
    int         closed;
    bit         history[logic     [63:0]];

    function new(string name);
      this.name = name;
    endfunction

    function void push(flit_t data, longint cycle);
      flit_record record;
      record            = new();
      record.data       = data;
      record.sent_cycle = cycle;
      record.may_lose   = 1'b0;
      pending.push_back(record);
      sent++;
    endfunction

    function void mark_lossy();
      foreach (pending[i]) pending[i].may_lose = 1'b1;
    endfunction

    // Session boundary of a stack (LinkReset, Disabled): whatever is still
    // pending belongs to the old session and must never be delivered
    function int close_session();
      int count;
      count = pending.size();
      foreach (pending[i]) stale.push_back(pending[i]);
      pending.delete();
      closed += count;
      return count;
    endfunction

    function void take(flit_t data);
      int index;
      foreach (stale[i]) begin
        if (stale[i].data == data) begin
          report_error(
              $sformatf(
              "%s: flit of a closed session delivered after %0d flits of the new one", name, matched
              ));
          stale.delete(i);
          return;
        end
      end
      index = -1;
      foreach (pending[i]) begin
        if (pending[i].data == data) begin
          index = i;
          break;
        end
        if (!pending[i].may_lose) break;
      end
      if (index < 0) begin
        int later;
        later = -1;
        foreach (pending[i]) if (later < 0 && pending[i].data == data) later = i;
        if (pending.size() == 0)
          report_error($sformatf("%s: flit delivered with nothing sent", name));
        else if (later >= 0)
          report_error($sformatf(
                       "%s: flit %0d delivered ahead of %0d earlier flits", name, matched, later));
        else if (history.exists(flit_key(data)))
          report_error($sformatf("%s: flit %0d duplicates a delivered flit", name, matched));
        else report_error($sformatf("%s: flit %0d was never sent or was altered", name, matched));
        return;
      end
      history[flit_key(data)] = 1'b1;
      lost += index;
      repeat (index + 1) void'(pending.pop_front());
      matched++;
    endfunction

    function int outstanding();
      int count;
      count = 0;
      foreach (pending[i]) if (!pending[i].may_lose) count++;
      return count;
    endfunction

    function string summary();
      return $sformatf(
          "%s: sent %0d delivered %0d lost-by-reset %0d closed %0d outstanding %0d",
          name,
          sent,
          matched,
          lost,
          closed,
          outstanding()
      );
    endfunction
  endclass

  // ==========================================================================
  // Agent controls
  // ==========================================================================
  class source_control;
    bit enable        = 1'b0;
    int limit         = 0;
    int valid_percent = 100;
    // At S = 8, the share of 256-byte-format transfers that hold two flits
    int pair_percent  = 100;
    int gap_cycles    = 0;
    int sent          = 0;
    bit offer         = 1'b0;
    // Format 2 lanes: 0 all lanes with identifier 01b, 1 random lanes and
    // identifiers, 2 all lanes with random identifiers
    int lane_mix      = 0;
  endclass

  class sink_control;
    int ready_percent = 100;
    int stall_every   = 0;
    int stall_length  = 0;
    bit hold          = 1'b0;
    int received      = 0;
  endclass

  class monitor_control;
    int     format                = 0;
    bit     retry                 = 1'b1;
    int     parity_n              = 0;
    bit     measure               = 1'b0;
    longint measure_cycles        = 0;
    longint payload_blocks        = 0;
    longint first_hs_tx           = -1;
    longint first_tx              = -1;
    longint nak_rx_cycles    [$];
    longint replay_tx_cycles [$];

    // Format 2 and Format 1 counts of this side's transmit stream and of the
    // partner's receiver on the same link
    int     tx_pds                = 0;
    int     tx_implicit           = 0;
    bit     tx_may_pause          = 1'b1;
    int     rx_pds                = 0;
    int     rx_zero               = 0;
    int     rx_realigns           = 0;
    int     rx_fill_errors        = 0;
    int     rx_realign_errors     = 0;
    int     rx_raw_corrupted      = 0;
    int     rx_crc_bad            = 0;
  endclass

  // ==========================================================================
  // Ack and Nak history
  // ==========================================================================
  // Cycle stamp for the records below, set by the test that turns them on
  longint history_cycle = 0;

  // One value of the reference receiver's G, and the cycle from which a Nak
  // was due while it held (-1 for none). Only an accepted flit or a path
  // through RDI Reset clears a Nak, and either starts a new epoch.
  typedef struct {
    bit [7:0] good;
    longint   start;
    longint   nak;
  } rx_epoch_t;

  typedef struct {
    bit       nak;
    bit [7:0] good;
    longint   cycle;
  } ack_header_t;

  class rx_seq_history extends rx_seq_model;
    bit        record                              = 1'b0;
    rx_epoch_t epochs              [$];
    longint    duplicate_cycles[bit     [7:0]][$];

    function void start_record();
      record = 1'b1;
      epochs.delete();
      duplicate_cycles.delete();
      open_epoch();
    endfunction

    function void open_epoch();
      rx_epoch_t epoch;
      epoch.good  = good_seq;
      epoch.start = history_cycle;
      epoch.nak   = nak_scheduled ? history_cycle : -1;
      epochs.push_back(epoch);
    endfunction

    function void note(bit fresh);
      if (!record) return;
      if (fresh || epochs[$].good != good_seq) open_epoch();
      else if (nak_scheduled && epochs[$].nak < 0) epochs[$].nak = history_cycle;
    endfunction

    function void clear();
      super.clear();
      note(1'b1);
    endfunction

    function rx_action_e take(bit crc_ok, logic [15:0] raw);
      rx_action_e action;
      action = super.take(crc_ok, raw);
      note(action == RX_ACCEPT);
      if (record && action == RX_DUPLICATE) duplicate_cycles[last_seq].push_back(history_cycle);
      return action;
    endfunction
  endclass

  class tx_seq_history extends tx_seq_checker;
    bit          record      = 1'b0;
    ack_header_t headers[$];

    function new(string name, int retry_depth, int flit_half);
      super.new(name, retry_depth, flit_half);
    endfunction

    function string take(int fmt, flit_t flit, longint cycle);
      logic [15:0] raw;
      hdr_t        h;
      raw = flit_hdr(fmt, flit);
      h   = hdr_decode(raw);
      if (record && retry && raw != 0 && (h.cmd == CMD_ACK || h.cmd == CMD_NAK))
        headers.push_back('{h.cmd == CMD_NAK, h.seq, cycle});
      return super.take(fmt, flit, cycle);
    endfunction
  endclass

  // ==========================================================================
  // Per side state
  // ==========================================================================
  // dut[x][s]   : what side x's stack s sent, checked at the partner's FDI
  // model[x][s] : the same stream, checked at the output of the reference
  //               receiver fed from the partner's RDI input
  stream_board dut_board[2][2];
  stream_board model_board[2][2];
  tx_seq_history tx_check[2];
  rx_seq_history rx_model[2];
  source_control source[2][2];
  sink_control sink[2][2];
  monitor_control monitor[2];

  // Last receive event that can make an Ack pending, per side
  longint rx_event_cycle[2] = '{0, 0};

  // Latency probes, keyed by the first payload word of a flit
  longint fdi_in_cycle[2][logic [63:0]];
  longint rdi_in_cycle[2][logic [63:0]];
  longint fdi_to_rdi_max = 0;
  longint rdi_to_fdi_max = 0;
  int latency_samples = 0;

  function automatic void setup(int retry_depth, int flit_half);
    string side_name[2];
    side_name = '{"A", "B"};
    for (int x = 0; x < 2; x++) begin
      for (int s = 0; s < 2; s++) begin
        dut_board[x][s]   = new($sformatf("%s%0d->FDI", side_name[x], s));
        model_board[x][s] = new($sformatf("%s%0d->model", side_name[x], s));
        source[x][s]      = new();
        sink[x][s]        = new();
      end
      tx_check[x] = new(side_name[x], retry_depth, flit_half);
      rx_model[x] = new();
      monitor[x]  = new();
    end
  endfunction

  function automatic void mark_all_lossy();
    for (int x = 0; x < 2; x++) begin
      for (int s = 0; s < 2; s++) begin
        dut_board[x][s].mark_lossy();
        model_board[x][s].mark_lossy();
      end
    end
  endfunction

  function automatic int outstanding_total();
    int total;
    total = 0;
    for (int x = 0; x < 2; x++) begin
      for (int s = 0; s < 2; s++) begin
        total += dut_board[x][s].outstanding() + model_board[x][s].outstanding();
      end
    end
    return total;
  endfunction


endpackage
