"""Link control bench: olv_rpl_link alone against its cycle model."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from link_model import DISABLED, INIT, MOD, RUNNING, SEQ_MOD, T_ACK, T_DATA, T_INIT, LinkModel

CLOCK_NS = 4
CNT_W = 9
SLOT_W = 8
MAX_VC = 4

PER_VC = {"local_size": CNT_W, "tx_credit": 1, "tx_slot": SLOT_W}
SCALARS = ("state", "running", "rx_enable", "flush", "peer_init_seen", "init_due", "ack_due",
           "hdr_credit_valid", "hdr_credit_vc", "hdr_credit_count", "hdr_refresh", "ll_quiesce_ack",
           "tl_up", "tl_flushed", "ev_up", "ev_flush", "ev_refresh", "ev_credit_err")


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def unpack(word, width, count):
    return [(word >> (index * width)) & ((1 << width) - 1) for index in range(count)]


class Bench:
    """Drives the inputs of one cycle after the falling edge, compares every
    output with the model once they settle, then steps the model."""

    def __init__(self, dut):
        self.dut = dut
        self.num_vc = len(dut.tx_credit)
        self.model = LinkModel(self.num_vc)
        self.cycle = 0
        self.seed = int(os.environ.get("OLV_SEED", "1"))
        self.rng = random.Random(self.seed)
        n = self.num_vc
        self.inputs = {
            "cfg_enable": 0, "cfg_split_ok": 1, "cfg_credit": [8] * n, "cfg_ack_delay": 16,
            "cfg_init_interval": 64, "cfg_refresh_timeout": 2048, "ll_link_up": 1,
            "ll_quiesce_req": 0, "rx_init": 0, "rx_init_seen": 0, "rx_init_credit": [0] * n,
            "rx_hdr_ok": 0, "rx_credit_valid": 0, "rx_credit_vc": 0, "rx_credit_count": 0,
            "rx_refresh": 0, "rx_dup": 0, "tx_load": 0, "tx_load_type": 0, "tx_data_load": 0,
            "tx_data_vc": 0, "tx_valid": 0, "tx_taken": 0, "out_valid": 0, "out_type": 0, "seq_ack": 0,
            "nak_valid": 0,
            "replay_empty": 1, "rxbuf_empty": 1, "freed": [0] * n,
        }
        # strobes fall back to zero after their cycle
        self.strobes = ("rx_init", "rx_hdr_ok", "rx_refresh", "rx_dup", "tx_load", "tx_data_load",
                        "tx_taken", "rx_credit_valid")
        self.last = None

    async def start(self):
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start()
        await self.reset(3)

    async def reset(self, cycles=2):
        self.dut.rst_n.value = 0
        self._drive()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.model.reset()
        self.last = None

    def _drive(self):
        n = self.num_vc
        for name, value in self.inputs.items():
            if name in ("cfg_credit", "rx_init_credit", "freed"):
                value = pack(value, CNT_W)
            getattr(self.dut, name).value = int(value)
        del n

    def _read(self):
        out = {}
        for name in SCALARS:
            out[name] = int(getattr(self.dut, name).value)
        for name, width in PER_VC.items():
            out[name] = unpack(int(getattr(self.dut, name).value), width, self.num_vc)
        return out

    async def step(self, **changes):
        """One cycle: apply changes on top of the held inputs, check, advance."""
        self.inputs.update(changes)
        self._drive()
        await ReadOnly()
        seen = self._read()
        want = self.model.outputs(self.inputs)
        wrong = {name: (seen[name], want[name]) for name in want if seen[name] != want[name]}
        assert not wrong, "cycle %d seed %d: (design, model) %s" % (self.cycle, self.seed, wrong)
        self.model.step(self.inputs)
        self.last = seen
        self.cycle += 1
        await FallingEdge(self.dut.clk)
        for name in self.strobes:
            self.inputs[name] = 0
        return seen

    async def run(self, cycles, **changes):
        seen = None
        for _ in range(cycles):
            seen = await self.step(**changes)
        return seen

    async def until(self, name, limit=1000, **changes):
        """Steps until output name is high; returns the number of cycles stepped."""
        for count in range(limit):
            seen = await self.step(**changes)
            if seen[name]:
                return count
        raise AssertionError("%s not seen in %d cycles" % (name, limit))

    async def init_exchange(self, sizes=None, seen_first=False):
        """Enable, then take the peer's INITs until RUNNING, sending ours."""
        sizes = sizes or [8] * self.num_vc
        await self.step(cfg_enable=1)
        seen = await self.step()
        assert seen["state"] == INIT and seen["init_due"], "INIT not due at once"
        await self.step(tx_load=1, tx_load_type=T_INIT)
        if not seen_first:
            await self.step(rx_init=1, rx_init_seen=0, rx_init_credit=sizes)
        await self.step(rx_init=1, rx_init_seen=1, rx_init_credit=sizes)
        seen = await self.step()
        assert seen["state"] == RUNNING and seen["tl_up"] and seen["ev_up"] and seen["ack_due"]
        await self.step(tx_load=1, tx_load_type=T_ACK)
        return seen


@cocotb.test()
async def test_init_exchange(dut):
    """Both start orders, INIT with and without SEEN, a peer reset and disable."""
    bench = Bench(dut)
    await bench.start()
    n = bench.num_vc
    sizes = [3 + v for v in range(n)]

    # split too large: stays DISABLED
    seen = await bench.step(cfg_enable=1, cfg_split_ok=0)
    seen = await bench.run(4)
    assert seen["state"] == DISABLED and not seen["init_due"]

    # INITs with the link down: the first at once, then every interval from its load
    bench.inputs.update(cfg_split_ok=1, cfg_init_interval=10, cfg_credit=[5] * n, ll_link_up=0)
    seen = await bench.step(cfg_enable=0)
    seen = await bench.step(cfg_enable=1)
    assert seen["state"] == DISABLED
    seen = await bench.step()
    assert seen["state"] == INIT and seen["init_due"] and seen["local_size"] == [5] * n
    await bench.step(tx_load=1, tx_load_type=T_INIT)
    assert await bench.until("init_due") == 9
    await bench.step(tx_load=1, tx_load_type=T_INIT)
    await bench.run(3)
    await bench.run(5, ll_link_up=1)
    bench.inputs["ll_link_up"] = 0
    assert await bench.until("init_due") == 1
    await bench.step(tx_load=1, tx_load_type=T_INIT, ll_link_up=1)
    assert await bench.until("init_due") == 9

    # an ACK before any peer INIT is not handled; after one it starts the layer
    seen = await bench.step(rx_init=1, rx_init_seen=0, rx_init_credit=sizes)
    assert not seen["rx_enable"]
    seen = await bench.step()
    assert seen["rx_enable"] and seen["peer_init_seen"] and seen["state"] == INIT
    await bench.step(rx_init=1, rx_init_seen=0, rx_init_credit=sizes)
    await bench.step(rx_hdr_ok=1)
    seen = await bench.step()
    assert seen["state"] == RUNNING and seen["ev_up"] and seen["ack_due"]
    assert seen["tx_credit"] == [1] * n and not seen["init_due"]

    # a stale INIT with SEEN: one ACK, no flush
    await bench.step(tx_load=1, tx_load_type=T_ACK)
    seen = await bench.step(rx_init=1, rx_init_seen=1, rx_init_credit=[1] * n)
    assert not seen["flush"]
    seen = await bench.step()
    assert seen["state"] == RUNNING and seen["ack_due"] and not seen["tl_flushed"]
    await bench.step(tx_load=1, tx_load_type=T_ACK)

    # peer reset: flush, report, INIT again with the new sizes
    for v in range(n):
        await bench.step(tx_load=1, tx_load_type=T_DATA, tx_data_load=1, tx_data_vc=v, tx_taken=1)
    seen = await bench.step(rx_init=1, rx_init_seen=0, rx_init_credit=[2] * n)
    assert seen["flush"]
    seen = await bench.step()
    assert seen["state"] == INIT and seen["tl_flushed"] and seen["ev_flush"] and not seen["tl_up"]
    assert seen["peer_init_seen"] and seen["init_due"] and seen["tx_credit"] == [0] * n
    seen = await bench.step()
    assert not seen["tl_flushed"]

    # the other order: INIT with SEEN straight away
    await bench.step(tx_load=1, tx_load_type=T_INIT)
    await bench.step(rx_init=1, rx_init_seen=1, rx_init_credit=[2] * n)
    seen = await bench.step()
    assert seen["state"] == RUNNING and seen["tx_slot"] == [0] * n

    # disable from RUNNING is reported, from INIT it is not
    seen = await bench.step(cfg_enable=0)
    assert seen["flush"]
    seen = await bench.step()
    assert seen["state"] == DISABLED and seen["tl_flushed"]
    await bench.step(cfg_enable=1)
    await bench.run(2)
    seen = await bench.step(cfg_enable=0)
    assert seen["flush"] and seen["state"] == INIT
    seen = await bench.step()
    assert seen["state"] == DISABLED and not seen["tl_flushed"] and not seen["peer_init_seen"]

    # straight from reset, peer first
    await bench.reset()
    await bench.init_exchange(sizes, seen_first=False)
    await bench.reset()
    await bench.init_exchange(sizes, seen_first=True)


@cocotb.test()
async def test_init_held(dut):
    """No RUNNING while our own INIT is in the output register."""
    bench = Bench(dut)
    await bench.start()
    n = bench.num_vc
    sizes = [4] * n
    bench.inputs.update(cfg_init_interval=2)
    await bench.step(cfg_enable=1)
    seen = await bench.step()
    assert seen["state"] == INIT and seen["init_due"]

    # the peer's SEEN INIT meets ours in the register: kept, no more INITs
    await bench.step(tx_load=1, tx_load_type=T_INIT, out_valid=0)
    bench.inputs.update(out_valid=1, out_type=T_INIT)
    seen = await bench.step(rx_init=1, rx_init_seen=1, rx_init_credit=sizes)
    assert not seen["rx_enable"]
    for _ in range(6):
        seen = await bench.step()
        assert seen["state"] == INIT and not seen["rx_enable"] and not seen["init_due"]
        assert seen["peer_init_seen"] and not seen["tl_up"]

    # the INIT is taken: RUNNING from the first cycle without it
    seen = await bench.step(out_valid=0)
    assert seen["state"] == INIT and seen["rx_enable"]
    seen = await bench.step()
    assert seen["state"] == RUNNING and seen["ev_up"] and seen["ack_due"]
    assert seen["tx_credit"] == [1] * n

    # a kept cause is dropped when the link falls
    await bench.reset()
    await bench.step(cfg_enable=1)
    await bench.step()
    await bench.step(tx_load=1, tx_load_type=T_INIT)
    bench.inputs.update(out_valid=1, out_type=T_INIT)
    await bench.step(rx_init=1, rx_init_seen=0, rx_init_credit=sizes)
    await bench.step(rx_init=1, rx_init_seen=1, rx_init_credit=sizes)
    await bench.step(ll_link_up=0)
    await bench.step(ll_link_up=1)
    await bench.step(out_valid=0)
    seen = await bench.run(3)
    assert seen["state"] == INIT and seen["rx_enable"] and seen["init_due"]

    # the link falls in the cycle the INIT is taken: dropped as well
    await bench.step(tx_load=1, tx_load_type=T_INIT, out_valid=0)
    bench.inputs["out_valid"] = 1
    await bench.step(rx_init=1, rx_init_seen=1, rx_init_credit=sizes)
    await bench.step(out_valid=0, ll_link_up=0)
    seen = await bench.step(ll_link_up=1)
    assert seen["state"] == INIT

    # then a DATA flit with no INIT queued starts the layer at once
    await bench.step(rx_hdr_ok=1)
    seen = await bench.step()
    assert seen["state"] == RUNNING and seen["ev_up"]

    # a disable drops a kept cause
    await bench.reset()
    await bench.step(cfg_enable=1)
    await bench.step()
    await bench.step(tx_load=1, tx_load_type=T_INIT)
    bench.inputs.update(out_valid=1, out_type=T_INIT)
    await bench.step(rx_init=1, rx_init_seen=1, rx_init_credit=sizes)
    seen = await bench.step(cfg_enable=0)
    assert seen["flush"] and not seen["tl_flushed"]
    seen = await bench.step(cfg_enable=1, out_valid=0)
    assert seen["state"] == DISABLED
    seen = await bench.run(4)
    assert seen["state"] == INIT and not seen["peer_init_seen"]


@cocotb.test()
async def test_credits(dut):
    """Per-VC exhaustion, slot wrap, returns in and out of range."""
    bench = Bench(dut)
    await bench.start()
    n = bench.num_vc
    sizes = [3 + 2 * v for v in range(n)]
    if n > 1:
        sizes[1] = 0
    await bench.init_exchange(sizes)
    used = [0] * n
    slots = [[] for _ in range(n)]
    for v in range(n):
        while bench.last["tx_credit"][v] or not used[v] and sizes[v]:
            seen = await bench.step(tx_load=1, tx_load_type=T_DATA, tx_data_load=1, tx_data_vc=v,
                                    tx_taken=1)
            slots[v].append(seen["tx_slot"][v])
            used[v] += 1
            await bench.step()
        assert used[v] == sizes[v], "VC %d took %d of %d credits" % (v, used[v], sizes[v])
        assert slots[v] == list(range(sizes[v]))

    # returns: out of range, then two in range, then one that goes back
    for v in range(n):
        if not sizes[v]:
            continue
        await bench.step(rx_hdr_ok=1, rx_credit_valid=1, rx_credit_vc=v, rx_credit_count=sizes[v] + 1)
        seen = await bench.step()
        assert seen["ev_credit_err"]
        seen = await bench.step()
        assert not seen["tx_credit"][v]
        await bench.step(rx_hdr_ok=1, rx_credit_valid=1, rx_credit_vc=v, rx_credit_count=1)
        seen = await bench.run(2)
        assert seen["tx_credit"][v] and not seen["ev_credit_err"]
        await bench.step(rx_hdr_ok=1, rx_credit_valid=1, rx_credit_vc=v, rx_credit_count=sizes[v])
        await bench.step(rx_hdr_ok=1, rx_credit_valid=1, rx_credit_vc=v, rx_credit_count=0)
        seen = await bench.step()
        assert seen["ev_credit_err"]

        # the slot wraps at the peer's size
        seen = await bench.step(tx_load=1, tx_load_type=T_DATA, tx_data_load=1, tx_data_vc=v,
                                tx_taken=1)
        assert seen["tx_slot"][v] == 0
    if n < MAX_VC:
        await bench.step(rx_hdr_ok=1, rx_credit_valid=1, rx_credit_vc=n, rx_credit_count=0)
        seen = await bench.step()
        assert seen["ev_credit_err"]

    # counts wrap at 512 through many exchanges on VC 0
    count = bench.model.returned[0]
    for _ in range(300):
        await bench.step(tx_load=1, tx_load_type=T_DATA, tx_data_load=1, tx_data_vc=0, tx_taken=1)
        count = (count + 1) % MOD
        await bench.step(rx_hdr_ok=1, rx_credit_valid=1, rx_credit_vc=0, rx_credit_count=count)
        await bench.step(rx_hdr_ok=1, rx_credit_valid=1, rx_credit_vc=0, rx_credit_count=count)
    seen = await bench.run(2)
    assert seen["tx_credit"][0]


@cocotb.test()
async def test_ack_schedule(dut):
    """ACK timer, idle-sender ACK, immediate ACKs, refresh and the credit return choice."""
    bench = Bench(dut)
    await bench.start()
    n = bench.num_vc
    delay = 8
    bench.inputs.update(cfg_ack_delay=delay, cfg_refresh_timeout=100)
    await bench.init_exchange([6] * n)

    # an ACK owed for exactly the delay makes an ACK flit due
    await bench.run(3)
    assert await bench.until("ack_due", seq_ack=5) == delay
    await bench.step(tx_load=1, tx_load_type=T_ACK)
    seen = await bench.run(delay * 3)
    assert not seen["ack_due"]

    # the ACK timer runs on while the link is down
    await bench.step(seq_ack=9)
    await bench.run(3)
    await bench.run(4, ll_link_up=0)
    seen = await bench.step()
    assert seen["ack_due"], "ACK not due after %d owed cycles with the link down" % delay
    bench.inputs["ll_link_up"] = 1
    await bench.step(tx_load=1, tx_load_type=T_ACK)
    await bench.step(seq_ack=10, ll_link_up=0)
    assert await bench.until("ack_due") == delay - 1
    bench.inputs["ll_link_up"] = 1

    # a DATA flit restarts it
    await bench.step(tx_load=1, tx_load_type=T_DATA)
    await bench.step(seq_ack=12)
    await bench.run(delay - 3)
    await bench.step(tx_load=1, tx_load_type=T_DATA, rx_hdr_ok=1, rx_dup=1)
    assert await bench.until("ack_due") == delay

    # a NAK pending or a duplicate
    await bench.step(tx_load=1, tx_load_type=T_ACK)
    await bench.step(nak_valid=1)
    seen = await bench.step()
    assert seen["ack_due"]
    await bench.step(tx_load=1, tx_load_type=T_ACK, nak_valid=0)
    await bench.step(rx_hdr_ok=1, rx_dup=1)
    assert await bench.until("ack_due") == delay
    await bench.step(tx_load=1, tx_load_type=T_ACK)

    # idle sender: one ACK after the delay, the next only after more DATA
    await bench.step(tx_load=1, tx_load_type=T_DATA, tx_data_load=1, tx_data_vc=0, tx_taken=1,
                     replay_empty=0)
    assert await bench.until("ack_due") == delay
    await bench.step(tx_load=1, tx_load_type=T_ACK)
    seen = await bench.run(4 * delay)
    assert not seen["ack_due"]
    await bench.step(tx_load=1, tx_load_type=T_DATA)
    assert await bench.until("ack_due") == delay
    await bench.step(tx_load=1, tx_load_type=T_ACK)

    # the idle-sender count stops while the link is down
    await bench.step(tx_load=1, tx_load_type=T_DATA)
    await bench.run(2)
    await bench.run(5, ll_link_up=0)
    bench.inputs["ll_link_up"] = 1
    assert await bench.until("ack_due") == delay - 2
    await bench.step(tx_load=1, tx_load_type=T_ACK)

    # refresh while a slot is out: flag, event, ACK due at once
    assert await bench.until("ev_refresh") <= 100
    seen = await bench.step()
    assert seen["hdr_refresh"] and seen["ack_due"]
    await bench.step(tx_load=1, tx_load_type=T_ACK)
    seen = await bench.step()
    assert not seen["hdr_refresh"]
    await bench.step(rx_hdr_ok=1, rx_credit_valid=1, rx_credit_vc=0, rx_credit_count=1,
                     replay_empty=1)
    await bench.run(60)
    assert not bench.last["hdr_refresh"]

    # a changed count goes out in the next header of the changed turn
    freed = [0] * n
    freed[n - 1] = 3
    await bench.step(freed=list(freed))
    sent = []
    for _ in range(2):
        seen = await bench.step()
        sent.append((seen["hdr_credit_vc"], seen["hdr_credit_count"]))
        await bench.step(tx_load=1, tx_load_type=T_ACK)
    assert (n - 1, 3) in sent, "changed VC not returned in two headers: %s" % sent

    # a received REFRESH: every VC within 2 x NUM_VC headers
    await bench.step(rx_hdr_ok=1, rx_refresh=1)
    sent = []
    for _ in range(2 * n):
        seen = await bench.step(tx_load=1, tx_load_type=T_DATA)
        sent.append(seen["hdr_credit_vc"])
    assert sorted(set(sent)) == list(range(n)), sent


def check_turns(sent, busy, n):
    """One header in two carries the busy VC, the others step through all VCs."""
    for phase in (0, 1):
        changed_turn = sent[phase::2]
        all_turn = sent[1 - phase::2]
        steps = [(b - a) % n for a, b in zip(all_turn, all_turn[1:])]
        if all(v == busy for v in changed_turn) and all(d == 1 % n for d in steps):
            return
    raise AssertionError("headers do not take turns: %s" % sent)


@cocotb.test()
async def test_credit_turns(dut):
    """Credit returns alternate between a changed VC and the next of all VCs."""
    bench = Bench(dut)
    await bench.start()
    n = bench.num_vc
    await bench.init_exchange([8] * n)
    freed = [0] * n

    # nothing changed: every header takes the next of all VCs
    sent = []
    for _ in range(3 * n):
        seen = await bench.step(tx_load=1, tx_load_type=T_DATA)
        sent.append(seen["hdr_credit_vc"])
    steps = [(b - a) % n for a, b in zip(sent, sent[1:])]
    assert all(d == 1 % n for d in steps), "unchanged VCs not in turn: %s" % sent

    # the last VC changes before every header and never starves the others
    busy = n - 1
    sent = []
    for _ in range(4 * n):
        freed[busy] = (freed[busy] + 1) % MOD
        await bench.step(freed=list(freed))
        seen = await bench.step()
        assert seen["hdr_credit_count"] == freed[seen["hdr_credit_vc"]]
        await bench.step(tx_load=1, tx_load_type=T_ACK)
        sent.append(seen["hdr_credit_vc"])
    check_turns(sent, busy, n)
    for start in range(len(sent) - 2 * n + 1):
        window = sent[start:start + 2 * n]
        assert sorted(set(window)) == list(range(n)), "VC missing from %s" % window

    # changed VCs take their own turn, in order: the headers of the changed
    # turn carry 0, 1, ... while every VC changes before every header
    if n > 1:
        sent = []
        for _ in range(4 * n):
            freed = [(f + 1) % MOD for f in freed]
            await bench.step(freed=list(freed))
            seen = await bench.step()
            await bench.step(tx_load=1, tx_load_type=T_DATA)
            sent.append(seen["hdr_credit_vc"])
        for phase in (0, 1):
            turn = sent[phase::2]
            if all((b - a) % n == 1 for a, b in zip(turn, turn[1:])):
                break
        else:
            raise AssertionError("changed turn out of order: %s" % sent)


@cocotb.test()
async def test_quiesce(dut):
    """Acknowledgement in DISABLED, never in INIT, and each idle condition in RUNNING."""
    bench = Bench(dut)
    await bench.start()
    n = bench.num_vc
    await bench.step(ll_quiesce_req=1)
    seen = await bench.step()
    assert seen["ll_quiesce_ack"]

    # a presented payload drops the acknowledgement in its own cycle, DISABLED too
    seen = await bench.step(tx_valid=1)
    assert not seen["ll_quiesce_ack"]
    seen = await bench.step(tx_valid=0)
    assert seen["ll_quiesce_ack"]

    # and so does a request withdrawn
    seen = await bench.step(ll_quiesce_req=0)
    assert not seen["ll_quiesce_ack"]
    seen = await bench.step(ll_quiesce_req=1, cfg_enable=1)
    seen = await bench.run(5)
    assert seen["state"] == INIT and not seen["ll_quiesce_ack"]
    bench.inputs["ll_quiesce_req"] = 0
    await bench.step(rx_init=1, rx_init_seen=1, rx_init_credit=[4] * n)
    await bench.step(tx_load=1, tx_load_type=T_ACK)
    seen = await bench.step(ll_quiesce_req=1)
    seen = await bench.step()
    assert seen["ll_quiesce_ack"], "idle RUNNING layer does not acknowledge"

    # a payload presented but not taken leaves the layer idle
    for _ in range(3):
        seen = await bench.step(tx_valid=1)
        assert not seen["ll_quiesce_ack"]
    seen = await bench.step(tx_valid=0)
    assert seen["ll_quiesce_ack"]

    # a payload taken keeps it low for one more cycle
    seen = await bench.step(tx_valid=1, tx_taken=1)
    assert not seen["ll_quiesce_ack"]
    seen = await bench.step(tx_valid=0)
    assert not seen["ll_quiesce_ack"]
    seen = await bench.step()
    assert seen["ll_quiesce_ack"]

    busy = [
        {"replay_empty": 0}, {"rxbuf_empty": 0}, {"out_valid": 1}, {"tx_taken": 1, "tx_valid": 1},
        {"nak_valid": 1}, {"seq_ack": 1}, {"freed": [1] + [0] * (n - 1)},
    ]
    for case in busy:
        restore = {name: bench.inputs[name] for name in case}
        await bench.step(**case)
        seen = await bench.step(**restore)
        assert not seen["ll_quiesce_ack"], "acknowledged with %s" % case
        for _ in range(3):
            if bench.last["ack_due"]:
                await bench.step(tx_load=1, tx_load_type=T_ACK)
            await bench.step()
        assert bench.last["ll_quiesce_ack"], "no acknowledgement after %s" % case

    # a slot out with the peer, then its return
    await bench.step(tx_load=1, tx_load_type=T_DATA, tx_data_load=1, tx_data_vc=0, tx_taken=1)
    await bench.run(3)
    assert not bench.last["ll_quiesce_ack"]
    await bench.step(rx_hdr_ok=1, rx_credit_valid=1, rx_credit_vc=0, rx_credit_count=1)
    await bench.run(2)
    for _ in range(30):
        if bench.last["ack_due"]:
            await bench.step(tx_load=1, tx_load_type=T_ACK)
        await bench.step()
    assert bench.last["ll_quiesce_ack"]
    seen = await bench.step(ll_quiesce_req=0)
    seen = await bench.step()
    assert not seen["ll_quiesce_ack"]


class Peer:
    """Random surroundings: the transmit unit, the receiver, the sequence
    tracker, the buffers and the LPM, at the level of the unit's strobes."""

    def __init__(self, bench, rng):
        self.bench = bench
        self.rng = rng
        n = bench.num_vc
        self.out_valid = False
        self.out_type = 0
        self.unacked = 0
        self.freed = [0] * n
        self.seq_ack = 0
        self.nak = False
        self.quiet = 0
        self.link_down = 0

    def flushed(self):
        n = self.bench.num_vc
        self.freed = [0] * n
        self.unacked = 0
        self.seq_ack = 0
        self.nak = False

    def inputs(self):
        rng = self.rng
        model = self.bench.model
        n = self.bench.num_vc
        quiet = self.quiet > 0
        self.quiet = self.quiet - 1 if quiet else (rng.randrange(50, 300) if rng.random() < 0.004 else 0)
        i = {}

        # LPM
        if self.link_down:
            self.link_down -= 1
        elif rng.random() < 0.003:
            self.link_down = rng.randrange(1, 30)
        i["ll_link_up"] = int(not self.link_down)
        if rng.random() < 0.01:
            self.bench.inputs["ll_quiesce_req"] ^= 1
        if rng.random() < 0.0015:
            self.bench.inputs["cfg_enable"] ^= 1
        if rng.random() < 0.002:
            self.bench.inputs["cfg_split_ok"] = int(rng.random() < 0.8)

        # received flits
        state = model.state
        queued = self.out_valid and self.out_type == T_INIT
        rx_enable = state == RUNNING or (state == INIT and model.seen and not queued)
        if state != DISABLED and rng.random() < (0.08 if state == INIT else 0.004):
            sizes = [rng.choice([0, 1, 2, 3, 5, 8, 256, rng.randrange(512)]) for _ in range(n)]
            i.update(rx_init=1, rx_init_seen=int(rng.random() < 0.5), rx_init_credit=sizes)
        elif rx_enable and rng.random() < (0.1 if quiet else 0.4):
            i.update(rx_hdr_ok=1, rx_credit_valid=int(rng.random() < 0.9))
            vc = rng.randrange(MAX_VC if rng.random() < 0.05 else n)
            count = rng.randrange(MOD)
            if vc < n and rng.random() < 0.8:
                out = (model.used[vc] - model.returned[vc]) % MOD
                count = (model.returned[vc] + rng.randrange(out + 1)) % MOD
                if quiet:
                    count = model.used[vc]
            i.update(rx_credit_vc=vc, rx_credit_count=count)
            i["rx_refresh"] = int(rng.random() < 0.03)
            i["rx_dup"] = int(not quiet and rng.random() < 0.1)

        # sequence tracker and buffers
        if not quiet and model.state == RUNNING and rng.random() < 0.1:
            self.seq_ack = (self.seq_ack + rng.randrange(1, 4)) % SEQ_MOD
        if not quiet and rng.random() < 0.02:
            self.nak = True
        if not quiet and model.state == RUNNING and rng.random() < 0.05:
            v = rng.randrange(n)
            self.freed[v] = (self.freed[v] + 1) % MOD
        if self.unacked and rng.random() < (0.3 if quiet else 0.05):
            self.unacked -= 1
        i["seq_ack"] = self.seq_ack
        i["freed"] = list(self.freed)
        i["replay_empty"] = int(self.unacked == 0)
        i["rxbuf_empty"] = int(quiet or rng.random() < 0.5)

        # transmit unit and LPM
        out = model.outputs(dict(self.bench.inputs, **i))
        taken = self.out_valid and i["ll_link_up"] and rng.random() < 0.7
        i["out_valid"] = int(self.out_valid)
        i["out_type"] = self.out_type if self.out_valid else rng.randrange(4)
        i["tx_valid"] = int(not quiet and rng.random() < 0.2)
        loaded = False
        if not self.out_valid or taken:
            credit = [v for v in range(n) if out["tx_credit"][v]]
            if out["init_due"]:
                i.update(tx_load=1, tx_load_type=T_INIT)
            elif out["running"] and not quiet and rng.random() < 0.05:
                i.update(tx_load=1, tx_load_type=T_DATA)
            elif credit and not quiet and rng.random() < 0.5:
                i.update(tx_load=1, tx_load_type=T_DATA, tx_data_load=1, tx_data_vc=rng.choice(credit),
                         tx_taken=1, tx_valid=1)
                self.unacked += 1
            elif out["ack_due"]:
                i.update(tx_load=1, tx_load_type=T_ACK)
            loaded = bool(i.get("tx_load"))
        i["nak_valid"] = int(self.nak)
        if loaded and i.get("tx_load_type") != T_INIT:
            self.nak = False
        self.out_valid = loaded or (self.out_valid and not taken)
        if loaded:
            self.out_type = i["tx_load_type"]
        if self.bench.model.flush(dict(self.bench.inputs, **i)):
            self.flushed()
        return i


@cocotb.test()
async def test_random(dut):
    """Random surroundings against the model, with resets in mid-traffic."""
    bench = Bench(dut)
    rng = bench.rng
    await bench.start()
    n = bench.num_vc
    cycles = int(os.environ.get("OLV_LINK_CYCLES", "40000"))
    peer = Peer(bench, rng)
    counts = {"ev_up": 0, "tl_flushed": 0, "ev_refresh": 0, "ev_credit_err": 0, "ll_quiesce_ack": 0,
              "idle": 0, "no_credit": 0, "kept": 0, "withdrawn": 0}
    segment = 0
    while bench.cycle < cycles:
        # each segment starts from reset with new settings
        segment += 1
        bench.inputs.update(
            cfg_enable=1, cfg_split_ok=1,
            cfg_credit=[rng.randrange(0, 65) for _ in range(n)],
            cfg_ack_delay=rng.choice([0, 1, 2, 5, 16, 40]),
            cfg_init_interval=rng.choice([0, 1, 3, 20, 64]),
            cfg_refresh_timeout=rng.choice([0, 1, 30, 200]),
        )
        end = bench.cycle + rng.randrange(2000, 8000)
        while bench.cycle < end:
            registered = bench.model.qack
            seen = await bench.step(**peer.inputs())
            for name in counts:
                if name in seen and seen[name]:
                    counts[name] += 1
            counts["idle"] += int(getattr(bench.model, "idle_fire", False))
            counts["kept"] += int(bench.model.kept_used)
            counts["withdrawn"] += int(registered and bench.inputs["tx_valid"])
            counts["no_credit"] += int(seen["running"] and not all(seen["tx_credit"]))
        await bench.reset(rng.randrange(1, 4))
        peer = Peer(bench, rng)
    dut._log.info("%d segments, events %s", segment, counts)
    for name, count in counts.items():
        assert count > 0, "random run never reached %s" % name
