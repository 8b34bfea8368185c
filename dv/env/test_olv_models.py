"""Unit tests of the testbench models, run with pytest."""

import random

import pytest

import olv_const
from olv_blocks import Block, crc8, crc8_fast, encode, majority
from olv_const import (
    BT_CFG,
    BT_MARKER,
    BT_WREQ,
    LINK_DOWN,
    LINK_L0,
    PS_OFF,
    PS_P0,
    PS_P0S,
    WIDTH_X2,
    WIDTH_X4,
    WIDTH_X8,
    WRES_DONE,
    WRES_NAK,
    WRES_REFUSED,
)
from olv_flit import FlitCodec
from olv_link import CheckError, FlitScoreboard, QuiesceAgent, FlitSource
from olv_model import Build, PairModel, drop_report_range
from olv_phy import ALL_LANES, Channel, LanePower, PhyConfig, pack_pstates


def test_constants_match_shared_defines():
    defs = olv_const.DEFS
    for code, name in olv_const.BLOCK_NAME.items():
        assert defs["OLV_BT_" + name] == code
    assert defs["OLV_CRC_POLY"] == 0x07
    assert defs["OLV_CRC_INIT"] == 0xFF
    assert defs["OLV_WIDTH_X8"] == WIDTH_X8
    assert defs["OLV_LINK_DOWN"] == LINK_DOWN
    assert defs["OLV_PS_P0S"] == PS_P0S


def test_type_codes_distance_four():
    codes = list(olv_const.BLOCK_NAME)
    for i, first in enumerate(codes):
        for second in codes[i + 1 :]:
            assert bin(first ^ second).count("1") >= 4


def test_crc_table_matches_bitwise():
    rng = random.Random(1)
    for _ in range(2000):
        message = rng.getrandbits(32)
        assert crc8(message) == crc8_fast(message)


def test_crc_single_bit_errors_detected():
    word = encode(BT_WREQ, slot=5, width=WIDTH_X4, tag=2)
    assert Block(word).crc_ok
    for bit in range(40):
        assert not Block(word ^ (1 << bit)).crc_ok


def test_block_fields():
    block = Block(encode(BT_CFG, slot=3, cfg_width=WIDTH_X4, ack=1, cap_l0s=1, cap_x2=0, tie=1))
    assert block.type == BT_CFG
    assert block.slot == 3
    assert block.field("cfg_width") == WIDTH_X4
    assert block.field("ack") == 1
    assert block.field("cap_x2") == 0
    assert block.field("tie") == 1


def test_majority_rule():
    good = encode(BT_MARKER, slot=1, width=WIDTH_X4, tag=1)
    bad = good ^ 1
    assert majority({0: good, 1: good}, 2) == good & 0xFFFFFFFF
    assert majority({0: good, 1: bad}, 2) is None
    assert majority({0: good, 1: good, 2: bad, 3: good}, 4) == good & 0xFFFFFFFF
    assert majority({0: good, 1: bad, 2: bad, 3: good}, 4) is None
    eight = {lane: good for lane in range(8)}
    for lane in range(4):
        eight[lane] = bad
    assert majority(eight, 8) is None
    eight[3] = good
    assert majority(eight, 8) == good & 0xFFFFFFFF


def test_flit_codec_detects_splice():
    codec = FlitCodec(40, "A->B")
    first = codec.make(10)
    second = codec.make(11)
    assert codec.check(first) == 10
    mask = (1 << 160) - 1
    spliced = (first & mask) | (second & ~mask)
    assert codec.check(spliced) is None
    other = FlitCodec(40, "B->A")
    assert codec.check(other.make(10)) is None


def test_scoreboard_order_and_drops():
    codec = FlitCodec(40, "s")
    board = FlitScoreboard("s", codec)
    for seq in range(5):
        board.on_sent(seq, seq)
    board.on_delivered(codec.make(0), 10)
    with pytest.raises(CheckError):
        board.on_delivered(codec.make(0), 11)

    board = FlitScoreboard("s", codec)
    for seq in range(5):
        board.on_sent(seq, seq)
    board.on_delivered(codec.make(0), 10)
    board.on_delivered(codec.make(2), 11)
    board.tick(15)
    with pytest.raises(CheckError):
        board.tick(30)

    # a drop reported a few cycles after the later delivery still matches
    board = FlitScoreboard("s", codec)
    board.drops_allowed = True
    for seq in range(3):
        board.on_sent(seq, seq)
    _arrive(board, codec, [1])
    board.on_delivered(codec.make(0), 10)
    board.on_delivered(codec.make(2), 11)
    board.on_drop(13)
    board.tick(30)
    board.final_check()

    board = FlitScoreboard("s", codec)
    board.drops_allowed = True
    for seq in range(5):
        board.on_sent(seq, seq)
    _arrive(board, codec, [1, 4])
    board.on_delivered(codec.make(0), 10)
    board.on_drop(11)
    board.on_delivered(codec.make(2), 12)
    board.on_delivered(codec.make(3), 13)
    board.on_drop(14)
    board.final_check()
    assert board.missing_total == 2


def _arrive(board, codec, seqs, index=3):
    """One chunk of each flit reaches the receiver."""
    board.on_chunks([codec.chunk(codec.make(seq), index) for seq in seqs])


def _board(flits, fault=True):
    codec = FlitCodec(40, "s")
    board = FlitScoreboard("s", codec)
    board.drops_allowed = fault
    board.on_tx_link(1, 0)
    for seq in range(flits):
        board.on_sent(seq, 10 + seq)
    return codec, board


def test_scoreboard_fault_window_excuses_silent_loss():
    # flits 2 to 5 in flight when the receiver trains on a fault
    codec, board = _board(8)
    board.on_delivered(codec.make(0), 20)
    board.on_delivered(codec.make(1), 21)
    _arrive(board, codec, [2])
    board.on_rx_link(0, 22)
    board.on_drop(23)
    board.on_tx_link(0, 30)
    board.on_delivered(codec.make(6), 200)
    board.on_delivered(codec.make(7), 201)
    board.tick(300)
    board.final_check()
    assert board.missing_total == 1
    assert board.silent_total == 3


def test_scoreboard_silent_loss_after_window_fails():
    # flit 3 is sent after the transmitter left L0, so it is in no window
    codec = FlitCodec(40, "s")
    board = FlitScoreboard("s", codec)
    board.drops_allowed = True
    board.on_tx_link(1, 0)
    board.on_sent(0, 10)
    board.on_sent(1, 11)
    board.on_rx_link(0, 12)
    board.on_tx_link(0, 15)
    board.on_tx_link(1, 100)
    board.on_rx_link(1, 100)
    board.on_sent(2, 101)
    board.on_sent(3, 102)
    board.on_sent(4, 103)
    board.on_delivered(codec.make(2), 110)
    board.on_delivered(codec.make(4), 112)
    with pytest.raises(CheckError):
        board.tick(200)


def test_scoreboard_window_covers_flit_in_progress():
    # flit 2 is taken after the transmitter's fall, as the flit in progress, and lost with the others
    codec, board = _board(2)
    board.on_rx_link(0, 12)
    board.on_tx_link(0, 15)
    board.on_sent(2, 17)
    board.on_tx_link(1, 100)
    board.on_rx_link(1, 100)
    board.on_sent(3, 101)
    board.on_delivered(codec.make(3), 110)
    board.tick(200)
    board.final_check()
    assert board.silent_total == 3


def test_scoreboard_window_covers_one_flit_after_fall():
    # a second flit taken with ll_link_up low is in no window
    codec, board = _board(1)
    board.on_rx_link(0, 12)
    board.on_tx_link(0, 15)
    board.on_sent(1, 17)
    board.on_sent(2, 19)
    board.on_tx_link(1, 100)
    board.on_rx_link(1, 100)
    board.on_sent(3, 101)
    board.on_delivered(codec.make(3), 110)
    with pytest.raises(CheckError):
        board.tick(200)


def test_scoreboard_silent_loss_without_fault_fails():
    # the receiver trains, but the test declared no fault
    codec, board = _board(4, fault=False)
    board.on_delivered(codec.make(0), 20)
    board.on_rx_link(0, 22)
    board.on_tx_link(0, 25)
    board.on_delivered(codec.make(3), 200)
    with pytest.raises(CheckError):
        board.tick(300)


def test_scoreboard_loss_before_fault_is_not_excused():
    # flit 1 went missing at a delivery before the receiver trained
    codec, board = _board(6)
    board.on_delivered(codec.make(0), 20)
    board.on_delivered(codec.make(2), 21)
    board.on_rx_link(0, 24)
    board.on_tx_link(0, 30)
    with pytest.raises(CheckError):
        board.tick(100)


def test_scoreboard_reports_out_of_order_or_surplus_fail():
    codec, board = _board(4, fault=False)
    board.drops_allowed_until = 100
    _arrive(board, codec, [1, 2, 3])
    board.on_delivered(codec.make(0), 20)
    board.on_drop(21)
    board.on_drop(22)
    with pytest.raises(CheckError):
        board.on_delivered(codec.make(2), 23)

    codec, board = _board(3, fault=False)
    board.drops_allowed_until = 100
    _arrive(board, codec, [1, 2])
    board.on_delivered(codec.make(0), 20)
    board.on_drop(21)
    with pytest.raises(CheckError):
        board.on_delivered(codec.make(1), 22)


def test_scoreboard_tail_loss_needs_report_or_window():
    codec, board = _board(3, fault=False)
    board.on_delivered(codec.make(0), 20)
    assert board.outstanding(30) == 2
    with pytest.raises(CheckError):
        board.final_check()

    codec, board = _board(3)
    board.on_delivered(codec.make(0), 20)
    board.on_rx_link(0, 21)
    board.on_tx_link(0, 25)
    assert board.outstanding(30) == 0
    board.final_check()
    assert board.silent_total == 2


def test_scoreboard_drop_not_allowed():
    codec = FlitCodec(40, "s")
    board = FlitScoreboard("s", codec)
    board.on_sent(0, 0)
    with pytest.raises(CheckError):
        board.on_drop(3)


def test_quiesce_waits_for_credits():
    codec = FlitCodec(40, "s")
    board = FlitScoreboard("s", codec)
    source = FlitSource("A", codec, board, random.Random(1))
    agent = QuiesceAgent("A", source, board)
    board.on_sent(0, 0)
    assert not agent.drive(True)
    board.on_delivered(codec.make(0), 5)
    assert agent.drive(True)
    assert not agent.drive(False)
    agent.mode = "never"
    assert not agent.drive(True)


def test_power_handshake_latency_and_stuck_lane():
    config = PhyConfig(random.Random(2))
    power = LanePower(random.Random(3), config, is_tx=True)
    power.stuck = 1 << 3
    power.update_request(pack_pstates([PS_P0] * 8))
    cycles = 0
    while power.pending and cycles < 200:
        power.tick()
        cycles += 1
    assert power.mask_in(PS_P0) == ALL_LANES & ~(1 << 3)
    assert power.state[3] == PS_OFF
    assert config.wake_latency[PS_OFF][0] <= cycles <= config.wake_latency[PS_OFF][1]


def _run_channel(channel, cycles, drive=ALL_LANES, rx_p0=ALL_LANES):
    lock = 0
    outputs = []
    for cycle in range(cycles):
        channel.push(cycle, 0, drive)
        outputs.append(channel.output())
        lock = channel.update_lock(outputs[-1][2], rx_p0)
    return lock, outputs


def test_channel_latency_window_and_lock():
    config = PhyConfig(random.Random(4))
    channel = Channel("A->B", random.Random(5), config, lane_w=40)
    lock, outputs = _run_channel(channel, 100)
    assert lock == ALL_LANES
    assert set(channel.latency) <= {4, 5, 6}
    channel.fail_lanes([6])
    channel.drop_lock([6], 2)
    lock, _ = _run_channel(channel, 100)
    assert lock == ALL_LANES & ~(1 << 6)


def test_channel_lane_words_delayed():
    config = PhyConfig(random.Random(6))
    channel = Channel("A->B", random.Random(7), config, lane_w=40)
    channel.latency = [4, 5, 6, 4, 5, 6, 4, 5]
    channel._groups = None
    for cycle in range(20):
        word = 0
        for lane in range(8):
            word |= (cycle * 16 + lane) << (lane * 40)
        channel.push(word, 0, ALL_LANES)
        data, _, _ = channel.output()
        if cycle >= 6:
            for lane in range(8):
                chunk = (data >> (lane * 40)) & ((1 << 40) - 1)
                assert chunk == (cycle + 1 - channel.latency[lane]) * 16 + lane


def test_channel_corrupts_exactly_chosen_lanes():
    config = PhyConfig(random.Random(8))
    channel = Channel("A->B", random.Random(9), config, lane_w=40)
    block = encode(BT_WREQ, slot=0, width=WIDTH_X4, tag=1)
    word = 0
    for lane in range(8):
        word |= block << (lane * 40)
    channel.corrupt(BT_WREQ, [1, 2, 5, 6], count=1)
    channel.push(word, ALL_LANES, ALL_LANES)
    sent = channel.history[0][0]
    bad = [lane for lane in range(8) if not Block(sent >> (lane * 40)).crc_ok]
    assert bad == [1, 2, 5, 6]
    channel.push(word, ALL_LANES, ALL_LANES)
    assert channel.history[0][0] == word


def test_model_training_widths():
    model = PairModel(Build(), Build())
    model.enable("A")
    model.enable("B")
    model.fail_lanes("A", [5])
    model.train()
    assert model.ports["A"].tx_width == WIDTH_X4
    assert model.ports["B"].rx_width == WIDTH_X4
    assert model.ports["B"].tx_width == WIDTH_X8
    assert model.ports["A"].width_result == WRES_NAK
    model.fail_lanes("B", [2])
    model.train()
    assert model.ports["B"].tx_width == WIDTH_X2
    model.fail_lanes("B", [1])
    model.train()
    assert model.ports["A"].link == LINK_DOWN and model.ports["B"].link == LINK_DOWN


def test_model_mixed_build_x2_is_link_down():
    model = PairModel(Build(has_x2=False), Build())
    model.enable("A")
    model.enable("B")
    model.fail_lanes("A", [3])
    model.train()
    assert model.ports["A"].link == LINK_DOWN
    model = PairModel(Build(has_x2=False), Build())
    model.enable("A")
    model.enable("B")
    model.train()
    assert model.ports["A"].link == LINK_L0
    assert model.width_change("A", WIDTH_X2) == WRES_REFUSED
    assert model.width_change("B", WIDTH_X2) == WRES_REFUSED
    assert model.width_change("B", WIDTH_X4) == WRES_DONE
    assert model.ports["A"].rx_width == WIDTH_X4


def test_model_upshift_right_after_downshift():
    # an upshift requested in the guard of the downshift before it is granted
    model = PairModel(Build(), Build())
    model.enable("A")
    model.enable("B")
    model.train()
    assert model.width_change("A", WIDTH_X4) == WRES_DONE
    assert model.width_change("A", WIDTH_X8) == WRES_DONE
    assert model.ports["B"].rx_width == WIDTH_X8


def test_model_cfg_majority():
    model = PairModel(Build(), Build())
    model.enable("A")
    model.enable("B")
    model.corrupt_cfg("B", [5])
    model.train()
    assert model.ports["A"].link == LINK_L0 and model.ports["A"].rx_width == WIDTH_X8
    model.corrupt_cfg("B", [0, 2, 5, 7])
    model.train()
    assert model.ports["A"].link == LINK_DOWN and model.ports["B"].link == LINK_DOWN
    # at x4 only lanes 0 to 3 vote, and two of four is no majority
    model.corrupt_cfg("B", [1, 3])
    model.fail_lanes("B", [6])
    model.train()
    assert model.ports["A"].link == LINK_DOWN
    model.corrupt_cfg("B", [3, 6])
    model.train()
    assert model.ports["A"].link == LINK_L0 and model.ports["A"].rx_width == WIDTH_X4


def test_model_retrain_in_l1_entry():
    model = PairModel(Build(), Build())
    model.enable("A")
    model.enable("B")
    model.train()
    model.width_change("A", WIDTH_X4)
    assert not model.retrain_in_l1_entry(committed=False)
    assert model.retrain_in_l1_entry(committed=True)
    for port in model.ports.values():
        assert port.link == LINK_L0 and port.trainings == 3
    # TARGET_WIDTH is kept, so the width after the training is x4 again
    assert model.ports["A"].tx_width == WIDTH_X4


def test_scoreboard_report_needs_a_received_chunk():
    # flit 2 never reached the receiver, so its loss is silent, not reported
    codec, board = _board(4)
    _arrive(board, codec, [0, 1])
    board.on_delivered(codec.make(0), 20)
    board.on_rx_link(0, 22)
    board.on_drop(23)
    board.on_tx_link(0, 30)
    board.on_delivered(codec.make(3), 200)
    board.tick(300)
    assert board.missing_total == 1

    codec, board = _board(4)
    board.on_delivered(codec.make(0), 20)
    board.on_rx_link(0, 22)
    board.on_drop(23)
    board.on_tx_link(0, 30)
    with pytest.raises(CheckError):
        board.on_delivered(codec.make(3), 200)


def test_scoreboard_exact_reports():
    # flits 1 and 2 had chunks received, so with exact set both must be reported
    codec, board = _board(4)
    board.exact = True
    _arrive(board, codec, [1, 2])
    board.on_delivered(codec.make(0), 20)
    board.on_rx_link(0, 22)
    board.on_drop(23)
    board.on_tx_link(0, 30)
    board.on_delivered(codec.make(3), 200)
    with pytest.raises(CheckError):
        board.tick(300)


def test_model_drop_report_range():
    # five flits lost at a fault, three with a chunk received, all in the window
    assert drop_report_range(5, 3, 5, exact=False) == (0, 3)
    assert drop_report_range(5, 3, 5, exact=True) == (3, 3)
    # a receive hold: nothing excused, so every lost flit is reported
    assert drop_report_range(4, 4, 0, exact=False) == (4, 4)
    # a flit lost outside a window with no chunk received can't be matched
    low, high = drop_report_range(2, 1, 0, exact=False)
    assert low > high
