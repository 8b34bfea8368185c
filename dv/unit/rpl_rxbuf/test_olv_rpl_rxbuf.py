"""Receive buffer bench: olv_rpl_rxbuf alone against its cycle model and an in-order scoreboard."""

import collections
import itertools
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from rxbuf_model import FREED_MOD, RxbufModel

CLOCK_NS = 4
CNT_W = 9
PAYLOAD_W = 2464

# receive buffer depth of each test build
DEPTHS = {"rpl": 128, "rpl_vc1": 128, "rpl_vc3": 128, "rpl_vc4": 128, "rpl_small": 32, "rpl_rx256": 256}

# A VC whose head is waiting with its consumer ready in cycle t transfers
# by cycle t + receive_bound(NUM_VC), while every consumer keeps the rule.
def receive_bound(num_vc):
    return max(num_vc - 1, 1)


class Bench:
    """Drives one cycle at a time, compares every output with the model
    before the edge, then steps the model. The sender side keeps per-VC
    slot counters and credits like the peer's transmitter, and hands the
    payloads to the buffer out of order within each VC's free slots."""

    def __init__(self, dut):
        self.dut = dut
        self.num_vc = len(dut.m_rx_ready)
        build = os.environ.get("OLV_BUILD", "rpl")
        self.depth = DEPTHS[build]
        expected_vc = {"rpl_vc1": 1, "rpl_vc3": 3, "rpl_vc4": 4}.get(build, 2)
        assert self.num_vc == expected_vc, "build %s has %d VCs" % (build, self.num_vc)
        self.rng = random.Random(int(os.environ.get("OLV_SEED", "1")))
        self.model = RxbufModel(self.num_vc, self.depth)
        self.cycle = 0
        self.sizes = [0] * self.num_vc
        self.transfers = [0] * self.num_vc
        self.checks = 0
        self.full_seen = [0] * self.num_vc
        self.last_valid = 0
        self.bound = receive_bound(self.num_vc)
        # consumer state: ready driven last cycle, and free to fall after a
        # transfer of the VC, a flush or a reset
        self.ready = [0] * self.num_vc
        self.free = [True] * self.num_vc
        self.rule_kept = True
        # waits against the bound, and stalls of a waiting head
        self.since = [None] * self.num_vc
        self.longest = [0] * self.num_vc
        self.stalled = [0] * self.num_vc
        self.longest_stall = [0] * self.num_vc
        self.clear_sender()

    def clear_sender(self):
        self.used = [0] * self.num_vc
        self.delivered = [0] * self.num_vc
        self.pending = [[] for _ in range(self.num_vc)]
        self.expected = [collections.deque() for _ in range(self.num_vc)]

    async def start(self):
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start()
        self.dut.rst_n.value = 0
        self.dut.flush.value = 0
        self.dut.rx_write.value = 0
        self.dut.rx_vc.value = 0
        self.dut.rx_slot.value = 0
        self.dut.rx_payload.value = 0
        self.dut.m_rx_ready.value = 0
        self.dut.local_size.value = 0
        await self.reset()

    async def reset(self, cycles=2):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.dut.rx_write.value = 0
        self.dut.flush.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.model.reset()
        self.clear_sender()
        self.clear_waits()
        await ReadOnly()
        assert int(self.dut.m_rx_valid.value) == 0, "m_rx_valid high after reset"
        assert int(self.dut.rxbuf_empty.value) == 1, "rxbuf_empty low after reset"
        assert int(self.dut.freed.value) == 0, "freed counts not cleared by reset"

    def clear_waits(self):
        self.free = [True] * self.num_vc
        self.since = [None] * self.num_vc
        self.stalled = [0] * self.num_vc

    def consumer(self, rates):
        """Readys that keep the consumer rule: a ready VC stays ready until
        its payload transfers, and a VC that is not ready rises with its
        rate in each cycle. A rate of 0 stalls the VC."""
        ready = []
        for vc in range(self.num_vc):
            if self.ready[vc] and not self.free[vc]:
                ready.append(1)
            else:
                ready.append(int(self.rng.random() < rates[vc]))
        return ready

    # sizes and sender
    def random_sizes(self):
        kind = self.rng.randrange(4)
        if kind == 0:
            sizes = [self.depth // self.num_vc] * self.num_vc
        elif kind == 1:
            sizes = [0] * self.num_vc
            sizes[self.rng.randrange(self.num_vc)] = self.depth
        else:
            sizes = []
            left = self.depth
            for _ in range(self.num_vc):
                size = self.rng.choice([0, 1, 1, 2, 3, self.rng.randrange(left + 1)])
                size = min(size, left)
                sizes.append(size)
                left -= size
        if kind == 3:
            self.rng.shuffle(sizes)
        if not any(sizes):
            sizes[self.rng.randrange(self.num_vc)] = self.depth
        return sizes

    def local_size_word(self):
        word = 0
        for vc, size in enumerate(self.sizes):
            word |= size << (CNT_W * vc)
        return word

    async def set_sizes(self, sizes):
        """New region sizes, as when the layer leaves DISABLED after the
        flush that took it there. Two idle cycles let the bases settle."""
        await self.step(flush=1)
        self.sizes = list(sizes)
        await self.step(ready=[0] * self.num_vc)
        await self.step()

    def has_credit(self, vc):
        return self.sizes[vc] > 0 and self.used[vc] - self.delivered[vc] < self.sizes[vc]

    def send(self, vc):
        slot = self.used[vc] % self.sizes[vc]
        payload = (self.rng.getrandbits(PAYLOAD_W - 32) << 32) | (self.cycle & 0xFFFFFFFF)
        self.used[vc] += 1
        self.pending[vc].append((slot, payload))
        self.expected[vc].append(payload)

    def take_pending(self, vc, in_order=False):
        index = 0 if in_order else self.rng.randrange(len(self.pending[vc]))
        slot, payload = self.pending[vc].pop(index)
        return (vc, slot, payload)

    # one cycle
    async def step(self, write=None, ready=None, flush=0, probe=None):
        """Drives one cycle and returns the VC that transferred, or None.
        Without ready, every consumer keeps its ready of the last cycle."""
        dut = self.dut
        ready = list(ready) if ready is not None else list(self.ready)
        for vc in range(self.num_vc):
            assert ready[vc] or self.free[vc] or not self.ready[vc] or not self.rule_kept, \
                "cycle %d: bench dropped the ready of VC %d without a transfer" % (self.cycle, vc)
        await FallingEdge(dut.clk)
        if write is not None:
            vc, slot, payload = write
            dut.rx_write.value = 1
            dut.rx_vc.value = vc
            dut.rx_slot.value = slot
            dut.rx_payload.value = payload
        else:
            dut.rx_write.value = 0
            if probe is None:
                probe = self.random_probe()
            if probe is not None:
                dut.rx_vc.value = probe[0]
                dut.rx_slot.value = probe[1]
        dut.m_rx_ready.value = sum(bit << vc for vc, bit in enumerate(ready))
        dut.flush.value = flush
        dut.local_size.value = self.local_size_word()
        await ReadOnly()

        model = self.model
        label = "cycle %d" % self.cycle
        valid = int(dut.m_rx_valid.value)
        self.last_valid = valid
        assert valid == int(model.present), "%s: m_rx_valid %d, model %d" % (label, valid, model.present)
        if valid:
            vc = int(dut.m_rx_vc.value)
            assert vc == model.present_vc, "%s: m_rx_vc %d, model %d" % (label, vc, model.present_vc)
            data = int(dut.m_rx_data.value)
            assert data == model.present_data, "%s: m_rx_data differs on VC %d" % (label, vc)
        freed = int(dut.freed.value)
        for vc in range(self.num_vc):
            seen = (freed >> (CNT_W * vc)) & (FREED_MOD - 1)
            assert seen == model.freed[vc], "%s: freed[%d] %d, model %d" % (label, vc, seen, model.freed[vc])
        empty = int(dut.rxbuf_empty.value)
        assert empty == int(model.empty), "%s: rxbuf_empty %d, model %d" % (label, empty, model.empty)
        look = write[:2] if write is not None else probe
        if look is not None:
            busy = int(dut.slot_busy.value)
            want = model.slot_busy(look[0], look[1])
            assert busy == int(want), "%s: slot_busy of VC %d slot %d is %d" % (label, look[0], look[1], busy)
            if write is not None:
                assert not want, "%s: bench wrote a busy slot" % label
        self.checks += 1

        # waits from a head waiting with its consumer ready to its transfer
        heads = [model.head_valid(vc) for vc in range(self.num_vc)]
        for vc in range(self.num_vc):
            if self.since[vc] is None and heads[vc] and ready[vc]:
                self.since[vc] = self.cycle
            self.stalled[vc] = self.stalled[vc] + 1 if heads[vc] and not ready[vc] else 0
            self.longest_stall[vc] = max(self.longest_stall[vc], self.stalled[vc])

        data = model.present_data
        done = model.step(write, ready, flush, self.sizes)
        if done is not None:
            want = self.expected[done].popleft()
            assert data == want, "%s: VC %d delivered out of order" % (label, done)
            self.delivered[done] += 1
            self.transfers[done] += 1
            assert self.since[done] is not None, "%s: VC %d transferred without a waiting head" % (label, done)
            wait = self.cycle - self.since[done]
            self.longest[done] = max(self.longest[done], wait)
            assert wait <= self.bound or not self.rule_kept, "%s: VC %d transferred %d cycles after its head waited ready, bound %d" % (
                label, done, wait, self.bound)
            self.since[done] = None
        for vc in range(self.num_vc):
            assert self.since[vc] is None or self.cycle - self.since[vc] < self.bound or not self.rule_kept, \
                "%s: VC %d has waited past the bound of %d cycles" % (label, vc, self.bound)
        self.ready = ready
        self.free = [bool(flush) or done == vc for vc in range(self.num_vc)]
        if flush:
            self.clear_sender()
            self.since = [None] * self.num_vc
            self.stalled = [0] * self.num_vc
        for vc in range(self.num_vc):
            stored = self.used[vc] - self.delivered[vc] - len(self.pending[vc])
            if self.sizes[vc] > 1 and stored == self.sizes[vc]:
                self.full_seen[vc] += 1
        self.cycle += 1
        return done

    def random_probe(self):
        regions = [vc for vc in range(self.num_vc) if self.sizes[vc] > 0]
        if not regions:
            return None
        vc = self.rng.choice(regions)
        return (vc, self.rng.randrange(self.sizes[vc]))

    async def drain(self, limit):
        ready = [1] * self.num_vc
        for _ in range(limit):
            if not any(self.expected) and not self.model.present:
                return
            write = None
            for vc in range(self.num_vc):
                if self.pending[vc]:
                    write = self.take_pending(vc)
                    break
            await self.step(write=write, ready=ready)
        raise AssertionError("buffer not drained in %d cycles" % limit)


async def new_bench(dut):
    bench = Bench(dut)
    await bench.start()
    return bench


RATES = [0.0, 0.0, 0.02, 0.2, 0.5, 0.9, 1.0]


@cocotb.test()
async def test_random_traffic(dut):
    """Out-of-order writes, random consumers that keep the rule and stall for long stretches, flushes and resets."""
    bench = await new_bench(dut)
    rng = bench.rng
    flushes = resets = 0
    for epoch in range(24):
        await bench.set_sizes(bench.random_sizes())
        send_rate = rng.choice([0.3, 0.7, 1.0])
        write_rate = rng.choice([0.4, 0.8, 1.0])
        ready_rate = [rng.choice(RATES) for _ in range(bench.num_vc)]
        for _ in range(600):
            for vc in range(bench.num_vc):
                if bench.has_credit(vc) and rng.random() < send_rate:
                    bench.send(vc)
            write = None
            loaded = [vc for vc in range(bench.num_vc) if bench.pending[vc]]
            if loaded and rng.random() < write_rate:
                write = bench.take_pending(rng.choice(loaded))
            # one VC's consumer changes its rate now and then
            if rng.random() < 0.01:
                ready_rate[rng.randrange(bench.num_vc)] = rng.choice(RATES)
            ready = bench.consumer(ready_rate)
            roll = rng.random()
            if roll < 0.003:
                resets += 1
                await bench.reset(rng.randrange(1, 4))
                await bench.set_sizes(bench.random_sizes())
            elif roll < 0.008:
                flushes += 1
                await bench.step(write=write, ready=ready, flush=1)
                if rng.random() < 0.5:
                    await bench.set_sizes(bench.random_sizes())
            else:
                await bench.step(write=write, ready=ready)
        await bench.drain(4 * bench.depth)
        # the buffer must come back empty with every region refilled
        assert bench.model.empty
    total = sum(bench.transfers)
    dut._log.info("%d cycles, %d transfers %s, full regions %s, longest stalls %s, longest waits %s (bound %d), "
                  "%d flushes, %d resets", bench.cycle, total, bench.transfers, bench.full_seen,
                  bench.longest_stall, bench.longest, bench.bound, flushes, resets)
    assert flushes > 0 and resets > 0
    for vc in range(bench.num_vc):
        assert bench.transfers[vc] > 100, "VC %d moved only %d payloads" % (vc, bench.transfers[vc])
        assert bench.full_seen[vc] > 0, "VC %d never had a full region" % vc
        assert bench.longest_stall[vc] >= 100, "VC %d never stalled for 100 cycles" % vc


@cocotb.test()
async def test_latency(dut):
    """A head written with its consumer ready and nothing presented is on m_rx two cycles later."""
    bench = await new_bench(dut)
    for sizes in ([bench.depth // bench.num_vc] * bench.num_vc, bench.random_sizes()):
        await bench.set_sizes(sizes)
        for vc in range(bench.num_vc):
            if bench.sizes[vc] == 0:
                continue
            for _ in range(3):
                bench.send(vc)
                write_cycle = bench.cycle
                await bench.step(write=bench.take_pending(vc), ready=[1] * bench.num_vc)
                seen = None
                for _ in range(4):
                    done = await bench.step(ready=[1] * bench.num_vc)
                    if bench.last_valid and seen is None:
                        seen = bench.cycle - 1
                    if done == vc:
                        break
                assert seen is not None and seen - write_cycle == 2, \
                    "VC %d: latency %s, 2 expected" % (vc, None if seen is None else seen - write_cycle)
    dut._log.info("receive latency 2 cycles on every VC")


@cocotb.test()
async def test_throughput(dut):
    """With every consumer ready the buffer delivers one payload per cycle."""
    bench = await new_bench(dut)
    for sizes in ([bench.depth] + [0] * (bench.num_vc - 1), [bench.depth // bench.num_vc] * bench.num_vc):
        await bench.set_sizes(sizes)
        order = itertools.cycle([vc for vc in range(bench.num_vc) if sizes[vc] > 0])
        # preload
        for _ in range(8):
            vc = next(order)
            bench.send(vc)
            await bench.step(write=bench.take_pending(vc, in_order=True))
        ready = [1] * bench.num_vc
        moved = 0
        window = 4 * bench.depth
        for _ in range(window):
            vc = next(order)
            write = None
            if bench.has_credit(vc):
                bench.send(vc)
                write = bench.take_pending(vc, in_order=True)
            if await bench.step(write=write, ready=ready) is not None:
                moved += 1
        dut._log.info("sizes %s: %d transfers in %d cycles", sizes, moved, window)
        assert moved == window, "%d transfers in %d cycles" % (moved, window)
        await bench.drain(64)


# Cycles a consumer stays not ready after each transfer of its VC: ready
# throughout, never, three cycles, or from 0 to 12 cycles drawn each time.
PATTERNS = {
    "high": lambda rng: 0,
    "low": lambda rng: None,
    "lag3": lambda rng: 3,
    "random": lambda rng: rng.randrange(13),
}


async def run_pattern(bench, names, cycles):
    """Keeps every region fed in slot order while each VC's consumer
    follows its pattern, and returns the longest wait per VC from a cycle
    with its head waiting and its ready high to its transfer."""
    for vc in range(bench.num_vc):
        for _ in range(min(bench.sizes[vc], 8)):
            bench.send(vc)
            await bench.step(write=bench.take_pending(vc, in_order=True))
    bench.longest = [0] * bench.num_vc
    rise = []
    for vc in range(bench.num_vc):
        lag = PATTERNS[names[vc]](bench.rng)
        rise.append(None if lag is None else bench.cycle + lag)
    for _ in range(cycles):
        ready = []
        for vc in range(bench.num_vc):
            if bench.free[vc]:
                lag = PATTERNS[names[vc]](bench.rng)
                rise[vc] = None if lag is None else bench.cycle + lag
            ready.append(int(rise[vc] is not None and bench.cycle >= rise[vc]))
        candidates = [vc for vc in range(bench.num_vc) if bench.has_credit(vc)]
        write = None
        if candidates:
            vc = min(candidates, key=lambda v: len(bench.expected[v]))
            bench.send(vc)
            write = bench.take_pending(vc, in_order=True)
        await bench.step(write=write, ready=ready)
    return list(bench.longest)


@cocotb.test()
async def test_stalled_vc_does_not_block(dut):
    """Every other VC stalled with payloads, VC 0 ready three cycles after each transfer: VC 0 still progresses."""
    bench = await new_bench(dut)
    await bench.set_sizes([bench.depth // bench.num_vc] * bench.num_vc)
    names = ["lag3"] + ["low"] * (bench.num_vc - 1)
    before = bench.transfers[0]
    waits = await run_pattern(bench, names, 400)
    moved = bench.transfers[0] - before
    dut._log.info("VC 0 moved %d payloads in 400 cycles, longest wait %d cycles", moved, waits[0])
    assert waits[0] <= bench.bound, "VC 0 waited %d cycles, bound %d" % (waits[0], bench.bound)
    assert moved >= 400 // (3 + bench.bound + 1)
    for vc in range(1, bench.num_vc):
        assert bench.transfers[vc] == 0


@cocotb.test()
async def test_ready_patterns(dut):
    """Every mix of the ready patterns: each VC whose consumer is ever ready progresses within the bound."""
    bench = await new_bench(dut)
    worst = 0
    mixes = 0
    for names in itertools.product(sorted(PATTERNS), repeat=bench.num_vc):
        await bench.set_sizes([bench.depth // bench.num_vc] * bench.num_vc)
        before = list(bench.transfers)
        waits = await run_pattern(bench, names, 48)
        mixes += 1
        for vc in range(bench.num_vc):
            moved = bench.transfers[vc] - before[vc]
            if names[vc] == "low":
                assert moved == 0
                continue
            worst = max(worst, waits[vc])
            assert waits[vc] <= bench.bound, "patterns %s: VC %d waited %d cycles, bound %d" % (
                names, vc, waits[vc], bench.bound)
            assert moved > 0, "patterns %s: VC %d never transferred" % (names, vc)
    dut._log.info("%d ready mixes, longest wait %d cycles, bound %d", mixes, worst, bench.bound)


@cocotb.test()
async def test_bound_reached(dut):
    """Each VC waits exactly the bound: behind a presented VC whose consumer stalls, every other VC's
    consumer rises in one cycle, and the VC just before the stalled one comes last in the round robin.
    With one VC, a head written with its consumer ready waits one cycle to be read."""
    bench = await new_bench(dut)
    await bench.set_sizes([bench.depth // bench.num_vc] * bench.num_vc)
    if bench.num_vc == 1:
        bench.send(0)
        await bench.step(write=bench.take_pending(0), ready=[1])
        await bench.drain(8)
        assert bench.longest[0] == bench.bound, "VC 0 waited %d cycles, bound %d" % (bench.longest[0], bench.bound)
        return
    for stalled in range(bench.num_vc):
        await bench.set_sizes([bench.depth // bench.num_vc] * bench.num_vc)
        # the VC written first is presented, and its consumer stalls
        for offset in range(bench.num_vc):
            vc = (stalled + offset) % bench.num_vc
            bench.send(vc)
            await bench.step(write=bench.take_pending(vc))
        await bench.step()
        assert bench.model.present and bench.model.present_vc == stalled
        last = (stalled - 1) % bench.num_vc
        bench.longest = [0] * bench.num_vc
        ready = [int(vc != stalled) for vc in range(bench.num_vc)]
        for _ in range(bench.bound + 1):
            await bench.step(ready=ready)
        assert bench.longest[last] == bench.bound, "VC %d waited %d cycles, bound %d" % (
            last, bench.longest[last], bench.bound)
        await bench.drain(32)
    dut._log.info("every VC waited exactly %d cycles once", bench.bound)


@cocotb.test()
async def test_flush(dut):
    """Flush with a payload transferring, stalled or switching: all is cleared, and traffic resumes."""
    bench = await new_bench(dut)
    rng = bench.rng
    for case in range(12):
        await bench.set_sizes(bench.random_sizes() if case % 3 else [bench.depth // bench.num_vc] * bench.num_vc)
        live = [vc for vc in range(bench.num_vc) if bench.sizes[vc] > 0]
        for _ in range(rng.randrange(4, 40)):
            vc = rng.choice(live)
            if bench.has_credit(vc):
                bench.send(vc)
            loaded = [v for v in live if bench.pending[v]]
            write = bench.take_pending(rng.choice(loaded)) if loaded else None
            await bench.step(write=write, ready=bench.consumer([0.3] * bench.num_vc))
        # ready of the presented VC in the flush cycle: transfer in case 0 mod 2,
        # where the consumer may still rise
        ready = bench.consumer([0.5] * bench.num_vc)
        if bench.model.present and (case % 2 == 0 or not bench.ready[bench.model.present_vc]):
            ready[bench.model.present_vc] = 1 - case % 2
        vc = rng.choice(live)
        write = None
        if bench.has_credit(vc):
            bench.send(vc)
            write = bench.take_pending(vc)
        await bench.step(write=write, ready=ready, flush=1)
        assert bench.model.empty and not bench.model.present
        await bench.step(ready=[1] * bench.num_vc)
        await bench.step(ready=[1] * bench.num_vc)
    await bench.set_sizes([bench.depth // bench.num_vc] * bench.num_vc)
    for vc in range(bench.num_vc):
        bench.send(vc)
        await bench.step(write=bench.take_pending(vc))
    await bench.drain(32)
    dut._log.info("12 flushes, %d cycles checked", bench.checks)


@cocotb.test()
async def test_rule_broken(dut):
    """Consumers that break the rule, with random readys and readys alternating out of phase: every payload
    is still delivered once and in order, and only the bound is void."""
    bench = await new_bench(dut)
    rng = bench.rng
    bench.rule_kept = False
    for epoch in range(8):
        await bench.set_sizes([bench.depth // bench.num_vc] * bench.num_vc)
        alternate = epoch % 2 == 1
        for _ in range(400):
            for vc in range(bench.num_vc):
                if bench.has_credit(vc) and rng.random() < 0.7:
                    bench.send(vc)
            loaded = [vc for vc in range(bench.num_vc) if bench.pending[vc]]
            write = bench.take_pending(rng.choice(loaded)) if loaded else None
            if alternate:
                ready = [(bench.cycle + vc) & 1 for vc in range(bench.num_vc)]
            else:
                ready = [int(rng.random() < 0.3) for _ in range(bench.num_vc)]
            await bench.step(write=write, ready=ready)
        await bench.drain(4 * bench.depth)
        assert bench.model.empty
    bench.rule_kept = True
    dut._log.info("rule broken: %d transfers %s, longest waits %s against a bound of %d", sum(bench.transfers),
                  bench.transfers, bench.longest, bench.bound)
    for vc in range(bench.num_vc):
        assert bench.transfers[vc] > 100, "VC %d moved only %d payloads" % (vc, bench.transfers[vc])
