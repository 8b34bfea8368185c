"""CRC-32C and the Olivares-RPL flit format."""

FLIT_W = 2560
HDR_W = 64
PAYLOAD_W = 2464
PAYLOAD_LO = 64
CRC_LO = 2528
CHECKED_BYTES = 316
PAYLOAD_MASK = (1 << PAYLOAD_W) - 1
CHECKED_MASK = (1 << CRC_LO) - 1

T_NONE = 0
T_DATA = 1
T_ACK = 2
T_INIT = 3
TYPE_NAME = {T_NONE: "NONE", T_DATA: "DATA", T_ACK: "ACK", T_INIT: "INIT"}

SEQ_MOD = 1024
MAX_VC = 4

# header fields of DATA and ACK flits, as (low bit, width)
FIELDS = {
    "type": (0, 2),
    "seq": (2, 10),
    "ack": (12, 10),
    "nak_valid": (22, 1),
    "nak_seq": (23, 10),
    "nak_len": (33, 8),
    "credit_valid": (41, 1),
    "credit_vc": (42, 2),
    "credit_count": (44, 9),
    "refresh": (53, 1),
    "vc": (54, 2),
    "slot": (56, 8),
}
INIT_SEEN_BIT = 2
INIT_CREDIT_LO = 3
INIT_CREDIT_W = 9


def _crc32c_table():
    # reflected form of 0x1EDC6F41
    poly = 0x82F63B78
    table = []
    for byte in range(256):
        crc = byte
        for _ in range(8):
            crc = (crc >> 1) ^ poly if crc & 1 else crc >> 1
        table.append(crc)
    return table


_TABLE = _crc32c_table()


def crc32c(data):
    crc = 0xFFFFFFFF
    table = _TABLE
    for byte in data:
        crc = table[(crc ^ byte) & 0xFF] ^ (crc >> 8)
    return crc ^ 0xFFFFFFFF


def flit_crc(flit):
    """CRC of flit bits 2527:0, byte 0 (bits 7:0) first."""
    return crc32c((flit & CHECKED_MASK).to_bytes(CHECKED_BYTES, "little"))


def seal(flit):
    """The flit with its CRC field written."""
    flit &= CHECKED_MASK
    return flit | (flit_crc(flit) << CRC_LO)


def crc_good(flit):
    return (flit >> CRC_LO) == flit_crc(flit)


def corrupt(flit, rng, bits=None):
    """Flips one to three distinct bits anywhere in the flit, so its CRC fails."""
    count = bits or rng.randint(1, 3)
    for position in rng.sample(range(FLIT_W), count):
        flit ^= 1 << position
    return flit


def field(flit, name):
    low, width = FIELDS[name]
    return (flit >> low) & ((1 << width) - 1)


def build_data(seq, ack, vc, slot, payload, nak=None, credit=None, refresh=0):
    """A sealed DATA flit; nak is (first, length) and credit (vc, count)."""
    header = build_header(T_DATA, seq, ack, nak, credit, refresh)
    header |= (vc & 3) << 54 | (slot & 0xFF) << 56
    return seal(header | (payload & PAYLOAD_MASK) << PAYLOAD_LO)


def build_ack(seq, ack, nak=None, credit=None, refresh=0):
    return seal(build_header(T_ACK, seq, ack, nak, credit, refresh))


def build_header(kind, seq, ack, nak, credit, refresh):
    header = kind | (seq % SEQ_MOD) << 2 | (ack % SEQ_MOD) << 12 | (refresh & 1) << 53
    if nak is not None:
        first, length = nak
        header |= 1 << 22 | (first % SEQ_MOD) << 23 | ((length - 1) & 0xFF) << 33
    if credit is not None:
        vc, count = credit
        header |= 1 << 41 | (vc & 3) << 42 | (count & 0x1FF) << 44
    return header


def build_init(seen, credits):
    header = T_INIT | int(bool(seen)) << INIT_SEEN_BIT
    for vc, size in enumerate(credits[:MAX_VC]):
        header |= (size & 0x1FF) << (INIT_CREDIT_LO + INIT_CREDIT_W * vc)
    return seal(header)


class Flit:
    """A received or sent flit, decoded."""

    __slots__ = ("raw", "good", "kind", "seq", "ack", "nak", "credit", "refresh", "vc", "slot", "payload",
                 "seen", "credits")

    def __init__(self, raw):
        self.raw = raw
        self.good = crc_good(raw)
        self.kind = raw & 3
        self.payload = (raw >> PAYLOAD_LO) & PAYLOAD_MASK
        self.seq = self.ack = self.vc = self.slot = None
        self.nak = self.credit = None
        self.refresh = 0
        self.seen = None
        self.credits = None
        if self.kind == T_INIT:
            self.seen = (raw >> INIT_SEEN_BIT) & 1
            self.credits = [(raw >> (INIT_CREDIT_LO + INIT_CREDIT_W * vc)) & 0x1FF for vc in range(MAX_VC)]
        elif self.kind in (T_DATA, T_ACK):
            self.seq = field(raw, "seq")
            self.ack = field(raw, "ack")
            if field(raw, "nak_valid"):
                self.nak = (field(raw, "nak_seq"), field(raw, "nak_len") + 1)
            if field(raw, "credit_valid"):
                self.credit = (field(raw, "credit_vc"), field(raw, "credit_count"))
            self.refresh = field(raw, "refresh")
            if self.kind == T_DATA:
                self.vc = field(raw, "vc")
                self.slot = field(raw, "slot")

    def __str__(self):
        name = TYPE_NAME[self.kind]
        if not self.good:
            return "%s (bad CRC)" % name
        if self.kind == T_INIT:
            return "INIT seen %d credits %s" % (self.seen, self.credits)
        text = "%s seq %d ack %d" % (name, self.seq, self.ack)
        if self.kind == T_DATA:
            text += " vc %d slot %d" % (self.vc, self.slot)
        if self.nak:
            text += " nak %d+%d" % self.nak
        if self.credit:
            text += " credit vc %d count %d" % self.credit
        if self.refresh:
            text += " refresh"
        return text


def seq_after(first, second):
    """How far second lies after first, modulo the sequence space."""
    return (second - first) % SEQ_MOD
