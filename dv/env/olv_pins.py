"""Guard period of the transmit lanes that leave use, read cycle by cycle at one port's pins."""

from olv_blocks import Block
from olv_const import BLOCK_NAME, LANES_OF_WIDTH, PS_P0
from olv_flows import FULL, negotiation_bound, settle_and_compare
from olv_link import CheckError

# IDLE slots after the block that starts a guard (interface specification,
# L0s Entry, L1 Commit point and Width change Initiator)
EIDLE_GUARD_SLOTS = 8
MARKER_GUARD_SLOTS = 9

# cycles after the guard in which the lanes are still watched
SETTLE_CYCLES = 16
POWER_NAME = {0: "P0", 1: "P0s", 2: "P1", 3: "off"}


class Sample:
    __slots__ = ("cycle", "eidle", "ctrl", "word", "request")

    def __init__(self, cycle, port):
        self.cycle = cycle
        self.eidle = port.tx_eidle
        self.ctrl = port.tx_ctrl
        self.word = port.tx_word
        self.request = port.tx_req

    def block(self, lane, lane_w):
        return Block(self.word >> (lane * lane_w))

    def power(self, lane):
        return (self.request >> (2 * lane)) & 3

    def describe(self, lane, lane_w):
        bit = 1 << lane
        if self.eidle & bit:
            return "electrical idle"
        if not self.ctrl & bit:
            return "data"
        block = self.block(lane, lane_w)
        return BLOCK_NAME.get(block.type, "block 0x%02x" % block.type)


class TransmitProbe:
    """One port's transmit pins in every cycle, up to SETTLE_CYCLES after the guard of guard_slots IDLE slots
    that starts at the first block_type on lane 0."""

    def __init__(self, bench, port, block_type, guard_slots):
        self.bench = bench
        self.port = port
        self.block_type = block_type
        self.guard_slots = guard_slots
        self.samples = []
        self.start = None
        self.done = False
        bench.hooks.append(self)

    def __call__(self, cycle):
        sample = Sample(cycle, self.port)
        self.samples.append(sample)
        if self.start is None:
            if not sample.eidle & 1 and sample.ctrl & 1 and sample.word & 0xFF == self.block_type:
                self.start = len(self.samples) - 1
        elif len(self.samples) - self.start > self.guard_slots + 1 + SETTLE_CYCLES:
            self.stop()

    def stop(self):
        self.done = True
        if self in self.bench.hooks:
            self.bench.hooks.remove(self)

    def window(self):
        return self.samples[self.start:]


def lane_list(mask):
    return [lane for lane in range(8) if mask >> lane & 1]


def guard_problems(bench, probe, leaving, staying, field, expected, power):
    """What differs from the guard rule on each lane, as a list of texts.

    leaving and staying are lane masks. The starting block must carry field
    at the expected value on every lane that leaves or stays in use.
    """
    lane_w = bench.lane_w
    guard = probe.guard_slots
    window = probe.window()
    first = window[0]
    start = first.cycle
    name = BLOCK_NAME[probe.block_type]
    problems = []

    # the starting block on the old lanes
    for lane in lane_list(leaving | staying):
        block = first.block(lane, lane_w)
        if first.describe(lane, lane_w) != name or not block.crc_ok or block.field(field) != expected:
            problems.append("lane %d carries %s (%s) in cycle %d, expected %s with %s %d"
                            % (lane, first.describe(lane, lane_w), block, start, name, field, expected))

    # leaving lanes: the guard's IDLE slots, then electrical idle with the power request
    for lane in lane_list(leaving):
        bit = 1 << lane
        slots = 0
        for sample in window[1:]:
            if sample.describe(lane, lane_w) != "IDLE":
                break
            slots += 1
        if slots != guard:
            if 1 + slots < len(window):
                after = window[1 + slots]
                then = "then %s in cycle %d" % (after.describe(lane, lane_w), after.cycle)
            else:
                then = "up to the end of the watch"
            problems.append("lane %d: %d IDLE slots after the %s of cycle %d, %s" % (lane, slots, name, start, then))
            continue
        for sample in window[1 + guard:]:
            if not sample.eidle & bit:
                problems.append("lane %d out of electrical idle in cycle %d, %d cycles after the %s"
                                % (lane, sample.cycle, sample.cycle - start, name))
                break
        for offset, sample in enumerate(window):
            wanted = PS_P0 if offset <= guard else power
            if sample.power(lane) != wanted:
                problems.append("lane %d requested in %s in cycle %d, %d cycles after the %s, expected %s"
                                % (lane, POWER_NAME[sample.power(lane)], sample.cycle, offset, name,
                                   POWER_NAME[wanted]))
                break

    # lanes that stay in use
    for lane in lane_list(staying):
        bit = 1 << lane
        for offset, sample in enumerate(window):
            if sample.eidle & bit or sample.power(lane) != PS_P0:
                problems.append("lane %d, which stays in use, is in %s and requested in %s in cycle %d, "
                                "%d cycles after the %s" % (lane, sample.describe(lane, lane_w),
                                                            POWER_NAME[sample.power(lane)], sample.cycle,
                                                            offset, name))
                break

    # lanes already out of use
    for lane in lane_list(0xFF & ~(leaving | staying)):
        for sample in window:
            if not sample.eidle & (1 << lane):
                problems.append("lane %d, out of use, carries %s in cycle %d"
                                % (lane, sample.describe(lane, lane_w), sample.cycle))
                break
    return problems


def check_guard(bench, probe, what, leaving, staying, field, expected, power):
    problems = guard_problems(bench, probe, leaving, staying, field, expected, power)
    start = probe.window()[0].cycle
    if problems:
        for sample in probe.window():
            bench.log.info("cycle %d: %s, eidle 0x%02x, request 0x%04x", sample.cycle,
                           " ".join(sample.describe(lane, bench.lane_w) for lane in range(8)), sample.eidle,
                           sample.request)
        raise CheckError("port %s, %s: %s" % (probe.port.name, what, "; ".join(problems)))
    bench.log.info("port %s, %s: %s in cycle %d, lanes %s carry %d IDLE slots and are in electrical idle "
                   "and requested in %s from cycle %d", probe.port.name, what, BLOCK_NAME[probe.block_type],
                   start, lane_list(leaving), probe.guard_slots, POWER_NAME[power], start + probe.guard_slots + 1)


def lanes_of(width):
    return (1 << LANES_OF_WIDTH[width]) - 1




async def change_width(bench, model, port, width):
    await bench.set_target(port, width)
    model.width_change(port.name, width)
    await settle_and_compare(bench, model, negotiation_bound(bench), FULL, hold=0)
