-- One TCDM bank cycle by cycle, with two harts and a DMA port

const
  HARTS: 2;
  PORTS: 3;
  DMA_PORT: 2;
  WORDS: 2;
  MAX_WAIT: 4;

  -- False drops the second bank cycle of a read-modify-write, which gives
  -- the SRAM port conflict that the hold prevents.
  RMW_HOLDS_BANK: true;

type
  port_t: 0..PORTS-1;
  port_or_none_t: 0..PORTS;
  hart_t: 0..HARTS-1;
  addr_t: 0..WORDS-1;
  value_t: 0..3;
  depth_t: 0..2;
  wait_t: 0..MAX_WAIT;

  op_t: enum { OP_NONE, OP_SW, OP_SB, OP_AMOADD, OP_LR, OP_SC };

  -- index into a port's request menu, 0 is no request
  choice_t: 0..7;

  request_t: record
    valid: boolean;
    op: op_t;
    addr: addr_t;
  end;

  stage_t: record
    valid: boolean;
    port: port_t;
    op: op_t;
    addr: addr_t;
    rdata: value_t;
    sc_ok: boolean;
    ahead: depth_t;
    expect_data: value_t;
    expect_ok: boolean;
  end;

  reservation_t: record
    valid: boolean;
    addr: addr_t;
  end;

var
  req: array[port_t] of request_t;
  s1: stage_t;
  s2: stage_t;
  mem: array[addr_t] of value_t;
  resv: array[hart_t] of reservation_t;
  rr: port_t;

  -- The reference applies each request atomically at its grant, which is
  -- the serial order the bank promises.
  ref_mem: array[addr_t] of value_t;
  ref_resv: array[hart_t] of reservation_t;
  in_flight: array[port_t] of depth_t;
  wait: array[port_t] of wait_t;

-- op helpers

function is_rmw(op: op_t): boolean;
begin
  return op = OP_SB | op = OP_AMOADD;
end;

function returns_data(op: op_t): boolean;
begin
  return op = OP_LR | op = OP_AMOADD;
end;

-- Each port stores its own value so that a lost write shows in the data.
function store_value(p: port_t): value_t;
begin
  return p + 1;
end;

-- A byte store sets the low half of the word and keeps the high half.
function merge_byte(old: value_t): value_t;
begin
  if old >= 2 then
    return 3;
  else
    return 1;
  end;
end;

function amo_add(old: value_t): value_t;
begin
  return (old + 1) % 4;
end;

function rmw_result(op: op_t; old: value_t): value_t;
begin
  if op = OP_SB then
    return merge_byte(old);
  else
    return amo_add(old);
  end;
end;

-- arbitration

function bank_held(): boolean;
begin
  return RMW_HOLDS_BANK & s1.valid & is_rmw(s1.op);
end;

function winner(): port_or_none_t;
var
  p: port_t;
begin
  if bank_held() then
    return PORTS;
  end;
  for k: port_t do
    p := (rr + k) % PORTS;
    if req[p].valid then
      return p;
    end;
  end;
  return PORTS;
end;

-- request menus
--
-- Word 1 is only reached by LR and SC. It is there to show that a
-- reservation is kept by its address and not only by the bank.

function choice_op(p: port_t; c: choice_t): op_t;
begin
  switch p
  case 0:
    switch c
    case 1: return OP_AMOADD;
    case 2, 3: return OP_LR;
    case 4, 5: return OP_SC;
    else return OP_NONE;
    end;
  case 1:
    switch c
    case 1: return OP_SW;
    case 2: return OP_SB;
    case 3: return OP_AMOADD;
    case 4, 5: return OP_LR;
    case 6, 7: return OP_SC;
    else return OP_NONE;
    end;
  else
    switch c
    case 1: return OP_SW;
    else return OP_NONE;
    end;
  end;
end;

function choice_addr(p: port_t; c: choice_t): addr_t;
begin
  if (p = 0 & (c = 3 | c = 5)) | (p = 1 & (c = 5 | c = 7)) then
    return 1;
  else
    return 0;
  end;
end;

function choice_last(p: port_t): choice_t;
begin
  switch p
  case 0: return 5;
  case 1: return 7;
  else return 1;
  end;
end;

-- A port with a request still waiting for its grant keeps it unchanged.
function choice_ok(p: port_t; c: choice_t): boolean;
begin
  return c <= choice_last(p) & (c = 0 | !req[p].valid);
end;

-- reference model

procedure ref_clear(a: addr_t);
begin
  for h: hart_t do
    if ref_resv[h].valid & ref_resv[h].addr = a then
      undefine ref_resv[h];
      ref_resv[h].valid := false;
    end;
  end;
end;

procedure ref_apply(p: port_t; op: op_t; a: addr_t; var entry: stage_t);
begin
  switch op
  case OP_SW:
    ref_mem[a] := store_value(p);
    ref_clear(a);
  case OP_SB, OP_AMOADD:
    entry.expect_data := ref_mem[a];
    ref_mem[a] := rmw_result(op, ref_mem[a]);
    ref_clear(a);
  case OP_LR:
    entry.expect_data := ref_mem[a];
    ref_resv[p].valid := true;
    ref_resv[p].addr := a;
  case OP_SC:
    entry.expect_ok := ref_resv[p].valid & ref_resv[p].addr = a;
    undefine ref_resv[p];
    ref_resv[p].valid := false;
    if entry.expect_ok then
      ref_mem[a] := store_value(p);
      ref_clear(a);
    end;
  else
  end;
  if op != OP_SC then
    undefine entry.expect_ok;
  end;
  if !returns_data(op) then
    undefine entry.expect_data;
  end;
end;

-- bank pipeline

procedure clear_reservations(a: addr_t);
begin
  for h: hart_t do
    if resv[h].valid & resv[h].addr = a then
      undefine resv[h];
      resv[h].valid := false;
    end;
  end;
end;

procedure respond();
begin
  assert in_flight[s2.port] > 0 "response without a request";
  assert s2.ahead = 0 "response overtook an older one of its port";
  in_flight[s2.port] := in_flight[s2.port] - 1;
  if s1.valid & s1.port = s2.port then
    s1.ahead := s1.ahead - 1;
  end;

  if returns_data(s2.op) then
    assert s2.rdata = s2.expect_data "response data differs from the serial order";
  end;
  if s2.op = OP_SC then
    assert s2.sc_ok = s2.expect_ok "SC result differs from the serial order";
  end;

  -- second cycle of a read-modify-write
  if is_rmw(s2.op) then
    assert !s1.valid "SRAM read and RMW write in one cycle";
    mem[s2.addr] := rmw_result(s2.op, s2.rdata);
  end;
end;

procedure access(var entry: stage_t);
var
  h: hart_t;
begin
  switch entry.op
  case OP_SW:
    mem[entry.addr] := store_value(entry.port);
    clear_reservations(entry.addr);
  case OP_SB, OP_AMOADD:
    entry.rdata := mem[entry.addr];
    clear_reservations(entry.addr);
  case OP_LR:
    h := entry.port;
    entry.rdata := mem[entry.addr];
    resv[h].valid := true;
    resv[h].addr := entry.addr;
  case OP_SC:
    h := entry.port;
    entry.sc_ok := resv[h].valid & resv[h].addr = entry.addr;
    undefine resv[h];
    resv[h].valid := false;
    if entry.sc_ok then
      mem[entry.addr] := store_value(entry.port);
      clear_reservations(entry.addr);
    end;
  else
  end;
end;

procedure present(p: port_t; op: op_t; a: addr_t);
begin
  if op != OP_NONE then
    req[p].valid := true;
    req[p].op := op;
    req[p].addr := a;
  end;
end;

ruleset c0: choice_t; c1: choice_t; c2: choice_t do
  rule "cycle"
    choice_ok(0, c0) &
    choice_ok(1, c1) &
    choice_ok(2, c2)
  ==>
  var
    w: port_or_none_t;
    granted: stage_t;
  begin
    -- new requests
    present(0, choice_op(0, c0), choice_addr(0, c0));
    present(1, choice_op(1, c1), choice_addr(1, c1));
    present(2, choice_op(2, c2), choice_addr(2, c2));
    w := winner();

    -- S2 response
    if s2.valid then
      respond();
    end;

    -- S1 SRAM access
    if s1.valid then
      access(s1);
    end;
    s2 := s1;

    -- grant
    undefine granted;
    granted.valid := false;
    if w != PORTS then
      granted.valid := true;
      granted.port := w;
      granted.op := req[w].op;
      granted.addr := req[w].addr;
      granted.ahead := in_flight[w];
      in_flight[w] := in_flight[w] + 1;
      ref_apply(w, granted.op, granted.addr, granted);
      undefine req[w];
      req[w].valid := false;
      rr := (w + 1) % PORTS;
    end;
    s1 := granted;

    -- grant latency bound
    for p: port_t do
      if req[p].valid then
        assert wait[p] < MAX_WAIT "request waited too long for its grant";
        wait[p] := wait[p] + 1;
      else
        wait[p] := 0;
      end;
    end;
  end;
end;

startstate
begin
  undefine req;
  undefine s1;
  undefine s2;
  undefine resv;
  undefine ref_resv;
  for p: port_t do
    req[p].valid := false;
    in_flight[p] := 0;
    wait[p] := 0;
  end;
  for h: hart_t do
    resv[h].valid := false;
    ref_resv[h].valid := false;
  end;
  for a: addr_t do
    mem[a] := 0;
    ref_mem[a] := 0;
  end;
  s1.valid := false;
  s2.valid := false;
  rr := 0;
end;

-- idle stages keep no stale fields
invariant "idle fields undefined"
  (req[0].valid | isundefined(req[0].op)) &
  (req[1].valid | isundefined(req[1].op)) &
  (req[2].valid | isundefined(req[2].op)) &
  (s1.valid | isundefined(s1.op)) &
  (s2.valid | isundefined(s2.op));

invariant "one response owed per granted request"
  forall p: port_t do
    in_flight[p] = (s1.valid & s1.port = p ? 1 : 0) + (s2.valid & s2.port = p ? 1 : 0)
  end;

invariant "memory matches the serial order when the bank is empty"
  (s1.valid | s2.valid) |
  (forall a: addr_t do mem[a] = ref_mem[a] end &
   forall h: hart_t do
     resv[h].valid = ref_resv[h].valid &
     (!resv[h].valid | resv[h].addr = ref_resv[h].addr)
   end);
