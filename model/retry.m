-- ============================================================================
-- retry.m : Ack/Nak replay over a lossy link, cycle by cycle
-- ============================================================================

const
  SEQ_MAX           : 7;
  DUP_WINDOW        : 3;
  BUFFER_DEPTH      : 3;
  HISTORY           : 5;
  FLITS             : 4;
  REVERSE_FLITS     : 1;
  REPLAY_TIMEOUT    : 12;
  REPLAY_LIMIT      : 2;
  RETRAIN_LIMIT     : 2;
  HANDSHAKE_PERIOD  : 2;
  HANDSHAKE_TIMEOUT : 6;
  HANDSHAKE_GRACE   : 4;
  ENTRY_SKEW        : 2;
  HUNT_LIMIT        : 2;
  FAULTS            : 2;
  FORMAT2           : true;
  DEAD_LINK         : false;
  STALL_LIMIT       : 30;
  SETTLE_TIME       : 100;

  -- fixes, switched off one at a time by run.sh
  FIX_DR1           : true;
  FIX_DR2           : true;
  FIX_DR3           : true;
  FIX_DR4           : true;
  FIX_DR14          : true;
  FIX_R2            : true;
  FIX_R3            : true;
  FIX_R6            : true;
  FIX_M1            : true;
  FIX_M2            : true;
  FIX_M3            : true;

type
  side_t   : 0..1;
  index_t  : 0..FLITS;
  seq_t    : 0..SEQ_MAX;
  window_t : 0..SEQ_MAX - 1;
  timer_t  : 0..REPLAY_TIMEOUT;
  settle_t : 0..SETTLE_TIME;

  cmd_t    : enum { EXPLICIT, ACK, NAK };
  item_t   : enum { PAYLOAD, NOP, PDS, ZERO };
  choice_t : enum { SEL_NEW, SEL_REPLAY, SEL_NOP, SEL_HS_NOP, SEL_PDS, SEL_ZERO };

  -- one flit time on one direction of the link
  wire_t : record
    busy   : boolean;
    item   : item_t;
    cmd    : cmd_t;
    number : seq_t;
    marked : boolean;
    bad    : boolean;
    -- checking aids, invisible to the receiver
    tag    : index_t;
    bogus  : boolean;
  end;

  -- arbiter output register
  pipe_t : record
    busy   : boolean;
    choice : choice_t;
    index  : index_t;
    first  : boolean;
  end;

  tx_t : record
    selected      : index_t;
    oldest        : index_t;
    replaying     : boolean;
    replay_next   : index_t;
    replay_first  : boolean;
    zero_due      : boolean;
    stored        : seq_t;
    timer         : timer_t;
    replays       : 0..REPLAY_LIMIT;
    retrains      : 0..RETRAIN_LIMIT;
    handshake     : boolean;
    hs_wait       : 0..HANDSHAKE_PERIOD - 1;
    hs_sent       : 0..HANDSHAKE_TIMEOUT;
    hs_grace      : 0..HANDSHAKE_GRACE;
    prev_explicit : boolean;
    prev_number   : seq_t;
    force         : boolean;
    paused        : boolean;
    pipe          : pipe_t;
    -- checking aid
    losses        : 0..FAULTS + 1;
  end;

  rx_t : record
    delivered     : index_t;
    known         : boolean;
    last          : seq_t;
    nak_scheduled : boolean;
    ack_pending   : boolean;
    realign       : boolean;
    hunt          : 0..HUNT_LIMIT;
  end;

  -- decoded Ack or Nak handed from the receiver to the retry buffer
  notice_t : record
    seen   : boolean;
    nak    : boolean;
    number : seq_t;
  end;

var
  tx         : array [side_t] of tx_t;
  rx         : array [side_t] of rx_t;
  wire       : array [side_t] of wire_t;
  up         : array [side_t] of boolean;
  skew       : 0..ENTRY_SKEW;
  link_error : boolean;
  -- fault budget and progress watch
  faults     : 0..FAULTS;
  dead       : boolean;
  clean      : boolean;
  watch      : settle_t;

-- ============================================================================
-- Sequence arithmetic
-- ============================================================================

-- flits numbered before the model starts are all acknowledged
function seqno(k : index_t) : seq_t;
begin
  return ((HISTORY + k) % SEQ_MAX) + 1;
end;

function last_good(delivered : index_t) : seq_t;
begin
  if HISTORY + delivered = 0 then
    return 0;
  end;
  return ((HISTORY + delivered + SEQ_MAX - 1) % SEQ_MAX) + 1;
end;

function next_seq(n : seq_t) : seq_t;
begin
  if n = SEQ_MAX then
    return 1;
  end;
  return n + 1;
end;

function distance(origin : seq_t; target : seq_t) : window_t;
begin
  return (target + SEQ_MAX - origin) % SEQ_MAX;
end;

function quota(i : side_t) : index_t;
begin
  return (i = 0) ? FLITS : REVERSE_FLITS;
end;

function written(t : tx_t) : index_t;
begin
  if t.pipe.busy & t.pipe.choice = SEL_NEW then
    return t.selected - 1;
  end;
  return t.selected;
end;

-- ============================================================================
-- Register clearing
-- ============================================================================

procedure clear_wire(var w : wire_t);
begin
  w.busy := false;
  undefine w.item;
  undefine w.cmd;
  undefine w.number;
  undefine w.tag;
  undefine w.marked;
  undefine w.bad;
  undefine w.bogus;
end;

procedure clear_pipe(var p : pipe_t);
begin
  p.busy := false;
  undefine p.choice;
  undefine p.index;
  undefine p.first;
end;

procedure end_replay(var t : tx_t);
begin
  t.replaying := false;
  undefine t.replay_next;
  undefine t.replay_first;
  undefine t.zero_due;
end;

procedure forget_last(var r : rx_t);
begin
  r.known := false;
  undefine r.last;
end;

-- ============================================================================
-- Receive: realignment, CRC, Ack/Nak decode, sequence rule
-- ============================================================================

procedure schedule_nak(var r : rx_t);
begin
  forget_last(r);
  r.nak_scheduled := true;
end;

procedure receive(w : wire_t; var r : rx_t; var notice : notice_t);
var
  number   : seq_t;
  numbered : boolean;
  behind   : window_t;
begin
  notice.seen := false;
  undefine notice.nak;
  undefine notice.number;

  if !w.busy then
    return;
  end;

  -- pause, fill and false PDS
  if w.item = PDS | w.item = ZERO then
    assert FORMAT2 "fill seen outside Format 2";
    r.realign := true;
    r.hunt := w.bogus ? HUNT_LIMIT : 0;
    if FIX_R2 then
      forget_last(r);
    end;
    return;
  end;

  -- CRC-bad flit is invisible while realigning
  if w.bad then
    if !r.realign then
      schedule_nak(r);
    end;
    return;
  end;

  -- realignment point
  if r.realign then
    if !FIX_DR2 & !(w.item = PAYLOAD & w.cmd = EXPLICIT) then
      return;
    end;
    r.realign := false;
    r.hunt := 0;
  end;

  -- Ack/Nak decode, NOPs included
  if w.cmd != EXPLICIT & (w.item = PAYLOAD | FIX_DR1) then
    notice.seen := true;
    notice.nak := w.cmd = NAK;
    notice.number := w.number;
  end;

  if w.item = NOP then
    assert w.cmd != EXPLICIT "NOP with an explicit number";
    if FIX_DR1 & FIX_R3 & w.marked then
      r.ack_pending := true;
    end;
    return;
  end;

  -- sequence number of the payload flit
  if w.cmd = EXPLICIT then
    number := w.number;
    numbered := true;
  elsif r.known then
    number := next_seq(r.last);
    numbered := true;
  else
    numbered := false;
  end;

  if !numbered then
    schedule_nak(r);
    return;
  end;

  behind := distance(number, seqno(r.delivered));
  if behind = 0 then
    assert w.tag = r.delivered "delivered stream is a prefix of the sent stream";
    r.delivered := r.delivered + 1;
    r.last := number;
    r.known := true;
    r.ack_pending := true;
    r.nak_scheduled := false;
  elsif behind <= DUP_WINDOW then
    assert w.tag < r.delivered "duplicate discarded before delivery";
    r.last := number;
    r.known := true;
    if FIX_DR3 then
      r.ack_pending := true;
    end;
  else
    schedule_nak(r);
  end;
end;

-- ============================================================================
-- Transmit format stage: header of the flit in the arbiter register
-- ============================================================================

procedure format_flit(old : tx_t; old_rx : rx_t; var t : tx_t; var r : rx_t; var w : wire_t);
var
  explicit : boolean;
begin
  clear_wire(w);
  if !old.pipe.busy then
    return;
  end;

  w.busy := true;
  w.bad := false;
  w.bogus := false;

  switch old.pipe.choice
  case SEL_NEW, SEL_REPLAY:
    w.item := PAYLOAD;
    w.tag := old.pipe.index;
    explicit := !(old.prev_explicit
                  & (old_rx.ack_pending | old_rx.nak_scheduled)
                  & !old.force
                  & !old.pipe.first
                  & (!FIX_M1 | seqno(old.pipe.index) = next_seq(old.prev_number)));
    t.prev_number := seqno(old.pipe.index);
    if explicit then
      w.cmd := EXPLICIT;
      w.number := seqno(old.pipe.index);
      t.prev_explicit := true;
      t.force := false;
    else
      w.cmd := old_rx.nak_scheduled ? NAK : ACK;
      w.number := last_good(old_rx.delivered);
      t.prev_explicit := false;
      r.ack_pending := false;
    end;
    w.marked := false;

  case SEL_NOP, SEL_HS_NOP:
    w.item := NOP;
    w.cmd := old_rx.nak_scheduled ? NAK : ACK;
    w.number := last_good(old_rx.delivered);
    w.marked := old.pipe.choice = SEL_HS_NOP;
    r.ack_pending := false;

  case SEL_PDS:
    w.item := PDS;
    t.force := true;

  case SEL_ZERO:
    w.item := ZERO;
    t.force := true;

  else
    error "arbiter register holds an unknown choice";
  end;
end;

-- ============================================================================
-- Arbiter: one choice per flit time, registered
-- ============================================================================

procedure arbitrate(old : tx_t; old_rx : rx_t; offer : boolean; limit : index_t; var t : tx_t);
begin
  clear_pipe(t.pipe);

  if old.handshake then
    if old.hs_wait = 0 then
      t.pipe.busy := true;
      t.pipe.choice := SEL_HS_NOP;
      t.pipe.first := false;
      t.hs_wait := HANDSHAKE_PERIOD - 1;
      if old.hs_sent < HANDSHAKE_TIMEOUT then
        t.hs_sent := old.hs_sent + 1;
      end;
      if clean then
        assert old.hs_grace < HANDSHAKE_GRACE "handshake still running after the link stopped losing";
        t.hs_grace := old.hs_grace + 1;
      end;
      t.paused := false;
    else
      t.hs_wait := old.hs_wait - 1;
      if FORMAT2 & !old.paused then
        t.pipe.busy := true;
        t.pipe.choice := SEL_PDS;
        t.pipe.first := false;
        t.paused := true;
      end;
    end;

  elsif old.replaying then
    t.paused := false;
    t.pipe.busy := true;
    if old.zero_due then
      t.pipe.choice := SEL_ZERO;
      t.pipe.first := false;
      t.zero_due := false;
    else
      -- the newest flit may still be in its write cycle; the read is ordered after it
      t.pipe.choice := SEL_REPLAY;
      t.pipe.index := old.replay_next;
      t.pipe.first := old.replay_first;
      t.replay_first := false;
      t.replay_next := old.replay_next + 1;
      if t.replay_next = old.selected then
        end_replay(t);
      end;
    end;

  elsif offer & old.selected < limit & old.selected - old.oldest < BUFFER_DEPTH then
    t.pipe.busy := true;
    t.pipe.choice := SEL_NEW;
    t.pipe.index := old.selected;
    t.pipe.first := false;
    t.selected := old.selected + 1;
    t.paused := false;

  elsif old_rx.ack_pending | old_rx.nak_scheduled then
    t.pipe.busy := true;
    t.pipe.choice := SEL_NOP;
    t.pipe.first := false;
    t.paused := false;

  elsif FORMAT2 & !old.paused then
    t.pipe.busy := true;
    t.pipe.choice := SEL_PDS;
    t.pipe.first := false;
    t.paused := true;
  end;
end;

-- ============================================================================
-- Retry buffer: purge, replay, timer and escalation
-- ============================================================================

procedure purge(var t : tx_t; number : seq_t);
var
  count  : index_t;
  offset : window_t;
begin
  count := written(t) - t.oldest;

  if number = 0 then
    assert HISTORY + t.oldest = 0 "Ack of nothing after flits were acknowledged";
    return;
  end;

  offset := distance(seqno(t.oldest), number);
  if offset < count then
    t.oldest := t.oldest + offset + 1;
    t.timer := 0;
    t.replays := 0;
    t.retrains := 0;
    if FIX_DR4 then
      t.stored := 0;
    end;
    if t.replaying then
      if t.replay_next < t.oldest then
        t.replay_next := t.oldest;
      end;
      if t.replay_next >= t.selected then
        end_replay(t);
      end;
    end;
  elsif offset = SEQ_MAX - 1 then
    assert HISTORY + t.oldest > 0 "Ack of a number before the first flit";
  elsif offset >= SEQ_MAX - DUP_WINDOW then
    error "Ack or Nak behind the last acknowledged flit";
  else
    error "Ack or Nak names a flit that was never sent";
  end;
end;

procedure start_replay(var t : tx_t; counted : boolean; store : boolean; var request : boolean);
begin
  assert !counted | t.losses > 0 "more counted replays than lost flits";
  if counted & t.replays = REPLAY_LIMIT then
    assert !clean "Retrain requested after the link stopped losing";
    request := true;
    return;
  end;
  if counted then
    t.replays := t.replays + 1;
  end;
  if store then
    t.stored := last_good(t.oldest);
  end;
  t.replaying := true;
  t.replay_next := t.oldest;
  t.replay_first := true;
  t.zero_due := FORMAT2;
  if counted then
    t.losses := t.losses - 1;
  end;
  if FIX_DR3 then
    t.timer := 0;
  end;
end;

procedure retire(old : tx_t; notice : notice_t; var t : tx_t;
                 var request : boolean; var counted : boolean);
var
  expired : boolean;
begin
  request := false;
  counted := true;
  expired := old.timer = REPLAY_TIMEOUT;

  -- timer
  if !old.handshake & written(old) > old.oldest & old.timer < REPLAY_TIMEOUT then
    t.timer := old.timer + 1;
  end;

  -- sequence-number handshake
  if old.handshake then
    if notice.seen then
      t.handshake := false;
      undefine t.hs_wait;
      undefine t.hs_sent;
      undefine t.hs_grace;
      purge(t, notice.number);
      if FIX_DR4 then
        if t.selected > t.oldest then
          start_replay(t, !FIX_R6, FIX_M3, request);
        end;
      elsif notice.nak & notice.number != t.stored then
        t.stored := notice.number;
        if t.selected > t.oldest then
          start_replay(t, true, false, request);
        end;
      end;
    elsif old.hs_sent = HANDSHAKE_TIMEOUT & old.hs_wait = 0 then
      request := true;
      counted := FIX_DR14;
    end;
    return;
  end;

  -- Ack or Nak
  if notice.seen then
    purge(t, notice.number);
    if notice.nak & notice.number != t.stored then
      t.stored := notice.number;
      if t.selected > t.oldest then
        start_replay(t, true, false, request);
        return;
      end;
    end;
  end;

  -- timeout, unless this flit time purged
  if expired & t.oldest = old.oldest & written(t) > t.oldest then
    start_replay(t, true, FIX_M2, request);
  end;
end;

-- ============================================================================
-- Link state
-- ============================================================================

-- every lost flit may cost each transmitter one counted replay
procedure lose_flit();
begin
  for i : side_t do
    if tx[i].losses <= FAULTS then
      tx[i].losses := tx[i].losses + 1;
    end;
  end;
end;

procedure drop_link();
begin
  for i : side_t do
    up[i] := false;
    clear_wire(wire[i]);
    clear_pipe(tx[i].pipe);
    if tx[i].replaying then
      end_replay(tx[i]);
    end;
    tx[i].handshake := false;
    undefine tx[i].hs_wait;
    undefine tx[i].hs_sent;
    undefine tx[i].hs_grace;
  end;
  skew := 0;
end;

procedure enter_active(i : side_t);
begin
  up[i] := true;
  tx[i].handshake := true;
  tx[i].hs_wait := 0;
  tx[i].hs_sent := 0;
  if clean then
    tx[i].hs_grace := 0;
  end;
  if FIX_R6 then
    tx[i].timer := 0;
    tx[i].replays := 0;
  end;
  if FIX_DR4 then
    tx[i].stored := 0;
  end;
  tx[i].force := true;
  tx[i].paused := true;
  rx[i].realign := FORMAT2;
  rx[i].hunt := 0;
  if FIX_R2 then
    forget_last(rx[i]);
  end;
end;

-- a source choice only matters where the arbiter would take a new flit
function eligible(i : side_t) : boolean;
begin
  return up[i] & !clean & !dead & !tx[i].handshake & !tx[i].replaying
         & tx[i].selected < quota(i) & tx[i].selected - tx[i].oldest < BUFFER_DEPTH;
end;

function finished() : boolean;
begin
  for i : side_t do
    if tx[i].oldest != quota(i) | rx[1 - i].delivered != quota(i) then
      return false;
    end;
  end;
  return true;
end;

-- ============================================================================
-- Start state
-- ============================================================================

startstate "reset"
begin
  for i : side_t do
    tx[i].selected := 0;
    tx[i].oldest := 0;
    end_replay(tx[i]);
    tx[i].stored := 0;
    tx[i].timer := 0;
    tx[i].replays := 0;
    tx[i].retrains := 0;
    tx[i].handshake := false;
    undefine tx[i].hs_wait;
    undefine tx[i].hs_sent;
    undefine tx[i].hs_grace;
    tx[i].prev_explicit := true;
    tx[i].prev_number := last_good(0);
    tx[i].force := true;
    tx[i].paused := true;
    clear_pipe(tx[i].pipe);
    tx[i].losses := 0;

    rx[i].delivered := 0;
    forget_last(rx[i]);
    rx[i].nak_scheduled := false;
    rx[i].ack_pending := false;
    rx[i].realign := FORMAT2;
    rx[i].hunt := 0;

    clear_wire(wire[i]);
    up[i] := false;
  end;
  skew := 0;
  link_error := false;
  faults := 0;
  dead := false;
  clean := false;
  undefine watch;
end;

-- ============================================================================
-- Clock: both adapters advance one flit time
-- ============================================================================

ruleset offer0 : boolean; offer1 : boolean do
  rule "flit time"
    !link_error & (up[0] | up[1]) & !(skew = ENTRY_SKEW & !(up[0] & up[1]))
    & (!offer0 | eligible(0)) & (!offer1 | eligible(1))
  ==>
  var
    old_tx     : array [side_t] of tx_t;
    old_rx     : array [side_t] of rx_t;
    old_wire   : array [side_t] of wire_t;
    incoming   : wire_t;
    notice     : notice_t;
    request    : array [side_t] of boolean;
    counted    : array [side_t] of boolean;
    offer      : boolean;
    progressed : boolean;
  begin
    old_tx := tx;
    old_rx := rx;
    old_wire := wire;

    for i : side_t do
      request[i] := false;
      counted[i] := false;
      if up[i] then
        offer := clean | dead | ((i = 0) ? offer0 : offer1);

        incoming := old_wire[1 - i];
        if dead & i = 1 & incoming.busy then
          incoming.item := NOP;
          incoming.bad := true;
          lose_flit();
        end;

        format_flit(old_tx[i], old_rx[i], tx[i], rx[i], wire[i]);
        receive(incoming, rx[i], notice);
        arbitrate(old_tx[i], old_rx[i], offer, quota(i), tx[i]);
        retire(old_tx[i], notice, tx[i], request[i], counted[i]);
      else
        clear_wire(wire[i]);
      end;
    end;

    -- progress watch
    if clean | dead then
      progressed := false;
      for i : side_t do
        if tx[i].oldest != old_tx[i].oldest | rx[i].delivered != old_rx[i].delivered then
          progressed := true;
        end;
      end;
      if finished() | (clean & progressed) then
        watch := 0;
      elsif watch < SETTLE_TIME then
        watch := watch + 1;
      end;
    end;

    if up[0] != up[1] & skew < ENTRY_SKEW then
      skew := skew + 1;
    end;

    -- escalation
    for i : side_t do
      if request[i] & counted[i] then
        if tx[i].retrains = RETRAIN_LIMIT then
          link_error := true;
        else
          tx[i].retrains := tx[i].retrains + 1;
        end;
      end;
    end;
    if request[0] | request[1] then
      drop_link();
    end;
  end;
end;

-- ============================================================================
-- Link training and faults
-- ============================================================================

ruleset i : side_t do
  rule "RDI enters Active"
    !link_error & !up[i]
  ==>
  begin
    enter_active(i);
  end;
end;

ruleset d : side_t do
  rule "flit corrupted"
    !link_error & !clean & !dead & faults < FAULTS & wire[d].busy & !wire[d].bad
    & (wire[d].item = PAYLOAD | wire[d].item = NOP)
  ==>
  begin
    wire[d].bad := true;
    faults := faults + 1;
    lose_flit();
  end;

  rule "flit corrupted into a PDS"
    FORMAT2 & !link_error & !clean & !dead & faults < FAULTS & wire[d].busy & !wire[d].bad
    & (wire[d].item = PAYLOAD | wire[d].item = NOP)
  ==>
  begin
    clear_wire(wire[d]);
    wire[d].busy := true;
    wire[d].item := PDS;
    wire[d].bad := false;
    wire[d].bogus := true;
    faults := faults + 1;
    lose_flit();
  end;

  -- after a false PDS the receiver hunts for a flit start at a beat boundary, which a
  -- continuous stream brings round again within a bounded number of flits
  rule "flit off the beat boundary"
    !link_error & !clean & !dead & up[1 - d] & rx[1 - d].realign & rx[1 - d].hunt > 0 & wire[d].busy
    & (wire[d].item = PAYLOAD | wire[d].item = NOP)
  ==>
  begin
    clear_wire(wire[d]);
    rx[1 - d].hunt := rx[1 - d].hunt - 1;
    lose_flit();
  end;
end;

rule "PHY retrains"
  !link_error & !clean & !dead & faults < FAULTS & up[0] & up[1]
==>
begin
  drop_link();
  faults := faults + 1;
end;

rule "link dies"
  DEAD_LINK & !link_error & !clean & !dead & up[0] & up[1]
==>
begin
  dead := true;
  watch := 0;
end;

-- the last fault has happened; from here on progress is timed
rule "channel stops losing"
  !link_error & !clean & !dead
==>
begin
  clean := true;
  watch := 0;
  for i : side_t do
    if tx[i].handshake then
      tx[i].hs_grace := 0;
    end;
  end;
end;

rule "LinkError held"
  link_error
==>
begin
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "LinkError only on a dead link"
  link_error -> dead;

invariant "retry buffer within its depth"
  forall i : side_t do
    tx[i].oldest <= tx[i].selected & tx[i].selected - tx[i].oldest <= BUFFER_DEPTH
  end;

invariant "receiver never ahead of the sender"
  forall i : side_t do
    rx[1 - i].delivered <= tx[i].selected & tx[i].oldest <= rx[1 - i].delivered
  end;

invariant "every flit delivered once the link stops losing"
  !(clean & watch >= STALL_LIMIT);

invariant "a dead link ends in LinkError"
  !(dead & watch >= SETTLE_TIME & !link_error);
