"""Figures of the Olivares-RPL interface specification measured through the whole stack at x8."""

import cocotb

from rpl_flit import PAYLOAD_LO, PAYLOAD_MASK, T_DATA
from rpl_traffic import CheckError, payload_fields
from stack_bench import StackBench
from stack_phy import BIT, BURST, WORD

ACK_DELAY = 16
WARM_UP = 400
WINDOW = 3000


async def one_vc_bench(dut, variant):
    """B's whole receive buffer goes to VC 0, so A's traffic on VC 0 is never short of credit."""
    bench = StackBench(dut, variant=variant)
    await bench.start()
    bench.b.settings.credits = [bench.rx_depth] + [0] * 3
    await bench.bring_up()
    return bench


@cocotb.test()
async def saturated_throughput(dut):
    """Share of cycles in which A's LPM takes a DATA flit, with A's VC 0 saturated toward a ready consumer."""
    bench = await one_vc_bench(dut, variant=50)
    latency = await bench.measure_latency()
    need = 2 * latency + ACK_DELAY + 16
    if need >= min(bench.replay_depth, bench.rx_depth):
        raise CheckError("2L + ACK_DELAY + 16 = %d is not below REPLAY_DEPTH and the region, the figure does not "
                         "apply" % need)
    init_bound = bench.init_bound(latency)
    print("MEASURE stack_init_x8 cycles=%d bound=%d L=%d" % (bench.init_time, init_bound, latency))
    if bench.init_time > init_bound:
        raise CheckError("tl_up at both ends %d cycles after ll_link_up at both, bound INIT_INTERVAL + 2L + 8 = %d"
                         % (bench.init_time, init_bound))
    bench.a.sender.set_rate(1.0, vcs=[0])
    bench.b.receiver.set_all("always")
    await bench.cycles(WARM_UP)
    start = bench.a.data_taken_cycles
    await bench.cycles(WINDOW)
    share = (bench.a.data_taken_cycles - start) / WINDOW
    print("MEASURE stack_throughput_x8 share=%.4f window=%d L=%d target>=0.99" % (share, WINDOW, latency))
    await bench.drain()
    bench.final_checks()
    if share < 0.99:
        raise CheckError("saturated one-way throughput %.4f, below 0.99" % share)


@cocotb.test()
async def single_corrupt_recovery(dut):
    """From a corrupt flit at B's s_flit to the delivery of its payload, against 2L + ACK_DELAY + 16."""
    bench = await one_vc_bench(dut, variant=51)
    latency = await bench.measure_latency()
    bound = 2 * latency + ACK_DELAY + 16
    worst = 0
    for attempt in range(6):
        bench.a.sender.set_rate(bench.rng.choice((0.2, 0.5, 1.0)), vcs=[0])
        bench.b.receiver.set_all("always")
        await bench.cycles(100)
        seen = len(bench.b.corrupt_seen)

        def data_slot(data, lanes):
            return data & 3 == T_DATA

        request = bench.channel_ab.corrupt_data([bench.rng.randrange(8)], (BIT, BURST, WORD)[attempt % 3],
                                                when=data_slot)
        await bench.wait_until(lambda: request.hits, 400, "a DATA flit to corrupt")
        _, _, original = request.hits[0]
        wanted = (original >> PAYLOAD_LO) & PAYLOAD_MASK
        _, vc, index = payload_fields(wanted)
        delivered = {}

        def listener(cycle, vc_seen, data, transfer):
            if transfer and data == wanted:
                delivered["at"] = cycle

        bench.b.listeners.append(listener)
        await bench.wait_until(lambda: "at" in delivered, 4 * bound + 400, "delivery of VC %d payload %d" % (vc, index))
        bench.b.listeners.remove(listener)
        if len(bench.b.corrupt_seen) != seen + 1:
            raise CheckError("%d corrupt flits at B for one corrupted slot" % (len(bench.b.corrupt_seen) - seen))
        took = delivered["at"] - bench.b.corrupt_seen[seen]
        worst = max(worst, took)
        bench.log.info("attempt %d: VC %d payload %d recovered in %d cycles (bound %d)", attempt, vc, index, took,
                       bound)
    print("MEASURE stack_corrupt_recovery_x8 worst=%d bound=%d L=%d attempts=6" % (worst, bound, latency))
    await bench.drain()
    bench.final_checks()
    bench.check_corrupt_accounting()
    if worst > bound:
        raise CheckError("single corrupt flit recovered in %d cycles, bound 2L + ACK_DELAY + 16 = %d" % (worst, bound))
