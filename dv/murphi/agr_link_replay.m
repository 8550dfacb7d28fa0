-- link replay of one direction, at the smallest size where requests collide;
-- words in both directions can arrive corrupted

const
  StoreDepth: 5;     -- retry store entries
  StoreReserved: 2;  -- entries reserved per channel, one whole packet
  PacketFlits: 2;
  SeqSpace: 10;      -- twice the store depth
  BufReserved: 1;    -- receive buffer slots reserved per channel
  BufShared: 0;
  FreedSpace: 2;     -- modulus of the cumulative freed counters, above the frees one word can report
  FlitIds: 2;        -- per-channel flit identity, head then tail
  ForwardDepth: 1;   -- words in flight towards the receiver
  BackwardDepth: 1;  -- words in flight towards the sender
  NumVcs: 2;

type
  vc_t: 0..NumVcs-1;
  seq_t: 0..SeqSpace-1;
  entry_t: 0..StoreDepth-1;
  id_t: 0..FlitIds-1;
  freed_t: 0..FreedSpace-1;
  occ_t: 0..BufReserved+BufShared;
  charge_t: 0..StoreDepth+PacketFlits;
  forward_n_t: 0..ForwardDepth;
  backward_n_t: 0..BackwardDepth;

  slot_t: record
    used: boolean;
    walked: boolean;
    vc: vc_t;
    id: id_t;
    seq: seq_t;
  end;

  -- sender to receiver, seq, vc and id are undefined in idle and bad words
  data_word_t: record
    bad: boolean;
    is_data: boolean;
    seq: seq_t;
    vc: vc_t;
    id: id_t;
  end;

  -- receiver to sender, all fields undefined in a bad word
  ctrl_word_t: record
    bad: boolean;
    ack: seq_t;
    replay_req: boolean;
    freed: array [vc_t] of freed_t;
  end;

var
  -- sender
  next_seq: seq_t;
  ack: seq_t;
  replay: seq_t;            -- next sequence number to resend, next_seq when not replaying
  walk: seq_t;              -- oldest acknowledged flit not yet walked for freeing
  store: array [entry_t] of slot_t;
  charge: array [vc_t] of charge_t;
  open_packet: array [vc_t] of boolean;
  source_id: array [vc_t] of id_t;
  occupancy: array [vc_t] of occ_t;
  freed_seen: array [vc_t] of freed_t;

  -- receiver
  expected: seq_t;
  episode: boolean;
  request_pending: boolean;
  buffer: array [vc_t] of occ_t;
  freed: array [vc_t] of freed_t;
  expected_id: array [vc_t] of id_t;

  -- wires
  forward: array [0..ForwardDepth-1] of data_word_t;
  forward_n: forward_n_t;
  backward: array [0..BackwardDepth-1] of ctrl_word_t;
  backward_n: backward_n_t;

function seq_add(a: seq_t; b: 0..SeqSpace): seq_t;
begin
  return (a + b) % SeqSpace;
end;

function seq_dist(first: seq_t; last: seq_t): seq_t;
begin
  return (last + SeqSpace - first) % SeqSpace;
end;

function is_tail(id: id_t): boolean;
begin
  return id % PacketFlits = PacketFlits - 1;
end;

function shared_in_use(): 0..NumVcs*(BufReserved+BufShared);
var total: 0..NumVcs*(BufReserved+BufShared);
begin
  total := 0;
  for v: vc_t do
    if occupancy[v] > BufReserved then
      total := total + occupancy[v] - BufReserved;
    end;
  end;
  return total;
end;

function store_claimed(): 0..NumVcs*(StoreDepth+PacketFlits);
var total: 0..NumVcs*(StoreDepth+PacketFlits);
begin
  total := 0;
  for v: vc_t do
    if charge[v] > StoreReserved then
      total := total + charge[v];
    else
      total := total + StoreReserved;
    end;
  end;
  return total;
end;

-- a new packet on channel v raises the claim by what exceeds the reserve
function store_ok(v: vc_t): boolean;
var need: 0..StoreDepth+PacketFlits;
begin
  if charge[v] + PacketFlits > StoreReserved then
    if charge[v] > StoreReserved then
      need := PacketFlits;
    else
      need := charge[v] + PacketFlits - StoreReserved;
    end;
  else
    need := 0;
  end;
  return store_claimed() + need <= StoreDepth;
end;

function credit_ok(v: vc_t): boolean;
begin
  return occupancy[v] < BufReserved | shared_in_use() < BufShared;
end;

-- flits of channel v sent and not yet accepted by the receiver
function not_accepted(v: vc_t): 0..StoreDepth;
var total: 0..StoreDepth;
begin
  total := 0;
  for e: entry_t do
    if store[e].used & !store[e].walked & store[e].vc = v
       & seq_dist(seq_add(ack, 1), store[e].seq) >= seq_dist(seq_add(ack, 1), expected)
       & seq_dist(seq_add(ack, 1), store[e].seq) < seq_dist(seq_add(ack, 1), next_seq) then
      total := total + 1;
    end;
  end;
  return total;
end;

function find_entry(s: seq_t): entry_t;
begin
  for e: entry_t do
    if store[e].used & !store[e].walked & store[e].seq = s then
      return e;
    end;
  end;
  error "no store entry holds the sequence number";
  return 0;
end;

procedure send_forward(w: data_word_t);
begin
  forward[forward_n] := w;
  forward_n := forward_n + 1;
end;

procedure send_backward(w: ctrl_word_t);
begin
  backward[backward_n] := w;
  backward_n := backward_n + 1;
end;

procedure pop_forward();
var i: 0..ForwardDepth;
begin
  i := 0;
  while i + 1 < ForwardDepth do
    forward[i] := forward[i+1];
    i := i + 1;
  end;
  undefine forward[ForwardDepth-1];
  forward_n := forward_n - 1;
end;

procedure pop_backward();
var i: 0..BackwardDepth;
begin
  i := 0;
  while i + 1 < BackwardDepth do
    backward[i] := backward[i+1];
    i := i + 1;
  end;
  undefine backward[BackwardDepth-1];
  backward_n := backward_n - 1;
end;

procedure corrupt(var w: data_word_t);
begin
  undefine w;
  w.bad := true;
end;

startstate
begin
  next_seq := 0;
  ack := SeqSpace - 1;
  replay := 0;
  walk := 0;
  for e: entry_t do
    undefine store[e];
    store[e].used := false;
  end;
  for v: vc_t do
    charge[v] := 0;
    open_packet[v] := false;
    source_id[v] := 0;
    occupancy[v] := 0;
    freed_seen[v] := 0;
    buffer[v] := 0;
    freed[v] := 0;
    expected_id[v] := 0;
  end;
  expected := 0;
  episode := false;
  request_pending := false;
  undefine forward;
  forward_n := 0;
  undefine backward;
  backward_n := 0;
end;

-- sender: new flit, good or corrupted on the wire
ruleset v: vc_t; bad: boolean do
  rule "send new flit"
    forward_n < ForwardDepth & replay = next_seq & credit_ok(v)
    & (open_packet[v] | store_ok(v))
  ==>
  var e: entry_t; found: boolean; w: data_word_t;
  begin
    found := false;
    for i: entry_t do
      if !found & !store[i].used then
        e := i;
        found := true;
      end;
    end;
    assert found "retry store overflow";

    store[e].used := true;
    store[e].walked := false;
    store[e].vc := v;
    store[e].id := source_id[v];
    store[e].seq := next_seq;

    if !open_packet[v] then
      charge[v] := charge[v] + PacketFlits;
      open_packet[v] := true;
    end;
    if is_tail(source_id[v]) then
      open_packet[v] := false;
    end;

    occupancy[v] := occupancy[v] + 1;

    w.bad := false;
    w.is_data := true;
    w.seq := next_seq;
    w.vc := v;
    w.id := source_id[v];
    if bad then
      corrupt(w);
    end;
    send_forward(w);

    source_id[v] := (source_id[v] + 1) % FlitIds;
    next_seq := seq_add(next_seq, 1);
    replay := next_seq;
  end;
end;

-- sender: resend from the store
ruleset bad: boolean do
  rule "resend flit"
    forward_n < ForwardDepth & replay != next_seq
  ==>
  var e: entry_t; w: data_word_t;
  begin
    e := find_entry(replay);
    w.bad := false;
    w.is_data := true;
    w.seq := replay;
    w.vc := store[e].vc;
    w.id := store[e].id;
    if bad then
      corrupt(w);
    end;
    send_forward(w);
    replay := seq_add(replay, 1);
  end;
end;

-- sender: idle word on an empty wire, corrupted, since a good one carries
-- nothing for this direction
rule "send corrupted idle word"
  forward_n = 0
==>
var w: data_word_t;
begin
  corrupt(w);
  send_forward(w);
end;

-- sender: acknowledgment time-out with unacknowledged flits
rule "ack time-out"
  seq_add(ack, 1) != next_seq
==>
begin
  replay := seq_add(ack, 1);
end;

-- sender: walk one acknowledged flit, free the packet at its tail
rule "walk acknowledged flit"
  walk != seq_add(ack, 1)
==>
var e: entry_t; v: vc_t; tail: boolean;
begin
  e := find_entry(walk);
  v := store[e].vc;
  store[e].walked := true;
  tail := is_tail(store[e].id);
  undefine store[e].seq;
  undefine store[e].id;
  if tail then
    for i: entry_t do
      if store[i].used & store[i].walked & store[i].vc = v then
        undefine store[i];
        store[i].used := false;
        charge[v] := charge[v] - 1;
      end;
    end;
  end;
  walk := seq_add(walk, 1);
end;

-- sender: control word from the receiver
rule "take control word"
  backward_n > 0
==>
var w: ctrl_word_t; d: freed_t;
begin
  w := backward[0];
  pop_backward();
  if !w.bad then
    assert seq_dist(ack, w.ack) <= seq_dist(ack, seq_add(next_seq, SeqSpace - 1))
      "acknowledgment outside the window";
    ack := w.ack;

    -- a resend in progress skips what the word acknowledges
    if seq_dist(seq_add(ack, 1), replay) > seq_dist(seq_add(ack, 1), next_seq) then
      replay := seq_add(ack, 1);
    end;

    for v: vc_t do
      d := (w.freed[v] + FreedSpace - freed_seen[v]) % FreedSpace;
      assert d <= occupancy[v] "credit invented";
      occupancy[v] := occupancy[v] - d;
      freed_seen[v] := w.freed[v];
    end;

    if w.replay_req then
      replay := seq_add(ack, 1);
    end;
  end;
end;

-- receiver: word from the sender
rule "take data word"
  forward_n > 0
==>
var w: data_word_t; d: seq_t; total: 0..NumVcs*(BufReserved+BufShared);
begin
  w := forward[0];
  pop_forward();
  if w.bad then
    if !episode then
      episode := true;
      request_pending := true;
    end;
  elsif w.is_data then
    d := seq_dist(expected, w.seq);
    if d = 0 then
      assert w.id = expected_id[w.vc] "flit out of order, lost or duplicated";
      total := 0;
      for v: vc_t do
        if buffer[v] > BufReserved then
          total := total + buffer[v] - BufReserved;
        end;
      end;
      assert buffer[w.vc] < BufReserved | total < BufShared "receive buffer overflow";
      buffer[w.vc] := buffer[w.vc] + 1;
      expected_id[w.vc] := (expected_id[w.vc] + 1) % FlitIds;
      expected := seq_add(expected, 1);
      episode := false;
      request_pending := false;
    elsif d < SeqSpace / 2 then
      assert d < StoreDepth "sequence number ahead of the window";
      if !episode then
        episode := true;
        request_pending := true;
      end;
    end;
  end;
end;

-- receiver: input unit frees one slot
ruleset v: vc_t do
  rule "free buffer slot"
    buffer[v] > 0
  ==>
  begin
    buffer[v] := buffer[v] - 1;
    freed[v] := (freed[v] + 1) % FreedSpace;
  end;
end;

-- receiver: control word, good or corrupted on the wire
ruleset bad: boolean do
  rule "send control word"
    backward_n < BackwardDepth
  ==>
  var w: ctrl_word_t;
  begin
    if bad then
      undefine w;
      w.bad := true;
    else
      w.bad := false;
      w.ack := seq_add(expected, SeqSpace - 1);
      w.replay_req := request_pending;
      for v: vc_t do
        w.freed[v] := freed[v];
      end;
    end;
    request_pending := false;
    send_backward(w);
  end;
end;

-- store ownership: every sequence number from walk to next_seq has exactly one
-- entry not yet walked, and walked entries wait only for their tail
invariant "store entries match the window"
  forall e: entry_t do
    (store[e].used & !store[e].walked) ->
      seq_dist(walk, store[e].seq) < seq_dist(walk, next_seq)
  end
  & forall s: seq_t do
      seq_dist(walk, s) < seq_dist(walk, next_seq) ->
        exists e: entry_t do store[e].used & !store[e].walked & store[e].seq = s end
    end
  & forall e: entry_t do
      forall f: entry_t do
        (e != f & store[e].used & store[f].used & !store[e].walked & !store[f].walked)
          -> store[e].seq != store[f].seq
      end
    end;

invariant "walk never passes the acknowledgment"
  seq_dist(walk, seq_add(ack, 1)) <= seq_dist(walk, next_seq);

invariant "replay stays inside the unacknowledged flits"
  seq_dist(seq_add(ack, 1), replay) <= seq_dist(seq_add(ack, 1), next_seq);

invariant "store claim within depth"
  store_claimed() <= StoreDepth;

invariant "receiver never ahead of the sender"
  seq_dist(seq_add(ack, 1), expected) <= seq_dist(seq_add(ack, 1), next_seq);

-- credits: the sender's occupancy is what the receiver holds, what is on the
-- way to it, and what it freed without the sender knowing yet
invariant "credits neither lost nor invented"
  forall v: vc_t do
    occupancy[v] =
      buffer[v] + (freed[v] + FreedSpace - freed_seen[v]) % FreedSpace + not_accepted(v)
  end;

-- the receiver can always get round the whole sequence space again
liveness "flits keep arriving (zero)" expected = 0;
liveness "flits keep arriving (one)" expected = 1;
