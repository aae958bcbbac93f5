// ============================================================================
// bkd_gl_reset_tb.sv : netlist reset from an unknown state
// ============================================================================

module bkd_gl_reset_tb #(
    parameter integer RDI_BYTES   = 256,
    parameter integer STACKS      = 2,
    parameter integer RESET_EDGES = 2,
    parameter integer CHECK_EDGES = 32
);

  `include "bkd_defs.vh"

  localparam integer S = RDI_BYTES / 64;
  localparam integer W = RDI_BYTES * 8;
  localparam integer WIDE = 4096;

  // ==========================================================================
  // Clock and ports
  // ==========================================================================
  logic clk = 1'b0;
  logic lrst_n = 1'b1;

  // Long half period, so that the power-up and reset steps fall between edges
  always #4 clk = ~clk;

  logic [    STACKS-1:0] fdi_lp_valid = '0;
  logic [  STACKS*S-1:0] fdi_lp_lanes = 'x;
  logic [  STACKS*W-1:0] fdi_lp_data = 'x;
  logic [STACKS*2*S-1:0] fdi_lp_protid = 'x;
  logic [    STACKS-1:0] fdi_lp_ready = '0;
  logic [  STACKS*4-1:0] fdi_lp_state_req = '0;
  logic [    STACKS-1:0] fdi_lp_linkerror = '0;
  logic                  rdi_pl_trdy = 1'b0;
  logic                  rdi_pl_valid = 1'b0;
  logic [         W-1:0] rdi_pl_data = 'x;
  logic [           3:0] rdi_pl_state_sts = BKD_ST_RESET;
  logic                  rdi_pl_stallreq = 1'b0;
  logic                  rdi_pl_sb_ready = 1'b0;
  logic                  rdi_pl_sb_valid = 1'b0;
  logic [          31:0] rdi_pl_sb_data = 'x;
  logic                  apb_psel = 1'b0;
  logic                  apb_penable = 1'b0;
  logic                  apb_pwrite = 1'bx;
  logic [          11:0] apb_paddr = 'x;
  logic [          31:0] apb_pwdata = 'x;
  logic [           3:0] apb_pstrb = 'x;
  logic [           2:0] apb_pprot = 'x;

  wire  [    STACKS-1:0] fdi_pl_ready;
  wire  [    STACKS-1:0] fdi_pl_valid;
  wire  [  STACKS*S-1:0] fdi_pl_lanes;
  wire  [  STACKS*W-1:0] fdi_pl_data;
  wire  [STACKS*2*S-1:0] fdi_pl_protid;
  wire  [  STACKS*4-1:0] fdi_pl_state_sts;
  wire  [    STACKS-1:0] fdi_pl_inband_pres;
  wire  [    STACKS-1:0] fdi_pl_error;
  wire  [           2:0] fdi_pl_format;
  wire                   rdi_lp_valid;
  wire  [         W-1:0] rdi_lp_data;
  wire  [           3:0] rdi_lp_state_req;
  wire                   rdi_lp_linkerror;
  wire                   rdi_lp_stallack;
  wire                   rdi_lp_sb_valid;
  wire  [          31:0] rdi_lp_sb_data;
  wire  [          31:0] apb_prdata;
  wire                   apb_pready;
  wire                   apb_pslverr;
  wire                   irq;

  // The netlist carries the dual build's parameters
  bkd_adapter u_dut (
      .lclk              (clk),
      .lrst_n            (lrst_n),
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
      .fdi_lp_state_req  (fdi_lp_state_req),
      .fdi_pl_state_sts  (fdi_pl_state_sts),
      .fdi_pl_inband_pres(fdi_pl_inband_pres),
      .fdi_pl_error      (fdi_pl_error),
      .fdi_lp_linkerror  (fdi_lp_linkerror),
      .fdi_pl_format     (fdi_pl_format),
      .rdi_lp_valid      (rdi_lp_valid),
      .rdi_lp_data       (rdi_lp_data),
      .rdi_pl_trdy       (rdi_pl_trdy),
      .rdi_pl_valid      (rdi_pl_valid),
      .rdi_pl_data       (rdi_pl_data),
      .rdi_lp_state_req  (rdi_lp_state_req),
      .rdi_pl_state_sts  (rdi_pl_state_sts),
      .rdi_lp_linkerror  (rdi_lp_linkerror),
      .rdi_pl_stallreq   (rdi_pl_stallreq),
      .rdi_lp_stallack   (rdi_lp_stallack),
      .rdi_lp_sb_valid   (rdi_lp_sb_valid),
      .rdi_lp_sb_data    (rdi_lp_sb_data),
      .rdi_pl_sb_ready   (rdi_pl_sb_ready),
      .rdi_pl_sb_valid   (rdi_pl_sb_valid),
      .rdi_pl_sb_data    (rdi_pl_sb_data),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_paddr         (apb_paddr),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_pprot         (apb_pprot),
      .apb_prdata        (apb_prdata),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .irq               (irq)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================
  int    failures = 0;
  int    unknown_control = 0;
  int    unknown_data = 0;
  int    samples = 0;
  string test_name = "gl_reset_dual";

  function automatic void fail(string what);
    failures++;
    if (failures <= 20) $display("BKD_GL %0t: %s", $time, what);
  endfunction

  function automatic int unknown_bits(logic [WIDE-1:0] value);
    return $countbits(value, 1'bx, 1'bz);
  endfunction

  // Every bit known, whatever the valid signals say
  function automatic int control_unknown();
    return unknown_bits(fdi_pl_ready) + unknown_bits(fdi_pl_valid) +
        unknown_bits(fdi_pl_state_sts) + unknown_bits(fdi_pl_inband_pres) +
        unknown_bits(fdi_pl_error) + unknown_bits(fdi_pl_format) + unknown_bits(rdi_lp_valid) +
        unknown_bits(rdi_lp_state_req) + unknown_bits(rdi_lp_linkerror) +
        unknown_bits(rdi_lp_stallack) + unknown_bits(rdi_lp_sb_valid) + unknown_bits(apb_prdata) +
        unknown_bits(apb_pready) + unknown_bits(apb_pslverr) + unknown_bits(irq);
  endfunction

  function automatic void expect_known(string name, logic [WIDE-1:0] value);
    if (unknown_bits(value) != 0)
      fail($sformatf("%s has %0d unknown bits: %0h", name, unknown_bits(value), value[63:0]));
  endfunction

  function automatic void expect_value(string name, logic [WIDE-1:0] value, logic [WIDE-1:0] want);
    if (value !== want) fail($sformatf("%s is %0h in reset, expected %0h", name, value, want));
  endfunction

  // Data buses are not defined while their valid is 0
  function automatic void check_data(string name, logic valid, logic [WIDE-1:0] value);
    int count;
    count = unknown_bits(value);
    if (valid === 1'b1 && count != 0)
      fail($sformatf("%s has %0d unknown bits while its valid is 1", name, count));
    else if (valid !== 1'b1) unknown_data += count;
  endfunction

  function automatic void check_outputs();
    samples++;
    expect_known("fdi_pl_ready", fdi_pl_ready);
    expect_known("fdi_pl_valid", fdi_pl_valid);
    expect_known("fdi_pl_state_sts", fdi_pl_state_sts);
    expect_known("fdi_pl_inband_pres", fdi_pl_inband_pres);
    expect_known("fdi_pl_error", fdi_pl_error);
    expect_known("fdi_pl_format", fdi_pl_format);
    expect_known("rdi_lp_valid", rdi_lp_valid);
    expect_known("rdi_lp_state_req", rdi_lp_state_req);
    expect_known("rdi_lp_linkerror", rdi_lp_linkerror);
    expect_known("rdi_lp_stallack", rdi_lp_stallack);
    expect_known("rdi_lp_sb_valid", rdi_lp_sb_valid);
    expect_known("apb_prdata", apb_prdata);
    expect_known("apb_pready", apb_pready);
    expect_known("apb_pslverr", apb_pslverr);
    expect_known("irq", irq);
    for (int s = 0; s < STACKS; s++) begin
      check_data($sformatf("fdi_pl_data[%0d]", s), fdi_pl_valid[s], fdi_pl_data[s*W+:W]);
      check_data($sformatf("fdi_pl_lanes[%0d]", s), fdi_pl_valid[s], fdi_pl_lanes[s*S+:S]);
      check_data($sformatf("fdi_pl_protid[%0d]", s), fdi_pl_valid[s], fdi_pl_protid[s*2*S+:2*S]);
    end
    check_data("rdi_lp_data", rdi_lp_valid, rdi_lp_data);
    check_data("rdi_lp_sb_data", rdi_lp_sb_valid, rdi_lp_sb_data);
  endfunction

  // Values of the reset table of the specification
  function automatic void check_reset_values();
    expect_value("fdi_pl_ready", fdi_pl_ready, 0);
    expect_value("fdi_pl_valid", fdi_pl_valid, 0);
    expect_value("fdi_pl_state_sts", fdi_pl_state_sts, 0);
    expect_value("fdi_pl_inband_pres", fdi_pl_inband_pres, 0);
    expect_value("fdi_pl_error", fdi_pl_error, 0);
    expect_value("fdi_pl_format", fdi_pl_format, 0);
    expect_value("rdi_lp_valid", rdi_lp_valid, 0);
    expect_value("rdi_lp_state_req", rdi_lp_state_req, BKD_REQ_NOP);
    expect_value("rdi_lp_linkerror", rdi_lp_linkerror, 0);
    expect_value("rdi_lp_stallack", rdi_lp_stallack, 0);
    expect_value("rdi_lp_sb_valid", rdi_lp_sb_valid, 0);
    expect_value("apb_pready", apb_pready, 0);
    expect_value("apb_pslverr", apb_pslverr, 0);
    expect_value("apb_prdata", apb_prdata, 0);
    expect_value("irq", irq, 0);
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    void'($value$plusargs("NAME=%s", test_name));
    $display("BKD_GL %s: reset held for %0d lclk edges, outputs checked on %0d edges after release",
             test_name, RESET_EDGES, CHECK_EDGES);

    // Power-up, before the first edge. Unknown control outputs here show
    // that the netlist starts from X, without which the test proves nothing.
    #1;
    unknown_control = control_unknown();
    $display("BKD_GL power-up: %0d unknown control output bits before reset", unknown_control);
    if (unknown_control == 0)
      fail("no unknown control output at power-up: the netlist did not start from X");

    // Reset, asserted between edges, with the reset values checked before
    // the first edge and at every edge of the reset
    #1 lrst_n = 1'b0;
    #1 check_reset_values();
    repeat (RESET_EDGES) begin
      @(negedge clk);
      check_reset_values();
    end
    lrst_n = 1'b1;

    // Outputs sampled between edges, so each sample is what the next edge sees
    repeat (CHECK_EDGES) begin
      check_outputs();
      @(negedge clk);
    end

    $display(
        "BKD_GL checked: 15 control outputs (%0d bits) known at %0d edges from the first edge after lrst_n rises",
        8 * STACKS + 46, samples);
    $display("BKD_GL checked: the reset values of 15 outputs at %0d points in reset",
             RESET_EDGES + 1);
    $display(
        "BKD_GL checked: data buses known whenever their valid is 1; %0d unknown data bits seen while valid was 0",
        unknown_data);
    if (failures != 0) begin
      $display("BKD_TEST FAIL %s: %0d failed checks", test_name, failures);
      $fatal(1, "reset from X failed");
    end
    $display("BKD_TEST PASS %s", test_name);
    $finish;
  end

endmodule
