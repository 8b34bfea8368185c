"""Random traffic on every VC through two complete ports, clean and with corrupted data words."""

import cocotb

from olv_const import REG_CNT_DROP as LPM_CNT_DROP
from rpl_model import REG_CNT_CRC, REG_CNT_DROP, REG_CNT_FLUSH, REG_CNT_PROTO, REG_CNT_RETRAIN
from rpl_traffic import CheckError
from stack_bench import StackBench
from stack_phy import BIT, BURST, WORD


async def make_bench(dut, variant=0, **options):
    bench = StackBench(dut, variant=variant)
    await bench.start()
    await bench.bring_up(**options)
    return bench


def check_moved(bench, minimum):
    for port in bench.ports:
        for vc in range(bench.num_vc):
            if port.receiver.delivered_per_vc[vc] < minimum:
                raise CheckError("port %s: only %d payloads of VC %d delivered"
                                 % (port.name, port.receiver.delivered_per_vc[vc], vc))


async def check_rpl_counters(bench):
    """The RPL counters that its model follows, judged by the model, and the LPM's CNT_DROP against the
    ll_rx_drop pulses that the RPL saw."""
    for port in bench.ports:
        for address in (REG_CNT_CRC, REG_CNT_DROP, REG_CNT_PROTO, REG_CNT_FLUSH, REG_CNT_RETRAIN):
            await bench.rpl_read(port, address)
        bench.check_errors()
    await check_lpm_drops(bench)


async def check_lpm_drops(bench, what="end"):
    """CNT_DROP of each LPM against the ll_rx_drop pulses it gave since its reset."""
    for port in bench.ports:
        drops = await bench.lpm_read(port, LPM_CNT_DROP)
        if drops != min(port.drop_pulses, 0xFFFF):
            raise CheckError("port %s: LPM CNT_DROP reads %d, ll_rx_drop pulsed %d times (%s)"
                             % (port.name, drops, port.drop_pulses, what))


@cocotb.test()
async def plain_traffic(dut):
    """Random rates, VCs and consumer readys at x8 with no fault."""
    bench = await make_bench(dut, variant=1)
    for phase in range(3):
        bench.start_traffic()
        await bench.cycles(600)
    await bench.drain()
    bench.final_checks()
    check_moved(bench, 20)
    bench.check_corrupt_accounting()
    await check_rpl_counters(bench)
    for port in bench.ports:
        if port.flushes or len(port.fall_quiesced) or port.retrain_requests:
            raise CheckError("port %s: %d flushes, link falls %s, %d retraining requests in clean traffic"
                             % (port.name, port.flushes, port.fall_quiesced, port.retrain_requests))


@cocotb.test()
async def data_corruption(dut):
    """One bit, a burst and a whole lane word corrupted on chosen lanes, caught by the RPL's CRC."""
    bench = await make_bench(dut, variant=2)
    modes = (BIT, BURST, WORD)
    for round_index in range(12):
        bench.start_traffic(0.5, 1.0)
        channel = bench.rng.choice((bench.channel_ab, bench.channel_ba))
        lanes = bench.rng.sample(range(8), bench.rng.choice((1, 1, 2, 8)))
        mode = modes[round_index % 3]
        channel.corrupt_data(lanes, mode, count=bench.rng.randint(1, 3), skip=bench.rng.randint(0, 40))
        bench.record("data corruption, %s on %d lanes" % (mode, len(lanes)))
        await bench.wait_until(lambda: not channel.data_requests, 2000, "corruption on %s" % channel.name)
        await bench.cycles(bench.rng.randint(50, 200))
    await bench.drain()
    bench.final_checks()
    check_moved(bench, 20)
    bench.check_corrupt_accounting()
    await check_rpl_counters(bench)
    for port in bench.ports:
        if not port.corrupt_seen and port.rx_channel.data_hits:
            raise CheckError("port %s: corruption injected but no corrupt flit seen" % port.name)
        if port.flushes:
            raise CheckError("port %s: flush without a reset" % port.name)
