const
  NUM_NODES: 4;
  DEPTH: 2;
  MAX_FAULTS: 2;
  MAX_NOTICES: 4;
  MAX_EPOCH: 2;

  -- epoch numbers are compared modulo EPOCH_MOD, 256 for the 8-bit numbers of the design
  EPOCH_MOD: 256;

  -- the record holds 32 entries in the design, a scope shrinks it to make it fill
  RECORD_SIZE: 4;

  -- deferral queue in front of the map
  DEFER_SIZE: 2;

  -- rules of the specified design that a known-bad scope turns off

  -- no entry is freed while a declared port can still deliver
  DECLARED_PORT_HOLD: true;

  -- an older epoch taking the link part of a field leaves its origin part alone
  ORIGIN_KEPT: true;

  -- every record miss is looked up while a deferral is queued or a row is owed
  FIRST_COPY_LOOKUP: true;

  -- the owed clear writes the row as it stands, not the row the owed path read
  OWED_CLEAR_FORWARDED: true;

  -- only the notice whose origin a field names writes the field's origin part
  ORIGIN_PART_OWN: true;

  -- owed acknowledgments that a full queue may lose, over the whole run
  ACK_DROPS: 0;

  -- scope of one run
  ACKS: true;
  LATER_LINK: 2;
  ONE_WAY_FAULTS: false;
  WIRE_LOSS: false;
  OTHER_PORT_FAULTS: false;
  COMMITS: true;
  IDLE_STARTS: false;

type
  node_t: 0..NUM_NODES-1;
  port_t: 0..1;
  origin_port_t: 0..2;
  notice_t: 1..MAX_NOTICES;
  notice_count_t: 0..MAX_NOTICES;
  slot_notice_t: 0..MAX_NOTICES;
  epoch_t: 0..MAX_EPOCH;
  declared_epoch_t: -1..MAX_EPOCH;
  distance_t: 0..EPOCH_MOD-1;
  fill_t: 0..DEPTH;
  slot_t: 0..DEPTH-1;
  kind_t: enum { NOTICE, ACK };
  phase_t: enum { IDLE, RAISING, COMMITTING };
  lookup_result_t: enum { UNREAD, UNSEEN, SEEN };

  message_t: record
    kind: kind_t;
    notice: notice_t;
    resend: boolean;
  end;

  queue_t: record
    count: fill_t;
    slot: array [slot_t] of message_t;
  end;

  notice_info_t: record
    epoch: epoch_t;
    origin: node_t;
    port: origin_port_t;
  end;

  -- pending and epoch are undefined while the port is up, and the origin part's epoch and owed
  -- bit while the origin bit is clear
  field_t: record
    down: boolean;
    pending: boolean;
    epoch: epoch_t;

    origin: boolean;
    origin_epoch: epoch_t;
    owed: boolean;
  end;

  router_t: record
    active: epoch_t;
    pending: epoch_t;
    declared: array [port_t] of boolean;
    other_declared: boolean;

    -- record entries, one per notice key
    held: array [notice_t] of boolean;
    resent: array [notice_t] of boolean;
    map_write: array [notice_t] of boolean;
    send: array [notice_t] of array [port_t] of boolean;
    waiting: array [notice_t] of array [port_t] of boolean;

    ack_owed: array [port_t] of array [notice_t] of boolean;
    lookup: array [port_t] of slot_notice_t;
    lookup_result: array [port_t] of lookup_result_t;
    declaration_waits: array [origin_port_t] of boolean;
    declaration_epoch: array [origin_port_t] of declared_epoch_t;

    -- deferral queue, kept as a set because its writes may go in any order
    deferred: array [notice_t] of boolean;

    -- owed rows and the owed clear between its row read and its write, where clear_bits holds
    -- the owed bits recorded from the row, or with a stale clear the owed bits to write back
    owed_row: array [node_t] of boolean;
    clearing: boolean;
    clear_row: node_t;
    clear_bits: array [origin_port_t] of boolean;

    -- link map, a row per node and a field per port
    map: array [node_t] of array [origin_port_t] of field_t;
  end;

var
  router: array [node_t] of router_t;
  inbox: array [node_t] of array [port_t] of queue_t;
  cut: array [node_t] of array [port_t] of boolean;
  notices: array [notice_t] of notice_info_t;
  notice_count: notice_count_t;
  faults: 0..MAX_FAULTS;
  ack_drops: 0..ACK_DROPS;
  finished: boolean;

  -- manager
  phase: phase_t;
  sweep: epoch_t;
  raised: array [node_t] of boolean;
  idle_starts: 0..MAX_EPOCH;

  -- bookkeeping of the checks, never read by the routers: how often a node took a notice as
  -- new, recorded or deferred, and the deferred notices not yet recorded by the owed path
  recorded: array [node_t] of array [notice_t] of 0..2;
  forward_owed: array [node_t] of array [notice_t] of boolean;

-- port 0 leads to node + 1, port 1 to node - 1
function neighbour(n: node_t; p: port_t): node_t;
begin
  if p = 0 then
    return (n + 1) % NUM_NODES;
  else
    return (n + NUM_NODES - 1) % NUM_NODES;
  endif;
end;

function far_port(p: port_t): port_t;
begin
  return 1 - p;
end;

-- how far epoch e lies ahead of epoch a in the controller's modular arithmetic
function ahead(e: epoch_t; a: epoch_t): distance_t;
begin
  return (e + EPOCH_MOD - a) % EPOCH_MOD;
end;

function is_ahead(e: epoch_t; a: epoch_t): boolean;
begin
  return ahead(e, a) >= 1 & ahead(e, a) < EPOCH_MOD / 2;
end;

function active_or_behind(n: node_t; e: epoch_t): boolean;
begin
  return ahead(e, router[n].active) = 0 | ahead(e, router[n].active) = EPOCH_MOD - 1;
end;

procedure raise_pending(n: node_t; e: epoch_t);
begin
  if ahead(e, router[n].active) > ahead(router[n].pending, router[n].active) then
    router[n].pending := e;
  endif;
end;

-- the link from port 0 of node a to port 1 of node a + 1 carries messages both ways
function link_intact(a: node_t): boolean;
begin
  return !cut[a][0] & !cut[neighbour(a, 0)][1] &
    !router[a].declared[0] & !router[neighbour(a, 0)].declared[1];
end;

function reachable(o: node_t; n: node_t): boolean;
var
  found: boolean;
  open: boolean;
  m: node_t;
begin
  found := o = n;
  open := true;
  m := o;
  for i: 1..NUM_NODES-1 do
    open := open & link_intact(m);
    m := neighbour(m, 0);
    found := found | (open & m = n);
  endfor;
  open := true;
  m := o;
  for i: 1..NUM_NODES-1 do
    m := neighbour(m, 1);
    open := open & link_intact(m);
    found := found | (open & m = n);
  endfor;
  return found;
end;

function in_flight(n: node_t; p: port_t; kind: kind_t; k: notice_t): boolean;
begin
  return exists i: slot_t do
    i < inbox[n][p].count & inbox[n][p].slot[i].kind = kind & inbox[n][p].slot[i].notice = k
  endexists;
end;

-- a notice can still reach a node from every node that has recorded it or holds it in a buffer
-- or a lookup slot
function can_reach(k: notice_t; n: node_t): boolean;
begin
  return exists m: node_t do
    reachable(m, n) &
    (recorded[m][k] > 0 |
     exists p: port_t do
       in_flight(m, p, NOTICE, k) | router[m].lookup[p] = k
     endexists)
  endexists;
end;

function has_space(n: node_t; p: port_t): boolean;
begin
  return cut[neighbour(n, p)][far_port(p)] | inbox[neighbour(n, p)][far_port(p)].count < DEPTH;
end;

function record_full(n: node_t): boolean;
var
  count: 0..MAX_NOTICES;
begin
  count := 0;
  for k: notice_t do
    if router[n].held[k] then
      count := count + 1;
    endif;
  endfor;
  return count >= RECORD_SIZE;
end;

function defer_count(n: node_t): notice_count_t;
var
  count: notice_count_t;
begin
  count := 0;
  for k: notice_t do
    if router[n].deferred[k] then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

function deferrals_outstanding(n: node_t): boolean;
begin
  return defer_count(n) > 0 | router[n].clearing | exists r: node_t do router[n].owed_row[r] endexists;
end;

-- the flood-busy bit of a node
function busy(n: node_t): boolean;
begin
  return
    deferrals_outstanding(n) |
    (exists q: origin_port_t do router[n].declaration_waits[q] endexists) |
    (exists p: port_t do router[n].lookup[p] != 0 endexists) |
    exists k: notice_t do
      router[n].map_write[k] |
      exists p: port_t do router[n].send[k][p] | router[n].waiting[k][p] endexists
    endexists;
end;

-- a round of flood-busy reads that finds the bit clear everywhere, once every cut is declared.
-- Flits left on a failed link arrive within the PHY latency, long before any such round, so the
-- round also waits for them. On a live link only the busy bits stand for the flits.
function flood_over(): boolean;
begin
  return forall n: node_t do
    !busy(n) &
    forall p: port_t do
      (cut[n][p] -> router[n].declared[p]) & (router[n].declared[p] -> inbox[n][p].count = 0)
    endforall
  endforall;
end;

-- a message sent into a broken direction is lost on the wire
procedure transmit(n: node_t; p: port_t; kind: kind_t; k: notice_t; resend: boolean);
var
  target: node_t;
  q: port_t;
begin
  target := neighbour(n, p);
  q := far_port(p);
  if !cut[target][q] then
    alias box: inbox[target][q] do
      box.slot[box.count].kind := kind;
      box.slot[box.count].notice := k;
      box.slot[box.count].resend := resend;
      box.count := box.count + 1;
    endalias;
  endif;
end;

procedure dequeue(n: node_t; p: port_t);
begin
  alias box: inbox[n][p] do
    for i: slot_t do
      if i + 1 < box.count then
        box.slot[i] := box.slot[i + 1];
      endif;
    endfor;
    box.count := box.count - 1;
    undefine box.slot[box.count];
  endalias;
end;

procedure owe_ack(n: node_t; p: port_t; k: notice_t);
begin
  if ACKS & !router[n].declared[p] then
    router[n].ack_owed[p][k] := true;
  endif;
end;

-- the router frees no entry in the two cycles after a declaration, while the declared link can
-- still deliver, and the model, without time, holds every entry until the declared port's
-- buffer is empty
function delivering(n: node_t): boolean;
begin
  return exists p: port_t do router[n].declared[p] & inbox[n][p].count > 0 endexists;
end;

-- an entry is freed once no port is queued or expected and both of its map writes are done
procedure try_free(n: node_t; k: notice_t);
begin
  alias r: router[n] do
    if r.held[k] & !r.map_write[k] & !(DECLARED_PORT_HOLD & delivering(n)) &
       forall p: port_t do !r.send[k][p] & !r.waiting[k][p] endforall then
      r.held[k] := false;
      r.resent[k] := false;
    endif;
  endalias;
end;

procedure stop_port(n: node_t; p: port_t);
begin
  for k: notice_t do
    router[n].send[k][p] := false;
    router[n].waiting[k][p] := false;
    router[n].ack_owed[p][k] := false;
  endfor;
  router[n].lookup[p] := 0;
  router[n].lookup_result[p] := UNREAD;
  for k: notice_t do
    try_free(n, k);
  endfor;
end;

-- link part: the older epoch wins, so the field does not depend on the order of the writes
procedure link_write(n: node_t; row: node_t; p: origin_port_t; e: epoch_t);
begin
  alias f: router[n].map[row][p] do
    if !f.down then
      f.down := true;
      f.pending := true;
      f.epoch := e;
    elsif f.pending & is_ahead(f.epoch, e) then
      f.epoch := e;
      if !ORIGIN_KEPT then
        f.origin := false;
        undefine f.origin_epoch;
        undefine f.owed;
      endif;
    endif;
  endalias;
end;

-- origin part, written by the notice whose origin the field names
procedure origin_write(n: node_t; row: node_t; p: origin_port_t; e: epoch_t; owed: boolean);
begin
  alias f: router[n].map[row][p] do
    f.origin := true;
    f.origin_epoch := e;
    f.owed := owed;
  endalias;
end;

-- the notice's writes into its origin's field and the far end's field
procedure notice_writes(n: node_t; k: notice_t; owed: boolean);
var
  row: node_t;
  p: origin_port_t;
begin
  link_write(n, notices[k].origin, notices[k].port, notices[k].epoch);
  origin_write(n, notices[k].origin, notices[k].port, notices[k].epoch, owed);
  if notices[k].port != 2 then
    row := neighbour(notices[k].origin, notices[k].port);
    p := far_port(notices[k].port);
    link_write(n, row, p, notices[k].epoch);
    if !ORIGIN_PART_OWN & router[n].map[row][p].origin then
      router[n].map[row][p].origin_epoch := notices[k].epoch;
      router[n].map[row][p].owed := false;
    endif;
  endif;
end;

-- map operations complete in order and a lookup decides in the cycle after its read returns,
-- so a write issued after a read of its field is still outstanding at that decision
function read_before_write(n: node_t; k: notice_t): boolean;
begin
  return exists p: port_t do
    router[n].lookup[p] = k & router[n].lookup_result[p] = UNSEEN
  endexists;
end;

-- the origin part of the notice's own field shows it was seen
function map_holds(n: node_t; k: notice_t): boolean;
begin
  return router[n].map[notices[k].origin][notices[k].port].origin &
    router[n].map[notices[k].origin][notices[k].port].origin_epoch = notices[k].epoch;
end;

procedure declare(n: node_t; p: port_t; e: declared_epoch_t);
begin
  router[n].declared[p] := true;
  stop_port(n, p);
  cut[neighbour(n, p)][far_port(p)] := true;
  router[n].declaration_waits[p] := true;
  router[n].declaration_epoch[p] := e;
end;

-- a record entry queued for every live port but the arrival port
procedure enter(n: node_t; k: notice_t; arrival: origin_port_t);
begin
  alias r: router[n] do
    r.held[k] := true;
    for q: port_t do
      if q != arrival & !r.declared[q] then
        r.send[k][q] := true;
      endif;
    endfor;
  endalias;
end;

-- a new notice, recorded or deferred: window, acknowledgment and far-end rule
procedure take_notice(n: node_t; k: notice_t; arrival: origin_port_t; defer: boolean);
begin
  if recorded[n][k] = 2 then
    error "a notice recorded three times at one node";
  endif;
  recorded[n][k] := recorded[n][k] + 1;

  if defer then
    router[n].deferred[k] := true;
    forward_owed[n][k] := true;
  else
    enter(n, k, arrival);
    router[n].resent[k] := false;
    router[n].map_write[k] := true;
  endif;
  raise_pending(n, notices[k].epoch);

  if arrival != 2 then
    owe_ack(n, arrival, k);
  endif;

  for q: port_t do
    if !router[n].declared[q] & notices[k].origin = neighbour(n, q) & notices[k].port = far_port(q) then
      declare(n, q, notices[k].epoch);
    endif;
  endfor;
end;

-- a full record defers a new notice, and a full deferral queue refuses it
procedure accept(n: node_t; k: notice_t; arrival: port_t);
begin
  if !record_full(n) then
    take_notice(n, k, arrival, false);
  elsif defer_count(n) < DEFER_SIZE then
    take_notice(n, k, arrival, true);
  endif;
end;

-- a fault that would put the pending epoch three ahead of the active one joins the pending epoch
function next_epoch(n: node_t): distance_t;
begin
  if ahead(router[n].pending, router[n].active) + 1 >= 3 then
    return router[n].pending;
  else
    return router[n].pending + 1;
  endif;
end;

function declaration_epoch(n: node_t; q: origin_port_t): distance_t;
begin
  if router[n].declaration_epoch[q] >= 0 then
    return router[n].declaration_epoch[q];
  else
    return next_epoch(n);
  endif;
end;

function quiescent(): boolean;
begin
  return forall n: node_t do
    !busy(n) &
    forall p: port_t do
      inbox[n][p].count = 0 &
      (cut[n][p] -> router[n].declared[p]) &
      forall k: notice_t do !router[n].ack_owed[p][k] endforall
    endforall
  endforall;
end;

function links_faulted(): 0..2*NUM_NODES;
var
  count: 0..2*NUM_NODES;
begin
  count := 0;
  for n: node_t do
    if cut[n][0] | cut[neighbour(n, 0)][1] then
      count := count + 1;
    endif;
    if router[n].other_declared then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

function fields_agree(a: field_t; b: field_t; compare_pending: boolean): boolean;
begin
  return a.down = b.down & a.origin = b.origin &
    (a.down -> (a.epoch = b.epoch & (compare_pending -> a.pending = b.pending))) &
    (a.origin -> (a.origin_epoch = b.origin_epoch & a.owed = b.owed));
end;

procedure record_declaration(n: node_t; q: origin_port_t);
var
  e: distance_t;
  k: notice_t;
begin
  e := declaration_epoch(n, q);
  if e > MAX_EPOCH then
    error "epoch beyond the model";
  endif;
  if exists m: node_t do active_or_behind(m, e) endexists then
    error "a fault announced with an epoch already committed";
  endif;
  if notice_count = MAX_NOTICES then
    error "notice table full";
  endif;

  notice_count := notice_count + 1;
  k := notice_count;
  notices[k].epoch := e;
  notices[k].origin := n;
  notices[k].port := q;
  router[n].declaration_waits[q] := false;
  undefine router[n].declaration_epoch[q];
  take_notice(n, k, 2, false);
end;

-- faults: both directions of a link, or one direction only; the ring turns so that the
-- first one hits the link from node 0 to node 1, and LATER_LINK can pin the others
ruleset n: node_t; direction: 0..2; lose_last: boolean do
  rule "link fault"
    faults < MAX_FAULTS & (faults = 0 -> n = 0) & (faults > 0 & LATER_LINK >= 0 -> n = LATER_LINK) &
    (direction = 0 | ONE_WAY_FAULTS) & (!lose_last | WIRE_LOSS) &
    ((direction != 2 & !cut[neighbour(n, 0)][1]) | (direction != 1 & !cut[n][0]))
  ==>
  begin
    faults := faults + 1;
    finished := false;
    if direction != 2 & !cut[neighbour(n, 0)][1] then
      cut[neighbour(n, 0)][1] := true;
      if lose_last & inbox[neighbour(n, 0)][1].count > 0 then
        alias box: inbox[neighbour(n, 0)][1] do
          box.count := box.count - 1;
          undefine box.slot[box.count];
        endalias;
      endif;
    endif;
    if direction != 1 & !cut[n][0] then
      cut[n][0] := true;
      if lose_last & inbox[n][0].count > 0 then
        alias box: inbox[n][0] do
          box.count := box.count - 1;
          undefine box.slot[box.count];
        endalias;
      endif;
    endif;
  end;
endruleset;

ruleset n: node_t do
  rule "fault on a port outside the ring"
    OTHER_PORT_FAULTS & faults < MAX_FAULTS & !router[n].other_declared
  ==>
  begin
    faults := faults + 1;
    finished := false;
    router[n].other_declared := true;
    router[n].declaration_waits[2] := true;
    router[n].declaration_epoch[2] := -1;
  end;
endruleset;

ruleset n: node_t; p: port_t do
  rule "link down detected"
    cut[n][p] & !router[n].declared[p]
  ==>
  begin
    declare(n, p, -1);
    if !record_full(n) then
      record_declaration(n, p);
    endif;
  end;
endruleset;

-- a software or far-end declaration is recorded later, and every declaration waits for a free
-- record entry
ruleset n: node_t; q: origin_port_t do
  rule "declaration recorded"
    router[n].declaration_waits[q] & !record_full(n) &
    !(exists p: origin_port_t do p < q & router[n].declaration_waits[p] endexists)
  ==>
  begin
    record_declaration(n, q);
  end;
endruleset;

ruleset n: node_t; p: port_t do
  rule "receive"
    inbox[n][p].count > 0
  ==>
  var
    k: notice_t;
    resend: boolean;
  begin
    k := inbox[n][p].slot[0].notice;
    resend := inbox[n][p].slot[0].resend;

    if inbox[n][p].slot[0].kind = ACK then
      -- declaring a port or committing drops the expected bits, so a late acknowledgment is expected
      if !router[n].waiting[k][p] & !router[n].declared[p] & is_ahead(notices[k].epoch, router[n].active) then
        error "acknowledgment that no sent notice waits for";
      endif;
      router[n].waiting[k][p] := false;
      try_free(n, k);

    elsif active_or_behind(n, notices[k].epoch) then
      if notices[k].epoch > router[n].active then
        error "a newer notice taken for an old one";
      endif;
      owe_ack(n, p, k);

    elsif router[n].held[k] then
      owe_ack(n, p, k);

    elsif !resend & !(FIRST_COPY_LOOKUP & deferrals_outstanding(n)) then
      if notices[k].epoch <= router[n].active then
        error "an old notice taken for a newer one";
      endif;
      if recorded[n][k] > 0 then
        error "a first copy of a notice the node has taken missed the record";
      endif;
      accept(n, k, p);

    elsif router[n].lookup[p] = 0 then
      router[n].lookup[p] := k;
    endif;

    dequeue(n, p);
    if router[n].declared[p] & inbox[n][p].count = 0 then
      for j: notice_t do
        try_free(n, j);
      endfor;
    endif;
  end;
endruleset;

-- the map serves every queued deferral write before a lookup
ruleset n: node_t; p: port_t do
  rule "lookup read"
    router[n].lookup[p] != 0 & router[n].lookup_result[p] = UNREAD & defer_count(n) = 0
  ==>
  begin
    if map_holds(n, router[n].lookup[p]) then
      router[n].lookup_result[p] := SEEN;
    else
      router[n].lookup_result[p] := UNSEEN;
    endif;
  end;
endruleset;

-- the lookup result is checked against the record again in the cycle it returns
ruleset n: node_t; p: port_t do
  rule "lookup done"
    router[n].lookup[p] != 0 & router[n].lookup_result[p] != UNREAD
  ==>
  var
    k: notice_t;
    seen: boolean;
  begin
    k := router[n].lookup[p];
    seen := router[n].lookup_result[p] = SEEN;
    router[n].lookup[p] := 0;
    router[n].lookup_result[p] := UNREAD;

    if !is_ahead(notices[k].epoch, router[n].active) | router[n].held[k] then
      owe_ack(n, p, k);

    elsif seen then
      if recorded[n][k] = 0 then
        error "a resend of an unseen notice taken as seen";
      endif;
      owe_ack(n, p, k);

    else
      if recorded[n][k] > 0 then
        error "a resend of a recorded notice found unseen in the map";
      endif;
      accept(n, k, p);
    endif;
  end;
endruleset;

-- the writes of a recorded notice, as one step
ruleset n: node_t; k: notice_t do
  rule "map writes"
    router[n].map_write[k] & !read_before_write(n, k)
  ==>
  begin
    notice_writes(n, k, false);
    router[n].map_write[k] := false;
    try_free(n, k);
  end;
endruleset;

ruleset n: node_t; k: notice_t do
  rule "deferral write"
    router[n].deferred[k] & !read_before_write(n, k)
  ==>
  begin
    notice_writes(n, k, true);
    router[n].owed_row[notices[k].origin] := true;
    router[n].deferred[k] := false;
  end;
endruleset;

-- the lowest owed row is read and each owed field recorded while entries are free
ruleset n: node_t do
  rule "owed row read"
    !router[n].clearing & !record_full(n) & exists r: node_t do router[n].owed_row[r] endexists
  ==>
  var
    row: node_t;
    found: boolean;
    k: notice_t;
  begin
    found := false;
    for m: node_t do
      if !found & router[n].owed_row[m] then
        row := m;
        found := true;
      endif;
    endfor;

    alias r: router[n] do
      r.clearing := true;
      r.clear_row := row;
      for q: origin_port_t do
        r.clear_bits[q] := false;
        if r.map[row][q].origin & !record_full(n) then
          if r.map[row][q].owed then
            k := 1;
            for j: notice_t do
              if j <= notice_count & notices[j].origin = row & notices[j].port = q then
                k := j;
              endif;
            endfor;
            if notices[k].origin != row | notices[k].port != q | recorded[n][k] = 0 then
              error "an owed field names a notice the node never took";
            endif;
            if notices[k].epoch != r.map[row][q].origin_epoch then
              error "a deferred notice forwarded with another epoch";
            endif;
            if r.held[k] then
              error "an owed notice already in the record";
            endif;

            -- every live port, the arrival port included, with the resend bit set
            enter(n, k, 2);
            r.resent[k] := true;
            r.map_write[k] := false;
            forward_owed[n][k] := false;
            r.clear_bits[q] := true;
            try_free(n, k);
          endif;
        endif;
      endfor;

      -- a stale clear writes back the owed bits of the row as it was read
      if !OWED_CLEAR_FORWARDED then
        for q: origin_port_t do
          r.clear_bits[q] := r.map[row][q].origin & !r.clear_bits[q];
          if r.clear_bits[q] then
            r.clear_bits[q] := r.map[row][q].owed;
          endif;
        endfor;
      endif;
    endalias;
  end;
endruleset;

-- read-modify-write of the row, the mark kept while the row holds an owed bit
ruleset n: node_t do
  rule "owed clear"
    router[n].clearing
  ==>
  begin
    alias r: router[n] do
      alias row: r.map[r.clear_row] do
        for q: origin_port_t do
          if row[q].origin then
            if OWED_CLEAR_FORWARDED then
              row[q].owed := row[q].owed & !r.clear_bits[q];
            else
              row[q].owed := r.clear_bits[q];
            endif;
          endif;
        endfor;
        if !exists q: origin_port_t do row[q].origin & row[q].owed endexists then
          r.owed_row[r.clear_row] := false;
        endif;
      endalias;
      r.clearing := false;
      undefine r.clear_row;
      undefine r.clear_bits;
    endalias;
  end;
endruleset;

-- notices from the record win over acknowledgments
ruleset n: node_t; q: port_t do
  rule "send"
    !router[n].declared[q] & has_space(n, q) &
    exists k: notice_t do router[n].send[k][q] | router[n].ack_owed[q][k] endexists
  ==>
  var
    done: boolean;
  begin
    done := false;
    for k: notice_t do
      if !done & router[n].send[k][q] then
        transmit(n, q, NOTICE, k, router[n].resent[k]);
        router[n].send[k][q] := false;
        router[n].waiting[k][q] := ACKS;
        done := true;
        try_free(n, k);
      endif;
    endfor;
    for k: notice_t do
      if !done & router[n].ack_owed[q][k] then
        transmit(n, q, ACK, k, false);
        router[n].ack_owed[q][k] := false;
        done := true;
      endif;
    endfor;
  end;
endruleset;

-- the resend time-out outlasts a round trip, so it expires only once the notice or its
-- acknowledgment is lost or the notice was refused
ruleset n: node_t; q: port_t; k: notice_t do
  rule "resend time-out"
    router[n].waiting[k][q] & !router[n].declared[q] &
    !in_flight(neighbour(n, q), far_port(q), NOTICE, k) &
    router[neighbour(n, q)].lookup[far_port(q)] != k &
    !in_flight(n, q, ACK, k) &
    !router[neighbour(n, q)].ack_owed[far_port(q)][k]
  ==>
  begin
    router[n].waiting[k][q] := false;
    router[n].send[k][q] := true;
    router[n].resent[k] := true;
  end;
endruleset;

-- the queue of owed acknowledgments is full and an acknowledgment is not sent
ruleset n: node_t; p: port_t; k: notice_t do
  rule "acknowledgment lost to a full queue"
    ack_drops < ACK_DROPS & router[n].ack_owed[p][k]
  ==>
  begin
    ack_drops := ack_drops + 1;
    router[n].ack_owed[p][k] := false;
  end;
endruleset;

-- the manager starts an epoch once a round of flood-busy reads finds the flood over, raises it at
-- every node, reads again and then commits it node by node; it starts the next epoch only after
-- every node has committed
rule "start epoch"
  COMMITS & phase = IDLE & sweep < MAX_EPOCH & flood_over() &
  ((exists k: notice_t do k <= notice_count & notices[k].epoch = sweep + 1 endexists) |
   (IDLE_STARTS & sweep + 2 <= MAX_EPOCH & idle_starts = 0))
==>
begin
  if !(exists k: notice_t do k <= notice_count & notices[k].epoch = sweep + 1 endexists) then
    idle_starts := idle_starts + 1;
  endif;
  sweep := sweep + 1;
  phase := RAISING;
  for n: node_t do
    raised[n] := false;
  endfor;

  -- a start that follows a flood finds every node at the epoch already, so scopes without
  -- starts of their own raise at once to save states
  if !IDLE_STARTS then
    for n: node_t do
      raise_pending(n, sweep);
      raised[n] := true;
    endfor;
  endif;
end;

ruleset n: node_t do
  rule "raise"
    phase = RAISING & !raised[n]
  ==>
  begin
    raise_pending(n, sweep);
    raised[n] := true;
  end;
endruleset;

rule "round before commit"
  phase = RAISING & (forall n: node_t do raised[n] endforall) & flood_over()
==>
begin
  phase := COMMITTING;
end;

ruleset n: node_t do
  rule "commit"
    phase = COMMITTING & router[n].active != sweep
  ==>
  begin
    for k: notice_t do
      if k <= notice_count & !is_ahead(notices[k].epoch, sweep) & recorded[n][k] = 0 & can_reach(k, n) then
        error "a commit before the flood of its epoch reached the node";
      endif;
      if forward_owed[n][k] & !is_ahead(notices[k].epoch, sweep) then
        error "a commit before a deferred notice of its epoch was forwarded";
      endif;
    endfor;

    alias r: router[n] do
      r.active := sweep;
      if !is_ahead(r.pending, sweep) then
        r.pending := sweep;
      endif;
      for k: notice_t do
        if r.held[k] & !is_ahead(notices[k].epoch, sweep) then
          for p: port_t do
            r.send[k][p] := false;
            r.waiting[k][p] := false;
          endfor;
          try_free(n, k);
        endif;
      endfor;

      -- commit sweep
      for row: node_t do
        for p: origin_port_t do
          if r.map[row][p].down then
            if r.map[row][p].pending & !is_ahead(r.map[row][p].epoch, sweep) then
              r.map[row][p].pending := false;
            endif;
          endif;
        endfor;
      endfor;
    endalias;

    if forall m: node_t do router[m].active = sweep endforall then
      phase := IDLE;
    endif;
  end;
endruleset;

-- a finished flood toggles this bit, so that the deadlock check flags only states that still
-- have work left
rule "quiescent"
  quiescent()
==>
begin
  finished := !finished;
end;

startstate
begin
  for n: node_t do
    router[n].active := 0;
    router[n].pending := 0;
    router[n].other_declared := false;
    for p: port_t do
      router[n].declared[p] := false;
      router[n].lookup[p] := 0;
      router[n].lookup_result[p] := UNREAD;
      inbox[n][p].count := 0;
      undefine inbox[n][p].slot;
      cut[n][p] := false;
    endfor;
    for q: origin_port_t do
      router[n].declaration_waits[q] := false;
      undefine router[n].declaration_epoch[q];
    endfor;
    for k: notice_t do
      router[n].held[k] := false;
      router[n].resent[k] := false;
      router[n].map_write[k] := false;
      router[n].deferred[k] := false;
      recorded[n][k] := 0;
      forward_owed[n][k] := false;
      for p: port_t do
        router[n].send[k][p] := false;
        router[n].waiting[k][p] := false;
        router[n].ack_owed[p][k] := false;
      endfor;
    endfor;
    for row: node_t do
      router[n].owed_row[row] := false;
      for q: origin_port_t do
        router[n].map[row][q].down := false;
        router[n].map[row][q].origin := false;
        undefine router[n].map[row][q].pending;
        undefine router[n].map[row][q].epoch;
        undefine router[n].map[row][q].origin_epoch;
        undefine router[n].map[row][q].owed;
      endfor;
    endfor;
    router[n].clearing := false;
    undefine router[n].clear_row;
    undefine router[n].clear_bits;
    raised[n] := true;
  endfor;
  undefine notices;
  notice_count := 0;
  faults := 0;
  ack_drops := 0;
  finished := false;
  phase := IDLE;
  sweep := 0;
  idle_starts := 0;
end;

invariant "every notice reaches both ends of every live link"
  quiescent() ->
  forall n: node_t do
    forall p: port_t do
      (router[n].declared[p] | router[neighbour(n, p)].declared[far_port(p)]) |
      forall k: notice_t do
        k > notice_count | (recorded[n][k] > 0) = (recorded[neighbour(n, p)][k] > 0)
      endforall
    endforall
  endforall;

invariant "maps equal at both ends of every live link"
  quiescent() ->
  forall n: node_t do
    forall p: port_t do
      (router[n].declared[p] | router[neighbour(n, p)].declared[far_port(p)]) |
      forall row: node_t do
        forall q: origin_port_t do
          fields_agree(router[n].map[row][q], router[neighbour(n, p)].map[row][q],
                       router[n].active = router[neighbour(n, p)].active)
        endforall
      endforall
    endforall
  endforall;

invariant "the map holds every recorded fault once its writes are done"
  forall n: node_t do
    forall k: notice_t do
      (k > notice_count | recorded[n][k] = 0 | router[n].map_write[k] | router[n].deferred[k]) |
      (router[n].map[notices[k].origin][notices[k].port].down &
       (router[n].map[notices[k].origin][notices[k].port].pending ->
        !is_ahead(router[n].map[notices[k].origin][notices[k].port].epoch, notices[k].epoch)))
    endforall
  endforall;

invariant "a deferred notice is recorded again before flood-busy clears"
  forall n: node_t do
    forall k: notice_t do
      forward_owed[n][k] -> busy(n)
    endforall
  endforall;

invariant "an entry is held until its map writes are done"
  forall n: node_t do
    forall k: notice_t do
      router[n].map_write[k] -> router[n].held[k]
    endforall
  endforall;

invariant "the origin holds its own notice"
  forall k: notice_t do
    k > notice_count | recorded[notices[k].origin][k] > 0
  endforall;

invariant "one epoch per faulted link or start without a window"
  forall n: node_t do
    router[n].pending <= links_faulted() + idle_starts
  endforall;

invariant "active epochs of two nodes at most one apart"
  forall n: node_t do
    forall m: node_t do
      router[n].active <= router[m].active + 1
    endforall
  endforall;

invariant "a pending epoch at most three ahead of its own active epoch"
  forall n: node_t do
    router[n].active <= router[n].pending & router[n].pending <= router[n].active + 3
  endforall;

-- once the last fault has happened, every state can still reach the end of the flood
liveness "the flood ends"
  faults < MAX_FAULTS | quiescent();
