"""Two-way random traffic on every VC, clean and with channel faults."""

import cocotb

from rpl_bench import Bench
from rpl_channel import CORRUPT, DROP, LOSE
from rpl_flit import T_DATA
from rpl_model import (
    IRQ_CRC,
    IRQ_DROP,
    IRQ_PROTO,
    REG_CNT_CRC,
    REG_CNT_DROP,
    REG_CNT_FLUSH,
    REG_CNT_PROTO,
    REG_CNT_RETRAIN,
    REG_IRQ_STATUS,
)
from rpl_traffic import CheckError


async def make_bench(dut, variant=0, latency=16):
    bench = Bench(dut, variant=variant, latency=latency)
    await bench.start()
    await bench.bring_up()
    return bench


def start_traffic(bench, rate_low=0.3, rate_high=1.0):
    for port in bench.ports:
        port.sender.set_rate(bench.rng.uniform(rate_low, rate_high))
        port.receiver.randomize()


async def check_fault_counters(bench):
    """Counters that the injected faults predict exactly, at both ports.

    A flush is counted where the model predicted its tl_flushed pulse, and
    there is none without a reset in these tests.
    """
    for port in bench.ports:
        channel = port.rx_channel
        expected = {
            REG_CNT_CRC: port.corrupt_accepted,
            REG_CNT_DROP: port.drop_pulses,
            REG_CNT_PROTO: 0,
            REG_CNT_FLUSH: port.flushes,
            REG_CNT_RETRAIN: port.retrain_requests,
        }
        if not bench.resets and port.flushes:
            raise CheckError("port %s: %d flushes with no reset" % (port.name, port.flushes))
        if port.corrupt_accepted != channel.counts[CORRUPT]:
            raise CheckError("bench: port %s took %d corrupt flits of %d corrupted"
                             % (port.name, port.corrupt_accepted, channel.counts[CORRUPT]))
        if port.drop_pulses != channel.counts[DROP] + channel.counts["overflow"]:
            raise CheckError("bench: port %s drop pulses %d, channel %s" % (port.name, port.drop_pulses, channel.counts))
        for address, value in expected.items():
            seen = await bench.read(port, address)
            if seen != value:
                raise CheckError("port %s: counter 0x%03x reads %d, expected %d" % (port.name, address, seen, value))
        status = await bench.read(port, REG_IRQ_STATUS)
        for bit, count in ((IRQ_CRC, port.corrupt_accepted), (IRQ_DROP, port.drop_pulses), (IRQ_PROTO, 0)):
            if (status >> bit & 1) != int(count > 0):
                raise CheckError("port %s: IRQ_STATUS 0x%02x, bit %d with %d events" % (port.name, status, bit, count))
        bench.log.info("port %s: %d corrupt, %d dropped, %d retraining requests, channel in %s", port.name,
                       port.corrupt_accepted, port.drop_pulses, port.retrain_requests, channel.counts)


def check_moved(bench, minimum):
    for port in bench.ports:
        for vc in range(bench.num_vc):
            if port.receiver.delivered_per_vc[vc] < minimum:
                raise CheckError("port %s: only %d payloads of VC %d delivered"
                                 % (port.name, port.receiver.delivered_per_vc[vc], vc))


@cocotb.test()
async def random_clean(dut):
    """Random rates, VCs, consumer readys and LPM backpressure, no faults."""
    bench = await make_bench(dut, variant=1)
    for phase in range(3):
        start_traffic(bench)
        for channel in (bench.channel_ab, bench.channel_ba):
            channel.ready_probability = bench.rng.choice((1.0, 0.9, 0.6, 0.3))
        await bench.cycles(1500)
    await bench.drain()
    bench.final_checks()
    check_moved(bench, 50)
    await check_fault_counters(bench)


@cocotb.test()
async def random_faults(dut):
    """Corrupt, dropped and lost flits, fault link-downs and quiesce episodes under random traffic."""
    bench = await make_bench(dut, variant=2)
    for channel in (bench.channel_ab, bench.channel_ba):
        channel.corrupt_rate = 0.01
        channel.drop_rate = 0.006
        channel.lose_rate = 0.006
    episodes = {"fault": 0, "quiesce": 0, "quiet": 0, "reset": 0}
    for phase in range(10):
        start_traffic(bench)
        for channel in (bench.channel_ab, bench.channel_ba):
            channel.ready_probability = bench.rng.choice((1.0, 0.8, 0.5))
        await bench.cycles(bench.rng.randint(400, 900))
        kind = "reset" if phase == 6 else bench.rng.choice(("fault", "quiesce", "quiesce", "quiet"))
        episodes[kind] += 1
        if kind == "fault":
            await bench.link.fault_episode(bench.rng.randint(5, 80))
        elif kind == "reset":
            port = bench.rng.choice(bench.ports)
            await bench.reset_port(port, bench.rng.randint(1, 8), bench.rng.randint(0, 40))
            await bench.wait_running(4 * bench.init_bound() + 400)
        elif kind == "quiesce":
            # Most episodes stop the traffic so that both ends go idle. In
            # the others a payload now and then withdraws the request.
            keep = bench.rng.random() < 0.3
            for port in bench.ports:
                port.sender.set_rate(0.01 if keep else 0.0)
                port.receiver.set_all("always")
            await bench.link.quiesce_episode(bench.rng.randint(10, 100), wait_limit=1500)
    for channel in (bench.channel_ab, bench.channel_ba):
        channel.corrupt_rate = channel.drop_rate = channel.lose_rate = 0.0
    await bench.drain(limit=10000)
    bench.final_checks()
    bench.log.info("episodes %s, link %s", episodes, bench.link.episodes)
    check_moved(bench, 20)
    for channel in (bench.channel_ab, bench.channel_ba):
        if not channel.counts[CORRUPT] or not channel.counts[LOSE]:
            raise CheckError("bench: too few faults injected on %s: %s" % (channel.name, channel.counts))
    if not bench.link.episodes["quiesce"]:
        raise CheckError("bench: no quiesce episode reached L1")
    await check_fault_counters(bench)


@cocotb.test()
async def last_flit_faults(dut):
    """A corrupt, a dropped and a lost last flit of a burst, each with nothing behind it."""
    bench = await make_bench(dut, variant=3)
    for kind in (CORRUPT, DROP, LOSE, CORRUPT, DROP, LOSE):
        sender = bench.a.sender
        burst = bench.rng.randint(1, 12)
        sender.set_rate(1.0, limit=sender.taken_total + burst)
        await bench.wait_until(lambda: sender.taken_total >= sender.limit, 400, "burst taken")
        bench.channel_ab.plan(kind, lambda flit, wanted=sender.last_data: flit.kind == T_DATA and flit.payload == wanted)
        await bench.drain(limit=2000)
        if bench.channel_ab.planned:
            raise CheckError("bench: the last flit of the burst never reached B")
        bench.cover("last flit %s" % kind)
    bench.final_checks()
    await check_fault_counters(bench)


@cocotb.test()
async def stalled_and_alternating(dut):
    """A stalled consumer never blocks the one VC whose consumer alternates or is random."""
    bench = await make_bench(dut, variant=4)
    patterns = [("stalled", "alternating"), ("stalled", "random")]
    if bench.num_vc > 1:
        patterns += [("stalled", "even"), ("stalled", "odd")]
    for first, second in patterns:
        moving_vc = bench.rng.randrange(bench.num_vc)
        for port in bench.ports:
            port.sender.set_rate(0.8)
            for vc in range(bench.num_vc):
                mode = second if vc == moving_vc else first
                if mode in ("even", "odd"):
                    port.receiver.set(vc, "alternating", phase=int(mode == "odd"), period=2)
                else:
                    port.receiver.set(vc, mode, probability=0.5, phase=bench.rng.randint(0, 3),
                                      period=bench.rng.randint(2, 3))
        before = [list(port.receiver.delivered_per_vc) for port in bench.ports]
        # a ready already high takes one more payload of its VC before the stall
        allowance = [port.receiver.allowance() for port in bench.ports]
        await bench.cycles(800)
        for port, counts, allowed in zip(bench.ports, before, allowance):
            for vc in range(bench.num_vc):
                moved = port.receiver.delivered_per_vc[vc] - counts[vc]
                if vc == moving_vc and moved < 20:
                    raise CheckError("port %s: VC %d (%s) moved %d payloads beside stalled VCs"
                                     % (port.name, vc, second, moved))
                if vc != moving_vc and moved > allowed[vc]:
                    raise CheckError("port %s: stalled VC %d delivered %d" % (port.name, vc, moved))
        bench.cover("receive patterns %s and %s" % (first, second))
    await bench.drain()
    bench.final_checks()
    await check_fault_counters(bench)


@cocotb.test()
async def waiting_without_credit(dut):
    """Payloads presented for VCs without credit wait, and go once credit returns."""
    bench = await make_bench(dut, variant=5)
    for port in bench.ports:
        port.sender.set_rate(1.0, credit_aware=False)
        port.receiver.set_all("stalled")
    # a ready already high takes one more payload of its VC before the stall
    allowance = [port.receiver.allowance() for port in bench.ports]
    await bench.cycles(600)
    for port, allowed in zip(bench.ports, allowance):
        if not (port.sender.valid and port.sender.presented_at < bench.cycle - 100):
            raise CheckError("port %s: no payload waited for credit" % port.name)
        if any(delivered > held for delivered, held in zip(port.receiver.delivered_per_vc, allowed)):
            raise CheckError("bench: port %s delivered %s with every consumer stalled"
                             % (port.name, port.receiver.delivered_per_vc))
    bench.cover("payload waiting for credit")
    for port in bench.ports:
        port.receiver.randomize()
    await bench.cycles(1500)
    await bench.drain()
    bench.final_checks()
    check_moved(bench, 20)
    await check_fault_counters(bench)


@cocotb.test()
async def quiesce_withdrawal(dut):
    """A payload before the commit point withdraws the quiesce, one after it waits for L0."""
    bench = await make_bench(dut, variant=6)
    start_traffic(bench)
    await bench.cycles(300)
    await bench.drain()
    for name in ("A", "B"):
        port = bench.a if name == "A" else bench.b
        episode = cocotb.start_soon(bench.link.quiesce_episode(50, wait_limit=400, commit_delay=20))
        await bench.wait_until(lambda: bench.a.quiesce_ack and bench.b.quiesce_ack, 300, "ll_quiesce_ack at both")
        port.sender.set_rate(1.0, limit=port.sender.taken_total + 1)
        taken = port.sender.taken_total
        await bench.wait_until(lambda: port.sender.taken_total > taken, 10, "payload taken at %s" % name)
        taken_at = bench.cycle
        await bench.cycles(1)
        if port.quiesce_ack:
            raise CheckError("port %s: ll_quiesce_ack still high the cycle after a payload was taken" % name)
        if await episode:
            raise CheckError("quiesce went on to L1 after port %s took a payload" % name)
        bench.log.info("port %s: payload at cycle %d withdrew the quiesce", name, taken_at)
        await bench.drain()

        def late_payload(port=port):
            port.sender.set_rate(1.0, limit=port.sender.taken_total + 2)

        if not await bench.link.quiesce_episode(50, wait_limit=400, on_commit=late_payload):
            raise CheckError("quiesce withdrawn with both ports idle")
        await bench.drain()
        bench.cover("payload after the quiesce commit at %s" % name)
    bench.final_checks()
    await check_fault_counters(bench)
