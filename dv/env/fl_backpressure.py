"""Backpressure on one cocotbext-axi channel: random runs of pause (VALID held low on a
source, READY held low on a sink) and of go, each a number of clock periods, set through the
channel's pause attribute with one timer per run (cheaper than a per-cycle pause generator)."""

import cocotb
from cocotb.triggers import Timer


class FlBackpressure:
    def __init__(self, channel, rnd, period_ps, stall_prob=0.3, max_run=8):
        self.ch = channel
        self.rnd = rnd
        self.period = period_ps
        self.stall_prob = stall_prob
        self.max_run = max_run
        self.task = None

    def start(self):
        if self.stall_prob > 0 and self.task is None:
            self.task = cocotb.start_soon(self._run())

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None
        self.ch.pause = False

    async def _run(self):
        r = self.rnd
        while True:
            stall = r.random() < self.stall_prob
            self.ch.pause = stall
            await Timer(self.period * r.randint(1, self.max_run), unit="ps")
