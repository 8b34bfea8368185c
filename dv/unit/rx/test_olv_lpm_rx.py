"""Receive path bench: olv_lpm_rx alone against the slot-level model."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from rx_model import (
    EIDLE,
    IDLE,
    LANES_OF,
    LINK_DISABLED,
    LINK_L0,
    LINK_TRAINING,
    NUM_LANES,
    X2,
    X4,
    X8,
    RxModel,
    Scenario,
    make_message,
)

LANE_W = int(os.environ.get("OLV_LANE_W", "40"))
SEED = int(os.environ.get("OLV_SEED", "1"))
CLOCK_NS = 4
HAS_X2 = 0 if os.environ.get("OLV_BUILD", "default") == "no_x2" else 1
WIDTH_NAMES = {X2: "x2", X4: "x4", X8: "x8"}

# widths of the build under test
WIDTHS = (X8, X4, X2) if HAS_X2 else (X8, X4)

PULSE_SIGNALS = ("dsk_train_req", "dsk_train_width", "dsk_up_req", "dsk_up_width", "rx_arm",
                 "rx_arm_width", "rx_arm_tag", "rx_disarm")
LEVEL_SIGNALS = ("rst_n", "link_state", "rx_check_en", "rx_peer_idle")


class Observed:
    def __init__(self):
        self.flits = []
        self.valid = {}
        self.drops = 0
        self.drop_cycles = []
        self.messages = []
        self.rejects = []
        self.markers = []
        self.faults = []
        self.data_slots = []
        self.lane_trains = []
        self.train_found = {}
        self.peer_trains = []
        self.dsk = []
        self.exit_done = []
        self.width = {}
        self.reset_valid = []
        self.disabled_new = []


def rng_for(name):
    return random.Random("%s:%d:%d" % (name, SEED, LANE_W))


async def run_scenario(dut, sc, cycles, label):
    """Drive the scenario for the given cycles and compare with the model."""
    model = RxModel(sc, cycles)
    exp = model.run()
    table = model.table

    # packed PHY values per cycle
    phy = []
    for cycle in range(cycles):
        data = 0
        ctrl = 0
        lock = 0
        eidle = 0
        for lane in range(NUM_LANES):
            record = table[cycle][lane]
            data |= record.word << (lane * LANE_W)
            ctrl |= record.ctrl << lane
            lock |= record.lock << lane
            eidle |= record.eidle << lane
        phy.append((data, ctrl, lock, eidle))

    levels = {"rst_n": 0, "link_state": LINK_TRAINING, "rx_check_en": 0, "rx_peer_idle": 0}
    obs = Observed()

    # a few reset cycles outside the timeline flush the previous scenario
    for _ in range(3):
        await RisingEdge(dut.clk)
        for name in LEVEL_SIGNALS:
            getattr(dut, name).value = levels[name]
        for name in PULSE_SIGNALS:
            getattr(dut, name).value = 0
        dut.m_rx_ready.value = 1

    present_start = None
    previous_valid = 0
    previous_taken = 0
    previous_disabled = False
    for cycle in range(cycles):
        await RisingEdge(dut.clk)
        levels.update(sc.levels.get(cycle, {}))
        pulses = sc.pulses.get(cycle, {})
        for name in LEVEL_SIGNALS:
            getattr(dut, name).value = levels[name]
        for name in PULSE_SIGNALS:
            getattr(dut, name).value = pulses.get(name, 0)
        ready = 0 if cycle in sc.ready_low else 1
        dut.m_rx_ready.value = ready
        data, ctrl, lock, eidle = phy[cycle]
        dut.phy_rx_data.value = data
        dut.phy_rx_ctrl.value = ctrl
        dut.phy_rx_lock.value = lock
        dut.phy_rx_eidle.value = eidle
        dut.phy_rx_pstate.value = 0

        await FallingEdge(dut.clk)
        valid = int(dut.m_rx_valid.value)
        disabled = levels["link_state"] == LINK_DISABLED
        newly = valid and (not previous_valid or previous_taken)
        if valid and not levels["rst_n"]:
            obs.reset_valid.append(cycle)
        # in DISABLED only the first cycle may present a new flit
        if newly and disabled and previous_disabled and levels["rst_n"]:
            obs.disabled_new.append(cycle)
        if newly:
            present_start = cycle
        if valid:
            obs.valid[cycle] = int(dut.m_rx_data.value)
        if valid and ready:
            obs.flits.append((int(dut.m_rx_data.value), present_start))
        previous_valid = valid
        previous_taken = valid and ready
        previous_disabled = disabled
        if int(dut.rx_drop.value):
            obs.drops += 1
            obs.drop_cycles.append(cycle)
        if int(dut.rx_msg_valid.value):
            obs.messages.append((int(dut.rx_msg.value), cycle))
        if int(dut.rx_ctrl_reject.value):
            obs.rejects.append(cycle)
        if int(dut.rx_marker_seen.value):
            obs.markers.append(cycle)
        if int(dut.rx_fault.value):
            obs.faults.append(cycle)
        if int(dut.rx_data_slot.value):
            obs.data_slots.append(cycle)
        trains = int(dut.rx_lane_train.value)
        if trains:
            for lane in range(NUM_LANES):
                if trains >> lane & 1:
                    obs.lane_trains.append((cycle, lane))
            obs.train_found[cycle] = int(dut.rx_train_found.value)
        if int(dut.rx_peer_train.value):
            obs.peer_trains.append(cycle)
        if int(dut.dsk_done.value):
            obs.dsk.append((cycle, int(dut.dsk_fit.value)))
        if int(dut.rx_exit_done.value):
            obs.exit_done.append(cycle)
        obs.width[cycle] = int(dut.rx_width.value)

    compare(dut, label, sc, exp, obs, model)
    return exp


def within(expected_cycles, observed_cycles, low, high, what, errors):
    if len(expected_cycles) != len(observed_cycles):
        errors.append("%s: expected %d, got %d (%s vs %s)" % (
            what, len(expected_cycles), len(observed_cycles), expected_cycles[:8],
            observed_cycles[:8]))
        return
    for slot_cycle, seen in zip(expected_cycles, observed_cycles):
        if not low <= seen - slot_cycle <= high:
            errors.append("%s: slot at %d reported at %d" % (what, slot_cycle, seen))


def compare(dut, label, sc, exp, obs, model):
    errors = []

    # events reported after the last cycle are not seen
    end = model.cycles
    exp.messages = [item for item in exp.messages if item[1] + 2 < end]
    exp.rejects = [cycle for cycle in exp.rejects if cycle + 2 < end]
    exp.faults = [cycle for cycle in exp.faults if cycle + 2 < end]
    exp.data_slots = [cycle for cycle in exp.data_slots if cycle < end]
    exp.markers = [cycle for cycle in exp.markers if cycle < end]
    exp.lane_trains = [item for item in exp.lane_trains if item[0] < end]
    exp.peer_trains = [cycle for cycle in exp.peer_trains if cycle < end]
    if obs.reset_valid:
        errors.append("flit presented in reset at %s" % obs.reset_valid[:4])
    if obs.disabled_new:
        errors.append("flit first presented after the first DISABLED cycle at %s" % obs.disabled_new[:4])

    # flits in order, each presented from the cycle after its last chunk
    if len(exp.flits) != len(obs.flits):
        errors.append("flits: expected %d, got %d" % (len(exp.flits), len(obs.flits)))
    for index, (want, got) in enumerate(zip(exp.flits, obs.flits)):
        if want[0] != got[0]:
            errors.append("flit %d: data differs (presented at %s)" % (index, got[1]))
            break
        if want[1] != got[1]:
            errors.append("flit %d: presented at %s, expected %s" % (index, got[1], want[1]))
            break
    if exp.drops != obs.drops:
        errors.append("drops: expected %d, got %d" % (exp.drops, obs.drops))

    # One drop pulse in the cycle after each drop. Drops of lost chunks are
    # counted above but their cycles are not compared.
    lost = list(exp.lost_drop_cycles)
    timed = []
    for cycle in exp.drop_cycles:
        if cycle in lost:
            lost.remove(cycle)
        else:
            timed.append(cycle)
    missing = [cycle for cycle in timed if cycle < end and cycle not in obs.drop_cycles]
    if missing:
        errors.append("drop pulses: none at %s of %d pulses at %s" % (
            missing[:6], len(obs.drop_cycles), obs.drop_cycles[:8]))
    if not exp.lost_drop_cycles and sorted(cycle for cycle in timed if cycle < end) != obs.drop_cycles:
        extra = sorted(set(obs.drop_cycles) - set(timed))
        errors.append("drop pulses at %s, where the model has no drop" % extra[:6])

    # every cycle of presentation
    if sorted(exp.valid) != sorted(obs.valid):
        missing = sorted(set(exp.valid) - set(obs.valid))
        extra = sorted(set(obs.valid) - set(exp.valid))
        errors.append("m_rx_valid: low at %s, high at %s, against the model" % (missing[:6], extra[:6]))
    changed = [cycle for cycle in sorted(obs.valid) if cycle in exp.valid and obs.valid[cycle] != exp.valid[cycle]]
    if changed:
        errors.append("m_rx_data differs from the presented flit at %s" % changed[:6])

    # control messages within 2 cycles of their slot, in slot order
    if [m for m, _ in exp.messages] != [m for m, _ in obs.messages]:
        first = next((index for index, (want, got) in enumerate(zip(exp.messages, obs.messages))
                      if want[0] != got[0]), min(len(exp.messages), len(obs.messages)))
        errors.append("messages differ from index %d of %d/%d: expected %s, got %s" % (
            first, len(exp.messages), len(obs.messages),
            ["%08x@%d" % item for item in exp.messages[max(0, first - 2):first + 4]],
            ["%08x@%d" % item for item in obs.messages[max(0, first - 2):first + 4]]))
    else:
        within([c for _, c in exp.messages], [c for _, c in obs.messages], 1, 2, "message", errors)
    within(exp.rejects, obs.rejects, 1, 2, "reject", errors)
    within(exp.faults, obs.faults, 1, 2, "fault", errors)
    if exp.markers != obs.markers:
        errors.append("markers: expected %s, got %s" % (exp.markers, obs.markers))
    for cycle, width in exp.width_at.items():
        if obs.width.get(cycle) != width:
            errors.append("width at %d: expected %d, got %s" % (cycle, width, obs.width.get(cycle)))
    if exp.data_slots != obs.data_slots:
        errors.append("data slots: expected %d, got %d, first difference near %s" % (
            len(exp.data_slots), len(obs.data_slots),
            next((e for e, o in zip(exp.data_slots, obs.data_slots) if e != o), None)))
    if sorted(exp.lane_trains) != sorted(obs.lane_trains):
        errors.append("lane TRAIN reports differ: missing %s, extra %s" % (
            sorted(set(exp.lane_trains) - set(obs.lane_trains))[:6],
            sorted(set(obs.lane_trains) - set(exp.lane_trains))[:6]))
    for cycle, found in exp.train_found.items():
        if cycle < model.cycles and obs.train_found.get(cycle) != found:
            errors.append("found width at %d: expected %d, got %s" % (
                cycle, found, obs.train_found.get(cycle)))
    if exp.peer_trains != obs.peer_trains:
        errors.append("peer TRAIN: expected %s, got %s" % (exp.peer_trains, obs.peer_trains))

    # deskew requests answered within 2 cycles
    if len(exp.dsk) != len(obs.dsk):
        errors.append("deskew answers: expected %s, got %s" % (exp.dsk, obs.dsk))
    else:
        for (request, fit), (seen, got_fit) in zip(exp.dsk, obs.dsk):
            if not 1 <= seen - request <= 2 or bool(fit) != bool(got_fit):
                errors.append("deskew request at %d: fit %s, answered at %d with %d" % (
                    request, fit, seen, got_fit))

    # L0s exit done before the first data slot of the exit
    if len(exp.exit_data) != len(obs.exit_done):
        errors.append("exit done: expected %d, got %s" % (len(exp.exit_data), obs.exit_done))
    else:
        for data_cycle, done in zip(exp.exit_data, obs.exit_done):
            if done > data_cycle:
                errors.append("exit done at %d, data slot at %d" % (done, data_cycle))

    dut._log.info("%s: %d flits, %d drops, %d messages, %d rejects, %d faults, %d markers, "
                  "realigned by %s", label, len(obs.flits), obs.drops, len(obs.messages),
                  len(obs.rejects), len(obs.faults), len(obs.markers), exp.realign_steps)
    assert not errors, "%s: %s" % (label, "; ".join(errors[:6]))


# scenario building blocks

def bring_up(sc, width, start=0, train_slots=22, request=16):
    """Reset, TRAIN on the lanes of the width, a training alignment, then L0."""
    if start == 0:
        sc.set_level(0, rst_n=0, link_state=LINK_TRAINING, rx_check_en=0, rx_peer_idle=0)
        sc.set_level(4, rst_n=1)
    sc.width = width
    first = sc.now
    sc.train(train_slots, lanes=LANES_OF[width], found=sc.rng.randrange(4))
    sc.pulse(first + request, dsk_train_req=1, dsk_train_width=width)
    sc.idle(3)
    on = sc.now + max(sc.latency) + 1
    sc.set_level(on, link_state=LINK_L0, rx_check_en=1)
    return on


def finish(sc, tail=14):
    # stop before the end of the stream reaches the aligned slot
    sc.idle(tail)
    cycles = sc.now + min(sc.latency)
    sc.idle(8)
    return cycles


def arm(sc, width, tag, lead=6):
    sc.pulse(sc.now - lead if sc.now > lead else 0, rx_arm=1, rx_arm_width=width, rx_arm_tag=tag)


def start_clock(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())


# tests

@cocotb.test()
async def test_deskew_delays(dut):
    """Every lane delay 0 to 2 at x8, x4 and x2 with mixed traffic."""
    start_clock(dut)
    patterns = [[0] * 8, [2] * 8, [0, 1, 2, 0, 1, 2, 0, 1], [2, 1, 0, 2, 1, 0, 2, 1],
                [1, 0, 0, 2, 2, 1, 0, 2]]
    rng = rng_for("deskew")
    patterns.append([rng.randrange(3) for _ in range(8)])
    for width in WIDTHS:
        for pattern in patterns:
            sc = Scenario(rng_for("deskew%d%s" % (width, pattern)), LANE_W, skews=pattern)
            bring_up(sc, width)
            sc.traffic(30)
            cycles = finish(sc)
            await run_scenario(dut, sc, cycles, "deskew %s %s" % (WIDTH_NAMES[width], pattern))


@cocotb.test()
async def test_full_width(dut):
    """x8 and x2 traffic at the lane width of the build."""
    start_clock(dut)
    for width in (X8, X2) if HAS_X2 else (X8, X4):
        sc = Scenario(rng_for("full%d" % width), LANE_W)
        bring_up(sc, width)
        sc.traffic(24)
        cycles = finish(sc)
        await run_scenario(dut, sc, cycles, "traffic %s" % WIDTH_NAMES[width])


@cocotb.test()
async def test_vote(dut):
    """Accepted below half corrupted, refused at exactly half, at each width."""
    start_clock(dut)
    for width in WIDTHS:
        rng = rng_for("vote%d" % width)
        sc = Scenario(rng, LANE_W)
        bring_up(sc, width)
        lanes = LANES_OF[width]
        half = lanes // 2
        for kind in ("crc", "other", "crc", "other"):
            for corrupted in range(half + 1):
                for lower in (True, False):
                    chosen = list(range(corrupted)) if lower else rng.sample(range(lanes), corrupted)
                    sc.control(corrupt={lane: kind for lane in chosen})
                    sc.flit()
        cycles = finish(sc)
        await run_scenario(dut, sc, cycles, "vote %s" % WIDTH_NAMES[width])


def upshift_lanes(sc, old_width, new_width, latest=False):
    """Wake the new lanes with TRAIN at a latency inside the window."""
    mask = 0
    for lane in range(LANES_OF[old_width], LANES_OF[new_width]):
        sc.set_latency(lane, 5 if latest else 3 + sc.rng.randrange(3))
        mask |= 1 << lane
    sc.train_lanes |= mask
    return mask


@cocotb.test()
async def test_marker_switch(dut):
    """Armed markers: x8 to x4 to x2 and back up with later-only alignment."""
    start_clock(dut)
    round_skews = [[0] * 8, None, [0] * 8, [1] * 8]
    for round_index, skews in enumerate(round_skews):
        rng = rng_for("marker%d" % round_index)
        sc = Scenario(rng, LANE_W, skews=skews)
        bring_up(sc, X8)
        sc.traffic(8)
        tag = 0
        steps = ((X8, X4), (X4, X2), (X2, X4), (X4, X8), (X8, X2), (X2, X8))
        if not HAS_X2:
            steps = ((X8, X4), (X4, X8), (X8, X4), (X4, X8))
        for old, new in steps:
            tag = (tag + 1) & 3
            union = 0
            if LANES_OF[new] > LANES_OF[old]:
                union = upshift_lanes(sc, old, new, latest=(round_index == 2))
                sc.traffic(4)
                sc.pulse(sc.now + 6, dsk_up_req=1, dsk_up_width=new)
                sc.traffic(6)
            sc.pulse(sc.now, rx_arm=1, rx_arm_width=new, rx_arm_tag=tag)
            sc.traffic(3)
            if round_index == 1 and old == X4 and new == WIDTHS[-1 if HAS_X2 else 0]:
                # local retraining leaves the receiver armed
                sc.set_level(sc.now, link_state=LINK_TRAINING, rx_check_en=0)
                sc.traffic(2)
                sc.marker(new, tag, union=union)
                sc.traffic(3)
                sc.set_level(sc.now + 8, link_state=LINK_L0, rx_check_en=1)
            else:
                sc.marker(new, tag, union=union)
            sc.traffic(8)
        cycles = finish(sc)
        await run_scenario(dut, sc, cycles, "marker round %d" % round_index)


@cocotb.test()
async def test_marker_lost(dut):
    """Armed receiver: a marker or another control slot failing the vote stops
    delivery, reports the drops, and a retraining brings it back."""
    start_clock(dut)
    for width in WIDTHS:
        for case in ("marker", "idle", "marker_other", "idle_then_idle", "idle_then_marker"):
            rng = rng_for("lost%d%s" % (width, case))
            sc = Scenario(rng, LANE_W)
            bring_up(sc, width)
            sc.traffic(6, control_share=0.2)
            new = [other for other in WIDTHS if other != width][-1]
            sc.pulse(sc.now, rx_arm=1, rx_arm_width=new, rx_arm_tag=2)
            sc.traffic(4, control_share=0.0)
            lanes = LANES_OF[width]
            corrupt = {lane: "crc" for lane in rng.sample(range(lanes), lanes // 2)}
            if case == "marker":
                sc.marker(new, 2, corrupt=corrupt)
            elif case == "marker_other":
                sc.marker(new, 2, corrupt={lane: "crc" for lane in range(lanes // 2)})
            else:
                # a failed control slot; the slot right after it is not decoded
                sc.control(lambda counter: make_message(IDLE, counter), corrupt=corrupt)
                if case == "idle_then_idle":
                    sc.idle()
                elif case == "idle_then_marker":
                    sc.marker(new, 2)
            sc.traffic(6, control_share=0.0)
            # peer retrains at the new width
            sc.set_level(sc.now, link_state=LINK_TRAINING, rx_check_en=0)
            sc.pulse(sc.now, rx_disarm=1)
            bring_up(sc, sc.width, start=sc.now)
            sc.traffic(10)
            cycles = finish(sc)
            await run_scenario(dut, sc, cycles, "lost %s %s" % (case, WIDTH_NAMES[width]))


@cocotb.test()
async def test_framing(dut):
    """Block-type disagreement, control inside a flit, unarmed and wrong markers."""
    start_clock(dut)
    cases = ("type", "inside", "unarmed", "wrong_tag", "wrong_width", "disarmed", "unchecked")
    for width in WIDTHS:
        for case in cases:
            rng = rng_for("framing%d%s" % (width, case))
            sc = Scenario(rng, LANE_W)
            bring_up(sc, width)
            sc.traffic(6)
            lanes = LANES_OF[width]
            slots = NUM_LANES // lanes
            other = [choice for choice in WIDTHS if choice != width][-1]
            if case == "type":
                sc.flit(data_fault={rng.randrange(slots): rng.randrange(lanes)})
            elif case == "inside":
                if slots > 1:
                    sc.flit(slots_sent=rng.randrange(1, slots))
                sc.idle()
            elif case == "unarmed":
                sc.marker(other, 1)
                sc.width = width
            elif case == "wrong_tag":
                sc.pulse(sc.now, rx_arm=1, rx_arm_width=other, rx_arm_tag=1)
                sc.traffic(3, control_share=0.0)
                sc.marker(other, 3)
                sc.width = width
            elif case == "wrong_width":
                sc.pulse(sc.now, rx_arm=1, rx_arm_width=other, rx_arm_tag=1)
                sc.traffic(3, control_share=0.0)
                sc.marker(width, 1)
            elif case == "disarmed":
                sc.pulse(sc.now, rx_arm=1, rx_arm_width=other, rx_arm_tag=0)
                sc.traffic(2, control_share=0.0)
                sc.pulse(sc.now, rx_disarm=1)
                sc.traffic(2, control_share=0.0)
                sc.marker(other, 0)
                sc.width = width
            elif case == "unchecked":
                # checks off: the slot still halts delivery, without a fault pulse
                sc.set_level(sc.now, rx_check_en=0)
                sc.traffic(2, control_share=0.0)
                sc.flit(data_fault={0: lanes - 1})
            sc.traffic(5, control_share=0.0)
            sc.set_level(sc.now, link_state=LINK_TRAINING, rx_check_en=0)
            bring_up(sc, width, start=sc.now)
            sc.traffic(8)
            cycles = finish(sc)
            await run_scenario(dut, sc, cycles, "framing %s %s" % (case, WIDTH_NAMES[width]))


@cocotb.test()
async def test_lock_loss(dut):
    """Loss of lock or idle on an active lane, with status delayed like data."""
    start_clock(dut)
    for width in WIDTHS:
        for case in ("lock", "idle", "inactive") if width != X8 else ("lock", "idle"):
            rng = rng_for("lock%d%s" % (width, case))
            skews = [rng.randrange(3) for _ in range(8)]
            sc = Scenario(rng, LANE_W, skews=skews)
            bring_up(sc, width)
            sc.traffic(8)
            lanes = LANES_OF[width]
            if case == "inactive":
                sc.unlock(lanes, sc.now + 2, sc.now + 6)
            else:
                # the earliest lane shows the loss up to 2 cycles before the slot
                lane = min(range(lanes), key=lambda index: sc.latency[index])
                if case == "lock":
                    sc.unlock(lane, sc.now + 3, sc.now + 5)
                else:
                    sc.idle_detect(lane, sc.now + 3, sc.now + 5)
            sc.traffic(10, control_share=0.1)
            sc.set_level(sc.now, link_state=LINK_TRAINING, rx_check_en=0)
            bring_up(sc, width, start=sc.now)
            sc.traffic(8)
            cycles = finish(sc)
            await run_scenario(dut, sc, cycles, "lock %s %s" % (case, WIDTH_NAMES[width]))


@cocotb.test()
async def test_ready_holds(dut):
    """Receive-ready holds of 1 to 5 cycles drop whole flits."""
    start_clock(dut)
    for width in WIDTHS:
        rng = rng_for("ready%d" % width)
        sc = Scenario(rng, LANE_W)
        bring_up(sc, width)
        sc.traffic(4)
        for length in (1, 2, 3, 4, 5, 1, 2, 3, 4, 5):
            start = sc.now + max(sc.latency) + rng.randrange(4)
            sc.traffic(6, control_share=0.15)
            sc.hold_ready(start, length)
        cycles = finish(sc)
        await run_scenario(dut, sc, cycles, "ready holds %s" % WIDTH_NAMES[width])


@cocotb.test()
async def test_l0s_exit(dut):
    """Peer L0s: idle and loss of lock, FTS realignment later only, data resumes."""
    start_clock(dut)
    for width in WIDTHS:
        for round_index in range(3):
            rng = rng_for("l0s%d%d" % (width, round_index))
            sc = Scenario(rng, LANE_W, skews=[0] * 8 if round_index else None)
            bring_up(sc, width)
            sc.traffic(8)
            lanes = LANES_OF[width]
            eidle_slot = sc.control(lambda counter: make_message(EIDLE, counter, 0))
            sc.idle(8)
            # the power controller follows two cycles after the EIDLE message
            follow = eidle_slot + max(sc.latency) + 3
            sc.set_level(follow, rx_check_en=0, rx_peer_idle=1)
            sc.quiet(12 + rng.randrange(8))
            for lane in range(lanes):
                sc.set_latency(lane, 3 + (2 if round_index == 2 and lane == 0 else rng.randrange(3)))
            first_fts = sc.now
            fts_count = 6
            sc.exit_fts.append((first_fts, fts_count))
            for lane in range(lanes):
                if rng.random() < 0.5:
                    sc.unlock(lane, first_fts, first_fts)
            sc.fts(fts_count)
            sc.traffic(10)
            sc.set_level(sc.now, rx_peer_idle=0, rx_check_en=1)
            sc.traffic(6)
            cycles = finish(sc)
            await run_scenario(dut, sc, cycles, "l0s exit %s round %d" % (
                WIDTH_NAMES[width], round_index))


@cocotb.test()
async def test_l0s_exit_late_lock(dut):
    """L0s exit where the last lane to lock, one cycle earlier or later than
    before, delivers only the last FTS of the run, in its first locked cycle:
    that FTS places it, and the first data slot is delivered."""
    start_clock(dut)
    for width in WIDTHS:
        for change in (1, -1):
            rng = rng_for("late%d%d" % (width, change))
            sc = Scenario(rng, LANE_W, skews=[1] * 8)
            bring_up(sc, width)
            sc.traffic(8)
            lanes = LANES_OF[width]
            eidle_slot = sc.control(lambda counter: make_message(EIDLE, counter, 0))
            sc.idle(8)
            follow = eidle_slot + max(sc.latency) + 3
            sc.set_level(follow, rx_check_en=0, rx_peer_idle=1)
            sc.quiet(12)
            last = lanes - 1
            sc.set_latency(last, sc.latency[last] + change)
            first_fts = sc.now
            fts_count = 8
            sc.exit_fts.append((first_fts, fts_count))
            for lane in range(lanes):
                sc.unlock(lane, first_fts, first_fts + (fts_count - 2 if lane == last else 0))
            sc.fts(fts_count)
            sc.traffic(10)
            sc.set_level(sc.now, rx_peer_idle=0, rx_check_en=1)
            sc.traffic(6)
            cycles = finish(sc)
            exp = await run_scenario(dut, sc, cycles, "l0s late lock %s %+d" % (WIDTH_NAMES[width], change))
            assert exp.exit_data and not exp.faults, "l0s late lock: the model expects no exit or a fault"


def flits_between(sc, first, last):
    """Flits with a chunk sent in sender cycles first to last - 1."""
    return {sc.meta[cycle]["flit"] for cycle in range(first, last) if sc.meta[cycle]["kind"] == "data"}


@cocotb.test()
async def test_loss_reported(dut):
    """After a receive fault every flit that still arrives is dropped and
    reported once, until the peer trains, also across a lost marker."""
    start_clock(dut)
    for width in WIDTHS:
        for case in ("lock", "marker_lock", "marker_vote"):
            rng = rng_for("loss%d%s" % (width, case))
            sc = Scenario(rng, LANE_W)
            bring_up(sc, width)
            sc.traffic(6, control_share=0.1)
            lanes = LANES_OF[width]
            new = [other for other in WIDTHS if other != width][-1]
            if case == "lock":
                fault = sc.now + 1
                lane = rng.randrange(lanes)
                sc.traffic(1, control_share=0.0)
                sc.unlock(lane, fault, fault + 5)
            else:
                sc.pulse(sc.now, rx_arm=1, rx_arm_width=new, rx_arm_tag=1)
                sc.traffic(3, control_share=0.0)
                fault = sc.now
                if case == "marker_lock":
                    # the lane fails in the marker slot itself
                    lane = rng.randrange(min(lanes, LANES_OF[new]))
                    sc.unlock(lane, fault, fault + 5)
                    sc.marker(new, 1)
                else:
                    sc.marker(new, 1, corrupt={lane: "crc" for lane in range(lanes // 2)})
            sc.traffic(12, control_share=0.0)
            train_start = sc.now
            sc.set_level(sc.now + max(sc.latency), link_state=LINK_TRAINING, rx_check_en=0)
            sc.pulse(sc.now, rx_disarm=1)
            bring_up(sc, sc.width, start=sc.now)
            sc.traffic(6)
            cycles = finish(sc)
            exp = await run_scenario(dut, sc, cycles, "loss %s %s" % (case, WIDTH_NAMES[width]))
            # independent of the model: every flit sent from the fault to the TRAIN is reported
            lost = flits_between(sc, fault, train_start)
            assert exp.drops == len(lost), "loss %s %s: model expects %d drops for %d flits" % (
                case, WIDTH_NAMES[width], exp.drops, len(lost))


@cocotb.test()
async def test_l0s_exit_abandoned(dut):
    """Peer L0s exit with too few FTS blocks: the receiver never realigns,
    the power control gives up and training starts. Nothing from the exit is
    delivered, and the flits that arrived are reported."""
    start_clock(dut)
    for width in WIDTHS:
        rng = rng_for("abandon%d" % width)
        sc = Scenario(rng, LANE_W)
        bring_up(sc, width)
        sc.traffic(8)
        lanes = LANES_OF[width]
        eidle_slot = sc.control(lambda counter: make_message(EIDLE, counter, 0))
        sc.idle(8)
        follow = eidle_slot + max(sc.latency) + 3
        sc.set_level(follow, rx_check_en=0, rx_peer_idle=1)
        sc.quiet(12)
        first_fts = sc.now
        sc.exit_fts.append((first_fts, 2))
        # every FTS arrives before lock, so no lane gets an offset
        for lane in range(lanes):
            sc.unlock(lane, first_fts, first_fts + 1)
        sc.fts(2)
        first_data = sc.now
        sc.traffic(8, control_share=0.0)
        give_up = sc.now + max(sc.latency)
        sc.set_level(give_up, rx_peer_idle=0, link_state=LINK_TRAINING)
        sc.traffic(4, control_share=0.0)
        train_start = sc.now
        bring_up(sc, width, start=sc.now)
        sc.traffic(6)
        cycles = finish(sc)
        exp = await run_scenario(dut, sc, cycles, "l0s abandoned %s" % WIDTH_NAMES[width])
        # independent of the model: the flits of the exit are all reported
        lost = flits_between(sc, first_data, train_start)
        assert exp.drops == len(lost), "l0s abandoned %s: model expects %d drops for %d flits" % (
            WIDTH_NAMES[width], exp.drops, len(lost))
        assert not exp.exit_data, "l0s abandoned %s: the model expects an exit" % WIDTH_NAMES[width]


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset in mid-traffic with a flit held, then training and traffic again."""
    start_clock(dut)
    for width in WIDTHS:
        rng = rng_for("reset%d" % width)
        sc = Scenario(rng, LANE_W)
        bring_up(sc, width)
        sc.traffic(10)
        mid = sc.now + max(sc.latency) - 2
        sc.hold_ready(mid - 2, 4)
        sc.traffic(3)
        sc.set_level(mid, rst_n=0, link_state=LINK_TRAINING, rx_check_en=0)
        sc.set_level(mid + 3, rst_n=1)
        bring_up(sc, width, start=sc.now)
        sc.traffic(10)
        cycles = finish(sc)
        await run_scenario(dut, sc, cycles, "reset %s" % WIDTH_NAMES[width])


@cocotb.test()
async def test_disable(dut):
    """DISABLED drops the flit in assembly but keeps the presented flit, then retrains."""
    start_clock(dut)
    for width in (X8, X4):
        rng = rng_for("disable%d" % width)
        sc = Scenario(rng, LANE_W)
        bring_up(sc, width)
        sc.traffic(10, control_share=0.0)
        mid = sc.now + max(sc.latency) - 3
        sc.hold_ready(mid - 1, 2)
        sc.traffic(4, control_share=0.0)
        sc.set_level(mid, link_state=LINK_DISABLED, rx_check_en=0)
        sc.set_level(mid + 4, link_state=LINK_TRAINING)
        bring_up(sc, width, start=sc.now)
        sc.traffic(8)
        cycles = finish(sc)
        await run_scenario(dut, sc, cycles, "disable %s" % WIDTH_NAMES[width])


def expect_held(exp, payload, first, release, label):
    """The model presents the flit from first and holds it until release."""
    for cycle in range(first, release + 1):
        assert exp.valid.get(cycle) == payload, "%s: the model does not hold the flit at %d" % (label, cycle)
    assert exp.valid.get(first - 1) != payload, "%s: the model presents the flit before %d" % (label, first)
    assert exp.valid.get(release + 1) != payload, "%s: the model keeps the flit after %d" % (label, release)


@cocotb.test()
async def test_disable_hold(dut):
    """Receive ready held low across DISABLED: the presented flit stays
    presented, unchanged, and is taken when ready rises, in DISABLED or after
    the next training. A later flit in assembly is dropped whole and
    reported, and a flit whose last chunk came in the cycle before DISABLED
    is presented in the first DISABLED cycle."""
    start_clock(dut)
    placements = ("partial", "late_drop", "late_present")
    for width in WIDTHS:
        lanes = LANES_OF[width]
        slots = NUM_LANES // lanes
        for placement in placements:
            if placement == "partial" and slots == 1:
                continue
            for release_in in ("disabled", "l0"):
                label = "disable hold %s %s %s" % (WIDTH_NAMES[width], placement, release_in)
                rng = rng_for("disablehold%d%s%s" % (width, placement, release_in))
                sc = Scenario(rng, LANE_W)
                bring_up(sc, width)
                sc.traffic(4, control_share=0.0)
                latency = max(sc.latency[:lanes])

                # the flit held across DISABLED
                if placement == "late_present":
                    sc.idle(rng.randrange(3))
                held_id, held_slots = sc.flit()
                present = held_slots[-1] + latency + 1
                dropped = []
                if placement == "late_present":
                    disable = present
                else:
                    for _ in range(rng.randrange(3)):
                        dropped.append(sc.flit()[0])
                    later_id, later_slots = sc.flit()
                    dropped.append(later_id)
                    if placement == "partial":
                        written = 1 + rng.randrange(slots - 1)
                        disable = later_slots[written - 1] + latency + 1
                    else:
                        disable = later_slots[-1] + latency + 1
                sc.set_level(disable, link_state=LINK_DISABLED, rx_check_en=0)
                training = disable + 6
                sc.set_level(training, link_state=LINK_TRAINING)
                while sc.now + latency <= training:
                    sc.idle()

                # back to L0, with flits arriving during the hold
                on = bring_up(sc, width, start=sc.now)
                if release_in == "disabled":
                    release = disable + 1 + rng.randrange(4)
                else:
                    sc.traffic(3, control_share=0.0)
                    release = on + latency + 2 + rng.randrange(8)
                sc.traffic(8, control_share=0.2)
                sc.hold_ready(present, release - present)
                cycles = finish(sc)

                exp = await run_scenario(dut, sc, cycles, label)
                expect_held(exp, sc.flits[held_id], present, release, label)
                if placement == "late_present":
                    assert present == disable, label
                else:
                    # each later flit of the hold is reported, the one in assembly by DISABLED
                    reports = [cycle for cycle in exp.drop_cycles if cycle <= disable + 1]
                    assert len(reports) >= len(dropped), "%s: the model drops %s" % (label, reports)
                    assert reports[-1] == (disable + 1 if placement == "partial" else disable), \
                        "%s: the model reports the last drop at %d" % (label, reports[-1])


@cocotb.test()
async def test_deskew_fit(dut):
    """A spread of 3 cycles does not fit the buffers, at training and upshift."""
    start_clock(dut)
    rng = rng_for("fit")
    skews = [0, 1, 2, 0, 1, 2, 0, 1]
    sc = Scenario(rng, LANE_W, skews=skews)
    sc.set_latency(5, 6)
    bring_up(sc, X4)
    sc.traffic(6)
    upshift_lanes(sc, X4, X8)
    sc.set_latency(6, 2)
    sc.traffic(6)
    sc.pulse(sc.now, dsk_up_req=1, dsk_up_width=X8)
    sc.traffic(4)
    sc.pulse(sc.now, dsk_train_req=1, dsk_train_width=X8)
    sc.traffic(6)
    cycles = finish(sc)
    await run_scenario(dut, sc, cycles, "fit")


@cocotb.test()
async def test_peer_train(dut):
    """TRAIN from the peer on the active lanes disarms and is reported."""
    start_clock(dut)
    rng = rng_for("peer")
    sc = Scenario(rng, LANE_W)
    bring_up(sc, X8)
    sc.traffic(6)
    sc.pulse(sc.now, rx_arm=1, rx_arm_width=X4, rx_arm_tag=1)
    sc.traffic(4)
    sc.train(4)
    sc.set_level(sc.now + max(sc.latency) + 1, link_state=LINK_TRAINING, rx_check_en=0)
    sc.train(4)
    bring_up(sc, X8, start=sc.now)
    sc.traffic(4)
    # the marker now arrives unarmed
    sc.marker(X4, 1)
    sc.width = X8
    sc.traffic(4)
    cycles = finish(sc)
    await run_scenario(dut, sc, cycles, "peer train")


def l0s_episode(sc, rng):
    """EIDLE, guard, electrical idle, relock on FTS and data again."""
    lanes = LANES_OF[sc.width]
    eidle_slot = sc.control(lambda counter: make_message(EIDLE, counter, 0))
    sc.idle(8)
    sc.set_level(eidle_slot + max(sc.latency) + 3, rx_check_en=0, rx_peer_idle=1)
    sc.quiet(10 + rng.randrange(8))
    for lane in range(lanes):
        sc.set_latency(lane, 3 + rng.randrange(3))
    first_fts = sc.now
    sc.exit_fts.append((first_fts, 6))
    for lane in range(lanes):
        if rng.random() < 0.3:
            sc.unlock(lane, first_fts, first_fts)
    sc.fts(6)
    sc.traffic(4)
    sc.set_level(sc.now, rx_peer_idle=0, rx_check_en=1)


def width_episode(sc, rng, tag):
    """One armed width change to a random other width."""
    old = sc.width
    new = rng.choice([width for width in WIDTHS if width != old])
    union = 0
    if LANES_OF[new] > LANES_OF[old]:
        union = upshift_lanes(sc, old, new)
        sc.traffic(4)
        sc.pulse(sc.now + 6, dsk_up_req=1, dsk_up_width=new)
        sc.traffic(6)
    sc.pulse(sc.now, rx_arm=1, rx_arm_width=new, rx_arm_tag=tag)
    sc.traffic(2 + rng.randrange(4))
    sc.marker(new, tag, union=union)


@cocotb.test()
async def test_random_mix(dut):
    """Random episodes of traffic, holds, corrupted control slots, width
    changes and L0s exits, with no fault expected."""
    start_clock(dut)
    for round_index in range(4):
        rng = rng_for("mix%d" % round_index)
        sc = Scenario(rng, LANE_W)
        bring_up(sc, rng.choice(WIDTHS))
        sc.traffic(6)
        tag = 0
        for _ in range(14):
            episode = rng.choice(("traffic", "holds", "vote", "width", "l0s"))
            if episode == "traffic":
                sc.traffic(6 + rng.randrange(10), control_share=rng.random() * 0.5)
            elif episode == "holds":
                start = sc.now + max(sc.latency) + rng.randrange(6)
                sc.hold_ready(start, 1 + rng.randrange(5))
                sc.traffic(8)
            elif episode == "vote":
                lanes = LANES_OF[sc.width]
                below = rng.randrange((lanes + 1) // 2)
                chosen = rng.sample(range(lanes), below)
                sc.control(corrupt={lane: rng.choice(("crc", "other")) for lane in chosen})
                sc.traffic(2)
            elif episode == "width":
                tag = (tag + 1) & 3
                width_episode(sc, rng, tag)
                sc.traffic(4)
            else:
                l0s_episode(sc, rng)
        cycles = finish(sc)
        exp = await run_scenario(dut, sc, cycles, "random mix %d" % round_index)
        assert not exp.faults, "random mix %d: the scenario itself has faults" % round_index
