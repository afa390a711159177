-- Probe protocol on a 3 x 3 mesh

const
  SCENARIO: 1;
  K: 0;
  K_SECOND: 0;
  TTL_INIT: 12;
  BUDGET: 2;
  CAP: 7;
  FAIR_AFTER: 2;
  MAX_ATTEMPTS: 7;
  FMAX: 2;

  -- rules that the models replaced, kept to reproduce their counterexamples
  TAIL_FREES_HOP: false;
  SHARED_TTL: false;
  CLAIMS: true;
  VERDICT: true;
  CHECK_NEAR: true;
  CLAIMS_KEPT: true;
  RETRY_RULE: 1;
  YOUNG_FREE: 4;

  NP: 2;
  LOC: 4;
  NONE: 5;
  DROP: 6;
  FROM_SWITCH: 4;
  NO_PORT: 4;

type
  node_t: 0..8;
  port_t: 0..3;
  outp_t: 0..6;
  pkt_t: 0..NP-1;
  claim_t: 0..NP;
  ttl_t: 0..TTL_INIT;
  bud_t: 0..BUDGET;
  u_t: 0..TTL_INIT;
  dist_t: 0..4;
  link_t: 0..11;
  dlink_t: 0..23;
  idx_t: 0..FMAX;
  att_t: 0..MAX_ATTEMPTS;

  kind_t: enum { PROBE, DATA, ABORT, ACK, NACK, COMPLETE, KILL };
  cause_t: enum { STUCK, TTL_OUT, LINK_DEAD, UNREACH };
  phase_t: enum { IDLE, SEARCH, BACKOFF, DONE };
  delivery_t: enum { NOTHING, WHOLE, POISONED };
  notice_t: enum { NO_NOTICE, DECERR, SLVERR };

  msg_t: record
    kind: kind_t;
    pkt: pkt_t;
    ttl: ttl_t;
    bud: bud_t;
    u: u_t;
    hold: boolean;
    busy: boolean;
    att: att_t;
    dist: dist_t;
    idx: idx_t;
    tail: boolean;
    pois: boolean;
    cause: cause_t;
    cut: boolean;
  end;

  chan_t: record
    cnt: 0..CAP;
    m: array [0..CAP-1] of msg_t;
  end;

  -- circuit record of one input VC (also the switch router's own record)
  rec_t: record
    own: pkt_t;
    outp: outp_t;
    tried: array [port_t] of boolean;
    bud: bud_t;
    u: u_t;
    ttl: ttl_t;
    busy: boolean;
    hold: boolean;
    att: att_t;
    cpl: boolean;
    kil: boolean;
    indead: boolean;
    got: boolean;
    bn: 0..1;
    bidx: idx_t;
    btail: boolean;
    bpois: boolean;
    tin: boolean;
    tout: boolean;
    ptail: boolean;
  end;

  -- upstream end of a hop
  ovc_t: record
    own: pkt_t;
    att: att_t;
    src: 0..4;
    com: boolean;
    cpl: boolean;
    sent: boolean;
    tsent: boolean;
  end;

  pk_t: record
    used: boolean;
    src: node_t;
    dst: node_t;
    inport: 0..4;
    flits: 1..FMAX;
    ph: phase_t;
    nsent: 0..FMAX;
    att: 0..MAX_ATTEMPTS;

    cpl: boolean;
    ttl: ttl_t;
    nrecv: 0..FMAX;
    deliv: delivery_t;
    notice: notice_t;
    ncompl: 0..2;
    hit: boolean;
    near: boolean;
  end;

var
  ch: array [node_t] of array [port_t] of chan_t;
  rec: array [node_t] of array [port_t] of rec_t;
  srec: array [pkt_t] of rec_t;
  ovc: array [node_t] of array [port_t] of ovc_t;
  lown: array [node_t] of pkt_t;
  claim: array [node_t] of array [port_t] of claim_t;
  lclaim: array [node_t] of claim_t;
  dead: array [node_t] of array [port_t] of boolean;
  rdead: array [node_t] of boolean;
  dyn_left: 0..2;
  pk: array [pkt_t] of pk_t;

-- mesh geometry

-- K applied by the switch router when it launched the packet's probe
function k_of(x: pkt_t): dist_t;
begin
  if x = 0 then
    return K;
  else
    return K_SECOND;
  end;
end;

function xof(n: node_t): 0..2;
begin
  return n % 3;
end;

function yof(n: node_t): 0..2;
begin
  return n / 3;
end;

function has_nbr(n: node_t; p: port_t): boolean;
begin
  switch p
  case 0: return yof(n) < 2;
  case 1: return xof(n) < 2;
  case 2: return yof(n) > 0;
  else return xof(n) > 0;
  end;
end;

function nbr(n: node_t; p: port_t): node_t;
begin
  switch p
  case 0: return n + 3;
  case 1: return n + 1;
  case 2: return n - 3;
  else return n - 1;
  end;
end;

function opp(p: port_t): port_t;
begin
  return (p + 2) % 4;
end;

-- links 0 to 5 run east, 6 to 11 north
function link_node(l: link_t): node_t;
begin
  if l < 6 then
    return (l / 2) * 3 + l % 2;
  else
    return l - 6;
  end;
end;

function link_port(l: link_t): port_t;
begin
  return (l < 6 ? 1 : 0);
end;

function dl_node(i: dlink_t): node_t;
begin
  if i % 2 = 0 then
    return link_node(i / 2);
  else
    return nbr(link_node(i / 2), link_port(i / 2));
  end;
end;

function dl_port(i: dlink_t): port_t;
begin
  if i % 2 = 0 then
    return link_port(i / 2);
  else
    return opp(link_port(i / 2));
  end;
end;

function productive(n: node_t; d: node_t; p: port_t): boolean;
begin
  switch p
  case 0: return yof(d) > yof(n);
  case 1: return xof(d) > xof(n);
  case 2: return yof(d) < yof(n);
  else return xof(d) < xof(n);
  end;
end;

-- candidate order E, W, N, S within each group
function port_at(i: port_t): port_t;
begin
  switch i
  case 0: return 1;
  case 1: return 3;
  case 2: return 0;
  else return 2;
  end;
end;

function reachable(s: node_t; d: node_t): boolean;
var
  seen: array [node_t] of boolean;
  changed: boolean;
begin
  if rdead[s] | rdead[d] then
    return false;
  end;
  for n: node_t do
    seen[n] := (n = s);
  end;
  changed := true;
  while changed do
    changed := false;
    for n: node_t do
      if seen[n] then
        for p: port_t do
          if has_nbr(n, p) then
            if !dead[n][p] & !seen[nbr(n, p)] then
              seen[nbr(n, p)] := true;
              changed := true;
            end;
          end;
        end;
      end;
    end;
  end;
  return seen[d];
end;

-- fault-map verdicts: a cut-off destination and a dead-end neighbor

function cut_off(d: node_t): boolean;
begin
  if rdead[d] then
    return true;
  end;
  for p: port_t do
    if has_nbr(d, p) then
      if !dead[d][p] then
        return false;
      end;
    end;
  end;
  return true;
end;

function next_to(n: node_t; d: node_t): boolean;
begin
  for p: port_t do
    if has_nbr(n, p) then
      if nbr(n, p) = d then
        return true;
      end;
    end;
  end;
  return false;
end;

function dead_end(n: node_t; p: port_t; d: node_t): boolean;
var m: node_t;
begin
  m := nbr(n, p);
  if m = d then
    return false;
  end;
  for q: port_t do
    if q != opp(p) & has_nbr(m, q) then
      if !dead[m][q] then
        return false;
      end;
    end;
  end;
  return true;
end;

-- link queues

function data_in_flight(n: node_t; p: port_t): boolean;
begin
  for i: 0..CAP-1 do
    if i < ch[n][p].cnt then
      if ch[n][p].m[i].kind = DATA then
        return true;
      end;
    end;
  end;
  return false;
end;

procedure send(n: node_t; p: port_t; m: msg_t);
begin
  if dead[n][p] then
    return;
  end;
  assert ch[n][p].cnt < CAP "link queue overflow";
  ch[n][p].m[ch[n][p].cnt] := m;
  ch[n][p].cnt := ch[n][p].cnt + 1;
end;

procedure send_simple(n: node_t; p: port_t; k: kind_t; x: pkt_t);
var m: msg_t;
begin
  undefine m;
  m.kind := k;
  m.pkt := x;
  send(n, p, m);
end;

procedure send_ack(n: node_t; p: port_t; x: pkt_t; d: dist_t);
var m: msg_t;
begin
  undefine m;
  m.kind := ACK;
  m.pkt := x;
  m.dist := d;
  send(n, p, m);
end;

procedure send_nack(n: node_t; p: port_t; x: pkt_t; u: u_t; ttl: ttl_t; busy: boolean);
var m: msg_t;
begin
  undefine m;
  m.kind := NACK;
  m.pkt := x;
  m.u := u;
  m.ttl := ttl;
  m.busy := busy;
  send(n, p, m);
end;

procedure send_kill(n: node_t; p: port_t; x: pkt_t; c: cause_t; cut: boolean; ttl: ttl_t; busy: boolean);
var m: msg_t;
begin
  undefine m;
  m.kind := KILL;
  m.pkt := x;
  m.cause := c;
  m.cut := cut;
  m.ttl := ttl;
  m.busy := busy;
  send(n, p, m);
end;

procedure send_data(n: node_t; p: port_t; x: pkt_t; i: idx_t; tail: boolean; pois: boolean);
var m: msg_t;
begin
  undefine m;
  m.kind := DATA;
  m.pkt := x;
  m.idx := i;
  m.tail := tail;
  m.pois := pois;
  send(n, p, m);
end;

-- completion bookkeeping

procedure complete_once(x: pkt_t);
begin
  assert pk[x].ncompl = 0 "second completion of one packet";
  pk[x].ncompl := pk[x].ncompl + 1;
end;

procedure finish_switch(x: pkt_t);
begin
  pk[x].ph := DONE;
  undefine srec[x];
  undefine pk[x].ttl;
end;

procedure give_notice(x: pkt_t; nt: notice_t);
begin
  if nt = DECERR then
    assert !reachable(pk[x].src, pk[x].dst) "DECERR for a reachable destination";
  else
    assert pk[x].hit "SLVERR for a packet that no link death cut";
  end;
  pk[x].notice := nt;
  complete_once(x);
  finish_switch(x);
end;

procedure deliver(x: pkt_t; i: idx_t; tail: boolean; pois: boolean);
begin
  if pois then
    assert pk[x].hit "poisoned flit without a link death";
    pk[x].deliv := POISONED;
    complete_once(x);
  else
    assert i = pk[x].nrecv "flit delivered out of order or twice";
    pk[x].nrecv := pk[x].nrecv + 1;
    if tail then
      assert pk[x].nrecv = pk[x].flits "tail before the last flit";
      pk[x].deliv := WHOLE;
      complete_once(x);
    end;
  end;
end;

-- VC claims for age priority

procedure note_claim(n: node_t; p: port_t; x: pkt_t);
begin
  if CLAIMS & x < claim[n][p] then
    claim[n][p] := x;
  end;
end;

procedure note_lclaim(n: node_t; x: pkt_t);
begin
  if CLAIMS & x < lclaim[n] then
    lclaim[n] := x;
  end;
end;

-- COMPLETE clears every claim of its packet at the router it passes
procedure clear_claims(n: node_t; x: pkt_t);
begin
  if lclaim[n] = x then
    lclaim[n] := NP;
  end;
  for p: port_t do
    if claim[n][p] = x then
      claim[n][p] := NP;
    end;
  end;
end;

-- search step at one router: take the next free candidate
const
  TAKEN: 0;
  NO_CAND: 1;
  NO_TTL: 2;

procedure try_next(var r: rec_t; n: node_t; src: 0..4; excl: 0..4; var res: 0..2);
var
  p: port_t;
  x: pkt_t;
  prod: boolean;
  m: msg_t;
begin
  x := r.own;
  res := NO_CAND;
  for phase: 0..1 do
    for i: port_t do
      p := port_at(i);
      prod := productive(n, pk[x].dst, p);
      if res = NO_CAND & has_nbr(n, p) & !r.tried[p] & (excl = NO_PORT | p != excl)
         & (phase = 0) = prod then
        if dead[n][p] | (VERDICT & dead_end(n, p, pk[x].dst)) then
          r.tried[p] := true;
        elsif !prod & r.bud = 0 then
          -- budget refusal, the port stays untried
        elsif !isundefined(ovc[n][p].own) then
          r.tried[p] := true;
          -- only a hop of the same attempt is a loop, a fragment of an
          -- earlier attempt is busy like any other circuit
          if ovc[n][p].own != x | ovc[n][p].att != r.att then
            r.busy := true;
            note_claim(n, p, x);
          end;
        elsif claim[n][p] < x then
          r.tried[p] := true;
          r.busy := true;
        elsif r.ttl = 0 then
          res := NO_TTL;
        else
          r.tried[p] := true;
          ovc[n][p].own := x;
          ovc[n][p].att := r.att;
          ovc[n][p].src := src;
          ovc[n][p].com := false;
          ovc[n][p].cpl := false;
          ovc[n][p].sent := false;
          ovc[n][p].tsent := false;
          if !CLAIMS_KEPT then
            claim[n][p] := NP;
          end;
          r.outp := p;
          r.ttl := r.ttl - 1;
          undefine m;
          m.kind := PROBE;
          m.pkt := x;
          m.ttl := r.ttl;
          m.bud := (prod ? r.bud : r.bud - 1);
          m.u := r.u;
          m.hold := r.hold;
          m.busy := r.busy;
          m.att := r.att;
          send(n, p, m);
          res := TAKEN;
        end;
      end;
    end;
  end;
end;

-- switch router decisions

procedure enter_backoff(x: pkt_t);
begin
  pk[x].ph := BACKOFF;
  pk[x].nsent := 0;
  if SHARED_TTL then
    pk[x].ttl := srec[x].ttl;
  end;
  undefine srec[x];
end;

procedure switch_fail(x: pkt_t; ttl_out: boolean);
begin
  if SHARED_TTL then
    if ttl_out then
      give_notice(x, (srec[x].busy ? SLVERR : DECERR));
    elsif srec[x].busy then
      enter_backoff(x);
    else
      give_notice(x, DECERR);
    end;
  else
    if !srec[x].busy & (!ttl_out | srec[x].hold) then
      give_notice(x, DECERR);
    else
      enter_backoff(x);
    end;
  end;
end;

procedure switch_search(x: pkt_t);
var res: 0..2;
begin
  try_next(srec[x], pk[x].src, FROM_SWITCH, pk[x].inport, res);
  if res != TAKEN then
    switch_fail(x, res = NO_TTL);
  end;
end;

-- the switch router next to a cut-off destination launches no probe
procedure switch_launch(x: pkt_t);
begin
  if next_to(pk[x].src, pk[x].dst) & cut_off(pk[x].dst) then
    pk[x].near := true;
    if VERDICT then
      give_notice(x, DECERR);
      return;
    end;
  end;
  switch_search(x);
end;

procedure switch_killed(x: pkt_t; c: cause_t; cut: boolean; ttl: ttl_t; busy: boolean);
begin
  srec[x].outp := NONE;
  if cut then
    finish_switch(x);
  elsif pk[x].cpl then
    give_notice(x, SLVERR);
  else
    srec[x].busy := srec[x].busy | busy;
    srec[x].ttl := ttl;
    if c = UNREACH then
      give_notice(x, DECERR);
    elsif SHARED_TTL then
      if c = TTL_OUT then
        give_notice(x, (srec[x].busy ? SLVERR : DECERR));
      else
        enter_backoff(x);
      end;
    else
      if c = TTL_OUT & srec[x].hold & !srec[x].busy then
        give_notice(x, DECERR);
      else
        enter_backoff(x);
      end;
    end;
  end;
end;

procedure switch_check_done(x: pkt_t);
begin
  if pk[x].ph = SEARCH & pk[x].cpl & pk[x].nsent = pk[x].flits then
    finish_switch(x);
  end;
end;

-- record release

-- credits return at once, so the upstream end goes when its last condition does
procedure try_release(n: node_t; p: port_t);
begin
  if !isundefined(ovc[n][p].own) then
    if ovc[n][p].tsent & (TAIL_FREES_HOP | ovc[n][p].cpl)
       & !data_in_flight(n, p) & isundefined(rec[nbr(n, p)][opp(p)].own) then
      undefine ovc[n][p];
    end;
  end;
end;

procedure free_rec(n: node_t; ip: port_t);
begin
  if rec[n][ip].outp = LOC then
    undefine lown[n];
  end;
  undefine rec[n][ip];
  try_release(nbr(n, ip), opp(ip));
end;

procedure drop_search_state(var r: rec_t);
begin
  undefine r.tried;
  undefine r.bud;
  undefine r.u;
  undefine r.ttl;
  undefine r.busy;
  undefine r.hold;
  undefine r.att;
end;

procedure clear_buffer(var r: rec_t);
begin
  r.bn := 0;
  undefine r.bidx;
  undefine r.btail;
  undefine r.bpois;
  r.ptail := false;
end;

procedure maybe_free(n: node_t; ip: port_t);
begin
  if !isundefined(rec[n][ip].own) then
    if rec[n][ip].tout & (TAIL_FREES_HOP | rec[n][ip].cpl) then
      free_rec(n, ip);
    end;
  end;
end;

-- the front of a search: forward, back off or kill

procedure kill_from(n: node_t; ip: port_t; c: cause_t);
begin
  send_kill(n, ip, rec[n][ip].own, c, false, rec[n][ip].ttl, rec[n][ip].busy);
  rec[n][ip].kil := true;
  rec[n][ip].outp := NONE;
  clear_buffer(rec[n][ip]);
  drop_search_state(rec[n][ip]);
end;

procedure backtrack(n: node_t; ip: port_t; res: 0..2);
begin
  if rec[n][ip].indead then
    free_rec(n, ip);
  elsif res = NO_TTL | rec[n][ip].ttl = 0 then
    kill_from(n, ip, TTL_OUT);
  elsif rec[n][ip].u >= 1 then
    send_nack(n, ip, rec[n][ip].own, rec[n][ip].u - 1, rec[n][ip].ttl - 1, rec[n][ip].busy);
    free_rec(n, ip);
  else
    kill_from(n, ip, STUCK);
  end;
end;

procedure router_search(n: node_t; ip: port_t);
var res: 0..2;
begin
  rec[n][ip].outp := NONE;
  try_next(rec[n][ip], n, ip, ip, res);
  if res != TAKEN then
    backtrack(n, ip, res);
  end;
end;

procedure dest_accept(n: node_t; ip: port_t);
var x: pkt_t;
begin
  x := rec[n][ip].own;
  if !isundefined(lown[n]) then
    rec[n][ip].busy := true;
    if lown[n] != x then
      note_lclaim(n, x);
    end;
    backtrack(n, ip, NO_CAND);
  elsif lclaim[n] < x then
    rec[n][ip].busy := true;
    backtrack(n, ip, NO_CAND);
  else
    lown[n] := x;
    if CLAIMS_KEPT then
      clear_claims(n, x);
    else
      lclaim[n] := NP;
    end;
    rec[n][ip].outp := LOC;
    rec[n][ip].cpl := true;
    drop_search_state(rec[n][ip]);
    send_simple(n, ip, COMPLETE, x);
  end;
end;

-- message handling, forward direction

procedure on_probe(n: node_t; ip: port_t; m: msg_t);
var u: 0..TTL_INIT+1;
begin
  assert isundefined(rec[n][ip].own) "probe on a VC whose record is still held";
  undefine rec[n][ip];
  rec[n][ip].own := m.pkt;
  for p: port_t do
    rec[n][ip].tried[p] := false;
  end;
  rec[n][ip].bud := m.bud;
  rec[n][ip].ttl := m.ttl;
  rec[n][ip].busy := m.busy;
  rec[n][ip].hold := m.hold;
  rec[n][ip].att := m.att;
  rec[n][ip].cpl := false;
  rec[n][ip].kil := false;
  rec[n][ip].indead := false;
  rec[n][ip].got := false;
  rec[n][ip].bn := 0;
  rec[n][ip].tin := false;
  rec[n][ip].tout := false;
  rec[n][ip].ptail := false;
  rec[n][ip].outp := NONE;

  -- accept the hop, committing hop m - K once u exceeds the K of the probe
  u := m.u + 1;
  if !m.hold & u > k_of(m.pkt) then
    send_ack(n, ip, m.pkt, k_of(m.pkt));
    u := k_of(m.pkt);
  end;
  assert u <= TTL_INIT "uncommitted count out of range";
  rec[n][ip].u := u;

  if next_to(n, pk[m.pkt].dst) & cut_off(pk[m.pkt].dst) then
    pk[m.pkt].near := true;
  end;
  if n = pk[m.pkt].dst then
    dest_accept(n, ip);
  elsif VERDICT & next_to(n, pk[m.pkt].dst) & cut_off(pk[m.pkt].dst) then
    kill_from(n, ip, UNREACH);
  else
    router_search(n, ip);
  end;
end;

procedure on_data(n: node_t; ip: port_t; m: msg_t);
var u: node_t; p: port_t;
begin
  assert !isundefined(rec[n][ip].own) "flit on a VC with no record";
  assert rec[n][ip].own = m.pkt "flit on a VC of another circuit";
  if !rec[n][ip].kil then
    u := nbr(n, ip);
    p := opp(ip);
    if !isundefined(ovc[u][p].own) then
      assert ovc[u][p].com "flit in an uncommitted hop";
    end;
    assert rec[n][ip].bn = 0 "flit without a credit";
    rec[n][ip].bn := 1;
    rec[n][ip].bidx := m.idx;
    rec[n][ip].btail := m.tail;
    rec[n][ip].bpois := m.pois;
    rec[n][ip].got := true;
    if m.tail then
      rec[n][ip].tin := true;
    end;
  end;
end;

procedure on_abort(n: node_t; ip: port_t; m: msg_t);
var o: outp_t;
begin
  assert !isundefined(rec[n][ip].own) "ABORT on a VC with no record";
  assert rec[n][ip].own = m.pkt "ABORT on a VC of another circuit";
  if !rec[n][ip].kil then
    assert rec[n][ip].cpl "ABORT into an unfinished search";
    o := rec[n][ip].outp;
    if o < 4 then
      assert ovc[n][o].own = m.pkt "ABORT forwarded onto a foreign hop";
      send_simple(n, o, ABORT, m.pkt);
      undefine ovc[n][o];
    end;
  end;
  free_rec(n, ip);
end;

-- message handling, backward direction

procedure on_ack(n: node_t; p: port_t; m: msg_t);
var s: 0..4;
begin
  if m.dist = 0 then
    ovc[n][p].com := true;
  else
    s := ovc[n][p].src;
    assert s != FROM_SWITCH "ACK passed the switch router";
    assert rec[n][s].u >= 1 "ACK commits a hop that u does not count";
    rec[n][s].u := rec[n][s].u - 1;
    if !rec[n][s].indead then
      send_ack(n, s, m.pkt, m.dist - 1);
    end;
  end;
end;

procedure on_nack(n: node_t; p: port_t; m: msg_t);
var
  s: 0..4;
  x: pkt_t;
begin
  x := m.pkt;
  assert !ovc[n][p].com "NACK for a committed hop";
  s := ovc[n][p].src;
  undefine ovc[n][p];
  if s = FROM_SWITCH then
    assert m.u = 0 "u is not zero at the switch router";
    srec[x].ttl := m.ttl;
    srec[x].busy := srec[x].busy | m.busy;
    srec[x].outp := NONE;
    switch_search(x);
  elsif rec[n][s].indead then
    free_rec(n, s);
  else
    assert m.u = rec[n][s].u "u carried by NACK disagrees with the record";
    rec[n][s].ttl := m.ttl;
    rec[n][s].busy := rec[n][s].busy | m.busy;
    router_search(n, s);
  end;
end;

procedure on_complete(n: node_t; p: port_t; m: msg_t);
var
  s: 0..4;
  x: pkt_t;
begin
  x := m.pkt;
  ovc[n][p].com := true;
  ovc[n][p].cpl := true;
  s := ovc[n][p].src;
  if CLAIMS_KEPT then
    clear_claims(n, x);
  end;
  try_release(n, p);
  if s = FROM_SWITCH then
    pk[x].cpl := true;
    drop_search_state(srec[x]);
    switch_check_done(x);
  else
    assert !isundefined(rec[n][s].own) "COMPLETE finds no circuit record";
    assert rec[n][s].own = x "COMPLETE finds another circuit's record";
    rec[n][s].cpl := true;
    drop_search_state(rec[n][s]);
    if rec[n][s].indead then
      if !rec[n][s].got then
        send_simple(n, p, ABORT, x);
        undefine ovc[n][p];
        free_rec(n, s);
      else
        maybe_free(n, s);
      end;
    else
      send_simple(n, s, COMPLETE, x);
      maybe_free(n, s);
    end;
  end;
end;

procedure on_kill(n: node_t; p: port_t; m: msg_t);
var
  s: 0..4;
  x: pkt_t;
begin
  x := m.pkt;
  assert !ovc[n][p].cpl "KILL after COMPLETE on one hop";
  s := ovc[n][p].src;
  send_simple(n, p, ABORT, x);
  undefine ovc[n][p];
  if s = FROM_SWITCH then
    switch_killed(x, m.cause, m.cut, m.ttl, m.busy);
  elsif isundefined(rec[n][s].own) then
    error "KILL finds no circuit record";
  elsif rec[n][s].indead then
    free_rec(n, s);
  else
    send_kill(n, s, x, m.cause, m.cut, m.ttl, m.busy);
    rec[n][s].kil := true;
    rec[n][s].outp := NONE;
    clear_buffer(rec[n][s]);
    drop_search_state(rec[n][s]);
  end;
end;

procedure receive(n: node_t; p: port_t; m: msg_t);
begin
  switch m.kind
  case PROBE: on_probe(n, p, m);
  case DATA: on_data(n, p, m);
  case ABORT: on_abort(n, p, m);
  else
    assert !isundefined(ovc[n][p].own) "circuit message for a released hop";
    assert ovc[n][p].own = m.pkt "circuit message for another circuit's hop";
    switch m.kind
    case ACK: on_ack(n, p, m);
    case NACK: on_nack(n, p, m);
    case COMPLETE: on_complete(n, p, m);
    else on_kill(n, p, m);
    end;
  end;
end;

-- link death, one side at a time

procedure upstream_dead(n: node_t; p: port_t);
var
  x: pkt_t;
  s: 0..4;
  cut: boolean;
begin
  if isundefined(ovc[n][p].own) then
    return;
  end;
  x := ovc[n][p].own;
  s := ovc[n][p].src;
  if ovc[n][p].com & (ovc[n][p].cpl | ovc[n][p].sent) then
    pk[x].hit := true;
  end;

  if !ovc[n][p].com then
    -- an uncommitted hop counts as NACK(dead)
    undefine ovc[n][p];
    if s = FROM_SWITCH then
      srec[x].outp := NONE;
      switch_search(x);
    elsif rec[n][s].indead then
      free_rec(n, s);
    else
      router_search(n, s);
    end;
  elsif !ovc[n][p].cpl then
    cut := ovc[n][p].sent;
    undefine ovc[n][p];
    if s = FROM_SWITCH then
      switch_killed(x, LINK_DEAD, cut, srec[x].ttl, srec[x].busy);
    elsif rec[n][s].indead then
      free_rec(n, s);
    else
      send_kill(n, s, x, LINK_DEAD, cut, rec[n][s].ttl, rec[n][s].busy);
      rec[n][s].kil := true;
      rec[n][s].outp := NONE;
      clear_buffer(rec[n][s]);
      drop_search_state(rec[n][s]);
    end;
  else
    -- after COMPLETE nothing goes back, the rest of the packet is dropped here
    undefine ovc[n][p];
    if s = FROM_SWITCH then
      if pk[x].ph = SEARCH then
        pk[x].nsent := pk[x].flits;
        switch_check_done(x);
      end;
    elsif !isundefined(rec[n][s].own) then
      if rec[n][s].own = x & rec[n][s].outp = p then
        rec[n][s].outp := DROP;
      end;
    end;
  end;
end;

procedure downstream_dead(n: node_t; ip: port_t);
var o: outp_t;
begin
  if isundefined(rec[n][ip].own) then
    return;
  end;
  rec[n][ip].indead := true;
  o := rec[n][ip].outp;
  if rec[n][ip].kil then
    free_rec(n, ip);
  elsif rec[n][ip].got then
    if !rec[n][ip].tin then
      rec[n][ip].tin := true;
      if rec[n][ip].bn = 0 then
        rec[n][ip].bn := 1;
        rec[n][ip].bidx := FMAX;
        rec[n][ip].btail := true;
        rec[n][ip].bpois := true;
      else
        rec[n][ip].ptail := true;
      end;
    end;
  elsif rec[n][ip].cpl | o = DROP then
    if o < 4 then
      send_simple(n, o, ABORT, rec[n][ip].own);
      undefine ovc[n][o];
    end;
    free_rec(n, ip);
  end;
end;

-- rule guards

function has_credit(n: node_t; o: port_t): boolean;
begin
  if isundefined(rec[nbr(n, o)][opp(o)].own) then
    return true;
  end;
  return rec[nbr(n, o)][opp(o)].bn = 0;
end;

function g_send(x: pkt_t): boolean;
var n: node_t; o: outp_t;
begin
  if pk[x].ph != SEARCH then
    return false;
  end;
  if pk[x].nsent >= pk[x].flits then
    return false;
  end;
  n := pk[x].src;
  if isundefined(srec[x].outp) then
    return false;
  end;
  o := srec[x].outp;
  if o >= 4 then
    return false;
  end;
  if !ovc[n][o].com then
    return false;
  end;
  if data_in_flight(n, o) then
    return false;
  end;
  return has_credit(n, o);
end;

function g_forward(n: node_t; ip: port_t): boolean;
var o: outp_t;
begin
  if isundefined(rec[n][ip].own) then
    return false;
  end;
  if rec[n][ip].bn = 0 | rec[n][ip].kil then
    return false;
  end;
  o := rec[n][ip].outp;
  if o = LOC | o = DROP then
    return true;
  end;
  if o >= 4 then
    return false;
  end;
  if !ovc[n][o].com | data_in_flight(n, o) then
    return false;
  end;
  return has_credit(n, o);
end;

function absent(x: pkt_t; claims: boolean): boolean;
begin
  for n: node_t do
    if claims & lclaim[n] = x then
      return false;
    end;
    if !isundefined(lown[n]) then
      if lown[n] = x then
        return false;
      end;
    end;
    for p: port_t do
      if claims & claim[n][p] = x then
        return false;
      end;
      if !isundefined(ovc[n][p].own) then
        if ovc[n][p].own = x then
          return false;
        end;
      end;
      if !isundefined(rec[n][p].own) then
        if rec[n][p].own = x then
          return false;
        end;
      end;
      for i: 0..CAP-1 do
        if i < ch[n][p].cnt then
          if ch[n][p].m[i].pkt = x then
            return false;
          end;
        end;
      end;
    end;
  end;
  return true;
end;

-- The backoff doubles after every busy failure, so after FAIR_AFTER retries
-- it outlasts every circuit and claim still in the network and the older
-- packet goes first.
function claimed_held(x: pkt_t; y: pkt_t): boolean;
begin
  for n: node_t do
    if lclaim[n] = x & !isundefined(lown[n]) then
      if lown[n] = y then
        return true;
      end;
    end;
    for p: port_t do
      if claim[n][p] = x & !isundefined(ovc[n][p].own) then
        if ovc[n][p].own = y then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

-- Retry rule 1 stands for capped backoffs and kept claims. The older packet's
-- retry H cycles after its claims finds every port it claimed free of the
-- younger packet. The younger packet retries at any step for its first
-- YOUNG_FREE attempts, so it can meet the older one's claims, and then waits
-- until the older one is done and its circuits and claims are gone.
-- Retry rule 0 is the replaced rule, a backoff that outlasts everything.
function g_retry(x: pkt_t): boolean;
var y: pkt_t;
begin
  if pk[x].ph != BACKOFF then
    return false;
  end;
  if pk[x].att < FAIR_AFTER then
    return true;
  end;
  y := 1 - x;
  if RETRY_RULE = 1 then
    if x < y then
      return absent(x, false) & (!pk[y].used | !claimed_held(x, y));
    elsif pk[x].att < YOUNG_FREE then
      return true;
    else
      return absent(x, false) & pk[y].ph = DONE & absent(y, true);
    end;
  end;
  return absent(x, false) & absent(y, y < x) & (pk[y].ph = DONE | (pk[y].ph = BACKOFF & x < y));
end;

function has_claims(x: pkt_t): boolean;
begin
  for n: node_t do
    if lclaim[n] = x then
      return true;
    end;
    for p: port_t do
      if claim[n][p] = x then
        return true;
      end;
    end;
  end;
  return false;
end;

function busy_work(): boolean;
begin
  for x: pkt_t do
    if pk[x].ph = IDLE | g_send(x) | g_retry(x) | (pk[x].ph = DONE & has_claims(x)) then
      return true;
    end;
  end;
  for i: dlink_t do
    if ch[dl_node(i)][dl_port(i)].cnt > 0 | g_forward(dl_node(i), dl_port(i)) then
      return true;
    end;
  end;
  return false;
end;

function quiet(): boolean;
begin
  for x: pkt_t do
    if pk[x].ph != DONE then
      return false;
    end;
  end;
  for n: node_t do
    if !isundefined(lown[n]) | lclaim[n] != NP then
      return false;
    end;
    for p: port_t do
      if ch[n][p].cnt > 0 | !isundefined(rec[n][p].own) | !isundefined(ovc[n][p].own)
         | claim[n][p] != NP then
        return false;
      end;
    end;
  end;
  return true;
end;

-- rules

ruleset x: pkt_t do
  rule "switch router launches probe"
    pk[x].ph = IDLE
  ==>
  begin
    pk[x].ph := SEARCH;
    undefine srec[x];
    srec[x].own := x;
    for p: port_t do
      srec[x].tried[p] := false;
    end;
    srec[x].bud := BUDGET;
    srec[x].u := 0;
    srec[x].ttl := TTL_INIT;
    srec[x].busy := false;
    srec[x].hold := false;
    srec[x].att := 0;
    srec[x].outp := NONE;
    switch_launch(x);
  end;

  rule "switch router retries in hold mode"
    g_retry(x)
  ==>
  begin
    assert pk[x].att < MAX_ATTEMPTS "retry bound exceeded";
    assert !CHECK_NEAR | !pk[x].near "retried after reaching a neighbor of its cut-off destination";
    pk[x].att := pk[x].att + 1;
    pk[x].ph := SEARCH;
    undefine srec[x];
    srec[x].own := x;
    for p: port_t do
      srec[x].tried[p] := false;
    end;
    srec[x].bud := BUDGET;
    srec[x].u := 0;
    if SHARED_TTL then
      srec[x].ttl := pk[x].ttl;
    else
      srec[x].ttl := TTL_INIT;
    end;
    undefine pk[x].ttl;
    srec[x].busy := false;
    srec[x].hold := true;
    srec[x].att := pk[x].att;
    srec[x].outp := NONE;
    switch_launch(x);
  end;

  rule "switch router releases flit"
    g_send(x)
  ==>
  var n: node_t; o: port_t;
  begin
    n := pk[x].src;
    o := srec[x].outp;
    send_data(n, o, x, pk[x].nsent, pk[x].nsent = pk[x].flits - 1, false);
    ovc[n][o].sent := true;
    if pk[x].nsent = pk[x].flits - 1 then
      ovc[n][o].tsent := true;
    end;
    pk[x].nsent := pk[x].nsent + 1;
    switch_check_done(x);
  end;
end;

ruleset i: dlink_t do
  rule "link delivers word"
    ch[dl_node(i)][dl_port(i)].cnt > 0
  ==>
  var n: node_t; p: port_t; m: msg_t;
  begin
    n := dl_node(i);
    p := dl_port(i);
    m := ch[n][p].m[0];
    for j: 0..CAP-2 do
      if j + 1 < ch[n][p].cnt then
        ch[n][p].m[j] := ch[n][p].m[j + 1];
      end;
    end;
    undefine ch[n][p].m[ch[n][p].cnt - 1];
    ch[n][p].cnt := ch[n][p].cnt - 1;
    receive(nbr(n, p), opp(p), m);
  end;

  rule "router forwards flit"
    g_forward(dl_node(i), dl_port(i))
  ==>
  var n: node_t; p: port_t; o: outp_t; x: pkt_t; tail: boolean;
  begin
    n := dl_node(i);
    p := dl_port(i);
    o := rec[n][p].outp;
    x := rec[n][p].own;
    tail := rec[n][p].btail;
    if o < 4 then
      send_data(n, o, x, rec[n][p].bidx, tail, rec[n][p].bpois);
      ovc[n][o].sent := true;
      if tail then
        ovc[n][o].tsent := true;
      end;
    elsif o = LOC then
      deliver(x, rec[n][p].bidx, tail, rec[n][p].bpois);
    end;
    rec[n][p].bn := 0;
    undefine rec[n][p].bidx;
    undefine rec[n][p].btail;
    undefine rec[n][p].bpois;
    if tail then
      rec[n][p].tout := true;
    end;
    if rec[n][p].ptail then
      rec[n][p].ptail := false;
      rec[n][p].bn := 1;
      rec[n][p].bidx := FMAX;
      rec[n][p].btail := true;
      rec[n][p].bpois := true;
    end;
    maybe_free(n, p);
  end;
end;

ruleset l: link_t do
  rule "link dies"
    dyn_left > 0 & !dead[link_node(l)][link_port(l)] & busy_work()
  ==>
  var n: node_t; p: port_t; m: node_t; q: port_t;
  begin
    n := link_node(l);
    p := link_port(l);
    m := nbr(n, p);
    q := opp(p);
    dead[n][p] := true;
    dead[m][q] := true;
    dyn_left := dyn_left - 1;
    undefine ch[n][p];
    ch[n][p].cnt := 0;
    undefine ch[m][q];
    ch[m][q].cnt := 0;
    upstream_dead(n, p);
    upstream_dead(m, q);
    downstream_dead(m, q);
    downstream_dead(n, p);
  end;
end;

-- A claim is renewed by every retry, so it only times out once its packet is done.
ruleset x: pkt_t do
  rule "claims of a finished packet time out"
    pk[x].ph = DONE & has_claims(x)
  ==>
  begin
    for n: node_t do
      if lclaim[n] = x then
        lclaim[n] := NP;
      end;
      for p: port_t do
        if claim[n][p] = x then
          claim[n][p] := NP;
        end;
      end;
    end;
  end;
end;

rule "network idle"
  quiet()
==>
begin
end;

-- initial state per scenario

procedure kill_link(n: node_t; p: port_t);
begin
  dead[n][p] := true;
  dead[nbr(n, p)][opp(p)] := true;
end;

procedure set_packet(x: pkt_t; s: node_t; d: node_t; f: 1..FMAX);
begin
  pk[x].used := true;
  pk[x].src := s;
  pk[x].dst := d;
  pk[x].inport := NO_PORT;
  pk[x].flits := f;
  pk[x].ph := IDLE;
  pk[x].nsent := 0;
  pk[x].att := 0;
  pk[x].cpl := false;
  pk[x].nrecv := 0;
  pk[x].deliv := NOTHING;
  pk[x].notice := NO_NOTICE;
  pk[x].ncompl := 0;
  pk[x].hit := false;
  pk[x].near := false;
end;

startstate "switch routers hold both packets"
begin
  undefine ch;
  undefine rec;
  undefine srec;
  undefine ovc;
  undefine lown;
  undefine pk;
  for n: node_t do
    rdead[n] := false;
    lclaim[n] := NP;
    for p: port_t do
      ch[n][p].cnt := 0;
      dead[n][p] := false;
      claim[n][p] := NP;
    end;
  end;

  switch SCENARIO
  case 1:
    -- detour around one dead link, both packets at one switch router
    kill_link(0, 1);
    set_packet(0, 0, 2, 2);
    set_packet(1, 0, 2, 1);
    dyn_left := 0;
  case 2:
    -- dead center router, crossing detours
    rdead[4] := true;
    for p: port_t do
      kill_link(4, p);
    end;
    set_packet(0, 3, 5, 2);
    set_packet(1, 1, 7, 1);
    dyn_left := 0;
  case 5:
    -- one packet, a second link dies at any step
    kill_link(0, 1);
    set_packet(0, 0, 2, 2);
    set_packet(1, 0, 2, 1);
    pk[1].used := false;
    pk[1].ph := DONE;
    dyn_left := 1;
  case 6:
    -- corner cut off, both switch routers away from it
    kill_link(5, 0);
    kill_link(7, 1);
    kill_link(2, 0);
    kill_link(0, 1);
    set_packet(0, 2, 8, 1);
    set_packet(1, 0, 8, 1);
    dyn_left := 0;
  case 7:
    -- two live tiles that nothing reaches
    kill_link(6, 1);
    kill_link(4, 0);
    kill_link(5, 0);
    set_packet(0, 5, 8, 1);
    set_packet(1, 4, 7, 1);
    dyn_left := 0;
  case 3:
    -- corner cut off, both packets unreachable
    kill_link(5, 0);
    kill_link(7, 1);
    set_packet(0, 5, 8, 1);
    set_packet(1, 7, 8, 1);
    dyn_left := 0;
  else
    -- corner cut off, the younger packet reachable
    kill_link(5, 0);
    kill_link(7, 1);
    set_packet(0, 5, 8, 1);
    set_packet(1, 7, 5, 1);
    dyn_left := 0;
  end;
end;

-- properties

invariant "quiet network has every VC free and one completion per packet"
  quiet() ->
  forall x: pkt_t do
    pk[x].used ->
    (pk[x].ncompl <= 1
     & (!pk[x].hit -> pk[x].ncompl = 1)
     & ((!pk[x].hit & reachable(pk[x].src, pk[x].dst)) -> pk[x].deliv = WHOLE)
     & (pk[x].deliv = POISONED -> pk[x].hit))
  end;
