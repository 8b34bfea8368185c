"""Pair testbench of Olivares-RPL: two ports, the flit channel, transaction layers and registers."""

import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster

from olv_bench_base import BenchBase, Driven
from rpl_channel import Channel, Link
from rpl_flit import CRC_LO, T_ACK, T_DATA, T_INIT, Flit
from rpl_model import (
    DISABLED,
    INIT,
    REG_ACK_DELAY,
    REG_CAP,
    REG_CREDIT0,
    REG_CTRL,
    REG_INIT_INTERVAL,
    REG_ID,
    REG_IRQ_ENABLE,
    REG_NAK_TIMEOUT,
    REG_REFRESH_TIMEOUT,
    REG_REPLAY_TIMEOUT,
    REG_RETRY_LIMIT,
    PortModel,
)
from rpl_traffic import CheckError, Receiver, Scoreboard, Sender, payload_fields

CLOCK_PERIOD_NS = 4

# NUM_VC, REPLAY_DEPTH, RX_DEPTH of each test build
BUILDS = {
    "rpl": (2, 128, 128),
    "rpl_vc1": (1, 128, 128),
    "rpl_vc4": (4, 128, 128),
    "rpl_small": (2, 32, 32),
    "rpl_vc3": (3, 128, 128),
    "rpl_rx256": (2, 128, 256),
}

TAGS = {"A": 0xA5, "B": 0x5B}


class Settings:
    """Register values written before ENABLE; None keeps the reset value."""

    def __init__(self, num_vc, rx_depth):
        self.credits = [rx_depth // num_vc if vc < num_vc else 0 for vc in range(4)]
        self.ack_delay = None
        self.replay_timeout = None
        self.nak_timeout = None
        self.refresh_timeout = None
        self.init_interval = None
        self.retry_limit = None
        self.irq_enable = 0x7F

    def writes(self, num_vc):
        values = [(REG_CREDIT0 + 4 * vc, self.credits[vc]) for vc in range(num_vc)]
        for address, value in ((REG_ACK_DELAY, self.ack_delay), (REG_REPLAY_TIMEOUT, self.replay_timeout),
                               (REG_NAK_TIMEOUT, self.nak_timeout), (REG_REFRESH_TIMEOUT, self.refresh_timeout),
                               (REG_INIT_INTERVAL, self.init_interval), (REG_RETRY_LIMIT, self.retry_limit)):
            if value is not None:
                values.append((address, value))
        values.append((REG_IRQ_ENABLE, self.irq_enable))
        return values

    def value(self, name, default):
        value = getattr(self, name)
        return default if value is None else value


class Port:
    """One olv_rpl instance with its transaction layer, registers and model."""

    def __init__(self, bench, name):
        dut = bench.dut
        prefix = name.lower() + "_"
        self.bench = bench
        self.name = name
        self.prefix = prefix

        def handle(signal):
            return getattr(dut, prefix + signal)

        self.h = {signal: handle(signal) for signal in (
            "s_tx_ready", "tx_credit", "m_rx_valid", "m_rx_vc", "m_rx_data", "tl_up", "tl_flushed",
            "m_flit_valid", "m_flit_data", "s_flit_ready", "ll_quiesce_ack", "ll_retrain_req", "irq",
            "s_apb_psel", "s_apb_penable", "s_apb_pwrite", "s_apb_paddr", "s_apb_pwdata", "s_apb_prdata",
            "s_apb_pready", "s_apb_pslverr")}
        self.rst_n = Driven(handle("rst_n"), 0)
        self.tx_valid = Driven(handle("s_tx_valid"), 0)
        self.tx_vc = Driven(handle("s_tx_vc"), 0)
        self.tx_data = Driven(handle("s_tx_data"), 0)
        self.rx_ready = Driven(handle("m_rx_ready"), 0)
        self.flit_ready = Driven(handle("m_flit_ready"), 0)
        self.flit_valid = Driven(handle("s_flit_valid"), 0)
        self.flit_data = Driven(handle("s_flit_data"), 0)
        self.link_up = Driven(handle("ll_link_up"), 0)
        self.quiesce_req = Driven(handle("ll_quiesce_req"), 0)
        self.rx_drop = Driven(handle("ll_rx_drop"), 0)

        self.apb = ApbMaster(ApbBus.from_prefix(dut, prefix + "s_apb"), dut.clk)
        self.apb.return_int = True
        self.apb.log.setLevel(logging.WARNING)

        self.model = PortModel(name, bench.num_vc, bench.replay_depth, bench.rx_depth)
        self.settings = Settings(bench.num_vc, bench.rx_depth)
        self.receiver = Receiver(name, bench.num_vc, bench.rng)
        self.in_reset = True
        self.disabled_cycles = 0
        self.state_before = 0
        self.seen_before = False
        self.seen_before2 = False
        self.tl_up = 0
        self.quiesce_ack = 0
        self.last_quiesce_req = 0
        self.flit_presented = None
        self.last_sent = None
        self.drop_pulses = 0
        self.corrupt_accepted = 0
        self.flushes = 0
        self.retrain_requests = 0
        self.data_first_sent = {}
        self.data_arrived = {}
        self.listeners = []

    @property
    def state(self):
        return self.model.state


class Bench(BenchBase):
    def __init__(self, dut, variant=0, latency=16):
        self.dut = dut
        self.log = logging.getLogger("rpl.bench")
        self.log.setLevel(logging.INFO)
        self.seed = int(os.environ.get("OLV_SEED", cocotb.RANDOM_SEED))
        self.rng = random.Random(self.seed * 1000003 + variant)
        self.build = os.environ.get("OLV_BUILD", "rpl")
        self.num_vc, self.replay_depth, self.rx_depth = self.parameters()
        self.cycle = 0
        self.last_progress = 0
        self.watchdog_limit = 6000
        self.cycle_limit = 400000
        self.errors = []
        self.hooks = []
        self.actions = {}
        self.covered = {}
        self.flush_causes = []
        self.resets = 0
        self.trace = bool(os.environ.get("OLV_TRACE"))
        self.track_latency = False

        self.a = Port(self, "A")
        self.b = Port(self, "B")
        self.ports = (self.a, self.b)
        self.a.peer = self.b
        self.b.peer = self.a
        self.channel_ab = Channel("A->B", self.rng, latency)
        self.channel_ba = Channel("B->A", self.rng, latency)
        self.a.tx_channel = self.b.rx_channel = self.channel_ab
        self.b.tx_channel = self.a.rx_channel = self.channel_ba
        self.channel_ab.receiver_running = lambda: self.b.tl_up
        self.channel_ba.receiver_running = lambda: self.a.tl_up
        self.link = Link(self, (self.channel_ab, self.channel_ba))
        for port in self.ports:
            # each port's scoreboard checks what it receives from its peer
            port.scoreboard = Scoreboard("%s->%s" % (port.peer.name, port.name), TAGS[port.peer.name],
                                         self.num_vc, self.flush_causes)
        for port in self.ports:
            port.sender = Sender(port.name, TAGS[port.name], self.num_vc, self.rng, port.peer.scoreboard)
        self._loop_task = None

    def parameters(self):
        try:
            return tuple(int(getattr(self.dut, name).value) for name in ("NUM_VC", "REPLAY_DEPTH", "RX_DEPTH"))
        except (AttributeError, TypeError, ValueError):
            return BUILDS[self.build]

    @property
    def latency(self):
        return self.channel_ab.latency

    def set_latency(self, latency):
        for channel in (self.channel_ab, self.channel_ba):
            channel.latency = latency

    # start-up

    async def start(self, reset_cycles=8, release=True):
        self.dut.clk.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_PERIOD_NS, unit="ns").start(start_high=False))
        self._loop_task = cocotb.start_soon(self._cycle_loop())
        await self.cycles(reset_cycles)
        if release:
            for port in self.ports:
                self.set_reset(port, 1)
            await self.cycles(3)

    async def bring_up(self, settings=None):
        """Programs and enables both ports, then waits for tl_up at both.

        The reads of ID and CAP are judged by the model like every read.
        """
        for port in self.ports:
            if settings is not None:
                port.settings = settings(port)
            await self.read(port, REG_ID)
            await self.read(port, REG_CAP)
            await self.program(port)
        for port in self.ports:
            await self.enable(port)
        await self.wait_running(self.init_bound() * 2)

    def init_bound(self):
        interval = max(self.a.settings.value("init_interval", 64), self.b.settings.value("init_interval", 64))
        return interval + 2 * self.latency + 8

    async def program(self, port):
        for address, value in port.settings.writes(self.num_vc):
            await self.write(port, address, value)

    async def enable(self, port):
        await self.write(port, REG_CTRL, 1)

    async def disable(self, port):
        await self.write(port, REG_CTRL, 0)

    async def wait_running(self, limit, ports=None):
        ports = ports or self.ports
        return await self.wait_until(lambda: all(port.tl_up for port in ports), limit,
                                     "tl_up at %s" % " and ".join(port.name for port in ports))

    def stop(self):
        if self._loop_task is not None:
            self._loop_task.cancel()
            self._loop_task = None
        # With the loop gone nothing moves the channels, so a flit left on
        # s_flit would be taken again in every later cycle. Everything that
        # carries flits is parked. A payload presented by the transaction
        # layer stays presented, as the handshake rules require.
        for port in self.ports:
            port.flit_valid.set(0)
            port.rx_drop.set(0)
            port.flit_ready.set(0)
            # a ready that is high stays high, as the consumer rule requires
            port.rx_ready.set(port.receiver.held_mask())

    # per-cycle work

    async def _cycle_loop(self):
        falling = FallingEdge(self.dut.clk)
        read_only = ReadOnly()
        while True:
            await falling
            self.cycle += 1
            for action in self.actions.pop(self.cycle, ()):
                action()
            for port in self.ports:
                self._drive(port)
            await read_only
            try:
                for port in self.ports:
                    self._sample(port)
                for hook in list(self.hooks):
                    hook(self.cycle)
            except CheckError as error:
                self.fail(str(error))
            if self.cycle - self.last_progress > self.watchdog_limit and self.owed():
                self.fail("watchdog: no transfer for %d cycles with payloads owed" % self.watchdog_limit)
                self.last_progress = self.cycle
            if self.cycle > self.cycle_limit:
                self.fail("cycle limit of %d reached" % self.cycle_limit)
                self.cycle_limit += 100000

    def owed(self):
        return any(port.sender.valid or port.scoreboard.outstanding() for port in self.ports)

    def _drive(self, port):
        if port.in_reset:
            port.tx_valid.set(0)
        else:
            sender = port.sender
            if not sender.valid and sender.rate:
                sender.drive(self.cycle, port.h["tx_credit"].value.to_unsigned() if sender.credit_aware else 0)
            port.tx_valid.set(int(sender.valid))
            if sender.valid:
                port.tx_vc.set(sender.vc)
                port.tx_data.set(sender.data)
        port.rx_ready.set(port.receiver.drive(self.cycle))
        port.flit_ready.set(port.tx_channel.tx_ready())
        flit, drop = port.rx_channel.present(self.cycle)
        port.flit_valid.set(int(flit is not None))
        if flit is not None:
            port.flit_data.set(flit.raw)
        port.rx_drop.set(drop)
        port.link_up.set(self.link.up)
        port.quiesce_req.set(self.link.quiesce_req)

    def _sample(self, port):
        h = port.h
        cycle = self.cycle
        in_reset = not port.rst_n.value
        if in_reset:
            port.in_reset = True
            port.model.step(cycle, True, None, None, 0, 0)
            port.sender.reset()
            port.tl_up = 0
            port.quiesce_ack = 0
            port.flit_presented = None
            port.rx_channel.accepted(0)
            port.drop_pulses = 0
            port.corrupt_accepted = 0
            port.rx_channel.counts = dict.fromkeys(port.rx_channel.counts, 0)
            port.flushes = 0
            port.retrain_requests = 0
            port.disabled_cycles = 0
            port.state_before = DISABLED
            port.seen_before = port.seen_before2 = False
            port.model.errors.clear()
            port.receiver.release(cycle)
            return
        port.in_reset = False

        # flit on m_flit, decoded once when it first appears
        valid = int(h["m_flit_valid"].value)
        fresh = bool(valid) and port.flit_presented is None
        if valid and port.flit_presented is None:
            port.flit_presented = self._check_sent_flit(port, h["m_flit_data"].value.to_unsigned(), cycle)
        elif not valid and port.flit_presented is not None:
            self.fail("port %s: m_flit_valid fell before its flit was taken" % port.name)
            port.flit_presented = None
        init_now = bool(valid) and port.flit_presented.kind == T_INIT
        port.model.observe(init_now, self.link.up, fresh_init=fresh and init_now, cycle=cycle)

        tl_up = int(h["tl_up"].value)
        flushed = int(h["tl_flushed"].value)
        port.model.check_outputs(cycle, tl_up, flushed, int(h["irq"].value))
        if flushed:
            self.flush_causes.append(cycle - 1)
            port.flushes += 1
            port.receiver.release(cycle)
            bench = self
            bench.cover("flush at %s" % port.name)
            self.progress()
        if tl_up != port.tl_up:
            self.log.info("cycle %d: port %s tl_up %d", cycle, port.name, tl_up)
            self.progress()
        port.tl_up = tl_up

        # A layer DISABLED in the cycle before acknowledges a request held
        # over both cycles unless a payload is presented now. One in INIT is
        # never idle.
        ack = int(h["ll_quiesce_ack"].value)
        request = self.link.quiesce_req
        if port.disabled_cycles:
            expected = int(request and port.last_quiesce_req and not port.tx_valid.value)
            if ack != expected:
                self.fail("port %s: ll_quiesce_ack %d in DISABLED, expected %d" % (port.name, ack, expected))
        if ack and port.state_before == INIT:
            self.fail("port %s: ll_quiesce_ack after a cycle in INIT" % port.name)
        port.disabled_cycles = port.disabled_cycles + 1 if port.model.state == DISABLED else 0
        port.quiesce_ack = ack
        port.last_quiesce_req = self.link.quiesce_req

        # payload in
        sender = port.sender
        if sender.valid and port.tx_valid.value and int(h["s_tx_ready"].value):
            sender.taken(cycle)
            self._check_credit(port, sender.vc)
            if self.trace:
                self.log.info("trace cycle %d %s takes VC %d payload %d", cycle, port.name, sender.vc,
                              payload_fields(sender.data)[2])
            if self.track_latency:
                port.data_first_sent[(sender.vc, sender.data)] = [cycle, None]
            self.progress()

        # flit out
        if valid and port.flit_ready.value:
            port.tx_channel.push(cycle, port.flit_presented)
            port.last_sent = (cycle, port.flit_presented.kind)
            port.flit_presented = None
            self.progress()

        # flit in
        flit = port.rx_channel.presented
        taken = None
        if flit is not None:
            ready = int(h["s_flit_ready"].value)
            port.rx_channel.accepted(ready)
            if ready:
                taken = flit
                if self.trace:
                    extra = " payload %d" % payload_fields(flit.payload)[2] if flit.kind == T_DATA else ""
                    self.log.info("trace cycle %d %s receives %s%s", cycle, port.name, flit, extra)
                if not flit.good and port.model.state != DISABLED:
                    port.corrupt_accepted += 1
                elif flit.kind == T_DATA and flit.good and self.track_latency:
                    port.data_arrived.setdefault((flit.vc, flit.payload), cycle)
        drop = port.rx_drop.value
        if drop:
            port.drop_pulses += 1

        # payload out
        if int(h["m_rx_valid"].value):
            vc = h["m_rx_vc"].value.to_unsigned()
            transfer = port.rx_ready.value >> vc & 1
            if self.trace and not transfer:
                self.log.info("trace cycle %d %s presents VC %d payload %d, readys 0x%x", cycle, port.name, vc,
                              payload_fields(h["m_rx_data"].value.to_unsigned())[2], port.rx_ready.value)
            if port.listeners or transfer:
                data = h["m_rx_data"].value.to_unsigned()
                for listener in port.listeners:
                    listener(cycle, vc, data, transfer)
                if transfer:
                    if self.trace:
                        self.log.info("trace cycle %d %s delivers VC %d payload %d", cycle, port.name, vc,
                                      payload_fields(data)[2])
                    try:
                        port.scoreboard.on_delivered(vc, data, cycle)
                    except CheckError as error:
                        self.fail(str(error))
                    port.receiver.delivered_per_vc[vc] += 1
                    port.receiver.transferred(vc, cycle)
                    self.progress()

        retrain = int(h["ll_retrain_req"].value)
        if retrain:
            port.retrain_requests += 1
            bench = self
            bench.cover("retraining requested at %s" % port.name)
            self.log.info("cycle %d: port %s ll_retrain_req", cycle, port.name)
            if self.link.retrain_response:
                cocotb.start_soon(self.link.fault_episode(self.rng.randint(20, 60), "retrain"))

        # registers
        write = None
        if int(h["s_apb_psel"].value) and int(h["s_apb_penable"].value) and int(h["s_apb_pready"].value):
            address = h["s_apb_paddr"].value.to_unsigned()
            if int(h["s_apb_pwrite"].value):
                write = (address, h["s_apb_pwdata"].value.to_unsigned())
            else:
                port.model.check_read(cycle, address, h["s_apb_prdata"].value.to_unsigned(),
                                      int(h["s_apb_pslverr"].value))
            self.progress()
        port.state_before = port.model.state
        port.seen_before2 = port.seen_before
        port.seen_before = port.model.seen
        port.model.step(cycle, False, write, taken, drop, retrain)
        for text in port.model.errors:
            self.fail(text)
        port.model.errors.clear()

    def _check_credit(self, port, vc):
        """No more payloads of a VC outstanding than the peer's region holds.

        Judged only before the first flush or reset, while the counts of
        both ends still start from the same initialisation.
        """
        regions = port.peer.model.regions
        if self.flush_causes or self.resets or regions is None:
            return
        outstanding = port.sender.taken_per_vc[vc] - port.peer.receiver.delivered_per_vc[vc]
        if outstanding > regions[vc]:
            self.fail("port %s: %d payloads of VC %d outstanding for a region of %d"
                      % (port.name, outstanding, vc, regions[vc]))

    def _check_sent_flit(self, port, raw, cycle):
        flit = Flit(raw)
        if not flit.good:
            self.fail("port %s: flit with a bad CRC sent (field 0x%08x): %s" % (port.name, raw >> CRC_LO, flit))
        elif flit.kind == T_INIT:
            # The INIT entered the output register in the cycle before. Its
            # SEEN may lag the received INIT by one more cycle.
            if port.state_before != INIT:
                self.fail("port %s: INIT sent that was loaded in state %d" % (port.name, port.state_before))
            elif flit.seen and not port.model.seen or not flit.seen and port.seen_before2:
                self.fail("port %s: INIT with SEEN %d, model has seen a peer INIT: %d"
                          % (port.name, flit.seen, port.model.seen))
            if any(flit.credits[vc] for vc in range(self.num_vc, 4)) or raw >> 39 & ((1 << 25) - 1) or flit.payload:
                self.fail("port %s: INIT with reserved bits or payload set: %s" % (port.name, flit))
            elif port.model.regions is not None and flit.credits[:self.num_vc] != port.model.regions:
                self.fail("port %s: INIT carries regions %s, enabled with %s"
                          % (port.name, flit.credits[:self.num_vc], port.model.regions))
        elif flit.kind == T_DATA:
            peer_regions = port.peer.model.regions
            if flit.vc >= self.num_vc:
                self.fail("port %s: DATA flit on VC %d" % (port.name, flit.vc))
            elif peer_regions is not None and flit.slot >= peer_regions[flit.vc]:
                self.fail("port %s: DATA flit in slot %d of a region of %d" % (port.name, flit.slot, peer_regions[flit.vc]))
            if self.track_latency:
                first = port.data_first_sent.get((flit.vc, flit.payload))
                if first is not None and first[1] is None:
                    first[1] = cycle
        elif flit.kind == T_ACK:
            if flit.payload or raw >> 54 & 0x3FF:
                self.fail("port %s: ACK flit with payload, VC or slot set" % port.name)
        else:
            self.fail("port %s: flit of type 0 sent" % port.name)
        if self.trace:
            extra = " payload %d" % payload_fields(flit.payload)[2] if flit.kind == T_DATA else ""
            self.log.info("trace cycle %d %s sends %s%s", cycle, port.name, flit, extra)
        return flit

    def set_reset(self, port, level):
        """Drives rst_n from the next falling edge, like every other input, so it never races a rising edge."""
        self.at(self.cycle + 1, lambda: port.rst_n.set(level))

    # registers

    # The APB master returns in the access cycle, before the monitor has
    # seen it, so both wait for the edge that ends the access.

    async def read(self, port, address):
        value = await port.apb.read(address)
        await RisingEdge(self.dut.clk)
        self.progress()
        return value

    async def write(self, port, address, value):
        await port.apb.write(address, value)
        await RisingEdge(self.dut.clk)
        self.progress()

    # episodes

    async def reset_port(self, port, reset_cycles, link_extra, access=None):
        """Reset of one port together with a link-down episode that loses every flit in flight.

        access is (address, write value or None) for the APB access in the
        first cycle after reset; the port is then programmed and enabled.
        """
        while self.link.busy:
            await self.cycles(1)
        self.link.busy = True
        self.link.episodes["reset"] += 1
        bench = self
        bench.cover("one-sided reset of %s" % port.name)
        self.log.info("cycle %d: reset of port %s for %d cycles", self.cycle, port.name, reset_cycles)
        self.resets += 1

        def assert_reset():
            port.rst_n.set(0)
            self.link.down()

        self.at(self.cycle + 1, assert_reset)
        await self.cycles(1 + reset_cycles)
        seen = None
        if access is not None:
            seen = await self.release_with_access(port, *access)
        else:
            self.set_reset(port, 1)
            await self.cycles(2)
        await self.program(port)
        await self.enable(port)
        await self.idle(link_extra)
        self.link.restore()
        self.link.busy = False
        return seen

    async def drain(self, limit=6000):
        for port in self.ports:
            port.sender.set_rate(0.0)
            port.receiver.set_all("always")

        def drained():
            return all(not port.sender.valid and port.scoreboard.outstanding() == 0 for port in self.ports)

        try:
            await self.wait_until(drained, limit, "drain of both directions")
        except CheckError as error:
            details = ["%s, %d outstanding" % (port.scoreboard.summary(), port.scoreboard.outstanding())
                       for port in self.ports]
            raise CheckError("%s: %s" % (error, "; ".join(details)))

    def final_checks(self):
        self.check_errors()
        for port in self.ports:
            port.scoreboard.final_check()
            self.log.info(port.scoreboard.summary())
        for name in sorted(self.covered):
            self.log.info("cover %s: %d", name, self.covered[name])
        self.stop()
