"""Reset of one Olivares-MTL port in mid-traffic, with its memory running on and mem_idle held low."""

import cocotb

from mtl_bench import Bench, read
from mtl_flit import LINK_DOWN, OK, OP_READ, OP_WRITE, CheckError, byte_mask_of_lines, lanes_of
from mtl_model import ID_VALUE, IRQ_FLUSH, REG_COUNTER, REG_IRQ_STATUS

HOLD = 10 ** 6
LANE_MASK = (1 << 512) - 1


async def make_bench(dut, variant):
    bench = Bench(dut, variant=variant)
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


def read_request(port, block, first=0, lines=1):
    request = port.agent.make("read", block=block, take_id=False)
    request.addr = block << 8 | first << 6
    request.lines = lines
    request.ordered = 0
    return request


def write_request(port, block, first=0, lines=1):
    request = port.agent.make("write", block=block, take_id=False)
    request.addr = block << 8 | first << 6
    request.lines = lines
    request.mask = byte_mask_of_lines(lanes_of(first, lines))
    request.ordered = 0
    return request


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


class ReleaseWatch:
    """The first cycle out of reset of one port, what its ports did in it, and when mem_idle was next high."""

    def __init__(self, bench, port):
        self.bench = bench
        self.port = port
        self.armed = False
        self.in_reset = False
        self.release = None
        self.rx_ready = None
        self.presented = None
        self.idle = None
        bench.hooks.append(self.hook)

    def arm(self):
        self.armed = True

    def hook(self, cycle):
        port = self.port
        if not self.armed:
            return
        if not port.rst_n.value:
            self.in_reset = True
        elif self.in_reset and self.release is None:
            self.release = cycle
            self.rx_ready = read(port.h["m_rx_ready"])
            self.presented = port.mem_presented if port.mem_rsp_valid.value else None
        if self.release is not None and self.idle is None and port.mem_idle.value:
            self.idle = cycle


async def reset_alone(dut, variant, name):
    bench = await make_bench(dut, variant)
    match_only_requests_still_owed(bench)
    quiet(bench)
    rng = bench.rng
    port = bench.a if name == "A" else bench.b
    peer = port.peer
    for each in bench.ports:
        each.agent.mix = {"read": 40, "write": 25, "masked": 10, "atomic": 20, "bad": 5}
        each.agent.set_rate(0.6)
    port.memory.latency = (30, 120)

    # A write and a read of the peer held at this port's memory across the
    # reset. The peer's other requests keep off their block and are not
    # ordered, so its completer is not stopped behind them.
    target = peer.layout.hot[2]
    peer.layout.hot = [block for block in peer.layout.hot if block != target]
    peer.agent.ordered_rate = 0.0
    old_write = write_request(peer, target, first=0, lines=2)
    old_read = read_request(peer, target, first=2, lines=2)
    peer.agent.send(old_write)
    peer.agent.send(old_read)
    held = (old_write, old_read)

    def hold_old(cycle):
        for request in held:
            if request.access is not None and request.access.retired is None and request.access.due < HOLD:
                request.access.due = HOLD

    bench.hooks.append(hold_old)
    await bench.cycles(250)
    await bench.wait_until(lambda: all(request.access is not None for request in held), 300,
                           "the held write and read at the memory of %s" % name)
    bench.hooks.remove(hold_old)

    # The model judges the aperture when a request is sent, so the peer
    # sends nothing more until this port is programmed again.
    peer.agent.set_rate(0.0)
    await bench.wait_until(lambda: peer.agent.current is None, 200, "the peer's agent idle")

    ops = {access.op for access in port.memory.outstanding.values()}
    at_memory = len(port.memory.outstanding)
    if not {OP_READ, OP_WRITE} <= ops:
        raise CheckError("reads and writes were not both at the memory of %s at the reset: %s" % (name, ops))

    # mem_idle stays low well past the release; some answers are presented during the reset
    port.memory.never_idle = True
    others = [access for access in port.memory.outstanding.values() if access.request not in held]
    if not others:
        raise CheckError("only the held requests were at the memory of %s at the reset" % name)
    for access in others:
        access.due = bench.cycle + rng.randint(2, 60)
    others[0].due = bench.cycle + 2
    for request in held:
        request.access.due = HOLD
    watch = ReleaseWatch(bench, port)
    owed = [request for request in bench.model.port(peer.name).pending.values()
            if request.sent is not None and request.status is None]
    first = port.agent.make("read", take_id=False)
    first.ordered = 0
    # Outputs found high in reset are kept aside and fail the test at its
    # end, so the checks after the reset still run.
    in_reset = []

    def set_aside(cycle):
        for text in [text for text in bench.errors if "high in reset" in text]:
            bench.errors.remove(text)
            in_reset.append(text)

    bench.hooks.append(set_aside)
    watch.arm()
    # the peer's flush must come before the release, or the link model never brings it up
    seen = await bench.reset_port(port, rng.randint(5, 8), rng.randint(0, 4), first_request=first)
    peer.agent.set_rate(0.6)
    release = watch.release
    bench.log.info("port %s reset with %d requests at its memory, released at cycle %d", name, at_memory, release)

    # every port of the block in the first cycle out of reset
    problems = []
    if seen["pready"] != 1 or seen["pslverr"] or seen["prdata"] != ID_VALUE:
        problems.append("APB read of ID in the first cycle saw %s" % seen)
    if first.accepted != release or first.status != LINK_DOWN:
        problems.append("request presented in the first cycle accepted at %s with status %s"
                        % (first.accepted, first.status))
    if watch.rx_ready != 3:
        problems.append("m_rx_ready 0x%x in the first cycle" % watch.rx_ready)
    if watch.presented is None:
        problems.append("no memory response was presented in the first cycle")
    elif watch.presented.retired != release:
        problems.append("memory response presented in the first cycle taken at cycle %s" % watch.presented.retired)
    if problems:
        raise CheckError("port %s: %s" % (name, "; ".join(problems)))

    # the held accesses answer while mem_idle is still low, and a new write waits for mem_idle
    for request in held:
        request.access.due = bench.cycle + rng.randint(5, 30)
    await bench.wait_until(lambda: all(side.up for side in bench.link.sides), 300, "tl_up after the reset")
    new_write = write_request(peer, target, first=1, lines=1)
    peer.agent.send(new_write)
    await bench.wait_until(lambda: new_write.sent is not None, 100, "the new write sent")
    await bench.wait_until(lambda: not port.memory.outstanding, 200, "the old requests answered")
    await bench.cycles(30)
    if new_write.access is not None:
        raise CheckError("port %s: %r reached memory at cycle %d with mem_idle low since the reset"
                         % (name, new_write, new_write.access.taken))
    port.memory.never_idle = False
    await bench.wait_until(lambda: new_write.status is not None, 200, "response to the new write")
    if new_write.status != OK:
        raise CheckError("port %s: %r ended with status %d" % (name, new_write, new_write.status))
    if watch.idle is None or new_write.access.taken <= watch.idle:
        raise CheckError("port %s: new write issued at cycle %d, mem_idle first high at %s"
                         % (name, new_write.access.taken, watch.idle))
    if new_write.access.taken <= old_write.access.retired:
        raise CheckError("port %s: new write issued at cycle %d before the old write's response at %d"
                         % (name, new_write.access.taken, old_write.access.retired))
    stored = port.memory.snapshot(target) >> 512 & LANE_MASK
    if stored != new_write.data >> 512 & LANE_MASK:
        raise CheckError("port %s: line 1 of block 0x%x does not hold the new write's data" % (name, target))

    # the peer saw one flush and answered what it had sent with LINK_RESET
    ends = sorted({request.status for request in owed})
    bench.log.info("peer %s had %d requests owed at the reset, ended %s", peer.name, len(owed), ends)
    count = await bench.read(peer, REG_COUNTER["FLUSH"])
    status = await bench.read(peer, REG_IRQ_STATUS)
    own = await bench.read(port, REG_COUNTER["FLUSH"])
    if count != 1 or not status >> IRQ_FLUSH & 1 or own:
        raise CheckError("after the reset of %s: CNT_FLUSH %d at %s and %d at %s, IRQ_STATUS 0x%x at %s"
                         % (name, count, peer.name, own, name, status, peer.name))
    await bench.cycles(200)
    await bench.drain()
    bench.final_checks()
    await bench.check_counters()
    if in_reset:
        raise CheckError("port %s: %d outputs high in reset, first: %s" % (name, len(in_reset), in_reset[0]))


@cocotb.test()
async def reset_a_alone(dut):
    """Port A reset in mid-traffic while B keeps running and A's memory answers late."""
    await reset_alone(dut, 1, "A")


@cocotb.test()
async def reset_b_alone(dut):
    """Port B reset in mid-traffic while A keeps running and B's memory answers late."""
    await reset_alone(dut, 2, "B")
