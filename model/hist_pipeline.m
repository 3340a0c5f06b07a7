const
  NumLines: 2;
  NumAddrs: 3;
  MaxCount: 2;
  MaxIncr: 4;
  MaxFills: 1;
  ListDepth: 2;
  QueueDepth: 2;
  MaxErrors: 1;
  MaxTokens: 2;

type
  line_t: 0..NumLines-1;
  addr_t: 0..NumAddrs-1;
  count_t: 0..MaxCount;
  incr_t: 0..MaxIncr;
  slot_t: 0..ListDepth-1;
  list_fill_t: 0..ListDepth;
  queue_t: 0..QueueDepth-1;
  queue_fill_t: 0..QueueDepth;
  fifo_t: 0..NumLines-1;
  fifo_fill_t: 0..NumLines;
  epoch_t: 0..1;
  op_t: enum { OpIncr, OpAlloc, OpMerge, OpWrite };
  line_set: array [line_t] of boolean;
  kind_t: enum { KindIncr, KindToken };

  item_rec: record
    kind: kind_t;
    addr: addr_t;
    epoch: epoch_t;
    new_frame: boolean;
  end;

  line_rec: record
    valid: boolean;
    filling: boolean;
    tag: addr_t;
    unwritten: incr_t;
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

  write_rec: record
    addr: addr_t;
    data: count_t;
  end;

  response_rec: record
    valid: boolean;
    data: count_t;
    failed: boolean;
  end;

var
  -- compare stage
  c_valid: boolean;
  c_item: item_rec;

  -- decide stage with the hit vector and the allocation made beside it
  d_valid: boolean;
  d_item: item_rec;
  d_hit: array [line_t] of boolean;
  d_alloc_valid: boolean;
  d_alloc_line: line_t;
  d_same: boolean;

  -- execute stage
  e_valid: boolean;
  e_op: op_t;
  e_line: line_t;
  e_addr: addr_t;
  e_fill: count_t;
  e_push: boolean;
  e_push_addr: addr_t;

  -- line data array with its read register and bypass
  ram: array [line_t] of count_t;
  read_q: count_t;
  bypass_valid: boolean;
  bypass_line: line_t;
  bypass_data: count_t;

  lines: array [line_t] of line_rec;
  fill_fifo: array [fifo_t] of line_t;
  fill_fifo_count: fifo_fill_t;
  fill_count: 0..NumLines;
  pending: array [slot_t] of pending_rec;
  pending_count: list_fill_t;
  queue: array [queue_t] of write_rec;
  queue_count: queue_fill_t;
  draining: boolean;
  ar_valid: boolean;
  ar_line: line_t;

  -- write-back and victims chosen a cycle ahead
  write_found: boolean;
  write_line: line_t;
  victim_found: boolean;
  first_victim: line_t;
  second_victim: line_t;
  victim_pointer: line_t;

  -- memory side
  ar_out: array [line_t] of boolean;
  ar_addr: array [line_t] of addr_t;
  r_pool: array [line_t] of response_rec;
  r_in: response_rec;
  r_in_line: line_t;
  b_queue: array [queue_t] of boolean;
  b_count: queue_fill_t;
  b_in_valid: boolean;
  b_in_failed: boolean;
  memory: array [addr_t] of count_t;

  -- source and ghost accounting
  source_epoch: epoch_t;
  tokens_left: 0..MaxTokens;
  closing: boolean;
  awaiting: boolean;
  incr_left: incr_t;
  errors_left: 0..MaxErrors;
  resting: boolean;

  -- true: a dirty line is due at once; false: only drains and evictions write
  age_due: boolean;
  issued: array [addr_t] of incr_t;
  lost: array [addr_t] of incr_t;
  saturated: array [addr_t] of incr_t;
  issued_new: array [addr_t] of boolean;

function sat_add(a: count_t; n: incr_t): count_t;
begin
  if a + n > MaxCount then
    return MaxCount;
  else
    return a + n;
  endif;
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

function cached(a: addr_t): boolean;
begin
  for l: line_t do
    if lines[l].valid & lines[l].tag = a then
      return true;
    endif;
  endfor;
  return false;
end;

function filling_lines(): fifo_fill_t;
var n: fifo_fill_t;
begin
  n := 0;
  for l: line_t do
    if lines[l].valid & lines[l].filling then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function queued_fills(l: line_t): fifo_fill_t;
var n: fifo_fill_t;
begin
  n := 0;
  for f: fifo_t do
    if f < fill_fifo_count & fill_fifo[f] = l then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- first line of a set at or after the pointer, wrapping
function next_from(lines_in: line_set; pointer: line_t): line_t;
begin
  for i: line_t do
    if lines_in[i] & i >= pointer then
      return i;
    endif;
  endfor;
  for i: line_t do
    if lines_in[i] then
      return i;
    endif;
  endfor;
  error "empty line set";
end;

-- last line of a set before the pointer, wrapping
function last_before(lines_in: line_set; pointer: line_t): line_t;
var found: line_t;
begin
  for i: line_t do
    if lines_in[i] then
      found := i;
    endif;
  endfor;
  for i: line_t do
    if lines_in[i] & i < pointer then
      found := i;
    endif;
  endfor;
  return found;
end;

function spare(l: line_t): boolean;
begin
  return lines[l].valid & !lines[l].filling & !lines[l].drain
         & (!lines[l].write_busy | lines[l].unwritten = 0);
end;

function usable(l: line_t): boolean;
begin
  return !lines[l].valid | spare(l);
end;

function write_candidate(l: line_t): boolean;
begin
  return lines[l].valid & !lines[l].filling & !lines[l].write_busy
         & lines[l].unwritten > 0 & (age_due | lines[l].drain);
end;

function pipeline_empty(): boolean;
begin
  return !c_valid & !d_valid & !e_valid;
end;

function quiet(): boolean;
begin
  return pipeline_empty() & pending_count = 0 & queue_count = 0 & b_count = 0
    & !b_in_valid & !r_in.valid & fill_count = 0
    & forall l: line_t do lines[l].unwritten = 0 & !r_pool[l].valid endforall;
end;

procedure clear_line(l: line_t);
begin
  lines[l].valid := false;
  lines[l].filling := false;
  undefine lines[l].tag;
  lines[l].unwritten := 0;
  lines[l].write_busy := false;
  lines[l].frame[0] := false;
  lines[l].frame[1] := false;
  lines[l].drain := false;
end;

procedure add_lost(a: addr_t; n: incr_t);
begin
  assert lost[a] + n <= issued[a] "lost more than issued";
  lost[a] := lost[a] + n;
end;

procedure push_pending(a: addr_t; carry: incr_t; owned: boolean; l: line_t);
begin
  assert pending_count < ListDepth "pending-write list overflow";
  pending[pending_count].addr := a;
  pending[pending_count].carry := carry;
  pending[pending_count].owned := owned;
  pending[pending_count].line := l;
  pending[pending_count].frame := lines[l].frame;
  pending[pending_count].drain := lines[l].drain;
  pending_count := pending_count + 1;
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

procedure clear_d();
begin
  d_valid := false;
  undefine d_item;
  undefine d_hit;
  d_alloc_valid := false;
  undefine d_alloc_line;
  undefine d_same;
end;

procedure clear_c();
begin
  c_valid := false;
  undefine c_item;
end;

ruleset age: boolean do startstate
begin
  age_due := age;
  resting := false;
  clear_c();
  clear_d();
  e_valid := false;
  undefine e_op;
  undefine e_line;
  undefine e_addr;
  undefine e_fill;
  e_push := false;
  undefine e_push_addr;
  -- the data array is not reset
  for l: line_t do
    ram[l] := MaxCount;
    clear_line(l);
    ar_out[l] := false;
    undefine ar_addr[l];
    r_pool[l].valid := false;
    undefine r_pool[l].data;
    undefine r_pool[l].failed;
  endfor;
  undefine read_q;
  bypass_valid := false;
  undefine bypass_line;
  undefine bypass_data;
  undefine fill_fifo;
  fill_fifo_count := 0;
  fill_count := 0;
  undefine pending;
  pending_count := 0;
  undefine queue;
  queue_count := 0;
  draining := false;
  ar_valid := false;
  undefine ar_line;
  write_found := false;
  undefine write_line;
  victim_found := false;
  undefine first_victim;
  undefine second_victim;
  victim_pointer := 0;
  closing := false;
  awaiting := false;
  r_in.valid := false;
  undefine r_in.data;
  undefine r_in.failed;
  undefine r_in_line;
  undefine b_queue;
  b_count := 0;
  b_in_valid := false;
  undefine b_in_failed;
  for a: addr_t do
    memory[a] := 0;
    issued[a] := 0;
    lost[a] := 0;
    saturated[a] := 0;
    issued_new[a] := false;
  endfor;
  source_epoch := 0;
  tokens_left := MaxTokens;
  incr_left := MaxIncr;
  errors_left := MaxErrors;
end;
endruleset;

-- One firing is one clock cycle. Each line holds one counter, because the
-- sixteen slots of a line never interact. Every choice reads the state at the
-- start of the cycle, as the registers of the design do. The choice offers
-- nothing (0), an increment (1 to NumAddrs) or a token without and with a new
-- frame.
ruleset choice: 0..NumAddrs+2 do
  rule "clock"
    true
  ==>
  var next_read: count_t;
  var next_read_valid: boolean;
  var old: count_t;
  var result: count_t;
  var op_taken: boolean;
  var d_done: boolean;
  var alloc: boolean;
  var alloc_line: line_t;
  var alloc_addr: addr_t;
  var hit: array [line_t] of boolean;
  var any_hit: boolean;
  var hit_line: line_t;
  var victim: line_t;
  var found: boolean;
  var room: boolean;
  var n_valid: boolean;
  var n_op: op_t;
  var n_line: line_t;
  var n_addr: addr_t;
  var n_fill: count_t;
  var n_push: boolean;
  var n_push_addr: addr_t;
  var l: line_t;
  var c_hit: array [line_t] of boolean;
  var leaving: array [line_t] of boolean;
  var frame_done: boolean;
  var ar_move: boolean;
  var ar_head: line_t;
  var invalid: line_set;
  var clean: line_set;
  var idle: line_set;
  var waiting: line_set;
  var next_write_found: boolean;
  var next_write_line: line_t;
  var next_victim_found: boolean;
  var next_first: line_t;
  var next_second: line_t;
  begin
    -- flags at the start of the cycle
    for i: line_t do
      c_hit[i] := c_valid & c_item.kind = KindIncr & lines[i].valid
                  & lines[i].tag = c_item.addr;
      leaving[i] := lines[i].drain & lines[i].valid & !lines[i].filling
                    & !lines[i].write_busy & lines[i].unwritten = 0;
      invalid[i] := !lines[i].valid;
      clean[i] := spare(i) & !lines[i].write_busy & lines[i].unwritten = 0;
      idle[i] := spare(i) & !lines[i].write_busy & lines[i].unwritten > 0;
      waiting[i] := spare(i) & lines[i].write_busy;
    endfor;
    frame_done := draining & forall i: line_t do !lines[i].drain endforall
                  & forall s: slot_t do s >= pending_count | !pending[s].drain endforall;
    ar_move := false;
    if !ar_valid & fill_fifo_count > 0 then
      ar_head := fill_fifo[0];
      ar_move := !write_pending(lines[ar_head].tag);
    endif;

    -- write-back and victims for the next cycle
    next_write_found := false;
    for i: line_t do
      if !next_write_found & write_candidate(i) then
        next_write_found := true;
        next_write_line := i;
      endif;
    endfor;
    next_victim_found := true;
    if exists i: line_t do invalid[i] endexists then
      next_first := next_from(invalid, 0);
      next_second := last_before(invalid, 0);
    elsif exists i: line_t do clean[i] endexists then
      next_first := next_from(clean, victim_pointer);
      next_second := last_before(clean, victim_pointer);
    elsif exists i: line_t do idle[i] endexists then
      next_first := next_from(idle, victim_pointer);
      next_second := last_before(idle, victim_pointer);
    elsif exists i: line_t do waiting[i] endexists then
      next_first := next_from(waiting, victim_pointer);
      next_second := last_before(waiting, victim_pointer);
    else
      next_victim_found := false;
    endif;

    next_read_valid := false;
    n_valid := false;
    n_push := false;
    alloc := false;

    -- execute: bypass, modify, write, and the write data a cycle after its push
    if e_valid then
      if bypass_valid & bypass_line = e_line then
        old := bypass_data;
      else
        old := read_q;
      endif;
      switch e_op
        case OpIncr:
          if old = MaxCount then
            saturated[e_addr] := saturated[e_addr] + 1;
          endif;
          result := sat_add(old, 1);
        case OpAlloc:
          result := 1;
        case OpMerge:
          if old + e_fill > MaxCount then
            saturated[e_addr] := saturated[e_addr] + (old + e_fill - MaxCount);
          endif;
          result := sat_add(e_fill, old);
        case OpWrite:
          result := old;
      endswitch;
      if e_push then
        assert queue_count < QueueDepth "write queue overflow";
        queue[queue_count].addr := e_push_addr;
        if e_op = OpMerge then
          queue[queue_count].data := result;
        else
          queue[queue_count].data := old;
        endif;
        queue_count := queue_count + 1;
      endif;
    endif;

    -- decide: one operation a cycle
    op_taken := false;
    d_done := false;
    room := pending_count < ListDepth & queue_count < QueueDepth;

    if r_in.valid then
      op_taken := true;
      l := r_in_line;
      assert lines[l].valid & lines[l].filling "unexpected read data";
      fill_count := fill_count - 1;
      if r_in.failed then
        add_lost(lines[l].tag, lines[l].unwritten);
        clear_line(l);
      else
        lines[l].filling := false;
        next_read_valid := true;
        next_read := ram[l];
        n_valid := true;
        n_op := OpMerge;
        n_line := l;
        n_addr := lines[l].tag;
        n_fill := r_in.data;
        -- a due or drained line is written back with the merged data
        if (age_due | lines[l].drain) & room then
          assert lines[l].unwritten > 0 "fill return without increments";
          push_pending(lines[l].tag, lines[l].unwritten, true, l);
          lines[l].unwritten := 0;
          lines[l].write_busy := true;
          n_push := true;
          n_push_addr := lines[l].tag;
        endif;
      endif;
      r_in.valid := false;
      undefine r_in.data;
      undefine r_in.failed;
      undefine r_in_line;
    endif;

    if !op_taken & b_in_valid then
      op_taken := true;
      assert pending_count > 0 "response with no write";
      if pending[0].owned then
        l := pending[0].line;
        assert lines[l].valid & !lines[l].filling & lines[l].write_busy
               & lines[l].tag = pending[0].addr "owner lost its line";
      endif;
      if b_in_failed then
        add_lost(pending[0].addr, pending[0].carry);
        if pending[0].owned then
          add_lost(pending[0].addr, lines[l].unwritten);
          clear_line(l);
        endif;
      elsif pending[0].owned then
        lines[l].write_busy := false;
      endif;
      pop_pending();
      b_in_valid := false;
      undefine b_in_failed;
    endif;

    -- the write-back chosen last cycle, if the line still qualifies
    if !op_taken & write_found & room then
      if write_candidate(write_line) then
        op_taken := true;
        l := write_line;
        push_pending(lines[l].tag, lines[l].unwritten, true, l);
        lines[l].unwritten := 0;
        lines[l].write_busy := true;
        next_read_valid := true;
        next_read := ram[l];
        n_valid := true;
        n_op := OpWrite;
        n_line := l;
        n_addr := lines[l].tag;
        n_push := true;
        n_push_addr := lines[l].tag;
      endif;
    endif;

    if !op_taken & d_valid then
      if d_item.kind = KindToken then
        if !draining then
          d_done := true;
          if d_item.new_frame then
            for i: line_t do
              if lines[i].valid & lines[i].frame[d_item.epoch] then
                lines[i].drain := true;
              endif;
            endfor;
            for s: slot_t do
              if s < pending_count & pending[s].frame[d_item.epoch] then
                pending[s].drain := true;
              endif;
            endfor;
            draining := true;
          else
            for i: line_t do
              if lines[i].frame[d_item.epoch] then
                lines[i].frame[1 - d_item.epoch] := true;
                lines[i].frame[d_item.epoch] := false;
              endif;
            endfor;
            for s: slot_t do
              if s < pending_count & pending[s].frame[d_item.epoch] then
                pending[s].frame[1 - d_item.epoch] := true;
                pending[s].frame[d_item.epoch] := false;
              endif;
            endfor;
            awaiting := false;
          endif;
        endif;
      else
        -- hit vector from the compare stage, corrected for the allocation beside it
        any_hit := false;
        for i: line_t do
          hit[i] := d_hit[i];
          if d_alloc_valid & d_alloc_line = i then
            hit[i] := d_same;
          endif;
          hit[i] := hit[i] & lines[i].valid;
          if hit[i] then
            assert !any_hit "two lines hit";
            any_hit := true;
            hit_line := i;
          endif;
        endfor;
        if any_hit then
          assert lines[hit_line].tag = d_item.addr "hit on a wrong tag";
          if !lines[hit_line].drain then
            d_done := true;
            lines[hit_line].unwritten := lines[hit_line].unwritten + 1;
            lines[hit_line].frame[d_item.epoch] := true;
            next_read_valid := true;
            next_read := ram[hit_line];
            n_valid := true;
            n_op := OpIncr;
            n_line := hit_line;
            n_addr := d_item.addr;
          endif;
        else
          assert !cached(d_item.addr) "miss on a cached address";
          -- the first victim chosen last cycle, else the second, if it still qualifies
          found := false;
          if victim_found then
            if usable(first_victim) then
              found := true;
              victim := first_victim;
            elsif usable(second_victim) then
              found := true;
              victim := second_victim;
            endif;
          endif;
          if found & fill_count < MaxFills
             & (!lines[victim].valid | lines[victim].unwritten = 0 | room) then
            d_done := true;
            alloc := true;
            alloc_line := victim;
            alloc_addr := d_item.addr;
            next_read_valid := true;
            next_read := ram[victim];
            if lines[victim].valid then
              victim_pointer := (victim + 1) % NumLines;
            endif;
            if lines[victim].write_busy then
              assert lines[victim].unwritten = 0 "dirty victim with a write outstanding";
              for s: slot_t do
                if s < pending_count & pending[s].owned & pending[s].line = victim then
                  pending[s].owned := false;
                endif;
              endfor;
            endif;
            if lines[victim].valid & lines[victim].unwritten > 0 then
              push_pending(lines[victim].tag, lines[victim].unwritten, false, victim);
              n_push := true;
              n_push_addr := lines[victim].tag;
            endif;
            clear_line(victim);
            lines[victim].valid := true;
            lines[victim].filling := true;
            lines[victim].tag := d_item.addr;
            lines[victim].unwritten := 1;
            lines[victim].frame[d_item.epoch] := true;
            fill_count := fill_count + 1;
            fill_fifo[fill_fifo_count] := victim;
            fill_fifo_count := fill_fifo_count + 1;
            n_valid := true;
            n_op := OpAlloc;
            n_line := victim;
            n_addr := d_item.addr;
          endif;
        endif;
      endif;
    endif;

    -- execute writes at the clock edge, after this cycle's read
    if e_valid & e_op != OpWrite then
      ram[e_line] := result;
      bypass_valid := true;
      bypass_line := e_line;
      bypass_data := result;
    endif;
    if next_read_valid then
      read_q := next_read;
    endif;
    e_valid := n_valid;
    e_push := n_push;
    undefine e_op;
    undefine e_line;
    undefine e_addr;
    undefine e_fill;
    undefine e_push_addr;
    if n_valid then
      e_op := n_op;
      e_line := n_line;
      e_addr := n_addr;
      if n_op = OpMerge then
        e_fill := n_fill;
      endif;
      if n_push then
        e_push_addr := n_push_addr;
      endif;
    endif;

    -- drained lines leave once clean and idle
    for i: line_t do
      if leaving[i] then
        assert lines[i].valid & lines[i].drain & !lines[i].write_busy
               & lines[i].unwritten = 0 "drained line changed as it left";
        clear_line(i);
      endif;
    endfor;

    if frame_done then
      for a: addr_t do
        if !issued_new[a] then
          assert !cached(a) "closed frame still cached";
          assert !write_pending(a) "closed frame write outstanding";
          assert memory[a] = sat_add(0, issued[a] - lost[a]) "closed frame count wrong";
          memory[a] := 0;
          issued[a] := 0;
          lost[a] := 0;
          saturated[a] := 0;
        endif;
        issued_new[a] := false;
      endfor;
      draining := false;
      closing := false;
      awaiting := false;
    endif;

    -- compare to decide, against the tags at the start of the cycle
    if d_done | !d_valid then
      if c_valid then
        d_valid := true;
        d_item := c_item;
        d_hit := c_hit;
        d_alloc_valid := alloc;
        if alloc then
          d_alloc_line := alloc_line;
          d_same := c_item.kind = KindIncr & alloc_addr = c_item.addr;
        else
          undefine d_alloc_line;
          undefine d_same;
        endif;
        clear_c();
      else
        clear_d();
      endif;
    endif;

    -- the fill at the head of the queue goes to the read address register
    if ar_move then
      ar_valid := true;
      ar_line := ar_head;
      for f: fifo_t do
        if f + 1 < fill_fifo_count then
          fill_fifo[f] := fill_fifo[f + 1];
        endif;
      endfor;
      fill_fifo_count := fill_fifo_count - 1;
      undefine fill_fifo[fill_fifo_count];
    endif;

    write_found := next_write_found;
    undefine write_line;
    if next_write_found then
      write_line := next_write_line;
    endif;
    -- victims are read only by an increment in the decide stage
    victim_found := next_victim_found & d_valid & d_item.kind = KindIncr;
    undefine first_victim;
    undefine second_victim;
    if victim_found then
      first_victim := next_first;
      second_victim := next_second;
    endif;

    -- source
    if !c_valid then
      if choice >= 1 & choice <= NumAddrs & incr_left > 0 then
        c_valid := true;
        c_item.kind := KindIncr;
        c_item.addr := choice - 1;
        c_item.epoch := source_epoch;
        c_item.new_frame := false;
        issued[choice - 1] := issued[choice - 1] + 1;
        if closing then
          issued_new[choice - 1] := true;
        endif;
        incr_left := incr_left - 1;
      -- the next switch is armed only after this unit released the last one
      elsif choice > NumAddrs & tokens_left > 0 & !awaiting then
        c_valid := true;
        c_item.kind := KindToken;
        undefine c_item.addr;
        c_item.epoch := source_epoch;
        c_item.new_frame := choice = NumAddrs + 2;
        source_epoch := 1 - source_epoch;
        closing := c_item.new_frame;
        awaiting := true;
        tokens_left := tokens_left - 1;
      endif;
    endif;
  end;
endruleset;

-- memory
rule "memory takes read address"
  ar_valid
==>
begin
  assert !write_pending(lines[ar_line].tag) "fill overtakes a write";
  assert !ar_out[ar_line] & !r_pool[ar_line].valid "second read with one id";
  ar_out[ar_line] := true;
  ar_addr[ar_line] := lines[ar_line].tag;
  ar_valid := false;
  undefine ar_line;
end;

ruleset l: line_t; fail: boolean do
  rule "memory answers read"
    ar_out[l] & (!fail | errors_left > 0)
  ==>
  begin
    r_pool[l].valid := true;
    r_pool[l].failed := fail;
    if fail then
      errors_left := errors_left - 1;
    else
      r_pool[l].data := memory[ar_addr[l]];
    endif;
    ar_out[l] := false;
    undefine ar_addr[l];
  end;
endruleset;

ruleset l: line_t do
  rule "read data arrives"
    r_pool[l].valid & !r_in.valid
  ==>
  begin
    r_in := r_pool[l];
    r_in_line := l;
    r_pool[l].valid := false;
    undefine r_pool[l].data;
    undefine r_pool[l].failed;
  end;
endruleset;

ruleset fail: boolean do
  rule "memory takes write"
    queue_count > 0 & b_count < QueueDepth & (!fail | errors_left > 0)
  ==>
  begin
    if fail then
      errors_left := errors_left - 1;
    else
      memory[queue[0].addr] := queue[0].data;
    endif;
    b_queue[b_count] := fail;
    b_count := b_count + 1;
    for q: queue_t do
      if q + 1 < queue_count then
        queue[q] := queue[q + 1];
      endif;
    endfor;
    queue_count := queue_count - 1;
    undefine queue[queue_count];
  end;
endruleset;

rule "write response arrives"
  b_count > 0 & !b_in_valid
==>
begin
  b_in_valid := true;
  b_in_failed := b_queue[0];
  for q: queue_t do
    if q + 1 < b_count then
      b_queue[q] := b_queue[q + 1];
    endif;
  endfor;
  b_count := b_count - 1;
  undefine b_queue[b_count];
end;

-- the finished system rests here, with dirty lines only when nothing is ever due, and the
-- flag changes so that this is no deadlock
rule "quiet"
  incr_left = 0 & tokens_left = 0 & !draining & !ar_valid & pipeline_empty()
  & pending_count = 0 & queue_count = 0 & b_count = 0 & !b_in_valid & !r_in.valid
  & fill_count = 0
  & forall l: line_t do !r_pool[l].valid & (!age_due | lines[l].unwritten = 0) endforall
==>
begin
  resting := !resting;
end;

invariant "one line per address"
  forall i: line_t do forall j: line_t do
    (i != j & lines[i].valid & lines[j].valid) -> lines[i].tag != lines[j].tag
  endforall endforall;

invariant "one write per address in flight"
  forall i: slot_t do forall j: slot_t do
    (i < j & j < pending_count) -> pending[i].addr != pending[j].addr
  endforall endforall;

invariant "write busy only on resident lines"
  forall l: line_t do
    lines[l].write_busy -> (lines[l].valid & !lines[l].filling)
  endforall;

invariant "fill count"
  fill_count = filling_lines() & fill_count <= MaxFills;

invariant "no fill while the address has a write outstanding"
  (ar_valid -> !write_pending(lines[ar_line].tag))
  & forall l: line_t do ar_out[l] -> !write_pending(ar_addr[l]) endforall;

invariant "filling lines have one fill"
  forall l: line_t do
    (lines[l].valid & lines[l].filling) ->
      ((ar_valid & ar_line = l ? 1 : 0) + (ar_out[l] ? 1 : 0)
       + (r_pool[l].valid ? 1 : 0) + (r_in.valid & r_in_line = l ? 1 : 0)
       + queued_fills(l)) = 1
  endforall;

invariant "memory holds every counted increment when quiet"
  (quiet() & !ar_valid) ->
    forall a: addr_t do memory[a] = sat_add(0, issued[a] - lost[a]) endforall;

invariant "resident lines match memory when quiet"
  (quiet() & !ar_valid) ->
    forall l: line_t do lines[l].valid -> ram[l] = memory[lines[l].tag] endforall;

invariant "saturations counted exactly"
  (quiet() & !ar_valid & errors_left = MaxErrors) ->
    forall a: addr_t do
      saturated[a] = (issued[a] > MaxCount ? issued[a] - MaxCount : 0)
    endforall;
