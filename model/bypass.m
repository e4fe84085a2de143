-- Multi-hop bypass protocol on a 1x4 row

const
  ROUTERS: 4;
  HOP_LIMIT: 3;
  VCS: 2;
  DEPTH: 2;
  LOCAL_DEPTH: 2;
  PACKETS: 3;
  MAX_LEN: 2;

type
  router_t: 0..ROUTERS-1;
  sender_t: 0..ROUTERS-2;
  receiver_t: 1..ROUTERS-1;
  vc_t: 0..VCS-1;
  packet_t: 0..PACKETS-1;
  packet_count_t: 0..PACKETS;
  index_t: 0..MAX_LEN-1;
  length_t: 1..MAX_LEN;
  delivered_t: 0..MAX_LEN;
  count_t: 0..DEPTH;
  credit_t: 0..DEPTH-1;
  phase_t: 0..ROUTERS-1;

  port_t: enum { WEST, LOCAL };
  route_t: enum { ROUTE_NONE, ROUTE_EAST, ROUTE_LOCAL };
  owner_t: enum { OWNER_FREE, OWNER_WEST, OWNER_LOCAL };
  grant_kind_t: enum { GRANT_NONE, GRANT_LOCAL, GRANT_BYPASS };
  expect_kind_t: enum { EXPECT_NONE, EXPECT_WRITE, EXPECT_BYPASS };
  resource_t: enum { USE_CREDIT, USE_TOKEN };

  packet_info_t: record
    source: router_t;
    dest: router_t;
    vc: vc_t;
    length: length_t;
    delivered: delivered_t;
  end;

  flit_t: record
    packet: packet_t;
    index: index_t;
    route: route_t;
  end;

  fifo_t: record
    count: count_t;
    slot: array [0..DEPTH-1] of flit_t;
  end;

  -- Setup request as seen on the control wires
  request_t: record
    valid: boolean;
    source: router_t;
    vc: vc_t;
    head: boolean;
    tail: boolean;
    stop: router_t;
    aged: boolean;
  end;

  choice_t: record
    valid: boolean;
    port: port_t;
    vc: vc_t;
    aged: boolean;
  end;

  -- Registered east-link decision of one router
  grant_t: record
    kind: grant_kind_t;
    source: router_t;
    vc: vc_t;
    resource: resource_t;
    returned: boolean;
    claimed: boolean;
  end;

  -- Registered west-input decision of one router
  expect_t: record
    kind: expect_kind_t;
    source: router_t;
    vc: vc_t;
    head: boolean;
    tail: boolean;
    stop: router_t;
  end;

var
  phase: phase_t;
  next_packet: packet_count_t;
  packets: array [packet_t] of packet_info_t;
  buffers: array [router_t] of array [port_t] of array [vc_t] of fifo_t;
  credit: array [sender_t] of array [vc_t] of credit_t;
  token: array [sender_t] of array [vc_t] of boolean;
  reserve_used: array [receiver_t] of array [vc_t] of boolean;
  owner: array [sender_t] of array [vc_t] of owner_t;
  held_route: array [receiver_t] of array [vc_t] of route_t;
  grant: array [sender_t] of grant_t;
  expect: array [receiver_t] of expect_t;
  traversal_valid: array [sender_t] of boolean;
  traversal_flit: array [sender_t] of flit_t;
  choice: array [sender_t] of choice_t;

-- Planned stop: destination (turn), hop limit or row end
function plan_stop(k: router_t; p: packet_t): router_t;
var stop: router_t;
begin
  stop := packets[p].dest;
  if k + HOP_LIMIT < stop then
    stop := k + HOP_LIMIT;
  end;
  return stop;
end;

function owner_of(port: port_t): owner_t;
begin
  if port = WEST then
    return OWNER_WEST;
  end;
  return OWNER_LOCAL;
end;

function no_request(): request_t;
var r: request_t;
begin
  r.valid := false;
  r.source := 0;
  r.vc := 0;
  r.head := false;
  r.tail := false;
  r.stop := 0;
  r.aged := false;
  return r;
end;

function request_of(k: sender_t; port: port_t; vc: vc_t; aged: boolean): request_t;
var r: request_t;
var f: flit_t;
begin
  f := buffers[k][port][vc].slot[0];
  r.valid := true;
  r.source := k;
  r.vc := vc;
  r.head := f.index = 0;
  r.tail := f.index = packets[f.packet].length - 1;
  r.stop := plan_stop(k, f.packet);
  r.aged := aged;
  return r;
end;

-- Static order: aged first, then nearer (larger source on an eastbound row)
function outranks(a: request_t; b: request_t): boolean;
begin
  if a.aged != b.aged then
    return a.aged;
  end;
  return a.source > b.source;
end;

-- Credit to stop at the next router, landing token to pass it
function has_resource(k: sender_t; r: request_t): boolean;
begin
  if r.stop = k + 1 then
    return credit[k][r.vc] > 0;
  end;
  return token[k][r.vc];
end;

-- Heads need a free output VC, body flits need their own input to hold it
function vc_ok(k: sender_t; r: request_t; port: port_t): boolean;
begin
  if r.head then
    return owner[k][r.vc] = OWNER_FREE;
  end;
  return owner[k][r.vc] = owner_of(port);
end;

function eligible(k: sender_t; port: port_t; vc: vc_t): boolean;
var r: request_t;
begin
  if port = WEST & k = 0 then
    return false;
  end;
  if buffers[k][port][vc].count = 0 then
    return false;
  end;
  if buffers[k][port][vc].slot[0].route != ROUTE_EAST then
    return false;
  end;
  r := request_of(k, port, vc, false);
  return has_resource(k, r) & vc_ok(k, r, port);
end;

function any_eligible(k: sender_t): boolean;
begin
  for port: port_t do
    for vc: vc_t do
      if eligible(k, port, vc) then
        return true;
      end;
    end;
  end;
  return false;
end;

-- Local reasons a router can see for stopping a passing request
function can_pass(k: sender_t; r: request_t; incoming: request_t): boolean;
begin
  if !incoming.valid | incoming.source != r.source then
    return false;
  end;
  if buffers[k][WEST][r.vc].count > 0 then
    return false;
  end;
  if k > 0 then
    if expect[k].kind = EXPECT_WRITE & expect[k].vc = r.vc then
      return false;
    end;
  end;
  return has_resource(k, r) & vc_ok(k, r, WEST);
end;

procedure push(var q: fifo_t; f: flit_t);
begin
  if q.count = DEPTH then
    error "flit written into a full buffer";
  end;
  q.slot[q.count] := f;
  q.count := q.count + 1;
end;

procedure pop(var q: fifo_t);
begin
  for i := 0 to DEPTH - 2 do
    if i + 1 < q.count then
      q.slot[i] := q.slot[i + 1];
    end;
  end;
  q.count := q.count - 1;
  undefine q.slot[q.count];
end;

-- Freed slot refills the landing reserve before it returns a credit
procedure return_slot(k: receiver_t; vc: vc_t);
begin
  if reserve_used[k][vc] then
    reserve_used[k][vc] := false;
    if token[k - 1][vc] then
      error "landing token returned while held";
    end;
    token[k - 1][vc] := true;
  else
    if credit[k - 1][vc] = DEPTH - 1 then
      error "credit counter overflow";
    end;
    credit[k - 1][vc] := credit[k - 1][vc] + 1;
  end;
end;

procedure restore(k: sender_t; vc: vc_t; resource: resource_t);
begin
  if resource = USE_CREDIT then
    if credit[k][vc] = DEPTH - 1 then
      error "credit counter overflow on hand-back";
    end;
    credit[k][vc] := credit[k][vc] + 1;
  else
    if token[k][vc] then
      error "landing token handed back while held";
    end;
    token[k][vc] := true;
  end;
end;

procedure deliver(k: receiver_t; f: flit_t);
var p: packet_t;
begin
  p := f.packet;
  if packets[p].dest != k then
    error "flit delivered at the wrong router";
  end;
  if packets[p].delivered != f.index then
    error "flit delivered out of order within its packet";
  end;
  if f.index = 0 then
    for q: packet_t do
      if q < next_packet & q != p then
        if packets[q].vc = packets[p].vc & packets[q].dest = k then
          if packets[q].delivered > 0 & packets[q].delivered < packets[q].length then
            error "packets interleaved at the sink";
          end;
          if q < p & packets[q].source = packets[p].source & packets[q].delivered = 0 then
            error "packet delivered ahead of an earlier packet on its VC";
          end;
        end;
      end;
    end;
  end;
  packets[p].delivered := packets[p].delivered + 1;
end;

-- Write an arriving flit into the west buffer of router k
procedure land(k: receiver_t; f: flit_t; e: expect_t);
var g: flit_t;
var vc: vc_t;
begin
  g := f;
  vc := packets[f.packet].vc;
  if e.head then
    if held_route[k][vc] != ROUTE_NONE then
      error "head flit interleaved into an open packet";
    end;
    if packets[f.packet].dest = k then
      g.route := ROUTE_LOCAL;
    else
      g.route := ROUTE_EAST;
    end;
    if !e.tail then
      held_route[k][vc] := g.route;
    end;
  else
    if held_route[k][vc] = ROUTE_NONE then
      error "body flit written with no held route";
    end;
    g.route := held_route[k][vc];
    if e.tail then
      held_route[k][vc] := ROUTE_NONE;
    end;
  end;
  if e.stop != k then
    cover "cut short onto the last free slot" buffers[k][WEST][vc].count = DEPTH - 1;
    cover "body flit cut short behind a bypassing head" !e.head;
    if reserve_used[k][vc] then
      error "landing slot taken twice";
    end;
    reserve_used[k][vc] := true;
  end;
  push(buffers[k][WEST][vc], g);
end;

-- Let an arriving flit pass router k
procedure pass(k: receiver_t; f: flit_t; e: expect_t);
var vc: vc_t;
begin
  vc := packets[f.packet].vc;
  if e.head & !e.tail then
    if held_route[k][vc] != ROUTE_NONE then
      error "head flit passed into an open packet";
    end;
    held_route[k][vc] := ROUTE_EAST;
  end;
  if e.tail & !e.head then
    if held_route[k][vc] != ROUTE_EAST then
      error "tail passed with no held route";
    end;
    held_route[k][vc] := ROUTE_NONE;
    owner[k][vc] := OWNER_FREE;
  end;
end;

-- One network cycle: register setup of this cycle and finish last cycle's traversal
procedure cycle();
var requests: array [sender_t] of request_t;
var top: array [sender_t] of request_t;
var decide: array [sender_t] of grant_kind_t;
var granted: array [sender_t] of request_t;
var expect_next: array [receiver_t] of expect_t;
var eject: array [receiver_t] of boolean;
var eject_vc: array [receiver_t] of vc_t;
var carry_valid: boolean;
var carry: flit_t;
var carry_source: router_t;
var r: request_t;
var e: expect_t;
var f: flit_t;
var vc: vc_t;
begin
  -- Collect the local winners' setup requests
  for k: sender_t do
    if choice[k].valid then
      requests[k] := request_of(k, choice[k].port, choice[k].vc, choice[k].aged);
    else
      requests[k] := no_request();
    end;
  end;

  -- Rank the requests for every link by the static order
  for j: sender_t do
    top[j] := no_request();
    for i: sender_t do
      if i <= j & requests[i].valid & requests[i].stop > j then
        if !top[j].valid | outranks(requests[i], top[j]) then
          top[j] := requests[i];
        end;
      end;
    end;
  end;

  -- Grant each east link to its top request or leave it idle
  for k: sender_t do
    decide[k] := GRANT_NONE;
    granted[k] := top[k];
    if top[k].valid then
      if top[k].source = k then
        decide[k] := GRANT_LOCAL;
      elsif can_pass(k, top[k], top[k - 1]) then
        decide[k] := GRANT_BYPASS;
      end;
    end;
  end;

  -- Decide what each west input does with the top request of its link
  for k: receiver_t do
    r := top[k - 1];
    e.kind := EXPECT_NONE;
    e.source := r.source;
    e.vc := r.vc;
    e.head := r.head;
    e.tail := r.tail;
    e.stop := r.stop;
    if r.valid then
      e.kind := EXPECT_WRITE;
      if r.stop != k then
        if k < ROUTERS - 1 then
          if decide[k] = GRANT_BYPASS & granted[k].source = r.source then
            e.kind := EXPECT_BYPASS;
          end;
        end;
      end;
    end;
    if e.kind = EXPECT_NONE then
      undefine e;
      e.kind := EXPECT_NONE;
    end;
    expect_next[k] := e;
  end;

  -- Coverage of the listed cases
  if requests[0].valid & requests[1].valid then
    if requests[0].aged & !requests[1].aged & requests[0].stop = 3 & requests[1].stop = 2 then
      cover "aged pass meets a turning local winner" decide[1] = GRANT_NONE;
    end;
  end;
  for k: sender_t do
    if k > 0 & decide[k] = GRANT_BYPASS then
      for i: sender_t do
        if requests[i].valid & i > top[k].source & i <= k & !requests[i].aged & requests[i].stop > k then
          cover "farther aged request wins" top[k].aged;
        end;
      end;
    end;
    if decide[k] != GRANT_NONE & grant[k].kind != GRANT_NONE then
      if grant[k].source = top[k].source & grant[k].vc = top[k].vc then
        cover "body set up while its head traverses" !top[k].head & decide[k] = GRANT_LOCAL;
        cover "body bypass set up while its head traverses" !top[k].head & decide[k] = GRANT_BYPASS;
      end;
    end;
    if k > 0 & top[k].valid & top[k - 1].valid then
      if top[k].source != k & top[k - 1].source != top[k].source & top[k - 1].stop = k then
        cover "link idle behind a flit that turns here" decide[k] = GRANT_NONE;
      end;
    end;
  end;

  -- Pick one flit per ejection port
  for k: receiver_t do
    eject[k] := false;
    eject_vc[k] := 0;
    for v: vc_t do
      if !eject[k] & buffers[k][WEST][v].count > 0 then
        if buffers[k][WEST][v].slot[0].route = ROUTE_LOCAL then
          eject[k] := true;
          eject_vc[k] := v;
        end;
      end;
    end;
  end;

  -- Finish last cycle's traversal from the registered decisions
  carry_valid := false;
  carry_source := 0;
  undefine carry;
  for k: receiver_t do
    if traversal_valid[k - 1] then
      if carry_valid then
        error "two flits driven onto one link";
      end;
      carry_valid := true;
      carry := traversal_flit[k - 1];
      carry_source := k - 1;
    end;
    e := expect[k];
    if carry_valid then
      if e.kind = EXPECT_NONE then
        error "flit arrived where no router expected it";
      end;
      if e.source != carry_source | e.vc != packets[carry.packet].vc then
        error "flit arrived in place of the expected one";
      end;
      if e.kind = EXPECT_BYPASS then
        pass(k, carry, e);
      else
        land(k, carry, e);
        carry_valid := false;
      end;
    else
      if e.kind = EXPECT_BYPASS then
        cover "granted link left unused" true;
        if !grant[k].returned then
          restore(k, grant[k].vc, grant[k].resource);
        end;
        if grant[k].claimed then
          owner[k][grant[k].vc] := OWNER_FREE;
        end;
      end;
    end;
  end;
  if carry_valid then
    error "flit driven off the end of the row";
  end;

  -- Eject to the local sinks
  for k: receiver_t do
    if eject[k] then
      vc := eject_vc[k];
      f := buffers[k][WEST][vc].slot[0];
      pop(buffers[k][WEST][vc]);
      deliver(k, f);
      return_slot(k, vc);
    end;
  end;

  -- Register the east-link decisions and every reservation they imply
  for k: sender_t do
    traversal_valid[k] := false;
    undefine traversal_flit[k];
    undefine grant[k];
    grant[k].kind := decide[k];
    if decide[k] != GRANT_NONE then
      r := granted[k];
      grant[k].source := r.source;
      grant[k].vc := r.vc;
      grant[k].claimed := r.head & !r.tail;
      grant[k].returned := false;
      if r.stop = k + 1 then
        grant[k].resource := USE_CREDIT;
        credit[k][r.vc] := credit[k][r.vc] - 1;
      else
        grant[k].resource := USE_TOKEN;
        -- The next router's bypass decision hands the landing token straight back
        if decide[k + 1] = GRANT_BYPASS & granted[k + 1].source = r.source then
          grant[k].returned := true;
        else
          token[k][r.vc] := false;
        end;
      end;
      if decide[k] = GRANT_LOCAL then
        if r.head & !r.tail then
          owner[k][r.vc] := owner_of(choice[k].port);
        end;
        if r.tail & !r.head then
          owner[k][r.vc] := OWNER_FREE;
        end;
        traversal_valid[k] := true;
        traversal_flit[k] := buffers[k][choice[k].port][r.vc].slot[0];
        undefine traversal_flit[k].route;
        if choice[k].port = WEST then
          pop(buffers[k][WEST][r.vc]);
          return_slot(k, r.vc);
        else
          pop(buffers[k][LOCAL][r.vc]);
        end;
      else
        if r.head & !r.tail then
          owner[k][r.vc] := OWNER_WEST;
        end;
      end;
    end;
  end;

  for k: receiver_t do
    expect[k] := expect_next[k];
  end;
end;

startstate
begin
  phase := 0;
  next_packet := 0;
  for p: packet_t do
    undefine packets[p];
  end;
  for k: router_t do
    for port: port_t do
      for vc: vc_t do
        buffers[k][port][vc].count := 0;
        undefine buffers[k][port][vc].slot;
      end;
    end;
  end;
  for k: sender_t do
    for vc: vc_t do
      credit[k][vc] := DEPTH - 1;
      token[k][vc] := true;
      owner[k][vc] := OWNER_FREE;
    end;
    undefine grant[k];
    grant[k].kind := GRANT_NONE;
    traversal_valid[k] := false;
    undefine traversal_flit[k];
    undefine choice[k];
  end;
  for k: receiver_t do
    for vc: vc_t do
      reserve_used[k][vc] := false;
      held_route[k][vc] := ROUTE_NONE;
    end;
    undefine expect[k];
    expect[k].kind := EXPECT_NONE;
  end;
end;

-- Inject one packet at a local input
ruleset source: sender_t; dest: receiver_t; vc: vc_t; length: length_t do
  rule "inject"
    phase = 0 & next_packet < PACKETS & dest > source
    & buffers[source][LOCAL][vc].count + length <= LOCAL_DEPTH
  ==>
  var f: flit_t;
  begin
    packets[next_packet].source := source;
    packets[next_packet].dest := dest;
    packets[next_packet].vc := vc;
    packets[next_packet].length := length;
    packets[next_packet].delivered := 0;
    for i := 0 to MAX_LEN - 1 do
      if i < length then
        f.packet := next_packet;
        f.index := i;
        f.route := ROUTE_EAST;
        push(buffers[source][LOCAL][vc], f);
      end;
    end;
    next_packet := next_packet + 1;
    phase := 1;
  end;
end;

rule "no injection"
  phase = 0
==>
begin
  phase := 1;
end;

procedure close_allocation();
begin
  if phase = ROUTERS - 1 then
    cycle();
    for k: sender_t do
      undefine choice[k];
    end;
    phase := 0;
  else
    phase := phase + 1;
  end;
end;

-- Local allocation at router phase-1; the last one closes the cycle
ruleset port: port_t; vc: vc_t; aged: boolean do
  rule "local winner"
    phase > 0 & eligible(phase - 1, port, vc)
  ==>
  begin
    choice[phase - 1].valid := true;
    choice[phase - 1].port := port;
    choice[phase - 1].vc := vc;
    choice[phase - 1].aged := aged;
    close_allocation();
  end;
end;

rule "no local winner"
  phase > 0 & !any_eligible(phase - 1)
==>
begin
  undefine choice[phase - 1];
  choice[phase - 1].valid := false;
  close_allocation();
end;

-- Slot conservation on every link and VC
invariant "credits, landing token, buffer and reservation account for every slot"
  forall k: receiver_t do
    forall vc: vc_t do
      credit[k - 1][vc] + (token[k - 1][vc] ? 1 : 0) + buffers[k][WEST][vc].count
      + ((grant[k - 1].kind != GRANT_NONE & grant[k - 1].vc = vc & !grant[k - 1].returned) ? 1 : 0) = DEPTH
    end
  end;

invariant "landing token is held, reserved or occupied exactly once"
  forall k: receiver_t do
    forall vc: vc_t do
      (token[k - 1][vc] ? 1 : 0) + (reserve_used[k][vc] ? 1 : 0)
      + ((grant[k - 1].kind != GRANT_NONE & grant[k - 1].vc = vc & grant[k - 1].resource = USE_TOKEN
          & !grant[k - 1].returned) ? 1 : 0) = 1
    end
  end;

invariant "every injected flit is in exactly one place"
  forall p: packet_t do
    p < next_packet ->
      (forall i: index_t do
        (i < packets[p].length) ->
          ((i < packets[p].delivered ? 1 : 0)
           + (exists k: sender_t do traversal_valid[k] & traversal_flit[k].packet = p & traversal_flit[k].index = i end ? 1 : 0)
           + (exists k: router_t do exists port: port_t do exists vc: vc_t do exists s: 0..DEPTH-1 do
                s < buffers[k][port][vc].count
                & buffers[k][port][vc].slot[s].packet = p & buffers[k][port][vc].slot[s].index = i
              end end end end ? 1 : 0)) = 1
      end)
  end;

liveness "every packet can be delivered"
  next_packet = PACKETS & forall p: packet_t do packets[p].delivered = packets[p].length end;
