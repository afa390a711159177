-- Probe pipeline of one router, cycle by cycle

const
  -- 0 two circuits through the read and decide stages, 1 stage 1 choice and waits
  PART: 0;

  -- 0 no stall or bypass, 1 stall a same-circuit message, 2 bypass the write
  HAZARD_RULE: 2;
  K: 1;
  QCAP: 3;
  NONE: 4;

  -- 0 one round robin and a separate drain step, 1 records with an arrival first
  PICK_RULE: 1;
  RECORDS: 3;
  OTHERS: 2;
  RUN: 1;
  STAGES: 4;
  DRAIN: 3;
  -- observe 0 the arrivals at record 0, 1 the steps of record 0, 2 the last other entry
  OBSERVE: 0;

  ENTRIES: RECORDS + OTHERS;
  STEP_ARRIVAL: (RECORDS - 1) + (RECORDS - 1) / RUN + 1;
  STEP_OTHER: (ENTRIES - 1) + ENTRIES * RUN;
  WAIT_ARRIVAL: 2 * STEP_ARRIVAL + DRAIN + 2 * STAGES - 1;
  COUNT_MAX: 2 * STEP_OTHER + 4 * STAGES + 2 * DRAIN;

type
  circuit_t: 0..1;
  port_t: 0..3;
  outp_t: 0..4;
  u_t: 0..2;
  kind_t: enum { PROBE, ACK, NACK, COMPLETE, KILL, ABORT };
  reply_t: enum { R_NACK, R_ACK_NACK, R_COMPLETE, R_KILL };

  msg_t: record
    kind: kind_t;
    c: circuit_t;
    dist: 0..1;
  end;

  rec_t: record
    valid: boolean;
    outp: outp_t;
    tried: array [port_t] of boolean;
    u: u_t;
    kil: boolean;
    cpl: boolean;
  end;

  ovc_t: record
    valid: boolean;
    own: circuit_t;
    com: boolean;
    cpl: boolean;
  end;

  tables_t: record
    rec: array [circuit_t] of rec_t;
    ovc: array [port_t] of ovc_t;
  end;

  -- what the stage-2 decision sends out
  out_t: record
    probe_on: outp_t;
    kill_up: boolean;
    nack_up: boolean;
  end;

  stage_t: record
    full: boolean;
    m: msg_t;
    seen: tables_t;
  end;

  queue_t: record
    cnt: 0..QCAP;
    m: array [0..QCAP-1] of msg_t;
  end;

  entry_t: 0..ENTRIES-1;
  record_t: 0..RECORDS-1;
  slot_t: 0..ENTRIES;
  stage_index_t: 1..STAGES;
  count_t: 0..COUNT_MAX;
  phase_t: enum { FREE, HELD, ENDED, DRAINING };

var
  tab: tables_t;
  ref: tables_t;
  s1: stage_t;
  s2: stage_t;
  q: array [port_t] of queue_t;
  waiting: array [circuit_t] of outp_t;
  abort_due: array [circuit_t] of boolean;
  probes_left: array [circuit_t] of boolean;

  -- stage 1 choice: record 0 and entry ENTRIES - 1 carry the observers
  phase: array [record_t] of phase_t;
  timer: array [record_t] of 0..DRAIN;
  arrival: array [record_t] of boolean;
  other_request: array [entry_t] of boolean;
  pipe: array [stage_index_t] of slot_t;
  last_arrival: record_t;
  last_other: entry_t;
  run: 0..RUN;
  fresh: boolean;
  waited: count_t;
  arrival_waited: count_t;
  other_waited: count_t;

-- circuit 0 enters on W and tries E, N, S; circuit 1 enters on S and tries N, E, W
function in_port(c: circuit_t): port_t;
begin
  return (c = 0 ? 3 : 2);
end;

function cand(c: circuit_t; i: 0..2): port_t;
begin
  if c = 0 then
    switch i
    case 0: return 1;
    case 1: return 0;
    else return 2;
    end;
  else
    switch i
    case 0: return 0;
    case 1: return 1;
    else return 3;
    end;
  end;
end;

procedure enqueue(p: port_t; k: kind_t; c: circuit_t; d: 0..1);
var m: msg_t;
begin
  assert q[p].cnt < QCAP "input queue overflow";
  undefine m;
  m.kind := k;
  m.c := c;
  if k = ACK then
    m.dist := d;
  end;
  q[p].m[q[p].cnt] := m;
  q[p].cnt := q[p].cnt + 1;
end;

-- one message against one copy of the tables, as in the message-level model
procedure search(var t: tables_t; c: circuit_t; var o: out_t);
var p: port_t; done: boolean;
begin
  done := false;
  for i: 0..2 do
    p := cand(c, i);
    if !done & !t.rec[c].tried[p] then
      t.rec[c].tried[p] := true;
      if !t.ovc[p].valid then
        t.ovc[p].valid := true;
        t.ovc[p].own := c;
        t.ovc[p].com := false;
        t.ovc[p].cpl := false;
        t.rec[c].outp := p;
        o.probe_on := p;
        done := true;
      end;
    end;
  end;
  if !done then
    t.rec[c].outp := NONE;
    if t.rec[c].u >= 1 then
      o.nack_up := true;
      undefine t.rec[c];
      t.rec[c].valid := false;
    else
      o.kill_up := true;
      t.rec[c].kil := true;
    end;
  end;
end;

procedure apply(var t: tables_t; m: msg_t; var o: out_t);
var c: circuit_t; p: outp_t;
begin
  o.probe_on := NONE;
  o.kill_up := false;
  o.nack_up := false;
  c := m.c;
  if m.kind != PROBE & m.kind != ABORT then
    assert t.rec[c].valid "circuit message without a record";
    p := t.rec[c].outp;
  end;
  switch m.kind
  case PROBE:
    assert !t.rec[c].valid "probe on a held record";
    t.rec[c].valid := true;
    for i: port_t do
      t.rec[c].tried[i] := false;
    end;
    t.rec[c].u := K;
    t.rec[c].kil := false;
    t.rec[c].cpl := false;
    search(t, c, o);
  case ACK:
    assert p != NONE "ACK without an output hop";
    assert t.ovc[p].valid & t.ovc[p].own = c "ACK for a foreign hop";
    if m.dist = 0 then
      t.ovc[p].com := true;
    else
      assert t.rec[c].u >= 1 "u below zero";
      t.rec[c].u := t.rec[c].u - 1;
    end;
  case NACK:
    assert p != NONE "NACK without an output hop";
    assert t.ovc[p].valid & t.ovc[p].own = c "NACK for a foreign hop";
    assert !t.ovc[p].com "NACK for a committed hop";
    undefine t.ovc[p];
    t.ovc[p].valid := false;
    search(t, c, o);
  case COMPLETE:
    assert p != NONE "COMPLETE without an output hop";
    assert t.ovc[p].valid & t.ovc[p].own = c "COMPLETE for a foreign hop";
    t.ovc[p].com := true;
    t.ovc[p].cpl := true;
    t.rec[c].cpl := true;
  case KILL:
    assert p != NONE "KILL without an output hop";
    assert t.ovc[p].valid & t.ovc[p].own = c "KILL for a foreign hop";
    undefine t.ovc[p];
    t.ovc[p].valid := false;
    t.rec[c].outp := NONE;
    t.rec[c].kil := true;
    o.kill_up := true;
  case ABORT:
    assert t.rec[c].valid & t.rec[c].kil "ABORT without a killed record";
    undefine t.rec[c];
    t.rec[c].valid := false;
  end;
end;

-- stage 2 writes only the record of its circuit and the output VCs it changed
procedure write_back(var dst: tables_t; before: tables_t; after: tables_t; c: circuit_t);
begin
  dst.rec[c] := after.rec[c];
  for p: port_t do
    if before.ovc[p] != after.ovc[p] then
      dst.ovc[p] := after.ovc[p];
    end;
  end;
end;

procedure react(c: circuit_t; o: out_t);
begin
  if o.probe_on != NONE then
    waiting[c] := o.probe_on;
  end;
  if o.kill_up then
    abort_due[c] := true;
  end;
end;

function pipe_empty(): boolean;
begin
  return !s1.full & !s2.full;
end;

function queues_empty(): boolean;
begin
  for p: port_t do
    if q[p].cnt > 0 then
      return false;
    end;
  end;
  return true;
end;

-- one clock cycle; pick names the input port that wins stage 1, NONE for a bubble
ruleset pick: outp_t do
  rule "clock"
    PART = 0 & (pick = NONE | q[pick].cnt > 0) & !(pick = NONE & pipe_empty())
  ==>
  var
    after: tables_t;
    o: out_t;
    ro: out_t;
    written: tables_t;
    stall: boolean;
  begin
    written := tab;

    -- stage 2 decides on what stage 1 read and writes at the end of the cycle
    if s2.full then
      after := s2.seen;
      apply(after, s2.m, o);
      write_back(written, s2.seen, after, s2.m.c);
      apply(ref, s2.m, ro);
      assert o = ro "pipeline sends other messages than the message-level model";
      react(s2.m.c, o);
    end;

    -- stage 1 reads the tables, through the bypass where the rule has one
    if s1.full then
      if HAZARD_RULE = 2 then
        s1.seen := written;
      else
        s1.seen := tab;
      end;
    end;
    tab := written;
    assert tab = ref "pipeline tables differ from the message-level model";

    -- advance, with a stall of a same-circuit message where the rule has one
    s2 := s1;
    undefine s1;
    s1.full := false;
    if pick != NONE then
      stall := (HAZARD_RULE = 1 & s2.full & q[pick].m[0].c = s2.m.c);
      if !stall then
        s1.full := true;
        s1.m := q[pick].m[0];
        for j: 0..QCAP-2 do
          if j + 1 < q[pick].cnt then
            q[pick].m[j] := q[pick].m[j + 1];
          end;
        end;
        undefine q[pick].m[q[pick].cnt - 1];
        q[pick].cnt := q[pick].cnt - 1;
      end;
    end;
  end;
end;

-- neighbors answer what this router sent
ruleset c: circuit_t do
  rule "upstream sends probe"
    PART = 0 & probes_left[c] & q[in_port(c)].cnt < QCAP
  ==>
  begin
    probes_left[c] := false;
    enqueue(in_port(c), PROBE, c, 0);
  end;

  rule "upstream answers KILL with ABORT"
    PART = 0 & abort_due[c] & q[in_port(c)].cnt < QCAP
  ==>
  begin
    abort_due[c] := false;
    enqueue(in_port(c), ABORT, c, 0);
  end;

  ruleset r: reply_t do
    rule "downstream answers probe"
      PART = 0 & waiting[c] != NONE & q[waiting[c]].cnt < QCAP - 1
      & (r != R_ACK_NACK | ref.rec[c].u >= 1)
    ==>
    var p: port_t;
    begin
      p := waiting[c];
      waiting[c] := NONE;
      switch r
      case R_NACK:
        enqueue(p, NACK, c, 0);
      case R_ACK_NACK:
        enqueue(p, ACK, c, 1);
        enqueue(p, NACK, c, 0);
      case R_COMPLETE:
        enqueue(p, ACK, c, 0);
        enqueue(p, COMPLETE, c, 0);
      else
        enqueue(p, KILL, c, 0);
      end;
    end;
  end;
end;

rule "router idle"
  PART = 0 & pipe_empty() & queues_empty()
  & forall c: circuit_t do waiting[c] = NONE & !abort_due[c] & !probes_left[c] end
==>
begin
end;

-- Stage 1 choice and the waits it gives

function in_flight(e: entry_t): boolean;
begin
  for i: stage_index_t do
    if pipe[i] = e then
      return true;
    end;
  end;
  return false;
end;

-- the request of an entry at the start of a cycle
function requesting(e: entry_t): boolean;
var r: record_t;
begin
  if in_flight(e) then
    return false;
  end;
  if e >= RECORDS then
    return other_request[e];
  end;
  r := e;
  switch phase[r]
  case ENDED: return true;
  case DRAINING: return timer[r] = 0;
  case FREE: return arrival[r];
  else return false;
  end;
end;

function arrival_class(e: entry_t): boolean;
begin
  return PICK_RULE = 1 & e < RECORDS & requesting(e) & arrival[e];
end;

function other_class(e: entry_t): boolean;
begin
  return requesting(e) & !arrival_class(e);
end;

-- round robin: the first request after the last winner
function next_arrival(): slot_t;
var r: record_t;
begin
  for i: 1..RECORDS do
    r := (last_arrival + i) % RECORDS;
    if arrival_class(r) then
      return r;
    end;
  end;
  return ENTRIES;
end;

function next_other(): slot_t;
var e: entry_t;
begin
  for i: 1..ENTRIES do
    e := (last_other + i) % ENTRIES;
    if other_class(e) then
      return e;
    end;
  end;
  return ENTRIES;
end;

-- the step of an entry in the decide stage
procedure decide(e: entry_t);
var r: record_t;
begin
  if e >= RECORDS then
    other_request[e] := false;
  else
    r := e;
    switch phase[r]
    case ENDED:
      phase[r] := DRAINING;
      timer[r] := DRAIN;
    case DRAINING:
      if PICK_RULE = 1 & arrival[r] then
        arrival[r] := false;
        phase[r] := HELD;
      else
        phase[r] := FREE;
      end;
    case FREE:
      arrival[r] := false;
      phase[r] := HELD;
    else
      error "step of a record with no request";
    end;
  end;
end;

rule "stage 1 clock"
  PART = 1
==>
var
  arrival_pick: slot_t;
  other_pick: slot_t;
  picked: slot_t;
  take_arrival: boolean;
  was_draining: array [record_t] of boolean;
begin
  -- pick among the requests of this cycle
  arrival_pick := next_arrival();
  other_pick := next_other();
  take_arrival := arrival_pick != ENTRIES & (other_pick = ENTRIES | run < RUN);
  picked := (take_arrival ? arrival_pick : other_pick);

  -- count the waits of the observed entries
  if OBSERVE = 0 & arrival[0] & !fresh then
    waited := waited + 1;
    assert waited <= WAIT_ARRIVAL "probe arrival waited longer than the bound";
  end;
  fresh := false;
  if OBSERVE = 1 & arrival_class(0) & picked != 0 then
    arrival_waited := arrival_waited + 1;
    assert arrival_waited <= STEP_ARRIVAL "step of a record with an arrival waited longer than the bound";
  else
    arrival_waited := 0;
  end;
  if OBSERVE = 2 & other_class(ENTRIES - 1) & picked != ENTRIES - 1 then
    other_waited := other_waited + 1;
    assert other_waited <= STEP_OTHER "step of another entry waited longer than the bound";
  else
    other_waited := 0;
  end;

  -- move the pointers and the run of arrival steps
  if picked != ENTRIES then
    if take_arrival then
      last_arrival := picked;
    else
      last_other := picked;
    end;
  end;
  if other_pick != ENTRIES then
    run := (take_arrival ? run + 1 : 0);
  end;

  -- decide the step in the last stage, then let the drain timers run
  for r: record_t do
    was_draining[r] := phase[r] = DRAINING & timer[r] > 0;
  end;
  if pipe[STAGES - 1] != ENTRIES then
    decide(pipe[STAGES - 1]);
  end;
  for r: record_t do
    if was_draining[r] then
      timer[r] := timer[r] - 1;
    end;
  end;
  if !arrival[0] then
    waited := 0;
  end;

  -- advance the pipeline
  for i: 2..STAGES do
    pipe[STAGES + 2 - i] := pipe[STAGES + 1 - i];
  end;
  pipe[1] := picked;
end;

ruleset r: record_t do
  rule "probe arrives"
    PART = 1 & !arrival[r] & phase[r] != HELD
  ==>
  begin
    arrival[r] := true;
    if OBSERVE = 0 & r = 0 then
      fresh := true;
      waited := 0;
    end;
  end;

  rule "circuit ends"
    PART = 1 & phase[r] = HELD
  ==>
  begin
    phase[r] := ENDED;
  end;
end;

ruleset e: entry_t do
  rule "entry requests"
    PART = 1 & e >= RECORDS & !other_request[e] & !in_flight(e)
  ==>
  begin
    other_request[e] := true;
  end;
end;

startstate "router out of reset"
begin
  undefine tab;
  for c: circuit_t do
    tab.rec[c].valid := false;
    waiting[c] := NONE;
    abort_due[c] := false;
    probes_left[c] := true;
  end;
  for p: port_t do
    tab.ovc[p].valid := false;
    q[p].cnt := 0;
    undefine q[p].m;
  end;
  ref := tab;
  undefine s1;
  s1.full := false;
  undefine s2;
  s2.full := false;
  for r: record_t do
    phase[r] := FREE;
    timer[r] := 0;
    arrival[r] := false;
  end;
  for e: entry_t do
    other_request[e] := false;
  end;
  for i: stage_index_t do
    pipe[i] := ENTRIES;
  end;
  last_arrival := 0;
  last_other := 0;
  run := 0;
  fresh := false;
  waited := 0;
  arrival_waited := 0;
  other_waited := 0;
end;

invariant "one owner per output VC"
  PART != 0 |
  forall p: port_t do
    tab.ovc[p].valid ->
      (tab.rec[tab.ovc[p].own].valid & tab.rec[tab.ovc[p].own].outp = p)
  end;
