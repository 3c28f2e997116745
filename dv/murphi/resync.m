const
  EPOCHS: 4;
  IDS: 3;
  RESETS: 2;
  NET: 3;
  RUNS: 8;
  -- 1: no packet outlives a reset, as the specification assumes; 0: data packets can;
  -- 2: only side 1 is reset after boot, and a data packet sent for the receiver's current run
  -- outlives the next reset of its sender but no later one
  FLUSH: 1;

type
  side_t: 0..1;
  epoch_t: 0..EPOCHS-1;
  id_t: 0..IDS-1;
  run_t: 0..RUNS;
  gen_t: 0..RESETS;
  kind_t: enum { rs_req, rs_ack, rs_conf, data };

  msg_t: record
    valid: boolean;
    kind: kind_t;
    src: side_t;
    id: id_t;
    epoch: epoch_t;
    kept: boolean;
    -- ghost fields: the run of the sender, the peer run a data packet was sent for, the reset
    -- a request stands for
    run: run_t;
    peer_run: run_t;
    gen: gen_t;
  end;
  pos_t: scalarset(NET);

  side_rec: record
    reset_id: id_t;
    epoch_reg: epoch_t;
    kept: boolean;
    fresh: boolean;
    epoch: epoch_t;
    open: boolean;
    awaiting: boolean;
    await_id: id_t;
    await_epoch: epoch_t;
    waiting_peer: boolean;
    answered: boolean;
    last_valid: boolean;
    last_id: id_t;
    before_valid: boolean;
    before_id: id_t;
    -- ghost fields: own run (new at every reset and restart), the peer run last synced with,
    -- resets of this side, the peer reset last restarted for
    run: run_t;
    peer_run: run_t;
    gen: gen_t;
    served_valid: boolean;
    served: gen_t;
  end;

var
  side: array [side_t] of side_rec;
  net: array [pos_t] of msg_t;
  resets: 0..RESETS;
  runs: run_t;

function other(s: side_t): side_t;
begin
  if s = 0 then return 1; else return 0; endif;
end;

function is_up(s: side_t): boolean;
begin
  return !side[s].open & !side[s].awaiting & !side[s].waiting_peer;
end;

function room(): boolean;
begin
  for p: pos_t do
    if !net[p].valid then return true; endif;
  endfor;
  return false;
end;

procedure drop_message(p: pos_t);
begin
  undefine net[p];
  net[p].valid := false;
end;

-- a message that finds the network full is lost
procedure post(m: msg_t);
var done: boolean;
begin
  done := false;
  for p: pos_t do
    if !done & !net[p].valid then
      done := true;
      net[p] := m;
      net[p].valid := true;
    endif;
  endfor;
end;

procedure handshake(kind: kind_t; s: side_t; id: id_t; epoch: epoch_t; gen: gen_t);
var m: msg_t;
begin
  undefine m;
  m.kind := kind;
  m.src := s;
  m.id := id;
  m.epoch := epoch;
  if kind = rs_ack then
    m.kept := !side[s].open;
  else
    m.kept := side[s].kept;
  endif;
  m.run := side[s].run;
  if kind = rs_req then
    m.gen := gen;
  endif;
  post(m);
end;

procedure new_run(s: side_t);
begin
  if runs = RUNS then
    error "more restarts than resets";
  endif;
  runs := runs + 1;
  side[s].run := runs;
end;

procedure mark_up(s: side_t);
begin
  if is_up(s) then
    side[s].kept := true;
    side[s].fresh := false;
  endif;
end;

procedure take_req(r: side_t; m: msg_t);
var epoch: epoch_t; before: epoch_t; awaited: boolean;
begin
  if side[r].last_valid & side[r].last_id = m.id then
    handshake(rs_ack, r, m.id, side[r].epoch, 0);
    side[r].answered := true;
    return;
  endif;

  -- a late copy from before the peer's last reset, or a request of the higher endpoint while
  -- this side's own request is open
  if side[r].before_valid & side[r].before_id = m.id then
    return;
  endif;
  if m.src > r & side[r].open then
    return;
  endif;

  -- new request: down, restarted if the pair was up since its last restart
  before := side[r].epoch;
  awaited := side[r].awaiting & !side[r].open;
  if !side[r].fresh then
    if side[r].served_valid & side[r].served = m.gen then
      error "second restart for one reset";
    endif;
    side[r].fresh := true;
    side[r].epoch := (side[r].epoch + 1) % EPOCHS;
    new_run(r);
  endif;
  side[r].served_valid := true;
  side[r].served := m.gen;

  if side[r].kept then
    epoch := side[r].epoch;
  elsif m.kept then
    epoch := m.epoch;
  elsif r = 1 then
    epoch := side[r].epoch_reg;
  else
    epoch := m.epoch;
  endif;
  -- the peer may have come up on the answer still awaiting confirmation and sent data with it
  if awaited & epoch = before then
    epoch := (epoch + 1) % EPOCHS;
  endif;
  side[r].epoch := epoch;
  side[r].before_valid := side[r].last_valid;
  side[r].before_id := side[r].last_id;
  side[r].last_valid := true;
  side[r].last_id := m.id;
  side[r].answered := true;
  side[r].peer_run := m.run;
  side[r].awaiting := true;
  side[r].await_id := m.id;
  side[r].await_epoch := epoch;
  side[r].waiting_peer := false;
  handshake(rs_ack, r, m.id, epoch, 0);
end;

procedure take_ack(r: side_t; m: msg_t);
begin
  if side[r].open & m.id = side[r].reset_id then
    side[r].open := false;
    side[r].epoch := m.epoch;
    side[r].peer_run := m.run;
    if !m.kept & !side[r].answered then
      side[r].waiting_peer := true;
    endif;
    handshake(rs_conf, r, m.id, m.epoch, 0);
    mark_up(r);
  elsif !side[r].open & m.id = side[r].reset_id & m.epoch = side[r].epoch then
    handshake(rs_conf, r, m.id, m.epoch, 0);
  endif;
end;

procedure take_conf(r: side_t; m: msg_t);
begin
  if side[r].awaiting & m.id = side[r].await_id & m.epoch = side[r].await_epoch then
    side[r].awaiting := false;
    if m.run > side[r].peer_run then
      side[r].peer_run := m.run;
    endif;
    mark_up(r);
  endif;
end;

procedure take_data(r: side_t; m: msg_t);
begin
  if is_up(r) & m.epoch = side[r].epoch then
    if m.run != side[r].peer_run | m.peer_run != side[r].run then
      error "stale packet accepted as new";
    endif;
  endif;
end;

procedure reset(s: side_t; epoch: epoch_t);
begin
  resets := resets + 1;
  side[s].gen := side[s].gen + 1;
  side[s].reset_id := (side[s].reset_id + 1) % IDS;
  side[s].epoch_reg := epoch;
  side[s].kept := false;
  side[s].epoch := 0;
  side[s].open := true;
  side[s].awaiting := false;
  side[s].await_id := 0;
  side[s].await_epoch := 0;
  side[s].waiting_peer := false;
  side[s].answered := false;
  side[s].last_valid := false;
  side[s].last_id := 0;
  side[s].before_valid := false;
  side[s].before_id := 0;
  side[s].served_valid := false;
  side[s].served := 0;
  side[s].peer_run := 0;

  -- the sequence state of a side that was not up since its last run began is still zero
  if !side[s].fresh then
    new_run(s);
  endif;
  side[s].fresh := true;

  -- no resync packet outlives a reset and the configuration after it
  for p: pos_t do
    if net[p].valid & (FLUSH = 1 | net[p].kind != data |
                       (FLUSH = 2 & (net[p].src != s | net[p].gen + 1 != side[s].gen))) then
      drop_message(p);
    endif;
  endfor;
end;

ruleset i1: 0..1; e1: 0..1 do
  startstate "boot"
  begin
    for s: side_t do
      side[s].kept := false;
      side[s].fresh := true;
      side[s].epoch := 0;
      side[s].open := true;
      side[s].awaiting := false;
      side[s].await_id := 0;
      side[s].await_epoch := 0;
      side[s].waiting_peer := false;
      side[s].answered := false;
      side[s].last_valid := false;
      side[s].last_id := 0;
      side[s].before_valid := false;
      side[s].before_id := 0;
      side[s].gen := 0;
      side[s].served_valid := false;
      side[s].served := 0;
      side[s].peer_run := 0;
    endfor;
    side[0].reset_id := 0;
    side[1].reset_id := i1;
    side[0].epoch_reg := 0;
    side[1].epoch_reg := e1;
    side[0].run := 1;
    side[1].run := 2;
    runs := 2;
    for p: pos_t do drop_message(p); endfor;
    resets := 0;
  end;
endruleset;

ruleset s: side_t do
  rule "send RS_REQ"
    side[s].open & room()
  ==>
  var epoch: epoch_t;
  begin
    if side[s].kept then epoch := side[s].epoch; else epoch := side[s].epoch_reg; endif;
    handshake(rs_req, s, side[s].reset_id, epoch, side[s].gen);
  end;

  rule "send RS_ACK again"
    side[s].awaiting & room()
  ==>
  begin
    handshake(rs_ack, s, side[s].await_id, side[s].await_epoch, 0);
  end;

  rule "send data"
    is_up(s) & room() & (FLUSH != 2 | side[s].peer_run = side[other(s)].run)
  ==>
  var m: msg_t;
  begin
    undefine m;
    m.kind := data;
    m.src := s;
    m.epoch := side[s].epoch;
    m.run := side[s].run;
    m.peer_run := side[s].peer_run;
    m.gen := side[s].gen;
    post(m);
  end;

  ruleset e: epoch_t do
    rule "reset"
      resets < RESETS & (FLUSH != 2 | s = 1)
    ==>
    begin
      reset(s, e);
    end;
  endruleset;
endruleset;

ruleset p: pos_t do
  rule "deliver"
    net[p].valid
  ==>
  var m: msg_t; r: side_t;
  begin
    m := net[p];
    r := other(m.src);
    drop_message(p);
    switch m.kind
      case rs_req: take_req(r, m);
      case rs_ack: take_ack(r, m);
      case rs_conf: take_conf(r, m);
      case data: take_data(r, m);
    endswitch;
  end;

  rule "lose"
    net[p].valid
  ==>
  begin
    drop_message(p);
  end;

  rule "duplicate"
    net[p].valid & room()
  ==>
  begin
    post(net[p]);
  end;
endruleset;

invariant "one epoch when up"
  is_up(0) & is_up(1)
  -> side[0].epoch = side[1].epoch
     & side[0].peer_run = side[1].run & side[1].peer_run = side[0].run;

liveness "pair up"
  is_up(0) & is_up(1);
