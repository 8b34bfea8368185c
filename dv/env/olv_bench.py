"""Pair testbench: two ports, the PHY-and-channel model, link layers and registers."""

import logging
import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster

from olv_blocks import Block
from olv_bench_base import BenchBase, Driven
from olv_const import (
    BT_CFG,
    BT_FTS,
    BT_IDLE,
    BT_TRAIN,
    CTRL_ENABLE,
    CTRL_TARGET_SHIFT,
    LANES_OF_WIDTH,
    LINK_NAME,
    PS_P0,
    PS_P1,
    REG_CNT_DROP,
    REG_CTRL,
    REG_L0S_EXIT,
    REG_L0S_IDLE,
    REG_L1_HS_TIMEOUT,
    REG_L1_IDLE,
    REG_MARKER_DEADLINE,
    REG_STATUS,
    REG_TRAIN_CFG,
    REG_TRAIN_TIMEOUT,
    REG_UPSHIFT_TIMEOUT,
    REG_WIDTH_TIMEOUT,
    WIDTH_X8,
    unpack_status,
)
from olv_flit import FlitCodec
from olv_link import CheckError, FlitScoreboard, FlitSink, FlitSource, QuiesceAgent
from olv_phy import ALL_LANES, Channel, LanePower, PhyConfig

CLOCK_PERIOD_NS = 4
ALL_P1 = 0xAAAA


class BenchTimeouts:
    """Register timeouts scaled to the testbench PHY latencies."""

    def __init__(self):
        self.lock_timeout = 400
        self.cfg_timeout = 400
        self.cfg_count = 4
        self.resp_timeout = 96
        self.retry_count = 3
        self.upshift_timeout = 400
        self.marker_deadline = 0
        self.l1_hs_timeout = 160
        self.l0s_idle = 64
        self.l1_idle = 2000
        self.fts_count = 16
        self.exit_timeout = 96

    def writes(self):
        if not self.marker_deadline:
            self.marker_deadline = self.marker_deadline_minimum()
        return [
            (REG_TRAIN_TIMEOUT, self.lock_timeout | (self.cfg_timeout << 16)),
            (REG_TRAIN_CFG, self.cfg_count),
            (REG_WIDTH_TIMEOUT, self.resp_timeout | (self.retry_count << 12)),
            (REG_UPSHIFT_TIMEOUT, self.upshift_timeout),
            (REG_MARKER_DEADLINE, self.marker_deadline),
            (REG_L1_HS_TIMEOUT, self.l1_hs_timeout),
            (REG_L0S_IDLE, self.l0s_idle),
            (REG_L1_IDLE, self.l1_idle),
            (REG_L0S_EXIT, self.fts_count | (self.exit_timeout << 16)),
        ]

    def marker_deadline_minimum(self):
        """The smallest MARKER_DEADLINE that the specification's relation allows."""
        per_request = self.resp_timeout + self.upshift_timeout + 16
        return (self.retry_count + 1) * per_request + self.resp_timeout


# every output of a port, in the order of the output dump
OUTPUT_NAMES = (
    "s_tx_ready",
    "m_rx_valid",
    "m_rx_data",
    "ll_quiesce_req",
    "ll_link_up",
    "ll_rx_drop",
    "irq",
    "phy_tx_data",
    "phy_tx_ctrl",
    "phy_tx_eidle",
    "phy_tx_pstate_req",
    "phy_rx_pstate_req",
    "s_apb_prdata",
    "s_apb_pready",
    "s_apb_pslverr",
)


class OutputDump:
    """One line per cycle with every output of both ports, sampled where the bench samples them.

    Two runs of one test and seed on different views of the design give
    the same file only if every output agrees in every cycle.
    """

    def __init__(self, dut, path):
        self.handles = [getattr(dut, prefix + name) for prefix in ("a_", "b_") for name in OUTPUT_NAMES]
        self.handle = open(path, "w", buffering=1)
        self.handle.write("cycle " + " ".join(prefix + name for prefix in ("a_", "b_") for name in OUTPUT_NAMES) + "\n")

    def write(self, cycle):
        fields = [str(cycle)]
        for handle in self.handles:
            value = handle.value
            if value.is_resolvable and len(value) > 1:
                fields.append("%x" % value.to_unsigned())
            else:
                fields.append(str(value))
        self.handle.write(" ".join(fields) + "\n")


class PortSignals:
    """Handles of one port's signals in the pair wrapper."""

    NAMES = (
        "rst_n",
        "s_tx_valid",
        "s_tx_ready",
        "s_tx_data",
        "m_rx_valid",
        "m_rx_ready",
        "m_rx_data",
        "ll_quiesce_req",
        "ll_quiesce_ack",
        "ll_retrain_req",
        "ll_link_up",
        "ll_rx_drop",
        "irq",
        "phy_tx_data",
        "phy_tx_ctrl",
        "phy_tx_eidle",
        "phy_tx_pstate_req",
        "phy_tx_pstate",
        "phy_rx_data",
        "phy_rx_ctrl",
        "phy_rx_lock",
        "phy_rx_eidle",
        "phy_rx_pstate_req",
        "phy_rx_pstate",
    )

    def __init__(self, dut, prefix):
        for name in self.NAMES:
            setattr(self, name, getattr(dut, prefix + name))


class Port:
    """One olv_lpm instance with its link layer and PHY lanes."""

    def __init__(self, bench, name, prefix):
        dut = bench.dut
        self.bench = bench
        self.name = name
        self.prefix = prefix
        self.signals = PortSignals(dut, prefix)
        self.signals_apb_pready = getattr(dut, prefix + "s_apb_pready")
        s = self.signals
        self.rst_n = Driven(s.rst_n, 0)
        self.tx_valid = Driven(s.s_tx_valid, 0)
        self.tx_data = Driven(s.s_tx_data, 0)
        self.rx_ready = Driven(s.m_rx_ready, 1)
        self.quiesce_ack = Driven(s.ll_quiesce_ack, 0)
        self.retrain_req = Driven(s.ll_retrain_req, 0)
        self.rx_data = Driven(s.phy_rx_data, 0)
        self.rx_ctrl = Driven(s.phy_rx_ctrl, 0)
        self.rx_lock = Driven(s.phy_rx_lock, 0)
        self.rx_eidle = Driven(s.phy_rx_eidle, ALL_LANES)
        self.tx_pstate = Driven(s.phy_tx_pstate, 0xFFFF)
        self.rx_pstate = Driven(s.phy_rx_pstate, 0xFFFF)

        self.tx_power = LanePower(bench.rng, bench.phy_config, is_tx=True)
        self.rx_power = LanePower(bench.rng, bench.phy_config, is_tx=False)

        self.apb = ApbMaster(ApbBus.from_prefix(dut, prefix + "s_apb"), dut.clk)
        self.apb.return_int = True
        self.apb.log.setLevel(logging.WARNING)

        # sampled outputs
        self.in_reset = True
        self.tx_ready = 0
        self.link_up = 0
        self.quiesce_req = 0
        self.irq = 0
        self.rx_drop = 0
        self.tx_eidle = ALL_LANES
        self.tx_ctrl = 0
        self.tx_word = 0
        self.tx_req = 0xFFFF
        self.rx_req = 0xFFFF
        self.cycles_out_of_reset = 0
        self.reset_edges = 0
        self.tx_blocks = deque(maxlen=20000)
        self.rx_blocks = deque(maxlen=20000)
        self.tx_counts = {}
        self.rx_counts = {}
        self.last_data_cycle = -1
        self.last_data_lanes = 0
        self.lane0_history = None
        self.rx_watchers = []
        self.link_up_rise = None
        self.link_up_fall = None
        self.next_rx_data = 0
        self.next_rx_ctrl = 0
        self.next_rx_lock = 0
        self.next_rx_eidle = ALL_LANES
        self.ctrl = WIDTH_X8 << CTRL_TARGET_SHIFT
        self.retrain_level = 0
        self.drop_pulses = 0
        self.quiesce_acked_since_request = False
        self.traced_req = None

    def attach(self, source, sink, agent):
        self.source = source
        self.sink = sink
        self.agent = agent


class Bench(BenchBase):
    def __init__(self, dut, seed=None, lane_w=None, timeouts=None, variant=0):
        self.dut = dut
        self.log = logging.getLogger("olv.bench")
        self.log.setLevel(logging.INFO)
        if seed is None:
            seed = int(os.environ.get("OLV_SEED", cocotb.RANDOM_SEED))
        self.seed = seed
        self.variant = variant
        self.rng = random.Random(seed * 1000003 + variant)
        if lane_w is None:
            lane_w = int(os.environ.get("OLV_LANE_W", "0")) or int(dut.LANE_W.value)
        self.lane_w = lane_w
        self.lane_word_mask = (1 << lane_w) - 1
        self.phy_config = PhyConfig(self.rng, self.lane_w)
        # debug override of the lane skew window, for bring-up only
        if "OLV_PHY_SKEW" in os.environ:
            self.phy_config.skew = int(os.environ["OLV_PHY_SKEW"])
        if os.environ.get("OLV_KEEP_RELOCK_LATENCY"):
            self.phy_config.redraw_on_relock = False
        self.timeouts = timeouts or BenchTimeouts()
        self.cycle = 0
        self.last_progress = 0
        self.watchdog_limit = 20000
        self.cycle_limit = 2000000
        self.errors = []
        self.hooks = []
        self.actions = {}
        self.covered = {}
        # debug trace of control blocks, lock, link changes and flits
        self.trace = bool(os.environ.get("OLV_TRACE"))
        self.output_dump = None
        if os.environ.get("OLV_OUTPUT_DUMP"):
            self.output_dump = OutputDump(dut, os.environ["OLV_OUTPUT_DUMP"])

        self.a = Port(self, "A", "a_")
        self.b = Port(self, "B", "b_")
        self.ports = (self.a, self.b)
        self.a.peer = self.b
        self.b.peer = self.a

        self.channel_ab = Channel("A->B", self.rng, self.phy_config, self.lane_w)
        self.channel_ba = Channel("B->A", self.rng, self.phy_config, self.lane_w)
        self.a.tx_channel = self.channel_ab
        self.b.tx_channel = self.channel_ba
        self.a.rx_channel = self.channel_ba
        self.b.rx_channel = self.channel_ab

        for port, stream in ((self.a, "A->B"), (self.b, "B->A")):
            codec = FlitCodec(self.lane_w, stream)
            scoreboard = FlitScoreboard(stream, codec)
            source = FlitSource(port.name, codec, scoreboard, self.rng)
            agent = QuiesceAgent(port.name, source, scoreboard)
            port.codec = codec
            port.scoreboard = scoreboard
            port.attach(source, None, agent)
        if self.trace:
            for port in self.ports:
                port.scoreboard.trace = lambda text: self.log.info("trace cycle %d %s", self.cycle, text)
        self.a.sink = FlitSink("A", self.b.scoreboard)
        self.b.sink = FlitSink("B", self.a.scoreboard)

        self._loop_task = None
        self.trace_names = {}
        for port in self.ports:
            self.trace_names[id(port.tx_blocks)] = "%s tx" % port.name
            self.trace_names[id(port.rx_blocks)] = "%s rx" % port.name

    # start-up

    async def start(self, reset_cycles=8):
        # The clock starts low, so the first rising edge follows a full low
        # phase in which the resets and any clock-gate latch have settled.
        self.dut.clk.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_PERIOD_NS, unit="ns").start(start_high=False))
        self._loop_task = cocotb.start_soon(self._cycle_loop())
        await self.cycles(reset_cycles)
        for port in self.ports:
            self.release_reset(port)
        await self.cycles(2)

    def stop(self):
        if self._loop_task is not None:
            self._loop_task.cancel()
            self._loop_task = None

    def kill_lanes(self, tx_port, lanes):
        """Lanes from tx_port to its peer lose lock and never lock again."""
        tx_port.tx_channel.fail_lanes(lanes)

    def stick_power(self, port, lanes, transmit=True):
        """The PHY stops acknowledging power requests on these lanes."""
        power = port.tx_power if transmit else port.rx_power
        for lane in lanes:
            power.stuck |= 1 << lane
            power.target[lane] = None
            power.pending &= ~(1 << lane)

    def release_power(self, port, lanes, transmit=True):
        """Lanes stuck by stick_power follow their current request again, after the PHY's usual latency."""
        power = port.tx_power if transmit else port.rx_power
        for lane in lanes:
            power.stuck &= ~(1 << lane)
            if power.request[lane] != power.state[lane]:
                power.target[lane] = power.request[lane]
                power.countdown[lane] = power.latency(power.state[lane], power.request[lane])
                power.pending |= 1 << lane

    def retrain_pulse(self, port, length=3):
        """A rising edge of ll_retrain_req, held for length cycles."""
        port.retrain_level = 1

        def release():
            port.retrain_level = 0

        # the level reaches the pin at the next falling edge, cycle + 1
        self.at(self.cycle + 1 + length, release)

    def exact_drop_reports(self, *ports):
        """Every lost flit with a chunk received must be reported on the direction out of each port.

        The interface specification makes the count exact while one lane of
        the width stays locked and receives every flit that any lane does,
        which holds in the tests that call this.
        """
        for port in ports or self.ports:
            port.scoreboard.exact = True

    def hold_rx(self, port, cycles):
        """Hold m_rx_ready low; drops are allowed on the direction into port."""
        port.sink.hold(cycles)
        slots = 4
        port.peer.scoreboard.allow_drops_until(self.cycle + cycles + 4 * slots + 16)

    def write_at(self, port, cycle, address, value):
        """An APB write whose setup phase is driven in exactly this cycle.

        The ApbMaster of the port must be idle meanwhile, since both drive
        the same pins. The write takes effect at the end of cycle + 1.
        """
        handles = {name: getattr(self.dut, port.prefix + "s_apb_" + name) for name in
                   ("psel", "penable", "pwrite", "paddr", "pwdata")}

        def setup():
            handles["psel"].value = 1
            handles["penable"].value = 0
            handles["pwrite"].value = 1
            handles["paddr"].value = address
            handles["pwdata"].value = value

        def access():
            handles["penable"].value = 1

        def finish():
            handles["psel"].value = 0
            handles["penable"].value = 0
            handles["pwrite"].value = 0
            self.progress()

        self.at(cycle, setup)
        self.at(cycle + 1, access)
        self.at(cycle + 2, finish)

    def release_reset(self, port):
        port.rst_n.set(1)

    def assert_reset(self, port):
        port.rst_n.set(0)

    # per-cycle work

    async def _cycle_loop(self):
        falling = FallingEdge(self.dut.clk)
        read_only = ReadOnly()
        while True:
            await falling
            self.cycle += 1
            action_list = self.actions.pop(self.cycle, None)
            if action_list:
                for action in action_list:
                    action()
            for port in self.ports:
                self._drive_port(port)
            await read_only
            if self.output_dump is not None:
                self.output_dump.write(self.cycle)
            # Every step runs even after a failed check in an earlier one, so
            # a reported failure never stalls the channels and so shifts the
            # lanes against each other.
            steps = [lambda port=port: self._sample_port(port) for port in self.ports]
            steps.append(lambda: self._step_channel(self.a, self.b, self.channel_ab))
            steps.append(lambda: self._step_channel(self.b, self.a, self.channel_ba))
            steps.extend(lambda hook=hook: hook(self.cycle) for hook in list(self.hooks))
            for step in steps:
                try:
                    step()
                except CheckError as error:
                    self.fail(str(error))
            if self.cycle - self.last_progress > self.watchdog_limit:
                self.fail("watchdog: no progress for %d cycles" % self.watchdog_limit)
                self.last_progress = self.cycle
            if self.cycle > self.cycle_limit:
                self.fail("cycle limit reached")
                self.cycle_limit += 1000000

    def _drive_port(self, port):
        quiesced = port.quiesce_req or port.agent.ack
        valid, data = port.source.drive(self.cycle, quiesced)
        port.tx_valid.set(int(valid))
        if valid:
            port.tx_data.set(data)
        port.rx_ready.set(int(port.sink.drive()))
        ack = port.agent.drive(port.quiesce_req)
        port.quiesce_ack.set(int(ack))
        if not port.quiesce_req:
            port.quiesce_acked_since_request = False
        elif ack:
            port.quiesce_acked_since_request = True
        port.retrain_req.set(port.retrain_level)
        port.rx_data.set(port.next_rx_data)
        port.rx_ctrl.set(port.next_rx_ctrl)
        port.rx_lock.set(port.next_rx_lock)
        port.rx_eidle.set(port.next_rx_eidle)
        port.tx_pstate.set(port.tx_power.value())
        port.rx_pstate.set(port.rx_power.value())

    def _sample_port(self, port):
        s = port.signals
        in_reset = not port.rst_n.value
        if in_reset:
            port.cycles_out_of_reset = 0
            port.reset_edges += 1
            port.drop_pulses = 0
        else:
            port.cycles_out_of_reset += 1
            if port.cycles_out_of_reset > 1:
                port.reset_edges = 0
        port.in_reset = in_reset
        # a synchronous reset needs one edge before the outputs are defined
        quiet_required = port.cycles_out_of_reset <= 1 and port.reset_edges >= 2
        ready = int(s.s_tx_ready.value)
        link_up = int(s.ll_link_up.value)
        quiesce_req = int(s.ll_quiesce_req.value)
        drop = int(s.ll_rx_drop.value)
        rx_valid = int(s.m_rx_valid.value)
        port.irq = int(s.irq.value)
        if in_reset and quiet_required and int(port.signals_apb_pready.value):
            self.fail("port %s: s_apb_pready high in reset" % port.name)

        # outputs held quiet in reset and the cycle after it
        if quiet_required:
            if ready or rx_valid or link_up or quiesce_req or drop or port.irq:
                self.fail("port %s: link-layer output active in or just after reset" % port.name)

        port.valid_now = port.source.valid
        if port.peer.scoreboard.owed:
            port.peer.scoreboard.tick(self.cycle)
        if drop and not in_reset:
            port.drop_pulses += 1
        if port.source.sample(ready, self.cycle):
            self.progress()
        if rx_valid or drop:
            port.sink.sample(rx_valid, lambda: s.m_rx_data.value.to_unsigned(), drop, self.cycle)
            self.progress()
        elif port.sink.held_data is not None:
            port.sink.sample(0, None, 0, self.cycle)
        if link_up != port.link_up:
            if link_up:
                port.link_up_rise = self.cycle
            else:
                port.link_up_fall = self.cycle
            port.scoreboard.on_tx_link(link_up, self.cycle)
            port.peer.scoreboard.on_rx_link(link_up, self.cycle)
        if link_up != port.link_up or quiesce_req != port.quiesce_req:
            self.progress()
            if self.trace:
                self.log.info("trace %s link_up %d quiesce_req %d", port.name, link_up, quiesce_req)
        port.tx_ready = ready
        port.link_up = link_up
        port.quiesce_req = quiesce_req
        port.rx_drop = drop

        eidle = int(s.phy_tx_eidle.value)
        ctrl = int(s.phy_tx_ctrl.value)
        if eidle != port.tx_eidle or ctrl != port.tx_ctrl:
            self.progress()
        port.tx_eidle = eidle
        port.tx_ctrl = ctrl
        if eidle != ALL_LANES:
            port.tx_word = s.phy_tx_data.value.to_unsigned()
            driving = ALL_LANES & ~eidle
            if port.lane0_history is not None:
                if not driving & 1:
                    kind = None
                elif ctrl & 1:
                    kind = port.tx_word & 0xFF
                else:
                    kind = "data"
                port.lane0_history.append((self.cycle, kind, port.valid_now))
            if driving & 1:
                if ctrl & 1:
                    self._log_block(port.tx_word, ctrl & driving, port.tx_blocks, port.tx_counts)
                else:
                    port.last_data_cycle = self.cycle
                    port.last_data_lanes = driving & ~ctrl
        tx_req = int(s.phy_tx_pstate_req.value)
        rx_req = int(s.phy_rx_pstate_req.value)
        if tx_req != port.tx_req or rx_req != port.rx_req:
            self.progress()
        port.tx_req = tx_req
        port.rx_req = rx_req
        if quiesce_req and tx_req == ALL_P1 and not port.quiesce_acked_since_request:
            self.fail("port %s: lanes requested in P1 for L1 without a quiesce acknowledgement" % port.name)
        if quiet_required:
            if eidle != ALL_LANES:
                self.fail("port %s: transmitter out of electrical idle in or just after reset" % port.name)
            if tx_req != 0xFFFF or rx_req != 0xFFFF:
                self.fail("port %s: power request not off in or just after reset" % port.name)

    def _log_block(self, word, active, log, counts):
        lane = (active & -active).bit_length() - 1
        block_word = word >> (lane * self.lane_w)
        block_type = block_word & 0xFF
        counts[block_type] = counts.get(block_type, 0) + 1
        if block_type not in (BT_IDLE, BT_TRAIN, BT_CFG, BT_FTS):
            log.append((self.cycle, Block(block_word), active))
            if self.trace:
                self.log.info("trace %s %s lanes 0x%02x", self.trace_names[id(log)], Block(block_word), active)
        elif self.trace and block_type == BT_FTS:
            self.log.info("trace %s FTS lanes 0x%02x", self.trace_names[id(log)], active)

    def _step_channel(self, tx_port, rx_port, channel):
        tx_power = tx_port.tx_power
        rx_power = rx_port.rx_power
        tx_power.update_request(tx_port.tx_req)
        rx_power.update_request(rx_port.rx_req)
        if tx_power.tick() or rx_power.tick():
            self.progress()
        if tx_power.errors or rx_power.errors:
            for text in tx_power.errors + rx_power.errors:
                self.fail("port %s: %s" % (tx_port.name, text))
            tx_power.errors.clear()
            rx_power.errors.clear()

        tx_p0 = tx_power.mask_in(PS_P0)
        driving = ALL_LANES & ~tx_port.tx_eidle
        if driving & ~tx_p0:
            self.fail(
                "port %s: lanes 0x%02x out of electrical idle while not reported in P0"
                % (tx_port.name, driving & ~tx_p0)
            )
        channel.push(tx_port.tx_word, tx_port.tx_ctrl, driving & tx_p0)

        data, ctrl, far_drive = channel.output()
        rx_p0 = rx_power.mask_in(PS_P0)
        detect = rx_p0 | rx_power.mask_in(PS_P1)
        lock = channel.update_lock(far_drive, rx_p0)
        if channel._groups is None:
            # A lane that locked in this cycle has a new latency, and its
            # first locked word must already come at it, or the lane would
            # repeat or skip a word while locked.
            data, ctrl, far_drive = channel.output()
        if self.trace and (lock != rx_port.next_rx_lock or tx_port.tx_req != tx_port.traced_req):
            self.log.info(
                "trace %s lock 0x%02x, %s tx pstate req 0x%04x reported 0x%04x, drive 0x%02x",
                channel.name, lock, tx_port.name, tx_port.tx_req, tx_power.value(), far_drive,
            )
            tx_port.traced_req = tx_port.tx_req
        if ctrl & lock & 1:
            self._log_block(data, ctrl & lock, rx_port.rx_blocks, rx_port.rx_counts)
        # a data word on a locked lane is a received chunk, whatever the receiver's state
        words = lock & ~ctrl
        if words:
            tx_port.scoreboard.on_chunks(
                [(data >> (lane * self.lane_w)) & self.lane_word_mask for lane in range(8) if words >> lane & 1]
            )
        if rx_port.rx_watchers and ctrl & lock:
            for watcher in list(rx_port.rx_watchers):
                watcher(self.cycle + 1, data, ctrl & lock)
        rx_port.next_rx_data = data
        rx_port.next_rx_ctrl = ctrl
        rx_port.next_rx_lock = lock
        rx_port.next_rx_eidle = ALL_LANES & ~(far_drive & detect)

    # registers

    async def read(self, port, address):
        value = await port.apb.read(address)
        self.progress()
        return value

    async def write(self, port, address, value):
        await port.apb.write(address, value)
        self.progress()

    async def status(self, port):
        return unpack_status(await self.read(port, REG_STATUS))

    async def program(self, port, l0s=False, l1=False, tie_break=0, target=WIDTH_X8):
        for address, value in self.timeouts.writes():
            await self.write(port, address, value)
        port.ctrl = (
            (int(l0s) << 1) | (int(l1) << 2) | (tie_break << 3) | (target << CTRL_TARGET_SHIFT)
        )
        await self.write(port, REG_CTRL, port.ctrl)

    async def enable(self, port):
        port.ctrl |= CTRL_ENABLE
        await self.write(port, REG_CTRL, port.ctrl)

    @staticmethod
    def put_target(port, width):
        port.ctrl = (port.ctrl & ~(3 << CTRL_TARGET_SHIFT)) | (width << CTRL_TARGET_SHIFT)

    async def set_target(self, port, width):
        self.put_target(port, width)
        await self.write(port, REG_CTRL, port.ctrl)

    def set_target_at(self, port, width, cycle):
        """TARGET_WIDTH by a write_at whose setup phase is in exactly this cycle."""
        self.put_target(port, width)
        self.write_at(port, cycle, REG_CTRL, port.ctrl)

    async def set_ctrl(self, port, value):
        port.ctrl = value
        await self.write(port, REG_CTRL, value)

    # waiting

    async def wait_link_up(self, limit):
        return await self.wait_until(lambda: self.a.link_up and self.b.link_up, limit, "link up at both ports")

    async def wait_status(self, port, predicate, limit, what, poll=8):
        start = self.cycle
        while True:
            status = await self.status(port)
            if predicate(status):
                return status
            if self.cycle - start > limit:
                raise CheckError(
                    "port %s: %s not reached within %d cycles, STATUS %s"
                    % (port.name, what, limit, describe_status(status))
                )
            await self.cycles(poll)

    async def drain(self, limit=4000):
        for port in self.ports:
            port.source.set_rate(0.0)

        def drained():
            return all(not port.source.valid and port.scoreboard.outstanding(self.cycle) == 0 for port in self.ports)

        try:
            await self.wait_until(drained, limit, "drain of both directions")
        except CheckError as error:
            details = []
            for port in self.ports:
                board = port.scoreboard
                head = board.sent[0][0] if board.sent else None
                details.append(
                    "%s, %d outstanding from flit %s, %d unmatched drop reports, presented %s"
                    % (board.summary(), board.outstanding(self.cycle), head, board.credit, port.source.valid)
                )
            raise CheckError("%s: %s" % (error, "; ".join(details)))

    def final_checks(self):
        self.check_errors()
        for name in sorted(self.covered):
            self.log.info("cover %s: %d", name, self.covered[name])
        for port in self.ports:
            port.scoreboard.final_check(self.cycle)
            self.log.info(port.scoreboard.summary())

    async def check_drop_counters(self):
        """CNT_DROP of each port equals the ll_rx_drop pulses it gave since its reset."""
        for port in self.ports:
            value = await self.read(port, REG_CNT_DROP)
            expected = min(port.drop_pulses, 0xFFFF)
            self.log.info("port %s: CNT_DROP %d, drop reports %d", port.name, value, port.drop_pulses)
            if value != expected:
                raise CheckError(
                    "port %s: CNT_DROP reads %d, but %d flits were reported on ll_rx_drop"
                    % (port.name, value, port.drop_pulses)
                )


def describe_status(status):
    return "link %s tx %s rx %s result %d" % (
        LINK_NAME.get(status["link"], status["link"]),
        LANES_OF_WIDTH.get(status["tx_width"]),
        LANES_OF_WIDTH.get(status["rx_width"]),
        status["width_result"],
    )
