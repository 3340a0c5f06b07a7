const
  NumChannels: 2;
  QueueDepth: 2;
  SortDepth: 2;
  FifoDepth: 1;
  OutDepth: 1;
  MaxLocal: 3;
  MaxCascade: 2;
  MaxToggles: 2;
  LateBeats: 1;
  MaxDelay: 4;
  Skew: 4;
  Correction: 1;

  -- times start at Base so that a lagging time stays in range
  Base: 6;
  Horizon: Base + 3;
  Finish: Horizon + Skew + Correction + 1;
  Inf: Finish + 2;
  NumIds: MaxLocal + MaxCascade;
  Upstream: NumChannels;

type
  time_t: 0..Inf;
  id_t: 0..NumIds-1;
  channel_t: 0..NumChannels-1;
  source_t: 0..NumChannels;
  delay_t: 0..MaxDelay;
  status_t: enum { Unborn, Live, Sent, Dropped };
  show_t: enum { Idle, ShowSingle, ShowBeat };

  channel_rec: record
    busy: boolean;
    pulse: id_t;
    left: delay_t;
    queue: array [0..QueueDepth-1] of id_t;
    count: 0..QueueDepth;
    mark: time_t;
  end;

  stage_rec: record
    full: boolean;
    item: id_t;
    mark: time_t;
  end;

  sort_rec: record
    entry: array [0..SortDepth-1] of id_t;
    count: 0..SortDepth;
    mark: time_t;
  end;

  cascade_rec: record
    enabled: boolean;
    timed: boolean;
    upstream: time_t;
    fifo: array [0..FifoDepth-1] of id_t;
    count: 0..FifoDepth;
    term: time_t;
  end;

  link_rec: record
    buffer: array [0..OutDepth-1] of id_t;
    count: 0..OutDepth;
    show: show_t;
    beat: time_t;
    due: boolean;
    floor: time_t;
  end;

  pipe_rec: record
    now: time_t;
    ended: boolean;
    ch: array [channel_t] of channel_rec;
    pointer: channel_t;
    node: stage_rec;
    interp: stage_rec;
    sort: sort_rec;
    casc: cascade_rec;
    link: link_rec;
  end;

var
  p: pipe_rec;

  -- ghost record table and accounting
  status: array [id_t] of status_t;
  raw: array [id_t] of time_t;
  final: array [id_t] of time_t;
  source: array [id_t] of source_t;
  next_local: 0..MaxLocal;
  next_cascade: 0..MaxCascade;
  cascade_left: 0..MaxCascade;
  toggles_left: 0..MaxToggles;
  late_beats_left: 0..LateBeats;
  last_sent: time_t;
  resting: boolean;

function min(a: time_t; b: time_t): time_t;
begin
  if a < b then return a; else return b; endif;
end;

function max(a: time_t; b: time_t): time_t;
begin
  if a > b then return a; else return b; endif;
end;

-- sort key: time, then crystal index
function before(a: id_t; b: id_t): boolean;
begin
  return final[a] < final[b] | (final[a] = final[b] & source[a] < source[b]);
end;

-- lowest raw time still in or ahead of each local stage
function channel_low(c: channel_t): time_t;
var t: time_t;
begin
  t := Inf;
  if p.ch[c].busy then t := min(t, raw[p.ch[c].pulse]); endif;
  for i: 0..QueueDepth-1 do
    if i < p.ch[c].count then t := min(t, raw[p.ch[c].queue[i]]); endif;
  endfor;
  return t;
end;

function node_low(): time_t;
var t: time_t;
begin
  t := min(channel_low(0), channel_low(1));
  if p.node.full then t := min(t, raw[p.node.item]); endif;
  return t;
end;

function interp_low(): time_t;
begin
  if p.interp.full then
    return min(node_low(), raw[p.interp.item]);
  else
    return node_low();
  endif;
end;

function places(id: id_t): 0..16;
var n: 0..16;
begin
  n := 0;
  for c: channel_t do
    if p.ch[c].busy & p.ch[c].pulse = id then n := n + 1; endif;
    for i: 0..QueueDepth-1 do
      if i < p.ch[c].count & p.ch[c].queue[i] = id then n := n + 1; endif;
    endfor;
  endfor;
  if p.node.full & p.node.item = id then n := n + 1; endif;
  if p.interp.full & p.interp.item = id then n := n + 1; endif;
  for i: 0..SortDepth-1 do
    if i < p.sort.count & p.sort.entry[i] = id then n := n + 1; endif;
  endfor;
  for i: 0..FifoDepth-1 do
    if i < p.casc.count & p.casc.fifo[i] = id then n := n + 1; endif;
  endfor;
  for i: 0..OutDepth-1 do
    if i < p.link.count & p.link.buffer[i] = id then n := n + 1; endif;
  endfor;
  return n;
end;

function dropped(): 0..NumIds;
var n: 0..NumIds;
begin
  n := 0;
  for i: id_t do
    if status[i] = Dropped then n := n + 1; endif;
  endfor;
  return n;
end;

function quiet(): boolean;
begin
  return p.ended & !p.link.due & p.link.show = Idle & p.link.count = 0
    & p.sort.count = 0 & p.casc.count = 0 & !p.node.full & !p.interp.full
    & forall c: channel_t do !p.ch[c].busy & p.ch[c].count = 0 endforall;
end;

function can_start(c: channel_t; action: 0..2): boolean;
begin
  return action = 0 | (!p.ended & (!p.ch[c].busy | p.ch[c].left = 1));
end;

-- a beat at or above every earlier beat is also at or above every earlier heartbeat
procedure send_check(t: time_t);
begin
  assert t >= last_sent "link order or heartbeat promise";
  last_sent := t;
end;

startstate
begin
  p.now := Base;
  p.ended := false;
  for c: channel_t do
    p.ch[c].busy := false;
    undefine p.ch[c].pulse;
    p.ch[c].left := 0;
    undefine p.ch[c].queue;
    p.ch[c].count := 0;
    p.ch[c].mark := Base;
  endfor;
  p.pointer := 0;
  p.node.full := false;
  undefine p.node.item;
  p.node.mark := Base;
  p.interp.full := false;
  undefine p.interp.item;
  p.interp.mark := Base;
  undefine p.sort.entry;
  p.sort.count := 0;
  p.sort.mark := Base - Correction;
  p.casc.enabled := true;
  p.casc.timed := false;
  undefine p.casc.upstream;
  undefine p.casc.fifo;
  p.casc.count := 0;
  p.casc.term := Base - Skew;
  undefine p.link.buffer;
  p.link.count := 0;
  p.link.show := Idle;
  undefine p.link.beat;
  p.link.due := true;
  p.link.floor := 0;
  for i: id_t do
    status[i] := Unborn;
    undefine raw[i];
    undefine final[i];
    undefine source[i];
  endfor;
  next_local := 0;
  next_cascade := 0;
  cascade_left := MaxCascade;
  toggles_left := MaxToggles;
  late_beats_left := LateBeats;
  last_sent := 0;
  resting := false;
end;

-- one clock cycle. Channel actions: 0 none, 1 a pulse whose record completes in the next cycle
-- with no table correction, 2 one that completes 4 cycles later with a correction of -1.
-- Upstream beats: 0 none, 1 and 2 heartbeats at now and now - Skew, 3 and 4 singles at now and
-- now - Skew - 1.
ruleset a0: 0..2; a1: 0..2; up: 0..4; ready: boolean; due_event: boolean do
  rule "cycle"
    can_start(0, a0) & can_start(1, a1)
    & next_local + (a0 != 0 ? 1 : 0) + (a1 != 0 ? 1 : 0) <= MaxLocal
    & (up = 0 | (!p.ended & p.casc.count < FifoDepth))
    & (up < 3 | cascade_left > 0)
    & (!due_event | !p.ended | (late_beats_left > 0 & p.link.count > 0))
  ==>
  var
    o: pipe_rec;
    sent: boolean;
    beat_sent: boolean;
    local_ok: boolean;
    room: boolean;
    take_local: boolean;
    take_cascade: boolean;
    sort_takes: boolean;
    overflow: boolean;
    interp_moves: boolean;
    interp_takes: boolean;
    node_moves: boolean;
    node_takes: boolean;
    grant: channel_t;
    granted: boolean;
    id: id_t;
    t: time_t;
    h: time_t;
    k: 0..SortDepth;
    action: 0..2;
  begin
    o := p;

    -- next module time
    if !o.ended then
      if o.now + 1 = Horizon then
        p.ended := true;
        p.now := Finish;
      else
        p.now := o.now + 1;
      endif;
    endif;

    -- link transfer
    sent := o.link.show != Idle & ready;
    beat_sent := sent & o.link.show = ShowBeat;
    if sent then
      if o.link.show = ShowSingle then
        id := o.link.buffer[0];
        assert status[id] = Live "single sent twice or never made";
        send_check(final[id]);
        status[id] := Sent;
        for i: 0..OutDepth-1 do
          if i + 1 < o.link.count then
            p.link.buffer[i] := p.link.buffer[i + 1];
          endif;
        endfor;
        p.link.count := p.link.count - 1;
        undefine p.link.buffer[p.link.count];
      else
        send_check(o.link.beat);
      endif;
    endif;

    -- merge
    local_ok := o.sort.count > 0 & final[o.sort.entry[0]] + Correction < o.interp.mark;
    room := o.link.count < OutDepth | (sent & o.link.show = ShowSingle);
    take_local := false;
    take_cascade := false;
    if room then
      if local_ok & (o.casc.count > 0 -> before(o.sort.entry[0], o.casc.fifo[0]))
         & (o.casc.count = 0 -> final[o.sort.entry[0]] < o.casc.term) then
        take_local := true;
      elsif o.casc.count > 0
            & (local_ok -> !before(o.sort.entry[0], o.casc.fifo[0]))
            & (!local_ok -> final[o.casc.fifo[0]] < o.sort.mark) then
        take_cascade := true;
      endif;
    endif;
    if take_local | take_cascade then
      if take_local then id := o.sort.entry[0]; else id := o.casc.fifo[0]; endif;
      assert p.link.count < OutDepth "output buffer overflow";
      p.link.buffer[p.link.count] := id;
      p.link.count := p.link.count + 1;
      p.link.floor := max(p.link.floor, final[id]);
    endif;

    -- heartbeat schedule; after the input stops one more may fall due over a buffered single
    if due_event & o.ended then
      late_beats_left := late_beats_left - 1;
    endif;
    if beat_sent then
      p.link.due := due_event;
    else
      p.link.due := o.link.due | due_event;
    endif;

    -- next beat shown on the link
    if o.link.show != Idle & !sent then
      p.link.show := o.link.show;
    elsif p.link.due then
      h := min(o.sort.mark, o.casc.term);
      if o.link.count > 0 then h := min(h, final[o.link.buffer[0]]); endif;
      if o.sort.count > 0 then h := min(h, final[o.sort.entry[0]]); endif;
      if o.casc.count > 0 then h := min(h, final[o.casc.fifo[0]]); endif;
      h := max(h, last_sent);
      p.link.show := ShowBeat;
      p.link.beat := h;
      p.link.floor := max(p.link.floor, h);
    elsif p.link.count > 0 then
      p.link.show := ShowSingle;
      undefine p.link.beat;
    else
      p.link.show := Idle;
      undefine p.link.beat;
    endif;

    -- sort release and insertion
    if take_local then
      for i: 0..SortDepth-1 do
        if i + 1 < o.sort.count then
          p.sort.entry[i] := p.sort.entry[i + 1];
        endif;
      endfor;
      p.sort.count := p.sort.count - 1;
      undefine p.sort.entry[p.sort.count];
    endif;
    -- a full buffer whose head is held back by the record at its input can never release, so
    -- it takes that record and drops its latest one
    overflow := o.sort.count = SortDepth & !local_ok & o.interp.full;
    sort_takes := o.sort.count < SortDepth | take_local | overflow;
    interp_moves := o.interp.full & sort_takes;
    if interp_moves then
      id := o.interp.item;
      if overflow then
        k := SortDepth - 1;
        if before(id, p.sort.entry[k]) then
          status[p.sort.entry[k]] := Dropped;
          p.sort.count := k;
          undefine p.sort.entry[k];
        else
          status[id] := Dropped;
        endif;
      endif;
    endif;
    if interp_moves & status[id] = Live then
      assert p.sort.count < SortDepth "record into a full sort buffer";
      k := p.sort.count;
      for i: 0..SortDepth-1 do
        if k > 0 then
          if before(id, p.sort.entry[k - 1]) then
            p.sort.entry[k] := p.sort.entry[k - 1];
            k := k - 1;
          endif;
        endif;
      endfor;
      p.sort.entry[k] := id;
      p.sort.count := p.sort.count + 1;
    endif;
    if p.sort.count > 0 then
      p.sort.mark := min(o.interp.mark - Correction, final[p.sort.entry[0]]);
    else
      p.sort.mark := o.interp.mark - Correction;
    endif;

    -- interpolation stage
    interp_takes := !o.interp.full | interp_moves;
    node_moves := o.node.full & interp_takes;
    if node_moves then
      p.interp.full := true;
      p.interp.item := o.node.item;
    elsif interp_moves then
      p.interp.full := false;
      undefine p.interp.item;
    endif;
    if p.interp.full then
      p.interp.mark := min(o.node.mark, raw[p.interp.item]);
    else
      p.interp.mark := o.node.mark;
    endif;

    -- collect node, round robin
    node_takes := !o.node.full | node_moves;
    granted := false;
    if node_takes then
      if o.ch[o.pointer].count > 0 then
        grant := o.pointer;
        granted := true;
      elsif o.ch[1 - o.pointer].count > 0 then
        grant := 1 - o.pointer;
        granted := true;
      endif;
    endif;
    if granted then
      p.node.full := true;
      p.node.item := o.ch[grant].queue[0];
      p.pointer := 1 - grant;
    elsif node_moves then
      p.node.full := false;
      undefine p.node.item;
    endif;
    if p.node.full then
      p.node.mark := min(min(o.ch[0].mark, o.ch[1].mark), raw[p.node.item]);
    else
      p.node.mark := min(o.ch[0].mark, o.ch[1].mark);
    endif;

    -- channels
    for c: channel_t do
      if granted & grant = c then
        for i: 0..QueueDepth-1 do
          if i + 1 < o.ch[c].count then
            p.ch[c].queue[i] := p.ch[c].queue[i + 1];
          endif;
        endfor;
        p.ch[c].count := p.ch[c].count - 1;
        undefine p.ch[c].queue[p.ch[c].count];
      endif;
      if o.ch[c].busy then
        if o.ch[c].left = 1 then
          if p.ch[c].count < QueueDepth then
            p.ch[c].queue[p.ch[c].count] := o.ch[c].pulse;
            p.ch[c].count := p.ch[c].count + 1;
          else
            status[o.ch[c].pulse] := Dropped;
          endif;
          p.ch[c].busy := false;
          undefine p.ch[c].pulse;
          p.ch[c].left := 0;
        else
          p.ch[c].left := o.ch[c].left - 1;
        endif;
      endif;
      if c = 0 then action := a0; else action := a1; endif;
      if action != 0 then
        id := next_local;
        next_local := next_local + 1;
        status[id] := Live;
        raw[id] := o.now;
        final[id] := o.now + 1 - action;
        source[id] := c;
        p.ch[c].busy := true;
        p.ch[c].pulse := id;
        p.ch[c].left := 3 * action - 2;
      endif;
      t := p.now;
      if p.ch[c].busy then t := min(t, raw[p.ch[c].pulse]); endif;
      if p.ch[c].count > 0 then t := min(t, raw[p.ch[c].queue[0]]); endif;
      p.ch[c].mark := t;
    endfor;

    -- cascade input
    if take_cascade then
      for i: 0..FifoDepth-1 do
        if i + 1 < o.casc.count then
          p.casc.fifo[i] := p.casc.fifo[i + 1];
        endif;
      endfor;
      p.casc.count := p.casc.count - 1;
      undefine p.casc.fifo[p.casc.count];
    endif;
    if up != 0 then
      if up = 1 | up = 3 then
        t := o.now;
      elsif up = 2 then
        t := o.now - Skew;
      else
        t := o.now - Skew - 1;
      endif;
      if up >= 3 then
        id := MaxLocal + next_cascade;
        next_cascade := next_cascade + 1;
        cascade_left := cascade_left - 1;
        status[id] := Dropped;
        raw[id] := t;
        final[id] := t;
        source[id] := Upstream;
      endif;
      if !o.casc.enabled then
        -- accepted and discarded
      elsif up < 3 then
        if !o.casc.timed | t >= o.casc.upstream then
          p.casc.timed := true;
          p.casc.upstream := t;
        endif;
      elsif o.casc.timed & t >= o.casc.upstream then
        p.casc.upstream := t;
        if t >= o.casc.term then
          status[id] := Live;
          assert p.casc.count < FifoDepth "cascade FIFO overflow";
          p.casc.fifo[p.casc.count] := id;
          p.casc.count := p.casc.count + 1;
        endif;
      endif;
    endif;
    if p.casc.enabled then
      t := max(p.now - Skew, p.link.floor);
      if p.casc.timed then t := max(t, p.casc.upstream); endif;
      p.casc.term := t;
    else
      p.casc.term := Inf;
    endif;
  end;
endruleset;

-- a register write between two edges; the term follows at the next edge
rule "cascade enable toggles"
  !p.ended & toggles_left > 0
==>
begin
  toggles_left := toggles_left - 1;
  p.casc.enabled := !p.casc.enabled;
  p.casc.timed := false;
  undefine p.casc.upstream;
end;

-- the drained system rests here; the flag changes so that this is no deadlock
rule "rest"
  quiet()
==>
begin
  resting := !resting;
end;

invariant "sort buffer in order"
  forall i: 0..SortDepth-1 do
    i + 1 < p.sort.count -> !before(p.sort.entry[i + 1], p.sort.entry[i])
  endforall;

invariant "output buffer in order"
  forall i: 0..OutDepth-1 do
    i + 1 < p.link.count -> final[p.link.buffer[i]] <= final[p.link.buffer[i + 1]]
  endforall;

invariant "stage watermarks are lower bounds"
  forall c: channel_t do p.ch[c].mark <= channel_low(c) endforall
  & p.node.mark <= node_low()
  & p.interp.mark <= interp_low();

invariant "every live record in exactly one place"
  forall i: id_t do
    (status[i] = Live -> places(i) = 1) & (status[i] != Live -> places(i) = 0)
  endforall;

invariant "drained system sent every record not counted lost"
  quiet() -> forall i: id_t do status[i] != Live endforall;
