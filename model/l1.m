-- L1 entry and wake between two ports, with a width request that may cross.
--
-- Port 1 has TIE_BREAK set. Each port may start one L1 entry and one width
-- negotiation (an upshift in the specification's worst case, reduced here
-- to WREQ, WACK and MARKER). The link layer acknowledges the quiesce request
-- and may withdraw once by presenting a flit. Handshake timeouts, a dropped
-- L1 message (L1REQ, L1ACK, L1NAK or EIDLE), software wake and a
-- retraining request are nondeterministic events with small budgets.
-- Electrical idle on the lanes is carried in order with the blocks (IDLE_ON
-- after the guard period, IDLE_OFF when a port leaves it), and training is
-- reduced to the TRAIN exchange.
--
-- Left out: cycle timing (timeouts fire at any point of their wait), L0s,
-- lane widths, loss of width messages (in the width model), the idle
-- timers (an L1 request may start whenever the port is idle), equal
-- tie-break values, and LINK_DOWN. To keep the run short, only port 0 makes
-- a retraining request, in L1_ENTRY or L1 and in place of its software
-- wake. Retraining requested in L0 is in the width model.

const
  -- entries in flight per direction, blocks and electrical-idle changes alike
  CAP: 3;
  DROPS: 1;
  RETRAINS: 1;

type
  port_t: 0..1;
  kind_t: enum { L1REQ, L1ACK, L1NAK, EIDLE, WREQ, WACK, MARKER, TRAIN, DATA,
                 IDLE_ON, IDLE_OFF };
  chan_t: record
    n: 0..CAP;
    m: array [0..CAP-1] of kind_t;
  end;
  link_t: enum { L0, ENTRY, L1, TRAINING };
  -- phases of L1_ENTRY
  phase_t: enum { Q_REQ, REQ_SENT, Q_ANS, ANS_PEND, ACKED, COMMIT };
  ini_t: enum { I_IDLE, I_WAIT, I_MARK };

var
  chan: array [port_t] of chan_t;
  link: array [port_t] of link_t;
  phase: array [port_t] of phase_t;
  quiesce_ack: array [port_t] of boolean;
  flit: array [port_t] of boolean;
  eidle_sent: array [port_t] of boolean;
  tx_idle: array [port_t] of boolean;
  peer_eidle: array [port_t] of boolean;
  wake: array [port_t] of boolean;
  ini: array [port_t] of ini_t;
  armed: array [port_t] of boolean;
  pend_wack: array [port_t] of boolean;
  pend_l1nak: array [port_t] of boolean;
  pend_l1ack: array [port_t] of boolean;
  sent_train: array [port_t] of boolean;
  got_train: array [port_t] of boolean;
  joined: array [port_t] of boolean;
  l1_tries: array [port_t] of 0..1;
  width_tries: array [port_t] of 0..1;
  withdraws: array [port_t] of 0..1;
  sw_wakes: array [port_t] of 0..1;
  retrain_kept: array [port_t] of boolean;
  drops: 0..DROPS;
  retrains: 0..RETRAINS;
  -- requests not yet served, for the checks only
  wake_owed: array [port_t] of boolean;
  retrain_owed: array [port_t] of boolean;

function room(p: port_t): boolean;
begin
  return chan[p].n < CAP;
end;

procedure send(p: port_t; k: kind_t);
begin
  assert chan[p].n < CAP "send into a full channel";
  chan[p].m[chan[p].n] := k;
  chan[p].n := chan[p].n + 1;
end;

procedure pop(p: port_t);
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

function in_flight(p: port_t; k: kind_t): boolean;
begin
  for i: 0..CAP-1 do
    if i < chan[p].n then
      if chan[p].m[i] = k then
        return true;
      end;
    end;
  end;
  return false;
end;

function width_busy(p: port_t): boolean;
begin
  return ini[p] != I_IDLE | armed[p] | pend_wack[p];
end;

-- the receiver checks its lanes until the peer's EIDLE
function checking(p: port_t): boolean;
begin
  return (link[p] = L0 | link[p] = ENTRY) & !peer_eidle[p];
end;

function committed(p: port_t): boolean;
begin
  return link[p] = ENTRY & (phase[p] = ACKED | phase[p] = COMMIT);
end;

-- every cause of training; lanes that were idle leave it first
procedure enter_training(p: port_t);
begin
  link[p] := TRAINING;
  retrain_kept[p] := false;
  retrain_owed[p] := false;
  wake_owed[p] := false;
  undefine phase[p];
  peer_eidle[p] := false;
  wake[p] := false;
  sent_train[p] := false;
  got_train[p] := false;
  joined[p] := false;
  ini[p] := I_IDLE;
  pend_wack[p] := false;
  pend_l1nak[p] := false;
  pend_l1ack[p] := false;
end;

-- a retraining request kept past the commit point trains at once
procedure back_to_l0(p: port_t);
begin
  link[p] := L0;
  undefine phase[p];
  eidle_sent[p] := false;
  peer_eidle[p] := false;
  quiesce_ack[p] := false;
  wake[p] := false;
  wake_owed[p] := false;
  if retrain_kept[p] then
    enter_training(p);
  end;
end;

startstate
begin
  for p: port_t do
    chan[p].n := 0;
    undefine chan[p].m;
    link[p] := L0;
    undefine phase[p];
    quiesce_ack[p] := false;
    flit[p] := false;
    eidle_sent[p] := false;
    tx_idle[p] := false;
    peer_eidle[p] := false;
    wake[p] := false;
    ini[p] := I_IDLE;
    armed[p] := false;
    pend_wack[p] := false;
    pend_l1nak[p] := false;
    pend_l1ack[p] := false;
    sent_train[p] := false;
    got_train[p] := false;
    joined[p] := false;
    l1_tries[p] := 1;
    width_tries[p] := 1;
    withdraws[p] := 1;
    sw_wakes[p] := 1;
    retrain_kept[p] := false;
    wake_owed[p] := false;
    retrain_owed[p] := false;
  end;
  drops := DROPS;
  retrains := RETRAINS;
end;

ruleset p: port_t do

  -- link layer and software

  rule "link layer acknowledges quiesce"
    link[p] = ENTRY & (phase[p] = Q_REQ | phase[p] = Q_ANS) & !flit[p] & !quiesce_ack[p]
  ==>
  begin
    quiesce_ack[p] := true;
  end;

  rule "link layer presents a flit"
    withdraws[p] > 0 & !flit[p]
  ==>
  begin
    withdraws[p] := withdraws[p] - 1;
    flit[p] := true;
    quiesce_ack[p] := false;
  end;

  rule "flit sent"
    link[p] = L0 & flit[p] & room(p)
  ==>
  begin
    send(p, DATA);
    flit[p] := false;
  end;

  -- Before the commit point the wake is held until the entry is abandoned,
  -- and the commit transitions wait for it.
  rule "software wake"
    sw_wakes[p] > 0 & (link[p] = ENTRY | link[p] = L1)
  ==>
  begin
    sw_wakes[p] := sw_wakes[p] - 1;
    wake[p] := true;
    wake_owed[p] := true;
  end;

  rule "retraining request"
    p = 0 & retrains > 0 & sw_wakes[p] > 0 & (link[p] = ENTRY | link[p] = L1)
  ==>
  begin
    retrains := retrains - 1;
    sw_wakes[p] := sw_wakes[p] - 1;
    retrain_owed[p] := true;
    if committed(p) then
      retrain_kept[p] := true;
    else
      enter_training(p);
    end;
  end;

  -- width negotiation

  rule "start width negotiation"
    width_tries[p] > 0 & link[p] = L0 & ini[p] = I_IDLE & room(p)
  ==>
  begin
    width_tries[p] := width_tries[p] - 1;
    ini[p] := I_WAIT;
    send(p, WREQ);
  end;

  -- retries are in the width model
  rule "response timeout, give up"
    ini[p] = I_WAIT
  ==>
  begin
    ini[p] := I_IDLE;
  end;

  -- the timeout relation lets the deadline expire only once the marker
  -- can no longer come
  rule "marker deadline"
    armed[p] & link[p] = L0 & ini[1-p] = I_IDLE & !in_flight(1-p, MARKER)
  ==>
  begin
    armed[p] := false;
  end;

  rule "send WACK"
    link[p] = L0 & pend_wack[p] & room(p)
  ==>
  begin
    send(p, WACK);
    pend_wack[p] := false;
    armed[p] := true;
  end;

  rule "send L1NAK"
    pend_l1nak[p] & room(p)
  ==>
  begin
    send(p, L1NAK);
    pend_l1nak[p] := false;
  end;

  rule "send L1ACK again"
    pend_l1ack[p] & room(p)
  ==>
  begin
    if link[p] = ENTRY & phase[p] = ACKED then
      send(p, L1ACK);
    end;
    pend_l1ack[p] := false;
  end;

  rule "send marker"
    link[p] = L0 & ini[p] = I_MARK & room(p)
  ==>
  begin
    send(p, MARKER);
    ini[p] := I_IDLE;
  end;

  -- L1 request

  rule "L1 timer expires"
    l1_tries[p] > 0 & link[p] = L0 & !width_busy(p) & !flit[p]
  ==>
  begin
    l1_tries[p] := l1_tries[p] - 1;
    link[p] := ENTRY;
    phase[p] := Q_REQ;
  end;

  rule "send L1REQ"
    link[p] = ENTRY & phase[p] = Q_REQ & quiesce_ack[p] & room(p)
  ==>
  begin
    send(p, L1REQ);
    phase[p] := REQ_SENT;
  end;

  rule "send L1ACK"
    link[p] = ENTRY & phase[p] = ANS_PEND & quiesce_ack[p] & !wake[p] & room(p)
  ==>
  begin
    assert !flit[p] "L1ACK with a flit held";
    send(p, L1ACK);
    phase[p] := ACKED;
  end;

  -- A withdrawal in the grant cycle of L1ACK still counts. The L1ACK is on
  -- the lanes and the port returns to L0.
  rule "withdrawal in the L1ACK grant cycle"
    link[p] = ENTRY & phase[p] = ANS_PEND & (flit[p] | wake[p]) & room(p)
  ==>
  begin
    send(p, L1ACK);
    back_to_l0(p);
  end;

  rule "retraining request in the L1ACK grant cycle"
    p = 0 & retrains > 0 & sw_wakes[p] > 0 & link[p] = ENTRY & phase[p] = ANS_PEND & room(p)
  ==>
  begin
    retrains := retrains - 1;
    sw_wakes[p] := sw_wakes[p] - 1;
    send(p, L1ACK);
    enter_training(p);
  end;

  -- withdrawal, or a handshake timeout, before the commit point
  rule "abandon before commit"
    link[p] = ENTRY & !committed(p)
  ==>
  begin
    if phase[p] = Q_ANS | phase[p] = ANS_PEND then
      pend_l1nak[p] := true;
    end;
    back_to_l0(p);
  end;

  rule "answer timeout waiting for EIDLE"
    link[p] = ENTRY & phase[p] = ACKED
  ==>
  begin
    back_to_l0(p);
  end;

  rule "send EIDLE"
    link[p] = ENTRY & phase[p] = COMMIT & !eidle_sent[p] & !pend_l1nak[p] & !pend_l1ack[p]
    & room(p)
  ==>
  begin
    send(p, EIDLE);
    eidle_sent[p] := true;
  end;

  -- Once EIDLE with target L1 is out the lanes always go idle, also when
  -- training starts during the guard, so that the peer sees the idle.
  rule "guard period ends"
    eidle_sent[p] & !tx_idle[p] & room(p)
  ==>
  begin
    send(p, IDLE_ON);
    tx_idle[p] := true;
  end;

  rule "L1 reached"
    link[p] = ENTRY & phase[p] = COMMIT & tx_idle[p] & peer_eidle[p]
  ==>
  begin
    assert quiesce_ack[p] | flit[p] "L1 without a quiesced link layer";
    if retrain_kept[p] then
      enter_training(p);
    else
      link[p] := L1;
      undefine phase[p];
    end;
  end;

  -- Only counted once the transmit lanes are idle, so that the peer always
  -- sees an idle period before this port's training.
  rule "L1 not reached in time"
    link[p] = ENTRY & phase[p] = COMMIT & tx_idle[p]
  ==>
  begin
    enter_training(p);
  end;

  rule "wake from L1"
    link[p] = L1 & (wake[p] | flit[p])
  ==>
  begin
    enter_training(p);
  end;

  -- training

  rule "leave electrical idle"
    link[p] = TRAINING & tx_idle[p] & room(p)
  ==>
  begin
    send(p, IDLE_OFF);
    tx_idle[p] := false;
    eidle_sent[p] := false;
  end;

  rule "send TRAIN"
    link[p] = TRAINING & !tx_idle[p] & !eidle_sent[p] & !joined[p] & !in_flight(p, TRAIN) & room(p)
  ==>
  begin
    send(p, TRAIN);
    sent_train[p] := true;
  end;

  rule "training done"
    link[p] = TRAINING & joined[p]
  ==>
  begin
    link[p] := L0;
    joined[p] := false;
    quiesce_ack[p] := false;
  end;

  -- a dropped L1 block (failed vote, receiver not armed)

  rule "drop L1 block"
    drops > 0 & chan[1-p].n > 0
    & (chan[1-p].m[0] = L1REQ | chan[1-p].m[0] = L1ACK
       | chan[1-p].m[0] = L1NAK | chan[1-p].m[0] = EIDLE)
  ==>
  begin
    drops := drops - 1;
    pop(1-p);
    if armed[p] & checking(p) then
      enter_training(p);
    end;
  end;

  -- receive

  rule "receive"
    chan[1-p].n > 0
  ==>
  var k: kind_t;
  begin
    k := chan[1-p].m[0];
    pop(1-p);
    switch k

    case DATA:
      assert !peer_eidle[p] & link[p] != L1 "flit after the peer's EIDLE";

    case IDLE_ON:
      if checking(p) then
        enter_training(p);
      end;

    case IDLE_OFF:
      if link[p] = L1 then
        enter_training(p);
      elsif committed(p) & peer_eidle[p] then
        wake[p] := true;
        wake_owed[p] := true;
      end;

    case TRAIN:
      if checking(p) then
        enter_training(p);
      end;
      if link[p] = TRAINING then
        got_train[p] := true;
        armed[p] := false;
      end;

    case EIDLE:
      -- outside L1_ENTRY it is ignored, and the idle that follows is a fault
      if committed(p) then
        peer_eidle[p] := true;
        if phase[p] = ACKED then
          phase[p] := COMMIT;
        end;
      end;

    case L1REQ:
      if link[p] = L0 then
        if width_busy(p) | flit[p] then
          pend_l1nak[p] := true;
        else
          link[p] := ENTRY;
          phase[p] := Q_ANS;
        end;
      elsif link[p] = ENTRY then
        switch phase[p]
        case Q_REQ:
          phase[p] := Q_ANS;
        case REQ_SENT:
          -- crossed requests: the port with TIE_BREAK 0 answers
          if p = 0 then
            phase[p] := ANS_PEND;
          end;
        case ACKED:
          pend_l1ack[p] := true;
        else
        endswitch;
      end;

    case L1ACK:
      -- a flit or a wake in the commit cycle is still a withdrawal
      if link[p] = ENTRY & phase[p] = REQ_SENT then
        if wake[p] | flit[p] then
          back_to_l0(p);
        else
          assert quiesce_ack[p] & !flit[p] "commit with the acknowledgement down";
          phase[p] := COMMIT;
        end;
      end;

    case L1NAK:
      if link[p] = ENTRY & phase[p] = REQ_SENT then
        back_to_l0(p);
      end;

    case WREQ:
      -- A WREQ while waiting for EIDLE means the requester withdrew, since
      -- it sends no WREQ from L1_ENTRY.
      if link[p] = ENTRY & (!committed(p) | phase[p] = ACKED) then
        if phase[p] = Q_ANS | phase[p] = ANS_PEND then
          pend_l1nak[p] := true;
        end;
        back_to_l0(p);
      end;
      -- ignored once the own EIDLE is due, and in training
      if link[p] = L0 then
        assert !armed[p] & !pend_wack[p] "second request while armed";
        pend_wack[p] := true;
      end;

    case WACK:
      if link[p] = L0 & ini[p] = I_WAIT then
        ini[p] := I_MARK;
      end;

    case MARKER:
      if checking(p) then
        assert armed[p] "marker while not armed";
        armed[p] := false;
      end;

    endswitch;
  end;

end;

rule "configuration exchange"
  link[0] = TRAINING & link[1] = TRAINING & got_train[0] & got_train[1]
  & sent_train[0] & sent_train[1] & !(joined[0] & joined[1])
  & !in_flight(0, TRAIN) & !in_flight(1, TRAIN)
==>
begin
  joined[0] := true;
  joined[1] := true;
end;

ruleset p: port_t do
  -- Quiesce and L1REQ answers, taken from the answer phase
  rule "quiesced, answer"
    link[p] = ENTRY & phase[p] = Q_ANS & quiesce_ack[p]
  ==>
  begin
    phase[p] := ANS_PEND;
  end;
end;

-- both ports in L0, or both in L1 with no wake pending, and no block in
-- flight
function settled(): boolean;
begin
  if link[0] != link[1] then
    return false;
  end;
  for p: port_t do
    if chan[p].n != 0 | width_busy(p) | flit[p] | wake[p] | pend_l1nak[p] | pend_l1ack[p]
       | wake_owed[p] | retrain_owed[p] then
      return false;
    end;
    if link[p] != L0 & link[p] != L1 then
      return false;
    end;
  end;
  return true;
end;

liveness "every L1 entry and wake settles" settled();

invariant "both ports in L1 only with quiet lanes"
  (link[0] = L1 & link[1] = L1) -> (tx_idle[0] & tx_idle[1]);

invariant "no port in L1 with a retraining request unserved"
  forall p: port_t do link[p] = L1 -> !retrain_owed[p] end;

invariant "no receiver armed on its way to L1"
  forall p: port_t do (eidle_sent[p] | link[p] = L1) -> !armed[p] end;

-- a settled link may stay as it is
rule "settled"
  settled()
==>
begin
end;
