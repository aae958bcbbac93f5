// ============================================================================
// bkd_regs_header_tb.sv : register headers against the specification
// ============================================================================

module bkd_regs_header_tb;

  `include "bkd_defs.vh"
  `include "bkd_regs.vh"

  import "DPI-C" function int bkd_regs_header_count();
  import "DPI-C" function int unsigned bkd_regs_header_value(input int index);

  typedef struct {
    string       name;
    logic [31:0] spec;
    logic [31:0] verilog;
  } entry_t;

  entry_t table_rows [$];
  int     errors = 0;

  function automatic logic [31:0] field(int lsb, int width);
    return ((32'd1 << width) - 1) << lsb;
  endfunction

  function automatic logic [31:0] flag(int position);
    return 32'd1 << position;
  endfunction

  function automatic logic [31:0] retry_reset(int rdi_bytes);
    return BKD_RETRY_CTRL_RESET_BASE | (32'(BKD_RETRY_CTRL_FLIT_TIME_BYTES / rdi_bytes) << 16);
  endfunction

  task automatic add(string name, logic [31:0] spec, logic [31:0] verilog);
    table_rows.push_back('{name, spec, verilog});
  endtask

  // ==========================================================================
  // Values of the interface specification, sections 10.1 and 16
  // ==========================================================================
  initial begin
    // Offsets
    add("CAP0", 32'h000, BKD_REG_CAP0);
    add("CAP1", 32'h004, BKD_REG_CAP1);
    add("CTRL", 32'h010, BKD_REG_CTRL);
    add("RETRY_CTRL", 32'h014, BKD_REG_RETRY_CTRL);
    add("STATUS", 32'h020, BKD_REG_STATUS);
    add("UE_STATUS", 32'h030, BKD_REG_UE_STATUS);
    add("UE_MASK", 32'h034, BKD_REG_UE_MASK);
    add("UE_LOG", 32'h038, BKD_REG_UE_LOG);
    add("CE_STATUS", 32'h040, BKD_REG_CE_STATUS);
    add("CE_MASK", 32'h044, BKD_REG_CE_MASK);
    add("CE_LOG", 32'h048, BKD_REG_CE_LOG);
    add("IRQ_STATUS", 32'h050, BKD_REG_IRQ_STATUS);
    add("CNT_REPLAY", 32'h060, BKD_REG_CNT_REPLAY);
    add("CNT_NAK_TX", 32'h064, BKD_REG_CNT_NAK_TX);
    add("CNT_NAK_RX", 32'h068, BKD_REG_CNT_NAK_RX);
    add("CNT_CRC", 32'h06C, BKD_REG_CNT_CRC);
    add("CNT_PARITY", 32'h070, BKD_REG_CNT_PARITY);
    add("CNT_PAR_MOD0", 32'h080, BKD_REG_CNT_PAR_MOD0);
    add("CNT_PAR_MOD1", 32'h084, BKD_REG_CNT_PAR_MOD1);
    add("CNT_PAR_MOD2", 32'h088, BKD_REG_CNT_PAR_MOD2);
    add("CNT_PAR_MOD3", 32'h08C, BKD_REG_CNT_PAR_MOD3);
    add("CNT_PAR_MOD(3)", 32'h08C, BKD_REG_CNT_MOD_BASE + 12'd12);

    // Reset values
    add("CTRL reset", 32'h0100_033F, BKD_CTRL_RESET);
    add("RETRY_CTRL reset at 64 bytes", 32'h0008_0204, retry_reset(64));
    add("RETRY_CTRL reset at 128 bytes", 32'h0004_0204, retry_reset(128));
    add("RETRY_CTRL reset at 256 bytes", 32'h0002_0204, retry_reset(256));
    add("RETRY_CTRL reset at 512 bytes", 32'h0001_0204, retry_reset(512));
    add("UE_STATUS reset", 32'h0, BKD_UE_STATUS_RESET);
    add("UE_MASK reset", 32'h0, BKD_UE_MASK_RESET);
    add("UE_LOG reset", 32'h0, BKD_UE_LOG_RESET);
    add("CE_STATUS reset", 32'h0, BKD_CE_STATUS_RESET);
    add("CE_MASK reset", 32'h0000_003F, BKD_CE_MASK_RESET);
    add("CE_LOG reset", 32'h0, BKD_CE_LOG_RESET);
    add("counter reset", 32'h0, BKD_CNT_RESET);
    add("counter saturation", 32'hFFFF_FFFF, BKD_CNT_MAX);

    // CAP0 and CAP1
    add("CAP0.RDI_BYTES", 32'h0000_03FF, field(BKD_CAP0_RDI_BYTES_LSB, BKD_CAP0_RDI_BYTES_W));
    add("CAP0.MODULES", 32'h0007_0000, field(BKD_CAP0_MODULES_LSB, BKD_CAP0_MODULES_W));
    add("CAP0.STACKS", 32'h0300_0000, field(BKD_CAP0_STACKS_LSB, BKD_CAP0_STACKS_W));
    add("CAP1.RETRY_DEPTH", 32'h0000_00FF, field(BKD_CAP1_RETRY_DEPTH_LSB, BKD_CAP1_RETRY_DEPTH_W));
    add("CAP1.FMT_SUP", 32'h003F_0000, field(BKD_CAP1_FMT_SUP_LSB, BKD_CAP1_FMT_SUP_W));
    add("CAP1.MUX_SUP", 32'h0100_0000, flag(BKD_CAP1_MUX_SUP_BIT));
    add("CAP1.FMT_SUP value", 32'h3F, 32'(BKD_CAP1_FMT_SUP_VALUE));

    // CTRL
    add("CTRL.FMT_EN", 32'h0000_003F, field(BKD_CTRL_FMT_EN_LSB, BKD_CTRL_FMT_EN_W));
    add("CTRL.RETRY_EN", 32'h0000_0100, flag(BKD_CTRL_RETRY_EN_BIT));
    add("CTRL.MUX_EN", 32'h0000_0200, flag(BKD_CTRL_MUX_EN_BIT));
    add("CTRL.STACK_HALF", 32'h0000_3000, field(BKD_CTRL_STACK_HALF_LSB, BKD_CTRL_STACK_HALF_W));
    add("CTRL.HOLDBACK", 32'h0001_0000, flag(BKD_CTRL_HOLDBACK_BIT));
    add("CTRL.PAR_EN", 32'h0010_0000, flag(BKD_CTRL_PAR_EN_BIT));
    add("CTRL.PAR_N", 32'h0700_0000, field(BKD_CTRL_PAR_N_LSB, BKD_CTRL_PAR_N_W));
    add("CTRL.SW_RETRAIN", 32'h8000_0000, flag(BKD_CTRL_SW_RETRAIN_BIT));
    add("CTRL writable bits", 32'h0711_333F, BKD_CTRL_RW_MASK);
    add("CTRL.FMT_EN of Format 3", 32'h0000_0004, flag(BKD_CTRL_FMT_EN_LSB + 2));
    add("CTRL.PAR_N position", 32'd24, 32'(BKD_CTRL_PAR_N_LSB));

    // RETRY_CTRL
    add("RETRY_CTRL.REPLAY_LIMIT", 32'h0000_000F, field(
        BKD_RETRY_CTRL_REPLAY_LIMIT_LSB, BKD_RETRY_CTRL_REPLAY_LIMIT_W));
    add("RETRY_CTRL.RETRAIN_LIMIT", 32'h0000_0F00, field(
        BKD_RETRY_CTRL_RETRAIN_LIMIT_LSB, BKD_RETRY_CTRL_RETRAIN_LIMIT_W));
    add("RETRY_CTRL.FLIT_TIME", 32'h001F_0000, field(
        BKD_RETRY_CTRL_FLIT_TIME_LSB, BKD_RETRY_CTRL_FLIT_TIME_W));
    add("RETRY_CTRL writable bits", 32'h001F_0F0F, BKD_RETRY_CTRL_RW_MASK);
    add("RETRY_CTRL.REPLAY_LIMIT reset", 32'd4, 32'(BKD_RETRY_CTRL_REPLAY_LIMIT_RESET));
    add("RETRY_CTRL.RETRAIN_LIMIT reset", 32'd2, 32'(BKD_RETRY_CTRL_RETRAIN_LIMIT_RESET));

    // STATUS
    add("STATUS.RDI_STS", 32'h0000_000F, field(BKD_STATUS_RDI_STS_LSB, BKD_STATUS_RDI_STS_W));
    add("STATUS.LSM0", 32'h0000_00F0, field(BKD_STATUS_LSM0_LSB, BKD_STATUS_LSM_W));
    add("STATUS.LSM1", 32'h0000_0F00, field(BKD_STATUS_LSM1_LSB, BKD_STATUS_LSM_W));
    add("STATUS.PEX_DONE", 32'h0000_1000, flag(BKD_STATUS_PEX_DONE_BIT));
    add("STATUS.FMT", 32'h0007_0000, field(BKD_STATUS_FMT_LSB, BKD_STATUS_FMT_W));
    add("STATUS.RETRY", 32'h0008_0000, flag(BKD_STATUS_RETRY_BIT));
    add("STATUS.STACK_EN", 32'h0030_0000, field(BKD_STATUS_STACK_EN_LSB, BKD_STATUS_STACK_EN_W));
    add("STATUS.THROTTLE", 32'h00C0_0000, field(BKD_STATUS_THROTTLE_LSB, BKD_STATUS_THROTTLE_W));
    add("STATUS.PAR_TX", 32'h0100_0000, flag(BKD_STATUS_PAR_TX_BIT));
    add("STATUS.PAR_RX", 32'h0200_0000, flag(BKD_STATUS_PAR_RX_BIT));

    // Format numbers
    add("no format", 32'h0, 32'(BKD_FMT_NONE));
    add("Format 1", 32'h1, 32'(BKD_FMT_RAW));
    add("Format 2", 32'h2, 32'(BKD_FMT_68B));
    add("Format 3", 32'h3, 32'(BKD_FMT_STD_END));
    add("Format 4", 32'h4, 32'(BKD_FMT_STD_START));
    add("Format 5", 32'h5, 32'(BKD_FMT_LAT_OPT));
    add("Format 6", 32'h6, 32'(BKD_FMT_LAT_FULL));

    // State codes
    add("Reset", 32'h0, 32'(BKD_ST_RESET));
    add("Active", 32'h1, 32'(BKD_ST_ACTIVE));
    add("Active.PMNAK", 32'h3, 32'(BKD_ST_PMNAK));
    add("L1", 32'h4, 32'(BKD_ST_L1));
    add("L2", 32'h8, 32'(BKD_ST_L2));
    add("LinkReset", 32'h9, 32'(BKD_ST_LINKRESET));
    add("LinkError", 32'hA, 32'(BKD_ST_LINKERROR));
    add("Retrain", 32'hB, 32'(BKD_ST_RETRAIN));
    add("Disabled", 32'hC, 32'(BKD_ST_DISABLED));

    // Error bits
    add("UE PEX_TIMEOUT", 32'h01, flag(BKD_UE_PEX_TIMEOUT));
    add("UE LSM_TIMEOUT", 32'h02, flag(BKD_UE_LSM_TIMEOUT));
    add("UE NO_FORMAT", 32'h04, flag(BKD_UE_NO_FORMAT));
    add("UE CRC", 32'h08, flag(BKD_UE_CRC));
    add("UE OVERFLOW", 32'h10, flag(BKD_UE_OVERFLOW));
    add("UE RETRAIN_LIM", 32'h20, flag(BKD_UE_RETRAIN_LIM));
    add("UE TX_HDR", 32'h40, flag(BKD_UE_TX_HDR));
    add("UE REALIGN", 32'h80, flag(BKD_UE_REALIGN));
    add("UE all", 32'hFF, field(0, BKD_UE_W));
    add("UE events with a header", 32'hD8, 32'(BKD_UE_HDR_EVENTS));
    add("CE CRC", 32'h01, flag(BKD_CE_CRC));
    add("CE REPLAY", 32'h02, flag(BKD_CE_REPLAY));
    add("CE OVERFLOW", 32'h04, flag(BKD_CE_OVERFLOW));
    add("CE PARITY", 32'h08, flag(BKD_CE_PARITY));
    add("CE PARITY_NAK", 32'h10, flag(BKD_CE_PARITY_NAK));
    add("CE SB_UNEXP", 32'h20, flag(BKD_CE_SB_UNEXP));
    add("CE all", 32'h3F, field(0, BKD_CE_W));
    add("CE events with a header", 32'h05, 32'(BKD_CE_HDR_EVENTS));

    // Logs and interrupt
    add("LOG.HDR", 32'h0000_FFFF, field(BKD_LOG_HDR_LSB, BKD_LOG_HDR_W));
    add("LOG.ERR", 32'h0007_0000, field(BKD_LOG_ERR_LSB, BKD_LOG_ERR_W));
    add("LOG.VALID", 32'h8000_0000, flag(BKD_LOG_VALID_BIT));
    add("IRQ_STATUS.UE", 32'h1, flag(BKD_IRQ_STATUS_UE_BIT));
    add("IRQ_STATUS.CE", 32'h2, flag(BKD_IRQ_STATUS_CE_BIT));

    // ========================================================================
    // Compare
    // ========================================================================
    if (bkd_regs_header_count() != table_rows.size()) begin
      $display("sw/bkd_regs.h table holds %0d values, the testbench %0d", bkd_regs_header_count(),
               table_rows.size());
      errors++;
    end else begin
      foreach (table_rows[i]) begin
        logic [31:0] software;
        software = bkd_regs_header_value(i);
        if (software != table_rows[i].spec) begin
          $display("sw/bkd_regs.h %s = %08h, the specification gives %08h", table_rows[i].name,
                   software, table_rows[i].spec);
          errors++;
        end
        if (table_rows[i].verilog != table_rows[i].spec) begin
          $display("bkd_regs.vh %s = %08h, the specification gives %08h", table_rows[i].name,
                   table_rows[i].verilog, table_rows[i].spec);
          errors++;
        end
      end
    end
    $display("%0d values compared, %0d differ", table_rows.size(), errors);
    if (errors == 0) begin
      $display("BKD_TEST PASS bkd_regs_header");
    end else begin
      $display("BKD_TEST FAIL bkd_regs_header %0d values differ", errors);
      $error("register headers differ from the specification");
    end
    $finish;
  end

endmodule
