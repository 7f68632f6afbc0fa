"""Soak event: row-hit traffic for `length` core cycles, or up to EXTEND times that until the
refresh limit is seen. Every port reads (FIXED bursts) and writes the lines of one row of a
bank of its own (FlSoakTraffic.row_hits), so that row hits stay queued and an unforced refresh
finds no idle slot: refresh reaches its postponement limit and is forced (refresh unit page,
"Placement" and rule 7). Whether the limit was reached is read from the value the design's
REF_STATUS returns (postponed refreshes per rank, register map: the registered owed counts of
the command side, fl_ddrc_cmd's ref_pending_reg), sampled every core cycle of the window: a
state observed, not a value checked (the device model checks every refresh deadline
independently). The count is at the limit only from the interval's expiry to the forced REF
(rule 7: the rank's banks precharged, then the REF; about 12 core cycles at doorbell-cam), and
a REF_STATUS read over APB samples the register in one cycle of a poll every 70 to 110
cycles, so a window can pass the limit many times unseen by the polls. REF_STATUS is still
polled every POLL cycles (its largest value is logged, and the quiesce below is started from
it). The device model's own owed count at each REF in the window is logged beside it
(JESD79-4 "Refresh Command"; it credits the extra REF after each self-refresh exit as pulled
in, so it reads lower than the design's count after exits). A gap and a row-hit window
exclude each other (the gap's lock): both set the traffic's mode. With probability QCH_PROB a
controller quiesce (the test's quiesce event, its checks included) is requested once
REF_STATUS shows max(1, limit - 1) owed, so that the ranks enter self-refresh with refreshes
owed and the window's row hits, after the wake, drive the count to the limit again from the
frozen count (refresh unit page, rule 2)."""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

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
        self._seen = 0             # cycles of the window with REF_STATUS's value at the limit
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
            self._seen = 0
            watch = cocotb.start_soon(self._watch(ranks, mask))
            try:
                # At least `length` cycles; longer, up to EXTEND times that, until the limit
                # is seen (an event that stops or holds ports in the window gives refresh idle
                # slots).
                while (t.now_cycles() < c0 + length
                       or (not self._seen and t.now_cycles() < c0 + EXTEND * length)):
                    await ClockCycles(t.dut.core_clk, POLL)
                    st = await t.apb.read(rm.REF_STATUS)
                    pend = max((st >> (PENDING_W * r)) & mask for r in range(ranks))
                    most = max(most, pend)
                    polls_at_limit += 1 if pend >= t.tb.postpone else 0
                    if want_qch and q is None and pend >= max(1, t.tb.postpone - 1):
                        q = cocotb.start_soon(self.ctrl_qch.run(None, QCH_HOLD))
                        self.quiesces += 1
                        polls_at_limit = 0
                        self._seen = 0
            finally:
                watch.cancel()
            self.traffic.row_hits = False
            if q is not None:
                await q
        self.at_limit += 1 if self._seen else 0
        self.log.append((c0, target, f"{t.now_cycles() - c0} cycles"
                                     f"{', a quiesce in it' if q is not None else ''}, "
                                     f"REF_STATUS at the limit {t.tb.postpone} in "
                                     f"{self._seen} cycles (polls: largest {most}, at the "
                                     f"limit in {polls_at_limit}); device model's owed count "
                                     f"at the REFs {self.found[n0:]}"))

    async def _watch(self, ranks, mask):
        """Cycles of the window in which the value REF_STATUS returns shows the limit for
        some rank (self._seen; cleared with the polls' count when the quiesce starts)."""
        t = self.test
        reg = t.dut.u_ddrc.u_cmd.ref_pending_reg
        while True:
            await RisingEdge(t.dut.core_clk)
            v = int(reg.value)
            if max((v >> (PENDING_W * r)) & mask for r in range(ranks)) >= t.tb.postpone:
                self._seen += 1
