"""TARGET_WIDTH written while a width negotiation runs."""

import cocotb

from olv_const import (
    BT_MARKER,
    BT_WACK,
    BT_WNAK,
    BT_WREQ,
    WIDTH_NAME,
    WIDTH_X2,
    WIDTH_X4,
    WIDTH_X8,
)
from olv_flows import (
    FULL,
    bring_up,
    make_pair,
    negotiation_bound,
    sent_blocks,
    settle_and_compare,
)
from olv_link import CheckError


def blocks_since(port, block_type, cycle):
    return [block for _, block in sent_blocks(port, block_type, cycle)]


@cocotb.test()
@cocotb.parametrize(second=[WIDTH_X2, WIDTH_X8])
async def target_written_during_negotiation(dut, second):
    """A TARGET_WIDTH write while a change to x4 runs is kept and negotiated after it."""
    bench, model = await make_pair(dut, variant=second)
    if second == WIDTH_X2 and not all(build.has_x2 for build in bench.builds):
        raise CheckError("run this module on builds with x2")
    await bring_up(bench, model)
    a = bench.a
    for port in bench.ports:
        port.source.set_rate(0.8)

    # the first WACK has no majority, so the negotiation runs one RESP_TIMEOUT longer
    bench.channel_ba.corrupt(BT_WACK, sorted(bench.rng.sample(range(8), 4)), count=1)
    start = bench.cycle
    await bench.set_target(a, WIDTH_X4)
    model.width_change("A", WIDTH_X4)
    await bench.wait_until(lambda: blocks_since(a, BT_WREQ, start), 200, "first WREQ of port A")
    await bench.set_target(a, second)
    written = bench.cycle
    model.width_change("A", second)
    latencies = {}

    # lane latencies, for the WNAK reason 5 seen on some seeds
    def watch(cycle):
        if bench.channel_ab.latency != latencies.get("last"):
            latencies["last"] = list(bench.channel_ab.latency)
            bench.log.info("cycle %d: A->B lane latencies %s", cycle, latencies["last"])

    bench.hooks.append(watch)
    await settle_and_compare(bench, model, 2 * negotiation_bound(bench), FULL)
    bench.hooks.remove(watch)

    first_marker = [when for when, block, _ in a.tx_blocks if block.type == BT_MARKER and when >= start]
    if written >= first_marker[0]:
        raise CheckError("stimulus: TARGET_WIDTH written at %d, after the MARKER at %d" % (written, first_marker[0]))
    requests = [(when, block.field("width"), block.field("tag"))
                for when, block, _ in a.tx_blocks if block.type == BT_WREQ and when >= start]
    markers = [(when, block.field("width"), block.field("tag"))
               for when, block, _ in a.tx_blocks if block.type == BT_MARKER and when >= start]
    bench.log.info("TARGET_WIDTH written at %d, WREQ %s, MARKER %s", written, requests, markers)
    if [marker[1] for marker in markers] != [WIDTH_X4, second]:
        raise CheckError("MARKER widths %s, expected x4 then %s" % ([marker[1] for marker in markers], WIDTH_NAME[second]))
    first_tag = requests[0][2]
    for when, width, tag in requests:
        expected = (WIDTH_X4, first_tag) if when < markers[0][0] else (second, (first_tag + 1) % 4)
        if (width, tag) != expected:
            raise CheckError("WREQ at %d has width %d tag %d, expected width %d tag %d" % ((when, width, tag) + expected))
    await bench.drain()
    bench.final_checks()
    await bench.check_drop_counters()


GUARD_SLOTS = 9


def first_after(port, block_type, cycle, **fields):
    for when, block, _ in port.tx_blocks:
        if when > cycle and block.type == block_type and all(block.field(k) == v for k, v in fields.items()):
            return when, block
    return None, None


@cocotb.test()
@cocotb.parametrize(initiator=["A", "B"], offset=list(range(1, GUARD_SLOTS + 1)))
async def upshift_in_downshift_guard(dut, initiator, offset):
    """TARGET_WIDTH takes x8 offset cycles after the MARKER of a downshift to x4.

    Offsets 1 to 9 are the cycles of the dropped lanes' guard period. The
    upshift must be granted and both ends switch at its MARKER with nothing
    lost. Flits run in both directions, except from the initiator between its
    two WREQs.
    """
    bench, model = await make_pair(dut, variant=300 + offset + 20 * (initiator == "B"))
    await bring_up(bench, model)
    port = bench.a if initiator == "A" else bench.b
    peer = port.peer
    for each in bench.ports:
        each.source.set_rate(1.0)
    falls = (port.link_up_fall, peer.link_up_fall)

    # The write is placed from the downshift's WREQ on the lanes, and the
    # delay is corrected after each try until the new target lands on the
    # wanted cycle. A write set up in cycle c holds from cycle c + 2 on, the
    # cycle numbers being those of the sampled outputs.
    delay = 20 + offset
    hit = []
    for attempt in range(8):
        start = bench.cycle

        # At x4 a control slot waits for the flit in progress, so under
        # full traffic only every other cycle is free. The initiator pauses
        # its flits until the upshift WREQ is out.
        port.source.set_rate(0.0)

        def resume(cycle):
            if first_after(port, BT_WREQ, start, width=WIDTH_X8)[0] is not None:
                port.source.set_rate(1.0)
                bench.hooks.remove(resume)

        bench.hooks.append(resume)
        await bench.set_target(port, WIDTH_X4)
        model.width_change(port.name, WIDTH_X4)
        await bench.wait_until(lambda: first_after(port, BT_WREQ, start, width=WIDTH_X4)[0] is not None,
                               200, "downshift WREQ of port %s" % port.name)
        request, _ = first_after(port, BT_WREQ, start, width=WIDTH_X4)
        bench.set_target_at(port, WIDTH_X8, request + delay)
        await bench.wait_until(lambda: bench.cycle > request + delay + 2, delay + 10, "upshift write")
        model.width_change(port.name, WIDTH_X8)

        def answers():
            marker, _ = first_after(port, BT_MARKER, request, width=WIDTH_X4)
            if marker is None:
                return None, None, []
            upshift, up = first_after(port, BT_WREQ, marker, width=WIDTH_X8)
            if upshift is None:
                return marker, None, []
            tag = up.field("tag")
            return marker, upshift, [(block.type, block.field("reason")) for when, block, _ in peer.tx_blocks
                                     if when > upshift and block.type in (BT_WACK, BT_WNAK)
                                     and block.field("tag") == tag]

        await bench.wait_until(lambda: answers()[2], 2 * negotiation_bound(bench), "answer to the upshift WREQ")
        marker, upshift, answered = answers()
        seen = request + delay + 2 - marker
        bench.log.info("try %d: x8 target from %d cycles after the MARKER, upshift WREQ %d cycles after it, "
                       "answered %s", attempt, seen, upshift - marker, answered)
        if answered[0][0] != BT_WACK:
            raise CheckError("x8 target %d cycles after the MARKER: upshift WREQ answered WNAK reason %d, "
                             "expected WACK" % (seen, answered[0][1]))
        bench.cover("upshift WREQ %d cycles after the downshift MARKER" % (upshift - marker))
        await settle_and_compare(bench, model, negotiation_bound(bench), FULL, hold=50)
        if (port.link_up_fall, peer.link_up_fall) != falls:
            raise CheckError("the link left L0 during the width changes")
        hit.append(seen)
        if seen == offset:
            break
        delay += offset - seen
        if delay < 1:
            raise CheckError("stimulus: a target %d cycles after the MARKER needs a write before the "
                             "downshift WREQ" % offset)
    if offset not in hit:
        raise CheckError("stimulus: x8 target from %s cycles after the MARKER, never %d" % (hit, offset))
    await bench.drain()
    bench.final_checks()
    await bench.check_drop_counters()
