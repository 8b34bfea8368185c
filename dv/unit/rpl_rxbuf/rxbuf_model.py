"""Cycle model of the receive buffer, written from the receive rules of the specification."""

FREED_MOD = 512


class RxbufModel:
    """Regions, valid slots, heads and the presented payload.

    Outputs are read before step(), which applies one clock edge. The model
    keeps a head per VC and decides every read from the heads, while the
    design keeps read pointers, so the two reach the same choices by
    different routes.
    """

    def __init__(self, num_vc, depth):
        self.num_vc = num_vc
        self.depth = depth
        self.memory = {}
        self.sizes = [1] * num_vc
        self.bases = [0] * num_vc
        self.clear()

    def clear(self):
        self.valid = set()
        self.heads = [0] * self.num_vc
        self.freed = [0] * self.num_vc
        self.present = False
        self.present_vc = 0
        self.present_addr = 0
        self.present_data = None
        # last VC read, where the round robin starts
        self.turn = 0

    def reset(self):
        self.clear()
        # the size registers reset to zero, so every last slot reads as 0
        self.sizes = [1] * self.num_vc
        self.bases = [0] * self.num_vc

    def address(self, vc, slot):
        return (self.bases[vc] + slot) % self.depth

    # outputs before the edge
    def slot_busy(self, vc, slot):
        return self.address(vc, slot) in self.valid

    @property
    def empty(self):
        return not self.valid

    def head_valid(self, vc):
        return self.sizes[vc] > 0 and self.address(vc, self.heads[vc]) in self.valid

    def step(self, write, ready, flush, local_size):
        """One edge. write is None or (vc, slot, payload), ready a list of
        bits per VC, local_size the sizes driven in this cycle. Returns the
        VC that transferred in this cycle, or None."""
        transfer = self.present and ready[self.present_vc]
        delivered = self.present_vc if transfer else None

        heads = list(self.heads)
        valid = set(self.valid)
        if transfer:
            valid.discard(self.present_addr)
            size = self.sizes[self.present_vc]
            heads[self.present_vc] = (heads[self.present_vc] + 1) % size

        # which heads may be read in this cycle
        if not self.present or transfer:
            # ready consumers first, the others only when no ready one waits
            waiting = [v for v in range(self.num_vc)
                       if self.sizes[v] > 0 and self.address(v, heads[v]) in valid]
            candidates = [v for v in waiting if ready[v]] or waiting
        else:
            # a consumer that is not ready gives way at once to a ready one
            candidates = [v for v in range(self.num_vc)
                          if v != self.present_vc and ready[v] and self.head_valid(v)]

        pick = None
        for offset in range(1, self.num_vc + 1):
            vc = (self.turn + offset) % self.num_vc
            if vc in candidates:
                pick = vc
                break
        read_data = None
        if pick is not None:
            read_data = self.memory.get(self.address(pick, heads[pick]))

        if write is not None:
            vc, slot, payload = write
            self.memory[self.address(vc, slot)] = payload
            valid.add(self.address(vc, slot))

        if flush:
            self.clear()
        else:
            if transfer:
                self.freed[self.present_vc] = (self.freed[self.present_vc] + 1) % FREED_MOD
            if pick is not None:
                self.turn = pick
                self.present = True
                self.present_vc = pick
                self.present_addr = self.address(pick, heads[pick])
                self.present_data = read_data
            else:
                self.present = self.present and not transfer
            self.valid = valid
            self.heads = heads

        # region registers follow the sizes one cycle late
        total = 0
        for v in range(self.num_vc):
            self.bases[v] = total % self.depth
            total += local_size[v]
        self.sizes = list(local_size)
        return delivered
