"""Drain race timed from the WR: for every WR the DDR4 device model sees (its line found with
the address map model), the write and read grants of that line in the core cycles around it,
by offset = grant cycle - cycle of the WR on the DFI. Grants come from the testbench wrapper's
grant record (tb_grant: grant cycle, requester, line, and the count of records since time 0,
modulo 2^16, unwrapped here); the grant monitor keys each piece by the number of the record
since it was armed, so that number plus the monitor's constant difference (its last record
count minus its record number) ties a read grant to the read burst the reference model
checked.

Pipeline (architecture document, "Idle row-hit read" budget): a piece granted in cycle g is in
the address mapper's register in g + 1, where the write buffer compares it (stage M); the WR on
the DFI in cycle w was on the command bus, and drained its line, in w - 1. A grant at offset -2
therefore meets the write buffer in the cycle of the drain request, offset k >= -2 is k + 2
cycles after it.

Strict hits per offset: a read hit is strict when its burst (one line) had bytes checked by
grant order; a write hit is checked when a read grant of the line after it, before the next
write grant of the line, is a strict read (that read's data depends on the write)."""

import bisect
import collections

import cocotb
from cocotb.triggers import Edge

from dv.model import fl_regmap as rm
from dv.model.fl_addr_map import FlAddrMap

from .fl_grant_monitor import (COUNT_MOD, LADDR_MASK, REC_COUNT, REC_RD_LADDR, REC_RD_REQ,
                               REC_RD_VALID, REC_WR_LADDR, REC_WR_REQ, REC_WR_VALID, REQ_MASK)


class FlDrainOffsets:
    def __init__(self, dut, cfg, offsets):
        self.dut = dut
        self.cfg = cfg
        self.offsets = list(offsets)
        self.mask = (1 << cfg.MAP_W) - 1
        self.amap = FlAddrMap(cfg, *rm.map_reset(cfg))
        self.grants = {}                            # record number -> (cycle, rd line, wr line)
        self.by_line = collections.defaultdict(list)  # line -> [(cycle, n, kind)]
        self.wrs = []                               # (cycle on the DFI, line)
        self.strict = set()                         # grant numbers of strictly checked reads
        self.missed = 0
        self.key_errors = 0
        self._count = None
        self._wraps = 0
        self._task = None
        self.mon = None

    def start(self, dev, sb, mon):
        self.mon = mon
        dev.listeners.append(self.dram_event)
        sb.listeners.append(self.burst_done)
        self._task = cocotb.start_soon(self._run())

    async def _run(self):
        sig = self.dut.tb_grant
        np_ = self.cfg.NUM_PORTS
        while True:
            await Edge(sig)
            v = int(sig.value)
            c = int(self.dut.tb_cycle.value)
            cnt = (v >> REC_COUNT) & (COUNT_MOD - 1)
            if self._count is not None:
                if cnt != (self._count + 1) % COUNT_MOD:
                    self.missed += 1
                if cnt < self._count:
                    self._wraps += 1
            self._count = cnt
            n = cnt + COUNT_MOD * self._wraps
            rd = wr = None
            if v >> REC_RD_VALID & 1 and ((v >> REC_RD_REQ) & REQ_MASK) < np_:
                rd = (v >> REC_RD_LADDR) & LADDR_MASK & self.mask
                self.by_line[rd].append((c, n, "R"))
            if v >> REC_WR_VALID & 1 and ((v >> REC_WR_REQ) & REQ_MASK) < np_:
                wr = (v >> REC_WR_LADDR) & LADDR_MASK & self.mask
                self.by_line[wr].append((c, n, "W"))
            self.grants[n] = (c, rd, wr)

    def dram_event(self, e):
        if e["cmd"] == "WR":
            la = self.amap.unmap(e["rank"], e["bg"], e["ba"], e["row"], e["col"]) & self.mask
            self.wrs.append((e["t"] >> 2, la))

    def burst_done(self, b):
        if b.kind != "R" or not getattr(b, "strict_bytes", 0):
            return
        base = (self.mon.last_count - self.mon.cycle) % COUNT_MOD
        for la, key in getattr(b, "grant_key", {}).items():
            n = key[0] + base
            if n in self.grants and self.grants[n][1] == la & self.mask:
                self.strict.add(n)
            else:
                self.key_errors += 1

    def _checked(self, la, n_w):
        """A read grant of la after write grant n_w, before the next write, is strict (a read
        granted in the cycle of the next write is ordered before it)."""
        for c, n, kind in self.by_line[la]:
            if n <= n_w:
                continue
            if kind == "R" and n in self.strict:
                return True
            if kind == "W":
                return False
        return False

    def table(self):
        """{offset: [write hits, checked write hits, read hits, strict read hits]}."""
        t = {k: [0, 0, 0, 0] for k in self.offsets}
        lo, hi = min(self.offsets), max(self.offsets)
        for w, la in self.wrs:
            gl = self.by_line.get(la, [])
            cyc = [g[0] for g in gl]
            i = bisect.bisect_left(cyc, w + lo)
            while i < len(gl) and gl[i][0] <= w + hi:
                c, n, kind = gl[i]
                row = t[c - w]
                if kind == "W":
                    row[0] += 1
                    row[1] += self._checked(la, n)
                else:
                    row[2] += 1
                    row[3] += n in self.strict
                i += 1
        return t
