"""Measurement of the width-change and L0s exit targets, as the specification defines them at the pins."""

from collections import deque

from olv_const import BT_IDLE, BT_MARKER, BT_WACK, BT_WREQ

DOWNSHIFT_LIMIT = 8
UPSHIFT_LIMIT = 16
L0S_EXIT_MARGIN = 8


class WidthChangeMeter:
    """Watches one initiator: lane 0 of its transmit lanes and WACK arrival on its receive lanes."""

    def __init__(self, bench, port):
        self.bench = bench
        self.port = port
        port.lane0_history = deque(maxlen=4096)
        self.wack_lanes = {}
        self.wack_complete = {}
        self.downshift_worst = None
        self.upshift_worst = None
        self.failures = []
        self.skipped = 0
        port.rx_watchers.append(self.watch_rx)

    def start(self):
        """Forget earlier WACKs before a new change."""
        self.wack_lanes.clear()
        self.wack_complete.clear()

    def close(self):
        if self.watch_rx in self.port.rx_watchers:
            self.port.rx_watchers.remove(self.watch_rx)
        self.port.lane0_history = None

    def watch_rx(self, cycle, data, mask):
        """Record the cycle by which a WACK has reached every lane that carries it.

        The copies of one WACK arrive within the 2-cycle latency window, on
        exactly the active receive lanes.
        """
        lane_w = self.bench.lane_w
        for lane in range(8):
            if not (mask >> lane) & 1:
                continue
            word = data >> (lane * lane_w)
            if word & 0xFF != BT_WACK:
                continue
            tag = (word >> 13) & 0x3
            first, lanes = self.wack_lanes.get(tag, (cycle, {}))
            if cycle > first + 2:
                continue
            lanes.setdefault(lane, cycle)
            self.wack_lanes[tag] = (first, lanes)
            self.wack_complete[tag] = max(lanes.values())

    def _last_change(self):
        """WREQ and MARKER cycles and the tag of the latest change on lane 0."""
        history = list(self.port.lane0_history)
        marker = None
        for index in range(len(history) - 1, -1, -1):
            if history[index][1] == BT_MARKER:
                marker = index
                break
        if marker is None:
            return None
        wreq = None
        for index in range(marker, -1, -1):
            if history[index][1] == BT_WREQ:
                wreq = index
            if history[index][1] == BT_MARKER and index != marker:
                break
        return history, wreq, marker

    def evaluate(self, old_width, new_width):
        """Check the latest change against its target; returns the measured figure or None."""
        found = self._last_change()
        if found is None:
            self.failures.append("no MARKER seen for a change %d->%d" % (old_width, new_width))
            return None
        history, wreq, marker = found
        if new_width < old_width:
            if wreq is None:
                self.failures.append("no WREQ before the MARKER of a downshift")
                return None
            window = history[wreq : marker + 1]
            if not all(valid for _, _, valid in window):
                self.skipped += 1
                return None
            count = sum(1 for _, kind, _ in window if kind in (BT_IDLE, BT_WREQ, BT_MARKER))
            self.downshift_worst = count if self.downshift_worst is None else max(self.downshift_worst, count)
            if count > DOWNSHIFT_LIMIT:
                self.failures.append(
                    "downshift %d->%d: %d cycles of IDLE, WREQ or MARKER on lane 0 between WREQ (cycle %d) "
                    "and MARKER (cycle %d), limit %d" % (old_width, new_width, count, window[0][0], window[-1][0],
                                                         DOWNSHIFT_LIMIT)
                )
            return count
        marker_cycle = history[marker][0]
        first_data = None
        for cycle, kind, _ in history[marker + 1 :]:
            if kind == "data":
                first_data = cycle
                break
        if first_data is None:
            self.failures.append("upshift: no flit after the MARKER at cycle %d" % marker_cycle)
            return None
        arrivals = [cycle for cycle in self.wack_complete.values() if cycle <= marker_cycle]
        if not arrivals:
            self.failures.append("upshift: no WACK seen on every receive lane before the MARKER")
            return None
        start = max(arrivals)
        if not all(valid for cycle, _, valid in history if start <= cycle <= first_data):
            self.skipped += 1
            return None
        latency = first_data - start
        self.upshift_worst = latency if self.upshift_worst is None else max(self.upshift_worst, latency)
        if latency > UPSHIFT_LIMIT:
            self.failures.append(
                "upshift %d->%d: first new-width flit %d cycles after the WACK (cycle %d), limit %d"
                % (old_width, new_width, latency, start, UPSHIFT_LIMIT)
            )
        return latency
