"""Register limits and the receive window's edges of Olivares-RPL on the pair bench."""

import cocotb

from rpl_directed import PulseWatch, expect, inject, make_bench, wait_quiet
from rpl_flit import SEQ_MOD, T_ACK, T_DATA, T_INIT, Flit, build_ack, build_data, corrupt, seal
from rpl_model import (
    DISABLED,
    INIT,
    REG_CNT_CRC,
    REG_CNT_DROP,
    REG_CNT_DUP,
    REG_CNT_NAK_RX,
    REG_CNT_NAK_TX,
    REG_CNT_PROTO,
    REG_CNT_RETRAIN,
    REG_CREDIT0,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_RETRY_LIMIT,
    REG_STATUS,
    RUNNING,
)
from rpl_traffic import CheckError

COUNTER_MAX = 0xFFFF
# a few events past the top, so a wrap to zero would show
FLOOD = COUNTER_MAX + 5


def flood(bench, port, flit, count, drops=False):
    """Presents flit at port's s_flit in each of the next count cycles, with an ll_rx_drop pulse beside it if drops.

    The channel model presents only what it carries, so its present is
    wrapped on the instance. Nothing may arrive from the peer meanwhile.
    """
    channel = port.rx_channel
    original = channel.present
    left = {"flits": count}
    bench.injected[id(flit)] = flit

    def present(cycle):
        presented, drop = original(cycle)
        if left["flits"] and channel.held is None and presented is None:
            channel.held = flit
            channel.presented = flit
            presented = flit
            left["flits"] -= 1
            if drops:
                channel.drop_now = drop = 1
        if not left["flits"]:
            channel.present = original
        return presented, drop

    channel.present = present
    return left


def settle_time(bench):
    """Cycles for the ACK flits still owed at quiet to go out and arrive: 2 x NUM_VC of them, ACK_DELAY apart."""
    return 2 * bench.num_vc * (16 + 2) + 2 * bench.latency + 20


async def wait_flood(bench, left, count):
    await bench.wait_until(lambda: not left["flits"], count + 100, "%d flits presented" % count)
    await bench.idle(4)


@cocotb.test()
async def counter_saturation(dut):
    """CNT_CRC, CNT_DROP and CNT_PROTO stop at 0xFFFF, a write clears one, and the next event counts from zero."""
    bench = await make_bench(dut, variant=1, up=False)
    a, b = bench.a, bench.b
    for port in bench.ports:
        await bench.program(port)

    # A in INIT with B disabled: it has seen no peer INIT, so corrupt flits
    # and drop reports are counted and nothing else happens
    await bench.enable(a)
    await bench.idle(8)
    bad = Flit(corrupt(seal(0), bench.rng, bits=1))
    left = flood(bench, a, bad, FLOOD, drops=True)
    await wait_flood(bench, left, FLOOD)
    if a.state != INIT:
        raise CheckError("A left INIT during the flood")
    kinds = {flit.kind for _, flit in bench.watch["A"].sent}
    if kinds - {T_INIT}:
        raise CheckError("A sent flits of type %s in INIT" % sorted(kinds))
    await expect(bench, a, REG_CNT_CRC, COUNTER_MAX, "CNT_CRC after %d corrupt flits" % FLOOD)
    await expect(bench, a, REG_CNT_DROP, COUNTER_MAX, "CNT_DROP after %d drop reports" % FLOOD)
    await expect(bench, a, REG_IRQ_STATUS, lambda value: value & 0x0C == 0x0C, "IRQ_STATUS bits 2 and 3")
    await bench.write(a, REG_CNT_CRC, 0)
    await expect(bench, a, REG_CNT_CRC, 0, "CNT_CRC after a write")
    left = flood(bench, a, bad, 1, drops=True)
    await wait_flood(bench, left, 1)
    await expect(bench, a, REG_CNT_CRC, 1, "CNT_CRC one flit after the clear")
    await expect(bench, a, REG_CNT_DROP, COUNTER_MAX, "CNT_DROP one report past saturation")

    # Type 0 with a good CRC at a running layer is a protocol error that
    # discards the whole flit, so it owes no ACK and starts no NAK
    await bench.enable(b)
    await bench.wait_running(4 * bench.init_bound())
    await wait_quiet(bench)
    await bench.idle(settle_time(bench))
    since = bench.cycle
    left = flood(bench, b, Flit(seal(0)), FLOOD)
    await wait_flood(bench, left, FLOOD)
    await expect(bench, b, REG_CNT_PROTO, COUNTER_MAX, "CNT_PROTO after %d type-0 flits" % FLOOD)
    for address, name in ((REG_CNT_CRC, "CNT_CRC"), (REG_CNT_NAK_TX, "CNT_NAK_TX"), (REG_CNT_DUP, "CNT_DUP")):
        await expect(bench, b, address, 0, name)
    sent = [(cycle, str(flit)) for port in bench.ports for cycle, flit in bench.watch[port.name].sent
            if cycle >= since]
    if sent:
        raise CheckError("flits sent during the protocol-error flood: %s" % sent[:4])
    await bench.write(b, REG_CNT_PROTO, 1)
    await expect(bench, b, REG_CNT_PROTO, 0, "CNT_PROTO after a write of 1")

    for port in bench.ports:
        port.sender.set_rate(0.5, limit=40)
        port.receiver.set_all("always")
    await bench.cycles(200)
    await wait_quiet(bench)
    bench.final_checks()
    print("MEASURE counter saturation: CNT_CRC, CNT_DROP and CNT_PROTO at 0x%04x after %d events each"
          % (COUNTER_MAX, FLOOD))


def region_sets(num_vc, rx_depth):
    """Two splits within RX_DEPTH, each with a VC of size 0 where there are two or more VCs."""
    if num_vc == 1:
        return [rx_depth - 1], [4]
    if num_vc == 2:
        return [5, 0], [0, 9]
    return [5, 0, 1, rx_depth - 6], [rx_depth - 9, 2, 0, 7]


@cocotb.test()
async def credit_split_errors(dut):
    """Every VC's CREDIT pushing the sum one past RX_DEPTH, a CREDIT of 511, each ENABLE write setting bit 6 again."""
    bench = await make_bench(dut, variant=2, up=False)
    a, b = bench.a, bench.b
    for port in bench.ports:
        await bench.program(port)
    # The pair bench's model sets bit 6 a cycle after the specification
    # does, so irq is kept off bit 6.
    await bench.write(a, REG_IRQ_ENABLE, 0x3F)
    even = [bench.rx_depth // bench.num_vc] * bench.num_vc
    spare = bench.rx_depth - sum(even)
    cases = [(vc, even[vc] + spare + 1) for vc in range(bench.num_vc)] + [(bench.num_vc - 1, 0x1FF)]
    for vc, value in cases:
        await bench.write(a, REG_CREDIT0 + 4 * vc, value)
        for attempt in range(2):
            await bench.write(a, REG_IRQ_STATUS, 0xFF)
            await bench.enable(a)
            await bench.idle(20)
            await expect(bench, a, REG_STATUS, lambda status: status & 3 == DISABLED and status >> 5 & 1,
                         "STATUS with CREDIT%d at %d" % (vc, value))
            await expect(bench, a, REG_IRQ_STATUS, lambda status: status >> 6 & 1,
                         "IRQ_STATUS bit 6, ENABLE write %d" % (attempt + 1))
        await bench.disable(a)
        await bench.idle(2)
        await expect(bench, a, REG_STATUS, lambda status: not status >> 5 & 1, "STATUS with ENABLE clear")
        await bench.write(a, REG_CREDIT0 + 4 * vc, even[vc])
    if bench.watch["A"].sent or a.tl_up:
        raise CheckError("A sent a flit or came up while its split was too large")

    # Registers of VCs without a region ignore writes and count for nothing,
    # and a sum of exactly RX_DEPTH is good
    for vc in range(bench.num_vc, 4):
        await bench.write(a, REG_CREDIT0 + 4 * vc, 0x1FF)
        await expect(bench, a, REG_CREDIT0 + 4 * vc, 0, "CREDIT%d of a VC the build lacks" % vc)
    await bench.write(a, REG_CREDIT0, even[0] + spare)
    await bench.write(a, REG_IRQ_STATUS, 0xFF)
    await bench.enable(b)
    await bench.enable(a)
    await bench.wait_running(4 * bench.init_bound())
    await expect(bench, a, REG_STATUS, lambda status: status & 3 == RUNNING and not status >> 5 & 1, "STATUS")
    await expect(bench, a, REG_IRQ_STATUS, lambda status: not status >> 6 & 1, "IRQ_STATUS bit 6 with a good split")
    for port in bench.ports:
        port.sender.set_rate(0.6, limit=60)
        port.receiver.set_all("always")
    await bench.cycles(200)
    await wait_quiet(bench)
    bench.final_checks()
    print("MEASURE credit split errors at A: %d splits refused, each ENABLE write set IRQ_STATUS bit 6"
          % len(cases))


class CreditWatch:
    """The highest tx_credit seen at one port, per VC, since the last clear."""

    def __init__(self, bench, port):
        self.port = port
        self.seen = 0
        bench.hooks.append(self.on_cycle)

    def on_cycle(self, cycle):
        if not self.port.in_reset:
            self.seen |= int(self.port.h["tx_credit"].value)


async def fill_regions(bench, regions):
    """B's consumers stalled until A has used every credit; A's takes per VC must match B's regions."""
    a, b = bench.a, bench.b
    b.receiver.set_all("stalled")
    # a ready already high takes one more payload of its VC before the stall
    expected = [regions[vc] + held if regions[vc] else 0 for vc, held in enumerate(b.receiver.allowance())]
    before = list(a.sender.taken_per_vc)
    live = [vc for vc in range(bench.num_vc) if regions[vc]]
    a.sender.set_rate(1.0, vcs=live)
    await bench.idle(2 * sum(regions) + 4 * bench.latency + 100)
    a.sender.set_rate(0.0)
    taken = [now - then for now, then in zip(a.sender.taken_per_vc, before)][:bench.num_vc]
    credit = int(a.h["tx_credit"].value)
    if taken != expected or credit:
        raise CheckError("A took %s per VC for B's regions %s, %s with the held readys, tx_credit 0x%x"
                         % (taken, regions, expected, credit))
    b.receiver.set_all("always")
    await wait_quiet(bench)
    return taken


@cocotb.test()
async def regions_and_credit_writes(dut):
    """Uneven regions with a VC of size 0, CREDIT written while running only counting from the next enable."""
    bench = await make_bench(dut, variant=3, up=False)
    a, b = bench.a, bench.b
    first, second = region_sets(bench.num_vc, bench.rx_depth)
    b.settings.credits = first + [0] * (4 - bench.num_vc)
    credits = CreditWatch(bench, a)
    for port in bench.ports:
        await bench.program(port)
    await bench.enable(b)
    await bench.enable(a)
    await bench.wait_running(4 * bench.init_bound())
    await fill_regions(bench, first)

    for vc in range(bench.num_vc):
        await bench.write(b, REG_CREDIT0 + 4 * vc, second[vc])
    await bench.idle(50)
    await fill_regions(bench, first)
    zero = [vc for vc in range(bench.num_vc) if not first[vc]]
    if any(credits.seen >> vc & 1 for vc in zero):
        raise CheckError("tx_credit 0x%x seen at A for B's VCs of size 0 %s" % (credits.seen, zero))

    # Both ends disabled, the link retrained, and both enabled again, as
    # the specification asks for a change of the split
    await bench.disable(a)
    await bench.disable(b)
    await bench.link.fault_episode(30)
    credits.seen = 0
    await bench.enable(b)
    await bench.enable(a)
    await bench.wait_running(4 * bench.init_bound())
    await fill_regions(bench, second)
    zero = [vc for vc in range(bench.num_vc) if not second[vc]]
    if any(credits.seen >> vc & 1 for vc in zero):
        raise CheckError("tx_credit 0x%x seen at A for B's VCs of size 0 %s" % (credits.seen, zero))

    # A payload for a VC of size 0, or for a VC number the build lacks,
    # waits; it stays presented to the end, as the handshake requires
    waiting_vc = bench.num_vc if bench.num_vc < 4 else zero[0]
    since = bench.cycle
    a.sender.set_rate(1.0, limit=a.sender.taken_total + 1, vcs=[waiting_vc], credit_aware=False)
    taken_before = a.sender.taken_total
    await bench.idle(300)
    if not a.sender.valid or a.sender.taken_total != taken_before:
        raise CheckError("the payload for VC %d was not presented or was taken" % waiting_vc)
    data = [cycle for cycle, flit in bench.watch["A"].sent if cycle >= since and flit.kind == T_DATA]
    if data:
        raise CheckError("A sent DATA flits at %s with only a payload for VC %d presented" % (data, waiting_vc))
    bench.final_checks()
    print("MEASURE regions at B %s, then %s: A took exactly each region; VC %d payload waited 300 cycles"
          % (first, second, waiting_vc))


@cocotb.test()
@cocotb.parametrize(limit=[0, 15])
async def retry_limit_edges(dut, limit):
    """RETRY_LIMIT at 0 and 15: the request comes with the run after exactly that many runs from the oldest flit."""
    bench = await make_bench(dut, variant=4 + limit)
    a, b = bench.a, bench.b
    await bench.write(a, REG_RETRY_LIMIT, limit)
    await expect(bench, a, REG_RETRY_LIMIT, limit, "RETRY_LIMIT")
    for port in bench.ports:
        port.receiver.set_all("always")
    pulses = PulseWatch(bench, a, "ll_retrain_req")
    since = bench.cycle

    # One payload, then every flit into B corrupted. Each NAK from B names
    # the one unacknowledged flit, so each starts a run from the oldest.
    a.sender.set_rate(1.0, limit=a.sender.taken_total + 1, vcs=[0])
    await bench.wait_until(lambda: a.sender.taken_total >= a.sender.limit, 50, "payload taken")
    bench.channel_ab.corrupt_rate = 1.0
    await bench.wait_until(lambda: pulses.pulses, 200 * (limit + 2), "ll_retrain_req")
    pulse = pulses.pulses[0]
    naks = [cycle for cycle, flit, live, _ in bench.watch["A"].taken if cycle >= since and live and flit.good
            and flit.kind in (T_DATA, T_ACK) and flit.nak is not None]
    before = [cycle for cycle in naks if cycle < pulse]
    await bench.cycles(600)
    bench.channel_ab.corrupt_rate = 0.0
    await wait_quiet(bench)
    bench.final_checks()
    if len(before) != limit + 1:
        raise CheckError("ll_retrain_req at cycle %d after %d NAKs of the oldest flit (at %s), RETRY_LIMIT %d"
                         % (pulse, len(before), before, limit))
    if len(pulses.pulses) != 1 or b.retrain_requests:
        raise CheckError("retraining requests at A %s and %d at B, expected one at A"
                         % (pulses.pulses, b.retrain_requests))
    await expect(bench, a, REG_CNT_RETRAIN, 1, "CNT_RETRAIN")
    await expect(bench, a, REG_CNT_NAK_RX, bench.watch["A"].naks_taken(), "CNT_NAK_RX")
    await expect(bench, a, REG_STATUS, lambda status: not status >> 3 & 1, "STATUS bit 3 after the acknowledgement")
    print("MEASURE RETRY_LIMIT %d: ll_retrain_req %d cycles after NAK %d of the oldest flit"
          % (limit, pulse - before[-1], len(before)))


@cocotb.test()
async def window_edges(dut):
    """DATA 1,023 and 512 after the acknowledgement are duplicates, 511 and 256 after are protocol errors,
    and an ACK flit whose SEQ is 300 ahead opens no gap."""
    bench = await make_bench(dut, variant=6)
    a, b = bench.a, bench.b
    for port in bench.ports:
        port.receiver.set_all("always")
    a.sender.set_rate(1.0, limit=5, vcs=[0])
    await bench.wait_until(lambda: a.sender.taken_total >= 5, 100, "payloads taken")
    await wait_quiet(bench)
    await bench.idle(settle_time(bench))
    for address in (REG_CNT_DUP, REG_CNT_PROTO, REG_CNT_NAK_TX, REG_CNT_CRC):
        await bench.write(b, address, 0)
    acked = bench.rules["A"].new_count % SEQ_MOD
    b_next = bench.rules["B"].new_count % SEQ_MOD
    cases = (("duplicate", 1023), ("duplicate", 512), ("protocol error", 511), ("protocol error", 256))
    since = bench.cycle
    for kind, distance in cases:
        raw = build_data(acked + distance, b_next, 0, 0, bench.rng.getrandbits(64))
        flit = inject(bench, b, raw, protocol_error=kind == "protocol error")
        await bench.wait_until(lambda: b.rx_channel.empty(), 50, "injected flit at B")
        # a duplicate owes one ACK flit, due ACK_DELAY cycles later
        await bench.idle(2 * 16 + 8)
        bench.log.info("%s %d after the acknowledgement: %s", kind, distance, flit)
    await expect(bench, b, REG_CNT_DUP, 2, "CNT_DUP")
    await expect(bench, b, REG_CNT_PROTO, 2, "CNT_PROTO")
    acks = [cycle for cycle, flit in bench.watch["B"].sent if cycle >= since and flit.kind == T_ACK]
    if len(acks) != 2:
        raise CheckError("B sent ACK flits at %s for two duplicates and two protocol errors" % acks)

    since = bench.cycle
    inject(bench, b, build_ack(acked + 300, b_next))
    await bench.wait_until(lambda: b.rx_channel.empty(), 50, "injected ACK flit at B")
    await bench.idle(300)
    sent = [(cycle, str(flit)) for cycle, flit in bench.watch["B"].sent if cycle >= since]
    if sent:
        raise CheckError("B sent %s after an ACK flit whose SEQ is 300 ahead" % sent)
    for address, name in ((REG_CNT_NAK_TX, "CNT_NAK_TX"), (REG_CNT_CRC, "CNT_CRC")):
        await expect(bench, b, address, 0, name)
    await expect(bench, b, REG_CNT_PROTO, 2, "CNT_PROTO after the ACK flit")

    for port in bench.ports:
        port.sender.set_rate(0.6, limit=port.sender.taken_total + 50)
    await bench.cycles(200)
    await wait_quiet(bench)
    bench.final_checks()
    await expect(bench, b, REG_CNT_NAK_TX, 0, "CNT_NAK_TX after traffic")
    print("MEASURE window edges at B: DATA at +1023 and +512 duplicates, +511 and +256 protocol errors, "
          "ACK SEQ +300 no NAK")
