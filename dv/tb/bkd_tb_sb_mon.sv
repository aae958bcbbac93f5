// ============================================================================
// bkd_tb_sb_mon.sv : checker of the sideband words one side sends
// ============================================================================

package bkd_tb_sb_pkg;

  // LinkMgmt kinds come in pairs, stack 1 right after stack 0
  typedef enum int {
    SB_ADVCAP,
    SB_ADVCAP_STALL,
    SB_REQ_ACTIVE_S0,
    SB_REQ_ACTIVE_S1,
    SB_REQ_L1_S0,
    SB_REQ_L1_S1,
    SB_REQ_L2_S0,
    SB_REQ_L2_S1,
    SB_REQ_LINKRESET_S0,
    SB_REQ_LINKRESET_S1,
    SB_REQ_DISABLED_S0,
    SB_REQ_DISABLED_S1,
    SB_RSP_ACTIVE_S0,
    SB_RSP_ACTIVE_S1,
    SB_RSP_L1_S0,
    SB_RSP_L1_S1,
    SB_RSP_L2_S0,
    SB_RSP_L2_S1,
    SB_RSP_LINKRESET_S0,
    SB_RSP_LINKRESET_S1,
    SB_RSP_DISABLED_S0,
    SB_RSP_DISABLED_S1,
    SB_RSP_PMNAK_S0,
    SB_RSP_PMNAK_S1,
    SB_RSP_STALL_S0,
    SB_RSP_STALL_S1,
    SB_PAR_REQ,
    SB_PAR_ACK,
    SB_PAR_NAK,
    SB_RX_RUN,
    SB_KINDS
  } sb_kind_e;

endpackage

module bkd_tb_sb_mon #(
    parameter int SIDE    = 0,
    parameter int STACKS  = 2,
    parameter int MODULES = 1
) (
    input logic        clk,
    input logic        rst_n,
    input logic        valid,
    input logic [31:0] data,
    input logic        ready
);

  import bkd_tb_sb_pkg::*;

  `include "bkd_defs.vh"

  // ==========================================================================
  // Fault and counts
  // ==========================================================================
  string  fault = "";
  int     taken      [SB_KINDS] = '{default: 0};
  longint cycle = 0;

  // ==========================================================================
  // Rules of the message word
  // ==========================================================================
  function automatic bit parity_n_legal(logic [2:0] n);
    return (n == 3'd1 || n == 3'd2 || n == 3'd4) && int'(n) <= MODULES;
  endfunction

  // Pair offset of a LinkMgmt state, or -1 for a state that no Req names
  function automatic int state_pair(logic [7:0] sub);
    case (sub)
      8'(BKD_ST_ACTIVE):    return 0;
      8'(BKD_ST_L1):        return 2;
      8'(BKD_ST_L2):        return 4;
      8'(BKD_ST_LINKRESET): return 6;
      8'(BKD_ST_DISABLED):  return 8;
      default:              return -1;
    endcase
  endfunction

  function automatic string lm_rule(logic [31:0] word, output sb_kind_e kind);
    logic [ 7:0] sub;
    logic [15:0] value;
    int          stack;
    bit          response;
    int          pair;
    sub      = word[23:16];
    value    = word[15:0];
    stack    = int'(word[24]);
    response = word[25];
    pair     = state_pair(sub);
    kind     = SB_KINDS;
    if (stack >= STACKS) return "LinkMgmt word of stack 1 from a one-stack build";

    // Rsp stall and PMNAK
    if (response && sub == BKD_SB_SUB_LM_STALL) begin
      kind = sb_kind_e'(int'(SB_RSP_STALL_S0) + stack);
      return (value != 16'h0000) ? "LM Rsp stall data not 0" : "";
    end
    if (response && sub == 8'(BKD_ST_PMNAK)) begin
      kind = sb_kind_e'(int'(SB_RSP_PMNAK_S0) + stack);
      return (value != 16'h0000) ? "LM Rsp PMNAK data not 0" : "";
    end

    // Requested states
    if (pair < 0)
      return response ? "LM Rsp sub-code is no state, PMNAK or stall" :
          "LM Req sub-code is no requestable state";
    kind = sb_kind_e'(int'(response ? SB_RSP_ACTIVE_S0 : SB_REQ_ACTIVE_S0) + pair + stack);
    if (sub == 8'(BKD_ST_ACTIVE))
      return (value[15:8] != 8'h00) ? "LinkMgmt Active data bits 15:8 not 0" : "";
    return (value != 16'h0000) ? "LinkMgmt data not 0 for a state other than Active" : "";
  endfunction

  // Empty for a word of section 9.2, else the rule the word breaks
  function automatic string word_rule(logic [31:0] word, output sb_kind_e kind);
    logic [ 7:0] sub;
    logic [15:0] value;
    sub   = word[23:16];
    value = word[15:0];
    kind  = SB_KINDS;
    if ($isunknown(word)) return "word has unknown bits";
    case (word[31:24])
      BKD_SB_ADVCAP: begin
        if (sub == BKD_SB_SUB_STALL) begin
          kind = SB_ADVCAP_STALL;
          return (value != 16'h0000) ? "AdvCap stall data not 0" : "";
        end
        if (sub != BKD_SB_SUB_CAP) return "AdvCap sub-code not 00h or 01h";
        kind = SB_ADVCAP;
        if (value[15:10] != 6'd0) return "AdvCap bits 15:10 not 0";
        if (STACKS == 1 && value[BKD_CAP_ENH_MUX]) return "AdvCap ENH_MUX from a one-stack build";
        if (STACKS == 1 && value[BKD_CAP_S1_HALF]) return "AdvCap S1_HALF from a one-stack build";
        return "";
      end
      BKD_SB_LM_REQ_S0, BKD_SB_LM_REQ_S1, BKD_SB_LM_RSP_S0, BKD_SB_LM_RSP_S1:
      return lm_rule(word, kind);
      BKD_SB_PARITY: begin
        case (sub)
          BKD_SB_SUB_PAR_REQ: kind = SB_PAR_REQ;
          BKD_SB_SUB_PAR_ACK: kind = SB_PAR_ACK;
          BKD_SB_SUB_PAR_NAK: kind = SB_PAR_NAK;
          default:            return "ParityFeature sub-code not 01h, 02h or 03h";
        endcase
        if (value[15:3] != 13'd0) return "ParityFeature data bits 15:3 not 0";

        // A Nak echoes any N, a Req or Ack carries an N the build allows
        if (kind != SB_PAR_NAK && !parity_n_legal(value[2:0]))
          return $sformatf("ParityFeature N of %0d with MODULES %0d", value[2:0], MODULES);
        return "";
      end
      BKD_SB_RX_RUN: begin
        if (sub != BKD_SB_SUB_RX_RUN) return "RxRun sub-code not 00h";
        kind = SB_RX_RUN;
        return (value[15:8] != 8'h00) ? "RxRun data bits 15:8 not 0" : "";
      end
      default: return "code not listed";
    endcase
  endfunction

  // ==========================================================================
  // Port watch
  // ==========================================================================
  always @(posedge clk) begin
    sb_kind_e kind;
    string    rule;
    cycle <= cycle + 1;
    if (rst_n === 1'b1) begin
      rule = "";
      kind = SB_KINDS;
      if ($isunknown(valid)) rule = "rdi_lp_sb_valid unknown";
      else if (valid) rule = word_rule(data, kind);
      if (rule != "" && fault == "")
        fault = $sformatf("side %0d lclk %0d word %08h: %s", SIDE, cycle, data, rule);
      if (valid === 1'b1 && ready === 1'b1 && kind != SB_KINDS) taken[kind]++;
    end
  end

endmodule
