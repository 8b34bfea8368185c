"""L0s entry and exit: the exit latency target, failed exits, a lane relocking in the FTS run and the idle-timer expiry cycle."""

import cocotb

from olv_const import (
    BT_EIDLE,
    BT_FTS,
    CMD_WAKE,
    CTRL_L0S_EN,
    LANES_OF_WIDTH,
    PS_P0,
    PS_P0S,
    REG_CMD,
    REG_CNT_RETRAIN,
    REG_L0S_IDLE,
    REG_L1_IDLE,
    TXS_L0S,
    WIDTH_NAME,
    WIDTH_X2,
    WIDTH_X4,
    WIDTH_X8,
)
from olv_flows import (
    FULL,
    LONG_IDLE,
    bring_up,
    burst_done,
    entry_bound,
    in_l0s,
    l0s_possible,
    l1_bound,
    make_pair,
    negotiation_bound,
    settle_and_compare,
    stop_traffic,
    training_bound,
    wait_l1,
    wake_and_check,
)
from olv_link import CheckError
from olv_measure import L0S_EXIT_MARGIN


async def measure_exit(bench, port):
    """Present a flit to a transmitter in L0s; cycles until its first word is on phy_tx_data."""
    start = bench.cycle + 1
    taken_before = port.source.taken_total
    port.source.present_at(start)
    await bench.wait_until(lambda: port.last_data_cycle >= start, 2000, "flit sent after L0s")
    first_word = port.last_data_cycle
    await bench.wait_until(lambda: port.source.taken_total > taken_before, 100, "flit taken after L0s")
    return first_word - start


@cocotb.test()
@cocotb.parametrize(width=[WIDTH_X8, WIDTH_X4])
async def l0s_exit_latency(dut, width):
    bench, model = await make_pair(dut, variant=width)
    await bring_up(bench, model, l0s=True)
    if width != WIDTH_X8:
        for port in bench.ports:
            await bench.set_target(port, width)
            model.width_change(port.name, width)
        await settle_and_compare(bench, model, negotiation_bound(bench), FULL, hold=0)
    retrains = {port.name: await bench.read(port, REG_CNT_RETRAIN) for port in bench.ports}
    for port, peer_build in zip(bench.ports, bench.builds[::-1]):
        status = await bench.status(port)
        if status["peer_l0s"] != int(peer_build.has_l0s):
            raise CheckError("port %s: STATUS peer L0s bit %d" % (port.name, status["peer_l0s"]))
    limit = bench.phy_config.p0s_exit_latency + bench.timeouts.fts_count + L0S_EXIT_MARGIN
    worst = 0
    for burst in range(16):
        for port in bench.ports:
            port.source.set_rate(bench.rng.choice((0.5, 1.0)), limit=port.source.taken_total + bench.rng.randint(5, 80))
        await bench.wait_until(lambda: all(burst_done(port) for port in bench.ports), 2000, "burst sent")
        port = bench.rng.choice(bench.ports)
        if not l0s_possible(bench, port):
            await bench.cycles(entry_bound(bench) + 50)
            if port.tx_power.mask_in(PS_P0S) or port.tx_counts.get(BT_EIDLE, 0):
                raise CheckError("port %s entered L0s where it can't" % port.name)
            status = await bench.status(port)
            if status["tx_l0s"] != 0:
                raise CheckError("port %s: L0s substate %d where L0s is impossible" % (port.name, status["tx_l0s"]))
            continue
        await bench.wait_until(lambda: in_l0s(bench, model, port), entry_bound(bench), "port %s in L0s" % port.name)
        status = await bench.status(port)
        peer_status = await bench.status(port.peer)
        if status["tx_l0s"] != TXS_L0S or not peer_status["rx_follow_l0s"]:
            raise CheckError(
                "port %s in L0s: STATUS substate %d, peer following %d"
                % (port.name, status["tx_l0s"], peer_status["rx_follow_l0s"])
            )
        await bench.cycles(bench.rng.randint(0, 40))
        fts_before = port.tx_counts.get(BT_FTS, 0)
        latency = await measure_exit(bench, port)
        fts_sent = port.tx_counts.get(BT_FTS, 0) - fts_before
        worst = max(worst, latency)
        bench.log.info("port %s L0s exit: flit taken %d cycles after it was presented, limit %d, %d FTS slots",
                       port.name, latency, limit, fts_sent)
        if latency > limit:
            raise CheckError("port %s: L0s exit took %d cycles, limit %d" % (port.name, latency, limit))
        if fts_sent != bench.timeouts.fts_count:
            raise CheckError("port %s sent %d FTS slots, FTS_COUNT is %d" % (port.name, fts_sent, bench.timeouts.fts_count))
    bench.log.info("worst L0s exit %d cycles, limit %d (P0s exit latency %d, FTS_COUNT %d)",
                   worst, limit, bench.phy_config.p0s_exit_latency, bench.timeouts.fts_count)
    await bench.drain()
    bench.final_checks()
    await bench.check_drop_counters()
    for port in bench.ports:
        count = await bench.read(port, REG_CNT_RETRAIN)
        if count != retrains[port.name]:
            raise CheckError("port %s trained again during L0s exits" % port.name)
    await settle_and_compare(bench, model, 100, FULL)


@cocotb.test()
async def l0s_across_width_changes(dut):
    """Width changes under traffic, each followed by an L0s entry and exit of the port that changed.

    The exit latency is checked at every width the seed reaches, x2
    included. At full lane width this is also the run that the gate-level
    comparison repeats on the netlist.
    """
    bench, model = await make_pair(dut, variant=7)
    await bring_up(bench, model, l0s=True)
    widths = [WIDTH_X8, WIDTH_X4]
    if all(build.has_x2 for build in bench.builds):
        widths.append(WIDTH_X2)
    limit = bench.phy_config.p0s_exit_latency + bench.timeouts.fts_count + L0S_EXIT_MARGIN
    retrains = {port.name: await bench.read(port, REG_CNT_RETRAIN) for port in bench.ports}
    exits = {}
    for step in range(6):
        # width change under traffic
        port = bench.rng.choice(bench.ports)
        old = model.ports[port.name].tx_width
        target = bench.rng.choice([width for width in widths if width != old])
        for each in bench.ports:
            each.source.set_rate(bench.rng.choice((0.5, 1.0)))
        await bench.cycles(bench.rng.randint(10, 60))
        await bench.set_target(port, target)
        model.width_change(port.name, target)
        bench.log.info("step %d: port %s %s -> %s", step, port.name, WIDTH_NAME[old], WIDTH_NAME[target])
        await settle_and_compare(bench, model, negotiation_bound(bench), FULL, hold=0)

        # idle until the transmitter is in L0s, then a flit wakes it
        for each in bench.ports:
            each.source.set_rate(1.0, limit=each.source.taken_total + bench.rng.randint(5, 40))
        await bench.wait_until(lambda: all(burst_done(each) for each in bench.ports), 2000, "burst sent")
        if not l0s_possible(bench, port):
            await bench.cycles(entry_bound(bench) + 50)
            if port.tx_power.mask_in(PS_P0S) or port.tx_counts.get(BT_EIDLE, 0):
                raise CheckError("port %s entered L0s where it can't" % port.name)
            continue
        await bench.wait_until(lambda: in_l0s(bench, model, port), entry_bound(bench), "port %s in L0s" % port.name)
        await bench.cycles(bench.rng.randint(0, 40))
        latency = await measure_exit(bench, port)
        exits.setdefault(WIDTH_NAME[target], []).append(latency)
        bench.log.info("port %s L0s exit at %s: %d cycles, limit %d", port.name, WIDTH_NAME[target], latency, limit)
        if latency > limit:
            raise CheckError("port %s: L0s exit at %s took %d cycles, limit %d"
                             % (port.name, WIDTH_NAME[target], latency, limit))
    bench.log.info("L0s exits by width: %s", exits)
    await bench.drain()
    bench.final_checks()
    await bench.check_drop_counters()
    for port in bench.ports:
        if await bench.read(port, REG_CNT_RETRAIN) != retrains[port.name]:
            raise CheckError("port %s trained again during the width changes and L0s exits" % port.name)
    await settle_and_compare(bench, model, 100, FULL)


@cocotb.test()
async def p0_never_acknowledged_on_exit(dut):
    bench, model = await make_pair(dut)
    if not l0s_possible(bench, bench.a):
        bench.log.info("build without L0s: nothing to test")
        return
    await bring_up(bench, model, l0s=True)
    bench.a.source.set_rate(1.0, limit=100)
    bench.b.source.set_rate(0.5)
    await bench.wait_until(lambda: bench.a.source.taken_total >= 100, 2000, "traffic")
    await bench.wait_until(lambda: in_l0s(bench, model, bench.a), entry_bound(bench), "port A in L0s")
    lane = 5
    bench.stick_power(bench.a, [lane], transmit=True)
    model.fail_lanes("A", [lane])
    bench.a.source.set_rate(1.0, limit=bench.a.source.taken_total + 100)
    await bench.wait_until(lambda: not bench.a.link_up, bench.timeouts.exit_timeout + 100, "training at port A")
    model.train()
    await bench.wait_link_up(training_bound(bench))
    await settle_and_compare(bench, model, negotiation_bound(bench), FULL)
    await bench.drain()
    bench.final_checks()
    await bench.check_drop_counters()


@cocotb.test()
async def flit_in_idle_expiry_cycle(dut):
    """A flit presented in the cycle the L0s idle timer expires keeps the transmitter in L0."""
    bench, model = await make_pair(dut)
    if not l0s_possible(bench, bench.a):
        bench.log.info("build without L0s: nothing to test")
        return
    await bring_up(bench, model, l0s=True)
    bench.b.source.set_rate(0.0)
    idle = bench.timeouts.l0s_idle
    entered = {}
    for offset in (-2, -1, 0, 1, 2, 3):
        bench.a.source.set_rate(1.0, limit=bench.a.source.taken_total + 20)
        await bench.wait_until(lambda: burst_done(bench.a), 500, "burst")
        last = bench.a.source.last_taken_cycle
        eidle_before = bench.a.tx_counts.get(BT_EIDLE, 0)
        start = last + idle + offset
        taken_before = bench.a.source.taken_total
        seen = {}
        active = (1 << LANES_OF_WIDTH[model.ports["A"].tx_width]) - 1

        def watch(cycle):
            port = bench.a
            if cycle < start:
                return
            if "idle" not in seen and port.tx_eidle & active == active:
                seen["idle"] = cycle
            if "idle" in seen and "request" not in seen and all(
                (port.tx_req >> (2 * lane)) & 3 == PS_P0 for lane in range(8) if (active >> lane) & 1
            ):
                seen["request"] = cycle
            if "request" in seen and "p0" not in seen and port.tx_power.mask_in(PS_P0) & active == active:
                seen["p0"] = cycle

        bench.hooks.append(watch)
        bench.a.source.present_at(start)
        await bench.wait_until(lambda: bench.a.source.taken_total > taken_before, 2000, "flit taken")
        bench.hooks.remove(watch)
        # A flit that comes during the entry starts the exit once the entry is
        # complete, so it is measured from the cycle the lanes went idle, with
        # the P0s exit time taken at the pins.
        begin = max(start, seen.get("idle", start))
        latency = bench.a.source.last_taken_cycle - begin
        p0s_exit = seen["p0"] - seen["request"] if "p0" in seen else 0
        limit = p0s_exit + bench.timeouts.fts_count + L0S_EXIT_MARGIN
        entered[offset] = bench.a.tx_counts.get(BT_EIDLE, 0) > eidle_before
        bench.log.info("flit presented %+d cycles from the expiry cycle: L0s entered %s, taken after %d cycles, "
                       "limit %d", offset, entered[offset], latency, limit)
        if latency > limit:
            raise CheckError("flit at offset %+d taken after %d cycles, limit %d" % (offset, latency, limit))
        await bench.cycles(idle + 100)
    await bench.drain()
    bench.final_checks()
    await bench.check_drop_counters()
    if any(entered[offset] for offset in (-2, -1, 0)):
        raise CheckError("L0s entered although a flit came in or before the expiry cycle: %s" % entered)
    if not all(entered[offset] for offset in (2, 3)):
        raise CheckError("L0s not entered for a flit well after the expiry cycle: %s" % entered)


@cocotb.test()
async def l1_and_l0s_expire_together(dut):
    """When both idle timers expire in one cycle the L1 request goes first."""
    bench, model = await make_pair(dut)
    await bring_up(bench, model, l0s=True, l1=True)
    idle = 400
    # port B stays out of L0s, so its EIDLE does not restart A's L1 timer
    await bench.set_ctrl(bench.b, bench.b.ctrl & ~CTRL_L0S_EN)
    await bench.write(bench.a, REG_L0S_IDLE, idle)
    await bench.write(bench.a, REG_L1_IDLE, idle)
    await bench.write(bench.b, REG_L1_IDLE, LONG_IDLE)
    # only port A sends, so both of its timers start from its own last flit
    bench.b.source.set_rate(0.0)
    bench.a.source.set_rate(1.0, limit=bench.a.source.taken_total + 50)
    await bench.wait_until(lambda: bench.a.source.taken_total >= bench.a.source.limit, 400, "burst")
    await stop_traffic(bench)
    since = bench.a.source.last_taken_cycle
    await bench.wait_until(lambda: bench.a.quiesce_req, idle + 200, "port A in L1_ENTRY")
    eidles = [block for cycle, block, _ in bench.a.tx_blocks if block.type == BT_EIDLE and cycle > since]
    if any(block.field("eidle_l1") == 0 for block in eidles):
        raise CheckError("port A sent EIDLE for L0s although the L1 timer expired in the same cycle")
    await wait_l1(bench, model, l1_bound(bench))
    await bench.write(bench.a, REG_CMD, CMD_WAKE)
    await wake_and_check(bench, model)
    await bench.drain()
    bench.final_checks()
    await bench.check_drop_counters()


class FtsLaneDrop:
    """Drops the first receive lane of port B that delivers an FTS on an exit, and follows its relock."""

    def __init__(self, bench, active, down, relock_latency, late):
        self.bench = bench
        self.port = bench.b
        self.channel = bench.channel_ab
        self.active = (1 << active) - 1
        self.down = down
        self.relock_latency = relock_latency
        self.late = late
        self.fts_seen = 0
        self.lane = None
        self.old_latency = None
        self.following = None
        self.relocked = None
        self.fts_after_relock = False

    def fts_lanes(self):
        port = self.port
        lanes = port.next_rx_ctrl & port.next_rx_lock & self.active
        mask = 0
        for lane in range(8):
            if lanes >> lane & 1 and (port.next_rx_data >> (lane * self.bench.lane_w)) & 0xFF == BT_FTS:
                mask |= 1 << lane
        return mask

    def watch(self, cycle):
        fts = self.fts_lanes()
        if self.lane is None:
            if fts:
                self.lane = (fts & -fts).bit_length() - 1
                self.old_latency = self.channel.latency[self.lane]
                self.channel.drop_lock([self.lane], self.down, self.relock_latency)
            self.fts_seen |= fts
            return
        bit = 1 << self.lane
        others = self.active & ~bit
        if self.following is None:
            if self.port.next_rx_lock & bit:
                raise CheckError("bench: lane %d still locked after its drop" % self.lane)
            # Some other lane has no FTS yet where port B sees the drop, so B
            # still follows and the lane's first FTS no longer counts.
            self.following = (self.fts_seen | fts) & others != others
            if self.late or not self.following:
                self.port.peer.scoreboard.drops_allowed = True
        self.fts_seen |= fts
        if self.relocked is None:
            if self.port.next_rx_lock & bit:
                self.relocked = cycle
                if fts & bit:
                    self.fts_after_relock = True
        elif fts & bit:
            self.fts_after_relock = True


@cocotb.test()
@cocotb.parametrize(width=[WIDTH_X8, WIDTH_X4], relock=["early", "late"])
async def lane_relocks_in_fts_run(dut, width, relock):
    """A receive lane drops lock after its first FTS and relocks at the other end of the latency window."""
    late = relock == "late"
    bench, model = await make_pair(dut, variant=2 * width + late)
    bench.exact_drop_reports()
    if not l0s_possible(bench, bench.a):
        bench.log.info("build without L0s: nothing to test")
        return
    await bring_up(bench, model, l0s=True)
    a, b = bench.a, bench.b
    if width != WIDTH_X8:
        await bench.set_target(a, width)
        model.width_change("A", width)
        await settle_and_compare(bench, model, negotiation_bound(bench), FULL, hold=0)
    b.source.set_rate(0.0)
    config = bench.phy_config
    timeouts = bench.timeouts
    low = config.base_latency
    high = low + config.skew
    active = LANES_OF_WIDTH[width]
    for attempt in range(4):
        await bench.wait_until(lambda: in_l0s(bench, model, a), entry_bound(bench) + 200, "port A in L0s")
        await bench.cycles(bench.rng.randint(10, 40))
        start, relock_latency = (low, high) if attempt % 2 == 0 else (high, low)
        for lane in range(active):
            bench.channel_ab.next_latency[lane] = start
        # a late relock comes after the last FTS has passed the lane
        down = timeouts.fts_count + 2 if late else bench.rng.randint(1, 3)
        drop = FtsLaneDrop(bench, active, down, relock_latency, late)
        retrains = await bench.read(b, REG_CNT_RETRAIN)
        fall_before = b.link_up_fall
        bench.hooks.append(drop.watch)
        a.source.set_rate(1.0, limit=a.source.taken_total + 100)
        await bench.wait_until(lambda: drop.relocked is not None, 400, "lane drop and relock at port B")
        await bench.cycles(timeouts.exit_timeout + 50)
        bench.hooks.remove(drop.watch)
        trained = b.link_up_fall != fall_before
        bench.log.info(
            "exit %d: lane %d dropped for %d cycles after its first FTS, latency %d to %d, relocked at cycle %d, "
            "B still following %s, FTS after relock %s, B trained %s",
            attempt, drop.lane, down, drop.old_latency, bench.channel_ab.latency[drop.lane], drop.relocked,
            drop.following, drop.fts_after_relock, trained,
        )
        if drop.old_latency != start or bench.channel_ab.latency[drop.lane] != relock_latency:
            raise CheckError("bench: lane %d latency %d to %d, wanted %d to %d" % (
                drop.lane, drop.old_latency, bench.channel_ab.latency[drop.lane], start, relock_latency))
        if drop.fts_after_relock == late:
            raise CheckError("bench: lane %d relocked %s the FTS run" % (drop.lane, "inside" if late else "after"))
        if drop.following and not late and trained:
            raise CheckError("port B trained although lane %d relocked with FTS blocks still to come" % drop.lane)
        if late and not trained:
            raise CheckError("port B did not train although lane %d got no FTS after it relocked" % drop.lane)
        if trained:
            model.train()
            await bench.wait_until(lambda: not a.link_up, training_bound(bench), "port A leaving L0")
            await bench.wait_link_up(training_bound(bench))
            for port in bench.ports:
                took = port.link_up_rise - port.link_up_fall
                if took > training_bound(bench, port):
                    raise CheckError("port %s: training took %d cycles, bound %d" % (
                        port.name, took, training_bound(bench, port)))
            await settle_and_compare(bench, model, negotiation_bound(bench), FULL)
        await bench.wait_until(lambda: burst_done(a), 2000, "burst sent")
        await bench.cycles(50)
        a.scoreboard.drops_allowed = False
        count = await bench.read(b, REG_CNT_RETRAIN)
        if count != retrains + int(trained):
            raise CheckError("port B: CNT_RETRAIN went from %d to %d, trained %s" % (retrains, count, trained))
    await bench.drain()
    bench.final_checks()
    await bench.check_drop_counters()
