"""Receive check bench: olv_rpl_rx alone with hand-built flits."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

SEED = int(os.environ.get("OLV_SEED", "1"))
BUILD = os.environ.get("OLV_BUILD", "rpl")
NUM_VC = {"rpl_vc1": 1, "rpl_vc4": 4}.get(BUILD, 2)
CLOCK_NS = 4

CHECKED_BYTES = 316
PAYLOAD_LO = 64
PAYLOAD_W = 2464
CRC_LO = 2528

DISABLED, INIT, RUNNING = 0, 1, 2
T_NONE, T_DATA, T_ACK, T_INIT = 0, 1, 2, 3


def crc32c_table():
    table = []
    for byte in range(256):
        value = byte
        for _ in range(8):
            value = (value >> 1) ^ (0x82F63B78 if value & 1 else 0)
        table.append(value)
    return table


TABLE = crc32c_table()


def crc32c(data):
    value = 0xFFFFFFFF
    for byte in data:
        value = (value >> 8) ^ TABLE[(value ^ byte) & 0xFF]
    return value ^ 0xFFFFFFFF


def seal(body):
    """Flit from bits 2,527:0, with its CRC."""
    return body | (crc32c(body.to_bytes(CHECKED_BYTES, "little")) << CRC_LO)


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def make_header(rng, flit_type):
    header = rng.getrandbits(64) & ~0x3
    return header | flit_type


def expected(flit, valid, ready, inputs):
    """Outputs of the receive check, from the flit and the look-ups."""
    header = flit & ((1 << 64) - 1)
    body = flit & ((1 << CRC_LO) - 1)
    crc_ok = crc32c(body.to_bytes(CHECKED_BYTES, "little")) == (flit >> CRC_LO)
    state = inputs["state"]
    enable = inputs["rx_enable"]
    taken = valid and ready and state != DISABLED
    kind = header & 3
    good = taken and crc_ok
    vc = field(header, 54, 2)
    slot = field(header, 56, 8)
    sizes = [field(inputs["local_size"], 9 * v, 9) for v in range(NUM_VC)]
    valid_place = vc < NUM_VC and slot < sizes[vc]
    data = good and enable and kind == T_DATA
    write = data and valid_place and inputs["seq_new"] and not inputs["slot_busy"]
    dup = data and valid_place and bool(inputs["seq_dup"])
    ack_flit = good and enable and kind == T_ACK
    hdr_ok = write or dup or ack_flit
    ev_crc = taken and not crc_ok
    ev_drop = bool(inputs["ll_rx_drop"]) and state != DISABLED
    out = {
        "rx_write": write,
        "rx_dup": dup,
        "rx_ack_flit": ack_flit,
        "rx_hdr_ok": hdr_ok,
        "rx_init": good and kind == T_INIT,
        "ev_crc": ev_crc,
        "ev_drop": ev_drop,
        "rx_bad": enable and (ev_crc or ev_drop),
        "ev_proto": (data and not write and not dup) or (good and kind == T_NONE),
        "ev_nak_rx": hdr_ok and bool(field(header, 22, 1)),
        "rx_seq": field(header, 2, 10),
        "rx_vc": vc,
        "rx_slot": slot,
        "rx_ack": field(header, 12, 10),
        "rx_nak_valid": field(header, 22, 1),
        "rx_nak_seq": field(header, 23, 10),
        "rx_nak_len": field(header, 33, 8),
        "rx_credit_valid": field(header, 41, 1),
        "rx_credit_vc": field(header, 42, 2),
        "rx_credit_count": field(header, 44, 9),
        "rx_refresh": field(header, 53, 1),
        "rx_init_seen": field(header, 2, 1),
        "rx_init_credit": field(header, 3, 9 * NUM_VC),
        "rx_payload": field(flit, PAYLOAD_LO, PAYLOAD_W),
    }
    return {name: int(value) for name, value in out.items()}


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.counts = {}
        self.cycle = 0

    def count(self, name):
        self.counts[name] = self.counts.get(name, 0) + 1

    async def cycle_with(self, rst_n, valid, flit, inputs, ready, check=True):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = rst_n
        dut.s_flit_valid.value = valid
        dut.s_flit_data.value = flit
        for name, value in inputs.items():
            getattr(dut, name).value = value
        await ReadOnly()
        self.cycle += 1
        if not check:
            return
        assert int(dut.s_flit_ready.value) == ready, "cycle %d: s_flit_ready %d, expected %d" % (
            self.cycle, int(dut.s_flit_ready.value), ready)
        want = expected(flit, valid, ready, inputs)
        for name, value in want.items():
            got = int(getattr(dut, name).value)
            assert got == value, "cycle %d: %s is %#x, expected %#x (inputs %s, header %#x)" % (
                self.cycle, name, got, value, inputs, flit & ((1 << 64) - 1))
        for name in ("rx_write", "rx_dup", "rx_ack_flit", "rx_init", "ev_crc", "ev_drop", "ev_proto",
                     "rx_bad", "ev_nak_rx"):
            if want[name]:
                self.count(name)


def random_flit(rng, sizes):
    """A flit of a random type, mostly with a VC and slot that fit, and
    sometimes corrupt in one bit of the header, payload or CRC."""
    kind = rng.choice((T_DATA, T_DATA, T_DATA, T_ACK, T_INIT, T_NONE))
    header = make_header(rng, kind)
    if kind == T_DATA and rng.random() < 0.8:
        vc = rng.randrange(NUM_VC)
        header = (header & ~(3 << 54)) | (vc << 54)
        if sizes[vc]:
            slot = rng.randrange(sizes[vc])
            if rng.random() < 0.1:
                slot = min(255, sizes[vc] - 1 + rng.randint(0, 1))
            header = (header & ~(0xFF << 56)) | (slot << 56)
    flit = seal(header | (rng.getrandbits(PAYLOAD_W) << PAYLOAD_LO))
    if rng.random() < 0.15:
        flit ^= 1 << rng.choice((rng.randrange(64), rng.randrange(2560), rng.randrange(CRC_LO, 2560)))
    return flit


def random_sizes(rng):
    sizes = [rng.choice((0, 1, 16, 64, 100, 128, 256)) for _ in range(NUM_VC)]
    return sizes, sum(size << (9 * vc) for vc, size in enumerate(sizes))


@cocotb.test()
async def random_flits(dut):
    """Random flits in every state, with random look-up answers, drop pulses
    and a reset in mid-traffic."""
    rng = random.Random("rx:%d:%s" % (SEED, BUILD))
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    bench = Bench(dut, rng)
    sizes, packed = random_sizes(rng)
    reset_at = rng.randrange(800, 1200)
    ready = 0
    cycles = 2400
    for cycle in range(cycles):
        # reset at the start and once in mid-traffic
        in_reset = cycle < 3 or reset_at <= cycle < reset_at + 2
        if cycle % 200 == 0:
            sizes, packed = random_sizes(rng)
        state = rng.choice((DISABLED, INIT, RUNNING, RUNNING))
        inputs = {
            "state": state,
            "rx_enable": int(state == RUNNING or (state == INIT and rng.random() < 0.5)),
            "local_size": packed,
            "seq_new": 0,
            "seq_dup": 0,
            "slot_busy": int(rng.random() < 0.2),
            "ll_rx_drop": int(rng.random() < 0.05),
        }
        lookup = rng.random()
        if lookup < 0.6:
            inputs["seq_new"] = 1
        elif lookup < 0.8:
            inputs["seq_dup"] = 1
        valid = int(rng.random() < 0.85)
        flit = random_flit(rng, sizes)
        # the first cycle comes before any clock edge
        await bench.cycle_with(int(not in_reset), valid, flit, inputs, ready, check=cycle > 0)
        # ready rises in the second cycle after reset ends
        ready = int(not in_reset)
    dut._log.info("strobe counts: %s", bench.counts)
    for name in ("rx_write", "rx_dup", "rx_ack_flit", "rx_init", "ev_crc", "ev_drop", "ev_proto",
                 "rx_bad", "ev_nak_rx"):
        assert bench.counts.get(name, 0) >= 10, "too few %s" % name


@cocotb.test()
async def known_vector(dut):
    """The all-zero flit carries the CRC 0x8AC54191 of the specification."""
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    bench = Bench(dut, random.Random(SEED))
    assert crc32c(bytes(CHECKED_BYTES)) == 0x8AC54191
    inputs = {"state": RUNNING, "rx_enable": 1, "local_size": 0, "seq_new": 0, "seq_dup": 0,
              "slot_busy": 0, "ll_rx_drop": 0}
    await bench.cycle_with(0, 0, 0, inputs, 0, check=False)
    for rst_n, ready in ((0, 0), (1, 0)):
        await bench.cycle_with(rst_n, 0, 0, inputs, ready)
    # type 0 with a good CRC is a protocol error, with a bad one a CRC error
    await bench.cycle_with(1, 1, 0x8AC54191 << CRC_LO, inputs, 1)
    assert int(dut.ev_proto.value) == 1 and int(dut.ev_crc.value) == 0
    await bench.cycle_with(1, 1, 0x8AC54190 << CRC_LO, inputs, 1)
    assert int(dut.ev_crc.value) == 1 and int(dut.rx_bad.value) == 1
