"""Unit test of the SECDED model: known vectors of the extended Hamming construction, every
single-bit error corrected, double-bit errors detected. Runs under pytest."""

import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", ".."))

from dv.model.fl_secded import CE, OK, UE, FlSecded  # noqa: E402


def test_known_vectors():
    c64 = FlSecded(64)
    # Data bit 0 sits at codeword position 3 (check bits 0 and 1), odd overall parity.
    assert c64.encode(0) == 0x00
    assert c64.encode(1) == 0x83
    # Data bit 1 at position 5 (check bits 0 and 2).
    assert c64.encode(2) == 0x85
    # Data bit 63 at position 71 = 0b1000111 (check bits 0, 1, 2, 6).
    assert c64.encode(1 << 63) == 0x80 | 0x47
    c32 = FlSecded(32)
    assert c32.encode(1) == 0x40 | 0x03
    assert c32.ecc_w == 7 and c64.ecc_w == 8


def test_single_and_double_errors():
    rnd = random.Random(7)
    for w in (64, 32):
        c = FlSecded(w)
        n = w + c.ecc_w
        for _ in range(40):
            d = rnd.getrandbits(w)
            e = c.encode(d)
            assert c.decode(d, e)[0] == OK
            for b in range(n):
                dd, ee = (d ^ (1 << b), e) if b < w else (d, e ^ (1 << (b - w)))
                st, fixed, _ = c.decode(dd, ee)
                assert st == CE and fixed == d, (w, b)
            for _ in range(30):
                b1, b2 = rnd.sample(range(n), 2)
                dd, ee = d, e
                for b in (b1, b2):
                    if b < w:
                        dd ^= 1 << b
                    else:
                        ee ^= 1 << (b - w)
                assert c.decode(dd, ee)[0] == UE, (w, b1, b2)
