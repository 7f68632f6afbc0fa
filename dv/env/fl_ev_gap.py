"""Soak event: a traffic gap. No port starts a new round; once every port has finished its round
and nothing is outstanding, the controller stays idle for `length` core cycles, so that the
ranks reach power-down (PWR0.pd_idle) or self-refresh (PWR1.sr_idle) by themselves, or neither,
by the length drawn; then traffic resumes, which wakes them (power manager unit page, "Rank
low-power states"). Nothing is blocked by a gap: it only waits for the work in flight."""

from cocotb.triggers import ClockCycles

from .fl_soak_event import FlSoakEvent


class FlEvGap(FlSoakEvent):
    KIND = "gap"

    def __init__(self, test, traffic):
        super().__init__(test)
        self.traffic = traffic

    async def run(self, target, length):
        t = self.test
        async with self.running(target) as c0:
            self.traffic.gap = True
            while not self.traffic.all_idle():
                await ClockCycles(t.dut.core_clk, 10)
            c1 = t.now_cycles()
            await ClockCycles(t.dut.core_clk, length)
            states = sorted({rk.state for rk in t.dev.ranks})
            self.traffic.gap = False
        self.log.append((c0, target, f"idle after {c1 - c0} cycles, {length} idle, ranks "
                                     f"{'/'.join(states)}"))
        return states
