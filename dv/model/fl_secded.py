"""SECDED model: extended Hamming code over one DRAM beat (64 data bits, 8 check bits, or 32
data bits, 7 check bits).

Written from the textbook construction, independently of the design: codeword positions
1..k+r, check bit i at position 2^i, data bits at the other positions in ascending order;
check bit i is the parity of every data bit whose position has bit i set; the top check bit is
the parity of all data and Hamming check bits (double-error detection). ECC lane bit i holds
Hamming check bit i for i < r, bit r holds the overall parity.

The code the design uses is defined by the ECC unit page (doc/units/ecc.rst); until that page
states it, this is the assumed code (see FlSecded.CODE_SOURCE) and the device model does not
compare written check bits against it unless told to."""

OK = 0
CE = 1
UE = 2


class FlSecded:
    CODE_SOURCE = "extended Hamming (assumed; doc/units/ecc.rst not yet written)"

    def __init__(self, data_w=64):
        assert data_w in (32, 64)
        self.k = data_w
        self.r = 7 if data_w == 64 else 6
        self.ecc_w = self.r + 1
        # Positions of data bits.
        pos = []
        p = 1
        while len(pos) < self.k:
            if p & (p - 1):
                pos.append(p)
            p += 1
        self.data_pos = pos
        self.n = pos[-1]
        self.masks = []
        for i in range(self.r):
            m = 0
            for j, dp in enumerate(pos):
                if dp >> i & 1:
                    m |= 1 << j
            self.masks.append(m)
        self.pos_to_data = {dp: j for j, dp in enumerate(pos)}
        self.data_mask = (1 << self.k) - 1

    def encode(self, data):
        data &= self.data_mask
        c = 0
        for i, m in enumerate(self.masks):
            c |= ((data & m).bit_count() & 1) << i
        overall = (data.bit_count() + c.bit_count()) & 1
        return c | (overall << self.r)

    def decode(self, data, ecc):
        """Returns (status, corrected data, syndrome byte {overall mismatch, hamming syndrome})."""
        data &= self.data_mask
        c_stored = ecc & ((1 << self.r) - 1)
        p_stored = (ecc >> self.r) & 1
        c_calc = 0
        for i, m in enumerate(self.masks):
            c_calc |= ((data & m).bit_count() & 1) << i
        s = c_calc ^ c_stored
        q = ((data.bit_count() + c_stored.bit_count()) & 1) ^ p_stored
        synd = s | (q << self.r)
        if s == 0 and q == 0:
            return OK, data, synd
        if q == 1:
            if s == 0:
                return CE, data, synd          # overall parity bit itself
            if s & (s - 1) == 0:
                return CE, data, synd          # a Hamming check bit
            j = self.pos_to_data.get(s)
            if j is None:
                return UE, data, synd          # points outside the codeword
            return CE, data ^ (1 << j), synd
        return UE, data, synd
