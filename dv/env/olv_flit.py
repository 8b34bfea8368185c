"""Test flits that carry their own sequence number and check pattern."""

import hashlib

from olv_const import NUM_LANES

SEQ_BITS = 32
SEQ_MASK = (1 << SEQ_BITS) - 1


class FlitCodec:
    """Builds and checks flits of one lane width.

    Chunk 0 begins with the sequence number. Every other bit of the flit comes
    from a hash of the sequence number and the stream name, so a flit that is
    partial, spliced from two flits or from the other direction never matches
    the flit its sequence number names.
    """

    def __init__(self, lane_w, stream):
        if lane_w < SEQ_BITS:
            raise ValueError("lane width below the sequence field")
        self.lane_w = lane_w
        self.flit_w = NUM_LANES * lane_w
        self.stream = stream.encode()
        self._fill_bytes = (self.flit_w - SEQ_BITS + 7) // 8
        self._fill_mask = (1 << (self.flit_w - SEQ_BITS)) - 1
        self._cache = {}

    def make(self, seq):
        seq &= SEQ_MASK
        flit = self._cache.get(seq)
        if flit is None:
            digest = hashlib.shake_256(self.stream + seq.to_bytes(4, "little")).digest(
                self._fill_bytes
            )
            fill = int.from_bytes(digest, "little") & self._fill_mask
            flit = seq | (fill << SEQ_BITS)
            if len(self._cache) > 4096:
                self._cache.clear()
            self._cache[seq] = flit
        return flit

    def seq_of(self, flit):
        return flit & SEQ_MASK

    def check(self, flit):
        """The sequence number of a well-formed flit, or None."""
        seq = flit & SEQ_MASK
        if self.make(seq) != flit:
            return None
        return seq

    def chunk(self, flit, index):
        return (flit >> (index * self.lane_w)) & ((1 << self.lane_w) - 1)

    def describe(self, flit, around=8):
        """Which flit each chunk came from, for a malformed flit."""
        seq = flit & SEQ_MASK
        sources = []
        for index in range(NUM_LANES):
            chunk = self.chunk(flit, index)
            found = "?"
            for candidate in range(max(0, seq - around), seq + around + 1):
                if self.chunk(self.make(candidate), index) == chunk:
                    found = str(candidate)
                    break
            sources.append(found)
        return "chunks from flits [%s]" % ", ".join(sources)
