const
  SQ_COUNT: 2;
  SQ_SIZE: 3;
  CQ_SIZE: 3;
  CID_COUNT: 2;
  COMMAND_COUNT: 3;
  FETCH_DEPTH: 2;

  -- the counterexample runs flip one of these
  IRQ_AFTER_ACK: true;
  SQ_HEAD_LANDED: true;

type
  sq_id: 0..SQ_COUNT-1;
  sq_ptr: 0..SQ_SIZE-1;
  sq_value: 0..SQ_SIZE;
  cq_ptr: 0..CQ_SIZE-1;
  cid_t: 0..CID_COUNT-1;
  phase_t: 0..1;
  fetch_index: 0..FETCH_DEPTH-1;
  order_t: 0..COMMAND_COUNT-1;
  doorbell_kind: enum { DB_SQ_TAIL, DB_CQ_HEAD };

  doorbell: record
    kind: doorbell_kind;
    sq: sq_id;
    value: sq_value;
    bad: boolean;
  end;

  cq_entry: record
    phase: phase_t;
    sq: sq_id;
    cid: cid_t;
    sq_head: sq_ptr;
  end;

  command_ref: record
    sq: sq_id;
    cid: cid_t;
  end;

  -- free, in the SQ, fetched and executing, accepted by the completion engine
  command_state: enum { CMD_FREE, CMD_QUEUED, CMD_EXEC, CMD_DONE };

var
  -- host driver
  host_tail: array [sq_id] of sq_ptr;
  host_rung_tail: array [sq_id] of sq_ptr;
  host_sq_head: array [sq_id] of sq_ptr;
  host_cq_head: cq_ptr;
  host_rung_head: cq_ptr;
  host_phase: phase_t;
  host_irq: boolean;
  host_in_isr: boolean;
  host_quiet: boolean;

  -- host memory
  sq_mem: array [sq_id] of array [sq_ptr] of cid_t;
  cq_mem: array [cq_ptr] of cq_entry;
  cq_unread: array [cq_ptr] of boolean;

  -- posted BAR write in flight
  db_write: doorbell;

  -- controller queue state
  sq_tail: array [sq_id] of sq_ptr;
  sq_fetch: array [sq_id] of sq_ptr;
  sq_head: array [sq_id] of sq_ptr;
  cq_tail: cq_ptr;
  cq_phase: phase_t;
  cq_head: cq_ptr;

  -- fetch reads in issue order, data undefined until the host memory answers
  fetch_data: array [sq_id] of array [fetch_index] of cid_t;

  -- completions in acceptance order, then entry writes, acks and messages
  command: array [sq_id] of array [cid_t] of command_state;
  ahead: array [sq_id] of array [cid_t] of order_t;
  cpl_list: array [order_t] of command_ref;
  cpl_count: 0..COMMAND_COUNT;
  cq_write: array [cq_ptr] of cq_entry;
  msi_due: boolean;
  msi_in_flight: boolean;

function sq_dist(start: sq_ptr; stop: sq_ptr): sq_ptr;
begin
  return (stop + SQ_SIZE - start) % SQ_SIZE;
end;

function cq_dist(start: cq_ptr; stop: cq_ptr): cq_ptr;
begin
  return (stop + CQ_SIZE - start) % CQ_SIZE;
end;

-- sq 0 keeps two commands in use and sq 1 one
function cid_limit(s: sq_id): 1..CID_COUNT;
begin
  return s = 0 ? CID_COUNT : 1;
end;

function sq_free(head: sq_ptr; tail: sq_ptr): sq_ptr;
begin
  return SQ_SIZE - 1 - sq_dist(head, tail);
end;

function cq_full(): boolean;
begin
  return (cq_tail + 1) % CQ_SIZE = cq_head;
end;

function tail_ok(sq: sq_id; value: sq_value): boolean;
begin
  return value < SQ_SIZE & sq_dist(sq_tail[sq], value) <= sq_free(sq_head[sq], sq_tail[sq]);
end;

function done_count(): 0..COMMAND_COUNT;
var
  count: 0..COMMAND_COUNT;
begin
  count := 0;
  for s: sq_id do
    for c: cid_t do
      if command[s][c] = CMD_DONE then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

function db_idle(): boolean;
begin
  return isundefined(db_write.kind);
end;

procedure send_doorbell(kind: doorbell_kind; sq: sq_id; value: sq_value; bad: boolean);
begin
  db_write.kind := kind;
  db_write.sq := sq;
  db_write.value := value;
  db_write.bad := bad;
end;

startstate "reset"
begin
  for s: sq_id do
    host_tail[s] := 0;
    host_rung_tail[s] := 0;
    host_sq_head[s] := 0;
    sq_tail[s] := 0;
    sq_fetch[s] := 0;
    sq_head[s] := 0;
    undefine sq_mem[s];
    undefine fetch_data[s];
    for c: cid_t do
      command[s][c] := CMD_FREE;
    end;
  end;
  undefine ahead;
  host_cq_head := 0;
  host_rung_head := 0;
  host_phase := 1;
  host_irq := false;
  host_in_isr := false;
  host_quiet := false;
  for q: cq_ptr do
    undefine cq_mem[q];
    cq_mem[q].phase := 0;
    cq_unread[q] := false;
  end;
  undefine db_write;
  cq_tail := 0;
  cq_phase := 1;
  cq_head := 0;
  undefine cpl_list;
  cpl_count := 0;
  undefine cq_write;
  msi_due := false;
  msi_in_flight := false;
end;

-- host: submission

ruleset s: sq_id; c: cid_t do
  rule "host writes command"
    !host_quiet & c < cid_limit(s) & command[s][c] = CMD_FREE &
    (forall lower: cid_t do lower >= c | command[s][lower] != CMD_FREE end) &
    (host_tail[s] + 1) % SQ_SIZE != host_sq_head[s]
  ==>
  begin
    assert "host overwrites an SQ entry that was not fetched" isundefined(sq_mem[s][host_tail[s]]);
    sq_mem[s][host_tail[s]] := c;
    command[s][c] := CMD_QUEUED;
    host_tail[s] := (host_tail[s] + 1) % SQ_SIZE;
  end;
end;

ruleset s: sq_id do
  rule "host rings tail doorbell"
    host_tail[s] != host_rung_tail[s] & db_idle()
  ==>
  begin
    send_doorbell(DB_SQ_TAIL, s, host_tail[s], false);
    host_rung_tail[s] := host_tail[s];
  end;
end;

-- the value of a bad write is picked when it is checked, from those the check refuses
ruleset s: sq_id do
  rule "host rings bad tail doorbell"
    !host_quiet & db_idle()
  ==>
  begin
    db_write.kind := DB_SQ_TAIL;
    db_write.sq := s;
    db_write.bad := true;
  end;
end;

rule "host stops submitting"
  !host_quiet
==>
begin
  host_quiet := true;
end;

-- host: interrupt service

rule "host enters isr"
  host_irq & !host_in_isr
==>
begin
  host_in_isr := true;
  host_irq := false;
end;

rule "host consumes cq entry"
  host_in_isr & cq_mem[host_cq_head].phase = host_phase
==>
var
  entry: cq_entry;
begin
  entry := cq_mem[host_cq_head];
  assert "host reads a stale cq entry" cq_unread[host_cq_head];
  assert "completion for a command that is not outstanding" command[entry.sq][entry.cid] = CMD_DONE;
  assert "completion out of acceptance order" ahead[entry.sq][entry.cid] = 0;
  assert "reported sq head passes the host tail"
    sq_dist(host_sq_head[entry.sq], entry.sq_head) <= sq_dist(host_sq_head[entry.sq], host_tail[entry.sq]);

  for s: sq_id do
    for c: cid_t do
      if command[s][c] = CMD_DONE & !(s = entry.sq & c = entry.cid) then
        ahead[s][c] := ahead[s][c] - 1;
      end;
    end;
  end;
  command[entry.sq][entry.cid] := CMD_FREE;
  undefine ahead[entry.sq][entry.cid];
  host_sq_head[entry.sq] := entry.sq_head;

  cq_unread[host_cq_head] := false;
  undefine cq_mem[host_cq_head];
  cq_mem[host_cq_head].phase := host_phase;
  if host_cq_head = CQ_SIZE - 1 then
    host_phase := 1 - host_phase;
  end;
  host_cq_head := (host_cq_head + 1) % CQ_SIZE;
end;

rule "host leaves isr"
  host_in_isr & cq_mem[host_cq_head].phase != host_phase
==>
begin
  host_in_isr := false;
end;

rule "host rings head doorbell"
  !host_in_isr & host_cq_head != host_rung_head & db_idle()
==>
begin
  send_doorbell(DB_CQ_HEAD, 0, host_cq_head, false);
  host_rung_head := host_cq_head;
end;

-- controller: doorbells

rule "controller takes doorbell"
  !db_idle() & !db_write.bad
==>
var
  write: doorbell;
begin
  write := db_write;
  undefine db_write;

  if write.kind = DB_SQ_TAIL then
    assert "good tail doorbell dropped" tail_ok(write.sq, write.value);
    sq_tail[write.sq] := write.value;
  else
    assert "head doorbell outside the posted region"
      cq_dist(cq_head, write.value) <= cq_dist(cq_head, cq_tail);
    cq_head := write.value;
  end;
end;

ruleset v: sq_value do
  rule "controller drops bad doorbell"
    !db_idle() & db_write.bad & !tail_ok(db_write.sq, v)
  ==>
  begin
    cover "in-range tail doorbell dropped" v < SQ_SIZE;
    undefine db_write;
  end;
end;

-- controller: fetch

ruleset s: sq_id do
  rule "controller issues fetch"
    sq_fetch[s] != sq_tail[s]
  ==>
  begin
    sq_fetch[s] := (sq_fetch[s] + 1) % SQ_SIZE;
    cover "two fetches in flight" sq_dist(sq_head[s], sq_fetch[s]) = 2;
  end;
end;

ruleset s: sq_id; k: fetch_index do
  rule "host memory answers fetch"
    k < sq_dist(sq_head[s], sq_fetch[s]) & isundefined(fetch_data[s][k])
  ==>
  var
    slot: sq_ptr;
  begin
    slot := (sq_head[s] + k) % SQ_SIZE;
    assert "fetch reads an SQ slot the host has not filled" !isundefined(sq_mem[s][slot]);
    fetch_data[s][k] := sq_mem[s][slot];
    undefine sq_mem[s][slot];
  end;
end;

ruleset s: sq_id do
  rule "fetch lands"
    sq_head[s] != sq_fetch[s] & !isundefined(fetch_data[s][0])
  ==>
  var
    c: cid_t;
  begin
    c := fetch_data[s][0];
    assert "fetched command was not queued" command[s][c] = CMD_QUEUED;
    command[s][c] := CMD_EXEC;
    for k: 0..FETCH_DEPTH-2 do
      if isundefined(fetch_data[s][k + 1]) then
        undefine fetch_data[s][k];
      else
        fetch_data[s][k] := fetch_data[s][k + 1];
      end;
    end;
    undefine fetch_data[s][FETCH_DEPTH - 1];
    sq_head[s] := (sq_head[s] + 1) % SQ_SIZE;
  end;
end;

-- controller: execution ends in any order

ruleset s: sq_id; c: cid_t do
  rule "command completes"
    command[s][c] = CMD_EXEC
  ==>
  begin
    ahead[s][c] := done_count();
    command[s][c] := CMD_DONE;
    cpl_list[cpl_count].sq := s;
    cpl_list[cpl_count].cid := c;
    cpl_count := cpl_count + 1;
  end;
end;

-- controller: posting

rule "controller posts cq entry"
  cpl_count > 0 & !cq_full()
==>
var
  entry: cq_entry;
begin
  entry.phase := cq_phase;
  entry.sq := cpl_list[0].sq;
  entry.cid := cpl_list[0].cid;
  entry.sq_head := SQ_HEAD_LANDED ? sq_head[entry.sq] : sq_fetch[entry.sq];
  assert "reported sq head passes an entry whose fetch has not landed"
    sq_dist(host_sq_head[entry.sq], entry.sq_head) <= sq_dist(host_sq_head[entry.sq], sq_head[entry.sq]);
  assert "cq entry write to a slot with a write in flight" isundefined(cq_write[cq_tail].phase);
  cq_write[cq_tail] := entry;
  if !IRQ_AFTER_ACK then
    msi_due := true;
  end;

  if cq_tail = CQ_SIZE - 1 then
    cq_phase := 1 - cq_phase;
  end;
  cq_tail := (cq_tail + 1) % CQ_SIZE;
  for i: 0..COMMAND_COUNT-2 do
    cpl_list[i] := cpl_list[i + 1];
  end;
  undefine cpl_list[COMMAND_COUNT - 1];
  cpl_count := cpl_count - 1;
end;

-- entry writes land in any order, and the ack is taken as it lands
ruleset q: cq_ptr do
  rule "cq entry lands"
    !isundefined(cq_write[q].phase)
  ==>
  begin
    assert "controller overwrites an unconsumed cq entry" !cq_unread[q];
    cover "cq entry lands before the one ahead of it"
      !isundefined(cq_write[(q + CQ_SIZE - 1) % CQ_SIZE].phase);
    cq_mem[q] := cq_write[q];
    cq_unread[q] := true;
    undefine cq_write[q];
    if IRQ_AFTER_ACK then
      msi_due := true;
    end;
  end;
end;

rule "controller sends msi"
  msi_due & !msi_in_flight
==>
begin
  msi_in_flight := true;
  msi_due := false;
end;

rule "msi lands"
  msi_in_flight
==>
begin
  msi_in_flight := false;
  host_irq := true;
end;

-- properties

cover "completion waits on a full cq" cpl_count > 0 & cq_full();

invariant "fetch pointer between head and tail"
  forall s: sq_id do
    sq_dist(sq_head[s], sq_fetch[s]) <= sq_dist(sq_head[s], sq_tail[s])
  end;

invariant "controller tail never passes the host tail"
  forall s: sq_id do
    sq_dist(host_sq_head[s], sq_tail[s]) <= sq_dist(host_sq_head[s], host_tail[s])
  end;

function all_free(): boolean;
begin
  return forall s: sq_id do
    forall c: cid_t do
      command[s][c] = CMD_FREE
    end
  end;
end;

-- the host submits again only once everything is complete, so a state with work
-- left in which nothing can move is reported as a deadlock
rule "host resumes submitting"
  host_quiet & all_free()
==>
begin
  host_quiet := false;
end;
