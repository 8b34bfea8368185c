"""Directed replay, window, credit and recovery cases of Olivares-RPL on the pair bench."""

import cocotb

from rpl_channel import CORRUPT, LOSE
from rpl_bench import Bench
from rpl_directed import expect, inject, make_bench, replayed_seqs, runs_of, wait_quiet, watch_both
from rpl_flit import SEQ_MOD, T_ACK, T_DATA, build_ack
from rpl_model import (
    REG_ACK_DELAY,
    REG_CNT_CRC,
    REG_CNT_DUP,
    REG_CNT_NAK_RX,
    REG_CNT_NAK_TIMEOUT,
    REG_CNT_NAK_TX,
    REG_CNT_PROTO,
    REG_CNT_REFRESH,
    REG_CNT_REPLAY,
    REG_CNT_REPLAY_TIMER,
    REG_IRQ_STATUS,
    REG_NAK_TIMEOUT,
    REG_REFRESH_TIMEOUT,
    REG_REPLAY_TIMEOUT,
)
from rpl_traffic import CheckError


class Spoiler:
    """Plans faults on A's flits as A sends them.

    new_faults maps the index of a new DATA flit within the stream (from
    the first one sent after arm) to a fault kind. replay_faults maps the
    index of a replayed flit within the first run to a fault kind, and
    "before_run" spoils the last flit A sent ahead of that run.
    """

    def __init__(self, bench, new_faults=None, replay_faults=None):
        self.bench = bench
        self.new_faults = dict(new_faults or {})
        self.replay_faults = dict(replay_faults or {})
        self.new_index = 0
        self.run_index = None
        self.run_done = False
        self.last_sent = None
        self.seen = set()
        self.spoiled = []
        self.ahead = None
        bench.watch["A"].sent_hooks.append(self.on_sent)

    def detach(self):
        self.bench.watch["A"].sent_hooks.remove(self.on_sent)

    def plan(self, kind, flit, label):
        self.bench.channel_ab.plan(kind, lambda arriving: arriving is flit)
        self.spoiled.append((label, kind, flit))

    def on_sent(self, cycle, flit):
        previous = self.last_sent
        self.last_sent = (cycle, flit)
        if flit.kind != T_DATA:
            if self.run_index is not None:
                self.run_done = True
            return
        key = (flit.vc, flit.payload)
        if key not in self.seen:
            self.seen.add(key)
            if self.run_index is not None:
                self.run_done = True
            kind = self.new_faults.get(self.new_index)
            if kind is not None:
                self.plan(kind, flit, "new %d" % self.new_index)
            self.new_index += 1
            return
        if self.run_done:
            return
        if self.run_index is None:
            self.run_index = 0
            kind = self.replay_faults.get("before_run")
            if kind is not None and previous is not None:
                self.ahead = (cycle - previous[0], previous[1])
                self.plan(kind, previous[1], "ahead of the run")
        kind = self.replay_faults.get(self.run_index)
        if kind is not None:
            self.plan(kind, flit, "replay %d" % self.run_index)
        self.run_index += 1


async def exact_counters(bench):
    """The counters that the watched flits make exact, at both ports."""
    for port in bench.ports:
        watch = bench.watch[port.name]
        await expect(bench, port, REG_CNT_NAK_TX, watch.naks_sent(), "CNT_NAK_TX")
        await expect(bench, port, REG_CNT_NAK_RX, watch.naks_taken(), "CNT_NAK_RX")
        await expect(bench, port, REG_CNT_DUP, watch.duplicates(), "CNT_DUP")
        await expect(bench, port, REG_CNT_CRC, port.corrupt_accepted, "CNT_CRC")
        await expect(bench, port, REG_CNT_PROTO, 0, "CNT_PROTO")


def saturate(bench, count, vcs=None):
    bench.a.sender.set_rate(1.0, limit=bench.a.sender.taken_total + count, vcs=vcs)
    for port in bench.ports:
        port.receiver.set_all("always")


# faults inside a replay run

@cocotb.test()
@cocotb.parametrize(position=["first", "middle", "last", "dead"])
async def corrupt_in_run(dut, position):
    """Six flits lost in a saturated stream, then a flit of their replay run corrupted."""
    bench = await make_bench(dut, variant={"first": 1, "middle": 2, "last": 3, "dead": 4}[position], latency=8,
                             settings=whole_split_of(dut))
    where = {"first": 0, "middle": 2, "last": 5, "dead": "before_run"}[position]
    spoiler = Spoiler(bench, new_faults={index: LOSE for index in range(4, 10)}, replay_faults={where: CORRUPT})
    saturate(bench, 80, vcs=[0])
    await bench.wait_until(lambda: bench.a.sender.taken_total >= bench.a.sender.limit, 3000, "stream taken")
    await wait_quiet(bench)
    bench.final_checks()
    if len(spoiler.spoiled) != 7:
        raise CheckError("bench: %d of 7 planned faults placed: %s" % (len(spoiler.spoiled), spoiler.spoiled))
    if bench.channel_ab.planned:
        raise CheckError("bench: a planned fault never reached B")
    label, kind, flit = spoiler.spoiled[-1]
    sends = bench.watch["A"].data_sends(flit.payload) if flit.kind == T_DATA else []
    bench.log.info("corrupted %s (%s), sent at cycles %s; ahead of the run: %s", label, flit, sends,
                   spoiler.ahead and (spoiler.ahead[0], str(spoiler.ahead[1])))
    if position != "dead" and len(sends) < 3:
        raise CheckError("corrupted replay flit seq %d sent %d times, expected a replay of the replay"
                         % (flit.seq, len(sends)))
    runs = await bench.read(bench.a, REG_CNT_REPLAY)
    if runs < 2 and position != "dead":
        raise CheckError("CNT_REPLAY %d after a replay of a replay" % runs)
    await exact_counters(bench)
    bench.cover("corrupt flit at %s of a replay run" % position)


@cocotb.test()
@cocotb.parametrize(case=["middle_with_traffic", "last_alone"])
async def lost_in_run(dut, case):
    """A flit of a replay run lost again without a report: the replay is replayed."""
    bench = await make_bench(dut, variant=10 + (case == "last_alone"))
    if case == "middle_with_traffic":
        spoiler = Spoiler(bench, new_faults={index: LOSE for index in range(4, 10)}, replay_faults={3: LOSE})
        saturate(bench, 60, vcs=[0])
    else:
        # the last flits of the burst are lost, so only A's idle ACK shows
        # the gap, and the last of their replay is lost again
        spoiler = Spoiler(bench, new_faults={index: LOSE for index in range(6, 10)}, replay_faults={3: LOSE})
        saturate(bench, 10, vcs=[0])
    await bench.wait_until(lambda: bench.a.sender.taken_total >= bench.a.sender.limit, 3000, "stream taken")
    await wait_quiet(bench)
    bench.final_checks()
    label, kind, flit = spoiler.spoiled[-1]
    sends = bench.watch["A"].data_sends(flit.payload)
    if label != "replay 3" or len(sends) < 3:
        raise CheckError("lost replay flit (%s) sent at %s, expected at least three sends" % (label, sends))
    await exact_counters(bench)
    for name, address in (("CNT_REPLAY", REG_CNT_REPLAY), ("CNT_REPLAY_TIMER", REG_CNT_REPLAY_TIMER)):
        bench.log.info("%s at A: %d", name, await bench.read(bench.a, address))


def whole_split_of(dut):
    """VC 0 holds the whole receive buffer, so a stream on it runs into the replay window, not credits."""
    def settings(port):
        chosen = port.settings
        chosen.credits = [port.bench.rx_depth] + [0] * 3
        return chosen

    return settings


@cocotb.test()
@cocotb.parametrize(case=["forward", "back"])
async def nak_during_run(dut, case):
    """A NAK that reaches the sender during a replay run: the run is widened, or goes back to the NAK's first flit."""
    bench = Bench(dut, variant=12 + (case == "back"), latency=8)
    watch_both(bench)
    await bench.start()
    await bench.bring_up(settings=whole_split_of(dut))
    lost = {index: LOSE for index in range(4, 24)}
    if case == "forward":
        lost[27] = LOSE
    else:
        await bench.write(bench.b, REG_NAK_TIMEOUT, 12)
    Spoiler(bench, new_faults=lost)
    saturate(bench, min(bench.rx_depth, 40), vcs=[0])
    await bench.wait_until(lambda: bench.a.sender.taken_total >= bench.a.sender.limit, 3000, "burst taken")
    await wait_quiet(bench)
    bench.final_checks()
    naks = [(cycle, flit.nak) for cycle, flit, live, _ in bench.watch["A"].taken
            if flit.good and flit.kind in (T_DATA, T_ACK) and flit.nak is not None]
    runs = runs_of(replayed_seqs(bench, 0))
    first_run = runs[0]
    start, end = first_run[0][0], first_run[-1][0]
    during = [(cycle, nak) for cycle, nak in naks if start <= cycle < end - 1]
    bench.log.info("NAKs taken at A %s; first run %d to %d: %s", naks, start, end, [seq for _, seq in first_run])
    if not during:
        raise CheckError("no NAK reached A during its first replay run (cycles %d to %d): %s" % (start, end, naks))
    nak_at, nak = during[0]
    if case == "forward":
        seqs = [seq for _, seq in first_run]
        if seqs != list(range(4, 28)):
            raise CheckError("run widened by NAK %s at cycle %d sent %s, expected seq 4 to 27" % (nak, nak_at, seqs))
        print("MEASURE NAK during a replay run, widened: NAK %d+%d at cycle %d, run of %d flits from cycle %d"
              % (nak + (nak_at, len(seqs), start)))
    else:
        # Going back reads the replay buffer again, so like a new run it
        # takes at least two cycles. We allow two more before calling it late.
        after = [(cycle, seq) for cycle, seq in replayed_seqs(bench, nak_at)]
        back = [index for index, (cycle, seq) in enumerate(after) if seq == nak[0]]
        if nak[0] != 4 or not back or not nak_at + 2 <= after[back[0]][0] <= nak_at + 4:
            raise CheckError("after NAK %s at cycle %d the run went on with %s" % (nak, nak_at, after[:8]))
        carried_on = [seq for _, seq in after[:back[0]]]
        following = [seq for _, seq in after[back[0]:back[0] + 8]]
        if following != list(range(4, 12)) or carried_on and carried_on[0] <= 4:
            raise CheckError("the run before and after going back: %s, then %s" % (carried_on, following))
        print("MEASURE NAK during a replay run, back: NAK %d+%d at cycle %d, seq %d sent again at cycle %d"
              % (nak + (nak_at, nak[0], after[back[0]][0])))
        await expect(bench, bench.b, REG_CNT_NAK_TIMEOUT, lambda value: value >= 1, "CNT_NAK_TIMEOUT")
    await exact_counters(bench)


@cocotb.test()
async def nak_and_timer(dut):
    """A lone lost flit with REPLAY_TIMEOUT swept across the NAK's arrival, to meet the timer in one cycle."""
    bench = await make_bench(dut, variant=13, latency=8)
    await bench.write(bench.a, REG_ACK_DELAY, 4)
    await bench.write(bench.b, REG_ACK_DELAY, 4)
    outcomes = []
    offset = None
    for trial in range(9):
        timeout = 1000 if offset is None else offset - 4 + trial
        await bench.write(bench.a, REG_REPLAY_TIMEOUT, timeout)
        for port in bench.ports:
            for address in (REG_CNT_REPLAY, REG_CNT_REPLAY_TIMER, REG_CNT_NAK_RX):
                await bench.write(port, address, 0)
        since = bench.cycle
        spoiler = Spoiler(bench, new_faults={0: LOSE})
        saturate(bench, 1, vcs=[0])
        await bench.wait_until(lambda: bench.a.sender.taken_total >= bench.a.sender.limit, 100, "payload taken")
        await wait_quiet(bench)
        spoiler.detach()
        sent = [cycle for cycle, flit in bench.watch["A"].sent if cycle >= since and flit.kind == T_DATA]
        naks = [cycle for cycle, flit, live, _ in bench.watch["A"].taken if cycle >= since and flit.good
                and flit.kind in (T_DATA, T_ACK) and flit.nak is not None]
        runs = await bench.read(bench.a, REG_CNT_REPLAY)
        timers = await bench.read(bench.a, REG_CNT_REPLAY_TIMER)
        received = await bench.read(bench.a, REG_CNT_NAK_RX)
        if not naks or len(sent) < 2:
            raise CheckError("timeout %d: lost flit sent at %s, NAKs at %s" % (timeout, sent, naks))
        if offset is None:
            offset = naks[0] - sent[0]
        outcomes.append("%d:%d/%d/%d" % (timeout, runs, timers, received))
        if received != len(naks):
            raise CheckError("timeout %d: CNT_NAK_RX %d, %d NAKs taken" % (timeout, received, len(naks)))
        if not 1 <= runs <= received + timers:
            raise CheckError("timeout %d: CNT_REPLAY %d with %d NAKs and %d timer expiries"
                             % (timeout, runs, received, timers))
        if timeout > offset + 4 and timers:
            raise CheckError("timeout %d: the replay timer expired although the NAK came %d cycles after the send"
                             % (timeout, offset))
    print("MEASURE NAK and replay timer: NAK reaches A %d cycles after the lost flit; "
          "REPLAY_TIMEOUT:CNT_REPLAY/CNT_REPLAY_TIMER/CNT_NAK_RX %s" % (offset, " ".join(outcomes)))
    bench.final_checks()


# window, sequence wrap and credits

@cocotb.test()
async def window_and_wrap(dut):
    """Saturated traffic with faults past 1,024 sequence numbers and against the replay window."""
    bench = await make_bench(dut, variant=20)
    bench.channel_ab.corrupt_rate = 0.004
    bench.channel_ab.lose_rate = 0.004
    bench.a.sender.set_rate(1.0)
    for port in bench.ports:
        port.receiver.set_all("always")
    rules = bench.rules["A"]
    await bench.wait_until(lambda: rules.new_count > 1100, 6000, "1,100 new DATA flits")
    bench.channel_ab.corrupt_rate = bench.channel_ab.lose_rate = 0.0
    await wait_quiet(bench, 4000)
    bench.final_checks()
    print("MEASURE window and wrap, build %s: %d new DATA flits, %d replayed, window peak %d of %d"
          % (bench.build, rules.new_count, rules.replays, rules.window_peak, bench.replay_depth))
    if 2 * bench.latency + 16 + 16 >= bench.replay_depth and rules.window_peak < bench.replay_depth:
        raise CheckError("the replay window was never filled: peak %d of %d" % (rules.window_peak, bench.replay_depth))
    await exact_counters(bench)


@cocotb.test()
async def credit_exhaustion(dut):
    """One VC's consumer stalled: its credit runs out after its region's worth, the other VCs keep flowing."""
    bench = await make_bench(dut, variant=21)
    stalled = bench.rng.randrange(bench.num_vc)
    region = bench.b.model.regions[stalled]
    bench.a.sender.set_rate(1.0)
    bench.b.receiver.set_all("always")
    bench.b.receiver.set(stalled, "stalled")
    # a ready already high takes one more payload before the stall
    region += bench.b.receiver.allowance()[stalled]
    await bench.cycles(400)
    before = list(bench.b.receiver.delivered_per_vc)
    await bench.cycles(300)
    taken = bench.a.sender.taken_per_vc[stalled]
    credit = int(bench.a.h["tx_credit"].value)
    moved = [now - then for now, then in zip(bench.b.receiver.delivered_per_vc, before)]
    print("MEASURE credit exhaustion, build %s: VC %d stalled, %d taken for it (region and held ready %d), "
          "tx_credit 0x%x, "
          "others delivered %s in 300 cycles" % (bench.build, stalled, taken, region, credit, moved))
    if taken != region:
        raise CheckError("%d payloads of stalled VC %d taken, its region and held ready take %d"
                         % (taken, stalled, region))
    if credit >> stalled & 1:
        raise CheckError("tx_credit 0x%x with VC %d's region full" % (credit, stalled))
    for vc in range(bench.num_vc):
        if vc != stalled and moved[vc] < 50:
            raise CheckError("VC %d delivered only %d in 300 cycles beside the stalled VC %d" % (vc, moved[vc], stalled))
    await bench.drain()
    bench.final_checks()
    await exact_counters(bench)


# recovery of lost ACK flits and credit returns

@cocotb.test()
async def lost_ack_replay_timer(dut):
    """Every ACK flit from B lost for a while: A's replay timer replays the burst."""
    bench = await make_bench(dut, variant=22)
    await bench.write(bench.a, REG_REPLAY_TIMEOUT, 200)
    bench.channel_ba.lose_filter = lambda flit: flit.kind == T_ACK
    saturate(bench, 10, vcs=[0])
    await bench.wait_until(lambda: bench.a.sender.taken_total >= bench.a.sender.limit, 100, "burst taken")
    await bench.idle(120)
    bench.channel_ba.lose_filter = None
    await wait_quiet(bench)
    bench.final_checks()
    await expect(bench, bench.a, REG_CNT_REPLAY_TIMER, 1, "CNT_REPLAY_TIMER")
    await expect(bench, bench.a, REG_CNT_REPLAY, 1, "CNT_REPLAY")
    await expect(bench, bench.a, REG_IRQ_STATUS, lambda value: value >> 7 & 1, "IRQ_STATUS bit 7")
    await expect(bench, bench.b, REG_CNT_DUP, 10, "CNT_DUP")
    await exact_counters(bench)


@cocotb.test()
async def lost_credit_refresh(dut):
    """A VC's whole credit used and every return lost: the refresh brings it back."""
    bench = await make_bench(dut, variant=23)
    await bench.write(bench.a, REG_REFRESH_TIMEOUT, 300)
    await bench.write(bench.a, REG_REPLAY_TIMEOUT, 4000)
    region = bench.b.model.regions[0]
    bench.channel_ba.lose_filter = lambda flit: True
    start = bench.cycle
    saturate(bench, region, vcs=[0])
    await bench.wait_until(lambda: bench.a.sender.taken_total >= region, 2 * region, "region taken")
    # Every return must be lost until the region is used and B's last ACK
    # flit has gone, which takes longer than 150 cycles for a region of 128.
    await bench.idle(max(150, region + 2 * bench.latency + 40) - (bench.cycle - start))
    bench.channel_ba.lose_filter = None
    await bench.idle(60)
    if int(bench.a.h["tx_credit"].value) & 1:
        raise CheckError("tx_credit of VC 0 back with every credit return lost")
    await bench.wait_until(lambda: int(bench.a.h["tx_credit"].value) & 1, 400, "tx_credit of VC 0")
    back = bench.cycle - start
    saturate(bench, 10, vcs=[0])
    await wait_quiet(bench)
    bench.final_checks()
    print("MEASURE lost credit returns, REFRESH_TIMEOUT 300: VC 0 credit back %d cycles after the first take"
          % back)
    await expect(bench, bench.a, REG_CNT_REFRESH, 1, "CNT_REFRESH")
    await expect(bench, bench.a, REG_CNT_REPLAY_TIMER, 0, "CNT_REPLAY_TIMER")
    await exact_counters(bench)


# link-down during a replay run

@cocotb.test()
async def link_down_in_run(dut):
    """The link falls in a replay run: on its return every unacknowledged flit is replayed from the oldest."""
    bench = Bench(dut, variant=24, latency=16)
    watch_both(bench)
    await bench.start()
    await bench.bring_up(settings=whole_split_of(dut))
    spoiler = Spoiler(bench, new_faults={index: LOSE for index in range(4, 16)})
    episode = {}

    def fall_in_run(cycle, flit):
        if spoiler.run_index == 5 and "task" not in episode:
            episode["task"] = cocotb.start_soon(bench.link.fault_episode(30))
            episode["fell"] = cycle

    bench.watch["A"].sent_hooks.append(fall_in_run)
    saturate(bench, 24, vcs=[0])
    await bench.wait_until(lambda: "task" in episode, 400, "the link falling in the run")
    await episode["task"]
    # ll_link_up is driven high from the next cycle
    risen = bench.cycle + 1
    rules = bench.rules["A"]
    unacknowledged = [(rules.acked + index) % 1024 for index in range((rules.new_count - rules.acked) % 1024)]
    await wait_quiet(bench)
    bench.final_checks()
    sent = [(cycle, flit.seq) for cycle, flit in bench.watch["A"].sent if flit.kind == T_DATA]
    before = [seq for cycle, seq in sent if cycle < risen]
    after = [(cycle, seq) for cycle, seq in sent if cycle >= risen]
    bench.log.info("link fell at cycle %d in the run, rose at %d; unacknowledged %s; DATA sent after %s",
                   episode["fell"], risen, unacknowledged, after[:12])

    # The run goes on where it stopped until the widened run has read the
    # oldest flit again, which takes two cycles like any run's start; as
    # for a NAK that takes a run back, we allow two more.
    back = [index for index, (cycle, seq) in enumerate(after) if unacknowledged and seq == unacknowledged[0]]
    carried = [seq for _, seq in after[:back[0]]] if back else []
    rest = [seq for _, seq in after[back[0]:]] if back else []
    if not back or not 2 <= after[back[0]][0] - risen <= 4 or rest != unacknowledged \
            or carried != [(before[-1] + 1 + index) % 1024 for index in range(len(carried))]:
        raise CheckError("after the link rose at cycle %d with %s unacknowledged, A sent %s"
                         % (risen, unacknowledged, after[:len(unacknowledged) + 4]))
    await exact_counters(bench)
    await expect(bench, bench.a, REG_CNT_REPLAY_TIMER, 0, "CNT_REPLAY_TIMER")
    print("MEASURE link down in a replay run: %d flits unacknowledged at its return, replayed from the oldest "
          "%d cycles after the rise, after %d of the old run" % (len(unacknowledged), after[back[0]][0] - risen,
                                                                 len(carried)))


@cocotb.test()
async def ack_passes_run(dut):
    """REPLAY_TIMEOUT below the gap between ACK flits under saturated traffic: runs skip what arriving
    acknowledgements cover."""
    bench = await make_bench(dut, variant=25, latency=16, settings=whole_split_of(dut))
    a = bench.a
    await bench.write(a, REG_REPLAY_TIMEOUT, 10)
    acked_at = []
    stale = []

    def on_taken(cycle, flit):
        if flit.good and flit.kind in (T_DATA, T_ACK):
            acked_at.append((cycle, flit.ack))

    def acked_by(cycle):
        """A's acknowledgement as of the flits it took up to cycle."""
        value = None
        for taken, ack in acked_at:
            if taken > cycle:
                break
            value = ack
        return value

    seen = set()

    def on_sent(cycle, flit):
        if flit.kind != T_DATA:
            return
        key = (flit.vc, flit.payload)
        if key in seen:
            # read a cycle ahead, so an acknowledgement taken two cycles
            # before the send had to skip it
            ack = acked_by(cycle - 2)
            next_seq = bench.rules["A"].new_count % 1024
            if ack is not None and (flit.seq - ack) % 1024 >= (next_seq - ack) % 1024:
                stale.append((cycle, flit.seq, ack))
        seen.add(key)

    bench.watch["A"].taken_hooks.append(on_taken)
    bench.watch["A"].sent_hooks.append(on_sent)
    saturate(bench, 1500, vcs=[0])
    await bench.wait_until(lambda: bench.a.sender.taken_total >= bench.a.sender.limit, 4000, "stream taken")
    await bench.write(a, REG_REPLAY_TIMEOUT, 1024)
    await wait_quiet(bench)
    bench.final_checks()
    # A skip re-reads the buffer, so it shows as a run that stops and one
    # further on that starts a cycle or two later
    runs = runs_of(replayed_seqs(bench, 0))
    skips = sum(1 for first, second in zip(runs, runs[1:])
                if second[0][0] - first[-1][0] <= 3 and 1 < (second[0][1] - first[-1][1]) % 1024 < 512)
    timers = await bench.read(a, REG_CNT_REPLAY_TIMER)
    print("MEASURE REPLAY_TIMEOUT 10 at L=16: %d timer expiries, %d runs, %d skips within runs, %d stale replays"
          % (timers, len(runs), skips, len(stale)))
    if stale:
        raise CheckError("replayed flits already acknowledged two cycles before their send (cycle, seq, ack): %s"
                         % stale[:6])
    if timers < 10 or not skips:
        raise CheckError("bench: %d timer expiries and %d skips, the case did not happen" % (timers, skips))
    await exact_counters(bench)


@cocotb.test()
async def nak_clipped(dut):
    """Made-up NAKs at A: only their part between the oldest unacknowledged flit and the next number is replayed."""
    bench = await make_bench(dut, variant=26)
    a, b = bench.a, bench.b
    for port in bench.ports:
        port.receiver.set_all("always")
    await wait_quiet(bench)
    for port in bench.ports:
        for address in (REG_CNT_NAK_RX, REG_CNT_REPLAY, REG_CNT_REPLAY_TIMER, REG_CNT_DUP):
            await bench.write(port, address, 0)
    # B's own flits to A are lost, so A keeps six flits unacknowledged
    bench.channel_ba.lose_filter = lambda flit: id(flit) not in bench.injected
    oldest = bench.rules["A"].new_count % SEQ_MOD
    saturate(bench, 6, vcs=[0])
    await bench.wait_until(lambda: a.sender.taken_total >= a.sender.limit, 50, "burst taken")
    await bench.idle(3 * bench.latency)
    b_next = bench.rules["B"].new_count % SEQ_MOD
    cases = (("over the oldest", (oldest - 2, 4), [oldest, oldest + 1]),
             ("past the next number", (oldest + 4, 10), [oldest + 4, oldest + 5]),
             ("stale", (oldest - 10, 5), []),
             ("unused", (oldest + 6, 2), []))
    for name, nak, wanted in cases:
        since = bench.cycle
        inject(bench, a, build_ack(b_next, oldest, nak=nak))
        await bench.wait_until(lambda: a.rx_channel.empty(), 50, "NAK at A")
        await bench.idle(2 * bench.latency)
        replayed = [seq for cycle, seq in replayed_seqs(bench, since)]
        if replayed != [seq % SEQ_MOD for seq in wanted]:
            raise CheckError("NAK %d+%d (%s) with %d to %d unacknowledged replayed %s"
                             % (nak + (name, oldest, oldest + 5, replayed)))

    # B owes nothing, so the replay timer finds the lost acknowledgements
    bench.channel_ba.lose_filter = None
    await bench.write(a, REG_REPLAY_TIMEOUT, 100)
    await wait_quiet(bench)
    bench.final_checks()
    await expect(bench, a, REG_CNT_NAK_RX, len(cases), "CNT_NAK_RX")
    await expect(bench, a, REG_CNT_REPLAY_TIMER, 1, "CNT_REPLAY_TIMER")
    await expect(bench, a, REG_CNT_REPLAY, 3, "CNT_REPLAY")
    await expect(bench, b, REG_CNT_DUP, 4 + 6, "CNT_DUP")
    print("MEASURE made-up NAKs at A with %d to %d unacknowledged: %s"
          % (oldest, (oldest + 5) % SEQ_MOD,
             ", ".join("%s %d+%d" % (name, nak[0] % SEQ_MOD, nak[1]) for name, nak, _ in cases)))


@cocotb.test()
async def nak_of_next_number(dut):
    """A made-up NAK of A's next number arriving a few cycles before, in or after the cycle a payload takes that number."""
    bench = await make_bench(dut, variant=27)
    a, b = bench.a, bench.b
    for port in bench.ports:
        port.receiver.set_all("always")
    outcomes = {}
    for offset in (-3, -2, -1, 0, 1, 2, 3):
        await wait_quiet(bench)
        await bench.idle(2 * bench.num_vc * 18 + 2 * bench.latency + 20)
        runs_before = await bench.read(a, REG_CNT_REPLAY)
        nak_before = await bench.read(a, REG_CNT_NAK_RX)
        number = bench.rules["A"].new_count % SEQ_MOD
        b_next = bench.rules["B"].new_count % SEQ_MOD
        # arriving far enough ahead for the payload to be placed before it
        flit = inject(bench, a, build_ack(b_next, number, nak=(number, 1)))
        arrival = bench.cycle + 10
        bench.channel_ba.in_flight[-1] = (arrival, flit)
        limit = a.sender.taken_total + 1
        bench.at(arrival + offset, lambda limit=limit: a.sender.set_rate(1.0, limit=limit, vcs=[0]))
        await bench.wait_until(lambda: a.sender.taken_total >= limit and bench.cycle > arrival + 4, 40,
                               "payload taken")
        taken_at = b.scoreboard.queues[0][-1].taken_at if b.scoreboard.queues[0] else None
        await wait_quiet(bench)
        sends = bench.watch["A"].data_sends(a.sender.last_data)
        runs = await bench.read(a, REG_CNT_REPLAY) - runs_before
        naks = await bench.read(a, REG_CNT_NAK_RX) - nak_before
        taken = taken_at - arrival if taken_at is not None else offset
        outcomes[taken] = (len(sends) - 1, runs)
        if naks != 1 or runs != len(sends) - 1 or runs > 1:
            raise CheckError("NAK of number %d, payload taken %d cycles from its arrival: %d sends, CNT_REPLAY +%d, "
                             "CNT_NAK_RX +%d" % (number, taken, len(sends), runs, naks))
        # taken before the NAK arrives, the number is unacknowledged and
        # replayed; taken in the same cycle or after, the NAK named an unused
        # number
        if taken < 0 and not runs or taken >= 0 and runs:
            raise CheckError("NAK of number %d, payload taken %d cycles from its arrival: %d replays"
                             % (number, taken, runs))
    bench.final_checks()
    print("MEASURE NAK of the next number, payload taken at offsets from its arrival: replays %s"
          % {taken: runs for taken, (_, runs) in sorted(outcomes.items())})
