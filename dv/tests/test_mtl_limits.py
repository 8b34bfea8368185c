"""Olivares-MTL at its limits: every tag outstanding, a full completer table, one VC without credit."""

import os

import cocotb

from mtl_bench import BUILDS, Bench
from mtl_flit import OK, TIMEOUT, VC_REQ, VC_RSP, CheckError, byte_mask_of_lines, lanes_of
from mtl_model import REG_STATUS, REG_TIMEOUT

# a latency no test waits for; released accesses get a new due cycle
HOLD = 10 ** 6


async def make_bench(dut, variant, credits=None):
    bench = Bench(dut, variant=variant)
    if credits:
        bench.link.set_credits(credits(bench) if callable(credits) else credits)
    await bench.start()
    await bench.bring_up()
    return bench


def quiet(bench):
    for port in bench.ports:
        port.side.stall_probability = 0.0
        port.side.gap_probability = 0.0
        port.memory.error_rate = 0.0
        port.memory.long_rate = 0.0
        port.memory.ready_probability = 1.0
        port.memory.latency = (2, 6)
        port.agent.response_ready = 1.0
        port.agent.stall_rate = 0.0
        # a stall drawn during bring-up would otherwise run on
        port.agent.stall = 0


def hold(memory):
    memory.latency = (HOLD, HOLD)
    memory.long_rate = 0.0


def release(bench, memory, accesses=None, latency=(2, 6)):
    memory.latency = latency
    for access in list(accesses if accesses is not None else memory.outstanding.values()):
        access.due = bench.cycle


def read_request(port, block, first=0, lines=1, ordered=0):
    request = port.agent.make("read", block=block, take_id=False)
    request.addr = block << 8 | first << 6
    request.lines = lines
    request.ordered = ordered
    return request


def write_request(port, block, first=0, lines=1, ordered=0):
    request = port.agent.make("write", block=block, take_id=False)
    request.addr = block << 8 | first << 6
    request.lines = lines
    request.mask = byte_mask_of_lines(lanes_of(first, lines))
    request.ordered = ordered
    return request


async def expect_status(bench, request, status, limit, what):
    await bench.wait_until(lambda: request.status is not None, limit, what)
    if request.status != status:
        raise CheckError("%s: %r ended with status %d, expected %d" % (what, request, request.status, status))


# tags

async def tag_exhaustion(dut):
    """Every tag held by a read at the peer's memory: the next request waits, then times out at s_req.

    A freed tag is taken by the waiting request. With the timeout then
    shortened, every outstanding tag times out and stays quarantined, so
    the next request still finds no tag and is answered TIMEOUT at s_req.
    The late responses free the tags again.
    """
    bench = await make_bench(dut, 1, credits=lambda bench: [bench.num_tags + 8, 8])
    quiet(bench)
    a, b = bench.a, bench.b
    hold(b.memory)
    tags = bench.num_tags
    blocks = a.layout.hot[:3]

    requests = [read_request(a, blocks[index % 3], first=index % 4) for index in range(tags)]
    for request in requests:
        a.agent.send(request)
    await bench.wait_until(lambda: all(request.tag is not None for request in requests), 4 * tags + 300,
                           "a message for every tag")
    if sorted(request.tag for request in requests) != list(range(tags)):
        raise CheckError("tags of the first %d requests are not 0 to %d" % (tags, tags - 1))

    # one more waits while no tag is free
    extra = read_request(a, blocks[0], first=1)
    a.agent.send(extra)
    await bench.cycles(200)
    if extra.accepted is not None:
        raise CheckError("%r accepted with every tag outstanding" % extra)
    status = await bench.read(a, REG_STATUS)
    if not status >> 2 & 1:
        raise CheckError("STATUS.REQ_BUSY clear with every tag outstanding: 0x%x" % status)

    # free one tag: the waiting request takes it
    await bench.wait_until(lambda: len(b.memory.outstanding) == min(tags, bench.cpl_depth), 200,
                           "the peer's memory holding a full table")
    freed = next(iter(b.memory.outstanding.values()))
    victim = freed.request
    release(bench, b.memory, [freed], latency=(HOLD, HOLD))
    await expect_status(bench, victim, OK, 100, "response to the released read")
    await bench.wait_until(lambda: extra.tag is not None, 20, "the waiting request sent on the freed tag")
    if extra.tag != victim.tag:
        raise CheckError("the waiting request took tag %d, the only free tag was %d" % (extra.tag, victim.tag))
    if extra.accepted > victim.done + 2:
        raise CheckError("the waiting request was accepted %d cycles after the tag's response was taken"
                         % (extra.accepted - victim.done))

    # every tag busy again; a short timeout quarantines them all
    tick, limit = 64, 2
    await bench.write(a, REG_TIMEOUT, tick | limit << 16)
    waiting = read_request(a, blocks[1], first=2)
    a.agent.send(waiting)
    await expect_status(bench, waiting, TIMEOUT, 2 * tags + limit * tick + 100, "TIMEOUT of the waiting request")
    waited = waiting.accepted - waiting.presented
    if waiting.tag is not None:
        raise CheckError("%r timed out at s_req but was sent with tag %d" % (waiting, waiting.tag))
    if not (limit - 1) * tick < waited <= limit * tick + 1:
        raise CheckError("the request at s_req was answered after %d cycles, expected more than %d and at most %d"
                         % (waited, (limit - 1) * tick, limit * tick))
    outstanding = [request for request in requests + [extra] if request is not victim]
    await bench.wait_until(lambda: all(request.status is not None for request in outstanding), 3 * tags + 200,
                           "TIMEOUT of every outstanding tag")
    if any(request.status != TIMEOUT for request in outstanding):
        raise CheckError("outstanding requests ended %s, expected TIMEOUT only"
                         % sorted({request.status for request in outstanding}))

    # late responses free the tags
    release(bench, b.memory)
    state = bench.model.port("A")
    await bench.wait_until(lambda: state.counts["LATE_RESPONSE"] == len(outstanding), 6 * tags + 400,
                           "a late response for every quarantined tag")
    await bench.cycles(20)
    after = read_request(a, blocks[2], first=3)
    a.agent.send(after)
    await expect_status(bench, after, OK, 200, "request after the late responses")
    if after.tag != 0:
        raise CheckError("first request after every tag was freed took tag %d, expected 0" % after.tag)
    await bench.write(a, REG_TIMEOUT, bench.settings["tick"] | bench.settings["ticks"] << 16)
    await bench.drain()
    bench.final_checks()
    await bench.check_counters()


# Reaching NUM_TAGS needs an ID per request, as the reference model tells
# requests apart by ID, so the test is only built where ID_W allows it.
_tags, _id_w, _ = BUILDS[os.environ.get("OLV_BUILD", "mtl")]
if 1 << _id_w >= _tags:
    tag_exhaustion = cocotb.test()(tag_exhaustion)


# completer

@cocotb.test()
async def completer_table_full(dut):
    """CPL_DEPTH requests held at the peer's memory: the next waits, then issues the cycle after an entry frees."""
    bench = await make_bench(dut, 2)
    quiet(bench)
    a, b = bench.a, bench.b
    hold(b.memory)
    depth = bench.cpl_depth
    hot = a.layout.hot

    held = [read_request(a, hot[1 + index % 2], first=index % 4) for index in range(depth)]
    extra = write_request(a, hot[0], first=2)
    for request in held + [extra]:
        a.agent.send(request)
    await bench.wait_until(lambda: extra.sent is not None and len(b.memory.outstanding) == depth,
                           8 * depth + 300, "a full completer table")
    await bench.cycles(100)
    if extra.access is not None or len(b.memory.outstanding) != depth:
        raise CheckError("%d requests at memory with %d entries, %r at memory: %s"
                         % (len(b.memory.outstanding), depth, extra, extra.access))
    status = await bench.read(b, REG_STATUS)
    if not status >> 3 & 1:
        raise CheckError("STATUS.CPL_BUSY clear with every entry at memory: 0x%x" % status)

    freed = sorted(b.memory.outstanding.values(), key=lambda access: access.taken)[depth // 2]
    release(bench, b.memory, [freed], latency=(HOLD, HOLD))
    await bench.wait_until(lambda: extra.access is not None, 50, "issue of the waiting request")
    if freed.retired is None or extra.access.taken != freed.retired + 1:
        raise CheckError("entry %d freed at cycle %s, the waiting request issued at cycle %d"
                         % (freed.tag, freed.retired, extra.access.taken))
    if extra.access.tag != freed.tag:
        raise CheckError("the waiting request issued on entry %d, the only free entry was %d"
                         % (extra.access.tag, freed.tag))

    release(bench, b.memory)
    for request in held + [extra]:
        await expect_status(bench, request, OK, 400, "response after the table drained")
    await bench.drain()
    bench.final_checks()
    await bench.check_counters()


# credits

class CreditHold:
    """Keeps the credits of one VC from coming back to the given senders, as a full receive buffer would.

    Credits already counted are left alone, so tx_credit falls only as
    payloads are sent.
    """

    def __init__(self, bench, vc, sides):
        self.bench = bench
        self.vc = vc
        self.sides = sides
        self.until = None
        self.empty_since = {}
        bench.hooks.append(self.hook)

    def hook(self, cycle):
        if self.until is None:
            return
        for side in self.sides:
            side.returns = [(max(due, self.until) if vc == self.vc else due, vc) for due, vc in side.returns]
            if not side.credits[self.vc]:
                self.empty_since.setdefault(side.name, cycle)

    def start(self, cycles):
        self.until = self.bench.cycle + cycles
        self.empty_since = {}
        self.hook(self.bench.cycle)

    def stop(self):
        self.until = None


class Traffic:
    """Per port, the flits sent on each VC and the OK responses delivered, with their cycles."""

    def __init__(self, bench):
        self.bench = bench
        self.flits = {port.name: [] for port in bench.ports}
        self.delivered = {port.name: [] for port in bench.ports}
        for port in bench.ports:
            port.listeners.append(self.listener(port.name))

    def listener(self, name):
        def seen(kind, cycle, first, second):
            if kind == "tx":
                self.flits[name].append((cycle, first, any(message.lanes for message in second)))
            elif kind == "rsp" and second == OK:
                self.delivered[name].append(cycle)
        return seen

    def sent(self, name, vc, start, end, data=False):
        return sum(1 for cycle, each, lanes in self.flits[name] if each == vc and start <= cycle < end
                   and (lanes or not data))

    def answered(self, name, start, end):
        return sum(1 for cycle in self.delivered[name] if start <= cycle < end)


async def starved_bench(dut, variant):
    bench = await make_bench(dut, variant, credits=[4, 4])
    quiet(bench)
    for port in bench.ports:
        port.memory.latency = (30, 120)
        port.layout.outside_rate = 0.0
        port.agent.mix = {"read": 45, "write": 25, "masked": 10, "atomic": 20}
        port.agent.ordered_rate = 0.0
        port.agent.set_rate(0.7)
    return bench


async def finish(bench, problems):
    if problems:
        raise CheckError("; ".join(problems))
    await bench.drain()
    bench.final_checks()
    await bench.check_counters()


@cocotb.test()
async def requests_starved(dut):
    """No VC 0 credit comes back to either port for a while: responses on VC 1 still flow both ways.

    Counted from the cycle a port's last VC 0 credit is used, each port must
    still send READ_DATA flits for the peer's reads and deliver responses
    to its own requests sent before then.
    """
    bench = await starved_bench(dut, 3)
    traffic = Traffic(bench)
    credit_hold = CreditHold(bench, VC_REQ, bench.link.sides)
    await bench.cycles(200)
    window = 400
    credit_hold.start(window)
    end = bench.cycle + window
    await bench.cycles(window)
    credit_hold.stop()

    problems = []
    for port in bench.ports:
        name = port.name
        since = credit_hold.empty_since.get(name)
        if since is None:
            problems.append("port %s never ran out of VC 0 credit" % name)
            continue
        late = traffic.sent(name, VC_REQ, since + 1, end)
        data = traffic.sent(name, VC_RSP, since + 1, end, data=True)
        answered = traffic.answered(name, since + 1, end)
        bench.log.info("port %s without VC 0 credit from cycle %d: %d VC 0 flits, %d READ_DATA flits, %d responses",
                       name, since, late, data, answered)
        if late:
            problems.append("port %s sent %d VC 0 flits without credit" % (name, late))
        if not data or not answered:
            problems.append("port %s without VC 0 credit: %d READ_DATA flits sent, %d responses delivered"
                            % (name, data, answered))
    await finish(bench, problems)


@cocotb.test()
async def responses_starved(dut):
    """No VC 1 credit comes back to A for a while: A's requests still leave on VC 0 and reach B's memory."""
    bench = await starved_bench(dut, 4)
    a, b = bench.a, bench.b
    traffic = Traffic(bench)
    credit_hold = CreditHold(bench, VC_RSP, [a.side])
    await bench.cycles(200)
    window = 400
    credit_hold.start(window)
    end = bench.cycle + window
    taken = []

    def count_taken(cycle):
        if b.memory.last_taken == cycle:
            taken.append(cycle)

    bench.hooks.append(count_taken)
    await bench.cycles(window)
    credit_hold.stop()
    bench.hooks.remove(count_taken)

    problems = []
    since = credit_hold.empty_since.get("A")
    if since is None:
        problems.append("port A never ran out of VC 1 credit")
    else:
        sent = traffic.sent("A", VC_REQ, since + 1, end)
        late = traffic.sent("A", VC_RSP, since + 1, end)
        reached = sum(1 for cycle in taken if cycle > since)
        bench.log.info("port A without VC 1 credit from cycle %d: %d VC 0 flits, %d requests taken by B's memory",
                       since, sent, reached)
        if late:
            problems.append("port A sent %d VC 1 flits without credit" % late)
        if sent < 3 or reached < 3:
            problems.append("port A without VC 1 credit: %d VC 0 flits sent, %d requests reached B's memory"
                            % (sent, reached))
    await finish(bench, problems)
