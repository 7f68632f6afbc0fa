"""Sequential INCR bursts of one port inside one DRAM bank: burst k starts `k * nbytes` bytes
into the stream, and the stream's byte offset o maps to the address base + (o mod span) +
(o div span) * row_step, with span the bytes of one bank in one row (the line bits below the
bank field of the address map) and row_step the address step of one row, so the stream stays
in the bank and rank that base selects. Up to `open_max` bursts are kept outstanding (a new one
is handed over as soon as any completes), AXI IDs 0 .. ids-1 in turn, a fixed AxQOS. Each
burst is kept with the core cycle of its handoff; writes carry random data, and the
scoreboard checks every response."""

from cocotb.triggers import First
from cocotb.utils import get_sim_time

from .fl_seq_bursts import FlSeqBursts
from .fl_traffic import FlStreamTask


class FlBankStream(FlStreamTask):
    def __init__(self, test, port, kind, base, span, row_step, nbytes, open_max, ids, qos,
                 rnd):
        self.test = test
        self.port = port
        self.kind = kind
        self.base = base
        self.span = span
        self.row_step = row_step
        self.nbytes = nbytes
        self.open_max = open_max
        self.ids = ids
        self.qos = qos
        self.rnd = rnd
        self.stop = False
        self.issued = []           # (core cycle of the handoff, burst)
        self.task = None

    def addr(self, off):
        return self.base + off % self.span + (off // self.span) * self.row_step

    async def _run(self):
        t = self.test
        g = t.gen
        out = []
        k = 0
        while not self.stop:
            a = self.addr(k * self.nbytes)
            if self.kind == "R":
                b = g.read(self.port, a, self.nbytes, axi_id=k % self.ids, qos=self.qos)
            else:
                data = bytes(self.rnd.getrandbits(8) for _ in range(self.nbytes))
                b = g.write(self.port, a, data, axi_id=k % self.ids, qos=self.qos)
            k += 1
            await FlSeqBursts("s", [b]).start(t.env.agents[self.port].seqr)
            self.issued.append((t.now_cycles(), b))
            out.append(b)
            out = [o for o in out if not o.done.is_set()]
            if len(out) >= self.open_max and not self.stop:
                await First(*[o.done.wait() for o in out])
                out = [o for o in out if not o.done.is_set()]

    def latencies(self, c1):
        """(core cycles from handoff to the last response, burst) of the bursts handed over
        before core cycle c1; a burst still open counts up to now."""
        cps = self.test.tb.core_ps
        now = get_sim_time("ps")
        return [((b.t_resp if b.t_resp is not None else now) - b.t_issue) / cps
                for c, b in self.issued if c < c1]


async def run_window(test, streams, warmup, window, name):
    """Start the streams, wait `warmup` core cycles, measure over `window` cycles, then stop
    the streams and drain. Returns (c0, c1), the window's core cycles; fails the test if the
    grant tap missed a record."""
    from .fl_base_test import FlTestFailure
    for s in streams:
        s.start()
    await test.idle(warmup)
    c0 = test.now_cycles()
    await test.idle(window)
    c1 = test.now_cycles()
    for s in streams:
        s.stop = True
    for s in streams:
        await s.halt()
    await test.drain()
    if test.tap.missed:
        raise FlTestFailure(f"{name}: {test.tap.missed} grant records missed")
    return c0, c1
