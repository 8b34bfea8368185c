-- Width negotiation of both directions between two ports.
--
-- Each port is initiator for its transmit width and responder for its
-- receive width. Widths are reduced to narrow and wide, and a training pass
-- is reduced to the TRAIN exchange (the configuration step is in the
-- training model). Timeouts, drops (a control slot that fails the vote), a
-- requested retraining, a reset of one port and software target writes are
-- nondeterministic events with small budgets. Data slots carry the width
-- they were sent at, so a flit read at the wrong width is caught.
--
-- Sizes: two tags (the smallest count at which a reset initiator reuses the
-- tag its peer has stored), one retry, two blocks in flight per direction.
--
-- Left out: lane lock and skew (an upshift simply succeeds or fails), the
-- L1 and L0s handshakes, LINK_DOWN, cycle timing (the timeout relation of
-- the specification appears only as the guard of the marker deadline), and
-- corruption of TRAIN and data slots.

const
  RETRY: 1;
  CAP: 2;
  NTAG: 2;
  WRITES: 2;
  RETRAINS: 1;
  RESETS: 1;
  DROPS: 2;

type
  port_t: 0..1;
  width_t: 1..2;
  tag_t: 0..NTAG-1;
  kind_t: enum { WREQ, WACK, WNAK, MARKER, TRAIN, DATA, LOSS };
  msg_t: record
    kind: kind_t;
    w: width_t;
    tag: tag_t;
  end;
  chan_t: record
    n: 0..CAP;
    m: array [0..CAP-1] of msg_t;
  end;
  link_t: enum { L0, TRAINING };
  rx_mode_t: enum { RUN, HALT };
  ini_t: enum { I_IDLE, I_WAIT, I_MARK };
  resp_t: enum { R_NONE, R_ACK, R_NAK, R_LANES };
  pend_t: enum { P_NONE, P_FIRST, P_REPEAT };

var
  chan: array [port_t] of chan_t;
  link: array [port_t] of link_t;
  rx_mode: array [port_t] of rx_mode_t;
  sent_train: array [port_t] of boolean;
  got_train: array [port_t] of boolean;
  joined: array [port_t] of boolean;
  tx_w: array [port_t] of width_t;
  rx_w: array [port_t] of width_t;
  target: array [port_t] of width_t;
  ini: array [port_t] of ini_t;
  ini_tag: array [port_t] of tag_t;
  ini_w: array [port_t] of width_t;
  tries: array [port_t] of 0..RETRY;
  tag_ctr: array [port_t] of tag_t;
  failed: array [port_t] of boolean;
  resp: array [port_t] of resp_t;
  resp_tag: array [port_t] of tag_t;
  resp_w: array [port_t] of width_t;
  pend: array [port_t] of pend_t;
  armed: array [port_t] of boolean;
  arm_w: array [port_t] of width_t;
  arm_tag: array [port_t] of tag_t;
  deadline: array [port_t] of boolean;
  lossy: array [port_t] of boolean;
  marker_taken: array [port_t] of boolean;
  writes: 0..WRITES;
  retrains: 0..RETRAINS;
  resets: 0..RESETS;
  drops: 0..DROPS;

-- channel chan[p] carries port p to port 1-p, in order

function room(p: port_t): boolean;
begin
  return chan[p].n < CAP;
end;

procedure send(p: port_t; k: kind_t; w: width_t; t: tag_t);
begin
  assert chan[p].n < CAP "send into a full channel";
  chan[p].m[chan[p].n].kind := k;
  if k = WREQ | k = WACK | k = WNAK | k = MARKER | k = DATA then
    chan[p].m[chan[p].n].w := w;
  end;
  if k = WREQ | k = WACK | k = WNAK | k = MARKER then
    chan[p].m[chan[p].n].tag := t;
  end;
  chan[p].n := chan[p].n + 1;
end;

procedure pop(p: port_t);
begin
  for i: 0..CAP-2 do
    chan[p].m[i] := chan[p].m[i+1];
  end;
  undefine chan[p].m[CAP-1];
  chan[p].n := chan[p].n - 1;
end;

function marker_in_flight(p: port_t; t: tag_t): boolean;
begin
  for i: 0..CAP-1 do
    if i < chan[p].n then
      if chan[p].m[i].kind = MARKER & chan[p].m[i].tag = t then
        return true;
      end;
    end;
  end;
  return false;
end;

function train_in_flight(p: port_t): boolean;
begin
  for i: 0..CAP-1 do
    if i < chan[p].n then
      if chan[p].m[i].kind = TRAIN then
        return true;
      end;
    end;
  end;
  return false;
end;

function checking(p: port_t): boolean;
begin
  return rx_mode[p] = RUN & (link[p] = L0 | !got_train[p]);
end;

procedure disarm(p: port_t);
begin
  armed[p] := false;
  undefine arm_w[p];
  undefine arm_tag[p];
  deadline[p] := false;
end;

procedure ini_end(p: port_t);
begin
  ini[p] := I_IDLE;
  undefine ini_tag[p];
  undefine ini_w[p];
  undefine tries[p];
end;

procedure resp_clear(p: port_t);
begin
  marker_taken[p] := false;
  resp[p] := R_NONE;
  undefine resp_tag[p];
  undefine resp_w[p];
  pend[p] := P_NONE;
  deadline[p] := false;
end;

-- training entry: the responder forgets its tag, the initiator aborts, and
-- the armed receiver is left alone
procedure enter_training(p: port_t; halt: boolean);
begin
  link[p] := TRAINING;
  sent_train[p] := false;
  got_train[p] := false;
  joined[p] := false;
  if halt then
    rx_mode[p] := HALT;
    lossy[p] := true;
  end;
  ini_end(p);
  resp_clear(p);
end;

startstate
begin
  for p: port_t do
    chan[p].n := 0;
    undefine chan[p].m;
    link[p] := L0;
    rx_mode[p] := RUN;
    sent_train[p] := false;
    got_train[p] := false;
    joined[p] := false;
    tx_w[p] := 2;
    rx_w[p] := 2;
    target[p] := 2;
    ini_end(p);
    tag_ctr[p] := 0;
    failed[p] := false;
    resp_clear(p);
    disarm(p);
    lossy[p] := false;
  end;
  writes := WRITES;
  retrains := RETRAINS;
  resets := RESETS;
  drops := DROPS;
end;

ruleset p: port_t do

  -- software and link layer

  rule "write target"
    writes > 0
  ==>
  begin
    writes := writes - 1;
    target[p] := 3 - target[p];
    failed[p] := false;
  end;

  rule "requested retraining"
    retrains > 0 & link[p] = L0
  ==>
  begin
    retrains := retrains - 1;
    enter_training(p, false);
  end;

  rule "reset of one port"
    resets > 0 & room(p)
  ==>
  begin
    resets := resets - 1;
    send(p, LOSS, 1, 0);
    enter_training(p, true);
    rx_w[p] := 2;
    tx_w[p] := 2;
    target[p] := 2;
    tag_ctr[p] := 0;
    failed[p] := false;
    disarm(p);
  end;

  rule "send data"
    link[p] = L0 & room(p)
  ==>
  begin
    send(p, DATA, tx_w[p], 0);
  end;

  -- initiator

  rule "start negotiation"
    link[p] = L0 & ini[p] = I_IDLE & tx_w[p] != target[p] & !failed[p] & room(p)
  ==>
  begin
    tag_ctr[p] := (tag_ctr[p] + 1) % NTAG;
    ini[p] := I_WAIT;
    ini_tag[p] := tag_ctr[p];
    ini_w[p] := target[p];
    tries[p] := 0;
    send(p, WREQ, ini_w[p], ini_tag[p]);
  end;

  rule "response timeout, retry"
    ini[p] = I_WAIT & tries[p] < RETRY & room(p)
  ==>
  begin
    tries[p] := tries[p] + 1;
    send(p, WREQ, ini_w[p], ini_tag[p]);
  end;

  rule "response timeout, give up"
    ini[p] = I_WAIT & tries[p] = RETRY
  ==>
  begin
    ini_end(p);
    failed[p] := true;
  end;

  rule "send marker"
    ini[p] = I_MARK & room(p)
  ==>
  begin
    send(p, MARKER, ini_w[p], ini_tag[p]);
    tx_w[p] := ini_w[p];
    ini_end(p);
  end;

  -- responder

  rule "new lanes ready"
    resp[p] = R_LANES
  ==>
  begin
    resp[p] := R_ACK;
    pend[p] := P_FIRST;
  end;

  rule "new lanes fail"
    resp[p] = R_LANES
  ==>
  begin
    resp[p] := R_NAK;
    pend[p] := P_REPEAT;
  end;

  rule "send response"
    link[p] = L0 & pend[p] != P_NONE & room(p)
  ==>
  begin
    if resp[p] = R_ACK then
      send(p, WACK, resp_w[p], resp_tag[p]);
      if pend[p] = P_FIRST then
        armed[p] := true;
        arm_w[p] := resp_w[p];
        arm_tag[p] := resp_tag[p];
        deadline[p] := true;
      end;
    else
      assert resp[p] = R_NAK "response without a decision";
      send(p, WNAK, resp_w[p], resp_tag[p]);
    end;
    pend[p] := P_NONE;
  end;

  -- The deadline is longer than the initiator's whole retry window plus a
  -- round trip, so it can only expire once the initiator can no longer
  -- send this marker.
  rule "marker deadline"
    armed[p] & deadline[p] & link[p] = L0
    & !(ini[1-p] != I_IDLE & ini_tag[1-p] = arm_tag[p])
    & !marker_in_flight(1-p, arm_tag[p])
  ==>
  begin
    disarm(p);
  end;

  -- training

  rule "send TRAIN"
    link[p] = TRAINING & !joined[p] & !train_in_flight(p) & room(p)
  ==>
  begin
    send(p, TRAIN, 1, 0);
    sent_train[p] := true;
  end;

  rule "training done"
    link[p] = TRAINING & joined[p]
  ==>
  begin
    link[p] := L0;
    joined[p] := false;
    tx_w[p] := 2;
    failed[p] := false;
  end;

end;

-- The configuration exchange, checked in the training model. Both ends are
-- in one training, each has the other's TRAIN, and the CFG blocks follow
-- every TRAIN on the lanes.
rule "configuration exchange"
  link[0] = TRAINING & link[1] = TRAINING & got_train[0] & got_train[1]
  & sent_train[0] & sent_train[1] & !(joined[0] & joined[1])
  & !train_in_flight(0) & !train_in_flight(1)
==>
begin
  joined[0] := true;
  joined[1] := true;
end;

ruleset p: port_t do

  -- a control slot that fails the vote

  rule "drop control block"
    drops > 0 & chan[1-p].n > 0
    & (chan[1-p].m[0].kind = WREQ | chan[1-p].m[0].kind = WACK
       | chan[1-p].m[0].kind = WNAK | chan[1-p].m[0].kind = MARKER)
  ==>
  begin
    drops := drops - 1;
    pop(1-p);
    if checking(p) & armed[p] then
      if link[p] = L0 then
        enter_training(p, true);
      else
        rx_mode[p] := HALT;
        lossy[p] := true;
      end;
    end;
  end;

  -- receive

  rule "receive"
    chan[1-p].n > 0
  ==>
  var m: msg_t;
  begin
    m := chan[1-p].m[0];
    pop(1-p);
    switch m.kind

    case DATA:
      if rx_mode[p] = RUN then
        assert m.w = rx_w[p] "flit read at the wrong width";
      else
        assert lossy[p] "flit dropped without a fault";
      end;

    case TRAIN:
      if link[p] = L0 then
        enter_training(p, false);
      end;
      if !got_train[p] then
        got_train[p] := true;
        rx_w[p] := 2;
        rx_mode[p] := RUN;
        disarm(p);
      end;

    case LOSS:
      if checking(p) then
        if link[p] = L0 then
          enter_training(p, true);
        else
          rx_mode[p] := HALT;
          lossy[p] := true;
        end;
      end;

    case MARKER:
      if checking(p) then
        assert armed[p] "marker while not armed";
        assert m.w = arm_w[p] & m.tag = arm_tag[p] "marker with a wrong width or tag";
        rx_w[p] := m.w;
        disarm(p);
        marker_taken[p] := resp[p] = R_ACK & resp_tag[p] = m.tag;
      else
        assert rx_mode[p] = HALT "marker after the peer's TRAIN";
      end;

    case WREQ:
      -- a port in training ignores width requests
      if link[p] = L0 then
        if resp[p] != R_NONE & m.tag = resp_tag[p] then
          if resp[p] != R_LANES & pend[p] = P_NONE then
            pend[p] := P_REPEAT;
          end;
        else
          if armed[p] then
            disarm(p);
          end;
          resp_tag[p] := m.tag;
          resp_w[p] := m.w;
          marker_taken[p] := false;
          pend[p] := P_NONE;
          if m.w <= rx_w[p] then
            resp[p] := R_ACK;
            pend[p] := P_FIRST;
          else
            resp[p] := R_LANES;
          end;
        end;
      end;

    case WACK:
      -- stale, repeated or late responses are ignored
      if link[p] = L0 & ini[p] = I_WAIT then
        if m.tag = ini_tag[p] then
          ini[p] := I_MARK;
          undefine tries[p];
        end;
      end;

    case WNAK:
      if link[p] = L0 & ini[p] = I_WAIT then
        if m.tag = ini_tag[p] then
          ini_end(p);
          failed[p] := true;
        end;
      end;

    else
      error "unknown block";
    endswitch;
  end;

end;

-- both directions settle: no negotiation, nothing armed, no control block
-- in flight
function quiet(): boolean;
begin
  for p: port_t do
    if link[p] != L0 | ini[p] != I_IDLE | resp[p] = R_LANES | pend[p] != P_NONE | armed[p] then
      return false;
    end;
    for i: 0..CAP-1 do
      if i < chan[p].n then
        if chan[p].m[i].kind != DATA then
          return false;
        end;
      end;
    end;
  end;
  return true;
end;

liveness "every negotiation and training ends" quiet();

-- a repeated request must not arm the receiver again after its marker
invariant "no arming after the marker of the same tag"
  forall p: port_t do !(armed[p] & marker_taken[p]) end;

invariant "transmit and receive widths agree when quiet"
  quiet() -> (tx_w[0] = rx_w[1] & tx_w[1] = rx_w[0]);
