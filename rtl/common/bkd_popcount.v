// ============================================================================
// bkd_popcount.v : count of set bits, up to four
// ============================================================================

module bkd_popcount (
    bits,
    count
);

  parameter integer WIDTH = 4;

  input wire [WIDTH-1:0] bits;
  output reg [2:0] count;

  integer index;

  always @(*) begin
    count = 3'd0;
    for (index = 0; index < WIDTH; index = index + 1) begin
      count = count + {2'b00, bits[index]};
    end
  end

endmodule
