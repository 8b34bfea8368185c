"""Fault trainings and retraining under random traffic: lock loss, a corrupted MARKER, software and the retry limit."""

import cocotb

from olv_const import BT_MARKER, CMD_RETRAIN, LANES_OF_WIDTH, REG_CMD, REG_CNT_RETRAIN, WIDTH_NAME
from rpl_model import REG_CNT_REPLAY
from rpl_traffic import CheckError
from stack_phy import BIT, WORD
from test_stack_traffic import check_lpm_drops, check_rpl_counters, make_bench
from test_stack_width import widths_of


async def recover(bench, what):
    """Both ends back in L0 with a running RPL within T_train, then the widths at their targets."""
    await bench.cycles(4)
    await bench.wait_running(bench.training_bound() + 64, what)
    await bench.wait_widths(bench.negotiation_bound(), what)


def retrain_to_fall(bench, port, since):
    """Cycles from the RPL's ll_retrain_req pulse to the fall of ll_link_up at the same port."""
    requests = [cycle for cycle in port.retrain_cycles if cycle >= since]
    falls = [cycle for cycle, _ in port.fall_quiesced if requests and cycle >= requests[0]]
    if not requests or not falls:
        return None
    return falls[0] - requests[0]


async def lock_loss(bench):
    port = bench.rng.choice(bench.ports)
    lanes = [bench.rng.randrange(LANES_OF_WIDTH[bench.target(port)])]
    bench.log.info("cycle %d: lane %d from %s loses lock", bench.cycle, lanes[0], port.name)
    port.tx_channel.drop_lock(lanes, bench.rng.randint(20, 80))
    bench.record("lane loses lock on the way to %s" % port.peer.name)
    await recover(bench, "lock loss toward %s" % port.peer.name)


async def marker_corruption(bench):
    port = bench.rng.choice(bench.ports)
    old = bench.target(port)
    new = bench.rng.choice([width for width in widths_of(bench) if width != old])
    # more than half of the receiver's active lanes must lose the MARKER for the vote to fail
    port.tx_channel.corrupt(BT_MARKER, range(8), count=1)
    await bench.set_target(port, new)
    bench.log.info("cycle %d: %s %s -> %s with its MARKER corrupted", bench.cycle, port.name, WIDTH_NAME[old],
                   WIDTH_NAME[new])
    falls = len(port.peer.fall_quiesced)
    await bench.wait_until(lambda: len(port.peer.fall_quiesced) > falls, bench.negotiation_bound(),
                           "receive fault at %s on the corrupted MARKER" % port.peer.name)
    bench.record("corrupted MARKER toward %s" % port.peer.name)
    await recover(bench, "corrupted MARKER toward %s" % port.peer.name)


async def software_retrain(bench):
    port = bench.rng.choice(bench.ports)
    bench.log.info("cycle %d: CMD.RETRAIN at %s", bench.cycle, port.name)
    await bench.lpm_write(port, REG_CMD, CMD_RETRAIN)
    bench.record("software retraining at %s" % port.name)
    await recover(bench, "CMD.RETRAIN at %s" % port.name)


async def retry_limit(bench):
    """Every data word toward one end corrupted until the sender's RPL asks for retraining."""
    port = bench.rng.choice(bench.ports)
    since = bench.cycle
    requests = port.retrain_requests
    port.tx_channel.corrupt_data(range(8), bench.rng.choice((BIT, WORD)), count=100000)
    port.sender.set_rate(1.0)
    await bench.wait_until(lambda: port.retrain_requests > requests, 4000, "retry limit at %s" % port.name)
    port.tx_channel.data_requests.clear()
    bench.record("retry limit at %s" % port.name)
    await recover(bench, "retry limit at %s" % port.name)
    delay = retrain_to_fall(bench, port, since)
    bench.log.info("port %s: ll_link_up fell %s cycles after the RPL's retraining request", port.name, delay)
    if delay is None or delay > 2:
        raise CheckError("port %s: retraining requested by the RPL, ll_link_up fell %s cycles later (bound 2)"
                         % (port.name, delay))


EPISODES = {"lock": lock_loss, "marker": marker_corruption, "software": software_retrain, "retry": retry_limit}


@cocotb.test()
async def fault_trainings(dut):
    """Lock loss, corrupted MARKERs, CMD.RETRAIN and the RPL's retry limit between phases of random traffic."""
    bench = await make_bench(dut, variant=30)
    plan = list(EPISODES) * 2
    bench.rng.shuffle(plan)
    retrains = [await bench.lpm_read(port, REG_CNT_RETRAIN) for port in bench.ports]
    for kind in plan:
        bench.start_traffic(0.4, 1.0)
        await bench.cycles(bench.rng.randint(100, 300))
        await EPISODES[kind](bench)
        await check_lpm_drops(bench, "after %s" % kind)
    await bench.drain()
    bench.final_checks()
    bench.check_corrupt_accounting(exact=False)
    drops = sum(port.drop_pulses for port in bench.ports)
    replays = [await bench.rpl_read(port, REG_CNT_REPLAY) for port in bench.ports]
    bench.log.info("flits dropped by the LPMs %d, replay runs (A, B) %s, trainings (A, B) %s", drops, replays,
                   [port.training_times for port in bench.ports])
    if not drops:
        raise CheckError("no flit lost in flight in any fault training")
    await check_rpl_counters(bench)
    for port, before in zip(bench.ports, retrains):
        after = await bench.lpm_read(port, REG_CNT_RETRAIN)
        if after - before < len(plan):
            raise CheckError("port %s: LPM CNT_RETRAIN went from %d to %d over %d fault and requested trainings"
                             % (port.name, before, after, len(plan)))
        if port.flushes:
            raise CheckError("port %s: flush in a fault training" % port.name)
