"""Cycle model of the activity monitor and idle-timer bank."""

# Codes from the interface specification, sections Registers (link states,
# transmit L0s substates).
LINK_L0 = 2
TXS_L0 = 0

L0S_MAX = (1 << 12) - 1
L1_MAX = (1 << 19) - 1


class ActivityModel:
    """Timer bank as the design description states it.

    Each timer counts the cycles of its condition: the transmit direction idle
    in L0 (or the transmit exit run), the receive exit run, and both
    directions idle in L0. The count restarts whenever the condition is false.
    The counted cycle whose number equals the programmed value is the expiry
    cycle (a value of 0 or 1 makes every counted cycle one). The expiry pulse
    is high in the cycle after it, and the count starts again from zero. A
    busy cycle is not counted, so activity in the expiry cycle gives no pulse
    and restarts the count.
    """

    def __init__(self):
        self.reset()

    def reset(self):
        self.tx_count = 0
        self.rx_count = 0
        self.l1_count = 0
        self.outputs = {
            "act_tx_l0s_expire": 0,
            "act_tx_exit_expire": 0,
            "act_rx_exit_expire": 0,
            "act_l1_expire": 0,
        }

    @staticmethod
    def _timer(count, counting, limit):
        if not counting:
            return 0, False
        if count + 1 >= limit:
            return 0, True
        return count + 1, False

    def step(self, inputs):
        """Advance one clock edge with the inputs seen before it."""
        in_l0 = inputs["link_state"] == LINK_L0
        tx_busy = inputs["tx_busy"]
        rx_busy = inputs["rx_busy"]
        tx_run = inputs["tx_tmr_exit_run"]
        rx_run = inputs["rx_tmr_exit_run"]

        tx_idle = in_l0 and inputs["tx_l0s_state"] == TXS_L0 and not tx_busy
        tx_limit = inputs["cfg_l0s_exit_timeout"] if tx_run else inputs["cfg_l0s_idle"]
        self.tx_count, tx_expire = self._timer(self.tx_count, tx_run or tx_idle, tx_limit)

        self.rx_count, rx_expire = self._timer(self.rx_count, rx_run, inputs["cfg_l0s_exit_timeout"])

        l1_idle = in_l0 and not tx_busy and not rx_busy
        self.l1_count, l1_expire = self._timer(self.l1_count, l1_idle, inputs["cfg_l1_idle"])

        assert self.tx_count <= L0S_MAX and self.rx_count <= L0S_MAX and self.l1_count <= L1_MAX

        self.outputs = {
            "act_tx_l0s_expire": int(tx_expire and not tx_run),
            "act_tx_exit_expire": int(tx_expire and tx_run),
            "act_rx_exit_expire": int(rx_expire),
            "act_l1_expire": int(l1_expire),
        }
        return self.outputs

    def run(self, inputs, cycles, first_cycle, pulses):
        """Step the same inputs for a number of cycles, noting pulse cycles."""
        for offset in range(cycles):
            outputs = self.step(inputs)
            for name, value in outputs.items():
                if value:
                    pulses[name].append(first_cycle + offset)
