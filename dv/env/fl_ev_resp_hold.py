"""Soak event: a master that holds RREADY or BREADY of its port low for `length` core cycles
(architecture document, "In-flight limits and ordering": the port may hold at most its ROB
line cap; the other ports go on). The channel's random back-pressure is stopped for the hold
and restarted afterwards. The port is blocked for the watchdog during the hold; the other
ports are not. With probability PORT_QCH_PROB a quiesce of the held port, and with
CTRL_QCH_PROB one of the controller, is requested QCH_DELAY cycles into the hold (the quiesce
events of the test, so their checks apply; with reads of the port held the answer is a deny),
when the hold is long enough for the answer (PWR0.q_timeout plus QCH_ROOM cycles left)."""

import cocotb
from cocotb.triggers import ClockCycles

from .fl_soak_event import FlSoakEvent

PORT_QCH_PROB = 0.4
CTRL_QCH_PROB = 0.2
QCH_DELAY = 100
QCH_ROOM = 500
QCH_HOLD = 100             # cycles an accepted quiesce is held


class FlEvRespHold(FlSoakEvent):
    KIND = "resp_hold"

    def __init__(self, test, port_qch=None, ctrl_qch=None, q_timeout=0):
        super().__init__(test)
        self.port_qch = port_qch
        self.ctrl_qch = ctrl_qch
        self.q_timeout = q_timeout
        self.quiesces = 0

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
            u = t.tb.rnd.random()
            ev = (self.port_qch if u < PORT_QCH_PROB else
                  self.ctrl_qch if u < PORT_QCH_PROB + CTRL_QCH_PROB else None)
            q = None
            if ev is not None and length > QCH_DELAY + self.q_timeout + QCH_ROOM:
                await ClockCycles(t.dut.core_clk, QCH_DELAY)
                q = cocotb.start_soon(ev.run(p if ev is self.port_qch else None, QCH_HOLD))
                self.quiesces += 1
                await ClockCycles(t.dut.core_clk, length - QCH_DELAY)
            else:
                await ClockCycles(t.dut.core_clk, length)
            getattr(pif, ch).pause = False
            pif.set_channel_stall(ch, t.tb.stall, t.tb.stall_run)
            if q is not None:
                await q
        self.log.append((c0, target, f"{ch.upper()}READY low {length} cycles"
                                     f"{', quiesce requested in it' if q is not None else ''}"))
