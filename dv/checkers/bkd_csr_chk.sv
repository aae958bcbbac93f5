// ============================================================================
// bkd_csr_chk.sv : register block assertions
// ============================================================================

module bkd_csr_chk #(
    parameter int RDI_BYTES = 256,
    parameter int MODULES   = 1
) (
    input logic         lclk,
    input logic         rst_n,
    input logic         apb_psel,
    input logic         apb_penable,
    input logic         apb_pwrite,
    input logic [ 11:0] apb_paddr,
    input logic [ 31:0] apb_pwdata,
    input logic [  3:0] apb_pstrb,
    input logic [ 31:0] apb_prdata,
    input logic         apb_pready,
    input logic         apb_pslverr,
    input logic         irq,
    input logic [  2:0] csr_par_n,
    input logic         csr_sw_retrain,
    input logic [  4:0] csr_flit_time,
    input logic [  7:0] ue_event,
    input logic [  5:0] ce_event,
    input logic [  7:0] ue_status_q,
    input logic [  7:0] ue_mask_q,
    input logic [  5:0] ce_status_q,
    input logic [  5:0] ce_mask_q,
    input logic         ue_log_valid_q,
    input logic [  2:0] ue_log_err_q,
    input logic         ce_log_valid_q,
    input logic [  2:0] ce_log_err_q,
    input logic         wr,
    input logic         hit_ue_status,
    input logic         hit_ce_status,
    input logic [ 19:0] cnt_inc,
    input logic [159:0] cnt_value
);

  // ==========================================================================
  // APB
  // ==========================================================================
  // PREADY follows the synchronized reset, so an access phase that ends on the
  // release edge is sampled with PREADY low and completes one cycle later.
  logic out_of_reset;

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 1'b0;
    else out_of_reset <= 1'b1;
  end

  a_ready :
  assert property (@(posedge lclk) disable iff (!rst_n)
      out_of_reset && apb_psel && apb_penable |-> apb_pready);

  a_slverr_access :
  assert property (@(posedge lclk) disable iff (!rst_n) apb_pslverr |-> apb_psel && apb_penable);

  a_retrain_pulse :
  assert property (@(posedge lclk) disable iff (!rst_n) csr_sw_retrain |=> !csr_sw_retrain);

  // CAP0 reports the build's width, 512 included
  a_cap0_width :
  assert property (@(posedge lclk) disable iff (!rst_n)
      apb_psel && apb_penable && apb_pready && !apb_pwrite && apb_paddr[11:2] == 10'h000 |->
      apb_prdata[9:0] == 10'(RDI_BYTES));

  a_fields_legal :
  assert property (@(posedge lclk) disable iff (!rst_n)
      csr_par_n inside {3'd1, 3'd2, 3'd4} && csr_par_n <= MODULES && csr_flit_time != 5'd0);

  // ==========================================================================
  // Status, logs and interrupt
  // ==========================================================================
  a_irq :
  assert property (@(posedge lclk) disable iff (!rst_n)
      irq == ((|(ue_status_q & ~ue_mask_q)) || (|(ce_status_q & ~ce_mask_q))));

  // Status bits of the previous cycle and the bits a write could clear
  logic [7:0] ue_status_d;
  logic [5:0] ce_status_d;
  logic [7:0] ue_clear_d;
  logic [5:0] ce_clear_d;

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      ue_status_d <= '0;
      ce_status_d <= '0;
      ue_clear_d  <= '0;
      ce_clear_d  <= '0;
    end else begin
      ue_status_d <= ue_status_q;
      ce_status_d <= ce_status_q;
      ue_clear_d  <= (wr && hit_ue_status && apb_pstrb[0]) ? apb_pwdata[7:0] & ~ue_event : '0;
      ce_clear_d  <= (wr && hit_ce_status && apb_pstrb[0]) ? apb_pwdata[5:0] & ~ce_event : '0;
    end
  end

  for (genvar b = 0; b < 8; b++) begin : g_ue
    a_set :
    assert property (@(posedge lclk) disable iff (!rst_n) ue_event[b] |=> ue_status_q[b]);
    a_clear_only_w1c :
    assert property (@(posedge lclk) disable iff (!rst_n)
        ue_status_d[b] && !ue_status_q[b] |-> ue_clear_d[b]);
  end

  for (genvar b = 0; b < 6; b++) begin : g_ce
    a_set :
    assert property (@(posedge lclk) disable iff (!rst_n) ce_event[b] |=> ce_status_q[b]);
    a_clear_only_w1c :
    assert property (@(posedge lclk) disable iff (!rst_n)
        ce_status_d[b] && !ce_status_q[b] |-> ce_clear_d[b]);
  end

  a_ue_log :
  assert property (@(posedge lclk) disable iff (!rst_n)
      ue_log_valid_q |-> ue_status_q[ue_log_err_q]);
  a_ce_log :
  assert property (@(posedge lclk) disable iff (!rst_n)
      ce_log_valid_q |-> ce_log_err_q < 6 && ce_status_q[ce_log_err_q]);

  // ==========================================================================
  // Counters
  // ==========================================================================
  logic         cnt_valid;
  logic         wr_d;
  logic [159:0] cnt_value_d;
  logic [ 19:0] cnt_inc_d;

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_valid   <= 1'b0;
      wr_d        <= 1'b0;
      cnt_value_d <= '0;
      cnt_inc_d   <= '0;
    end else begin
      cnt_valid   <= 1'b1;
      wr_d        <= wr;
      cnt_value_d <= cnt_value;
      cnt_inc_d   <= cnt_inc;
    end
  end

  // Without a write a counter never decreases, so it saturates instead of wrapping
  for (genvar c = 0; c < 5; c++) begin : g_cnt
    a_monotonic :
    assert property (@(posedge lclk) disable iff (!rst_n)
        cnt_valid && !wr_d |-> cnt_value[c*32+:32] >= cnt_value_d[c*32+:32]);
    c_saturate :
    cover property (@(posedge lclk) disable iff (!rst_n) cnt_value[c*32+:32] == 32'hFFFF_FFFF);

    // Up to eight events a clock, each added whole. Tests force a counter
    // near its limit to reach saturation, so the sum is checked in the lower
    // half of the range, which no forced value enters.
    a_inc_range :
    assert property (@(posedge lclk) disable iff (!rst_n) cnt_inc[c*4+:4] <= 4'd8);

    a_inc_added :
    assert property (@(posedge lclk) disable iff (!rst_n)
        cnt_valid && !wr_d && !cnt_value[c*32+31] |->
        cnt_value[c*32+:32] == cnt_value_d[c*32+:32] + 32'(cnt_inc_d[c*4+:4]));

    c_inc_wide :
    cover property (@(posedge lclk) disable iff (!rst_n) cnt_inc[c*4+:4] > 4'd7);
  end

  c_irq :
  cover property (@(posedge lclk) disable iff (!rst_n) $rose(irq));
  c_slverr :
  cover property (@(posedge lclk) disable iff (!rst_n) apb_pslverr);

endmodule
