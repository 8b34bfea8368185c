"""Peer transmitter, lane channel and reference model for the receive path bench."""

from collections import defaultdict

NUM_LANES = 8

IDLE = 0x87
TRAIN = 0x99
FTS = 0x1E
CFG = 0xAA
WREQ = 0x2D
WACK = 0x33
WNAK = 0xB4
MARKER = 0x4B
L1REQ = 0xCC
L1ACK = 0xD2
L1NAK = 0x55
EIDLE = 0xE1

# messages replicated on every active lane, used as random traffic
VOTED_TYPES = [IDLE, CFG, WREQ, WACK, WNAK, L1REQ, L1ACK, L1NAK, EIDLE]

WIDTH_NONE = 0
X2 = 1
X4 = 2
X8 = 3
LANES_OF = {WIDTH_NONE: 0, X2: 2, X4: 4, X8: 8}
HALF_OF = {X2: 1, X4: 2, X8: 4}

LINK_DISABLED = 0
LINK_TRAINING = 1
LINK_L0 = 2


def crc8(message):
    """CRC-8 x^8+x^2+x+1, preset 0xFF, message bit 31 first."""
    crc = 0xFF
    for index in range(31, -1, -1):
        feedback = ((crc >> 7) & 1) ^ ((message >> index) & 1)
        crc = (crc << 1) & 0xFF
        if feedback:
            crc ^= 0x07
    return crc


def make_message(block_type, slot, payload=0):
    return (block_type & 0xFF) | ((slot & 7) << 8) | ((payload & 0x1FFFFF) << 11)


def make_block(message):
    return (message & 0xFFFFFFFF) | (crc8(message) << 32)


def block_type(word):
    return word & 0xFF


def block_ok(word):
    return crc8(word & 0xFFFFFFFF) == ((word >> 32) & 0xFF)


class Arrival:
    """What the PHY shows on one lane in one cycle."""

    __slots__ = ("word", "ctrl", "lock", "eidle", "sent")

    def __init__(self, word, ctrl, lock, eidle, sent):
        self.word = word
        self.ctrl = ctrl
        self.lock = lock
        self.eidle = eidle
        self.sent = sent


class Scenario:
    """A peer transmitter writing slots on a common cycle timeline, the lane
    channel that delays them, and the control inputs of the receive path.

    Sender cycle t reaches lane i of the receiver at cycle t + latency.
    """

    def __init__(self, rng, lane_w, skews=None, base_latency=3):
        self.rng = rng
        self.lane_w = lane_w
        self.phase = rng.randrange(8)
        if skews is None:
            skews = [rng.randrange(3) for _ in range(NUM_LANES)]
        self.latency = [base_latency + skew for skew in skews]
        self.sends = []
        self.meta = []
        self.latencies = []
        self.unlocked = set()
        self.garbled = set()
        self.width = X8
        self.train_lanes = 0
        self.guard = {}
        self.levels = defaultdict(dict)
        self.pulses = defaultdict(dict)
        self.ready_low = set()
        self.exit_fts = []
        self.next_flit = 0
        self.flits = {}

    # timeline helpers
    @property
    def now(self):
        return len(self.sends)

    def slot_counter(self, cycle):
        return (cycle + self.phase) % 8

    def set_level(self, cycle, **values):
        self.levels[cycle].update(values)

    def pulse(self, cycle, **values):
        self.pulses[cycle].update(values)

    def hold_ready(self, cycle, length):
        for offset in range(length):
            self.ready_low.add(cycle + offset)

    def set_latency(self, lane, latency):
        self.latency[lane] = latency

    def random_upper(self):
        if self.lane_w <= 40:
            return 0
        return self.rng.getrandbits(self.lane_w - 40) << 40

    # one sender slot
    def _emit(self, active, meta):
        lanes = [None] * NUM_LANES
        counter = self.slot_counter(self.now)
        for lane in range(NUM_LANES):
            if active[lane] is not None:
                lanes[lane] = active[lane]
            elif self.train_lanes >> lane & 1:
                lanes[lane] = (self._train_word(lane, counter, 0), 1)
            elif self.guard.get(lane, 0) > 0:
                lanes[lane] = (make_block(make_message(IDLE, counter)) | self.random_upper(), 1)
                self.guard[lane] -= 1
        self.sends.append(lanes)
        self.meta.append(meta)
        self.latencies.append(list(self.latency))
        return self.now - 1

    def _train_word(self, lane, counter, found, block=TRAIN):
        payload = (lane & 7) | ((found & 3) << 3)
        return make_block(make_message(block, counter, payload)) | self.random_upper()

    def train(self, count, lanes=NUM_LANES, found=0):
        for _ in range(count):
            counter = self.slot_counter(self.now)
            active = [None] * NUM_LANES
            for lane in range(lanes):
                active[lane] = (self._train_word(lane, counter, found), 1)
            self._emit(active, {"kind": "train"})

    def fts(self, count):
        for _ in range(count):
            counter = self.slot_counter(self.now)
            active = [None] * NUM_LANES
            for lane in range(LANES_OF[self.width]):
                active[lane] = (self._train_word(lane, counter, 0, FTS), 1)
            self._emit(active, {"kind": "fts"})

    def quiet(self, count):
        for _ in range(count):
            self._emit([None] * NUM_LANES, {"kind": "quiet"})

    def control(self, message_fn=None, corrupt=None, block_override=None):
        """Control slot on the active lanes. corrupt maps lane to 'crc',
        'other' (a different valid message) or 'data' (block type bit 0)."""
        counter = self.slot_counter(self.now)
        if message_fn is None:
            block = self.rng.choice(VOTED_TYPES)
            message = make_message(block, counter, self.rng.getrandbits(10))
        else:
            message = message_fn(counter)
        word = make_block(message)
        active = [None] * NUM_LANES
        corrupt = corrupt or {}
        for lane in range(LANES_OF[self.width]):
            lane_word = word
            ctrl = 1
            kind = corrupt.get(lane)
            if kind == "crc":
                lane_word ^= 1 << self.rng.randrange(40)
            elif kind == "other":
                lane_word = make_block(message ^ (1 << (11 + self.rng.randrange(21))))
            elif kind == "data":
                ctrl = 0
            if block_override is not None and lane in block_override:
                lane_word = block_override[lane]
            active[lane] = (lane_word | self.random_upper(), ctrl)
        return self._emit(active, {"kind": "ctrl", "message": message, "corrupt": dict(corrupt)})

    def idle(self, count=1):
        for _ in range(count):
            self.control(lambda counter: make_message(IDLE, counter))

    def marker(self, width, tag, corrupt=None, union=0):
        """MARKER on the union of the old active lanes and the lanes in
        'union', then the new width applies to the next slot."""
        counter = self.slot_counter(self.now)
        message = make_message(MARKER, counter, (width & 3) | ((tag & 3) << 2))
        word = make_block(message)
        active = [None] * NUM_LANES
        corrupt = corrupt or {}
        old = LANES_OF[self.width]
        for lane in range(NUM_LANES):
            if lane < old or (union >> lane & 1):
                lane_word = word
                if corrupt.get(lane) == "crc":
                    lane_word ^= 1 << self.rng.randrange(40)
                active[lane] = (lane_word | self.random_upper(), 1)
        new = LANES_OF[width]
        for lane in range(new, old):
            self.guard[lane] = 8
        self.train_lanes &= ~((1 << new) - 1)
        index = self._emit(active, {"kind": "ctrl", "message": message, "corrupt": dict(corrupt)})
        self.width = width
        return index

    def flit(self, data_fault=None, slots_sent=None):
        """One flit at the current width. data_fault maps a slot index of the
        flit to a lane whose block-type bit is flipped."""
        lanes = LANES_OF[self.width]
        flit_id = self.next_flit
        self.next_flit += 1
        chunks = [self.rng.getrandbits(self.lane_w) for _ in range(NUM_LANES)]
        payload = 0
        for index, chunk in enumerate(chunks):
            payload |= chunk << (index * self.lane_w)
        self.flits[flit_id] = payload
        slots = NUM_LANES // lanes
        indices = []
        for slot in range(slots if slots_sent is None else slots_sent):
            active = [None] * NUM_LANES
            for lane in range(lanes):
                ctrl = 0
                if data_fault is not None and data_fault.get(slot) == lane:
                    ctrl = 1
                active[lane] = (chunks[slot * lanes + lane], ctrl)
            indices.append(self._emit(active, {"kind": "data", "flit": flit_id, "chunk": slot,
                                                "last": slot == slots - 1}))
        return flit_id, indices

    def traffic(self, count, control_share=0.3):
        for _ in range(count):
            if self.rng.random() < control_share:
                self.control()
            else:
                self.flit()

    # channel
    def unlock(self, lane, first, last):
        """Sender cycles first..last of the lane arrive with lock low."""
        for cycle in range(first, last + 1):
            self.unlocked.add((lane, cycle))

    def idle_detect(self, lane, first, last):
        """Sender cycles first..last of the lane arrive with idle detected."""
        for cycle in range(first, last + 1):
            self.garbled.add((lane, cycle))

    def arrivals(self, cycles):
        """Per cycle, per lane Arrival records."""
        rng = self.rng
        table = [[Arrival(rng.getrandbits(self.lane_w), rng.randrange(2), 0, 1, None)
                  for _ in range(NUM_LANES)] for _ in range(cycles)]
        for cycle, lanes in enumerate(self.sends):
            for lane, entry in enumerate(lanes):
                if entry is None:
                    continue
                arrival = cycle + self.latencies[cycle][lane]
                if arrival >= cycles:
                    continue
                if (lane, cycle) in self.garbled:
                    table[arrival][lane] = Arrival(entry[0], entry[1], 1, 1, cycle)
                elif (lane, cycle) in self.unlocked:
                    table[arrival][lane] = Arrival(rng.getrandbits(self.lane_w), rng.randrange(2),
                                                   0, 0, None)
                else:
                    table[arrival][lane] = Arrival(entry[0], entry[1], 1, 0, cycle)
        return table


class Expected:
    def __init__(self):
        self.flits = []
        self.valid = {}
        self.drops = 0
        self.drop_cycles = []
        self.lost_drop_cycles = []
        self.messages = []
        self.rejects = []
        self.markers = []
        self.faults = []
        self.data_slots = []
        self.lane_trains = []
        self.peer_trains = []
        self.dsk = []
        self.width_at = {}
        self.exit_data = []
        self.train_found = {}
        self.realign_steps = []


class RxModel:
    """Slot-level model of the receive path, written from the interface
    specification and the design description.

    The model follows the sender's slots in order. A slot reaches the
    assembly at its sender cycle plus the aligned latency, which is the
    latency of the latest active lane.
    """

    def __init__(self, scenario, cycles):
        self.sc = scenario
        self.cycles = cycles
        self.table = scenario.arrivals(cycles)
        self.exp = Expected()
        self.reset_release = 0

    def _reset_state(self):
        self.width = WIDTH_NONE
        self.latency = None
        self.last_slot = -1
        self.halted = True
        self.armed = None
        self.pending = None
        self.chunks = 0
        self.marked = False
        self.presented = None
        self.present_cycle = None
        self.vote_abort_next = False
        self.vote_switch = None
        self.count_width = None
        self.tainted = set()
        self.exit_wait = False
        self.exit_view = False
        self.peer_idle = 0
        self.exit_start = 0
        self.lane_phase = [0] * NUM_LANES
        self.lane_flits = [0] * NUM_LANES

    def _train_offsets(self, cycle, lanes):
        """Latency of the latest valid TRAIN or FTS on each lane before cycle,
        kept while the lane stays locked."""
        result = {}
        for lane in range(lanes):
            latest = None
            for arrival in range(self.reset_release, cycle):
                record = self.table[arrival][lane]
                if not record.lock:
                    latest = None
                    continue
                word = record.word & ((1 << 40) - 1)
                if (self._settled(arrival, lane) and record.ctrl and block_ok(word) and block_type(word) in (TRAIN, FTS)
                        and (word >> 11) & 7 == lane):
                    latest = arrival - record.sent
            if latest is None:
                return None
            result[lane] = latest
        return result

    def run(self):
        sc = self.sc
        exp = self.exp
        levels = {"rst_n": 0, "link_state": LINK_TRAINING, "rx_check_en": 0, "rx_peer_idle": 0}
        self._reset_state()
        for cycle in range(self.cycles):
            levels.update(sc.levels.get(cycle, {}))
            pulses = sc.pulses.get(cycle, {})
            ready = 0 if cycle in sc.ready_low else 1

            # raw TRAIN reports, one cycle after arrival
            if levels["rst_n"]:
                found = None
                for lane in range(NUM_LANES):
                    record = self.table[cycle][lane]
                    word = record.word & ((1 << 40) - 1)
                    if (self._settled(cycle, lane) and record.ctrl and block_ok(word)
                            and block_type(word) == TRAIN and (word >> 11) & 7 == lane):
                        exp.lane_trains.append((cycle + 1, lane))
                        if found is None:
                            found = (word >> 14) & 3
                            exp.train_found[cycle + 1] = found
            if not levels["rst_n"]:
                if self.reset_release != cycle:
                    self._prune(cycle)
                self._reset_state()
                self.reset_release = cycle + 1
                continue

            disabled = levels["link_state"] == LINK_DISABLED
            check_en = levels["rx_check_en"]
            exit_start = levels["rx_peer_idle"] and not self.peer_idle
            self.peer_idle = levels["rx_peer_idle"]
            # the exit realignment lands inside the FTS run, whose slots the
            # model ignores, so any cycle there gives the same result
            # the FTS run of this exit is the latest one started
            started = [entry for entry in sc.exit_fts if entry[0] <= cycle]
            if self.exit_wait == "wait" and started:
                for first_fts, fts_count in [max(started)]:
                    lanes = LANES_OF[self.width]
                    new_latency = max(self.latency, max(sc.latencies[first_fts][lane]
                                                        for lane in range(lanes)))
                    fresh = all(self._valid_fts(lane, self.exit_start, cycle)
                                for lane in range(lanes))
                    if cycle >= first_fts + new_latency + 3 and fresh:
                        exp.realign_steps.append(new_latency - self.latency)
                        self.latency = new_latency
                        self.exit_wait = False
                        self.exit_view = False
                        self.pending = None
                        exp.exit_data.append(first_fts + fts_count + new_latency)

            self._slot(cycle, check_en, disabled, ready, exit_start)

            # control inputs act at the end of the cycle
            if pulses.get("rx_arm"):
                self.armed = (pulses["rx_arm_width"], pulses["rx_arm_tag"])
            if pulses.get("rx_disarm"):
                self.armed = None
            if pulses.get("dsk_train_req"):
                width = pulses["dsk_train_width"]
                offsets = self._train_offsets(cycle, LANES_OF[width])
                fit = (offsets is not None and not disabled
                       and max(offsets.values()) - min(offsets.values()) <= 2)
                exp.dsk.append((cycle, fit))
                if fit:
                    if self.chunks:
                        self._drop(cycle + 1)
                    self.chunks = 0
                    self.marked = False
                    self.width = width
                    self.latency = max(offsets.values())
                    self.halted = False
                    self.count_width = None
                    self.tainted = set()
                    self.pending = None
                    self.exit_wait = False
                    self.exit_view = False
            if pulses.get("dsk_up_req"):
                width = pulses["dsk_up_width"]
                lanes = LANES_OF[width]
                offsets = self._train_offsets(cycle, lanes)
                fit = False
                if offsets is not None and self.latency is not None:
                    target = max(self.latency, max(offsets.values()))
                    fit = all(0 <= target - value <= 2 for value in offsets.values())
                    if fit:
                        self.pending = target
                    else:
                        self.pending = None
                exp.dsk.append((cycle, fit))
            if exit_start and self.width != WIDTH_NONE and not disabled:
                self.exit_wait = "wait"
                self.exit_view = True
                self.exit_start = cycle + 1
                self.lane_phase = [0] * NUM_LANES
                self.lane_flits = [0] * NUM_LANES
            if not levels["rx_peer_idle"]:
                # an exit given up by the power control halts until training
                if self.exit_wait and not disabled:
                    self.halted = True
                self.exit_wait = False
            if disabled:
                self.width = WIDTH_NONE
                self.halted = True
                self.count_width = None
                self.tainted = set()
                self.armed = None
                self.exit_wait = False
                self.exit_view = False
                self.pending = None
                if self.chunks:
                    self._drop(cycle + 1)
                self.chunks = 0
                self.marked = False
        return exp

    def _valid_fts(self, lane, first, last):
        """A valid FTS arrived on the lane in cycles first to last - 1."""
        for arrival in range(first, last):
            record = self.table[arrival][lane]
            word = record.word & ((1 << 40) - 1)
            if (self._settled(arrival, lane) and record.ctrl and block_ok(word)
                    and block_type(word) == FTS and (word >> 11) & 7 == lane):
                return True
        return False

    def _settled(self, arrival, lane):
        """Locked in this cycle, after the reset release. The word of the
        first locked cycle already comes at the new latency."""
        return arrival >= self.reset_release and self.table[arrival][lane].lock

    def _prune(self, cycle):
        """Reports that a reset starting at cycle swallows. Registered
        outputs still show their value in the first reset cycle, the drop
        pulse is gated."""
        exp = self.exp
        exp.messages = [item for item in exp.messages if item[1] + 2 <= cycle]
        exp.rejects = [slot for slot in exp.rejects if slot + 2 <= cycle]
        exp.faults = [slot for slot in exp.faults if slot + 1 <= cycle]
        exp.markers = [report for report in exp.markers if report <= cycle]
        exp.data_slots = [report for report in exp.data_slots if report <= cycle]
        exp.peer_trains = [report for report in exp.peer_trains if report <= cycle]
        kept = [report for report in exp.drop_cycles if report < cycle]
        exp.drops -= len(exp.drop_cycles) - len(kept)
        exp.drop_cycles = kept
        exp.lost_drop_cycles = [report for report in exp.lost_drop_cycles if report < cycle]

    def _drop(self, cycle, lost=False):
        """A drop reported at cycle. The model counts lost chunks at its own
        slot timing, which need not be the cycle in which the design ends
        such a flit, so only the number of those drops is exact."""
        self.exp.drops += 1
        self.exp.drop_cycles.append(cycle)
        if lost:
            self.exp.lost_drop_cycles.append(cycle)

    def _slot(self, cycle, check_en, disabled, ready, follow_start=False):
        exp = self.exp
        # A presented flit stays presented in every link state, DISABLED too,
        # until ready takes it.
        held = self.presented is not None and not ready
        if self.presented is not None:
            exp.valid[cycle] = self.presented
        if self.presented is not None and ready:
            exp.flits.append((self.presented, self.present_cycle))
            self.presented = None
        vote_abort = self.vote_abort_next
        self.vote_abort_next = False
        if vote_abort:
            self.halted = True

        if self.width == WIDTH_NONE or self.latency is None:
            return
        lanes = LANES_OF[self.width]
        if self.exit_view:
            # From the start of an L0s exit until it applies or training
            # aligns, every lane shows the word that arrived two cycles ago.
            sender = None
            records = [self.table[cycle - 2][lane] for lane in range(lanes)]
        else:
            sender = cycle - self.latency
            if sender <= self.last_slot or sender < 0 or sender >= len(self.sc.sends):
                return
            self.last_slot = sender
            records = []
            for lane in range(lanes):
                delay = self.latency - self.sc.latencies[sender][lane]
                if 0 <= delay <= 2:
                    records.append(self.table[cycle - delay][lane])
                else:
                    records.append(Arrival(0, 0, 0, 1, None))

        # aligned TRAIN on an active lane disarms, even while halted
        train_seen = any(
            record.lock and record.ctrl and block_ok(record.word & ((1 << 40) - 1))
            and block_type(record.word) == TRAIN and (record.word >> 11) & 7 == lane
            for lane, record in enumerate(records))
        if train_seen:
            if check_en:
                exp.peer_trains.append(cycle + 1)

        if disabled:
            if train_seen:
                self.armed = None
            return
        # the slot of the cycle in which following starts is not used
        if follow_start and not self.halted:
            if train_seen:
                self.armed = None
            return
        if self.exit_wait or (self.halted and not vote_abort):
            self._lost(cycle, sender, records, False)
            if train_seen:
                self.armed = None
            return
        bad = any(not record.lock or record.eidle for record in records)
        ctrl_bits = {record.ctrl for record in records}
        abort = False
        if bad or len(ctrl_bits) != 1:
            abort = True
        elif ctrl_bits == {1} and self.chunks:
            abort = True
        if vote_abort:
            # slot after a failed control slot: never delivered, counted as lost
            switched = self.vote_switch is not None
            if switched:
                self.count_width = self.vote_switch
            self.vote_switch = None
            self._lost(cycle, sender, records, switched)
            if train_seen:
                self.armed = None
            return
        if abort:
            if check_en:
                exp.faults.append(cycle)
            self.halted = True
            self._lost(cycle, sender, records, False)
            if train_seen:
                self.armed = None
            return
        if ctrl_bits == {0}:
            self._data(cycle, sender, records, held)
        else:
            self._control(cycle, sender, records, check_en)
        if train_seen:
            self.armed = None

    def _lost(self, cycle, sender, records, switched):
        """A slot from the fault on: a trusted lane of the counting width with
        data makes it a chunk of a dropped flit, anything else ends the flit."""
        width = self.count_width or self.width
        good = [record.lock and not record.eidle for record in records]
        if sender is None:
            self._lost_by_lane(cycle, records, good, width)
            return
        trusted = [good[lane] and lane not in self.tainted for lane in range(len(records))]
        # the lowest trusted lane of the counting width decides
        chunk = False
        for lane in range(min(len(records), LANES_OF[width])):
            if trusted[lane]:
                chunk = not records[lane].ctrl
                break
        marker_part = False
        if self.armed is not None and not chunk and sender is not None:
            expected = make_block(make_message(MARKER, self.sc.slot_counter(sender),
                                               (self.armed[0] & 3) | ((self.armed[1] & 3) << 2)))
            marker_part = any(trusted[lane] and (records[lane].word & ((1 << 40) - 1)) == expected
                              for lane in range(len(records)))
        if not self.exit_wait:
            for lane in range(len(records)):
                if not good[lane]:
                    self.tainted.add(lane)
        if chunk:
            self.chunks += 1
            if self.chunks * LANES_OF[width] == NUM_LANES:
                self.chunks = 0
                self.marked = False
                self._drop(cycle + 1, lost=True)
            else:
                self.marked = True
            return
        if self.chunks:
            self._drop(cycle + 1, lost=True)
        self.chunks = 0
        self.marked = False
        if marker_part and not switched and not self.exit_wait:
            self.count_width = self.armed[0]

    def _lost_by_lane(self, cycle, records, good, width):
        """The lanes of an L0s exit are not aligned, so each lane counts the
        flits it starts, and a drop is reported whenever one lane is ahead."""
        slots = NUM_LANES // LANES_OF[width]
        reported = max(self.lane_flits)
        for lane in range(min(len(records), LANES_OF[width])):
            if good[lane] and not records[lane].ctrl:
                if self.lane_phase[lane] == 0:
                    self.lane_flits[lane] += 1
                self.lane_phase[lane] = (self.lane_phase[lane] + 1) % slots
            else:
                self.lane_phase[lane] = 0
        if max(self.lane_flits) > reported:
            self._drop(cycle + 1, lost=True)

    def _data(self, cycle, sender, records, held):
        exp = self.exp
        exp.data_slots.append(cycle + 1)
        lanes = LANES_OF[self.width]
        if self.chunks == 0:
            self.assembly = [None] * NUM_LANES
        mark = self.marked or held
        for lane in range(lanes):
            self.assembly[self.chunks * lanes + lane] = records[lane].word
        self.chunks += 1
        if self.chunks * lanes == NUM_LANES:
            self.chunks = 0
            self.marked = False
            if mark:
                self._drop(cycle + 1)
            else:
                payload = 0
                for index, chunk in enumerate(self.assembly):
                    payload |= chunk << (index * self.sc.lane_w)
                # the slots seen must rebuild the flit the peer sent
                meta = self.sc.meta[sender]
                assert meta["kind"] == "data" and payload == self.sc.flits[meta["flit"]], (
                    "model assembled a flit the peer did not send, slot %d" % sender)
                self.presented = payload
                self.present_cycle = cycle + 1
        else:
            self.marked = mark

    def _control(self, cycle, sender, records, check_en):
        exp = self.exp
        lanes = LANES_OF[self.width]
        half = HALF_OF[self.width]
        mask40 = (1 << 40) - 1
        words = [record.word & mask40 for record in records]
        valid = [block_ok(word) for word in words]

        # armed marker compare on the whole expected block
        marker_hit = False
        if self.armed is not None:
            slot = self.sc.slot_counter(sender)
            expected = make_block(make_message(MARKER, slot,
                                               (self.armed[0] & 3) | ((self.armed[1] & 3) << 2)))
            matches = sum(1 for word in words if word == expected)
            marker_hit = matches > half

        per_lane = any(valid[lane] and block_type(words[lane]) in (TRAIN, FTS)
                       for lane in range(lanes))
        winner = None
        if not per_lane:
            for lane in range(lanes):
                if not valid[lane]:
                    continue
                count = sum(1 for other in range(lanes)
                            if valid[other] and (words[other] & 0xFFFFFFFF) == (words[lane] & 0xFFFFFFFF))
                if count > half:
                    winner = words[lane] & 0xFFFFFFFF
                    break
        armed_now = self.armed is not None
        if marker_hit:
            exp.markers.append(cycle + 1)
            self.width = self.armed[0]
            self.armed = None
            if self.pending is not None:
                exp.realign_steps.append(self.pending - self.latency)
                self.latency = self.pending
                self.pending = None
            exp.width_at[cycle + 1] = self.width
        if per_lane:
            return
        if winner is None:
            exp.rejects.append(cycle)
            if armed_now:
                if check_en:
                    exp.faults.append(cycle)
                self.vote_abort_next = True
                # a marker seen on some lane still switched the peer
                if any(word == expected for word in words):
                    self.vote_switch = self.armed[0]
            return
        if block_type(winner) == MARKER and not marker_hit:
            if check_en:
                exp.faults.append(cycle)
            self.vote_abort_next = True
            self.vote_switch = (winner >> 11) & 3
            return
        exp.messages.append((winner, cycle))
