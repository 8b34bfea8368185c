"""Cycle model of the transmit unit and the replay buffer together."""

SEQ_MOD = 1024
PAYLOAD_W = 2464
HDR_W = 64
CHECKED_BYTES = (HDR_W + PAYLOAD_W) // 8
POLY = 0x82F63B78

T_NONE, T_DATA, T_ACK, T_INIT = 0, 1, 2, 3


def _crc_table():
    table = []
    for byte in range(256):
        crc = byte
        for _ in range(8):
            crc = (crc >> 1) ^ (POLY if crc & 1 else 0)
        table.append(crc)
    return table


CRC_TABLE = _crc_table()


def crc32c(data):
    """Reflected CRC-32C, init and final XOR all ones."""
    crc = 0xFFFFFFFF
    for byte in data:
        crc = (crc >> 8) ^ CRC_TABLE[(crc ^ byte) & 0xFF]
    return crc ^ 0xFFFFFFFF


def seal(checked):
    """Flit from its header and payload bits, with the CRC on top."""
    return checked | (crc32c(checked.to_bytes(CHECKED_BYTES, "little")) << (HDR_W + PAYLOAD_W))


def behind(a, b):
    """(a - b) mod 1024: how far a is after b."""
    return (a - b) % SEQ_MOD


def field(value, low, width):
    return (value & ((1 << width) - 1)) << low


class TxrModel:
    """Predicts every output of olv_rpl_txr_tb cycle by cycle.

    step() takes the inputs of one cycle as a dict, returns the outputs of
    that cycle and moves the state to the next cycle."""

    def __init__(self, num_vc, depth):
        self.num_vc = num_vc
        self.depth = depth
        self.ram = {}
        self.out_flit = 0
        self.reset()
        self.merges = 0
        self.skips = 0

    def reset(self):
        self.out_valid = False
        self.oldest = 0
        self.next = 0
        self.run = False
        self.ptr = 0
        self.end = 0
        self.rp_valid = False
        self.rp_seq = 0
        self.rp_entry = (0, 0, 0)
        self.busy = False
        self.timer = 0
        self.retry = 0
        self.retrain = False
        self.blocked = False
        self.link_prev = False

    @property
    def count(self):
        return behind(self.next, self.oldest)

    def step(self, i):
        out = {
            "m_flit_valid": int(self.out_valid),
            "ll_retrain_req": int(self.retrain),
            "ev_retrain": int(self.retrain),
            "retrain_blocked": int(self.blocked),
            "replay_busy": int(self.busy),
            "replay_empty": int(self.count == 0),
        }
        if self.out_valid:
            out["m_flit_data"] = self.out_flit
        count = self.count
        busy = self.busy
        flush = i["flush"]

        # acknowledgement
        ack_offset = behind(i["rx_ack"], self.oldest)
        ack_good = ack_offset <= count
        ack_advance = i["rx_hdr_ok"] and ack_good and ack_offset != 0
        out["ev_ack_err"] = int(i["rx_hdr_ok"] and not ack_good)

        # every link-up replays the window
        rise = i["ll_link_up"] and not self.link_prev

        # replay timer
        counting = i["running"] and i["ll_link_up"] and count != 0 and not busy
        fire = counting and self.timer + 1 >= i["cfg_replay_timeout"]

        # NAK, as the part of its numbers inside [oldest, next)
        hits = []
        if i["rx_hdr_ok"] and i["rx_nak_valid"]:
            named = {(i["rx_nak_seq"] + k) % SEQ_MOD for k in range(i["rx_nak_len"] + 1)}
            hits = [k for k in range(count) if (self.oldest + k) % SEQ_MOD in named]
        nak_take = bool(hits)
        full = fire or (rise and count != 0)

        # source choice
        can_load = (not self.out_valid) or i["m_flit_ready"]
        vc = i["s_tx_vc"]
        vc_credit = vc < self.num_vc and (i["tx_credit"] >> vc) & 1
        ready = bool(i["running"] and can_load and not i["init_due"] and not busy
                     and count < self.depth and vc_credit)
        sel_init = can_load and i["init_due"]
        sel_replay = can_load and not i["init_due"] and self.rp_valid
        sel_data = i["s_tx_valid"] and ready
        sel_ack = can_load and not i["init_due"] and not self.rp_valid and not sel_data and i["ack_due"]
        load = sel_init or sel_replay or sel_data or sel_ack
        slot = (i["tx_slot"] >> (8 * vc)) & 0xFF if vc < self.num_vc else 0
        out["s_tx_ready"] = int(ready)
        out["tx_load"] = int(bool(load))
        out["tx_load_type"] = (T_INIT if sel_init else T_DATA if (sel_replay or sel_data)
                               else T_ACK if sel_ack else T_NONE)
        out["tx_data_load"] = int(bool(sel_data))
        if sel_data:
            out["tx_data_vc"] = vc
            out["tx_data_slot"] = slot
        out["tx_nak_sent"] = int(bool((sel_replay or sel_data or sel_ack) and i["nak_valid"]))

        # flit
        if load:
            self.out_flit = seal(self.compose(i, sel_init, sel_replay, sel_data, slot))

        # run, after this cycle's read
        read = self.run and ((not self.rp_valid) or sel_replay)
        live = False
        if self.run:
            first = behind(self.ptr, self.oldest) + int(read)
            last = behind(self.end, self.oldest)
            live = first < last
        if full:
            first, last, run = 0, count, True
        elif nak_take and live:
            self.merges += 1
            first, last, run = min(first, hits[0]), max(last, hits[-1] + 1), True
        elif nak_take:
            first, last, run = hits[0], hits[-1] + 1, True
        else:
            run = live
        if ack_advance and run and first < ack_offset:
            first = ack_offset
            run = first < last
        read_acked = ack_advance and behind(self.ptr, self.oldest) < ack_offset
        if read and read_acked:
            self.skips += 1

        # retries
        retry_inc = fire or (nak_take and hits[0] == 0)
        retry_clear = flush or ack_advance or rise
        retrain = retry_inc and not retry_clear and not self.blocked and self.retry >= i["cfg_retry_limit"]
        out["ev_replay"] = int(bool((nak_take or full) and not flush))
        out["ev_replay_timer"] = int(bool(fire and not flush))

        # next state
        if read:
            self.rp_entry = self.ram.get(self.ptr % self.depth, (0, 0, 0))
            self.rp_seq = self.ptr
        if sel_data:
            self.ram[self.next % self.depth] = (i["s_tx_data"], vc, slot)
        self.rp_valid = ((self.rp_valid and not sel_replay) or (read and not read_acked)) and not flush
        if run:
            self.ptr = (self.oldest + first) % SEQ_MOD
            self.end = (self.oldest + last) % SEQ_MOD
        self.run = run and not flush
        self.busy = self.run or self.rp_valid
        if flush or ack_advance or fire or busy or count == 0:
            self.timer = 0
        elif counting:
            self.timer += 1
        if ack_advance:
            self.oldest = i["rx_ack"]
        if sel_data:
            self.next = (self.next + 1) % SEQ_MOD
        if flush:
            self.oldest = 0
            self.next = 0
        if retry_clear or retrain:
            self.retry = 0
        elif retry_inc:
            self.retry = min(self.retry + 1, 31)
        if flush or ack_advance:
            self.blocked = False
        elif retrain:
            self.blocked = True
        self.retrain = bool(retrain)
        self.link_prev = bool(i["ll_link_up"])
        self.out_valid = bool(load or (self.out_valid and not i["m_flit_ready"]))
        return out

    def compose(self, i, sel_init, sel_replay, sel_data, slot):
        if sel_init:
            header = field(T_INIT, 0, 2) | field(i["init_seen"], 2, 1)
            for vc in range(self.num_vc):
                header |= field(i["local_size"] >> (9 * vc), 3 + 9 * vc, 9)
            return header
        header = field(T_DATA if (sel_replay or sel_data) else T_ACK, 0, 2)
        header |= field(self.rp_seq if sel_replay else self.next, 2, 10)
        header |= field(i["seq_ack"], 12, 10)
        if i["nak_valid"]:
            header |= field(1, 22, 1) | field(i["nak_seq"], 23, 10) | field(i["nak_len"], 33, 8)
        if i["hdr_credit_valid"]:
            header |= field(1, 41, 1) | field(i["hdr_credit_vc"], 42, 2)
            header |= field(i["hdr_credit_count"], 44, 9)
        header |= field(i["hdr_refresh"], 53, 1)
        payload = 0
        if sel_replay:
            payload, vc, rp_slot = self.rp_entry
            header |= field(vc, 54, 2) | field(rp_slot, 56, 8)
        elif sel_data:
            payload = i["s_tx_data"]
            header |= field(i["s_tx_vc"], 54, 2) | field(slot, 56, 8)
        return header | (payload << HDR_W)
