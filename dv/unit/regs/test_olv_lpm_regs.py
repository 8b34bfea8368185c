"""Register file bench: olv_lpm_regs alone, driven through cocotbext-apb."""

import os
import random
import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

HEADER = Path(__file__).resolve().parents[3] / "sw" / "olv_lpm_regs.h"
CLOCK_NS = 4

# Reset values and read masks of the register map, typed in from the
# interface specification, section Registers. None marks a value that
# depends on the status inputs and is checked separately.
SPEC_RESET = {
    "ID": 0x4F4C0100,
    "CTRL": 0x00000030,
    "CMD": 0x00000000,
    "IRQ_STATUS": 0x00000000,
    "IRQ_ENABLE": 0x00000000,
    "L0S_IDLE": 320,
    "L1_IDLE": 32000,
    "L0S_EXIT": (256 << 16) | 16,
    "TRAIN_TIMEOUT": (4096 << 16) | 4096,
    "TRAIN_CFG": 4,
    "WIDTH_TIMEOUT": (3 << 12) | 256,
    "UPSHIFT_TIMEOUT": 4096,
    "MARKER_DEADLINE": 20480,
    "L1_HS_TIMEOUT": 1024,
    "CNT_DROP": 0,
    "CNT_REJECT": 0,
    "CNT_RETRAIN": 0,
    "CNT_WIDTH_FAIL": 0,
    "RES_X8": 0,
    "RES_X4": 0,
    "RES_X2": 0,
    "RES_L0S": 0,
    "RES_L1": 0,
    "RES_TRAIN": 0,
}

# writable bits of the RW registers
SPEC_RW_MASK = {
    "CTRL": 0x0000003F,
    "IRQ_ENABLE": 0x000003FF,
    "L0S_IDLE": 0x00000FFF,
    "L1_IDLE": 0x0007FFFF,
    "L0S_EXIT": 0x0FFF00FF,
    "TRAIN_TIMEOUT": 0xFFFFFFFF,
    "TRAIN_CFG": 0x0000000F,
    "WIDTH_TIMEOUT": 0x00007FFF,
    "UPSHIFT_TIMEOUT": 0x0000FFFF,
    "MARKER_DEADLINE": 0x0000FFFF,
    "L1_HS_TIMEOUT": 0x0000FFFF,
}

ERROR_COUNTERS = {
    "CNT_DROP": "ev_drop",
    "CNT_REJECT": "ev_ctrl_reject",
    "CNT_RETRAIN": "ev_retrain",
    "CNT_WIDTH_FAIL": "ev_width_fail",
}

IRQ_EVENTS = [
    "ev_link_up",
    "ev_link_down",
    "ev_retrain",
    "ev_width_done",
    "ev_width_fail",
    "ev_marker_deadline",
    "ev_l1_enter",
    "ev_l1_exit",
    "ev_l1_abandon",
    "ev_drop",
]

# link states, widths and transmit L0s substates of the specification
LINK_DISABLED, LINK_TRAINING, LINK_L0, LINK_L1_ENTRY, LINK_L1, LINK_DOWN = range(6)
WIDTH_NONE, WIDTH_X2, WIDTH_X4, WIDTH_X8 = range(4)
TXS_L0, TXS_ENTRY, TXS_L0S, TXS_EXIT = range(4)

STATUS_INPUTS = [
    "sts_link_state",
    "sts_tx_width",
    "sts_rx_width",
    "sts_tx_l0s",
    "sts_rx_l0s",
    "sts_width_busy",
    "sts_width_result",
    "sts_rx_armed",
    "sts_peer_l0s_cap",
    "sts_peer_x2_cap",
    "sts_rx_lock",
    "sts_rx_eidle",
    "sts_tx_pstate",
    "sts_rx_pstate",
]

CFG_PULSES = ["cfg_target_write", "cfg_retrain_req", "cfg_wake_req"]


def parse_header():
    """Register offsets and reset values from the C header."""
    defines = {}
    for line in HEADER.read_text().splitlines():
        match = re.match(r"#define\s+OLV_LPM_(\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\b", line)
        if match:
            defines[match.group(1)] = int(match.group(2), 0)
    offsets = {name: defines[name] for name in SPEC_RESET}
    offsets["CAP"] = defines["CAP"]
    offsets["STATUS"] = defines["STATUS"]
    offsets["LANE_STATUS"] = defines["LANE_STATUS"]
    return defines, offsets


# top parameters of the shipped builds
BUILDS = {
    "default": {"HAS_L0S": 1, "HAS_X2": 1, "HAS_RESIDENCY": 1},
    "no_l0s": {"HAS_L0S": 0, "HAS_X2": 1, "HAS_RESIDENCY": 1},
    "no_x2": {"HAS_L0S": 1, "HAS_X2": 0, "HAS_RESIDENCY": 1},
    "no_residency": {"HAS_L0S": 1, "HAS_X2": 1, "HAS_RESIDENCY": 0},
}


def build_params():
    params = dict(BUILDS[os.environ.get("OLV_BUILD", "default")])
    params["LANE_W"] = int(os.environ.get("OLV_LANE_W", "320"))
    return params


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.defines, self.offsets = parse_header()
        self.params = build_params()
        self.rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")))
        self.apb = None

    def quiet_inputs(self):
        dut = self.dut
        for name in STATUS_INPUTS:
            getattr(dut, name).value = 0
        for name in IRQ_EVENTS + ["ev_ctrl_reject"]:
            getattr(dut, name).value = 0
        # every lane reports off until a test says otherwise
        dut.sts_tx_pstate.value = 0xFFFF
        dut.sts_rx_pstate.value = 0xFFFF

    async def start(self, reset_cycles=4):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        self.quiet_inputs()
        dut.rst_n.value = 0
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = 0
        dut.s_apb_paddr.value = 0
        dut.s_apb_pwdata.value = 0
        await ClockCycles(dut.clk, reset_cycles)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.clk)
        self.apb.return_int = True

    async def read(self, name_or_offset, error=False):
        offset = self.offset(name_or_offset)
        return await self.apb.read(offset, error_expected=error)

    async def write(self, name_or_offset, value, error=False):
        """Write and return after the clock edge that completes the access
        (the master itself returns half a cycle earlier)."""
        offset = self.offset(name_or_offset)
        await self.apb.write(offset, value, error_expected=error)
        await RisingEdge(self.dut.clk)

    def offset(self, name_or_offset):
        if isinstance(name_or_offset, str):
            return self.offsets[name_or_offset]
        return name_or_offset

    async def pulse_in_access_phase(self, offset, signal):
        """Raise an event input for exactly the access-phase cycle of the next
        write to offset, so that both meet at the same clock edge."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if (
                int(dut.s_apb_psel.value)
                and int(dut.s_apb_penable.value)
                and int(dut.s_apb_pwrite.value)
                and int(dut.s_apb_paddr.value) == offset
            ):
                signal.value = 1
                await RisingEdge(dut.clk)
                await FallingEdge(dut.clk)
                signal.value = 0
                return

    async def pulse(self, signal, cycles=1):
        await FallingEdge(self.dut.clk)
        signal.value = 1
        await ClockCycles(self.dut.clk, cycles)
        await FallingEdge(self.dut.clk)
        signal.value = 0


def expected_cap(params):
    return (
        (params["LANE_W"] & 0xFFF) << 16
        | (1 if params["HAS_RESIDENCY"] else 0) << 2
        | (1 if params["HAS_X2"] else 0) << 1
        | (1 if params["HAS_L0S"] else 0)
    )


@cocotb.test()
async def reset_values(dut):
    """Every register reads its reset value at the header's offset."""
    bench = Bench(dut)
    await bench.start()
    defines = bench.defines
    for name, value in SPEC_RESET.items():
        got = await bench.read(name)
        assert got == value, f"{name} reads {got:#010x}, expected {value:#010x}"
        header_reset = defines.get(name + "_RESET")
        assert header_reset == value, f"header {name}_RESET {header_reset} differs from the spec"
    got = await bench.read("CAP")
    assert got == expected_cap(bench.params), f"CAP reads {got:#010x}"
    # status with every input quiet: all lanes off, nothing locked
    assert await bench.read("STATUS") == 0
    assert await bench.read("LANE_STATUS") == 0


@cocotb.test()
async def header_offsets(dut):
    """The header's offsets follow the register map of the specification."""
    bench = Bench(dut)
    spec = {
        "ID": 0x000,
        "CAP": 0x004,
        "CTRL": 0x008,
        "CMD": 0x00C,
        "STATUS": 0x010,
        "LANE_STATUS": 0x014,
        "IRQ_STATUS": 0x018,
        "IRQ_ENABLE": 0x01C,
        "L0S_IDLE": 0x020,
        "L1_IDLE": 0x024,
        "L0S_EXIT": 0x028,
        "TRAIN_TIMEOUT": 0x02C,
        "TRAIN_CFG": 0x030,
        "WIDTH_TIMEOUT": 0x034,
        "UPSHIFT_TIMEOUT": 0x038,
        "MARKER_DEADLINE": 0x03C,
        "L1_HS_TIMEOUT": 0x040,
        "CNT_DROP": 0x080,
        "CNT_REJECT": 0x084,
        "CNT_RETRAIN": 0x088,
        "CNT_WIDTH_FAIL": 0x08C,
        "RES_X8": 0x0A0,
        "RES_X4": 0x0A4,
        "RES_X2": 0x0A8,
        "RES_L0S": 0x0AC,
        "RES_L1": 0x0B0,
        "RES_TRAIN": 0x0B4,
    }
    assert bench.offsets == spec


@cocotb.test()
async def read_write_fields(dut):
    """RW registers keep their writable bits, and reserved bits read zero."""
    bench = Bench(dut)
    await bench.start()
    for name, mask in SPEC_RW_MASK.items():
        for value in (0xFFFFFFFF, 0x00000000, bench.rng.getrandbits(32)):
            await bench.write(name, value)
            got = await bench.read(name)
            assert got == value & mask, f"{name} wrote {value:#x}, reads {got:#x}"
    # read-only words ignore writes
    await bench.write("ID", 0)
    assert await bench.read("ID") == SPEC_RESET["ID"]
    await bench.write("CAP", 0)
    assert await bench.read("CAP") == expected_cap(bench.params)


@cocotb.test()
async def config_outputs(dut):
    """Configuration fields reach their ports."""
    bench = Bench(dut)
    await bench.start()
    await bench.write("CTRL", 0x1F)
    await ReadOnly()
    assert int(dut.cfg_enable.value) == 1
    assert int(dut.cfg_l0s_en.value) == 1
    assert int(dut.cfg_l1_en.value) == 1
    assert int(dut.cfg_tie_break.value) == 1
    assert int(dut.cfg_target_width.value) == 1
    await bench.write("L0S_IDLE", 0xABC)
    await bench.write("L1_IDLE", 0x7ABCD)
    await bench.write("L0S_EXIT", 0x0DEF0042)
    await bench.write("TRAIN_TIMEOUT", 0x12345678)
    await bench.write("TRAIN_CFG", 0x9)
    await bench.write("WIDTH_TIMEOUT", 0x5ABC)
    await bench.write("UPSHIFT_TIMEOUT", 0xCAFE)
    await bench.write("MARKER_DEADLINE", 0xBEEF)
    await bench.write("L1_HS_TIMEOUT", 0x0F0F)
    await ReadOnly()
    assert int(dut.cfg_l0s_idle.value) == 0xABC
    assert int(dut.cfg_l1_idle.value) == 0x7ABCD
    assert int(dut.cfg_fts_count.value) == 0x42
    assert int(dut.cfg_l0s_exit_timeout.value) == 0xDEF
    assert int(dut.cfg_lock_timeout.value) == 0x5678
    assert int(dut.cfg_cfg_timeout.value) == 0x1234
    assert int(dut.cfg_cfg_count.value) == 0x9
    assert int(dut.cfg_resp_timeout.value) == 0xABC
    assert int(dut.cfg_retry_count.value) == 0x5
    assert int(dut.cfg_upshift_timeout.value) == 0xCAFE
    assert int(dut.cfg_marker_deadline.value) == 0xBEEF
    assert int(dut.cfg_l1_hs_timeout.value) == 0x0F0F


@cocotb.test()
async def unmapped_address(dut):
    """PSLVERR on unmapped words; such a write changes nothing and a read
    returns zero. Mapped words never raise it."""
    bench = Bench(dut)
    await bench.start()
    mapped = set(bench.offsets.values())
    holes = [0x044, 0x048, 0x07C, 0x090, 0x09C, 0x0B8, 0x0BC, 0x100, 0x800, 0xFFC]
    holes += [bench.rng.randrange(0, 0x1000) & ~3 for _ in range(20)]
    holes = [offset for offset in holes if offset not in mapped]
    before = {name: await bench.read(name) for name in SPEC_RW_MASK}
    for offset in holes:
        await bench.write(offset, 0xFFFFFFFF, error=True)
        got = await bench.read(offset, error=True)
        assert got == 0, f"unmapped {offset:#x} reads {got:#x}"
    for name, value in before.items():
        assert await bench.read(name) == value, f"{name} changed by an unmapped write"
    # byte address bits 1:0 are ignored
    assert await bench.read(bench.offsets["ID"] | 3) == SPEC_RESET["ID"]
    for offset in sorted(mapped):
        await bench.read(offset, error=False)


@cocotb.test()
async def irq_w1c_and_event(dut):
    """W1C clears only the written bits, a new event beats a clear in the same
    cycle, and irq is the OR of enabled status bits."""
    bench = Bench(dut)
    await bench.start()
    offset = bench.offsets["IRQ_STATUS"]
    for bit, name in enumerate(IRQ_EVENTS):
        signal = getattr(dut, name)
        await bench.pulse(signal)
        await ClockCycles(dut.clk, 1)
        assert (await bench.read("IRQ_STATUS")) >> bit & 1, f"{name} did not set bit {bit}"
    assert await bench.read("IRQ_STATUS") == 0x3FF
    assert int(dut.irq.value) == 0

    # clear of one bit meets its own event: the bit stays set
    for bit, name in enumerate(IRQ_EVENTS):
        signal = getattr(dut, name)
        watcher = cocotb.start_soon(bench.pulse_in_access_phase(offset, signal))
        await bench.write("IRQ_STATUS", 1 << bit)
        await watcher
        got = await bench.read("IRQ_STATUS")
        assert got >> bit & 1, f"bit {bit} lost against its own event"

    # a plain clear
    await bench.write("IRQ_STATUS", 0x155)
    assert await bench.read("IRQ_STATUS") == 0x2AA
    await bench.write("IRQ_STATUS", 0x3FF)
    assert await bench.read("IRQ_STATUS") == 0

    # enable and output
    await bench.pulse(dut.ev_l1_enter)
    await ClockCycles(dut.clk, 1)
    assert int(dut.irq.value) == 0
    await bench.write("IRQ_ENABLE", 1 << 5)
    await ReadOnly()
    assert int(dut.irq.value) == 0
    await bench.write("IRQ_ENABLE", 1 << 6)
    await ReadOnly()
    assert int(dut.irq.value) == 1
    await bench.write("IRQ_STATUS", 1 << 6)
    await ReadOnly()
    assert int(dut.irq.value) == 0
    await RisingEdge(dut.clk)


@cocotb.test()
async def error_counters(dut):
    """Counters count, saturate at 0xFFFF, clear on any write, and a clear
    meeting an increment leaves one."""
    bench = Bench(dut)
    await bench.start()
    for name, event in ERROR_COUNTERS.items():
        signal = getattr(dut, event)
        offset = bench.offsets[name]
        count = bench.rng.randrange(1, 20)
        await bench.pulse(signal, count)
        await ClockCycles(dut.clk, 1)
        assert await bench.read(name) == count, f"{name} after {count} events"

        watcher = cocotb.start_soon(bench.pulse_in_access_phase(offset, signal))
        await bench.write(name, bench.rng.getrandbits(32))
        await watcher
        assert await bench.read(name) == 1, f"{name} clear against increment"

        await bench.write(name, 0)
        assert await bench.read(name) == 0, f"{name} not cleared"

    # saturation, with every counter counting at once
    for event in ERROR_COUNTERS.values():
        getattr(dut, event).value = 1
    await ClockCycles(dut.clk, 0x10000 + 5)
    for event in ERROR_COUNTERS.values():
        getattr(dut, event).value = 0
    for name in ERROR_COUNTERS:
        assert await bench.read(name) == 0xFFFF, f"{name} did not saturate"
    for name in ERROR_COUNTERS:
        await bench.write(name, 1)
        assert await bench.read(name) == 0


@cocotb.test()
async def command_pulses(dut):
    """CMD bits and CTRL writes give one-cycle pulses, and CMD reads zero."""
    bench = Bench(dut)
    await bench.start()
    seen = {name: [] for name in CFG_PULSES}
    cycle = 0
    running = True

    async def watch():
        nonlocal cycle
        while running:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle += 1
            for name in CFG_PULSES:
                if int(getattr(dut, name).value):
                    seen[name].append(cycle)

    watcher = cocotb.start_soon(watch())
    await bench.write("CMD", 0x1)
    await bench.write("CMD", 0x2)
    await bench.write("CMD", 0x3)
    await bench.write("CMD", 0x0)
    # every CTRL write pulses cfg_target_write, even with the same value
    await bench.write("CTRL", 0x30)
    await bench.write("CTRL", 0x30)
    await bench.write("CTRL", 0x21)
    await ClockCycles(dut.clk, 3)
    running = False
    await watcher
    assert await bench.read("CMD") == 0

    def runs(cycles):
        """Lengths of runs of consecutive cycles."""
        lengths = []
        for index, value in enumerate(cycles):
            if index and value == cycles[index - 1] + 1:
                lengths[-1] += 1
            else:
                lengths.append(1)
        return lengths

    assert runs(seen["cfg_retrain_req"]) == [1, 1], seen
    assert runs(seen["cfg_wake_req"]) == [1, 1], seen
    assert runs(seen["cfg_target_write"]) == [1, 1, 1], seen
    assert int(dut.cfg_target_width.value) == 2
    assert int(dut.cfg_enable.value) == 1


@cocotb.test()
async def status_inputs(dut):
    """STATUS and LANE_STATUS show the status inputs."""
    bench = Bench(dut)
    await bench.start()
    for _ in range(20):
        fields = {
            "sts_link_state": bench.rng.randrange(6),
            "sts_tx_width": bench.rng.randrange(4),
            "sts_rx_width": bench.rng.randrange(4),
            "sts_tx_l0s": bench.rng.randrange(4),
            "sts_rx_l0s": bench.rng.randrange(2),
            "sts_width_busy": bench.rng.randrange(2),
            "sts_rx_armed": bench.rng.randrange(2),
            "sts_peer_l0s_cap": bench.rng.randrange(2),
            "sts_peer_x2_cap": bench.rng.randrange(2),
            "sts_width_result": bench.rng.randrange(6),
            "sts_rx_lock": bench.rng.getrandbits(8),
            "sts_rx_eidle": bench.rng.getrandbits(8),
            "sts_tx_pstate": bench.rng.getrandbits(16),
            "sts_rx_pstate": bench.rng.getrandbits(16),
        }
        for name, value in fields.items():
            getattr(dut, name).value = value
        await RisingEdge(dut.clk)
        status = (
            fields["sts_link_state"]
            | fields["sts_tx_width"] << 4
            | fields["sts_rx_width"] << 6
            | fields["sts_tx_l0s"] << 8
            | fields["sts_rx_l0s"] << 10
            | fields["sts_width_busy"] << 11
            | fields["sts_rx_armed"] << 12
            | fields["sts_peer_l0s_cap"] << 13
            | fields["sts_peer_x2_cap"] << 14
            | fields["sts_width_result"] << 16
        )
        tx_p0 = sum(1 << lane for lane in range(8) if (fields["sts_tx_pstate"] >> 2 * lane) & 3 == 0)
        rx_p0 = sum(1 << lane for lane in range(8) if (fields["sts_rx_pstate"] >> 2 * lane) & 3 == 0)
        lane_status = fields["sts_rx_lock"] | fields["sts_rx_eidle"] << 8 | tx_p0 << 16 | rx_p0 << 24
        assert await bench.read("STATUS") == status
        assert await bench.read("LANE_STATUS") == lane_status


@cocotb.test()
async def residency_counters(dut):
    """Each residency counter counts the cycles of its own state, wraps at
    32 bits, and a clear meeting a count leaves one. A build without the
    counters reads zero."""
    bench = Bench(dut)
    await bench.start()
    built = bench.params["HAS_RESIDENCY"] != 0
    # (link state, transmit width, transmit L0s substate) -> counter
    cases = [
        ((LINK_L0, WIDTH_X8, TXS_L0), "RES_X8"),
        ((LINK_L0, WIDTH_X4, TXS_ENTRY), "RES_X4"),
        ((LINK_L0, WIDTH_X2, TXS_EXIT), "RES_X2"),
        ((LINK_L0, WIDTH_X4, TXS_L0S), "RES_L0S"),
        ((LINK_L1, WIDTH_X8, TXS_L0), "RES_L1"),
        ((LINK_TRAINING, WIDTH_X8, TXS_L0), "RES_TRAIN"),
        ((LINK_DISABLED, WIDTH_X8, TXS_L0), None),
        ((LINK_L1_ENTRY, WIDTH_X8, TXS_L0), None),
        ((LINK_DOWN, WIDTH_X8, TXS_L0), None),
        ((LINK_L0, WIDTH_NONE, TXS_L0), None),
    ]
    names = ["RES_X8", "RES_X4", "RES_X2", "RES_L0S", "RES_L1", "RES_TRAIN"]
    expected = {name: 0 for name in names}

    async def hold(state, cycles):
        link, width, l0s = state
        await FallingEdge(dut.clk)
        dut.sts_link_state.value = link
        dut.sts_tx_width.value = width
        dut.sts_tx_l0s.value = l0s
        await ClockCycles(dut.clk, cycles)
        await FallingEdge(dut.clk)
        dut.sts_link_state.value = LINK_DISABLED

    for _ in range(2):
        for state, name in bench.rng.sample(cases, len(cases)):
            cycles = bench.rng.randrange(1, 40)
            await hold(state, cycles)
            if name and built:
                expected[name] += cycles
    for name in names:
        got = await bench.read(name)
        assert got == expected[name], f"{name} reads {got}, expected {expected[name]}"

    # clear against a count in the same cycle
    for state, name in cases[:6]:
        link, width, l0s = state
        dut.sts_link_state.value = link
        dut.sts_tx_width.value = width
        dut.sts_tx_l0s.value = l0s
        await bench.write(name, 0)
        dut.sts_link_state.value = LINK_DISABLED
        got = await bench.read(name)
        assert got == (1 if built else 0), f"{name} clear against a count reads {got}"
        await bench.write(name, 0)
        assert await bench.read(name) == 0

    # wrap, reached by forcing the stored count near the top
    if built:
        counter = dut.u_counters.g_residency.g_count[0].count_reg
        dut.sts_link_state.value = LINK_DISABLED
        await FallingEdge(dut.clk)
        counter.value = 0xFFFFFFFD
        await hold((LINK_L0, WIDTH_X8, TXS_L0), 5)
        assert await bench.read("RES_X8") == 2


@cocotb.test()
async def access_after_reset(dut):
    """pready is low during reset and high in the access phase of an access
    in the first cycle after reset, which completes."""
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    bench = Bench(dut)
    bench.quiet_inputs()
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = 0
    dut.s_apb_paddr.value = 0
    dut.s_apb_pwdata.value = 0
    dut.rst_n.value = 0

    for _ in range(2):
        # an access attempted during reset is never ready
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        dut.s_apb_psel.value = 1
        dut.s_apb_pwrite.value = 1
        dut.s_apb_paddr.value = bench.offsets["L0S_IDLE"]
        dut.s_apb_pwdata.value = 0x123
        await FallingEdge(dut.clk)
        dut.s_apb_penable.value = 1
        for _ in range(4):
            await FallingEdge(dut.clk)
            assert int(dut.s_apb_pready.value) == 0, "pready high during reset"
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0

        # setup phase in the last reset cycle, access phase in the first
        # cycle after reset
        await FallingEdge(dut.clk)
        dut.s_apb_psel.value = 1
        dut.s_apb_pwrite.value = 1
        dut.s_apb_paddr.value = bench.offsets["L0S_IDLE"]
        dut.s_apb_pwdata.value = 0x5A5
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        dut.s_apb_penable.value = 1
        await ReadOnly()
        assert int(dut.s_apb_pready.value) == 1, "pready low in the first cycle after reset"
        assert int(dut.s_apb_pslverr.value) == 0
        await FallingEdge(dut.clk)
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0
        assert int(dut.cfg_l0s_idle.value) == 0x5A5, "write in the first cycle after reset lost"

        # a read in the first cycle after reset
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        assert int(dut.cfg_l0s_idle.value) == SPEC_RESET["L0S_IDLE"]
        dut.s_apb_psel.value = 1
        dut.s_apb_pwrite.value = 0
        dut.s_apb_paddr.value = bench.offsets["L0S_IDLE"]
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        dut.s_apb_penable.value = 1
        await ReadOnly()
        assert int(dut.s_apb_pready.value) == 1
        assert int(dut.s_apb_prdata.value) == SPEC_RESET["L0S_IDLE"]
        await FallingEdge(dut.clk)
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0
        dut.rst_n.value = 0


@cocotb.test()
async def reset_in_use(dut):
    """A reset after use brings every register back to its reset value and
    drops the outputs."""
    bench = Bench(dut)
    await bench.start()
    for name, mask in SPEC_RW_MASK.items():
        await bench.write(name, bench.rng.getrandbits(32) & mask)
    await bench.pulse(dut.ev_drop, 3)
    await bench.write("IRQ_ENABLE", 0x3FF)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.irq.value) == 0
    assert int(dut.s_apb_pready.value) == 0
    assert int(dut.cfg_enable.value) == 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    for name, value in SPEC_RESET.items():
        assert await bench.read(name) == value, f"{name} after reset"
