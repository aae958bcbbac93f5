// ============================================================================
// bkd_tb_apb.sv : APB4 master
// ============================================================================

module bkd_tb_apb (
    input  logic        clk,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  int wait_limit = 2000;
  int accesses = 0;

  // PSEL follows two counters rather than being cleared and set again by
  // back-to-back accesses in one time step. Verilator 5.052 keeps the first
  // of two such assignments made in a task that waits on a clock.
  int started = 0;
  int ended = 0;

  assign psel = (started != ended);

  initial begin
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  // The setup phase is driven at once, so a caller that starts right after
  // an edge puts the access on the next edge.
  task automatic access (input bit write, input logic [11:0] address, input logic [31:0] value,
                         output logic [31:0] result, output bit error);
    int waited;
    started <= started + 1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= value;
    pstrb   <= 4'hF;
    pprot   <= 3'b000;
    @(posedge clk);
    penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!pready && waited < wait_limit);
    result = prdata;
    error  = pslverr || !pready;
    if (!pready)
      bkd_tb_pkg::report_error(
          $sformatf(
          "APB %s of %03h not ready in %0d lclk", write ? "write" : "read", address, wait_limit));
    ended   <= ended + 1;
    penable <= 1'b0;
    accesses++;
  endtask

  task automatic write(input logic [11:0] address, input logic [31:0] value);
    logic [31:0] unused;
    bit          error;
    access (1'b1, address, value, unused, error);
    if (error) bkd_tb_pkg::report_error($sformatf("APB write of %03h failed", address));
  endtask

  task automatic read(input logic [11:0] address, output logic [31:0] value);
    bit error;
    access (1'b0, address, '0, value, error);
    if (error) bkd_tb_pkg::report_error($sformatf("APB read of %03h failed", address));
  endtask

endmodule
