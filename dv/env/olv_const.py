"""Olivares-LPM constants for the testbench models."""

import os
import re

NUM_LANES = 8

_DEFS_PATH = os.path.join(os.path.dirname(__file__), "..", "..", "rtl", "olv_lpm_defs.vh")


def _read_defines(path):
    defines = {}
    pattern = re.compile(r"^`define\s+(OLV_\w+)\s+(\S+)")
    with open(path) as handle:
        for line in handle:
            match = pattern.match(line.strip())
            if not match:
                continue
            name, text = match.groups()
            number = re.fullmatch(r"(\d+)'([dhb])([0-9a-fA-F_]+)", text)
            if number:
                base = {"d": 10, "h": 16, "b": 2}[number.group(2)]
                defines[name] = int(number.group(3).replace("_", ""), base)
            elif re.fullmatch(r"\d+", text):
                defines[name] = int(text)
            else:
                defines[name] = text
    return defines


DEFS = _read_defines(_DEFS_PATH)

# widths
WIDTH_NONE = 0
WIDTH_X2 = 1
WIDTH_X4 = 2
WIDTH_X8 = 3
LANES_OF_WIDTH = {WIDTH_NONE: 0, WIDTH_X2: 2, WIDTH_X4: 4, WIDTH_X8: 8}
WIDTH_NAME = {WIDTH_NONE: "none", WIDTH_X2: "x2", WIDTH_X4: "x4", WIDTH_X8: "x8"}

# link states
LINK_DISABLED = 0
LINK_TRAINING = 1
LINK_L0 = 2
LINK_L1_ENTRY = 3
LINK_L1 = 4
LINK_DOWN = 5
LINK_NAME = {0: "DISABLED", 1: "TRAINING", 2: "L0", 3: "L1_ENTRY", 4: "L1", 5: "LINK_DOWN"}

# transmit L0s substates
TXS_L0 = 0
TXS_ENTRY = 1
TXS_L0S = 2
TXS_EXIT = 3

# PHY power states
PS_P0 = 0
PS_P0S = 1
PS_P1 = 2
PS_OFF = 3

# block type codes
BT_IDLE = 0x87
BT_TRAIN = 0x99
BT_FTS = 0x1E
BT_CFG = 0xAA
BT_WREQ = 0x2D
BT_WACK = 0x33
BT_WNAK = 0xB4
BT_MARKER = 0x4B
BT_L1REQ = 0xCC
BT_L1ACK = 0xD2
BT_L1NAK = 0x55
BT_EIDLE = 0xE1
BLOCK_NAME = {
    BT_IDLE: "IDLE",
    BT_TRAIN: "TRAIN",
    BT_FTS: "FTS",
    BT_CFG: "CFG",
    BT_WREQ: "WREQ",
    BT_WACK: "WACK",
    BT_WNAK: "WNAK",
    BT_MARKER: "MARKER",
    BT_L1REQ: "L1REQ",
    BT_L1ACK: "L1ACK",
    BT_L1NAK: "L1NAK",
    BT_EIDLE: "EIDLE",
}
BLOCK_CODE = {name: code for code, name in BLOCK_NAME.items()}

# WNAK reasons
NAK_UNSUPPORTED = 1
NAK_BUSY = 2
NAK_L1 = 3
NAK_LOCK = 4
NAK_SKEW = 5
NAK_STATE = 6

# last width-change results
WRES_NONE = 0
WRES_DONE = 1
WRES_NAK = 2
WRES_TIMEOUT = 3
WRES_ABORT = 4
WRES_REFUSED = 5

# register map
REG_ID = 0x000
REG_CAP = 0x004
REG_CTRL = 0x008
REG_CMD = 0x00C
REG_STATUS = 0x010
REG_LANE_STATUS = 0x014
REG_IRQ_STATUS = 0x018
REG_IRQ_ENABLE = 0x01C
REG_L0S_IDLE = 0x020
REG_L1_IDLE = 0x024
REG_L0S_EXIT = 0x028
REG_TRAIN_TIMEOUT = 0x02C
REG_TRAIN_CFG = 0x030
REG_WIDTH_TIMEOUT = 0x034
REG_UPSHIFT_TIMEOUT = 0x038
REG_MARKER_DEADLINE = 0x03C
REG_L1_HS_TIMEOUT = 0x040
REG_CNT_DROP = 0x080
REG_CNT_REJECT = 0x084
REG_CNT_RETRAIN = 0x088
REG_CNT_WIDTH_FAIL = 0x08C
REG_RES_X8 = 0x0A0
REG_RES_X4 = 0x0A4
REG_RES_X2 = 0x0A8
REG_RES_L0S = 0x0AC
REG_RES_L1 = 0x0B0
REG_RES_TRAIN = 0x0B4

ID_VALUE = 0x4F4C0100

# CTRL fields
CTRL_ENABLE = 1 << 0
CTRL_L0S_EN = 1 << 1
CTRL_L1_EN = 1 << 2
CTRL_TIE_BREAK = 1 << 3
CTRL_TARGET_SHIFT = 4

# CMD bits
CMD_RETRAIN = 1 << 0
CMD_WAKE = 1 << 1

# IRQ_STATUS bits
IRQ_LINK_UP = 1 << 0
IRQ_LINK_DOWN = 1 << 1
IRQ_RETRAIN = 1 << 2
IRQ_WIDTH_DONE = 1 << 3
IRQ_WIDTH_FAIL = 1 << 4
IRQ_MARKER_DEADLINE = 1 << 5
IRQ_L1_ENTERED = 1 << 6
IRQ_L1_EXITED = 1 << 7
IRQ_L1_ABANDONED = 1 << 8
IRQ_DROP = 1 << 9

# register reset values
RESET_VALUES = {
    REG_ID: ID_VALUE,
    REG_CTRL: WIDTH_X8 << CTRL_TARGET_SHIFT,
    REG_IRQ_STATUS: 0,
    REG_IRQ_ENABLE: 0,
    REG_L0S_IDLE: 320,
    REG_L1_IDLE: 32000,
    REG_L0S_EXIT: 16 | (256 << 16),
    REG_TRAIN_TIMEOUT: 4096 | (4096 << 16),
    REG_TRAIN_CFG: 4,
    REG_WIDTH_TIMEOUT: 256 | (3 << 12),
    REG_UPSHIFT_TIMEOUT: 4096,
    REG_MARKER_DEADLINE: 20480,
    REG_L1_HS_TIMEOUT: 1024,
    REG_CNT_DROP: 0,
    REG_CNT_REJECT: 0,
    REG_CNT_RETRAIN: 0,
    REG_CNT_WIDTH_FAIL: 0,
}

# writable bits of each RW register
RW_MASKS = {
    REG_CTRL: 0x3F,
    REG_IRQ_ENABLE: 0x3FF,
    REG_L0S_IDLE: 0xFFF,
    REG_L1_IDLE: 0x7FFFF,
    REG_L0S_EXIT: 0xFF | (0xFFF << 16),
    REG_TRAIN_TIMEOUT: 0xFFFFFFFF,
    REG_TRAIN_CFG: 0xF,
    REG_WIDTH_TIMEOUT: 0x7FFF,
    REG_UPSHIFT_TIMEOUT: 0xFFFF,
    REG_MARKER_DEADLINE: 0xFFFF,
    REG_L1_HS_TIMEOUT: 0xFFFF,
}

MAPPED = set(RESET_VALUES) | {
    REG_CAP,
    REG_CMD,
    REG_STATUS,
    REG_LANE_STATUS,
    REG_RES_X8,
    REG_RES_X4,
    REG_RES_X2,
    REG_RES_L0S,
    REG_RES_L1,
    REG_RES_TRAIN,
}


def unpack_status(value):
    """STATUS register fields by name."""
    return {
        "link": value & 0x7,
        "tx_width": (value >> 4) & 0x3,
        "rx_width": (value >> 6) & 0x3,
        "tx_l0s": (value >> 8) & 0x3,
        "rx_follow_l0s": (value >> 10) & 1,
        "width_busy": (value >> 11) & 1,
        "marker_armed": (value >> 12) & 1,
        "peer_l0s": (value >> 13) & 1,
        "peer_x2": (value >> 14) & 1,
        "width_result": (value >> 16) & 0xF,
    }
