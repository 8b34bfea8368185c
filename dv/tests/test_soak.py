"""Random state changes at both ports of a pair under random traffic and receive holds."""

import os
import random

import cocotb

from olv_const import (
    CMD_RETRAIN,
    CMD_WAKE,
    CTRL_L0S_EN,
    CTRL_L1_EN,
    IRQ_L1_ENTERED,
    IRQ_L1_EXITED,
    LANES_OF_WIDTH,
    LINK_DISABLED,
    LINK_L0,
    PS_P0S,
    REG_CMD,
    REG_CNT_RETRAIN,
    REG_IRQ_STATUS,
    WIDTH_X2,
    WIDTH_X4,
    WIDTH_X8,
)
from olv_flows import (
    FULL,
    bring_up,
    follower_widths,
    in_l1_phy,
    l0s_possible,
    make_pair,
    negotiation_bound,
    settle_and_compare,
)
from olv_hold import HoldModel, describe_drops
from olv_link import CheckError
from test_disable import EnableClear, PartialFlit

# cycles a port's ll_retrain_req is held high
PULSE = 3

# cycles after an episode in which late drop reports still belong to it
DROP_SETTLE = 32

# one-way latency L at the late end of the PHY window, with the pin stages
LINK_LATENCY = 8

# events of an episode, with their weights
EVENTS = {
    "retrain": 5,
    "lane_lost": 3,
    "enable": 2,
    "width": 5,
    "timers": 2,
    "hold": 3,
}

# events placed around an L0s exit, with their weights
EXIT_EVENTS = {
    "retrain": 4,
    "lane_lost": 2,
    "enable": 2,
    "width": 2,
    "hold": 2,
    "none": 2,
}


def draw(rng, weights):
    names = sorted(weights)
    return rng.choices(names, [weights[name] for name in names])[0]


def legal_timers(rng, p0s_exit_latency):
    """Random timer values that keep every relation of the Timeouts section for the PHY model."""
    values = {}
    values["cfg_count"] = rng.randint(0, 15)
    values["lock_timeout"] = rng.randint(200, 600)
    values["cfg_timeout"] = rng.randint(2 * LINK_LATENCY + 16 + 32, 600)
    values["resp_timeout"] = rng.randint(2 * LINK_LATENCY + 32, 200)
    values["retry_count"] = rng.randint(1, 4)
    values["upshift_timeout"] = rng.randint(200, 600)
    values["l1_hs_timeout"] = rng.randint(160, 400)
    values["l0s_idle"] = rng.randint(2 * LINK_LATENCY + max(values["cfg_count"], 1) + 16, 200)
    values["l1_idle"] = rng.randint(300, 3000)
    # the relock plans draw R up to FTS_COUNT - 3
    values["fts_count"] = rng.randint(8, 24)
    least = max(2 * values["fts_count"] + 13, p0s_exit_latency + 8, 24)
    values["exit_timeout"] = rng.randint(least, least + 80)
    return values


class LinkWatch:
    """Checks at the pins of both ports on every cycle.

    A flit is taken only while ENABLE is set, and with ll_link_up low only if
    it is the flit in progress when the port left L0, which the transmitter
    completes (Training, Transmit side). Each fall and rise of ll_link_up is
    logged, and a flit presented to a transmitter in L0s must be on its lanes
    within EXIT_TIMEOUT + FTS_COUNT + 8 cycles.
    """

    def __init__(self, soak):
        self.soak = soak
        self.bench = soak.bench
        self.falls = {port.name: [] for port in self.bench.ports}
        self.rises = {port.name: [] for port in self.bench.ports}
        self.was_up = {port.name: 0 for port in self.bench.ports}
        self.was_valid = {port.name: False for port in self.bench.ports}
        # whether a flit is on the lanes, and ll_link_up at its first slot
        self.in_flit = {port.name: False for port in self.bench.ports}
        self.started_up = {port.name: False for port in self.bench.ports}
        self.wakes = {port.name: None for port in self.bench.ports}
        self.exits = 0
        self.in_l0s = {port.name: False for port in self.bench.ports}
        self.plans = {port.name: None for port in self.bench.ports}
        self.planned_exits = 0
        self.errors = []
        self.taken_errors = []
        self.bench.hooks.append(self.watch)

    def error(self, text):
        self.errors.append("cycle %d: %s" % (self.bench.cycle, text))
        self.bench.fail(text)

    def taken(self, text):
        """A flit taken out of L0 fails the test at its end, so the run goes on to find other failures."""
        self.taken_errors.append("cycle %d: %s" % (self.bench.cycle, text))
        self.bench.log.error("cycle %d: %s", self.bench.cycle, text)

    def watch(self, cycle):
        soak = self.soak
        for port in self.bench.ports:
            name = port.name

            # A flit's slots leave in consecutive cycles, so a cycle without a
            # data slot on lane 0 ends an abandoned one.
            data_slot = not port.tx_ctrl & 1 and not port.tx_eidle & 1
            if data_slot and not self.in_flit[name]:
                self.in_flit[name] = True
                self.started_up[name] = bool(port.link_up)
            elif not data_slot:
                self.in_flit[name] = False

            # flits taken with ENABLE set, and out of L0 only to complete one in progress
            if port.tx_ready and port.valid_now:
                if not port.link_up and not (self.in_flit[name] and self.started_up[name]):
                    self.taken("port %s: flit %d taken with ll_link_up low, not in progress in L0"
                               % (name, port.source.next_seq - 1))
                if not soak.enabled[name]:
                    self.taken("port %s: flit %d taken with ENABLE clear" % (name, port.source.next_seq - 1))
                self.in_flit[name] = False

            # link changes
            if port.link_up != self.was_up[name]:
                (self.rises if port.link_up else self.falls)[name].append(cycle)
                self.was_up[name] = port.link_up
                if not port.link_up:
                    self.wakes[name] = None

            # L0s of the transmitter and the relock plan of the peer's lanes
            active = soak.active_tx(port)
            l0s = active != 0 and port.tx_power.mask_in(PS_P0S) & active == active and port.tx_eidle & active == active
            if l0s and not self.in_l0s[name]:
                self.plan_relock(port, active)
            if not l0s and self.in_l0s[name]:
                self.bench.at(cycle + soak.fts_count(port) + 3 * LINK_LATENCY + 16,
                              lambda port=port: self.drop_plans(port.tx_channel))
            self.in_l0s[name] = l0s

            # a flit presented in L0s
            valid = port.source.valid
            if valid and not self.was_valid[name] and l0s and port.link_up:
                self.wakes[name] = (cycle, soak.exit_bound(port))
            self.was_valid[name] = valid
            wake = self.wakes[name]
            if wake is not None:
                if not port.tx_eidle & 1 and not port.tx_ctrl & 1:
                    self.exits += 1
                    self.wakes[name] = None
                elif cycle > wake[0] + wake[1]:
                    self.error("port %s: flit presented in L0s at cycle %d not on the lanes within %d cycles"
                               % (name, wake[0], wake[1]))
                    self.wakes[name] = None

    @staticmethod
    def drop_plans(channel):
        """Plans no relock has taken up; a lane counting toward its planned lock keeps its plan."""
        for lane in list(channel.relock_plan):
            if not channel.planned >> lane & 1:
                del channel.relock_plan[lane]

    def plan_relock(self, port, active):
        """Each active lane of the peer relocks R cycles after its idle ends, at a random latency of the window."""
        rng = self.bench.rng
        config = self.bench.phy_config
        most = max(1, self.soak.fts_count(port) - 3)
        plan = {}
        for lane in range(8):
            if active >> lane & 1:
                latency = rng.choice([None, config.base_latency, config.base_latency + 1,
                                      config.base_latency + config.skew])
                plan[lane] = (rng.randint(1, most), latency)
                port.tx_channel.plan_relock(lane, *plan[lane])
        self.plans[port.name] = plan
        self.planned_exits += 1

    def downs_since(self, name, start):
        """(fall, rise) of ll_link_up from cycle start on; rise is None while it is low."""
        falls = [cycle for cycle in self.falls[name] if cycle >= start]
        rises = [cycle for cycle in self.rises[name] if cycle >= start]
        pairs = []
        for fall in falls:
            later = [rise for rise in rises if rise > fall]
            pairs.append((fall, later[0] if later else None))
        return pairs


class Soak:
    def __init__(self, bench, model, hold_models=False):
        self.bench = bench
        self.model = model
        self.rng = bench.rng
        self.enabled = {"A": True, "B": True}
        self.holds_until = 0
        # Holds placed on purpose at an ENABLE clear or a retraining request
        # draw from their own generator, so the episodes a seed gives are
        # otherwise drawn as before.
        self.overlap_rng = random.Random(bench.seed * 7919 + 17)
        self.hold_models = {}
        if hold_models:
            self.hold_models = {port.name: HoldModel(bench, port) for port in bench.ports}
        self.values = {port.name: self.current_timers() for port in bench.ports}
        self.old_values = dict(self.values)
        self.expected_retrains = {"A": 0, "B": 0}
        self.partial = {port.name: PartialFlit(port.scoreboard) for port in bench.ports}
        # a target of x2 in a build without it is refused locally
        self.widths = [WIDTH_X8, WIDTH_X4, WIDTH_X2]
        self.watch = LinkWatch(self)
        self.counts = {}
        self.episodes = 0
        # whether the model's last width-change result of each port is what the specification fixes
        self.result_known = {"A": True, "B": True}

    def current_timers(self):
        timeouts = self.bench.timeouts
        return {name: getattr(timeouts, name) for name in
                ("cfg_count", "lock_timeout", "cfg_timeout", "resp_timeout", "retry_count", "upshift_timeout",
                 "l1_hs_timeout", "l0s_idle", "l1_idle", "fts_count", "exit_timeout")}

    def timer(self, name):
        """The larger of the old and new value, since a write may land inside a running count."""
        return max(self.values["A"][name], self.values["B"][name], self.old_values["A"][name],
                   self.old_values["B"][name])

    def fts_count(self, port):
        return min(self.values[port.name]["fts_count"], self.old_values[port.name]["fts_count"])

    def exit_bound(self, port):
        return self.timer("exit_timeout") + self.timer("fts_count") + 8

    def train_bound(self):
        tries = 3 if all(build.has_x2 for build in self.bench.builds) else 2
        return (tries + 3) * self.timer("lock_timeout") + self.timer("cfg_timeout") + 16

    def entry_slack(self):
        """Cycles from a training at one end to the peer's entry: a P0s exit, the trip and the receive L0s timer."""
        return self.timer("exit_timeout") + 2 * LINK_LATENCY + 64

    def active_tx(self, port):
        width = self.model.ports[port.name].tx_width
        if self.model.ports[port.name].link != LINK_L0:
            return 0
        return (1 << LANES_OF_WIDTH[width]) - 1

    def count(self, name, amount=1):
        self.counts[name] = self.counts.get(name, 0) + amount

    # stimulus placed on a cycle

    def retrain_at(self, port, cycle, how):
        if how == "pin":
            self.bench.at(cycle, lambda: setattr(port, "retrain_level", 1))
            self.bench.at(cycle + PULSE, lambda: setattr(port, "retrain_level", 0))
        else:
            self.bench.write_at(port, cycle - 1, REG_CMD, CMD_RETRAIN)

    def lane_lost_at(self, sender, cycle, cycles):
        """An active lane toward the sender's peer loses lock while the sender drives it.

        The PHY model gives a lane whose lock was taken away the full lock
        time at its next lock. A lane that is idle in L0s at the end of the
        loss is given the short relock again, as its PHY would, so the loss
        does not turn a later L0s exit into one that breaks the FTS_COUNT
        relation.
        """
        receiver = sender.peer
        width = self.model.ports[receiver.name].rx_width
        lane = self.rng.randrange(LANES_OF_WIDTH[width])
        channel = sender.tx_channel
        bit = 1 << lane

        def lose():
            if sender.tx_eidle & bit:
                self.count("lane_lost_while_idle")
                return
            channel.drop_lock([lane], cycles)

        def relock():
            if not channel.locked & bit and sender.tx_eidle & bit:
                channel.quick_relock |= bit

        self.bench.at(cycle, lose)
        for offset in range(cycles + 1, cycles + 64):
            self.bench.at(cycle + offset, relock)
        return lane

    def target_at(self, port, cycle, width):
        self.bench.set_target_at(port, width, cycle - 1)

    # traffic

    def traffic(self):
        for port in self.bench.ports:
            port.source.set_rate(self.rng.choice([0.0, 0.02, 0.1, 0.3, 0.6, 0.9, 1.0]))

    def hold_at(self, port, cycle, length):
        """A receive hold of length cycles from cycle."""
        self.bench.at(cycle, lambda: self.bench.hold_rx(port, length))
        self.holds_until = max(self.holds_until, cycle + length)

    def overlap_hold(self, port, cycle, kind):
        """Now and then a hold at port around cycle.

        At a clear the hold starts up to 8 cycles before the access phase or
        in the cycle after it, and lasts past that cycle, so a flit presented
        then is held into DISABLED. At a retraining request it starts up to
        8 cycles before or after the request.
        """
        rng = self.overlap_rng
        if rng.random() < 0.3:
            return
        if kind == "clear":
            start = max(self.bench.cycle + 2, cycle + rng.randint(-8, 1))
            length = cycle + 2 - start + rng.randint(0, 40)
        else:
            start = max(self.bench.cycle + 2, cycle + rng.randint(-8, 8))
            length = rng.randint(2, 40)
        self.hold_at(port, start, length)
        self.count("hold_at_" + kind)
        self.bench.log.info("port %s holds m_rx_ready low for %d cycles from cycle %d, at the %s in cycle %d",
                            port.name, length, start, kind, cycle)

    def background_holds(self, until):
        """Short random receive holds at either port."""
        cycle = self.bench.cycle + self.rng.randint(5, 60)
        while cycle < until:
            port = self.rng.choice(self.bench.ports)
            self.hold_at(port, cycle, self.rng.randint(1, 6))
            cycle += self.rng.randint(20, 300)

    # episodes

    async def read_retrains(self):
        return {port.name: await self.bench.read(port, REG_CNT_RETRAIN) for port in self.bench.ports}

    async def episode(self):
        """One or two events at random points, then the return to L0 and the checks."""
        bench = self.bench
        rng = self.rng
        window = bench.cycle
        self.traffic()
        self.old_values = {name: dict(values) for name, values in self.values.items()}
        before = await self.read_retrains()
        start = bench.cycle + 4
        exit_port = None
        if rng.random() < 0.4 and any(l0s_possible(bench, port) for port in bench.ports):
            exit_port = rng.choice([port for port in bench.ports if l0s_possible(bench, port)])
            names = [draw(rng, EXIT_EVENTS)]
        else:
            names = [draw(rng, EVENTS)]
            if rng.random() < 0.3:
                names.append(draw(rng, EVENTS))
        names = [name for name in names if name != "none"]
        if names.count("enable") > 1 or ("enable" in names and "timers" in names):
            names = ["enable"]
        label = "episode %d: %s%s" % (self.episodes, "L0s exit of %s with " % exit_port.name if exit_port else "",
                                      ", ".join(names) or "nothing else")
        self.episodes += 1

        if "timers" in names:
            await self.write_timers(label)
            names.remove("timers")

        # an L0s exit: the transmitter goes idle and a flit wakes it
        base = bench.cycle + rng.randint(8, 40)
        if exit_port is not None:
            exit_port.source.set_rate(0.0)
            try:
                await bench.wait_until(lambda: self.watch.in_l0s[exit_port.name],
                                       self.timer("l0s_idle") + 400, "port %s in L0s" % exit_port.name)
            except CheckError:
                self.count("no_l0s_entry")
                bench.log.info("%s: port %s did not reach L0s", label, exit_port.name)
            base = bench.cycle + rng.randint(4, 20)
            exit_port.source.present_at(base)
            bench.at(base + 1, lambda: exit_port.source.set_rate(rng.choice([0.1, 0.5, 1.0])))
            self.count("exit")

        # A lost lane is a receive fault only while the receiver checks, so a
        # lane lost alone comes from a sender kept busy and past any L0s exit.
        alone = len(names) == 1 and exit_port is None
        plan = []
        for name in names:
            port = rng.choice(bench.ports)
            if exit_port is not None:
                offset = rng.randint(-4, self.timer("fts_count") + bench.phy_config.p0s_exit_latency + 20)
            elif name == "lane_lost" and alone:
                port.source.set_rate(1.0)
                offset = self.exit_bound(port) + 3 * LINK_LATENCY + rng.randint(16, 120)
            else:
                offset = rng.randint(0, 120)
            plan.append([max(base + offset, bench.cycle + 3), name, port])
        plan.sort(key=lambda entry: entry[0])

        # two APB writes at one port must not overlap on its pins
        last_write = {}
        for entry in plan:
            if entry[1] in ("retrain", "enable", "width"):
                name = entry[2].name
                if name in last_write and entry[0] < last_write[name] + 3:
                    entry[0] = last_write[name] + 3
                last_write[name] = entry[0]

        # CNT_RETRAIN counts per port, and the directions (by sender) that may lose flits
        enable_clear = None
        fewest = {"A": 0, "B": 0}
        most = {"A": 0, "B": 0}
        fault = {"A": False, "B": False}
        exact = {"A": True, "B": True}
        width_write = False
        changed = set()
        disabled = None
        apb_until = bench.cycle
        bound = 0
        # senders whose flits the receiver loses to a fault, which the hold model does not cover
        unmodeled = {exit_port.name} if exit_port is not None else set()
        for cycle, name, port in plan:
            self.count(name)
            if name == "retrain":
                how = rng.choice(["pin", "cmd"])
                self.retrain_at(port, cycle, how)
                self.overlap_hold(self.overlap_rng.choice(bench.ports), cycle, "retrain")
                for each in ("A", "B"):
                    fewest[each] = max(fewest[each], 1)
                    most[each] += 1
                bound += 2 + self.entry_slack() + self.train_bound()
                bench.log.info("%s: %s retrain at port %s in cycle %d", label, how, port.name, cycle)
            elif name == "lane_lost":
                cycles = rng.randint(1, 12)
                lane = self.lane_lost_at(port, cycle, cycles)
                for each in ("A", "B"):
                    if alone:
                        fewest[each] = 1
                    most[each] += 2
                fault[port.name] = True
                unmodeled.add(port.name)
                bound += cycles + self.entry_slack() + self.train_bound()
                bench.log.info("%s: lane %d from port %s lost for %d cycles from cycle %d", label, lane,
                               port.name, cycles, cycle)
            elif name == "enable":
                disabled = (port, cycle, rng.randint(20, 1500))
                # scheduled here, so a later CTRL write of this episode keeps ENABLE clear
                enable_clear = EnableClear(bench, port, self.partial[port.name], label)
                enable_clear.schedule(cycle)
                bench.at(cycle + 1, lambda name=port.name: self.enabled.__setitem__(name, False))
                if self.hold_models:
                    self.hold_models[port.name].note_clear(cycle)
                self.overlap_hold(port, cycle, "clear")
                unmodeled.add(port.name)
                for each in ("A", "B"):
                    fewest[each] = max(fewest[each], 1)
                    most[each] += 3
                    fault[each] = True
                exact[port.peer.name] = False
                bound += disabled[2] + 2 * self.train_bound() + self.entry_slack()
                bench.log.info("%s: ENABLE of port %s cleared in cycle %d for %d cycles", label, port.name, cycle,
                               disabled[2])
            elif name == "width":
                width = rng.choice(self.widths)
                self.target_at(port, cycle, width)
                width_write = True
                if self.model.width_change(port.name, width) is not None:
                    changed.add(port.name)
                bound += negotiation_bound(bench)
                bench.log.info("%s: port %s target %d in cycle %d", label, port.name, width, cycle)
            elif name == "hold":
                length = rng.randint(1, 40)
                self.hold_at(port, cycle, length)
                bench.log.info("%s: port %s holds m_rx_ready low for %d cycles from cycle %d", label,
                               port.name, length, cycle)
            apb_until = max(apb_until, cycle + 3)

        # the scoreboard's rules for this episode, by sender
        for port in bench.ports:
            board = port.scoreboard
            board.drops_allowed = fault[port.name]
            board.exact = exact[port.name] and len(plan) + (exit_port is not None) <= 1

        background_end = max(apb_until, bench.cycle) + 400
        self.background_holds(background_end)
        await bench.wait_until(lambda: bench.cycle > apb_until, apb_until - bench.cycle + 10, "episode events")

        if enable_clear is not None:
            await self.return_from_disable(enable_clear, disabled, label)

        # back in L0 and quiet
        try:
            await self.wait_quiet(base, bound + 400, label)
        except CheckError as error:
            if disabled is None or "link A 5 B 5" not in str(error):
                raise
            # The peer's fault training can end in LINK_DOWN with the
            # re-enabled port's TRAIN already on its lanes and no edge to
            # leave by, and then both ports stay there until software retrains.
            self.count("link_down_after_enable")
            bench.log.info("%s: both ports in LINK_DOWN, CMD.RETRAIN at port %s", label, disabled[0].name)
            await bench.write(disabled[0], REG_CMD, CMD_RETRAIN)
            for each in ("A", "B"):
                most[each] += 2
            disabled = None
            start = bench.cycle
            await self.wait_quiet(start, 2 + self.entry_slack() + self.train_bound(), label)
        after = await self.read_retrains()
        trained = False
        for port in bench.ports:
            delta = after[port.name] - before[port.name]
            bench.log.info("%s: port %s CNT_RETRAIN +%d (allowed %d to %d), ll_link_up falls %s", label, port.name,
                           delta, fewest[port.name], most[port.name], self.watch.downs_since(port.name, start))
            if not fewest[port.name] <= delta <= most[port.name]:
                raise CheckError("%s: port %s CNT_RETRAIN went up by %d, expected %d to %d"
                                 % (label, port.name, delta, fewest[port.name], most[port.name]))
            trained = trained or delta > 0
            self.check_downs(port, start, disabled, label)
        if trained:
            self.model.train()
        # A training aborts a negotiation under way, and the width it finds
        # depends on when the peer's search meets a re-enabled port, so the
        # result is known again only after a negotiation of its own.
        if (trained and width_write) or enable_clear is not None:
            self.result_known = {"A": False, "B": False}
        else:
            for name in changed:
                self.result_known[name] = True
        await self.compare(label)
        if enable_clear is not None:
            enable_clear.close()
            enable_clear.report_taken()
            if enable_clear.failures:
                raise CheckError("; ".join(enable_clear.failures))
        if self.watch.errors:
            raise CheckError("; ".join(self.watch.errors[:4]))
        await bench.cycles(DROP_SETTLE)
        for port in bench.ports:
            port.scoreboard.drops_allowed = False
            port.scoreboard.exact = True
        self.old_values = {name: dict(values) for name, values in self.values.items()}
        await self.check_holds(window, unmodeled, label)

    async def check_holds(self, window, unmodeled, label):
        """Each receive direction of the episode against the hold model, once every hold has ended."""
        bench = self.bench
        await bench.wait_until(lambda: bench.cycle > self.holds_until + 16, self.holds_until + 100 - bench.cycle,
                               "%s: receive holds over" % label)
        if not self.hold_models:
            return
        for port in bench.ports:
            holds = self.hold_models[port.name]
            if port.peer.name in unmodeled:
                self.count("hold_model_not_run_after_fault")
                holds.forget(bench.cycle - 100)
                continue
            result = holds.evaluate(window, bench.cycle)
            clears = [cycle for cycle in holds.clears if cycle >= window]
            for access in clears:
                if result.held_at(access + 1):
                    self.count("held_at_clear")
            for seq, first, last in result.held:
                if any(not holds.link.get(cycle, 1) for cycle in range(first, last + 1)):
                    self.count("held_with_link_low")
            self.count("hold_model_drops", len(result.drops))
            self.count("hold_model_undecided", result.undecided)
            if result.problems:
                raise CheckError("%s: port %s receive side: %s (held %s, dropped %s)"
                                 % (label, port.name, "; ".join(result.problems[:6]), result.held,
                                    describe_drops(result.drops)))
            holds.forget(bench.cycle - 100)

    async def compare(self, label):
        """STATUS and ll_link_up against the model, the width-change result only where it is known."""
        bench = self.bench
        await settle_and_compare(bench, self.model, negotiation_bound(bench) + 400, ("link", "tx_width", "rx_width"),
                                 hold=100)
        for port in bench.ports:
            if not self.result_known[port.name]:
                continue
            status = await bench.status(port)
            expected = self.model.ports[port.name].width_result
            if status["width_result"] != expected:
                raise CheckError("%s: port %s STATUS width-change result %d, model %d"
                                 % (label, port.name, status["width_result"], expected))

    async def return_from_disable(self, clear, disabled, label):
        bench = self.bench
        port, cycle, length = disabled
        peer = port.peer
        await bench.wait_until(lambda: bench.cycle > cycle + 2, 20, "ENABLE cleared")
        status = await bench.status(port)
        if status["link"] != LINK_DISABLED:
            raise CheckError("%s: port %s link state %d after ENABLE was cleared" % (label, port.name, status["link"]))
        peer.scoreboard.forgive_outstanding()
        remaining = cycle + length - bench.cycle
        if remaining > 0:
            await bench.cycles(remaining)
        # A peer that follows port A in L0s sees only idle lanes and may stay in L0.
        if not peer.link_up:
            peer.scoreboard.forgive_outstanding()
        result = self.model.ports[port.name].width_result
        target = self.model.ports[port.name].target
        self.model.reset(port.name)
        self.model.ports[port.name].width_result = result
        self.model.set_target(port.name, target)
        await bench.enable(port)
        if port.name in self.hold_models:
            self.hold_models[port.name].note_enable(bench.cycle)
        self.enabled[port.name] = True
        self.model.enable(port.name)

    async def wait_quiet(self, start, bound, label):
        """Both ports in L0 and staying there, within bound cycles of start."""
        bench = self.bench
        quiet = self.timer("exit_timeout") + 3 * LINK_LATENCY + 200
        since = {}

        def settled():
            for port in bench.ports:
                if not port.link_up:
                    since.pop(port.name, None)
                else:
                    since.setdefault(port.name, bench.cycle)
            return all(bench.cycle - since.get(port.name, bench.cycle) >= quiet for port in bench.ports)

        limit = start + bound + quiet - bench.cycle
        try:
            await bench.wait_until(settled, max(limit, quiet + 10), "%s: both ports back in L0" % label)
        except CheckError as error:
            statuses = [await bench.status(port) for port in bench.ports]
            raise CheckError("%s (STATUS link A %d B %d)" % (error, statuses[0]["link"], statuses[1]["link"]))

    def check_downs(self, port, start, disabled, label):
        """Every stay out of L0 of this episode ends within its bound."""
        bench = self.bench
        for fall, rise in self.watch.downs_since(port.name, start):
            if rise is None:
                raise CheckError("%s: port %s still out of L0 since cycle %d" % (label, port.name, fall))
            if disabled is not None:
                limit = max(0, disabled[1] + disabled[2] - fall) + 2 * self.train_bound() + self.entry_slack()
            else:
                limit = self.train_bound() + 2
            if rise - fall > limit:
                raise CheckError("%s: port %s out of L0 from cycle %d to %d, %d cycles, bound %d"
                                 % (label, port.name, fall, rise, rise - fall, limit))

    async def write_timers(self, label):
        """New timer values at both ports, written while both transmitters are busy.

        A write takes effect at once, so a lower EXIT_TIMEOUT would expire a
        receive L0s timer already past it. The writes wait until neither
        transmitter is in L0s or its exit.
        """
        bench = self.bench
        rates = [port.source.rate for port in bench.ports]
        for port in bench.ports:
            port.source.set_rate(1.0)
        settle = self.timer("exit_timeout") + self.timer("fts_count") + 3 * LINK_LATENCY + 16
        await bench.wait_until(lambda: not any(self.watch.in_l0s.values()), settle, "both transmitters out of L0s")
        await bench.cycles(settle)
        values = legal_timers(self.rng, bench.phy_config.p0s_exit_latency)
        timeouts = bench.timeouts
        for name, value in values.items():
            setattr(timeouts, name, value)
        timeouts.marker_deadline = timeouts.marker_deadline_minimum() + self.rng.randint(0, 2000)
        if timeouts.marker_deadline > 0xFFFF:
            timeouts.marker_deadline = 0xFFFF
        for port in bench.ports:
            for address, value in timeouts.writes():
                await bench.write(port, address, value)
            self.values[port.name] = dict(values)
        for port, rate in zip(bench.ports, rates):
            port.source.set_rate(rate)
        self.count("timers")
        bench.log.info("%s: timers %s, MARKER_DEADLINE %d", label, values, timeouts.marker_deadline)

    async def l1_episode(self):
        """Both link layers go quiet, the pair enters L1, and one cause at one end wakes it.

        A retraining request may instead land anywhere in the L1 entry. It
        gives one training at each end wherever it lands, and L1_EN is
        cleared behind it, so the pair does not enter L1 again.
        """
        bench = self.bench
        rng = self.rng
        label = "episode %d: L1" % self.episodes
        self.episodes += 1
        self.count("l1")
        before = await self.read_retrains()
        for port in bench.ports:
            port.source.set_rate(0.0)
            await bench.write(port, REG_IRQ_STATUS, 0x3FF)
            await bench.set_ctrl(port, port.ctrl | CTRL_L1_EN)
        reached = True
        if rng.random() < 0.3:
            self.count("l1_retrain")
            port = rng.choice(bench.ports)
            wake = bench.cycle + rng.randint(4, self.timer("l1_idle") + 8 * self.timer("l1_hs_timeout"))
            self.retrain_at(port, wake, "pin")
            bench.log.info("%s: retrain at port %s in cycle %d", label, port.name, wake)
            await bench.wait_until(lambda: bench.cycle > wake + PULSE, wake - bench.cycle + 10, "retrain")
            reached = False
        else:
            limit = self.timer("l1_idle") + 4 * self.timer("l1_hs_timeout") + 400
            await bench.wait_until(lambda: all(in_l1_phy(port) for port in bench.ports), limit, "every lane in P1")
            await bench.cycles(rng.randint(10, 300))
            for port in bench.ports:
                if port.link_up or not port.quiesce_req:
                    raise CheckError("%s: port %s in L1 with ll_link_up %d, ll_quiesce_req %d"
                                     % (label, port.name, port.link_up, port.quiesce_req))
            self.model.enter_l1()

            port = rng.choice(bench.ports)
            cause = rng.choice(["flit", "wake", "retrain"])
            self.count("l1_" + cause)
            wake = bench.cycle + 4
            if cause == "flit":
                port.source.present_at(wake)
            elif cause == "wake":
                bench.write_at(port, wake - 1, REG_CMD, CMD_WAKE)
            else:
                self.retrain_at(port, wake, "pin")
            bench.log.info("%s: L1 reached, %s at port %s in cycle %d", label, cause, port.name, wake)
            await bench.wait_until(lambda: bench.cycle > wake + PULSE, 10, "wake")
        for each in bench.ports:
            await bench.set_ctrl(each, each.ctrl & ~CTRL_L1_EN)
        # a request after the commit point waits for L1 and its handshake timeouts
        slack = 2 * self.timer("l1_hs_timeout") + 16 if not reached else 0
        await self.wait_quiet(wake, slack + 2 + self.entry_slack() + self.train_bound() + 64, label)
        self.model.wake()
        after = await self.read_retrains()
        for each in bench.ports:
            delta = after[each.name] - before[each.name]
            if delta != 1:
                raise CheckError("%s: port %s CNT_RETRAIN went up by %d, expected 1" % (label, each.name, delta))
            if reached:
                irq = await bench.read(each, REG_IRQ_STATUS)
                if irq & (IRQ_L1_ENTERED | IRQ_L1_EXITED) != IRQ_L1_ENTERED | IRQ_L1_EXITED:
                    raise CheckError("%s: port %s IRQ_STATUS 0x%03x lacks L1 entered or exited"
                                     % (label, each.name, irq))
            self.check_downs(each, wake, None, label)
        await self.compare(label)
        if self.watch.errors:
            raise CheckError("; ".join(self.watch.errors[:4]))


@cocotb.test()
async def random_state_changes(dut):
    """Episodes of one or two events at random points under random traffic, each followed by a return to L0."""
    bench, model = await make_pair(dut)
    # fewer at LANE_W 320, whose cycles take longer, to keep the run near a minute
    episodes = int(os.environ.get("OLV_SOAK_EPISODES", "0")) or (60 if bench.lane_w <= 40 else 20)
    await bring_up(bench, model, l0s=False)
    soak = Soak(bench, model, hold_models=True)
    for port in bench.ports:
        if l0s_possible(bench, port):
            await bench.set_ctrl(port, port.ctrl | CTRL_L0S_EN)
    for index in range(episodes):
        if bench.rng.random() < 0.06:
            await soak.l1_episode()
        else:
            await soak.episode()
    await bench.drain()
    bench.final_checks()
    await bench.check_drop_counters()
    status = [await bench.status(port) for port in bench.ports]
    for port, each in zip(bench.ports, status):
        if each["link"] != LINK_L0 or not port.link_up:
            raise CheckError("port %s: link state %d at the end" % (port.name, each["link"]))
    bench.log.info("episodes %d, events %s, L0s exits checked %d, relock plans %d, cycles %d", soak.episodes,
                   soak.counts, soak.watch.exits, soak.watch.planned_exits, bench.cycle)
    for port in bench.ports:
        bench.log.info(port.scoreboard.summary())
    if soak.watch.taken_errors:
        raise CheckError("%d flits taken out of L0: %s" % (len(soak.watch.taken_errors),
                                                            "; ".join(soak.watch.taken_errors[:4])))


@cocotb.test()
@cocotb.parametrize(width=follower_widths())
async def flit_in_progress_at_training_entry(dut, width):
    """Training requested at port A under full traffic in both directions, twelve times, both ends at one width.

    A takes the request by ll_retrain_req or CMD.RETRAIN and B follows on
    A's TRAIN. The requests fall on random slots of A's flits. A port may
    take a flit with ll_link_up low only to complete the one in progress,
    and every flit must be delivered once, in order, with no drop.
    """
    bench, model = await make_pair(dut, variant=40 + width)
    a = bench.a
    await bring_up(bench, model)
    soak = Soak(bench, model)
    for port in bench.ports:
        await bench.set_target(port, width)
        model.width_change(port.name, width)
    await settle_and_compare(bench, model, negotiation_bound(bench), FULL, hold=0)
    for port in bench.ports:
        port.source.set_rate(1.0)
    for index in range(12):
        await bench.cycles(bench.rng.randint(30, 90))
        before = await soak.read_retrains()
        request = bench.cycle + 4
        soak.retrain_at(a, request, "pin" if index % 2 else "cmd")
        await bench.wait_until(lambda: not a.link_up, 8, "port A leaving L0")
        if a.link_up_fall > request + 2:
            raise CheckError("port A left L0 in cycle %d, request in cycle %d" % (a.link_up_fall, request))
        await soak.wait_quiet(request, 2 + soak.entry_slack() + soak.train_bound(), "training %d" % index)
        after = await soak.read_retrains()
        for port in bench.ports:
            if after[port.name] != before[port.name] + 1:
                raise CheckError("port %s: CNT_RETRAIN went from %d to %d" % (port.name, before[port.name],
                                                                              after[port.name]))
        model.train()
        await settle_and_compare(bench, model, negotiation_bound(bench), FULL, hold=50)
    await bench.drain()
    bench.final_checks()
    await bench.check_drop_counters()
    if soak.watch.taken_errors:
        raise CheckError("%d flits taken out of L0: %s" % (len(soak.watch.taken_errors),
                                                            "; ".join(soak.watch.taken_errors[:4])))
