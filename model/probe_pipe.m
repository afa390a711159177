-- Probe pipeline of one router, cycle by cycle

const
  -- 0 no stall or bypass, 1 stall a same-circuit message, 2 bypass the write
  HAZARD_RULE: 2;
  K: 1;
  QCAP: 3;
  NONE: 4;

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

var
  tab: tables_t;
  ref: tables_t;
  s1: stage_t;
  s2: stage_t;
  q: array [port_t] of queue_t;
  waiting: array [circuit_t] of outp_t;
  abort_due: array [circuit_t] of boolean;
  probes_left: array [circuit_t] of boolean;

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
    (pick = NONE | q[pick].cnt > 0) & !(pick = NONE & pipe_empty())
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
    probes_left[c] & q[in_port(c)].cnt < QCAP
  ==>
  begin
    probes_left[c] := false;
    enqueue(in_port(c), PROBE, c, 0);
  end;

  rule "upstream answers KILL with ABORT"
    abort_due[c] & q[in_port(c)].cnt < QCAP
  ==>
  begin
    abort_due[c] := false;
    enqueue(in_port(c), ABORT, c, 0);
  end;

  ruleset r: reply_t do
    rule "downstream answers probe"
      waiting[c] != NONE & q[waiting[c]].cnt < QCAP - 1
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
  pipe_empty() & queues_empty()
  & forall c: circuit_t do waiting[c] = NONE & !abort_due[c] & !probes_left[c] end
==>
begin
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
end;

invariant "one owner per output VC"
  forall p: port_t do
    tab.ovc[p].valid ->
      (tab.rec[tab.ovc[p].own].valid & tab.rec[tab.ovc[p].own].outp = p)
  end;
