"""Soak event: row-hit traffic for `length` core cycles. Every port reads (FIXED bursts) and
writes the lines of one row of a bank of its own (FlSoakTraffic.row_hits), so that row hits
stay queued and an unforced refresh finds no idle slot: refresh reaches its postponement limit
and is forced (refresh unit page, "Placement" and rule 7). Whether the limit was reached is read
from the design's REF_STATUS (postponed refreshes per rank, register map), polled every POLL
cycles in the window: a state observed, not a value checked (the device model checks every
refresh deadline independently). The device model's own owed count at each REF in the window
is logged beside it (JESD79-4 "Refresh Command"; it credits the extra REF after each
self-refresh exit as pulled in, so it reads lower than the design's count after exits). A gap
and a row-hit window exclude each other (the gap's lock): both set the traffic's mode."""

from cocotb.triggers import ClockCycles

from dv.model import fl_regmap as rm

from .fl_soak_event import FlSoakEvent

POLL = 40
PENDING_W = 4                # REF_STATUS field width per rank


class FlEvRowHits(FlSoakEvent):
    KIND = "row_hits"

    def __init__(self, test, traffic, gap):
        super().__init__(test)
        self.traffic = traffic
        self.gap = gap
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
        async with self.running(target) as c0:
            n0 = len(self.found)
            self.traffic.row_hits = True
            while t.now_cycles() < c0 + length:
                await ClockCycles(t.dut.core_clk, POLL)
                st = await t.apb.read(rm.REF_STATUS)
                pend = max((st >> (PENDING_W * r)) & mask for r in range(ranks))
                most = max(most, pend)
                polls_at_limit += 1 if pend >= t.tb.postpone else 0
            self.traffic.row_hits = False
        self.at_limit += 1 if polls_at_limit else 0
        self.log.append((c0, target, f"REF_STATUS largest {most} (limit {t.tb.postpone}, at it in "
                                     f"{polls_at_limit} polls); device model's owed count at "
                                     f"the REFs {self.found[n0:]}"))
