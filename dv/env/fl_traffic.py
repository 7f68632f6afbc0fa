"""Saturating and probing traffic for the arbitration tests (bandwidth regulators, QoS): a
stream per port and direction of INCR bursts of 1 to `max_lines` lines at random lines of the
port's own footprint, up to `open_max` bursts open (the port's limit by default), until the
stop flag is set; and a probe of single-line reads, one at a time, whose latencies (from the
handoff to the AR source to the last R beat, clock crossings included, in core cycles) it keeps.
Each issued burst is kept with the core cycle of its handoff (the issue record lets a test know
how many pieces a port had offered by a cycle). Data are random; the scoreboard checks every
response."""

import cocotb
from cocotb.utils import get_sim_time

from .fl_seq_bursts import FlSeqBursts

FOOTPRINT = 64 << 20       # bytes of each port's region
REGION = 128 << 20         # distance between the ports' regions


class FlStreamTask:
    """A traffic loop (the subclass's _run) run as one cocotb task until its stop flag is set:
    start() launches it, halt() sets the flag and waits for the loop to end."""

    task = None
    stop = False

    def start(self):
        self.stop = False
        self.task = cocotb.start_soon(self._run())
        return self

    async def halt(self):
        self.stop = True
        if self.task is not None:
            await self.task
            self.task = None


class FlStream(FlStreamTask):
    def __init__(self, test, port, kind, open_max=None, max_lines=4, qos=0, urgent=0,
                 base=None, footprint=FOOTPRINT, ids=None, rnd=None):
        cfg = test.cfg
        self.rnd = rnd or test.tb.rnd
        self.test = test
        self.port = port
        self.kind = kind
        self.open_max = open_max or (cfg.PORT_RD_OUT if kind == "R" else cfg.PORT_WR_OUT)
        self.max_lines = max_lines
        self.qos = qos
        self.urgent = urgent
        self.base = (port * REGION + (0 if kind == "R" else FOOTPRINT // 2)) if base is None \
            else base
        self.footprint = footprint // 2 if base is None else footprint
        self.ids = ids or min(16, 1 << cfg.AXI_ID_W)
        self.stop = False
        self.issued = []           # (core cycle of the handoff, pieces, burst)
        self.bursts = []
        self.task = None

    async def _run(self):
        t = self.test
        g = t.gen
        r = self.rnd
        lb = t.cfg.LINE_BYTES
        out = []
        k = 0
        while not self.stop:
            nl = r.randint(1, self.max_lines)
            page = self.base + r.randrange(self.footprint // 4096) * 4096
            addr = page + r.randrange(4096 // lb - nl + 1) * lb
            if self.kind == "R":
                b = g.read(self.port, addr, nl * lb, axi_id=k % self.ids, qos=self.qos,
                           urgent=self.urgent)
            else:
                data = bytes(r.getrandbits(8) for _ in range(nl * lb))
                b = g.write(self.port, addr, data, axi_id=k % self.ids, qos=self.qos)
            k += 1
            await FlSeqBursts("s", [b]).start(t.env.agents[self.port].seqr)
            self.issued.append((t.now_cycles(), nl, b))
            out.append(b)
            self.bursts.append(b)
            while len(out) >= self.open_max and not self.stop:
                await out[0].done.wait()
                out = [o for o in out if not o.done.is_set()]

    def latencies(self, c0=None, c1=None):
        """Latencies (core cycles, handoff to last response) of the completed bursts handed
        over in core cycles [c0, c1)."""
        cps = self.test.tb.core_ps
        return [(b.t_resp - b.t_issue) / cps for c, _, b in self.issued
                if b.t_resp is not None and (c0 is None or c >= c0) and (c1 is None or c < c1)]

    def offered(self, c):
        """Pieces handed to the port up to core cycle c."""
        return sum(n for ci, n, _ in self.issued if ci <= c)


class FlProbe:
    """Single-line reads of one port, one open at a time, random gaps."""

    def __init__(self, test, port, base, gap=(0, 20), qos=0, urgent=0):
        self.test = test
        self.port = port
        self.base = base
        self.gap = gap
        self.qos = qos
        self.urgent = urgent
        self.lat = []

    async def run(self, n):
        t = self.test
        r = t.tb.rnd
        lb = t.cfg.LINE_BYTES
        cps = t.tb.core_ps
        for _ in range(n):
            addr = self.base + r.randrange((FOOTPRINT // 2) // lb) * lb
            b = t.gen.read(self.port, addr, lb, axi_id=r.randrange(4), qos=self.qos,
                           urgent=self.urgent)
            await FlSeqBursts("p", [b]).start(t.env.agents[self.port].seqr)
            await b.done.wait()
            t_end = b.t_resp if b.t_resp is not None else get_sim_time("ps")
            self.lat.append((t_end - b.t_issue) / cps)
            await t.idle(r.randint(*self.gap) + 1)
        return self.lat


def stats(lat):
    """(mean, worst, 95th percentile) of a list of latencies."""
    if not lat:
        return 0.0, 0.0, 0.0
    s = sorted(lat)
    return sum(s) / len(s), s[-1], s[min(len(s) - 1, int(0.95 * len(s)))]
