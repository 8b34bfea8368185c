"""Flushes and quiesce outside RUNNING of Olivares-RPL on the pair bench."""

import cocotb

from rpl_directed import make_bench, wait_quiet
from rpl_flit import T_INIT
from rpl_model import DISABLED, INIT, REG_CNT_FLUSH, REG_IRQ_STATUS
from rpl_traffic import CheckError


class OutsideRunning:
    """s_tx_ready, tx_credit and m_rx_valid low at one port whenever tl_up is low."""

    def __init__(self, bench, port):
        self.bench = bench
        self.port = port
        self.cycles = 0
        bench.hooks.append(self.on_cycle)

    def on_cycle(self, cycle):
        port = self.port
        if port.in_reset or int(port.h["tl_up"].value):
            return
        self.cycles += 1
        for signal in ("s_tx_ready", "tx_credit", "m_rx_valid"):
            if int(port.h[signal].value):
                self.bench.fail("port %s: %s high with tl_up low" % (port.name, signal))


async def flush_counts(bench, counts):
    for port, count in zip(bench.ports, counts):
        if port.flushes != count:
            raise CheckError("port %s: %d pulses of tl_flushed, expected %d" % (port.name, port.flushes, count))
        value = await bench.read(port, REG_CNT_FLUSH)
        if value != count:
            raise CheckError("port %s: CNT_FLUSH %d, expected %d" % (port.name, value, count))


async def resume(bench, cycles=600):
    before = [port.scoreboard.delivered_total for port in bench.ports]
    for port in bench.ports:
        port.sender.set_rate(0.7, vcs=range(bench.num_vc))
        port.receiver.randomize()
    await bench.cycles(cycles)
    moved = [port.scoreboard.delivered_total - then for port, then in zip(bench.ports, before)]
    if min(moved) < 20:
        raise CheckError("traffic did not resume after the flush: %s delivered" % moved)
    await bench.drain()


@cocotb.test()
async def flit_held_on_disable(dut):
    """ENABLE cleared while the LPM holds off a flit: it stays presented, unchanged, and is the only flit sent."""
    bench = await make_bench(dut, variant=1)
    a, b = bench.a, bench.b
    guards = [OutsideRunning(bench, port) for port in bench.ports]
    for port in bench.ports:
        port.sender.set_rate(1.0)
        port.receiver.set_all("always")
    await bench.cycles(bench.rng.randint(150, 300))

    bench.link.busy = True
    bench.channel_ab.blocked = True
    await bench.wait_until(lambda: int(a.h["m_flit_valid"].value), 20, "a flit held at A")
    await bench.cycles(bench.rng.randint(2, 12))
    held = a.h["m_flit_data"].value.to_unsigned()
    await bench.disable(a)
    disabled_at = bench.cycle
    a.sender.set_rate(0.0)
    changed = []

    def watch_held(cycle):
        if not int(a.h["m_flit_valid"].value):
            bench.fail("port A: m_flit_valid fell with the held flit not taken")
        elif a.h["m_flit_data"].value.to_unsigned() != held:
            changed.append(cycle)

    bench.hooks.append(watch_held)
    await bench.wait_until(lambda: a.state == DISABLED and a.flushes == 1, 10, "flush at A")
    await bench.cycles(60)
    bench.hooks.remove(watch_held)
    if changed:
        raise CheckError("port A: the held flit changed on m_flit_data in cycles %s" % changed[:4])

    # The LPM takes it once the link is back, and A sends nothing more
    # while DISABLED
    bench.link.busy = False
    await bench.link.fault_episode(30)
    await bench.idle(80)
    sent = [(cycle, flit) for cycle, flit in bench.watch["A"].sent if cycle >= disabled_at]
    if len(sent) != 1 or sent[0][1].raw != held:
        raise CheckError("port A sent %s while DISABLED, expected only the held flit"
                         % [(cycle, str(flit)) for cycle, flit in sent])
    await bench.enable(a)
    await bench.wait_running(4 * bench.init_bound() + 400)
    await resume(bench)
    bench.final_checks()
    await flush_counts(bench, (1, 1))
    print("MEASURE flit held on m_flit at the disable of A: sent once at cycle %d, %d cycles after the "
          "disable; %d cycles checked with tl_up low" % (sent[0][0], sent[0][0] - disabled_at,
                                                         sum(guard.cycles for guard in guards)))


@cocotb.test()
async def payload_held_on_disable(dut):
    """ENABLE cleared at B with payloads held for a stalled consumer: m_rx_valid falls, all are lost and reported."""
    bench = await make_bench(dut, variant=2)
    a, b = bench.a, bench.b
    guard = OutsideRunning(bench, b)
    count = bench.rng.randint(6, 12)
    b.receiver.set_all("stalled")
    # a ready already high takes one more payload of its VC before the stall
    allowed = sum(b.receiver.allowance())
    a.sender.set_rate(1.0, limit=count)
    await bench.wait_until(lambda: a.sender.taken_total >= count, 200, "payloads taken")
    await bench.idle(4 * bench.latency + 40)
    if not int(b.h["m_rx_valid"].value):
        raise CheckError("port B: no payload presented to the stalled consumer")
    delivered = b.scoreboard.delivered_total
    if delivered > allowed:
        raise CheckError("port B: %d payloads delivered to stalled consumers, %d readys were held"
                         % (delivered, allowed))
    held = count - delivered
    await bench.disable(b)
    await bench.wait_until(lambda: b.flushes == 1, 10, "flush at B")
    if int(b.h["m_rx_valid"].value):
        raise CheckError("port B: m_rx_valid high after the flush")
    await bench.link.fault_episode(30)
    await bench.enable(b)
    await bench.wait_running(4 * bench.init_bound() + 400)
    b.receiver.set_all("always")
    await resume(bench)
    bench.final_checks()
    await flush_counts(bench, (1, 1))
    if b.scoreboard.lost_total != held:
        raise CheckError("%d of the %d payloads held at B lost, expected all" % (b.scoreboard.lost_total, held))
    print("MEASURE disable of B with %d payloads held: all lost and reported, %d cycles checked with tl_up low"
          % (held, guard.cycles))


@cocotb.test()
async def disable_in_init(dut):
    """ENABLE cleared in INIT with an INIT held on m_flit: no flush is reported, the INIT stays until taken."""
    bench = await make_bench(dut, variant=3, up=False)
    a, b = bench.a, bench.b
    guards = [OutsideRunning(bench, port) for port in bench.ports]
    for port in bench.ports:
        await bench.program(port)
    bench.channel_ab.blocked = True
    await bench.enable(a)
    await bench.wait_until(lambda: int(a.h["m_flit_valid"].value), 20, "an INIT at A")
    held = a.h["m_flit_data"].value.to_unsigned()
    await bench.idle(bench.rng.randint(70, 150))
    await bench.disable(a)
    await bench.idle(40)
    if a.state != DISABLED or a.flushes or a.tl_up:
        raise CheckError("port A: state %d, %d flushes reported after a disable in INIT" % (a.state, a.flushes))
    if not int(a.h["m_flit_valid"].value) or a.h["m_flit_data"].value.to_unsigned() != held:
        raise CheckError("port A: the INIT held on m_flit was withdrawn or changed")
    status = await bench.read(a, REG_IRQ_STATUS)
    if status & 0x3:
        raise CheckError("port A: IRQ_STATUS 0x%02x after a disable in INIT" % status)

    # B then sees that INIT and more from A once A is enabled again, with
    # the one held INIT first
    bench.channel_ab.blocked = False
    await bench.idle(bench.latency + 4)
    taken = [flit for _, flit in bench.watch["A"].sent]
    if len(taken) != 1 or taken[0].kind != T_INIT or taken[0].raw != held:
        raise CheckError("port A sent %s, expected only the held INIT" % [str(flit) for flit in taken])
    await bench.enable(a)
    await bench.enable(b)
    await bench.wait_running(4 * bench.init_bound())
    await resume(bench)
    bench.final_checks()
    await flush_counts(bench, (0, 0))
    print("MEASURE disable of A in INIT with an INIT held: none reported, %d cycles checked with tl_up low"
          % sum(guard.cycles for guard in guards))


@cocotb.test()
async def quiesce_outside_running(dut):
    """ll_quiesce_req while both ends are DISABLED, then with one in INIT, then L1 once both run."""
    bench = await make_bench(dut, variant=4, up=False)
    a, b = bench.a, bench.b
    for port in bench.ports:
        await bench.program(port)
    highs = {"A": 0, "B": 0}

    def count_acks(cycle):
        for port in bench.ports:
            highs[port.name] += port.quiesce_ack

    bench.hooks.append(count_acks)
    bench.link.busy = True
    bench.link.quiesce_req = 1
    await bench.idle(50)
    disabled = dict(highs)
    if min(disabled.values()) < 45:
        raise CheckError("ll_quiesce_ack high for %s of 50 cycles with both ends DISABLED" % disabled)

    # A in INIT is never idle; B DISABLED with a payload presented drops its
    # acknowledgement for as long as the payload waits
    await bench.enable(a)
    await bench.idle(4)
    b.sender.set_rate(1.0, limit=1, vcs=[0], credit_aware=False)
    start = dict(highs)
    await bench.idle(150)
    if a.state != INIT or b.sender.taken_total or not b.sender.valid:
        raise CheckError("bench: A in state %d, B took %d payloads" % (a.state, b.sender.taken_total))
    if highs["A"] != start["A"] or highs["B"] != start["B"]:
        raise CheckError("ll_quiesce_ack high in %d cycles at A in INIT and %d at B with a payload waiting"
                         % (highs["A"] - start["A"], highs["B"] - start["B"]))
    bench.link.quiesce_req = 0
    bench.link.busy = False
    await bench.idle(2)

    await bench.enable(b)
    await bench.wait_running(4 * bench.init_bound())
    b.receiver.set_all("always")
    a.receiver.set_all("always")
    await wait_quiet(bench)
    if not await bench.link.quiesce_episode(40, wait_limit=600):
        raise CheckError("L1 not reached with both ends running and idle")
    bench.hooks.remove(count_acks)
    await resume(bench)
    bench.final_checks()
    print("MEASURE quiesce outside RUNNING: acknowledged in %s of 50 cycles DISABLED, never in INIT or with a "
          "payload waiting" % disabled)


@cocotb.test()
async def flush_storm(dut):
    """Disables, one-sided resets and disables of both ends under saturated traffic with faults."""
    bench = await make_bench(dut, variant=5)
    guards = [OutsideRunning(bench, port) for port in bench.ports]
    for channel in (bench.channel_ab, bench.channel_ba):
        channel.corrupt_rate = 0.01
        channel.drop_rate = 0.005
        channel.lose_rate = 0.005
    kinds = []
    expected = [0, 0]
    for episode in range(8):
        for port in bench.ports:
            port.sender.set_rate(1.0)
            port.receiver.randomize()
        await bench.cycles(bench.rng.randint(100, 400))
        kind = bench.rng.choice(("disable", "disable", "reset", "both"))
        index = bench.rng.randrange(2)
        port = bench.ports[index]
        kinds.append("%s %s" % (kind, port.name if kind != "both" else "both"))
        if kind == "reset":
            # the reset end starts from zero counts, the peer reports one
            await bench.reset_port(port, bench.rng.randint(1, 6), bench.rng.randint(0, 30))
            expected[index] = 0
            expected[1 - index] += 1
        elif kind == "disable":
            await bench.disable(port)
            await bench.cycles(bench.rng.randint(1, 20))
            await bench.link.fault_episode(bench.rng.randint(10, 40))
            await bench.enable(port)
            expected[0] += 1
            expected[1] += 1
        else:
            await bench.disable(bench.a)
            await bench.disable(bench.b)
            await bench.link.fault_episode(bench.rng.randint(10, 40))
            await bench.enable(bench.b)
            await bench.enable(bench.a)
            expected[0] += 1
            expected[1] += 1
        await bench.wait_running(4 * bench.init_bound() + 600)
    for channel in (bench.channel_ab, bench.channel_ba):
        channel.corrupt_rate = channel.drop_rate = channel.lose_rate = 0.0
    await resume(bench)
    bench.final_checks()
    for port, count in zip(bench.ports, expected):
        value = await bench.read(port, REG_CNT_FLUSH)
        if value != count:
            raise CheckError("port %s: CNT_FLUSH %d after %s, expected %d" % (port.name, value, kinds, count))
    lost = [port.scoreboard.lost_total for port in bench.ports]
    print("MEASURE flush storm: %s; CNT_FLUSH %s, payloads lost to flushes %s, %d cycles checked with tl_up low"
          % (", ".join(kinds), expected, lost, sum(guard.cycles for guard in guards)))


@cocotb.test()
async def inits_back_to_back(dut):
    """A port reset under traffic comes back with INIT_INTERVAL 1: the peer flushes once for its INITs in a row."""
    bench = await make_bench(dut, variant=6)
    a, b = bench.a, bench.b
    for port in bench.ports:
        port.sender.set_rate(0.7, vcs=range(bench.num_vc))
        port.receiver.randomize()
    await bench.cycles(bench.rng.randint(200, 400))
    b.settings.init_interval = 1
    runs = []

    def unseen_inits(cycle, flit):
        if flit.kind == T_INIT and not flit.seen:
            if runs and runs[-1][1] == cycle - 1:
                runs[-1][1] = cycle
            else:
                runs.append([cycle, cycle])

    bench.watch["A"].taken_hooks.append(unseen_inits)
    await bench.reset_port(b, bench.rng.randint(2, 6), bench.rng.randint(0, 20))
    await bench.wait_running(4 * bench.init_bound() + 400)
    await resume(bench)
    bench.final_checks()
    longest = max((last - first + 1 for first, last in runs), default=0)
    if longest < 2:
        raise CheckError("bench: no two INITs without SEEN reached A in consecutive cycles: %s" % runs)
    await flush_counts(bench, (1, 0))
    print("MEASURE INITs without SEEN at A after B's reset: runs %s, one flush" % runs)
