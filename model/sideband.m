-- ============================================================================
-- sideband.m : parameter exchange, link state handshakes, RDI ordering
-- ============================================================================

const
  STACKS            : 2;
  CHANNEL_DEPTH     : 10;
  REQUEST_ROOM      : 2;
  EVENTS            : 2;
  RETRAINS          : 1;
  ERRORS            : 0;
  RETURNS           : 1;
  HOLD_BACK         : false;
  TIMERS            : false;
  TIMEOUT_TICKS     : 4;
  STALL_TICKS       : 2;
  HOLD_TICKS        : 5;
  ENTRIES           : 1 + RETRAINS + EVENTS;
  ONE_PERIOD        : RETRAINS = 0 & EVENTS <= STACKS;

  -- fixes and ordering rules, switched off one at a time by run.sh
  FIX_DR14          : true;
  RULE_ACTIVE       : true;
  RULE_EXIT         : true;
  RULE_PRIORITY     : true;
  STALE_RESPONSES   : true;
  RULE_COUNT        : true;
  RULE_DOWN_SERVED  : true;
  RULE_DOWN_LATE    : true;
  RULE_LATE_ACTIVE  : true;
  RULE_DISABLED_RSP : true;
  RULE_PM_LATE      : true;
  RULE_DROP_KEPT    : true;

type
  side_t    : 0..1;
  stack_t   : scalarset(STACKS);
  slot_t    : 0..CHANNEL_DEPTH - 1;
  fill_t    : 0..CHANNEL_DEPTH;
  count_t   : 0..ENTRIES;

  rdi_t     : enum { R_RESET, R_ACTIVE, R_RETRAIN, R_PM, R_LINKRESET, R_DISABLED, R_LINKERROR };
  lsm_t     : enum { RESET, ACTIVE, PMNAK, L1, L2, RETRAIN, LINKRESET, DISABLED, LINKERROR };
  ask_t     : enum { NONE, ASK_ACTIVE, ASK_L1, ASK_L2, ASK_LINKRESET, ASK_DISABLED };
  pex_t     : enum { WAITING, ADVERTISED, FINISHED, DONE };
  parity_t  : enum { IDLE, ASKED, ANSWERED };
  kind_t    : enum { ADV, ADV_STALL, FIN, REQ, RSP, PARITY_REQ, PARITY_ACK, PARITY_NAK };
  target_t  : enum { T_NONE, T_LINKRESET, T_DISABLED, T_LINKERROR };

  message_t : record
    kind  : kind_t;
    ask   : ask_t;
    nak   : boolean;
    stack : stack_t;
    count : count_t;
    aged  : boolean;
  end;

  channel_t : record
    fill  : fill_t;
    slot  : array [slot_t] of message_t;
  end;

  stack_state_t : record
    state          : lsm_t;
    pending        : ask_t;
    answered       : boolean;
    granted        : boolean;
    asked          : boolean;
    wake           : boolean;
    held           : ask_t;
    replaced       : boolean;
    resend         : boolean;
    asked_count    : count_t;
    answer_count   : count_t;
    sent_linkreset : boolean;
    sent_disabled  : boolean;
  end;

  adapter_t : record
    rdi           : rdi_t;
    entries       : count_t;
    transmitting  : boolean;
    pex           : pex_t;
    partner_adv   : boolean;
    hold          : boolean;
    held          : 0..HOLD_TICKS;
    timer         : 0..TIMEOUT_TICKS;
    since_stall   : 0..STALL_TICKS;
    parity_enable : boolean;
    parity_ready  : boolean;
    parity        : parity_t;
    exit_request  : boolean;
    pm_request    : boolean;
    wake_request  : boolean;
    down_request  : target_t;
    lsm           : array [stack_t] of stack_state_t;
  end;

var
  adapter     : array [side_t] of adapter_t;
  channel     : array [side_t] of channel_t;
  retraining  : boolean;
  exiting     : boolean;
  target      : target_t;
  events      : 0..EVENTS;
  retrains    : 0..RETRAINS;
  errors      : 0..ERRORS;
  returns     : 0..RETURNS;
  timed_out   : boolean;

-- ============================================================================
-- Helpers
-- ============================================================================

function rank(t : target_t) : 0..3;
begin
  switch t
  case T_NONE:      return 0;
  case T_LINKRESET: return 1;
  case T_DISABLED:  return 2;
  else              return 3;
  end;
end;

function lsm_rank(s : lsm_t) : 0..3;
begin
  switch s
  case LINKRESET: return 1;
  case DISABLED:  return 2;
  case LINKERROR: return 3;
  else            return 0;
  end;
end;

function ask_rank(a : ask_t) : 0..3;
begin
  switch a
  case ASK_LINKRESET: return 1;
  case ASK_DISABLED:  return 2;
  else                return 0;
  end;
end;

function live(s : lsm_t) : boolean;
begin
  return s = ACTIVE | s = PMNAK;
end;

function in_pm(s : lsm_t) : boolean;
begin
  return s = L1 | s = L2;
end;

function down(s : lsm_t) : boolean;
begin
  return s = LINKRESET | s = DISABLED | s = LINKERROR;
end;

procedure send(a : side_t; kind : kind_t; ask : ask_t; nak : boolean; s : stack_t; count : count_t);
var
  c : channel_t;
begin
  c := channel[a];
  assert c.fill < CHANNEL_DEPTH "sideband channel overflow";
  c.slot[c.fill].kind := kind;
  c.slot[c.fill].ask := ask;
  c.slot[c.fill].nak := nak;
  c.slot[c.fill].stack := s;
  c.slot[c.fill].count := count;
  c.slot[c.fill].aged := false;
  c.fill := c.fill + 1;
  channel[a] := c;
end;

-- a message of no stack
procedure post(a : side_t; kind : kind_t);
var
  c : channel_t;
begin
  c := channel[a];
  assert c.fill < CHANNEL_DEPTH "sideband channel overflow";
  c.slot[c.fill].kind := kind;
  c.slot[c.fill].ask := NONE;
  c.slot[c.fill].nak := false;
  undefine c.slot[c.fill].stack;
  c.slot[c.fill].count := 0;
  c.slot[c.fill].aged := false;
  c.fill := c.fill + 1;
  channel[a] := c;
end;

procedure pop(a : side_t);
var
  c : channel_t;
begin
  c := channel[a];
  for i : slot_t do
    if i + 1 < c.fill then
      c.slot[i] := c.slot[i + 1];
    end;
  end;
  c.fill := c.fill - 1;
  undefine c.slot[c.fill];
  channel[a] := c;
end;

procedure clear_stack(var l : stack_state_t);
begin
  l.pending := NONE;
  l.answered := false;
  l.granted := false;
  l.asked := false;
  l.wake := false;
  l.held := NONE;
  l.resend := false;
  l.asked_count := 0;
  l.answer_count := 0;
end;

function rdi_rank(r : rdi_t) : 0..3;
begin
  switch r
  case R_LINKRESET: return 1;
  case R_DISABLED:  return 2;
  case R_LINKERROR: return 3;
  else              return 0;
  end;
end;

-- a Req that a Rsp of this state can answer, sent since the LSM was last Active
function sent(l : stack_state_t; ask : ask_t) : boolean;
begin
  if ask = ASK_LINKRESET then
    return l.sent_linkreset;
  else
    return l.sent_disabled | (RULE_DISABLED_RSP & l.sent_linkreset);
  end;
end;

-- ============================================================================
-- Active handshake: both halves must complete
-- ============================================================================

-- count of an LM Req or Rsp Active against the local Active entry count
function current(a : side_t; count : count_t) : boolean;
begin
  return !RULE_COUNT | count = adapter[a].entries;
end;

procedure try_active(a : side_t; s : stack_t);
var
  l : stack_state_t;
begin
  l := adapter[a].lsm[s];
  if adapter[a].rdi = R_ACTIVE | !RULE_ACTIVE then
    if l.asked & !current(a, l.asked_count) then
      -- kept from an earlier Active period, abandoned by the partner
      l.asked := false;
      l.asked_count := 0;
    end;
    if l.asked & adapter[a].pex = DONE & l.held = NONE & ask_rank(l.pending) = 0
       & !down(l.state) then
      send(a, RSP, ASK_ACTIVE, false, s, l.asked_count);
      l.asked := false;
      l.asked_count := 0;
      l.granted := true;
    end;
    if l.pending = ASK_ACTIVE & l.answered & l.granted then
      assert l.answer_count = adapter[a].entries "LSM Active on a Rsp of an earlier Active period";
      l.state := ACTIVE;
      clear_stack(l);
      l.sent_linkreset := false;
      l.sent_disabled := false;
    end;
  end;
  adapter[a].lsm[s] := l;
end;

-- registered RDI leaves Active
procedure abandon(a : side_t);
begin
  adapter[a].transmitting := false;
  if !RULE_ACTIVE then
    return;
  end;
  for s : stack_t do
    if adapter[a].lsm[s].pending = ASK_ACTIVE then
      adapter[a].lsm[s].pending := NONE;
      adapter[a].lsm[s].answered := false;
      adapter[a].lsm[s].answer_count := 0;
    end;

    -- sent again once the RDI is Active
    if ask_rank(adapter[a].lsm[s].pending) > 0 then
      adapter[a].lsm[s].resend := true;
    end;
    adapter[a].lsm[s].granted := false;
    adapter[a].lsm[s].asked := false;
    adapter[a].lsm[s].asked_count := 0;
    adapter[a].lsm[s].replaced := false;
  end;
end;

-- evidence that the partner's receiver runs
procedure start_transmitter(a : side_t);
begin
  if !adapter[a].transmitting then
    assert adapter[1 - a].entries = adapter[a].entries
           "transmitter starts before the partner's receiver runs";
    adapter[a].transmitting := true;
  end;
end;

procedure request_active(a : side_t; s : stack_t);
begin
  if adapter[a].lsm[s].pending = NONE & adapter[a].lsm[s].held = NONE then
    send(a, REQ, ASK_ACTIVE, false, s, adapter[a].entries);
    adapter[a].lsm[s].pending := ASK_ACTIVE;
    adapter[a].lsm[s].answered := false;
  end;
end;

function can_request(a : side_t) : boolean;
begin
  return (adapter[a].rdi = R_ACTIVE | !RULE_ACTIVE) & adapter[a].pex = DONE;
end;

-- ============================================================================
-- LinkReset and Disabled requests of the protocol layer
-- ============================================================================

function servable(a : side_t; s : stack_t) : boolean;
var
  l : stack_state_t;
begin
  l := adapter[a].lsm[s];
  if l.held = NONE | !can_request(a) then
    return false;
  elsif RULE_DOWN_SERVED then
    return (l.pending = NONE | l.pending = ASK_ACTIVE) & !down(l.state);
  else
    -- earlier rules
    return l.pending = NONE & (l.state = RESET | l.state = ACTIVE | in_pm(l.state));
  end;
end;

-- sent in place of LM Req Active, also behind one already out
procedure serve(a : side_t; s : stack_t);
var
  l : stack_state_t;
begin
  l := adapter[a].lsm[s];
  send(a, REQ, l.held, false, s, 0);
  if l.held = ASK_LINKRESET then
    l.sent_linkreset := true;
  else
    l.sent_disabled := true;
  end;
  l.replaced := l.replaced | (l.pending = ASK_ACTIVE & !l.answered);
  l.pending := l.held;
  l.held := NONE;
  l.answered := false;
  l.answer_count := 0;
  l.wake := false;
  adapter[a].lsm[s] := l;
end;

-- ============================================================================
-- Receive one sideband message
-- ============================================================================

procedure take(a : side_t; m : message_t; accept : boolean);
var
  b           : side_t;
  l           : stack_state_t;
  asked       : boolean;
  asked_count : count_t;
begin
  b := 1 - a;

  if (m.kind = REQ | m.kind = RSP) & m.ask = ASK_ACTIVE & adapter[a].rdi = R_ACTIVE
     & current(a, m.count) then
    start_transmitter(a);
  end;

  switch m.kind

  -- parameter exchange
  case ADV:
    assert adapter[a].pex = WAITING | adapter[a].pex = ADVERTISED "AdvCap after FinCap";
    adapter[a].partner_adv := true;
    if adapter[a].pex = ADVERTISED then
      post(a, FIN);
      adapter[a].pex := FINISHED;
    end;

  case ADV_STALL:
    assert !adapter[a].partner_adv "stall after AdvCap";
    adapter[a].timer := 0;

  case FIN:
    assert adapter[a].pex = FINISHED "FinCap before the local FinCap";
    adapter[a].pex := DONE;
    adapter[a].timer := 0;
    for s : stack_t do
      try_active(a, s);
    end;

  -- parity feature
  case PARITY_REQ:
    if adapter[a].rdi != R_LINKERROR then
      post(a, adapter[a].parity_ready ? PARITY_ACK : PARITY_NAK);
    end;

  case PARITY_ACK, PARITY_NAK:
    if adapter[a].rdi != R_LINKERROR then
      assert adapter[a].parity = ASKED "ParityFeature answer without a request";
      adapter[a].parity := ANSWERED;
    end;

  -- link state requests
  case REQ:
    l := adapter[a].lsm[m.stack];
    if l.state = LINKERROR then
      -- LinkError discards every link state message
    elsif m.ask = ASK_ACTIVE & rdi_rank(adapter[a].rdi) > 0 then
      -- the RDI leaves this state only through Reset, which would drop it
    elsif m.ask = ASK_ACTIVE & adapter[a].rdi = R_ACTIVE & !current(a, m.count) then
      -- sent before the RDI last left Active, and abandoned
    elsif m.ask = ASK_ACTIVE then
      assert RULE_DOWN_LATE | !l.asked | (RULE_COUNT & l.asked_count != m.count)
             "second LM Req Active while one is kept";
      l.asked := true;
      l.asked_count := m.count;
      adapter[a].lsm[m.stack] := l;
      if can_request(a) & !down(l.state) then
        request_active(a, m.stack);
      end;
      try_active(a, m.stack);
      l := adapter[a].lsm[m.stack];
    elsif m.ask = ASK_L1 | m.ask = ASK_L2 then
      if l.state = ACTIVE & (l.pending = m.ask | (l.pending = NONE & accept)) then
        send(a, RSP, m.ask, false, m.stack, 0);
        l.state := (m.ask = ASK_L1) ? L1 : L2;
        l.pending := (l.pending = m.ask) ? m.ask : NONE;
      else
        send(a, RSP, m.ask, true, m.stack, 0);
      end;
    elsif !RULE_DOWN_SERVED & (l.asked | l.granted) then
      -- lost in the slot of a kept Req Active, or unanswered after a Rsp Active
    else
      -- LinkReset or Disabled: answered in every state, and Disabled wins a crossing
      if RULE_DISABLED_RSP & l.state = DISABLED then
        send(a, RSP, ASK_DISABLED, false, m.stack, 0);
      else
        send(a, RSP, m.ask, false, m.stack, 0);
      end;
      l.asked := false;
      l.asked_count := 0;
      if ask_rank(l.pending) <= ask_rank(m.ask) & lsm_rank(l.state) <= ask_rank(m.ask) then
        if RULE_LATE_ACTIVE & l.pending = ASK_ACTIVE & !l.answered then
          -- the partner may have kept the Req Active and still answer it
          l.replaced := true;
        end;
        l.state := (m.ask = ASK_LINKRESET) ? LINKRESET : DISABLED;
        clear_stack(l);
      end;
    end;
    adapter[a].lsm[m.stack] := l;

  case RSP:
    l := adapter[a].lsm[m.stack];
    if l.state = LINKERROR then
      -- dropped
    elsif m.ask = ASK_ACTIVE & STALE_RESPONSES & down(l.state) then
      -- stale: our Active request was overtaken by LinkReset or Disabled
    elsif m.ask = ASK_ACTIVE & ((RULE_ACTIVE & adapter[a].rdi != R_ACTIVE) | !current(a, m.count)) then
      -- answers a local Req that was abandoned
    elsif m.ask = ASK_ACTIVE & l.replaced & !(l.pending = ASK_ACTIVE & !l.answered) then
      -- answers a local Req that a LinkReset or Disabled Req or Rsp replaced
      l.replaced := false;
    elsif m.ask = ASK_ACTIVE then
      assert l.pending = ASK_ACTIVE "Active response without a request";
      l.answered := true;
      l.answer_count := m.count;
      adapter[a].lsm[m.stack] := l;
      try_active(a, m.stack);
      l := adapter[a].lsm[m.stack];
    elsif m.ask = ASK_L1 | m.ask = ASK_L2 then
      if l.pending = m.ask then
        l.pending := NONE;
        if m.nak then
          if l.state = ACTIVE then
            l.state := PMNAK;
          end;
        elsif l.state = ACTIVE | l.state = RETRAIN | in_pm(l.state) then
          l.state := (m.ask = ASK_L1) ? L1 : L2;
        else
          error "PM response in an unexpected state";
        end;
      elsif STALE_RESPONSES & (down(l.state) | (RULE_PM_LATE & l.state = RESET)) then
        -- stale: our PM request was overtaken by LinkReset or Disabled, which
        -- the LSM may have left for Reset already
      else
        error "PM response without a request";
      end;
    else
      if ask_rank(l.pending) > 0 & !l.resend
         & (l.pending = m.ask | (RULE_DISABLED_RSP & m.ask = ASK_DISABLED)) then
        l.state := (m.ask = ASK_LINKRESET) ? LINKRESET : DISABLED;
        asked := l.asked;
        asked_count := l.asked_count;
        clear_stack(l);

        -- A Req Active kept behind the LSM's own Req was sent before the
        -- partner answered that Req, so the partner has abandoned it.
        if !RULE_DROP_KEPT then
          l.asked := asked;
          l.asked_count := asked_count;
        end;
      elsif STALE_RESPONSES & lsm_rank(l.state) >= ask_rank(m.ask) then
        -- stale: our LinkReset request lost to a crossing Disabled
      elsif RULE_DOWN_LATE & sent(l, m.ask) then
        -- late: answers a copy cut short by a Retrain, or a Req that crossed
        -- the partner's, after the LSM left the state
      else
        error "LinkReset or Disabled response without a request";
      end;
    end;
    adapter[a].lsm[m.stack] := l;

  else
    error "unknown sideband message";
  end;

  -- a PM request holds only while every stack stays in PM
  if adapter[a].pm_request & exists s : stack_t do !in_pm(adapter[a].lsm[s].state) end then
    adapter[a].pm_request := false;
  end;
end;

-- ============================================================================
-- RDI transitions seen by one adapter
-- ============================================================================

procedure enter_retrain(a : side_t);
begin
  if adapter[a].rdi = R_ACTIVE then
    abandon(a);
  end;
  adapter[a].rdi := R_RETRAIN;
  for s : stack_t do
    if live(adapter[a].lsm[s].state) then
      adapter[a].lsm[s].state := RETRAIN;
    end;
  end;
  if adapter[a].parity_enable then
    post(a, PARITY_REQ);
    adapter[a].parity := ASKED;
  else
    adapter[a].parity := ANSWERED;
  end;
  adapter[a].pm_request := false;
end;

procedure go_down(a : side_t; t : target_t);
var
  state : lsm_t;
begin
  if adapter[a].rdi = R_ACTIVE then
    abandon(a);
  end;
  switch t
  case T_LINKRESET: adapter[a].rdi := R_LINKRESET; state := LINKRESET;
  case T_DISABLED:  adapter[a].rdi := R_DISABLED;  state := DISABLED;
  else              adapter[a].rdi := R_LINKERROR; state := LINKERROR;
  end;
  for s : stack_t do
    if !RULE_PRIORITY | lsm_rank(adapter[a].lsm[s].state) < lsm_rank(state) then
      adapter[a].lsm[s].state := state;
      clear_stack(adapter[a].lsm[s]);
    end;

    -- the RDI leaves these states only through Reset, which drops a kept Req
    adapter[a].lsm[s].asked := false;
    adapter[a].lsm[s].asked_count := 0;
  end;
  adapter[a].exit_request := false;
  adapter[a].pm_request := false;
  adapter[a].wake_request := false;
end;

procedure raise_target(t : target_t);
begin
  if !RULE_PRIORITY | rank(t) > rank(target) then
    target := t;
  end;
end;

function settled() : boolean;
begin
  if channel[0].fill != 0 | channel[1].fill != 0 | retraining | exiting then
    return false;
  end;
  for a : side_t do
    if adapter[a].exit_request | adapter[a].pm_request | adapter[a].wake_request
       | adapter[a].rdi = R_RETRAIN | rank(target) != rdi_rank(adapter[a].rdi)
       | (adapter[a].down_request != T_NONE & target = T_NONE)
       | (adapter[a].rdi = R_ACTIVE & adapter[a].pex != DONE) then
      return false;
    end;
    for s : stack_t do
      if adapter[a].lsm[s].pending != NONE | adapter[a].lsm[s].asked | adapter[a].lsm[s].wake
         | adapter[a].lsm[s].granted | adapter[a].lsm[s].held != NONE
         | adapter[a].lsm[s].state = RETRAIN then
        return false;
      end;
    end;
  end;
  return true;
end;

-- highest link-down request made so far
function requested() : 0..3;
var
  highest : 0..3;
begin
  highest := 0;
  if errors > 0 | timed_out then
    return 3;
  end;
  for a : side_t do
    if rank(adapter[a].down_request) > highest then
      highest := rank(adapter[a].down_request);
    end;
  end;
  return highest;
end;

function same_state(x : lsm_t; y : lsm_t) : boolean;
begin
  return x = y | (live(x) & live(y));
end;

-- an LM Req or Rsp Active of an earlier Active period on its way to an Active side
function late(a : side_t; kind : kind_t) : boolean;
begin
  return adapter[a].rdi = R_ACTIVE
         & exists i : slot_t do
             i < channel[1 - a].fill & channel[1 - a].slot[i].kind = kind
             & channel[1 - a].slot[i].ask = ASK_ACTIVE
             & channel[1 - a].slot[i].count < adapter[a].entries
           end;
end;

function in_flight(a : side_t; kind : kind_t; ask : ask_t; s : stack_t) : boolean;
begin
  return exists i : slot_t do
           i < channel[a].fill & channel[a].slot[i].kind = kind
           & channel[a].slot[i].ask = ask & channel[a].slot[i].stack = s
         end;
end;

-- an LM Req LinkReset or Disabled of the stack sent by side a
function going_down(a : side_t; s : stack_t) : boolean;
begin
  return in_flight(a, REQ, ASK_LINKRESET, s) | in_flight(a, REQ, ASK_DISABLED, s);
end;

-- A flag that only a later Rsp reads is cleared once no such Rsp can arrive,
-- so that states differing only in it are stored once.
procedure forget(a : side_t; s : stack_t);
var
  b : side_t;
begin
  b := 1 - a;
  if adapter[a].lsm[s].pending != ASK_LINKRESET & !in_flight(a, REQ, ASK_LINKRESET, s)
     & !in_flight(b, RSP, ASK_LINKRESET, s) & !in_flight(b, RSP, ASK_DISABLED, s) then
    adapter[a].lsm[s].sent_linkreset := false;
  end;
  if adapter[a].lsm[s].pending != ASK_DISABLED & !in_flight(a, REQ, ASK_DISABLED, s)
     & !in_flight(b, RSP, ASK_DISABLED, s) then
    adapter[a].lsm[s].sent_disabled := false;
  end;
  if !adapter[b].lsm[s].asked & !in_flight(a, REQ, ASK_ACTIVE, s)
     & !in_flight(b, RSP, ASK_ACTIVE, s) then
    adapter[a].lsm[s].replaced := false;
  end;
end;

-- a newer LM Req Active on its way to a side that keeps an older one
function replacing(a : side_t) : boolean;
begin
  return adapter[a].rdi != R_ACTIVE
         & exists s : stack_t do
             adapter[a].lsm[s].asked
             & exists i : slot_t do
                 i < channel[1 - a].fill & channel[1 - a].slot[i].kind = REQ
                 & channel[1 - a].slot[i].ask = ASK_ACTIVE & channel[1 - a].slot[i].stack = s
                 & channel[1 - a].slot[i].count != adapter[a].lsm[s].asked_count
               end
           end;
end;

-- ============================================================================
-- Moves the adapters and the PHY must make
-- ============================================================================
-- Each rule below that is not an event of the environment takes its guard
-- from here, so that quiet() sees exactly the moves left.

function reaches_active(a : side_t) : boolean;
begin
  return adapter[a].rdi = R_RESET & target = T_NONE;
end;

function releases_hold(a : side_t) : boolean;
begin
  return adapter[a].hold & adapter[a].rdi = R_ACTIVE;
end;

function time_moves() : boolean;
begin
  return TIMERS & target = T_NONE
         & (exists a : side_t do adapter[a].rdi = R_ACTIVE & adapter[a].pex != DONE end)
         & (forall a : side_t do
              adapter[a].rdi != R_RESET
              & (forall i : slot_t do i >= channel[a].fill | !channel[a].slot[i].aged end)
              & !(adapter[a].hold & adapter[a].held = HOLD_TICKS)
            end);
end;

function completes_handshake(a : side_t; s : stack_t) : boolean;
begin
  return adapter[a].lsm[s].granted & adapter[a].lsm[s].pending = NONE
         & adapter[a].lsm[s].held = NONE & can_request(a) & channel[a].fill < CHANNEL_DEPTH;
end;

function brings_back(a : side_t; s : stack_t) : boolean;
begin
  return (adapter[a].lsm[s].state = RETRAIN
          | ((in_pm(adapter[a].lsm[s].state) | adapter[a].lsm[s].state = RESET)
             & adapter[a].lsm[s].wake))
         & adapter[a].lsm[s].pending = NONE & adapter[a].lsm[s].held = NONE
         & can_request(a) & channel[a].fill < CHANNEL_DEPTH;
end;

-- a partner's Req Active kept in LinkReset or Disabled brings the protocol
-- layer back, as a partner's Req does in Reset
function rejoins(a : side_t; s : stack_t) : boolean;
begin
  return (adapter[a].lsm[s].state = LINKRESET | adapter[a].lsm[s].state = DISABLED)
         & adapter[a].lsm[s].asked & target = T_NONE
         & (adapter[a].rdi = R_ACTIVE | adapter[a].rdi = R_RETRAIN)
         & channel[a].fill < CHANNEL_DEPTH;
end;

function sends_again(a : side_t; s : stack_t) : boolean;
begin
  return adapter[a].lsm[s].resend & can_request(a) & channel[a].fill < CHANNEL_DEPTH;
end;

function serves(a : side_t; s : stack_t) : boolean;
begin
  return servable(a, s) & channel[a].fill < CHANNEL_DEPTH;
end;

-- protocol layer asks for Active in LinkReset or Disabled
procedure leave_down(a : side_t; s : stack_t);
begin
  adapter[a].lsm[s].state := RESET;
  adapter[a].lsm[s].wake := true;
  if brings_back(a, s) then
    request_active(a, s);
    try_active(a, s);
  end;
end;

function exit_ready(a : side_t) : boolean;
begin
  return adapter[a].rdi = R_RETRAIN & !adapter[a].exit_request
         & (!RULE_EXIT | (adapter[a].parity = ANSWERED
                          & forall s : stack_t do !live(adapter[a].lsm[s].state) end));
end;

function pm_ready(a : side_t) : boolean;
begin
  return adapter[a].rdi = R_ACTIVE & !adapter[a].pm_request
         & forall s : stack_t do
             in_pm(adapter[a].lsm[s].state) & adapter[a].lsm[s].pending = NONE
             & !adapter[a].lsm[s].asked & !adapter[a].lsm[s].wake
           end;
end;

function pm_withdrawn(a : side_t) : boolean;
begin
  return adapter[a].pm_request
         & exists s : stack_t do
             !in_pm(adapter[a].lsm[s].state) | adapter[a].lsm[s].pending != NONE
             | adapter[a].lsm[s].asked | adapter[a].lsm[s].wake
           end;
end;

function pm_exit_ready(a : side_t) : boolean;
begin
  return adapter[a].rdi = R_PM & !adapter[a].wake_request & !retraining
         & exists s : stack_t do
             !in_pm(adapter[a].lsm[s].state) | adapter[a].lsm[s].wake
           end;
end;

function down_ready(a : side_t) : boolean;
begin
  return adapter[a].down_request = T_NONE & adapter[a].rdi = R_ACTIVE
         & forall s : stack_t do
             (adapter[a].lsm[s].state = LINKRESET | adapter[a].lsm[s].state = DISABLED)
             & adapter[a].lsm[s].pending = NONE
           end;
end;

function phy_wakes() : boolean;
begin
  return target = T_NONE & adapter[0].rdi = R_PM & adapter[1].rdi = R_PM
         & (adapter[0].wake_request | adapter[1].wake_request);
end;

function phy_enters_pm() : boolean;
begin
  return target = T_NONE & adapter[0].pm_request & adapter[1].pm_request;
end;

function phy_ends_retrain() : boolean;
begin
  return retraining & target = T_NONE & adapter[0].exit_request & adapter[1].exit_request;
end;

function retrain_reaches(a : side_t) : boolean;
begin
  return retraining & target = T_NONE
         & (adapter[a].rdi = R_ACTIVE | adapter[a].rdi = R_PM);
end;

function retrain_ends(a : side_t) : boolean;
begin
  return exiting & target = T_NONE & adapter[a].rdi = R_RETRAIN;
end;

function follows_down(a : side_t) : boolean;
begin
  return target != T_NONE & rdi_rank(adapter[a].rdi) != rank(target)
         & !(RULE_PRIORITY & rdi_rank(adapter[a].rdi) > rank(target));
end;

-- nothing left to move but the protocol layers, errors and PHY Retrains
function quiet() : boolean;
begin
  return channel[0].fill = 0 & channel[1].fill = 0 & !time_moves()
         & !phy_wakes() & !phy_enters_pm() & !phy_ends_retrain()
         & forall a : side_t do
             !reaches_active(a) & !releases_hold(a) & !exit_ready(a) & !pm_ready(a)
             & !pm_withdrawn(a) & !pm_exit_ready(a) & !down_ready(a)
             & !retrain_reaches(a) & !retrain_ends(a)
             & !follows_down(a)
             & forall s : stack_t do
                 !completes_handshake(a, s) & !brings_back(a, s) & !serves(a, s)
                 & !rejoins(a, s) & !sends_again(a, s)
               end
           end;
end;

-- ============================================================================
-- Start states: hold-back and parity settings
-- ============================================================================

ruleset hold0 : boolean; hold1 : boolean; parity : boolean; ready : boolean do
  startstate "reset"
  begin
    for a : side_t do
      adapter[a].rdi := R_RESET;
      adapter[a].entries := 0;
      adapter[a].transmitting := false;
      adapter[a].pex := WAITING;
      adapter[a].partner_adv := false;
      adapter[a].hold := HOLD_BACK & ((a = 0) ? hold0 : hold1);
      adapter[a].held := 0;
      adapter[a].timer := 0;
      adapter[a].since_stall := 0;
      adapter[a].parity_enable := parity;
      adapter[a].parity_ready := parity & ready;
      adapter[a].parity := IDLE;
      adapter[a].exit_request := false;
      adapter[a].pm_request := false;
      adapter[a].wake_request := false;
      adapter[a].down_request := T_NONE;
      for s : stack_t do
        adapter[a].lsm[s].state := RESET;
        clear_stack(adapter[a].lsm[s]);
        adapter[a].lsm[s].replaced := false;
        adapter[a].lsm[s].sent_linkreset := false;
        adapter[a].lsm[s].sent_disabled := false;
      end;
      channel[a].fill := 0;
      for i : slot_t do
        undefine channel[a].slot[i];
      end;
    end;
    retraining := false;
    exiting := false;
    target := T_NONE;
    events := 0;
    retrains := 0;
    errors := 0;
    returns := 0;
    timed_out := false;
  end;
end;

-- ============================================================================
-- Parameter exchange and the 8 ms timer
-- ============================================================================

ruleset a : side_t do
  rule "RDI reaches Active"
    reaches_active(a)
  ==>
  begin
    adapter[a].rdi := R_ACTIVE;
    adapter[a].entries := adapter[a].entries + 1;
    if adapter[a].hold then
      post(a, ADV_STALL);
    else
      post(a, ADV);
      adapter[a].pex := ADVERTISED;
      if adapter[a].partner_adv then
        post(a, FIN);
        adapter[a].pex := FINISHED;
      end;
    end;
  end;

  rule "hold-back released"
    releases_hold(a)
  ==>
  begin
    adapter[a].hold := false;
    post(a, ADV);
    adapter[a].pex := ADVERTISED;
    if adapter[a].partner_adv then
      post(a, FIN);
      adapter[a].pex := FINISHED;
    end;
  end;
end;

-- one tick is 2 ms; every message arrives, and both RDIs reach Active, within one tick
rule "time passes"
  time_moves()
==>
begin
  for a : side_t do
    for i : slot_t do
      if i < channel[a].fill then
        channel[a].slot[i].aged := true;
      end;
    end;
    if adapter[a].rdi = R_ACTIVE & adapter[a].pex != DONE then
      if adapter[a].hold then
        adapter[a].held := adapter[a].held + 1;
        if adapter[a].since_stall + 1 = STALL_TICKS then
          post(a, ADV_STALL);
          adapter[a].since_stall := 0;
        else
          adapter[a].since_stall := adapter[a].since_stall + 1;
        end;
      end;
      if !(adapter[a].hold & FIX_DR14) then
        adapter[a].timer := adapter[a].timer + 1;
        if adapter[a].timer = TIMEOUT_TICKS then
          timed_out := true;
          raise_target(T_LINKERROR);
        end;
      end;
    end;
  end;
end;

-- ============================================================================
-- Sideband delivery
-- ============================================================================

ruleset a : side_t; accept : boolean do
  rule "message arrives"
    channel[1 - a].fill > 0
    & (!accept | (channel[1 - a].slot[0].kind = REQ
                  & (channel[1 - a].slot[0].ask = ASK_L1 | channel[1 - a].slot[0].ask = ASK_L2)))
  ==>
  var
    m : message_t;
  begin
    m := channel[1 - a].slot[0];
    pop(1 - a);
    take(a, m, accept);
    if m.kind = REQ | m.kind = RSP then
      forget(0, m.stack);
      forget(1, m.stack);
    end;
  end;
end;

-- ============================================================================
-- Protocol layer and software requests
-- ============================================================================

ruleset a : side_t; s : stack_t do
  -- bring-up from Reset is free
  rule "protocol layer asks for Active"
    can_request(a) & channel[a].fill < REQUEST_ROOM & adapter[a].lsm[s].pending = NONE
    & adapter[a].lsm[s].held = NONE & adapter[a].lsm[s].state = RESET
  ==>
  begin
    request_active(a, s);
    try_active(a, s);
  end;

  -- the request stays until the LSM leaves PM, also across a PM entry that it races
  rule "protocol layer asks for Active in PM"
    events < EVENTS & channel[a].fill < REQUEST_ROOM & in_pm(adapter[a].lsm[s].state)
    & !adapter[a].lsm[s].wake & adapter[a].lsm[s].pending = NONE & adapter[a].lsm[s].held = NONE
    & (can_request(a) | adapter[a].rdi = R_PM)
  ==>
  begin
    events := events + 1;
    adapter[a].lsm[s].wake := true;
    if brings_back(a, s) then
      request_active(a, s);
      try_active(a, s);
    end;
  end;

  -- the partner's half of an Active handshake was granted; finish ours
  rule "adapter completes an Active handshake"
    completes_handshake(a, s)
  ==>
  begin
    request_active(a, s);
    try_active(a, s);
  end;

  rule "adapter brings a stack back to Active"
    brings_back(a, s)
  ==>
  begin
    request_active(a, s);
    try_active(a, s);
  end;

  rule "adapter serves a LinkReset or Disabled request"
    serves(a, s)
  ==>
  begin
    serve(a, s);
  end;

  rule "adapter sends a LinkReset or Disabled Req again"
    sends_again(a, s)
  ==>
  begin
    send(a, REQ, adapter[a].lsm[s].pending, false, s, 0);
    adapter[a].lsm[s].resend := false;
  end;

  rule "protocol layer follows the partner out of LinkReset or Disabled"
    rejoins(a, s)
  ==>
  begin
    leave_down(a, s);
  end;

  rule "protocol layer asks for Active in LinkReset or Disabled"
    returns < RETURNS & events < EVENTS & channel[a].fill < REQUEST_ROOM
    & !adapter[a].lsm[s].asked
    & (adapter[a].lsm[s].state = LINKRESET | adapter[a].lsm[s].state = DISABLED)
    & target = T_NONE & (adapter[a].rdi = R_ACTIVE | adapter[a].rdi = R_RETRAIN)
  ==>
  begin
    events := events + 1;
    returns := returns + 1;
    leave_down(a, s);
  end;

  -- held while its own LinkReset or Disabled Req is out
  rule "protocol layer leaves Active.PMNAK"
    adapter[a].lsm[s].state = PMNAK & ask_rank(adapter[a].lsm[s].pending) = 0
  ==>
  begin
    adapter[a].lsm[s].state := ACTIVE;
  end;

  ruleset ask : ask_t do
    rule "protocol layer asks for L1 or L2"
      (ask = ASK_L1 | ask = ASK_L2) & events < EVENTS & channel[a].fill < REQUEST_ROOM
      & can_request(a) & adapter[a].lsm[s].pending = NONE & adapter[a].lsm[s].held = NONE
      & adapter[a].lsm[s].state = ACTIVE
    ==>
    begin
      events := events + 1;
      send(a, REQ, ask, false, s, 0);
      adapter[a].lsm[s].pending := ask;
    end;

    -- held until the RDI is Active, and served at once where it can be
    rule "protocol layer asks for LinkReset or Disabled"
      ask_rank(ask) > 0 & events < EVENTS & channel[a].fill < REQUEST_ROOM
      & adapter[a].lsm[s].held = NONE & !down(adapter[a].lsm[s].state)
      & (adapter[a].lsm[s].pending = NONE | adapter[a].lsm[s].pending = ASK_ACTIVE)
      & (can_request(a) | adapter[a].rdi = R_RETRAIN | adapter[a].rdi = R_PM)
    ==>
    begin
      events := events + 1;
      adapter[a].lsm[s].held := ask;
      if RULE_DOWN_SERVED & in_pm(adapter[a].lsm[s].state) then
        adapter[a].lsm[s].wake := true;
      end;
      if serves(a, s) then
        serve(a, s);
      end;
    end;
  end;
end;

-- ============================================================================
-- Adapter requests to the RDI
-- ============================================================================

ruleset a : side_t do
  rule "adapter requests Retrain exit"
    exit_ready(a)
  ==>
  begin
    adapter[a].exit_request := true;
  end;

  rule "adapter requests PM"
    pm_ready(a)
  ==>
  begin
    adapter[a].pm_request := true;
  end;

  rule "adapter withdraws PM"
    pm_withdrawn(a)
  ==>
  begin
    adapter[a].pm_request := false;
  end;

  rule "adapter requests the PM exit"
    pm_exit_ready(a)
  ==>
  begin
    adapter[a].wake_request := true;
  end;

  rule "adapter requests LinkReset or Disabled"
    down_ready(a)
  ==>
  begin
    if exists s : stack_t do adapter[a].lsm[s].state = DISABLED end then
      adapter[a].down_request := T_DISABLED;
    else
      adapter[a].down_request := T_LINKRESET;
    end;
    raise_target(adapter[a].down_request);
  end;

  rule "uncorrectable error"
    errors < ERRORS & adapter[a].rdi != R_RESET & adapter[a].rdi != R_LINKERROR
  ==>
  begin
    errors := errors + 1;
    raise_target(T_LINKERROR);
  end;
end;

-- ============================================================================
-- Physical layer, one RDI per side
-- ============================================================================

rule "PHY starts a retrain"
  retrains < RETRAINS & target = T_NONE & channel[0].fill < REQUEST_ROOM & channel[1].fill < REQUEST_ROOM & adapter[0].rdi = R_ACTIVE & adapter[1].rdi = R_ACTIVE
  & adapter[0].pex = DONE & adapter[1].pex = DONE
==>
begin
  retrains := retrains + 1;
  retraining := true;
end;

rule "PHY wakes from PM"
  phy_wakes()
==>
begin
  retraining := true;
  for a : side_t do
    adapter[a].wake_request := false;
  end;
end;

rule "PHY enters PM"
  phy_enters_pm()
==>
begin
  for a : side_t do
    assert forall s : stack_t do in_pm(adapter[a].lsm[s].state) end "RDI PM with a stack not in PM";
    abandon(a);
    adapter[a].rdi := R_PM;
    adapter[a].pm_request := false;
  end;
end;

rule "PHY ends the retrain"
  phy_ends_retrain()
==>
begin
  for b : side_t do
    assert adapter[b].parity = ANSWERED "Retrain exit with a parity request unanswered";
    assert forall s : stack_t do !live(adapter[b].lsm[s].state) end
           "Retrain exit with a stack not in Retrain";
  end;
  retraining := false;
  exiting := true;
end;

ruleset a : side_t do
  rule "RDI enters Retrain"
    retrain_reaches(a)
  ==>
  begin
    enter_retrain(a);
  end;

  rule "RDI leaves Retrain"
    retrain_ends(a)
  ==>
  begin
    adapter[a].rdi := R_ACTIVE;
    adapter[a].entries := adapter[a].entries + 1;
    adapter[a].exit_request := false;
    adapter[a].parity := IDLE;
    if adapter[1 - a].rdi != R_RETRAIN then
      exiting := false;
    end;
    for s : stack_t do
      try_active(a, s);
    end;
  end;

  rule "RDI follows the link down"
    follows_down(a)
  ==>
  begin
    go_down(a, target);
    retraining := false;
    exiting := false;
  end;
end;

rule "link at rest"
  settled()
==>
begin
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "no LSM Active unless the RDI is Active"
  forall a : side_t do forall s : stack_t do
    live(adapter[a].lsm[s].state) -> adapter[a].rdi = R_ACTIVE
  end end;

invariant "LinkError ahead of Disabled ahead of LinkReset"
  forall a : side_t do
    (settled() -> rdi_rank(adapter[a].rdi) = requested())
    & forall s : stack_t do
        (adapter[a].rdi = R_LINKERROR -> adapter[a].lsm[s].state = LINKERROR)
        & (adapter[a].rdi = R_DISABLED -> lsm_rank(adapter[a].lsm[s].state) >= 2)
        & (adapter[a].rdi = R_LINKRESET -> lsm_rank(adapter[a].lsm[s].state) >= 1)
      end
  end;

invariant "both ends agree once the link is at rest"
  settled() ->
    adapter[0].rdi = adapter[1].rdi
    & forall s : stack_t do same_state(adapter[0].lsm[s].state, adapter[1].lsm[s].state) end;

invariant "parameter exchange never times out"
  !timed_out;

invariant "LinkReset or Disabled request served before the link falls quiet"
  quiet() -> forall a : side_t do forall s : stack_t do adapter[a].lsm[s].held = NONE end end;

invariant "link falls quiet only at rest"
  quiet() -> settled();

-- ============================================================================
-- Cases the Active entry count must handle
-- ============================================================================
-- A run with one Active period has no late message and meets them at once.
-- Without a Retrain by the PHY, the link leaves Active only for PM, and it
-- takes one event per stack to enter PM and another to leave it.

cover "late LM Rsp Active reaches an Active side"
  ONE_PERIOD | exists a : side_t do late(a, RSP) end;

cover "late LM Req Active reaches an Active side"
  ONE_PERIOD | exists a : side_t do late(a, REQ) end;

cover "kept LM Req Active of an earlier Active period"
  ONE_PERIOD
  | exists a : side_t do
      adapter[a].rdi = R_RETRAIN
      & exists s : stack_t do
          adapter[a].lsm[s].asked & adapter[a].lsm[s].asked_count <= adapter[a].entries
        end
    end;

cover "kept LM Req Active replaced by a newer one"
  ONE_PERIOD | exists a : side_t do replacing(a) end;

-- ============================================================================
-- Cases the LinkReset and Disabled rules must handle
-- ============================================================================
-- A run without events has no such request and meets them at once.

cover "LinkReset or Disabled request held in Retrain"
  EVENTS = 0 | RETRAINS = 0
  | exists a : side_t do exists s : stack_t do
      adapter[a].lsm[s].held != NONE & adapter[a].lsm[s].state = RETRAIN
    end end;

-- both stacks must be in PM first, which takes an event each
cover "LinkReset or Disabled request wakes the link"
  EVENTS <= STACKS
  | exists a : side_t do
      adapter[a].rdi = R_PM & exists s : stack_t do adapter[a].lsm[s].held != NONE end
    end;

cover "LM Rsp Active on its way to a replaced LM Req Active"
  EVENTS = 0
  | exists a : side_t do exists s : stack_t do
      adapter[a].lsm[s].replaced & in_flight(1 - a, RSP, ASK_ACTIVE, s)
    end end;

cover "LM Req LinkReset or Disabled reaches a side that keeps an LM Req Active"
  EVENTS = 0 | RETRAINS = 0
  | exists a : side_t do exists s : stack_t do
      adapter[a].lsm[s].asked & going_down(1 - a, s)
    end end;

cover "LM Req LinkReset or Disabled reaches a side that sent LM Rsp Active"
  EVENTS = 0
  | exists a : side_t do exists s : stack_t do
      adapter[a].lsm[s].granted & going_down(1 - a, s)
    end end;

cover "LM Req Active reaches a side with its own LinkReset or Disabled Req out"
  EVENTS = 0
  | exists a : side_t do exists s : stack_t do
      ask_rank(adapter[a].lsm[s].pending) > 0 & in_flight(1 - a, REQ, ASK_ACTIVE, s)
    end end;

cover "LM Req LinkReset or Disabled reaches a side already in that state"
  EVENTS = 0 | ONE_PERIOD
  | exists a : side_t do exists s : stack_t do
      (adapter[a].lsm[s].state = LINKRESET & in_flight(1 - a, REQ, ASK_LINKRESET, s))
      | (adapter[a].lsm[s].state = DISABLED & in_flight(1 - a, REQ, ASK_DISABLED, s))
    end end;

cover "LM Req LinkReset or Disabled waits to be sent again with a copy in flight"
  EVENTS = 0 | RETRAINS = 0
  | exists a : side_t do exists s : stack_t do
      adapter[a].lsm[s].resend
      & (in_flight(a, REQ, adapter[a].lsm[s].pending, s)
         | in_flight(1 - a, RSP, adapter[a].lsm[s].pending, s))
    end end;

-- the LSM must enter the state and leave it, which takes two events, and
-- without a Retrain a crossing Req takes a third
cover "LM Rsp LinkReset or Disabled on its way to a side back in Reset"
  EVENTS < 2 | RETURNS = 0 | (RETRAINS = 0 & EVENTS < 3)
  | exists a : side_t do exists s : stack_t do
      adapter[a].lsm[s].state = RESET & adapter[a].lsm[s].held = NONE
      & ask_rank(adapter[a].lsm[s].pending) = 0
      & (in_flight(1 - a, RSP, ASK_LINKRESET, s) | in_flight(1 - a, RSP, ASK_DISABLED, s))
    end end;

cover "LM Rsp LinkReset or Disabled reaches a side that keeps an LM Req Active"
  EVENTS = 0
  | exists a : side_t do exists s : stack_t do
      adapter[a].lsm[s].asked & ask_rank(adapter[a].lsm[s].pending) > 0
      & in_flight(1 - a, RSP, adapter[a].lsm[s].pending, s)
    end end;

-- a PMNAK takes one event and the request another
cover "Active.PMNAK held behind an own LinkReset or Disabled Req"
  EVENTS < 2
  | exists a : side_t do exists s : stack_t do
      adapter[a].lsm[s].state = PMNAK & ask_rank(adapter[a].lsm[s].pending) > 0
    end end;
