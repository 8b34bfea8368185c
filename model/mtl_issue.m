-- Issue pipeline of the Olivares-MTL completer, one clock cycle per rule.
--
-- The receive register of VC 0 is filled between clock edges by its own
-- rule, so a request sits there for at least one cycle before it is loaded
-- into the issue stage, and its conflict vector and aperture result are
-- taken from that cycle. Each "clock" rule then draws this cycle's inputs:
-- the memory response presented (any entry at memory, in any order),
-- m_mem_req_ready, room in the packer for one response message, and a
-- flush or a reset of the layer. The free list hands out the lowest free
-- entry; which one it is changes none of the checks.
--
-- Sizes: two entries, one block of two lines (two lines that don't
-- overlap stand for two blocks that don't match), reads and writes, each
-- ordered or not, inside the aperture or not. An atomic is issued as a
-- write of one line, which the one-line writes stand for. Out of the
-- aperture, only one request is drawn, since nothing else of it is
-- looked at. One flush and one reset. Left out: the false conflicts of the
-- 12-bit block match (they only delay), request data and byte masks,
-- memory errors (same path as an OK response), and the packer beyond room
-- for one message per cycle.
--
-- Three rules have a constant, all true here, and the Makefile runs a copy
-- with each one off and expects the copy to fail. LOAD_DROPS_RETIRE: no
-- conflict bit is loaded for an entry whose response is accepted in the
-- load cycle. LOAD_SEES_ISSUE: the head is compared with the request
-- issuing in the load cycle. MEM_IDLE_RULE: nothing issues after a reset
-- until mem_idle has been seen.

const
  ENTRIES: 2;
  BLOCKS: 1;
  NSEQ: 2;
  RESETS: 1;
  FLUSHES: 1;
  LOAD_DROPS_RETIRE: true;
  LOAD_SEES_ISSUE: true;
  MEM_IDLE_RULE: true;

type
  entry_t: 0..ENTRIES-1;
  pick_t: 0..ENTRIES;
  block_t: scalarset(BLOCKS);
  lines_t: 1..3;
  seq_t: 0..NSEQ-1;
  kind_t: enum { READ, WRITE };
  req_t: record
    kind: kind_t;
    block: block_t;
    lines: lines_t;
    ordered: boolean;
    inside: boolean;
    seq: seq_t;
  end;
  held_t: record
    full: boolean;
    req: req_t;
  end;
  entry_state_t: enum { FREE, LIVE, ORPHAN };
  entry_rec_t: record
    state: entry_state_t;
    block: block_t;
    lines: lines_t;
    write: boolean;
    ordered: boolean;
  end;
  mem_state_t: enum { NONE, CURRENT, STALE };
  event_t: enum { QUIET, FLUSH, RESET };

var
  rx: held_t;
  stage: held_t;
  conflict_bits: array [entry_t] of boolean;
  stage_orphan: boolean;
  address_first: boolean;
  entry: array [entry_t] of entry_rec_t;
  mem: array [entry_t] of mem_state_t;
  seen_idle: boolean;
  next_in: seq_t;
  next_out: seq_t;
  resets: 0..RESETS;
  flushes: 0..FLUSHES;

-- lines 0 and 1 of a block as a two-bit mask
function overlap(a: lines_t; b: lines_t): boolean;
begin
  return a = 3 | b = 3 | a = b;
end;

function is_write(k: kind_t): boolean;
begin
  return k != READ;
end;

-- a request outside the aperture never goes to memory
function clash(r: req_t; e: entry_rec_t): boolean;
begin
  if !r.inside then
    return false;
  end;
  return r.block = e.block & overlap(r.lines, e.lines) & (is_write(r.kind) | e.write);
end;

function busy(e: entry_t): boolean;
begin
  return entry[e].state != FREE;
end;

function at_memory(): 0..ENTRIES;
var n: 0..ENTRIES;
begin
  n := 0;
  for e: entry_t do
    if busy(e) then
      n := n + 1;
    end;
  end;
  return n;
end;

function ordered_at_memory(): boolean;
begin
  return exists e: entry_t do busy(e) & entry[e].ordered end;
end;

function mem_idle(): boolean;
begin
  return forall e: entry_t do mem[e] = NONE end;
end;

function free_exists(): boolean;
begin
  return exists e: entry_t do !busy(e) end;
end;

-- the free list hands out the lowest free entry
function lowest_free(): entry_t;
begin
  for e: entry_t do
    if !busy(e) then
      return e;
    end;
  end;
  return 0;
end;

function bits_clear(): boolean;
begin
  return forall e: entry_t do !conflict_bits[e] end;
end;

-- everything but m_mem_req_ready, from registers only
function may_issue(): boolean;
begin
  return stage.full & stage.req.inside & bits_clear() & seen_idle & free_exists()
         & !ordered_at_memory() & (!stage.req.ordered | at_memory() = 0);
end;

-- response messages into the packer, which takes none while flushing
function answer_wants(ev: event_t): boolean;
begin
  return ev = QUIET & stage.full & !stage.req.inside;
end;

function memory_wants(rsp: pick_t; ev: event_t): boolean;
begin
  if rsp < ENTRIES & ev = QUIET & seen_idle then
    return entry[rsp].state = LIVE;
  end;
  return false;
end;

procedure clear_entry(e: entry_t);
begin
  entry[e].state := FREE;
  undefine entry[e].block;
  undefine entry[e].lines;
  undefine entry[e].write;
  undefine entry[e].ordered;
end;

procedure empty(var h: held_t);
begin
  h.full := false;
  undefine h.req;
end;

procedure empty_stage();
begin
  empty(stage);
  stage_orphan := false;
  for e: entry_t do
    conflict_bits[e] := false;
  end;
end;

procedure reset_layer();
begin
  empty(rx);
  empty_stage();
  for e: entry_t do
    clear_entry(e);
    if mem[e] = CURRENT then
      mem[e] := STALE;
    end;
  end;
  seen_idle := !MEM_IDLE_RULE;
  address_first := false;
  next_in := 0;
  next_out := 0;
end;

startstate
begin
  for e: entry_t do
    mem[e] := NONE;
  end;
  reset_layer();
  resets := RESETS;
  flushes := FLUSHES;
end;

-- receive register of VC 0

ruleset k: kind_t; b: block_t; l: lines_t; o: boolean do
  rule "request arrives"
    !rx.full
  ==>
  begin
    rx.full := true;
    rx.req.inside := true;
    rx.req.kind := k;
    rx.req.block := b;
    rx.req.lines := l;
    rx.req.ordered := o;
    rx.req.seq := next_in;
    next_in := (next_in + 1) % NSEQ;
  end;
end;

rule "request outside the aperture arrives"
  !rx.full
==>
begin
  rx.full := true;
  rx.req.inside := false;
  rx.req.seq := next_in;
  next_in := (next_in + 1) % NSEQ;
end;

-- one clock cycle

ruleset rsp: pick_t; ready: boolean; room: boolean; f: entry_t; ev: event_t do
  rule "clock"
    (rsp = ENTRIES | mem[rsp] != NONE)
    & (ready -> may_issue() & ev != RESET)
    & (room -> answer_wants(ev) | memory_wants(rsp, ev))
    & (f != 0 -> ready)
    & (ready -> f = lowest_free())
    & (ev = FLUSH -> flushes > 0)
    & (ev = RESET -> resets > 0 & rsp = ENTRIES)
  ==>
  var
    retiring: pick_t;
    taken: boolean;
    issuing: boolean;
    answering: boolean;
    loading: boolean;
    valid_now: boolean;
    idle_now: boolean;
    bits: array [entry_t] of boolean;
  begin
    -- reset of the layer alone, the memory keeps its requests
    if ev = RESET then
      resets := resets - 1;
      reset_layer();
    else
      idle_now := mem_idle();
      valid_now := may_issue();

      -- memory response and ADDRESS_ERROR take turns at the packer
      answering := answer_wants(ev) & room
                   & (address_first | !memory_wants(rsp, ev));
      retiring := ENTRIES;
      taken := false;
      if rsp < ENTRIES then
        if !seen_idle then
          assert mem[rsp] = STALE "request issued before mem_idle";
          mem[rsp] := NONE;
        else
          assert mem[rsp] = CURRENT "response of a request from before the reset taken";
          assert busy(rsp) "response for a free entry";
          if entry[rsp].state = ORPHAN | ev = FLUSH then
            retiring := rsp;
          elsif room & !answering then
            retiring := rsp;
            taken := true;
          end;
        end;
      end;
      if taken then
        address_first := true;
      elsif answering then
        address_first := false;
      end;

      cover "entry retires while the stage waits only for it"
        retiring < ENTRIES & ev = QUIET & at_memory() = ENTRIES & stage.full
        & stage.req.inside & !stage.req.ordered & bits_clear() & seen_idle
        & !ordered_at_memory();

      -- issue stage leaves, to memory or with ADDRESS_ERROR
      issuing := ready;
      if issuing | answering then
        assert stage.req.seq = next_out "request left out of arrival order";
        next_out := (next_out + 1) % NSEQ;
      end;
      cover "address error answered" answering;
      cover "address error ahead of a memory response"
        answering & memory_wants(rsp, ev);
      if issuing then
        for e: entry_t do
          if busy(e) & e != retiring then
            assert !clash(stage.req, entry[e]) "conflicting request issued";
          end;
        end;
      end;

      -- conflict vector of the receive head, a cycle ahead
      loading := rx.full & (!stage.full | issuing | answering) & ev = QUIET;
      if loading then
        for e: entry_t do
          bits[e] := busy(e) & clash(rx.req, entry[e])
                     & (e != retiring | !LOAD_DROPS_RETIRE);
        end;
        if issuing & rx.req.inside & LOAD_SEES_ISSUE then
          bits[f] := rx.req.block = stage.req.block
                     & overlap(rx.req.lines, stage.req.lines)
                     & (is_write(rx.req.kind) | is_write(stage.req.kind));
          cover "head conflicts with the request issuing" bits[f];
        end;
        cover "head conflicts with an entry retiring"
          retiring < ENTRIES & clash(rx.req, entry[retiring]);
      end;

      -- tables
      if retiring < ENTRIES then
        clear_entry(retiring);
        mem[retiring] := NONE;
        conflict_bits[retiring] := false;
      end;
      if issuing then
        assert mem[f] = NONE "entry still at memory";
        entry[f].state := stage_orphan ? ORPHAN : LIVE;
        entry[f].block := stage.req.block;
        entry[f].lines := stage.req.lines;
        entry[f].write := is_write(stage.req.kind);
        entry[f].ordered := stage.req.ordered;
        mem[f] := CURRENT;
      end;
      if loading then
        stage := rx;
        conflict_bits := bits;
        empty(rx);
      elsif issuing | answering then
        empty_stage();
      end;

      -- tl_flushed keeps a request presented on m_mem_req, as an orphan
      if ev = FLUSH then
        flushes := flushes - 1;
        empty(rx);
        if valid_now & !issuing then
          stage_orphan := true;
          next_in := (next_out + 1) % NSEQ;
        else
          empty_stage();
          next_out := next_in;
        end;
        for e: entry_t do
          if entry[e].state = LIVE then
            entry[e].state := ORPHAN;
          end;
        end;
      end;

      seen_idle := seen_idle | idle_now;
      if valid_now & !issuing then
        assert may_issue() "m_mem_req withdrawn";
      end;
    end;
  end;
end;

invariant "two conflicting requests at memory"
  forall e: entry_t do forall g: entry_t do
    (e < g & busy(e) & busy(g)) ->
      !(entry[e].block = entry[g].block & overlap(entry[e].lines, entry[g].lines)
        & (entry[e].write | entry[g].write))
  end end;

invariant "ordered request not alone at memory"
  ordered_at_memory() -> at_memory() = 1;

invariant "entry table and memory disagree"
  forall e: entry_t do busy(e) = (mem[e] = CURRENT) end;

invariant "request from before the reset at memory with a new one"
  forall e: entry_t do mem[e] = STALE -> at_memory() = 0 end;

invariant "conflict bit missing in the issue stage"
  stage.full -> forall e: entry_t do
    (busy(e) & clash(stage.req, entry[e])) -> conflict_bits[e]
  end;

invariant "conflict bit of a free entry"
  forall e: entry_t do conflict_bits[e] -> (stage.full & busy(e)) end;

-- Every state reached without a flush or reset is also reached after them
-- (a reset in the first cycle leads back to the start state), so the spent
-- budget can't hide a stuck pipeline here.
liveness "pipeline drains"
  !rx.full & !stage.full & mem_idle() & at_memory() = 0;

cover "both entries at memory"
  at_memory() = ENTRIES;

cover "ordered request at memory"
  ordered_at_memory();

cover "orphan at memory"
  exists e: entry_t do entry[e].state = ORPHAN end;

cover "request kept on m_mem_req through a flush"
  stage_orphan;

cover "stale request dropped after reset"
  exists e: entry_t do mem[e] = STALE end;
