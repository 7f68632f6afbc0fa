"""Soak event: a shadow timing set applied at self-refresh (register map, "Timing set": the
load waits, STATUS.timing_apply pending, until every rank is in self-refresh and happens there
atomically, IRQ_RAW.timing_applied). The event alternates between two sets that differ only in
fields no mode register holds (row, activate-window, turnaround and refresh-cycle times), so no
post-apply list is needed. The shadow fields are written and CTRL.timing_apply is requested
while some rank is awake; the device model takes the new set at the SRE that puts the last rank
in self-refresh (how the apply is defined) and checks every later command against it. The
self-refresh comes from the schedule (a gap, a controller quiesce) within `length` cycles, or
else from a gap the event asks for (force_gap cycles). Checks: timing_applied before the end
of the forced gap or APPLY_WAIT cycles after it, the device model switched before it, pending
clear, T_ACTIVE of every changed field the new value."""

import cocotb
from cocotb.triggers import ClockCycles

from dv.model import fl_regmap as rm

from .fl_base_test import FlTestFailure
from .fl_qch_util import all_sr
from .fl_soak_event import FlSoakEvent

DELTA = {"RCD": 2, "RP": 2, "RAS": 4, "RC": 6, "RRD_S": 1, "RRD_L": 1, "FAW": 4, "WTR_S": 1,
         "WTR_L": 1, "RTW": 2, "RFC": 40}
STATUS_TIMING_PENDING = 1 << 6
APPLY_WAIT = 8000
POLL = 100


class FlEvTimingApply(FlSoakEvent):
    KIND = "timing_apply"

    def __init__(self, test, gap, force_gap):
        super().__init__(test)
        self.gap = gap
        self.force_gap = force_gap
        self.applied = 0
        self.forced = 0
        base = dict(test.tb.timing)
        self.sets = [dict(base, **{k: base[k] + v for k, v in DELTA.items()}), base]
        self.switched = []
        self.new = None
        test.dev.listeners.append(self._on_cmd)

    def _on_cmd(self, e):
        t = self.test
        if (self.new is not None and e["cmd"] == "SRE" and not self.switched
                and all_sr(t)):
            t.dev.timing = dict(self.new)
            self.switched.append(e["t"])

    async def _applied(self):
        return (await self.test.apb.read(rm.IRQ_RAW)) & rm.IRQ_TIMING_APPLIED

    async def run(self, target, length):
        t = self.test
        apb = t.apb
        async with self.running(target) as c0:
            new = self.sets[self.applied % 2]
            for k in DELTA:
                await apb.write(rm.t_shadow(k), new[k])
            await apb.write(rm.IRQ_RAW, rm.IRQ_TIMING_APPLIED)
            # Requested while some rank is awake, so that the next all-ranks self-refresh
            # (the one the device model switches at) comes after the request.
            while all_sr(t):
                await ClockCycles(t.dut.core_clk, 10)
            self.switched = []
            self.new = new
            await t.set_ctrl(rm.CTRL_TIMING_APPLY, True, pulse=True)
            done = False
            for _ in range(max(1, length // POLL)):
                await ClockCycles(t.dut.core_clk, POLL)
                if await self._applied():
                    done = True
                    break
            forced = None
            if not done:
                # The forced gap may wait for the gap lock (a row-hit window holds it): the
                # apply must come within the gap or APPLY_WAIT cycles after its end.
                self.forced += 1
                forced = cocotb.start_soon(self.gap.run(None, self.force_gap))
                left = APPLY_WAIT
                while left > 0:
                    await ClockCycles(t.dut.core_clk, POLL)
                    if await self._applied():
                        done = True
                        break
                    if forced.done():
                        left -= POLL
            c1 = t.now_cycles()
            if not done:
                raise FlTestFailure(f"timing apply requested in cycle {c0}: IRQ_RAW."
                                    f"timing_applied not set by cycle {c1} (a gap of "
                                    f"{self.force_gap} cycles asked for; ranks "
                                    f"{[rk.state for rk in t.dev.ranks]})")
            if not self.switched:
                raise FlTestFailure(f"timing apply requested in cycle {c0}: timing_applied by "
                                    f"cycle {c1} without every rank in self-refresh at the "
                                    f"device model since the request")
            self.new = None
            st = await apb.read(rm.STATUS)
            if st & STATUS_TIMING_PENDING:
                raise FlTestFailure(f"STATUS.timing_apply still pending after timing_applied "
                                    f"(cycle {c1})")
            act = {k: (await apb.read(rm.t_active(k))) & 0xFFFF for k in DELTA}
            bad = {k: (v, new[k]) for k, v in act.items() if v != new[k]}
            if bad:
                raise FlTestFailure(f"T_ACTIVE after the apply of cycle {c1} (read, set): {bad}")
            await apb.write(rm.IRQ_RAW, rm.IRQ_TIMING_APPLIED)
            self.applied += 1
            if forced is not None:
                await forced
        self.log.append((c0, target, f"applied by cycle {c1} (device model switched at nCK "
                                     f"{self.switched[0]}){', gap forced' if forced else ''}"))
