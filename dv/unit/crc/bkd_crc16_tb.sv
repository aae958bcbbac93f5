// ============================================================================
// bkd_crc16_tb.sv : CRC-16 block engine unit testbench
// ============================================================================

module bkd_crc16_tb;

  localparam int MSG_BITS = 1024;
  localparam int HALF_BITS = 512;

  // ==========================================================================
  // Engines under test
  // ==========================================================================
  logic [MSG_BITS-1:0] message;
  logic [        15:0] crc_low;
  logic [        15:0] crc_high;
  logic [        15:0] crc_dut;

  bkd_crc16_blk #(
      .HALF(0)
  ) u_crc_low (
      .block(message[HALF_BITS-1:0]),
      .crc  (crc_low)
  );

  bkd_crc16_blk #(
      .HALF(1)
  ) u_crc_high (
      .block(message[MSG_BITS-1:HALF_BITS]),
      .crc  (crc_high)
  );

  assign crc_dut = crc_low ^ crc_high;

  // ==========================================================================
  // Property harness
  // ==========================================================================
  logic                clk;
  logic                prop_run;
  logic [         9:0] position0;
  logic [         9:0] position1;
  logic [         9:0] position2;
  logic                enable1;
  logic                enable2;
  logic [MSG_BITS-1:0] prop_pattern;
  logic [        15:0] prop_crc;
  int                  prop_checked;
  int                  prop_failed;

  bkd_crc_prop u_prop (
      .clk        (clk),
      .position0  (position0),
      .position1  (position1),
      .position2  (position2),
      .enable1    (enable1),
      .enable2    (enable2),
      .pattern    (prop_pattern),
      .pattern_crc(prop_crc)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Same property as the proof, with a count of failures for the verdict
  ap_detect_sim :
  assert property (@(posedge clk) disable iff (!prop_run)
      (prop_pattern == '0) || (prop_crc != 16'h0000))
  else prop_failed++;

  always @(posedge clk) if (prop_run && prop_pattern != '0) prop_checked++;

  // ==========================================================================
  // Reference LFSR
  // ==========================================================================
  function automatic logic [15:0] crc_ref(input logic [MSG_BITS-1:0] bits);
    logic [15:0] c;
    logic        feedback;
    c = 16'h0000;
    for (int k = 0; k < MSG_BITS; k++) begin
      feedback = c[15] ^ bits[k];
      c        = c << 1;
      if (feedback) c = c ^ 16'h8005;
    end
    return c;
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================
  string test_name;
  string test;
  int    errors;
  int    compares;

  function automatic logic [MSG_BITS-1:0] random_message(input int bytes);
    logic [MSG_BITS-1:0] bits;
    bits = '0;
    for (int b = 0; b < bytes; b++) bits[b*8+:8] = 8'($urandom);
    return bits;
  endfunction

  task automatic fail(input string reason);
    errors++;
    if (errors <= 10) $display("CRC mismatch: %s", reason);
  endtask

  task automatic compare(input logic [MSG_BITS-1:0] bits, input string what);
    logic [15:0] expected;
    message = bits;
    #1;
    expected = crc_ref(bits);
    compares++;
    if (crc_dut !== expected)
      fail($sformatf("%s: expected %04h, engine %04h", what, expected, crc_dut));
  endtask

  task automatic detect(input logic [MSG_BITS-1:0] bits, input string what);
    message = bits;
    #1;
    compares++;
    if (crc_dut === 16'h0000 || $isunknown(crc_dut))
      fail($sformatf("%s: error pattern not detected (crc %04h)", what, crc_dut));
  endtask

  // ==========================================================================
  // Reference check values
  // ==========================================================================
  // The model is checked first against the specification's table, so a wrong
  // model cannot agree with a wrong engine.
  task automatic check_model();
    logic [MSG_BITS-1:0] bits;
    logic [        15:0] value;

    bits  = '0;
    value = crc_ref(bits);
    if (value !== 16'h0000) fail($sformatf("model, all zero: %04h", value));

    bits[7:0] = 8'h01;
    value     = crc_ref(bits);
    if (value !== 16'h8039) fail($sformatf("model, byte 0 = 01h: %04h", value));

    bits           = '0;
    bits[127*8+:8] = 8'h01;
    value          = crc_ref(bits);
    if (value !== 16'h8303) fail($sformatf("model, byte 127 = 01h: %04h", value));

    for (int b = 0; b < 128; b++) bits[b*8+:8] = 8'(b);
    value = crc_ref(bits);
    if (value !== 16'h249F) fail($sformatf("model, byte i = i: %04h", value));

    bits  = '1;
    value = crc_ref(bits);
    if (value !== 16'h002E) fail($sformatf("model, all FFh: %04h", value));
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_values();
    logic [MSG_BITS-1:0] bits;
    int                  lengths[4] = '{66, 114, 126, 128};

    check_model();

    // Table messages
    compare('0, "all zero");
    compare('1, "all FFh");
    for (int b = 0; b < 128; b++) bits[b*8+:8] = 8'(b);
    compare(bits, "byte i = i");

    // Every single bit
    for (int k = 0; k < MSG_BITS; k++) begin
      bits    = '0;
      bits[k] = 1'b1;
      compare(bits, $sformatf("single bit %0d", k));
    end

    // Random full messages
    for (int n = 0; n < 3000; n++) compare(random_message(128), $sformatf("random %0d", n));

    // Flit message lengths, zero extended
    foreach (lengths[i]) begin
      for (int n = 0; n < 500; n++)
      compare(random_message(lengths[i]), $sformatf("length %0d, random %0d", lengths[i], n));
      compare(~('1 << (lengths[i] * 8)), $sformatf("length %0d, all FFh", lengths[i]));
    end
  endtask

  task automatic test_detect();
    logic [MSG_BITS-1:0] bits;
    int                  positions[3];

    // Every one and two bit pattern, i = j giving the single bits
    for (int i = 0; i < MSG_BITS; i++) begin
      for (int j = i; j < MSG_BITS; j++) begin
        bits    = '0;
        bits[i] = 1'b1;
        bits[j] = 1'b1;
        detect(bits, $sformatf("bits %0d %0d", i, j));
      end
    end

    // Random three bit patterns, on random messages through linearity
    for (int n = 0; n < 20000; n++) begin
      logic [MSG_BITS-1:0] base;
      logic [        15:0] base_crc;
      positions[0] = $urandom_range(MSG_BITS - 1);
      do positions[1] = $urandom_range(MSG_BITS - 1); while (positions[1] == positions[0]);
      do
      positions[2] = $urandom_range(MSG_BITS - 1);
      while (positions[2] == positions[0] || positions[2] == positions[1]);
      base    = random_message(128);
      message = base;
      #1;
      base_crc = crc_dut;
      bits     = base;
      foreach (positions[p]) bits[positions[p]] = ~bits[positions[p]];
      message = bits;
      #1;
      compares++;
      if (crc_dut === base_crc)
        fail($sformatf(
             "bits %0d %0d %0d: corrupted message keeps crc %04h",
             positions[0],
             positions[1],
             positions[2],
             crc_dut
             ));
    end
  endtask

  task automatic test_property();
    int cycles = 50000;
    prop_checked = 0;
    prop_failed  = 0;
    @(negedge clk);
    prop_run = 1'b1;
    for (int n = 0; n < cycles; n++) begin
      position0 = 10'($urandom);
      position1 = 10'($urandom);
      position2 = 10'($urandom);
      enable1   = 1'($urandom);
      enable2   = 1'($urandom);
      @(negedge clk);
    end
    prop_run = 1'b0;
    @(negedge clk);
    compares = prop_checked;
    if (prop_failed != 0) fail($sformatf("%0d property failures", prop_failed));
    if (prop_checked < cycles / 2) fail($sformatf("only %0d patterns checked", prop_checked));
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    errors    = 0;
    compares  = 0;
    prop_run  = 1'b0;
    position0 = '0;
    position1 = '0;
    position2 = '0;
    enable1   = 1'b0;
    enable2   = 1'b0;
    message   = '0;
    if (!$value$plusargs("TEST=%s", test)) test = "crc_values";
    if (!$value$plusargs("NAME=%s", test_name)) test_name = test;

    case (test)
      "crc_values":   test_values();
      "crc_detect":   test_detect();
      "crc_property": test_property();
      default:        fail($sformatf("unknown test %s", test));
    endcase

    if (errors == 0 && compares > 0) begin
      $display("BKD_TEST PASS %s", test_name);
    end else begin
      $error("%0d errors in %0d checks", errors, compares);
      $display("BKD_TEST FAIL %s %0d errors in %0d checks", test_name, errors, compares);
    end
    $finish;
  end

endmodule
