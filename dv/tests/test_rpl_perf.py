"""Throughput, latencies and recovery bounds at L = 16 with no backpressure."""

import cocotb

from rpl_bench import Bench
from rpl_channel import CORRUPT, DROP, LOSE
from rpl_flit import T_DATA
from rpl_model import (
    REG_CNT_CRC,
    REG_CNT_DROP,
    REG_CNT_DUP,
    REG_CNT_FLUSH,
    REG_CNT_NAK_RX,
    REG_CNT_NAK_TIMEOUT,
    REG_CNT_NAK_TX,
    REG_CNT_PROTO,
    REG_CNT_REFRESH,
    REG_CNT_REPLAY,
    REG_CNT_REPLAY_TIMER,
    REG_CNT_RETRAIN,
)
from rpl_traffic import CheckError

LATENCY = 16
ACK_DELAY = 16
WINDOW = 3000


def one_vc_split(bench):
    def settings(port):
        chosen = port.settings
        chosen.credits = [bench.rx_depth] + [0] * 3
        return chosen

    return settings


async def make_bench(dut, variant, split=True):
    bench = Bench(dut, variant=variant, latency=LATENCY)
    bench.track_latency = True
    await bench.start()
    await bench.bring_up(settings=one_vc_split(bench) if split else None)
    for port in bench.ports:
        port.receiver.set_all("always")
    return bench


def measure(name, value, bound=None, unit="cycles"):
    text = "MEASURE %s: %s" % (name, value) + (" " + unit if unit else "")
    if bound is not None:
        text += " (bound %s)" % bound
    print(text)


def recovery_bound():
    return 2 * LATENCY + ACK_DELAY + 16


def tail_bound():
    return 3 * LATENCY + 2 * ACK_DELAY + 24


class FirstPresented:
    """The first cycle each payload is presented on m_rx."""

    def __init__(self, port):
        self.cycles = {}
        port.listeners.append(self.seen)

    def seen(self, cycle, vc, data, transfer):
        self.cycles.setdefault((vc, data), cycle)


async def error_free_counters(bench):
    for port in bench.ports:
        for address in (REG_CNT_CRC, REG_CNT_DROP, REG_CNT_DUP, REG_CNT_NAK_TX, REG_CNT_NAK_RX, REG_CNT_REPLAY,
                        REG_CNT_REPLAY_TIMER, REG_CNT_PROTO, REG_CNT_FLUSH, REG_CNT_RETRAIN, REG_CNT_NAK_TIMEOUT,
                        REG_CNT_REFRESH):
            value = await bench.read(port, address)
            if value:
                raise CheckError("port %s: counter 0x%03x reads %d in error-free traffic" % (port.name, address, value))


@cocotb.test()
async def saturated_throughput(dut):
    """One VC with the whole credit split, A to B at full rate: DATA flits per cycle, and both latencies."""
    bench = await make_bench(dut, variant=1)
    if 2 * LATENCY + ACK_DELAY + 16 >= min(bench.replay_depth, bench.rx_depth):
        raise CheckError("build %s is outside the throughput bound's condition" % bench.build)
    first_presented = FirstPresented(bench.b)
    sender = bench.a.sender
    sender.set_rate(1.0, vcs=[0])
    data_cycles = []

    def count(cycle):
        if bench.a.last_sent == (cycle, T_DATA):
            data_cycles.append(cycle)

    bench.hooks.append(count)
    await bench.wait_until(lambda: data_cycles, 200, "first DATA flit")
    start = data_cycles[0]
    await bench.cycles(WINDOW + 1)
    bench.hooks.remove(count)
    carried = sum(1 for cycle in data_cycles if start <= cycle < start + WINDOW)
    share = 100.0 * carried / WINDOW
    measure("throughput, one VC, L=16, ACK_DELAY=16, build %s" % bench.build,
            "%.2f %% (%d of %d cycles carry DATA)" % (share, carried, WINDOW), ">= 99 %", unit="")
    await bench.drain()
    bench.final_checks()

    tx = [first - taken for taken, first in bench.a.data_first_sent.values() if first is not None]
    rx = []
    for key, arrived in bench.b.data_arrived.items():
        if key in first_presented.cycles:
            rx.append(first_presented.cycles[key] - arrived)
    measure("transmit latency, payload taken to its flit on m_flit", "min %d, max %d cycles over %d payloads"
            % (min(tx), max(tx), len(tx)), "1 cycle", unit="")
    measure("receive latency, s_flit_valid to m_rx_valid in order", "min %d, max %d cycles over %d payloads"
            % (min(rx), max(rx), len(rx)), "2 cycles", unit="")
    if share < 99.0:
        raise CheckError("throughput %.2f %% below 99 %%" % share)
    if len(tx) != sender.taken_total or set(tx) != {1}:
        raise CheckError("transmit latency not 1 cycle for every payload: %s" % sorted(set(tx)))
    if len(rx) != sender.taken_total or max(rx) > 2:
        raise CheckError("receive latency above 2 cycles: %s" % sorted(set(rx)))
    await error_free_counters(bench)


async def recover_one(bench, kind, burst, position):
    """Sends a burst on VC 0 from A and spoils the flit at position; returns its recovery time."""
    sender = bench.a.sender
    target = {}

    def match(flit):
        return flit.kind == T_DATA and flit.payload == target.get("data")

    def watch(cycle):
        if sender.taken_total == start + position + 1 and "data" not in target:
            target["data"] = sender.last_data
            bench.channel_ab.plan(kind, match)

    def fault_seen(cycle, fault, flit):
        if flit.payload == target.get("data"):
            target["faulted"] = cycle

    start = sender.taken_total
    bench.hooks.append(watch)
    bench.channel_ab.on_fault = fault_seen
    sender.set_rate(1.0, limit=start + burst, vcs=[0])
    await bench.wait_until(lambda: "data" in target, 500, "spoiled payload taken")
    await bench.drain(limit=3000)
    bench.hooks.remove(watch)
    bench.channel_ab.on_fault = bench.link.fault_seen
    delivered = bench.b.scoreboard.last_delivered
    entry = delivered.get(target["data"])
    if entry is None or "faulted" not in target:
        raise CheckError("bench: %s flit of payload %d not seen through" % (kind, position))
    if kind == LOSE:
        return entry - bench.a.data_first_sent[(0, target["data"])][1]
    return entry - target["faulted"]


@cocotb.test()
async def corrupt_recovery(dut):
    """A single corrupt or dropped flit, alone, mid-burst and last, against 2L + ACK_DELAY + 16."""
    bench = await make_bench(dut, variant=2)
    bench.b.scoreboard.keep_delivered = True
    worst = {CORRUPT: 0, DROP: 0}
    for kind in (CORRUPT, DROP):
        for burst, position in ((1, 0), (40, 20), (40, 39), (200, 120), (8, 7)):
            took = await recover_one(bench, kind, burst, position)
            bench.log.info("%s flit %d of %d delivered %d cycles after its presentation", kind, position, burst, took)
            worst[kind] = max(worst[kind], took)
            bench.cover("recovery of a %s flit" % kind)
    bench.final_checks()
    measure("single corrupt flit, presentation at s_flit to delivery", worst[CORRUPT], recovery_bound())
    measure("single dropped flit (ll_rx_drop), drop pulse to delivery", worst[DROP], recovery_bound())
    for kind, took in worst.items():
        if took > recovery_bound():
            raise CheckError("%s flit delivered after %d cycles, bound %d" % (kind, took, recovery_bound()))


@cocotb.test()
async def lost_tail(dut):
    """The last flit of a burst lost with no drop report, against 3L + 2 ACK_DELAY + 24."""
    bench = await make_bench(dut, variant=3)
    bench.b.scoreboard.keep_delivered = True
    worst = 0
    for burst in (1, 2, 16, 60, 5):
        took = await recover_one(bench, LOSE, burst, burst - 1)
        bench.log.info("lost last flit of %d delivered %d cycles after its first presentation", burst, took)
        worst = max(worst, took)
    bench.cover("recovery of a lost tail")
    bench.final_checks()
    measure("lost tail with no drop report, presentation at m_flit to delivery", worst, tail_bound())
    if worst > tail_bound():
        raise CheckError("lost tail delivered after %d cycles, bound %d" % (worst, tail_bound()))
