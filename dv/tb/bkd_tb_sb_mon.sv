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
    input logic        ready,
    input logic        rx_valid,
    input logic [31:0] rx_data,
    input logic [ 3:0] rdi_state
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
  // Answers against the Reqs received
  // ==========================================================================
  // Every Req received from the other side is recorded until a word of this
  // side answers it. An answer is checked in the lclk in which it is first
  // offered and takes the oldest matching Req. Older Reqs of its kind are
  // dropped with it, because a Req that arrives while one is waiting is
  // dropped by the receiver. A Rsp LinkReset or Disabled also drops the
  // older Reqs Active of its stack, whose late Rsp may only go ahead of it.
  typedef struct {
    logic [7:0] state;
    logic [7:0] count;
    longint     order;
  } lm_req_t;

  lm_req_t       lm_waiting                    [2] [$];
  logic    [2:0] parity_waiting                [$];
  longint        received = 0;
  logic    [3:0] rdi_registered = BKD_ST_RESET;
  logic    [3:0] rdi_before = BKD_ST_RESET;
  logic    [7:0] active_count = 8'd0;
  bit            held = 1'b0;

  function automatic bit pm_state(logic [7:0] state);
    return state == 8'(BKD_ST_L1) || state == 8'(BKD_ST_L2);
  endfunction

  function automatic bit down_state(logic [7:0] state);
    return state == 8'(BKD_ST_LINKRESET) || state == 8'(BKD_ST_DISABLED);
  endfunction

  // A Req of the other side, taken as the receiver takes it (interface
  // specification, section 9.3)
  function automatic void take_request(logic [31:0] word);
    lm_req_t request;
    int      stack;
    if (word[31:24] == BKD_SB_PARITY && word[23:16] == BKD_SB_SUB_PAR_REQ) begin
      parity_waiting.push_back(word[2:0]);
      return;
    end
    if (word[31:24] != BKD_SB_LM_REQ_S0 && word[31:24] != BKD_SB_LM_REQ_S1) return;
    stack = int'(word[24]);
    if (stack >= STACKS || rdi_registered == BKD_ST_RESET || state_pair(word[23:16]) < 0) return;
    if (word[23:16] == 8'(BKD_ST_ACTIVE) && rdi_registered == BKD_ST_ACTIVE &&
        word[7:0] != active_count)
      return;
    request.state = word[23:16];
    request.count = (word[23:16] == 8'(BKD_ST_ACTIVE)) ? word[7:0] : 8'h00;
    request.order = received++;
    lm_waiting[stack].push_back(request);
  endfunction

  function automatic bit answers(lm_req_t request, logic [7:0] sub, logic [7:0] count);
    if (sub == 8'(BKD_ST_PMNAK)) return pm_state(request.state);
    return request.state == sub && request.count == count;
  endfunction

  // An older Req that an answer to a Req of this state leaves behind
  function automatic bit passed(logic [7:0] older, logic [7:0] state);
    if (pm_state(state)) return pm_state(older);
    if (down_state(state)) return older == state || older == 8'(BKD_ST_ACTIVE);
    return older == state;
  endfunction

  // Empty for an answer to a Req still waiting, else the rule it breaks
  function automatic string answer_rule(logic [31:0] word);
    logic   [7:0] sub;
    int           stack;
    int           found;
    longint       order;
    logic   [7:0] state;
    sub = word[23:16];
    if (word[31:24] == BKD_SB_PARITY &&
        (sub == BKD_SB_SUB_PAR_ACK || sub == BKD_SB_SUB_PAR_NAK)) begin
      found = -1;
      for (int i = parity_waiting.size() - 1; i >= 0; i--)
      if (parity_waiting[i] == word[2:0]) found = i;
      if (found < 0)
        return (parity_waiting.size() == 0) ? "ParityFeature answer with no Req received" :
            $sformatf(
            "ParityFeature answer N differs from the N %0d of the Req received", parity_waiting[$]
        );
      repeat (found + 1) void'(parity_waiting.pop_front());
      return "";
    end
    if (word[31:24] != BKD_SB_LM_RSP_S0 && word[31:24] != BKD_SB_LM_RSP_S1) return "";
    if (sub == BKD_SB_SUB_LM_STALL) return "";
    stack = int'(word[24]);
    if (stack >= STACKS) return "";
    if (sub == 8'(BKD_ST_ACTIVE) && word[7:0] != active_count)
      return $sformatf("LM Rsp Active count differs from the Active entry count %0d", active_count);
    found = -1;
    for (int i = lm_waiting[stack].size() - 1; i >= 0; i--)
    if (answers(lm_waiting[stack][i], sub, word[7:0])) found = i;
    if (found < 0) return "LM Rsp answers no Req of its stack received";
    order = lm_waiting[stack][found].order;
    state = lm_waiting[stack][found].state;
    for (int i = lm_waiting[stack].size() - 1; i >= 0; i--) begin
      bit behind;
      behind = lm_waiting[stack][i].order < order && passed(lm_waiting[stack][i].state, state);
      if (i == found || behind) lm_waiting[stack].delete(i);
    end
    return "";
  endfunction

  // ==========================================================================
  // Port watch
  // ==========================================================================
  // An answer first offered in an lclk was loaded on the edge before, so it
  // is checked before the Reqs and the RDI status of this edge are taken
  always @(posedge clk) begin
    sb_kind_e kind;
    string    rule;
    cycle <= cycle + 1;
    if (rst_n !== 1'b1) begin
      lm_waiting[0].delete();
      lm_waiting[1].delete();
      parity_waiting.delete();
      rdi_registered = BKD_ST_RESET;
      rdi_before     = BKD_ST_RESET;
      active_count   = 8'd0;
      held           = 1'b0;
    end else begin
      rule = "";
      kind = SB_KINDS;
      if ($isunknown(valid)) rule = "rdi_lp_sb_valid unknown";
      else if (valid) rule = word_rule(data, kind);
      if (rule == "" && valid === 1'b1 && !held) rule = answer_rule(data);
      if (rule != "" && fault == "")
        fault = $sformatf("side %0d lclk %0d word %08h: %s", SIDE, cycle, data, rule);
      if (valid === 1'b1 && ready === 1'b1 && kind != SB_KINDS) taken[kind]++;
      held = (valid === 1'b1 && ready !== 1'b1);

      // Kept LinkMgmt Reqs go when the registered RDI status enters Reset
      if (rdi_registered == BKD_ST_RESET && rdi_before != BKD_ST_RESET) begin
        lm_waiting[0].delete();
        lm_waiting[1].delete();
      end
      if (rx_valid === 1'b1) take_request(rx_data);

      // Registered RDI status and Active entry count
      rdi_before     = rdi_registered;
      rdi_registered = rdi_state;
      if (rdi_registered == BKD_ST_RESET) active_count = 8'd0;
      else if (rdi_registered == BKD_ST_ACTIVE && rdi_before != BKD_ST_ACTIVE) active_count++;
    end
  end

endmodule
