"""Transmit and replay bench: olv_rpl_tx and olv_rpl_replay against txr_model."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from txr_model import PAYLOAD_W, SEQ_MOD, TxrModel, behind

SEED = int(os.environ.get("OLV_SEED", "1"))
BUILD = os.environ.get("OLV_BUILD", "rpl")
NUM_VC = {"rpl_vc1": 1, "rpl_vc4": 4}.get(BUILD, 2)
DEPTH = 32 if BUILD == "rpl_small" else 128

INPUTS = ("rst_n", "s_tx_valid", "s_tx_vc", "s_tx_data", "m_flit_ready", "ll_link_up",
          "ll_quiesce_req", "cfg_replay_timeout", "cfg_retry_limit", "running", "flush",
          "init_due", "init_seen", "local_size", "ack_due", "tx_credit", "tx_slot",
          "hdr_credit_valid", "hdr_credit_vc", "hdr_credit_count", "hdr_refresh", "seq_ack",
          "nak_valid", "nak_seq", "nak_len", "rx_hdr_ok", "rx_ack", "rx_nak_valid",
          "rx_nak_seq", "rx_nak_len")

OUTPUTS = ("s_tx_ready", "m_flit_valid", "ll_retrain_req", "tx_load", "tx_load_type",
           "tx_data_load", "tx_data_vc", "tx_data_slot", "tx_nak_sent", "replay_busy",
           "replay_empty", "retrain_blocked", "ev_replay", "ev_replay_timer", "ev_retrain",
           "ev_ack_err", "m_flit_data")


class Knobs:
    """Rates of one scenario, per cycle."""

    def __init__(self, **values):
        self.valid = 0.8
        self.flit_ready = 0.7
        self.ack = 0.05
        self.ack_jump = 8
        self.bad_ack = 0.0
        self.nak = 0.0
        self.nak_len = 8
        self.link_drop = 0.0
        self.flush = 0.0
        self.reset = 0.0
        self.timeout = 4000
        self.retry_limit = 3
        self.credit = 0.9
        self.init_cycles = 0
        self.__dict__.update(values)


class Bench:
    def __init__(self, dut, knobs, name):
        self.dut = dut
        self.knobs = knobs
        self.rng = random.Random("%s:%d:%s" % (name, SEED, BUILD))
        self.model = TxrModel(NUM_VC, DEPTH)
        self.cycle = 0
        self.link_down = 0
        self.quiesce = 0
        self.quiet = 0
        self.hold = None
        self.counts = {}

    def count(self, name, value=1):
        self.counts[name] = self.counts.get(name, 0) + value

    def inputs(self):
        """One cycle of stimulus, drawn from the knobs and the model's window."""
        rng = self.rng
        knobs = self.knobs
        model = self.model
        i = {name: 0 for name in INPUTS}
        i["rst_n"] = 1
        i["cfg_replay_timeout"] = knobs.timeout
        i["cfg_retry_limit"] = knobs.retry_limit
        i["running"] = int(self.cycle >= knobs.init_cycles and self.quiet == 0)
        i["init_due"] = int(not i["running"] and rng.random() < 0.2)
        i["init_seen"] = rng.getrandbits(1)
        i["local_size"] = rng.getrandbits(9 * NUM_VC)
        i["ack_due"] = int(rng.random() < 0.3)
        i["tx_credit"] = sum(int(rng.random() < knobs.credit) << vc for vc in range(NUM_VC))
        i["tx_slot"] = rng.getrandbits(8 * NUM_VC)
        i["hdr_credit_valid"] = rng.getrandbits(1)
        i["hdr_credit_vc"] = rng.getrandbits(2)
        i["hdr_credit_count"] = rng.getrandbits(9)
        i["hdr_refresh"] = int(rng.random() < 0.1)
        i["seq_ack"] = rng.getrandbits(10)
        i["nak_valid"] = int(rng.random() < 0.2)
        i["nak_seq"] = rng.getrandbits(10)
        i["nak_len"] = rng.getrandbits(8)
        i["m_flit_ready"] = int(rng.random() < knobs.flit_ready)

        # a presented payload waits unchanged until taken
        # A payload for a VC number the build lacks is never taken, so the
        # bench withdraws it after a few cycles to keep the traffic going.
        if self.hold is not None and self.hold[0] >= NUM_VC and rng.random() < 0.3:
            self.hold = None
        if self.hold is None and rng.random() < knobs.valid:
            vc = rng.randrange(4) if rng.random() < 0.05 else rng.randrange(NUM_VC)
            self.hold = (vc, rng.getrandbits(PAYLOAD_W))
        if self.hold is not None:
            i["s_tx_valid"] = 1
            i["s_tx_vc"], i["s_tx_data"] = self.hold

        # link drops, after a fault or for L1
        if self.link_down:
            self.link_down -= 1
        elif rng.random() < knobs.link_drop:
            self.link_down = rng.randrange(1, 24)
            self.quiesce = int(rng.random() < 0.3)
        i["ll_link_up"] = int(self.link_down == 0 and self.cycle >= 2)
        i["ll_quiesce_req"] = self.quiesce if self.link_down else int(rng.random() < 0.05)

        # the peer's acknowledgement and NAK
        count = model.count
        if rng.random() < knobs.ack:
            i["rx_hdr_ok"] = 1
            if rng.random() < knobs.bad_ack:
                i["rx_ack"] = (model.next + rng.randrange(1, SEQ_MOD - count)) % SEQ_MOD
            else:
                i["rx_ack"] = (model.oldest + rng.randrange(0, min(count, knobs.ack_jump) + 1)) % SEQ_MOD
            if rng.random() < knobs.nak:
                self.nak(i)
        elif rng.random() < knobs.nak:
            i["rx_hdr_ok"] = 1
            i["rx_ack"] = model.oldest
            self.nak(i)
        else:
            i["rx_ack"] = rng.getrandbits(10)
            i["rx_nak_valid"] = rng.getrandbits(1)
            i["rx_nak_seq"] = rng.getrandbits(10)
            i["rx_nak_len"] = rng.getrandbits(8)

        if self.quiet:
            self.quiet -= 1
        elif rng.random() < knobs.flush:
            i["flush"] = 1
            self.quiet = rng.randrange(0, 6)
        return i

    def nak(self, i):
        rng = self.rng
        model = self.model
        i["rx_nak_valid"] = 1
        length = rng.randrange(self.knobs.nak_len) if rng.random() < 0.9 else rng.randrange(256)
        start = model.oldest + rng.randrange(-length - 4, model.count + 4)
        i["rx_nak_seq"] = start % SEQ_MOD
        i["rx_nak_len"] = length

    async def run(self, cycles):
        dut = self.dut
        model = self.model
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            if self.knobs.reset and self.rng.random() < self.knobs.reset:
                await self.reset(self.rng.randrange(1, 4))
                self.count("resets")
                continue
            i = self.inputs()
            for name in INPUTS:
                getattr(dut, name).value = i[name]
            await Timer(1, "ns")
            expected = model.step(i)
            for name in OUTPUTS:
                if name not in expected:
                    continue
                got = int(getattr(dut, name).value)
                want = int(expected[name])
                if got != want:
                    where = "cycle %d, %s" % (self.cycle, name)
                    if name == "m_flit_data":
                        raise AssertionError("%s: header 0x%016X crc 0x%08X, expected header 0x%016X crc 0x%08X%s" % (
                            where, got & (2**64 - 1), got >> 2528, want & (2**64 - 1), want >> 2528,
                            "" if (got ^ want) >> 64 & (2**2464 - 1) == 0 else ", payload differs"))
                    raise AssertionError("%s: %d, expected %d" % (where, got, want))
            if i["s_tx_valid"] and expected["s_tx_ready"]:
                self.hold = None
            for name in ("tx_data_load", "ev_replay", "ev_replay_timer", "ev_retrain", "ev_ack_err"):
                self.count(name, expected[name])
            if expected["tx_load"] and expected["tx_load_type"] == 1 and not expected["tx_data_load"]:
                self.count("replayed")
            if not expected["s_tx_ready"] and i["running"] and model.count >= DEPTH:
                self.count("window_full")
            self.cycle += 1
        self.count("merges", model.merges)
        self.count("skips", model.skips)
        dut._log.info("%s after %d cycles: %s", BUILD, self.cycle, self.counts)

    async def reset(self, cycles):
        dut = self.dut
        dut.rst_n.value = 0
        for name in INPUTS[1:]:
            getattr(dut, name).value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        self.model.reset()
        self.hold = None
        self.quiet = 0
        self.link_down = 0
        self.cycle += cycles


async def start(dut, knobs, name):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    bench = Bench(dut, knobs, name)
    await bench.reset(3)
    return bench


def expect(bench, name, least=1):
    got = bench.counts.get(name, 0)
    assert got >= least, "%s seen %d times, expected at least %d" % (name, got, least)


@cocotb.test()
async def full_rate(dut):
    """New DATA at full rate with random m_flit_ready and a prompt peer."""
    bench = await start(dut, Knobs(valid=1.0, flit_ready=0.8, ack=0.3, ack_jump=6, credit=1.0), "full_rate")
    await bench.run(3000)
    expect(bench, "tx_data_load", 1500)


@cocotb.test()
async def window_full(dut):
    """A slow peer fills the window, which holds new payloads back."""
    bench = await start(dut, Knobs(valid=1.0, flit_ready=0.9, ack=0.01, ack_jump=4), "window_full")
    await bench.run(2000)
    expect(bench, "window_full", 10)


@cocotb.test()
async def nak_runs(dut):
    """NAKs inside, across and outside the window, many of them during runs."""
    bench = await start(dut, Knobs(ack=0.05, nak=0.08, nak_len=12), "nak_runs")
    await bench.run(4000)
    expect(bench, "replayed", 50)
    expect(bench, "merges", 5)


@cocotb.test()
async def ack_during_run(dut):
    """Acknowledgements that pass the run's next flit, so the run skips."""
    bench = await start(dut, Knobs(ack=0.3, ack_jump=20, nak=0.1, nak_len=40, flit_ready=0.5), "ack_during_run")
    await bench.run(4000)
    expect(bench, "skips", 3)


@cocotb.test()
async def replay_timer(dut):
    """No acknowledgement for a while: timer runs, retries and one retraining request."""
    bench = await start(dut, Knobs(valid=0.3, ack=0.004, timeout=60, retry_limit=1, nak=0.01), "replay_timer")
    await bench.run(5000)
    expect(bench, "ev_replay_timer", 5)
    expect(bench, "ev_retrain", 1)


@cocotb.test()
async def link_up_replay(dut):
    """Link drops after a fault and for L1, with runs under way."""
    bench = await start(dut, Knobs(valid=0.6, ack=0.05, link_drop=0.01, nak=0.03, timeout=300), "link_up_replay")
    await bench.run(5000)
    expect(bench, "ev_replay", 20)


@cocotb.test()
async def mixed_with_reset(dut):
    """Everything at once, with bad ACK values, flushes, INIT and reset in mid-traffic."""
    knobs = Knobs(ack=0.08, ack_jump=12, bad_ack=0.1, nak=0.04, link_drop=0.004, flush=0.002,
                  reset=0.001, timeout=150, retry_limit=2, init_cycles=40)
    bench = await start(dut, knobs, "mixed_with_reset")
    await bench.run(6000)
    expect(bench, "ev_ack_err", 5)
    expect(bench, "replayed", 20)
