"""Stack testbench of Olivares-MTL: two complete ports through the PHY-and-channel model, with agents and memories."""

from collections import deque

from mtl_bench import Bench, Port, read
from mtl_flit import CheckError
from mtl_model import Model
from mtl_agents import Agent, Layout
from stack_bench import StackBench, StackPort

NUM_VC = 2

# outputs of the RPL that the pair bench drives into the MTL
RPL_OUTPUTS = ("s_tx_ready", "tx_credit", "tx_credit_two", "m_rx_valid", "m_rx_vc", "m_rx_data", "tl_up",
               "tl_flushed")
APB_SIGNALS = ("psel", "penable", "pwrite", "paddr", "pwdata", "prdata", "pready", "pslverr")


class Tap:
    """A net between the MTL and the RPL: read where the pair bench would drive it, never written."""

    __slots__ = ("handle",)

    def __init__(self, handle):
        self.handle = handle

    @property
    def value(self):
        return read(self.handle)

    def set(self, value):
        pass


class Parked:
    """Stands in for an RPL output while the pair bench's port is built, so that nothing writes the net."""

    value = 0


class PairNames:
    """One port of the stack top under the names of the Olivares-MTL pair testbench.

    The MTL's APB slave and irq carry an mtl_ prefix on the stack top.
    """

    def __init__(self, dut, prefix):
        self._dut = dut
        self._prefix = prefix
        self._log = dut._log

    def __getattr__(self, name):
        if name == "clk":
            return self._dut.clk
        signal = name[len(self._prefix):]
        if signal in RPL_OUTPUTS:
            return Parked()
        if signal.startswith("s_apb_") or signal == "irq":
            return getattr(self._dut, self._prefix + "mtl_" + signal)
        return getattr(self._dut, name)

    def __dir__(self):
        return [self._prefix + "s_apb_" + signal for signal in APB_SIGNALS]


class RplSide:
    """The Olivares-RPL of one port as its MTL sees it, sampled every cycle."""

    def __init__(self, name):
        self.name = name
        self.peer = None
        self.up = 0
        self.pulse = 0
        self.tx_credit = 0
        self.tx_credit_two = 0
        self.rx_ready_before = 0
        self.rx_data = None
        self.on_way = [deque() for _ in range(NUM_VC)]
        self.sent = [0] * NUM_VC
        self.delivered = [0] * NUM_VC
        self.lost = 0


class RplLink:
    """Payloads between the two MTLs as the replay layers carry them.

    Each payload that a peer's MTL takes must be the oldest one sent on its
    VC and not yet taken, so nothing is lost, repeated or reordered. A flush
    loses everything still on the way in both directions, and a reset loses
    what was on the way to the reset port.
    """

    def __init__(self):
        self.a = RplSide("A")
        self.b = RplSide("B")
        self.a.peer = self.b
        self.b.peer = self.a
        self.sides = (self.a, self.b)
        self.epoch = 0
        self.errors = []
        self.on_lost = None

    def side(self, name):
        return self.a if name == "A" else self.b

    def taken(self, side, vc, payload, cycle):
        side.on_way[vc].append(payload)
        side.sent[vc] += 1

    def transferred(self, side, vc, cycle):
        payload = side.rx_data.value
        queue = side.peer.on_way[vc]
        side.delivered[vc] += 1
        if queue and queue[0] == payload:
            queue.popleft()
            return
        if payload in queue:
            skipped = queue.index(payload)
            self.errors.append("link %s->%s: VC %d payload delivered with %d older ones of the VC not delivered"
                               % (side.peer.name, side.name, vc, skipped))
            for _ in range(skipped + 1):
                queue.popleft()
        else:
            self.errors.append("link %s->%s: VC %d payload delivered that was never sent, or delivered again, or "
                               "sent before a flush" % (side.peer.name, side.name, vc))

    def lose(self, senders):
        self.epoch += 1
        for sender in senders:
            for vc in range(NUM_VC):
                for payload in sender.on_way[vc]:
                    sender.lost += 1
                    self.on_lost(sender.name, vc, payload)
                sender.on_way[vc].clear()

    def owed(self):
        return any(any(side.on_way) for side in self.sides)


class MtlStackPort(StackPort):
    """One olv_mtl_port_tb: the MTL drives the RPL's transaction-layer inputs, which the bench only reads."""

    def payload_ports(self, handle):
        self.tx_valid = Tap(handle("s_tx_valid"))
        self.tx_vc = Tap(handle("s_tx_vc"))
        self.tx_data = Tap(handle("s_tx_data"))
        self.rx_ready = Tap(handle("m_rx_ready"))


class MtlView(Bench):
    """The two MTLs of the stack, judged as the pair bench judges them, with the real replay layers below.

    It shares the stack bench's cycle, errors, actions and hooks, and runs
    inside the stack bench's cycle loop.
    """

    def __init__(self, stack):
        self.stack = stack
        self.dut = stack.dut
        self.log = stack.log
        self.seed = stack.seed
        self.rng = stack.rng
        self.build = "mtl"
        self.num_tags, self.id_w, self.cpl_depth = self.parameters()
        self.watchdog_limit = stack.watchdog_limit
        self.errors = stack.errors
        self.hooks = stack.hooks
        self.actions = stack.actions
        self.covered = stack.covered
        self.trace = stack.trace
        self.link = RplLink()
        self.a = self._port(stack.a)
        self.b = self._port(stack.b)
        self.ports = (self.a, self.b)
        self.a.peer = self.b
        self.b.peer = self.a
        self.model = Model(self, self.num_tags, self.id_w, self.cpl_depth)
        self.link.on_lost = self.model.lost_payload
        for port in self.ports:
            port.layout = Layout(self.rng)
            port.agent = Agent(port.name, self.rng, self.id_w, port.layout, peek=port.peer.memory.read_value)
        for port in self.ports:
            port.memory.side_words = port.peer.layout.words
        self.settings = {"tick": 1024, "ticks": 7, "pack_wait": 4, "irq_enable": 0xF}

    def _port(self, stack_port):
        builder = type("Builder", (), {})()
        builder.dut = PairNames(self.dut, stack_port.prefix)
        builder.link = self.link
        builder.rng = self.rng
        port = Port(builder, stack_port.name)
        port.bench = self
        # the stack port drives the shared reset, and the RPL drives the nets below the MTL
        port.rst_n = stack_port.rst_n
        handle = {signal: getattr(self.dut, stack_port.prefix + signal) for signal in RPL_OUTPUTS}
        port.tx_ready = Tap(handle["s_tx_ready"])
        port.tx_credit = Tap(handle["tx_credit"])
        port.tx_credit_two = Tap(handle["tx_credit_two"])
        port.rx_valid = Tap(handle["m_rx_valid"])
        port.rx_vc = Tap(handle["m_rx_vc"])
        port.rx_data = Tap(handle["m_rx_data"])
        port.tl_up = Tap(handle["tl_up"])
        port.tl_flushed = Tap(handle["tl_flushed"])
        port.side.rx_data = port.rx_data
        stack_port.mtl = port
        return port

    @property
    def cycle(self):
        return self.stack.cycle

    @property
    def last_progress(self):
        return self.stack.last_progress

    @last_progress.setter
    def last_progress(self, value):
        self.stack.last_progress = value


class MtlStackBench(StackBench):
    port_class = MtlStackPort

    def __init__(self, dut, variant=0):
        super().__init__(dut, variant)
        self.mtl = MtlView(self)
        self.model = self.mtl.model

    # start-up

    async def bring_up(self, l0s=False, l1=False):
        for port in self.ports:
            await self.mtl.check_identity(port.mtl)
            await self.mtl.program(port.mtl)
        return await super().bring_up(l0s=l0s, l1=l1)

    def set_reset(self, port, level):
        super().set_reset(port, level)
        mtl = port.mtl

        def act():
            if level:
                mtl.in_reset = False
                return
            mtl.in_reset = True
            mtl.driven_request = None
            mtl.agent.reset()
            self.model.reset(port.name, self.cycle)
            self.mtl.link.lose([mtl.side.peer])
            self.record("reset of %s with the MTL" % port.name)

        self.at(self.cycle + 1, act)

    async def reset_port(self, port, reset_cycles, l0s=False, l1=False):
        await super().reset_port(port, reset_cycles, l0s=l0s, l1=l1)
        await self.mtl.program(port.mtl)

    # per-cycle work

    def _drive_payloads(self, port):
        self.model.port(port.name).config.update(self.cycle)
        Bench._drive(self.mtl, port.mtl)

    def _sample_payloads(self, port, cycle):
        mtl = port.mtl
        side = mtl.side
        side.up = port.tl_up
        side.pulse = int(port.h["tl_flushed"].value)
        port.tx_taken_now = bool(port.tx_valid.value and int(port.h["s_tx_ready"].value))
        if side.pulse:
            self.mtl.link.lose(self.mtl.link.sides)
            self.record("MTL flushed at %s" % port.name)
        # The RPL answers the MTL's outputs within the cycle, so the pair
        # bench's probes of them before the answer read the same values.
        mtl.tx_vc_probe = read(mtl.h["s_tx_vc"])
        mtl.rx_ready_probe = read(mtl.h["m_rx_ready"])
        self._sample_mtl(mtl, cycle)
        if port is self.ports[-1] and cycle % 256 == 0:
            self.model.sweep(cycle)

    def _sample_reset(self, port):
        super()._sample_reset(port)
        self._sample_mtl(port.mtl, self.cycle)

    def _sample_mtl(self, mtl, cycle):
        try:
            Bench._sample(self.mtl, mtl, cycle)
        except CheckError as error:
            self.fail(str(error))
        for text in self.model.errors + self.mtl.link.errors:
            self.fail(text)
        self.model.errors.clear()
        self.mtl.link.errors.clear()

    # traffic

    def start_traffic(self, rate_low=0.3, rate_high=1.0, randomize=True):
        rng = self.rng
        for port in self.mtl.ports:
            port.agent.set_rate(rng.uniform(rate_low, rate_high))
            if randomize:
                port.agent.response_ready = rng.choice((1.0, 0.8, 0.4))
                port.agent.stall_rate = rng.choice((0.0, 0.01))
                port.memory.latency = rng.choice(((1, 4), (1, 16), (8, 40)))
                port.memory.ready_probability = rng.choice((1.0, 0.8, 0.4))
                port.memory.error_rate = rng.choice((0.0, 0.03))

    def stop_traffic(self):
        for port in self.mtl.ports:
            port.agent.set_rate(0.0)

    async def drain(self, limit=8000):
        await self.mtl.drain(limit)

    def send_one(self, port, kind="read"):
        """One request from port's agents, for example to wake the link."""
        agent = port.mtl.agent
        agent.send(agent.make(kind, take_id=False))

    def final_checks(self):
        self.check_errors()
        self.mtl.final_checks()
        for side in self.mtl.link.sides:
            self.log.info("link %s->%s: payloads sent per VC %s, taken by the peer's MTL %s, lost in flushes %d",
                          side.name, side.peer.name, side.sent, side.peer.delivered, side.lost)
