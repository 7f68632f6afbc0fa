"""Traffic of the state soak: on every port a FlSeqSoak sequence, random bursts or, while
row_hits is set, reads and writes to the lines of one row of a bank of the port's own (which
keeps row hits queued so that refresh reaches its postponement limit). While gap is set the
sequences end once their bursts have completed and no new one starts, so the controller goes
idle. A port's loop can be stopped (cancelled, for a port reset) and restarted; it is not
cancelled inside the hand-over of a burst to the driver (FlSeqSoak: that would leave the
port's driver waiting for ever): halt waits for a hand-over in progress, which takes no
simulated time, and the burst handed over is then open at the reset (lost by rule). Completed
bursts are counted per port (scoreboard listener) for the progress watchdog.

After a port reset the grant monitor keeps the port's pieces not granted by then in a drain
queue and takes a write grant of the line of the drain's next piece as that piece
(FlGrantMonitor.port_reset: which pieces the core had taken is not visible). A new write to
that line would be credited with the lost write's data; so the first write of a restarted port
goes to a line of its own scratch region (SCRATCH), which no lost write touched: its grant
ends the drain."""

import cocotb
from cocotb.triggers import ClockCycles

from .fl_seq_soak import FlSeqSoak

SCRATCH = 0x80000          # port p's scratch lines: SCRATCH + p * SCRATCH_STEP, never read
SCRATCH_STEP = 0x1000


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
        self.seqs = [None] * n        # per port: the sequence its loop runs
        self.done = [0] * n
        self.restarts = [0] * n
        test.sb.listeners.append(self._on_done)

    def _on_done(self, b):
        self.done[b.port] += 1

    def start(self):
        for p in range(len(self.tasks)):
            self.restart(p)

    async def halt(self, p):
        """Cancels the loop of port p (before a port reset), outside a hand-over of a burst to
        the driver; returns True if it waited for one."""
        task, seq = self.tasks[p], self.seqs[p]
        self.tasks[p] = None
        self.seqs[p] = None
        if task is None:
            return False
        waited = False
        if seq is not None and not task.done():
            seq.halt_req = True
            if seq.handing:
                seq.handed.clear()
                await seq.handed.wait()
                waited = True
        task.cancel()
        return waited

    def restart(self, p, fresh=False):
        """(Re)starts the loop of port p, which is not running (start, or after halt); fresh:
        after a port reset (first write to a scratch line)."""
        if self.tasks[p] is not None:
            raise RuntimeError(f"soak traffic: restart of port {p} while its loop runs")
        line = None
        if fresh:
            lb = self.test.cfg.LINE_BYTES
            line = SCRATCH + p * SCRATCH_STEP + (self.restarts[p] * lb) % SCRATCH_STEP
            self.restarts[p] += 1
        self.tasks[p] = cocotb.start_soon(self._port(p, line))

    def all_idle(self):
        return all(self.idle) and not self.test.sb.outstanding()

    async def finish(self):
        """Stops every loop after its round and waits for it."""
        self.stop = True
        for t in self.tasks:
            if t is not None:
                await t

    async def _port(self, p, fresh_line=None):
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
                            row_lines=self.row_lines[p], urgent_prob=self.urgent_prob, ids=ids,
                            fresh_line=fresh_line)
            self.seqs[p] = seq
            await seq.start(seqr)
            fresh_line = seq.fresh_line
        self.idle[p] = True
