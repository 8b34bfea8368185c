"""Initialisation, one-sided reset, disable and re-enable, and the retry limit."""

import cocotb

from rpl_bench import Bench
from rpl_channel import LOSE
from rpl_flit import T_DATA, T_INIT
from rpl_model import (
    ID_VALUE,
    INIT,
    REG_CNT_FLUSH,
    REG_CNT_RETRAIN,
    REG_ID,
    REG_INIT_INTERVAL,
    REG_IRQ_STATUS,
    REG_STATUS,
    RUNNING,
)
from rpl_traffic import CheckError


def traffic(bench, rate=0.6):
    for port in bench.ports:
        port.sender.set_rate(rate)
        port.receiver.randomize()


def delivered(bench):
    return [port.scoreboard.delivered_total for port in bench.ports]


async def resumes(bench, cycles=800):
    """Traffic flows again in both directions."""
    before = delivered(bench)
    traffic(bench)
    await bench.cycles(cycles)
    after = delivered(bench)
    if any(now - then < 20 for now, then in zip(after, before)):
        raise CheckError("traffic did not resume: delivered %s before, %s after" % (before, after))


async def expect_flushes(bench, counts):
    for port, count in zip(bench.ports, counts):
        if port.flushes != count:
            raise CheckError("port %s: %d flushes reported on tl_flushed, expected %d" % (port.name, port.flushes, count))
        value = await bench.read(port, REG_CNT_FLUSH)
        if value != count:
            raise CheckError("port %s: CNT_FLUSH %d, expected %d" % (port.name, value, count))


async def enable_in_order(bench, first, gap):
    """Enables first, then the other port gap cycles later; returns the access cycle of the second enable."""
    for port in bench.ports:
        await bench.program(port)
    await bench.enable(first)
    await bench.idle(gap)
    if first.tl_up or first.state != INIT:
        raise CheckError("port %s left INIT with its peer disabled" % first.name)
    await bench.enable(first.peer)
    await bench.cycles(1)
    return [cycle for cycle, event in first.peer.model.log if event == "init"][-1] - 1


async def measure_init(bench, enabled_at, label):
    limit = bench.init_bound()
    await bench.wait_running(4 * limit)
    took = bench.cycle - enabled_at
    print("MEASURE INIT, %s, INIT_INTERVAL %d, L=%d: %d cycles (bound %d)"
          % (label, bench.a.settings.value("init_interval", 64), bench.latency, took, limit))
    if took > limit:
        raise CheckError("tl_up at both ports %d cycles after both were enabled, bound %d" % (took, limit))


@cocotb.test()
@cocotb.parametrize(first=["A", "B"])
async def start_order(dut, first):
    """One port enabled long before the other."""
    bench = Bench(dut, variant=1 + (first == "B"))
    await bench.start()

    # a disabled port acknowledges quiesce at once, which the bench checks
    bench.link.quiesce_req = 1
    await bench.idle(10)
    if not (bench.a.quiesce_ack and bench.b.quiesce_ack):
        raise CheckError("ll_quiesce_ack low in DISABLED with ll_quiesce_req high")
    bench.link.quiesce_req = 0
    await bench.idle(2)
    bench.cover("quiesce acknowledged in DISABLED")
    port = bench.a if first == "A" else bench.b
    enabled_at = await enable_in_order(bench, port, bench.rng.randint(300, 700))
    await measure_init(bench, enabled_at, "%s enabled first" % first)
    bench.cover("start order %s first" % first)
    await resumes(bench)
    await bench.drain()
    bench.final_checks()
    await expect_flushes(bench, (0, 0))


@cocotb.test()
@cocotb.parametrize(first=["A", "B"])
async def short_init_interval(dut, first):
    """INIT_INTERVAL below the channel latency: many INITs cross, none is taken as a reset."""
    bench = Bench(dut, variant=3 + (first == "B"))
    await bench.start()
    interval = bench.rng.randint(2, 12)
    for port in bench.ports:
        port.settings.init_interval = interval
    port = bench.a if first == "A" else bench.b
    enabled_at = await enable_in_order(bench, port, bench.rng.randint(0, 40))
    await measure_init(bench, enabled_at, "%s first, short interval" % first)
    await resumes(bench)
    await bench.drain()
    bench.final_checks()
    await expect_flushes(bench, (0, 0))


@cocotb.test()
async def lost_inits(dut):
    """The first INITs of each direction are lost on the way."""
    bench = Bench(dut, variant=5)
    await bench.start()
    for channel in (bench.channel_ab, bench.channel_ba):
        for _ in range(bench.rng.randint(1, 4)):
            channel.plan(LOSE, lambda flit: flit.kind == T_INIT)
    for port in bench.ports:
        await bench.program(port)
    for port in bench.ports:
        await bench.enable(port)
    await bench.wait_running(10 * bench.init_bound())
    for channel in (bench.channel_ab, bench.channel_ba):
        if channel.planned:
            raise CheckError("bench: %s lost fewer INITs than planned" % channel.name)
    await resumes(bench)
    await bench.drain()
    bench.final_checks()
    await expect_flushes(bench, (0, 0))


@cocotb.test()
async def access_after_power_on_reset(dut):
    """An APB read at A and a write at B in the first cycle after the first reset."""
    bench = Bench(dut, variant=6)
    await bench.start(release=False)
    seen = await bench.release_with_access(bench.a, REG_ID)
    if seen != {"pready": 1, "pslverr": 0, "prdata": ID_VALUE}:
        raise CheckError("port A: first read after reset gave %s" % seen)
    value = bench.rng.randint(20, 200)
    seen = await bench.release_with_access(bench.b, REG_INIT_INTERVAL, value)
    if seen["pready"] != 1 or seen["pslverr"] != 0:
        raise CheckError("port B: first write after reset gave %s" % seen)
    if await bench.read(bench.b, REG_INIT_INTERVAL) != value:
        raise CheckError("port B: INIT_INTERVAL not written by the first access")
    bench.b.settings.init_interval = value
    await bench.bring_up()
    await resumes(bench, 400)
    await bench.drain()
    bench.final_checks()


@cocotb.test()
@cocotb.parametrize(name=["A", "B"], access=["read", "write"])
async def reset_in_running(dut, name, access):
    """Reset of one port under traffic: the peer reports a flush, both run again."""
    bench = Bench(dut, variant=10 + 2 * (name == "B") + (access == "write"))
    await bench.start()
    await bench.bring_up()
    port = bench.a if name == "A" else bench.b
    traffic(bench)
    await bench.cycles(bench.rng.randint(200, 600))

    # a payload for a VC the build does not have waits until the reset
    if bench.num_vc < 4:
        port.sender.set_rate(0.0)
        await bench.wait_until(lambda: not port.sender.valid, 400, "port %s sender idle" % name)
        port.sender.set_rate(1.0, vcs=[bench.num_vc], credit_aware=False)
        await bench.cycles(50)
        if not port.sender.valid or port.sender.taken_per_vc[bench.num_vc]:
            raise CheckError("port %s: payload for VC %d not left waiting" % (name, bench.num_vc))
        port.sender.set_rate(0.0, vcs=range(bench.num_vc))
        bench.cover("payload waiting on a VC above NUM_VC")

    value = bench.rng.randint(20, 100)
    request = (REG_ID, None) if access == "read" else (REG_INIT_INTERVAL, value)
    if access == "write":
        port.settings.init_interval = value
    seen = await bench.reset_port(port, bench.rng.randint(1, 12), bench.rng.randint(0, 60), request)
    if seen["pready"] != 1 or seen["pslverr"] != 0 or access == "read" and seen["prdata"] != ID_VALUE:
        raise CheckError("port %s: first %s after reset gave %s" % (name, access, seen))
    await bench.wait_running(4 * bench.init_bound() + 200)
    bench.cover("reset of %s in RUNNING" % name)
    if access == "write" and await bench.read(port, REG_INIT_INTERVAL) != value:
        raise CheckError("port %s: INIT_INTERVAL lost the first write after reset" % name)
    await resumes(bench)
    await bench.drain()
    bench.final_checks()
    await expect_flushes(bench, [int(each is not port) for each in bench.ports])


@cocotb.test()
@cocotb.parametrize(name=["A", "B"])
async def disable_and_enable(dut, name):
    """ENABLE cleared under traffic, a retraining, then ENABLE set again."""
    bench = Bench(dut, variant=20 + (name == "B"))
    await bench.start()
    await bench.bring_up()
    port = bench.a if name == "A" else bench.b
    traffic(bench)
    await bench.cycles(bench.rng.randint(200, 600))
    await bench.disable(port)
    await bench.cycles(bench.rng.randint(5, 50))
    if port.state != 0 or port.tl_up:
        raise CheckError("port %s not DISABLED after ENABLE was cleared" % name)
    await bench.link.fault_episode(bench.rng.randint(10, 60))
    await bench.cycles(bench.rng.randint(0, 100))
    await bench.enable(port)
    await bench.wait_running(4 * bench.init_bound() + 200)
    bench.cover("disable and enable of %s" % name)
    await resumes(bench)
    await bench.drain()
    bench.final_checks()
    await expect_flushes(bench, (1, 1))


@cocotb.test()
async def retry_limit(dut):
    """B loses every DATA flit from A: one retraining request per episode, never a loop."""
    bench = Bench(dut, variant=30)
    await bench.start()
    bench.a.settings.retry_limit = 2
    bench.a.settings.replay_timeout = 150
    await bench.bring_up()
    for episode in range(2):
        bench.a.sender.set_rate(0.2, limit=bench.a.sender.taken_total + 6)
        bench.channel_ab.lose_filter = lambda flit: flit.kind == T_DATA
        requests = bench.a.retrain_requests
        await bench.cycles(2500)
        if bench.a.retrain_requests - requests != 1 or bench.b.retrain_requests:
            raise CheckError("episode %d: %d retraining requests at A and %d at B, expected one at A"
                             % (episode, bench.a.retrain_requests - requests, bench.b.retrain_requests))
        status = await bench.read(bench.a, REG_STATUS)
        if not status >> 3 & 1:
            raise CheckError("STATUS 0x%02x without the retraining-requested bit" % status)
        bench.channel_ab.lose_filter = None
        await bench.drain()
        await bench.idle(200)
        status = await bench.read(bench.a, REG_STATUS)
        if status >> 3 & 1 or status & 3 != RUNNING:
            raise CheckError("STATUS 0x%02x after the acknowledgement advanced" % status)
    bench.cover("retry limit exceeded")
    bench.final_checks()
    if await bench.read(bench.a, REG_CNT_RETRAIN) != 2:
        raise CheckError("CNT_RETRAIN at A is not 2")
    if not await bench.read(bench.a, REG_IRQ_STATUS) >> 5 & 1:
        raise CheckError("IRQ_STATUS bit 5 not set at A")
