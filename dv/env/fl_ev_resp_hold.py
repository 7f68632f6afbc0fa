"""Soak event: a master that holds RREADY or BREADY of its port low for `length` core cycles
(architecture document, "In-flight limits and ordering": the port may hold at most its ROB
line cap; the other ports go on). The channel's random back-pressure is stopped for the hold
and restarted afterwards. The port is blocked for the watchdog during the hold; the other
ports are not."""

from cocotb.triggers import ClockCycles

from .fl_soak_event import FlSoakEvent


class FlEvRespHold(FlSoakEvent):
    KIND = "resp_hold"

    def targets(self):
        return [(p, ch) for p in self.ports() for ch in ("r", "b")]

    def lock(self, target):
        return super().lock(target[0])     # one hold per port at a time

    def blocks(self, p):
        return any(q == p for q, _ in self.active)

    async def run(self, target, length):
        t = self.test
        p, ch = target
        pif = t.env.pifs[p]
        async with self.running(target) as c0:
            pif.set_channel_stall(ch, 0.0, 1)
            getattr(pif, ch).pause = True
            await ClockCycles(t.dut.core_clk, length)
            getattr(pif, ch).pause = False
            pif.set_channel_stall(ch, t.tb.stall, t.tb.stall_run)
        self.log.append((c0, target, f"{ch.upper()}READY low {length} cycles"))
