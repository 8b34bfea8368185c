"""Unit tests of the Olivares-MTL testbench models, run with pytest from dv/env."""

import random

import pytest

from mtl_agents import Agent, Layout
from mtl_flit import (
    AMO_ADD,
    AMO_CAS,
    AMO_SMAX,
    AMO_SMIN,
    AMO_UMIN,
    LINK_RESET,
    OK,
    OP_ATOMIC,
    OP_READ,
    OP_WRITE,
    T_READ,
    T_READ_DATA,
    T_WRITE,
    T_WRITE_DONE,
    T_WRITE_MASKED,
    VC_REQ,
    VC_RSP,
    CheckError,
    Message,
    byte_mask_of_lines,
    decode_sent,
    encode_payload,
    lane_bits,
    malformed_payload,
)
from mtl_link import Link
from mtl_memory import Memory, atomic_result, atomic_target
from mtl_model import Model, bad_request


# flit format

def test_flit_round_trip():
    read = Message(T_READ, 5)
    read.block, read.first, read.count, read.ordered = 0x123456789, 1, 2, 1
    write = Message(T_WRITE, 7)
    write.block, write.first, write.count = 0x42, 3, 1
    data = random.Random(1).getrandbits(2048)
    messages = decode_sent(encode_payload([read, write], data), VC_REQ)
    assert [m.type for m in messages] == [T_READ, T_WRITE]
    assert (messages[0].block, messages[0].first, messages[0].count, messages[0].ordered) == (0x123456789, 1, 2, 1)
    assert messages[1].data == lane_bits(data, 0x8)


@pytest.mark.parametrize("case", ["empty0", "gap", "lanes", "vc", "masked_slot", "high_bits", "status"])
def test_flit_rules(case):
    write = Message(T_WRITE, 1)
    write.first, write.count = 0, 2
    other = Message(T_WRITE, 2)
    other.first, other.count = 1, 1
    vc = VC_REQ
    if case == "empty0":
        payload = encode_payload([0, write])
    elif case == "gap":
        payload = encode_payload([write, 0, Message(T_READ, 3)])
    elif case == "lanes":
        payload = encode_payload([write, other])
    elif case == "vc":
        payload = encode_payload([write])
        vc = VC_RSP
    elif case == "masked_slot":
        payload = encode_payload([Message(T_READ, 3), Message(T_WRITE_MASKED, 4)])
    elif case == "high_bits":
        payload = encode_payload([write.encode_header() | 1 << 90])
    else:
        done = Message(T_WRITE_DONE, 1)
        done.status = 3
        payload = encode_payload([done])
        vc = VC_RSP
    with pytest.raises(CheckError):
        decode_sent(payload, vc)


def test_malformed_payloads_break_a_rule():
    rng = random.Random(3)
    for _ in range(200):
        vc = rng.randint(0, 1)
        payload, count, kind = malformed_payload(rng, vc, 32)
        assert count >= 1
        if kind == "tag":
            # a tag above NUM_TAGS is judged by the model, which knows the build
            continue
        with pytest.raises(CheckError):
            decode_sent(payload, vc)


# atomics and memory

def test_atomic_operations():
    assert atomic_result(AMO_ADD, 4, 0xFFFFFFFF, 2, 0) == 1
    assert atomic_result(AMO_ADD, 8, 0xFFFFFFFF, 2, 0) == 0x100000001
    assert atomic_result(AMO_CAS, 8, 5, 9, 5) == 9
    assert atomic_result(AMO_CAS, 8, 5, 9, 6) == 5
    assert atomic_result(AMO_CAS, 4, 0x5, 0x1_0000_0009, 0xF_0000_0005) == 9
    assert atomic_result(AMO_SMIN, 4, 1, 0xFFFFFFFF, 0) == 0xFFFFFFFF
    assert atomic_result(AMO_SMAX, 4, 1, 0xFFFFFFFF, 0) == 1
    assert atomic_result(AMO_UMIN, 4, 1, 0xFFFFFFFF, 0) == 1
    assert atomic_result(AMO_SMAX, 8, 1 << 63, 3, 0) == 3


def test_atomic_target():
    assert atomic_target(0xF << 8) == (8, 4)
    assert atomic_target(0xFF << 64) == (64, 8)
    assert atomic_target(0xFF << 4) is None
    assert atomic_target(0x7 << 4) is None


def test_memory_performs_atomic_little_endian():
    memory = Memory("M", random.Random(1))
    memory.error_rate = 0.0
    memory.long_rate = 0.0
    address = 0x77 << 8 | 72
    memory.write_value(address, 8, 0x1122334455667788)
    lane = 1
    data = (5 | 0 << 64) << (512 * lane)
    access = memory.take(10, 3, OP_ATOMIC, 0x77, 1 << lane, 0xFF << 72, data, AMO_ADD, 1)
    memory._perform(access, 11)
    assert access.old == 0x1122334455667788
    assert memory.read_value(address, 8) == 0x112233445566778D
    assert memory.block(0x77)[72] == 0x8D


def test_memory_rejects_a_reused_tag():
    memory = Memory("M", random.Random(1))
    memory.take(1, 2, OP_READ, 1, 1, byte_mask_of_lines(1), 0, 0, 0)
    with pytest.raises(CheckError):
        memory.take(2, 2, OP_READ, 1, 1, byte_mask_of_lines(1), 0, 0, 0)


# replay-layer model

def test_link_credits_and_order():
    link = Link(random.Random(2))
    link.set_credits([2, 1])
    for side in link.sides:
        side.in_reset = False
        side.stall_probability = 0.0
        side.gap_probability = 0.0
    link.release(link.a, 0, 1)
    cycle = 0
    while not (link.a.up and link.b.up):
        cycle += 1
        link.begin_cycle(cycle)
    assert link.a.tx_credit == 3 and link.a.tx_credit_two == 1
    link.taken(link.a, 0, 100, cycle)
    link.taken(link.a, 0, 101, cycle + 1)
    with pytest.raises(CheckError):
        link.taken(link.a, 0, 102, cycle + 1)
    seen = []
    for step in range(40):
        cycle += 1
        link.begin_cycle(cycle)
        presented = link.present(link.b, cycle)
        link.b.rx_ready_before = 3
        if presented is not None:
            seen.append(presented[1])
            link.transferred(link.b, presented[0], cycle)
    assert seen == [100, 101]
    assert link.a.credits[0] == 2


def test_link_switches_only_to_a_ready_vc():
    link = Link(random.Random(2))
    side = link.b
    side.up = 1
    side.gap_probability = 0.0
    side.arrived[0].append(1)
    side.arrived[1].append(2)
    side.rx_ready_before = 0
    first = link.present(side, 1)
    assert link.present(side, 2) == first
    side.rx_ready_before = 1 << (1 - first[0])
    assert link.present(side, 3)[0] == 1 - first[0]


# reference model

class FakeBench:
    def __init__(self):
        self.link = Link(random.Random(4))
        self.memories = {"A": Memory("A", random.Random(5)), "B": Memory("B", random.Random(6))}
        self.agents = {name: Agent(name, random.Random(7), 4, Layout(random.Random(8))) for name in "AB"}

    def memory_of(self, name):
        return self.memories[name]

    def agent_of(self, name):
        return self.agents[name]


def make_model():
    bench = FakeBench()
    model = Model(bench, 32, 4, 8)
    for port in model.ports.values():
        port.idle_seen = True
        port.free_default = None
    for port in model.ports.values():
        port.config.write(0x008, 3, 0)
        port.config.write(0x028, 0xFFFFFFFF, 0)
        port.config.write(0x02C, 0x1FFFF, 0)
        port.config.update(1)
    return bench, model


def send(bench, model, kind, tag, block, first, count, cycle, ident=None):
    agent = bench.agents["A"]
    request = agent.new_request()
    if ident is not None:
        request.id = ident
    request.op = OP_READ if kind == T_READ else OP_WRITE
    request.addr = block << 8 | first << 6
    request.lines = count
    request.ordered = 0
    request.mask = byte_mask_of_lines(((1 << count) - 1) << first)
    request.data = random.Random(tag).getrandbits(2048)
    request.presented = cycle
    request.accepted = cycle
    model.accept("A", request, cycle, 1)
    message = Message(kind, tag)
    message.block, message.first, message.count = block, first, count
    model.tx_payload("A", VC_REQ, encode_payload([message], request.data if kind != T_READ else 0), cycle + 1)
    return request


def issue(bench, model, request, tag, cycle):
    memory = bench.memories["B"]
    lanes = request.lanes
    mask = byte_mask_of_lines(lanes) if request.op == OP_READ else request.mask
    access = memory.take(cycle, tag, request.op, request.block, lanes, mask, request.data, 0, 0)
    model.mem_issue("B", access, cycle, memory)
    return access


def test_model_passes_a_clean_write_read():
    bench, model = make_model()
    memory = bench.memories["B"]
    memory.error_rate = 0.0
    write = send(bench, model, T_WRITE, 1, 0x10, 0, 2, 10)
    access = issue(bench, model, write, 0, 12)
    memory._perform(access, 13)
    memory.presented = access
    model.mem_retire("B", memory.retire(14), 14)
    done = Message(T_WRITE_DONE, 1)
    model.tx_payload("B", VC_RSP, encode_payload([done]), 15)
    model.rx_payload("A", VC_RSP, encode_payload([done]), 17)
    model.rsp_appear("A", write.id, OK, 0, 19)
    model.rsp_taken("A", write.id, 19)
    read = send(bench, model, T_READ, 1, 0x10, 1, 1, 20)
    access = issue(bench, model, read, 0, 22)
    memory._perform(access, 23)
    memory.presented = access
    model.mem_retire("B", memory.retire(24), 24)
    reply = Message(T_READ_DATA, 1)
    reply.first, reply.count = 1, 1
    payload = encode_payload([reply], access.response & (((1 << 512) - 1) << 512))
    model.tx_payload("B", VC_RSP, payload, 25)
    model.rx_payload("A", VC_RSP, payload, 27)
    model.rsp_appear("A", read.id, OK, access.response, 29)
    model.rsp_taken("A", read.id, 29)
    model.final_check()
    assert model.errors == []
    assert lane_bits(access.response, 2) == lane_bits(write.data, 2)


def test_model_flags_a_write_passing_a_write():
    bench, model = make_model()
    first = send(bench, model, T_WRITE, 1, 0x10, 0, 2, 10)
    second = send(bench, model, T_WRITE, 2, 0x10, 1, 1, 11)
    issue(bench, model, first, 0, 12)
    issue(bench, model, second, 1, 13)
    assert any("still there" in text for text in model.errors)


def test_model_lets_reads_pass_reads_and_other_lines():
    bench, model = make_model()
    first = send(bench, model, T_READ, 1, 0x10, 0, 2, 10)
    second = send(bench, model, T_READ, 2, 0x10, 1, 1, 11)
    third = send(bench, model, T_WRITE, 3, 0x10, 3, 1, 12)
    issue(bench, model, first, 0, 13)
    issue(bench, model, second, 1, 14)
    issue(bench, model, third, 2, 15)
    assert model.errors == []


def test_model_flags_out_of_order_issue_and_bad_data():
    bench, model = make_model()
    first = send(bench, model, T_READ, 1, 0x10, 0, 1, 10)
    second = send(bench, model, T_READ, 2, 0x11, 0, 1, 11)
    issue(bench, model, second, 0, 12)
    assert any("next in order" in text for text in model.errors)
    model.errors.clear()
    memory = bench.memories["B"]
    memory.error_rate = 0.0
    access = issue(bench, model, first, 1, 13)
    memory._perform(access, 14)
    memory.presented = access
    model.mem_retire("B", memory.retire(15), 15)
    reply = Message(T_READ_DATA, 1)
    payload = encode_payload([reply], (access.response ^ 1) & ((1 << 512) - 1))
    model.tx_payload("B", VC_RSP, payload, 16)
    assert any("differs" in text for text in model.errors)


def test_model_flags_a_second_response_and_a_missing_link_reset():
    bench, model = make_model()
    request = send(bench, model, T_READ, 1, 0x10, 0, 1, 10)
    model.flush_pulse("A", 20)
    model.rsp_appear("A", request.id, OK, 0, 22)
    assert any("LINK_RESET" in text for text in model.errors)
    model.errors.clear()
    model.rsp_appear("A", request.id, LINK_RESET, 0, 23)
    assert any("second response" in text for text in model.errors)


def test_bad_request_rules():
    agent = Agent("A", random.Random(9), 4, Layout(random.Random(9)))
    for _ in range(500):
        request = agent.make("bad")
        assert bad_request(request), request.wanted
        agent.release_id(request.id)
    for kind in ("read", "write", "masked", "atomic"):
        for _ in range(200):
            request = agent.make(kind)
            assert not bad_request(request), request
            agent.release_id(request.id)


def test_masked_write_is_sent_as_write_when_full():
    agent = Agent("A", random.Random(10), 4, Layout(random.Random(10)))
    request = agent.make("write")
    assert request.kind == "WRITE"
    request.mask &= ~1 << (request.first * 64)
    assert request.kind == "WRITE_MASKED"
    assert request.op == OP_WRITE != OP_ATOMIC


def test_model_flags_a_tag_above_a_free_one():
    bench, model = make_model()
    model.port("A").free_default = -1 << 30
    send(bench, model, T_READ, 1, 0x10, 0, 1, 10)
    assert any("while tag 0 was free" in text for text in model.errors)
    model.errors.clear()
    send(bench, model, T_READ, 0, 0x10, 1, 1, 11)
    assert model.errors == []
