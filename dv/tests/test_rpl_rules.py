"""Port rules, register map and timer values of Olivares-RPL on the pair bench."""

import cocotb
from cocotb.triggers import RisingEdge

from rpl_directed import expect, inject, make_bench, wait_quiet
from rpl_flit import SEQ_MOD, T_ACK, T_DATA, T_INIT, build_ack, build_data, seal
from rpl_model import (
    ID_VALUE,
    INIT,
    REG_ACK_DELAY,
    REG_CAP,
    REG_CNT_CRC,
    REG_CNT_DUP,
    REG_CNT_FLUSH,
    REG_CNT_NAK_TIMEOUT,
    REG_CNT_PROTO,
    REG_CNT_REFRESH,
    REG_CNT_REPLAY,
    REG_CNT_REPLAY_TIMER,
    REG_CREDIT0,
    REG_ID,
    REG_INIT_INTERVAL,
    REG_IRQ_ENABLE,
    REG_NAK_TIMEOUT,
    REG_REFRESH_TIMEOUT,
    REG_REPLAY_TIMEOUT,
    REG_RETRY_LIMIT,
    REG_STATUS,
    RUNNING,
)
from rpl_traffic import CheckError

ACK_DELAY = 16
CREDIT_MOD = 512


def settle_time(bench):
    """Cycles for the ACK flits still owed at quiet to go out and arrive: 2 x NUM_VC of them, ACK_DELAY apart."""
    return 2 * bench.num_vc * (ACK_DELAY + 2) + 2 * bench.latency + 20


async def ready_per_vc(bench, port):
    """s_tx_ready with s_tx_valid low and s_tx_vc set to each VC number in turn."""
    readys = []
    for vc in range(4):
        port.tx_vc.set(vc)
        await bench.cycles(2)
        readys.append(int(port.h["s_tx_ready"].value))
    return readys


@cocotb.test()
async def ready_without_valid(dut):
    """s_tx_ready follows s_tx_vc and the VC's credit with s_tx_valid low, and is low for a VC the build lacks."""
    bench = await make_bench(dut, variant=1)
    a, b = bench.a, bench.b
    await wait_quiet(bench)
    await bench.idle(settle_time(bench))
    if a.tx_valid.value:
        raise CheckError("bench: a payload presented at A")
    credit = int(a.h["tx_credit"].value)
    wanted = [credit >> vc & 1 if vc < bench.num_vc else 0 for vc in range(4)]
    readys = await ready_per_vc(bench, a)
    if credit != (1 << bench.num_vc) - 1 or readys != wanted:
        raise CheckError("idle A: tx_credit 0x%x, s_tx_ready per VC %s, expected %s" % (credit, readys, wanted))

    # VC 0's credit used up behind a stalled consumer at B
    b.receiver.set(0, "stalled")
    # a ready already high takes one more payload before the stall
    region = b.model.regions[0] + b.receiver.allowance()[0]
    a.sender.set_rate(1.0, limit=region, vcs=[0])
    await bench.wait_until(lambda: a.sender.taken_total >= region, 4 * region, "VC 0's region taken")
    await bench.idle(4 * bench.latency + 60)
    credit = int(a.h["tx_credit"].value)
    readys = await ready_per_vc(bench, a)
    wanted = [0] + [1 if vc < bench.num_vc else 0 for vc in range(1, 4)]
    if credit & 1 or readys != wanted:
        raise CheckError("A with VC 0's credit used: tx_credit 0x%x, s_tx_ready per VC %s, expected %s"
                         % (credit, readys, wanted))
    b.receiver.set_all("always")
    await wait_quiet(bench)
    bench.final_checks()
    print("MEASURE s_tx_ready without a payload: per VC %s with VC 0's credit used" % readys)


@cocotb.test()
async def init_cadence(dut):
    """INITs exactly INIT_INTERVAL apart, a shorter value taking effect at once, and an INIT with the link down."""
    bench = await make_bench(dut, variant=2, up=False)
    a, b = bench.a, bench.b
    for port in bench.ports:
        await bench.program(port)

    def inits(since):
        return [cycle for cycle, flit in bench.watch["A"].sent if cycle >= since and flit.kind == T_INIT]

    gaps = {}
    for interval in (1, 2, 7, 64, 200):
        await bench.write(a, REG_INIT_INTERVAL, interval)
        since = bench.cycle
        await bench.enable(a)
        await bench.wait_until(lambda: len(inits(since)) >= 6, 7 * interval + 20, "six INITs at %d" % interval)
        sent = inits(since)
        gaps[interval] = sorted({later - earlier for earlier, later in zip(sent, sent[1:])})
        await bench.disable(a)
        await bench.idle(4)
        if gaps[interval] != [interval]:
            raise CheckError("INIT_INTERVAL %d: INITs at %s" % (interval, sent))

    # shortened while counting: the next INIT is due at once
    await bench.write(a, REG_INIT_INTERVAL, 1000)
    since = bench.cycle
    await bench.enable(a)
    await bench.wait_until(lambda: inits(since), 20, "first INIT")
    await bench.idle(100)
    await bench.write(a, REG_INIT_INTERVAL, 20)
    written = bench.cycle
    await bench.wait_until(lambda: len(inits(since)) >= 2, 20, "INIT after the shorter interval was written")
    shortened = inits(since)[1] - written
    await bench.wait_until(lambda: len(inits(since)) >= 4, 80, "INITs at the shorter interval")
    sent = inits(since)
    if sent[2] - sent[1] != 20 or sent[3] - sent[2] != 20:
        raise CheckError("INITs at %s after INIT_INTERVAL went from 1000 to 20" % sent)
    await bench.disable(a)
    await bench.idle(4)

    # the first INIT is presented with the link down, and taken once it is up
    bench.link.busy = True
    bench.link.down()
    await bench.write(a, REG_INIT_INTERVAL, 64)
    await bench.enable(a)
    enabled = bench.cycle
    await bench.wait_until(lambda: int(a.h["m_flit_valid"].value), 6, "INIT on m_flit with ll_link_up low")
    presented = bench.cycle - enabled
    await bench.idle(100)
    bench.link.restore()
    bench.link.busy = False
    await bench.enable(b)
    await bench.wait_running(4 * bench.init_bound())
    await wait_quiet(bench)
    bench.final_checks()
    print("MEASURE INIT cadence: gaps %s; next INIT %d cycles after INIT_INTERVAL was shortened; "
          "INIT on m_flit %d cycles after ENABLE with the link down" % (gaps, shortened, presented))
    if shortened > 4:
        raise CheckError("next INIT %d cycles after INIT_INTERVAL was shortened below the time already counted"
                         % shortened)


@cocotb.test()
async def refresh_answer(dut):
    """A REFRESH at an idle layer, beside a repeated credit return: every VC's count goes out within
    2 x NUM_VC headers, then silence."""
    bench = await make_bench(dut, variant=3)
    a, b = bench.a, bench.b
    for port in bench.ports:
        port.sender.set_rate(0.6, limit=40)
        port.receiver.set_all("always")
    await bench.wait_until(lambda: all(port.sender.taken_total >= 40 for port in bench.ports), 400, "traffic")
    await wait_quiet(bench)
    await bench.idle(settle_time(bench))

    since = bench.cycle
    seq = bench.rules["A"].new_count % SEQ_MOD
    b_next = bench.rules["B"].new_count % SEQ_MOD
    repeated = bench.rules["A"].credit_sent.get(0, 0)
    inject(bench, b, build_ack(seq, b_next, credit=(0, repeated), refresh=1))
    await bench.wait_until(lambda: b.rx_channel.empty(), 50, "REFRESH at B")
    arrived = bench.cycle
    await bench.idle(settle_time(bench) + 300)

    sent = [(cycle, flit) for cycle, flit in bench.watch["B"].sent if cycle >= since]
    if any(flit.kind != T_ACK or flit.refresh or flit.nak is not None for _, flit in sent):
        raise CheckError("B answered the REFRESH with %s" % [str(flit) for _, flit in sent])
    headers = [flit for _, flit in sent]
    returned = {}
    for flit in headers[:2 * bench.num_vc]:
        if flit.credit is not None:
            returned.setdefault(flit.credit[0], flit.credit[1])
    delivered = {vc: b.receiver.delivered_per_vc[vc] % CREDIT_MOD for vc in range(bench.num_vc)}
    if returned != delivered:
        raise CheckError("first %d headers from B after the REFRESH returned %s, delivered %s"
                         % (2 * bench.num_vc, returned, delivered))
    last = sent[-1][0] - arrived if sent else None
    if not sent or len(sent) > 2 * bench.num_vc or last > settle_time(bench):
        raise CheckError("B sent %d ACK flits, the last %s cycles after the REFRESH arrived"
                         % (len(sent), last))
    await expect(bench, b, REG_CNT_PROTO, 0, "CNT_PROTO")
    bench.final_checks()
    print("MEASURE REFRESH at idle B: %d ACK flits, the last %d cycles after it arrived, counts %s"
          % (len(sent), last, returned))


async def access(bench, port, address, value=None, error=False):
    if value is None:
        result = await port.apb.read(address, error_expected=error)
    else:
        result = await port.apb.write(address, value, error_expected=error)
    await RisingEdge(bench.dut.clk)
    bench.progress()
    return result


@cocotb.test()
async def register_map(dut):
    """Every word of the 12-bit space: pslverr exactly off the map, read-only writes and bits 1:0 ignored."""
    bench = await make_bench(dut, variant=4, up=False)
    a = bench.a
    errors = 0
    for address in range(0, 0x1000, 4):
        if a.model.mapped(address):
            continue
        await access(bench, a, address, error=True)
        await access(bench, a, address, 0xFFFFFFFF, error=True)
        errors += 1
    read_only = (REG_ID, REG_CAP, REG_STATUS) + tuple(REG_CREDIT0 + 4 * vc for vc in range(bench.num_vc, 4))
    for address in read_only:
        await access(bench, a, address, 0xFFFFFFFF)
        await bench.read(a, address)
    await expect(bench, a, REG_ID, ID_VALUE, "ID after a write")
    for offset in (1, 2, 3):
        await expect(bench, a, REG_ID + offset, ID_VALUE, "ID at 0x%03x" % offset)
    await bench.write(a, REG_IRQ_ENABLE + 3, 0x5A)
    await expect(bench, a, REG_IRQ_ENABLE, 0x5A, "IRQ_ENABLE written at 0x%03x" % (REG_IRQ_ENABLE + 3))
    await bench.write(a, REG_IRQ_ENABLE, 0)
    await bench.bring_up()
    for port in bench.ports:
        port.sender.set_rate(0.5, limit=30)
        port.receiver.set_all("always")
    await bench.cycles(150)
    await wait_quiet(bench)
    bench.final_checks()
    print("MEASURE register map: %d unmapped words refused on read and write, %d read-only registers kept"
          % (errors, len(read_only)))


@cocotb.test()
@cocotb.parametrize(link=["stays_up", "falls"])
async def kept_cause(dut, link):
    """B's INIT with SEEN reaches A while A's own INIT is held: A goes RUNNING once it goes, unless the link falls."""
    bench = await make_bench(dut, variant=5 + (link == "falls"), up=False)
    a, b = bench.a, bench.b
    a.settings.init_interval = 4
    for port in bench.ports:
        await bench.program(port)
    await bench.enable(b)
    await bench.idle(bench.rng.randint(5, 40))

    # A's first INIT goes through, so B's INITs carry SEEN; the next ones
    # are held at A
    first = {}

    def block_after_first(cycle, flit):
        if flit.kind == T_INIT and not first:
            first["cycle"] = cycle
            bench.channel_ab.blocked = True

    bench.link.busy = True
    bench.watch["A"].sent_hooks.append(block_after_first)
    await bench.enable(a)
    await bench.wait_until(lambda: any(event == "cause kept" for _, event in a.model.log), 400, "a kept cause at A")
    bench.watch["A"].sent_hooks.remove(block_after_first)
    await bench.idle(bench.rng.randint(2, 30))
    if a.tl_up:
        raise CheckError("port A went RUNNING with its INIT still held on m_flit")
    if link == "falls":
        bench.link.down()
        await bench.idle(bench.rng.randint(5, 30))
        if a.model.kept is not None:
            raise CheckError("bench: the model kept the cause across the link's fall")
        bench.link.restore()
    else:
        bench.channel_ab.blocked = False
    bench.link.busy = False
    await bench.wait_running(4 * bench.init_bound())
    events = [event for _, event in a.model.log]
    await wait_quiet(bench)
    for port in bench.ports:
        port.sender.set_rate(0.6, limit=40)
        port.receiver.set_all("always")
    await bench.cycles(200)
    await wait_quiet(bench)
    bench.final_checks()
    for port in bench.ports:
        await expect(bench, port, REG_CNT_FLUSH, 0, "CNT_FLUSH")
    print("MEASURE kept cause, link %s: events at A %s" % (link, events))


@cocotb.test()
async def ack_delay_steps(dut):
    """One DATA flit on an idle link: both ACK flits move by exactly the change of ACK_DELAY."""
    bench = await make_bench(dut, variant=7)
    a, b = bench.a, bench.b
    for port in bench.ports:
        port.receiver.set_all("always")
    offsets = {}
    for delay in (0, 1, 5, 16, 100, 255):
        for port in bench.ports:
            await bench.write(port, REG_ACK_DELAY, delay)
        await wait_quiet(bench)
        await bench.idle(2 * bench.num_vc * (delay + 2) + 2 * bench.latency + 20)
        since = bench.cycle
        a.sender.set_rate(1.0, limit=a.sender.taken_total + 1, vcs=[0])
        await bench.wait_until(lambda: a.sender.taken_total >= a.sender.limit, 20, "payload taken")
        await wait_quiet(bench)
        sent = bench.watch["A"].data_sends(a.sender.last_data)[0]
        arrived = [cycle for cycle, flit, _, _ in bench.watch["B"].taken if cycle >= since and flit.kind == T_DATA][0]
        idle_ack = [cycle for cycle, flit in bench.watch["A"].sent if cycle > sent and flit.kind == T_ACK]
        answer = [cycle for cycle, flit in bench.watch["B"].sent if cycle >= arrived and flit.kind == T_ACK]
        if not idle_ack or not answer:
            raise CheckError("ACK_DELAY %d: ACK flits from A at %s and from B at %s" % (delay, idle_ack, answer))
        offsets[delay] = (idle_ack[0] - sent - delay, answer[0] - arrived - delay)
    print("MEASURE ACK flit after the DATA flit, less ACK_DELAY (idle sender at A, answer at B): %s" % offsets)
    if len({offsets[delay] for delay in offsets if delay}) != 1:
        raise CheckError("ACK flits do not move with ACK_DELAY: %s" % offsets)

    # 0 sends in the first owed cycle, which 1 may also do
    if any(not one <= zero <= one + 1 for zero, one in zip(offsets[0], offsets[1])):
        raise CheckError("ACK flits at ACK_DELAY 0 against 1: %s" % offsets)
    bench.final_checks()


async def replay_timer_trial(bench, timeout):
    """A payload whose acknowledgements are all lost for 200 cycles; A's DATA sends as offsets from the first."""
    a = bench.a
    await bench.write(a, REG_REPLAY_TIMEOUT, timeout)
    await wait_quiet(bench)
    await bench.idle(settle_time(bench))
    bench.channel_ba.lose_filter = lambda flit: True
    a.sender.set_rate(1.0, limit=a.sender.taken_total + 1, vcs=[0])
    await bench.wait_until(lambda: a.sender.taken_total >= a.sender.limit, 20, "payload taken")
    await bench.cycles(200)
    sends = bench.watch["A"].data_sends(a.sender.last_data)
    bench.channel_ba.lose_filter = None
    await bench.write(a, REG_REPLAY_TIMEOUT, 1024)
    await wait_quiet(bench)
    return [cycle - sends[0] for cycle in sends if cycle - sends[0] < 150]


@cocotb.test()
async def replay_timeout_zero(dut):
    """REPLAY_TIMEOUT of 0 replays exactly as a value of 1 does, and 2 differently."""
    bench = await make_bench(dut, variant=8)
    bench.link.retrain_response = False
    for port in bench.ports:
        port.receiver.set_all("always")
    await bench.write(bench.a, REG_RETRY_LIMIT, 15)
    sends = {}
    for timeout in (0, 1, 2):
        sends[timeout] = await replay_timer_trial(bench, timeout)
    bench.final_checks()
    print("MEASURE DATA sends in the first 150 cycles at REPLAY_TIMEOUT 0, 1, 2: %d, %d, %d; first offsets %s, %s, %s"
          % tuple([len(sends[value]) for value in (0, 1, 2)] + [sends[value][:6] for value in (0, 1, 2)]))
    if sends[0] != sends[1]:
        raise CheckError("REPLAY_TIMEOUT 0 sends at %s, 1 at %s" % (sends[0][:12], sends[1][:12]))
    if sends[2] == sends[1] or len(sends[1]) < 10:
        raise CheckError("bench: REPLAY_TIMEOUT 1 and 2 gave sends at %s and %s" % (sends[1][:12], sends[2][:12]))


@cocotb.test()
async def protocol_error_fields(dut):
    """A REFRESH on a DATA flit outside the window or on type 0 is dropped with the flit, and answered on an
    ACK flit with a bad ACK value or on a duplicate."""
    bench = await make_bench(dut, variant=9)
    a, b = bench.a, bench.b
    for port in bench.ports:
        port.sender.set_rate(0.6, limit=20)
        port.receiver.set_all("always")
    await bench.wait_until(lambda: all(port.sender.taken_total >= 20 for port in bench.ports), 200, "traffic")
    await wait_quiet(bench)
    await bench.idle(settle_time(bench))
    acked = bench.rules["A"].new_count % SEQ_MOD
    b_next = bench.rules["B"].new_count % SEQ_MOD
    repeated = bench.rules["A"].credit_sent.get(0, 0)
    await bench.write(b, REG_CNT_PROTO, 0)

    # A protocol error in a DATA flit discards it whole; the common fields
    # of an ACK flit are always taken, and only its bad ACK value ignored
    cases = (
        ("DATA outside the window", build_data(acked + 300, b_next, 0, 0, 5, credit=(0, repeated), refresh=1), True,
         False),
        ("type 0", seal(1 << 53), True, False),
        ("ACK flit with an ACK beyond the next number", build_ack(acked, b_next + 5, credit=(0, repeated), refresh=1),
         True, True),
        ("duplicate DATA", build_data(acked - 1, b_next, 0, 0, 5, credit=(0, repeated), refresh=1), False, True),
    )
    protocol_errors = 0
    outcomes = []
    for name, raw, error, answered in cases:
        since = bench.cycle
        inject(bench, b, raw, protocol_error=error)
        protocol_errors += error
        await bench.wait_until(lambda: b.rx_channel.empty(), 50, "%s at B" % name)
        await bench.idle(settle_time(bench))
        returned = {flit.credit[0] for cycle, flit in bench.watch["B"].sent if cycle >= since and flit.credit}
        wanted = set(range(bench.num_vc)) if answered else set()
        if returned != wanted:
            raise CheckError("B returned VCs %s after a REFRESH on a %s, expected %s"
                             % (sorted(returned), name, sorted(wanted)))
        await expect(bench, b, REG_CNT_PROTO, protocol_errors, "CNT_PROTO after the %s" % name)
        outcomes.append("%s %s" % (name, "answered" if answered else "dropped"))
    bench.final_checks()
    print("MEASURE REFRESH carried by flits with protocol errors: %s" % ", ".join(outcomes))


@cocotb.test()
async def status_bits(dut):
    """STATUS bit 2 (peer INIT seen) in INIT, and bit 4 (replay run under way) while a run waits for the LPM."""
    bench = await make_bench(dut, variant=10, up=False)
    a, b = bench.a, bench.b
    for port in bench.ports:
        await bench.program(port)
    await expect(bench, a, REG_STATUS, 0, "STATUS in DISABLED")
    bench.link.busy = True
    bench.channel_ab.blocked = True
    await bench.enable(a)
    await bench.idle(100)
    await expect(bench, a, REG_STATUS, lambda value: value & 0x1F == 1, "STATUS in INIT with the peer disabled")
    await bench.enable(b)
    await bench.wait_until(lambda: a.model.seen, 300, "B's INIT at A")
    await bench.idle(4)
    await expect(bench, a, REG_STATUS, lambda value: value & 0x1F == 0x5, "STATUS in INIT with B's INIT seen")
    bench.channel_ab.blocked = False
    bench.link.busy = False
    await bench.wait_running(4 * bench.init_bound())
    await wait_quiet(bench)
    await expect(bench, a, REG_STATUS, lambda value: not value >> 4 & 1, "STATUS bit 4 with no run")

    # B's acknowledgements lost, so the replay timer starts a run, whose
    # second flit the LPM then holds off
    await bench.write(a, REG_REPLAY_TIMEOUT, 100)
    bench.channel_ba.lose_filter = lambda flit: True
    a.sender.set_rate(1.0, limit=3, vcs=[0])
    held = {}

    def hold_second(cycle, flit):
        if flit.kind == T_DATA and flit.seq == bench.rules["A"].acked and bench.rules["A"].replays and not held:
            held["cycle"] = cycle
            bench.channel_ab.blocked = True

    bench.watch["A"].sent_hooks.append(hold_second)
    await bench.wait_until(lambda: held, 400, "a replay run at A")
    bench.link.busy = True
    await bench.idle(4)
    await expect(bench, a, REG_STATUS, lambda value: value >> 4 & 1, "STATUS bit 4 in a held run")
    bench.watch["A"].sent_hooks.remove(hold_second)
    bench.channel_ba.lose_filter = None
    bench.channel_ab.blocked = False
    bench.link.busy = False
    await bench.write(a, REG_REPLAY_TIMEOUT, 1024)
    await wait_quiet(bench)
    await expect(bench, a, REG_STATUS, lambda value: value & 0x1B == 2, "STATUS when quiet")
    bench.final_checks()


@cocotb.test()
async def init_discards(dut):
    """Flits at a DISABLED layer, and ACK and DATA flits in INIT before any peer INIT, dropped without a count."""
    bench = await make_bench(dut, variant=11, up=False)
    a, b = bench.a, bench.b
    for port in bench.ports:
        await bench.program(port)
    bad = build_data(0, 0, 0, 0, 7)
    flits = (("corrupt", bad ^ 1 << 100), ("DATA", bad), ("ACK", build_ack(3, 0, credit=(0, 1), refresh=1)),
             ("type 0", seal(0)))
    for name, raw in flits:
        inject(bench, a, raw)
        await bench.wait_until(lambda: a.rx_channel.empty(), 50, "%s at DISABLED A" % name)
    await bench.idle(4)
    await bench.enable(a)
    await bench.idle(8)
    for name, raw in flits[1:3]:
        inject(bench, a, raw)
        await bench.wait_until(lambda: a.rx_channel.empty(), 50, "%s at A in INIT" % name)
    await bench.idle(100)
    if a.state != INIT or a.tl_up:
        raise CheckError("port A left INIT on flits before any peer INIT")
    kinds = {flit.kind for _, flit in bench.watch["A"].sent}
    if kinds - {T_INIT}:
        raise CheckError("port A sent flits of type %s before any peer INIT" % sorted(kinds))
    for address, name in ((REG_CNT_CRC, "CNT_CRC"), (REG_CNT_PROTO, "CNT_PROTO"), (REG_CNT_DUP, "CNT_DUP")):
        await expect(bench, a, address, 0, name)

    # the DATA flit wrote nothing, so B's first payload on VC 0 takes the
    # same slot without a protocol error
    await bench.enable(b)
    await bench.wait_running(4 * bench.init_bound())
    for port in bench.ports:
        port.sender.set_rate(0.6, limit=30)
        port.receiver.set_all("always")
    await bench.cycles(150)
    await wait_quiet(bench)
    bench.final_checks()
    await expect(bench, a, REG_CNT_PROTO, 0, "CNT_PROTO after traffic")
    await expect(bench, a, REG_CNT_DUP, 0, "CNT_DUP after traffic")


@cocotb.test()
async def timers_with_link_down(dut):
    """With ll_link_up low the replay, NAK and refresh timers stop, while an owed ACK still goes out on time."""
    bench = await make_bench(dut, variant=12)
    a, b = bench.a, bench.b
    for port in bench.ports:
        port.receiver.set_all("always")
    await bench.write(a, REG_REPLAY_TIMEOUT, 100)
    await bench.write(a, REG_REFRESH_TIMEOUT, 150)
    await bench.write(b, REG_NAK_TIMEOUT, 80)
    for port in bench.ports:
        for address in (REG_CNT_REPLAY, REG_CNT_REPLAY_TIMER, REG_CNT_NAK_TIMEOUT, REG_CNT_REFRESH):
            await bench.write(port, address, 0)

    # a gap at B, whose NAK, acknowledgements and credit returns are lost
    target = (bench.rules["A"].new_count + 3) % SEQ_MOD
    bench.channel_ab.lose_filter = lambda flit: flit.kind == T_DATA and flit.seq == target
    bench.channel_ba.lose_filter = lambda flit: True
    since = bench.cycle
    a.sender.set_rate(1.0, limit=a.sender.taken_total + 8, vcs=[0])
    await bench.wait_until(lambda: bench.watch["B"].naks_sent(since), 100, "NAK from B")
    bench.link.busy = True
    bench.link.down()
    down_at = bench.cycle
    await bench.idle(1000)
    for port, address, name in ((a, REG_CNT_REPLAY_TIMER, "CNT_REPLAY_TIMER"), (a, REG_CNT_REFRESH, "CNT_REFRESH"),
                                (b, REG_CNT_NAK_TIMEOUT, "CNT_NAK_TIMEOUT"), (a, REG_CNT_REPLAY, "CNT_REPLAY")):
        await expect(bench, port, address, 0, "%s after 1,000 cycles with the link down" % name)
    bench.channel_ab.lose_filter = bench.channel_ba.lose_filter = None
    bench.link.restore()
    bench.link.busy = False
    await wait_quiet(bench)
    await expect(bench, a, REG_CNT_REPLAY, lambda value: value >= 1, "CNT_REPLAY after the link's return")

    # B owes an ACK for a DATA flit and the link falls before it is due
    for port in bench.ports:
        await bench.write(port, REG_ACK_DELAY, 30)
    await wait_quiet(bench)
    await bench.idle(settle_time(bench) + 60)
    arrivals = []
    bench.watch["B"].taken_hooks.append(lambda cycle, flit: arrivals.append(cycle) if flit.kind == T_DATA else None)
    a.sender.set_rate(1.0, limit=a.sender.taken_total + 1, vcs=[0])
    await bench.wait_until(lambda: arrivals, 60, "DATA flit at B")
    bench.link.busy = True
    bench.link.down()
    await bench.wait_until(lambda: int(b.h["m_flit_valid"].value), 60, "ACK flit on m_flit at B with the link down")
    presented = bench.cycle - arrivals[0]
    await bench.idle(20)
    bench.link.restore()
    bench.link.busy = False
    await wait_quiet(bench)
    bench.final_checks()
    print("MEASURE link down: no timer expiry in 1,000 cycles; owed ACK flit presented %d cycles after its DATA "
          "at ACK_DELAY 30" % presented)
    # the answer comes ACK_DELAY + 3 cycles after the DATA with the link up
    if not 30 <= presented <= 30 + 4:
        raise CheckError("owed ACK flit presented %d cycles after its DATA with the link down, ACK_DELAY 30"
                         % presented)


class CreditReturnWatch:
    """Every DATA and ACK header of one port carries a credit return for a real VC, whose count is that VC's
    delivered count when the header was loaded, and every VC goes out in every 2 x NUM_VC headers."""

    def __init__(self, bench, port):
        self.bench = bench
        self.port = port
        self.running = False
        self.headers = 0
        port.listeners.append(self.on_presented)
        bench.watch[port.name].sent_hooks.append(self.on_sent)
        bench.hooks.append(self.on_cycle)
        self.restart()

    def restart(self):
        self.delivered = [0] * 4
        self.history = [[(0, 0)] for _ in range(4)]
        self.turns = []

    def on_cycle(self, cycle):
        running = self.port.model.state == RUNNING
        if running and not self.running:
            self.restart()
        self.running = running

    def on_presented(self, cycle, vc, data, transfer):
        if transfer and self.running:
            self.delivered[vc] += 1
            self.history[vc].append((cycle, self.delivered[vc]))

    def count_at(self, vc, cycle):
        value = 0
        for when, count in self.history[vc]:
            if when > cycle:
                break
            value = count
        return value

    def on_sent(self, cycle, flit):
        if not self.running or flit.kind not in (T_DATA, T_ACK):
            return
        name = self.port.name
        if flit.credit is None:
            self.bench.fail("port %s: %s without a credit return" % (name, flit))
            return
        vc, count = flit.credit
        if vc >= self.bench.num_vc:
            self.bench.fail("port %s: credit return for VC %d" % (name, vc))
            return
        # loaded the cycle before the LPM took it, with the deliveries up to
        # the cycle before that
        low = self.count_at(vc, cycle - 2) % CREDIT_MOD
        high = self.delivered[vc] % CREDIT_MOD
        if (count - low) % CREDIT_MOD > (high - low) % CREDIT_MOD:
            self.bench.fail("port %s: credit return VC %d count %d, delivered %d two cycles before and %d now"
                            % (name, vc, count, low, high))
        self.headers += 1
        self.turns.append(vc)
        window = self.turns[-2 * self.bench.num_vc:]
        if len(self.turns) >= 2 * self.bench.num_vc and set(window) != set(range(self.bench.num_vc)):
            self.bench.fail("port %s: credit returns for VCs %s in %d headers" % (name, window, len(window)))


@cocotb.test()
async def credit_returns(dut):
    """Random two-way traffic with random readys: every header's credit return is current and takes its turn."""
    bench = await make_bench(dut, variant=13)
    watches = [CreditReturnWatch(bench, port) for port in bench.ports]
    for phase in range(4):
        for port in bench.ports:
            port.sender.set_rate(bench.rng.choice((0.2, 0.6, 1.0)))
            port.receiver.randomize()
        await bench.cycles(600)
    await wait_quiet(bench)
    bench.final_checks()
    print("MEASURE credit returns: %s headers checked" % [watch.headers for watch in watches])
    if min(watch.headers for watch in watches) < 300:
        raise CheckError("bench: only %s headers sent" % [watch.headers for watch in watches])


@cocotb.test()
async def idle_sender_ack(dut):
    """With every flit from B lost, A sends one ACK flit after a burst, and the next only after another DATA flit."""
    bench = await make_bench(dut, variant=14)
    a = bench.a
    for port in bench.ports:
        port.receiver.set_all("always")
    await bench.write(a, REG_REPLAY_TIMEOUT, 600)
    since = bench.cycle
    bench.channel_ba.lose_filter = lambda flit: True
    a.sender.set_rate(1.0, limit=a.sender.taken_total + 3, vcs=[0])
    await bench.wait_until(lambda: bench.rules["A"].replays, 900, "the replay timer's run")
    await bench.idle(100)
    bench.channel_ba.lose_filter = None
    await bench.write(a, REG_REPLAY_TIMEOUT, 1024)
    await wait_quiet(bench)
    bench.final_checks()
    sent = [(cycle, flit.kind) for cycle, flit in bench.watch["A"].sent if cycle >= since]
    data = [cycle for cycle, kind in sent if kind == T_DATA]
    gaps = []
    for first, second in zip(data, data[1:] + [bench.cycle]):
        gaps.append(sum(1 for cycle, kind in sent if kind == T_ACK and first < cycle < second))
    print("MEASURE idle-sender ACK flits between A's DATA flits: %s" % gaps)
    if any(gap > 1 for gap in gaps) or gaps[:3] != [0, 0, 1] or gaps[-1] != 1:
        raise CheckError("ACK flits from A between its DATA flits %s (DATA at %s)" % (gaps, data))
