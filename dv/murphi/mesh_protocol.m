-- Mesh request and response protocol between two clusters and the memory tile

const
  CLUSTERS: 2;
  ENDPOINTS: 3;
  MEMORY_TILE: 2;
  TAGS: 1;
  DEPTH: 1;
  SINK: 2;

  -- The NI keeps a cluster in reset until no request of the epoch it is
  -- about to reuse is outstanding. False gives the double reset failure.
  HOLD_RESET_FOR_STALE: true;

  -- Only cluster 0 is reset. Cluster 1 would be its mirror image.
  RESET_CLUSTER: 0;

type
  cluster_t: 0..CLUSTERS-1;
  endpoint_t: 0..ENDPOINTS-1;
  tag_t: 0..TAGS-1;
  epoch_t: 0..1;
  slot_index_t: 0..DEPTH-1;
  count_t: 0..DEPTH;
  sink_t: 0..SINK;
  outstanding_t: 0..2*TAGS;

  opcode_t: enum { RD_BURST, WR_BURST, RD_RSP, WR_RSP, ERR_RSP };

  -- Head fields are undefined in data flits and the other way round.
  flit_t: record
    head: boolean;
    opcode: opcode_t;
    src: endpoint_t;
    requester: cluster_t;
    tag: tag_t;
    epoch: epoch_t;
    stale: boolean;
    padded: boolean;
  end;

  channel_t: record
    flits: array[slot_index_t] of flit_t;
    count: count_t;
    credits: count_t;
    returning: count_t;
    locked: boolean;
    owner: endpoint_t;
  end;

  slot_t: record
    busy: boolean;
    opcode: opcode_t;
    dst: endpoint_t;
  end;

  -- Cluster side of a requester. Cluster reset clears all of it.
  requester_t: record
    slots: array[tag_t] of slot_t;
    reserved: sink_t;
  end;

  -- NI state outside the cluster reset
  ni_t: record
    in_reset: boolean;
    epoch: epoch_t;
    outstanding: array[epoch_t] of outstanding_t;
    tx_busy: boolean;
    tx_dst: endpoint_t;
    tx_pad: boolean;
    rx_busy: boolean;
    rx_deliver: boolean;
    rx_tag: tag_t;
  end;

  server_state_t: enum { SRV_IDLE, SRV_WR_DATA, SRV_ACCESS, SRV_RSP, SRV_RSP_DATA };

  server_t: record
    state: server_state_t;
    opcode: opcode_t;
    response: opcode_t;
    requester: cluster_t;
    tag: tag_t;
    epoch: epoch_t;
    stale: boolean;
    padded: boolean;
  end;

var
  -- One credited channel per destination and network stands for the whole
  -- path. It keeps flit order per source and destination, as XY routing does.
  req_net: array[endpoint_t] of channel_t;
  rsp_net: array[cluster_t] of channel_t;
  requester: array[cluster_t] of requester_t;
  ni: array[cluster_t] of ni_t;
  server: array[endpoint_t] of server_t;

  -- ghost: issue and reset are stopped, so everything must drain
  draining: boolean;

-- sizes

function response_flits(op: opcode_t): sink_t;
begin
  if op = RD_BURST then
    return 2;
  else
    return 1;
  end;
end;

function matches(request: opcode_t; response: opcode_t): boolean;
begin
  return response = ERR_RSP |
         (request = RD_BURST & response = RD_RSP) |
         (request = WR_BURST & response = WR_RSP);
end;

function endpoint_in_reset(e: endpoint_t): boolean;
begin
  if e = MEMORY_TILE then
    return false;
  end;
  return ni[e].in_reset;
end;

-- channels

function can_send(ch: channel_t; sender: endpoint_t): boolean;
begin
  return ch.credits > 0 & (!ch.locked | ch.owner = sender);
end;

procedure push(var ch: channel_t; f: flit_t);
begin
  assert ch.credits > 0 "flit sent without a credit";
  ch.credits := ch.credits - 1;
  ch.flits[ch.count] := f;
  ch.count := ch.count + 1;
end;

procedure pop(var ch: channel_t);
begin
  for i: slot_index_t do
    if i < DEPTH - 1 then
      ch.flits[i] := ch.flits[i + 1];
    end;
  end;
  undefine ch.flits[DEPTH - 1];
  ch.count := ch.count - 1;
  ch.returning := ch.returning + 1;
end;

procedure lock(var ch: channel_t; sender: endpoint_t);
begin
  ch.locked := true;
  ch.owner := sender;
end;

procedure unlock(var ch: channel_t);
begin
  ch.locked := false;
  undefine ch.owner;
end;

procedure init_channel(var ch: channel_t);
begin
  undefine ch;
  ch.count := 0;
  ch.credits := DEPTH;
  ch.returning := 0;
  ch.locked := false;
end;

procedure make_head(var f: flit_t; op: opcode_t; src: endpoint_t; c: cluster_t; t: tag_t; e: epoch_t; stale: boolean);
begin
  undefine f;
  f.head := true;
  f.opcode := op;
  f.src := src;
  f.requester := c;
  f.tag := t;
  f.epoch := e;
  f.stale := stale;
end;

procedure make_data(var f: flit_t; padded: boolean);
begin
  undefine f;
  f.head := false;
  f.padded := padded;
end;

-- requester side

function free_tag(c: cluster_t): tag_t;
begin
  for t: tag_t do
    if !requester[c].slots[t].busy then
      return t;
    end;
  end;
  return 0;
end;

function has_free_tag(c: cluster_t): boolean;
begin
  return exists t: tag_t do !requester[c].slots[t].busy end;
end;

procedure clear_requester(c: cluster_t);
begin
  undefine requester[c];
  for t: tag_t do
    requester[c].slots[t].busy := false;
  end;
  requester[c].reserved := 0;
end;

-- An error answer to a read is shorter than the room reserved for it.
procedure complete(c: cluster_t; t: tag_t; taken: sink_t);
begin
  requester[c].reserved := requester[c].reserved -
    (response_flits(requester[c].slots[t].opcode) - taken);
  undefine requester[c].slots[t];
  requester[c].slots[t].busy := false;
end;

-- A response flit lands in room that its request reserved.
procedure take_flit(c: cluster_t);
begin
  assert requester[c].reserved > 0 "response flit without reserved room";
  requester[c].reserved := requester[c].reserved - 1;
end;

-- serving side

procedure clear_server(var s: server_t);
begin
  undefine s;
  s.state := SRV_IDLE;
end;

-- Every message of a cluster that is already in the mesh or in a server
-- belongs to the old epoch. The ghost bit lets the checks tell it apart.
procedure mark_stale(c: cluster_t);
begin
  for d: endpoint_t do
    for i: slot_index_t do
      if i < req_net[d].count & req_net[d].flits[i].head &
         req_net[d].flits[i].requester = c then
        req_net[d].flits[i].stale := true;
      end;
    end;
    if server[d].state != SRV_IDLE & server[d].requester = c then
      server[d].stale := true;
    end;
  end;
  for i: slot_index_t do
    if i < rsp_net[c].count & rsp_net[c].flits[i].head then
      rsp_net[c].flits[i].stale := true;
    end;
  end;
end;

-- The serving NI answers for its cluster while the cluster is in reset.
procedure cut_off(var s: server_t);
begin
  switch s.state
  case SRV_WR_DATA:
    s.response := ERR_RSP;
  case SRV_ACCESS:
    if s.opcode = WR_BURST then
      s.state := SRV_RSP;
      s.response := ERR_RSP;
    else
      s.state := SRV_RSP_DATA;
      s.padded := true;
    end;
  case SRV_RSP:
    if s.response = RD_RSP then
      s.response := ERR_RSP;
    end;
  else
  end;
end;

-- requests still owed a response, counted where they are

function pending(c: cluster_t; e: epoch_t): outstanding_t;
var
  n: outstanding_t;
begin
  n := 0;
  for d: endpoint_t do
    for i: slot_index_t do
      if i < req_net[d].count & req_net[d].flits[i].head &
         req_net[d].flits[i].requester = c & req_net[d].flits[i].epoch = e then
        n := n + 1;
      end;
    end;
    if server[d].state != SRV_IDLE & server[d].requester = c & server[d].epoch = e &
       (server[d].state = SRV_WR_DATA | server[d].state = SRV_RSP |
        (server[d].state = SRV_ACCESS & server[d].opcode = WR_BURST)) then
      n := n + 1;
    end;
  end;
  for i: slot_index_t do
    if i < rsp_net[c].count & rsp_net[c].flits[i].head & rsp_net[c].flits[i].epoch = e then
      n := n + 1;
    end;
  end;
  return n;
end;

function quiet(): boolean;
begin
  return
    (forall d: endpoint_t do
       req_net[d].count = 0 & req_net[d].returning = 0 & !req_net[d].locked &
       server[d].state = SRV_IDLE
     end) &
    (forall c: cluster_t do
       rsp_net[c].count = 0 & rsp_net[c].returning = 0 & !rsp_net[c].locked &
       !ni[c].in_reset & !ni[c].tx_busy & !ni[c].rx_busy &
       ni[c].outstanding[0] = 0 & ni[c].outstanding[1] = 0 &
       requester[c].reserved = 0 &
       forall t: tag_t do !requester[c].slots[t].busy end
     end);
end;

-- requester rules

ruleset c: cluster_t; d: endpoint_t; op: opcode_t do
  rule "issue request"
    !draining & !ni[c].in_reset & d != c & (op = RD_BURST | op = WR_BURST) &
    has_free_tag(c) & !ni[c].tx_busy &
    requester[c].reserved + response_flits(op) <= SINK &
    can_send(req_net[d], c)
  ==>
  var
    t: tag_t;
    f: flit_t;
  begin
    t := free_tag(c);
    make_head(f, op, c, c, t, ni[c].epoch, false);
    push(req_net[d], f);

    requester[c].slots[t].busy := true;
    requester[c].slots[t].opcode := op;
    requester[c].slots[t].dst := d;
    requester[c].reserved := requester[c].reserved + response_flits(op);
    ni[c].outstanding[ni[c].epoch] := ni[c].outstanding[ni[c].epoch] + 1;

    if op = WR_BURST then
      lock(req_net[d], c);
      ni[c].tx_busy := true;
      ni[c].tx_dst := d;
      ni[c].tx_pad := false;
    end;
  end;
end;

ruleset c: cluster_t do
  rule "send write data"
    ni[c].tx_busy & can_send(req_net[ni[c].tx_dst], c)
  ==>
  var
    f: flit_t;
  begin
    assert req_net[ni[c].tx_dst].locked & req_net[ni[c].tx_dst].owner = c
      "write data without its head";
    make_data(f, ni[c].tx_pad | ni[c].in_reset);
    push(req_net[ni[c].tx_dst], f);
    unlock(req_net[ni[c].tx_dst]);
    ni[c].tx_busy := false;
    undefine ni[c].tx_dst;
    undefine ni[c].tx_pad;
  end;

  -- Responses are never refused. Room for them was reserved at issue.
  rule "receive response"
    rsp_net[c].count > 0
  ==>
  var
    f: flit_t;
    live: boolean;
    t: tag_t;
  begin
    f := rsp_net[c].flits[0];
    pop(rsp_net[c]);

    if !ni[c].rx_busy then
      assert f.head "response data flit without a head";
      assert ni[c].outstanding[f.epoch] > 0 "response that nobody waits for";
      ni[c].outstanding[f.epoch] := ni[c].outstanding[f.epoch] - 1;
      live := !ni[c].in_reset & f.epoch = ni[c].epoch;
      t := f.tag;

      if live then
        assert !f.stale "stale response taken for a new request";
        assert requester[c].slots[t].busy "response without a request";
        assert requester[c].slots[t].dst = f.src "response from the wrong endpoint";
        assert matches(requester[c].slots[t].opcode, f.opcode) "response of the wrong kind";
        take_flit(c);
      else
        assert f.stale "response of a live request absorbed";
      end;

      if f.opcode = RD_RSP then
        ni[c].rx_busy := true;
        ni[c].rx_deliver := live;
        ni[c].rx_tag := t;
      elsif live then
        complete(c, t, 1);
      end;
    else
      assert !f.head "response packets interleaved";
      if ni[c].rx_deliver then
        take_flit(c);
        complete(c, ni[c].rx_tag, 2);
      end;
      ni[c].rx_busy := false;
      undefine ni[c].rx_deliver;
      undefine ni[c].rx_tag;
    end;
  end;

  rule "cluster reset"
    !draining & c = RESET_CLUSTER & !ni[c].in_reset
  ==>
  begin
    ni[c].in_reset := true;
    ni[c].epoch := 1 - ni[c].epoch;
    clear_requester(c);
    if ni[c].tx_busy then
      ni[c].tx_pad := true;
    end;
    if ni[c].rx_busy then
      ni[c].rx_deliver := false;
    end;
    mark_stale(c);
    cut_off(server[c]);
  end;

  rule "cluster reset ends"
    ni[c].in_reset & (!HOLD_RESET_FOR_STALE | ni[c].outstanding[ni[c].epoch] = 0)
  ==>
  begin
    ni[c].in_reset := false;
  end;
end;

-- serving rules

ruleset s: endpoint_t do
  rule "accept request"
    server[s].state = SRV_IDLE & req_net[s].count > 0
  ==>
  var
    f: flit_t;
  begin
    f := req_net[s].flits[0];
    pop(req_net[s]);
    assert f.head "request data flit without a head";
    assert f.opcode = RD_BURST | f.opcode = WR_BURST "response on the request network";

    server[s].opcode := f.opcode;
    server[s].requester := f.requester;
    server[s].tag := f.tag;
    server[s].epoch := f.epoch;
    server[s].stale := f.stale;
    if f.opcode = WR_BURST then
      server[s].state := SRV_WR_DATA;
      server[s].response := endpoint_in_reset(s) ? ERR_RSP : WR_RSP;
    else
      server[s].state := SRV_RSP;
      server[s].response := endpoint_in_reset(s) ? ERR_RSP : RD_RSP;
    end;
  end;

  rule "accept write data"
    server[s].state = SRV_WR_DATA & req_net[s].count > 0
  ==>
  var
    f: flit_t;
  begin
    f := req_net[s].flits[0];
    pop(req_net[s]);
    assert !f.head "write burst cut short";
    assert !f.padded | server[s].stale "live write lost its data";
    if server[s].response = ERR_RSP then
      server[s].state := SRV_RSP;
    else
      server[s].state := SRV_ACCESS;
    end;
  end;

  -- The memory tile may take any time here, like a DRAM access.
  rule "memory access done"
    server[s].state = SRV_ACCESS & !endpoint_in_reset(s)
  ==>
  begin
    if server[s].opcode = WR_BURST then
      server[s].state := SRV_RSP;
    else
      server[s].state := SRV_RSP_DATA;
      server[s].padded := false;
    end;
  end;

  -- The response network may hold the server back, never the other way round.
  rule "send response head"
    server[s].state = SRV_RSP & can_send(rsp_net[server[s].requester], s)
  ==>
  var
    f: flit_t;
    c: cluster_t;
  begin
    c := server[s].requester;
    make_head(f, server[s].response, s, c, server[s].tag, server[s].epoch, server[s].stale);
    push(rsp_net[c], f);
    if server[s].response = RD_RSP then
      lock(rsp_net[c], s);
      server[s].state := SRV_ACCESS;
    else
      clear_server(server[s]);
    end;
  end;

  rule "send response data"
    server[s].state = SRV_RSP_DATA & can_send(rsp_net[server[s].requester], s)
  ==>
  var
    f: flit_t;
    c: cluster_t;
  begin
    c := server[s].requester;
    assert rsp_net[c].locked & rsp_net[c].owner = s "response data without its head";
    make_data(f, server[s].padded);
    push(rsp_net[c], f);
    unlock(rsp_net[c]);
    clear_server(server[s]);
  end;
end;

-- credit return

ruleset d: endpoint_t do
  rule "request credit returns"
    req_net[d].returning > 0
  ==>
  begin
    req_net[d].returning := req_net[d].returning - 1;
    req_net[d].credits := req_net[d].credits + 1;
  end;
end;

ruleset c: cluster_t do
  rule "response credit returns"
    rsp_net[c].returning > 0
  ==>
  begin
    rsp_net[c].returning := rsp_net[c].returning - 1;
    rsp_net[c].credits := rsp_net[c].credits + 1;
  end;
end;

-- With issue and reset stopped, a state that cannot move is a deadlock.
rule "stop issuing"
  !draining & !quiet()
==>
begin
  draining := true;
end;

rule "drained"
  draining & quiet()
==>
begin
  draining := false;
end;

startstate
begin
  for d: endpoint_t do
    init_channel(req_net[d]);
    clear_server(server[d]);
  end;
  for c: cluster_t do
    init_channel(rsp_net[c]);
    clear_requester(c);
    undefine ni[c];
    ni[c].in_reset := false;
    ni[c].epoch := 0;
    ni[c].outstanding[0] := 0;
    ni[c].outstanding[1] := 0;
    ni[c].tx_busy := false;
    ni[c].rx_busy := false;
  end;
  draining := false;
end;

invariant "credits are conserved"
  (forall d: endpoint_t do
     req_net[d].credits + req_net[d].count + req_net[d].returning = DEPTH
   end) &
  (forall c: cluster_t do
     rsp_net[c].credits + rsp_net[c].count + rsp_net[c].returning = DEPTH
   end);

invariant "every request is owed exactly one response"
  forall c: cluster_t do
    forall e: epoch_t do
      ni[c].outstanding[e] = pending(c, e)
    end
  end;

invariant "one epoch never holds more than the tags"
  !HOLD_RESET_FOR_STALE |
  forall c: cluster_t do
    forall e: epoch_t do
      ni[c].outstanding[e] <= TAGS
    end
  end;
