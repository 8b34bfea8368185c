"""Random Olivares-MTL traffic through two complete ports: link events with corrupted flits, and a port reset."""

import cocotb

from mtl_flit import CheckError
from mtl_stack_bench import MtlStackBench
from olv_const import CMD_WAKE, REG_CMD, REG_L1_IDLE
from test_stack_faults import lock_loss
from test_stack_mixed import corruption, idle_gap, width_change
from test_stack_power import LONG_IDLE, wait_l1
from test_stack_traffic import check_rpl_counters


async def make_bench(dut, variant, l0s=False, l1=False):
    bench = MtlStackBench(dut, variant=variant)
    await bench.start()
    await bench.bring_up(l0s=l0s, l1=l1)
    for port in bench.ports:
        await bench.lpm_write(port, REG_L1_IDLE, LONG_IDLE)
    return bench


async def l1_round(bench):
    """Both ends drained into L1 on one end's idle timer, then woken by a request or by CMD.WAKE."""
    rng = bench.rng
    requester = rng.choice(bench.ports)
    await bench.lpm_write(requester, REG_L1_IDLE, bench.timeouts.l1_idle)
    await bench.drain()
    await wait_l1(bench, "requested by %s" % requester.name)
    await bench.lpm_write(requester, REG_L1_IDLE, LONG_IDLE)
    await bench.idle(rng.randint(10, 100))
    waker = rng.choice(bench.ports)
    how = rng.choice(("request", "wake"))
    bench.record("MTL stack L1 woken by a %s at %s" % (how, waker.name))
    if how == "request":
        bench.send_one(waker, rng.choice(("read", "write", "atomic")))
    else:
        await bench.lpm_write(waker, REG_CMD, CMD_WAKE)
    await bench.wait_running(bench.training_bound() + 64, "wake from %s by a %s" % (waker.name, how))
    await bench.wait_widths(bench.negotiation_bound(), "after the wake")


EPISODES = {"width": width_change, "corruption": corruption, "idle": idle_gap, "l1": l1_round, "lock": lock_loss}
PLAN = ["width"] * 3 + ["corruption"] * 3 + ["idle", "l1", "l1", "lock", "lock"]


def statuses(bench, port):
    return dict(bench.model.port(port.name).statuses)


def check_ok(bench, minimum, since=None):
    for port in bench.ports:
        done = statuses(bench, port)["OK"] - (since[port.name]["OK"] if since else 0)
        if done < minimum:
            raise CheckError("port %s: only %d requests ended OK" % (port.name, done))


@cocotb.test()
async def link_events_under_traffic(dut):
    """Width changes, L0s, L1 and lane failures with corrupted flits: the RPL recovers every flit."""
    bench = await make_bench(dut, variant=70, l0s=True, l1=True)
    plan = list(PLAN)
    bench.rng.shuffle(plan)
    for kind in plan:
        bench.start_traffic(0.3, 1.0)
        await bench.cycles(bench.rng.randint(100, 300))
        bench.log.info("cycle %d: episode %s", bench.cycle, kind)
        bench.record("MTL stack episode %s" % kind)
        await EPISODES[kind](bench)
    bench.start_traffic(0.3, 1.0)
    await bench.cycles(200)
    for channel in (bench.channel_ab, bench.channel_ba):
        channel.data_requests.clear()
    await bench.drain()
    bench.final_checks()

    check_ok(bench, 40)
    for port in bench.ports:
        seen = statuses(bench, port)
        for status in ("LINK_RESET", "LINK_DOWN", "TIMEOUT"):
            if seen[status]:
                raise CheckError("port %s: %d requests ended %s with no reset or flush" % (port.name, seen[status],
                                                                                       status))
        if port.flushes:
            raise CheckError("port %s: %d flushes without a reset" % (port.name, port.flushes))
    lost = sum(side.lost for side in bench.mtl.link.sides) + bench.model.lost_requests
    if lost:
        raise CheckError("%d payloads or requests lost with no flush" % lost)
    trainings = sum(1 for port in bench.ports for _, quiesced in port.fall_quiesced if not quiesced)
    bench.log.info("corrupt flits taken (A, B) %s, L0s entries %s, L1 entries %s, fault trainings %d",
                   [len(port.corrupt_seen) for port in bench.ports], [port.l0s_entries for port in bench.ports],
                   [port.l1_entries for port in bench.ports], trainings)
    if not any(port.corrupt_seen for port in bench.ports):
        raise CheckError("no corrupt flit reached either RPL")
    if not any(port.l0s_entries for port in bench.ports) or not any(port.l1_entries for port in bench.ports):
        raise CheckError("L0s or L1 never entered")
    if not trainings:
        raise CheckError("no lane failure took the link down")
    bench.check_corrupt_accounting(exact=False)
    await bench.mtl.check_counters()
    await check_rpl_counters(bench)
    for port in bench.ports:
        await bench.mtl.check_status(port.mtl)


@cocotb.test()
async def reset_in_traffic(dut):
    """One port reset with requests outstanding both ways: the peer flushes and answers LINK_RESET, and the
    reset port comes back, waits for mem_idle and carries traffic again."""
    bench = await make_bench(dut, variant=71)
    rng = bench.rng
    bench.start_traffic(0.5, 1.0)
    await bench.cycles(rng.randint(300, 600))

    port = rng.choice(bench.ports)
    peer = port.peer
    flushes = peer.flushes
    before = {each.name: statuses(bench, each) for each in bench.ports}
    taken = port.mtl.memory.taken_total
    bench.log.info("cycle %d: reset of port %s in mid-traffic", bench.cycle, port.name)
    await bench.reset_port(port, rng.randint(1, 200))
    await bench.wait_running(2 * bench.training_bound() + bench.init_bound() + 200, "reset of %s" % port.name)
    if peer.flushes != flushes + 1:
        raise CheckError("port %s: %d flushes for the reset of its peer, expected 1" % (peer.name,
                                                                                        peer.flushes - flushes))
    await bench.wait_widths(bench.negotiation_bound(), "after the reset of %s" % port.name)
    bench.start_traffic(0.5, 1.0)
    await bench.cycles(600)
    await bench.drain()
    bench.final_checks()

    ended = statuses(bench, peer)["LINK_RESET"] - before[peer.name]["LINK_RESET"]
    bench.log.info("port %s: %d requests ended LINK_RESET at its flush", peer.name, ended)
    if not ended:
        raise CheckError("port %s: no request outstanding at its flush ended LINK_RESET" % peer.name)
    check_ok(bench, 10, since=before)
    if port.mtl.memory.taken_total == taken:
        raise CheckError("port %s: its memory took nothing after the reset" % port.name)
    if not bench.model.port(port.name).idle_seen:
        raise CheckError("port %s: mem_idle never seen high after the reset" % port.name)
    await bench.mtl.check_counters()
    await check_rpl_counters(bench)
    for each in bench.ports:
        await bench.mtl.check_status(each.mtl)
