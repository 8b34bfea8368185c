"""Control block coding for the testbench."""

from olv_const import BLOCK_NAME, BT_FTS, BT_TRAIN

BLOCK_MASK = (1 << 40) - 1


def crc8(message):
    """CRC-8 of a 32-bit message, polynomial 0x07, preset 0xFF, bit 31 first."""
    crc = 0xFF
    for bit_index in range(31, -1, -1):
        bit = (message >> bit_index) & 1
        feedback = ((crc >> 7) & 1) ^ bit
        crc = (crc << 1) & 0xFF
        if feedback:
            crc ^= 0x07
    return crc


_CRC_TABLE = None


def crc8_fast(message):
    global _CRC_TABLE
    if _CRC_TABLE is None:
        _CRC_TABLE = []
        for byte in range(256):
            crc = byte
            for _ in range(8):
                crc = ((crc << 1) ^ 0x07) & 0xFF if crc & 0x80 else (crc << 1) & 0xFF
            _CRC_TABLE.append(crc)
    crc = 0xFF
    for shift in (24, 16, 8, 0):
        crc = _CRC_TABLE[crc ^ ((message >> shift) & 0xFF)]
    return crc


def encode(block_type, slot=0, **fields):
    message = (block_type & 0xFF) | ((slot & 0x7) << 8)
    for name, value in fields.items():
        low, width = FIELDS[name]
        message |= (value & ((1 << width) - 1)) << low
    return message | (crc8_fast(message) << 32)


FIELDS = {
    "lane": (11, 3),
    "found": (14, 2),
    "width": (11, 2),
    "tag": (13, 2),
    "reason": (15, 3),
    "cfg_width": (11, 2),
    "ack": (13, 1),
    "cap_l0s": (14, 1),
    "cap_x2": (15, 1),
    "tie": (16, 1),
    "eidle_l1": (11, 1),
}


class Block:
    """One decoded control block of a lane word."""

    __slots__ = ("word", "message", "crc_ok", "type")

    def __init__(self, word):
        self.word = word & BLOCK_MASK
        self.message = self.word & 0xFFFFFFFF
        self.crc_ok = crc8_fast(self.message) == (self.word >> 32)
        self.type = self.message & 0xFF

    @property
    def name(self):
        return BLOCK_NAME.get(self.type, "0x%02x" % self.type)

    @property
    def slot(self):
        return (self.message >> 8) & 0x7

    def field(self, name):
        low, width = FIELDS[name]
        return (self.message >> low) & ((1 << width) - 1)

    def __repr__(self):
        return "%s(slot=%d, payload=0x%x, crc_ok=%s)" % (
            self.name,
            self.slot,
            self.message >> 11,
            self.crc_ok,
        )


def majority(blocks, active_lanes):
    """The message accepted from one aligned slot, or None.

    blocks maps lane number to the 40-bit word of a control block. Lane-checked
    types (TRAIN, FTS) are not subject to the majority rule.
    """
    counts = {}
    for lane in range(active_lanes):
        word = blocks.get(lane)
        if word is None:
            continue
        block = Block(word)
        if not block.crc_ok:
            continue
        counts[block.message] = counts.get(block.message, 0) + 1
    for message, count in counts.items():
        if 2 * count > active_lanes:
            return message
    return None


def lane_checked(block_type):
    return block_type in (BT_TRAIN, BT_FTS)
