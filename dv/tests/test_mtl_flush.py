"""tl_flushed in mid-traffic: messages in the packers, entries at memory, orphans and LINK_RESET."""

import cocotb

from mtl_bench import Bench, read
from mtl_flit import LINK_RESET, OK, VC_REQ, CheckError, byte_mask_of_lines, lanes_of
from mtl_model import IRQ_FLUSH, REG_COUNTER, REG_IRQ_STATUS

HOLD = 10 ** 6


async def make_bench(dut, variant, credits=None):
    bench = Bench(dut, variant=variant)
    if credits:
        bench.link.set_credits(credits)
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


def match_only_requests_still_owed(bench):
    """Keeps the model from matching a memory request to an identical one lost before a flush or reset.

    The model takes the first request in order whose fields match. A
    request sent before its completer's latest flush or reset, and not yet
    presented on m_mem_req by then, was dropped, so a later request with
    the same fields must not be matched to it.
    """
    model = bench.model
    original = model._access_matches

    def matches(request, access):
        if not hasattr(access, "taken"):
            # the model's view of a request on m_mem_req at a flush
            return original(request, access)
        completer = model.port(request.port).peer
        ends = list(completer.flush_cycles)
        if completer.reset_cycle is not None:
            ends.append(completer.reset_cycle)
        presented = access.presented if access.presented is not None else access.taken
        if request.sent is not None and any(request.sent <= end < presented for end in ends):
            return False
        return original(request, access)

    model._access_matches = matches


class FlushWatch:
    """What each port held when its tl_flushed pulsed: messages in the packer, entries at memory, owed requests."""

    def __init__(self, bench):
        self.bench = bench
        self.before = {}
        self.pulses = {port.name: [] for port in bench.ports}
        self.seen = {}
        bench.hooks.append(self.hook)

    def hook(self, cycle):
        bench = self.bench
        for port in bench.ports:
            state = bench.model.port(port.name)
            if port.side.pulse:
                unsent, at_memory = self.before.get(port.name, (0, 0))
                owed = [request for request in state.pending.values() if request.reset_due == cycle]
                self.pulses[port.name].append(cycle)
                self.seen[port.name] = {"packer": unsent, "memory": at_memory, "owed": owed, "cycle": cycle}
            else:
                self.before[port.name] = (len(state.unsent), len(port.memory.outstanding))


def judge_peer_pulse_in_order(bench):
    """Lets a completion sent in the cycle its requester's tl_flushed pulses pass as a lost one.

    The bench samples port A before port B, so when B pulses first, a
    completion that A sends in that cycle reaches the model before B's
    flush is recorded, and the model finds no request for its tag. The
    link drops such a payload, so we count it and judge nothing else.
    """
    model = bench.model
    original = model._completion_message

    def completion(port, message, cycle):
        requester = port.peer
        if bench.link.side(requester.name).pulse and cycle not in requester.flush_cycles:
            request = requester.tags.get(message.tag)
            if request is not None and request.epoch != model.epoch:
                port.count("COMPLETION")
                return
        original(port, message, cycle)

    model._completion_message = completion


def skip_requests_lost_before_flush(bench):
    """Lets the model skip a request sent before its completer's flush that never reached memory.

    The model marks a request lost from its tag, which its requester
    forgets once the LINK_RESET is delivered, so a request still in flight
    then is never marked and blocks the order check at memory.
    """
    model = bench.model
    original = model._may_skip

    def may_skip(request):
        if original(request):
            return True
        completer = model.port(request.port).peer
        if request.sent is not None and any(request.sent < cycle for cycle in completer.flush_cycles):
            request.lost = True
            model.lost_requests += 1
            return True
        return False

    model._may_skip = may_skip


async def flush_mid_traffic(dut, variant, first_name):
    bench = await make_bench(dut, variant, credits=[2, 2])
    judge_peer_pulse_in_order(bench)
    skip_requests_lost_before_flush(bench)
    match_only_requests_still_owed(bench)
    quiet(bench)
    rng = bench.rng
    a, b = bench.a, bench.b
    first = a if first_name == "A" else b
    for port in bench.ports:
        port.memory.latency = (20, 80)
        port.agent.mix = {"read": 35, "write": 25, "masked": 10, "atomic": 25, "bad": 5}
        port.agent.ordered_rate = 0.05
        port.agent.set_rate(0.8)
    watch = FlushWatch(bench)

    # One write of A is held at B's memory, to be orphaned by the flush.
    # A's other requests keep off its block and are not ordered, as either
    # would stop B's completer behind it.
    target = a.layout.hot[2]
    a.layout.hot = [block for block in a.layout.hot if block != target]
    a.agent.ordered_rate = 0.0
    old = write_request(a, target, first=1)
    a.agent.send(old)

    def hold_old(cycle):
        if old.access is not None and old.access.due < HOLD:
            old.access.due = HOLD

    bench.hooks.append(hold_old)
    await bench.cycles(150)
    await bench.wait_until(lambda: old.access is not None, 300, "the held write at B's memory")

    # Both request VCs held without credit while only header-only reads are
    # queued: four fill each open flit and the rest wait at s_req.
    for port in bench.ports:
        port.agent.set_rate(0.0)
    await bench.wait_until(lambda: a.agent.current is None and b.agent.current is None, 400, "agents idle")
    await bench.cycles(8)
    for side in bench.link.sides:
        side.blocked = 1 << VC_REQ
    for port in bench.ports:
        for index in range(6):
            port.agent.send(read_request(port, port.layout.hot[index % 2], first=index % 4))
    await bench.wait_until(lambda: all(len(bench.model.port(name).unsent) == 4 for name in "AB"), 60,
                           "four reads in each packer")
    await bench.cycles(rng.randint(1, 10))
    bench.flush(first=first.side, gap=rng.randint(0, 6), down=rng.randint(10, 30))
    await bench.wait_until(lambda: all(watch.pulses[port.name] for port in bench.ports), 20, "tl_flushed at both ports")
    for side in bench.link.sides:
        side.blocked = 0
    await bench.wait_until(lambda: all(side.up for side in bench.link.sides), 200, "tl_up after the flush")

    # every request owed at the pulse ends LINK_RESET within the bound
    bound = 2 * bench.num_tags + 4
    problems = []
    for port in bench.ports:
        seen = watch.seen[port.name]
        for request in seen["owed"]:
            await bench.wait_until(lambda: request.status is not None, bound + 200, "answer to %r" % request)
            if request.status != LINK_RESET:
                problems.append("%r ended %d after the flush" % (request, request.status))
            elif request.appeared - seen["cycle"] > bound:
                problems.append("LINK_RESET of %r %d cycles after the pulse, bound %d"
                                % (request, request.appeared - seen["cycle"], bound))
        bench.log.info("port %s flushed at cycle %d with %d messages in the packer, %d entries at memory, "
                       "%d requests owed", port.name, seen["cycle"], seen["packer"], seen["memory"],
                       len(seen["owed"]))
    if problems:
        raise CheckError("; ".join(problems[:6]))
    if not all(watch.seen[name]["packer"] for name in "AB") or not watch.seen["B"]["memory"]:
        raise CheckError("the case was not reached: %s" % {name: (seen["packer"], seen["memory"])
                                                             for name, seen in watch.seen.items()})
    if not old.access.orphan or old.status != LINK_RESET:
        raise CheckError("the held write %r was not orphaned with LINK_RESET: status %s" % (old, old.status))

    # the orphan still blocks a conflicting write and an ordered request
    for port in bench.ports:
        port.agent.set_rate(0.0)
    await bench.wait_until(lambda: a.agent.current is None and b.agent.current is None, 100, "agents idle")
    new = write_request(a, target, first=1)
    fenced = read_request(a, a.layout.hot[0], first=3, ordered=1)
    a.agent.send(new)
    a.agent.send(fenced)
    await bench.wait_until(lambda: fenced.sent is not None, 100, "the new write and the ordered read sent")
    await bench.cycles(60)
    if new.access is not None or fenced.access is not None:
        raise CheckError("with the orphaned write at memory, %r reached memory at %s and %r at %s"
                         % (new, new.access and new.access.taken, fenced, fenced.access and fenced.access.taken))
    old.access.due = bench.cycle
    await expect_status(bench, new, OK, 200, "the write behind the orphan")
    await expect_status(bench, fenced, OK, 200, "the ordered read behind the orphan")
    if new.access.taken <= old.access.retired or fenced.access.taken <= old.access.retired:
        raise CheckError("the orphan's response was taken at cycle %d, the write issued at %d and the ordered read "
                         "at %d" % (old.access.retired, new.access.taken, fenced.access.taken))
    stored = b.memory.snapshot(target) >> (512 * 1) & ((1 << 512) - 1)
    if stored != new.data >> (512 * 1) & ((1 << 512) - 1):
        raise CheckError("line 1 of block 0x%x does not hold the new write's data" % target)
    bench.hooks.remove(hold_old)

    # counters and interrupt of the flush
    for port in bench.ports:
        count = await bench.read(port, REG_COUNTER["FLUSH"])
        status = await bench.read(port, REG_IRQ_STATUS)
        if count != 1 or not status >> IRQ_FLUSH & 1 or not read(port.h["irq"]):
            raise CheckError("port %s after one flush: CNT_FLUSH %d, IRQ_STATUS 0x%x, irq %d"
                             % (port.name, count, status, read(port.h["irq"])))
    for port in bench.ports:
            port.agent.set_rate(0.6)
    await bench.cycles(300)
    await bench.drain()
    bench.final_checks()
    await bench.check_counters()


@cocotb.test()
async def flush_a_first(dut):
    """A's replay layer flushes first in mid-traffic, B's up to 6 cycles later."""
    await flush_mid_traffic(dut, 1, "A")


@cocotb.test()
async def flush_b_first(dut):
    """B's replay layer flushes first in mid-traffic, A's up to 6 cycles later."""
    await flush_mid_traffic(dut, 2, "B")


@cocotb.test()
async def flush_with_memory_request_presented(dut):
    """A request waiting on m_mem_req at the flush is still issued, as an orphan; the head behind it is dropped."""
    bench = await make_bench(dut, 3)
    quiet(bench)
    a, b = bench.a, bench.b
    watch = FlushWatch(bench)
    b.memory.ready_probability = 0.0
    presented = read_request(a, a.layout.hot[0], first=0)
    behind = read_request(a, a.layout.hot[1], first=2)
    a.agent.send(presented)
    a.agent.send(behind)
    await bench.wait_until(lambda: behind.sent is not None and read(b.h["m_mem_req_valid"]), 60,
                           "a request presented on B's m_mem_req")
    await bench.cycles(10)

    bench.flush(first=b.side, gap=2, down=10)
    await bench.wait_until(lambda: watch.pulses["B"], 10, "tl_flushed at B")
    pulse = watch.pulses["B"][0]
    await bench.cycles(5)
    b.memory.ready_probability = 1.0
    await bench.wait_until(lambda: presented.access is not None, 20, "the presented request taken by B's memory")
    if presented.access.taken <= pulse:
        raise CheckError("the presented request was taken at cycle %d, before the flush at %d"
                         % (presented.access.taken, pulse))
    await expect_status(bench, presented, LINK_RESET, 100, "answer to the presented request")
    await expect_status(bench, behind, LINK_RESET, 100, "answer to the request behind it")
    await bench.wait_until(lambda: presented.access.retired is not None, 50, "the orphan's memory response taken")
    await bench.cycles(50)
    if behind.access is not None:
        raise CheckError("%r, at the head but not presented at the flush, reached memory at cycle %d"
                         % (behind, behind.access.taken))
    await bench.wait_until(lambda: all(side.up for side in bench.link.sides), 200, "tl_up after the flush")
    # the model matches memory requests by their fields, so this one differs from the dropped one
    after = read_request(a, a.layout.hot[1], first=3)
    a.agent.send(after)
    await expect_status(bench, after, OK, 100, "a request after the flush")
    await bench.drain()
    bench.final_checks()
    await bench.check_counters()


@cocotb.test()
async def flush_with_data_field_held(dut):
    """A's READ_DATA holds the data field in a VC 1 flit that s_tx_ready keeps back when A flushes.

    The flit is discarded, B's read ends LINK_RESET after B's own flush,
    and A's next write takes the data field once both are up again.
    """
    bench = await make_bench(dut, 4)
    quiet(bench)
    a, b = bench.a, bench.b
    watch = FlushWatch(bench)
    a.side.stall_probability = 1.0
    remote = read_request(b, b.layout.hot[0], lines=4)
    b.agent.send(remote)
    await bench.wait_until(lambda: remote.access is not None and remote.access.retired is not None, 60,
                           "B's read answered by A's memory")
    await bench.cycles(4)
    bench.flush(first=a.side, gap=3, down=10)
    await bench.wait_until(lambda: all(watch.pulses[port.name] for port in bench.ports), 20, "tl_flushed at both ports")
    a.side.stall_probability = 0.0
    await expect_status(bench, remote, LINK_RESET, 100, "answer to B's read")
    await bench.wait_until(lambda: all(side.up for side in bench.link.sides), 200, "tl_up after the flush")
    write = write_request(a, a.layout.hot[1], lines=4)
    a.agent.send(write)
    await expect_status(bench, write, OK, 100, "A's write after the flush")
    await bench.drain()
    bench.final_checks()
    await bench.check_counters()
