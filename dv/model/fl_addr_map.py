"""Address map model: line address to {rank, bank group, bank, row, column} and back, from the
register map document (MAP0, MAP1 fields; bank-group XOR hash)."""


class FlAddrMap:
    def __init__(self, cfg, map0, map1):
        self.cfg = cfg
        self.rank_pos = map0 & 0x1F
        self.bg_pos = (map0 >> 8) & 0x1F
        self.ba_pos = (map0 >> 16) & 0x1F
        self.row_pos = (map0 >> 24) & 0x1F
        self.col_pos = map1 & 0x1F
        self.xor_en = (map1 >> 8) & 1
        self.xor_pos = (map1 >> 16) & 0x1F
        self.rank_w = cfg.RANK_BITS
        self.bg_w = cfg.BG_W
        self.ba_w = cfg.BA_W
        self.row_w = cfg.ROW_W
        self.colf_w = cfg.COL_W - 3

    @staticmethod
    def _f(v, pos, w):
        return (v >> pos) & ((1 << w) - 1) if w else 0

    def map(self, laddr):
        """Line address (low MAP_W bits used) -> (rank, bg, ba, row, col)."""
        rank = self._f(laddr, self.rank_pos, self.rank_w)
        bg = self._f(laddr, self.bg_pos, self.bg_w)
        ba = self._f(laddr, self.ba_pos, self.ba_w)
        row = self._f(laddr, self.row_pos, self.row_w)
        col = self._f(laddr, self.col_pos, self.colf_w) << 3
        if self.xor_en:
            bg ^= self._f(row, self.xor_pos, self.bg_w)
        return rank, bg, ba, row, col

    def unmap(self, rank, bg, ba, row, col):
        if self.xor_en:
            bg ^= self._f(row, self.xor_pos, self.bg_w)
        la = 0
        la |= (rank & ((1 << self.rank_w) - 1)) << self.rank_pos if self.rank_w else 0
        la |= (bg & ((1 << self.bg_w) - 1)) << self.bg_pos
        la |= (ba & ((1 << self.ba_w) - 1)) << self.ba_pos
        la |= (row & ((1 << self.row_w) - 1)) << self.row_pos
        la |= ((col >> 3) & ((1 << self.colf_w) - 1)) << self.col_pos
        return la

    def addr_of(self, rank, bg, ba, row, col):
        return self.unmap(rank, bg, ba, row, col) << self.cfg.OFF_BITS
