const
  SPACE: 16;
  HALF: 8;
  WINDOW: 4;
  SLOTS: 5;
  TICKS: 8;
  TICK_HALF: 4;
  LAG: 2;
  TICK_CLOSE: 1;
  PIGGYBACK: 1;
  DATA_DEPTH: 2;
  ACK_DEPTH: 1;
  CLOSE_DEPTH: 2;
  CONTROL_DEPTH: 1;
  IN_TRANSIT: 3;

type
  seq_t: 0..SPACE-1;
  tick_t: 0..TICKS-1;
  slot_t: 0..SLOTS-1;
  bits_t: array [0..WINDOW-2] of boolean;

  slot_state_t: enum { free, parked, queued, sent, releasing };
  slot_rec: record
    state: slot_state_t;
    seq: seq_t;
    tick: tick_t;
    delivered: boolean;
  end;

  data_pos_t: scalarset(DATA_DEPTH);
  data_msg: record
    valid: boolean;
    seq: seq_t;
    tick: tick_t;
  end;

  ack_pos_t: scalarset(ACK_DEPTH);
  ack_msg: record
    valid: boolean;
    ack: seq_t;
  end;

  close_pos_t: scalarset(CLOSE_DEPTH);
  close_msg: record
    valid: boolean;
    tick: tick_t;
    need: seq_t;
  end;

  control_kind_t: enum { sack, nak };
  control_pos_t: scalarset(CONTROL_DEPTH);
  control_msg: record
    valid: boolean;
    kind: control_kind_t;
    base: seq_t;
    bits: bits_t;
    close_ack: tick_t;
  end;

var
  -- sender
  next_seq: seq_t;
  oldest: seq_t;
  tick: tick_t;
  slot: array [slot_t] of slot_rec;
  build_due: boolean;
  close_live: boolean;
  close_tick: tick_t;
  close_need: seq_t;

  -- receiver
  expected: seq_t;
  received: bits_t;
  sack_due: boolean;
  close_ack_due: boolean;
  newest: tick_t;
  need: seq_t;
  closed: tick_t;
  refused_tick: tick_t;
  full: boolean;

  -- channels
  data_link: array [data_pos_t] of data_msg;
  ack_link: array [ack_pos_t] of ack_msg;
  close_link: array [close_pos_t] of close_msg;
  control_link: array [control_pos_t] of control_msg;

function seq_diff(a: seq_t; b: seq_t): seq_t;
begin
  return (a + SPACE - b) % SPACE;
end;

function tick_diff(a: tick_t; b: tick_t): tick_t;
begin
  return (a + TICKS - b) % TICKS;
end;

function tick_newer(a: tick_t; b: tick_t): boolean;
begin
  return tick_diff(a, b) >= 1 & tick_diff(a, b) < TICK_HALF;
end;

function tick_at_least(a: tick_t; b: tick_t): boolean;
begin
  return tick_diff(a, b) < TICK_HALF;
end;

function in_flight(s: seq_t): boolean;
begin
  return seq_diff(s, oldest) < seq_diff(next_seq, oldest);
end;

-- every link together holds a bounded number of messages
function in_transit(): 0..DATA_DEPTH+ACK_DEPTH+CLOSE_DEPTH+CONTROL_DEPTH;
var count: 0..DATA_DEPTH+ACK_DEPTH+CLOSE_DEPTH+CONTROL_DEPTH;
begin
  count := 0;
  for p: data_pos_t do
    if data_link[p].valid then count := count + 1; end;
  end;
  for p: ack_pos_t do
    if ack_link[p].valid then count := count + 1; end;
  end;
  for p: close_pos_t do
    if close_link[p].valid then count := count + 1; end;
  end;
  for p: control_pos_t do
    if control_link[p].valid then count := count + 1; end;
  end;
  return count;
end;

procedure free_slot(i: slot_t);
begin
  undefine slot[i];
  slot[i].state := free;
end;

-- messages older than half the space are assumed gone
procedure age_sequences();
begin
  for p: data_pos_t do
    if data_link[p].valid & seq_diff(next_seq, data_link[p].seq) >= HALF then
      undefine data_link[p];
      data_link[p].valid := false;
    end;
  end;
  for p: ack_pos_t do
    if ack_link[p].valid & seq_diff(next_seq, ack_link[p].ack) >= HALF then
      undefine ack_link[p];
      ack_link[p].valid := false;
    end;
  end;
  for p: control_pos_t do
    if control_link[p].valid & seq_diff(next_seq, control_link[p].base) >= HALF then
      undefine control_link[p];
      control_link[p].valid := false;
    end;
  end;
end;

procedure age_ticks();
begin
  for p: close_pos_t do
    if close_link[p].valid & tick_diff(tick, close_link[p].tick) >= TICK_HALF then
      undefine close_link[p];
      close_link[p].valid := false;
    end;
  end;
  for p: control_pos_t do
    if control_link[p].valid & tick_diff(tick, control_link[p].close_ack) >= TICK_HALF then
      undefine control_link[p];
      control_link[p].valid := false;
    end;
  end;
end;

-- window release
procedure release_parked();
begin
  for i: slot_t do
    if slot[i].state = parked & seq_diff(slot[i].seq, oldest) < WINDOW then
      slot[i].state := queued;
    end;
  end;
end;

procedure take_ack(ack: seq_t);
var step: seq_t;
begin
  step := seq_diff(ack, oldest);
  if step = 0 | step >= HALF then
    return;
  end;
  if step > seq_diff(next_seq, oldest) then
    error "acknowledgment beyond the next sequence";
  end;

  for i: slot_t do
    if slot[i].state != free & slot[i].state != releasing & seq_diff(slot[i].seq, oldest) < step then
      if !slot[i].delivered then
        error "slot acknowledged before its packet was accepted";
      end;
      switch slot[i].state
      case parked:
        error "parked packet acknowledged";
      case sent:
        free_slot(i);
      case queued:
        slot[i].state := releasing;
      end;
    end;
  end;
  oldest := ack;
  release_parked();
end;

procedure take_bitmap(base: seq_t; bits: bits_t);
var s: seq_t;
begin
  for k := 0 to WINDOW-2 do
    if bits[k] then
      s := (base + 1 + k) % SPACE;
      for i: slot_t do
        if slot[i].state != free & slot[i].state != releasing & slot[i].seq = s & in_flight(s) then
          if !slot[i].delivered then
            error "slot acknowledged before its packet was accepted";
          end;
          switch slot[i].state
          case parked:
            error "parked packet acknowledged";
          case sent:
            free_slot(i);
          case queued:
            slot[i].state := releasing;
          end;
        end;
      end;
    end;
  end;
end;

procedure requeue(s: seq_t);
begin
  if !in_flight(s) then
    return;
  end;
  for i: slot_t do
    if slot[i].state != free & slot[i].state != releasing & slot[i].seq = s then
      switch slot[i].state
      case parked:
        error "negative acknowledgment of a parked packet";
      case sent:
        slot[i].state := queued;
      else
      end;
    end;
  end;
end;

procedure take_close_ack(ack: tick_t);
begin
  if close_live & tick_at_least(ack, close_tick) then
    close_live := false;
    undefine close_tick;
    undefine close_need;
  end;
end;

-- receiver
procedure advance();
var carry: boolean;
begin
  carry := true;
  while carry do
    expected := (expected + 1) % SPACE;
    carry := received[0];
    for k := 0 to WINDOW-3 do
      received[k] := received[k+1];
    end;
    received[WINDOW-2] := false;
  end;
  undefine refused_tick;
end;

procedure deliver(s: seq_t; t: tick_t);
var found: boolean;
begin
  found := false;
  for i: slot_t do
    if slot[i].state != free & slot[i].seq = s then
      if slot[i].tick != t then
        error "accepted packet is not the one the sender holds";
      end;
      if slot[i].delivered then
        error "packet accepted twice";
      end;
      slot[i].delivered := true;
      found := true;
    end;
  end;
  if !found | !in_flight(s) then
    error "stale packet accepted as new";
  end;
end;

procedure close_oldest_tick();
begin
  closed := (closed + 1) % TICKS;
  for i: slot_t do
    if slot[i].state != free & !slot[i].delivered & tick_at_least(closed, slot[i].tick) then
      error "tick closed before every packet emitted in it was accepted";
    end;
  end;

  -- keep newest at or above closed, so tick numbers never alias
  if !tick_newer(newest, closed) then
    newest := closed;
    undefine need;
  end;
  full := false;
end;

-- keep slots sorted by sequence with free ones last, so that slot numbers
-- never tell two states apart
function slot_key(i: slot_t): 0..SPACE*TICKS;
begin
  if slot[i].state = free then
    return SPACE * TICKS;
  end;
  return seq_diff(slot[i].seq, oldest) * TICKS + slot[i].tick;
end;

procedure arrange();
var spare: slot_rec;
begin
  for a := 0 to SLOTS-2 do
    for b := 0 to SLOTS-2-a do
      if slot_key(b) > slot_key(b+1) then
        spare := slot[b];
        slot[b] := slot[b+1];
        slot[b+1] := spare;
      end;
    end;
  end;
end;

-- ticks at or behind the closed one behave alike
function settled(t: tick_t): tick_t;
begin
  if t >= TICK_HALF then
    return 0;
  end;
  return t;
end;

-- values that can no longer change an outcome are stored in one form
procedure settle_ticks();
begin
  if !isundefined(refused_tick) & !tick_newer(refused_tick, 1) then
    undefine refused_tick;
  end;
  if !isundefined(need) & seq_diff(expected, need) < HALF then
    need := 0;
  end;
  if close_live & seq_diff(close_need, 0) >= HALF then
    close_need := 0;
  end;
  for p: close_pos_t do
    if close_link[p].valid & close_link[p].need >= HALF then
      close_link[p].need := 0;
    end;
  end;
  for i: slot_t do
    if slot[i].state != free & slot[i].delivered then
      slot[i].tick := 0;
    end;
  end;
  for p: data_pos_t do
    if data_link[p].valid & data_link[p].seq >= HALF then
      data_link[p].tick := 0;
    end;
    for i: slot_t do
      if data_link[p].valid & slot[i].state != free & slot[i].seq = data_link[p].seq & slot[i].delivered then
        data_link[p].tick := 0;
      end;
    end;
  end;
end;

-- store states with the oldest sequence and the closed tick at zero, because
-- only differences matter; called by every rule that moves either
procedure normalize();
var shift: seq_t;
    back: tick_t;
begin
  shift := oldest;
  back := closed;

  next_seq := seq_diff(next_seq, shift);
  oldest := 0;
  tick := tick_diff(tick, back);
  for i: slot_t do
    if slot[i].state != free then
      slot[i].seq := seq_diff(slot[i].seq, shift);
      slot[i].tick := settled(tick_diff(slot[i].tick, back));
      if slot[i].state = releasing then
        slot[i].seq := SPACE - 1;
      end;
    end;
  end;
  if close_live then
    close_tick := tick_diff(close_tick, back);
    close_need := seq_diff(close_need, shift);
  end;

  expected := seq_diff(expected, shift);
  newest := tick_diff(newest, back);
  if !isundefined(need) then
    need := seq_diff(need, shift);
  end;
  closed := 0;
  if !isundefined(refused_tick) then
    refused_tick := tick_diff(refused_tick, back);
  end;

  for p: data_pos_t do
    if data_link[p].valid then
      data_link[p].seq := seq_diff(data_link[p].seq, shift);
      data_link[p].tick := settled(tick_diff(data_link[p].tick, back));
      if data_link[p].seq >= HALF then
        data_link[p].seq := SPACE - 1;
      end;
    end;
  end;
  for p: ack_pos_t do
    if ack_link[p].valid then
      ack_link[p].ack := seq_diff(ack_link[p].ack, shift);
      if ack_link[p].ack = 0 | ack_link[p].ack >= HALF then
        undefine ack_link[p];
        ack_link[p].valid := false;
      end;
    end;
  end;
  for p: close_pos_t do
    if close_link[p].valid then
      close_link[p].tick := settled(tick_diff(close_link[p].tick, back));
      close_link[p].need := seq_diff(close_link[p].need, shift);
      if close_link[p].tick = 0 then
        close_link[p].need := 0;
      end;
    end;
  end;
  for p: control_pos_t do
    if control_link[p].valid then
      control_link[p].base := seq_diff(control_link[p].base, shift);
      if control_link[p].base >= HALF & control_link[p].base < SPACE - WINDOW then
        control_link[p].base := SPACE - WINDOW;
        for k := 0 to WINDOW-2 do
          control_link[p].bits[k] := false;
        end;
      end;
      control_link[p].close_ack := tick_diff(control_link[p].close_ack, back);
    end;
  end;
  settle_ticks();
  arrange();
end;

startstate
begin
  next_seq := 0;
  oldest := 0;
  tick := 1;
  for i: slot_t do
    free_slot(i);
  end;
  build_due := false;
  close_live := false;
  undefine close_tick;
  undefine close_need;

  expected := 0;
  for k := 0 to WINDOW-2 do
    received[k] := false;
  end;
  sack_due := false;
  close_ack_due := false;
  newest := 0;
  undefine need;
  closed := 0;
  undefine refused_tick;
  full := false;

  for p: data_pos_t do
    undefine data_link[p];
    data_link[p].valid := false;
  end;
  for p: ack_pos_t do
    undefine ack_link[p];
    ack_link[p].valid := false;
  end;
  for p: close_pos_t do
    undefine close_link[p];
    close_link[p].valid := false;
  end;
  for p: control_pos_t do
    undefine control_link[p];
    control_link[p].valid := false;
  end;
end;

-- sender rules
ruleset i: slot_t do
  rule "close packet"
    slot[i].state = free
  ==>
  begin
    slot[i].seq := next_seq;
    slot[i].tick := tick;
    slot[i].delivered := false;
    if seq_diff(next_seq, oldest) < WINDOW then
      slot[i].state := queued;
    else
      slot[i].state := parked;
    end;
    next_seq := (next_seq + 1) % SPACE;
    age_sequences();
    arrange();
  end;

  ruleset p: data_pos_t do
    rule "send data"
      slot[i].state = queued & !data_link[p].valid & in_transit() < IN_TRANSIT
    ==>
    begin
      data_link[p].valid := true;
      data_link[p].seq := slot[i].seq;
      data_link[p].tick := slot[i].tick;
      slot[i].state := sent;
    end;

    rule "send acknowledged data"
      slot[i].state = releasing & !data_link[p].valid & in_transit() < IN_TRANSIT
    ==>
    begin
      data_link[p].valid := true;
      data_link[p].seq := slot[i].seq;
      data_link[p].tick := slot[i].tick;
      free_slot(i);
      arrange();
    end;
  endruleset;

  rule "discard acknowledged data"
    slot[i].state = releasing
  ==>
  begin
    free_slot(i);
    arrange();
  end;

  rule "timer expiry"
    slot[i].state = sent & slot[i].seq = oldest
  ==>
  begin
    slot[i].state := queued;
  end;
endruleset;

-- a marker waits until the previous tick-close is built, so the tick-close
-- being re-sent is always the one of the newest ended tick
rule "tick marker"
  TICK_CLOSE = 1 & tick_diff(tick, closed) < LAG & !build_due
==>
begin
  tick := (tick + 1) % TICKS;
  build_due := true;
  age_ticks();
end;

rule "build tick-close"
  build_due
==>
begin
  build_due := false;
  close_live := true;
  close_tick := (tick + TICKS - 1) % TICKS;
  close_need := next_seq;
end;

ruleset p: close_pos_t do
  rule "send tick-close"
    close_live & !close_link[p].valid & in_transit() < IN_TRANSIT
  ==>
  begin
    close_link[p].valid := true;
    close_link[p].tick := close_tick;
    close_link[p].need := close_need;
  end;
endruleset;

ruleset p: ack_pos_t do
  rule "receive piggybacked ack"
    ack_link[p].valid
  ==>
  var ack: seq_t;
  begin
    ack := ack_link[p].ack;
    undefine ack_link[p];
    ack_link[p].valid := false;
    take_ack(ack);
    normalize();
  end;
endruleset;

ruleset p: control_pos_t do
  rule "receive control"
    control_link[p].valid
  ==>
  var message: control_msg;
  begin
    message := control_link[p];
    undefine control_link[p];
    control_link[p].valid := false;

    take_ack(message.base);
    switch message.kind
    case sack:
      take_bitmap(message.base, message.bits);
    case nak:
      requeue(message.base);
      for k := 0 to WINDOW-2 do
        if message.bits[k] then
          requeue((message.base + 1 + k) % SPACE);
        end;
      end;
    end;
    take_close_ack(message.close_ack);
    normalize();
  end;
endruleset;

-- receiver rules
ruleset p: data_pos_t do
  rule "receive data"
    data_link[p].valid
  ==>
  var s: seq_t;
      t: tick_t;
      d: seq_t;
      refuse: boolean;
  begin
    s := data_link[p].seq;
    t := data_link[p].tick;
    undefine data_link[p];
    data_link[p].valid := false;

    d := seq_diff(s, expected);
    refuse := full & tick_newer(t, (closed + 1) % TICKS);
    if d = 0 then
      if refuse then
        refused_tick := t;
      else
        deliver(s, t);
        advance();
        sack_due := true;
      end;
    elsif d < WINDOW then
      if received[d-1] then
        sack_due := true;
      elsif !refuse then
        deliver(s, t);
        received[d-1] := true;
        sack_due := true;
      end;
    elsif seq_diff(expected, s) <= HALF then
      sack_due := true;
    else
      error "data packet beyond the receive window";
    end;
  end;
endruleset;

ruleset p: close_pos_t do
  rule "receive tick-close"
    close_link[p].valid
  ==>
  var t: tick_t;
      close_need_in: seq_t;
  begin
    t := close_link[p].tick;
    close_need_in := close_link[p].need;
    undefine close_link[p];
    close_link[p].valid := false;

    if tick_newer(t, newest) then
      need := close_need_in;
      newest := t;
    end;
    close_ack_due := true;
  end;
endruleset;

rule "close tick"
  (tick_newer(newest, closed) & seq_diff(expected, need) < HALF)
  | (!isundefined(refused_tick) & tick_newer(refused_tick, (closed + 1) % TICKS))
==>
begin
  close_oldest_tick();
  normalize();
end;

rule "reorder buffer fills"
  TICK_CLOSE = 1 & !full
==>
begin
  full := true;
end;

ruleset p: ack_pos_t do
  rule "send piggybacked ack"
    PIGGYBACK = 1 & !ack_link[p].valid & in_transit() < IN_TRANSIT
  ==>
  begin
    ack_link[p].valid := true;
    ack_link[p].ack := expected;
  end;
endruleset;

ruleset p: control_pos_t do
  rule "send sack"
    (sack_due | close_ack_due) & !control_link[p].valid & in_transit() < IN_TRANSIT
  ==>
  begin
    control_link[p].valid := true;
    control_link[p].kind := sack;
    control_link[p].base := expected;
    control_link[p].bits := received;
    control_link[p].close_ack := newest;
    sack_due := false;
    close_ack_due := false;
  end;

  rule "send nak"
    exists k: 0..WINDOW-2 do received[k] endexists & !control_link[p].valid & in_transit() < IN_TRANSIT
  ==>
  var seen: boolean;
  begin
    -- list only the holes below the highest packet received
    seen := false;
    for k := WINDOW-2 to 0 by -1 do
      control_link[p].bits[k] := seen & !received[k];
      seen := seen | received[k];
    end;
    control_link[p].valid := true;
    control_link[p].kind := nak;
    control_link[p].base := expected;
    control_link[p].close_ack := newest;
    close_ack_due := false;
  end;
endruleset;

-- channel faults
ruleset p: data_pos_t do
  rule "lose data"
    data_link[p].valid
  ==>
  begin
    undefine data_link[p];
    data_link[p].valid := false;
  end;

endruleset;

ruleset p: ack_pos_t do
  rule "lose piggybacked ack"
    ack_link[p].valid
  ==>
  begin
    undefine ack_link[p];
    ack_link[p].valid := false;
  end;
endruleset;

ruleset p: close_pos_t do
  rule "lose tick-close"
    close_link[p].valid
  ==>
  begin
    undefine close_link[p];
    close_link[p].valid := false;
  end;

endruleset;

ruleset p: control_pos_t do
  rule "lose control"
    control_link[p].valid
  ==>
  begin
    undefine control_link[p];
    control_link[p].valid := false;
  end;

endruleset;

invariant "stored normalized"
  oldest = 0 & closed = 0;

invariant "oldest unacknowledged packet is held"
  oldest = next_seq
  | exists i: slot_t do slot[i].state != free & slot[i].state != releasing & slot[i].seq = oldest endexists;

invariant "in flight within the window"
  forall i: slot_t do
    (slot[i].state != sent & slot[i].state != queued) | seq_diff(slot[i].seq, oldest) < WINDOW
  endforall;

invariant "receiver never closes an open tick"
  tick_newer(tick, closed);

invariant "receiver within the sender window"
  seq_diff(expected, oldest) <= seq_diff(next_seq, oldest);

liveness "everything acknowledged and every ended tick closed"
  oldest = next_seq & !close_live & !build_due & tick_diff(tick, closed) = 1;
