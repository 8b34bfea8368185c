"""Two-credit level of Olivares-RPL on the pair bench, against a credit model of each port."""

import cocotb

from rpl_bench import Settings
from rpl_directed import make_bench, wait_quiet
from rpl_flit import T_ACK, T_DATA
from rpl_model import INIT, RUNNING
from rpl_traffic import CheckError

CREDIT_MOD = 512
REGION_LIMIT = 256

# small regions, so that credits run out behind the channel's round trip
REGIONS = {1: [3], 2: [2, 5], 4: [0, 1, 2, 5]}


class CreditLevels:
    """The expected tx_credit and tx_credit_two of one port, from what the bench saw at the pins.

    Per VC we count the payloads the layer took and the peer's credit returns
    that it accepted, and take the peer's region size from the last INIT the
    port model took. A return is accepted only when it lies between the last
    freed count and the used count. As the interface specification gives, a
    payload taken in cycle t counts from cycle t + 1 and a return whose flit
    was presented in cycle t from cycle t + 2. The running state is the port
    model's, which the bench checks against tl_up in every cycle.
    """

    def __init__(self, bench, port):
        self.bench = bench
        self.port = port
        self.num_vc = bench.num_vc
        self.running = False
        self.taken_before = list(port.sender.taken_per_vc)
        self.clear()
        self.mismatches = 0
        self.cycles = 0
        self.counts = {"two": 0, "last": 0, "none": 0, "taken_on_two": 0, "taken_on_last": 0, "rises": 0,
                       "falls_on_flush": 0}
        self.two_before = 0
        self.two_handle = getattr(bench.dut, port.prefix + "tx_credit_two")
        check_outputs = port.model.check_outputs

        def checked(cycle, tl_up, flushed, irq):
            check_outputs(cycle, tl_up, flushed, irq)
            self.running = port.model.state == RUNNING

        port.model.check_outputs = checked
        bench.watch[port.name].taken_hooks.append(self.on_flit)
        bench.hooks.append(self.on_cycle)

    def clear(self):
        self.used = [0] * 4
        self.freed = [0] * 4
        self.returned = None
        self.arrived = None

    def peer_sizes(self):
        credits = self.port.model.peer_credits or [0] * 4
        return [min(size, REGION_LIMIT) for size in credits]

    def on_flit(self, cycle, flit):
        # the port model steps after the channel, so its state is the one
        # the flit is handled in
        model = self.port.model
        handled = model.state == RUNNING or model.state == INIT and model.seen
        if handled and flit.good and flit.kind in (T_DATA, T_ACK) and flit.credit is not None:
            self.arrived = flit.credit

    def on_cycle(self, cycle):
        port = self.port
        taken = [now - then for now, then in zip(port.sender.taken_per_vc, self.taken_before)]
        self.taken_before = list(port.sender.taken_per_vc)
        if port.in_reset:
            self.clear()
            self.running = False
            self.two_before = 0
            return

        # levels in this cycle
        credit = int(port.h["tx_credit"].value)
        two = int(self.two_handle.value)
        sizes = self.peer_sizes()
        self.cycles += 1
        for vc in range(self.num_vc):
            in_flight = (self.used[vc] - self.freed[vc]) % CREDIT_MOD
            want_one = int(self.running and in_flight < sizes[vc])
            want_two = int(self.running and in_flight + 2 <= sizes[vc])
            got_one = credit >> vc & 1
            got_two = two >> vc & 1
            if (got_one, got_two) != (want_one, want_two):
                self.mismatches += 1
                if self.mismatches <= 5:
                    self.bench.fail("port %s VC %d: tx_credit %d tx_credit_two %d, model %d and %d "
                                    "(%d in flight of %d, running %d)"
                                    % (port.name, vc, got_one, got_two, want_one, want_two, in_flight, sizes[vc],
                                       self.running))
            if want_two:
                self.counts["two"] += 1
            elif want_one:
                self.counts["last"] += 1
            elif self.running and sizes[vc]:
                self.counts["none"] += 1
            if taken[vc]:
                self.counts["taken_on_two" if got_two else "taken_on_last"] += 1
            if got_two and not self.two_before >> vc & 1:
                self.counts["rises"] += 1
            if self.two_before >> vc & 1 and not got_two and int(port.h["tl_flushed"].value):
                self.counts["falls_on_flush"] += 1
        self.two_before = two

        # counts at the end of the cycle
        if self.returned is not None:
            vc, count = self.returned
            if vc < self.num_vc:
                in_flight = (self.used[vc] - self.freed[vc]) % CREDIT_MOD
                if (count - self.freed[vc]) % CREDIT_MOD <= in_flight:
                    self.freed[vc] = count
        for vc in range(self.num_vc):
            self.used[vc] = (self.used[vc] + taken[vc]) % CREDIT_MOD
        self.returned = self.arrived
        self.arrived = None
        if port.model.state != RUNNING:
            self.clear()

    def require(self, names):
        missing = [name for name in names if not self.counts[name]]
        if missing:
            raise CheckError("port %s: never reached %s (%s)" % (self.port.name, ", ".join(missing), self.counts))


def small_regions(port):
    bench = port.bench
    settings = Settings(bench.num_vc, bench.rx_depth)
    settings.credits = REGIONS[bench.num_vc] + [0] * (4 - bench.num_vc)
    return settings


async def start(dut, variant):
    """A pair with small regions, its levels checked from the first cycle of INIT on."""
    bench = await make_bench(dut, variant=variant, up=False)
    levels = [CreditLevels(bench, port) for port in bench.ports]
    await bench.bring_up(settings=small_regions)
    return bench, levels


def report(bench, levels, name):
    for level in levels:
        if level.mismatches:
            raise CheckError("port %s: %d cycles and VCs off the model" % (level.port.name, level.mismatches))
    total = {key: sum(level.counts[key] for level in levels) for key in levels[0].counts}
    print("MEASURE %s, build %s: %d port cycles checked, %s" % (name, bench.build, sum(level.cycles for level in levels),
                                                                ", ".join("%s %d" % item for item in total.items())))


@cocotb.test()
async def level_under_traffic(dut):
    """Both levels follow the credit model in every cycle of random traffic behind stalling consumers."""
    bench, levels = await start(dut, variant=1)
    for round_index in range(4):
        for port in bench.ports:
            port.sender.set_rate(bench.rng.choice((0.6, 0.9, 1.0)))
            port.receiver.randomize()
        await bench.cycles(800)
    await wait_quiet(bench)
    bench.final_checks()
    for level in levels:
        level.require(("two", "last", "taken_on_two", "taken_on_last", "rises"))
        if bench.num_vc > 1:
            level.require(("none",))
    report(bench, levels, "two-credit level under traffic")


@cocotb.test()
async def level_around_flush_and_init(dut):
    """Both levels follow the model through a disable, the peer's flush, INIT and a reset of one port."""
    bench, levels = await start(dut, variant=2)
    a, b = bench.a, bench.b
    for port in bench.ports:
        port.sender.set_rate(0.9)
        port.receiver.randomize()
    await bench.cycles(400)

    # B disabled with every credit back, so both levels are high when they
    # fall: B flushes at once, A when B's INIT without SEEN arrives after the
    # enable
    await wait_quiet(bench)
    await bench.disable(b)
    await bench.wait_until(lambda: b.flushes == 1, 20, "flush at B")
    await bench.cycles(bench.rng.randint(20, 80))
    await bench.enable(b)
    await bench.wait_until(lambda: a.flushes == 1, 4 * bench.init_bound(), "flush at A")
    await bench.wait_running(4 * bench.init_bound() + 400)
    for port in bench.ports:
        port.sender.set_rate(0.9)
        port.receiver.randomize()
    await bench.cycles(400)

    # reset of A with its link, while traffic runs
    await bench.reset_port(a, 10, 40)
    await bench.wait_running(4 * bench.init_bound() + 400)
    await bench.cycles(400)
    await wait_quiet(bench)
    bench.final_checks()
    for level in levels:
        level.require(("two", "taken_on_two", "rises"))
    if not any(level.counts["falls_on_flush"] for level in levels):
        raise CheckError("no two-credit level fell with a flush (%s)" % [level.counts for level in levels])
    report(bench, levels, "two-credit level around flush, INIT and reset")
