// ============================================================================
// bkd_csr_cnt.v : saturating event counter, cleared by write
// ============================================================================

module bkd_csr_cnt (
    lclk,
    rst_n,
    inc,
    clear,
    count
);

  parameter integer INC_W = 4;
  parameter integer CNT_W = 32;

  input wire lclk;
  input wire rst_n;
  input wire [INC_W-1:0] inc;
  input wire clear;
  output wire [CNT_W-1:0] count;

  localparam integer HIGH_W = CNT_W - INC_W;

  reg  [CNT_W-1:0] cnt_q;
  wire [  CNT_W:0] sum;

  // The increment arrives late from the datapath. The upper bits are
  // incremented ahead from the register, and the carry out of the low bits
  // only selects between the two.
  wire [  INC_W:0] sum_low;
  wire [ HIGH_W:0] high_next;

  assign sum_low = {1'b0, cnt_q[INC_W-1:0]} + {1'b0, inc};
  assign high_next = {1'b0, cnt_q[CNT_W-1:INC_W]} + {{HIGH_W{1'b0}}, 1'b1};
  assign sum       = sum_low[INC_W] ? {high_next, sum_low[INC_W-1:0]} :
                                      {1'b0, cnt_q[CNT_W-1:INC_W], sum_low[INC_W-1:0]};

  // A clear in the cycle of an increment keeps that increment
  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_q <= {CNT_W{1'b0}};
    end else if (clear) begin
      cnt_q <= {{(CNT_W - INC_W) {1'b0}}, inc};
    end else if (sum[CNT_W]) begin
      cnt_q <= {CNT_W{1'b1}};
    end else begin
      cnt_q <= sum[CNT_W-1:0];
    end
  end

  assign count = cnt_q;

endmodule
