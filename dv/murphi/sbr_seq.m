-- sequence numbers and replay of state-changing commands between a tester and one hub

const
  SEQ_MOD: 4;
  CMD_MAX: 3;
  RSP_MAX: 3;
  -- clear only to show the counterexample that the replay-valid bit removes
  REPLAY_BIT: true;
  -- the expected value wraps from its top value to 1, so 0 only follows a reset
  SKIP_ZERO: true;

type
  seq_t: 0..SEQ_MOD-1;
  -- identity of one operation of the tester, kept across its retries and reissues
  op_t: 0..3;
  exec_t: 0..4;
  code_t: enum { OK, SEQ_ERR };

  cmd_t: record
    seq: seq_t;
    op: op_t;
  end;

  rsp_t: record
    seq: seq_t;
    code: code_t;
    detail: seq_t;
    ran: exec_t;
    blind: boolean;
  end;

var
  cmd: array [0..CMD_MAX-1] of cmd_t;
  cmd_count: 0..CMD_MAX;
  rsp: array [0..RSP_MAX-1] of rsp_t;
  rsp_count: 0..RSP_MAX;

  -- hub
  expected: seq_t;
  last: seq_t;
  replay_valid: boolean;
  cached: exec_t;

  -- tester
  op: op_t;
  tester_seq: seq_t;
  waiting: boolean;

  -- checker state
  ran_valid: boolean;
  ran_op: op_t;
  first_done: boolean;
  confirmed: boolean;
  unnoticed: boolean;
  progress: boolean;

function next(s: seq_t): seq_t;
begin
  if s = SEQ_MOD - 1 then
    if SKIP_ZERO then
      return 1;
    else
      return 0;
    end;
  end;
  return s + 1;
end;

function is_replay(s: seq_t): boolean;
begin
  if REPLAY_BIT then
    return replay_valid & s = last;
  else
    -- without the bit the previous value is taken from the expected one
    if expected = 0 then
      return s = SEQ_MOD - 1;
    else
      return s = expected - 1;
    end;
  end;
end;

procedure cmd_push(s: seq_t; o: op_t);
begin
  assert cmd_count < CMD_MAX "command wire model too short";
  cmd[cmd_count].seq := s;
  cmd[cmd_count].op := o;
  cmd_count := cmd_count + 1;
end;

procedure cmd_pop();
begin
  for i: 0..CMD_MAX-2 do
    if i + 1 < cmd_count then
      cmd[i] := cmd[i+1];
    end;
  end;
  cmd_count := cmd_count - 1;
  undefine cmd[cmd_count];
end;

procedure rsp_push(s: seq_t; code: code_t);
begin
  assert rsp_count < RSP_MAX "response wire model too short";
  rsp[rsp_count].seq := s;
  rsp[rsp_count].code := code;
  rsp[rsp_count].blind := unnoticed;
  rsp_count := rsp_count + 1;
end;

procedure rsp_pop();
begin
  for i: 0..RSP_MAX-2 do
    if i + 1 < rsp_count then
      rsp[i] := rsp[i+1];
    end;
  end;
  rsp_count := rsp_count - 1;
  undefine rsp[rsp_count];
end;

startstate
begin
  for i: 0..CMD_MAX-1 do
    undefine cmd[i];
  end;
  cmd_count := 0;
  for i: 0..RSP_MAX-1 do
    undefine rsp[i];
  end;
  rsp_count := 0;
  expected := 0;
  undefine last;
  replay_valid := false;
  cached := 4;
  op := 0;
  tester_seq := 0;
  waiting := false;
  ran_valid := false;
  undefine ran_op;
  first_done := false;
  confirmed := false;
  unnoticed := false;
  progress := false;
end;

-- tester

rule "issue"
  !waiting & cmd_count < CMD_MAX
==>
begin
  cmd_push(tester_seq, op);
  waiting := true;
  progress := false;
end;

rule "retry on timeout"
  waiting & cmd_count < CMD_MAX
==>
begin
  cmd_push(tester_seq, op);
end;

ruleset lose: boolean do
  rule "response arrives"
    rsp_count > 0 & cmd_count < CMD_MAX
  ==>
  var r: rsp_t;
  begin
    r := rsp[0];
    rsp_pop();
    if !lose & waiting & r.seq = tester_seq then
      if r.code = OK then
        assert r.ran = op "answered as executed without having run";
        assert !r.blind "a hub reset undid confirmed commands unnoticed";
        -- a stale copy of the first operation after a reset may run it again
        -- after a later reset, which restores all that reset undid
        if first_done then
          confirmed := true;
        end;
        first_done := true;
        progress := true;
        waiting := false;
        op := (op + 1) % 4;
        tester_seq := next(tester_seq);
      else
        -- the hub was reset: take its expected value and send the operation again
        tester_seq := r.detail;
        first_done := false;
        confirmed := false;
        unnoticed := false;
        cmd_push(tester_seq, op);
      end;
    end;
  end;
end;

-- hub

ruleset drop: boolean do
  rule "command arrives"
    cmd_count > 0 & (drop | rsp_count < RSP_MAX)
  ==>
  var c: cmd_t;
  begin
    c := cmd[0];
    cmd_pop();
    -- a dropped command failed its CRC and gets no response
    if !drop then
      if c.seq = expected then
        assert !(ran_valid & ran_op = c.op) "command executed twice";
        ran_valid := true;
        ran_op := c.op;
        last := expected;
        expected := next(expected);
        replay_valid := true;
        cached := c.op;
        rsp_push(c.seq, OK);
        rsp[rsp_count-1].ran := c.op;
      elsif is_replay(c.seq) then
        rsp_push(c.seq, OK);
        rsp[rsp_count-1].ran := cached;
      else
        rsp_push(c.seq, SEQ_ERR);
        rsp[rsp_count-1].detail := expected;
      end;
    end;
  end;
end;

rule "hub reset"
  expected != 0 | replay_valid
==>
begin
  expected := 0;
  undefine last;
  replay_valid := false;
  cached := 4;
  ran_valid := false;
  undefine ran_op;
  if confirmed then
    unnoticed := true;
  end;
end;

liveness "tester makes progress"
  progress;
