"""Driven inputs, scheduled actions, waiting and error reporting shared by the testbenches."""

from cocotb.triggers import RisingEdge

from olv_link import CheckError


class Driven:
    """An input signal written only when its value changes."""

    __slots__ = ("handle", "value")

    def __init__(self, handle, value):
        self.handle = handle
        self.value = value
        handle.value = value

    def set(self, value):
        if value != self.value:
            self.value = value
            self.handle.value = value


class BenchBase:
    """Needs dut, cycle, last_progress, errors, log, actions, hooks and
    covered on the bench, and rst_n (a Driven) and prefix on its ports."""

    def at(self, cycle, action):
        self.actions.setdefault(cycle, []).append(action)

    # waiting and checks

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)
        self.check_errors()

    async def idle(self, count):
        """Waits where nothing is expected to move, which the watchdog must not count."""
        for _ in range(count):
            await RisingEdge(self.dut.clk)
            self.progress()
        self.check_errors()

    async def wait_until(self, condition, limit, what):
        start = self.cycle
        while not condition():
            if self.cycle - start > limit:
                raise CheckError("%s not reached within %d cycles" % (what, limit))
            await RisingEdge(self.dut.clk)
            self.check_errors()
        return self.cycle - start

    def progress(self):
        self.last_progress = self.cycle

    def check_errors(self):
        if self.errors:
            raise CheckError("; ".join(self.errors[:5]))

    def fail(self, text):
        self.errors.append("cycle %d: %s" % (self.cycle, text))
        self.log.error("cycle %d: %s", self.cycle, text)

    def cover(self, name):
        self.covered[name] = self.covered.get(name, 0) + 1
        # one line per hit in the run folder, merged by the coverage target
        with open("covers.txt", "a") as handle:
            handle.write(name + "\n")

    async def release_with_access(self, port, address, write_value=None):
        """Release reset with an APB access whose setup phase is the first cycle out of reset.

        Returns pready, pslverr and prdata as sampled in the access phase.
        """
        handles = {name: getattr(self.dut, port.prefix + "s_apb_" + name) for name in
                   ("psel", "penable", "pwrite", "paddr", "pwdata", "pready", "pslverr", "prdata")}
        start = self.cycle + 1
        seen = {}

        def setup():
            port.rst_n.set(1)
            handles["psel"].value = 1
            handles["penable"].value = 0
            handles["pwrite"].value = int(write_value is not None)
            handles["paddr"].value = address
            handles["pwdata"].value = write_value or 0

        def access():
            handles["penable"].value = 1

        def finish():
            handles["psel"].value = 0
            handles["penable"].value = 0
            handles["pwrite"].value = 0

        def sample(cycle):
            if cycle == start + 1:
                seen["pready"] = int(handles["pready"].value)
                seen["pslverr"] = int(handles["pslverr"].value)
                seen["prdata"] = handles["prdata"].value.to_unsigned()
                self.hooks.remove(sample)

        self.at(start, setup)
        self.at(start + 1, access)
        self.at(start + 2, finish)
        self.hooks.append(sample)
        await self.wait_until(lambda: "pready" in seen and self.cycle >= start + 2, 10, "first APB access")
        return seen
