"""A receive L0s exit that must fail: one lane locks only after the FTS run."""

import cocotb

from olv_const import LANES_OF_WIDTH, REG_CNT_RETRAIN
from olv_flows import (
    FULL,
    bring_up_follower,
    burst_done,
    exit_counters,
    exit_timeouts,
    follower_widths,
    l0s_exit,
    make_pair,
    negotiation_bound,
    settle_and_compare,
    training_bound,
)
from olv_link import CheckError


@cocotb.test()
@cocotb.parametrize(width=follower_widths())
async def lane_locks_after_fts_run(dut, width):
    """A random active lane of B locks on the first word after the 12 FTS, a chunk of the first flit.

    B must train when its receive L0s timer expires. Drop reports must not
    exceed the flits with a chunk received on a locked lane, every other
    flit must be delivered once and in order or be lost in the fault
    window, and the link must come back to L0 with one training counted at
    each port.
    """
    timeouts = exit_timeouts(12)
    bench, model = await make_pair(dut, timeouts=timeouts, variant=width)
    a, b = bench.a, bench.b
    b.source.set_rate(0.0)
    await bring_up_follower(bench, model, width)
    lanes = LANES_OF_WIDTH[width]
    late = bench.rng.randrange(lanes)
    before = {port.name: await exit_counters(bench, port) for port in bench.ports}

    plan = {lane: (3, None) for lane in range(lanes)}
    plan[late] = (timeouts.fts_count, None)
    a.scoreboard.drops_allowed = True
    watch = await l0s_exit(bench, model, plan, flits=4, training_expected=True)
    watch.check_plan(plan)
    if watch.fts_count(late) or late not in watch.first_data:
        raise CheckError("bench: lane %d delivered FTS in %s while locked, wanted none and then data"
                         % (late, watch.fts[late]))

    model.train()
    await bench.wait_link_up(training_bound(bench))
    await settle_and_compare(bench, model, negotiation_bound(bench), FULL)
    a.scoreboard.drops_allowed = False
    for port in bench.ports:
        count = await bench.read(port, REG_CNT_RETRAIN)
        if count != before[port.name]["retrain"] + 1:
            raise CheckError("port %s: CNT_RETRAIN went from %d to %d"
                             % (port.name, before[port.name]["retrain"], count))
    a.source.set_rate(1.0, limit=a.source.taken_total + 20)
    await bench.wait_until(lambda: burst_done(a), 400, "flits after the training")
    await bench.drain()
    bench.final_checks()
    await bench.check_drop_counters()

    # The timer counts from the first cycle lane 0 is out of electrical idle,
    # and the port is in TRAINING, with ll_link_up low, at most EXIT_TIMEOUT
    # cycles later. Checked last, so a miss does not hide the checks above.
    expiry = watch.eidle_fall[0] + timeouts.exit_timeout
    bench.log.info("port B: lane 0 out of electrical idle from cycle %d, ll_link_up low from %d, bound %d",
                   watch.eidle_fall[0], watch.link_fall, expiry)
    if not expiry - 1 <= watch.link_fall <= expiry:
        raise CheckError("port B: ll_link_up low from cycle %d, %d cycles after lane 0 left electrical idle, "
                         "beyond EXIT_TIMEOUT (%d)"
                         % (watch.link_fall, watch.link_fall - watch.eidle_fall[0], timeouts.exit_timeout))
