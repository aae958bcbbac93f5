// ============================================================================
// bkd_fdi_chk.sv : FDI queue assertions
// ============================================================================

module bkd_fdi_chk #(
    parameter int RDI_BYTES = 256,
    parameter int WIDE      = (RDI_BYTES > 256) ? 1 : 0,
    parameter int GROUP     = (WIDE != 0) ? RDI_BYTES / 64 : 4,
    parameter int TX_IDX_W  = (WIDE != 0) ? 5 : 3,
    parameter int RX_CNT_W  = (WIDE != 0) ? 7 : 6,
    parameter int RX_ADD_W  = (WIDE != 0) ? 4 : 3
) (
    input logic                    lclk,
    input logic                    rst_n,
    input logic [             2:0] cfg_fmt,
    input logic                    lsm_tx_en,
    input logic                    lsm_flush,
    input logic                    lsm_clear,
    input logic                    fdi_lp_valid,
    input logic [RDI_BYTES/64-1:0] fdi_lp_lanes,
    input logic [ RDI_BYTES*8-1:0] fdi_lp_data,
    input logic [RDI_BYTES/32-1:0] fdi_lp_protid,
    input logic                    fdi_pl_ready,
    input logic                    fdi_pl_valid,
    input logic [RDI_BYTES/64-1:0] fdi_pl_lanes,
    input logic [ RDI_BYTES*8-1:0] fdi_pl_data,
    input logic [RDI_BYTES/32-1:0] fdi_pl_protid,
    input logic                    fdi_lp_ready,
    input logic                    fdi_pl_error,
    input logic [             4:0] txq_count,
    input logic [ RDI_BYTES*8-1:0] txq_data,
    input logic [RDI_BYTES/32-1:0] txq_protid,
    input logic [             3:0] txq_pop,
    input logic                    rxq_wr,
    input logic [       GROUP-1:0] rxq_lanes,
    input logic [   GROUP*512-1:0] rxq_data,
    input logic [     2*GROUP-1:0] rxq_protid,
    input logic                    rxq_room,
    input logic                    fdi_ue_tx_hdr,
    input logic [            15:0] fdi_ue_hdr,
    input logic [      TX_IDX_W:0] tx_vis,
    input logic [             1:0] tx_part,
    input logic [    TX_IDX_W-1:0] tx_rd_idx,
    input logic [    TX_IDX_W-1:0] tx_wr_idx,
    input logic [    TX_IDX_W-1:0] tx_cm_idx,
    input logic [    RX_CNT_W-1:0] rx_count,
    input logic [    RX_ADD_W-1:0] rx_wr_blocks
);

  // At 512 bytes a transfer holds one or two whole flits, one per slot
  localparam int S = RDI_BYTES / 64;
  localparam int SLOTS = (WIDE != 0) ? 2 : 1;
  localparam int SLOT_LANES = (WIDE != 0) ? 4 : S;
  localparam int BEATS = (WIDE != 0) ? 1 : 4 / S;
  localparam int TXQ_BLOCKS = (WIDE != 0) ? 24 : 8;
  localparam int RXQ_BLOCKS = (WIDE != 0) ? 64 : 32;
  localparam int RXQ_GROUP = GROUP;

  wire fmt_flit = cfg_fmt inside {3'd3, 3'd4, 3'd5, 3'd6};
  wire fmt_raw = (cfg_fmt == 3'd1);
  wire fmt_lane = (cfg_fmt == 3'd2);
  wire tx_xfer = fdi_lp_valid && fdi_pl_ready;

  function automatic logic contiguous(logic [S-1:0] lanes);
    logic [S:0] plus_one;
    plus_one = {1'b0, lanes} + 1'b1;
    return (plus_one & {1'b0, lanes}) == '0;
  endfunction

  // ==========================================================================
  // Transmit shadow: transfers of the current flit and its header
  // ==========================================================================
  // The transfers of a part flit survive every flush, and only an RDI Reset
  // drops them
  int tx_beat;
  logic [15:0] tx_hdr_first;

  wire  [15:0] tx_hdr_now = (cfg_fmt == 3'd3) ? fdi_lp_data[(SLOT_LANES-1)*512+44*8+:16] :
      (tx_beat == 0) ? fdi_lp_data[15:0] : tx_hdr_first;
  wire tx_flit_end = tx_xfer && fmt_flit && (tx_beat == BEATS - 1);

  // Header, validity and check of each slot
  logic [15:0] tx_slot_hdr[SLOTS];
  logic [SLOTS-1:0] tx_slot_valid;
  logic [SLOTS-1:0] tx_slot_bad;
  int tx_kept;
  always_comb begin
    tx_kept = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot == 0) tx_slot_hdr[slot] = tx_hdr_now;
      else if (cfg_fmt == 3'd3) tx_slot_hdr[slot] = fdi_lp_data[(slot*4+3)*512+44*8+:16];
      else tx_slot_hdr[slot] = fdi_lp_data[slot*4*512+:16];
      tx_slot_valid[slot] = (slot == 0) || fdi_lp_lanes[slot*4];
      tx_slot_bad[slot]   = (tx_slot_hdr[slot][7:6] == 2'b00);
      if (tx_slot_valid[slot] && !tx_slot_bad[slot]) tx_kept++;
    end
  end
  wire          tx_bad = (tx_slot_valid & tx_slot_bad) != '0;
  wire  [ 15:0] tx_drop_hdr = tx_slot_bad[0] ? tx_slot_hdr[0] : tx_slot_hdr[SLOTS-1];

  logic [S-1:0] lane_bad;
  always_comb begin
    for (int lane = 0; lane < S; lane++) lane_bad[lane] = (fdi_lp_protid[2*lane+:2] == 2'b00);
  end
  wire [S-1:0] lane_keep = fdi_lp_lanes & ~lane_bad;
  wire         lane_drop = tx_xfer && fmt_lane && ((fdi_lp_lanes & lane_bad) != '0);

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      tx_beat      <= 0;
      tx_hdr_first <= '0;
    end else if (lsm_clear) begin
      tx_beat <= 0;
    end else if (tx_xfer && fmt_flit) begin
      if (tx_beat == 0) tx_hdr_first <= fdi_lp_data[15:0];
      tx_beat <= (tx_beat == BEATS - 1) ? 0 : tx_beat + 1;
    end
  end

  // ==========================================================================
  // Transmit reference queue
  // ==========================================================================
  // Blocks in the order the arbiter must see them, built from the FDI
  // transfers alone. A flush keeps the rest of a flit that the arbiter has
  // started.
  logic [511:0] tx_model     [$];
  logic [  1:0] tx_model_pid [$];
  logic [511:0] tx_flit      [$];
  int           tx_head_sent;
  int           tx_sent_next;
  int           tx_keep;

  always_comb begin
    tx_sent_next = fmt_flit ? (tx_head_sent + int'(txq_pop)) % 4 : 0;
    tx_keep      = (tx_sent_next == 0) ? 0 : 4 - tx_sent_next;
  end

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      tx_model.delete();
      tx_model_pid.delete();
      tx_flit.delete();
      tx_head_sent <= 0;
    end else if (lsm_clear) begin
      tx_model.delete();
      tx_model_pid.delete();
      tx_flit.delete();
      tx_head_sent <= 0;
    end else begin
      for (int pop = 0; pop < int'(txq_pop); pop++) begin
        if (tx_model.size() != 0) begin
          void'(tx_model.pop_front());
          void'(tx_model_pid.pop_front());
        end
      end
      tx_head_sent <= tx_sent_next;
      if (lsm_flush) begin
        while (tx_model.size() > tx_keep) begin
          void'(tx_model.pop_back());
          void'(tx_model_pid.pop_back());
        end
      end else if (tx_xfer && fmt_flit && WIDE != 0) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (tx_slot_valid[slot] && !tx_slot_bad[slot]) begin
            for (int block = 0; block < 4; block++) begin
              tx_model.push_back(fdi_lp_data[(slot*4+block)*512+:512]);
              tx_model_pid.push_back(tx_slot_hdr[slot][7:6]);
            end
          end
        end
      end else if (tx_xfer && fmt_flit) begin
        for (int lane = 0; lane < S; lane++) tx_flit.push_back(fdi_lp_data[lane*512+:512]);
        if (tx_beat == BEATS - 1) begin
          if (!tx_bad) begin
            foreach (tx_flit[block]) begin
              tx_model.push_back(tx_flit[block]);
              tx_model_pid.push_back(tx_hdr_now[7:6]);
            end
          end
          tx_flit.delete();
        end
      end else if (tx_xfer && fmt_raw) begin
        for (int lane = 0; lane < S; lane++) begin
          tx_model.push_back(fdi_lp_data[lane*512+:512]);
          tx_model_pid.push_back(fdi_lp_protid[2*lane+:2]);
        end
      end else if (tx_xfer && fmt_lane) begin
        for (int lane = 0; lane < S; lane++) begin
          if (lane_keep[lane]) begin
            tx_model.push_back(fdi_lp_data[lane*512+:512]);
            tx_model_pid.push_back(fdi_lp_protid[2*lane+:2]);
          end
        end
      end
    end
  end

  logic tx_head_ok;
  always_comb begin
    tx_head_ok = (int'(txq_count) == tx_model.size());
    for (int lane = 0; lane < S; lane++) begin
      if (lane < int'(txq_count) && lane < tx_model.size()) begin
        if (txq_data[lane*512+:512] != tx_model[lane]) tx_head_ok = 1'b0;
        if ((fmt_lane || fmt_flit) && txq_protid[2*lane+:2] != tx_model_pid[lane])
          tx_head_ok = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Transmit queue
  // ==========================================================================
  a_tx_ready_off :
  assert property (@(posedge lclk) disable iff (!rst_n)
      (!lsm_tx_en || lsm_flush || !(fmt_flit || fmt_raw || fmt_lane)) |-> !fdi_pl_ready);

  a_tx_no_overflow :
  assert property (@(posedge lclk) disable iff (!rst_n)
      tx_xfer |-> int'(tx_vis) + int'(tx_part) + S <= TXQ_BLOCKS);

  a_tx_bounds :
  assert property (@(posedge lclk) disable iff (!rst_n) int'(tx_vis) + int'(tx_part) <= TXQ_BLOCKS);

  a_tx_count_port :
  assert property (@(posedge lclk) disable iff (!rst_n) txq_count == tx_vis);

  // Queue indices in range
  a_tx_index :
  assert property (@(posedge lclk) disable iff (!rst_n)
      int'(tx_rd_idx) < TXQ_BLOCKS && int'(tx_wr_idx) < TXQ_BLOCKS &&
      int'(tx_cm_idx) < TXQ_BLOCKS);

  a_tx_pop_visible :
  assert property (@(posedge lclk) disable iff (!rst_n) txq_pop <= txq_count);

  // Whole slots at 512 bytes
  a_tx_pop_size :
  assert property (@(posedge lclk) disable iff (!rst_n)
      fmt_lane ? (int'(txq_pop) <= S) :
      (txq_pop == 4'd0 || txq_pop == 4'(S) || (fmt_flit && txq_pop == 4'(SLOT_LANES))));

  a_tx_pop_narrow :
  assert property (@(posedge lclk) disable iff (!rst_n) int'(txq_pop) <= S);

  a_tx_aligned :
  assert property (@(posedge lclk) disable iff (!rst_n)
      fmt_flit || fmt_raw |->
      (int'(tx_rd_idx) % SLOT_LANES == 0) && (int'(tx_wr_idx) % SLOT_LANES == 0) &&
      (fmt_flit || (int'(tx_rd_idx) % S == 0) && (int'(tx_wr_idx) % S == 0)));

  // Slot 0 always holds a flit at 512 bytes
  a_tx_slot0 :
  assert property (@(posedge lclk) disable iff (!rst_n)
      WIDE != 0 && tx_xfer && fmt_flit |-> fdi_lp_lanes[0]);

  // The queue head holds the oldest blocks in order, packed across dropped
  // lanes
  a_tx_head :
  assert property (@(posedge lclk) disable iff (!rst_n) tx_head_ok);

  // A whole flit is visible in the cycle after its last transfer, and at 512
  // bytes each slot that passed its check
  a_tx_commit :
  assert property (@(posedge lclk) disable iff (!rst_n)
      tx_flit_end && !tx_bad && !lsm_flush |=>
      lsm_flush || (txq_count == $past(
      txq_count
  ) - 5'($past(
      txq_pop
  )) + 5'(4 * $past(
      tx_kept
  ))));

  // A bad slot is dropped alone, and both bad give one pulse with the header
  // of slot 0
  a_tx_drop :
  assert property (@(posedge lclk) disable iff (!rst_n)
      tx_flit_end && tx_bad && !lsm_flush |=>
      fdi_ue_tx_hdr && fdi_pl_error && (fdi_ue_hdr == $past(
      tx_drop_hdr
  )) && (txq_count == $past(
      txq_count
  ) - 5'($past(
      txq_pop
  )) + 5'(4 * $past(
      tx_kept
  ))));

  a_tx_lane_commit :
  assert property (@(posedge lclk) disable iff (!rst_n)
      tx_xfer && fmt_lane && !lsm_flush |=>
      lsm_flush || (txq_count == $past(
      txq_count
  ) - 5'($past(
      txq_pop
  )) + 5'($countones(
      $past(lane_keep)
  ))));

  a_tx_lane_drop :
  assert property (@(posedge lclk) disable iff (!rst_n)
      lane_drop |=> fdi_ue_tx_hdr && fdi_pl_error && fdi_ue_hdr == 16'h0000);

  a_tx_raw :
  assert property (@(posedge lclk) disable iff (!rst_n)
      tx_xfer && fmt_raw && !lsm_flush |=>
      lsm_flush || (txq_count == $past(
      txq_count
  ) - 5'($past(
      txq_pop
  )) + 5'(S)));

  a_tx_ue_only_on_drop :
  assert property (@(posedge lclk) disable iff (!rst_n) fdi_ue_tx_hdr |-> $past(
      (tx_flit_end && tx_bad) || lane_drop
  ));

  a_tx_ue_hdr :
  assert property (@(posedge lclk) disable iff (!rst_n)
      fdi_ue_tx_hdr |-> fdi_ue_hdr[7:6] == 2'b00 && fdi_pl_error);

  // Only the rest of a flit that the arbiter has started outlives a flush
  a_tx_flush :
  assert property (@(posedge lclk) disable iff (!rst_n)
      lsm_flush && !lsm_clear |=> int'(txq_count) == $past(
      tx_keep
  ));

  // The rest of a started flit stays visible until the arbiter takes it
  a_tx_started_held :
  assert property (@(posedge lclk) disable iff (!rst_n)
      fmt_flit && tx_head_sent != 0 |-> int'(txq_count) >= 4 - tx_head_sent);

  // Part flit kept through a flush, dropped at RDI Reset
  a_tx_part_shadow :
  assert property (@(posedge lclk) disable iff (!rst_n) fmt_flit |-> int'(tx_part) == tx_beat * S);

  a_tx_part_kept :
  assert property (@(posedge lclk) disable iff (!rst_n)
      lsm_flush && !lsm_clear |=> tx_part == $past(
      tx_part
  ));

  a_tx_clear :
  assert property (@(posedge lclk) disable iff (!rst_n)
      lsm_clear |=> tx_part == 2'd0 && txq_count == 5'd0);

  // S flits in every cycle while the arbiter keeps pace, and two 256-byte
  // flits at 512 bytes
  a_tx_full_rate :
  assert property (@(posedge lclk) disable iff (!rst_n)
      fdi_pl_ready && tx_xfer && !lsm_flush && lsm_tx_en && (txq_pop == 4'(S)) &&
      (txq_count == 5'(S)) && (fmt_lane ? (fdi_lp_lanes == '1 && lane_bad == '0) :
      (fmt_raw || (WIDE != 0 && fmt_flit && tx_kept == SLOTS))) |=>
      lsm_flush || !lsm_tx_en || fdi_pl_ready);

  // ==========================================================================
  // Receive reference FIFO
  // ==========================================================================
  logic [511:0] rx_model                                                                   [$];
  logic [  1:0] rx_model_pid                                                               [$];

  wire          rx_push = rxq_wr && (int'(rx_count) + $countones(rxq_lanes) <= RXQ_BLOCKS);
  wire          rx_read = fdi_pl_valid && fdi_lp_ready;

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rx_model.delete();
      rx_model_pid.delete();
    end else if (lsm_flush) begin
      rx_model.delete();
      rx_model_pid.delete();
    end else begin
      if (rx_read) begin
        for (int lane = 0; lane < S; lane++) begin
          if (fdi_pl_lanes[lane] && rx_model.size() != 0) begin
            void'(rx_model.pop_front());
            void'(rx_model_pid.pop_front());
          end
        end
      end
      if (rx_push) begin
        for (int lane = 0; lane < GROUP; lane++) begin
          if (rxq_lanes[lane]) begin
            rx_model.push_back(rxq_data[lane*512+:512]);
            rx_model_pid.push_back(rxq_protid[2*lane+:2]);
          end
        end
      end
    end
  end

  logic rx_head_ok;
  always_comb begin
    rx_head_ok = (int'(rx_count) == rx_model.size());
    for (int lane = 0; lane < S; lane++) begin
      if (fdi_pl_valid && fdi_pl_lanes[lane]) begin
        if (lane >= rx_model.size()) rx_head_ok = 1'b0;
        else if (fdi_pl_data[lane*512+:512] != rx_model[lane] ||
                 fdi_pl_protid[2*lane+:2] != rx_model_pid[lane])
          rx_head_ok = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Receive FIFO
  // ==========================================================================
  a_rx_no_overflow :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rxq_wr && !lsm_flush |-> int'(rx_count) + $countones(
      rxq_lanes
  ) <= RXQ_BLOCKS);

  a_rx_bounds :
  assert property (@(posedge lclk) disable iff (!rst_n) rx_count <= RXQ_BLOCKS);

  // The block count of a write picks an entry of the room and offer tables,
  // which end at one whole group
  a_rx_write_blocks :
  assert property (@(posedge lclk) disable iff (!rst_n) rxq_wr |-> int'(rx_wr_blocks) == $countones(
      rxq_lanes
  ) && int'(rx_wr_blocks) <= GROUP);

  // Room means one more group fits behind the write in flight, taken as a
  // whole group whatever its lanes
  wire [7:0] rx_claimed = 8'(rx_count) + (rxq_wr ? 8'(RXQ_GROUP) : 8'd0);

  a_rx_room_safe :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rxq_room |-> rx_claimed <= 8'(RXQ_BLOCKS - RXQ_GROUP));

  a_rx_room_given :
  assert property (@(posedge lclk) disable iff (!rst_n) $past(
      rst_n
  ) && (rx_claimed <= 8'(RXQ_BLOCKS - RXQ_GROUP)) |-> rxq_room);

  a_rx_write_with_room :
  assert property (@(posedge lclk) disable iff (!rst_n) rxq_wr |-> $past(rxq_room));

  a_rx_no_underflow :
  assert property (@(posedge lclk) disable iff (!rst_n) fdi_pl_valid |-> rx_count != 0);

  a_rx_valid :
  assert property (@(posedge lclk) disable iff (!rst_n)
      !lsm_flush && (rx_count != 0) |-> fdi_pl_valid);

  a_rx_one_register :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rxq_wr && (rx_count == 0) && !lsm_flush |=> lsm_flush || fdi_pl_valid);

  // Lanes outside the offer are not defined
  logic [ RDI_BYTES*8-1:0] rx_data_mask;
  logic [RDI_BYTES/32-1:0] rx_pid_mask;
  always_comb begin
    for (int lane = 0; lane < S; lane++) begin
      rx_data_mask[lane*512+:512] = {512{fdi_pl_lanes[lane]}};
      rx_pid_mask[2*lane+:2]      = {2{fdi_pl_lanes[lane]}};
    end
  end

  logic [ RDI_BYTES*8-1:0] rx_held_data;
  logic [RDI_BYTES/32-1:0] rx_held_pid;
  logic [           S-1:0] rx_held_lanes;
  always_ff @(posedge lclk) begin
    rx_held_data  <= fdi_pl_data & rx_data_mask;
    rx_held_pid   <= fdi_pl_protid & rx_pid_mask;
    rx_held_lanes <= fdi_pl_lanes;
  end

  a_rx_hold :
  assert property (@(posedge lclk) disable iff (!rst_n)
      fdi_pl_valid && !fdi_lp_ready |=>
      lsm_flush || (fdi_pl_valid && fdi_pl_lanes == rx_held_lanes &&
      (fdi_pl_data & rx_data_mask) === rx_held_data &&
      (fdi_pl_protid & rx_pid_mask) === rx_held_pid));

  // Lanes are contiguous from lane 0, and all set outside Format 2, except
  // one flit in slot 0 at 512 bytes
  a_rx_lanes :
  assert property (@(posedge lclk) disable iff (!rst_n)
      fdi_pl_valid |-> fdi_pl_lanes[0] && contiguous(
      fdi_pl_lanes
  ) && (fmt_lane || fdi_pl_lanes == '1 || (WIDE != 0 && fmt_flit && fdi_pl_lanes == S'(8'h0F))));

  // S flits per transfer while the FIFO holds that many
  a_rx_full_lanes :
  assert property (@(posedge lclk) disable iff (!rst_n)
      fdi_pl_valid && int'(rx_count) >= S && $past(
      !fdi_pl_valid || fdi_lp_ready
  ) |-> fdi_pl_lanes == '1);

  a_rx_order :
  assert property (@(posedge lclk) disable iff (!rst_n) rx_head_ok);

  // Whole flits, one in either slot or two at 512 bytes
  a_rx_write_lanes :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rxq_wr && !fmt_lane |-> (WIDE != 0) ?
      (rxq_lanes == GROUP'(8'hFF) || (fmt_flit && rxq_lanes inside {GROUP'(8'h0F), GROUP'(8'hF0)})) :
      (rxq_lanes inside {GROUP'(4'b0001), GROUP'(4'b0011), GROUP'(4'b1111)}));

  a_rx_flush :
  assert property (@(posedge lclk) disable iff (!rst_n) lsm_flush |=> rx_count == '0);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_tx_drop :
  cover property (@(posedge lclk) disable iff (!rst_n) fdi_ue_tx_hdr);

  c_tx_lane_drop :
  cover property (@(posedge lclk) disable iff (!rst_n) lane_drop && lane_keep != '0);

  c_tx_flush_started :
  cover property (@(posedge lclk) disable iff (!rst_n) lsm_flush && !lsm_clear && tx_keep != 0);

  // Committed flits behind a started one, dropped at its end
  c_tx_flush_behind_started :
  cover property (@(posedge lclk) disable iff (!rst_n)
      lsm_flush && !lsm_clear && tx_keep != 0 && int'(txq_count) - int'(txq_pop) > tx_keep);

  c_tx_part_flushed :
  cover property (@(posedge lclk) disable iff (!rst_n) lsm_flush && !lsm_clear && tx_part != 2'd0);

  c_tx_full :
  cover property (@(posedge lclk) disable iff (!rst_n) int'(tx_vis) == TXQ_BLOCKS);

  c_rx_full :
  cover property (@(posedge lclk) disable iff (!rst_n) int'(rx_count) == RXQ_BLOCKS);

  c_rx_scattered :
  cover property (@(posedge lclk) disable iff (!rst_n) rxq_wr && fmt_lane && !contiguous(
      rxq_lanes[S-1:0]
  ));

  c_rx_stall :
  cover property (@(posedge lclk) disable iff (!rst_n) fdi_pl_valid && !fdi_lp_ready [* 4]);

  c_rx_no_room :
  cover property (@(posedge lclk) disable iff (!rst_n) !rxq_room);

  c_rx_room_behind_write :
  cover property (@(posedge lclk) disable iff (!rst_n)
      rxq_room && int'(rx_count) > RXQ_BLOCKS - 2 * RXQ_GROUP);

  // Slots at 512 bytes
  c_tx_two_flits :
  cover property (@(posedge lclk) disable iff (!rst_n) WIDE != 0 && tx_flit_end && tx_kept == 2);

  c_tx_slot1_drop :
  cover property (@(posedge lclk) disable iff (!rst_n)
      WIDE != 0 && tx_flit_end && !tx_slot_bad[0] && tx_bad);

  c_tx_both_drop :
  cover property (@(posedge lclk) disable iff (!rst_n)
      WIDE != 0 && tx_flit_end && tx_slot_valid == '1 && tx_slot_bad == '1);

  c_rx_one_flit :
  cover property (@(posedge lclk) disable iff (!rst_n)
      WIDE != 0 && fmt_flit && fdi_pl_valid && fdi_lp_ready && fdi_pl_lanes != '1);

  c_rx_slot1_write :
  cover property (@(posedge lclk) disable iff (!rst_n)
      WIDE != 0 && fmt_flit && rxq_wr && !rxq_lanes[0]);

endmodule
