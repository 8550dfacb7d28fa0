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

  -- two changed rules, both off in the specified design

  -- a first copy taken from the buffer of a declared port that misses the record is looked up
  -- as a resend is, instead of being taken as new
  DECLARED_PORT_LOOKUP: false;

  -- a map field keeps the origin bit whatever the order of its writes, and a looked-up resend is
  -- seen when the origin bit is set with an epoch not newer than the notice's
  ORIGIN_KEPT: true;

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

  field_t: record
    down: boolean;
    pending: boolean;
    origin: boolean;
    epoch: epoch_t;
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
    declaration_waits: array [origin_port_t] of boolean;
    declaration_epoch: array [origin_port_t] of declared_epoch_t;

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

  -- bookkeeping of the checks, never read by the routers
  recorded: array [node_t] of array [notice_t] of 0..2;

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

-- the flood-busy bit of a node
function busy(n: node_t): boolean;
begin
  return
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

-- an entry is freed once no port is queued or expected and both of its map writes are done
procedure try_free(n: node_t; k: notice_t);
begin
  alias r: router[n] do
    if r.held[k] & !r.map_write[k] &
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
  for k: notice_t do
    try_free(n, k);
  endfor;
end;

-- merge of a controller write into a map field, independent of the order of the writes
procedure map_write(n: node_t; row: node_t; p: origin_port_t; e: epoch_t; origin: boolean);
begin
  alias f: router[n].map[row][p] do
    if ORIGIN_KEPT & f.down then
      f.origin := f.origin | origin;
    endif;
    if !f.down then
      f.down := true;
      f.pending := true;
      f.origin := origin;
      f.epoch := e;
    elsif !f.pending then
    elsif f.epoch = e then
      f.origin := f.origin | origin;
    elsif is_ahead(f.epoch, e) then
      f.origin := origin | (ORIGIN_KEPT & f.origin);
      f.epoch := e;
    endif;
  endalias;
end;

procedure declare(n: node_t; p: port_t; e: declared_epoch_t);
begin
  router[n].declared[p] := true;
  stop_port(n, p);
  cut[neighbour(n, p)][far_port(p)] := true;
  router[n].declaration_waits[p] := true;
  router[n].declaration_epoch[p] := e;
end;

-- record a new notice: map writes, acknowledgment, forward to every other live port, far-end rule
procedure take_notice(n: node_t; k: notice_t; arrival: origin_port_t);
begin
  if recorded[n][k] = 2 then
    error "a notice recorded three times at one node";
  endif;
  recorded[n][k] := recorded[n][k] + 1;

  alias r: router[n] do
    r.held[k] := true;
    r.resent[k] := false;
    r.map_write[k] := true;
    raise_pending(n, notices[k].epoch);
    for q: port_t do
      if q != arrival & !r.declared[q] then
        r.send[k][q] := true;
      endif;
    endfor;
  endalias;

  if arrival != 2 then
    owe_ack(n, arrival, k);
  endif;

  for q: port_t do
    if !router[n].declared[q] & notices[k].origin = neighbour(n, q) & notices[k].port = far_port(q) then
      declare(n, q, notices[k].epoch);
    endif;
  endfor;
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
  return a.down = b.down &
    (a.down -> (a.origin = b.origin & a.epoch = b.epoch & (compare_pending -> a.pending = b.pending)));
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
  take_notice(n, k, 2);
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

    elsif !resend & !(DECLARED_PORT_LOOKUP & router[n].declared[p]) then
      if notices[k].epoch <= router[n].active then
        error "an old notice taken for a newer one";
      endif;
      if !record_full(n) then
        -- a copy taken on a port after its declaration may find the entry freed by that
        -- declaration, and floods once more
        if recorded[n][k] > 0 & !router[n].declared[p] then
          error "a first copy missed the record after its entry was freed";
        endif;
        take_notice(n, k, p);
      endif;

    elsif router[n].lookup[p] = 0 then
      router[n].lookup[p] := k;
    endif;

    dequeue(n, p);
  end;
endruleset;

-- the lookup result is checked against the record again in the cycle it returns
ruleset n: node_t; p: port_t do
  rule "lookup done"
    router[n].lookup[p] != 0
  ==>
  var
    k: notice_t;
  begin
    k := router[n].lookup[p];
    router[n].lookup[p] := 0;

    if !is_ahead(notices[k].epoch, router[n].active) | router[n].held[k] then
      owe_ack(n, p, k);

    elsif router[n].map[notices[k].origin][notices[k].port].origin &
          (router[n].map[notices[k].origin][notices[k].port].epoch = notices[k].epoch |
           (ORIGIN_KEPT & !is_ahead(router[n].map[notices[k].origin][notices[k].port].epoch, notices[k].epoch))) then
      if recorded[n][k] = 0 then
        error "a resend of an unseen notice taken as seen";
      endif;
      owe_ack(n, p, k);

    elsif !record_full(n) then
      if recorded[n][k] > 0 then
        error "a resend of a recorded notice found unseen in the map";
      endif;
      take_notice(n, k, p);
    endif;
  end;
endruleset;

-- the origin's row with the origin bit and the far end's row without it, as one step
ruleset n: node_t; k: notice_t do
  rule "map writes"
    router[n].map_write[k]
  ==>
  begin
    map_write(n, notices[k].origin, notices[k].port, notices[k].epoch, true);
    if notices[k].port != 2 then
      map_write(n, neighbour(notices[k].origin, notices[k].port), far_port(notices[k].port), notices[k].epoch, false);
    endif;
    router[n].map_write[k] := false;
    try_free(n, k);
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
          if r.map[row][p].pending & !is_ahead(r.map[row][p].epoch, sweep) then
            r.map[row][p].pending := false;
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
      recorded[n][k] := 0;
      for p: port_t do
        router[n].send[k][p] := false;
        router[n].waiting[k][p] := false;
        router[n].ack_owed[p][k] := false;
      endfor;
    endfor;
    for row: node_t do
      for q: origin_port_t do
        router[n].map[row][q].down := false;
        router[n].map[row][q].pending := false;
        router[n].map[row][q].origin := false;
        router[n].map[row][q].epoch := 0;
      endfor;
    endfor;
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
      (k > notice_count | recorded[n][k] = 0 | router[n].map_write[k]) |
      (router[n].map[notices[k].origin][notices[k].port].down &
       (router[n].map[notices[k].origin][notices[k].port].pending ->
        !is_ahead(router[n].map[notices[k].origin][notices[k].port].epoch, notices[k].epoch)))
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
