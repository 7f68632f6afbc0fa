"""Soak event: the background scrubber on (CTRL.scrub_en) for `length` core cycles, with the
SCRUB.interval the test programmed (register map, "ECC and interrupts"; the scrubber belongs
to the maintenance requester, ECC unit page): scrub reads run beside the traffic and through
the power states (scrub reads alone are work, not activity: power manager unit page, "Rank
low-power states"). The CTRL value is the test's (test.set_ctrl)."""

from cocotb.triggers import ClockCycles

from dv.model import fl_regmap as rm

from .fl_soak_event import FlSoakEvent


class FlEvScrub(FlSoakEvent):
    KIND = "scrub"

    async def run(self, target, length):
        t = self.test
        async with self.running(target) as c0:
            await t.set_ctrl(rm.CTRL_SCRUB_EN, True)
            await ClockCycles(t.dut.core_clk, length)
            await t.set_ctrl(rm.CTRL_SCRUB_EN, False)
        self.log.append((c0, target, f"on {length} cycles"))
