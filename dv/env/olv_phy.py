"""PHY-and-channel model joining two ports, one lane bus per direction."""

from collections import deque

from olv_blocks import BLOCK_MASK, Block
from olv_const import NUM_LANES, PS_OFF, PS_P0, PS_P0S, PS_P1

ALL_LANES = (1 << NUM_LANES) - 1


def lane_mask(lanes):
    mask = 0
    for lane in lanes:
        mask |= 1 << lane
    return mask


def pack_pstates(states):
    value = 0
    for lane, state in enumerate(states):
        value |= (state & 3) << (2 * lane)
    return value


def unpack_pstates(value):
    return [(value >> (2 * lane)) & 3 for lane in range(NUM_LANES)]


class PhyConfig:
    """Latencies of the PHY model, in cycles."""

    def __init__(self, rng, lane_w=40):
        self.base_latency = 4
        self.skew = 2
        self.redraw_on_relock = True
        self.lock_time = (10, 40)
        self.relock_time = (2, 5)
        self.p0s_exit_latency = rng.randint(4, 16)
        self.p0s_entry_latency = (1, 3)
        self.wake_latency = {PS_P1: (12, 30), PS_OFF: (20, 50)}
        self.sleep_latency = (2, 6)
        self.rx_latency = (2, 8)

    def draw_latency(self, rng):
        return self.base_latency + rng.randint(0, self.skew)

    def pick(self, rng, span):
        return rng.randint(span[0], span[1])


class LanePower:
    """Power-state handshake of one direction of one port's lanes."""

    def __init__(self, rng, config, is_tx):
        self.rng = rng
        self.config = config
        self.is_tx = is_tx
        self.state = [PS_OFF] * NUM_LANES
        self.request = [PS_OFF] * NUM_LANES
        self.target = [None] * NUM_LANES
        self.countdown = [0] * NUM_LANES
        self.stuck = 0
        self.last_request_value = pack_pstates(self.request)
        self.pending = 0
        self.errors = []
        self.sleep_override = None

    def reset(self):
        self.request = [PS_OFF] * NUM_LANES
        self.last_request_value = pack_pstates(self.request)
        for lane in range(NUM_LANES):
            self._schedule(lane, PS_OFF)

    def latency(self, old, new):
        config = self.config
        if self.is_tx and old == PS_P0S and new == PS_P0:
            return config.p0s_exit_latency
        if new == PS_P0S:
            return config.pick(self.rng, config.p0s_entry_latency)
        if new == PS_P0 and old in config.wake_latency:
            return config.pick(self.rng, config.wake_latency[old])
        if new in (PS_P1, PS_OFF):
            return config.pick(self.rng, self.sleep_override or config.sleep_latency)
        return config.pick(self.rng, config.rx_latency)

    def _schedule(self, lane, new):
        if new == self.state[lane]:
            self.target[lane] = None
            self.pending &= ~(1 << lane)
            return
        self.target[lane] = new
        self.countdown[lane] = self.latency(self.state[lane], new)
        self.pending |= 1 << lane

    def update_request(self, value):
        if value == self.last_request_value:
            return
        self.last_request_value = value
        new_request = unpack_pstates(value)
        for lane in range(NUM_LANES):
            new = new_request[lane]
            if new == self.request[lane]:
                continue
            self.request[lane] = new
            if not self.is_tx and new == PS_P0S:
                self.errors.append("lane %d receive request carries P0s" % lane)
            if self.stuck >> lane & 1:
                continue
            self._schedule(lane, new)

    def tick(self):
        """Advance pending transitions; True when a reported state changed."""
        if not self.pending:
            return False
        changed = False
        for lane in range(NUM_LANES):
            if not (self.pending >> lane) & 1:
                continue
            self.countdown[lane] -= 1
            if self.countdown[lane] <= 0:
                self.state[lane] = self.target[lane]
                self.target[lane] = None
                self.pending &= ~(1 << lane)
                changed = True
        return changed

    def mask_in(self, state):
        mask = 0
        for lane in range(NUM_LANES):
            if self.state[lane] == state:
                mask |= 1 << lane
        return mask

    def value(self):
        return pack_pstates(self.state)


class Channel:
    """One direction: the transmit lanes of one port to the receive lanes of the other."""

    def __init__(self, name, rng, config, lane_w):
        self.name = name
        self.rng = rng
        self.config = config
        self.lane_w = lane_w
        self.lane_mask_word = (1 << lane_w) - 1
        depth = config.base_latency + 3
        self.history = deque([(0, 0, 0)] * depth, maxlen=depth)
        self.latency = [config.draw_latency(rng) for _ in range(NUM_LANES)]
        self.locked = 0
        self.lock_count = [0] * NUM_LANES
        self.lock_need = [0] * NUM_LANES
        self.recent_lock = 0
        self.never_lock = 0
        self.forced_unlock = {}
        self.quick_relock = 0
        self.next_latency = {}
        self.held_latency = {}
        self.relock_plan = {}
        self.planned = 0
        self.pending_drops = []
        self.corruptions = []
        self.watchers = []
        self._groups = None

    # fault controls

    def fail_lanes(self, lanes):
        self.never_lock |= lane_mask(lanes)

    def repair_lanes(self, lanes):
        self.never_lock &= ~lane_mask(lanes)

    def drop_lock(self, lanes, cycles, relock_latency=None):
        """Lock loss on lanes for a number of cycles.

        With relock_latency the lanes relock in the short relock time at that
        latency, as after L0s, instead of taking the full lock time.
        """
        for lane in lanes:
            self.forced_unlock[lane] = cycles
            if relock_latency is not None:
                self.next_latency[lane] = relock_latency
                self.quick_relock |= 1 << lane

    def check_latency(self, latency):
        low = self.config.base_latency
        high = low + self.config.skew
        if not low <= latency <= high:
            raise ValueError("%s: latency %d outside the window %d to %d" % (self.name, latency, low, high))

    def hold_latency(self, latencies):
        """Lanes of latencies (lane to cycles) take that latency at every later lock that no relock plan covers."""
        for lane, latency in latencies.items():
            self.check_latency(latency)
            self.held_latency[lane] = latency

    def hold_present_latency(self):
        """Every lane keeps the latency it has now at every later lock."""
        self.hold_latency(dict(enumerate(self.latency)))

    def plan_relock(self, lane, cycles, latency=None):
        """The lane's next short relock reports lock exactly cycles after its phy_rx_eidle falls.

        The lane then delivers at latency, or keeps the one it had when latency
        is None. A lane can't relock in the cycle its electrical idle ends.
        """
        if cycles < 1:
            raise ValueError("%s: relock time %d on lane %d" % (self.name, cycles, lane))
        if latency is not None:
            self.check_latency(latency)
        self.relock_plan[lane] = (cycles, latency)

    def drop_lock_later(self, lanes, start_in, cycles):
        """Lock loss on lanes that starts start_in cycles from now."""
        self.pending_drops.append([start_in, list(lanes), cycles])

    def corrupt(self, block_type, lanes, count=1, skip=0, bits=None, when=None):
        """Flip one bit of the next matching control blocks on the given lanes.

        when, if given, is called with the lowest active lane's block word and
        narrows the match further.
        """
        self.corruptions.append(
            {"type": block_type, "mask": lane_mask(lanes), "count": count, "skip": skip, "bits": bits, "when": when}
        )

    # per-cycle work

    def _apply_corruption(self, data, ctrl, drive):
        active = ctrl & drive
        if not active:
            return data
        first = (active & -active).bit_length() - 1
        block_type = (data >> (first * self.lane_w)) & 0xFF
        for request in self.corruptions:
            if request["count"] <= 0:
                continue
            if request["type"] is not None and request["type"] != block_type:
                continue
            if request["when"] is not None and not request["when"](data >> (first * self.lane_w)):
                continue
            if request["skip"] > 0:
                request["skip"] -= 1
                continue
            request["count"] -= 1
            for lane in range(NUM_LANES):
                if (request["mask"] >> lane) & 1 and (active >> lane) & 1:
                    bit = request["bits"] if request["bits"] is not None else self.rng.randrange(40)
                    data ^= 1 << (lane * self.lane_w + bit)
            break
        self.corruptions = [r for r in self.corruptions if r["count"] > 0]
        return data

    def push(self, data, ctrl, drive):
        if self.corruptions and ctrl:
            data = self._apply_corruption(data, ctrl, drive)
        if self.watchers and ctrl & drive:
            for watcher in self.watchers:
                watcher(data, ctrl & drive)
        self.history.appendleft((data, ctrl, drive))

    def _latency_groups(self):
        if self._groups is None:
            groups = {}
            for lane in range(NUM_LANES):
                delay = self.latency[lane]
                groups[delay] = groups.get(delay, 0) | (1 << lane)
            self._groups = []
            for delay, mask in groups.items():
                word_mask = 0
                for lane in range(NUM_LANES):
                    if (mask >> lane) & 1:
                        word_mask |= self.lane_mask_word << (lane * self.lane_w)
                self._groups.append((delay - 1, mask, word_mask))
        return self._groups

    def output(self):
        """Receive data, block type and far-end drive as seen this cycle."""
        data = 0
        ctrl = 0
        drive = 0
        history = self.history
        for index, mask, word_mask in self._latency_groups():
            entry = history[index]
            data |= entry[0] & word_mask
            ctrl |= entry[1] & mask
            drive |= entry[2] & mask
        return data, ctrl, drive

    def update_lock(self, drive, rx_p0):
        """Lock state of every lane; returns the new lock mask.

        A lane whose far end stopped driving while its receiver stayed in P0
        relocks in the short relock time, as after L0s. Any other lock takes
        the full lock time.
        """
        ready = drive & rx_p0 & ~self.never_lock
        if self.pending_drops:
            for entry in self.pending_drops:
                entry[0] -= 1
                if entry[0] <= 0:
                    self.drop_lock(entry[1], entry[2])
            self.pending_drops = [entry for entry in self.pending_drops if entry[0] > 0]
        forced = 0
        if self.forced_unlock:
            for lane in list(self.forced_unlock):
                forced |= 1 << lane
                self.forced_unlock[lane] -= 1
                if self.forced_unlock[lane] <= 0:
                    del self.forced_unlock[lane]
            ready &= ~forced
        lost = self.locked & ~ready
        if lost:
            self.locked &= ~lost
            self.recent_lock |= lost & ~drive & rx_p0 & ~forced
        self.recent_lock &= rx_p0 & ~forced
        waiting = ready & ~self.locked
        if not waiting:
            if any(self.lock_count):
                self.lock_count = [0] * NUM_LANES
            return self.locked
        for lane in range(NUM_LANES):
            bit = 1 << lane
            if not waiting & bit:
                self.lock_count[lane] = 0
                continue
            if self.lock_count[lane] == 0:
                self.planned &= ~bit
                if (self.recent_lock | self.quick_relock) & bit and lane in self.relock_plan:
                    # the first cycle counted here is the first with phy_rx_eidle low
                    self.lock_need[lane] = self.relock_plan[lane][0] + 1
                    self.planned |= bit
                elif (self.recent_lock | self.quick_relock) & bit:
                    self.lock_need[lane] = self.config.pick(self.rng, self.config.relock_time)
                else:
                    self.lock_need[lane] = self.config.pick(self.rng, self.config.lock_time)
            self.lock_count[lane] += 1
            if self.lock_count[lane] >= self.lock_need[lane]:
                fast = self.recent_lock & bit
                self.locked |= bit
                self.lock_count[lane] = 0
                self.recent_lock &= ~bit
                self.quick_relock &= ~bit
                if self.planned & bit:
                    self.planned &= ~bit
                    latency = self.relock_plan.pop(lane)[1]
                    if latency is None:
                        continue
                    self.latency[lane] = latency
                elif fast and not self.config.redraw_on_relock:
                    continue
                elif lane in self.next_latency:
                    self.latency[lane] = self.next_latency.pop(lane)
                elif lane in self.held_latency:
                    self.latency[lane] = self.held_latency[lane]
                else:
                    self.latency[lane] = self.config.draw_latency(self.rng)
                self._groups = None
        return self.locked

def split_words(data, mask, lane_w):
    words = {}
    for lane in range(NUM_LANES):
        if (mask >> lane) & 1:
            words[lane] = (data >> (lane * lane_w)) & BLOCK_MASK
    return words


def first_block(data, mask, lane_w):
    """The control block on the lowest lane of mask."""
    if not mask:
        return None
    lane = (mask & -mask).bit_length() - 1
    return Block(data >> (lane * lane_w))
