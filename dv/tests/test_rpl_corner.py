"""Directed Olivares-RPL cases on a single flit or register write: a DATA flit for an occupied slot, and a split fixed with ENABLE held."""

import cocotb

from rpl_directed import expect, inject, make_bench, wait_quiet
from rpl_flit import SEQ_MOD, build_data
from rpl_model import DISABLED, REG_CNT_PROTO, REG_CREDIT0, REG_IRQ_ENABLE, REG_STATUS, RUNNING
from rpl_traffic import CheckError


@cocotb.test()
async def slot_busy_protocol_error(dut):
    """A new DATA flit for a slot that still holds a payload is a protocol error and changes nothing."""
    bench = await make_bench(dut, variant=1)
    a, b = bench.a, bench.b
    b.receiver.set_all("always")
    b.receiver.set(0, "stalled")
    a.sender.set_rate(1.0, limit=3, vcs=[0])
    await bench.wait_until(lambda: a.sender.taken_total >= 3, 100, "payloads taken")
    # wait for the three flits to reach B with VC 0 still stalled, since a
    # drain would free the slots
    await bench.wait_until(lambda: bench.rules["A"].new_count >= 3 and bench.channel_ab.empty()
                           and not int(a.h["m_flit_valid"].value), 500, "three flits at B")
    await bench.cycles(8)
    received = bench.rules["A"].new_count % SEQ_MOD
    b_next = bench.rules["B"].new_count % SEQ_MOD
    b.model.unknown_counters.add("CNT_PROTO")

    # seq received + 2 is new to B, and slot 1 of VC 0 holds A's second payload
    inject(bench, b, build_data(received + 2, b_next, 0, 1, 7))
    await bench.wait_until(lambda: b.rx_channel.empty(), 200, "injected flit at B")
    await bench.cycles(4)
    counted = await bench.read(b, REG_CNT_PROTO)
    b.receiver.set_all("always")
    a.sender.set_rate(0.5, limit=a.sender.taken_total + 20, vcs=[0])
    await wait_quiet(bench, 2000)
    bench.final_checks()
    if counted != 1:
        raise CheckError("CNT_PROTO %d after a DATA flit for an occupied slot" % counted)


@cocotb.test()
async def split_fixed_with_enable_held(dut):
    """With ENABLE left set after a split error, a CREDIT write that fixes the split starts the layer."""
    bench = await make_bench(dut, variant=2, up=False)
    a, b = bench.a, bench.b
    for port in bench.ports:
        await bench.program(port)
    # The pair bench's model sets bit 6 a cycle after the specification
    # does, so irq is kept off bit 6.
    await bench.write(a, REG_IRQ_ENABLE, 0x3F)
    await bench.write(a, REG_CREDIT0, bench.rx_depth // bench.num_vc + 1)
    await bench.enable(b)
    await bench.enable(a)
    await bench.idle(50)
    await expect(bench, a, REG_STATUS, lambda value: value & 3 == DISABLED and value >> 5 & 1, "STATUS")
    if bench.watch["A"].sent or a.tl_up:
        raise CheckError("A sent a flit or came up with its split too large")
    await bench.write(a, REG_CREDIT0, bench.rx_depth // bench.num_vc)
    await bench.wait_until(lambda: a.tl_up and b.tl_up, 400, "both ends up after the split was fixed")
    await expect(bench, a, REG_STATUS, lambda value: value & 3 == RUNNING and not value >> 5 & 1, "STATUS")
