"""Transmit packer bench: olv_mtl_tx alone against its cycle model and an in-order scoreboard."""

import collections
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from tx_model import LANE_MASK, LANE_W, LANES, MASK_W, NUM_SLOTS, SLOT_MASK, SLOT_W, Inputs, Message, TxModel

CLOCK_NS = 4
SLOTS_W = NUM_SLOTS * SLOT_W
DATA_W = LANES * LANE_W
PACK_WAIT_RESET = 4

# message types
READ, WRITE, WRITE_MASKED, ATOMIC = 1, 2, 3, 4
READ_DATA, WRITE_DONE, ATOMIC_DONE = 8, 9, 10
REQUEST_TYPES = (READ, WRITE, WRITE_MASKED, ATOMIC)
RESPONSE_TYPES = (READ_DATA, WRITE_DONE, ATOMIC_DONE)

# targets of the specification's latency and throughput table
ONE_WAY_TARGET = 0.97
BOTH_WAYS_TARGET = 0.75


def line_run(first, count):
    return ((1 << count) - 1) << first


class Bench:
    """Drives one cycle at a time and compares every output with the model
    before the edge. The link side keeps a credit counter per VC, from
    which tx_credit and tx_credit_two are driven, and raises s_tx_ready
    only for a VC with credit, as the replay layer does. A scoreboard
    checks every sent flit against the messages taken, in order per VC,
    without the model."""

    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(int(os.environ.get("OLV_SEED", "1")))
        self.model = TxModel()
        self.cycle = 0
        self.serial = 0
        self.pack_wait = PACK_WAIT_RESET
        self.credits = [0, 0]
        self.queues = [collections.deque(), collections.deque()]
        self.offered = [None, None]
        self.expected = [collections.deque(), collections.deque()]
        self.taken = [0, 0]
        self.flits = [0, 0]
        self.data_flits = [0, 0]
        self.messages_sent = [0, 0]
        self.lost = 0
        self.kinds = collections.Counter()
        self.both_taken = 0
        self.last_sent = None

    async def start(self):
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start()
        dut = self.dut
        dut.rst_n.value = 0
        dut.flush.value = 0
        dut.cfg_pack_wait.value = self.pack_wait
        for prefix in ("req", "cpl"):
            getattr(dut, prefix + "_valid").value = 0
            getattr(dut, prefix + "_header").value = 0
            getattr(dut, prefix + "_lanes").value = 0
            getattr(dut, prefix + "_data").value = 0
        dut.req_masked.value = 0
        dut.req_mask.value = 0
        dut.s_tx_ready.value = 0
        dut.tx_credit.value = 0
        dut.tx_credit_two.value = 0
        await self.reset()

    async def reset(self, cycles=2):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.model.reset()
        self.lost += sum(len(queue) for queue in self.expected)
        self.expected = [collections.deque(), collections.deque()]

    # messages
    def message(self, vc, kind=None, lines=None, errors=True):
        rng = self.rng
        if kind is None:
            kind = rng.choice(REQUEST_TYPES if vc == 0 else RESPONSE_TYPES)
        lanes = 0
        if kind in (WRITE, WRITE_MASKED, READ_DATA):
            if lines is None:
                first = rng.randrange(LANES)
                lines = (first, rng.randrange(1, LANES - first + 1))
            lanes = line_run(*lines)
            if kind == READ_DATA and errors and rng.random() < 0.1:
                # an error response carries no data
                lanes = 0
        elif kind == ATOMIC:
            lanes = 1 << rng.randrange(LANES)
        mask = 0
        if kind == WRITE_MASKED:
            for lane in range(LANES):
                if lanes >> lane & 1:
                    mask |= rng.getrandbits(64) << (64 * lane)
        self.serial += 1
        # random fields above the type; the packer copies them untouched
        header = (rng.getrandbits(SLOT_W - 4) << 4) | kind
        return Message(vc, header, lanes, kind == WRITE_MASKED, mask, rng.getrandbits(DATA_W), self.serial)

    def offer(self, vc, message):
        self.queues[vc].append(message)

    # link side
    def credit_bits(self):
        credit = [int(count >= 1) for count in self.credits]
        two = [int(count >= 2) for count in self.credits]
        return credit, two

    # one cycle
    async def step(self, ready_rate=1.0, flush=0, returns=None):
        """Drives one cycle. returns gives the credits handed back per VC
        after the edge. Returns the model's outputs of the cycle."""
        dut = self.dut
        model = self.model
        for vc in range(2):
            if self.offered[vc] is None and self.queues[vc]:
                self.offered[vc] = self.queues[vc].popleft()
        credit, two = self.credit_bits()
        await FallingEdge(dut.clk)
        req, cpl = self.offered
        dut.req_valid.value = int(req is not None)
        if req is not None:
            dut.req_header.value = req.header
            dut.req_lanes.value = req.lanes
            dut.req_masked.value = int(req.masked)
            dut.req_mask.value = req.mask
            dut.req_data.value = req.data
        dut.cpl_valid.value = int(cpl is not None)
        if cpl is not None:
            dut.cpl_header.value = cpl.header
            dut.cpl_lanes.value = cpl.lanes
            dut.cpl_data.value = cpl.data
        dut.tx_credit.value = credit[0] | credit[1] << 1
        dut.tx_credit_two.value = two[0] | two[1] << 1
        dut.flush.value = flush
        dut.cfg_pack_wait.value = self.pack_wait
        dut.s_tx_ready.value = 0
        label = "cycle %d" % self.cycle

        # outputs with s_tx_ready low
        await Timer(500, unit="ps")
        idle = model.outputs(Inputs(req, cpl, 0, credit, two, flush, self.pack_wait))
        vc_idle = int(dut.s_tx_vc.value)
        assert int(dut.s_tx_valid.value) == 0, "%s: s_tx_valid high with s_tx_ready low" % label
        self.check_readies(idle, label + ", s_tx_ready low")
        if idle.eligible:
            assert vc_idle == idle.vc, "%s: s_tx_vc %d, model %d (%s)" % (label, vc_idle, idle.vc, idle.kind)
        assert vc_idle in (0, 1), "%s: s_tx_vc %d" % (label, vc_idle)

        # the replay layer's ready, only for a VC with credit
        ready = int(self.rng.random() < ready_rate and credit[vc_idle] == 1)
        dut.s_tx_ready.value = ready
        await Timer(500, unit="ps")
        await ReadOnly()
        inputs = Inputs(req, cpl, ready, credit, two, flush, self.pack_wait)
        out = model.outputs(inputs)
        valid = int(dut.s_tx_valid.value)
        vc = int(dut.s_tx_vc.value)
        assert vc == vc_idle, "%s: s_tx_vc moved with s_tx_ready" % label
        assert valid == int(out.valid), "%s: s_tx_valid %d, model %d" % (label, valid, out.valid)
        self.check_readies(out, label)
        if valid:
            assert credit[vc], "%s: flit sent on VC %d without credit" % (label, vc)
            self.check_flit(vc, int(dut.s_tx_data.value), out, label)

        # data field rule: a flit holding the field has its credit
        if model.owner is not None:
            assert self.credits[model.owner] >= 1, "%s: VC %d holds the data field without credit" % (
                label, model.owner)

        # edge
        taken = [message for message in (req, cpl) if message is not None and out.ready[message.vc]]
        if len(taken) == 2:
            self.both_taken += 1
        for message in taken:
            self.expected[message.vc].append(message)
            self.taken[message.vc] += 1
            self.offered[message.vc] = None
        if valid:
            self.credits[vc] -= 1
            self.kinds[out.kind] += 1
        if flush:
            self.lost += sum(len(queue) for queue in self.expected)
            self.expected = [collections.deque(), collections.deque()]
        model.step(inputs, out)
        if returns:
            for index in range(2):
                self.credits[index] += returns[index]
        self.last_sent = vc if valid else None
        self.cycle += 1
        return out

    def check_readies(self, out, label):
        for vc, name in ((0, "req_ready"), (1, "cpl_ready")):
            if self.offered[vc] is None:
                continue
            seen = int(getattr(self.dut, name).value)
            assert seen == int(out.ready[vc]), "%s: %s %d, model %d" % (label, name, seen, out.ready[vc])

    def check_flit(self, vc, payload, out, label):
        """Scoreboard: the messages of the flit are the next ones taken on
        its VC, in slot order, with their lanes and nothing else."""
        slots = payload & ((1 << SLOTS_W) - 1)
        field = payload >> SLOTS_W
        expected = self.expected[vc]
        words = [(slots >> (index * SLOT_W)) & SLOT_MASK for index in range(NUM_SLOTS)]
        assert words[0] & 0xF != 0, "%s: slot 0 of a VC %d flit is EMPTY" % (label, vc)
        assert expected, "%s: flit on VC %d with no message taken" % (label, vc)
        used = 0
        found = []
        if expected[0].masked:
            message = expected.popleft()
            assert words[0] == message.header, "%s: WRITE_MASKED header differs" % label
            assert slots >> SLOT_W == message.mask, "%s: WRITE_MASKED mask or the 56 pad bits differ" % label
            found.append(message)
        else:
            for index in range(NUM_SLOTS):
                if words[index] == 0:
                    assert all(word == 0 for word in words[index:]), "%s: a message after an EMPTY slot" % label
                    break
                assert expected, "%s: slot %d holds a message never taken" % (label, index)
                message = expected.popleft()
                assert not message.masked, "%s: WRITE_MASKED after slot 0" % label
                assert words[index] == message.header, "%s: slot %d holds %#x, expected message %d" % (
                    label, index, words[index], message.serial)
                found.append(message)
        for message in found:
            assert not (message.lanes & used), "%s: lanes overlap in one flit" % label
            used |= message.lanes
            for lane in range(LANES):
                if message.lanes >> lane & 1:
                    assert (field >> (lane * LANE_W)) & LANE_MASK == message.lane(lane), \
                        "%s: lane %d of message %d differs" % (label, lane, message.serial)
        model_messages = [message for message in out.messages if message is not None]
        assert [message.serial for message in model_messages] == [message.serial for message in found], \
            "%s: flit holds messages %s, model %s" % (label, [m.serial for m in found],
                                                      [m.serial for m in model_messages])
        self.flits[vc] += 1
        self.messages_sent[vc] += len(found)
        if used:
            self.data_flits[vc] += 1

    async def drain(self, limit=200):
        """Runs with the link taking every flit and credits returned, until
        every offered message is sent."""
        for _ in range(limit):
            if not any(self.queues) and self.offered == [None, None] and not any(self.expected):
                return
            await self.step(returns=[int(count < 4) for count in self.credits])
        raise AssertionError("packer not drained in %d cycles: %d and %d messages left" % (
            limit, len(self.expected[0]), len(self.expected[1])))

    def data_share(self):
        total = sum(self.flits)
        return sum(self.data_flits) / total if total else 0.0

    def clear_counts(self):
        self.flits = [0, 0]
        self.data_flits = [0, 0]
        self.messages_sent = [0, 0]
        self.kinds = collections.Counter()


async def new_bench(dut):
    bench = Bench(dut)
    await bench.start()
    return bench


@cocotb.test()
async def test_random_traffic(dut):
    """Random message mixes on both producers, random credits, ready, PACK_WAIT and flushes."""
    bench = await new_bench(dut)
    rng = bench.rng
    flushes = 0
    for epoch in range(16):
        bench.pack_wait = (0, 1, 4, 15)[epoch % 4]
        offer_rate = [rng.choice([0.2, 0.6, 1.0]), rng.choice([0.2, 0.6, 1.0])]
        ready_rate = rng.choice([0.3, 0.8, 1.0])
        # single credits at random, or a deeper pool
        single = epoch % 2 == 1
        limit = 1 if single else rng.choice([2, 4, 16])
        return_rate = rng.choice([0.2, 0.5, 0.9])
        bench.credits = [rng.randrange(limit + 1), rng.randrange(limit + 1)]
        for _ in range(500):
            for vc in range(2):
                if len(bench.queues[vc]) < 2 and rng.random() < offer_rate[vc]:
                    bench.offer(vc, bench.message(vc))
            returns = [0, 0]
            for vc in range(2):
                if bench.credits[vc] < limit and rng.random() < return_rate:
                    returns[vc] = 1
            flush = int(rng.random() < 0.006)
            flushes += flush
            await bench.step(ready_rate=ready_rate, flush=flush, returns=returns)
        await bench.drain()
    dut._log.info("%d cycles, messages taken %s, flits %s, data flits %s, %d lost to %d flushes, "
                  "%d cycles with both taken, choices %s", bench.cycle, bench.taken, bench.flits,
                  bench.data_flits, bench.lost, flushes, bench.both_taken, dict(bench.kinds))
    assert flushes > 0
    assert bench.both_taken > 0
    assert min(bench.taken) > 1000
    for kind in ("yield", "expired", "older go-now", "older part", "alone", "go-now"):
        assert bench.kinds[kind] > 0, "policy case %s never reached" % kind


@cocotb.test()
async def test_latency(dut):
    """On an idle link a message taken in cycle t is in a flit presented at t + 1, for every type."""
    bench = await new_bench(dut)
    bench.credits = [8, 8]
    for vc, kinds in ((0, REQUEST_TYPES), (1, RESPONSE_TYPES)):
        for kind in kinds:
            bench.offer(vc, bench.message(vc, kind))
            out = await bench.step()
            assert out.ready[vc], "%s not taken on an idle packer" % kind
            await bench.step(returns=[1 if vc == 0 else 0, 1 if vc == 1 else 0])
            assert bench.last_sent == vc, "type %d: not sent in the cycle after it was taken" % kind
            await bench.step()
    dut._log.info("every message type sent in the cycle after it was taken")


@cocotb.test()
async def test_read_and_write_done(dut):
    """A READ on VC 0 and a WRITE_DONE on VC 1 on an idle link each go in the cycle after they are taken."""
    bench = await new_bench(dut)
    bench.credits = [8, 8]
    for pack_wait in (0, 1, 4, 15):
        bench.pack_wait = pack_wait
        # one cycle apart: each goes at once
        for first in (0, 1):
            kinds = {0: READ, 1: WRITE_DONE}
            bench.offer(first, bench.message(first, kinds[first]))
            await bench.step()
            bench.offer(1 - first, bench.message(1 - first, kinds[1 - first]))
            await bench.step()
            assert bench.last_sent == first, "PACK_WAIT %d: VC %d not sent the cycle after it was taken" % (
                pack_wait, first)
            await bench.step(returns=[int(first == 0), int(first == 1)])
            assert bench.last_sent == 1 - first, "PACK_WAIT %d: VC %d not sent the cycle after it was taken" % (
                pack_wait, 1 - first)
            await bench.step(returns=[int(first == 1), int(first == 0)])
        # taken together: VC 1 wins the tie, VC 0 goes right after it
        bench.offer(0, bench.message(0, READ))
        bench.offer(1, bench.message(1, WRITE_DONE))
        await bench.step()
        assert bench.both_taken
        await bench.step(returns=[0, 1])
        assert bench.last_sent == 1
        await bench.step(returns=[1, 0])
        assert bench.last_sent == 0, "PACK_WAIT %d: the older READ waited" % pack_wait
        await bench.step()
    dut._log.info("READ and WRITE_DONE each sent one cycle after being taken at every PACK_WAIT")


@cocotb.test()
async def test_message_rate(dut):
    """One message per cycle on each producer, and single-message flits one per cycle."""
    bench = await new_bench(dut)
    bench.credits = [64, 64]
    cycles = 200
    for vc, kind in ((0, READ), (1, WRITE_DONE), (0, WRITE), (1, READ_DATA)):
        bench.clear_counts()
        for _ in range(cycles):
            bench.offer(vc, bench.message(vc, kind, lines=(0, 4)))
            await bench.step(returns=[1, 1])
        await bench.drain()
        dut._log.info("VC %d type %d alone: %d flits for %d messages", vc, kind, bench.flits[vc],
                      bench.messages_sent[vc])
        assert bench.flits[vc] >= cycles - 1 and bench.messages_sent[vc] == cycles
    bench.clear_counts()
    start = list(bench.taken)
    for _ in range(cycles):
        for vc, kind in ((0, READ), (1, WRITE_DONE)):
            if len(bench.queues[vc]) < 1:
                bench.offer(vc, bench.message(vc, kind))
        await bench.step(returns=[1, 1])
    rates = [(bench.taken[vc] - start[vc]) / cycles for vc in range(2)]
    dut._log.info("both producers header-only: %.3f and %.3f messages per cycle", *rates)
    assert min(rates) >= 0.99
    await bench.drain()


async def saturate(bench, kinds, cycles, credit_limit=64, return_rate=1.0):
    """Producers always offering, and returns the share of data flits. With
    both VCs loaded the header-only VC stands for the answers to the peer's
    data messages (or the requests answered by them), so it offers no more
    messages than the data VC has had taken."""
    rng = bench.rng
    await bench.drain()
    bench.clear_counts()
    both = None not in kinds
    data_vc = 0 if kinds[0] in (WRITE, ATOMIC, WRITE_MASKED) else 1
    start = list(bench.taken)
    for _ in range(cycles):
        for vc in range(2):
            if kinds[vc] is None or bench.queues[vc] or bench.offered[vc] is not None:
                continue
            if both and vc != data_vc and bench.taken[vc] - start[vc] > bench.taken[data_vc] - start[data_vc]:
                continue
            bench.offer(vc, bench.message(vc, kinds[vc], lines=(0, 4), errors=False))
        returns = [int(bench.credits[vc] < credit_limit and rng.random() < return_rate) for vc in range(2)]
        await bench.step(returns=returns)
    return bench.data_share()


@cocotb.test()
async def test_throughput(dut):
    """Data flit shares of saturated 256-byte traffic, one way and both ways."""
    bench = await new_bench(dut)
    cycles = 1000
    bench.credits = [64, 64]
    results = []
    for name, kinds in (("one-way writes", (WRITE, None)), ("one-way reads", (None, READ_DATA))):
        share = await saturate(bench, kinds, cycles)
        results.append((name, share, ONE_WAY_TARGET))
        # the same with single credits handed back at random (review row M1)
        bench.credits = [1, 1]
        share = await saturate(bench, kinds, cycles, credit_limit=1, return_rate=0.5)
        results.append((name + ", single credits", share, ONE_WAY_TARGET))
        bench.credits = [64, 64]
    bench.pack_wait = PACK_WAIT_RESET
    for name, kinds in (("both-way reads", (READ, READ_DATA)), ("both-way writes", (WRITE, WRITE_DONE))):
        share = await saturate(bench, kinds, cycles)
        per_flit = sum(bench.messages_sent) / max(1, sum(bench.flits))
        results.append((name, share, BOTH_WAYS_TARGET))
        dut._log.info("%s: %.1f messages per flit", name, per_flit)
    await bench.drain()
    for name, share, target in results:
        dut._log.info("%s: %.1f %% of flits carry data, target %.0f %%", name, 100 * share, 100 * target)
    for name, share, target in results:
        assert share >= target, "%s: %.1f %% data flits, target %.0f %%" % (name, 100 * share, 100 * target)


@cocotb.test()
async def test_credit_starved_vc(dut):
    """VC 0 out of credit with its flit holding data: VC 1 data flits keep flowing."""
    bench = await new_bench(dut)
    bench.credits = [1, 16]
    sent_before = list(bench.flits)
    for _ in range(300):
        for vc, kind in ((0, WRITE), (1, READ_DATA)):
            if not bench.queues[vc]:
                bench.offer(vc, bench.message(vc, kind, lines=(bench.rng.randrange(4), 1)))
        await bench.step(returns=[0, int(bench.credits[1] < 16)])
    moved = [bench.flits[vc] - sent_before[vc] for vc in range(2)]
    dut._log.info("VC 0 with one credit sent %d flits, VC 1 sent %d in 300 cycles", *moved)
    assert moved[0] == 1
    assert moved[1] >= 250
    bench.credits[0] = 4
    await bench.drain()


@cocotb.test()
async def test_flush(dut):
    """Flush with both flits open and the data field held: nothing taken, everything emptied."""
    bench = await new_bench(dut)
    rng = bench.rng
    for case in range(20):
        bench.credits = [rng.randrange(3), rng.randrange(3)]
        bench.pack_wait = rng.choice([0, 4, 15])
        for _ in range(rng.randrange(1, 8)):
            for vc in range(2):
                if rng.random() < 0.7:
                    bench.offer(vc, bench.message(vc))
            await bench.step(ready_rate=0.2)
        await bench.step(flush=1)
        assert not any(bench.model.flits) and bench.model.owner is None
        await bench.step(ready_rate=1.0, returns=[1, 1])
        await bench.drain()
    dut._log.info("20 flushes, %d messages lost with them", bench.lost)
    assert bench.lost > 0


@cocotb.test()
async def test_masked_write(dut):
    """WRITE_MASKED waits for an empty flit and the data field, and takes the whole flit."""
    bench = await new_bench(dut)
    bench.credits = [8, 8]
    for lines in ((0, 1), (1, 2), (0, 4), (3, 1)):
        bench.offer(0, bench.message(0, READ))
        bench.offer(0, bench.message(0, WRITE_MASKED, lines=lines))
        bench.offer(0, bench.message(0, READ))
        for _ in range(4):
            await bench.step()
        await bench.drain()
    # behind a VC 1 flit holding the data field
    bench.offer(1, bench.message(1, READ_DATA, lines=(0, 2)))
    bench.offer(0, bench.message(0, WRITE_MASKED, lines=(2, 2)))
    await bench.step(ready_rate=0.0)
    await bench.step(ready_rate=0.0)
    assert bench.model.owner == 1 and not bench.model.flits[0]
    await bench.drain()
    dut._log.info("masked writes sent whole")


@cocotb.test()
async def test_pack_wait(dut):
    """A lone READ behind a stream of data flits on VC 1 yields for exactly PACK_WAIT cycles, then goes."""
    bench = await new_bench(dut)
    bench.credits = [16, 16]
    for pack_wait in (0, 1, 4, 15):
        bench.pack_wait = pack_wait
        # keep a can-go-now flit on VC 1 in every cycle
        for _ in range(3):
            bench.offer(1, bench.message(1, READ_DATA, lines=(0, 4), errors=False))
            await bench.step(returns=[0, 1])
        bench.offer(0, bench.message(0, READ))
        taken_at = None
        sent_at = None
        for _ in range(pack_wait + 8):
            if not bench.queues[1] and bench.offered[1] is None:
                bench.offer(1, bench.message(1, READ_DATA, lines=(0, 4), errors=False))
            before = bench.taken[0]
            await bench.step(returns=[1, 1])
            if taken_at is None and bench.taken[0] > before:
                taken_at = bench.cycle - 1
            if bench.last_sent == 0:
                sent_at = bench.cycle - 1
                break
        assert taken_at is not None and sent_at is not None, "PACK_WAIT %d: READ never sent" % pack_wait
        # it first yields in the cycle after it is taken
        dut._log.info("PACK_WAIT %d: READ taken in cycle %d, sent in cycle %d", pack_wait, taken_at, sent_at)
        assert sent_at == taken_at + 1 + pack_wait, "PACK_WAIT %d: sent %d cycles after it was taken" % (
            pack_wait, sent_at - taken_at)
        await bench.drain()
