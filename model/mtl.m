-- Message protocol of Olivares-MTL between two ports, each a requester
-- and a completer, over the two VCs of the replay layer.
--
-- Port p's local agent presents requests at s_req; an accepted request
-- takes a tag and its message enters the packer's VC 0 flit. The peer's
-- receive register of VC 0 hands it to the completer, which issues it to
-- memory (conflicts and the fence as specified), the memory performs it in
-- any order against a simple memory of block values, and the response
-- goes back on VC 1 to the requester's tag. Every flit holds one message
-- here, so the open flit of a VC is one message and the data field
-- belongs to the VC whose open flit carries data. Credits come back when
-- the receive register of the VC drains.
--
-- The credit rule is modelled where it matters, in the cycle a flit is
-- sent: a data message may take the data field for the VC being sent only
-- on the two-credit level.
--
-- Faults, each with a budget of one: a completion timeout of a tag, a
-- flush of both ends (the replay layer reinitialised), and a reset of one
-- port, which flushes the other end.
--
-- Both ways at once with faults are too many states for one run, so the
-- sizes here (one request from each port, one tag) cover the faults, and
-- the Makefile runs two copies with other sizes and no faults: port A
-- sending two requests of any kind, block and order and port B one, for
-- the ordering checks, and the M1 case, where each port sends READ, READ
-- and WRITE to the other with three tags (SCRIPT). The M1 copy with
-- TWO_CREDIT_RULE false must end in a deadlock.
--
-- Ghosts: each port numbers its accepted requests, and memory performs
-- are checked against every earlier request of the port (same-block order
-- for writes and atomics, fences). Each read and atomic carries the value
-- its block must hold, the stamp of the last earlier write of the port.
-- These checks are off for a port once a flush or reset lost requests.
--
-- Left out: several messages per flit and the send policy, lanes and
-- masked writes (a data message takes the whole data field), the aperture
-- and memory errors, LINK_DOWN, BAD_REQUEST and the timeout at s_req, the
-- replay layer's latency and replay, and the issue stage. One completer
-- entry per port, so reads passing reads and the fence between requests
-- at memory are left to the issue model.

const
  NTAG: 1;
  REQS: 1;
  REQS_B: 1;
  CREDITS: 1;
  CPL: 1;
  BLOCKS: 2;
  ORDERED: true;
  SCRIPT: false;
  TIMEOUTS: 1;
  FLUSHES: 1;
  RESETS: 1;
  TWO_CREDIT_RULE: true;

type
  port_t: 0..1;
  vc_t: 0..1;
  tag_t: 0..NTAG-1;
  seq_t: 0..REQS-1;
  count_t: 0..REQS;
  val_t: 0..REQS;
  block_t: 0..BLOCKS-1;
  entry_t: 0..CPL-1;
  credit_t: 0..CREDITS;
  kind_t: enum { READ, WRITE, ATOMIC, READ_DATA, WRITE_DONE, ATOMIC_DONE };
  msg_t: record
    full: boolean;
    kind: kind_t;
    tag: tag_t;
    seq: seq_t;
    block: block_t;
    ordered: boolean;
    val: val_t;
  end;
  chan_t: record
    n: 0..CREDITS;
    m: array [0..CREDITS-1] of msg_t;
  end;
  tag_state_t: enum { FREE, OUTSTANDING, QUARANTINED };
  tag_rec_t: record
    state: tag_state_t;
    seq: seq_t;
  end;
  entry_state_t: enum { EMPTY, AT_MEMORY, DONE };
  entry_rec_t: record
    state: entry_state_t;
    orphan: boolean;
    stale: boolean;
    msg: msg_t;
  end;
  request_t: record
    kind: kind_t;
    block: block_t;
    ordered: boolean;
    expect: val_t;
    performed: boolean;
    answered: boolean;
  end;
  owner_t: enum { NOBODY, VC0, VC1 };

var
  s_req: array [port_t] of msg_t;
  presented: array [port_t] of count_t;
  accepted: array [port_t] of count_t;
  request: array [port_t] of array [seq_t] of request_t;
  last_write: array [port_t] of array [block_t] of val_t;
  unsure: array [port_t] of boolean;
  tags: array [port_t] of array [tag_t] of tag_rec_t;
  open: array [port_t] of array [vc_t] of msg_t;
  owner: array [port_t] of owner_t;
  credit: array [port_t] of array [vc_t] of credit_t;
  chan: array [port_t] of array [vc_t] of chan_t;
  rx: array [port_t] of array [vc_t] of msg_t;
  entry: array [port_t] of array [entry_t] of entry_rec_t;
  seen_idle: array [port_t] of boolean;
  memory: array [port_t] of array [block_t] of val_t;
  timeouts: 0..TIMEOUTS;
  flushes: 0..FLUSHES;
  resets: 0..RESETS;

function has_data(k: kind_t): boolean;
begin
  return k = WRITE | k = ATOMIC | k = READ_DATA;
end;

function writes(k: kind_t): boolean;
begin
  return k = WRITE | k = ATOMIC;
end;

function answer_of(k: kind_t): kind_t;
begin
  switch k
  case READ: return READ_DATA;
  case WRITE: return WRITE_DONE;
  else return ATOMIC_DONE;
  endswitch;
end;

procedure clear_msg(var m: msg_t);
begin
  m.full := false;
  undefine m.kind;
  undefine m.tag;
  undefine m.seq;
  undefine m.block;
  undefine m.ordered;
  undefine m.val;
end;

procedure clear_entry(var e: entry_rec_t);
begin
  e.state := EMPTY;
  e.orphan := false;
  e.stale := false;
  clear_msg(e.msg);
end;

function free_tag(p: port_t): boolean;
begin
  return exists t: tag_t do tags[p][t].state = FREE end;
end;

function lowest_free_tag(p: port_t): tag_t;
begin
  for t: tag_t do
    if tags[p][t].state = FREE then
      return t;
    end;
  end;
  return 0;
end;

function at_memory(q: port_t): boolean;
begin
  return exists e: entry_t do entry[q][e].state != EMPTY end;
end;

-- the message port p's producer has for VC v, if any
function producer_ready(p: port_t; v: vc_t): boolean;
begin
  if v = 0 then
    return s_req[p].full & free_tag(p);
  end;
  return exists e: entry_t do
    entry[p][e].state = DONE & !entry[p][e].orphan & !entry[p][e].stale
  end;
end;

function producer_data(p: port_t; v: vc_t): boolean;
begin
  if v = 0 then
    if s_req[p].full then
      return has_data(s_req[p].kind);
    end;
    return false;
  end;
  for e: entry_t do
    if entry[p][e].state = DONE & !entry[p][e].orphan & !entry[p][e].stale then
      return has_data(entry[p][e].msg.kind);
    end;
  end;
  return false;
end;

-- the producer's message enters the open flit of VC v
procedure produce(p: port_t; v: vc_t);
var t: tag_t; s: seq_t; done: boolean;
begin
  if v = 0 then
    t := lowest_free_tag(p);
    s := accepted[p];
    accepted[p] := accepted[p] + 1;
    tags[p][t].state := OUTSTANDING;
    tags[p][t].seq := s;
    open[p][0] := s_req[p];
    open[p][0].tag := t;
    open[p][0].seq := s;
    request[p][s].kind := s_req[p].kind;
    request[p][s].block := s_req[p].block;
    request[p][s].ordered := s_req[p].ordered;
    request[p][s].expect := last_write[p][s_req[p].block];
    request[p][s].performed := false;
    request[p][s].answered := false;
    if writes(s_req[p].kind) then
      last_write[p][s_req[p].block] := s + 1;
      open[p][0].val := s + 1;
    end;
    clear_msg(s_req[p]);
  else
    done := false;
    for e: entry_t do
      if !done & entry[p][e].state = DONE & !entry[p][e].orphan & !entry[p][e].stale then
        open[p][1] := entry[p][e].msg;
        clear_entry(entry[p][e]);
        done := true;
      end;
    end;
  end;
  if has_data(open[p][v].kind) then
    assert owner[p] = NOBODY "data field taken twice";
    owner[p] := v = 0 ? VC0 : VC1;
  end;
end;

-- The replay layer's latency is left out: a flit goes straight into an
-- empty receive register, and waits in the channel otherwise.
procedure send(p: port_t; v: vc_t);
begin
  if !rx[1-p][v].full & chan[p][v].n = 0 then
    rx[1-p][v] := open[p][v];
  else
    chan[p][v].m[chan[p][v].n] := open[p][v];
    chan[p][v].n := chan[p][v].n + 1;
  end;
  credit[p][v] := credit[p][v] - 1;
  if has_data(open[p][v].kind) then
    owner[p] := NOBODY;
  end;
  clear_msg(open[p][v]);
end;

procedure flush_end(p: port_t);
begin
  for v: vc_t do
    clear_msg(open[p][v]);
    clear_msg(rx[p][v]);
    chan[p][v].n := 0;
    undefine chan[p][v].m;
    credit[p][v] := CREDITS;
  end;
  owner[p] := NOBODY;
  for t: tag_t do
    if tags[p][t].state = OUTSTANDING then
      assert !request[p][tags[p][t].seq].answered "LINK_RESET for an answered request";
      request[p][tags[p][t].seq].answered := true;
    end;
    tags[p][t].state := FREE;
    undefine tags[p][t].seq;
  end;
  for e: entry_t do
    if entry[p][e].state != EMPTY then
      entry[p][e].orphan := true;
    end;
  end;
  unsure[p] := true;
end;

startstate
begin
  for p: port_t do
    clear_msg(s_req[p]);
    presented[p] := 0;
    accepted[p] := 0;
    undefine request[p];
    for b: block_t do
      last_write[p][b] := 0;
      memory[p][b] := 0;
    end;
    unsure[p] := false;
    for t: tag_t do
      tags[p][t].state := FREE;
      undefine tags[p][t].seq;
    end;
    for v: vc_t do
      clear_msg(open[p][v]);
      clear_msg(rx[p][v]);
      chan[p][v].n := 0;
      undefine chan[p][v].m;
      credit[p][v] := CREDITS;
    end;
    owner[p] := NOBODY;
    for e: entry_t do
      clear_entry(entry[p][e]);
    end;
    seen_idle[p] := false;
  end;
  timeouts := TIMEOUTS;
  flushes := FLUSHES;
  resets := RESETS;
end;

ruleset p: port_t do

  -- local agent

  ruleset k: kind_t; b: block_t; o: boolean do
    rule "request presented"
      !s_req[p].full & presented[p] < (p = 0 ? REQS : REQS_B)
      & (k = READ | k = WRITE | k = ATOMIC) & (o -> ORDERED)
      & (SCRIPT -> b = 0 & !o & (k = (presented[p] + 1 < REQS ? READ : WRITE)))
    ==>
    begin
      presented[p] := presented[p] + 1;
      s_req[p].full := true;
      s_req[p].kind := k;
      s_req[p].block := b;
      s_req[p].ordered := o;
    end;
  end;

  -- transmit packer

  ruleset v: vc_t do
    rule "message enters the packer"
      !open[p][v].full & producer_ready(p, v)
      & (producer_data(p, v) -> owner[p] = NOBODY & credit[p][v] > 0)
    ==>
    begin
      produce(p, v);
    end;

    rule "flit sent"
      open[p][v].full & credit[p][v] > 0 & chan[p][v].n < CREDITS
    ==>
    begin
      send(p, v);
    end;

    -- In the cycle a flit of VC v is sent, tx_credit still reads high
    -- for its last credit, so a data message of VC v may take the data
    -- field only on the two-credit level. The other VC uses its own
    -- tx_credit.
    ruleset w: vc_t do
      rule "flit sent, message enters in the same cycle"
        open[p][v].full & credit[p][v] > 0 & chan[p][v].n < CREDITS
        & (w != v -> !open[p][w].full) & producer_ready(p, w)
        & (producer_data(p, w) ->
             (owner[p] = NOBODY | (has_data(open[p][v].kind) & owner[p] != NOBODY))
             & (w = v -> (TWO_CREDIT_RULE ? credit[p][v] >= 2 : credit[p][v] >= 1))
             & (w != v -> credit[p][w] > 0))
      ==>
      begin
        send(p, v);
        produce(p, w);
      end;
    end;

    -- replay layer, in order per VC
    rule "flit delivered"
      chan[p][v].n > 0 & !rx[1-p][v].full
    ==>
    begin
      rx[1-p][v] := chan[p][v].m[0];
      for i: 0..CREDITS-1 do
        if i + 1 < CREDITS then
          chan[p][v].m[i] := chan[p][v].m[i+1];
        end;
      end;
      clear_msg(chan[p][v].m[CREDITS-1]);
      chan[p][v].n := chan[p][v].n - 1;
    end;
  end;

  -- completer

  ruleset e: entry_t do
    rule "request issued to memory"
      rx[p][0].full & entry[p][e].state = EMPTY & seen_idle[p]
      & !exists g: entry_t do entry[p][g].state != EMPTY
           & (entry[p][g].msg.ordered | rx[p][0].ordered
              | (entry[p][g].msg.block = rx[p][0].block
                 & (writes(entry[p][g].msg.kind) | writes(rx[p][0].kind))))
         end
    ==>
    begin
      entry[p][e].state := AT_MEMORY;
      entry[p][e].msg := rx[p][0];
      clear_msg(rx[p][0]);
      credit[1-p][0] := credit[1-p][0] + 1;
    end;

    -- the memory performs requests in any order
    rule "memory performs"
      entry[p][e].state = AT_MEMORY
    ==>
    var m: msg_t; q: port_t; s: seq_t;
    begin
      m := entry[p][e].msg;
      q := 1 - p;
      s := m.seq;
      if !entry[p][e].stale & !unsure[q] then
        for r: seq_t do
          if r < s then
            assert request[q][r].performed
                   | !(request[q][r].ordered | m.ordered) "fence broken";
            assert request[q][r].performed
                   | !(request[q][r].block = m.block
                       & (writes(request[q][r].kind) | writes(m.kind))) "same-block order broken";
          end;
        end;
      end;
      request[q][s].performed := true;
      entry[p][e].state := DONE;
      entry[p][e].msg.kind := answer_of(m.kind);
      switch m.kind
      case READ:
        entry[p][e].msg.val := memory[p][m.block];
      case WRITE:
        memory[p][m.block] := m.val;
        undefine entry[p][e].msg.val;
      case ATOMIC:
        entry[p][e].msg.val := memory[p][m.block];
        memory[p][m.block] := m.val;
      endswitch;
      undefine entry[p][e].msg.ordered;
    end;

    -- orphans and responses from before a reset are taken and dropped
    rule "memory response dropped"
      entry[p][e].state = DONE & (entry[p][e].orphan | entry[p][e].stale)
    ==>
    begin
      clear_entry(entry[p][e]);
    end;
  end;

  rule "mem_idle seen"
    !seen_idle[p] & !at_memory(p)
  ==>
  begin
    seen_idle[p] := true;
  end;

  -- requester

  rule "response taken"
    rx[p][1].full
  ==>
  var m: msg_t; s: seq_t;
  begin
    m := rx[p][1];
    clear_msg(rx[p][1]);
    credit[1-p][1] := credit[1-p][1] + 1;
    switch tags[p][m.tag].state
    case FREE:
      error "response for a free tag";
    case QUARANTINED:
      tags[p][m.tag].state := FREE;
      undefine tags[p][m.tag].seq;
    case OUTSTANDING:
      s := tags[p][m.tag].seq;
      assert m.kind = answer_of(request[p][s].kind) "response of the wrong type";
      assert !request[p][s].answered "request answered twice";
      if m.kind != WRITE_DONE & !unsure[p] then
        assert m.val = request[p][s].expect "read or atomic saw the wrong value";
      end;
      request[p][s].answered := true;
      tags[p][m.tag].state := FREE;
      undefine tags[p][m.tag].seq;
    endswitch;
  end;

  ruleset t: tag_t do
    rule "completion timeout"
      tags[p][t].state = OUTSTANDING & timeouts > 0
    ==>
    begin
      timeouts := timeouts - 1;
      assert !request[p][tags[p][t].seq].answered "TIMEOUT for an answered request";
      request[p][tags[p][t].seq].answered := true;
      tags[p][t].state := QUARANTINED;
    end;
  end;

  -- reset of port p with its replay layer, so the peer sees tl_flushed;
  -- the memory keeps what it was given
  rule "reset of one port"
    resets > 0
  ==>
  begin
    resets := resets - 1;
    flush_end(1-p);
    flush_end(p);
    for s: seq_t do
      if s < accepted[p] then
        request[p][s].answered := true;
      end;
    end;
    clear_msg(s_req[p]);
    for e: entry_t do
      entry[p][e].orphan := false;
      if entry[p][e].state != EMPTY then
        entry[p][e].stale := true;
      end;
    end;
    seen_idle[p] := false;
  end;

end;

rule "flush of both ends"
  flushes > 0
==>
begin
  flushes := flushes - 1;
  flush_end(0);
  flush_end(1);
end;

function quiet(): boolean;
begin
  return forall p: port_t do
    !s_req[p].full & !at_memory(p)
    & (forall t: tag_t do tags[p][t].state = FREE end)
    & (forall v: vc_t do !open[p][v].full & !rx[p][v].full & chan[p][v].n = 0 end)
  end;
end;

rule "all done"
  quiet()
==>
begin
end;

invariant "request not answered"
  quiet() -> forall p: port_t do forall s: seq_t do
    s < accepted[p] -> request[p][s].answered
  end end;

invariant "data field owner without its flit"
  forall p: port_t do
    (owner[p] = VC0 -> open[p][0].full & has_data(open[p][0].kind))
    & (owner[p] = VC1 -> open[p][1].full & has_data(open[p][1].kind))
  end;

liveness "traffic drains" quiet();

-- each fault, when it has a budget, is seen to matter

cover "quarantined tag"
  TIMEOUTS = 0 | exists p: port_t do exists t: tag_t do tags[p][t].state = QUARANTINED end end;

cover "orphan at memory"
  FLUSHES + RESETS = 0 | exists p: port_t do exists e: entry_t do entry[p][e].orphan end end;

cover "request from before a reset at memory"
  RESETS = 0 | exists p: port_t do exists e: entry_t do entry[p][e].stale end end;
