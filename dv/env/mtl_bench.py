"""Pair testbench of Olivares-MTL: two ports joined through the replay-layer model, with agents and memories."""

import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster

from mtl_agents import Agent, Layout
from mtl_flit import (
    OK,
    SLOT_MASK,
    SLOT_W,
    STATUS_NAME,
    VC_REQ,
    VC_RSP,
    CheckError,
    byte_mask_of_lines,
    decode_header,
    lanes_of,
)
from mtl_link import Link
from mtl_memory import Memory
from olv_bench_base import BenchBase, Driven
from mtl_model import (
    COUNTERS,
    ID_VALUE,
    IRQ_BAD_RESPONSE,
    IRQ_FLUSH,
    IRQ_MALFORMED,
    IRQ_TIMEOUT,
    REG_APERTURE_BASE_HI,
    REG_APERTURE_BASE_LO,
    REG_APERTURE_LIMIT_HI,
    REG_APERTURE_LIMIT_LO,
    REG_CAP,
    REG_COUNTER,
    REG_CTRL,
    REG_ID,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_PACK_WAIT,
    REG_STATUS,
    REG_TIMEOUT,
    Model,
)

CLOCK_PERIOD_NS = 4

# NUM_TAGS, ID_W, CPL_DEPTH of each build
BUILDS = {"mtl": (256, 10, 64), "mtl_small": (32, 4, 8)}

REQ_FIELDS = ("op", "id", "addr", "lines", "ordered", "mask", "data", "amo_op", "amo_size")
MEM_FIELDS = ("op", "addr", "lines", "mask", "data", "amo_op", "amo_size", "tag")


def describe(payload):
    headers = [payload >> (SLOT_W * slot) & SLOT_MASK for slot in range(4)]
    return [decode_header(header) for header in headers if header]


class MemoryView:
    """The fields of a request presented on m_mem_req, named as the memory's accesses are."""

    def __init__(self, op, block, lines, mask, data, amo_op, amo_size, tag):
        self.op = op
        self.block = block
        self.lines = lines
        self.mask = mask
        self.data = data
        self.amo_op = amo_op
        self.amo_size = amo_size
        self.tag = tag


def read(handle):
    value = handle.value
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


class Port:
    """One olv_mtl instance with its agents, its memory and its side of the replay-layer model."""

    def __init__(self, bench, name):
        dut = bench.dut
        prefix = name.lower() + "_"
        self.bench = bench
        self.name = name
        self.prefix = prefix

        def handle(signal):
            return getattr(dut, prefix + signal)

        self.h = {signal: handle(signal) for signal in (
            "s_req_ready", "m_rsp_valid", "m_rsp_id", "m_rsp_status", "m_rsp_data", "m_mem_req_valid",
            "m_mem_req_op", "m_mem_req_addr", "m_mem_req_lines", "m_mem_req_mask", "m_mem_req_data",
            "m_mem_req_amo_op", "m_mem_req_amo_size", "m_mem_req_tag", "s_mem_rsp_ready", "s_tx_valid",
            "s_tx_vc", "s_tx_data", "m_rx_ready", "s_apb_psel", "s_apb_penable", "s_apb_pwrite", "s_apb_paddr",
            "s_apb_pwdata", "s_apb_prdata", "s_apb_pready", "s_apb_pslverr", "irq")}
        self.rst_n = Driven(handle("rst_n"), 0)
        self.req_valid = Driven(handle("s_req_valid"), 0)
        self.req = {field: Driven(handle("s_req_" + field), 0) for field in REQ_FIELDS}
        self.rsp_ready = Driven(handle("m_rsp_ready"), 0)
        self.mem_req_ready = Driven(handle("m_mem_req_ready"), 0)
        self.mem_rsp_valid = Driven(handle("s_mem_rsp_valid"), 0)
        self.mem_rsp_tag = Driven(handle("s_mem_rsp_tag"), 0)
        self.mem_rsp_error = Driven(handle("s_mem_rsp_error"), 0)
        self.mem_rsp_data = Driven(handle("s_mem_rsp_data"), 0)
        self.mem_idle = Driven(handle("mem_idle"), 0)
        self.tx_ready = Driven(handle("s_tx_ready"), 0)
        self.tx_credit = Driven(handle("tx_credit"), 0)
        self.tx_credit_two = Driven(handle("tx_credit_two"), 0)
        self.rx_valid = Driven(handle("m_rx_valid"), 0)
        self.rx_vc = Driven(handle("m_rx_vc"), 0)
        self.rx_data = Driven(handle("m_rx_data"), 0)
        self.tl_up = Driven(handle("tl_up"), 0)
        self.tl_flushed = Driven(handle("tl_flushed"), 0)

        self.apb = ApbMaster(ApbBus.from_prefix(dut, prefix + "s_apb"), dut.clk)
        self.apb.return_int = True
        self.apb.log.setLevel(logging.WARNING)

        self.side = bench.link.side(name)
        self.memory = Memory(name, bench.rng)
        self.layout = None
        self.agent = None
        self.in_reset = True
        self.driven_request = None
        self.tx_vc_probe = 0
        self.rx_ready_probe = 0
        self.rx_ready_last = 0
        self.rx_transfer_last = 0
        self.pulse_last = 0
        self.shown = None
        self.mem_shown = None
        self.mem_presented = None
        self.mem_valid_since = None
        self.streams = dict.fromkeys(("s_req", "m_rsp", "m_mem_req", "s_mem_rsp"), 0)
        self.flits = {VC_REQ: 0, VC_RSP: 0}
        self.data_flits = {VC_REQ: 0, VC_RSP: 0}
        self.listeners = []


class Bench(BenchBase):
    def __init__(self, dut, variant=0):
        self.dut = dut
        self.log = logging.getLogger("mtl.bench")
        self.log.setLevel(logging.INFO)
        self.seed = int(os.environ.get("OLV_SEED", cocotb.RANDOM_SEED))
        self.rng = random.Random(self.seed * 1000003 + variant)
        self.build = os.environ.get("OLV_BUILD", "mtl")
        self.num_tags, self.id_w, self.cpl_depth = self.parameters()
        self.cycle = 0
        self.last_progress = 0
        self.watchdog_limit = 3000
        self.cycle_limit = 60000
        self.errors = []
        self.hooks = []
        self.actions = {}
        self.covered = {}
        self.trace = bool(os.environ.get("OLV_TRACE"))

        self.link = Link(self.rng)
        self.a = Port(self, "A")
        self.b = Port(self, "B")
        self.ports = (self.a, self.b)
        self.a.peer = self.b
        self.b.peer = self.a
        self.model = Model(self, self.num_tags, self.id_w, self.cpl_depth)
        for side in self.link.sides:
            side.on_lost = self.model.lost_payload
        for port in self.ports:
            # each port's agents aim at the peer's memory, whose aperture the peer holds
            port.layout = Layout(self.rng)
            port.agent = Agent(port.name, self.rng, self.id_w, port.layout, peek=port.peer.memory.read_value)
        for port in self.ports:
            port.memory.side_words = port.peer.layout.words
        self.settings = {"tick": 1024, "ticks": 7, "pack_wait": 4, "irq_enable": 0xF}
        self._loop_task = None

    def parameters(self):
        try:
            return tuple(int(getattr(self.dut, name).value) for name in ("NUM_TAGS", "ID_W", "CPL_DEPTH"))
        except (AttributeError, TypeError, ValueError):
            return BUILDS[self.build]

    def agent_of(self, name):
        return self.a.agent if name == "A" else self.b.agent

    def memory_of(self, name):
        return self.a.memory if name == "A" else self.b.memory

    # start-up

    async def start(self, reset_cycles=6):
        self.dut.clk.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_PERIOD_NS, unit="ns").start(start_high=False))
        self._loop_task = cocotb.start_soon(self._cycle_loop())
        await self.cycles(reset_cycles)
        for port in self.ports:
            self.set_reset(port, 1)
        await self.cycles(2)

    def set_reset(self, port, level):
        def act():
            port.rst_n.set(level)
            if level:
                port.in_reset = False
                self.link.release(port.side, self.cycle, self.rng.randint(4, 12))
        self.at(self.cycle + 1, act)

    async def bring_up(self):
        for port in self.ports:
            await self.check_identity(port)
            await self.program(port)
        await self.wait_until(lambda: all(port.side.up for port in self.ports), 200, "tl_up at both ports")

    async def check_identity(self, port):
        for address, expected in ((REG_ID, ID_VALUE), (REG_CAP, self.model.expected_cap())):
            value = await self.read(port, address)
            if value != expected:
                raise CheckError("port %s: register 0x%03x reads 0x%x, expected 0x%x" % (port.name, address, value,
                                                                                       expected))

    async def program(self, port, enable=3):
        """Aperture of the peer's agents, timeout, PACK_WAIT and interrupts, then the enables."""
        layout = port.peer.layout
        settings = self.settings
        for address, value in ((REG_APERTURE_BASE_LO, layout.base & 0xFFFFFFFF),
                               (REG_APERTURE_BASE_HI, layout.base >> 32),
                               (REG_APERTURE_LIMIT_LO, layout.limit & 0xFFFFFFFF),
                               (REG_APERTURE_LIMIT_HI, layout.limit >> 32),
                               (REG_TIMEOUT, settings["tick"] | settings["ticks"] << 16),
                               (REG_PACK_WAIT, settings["pack_wait"]),
                               (REG_IRQ_ENABLE, settings["irq_enable"]),
                               (REG_CTRL, enable)):
            await self.write(port, address, value)

    # registers; the APB master returns in the access cycle, before the monitor has seen it

    async def read(self, port, address):
        value = await port.apb.read(address)
        await RisingEdge(self.dut.clk)
        self.progress()
        return value

    async def write(self, port, address, value):
        await port.apb.write(address, value)
        await RisingEdge(self.dut.clk)
        self.progress()

    # per-cycle work

    async def _cycle_loop(self):
        falling = FallingEdge(self.dut.clk)
        settle = Timer(250, unit="ps")
        read_only = ReadOnly()
        while True:
            await falling
            self.cycle += 1
            cycle = self.cycle
            for action in self.actions.pop(cycle, ()):
                action()
            self.link.begin_cycle(cycle)
            for port in self.ports:
                self.model.port(port.name).config.update(cycle)
                self._drive(port)
            await settle
            for port in self.ports:
                vc = read(port.h["s_tx_vc"]) if not port.in_reset else 0
                port.tx_vc_probe = vc
                port.tx_ready.set(0 if port.in_reset else port.side.tx_ready(vc))
            await settle
            for port in self.ports:
                port.rx_ready_probe = read(port.h["m_rx_ready"])
                presented = None if port.in_reset else self.link.present(port.side, cycle)
                port.rx_valid.set(int(presented is not None))
                if presented is not None:
                    port.rx_vc.set(presented[0])
                    port.rx_data.set(presented[1])
            await read_only
            try:
                for port in self.ports:
                    self._sample(port, cycle)
                for hook in list(self.hooks):
                    hook(cycle)
                if cycle % 256 == 0:
                    self.model.sweep(cycle)
            except CheckError as error:
                self.fail(str(error))
            for text in self.model.errors + self.link.errors:
                self.fail(text)
            self.model.errors.clear()
            self.link.errors.clear()
            if cycle - self.last_progress > self.watchdog_limit and self.owed():
                self.fail("watchdog: nothing moved for %d cycles with requests owed" % self.watchdog_limit)
                self.last_progress = cycle
            if cycle > self.cycle_limit:
                self.fail("cycle limit of %d reached" % self.cycle_limit)
                self.cycle_limit += 20000

    def owed(self):
        return any(port.agent.current is not None or self.model.port(port.name).pending or port.memory.outstanding
                   for port in self.ports)

    def _drive(self, port):
        side = port.side
        port.tl_up.set(side.up)
        port.tl_flushed.set(side.pulse)
        port.tx_credit.set(side.tx_credit)
        port.tx_credit_two.set(side.tx_credit_two)

        ready, presented, idle = port.memory.drive(self.cycle)
        port.mem_req_ready.set(ready)
        port.mem_idle.set(idle)
        port.mem_rsp_valid.set(int(presented is not None))
        if presented is not None and presented is not port.mem_presented:
            port.mem_rsp_tag.set(presented.tag)
            port.mem_rsp_error.set(presented.error)
            port.mem_rsp_data.set(presented.response)
        port.mem_presented = presented

        if port.in_reset:
            port.req_valid.set(0)
            port.rsp_ready.set(0)
            return
        request = port.agent.drive(self.cycle)
        port.req_valid.set(int(request is not None))
        if request is not None and request is not port.driven_request:
            for field in REQ_FIELDS:
                port.req[field].set(getattr(request, field))
            port.driven_request = request
        port.rsp_ready.set(port.agent.response_ready_now())

    def _sample(self, port, cycle):
        h = port.h
        model = self.model
        name = port.name
        if port.in_reset or not port.rst_n.value:
            for signal in ("s_req_ready", "m_rsp_valid", "m_mem_req_valid", "s_mem_rsp_ready", "s_tx_valid",
                           "m_rx_ready", "s_apb_pready", "irq"):
                if read(h[signal]):
                    self.fail("port %s: %s high in reset" % (name, signal))
            port.shown = None
            port.mem_shown = None
            port.rx_ready_last = 0
            return

        # local requests
        if port.req_valid.value and read(h["s_req_ready"]):
            request = port.agent.accepted(cycle)
            model.accept(name, request, cycle, port.tl_up.value)
            port.streams["s_req"] += 1
            self.progress()
            if self.trace:
                self.log.info("trace %d %s accepts %r", cycle, name, request)

        # transmit
        if read(h["s_tx_valid"]):
            vc = read(h["s_tx_vc"])
            if vc != port.tx_vc_probe:
                self.fail("port %s: s_tx_vc changed from %d to %d within a cycle" % (name, port.tx_vc_probe, vc))
            if not port.tx_ready.value:
                self.fail("port %s: s_tx_valid raised with s_tx_ready low" % name)
            else:
                payload = read(h["s_tx_data"])
                # the model learns the payload's requests before the link may lose it
                messages = model.tx_payload(name, vc, payload, cycle)
                self.link.taken(port.side, vc, payload, cycle)
                port.flits[vc] += 1
                if any(message.lanes for message in messages):
                    port.data_flits[vc] += 1
                for listener in port.listeners:
                    listener("tx", cycle, vc, messages)
                if self.trace:
                    self.log.info("trace %d %s sends VC %d %s", cycle, name, vc, messages)
                self.progress()

        # receive, with the consumer rule
        ready = read(h["m_rx_ready"])
        if ready != port.rx_ready_probe:
            self.fail("port %s: m_rx_ready went from 0x%x to 0x%x when m_rx_valid, m_rx_vc and m_rx_data changed"
                      % (name, port.rx_ready_probe, ready))
        kept = port.rx_ready_last & ~port.rx_transfer_last
        if kept & ~ready and not port.side.pulse and not port.pulse_last:
            self.fail("port %s: m_rx_ready 0x%x fell to 0x%x with no transfer, flush or reset"
                      % (name, port.rx_ready_last, ready))
        transfer = 0
        if port.rx_valid.value:
            vc = port.rx_vc.value
            if ready >> vc & 1:
                transfer = 1 << vc
                payload = port.rx_data.value
                self.link.transferred(port.side, vc, cycle)
                model.rx_payload(name, vc, payload, cycle)
                if self.trace:
                    self.log.info("trace %d %s receives VC %d %s", cycle, name, vc, describe(payload))
                for listener in port.listeners:
                    listener("rx", cycle, vc, payload)
                self.progress()
        port.side.rx_ready_before = ready
        port.rx_ready_last = ready
        port.rx_transfer_last = transfer
        port.pulse_last = port.side.pulse

        # memory; a request may issue from the cycle after mem_idle is first seen high
        if read(h["m_mem_req_valid"]):
            fields = tuple(read(h["m_mem_req_" + field]) for field in MEM_FIELDS)
            if port.mem_shown is None:
                port.mem_valid_since = cycle
            elif port.mem_shown != fields:
                self.fail("port %s: m_mem_req changed while waiting: %s to %s" % (name, port.mem_shown[:3],
                                                                                  fields[:3]))
            if port.mem_req_ready.value:
                op, block, lines, mask, data, amo_op, amo_size, tag = fields
                access = port.memory.take(cycle, tag, op, block, lines, mask, data, amo_op, amo_size)
                access.presented = port.mem_valid_since
                model.mem_issue(name, access, cycle, port.memory)
                port.streams["m_mem_req"] += 1
                if self.trace:
                    self.log.info("trace %d memory %s takes %r for %r", cycle, name, access, access.request)
                port.mem_shown = None
                self.progress()
            else:
                port.mem_shown = fields
        elif port.mem_shown is not None:
            self.fail("port %s: m_mem_req_valid fell before the request was taken" % name)
            port.mem_shown = None
        if port.mem_idle.value:
            model.port(name).idle_seen = True
        if port.mem_presented is not None and read(h["s_mem_rsp_ready"]):
            access = port.memory.retire(cycle)
            model.mem_retire(name, access, cycle)
            port.streams["s_mem_rsp"] += 1
            if self.trace:
                self.log.info("trace %d memory %s answer taken: %r%s%s", cycle, name, access,
                              " error" * access.error, " orphan" * access.orphan)
            self.progress()

        # responses, before a flush of this cycle is judged
        if read(h["m_rsp_valid"]):
            ident = read(h["m_rsp_id"])
            status = read(h["m_rsp_status"])
            if port.shown is None:
                data = read(h["m_rsp_data"]) if status == OK else 0
                request = model.rsp_appear(name, ident, status, data, cycle)
                port.shown = (ident, status, data)
                if self.trace:
                    self.log.info("trace %d %s responds %s to %r", cycle, name, STATUS_NAME[status], request)
                for listener in port.listeners:
                    listener("rsp", cycle, ident, status)
            elif port.shown[:2] != (ident, status):
                self.fail("port %s: m_rsp changed from ID %d %s to ID %d %s while waiting"
                          % (name, port.shown[0], STATUS_NAME[port.shown[1]], ident, STATUS_NAME[status]))
            if port.rsp_ready.value:
                model.rsp_taken(name, ident, cycle)
                port.streams["m_rsp"] += 1
                port.shown = None
                self.progress()
        elif port.shown is not None:
            self.fail("port %s: m_rsp_valid fell before the response was taken" % name)
            port.shown = None

        if port.side.pulse:
            presented = None
            if port.mem_shown is not None:
                presented = MemoryView(*port.mem_shown)
            model.flush_pulse(name, cycle, presented)
            self.cover("flush at %s" % name)
            self.log.info("cycle %d: tl_flushed at %s", cycle, name)

        # registers
        if (read(h["s_apb_psel"]) and read(h["s_apb_penable"])
                and read(h["s_apb_pready"]) and read(h["s_apb_pwrite"])):
            model.register_write(name, read(h["s_apb_paddr"]), read(h["s_apb_pwdata"]),
                                 cycle)

    # episodes

    def flush(self, first=None, gap=None, down=None):
        rng = self.rng
        first = first or rng.choice(self.link.sides)
        self.link.flush(first, self.cycle, rng.randint(0, 6) if gap is None else gap,
                        rng.randint(2, 30) if down is None else down)

    async def reset_port(self, port, reset_cycles, gap, first_request=None):
        """Reset of one port with its replay layer, its peer flushing gap cycles later; the memory runs on.

        The release comes with an APB read of ID and, if given, a request on
        s_req in the first cycle after reset. The port is then programmed
        again. Returns what the APB read saw.
        """
        def assert_reset():
            port.rst_n.set(0)
            port.in_reset = True
            self.link.reset(port.side, self.cycle, gap)
            self.model.reset(port.name, self.cycle)
            port.agent.reset()
            port.driven_request = None
            self.cover("reset of %s" % port.name)
            self.log.info("cycle %d: reset of %s, its peer flushes %d cycles later", self.cycle, port.name, gap + 1)

        self.at(self.cycle + 1, assert_reset)
        await self.cycles(1 + reset_cycles)

        def released():
            port.in_reset = False
            self.log.info("cycle %d: %s out of reset", self.cycle, port.name)
            self.link.release(port.side, self.cycle, self.rng.randint(4, 12))
            if first_request is not None:
                port.agent.send(first_request)

        self.at(self.cycle + 1, released)
        seen = await self.release_with_access(port, REG_ID)
        await self.program(port)
        return seen

    # traffic

    def block_request(self, port, kind, block, lines=4, first=0):
        """A request for whole lines of one block, kind "read" or "write"."""
        request = port.agent.make("read" if kind == "read" else "write", block=block, take_id=False)
        request.addr = block << 8 | first << 6
        request.lines = lines
        request.ordered = 0
        if kind != "read":
            request.mask = byte_mask_of_lines(lanes_of(first, lines))
        return request

    def start_traffic(self, rate_low=0.3, rate_high=1.0):
        for port in self.ports:
            port.agent.set_rate(self.rng.uniform(rate_low, rate_high))

    async def drain(self, limit=4000):
        for port in self.ports:
            port.agent.set_rate(0.0)
            port.agent.stall_rate = 0.0
            port.agent.response_ready = 1.0

        # a quarantined tag waits for its late response, which may still be in the peer's packer
        def drained():
            return not self.owed() and not self.link.owed() and not any(
                self.model.port(port.name).tags for port in self.ports)

        try:
            await self.wait_until(drained, limit, "drain of both ports")
        except CheckError as error:
            details = []
            for port in self.ports:
                state = self.model.port(port.name)
                details.append("%s: %d pending %s, %d tags held %s, memory %d"
                               % (port.name, len(state.pending), list(state.pending.values())[:3], len(state.tags),
                                  list(state.tags.values())[:3], len(port.memory.outstanding)))
            raise CheckError("%s: %s" % (error, "; ".join(details)))

    async def check_counters(self, names=None):
        """Counters and interrupt status against the model, where the model knows them exactly.

        A few idle cycles first let a message that arrived last leave the
        receive register, where the model has already counted it.
        """
        await self.idle(8)
        for port in self.ports:
            state = self.model.port(port.name)
            for counter in names or COUNTERS:
                if counter not in state.exact:
                    continue
                value = await self.read(port, REG_COUNTER[counter])
                if value != state.counts[counter]:
                    raise CheckError("port %s: CNT_%s reads %d, expected %d" % (port.name, counter, value,
                                                                               state.counts[counter]))
            status = await self.read(port, REG_IRQ_STATUS)
            known = 1 << IRQ_TIMEOUT | 1 << IRQ_FLUSH
            if "MALFORMED" in state.exact:
                known |= 1 << IRQ_MALFORMED
            if "BAD_RESPONSE" in state.exact:
                known |= 1 << IRQ_BAD_RESPONSE
            if status & known != state.irq_events & known:
                raise CheckError("port %s: IRQ_STATUS 0x%x, expected 0x%x in the bits of 0x%x"
                                 % (port.name, status, state.irq_events & known, known))
            enable = state.config.values[REG_IRQ_ENABLE]
            if read(port.h["irq"]) != int(bool(status & enable)):
                raise CheckError("port %s: irq %d with IRQ_STATUS 0x%x and IRQ_ENABLE 0x%x"
                                 % (port.name, read(port.h["irq"]), status, enable))

    async def check_status(self, port, tl_up=1, busy=0):
        value = await self.read(port, REG_STATUS)
        expected = tl_up | 1 << 1 | busy << 2
        if value & 0xF != expected:
            raise CheckError("port %s: STATUS 0x%x, expected 0x%x" % (port.name, value, expected))

    def final_checks(self):
        self.check_errors()
        self.model.final_check()
        for text in self.model.errors:
            self.fail(text)
        self.check_errors()
        for port in self.ports:
            state = self.model.port(port.name)
            self.log.info("port %s: %d sent, statuses %s, flits VC0 %d (%d with data) VC1 %d (%d with data), "
                          "memory took %d, %d side atomics", port.name, state.sent_total,
                          {key: value for key, value in state.statuses.items() if value}, port.flits[0],
                          port.data_flits[0], port.flits[1], port.data_flits[1], port.memory.taken_total,
                          port.memory.side_atomics)
        self.log.info("ordering pairs checked at memory: %d, requests lost in flushes: %d, TIMEOUTs loaded in a "
                      "flush cycle: %d", self.model.orders_checked, self.model.lost_requests, self.model.edge_timeouts)
        for side in self.link.sides:
            self.log.info("replay layer at %s: %d payloads delivered, %d lost", side.name, sum(side.delivered), side.lost)
            # the model of the replay layer counts its switches and injections, a real layer does not
            if hasattr(side, "switches"):
                self.log.info("replay layer at %s: %d receive switches, %d injected", side.name, side.switches,
                              sum(side.injected))
        for name in sorted(self.covered):
            self.log.info("cover %s: %d", name, self.covered[name])

    def stop(self):
        if self._loop_task is not None:
            self._loop_task.cancel()
            self._loop_task = None

