const
  STREAMS: 2;
  PACKETS: 2;
  OTHER_PACKETS: 1;
  WINDOW: 2;
  LAST_TICK: 1;
  CAPACITY: 3;
  RESERVE: 1;
  THRESHOLD: 2;
  TC_READ: 0;
  HOLD_EXEMPT: 0;
  LATE_WALK: 0;
  CHAIN: 1;
  FORGET: 1;
  LOSSES: 1;
  LOSE_CONTROL: 0;
  TC_CHECK: 1;

type
  stream_t: 0..STREAMS-1;
  seq_t: 0..PACKETS-1;
  count_t: 0..PACKETS;
  tick_t: 0..LAST_TICK+3;

  packet_state_t: enum { unborn, parked, held, queued, sent, acked };
  packet_rec: record
    state: packet_state_t;
    emit: tick_t;
    bin: tick_t;
    accepted: boolean;
    again: boolean;
  end;

  control_kind_t: enum { sack, nak };
  control_msg: record
    valid: boolean;
    kind: control_kind_t;
    stream: stream_t;
    base: count_t;
    next: boolean;
  end;

  data_msg: record
    valid: boolean;
    stream: stream_t;
    seq: seq_t;
  end;

  rnr_msg: record
    valid: boolean;
    release: tick_t;
  end;

  walk_t: 0..STREAMS;

var
  -- sender
  tick: tick_t;
  closed: array [stream_t] of count_t;
  packet: array [stream_t] of array [seq_t] of packet_rec;
  paused: boolean;
  kept_seen: boolean;
  kept: tick_t;
  walk_next: walk_t;
  walk_raised: boolean;
  walk_older: tick_t;

  -- tick-close, read by the send side and applied at the receiver
  tc_valid: boolean;
  tc_tick: tick_t;
  requirement: array [stream_t] of count_t;

  -- receiver
  release: tick_t;
  refused_valid: array [stream_t] of boolean;
  refused_emit: array [stream_t] of tick_t;
  ack_due: array [stream_t] of boolean;
  nak_due: array [stream_t] of boolean;
  rnr_due: boolean;
  rate_held: boolean;

  -- links, one message each
  data_link: data_msg;
  control_link: control_msg;
  rnr_link: rnr_msg;
  lost: 0..LOSSES;

-- stream 0 closes PACKETS packets, the others OTHER_PACKETS
function limit(s: stream_t): count_t;
begin
  if s = 0 then
    return PACKETS;
  else
    return OTHER_PACKETS;
  end;
end;

-- receiver view of a stream
function expected(s: stream_t): count_t;
var first: count_t;
begin
  first := PACKETS;
  for i: seq_t do
    if first = PACKETS & !packet[s][i].accepted then
      first := i;
    end;
  end;
  return first;
end;

function used(): count_t;
var count: 0..STREAMS*PACKETS;
begin
  count := 0;
  for s: stream_t do
    for i: seq_t do
      if packet[s][i].accepted & packet[s][i].bin >= release then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

function below_threshold(): boolean;
begin
  return CAPACITY - used() < THRESHOLD;
end;

-- sender view of a stream
function oldest(s: stream_t): count_t;
var first: count_t;
begin
  first := closed[s];
  for i: seq_t do
    if first = closed[s] & i < closed[s] & packet[s][i].state != acked then
      first := i;
    end;
  end;
  return first;
end;

function exempt(s: stream_t; i: seq_t): boolean;
begin
  return kept_seen & (packet[s][i].emit < kept | i = oldest(s));
end;

function may_send(s: stream_t; i: seq_t): boolean;
begin
  return !paused | exempt(s, i);
end;

-- held packets wait for a resend unless HOLD_EXEMPT is 0, where an exempt one leaves at once
function sendable(s: stream_t; i: seq_t): boolean;
begin
  return (packet[s][i].state = queued & may_send(s, i))
         | (HOLD_EXEMPT = 0 & packet[s][i].state = held & exempt(s, i));
end;

-- a packet taken into the window goes to the new-data queue or, while paused, is held; with
-- HOLD_EXEMPT 0 a queued packet waits for may_send instead, which is the same rule in one form
procedure enter(s: stream_t; i: seq_t);
begin
  if HOLD_EXEMPT = 1 & paused & !exempt(s, i) then
    packet[s][i].state := held;
  else
    packet[s][i].state := queued;
  end;
end;

procedure unpark(s: stream_t);
begin
  for i: seq_t do
    if packet[s][i].state = parked & i < oldest(s) + WINDOW then
      enter(s, i);
    end;
  end;
end;

-- a resend of a packet that the end of the pause has already sent again is a double send
procedure resend(s: stream_t; i: seq_t; late: boolean);
begin
  if packet[s][i].state = held then
    packet[s][i].state := queued;
  elsif packet[s][i].state = sent then
    if late & packet[s][i].again then
      error "packet sent twice, by the end of a pause and by the walk of an RNR";
    end;
    packet[s][i].state := queued;
    packet[s][i].again := LATE_WALK = 1 & !late;
  end;
end;

-- values that can no longer change an outcome are stored in one form: an acknowledged
-- packet of a released bin, a requirement already met, a refused head too old to close a tick
procedure normalize();
begin
  for s: stream_t do
    if tc_valid & requirement[s] <= expected(s) then
      requirement[s] := 0;
    end;
    if refused_valid[s] & refused_emit[s] + 1 <= release then
      refused_valid[s] := false;
      undefine refused_emit[s];
    end;
    for i: seq_t do
      if packet[s][i].state = acked & packet[s][i].bin < release then
        packet[s][i].emit := 0;
        packet[s][i].bin := 0;
        packet[s][i].again := false;
      end;
    end;
  end;
end;

-- one stream of the resend that an RNR makes
procedure walk_step();
var s: stream_t;
begin
  s := walk_next;
  if paused then
    for i: seq_t do
      if i < closed[s]
         & ((walk_raised & packet[s][i].emit >= walk_older & packet[s][i].emit < kept)
            | i = oldest(s)) then
        resend(s, i, false);
      end;
    end;
  elsif LATE_WALK = 1 then
    for i: seq_t do
      resend(s, i, true);
    end;
  end;
  if walk_next + 1 = STREAMS then
    walk_next := STREAMS;
    walk_raised := false;
    undefine walk_older;
  else
    walk_next := walk_next + 1;
  end;
end;

-- next sequences of the tick-close for the newest ended tick, applied at the receiver
procedure read_tick_close();
begin
  tc_valid := true;
  tc_tick := tick - 1;
  for s: stream_t do
    requirement[s] := 0;
    for i: seq_t do
      if i < closed[s] & (TC_READ = 1 | packet[s][i].emit <= tick - 1) then
        requirement[s] := i + 1;
      end;
    end;
  end;
  normalize();
end;

procedure clear_data();
begin
  undefine data_link;
  data_link.valid := false;
end;

procedure clear_control();
begin
  undefine control_link;
  control_link.valid := false;
end;

procedure clear_rnr();
begin
  undefine rnr_link;
  rnr_link.valid := false;
end;

procedure start();
begin
  tick := 0;
  for s: stream_t do
    closed[s] := 0;
    for i: seq_t do
      undefine packet[s][i];
      packet[s][i].state := unborn;
      packet[s][i].accepted := false;
      packet[s][i].again := false;
    end;
    undefine requirement[s];
    undefine refused_emit[s];
    refused_valid[s] := false;
    ack_due[s] := false;
    nak_due[s] := false;
  end;
  walk_next := STREAMS;
  walk_raised := false;
  undefine walk_older;
  paused := false;
  kept_seen := false;
  undefine kept;
  tc_valid := false;
  undefine tc_tick;

  release := 1;
  rnr_due := false;
  rate_held := false;

  clear_data();
  clear_control();
  clear_rnr();
  lost := 0;
end;

startstate
begin
  start();
end;

-- sender rules
rule "tick ends"
  tick < LAST_TICK | (forall s: stream_t do closed[s] = limit(s) endforall & tick < LAST_TICK + 2)
==>
begin
  tick := tick + 1;
  if TC_READ = 0 then
    read_tick_close();
  end;
end;

-- stream 0 has its events in the next bin, the others a bin later, so they hold blocks longer
ruleset s: stream_t do
  rule "close packet"
    closed[s] < limit(s) & tick <= LAST_TICK
  ==>
  var i: seq_t;
  begin
    i := closed[s];
    packet[s][i].emit := tick;
    packet[s][i].bin := s = 0 ? tick + 1 : tick + 2;
    closed[s] := closed[s] + 1;
    if i < oldest(s) + WINDOW then
      enter(s, i);
    else
      packet[s][i].state := parked;
    end;
  end;
endruleset;

-- with TC_READ 1 the read of the newest ended tick can come after closes of the tick that
-- began, with TC_READ 0 it is taken at the marker
rule "read tick-close"
  TC_READ = 1 & tick >= 1 & (!tc_valid | tc_tick < tick - 1)
==>
begin
  read_tick_close();
end;

-- lowest sequence first within a stream
ruleset s: stream_t do
  rule "send data"
    !data_link.valid & exists i: seq_t do sendable(s, i) endexists
  ==>
  var chosen: count_t;
  begin
    chosen := PACKETS;
    for i: seq_t do
      if chosen = PACKETS & sendable(s, i) then
        chosen := i;
      end;
    end;
    data_link.valid := true;
    data_link.stream := s;
    data_link.seq := chosen;
    packet[s][chosen].state := sent;
  end;
endruleset;

-- the packet at U is exempt once an RNR is kept, so an expiry in a pause sends it
ruleset s: stream_t do
  rule "timer expiry"
    oldest(s) < closed[s] & packet[s][oldest(s)].state = sent & may_send(s, oldest(s))
  ==>
  begin
    packet[s][oldest(s)].state := queued;
  end;
endruleset;

rule "receive control"
  control_link.valid
==>
var s: stream_t;
    base: count_t;
begin
  s := control_link.stream;
  base := control_link.base;
  if base > closed[s] then
    error "acknowledgment beyond the next sequence";
  end;
  if control_link.kind = sack then
    for i: seq_t do
      if (i < base | (i = base + 1 & control_link.next)) & packet[s][i].state != acked then
        if !packet[s][i].accepted then
          error "packet acknowledged before it was accepted";
        end;
        packet[s][i].state := acked;
      end;
    end;
    unpark(s);
    normalize();
  else
    if base = closed[s] | packet[s][base].state = parked then
      error "NAK of a packet that was never sent";
    end;
    if packet[s][base].state = sent & may_send(s, base) then
      packet[s][base].state := queued;
    end;
  end;
  clear_control();
end;

rule "receive rnr"
  rnr_link.valid
==>
var raised: boolean;
begin
  if rnr_link.release > tick + 1 then
    error "RNR with a release tick the receiver cannot have reached";
  end;
  raised := !kept_seen | rnr_link.release > kept;

  -- a walk still running starts again, and keeps the older T of a raise
  if raised & !walk_raised then
    walk_raised := true;
    if kept_seen then
      walk_older := kept;
    else
      walk_older := 0;
    end;
  end;
  walk_next := 0;
  if raised then
    kept := rnr_link.release;
  end;
  kept_seen := true;
  paused := true;
  clear_rnr();

  -- new data not yet chosen waits, the marks of the last end of a pause are spent
  for s: stream_t do
    for i: seq_t do
      packet[s][i].again := false;
      if HOLD_EXEMPT = 1 & packet[s][i].state = queued & !exempt(s, i) then
        packet[s][i].state := held;
      end;
    end;
  end;

  -- with LATE_WALK 0 the walk is taken at once, as a late one does nothing more
  if LATE_WALK = 0 then
    while walk_next < STREAMS do
      walk_step();
    end;
  end;
end;

-- the walk of an RNR reaches one stream at a time
rule "rnr walk"
  walk_next < STREAMS
==>
begin
  walk_step();
end;

-- the pause runs out once no RNR is in flight and the receiver may send none yet; with
-- CHAIN 1 other streams renew it while the receiver is below its threshold
rule "pause ends"
  paused & !rnr_link.valid & !rate_held & (CHAIN = 0 | !below_threshold())
==>
begin
  paused := false;
  for s: stream_t do
    for i: seq_t do
      resend(s, i, false);
    end;
  end;
end;

rule "forget release tick"
  FORGET = 1 & !paused & kept_seen
==>
begin
  kept_seen := false;
  undefine kept;
end;

-- receiver rules
rule "receive data"
  data_link.valid
==>
var s: stream_t;
    i: seq_t;
    first: count_t;
    room: 0..CAPACITY;
begin
  s := data_link.stream;
  i := data_link.seq;
  clear_data();
  first := expected(s);
  if packet[s][i].state = unborn | packet[s][i].state = parked then
    error "data packet that was never sent";
  end;

  if below_threshold() then
    rnr_due := true;
  end;
  room := CAPACITY - used();
  if packet[s][i].accepted then
    ack_due[s] := true;
  elsif room >= 1 + RESERVE | (room >= 1 & packet[s][i].emit < release) then
    if packet[s][i].bin < release then
      error "event arrived after its bin was released";
    end;
    packet[s][i].accepted := true;
    ack_due[s] := true;
    if i > first then
      nak_due[s] := true;
    end;
    if expected(s) != first then
      refused_valid[s] := false;
      undefine refused_emit[s];
      nak_due[s] := false;
    end;
  else
    rnr_due := true;
    if i = first then
      refused_valid[s] := true;
      refused_emit[s] := packet[s][i].emit;
    end;
  end;
  normalize();
end;

-- a stream has closed tick t when every required packet is in or its head was refused
-- with a later emit tick
function stream_closed(s: stream_t; t: tick_t): boolean;
begin
  return expected(s) >= requirement[s]
         | (refused_valid[s] & refused_emit[s] > t);
end;

rule "release tick"
  release <= tick & tc_valid & tc_tick + 1 >= release
  & forall s: stream_t do stream_closed(s, release - 1) endforall
==>
begin
  release := release + 1;
  normalize();
end;

ruleset s: stream_t do
  rule "send sack"
    ack_due[s] & !control_link.valid
  ==>
  begin
    control_link.valid := true;
    control_link.kind := sack;
    control_link.stream := s;
    control_link.base := expected(s);
    control_link.next := expected(s) + 1 < PACKETS & packet[s][expected(s) + 1].accepted;
    ack_due[s] := false;
  end;

  rule "send nak"
    nak_due[s] & !control_link.valid
  ==>
  begin
    control_link.valid := true;
    control_link.kind := nak;
    control_link.stream := s;
    control_link.base := expected(s);
    control_link.next := false;
    nak_due[s] := false;
  end;
endruleset;

-- one RNR per pause length, a cause seen meanwhile is answered when the time ends; with
-- CHAIN 1 the packets of other streams give a cause whenever fewer than the threshold are free
rule "send rnr"
  (rnr_due | (CHAIN = 1 & below_threshold())) & !rate_held & !rnr_link.valid
==>
begin
  rnr_link.valid := true;
  rnr_link.release := release;
  rnr_due := false;
  rate_held := true;
end;

rule "rnr time ends"
  rate_held
==>
begin
  rate_held := false;
end;

rule "next run"
  release = LAST_TICK + 3
  & forall s: stream_t do forall i: seq_t do
      i >= limit(s) | packet[s][i].state = acked endforall endforall
==>
begin
  start();
end;

-- link faults, at most LOSSES in a run, acknowledgments and RNRs only with LOSE_CONTROL 1
rule "lose data"
  data_link.valid & lost < LOSSES
==>
begin
  clear_data();
  lost := lost + 1;
end;

rule "lose control"
  LOSE_CONTROL = 1 & control_link.valid & lost < LOSSES
==>
begin
  clear_control();
  lost := lost + 1;
end;

rule "lose rnr"
  LOSE_CONTROL = 1 & rnr_link.valid & lost < LOSSES
==>
begin
  clear_rnr();
  lost := lost + 1;
end;

invariant "no bin released before its packets are in"
  forall s: stream_t do forall i: seq_t do
    packet[s][i].state = unborn | packet[s][i].accepted | packet[s][i].emit >= release - 1
  endforall endforall;

liveness "every tick released"
  release = LAST_TICK + 3
  & forall s: stream_t do forall i: seq_t do
      i >= limit(s) | packet[s][i].state = acked endforall endforall;

-- the tick-close for t lists the next sequences as of its marker
invariant "tick-close requires only packets of its tick or earlier"
  (TC_CHECK = 1 & tc_valid) -> forall s: stream_t do forall i: seq_t do
    i >= requirement[s] | packet[s][i].emit <= tc_tick
  endforall endforall;
