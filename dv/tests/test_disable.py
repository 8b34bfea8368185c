"""ENABLE cleared by a write placed on one cycle of a flit in progress, of a width change, of an L0s exit or of the peer's configuration."""

import cocotb

from olv_const import (
    BT_CFG,
    BT_FTS,
    BT_MARKER,
    BT_WACK,
    CTRL_ENABLE,
    LANES_OF_WIDTH,
    LINK_DISABLED,
    NUM_LANES,
    REG_CTRL,
    REG_TRAIN_CFG,
    WIDTH_NAME,
    WIDTH_X2,
    WIDTH_X4,
    WIDTH_X8,
)
from olv_flows import (
    FULL,
    bring_up,
    entry_bound,
    in_l0s,
    l0s_possible,
    make_pair,
    negotiation_bound,
    set_transmit_width,
    settle_and_compare,
    training_bound,
)
from olv_blocks import Block
from olv_link import CheckError
from olv_phy import ALL_LANES

# The first slot of a port in L0 with its receiver stopped is a receive fault,
# which takes ll_link_up low two cycles later. The rest is margin.
STRAY_L0_LIMIT = 8


def chunk_on_lane0(port):
    """Sequence number and chunk index of the data word on transmit lane 0, or None."""
    data = ALL_LANES & ~port.tx_eidle & ~port.tx_ctrl
    if not data & 1:
        return None
    codec = port.codec
    word = codec.chunk(port.tx_word, 0)
    source = port.source
    for seq in (source.next_seq, source.next_seq - 1):
        if seq < 0:
            continue
        flit = codec.make(seq)
        for index in range(NUM_LANES):
            if codec.chunk(flit, index) == word:
                return seq, index
    return None


def slot_on_lanes(port, lanes):
    """Sequence number and slot index of the data slot on the port's transmit lanes, or None."""
    seen = chunk_on_lane0(port)
    if seen is None or seen[1] % lanes:
        return None
    return seen[0], seen[1] // lanes


def name_chunk(codec, word, near):
    for seq in range(max(0, near - 4), near + 5):
        flit = codec.make(seq)
        for index in range(NUM_LANES):
            if codec.chunk(flit, index) == word:
                return "chunk %d of flit %d" % (index, seq)
    return "a word of no flit near %d" % near


def lane0_block(port):
    """Type code of the control block on transmit lane 0, or None."""
    if port.tx_eidle & 1 or not port.tx_ctrl & 1:
        return None
    return port.tx_word & 0xFF


class PartialFlit:
    """Chunks of a flit that reached the receiver before its transmitter took the flit.

    The transmitter keeps such a flit presented and sends it again whole, so
    the receiver's drop report for the part it assembled is one more than the
    scoreboard's missing flits. The report is matched here before the
    delivery of the whole flit.
    """

    def __init__(self, board):
        self.board = board
        self.seq = None
        self.chunks = set()
        self.arrived = False
        self.matched = False
        self.on_chunks = board.on_chunks
        self.on_delivered = board.on_delivered
        board.on_chunks = self.chunks_seen
        board.on_delivered = self.delivered

    def arm(self, seq):
        codec = self.board.codec
        flit = codec.make(seq)
        self.seq = seq
        self.chunks = {codec.chunk(flit, index) for index in range(NUM_LANES)}
        self.arrived = False
        self.matched = False

    def chunks_seen(self, words):
        if self.seq is not None and not self.matched:
            for word in words:
                if word in self.chunks and word not in self.board.chunk_owner:
                    self.arrived = True
        self.on_chunks(words)

    def delivered(self, flit, cycle):
        board = self.board
        if self.seq is not None and board.codec.seq_of(flit) == self.seq and not self.matched:
            self.matched = True
            if self.arrived:
                if board.credit < 1:
                    board.error(
                        "cycle %d: part of flit %d reached the receiver before its transmitter took it, and no drop "
                        "was reported for it" % (cycle, self.seq)
                    )
                board.credit -= 1
        self.on_delivered(flit, cycle)


class EnableClear:
    """Clears ENABLE by a write with its access phase in a chosen cycle, and checks the transmit side after it.

    From the cycle after the access phase s_tx_ready must stay low until the
    port is back in L0. The flit presented then must stay presented, and the
    first data slot after the training must be its chunk 0 onward.
    """

    def __init__(self, bench, port, partial, label):
        self.bench = bench
        self.port = port
        self.partial = partial
        self.label = label
        self.access = None
        self.landed = None
        self.held = None
        self.fell = None
        self.relinked = None
        self.first_slot = None
        self.failures = []
        self.kinds = set()
        self.taken = []
        bench.hooks.append(self.watch)

    def close(self):
        if self.watch in self.bench.hooks:
            self.bench.hooks.remove(self.watch)

    def schedule(self, access):
        port = self.port
        if access - 1 <= self.bench.cycle:
            raise CheckError("bench: write for cycle %d placed in cycle %d" % (access, self.bench.cycle))
        self.access = access
        port.ctrl &= ~CTRL_ENABLE
        self.bench.write_at(port, access - 1, REG_CTRL, port.ctrl)

    def report_taken(self):
        if self.taken:
            self.fail(
                "ready",
                "s_tx_ready high in cycles %s after the write that cleared ENABLE (access phase in %d), taking flits %s"
                % ([cycle for cycle, _ in self.taken], self.access, [seq for _, seq in self.taken]),
            )

    def fail(self, kind, text):
        # kept until the case ends, so every later step of the case is still checked and logged
        if kind in self.kinds:
            return
        self.kinds.add(kind)
        text = "%s: port %s: %s" % (self.label, self.port.name, text)
        self.failures.append(text)
        self.bench.log.error("cycle %d: %s", self.bench.cycle, text)

    def watch(self, cycle):
        port = self.port
        if self.access is None or cycle < self.access:
            return
        if cycle == self.access:
            self.landed = chunk_on_lane0(port)
            self.block = lane0_block(port)
            self.next_seq = port.source.next_seq
            return
        if cycle == self.access + 1:
            if port.valid_now:
                self.held = self.next_seq
                self.partial.arm(self.held)
            if port.link_up:
                self.fail("link", "ll_link_up high in cycle %d, the cycle after ENABLE was cleared" % cycle)
        if self.relinked is None:
            if not port.link_up:
                if self.fell is None:
                    self.fell = cycle
            elif self.fell is not None:
                self.relinked = cycle
        if self.relinked is None:
            if port.tx_ready:
                self.taken.append((cycle, port.source.next_seq - 1 if port.valid_now else None))
            if port.source.valid and self.held is not None and port.source.next_seq != self.held:
                self.fail("held", "cycle %d: flit %d presented instead of the held flit %d"
                          % (cycle, port.source.next_seq, self.held))
            return
        if self.first_slot is None and ALL_LANES & ~port.tx_eidle & ~port.tx_ctrl:
            data = ALL_LANES & ~port.tx_eidle & ~port.tx_ctrl
            codec = port.codec
            self.first_slot = cycle
            if self.held is None:
                return
            flit = codec.make(self.held)
            for lane in range(NUM_LANES):
                word = codec.chunk(port.tx_word, lane)
                if data >> lane & 1 and word != codec.chunk(flit, lane):
                    self.fail(
                        "first",
                        "cycle %d: first data slot after the training carries on lane %d %s, not chunk %d of the held "
                        "flit %d" % (cycle, lane, name_chunk(codec, word, self.held), lane, self.held)
                    )
                    break


async def disable_and_return(bench, model, clear, target, wait_peer=True):
    """Checks DISABLED, keeps the port disabled a while, enables it and waits for both ends in L0."""
    port = clear.port
    peer = port.peer
    await bench.wait_until(lambda: bench.cycle > clear.access + 2, 20, "write done")
    status = await bench.status(port)
    if status["link"] != LINK_DISABLED:
        raise CheckError("port %s: link state %d right after ENABLE was cleared" % (port.name, status["link"]))
    peer.scoreboard.forgive_outstanding()
    if wait_peer:
        await bench.wait_until(lambda: not peer.link_up, 400, "port %s leaving L0" % peer.name)
        peer.scoreboard.forgive_outstanding()
    await bench.cycles(bench.rng.randint(40, 120))
    if clear.held is not None and not port.source.valid and not clear.taken:
        raise CheckError("bench: held flit %d no longer presented, but never taken" % clear.held)

    # clearing ENABLE is no reset, so the last width-change result stays
    result = model.ports[port.name].width_result
    model.reset(port.name)
    model.ports[port.name].width_result = result
    model.set_target(port.name, target)
    await bench.enable(port)
    model.enable(port.name)
    model.train()
    await bench.wait_link_up(2 * training_bound(bench))
    await settle_and_compare(bench, model, negotiation_bound(bench), FULL, hold=50)
    if clear.held is not None and not clear.taken:
        await bench.wait_until(lambda: clear.first_slot is not None, 400, "port %s sending flits again" % port.name)
        await bench.wait_until(lambda: clear.partial.matched, 400, "held flit %d delivered" % clear.held)
    await bench.cycles(100)
    for each in bench.ports:
        each.scoreboard.drops_allowed = False
        each.scoreboard.drops_allowed_until = bench.cycle
    clear.close()
    clear.report_taken()
    bench.log.info(
        "ENABLE cleared in cycle %d: flit and chunk on lane 0 %s, block %s, held flit %s, partial at the peer %s, "
        "back in L0 at %s, first data slot at %s",
        clear.access, clear.landed, clear.block, clear.held, clear.partial.arrived, clear.relinked, clear.first_slot,
    )
    return clear.failures


async def bring_up_with_traffic(bench, model):
    """Both ports in L0 with A's drops counted exactly, A sending at full rate and B at half."""
    a = bench.a
    bench.exact_drop_reports(a)
    partial = PartialFlit(a.scoreboard)
    await bring_up(bench, model)
    a.source.set_rate(1.0)
    bench.b.source.set_rate(0.5)
    return partial


def open_episode(bench):
    for each in bench.ports:
        each.scoreboard.drops_allowed = True


async def finish(bench, failures):
    """Drain and the closing checks, then every failure the cases kept."""
    try:
        await bench.drain()
        bench.final_checks()
        await bench.check_drop_counters()
    except CheckError as error:
        failures.append(str(error))
    if failures:
        raise CheckError("; ".join(failures))


@cocotb.test()
@cocotb.parametrize(width=[WIDTH_X4, WIDTH_X2])
async def enable_cleared_in_flit(dut, width):
    """The write's access phase falls in each slot of a flit at the given width and then at x8, at full rate."""
    bench, model = await make_pair(dut, variant=width)
    if width == WIDTH_X2 and not all(build.has_x2 for build in bench.builds):
        raise CheckError("the x2 cases need x2 at both ends")
    a = bench.a
    partial = await bring_up_with_traffic(bench, model)
    failures = []

    cases = [(width, slot) for slot in range(NUM_LANES // LANES_OF_WIDTH[width])] + [(WIDTH_X8, 0)]
    for case_width, slot in cases:
        if model.ports["A"].tx_width != case_width:
            await set_transmit_width(bench, model, case_width)
        lanes = LANES_OF_WIDTH[case_width]
        slots = NUM_LANES // lanes
        label = "%s slot %d" % (WIDTH_NAME[case_width], slot)
        for attempt in range(4):
            await bench.cycles(bench.rng.randint(20, 80))
            clear = EnableClear(bench, a, partial, label)

            def place(cycle):
                if clear.access is not None:
                    return
                seen = slot_on_lanes(a, lanes)
                if seen is not None and (seen[1] + 2) % slots == slot:
                    open_episode(bench)
                    clear.schedule(cycle + 2)

            bench.hooks.append(place)
            await bench.wait_until(lambda: clear.access is not None, 200, "slot %d of a flit" % slot)
            bench.hooks.remove(place)
            failures += await disable_and_return(bench, model, clear, case_width)
            if clear.landed is not None and clear.landed[1] == slot * lanes:
                break
            bench.log.info("write landed on %s, not on slot %d: again", clear.landed, slot)
        else:
            raise CheckError("bench: the write never landed on slot %d at %s" % (slot, WIDTH_NAME[case_width]))
    await finish(bench, failures)


@cocotb.test()
async def enable_cleared_at_width_change(dut):
    """A downshift from x4 to x2 with flits presented, the write placed around the MARKER slot.

    The MARKER's cycle after the WACK reaches the initiator is taken from the
    first downshift, and each write is placed from it.
    """
    bench, model = await make_pair(dut, variant=20)
    if not all(build.has_x2 for build in bench.builds):
        raise CheckError("the downshift to x2 needs x2 at both ends")
    a = bench.a
    partial = await bring_up_with_traffic(bench, model)
    failures = []
    seen = {}

    # the cycle by which the WACK has reached every receive lane of port A
    def watch_rx(cycle, data, mask):
        if "wack" in seen:
            return
        for lane in range(NUM_LANES):
            if mask >> lane & 1 and (data >> (lane * bench.lane_w)) & 0xFF == BT_WACK:
                seen["wack_lanes"] = seen.get("wack_lanes", 0) | 1 << lane
        if seen.get("wack_lanes") == ALL_LANES:
            seen["wack"] = cycle

    def watch_marker(cycle):
        if "marker" not in seen and lane0_block(a) == BT_MARKER:
            seen["marker"] = cycle

    a.rx_watchers.append(watch_rx)
    bench.hooks.append(watch_marker)
    await set_transmit_width(bench, model, WIDTH_X4)
    seen.clear()
    await set_transmit_width(bench, model, WIDTH_X2)
    delay = seen["marker"] - seen["wack"]
    bench.log.info("MARKER %d cycles after the WACK reached port A", delay)

    for offset in (-1, 0, 1, 2):
        for attempt in range(4):
            await set_transmit_width(bench, model, WIDTH_X4)
            await bench.cycles(bench.rng.randint(20, 60))
            seen.clear()
            clear = EnableClear(bench, a, partial, "MARKER %+d" % offset)

            def place(cycle):
                if clear.access is None and "wack" in seen:
                    open_episode(bench)
                    clear.schedule(seen["wack"] + delay + offset)

            bench.hooks.append(place)
            await bench.set_target(a, WIDTH_X2)
            await bench.wait_until(lambda: clear.access is not None, negotiation_bound(bench), "WACK at port A")
            bench.hooks.remove(place)
            failures += await disable_and_return(bench, model, clear, WIDTH_X2)
            marker = seen.get("marker")
            if marker is not None and clear.access - marker == offset:
                break
            bench.log.info("MARKER at %s, write at %d, not at offset %d: again", marker, clear.access, offset)
            if marker is not None:
                delay = marker - seen["wack"]
        else:
            raise CheckError("bench: the write never landed %d cycles from the MARKER" % offset)
    a.rx_watchers.remove(watch_rx)
    bench.hooks.remove(watch_marker)
    await finish(bench, failures)


@cocotb.test()
async def enable_cleared_in_l0s_exit(dut):
    """Port A at x4 leaves L0s for one presented flit, with the write in its P0 wait, its FTS run or its first slots."""
    bench, model = await make_pair(dut, variant=21)
    a, b = bench.a, bench.b
    if not l0s_possible(bench, a):
        raise CheckError("port A can't enter L0s in this pair of builds")
    bench.exact_drop_reports(a)
    partial = PartialFlit(a.scoreboard)
    await bring_up(bench, model, l0s=True)
    b.source.set_rate(0.0)
    await set_transmit_width(bench, model, WIDTH_X4)
    fts = bench.timeouts.fts_count
    failures = []

    # offsets from the first FTS on the lanes; None is the cycle after the flit is presented
    for offset in (None, fts // 2, fts - 1, fts, fts + 1):
        label = "L0s exit, P0 wait" if offset is None else "L0s exit, first FTS %+d" % offset
        for attempt in range(4):
            await bench.wait_until(lambda: in_l0s(bench, model, a), entry_bound(bench) + 400, "port A in L0s")
            await bench.cycles(bench.rng.randint(5, 30))
            clear = EnableClear(bench, a, partial, label)
            first_fts = {}

            def place(cycle):
                if "cycle" not in first_fts and lane0_block(a) == BT_FTS:
                    first_fts["cycle"] = cycle
                    if offset is not None:
                        clear.schedule(cycle + offset)

            present = bench.cycle + 4
            a.source.present_at(present)
            open_episode(bench)
            if offset is None:
                clear.schedule(present + 1)
            bench.hooks.append(place)
            await bench.wait_until(lambda: clear.access is not None, 400, "FTS run of port A")
            failures += await disable_and_return(bench, model, clear, WIDTH_X4, wait_peer=False)
            bench.hooks.remove(place)
            if offset is None:
                if "cycle" not in first_fts or first_fts["cycle"] > clear.access:
                    break
            elif "cycle" in first_fts and clear.access - first_fts["cycle"] == offset:
                break
            bench.log.info("first FTS at %s, write at %d: again", first_fts.get("cycle"), clear.access)
        else:
            raise CheckError("bench: the write never landed at offset %s of the L0s exit" % offset)
    await finish(bench, failures)


@cocotb.test()
async def enable_cleared_in_peer_configuration(dut):
    """Port A retrains, and port B's ENABLE is cleared 2 to 4 cycles after B sends its first acked CFG.

    Port A sends 15 acked CFG blocks before it leaves configuration, so it
    takes B's acked CFG, sees every lane go idle while still configuring, and
    reaches L0 with its receiver stopped. Its first slot in L0 must be a receive
    fault, so it may stay in L0 for no more than a few cycles while B is disabled.
    """
    bench, model = await make_pair(dut, variant=22)
    a, b = bench.a, bench.b
    await bring_up_with_traffic(bench, model)
    partial = PartialFlit(b.scoreboard)
    await bench.write(a, REG_TRAIN_CFG, 15)
    failures = []
    reached = 0

    for gap in (2, 3, 4):
        label = "ENABLE of port B cleared %d cycles after its first acked CFG" % gap
        await bench.cycles(bench.rng.randint(20, 80))
        clear = EnableClear(bench, b, partial, label)
        stray = {"rise": None, "longest": 0}

        def place(cycle):
            if clear.access is not None or b.link_up or lane0_block(b) != BT_CFG:
                return
            if Block(b.tx_word).field("ack"):
                open_episode(bench)
                clear.schedule(cycle + gap)

        def watch_a(cycle):
            if clear.access is None or cycle <= clear.access + 1 or b.ctrl & CTRL_ENABLE:
                return
            if not a.link_up:
                if stray["rise"] is not None:
                    # The flits port A took meanwhile went to a disabled port, and its fall tells the link layer.
                    a.scoreboard.forgive_outstanding()
                stray["rise"] = None
                return
            if stray["rise"] is None:
                stray["rise"] = cycle
            length = cycle - stray["rise"] + 1
            stray["longest"] = max(stray["longest"], length)
            if length == STRAY_L0_LIMIT + 1:
                bench.fail("%s: port A in L0 for more than %d cycles with port B disabled, from cycle %d"
                           % (label, STRAY_L0_LIMIT, stray["rise"]))

        bench.hooks.append(place)
        bench.hooks.append(watch_a)
        bench.retrain_pulse(a)
        await bench.wait_until(lambda: clear.access is not None, 2 * training_bound(bench), "acked CFG of port B")
        bench.hooks.remove(place)
        failures += await disable_and_return(bench, model, clear, WIDTH_X8, wait_peer=False)
        bench.hooks.remove(watch_a)
        bench.log.info("%s: port A in L0 for %d cycles while B was disabled", label, stray["longest"])
        if stray["longest"]:
            reached += 1
    if not reached:
        failures.append("bench: port A never reached L0 while port B was disabled")
    await finish(bench, failures)
