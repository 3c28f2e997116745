const
  CONTEXTS: 2;
  RX_SPACE: 4;
  STREAMS: 2;
  TX_SPACE: 16;
  TX_HALF: 8;
  QUEUE_DEPTH: 2;

type
  part_t: enum { receive_part, send_part };

  context_t: 0..CONTEXTS-1;
  rx_seq_t: 0..RX_SPACE-1;
  need_t: 0..1;
  context_rec: record
    expected: rx_seq_t;
    next_received: boolean;
    need: need_t;
  end;

  rx_kind_t: enum { data_op, need_op, sack_op };
  rx_stage: record
    valid: boolean;
    kind: rx_kind_t;
    context: context_t;
    seq: rx_seq_t;
    need: need_t;
    word: context_rec;
    expect: context_rec;
  end;

  stream_t: 0..STREAMS-1;
  tx_seq_t: 0..TX_SPACE-1;
  tx_kind_t: enum { close_op, marker_op, read_op };
  tx_stage: record
    valid: boolean;
    kind: tx_kind_t;
    stream: stream_t;
    word: tx_seq_t;
    expect: tx_seq_t;
  end;
  queue_entry: record
    kind: tx_kind_t;
    stream: stream_t;
  end;

var
  part: part_t;

  -- receive contexts
  rx_ram: array [context_t] of context_rec;
  rx_shadow: array [context_t] of context_rec;
  sack_due: array [context_t] of boolean;
  unreported: array [context_t] of boolean;
  rx_s1: rx_stage;
  rx_s2: rx_stage;
  rx_s3: rx_stage;

  -- send contexts and close queue
  tx_ram: array [stream_t] of tx_seq_t;
  tx_shadow: array [stream_t] of tx_seq_t;
  queue: array [0..QUEUE_DEPTH-1] of queue_entry;
  queue_count: 0..QUEUE_DEPTH;
  build_active: boolean;
  to_read: array [stream_t] of boolean;
  bound: array [stream_t] of tx_seq_t;
  tx_s1: tx_stage;
  tx_s2: tx_stage;
  tx_s3: tx_stage;

function rx_diff(a: rx_seq_t; b: rx_seq_t): rx_seq_t;
begin
  return (a + RX_SPACE - b) % RX_SPACE;
end;

function tx_diff(a: tx_seq_t; b: tx_seq_t): tx_seq_t;
begin
  return (a + TX_SPACE - b) % TX_SPACE;
end;

-- data packet decision and update
function rx_modify(word: context_rec; kind: rx_kind_t; seq: rx_seq_t; need: need_t): context_rec;
var result: context_rec;
    d: rx_seq_t;
begin
  result := word;
  switch kind
  case data_op:
    d := rx_diff(seq, word.expected);
    if d = 0 then
      result.expected := (word.expected + 1) % RX_SPACE;
      if word.next_received then
        result.expected := (word.expected + 2) % RX_SPACE;
      end;
      result.next_received := false;
    elsif d = 1 then
      result.next_received := true;
    end;
  case need_op:
    result.need := need;
  case sack_op:
  end;
  return result;
end;

procedure rx_clear(var stage: rx_stage);
begin
  undefine stage;
  stage.valid := false;
end;

procedure tx_clear(var stage: tx_stage);
begin
  undefine stage;
  stage.valid := false;
end;

-- store each context with its sequential copy at expected sequence zero, and
-- each stream with its sequential copy at zero, because only differences matter
procedure rx_shift_stage(var stage: rx_stage; c: context_t; offset: rx_seq_t);
begin
  if stage.valid & stage.context = c then
    if stage.kind = data_op then
      stage.seq := rx_diff(stage.seq, offset);
    end;
    if !isundefined(stage.word.expected) then
      stage.word.expected := rx_diff(stage.word.expected, offset);
    end;
    if !isundefined(stage.expect.expected) then
      stage.expect.expected := rx_diff(stage.expect.expected, offset);
    end;
  end;
end;

procedure rx_normalize();
var offset: rx_seq_t;
begin
  for c: context_t do
    offset := rx_shadow[c].expected;
    rx_shadow[c].expected := 0;
    rx_ram[c].expected := rx_diff(rx_ram[c].expected, offset);
    rx_shift_stage(rx_s1, c, offset);
    rx_shift_stage(rx_s2, c, offset);
    rx_shift_stage(rx_s3, c, offset);
  end;
end;

procedure tx_shift_stage(var stage: tx_stage; s: stream_t; offset: tx_seq_t);
begin
  if stage.valid & stage.kind != marker_op & stage.stream = s then
    if !isundefined(stage.word) then
      stage.word := tx_diff(stage.word, offset);
    end;
    stage.expect := tx_diff(stage.expect, offset);
  end;
end;

procedure tx_normalize();
var offset: tx_seq_t;
    reading: boolean;
begin
  reading := build_active
    | (tx_s1.valid & tx_s1.kind != close_op)
    | (tx_s2.valid & tx_s2.kind != close_op)
    | (tx_s3.valid & tx_s3.kind = marker_op);
  if !reading then
    undefine bound;
  end;
  for s: stream_t do
    offset := tx_shadow[s];
    tx_shadow[s] := 0;
    tx_ram[s] := tx_diff(tx_ram[s], offset);
    if reading then
      bound[s] := tx_diff(bound[s], offset);
    end;
    tx_shift_stage(tx_s1, s, offset);
    tx_shift_stage(tx_s2, s, offset);
    tx_shift_stage(tx_s3, s, offset);
  end;
end;

-- one receive clock
procedure rx_clock(issue: rx_stage);
var result: context_rec;
    read: context_rec;
    next_s1: rx_stage;
begin
  -- stage 2 modify, checked against the sequential copy
  if rx_s2.valid then
    result := rx_modify(rx_s2.word, rx_s2.kind, rx_s2.seq, rx_s2.need);
    if result != rx_s2.expect then
      error "receive operation missed an older result";
    end;
  end;

  -- stage 1 read with forwarding, stage 2 has priority over stage 3
  if rx_s1.valid then
    read := rx_ram[rx_s1.context];
    if rx_s3.valid & rx_s3.context = rx_s1.context then
      read := rx_s3.word;
    end;
    if rx_s2.valid & rx_s2.context = rx_s1.context then
      read := result;
    end;
  end;

  -- stage 3 write and sack-due set
  if rx_s3.valid then
    if rx_s3.kind != sack_op then
      rx_ram[rx_s3.context] := rx_s3.word;
    end;
    if rx_s3.kind = data_op then
      sack_due[rx_s3.context] := true;
    end;
  end;

  -- advance
  rx_s3 := rx_s2;
  if rx_s2.valid then
    rx_s3.word := result;
  end;
  rx_s2 := rx_s1;
  if rx_s1.valid then
    rx_s2.word := read;
  end;
  next_s1 := issue;

  -- issue into the sequential copy
  if next_s1.valid then
    next_s1.expect := rx_modify(rx_shadow[next_s1.context], next_s1.kind, next_s1.seq, next_s1.need);
    if next_s1.kind = sack_op then
      sack_due[next_s1.context] := false;
      unreported[next_s1.context] := false;
    elsif next_s1.kind = data_op then
      unreported[next_s1.context] := true;
    end;
    rx_shadow[next_s1.context] := next_s1.expect;
  end;
  rx_s1 := next_s1;
  rx_normalize();
end;

-- one send clock
procedure tx_clock(issue: tx_stage; from_queue: boolean);
var result: tx_seq_t;
    read: tx_seq_t;
    next_s1: tx_stage;
begin
  -- stage 2 modify
  if tx_s2.valid & tx_s2.kind != marker_op then
    result := tx_s2.word;
    if tx_s2.kind = close_op then
      result := (tx_s2.word + 1) % TX_SPACE;
    end;
    if tx_s2.word != tx_s2.expect then
      error "send operation missed an older result";
    end;
    if tx_s2.kind = read_op & tx_diff(tx_s2.word, bound[tx_s2.stream]) >= TX_HALF then
      error "tick-close lists a sequence below a packet closed before the marker";
    end;
  end;

  -- stage 1 read with forwarding
  if tx_s1.valid & tx_s1.kind != marker_op then
    read := tx_ram[tx_s1.stream];
    if tx_s3.valid & tx_s3.kind = close_op & tx_s3.stream = tx_s1.stream then
      read := tx_s3.word;
    end;
    if tx_s2.valid & tx_s2.kind = close_op & tx_s2.stream = tx_s1.stream then
      read := result;
    end;
  end;

  -- stage 3 write, marker leaves and starts the tick-close build
  if tx_s3.valid then
    switch tx_s3.kind
    case close_op:
      tx_ram[tx_s3.stream] := tx_s3.word;
    case marker_op:
      build_active := true;
      for s: stream_t do
        to_read[s] := true;
      end;
    case read_op:
    end;
  end;

  -- advance
  tx_s3 := tx_s2;
  if tx_s2.valid & tx_s2.kind != marker_op then
    tx_s3.word := result;
  end;
  tx_s2 := tx_s1;
  if tx_s1.valid & tx_s1.kind != marker_op then
    tx_s2.word := read;
  end;
  next_s1 := issue;

  if from_queue then
    for k := 0 to QUEUE_DEPTH-2 do
      queue[k] := queue[k+1];
    end;
    undefine queue[QUEUE_DEPTH-1];
    queue_count := queue_count - 1;
  end;

  -- issue into the sequential copy
  if next_s1.valid then
    if next_s1.kind != marker_op then
      next_s1.expect := tx_shadow[next_s1.stream];
    end;
    switch next_s1.kind
    case close_op:
      tx_shadow[next_s1.stream] := (tx_shadow[next_s1.stream] + 1) % TX_SPACE;
    case marker_op:
      bound := tx_shadow;
    case read_op:
      to_read[next_s1.stream] := false;
    end;
  end;
  tx_s1 := next_s1;

  if build_active & forall s: stream_t do !to_read[s] endforall then
    build_active := false;
  end;
  tx_normalize();
end;

startstate "receive contexts"
begin
  part := receive_part;
  for c: context_t do
    rx_ram[c].expected := 0;
    rx_ram[c].next_received := false;
    rx_ram[c].need := 0;
    sack_due[c] := false;
    unreported[c] := false;
  end;
  rx_shadow := rx_ram;
  rx_clear(rx_s1);
  rx_clear(rx_s2);
  rx_clear(rx_s3);

  undefine tx_ram;
  undefine tx_shadow;
  undefine queue;
  undefine queue_count;
  undefine build_active;
  undefine to_read;
  undefine bound;
  undefine tx_s1;
  undefine tx_s2;
  undefine tx_s3;
end;

startstate "send contexts"
begin
  part := send_part;
  undefine rx_ram;
  undefine rx_shadow;
  undefine sack_due;
  undefine unreported;
  undefine rx_s1;
  undefine rx_s2;
  undefine rx_s3;

  for s: stream_t do
    tx_ram[s] := 0;
    to_read[s] := false;
  end;
  tx_shadow := tx_ram;
  undefine bound;
  undefine queue;
  queue_count := 0;
  build_active := false;
  tx_clear(tx_s1);
  tx_clear(tx_s2);
  tx_clear(tx_s3);
end;

-- receive side
rule "receive bubble"
  part = receive_part
==>
var issue: rx_stage;
begin
  rx_clear(issue);
  rx_clock(issue);
end;

ruleset c: context_t; s: rx_seq_t do
  rule "receive data packet"
    part = receive_part
  ==>
  var issue: rx_stage;
  begin
    rx_clear(issue);
    issue.valid := true;
    issue.kind := data_op;
    issue.context := c;
    issue.seq := s;
    rx_clock(issue);
  end;
endruleset;

ruleset c: context_t; n: need_t do
  rule "write tick-close requirement"
    part = receive_part
  ==>
  var issue: rx_stage;
  begin
    rx_clear(issue);
    issue.valid := true;
    issue.kind := need_op;
    issue.context := c;
    issue.need := n;
    rx_clock(issue);
  end;
endruleset;

ruleset c: context_t do
  rule "build sack"
    part = receive_part & sack_due[c]
  ==>
  var issue: rx_stage;
  begin
    rx_clear(issue);
    issue.valid := true;
    issue.kind := sack_op;
    issue.context := c;
    rx_clock(issue);
  end;
endruleset;

-- send side
ruleset s: stream_t do
  rule "close packet into queue"
    part = send_part & queue_count < QUEUE_DEPTH
  ==>
  begin
    queue[queue_count].kind := close_op;
    queue[queue_count].stream := s;
    queue_count := queue_count + 1;
  end;
endruleset;

rule "tick marker into queue"
  part = send_part & queue_count < QUEUE_DEPTH
==>
begin
  queue[queue_count].kind := marker_op;
  undefine queue[queue_count].stream;
  queue_count := queue_count + 1;
end;

rule "send bubble"
  part = send_part
==>
var issue: tx_stage;
begin
  tx_clear(issue);
  tx_clock(issue, false);
end;

-- tick-close reads go ahead of the close queue, so a build ends within a few
-- cycles and a marker never finds the previous build still running
rule "issue from close queue"
  part = send_part & queue_count > 0 & !build_active
==>
var issue: tx_stage;
begin
  tx_clear(issue);
  issue.valid := true;
  issue.kind := queue[0].kind;
  if queue[0].kind = close_op then
    issue.stream := queue[0].stream;
  end;
  tx_clock(issue, true);
end;

ruleset s: stream_t do
  rule "issue tick-close read"
    part = send_part & build_active & to_read[s]
  ==>
  var issue: tx_stage;
  begin
    tx_clear(issue);
    issue.valid := true;
    issue.kind := read_op;
    issue.stream := s;
    tx_clock(issue, false);
  end;
endruleset;

invariant "sack-due never lost"
  part != receive_part
  | forall c: context_t do
      !unreported[c] | sack_due[c]
      | (rx_s1.valid & rx_s1.context = c & rx_s1.kind = data_op)
      | (rx_s2.valid & rx_s2.context = c & rx_s2.kind = data_op)
      | (rx_s3.valid & rx_s3.context = c & rx_s3.kind = data_op)
    endforall;

invariant "receive contexts match when idle"
  part != receive_part
  | rx_s1.valid | rx_s2.valid | rx_s3.valid
  | rx_ram = rx_shadow;

invariant "send contexts match when idle"
  part != send_part
  | tx_s1.valid | tx_s2.valid | tx_s3.valid
  | tx_ram = tx_shadow;
