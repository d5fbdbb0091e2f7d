-- command-parity replay of one pseudo channel, one command per cycle

const
  NUM_CMDS: 6;
  NUM_BANKS: 2;
  NUM_ROWS: 2;
  PAR_LAT: 2;
  MAX_ERRORS: 2;

type
  cmd_index_t: 0..NUM_CMDS;
  bank_t: 0..NUM_BANKS - 1;
  row_t: 0..NUM_ROWS - 1;
  op_t: enum { OP_NOP, OP_ACT, OP_PRE, OP_PREA, OP_RD, OP_WR };
  mode_t: enum { M_NORMAL, M_CLEAR, M_PREA, M_REOPEN, M_REPLAY };

  -- index NUM_CMDS marks a command of the recovery itself
  cmd_t: record
    op: op_t;
    bank: bank_t;
    row: row_t;
    index: cmd_index_t;
  end;

  open_t: record
    valid: boolean;
    row: row_t;
  end;

  slot_t: record
    valid: boolean;
    cmd: cmd_t;
    failed: boolean;
    epoch: boolean;
  end;

var
  program: array [0..NUM_CMDS - 1] of cmd_t;

  -- controller
  mode: mode_t;
  next_issue: cmd_index_t;
  unacked: array [0..NUM_CMDS - 1] of cmd_t;
  unacked_count: 0..NUM_CMDS;
  replay_pos: 0..NUM_CMDS;
  reopen_bank: 0..NUM_BANKS;
  acked_open: array [bank_t] of open_t;
  epoch: boolean;
  errors: 0..MAX_ERRORS;

  -- parity reports in flight, slot 0 is reported next
  pipe: array [0..PAR_LAT - 1] of slot_t;

  -- device
  ignoring: boolean;
  device_open: array [bank_t] of open_t;
  executed: cmd_index_t;
  writes_done: array [0..NUM_CMDS - 1] of 0..2;
  finished: boolean;

procedure make_cmd(var c: cmd_t; op: op_t; b: bank_t; r: row_t; i: cmd_index_t);
begin
  c.op := op;
  c.bank := b;
  c.row := r;
  c.index := i;
end;

-- device executes one command, or ignores it after a parity error
procedure execute(c: cmd_t; fail: boolean);
begin
  if c.op = OP_NOP then
    return;
  endif;
  if ignoring then
    return;
  endif;
  if fail then
    ignoring := true;
    return;
  endif;

  switch c.op
  case OP_ACT:
    assert !device_open[c.bank].valid "ACT to an open bank";
    device_open[c.bank].valid := true;
    device_open[c.bank].row := c.row;
  case OP_PRE:
    device_open[c.bank].valid := false;
  case OP_PREA:
    for b: bank_t do
      device_open[b].valid := false;
    endfor;
  case OP_RD, OP_WR:
    assert device_open[c.bank].valid & device_open[c.bank].row = c.row
      "column command to a closed bank or another row";
  endswitch;

  if c.index != NUM_CMDS then
    assert c.index = executed "program command executed out of order or twice";
    executed := executed + 1;
    if c.op = OP_WR then
      writes_done[c.index] := writes_done[c.index] + 1;
      assert writes_done[c.index] = 1 "write executed twice";
    endif;
  endif;
end;

-- a clean report acknowledges the reported cycle's program command
procedure acknowledge(c: cmd_t);
begin
  if c.index = NUM_CMDS | c.op = OP_NOP then
    return;
  endif;
  assert unacked_count > 0 & unacked[0].index = c.index "acknowledged command is not the oldest";
  for i: 0..NUM_CMDS - 2 do
    unacked[i] := unacked[i + 1];
  endfor;
  undefine unacked[NUM_CMDS - 1];
  unacked_count := unacked_count - 1;
  if replay_pos > 0 then
    replay_pos := replay_pos - 1;
  endif;

  switch c.op
  case OP_ACT:
    acked_open[c.bank].valid := true;
    acked_open[c.bank].row := c.row;
  case OP_PRE:
    acked_open[c.bank].valid := false;
    undefine acked_open[c.bank].row;
  case OP_PREA:
    for b: bank_t do
      acked_open[b].valid := false;
      undefine acked_open[b].row;
    endfor;
  else
  endswitch;
end;

startstate
begin
  make_cmd(program[0], OP_ACT, 0, 0, 0);
  make_cmd(program[1], OP_WR, 0, 0, 1);
  make_cmd(program[2], OP_ACT, 1, 1, 2);
  make_cmd(program[3], OP_WR, 1, 1, 3);
  make_cmd(program[4], OP_PRE, 0, 0, 4);
  make_cmd(program[5], OP_RD, 1, 1, 5);

  mode := M_NORMAL;
  next_issue := 0;
  undefine unacked;
  unacked_count := 0;
  replay_pos := 0;
  reopen_bank := 0;
  for b: bank_t do
    acked_open[b].valid := false;
    undefine acked_open[b].row;
    device_open[b].valid := false;
    undefine device_open[b].row;
  endfor;
  epoch := false;
  errors := 0;
  for i: 0..PAR_LAT - 1 do
    pipe[i].valid := false;
    undefine pipe[i].cmd;
    pipe[i].failed := false;
    pipe[i].epoch := false;
  endfor;
  ignoring := false;
  executed := 0;
  finished := false;
  for i: 0..NUM_CMDS - 1 do
    writes_done[i] := 0;
  endfor;
end;

-- one controller cycle: take the report that is due, choose a command, send it
ruleset idle: boolean; fail: boolean do
  rule "cycle"
    (!fail | errors < MAX_ERRORS) &
    !(next_issue = NUM_CMDS & unacked_count = 0 & mode = M_NORMAL & !pipe[0].valid & !pipe[1].valid)
  ==>
  var
    report: slot_t;
    c: cmd_t;
    pulse_clear: boolean;
  begin
    -- report of the cycle PAR_LAT ago
    report := pipe[0];
    for i: 0..PAR_LAT - 2 do
      pipe[i] := pipe[i + 1];
    endfor;

    if report.valid & report.epoch = epoch & mode != M_CLEAR then
      if report.failed then
        mode := M_CLEAR;
      else
        acknowledge(report.cmd);
      endif;
    endif;

    -- choose this cycle's command
    make_cmd(c, OP_NOP, 0, 0, NUM_CMDS);
    pulse_clear := false;
    switch mode
    case M_CLEAR:
      pulse_clear := true;
      mode := M_PREA;
    case M_PREA:
      make_cmd(c, OP_PREA, 0, 0, NUM_CMDS);
      reopen_bank := 0;
      mode := M_REOPEN;
    case M_REOPEN:
      while reopen_bank < NUM_BANKS & !acked_open[reopen_bank].valid do
        reopen_bank := reopen_bank + 1;
      endwhile;
      if reopen_bank < NUM_BANKS then
        make_cmd(c, OP_ACT, reopen_bank, acked_open[reopen_bank].row, NUM_CMDS);
        reopen_bank := reopen_bank + 1;
      else
        replay_pos := 0;
        mode := M_REPLAY;
      endif;
    case M_REPLAY:
      if replay_pos < unacked_count then
        c := unacked[replay_pos];
        replay_pos := replay_pos + 1;
      else
        mode := M_NORMAL;
      endif;
    case M_NORMAL:
      if !idle & next_issue < NUM_CMDS & unacked_count < NUM_CMDS then
        c := program[next_issue];
        unacked[unacked_count] := c;
        unacked_count := unacked_count + 1;
        replay_pos := unacked_count;
        next_issue := next_issue + 1;
      endif;
    endswitch;

    -- the clear pulse opens a new epoch; older reports acknowledge nothing
    if pulse_clear then
      ignoring := false;
      epoch := !epoch;
    endif;

    pipe[PAR_LAT - 1].valid := c.op != OP_NOP;
    pipe[PAR_LAT - 1].cmd := c;
    pipe[PAR_LAT - 1].failed := fail & c.op != OP_NOP;
    pipe[PAR_LAT - 1].epoch := epoch;
    if !pipe[PAR_LAT - 1].valid then
      undefine pipe[PAR_LAT - 1].cmd;
      pipe[PAR_LAT - 1].failed := false;
      pipe[PAR_LAT - 1].epoch := false;
    endif;
    if fail & c.op != OP_NOP then
      errors := errors + 1;
    endif;
    execute(c, fail & c.op != OP_NOP);
  end;
endruleset;

-- the run is over; the toggle keeps the final state from counting as a deadlock
rule "done"
  next_issue = NUM_CMDS & unacked_count = 0 & mode = M_NORMAL & !pipe[0].valid & !pipe[1].valid
==>
begin
  finished := !finished;
end;

invariant "every program command executed once, in order, when done"
  (next_issue = NUM_CMDS & unacked_count = 0 & mode = M_NORMAL & !pipe[0].valid & !pipe[1].valid)
  -> executed = NUM_CMDS;

invariant "an acknowledged command was executed"
  forall i: 0..NUM_CMDS - 1 do
    (i < next_issue & (unacked_count = 0 | unacked[0].index > i)) -> executed > i
  endforall;
