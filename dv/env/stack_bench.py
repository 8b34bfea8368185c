"""Stack testbench: two ports, each an Olivares-RPL over an Olivares-LPM, through the PHY-and-channel model."""

import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster

from olv_bench_base import BenchBase, Driven
from olv_bench import BenchTimeouts
from olv_const import (
    BT_CFG,
    BT_IDLE,
    BT_TRAIN,
    CTRL_ENABLE,
    CTRL_L0S_EN,
    CTRL_L1_EN,
    CTRL_TARGET_SHIFT,
    CTRL_TIE_BREAK,
    LINK_NAME,
    LANES_OF_WIDTH,
    PS_P0,
    PS_P0S,
    PS_P1,
    REG_CTRL,
    REG_STATUS,
    WIDTH_X8,
    unpack_status,
)
from olv_phy import ALL_LANES, LanePower, PhyConfig
from rpl_bench import Settings
from rpl_flit import T_DATA, Flit
from rpl_model import REG_CTRL as RPL_CTRL, PortModel
from rpl_traffic import CheckError, Receiver, Scoreboard, Sender
from stack_phy import StackChannel

CLOCK_PERIOD_NS = 4
ALL_P1 = 0xAAAA
TAGS = {"A": 0xA5, "B": 0x5B}


class StackPort:
    """One olv_port_tb: its transaction layer, both register files and its PHY lanes."""

    OUTPUTS = (
        "s_tx_ready", "tx_credit", "m_rx_valid", "m_rx_vc", "m_rx_data", "tl_up", "tl_flushed", "rpl_irq",
        "lpm_irq", "phy_tx_data", "phy_tx_ctrl", "phy_tx_eidle", "phy_tx_pstate_req", "phy_rx_pstate_req",
        "mon_tx_flit_valid", "mon_tx_flit_ready", "mon_tx_flit_type", "mon_rx_flit_valid", "mon_rx_flit_ready",
        "mon_rx_flit_data", "mon_ll_quiesce_req", "mon_ll_quiesce_ack", "mon_ll_retrain_req", "mon_ll_link_up",
        "mon_ll_rx_drop", "rpl_s_apb_psel", "rpl_s_apb_penable", "rpl_s_apb_pwrite", "rpl_s_apb_paddr",
        "rpl_s_apb_pwdata", "rpl_s_apb_prdata", "rpl_s_apb_pready", "rpl_s_apb_pslverr",
    )

    def __init__(self, bench, name):
        dut = bench.dut
        prefix = name.lower() + "_"
        self.bench = bench
        self.name = name
        self.prefix = prefix

        def handle(signal):
            return getattr(dut, prefix + signal)

        self.h = {signal: handle(signal) for signal in self.OUTPUTS}
        self.rst_n = Driven(handle("rst_n"), 0)
        self.payload_ports(handle)
        self.phy_rx_data = Driven(handle("phy_rx_data"), 0)
        self.phy_rx_ctrl = Driven(handle("phy_rx_ctrl"), 0)
        self.phy_rx_lock = Driven(handle("phy_rx_lock"), 0)
        self.phy_rx_eidle = Driven(handle("phy_rx_eidle"), ALL_LANES)
        self.phy_tx_pstate = Driven(handle("phy_tx_pstate"), 0xFFFF)
        self.phy_rx_pstate = Driven(handle("phy_rx_pstate"), 0xFFFF)

        self.rpl_apb = ApbMaster(ApbBus.from_prefix(dut, prefix + "rpl_s_apb"), dut.clk)
        self.lpm_apb = ApbMaster(ApbBus.from_prefix(dut, prefix + "lpm_s_apb"), dut.clk)
        for apb in (self.rpl_apb, self.lpm_apb):
            apb.return_int = True
            apb.log.setLevel(logging.WARNING)

        self.tx_power = LanePower(bench.rng, bench.phy_config, is_tx=True)
        self.rx_power = LanePower(bench.rng, bench.phy_config, is_tx=False)
        self.model = PortModel(name, bench.num_vc, bench.replay_depth, bench.rx_depth)
        self.settings = Settings(bench.num_vc, bench.rx_depth)
        self.receiver = Receiver(name, bench.num_vc, bench.rng)
        self.ctrl = WIDTH_X8 << CTRL_TARGET_SHIFT

        # sampled state
        self.in_reset = True
        self.tl_up = 0
        self.link_up = 0
        self.quiesce_req = 0
        self.quiesce_ack = 0
        self.acked_since_request = False
        self.quiesce_history = None
        self.flit_in_before = False
        self.tx_taken_now = False
        self.tx_flit_valid = 0
        self.tx_eidle = ALL_LANES
        self.tx_ctrl = 0
        self.tx_word = 0
        self.tx_req = 0xFFFF
        self.rx_req = 0xFFFF
        self.next_rx = (0, 0, 0, ALL_LANES)
        self.link_up_rise = None
        self.link_up_fall = None
        self.tl_up_rise = None
        self.fall_quiesced = []
        self.training_times = []
        self.flushes = 0
        self.retrain_requests = 0
        self.retrain_cycles = []
        self.drop_pulses = 0
        self.corrupt_seen = []
        self.data_taken_cycles = 0
        self.last_tx_data = None
        self.last_rx_data = None
        self.l1_entries = 0
        self.l0s_entries = 0
        self.listeners = []
        self.rx_block_watchers = []

    def payload_ports(self, handle):
        """The RPL's transaction-layer inputs, which the bench drives."""
        self.tx_valid = Driven(handle("s_tx_valid"), 0)
        self.tx_vc = Driven(handle("s_tx_vc"), 0)
        self.tx_data = Driven(handle("s_tx_data"), 0)
        self.rx_ready = Driven(handle("m_rx_ready"), 0)


class StackBench(BenchBase):
    port_class = StackPort

    def __init__(self, dut, variant=0):
        self.dut = dut
        self.log = logging.getLogger("stack.bench")
        self.log.setLevel(logging.INFO)
        self.seed = int(os.environ.get("OLV_SEED", cocotb.RANDOM_SEED))
        self.rng = random.Random(self.seed * 1000003 + variant)
        self.lane_w = int(dut.LANE_W.value)
        self.lane_word_mask = (1 << self.lane_w) - 1
        self.num_vc, self.replay_depth, self.rx_depth = (
            int(getattr(dut, name).value) for name in ("NUM_VC", "REPLAY_DEPTH", "RX_DEPTH"))
        self.has_x2 = bool(int(dut.HAS_X2.value))
        self.phy_config = PhyConfig(self.rng, self.lane_w)
        self.timeouts = BenchTimeouts()
        self.timeouts.l1_idle = 400
        self.cycle = 0
        self.last_progress = 0
        self.watchdog_limit = 20000
        self.errors = []
        self.hooks = []
        self.actions = {}
        self.covered = {}
        self.flush_causes = []
        self.resets = 0
        self.trace = bool(os.environ.get("OLV_TRACE"))

        self.a = self.port_class(self, "A")
        self.b = self.port_class(self, "B")
        self.ports = (self.a, self.b)
        self.a.peer = self.b
        self.b.peer = self.a
        self.channel_ab = StackChannel("A->B", self.rng, self.phy_config, self.lane_w)
        self.channel_ba = StackChannel("B->A", self.rng, self.phy_config, self.lane_w)
        for channel in (self.channel_ab, self.channel_ba):
            channel.cycle_of = lambda: self.cycle
        self.a.tx_channel = self.b.rx_channel = self.channel_ab
        self.b.tx_channel = self.a.rx_channel = self.channel_ba
        for port in self.ports:
            port.scoreboard = Scoreboard("%s->%s" % (port.peer.name, port.name), TAGS[port.peer.name],
                                         self.num_vc, self.flush_causes)
        for port in self.ports:
            port.sender = Sender(port.name, TAGS[port.name], self.num_vc, self.rng, port.peer.scoreboard)
        self._loop_task = None

    # start-up

    async def start(self, reset_cycles=8):
        self.dut.clk.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_PERIOD_NS, unit="ns").start(start_high=False))
        self._loop_task = cocotb.start_soon(self._cycle_loop())
        await self.cycles(reset_cycles)
        for port in self.ports:
            self.set_reset(port, 1)
        await self.cycles(3)

    def stop(self):
        if self._loop_task is not None:
            self._loop_task.cancel()
            self._loop_task = None

    def set_reset(self, port, level):
        self.at(self.cycle + 1, lambda: port.rst_n.set(level))

    async def program(self, port, l0s=False, l1=False, tie_break=None, target=WIDTH_X8):
        """Writes the timeouts of both blocks, then the LPM's CTRL without ENABLE."""
        for address, value in self.timeouts.writes():
            await self.lpm_write(port, address, value)
        for address, value in port.settings.writes(self.num_vc):
            await self.rpl_write(port, address, value)
        if tie_break is None:
            tie_break = int(port is self.b)
        port.ctrl = (int(l0s) * CTRL_L0S_EN | int(l1) * CTRL_L1_EN | tie_break * CTRL_TIE_BREAK
                     | target << CTRL_TARGET_SHIFT)
        await self.lpm_write(port, REG_CTRL, port.ctrl)

    async def enable(self, port):
        port.ctrl |= CTRL_ENABLE
        await self.lpm_write(port, REG_CTRL, port.ctrl)
        await self.rpl_write(port, RPL_CTRL, 1)

    async def bring_up(self, l0s=False, l1=False):
        for port in self.ports:
            await self.program(port, l0s=l0s, l1=l1)
        start = self.cycle
        for port in self.ports:
            await self.enable(port)
        await self.wait_running(self.up_bound() - (self.cycle - start), "bring-up")
        took = self.cycle - start
        # from ll_link_up at both ends to tl_up at both, for the INIT bound
        self.init_time = max(port.tl_up_rise for port in self.ports) - max(port.link_up_rise for port in self.ports)
        self.log.info("both ports in L0 and running %d cycles after the first ENABLE, tl_up at both %d cycles "
                      "after ll_link_up at both", took, self.init_time)
        return took

    # bounds

    def training_bound(self):
        """T_train of the Olivares-LPM interface specification, Bounds."""
        timeouts = self.timeouts
        tries = 3 if self.has_x2 else 2
        return tries * timeouts.lock_timeout + 3 * timeouts.lock_timeout + timeouts.cfg_timeout + 16

    def init_bound(self, latency=64):
        """INIT_INTERVAL + 2L + 8 of the Olivares-RPL interface specification."""
        interval = max(port.settings.value("init_interval", 64) for port in self.ports)
        return interval + 2 * latency + 8

    def up_bound(self):
        # the widths settle after training, one negotiation per direction
        timeouts = self.timeouts
        negotiation = (timeouts.retry_count + 1) * (timeouts.resp_timeout + timeouts.upshift_timeout + 16) + 8
        return self.training_bound() + negotiation + self.init_bound() + 64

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
                self._step_channel(self.a, self.b, self.channel_ab)
                self._step_channel(self.b, self.a, self.channel_ba)
                for hook in list(self.hooks):
                    hook(self.cycle)
            except CheckError as error:
                self.fail(str(error))
            if self.cycle - self.last_progress > self.watchdog_limit:
                self.fail("watchdog: no progress for %d cycles" % self.watchdog_limit)
                self.last_progress = self.cycle

    def _drive(self, port):
        self._drive_payloads(port)
        data, ctrl, lock, eidle = port.next_rx
        port.phy_rx_data.set(data)
        port.phy_rx_ctrl.set(ctrl)
        port.phy_rx_lock.set(lock)
        port.phy_rx_eidle.set(eidle)
        port.phy_tx_pstate.set(port.tx_power.value())
        port.phy_rx_pstate.set(port.rx_power.value())

    def _drive_payloads(self, port):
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

    def _sample(self, port):
        h = port.h
        cycle = self.cycle
        if not port.rst_n.value:
            self._sample_reset(port)
            return
        port.in_reset = False
        tl_up = int(h["tl_up"].value)
        flushed = int(h["tl_flushed"].value)
        port.model.check_outputs(cycle, tl_up, flushed, int(h["rpl_irq"].value))
        if flushed:
            self.flush_causes.append(cycle - 1)
            port.flushes += 1
            port.receiver.release(cycle)
            self.record("flush at %s" % port.name)
            self.log.info("cycle %d: port %s tl_flushed", cycle, port.name)
            self.progress()
        if tl_up != port.tl_up:
            if tl_up:
                port.tl_up_rise = cycle
            self.log.info("cycle %d: port %s tl_up %d", cycle, port.name, tl_up)
            self.progress()
        port.tl_up = tl_up
        self._sample_payloads(port, cycle)

        # the nets between the RPL and the LPM
        port.tx_flit_valid = int(h["mon_tx_flit_valid"].value)
        if port.tx_flit_valid and int(h["mon_tx_flit_ready"].value):
            kind = h["mon_tx_flit_type"].value.to_unsigned()
            if kind == T_DATA:
                port.data_taken_cycles += 1
                port.last_tx_data = cycle
            if self.trace:
                self.log.info("trace cycle %d %s LPM takes a flit of type %d", cycle, port.name, kind)
        taken = None
        if int(h["mon_rx_flit_valid"].value) and int(h["mon_rx_flit_ready"].value):
            taken = Flit(h["mon_rx_flit_data"].value.to_unsigned())
            if not taken.good:
                port.corrupt_seen.append(cycle)
                self.record("corrupt flit at %s" % port.name)
            elif taken.kind == T_DATA:
                port.last_rx_data = cycle
        drop = int(h["mon_ll_rx_drop"].value)
        if drop:
            port.drop_pulses += 1
        retrain = int(h["mon_ll_retrain_req"].value)
        if retrain:
            port.retrain_requests += 1
            port.retrain_cycles.append(cycle)
            self.record("retraining requested by the RPL at %s" % port.name)
            self.log.info("cycle %d: port %s RPL ll_retrain_req", cycle, port.name)
        link_up = int(h["mon_ll_link_up"].value)
        quiesce_req = int(h["mon_ll_quiesce_req"].value)
        ack = int(h["mon_ll_quiesce_ack"].value)
        if link_up != port.link_up:
            if link_up:
                port.link_up_rise = cycle
                self._check_training_time(port, cycle)
            else:
                port.link_up_fall = cycle
                port.fall_quiesced.append((cycle, quiesce_req))
            self.log.info("cycle %d: port %s ll_link_up %d (ll_quiesce_req %d)", cycle, port.name, link_up,
                          quiesce_req)
            self.progress()
        if quiesce_req != port.quiesce_req:
            self.progress()
        flit_in = taken is not None or int(h["mon_rx_flit_valid"].value)
        self._check_quiesce_ack(port, cycle, quiesce_req, ack, flit_in)
        if not quiesce_req:
            port.acked_since_request = False
        elif ack:
            port.acked_since_request = True
        port.link_up = link_up
        port.quiesce_req = quiesce_req
        port.quiesce_ack = ack

        # register accesses of the RPL, judged by its model
        write = None
        if int(h["rpl_s_apb_psel"].value) and int(h["rpl_s_apb_penable"].value) and int(h["rpl_s_apb_pready"].value):
            address = h["rpl_s_apb_paddr"].value.to_unsigned()
            if int(h["rpl_s_apb_pwrite"].value):
                write = (address, h["rpl_s_apb_pwdata"].value.to_unsigned())
            else:
                port.model.check_read(cycle, address, h["rpl_s_apb_prdata"].value.to_unsigned(),
                                      int(h["rpl_s_apb_pslverr"].value))
        port.model.step(cycle, False, write, taken, drop, retrain)
        for text in port.model.errors:
            self.fail(text)
        port.model.errors.clear()

        # PHY outputs of the LPM
        eidle = int(h["phy_tx_eidle"].value)
        ctrl = int(h["phy_tx_ctrl"].value)
        if eidle != port.tx_eidle or ctrl != port.tx_ctrl:
            self.progress()
        port.tx_eidle = eidle
        port.tx_ctrl = ctrl
        if eidle != ALL_LANES:
            port.tx_word = h["phy_tx_data"].value.to_unsigned()
            driving = ALL_LANES & ~eidle
            if self.trace and ctrl & driving & 1 and port.tx_word & 0xFF not in (BT_IDLE, BT_TRAIN, BT_CFG):
                self.log.info("trace cycle %d %s sends block 0x%02x on lanes 0x%02x", cycle, port.name,
                              port.tx_word & 0xFF, ctrl & driving)
        tx_req = int(h["phy_tx_pstate_req"].value)
        rx_req = int(h["phy_rx_pstate_req"].value)
        if tx_req != port.tx_req or rx_req != port.rx_req:
            self.progress()
            if tx_req == ALL_P1 and port.tx_req != ALL_P1 and quiesce_req:
                port.l1_entries += 1
                self.record("L1 lanes at %s" % port.name)
            if any((tx_req >> (2 * lane)) & 3 == PS_P0S for lane in range(8)) and not any(
                    (port.tx_req >> (2 * lane)) & 3 == PS_P0S for lane in range(8)):
                port.l0s_entries += 1
                self.record("L0s at %s" % port.name)
        if self.trace and (tx_req != port.tx_req or rx_req != port.rx_req):
            self.log.info("trace cycle %d %s pstate requests tx 0x%04x rx 0x%04x", cycle, port.name, tx_req, rx_req)
        port.tx_req = tx_req
        port.rx_req = rx_req
        if quiesce_req and tx_req == ALL_P1 and not port.acked_since_request:
            self.fail("port %s: lanes requested in P1 for L1 without a quiesce acknowledgement" % port.name)

    def _sample_payloads(self, port, cycle):
        h = port.h

        # payload in
        sender = port.sender
        port.tx_taken_now = bool(sender.valid and port.tx_valid.value and int(h["s_tx_ready"].value))
        if port.tx_taken_now:
            sender.taken(cycle)
            self.progress()

        # payload out
        if int(h["m_rx_valid"].value):
            vc = h["m_rx_vc"].value.to_unsigned()
            transfer = port.rx_ready.value >> vc & 1
            if transfer or port.listeners:
                data = h["m_rx_data"].value.to_unsigned()
                for listener in port.listeners:
                    listener(cycle, vc, data, transfer)
                if transfer:
                    port.scoreboard.on_delivered(vc, data, cycle)
                    port.receiver.delivered_per_vc[vc] += 1
                    port.receiver.transferred(vc, cycle)
                    self.progress()

    def _check_quiesce_ack(self, port, cycle, quiesce_req, ack, flit_in):
        """ll_quiesce_ack is high in a cycle with s_tx_valid low and ll_quiesce_req high, after a cycle with
        the request high and the layer idle.

        An acknowledgement in the cycle before shows the layer idle two
        cycles back. With no flit arriving since then, no payload taken, no
        flit sent and no change of layer state in the cycle before, the
        layer was still idle there, so the acknowledgement is due now unless
        a payload is presented or the request has fallen.
        """
        before = port.quiesce_history
        state = port.model.state
        if before is not None:
            ack_before, req_before, quiet_before, flit_two_back, state_before = before
            due = ack_before and req_before and quiet_before and not flit_two_back and state_before == state
            if due and quiesce_req and not port.tx_valid.value and not ack:
                self.fail("port %s: ll_quiesce_ack low with the layer idle, ll_quiesce_req high in this cycle and "
                          "the one before, and no payload presented" % port.name)
        if self.trace and (quiesce_req or ack or (before is not None and (before[0] or before[1]))):
            self.log.info("trace cycle %d %s quiesce req %d ack %d, s_tx_valid %d taken %d, m_flit_valid %d, "
                          "s_flit_valid %d, ll_link_up %d", cycle, port.name, quiesce_req, ack,
                          port.tx_valid.value, port.tx_taken_now, port.tx_flit_valid, flit_in,
                          int(port.h["mon_ll_link_up"].value))
        quiet = not (port.tx_taken_now or port.tx_flit_valid or flit_in)
        port.quiesce_history = (ack, quiesce_req, quiet, port.flit_in_before, state)
        port.flit_in_before = flit_in

    def _check_training_time(self, port, cycle):
        """A training that left L0 without quiesce must end within T_train of its entry.

        ll_link_up falls in the cycle the state leaves L0, which is the
        training entry here, and the count is taken at the rise.
        """
        if not port.fall_quiesced or port.link_up_fall is None:
            return
        fall, quiesced = port.fall_quiesced[-1]
        if quiesced or fall != port.link_up_fall:
            return
        took = cycle - fall
        port.training_times.append(took)
        if took > self.training_bound():
            self.fail("port %s: ll_link_up low for %d cycles in a training, T_train %d"
                      % (port.name, took, self.training_bound()))

    def _sample_reset(self, port):
        port.in_reset = True
        port.link_up_fall = None
        port.quiesce_history = None
        port.model.step(self.cycle, True, None, None, 0, 0)
        port.model.errors.clear()
        port.sender.reset()
        port.receiver.release(self.cycle)
        port.tl_up = 0
        port.link_up = 0
        port.quiesce_req = 0
        port.quiesce_ack = 0
        port.flushes = 0
        port.retrain_requests = 0
        port.drop_pulses = 0
        port.corrupt_seen = []
        port.tx_eidle = ALL_LANES
        port.tx_ctrl = 0
        port.tx_req = int(port.h["phy_tx_pstate_req"].value)
        port.rx_req = int(port.h["phy_rx_pstate_req"].value)

    def _step_channel(self, tx_port, rx_port, channel):
        # Follows the PHY stepping of the Olivares-LPM pair bench, whose
        # version is tied to that bench's link-layer models.
        tx_power = tx_port.tx_power
        rx_power = rx_port.rx_power
        tx_power.update_request(tx_port.tx_req)
        rx_power.update_request(rx_port.rx_req)
        if tx_power.tick() or rx_power.tick():
            self.progress()
        for text in tx_power.errors + rx_power.errors:
            self.fail("port %s: %s" % (tx_port.name, text))
        tx_power.errors.clear()
        rx_power.errors.clear()

        tx_p0 = tx_power.mask_in(PS_P0)
        driving = ALL_LANES & ~tx_port.tx_eidle
        if driving & ~tx_p0:
            self.fail("port %s: lanes 0x%02x out of electrical idle while not reported in P0"
                      % (tx_port.name, driving & ~tx_p0))
        channel.push(tx_port.tx_word, tx_port.tx_ctrl, driving & tx_p0)

        data, ctrl, far_drive = channel.output()
        rx_p0 = rx_power.mask_in(PS_P0)
        detect = rx_p0 | rx_power.mask_in(PS_P1)
        lock = channel.update_lock(far_drive, rx_p0)
        if channel._groups is None:
            # a lane that locked in this cycle has a new latency, and its
            # first locked word must already come at it
            data, ctrl, far_drive = channel.output()
        if rx_port.rx_block_watchers and ctrl & lock & 1:
            for watcher in list(rx_port.rx_block_watchers):
                watcher(self.cycle + 1, data & 0xFF)
        rx_port.next_rx = (data, ctrl, lock, ALL_LANES & ~(far_drive & detect))

    # waiting

    def running(self):
        return all(port.link_up and port.tl_up for port in self.ports)

    async def wait_running(self, limit, what):
        return await self.wait_until(self.running, limit, "L0 and a running RPL at both ends after %s" % what)

    def record(self, name):
        """A reached point of the stack, logged at the end and kept in covers.txt of the run folder.

        The stack is not part of the coverage target, so these points are
        named apart from the bench.cover points that the target collects.
        """
        self.covered[name] = self.covered.get(name, 0) + 1
        with open("covers.txt", "a") as handle:
            handle.write(name + "\n")

    # registers

    async def rpl_read(self, port, address):
        value = await port.rpl_apb.read(address)
        await RisingEdge(self.dut.clk)
        self.progress()
        return value

    async def rpl_write(self, port, address, value):
        await port.rpl_apb.write(address, value)
        await RisingEdge(self.dut.clk)
        self.progress()

    async def lpm_read(self, port, address):
        value = await port.lpm_apb.read(address)
        self.progress()
        return value

    async def lpm_write(self, port, address, value):
        await port.lpm_apb.write(address, value)
        self.progress()

    async def status(self, port):
        return unpack_status(await self.lpm_read(port, REG_STATUS))

    async def wait_status_link(self, port, link, limit, what, poll=16):
        start = self.cycle
        while True:
            status = await self.status(port)
            if status["link"] == link:
                return self.cycle - start
            if self.cycle - start > limit:
                raise CheckError("port %s: link state %s not reached within %d cycles (%s), now %s"
                                 % (port.name, LINK_NAME[link], limit, what, LINK_NAME.get(status["link"])))
            await self.cycles(poll)

    async def set_ctrl_bits(self, port, set_bits=0, clear_bits=0):
        port.ctrl = (port.ctrl | set_bits) & ~clear_bits
        await self.lpm_write(port, REG_CTRL, port.ctrl)

    async def set_target(self, port, width):
        port.ctrl = (port.ctrl & ~(3 << CTRL_TARGET_SHIFT)) | (width << CTRL_TARGET_SHIFT)
        await self.lpm_write(port, REG_CTRL, port.ctrl)

    def target(self, port):
        return (port.ctrl >> CTRL_TARGET_SHIFT) & 3

    async def wait_widths(self, limit, what):
        """Both ports in L0 with each transmit width at its own target and each receive width at the peer's."""
        start = self.cycle
        while True:
            statuses = [await self.status(port) for port in self.ports]
            good = True
            for port, status in zip(self.ports, statuses):
                if status["link"] != 2 or status["tx_width"] != self.target(port) or \
                        status["rx_width"] != self.target(port.peer) or status["width_busy"]:
                    good = False
            if good:
                return self.cycle - start
            if self.cycle - start > limit:
                raise CheckError("%s: widths not settled within %d cycles: %s" % (what, limit, "; ".join(
                    "%s %s tx x%d rx x%d target x%d" % (port.name, LINK_NAME[status["link"]],
                                                        LANES_OF_WIDTH[status["tx_width"]],
                                                        LANES_OF_WIDTH[status["rx_width"]],
                                                        LANES_OF_WIDTH[self.target(port)])
                    for port, status in zip(self.ports, statuses))))
            await self.cycles(16)

    def negotiation_bound(self):
        timeouts = self.timeouts
        return (timeouts.retry_count + 1) * (timeouts.resp_timeout + timeouts.upshift_timeout + 16) + 8 + 24

    # traffic

    def start_traffic(self, rate_low=0.3, rate_high=1.0, randomize=True):
        for port in self.ports:
            port.sender.set_rate(self.rng.uniform(rate_low, rate_high))
            if randomize:
                port.receiver.randomize()

    def stop_traffic(self):
        for port in self.ports:
            port.sender.set_rate(0.0)

    async def drain(self, limit=8000):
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

    async def measure_latency(self):
        """L of the Olivares-RPL specification: one DATA flit from A's m_flit to B's s_flit."""
        await self.drain()
        await self.idle(64)
        sender = self.a.sender
        before_tx, before_rx = self.a.last_tx_data, self.b.last_rx_data
        sender.set_rate(1.0, limit=sender.taken_total + 1)
        await self.wait_until(lambda: self.b.last_rx_data != before_rx and self.a.last_tx_data != before_tx,
                              400, "one DATA flit from A to B")
        latency = self.b.last_rx_data - self.a.last_tx_data
        await self.drain()
        self.log.info("channel latency L: %d cycles", latency)
        return latency

    # episodes

    async def reset_port(self, port, reset_cycles, l0s=False, l1=False):
        """Reset of one whole port, then programming and ENABLE of both its blocks."""
        self.resets += 1
        self.record("reset of port %s" % port.name)
        self.log.info("cycle %d: reset of port %s for %d cycles", self.cycle, port.name, reset_cycles)
        self.set_reset(port, 0)
        await self.cycles(1 + reset_cycles)
        self.set_reset(port, 1)
        await self.cycles(3)
        await self.program(port, l0s=l0s, l1=l1)
        await self.enable(port)

    def final_checks(self):
        self.check_errors()
        for port in self.ports:
            port.scoreboard.final_check()
            self.log.info(port.scoreboard.summary())
        for name in sorted(self.covered):
            self.log.info("cover %s: %d", name, self.covered[name])

    def check_corrupt_accounting(self, exact=True):
        """Corrupt flits seen at each RPL against the data slots corrupted on the way to it."""
        for port in self.ports:
            hits = port.rx_channel.data_hits
            seen = len(port.corrupt_seen)
            self.log.info("port %s: %d corrupt flits taken, %d data slots corrupted toward it",
                          port.name, seen, hits)
            if seen > hits or (exact and seen != hits):
                raise CheckError("port %s: %d corrupt flits reached the RPL for %d corrupted data slots"
                                 % (port.name, seen, hits))
