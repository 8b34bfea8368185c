"""Activity monitor bench: olv_lpm_activity alone against its cycle model."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from activity_model import L0S_MAX, L1_MAX, LINK_L0, TXS_L0, ActivityModel

CLOCK_NS = 4
OUTPUTS = ("act_tx_l0s_expire", "act_tx_exit_expire", "act_rx_exit_expire", "act_l1_expire")

# other codes from the interface specification
LINK_TRAINING = 1
LINK_L1 = 4
TXS_ENTRY = 1
TXS_L0S = 2
TXS_EXIT = 3

QUIET = {
    "link_state": LINK_L0,
    "tx_l0s_state": TXS_L0,
    "tx_busy": 0,
    "rx_busy": 0,
    "tx_tmr_exit_run": 0,
    "rx_tmr_exit_run": 0,
    "cfg_l0s_idle": 320,
    "cfg_l1_idle": 32000,
    "cfg_l0s_exit_timeout": 256,
}


class Bench:
    """Drives held inputs for whole stretches and records every output edge.

    Python runs once per stretch and once per output edge, not per cycle, so
    the full timer ranges run in seconds. Edge k of the clock is at time
    origin + k * CLOCK_NS, and an output that changes then belongs to cycle k.
    """

    def __init__(self, dut):
        self.dut = dut
        self.model = ActivityModel()
        self.cycle = 0
        self.expected = {name: [] for name in OUTPUTS}
        self.changes = {name: [] for name in OUTPUTS}
        self.inputs = dict(QUIET)
        self.origin = 0

    async def start(self):
        # every test starts its own clock, at whatever time the last one ended
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start()
        await RisingEdge(self.dut.clk)
        self.origin = int(get_sim_time("ps"))
        for name in OUTPUTS:
            cocotb.start_soon(self._watch(name))
        self.dut.rst_n.value = 0
        self._drive(QUIET)
        await ClockCycles(self.dut.clk, 3)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.cycle = self._now_cycle()
        self.model.reset()
        for name in OUTPUTS:
            assert int(getattr(self.dut, name).value) == 0, "%s high after reset" % name
        self.changes = {name: [] for name in OUTPUTS}

    def _now_cycle(self):
        return (int(get_sim_time("ps")) - self.origin) // (CLOCK_NS * 1000)

    async def _watch(self, name):
        signal = getattr(self.dut, name)
        while True:
            await signal.value_change
            self.changes[name].append((self._now_cycle(), int(signal.value)))

    def _drive(self, inputs):
        for name, value in inputs.items():
            getattr(self.dut, name).value = int(value)

    async def hold(self, cycles, **changes):
        """Apply changed inputs after the current edge and hold them."""
        self.inputs.update(changes)
        self._drive(self.inputs)
        self.model.run(self.inputs, cycles, self.cycle + 1, self.expected)
        await ClockCycles(self.dut.clk, cycles)
        await FallingEdge(self.dut.clk)
        self.cycle += cycles

    async def reset(self, cycles=2):
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.cycle += cycles
        self.model.reset()

    def high_cycles(self, name):
        cycles = []
        level = 0
        since = None
        for cycle, value in self.changes[name]:
            if value and not level:
                since = cycle
            elif level and not value:
                cycles.extend(range(since, cycle))
            level = value
        if level:
            cycles.extend(range(since, self.cycle + 1))
        return cycles

    def check(self, label=""):
        for name in OUTPUTS:
            seen = self.high_cycles(name)
            want = self.expected[name]
            if seen != want:
                missing = sorted(set(want) - set(seen))[:8]
                extra = sorted(set(seen) - set(want))[:8]
                raise AssertionError(
                    "%s %s: %d pulses expected, %d seen; missing %s, extra %s"
                    % (label, name, len(want), len(seen), missing, extra)
                )

    def count(self, name):
        return len(self.expected[name])


async def new_bench(dut):
    bench = Bench(dut)
    await bench.start()
    return bench


@cocotb.test()
async def test_l0s_idle_timer(dut):
    """Transmit idle timer: exact pulse cycle, restart and repeated pulses."""
    bench = await new_bench(dut)
    await bench.hold(1, tx_busy=1, cfg_l0s_idle=10)
    start = bench.cycle
    await bench.hold(40, tx_busy=0)
    bench.check("l0s idle")
    # the tenth idle cycle is the expiry cycle, whose edge sets the pulse
    first = bench.expected["act_tx_l0s_expire"][0]
    assert first == start + 10, "first pulse at %d, start %d" % (first, start)
    assert bench.count("act_tx_l0s_expire") == 4

    # no count outside L0 or with the transmitter out of L0
    for state in (TXS_ENTRY, TXS_L0S, TXS_EXIT):
        await bench.hold(30, tx_l0s_state=state)
    await bench.hold(30, tx_l0s_state=TXS_L0, link_state=LINK_TRAINING)
    await bench.hold(30, link_state=LINK_L1)
    before = bench.count("act_tx_l0s_expire")
    await bench.hold(1, link_state=LINK_L0)
    bench.check("l0s states")
    assert bench.count("act_tx_l0s_expire") == before
    await bench.hold(30)
    bench.check("l0s back in L0")
    assert bench.count("act_tx_l0s_expire") > before


@cocotb.test()
async def test_activity_in_expiry_cycle_wins(dut):
    """A busy expiry cycle gives no pulse and restarts the count."""
    bench = await new_bench(dut)
    await bench.hold(1, tx_busy=1, rx_busy=1, cfg_l0s_idle=20, cfg_l1_idle=50)
    await bench.hold(19, tx_busy=0, rx_busy=0)
    # transmit busy exactly in the L0s expiry cycle
    await bench.hold(1, tx_busy=1)
    await bench.hold(19, tx_busy=0)
    bench.check("tx busy at expiry")
    assert bench.count("act_tx_l0s_expire") == 0
    await bench.hold(2)
    bench.check("tx after restart")
    assert bench.count("act_tx_l0s_expire") == 1

    # receive busy exactly in the L1 expiry cycle
    await bench.hold(1, tx_busy=1, rx_busy=1)
    await bench.hold(49, tx_busy=0, rx_busy=0)
    await bench.hold(1, rx_busy=1)
    await bench.hold(49, rx_busy=0)
    bench.check("rx busy at L1 expiry")
    assert bench.count("act_l1_expire") == 0
    await bench.hold(2)
    bench.check("L1 after restart")
    assert bench.count("act_l1_expire") == 1


@cocotb.test()
async def test_l1_timer(dut):
    """L1 timer counts in L0 with both directions idle, L0s included."""
    bench = await new_bench(dut)
    await bench.hold(1, cfg_l1_idle=100, cfg_l0s_idle=4000, tx_busy=1)
    await bench.hold(150, tx_busy=0, tx_l0s_state=TXS_L0S)
    bench.check("L1 with transmitter in L0s")
    assert bench.count("act_l1_expire") == 1
    await bench.hold(60, rx_busy=1)
    await bench.hold(60, rx_busy=0, link_state=LINK_TRAINING)
    bench.check("L1 held off")
    assert bench.count("act_l1_expire") == 1
    await bench.hold(120, link_state=LINK_L0)
    bench.check("L1 again")
    assert bench.count("act_l1_expire") == 2


@cocotb.test()
async def test_exit_timers(dut):
    """Both exit timers count from zero while their run level is high."""
    bench = await new_bench(dut)
    await bench.hold(1, cfg_l0s_exit_timeout=30, cfg_l0s_idle=5, tx_l0s_state=TXS_L0S)
    run_start = bench.cycle
    await bench.hold(40, tx_l0s_state=TXS_EXIT, tx_tmr_exit_run=1, rx_tmr_exit_run=1)
    bench.check("exit expiry")
    assert bench.expected["act_tx_exit_expire"] == [run_start + 30]
    assert bench.expected["act_rx_exit_expire"] == [run_start + 30]
    assert bench.count("act_tx_l0s_expire") == 0

    # a run that ends in time gives no pulse, and the next starts from zero
    await bench.hold(1, tx_tmr_exit_run=0, rx_tmr_exit_run=0)
    await bench.hold(25, tx_tmr_exit_run=1, rx_tmr_exit_run=1)
    await bench.hold(1, tx_tmr_exit_run=0, rx_tmr_exit_run=0)
    before = (bench.count("act_tx_exit_expire"), bench.count("act_rx_exit_expire"))
    await bench.hold(25, tx_tmr_exit_run=1, rx_tmr_exit_run=1)
    bench.check("exit within time")
    assert (bench.count("act_tx_exit_expire"), bench.count("act_rx_exit_expire")) == before

    # the transmit exit run counts whatever the idle condition says
    await bench.hold(1, tx_tmr_exit_run=0, rx_tmr_exit_run=0)
    await bench.hold(40, tx_tmr_exit_run=1, tx_busy=1, tx_l0s_state=TXS_L0)
    bench.check("exit while busy")
    assert bench.count("act_tx_exit_expire") == before[0] + 1
    assert bench.count("act_tx_l0s_expire") == 0


@cocotb.test()
async def test_value_written_while_counting(dut):
    """A lower value takes effect at once and expires a count already past it."""
    bench = await new_bench(dut)
    await bench.hold(1, cfg_l0s_idle=1000, cfg_l1_idle=1000)
    await bench.hold(50)
    await bench.hold(3, cfg_l0s_idle=10, cfg_l1_idle=20)
    bench.check("lowered values")
    assert bench.count("act_tx_l0s_expire") == 1
    assert bench.count("act_l1_expire") == 1


@cocotb.test()
async def test_end_values(dut):
    """Largest values: 4,095 cycles for the 12-bit timers, 524,287 for L1."""
    bench = await new_bench(dut)
    await bench.hold(1, tx_busy=1, rx_busy=1, cfg_l0s_idle=L0S_MAX, cfg_l1_idle=L1_MAX)
    start = bench.cycle
    await bench.hold(L1_MAX + 10, tx_busy=0, rx_busy=0)
    bench.check("end values")
    assert bench.expected["act_l1_expire"] == [start + L1_MAX]
    assert bench.expected["act_tx_l0s_expire"][0] == start + L0S_MAX
    assert bench.count("act_tx_l0s_expire") == (L1_MAX + 10) // L0S_MAX

    await bench.hold(1, cfg_l0s_exit_timeout=L0S_MAX, tx_l0s_state=TXS_L0S)
    start = bench.cycle
    await bench.hold(L0S_MAX + 10, tx_l0s_state=TXS_EXIT, tx_tmr_exit_run=1, rx_tmr_exit_run=1)
    bench.check("exit end values")
    assert bench.expected["act_tx_exit_expire"] == [start + L0S_MAX]
    assert bench.expected["act_rx_exit_expire"] == [start + L0S_MAX]


@cocotb.test()
async def test_zero_values(dut):
    """A value of zero expires in every cycle of the condition."""
    bench = await new_bench(dut)
    await bench.hold(1, tx_busy=1, cfg_l0s_idle=0, cfg_l1_idle=0, cfg_l0s_exit_timeout=0)
    await bench.hold(10, tx_busy=0)
    await bench.hold(5, rx_tmr_exit_run=1)
    bench.check("zero values")
    assert bench.count("act_tx_l0s_expire") >= 14
    assert bench.count("act_rx_exit_expire") == 5


@cocotb.test()
async def test_reset_mid_count(dut):
    """Reset in mid-count clears every timer and pulse."""
    bench = await new_bench(dut)
    await bench.hold(1, cfg_l0s_idle=40, cfg_l1_idle=60, rx_tmr_exit_run=1, cfg_l0s_exit_timeout=50)
    await bench.hold(35)
    await bench.reset(3)
    await bench.hold(45)
    bench.check("after reset")
    assert bench.count("act_tx_l0s_expire") == 1
    assert bench.count("act_rx_exit_expire") == 0
    assert bench.count("act_l1_expire") == 0


@cocotb.test()
async def test_random(dut):
    """Random stretches of activity, states, runs and timer values."""
    seed = int(os.environ.get("OLV_SEED", "1"))
    rng = random.Random(seed)
    bench = await new_bench(dut)
    for _ in range(400):
        changes = {}
        if rng.random() < 0.3:
            changes["tx_busy"] = int(rng.random() < 0.4)
        if rng.random() < 0.3:
            changes["rx_busy"] = int(rng.random() < 0.4)
        if rng.random() < 0.05:
            changes["link_state"] = rng.choice((LINK_L0, LINK_L0, LINK_L0, LINK_TRAINING, LINK_L1))
        if rng.random() < 0.1:
            changes["tx_l0s_state"] = rng.choice((TXS_L0, TXS_L0, TXS_ENTRY, TXS_L0S, TXS_EXIT))
        if rng.random() < 0.1:
            changes["tx_tmr_exit_run"] = int(rng.random() < 0.3)
        if rng.random() < 0.1:
            changes["rx_tmr_exit_run"] = int(rng.random() < 0.3)
        if rng.random() < 0.05:
            changes["cfg_l0s_idle"] = rng.choice((0, 1, 2, rng.randrange(3, 64), L0S_MAX))
        if rng.random() < 0.05:
            changes["cfg_l1_idle"] = rng.choice((0, 1, rng.randrange(2, 200), L1_MAX))
        if rng.random() < 0.05:
            changes["cfg_l0s_exit_timeout"] = rng.choice((0, 1, rng.randrange(2, 64)))
        cycles = rng.choice((1, 1, 1, 2, 3, rng.randrange(4, 80)))
        await bench.hold(cycles, **changes)
    bench.check("random seed %d" % seed)
    total = sum(bench.count(name) for name in OUTPUTS)
    dut._log.info("seed %d: %d cycles, %d pulses", seed, bench.cycle, total)
    assert total > 0, "random run gave no pulse at all"
