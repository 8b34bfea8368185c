"""ENABLE cleared at port B in the cycle before a flit's last slot enters B's receive assembly."""

import cocotb

from olv_flows import follower_widths
from test_disable_hold import HoldPlan, hold_pair


def check_presented(cases, case):
    """The flit is presented in the cycle after its last slot entered, taken there, and not reported."""
    holds, result = cases.holds, case.result
    first = case.access + 2
    seen = holds.first_seen.get(case.seq)
    problems = []
    if seen != first:
        problems.append("flit %d first presented in cycle %s, expected %d" % (case.seq, seen, first))
    elif not holds.rx.get(first, (0, None, 0, 0))[2]:
        problems.append("m_rx_ready of port B low in cycle %d, the case needs it high" % first)
    if case.seq in [seq for _, seq, _ in result.drops]:
        problems.append("model drops flit %d" % case.seq)
    if case.count or case.pulses:
        problems.append("CNT_DROP of port B went up by %d with %d pulses, expected no drop" % (case.count, case.pulses))
    return problems


def check_dropped(cases, case):
    """The flit completes during a hold, so it is dropped and reported, and never presented."""
    holds, result = cases.holds, case.result
    problems = []
    if case.seq not in result.drops_for("hold"):
        problems.append("model does not drop flit %d for the hold (%s)" % (case.seq, result.drops))
    if case.seq in holds.first_seen:
        problems.append("flit %d presented in cycle %d" % (case.seq, holds.first_seen[case.seq]))
    if case.count < 1 or case.count != case.pulses or case.count != result.expected_drops:
        problems.append("CNT_DROP of port B went up by %d with %d pulses, model %d drops"
                        % (case.count, case.pulses, result.expected_drops))
    return problems


@cocotb.test()
@cocotb.parametrize(width=follower_widths())
async def flit_completed_after_clear(dut, width):
    """A flit's last slot enters port B's assembly in the cycle after the access phase, in L0.

    Without a hold the flit is presented two cycles after the access phase,
    in DISABLED, and taken. With a flit held from before the access phase,
    the flit completes during the hold and is dropped and reported.
    """
    cases = await hold_pair(dut, width, 90 + width, hold_drops=False)
    checks = [
        (HoldPlan("last slot after the access phase, no hold", -2, 0, phase="after"), check_presented),
        (HoldPlan("last slot after the access phase, hold from 3 before it", 3, 12, phase="after"), check_dropped),
    ]
    for plan, check in checks:
        case = await cases.run(plan)
        for text in check(cases, case):
            cases.failures.append("%s: %s" % (case.label, text))
            cases.bench.log.error("%s: %s", case.label, text)
    await cases.finish()
