"""Unit test of the grant monitor's port-reset drain (dv/env/fl_grant_monitor.py) against the
ordering rules of the AMBA AXI and ACE Protocol Specification, "Transaction ordering" and
"Transaction identifiers" (AXI4): transactions of one ID complete in issue order, transactions
of different IDs in any order. Grant records are built as the testbench wrapper's tb_grant
encodes them and fed to the monitor with no simulator; errors go to a stand-in scoreboard.
Runs under pytest.

Cases: bursts of two IDs left at a port reset, their drained grants interleaved across the IDs
(an urgent read overtaking an older read of another ID, as the AXI4 port's urgent walk does):
no error; two drained bursts of one ID granted younger first: an error; the same two cases for
write bursts (a write grant carries no AWID); the first grant of a burst issued after the reset
ends the drain; the port's first request accepted after the reset ends it too."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", ".."))

from dv.env import fl_grant_monitor as gm  # noqa: E402
from dv.model.fl_axi_txn import AxiBurst  # noqa: E402

OFF_BITS = 6               # 64-byte lines
BUS_BYTES = 16
BEATS_PER_LINE = 64 // BUS_BYTES


class Cfg:
    NUM_PORTS = 2
    OFF_BITS = OFF_BITS


class Ref:
    def __init__(self):
        self.writes = []

    def in_range(self, addr):
        return True

    def write_granted(self, b, la, beats, key):
        self.writes.append((b.id, la))

    def line_unknown(self, la):
        pass


class Sb:
    def __init__(self):
        self.errors = []

    def error(self, msg):
        self.errors.append(msg)


class Bench:
    """A monitor with its stand-ins and the grant record count of the wrapper."""
    made = 0

    def __init__(self):
        Bench.made += 1
        self.mon = gm.FlGrantMonitor(f"grants{Bench.made}", None)
        self.mon.build_phase()
        self.ref = Ref()
        self.sb = Sb()
        self.mon.setup(Cfg(), self.ref, self.sb)
        self.mon.armed = True
        self.count = 0

    def burst(self, kind, port, axi_id, line, nlines):
        nb = nlines * BEATS_PER_LINE
        data = [0x5A] * nb if kind == "W" else None
        strb = [0xFFFF] * nb if kind == "W" else None
        b = AxiBurst(kind, port, axi_id, line << OFF_BITS, nb, 4, data=data, strb=strb,
                     bus_bytes=BUS_BYTES)
        self.mon.on_req(b)
        return b

    def grant(self, kind, port, line, axi_id=0):
        """One grant record: a read grant of ARID axi_id or a write grant, of port port."""
        self.count += 1
        v = self.count << gm.REC_COUNT
        if kind == "R":
            v |= 1 << gm.REC_RD_VALID
            v |= port << gm.REC_RD_REQ
            v |= axi_id << gm.REC_RD_ID
            v |= line << gm.REC_RD_LADDR
        else:
            v |= 1 << gm.REC_WR_VALID
            v |= port << gm.REC_WR_REQ
            v |= 1 << gm.REC_WR_STRB
            v |= line << gm.REC_WR_LADDR
        self.mon._record(v)


def drained_pair(kind):
    """Port 0: a burst of ID 1 (lines 0x100..0x103), then one of ID 2 (0x200..0x202), then the
    port reset with nothing granted."""
    t = Bench()
    t.burst(kind, 0, 1, 0x100, 4)
    t.burst(kind, 0, 2, 0x200, 3)
    t.mon.port_reset(0)
    return t


def test_read_drain_across_ids_any_order():
    """The younger burst of ID 2 granted ahead of and between the lines of the older ID 1."""
    t = drained_pair("R")
    for la, i in ((0x200, 2), (0x100, 1), (0x201, 2), (0x202, 2), (0x101, 1), (0x102, 1),
                  (0x103, 1)):
        t.grant("R", 0, la, i)
    assert t.sb.errors == []
    assert t.mon.drain[(0, "R")] == type(t.mon.drain[(0, "R")])()


def test_read_drain_within_id_in_order():
    """Two drained bursts of ID 1: a line of the younger granted while the older has lines
    left is an error."""
    t = Bench()
    t.burst("R", 0, 1, 0x100, 2)
    t.burst("R", 0, 1, 0x300, 2)
    t.mon.port_reset(0)
    t.grant("R", 0, 0x100, 1)
    t.grant("R", 0, 0x300, 1)
    assert len(t.sb.errors) == 1
    assert "out of its ID's order" in t.sb.errors[0]


def test_read_drain_ends_at_new_burst():
    """A burst issued after the reset: its first grant ends the drain, so a drained line
    granted afterwards is an error."""
    t = drained_pair("R")
    t.grant("R", 0, 0x200, 2)
    t.burst("R", 0, 3, 0x400, 1)
    t.grant("R", 0, 0x400, 3)
    assert t.sb.errors == []
    t.grant("R", 0, 0x100, 1)
    assert len(t.sb.errors) == 1


def test_write_drain_across_ids_any_order():
    t = drained_pair("W")
    for la in (0x200, 0x201, 0x100, 0x202, 0x101, 0x102, 0x103):
        t.grant("W", 0, la)
    assert t.sb.errors == []
    assert sorted(t.ref.writes) == sorted([(1, 0x100 + n) for n in range(4)] +
                                          [(2, 0x200 + n) for n in range(3)])


def test_write_drain_within_id_in_order():
    t = Bench()
    t.burst("W", 0, 1, 0x100, 2)
    t.burst("W", 0, 1, 0x300, 1)
    t.mon.port_reset(0)
    t.grant("W", 0, 0x300)
    assert len(t.sb.errors) == 1
    assert "out of its ID's order" in t.sb.errors[0]


def test_other_port_unaffected():
    """Port 1's bursts are matched as before while port 0 drains."""
    t = drained_pair("R")
    t.burst("R", 1, 1, 0x500, 2)
    t.grant("R", 1, 0x500, 1)
    t.grant("R", 0, 0x200, 2)
    t.grant("R", 1, 0x501, 1)
    t.grant("R", 0, 0x100, 1)
    assert t.sb.errors == []


def test_read_drain_ends_at_hold_end():
    """A drained burst that the core had dropped and a burst issued after the reset with its
    ARID and line: once the port has accepted a request after the reset (its hold is over, so
    the core side is drained: AXI port unit page, "Port reset", steps 3 and 4), a grant of that
    line is the new burst's, not the drained one's."""
    t = Bench()
    old = t.burst("R", 0, 1, 0x100, 1)
    t.mon.port_reset(0)
    new = t.burst("R", 0, 1, 0x100, 1)
    t.mon.hold_ended(0)
    t.grant("R", 0, 0x100, 1)
    assert t.sb.errors == []
    assert all(k is not None for k in new.beat_key)
    assert all(k is None for k in old.beat_key)
