"""PHY-and-channel model of the stack bench, which can also corrupt data words."""

from olv_const import BT_MARKER, NUM_LANES
from olv_phy import Channel, lane_mask

BIT = "bit"
BURST = "burst"
WORD = "word"


class DataCorruption:
    __slots__ = ("mask", "mode", "count", "skip", "when", "before_marker", "hits")

    def __init__(self, mask, mode, count, skip, when, before_marker):
        self.mask = mask
        self.mode = mode
        self.count = count
        self.skip = skip
        self.when = when
        self.before_marker = before_marker
        self.hits = []


class StackChannel(Channel):
    """One direction of the PHY model with corruption of data words on chosen lanes.

    A request corrupts the next data slots that carry a word on one of its
    lanes: one bit, a burst of 2 to 32 bits or the whole word of every such
    lane. With before_marker it waits for the data slot sent just before a
    MARKER block instead, and corrupts it once the MARKER is on the lanes.
    """

    def __init__(self, name, rng, config, lane_w):
        super().__init__(name, rng, config, lane_w)
        self.data_requests = []
        self.data_hits = 0
        self.cycle_of = lambda: 0
        self._previous_data = False

    def corrupt_data(self, lanes, mode=BIT, count=1, skip=0, when=None, before_marker=False):
        request = DataCorruption(lane_mask(lanes), mode, count, skip, when, before_marker)
        self.data_requests.append(request)
        return request

    def _spoil(self, data, lanes, mode):
        for lane in range(NUM_LANES):
            if not lanes >> lane & 1:
                continue
            low = lane * self.lane_w
            if mode == BIT:
                data ^= 1 << (low + self.rng.randrange(self.lane_w))
            elif mode == BURST:
                length = self.rng.randint(2, 32)
                start = self.rng.randrange(self.lane_w - length + 1)
                # first and last bit always flip, so the burst has its full length
                pattern = self.rng.getrandbits(length) | 1 | 1 << (length - 1)
                data ^= pattern << (low + start)
            else:
                data ^= (self.rng.getrandbits(self.lane_w) | 1) << low
        return data

    def _match(self, data, data_lanes, marker):
        for request in self.data_requests:
            if request.count <= 0 or not request.mask & data_lanes:
                continue
            if request.before_marker != marker:
                continue
            if request.when is not None and not request.when(data, data_lanes):
                continue
            if request.skip > 0:
                request.skip -= 1
                continue
            request.count -= 1
            return request
        return None

    def _hit(self, request, lanes, original):
        request.hits.append((self.cycle_of(), lanes, original))
        self.data_hits += 1

    def push(self, data, ctrl, drive):
        data_lanes = drive & ~ctrl
        if self.data_requests:
            if data_lanes:
                request = self._match(data, data_lanes, False)
                if request is not None:
                    lanes = request.mask & data_lanes
                    self._hit(request, lanes, data)
                    data = self._spoil(data, lanes, request.mode)
            elif ctrl & drive and self._previous_data:
                active = ctrl & drive
                first = (active & -active).bit_length() - 1
                if (data >> (first * self.lane_w)) & 0xFF == BT_MARKER:
                    # The data slot before is still in the history, at least
                    # base_latency cycles from the receiver, so it can be
                    # changed now.
                    old_data, old_ctrl, old_drive = self.history[0]
                    old_lanes = old_drive & ~old_ctrl
                    request = self._match(old_data, old_lanes, True)
                    if request is not None:
                        lanes = request.mask & old_lanes
                        self.history[0] = (self._spoil(old_data, lanes, request.mode), old_ctrl, old_drive)
                        self._hit(request, lanes, old_data)
            self.data_requests = [request for request in self.data_requests if request.count > 0]
        self._previous_data = bool(data_lanes)
        super().push(data, ctrl, drive)
