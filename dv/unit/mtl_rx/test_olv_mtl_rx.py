"""Receive unit bench: olv_mtl_rx alone against its cycle model and the format rules of the specification."""

import collections
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import mtl_rx_model as m

CLOCK_NS = 4
NUM_TAGS = {"mtl": 256, "mtl_small": 32}


class Bench:
    """Drives one cycle at a time and compares every output with the model
    before the clock edge. The replay-layer side hands over queued payloads
    of either VC, and the consumers raise and drop their readies at random."""

    def __init__(self, dut):
        self.dut = dut
        self.build = os.environ.get("OLV_BUILD", "mtl")
        self.num_tags = NUM_TAGS[self.build]
        self.rng = random.Random(int(os.environ.get("OLV_SEED", "1")))
        self.model = m.RxModel(self.num_tags)
        self.queue = [collections.deque(), collections.deque()]
        self.cycle = 0
        self.delivered = [0, 0]
        self.dropped = [0, 0]
        self.transfers = [0, 0]
        self.faults = collections.Counter()
        self.ready_prev = [0, 0]
        self.transfer_prev = [False, False]
        self.flush_prev = True

    async def start(self):
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start()
        self.dut.m_rx_valid.value = 0
        self.dut.m_rx_vc.value = 0
        self.dut.m_rx_data.value = 0
        self.dut.req_ready.value = 0
        self.dut.rsp_ready.value = 0
        self.dut.rsp_room.value = 0
        self.dut.flush.value = 0
        await self.reset()

    async def reset(self, cycles=2):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.dut.m_rx_valid.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            assert int(self.dut.m_rx_ready.value) == 0, "m_rx_ready high in reset"
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.model.reset()
        self.flush_prev = True

    # one cycle
    async def step(self, present=None, ready=(1, 1), flush=0):
        """present is None or (vc, payload). Returns whether it transferred."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.m_rx_valid.value = int(present is not None)
        if present is not None:
            dut.m_rx_vc.value = present[0]
            dut.m_rx_data.value = present[1]
        else:
            dut.m_rx_vc.value = self.rng.randrange(2)
        dut.req_ready.value = ready[0]
        dut.rsp_ready.value = ready[1]
        # the requester's room for a link response, which implies its ready
        dut.rsp_room.value = ready[1]
        dut.flush.value = flush
        await ReadOnly()

        model = self.model
        label = "cycle %d" % self.cycle
        rx_ready = int(dut.m_rx_ready.value)
        malformed = int(dut.malformed.value)
        for vc, valid_name, header_name in ((0, "req_valid", "req_header"), (1, "rsp_valid", "rsp_header")):
            expected_ready = model.ready(vc, ready[vc])
            got_ready = rx_ready >> vc & 1
            assert got_ready == expected_ready, "%s: m_rx_ready[%d] %d, model %d" % (label, vc, got_ready,
                                                                                    expected_ready)
            # consumer rule of the replay layer
            if self.ready_prev[vc] and not self.transfer_prev[vc] and not self.flush_prev:
                assert got_ready, "%s: m_rx_ready[%d] fell without a transfer" % (label, vc)
            valid = int(getattr(dut, valid_name).value)
            assert valid == model.valid(vc, flush), "%s: %s %d, model %d" % (label, valid_name, valid,
                                                                              model.valid(vc, flush))
            assert (malformed >> vc & 1) == model.malformed(vc, flush), \
                "%s: malformed[%d] %d, model %d" % (label, vc, malformed >> vc & 1, model.malformed(vc, flush))
            head = model.head(vc)
            if valid:
                word = model.flit[vc]
                header = int(getattr(dut, header_name).value)
                assert header == m.slot_of(word, head[0]), "%s: VC %d header of slot %d differs" % (label, vc,
                                                                                                    head[0])
                data = int((dut.req_data if vc == 0 else dut.rsp_data).value)
                assert data == m.data_of(word), "%s: VC %d data differs" % (label, vc)
                if vc == 0 and m.bits(header, 3, 0) == m.WRITE_MASKED:
                    assert int(dut.req_mask.value) == m.mask_of(word), "%s: masked write mask differs" % label
                if ready[vc]:
                    self.delivered[vc] += 1
            if malformed >> vc & 1:
                self.dropped[vc] += 1
                for fault in head[1]:
                    self.faults[fault] += 1

        transfer = None
        if present is not None and rx_ready >> present[0] & 1:
            transfer = present
            self.transfers[present[0]] += 1
        self.ready_prev = [rx_ready & 1, rx_ready >> 1 & 1]
        self.transfer_prev = [transfer is not None and transfer[0] == vc for vc in range(2)]
        self.flush_prev = bool(flush)
        model.step(ready, flush, transfer)
        self.cycle += 1
        return transfer is not None

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    # flits
    def free_lines(self, taken, count):
        starts = [first for first in range(4 - count + 1) if not m.lines(first, count) & taken]
        if not starts:
            return None
        return self.rng.choice(starts)

    def good_flit(self, vc):
        """A flit of one to four well-formed messages, as the packer builds it."""
        rng = self.rng
        tag_limit = self.num_tags if vc == 1 else 2048
        data = rng.getrandbits(m.DATA_W)
        if vc == 0 and rng.random() < 0.15:
            first = rng.randrange(4)
            count = rng.randrange(1, 5 - first)
            header = m.request_header(m.WRITE_MASKED, rng.randrange(2048), rng.getrandbits(49) << 2 | first,
                                      count, rng.randrange(2))
            return m.payload([header], data, rng.getrandbits(m.MASK_W))
        slots = []
        taken = set()
        for _ in range(rng.choice([1, 1, 2, 3, 4, 4])):
            tag = rng.randrange(tag_limit)
            kind = rng.choice(m.REQUESTS[:2] + m.REQUESTS[3:] if vc == 0 else m.RESPONSES)
            if kind in (m.WRITE, m.READ_DATA) or (kind == m.READ and rng.random() < 0.5):
                count = rng.randrange(1, 5)
                first = self.free_lines(taken, count) if kind != m.READ else rng.randrange(5 - count)
                if first is None:
                    kind = m.READ if vc == 0 else m.WRITE_DONE
                    count, first = 1, rng.randrange(4)
            else:
                count, first = rng.randrange(1, 5), 0
                first = rng.randrange(5 - count)
            if kind in (m.READ, m.WRITE):
                header = m.request_header(kind, tag, rng.getrandbits(49) << 2 | first, count, rng.randrange(2))
            elif kind == m.ATOMIC:
                free = [lane for lane in range(4) if lane not in taken]
                if not free:
                    header = m.request_header(m.READ, tag, rng.getrandbits(51), 1)
                else:
                    size = rng.randrange(2)
                    offset = rng.randrange(64 >> (2 + size)) << (2 + size)
                    addr = rng.getrandbits(49) << 8 | rng.choice(free) << 6 | offset
                    header = m.atomic_header(tag, addr, rng.randrange(10), size, rng.randrange(2))
            elif kind == m.READ_DATA:
                status = rng.choice([m.OK, m.OK, m.OK, m.ADDRESS_ERROR, m.MEMORY_ERROR])
                header = m.read_data_header(tag, status, first, count)
            else:
                header = m.done_header(kind, tag, rng.choice(m.WIRE_STATUSES), rng.getrandbits(64))
            taken |= m.lanes_of(header)
            slots.append(header)
        return m.payload(slots, data)

    def corrupt(self, word, vc):
        """One fault from the list of malformed messages, or random slots."""
        rng = self.rng
        slots = [m.slot_of(word, index) for index in range(4)]
        used = [index for index in range(4) if m.bits(slots[index], 3, 0) != m.EMPTY]
        index = rng.choice(used) if used else 0
        header = slots[index]
        choice = rng.randrange(11)
        if choice == 0:
            header = (header & ~0xF) | rng.choice([5, 6, 7, 11, 12, 13, 14, 15])
        elif choice == 1:
            header = (header & ~0xF) | rng.choice(m.RESPONSES if vc == 0 else m.REQUESTS)
        elif choice == 2:
            slots[0] = 0
        elif choice == 3 and len(used) < 4 and vc == 0:
            # a gap: message after an EMPTY slot
            slots[3] = m.request_header(m.READ, 1, 0, 1)
            index, header = 3, slots[3]
            slots[2] = 0 if len(used) < 3 else slots[2]
            if len(used) == 3:
                slots[1] = 0
        elif choice == 4:
            # a data message that reuses a lane of the first one
            header = m.atomic_header(2, 0x40, 0, 0) if vc == 0 else m.read_data_header(2, m.OK, 0, 4)
            if len(used) < 4:
                index = len(used)
        elif choice == 5 and vc == 0:
            header = m.request_header(m.WRITE_MASKED, 3, 0, 1)
            index = rng.randrange(1, 4)
        elif choice == 6:
            if vc == 0:
                header = m.request_header(rng.choice([m.READ, m.WRITE]), 4, 3, rng.randrange(2, 5))
            else:
                header = m.read_data_header(4, m.OK, 2, rng.randrange(3, 5))
        elif choice == 7 and vc == 0:
            header = m.atomic_header(5, 0x100 | rng.choice([1, 2, 3, 4]), 0, 1)
        elif choice == 8 and vc == 0:
            header = m.atomic_header(5, 0x100, rng.randrange(10, 16), 0)
        elif choice == 9 and vc == 1:
            header = m.done_header(m.WRITE_DONE, rng.randrange(self.num_tags, 2048), m.OK)
        elif choice == 10 and vc == 1:
            header = m.done_header(m.WRITE_DONE, 6, rng.choice([1, 2, 3, 4, 7]))
        else:
            slots = [rng.getrandbits(m.SLOT_W) for _ in range(4)]
        slots[index] = header
        data = m.data_of(word)
        return m.payload(slots, data)

    def random_flit(self, vc, bad_rate):
        word = self.good_flit(vc)
        if self.rng.random() < bad_rate:
            word = self.corrupt(word, vc)
        return word

    def report(self):
        self.dut._log.info("%d cycles, transfers %s, delivered %s, dropped %s", self.cycle, self.transfers,
                           self.delivered, self.dropped)
        self.dut._log.info("faults seen: %s", dict(self.faults))


async def run_traffic(bench, cycles, bad_rate, ready_rate, valid_rate, flush_rate):
    rng = bench.rng
    present = None
    for _ in range(cycles):
        for vc in range(2):
            while len(bench.queue[vc]) < 2:
                bench.queue[vc].append(bench.random_flit(vc, bad_rate))
        if present is None or rng.random() < 0.3:
            if rng.random() < valid_rate:
                vc = rng.randrange(2)
                present = (vc, bench.queue[vc][0])
            else:
                present = None
        ready = [int(rng.random() < ready_rate[vc]) for vc in range(2)]
        flush = int(rng.random() < flush_rate)
        if await bench.step(present, ready, flush):
            bench.queue[present[0]].popleft()
            present = None


@cocotb.test()
async def random_traffic(dut):
    """Random well-formed and malformed flits on both VCs, random consumer
    readies and rare flushes, every output checked each cycle."""
    bench = Bench(dut)
    await bench.start()
    for bad_rate, ready_rate, valid_rate, flush_rate in ((0.0, (0.9, 0.9), 0.9, 0.0), (0.3, (0.5, 0.7), 0.7, 0.01),
                                                         (0.5, (0.2, 0.3), 1.0, 0.02), (0.2, (1.0, 1.0), 1.0, 0.0)):
        await run_traffic(bench, 3000, bad_rate, ready_rate, valid_rate, flush_rate)
    await bench.reset()
    await run_traffic(bench, 1000, 0.3, (0.6, 0.6), 0.8, 0.01)
    bench.report()
    for vc in range(2):
        assert bench.delivered[vc] > 1000, "VC %d delivered only %d messages" % (vc, bench.delivered[vc])
        assert bench.dropped[vc] > 100, "VC %d dropped only %d messages" % (vc, bench.dropped[vc])
    for fault in ("unknown type", "response on VC 0", "request on VC 1", "empty slot 0", "after an empty slot",
                  "lanes overlap", "masked write past slot 0", "lines past the block", "atomic operation",
                  "atomic alignment", "tag", "status"):
        assert bench.faults[fault] > 0, "no malformed message with the fault: %s" % fault


@cocotb.test()
async def one_message_per_cycle(dut):
    """Single-message flits every cycle, then four-message flits, with the
    consumers always ready: a message of each VC leaves every cycle."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    for vc in range(2):
        leaving = []
        for index in range(200):
            kind = m.READ if vc == 0 else m.WRITE_DONE
            header = (m.request_header(kind, index, index, 1) if vc == 0 else m.done_header(kind, index % 32, m.OK))
            assert await bench.step((vc, m.payload([header], rng.getrandbits(m.DATA_W)))), \
                "cycle %d: single-message flit not taken" % bench.cycle
            leaving.append(int((dut.req_valid if vc == 0 else dut.rsp_valid).value))
        assert leaving[1:] == [1] * 199, "VC %d: a message did not leave in some cycle" % vc
        await bench.idle(2)

    # four messages: a flit every fourth cycle, a message every cycle
    taken = []
    for index in range(400):
        headers = [m.request_header(m.READ, slot, slot, 1) for slot in range(4)]
        taken.append(await bench.step((0, m.payload(headers))))
        assert index < 1 or int(dut.req_valid.value), "cycle %d: no message left" % bench.cycle
    assert sum(taken) == 100, "four-message flits taken %d times in 400 cycles" % sum(taken)
    bench.report()


@cocotb.test()
async def ready_held_while_stalled(dut):
    """A consumer that stalls keeps its VC's ready low while more than one
    message is left, and the other VC flows."""
    bench = Bench(dut)
    await bench.start()
    two_reads = m.payload([m.request_header(m.READ, 1, 0, 1), m.request_header(m.READ, 2, 4, 1)])
    assert await bench.step((0, two_reads), ready=(0, 0))
    for _ in range(20):
        await bench.step(None, ready=(0, 1))
        assert int(dut.m_rx_ready.value) == 0b10, "VC 0 ready while two messages wait"
        response = m.payload([m.done_header(m.WRITE_DONE, 3, m.OK)])
        assert await bench.step((1, response), ready=(0, 1)), "VC 1 blocked by a stalled VC 0"
    # first message leaves, then ready rises with the last one's consumer ready
    await bench.step(None, ready=(1, 1))
    await bench.step(None, ready=(0, 1))
    assert int(dut.m_rx_ready.value) & 1 == 0, "VC 0 ready with its last message stalled"
    await bench.step(None, ready=(1, 1))
    assert int(dut.m_rx_ready.value) & 1 == 1, "VC 0 not ready as its last message leaves"
    await bench.idle(3)


@cocotb.test()
async def flush_empties(dut):
    """A flush empties both registers and nothing leaves in its cycle. A
    payload taken in the flush cycle is kept."""
    bench = Bench(dut)
    await bench.start()
    four = m.payload([m.request_header(m.READ, slot, slot, 1) for slot in range(4)])
    responses = m.payload([m.done_header(m.WRITE_DONE, slot, m.OK) for slot in range(4)])
    assert await bench.step((0, four), ready=(0, 0))
    assert await bench.step((1, responses), ready=(0, 0))
    await bench.step(None, ready=(1, 1), flush=1)
    assert int(dut.m_rx_ready.value) == 0b00, "ready with four messages left in the flush cycle"
    await bench.step(None, ready=(0, 0))
    assert int(dut.m_rx_ready.value) == 0b11, "registers not empty after a flush"
    assert await bench.step((0, four), ready=(0, 0))
    await bench.step((1, responses), ready=(1, 1), flush=1)
    await bench.idle(8)
