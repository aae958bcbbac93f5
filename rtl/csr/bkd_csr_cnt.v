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

  parameter integer INC_W = 3;
  parameter integer CNT_W = 32;

  input wire lclk;
  input wire rst_n;
  input wire [INC_W-1:0] inc;
  input wire clear;
  output wire [CNT_W-1:0] count;

  reg  [CNT_W-1:0] cnt_q;
  wire [  CNT_W:0] sum;

  assign sum = {1'b0, cnt_q} + {{(CNT_W + 1 - INC_W) {1'b0}}, inc};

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
