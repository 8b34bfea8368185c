-- Selective replay, INIT exchange and credits of Olivares-RPL between two
-- ends.
--
-- End A (0) hands over three payloads on one VC and end B (1) none, so
-- B's flits are INIT and ACK flits only. Both ends start in INIT. The
-- receive region is two slots, sequence numbers are taken modulo 8 with a
-- window and replay buffer of 2 (the specification's ratio of sequence
-- space to window), and freed counts modulo 4. Flits travel in order, at
-- most two per direction. Faults have a budget of one each: a flit that
-- arrives corrupt or is dropped with a report, a flit lost silently, a
-- link-down episode that loses everything in flight, and a reset of one
-- end with its link. A retraining request is answered by a link-down
-- episode outside the budget. Run numbers are ghosts, carried in every
-- flit and payload, so a flit of an old run is caught when it is taken.
--
-- The ACK timer and the idle-sender ACK fire at any point once due. The
-- replay, NAK and refresh timers fire only once nothing in flight or owed
-- can answer, which is what their default values ensure against the round
-- trip and ACK_DELAY. INIT is sent again at any point in INIT.
--
-- Left out: DISABLED and ENABLE, traffic from B (piggybacked fields on
-- B's DATA flits), sequence number wrap (three payloads reach numbers 0 to
-- 2 only, though slots and the window do wrap), more than one VC and the
-- credit rotation, region sizes in INIT (fixed at two), the output
-- register and cycle timing (a link-down episode is one step, and a
-- payload is never taken while the link is down), replay, NAK or refresh
-- timeouts shorter than a round trip, the cumulative acknowledgement's
-- pace, quiesce and L1, counters and interrupts. RETRY_LIMIT is 1.
--
-- Each protection rule has a constant below, all true here, which the
-- ablation script turns off in a copy. NAK_TIMER_STOPS is the rule of the
-- specification that the NAK timer runs while n is after a, whatever the
-- first number of the NAK, and stops when a reaches n. Without it a NAK
-- of a number the peer never uses is sent again for ever, and a lost
-- replay behind an acknowledged first number waits for the replay timer.
-- RESETS_ALONE gives the unsupported reset of one end with the link kept
-- up, and stays 0 here.

const
  NSEQ: 8;
  WIN: 2;
  REGION: 2;
  NCNT: 4;
  CAP: 2;
  RETRY_LIMIT: 1;
  PAY_A: 3;
  PAY_B: 0;
  NRUN: 4;

  BAD: 1;
  LOSSES: 1;
  DOWNS: 1;
  RESETS: 1;
  RESETS_ALONE: 0;

  -- protection rules
  SEEN_FLAG: true;
  FLUSH_ONLY_UNSEEN: true;
  ANSWER_SEEN: true;
  NAK_UNSEEN: true;
  IDLE_ACK: true;
  REPLAY_TIMER: true;
  LINKUP_REPLAY: true;
  RETRY_CLEAR: true;
  RETRAIN_ONCE: true;
  REFRESH: true;
  COALESCE: true;
  NAK_TIMER_STOPS: true;

type
  end_t: 0..1;
  seq_t: 0..NSEQ-1;
  dist_t: 0..NSEQ-1;
  cnt_t: 0..NCNT-1;
  slot_t: 0..REGION-1;
  run_t: 0..NRUN-1;
  len_t: 1..WIN+1;
  retry_t: 0..RETRY_LIMIT+1;
  kind_t: enum { DATA, ACK, INIT_FLIT };
  layer_t: enum { INIT, RUNNING };

  flit_t: record
    kind: kind_t;
    seen: boolean;
    seq: seq_t;
    ack: seq_t;
    nak: boolean;
    nak_seq: seq_t;
    nak_len: len_t;
    credit: cnt_t;
    refresh: boolean;
    slot: slot_t;
    tag: seq_t;
    run: run_t;
  end;

  chan_t: record
    n: 0..CAP;
    m: array [0..CAP-1] of flit_t;
  end;

  entry_t: record
    tag: seq_t;
    slot: slot_t;
  end;

  rx_slot_t: record
    full: boolean;
    tag: seq_t;
    run: run_t;
  end;

  end_rec: record
    layer: layer_t;
    seen: boolean;

    -- transmit
    next: seq_t;
    oldest: seq_t;
    buf: array [0..WIN-1] of entry_t;
    run_on: boolean;
    run_next: seq_t;
    run_end: seq_t;
    retry: retry_t;
    retrained: boolean;
    idle_armed: boolean;
    used: cnt_t;
    freed: cnt_t;
    refresh_due: boolean;

    -- receive
    a: seq_t;
    n: seq_t;
    rcvd: array [0..WIN-1] of boolean;
    slots: array [slot_t] of rx_slot_t;
    head: slot_t;
    delivered: cnt_t;
    nak_on: boolean;
    nak_seq: seq_t;
    nak_len: len_t;
    nak_wait: boolean;
    nak_first: seq_t;

    -- owed to the peer in the next header
    ack_changed: boolean;
    credit_changed: boolean;
    refresh_mark: boolean;
    dup: boolean;
    ack_now: boolean;
  end;

var
  e: array [end_t] of end_rec;
  chan: array [end_t] of chan_t;
  retrain_req: array [end_t] of boolean;
  bad: 0..BAD;
  losses: 0..LOSSES;
  downs: 0..DOWNS;
  resets: 0..RESETS;
  resets_alone: 0..RESETS_ALONE;

  -- ghosts for the checks
  run: array [end_t] of run_t;
  peer_run: array [end_t] of run_t;
  expect: array [end_t] of seq_t;
  pay_left: array [end_t] of 0..PAY_A;
  asked: array [end_t] of boolean;

-- (y - x) mod NSEQ: how far y is after x
function dist(x: seq_t; y: seq_t): dist_t;
begin
  return (y + NSEQ - x) % NSEQ;
end;

function cdist(x: cnt_t; y: cnt_t): cnt_t;
begin
  return (y + NCNT - x) % NCNT;
end;

function inc(x: seq_t; k: dist_t): seq_t;
begin
  return (x + k) % NSEQ;
end;

function room(p: end_t): boolean;
begin
  return chan[p].n < CAP;
end;

function unacked(p: end_t): dist_t;
begin
  return dist(e[p].oldest, e[p].next);
end;

function owed(p: end_t): boolean;
begin
  return e[p].layer = RUNNING
    & (e[p].ack_changed | e[p].credit_changed | e[p].refresh_mark | e[p].dup
       | e[p].nak_on | e[p].refresh_due | e[p].ack_now);
end;

function idle_ack_due(p: end_t): boolean;
begin
  return IDLE_ACK & e[p].layer = RUNNING & e[p].idle_armed & unacked(p) > 0;
end;

-- The replay, NAK and refresh timeouts are longer than a round trip and
-- the ACK delay, so they expire only once nothing in flight or owed can
-- answer.
function quiet(): boolean;
begin
  for p: end_t do
    if chan[p].n != 0 | e[p].run_on | owed(p) | idle_ack_due(p) | retrain_req[p] then
      return false;
    end;
  end;
  return true;
end;

procedure push(p: end_t; f: flit_t);
begin
  assert chan[p].n < CAP "send into a full channel";
  chan[p].m[chan[p].n] := f;
  chan[p].n := chan[p].n + 1;
end;

procedure pop(p: end_t);
begin
  for i: 0..CAP-2 do
    if i + 1 < chan[p].n then
      chan[p].m[i] := chan[p].m[i+1];
    else
      undefine chan[p].m[i];
    end;
  end;
  undefine chan[p].m[CAP-1];
  chan[p].n := chan[p].n - 1;
end;

procedure clear_channels();
begin
  for p: end_t do
    chan[p].n := 0;
    undefine chan[p].m;
  end;
end;

-- every field that means something only in RUNNING
procedure idle_fields(p: end_t);
begin
  undefine e[p].next;
  undefine e[p].oldest;
  undefine e[p].buf;
  e[p].run_on := false;
  undefine e[p].run_next;
  undefine e[p].run_end;
  undefine e[p].retry;
  e[p].retrained := false;
  e[p].idle_armed := false;
  undefine e[p].used;
  undefine e[p].freed;
  e[p].refresh_due := false;
  undefine e[p].a;
  undefine e[p].n;
  undefine e[p].rcvd;
  for s: slot_t do
    e[p].slots[s].full := false;
    undefine e[p].slots[s].tag;
    undefine e[p].slots[s].run;
  end;
  undefine e[p].head;
  undefine e[p].delivered;
  e[p].nak_on := false;
  undefine e[p].nak_seq;
  undefine e[p].nak_len;
  e[p].nak_wait := false;
  undefine e[p].nak_first;
  e[p].ack_changed := false;
  e[p].credit_changed := false;
  e[p].refresh_mark := false;
  e[p].dup := false;
  e[p].ack_now := false;
  retrain_req[p] := false;
  asked[p] := false;
end;

-- The exchange pairs this end with the run of the flit that completes it.
-- That run can be newer than the peer INIT recorded, when the peer was
-- reset after that INIT and its next INIT was lost.
procedure go_running(p: end_t; peer: run_t);
begin
  e[p].layer := RUNNING;
  peer_run[p] := peer;
  e[p].next := 0;
  e[p].oldest := 0;
  e[p].retry := 0;
  e[p].used := 0;
  e[p].freed := 0;
  e[p].a := 0;
  e[p].n := 0;
  for i: 0..WIN-1 do
    e[p].rcvd[i] := false;
  end;
  e[p].head := 0;
  e[p].delivered := 0;
  e[p].ack_now := true;
end;

-- A flush reports the loss to the transaction layer, which starts its
-- receive order again with the next run.
procedure flush(p: end_t; peer: run_t);
begin
  idle_fields(p);
  e[p].layer := INIT;
  e[p].seen := true;
  run[p] := (run[p] + 1) % NRUN;
  peer_run[p] := peer;
  expect[p] := 0;
end;

procedure reset_end(p: end_t);
begin
  idle_fields(p);
  e[p].layer := INIT;
  e[p].seen := false;
  run[p] := (run[p] + 1) % NRUN;
  undefine peer_run[p];
  expect[p] := 0;
end;

-- pending NAK range
procedure nak_add(p: end_t; s: seq_t; len: len_t);
var lo: seq_t;
    hi: dist_t;
    ref: seq_t;
begin
  if e[p].nak_on & COALESCE then
    -- A pending range starts at or after the ACK last sent, and a has
    -- moved at most WIN past that, so a - WIN orders both ranges.
    ref := inc(e[p].a, NSEQ - WIN);
    if dist(ref, s) < dist(ref, e[p].nak_seq) then
      lo := s;
    else
      lo := e[p].nak_seq;
    end;
    hi := dist(lo, inc(e[p].nak_seq, e[p].nak_len));
    if dist(lo, inc(s, len)) > hi then
      hi := dist(lo, inc(s, len));
    end;
    assert hi >= 1 & hi <= WIN + 1 "NAK range too long";
    e[p].nak_seq := lo;
    e[p].nak_len := hi;
  else
    e[p].nak_seq := s;
    e[p].nak_len := len;
  end;
  e[p].nak_on := true;
end;

-- a fault training or a retraining: everything in flight is lost
procedure link_up_after_fault();
begin
  clear_channels();
  for p: end_t do
    retrain_req[p] := false;
    if e[p].layer = RUNNING then
      if LINKUP_REPLAY & unacked(p) > 0 then
        e[p].run_on := true;
        e[p].run_next := e[p].oldest;
        e[p].run_end := e[p].next;
      end;
      if RETRY_CLEAR then
        e[p].retry := 0;
      end;
    end;
  end;
end;

-- a replay run of [lo, hi) of the buffer, merged with a run under way
procedure start_run(p: end_t; lo: seq_t; hi: seq_t);
begin
  if e[p].run_on then
    if dist(e[p].oldest, lo) < dist(e[p].oldest, e[p].run_next) then
      e[p].run_next := lo;
    end;
    if dist(e[p].oldest, hi) > dist(e[p].oldest, e[p].run_end) then
      e[p].run_end := hi;
    end;
  else
    e[p].run_on := true;
    e[p].run_next := lo;
    e[p].run_end := hi;
  end;

  -- retry limit
  if lo = e[p].oldest then
    if e[p].retry <= RETRY_LIMIT then
      e[p].retry := e[p].retry + 1;
    end;
    if e[p].retry > RETRY_LIMIT & (!e[p].retrained | !RETRAIN_ONCE) then
      if asked[p] then
        error "second retraining request before the acknowledgement advanced";
      end;
      asked[p] := true;
      retrain_req[p] := true;
      e[p].retrained := true;
      if RETRY_CLEAR then
        e[p].retry := 0;
      end;
    end;
  end;
end;

-- the peer's cumulative acknowledgement moves to k
procedure advance(p: end_t; k: seq_t);
var old: seq_t;
begin
  old := e[p].oldest;
  for i: 0..WIN-1 do
    if i < dist(old, k) then
      undefine e[p].buf[inc(old, i) % WIN];
    end;
  end;
  e[p].oldest := k;
  e[p].retry := 0;
  e[p].retrained := false;
  asked[p] := false;
  if e[p].run_on then
    if dist(old, e[p].run_end) <= dist(old, k) then
      e[p].run_on := false;
      undefine e[p].run_next;
      undefine e[p].run_end;
    elsif dist(old, e[p].run_next) < dist(old, k) then
      e[p].run_next := k;
    end;
  end;
  if unacked(p) = 0 then
    e[p].idle_armed := false;
  end;
end;

-- the part of a received NAK that is unacknowledged and sent
procedure nak_rx(p: end_t; s: seq_t; len: len_t);
var lo: seq_t;
    hi: seq_t;
    found: boolean;
    x: seq_t;
begin
  found := false;
  for i: 0..WIN do
    if i < len then
      x := inc(s, i);
      if dist(e[p].oldest, x) < unacked(p) then
        if !found then
          lo := x;
          found := true;
        end;
        hi := inc(x, 1);
      end;
    end;
  end;
  if found then
    start_run(p, lo, hi);
  end;
end;

-- ACK, NAK, credit return and REFRESH of a good DATA or ACK flit
procedure take_common(p: end_t; f: flit_t);
begin
  if f.run != peer_run[p] then
    error "header of another run taken";
  end;

  if dist(e[p].oldest, f.ack) > unacked(p) then
    error "ACK out of range";
  end;
  if f.ack != e[p].oldest then
    advance(p, f.ack);
  end;

  if f.nak then
    nak_rx(p, f.nak_seq, f.nak_len);
  end;

  if cdist(e[p].freed, f.credit) > cdist(e[p].freed, e[p].used) then
    error "credit return out of range";
  end;
  e[p].freed := f.credit;

  if f.refresh then
    e[p].refresh_mark := true;
  end;
end;

-- the receiver learns that the peer has used numbers up to q
procedure seen_upto(p: end_t; q: seq_t);
begin
  if dist(e[p].a, q) > dist(e[p].a, e[p].n) then
    nak_add(p, e[p].n, dist(e[p].n, q));
    e[p].n := q;
  end;
end;

procedure move_ack(p: end_t);
begin
  while e[p].rcvd[e[p].a % WIN] do
    e[p].rcvd[e[p].a % WIN] := false;
    if e[p].nak_wait & !NAK_TIMER_STOPS then
      if e[p].nak_first = e[p].a then
        e[p].nak_wait := false;
        undefine e[p].nak_first;
      end;
    end;
    e[p].a := inc(e[p].a, 1);
    e[p].ack_changed := true;
    -- nothing known to be missing, so the timer has nothing to ask for
    if e[p].a = e[p].n & NAK_TIMER_STOPS then
      e[p].nak_wait := false;
      undefine e[p].nak_first;
    end;
  end;
end;

procedure rx_data(p: end_t; f: flit_t);
var d: dist_t;
begin
  d := dist(e[p].a, f.seq);
  if d >= WIN & d < 2 * WIN then
    error "DATA outside the window";
  end;

  take_common(p, f);

  if d < WIN & !e[p].rcvd[f.seq % WIN] then
    if e[p].slots[f.slot].full then
      error "DATA into a slot that holds a payload";
    end;
    e[p].slots[f.slot].full := true;
    e[p].slots[f.slot].tag := f.tag;
    e[p].slots[f.slot].run := f.run;
    e[p].rcvd[f.seq % WIN] := true;
    seen_upto(p, f.seq);
    if dist(e[p].a, inc(f.seq, 1)) > dist(e[p].a, e[p].n) then
      e[p].n := inc(f.seq, 1);
    end;
    move_ack(p);
  else
    e[p].dup := true;
    if d < WIN then
      if dist(e[p].a, inc(f.seq, 1)) > dist(e[p].a, e[p].n) then
        e[p].n := inc(f.seq, 1);
      end;
    end;
  end;
end;

-- common fields of a header leaving end p
procedure header(p: end_t; var f: flit_t);
begin
  f.ack := e[p].a;
  f.nak := e[p].nak_on;
  if e[p].nak_on then
    f.nak_seq := e[p].nak_seq;
    f.nak_len := e[p].nak_len;
    if e[p].n != e[p].a | !NAK_TIMER_STOPS then
      e[p].nak_wait := true;
      if !NAK_TIMER_STOPS then
        e[p].nak_first := e[p].nak_seq;
      end;
    end;
    e[p].nak_on := false;
    undefine e[p].nak_seq;
    undefine e[p].nak_len;
  end;
  f.credit := e[p].delivered;
  f.refresh := e[p].refresh_due;
  f.run := run[p];
  e[p].ack_changed := false;
  e[p].credit_changed := false;
  e[p].refresh_mark := false;
  e[p].dup := false;
  e[p].refresh_due := false;
  e[p].ack_now := false;
end;

procedure send_data(p: end_t; s: seq_t);
var f: flit_t;
begin
  undefine f;
  f.kind := DATA;
  f.seq := s;
  f.tag := e[p].buf[s % WIN].tag;
  f.slot := e[p].buf[s % WIN].slot;
  header(p, f);
  push(p, f);
  e[p].idle_armed := true;
end;

startstate
begin
  clear_channels();
  for p: end_t do
    idle_fields(p);
    e[p].layer := INIT;
    e[p].seen := false;
    run[p] := 0;
    undefine peer_run[p];
    expect[p] := 0;
    pay_left[p] := (p = 0 ? PAY_A : PAY_B);
  end;
  bad := BAD;
  losses := LOSSES;
  downs := DOWNS;
  resets := RESETS;
  resets_alone := RESETS_ALONE;
end;

ruleset p: end_t do

  -- transmit

  rule "send INIT"
    e[p].layer = INIT & room(p)
  ==>
  var f: flit_t;
  begin
    undefine f;
    f.kind := INIT_FLIT;
    f.seen := e[p].seen & SEEN_FLAG;
    f.run := run[p];
    push(p, f);
  end;

  rule "replay next flit of the run"
    e[p].layer = RUNNING & e[p].run_on & room(p)
  ==>
  begin
    send_data(p, e[p].run_next);
    e[p].run_next := inc(e[p].run_next, 1);
    if e[p].run_next = e[p].run_end then
      e[p].run_on := false;
      undefine e[p].run_next;
      undefine e[p].run_end;
    end;
  end;

  rule "payload taken"
    e[p].layer = RUNNING & pay_left[p] > 0 & !e[p].run_on & unacked(p) < WIN
    & cdist(e[p].freed, e[p].used) < REGION & room(p)
  ==>
  var s: seq_t;
  begin
    pay_left[p] := pay_left[p] - 1;
    s := e[p].next;
    e[p].buf[s % WIN].tag := s;
    e[p].buf[s % WIN].slot := e[p].used % REGION;
    e[p].next := inc(s, 1);
    e[p].used := (e[p].used + 1) % NCNT;
    send_data(p, s);
  end;

  -- An owed ACK goes out when the ACK timer expires, and an idle sender
  -- sends one ACK flit per DATA burst.
  rule "send ACK flit"
    e[p].layer = RUNNING & !e[p].run_on & room(p)
    & (owed(p) | idle_ack_due(p))
  ==>
  var f: flit_t;
  begin
    undefine f;
    f.kind := ACK;
    f.seq := e[p].next;
    header(p, f);
    push(p, f);
    e[p].idle_armed := false;
  end;

  -- timers

  rule "replay timer expires"
    REPLAY_TIMER & e[p].layer = RUNNING & unacked(p) > 0 & quiet()
  ==>
  begin
    start_run(p, e[p].oldest, e[p].next);
  end;

  rule "NAK timer expires"
    e[p].layer = RUNNING & e[p].nak_wait & quiet()
  ==>
  begin
    e[p].nak_wait := false;
    undefine e[p].nak_first;
    if e[p].n = e[p].a then
      nak_add(p, e[p].a, 1);
    else
      nak_add(p, e[p].a, dist(e[p].a, e[p].n));
    end;
  end;

  rule "refresh timer expires"
    REFRESH & e[p].layer = RUNNING & e[p].used != e[p].freed & quiet()
  ==>
  begin
    e[p].refresh_due := true;
  end;

  rule "deliver payload"
    e[p].layer = RUNNING & e[p].slots[e[p].head].full
  ==>
  var h: slot_t;
  begin
    h := e[p].head;
    if e[p].slots[h].run != peer_run[p] then
      error "payload of another run delivered";
    end;
    if e[p].slots[h].tag != expect[p] then
      error "payload out of order, repeated or missing";
    end;
    expect[p] := inc(expect[p], 1);
    e[p].slots[h].full := false;
    undefine e[p].slots[h].tag;
    undefine e[p].slots[h].run;
    e[p].head := (h + 1) % REGION;
    e[p].delivered := (e[p].delivered + 1) % NCNT;
    e[p].credit_changed := true;
  end;

  rule "retraining"
    retrain_req[p]
  ==>
  begin
    link_up_after_fault();
  end;

  -- faults

  rule "flit arrives corrupt or is dropped with a report"
    bad > 0 & chan[1-p].n > 0
  ==>
  begin
    bad := bad - 1;
    pop(1-p);
    if e[p].layer = RUNNING & NAK_UNSEEN then
      nak_add(p, e[p].n, 1);
    end;
  end;

  rule "flit lost"
    losses > 0 & chan[1-p].n > 0
  ==>
  begin
    losses := losses - 1;
    pop(1-p);
  end;

  rule "reset of one end with its link"
    resets > 0
  ==>
  begin
    resets := resets - 1;
    reset_end(p);
    link_up_after_fault();
  end;

  rule "reset of one end alone"
    resets_alone > 0
  ==>
  begin
    resets_alone := resets_alone - 1;
    reset_end(p);
  end;

  -- receive

  rule "receive"
    chan[1-p].n > 0
  ==>
  var f: flit_t;
  begin
    f := chan[1-p].m[0];
    pop(1-p);
    switch f.kind

    case INIT_FLIT:
      if e[p].layer = INIT then
        e[p].seen := true;
        peer_run[p] := f.run;
        if f.seen | !SEEN_FLAG then
          go_running(p, f.run);
        end;
      elsif f.seen & FLUSH_ONLY_UNSEEN then
        if ANSWER_SEEN then
          e[p].ack_now := true;
        end;
      else
        -- the peer must really have left the run this end is paired with
        if run[1-p] = peer_run[p] then
          error "flush while the peer is still in its run";
        end;
        flush(p, f.run);
      end;

    case ACK:
      if e[p].layer = INIT & e[p].seen then
        go_running(p, f.run);
      end;
      if e[p].layer = RUNNING then
        if dist(e[p].a, f.seq) > WIN then
          error "ACK flit with SEQ outside the window";
        end;
        take_common(p, f);
        seen_upto(p, f.seq);
      end;

    case DATA:
      if e[p].layer = INIT & e[p].seen then
        go_running(p, f.run);
      end;
      if e[p].layer = RUNNING then
        rx_data(p, f);
      end;

    endswitch;
  end;

end;

rule "link-down episode"
  downs > 0
==>
begin
  downs := downs - 1;
  link_up_after_fault();
end;

-- both ends running, and everything sent delivered and acknowledged
function settled(): boolean;
begin
  for p: end_t do
    if e[p].layer != RUNNING | chan[p].n != 0 | unacked(p) != 0 | e[p].run_on
       | e[p].used != e[p].freed | e[p].slots[e[p].head].full | owed(p)
       | e[p].nak_wait | retrain_req[p] then
      return false;
    end;
  end;
  return e[0].a = e[1].next & e[1].a = e[0].next;
end;

liveness "everything sent is delivered and acknowledged" settled();

invariant "credits never negative or above the region"
  forall p: end_t do
    e[p].layer = RUNNING -> cdist(e[p].freed, e[p].used) <= REGION
  end;

invariant "replay buffer never beyond its depth"
  forall p: end_t do
    e[p].layer = RUNNING -> unacked(p) <= WIN
  end;

-- a settled link may stay as it is
rule "settled"
  settled() & pay_left[0] = 0 & pay_left[1] = 0
==>
begin
end;
