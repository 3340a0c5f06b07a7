const
  NumLines: 2;
  NumAddrs: 3;
  MaxCount: 2;
  MaxIncr: 5;
  ListDepth: 2;
  MaxErrors: 2;
  MaxTokens: 2;

type
  line_t: 0..NumLines-1;
  addr_t: 0..NumAddrs-1;
  count_t: 0..MaxCount;
  incr_t: 0..MaxIncr;
  slot_t: 0..ListDepth-1;
  fill_t: 0..ListDepth;
  epoch_t: 0..1;
  state_t: enum { Invalid, Filling, Resident };

  line_rec: record
    state: state_t;
    tag: addr_t;
    data: count_t;
    unwritten: incr_t;
    ar_sent: boolean;
    write_busy: boolean;
    frame: array [epoch_t] of boolean;
    drain: boolean;
  end;

  pending_rec: record
    addr: addr_t;
    carry: incr_t;
    owned: boolean;
    line: line_t;
    frame: array [epoch_t] of boolean;
    drain: boolean;
  end;

  ar_rec: record
    valid: boolean;
    addr: addr_t;
  end;

  r_rec: record
    valid: boolean;
    data: count_t;
    failed: boolean;
  end;

  write_rec: record
    addr: addr_t;
    data: count_t;
  end;

var
  lines: array [line_t] of line_rec;
  pending: array [slot_t] of pending_rec;
  pending_count: fill_t;

  -- read requests and responses are keyed by id, which is the line
  ar: array [line_t] of ar_rec;
  r: array [line_t] of r_rec;

  -- one id for writes, so writes and their responses stay in order
  writes: array [slot_t] of write_rec;
  write_count: fill_t;
  b: array [slot_t] of boolean;
  b_count: fill_t;

  memory: array [addr_t] of count_t;
  epoch: epoch_t;
  draining: boolean;
  tokens_left: 0..MaxTokens;

  -- ghost accounting
  issued: array [addr_t] of incr_t;
  lost: array [addr_t] of incr_t;
  issued_new: array [addr_t] of boolean;
  incr_left: incr_t;
  errors_left: 0..MaxErrors;
  resting: boolean;

function sat_add(a: count_t; n: incr_t): count_t;
begin
  if a + n > MaxCount then
    return MaxCount;
  else
    return a + n;
  endif;
end;

function expected(a: addr_t): count_t;
begin
  return sat_add(0, issued[a] - lost[a]);
end;

function holder(a: addr_t): boolean;
begin
  for l: line_t do
    if lines[l].state != Invalid & lines[l].tag = a then
      return true;
    endif;
  endfor;
  return false;
end;

function write_pending(a: addr_t): boolean;
begin
  for s: slot_t do
    if s < pending_count & pending[s].addr = a then
      return true;
    endif;
  endfor;
  return false;
end;

procedure clear_line(l: line_t);
begin
  lines[l].state := Invalid;
  undefine lines[l].tag;
  undefine lines[l].data;
  lines[l].unwritten := 0;
  lines[l].ar_sent := false;
  lines[l].write_busy := false;
  lines[l].frame[0] := false;
  lines[l].frame[1] := false;
  lines[l].drain := false;
end;

procedure push_write(a: addr_t; d: count_t; carry: incr_t; owned: boolean; l: line_t);
begin
  assert pending_count < ListDepth "pending-write list overflow";
  assert write_count < ListDepth "write queue overflow";
  pending[pending_count].addr := a;
  pending[pending_count].carry := carry;
  pending[pending_count].owned := owned;
  pending[pending_count].line := l;
  pending[pending_count].frame := lines[l].frame;
  pending[pending_count].drain := lines[l].drain;
  pending_count := pending_count + 1;
  writes[write_count].addr := a;
  writes[write_count].data := d;
  write_count := write_count + 1;
end;

procedure add_lost(a: addr_t; n: incr_t);
begin
  assert lost[a] + n <= issued[a] "lost more than issued";
  lost[a] := lost[a] + n;
end;

procedure pop_pending();
begin
  for s: slot_t do
    if s + 1 < pending_count then
      pending[s] := pending[s + 1];
    endif;
  endfor;
  pending_count := pending_count - 1;
  undefine pending[pending_count];
end;

startstate
begin
  for l: line_t do
    clear_line(l);
    undefine ar[l].addr;
    ar[l].valid := false;
    undefine r[l].data;
    undefine r[l].failed;
    r[l].valid := false;
  endfor;
  undefine pending;
  pending_count := 0;
  undefine writes;
  write_count := 0;
  undefine b;
  b_count := 0;
  for a: addr_t do
    memory[a] := 0;
    issued[a] := 0;
    lost[a] := 0;
    issued_new[a] := false;
  endfor;
  epoch := 0;
  draining := false;
  tokens_left := MaxTokens;
  incr_left := MaxIncr;
  errors_left := MaxErrors;
  resting := false;
end;

-- increments, and for a miss the victim. Any line that qualifies may be taken, which covers the
-- order of the design and its choice made a cycle ahead.
ruleset a: addr_t; victim: line_t do
  rule "increment"
    incr_left > 0
  ==>
  var hit: boolean;
  begin
    hit := false;
    for l: line_t do
      if lines[l].state != Invalid & lines[l].tag = a then
        -- a line being drained takes no increment until it is invalidated
        if lines[l].drain | victim != 0 then
          return;
        endif;
        hit := true;
        lines[l].data := sat_add(lines[l].data, 1);
        lines[l].unwritten := lines[l].unwritten + 1;
        lines[l].frame[epoch] := true;
      endif;
    endfor;

    if !hit then
      -- filling and drained lines stay, and so does a dirty line with its write outstanding
      if lines[victim].state = Filling | lines[victim].drain
         | (lines[victim].write_busy & lines[victim].unwritten > 0) then
        return;
      endif;
      if lines[victim].state = Resident & lines[victim].unwritten > 0 then
        if pending_count = ListDepth | write_count = ListDepth then
          return;
        endif;
        push_write(lines[victim].tag, lines[victim].data,
                   lines[victim].unwritten, false, victim);
      endif;
      -- a clean line may leave with its write outstanding, which then has no owner
      if lines[victim].write_busy then
        for s: slot_t do
          if s < pending_count & pending[s].owned & pending[s].line = victim then
            pending[s].owned := false;
          endif;
        endfor;
      endif;
      clear_line(victim);
      lines[victim].state := Filling;
      lines[victim].tag := a;
      lines[victim].data := 1;
      lines[victim].unwritten := 1;
      lines[victim].frame[epoch] := true;
    endif;

    issued[a] := issued[a] + 1;
    if draining then
      issued_new[a] := true;
    endif;
    incr_left := incr_left - 1;
  end;
endruleset;

-- fills
ruleset l: line_t do
  rule "issue fill"
    lines[l].state = Filling & !lines[l].ar_sent & !write_pending(lines[l].tag)
  ==>
  begin
    assert !ar[l].valid & !r[l].valid "second read with one id";
    ar[l].valid := true;
    ar[l].addr := lines[l].tag;
    lines[l].ar_sent := true;
  end;

  ruleset fail: boolean do
    rule "memory answers read"
      ar[l].valid & (!fail | errors_left > 0)
    ==>
    begin
      r[l].valid := true;
      r[l].failed := fail;
      if fail then
        errors_left := errors_left - 1;
        undefine r[l].data;
      else
        r[l].data := memory[ar[l].addr];
      endif;
      ar[l].valid := false;
      undefine ar[l].addr;
    end;
  endruleset;

  rule "fill returns"
    r[l].valid
  ==>
  begin
    assert lines[l].state = Filling & lines[l].ar_sent "unexpected read data";
    if r[l].failed then
      add_lost(lines[l].tag, lines[l].unwritten);
      clear_line(l);
    else
      lines[l].data := sat_add(r[l].data, lines[l].data);
      lines[l].state := Resident;
      lines[l].ar_sent := false;
    endif;
    r[l].valid := false;
    undefine r[l].data;
    undefine r[l].failed;
  end;

  -- the age is free, so the write may happen at any time after the fill
  rule "write back"
    lines[l].state = Resident & lines[l].unwritten > 0 & !lines[l].write_busy
    & pending_count < ListDepth & write_count < ListDepth
  ==>
  begin
    push_write(lines[l].tag, lines[l].data, lines[l].unwritten, true, l);
    lines[l].unwritten := 0;
    lines[l].write_busy := true;
  end;

  rule "drain invalidates"
    lines[l].drain & lines[l].state = Resident & lines[l].unwritten = 0
    & !lines[l].write_busy
  ==>
  begin
    clear_line(l);
  end;
endruleset;

-- writes
ruleset fail: boolean do
  rule "memory takes write"
    write_count > 0 & b_count < ListDepth & (!fail | errors_left > 0)
  ==>
  begin
    if fail then
      errors_left := errors_left - 1;
    else
      memory[writes[0].addr] := writes[0].data;
    endif;
    b[b_count] := fail;
    b_count := b_count + 1;
    for s: slot_t do
      if s + 1 < write_count then
        writes[s] := writes[s + 1];
      endif;
    endfor;
    write_count := write_count - 1;
    undefine writes[write_count];
  end;
endruleset;

rule "write response"
  b_count > 0
==>
var l: line_t;
begin
  assert pending_count > 0 "response with no write";
  if pending[0].owned then
    l := pending[0].line;
    assert lines[l].state = Resident & lines[l].tag = pending[0].addr
           & lines[l].write_busy "owner lost its line";
  endif;
  if b[0] then
    add_lost(pending[0].addr, pending[0].carry);
    if pending[0].owned then
      -- the line counts the failed increments, so it is dropped with them
      add_lost(pending[0].addr, lines[l].unwritten);
      clear_line(l);
    endif;
  elsif pending[0].owned then
    lines[l].write_busy := false;
  endif;
  pop_pending();
  for s: slot_t do
    if s + 1 < b_count then
      b[s] := b[s + 1];
    endif;
  endfor;
  b_count := b_count - 1;
  undefine b[b_count];
end;

-- frame switch
ruleset new_frame: boolean do
  rule "token"
    tokens_left > 0 & !draining
  ==>
  begin
    if new_frame then
      for l: line_t do
        if lines[l].state != Invalid & lines[l].frame[epoch] then
          lines[l].drain := true;
        endif;
      endfor;
      -- evicted lines of the closed frame are still on their way to memory
      for s: slot_t do
        if s < pending_count & pending[s].frame[epoch] then
          pending[s].drain := true;
        endif;
      endfor;
      draining := true;
    else
      for l: line_t do
        if lines[l].frame[epoch] then
          lines[l].frame[1 - epoch] := true;
          lines[l].frame[epoch] := false;
        endif;
      endfor;
      for s: slot_t do
        if s < pending_count & pending[s].frame[epoch] then
          pending[s].frame[1 - epoch] := true;
          pending[s].frame[epoch] := false;
        endif;
      endfor;
    endif;
    epoch := 1 - epoch;
    tokens_left := tokens_left - 1;
  end;
endruleset;

rule "frame done"
  draining & forall l: line_t do !lines[l].drain endforall
  & forall s: slot_t do s >= pending_count | !pending[s].drain endforall
==>
begin
  -- buffers used only by the closed frame are complete in memory
  for a: addr_t do
    if !issued_new[a] then
      assert !holder(a) "closed frame still cached";
      assert !write_pending(a) "closed frame write outstanding";
      assert memory[a] = expected(a) "closed frame count wrong";
      -- software clears the buffer for reuse
      memory[a] := 0;
      issued[a] := 0;
      lost[a] := 0;
    endif;
    issued_new[a] := false;
  endfor;
  draining := false;
end;

-- the finished system rests here; the flag changes so that this is no deadlock
rule "quiet"
  incr_left = 0 & tokens_left = 0 & !draining & pending_count = 0
  & write_count = 0 & b_count = 0
  & forall l: line_t do lines[l].state != Filling & lines[l].unwritten = 0 endforall
==>
begin
  resting := !resting;
end;

-- ownership
invariant "one line per address"
  forall i: line_t do forall j: line_t do
    (i != j & lines[i].state != Invalid & lines[j].state != Invalid)
    -> lines[i].tag != lines[j].tag
  endforall endforall;

-- order
invariant "no fill while the address has a write outstanding"
  forall l: line_t do
    ar[l].valid -> !write_pending(ar[l].addr)
  endforall;

invariant "at most one write per address in flight"
  forall i: slot_t do forall j: slot_t do
    (i < j & j < pending_count) -> pending[i].addr != pending[j].addr
  endforall endforall;

-- data
invariant "resident clean line matches memory"
  forall l: line_t do
    (lines[l].state = Resident & lines[l].unwritten = 0 & !lines[l].write_busy)
    -> lines[l].data = memory[lines[l].tag]
  endforall;

invariant "memory holds every counted increment when quiet"
  (write_count = 0 & b_count = 0 & pending_count = 0
   & forall l: line_t do lines[l].state != Filling & lines[l].unwritten = 0 endforall)
  -> forall a: addr_t do memory[a] = expected(a) endforall;

invariant "resident line holds memory plus its increments"
  forall l: line_t do
    (lines[l].state = Resident & !lines[l].write_busy
     & !write_pending(lines[l].tag))
    -> lines[l].data = sat_add(memory[lines[l].tag], lines[l].unwritten)
  endforall;

invariant "fill limit and list bounds"
  pending_count <= ListDepth & write_count <= pending_count
  & b_count <= pending_count & write_count + b_count <= pending_count;
