const
  PACKETS: 2;
  LAST_TICK: 2;
  CAPACITY: 2;
  RESERVE: 1;
  THRESHOLD: 2;
  EXEMPT: 2;
  CHAIN: 0;
  DATA_DEPTH: 1;
  ACK_DEPTH: 1;
  RNR_DEPTH: 1;

type
  seq_t: 0..PACKETS-1;
  count_t: 0..PACKETS;
  tick_t: 0..LAST_TICK+3;

  packet_state_t: enum { unborn, queued, sent, acked };
  packet_rec: record
    state: packet_state_t;
    emit: tick_t;
    bin: tick_t;
    accepted: boolean;
  end;

  data_pos_t: scalarset(DATA_DEPTH);
  data_msg: record
    valid: boolean;
    seq: seq_t;
  end;

  ack_pos_t: scalarset(ACK_DEPTH);
  ack_msg: record
    valid: boolean;
    ack: count_t;
  end;

  rnr_pos_t: scalarset(RNR_DEPTH);
  rnr_msg: record
    valid: boolean;
    release: tick_t;
  end;

var
  -- sender
  tick: tick_t;
  closed_count: count_t;
  packet: array [seq_t] of packet_rec;
  paused: boolean;
  stored_release: tick_t;
  rnr_seen: boolean;

  -- receiver
  expected: count_t;
  release: tick_t;
  rnr_due: boolean;
  ack_due: boolean;

  -- links
  data_link: array [data_pos_t] of data_msg;
  ack_link: array [ack_pos_t] of ack_msg;
  rnr_link: array [rnr_pos_t] of rnr_msg;

-- blocks held in the reorder buffer
function used(): count_t;
var count: count_t;
begin
  count := 0;
  for s: seq_t do
    if packet[s].accepted & packet[s].bin >= release then
      count := count + 1;
    end;
  end;
  return count;
end;

function below_threshold(): boolean;
begin
  return CAPACITY - used() < THRESHOLD;
end;

-- a packet that holds back the next release
function holds_release(s: seq_t): boolean;
begin
  return packet[s].state != unborn & packet[s].emit < release & !packet[s].accepted;
end;

-- the oldest packet not acknowledged
function oldest(): count_t;
var first: count_t;
begin
  first := closed_count;
  for s: seq_t do
    if packet[s].state != unborn & packet[s].state != acked & s < first then
      first := s;
    end;
  end;
  return first;
end;

-- emitted before the newest release tick from an RNR, or with EXEMPT 2 the packet at U
function exempt(s: seq_t): boolean;
begin
  if EXEMPT = 0 | !rnr_seen then
    return false;
  end;
  return packet[s].emit < stored_release | (EXEMPT = 2 & s = oldest());
end;

function may_send(s: seq_t): boolean;
begin
  return !paused | exempt(s);
end;

function rnr_in_flight(): boolean;
begin
  return exists p: rnr_pos_t do rnr_link[p].valid endexists;
end;

procedure take_ack(ack: count_t);
begin
  for s: seq_t do
    if s < ack & packet[s].state != unborn & packet[s].state != acked then
      if !packet[s].accepted then
        error "packet acknowledged before it was accepted";
      end;
      packet[s].state := acked;
    end;
  end;
end;

-- sent and unacknowledged packets go again, oldest first
procedure send_again();
begin
  for s: seq_t do
    if packet[s].state = sent then
      packet[s].state := queued;
    end;
  end;
end;

procedure clear_data(p: data_pos_t);
begin
  undefine data_link[p];
  data_link[p].valid := false;
end;

procedure clear_ack(p: ack_pos_t);
begin
  undefine ack_link[p];
  ack_link[p].valid := false;
end;

procedure clear_rnr(p: rnr_pos_t);
begin
  undefine rnr_link[p];
  rnr_link[p].valid := false;
end;

procedure start();
begin
  tick := 0;
  closed_count := 0;
  for s: seq_t do
    undefine packet[s];
    packet[s].state := unborn;
    packet[s].accepted := false;
  end;
  paused := false;
  undefine stored_release;
  rnr_seen := false;

  expected := 0;
  release := 1;
  rnr_due := false;
  ack_due := false;

  for p: data_pos_t do
    clear_data(p);
  end;
  for p: ack_pos_t do
    clear_ack(p);
  end;
  for p: rnr_pos_t do
    clear_rnr(p);
  end;
end;

startstate
begin
  start();
end;

-- sender rules
-- every packet is closed by the last tick, and ticks go on until every bin is released
rule "tick ends"
  tick < LAST_TICK | (closed_count = PACKETS & tick < LAST_TICK + 2)
==>
begin
  tick := tick + 1;
end;

-- near events go into the next bin, far ones a tick later and hold a block longer
ruleset far: boolean do
  rule "close packet"
    closed_count < PACKETS & tick <= LAST_TICK
  ==>
  begin
    packet[closed_count].state := queued;
    packet[closed_count].emit := tick;
    packet[closed_count].bin := far ? tick + 2 : tick + 1;
    closed_count := closed_count + 1;
  end;
endruleset;

-- sequence order within the stream
ruleset p: data_pos_t do
  rule "send data"
    !data_link[p].valid
    & exists s: seq_t do packet[s].state = queued & may_send(s) endexists
  ==>
  var chosen: count_t;
  begin
    chosen := PACKETS;
    for s: seq_t do
      if chosen = PACKETS & packet[s].state = queued & may_send(s) then
        chosen := s;
      end;
    end;
    data_link[p].valid := true;
    data_link[p].seq := chosen;
    packet[chosen].state := sent;
  end;
endruleset;

-- an expiry while paused sends nothing, unless the packet at U is exempt
rule "timer expiry"
  oldest() < closed_count & packet[oldest()].state = sent & may_send(oldest())
==>
begin
  packet[oldest()].state := queued;
end;

ruleset p: ack_pos_t do
  rule "receive ack"
    ack_link[p].valid
  ==>
  var ack: count_t;
  begin
    ack := ack_link[p].ack;
    clear_ack(p);
    take_ack(ack);
  end;
endruleset;

ruleset p: rnr_pos_t do
  rule "receive rnr"
    rnr_link[p].valid
  ==>
  var raised: boolean;
      older: tick_t;
  begin
    raised := !rnr_seen | rnr_link[p].release > stored_release;
    if rnr_seen then
      older := stored_release;
    else
      older := 0;
    end;
    paused := true;
    if raised then
      stored_release := rnr_link[p].release;
    end;
    rnr_seen := true;
    clear_rnr(p);

    -- only packets that the raise of T made exempt go again, and the packet at U
    for s: seq_t do
      if EXEMPT != 0 & packet[s].state = sent
         & ((raised & packet[s].emit >= older & packet[s].emit < stored_release)
            | (EXEMPT = 2 & s = oldest())) then
        packet[s].state := queued;
      end;
    end;
  end;
endruleset;

-- a pause lasts while the receiver can renew it, with CHAIN 1 or 2 also for as
-- long as the receiver stays below its threshold
rule "pause ends"
  paused
  & (CHAIN != 1 -> !rnr_due & !rnr_in_flight())
  & (CHAIN != 0 -> !below_threshold())
==>
begin
  paused := false;
  send_again();
end;

-- receiver rules
ruleset p: data_pos_t do
  rule "receive data"
    data_link[p].valid
  ==>
  var s: seq_t;
      room: count_t;
  begin
    s := data_link[p].seq;
    clear_data(p);

    if below_threshold() then
      rnr_due := true;
    end;
    room := CAPACITY - used();
    if packet[s].accepted then
      ack_due := true;
    elsif s != expected then
      -- dropped, the model accepts in sequence order only
    elsif room >= 1 + RESERVE | (room >= 1 & packet[s].emit < release) then
      if packet[s].bin < release then
        error "event arrived after its bin was released";
      end;
      packet[s].accepted := true;
      expected := expected + 1;
      ack_due := true;
    else
      rnr_due := true;
    end;
  end;
endruleset;

rule "release tick"
  release <= tick
  & forall s: seq_t do !holds_release(s) endforall
==>
begin
  release := release + 1;
end;

ruleset p: ack_pos_t do
  rule "send ack"
    ack_due & !ack_link[p].valid
  ==>
  begin
    ack_link[p].valid := true;
    ack_link[p].ack := expected;
    ack_due := false;
  end;
endruleset;

ruleset p: rnr_pos_t do
  rule "send rnr"
    (rnr_due | (CHAIN = 1 & below_threshold())) & !rnr_link[p].valid
  ==>
  begin
    rnr_link[p].valid := true;
    rnr_link[p].release := release;
    rnr_due := false;
  end;
endruleset;

-- the run starts again once every tick is released and every packet acknowledged
rule "next run"
  release = LAST_TICK + 3 & closed_count = PACKETS
  & forall s: seq_t do packet[s].state = acked endforall
==>
begin
  start();
end;

-- link faults
ruleset p: data_pos_t do
  rule "lose data"
    data_link[p].valid
  ==>
  begin
    clear_data(p);
  end;
endruleset;

ruleset p: ack_pos_t do
  rule "lose ack"
    ack_link[p].valid
  ==>
  begin
    clear_ack(p);
  end;
endruleset;

ruleset p: rnr_pos_t do
  rule "lose rnr"
    rnr_link[p].valid
  ==>
  begin
    clear_rnr(p);
  end;
endruleset;

invariant "no bin released before its packets are in"
  forall s: seq_t do
    packet[s].state = unborn | packet[s].accepted | packet[s].emit >= release - 1
  endforall;

liveness "every tick released"
  release = LAST_TICK + 3 & forall s: seq_t do packet[s].state = acked endforall;
