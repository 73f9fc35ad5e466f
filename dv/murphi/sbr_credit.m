-- credit flow control, resync and xoff lease of one direction of one hop

const
  DEPTH: 2;
  FWD_MAX: DEPTH + 3;
  BWD_MAX: DEPTH + 5;
  -- true: every marker carries a new id; false: the id toggles only on a retry
  NEW_ID_PER_MARKER: true;

type
  credit_t: 0..DEPTH;
  id_t: 0..1;
  len_t: 0..1;

  fwd_kind_t: enum { F_HEAD, F_BODY, F_TAIL, F_ABORT, F_RESYNC };
  fwd_msg_t: record
    kind: fwd_kind_t;
    len: len_t;
    id: id_t;
    fresh: boolean;
  end;

  bwd_kind_t: enum { B_TOKEN, B_RACK, B_RREQ, B_XOFF, B_XON };
  bwd_msg_t: record
    kind: bwd_kind_t;
    id: id_t;
    free: credit_t;
    fresh: boolean;
  end;

  resync_t: enum { RS_IDLE, RS_PENDING, RS_WAIT };
  rx_pkt_t: enum { R_OUT, R_BODY, R_TAIL, R_DISCARD };

var
  -- wires
  fwd: array [0..FWD_MAX-1] of fwd_msg_t;
  fwd_count: 0..FWD_MAX;
  bwd: array [0..BWD_MAX-1] of bwd_msg_t;
  bwd_count: 0..BWD_MAX;

  -- sender
  tx_up: boolean;
  credits: credit_t;
  remaining: 0..2;
  abort_owed: boolean;
  resync: resync_t;
  tx_id: id_t;
  sent_after: credit_t;
  again: boolean;
  stopped: boolean;

  -- receiver
  occupied: credit_t;
  owed: credit_t;
  rx_pkt: rx_pkt_t;
  stop_req: boolean;

  -- checker state
  lost_since_marker: boolean;
  balanced: boolean;
  xoff_lost: boolean;
  xoff_held: boolean;

function fwd_flits(): 0..FWD_MAX;
var k: 0..FWD_MAX;
begin
  k := 0;
  for i: 0..FWD_MAX-1 do
    if i < fwd_count & fwd[i].kind != F_ABORT & fwd[i].kind != F_RESYNC then
      k := k + 1;
    end;
  end;
  return k;
end;

function bwd_kind_count(kind: bwd_kind_t): 0..BWD_MAX;
var k: 0..BWD_MAX;
begin
  k := 0;
  for i: 0..BWD_MAX-1 do
    if i < bwd_count then
      if bwd[i].kind = kind then
        k := k + 1;
      end;
    end;
  end;
  return k;
end;

function fwd_markers(): 0..FWD_MAX;
var k: 0..FWD_MAX;
begin
  k := 0;
  for i: 0..FWD_MAX-1 do
    if i < fwd_count then
      if fwd[i].kind = F_RESYNC then
        k := k + 1;
      end;
    end;
  end;
  return k;
end;

function total(): 0..4*DEPTH+FWD_MAX+BWD_MAX;
begin
  return credits + fwd_flits() + occupied + owed + bwd_kind_count(B_TOKEN);
end;

-- a flit takes 256 cycles, so at most four start between a marker and its
-- retry timeout
function paced(): boolean;
begin
  return resync != RS_WAIT | sent_after < DEPTH;
end;

procedure fwd_push(kind: fwd_kind_t);
begin
  assert fwd_count < FWD_MAX "forward wire model too short";
  fwd[fwd_count].kind := kind;
  fwd_count := fwd_count + 1;
end;

procedure fwd_pop();
begin
  for i: 0..FWD_MAX-2 do
    if i + 1 < fwd_count then
      fwd[i] := fwd[i+1];
    end;
  end;
  fwd_count := fwd_count - 1;
  undefine fwd[fwd_count];
end;

procedure bwd_push(kind: bwd_kind_t);
begin
  assert bwd_count < BWD_MAX "backward wire model too short";
  bwd[bwd_count].kind := kind;
  bwd_count := bwd_count + 1;
end;

procedure bwd_pop();
begin
  for i: 0..BWD_MAX-2 do
    if i + 1 < bwd_count then
      bwd[i] := bwd[i+1];
    end;
  end;
  bwd_count := bwd_count - 1;
  undefine bwd[bwd_count];
end;

procedure fwd_clear();
begin
  for i: 0..FWD_MAX-1 do
    undefine fwd[i];
  end;
  fwd_count := 0;
end;

procedure bwd_clear();
begin
  for i: 0..BWD_MAX-1 do
    undefine bwd[i];
  end;
  bwd_count := 0;
end;

-- sender side

procedure trigger();
begin
  if resync = RS_IDLE then
    resync := RS_PENDING;
  elsif resync = RS_WAIT then
    again := true;
  end;
end;

procedure go_down();
begin
  bwd_clear();
  tx_up := false;
  credits := 0;
  if remaining > 0 then
    abort_owed := true;
    remaining := 0;
  end;
  -- an outstanding marker is given up, the next one carries a new id
  resync := RS_PENDING;
  again := false;
  undefine sent_after;
  lost_since_marker := true;
  balanced := false;
end;

procedure rack_arrives(id: id_t; free: credit_t; fresh: boolean);
begin
  if resync = RS_WAIT & id = tx_id then
    assert fresh "stale RACK taken as current";
    assert free >= sent_after "RACK free below flits sent after the marker";
    assert credits <= free - sent_after "RACK takes back credits";
    credits := free - sent_after;
    tx_up := true;
    undefine sent_after;
    if again then
      resync := RS_PENDING;
    else
      resync := RS_IDLE;
    end;
    again := false;
    if !lost_since_marker then
      assert total() = DEPTH "resync without loss leaves C + I + O + U + T off depth";
      balanced := true;
    end;
  elsif resync = RS_WAIT then
    -- stale id
  elsif id = tx_id & tx_up then
    error "RACK with the current id and no resync outstanding";
  end;
end;

procedure tx_receives(m: bwd_msg_t);
begin
  switch m.kind
  case B_TOKEN:
    if tx_up then
      assert credits < DEPTH "TOKEN finds the counter full";
      credits := credits + 1;
    end;
  case B_RACK:
    rack_arrives(m.id, m.free, m.fresh);
  case B_RREQ:
    trigger();
  case B_XOFF:
    stopped := true;
    xoff_lost := false;
    if stop_req then
      xoff_held := true;
    end;
  case B_XON:
    stopped := false;
  end;
end;

-- receiver side

procedure rx_framing_error();
begin
  rx_pkt := R_DISCARD;
  if bwd_kind_count(B_RREQ) = 0 then
    bwd_push(B_RREQ);
  end;
end;

procedure rx_store();
begin
  if occupied = DEPTH then
    error "flit finds the receive buffer full";
  end;
  occupied := occupied + 1;
end;

procedure rx_discard();
begin
  assert owed < DEPTH "owed tokens past depth";
  owed := owed + 1;
end;

procedure rx_receives(m: fwd_msg_t);
begin
  switch m.kind
  case F_RESYNC:
    bwd_push(B_RACK);
    bwd[bwd_count-1].id := m.id;
    bwd[bwd_count-1].free := DEPTH - occupied;
    bwd[bwd_count-1].fresh := m.fresh;
    owed := 0;
  case F_HEAD:
    if rx_pkt = R_OUT | rx_pkt = R_DISCARD then
      rx_store();
      if m.len = 1 then
        rx_pkt := R_BODY;
      else
        rx_pkt := R_TAIL;
      end;
    else
      error "START inside a packet";
    end;
  case F_BODY:
    if rx_pkt = R_BODY then
      rx_store();
      rx_pkt := R_TAIL;
    elsif rx_pkt = R_DISCARD then
      rx_discard();
    else
      error "payload flit where none is expected";
    end;
  case F_TAIL:
    if rx_pkt = R_TAIL then
      rx_store();
      rx_pkt := R_OUT;
    elsif rx_pkt = R_DISCARD then
      rx_discard();
    else
      error "trailer where none is expected";
    end;
  case F_ABORT:
    if rx_pkt = R_BODY | rx_pkt = R_TAIL then
      rx_pkt := R_OUT;
    elsif rx_pkt = R_OUT then
      error "ABORT outside a packet";
    end;
  end;
end;

startstate
begin
  fwd_clear();
  bwd_clear();
  tx_up := false;
  credits := 0;
  remaining := 0;
  abort_owed := false;
  resync := RS_PENDING;
  tx_id := 0;
  undefine sent_after;
  again := false;
  stopped := false;
  occupied := 0;
  owed := 0;
  rx_pkt := R_OUT;
  stop_req := false;
  lost_since_marker := false;
  balanced := false;
  xoff_lost := false;
  xoff_held := false;
end;

-- sender actions, one per flit boundary

rule "send ABORT"
  abort_owed
==>
begin
  fwd_push(F_ABORT);
  abort_owed := false;
end;

rule "send RESYNC"
  !abort_owed & resync = RS_PENDING
==>
begin
  for i: 0..FWD_MAX-1 do
    if i < fwd_count then
      if fwd[i].kind = F_RESYNC then
        fwd[i].fresh := false;
      end;
    end;
  end;
  for i: 0..BWD_MAX-1 do
    if i < bwd_count then
      if bwd[i].kind = B_RACK then
        bwd[i].fresh := false;
      end;
    end;
  end;
  if NEW_ID_PER_MARKER then
    tx_id := 1 - tx_id;
  end;
  fwd_push(F_RESYNC);
  fwd[fwd_count-1].id := tx_id;
  fwd[fwd_count-1].fresh := true;
  resync := RS_WAIT;
  sent_after := 0;
  again := false;
  lost_since_marker := false;
end;

ruleset len: len_t do
  rule "send header"
    tx_up & !abort_owed & resync != RS_PENDING & credits > 0 & paced() & remaining = 0 & !stopped
  ==>
  begin
    assert !xoff_held "header sent while an XOFF holds";
    fwd_push(F_HEAD);
    fwd[fwd_count-1].len := len;
    remaining := len + 1;
    credits := credits - 1;
    if resync = RS_WAIT then
      sent_after := sent_after + 1;
    end;
  end;
end;

ruleset resync_now: boolean do
  rule "send payload or trailer"
    tx_up & !abort_owed & resync != RS_PENDING & credits > 0 & paced() & remaining > 0
  ==>
  begin
    if remaining = 2 then
      fwd_push(F_BODY);
    else
      fwd_push(F_TAIL);
      -- packet count reaching the resync interval
      if resync_now then
        trigger();
      end;
    end;
    remaining := remaining - 1;
    credits := credits - 1;
    if resync = RS_WAIT then
      sent_after := sent_after + 1;
    end;
  end;
end;

-- the marker and its RACK cross the link well within the retry timeout
rule "retry timeout"
  resync = RS_WAIT & fwd_markers() = 0 & bwd_kind_count(B_RACK) = 0
==>
begin
  if !NEW_ID_PER_MARKER then
    tx_id := 1 - tx_id;
  end;
  resync := RS_PENDING;
  undefine sent_after;
end;

rule "credit wait timeout"
  tx_up & credits = 0 & (resync = RS_IDLE | (resync = RS_WAIT & !again))
==>
begin
  trigger();
end;

rule "send side DOWN"
  tx_up | credits > 0 | remaining > 0
==>
begin
  go_down();
end;

-- backward wire into the sender

ruleset how: 0..2 do
  rule "backward delivery"
    bwd_count > 0
  ==>
  var m: bwd_msg_t;
  begin
    m := bwd[0];
    bwd_pop();
    if how = 0 then
      tx_receives(m);
    else
      lost_since_marker := true;
      balanced := false;
      if m.kind = B_XOFF then
        xoff_lost := true;
        xoff_held := false;
      end;
      if how = 2 then
        -- detected as a framing error on the sender's own receive wire
        trigger();
      end;
    end;
  end;
end;

rule "noise on the backward wire"
  resync = RS_IDLE | (resync = RS_WAIT & !again)
==>
begin
  trigger();
end;

-- forward wire into the receiver

ruleset how: 0..2 do
  rule "forward delivery"
    fwd_count > 0 & (how != 2 | fwd[0].kind = F_HEAD | fwd[0].kind = F_TAIL)
  ==>
  var m: fwd_msg_t;
  begin
    m := fwd[0];
    fwd_pop();
    if how = 0 then
      rx_receives(m);
    elsif how = 1 then
      -- symbol lost or flit cut short
      lost_since_marker := true;
      balanced := false;
      rx_framing_error();
    elsif m.kind = F_HEAD then
      -- START corrupted, header flit discarded
      rx_framing_error();
      rx_discard();
    else
      -- END corrupted after a good trailer
      rx_receives(m);
      rx_framing_error();
    end;
  end;
end;

rule "noise on the forward wire"
  rx_pkt != R_DISCARD
==>
begin
  rx_framing_error();
end;

-- receiver actions

rule "buffer read"
  occupied > 0
==>
begin
  occupied := occupied - 1;
  assert owed < DEPTH "owed tokens past depth";
  owed := owed + 1;
end;

rule "send TOKEN"
  owed > 0
==>
begin
  bwd_push(B_TOKEN);
  owed := owed - 1;
end;

-- xoff lease

rule "stop request set"
  !stop_req & bwd_kind_count(B_XOFF) + bwd_kind_count(B_XON) < 2
==>
begin
  stop_req := true;
  bwd_push(B_XOFF);
end;

rule "XOFF repeat"
  stop_req & bwd_kind_count(B_XOFF) = 0
==>
begin
  bwd_push(B_XOFF);
end;

rule "stop request clear"
  stop_req & bwd_kind_count(B_XOFF) + bwd_kind_count(B_XON) < 2
==>
begin
  stop_req := false;
  xoff_held := false;
  bwd_push(B_XON);
end;

rule "XOFF lease expiry"
  stopped & bwd_kind_count(B_XOFF) = 0 & (!stop_req | xoff_lost)
==>
begin
  stopped := false;
end;

-- a neighbour reset empties both wires and the buffer
ruleset long: boolean do
  rule "receiver hub reset"
    true
  ==>
  begin
    fwd_clear();
    bwd_clear();
    occupied := 0;
    owed := 0;
    rx_pkt := R_DISCARD;
    stop_req := false;
    xoff_held := false;
    lost_since_marker := true;
    balanced := false;
    if long then
      go_down();
    else
      trigger();
    end;
  end;
end;

invariant "credits never exceed the free slots"
  total() <= DEPTH;

invariant "balanced after a clean resync"
  (balanced & resync != RS_WAIT) -> total() = DEPTH;

invariant "header only between packets"
  remaining = 0 | !abort_owed;

liveness "sender can send again"
  tx_up & credits > 0 & resync != RS_PENDING & !abort_owed & paced() & (remaining > 0 | !stopped);

liveness "credits restored"
  tx_up & balanced & resync = RS_IDLE & total() = DEPTH;
