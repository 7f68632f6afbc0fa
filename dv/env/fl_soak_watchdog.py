"""Progress watchdog of the state soak, in core cycles (never wall-clock): every STEP cycles,
for each port that has transactions outstanding at the scoreboard and is not blocked by an
event of the test (its R or B held, its quiesce or reset, a controller quiesce: the test's
blocked(p)), the cycles since the port's last completed burst are counted; the test fails when
they reach `limit`, naming the port, the cycle, the events active and the device model's last
commands. The longest such wait per port is kept as a figure."""

import cocotb
from cocotb.triggers import ClockCycles

from .fl_base_test import FlTestFailure

STEP = 50


class FlSoakWatchdog:
    def __init__(self, test, traffic, blocked, active, limit):
        self.test = test
        self.traffic = traffic
        self.blocked = blocked          # blocked(p) -> True while an event may hold port p
        self.active = active            # active() -> text of the events running
        self.limit = limit
        n = test.cfg.NUM_PORTS
        self.worst = [0] * n
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    def _open(self, p):
        sb = self.test.sb
        return len(sb.wq[p]) + sum(len(q) for q in sb.rq[p].values())

    async def _run(self):
        t = self.test
        n = t.cfg.NUM_PORTS
        wait = [0] * n
        mark = [None] * n
        while True:
            await ClockCycles(t.dut.core_clk, STEP)
            for p in range(n):
                cur = self.traffic.done[p]
                if self.blocked(p) or not self._open(p) or cur != mark[p]:
                    wait[p] = 0
                else:
                    wait[p] += STEP
                mark[p] = cur
                self.worst[p] = max(self.worst[p], wait[p])
                if wait[p] >= self.limit:
                    left = [b for q in [t.sb.wq[p]] + list(t.sb.rq[p].values()) for b in q]
                    left.sort(key=lambda b: b.t_issue)
                    hist = ", ".join(f"{e.get('cmd')}@{e.get('t')}" + (
                        f" r{e.get('rank')}" if e.get("rank") is not None else "")
                        for e in list(t.dev.history)[-8:]) if hasattr(t.dev, "history") else ""
                    raise FlTestFailure(
                        f"soak watchdog: port {p} completed nothing for {wait[p]} core cycles "
                        f"(cycle {t.now_cycles()}) with {len(left)} transactions open and no "
                        f"event holding it; events active: {self.active() or 'none'}; oldest "
                        f"open: {', '.join(str(b) for b in left[:3])}; ranks "
                        f"{[rk.state for rk in t.dev.ranks]}; last DRAM commands: {hist}")
