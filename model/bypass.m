-- Multi-hop bypass protocol on a 1x4 row

const
  ROUTERS: 4;
  HOP_LIMIT: 3;
  VCS: 2;
  DEPTH: 2;
  LOCAL_DEPTH: 2;
  PACKETS: 3;
  FLITS: 4;
  MAX_LEN: 2;
  WAIT_CHOICES: 4;
  RESETS: 0;

type
  router_t: 0..ROUTERS-1;
  sender_t: 0..ROUTERS-2;
  receiver_t: 1..ROUTERS-1;
  vc_t: 0..VCS-1;
  packet_t: 0..PACKETS-1;
  packet_count_t: 0..PACKETS;
  flit_count_t: 0..FLITS;
  index_t: 0..MAX_LEN-1;
  length_t: 1..MAX_LEN;
  delivered_t: 0..MAX_LEN;
  count_t: 0..DEPTH;
  credit_t: 0..DEPTH-1;
  offset_t: 0..1;
  phase_t: 0..ROUTERS+1;
  wait_choice_t: 0..WAIT_CHOICES-1;
  reset_count_t: 0..RESETS;

  port_t: enum { WEST, LOCAL };
  output_t: enum { OUT_EAST, OUT_LOCAL };
  route_t: enum { ROUTE_NONE, ROUTE_EAST, ROUTE_LOCAL };
  owner_t: enum { OWNER_FREE, OWNER_WEST, OWNER_LOCAL };
  grant_kind_t: enum { GRANT_NONE, GRANT_LOCAL, GRANT_BYPASS };
  expect_kind_t: enum { EXPECT_NONE, EXPECT_WRITE, EXPECT_BYPASS };
  resource_t: enum { USE_CREDIT, USE_TOKEN };
  spend_t: enum { SPEND_NONE, SPEND_CREDIT, SPEND_TOKEN };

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
    stop: router_t;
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
    dest: router_t;
    aged: boolean;
  end;

  -- Registered candidate of one output. The offset and gone bits are the model's own record of
  -- which flit the candidate names, and the router does not hold them.
  candidate_t: record
    valid: boolean;
    port: port_t;
    vc: vc_t;
    offset: offset_t;
    gone: boolean;
    stored: boolean;
    behind: boolean;
    again: boolean;
    ahead: output_t;
    head: boolean;
    tail: boolean;
    stop: router_t;
    pending: boolean;
    aged_pick: boolean;
    owner_ok: boolean;
  end;

  -- Offer of an input VC as allocation sees it
  view_t: record
    valid: boolean;
    landing: boolean;
    offset: offset_t;
    head: boolean;
    tail: boolean;
    route: route_t;
    stop: router_t;
    known_packet: boolean;
    packet: packet_t;
  end;

  offers_t: array [router_t] of array [port_t] of array [vc_t] of view_t;

  owners_t: array [sender_t] of array [vc_t] of owner_t;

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
    route: route_t;
    plan: router_t;
  end;

var
  phase: phase_t;
  next_packet: packet_count_t;
  flits_left: flit_count_t;
  resets_left: reset_count_t;
  packets: array [packet_t] of packet_info_t;
  buffers: array [router_t] of array [port_t] of array [vc_t] of fifo_t;
  credit: array [sender_t] of array [vc_t] of credit_t;
  token: array [sender_t] of array [vc_t] of boolean;
  credit_back: array [sender_t] of array [vc_t] of boolean;
  token_back: array [sender_t] of array [vc_t] of boolean;
  reserve_used: array [receiver_t] of array [vc_t] of boolean;
  owner: owners_t;
  held_route: array [receiver_t] of array [vc_t] of route_t;
  held_stop: array [receiver_t] of array [vc_t] of router_t;
  grant: array [sender_t] of grant_t;
  expect: array [receiver_t] of expect_t;
  traversal_valid: array [sender_t] of boolean;
  traversal_flit: array [sender_t] of flit_t;
  east_candidate: array [router_t] of candidate_t;
  local_candidate: array [router_t] of candidate_t;
  east_choice: array [router_t] of candidate_t;
  local_choice: array [router_t] of candidate_t;
  won: array [router_t] of array [output_t] of boolean;
  order_known: array [router_t] of array [port_t] of array [vc_t] of boolean;
  aged: array [router_t] of boolean;
  aged_wait: array [router_t] of array [vc_t] of boolean;
  spent_last: array [sender_t] of array [vc_t] of spend_t;
  spent_before: array [sender_t] of array [vc_t] of spend_t;
  spent_third: array [sender_t] of array [vc_t] of spend_t;
  option_east: array [port_t] of array [vc_t] of boolean;
  option_any_east: boolean;
  option_aged: boolean;
  option_not_aged: boolean;
  option_wait: array [vc_t] of boolean;

-- Another packet can still be injected
function can_inject(): boolean;
begin
  return next_packet < PACKETS & flits_left > 0;
end;

-- Planned stop: destination (turn), hop limit or row end
function plan_from(k: router_t; dest: router_t): router_t;
begin
  if k + HOP_LIMIT < dest then
    return k + HOP_LIMIT;
  end;
  return dest;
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
  r.dest := 0;
  r.aged := false;
  return r;
end;

function no_candidate(): candidate_t;
var c: candidate_t;
begin
  undefine c;
  c.valid := false;
  return c;
end;

-- Static order: aged first, then nearer (larger source on an eastbound row)
function outranks(a: request_t; b: request_t): boolean;
begin
  if a.aged != b.aged then
    return a.aged;
  end;
  return a.source > b.source;
end;

-- Credit to stop at the next router, landing token to pass it, counting the returns of this cycle
function has_resource(k: sender_t; r: request_t): boolean;
begin
  if r.stop = k + 1 then
    return credit[k][r.vc] > 0 | credit_back[k][r.vc];
  end;
  return token[k][r.vc] | token_back[k][r.vc];
end;

-- Heads need a free output VC, body flits need their own input to hold it
function vc_ok(k: sender_t; r: request_t; port: port_t): boolean;
begin
  if r.head then
    return owner[k][r.vc] = OWNER_FREE;
  end;
  return owner[k][r.vc] = owner_of(port);
end;

-- Front condition from the registered bits: stored, and the candidate ahead granted for a flit
-- offered behind it, or not granted for the flit offered again
function front_condition(k: router_t; c: candidate_t): boolean;
begin
  if !c.valid then
    return false;
  end;
  if !c.stored then
    return false;
  end;
  if c.behind & !won[k][c.ahead] then
    return false;
  end;
  if c.again & won[k][c.ahead] then
    return false;
  end;
  return true;
end;

-- The candidate names the flit at the front of its VC
function names_front(k: router_t; c: candidate_t): boolean;
begin
  return c.valid & !c.gone & c.offset = 0 & buffers[k][c.port][c.vc].count > 0;
end;

-- Output VC owner that a candidate needs: free for a head, its own input for a body flit
function finds_owner(k: router_t; c: candidate_t): boolean;
begin
  if c.head then
    return owner[k][c.vc] = OWNER_FREE;
  end;
  return owner[k][c.vc] = owner_of(c.port);
end;

-- Return due in the current cycle: a spend three cycles before, or a token taken in the cycle before
function due_now(k: sender_t; vc: vc_t): boolean;
begin
  return spent_third[k][vc] != SPEND_NONE | spent_last[k][vc] = SPEND_TOKEN;
end;

-- The east candidate takes effect in the view: own, its owner as registered, and its resource
-- registered or due now
function applies_east(k: router_t): boolean;
var c: candidate_t;
begin
  if k = ROUTERS - 1 then
    return false;
  end;
  c := east_candidate[k];
  if !front_condition(k, c) | !c.owner_ok then
    return false;
  end;
  if credit[k][c.vc] > 0 | (c.stop > k + 1 & token[k][c.vc]) then
    return true;
  end;
  return due_now(k, c.vc);
end;

function applies_local(k: router_t): boolean;
begin
  return front_condition(k, local_candidate[k]);
end;

-- Token taken in the view: the plan passes the next router and the token is registered or its
-- straight-back return is due now
function view_takes_token(k: sender_t): boolean;
var c: candidate_t;
begin
  c := east_candidate[k];
  return c.stop > k + 1 & (token[k][c.vc] | spent_last[k][c.vc] = SPEND_TOKEN);
end;

-- Output VC owner after this cycle's candidate, counting only a candidate that applies
function forecast_owner(k: sender_t; vc: vc_t): owner_t;
var c: candidate_t;
begin
  c := east_candidate[k];
  if applies_east(k) & c.vc = vc then
    if c.head & !c.tail then
      return owner_of(c.port);
    end;
    if c.tail & !c.head then
      return OWNER_FREE;
    end;
  end;
  return owner[k][vc];
end;

-- A candidate whose claim or release the front condition keeps out of the forecast
function front_ignored(k: router_t): boolean;
var c: candidate_t;
begin
  if k = ROUTERS - 1 then
    return false;
  end;
  c := east_candidate[k];
  if !c.valid | c.head = c.tail then
    return false;
  end;
  if names_front(k, c) then
    return false;
  end;
  return finds_owner(k, c);
end;

-- The VC's own candidate, which passes the front condition
function own_east(k: router_t; port: port_t; vc: vc_t): boolean;
var c: candidate_t;
begin
  c := east_candidate[k];
  return front_condition(k, c) & c.port = port & c.vc = vc;
end;

function own_local(k: router_t; port: port_t; vc: vc_t): boolean;
var c: candidate_t;
begin
  c := local_candidate[k];
  return front_condition(k, c) & c.port = port & c.vc = vc;
end;

-- Offer of one VC: the flit behind its own candidate when that applies, else its front flit, and
-- the flit that lands at the end of the cycle when the register it would offer is empty
function front_view(k: router_t; port: port_t; vc: vc_t): view_t;
var v: view_t;
var position: offset_t;
var f: flit_t;
var e: expect_t;
begin
  undefine v;
  v.valid := false;
  if port = WEST & k = 0 then
    return v;
  end;

  -- Skip the own candidate that applies
  position := 0;
  if (own_east(k, port, vc) & applies_east(k)) | (own_local(k, port, vc) & applies_local(k)) then
    position := 1;
  end;

  -- Take a buffered flit, or else the landing flit
  if position < buffers[k][port][vc].count then
    f := buffers[k][port][vc].slot[position];
    v.valid := true;
    v.landing := false;
    v.offset := position;
    v.head := f.index = 0;
    v.tail := f.index = packets[f.packet].length - 1;
    v.route := f.route;
    v.stop := f.stop;
    v.known_packet := true;
    v.packet := f.packet;
  elsif port = WEST then
    e := expect[k];
    if e.kind = EXPECT_WRITE & e.vc = vc then
      v.valid := true;
      v.landing := true;
      v.offset := buffers[k][port][vc].count;
      v.head := e.head;
      v.tail := e.tail;
      if e.head then
        v.route := e.route;
        v.stop := e.plan;
      elsif held_route[k][vc] = ROUTE_NONE then
        v.route := ROUTE_NONE;
      else
        v.route := held_route[k][vc];
        v.stop := held_stop[k][vc];
      end;
      v.known_packet := traversal_valid[e.source];
      if v.known_packet then
        v.packet := traversal_flit[e.source].packet;
      end;
    end;
  end;
  return v;
end;

-- Credits and tokens are not checked: a flit that lacks only those is offered
function east_ok(k: router_t; port: port_t; vc: vc_t): boolean;
var v: view_t;
begin
  if k = ROUTERS - 1 then
    return false;
  end;
  v := front_view(k, port, vc);
  if !v.valid | v.route != ROUTE_EAST then
    return false;
  end;
  if v.head then
    return forecast_owner(k, vc) = OWNER_FREE;
  end;
  return forecast_owner(k, vc) = owner_of(port);
end;

function local_ok(k: router_t; vc: vc_t): boolean;
var v: view_t;
begin
  if k = 0 then
    return false;
  end;
  v := front_view(k, WEST, vc);
  return v.valid & v.route = ROUTE_LOCAL;
end;

-- Credit held in the view: the registered count less the spend of a candidate that applies
function credit_held(k: sender_t; vc: vc_t): boolean;
begin
  if applies_east(k) & east_candidate[k].vc = vc & !view_takes_token(k) then
    return credit[k][vc] > 1;
  end;
  return credit[k][vc] > 0;
end;

function token_taken(k: sender_t; vc: vc_t): boolean;
begin
  return applies_east(k) & east_candidate[k].vc = vc & view_takes_token(k);
end;

-- Resource tier of an offer: held in the view, or a return due in its setup cycle
function holds_or_due(k: sender_t; port: port_t; vc: vc_t): boolean;
var v: view_t;
begin
  v := front_view(k, port, vc);
  if credit_held(k, vc) | (v.stop > k + 1 & token[k][vc] & !token_taken(k, vc)) then
    return true;
  end;
  return spent_before[k][vc] != SPEND_NONE | token_taken(k, vc);
end;

-- The input stage never picks a pending offer over one that holds or is due
function east_allowed(k: router_t; port: port_t; vc: vc_t): boolean;
begin
  if !east_ok(k, port, vc) then
    return false;
  end;
  if holds_or_due(k, port, vc) then
    return true;
  end;
  for other: vc_t do
    if other != vc & east_ok(k, port, other) then
      if holds_or_due(k, port, other) then
        return false;
      end;
    end;
  end;
  return true;
end;

-- An offer with no order wins over a known order of its tier only as an aged pick
function needs_aged(k: router_t; port: port_t; vc: vc_t): boolean;
var tier: boolean;
begin
  if order_known[k][port][vc] then
    return false;
  end;
  tier := holds_or_due(k, port, vc);
  for other: vc_t do
    if other != vc & east_ok(k, port, other) & order_known[k][port][other] then
      if holds_or_due(k, port, other) = tier then
        return true;
      end;
    end;
  end;
  return false;
end;

function any_east(k: router_t): boolean;
begin
  for port: port_t do
    for vc: vc_t do
      if east_ok(k, port, vc) then
        return true;
      end;
    end;
  end;
  return false;
end;

function candidate_of(k: router_t; port: port_t; vc: vc_t): candidate_t;
var v: view_t;
var c: candidate_t;
begin
  v := front_view(k, port, vc);
  undefine c;
  c.valid := true;
  c.port := port;
  c.vc := vc;
  c.offset := v.offset;
  c.gone := false;
  c.stored := !v.landing;
  c.head := v.head;
  c.tail := v.tail;
  c.stop := v.stop;
  c.behind := false;
  c.again := false;

  -- Record the own candidate ahead for the front condition
  if own_east(k, port, vc) then
    c.behind := applies_east(k);
    c.again := !c.behind;
    c.ahead := OUT_EAST;
  elsif own_local(k, port, vc) then
    c.behind := applies_local(k);
    c.again := !c.behind;
    c.ahead := OUT_LOCAL;
  end;
  return c;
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

-- Qualification in the setup cycle from the registered state and this cycle's returns
function request_of(k: sender_t): request_t;
var c: candidate_t;
var r: request_t;
begin
  r := no_request();
  c := east_candidate[k];
  if !front_condition(k, c) then
    return r;
  end;

  -- Check the credit or token, and fall back to one hop on a credit
  r.vc := c.vc;
  r.stop := k + 1;
  if c.stop > k + 1 & (token[k][c.vc] | token_back[k][c.vc]) then
    r.stop := c.stop;
  end;
  if !has_resource(k, r) then
    return no_request();
  end;

  -- Check the output VC from the bit registered with the candidate
  r.head := c.head;
  if !c.owner_ok then
    return no_request();
  end;
  r.valid := true;
  r.source := k;
  r.tail := c.tail;
  if names_front(k, c) then
    r.dest := packets[buffers[k][c.port][c.vc].slot[0].packet].dest;
  else
    r.dest := c.stop;
  end;
  return r;
end;

function sends(k: router_t): boolean;
var r: request_t;
begin
  if k = ROUTERS - 1 then
    return false;
  end;
  r := request_of(k);
  return r.valid;
end;

-- An aged head at the front of a local VC may stop passing heads of that VC. The choice is
-- only made where an upstream head of the VC plans to pass this router, and a flit in the
-- west buffer already stops it.
function may_wait(k: router_t; vc: vc_t): boolean;
var r: request_t;
begin
  if k = 0 | k = ROUTERS - 1 then
    return false;
  end;
  if buffers[k][LOCAL][vc].count = 0 | buffers[k][WEST][vc].count > 0 then
    return false;
  end;
  if buffers[k][LOCAL][vc].slot[0].index != 0 then
    return false;
  end;
  for j: sender_t do
    if j < k then
      r := request_of(j);
      if r.valid & r.head & r.vc = vc & r.stop > k then
        return true;
      end;
    end;
  end;
  return false;
end;

function any_wait(k: router_t): boolean;
begin
  for vc: vc_t do
    if may_wait(k, vc) then
      return true;
    end;
  end;
  return false;
end;

-- Bit of one VC in an aged-wait choice
function wait_bit(choice: wait_choice_t; vc: vc_t): boolean;
var rest: wait_choice_t;
begin
  rest := choice;
  for v: vc_t do
    if v = vc then
      return rest % 2 = 1;
    end;
    rest := rest / 2;
  end;
  return false;
end;

-- The aged bit only matters when another request wants one of the same links
function may_age(k: router_t): boolean;
var own: request_t;
var other: request_t;
begin
  if k = ROUTERS - 1 then
    return false;
  end;
  own := request_of(k);
  if !own.valid then
    return false;
  end;
  for j: sender_t do
    if j != k then
      other := request_of(j);
      if other.valid & ((j < k & other.stop > k) | (j > k & own.stop > j)) then
        return true;
      end;
    end;
  end;
  return false;
end;

-- A candidate that won over a known order as an aged pick ranks as aged
function age_fits(k: router_t; age: boolean): boolean;
begin
  if !may_age(k) then
    return !age;
  end;
  if east_candidate[k].aged_pick then
    return age;
  end;
  return true;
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

-- Send a freed slot back for the next cycle, refilling the landing reserve before a credit
procedure return_slot(k: receiver_t; vc: vc_t);
begin
  if reserve_used[k][vc] then
    reserve_used[k][vc] := false;
    if token[k - 1][vc] | token_back[k - 1][vc] then
      error "landing token returned while held";
    end;
    token_back[k - 1][vc] := true;
  else
    if credit_back[k - 1][vc] | credit[k - 1][vc] = DEPTH - 1 then
      error "credit counter overflow";
    end;
    credit_back[k - 1][vc] := true;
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

  -- Forget a delivered packet, so that states differing only in its history merge. No
  -- check reads a delivered packet other than through its count.
  if packets[p].delivered = packets[p].length then
    packets[p].source := 0;
    packets[p].dest := 0;
    packets[p].vc := 0;
    packets[p].length := 1;
    packets[p].delivered := 1;
  end;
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
    g.route := e.route;
    g.stop := e.plan;
    if !e.tail then
      held_route[k][vc] := g.route;
      held_stop[k][vc] := g.stop;
    end;
  else
    if held_route[k][vc] = ROUTE_NONE then
      error "body flit written with no held route";
    end;
    g.route := held_route[k][vc];
    g.stop := held_stop[k][vc];
    if e.tail then
      held_route[k][vc] := ROUTE_NONE;
      undefine held_stop[k][vc];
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
    held_stop[k][vc] := e.plan;
  end;
  if e.tail & !e.head then
    if held_route[k][vc] != ROUTE_EAST then
      error "tail passed with no held route";
    end;
    held_route[k][vc] := ROUTE_NONE;
    undefine held_stop[k][vc];
    owner[k][vc] := OWNER_FREE;
  end;
end;

-- Order bits describe the packet that a VC offered in the cycle before. Keep a bit only for an
-- offer that allocation can pick for the east output, so that the bits never split states.
procedure register_order(var before: offers_t);
var v: view_t;
var u: view_t;
begin
  for k: router_t do
    for port: port_t do
      for vc: vc_t do
        v := front_view(k, port, vc);
        u := before[k][port][vc];
        order_known[k][port][vc] := false;
        if east_ok(k, port, vc) & u.valid & !u.landing & v.known_packet then
          order_known[k][port][vc] := u.packet = v.packet;
        end;
      end;
    end;
  end;
end;

-- One network cycle: setup from the registered candidates, traversal of last
-- cycle's grants, and the candidates allocated for the next cycle
procedure cycle();
var requests: array [sender_t] of request_t;
var top: array [sender_t] of request_t;
var decide: array [sender_t] of grant_kind_t;
var granted: array [sender_t] of request_t;
var expect_next: array [receiver_t] of expect_t;
var eject: array [receiver_t] of boolean;
var eject_vc: array [receiver_t] of vc_t;
var popped: array [router_t] of array [port_t] of array [vc_t] of boolean;
var landed: array [router_t] of array [vc_t] of boolean;
var offers: offers_t;
var owner_start: owners_t;
var owner_granted: owners_t;
var carry_valid: boolean;
var carry: flit_t;
var carry_source: router_t;
var r: request_t;
var e: expect_t;
var c: candidate_t;
var f: flit_t;
var vc: vc_t;
var needed: boolean;
begin
  -- Keep this cycle's offers for the order bits, and the output VC owners for the next checks
  owner_start := owner;
  for k: router_t do
    for port: port_t do
      for v: vc_t do
        offers[k][port][v] := front_view(k, port, v);
      end;
    end;
  end;

  -- Send the setup requests of the registered candidates
  for k: sender_t do
    requests[k] := request_of(k);
    c := east_candidate[k];
    if requests[k].valid then
      requests[k].aged := aged[k];
      if !names_front(k, c) then
        error "candidate passes the front condition but does not name the front flit of its VC";
      end;
    end;

    -- Check the registered output VC check against the registered owner
    if front_condition(k, c) & names_front(k, c) then
      if c.owner_ok != finds_owner(k, c) then
        error "registered output VC check disagrees with the registered owner";
      end;
    end;

    -- Check that an eligible candidate at the front of its VC is sent
    if names_front(k, c) & finds_owner(k, c) then
      if credit[k][c.vc] > 0 | (c.stop > k + 1 & token[k][c.vc]) then
        if !requests[k].valid then
          error "eligible candidate at the front of its VC not sent";
        end;
      end;
    end;
  end;

  -- Coverage of qualification
  for k: sender_t do
    c := east_candidate[k];
    if requests[k].valid then
      cover "hops cut to one at qualification" requests[k].stop != c.stop;
      if requests[k].stop = k + 1 then
        needed := credit[k][c.vc] = 0;
        cover "request sent on a credit returned in its setup cycle" needed;
      else
        needed := !token[k][c.vc];
        cover "request sent on a token returned in its setup cycle" needed;
      end;
      cover "request sent on a return of its allocation cycle" c.pending & !needed;
    elsif c.valid then
      if !c.stored then
        cover "landing flit missing, east candidate dropped" true;
      elsif c.behind & !won[k][c.ahead] then
        cover "candidate behind an outranked candidate dropped" grant[k].kind = GRANT_BYPASS;
      elsif c.again & won[k][c.ahead] then
        cover "candidate offered again after its flit left on a return" true;
      elsif names_front(k, c) then
        cover "candidate not sent for want of a credit" c.stop = k + 1;
        cover "candidate not sent for want of the landing token" c.stop > k + 1 & credit[k][c.vc] = 0;
        cover "candidate not sent, output VC taken by a passing head" c.head & owner[k][c.vc] = OWNER_WEST;
      end;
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
        if !has_resource(k, top[k]) | !vc_ok(k, top[k], east_candidate[k].port) then
          error "request sent without its credit, token or output VC";
        end;
        decide[k] := GRANT_LOCAL;
      elsif can_pass(k, top[k], top[k - 1]) then
        if top[k].head & aged_wait[k][top[k].vc] then
          cover "passing head cut short by an aged head" true;
        else
          decide[k] := GRANT_BYPASS;
        end;
      end;
    end;
    if requests[k].valid & requests[k].aged & decide[k] != GRANT_LOCAL then
      error "aged candidate sent at the front of its VC not granted";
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
    if r.dest = k then
      e.route := ROUTE_LOCAL;
    else
      e.route := ROUTE_EAST;
    end;
    e.plan := plan_from(k, r.dest);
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
    elsif !e.head then
      undefine e.route;
      undefine e.plan;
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

  -- Qualify the local-output candidates on the front condition
  for k: receiver_t do
    c := local_candidate[k];
    eject[k] := false;
    eject_vc[k] := 0;
    if front_condition(k, c) then
      if !names_front(k, c) then
        error "candidate passes the front condition but does not name the front flit of its VC";
      end;
      eject[k] := true;
      eject_vc[k] := c.vc;
    elsif c.valid then
      cover "landing flit missing, local candidate dropped" !c.stored;
      if names_front(k, c) then
        error "eligible candidate at the front of its VC not sent";
      end;
    end;
  end;

  -- Age the spend history by one cycle
  for k: sender_t do
    for v: vc_t do
      spent_third[k][v] := spent_before[k][v];
      spent_before[k][v] := spent_last[k][v];
      spent_last[k][v] := SPEND_NONE;
    end;
  end;

  -- Count this cycle's returns into the registered credits and tokens
  for k: sender_t do
    for v: vc_t do
      if credit_back[k][v] then
        if credit[k][v] = DEPTH - 1 then
          error "credit counter overflow";
        end;
        credit[k][v] := credit[k][v] + 1;
        credit_back[k][v] := false;
      end;
      if token_back[k][v] then
        if token[k][v] then
          error "landing token returned while held";
        end;
        token[k][v] := true;
        token_back[k][v] := false;
      end;
    end;
  end;

  -- Finish last cycle's traversal from the registered decisions
  for k: router_t do
    for v: vc_t do
      landed[k][v] := false;
    end;
  end;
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
      if e.source != carry_source | e.vc != packets[carry.packet].vc
         | e.head != (carry.index = 0) | e.tail != (carry.index = packets[carry.packet].length - 1) then
        error "flit arrived in place of the expected one";
      end;
      if e.kind = EXPECT_BYPASS then
        pass(k, carry, e);
      else
        land(k, carry, e);
        landed[k][e.vc] := true;
        carry_valid := false;
      end;
    else
      if e.kind = EXPECT_BYPASS then
        cover "granted link left unused" true;
        if !grant[k].returned then
          restore(k, grant[k].vc, grant[k].resource);
        end;
        spent_before[k][grant[k].vc] := SPEND_NONE;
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
  for k: router_t do
    for port: port_t do
      for v: vc_t do
        popped[k][port][v] := false;
      end;
    end;
  end;
  for k: receiver_t do
    if eject[k] then
      vc := eject_vc[k];
      f := buffers[k][WEST][vc].slot[0];
      pop(buffers[k][WEST][vc]);
      popped[k][WEST][vc] := true;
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
        spent_last[k][r.vc] := SPEND_CREDIT;
      else
        grant[k].resource := USE_TOKEN;
        if !token[k][r.vc] then
          error "landing token spent while not held";
        end;
        token[k][r.vc] := false;
        spent_last[k][r.vc] := SPEND_TOKEN;

        -- The next router's bypass decision sends the landing token straight back
        if decide[k + 1] = GRANT_BYPASS & granted[k + 1].source = r.source then
          grant[k].returned := true;
          if token_back[k][r.vc] then
            error "landing token returned while held";
          end;
          token_back[k][r.vc] := true;
        end;
      end;
      if decide[k] = GRANT_LOCAL then
        c := east_candidate[k];
        if r.head & !r.tail then
          owner[k][r.vc] := owner_of(c.port);
        end;
        if r.tail & !r.head then
          owner[k][r.vc] := OWNER_FREE;
        end;
        traversal_valid[k] := true;
        traversal_flit[k] := buffers[k][c.port][r.vc].slot[0];
        undefine traversal_flit[k].route;
        undefine traversal_flit[k].stop;
        pop(buffers[k][c.port][r.vc]);
        popped[k][c.port][r.vc] := true;
        if c.port = WEST then
          return_slot(k, r.vc);
        end;
      else
        if r.head & !r.tail then
          owner[k][r.vc] := OWNER_WEST;
        end;
      end;
    end;
  end;

  -- Correct the owners at the start of the cycle by this cycle's grants, local and passing. A
  -- passing tail frees its output VC only in its traversal cycle, and a head offered in that
  -- cycle never finds that VC free in the view, so the check leaves those releases out.
  owner_granted := owner_start;
  for k: sender_t do
    if decide[k] != GRANT_NONE then
      r := granted[k];
      if r.head & !r.tail then
        if decide[k] = GRANT_LOCAL then
          owner_granted[k][r.vc] := owner_of(east_candidate[k].port);
        else
          owner_granted[k][r.vc] := OWNER_WEST;
        end;
      elsif r.tail & !r.head & decide[k] = GRANT_LOCAL then
        owner_granted[k][r.vc] := OWNER_FREE;
      end;
    end;
  end;

  -- A straight-back token for a request that the sender did not grant must find the token held,
  -- or coincide with its refill on the one token wire, and it is absorbed
  for k: sender_t do
    if k < ROUTERS - 2 then
      if decide[k + 1] = GRANT_BYPASS then
        r := granted[k + 1];
        if decide[k] = GRANT_NONE | granted[k].source != r.source then
          if token[k][r.vc] then
            cover "straight-back token absorbed while held" r.source < k;
          elsif !token_back[k][r.vc] then
            error "straight-back token for a request the sender did not grant, while its token is lent";
          end;
        end;
      end;
    end;
  end;

  -- Register the local grants for the front condition
  for k: router_t do
    won[k][OUT_EAST] := false;
    won[k][OUT_LOCAL] := false;
  end;
  for k: sender_t do
    won[k][OUT_EAST] := decide[k] = GRANT_LOCAL;
  end;
  for k: receiver_t do
    won[k][OUT_LOCAL] := eject[k];
  end;

  for k: receiver_t do
    expect[k] := expect_next[k];
  end;

  -- Register the candidates allocated this cycle against the buffers they left
  for k: router_t do
    for output: output_t do
      if output = OUT_EAST then
        c := east_choice[k];
      else
        c := local_choice[k];
      end;
      if c.valid then
        if popped[k][c.port][c.vc] then
          if c.offset = 0 then
            c.gone := true;
          else
            c.offset := 0;
          end;
        end;
        if !c.stored then
          c.stored := landed[k][c.vc];
        end;
        if !c.behind & !c.again then
          undefine c.ahead;
        end;

        -- Register the output VC check of an east candidate
        if output = OUT_EAST & k < ROUTERS - 1 then
          if c.head then
            c.owner_ok := owner_granted[k][c.vc] = OWNER_FREE;
            cover "output VC check takes a claim of the same cycle" owner_start[k][c.vc] = OWNER_FREE & !c.owner_ok;
            cover "output VC check takes a release of the same cycle" owner_start[k][c.vc] != OWNER_FREE & c.owner_ok;
          else
            c.owner_ok := owner_granted[k][c.vc] = owner_of(c.port);
          end;
        end;
      end;
      if output = OUT_EAST then
        east_candidate[k] := c;
      else
        local_candidate[k] := c;
      end;
    end;
  end;

  register_order(offers);
end;

-- Check that allocation offers every eligible front flit with its credit or token, unless this
-- cycle's candidate takes effect and takes them. The exception is worked out from the flit that
-- the candidate names, apart from the front condition and the view under check.
procedure check_view(k: router_t);
var c: candidate_t;
var effective: boolean;
var f: flit_t;
var head: boolean;
var suits: boolean;
var holds: boolean;
begin
  if k = ROUTERS - 1 then
    return;
  end;

  -- Decide whether the candidate takes effect
  c := east_candidate[k];
  effective := false;
  if names_front(k, c) & finds_owner(k, c) then
    effective := credit[k][c.vc] > 0 | (c.stop > k + 1 & token[k][c.vc]) | due_now(k, c.vc);
  end;

  -- Compare every other eligible front flit routed east with its view
  for port: port_t do
    for vc: vc_t do
      if (port = LOCAL | k > 0) & buffers[k][port][vc].count > 0 then
        f := buffers[k][port][vc].slot[0];
        if f.route = ROUTE_EAST & !(names_front(k, c) & c.port = port & c.vc = vc) then
          head := f.index = 0;
          if head then
            suits := owner[k][vc] = OWNER_FREE;
          else
            suits := owner[k][vc] = owner_of(port);
          end;
          holds := credit[k][vc] > 0 | (f.stop > k + 1 & token[k][vc]);
          if suits & holds then
            if !east_ok(k, port, vc) & !(effective & c.vc = vc & c.head & !c.tail & head) then
              error "allocation hides an eligible front flit";
            end;
            if !credit_held(k, vc) & !(f.stop > k + 1 & token[k][vc] & !token_taken(k, vc))
               & !(effective & c.vc = vc) then
              error "allocation shows an eligible front flit without its credit or token";
            end;
          end;
        end;
      end;
    end;
  end;
end;

-- Register router k's allocation for the next cycle
procedure allocate(k: router_t; to_east: boolean; port: port_t; vc: vc_t; age: boolean;
                   wait: wait_choice_t);
var v: view_t;
var found: boolean;
var c: candidate_t;
begin
  check_view(k);
  cover "forecast ignores a candidate behind the front of its VC" front_ignored(k);
  if k < ROUTERS - 1 then
    c := east_candidate[k];
    if applies_east(k) then
      cover "candidate applies on a return due now" credit[k][c.vc] = 0 & !(c.stop > k + 1 & token[k][c.vc]);
    end;
  end;
  east_choice[k] := no_candidate();
  local_choice[k] := no_candidate();
  if to_east then
    v := front_view(k, port, vc);
    cover "landing flit allocated in its traversal cycle" v.landing;
    east_choice[k] := candidate_of(k, port, vc);
    east_choice[k].pending := !holds_or_due(k, port, vc);
    east_choice[k].aged_pick := needs_aged(k, port, vc);
    cover "offer with no order picked as aged over a known order" east_choice[k].aged_pick;
    cover "candidate offered again while its own candidate sets up" east_choice[k].again;
  end;

  -- Offer the lowest VC whose front flit leaves on the local output
  found := false;
  for local_vc: vc_t do
    if !found & local_ok(k, local_vc) then
      found := true;
      v := front_view(k, WEST, local_vc);
      cover "landing flit allocated for the local output" v.landing;
      local_choice[k] := candidate_of(k, WEST, local_vc);
      undefine local_choice[k].head;
      undefine local_choice[k].tail;
      undefine local_choice[k].stop;
    end;
  end;
  aged[k] := age;
  for v: vc_t do
    aged_wait[k][v] := wait_bit(wait, v);
  end;
end;

function east_options(k: router_t): 0..VCS*2;
var count: 0..VCS*2;
begin
  count := 0;
  for port: port_t do
    for vc: vc_t do
      if east_allowed(k, port, vc) then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

-- Keep the choices of the router that allocates next, so that the rule guards read them once.
-- They follow from the rest of the state and never split it.
procedure keep_options(k: router_t);
begin
  for port: port_t do
    for vc: vc_t do
      option_east[port][vc] := east_allowed(k, port, vc);
    end;
  end;
  option_any_east := any_east(k);
  option_aged := age_fits(k, true);
  option_not_aged := age_fits(k, false);
  for vc: vc_t do
    option_wait[vc] := may_wait(k, vc);
  end;
end;

procedure clear_options();
begin
  undefine option_east;
  undefine option_any_east;
  undefine option_aged;
  undefine option_not_aged;
  undefine option_wait;
end;

function wait_allowed(choice: wait_choice_t): boolean;
begin
  for vc: vc_t do
    if wait_bit(choice, vc) & !option_wait[vc] then
      return false;
    end;
  end;
  return true;
end;

function age_allowed(age: boolean): boolean;
begin
  if age then
    return option_aged;
  end;
  return option_not_aged;
end;

-- Take every allocation that has a single outcome in the same step, and close
-- the cycle after the last router. This only removes intermediate states.
procedure settle();
var k: router_t;
var done: boolean;
var closed: boolean;
var options: 0..VCS*2;
begin
  done := false;
  closed := false;
  clear_options();
  while !done do
    if phase > ROUTERS then
      cycle();
      for j: router_t do
        undefine east_choice[j];
        undefine local_choice[j];
        undefine aged[j];
        undefine aged_wait[j];
      end;
      phase := 0;
      done := true;

      -- Go on into the next cycle when nothing can be injected, up to its last router
      if !can_inject() & resets_left = 0 then
        phase := 1;
        done := false;
        closed := true;
      end;
    elsif closed & phase = ROUTERS then
      keep_options(phase - 1);
      done := true;
    else
      k := phase - 1;
      options := east_options(k);
      if options > 1 | may_age(k) | any_wait(k) then
        keep_options(k);
        done := true;
      else
        if options = 0 then
          allocate(k, false, WEST, 0, false, 0);
        else
          for port: port_t do
            for vc: vc_t do
              if east_allowed(k, port, vc) then
                allocate(k, true, port, vc, false, 0);
              end;
            end;
          end;
        end;
        phase := phase + 1;
      end;
    end;
  end;
end;

-- Clear every router register to its reset value
procedure reset_routers();
begin
  for k: router_t do
    for port: port_t do
      for vc: vc_t do
        buffers[k][port][vc].count := 0;
        undefine buffers[k][port][vc].slot;
        order_known[k][port][vc] := false;
      end;
    end;
    east_candidate[k] := no_candidate();
    local_candidate[k] := no_candidate();
    undefine east_choice[k];
    undefine local_choice[k];
    undefine aged[k];
    undefine aged_wait[k];
    won[k][OUT_EAST] := false;
    won[k][OUT_LOCAL] := false;
  end;
  for k: sender_t do
    for vc: vc_t do
      credit[k][vc] := DEPTH - 1;
      token[k][vc] := true;
      credit_back[k][vc] := false;
      token_back[k][vc] := false;
      owner[k][vc] := OWNER_FREE;
      spent_last[k][vc] := SPEND_NONE;
      spent_before[k][vc] := SPEND_NONE;
      spent_third[k][vc] := SPEND_NONE;
    end;
    undefine grant[k];
    grant[k].kind := GRANT_NONE;
    traversal_valid[k] := false;
    undefine traversal_flit[k];
  end;
  for k: receiver_t do
    for vc: vc_t do
      reserve_used[k][vc] := false;
      held_route[k][vc] := ROUTE_NONE;
      undefine held_stop[k][vc];
    end;
    undefine expect[k];
    expect[k].kind := EXPECT_NONE;
  end;
end;

startstate
begin
  phase := 0;
  next_packet := 0;
  flits_left := FLITS;
  resets_left := RESETS;
  for p: packet_t do
    undefine packets[p];
  end;
  reset_routers();
  clear_options();
end;

-- Inject one packet at a local input
ruleset source: sender_t; dest: receiver_t; vc: vc_t; length: length_t do
  rule "inject"
    phase = 0 & next_packet < PACKETS & length <= flits_left & dest > source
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
        f.stop := plan_from(source, dest);
        push(buffers[source][LOCAL][vc], f);
      end;
    end;
    next_packet := next_packet + 1;

    -- Clear the flit budget once the last packet is in, so the budget never splits states
    flits_left := flits_left - length;
    if next_packet = PACKETS then
      flits_left := 0;
    end;
    phase := 1;
    settle();
  end;
end;

rule "no injection"
  phase = 0
==>
begin
  phase := 1;
  settle();
end;

-- Reset the whole network between two cycles. Packets in flight are lost, and a lost packet is
-- cleared like a delivered one.
rule "network reset"
  phase = 0 & resets_left > 0
==>
begin
  reset_routers();
  for p: packet_t do
    if p < next_packet then
      packets[p].source := 0;
      packets[p].dest := 0;
      packets[p].vc := 0;
      packets[p].length := 1;
      packets[p].delivered := 1;
    end;
  end;
  resets_left := resets_left - 1;
end;

-- The aged bit belongs to the candidate that sets up in this cycle. The aged-wait bits belong
-- to the heads at the front of the local VCs in this cycle.
ruleset port: port_t; vc: vc_t; age: boolean; wait: wait_choice_t do
  rule "east candidate"
    phase > 0 & phase <= ROUTERS & option_east[port][vc] & age_allowed(age) & wait_allowed(wait)
  ==>
  begin
    allocate(phase - 1, true, port, vc, age, wait);
    phase := phase + 1;
    settle();
  end;
end;

ruleset age: boolean; wait: wait_choice_t do
  rule "no east candidate"
    phase > 0 & phase <= ROUTERS & !option_any_east & age_allowed(age) & wait_allowed(wait)
  ==>
  begin
    allocate(phase - 1, false, WEST, 0, age, wait);
    phase := phase + 1;
    settle();
  end;
end;

-- Slot conservation on every link and VC
invariant "credits, landing token, buffer and reservation account for every slot"
  forall k: receiver_t do
    forall vc: vc_t do
      credit[k - 1][vc] + (credit_back[k - 1][vc] ? 1 : 0) + (token[k - 1][vc] ? 1 : 0)
      + (token_back[k - 1][vc] ? 1 : 0) + buffers[k][WEST][vc].count
      + ((grant[k - 1].kind != GRANT_NONE & grant[k - 1].vc = vc & !grant[k - 1].returned) ? 1 : 0) = DEPTH
    end
  end;

invariant "landing token is held, reserved or occupied exactly once"
  forall k: receiver_t do
    forall vc: vc_t do
      (token[k - 1][vc] ? 1 : 0) + (token_back[k - 1][vc] ? 1 : 0) + (reserve_used[k][vc] ? 1 : 0)
      + ((grant[k - 1].kind != GRANT_NONE & grant[k - 1].vc = vc & grant[k - 1].resource = USE_TOKEN
          & !grant[k - 1].returned) ? 1 : 0) = 1
    end
  end;

invariant "a credit counted due belongs to a flit stored at the next router"
  forall k: sender_t do
    forall vc: vc_t do
      spent_before[k][vc] = SPEND_CREDIT -> buffers[k + 1][WEST][vc].count > 0
    end
  end;

invariant "a credit due now belongs to a flit stored at the next router or is on its way back"
  forall k: sender_t do
    forall vc: vc_t do
      spent_third[k][vc] = SPEND_CREDIT
      -> buffers[k + 1][WEST][vc].count > 0 | credit_back[k][vc] | token_back[k][vc]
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
  !can_inject() & forall p: packet_t do p < next_packet -> packets[p].delivered = packets[p].length end;
