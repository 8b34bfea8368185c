"""TARGET_WIDTH written while a width negotiation runs."""

import cocotb

from olv_const import (
    BT_MARKER,
    BT_WACK,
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
    settle_and_compare,
)
from olv_link import CheckError


def blocks_since(port, block_type, cycle):
    return [block for when, block, _ in port.tx_blocks if block.type == block_type and when >= cycle]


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
