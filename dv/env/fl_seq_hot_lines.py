"""Traffic on one port to a few lines (FlSeqRandom with its own bursts): n bursts, each a read
of one line (whole, or from a random beat to its end), a full-line write or a partial write
(random byte strobes on whole or partial words, so ECC read-modify-write fills), at most
`window` outstanding, with a random wait of 0 .. gap_max core cycles before each burst so that
the bursts of all ports meet each line in every state (buffered, draining, written)."""

from cocotb.triggers import ClockCycles

from .fl_seq_random import FlSeqRandom


class FlSeqHotLines(FlSeqRandom):
    def __init__(self, name="fl_seq_hot_lines", gen=None, clk=None, port=0, lines=(), n=100,
                 rd_ratio=0.5, partial=0.3, window=4, gap_max=6, ids=4):
        super().__init__(name, gen=gen, port=port, n=n, rd_ratio=rd_ratio, window=window,
                         wait_prob=0.0)
        self.clk = clk
        self.lines = list(lines)
        self.partial = partial
        self.gap_max = gap_max
        self.ids = ids

    def make_burst(self, kind):
        g = self.gen
        r = g.rnd
        cfg = g.cfg
        lb = cfg.LINE_BYTES
        bus = cfg.AXI_BYTES
        a = r.choice(self.lines)
        aid = r.randrange(self.ids)
        if kind == "R":
            off = r.randrange(0, lb, bus) if r.random() < 0.3 else 0
            return g.read(self.port, a + off, lb - off, axi_id=aid)
        data = bytes(r.getrandbits(8) for _ in range(lb))
        if r.random() >= self.partial:
            return g.write(self.port, a, data, axi_id=aid)
        full = (1 << bus) - 1
        strb = [r.choice((full, 0, r.getrandbits(bus), 0xFF & full)) for _ in range(lb // bus)]
        if not any(strb):
            strb[r.randrange(len(strb))] = r.getrandbits(bus) | 1
        return g.write(self.port, a, data, axi_id=aid, strb=strb)

    async def start_item(self, item):
        gap = self.gen.rnd.randint(0, self.gap_max)
        if gap:
            await ClockCycles(self.clk, gap)
        await super().start_item(item)
