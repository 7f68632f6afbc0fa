"""Observes the statement of work's write-buffer races at the top level for coverage: a read
of a line during which a WR to that line was issued on the DFI (read hitting a write as it
drains), a second write to a line issued while a partial write to it still waited for its WR
(read-modify-write racing a second write), and reads for which more than one value was legal.
DRAM commands are mapped back to line addresses with the address map model; DFI clocks are
converted to simulation time with the core period."""

import bisect
import collections

import cocotb
from cocotb.triggers import Edge

from pyuvm import uvm_component

from dv.model import fl_regmap as rm
from dv.model.fl_addr_map import FlAddrMap


class FlRaceMonitor(uvm_component):
    def build_phase(self):
        self.cov = None
        self.cfg = None
        self.core_ps = 2500
        self.wr_times = collections.defaultdict(list)   # line -> WR command times (ps)
        self.writes = collections.defaultdict(list)     # line -> write bursts
        self.counts = collections.Counter()
        self.amap = None
        self.ref = None
        self._races = 0
        self.turn_cycles = []
        self.switch_cycles = []
        self._last_dir = None

    def setup(self, cfg, core_ps, cov, ref):
        self.cfg = cfg
        self.core_ps = core_ps
        self.cov = cov
        self.ref = ref
        self.amap = FlAddrMap(cfg, *rm.map_reset(cfg))

    def dram_event(self, e):
        if e["cmd"] in ("RD", "WR"):
            if self._last_dir is not None and self._last_dir != e["cmd"]:
                self.turn_cycles.append(e["t"] >> 2)
            self._last_dir = e["cmd"]
        if e["cmd"] == "WR":
            la = self.amap.unmap(e["rank"], e["bg"], e["ba"], e["row"], e["col"])
            self.wr_times[la].append((e["t"] >> 2) * self.core_ps)

    def _hit(self, name):
        self.counts[name] += 1
        if self.cov is not None:
            self.cov.event(name)

    def burst_done(self, b):
        off = self.cfg.OFF_BITS
        mask = (1 << self.cfg.MAP_W) - 1
        if b.kind == "R":
            if b.t_resp is None or b.lost:
                return
            for la in b.lines(off):
                ts = self.wr_times.get(la & mask)
                if ts:
                    i = bisect.bisect_right(ts, b.t_issue)
                    if i < len(ts) and ts[i] <= b.t_resp:
                        self._hit("rd_during_drain")
                        break
            if self.ref is not None and self.ref.races_seen > self._races:
                self._races = self.ref.races_seen
                self._hit("rd_multi_value")
        else:
            for la in b.lines(off):
                self.writes[la & mask].append(b)

    def watch_table(self, dut):
        """Record the cycles at which the scheduler's active history table (the contract net
        sched_table of the top level) changes; returns False if the net is not visible."""
        try:
            sig = dut.u_ddrc.sched_table
            int(sig.value)
        except (AttributeError, ValueError):
            return False

        async def run():
            while True:
                await Edge(sig)
                self.switch_cycles.append(int(dut.tb_cycle.value))
        cocotb.start_soon(run())
        return True

    def finish(self):
        """Evaluate write-after-partial-write races and table switches at turnarounds over
        the whole test."""
        for c in self.switch_cycles:
            i = bisect.bisect_left(self.turn_cycles, c - 8)
            if i < len(self.turn_cycles) and self.turn_cycles[i] <= c + 8:
                self._hit("table_switch_at_turnaround")
        wb = self.cfg.WORD_BYTES
        for la, ws in self.writes.items():
            ts = self.wr_times.get(la, [])
            if len(ws) > 1:
                ws = sorted(ws, key=lambda b: b.t_issue)
                for i, w1 in enumerate(ws[:-1]):
                    j = bisect.bisect_right(ts, w1.t_issue)
                    t_drain = ts[j] if j < len(ts) else None
                    w2 = ws[i + 1]
                    if t_drain is None or w2.t_issue < t_drain:
                        self._hit("wr_same_line_in_flight")
                        if self._partial(w1, la, wb):
                            self._hit("rmw_second_write")
        return dict(self.counts)

    def _partial(self, b, la, wb):
        off = self.cfg.OFF_BITS
        bytes_ = [a for a in b.written_bytes() if (a >> off) == la]
        words = collections.Counter(a // wb for a in bytes_)
        return any(n != wb for n in words.values()) or not bytes_
