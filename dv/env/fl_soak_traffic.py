"""Traffic of the state soak: on every port a FlSeqSoak sequence, random bursts or, while
row_hits is set, reads and writes to the lines of one row of a bank of the port's own (which
keeps row hits queued so that refresh reaches its postponement limit). While gap is set the
sequences end once their bursts have completed and no new one starts, so the controller goes
idle. A port's loop can be stopped (cancelled, for a port reset) and restarted. Completed
bursts are counted per port (scoreboard listener) for the progress watchdog."""

import cocotb
from cocotb.triggers import ClockCycles

from .fl_seq_soak import FlSeqSoak


class FlSoakTraffic:
    def __init__(self, test, regions, row_lines, urgent_prob=0.1):
        self.test = test
        self.regions = regions        # per port: list of (base, span)
        self.row_lines = row_lines    # per port: line addresses of its row
        self.urgent_prob = urgent_prob
        n = test.cfg.NUM_PORTS
        self.gap = False
        self.row_hits = False
        self.stop = False
        self.idle = [False] * n
        self.tasks = [None] * n
        self.done = [0] * n
        test.sb.listeners.append(self._on_done)

    def _on_done(self, b):
        self.done[b.port] += 1

    def start(self):
        for p in range(len(self.tasks)):
            self.restart(p)

    def halt(self, p):
        """Cancels the loop of port p (before a port reset)."""
        if self.tasks[p] is not None:
            self.tasks[p].cancel()
            self.tasks[p] = None

    def restart(self, p):
        self.halt(p)
        self.tasks[p] = cocotb.start_soon(self._port(p))

    def all_idle(self):
        return all(self.idle) and not self.test.sb.outstanding()

    async def finish(self):
        """Stops every loop after its round and waits for it."""
        self.stop = True
        for t in self.tasks:
            if t is not None:
                await t

    async def _port(self, p):
        t = self.test
        seqr = t.env.agents[p].seqr
        ids = min(8, 1 << t.cfg.AXI_ID_W)
        while not self.stop:
            if self.gap:
                self.idle[p] = True
                while self.gap and not self.stop:
                    await ClockCycles(t.dut.core_clk, 10)
                self.idle[p] = False
                continue
            seq = FlSeqSoak("soak", gen=t.gen, port=p, traffic=self, regions=self.regions[p],
                            row_lines=self.row_lines[p], urgent_prob=self.urgent_prob, ids=ids)
            await seq.start(seqr)
        self.idle[p] = True
