"""The quiesce acknowledgement of Olivares-RPL against its idle conditions, as far as they show at the ports."""

import cocotb

from rpl_directed import make_bench, wait_quiet
from rpl_flit import SEQ_MOD, T_ACK, T_DATA
from rpl_model import RUNNING
from rpl_traffic import CheckError

CREDIT_MOD = 512


class IdleMonitor:
    """Fails on ll_quiesce_ack at one port in a cycle after one where the port was busy.

    Busy is judged from the ports alone: own DATA flits not yet
    acknowledged, credits of the peer used and not returned, payloads
    written to the receive buffer and not delivered, or delivered counts
    not yet sent. The state after the transfers of cycle t is the layer's
    state in cycle t + 1, so an acknowledgement in cycle t needs the state
    after cycle t - 2 to be idle.
    """

    def __init__(self, bench, port):
        self.bench = bench
        self.port = port
        self.rules = bench.rules[port.name]
        # made after bring-up, with payloads possibly taken in this cycle
        self.running = port.model.state == RUNNING
        self.busy_history = [None, None]
        self.acks = 0
        self.idle_cycles = 0
        self.reasons = {}
        bench.watch[port.name].taken_hooks.append(self.on_taken)
        port.listeners.append(self.on_presented)
        bench.hooks.append(self.on_cycle)
        self.restart()

    def restart(self):
        self.taken_base = list(self.port.sender.taken_per_vc)
        self.freed = [0] * 4
        self.seen = set()
        self.written = 0
        self.delivered = 0

    def on_taken(self, cycle, flit):
        if not (self.running and flit.good and flit.kind in (T_DATA, T_ACK)):
            return
        if flit.credit is not None:
            vc, count = flit.credit
            self.freed[vc] = count
        if flit.kind == T_DATA:
            key = (flit.vc, flit.payload)
            if key not in self.seen:
                self.seen.add(key)
                self.written += 1

    def on_presented(self, cycle, vc, data, transfer):
        if transfer and self.running:
            self.delivered += 1

    def busy(self):
        """(kind, detail) of every busy condition that shows at the ports."""
        reasons = []
        rules = self.rules
        if rules.acked != rules.new_count % SEQ_MOD:
            reasons.append(("unacknowledged", "own flits from %d to %d unacknowledged"
                            % (rules.acked, rules.new_count % SEQ_MOD)))
        sender = self.port.sender
        for vc in range(self.bench.num_vc):
            out = (sender.taken_per_vc[vc] - self.taken_base[vc] - self.freed[vc]) % CREDIT_MOD
            if out:
                reasons.append(("credits out", "%d credits of VC %d out" % (out, vc)))
        if self.written != self.delivered:
            reasons.append(("receive buffer", "%d payloads in the receive buffer" % (self.written - self.delivered)))
        for vc in range(self.bench.num_vc):
            if rules.credit_sent.get(vc, 0) != rules.delivered[vc] % CREDIT_MOD:
                reasons.append(("freed count unsent", "VC %d freed count %d unsent"
                                % (vc, rules.delivered[vc] % CREDIT_MOD)))
        return reasons

    def on_cycle(self, cycle):
        port = self.port
        running = port.model.state == RUNNING and not port.in_reset
        if running and not self.running:
            self.restart()
            self.busy_history = [None, None]
        self.running = running
        if not running:
            self.busy_history = [None, None]
            return
        state = self.busy()
        before = self.busy_history[0]
        if port.quiesce_ack:
            self.acks += 1
            if before:
                self.bench.fail("port %s: ll_quiesce_ack with %s two cycles before"
                                % (port.name, ", ".join(detail for _, detail in before)))
        if not state:
            self.idle_cycles += 1
        for kind, _ in state:
            self.reasons[kind] = self.reasons.get(kind, 0) + 1
        self.busy_history = [self.busy_history[1], state]


async def request_windows(bench, count, lengths):
    """ll_quiesce_req held high for windows of random length, without going on to L1."""
    link = bench.link
    for _ in range(count):
        await bench.cycles(bench.rng.randint(*lengths))
        while link.busy:
            await bench.cycles(1)
        link.busy = True
        link.quiesce_req = 1
        await bench.cycles(bench.rng.randint(*lengths))
        link.quiesce_req = 0
        link.busy = False


@cocotb.test()
@cocotb.parametrize(faults=[False, True])
async def ack_only_when_idle(dut, faults):
    """Bursts both ways under random request windows and L1 episodes: no acknowledgement while a port is busy."""
    bench = await make_bench(dut, variant=1 + faults)
    monitors = [IdleMonitor(bench, port) for port in bench.ports]
    if faults:
        for channel in (bench.channel_ab, bench.channel_ba):
            channel.corrupt_rate = 0.01
            channel.lose_rate = 0.005
    for phase in range(12):
        for port in bench.ports:
            port.sender.set_rate(bench.rng.choice((0.0, 0.02, 0.1, 0.5)),
                                 limit=port.sender.taken_total + bench.rng.randint(1, 30))
            port.receiver.randomize()
        if phase % 4 == 3:
            # the burst is let go first, so that both ends can go idle
            for port in bench.ports:
                port.sender.set_rate(0.0)
            await bench.link.quiesce_episode(bench.rng.randint(10, 60), wait_limit=1500)
        else:
            await request_windows(bench, 6, (5, 80))
    for channel in (bench.channel_ab, bench.channel_ba):
        channel.corrupt_rate = channel.lose_rate = 0.0
    await wait_quiet(bench)
    bench.final_checks()
    for monitor in monitors:
        print("MEASURE quiesce at %s%s: ll_quiesce_ack in %d cycles, %d idle running cycles, busy for %s"
              % (monitor.port.name, " with faults" if faults else "", monitor.acks, monitor.idle_cycles,
                 sorted(monitor.reasons)))
        if not monitor.acks or len(monitor.reasons) < 4:
            raise CheckError("bench: port %s acknowledged in %d cycles and was busy only for %s"
                             % (monitor.port.name, monitor.acks, sorted(monitor.reasons)))
    if not bench.link.episodes["quiesce"]:
        raise CheckError("bench: no request went on to L1")
