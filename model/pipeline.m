-- seaside-acc bank pipeline, one rule a cycle: two lines of one set (one page), one port
-- s0 arbitration, s1 tag read, s2 match, s3 decide; s4 to s6 appear as the read-modify-write window
-- FLIPS true adds a flip of the page, whose clean-invalidate operations enter s0 ahead of the port

const
  WAYS: 2;
  MSHRS: 2;
  WAITS: 2;
  REPLAYS: 6;
  RMW_CYCLES: 2;
  SEQS: 3;
  VALUES: 2;
  IN_FLIGHT: 2;
  FLIPS: false;

type
  line_t: 0..1;
  way_t: 0..WAYS-1;
  mshr_index_t: 0..MSHRS-1;
  seq_t: 0..SEQS-1;
  value_t: 0..VALUES-1;
  op_t: enum {LOAD, STORE, ATOMIC, FLUSH};
  state_t: enum {T_S, T_E, T_M};
  stage_t: 1..3;

  request_t: record
    valid: boolean;
    op: op_t;
    line: line_t;
    seq: seq_t;
  end;

  -- what the s2 match found, carried into s3
  match_t: enum {MATCH_NONE, MATCH_MSHR, MATCH_FILL, MATCH_VICTIM};

  -- s2 precomputes the match and the hit way; s3 only confirms them
  stage_entry_t: record
    request: request_t;
    match: match_t;
    way: 0..WAYS;
  end;

  tag_t: record
    valid: boolean;
    line: line_t;
    state: state_t;
    value: value_t;
  end;

  mshr_t: record
    valid: boolean;
    line: line_t;
    way: way_t;
    exclusive: boolean;
    beats: 0..2;
  end;

  fill_t: record
    valid: boolean;
    line: line_t;
    way: way_t;
    ready: boolean;
    closed: boolean;
    state: state_t;
    value: value_t;
  end;

  rmw_t: record
    valid: boolean;
    line: line_t;
    way: way_t;
    op: op_t;
    seq: seq_t;
    read_value: value_t;
    count: 0..RMW_CYCLES;
  end;

  victim_t: record
    valid: boolean;
    line: line_t;
    value: value_t;
  end;

var
  stage: array [stage_t] of stage_entry_t;
  tag: array [way_t] of tag_t;
  mshr: array [mshr_index_t] of mshr_t;
  fill: array [mshr_index_t] of fill_t;
  wait_list: array [0..WAITS-1] of request_t;
  replay: array [0..REPLAYS-1] of request_t;
  rmw: rmw_t;
  victim: victim_t;
  memory: array [line_t] of value_t;

  -- reference: per-line issue and perform order, latest value
  issued: array [line_t] of seq_t;
  performed: array [line_t] of seq_t;
  in_flight: array [line_t] of 0..SEQS;
  latest: array [line_t] of value_t;
  draining: boolean;

  -- a kill or a return of waiters in the cycle before holds s0
  kill_q: boolean;
  killed_now: boolean;

  -- flip of the page: misses stall in their mshrs until both lines are flushed
  flipping: boolean;
  flush_waiting: array [line_t] of boolean;
  flush_pending: array [line_t] of boolean;

-- reference checks

procedure perform(r: request_t);
begin
  assert r.seq = performed[r.line] "requests to one line performed out of program order";
  performed[r.line] := (performed[r.line] + 1) % SEQS;
  in_flight[r.line] := in_flight[r.line] - 1;
end;

procedure perform_load(r: request_t; v: value_t);
begin
  assert v = latest[r.line] "load returns a value that is not the latest";
  perform(r);
end;

procedure perform_store(r: request_t; var v: value_t);
begin
  perform(r);
  latest[r.line] := (latest[r.line] + 1) % VALUES;
  v := latest[r.line];
end;

-- queues

procedure clear_request(var r: request_t);
begin
  undefine r;
  r.valid := false;
end;

function replay_count(): 0..REPLAYS;
var n: 0..REPLAYS;
begin
  n := 0;
  for i := 0 to REPLAYS - 1 do
    if replay[i].valid then n := n + 1; end;
  end;
  return n;
end;

procedure push_replay(r: request_t);
var done: boolean;
begin
  done := false;
  for i := 0 to REPLAYS - 1 do
    if !done & !replay[i].valid then
      replay[i] := r;
      done := true;
    end;
  end;
  assert done "replay queue overflow";
end;

procedure pop_replay();
begin
  for i := 0 to REPLAYS - 1 do
    if i + 1 < REPLAYS then replay[i] := replay[i + 1]; end;
  end;
  clear_request(replay[REPLAYS - 1]);
end;

function wait_free(): boolean;
begin
  return exists i: 0..WAITS-1 do !wait_list[i].valid endexists;
end;

procedure push_wait(r: request_t);
var done: boolean;
begin
  done := false;
  for i := 0 to WAITS - 1 do
    if !done & !wait_list[i].valid then
      wait_list[i] := r;
      done := true;
    end;
  end;
  assert done "wait buffer overflow";
end;

procedure remove_wait(k: 0..WAITS-1);
begin
  for i := 0 to WAITS - 1 do
    if i >= k & i + 1 < WAITS then wait_list[i] := wait_list[i + 1]; end;
  end;
  clear_request(wait_list[WAITS - 1]);
end;

-- a flip's operations go to the front of the ring, ahead of every request, because the
-- requests they would follow may wait for an mshr that only the end of the flip frees
procedure flush_first();
var moved: array [0..REPLAYS-1] of request_t;
    n: 0..REPLAYS;
begin
  n := 0;
  for k := 0 to REPLAYS - 1 do clear_request(moved[k]); end;
  for k := 0 to REPLAYS - 1 do
    if replay[k].valid & replay[k].op = FLUSH then
      moved[n] := replay[k];
      n := n + 1;
    end;
  end;
  for k := 0 to REPLAYS - 1 do
    if replay[k].valid & replay[k].op != FLUSH then
      moved[n] := replay[k];
      n := n + 1;
    end;
  end;
  replay := moved;
end;

-- every waiter of a line goes to the head of the replay queue in order, ahead of requests
-- killed from the pipeline, which passed s3 after the waiters did
procedure replay_waiters(l: line_t);
var i: 0..WAITS;
    moved: array [0..REPLAYS-1] of request_t;
    n: 0..REPLAYS;
begin
  n := 0;
  for k := 0 to REPLAYS - 1 do clear_request(moved[k]); end;
  i := 0;
  while i < WAITS do
    if wait_list[i].valid & wait_list[i].line = l then
      moved[n] := wait_list[i];
      n := n + 1;
      remove_wait(i);
    else
      i := i + 1;
    end;
  end;
  for k := 0 to REPLAYS - 1 do
    if replay[k].valid then
      assert n < REPLAYS "replay queue overflow";
      moved[n] := replay[k];
      n := n + 1;
    end;
  end;
  replay := moved;
  flush_first();
  killed_now := true;
end;

function oldest_waiter(l: line_t): 0..WAITS;
begin
  for i := 0 to WAITS - 1 do
    if wait_list[i].valid & wait_list[i].line = l then return i; end;
  end;
  return WAITS;
end;

-- table lookups

function hit_way(l: line_t): 0..WAYS;
begin
  for w: way_t do
    if tag[w].valid & tag[w].line = l then return w; end;
  end;
  return WAYS;
end;

function has_mshr(l: line_t): boolean;
begin
  return exists m: mshr_index_t do mshr[m].valid & mshr[m].line = l endexists;
end;

function has_fill(l: line_t): boolean;
begin
  return exists m: mshr_index_t do fill[m].valid & fill[m].line = l endexists;
end;

function way_reserved(w: way_t): boolean;
begin
  return (exists m: mshr_index_t do fill[m].valid & fill[m].way = w endexists)
    | (rmw.valid & rmw.way = w);
end;

function match_of(l: line_t): match_t;
begin
  if has_mshr(l) then return MATCH_MSHR; end;
  if has_fill(l) then return MATCH_FILL; end;
  if victim.valid & victim.line = l then return MATCH_VICTIM; end;
  return MATCH_NONE;
end;

function fill_closed(l: line_t): boolean;
begin
  return exists m: mshr_index_t do fill[m].valid & fill[m].line = l & fill[m].closed endexists;
end;

function free_mshr_exists(): boolean;
begin
  return exists m: mshr_index_t do !mshr[m].valid & !fill[m].valid endexists;
end;

function free_mshr(): mshr_index_t;
begin
  for m: mshr_index_t do
    if !mshr[m].valid & !fill[m].valid then return m; end;
  end;
  error "no free mshr";
end;

-- victim choice: a way not reserved for a fill and not held by a read-modify-write or scrub
function victim_way_exists(): boolean;
begin
  return exists w: way_t do !way_reserved(w) endexists;
end;

function victim_way(): way_t;
begin
  for w: way_t do
    if !way_reserved(w) & !tag[w].valid then return w; end;
  end;
  for w: way_t do
    if !way_reserved(w) then return w; end;
  end;
  error "no victim way";
end;

procedure allocate(l: line_t; w: way_t; exclusive: boolean);
var m: mshr_index_t;
begin
  m := free_mshr();
  mshr[m].valid := true;
  mshr[m].line := l;
  mshr[m].way := w;
  mshr[m].exclusive := exclusive;
  mshr[m].beats := 0;
  fill[m].valid := true;
  fill[m].line := l;
  fill[m].way := w;
  fill[m].ready := false;
  fill[m].closed := false;
end;

function line_busy(l: line_t): boolean;
begin
  return rmw.valid & rmw.line = l;
end;

procedure prepend_replay(r: request_t);
begin
  assert !replay[REPLAYS - 1].valid "replay queue overflow";
  for i := REPLAYS - 1 to 1 by -1 do
    replay[i] := replay[i - 1];
  end;
  replay[0] := r;
end;

-- kill stage k and everything younger; they re-enter in their original order at the head
-- of the replay queue, because anything already waiting to replay is younger. the kill
-- reaches s0 through a register: s0 holds in the next cycle, and the op it issues in the
-- kill cycle is squashed and put back where it came from, which the model shows as s0
-- issuing nothing in the kill cycle
procedure kill_from(k: stage_t);
begin
  for s := 1 to 3 do
    if s <= k & stage[s].request.valid then
      prepend_replay(stage[s].request);
      undefine stage[s];
      stage[s].request.valid := false;
      killed_now := true;
    end;
  end;
  flush_first();
end;

-- younger requests to a line under read-modify-write or scrub are held out of the pipeline
procedure hold_line(l: line_t);
begin
  if stage[2].request.valid & stage[2].request.line = l then
    kill_from(2);
  elsif stage[1].request.valid & stage[1].request.line = l then
    kill_from(1);
  end;
end;

-- s3: decide on the request, given its s2 match and the current tags (tag write bypass)
procedure decide(reject: boolean);
var r: request_t;
    match: match_t;
    w: 0..WAYS;
    v: way_t;
begin
  r := stage[3].request;
  match := stage[3].match;
  w := stage[3].way;

  if reject then
    kill_from(3);
    return;
  end;

  -- the way s2 found has lost the line since (snoop): replay
  if w != WAYS & !(tag[w].valid & tag[w].line = r.line) then
    kill_from(3);
    return;
  end;
  -- s2 saw no way, so any way that gained the line since came from an entry s2 matched
  assert w != WAYS | match != MATCH_NONE | hit_way(r.line) = WAYS "line installed between s2 and s3 without a match";

  if r.op = FLUSH then
    -- an mshr held by the flip is passed; a fill or victim entry is waited for
    if match = MATCH_FILL | match = MATCH_VICTIM then kill_from(3); return; end;
    if match = MATCH_MSHR & match_of(r.line) != MATCH_MSHR then kill_from(3); return; end;
    if match = MATCH_NONE & match_of(r.line) != MATCH_NONE then kill_from(3); return; end;
    if w != WAYS then
      if tag[w].state = T_M then
        assert tag[w].value = latest[r.line] "flush writes back a stale value";
        memory[r.line] := tag[w].value;
      end;
      if !(exists m: mshr_index_t do fill[m].valid & fill[m].way = w endexists) then
        undefine tag[w];
        tag[w].valid := false;
      end;
    end;
    flush_pending[r.line] := false;
    if !flush_pending[0] & !flush_pending[1] & !flush_waiting[0] & !flush_waiting[1] then
      flipping := false;
    end;
    undefine stage[3];
    stage[3].request.valid := false;
    return;
  end;

  -- the entry s2 matched was freed since (fill installed, victim drained): replay behind its waiters
  -- a closed fill entry has replayed its waiters: later requests replay behind them
  if match != MATCH_NONE & (match_of(r.line) = MATCH_NONE | fill_closed(r.line)) then
    kill_from(3);
    return;
  end;

  if match != MATCH_NONE then
    if !wait_free() then kill_from(3); return; end;
    push_wait(r);
    undefine stage[3];
    stage[3].request.valid := false;
    return;
  end;

  if w != WAYS then
    if r.op = LOAD then
      perform_load(r, tag[w].value);
    elsif tag[w].state = T_S then
      if !free_mshr_exists() | !wait_free() then kill_from(3); return; end;
      allocate(r.line, w, true);
      push_wait(r);
    elsif r.op = STORE then
      tag[w].state := T_M;
      perform_store(r, tag[w].value);
    else
      -- atomic or partial store on a hit: read now, write two cycles later
      if rmw.valid then kill_from(3); return; end;
      rmw.valid := true;
      rmw.line := r.line;
      rmw.way := w;
      rmw.op := r.op;
      rmw.seq := r.seq;
      rmw.read_value := tag[w].value;
      rmw.count := RMW_CYCLES;
      -- younger requests to the line are held out of the pipeline meanwhile
      hold_line(r.line);
    end;
  else
    if !free_mshr_exists() | !wait_free() | !victim_way_exists() then kill_from(3); return; end;
    v := victim_way();
    if tag[v].valid then
      if tag[v].state = T_M then
        if victim.valid then kill_from(3); return; end;
        victim.valid := true;
        victim.line := tag[v].line;
        victim.value := tag[v].value;
      end;
      undefine tag[v];
      tag[v].valid := false;
    end;
    allocate(r.line, v, r.op != LOAD);
    push_wait(r);
  end;
  undefine stage[3];
  stage[3].request.valid := false;
end;

-- fill path: complete satisfied waiters in order, replay the rest, then install
procedure fill_step();
var k: 0..WAITS;
    r: request_t;
    done: boolean;
begin
  done := false;
  for m: mshr_index_t do
    if !done & fill[m].valid & fill[m].ready then
      done := true;
      k := oldest_waiter(fill[m].line);
      if k != WAITS then
        r := wait_list[k];
        if r.op = LOAD then
          perform_load(r, fill[m].value);
          remove_wait(k);
        elsif fill[m].state = T_S then
          kill_from(3);
          replay_waiters(fill[m].line);
          fill[m].closed := true;
        elsif r.op = STORE then
          fill[m].state := T_M;
          perform_store(r, fill[m].value);
          remove_wait(k);
        else
          assert fill[m].value = latest[r.line] "atomic in the fill path reads a stale value";
          fill[m].state := T_M;
          perform_store(r, fill[m].value);
          remove_wait(k);
        end;
      else
        tag[fill[m].way].valid := true;
        tag[fill[m].way].line := fill[m].line;
        tag[fill[m].way].state := fill[m].state;
        tag[fill[m].way].value := fill[m].value;
        undefine fill[m];
        fill[m].valid := false;
      end;
    end;
  end;
end;

-- the write pass of a read-modify-write, or of a scrub (op LOAD)
procedure rmw_step();
var r: request_t;
begin
  if rmw.valid then
    if rmw.count > 0 then
      rmw.count := rmw.count - 1;
    else
      assert tag[rmw.way].valid & tag[rmw.way].line = rmw.line "read-modify-write lands in a way that lost its line";
      assert rmw.read_value = latest[rmw.line] "read-modify-write overwrites a newer value";
      if rmw.op != LOAD then
        r.valid := true;
        r.op := rmw.op;
        r.line := rmw.line;
        r.seq := rmw.seq;
        tag[rmw.way].state := T_M;
        perform_store(r, tag[rmw.way].value);
      else
        tag[rmw.way].value := rmw.read_value;
      end;
      undefine rmw;
      rmw.valid := false;
    end;
  end;
end;

function snoop_allowed(l: line_t): boolean;
begin
  return !line_busy(l) & !has_mshr(l) & !has_fill(l);
end;

-- snoop invalidate, answered against the tags or the victim entry
procedure snoop(l: line_t);
var w: 0..WAYS;
begin
  w := hit_way(l);
  if w != WAYS then
    if tag[w].state = T_M then
      assert tag[w].value = latest[l] "snoop data is not the latest";
      memory[l] := tag[w].value;
    end;
    undefine tag[w];
    tag[w].valid := false;
  end;
  if victim.valid & victim.line = l then
    memory[l] := victim.value;
    undefine victim;
    victim.valid := false;
    kill_from(3);
    replay_waiters(l);
  end;
end;

procedure grant_beat(m: mshr_index_t; shared: boolean);
begin
  mshr[m].beats := mshr[m].beats + 1;
  if mshr[m].beats = 2 then
    assert memory[mshr[m].line] = latest[mshr[m].line] "fill data is not the latest";
    fill[m].ready := true;
    fill[m].value := memory[mshr[m].line];
    fill[m].state := mshr[m].exclusive ? T_E : (shared ? T_S : T_E);
    -- the mshr is free at the last beat; the fill entry keeps the line's order
    undefine mshr[m];
    mshr[m].valid := false;
  end;
end;

procedure victim_drain();
var l: line_t;
begin
  l := victim.line;
  memory[l] := victim.value;
  undefine victim;
  victim.valid := false;
  kill_from(3);
  replay_waiters(l);
end;

function pipeline_holds(l: line_t): 0..3;
var n: 0..3;
begin
  n := 0;
  for s: stage_t do
    if stage[s].request.valid & stage[s].request.line = l then n := n + 1; end;
  end;
  return n;
end;

function quiescent(): boolean;
begin
  return (forall s: stage_t do !stage[s].request.valid endforall)
    & (forall m: mshr_index_t do !mshr[m].valid & !fill[m].valid endforall)
    & (forall i: 0..WAITS-1 do !wait_list[i].valid endforall)
    & replay_count() = 0 & !rmw.valid & !victim.valid & !kill_q & !flipping;
end;

-- one rule firing is one clock cycle; the parameters are this cycle's inputs
-- arrive: 0 none, 1 to 6 a new port request (op, line)
-- event: 0 none, 1 and 2 a grant beat to mshr 0 or 1, 3 and 4 the same as a shared grant,
-- 5 and 6 a snoop invalidate of line 0 or 1, 7 the victim write completes, 8 a flip starts
ruleset arrive: 0..6; reject: boolean; event: 0..8; scrub: boolean; share: boolean do
rule "cycle"
  (arrive != 0 -> (!draining & in_flight[(arrive - 1) % 2] < SEQS - 1 & in_flight[0] + in_flight[1] < IN_FLIGHT))
  & (reject -> (!FLIPS & stage[3].request.valid))
  & ((event >= 1 & event <= 2) -> (event - 1 < MSHRS & !flipping & mshr[event - 1].valid))
  & ((event >= 3 & event <= 4) -> (event - 3 < MSHRS & !flipping & mshr[event - 3].valid & !mshr[event - 3].exclusive & mshr[event - 3].beats = 1))
  & (event = 8 -> (FLIPS & !draining & !flipping))
  & (share -> (FLIPS & replay_count() > 0 & exists k: line_t do flush_waiting[k] endexists))
  & ((event >= 5 & event <= 6) -> (!draining & snoop_allowed(event - 5)))
  & (event = 7 -> victim.valid)
  & (scrub -> (!FLIPS & stage[3].request.valid & stage[3].request.op = LOAD & !rmw.valid))
==>
var r: request_t;
    l: line_t;
    w: 0..WAYS;
    load_hit: boolean;
    hold: boolean;
begin
  -- the kill of the cycle before reaches s0
  hold := kill_q;
  killed_now := false;

  if event >= 1 & event <= 2 then grant_beat(event - 1, false); end;
  if event >= 3 & event <= 4 then grant_beat(event - 3, true); end;
  if event >= 5 & event <= 6 then snoop(event - 5); end;
  if event = 7 then victim_drain(); end;
  if event = 8 then
    flipping := true;
    for k: line_t do flush_waiting[k] := true; flush_pending[k] := true; end;
  end;

  fill_step();
  rmw_step();

  -- s3
  if stage[3].request.valid then
    r := stage[3].request;
    w := stage[3].way;
    load_hit := !reject & stage[3].match = MATCH_NONE & w != WAYS & r.op = LOAD
      & tag[w].valid & tag[w].line = r.line;
    decide(reject);
    -- a corrected data error on a load hit schedules a scrub of the way
    if scrub & load_hit & !rmw.valid then
      if tag[w].valid & tag[w].line = r.line then
        rmw.valid := true;
        rmw.line := r.line;
        rmw.way := w;
        rmw.op := LOAD;
        rmw.seq := r.seq;
        rmw.read_value := tag[w].value;
        rmw.count := RMW_CYCLES;
        hold_line(r.line);
      end;
    end;
  end;

  -- s2 to s3; the match and the way see what s3 decided this cycle (bypass by set)
  if !stage[3].request.valid & stage[2].request.valid then
    stage[3] := stage[2];
    stage[3].match := match_of(stage[2].request.line);
    stage[3].way := hit_way(stage[2].request.line);
    undefine stage[2];
    stage[2].request.valid := false;
  end;

  if !stage[2].request.valid & stage[1].request.valid then
    stage[2] := stage[1];
    undefine stage[1];
    stage[1].request.valid := false;
  end;

  -- s0: replays first, then flip operations, then the port; a line under read-modify-write
  -- is held out. share stands for the slot in four that the arbitration share leaves a flip
  -- operation while the ring is not empty
  if !stage[1].request.valid & !hold & !killed_now then
    if replay_count() > 0 & !(share & exists k: line_t do flush_waiting[k] endexists) then
      if !line_busy(replay[0].line) then
        stage[1].request := replay[0];
        undefine stage[1].match;
        undefine stage[1].way;
        pop_replay();
      end;
    elsif exists k: line_t do flush_waiting[k] endexists then
      l := flush_waiting[0] ? 0 : 1;
      if !line_busy(l) then
        r.valid := true;
        r.line := l;
        r.op := FLUSH;
        r.seq := 0;
        flush_waiting[l] := false;
        stage[1].request := r;
        undefine stage[1].match;
        undefine stage[1].way;
      end;
    elsif arrive != 0 then
      l := (arrive - 1) % 2;
      if !line_busy(l) then
        r.valid := true;
        r.line := l;
        r.op := (arrive <= 2) ? LOAD : ((arrive <= 4) ? STORE : ATOMIC);
        r.seq := issued[l];
        issued[l] := (issued[l] + 1) % SEQS;
        in_flight[l] := in_flight[l] + 1;
        stage[1].request := r;
        undefine stage[1].match;
        undefine stage[1].way;
      end;
    end;
  end;
  kill_q := killed_now;
  killed_now := false;
end;
end;

rule "drain start"
  !draining
==>
begin
  draining := true;
end;

rule "drain done"
  draining & quiescent()
==>
begin
  draining := false;
end;

startstate
begin
  for s: stage_t do
    undefine stage[s];
    stage[s].request.valid := false;
  end;
  for w: way_t do
    undefine tag[w];
    tag[w].valid := false;
  end;
  for m: mshr_index_t do
    undefine mshr[m];
    mshr[m].valid := false;
    undefine fill[m];
    fill[m].valid := false;
  end;
  for i := 0 to WAITS - 1 do clear_request(wait_list[i]); end;
  for i := 0 to REPLAYS - 1 do clear_request(replay[i]); end;
  undefine rmw;
  rmw.valid := false;
  undefine victim;
  victim.valid := false;
  for l: line_t do
    memory[l] := 0;
    issued[l] := 0;
    performed[l] := 0;
    in_flight[l] := 0;
    latest[l] := 0;
  end;
  draining := false;
  kill_q := false;
  killed_now := false;
  flipping := false;
  for l: line_t do
    flush_waiting[l] := false;
    flush_pending[l] := false;
  end;
end;

invariant "one mshr per line"
  forall l: line_t do
    forall a: mshr_index_t do forall b: mshr_index_t do
      (a != b & mshr[a].valid & mshr[b].valid) -> mshr[a].line != mshr[b].line
    endforall endforall
  endforall;

invariant "one fill entry per line"
  forall a: mshr_index_t do forall b: mshr_index_t do
    (a != b & fill[a].valid & fill[b].valid) -> fill[a].line != fill[b].line
  endforall endforall;

invariant "no way holds a line twice"
  forall a: way_t do forall b: way_t do
    (a != b & tag[a].valid & tag[b].valid) -> tag[a].line != tag[b].line
  endforall endforall;

invariant "a filling line is not also in a way"
  forall m: mshr_index_t do
    fill[m].valid -> forall w: way_t do !(tag[w].valid & tag[w].line = fill[m].line & w != fill[m].way) endforall
  endforall;

-- a way under a fill or a read-modify-write is not read until that entry is done
invariant "every cached copy holds the latest value"
  forall w: way_t do
    (tag[w].valid & !way_reserved(w)) -> tag[w].value = latest[tag[w].line]
  endforall;
