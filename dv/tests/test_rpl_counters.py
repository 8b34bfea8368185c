"""Counters, interrupts, the credit split error and one-sided resets of Olivares-RPL on the pair bench."""

import cocotb
from cocotb.triggers import RisingEdge

from rpl_channel import CORRUPT, DROP, LOSE
from rpl_directed import PulseWatch, expect, inject, make_bench, replayed_seqs, runs_of, wait_quiet
from rpl_flit import SEQ_MOD, T_DATA, build_ack, build_data, seal
from rpl_model import (
    COUNTERS,
    DISABLED,
    ID_VALUE,
    INIT,
    REG_CAP,
    REG_CNT_CRC,
    REG_CNT_DROP,
    REG_CNT_DUP,
    REG_CNT_FLUSH,
    REG_CNT_NAK_RX,
    REG_CNT_NAK_TIMEOUT,
    REG_CNT_NAK_TX,
    REG_CNT_PROTO,
    REG_CNT_REFRESH,
    REG_CNT_REPLAY,
    REG_CNT_REPLAY_TIMER,
    REG_CNT_RETRAIN,
    REG_CREDIT0,
    REG_CTRL,
    REG_ID,
    REG_INIT_INTERVAL,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_NAK_TIMEOUT,
    REG_REFRESH_TIMEOUT,
    REG_REPLAY_TIMEOUT,
    REG_RETRY_LIMIT,
    REG_STATUS,
    RUNNING,
    TIMERS,
)
from rpl_traffic import CheckError

# outputs that must be low in reset and in the first cycle after it
QUIET_IN_RESET = ("s_tx_ready", "tx_credit", "m_rx_valid", "tl_up", "tl_flushed", "m_flit_valid",
                  "s_flit_ready", "ll_quiesce_ack", "ll_retrain_req", "irq")

UNMAPPED = (0x00C, 0x01C, 0x04C, 0x07C, 0x0B0, 0xFFC)


async def clear_counters(bench, port):
    for address in COUNTERS:
        await bench.write(port, address, 0xFFFF)
    for address in COUNTERS:
        await expect(bench, port, address, 0, "%s after a write" % COUNTERS[address])


async def irq_bit(bench, port, bit, name):
    """The bit is set, its W1C clears it alone, and irq follows IRQ_ENABLE."""
    status = await bench.read(port, REG_IRQ_STATUS)
    if not status >> bit & 1:
        raise CheckError("port %s: IRQ_STATUS 0x%02x without bit %d (%s)" % (port.name, status, bit, name))
    enable = await bench.read(port, REG_IRQ_ENABLE)
    await bench.write(port, REG_IRQ_ENABLE, 1 << bit)
    await bench.cycles(2)
    if not int(port.h["irq"].value):
        raise CheckError("port %s: irq low with IRQ_STATUS bit %d set and enabled alone" % (port.name, bit))
    await bench.write(port, REG_IRQ_STATUS, 0)
    await bench.cycles(2)
    if not int(port.h["irq"].value):
        raise CheckError("port %s: a write of 0 to IRQ_STATUS cleared bit %d" % (port.name, bit))
    await bench.write(port, REG_IRQ_STATUS, 1 << bit)
    await bench.cycles(2)
    if int(port.h["irq"].value):
        raise CheckError("port %s: irq high after bit %d was cleared by W1C" % (port.name, bit))
    after = await bench.read(port, REG_IRQ_STATUS)
    if after >> bit & 1 or status & ~(1 << bit) & ~after:
        raise CheckError("port %s: IRQ_STATUS 0x%02x after W1C of bit %d from 0x%02x" % (port.name, after, bit, status))
    await bench.write(port, REG_IRQ_ENABLE, enable)
    return status


async def unmapped_access(bench, port, address, write):
    """An access that must end with pslverr, which the APB host checks."""
    if write:
        await port.apb.write(address, 0xFFFFFFFF, error_expected=True)
    else:
        await port.apb.read(address, error_expected=True)
    await RisingEdge(bench.dut.clk)
    bench.progress()


@cocotb.test()
async def fault_counters(dut):
    """Corrupt, dropped, lost and duplicate flits and NAKs: every count exact, IRQ bits 2 and 3."""
    bench = await make_bench(dut, variant=1)
    for port in bench.ports:
        await clear_counters(bench, port)
        port.receiver.set_all("always")
    for kind, count in ((CORRUPT, 3), (DROP, 2), (LOSE, 2)):
        for _ in range(count):
            bench.channel_ab.plan(kind, lambda flit: flit.kind == T_DATA)
    bench.channel_ba.plan(CORRUPT)
    bench.a.sender.set_rate(0.8, limit=120)
    bench.b.sender.set_rate(0.3, limit=40)
    await bench.wait_until(lambda: bench.a.sender.taken_total >= 120 and bench.b.sender.taken_total >= 40, 3000,
                           "traffic taken")
    await wait_quiet(bench)
    bench.final_checks()
    if bench.channel_ab.planned or bench.channel_ba.planned:
        raise CheckError("bench: planned faults left over")
    for port in bench.ports:
        watch = bench.watch[port.name]
        values = {}
        for address, wanted in ((REG_CNT_CRC, port.corrupt_accepted), (REG_CNT_DROP, port.drop_pulses),
                                (REG_CNT_DUP, watch.duplicates()), (REG_CNT_NAK_TX, watch.naks_sent()),
                                (REG_CNT_NAK_RX, watch.naks_taken()), (REG_CNT_PROTO, 0), (REG_CNT_FLUSH, 0)):
            values[COUNTERS[address]] = await expect(bench, port, address, wanted, COUNTERS[address])
        runs = await bench.read(port, REG_CNT_REPLAY)
        timers = await bench.read(port, REG_CNT_REPLAY_TIMER)
        naks = values["CNT_NAK_RX"]
        link_ups = sum(bench.link.episodes[kind] for kind in ("fault", "retrain"))
        seen = runs_of(replayed_seqs(bench, 0, port.name))
        bench.log.info("port %s: NAKs taken %s; replay runs seen %s", port.name,
                       [(cycle, flit.nak) for cycle, flit, live, _ in watch.taken if flit.good and live
                        and flit.kind != 3 and flit.nak is not None],
                       [(run[0][0], [seq for _, seq in run]) for run in seen])
        if naks and not runs or runs > naks + timers + link_ups:
            raise CheckError("port %s: CNT_REPLAY %d with %d NAKs received, %d timer expiries and %d link-ups"
                             % (port.name, runs, naks, timers, link_ups))
        print("MEASURE counters at %s: %s, CNT_REPLAY %d, CNT_REPLAY_TIMER %d"
              % (port.name, ", ".join("%s %d" % item for item in values.items()), runs, timers))
    await irq_bit(bench, bench.b, 2, "corrupt flit")
    await irq_bit(bench, bench.b, 3, "dropped flit")
    await irq_bit(bench, bench.a, 2, "corrupt flit")
    await clear_counters(bench, bench.b)


@cocotb.test()
async def protocol_errors(dut):
    """Made-up flits of every protocol error kind, each counted once in CNT_PROTO, then traffic as before."""
    bench = await make_bench(dut, variant=2)
    a, b = bench.a, bench.b
    b.receiver.set_all("always")
    b.receiver.set(0, "stalled")
    a.sender.set_rate(1.0, limit=3, vcs=[0])
    await bench.wait_until(lambda: a.sender.taken_total >= 3, 100, "payloads taken")
    await wait_quiet(bench)
    received = bench.rules["A"].new_count % SEQ_MOD
    b_next = bench.rules["B"].new_count % SEQ_MOD
    region = b.model.regions[0]
    errors = [
        ("type 0", seal(0)),
        ("DATA outside the window", build_data(received + 300, b_next, 0, 3, 7)),
        ("slot beyond the region", build_data(received + 1, b_next, 0, region, 7) if region < 256 else None),
        ("ACK beyond the next sequence number", build_ack(received, b_next + 40)),
        ("credit return beyond the slots used", build_ack(received, b_next, credit=(0, 5))),
    ]
    if bench.num_vc < 4:
        errors.append(("VC without a region", build_data(received + 3, b_next, bench.num_vc, 0, 7)))
    # CNT_PROTO is counted here, so the model leaves it alone
    b.model.unknown_counters.add("CNT_PROTO")
    injected = 0
    missed = []
    for name, raw in errors:
        if raw is None:
            continue
        bench.log.info("injecting %s", name)
        flit = inject(bench, b, raw)
        injected += 1
        await bench.cycles(6)
        counted = await bench.read(b, REG_CNT_PROTO)
        if counted != injected - len(missed):
            missed.append(name)
            bench.log.error("%s (%s) not counted in CNT_PROTO", name, flit)
    print("MEASURE protocol errors: %d kinds injected at B, %d counted, not counted: %s"
          % (injected, injected - len(missed), missed or "none"))
    await irq_bit(bench, b, 4, "protocol error")
    b.receiver.set_all("always")
    for port in bench.ports:
        port.sender.set_rate(0.5, limit=port.sender.taken_total + 60)
    await bench.cycles(200)
    await wait_quiet(bench)
    bench.final_checks()
    await expect(bench, b, REG_CNT_PROTO, injected - len(missed), "CNT_PROTO")
    await expect(bench, a, REG_CNT_PROTO, 0, "CNT_PROTO")
    for address in (REG_CNT_DUP, REG_CNT_NAK_TX, REG_CNT_CRC):
        bench.log.info("B %s %d", COUNTERS[address], await bench.read(b, address))
    if missed:
        raise CheckError("protocol errors not counted: %s" % ", ".join(missed))


@cocotb.test()
async def timer_counters(dut):
    """Replay timer, NAK timeout and refresh, each provoked alone, with IRQ bit 7 on the irq port."""
    bench = await make_bench(dut, variant=3)
    a, b = bench.a, bench.b
    for port in bench.ports:
        port.receiver.set_all("always")
        await clear_counters(bench, port)

    # replay timer: B's ACK flits lost
    await bench.write(a, REG_REPLAY_TIMEOUT, 150)
    await bench.write(a, REG_IRQ_ENABLE, 0x80)
    bench.channel_ba.lose_filter = lambda flit: True
    a.sender.set_rate(1.0, limit=6, vcs=[0])
    await bench.wait_until(lambda: a.sender.taken_total >= 6, 100, "burst taken")
    await bench.idle(100)
    if int(a.h["irq"].value):
        raise CheckError("irq at A before the replay timer expired, IRQ_ENABLE 0x80")
    bench.channel_ba.lose_filter = None
    await bench.wait_until(lambda: int(a.h["irq"].value), 200, "irq at A from the replay timer")
    await wait_quiet(bench)
    await expect(bench, a, REG_CNT_REPLAY_TIMER, 1, "CNT_REPLAY_TIMER")
    await expect(bench, a, REG_CNT_REPLAY, 1, "CNT_REPLAY")
    await expect(bench, b, REG_CNT_DUP, 6, "CNT_DUP")
    await bench.write(a, REG_IRQ_STATUS, 0x80)
    await bench.cycles(2)
    if int(a.h["irq"].value):
        raise CheckError("irq at A after W1C of IRQ_STATUS bit 7")
    await expect(bench, a, REG_IRQ_STATUS, lambda value: not value >> 7 & 1, "IRQ_STATUS bit 7 after W1C")
    await bench.write(a, REG_IRQ_ENABLE, 0x7F)
    await bench.write(a, REG_REPLAY_TIMEOUT, 4000)

    # NAK timeout: every send of one flit lost for a while, with the retry
    # limit out of the way
    await bench.write(b, REG_NAK_TIMEOUT, 60)
    await bench.write(a, REG_RETRY_LIMIT, 15)
    lost = {}

    def lose_third(flit):
        if flit.kind == T_DATA and flit.seq == lost.get("seq"):
            return True
        return False

    bench.channel_ab.lose_filter = lose_third
    lost["seq"] = (bench.rules["A"].new_count + 2) % SEQ_MOD
    start = bench.cycle
    a.sender.set_rate(1.0, limit=a.sender.taken_total + 8, vcs=[0])
    await bench.idle(400)
    window = bench.cycle - start
    bench.channel_ab.lose_filter = None
    await wait_quiet(bench)
    timeouts = await bench.read(b, REG_CNT_NAK_TIMEOUT)
    sent = await bench.read(b, REG_CNT_NAK_TX)
    if not 2 <= timeouts <= window // 60 + 1 or timeouts >= sent:
        raise CheckError("CNT_NAK_TIMEOUT %d with NAK_TIMEOUT 60 over %d cycles and %d NAKs sent"
                         % (timeouts, window, sent))
    await expect(bench, b, REG_CNT_NAK_TX, bench.watch["B"].naks_sent(), "CNT_NAK_TX")

    # refresh: VC 0's credit returns lost
    await clear_counters(bench, a)
    await bench.write(a, REG_REFRESH_TIMEOUT, 200)
    bench.channel_ba.lose_filter = lambda flit: True
    a.sender.set_rate(1.0, limit=a.sender.taken_total + 10, vcs=[0])
    await bench.idle(120)
    bench.channel_ba.lose_filter = None
    await bench.idle(200)
    await wait_quiet(bench)
    await expect(bench, a, REG_CNT_REFRESH, 1, "CNT_REFRESH")
    await expect(bench, a, REG_CNT_REPLAY_TIMER, 0, "CNT_REPLAY_TIMER")
    print("MEASURE timer counters: CNT_NAK_TIMEOUT %d of %d NAKs over %d cycles at NAK_TIMEOUT 60, "
          "CNT_REFRESH 1, CNT_REPLAY_TIMER 1" % (timeouts, sent, window))
    bench.final_checks()


@cocotb.test()
async def retry_and_flush_counters(dut):
    """CNT_RETRAIN and IRQ bit 5 from the retry limit, CNT_FLUSH and IRQ bits 0 and 1 from a disable."""
    bench = await make_bench(dut, variant=4)
    a, b = bench.a, bench.b
    await bench.write(a, REG_RETRY_LIMIT, 2)
    pulses = PulseWatch(bench, a, "ll_retrain_req")
    a.sender.set_rate(1.0, limit=4, vcs=[0])
    await bench.wait_until(lambda: a.sender.taken_total >= 4, 100, "burst taken")
    bench.channel_ab.corrupt_rate = 1.0
    await bench.wait_until(lambda: pulses.pulses, 2000, "ll_retrain_req")
    await bench.cycles(600)
    bench.channel_ab.corrupt_rate = 0.0
    await wait_quiet(bench)
    await expect(bench, a, REG_CNT_RETRAIN, len(pulses.pulses), "CNT_RETRAIN")
    if len(pulses.pulses) != 1:
        raise CheckError("%d retraining requests in one episode" % len(pulses.pulses))
    await irq_bit(bench, a, 5, "retry limit")
    await irq_bit(bench, a, 0, "running entered")

    # disable at A: a reported flush at A, and at B once A's INIT arrives
    await bench.disable(a)
    await bench.cycles(4)
    await bench.link.fault_episode(20)
    await bench.enable(a)
    await bench.wait_running(4 * bench.init_bound())
    for port in bench.ports:
        await expect(bench, port, REG_CNT_FLUSH, 1, "CNT_FLUSH")
        await irq_bit(bench, port, 1, "flushed")
    bench.final_checks()


@cocotb.test()
async def register_access(dut):
    """Reset values, masks, unmapped addresses, counters cleared by a write and the IRQ_ENABLE mask."""
    bench = await make_bench(dut, variant=5, up=False)
    a = bench.a
    await expect(bench, a, REG_ID, ID_VALUE, "ID")
    await expect(bench, a, REG_CAP, bench.num_vc | bench.replay_depth << 4 | bench.rx_depth << 16, "CAP")
    for address, (value, mask) in TIMERS.items():
        await expect(bench, a, address, value, "timer 0x%03x at reset" % address)
        await bench.write(a, address, 0xFFFFFFFF)
        await expect(bench, a, address, mask, "timer 0x%03x written with ones" % address)
    for vc in range(4):
        wanted = bench.rx_depth // bench.num_vc if vc < bench.num_vc else 0
        await expect(bench, a, REG_CREDIT0 + 4 * vc, wanted, "CREDIT%d at reset" % vc)
        await bench.write(a, REG_CREDIT0 + 4 * vc, 0xFFFFFFFF)
        await expect(bench, a, REG_CREDIT0 + 4 * vc, 0x1FF if vc < bench.num_vc else 0, "CREDIT%d of ones" % vc)
        await bench.write(a, REG_CREDIT0 + 4 * vc, wanted)
    await bench.write(a, REG_IRQ_ENABLE, 0xFFFFFFFF)
    await expect(bench, a, REG_IRQ_ENABLE, 0xFF, "IRQ_ENABLE")
    await bench.write(a, REG_IRQ_ENABLE, 0)
    for address in UNMAPPED:
        await unmapped_access(bench, a, address, False)
        await unmapped_access(bench, a, address, True)
    for address in COUNTERS:
        await expect(bench, a, address, 0, "%s at reset" % COUNTERS[address])
    await expect(bench, a, REG_IRQ_STATUS, 0, "IRQ_STATUS at reset")
    bench.final_checks()


@cocotb.test()
async def credit_split_error(dut):
    """A credit split above RX_DEPTH: SPLIT_ERROR, IRQ bit 6, and the layer stays DISABLED."""
    bench = await make_bench(dut, variant=6, up=False)
    a, b = bench.a, bench.b
    for port in bench.ports:
        await bench.program(port)
    # The pair bench's model sets bit 6 a cycle after the specification
    # does, so irq is kept off bit 6 until irq_bit checks it.
    await bench.write(a, REG_IRQ_ENABLE, 0x3F)
    await bench.write(a, REG_CREDIT0, bench.rx_depth // bench.num_vc + 1)
    await bench.enable(b)
    await bench.enable(a)
    await bench.idle(300)
    status = await bench.read(a, REG_STATUS)
    if status & 3 != DISABLED or not status >> 5 & 1 or a.tl_up:
        raise CheckError("STATUS 0x%02x at A after ENABLE with a split above RX_DEPTH" % status)
    if any(True for _ in bench.watch["A"].sent):
        raise CheckError("A sent %d flits with a split error" % len(bench.watch["A"].sent))
    if b.state != INIT:
        raise CheckError("B left INIT with A disabled by a split error")
    await irq_bit(bench, a, 6, "credit split too large")
    print("MEASURE credit split error: STATUS 0x%02x, no flit sent in 300 cycles" % status)

    await bench.disable(a)
    await bench.write(a, REG_CREDIT0, bench.rx_depth // bench.num_vc)
    await bench.idle(20)
    if a.tl_up or bench.watch["A"].sent:
        raise CheckError("A left DISABLED before ENABLE was set again")
    await bench.enable(a)
    await bench.wait_running(4 * bench.init_bound())
    status = await bench.read(a, REG_STATUS)
    if status & 3 != RUNNING or status >> 5 & 1:
        raise CheckError("STATUS 0x%02x at A after a good split" % status)
    for port in bench.ports:
        port.sender.set_rate(0.5, limit=40)
        port.receiver.set_all("always")
    await bench.cycles(200)
    await wait_quiet(bench)
    bench.final_checks()


@cocotb.test()
@cocotb.parametrize(name=["A", "B"])
async def reset_alone(dut, name):
    """One end reset in mid-traffic with the link lost, an APB access in the first cycle after reset."""
    bench = await make_bench(dut, variant=7 + (name == "B"))
    port = bench.a if name == "A" else bench.b
    peer = port.peer
    # The reset is synchronous, so the outputs are judged in every cycle
    # after a clock edge that saw rst_n low, which takes in the first cycle
    # after reset ends.
    quiet = {"checked": 0, "before": 1}

    def outputs_low(cycle):
        if not quiet["before"]:
            for signal in QUIET_IN_RESET:
                if int(port.h[signal].value):
                    bench.fail("port %s: %s high %s" % (name, signal, "in reset" if not port.rst_n.value
                                                        else "in the first cycle after reset"))
            quiet["checked"] += 1
        quiet["before"] = int(port.rst_n.value)

    bench.hooks.append(outputs_low)
    for each in bench.ports:
        each.sender.set_rate(0.7)
        each.receiver.randomize()
    await bench.cycles(bench.rng.randint(200, 400))

    while bench.link.busy:
        await bench.cycles(1)
    bench.link.busy = True
    port.rst_n.set(0)
    bench.link.down()
    await bench.cycles(bench.rng.randint(2, 10))
    value = bench.rng.randint(20, 120)
    access = (REG_ID, None) if name == "A" else (REG_INIT_INTERVAL, value)
    seen = await bench.release_with_access(port, *access)
    if seen["pready"] != 1 or seen["pslverr"] != 0 or name == "A" and seen["prdata"] != ID_VALUE:
        raise CheckError("port %s: first access after reset gave %s" % (name, seen))
    if quiet["checked"] < 2:
        raise CheckError("bench: outputs checked in %d cycles of reset" % quiet["checked"])

    # the reset end starts from its reset values
    for address in COUNTERS:
        await expect(bench, port, address, 0, "%s after reset" % COUNTERS[address])
    await expect(bench, port, REG_IRQ_STATUS, 0, "IRQ_STATUS after reset")
    await expect(bench, port, REG_CTRL, 0, "CTRL after reset")
    if name == "B":
        await expect(bench, port, REG_INIT_INTERVAL, value, "INIT_INTERVAL written in the first cycle")
        port.settings.init_interval = value
    await bench.program(port)
    await bench.enable(port)
    await bench.idle(bench.rng.randint(0, 40))
    bench.link.restore()
    bench.link.busy = False

    await bench.wait_running(4 * bench.init_bound() + 200)
    await expect(bench, peer, REG_CNT_FLUSH, 1, "CNT_FLUSH at the peer")
    await expect(bench, port, REG_CNT_FLUSH, 0, "CNT_FLUSH at the reset end")
    await irq_bit(bench, peer, 1, "flushed")
    if peer.flushes != 1 or port.flushes:
        raise CheckError("tl_flushed pulses: %d at the peer, %d at the reset end" % (peer.flushes, port.flushes))
    await bench.cycles(300)
    await bench.drain()
    bench.final_checks()
    lost = sum(each.scoreboard.lost_total for each in bench.ports)
    print("MEASURE reset of %s alone: %d payloads lost to the flush, reported at the peer" % (name, lost))
