const
  NUM_NODES: 4;
  DEPTH: 2;
  MAX_FAULTS: 2;
  MAX_NOTICES: 4;
  MAX_EPOCH: 2;
  MAX_RESENDS: 2;

  -- epoch numbers are compared modulo EPOCH_MOD, 256 for the 8-bit numbers of the design
  EPOCH_MOD: 256;

  -- design choices, the values below are the specified ones
  HOLD_IN_CHANNEL: false;
  DEDUP_BY_EPOCH: false;
  FAR_END_RULE: true;

  -- scope of one run, the full fault budget with acknowledgments does not fit in minutes
  ACKS: true;
  LATER_LINK: 2;
  ONE_WAY_FAULTS: false;
  WIRE_LOSS: false;
  OTHER_PORT_FAULTS: false;
  COMMITS: true;

type
  node_t: 0..NUM_NODES-1;
  port_t: 0..1;
  origin_port_t: 0..2;
  notice_t: 1..MAX_NOTICES;
  notice_count_t: 0..MAX_NOTICES;
  epoch_t: 0..MAX_EPOCH;
  distance_t: 0..EPOCH_MOD-1;
  fill_t: 0..DEPTH;
  slot_t: 0..DEPTH-1;
  kind_t: enum { NOTICE, ACK };

  message_t: record
    kind: kind_t;
    notice: notice_t;
    kept: boolean;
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

  router_t: record
    active: epoch_t;
    pending: epoch_t;
    declared: array [port_t] of boolean;
    other_declared: boolean;
    seen: array [notice_t] of boolean;
    send: array [notice_t] of array [port_t] of boolean;
    waiting: array [notice_t] of array [port_t] of boolean;
    ack_owed: array [port_t] of array [notice_t] of boolean;
    resends: array [port_t] of 0..MAX_RESENDS;
  end;

var
  router: array [node_t] of router_t;
  inbox: array [node_t] of array [port_t] of queue_t;
  cut: array [node_t] of array [port_t] of boolean;
  notices: array [notice_t] of notice_info_t;
  notice_count: notice_count_t;
  faults: 0..MAX_FAULTS;
  sweep: epoch_t;
  finished: boolean;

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

-- a notice can still reach a node from every node that has seen it or holds it in a buffer
function can_reach(k: notice_t; n: node_t): boolean;
begin
  return exists m: node_t do
    reachable(m, n) &
    (router[m].seen[k] |
     exists p: port_t do
       exists i: slot_t do
         i < inbox[m][p].count & inbox[m][p].slot[i].kind = NOTICE & inbox[m][p].slot[i].notice = k
       endexists
     endexists)
  endexists;
end;

-- a node is ready for epoch c once it has declared its own cut ports and holds every notice of c
-- or older that can still reach it
function ready_to_commit(n: node_t; c: epoch_t): boolean;
begin
  return (forall p: port_t do cut[n][p] -> router[n].declared[p] endforall) &
    forall k: notice_t do
      k > notice_count | notices[k].epoch > c | router[n].seen[k] | !can_reach(k, n)
    endforall;
end;

function known(n: node_t; k: notice_t): boolean;
begin
  if DEDUP_BY_EPOCH then
    return exists j: notice_t do
      j <= notice_count & router[n].seen[j] & notices[j].epoch = notices[k].epoch
    endexists;
  else
    return router[n].seen[k];
  endif;
end;

function has_space(n: node_t; p: port_t): boolean;
begin
  return cut[neighbour(n, p)][far_port(p)] | inbox[neighbour(n, p)][far_port(p)].count < DEPTH;
end;

-- a message sent into a broken direction is lost on the wire
procedure transmit(n: node_t; p: port_t; kind: kind_t; k: notice_t);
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
      box.slot[box.count].kept := false;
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

function in_flight(n: node_t; p: port_t; kind: kind_t; k: notice_t): boolean;
begin
  return exists i: slot_t do
    i < inbox[n][p].count & inbox[n][p].slot[i].kind = kind & inbox[n][p].slot[i].notice = k
  endexists;
end;

procedure stop_port(n: node_t; p: port_t);
begin
  for k: notice_t do
    router[n].send[k][p] := false;
    router[n].waiting[k][p] := false;
    router[n].ack_owed[p][k] := false;
  endfor;
end;

-- port 2 stands for a torus port outside the ring
procedure announce(n: node_t; p: origin_port_t; e: epoch_t);
var
  k: notice_t;
begin
  if notice_count = MAX_NOTICES then
    error "notice table full";
  endif;
  notice_count := notice_count + 1;
  k := notice_count;
  notices[k].epoch := e;
  notices[k].origin := n;
  notices[k].port := p;
  router[n].seen[k] := true;
  raise_pending(n, e);
  for q: port_t do
    if !router[n].declared[q] then
      router[n].send[k][q] := true;
    endif;
  endfor;
end;

-- declaration stops the transmitter, so the far end loses the signal as well
procedure declare(n: node_t; p: port_t; e: epoch_t);
begin
  router[n].declared[p] := true;
  stop_port(n, p);
  cut[neighbour(n, p)][far_port(p)] := true;
  announce(n, p, e);
end;

-- a fault that would put the pending epoch three ahead of the active one joins the pending epoch
function next_epoch(n: node_t): epoch_t;
begin
  if ahead(router[n].pending, router[n].active) + 1 >= 3 then
    return router[n].pending;
  elsif router[n].pending = MAX_EPOCH then
    error "epoch beyond the model";
  else
    return router[n].pending + 1;
  endif;
end;

function forward_ready(n: node_t; p: port_t): boolean;
begin
  return inbox[n][p].count > 0 & inbox[n][p].slot[0].kept &
    forall q: port_t do q = p | router[n].declared[q] | has_space(n, q) endforall;
end;

function quiescent(): boolean;
begin
  return forall n: node_t do
    forall p: port_t do
      inbox[n][p].count = 0 &
      (cut[n][p] -> router[n].declared[p]) &
      forall k: notice_t do
        !router[n].send[k][p] & !router[n].waiting[k][p] & !router[n].ack_owed[p][k]
      endforall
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
      if lose_last & inbox[neighbour(n, 0)][1].count > 0 & !inbox[neighbour(n, 0)][1].slot[inbox[neighbour(n, 0)][1].count - 1].kept then
        alias box: inbox[neighbour(n, 0)][1] do
          box.count := box.count - 1;
          undefine box.slot[box.count];
        endalias;
      endif;
    endif;
    if direction != 1 & !cut[n][0] then
      cut[n][0] := true;
      if lose_last & inbox[n][0].count > 0 & !inbox[n][0].slot[inbox[n][0].count - 1].kept then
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
    announce(n, 2, next_epoch(n));
  end;
endruleset;

ruleset n: node_t; p: port_t do
  rule "link down detected"
    cut[n][p] & !router[n].declared[p]
  ==>
  begin
    declare(n, p, next_epoch(n));
  end;
endruleset;

ruleset n: node_t; p: port_t do
  rule "receive"
    inbox[n][p].count > 0 & !inbox[n][p].slot[0].kept
  ==>
  var
    k: notice_t;
  begin
    k := inbox[n][p].slot[0].notice;

    if inbox[n][p].slot[0].kind = ACK then
      -- declaring a port drops its records, so a late acknowledgment from it is expected
      if !router[n].waiting[k][p] & !router[n].declared[p] then
        error "acknowledgment that no sent notice waits for";
      endif;
      router[n].waiting[k][p] := false;
      dequeue(n, p);

    elsif active_or_behind(n, notices[k].epoch) | known(n, k) then
      if active_or_behind(n, notices[k].epoch) & !known(n, k) & notices[k].epoch > router[n].active then
        error "a newer notice taken for an old one";
      endif;
      if ACKS & !router[n].declared[p] then
        router[n].ack_owed[p][k] := true;
      endif;
      dequeue(n, p);

    else
      if notices[k].epoch <= router[n].active then
        error "an old notice taken for a newer one";
      endif;
      router[n].seen[k] := true;
      raise_pending(n, notices[k].epoch);
      if ACKS & !router[n].declared[p] then
        router[n].ack_owed[p][k] := true;
      endif;

      if FAR_END_RULE then
        for q: port_t do
          if !router[n].declared[q] & notices[k].origin = neighbour(n, q) & notices[k].port = far_port(q) then
            declare(n, q, notices[k].epoch);
          endif;
        endfor;
      endif;

      if HOLD_IN_CHANNEL then
        inbox[n][p].slot[0].kept := true;
      else
        for q: port_t do
          if q != p & !router[n].declared[q] then
            router[n].send[k][q] := true;
          endif;
        endfor;
        dequeue(n, p);
      endif;
    endif;
  end;
endruleset;

-- a kept notice leaves on every other live port in one crossbar pass
ruleset n: node_t; p: port_t do
  rule "forward kept notice"
    forward_ready(n, p)
  ==>
  var
    k: notice_t;
  begin
    k := inbox[n][p].slot[0].notice;
    for q: port_t do
      if q != p & !router[n].declared[q] then
        transmit(n, q, NOTICE, k);
        router[n].waiting[k][q] := ACKS;
      endif;
    endfor;
    dequeue(n, p);
  end;
endruleset;

-- notices from the record win over acknowledgments, kept notices over both
ruleset n: node_t; q: port_t do
  rule "send"
    !router[n].declared[q] & has_space(n, q) &
    !(exists p: port_t do p != q & forward_ready(n, p) endexists) &
    exists k: notice_t do router[n].send[k][q] | router[n].ack_owed[q][k] endexists
  ==>
  var
    done: boolean;
  begin
    done := false;
    for k: notice_t do
      if !done & router[n].send[k][q] then
        transmit(n, q, NOTICE, k);
        router[n].send[k][q] := false;
        router[n].waiting[k][q] := ACKS;
        done := true;
      endif;
    endfor;
    for k: notice_t do
      if !done & router[n].ack_owed[q][k] then
        transmit(n, q, ACK, k);
        router[n].ack_owed[q][k] := false;
        done := true;
      endif;
    endfor;
  end;
endruleset;

-- the resend time-out outlasts a round trip, so it only expires once the notice or its
-- acknowledgment is lost; a port that needs more than MAX_RESENDS is stuck unless declared
ruleset n: node_t; q: port_t; k: notice_t do
  rule "resend time-out"
    router[n].waiting[k][q] & !router[n].declared[q] &
    router[n].resends[q] < MAX_RESENDS &
    !in_flight(neighbour(n, q), far_port(q), NOTICE, k) &
    !in_flight(n, q, ACK, k) &
    !router[neighbour(n, q)].ack_owed[far_port(q)][k]
  ==>
  begin
    router[n].waiting[k][q] := false;
    router[n].send[k][q] := true;
    router[n].resends[q] := router[n].resends[q] + 1;
  end;
endruleset;

-- the manager commits epochs in order and every node commits one before any node begins the next.
-- It begins only once the flood of the epoch and the far-end declarations it causes are over,
-- because a commit that overtakes a far end's notice turns that notice into an old one.
rule "begin commit sweep"
  COMMITS & sweep < MAX_EPOCH &
  (forall n: node_t do router[n].active = sweep & ready_to_commit(n, sweep + 1) endforall) &
  (exists k: notice_t do k <= notice_count & notices[k].epoch = sweep + 1 endexists)
==>
begin
  sweep := sweep + 1;
end;

ruleset n: node_t do
  rule "commit"
    COMMITS & router[n].active < sweep & ready_to_commit(n, sweep)
  ==>
  begin
    router[n].active := sweep;
    if router[n].pending < sweep then
      router[n].pending := sweep;
    endif;
  end;
endruleset;

-- a finished flood toggles this bit, so that the deadlock check in either mode flags only
-- states that still have work left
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
      router[n].resends[p] := 0;
      inbox[n][p].count := 0;
      undefine inbox[n][p].slot;
      cut[n][p] := false;
      for k: notice_t do
        router[n].send[k][p] := false;
        router[n].waiting[k][p] := false;
        router[n].ack_owed[p][k] := false;
      endfor;
    endfor;
    for k: notice_t do
      router[n].seen[k] := false;
    endfor;
  endfor;
  undefine notices;
  notice_count := 0;
  faults := 0;
  sweep := 0;
  finished := false;
end;

invariant "every notice reaches both ends of every live link"
  quiescent() ->
  forall n: node_t do
    forall p: port_t do
      (router[n].declared[p] | router[neighbour(n, p)].declared[far_port(p)]) |
      forall k: notice_t do
        k > notice_count | router[n].seen[k] = router[neighbour(n, p)].seen[k]
      endforall
    endforall
  endforall;

invariant "the origin holds its own notice"
  forall k: notice_t do
    k > notice_count | router[notices[k].origin].seen[k]
  endforall;

invariant "resends only on a faulty link"
  forall n: node_t do
    forall p: port_t do
      router[n].resends[p] = 0 | cut[n][p] | cut[neighbour(n, p)][far_port(p)]
    endforall
  endforall;

invariant "one epoch per faulted link"
  forall n: node_t do
    router[n].pending <= links_faulted()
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
