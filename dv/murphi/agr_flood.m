const
  NUM_NODES: 4;
  DEPTH: 2;
  MAX_FAULTS: 2;
  MAX_NOTICES: 4;
  MAX_EPOCH: 2;
  MAX_RESENDS: 2;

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

type
  node_t: 0..NUM_NODES-1;
  port_t: 0..1;
  origin_port_t: 0..2;
  notice_t: 1..MAX_NOTICES;
  notice_count_t: 0..MAX_NOTICES;
  epoch_t: 0..MAX_EPOCH;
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
  if e > router[n].pending then
    router[n].pending := e;
  endif;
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

function next_epoch(n: node_t): epoch_t;
begin
  if router[n].pending < MAX_EPOCH then
    return router[n].pending + 1;
  else
    return router[n].pending;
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

    elsif known(n, k) then
      if ACKS & !router[n].declared[p] then
        router[n].ack_owed[p][k] := true;
      endif;
      dequeue(n, p);

    else
      router[n].seen[k] := true;
      if notices[k].epoch > router[n].pending then
        router[n].pending := notices[k].epoch;
      endif;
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
