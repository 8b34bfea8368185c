"""Sequence tracker bench: olv_rpl_seq alone against the Python model."""

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from seq_model import SEQ_SPACE, WINDOW, SeqModel

SEED = int(os.environ.get("OLV_SEED", "1"))
BUILD = os.environ.get("OLV_BUILD", "rpl")
CLOCK_NS = 4

# sender windows of the build (its REPLAY_DEPTH, and the receive window)
SENDER_WINDOWS = (32,) if BUILD == "rpl_small" else (128, WINDOW)

INPUTS = ("rst_n", "flush", "ll_link_up", "cfg_nak_timeout", "rx_seq", "rx_write", "rx_ack_flit",
          "rx_bad", "tx_nak_sent")


def quiet_inputs():
    return {
        "rst_n": 1,
        "flush": 0,
        "ll_link_up": 1,
        "cfg_nak_timeout": 32,
        "rx_seq": 0,
        "rx_write": 0,
        "rx_ack_flit": 0,
        "rx_bad": 0,
        "tx_nak_sent": 0,
    }


class Bench:
    """Drives one cycle at a time and compares every output with the model."""

    def __init__(self, dut):
        self.dut = dut
        self.model = SeqModel()
        self.cycle = 0
        self.counts = {
            "gap": 0, "max_gap": 0, "coalesce": 0, "timeout": 0, "catch_up": 0, "wrap": 0,
            "dup": 0, "new": 0, "outside": 0, "nak_sent": 0, "reset": 0, "flush": 0,
        }
        self.last_advance = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start())
        # the first edge in reset puts the design into the model's state
        await FallingEdge(self.dut.clk)
        for name, value in dict(quiet_inputs(), rst_n=0).items():
            getattr(self.dut, name).value = value
        for _ in range(2):
            await self.cycle_with(dict(quiet_inputs(), rst_n=0))

    async def cycle_with(self, inputs):
        await FallingEdge(self.dut.clk)
        for name in INPUTS:
            getattr(self.dut, name).value = inputs[name]
        await ReadOnly()
        expected = self.model.outputs(inputs)
        for name in ("seq_ack", "nak_valid", "seq_new", "seq_dup", "ev_nak_timeout"):
            got = int(getattr(self.dut, name).value)
            assert got == expected[name], "cycle %d: %s is %d, model %d (inputs %s)" % (
                self.cycle, name, got, expected[name], inputs)
        if expected["nak_valid"]:
            for name in ("nak_seq", "nak_len"):
                got = int(getattr(self.dut, name).value)
                assert got == expected[name], "cycle %d: %s is %d, model %d" % (
                    self.cycle, name, got, expected[name])
        if expected["seq_new"]:
            self.counts["new"] += 1
        elif expected["seq_dup"]:
            self.counts["dup"] += 1
        else:
            self.counts["outside"] += 1
        seen = self.model.step(inputs)
        if inputs["rx_write"] or inputs["rx_ack_flit"]:
            self.counts["gap"] += int(seen["gap"] > 0)
            self.counts["max_gap"] = max(self.counts["max_gap"], seen["gap"])
        self.counts["coalesce"] += seen["coalesce"]
        self.counts["timeout"] += seen["timeout"]
        self.counts["wrap"] += seen["wrap"]
        if self.last_advance == 8 and seen["advance"] > 0:
            self.counts["catch_up"] += 1
        self.last_advance = seen["advance"]
        self.cycle += 1
        return expected


class Peer:
    """Sender side: numbers its DATA flits, sends ACK flits with its next
    number, replays what the bench's NAKs name, and loses, corrupts or drops
    flits on a channel of fixed latency that delivers in order."""

    def __init__(self, rng):
        self.rng = rng
        self.phase()
        self.clear()

    def clear(self):
        self.next_seq = 0
        self.channel = deque()
        self.replays = deque()
        self.naks = deque()
        self.burst = 0
        self.stall = 0

    def phase(self):
        rng = self.rng
        self.window = rng.choice(SENDER_WINDOWS)
        self.latency = rng.choice((1, 2, 5, 12, 30))
        self.p_send = rng.choice((0.5, 0.8, 1.0))
        self.p_ack = rng.choice((0.02, 0.1))
        self.p_lose = rng.choice((0.0, 0.02, 0.1, 0.3))
        self.p_bad = rng.choice((0.0, 0.02, 0.1))
        self.p_burst = rng.choice((0.0, 0.002, 0.01))
        self.p_chaos = rng.choice((0.0, 0.0, 0.05, 0.3))
        self.p_nak_send = rng.choice((0.1, 0.5, 1.0))
        self.p_down = rng.choice((0.0, 0.005))
        self.timeout = rng.choice((0, 1, 5, 20, 60, 150))

    def send(self, ack):
        """What the sender puts on the wire this cycle, unwrapped."""
        while self.replays and self.replays[0] < ack:
            self.replays.popleft()
        if self.replays:
            return ("data", self.replays.popleft())
        if self.next_seq - ack < self.window and self.rng.random() < self.p_send:
            self.next_seq += 1
            return ("data", self.next_seq - 1)
        if self.rng.random() < self.p_ack:
            return ("ack", self.next_seq)
        return None

    def fate(self):
        if self.burst:
            self.burst -= 1
            return "lost"
        if self.rng.random() < self.p_burst:
            self.burst = self.rng.randint(1, 254)
            return "lost"
        draw = self.rng.random()
        if draw < self.p_lose:
            return "lost"
        if draw < self.p_lose + self.p_bad:
            return "bad"
        return "ok"

    def replay(self, start, end, ack):
        queued = set(self.replays)
        for number in range(max(start, ack), min(end, self.next_seq)):
            if number not in queued:
                self.replays.append(number)


async def run_traffic(bench, rng, cycles, resets):
    """Random traffic against the model, with flushes and mid-traffic resets
    at the given cycles."""
    peer = Peer(rng)
    model = bench.model
    down = 0
    idle_since = 0
    last_ack = 0
    for cycle in range(cycles):
        inputs = quiet_inputs()
        inputs["cfg_nak_timeout"] = peer.timeout
        if cycle % 600 == 599:
            peer.phase()

        # link down episodes stop the channel and the timer
        if down:
            down -= 1
        elif rng.random() < peer.p_down:
            down = rng.randint(5, 60)
        inputs["ll_link_up"] = int(down == 0)

        if cycle in resets or rng.random() < 0.0001:
            name = "rst_n" if cycle in resets else "flush"
            for _ in range(rng.randint(1, 3) if name == "rst_n" else 1):
                await bench.cycle_with(dict(quiet_inputs(), **{name: 0 if name == "rst_n" else 1}))
            bench.counts["reset" if name == "rst_n" else "flush"] += 1
            peer.clear()
            continue

        # sender and channel
        if inputs["ll_link_up"]:
            item = peer.send(model.ack)
            if item is not None:
                peer.channel.append([peer.latency, item, peer.fate()])
            for entry in peer.channel:
                entry[0] -= 1
        arrival = None
        if inputs["ll_link_up"] and peer.channel and peer.channel[0][0] <= 0:
            arrival = peer.channel.popleft()

        if arrival is not None:
            _, (kind, number), fate = arrival
            if fate == "bad":
                inputs["rx_bad"] = 1
                inputs["rx_seq"] = rng.randrange(SEQ_SPACE)
            elif fate == "ok":
                inputs["rx_seq"] = number % SEQ_SPACE
                if kind == "data":
                    inputs["rx_write"] = int(model.seq_new(number % SEQ_SPACE))
                else:
                    inputs["rx_ack_flit"] = 1
        elif rng.random() < peer.p_chaos:
            # any number at all, to reach every class of the look-up
            inputs["rx_seq"] = rng.randrange(SEQ_SPACE)
            if rng.random() < 0.5:
                inputs["rx_write"] = int(model.seq_new(inputs["rx_seq"]))
                if inputs["rx_write"]:
                    peer.next_seq = max(peer.next_seq, model.unwrap(inputs["rx_seq"]) + 1)
            else:
                inputs["rx_ack_flit"] = int(rng.random() < 0.3)
        if rng.random() < peer.p_bad / 4:
            inputs["rx_bad"] = 1

        # transmit side sends the pending NAK, which reaches the peer later
        if model.pending is not None and rng.random() < peer.p_nak_send:
            inputs["tx_nak_sent"] = 1
            peer.naks.append((cycle + peer.latency, model.pending))
            bench.counts["nak_sent"] += 1
        while peer.naks and peer.naks[0][0] <= cycle:
            _, (start, end) = peer.naks.popleft()
            peer.replay(start, end, model.ack)

        # the sender's replay timer
        if model.ack != last_ack or model.ack == peer.next_seq:
            idle_since = cycle
            last_ack = model.ack
        elif cycle - idle_since > 200 + 4 * peer.latency:
            peer.replay(model.ack, peer.next_seq, model.ack)
            idle_since = cycle

        await bench.cycle_with(inputs)


@cocotb.test()
async def random_traffic(dut):
    """Lost, corrupt, dropped, replayed and duplicated flits, ACK flits, link
    down, flushes and resets in mid-traffic, over many sequence wraps."""
    rng = random.Random("seq:%d:%s" % (SEED, BUILD))
    bench = Bench(dut)
    await bench.start()
    cycles = 24000
    resets = {rng.randrange(2000, 10000), rng.randrange(12000, 22000)}
    await run_traffic(bench, rng, cycles, resets)
    counts = bench.counts
    dut._log.info("scenario counts: %s", counts)
    assert counts["wrap"] >= 2, "too few sequence wraps"
    assert counts["max_gap"] >= 200, "no gap near the window size"
    assert counts["gap"] >= 50
    assert counts["coalesce"] >= 10
    assert counts["timeout"] >= 5
    assert counts["catch_up"] >= 5
    assert counts["dup"] >= 100 and counts["outside"] >= 100
    assert counts["nak_sent"] >= 50
    assert counts["reset"] == 2


@cocotb.test()
async def directed_cases(dut):
    """Short sequences with hand-written expected values, checked against the
    model as well."""
    bench = Bench(dut)
    await bench.start()

    async def drive(**changes):
        return await bench.cycle_with(dict(quiet_inputs(), **changes))

    async def idle(count, **changes):
        result = None
        for _ in range(count):
            result = await drive(**changes)
        return result

    # in order: the acknowledgement follows one cycle after each write
    for number in range(4):
        await drive(rx_seq=number, rx_write=1)
    out = await idle(2, cfg_nak_timeout=1000)
    assert out["seq_ack"] == 4 and not out["nak_valid"]

    # a gap of 3 after 4: NAK [4, 7), length field 2
    out = await drive(rx_seq=7, rx_write=1, cfg_nak_timeout=1000)
    out = await drive(cfg_nak_timeout=1000)
    assert out["nak_valid"] and out["nak_seq"] == 4 and out["nak_len"] == 2

    # a drop extends the range to [4, 9), start kept
    out = await drive(rx_bad=1, cfg_nak_timeout=1000)
    out = await drive(cfg_nak_timeout=1000)
    assert out["nak_seq"] == 4 and out["nak_len"] == 4

    # sending clears it, a gap opened in the same cycle stays
    out = await drive(tx_nak_sent=1, rx_seq=10, rx_write=1, cfg_nak_timeout=1000)
    out = await drive(cfg_nak_timeout=1000)
    assert out["nak_valid"] and out["nak_seq"] == 8 and out["nak_len"] == 1
    out = await drive(tx_nak_sent=1, cfg_nak_timeout=1000)
    out = await drive(cfg_nak_timeout=1000)
    assert not out["nak_valid"]

    # 4 to 6, 8 and 9 arrive (7 and 10 are in): the acknowledgement catches up
    # from 4 to 11, and the timer of the NAK of 8 stops on the way
    for number in (4, 5, 6, 8, 9):
        await drive(rx_seq=number, rx_write=1, cfg_nak_timeout=1000)
    out = await idle(3, cfg_nak_timeout=1000)
    assert out["seq_ack"] == 11 and not out["nak_valid"]

    # an ACK flit 255 past n, then the NAK timer repeats [a, n)
    out = await drive(rx_seq=11 + 255, rx_ack_flit=1, cfg_nak_timeout=20)
    out = await drive(cfg_nak_timeout=20)
    assert out["nak_seq"] == 11 and out["nak_len"] == 254
    await drive(tx_nak_sent=1, cfg_nak_timeout=20)
    fired = 0
    for _ in range(40):
        out = await drive(cfg_nak_timeout=20, ll_link_up=int(bench.cycle % 3 != 0))
        fired += out["ev_nak_timeout"]
    assert fired == 1
    out = await drive(cfg_nak_timeout=1000)
    assert out["nak_valid"] and out["nak_seq"] == 11 and out["nak_len"] == 254

    # look-ups: window, behind and outside
    out = await drive(rx_seq=11 + 256, cfg_nak_timeout=1000)
    assert not out["seq_new"] and not out["seq_dup"]
    out = await drive(rx_seq=11 - 1, cfg_nak_timeout=1000)
    assert out["seq_dup"]
    out = await drive(rx_seq=11 + 255, cfg_nak_timeout=1000)
    assert out["seq_new"]

    # fill the window in reverse, then watch it drain 8 a cycle past 1,023
    for number in range(11 + 255, 10, -1):
        await drive(rx_seq=number % SEQ_SPACE, rx_write=1, tx_nak_sent=int(number == 200),
                    cfg_nak_timeout=1000)
    out = await idle(40, cfg_nak_timeout=1000)
    assert out["seq_ack"] == 11 + 256

    # an ACK flit 257 past a is ignored, one 256 past opens the widest gap,
    # and a drop with n at the end of the window NAKs nothing
    out = await drive(rx_seq=(267 + 257) % SEQ_SPACE, rx_ack_flit=1, cfg_nak_timeout=1000)
    out = await drive(cfg_nak_timeout=1000)
    assert not out["nak_valid"]
    out = await drive(rx_seq=(267 + 256) % SEQ_SPACE, rx_ack_flit=1, cfg_nak_timeout=1000)
    out = await drive(tx_nak_sent=1, cfg_nak_timeout=1000)
    assert out["nak_valid"] and out["nak_seq"] == 267 and out["nak_len"] == 255
    out = await drive(rx_bad=1, cfg_nak_timeout=1000)
    out = await drive(cfg_nak_timeout=1000)
    assert not out["nak_valid"]
    out = await drive(rx_seq=(267 + 255) % SEQ_SPACE, cfg_nak_timeout=1000)
    assert out["seq_new"]

    # a flush clears everything
    await drive(rx_seq=300, rx_write=1)
    out = await drive(flush=1)
    out = await drive()
    assert out["seq_ack"] == 0 and not out["nak_valid"]
    out = await drive(rx_seq=300)
    assert not out["seq_new"] and not out["seq_dup"]
