"""Directed cases of the Olivares-RPL design review findings R1 to R6, R11 and R17 on the pair bench."""

import functools

import cocotb

from rpl_channel import CORRUPT, DROP, LOSE
from rpl_directed import (
    Delivery,
    HeadWatch,
    PulseWatch,
    SwitchWatch,
    enable_both,
    expect,
    make_bench,
    switch_bound,
    wait_quiet,
)
from rpl_flit import SEQ_MOD, T_ACK, T_DATA, T_INIT
from rpl_model import (
    INIT,
    REG_ACK_DELAY,
    REG_CNT_CRC,
    REG_CNT_DROP,
    REG_CNT_FLUSH,
    REG_CNT_NAK_RX,
    REG_CNT_NAK_TIMEOUT,
    REG_CNT_NAK_TX,
    REG_CNT_REPLAY,
    REG_CNT_RETRAIN,
    REG_CNT_REFRESH,
    REG_IRQ_STATUS,
    REG_NAK_TIMEOUT,
    REG_REFRESH_TIMEOUT,
    REG_RETRY_LIMIT,
    REG_STATUS,
    RUNNING,
)
from rpl_traffic import CheckError

def traffic(bench, rate=0.7, vcs=None):
    for port in bench.ports:
        port.sender.set_rate(rate, vcs=vcs)
        port.receiver.randomize()


async def run_and_drain(bench, cycles=400):
    traffic(bench)
    await bench.cycles(cycles)
    await bench.drain()
    bench.final_checks()


async def no_flush(bench):
    for port in bench.ports:
        if port.flushes:
            raise CheckError("port %s: %d flushes on tl_flushed" % (port.name, port.flushes))
        await expect(bench, port, REG_CNT_FLUSH, 0, "CNT_FLUSH")


def stale_inits(bench, port):
    return sum(1 for _, flit, _, state in bench.watch[port.name].taken
               if flit.good and flit.kind == T_INIT and flit.seen and state == RUNNING)


def acks_since(bench, port, cycle):
    return sum(1 for sent, flit in bench.watch[port.name].sent if sent >= cycle and flit.kind == T_ACK)


def enable_cycle(port):
    """The access cycle of the write that moved port to INIT."""
    return [cycle for cycle, event in port.model.log if event == "init"][-1] - 1


def running_since(port):
    return [cycle for cycle, event in port.model.log if event == "running"][-1]


# R1: initialisation

@cocotb.test()
@cocotb.parametrize(first=["A", "B"])
async def r1_start_order(dut, first):
    """One end enabled long before the other, payloads waiting at both before either is up."""
    bench = await make_bench(dut, variant=1 + (first == "B"), up=False)
    early = bench.a if first == "A" else bench.b
    for port in bench.ports:
        await bench.program(port)
        port.sender.set_rate(0.5)
        port.receiver.set_all("always")
    await bench.enable(early)
    await bench.idle(bench.rng.randint(150, 400))
    if early.state != INIT or early.tl_up:
        raise CheckError("port %s left INIT with its peer disabled" % early.name)
    await bench.enable(early.peer)
    await bench.cycles(1)
    enabled_at = enable_cycle(early.peer)
    bound = bench.init_bound()
    await bench.wait_running(4 * bound)
    took = bench.cycle - enabled_at
    print("MEASURE R1 INIT, %s enabled first, INIT_INTERVAL 64, L=%d: %d cycles (bound %d)"
          % (first, bench.latency, took, bound))
    if took > bound:
        raise CheckError("tl_up at both ends %d cycles after the second enable, bound %d" % (took, bound))
    await run_and_drain(bench)
    await no_flush(bench)


@cocotb.test()
@cocotb.parametrize(interval=[3, 7])
async def r1_crossed_short_interval(dut, interval):
    """Both ends enabled in one cycle, INITs every few cycles against a longer one-way latency."""
    bench = await make_bench(dut, variant=3 + interval, latency=30, up=False)
    for port in bench.ports:
        port.settings.init_interval = interval
        await bench.program(port)
    await enable_both(bench)
    await bench.cycles(1)
    enabled_at = max(enable_cycle(port) for port in bench.ports)
    bound = bench.init_bound()
    await bench.wait_running(4 * bound)
    took = bench.cycle - enabled_at
    print("MEASURE R1 INIT, crossed, INIT_INTERVAL %d, L=%d: %d cycles (bound %d)"
          % (interval, bench.latency, took, bound))
    if took > bound:
        raise CheckError("tl_up at both ends %d cycles after enable, bound %d" % (took, bound))

    # Every INIT with SEEN still in flight reaches a running layer. Each must
    # get one ACK flit, and with no traffic nothing else is owed after the
    # ACK of going running.
    await bench.idle(3 * bench.latency)
    for port in bench.ports:
        stale = stale_inits(bench, port)
        acks = acks_since(bench, port, running_since(port))
        bench.log.info("port %s: %d stale INITs with SEEN answered by %d ACK flits", port.name, stale, acks)
        if not stale:
            raise CheckError("port %s: no INIT with SEEN reached it while running" % port.name)
        if acks != stale + 1:
            raise CheckError("port %s: %d ACK flits after going running, %d stale INITs with SEEN"
                             % (port.name, acks, stale))
    await run_and_drain(bench)
    await no_flush(bench)


@cocotb.test()
@cocotb.parametrize(case=["seen_lost", "seen_and_ack_lost", "first_inits_lost"])
async def r1_lost_inits(dut, case):
    """INITs lost on the way, among them every INIT with SEEN of one end."""
    bench = await make_bench(dut, variant={"seen_lost": 6, "seen_and_ack_lost": 7, "first_inits_lost": 8}[case],
                             latency=bench_latency(case), up=False)
    for port in bench.ports:
        port.settings.init_interval = bench.rng.randint(4, 40)
        await bench.program(port)
    if case == "first_inits_lost":
        for channel in (bench.channel_ab, bench.channel_ba):
            for _ in range(bench.rng.randint(2, 5)):
                channel.plan(LOSE, lambda flit: flit.kind == T_INIT)
    else:
        # A goes running on B's INIT with SEEN and B must learn of it from
        # A's first ACK or DATA, or from the ACK answering B's next INIT
        bench.channel_ab.lose_filter = lambda flit: flit.kind == T_INIT and flit.seen
        if case == "seen_and_ack_lost":
            bench.channel_ab.plan(LOSE, lambda flit: flit.kind == T_ACK)
    await bench.enable(bench.b)
    await bench.idle(bench.rng.randint(0, 30))
    await bench.enable(bench.a)
    await bench.wait_running(8 * bench.init_bound())
    if case != "first_inits_lost":
        sent = sum(1 for _, flit in bench.watch["A"].sent if flit.kind == T_INIT and flit.seen)
        bench.log.info("%d INITs with SEEN from A lost", sent)
    for channel in (bench.channel_ab, bench.channel_ba):
        if channel.planned:
            raise CheckError("bench: %s lost fewer flits than planned" % channel.name)
    bench.channel_ab.lose_filter = None
    await run_and_drain(bench)
    await no_flush(bench)


def bench_latency(case):
    return {"seen_lost": 12, "seen_and_ack_lost": 20, "first_inits_lost": 40}[case]


# R2 and R17: receive VC switching

async def switching_bench(dut, variant):
    bench = await make_bench(dut, variant=variant)
    heads = [HeadWatch(bench, port, bench.watch[port.name]) for port in bench.ports]
    switches = [SwitchWatch(bench, port, [0]) for port in bench.ports]
    return bench, heads, switches


def stalled_deliveries(bench, before, allowance):
    """VCs from 1 up that delivered more than the one payload their held ready still allowed."""
    found = []
    for port, counts, allowed in zip(bench.ports, before, allowance):
        for vc in range(1, bench.num_vc):
            moved = port.receiver.delivered_per_vc[vc] - counts[vc]
            if moved > allowed[vc]:
                found.append("port %s VC %d delivered %d" % (port.name, vc, moved))
    return found


@cocotb.test()
async def r2_stalled_and_odd(dut):
    """VC 1 stalled and VC 0's ready rising in odd cycles only: VC 0 transfers within the switching bound."""
    bench, heads, switches = await switching_bench(dut, variant=10)
    if bench.num_vc < 2:
        bench.log.info("build %s has one VC: no switching, only VC 0's wait is checked" % bench.build)
    for port in bench.ports:
        port.sender.set_rate(1.0, vcs=list(range(min(2, bench.num_vc))))
        port.receiver.set(0, "alternating", phase=1, period=2)
        for vc in range(1, bench.num_vc):
            port.receiver.set(vc, "stalled")
    await bench.cycles(150)
    for watch in heads:
        watch.clear()
    moved = [list(port.receiver.delivered_per_vc) for port in bench.ports]
    allowance = [port.receiver.allowance() for port in bench.ports]
    switched = [watch.switches for watch in switches]
    await bench.cycles(500)
    bound = switch_bound(bench.num_vc)
    for port, watch, switch, before, earlier in zip(bench.ports, heads, switches, moved, switched):
        zero = port.receiver.delivered_per_vc[0] - before[0]
        print("MEASURE R2 port %s, %s, VC 0 ready from odd cycles: longest VC 0 wait %d cycles "
              "(bound %d), %d delivered in 500 cycles, %d switches"
              % (port.name, "VC 1 stalled" if bench.num_vc > 1 else "one VC", watch.worst[0][0], bound,
                 zero, switch.switches - earlier))
        if watch.worst[0][0] > bound:
            raise CheckError("port %s: VC 0 waited %d cycles up to cycle %d, bound %d"
                             % (port.name, watch.worst[0][0], watch.worst[0][1], bound))
        if zero < 100:
            raise CheckError("port %s: VC 0 delivered %d in 500 cycles" % (port.name, zero))
        if bench.num_vc > 1 and not port.scoreboard.queues[1]:
            raise CheckError("bench: port %s had no VC 1 payload waiting" % port.name)
    late = stalled_deliveries(bench, moved, allowance)
    if late:
        raise CheckError("stalled consumers took payloads: %s" % "; ".join(late))
    await bench.drain()
    bench.final_checks()


@cocotb.test()
@cocotb.parametrize(load=["full", "sparse"])
async def r17_ready_every_eighth(dut, load):
    """VC 1 stalled, VC 0's ready rising once in every 8 cycles at each phase, VCs from 2 up ready every other
    cycle: VC 0 transfers within the switching bound."""
    bench, heads, _ = await switching_bench(dut, variant=17)
    rate = 1.0 if load == "full" else 0.1
    for port in bench.ports:
        port.sender.set_rate(rate)
        port.receiver.set(0, "stalled")
        for vc in range(1, bench.num_vc):
            port.receiver.set(vc, "stalled" if vc == 1 else "alternating", phase=vc, period=2)
    await bench.cycles(300)
    bound = switch_bound(bench.num_vc)
    worst = 0
    late = []
    measured = [0, 0]
    for phase in range(8):
        for port in bench.ports:
            port.receiver.set(0, "alternating", phase=phase, period=8)
        for watch in heads:
            watch.clear()
        await bench.cycles(400)
        for index, watch in enumerate(heads):
            wait, cycle = watch.worst[0]
            worst = max(worst, wait)
            measured[index] += len(watch.waits[0])
            if wait > bound:
                late.append("port %s phase %d: %d cycles up to cycle %d" % (watch.port.name, phase, wait, cycle))
        bench.cover("R17 phase %d" % phase)
    print("MEASURE R17 %s load, VC 1 stalled, VC 0 ready from every 8th cycle, build %s: longest VC 0 wait %d cycles "
          "(bound %d), %d and %d transfers measured" % (load, bench.build, worst, bound, measured[0], measured[1]))
    if min(measured) < 8 * (20 if load == "full" else 8):
        raise CheckError("bench: only %s VC 0 transfers measured" % measured)
    if late:
        raise CheckError("VC 0 waited past %d cycles: %s" % (bound, "; ".join(late)))
    await bench.drain()
    bench.final_checks()


# R3: the last flit of a burst

# (L, ACK_DELAY), with ACK_DELAY at both ends of its range among them
LAST_FLIT_CASES = ((4, 16), (16, 16), (40, 8), (16, 0), (16, 255))


@cocotb.test()
@cocotb.parametrize(case=list(range(len(LAST_FLIT_CASES))))
async def r3_last_flit(dut, case):
    """A corrupt, a dropped and a silently lost last flit of a burst, each with nothing behind it."""
    latency, ack_delay = LAST_FLIT_CASES[case]
    bench = await make_bench(dut, variant=20 + case, latency=latency)
    round_trip = 2 * latency + ack_delay + 16
    for port in bench.ports:
        await bench.write(port, REG_ACK_DELAY, ack_delay)
        if round_trip >= 256:
            # the NAK timeout must stay above the round trip
            await bench.write(port, REG_NAK_TIMEOUT, round_trip + 64)
        port.receiver.set_all("always")
    delivery = Delivery(bench.b)
    bounds = {CORRUPT: 2 * latency + ack_delay + 16, DROP: 2 * latency + ack_delay + 16,
              LOSE: 3 * latency + 2 * ack_delay + 24}
    worst = {kind: 0 for kind in bounds}
    for burst in (1, 9):
        for kind in (CORRUPT, DROP, LOSE):
            sender = bench.a.sender
            target = {}
            limit = sender.taken_total + burst

            def spoil(cycle, flit, target=target, limit=limit):
                if flit.kind == T_DATA and sender.taken_total == limit and flit.payload == sender.last_data \
                        and "sent" not in target:
                    target["sent"] = cycle
                    target["payload"] = flit.payload
                    bench.channel_ab.plan(kind, lambda arriving: arriving is flit)

            def fault(cycle, fault_kind, flit, target=target):
                if flit.payload == target.get("payload"):
                    target["fault"] = cycle

            bench.watch["A"].sent_hooks.append(spoil)
            bench.channel_ab.on_fault = fault
            sender.set_rate(1.0, limit=limit, vcs=[0])
            await bench.wait_until(lambda: sender.taken_total >= limit, 200, "burst taken")
            await wait_quiet(bench, 2000)
            bench.watch["A"].sent_hooks.remove(spoil)
            bench.channel_ab.on_fault = bench.link.fault_seen
            if "fault" not in target:
                raise CheckError("bench: the last flit of the burst was not spoiled")
            start = target["sent"] if kind == LOSE else target["fault"]
            took = delivery.cycles[(0, target["payload"])] - start
            bench.log.info("%s last flit of %d delivered after %d cycles", kind, burst, took)
            worst[kind] = max(worst[kind], took)
    bench.final_checks()
    for kind, label in ((CORRUPT, "corrupt last flit, presentation at s_flit"),
                        (DROP, "dropped last flit, ll_rx_drop pulse"),
                        (LOSE, "silently lost last flit, presentation at m_flit")):
        print("MEASURE R3 %s to delivery, L=%d, ACK_DELAY=%d: %d cycles (bound %d)"
              % (label, latency, ack_delay, worst[kind], bounds[kind]))
    for kind in bounds:
        if worst[kind] > bounds[kind]:
            raise CheckError("%s last flit delivered after %d cycles, bound %d" % (kind, worst[kind], bounds[kind]))


# R4: retry limit

@cocotb.test()
async def r4_retry_limit(dut):
    """Every flit into B corrupted for a while: one retraining request per episode, then nothing."""
    bench = await make_bench(dut, variant=30, settings=None)
    limit = bench.rng.randint(1, 3)
    await bench.write(bench.a, REG_RETRY_LIMIT, limit)
    pulses = PulseWatch(bench, bench.a, "ll_retrain_req")
    for episode in range(2):
        before = len(pulses.pulses)
        bench.a.sender.set_rate(0.3, limit=bench.a.sender.taken_total + 8, vcs=[0])
        bench.a.receiver.set_all("always")
        bench.b.receiver.set_all("always")
        await bench.wait_until(lambda: bench.a.sender.taken_total >= bench.a.sender.limit, 400, "burst taken")
        bench.channel_ab.corrupt_rate = 1.0
        await bench.wait_until(lambda: len(pulses.pulses) > before, 3000, "ll_retrain_req")
        status = await bench.read(bench.a, REG_STATUS)
        if not status >> 3 & 1:
            raise CheckError("STATUS 0x%02x without retraining requested" % status)
        # the retraining and the link-up replay must not start another
        await bench.cycles(1500)
        if len(pulses.pulses) != before + 1 or bench.b.retrain_requests:
            raise CheckError("episode %d: %d retraining requests at A, %d at B, expected one at A"
                             % (episode, len(pulses.pulses) - before, bench.b.retrain_requests))
        if not bench.link.episodes["retrain"] > episode:
            raise CheckError("bench: no retraining after the request")
        status = await bench.read(bench.a, REG_STATUS)
        if not status >> 3 & 1:
            raise CheckError("STATUS 0x%02x lost retraining requested before the acknowledgement moved" % status)
        bench.channel_ab.corrupt_rate = 0.0
        await wait_quiet(bench)
        await bench.idle(50)
        status = await bench.read(bench.a, REG_STATUS)
        if status >> 3 & 1 or status & 3 != RUNNING:
            raise CheckError("STATUS 0x%02x after the acknowledgement advanced" % status)
        await expect(bench, bench.a, REG_CNT_RETRAIN, episode + 1, "CNT_RETRAIN")
        await expect(bench, bench.a, REG_IRQ_STATUS, lambda value: value >> 5 & 1, "IRQ_STATUS bit 5")
        await bench.write(bench.a, REG_IRQ_STATUS, 1 << 5)
        await expect(bench, bench.a, REG_CNT_REPLAY, lambda value: value >= limit + 1, "CNT_REPLAY")
    print("MEASURE R4 RETRY_LIMIT %d: retraining requests at cycles %s, one per episode"
          % (limit, pulses.pulses))
    bench.final_checks()


# R5: replay against saturated new traffic

@cocotb.test()
async def r5_replay_under_saturation(dut):
    """Replay runs start while new DATA flits go out every cycle; the one-port RAM checker must stay quiet."""
    bench = await make_bench(dut, variant=40)
    for port in bench.ports:
        port.sender.set_rate(1.0)
        port.receiver.set_all("always")
    bench.channel_ab.corrupt_rate = 0.01
    bench.channel_ab.drop_rate = 0.005
    bench.channel_ab.lose_rate = 0.005
    await bench.cycles(2500)
    bench.channel_ab.corrupt_rate = bench.channel_ab.drop_rate = bench.channel_ab.lose_rate = 0.0
    await wait_quiet(bench)
    bench.final_checks()
    rules = bench.rules["A"]
    runs = await bench.read(bench.a, REG_CNT_REPLAY)
    faults = sum(bench.channel_ab.counts[kind] for kind in (CORRUPT, DROP, LOSE))
    print("MEASURE R5 build %s: %d payloads A to B, %d channel faults, %d replay runs, %d replayed flits, "
          "window peak %d" % (bench.build, bench.a.sender.taken_total, faults, runs, rules.replays,
                              rules.window_peak))
    if runs < 5 or rules.replays < 5:
        raise CheckError("only %d replay runs and %d replayed flits under saturated traffic" % (runs, rules.replays))


# R6: quiesce with a stalled consumer

@cocotb.test()
@cocotb.parametrize(case=["stalled_consumer", "credit_return_lost"])
async def r6_quiesce_drain(dut, case):
    """No ll_quiesce_ack while the receive buffer holds payloads or freed slots are owed, then the acknowledgement."""
    bench = await make_bench(dut, variant=50 + (case == "credit_return_lost"))
    a, b = bench.a, bench.b
    if case == "credit_return_lost":
        await bench.write(a, REG_REFRESH_TIMEOUT, 300)
    b.receiver.set_all("stalled")
    count = bench.rng.randint(5, 20)
    a.sender.set_rate(1.0, limit=count, vcs=[0])
    await bench.wait_until(lambda: a.sender.taken_total >= count, 200, "payloads taken")
    await bench.idle(3 * bench.latency + 60)

    link = bench.link
    link.busy = True
    link.quiesce_req = 1
    acks = {"A": [], "B": []}
    returned = {}

    def watch_acks(cycle):
        for port in bench.ports:
            if port.quiesce_ack and not acks[port.name]:
                returned[port.name] = dict(bench.rules[port.name].credit_sent)
            if port.quiesce_ack:
                acks[port.name].append(cycle)

    bench.hooks.append(watch_acks)
    await bench.idle(200)
    if acks["A"] or acks["B"]:
        raise CheckError("ll_quiesce_ack with %d payloads held at B: %s" % (count, acks))

    await bench.write(a, REG_CNT_REFRESH, 0)
    if case == "credit_return_lost":
        bench.channel_ba.lose_filter = lambda flit: True
    b.receiver.set_all("always")
    await bench.wait_until(lambda: b.scoreboard.outstanding() == 0, 200, "delivery at B")
    delivered_at = bench.cycle
    if case == "credit_return_lost":
        await bench.idle(2 * bench.latency + 40)
        bench.channel_ba.lose_filter = None
        if acks["A"]:
            raise CheckError("ll_quiesce_ack at A with its credits not returned")
    await bench.wait_until(lambda: acks["A"] and acks["B"], 1000, "ll_quiesce_ack at both ends")
    rise_b = acks["B"][0]
    rise_a = acks["A"][0]
    if returned["B"].get(0) != count:
        raise CheckError("ll_quiesce_ack at B in cycle %d with VC 0's count %s sent, %d delivered"
                         % (rise_b, returned["B"].get(0), count))
    if int(a.h["tx_credit"].value) != (1 << bench.num_vc) - 1:
        raise CheckError("ll_quiesce_ack at A with tx_credit 0x%x" % int(a.h["tx_credit"].value))
    refreshes = await bench.read(a, REG_CNT_REFRESH)
    print("MEASURE R6 %s: %d payloads released at cycle %d, ll_quiesce_ack at B after %d and at A after %d "
          "cycles, %d refreshes" % (case, count, delivered_at, rise_b - delivered_at, rise_a - delivered_at,
                                     refreshes))
    if case == "credit_return_lost" and not refreshes:
        raise CheckError("credits came back with no refresh")
    bench.hooks.remove(watch_acks)
    link.quiesce_req = 0
    await bench.cycles(4)
    link.busy = False
    if not await link.quiesce_episode(40, wait_limit=400):
        raise CheckError("L1 not reached once both ends were idle")
    await run_and_drain(bench, 200)


# R11: the NAK timer on an idle link

NAK_TIMEOUT = 100
QUIET_WINDOW = 3200


class QuietWatch:
    """Fails on any flit at either m_flit port after quiet, except ACK flits without a NAK within settle cycles."""

    def __init__(self, bench, settle):
        self.bench = bench
        self.settle = settle
        self.quiet_at = None
        self.late = {port.name: [] for port in bench.ports}
        bench.hooks.append(self.on_cycle)

    def start(self):
        self.quiet_at = self.bench.cycle
        for port in self.bench.ports:
            self.bench.watch[port.name].sent_hooks.append(functools.partial(self.on_sent, port.name))

    def on_sent(self, name, cycle, flit):
        if flit.kind != T_ACK or flit.nak is not None:
            self.bench.fail("port %s: %s sent %d cycles after quiet" % (name, flit, cycle - self.quiet_at))
        elif cycle > self.quiet_at + self.settle:
            self.bench.fail("port %s: ACK flit sent %d cycles after quiet, settle %d"
                            % (name, cycle - self.quiet_at, self.settle))
        self.late[name].append(cycle - self.quiet_at)

    def on_cycle(self, cycle):
        if self.quiet_at is None or cycle <= self.quiet_at + self.settle:
            return
        for port in self.bench.ports:
            if int(port.h["m_flit_valid"].value):
                self.bench.fail("port %s: m_flit_valid %d cycles after quiet" % (port.name, cycle - self.quiet_at))


@cocotb.test()
@cocotb.parametrize(case=["lost", "lost_twice", "corrupt_ack", "dropped_ack"])
async def r11_idle_after_repair(dut, case):
    """A lost DATA flit repaired, or an ACK flit spoiled on an idle link, then nothing sent and no NAK timeout."""
    bench = await make_bench(dut, variant=60 + ["lost", "lost_twice", "corrupt_ack", "dropped_ack"].index(case))
    a, b = bench.a, bench.b
    for port in bench.ports:
        await bench.write(port, REG_NAK_TIMEOUT, NAK_TIMEOUT)
        port.receiver.set_all("always")
    await wait_quiet(bench)
    await bench.idle(3 * bench.latency)
    for port in bench.ports:
        for address in (REG_CNT_CRC, REG_CNT_DROP, REG_CNT_NAK_TX, REG_CNT_NAK_RX, REG_CNT_NAK_TIMEOUT,
                        REG_CNT_REPLAY):
            await bench.write(port, address, 0)
    start = bench.cycle

    # Each header returns one VC's count and an owed ACK waits up to
    # ACK_DELAY cycles, so the counts freed before quiet all go out within
    # 2 x NUM_VC ACK flits. Nothing received after quiet owes another.
    ack_delay = 16
    settle = 2 * bench.num_vc * (ack_delay + 2)
    quiet = QuietWatch(bench, settle)

    burst = 8
    target = (bench.rules["A"].new_count + 3) % SEQ_MOD
    losses = {"lost": 1, "lost_twice": 2}.get(case, 0)
    lost = []

    def lose(flit):
        if flit.kind == T_DATA and flit.seq == target and len(lost) < losses:
            lost.append(bench.cycle)
            return True
        return False

    if losses:
        bench.channel_ab.lose_filter = lose
    a.sender.set_rate(1.0, limit=a.sender.taken_total + burst, vcs=[0])
    await bench.wait_until(lambda: a.sender.taken_total >= a.sender.limit, 200, "burst taken")
    if case in ("corrupt_ack", "dropped_ack"):
        # A's idle-sender ACK flit, sent ACK_DELAY cycles after the burst
        # and before B's acknowledgement can return, reaches B with nothing
        # missing, so B's NAK names a number A has not used
        bench.channel_ab.plan(CORRUPT if case == "corrupt_ack" else DROP, lambda flit: flit.kind == T_ACK)
        await bench.wait_until(lambda: not bench.channel_ab.planned, 400, "spoiled ACK flit at B")
        await bench.wait_until(lambda: bench.watch["B"].naks_sent(start) >= 1, 20, "NAK from B")
    await wait_quiet(bench)
    bench.channel_ab.lose_filter = None
    if len(lost) != losses:
        raise CheckError("bench: seq %d lost %d times, planned %d" % (target, len(lost), losses))
    quiet.start()
    last_nak = max(cycle for cycle, flit in bench.watch["B"].sent if flit.kind in (T_DATA, T_ACK)
                   and flit.nak is not None)
    timeouts = await bench.read(b, REG_CNT_NAK_TIMEOUT)

    # A timer left running would expire many times over, and the window
    # also outlasts the reset replay and refresh timeouts together
    window = max(QUIET_WINDOW, last_nak + 3 * NAK_TIMEOUT - bench.cycle)
    await bench.idle(window)
    await expect(bench, b, REG_CNT_NAK_TIMEOUT, timeouts, "CNT_NAK_TIMEOUT after quiet")
    bench.final_checks()

    # counts of the repair, all from the specification's rules
    expected_timeouts = 1 if case == "lost_twice" else 0
    if timeouts != expected_timeouts:
        raise CheckError("CNT_NAK_TIMEOUT %d at B before quiet, expected %d" % (timeouts, expected_timeouts))
    # The gap NAKs [target, target + 1) and the timeout NAKs [a, n); a
    # spoiled ACK flit NAKs [n, n + 1), where n is A's next number
    unused = bench.rules["A"].new_count % SEQ_MOD
    wanted = {"lost": [(target, 1)], "lost_twice": [(target, 1), (target, burst - 3)]}.get(case, [(unused, 1)])
    ranges = [flit.nak for cycle, flit in bench.watch["B"].sent if cycle >= start and flit.kind in (T_DATA, T_ACK)
              and flit.nak is not None]
    if ranges != wanted or bench.watch["A"].naks_sent(start):
        raise CheckError("NAKs sent by B %s, expected %s, and %d by A" % (ranges, wanted,
                                                                       bench.watch["A"].naks_sent(start)))
    naks = len(ranges)
    await expect(bench, b, REG_CNT_NAK_TX, naks, "CNT_NAK_TX")
    await expect(bench, a, REG_CNT_NAK_RX, naks, "CNT_NAK_RX")
    await expect(bench, a, REG_CNT_NAK_TIMEOUT, 0, "CNT_NAK_TIMEOUT")
    await expect(bench, a, REG_CNT_REPLAY, losses, "CNT_REPLAY")
    await expect(bench, b, REG_CNT_CRC, int(case == "corrupt_ack"), "CNT_CRC")
    await expect(bench, b, REG_CNT_DROP, int(case == "dropped_ack"), "CNT_DROP")
    late = ["%s at +%s" % (name, ", +".join(map(str, cycles))) for name, cycles in quiet.late.items() if cycles]
    print("MEASURE R11 %s, NAK_TIMEOUT %d, L=%d: %d NAKs, CNT_NAK_TIMEOUT %d, then %d cycles quiet; "
          "ACK flits after quiet: %s (settle %d)" % (case, NAK_TIMEOUT, bench.latency, naks, timeouts, window,
                                                    ", ".join(late) or "none", settle))
