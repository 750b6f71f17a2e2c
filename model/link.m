-- seaside-acc link protocol: home agent, device cache and a peer agent on two lines
-- DEVICE_MEMORY false: both lines are host memory (h build)
-- DEVICE_MEMORY true: both lines are device memory in one page with bias flips (d build)

const
  DEVICE_MEMORY: false;
  DEPTH: 2;
  SLOTS: 2;

type
  line_t: scalarset(2);
  slot_t: 0..SLOTS-1;
  gen_t: 0..1;
  count_t: 0..DEPTH;

  op_t: enum {
    RD_SHARED, RD_OWN, UPGRADE, DIRTY_EVICT, WB_CLEAN, BIAS_ACQUIRE,
    GRANT_S, GRANT_E, GRANT_M, RETRY, WB_ACK, BIAS_GRANT,
    SNP_INV, SNP_SHARED,
    RSP_I, RSP_S, RSP_I_FWD_M, RSP_S_FWD_M,
    HOST_RD, HOST_WR, HOST_WR_ACK, BIAS_GRANT_ACK,
    DATA_WRITEBACK, DATA_SNOOP, DATA_HOST_RD, DATA_GRANT, DATA_HOST_WR
  };

  chan_t: enum {
    D2H_REQ, D2H_SNPRSP, D2H_DATA, D2H_RSP,
    H2D_RSP, H2D_SNP, H2D_DATA, H2D_REQ
  };

  -- flag: with_data on grants, grant_pending on snoops
  -- slot and gen: request tag, or grant_tag on snoops
  -- fresh: the data holds the latest value in the line's write order
  msg_t: record
    op: op_t;
    line: line_t;
    slot: slot_t;
    gen: gen_t;
    flag: boolean;
    fresh: boolean;
  end;

  fifo_t: record
    count: count_t;
    entry: array [0..DEPTH-1] of msg_t;
  end;

  cache_t: enum {C_I, C_S, C_E, C_M};
  waiter_t: enum {W_LOAD, W_STORE};

  mshr_t: record
    valid: boolean;
    line: line_t;
    op: op_t;
    sent: boolean;
    to_memory: boolean;
    waiter: waiter_t;
    rsp_got: boolean;
    rsp_op: op_t;
    with_data: boolean;
    data_got: boolean;
    data_fresh: boolean;
    held: boolean;
    held_op: op_t;
  end;

  victim_kind_t: enum {V_DIRTY_EVICT, V_WB_CLEAN, V_MEMORY};

  victim_t: record
    valid: boolean;
    line: line_t;
    kind: victim_kind_t;
    fresh: boolean;
    issued: boolean;
  end;

  host_write_t: record
    header: boolean;
    older: boolean;
    data: boolean;
    fresh: boolean;
    issued: boolean;
  end;

  bias_t: enum {HOST_BIAS, DEVICE_BIAS};
  flip_t: enum {F_NONE, F_TO_HOST, F_TO_DEVICE, F_ACQUIRE};

  dev_dir_t: enum {D_I, D_S, D_O};
  peer_t: enum {P_I, P_S, P_M};

  dir_t: record
    dev: dev_dir_t;
    peer: peer_t;
    peer_fresh: boolean;
    gp: boolean;
    gp_slot: slot_t;
    gp_gen: gen_t;
  end;

  txn_kind_t: enum {T_DEVICE, T_PEER_READ, T_PEER_WRITE, T_RECALL};

  txn_t: record
    active: boolean;
    kind: txn_kind_t;
    slot: slot_t;
    gen: gen_t;
    grant: op_t;
    snoop_op: op_t;
    snoop_out: boolean;
    snprsp_got: boolean;
    snprsp_op: op_t;
    rd_out: boolean;
    data_got: boolean;
    data_fresh: boolean;
    dirty: boolean;
  end;

  writeback_t: record
    req: boolean;
    data: boolean;
    line: line_t;
    op: op_t;
    fresh: boolean;
  end;

  home_bias_t: enum {HOME_NORMAL, HOME_RECALL, HOME_GRANTED};

var
  chan: array [chan_t] of fifo_t;

  cache: array [line_t] of record state: cache_t; fresh: boolean; end;
  mshr: array [slot_t] of mshr_t;
  gen: array [slot_t] of gen_t;
  victim: victim_t;
  host_write: array [line_t] of host_write_t;
  memory: array [line_t] of boolean;
  bias: bias_t;
  flip: flip_t;

  dir: array [line_t] of dir_t;
  txn: array [line_t] of txn_t;
  writeback: writeback_t;
  host_write_out: array [line_t] of boolean;
  home_bias: home_bias_t;
  draining: boolean;

-- channels

-- two entries where order within a channel matters (requests and writebacks, grants and acks)
function capacity(c: chan_t): count_t;
begin
  return (c = D2H_REQ | c = H2D_RSP) ? DEPTH : 1;
end;

function room(c: chan_t; n: count_t): boolean;
begin
  return chan[c].count + n <= capacity(c);
end;

function head(c: chan_t): msg_t;
begin
  return chan[c].entry[0];
end;

procedure push(c: chan_t; m: msg_t);
begin
  assert chan[c].count < capacity(c) "channel overflow";
  chan[c].entry[chan[c].count] := m;
  chan[c].count := chan[c].count + 1;
end;

-- the gen of a free mshr that no tag names is set to zero so equivalent states merge
procedure tidy_gen();
var named: boolean;
begin
  for s: slot_t do
    if !mshr[s].valid then
      named := false;
      for l: line_t do
        if dir[l].gp then
          if dir[l].gp_slot = s then named := true; end;
        end;
      end;
      for i := 0 to DEPTH - 1 do
        if i < chan[H2D_SNP].count then
          if chan[H2D_SNP].entry[i].flag then
            if chan[H2D_SNP].entry[i].slot = s then named := true; end;
          end;
        end;
      end;
      if !named then gen[s] := 0; end;
    end;
  end;
end;

procedure pop(c: chan_t);
begin
  assert chan[c].count > 0 "channel underflow";
  for i := 0 to DEPTH - 1 do
    if i + 1 < DEPTH then chan[c].entry[i] := chan[c].entry[i + 1]; end;
  end;
  undefine chan[c].entry[DEPTH - 1];
  chan[c].count := chan[c].count - 1;
  tidy_gen();
end;

procedure send(c: chan_t; op: op_t; l: line_t);
var m: msg_t;
begin
  undefine m;
  m.op := op;
  m.line := l;
  push(c, m);
end;

procedure send_op(c: chan_t; op: op_t);
var m: msg_t;
begin
  undefine m;
  m.op := op;
  push(c, m);
end;

procedure send_tagged(c: chan_t; op: op_t; l: line_t; s: slot_t; g: gen_t; flag: boolean);
var m: msg_t;
begin
  undefine m;
  m.op := op;
  m.line := l;
  m.slot := s;
  m.gen := g;
  m.flag := flag;
  push(c, m);
end;

procedure send_data(c: chan_t; op: op_t; l: line_t; fresh: boolean);
var m: msg_t;
begin
  undefine m;
  m.op := op;
  m.line := l;
  m.fresh := fresh;
  push(c, m);
end;

function is_data(op: op_t): boolean;
begin
  return op = DATA_WRITEBACK | op = DATA_SNOOP | op = DATA_HOST_RD | op = DATA_GRANT | op = DATA_HOST_WR;
end;

function in_flight(c: chan_t; a: op_t; b: op_t; d: op_t; l: line_t; s: slot_t; g: gen_t): boolean;
begin
  for i := 0 to DEPTH - 1 do
    if i < chan[c].count then
      if (chan[c].entry[i].op = a | chan[c].entry[i].op = b | chan[c].entry[i].op = d)
         & chan[c].entry[i].line = l & chan[c].entry[i].slot = s & chan[c].entry[i].gen = g then
        return true;
      end;
    end;
  end;
  return false;
end;

-- a held snoop waits for its grant, or for the retry of a request the home has not granted
function hold_released_by_grant_or_retry(l: line_t; s: slot_t; g: gen_t): boolean;
begin
  return in_flight(H2D_RSP, GRANT_S, GRANT_E, GRANT_M, l, s, g)
         | in_flight(H2D_RSP, RETRY, RETRY, RETRY, l, s, g)
         | in_flight(D2H_REQ, RD_SHARED, RD_OWN, UPGRADE, l, s, g);
end;

-- a store makes every other copy of the line stale

procedure stale_all(l: line_t);
begin
  for c: chan_t do
    for i := 0 to DEPTH - 1 do
      if i < chan[c].count then
        if is_data(chan[c].entry[i].op) & chan[c].entry[i].line = l then
          chan[c].entry[i].fresh := false;
        end;
      end;
    end;
  end;
  memory[l] := false;
  if cache[l].state != C_I then cache[l].fresh := false; end;
  if dir[l].peer != P_I then dir[l].peer_fresh := false; end;
  for s: slot_t do
    if mshr[s].valid & mshr[s].line = l & mshr[s].data_got then mshr[s].data_fresh := false; end;
  end;
  if victim.valid & victim.line = l then victim.fresh := false; end;
  if host_write[l].data then host_write[l].fresh := false; end;
  if txn[l].active & txn[l].data_got then txn[l].data_fresh := false; end;
  if writeback.data & writeback.line = l then writeback.fresh := false; end;
end;

-- device side

function has_mshr(l: line_t): boolean;
begin
  return exists s: slot_t do mshr[s].valid & mshr[s].line = l endexists;
end;

function sent_mshr(l: line_t): boolean;
begin
  return exists s: slot_t do mshr[s].valid & mshr[s].line = l & mshr[s].sent endexists;
end;

function victim_holds(l: line_t): boolean;
begin
  return victim.valid & victim.line = l;
end;

function memory_write_pending(l: line_t): boolean;
begin
  return victim.valid & victim.line = l & victim.kind = V_MEMORY;
end;

function free_slot_exists(): boolean;
begin
  return exists s: slot_t do !mshr[s].valid endexists;
end;

-- lowest free mshr, a legal allocation policy that keeps the state space small
function free_slot(): slot_t;
begin
  for s: slot_t do
    if !mshr[s].valid then return s; end;
  end;
  error "no free mshr";
end;

procedure free_mshr(s: slot_t);
begin
  undefine mshr[s];
  mshr[s].valid := false;
  tidy_gen();
end;

procedure free_victim();
begin
  undefine victim;
  victim.valid := false;
end;

procedure set_invalid(l: line_t);
begin
  cache[l].state := C_I;
  undefine cache[l].fresh;
end;

procedure allocate(l: line_t; op: op_t; w: waiter_t);
var s: slot_t;
begin
  s := free_slot();
  undefine mshr[s];
  mshr[s].valid := true;
  mshr[s].line := l;
  mshr[s].op := op;
  mshr[s].sent := false;
  mshr[s].waiter := w;
  mshr[s].rsp_got := false;
  mshr[s].data_got := false;
  mshr[s].held := false;
  gen[s] := (gen[s] + 1) % 2;
end;

-- stores are partial, so the line they merge into must hold the latest value
procedure device_store(l: line_t);
begin
  assert cache[l].fresh "device store merges into a stale line";
  stale_all(l);
  cache[l].state := C_M;
  cache[l].fresh := true;
end;

-- answer a snoop against the current state: victim entry first, then the cache
procedure answer_snoop(l: line_t; op: op_t);
begin
  if DEVICE_MEMORY & bias = DEVICE_BIAS then
    error "snoop to a device-bias line";
  end;
  if victim_holds(l) then
    send(D2H_SNPRSP, RSP_I_FWD_M, l);
    send_data(D2H_DATA, DATA_SNOOP, l, victim.fresh);
    if cache[l].state != C_I then set_invalid(l); end;
    -- an unsent device memory write is cancelled: the home now owns the data
    if victim.kind = V_MEMORY & !victim.issued then free_victim(); end;
  else
    switch cache[l].state
    case C_M:
      if op = SNP_INV then
        send(D2H_SNPRSP, RSP_I_FWD_M, l);
        send_data(D2H_DATA, DATA_SNOOP, l, cache[l].fresh);
        set_invalid(l);
      else
        send(D2H_SNPRSP, RSP_S_FWD_M, l);
        send_data(D2H_DATA, DATA_SNOOP, l, cache[l].fresh);
        cache[l].state := C_S;
      end;
    case C_E, C_S:
      if op = SNP_INV then
        send(D2H_SNPRSP, RSP_I, l);
        set_invalid(l);
      else
        send(D2H_SNPRSP, RSP_S, l);
        cache[l].state := C_S;
      end;
    case C_I:
      send(D2H_SNPRSP, RSP_I, l);
    end;
  end;
end;

-- fill: perform the waiter, then answer a held snoop
procedure complete_fill(s: slot_t; state: cache_t; with_data: boolean; fresh: boolean);
var l: line_t;
begin
  l := mshr[s].line;
  if with_data then
    cache[l].fresh := fresh;
  else
    if cache[l].state != C_S then error "grant without data to a line the device does not hold"; end;
  end;
  cache[l].state := state;

  if mshr[s].waiter = W_LOAD then
    assert cache[l].fresh "device load after fill reads a stale value";
  else
    if state = C_S then error "store waiter granted shared"; end;
    device_store(l);
  end;

  if mshr[s].held then
    answer_snoop(l, mshr[s].held_op);
  end;

  free_mshr(s);
end;

function grant_state(op: op_t): cache_t;
begin
  switch op
  case GRANT_S: return C_S;
  case GRANT_E: return C_E;
  else return C_M;
  end;
end;

-- home side

procedure clear_gp(l: line_t);
begin
  dir[l].gp := false;
  undefine dir[l].gp_slot;
  undefine dir[l].gp_gen;
  tidy_gen();
end;

-- a request from an mshr shows that every earlier grant to that mshr was consumed
procedure heard_request(l: line_t; s: slot_t);
begin
  clear_gp(l);
  for k: line_t do
    if dir[k].gp & dir[k].gp_slot = s then clear_gp(k); end;
  end;
end;

procedure end_txn(l: line_t);
begin
  undefine txn[l];
  txn[l].active := false;
end;

procedure start_txn(l: line_t; kind: txn_kind_t);
begin
  undefine txn[l];
  txn[l].active := true;
  txn[l].kind := kind;
  txn[l].snoop_out := false;
  txn[l].snprsp_got := false;
  txn[l].rd_out := false;
  txn[l].data_got := false;
  txn[l].dirty := false;
end;

procedure send_snoop(l: line_t; op: op_t);
var m: msg_t;
begin
  undefine m;
  m.op := op;
  m.line := l;
  m.flag := dir[l].gp;
  if dir[l].gp then
    m.slot := dir[l].gp_slot;
    m.gen := dir[l].gp_gen;
  end;
  push(H2D_SNP, m);
  txn[l].snoop_out := true;
  txn[l].snoop_op := op;
end;

procedure send_grant(l: line_t; op: op_t; s: slot_t; g: gen_t; with_data: boolean; fresh: boolean);
var m: msg_t;
begin
  send_tagged(H2D_RSP, op, l, s, g, with_data);
  if with_data then
    undefine m;
    m.op := DATA_GRANT;
    m.line := l;
    m.slot := s;
    m.gen := g;
    m.fresh := fresh;
    push(H2D_DATA, m);
  end;
  dir[l].dev := (op = GRANT_S) ? D_S : D_O;
  dir[l].gp := true;
  dir[l].gp_slot := s;
  dir[l].gp_gen := g;
end;

procedure peer_take(l: line_t; state: peer_t; fresh: boolean);
begin
  dir[l].peer := state;
  dir[l].peer_fresh := fresh;
end;

procedure peer_store(l: line_t; fresh: boolean);
begin
  assert fresh "peer store merges into a stale line";
  dir[l].peer := P_M;
  stale_all(l);
  dir[l].peer_fresh := true;
end;

procedure peer_drop(l: line_t);
begin
  dir[l].peer := P_I;
  undefine dir[l].peer_fresh;
end;

procedure host_write_send(l: line_t; fresh: boolean);
begin
  send(H2D_REQ, HOST_WR, l);
  send_data(H2D_DATA, DATA_HOST_WR, l, fresh);
  host_write_out[l] := true;
end;

function page_idle(): boolean;
begin
  return forall l: line_t do cache[l].state = C_I & !sent_mshr(l) & !memory_write_pending(l) endforall;
end;

-- device rules

ruleset l: line_t do

  rule "device load hit"
    cache[l].state != C_I & !has_mshr(l) & !victim_holds(l)
  ==>
  begin
    assert cache[l].fresh "device load hit reads a stale value";
  end;

  rule "device load miss"
    !draining & cache[l].state = C_I & !has_mshr(l) & !victim_holds(l) & free_slot_exists()
  ==>
  begin
    allocate(l, RD_SHARED, W_LOAD);
  end;

  rule "device store hit"
    !draining & (cache[l].state = C_E | cache[l].state = C_M) & !has_mshr(l) & !victim_holds(l)
  ==>
  begin
    device_store(l);
  end;

  rule "device store miss"
    !draining & (cache[l].state = C_I | cache[l].state = C_S) & !has_mshr(l) & !victim_holds(l) & free_slot_exists()
  ==>
  begin
    allocate(l, (cache[l].state = C_S) ? UPGRADE : RD_OWN, W_STORE);
  end;

  -- a way with an outstanding request is reserved, so only lines without an mshr are evicted
  rule "device silent clean eviction"
    !draining & (cache[l].state = C_S | cache[l].state = C_E) & !has_mshr(l)
  ==>
  begin
    set_invalid(l);
  end;

  rule "device dirty eviction"
    !draining & cache[l].state = C_M & !has_mshr(l) & !victim.valid
    & (DEVICE_MEMORY | (room(D2H_REQ, 1) & room(D2H_DATA, 1)))
  ==>
  begin
    victim.valid := true;
    victim.line := l;
    victim.fresh := cache[l].fresh;
    if DEVICE_MEMORY then
      victim.kind := V_MEMORY;
      victim.issued := false;
    else
      victim.kind := V_DIRTY_EVICT;
      send(D2H_REQ, DIRTY_EVICT, l);
      send_data(D2H_DATA, DATA_WRITEBACK, l, cache[l].fresh);
    end;
    set_invalid(l);
  end;

  rule "device maintenance clean"
    !draining & !DEVICE_MEMORY & cache[l].state = C_M & !has_mshr(l) & !victim.valid
    & room(D2H_REQ, 1) & room(D2H_DATA, 1)
  ==>
  begin
    victim.valid := true;
    victim.line := l;
    victim.fresh := cache[l].fresh;
    victim.kind := V_WB_CLEAN;
    send(D2H_REQ, WB_CLEAN, l);
    send_data(D2H_DATA, DATA_WRITEBACK, l, cache[l].fresh);
    cache[l].state := C_E;
  end;

  rule "device flip flushes a line"
    DEVICE_MEMORY & (flip = F_TO_HOST | flip = F_TO_DEVICE)
    & cache[l].state != C_I & !sent_mshr(l) & (cache[l].state != C_M | !victim.valid)
  ==>
  begin
    if cache[l].state = C_M then
      victim.valid := true;
      victim.line := l;
      victim.fresh := cache[l].fresh;
      victim.kind := V_MEMORY;
      victim.issued := false;
    end;
    set_invalid(l);
  end;

  rule "device host write issue"
    DEVICE_MEMORY & host_write[l].header & host_write[l].data & !host_write[l].issued
    & (host_write[l].older | !memory_write_pending(l))
  ==>
  begin
    host_write[l].issued := true;
  end;

  rule "device host write response"
    DEVICE_MEMORY & host_write[l].issued & room(D2H_RSP, 1)
  ==>
  begin
    memory[l] := host_write[l].fresh;
    send(D2H_RSP, HOST_WR_ACK, l);
    host_write[l].header := false;
    host_write[l].data := false;
    host_write[l].issued := false;
    undefine host_write[l].fresh;
    undefine host_write[l].older;
  end;

end;

ruleset s: slot_t do

  rule "device send request"
    mshr[s].valid & !mshr[s].sent & (!DEVICE_MEMORY | flip = F_NONE)
    & ((DEVICE_MEMORY & bias = DEVICE_BIAS) | room(D2H_REQ, 1))
  ==>
  begin
    mshr[s].sent := true;
    if DEVICE_MEMORY & bias = DEVICE_BIAS then
      mshr[s].to_memory := true;
    else
      mshr[s].to_memory := false;
      send_tagged(D2H_REQ, mshr[s].op, mshr[s].line, s, gen[s], false);
    end;
  end;

  rule "device memory fill"
    mshr[s].valid & mshr[s].sent & mshr[s].to_memory
  ==>
  begin
    assert !memory_write_pending(mshr[s].line) & !host_write[mshr[s].line].header "device memory read passes a write";
    complete_fill(s, (mshr[s].waiter = W_STORE) ? C_M : C_E, true, memory[mshr[s].line]);
  end;

  rule "device grant fill"
    mshr[s].valid & mshr[s].rsp_got & (!mshr[s].with_data | mshr[s].data_got)
    & room(D2H_SNPRSP, 1) & room(D2H_DATA, 1)
  ==>
  begin
    complete_fill(s, grant_state(mshr[s].rsp_op), mshr[s].with_data, mshr[s].data_fresh);
  end;

end;

-- writes to one line reach device memory in the order the device accepted them
rule "device victim memory write issue"
  victim.valid & victim.kind = V_MEMORY & !victim.issued
  & !(host_write[victim.line].header & host_write[victim.line].older)
==>
begin
  victim.issued := true;
end;

rule "device victim memory write response"
  victim.valid & victim.kind = V_MEMORY & victim.issued
==>
begin
  memory[victim.line] := victim.fresh;
  free_victim();
end;

rule "device software flip to device bias"
  !draining & DEVICE_MEMORY & bias = HOST_BIAS & flip = F_NONE
==>
begin
  flip := F_TO_DEVICE;
end;

rule "device software flip to host bias"
  !draining & DEVICE_MEMORY & bias = DEVICE_BIAS & flip = F_NONE
==>
begin
  flip := F_TO_HOST;
end;

rule "device flip to host bias done"
  DEVICE_MEMORY & flip = F_TO_HOST & page_idle()
==>
begin
  bias := HOST_BIAS;
  flip := F_NONE;
end;

rule "device bias acquire"
  DEVICE_MEMORY & flip = F_TO_DEVICE & page_idle() & room(D2H_REQ, 1)
==>
begin
  send_op(D2H_REQ, BIAS_ACQUIRE);
  flip := F_ACQUIRE;
end;

-- device ingress

rule "device snoop hold"
  chan[H2D_SNP].count > 0
  & exists s: slot_t do
      mshr[s].valid & mshr[s].line = chan[H2D_SNP].entry[0].line & mshr[s].sent & !mshr[s].to_memory
      & (mshr[s].rsp_got
         | (chan[H2D_SNP].entry[0].flag & chan[H2D_SNP].entry[0].slot = s & chan[H2D_SNP].entry[0].gen = gen[s]))
    endexists
==>
var m: msg_t;
begin
  m := head(H2D_SNP);
  for s: slot_t do
    if mshr[s].valid & mshr[s].line = m.line & mshr[s].sent & !mshr[s].to_memory then
      if !mshr[s].rsp_got then
        assert hold_released_by_grant_or_retry(m.line, s, gen[s]) "held snoop waits for neither a grant nor a retry";
      end;
      if mshr[s].held then error "second snoop to a line with a held snoop"; end;
      mshr[s].held := true;
      mshr[s].held_op := m.op;
    end;
  end;
  pop(H2D_SNP);
end;

rule "device snoop answer"
  chan[H2D_SNP].count > 0 & room(D2H_SNPRSP, 1) & room(D2H_DATA, 1)
  & !exists s: slot_t do
      mshr[s].valid & mshr[s].line = chan[H2D_SNP].entry[0].line & mshr[s].sent & !mshr[s].to_memory
      & (mshr[s].rsp_got
         | (chan[H2D_SNP].entry[0].flag & chan[H2D_SNP].entry[0].slot = s & chan[H2D_SNP].entry[0].gen = gen[s]))
    endexists
==>
var m: msg_t;
begin
  m := head(H2D_SNP);
  answer_snoop(m.line, m.op);
  pop(H2D_SNP);
end;

rule "device response"
  chan[H2D_RSP].count > 0 & room(D2H_SNPRSP, 1) & room(D2H_DATA, 1) & room(D2H_RSP, 1)
==>
var m: msg_t;
    s: slot_t;
begin
  m := head(H2D_RSP);
  switch m.op
  case GRANT_S, GRANT_E, GRANT_M:
    s := m.slot;
    if !(mshr[s].valid & mshr[s].line = m.line & gen[s] = m.gen & mshr[s].sent
         & !mshr[s].to_memory & !mshr[s].rsp_got) then
      error "grant for no outstanding request";
    end;
    if !m.flag & mshr[s].data_got then error "grant without data after grant data"; end;
    mshr[s].rsp_got := true;
    mshr[s].rsp_op := m.op;
    mshr[s].with_data := m.flag;
  case RETRY:
    s := m.slot;
    if !(mshr[s].valid & mshr[s].line = m.line & gen[s] = m.gen & mshr[s].sent
         & !mshr[s].to_memory & !mshr[s].rsp_got & !mshr[s].data_got) then
      error "retry for no outstanding request";
    end;
    mshr[s].sent := false;
    undefine mshr[s].to_memory;
    if mshr[s].held then
      answer_snoop(m.line, mshr[s].held_op);
      mshr[s].held := false;
      undefine mshr[s].held_op;
    end;
  case WB_ACK:
    if !(victim.valid & victim.line = m.line & victim.kind != V_MEMORY) then
      error "writeback ack for no writeback";
    end;
    free_victim();
  case BIAS_GRANT:
    if !(DEVICE_MEMORY & flip = F_ACQUIRE) then error "bias grant without bias acquire"; end;
    bias := DEVICE_BIAS;
    flip := F_NONE;
    send_op(D2H_RSP, BIAS_GRANT_ACK);
  else
    error "unexpected message on h2d rsp";
  end;
  pop(H2D_RSP);
end;

rule "device data"
  chan[H2D_DATA].count > 0
==>
var m: msg_t;
    s: slot_t;
begin
  m := head(H2D_DATA);
  switch m.op
  case DATA_GRANT:
    s := m.slot;
    if !(mshr[s].valid & mshr[s].line = m.line & gen[s] = m.gen & mshr[s].sent
         & !mshr[s].to_memory & !mshr[s].data_got) then
      error "grant data for no outstanding request";
    end;
    if mshr[s].rsp_got & !mshr[s].with_data then error "grant data after a grant without data"; end;
    mshr[s].data_got := true;
    mshr[s].data_fresh := m.fresh;
  case DATA_HOST_WR:
    if !DEVICE_MEMORY | host_write[m.line].data then error "unexpected host write data"; end;
    host_write[m.line].data := true;
    host_write[m.line].fresh := m.fresh;
  else
    error "unexpected message on h2d data";
  end;
  pop(H2D_DATA);
end;

-- a host request to a device-bias page flips the page to host bias first
rule "device host request flips page"
  chan[H2D_REQ].count > 0 & bias = DEVICE_BIAS & flip = F_NONE
==>
begin
  flip := F_TO_HOST;
end;

-- served as host bias until bias grant, also while a flip to device bias is under way
rule "device host read"
  chan[H2D_REQ].count > 0 & chan[H2D_REQ].entry[0].op = HOST_RD & bias = HOST_BIAS & flip != F_TO_HOST
  & !memory_write_pending(chan[H2D_REQ].entry[0].line) & !host_write[chan[H2D_REQ].entry[0].line].header
  & room(D2H_DATA, 1)
==>
var l: line_t;
begin
  l := chan[H2D_REQ].entry[0].line;
  send_data(D2H_DATA, DATA_HOST_RD, l, memory[l]);
  pop(H2D_REQ);
end;

rule "device host write"
  chan[H2D_REQ].count > 0 & chan[H2D_REQ].entry[0].op = HOST_WR & bias = HOST_BIAS & flip != F_TO_HOST
==>
var l: line_t;
begin
  l := chan[H2D_REQ].entry[0].line;
  if host_write[l].header then error "second host write to a line"; end;
  host_write[l].header := true;
  host_write[l].older := !memory_write_pending(l);
  pop(H2D_REQ);
end;

-- home rules

-- the home retries a request while the line is busy; the device cannot tell why it was retried
rule "home retry"
  chan[D2H_REQ].count > 0 & room(H2D_RSP, 1)
  & (chan[D2H_REQ].entry[0].op = RD_SHARED | chan[D2H_REQ].entry[0].op = RD_OWN | chan[D2H_REQ].entry[0].op = UPGRADE)
  & (txn[chan[D2H_REQ].entry[0].line].active | home_bias != HOME_NORMAL)
==>
var m: msg_t;
begin
  m := head(D2H_REQ);
  if home_bias = HOME_RECALL then error "device request during recall"; end;
  heard_request(m.line, m.slot);
  send_tagged(H2D_RSP, RETRY, m.line, m.slot, m.gen, false);
  pop(D2H_REQ);
end;

rule "home request"
  chan[D2H_REQ].count > 0 & room(H2D_RSP, 1) & room(H2D_DATA, 1) & room(H2D_REQ, 1)
  & (chan[D2H_REQ].entry[0].op = RD_SHARED | chan[D2H_REQ].entry[0].op = RD_OWN | chan[D2H_REQ].entry[0].op = UPGRADE)
  & !txn[chan[D2H_REQ].entry[0].line].active & home_bias = HOME_NORMAL
==>
var m: msg_t;
    l: line_t;
    grant: op_t;
begin
  m := head(D2H_REQ);
  l := m.line;
  heard_request(l, m.slot);
  if m.op = UPGRADE & dir[l].dev = D_O then error "upgrade from an owner"; end;

  if dir[l].peer = P_M then
    send_grant(l, GRANT_M, m.slot, m.gen, true, dir[l].peer_fresh);
    peer_drop(l);
  elsif m.op = UPGRADE & dir[l].dev = D_S then
    peer_drop(l);
    send_grant(l, GRANT_M, m.slot, m.gen, false, false);
  else
    if m.op = RD_SHARED then
      grant := (dir[l].peer = P_I) ? GRANT_E : GRANT_S;
    else
      grant := GRANT_M;
      peer_drop(l);
    end;
    if DEVICE_MEMORY then
      start_txn(l, T_DEVICE);
      txn[l].slot := m.slot;
      txn[l].gen := m.gen;
      txn[l].grant := grant;
      txn[l].rd_out := true;
      send(H2D_REQ, HOST_RD, l);
    else
      send_grant(l, grant, m.slot, m.gen, true, memory[l]);
    end;
  end;
  pop(D2H_REQ);
end;

rule "home writeback request"
  chan[D2H_REQ].count > 0 & (chan[D2H_REQ].entry[0].op = DIRTY_EVICT | chan[D2H_REQ].entry[0].op = WB_CLEAN)
==>
var m: msg_t;
begin
  m := head(D2H_REQ);
  if writeback.req | (writeback.data & writeback.line != m.line) then error "second writeback"; end;
  writeback.req := true;
  writeback.line := m.line;
  writeback.op := m.op;
  clear_gp(m.line);
  pop(D2H_REQ);
end;

-- a bias acquire can overtake the ack of the previous bias grant; it waits for that ack
rule "home bias acquire"
  chan[D2H_REQ].count > 0 & chan[D2H_REQ].entry[0].op = BIAS_ACQUIRE & home_bias != HOME_GRANTED
==>
begin
  if !DEVICE_MEMORY | home_bias != HOME_NORMAL then error "unexpected bias acquire"; end;
  home_bias := HOME_RECALL;
  pop(D2H_REQ);
end;

rule "home writeback done"
  writeback.req & writeback.data & room(H2D_RSP, 1)
==>
var l: line_t;
begin
  l := writeback.line;
  -- a writeback from an agent that no longer owns the line is dropped
  if dir[l].dev = D_O then
    memory[l] := writeback.fresh;
    if writeback.op = DIRTY_EVICT then dir[l].dev := D_I; end;
  end;
  send(H2D_RSP, WB_ACK, l);
  undefine writeback;
  writeback.req := false;
  writeback.data := false;
end;

rule "home data"
  chan[D2H_DATA].count > 0
==>
var m: msg_t;
begin
  m := head(D2H_DATA);
  switch m.op
  case DATA_WRITEBACK:
    if writeback.data | (writeback.req & writeback.line != m.line) then error "unexpected writeback data"; end;
    writeback.data := true;
    writeback.line := m.line;
    writeback.fresh := m.fresh;
  case DATA_SNOOP:
    if !(txn[m.line].active & txn[m.line].snoop_out & !txn[m.line].data_got) then
      error "unexpected snoop data";
    end;
    txn[m.line].data_got := true;
    txn[m.line].data_fresh := m.fresh;
    txn[m.line].dirty := true;
  case DATA_HOST_RD:
    if !(txn[m.line].active & txn[m.line].rd_out) then error "unexpected host read data"; end;
    txn[m.line].rd_out := false;
    txn[m.line].data_got := true;
    txn[m.line].data_fresh := m.fresh;
  else
    error "unexpected message on d2h data";
  end;
  pop(D2H_DATA);
end;

rule "home snoop response"
  chan[D2H_SNPRSP].count > 0
==>
var m: msg_t;
begin
  m := head(D2H_SNPRSP);
  if !(txn[m.line].active & txn[m.line].snoop_out & !txn[m.line].snprsp_got) then
    error "unexpected snoop response";
  end;
  if txn[m.line].snoop_op = SNP_INV & (m.op = RSP_S | m.op = RSP_S_FWD_M) then
    error "shared answer to an invalidating snoop";
  end;
  txn[m.line].snprsp_got := true;
  txn[m.line].snprsp_op := m.op;
  clear_gp(m.line);
  pop(D2H_SNPRSP);
end;

rule "home device response"
  chan[D2H_RSP].count > 0
==>
var m: msg_t;
begin
  m := head(D2H_RSP);
  switch m.op
  case HOST_WR_ACK:
    if !host_write_out[m.line] then error "unexpected host write ack"; end;
    host_write_out[m.line] := false;
  case BIAS_GRANT_ACK:
    if home_bias != HOME_GRANTED then error "unexpected bias grant ack"; end;
    home_bias := HOME_NORMAL;
  else
    error "unexpected message on d2h rsp";
  end;
  pop(D2H_RSP);
end;

ruleset l: line_t do

  rule "home snoop done"
    txn[l].active & txn[l].snoop_out & txn[l].snprsp_got
    & ((txn[l].snprsp_op != RSP_I_FWD_M & txn[l].snprsp_op != RSP_S_FWD_M) | txn[l].data_got)
  ==>
  begin
    switch txn[l].snprsp_op
    case RSP_I, RSP_I_FWD_M: dir[l].dev := D_I;
    else dir[l].dev := D_S;
    end;
    txn[l].snoop_out := false;
  end;

  rule "home memory read"
    txn[l].active & !txn[l].snoop_out & !txn[l].rd_out & !txn[l].data_got
    & (txn[l].kind = T_PEER_READ | (txn[l].kind = T_PEER_WRITE & dir[l].peer = P_I))
    & (!DEVICE_MEMORY | (room(H2D_REQ, 1) & home_bias != HOME_GRANTED))
  ==>
  begin
    if DEVICE_MEMORY then
      send(H2D_REQ, HOST_RD, l);
      txn[l].rd_out := true;
    else
      txn[l].data_got := true;
      txn[l].data_fresh := memory[l];
    end;
  end;

  rule "home transaction done"
    txn[l].active & !txn[l].snoop_out & !txn[l].rd_out
    & (txn[l].data_got | txn[l].kind = T_RECALL | (txn[l].kind = T_PEER_WRITE & dir[l].peer = P_S))
    & room(H2D_RSP, 1) & room(H2D_DATA, 1)
    & (!DEVICE_MEMORY | (room(H2D_REQ, 1) & !host_write_out[l]))
  ==>
  begin
    switch txn[l].kind
    case T_DEVICE:
      send_grant(l, txn[l].grant, txn[l].slot, txn[l].gen, true, txn[l].data_fresh);
    case T_PEER_READ:
      if txn[l].dirty & dir[l].dev = D_I then
        peer_take(l, P_M, txn[l].data_fresh);
      else
        if txn[l].dirty then
          if DEVICE_MEMORY then
            host_write_send(l, txn[l].data_fresh);
          else
            memory[l] := txn[l].data_fresh;
          end;
        end;
        peer_take(l, P_S, txn[l].data_fresh);
      end;
    case T_PEER_WRITE:
      if txn[l].data_got then
        peer_store(l, txn[l].data_fresh);
      else
        peer_store(l, dir[l].peer_fresh);
      end;
    case T_RECALL:
      if txn[l].dirty then
        host_write_send(l, txn[l].data_fresh);
      end;
    end;
    end_txn(l);
  end;

  rule "peer load hit"
    dir[l].peer != P_I
  ==>
  begin
    assert dir[l].peer_fresh "peer load reads a stale value";
  end;

  rule "peer read miss"
    !draining & dir[l].peer = P_I & !txn[l].active & home_bias = HOME_NORMAL & room(H2D_SNP, 1)
  ==>
  begin
    if dir[l].dev = D_O then
      start_txn(l, T_PEER_READ);
      send_snoop(l, SNP_SHARED);
    elsif DEVICE_MEMORY then
      start_txn(l, T_PEER_READ);
    else
      peer_take(l, P_S, memory[l]);
    end;
  end;

  rule "peer write miss"
    !draining & dir[l].peer != P_M & !txn[l].active & home_bias = HOME_NORMAL & room(H2D_SNP, 1)
  ==>
  begin
    if dir[l].dev != D_I then
      start_txn(l, T_PEER_WRITE);
      send_snoop(l, SNP_INV);
    elsif dir[l].peer = P_S then
      peer_store(l, dir[l].peer_fresh);
    elsif DEVICE_MEMORY then
      start_txn(l, T_PEER_WRITE);
    else
      peer_store(l, memory[l]);
    end;
  end;

  rule "peer evict"
    !draining & dir[l].peer != P_I & !txn[l].active
    & (dir[l].peer = P_S | !DEVICE_MEMORY | (room(H2D_REQ, 1) & room(H2D_DATA, 1) & !host_write_out[l]))
  ==>
  begin
    if dir[l].peer = P_M then
      if DEVICE_MEMORY then
        host_write_send(l, dir[l].peer_fresh);
      else
        memory[l] := dir[l].peer_fresh;
      end;
    end;
    peer_drop(l);
  end;

  rule "home recall device copy"
    DEVICE_MEMORY & home_bias = HOME_RECALL & !txn[l].active & dir[l].dev != D_I & room(H2D_SNP, 1)
  ==>
  begin
    start_txn(l, T_RECALL);
    send_snoop(l, SNP_INV);
  end;

  rule "home recall peer copy"
    DEVICE_MEMORY & home_bias = HOME_RECALL & !txn[l].active & dir[l].peer != P_I
    & (dir[l].peer = P_S | (room(H2D_REQ, 1) & room(H2D_DATA, 1) & !host_write_out[l]))
  ==>
  begin
    if dir[l].peer = P_M then
      host_write_send(l, dir[l].peer_fresh);
    end;
    peer_drop(l);
  end;

end;

-- bias grant only after every recall snoop, host read and host write ack
rule "home bias grant"
  DEVICE_MEMORY & home_bias = HOME_RECALL & room(H2D_RSP, 1)
  & forall l: line_t do
      dir[l].dev = D_I & dir[l].peer = P_I & !txn[l].active & !host_write_out[l]
    endforall
==>
begin
  send_op(H2D_RSP, BIAS_GRANT);
  home_bias := HOME_GRANTED;
end;

startstate
begin
  for c: chan_t do
    undefine chan[c];
    chan[c].count := 0;
  end;
  for l: line_t do
    cache[l].state := C_I;
    undefine cache[l].fresh;
    undefine host_write[l];
    host_write[l].header := false;
    host_write[l].data := false;
    host_write[l].issued := false;
    memory[l] := true;
    undefine dir[l];
    dir[l].dev := D_I;
    dir[l].peer := P_I;
    dir[l].gp := false;
    undefine txn[l];
    txn[l].active := false;
    host_write_out[l] := false;
  end;
  for s: slot_t do
    undefine mshr[s];
    mshr[s].valid := false;
    gen[s] := 0;
  end;
  undefine victim;
  victim.valid := false;
  bias := HOST_BIAS;
  flip := F_NONE;
  undefine writeback;
  writeback.req := false;
  writeback.data := false;
  home_bias := HOME_NORMAL;
  draining := false;
end;

-- checks

invariant "one writable copy or only read-only copies"
  forall l: line_t do
    ((cache[l].state = C_E | cache[l].state = C_M) -> dir[l].peer = P_I)
    & (dir[l].peer = P_M -> cache[l].state = C_I)
  endforall;

invariant "every valid copy holds the latest value"
  forall l: line_t do
    (cache[l].state != C_I -> cache[l].fresh) & (dir[l].peer != P_I -> dir[l].peer_fresh)
  endforall;

invariant "the host holds no copy of a device-bias line"
  DEVICE_MEMORY & bias = DEVICE_BIAS
  -> forall l: line_t do dir[l].peer = P_I endforall;

function quiescent(): boolean;
begin
  return (forall c: chan_t do chan[c].count = 0 endforall)
    & (forall s: slot_t do !mshr[s].valid endforall)
    & !victim.valid & flip = F_NONE & home_bias = HOME_NORMAL & !writeback.req & !writeback.data
    & (forall l: line_t do !txn[l].active & !host_write_out[l] & !host_write[l].header endforall);
end;

-- while draining nothing new starts, so a state that cannot reach quiescence is a deadlock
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
