"""Random traffic on every VC through a random mix of width changes, L0s, L1, corruption, faults and resets."""

import cocotb

from olv_const import REG_L1_IDLE, WIDTH_NAME
from rpl_traffic import CheckError
from stack_phy import BIT, BURST, WORD
from test_stack_faults import EPISODES as FAULTS
from test_stack_power import LONG_IDLE, wait_l1, wake
from test_stack_traffic import check_rpl_counters, make_bench
from test_stack_width import widths_of


async def width_change(bench):
    for port in bench.rng.sample(bench.ports, bench.rng.choice((1, 2))):
        old = bench.target(port)
        new = bench.rng.choice([width for width in widths_of(bench) if width != old])
        await bench.set_target(port, new)
        bench.log.info("cycle %d: port %s %s -> %s", bench.cycle, port.name, WIDTH_NAME[old], WIDTH_NAME[new])
    await bench.wait_widths(bench.negotiation_bound(), "width change")


async def corruption(bench):
    for _ in range(bench.rng.randint(1, 4)):
        port = bench.rng.choice(bench.ports)
        lanes = bench.rng.sample(range(8), bench.rng.choice((1, 2, 8)))
        port.tx_channel.corrupt_data(lanes, bench.rng.choice((BIT, BURST, WORD)), skip=bench.rng.randint(0, 30))
    await bench.cycles(bench.rng.randint(100, 300))


async def idle_gap(bench):
    """Traffic stops long enough for both transmitters to enter L0s, then resumes."""
    await bench.drain()
    await bench.cycles(bench.timeouts.l0s_idle + 200)


async def l1_round(bench):
    requester = bench.rng.choice(bench.ports)
    await bench.lpm_write(requester, REG_L1_IDLE, bench.timeouts.l1_idle)
    await bench.drain()
    await wait_l1(bench, "requested by %s" % requester.name)
    await bench.lpm_write(requester, REG_L1_IDLE, LONG_IDLE)
    await bench.idle(bench.rng.randint(10, 100))
    await wake(bench, bench.rng.choice(bench.ports), bench.rng.choice(("payload", "wake")))


async def reset_in_l1(bench):
    await bench.lpm_write(bench.a, REG_L1_IDLE, bench.timeouts.l1_idle)
    await bench.drain()
    await wait_l1(bench, "before a reset")
    await bench.lpm_write(bench.a, REG_L1_IDLE, LONG_IDLE)
    port = bench.rng.choice(bench.ports)
    flushes = port.peer.flushes
    await bench.reset_port(port, bench.rng.randint(1, 20), l0s=True, l1=True)
    await bench.lpm_write(port, REG_L1_IDLE, LONG_IDLE)
    await bench.wait_running(bench.training_bound() + bench.init_bound() + 200, "reset of %s in L1" % port.name)
    if port.peer.flushes != flushes + 1:
        raise CheckError("port %s: %d flushes reported for the reset of its peer"
                         % (port.peer.name, port.peer.flushes - flushes))
    # the reset port came back at x8 with its target at x8
    await bench.wait_widths(bench.negotiation_bound(), "after the reset of %s" % port.name)


async def reset_in_l0(bench):
    """A port reset under traffic: the peer trains, may report a link-down, and flushes when the port is back."""
    port = bench.rng.choice(bench.ports)
    flushes = port.peer.flushes
    await bench.reset_port(port, bench.rng.randint(1, 400), l0s=True, l1=True)
    await bench.lpm_write(port, REG_L1_IDLE, LONG_IDLE)
    await bench.wait_running(2 * bench.training_bound() + bench.init_bound() + 200, "reset of %s in L0" % port.name)
    if port.peer.flushes != flushes + 1:
        raise CheckError("port %s: %d flushes reported for the reset of its peer"
                         % (port.peer.name, port.peer.flushes - flushes))
    await bench.wait_widths(bench.negotiation_bound(), "after the reset of %s" % port.name)


EPISODES = {"width": width_change, "corruption": corruption, "idle": idle_gap, "l1": l1_round,
            "reset": reset_in_l1, "reset_l0": reset_in_l0}
EPISODES.update(FAULTS)
WEIGHTS = {"width": 4, "corruption": 3, "idle": 2, "l1": 2, "reset": 1, "reset_l0": 1, "lock": 1, "marker": 1,
           "software": 1, "retry": 1}


@cocotb.test()
async def mixed_episodes(dut):
    bench = await make_bench(dut, variant=60, l0s=True, l1=True)
    for port in bench.ports:
        await bench.lpm_write(port, REG_L1_IDLE, LONG_IDLE)
    names = [name for name, weight in WEIGHTS.items() for _ in range(weight)]
    done = []
    for index in range(14):
        bench.start_traffic(0.2, 1.0)
        await bench.cycles(bench.rng.randint(50, 250))
        kind = bench.rng.choice(names)
        bench.log.info("cycle %d: episode %d, %s", bench.cycle, index, kind)
        bench.record("mixed episode %s" % kind)
        await EPISODES[kind](bench)
        done.append(kind)
    for channel in (bench.channel_ab, bench.channel_ba):
        channel.data_requests.clear()
    await bench.drain(limit=12000)
    bench.final_checks()
    bench.check_corrupt_accounting(exact=False)
    await check_rpl_counters(bench)
    bench.log.info("episodes %s, trainings (A, B) %s, L0s entries (A, B) %s", done,
                   [port.training_times for port in bench.ports], [port.l0s_entries for port in bench.ports])
