"""Completer bench: olv_mtl_cpl with its hazard table against the cycle model and an ordering scoreboard."""

import collections
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from cpl_model import CplModel, Inputs, Request, conflicts
from mtl_flit import (ADDRESS_ERROR, MEMORY_ERROR, OK, T_ATOMIC, T_READ, T_WRITE, T_WRITE_MASKED, STATUS_NAME,
                      decode_header)

CLOCK_NS = 4
BLOCK_MASK = (1 << 49) - 1
DATA_W = 2048
KINDS = (T_READ, T_WRITE, T_WRITE_MASKED, T_ATOMIC)
DEPTHS = {"mtl": 64, "mtl_small": 8}


class Memory:
    """Answers in any order after a random latency, with errors. It keeps
    what it holds across a reset of the layer, as the real memory does."""

    def __init__(self, rng):
        self.rng = rng
        self.held = {}
        self.presented = None
        self.latency = (1, 8)
        self.answer_rate = 0.7
        self.error_rate = 0.1
        self.ready_rate = 0.8
        self.quiet_until = 0
        self.hold = False

    def take(self, tag, request, cycle):
        self.held[tag] = (request, cycle + self.rng.randint(*self.latency))

    def choose(self, cycle):
        if self.presented is None and not self.hold and self.rng.random() < self.answer_rate:
            due = [tag for tag, (_, when) in self.held.items() if when <= cycle]
            if due:
                tag = self.rng.choice(due)
                error = int(self.rng.random() < self.error_rate)
                self.presented = (tag, error, self.rng.getrandbits(DATA_W))
        return self.presented

    def idle(self, cycle):
        return int(not self.held and cycle >= self.quiet_until)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(int(os.environ.get("OLV_SEED", "1")))
        self.depth = DEPTHS[os.environ.get("OLV_BUILD", "mtl")]
        self.model = CplModel(self.depth)
        self.memory = Memory(self.rng)
        self.cycle = 0
        self.serial = 0
        self.source = collections.deque()
        self.head = None
        self.head_since = None
        self.head_rate = 1.0
        self.msg_rate = 1.0
        self.enable = 1
        self.base = 0
        self.limit = BLOCK_MASK
        self.flush_next = 0
        # scoreboard
        self.order = collections.deque()
        self.awaiting = {}
        self.stats = collections.Counter()
        self.issued = []
        self.max_at_memory = 0
        self.head_wait = []
        self.presented_at = {}
        self.valid_at = {}
        self.reuse_gaps = []
        self.freed_at = {}

    async def start(self):
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start()
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("flush", "req_valid", "req_header", "req_data", "req_mask", "m_mem_req_ready",
                     "s_mem_rsp_valid", "s_mem_rsp_tag", "s_mem_rsp_error", "s_mem_rsp_data", "msg_ready"):
            getattr(dut, name).value = 0
        dut.mem_idle.value = 1
        self.drive_config()
        await self.reset(2)

    def drive_config(self):
        self.dut.cfg_enable.value = self.enable
        self.dut.cfg_aperture_base.value = self.base
        self.dut.cfg_aperture_limit.value = self.limit

    async def reset(self, cycles):
        """Resets the layer alone: the memory keeps its requests and goes on answering."""
        dut = self.dut
        for _ in range(cycles):
            presented = self.memory.choose(self.cycle)
            await FallingEdge(dut.clk)
            dut.rst_n.value = 0
            dut.req_valid.value = 0
            dut.flush.value = 0
            self.drive_response(presented)
            dut.mem_idle.value = self.memory.idle(self.cycle)
            await Timer(1, unit="ns")
            await ReadOnly()
            for name in ("m_mem_req_valid", "s_mem_rsp_ready", "msg_valid"):
                assert self.read(name) == 0, "cycle %d: %s high in reset" % (self.cycle, name)
            await RisingEdge(dut.clk)
            self.cycle += 1
        self.model.reset()
        self.head = None
        self.order.clear()
        self.stats["lost"] += len(self.awaiting)
        self.awaiting.clear()

    def drive_response(self, presented):
        dut = self.dut
        dut.s_mem_rsp_valid.value = int(presented is not None)
        if presented is not None:
            dut.s_mem_rsp_tag.value = presented[0]
            dut.s_mem_rsp_error.value = presented[1]
            dut.s_mem_rsp_data.value = presented[2]

    # requests
    def request(self, kind=None, block=None, lines=None, ordered=None, line=None):
        rng = self.rng
        kind = rng.choice(KINDS) if kind is None else kind
        block = self.pick_block() if block is None else block
        if ordered is None:
            ordered = int(rng.random() < self.ordered_rate)
        self.serial += 1
        tag = self.serial % 2048
        data = rng.getrandbits(DATA_W)
        if kind == T_ATOMIC:
            size = rng.randint(0, 1)
            line = rng.randrange(4) if line is None else line
            offset = rng.randrange(64 >> (2 + size)) << (2 + size)
            addr = block << 8 | line << 6 | offset
            return Request(self.serial, kind, tag, addr=addr, ordered=ordered, amo_op=rng.randint(0, 9),
                           amo_size=size, data=data)
        if lines is None:
            first = rng.randrange(4)
            lines = (first, rng.randint(1, 4 - first))
        # the mask of a masked write may set bytes outside its lines, which the memory must not see
        mask = rng.getrandbits(256) if kind == T_WRITE_MASKED else 0
        return Request(self.serial, kind, tag, block=block, first=lines[0], count=lines[1], ordered=ordered,
                       data=data, mask=mask)

    def pick_block(self):
        if self.rng.random() < 0.1:
            return self.rng.choice(self.outside)
        if self.wide:
            return self.base + self.rng.randrange(3, 3 + 32 * self.depth)
        return self.rng.choice(self.blocks)

    def setup_blocks(self):
        """A few blocks, two of them equal in bits 11:0, and one on each side of the aperture."""
        rng = self.rng
        base = rng.getrandbits(40) << 8 | 0x10
        self.base = base
        self.limit = base + (3 << 12) + 32 * 128
        self.blocks = [base, base + 1, base + 2, base + (1 << 12), base + (3 << 12) + 2]
        self.outside = [base - 1, self.limit + 1]
        self.ordered_rate = 0.05
        self.wide = False

    def offer(self, request):
        self.source.append(request)

    # one cycle
    def label(self):
        return "cycle %d" % self.cycle

    async def step(self, mem_ready=None, msg_ready=None, flush=0):
        dut = self.dut
        rng = self.rng
        model = self.model
        memory = self.memory
        if self.head is None and self.source and not flush and rng.random() < self.head_rate:
            self.head = self.source.popleft()
            self.head_since = self.cycle
            self.presented_at[self.head.serial] = self.cycle
        if flush:
            # the receive unit empties its registers and presents nothing
            if self.head is not None:
                self.stats["head lost"] += 1
            self.head = None
        if mem_ready is None:
            mem_ready = int(rng.random() < memory.ready_rate)
        if msg_ready is None:
            msg_ready = int(rng.random() < self.msg_rate)
        if flush:
            # the packer takes no message in the cycle of a flush
            msg_ready = 0
        presented = memory.choose(self.cycle)
        self.last_presented = presented
        inputs = Inputs(self.head, mem_ready, presented, msg_ready, memory.idle(self.cycle), flush, self.enable,
                        self.base, self.limit)

        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        dut.req_valid.value = int(self.head is not None)
        if self.head is not None:
            dut.req_header.value = self.head.header
            dut.req_data.value = self.head.data
            dut.req_mask.value = self.head.mask
        dut.m_mem_req_ready.value = mem_ready
        self.drive_response(presented)
        dut.msg_ready.value = msg_ready
        dut.mem_idle.value = inputs.mem_idle
        dut.flush.value = flush
        self.drive_config()
        await Timer(1, unit="ns")
        await ReadOnly()

        out = model.outputs(inputs)
        if out.mem_valid:
            self.valid_at.setdefault(out.mem_request.serial, self.cycle)
        self.compare(out, inputs)
        self.score(out, inputs)
        await RisingEdge(dut.clk)
        model.step(inputs, out)
        if out.load:
            self.head_wait.append(self.cycle - self.head_since)
            self.head = None
        if out.issue:
            memory.take(out.mem_tag, out.mem_request, self.cycle)
        if out.rsp_ready:
            memory.presented = None
            memory.held.pop(presented[0], None)
        self.max_at_memory = max(self.max_at_memory, model.at_memory())
        self.cycle += 1
        return out

    def read(self, name):
        return int(getattr(self.dut, name).value)

    def compare(self, out, inputs):
        label = self.label()
        checks = [("req_ready", out.req_ready), ("m_mem_req_valid", out.mem_valid), ("msg_valid", out.msg_valid),
                  ("busy", out.busy), ("mem_ready", out.mem_ready), ("ev_completion", out.ev_completion),
                  ("ev_address_error", out.ev_address_error), ("ev_memory_error", out.ev_memory_error)]
        if inputs.rsp is not None:
            checks.append(("s_mem_rsp_ready", out.rsp_ready))
        for name, expected in checks:
            seen = self.read(name)
            assert seen == int(expected), "%s: %s %d, model %d" % (label, name, seen, int(expected))
        if out.mem_valid:
            request = out.mem_request
            fields = [("m_mem_req_tag", out.mem_tag), ("m_mem_req_op", request.op),
                      ("m_mem_req_addr", request.block), ("m_mem_req_lines", request.lines),
                      ("m_mem_req_mask", request.memory_mask()), ("m_mem_req_data", request.data)]
            if request.kind == T_ATOMIC:
                fields += [("m_mem_req_amo_op", request.amo_op), ("m_mem_req_amo_size", request.amo_size)]
            for name, expected in fields:
                seen = self.read(name)
                assert seen == expected, "%s: %s 0x%x, model 0x%x for %r" % (label, name, seen, expected, request)
        if out.msg_valid:
            header = self.read("msg_header")
            lanes = self.read("msg_lanes")
            assert header == out.msg_header, "%s: msg_header 0x%x, model 0x%x (%r %s)" % (
                label, header, out.msg_header, out.msg_request, STATUS_NAME[out.msg_status])
            assert lanes == out.msg_lanes, "%s: msg_lanes %x, model %x" % (label, lanes, out.msg_lanes)
            if out.msg_from_memory:
                assert self.read("msg_data") == inputs.rsp[2], "%s: msg_data is not the memory's data" % label

    def score(self, out, inputs):
        """Checks of the contract that don't lean on the model's timing."""
        label = self.label()
        memory = self.memory
        if out.load:
            head = inputs.head
            head.outside = not (inputs.enable and inputs.base <= head.block <= inputs.limit)
            self.order.append(head)
            self.awaiting[inputs.head.tag] = inputs.head
            self.stats["accepted"] += 1
        if out.issue:
            request = out.mem_request
            assert self.order and self.order[0] is request, "%s: %r issued out of arrival order" % (label, request)
            assert not request.outside, "%s: %r outside the aperture reached memory" % (label, request)
            self.order.popleft()
            assert out.mem_tag not in memory.held, "%s: entry %d taken twice" % (label, out.mem_tag)
            for tag, (other, _) in memory.held.items():
                assert not conflicts(other, request), "%s: %r issued while %r is at memory" % (label, request, other)
                assert not other.ordered, "%s: %r issued while ordered %r is at memory" % (label, request, other)
            if request.ordered:
                assert not memory.held, "%s: ordered %r issued with %d at memory" % (label, request,
                                                                                    len(memory.held))
            if out.mem_tag in self.freed_at:
                self.reuse_gaps.append(self.cycle - self.freed_at.pop(out.mem_tag))
            self.issued.append((self.cycle, request))
            self.stats["issued"] += 1
            if request.ordered:
                self.stats["ordered issued"] += 1
        if out.ev_completion:
            message = decode_header(out.msg_header)
            request = self.awaiting.pop(message.tag, None)
            assert request is not None, "%s: response for tag %d never accepted or answered twice" % (
                label, message.tag)
            assert request is out.msg_request, "%s: response for tag %d carries another request" % (label,
                                                                                                    message.tag)
            if out.msg_from_memory:
                expected = MEMORY_ERROR if inputs.rsp[1] else OK
                assert message.status == expected, "%s: %r answered %s" % (label, request,
                                                                         STATUS_NAME[message.status])
                self.stats["memory error" if inputs.rsp[1] else "ok"] += 1
            else:
                assert self.order and self.order[0] is request, "%s: %r answered out of order" % (label, request)
                self.order.popleft()
                assert message.status == ADDRESS_ERROR and request.outside, "%s: %r answered %s" % (
                    label, request, STATUS_NAME[message.status])
                self.stats["address error"] += 1
        if out.rsp_ready and inputs.rsp is not None:
            if out.rsp_live:
                self.freed_at[inputs.rsp[0]] = self.cycle
            if out.rsp_drop:
                self.stats["dropped"] += 1
        if inputs.flush:
            presented = out.mem_request if out.mem_valid and not out.issue else None
            lost = [request for request in self.order if request is not presented]
            for request in lost:
                self.awaiting.pop(request.tag, None)
            self.order = collections.deque([presented] if presented else [])
            for tag in list(self.awaiting):
                # requests at memory become orphans and are never answered
                del self.awaiting[tag]
            self.stats["flushes"] += 1

    async def run(self, cycles, flush_rate=0.0, reset_rate=0.0):
        for _ in range(cycles):
            if len(self.source) < 4:
                self.offer(self.request())
            if self.rng.random() < reset_rate:
                await self.reset_mid_traffic()
                continue
            await self.step(flush=int(self.rng.random() < flush_rate))

    async def reset_mid_traffic(self):
        """Reset with responses still held by the memory, and mem_idle low for a while after they are gone."""
        self.stats["resets"] += 1
        self.stats["held at reset"] += len(self.memory.held)
        self.memory.quiet_until = self.cycle + self.rng.randint(2, 30) + 2 * len(self.memory.held)
        await self.reset(self.rng.randint(1, 4))

    async def drain(self, limit=2000):
        start = self.cycle
        self.memory.hold = False
        while self.source or self.head is not None or self.model.stage is not None or self.memory.held:
            assert self.cycle - start < limit, "not drained in %d cycles: %d at memory, stage %r" % (
                limit, len(self.memory.held), self.model.stage and self.model.stage.request)
            await self.step()
        assert not self.awaiting, "requests never answered: %s" % list(self.awaiting.values())[:4]
        assert not self.order, "requests left in the issue order: %s" % list(self.order)[:4]


    async def idle_until_ready(self):
        while not self.model.mem_seen:
            await self.step()

    def head_to_valid(self):
        return [self.valid_at[serial] - self.presented_at[serial] for serial in self.valid_at
                if serial in self.presented_at]


async def new_bench(dut):
    bench = Bench(dut)
    bench.setup_blocks()
    await bench.start()
    return bench


@cocotb.test()
async def test_traffic(dut):
    """Random requests over a few blocks, random memory order, latency and errors, random packer backpressure."""
    bench = await new_bench(dut)
    rng = bench.rng
    for epoch in range(8):
        # few blocks, so that conflicts are frequent, or many, so that the table fills
        bench.wide = epoch % 2 == 1
        bench.head_rate = rng.choice([0.5, 1.0])
        bench.msg_rate = rng.choice([0.3, 0.8, 1.0])
        bench.memory.ready_rate = rng.choice([0.5, 1.0])
        bench.memory.latency = rng.choice([(1, 3), (1, 12), (4, 40), (30, 90)])
        bench.memory.answer_rate = rng.choice([0.4, 1.0])
        bench.ordered_rate = 0.05
        if bench.wide:
            # rare fences and a slow memory, so that many requests are at memory at once
            bench.ordered_rate = 0.005
            bench.memory.latency = (bench.depth // 2, 2 * bench.depth)
            bench.memory.ready_rate = 1.0
            bench.head_rate = 1.0
        if epoch == 6:
            bench.enable = 0
        elif epoch == 7:
            bench.enable = 1
        await bench.run(500)
    await bench.drain()
    stats = bench.stats
    dut._log.info("%d cycles, %s, most at memory %d", bench.cycle, dict(stats), bench.max_at_memory)
    for name, least in (("issued", 200), ("ok", 100), ("memory error", 10), ("address error", 20),
                        ("ordered issued", 3)):
        assert stats[name] >= least, "%d %s, expected at least %d" % (stats[name], name, least)
    assert bench.max_at_memory >= bench.depth // 2
    assert stats["accepted"] == stats["issued"] + stats["address error"]


@cocotb.test()
async def test_flush_and_reset(dut):
    """Flushes and resets of the layer alone in mid-traffic, with responses held by the memory."""
    bench = await new_bench(dut)
    bench.memory.latency = (2, 30)
    for _ in range(6):
        await bench.run(400, flush_rate=0.01, reset_rate=0.004)
    await bench.drain()
    stats = bench.stats
    dut._log.info("%d cycles, %s", bench.cycle, dict(stats))
    assert stats["flushes"] > 5 and stats["resets"] > 2 and stats["held at reset"] > 0
    assert stats["dropped"] > 0


@cocotb.test()
async def test_full_table(dut):
    """CPL_DEPTH reads at memory; the next waits for a free entry and takes the freed one in the next cycle."""
    bench = await new_bench(dut)
    depth = bench.depth
    bench.memory.hold = True
    for index in range(depth + 2):
        bench.offer(bench.request(T_READ, block=bench.base + 3 + index, lines=(0, 4), ordered=0))
    for _ in range(depth + 8):
        out = await bench.step(mem_ready=1)
    assert bench.model.at_memory() == depth and bench.read("busy") == 1
    assert not out.mem_valid and bench.model.stage is not None, "a request issued with the table full"

    # free one entry: its number goes out again in the next cycle
    bench.memory.hold = False
    bench.memory.answer_rate = 1.0
    bench.memory.latency = (0, 0)
    freed = None
    while freed is None:
        out = await bench.step(mem_ready=1, msg_ready=1)
        if out.rsp_ready:
            freed = bench.last_presented[0]
            bench.memory.hold = True
    out = await bench.step(mem_ready=1)
    assert out.issue and out.mem_tag == freed, "freed entry %d not taken in the next cycle" % freed
    await bench.drain()
    dut._log.info("most at memory %d, reuse gaps %s", bench.max_at_memory, sorted(set(bench.reuse_gaps)))
    assert bench.max_at_memory == depth


@cocotb.test()
async def test_latency(dut):
    """Head to m_mem_req_valid in one cycle, one request and one response per cycle, response into the packer at once."""
    bench = await new_bench(dut)
    await bench.idle_until_ready()
    count = 3 * bench.depth
    for index in range(count):
        bench.offer(bench.request(T_READ, block=bench.base + (index % 64), lines=(index % 4, 1), ordered=0))
    bench.memory.latency = (1, 1)
    bench.memory.answer_rate = 1.0
    bench.memory.error_rate = 0.0
    issues = []
    messages = []
    while len(issues) < count:
        out = await bench.step(mem_ready=1, msg_ready=1)
        if out.issue:
            issues.append(bench.cycle)
        if out.rsp_ready:
            assert out.ev_completion, "memory response taken without its message"
            messages.append(bench.cycle)
    latencies = collections.Counter(bench.head_to_valid())
    assert set(latencies) == {1}, "head to m_mem_req_valid: %s" % dict(latencies)
    gaps = {later - earlier for earlier, later in zip(issues, issues[1:])}
    assert gaps == {1}, "issue gaps %s" % sorted(gaps)
    rsp_gaps = collections.Counter(later - earlier for earlier, later in zip(messages, messages[1:]))
    assert rsp_gaps[1] > count // 2, "responses not one per cycle: %s" % dict(rsp_gaps)
    assert max(bench.head_wait) == 0, "head waited %d cycles" % max(bench.head_wait)
    await bench.drain()
    dut._log.info("head to m_mem_req_valid %s cycles (m_rx transfer to valid one more), issue gaps %s, "
                  "response gaps %s", sorted(latencies), sorted(gaps), dict(rsp_gaps))


async def directed(bench, requests, answer_rate=1.0, latency=(3, 3)):
    """Runs a fixed list of requests to the end and returns the cycle each was issued."""
    bench.memory.latency = latency
    bench.memory.answer_rate = answer_rate
    bench.memory.error_rate = 0.0
    bench.memory.ready_rate = 1.0
    bench.msg_rate = 1.0
    for request in requests:
        bench.offer(request)
    await bench.drain()
    return {request.serial: cycle for cycle, request in bench.issued}


@cocotb.test()
async def test_conflicts_and_fences(dut):
    """Write then read of one line waits, reads pass reads, different lines pass, a false match waits, fences."""
    bench = await new_bench(dut)
    await bench.idle_until_ready()
    base = bench.base
    cases = [
        ("write then read, one line", [bench.request(T_WRITE, base, (1, 1), 0), bench.request(T_READ, base, (1, 2), 0)],
         True),
        ("read then read", [bench.request(T_READ, base, (0, 4), 0), bench.request(T_READ, base, (0, 4), 0)], False),
        ("write, other lines", [bench.request(T_WRITE, base, (0, 2), 0), bench.request(T_WRITE, base, (2, 2), 0)],
         False),
        ("false match above bit 19", [bench.request(T_WRITE, base, (0, 1), 0),
                                      bench.request(T_READ, base + (1 << 12), (0, 1), 0)], True),
        ("other block", [bench.request(T_WRITE, base, (0, 1), 0), bench.request(T_WRITE, base + 1, (0, 1), 0)],
         False),
        ("atomic then read of its line", [bench.request(T_ATOMIC, base, ordered=0, line=2),
                                          bench.request(T_READ, base, (2, 1), 0)], True),
        ("masked write then atomic", [bench.request(T_WRITE_MASKED, base, (0, 4), 0),
                                      bench.request(T_ATOMIC, base, ordered=0, line=3)], True),
        ("ordered read behind a read", [bench.request(T_READ, base + 1, (0, 1), 0),
                                        bench.request(T_READ, base + 2, (0, 1), 1)], True),
        ("read behind an ordered read", [bench.request(T_READ, base + 1, (0, 1), 1),
                                         bench.request(T_READ, base + 2, (0, 1), 0)], True),
    ]
    for name, requests, waits in cases:
        issued = await directed(bench, requests)
        first, second = (issued[request.serial] for request in requests)
        gap = second - first
        # a waiting request goes the cycle after its blocker's response is taken, 3 cycles after it issued
        if waits:
            assert gap >= 4, "%s: second issued %d cycles after the first" % (name, gap)
        else:
            assert gap == 1, "%s: second issued %d cycles after the first" % (name, gap)
        dut._log.info("%s: gap %d", name, gap)


@cocotb.test()
async def test_address_errors(dut):
    """ADDRESS_ERROR answers skip conflicts, fences and a full table, and take turns with memory responses."""
    bench = await new_bench(dut)
    await bench.idle_until_ready()
    base = bench.base
    bench.memory.hold = True
    bench.offer(bench.request(T_READ, base + 1, (0, 1), 1))
    bench.offer(bench.request(T_WRITE, base - 1, (0, 1), 1))
    bench.offer(bench.request(T_ATOMIC, bench.limit + 1, ordered=0))
    for _ in range(8):
        await bench.step(mem_ready=1, msg_ready=1)
    assert bench.stats["address error"] == 2, "answers waited behind the ordered read at memory"

    # both kinds of message at once: they take turns
    bench.memory.hold = False
    await bench.drain()
    bench.memory.hold = True
    for index in range(bench.depth):
        bench.offer(bench.request(T_WRITE, base + 2 + index, (1, 1), 0))
    for _ in range(bench.depth + 4):
        await bench.step(mem_ready=1)
    bench.memory.hold = False
    bench.memory.latency = (0, 0)
    bench.memory.answer_rate = 1.0
    for index in range(12):
        bench.offer(bench.request(T_READ, bench.limit + 1 + index, (0, 1), 0))
    # when both wait, the kind that did not send the last message goes
    winners = ""
    last = None
    while bench.memory.held or bench.source or bench.head is not None:
        out = await bench.step(mem_ready=1, msg_ready=int(bench.rng.random() < 0.7))
        if out.ev_completion:
            kind = "m" if out.msg_from_memory else "e"
            if out.both_waiting:
                assert kind != last, "cycle %d: %s sent twice in a row while both waited" % (bench.cycle - 1, kind)
                winners += kind
            last = kind
    dut._log.info("winners while both waited: %s", winners)
    assert len(winners) >= 8, "both kinds waited together only %d times" % len(winners)
    await bench.drain()


@cocotb.test()
async def test_mem_idle_after_reset(dut):
    """After a reset nothing issues and every response is dropped until mem_idle has been seen high."""
    bench = await new_bench(dut)
    await bench.idle_until_ready()
    bench.memory.hold = True
    for index in range(6):
        bench.offer(bench.request(T_WRITE, bench.base + index, (0, 4), 0))
    for _ in range(12):
        await bench.step(mem_ready=1)
    held = len(bench.memory.held)
    assert held == 6
    bench.memory.quiet_until = bench.cycle + 40
    await bench.reset(2)
    bench.memory.hold = False
    bench.memory.answer_rate = 1.0
    bench.memory.latency = (0, 0)
    for index in range(4):
        bench.offer(bench.request(T_READ, bench.base + index, (0, 4), 0))
    issued_before = bench.stats["issued"]
    while not bench.model.mem_seen:
        out = await bench.step(mem_ready=1)
        assert not out.mem_valid
        assert not out.msg_valid or not out.msg_from_memory
    assert bench.stats["issued"] == issued_before and bench.stats["dropped"] >= held
    await bench.drain()


# Cases from the model of the issue pipeline: each one breaks a copy of the
# model that lacks one of its rules.

def quiet_memory(bench, latency):
    bench.memory.latency = (latency, latency)
    bench.memory.answer_rate = 1.0
    bench.memory.error_rate = 0.0
    bench.memory.ready_rate = 1.0
    bench.msg_rate = 1.0


def present(bench, request):
    bench.head = request
    bench.head_since = bench.cycle
    bench.presented_at[request.serial] = bench.cycle


async def step_until_issued(bench, request, limit=200):
    for _ in range(limit):
        out = await bench.step()
        if out.issue and out.mem_request is request:
            return bench.cycle - 1
    raise AssertionError("%r not issued in %d cycles" % (request, limit))


@cocotb.test()
async def test_model_retire_in_load_cycle(dut):
    """A head that conflicts with an entry whose response is taken in its load cycle issues in the next cycle."""
    bench = await new_bench(dut)
    await bench.idle_until_ready()
    quiet_memory(bench, 5)
    write = bench.request(T_WRITE, bench.base, (0, 1), 0)
    read = bench.request(T_READ, bench.base, (0, 2), 0)
    bench.offer(write)
    issued = await step_until_issued(bench, write)
    while bench.cycle < issued + 5:
        await bench.step()
    present(bench, read)
    out = await bench.step()
    assert out.load and out.rsp_ready and out.rsp_live, "load and response not in one cycle"
    out = await bench.step()
    assert out.issue and out.mem_request is read, "the head waited for an entry already free"
    await bench.drain()


@cocotb.test()
async def test_model_head_meets_issue(dut):
    """A head loaded in the cycle a conflicting request issues waits for that request's response."""
    bench = await new_bench(dut)
    await bench.idle_until_ready()
    quiet_memory(bench, 10)
    for kinds in ((T_WRITE, T_READ), (T_READ, T_WRITE), (T_ATOMIC, T_WRITE_MASKED)):
        first = bench.request(kinds[0], bench.base + 2, (3, 1), 0, line=3)
        second = bench.request(kinds[1], bench.base + 2, (2, 2), 0)
        bench.offer(first)
        bench.offer(second)
        met = False
        answered = None
        while True:
            out = await bench.step()
            if out.issue and out.mem_request is first:
                met = out.load and bench.head is None
                assert met, "the second request was not loaded while the first issued"
            if out.rsp_ready and out.msg_request is first:
                answered = bench.cycle - 1
            if out.issue and out.mem_request is second:
                assert answered is not None and bench.cycle - 1 == answered + 1, \
                    "second issued at %d, first answered at %s" % (bench.cycle - 1, answered)
                break
        await bench.drain()


@cocotb.test()
async def test_model_stale_response_after_reset(dut):
    """A response to a request from before the reset is dropped, and its entry is not reused until mem_idle."""
    bench = await new_bench(dut)
    await bench.idle_until_ready()
    quiet_memory(bench, 1)
    bench.memory.hold = True
    old = bench.request(T_READ, bench.base, (0, 4), 0)
    bench.offer(old)
    await step_until_issued(bench, old)
    bench.memory.quiet_until = bench.cycle + 12
    await bench.reset(1)

    # the first access arrives in the first cycle after reset, and the stale response some cycles later
    new = bench.request(T_READ, bench.base + 1, (0, 4), 0)
    present(bench, new)
    for _ in range(4):
        out = await bench.step()
        assert not out.mem_valid
    bench.memory.hold = False
    dropped = None
    while True:
        out = await bench.step()
        if out.rsp_ready and dropped is None:
            assert out.rsp_drop and not out.msg_valid, "stale response went to the packer"
            dropped = bench.cycle - 1
        if out.issue:
            assert out.mem_request is new and dropped is not None and bench.model.mem_seen
            assert bench.cycle - 1 > bench.memory.quiet_until, "issued before mem_idle was seen"
            break
    await bench.drain()


@cocotb.test()
async def test_flush_presented(dut):
    """A flush keeps a request presented on m_mem_req, which issues as an orphan, and drops one only staged."""
    bench = await new_bench(dut)
    await bench.idle_until_ready()
    quiet_memory(bench, 3)
    bench.memory.hold = True
    blocker = bench.request(T_WRITE, bench.base, (1, 1), 0)
    staged = bench.request(T_READ, bench.base, (1, 1), 0)
    bench.offer(blocker)
    bench.offer(staged)
    await step_until_issued(bench, blocker)
    for _ in range(3):
        out = await bench.step()
    assert bench.model.stage is not None and bench.model.stage.request is staged and not out.mem_valid
    await bench.step(flush=1)
    assert bench.model.stage is None, "a staged request not presented survived the flush"

    # presented with m_mem_req_ready low through the flush
    kept = bench.request(T_WRITE, bench.base + 1, (0, 4), 0)
    bench.offer(kept)
    for _ in range(3):
        out = await bench.step(mem_ready=0)
    assert out.mem_valid and out.mem_request is kept
    out = await bench.step(mem_ready=0, flush=1)
    assert out.mem_valid
    out = await bench.step(mem_ready=1)
    assert out.issue and out.mem_request is kept
    bench.memory.hold = False
    messages = 0
    while bench.memory.held:
        out = await bench.step()
        messages += int(out.ev_completion)
    assert messages == 0, "an orphan's response reached the packer"
    assert bench.stats["dropped"] >= 2
    await bench.drain()
