"""Schedule of the state soak: for each event kind, `count` events at start cycles drawn from the
seed over [first, span), each on a random target of the event (a port, a port and channel, or
the controller) with a length drawn by the test's `length(kind)`. Each event runs from its own
coroutine at its start cycle; one that finds its kind busy on the same target waits for it
(the event's own lock), so events of different kinds and targets overlap freely. run() returns
once every event has finished, or raises the first failure of one."""

import cocotb
from cocotb.triggers import ClockCycles, First


class FlSoakSchedule:
    def __init__(self, test, events, counts, length, first, span):
        self.test = test
        self.events = {ev.KIND: ev for ev in events}
        r = test.tb.rnd
        self.items = []
        for ev in events:
            for _ in range(counts.get(ev.KIND, 0)):
                self.items.append((r.randrange(first, span), ev.KIND, r.choice(ev.targets()),
                                   length(ev.KIND)))
        self.items.sort(key=lambda x: (x[0], x[1]))
        self.c0 = None

    def text(self):
        return "; ".join(f"{c} {k} {tg if tg is not None else ''} {n}".replace("  ", " ")
                         for c, k, tg, n in self.items)

    async def _one(self, start, kind, target, length):
        t = self.test
        wait = self.c0 + start - t.now_cycles()
        if wait > 0:
            await ClockCycles(t.dut.core_clk, wait)
        await self.events[kind].run(target, length)

    async def run(self):
        self.c0 = self.test.now_cycles()
        left = [cocotb.start_soon(self._one(*it)) for it in self.items]
        # The first failure of any event ends the run at once (not when its turn comes).
        while left:
            await First(*[task.complete for task in left])
            for task in [x for x in left if x.done()]:
                left.remove(task)
                task.result()
