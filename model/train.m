-- Training from the receiver search to L0 or LINK_DOWN between two ports.
--
-- Port 0 is built without x2, port 1 with it. A receiver finds its width
-- on a TRAIN that arrives while it searches (or not yet, nondeterministically),
-- so an end that stops sending TRAIN too early leaves the peer without
-- lock. TRAIN and CFG are sent again whenever none of them is in flight,
-- which stands for one in every slot. Electrical idle is carried in order
-- with the blocks. Drops of TRAIN, CFG and IDLE, one failed search and
-- late enables are nondeterministic. A timeout other than the search fires
-- only once the peer is down, which is what the timeout values of the
-- specification ensure against a single lost block.
--
-- Left out: the widths beyond x4 and x2 (x8 behaves as x4), lanes and
-- skew, cycle timing, data slots (IDLE stands for the first IDLE or data
-- slot), and software retrain requests.

const
  CAP: 2;
  CFG_COUNT: 2;
  DROPS: 1;
  FAILS: 1;

type
  port_t: 0..1;
  width_t: enum { X2, X4 };
  kind_t: enum { TRAIN, CFG, IDLE, IDLE_ON, IDLE_OFF };
  msg_t: record
    kind: kind_t;
    found: boolean;
    ack: boolean;
    w: width_t;
    epoch: boolean;
    echo: boolean;
  end;
  chan_t: record
    n: 0..CAP;
    m: array [0..CAP-1] of msg_t;
  end;
  state_t: enum { DISABLED, SEARCH, WAIT_PEER, CONFIG, L0, LINK_DOWN };

var
  chan: array [port_t] of chan_t;
  state: array [port_t] of state_t;
  rx_w: array [port_t] of width_t;
  tx_w: array [port_t] of width_t;
  peer_w: array [port_t] of width_t;
  peer_found: array [port_t] of boolean;
  ack: array [port_t] of boolean;
  got_ack: array [port_t] of boolean;
  sent_acked: array [port_t] of 0..CFG_COUNT;
  tx_idle: array [port_t] of boolean;
  seen_idle: array [port_t] of boolean;
  rx_idle: array [port_t] of boolean;
  epoch: array [port_t] of boolean;
  peer_epoch: array [port_t] of boolean;
  drops: 0..DROPS;
  fails: 0..FAILS;

function room(p: port_t): boolean;
begin
  return chan[p].n < CAP;
end;

procedure send(p: port_t; k: kind_t; f: boolean; a: boolean; w: width_t);
var m: msg_t;
begin
  assert chan[p].n < CAP "send into a full channel";
  undefine m;
  m.kind := k;
  if k = TRAIN then
    m.found := f;
    m.epoch := epoch[p];
  end;
  if k = CFG then
    m.ack := a;
    m.w := w;
    m.epoch := epoch[p];
    m.echo := peer_epoch[p];
  end;
  chan[p].m[chan[p].n] := m;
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

function in_flight(p: port_t; k: kind_t): boolean;
begin
  for i: 0..CAP-1 do
    if i < chan[p].n then
      if chan[p].m[i].kind = k then
        return true;
      end;
    end;
  end;
  return false;
end;

function supported(p: port_t; w: width_t): boolean;
begin
  return p = 1 | w = X4;
end;

-- A timeout other than the search fires only when the peer is down. With
-- one drop the peer always sends another TRAIN, CFG or IDLE, and the
-- specification's timeouts are far longer than a round trip.
function may_time_out(p: port_t): boolean;
begin
  return state[1-p] = LINK_DOWN | state[1-p] = DISABLED;
end;

procedure start_training(p: port_t);
begin
  state[p] := SEARCH;
  epoch[p] := !epoch[p];
  undefine peer_epoch[p];
  undefine rx_w[p];
  undefine peer_w[p];
  peer_found[p] := false;
  ack[p] := false;
  got_ack[p] := false;
  sent_acked[p] := 0;
  seen_idle[p] := false;
end;

procedure link_down(p: port_t);
begin
  state[p] := LINK_DOWN;
  undefine rx_w[p];
  undefine tx_w[p];
  undefine peer_w[p];
  peer_found[p] := false;
  ack[p] := false;
  got_ack[p] := false;
  sent_acked[p] := 0;
  seen_idle[p] := rx_idle[p];
end;

startstate
begin
  for p: port_t do
    chan[p].n := 0;
    undefine chan[p].m;
    state[p] := DISABLED;
    undefine rx_w[p];
    undefine tx_w[p];
    undefine peer_w[p];
    peer_found[p] := false;
    ack[p] := false;
    got_ack[p] := false;
    sent_acked[p] := 0;
    tx_idle[p] := true;
    seen_idle[p] := true;
    rx_idle[p] := true;
    epoch[p] := false;
    undefine peer_epoch[p];
  end;
  drops := DROPS;
  fails := FAILS;
end;

ruleset p: port_t do

  rule "enable"
    state[p] = DISABLED
  ==>
  begin
    start_training(p);
  end;

  rule "leave electrical idle"
    (state[p] = SEARCH | state[p] = WAIT_PEER | state[p] = CONFIG) & tx_idle[p] & room(p)
  ==>
  begin
    send(p, IDLE_OFF, false, false, X4);
    tx_idle[p] := false;
  end;

  rule "send TRAIN"
    (state[p] = SEARCH | state[p] = WAIT_PEER) & !tx_idle[p]
    & !in_flight(p, TRAIN) & room(p)
  ==>
  begin
    send(p, TRAIN, state[p] = WAIT_PEER, false, X4);
  end;

  rule "send CFG"
    state[p] = CONFIG & !tx_idle[p] & !in_flight(p, CFG) & !isundefined(peer_epoch[p])
    & room(p)
  ==>
  begin
    send(p, CFG, false, ack[p], rx_w[p]);
    if ack[p] & sent_acked[p] < CFG_COUNT then
      sent_acked[p] := sent_acked[p] + 1;
    end;
  end;

  rule "send IDLE"
    state[p] = L0 & !in_flight(p, IDLE) & room(p)
  ==>
  begin
    send(p, IDLE, false, false, X4);
  end;

  rule "search fails"
    state[p] = SEARCH & (fails > 0 | may_time_out(p)) & room(p)
  ==>
  begin
    if fails > 0 & !may_time_out(p) then
      fails := fails - 1;
    end;
    link_down(p);
    send(p, IDLE_ON, false, false, X4);
    tx_idle[p] := true;
  end;

  rule "no peer width in three lock timeouts"
    state[p] = WAIT_PEER & may_time_out(p) & room(p)
  ==>
  begin
    link_down(p);
    send(p, IDLE_ON, false, false, X4);
    tx_idle[p] := true;
  end;

  rule "configuration timeout"
    state[p] = CONFIG & may_time_out(p) & room(p)
  ==>
  begin
    link_down(p);
    send(p, IDLE_ON, false, false, X4);
    tx_idle[p] := true;
  end;

  rule "leave configuration"
    state[p] = CONFIG & got_ack[p] & sent_acked[p] = CFG_COUNT
  ==>
  begin
    assert p = 1 | peer_w[p] = X4 "port without x2 comes up transmitting x2";
    state[p] := L0;
    tx_w[p] := peer_w[p];
  end;

  rule "drop a block"
    drops > 0 & chan[1-p].n > 0
    & (chan[1-p].m[0].kind = TRAIN | chan[1-p].m[0].kind = CFG | chan[1-p].m[0].kind = IDLE)
  ==>
  begin
    drops := drops - 1;
    pop(1-p);
  end;

  -- a TRAIN that arrives in the search may or may not complete the lock
  rule "receive TRAIN, width found"
    chan[1-p].n > 0 & chan[1-p].m[0].kind = TRAIN & state[p] = SEARCH
  ==>
  begin
    rx_w[p] := X4;
    state[p] := WAIT_PEER;
    peer_epoch[p] := chan[1-p].m[0].epoch;
    if chan[1-p].m[0].found then
      peer_found[p] := true;
    end;
    pop(1-p);
  end;

  rule "receive TRAIN, x2 found"
    chan[1-p].n > 0 & chan[1-p].m[0].kind = TRAIN & state[p] = SEARCH & p = 1
  ==>
  begin
    rx_w[p] := X2;
    state[p] := WAIT_PEER;
    peer_epoch[p] := chan[1-p].m[0].epoch;
    if chan[1-p].m[0].found then
      peer_found[p] := true;
    end;
    pop(1-p);
  end;

  -- A port goes idle in the cycle it enters LINK_DOWN. The model sends
  -- that IDLE_ON when the channel has room, and holds back the peer's
  -- blocks until then.
  rule "receive"
    chan[1-p].n > 0 & (state[p] != LINK_DOWN | tx_idle[p])
  ==>
  var m: msg_t;
  begin
    m := chan[1-p].m[0];
    pop(1-p);
    switch m.kind

    case TRAIN:
      switch state[p]
      case WAIT_PEER, CONFIG:
        peer_epoch[p] := m.epoch;
        if m.found then
          peer_found[p] := true;
        end;
      case L0:
        start_training(p);
      else
        -- the search keeps looking, later steps ignore it
      endswitch;

    case CFG:
      -- taken only once the receiver has its width
      -- only a CFG that echoes this training's epoch counts
      if (state[p] = WAIT_PEER | state[p] = CONFIG) & m.echo = epoch[p] then
        peer_epoch[p] := m.epoch;
        if !supported(p, m.w) then
          link_down(p);
          if room(p) then
            send(p, IDLE_ON, false, false, X4);
            tx_idle[p] := true;
          end;
        else
          peer_found[p] := true;
          peer_w[p] := m.w;
          ack[p] := true;
          if m.ack then
            got_ack[p] := true;
          end;
        end;
      end;

    case IDLE:
      if state[p] = CONFIG & ack[p] then
        got_ack[p] := true;
      end;

    case IDLE_ON:
      rx_idle[p] := true;
      if state[p] = L0 then
        start_training(p);
      end;
      if state[p] = LINK_DOWN then
        seen_idle[p] := true;
      end;

    case IDLE_OFF:
      rx_idle[p] := false;
      if state[p] = LINK_DOWN & seen_idle[p] then
        start_training(p);
      end;

    endswitch;
  end;

  rule "start configuration"
    state[p] = WAIT_PEER & peer_found[p]
  ==>
  begin
    state[p] := CONFIG;
  end;

end;

-- the IDLE_ON of a port that went down after its own LINK_DOWN send is
-- counted by the channel; a port going down with a full channel sends it
-- later
ruleset p: port_t do
  rule "send pending IDLE_ON"
    state[p] = LINK_DOWN & !tx_idle[p] & room(p)
  ==>
  begin
    send(p, IDLE_ON, false, false, X4);
    tx_idle[p] := true;
  end;
end;

function settled(): boolean;
begin
  if state[0] = L0 & state[1] = L0 then
    for p: port_t do
      for i: 0..CAP-1 do
        if i < chan[p].n then
          if chan[p].m[i].kind != IDLE then
            return false;
          end;
        end;
      end;
    end;
    return true;
  end;
  return state[0] = LINK_DOWN & state[1] = LINK_DOWN & chan[0].n = 0 & chan[1].n = 0;
end;

rule "settled"
  settled()
==>
begin
end;

liveness "training ends in L0 or LINK_DOWN at both ends" settled();

invariant "each transmit width is the peer's receive width"
  (state[0] = L0 & state[1] = L0) -> (tx_w[0] = rx_w[1] & tx_w[1] = rx_w[0]);
