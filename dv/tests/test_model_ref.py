"""Unit test of the reference model: AXI4 beat addressing, the ordering rules (must-see after
B, either value while racing), DECERR and SLVERR expectations. Runs under pytest."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", ".."))

from dv.model.fl_axi_txn import DECERR, INCR, OKAY, SLVERR, WRAP, AxiBurst  # noqa: E402
from dv.model.fl_cfg import FlCfg  # noqa: E402
from dv.model.fl_ref_model import FlRefModel  # noqa: E402


def wr(port, addr, val, t, nbytes=16):
    b = AxiBurst("W", port, 0, addr, 1, 4, INCR, data=[int.from_bytes(bytes([val]) * 16,
                                                                       "little")],
                 strb=[(1 << nbytes) - 1 << (addr % 16)], bus_bytes=16)
    b.t_issue = t
    return b


def rd(port, addr, t):
    b = AxiBurst("R", port, 0, addr, 1, 4, INCR, bus_bytes=16)
    b.t_issue = t
    return b


def test_beat_addresses():
    b = AxiBurst("R", 0, 0, 0x1004, 4, 2, WRAP, bus_bytes=16)
    assert b.beats == [0x1004, 0x1008, 0x100C, 0x1000]
    b = AxiBurst("R", 0, 0, 0x1003, 3, 2, INCR, bus_bytes=16)
    assert b.beats == [0x1003, 0x1004, 0x1008]
    assert b.lanes(0) == (3, 3) and b.lanes(1) == (4, 7)
    b = AxiBurst("R", 0, 0, 0x1004, 2, 2, WRAP, bus_bytes=8)
    assert b.beats == [0x1004, 0x1000]
    assert b.lanes(1) == (0, 3)


def test_ordering():
    m = FlRefModel(FlCfg("camera_soc"))
    w1 = wr(0, 0x100, 0x11, 10)
    m.write_issued(w1, 10)
    m.write_done(w1, 20)
    # Read after B must see w1.
    r = rd(1, 0x100, 30)
    assert m.check_read_beat(r, 0, int.from_bytes(b"\x11" * 16, "little"), OKAY, 40) == []
    assert m.check_read_beat(r, 0, 0, OKAY, 40)
    # Read racing w1 (issued before its B): old or new.
    r2 = rd(1, 0x100, 15)
    assert m.check_read_beat(r2, 0, 0, OKAY, 40) == []
    assert m.check_read_beat(r2, 0, int.from_bytes(b"\x11" * 16, "little"), OKAY, 40) == []
    # A second write from another port issued after w1's B dominates it.
    w2 = wr(2, 0x100, 0x22, 25)
    m.write_issued(w2, 25)
    m.write_done(w2, 35)
    r3 = rd(1, 0x100, 50)
    assert m.check_read_beat(r3, 0, int.from_bytes(b"\x22" * 16, "little"), OKAY, 60) == []
    assert m.check_read_beat(r3, 0, int.from_bytes(b"\x11" * 16, "little"), OKAY, 60)
    # Same port, later AW: ordered even before the first B.
    w3 = wr(3, 0x200, 0x33, 100)
    w4 = wr(3, 0x200, 0x44, 101)
    m.write_issued(w3, 100)
    m.write_issued(w4, 101)
    m.write_done(w3, 110)
    m.write_done(w4, 111)
    r4 = rd(0, 0x200, 120)
    assert m.check_read_beat(r4, 0, int.from_bytes(b"\x33" * 16, "little"), OKAY, 130)


def test_decerr_and_ue():
    cfg = FlCfg("camera_soc")
    m = FlRefModel(cfg, map_limit=0x100)
    r = rd(0, 0x100 << cfg.OFF_BITS, 10)
    assert m.check_read_beat(r, 0, 0, DECERR, 20) == []
    assert m.check_read_beat(r, 0, 0, OKAY, 20)
    m.inject_ue(0x1008, 5)
    r = rd(0, 0x1000, 10)
    assert m.check_read_beat(r, 0, 0, SLVERR, 20) == []
    assert m.check_read_beat(r, 0, 0, OKAY, 20)
    # Partial write keeps the word uncorrectable.
    w = AxiBurst("W", 0, 0, 0x1008, 1, 0, INCR, data=[0xAB << 64], strb=[1 << 8], bus_bytes=16)
    m.write_issued(w, 30)
    m.write_done(w, 40)
    r = rd(0, 0x1000, 50)
    assert m.check_read_beat(r, 0, 0, SLVERR, 60) == []
    # Full-word write clears it.
    w = AxiBurst("W", 0, 0, 0x1008, 1, 3, INCR, data=[0x55 << 64], strb=[0xFF << 8], bus_bytes=16)
    m.write_issued(w, 70)
    m.write_done(w, 80)
    r = rd(0, 0x1000, 90)
    assert m.check_read_beat(r, 0, 0x55 << 64, OKAY, 100) == []
