"""Soak event: a traffic gap. No port starts a new sequence; once every port has finished its
sequence and nothing is outstanding, the controller stays idle for `length` core cycles, so
that the ranks reach power-down (PWR0.pd_idle) or self-refresh (PWR1.sr_idle) by themselves, or
neither, by the length drawn; then traffic resumes, which wakes them (power manager unit page,
"Rank low-power states"). With probability SHORT_WAKE_PROB (when the test gives the
self-refresh gap length sr_gap) 2 to SHORT_WAKES_MAX short wakes follow: traffic for
WAKE_CYCLES, then a gap of sr_gap cycles, so that self-refresh is entered and left often with
awake periods near or below tREFI (JESD79-4 "Self-Refresh Operation": an extra REF after each
exit before the next entry, checked by the device model). Nothing is blocked by a gap: it only
waits for the work in flight."""

from cocotb.triggers import ClockCycles

from .fl_soak_event import FlSoakEvent

SHORT_WAKE_PROB = 0.5
SHORT_WAKES_MAX = 4
WAKE_CYCLES = (20, 150)


class FlEvGap(FlSoakEvent):
    KIND = "gap"

    def __init__(self, test, traffic, sr_gap=None):
        super().__init__(test)
        self.traffic = traffic
        self.sr_gap = sr_gap
        self.short_wakes = 0

    async def _idle(self, length):
        t = self.test
        self.traffic.gap = True
        c0 = t.now_cycles()
        while not self.traffic.all_idle():
            await ClockCycles(t.dut.core_clk, 10)
        c1 = t.now_cycles()
        await ClockCycles(t.dut.core_clk, length)
        self.traffic.gap = False
        return c1 - c0

    async def run(self, target, length):
        t = self.test
        r = t.tb.rnd
        wakes = 0
        if self.sr_gap is not None and r.random() < SHORT_WAKE_PROB:
            wakes = r.randint(2, SHORT_WAKES_MAX)
        async with self.running(target) as c0:
            wait = await self._idle(length)
            states = sorted({rk.state for rk in t.dev.ranks})
            for _ in range(wakes):
                await ClockCycles(t.dut.core_clk, r.randint(*WAKE_CYCLES))
                await self._idle(self.sr_gap)
        self.short_wakes += wakes
        self.log.append((c0, target, f"idle after {wait} cycles, {length} idle, ranks "
                                     f"{'/'.join(states)}"
                                     f"{f', then {wakes} short wakes' if wakes else ''}"))
        return states
