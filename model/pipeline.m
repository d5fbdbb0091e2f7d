-- one pseudo channel's queue, check-burst cache and in-order read return, cycle by cycle
-- lines 0 and 1 share check group 0, line 2 is in group 1; one cache entry forces evictions

const
  NUM_LINES: 3;
  NUM_WORDS: 2;
  NUM_GROUPS: 2;
  QUEUE_SIZE: 3;
  RETURN_SIZE: 4;
  MAX_REQUESTS: 4;
  MAX_VERSION: 5;

type
  line_t: 0..NUM_LINES - 1;
  word_t: 0..NUM_WORDS - 1;
  group_t: 0..NUM_GROUPS - 1;
  slot_t: 0..QUEUE_SIZE - 1;
  version_t: 0..MAX_VERSION;

  -- WR_WORD writes word 0 whole; WR_PART writes part of word 1 and needs a read-modify-write
  op_t: enum { RD, WR_FULL, WR_WORD, WR_PART };
  phase_t: enum { P_WAIT, P_READING, P_MERGED };

  entry_t: record
    valid: boolean;
    op: op_t;
    line: line_t;
    version: version_t;
    expect: array [word_t] of version_t;
    phase: phase_t;
    pinned: boolean;
    age: 0..MAX_REQUESTS;
  end;

  cache_t: record
    valid: boolean;
    group: group_t;
    pending_fill: boolean;
    pins: 0..QUEUE_SIZE;
    writing_back: boolean;
    byte_valid: array [line_t] of array [word_t] of boolean;
    dirty: array [line_t] of array [word_t] of boolean;
    value: array [line_t] of array [word_t] of version_t;
    back: array [line_t] of array [word_t] of boolean;
  end;

  item_kind_t: enum { I_CHECK, I_DATA };
  item_t: record
    kind: item_kind_t;
    slot: slot_t;
    group: group_t;
    check: array [line_t] of array [word_t] of version_t;
    skip: array [line_t] of array [word_t] of boolean;
    data: array [word_t] of version_t;
  end;

var
  queue: array [slot_t] of entry_t;
  cache: cache_t;
  returns: array [0..RETURN_SIZE - 1] of item_t;
  return_count: 0..RETURN_SIZE;

  memory: array [line_t] of array [word_t] of version_t;
  check: array [line_t] of array [word_t] of version_t;
  golden: array [line_t] of array [word_t] of version_t;

  requests: 0..MAX_REQUESTS;
  next_version: version_t;
  finished: boolean;

function group_of(l: line_t): group_t;
begin
  if l = 2 then
    return 1;
  endif;
  return 0;
end;

function writes(op: op_t; w: word_t): boolean;
begin
  return op = WR_FULL | (op = WR_WORD & w = 0) | (op = WR_PART & w = 1);
end;

-- same-line order: an entry waits for every older entry of its line
function blocked(s: slot_t): boolean;
begin
  for t: slot_t do
    if t != s & queue[t].valid & queue[t].line = queue[s].line & queue[t].age < queue[s].age then
      return true;
    endif;
  endfor;
  return false;
end;

function group_has_queued_write(g: group_t): boolean;
begin
  for t: slot_t do
    if queue[t].valid & queue[t].op != RD & group_of(queue[t].line) = g then
      return true;
    endif;
  endfor;
  return false;
end;

function cache_hit(g: group_t): boolean;
begin
  return cache.valid & cache.group = g;
end;

function cache_free(): boolean;
begin
  return !cache.valid;
end;

procedure cache_allocate(g: group_t; fill: boolean);
begin
  cache.valid := true;
  cache.group := g;
  cache.pending_fill := fill;
  cache.pins := 0;
  cache.writing_back := false;
  for l: line_t do
    for w: word_t do
      cache.byte_valid[l][w] := false;
      cache.dirty[l][w] := false;
      cache.value[l][w] := 0;
      cache.back[l][w] := false;
    endfor;
  endfor;
end;

procedure cache_drop();
begin
  cache.valid := false;
  cache.group := 0;
  cache.pending_fill := false;
  cache.pins := 0;
  cache.writing_back := false;
  for l: line_t do
    for w: word_t do
      cache.byte_valid[l][w] := false;
      cache.dirty[l][w] := false;
      cache.value[l][w] := 0;
      cache.back[l][w] := false;
    endfor;
  endfor;
end;

procedure push_return(var it: item_t);
begin
  assert return_count < RETURN_SIZE "read return overflow";
  returns[return_count] := it;
  return_count := return_count + 1;
end;

procedure retire(s: slot_t);
var rank: 0..MAX_REQUESTS;
begin
  rank := queue[s].age;
  queue[s].valid := false;
  queue[s].op := RD;
  queue[s].line := 0;
  queue[s].version := 0;
  for w: word_t do
    queue[s].expect[w] := 0;
  endfor;
  queue[s].phase := P_WAIT;
  queue[s].pinned := false;
  queue[s].age := 0;
  for t: slot_t do
    if queue[t].valid & queue[t].age > rank then
      queue[t].age := queue[t].age - 1;
    endif;
  endfor;
end;

-- deposit the check bytes of the words a write stores
procedure write_line(s: slot_t);
var l: line_t;
begin
  l := queue[s].line;
  for w: word_t do
    if writes(queue[s].op, w) | (queue[s].op = WR_PART & queue[s].phase = P_MERGED) then
      memory[l][w] := queue[s].expect[w];
      cache.value[l][w] := queue[s].expect[w];
      cache.byte_valid[l][w] := true;
      cache.dirty[l][w] := true;
      cache.back[l][w] := false;
    endif;
  endfor;
end;

startstate
begin
  for s: slot_t do
    queue[s].valid := false;
    queue[s].op := RD;
    queue[s].line := 0;
    queue[s].version := 0;
    for w: word_t do
      queue[s].expect[w] := 0;
    endfor;
    queue[s].phase := P_WAIT;
    queue[s].pinned := false;
    queue[s].age := 0;
  endfor;
  cache_drop();
  for i: 0..RETURN_SIZE - 1 do
    undefine returns[i];
  endfor;
  return_count := 0;
  for l: line_t do
    for w: word_t do
      memory[l][w] := 0;
      check[l][w] := 0;
      golden[l][w] := 0;
    endfor;
  endfor;
  requests := 0;
  next_version := 1;
  finished := false;
end;

-- host inserts a request into a free slot, in insertion order
ruleset s: slot_t; op: op_t; l: line_t do
  rule "insert"
    requests < MAX_REQUESTS & !queue[s].valid &
    forall t: slot_t do t >= s | queue[t].valid endforall
  ==>
  var n: 0..QUEUE_SIZE;
  begin
    n := 0;
    for t: slot_t do
      if queue[t].valid then
        n := n + 1;
      endif;
    endfor;
    queue[s].valid := true;
    queue[s].op := op;
    queue[s].line := l;
    queue[s].phase := P_WAIT;
    queue[s].pinned := false;
    queue[s].age := n;
    if op = RD then
      queue[s].version := 0;
      for w: word_t do
        queue[s].expect[w] := golden[l][w];
      endfor;
    else
      queue[s].version := next_version;
      for w: word_t do
        if writes(op, w) then
          golden[l][w] := next_version;
        endif;
        queue[s].expect[w] := golden[l][w];
      endfor;
      next_version := next_version + 1;
    endif;
    requests := requests + 1;
  end;
endruleset;

-- a read, or the read half of a read-modify-write, pins its check burst
ruleset s: slot_t do
  rule "pin"
    queue[s].valid & (queue[s].op = RD | queue[s].op = WR_PART) & queue[s].phase = P_WAIT &
    !queue[s].pinned & !blocked(s) &
    (cache_hit(group_of(queue[s].line)) | cache_free()) &
    return_count < RETURN_SIZE - 1
  ==>
  var
    it: item_t;
    fill: boolean;
  begin
    fill := false;
    if !cache_hit(group_of(queue[s].line)) then
      cache_allocate(group_of(queue[s].line), true);
      fill := true;
    elsif !cache.pending_fill &
          exists w: word_t do !cache.byte_valid[queue[s].line][w] endexists then
      -- a hit on bytes that only a write allocated still needs a fill
      cache.pending_fill := true;
      fill := true;
    endif;
    if fill then
      it.kind := I_CHECK;
      it.slot := s;
      it.group := group_of(queue[s].line);
      it.check := check;
      it.skip := cache.dirty;
      undefine it.data;
      push_return(it);
    endif;
    cache.pins := cache.pins + 1;
    queue[s].pinned := true;
  end;
endruleset;

-- the data burst of a pinned read
ruleset s: slot_t do
  rule "read data"
    queue[s].valid & queue[s].pinned & queue[s].phase = P_WAIT & return_count < RETURN_SIZE
  ==>
  var it: item_t;
  begin
    it.kind := I_DATA;
    it.slot := s;
    it.group := group_of(queue[s].line);
    undefine it.check;
    undefine it.skip;
    it.data := memory[queue[s].line];
    push_return(it);
    queue[s].phase := P_READING;
  end;
endruleset;

-- a write stores its words and deposits their check bytes
ruleset s: slot_t do
  rule "write"
    queue[s].valid & (queue[s].op = WR_FULL | queue[s].op = WR_WORD |
                      (queue[s].op = WR_PART & queue[s].phase = P_MERGED)) &
    !blocked(s) &
    (cache_hit(group_of(queue[s].line)) | cache_free())
  ==>
  begin
    if !cache_hit(group_of(queue[s].line)) then
      cache_allocate(group_of(queue[s].line), false);
    endif;
    write_line(s);
    retire(s);
  end;
endruleset;

-- the in-order return path delivers its oldest burst
rule "return"
  return_count > 0
==>
var
  it: item_t;
  l: line_t;
  s: slot_t;
begin
  it := returns[0];
  for i: 0..RETURN_SIZE - 2 do
    returns[i] := returns[i + 1];
  endfor;
  undefine returns[RETURN_SIZE - 1];
  return_count := return_count - 1;

  if it.kind = I_CHECK then
    assert cache.valid & cache.group = it.group & cache.pending_fill "fill without its entry";
    for fl: line_t do
      if group_of(fl) = it.group then
        for w: word_t do
          -- a byte dirty at the fill's issue may have been written back since
          if !cache.dirty[fl][w] & !it.skip[fl][w] then
            cache.value[fl][w] := it.check[fl][w];
            cache.byte_valid[fl][w] := true;
          endif;
        endfor;
      endif;
    endfor;
    cache.pending_fill := false;
  else
    s := it.slot;
    l := queue[s].line;
    assert queue[s].valid & queue[s].phase = P_READING "data for no reading entry";
    assert cache.valid & cache.group = group_of(l) "decode without its check burst";
    for w: word_t do
      assert cache.byte_valid[l][w] "decode against an invalid check byte";
      assert cache.value[l][w] = it.data[w] "false uncorrectable error";
      if queue[s].op = RD | !writes(queue[s].op, w) then
        assert it.data[w] = queue[s].expect[w] "read returned stale data";
      endif;
    endfor;
    cache.pins := cache.pins - 1;
    queue[s].pinned := false;
    if queue[s].op = RD then
      retire(s);
    else
      queue[s].phase := P_MERGED;
    endif;
  endif;
end;

-- a write-back entry is queued once the group has no queued write, or to make room
rule "write back"
  cache.valid & !cache.writing_back & !cache.pending_fill &
  exists l: line_t do exists w: word_t do cache.dirty[l][w] endexists endexists &
  (!group_has_queued_write(cache.group) |
   exists t: slot_t do queue[t].valid & group_of(queue[t].line) != cache.group endexists)
==>
begin
  for l: line_t do
    for w: word_t do
      cache.back[l][w] := cache.dirty[l][w];
    endfor;
  endfor;
  cache.writing_back := true;
end;

-- the write-back issues and is acknowledged; bytes written again since stay dirty
rule "write back done"
  cache.valid & cache.writing_back
==>
begin
  for l: line_t do
    for w: word_t do
      if cache.back[l][w] then
        check[l][w] := cache.value[l][w];
        cache.dirty[l][w] := false;
        cache.back[l][w] := false;
      endif;
    endfor;
  endfor;
  cache.writing_back := false;
end;

-- a clean, unpinned entry can be dropped to make room
rule "evict"
  cache.valid & !cache.writing_back & !cache.pending_fill & cache.pins = 0 &
  forall l: line_t do forall w: word_t do !cache.dirty[l][w] endforall endforall &
  exists t: slot_t do queue[t].valid & group_of(queue[t].line) != cache.group endexists
==>
begin
  cache_drop();
end;

rule "done"
  requests = MAX_REQUESTS & return_count = 0 &
  forall t: slot_t do !queue[t].valid endforall
==>
begin
  finished := !finished;
end;

invariant "every dirty byte holds the newest value"
  cache.valid ->
    forall l: line_t do forall w: word_t do
      cache.dirty[l][w] -> cache.value[l][w] = memory[l][w]
    endforall endforall;

invariant "a clean valid byte matches the device"
  (cache.valid & !cache.pending_fill) ->
    forall l: line_t do forall w: word_t do
      (group_of(l) = cache.group & cache.byte_valid[l][w] & !cache.dirty[l][w]) -> cache.value[l][w] = check[l][w]
    endforall endforall;

invariant "no check byte is lost when the entry is gone"
  forall l: line_t do forall w: word_t do
    (!cache.valid | cache.group != group_of(l)) -> check[l][w] = memory[l][w]
  endforall endforall;
