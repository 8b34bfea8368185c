"""Requester bench: olv_mtl_req alone, with a packer stub, a response driver and the tag reference."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from req_model import (ANSWER_TYPE, BAD_REQUEST, DATA_W, LINK_DOWN, LINK_RESET, LINK_STATUSES, MASK_W, OK,
                       OP_ATOMIC, OP_READ, OP_WRITE, OUTSTANDING, QUARANTINED, STATUS_NAMES, T_ATOMIC_DONE,
                       T_READ_DATA, T_WRITE_DONE, TIMEOUT, ADDRESS_ERROR, MEMORY_ERROR, Request, TagTable,
                       field, lane_bytes, line_span, response_header)

CLOCK_NS = 4

# tags and local ID width of each test build
BUILDS = {"mtl": (256, 10), "mtl_small": (32, 4)}

EVENTS = ("bad_request", "link_down", "timeout", "late", "bad_response", "request", "response")


class Bench:
    """Drives one cycle at a time and judges every handshake at the end of the
    cycle against the tag table. A link response taken by the requester is
    expected on m_rsp in the next cycle, exactly, and every other response is
    judged when it appears."""

    def __init__(self, dut):
        self.dut = dut
        build = os.environ.get("OLV_BUILD", "mtl")
        self.num_tags, self.id_w = BUILDS[build]
        assert len(dut.m_rsp_id) == self.id_w, "build %s has ID_W %d" % (build, len(dut.m_rsp_id))
        self.rng = random.Random(int(os.environ.get("OLV_SEED", "1")))
        self.cycle = 0
        self.tick = 1024
        self.limit = 7
        self.tl_up = 1
        self.enable = 1
        # traffic knobs
        self.offer = True
        self.req_rate = 0.5
        self.bad_rate = 0.1
        self.msg_rate = 0.8
        self.rsp_rate = 0.5
        self.out_rate = 0.8
        self.wrong_rate = 0.05
        self.dup_rate = 0.05
        self.stray_rate = 0.02
        self.answering = True
        self.counts = {name: 0 for name in EVENTS}
        self.seen = {name: 0 for name in EVENTS}
        self.statuses = [0] * 7
        self.clear()

    def clear(self):
        self.tags = TagTable(self.num_tags)
        self.awaiting = {}
        self.free_ids = list(range(1 << self.id_w))
        self.req = None
        self.rsp = None
        self.sent = []
        self.answered = []
        self.expect_link = None
        self.prev_valid = 0
        self.prev_fire = 0
        self.resets_before = []
        self.flush_prev = False
        self.ev_next = {name: 0 for name in EVENTS}
        self.released = False

    async def start(self):
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start()
        await self.reset()

    async def reset(self, cycles=2):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        self.drive_idle()
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        # pulses due after the reset's first edge never come
        for name in EVENTS:
            self.counts[name] -= self.ev_next[name]
        self.clear()
        self.released = True

    def drive_idle(self):
        dut = self.dut
        dut.s_req_valid.value = 0
        dut.s_req_op.value = 0
        dut.s_req_id.value = 0
        dut.s_req_addr.value = 0
        dut.s_req_lines.value = 1
        dut.s_req_ordered.value = 0
        dut.s_req_mask.value = 0
        dut.s_req_data.value = 0
        dut.s_req_amo_op.value = 0
        dut.s_req_amo_size.value = 0
        dut.m_rsp_ready.value = 0
        dut.tl_up.value = 0
        dut.tl_flushed.value = 0
        dut.cfg_enable.value = 0
        dut.cfg_tick.value = self.tick
        dut.cfg_limit.value = self.limit
        dut.msg_ready.value = 0
        dut.rsp_valid.value = 0
        dut.rsp_header.value = 0
        dut.rsp_data.value = 0

    # timeout figures with 0 acting as 1
    def tick_cycles(self):
        return max(self.tick, 1)

    def limit_ticks(self):
        return max(self.limit, 1)

    def shortest_timeout(self):
        return (self.limit_ticks() - 1) * self.tick_cycles()

    # requests
    def new_request(self, bad=None):
        rng = self.rng
        ident = self.free_ids.pop(rng.randrange(len(self.free_ids)))
        if bad is None:
            bad = rng.random() < self.bad_rate
        op = rng.choice([OP_READ, OP_READ, OP_WRITE, OP_WRITE, OP_WRITE, OP_ATOMIC])
        block = rng.getrandbits(49) << 8
        first = rng.randrange(4)
        lines = rng.randrange(1, 5 - first)
        addr = block | (first << 6)
        mask = 0
        amo_op = rng.randrange(10)
        amo_size = rng.randrange(2)
        if op == OP_WRITE:
            _, lanes = line_span(addr, lines)
            full = lane_bytes(lanes)
            mask = full if rng.random() < 0.5 else rng.getrandbits(MASK_W) & full
        if op == OP_ATOMIC:
            addr = block | (first << 6) | (rng.randrange(8 if amo_size else 16) << (3 if amo_size else 2))
        if bad:
            kind = rng.randrange(7)
            if kind == 0:
                op = 3
            elif kind == 1 and op != OP_ATOMIC:
                addr |= rng.randrange(1, 64)
            elif kind == 2 and op != OP_ATOMIC:
                lines = rng.choice([0, 5, 6, 7])
            elif kind == 3 and op != OP_ATOMIC:
                addr = block | (rng.randrange(1, 4) << 6)
                lines = 4
            elif kind == 4 and op == OP_WRITE:
                _, lanes = line_span(addr, lines)
                outside = ((1 << MASK_W) - 1) & ~lane_bytes(lanes)
                mask |= 1 << rng.choice([bit for bit in range(MASK_W) if outside >> bit & 1] or [0])
            elif op == OP_ATOMIC:
                if rng.random() < 0.5:
                    amo_op = rng.randrange(10, 16)
                else:
                    addr |= rng.randrange(1, 8 if amo_size else 4)
            else:
                op = 3
        request = Request(op, ident, addr, lines, rng.randrange(2), mask, rng.getrandbits(DATA_W), amo_op, amo_size)
        request.presented = self.cycle
        return request

    def drive_request(self):
        dut = self.dut
        request = self.req
        if request is None:
            dut.s_req_valid.value = 0
            return
        dut.s_req_valid.value = 1
        dut.s_req_op.value = request.op
        dut.s_req_id.value = request.ident
        dut.s_req_addr.value = request.addr
        dut.s_req_lines.value = request.lines
        dut.s_req_ordered.value = request.ordered
        dut.s_req_mask.value = request.mask
        dut.s_req_data.value = request.data
        dut.s_req_amo_op.value = request.amo_op
        dut.s_req_amo_size.value = request.amo_size

    # responses from the peer
    def random_status(self):
        return self.rng.choice([OK, OK, OK, OK, ADDRESS_ERROR, MEMORY_ERROR])

    def new_response(self):
        rng = self.rng
        roll = rng.random()
        if roll < self.stray_rate or not (self.sent or self.answered):
            tag = rng.randrange(self.num_tags)
            kind = rng.choice([T_READ_DATA, T_WRITE_DONE, T_ATOMIC_DONE])
            record = None
        elif (roll < self.stray_rate + self.dup_rate and self.answered) or not self.sent:
            record = rng.choice(self.answered)
            tag, kind = record[0], ANSWER_TYPE[record[1].op]
            record = None
        else:
            record = rng.choice(self.sent)
            tag, kind = record[0], ANSWER_TYPE[record[1].op]
            if rng.random() < self.wrong_rate:
                kind = rng.choice([other for other in (T_READ_DATA, T_WRITE_DONE, T_ATOMIC_DONE) if other != kind])
        status = self.random_status()
        first = rng.randrange(4)
        header = response_header(kind, tag, status, first, rng.randrange(1, 5 - first), rng.getrandbits(64))
        return {"tag": tag, "kind": kind, "status": status, "header": header, "data": rng.getrandbits(DATA_W),
                "record": record}

    def drive_response(self):
        dut = self.dut
        if self.rsp is None:
            dut.rsp_valid.value = 0
            return
        dut.rsp_valid.value = 1
        dut.rsp_header.value = self.rsp["header"]
        dut.rsp_data.value = self.rsp["data"]

    # one cycle
    async def step(self, flush=0):
        dut = self.dut
        rng = self.rng
        # the first cycle out of reset starts at the edge that released it
        if self.released:
            self.released = False
        else:
            await FallingEdge(dut.clk)
        if self.req is None and self.offer and self.free_ids and rng.random() < self.req_rate:
            self.req = self.new_request()
        self.drive_request()
        if self.rsp is None and self.answering and rng.random() < self.rsp_rate:
            self.rsp = self.new_response()
        self.drive_response()
        msg_ready = int(rng.random() < self.msg_rate)
        out_ready = int(rng.random() < self.out_rate)
        up = self.tl_up and not flush
        dut.msg_ready.value = msg_ready
        dut.m_rsp_ready.value = out_ready
        dut.tl_up.value = up
        dut.tl_flushed.value = flush
        dut.cfg_enable.value = self.enable
        dut.cfg_tick.value = self.tick
        dut.cfg_limit.value = self.limit
        await ReadOnly()
        label = "cycle %d" % self.cycle

        # events of the last cycle, and a TIMEOUT's with its first cycle on m_rsp
        for name in EVENTS:
            if name == "timeout":
                continue
            pulse = int(getattr(dut, "ev_" + name).value)
            self.seen[name] += pulse
            want = self.ev_next[name]
            assert pulse == want, "%s: ev_%s %d, expected %d" % (label, name, pulse, want)
        self.ev_next = {name: 0 for name in EVENTS}

        # a response loaded into the register at the last edge
        valid = int(dut.m_rsp_valid.value)
        fresh = valid and (not self.prev_valid or self.prev_fire)
        if fresh:
            self.judge_response(label, int(dut.m_rsp_id.value), int(dut.m_rsp_status.value),
                                int(dut.m_rsp_data.value))
        else:
            assert self.expect_link is None, "%s: a link response taken last cycle is not on m_rsp" % label
        timeout_load = int(fresh and int(dut.m_rsp_status.value) == TIMEOUT)
        pulse = int(dut.ev_timeout.value)
        self.seen["timeout"] += pulse
        self.counts["timeout"] += timeout_load
        assert pulse == timeout_load, "%s: ev_timeout %d with a new TIMEOUT response %d" % (label, pulse, timeout_load)
        resets_now = self.tags.pending_resets()
        assert int(dut.busy.value) == int(self.tags.busy()), "%s: busy %d, tags %s" % (
            label, int(dut.busy.value), self.tags.busy())

        # request at s_req
        request = self.req
        ready = int(dut.s_req_ready.value)
        msg_valid = int(dut.msg_valid.value)
        msg_fire = msg_valid and msg_ready
        taken_tag = None
        if request is not None:
            bad = request.bad()
            down = not up or not self.enable
            free_tag = self.tags.lowest_free()
            early = self.cycle - request.presented < self.shortest_timeout()
            if bad or down or free_tag is None or flush:
                assert not msg_valid, "%s: msg_valid for a request that can't be sent" % label
            elif early:
                assert msg_valid, "%s: no msg_valid for a request that can be sent" % label
                assert ready == msg_ready, "%s: s_req_ready %d with msg_ready %d" % (label, ready, msg_ready)
            if ready:
                if bad:
                    request.expect = BAD_REQUEST
                    self.expect_event("bad_request")
                elif down:
                    request.expect = LINK_DOWN
                    self.expect_event("link_down")
                elif msg_fire:
                    taken_tag = self.check_message(label, request, free_tag)
                    request.expect = OUTSTANDING
                    self.expect_event("request")
                else:
                    assert not early, "%s: request answered locally after %d cycles" % (
                        label, self.cycle - request.presented)
                    request.expect = TIMEOUT
                request.accepted = self.cycle
                self.awaiting[request.ident] = request
                self.req = None
        else:
            assert not msg_valid, "%s: msg_valid with no request" % label

        # response from the link
        if self.rsp is not None:
            rsp = self.rsp
            outcome = self.tags.outcome(rsp["tag"], rsp["kind"])
            rsp_ready = int(dut.rsp_ready.value)
            if flush:
                assert not rsp_ready, "%s: response taken in the cycle of a flush" % label
            elif outcome != "deliver":
                assert rsp_ready, "%s: a %s response was not dropped at once" % (label, outcome)
            if rsp_ready:
                self.take_response(rsp, outcome)
                self.rsp = None
        if valid and int(dut.m_rsp_ready.value):
            self.prev_fire = 1
        else:
            self.prev_fire = 0
        self.prev_valid = valid

        # state for the next cycle
        if taken_tag is not None:
            self.tags.take(taken_tag, request)
            request.tag = taken_tag
            self.sent.append((taken_tag, request))
        if flush:
            self.tags.flush()
            self.answered += self.sent
            self.sent = []
            self.rsp = None
        self.answered = self.answered[-64:]
        self.resets_before = resets_now
        self.flush_prev = bool(flush)
        self.cycle += 1

    def check_message(self, label, request, free_tag):
        dut = self.dut
        header = int(dut.msg_header.value)
        tag = field(header, 14, 4)
        assert tag == free_tag, "%s: request took tag %d, lowest free is %d" % (label, tag, free_tag)
        want = request.header(tag)
        assert header == want, "%s: header %026x, expected %026x" % (label, header, want)
        lanes = int(dut.msg_lanes.value)
        assert lanes == request.lanes(), "%s: msg_lanes %x, expected %x" % (label, lanes, request.lanes())
        masked = int(dut.msg_masked.value)
        assert masked == int(request.masked()), "%s: msg_masked %d" % (label, masked)
        if masked:
            assert int(dut.msg_mask.value) == request.mask, "%s: msg_mask differs" % label
        assert int(dut.msg_data.value) == request.data, "%s: msg_data differs" % label
        return tag

    def take_response(self, rsp, outcome):
        """A wrong type leaves the record for its right answer. A record
        whose tag has moved on is stale, so it goes to the duplicates."""
        tag = rsp["tag"]
        record = rsp["record"]
        stale = record is not None and self.tags.request[tag] is not record[1]
        if outcome == "deliver":
            request = self.tags.request[tag]
            self.expect_link = (request, rsp)
            self.tags.free(tag)
            self.expect_event("response")
        elif outcome == "late":
            self.tags.free(tag)
            self.expect_event("late")
        else:
            self.expect_event("bad_response")
        if record is not None and (outcome != "bad" or stale):
            self.sent = [other for other in self.sent if other is not record]
            self.answered.append(record)

    def judge_response(self, label, ident, status, data):
        assert ident in self.awaiting, "%s: response for ID %d, which awaits none" % (label, ident)
        request = self.awaiting.pop(ident)
        self.free_ids.append(ident)
        assert 0 <= status <= 6, "%s: status %d" % (label, status)
        self.statuses[status] += 1
        name = STATUS_NAMES[status]
        if self.expect_link is not None:
            wanted, rsp = self.expect_link
            self.expect_link = None
            assert request is wanted, "%s: link response went to ID %d, expected ID %d" % (
                label, ident, wanted.ident)
            assert status == rsp["status"], "%s: status %s, peer sent %s" % (label, name, STATUS_NAMES[rsp["status"]])
            if status == OK and rsp["kind"] == T_READ_DATA:
                assert data == rsp["data"], "%s: READ_DATA data differs" % label
            if status == OK and rsp["kind"] == T_ATOMIC_DONE:
                old = field(rsp["header"], 81, 18)
                assert data == old, "%s: old value %x, expected %x" % (label, data, old)
            return
        assert status not in LINK_STATUSES, "%s: link status %s with no link response taken" % (label, name)
        if request.expect != OUTSTANDING:
            assert status == request.expect, "%s: ID %d answered %s, expected %s" % (
                label, ident, name, STATUS_NAMES[request.expect])
            return
        tag = request.tag
        assert self.tags.request[tag] is request, "%s: ID %d answered after its tag moved on" % (label, ident)
        if status == LINK_RESET:
            assert self.tags.reset_pending[tag] and self.resets_before, \
                "%s: LINK_RESET for tag %d with none pending" % (label, tag)
            assert tag == min(self.resets_before), "%s: LINK_RESET for tag %d before tag %d" % (
                label, tag, min(self.resets_before))
            self.tags.free(tag)
        elif status == TIMEOUT:
            assert not self.resets_before, "%s: TIMEOUT ahead of a pending LINK_RESET" % label
            waited = self.cycle - request.accepted
            assert waited > self.shortest_timeout(), "%s: tag %d timed out after %d cycles" % (label, tag, waited)
            if self.tags.reset_pending[tag]:
                assert self.flush_prev, "%s: TIMEOUT for tag %d with LINK_RESET pending" % (label, tag)
                self.tags.free(tag)
            else:
                assert self.tags.state[tag] == OUTSTANDING
                self.tags.state[tag] = QUARANTINED
        else:
            raise AssertionError("%s: ID %d answered %s" % (label, ident, name))

    # phases
    async def run(self, cycles, flush_rate=0.0, down_rate=0.0):
        rng = self.rng
        down_left = 0
        for _ in range(cycles):
            flush = 0
            if down_left:
                down_left -= 1
                if not down_left:
                    self.tl_up = 1
                    self.enable = 1
            elif rng.random() < flush_rate:
                flush = 1
                self.tl_up = 0
                down_left = rng.randrange(1, 20)
            elif rng.random() < down_rate:
                if rng.random() < 0.5:
                    self.tl_up = 0
                else:
                    self.enable = 0
                down_left = rng.randrange(1, 20)
            await self.step(flush=flush)
        self.tl_up = 1
        self.enable = 1

    async def drain(self, limit=None):
        """No new requests, every request answered, then late responses or a
        flush until every tag is free."""
        self.offer = False
        self.answering = True
        self.stray_rate = self.dup_rate = self.wrong_rate = 0.0
        self.rsp_rate = 1.0
        self.out_rate = 1.0
        self.msg_rate = 1.0
        limit = limit or 40 * self.num_tags + 8 * self.limit_ticks() * self.tick_cycles()
        for _ in range(limit):
            if self.req is None and not self.awaiting and not self.sent and self.rsp is None:
                break
            await self.step()
        else:
            raise AssertionError("not drained in %d cycles: %d awaiting, %d sent" % (
                limit, len(self.awaiting), len(self.sent)))
        self.answering = False
        if self.tags.busy():
            await self.step(flush=1)
        for _ in range(2 * self.num_tags + 8):
            if not self.awaiting and not self.tags.busy():
                break
            await self.step()
        assert not self.awaiting, "%d requests unanswered after the flush" % len(self.awaiting)
        await self.step()
        await self.step()
        assert int(self.dut.busy.value) == 0, "busy with every tag free"
        for name in EVENTS:
            assert self.seen[name] == self.counts[name], "ev_%s pulsed %d times, expected %d" % (
                name, self.seen[name], self.counts[name])
        self.offer = True
        self.answering = True

    def expect_event(self, name):
        self.ev_next[name] = 1
        self.counts[name] += 1


async def new_bench(dut):
    bench = Bench(dut)
    await bench.start()
    bench.tl_up = 1
    bench.enable = 1
    return bench


@cocotb.test()
async def test_latency(dut):
    """On an idle port: a message in the accept cycle, a local answer on m_rsp in the next cycle, and a link
    response on m_rsp in the cycle after the requester takes it."""
    bench = await new_bench(dut)
    bench.offer = False
    bench.answering = False
    bench.msg_rate = 1.0
    bench.out_rate = 1.0
    for bad in (True, False, False, False):
        await bench.step()
        bench.req = bench.new_request(bad=bad)
        await bench.step()
        assert int(dut.s_req_ready.value), "request not accepted in its first cycle"
        assert bench.req is None
        if bad:
            await bench.step()
            assert int(dut.m_rsp_valid.value), "local answer not on m_rsp in the next cycle"
            assert bench.statuses[BAD_REQUEST] == 1
    # a request while requests are disabled
    bench.enable = 0
    bench.req = bench.new_request(bad=False)
    await bench.step()
    assert int(dut.s_req_ready.value), "LINK_DOWN answer not accepted at once"
    await bench.step()
    assert int(dut.m_rsp_valid.value) and int(dut.m_rsp_status.value) == LINK_DOWN
    bench.enable = 1
    # answer the three sent requests one at a time
    assert len(bench.sent) == 3
    for _ in range(3):
        bench.rsp = bench.new_response()
        await bench.step()
        assert int(dut.rsp_ready.value), "deliverable response not taken on an idle port"
        await bench.step()
        assert int(dut.m_rsp_valid.value), "link response not on m_rsp in the next cycle"
    await bench.drain()


@cocotb.test()
async def test_random_traffic(dut):
    """Good and bad requests, packer and m_rsp backpressure, responses in random order with wrong types,
    duplicates and strays, short timeouts, link-down spans and flushes in mid-traffic."""
    bench = await new_bench(dut)
    rng = bench.rng
    for phase in range(12):
        bench.tick = rng.choice([0, 1, 2, 3, 5, 8, 16, 64])
        bench.limit = rng.choice([0, 1, 2, 3, 7])
        bench.req_rate = rng.choice([0.3, 0.7, 1.0])
        bench.bad_rate = rng.choice([0.0, 0.1, 0.3])
        bench.msg_rate = rng.choice([0.3, 0.8, 1.0])
        bench.rsp_rate = rng.choice([0.1, 0.5, 0.9])
        bench.out_rate = rng.choice([0.2, 0.7, 1.0])
        bench.wrong_rate = rng.choice([0.0, 0.05, 0.2])
        bench.dup_rate = rng.choice([0.0, 0.05, 0.2])
        bench.stray_rate = rng.choice([0.0, 0.02, 0.1])
        if phase % 3 == 0:
            flush_rate, down_rate = 0.01, 0.002
        else:
            flush_rate, down_rate = rng.choice([0.0, 0.002, 0.01]), rng.choice([0.0, 0.002])
        await bench.run(1500, flush_rate=flush_rate, down_rate=down_rate)
        await bench.drain()
    dut._log.info("%d cycles, statuses %s, events %s", bench.cycle,
                  dict(zip(["OK", "BAD_REQ", "DOWN", "TIMEOUT", "RESET", "ADDR", "MEM"], bench.statuses)),
                  bench.seen)
    for status in range(7):
        assert bench.statuses[status] > 0, "no %s response in the run" % STATUS_NAMES[status]
    for name in EVENTS:
        assert bench.seen[name] > 0, "ev_%s never pulsed" % name


@cocotb.test()
async def test_tags_exhausted(dut):
    """No response from the peer: every tag times out and is quarantined, later requests wait for a tag
    and are answered TIMEOUT at s_req, and late responses free the tags for reuse, lowest first."""
    bench = await new_bench(dut)
    bench.tick = 1
    bench.limit = 1
    bench.answering = False
    bench.bad_rate = 0.0
    bench.req_rate = 1.0
    bench.msg_rate = 1.0
    bench.out_rate = 1.0
    waited = 0
    for _ in range(6 * bench.num_tags + 50):
        await bench.step()
        if bench.tags.lowest_free() is None and bench.req is not None:
            waited += 1
    assert all(state == QUARANTINED for state in bench.tags.state), "not every tag quarantined"
    assert bench.statuses[TIMEOUT] > bench.num_tags, "no TIMEOUT answered at s_req"
    assert waited > 0
    # late responses free the tags
    bench.offer = False
    bench.tick = 1000
    bench.answering = True
    bench.rsp_rate = 1.0
    for _ in range(4 * bench.num_tags):
        if not bench.sent and bench.rsp is None:
            break
        await bench.step()
    assert not bench.tags.busy(), "late responses left tags taken"
    assert bench.counts["late"] == bench.num_tags
    await bench.drain()


@cocotb.test()
async def test_flush_bound(dut):
    """Every tag outstanding, then a flush: every LINK_RESET is on m_rsp within 2 x NUM_TAGS + 4 cycles,
    lowest tag first."""
    bench = await new_bench(dut)
    bench.tick = 1000
    bench.answering = False
    bench.bad_rate = 0.0
    bench.req_rate = 1.0
    bench.msg_rate = 1.0
    bench.out_rate = 1.0
    issued = min(bench.num_tags, (1 << bench.id_w) - 1)
    for _ in range(4 * bench.num_tags):
        if len(bench.sent) >= issued:
            break
        await bench.step()
    bench.offer = False
    await bench.step()
    outstanding = sum(state == OUTSTANDING for state in bench.tags.state)
    assert outstanding >= issued, "only %d tags outstanding" % outstanding
    await bench.step(flush=1)
    start = bench.cycle
    resets = bench.statuses[LINK_RESET]
    while bench.statuses[LINK_RESET] - resets < outstanding:
        assert bench.cycle - start <= 2 * bench.num_tags + 4, "LINK_RESETs not done in 2 x NUM_TAGS + 4 cycles"
        await bench.step()
    assert bench.statuses[LINK_RESET] - resets == outstanding
    await bench.drain()


@cocotb.test()
async def test_reset_midtraffic(dut):
    """A reset in mid-traffic leaves every tag free and m_rsp empty, and a request is taken in the first
    cycle after it."""
    bench = await new_bench(dut)
    bench.tick = 3
    bench.limit = 2
    for _ in range(4):
        await bench.run(bench.rng.randrange(50, 400), flush_rate=0.005)
        await bench.reset(bench.rng.randrange(1, 4))
        bench.out_rate = 1.0
        bench.msg_rate = 1.0
        bench.req = bench.new_request(bad=False)
        await bench.step()
        assert int(dut.s_req_ready.value), "request not taken in the first cycle after reset"
        assert bench.req is None
        await bench.drain()


@cocotb.test()
async def test_limit_zero(dut):
    """TIMEOUT.LIMIT 0 acts as 1: a request waiting at s_req is answered TIMEOUT in the cycle after the first
    tick of its wait, and an outstanding tag's TIMEOUT is on m_rsp two cycles after the first tick past its
    accept cycle, the same as with LIMIT 1, at every phase of the tick."""
    bench = await new_bench(dut)
    bench.offer = False
    bench.answering = False
    bench.out_rate = 1.0
    for tick in (6, 1):
        for limit in (0, 1):
            bench.tick = tick
            bench.limit = limit
            await bench.reset()
            release = bench.cycle
            period = bench.tick_cycles()
            label = "TICK %d, LIMIT %d" % (tick, limit)

            # ticks come every TICK cycles, the first TICK cycles after reset
            def first_tick(cycle):
                return release + max(1, -(-(cycle - release) // period)) * period

            async def to_phase(phase):
                while (bench.cycle - release) % period != phase:
                    await bench.step()

            # a good request held at s_req by the packer
            bench.msg_rate = 0.0
            for phase in range(period):
                await to_phase(phase)
                request = bench.req = bench.new_request(bad=False)
                timeouts = bench.statuses[TIMEOUT]
                for _ in range(2 * period + 4):
                    await bench.step()
                    if bench.req is None:
                        break
                assert request.accepted is not None, "%s: request at s_req never answered" % label
                expected = first_tick(request.presented) + 1
                assert request.accepted == expected, \
                    "%s: request presented in cycle %d answered in cycle %d, expected %d" % (
                        label, request.presented, request.accepted, expected)
                await bench.step()
                assert bench.statuses[TIMEOUT] == timeouts + 1, "%s: no TIMEOUT on m_rsp after the wait" % label

            # a request sent at once, whose tag is never answered
            bench.msg_rate = 1.0
            for phase in range(period):
                await to_phase(phase)
                request = bench.req = bench.new_request(bad=False)
                await bench.step()
                assert request.accepted == request.presented and request.tag is not None, \
                    "%s: request not sent in its first cycle" % label
                timeouts = bench.statuses[TIMEOUT]
                for _ in range(2 * period + 6):
                    await bench.step()
                    if bench.statuses[TIMEOUT] > timeouts:
                        break
                assert bench.statuses[TIMEOUT] == timeouts + 1, "%s: tag %d never timed out" % (label, request.tag)
                # pending after the tick that brings the age to LIMIT, loaded into the empty register then
                expected = first_tick(request.accepted + 1) + 2
                seen = bench.cycle - 1
                assert seen == expected, "%s: tag %d taken in cycle %d timed out on m_rsp in cycle %d, expected %d" % (
                    label, request.tag, request.accepted, seen, expected)
            assert all(state != OUTSTANDING for state in bench.tags.state)
            await bench.drain()
            bench.offer = False
            bench.answering = False
