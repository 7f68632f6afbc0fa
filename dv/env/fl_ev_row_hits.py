"""Soak event: row-hit traffic for `length` core cycles, or up to EXTEND times that until the
refresh limit is seen. Every port reads (FIXED bursts) and writes the lines of one row of a
bank of its own (FlSoakTraffic.row_hits), so that row hits stay queued and an unforced refresh
finds no idle slot: refresh reaches its postponement limit and is forced (refresh unit page,
"Placement" and rule 7). Whether the limit was reached is read from the design's REF_STATUS
(postponed refreshes per rank, register map), polled every POLL cycles in the window: a state
observed, not a value checked (the device model checks every refresh deadline
independently). The device model's own owed count at each REF in the window is logged beside
it (JESD79-4 "Refresh Command"; it credits the extra REF after each self-refresh exit as
pulled in, so it reads lower than the design's count after exits). A gap and a row-hit window
exclude each other (the gap's lock): both set the traffic's mode. With probability QCH_PROB a
controller quiesce (the test's quiesce event, its checks included) is requested once
REF_STATUS shows max(1, limit - 1) owed, so that the ranks enter self-refresh with refreshes
owed and the window's row hits, after the wake, drive the count to the limit again from the
frozen count (refresh unit page, rule 2)."""

import cocotb
from cocotb.triggers import ClockCycles

from dv.model import fl_regmap as rm

from .fl_soak_event import FlSoakEvent

POLL = 40
EXTEND = 4
QCH_PROB = 0.5
QCH_HOLD = 200             # cycles the quiesce is held once accepted
PENDING_W = 4                # REF_STATUS field width per rank


class FlEvRowHits(FlSoakEvent):
    KIND = "row_hits"

    def __init__(self, test, traffic, gap, ctrl_qch=None):
        super().__init__(test)
        self.traffic = traffic
        self.gap = gap
        self.ctrl_qch = ctrl_qch
        self.quiesces = 0
        self.at_limit = 0
        self.found = []            # owed count at each REF in a window (device model)
        test.dev.listeners.append(self._on_cmd)

    def _on_cmd(self, e):
        if self.active and e["cmd"] == "REF" and e.get("postponed") is not None:
            self.found.append(e["postponed"])

    def lock(self, target):
        return self.gap.lock(None)

    async def run(self, target, length):
        t = self.test
        ranks = t.cfg.NUM_RANKS
        mask = (1 << PENDING_W) - 1
        most = 0
        polls_at_limit = 0
        want_qch = self.ctrl_qch is not None and t.tb.rnd.random() < QCH_PROB
        q = None
        async with self.running(target) as c0:
            n0 = len(self.found)
            self.traffic.row_hits = True
            # At least `length` cycles; longer, up to EXTEND times that, until the limit is
            # seen (an event that stops or holds ports in the window gives refresh idle slots).
            while (t.now_cycles() < c0 + length
                   or (not polls_at_limit and t.now_cycles() < c0 + EXTEND * length)):
                await ClockCycles(t.dut.core_clk, POLL)
                st = await t.apb.read(rm.REF_STATUS)
                pend = max((st >> (PENDING_W * r)) & mask for r in range(ranks))
                most = max(most, pend)
                polls_at_limit += 1 if pend >= t.tb.postpone else 0
                if want_qch and q is None and pend >= max(1, t.tb.postpone - 1):
                    q = cocotb.start_soon(self.ctrl_qch.run(None, QCH_HOLD))
                    self.quiesces += 1
                    polls_at_limit = 0
            self.traffic.row_hits = False
            if q is not None:
                await q
        self.at_limit += 1 if polls_at_limit else 0
        self.log.append((c0, target, f"{t.now_cycles() - c0} cycles"
                                     f"{', a quiesce in it' if q is not None else ''}, "
                                     f"REF_STATUS largest {most} "
                                     f"(limit {t.tb.postpone}, at it in {polls_at_limit} "
                                     f"polls); device model's owed count at the REFs "
                                     f"{self.found[n0:]}"))
