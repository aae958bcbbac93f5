// ============================================================================
// bkd_fdi_tb.sv : FDI transmit queue and receive FIFO testbench
// ============================================================================

module bkd_fdi_tb #(
    parameter int RDI_BYTES = 256
);

  `include "bkd_defs.vh"

  localparam int S = RDI_BYTES / 64;
  localparam int W = RDI_BYTES * 8;
  localparam int WIDE = (S > 4) ? 1 : 0;
  localparam int SLOTS = (WIDE != 0) ? 2 : 1;
  localparam int GROUP = (WIDE != 0) ? S : 4;
  localparam int BEATS = (WIDE != 0) ? 1 : 4 / S;
  localparam int F3_HDR_BIT = 44 * 8;

  // ==========================================================================
  // Options
  // ==========================================================================
  string test_name;
  int    cycles = 4000;
  int    format = 6;
  int    bad_rate = 10;
  int    two_rate = 60;
  int    offer_rate = 80;
  int    pop_rate = 70;
  int    write_rate = 60;
  int    ready_rate = 70;
  int    flush_rate = 0;
  int    stall_lclk = 0;
  int    rate = 100;
  int    expect_loss = 0;

  initial begin
    if (!$value$plusargs("NAME=%s", test_name)) test_name = "fdi";
    void'($value$plusargs("CYCLES=%d", cycles));
    void'($value$plusargs("FORMAT=%d", format));
    void'($value$plusargs("BAD_RATE=%d", bad_rate));
    void'($value$plusargs("TWO_RATE=%d", two_rate));
    void'($value$plusargs("OFFER_RATE=%d", offer_rate));
    void'($value$plusargs("POP_RATE=%d", pop_rate));
    void'($value$plusargs("WRITE_RATE=%d", write_rate));
    void'($value$plusargs("READY_RATE=%d", ready_rate));
    void'($value$plusargs("FLUSH_RATE=%d", flush_rate));
    void'($value$plusargs("STALL_LCLK=%d", stall_lclk));
    void'($value$plusargs("RATE=%d", rate));
    void'($value$plusargs("EXPECT_LOSS=%d", expect_loss));
    if (rate != 100 && rate != 50) $fatal(1, "RATE=%0d is not 100 or 50", rate);
    if (format < 1 || format > 6) $fatal(1, "FORMAT=%0d is not a format", format);
  end

  // ==========================================================================
  // Clock, reset and control
  // ==========================================================================
  logic       lclk;
  logic       rst_n;
  logic [2:0] cfg_fmt;
  logic       lsm_tx_en;
  logic       lsm_flush;
  logic       lsm_clear;
  logic       run;
  int         cycle;

  initial lclk = 1'b0;
  always #1 lclk = ~lclk;
  always @(posedge lclk) cycle <= cycle + 1;

  int errors;
  int checks;

  function automatic void expect_true(input logic condition, input string reason);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("[%0d] ERROR %s", cycle, reason);
    end
  endfunction

  wire                  fmt_flit = (cfg_fmt >= 3'd3);
  wire                  fmt_lane = (cfg_fmt == 3'd2);
  wire                  fmt_raw = (cfg_fmt == 3'd1);

  // ==========================================================================
  // Unit under test
  // ==========================================================================
  logic                 fdi_lp_valid;
  logic [        S-1:0] fdi_lp_lanes;
  logic [        W-1:0] fdi_lp_data;
  logic [      2*S-1:0] fdi_lp_protid;
  wire                  fdi_pl_ready;
  wire                  fdi_pl_valid;
  wire  [        S-1:0] fdi_pl_lanes;
  wire  [        W-1:0] fdi_pl_data;
  wire  [      2*S-1:0] fdi_pl_protid;
  logic                 fdi_lp_ready;
  wire  [          3:0] fdi_pl_state_sts;
  wire                  fdi_pl_inband_pres;
  wire                  fdi_pl_error;
  wire  [          3:0] fdi_state_req;
  wire                  fdi_linkerror_req;
  wire  [          4:0] txq_count;
  wire  [        W-1:0] txq_data;
  wire  [      2*S-1:0] txq_protid;
  logic [          3:0] txq_pop;
  logic                 rxq_wr;
  logic [    GROUP-1:0] rxq_lanes;
  logic [GROUP*512-1:0] rxq_data;
  logic [  2*GROUP-1:0] rxq_protid;
  wire                  rxq_room;
  wire                  fdi_ue_tx_hdr;
  wire  [         15:0] fdi_ue_hdr;

  bkd_fdi #(
      .RDI_BYTES(RDI_BYTES),
      .STACK_ID (0)
  ) u_fdi (
      .lclk              (lclk),
      .rst_n             (rst_n),
      .fdi_lp_valid      (fdi_lp_valid),
      .fdi_lp_lanes      (fdi_lp_lanes),
      .fdi_lp_data       (fdi_lp_data),
      .fdi_lp_protid     (fdi_lp_protid),
      .fdi_pl_ready      (fdi_pl_ready),
      .fdi_pl_valid      (fdi_pl_valid),
      .fdi_pl_lanes      (fdi_pl_lanes),
      .fdi_pl_data       (fdi_pl_data),
      .fdi_pl_protid     (fdi_pl_protid),
      .fdi_lp_ready      (fdi_lp_ready),
      .fdi_lp_state_req  (4'd1),
      .fdi_pl_state_sts  (fdi_pl_state_sts),
      .fdi_pl_inband_pres(fdi_pl_inband_pres),
      .fdi_pl_error      (fdi_pl_error),
      .fdi_lp_linkerror  (1'b0),
      .cfg_fmt           (cfg_fmt),
      .lsm_state         (4'd1),
      .lsm_inband_pres   (1'b1),
      .lsm_tx_en         (lsm_tx_en),
      .lsm_flush         (lsm_flush),
      .lsm_clear         (lsm_clear),
      .fdi_state_req     (fdi_state_req),
      .fdi_linkerror_req (fdi_linkerror_req),
      .txq_count         (txq_count),
      .txq_data          (txq_data),
      .txq_protid        (txq_protid),
      .txq_pop           (txq_pop),
      .rxq_wr            (rxq_wr),
      .rxq_lanes         (rxq_lanes),
      .rxq_data          (rxq_data),
      .rxq_protid        (rxq_protid),
      .rxq_room          (rxq_room),
      .fdi_ue_tx_hdr     (fdi_ue_tx_hdr),
      .fdi_ue_hdr        (fdi_ue_hdr)
  );

  // ==========================================================================
  // Protocol layer source
  // ==========================================================================
  // Flits are made whole and cut into transfers. A flit's header byte 0
  // carries its identifier in bits [7:6] and random low bits, so the logged
  // header shows which flit was dropped.
  logic [511:0] src_flit [4];
  logic [ 15:0] src_hdr;
  int           src_beat;
  logic [ 31:0] src_tag;

  function automatic logic [511:0] make_block(input int tag, input int block);
    logic [511:0] value;
    for (int word = 0; word < 16; word++) value[word*32+:32] = $urandom();
    value[511-:32] = 32'(tag);
    value[479-:8]  = 8'(block);
    return value;
  endfunction

  function automatic logic [1:0] draw_pid();
    if ($urandom_range(99) < bad_rate) return 2'b00;
    return 2'($urandom_range(1, 3));
  endfunction

  // One 256-byte flit with its header in place for the format
  task automatic make_flit(output logic [511:0] blocks[4], output logic [15:0] header);
    src_tag++;
    for (int block = 0; block < 4; block++) blocks[block] = make_block(src_tag, block);
    header = {8'($urandom()), draw_pid(), 6'($urandom())};
    if (cfg_fmt == BKD_FMT_STD_END) blocks[3][F3_HDR_BIT+:16] = header;
    else blocks[0][15:0] = header;
  endtask

  // Expected transmit queue, built from the transfers alone
  logic [  511:0] tx_expect    [$];
  logic [    1:0] tx_expect_pid[$];
  logic [  511:0] tx_part      [$];
  logic [    1:0] tx_part_pid;
  logic [   15:0] tx_err_hdr   [$];
  int             offered;
  int             dropped;

  logic [  511:0] slot_blocks  [2] [4];
  logic [   15:0] slot_hdr     [2];

  logic [  S-1:0] next_lanes;
  logic [  W-1:0] next_data;
  logic [2*S-1:0] next_protid;

  task automatic new_transfer();
    next_lanes  = '0;
    next_protid = '0;
    next_data   = '0;
    if (fmt_flit && WIDE != 0) begin
      logic [511:0] blocks [4];
      logic [ 15:0] header;
      for (int slot = 0; slot < SLOTS; slot++) begin
        make_flit(blocks, header);
        slot_hdr[slot] = header;
        for (int block = 0; block < 4; block++) begin
          slot_blocks[slot][block]           = blocks[block];
          next_data[(slot*4+block)*512+:512] = blocks[block];
        end
      end
      next_lanes[3:0] = 4'hF;
      if ($urandom_range(99) < two_rate) next_lanes[S-1:4] = '1;
    end else if (fmt_flit) begin
      if (src_beat == 0) make_flit(src_flit, src_hdr);
      for (int lane = 0; lane < S; lane++) next_data[lane*512+:512] = src_flit[src_beat*S+lane];
      next_lanes = '1;
    end else if (fmt_lane) begin
      int count = $urandom_range(1, S);
      src_tag++;
      for (int lane = 0; lane < S; lane++) begin
        next_data[lane*512+:512] = make_block(src_tag, lane);
        next_protid[2*lane+:2]   = (lane < count) ? draw_pid() : 2'($urandom());
        next_lanes[lane]         = (lane < count);
      end
    end else begin
      src_tag++;
      for (int lane = 0; lane < S; lane++) next_data[lane*512+:512] = make_block(src_tag, lane);
      next_lanes = '1;
    end
  endtask

  // Effect of a taken transfer on the expected queue
  task automatic take_transfer();
    logic bad;
    offered++;
    if (fmt_flit && WIDE != 0) begin
      bad = 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot == 0 || fdi_lp_lanes[4*slot]) begin
          if (slot_hdr[slot][7:6] == 2'b00) begin
            if (!bad) tx_err_hdr.push_back(slot_hdr[slot]);
            bad = 1'b1;
            dropped++;
          end else begin
            for (int block = 0; block < 4; block++) begin
              tx_expect.push_back(slot_blocks[slot][block]);
              tx_expect_pid.push_back(slot_hdr[slot][7:6]);
            end
          end
        end
      end
    end else if (fmt_flit) begin
      for (int lane = 0; lane < S; lane++) tx_part.push_back(fdi_lp_data[lane*512+:512]);
      if (src_beat == BEATS - 1) begin
        if (src_hdr[7:6] == 2'b00) begin
          tx_err_hdr.push_back(src_hdr);
          dropped++;
        end else begin
          foreach (tx_part[block]) begin
            tx_expect.push_back(tx_part[block]);
            tx_expect_pid.push_back(src_hdr[7:6]);
          end
        end
        tx_part.delete();
      end
      src_beat = (src_beat + 1) % BEATS;
    end else if (fmt_lane) begin
      bad = 1'b0;
      for (int lane = 0; lane < S; lane++) begin
        if (fdi_lp_lanes[lane]) begin
          if (fdi_lp_protid[2*lane+:2] == 2'b00) begin
            bad = 1'b1;
            dropped++;
          end else begin
            tx_expect.push_back(fdi_lp_data[lane*512+:512]);
            tx_expect_pid.push_back(fdi_lp_protid[2*lane+:2]);
          end
        end
      end
      if (bad) tx_err_hdr.push_back(16'h0000);
    end else begin
      for (int lane = 0; lane < S; lane++) begin
        tx_expect.push_back(fdi_lp_data[lane*512+:512]);
        tx_expect_pid.push_back(2'b00);
      end
    end
  endtask

  // The source holds its transfer until it is taken
  logic src_on;
  always @(posedge lclk) begin
    if (!rst_n || lsm_clear) begin
      fdi_lp_valid <= 1'b0;
      src_beat = 0;
      tx_part.delete();
    end else begin
      if (fdi_lp_valid && fdi_pl_ready) begin
        take_transfer();
        fdi_lp_valid <= 1'b0;
      end
      if (src_on && (!fdi_lp_valid || fdi_pl_ready) && ($urandom_range(99) < offer_rate)) begin
        new_transfer();
        fdi_lp_valid  <= 1'b1;
        fdi_lp_lanes  <= next_lanes;
        fdi_lp_data   <= next_data;
        fdi_lp_protid <= next_protid;
      end
    end
  end

  // The drop report follows the last transfer of a dropped flit
  always @(posedge lclk) begin
    if (rst_n && fdi_pl_error) begin
      expect_true(tx_err_hdr.size() != 0, "fdi_pl_error without a dropped flit");
      if (tx_err_hdr.size() != 0) begin
        automatic logic [15:0] header = tx_err_hdr.pop_front();
        expect_true(fdi_ue_hdr == header, $sformatf(
                    "logged header %h, expected %h", fdi_ue_hdr, header));
      end
    end
  end

  // ==========================================================================
  // Arbiter side
  // ==========================================================================
  // Whole flits, or one block a beat inside a flit that has started below 256
  // bytes. Format 2 takes any number of visible flits.
  int          sent_blocks;
  int unsigned pop_draw;
  logic        pop_go;

  always_comb begin
    txq_pop = 4'd0;
    if (rst_n && run) begin
      if (fmt_flit && WIDE == 0) begin
        if ((sent_blocks % 4 != 0) || (pop_go && txq_count >= 5'd4)) txq_pop = 4'(S);
      end else if (fmt_flit) begin
        if (pop_go && txq_count >= 5'd8 && pop_draw % 2 == 0) txq_pop = 4'd8;
        else if (pop_go && txq_count >= 5'd4) txq_pop = 4'd4;
      end else if (fmt_lane) begin
        if (pop_go) txq_pop = 4'((pop_draw % (S + 1) < txq_count) ? pop_draw % (S + 1) : txq_count);
      end else if (pop_go && txq_count >= 5'(S)) begin
        txq_pop = 4'(S);
      end
    end
  end

  int taken;
  always @(posedge lclk) begin
    pop_go   <= ($urandom_range(99) < pop_rate);
    pop_draw <= $urandom();
    if (!rst_n || lsm_clear) begin
      sent_blocks <= 0;
      tx_expect.delete();
      tx_expect_pid.delete();
    end else begin
      automatic int sent_next = (sent_blocks + int'(txq_pop)) % 4;
      for (int lane = 0; lane < int'(txq_pop); lane++) begin
        expect_true(tx_expect.size() != 0, "block taken from an empty queue");
        if (tx_expect.size() != 0) begin
          automatic logic [511:0] block = tx_expect.pop_front();
          automatic logic [  1:0] pid = tx_expect_pid.pop_front();
          expect_true(
              txq_data[lane*512+:512] == block, $sformatf(
              "lane %0d: block %h, expected %h", lane, txq_data[lane*512+504+:8], block[511-:32]));
          if (!fmt_raw) begin
            expect_true(txq_protid[2*lane+:2] == pid, $sformatf(
                        "lane %0d: identifier %0d, expected %0d", lane, txq_protid[2*lane+:2], pid
                        ));
          end
          taken++;
        end
      end
      sent_blocks <= sent_next;
      if (lsm_flush) begin
        // The rest of a started flit stays, every later flit goes
        automatic int keep = (fmt_flit && (sent_next != 0)) ? 4 - sent_next : 0;
        while (tx_expect.size() > keep) begin
          void'(tx_expect.pop_back());
          void'(tx_expect_pid.pop_back());
        end
      end
    end
  end

  // ==========================================================================
  // Receive sequencer side
  // ==========================================================================
  logic [511:0] rx_expect    [$];
  logic [  1:0] rx_expect_pid[$];
  int           written;
  int           delivered;
  int           rx_tag;

  function automatic logic [GROUP-1:0] draw_lanes();
    logic [GROUP-1:0] lanes = '0;
    if (fmt_lane) begin
      while (lanes == '0) lanes = GROUP'($urandom()) & GROUP'((1 << S) - 1);
    end else if (fmt_flit && WIDE != 0) begin
      case ($urandom_range(
          2
      ))
        0:       lanes = GROUP'(8'h0F);
        1:       lanes = GROUP'(8'hF0);
        default: lanes = GROUP'(8'hFF);
      endcase
    end else if (fmt_flit) begin
      lanes = GROUP'(4'hF);
    end else begin
      lanes = GROUP'((1 << S) - 1);
    end
    return lanes;
  endfunction

  // Stall bound runs. The flits that one lclk brings to this stack at the
  // advertised rate form one group: one flit position per lclk below 512
  // bytes, two at 512 bytes, and RDI_BYTES/68 Format 2 flits. At 50% the stack
  // holds every other position.
  function automatic logic [GROUP-1:0] rate_lanes(input int lclk_index);
    int lanes_now;
    int lanes_before;
    if (fmt_lane) begin
      lanes_now    = (lclk_index + 1) * S * 64 / 68;
      lanes_before = lclk_index * S * 64 / 68;
      if (rate == 50) begin
        lanes_now    = (lanes_now + 1) / 2;
        lanes_before = (lanes_before + 1) / 2;
      end
      return GROUP'((1 << (lanes_now - lanes_before)) - 1);
    end
    if (WIDE != 0) return (rate == 50) ? GROUP'(8'h0F) : GROUP'(8'hFF);
    if (rate == 50 && lclk_index % 2 != 0) return '0;
    return GROUP'(4'hF);
  endfunction

  int refused;
  int stall_at;
  int rate_lclk;

  // rxq_wr is a register, loaded from the room seen at the same edge
  always @(posedge lclk) begin
    if (!rst_n || !run) begin
      rxq_wr    <= 1'b0;
      rxq_lanes <= '0;
      rate_lclk <= 0;
    end else if (stall_lclk != 0) begin
      automatic logic [GROUP-1:0] lanes = rate_lanes(rate_lclk);
      rate_lclk <= rate_lclk + 1;
      rxq_wr    <= 1'b0;
      rxq_lanes <= '0;
      if (lanes != '0 && !rxq_room) refused++;
      if (lanes != '0 && rxq_room) begin
        rx_tag++;
        rxq_wr    <= 1'b1;
        rxq_lanes <= lanes;
        for (int lane = 0; lane < GROUP; lane++) begin
          rxq_data[lane*512+:512] <= make_block(rx_tag, lane);
          rxq_protid[2*lane+:2]   <= 2'($urandom_range(1, 3));
        end
      end
    end else begin
      rxq_wr    <= 1'b0;
      rxq_lanes <= '0;
      if (rxq_room && !lsm_flush && ($urandom_range(99) < write_rate)) begin
        automatic logic [GROUP-1:0] lanes = draw_lanes();
        rx_tag++;
        rxq_wr    <= 1'b1;
        rxq_lanes <= lanes;
        for (int lane = 0; lane < GROUP; lane++) begin
          rxq_data[lane*512+:512] <= make_block(rx_tag, lane);
          rxq_protid[2*lane+:2]   <= 2'($urandom_range(1, 3));
        end
      end
    end
  end

  // Protocol layer sink
  always @(posedge lclk) begin
    if (stall_lclk != 0) begin
      fdi_lp_ready <= !(rate_lclk >= stall_at && rate_lclk < stall_at + stall_lclk);
    end else begin
      fdi_lp_ready <= ($urandom_range(99) < ready_rate);
    end
    if (!rst_n || lsm_flush) begin
      rx_expect.delete();
      rx_expect_pid.delete();
    end else begin
      if (fdi_pl_valid && fdi_lp_ready) begin
        expect_true(fdi_pl_lanes[0], "a transfer without lane 0");
        if (fmt_flit && WIDE != 0) begin
          expect_true(fdi_pl_lanes == S'(8'h0F) || fdi_pl_lanes == S'(8'hFF), $sformatf(
                      "lanes %h in a 256-byte format", fdi_pl_lanes));
        end
        for (int lane = 0; lane < S; lane++) begin
          if (fdi_pl_lanes[lane]) begin
            expect_true(rx_expect.size() != 0, "delivery from an empty FIFO");
            if (rx_expect.size() != 0) begin
              automatic logic [511:0] block = rx_expect.pop_front();
              automatic logic [  1:0] pid = rx_expect_pid.pop_front();
              expect_true(fdi_pl_data[lane*512+:512] == block, $sformatf(
                          "delivered lane %0d: block %h, expected %h",
                          lane,
                          fdi_pl_data[lane*512+480+:32],
                          block[511-:32]
                          ));
              if (fmt_lane) begin
                expect_true(fdi_pl_protid[2*lane+:2] == pid, $sformatf(
                            "delivered lane %0d: identifier %0d, expected %0d",
                            lane,
                            fdi_pl_protid[2*lane+:2],
                            pid
                            ));
              end
              delivered++;
            end
          end
        end
      end
      if (rxq_wr) begin
        for (int lane = 0; lane < GROUP; lane++) begin
          if (rxq_lanes[lane]) begin
            rx_expect.push_back(rxq_data[lane*512+:512]);
            rx_expect_pid.push_back(rxq_protid[2*lane+:2]);
            written++;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Flushes, taken while the stack is out of Active
  // ==========================================================================
  // The LSM takes some cycles to return to Active after a flush
  int flushes;
  int flush_start;
  int down_left;
  initial flush_start = flush_rate;

  always @(posedge lclk) begin
    if (!rst_n || !run) begin
      lsm_flush <= 1'b0;
      lsm_tx_en <= 1'b0;
    end else if (lsm_flush) begin
      lsm_flush <= ($urandom_range(1) == 0);
      lsm_tx_en <= 1'b0;
      down_left <= $urandom_range(1, 8);
    end else if (src_on && $urandom_range(999) < flush_rate) begin
      flushes++;
      lsm_flush <= 1'b1;
      lsm_tx_en <= 1'b0;
    end else if (down_left != 0) begin
      down_left <= down_left - 1;
    end else begin
      lsm_tx_en <= 1'b1;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    rst_n     = 1'b0;
    run       = 1'b0;
    src_on    = 1'b0;
    lsm_clear = 1'b0;
    cfg_fmt   = 3'(format);
    stall_at  = 100 + $urandom_range(3);
    repeat (3) @(posedge lclk);
    rst_n <= 1'b1;
    @(posedge lclk);
    lsm_clear <= 1'b1;
    @(posedge lclk);
    lsm_clear <= 1'b0;
    run       <= 1'b1;
    src_on    <= 1'b1;
    repeat (cycles) @(posedge lclk);

    // Drain with the sink and the arbiter always ready
    src_on <= 1'b0;
    stall_lclk = 0;
    flush_rate = 0;
    pop_rate   = 100;
    ready_rate = 100;
    write_rate = 0;
    repeat (200) @(posedge lclk);

    expect_true(tx_expect.size() == 0, $sformatf("%0d blocks never taken", tx_expect.size()));
    expect_true(rx_expect.size() == 0, $sformatf("%0d blocks never delivered", rx_expect.size()));
    expect_true(tx_err_hdr.size() == 0, $sformatf("%0d drops never reported", tx_err_hdr.size()));
    expect_true(taken > cycles / 4, $sformatf("only %0d blocks taken", taken));
    expect_true(delivered > cycles / 4, $sformatf("only %0d blocks delivered", delivered));
    expect_true(bad_rate == 0 || fmt_raw || dropped > 0, "no flit was dropped");
    expect_true(flush_start == 0 || flushes > 0, "no flush was taken");
    if (expect_loss != 0) begin
      expect_true(refused > 0, "a stall past the bound lost no flit");
    end else begin
      expect_true(refused == 0, $sformatf("%0d groups refused for lack of room", refused));
    end
    $display("  offered %0d transfers, %0d flits or lanes dropped, %0d blocks taken", offered,
             dropped, taken);
    $display("  %0d blocks written, %0d delivered, %0d flushes, %0d groups refused", written,
             delivered, flushes, refused);
    if (errors == 0) begin
      $display("BKD_TEST PASS %s", test_name);
    end else begin
      $display("BKD_TEST FAIL %s %0d errors in %0d checks", test_name, errors, checks);
    end
    $finish;
  end

endmodule
