"""Register file bench: olv_rpl_regs alone, driven through cocotbext-apb."""

import os
import random
import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

HEADER = Path(__file__).resolve().parents[3] / "sw" / "olv_rpl_regs.h"
CLOCK_NS = 4

# build parameters: NUM_VC, REPLAY_DEPTH, RX_DEPTH
BUILDS = {
    "rpl": (2, 128, 128),
    "rpl_vc1": (1, 128, 128),
    "rpl_vc4": (4, 128, 128),
    "rpl_small": (2, 32, 32),
}

# Field widths, reset values and access of the register map, typed in from
# the interface specification, section Registers.
RW_FIELDS = {
    "CTRL": (0x1, 0),
    "IRQ_ENABLE": (0xFF, 0),
    "ACK_DELAY": (0xFF, 16),
    "REPLAY_TIMEOUT": (0xFFFF, 1024),
    "NAK_TIMEOUT": (0xFFFF, 256),
    "REFRESH_TIMEOUT": (0xFFFF, 2048),
    "INIT_INTERVAL": (0xFFFF, 64),
    "RETRY_LIMIT": (0xF, 3),
}
CREDITS = ["CREDIT0", "CREDIT1", "CREDIT2", "CREDIT3"]
CREDIT_MASK = 0x1FF
COUNTERS = [
    "CNT_CRC",
    "CNT_DROP",
    "CNT_DUP",
    "CNT_NAK_TX",
    "CNT_NAK_RX",
    "CNT_REPLAY",
    "CNT_REPLAY_TIMER",
    "CNT_PROTO",
    "CNT_FLUSH",
    "CNT_RETRAIN",
    "CNT_NAK_TIMEOUT",
    "CNT_REFRESH",
]
COUNT_MAX = 0xFFFF
ID_VALUE = 0x52500101
REGISTERS = ["ID", "CAP", "CTRL", "STATUS", "IRQ_STATUS", "IRQ_ENABLE"] + CREDITS
REGISTERS += ["ACK_DELAY", "REPLAY_TIMEOUT", "NAK_TIMEOUT", "REFRESH_TIMEOUT", "INIT_INTERVAL"]
REGISTERS += ["RETRY_LIMIT"] + COUNTERS

# IRQ_STATUS bit of each event counter that raises one
IRQ_UP, IRQ_SPLIT = 0, 6
IRQ_OF_EVENT = {"CNT_FLUSH": 1, "CNT_CRC": 2, "CNT_DROP": 3, "CNT_PROTO": 4, "CNT_RETRAIN": 5, "CNT_REPLAY_TIMER": 7}

CFG_OUTPUTS = {
    "ACK_DELAY": "cfg_ack_delay",
    "REPLAY_TIMEOUT": "cfg_replay_timeout",
    "NAK_TIMEOUT": "cfg_nak_timeout",
    "REFRESH_TIMEOUT": "cfg_refresh_timeout",
    "INIT_INTERVAL": "cfg_init_interval",
    "RETRY_LIMIT": "cfg_retry_limit",
}


def parse_header():
    """Every numeric define of the C header, without the OLV_RPL_ prefix."""
    defines = {}
    for line in HEADER.read_text().splitlines():
        match = re.match(r"#define\s+OLV_RPL_(\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*$", line)
        if match:
            defines[match.group(1)] = int(match.group(2), 0)
    return defines


class RegModel:
    """Cycle model of the register file, stepped once per clock edge."""

    def __init__(self, offsets, num_vc, replay_depth, rx_depth):
        self.offsets = offsets
        self.names = {offset: name for name, offset in offsets.items()}
        self.num_vc = num_vc
        self.replay_depth = replay_depth
        self.rx_depth = rx_depth
        self.valid = False
        self.reset()
        self.valid = False

    def reset(self):
        self.valid = True
        self.fields = {name: value for name, (_, value) in RW_FIELDS.items()}
        self.credit = [self.rx_depth // self.num_vc] * self.num_vc
        self.irq_status = 0
        self.counts = [0] * len(COUNTERS)

    def split_ok(self):
        return sum(self.credit) <= self.rx_depth

    def irq(self):
        return bool(self.irq_status & self.fields["IRQ_ENABLE"])

    def cap(self):
        return self.num_vc | self.replay_depth << 4 | self.rx_depth << 16

    def read(self, addr, status_inputs):
        name = self.names.get(addr & ~3)
        state, seen, blocked, busy = status_inputs
        if name is None:
            return 0
        if name == "ID":
            return ID_VALUE
        if name == "CAP":
            return self.cap()
        if name == "STATUS":
            split_error = self.fields["CTRL"] and not self.split_ok() and state == 0
            return state | seen << 2 | blocked << 3 | busy << 4 | int(split_error) << 5
        if name == "IRQ_STATUS":
            return self.irq_status
        if name in CREDITS:
            vc = CREDITS.index(name)
            return self.credit[vc] if vc < self.num_vc else 0
        if name in COUNTERS:
            return self.counts[COUNTERS.index(name)]
        return self.fields[name]

    def mapped(self, addr):
        return (addr & ~3) in self.names

    def step(self, write, addr, data, ev_up, events):
        """Next state after one edge with rst_n high."""
        name = self.names.get(addr & ~3) if write else None
        irq_events = ev_up << IRQ_UP
        for counter, bit in IRQ_OF_EVENT.items():
            irq_events |= (events >> COUNTERS.index(counter) & 1) << bit
        if name == "CTRL" and data & 1 and not self.split_ok():
            irq_events |= 1 << IRQ_SPLIT
        if name == "IRQ_STATUS":
            self.irq_status &= ~data & 0xFF
        self.irq_status |= irq_events
        for index in range(len(COUNTERS)):
            event = events >> index & 1
            if name == COUNTERS[index]:
                self.counts[index] = event
            elif event:
                self.counts[index] = min(self.counts[index] + 1, COUNT_MAX)
        if name in RW_FIELDS:
            self.fields[name] = data & RW_FIELDS[name][0]
        if name in CREDITS and CREDITS.index(name) < self.num_vc:
            self.credit[CREDITS.index(name)] = data & CREDIT_MASK


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.build = os.environ.get("OLV_BUILD", "rpl")
        self.num_vc, self.replay_depth, self.rx_depth = BUILDS[self.build]
        self.rng = random.Random(int(os.environ.get("OLV_SEED", "1")))
        self.defines = parse_header()
        self.offsets = {name: self.defines[name] for name in REGISTERS}
        self.model = RegModel(self.offsets, self.num_vc, self.replay_depth, self.rx_depth)
        self.checked_reads = 0
        self.errors = []
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.clk)
        self.apb.return_int = True
        dut.rst_n.value = 0
        for name in ("state", "peer_init_seen", "retrain_blocked", "replay_busy", "ev_up", "events"):
            getattr(dut, name).value = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        cocotb.start_soon(self.monitor())

    def status_inputs(self):
        dut = self.dut
        return (int(dut.state.value), int(dut.peer_init_seen.value), int(dut.retrain_blocked.value),
                int(dut.replay_busy.value))

    def expect(self, condition, message):
        if not condition:
            self.errors.append("%d ns: %s" % (cocotb.utils.get_sim_time("ns"), message))

    async def monitor(self):
        """Checks every output in the middle of each cycle, then steps the
        model for the coming edge. Inputs change only at rising edges."""
        dut = self.dut
        model = self.model
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            rst_n = int(dut.rst_n.value)
            access = int(dut.s_apb_psel.value) and int(dut.s_apb_penable.value)
            write = int(dut.s_apb_pwrite.value)
            addr = int(dut.s_apb_paddr.value)
            data = int(dut.s_apb_pwdata.value)
            if model.valid:
                self.check_outputs(rst_n, access, write, addr)
            if not rst_n:
                model.reset()
            elif model.valid:
                model.step(access and write, addr, data, int(dut.ev_up.value), int(dut.events.value))

    def check_outputs(self, rst_n, access, write, addr):
        dut = self.dut
        model = self.model
        ready = int(dut.s_apb_pready.value)
        error = int(dut.s_apb_pslverr.value)
        self.expect(ready == (rst_n and access), "pready %d" % ready)
        self.expect(error == (rst_n and access and not model.mapped(addr)), "pslverr %d at 0x%03X" % (error, addr))
        if rst_n and access and not write:
            got = int(dut.s_apb_prdata.value)
            expected = model.read(addr, self.status_inputs())
            self.expect(got == expected, "read 0x%03X gave 0x%08X, expected 0x%08X" % (addr, got, expected))
            self.checked_reads += 1
        self.expect(int(dut.irq.value) == model.irq(), "irq %s" % dut.irq.value)
        self.expect(int(dut.cfg_enable.value) == model.fields["CTRL"], "cfg_enable")
        self.expect(int(dut.cfg_split_ok.value) == model.split_ok(), "cfg_split_ok")
        credit = sum(value << 9 * vc for vc, value in enumerate(model.credit))
        self.expect(int(dut.cfg_credit.value) == credit, "cfg_credit 0x%X" % int(dut.cfg_credit.value))
        for name, port in CFG_OUTPUTS.items():
            self.expect(int(getattr(dut, port).value) == model.fields[name], port)

    def assert_clean(self):
        assert not self.errors, "%d mismatches, first: %s" % (len(self.errors), "; ".join(self.errors[:5]))

    async def reset(self, cycles=3):
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)

    async def read(self, name, error=False):
        offset = self.offsets[name] if isinstance(name, str) else name
        return await self.apb.read(offset, error_expected=error)

    async def write(self, name, value, error=False):
        offset = self.offsets[name] if isinstance(name, str) else name
        await self.apb.write(offset, value, error_expected=error)

    async def settle(self):
        """Waits past the clock edge of the last transfer."""
        await FallingEdge(self.dut.clk)

    async def pulse(self, port, value=1, cycles=1):
        """Drives an event input for some cycles from the next rising edge."""
        await RisingEdge(self.dut.clk)
        getattr(self.dut, port).value = value
        await ClockCycles(self.dut.clk, cycles)
        getattr(self.dut, port).value = 0

    async def access_phase(self):
        """Waits for the falling edge in the access phase of the queued
        transfer, so that an input set now meets its clock edge."""
        while True:
            await FallingEdge(self.dut.clk)
            if int(self.dut.s_apb_psel.value) and int(self.dut.s_apb_penable.value):
                return

    async def write_with(self, name, value, port, port_value):
        """A write whose clock edge also sees port at port_value."""
        task = cocotb.start_soon(self.write(name, value))
        await self.access_phase()
        getattr(self.dut, port).value = port_value
        await RisingEdge(self.dut.clk)
        getattr(self.dut, port).value = 0
        await task


async def start(dut):
    bench = Bench(dut)
    await bench.reset()
    return bench


@cocotb.test(timeout_time=200, timeout_unit="us")
async def reset_values(dut):
    """Every register at the header's offset reads its reset value."""
    bench = await start(dut)
    defines = bench.defines
    assert defines["ID_RESET"] == ID_VALUE
    assert defines["CAP_RESET"] == 2 | 128 << 4 | 128 << 16
    assert defines["CREDIT_RESET"] == 128 // 2
    for name, (mask, value) in RW_FIELDS.items():
        assert defines[name + "_RESET"] == value, name
        if name + "_MASK" in defines:
            assert defines[name + "_MASK"] == mask, name
    for name in COUNTERS:
        assert defines[name + "_RESET"] == 0, name
    for name in REGISTERS:
        value = await bench.read(name)
        dut._log.info("%-16s 0x%03X reads 0x%08X", name, bench.offsets[name], value)
    assert await bench.read("ID") == ID_VALUE
    assert await bench.read("CAP") == bench.num_vc | bench.replay_depth << 4 | bench.rx_depth << 16
    for vc, name in enumerate(CREDITS):
        expected = bench.rx_depth // bench.num_vc if vc < bench.num_vc else 0
        assert await bench.read(name) == expected, name
    await bench.settle()
    assert bench.checked_reads == len(REGISTERS) + 2 + len(CREDITS)
    bench.assert_clean()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def read_write_fields(dut):
    """RW fields hold what was written, reserved bits read zero, read-only
    and unmapped words ignore writes, and paddr bits 1:0 are ignored."""
    bench = await start(dut)
    rng = bench.rng
    for name, (mask, _) in RW_FIELDS.items():
        for value in (0xFFFFFFFF, 0, rng.getrandbits(32), rng.getrandbits(32)):
            await bench.write(name, value)
            assert await bench.read(name) == value & mask, name
    for vc, name in enumerate(CREDITS):
        for value in (0xFFFFFFFF, rng.getrandbits(32), 0):
            await bench.write(name, value)
            expected = value & CREDIT_MASK if vc < bench.num_vc else 0
            assert await bench.read(name) == expected, name

    for name in ("ID", "CAP", "STATUS"):
        before = await bench.read(name)
        await bench.write(name, 0xFFFFFFFF)
        assert await bench.read(name) == before, name

    # unmapped words: the gaps of the map and everything past the counters
    unmapped = [0x00C, 0x01C, 0x048, 0x07C, 0x0B0, 0x0FC, 0x100, 0x800, 0xFFC]
    unmapped = [offset for offset in unmapped if offset not in bench.offsets.values()]
    for offset in unmapped + [rng.randrange(0x0B0, 0x1000) & ~3 for _ in range(8)]:
        await bench.write(offset | rng.randrange(4), 0xFFFFFFFF, error=True)
        assert await bench.read(offset | rng.randrange(4), error=True) == 0

    for name in RW_FIELDS:
        offset = bench.offsets[name] | rng.randrange(1, 4)
        value = rng.getrandbits(32)
        await bench.write(offset, value)
        assert await bench.read(offset) == value & RW_FIELDS[name][0], name
    assert await bench.read(bench.offsets["ID"] | 3) == ID_VALUE
    bench.assert_clean()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def status_and_split(dut):
    """STATUS follows its inputs, the credit split check, SPLIT_ERROR and
    IRQ bit 6 on a refused enable."""
    bench = await start(dut)
    rng = bench.rng
    for _ in range(40):
        await RisingEdge(dut.clk)
        dut.state.value = rng.randrange(4)
        dut.peer_init_seen.value = rng.randrange(2)
        dut.retrain_blocked.value = rng.randrange(2)
        dut.replay_busy.value = rng.randrange(2)
        await bench.read("STATUS")
    await RisingEdge(dut.clk)
    for name in ("state", "peer_init_seen", "retrain_blocked", "replay_busy"):
        getattr(dut, name).value = 0

    # a split that just fits, then one slot too many
    share = bench.rx_depth // bench.num_vc
    for vc in range(bench.num_vc):
        await bench.write(CREDITS[vc], share)
    await bench.write("CREDIT0", share + bench.rx_depth - share * bench.num_vc)
    await bench.settle()
    assert int(dut.cfg_split_ok.value) == 1
    await bench.write("CTRL", 1)
    assert await bench.read("IRQ_STATUS") == 0
    assert await bench.read("STATUS") == 0
    await bench.write("CTRL", 0)
    await bench.write("CREDIT0", share + bench.rx_depth - share * bench.num_vc + 1)
    await bench.settle()
    assert int(dut.cfg_split_ok.value) == 0
    await bench.write("CTRL", 0)
    assert await bench.read("IRQ_STATUS") == 0
    await bench.write("CTRL", 1)
    assert await bench.read("IRQ_STATUS") == 1 << IRQ_SPLIT
    assert await bench.read("STATUS") == 1 << 5
    await bench.write("IRQ_STATUS", 1 << IRQ_SPLIT)
    await bench.write("CTRL", 1)
    assert await bench.read("IRQ_STATUS") == 1 << IRQ_SPLIT
    await bench.write("IRQ_STATUS", 0xFF)

    # random splits, including sizes of 257 and more, in every layer state
    for _ in range(60):
        name = CREDITS[rng.randrange(4)]
        value = rng.choice([rng.randrange(0, share + 2), rng.getrandbits(9), 0])
        await bench.write(name, value)
        await bench.write("CTRL", rng.randrange(2))
        await RisingEdge(dut.clk)
        dut.state.value = rng.choice([0, 0, 1, 2])
        await bench.read("STATUS")
        await bench.read("IRQ_STATUS")
        if rng.randrange(3) == 0:
            await bench.write("IRQ_STATUS", 0xFF)
    bench.assert_clean()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def interrupts(dut):
    """Each event sets its IRQ bit, and irq follows the enabled bits."""
    bench = await start(dut)
    rng = bench.rng
    await bench.pulse("ev_up")
    assert await bench.read("IRQ_STATUS") == 1 << IRQ_UP
    assert int(dut.irq.value) == 0
    await bench.write("IRQ_ENABLE", 1 << IRQ_UP)
    await bench.settle()
    assert int(dut.irq.value) == 1
    await bench.write("IRQ_STATUS", 1 << IRQ_UP)
    await bench.settle()
    assert int(dut.irq.value) == 0
    await bench.write("IRQ_ENABLE", 0xFF)

    for counter, bit in IRQ_OF_EVENT.items():
        await bench.pulse("events", 1 << COUNTERS.index(counter))
        assert await bench.read("IRQ_STATUS") == 1 << bit, counter
        assert int(dut.irq.value) == 1
        await bench.write("IRQ_ENABLE", 0xFF & ~(1 << bit))
        await bench.settle()
        assert int(dut.irq.value) == 0, counter
        await bench.write("IRQ_ENABLE", 0xFF)
        await bench.write("IRQ_STATUS", 1 << bit)
        await bench.settle()
        assert int(dut.irq.value) == 0, counter
    for counter in COUNTERS:
        if counter not in IRQ_OF_EVENT:
            await bench.pulse("events", 1 << COUNTERS.index(counter))
            assert await bench.read("IRQ_STATUS") == 0, counter

    # random events, enables and clears
    for _ in range(150):
        choice = rng.randrange(4)
        if choice == 0:
            await bench.pulse("events", rng.getrandbits(12), rng.randrange(1, 3))
        elif choice == 1:
            await bench.pulse("ev_up")
        elif choice == 2:
            await bench.write("IRQ_ENABLE", rng.getrandbits(8))
        else:
            await bench.write("IRQ_STATUS", rng.getrandbits(8))
    bench.assert_clean()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def clear_meets_event(dut):
    """A W1C that meets its event leaves the bit set, and a counter write
    that meets an increment leaves 1."""
    bench = await start(dut)
    await bench.pulse("ev_up")
    await bench.write_with("IRQ_STATUS", 1 << IRQ_UP, "ev_up", 1)
    assert await bench.read("IRQ_STATUS") == 1 << IRQ_UP
    await bench.write("IRQ_STATUS", 0xFF)
    assert await bench.read("IRQ_STATUS") == 0

    for index, counter in enumerate(COUNTERS):
        await bench.pulse("events", 1 << index, 5)
        assert await bench.read(counter) == 5, counter
        await bench.write_with(counter, 0, "events", 1 << index)
        assert await bench.read(counter) == 1, counter
        await bench.write(counter, 0xFFFFFFFF)
        assert await bench.read(counter) == 0, counter
        if counter in IRQ_OF_EVENT:
            bit = IRQ_OF_EVENT[counter]
            await bench.write_with("IRQ_STATUS", 1 << bit, "events", 1 << index)
            assert await bench.read("IRQ_STATUS") == 1 << bit, counter
            await bench.write("IRQ_STATUS", 1 << bit)

    # a clear of one counter leaves the others counting
    before = [await bench.read(counter) for counter in COUNTERS]
    await bench.write_with("CNT_DROP", 0, "events", 0xFFF)
    for index, counter in enumerate(COUNTERS):
        expected = 1 if counter == "CNT_DROP" else before[index] + 1
        assert await bench.read(counter) == expected, counter
    bench.assert_clean()


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def counter_saturation(dut):
    """Every counter held at its event for more than 65,535 cycles stops at
    0xFFFF, and one more event keeps it there."""
    bench = await start(dut)
    await bench.pulse("events", 0xFFF, COUNT_MAX - 2)
    for counter in COUNTERS:
        assert await bench.read(counter) == COUNT_MAX - 2, counter
    await bench.pulse("events", 0xFFF, 4)
    for counter in COUNTERS:
        assert await bench.read(counter) == COUNT_MAX, counter
    await bench.write_with("CNT_NAK_RX", 0, "events", 0xFFF)
    assert await bench.read("CNT_NAK_RX") == 1
    assert await bench.read("CNT_REFRESH") == COUNT_MAX
    bench.assert_clean()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def access_after_reset(dut):
    """An access whose access phase is the first cycle after reset completes
    at once, and a write there takes effect."""
    bench = Bench(dut)
    for name, value in (("CTRL", 1), ("ACK_DELAY", 0x5A)):
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 2)
        # setup phase in the last reset cycle, access phase right after
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = 1
        dut.s_apb_paddr.value = bench.offsets[name]
        dut.s_apb_pwdata.value = value
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        dut.s_apb_penable.value = 1
        await FallingEdge(dut.clk)
        assert int(dut.s_apb_pready.value) == 1
        assert int(dut.s_apb_pslverr.value) == 0
        await RisingEdge(dut.clk)
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = 0
        assert await bench.read(name) == value, name
    bench.assert_clean()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def reset_in_traffic(dut):
    """Reset lands in the middle of a stream of accesses and events, and the
    model, which resets with the design, still predicts every read."""
    bench = await start(dut)
    rng = bench.rng
    names = list(RW_FIELDS) + CREDITS + COUNTERS + ["IRQ_STATUS"]
    for round_index in range(6):
        for _ in range(rng.randrange(5, 30)):
            name = rng.choice(names)
            bench.apb.write_nowait(bench.offsets[name], rng.getrandbits(32))
            bench.apb.read_nowait(bench.offsets[rng.choice(REGISTERS)])
            if rng.randrange(4) == 0:
                bench.apb.read_nowait(0x0B0 + 4 * rng.randrange(20), error_expected=True)
        events = cocotb.start_soon(bench.pulse("events", rng.getrandbits(12), rng.randrange(20, 60)))
        await ClockCycles(dut.clk, rng.randrange(3, 40))
        # Reset starts at a rising edge; the master waits out the reset
        # with its transfer held, as pready is low.
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, rng.randrange(1, 4))
        dut.rst_n.value = 1
        await events
        await bench.apb.wait()
        dut._log.info("round %d: %d reads checked so far", round_index, bench.checked_reads)
    for name in REGISTERS:
        await bench.read(name)
    bench.assert_clean()
