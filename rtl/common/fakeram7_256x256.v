// ============================================================================
// fakeram7_256x256.v : simulation model of the ASAP7 256x256 RAM macro
// ============================================================================

// Synthesis must take this macro from its Liberty file and not read this
// model. Read data is defined only in the cycle after a read, as in the
// macro, and a write leaves it unchanged.
module fakeram7_256x256 (
    rd_out,
    addr_in,
    we_in,
    wd_in,
    clk,
    ce_in
);

  localparam integer WORDS = 256;
  localparam integer BITS = 256;
  localparam integer ADDR_BITS = 8;

  output reg [BITS-1:0] rd_out;
  input wire [ADDR_BITS-1:0] addr_in;
  input wire we_in;
  input wire [BITS-1:0] wd_in;
  input wire clk;
  input wire ce_in;

  reg [BITS-1:0] mem[0:WORDS-1];

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
