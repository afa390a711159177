-- Link replay between two routers

const
  SEQ_MOD: 16;
  REPLAY_DEPTH: 8;
  ITEMS_AB: 18;
  ITEMS_BA: 1;
  FAULTS: 2;
  ERROR_LIMIT: 2;
  CAP: 2;
  MAX_ITEMS: 18;

type
  side_t: 0..1;
  seq_t: 0..SEQ_MOD-1;
  count_t: 0..MAX_ITEMS;
  word_kind_t: enum { SEQUENCED, UNSEQUENCED };

  -- flit or control message, or an acknowledgment and heartbeat word alone
  word_t: record
    kind: word_kind_t;
    seq: seq_t;
    item: count_t;
    ack: seq_t;
    has_replay: boolean;
    replay: seq_t;
    bad: boolean;
  end;

  chan_t: record
    cnt: 0..CAP;
    w: array [0..CAP-1] of word_t;
  end;

  side_rec_t: record
    -- transmitter, counted in items since reset
    base: count_t;
    next: count_t;
    top: count_t;
    -- receiver
    expect: count_t;
    ack_due: boolean;
    replay_due: boolean;
    replay_sent: boolean;
    errors: 0..ERROR_LIMIT+1;
    dead: boolean;
  end;

var
  side: array [side_t] of side_rec_t;
  ch: array [side_t] of chan_t;
  faults_left: 0..FAULTS;
  wire_cut: boolean;

function items(s: side_t): count_t;
begin
  return (s = 0 ? ITEMS_AB : ITEMS_BA);
end;

procedure push(s: side_t; w: word_t);
begin
  if wire_cut then
    return;
  end;
  assert ch[s].cnt < CAP "word queue overflow";
  ch[s].w[ch[s].cnt] := w;
  ch[s].cnt := ch[s].cnt + 1;
end;

procedure pop(s: side_t; i: 0..CAP-1);
begin
  for j: 0..CAP-2 do
    if j >= i & j + 1 < ch[s].cnt then
      ch[s].w[j] := ch[s].w[j + 1];
    end;
  end;
  undefine ch[s].w[ch[s].cnt - 1];
  ch[s].cnt := ch[s].cnt - 1;
end;

-- fill the fields every word carries
procedure stamp(s: side_t; var w: word_t);
begin
  w.ack := side[s].expect % SEQ_MOD;
  w.has_replay := side[s].replay_due;
  if side[s].replay_due then
    w.replay := side[s].expect % SEQ_MOD;
    side[s].replay_due := false;
    side[s].replay_sent := true;
  end;
  side[s].ack_due := false;
  w.bad := false;
end;

procedure count_error(s: side_t);
begin
  if side[s].errors <= ERROR_LIMIT then
    side[s].errors := side[s].errors + 1;
  end;
  if side[s].errors > ERROR_LIMIT then
    side[s].dead := true;
  end;
end;

-- map a received sequence number into the transmitter's window
function window_offset(s: side_t; q: seq_t): 0..SEQ_MOD-1;
begin
  return (q + SEQ_MOD - side[s].base % SEQ_MOD) % SEQ_MOD;
end;

procedure receive(s: side_t; w: word_t);
var
  t: side_t;
  off: 0..SEQ_MOD-1;
begin
  t := 1 - s;
  if w.bad then
    -- the whole word goes, so does its acknowledgment
    count_error(s);
    if !side[s].replay_sent then
      side[s].replay_due := true;
    end;
    return;
  end;

  -- acknowledgment for the opposite direction
  off := window_offset(s, w.ack);
  if off <= side[s].top - side[s].base then
    side[s].base := side[s].base + off;
    if side[s].next < side[s].base then
      side[s].next := side[s].base;
    end;
  end;

  -- replay request from the peer's receiver
  if w.has_replay then
    off := window_offset(s, w.replay);
    if off < side[s].top - side[s].base then
      side[s].next := side[s].base + off;
      count_error(s);
    end;
  end;

  if w.kind = SEQUENCED then
    if w.seq = side[s].expect % SEQ_MOD then
      assert w.item = side[s].expect "word accepted out of order or twice";
      side[s].expect := side[s].expect + 1;
      side[s].replay_sent := false;
      side[s].ack_due := true;
    elsif (w.seq + SEQ_MOD - side[s].expect % SEQ_MOD) % SEQ_MOD < REPLAY_DEPTH then
      -- a gap, ask once for a replay from the first missing word
      if !side[s].replay_sent then
        side[s].replay_due := true;
      end;
    else
      -- an old duplicate, acknowledge again
      side[s].ack_due := true;
    end;
  end;
end;

function all_done(): boolean;
begin
  for s: side_t do
    if side[s].expect != items(1 - s) | side[s].base != items(s) then
      return false;
    end;
  end;
  return true;
end;

function link_quiet(s: side_t): boolean;
begin
  return ch[0].cnt = 0 & ch[1].cnt = 0 & !side[1 - s].ack_due & !side[1 - s].replay_due;
end;

ruleset s: side_t do
  rule "transmitter sends a sequenced word"
    !side[s].dead & ch[s].cnt < CAP
    & (side[s].next < side[s].top
       | (side[s].top < items(s) & side[s].top - side[s].base < REPLAY_DEPTH))
  ==>
  var w: word_t;
  begin
    undefine w;
    w.kind := SEQUENCED;
    w.seq := side[s].next % SEQ_MOD;
    w.item := side[s].next;
    stamp(s, w);
    if side[s].next = side[s].top then
      side[s].top := side[s].top + 1;
    end;
    side[s].next := side[s].next + 1;
    push(s, w);
  end;

  rule "transmitter sends an acknowledgment word"
    !side[s].dead & (side[s].ack_due | side[s].replay_due) & side[s].next = side[s].top
    & (side[s].top = items(s) | side[s].top - side[s].base = REPLAY_DEPTH)
    & ch[s].cnt < CAP
  ==>
  var w: word_t;
  begin
    undefine w;
    w.kind := UNSEQUENCED;
    stamp(s, w);
    push(s, w);
  end;

  -- The replay timeout is longer than the acknowledgment loop, so it only
  -- expires once nothing for this window is left on the wires.
  rule "replay timeout"
    !side[s].dead & side[s].base < side[s].next & side[s].next = side[s].top
    & link_quiet(s)
  ==>
  begin
    side[s].next := side[s].base;
    count_error(s);
  end;

  rule "receiver takes a word"
    ch[1 - s].cnt > 0
  ==>
  var w: word_t;
  begin
    w := ch[1 - s].w[0];
    pop(1 - s, 0);
    if !side[s].dead then
      receive(s, w);
    end;
  end;

  rule "heartbeat timeout"
    !side[s].dead & ch[1 - s].cnt = 0 & (side[1 - s].dead | wire_cut)
  ==>
  begin
    side[s].dead := true;
  end;

  ruleset i: 0..CAP-1 do
    rule "word fails its CRC"
      faults_left > 0 & i < ch[s].cnt & !ch[s].w[i].bad
    ==>
    begin
      ch[s].w[i].bad := true;
      faults_left := faults_left - 1;
    end;

    rule "word is lost"
      faults_left > 0 & i < ch[s].cnt
    ==>
    begin
      pop(s, i);
      faults_left := faults_left - 1;
    end;
  end;
end;

rule "wire breaks"
  !wire_cut & !all_done()
==>
begin
  wire_cut := true;
  for s: side_t do
    undefine ch[s];
    ch[s].cnt := 0;
  end;
end;

rule "link idle"
  all_done() | (side[0].dead & side[1].dead)
==>
begin
end;

startstate "link out of reset"
begin
  undefine ch;
  for s: side_t do
    ch[s].cnt := 0;
    side[s].base := 0;
    side[s].next := 0;
    side[s].top := 0;
    side[s].expect := 0;
    side[s].ack_due := false;
    side[s].replay_due := false;
    side[s].replay_sent := false;
    side[s].errors := 0;
    side[s].dead := false;
  end;
  faults_left := FAULTS;
  wire_cut := false;
end;

invariant "window within the replay buffer"
  forall s: side_t do
    side[s].base <= side[s].next & side[s].next <= side[s].top
    & side[s].top - side[s].base <= REPLAY_DEPTH
  end;

invariant "nothing acknowledged before it arrived"
  forall s: side_t do
    side[s].base <= side[1 - s].expect
  end;

liveness "link delivers everything or both sides declare it dead"
  (all_done() & !side[0].dead & !side[1].dead) | (side[0].dead & side[1].dead);
