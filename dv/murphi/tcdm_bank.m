-- One TCDM bank, cycle by cycle, with two harts and a DMA port.
--
-- Every rule firing is one clock cycle. The cycle answers the request in
-- S2, lets the request in S1 access the SRAM, grants one new request and
-- then lets every idle port present a new one. The ghost state (ref_mem,
-- ref_resv and the expected values in each stage) applies each request
-- atomically at its grant, which is the serial order the bank promises.

const
  HARTS: 2;
  PORTS: 3;
  DMA_PORT: 2;
  WORDS: 2;
  MAX_WAIT: 5;

  -- Leave true. False drops the second bank cycle of a read-modify-write
  -- and exists only to show the SRAM port conflict it prevents.
  RMW_HOLDS_BANK: true;

type
  port_t: 0..PORTS-1;
  port_or_none_t: 0..PORTS;
  hart_t: 0..HARTS-1;
  addr_t: 0..WORDS-1;
  value_t: 0..3;
  depth_t: 0..2;
  wait_t: 0..MAX_WAIT;

  op_t: enum { OP_NONE, OP_LW, OP_SW, OP_SB, OP_AMOADD, OP_LR, OP_SC };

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

  -- ghost state
  ref_mem: array[addr_t] of value_t;
  ref_resv: array[hart_t] of reservation_t;
  in_flight: array[port_t] of depth_t;
  wait: array[port_t] of wait_t;

-- op helpers

function is_rmw(op: op_t): boolean;
begin
  return op = OP_SB | op = OP_AMOADD;
end;

function is_write(op: op_t): boolean;
begin
  return op = OP_SW | op = OP_SB | op = OP_AMOADD;
end;

function returns_data(op: op_t): boolean;
begin
  return op = OP_LW | op = OP_LR | op = OP_AMOADD;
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

-- A new request is legal for the port kind, and only where the port is free
-- after this cycle. Idle choices use address 0 so each next state comes once.
function choice_ok(p: port_t; op: op_t; a: addr_t; w: port_or_none_t): boolean;
begin
  if op = OP_NONE then
    return a = 0;
  end;
  if p = DMA_PORT & op != OP_SW then
    return false;
  end;
  return !req[p].valid | w = p;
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
  case OP_LW:
    entry.expect_data := ref_mem[a];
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
  case OP_LW:
    entry.rdata := mem[entry.addr];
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

ruleset op0: op_t; a0: addr_t; op1: op_t; a1: addr_t; op2: op_t; a2: addr_t do
  rule "cycle"
    choice_ok(0, op0, a0, winner()) &
    choice_ok(1, op1, a1, winner()) &
    choice_ok(2, op2, a2, winner())
  ==>
  var
    w: port_or_none_t;
    granted: stage_t;
  begin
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

    -- starvation bound
    for p: port_t do
      if req[p].valid then
        assert wait[p] < MAX_WAIT "request waited too long for its grant";
        wait[p] := wait[p] + 1;
      else
        wait[p] := 0;
      end;
    end;

    -- new requests
    present(0, op0, a0);
    present(1, op1, a1);
    present(2, op2, a2);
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

liveness "bank drains" !s1.valid & !s2.valid & forall p: port_t do !req[p].valid end;
