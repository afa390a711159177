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
  -- link that may die in scenarios 5 and 8, LINKS for any link
  DYN_LINK: 12;
  -- cases a run must reach as covers, 0 none, 1 tags, 2 tags and link deaths
  COVERS: 0;

  -- rules that the models replaced, kept to reproduce their counterexamples
  TAIL_FREES_HOP: false;
  SHARED_TTL: false;
  CLAIMS: true;
  VERDICT: true;
  CHECK_NEAR: true;
  CLAIMS_KEPT: true;
  RETRY_RULE: 1;
  YOUNG_FREE: 4;
  MATCH_TAG: true;
  DISCARD_AFTER_TAIL: false;

  NP: 2;
  LOC: 4;
  NONE: 5;
  DROP: 6;
  FROM_SWITCH: 4;
  NO_PORT: 4;
  NO_TAG: 2;
  LINKS: 12;

type
  node_t: 0..8;
  port_t: 0..3;
  outp_t: 0..6;
  tag_t: 0..1;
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

  -- a flit carries the tag only for the checks, the routers never read it
  msg_t: record
    kind: kind_t;
    pkt: pkt_t;
    tag: tag_t;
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

  -- a probe arrival held back, with what the probe step reads
  wait_t: record
    pkt: pkt_t;
    tag: tag_t;
    ttl: ttl_t;
    bud: bud_t;
    u: u_t;
    hold: boolean;
    busy: boolean;
    att: att_t;
  end;

  chan_t: record
    cnt: 0..CAP;
    m: array [0..CAP-1] of msg_t;
  end;

  -- circuit record of one input VC and tag (also the switch router's own record)
  rec_t: record
    own: pkt_t;
    outp: outp_t;
    otag: tag_t;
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
    tin: boolean;
    tout: boolean;
  end;

  -- one-flit input VC, shared by both tags; pkt and tag are for the checks
  buf_t: record
    full: boolean;
    pkt: pkt_t;
    tag: tag_t;
    idx: idx_t;
    tail: boolean;
    pois: boolean;
    ptail: boolean;
  end;

  -- upstream end of a hop
  ovc_t: record
    own: pkt_t;
    att: att_t;
    src: 0..4;
    stag: tag_t;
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
    held: 0..FMAX;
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
  rec: array [node_t] of array [port_t] of array [tag_t] of rec_t;
  buf: array [node_t] of array [port_t] of buf_t;
  srec: array [pkt_t] of rec_t;
  ovc: array [node_t] of array [port_t] of array [tag_t] of ovc_t;
  lown: array [node_t] of pkt_t;
  claim: array [node_t] of array [port_t] of claim_t;
  lclaim: array [node_t] of claim_t;
  dead: array [node_t] of array [port_t] of boolean;
  rdead: array [node_t] of boolean;
  dyn_left: 0..2;
  pk: array [pkt_t] of pk_t;
  -- both packets in one normal VC of their switch router, its front and read port
  shared: boolean;
  front: claim_t;
  reader: claim_t;
  -- probe arrival that waits for the other tag's discard to end
  waiting: array [node_t] of array [port_t] of wait_t;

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

procedure send_simple(n: node_t; p: port_t; k: kind_t; x: pkt_t; t: tag_t);
var m: msg_t;
begin
  undefine m;
  m.kind := k;
  m.pkt := x;
  m.tag := t;
  send(n, p, m);
end;

procedure send_ack(n: node_t; p: port_t; x: pkt_t; t: tag_t; d: dist_t);
var m: msg_t;
begin
  undefine m;
  m.kind := ACK;
  m.pkt := x;
  m.tag := t;
  m.dist := d;
  send(n, p, m);
end;

procedure send_nack(n: node_t; p: port_t; x: pkt_t; t: tag_t; u: u_t; ttl: ttl_t; busy: boolean);
var m: msg_t;
begin
  undefine m;
  m.kind := NACK;
  m.pkt := x;
  m.tag := t;
  m.u := u;
  m.ttl := ttl;
  m.busy := busy;
  send(n, p, m);
end;

procedure send_kill(n: node_t; p: port_t; x: pkt_t; t: tag_t; c: cause_t; cut: boolean; ttl: ttl_t;
                    busy: boolean);
var m: msg_t;
begin
  undefine m;
  m.kind := KILL;
  m.pkt := x;
  m.tag := t;
  m.cause := c;
  m.cut := cut;
  m.ttl := ttl;
  m.busy := busy;
  send(n, p, m);
end;

procedure send_data(n: node_t; p: port_t; x: pkt_t; t: tag_t; i: idx_t; tail: boolean; pois: boolean);
var m: msg_t;
begin
  undefine m;
  m.kind := DATA;
  m.pkt := x;
  m.tag := t;
  m.idx := i;
  m.tail := tail;
  m.pois := pois;
  send(n, p, m);
end;

-- hop VCs and tags

function valid(n: node_t; p: port_t; t: tag_t): boolean;
begin
  return !isundefined(ovc[n][p][t].own);
end;

function held(n: node_t; ip: port_t; t: tag_t): boolean;
begin
  return !isundefined(rec[n][ip][t].own);
end;

-- every credit back: nothing on the wire and the downstream VC empty
function credit_full(n: node_t; p: port_t): boolean;
begin
  return !data_in_flight(n, p) & !buf[nbr(n, p)][opp(p)].full;
end;

-- lowest tag of a VC that is free for a new circuit, NO_TAG if none
function free_tag(n: node_t; p: port_t): 0..NO_TAG;
var t: 0..NO_TAG;
begin
  t := NO_TAG;
  for i: tag_t do
    if valid(n, p, i) then
      if !ovc[n][p][i].tsent then
        return NO_TAG;
      end;
    elsif t = NO_TAG then
      t := i;
    end;
  end;
  if !credit_full(n, p) then
    return NO_TAG;
  end;
  return t;
end;

function is_loop(n: node_t; p: port_t; x: pkt_t; a: att_t): boolean;
begin
  for t: tag_t do
    if valid(n, p, t) then
      if ovc[n][p][t].own = x & ovc[n][p][t].att = a & !ovc[n][p][t].cpl then
        return true;
      end;
    end;
  end;
  return false;
end;

-- a killed record discards its VC until its ABORT while its tail has not left
function discarding(n: node_t; ip: port_t; t: tag_t): boolean;
begin
  if !held(n, ip, t) then
    return false;
  end;
  return rec[n][ip][t].kil & (DISCARD_AFTER_TAIL | !rec[n][ip][t].tout);
end;

-- the record of a VC that receives its flits: valid and its tail not yet out
function data_owner(n: node_t; ip: port_t): 0..NO_TAG;
var d: 0..NO_TAG;
begin
  d := NO_TAG;
  for t: tag_t do
    if held(n, ip, t) then
      if !rec[n][ip][t].tout then
        assert d = NO_TAG "two data owners in one VC";
        d := t;
      end;
    end;
  end;
  return d;
end;

-- tag a message acts on: its own, or with the replaced rule the lowest one in use
function entry_tag(n: node_t; p: port_t; m: msg_t): tag_t;
begin
  if MATCH_TAG | !valid(n, p, 0) then
    return (MATCH_TAG ? m.tag : 1);
  end;
  return 0;
end;

function record_tag(n: node_t; ip: port_t; m: msg_t): tag_t;
begin
  if MATCH_TAG | !held(n, ip, 0) then
    return (MATCH_TAG ? m.tag : 1);
  end;
  return 0;
end;

-- completion bookkeeping

procedure complete_once(x: pkt_t);
begin
  assert pk[x].ncompl = 0 "second completion of one packet";
  pk[x].ncompl := pk[x].ncompl + 1;
end;

-- free the context: release_held after COMPLETE or sink_packet
procedure finish_switch(x: pkt_t);
begin
  pk[x].ph := DONE;
  undefine srec[x];
  undefine pk[x].ttl;
  if reader = x then
    reader := NP;
  end;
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
    assert pk[x].deliv = NOTHING "flit delivered after its packet ended";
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

procedure try_next(var r: rec_t; n: node_t; src: 0..4; stag: tag_t; excl: 0..4; var res: 0..2);
var
  p: port_t;
  x: pkt_t;
  t: 0..NO_TAG;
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
        t := free_tag(n, p);
        if dead[n][p] | (VERDICT & dead_end(n, p, pk[x].dst)) then
          r.tried[p] := true;
        elsif !prod & r.bud = 0 then
          -- budget refusal, the port stays untried
        elsif is_loop(n, p, x, r.att) then
          r.tried[p] := true;
        elsif t = NO_TAG then
          -- a fragment of an earlier attempt is busy like any other circuit
          r.tried[p] := true;
          r.busy := true;
          note_claim(n, p, x);
        elsif claim[n][p] < x then
          r.tried[p] := true;
          r.busy := true;
        elsif r.ttl = 0 then
          res := NO_TTL;
        else
          r.tried[p] := true;
          ovc[n][p][t].own := x;
          ovc[n][p][t].att := r.att;
          ovc[n][p][t].src := src;
          ovc[n][p][t].stag := stag;
          ovc[n][p][t].com := false;
          ovc[n][p][t].cpl := false;
          ovc[n][p][t].sent := false;
          ovc[n][p][t].tsent := false;
          if !CLAIMS_KEPT then
            claim[n][p] := NP;
          end;
          r.outp := p;
          r.otag := t;
          r.ttl := r.ttl - 1;
          undefine m;
          m.kind := PROBE;
          m.pkt := x;
          m.tag := t;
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

-- rewind the context: its held run is read again from the first flit
procedure enter_backoff(x: pkt_t);
begin
  pk[x].ph := BACKOFF;
  pk[x].nsent := 0;
  if reader = x then
    reader := NP;
  end;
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
  try_next(srec[x], pk[x].src, FROM_SWITCH, 0, pk[x].inport, res);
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
  undefine srec[x].otag;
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

-- an entry whose tail was granted stays for the hop's COMPLETE or KILL
procedure try_release(n: node_t; p: port_t; t: tag_t);
begin
  if valid(n, p, t) then
    if ovc[n][p][t].tsent & (TAIL_FREES_HOP | ovc[n][p][t].cpl) then
      undefine ovc[n][p][t];
    end;
  end;
end;

procedure clear_vc(n: node_t; ip: port_t; x: pkt_t; t: tag_t);
begin
  if buf[n][ip].full then
    assert buf[n][ip].pkt = x & buf[n][ip].tag = t "flit of another circuit discarded";
  end;
  undefine buf[n][ip];
  buf[n][ip].full := false;
  buf[n][ip].ptail := false;
end;

-- a record whose tail never passed drains its VC, one whose tail left does not
procedure free_rec(n: node_t; ip: port_t; t: tag_t);
begin
  if rec[n][ip][t].outp = LOC then
    undefine lown[n];
  end;
  if DISCARD_AFTER_TAIL | !rec[n][ip][t].tout then
    clear_vc(n, ip, rec[n][ip][t].own, t);
  end;
  undefine rec[n][ip][t];
end;

procedure discard_vc(n: node_t; ip: port_t; t: tag_t);
begin
  if DISCARD_AFTER_TAIL | !rec[n][ip][t].tout then
    clear_vc(n, ip, rec[n][ip][t].own, t);
  end;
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

procedure maybe_free(n: node_t; ip: port_t; t: tag_t);
begin
  if held(n, ip, t) then
    if rec[n][ip][t].tout & (TAIL_FREES_HOP | rec[n][ip][t].cpl) then
      free_rec(n, ip, t);
    end;
  end;
end;

-- the front of a search: forward, back off or kill

procedure mark_killed(n: node_t; ip: port_t; t: tag_t);
begin
  rec[n][ip][t].kil := true;
  rec[n][ip][t].outp := NONE;
  undefine rec[n][ip][t].otag;
  discard_vc(n, ip, t);
  drop_search_state(rec[n][ip][t]);
end;

procedure kill_from(n: node_t; ip: port_t; t: tag_t; c: cause_t);
begin
  send_kill(n, ip, rec[n][ip][t].own, t, c, false, rec[n][ip][t].ttl, rec[n][ip][t].busy);
  mark_killed(n, ip, t);
end;

procedure backtrack(n: node_t; ip: port_t; t: tag_t; res: 0..2);
begin
  if rec[n][ip][t].indead then
    free_rec(n, ip, t);
  elsif res = NO_TTL | rec[n][ip][t].ttl = 0 then
    kill_from(n, ip, t, TTL_OUT);
  elsif rec[n][ip][t].u >= 1 then
    send_nack(n, ip, rec[n][ip][t].own, t, rec[n][ip][t].u - 1, rec[n][ip][t].ttl - 1,
              rec[n][ip][t].busy);
    free_rec(n, ip, t);
  else
    kill_from(n, ip, t, STUCK);
  end;
end;

procedure router_search(n: node_t; ip: port_t; t: tag_t);
var res: 0..2;
begin
  rec[n][ip][t].outp := NONE;
  undefine rec[n][ip][t].otag;
  try_next(rec[n][ip][t], n, ip, t, ip, res);
  if res != TAKEN then
    backtrack(n, ip, t, res);
  end;
end;

procedure dest_accept(n: node_t; ip: port_t; t: tag_t);
var x: pkt_t;
begin
  x := rec[n][ip][t].own;
  if !isundefined(lown[n]) then
    rec[n][ip][t].busy := true;
    if lown[n] != x then
      note_lclaim(n, x);
    end;
    backtrack(n, ip, t, NO_CAND);
  elsif lclaim[n] < x then
    rec[n][ip][t].busy := true;
    backtrack(n, ip, t, NO_CAND);
  else
    lown[n] := x;
    if CLAIMS_KEPT then
      clear_claims(n, x);
    else
      lclaim[n] := NP;
    end;
    rec[n][ip][t].outp := LOC;
    rec[n][ip][t].cpl := true;
    drop_search_state(rec[n][ip][t]);
    send_simple(n, ip, COMPLETE, x, t);
  end;
end;

-- message handling, forward direction

procedure on_probe(n: node_t; ip: port_t; m: msg_t);
var u: 0..TTL_INIT+1; t: tag_t;
begin
  t := m.tag;
  assert !held(n, ip, t) "probe on a VC whose record is still held";
  if held(n, ip, 1 - t) then
    assert rec[n][ip][1 - t].tout "two data owners in one VC";
  end;
  undefine rec[n][ip][t];
  rec[n][ip][t].own := m.pkt;
  for p: port_t do
    rec[n][ip][t].tried[p] := false;
  end;
  rec[n][ip][t].bud := m.bud;
  rec[n][ip][t].ttl := m.ttl;
  rec[n][ip][t].busy := m.busy;
  rec[n][ip][t].hold := m.hold;
  rec[n][ip][t].att := m.att;
  rec[n][ip][t].cpl := false;
  rec[n][ip][t].kil := false;
  rec[n][ip][t].indead := false;
  rec[n][ip][t].got := false;
  rec[n][ip][t].tin := false;
  rec[n][ip][t].tout := false;
  rec[n][ip][t].outp := NONE;

  -- accept the hop, committing hop m - K once u exceeds the K of the probe
  u := m.u + 1;
  if !m.hold & u > k_of(m.pkt) then
    send_ack(n, ip, m.pkt, t, k_of(m.pkt));
    u := k_of(m.pkt);
  end;
  assert u <= TTL_INIT "uncommitted count out of range";
  rec[n][ip][t].u := u;

  if next_to(n, pk[m.pkt].dst) & cut_off(pk[m.pkt].dst) then
    pk[m.pkt].near := true;
  end;
  if n = pk[m.pkt].dst then
    dest_accept(n, ip, t);
  elsif VERDICT & next_to(n, pk[m.pkt].dst) & cut_off(pk[m.pkt].dst) then
    kill_from(n, ip, t, UNREACH);
  else
    router_search(n, ip, t);
  end;
end;

-- the routers read no tag on a flit, it goes to the VC's data owner
procedure on_data(n: node_t; ip: port_t; m: msg_t);
var u: node_t; p: port_t; d: 0..NO_TAG;
begin
  for t: tag_t do
    if discarding(n, ip, t) then
      assert m.pkt = rec[n][ip][t].own & m.tag = t "flit of another circuit discarded";
      return;
    end;
  end;

  d := data_owner(n, ip);
  assert d != NO_TAG "flit on a VC with no record";
  assert rec[n][ip][d].own = m.pkt & d = m.tag "flit taken by another circuit's record";
  u := nbr(n, ip);
  p := opp(ip);
  if valid(u, p, d) then
    assert ovc[u][p][d].com "flit in an uncommitted hop";
  end;
  assert !buf[n][ip].full "flit without a credit";
  buf[n][ip].full := true;
  buf[n][ip].pkt := m.pkt;
  buf[n][ip].tag := m.tag;
  buf[n][ip].idx := m.idx;
  buf[n][ip].tail := m.tail;
  buf[n][ip].pois := m.pois;
  rec[n][ip][d].got := true;
  if m.tail then
    rec[n][ip][d].tin := true;
  end;
end;

procedure on_abort(n: node_t; ip: port_t; m: msg_t);
var o: outp_t; ot: tag_t; t: tag_t;
begin
  t := record_tag(n, ip, m);
  assert held(n, ip, t) "ABORT on a VC with no record";
  assert rec[n][ip][t].own = m.pkt "ABORT on a VC of another circuit";
  assert t = m.tag "ABORT acts on another tag's record";
  if !rec[n][ip][t].kil then
    assert rec[n][ip][t].cpl "ABORT into an unfinished search";
    o := rec[n][ip][t].outp;
    if o < 4 then
      ot := rec[n][ip][t].otag;
      assert ovc[n][o][ot].own = m.pkt "ABORT forwarded onto a foreign hop";
      send_simple(n, o, ABORT, m.pkt, ot);
      undefine ovc[n][o][ot];
    end;
  end;
  free_rec(n, ip, t);
end;

-- message handling, backward direction

procedure on_ack(n: node_t; p: port_t; t: tag_t; m: msg_t);
var s: 0..4; st: tag_t;
begin
  if m.dist = 0 then
    ovc[n][p][t].com := true;
  else
    s := ovc[n][p][t].src;
    assert s != FROM_SWITCH "ACK passed the switch router";
    st := ovc[n][p][t].stag;
    assert rec[n][s][st].u >= 1 "ACK commits a hop that u does not count";
    rec[n][s][st].u := rec[n][s][st].u - 1;
    if !rec[n][s][st].indead then
      send_ack(n, s, m.pkt, st, m.dist - 1);
    end;
  end;
end;

procedure on_nack(n: node_t; p: port_t; t: tag_t; m: msg_t);
var
  s: 0..4;
  st: tag_t;
  x: pkt_t;
begin
  x := m.pkt;
  assert !ovc[n][p][t].com "NACK for a committed hop";
  s := ovc[n][p][t].src;
  st := ovc[n][p][t].stag;
  undefine ovc[n][p][t];
  if s = FROM_SWITCH then
    assert m.u = 0 "u is not zero at the switch router";
    srec[x].ttl := m.ttl;
    srec[x].busy := srec[x].busy | m.busy;
    srec[x].outp := NONE;
    undefine srec[x].otag;
    switch_search(x);
  elsif rec[n][s][st].indead then
    free_rec(n, s, st);
  else
    assert m.u = rec[n][s][st].u "u carried by NACK disagrees with the record";
    rec[n][s][st].ttl := m.ttl;
    rec[n][s][st].busy := rec[n][s][st].busy | m.busy;
    router_search(n, s, st);
  end;
end;

procedure on_complete(n: node_t; p: port_t; t: tag_t; m: msg_t);
var
  s: 0..4;
  st: tag_t;
  x: pkt_t;
begin
  x := m.pkt;
  ovc[n][p][t].com := true;
  ovc[n][p][t].cpl := true;
  s := ovc[n][p][t].src;
  st := ovc[n][p][t].stag;
  if CLAIMS_KEPT then
    clear_claims(n, x);
  end;
  try_release(n, p, t);
  if s = FROM_SWITCH then
    pk[x].cpl := true;
    drop_search_state(srec[x]);
    switch_check_done(x);
  else
    assert held(n, s, st) "COMPLETE finds no circuit record";
    assert rec[n][s][st].own = x "COMPLETE finds another circuit's record";
    rec[n][s][st].cpl := true;
    drop_search_state(rec[n][s][st]);
    if rec[n][s][st].indead then
      if !rec[n][s][st].got then
        send_simple(n, p, ABORT, x, t);
        undefine ovc[n][p][t];
        free_rec(n, s, st);
      else
        maybe_free(n, s, st);
      end;
    else
      send_simple(n, s, COMPLETE, x, st);
      maybe_free(n, s, st);
    end;
  end;
end;

procedure on_kill(n: node_t; p: port_t; t: tag_t; m: msg_t);
var
  s: 0..4;
  st: tag_t;
  x: pkt_t;
begin
  x := m.pkt;
  assert !ovc[n][p][t].cpl "KILL after COMPLETE on one hop";
  s := ovc[n][p][t].src;
  st := ovc[n][p][t].stag;
  send_simple(n, p, ABORT, x, t);
  undefine ovc[n][p][t];
  if s = FROM_SWITCH then
    switch_killed(x, m.cause, m.cut, m.ttl, m.busy);
  elsif !held(n, s, st) then
    error "KILL finds no circuit record";
  elsif rec[n][s][st].indead then
    free_rec(n, s, st);
  else
    send_kill(n, s, x, st, m.cause, m.cut, m.ttl, m.busy);
    mark_killed(n, s, st);
  end;
end;

procedure receive(n: node_t; p: port_t; m: msg_t);
var t: tag_t;
begin
  switch m.kind
  case PROBE:
    if discarding(n, p, 1 - m.tag) then
      assert isundefined(waiting[n][p].pkt) "two probe arrivals wait on one VC";
      waiting[n][p].pkt := m.pkt;
      waiting[n][p].tag := m.tag;
      waiting[n][p].ttl := m.ttl;
      waiting[n][p].bud := m.bud;
      waiting[n][p].u := m.u;
      waiting[n][p].hold := m.hold;
      waiting[n][p].busy := m.busy;
      waiting[n][p].att := m.att;
    else
      on_probe(n, p, m);
    end;
  case DATA: on_data(n, p, m);
  case ABORT: on_abort(n, p, m);
  else
    t := entry_tag(n, p, m);
    assert valid(n, p, t) "circuit message for a released hop";
    assert ovc[n][p][t].own = m.pkt "circuit message for another circuit's hop";
    assert t = m.tag "circuit message acts on another tag's hop";
    switch m.kind
    case ACK: on_ack(n, p, t, m);
    case NACK: on_nack(n, p, t, m);
    case COMPLETE: on_complete(n, p, t, m);
    else on_kill(n, p, t, m);
    end;
  end;
end;

-- link death, one side at a time

procedure upstream_dead(n: node_t; p: port_t; t: tag_t);
var
  x: pkt_t;
  s: 0..4;
  st: tag_t;
  cut: boolean;
begin
  if !valid(n, p, t) then
    return;
  end;
  x := ovc[n][p][t].own;
  s := ovc[n][p][t].src;
  st := ovc[n][p][t].stag;
  if ovc[n][p][t].com & (ovc[n][p][t].cpl | ovc[n][p][t].sent) then
    pk[x].hit := true;
  end;

  if !ovc[n][p][t].com then
    -- an uncommitted hop counts as NACK(dead)
    undefine ovc[n][p][t];
    if s = FROM_SWITCH then
      srec[x].outp := NONE;
      undefine srec[x].otag;
      switch_search(x);
    elsif rec[n][s][st].indead then
      free_rec(n, s, st);
    else
      router_search(n, s, st);
    end;
  elsif !ovc[n][p][t].cpl then
    -- also behind the tail, where the VC may carry the next circuit
    cut := ovc[n][p][t].sent;
    undefine ovc[n][p][t];
    if s = FROM_SWITCH then
      switch_killed(x, LINK_DEAD, cut, srec[x].ttl, srec[x].busy);
    elsif rec[n][s][st].indead then
      free_rec(n, s, st);
    else
      send_kill(n, s, x, st, LINK_DEAD, cut, rec[n][s][st].ttl, rec[n][s][st].busy);
      mark_killed(n, s, st);
    end;
  else
    -- after COMPLETE nothing goes back, the rest of the packet is dropped here
    undefine ovc[n][p][t];
    if s = FROM_SWITCH then
      if pk[x].ph = SEARCH then
        pk[x].nsent := pk[x].flits;
        switch_check_done(x);
      end;
    elsif held(n, s, st) then
      if rec[n][s][st].own = x & rec[n][s][st].outp = p then
        rec[n][s][st].outp := DROP;
        undefine rec[n][s][st].otag;
      end;
    end;
  end;
end;

-- the poisoned tail goes to the circuit that owns the VC's data
procedure downstream_dead(n: node_t; ip: port_t; t: tag_t);
var o: outp_t;
begin
  if !held(n, ip, t) then
    return;
  end;
  rec[n][ip][t].indead := true;
  o := rec[n][ip][t].outp;
  if rec[n][ip][t].kil then
    free_rec(n, ip, t);
  elsif rec[n][ip][t].got then
    if !rec[n][ip][t].tin then
      rec[n][ip][t].tin := true;
      if !buf[n][ip].full then
        buf[n][ip].full := true;
        buf[n][ip].pkt := rec[n][ip][t].own;
        buf[n][ip].tag := t;
        buf[n][ip].idx := FMAX;
        buf[n][ip].tail := true;
        buf[n][ip].pois := true;
      else
        buf[n][ip].ptail := true;
      end;
    end;
  elsif rec[n][ip][t].cpl | o = DROP then
    if o < 4 then
      send_simple(n, o, ABORT, rec[n][ip][t].own, rec[n][ip][t].otag);
      undefine ovc[n][o][rec[n][ip][t].otag];
    end;
    free_rec(n, ip, t);
  end;
end;

-- rule guards

function has_credit(n: node_t; o: port_t): boolean;
begin
  return !buf[nbr(n, o)][opp(o)].full;
end;

-- the VC front of the switch router, where the contexts take their packets
function at_front(x: pkt_t): boolean;
begin
  return !shared | front = x;
end;

-- The context takes the whole packet into its held run at once, and the VC
-- front goes on to the packet behind it.
procedure set_aside(x: pkt_t);
begin
  if shared then
    pk[x].held := pk[x].flits;
    front := x + 1;
  end;
end;

-- a bound held run reads while it has flits and the read port is its own or free
function g_send(x: pkt_t): boolean;
var n: node_t; o: outp_t; t: tag_t;
begin
  if pk[x].ph != SEARCH then
    return false;
  end;
  if pk[x].nsent >= pk[x].held then
    return false;
  end;
  if reader != NP & reader != x then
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
  t := srec[x].otag;
  if !ovc[n][o][t].com then
    return false;
  end;
  if data_in_flight(n, o) then
    return false;
  end;
  return has_credit(n, o);
end;

function g_forward(n: node_t; ip: port_t): boolean;
var o: outp_t; d: 0..NO_TAG;
begin
  if !buf[n][ip].full then
    return false;
  end;
  d := data_owner(n, ip);
  if d = NO_TAG then
    return false;
  end;
  if rec[n][ip][d].kil then
    return false;
  end;
  o := rec[n][ip][d].outp;
  if o = LOC | o = DROP then
    return true;
  end;
  if o >= 4 then
    return false;
  end;
  if !ovc[n][o][rec[n][ip][d].otag].com | data_in_flight(n, o) then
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
      for t: tag_t do
        if valid(n, p, t) then
          if ovc[n][p][t].own = x then
            return false;
          end;
        end;
        if held(n, p, t) then
          if rec[n][p][t].own = x then
            return false;
          end;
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
-- packet goes first. Credits still out on a claimed port count as held, because
-- a retry H cycles later finds them back.
function claimed_held(x: pkt_t; y: pkt_t): boolean;
begin
  for n: node_t do
    if lclaim[n] = x & !isundefined(lown[n]) then
      if lown[n] = y then
        return true;
      end;
    end;
    for p: port_t do
      if claim[n][p] = x & has_nbr(n, p) then
        if !credit_full(n, p) then
          return true;
        end;
        for t: tag_t do
          if valid(n, p, t) then
            if ovc[n][p][t].own = y then
              return true;
            end;
          end;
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
    if ch[dl_node(i)][dl_port(i)].cnt > 0 | g_forward(dl_node(i), dl_port(i))
       | !isundefined(waiting[dl_node(i)][dl_port(i)].pkt) then
      return true;
    end;
  end;
  return false;
end;

function quiet(): boolean;
begin
  if reader != NP then
    return false;
  end;
  for x: pkt_t do
    if pk[x].ph != DONE | pk[x].held != pk[x].flits then
      return false;
    end;
  end;
  for n: node_t do
    if !isundefined(lown[n]) | lclaim[n] != NP then
      return false;
    end;
    for p: port_t do
      if ch[n][p].cnt > 0 | buf[n][p].full | claim[n][p] != NP
         | !isundefined(waiting[n][p].pkt) then
        return false;
      end;
      for t: tag_t do
        if held(n, p, t) | valid(n, p, t) then
          return false;
        end;
      end;
    end;
  end;
  return true;
end;

-- rules

ruleset x: pkt_t do
  rule "switch router launches probe"
    pk[x].ph = IDLE & at_front(x)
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
    set_aside(x);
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

  rule "switch router reads a held flit"
    g_send(x)
  ==>
  var n: node_t; o: port_t; t: tag_t; tail: boolean;
  begin
    n := pk[x].src;
    o := srec[x].outp;
    t := srec[x].otag;
    tail := pk[x].nsent = pk[x].flits - 1;
    send_data(n, o, x, t, pk[x].nsent, tail, false);
    ovc[n][o][t].sent := true;
    pk[x].nsent := pk[x].nsent + 1;
    if shared then
      reader := (tail ? NP : x);
    end;
    if tail then
      ovc[n][o][t].tsent := true;
      try_release(n, o, t);
    end;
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

  rule "router takes a waiting probe"
    !isundefined(waiting[dl_node(i)][dl_port(i)].pkt)
    & !discarding(dl_node(i), dl_port(i), 1 - waiting[dl_node(i)][dl_port(i)].tag)
  ==>
  var m: msg_t; w: wait_t;
  begin
    w := waiting[dl_node(i)][dl_port(i)];
    undefine waiting[dl_node(i)][dl_port(i)];
    undefine m;
    m.kind := PROBE;
    m.pkt := w.pkt;
    m.tag := w.tag;
    m.ttl := w.ttl;
    m.bud := w.bud;
    m.u := w.u;
    m.hold := w.hold;
    m.busy := w.busy;
    m.att := w.att;
    on_probe(dl_node(i), dl_port(i), m);
  end;

  rule "router forwards flit"
    g_forward(dl_node(i), dl_port(i))
  ==>
  var n: node_t; p: port_t; o: outp_t; d: tag_t; ot: tag_t; x: pkt_t; tail: boolean;
  begin
    n := dl_node(i);
    p := dl_port(i);
    d := data_owner(n, p);
    o := rec[n][p][d].outp;
    x := rec[n][p][d].own;
    assert buf[n][p].pkt = x & buf[n][p].tag = d "flit forwarded for another circuit";
    tail := buf[n][p].tail;
    if o < 4 then
      ot := rec[n][p][d].otag;
      send_data(n, o, x, ot, buf[n][p].idx, tail, buf[n][p].pois);
      ovc[n][o][ot].sent := true;
      if tail then
        ovc[n][o][ot].tsent := true;
        try_release(n, o, ot);
      end;
    elsif o = LOC then
      deliver(x, buf[n][p].idx, tail, buf[n][p].pois);
    end;
    if buf[n][p].ptail then
      buf[n][p].idx := FMAX;
      buf[n][p].tail := true;
      buf[n][p].pois := true;
      buf[n][p].ptail := false;
    else
      undefine buf[n][p];
      buf[n][p].full := false;
      buf[n][p].ptail := false;
    end;
    if tail then
      rec[n][p][d].tout := true;
    end;
    maybe_free(n, p, d);
  end;
end;

ruleset l: link_t do
  rule "link dies"
    dyn_left > 0 & (DYN_LINK = LINKS | DYN_LINK = l) & !dead[link_node(l)][link_port(l)] & busy_work()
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

    -- a flit lost on the wire cuts its packet even where its hop was already freed
    for i: 0..CAP-1 do
      if i < ch[n][p].cnt then
        if ch[n][p].m[i].kind = DATA then
          pk[ch[n][p].m[i].pkt].hit := true;
        end;
      end;
      if i < ch[m][q].cnt then
        if ch[m][q].m[i].kind = DATA then
          pk[ch[m][q].m[i].pkt].hit := true;
        end;
      end;
    end;
    undefine ch[n][p];
    ch[n][p].cnt := 0;
    undefine ch[m][q];
    ch[m][q].cnt := 0;
    undefine waiting[m][q];
    undefine waiting[n][p];
    for t: tag_t do
      upstream_dead(n, p, t);
      upstream_dead(m, q, t);
    end;
    for t: tag_t do
      downstream_dead(m, q, t);
      downstream_dead(n, p, t);
    end;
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
  pk[x].held := 0;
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
  undefine buf;
  undefine waiting;
  undefine srec;
  undefine ovc;
  undefine lown;
  undefine pk;
  for n: node_t do
    rdead[n] := false;
    lclaim[n] := NP;
    for p: port_t do
      ch[n][p].cnt := 0;
      buf[n][p].full := false;
      buf[n][p].ptail := false;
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
  case 8:
    -- as scenario 1, and the link (1,1)-(2,1) or another may die at any step
    kill_link(0, 1);
    set_packet(0, 0, 2, 2);
    set_packet(1, 0, 2, 1);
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

  shared := pk[0].used & pk[1].used & pk[0].src = pk[1].src;
  front := 0;
  reader := NP;
  for x: pkt_t do
    if !shared then
      pk[x].held := pk[x].flits;
    end;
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
     & (pk[x].deliv = POISONED -> pk[x].hit)
     & (pk[x].nrecv > 0 -> pk[x].deliv != NOTHING))
  end;

-- cases to reach

function vc_after_tail(): boolean;
begin
  for n: node_t do
    for p: port_t do
      for t: tag_t do
        if valid(n, p, t) & valid(n, p, 1 - t) then
          if ovc[n][p][t].tsent & !ovc[n][p][t].cpl & !ovc[n][p][1 - t].tsent then
            return true;
          end;
        end;
      end;
    end;
  end;
  return false;
end;

function kill_behind_tail(next: boolean): boolean;
var q: node_t; m: msg_t;
begin
  for n: node_t do
    for p: port_t do
      for t: tag_t do
        if has_nbr(n, p) & valid(n, p, t) & (!next | valid(n, p, 1 - t)) then
          if ovc[n][p][t].tsent then
            q := nbr(n, p);
            for i: 0..CAP-1 do
              if i < ch[q][opp(p)].cnt then
                m := ch[q][opp(p)].m[i];
                if m.kind = KILL & m.tag = t & m.pkt = ovc[n][p][t].own then
                  return true;
                end;
              end;
            end;
          end;
        end;
      end;
    end;
  end;
  return false;
end;

function killed_vc_carries_next(): boolean;
begin
  for n: node_t do
    for p: port_t do
      for t: tag_t do
        if held(n, p, t) & buf[n][p].full then
          if rec[n][p][t].kil & rec[n][p][t].tout & buf[n][p].tag != t then
            return true;
          end;
        end;
      end;
    end;
  end;
  return false;
end;

function rewind_while_bound(): boolean;
var o: outp_t;
begin
  if !shared | pk[0].ph != BACKOFF | pk[1].ph != SEARCH then
    return false;
  end;
  if isundefined(srec[1].outp) then
    return false;
  end;
  o := srec[1].outp;
  if o >= 4 then
    return false;
  end;
  return ovc[pk[1].src][o][srec[1].otag].com;
end;

cover "a hop VC taken behind a tail before its COMPLETE came back"
  COVERS < 1 | vc_after_tail();

cover "the second packet of a VC ends first"
  COVERS < 1 | (shared & pk[1].deliv = WHOLE & pk[0].ph != DONE);

cover "the first packet of a VC rewound while the second is bound"
  COVERS < 2 | rewind_while_bound();

cover "a KILL comes back for a hop whose tail left"
  COVERS < 2 | kill_behind_tail(false);

cover "a KILL comes back for a hop VC that carries the next circuit"
  COVERS < 2 | kill_behind_tail(true);

cover "a killed record's VC holds the next circuit's flit"
  COVERS < 2 | killed_vc_carries_next();

cover "a link death ahead of the tail"
  COVERS < 2 | (pk[0].deliv = POISONED | pk[1].deliv = POISONED);

cover "a probe arrival waits for the other tag's discard"
  COVERS < 2 | exists n: node_t do exists p: port_t do !isundefined(waiting[n][p].pkt) end end;
