"""ENABLE cleared at port B while B's link layer holds a received flit, in L0, in a requested training and at the edge cycles."""

import cocotb

from olv_const import CMD_RETRAIN, LANES_OF_WIDTH, REG_CMD, REG_CNT_DROP, WIDTH_NAME, WIDTH_X8
from olv_flows import bring_up, follower_widths, make_pair, negotiation_bound, set_transmit_width, settle_and_compare
from olv_hold import HoldModel, describe_drops
from olv_link import CheckError
from test_disable import EnableClear
from test_soak import DROP_SETTLE, Soak


class HoldPlan:
    """Where one case puts its hold and its ENABLE clear.

    The access phase of the write falls on the cycle in which a slot of one
    of port A's flits enters B's receive assembly: the flit's last slot
    (phase "last"), so it is presented in the next cycle, or its first slot
    (phase "first"). With phase "after" the flit's last slot enters in the
    cycle after the access phase. The hold starts lead cycles before the
    access phase (negative: after it) and lasts length cycles, or until port
    A sends at its width again after the training when length is None. A
    length of 0 is no hold.
    """

    def __init__(self, label, lead, length, phase="last", retrain=None, off=None):
        self.label = label
        self.lead = lead
        self.length = length
        self.phase = phase
        self.retrain = retrain
        self.off = off

    def expects_held(self):
        """Whether a flit is held in the cycle after the access phase."""
        return self.lead >= 0 or (self.lead == -1 and self.phase == "last")


class CaseResult:
    """One case as run: the access phase, the flit of A whose slot set it, the model's result and the drop counts."""

    def __init__(self, label, access, seq, result, count, pulses):
        self.label = label
        self.access = access
        self.seq = seq
        self.result = result
        self.count = count
        self.pulses = pulses


class HoldCases:
    def __init__(self, bench, model, width, hold_drops=True):
        self.bench = bench
        self.model = model
        self.width = width
        self.soak = Soak(bench, model)
        self.holds = HoldModel(bench, bench.b)
        self.failures = []
        self.hold_drops = 0 if hold_drops else None

    async def calibrated(self):
        await self.bench.wait_until(lambda: self.holds.current_latency(8) is not None, 400,
                                    "port B's delivery latency from port A")
        return self.holds.current_latency(8)

    async def drop_count(self):
        """CNT_DROP of port B and B's ll_rx_drop pulses since reset."""
        b = self.bench.b
        value = await self.bench.read(b, REG_CNT_DROP)
        return value, b.drop_pulses

    async def run(self, plan):
        bench, soak, holds = self.bench, self.soak, self.holds
        a, b = bench.a, bench.b
        label = "%s %s" % (WIDTH_NAME[self.width], plan.label)
        await bench.cycles(bench.rng.randint(30, 80))
        await self.calibrated()
        count_before, pulses_before = await self.drop_count()
        if count_before != pulses_before:
            self.failures.append("%s: CNT_DROP of port B read %d before the case, after %d pulses"
                                 % (label, count_before, pulses_before))
        for port in bench.ports:
            port.scoreboard.drops_allowed = True
        start = bench.cycle

        # the retraining request, then the write placed on a slot of port A
        earliest = bench.cycle + 4
        if plan.retrain:
            request = bench.cycle + 4
            soak.retrain_at(b, request, plan.retrain)
            earliest = request + 3 + max(plan.lead, 3)
        slots = (8 // LANES_OF_WIDTH[self.width])
        wanted = 0 if plan.phase == "first" else slots - 1
        shift = 2 if plan.phase == "after" else 1
        state = {"clear": None, "access": None, "hold": None, "seq": None}
        latency = holds.current_latency(1)

        def start_hold():
            if plan.length != 0:
                b.sink.hold(plan.length if plan.length is not None else 1 << 30)

        if plan.lead >= latency - shift:
            # The slot that sets the access phase leaves A too late to start
            # the hold after it, so the hold starts first and the write takes
            # the first slot at least lead cycles into it.
            state["hold"] = max(earliest - plan.lead, bench.cycle + 2)
            bench.at(state["hold"], start_hold)

        def place(cycle):
            if state["access"] is not None:
                return
            seen = holds.last_slot
            if seen is None or seen[0] != cycle or seen[2] != wanted or holds.current_latency(1) != latency:
                return
            access = cycle + latency - shift
            if state["hold"] is None:
                hold = access - plan.lead
                if access < earliest or min(access - 1, hold) <= cycle:
                    return
                bench.at(hold, start_hold)
            else:
                hold = state["hold"]
                if access < max(earliest, hold + plan.lead) or access - 1 <= cycle:
                    return
                if plan.length and access + 2 > hold + plan.length:
                    raise CheckError("bench: %s: no slot of port A in the hold from cycle %d" % (label, hold))
            clear = EnableClear(bench, b, soak.partial["B"], label)
            clear.schedule(access)
            holds.note_clear(access)
            bench.at(access + 1, lambda: soak.enabled.__setitem__("B", False))
            state.update(clear=clear, access=access, hold=hold, seq=seen[1])

        bench.hooks.append(place)
        await bench.wait_until(lambda: state["access"] is not None, 400, "%s: a slot of port A to place the write on"
                               % label)
        bench.hooks.remove(place)
        clear, access = state["clear"], state["access"]

        # an open hold ends 40 cycles after port A sends at its width again
        release = {}

        def open_hold(cycle):
            if "cycle" in release:
                return
            rises = [rise for rise, _ in holds.rises if rise > access]
            seen = holds.last_slot
            if rises and seen is not None and seen[0] == cycle and seen[0] > rises[0] and seen[3] == slots:
                release["cycle"] = cycle + 40
                bench.at(cycle + 40, b.sink.release)

        off = plan.off or max(60, (plan.length or 0) + 20) + bench.rng.randint(0, 100)
        if plan.length is None:
            bench.hooks.append(open_hold)
        soak.enabled["B"] = True
        await soak.return_from_disable(clear, (b, access, off), label)
        enabled = bench.cycle
        holds.note_enable(enabled)
        try:
            await soak.wait_quiet(bench.cycle, 2 * soak.train_bound() + soak.entry_slack(), label)
        except CheckError as error:
            if "link A 5 B 5" not in str(error):
                raise
            # Port A's training can fail while B is disabled and end in
            # LINK_DOWN with B's TRAIN already on its lanes, so it has no
            # edge to leave by (Reset of one port), and software retrains.
            bench.log.info("%s: both ports in LINK_DOWN, CMD.RETRAIN at port B", label)
            await bench.write(b, REG_CMD, CMD_RETRAIN)
            await soak.wait_quiet(bench.cycle, 2 + soak.entry_slack() + soak.train_bound(), label)
        self.model.train()
        await settle_and_compare(bench, self.model, negotiation_bound(bench), ("link", "tx_width", "rx_width"),
                                 hold=50)
        if plan.length is None:
            await bench.wait_until(lambda: "cycle" in release and bench.cycle > release["cycle"], 2000,
                                   "%s: port A sending at %s again" % (label, WIDTH_NAME[self.width]))
            bench.hooks.remove(open_hold)
        clear.close()
        clear.report_taken()
        self.failures += clear.failures
        await bench.cycles(DROP_SETTLE)

        end = bench.cycle
        result = holds.evaluate(start, end)
        count_after, pulses_after = await self.drop_count()
        value = count_after - count_before
        pulses = pulses_after - pulses_before
        problems = list(result.problems)
        if result.undecided:
            problems.append("bench: %d flits whose drop the model can't decide" % result.undecided)
        low, high = result.expected_drops, result.expected_drops + result.undecided
        if value != pulses or not low <= value <= high:
            problems.append("CNT_DROP of port B went up by %d, %d pulses, model %d%s"
                            % (value, pulses, low, " to %d" % high if high != low else ""))

        bench.log.info("%s: latency %d, write in cycle %d, %s, held %s, dropped %s, lost without a report %d, "
                       "CNT_DROP +%d, pulses in %s, B disabled for %d cycles", label, latency, access,
                       "no hold" if plan.length == 0 else "hold from %d" % state["hold"], result.held,
                       describe_drops(result.drops), len(result.silent), value, result.pulses, off)
        for text in problems:
            self.failures.append("%s: %s" % (label, text))
            bench.log.error("%s: %s", label, text)

        # the case landed where it should
        held = result.held_at(access + 1)
        if plan.expects_held() and held is None:
            raise CheckError("bench: %s: no flit held in cycle %d, the cycle after the access phase" % (label, access + 1))
        if bool(holds.link.get(access)) == bool(plan.retrain):
            raise CheckError("bench: %s: ll_link_up of port B %d in the access phase" % (label, holds.link.get(access)))
        if self.hold_drops is not None:
            self.hold_drops += len(result.drops_for("hold"))
        if plan.length is None:
            rise = [cycle for cycle, up in sorted(holds.link.items()) if cycle > enabled and up]
            if not rise or result.held_at(rise[0]) is None:
                raise CheckError("bench: %s: no flit held when port B was back in L0 (cycle %s)"
                                 % (label, rise[0] if rise else None))
            later = [seq for cycle, seq, reason in result.drops if cycle is None or cycle > enabled]
            if not later:
                raise CheckError("bench: %s: no flit after the training reached port B during the hold" % label)

        for port in bench.ports:
            port.scoreboard.drops_allowed = False
        return CaseResult(label, access, state["seq"], result, value, pulses)

    async def finish(self):
        bench = self.bench
        self.holds.close()
        if self.hold_drops == 0:
            self.failures.append("bench: no flit entered port B's assembly during a hold in any case")
        try:
            await bench.drain()
            bench.final_checks()
            await bench.check_drop_counters()
        except CheckError as error:
            self.failures.append(str(error))
        if self.failures:
            raise CheckError("; ".join(self.failures))


async def hold_pair(dut, width, variant, hold_drops=True):
    bench, model = await make_pair(dut, variant=variant)
    await bring_up(bench, model)
    if width != WIDTH_X8:
        await set_transmit_width(bench, model, width)
    cases = HoldCases(bench, model, width, hold_drops)
    bench.a.source.set_rate(1.0)
    bench.b.source.set_rate(0.3)
    return cases


@cocotb.test()
@cocotb.parametrize(width=follower_widths())
async def held_flit_in_requested_training(dut, width):
    """Port B retrains and keeps delivering port A's flits with ll_link_up low, holds one, and ENABLE is cleared.

    The request is CMD.RETRAIN, or a rising edge of ll_retrain_req in two
    cases. The held flit stays on m_rx through DISABLED until m_rx_ready
    rises, is not reported, and every later flit with a slot entering
    during the hold is reported once.
    """
    cases = await hold_pair(dut, width, 60 + width)
    plans = [HoldPlan("CMD.RETRAIN, hold from %d before the write" % lead, lead, 14, retrain="cmd")
             for lead in (3, 1, 0, -1)]
    plans += [HoldPlan("ll_retrain_req, hold from %d before the write" % lead, lead, 14, retrain="pin")
              for lead in (2, 0)]
    for plan in plans:
        await cases.run(plan)
    await cases.finish()


@cocotb.test()
@cocotb.parametrize(width=follower_widths())
async def held_flit_at_enable_clear(dut, width):
    """Port B holds a flit for 16 cycles in L0 under full traffic from A, and the write lands in the hold."""
    cases = await hold_pair(dut, width, 50 + width)
    for lead in (3, 6, 9):
        await cases.run(HoldPlan("L0, hold from %d before the write" % lead, lead, 16))
    await cases.finish()


@cocotb.test()
@cocotb.parametrize(width=follower_widths())
async def held_flit_through_training(dut, width):
    """ENABLE is set again while the flit is still held, and the hold lasts into L0 after the training.

    The flit stays presented through the training and is taken first, and
    every flit of the new training with a slot entering during the hold is
    dropped and reported.
    """
    cases = await hold_pair(dut, width, 70 + width)
    await cases.run(HoldPlan("L0, hold through the training", 2, None, off=40))
    await cases.run(HoldPlan("CMD.RETRAIN, hold through the training", 2, None, retrain="cmd", off=80))
    await cases.finish()


@cocotb.test()
@cocotb.parametrize(width=follower_widths())
async def hold_at_clear_edges(dut, width):
    """The hold starts in the access phase or in the cycle after it, in L0, with a flit held from then on.

    The write lands on the cycle in which a flit's last slot enters the
    assembly, so that flit is first presented in the cycle after the access
    phase and held there. At x4 and x2 the write also lands on a flit's
    first slot with the hold from the access phase, so that flit is in the
    assembly while the one before it is held.
    """
    cases = await hold_pair(dut, width, 80 + width, hold_drops=False)
    plans = [HoldPlan("last slot in the access phase, hold from %d after it" % -lead, lead, 10) for lead in (0, -1)]
    if width != WIDTH_X8:
        plans.append(HoldPlan("first slot in the access phase, hold from it", 0, 10, phase="first"))
    for plan in plans:
        await cases.run(plan)
    await cases.finish()
