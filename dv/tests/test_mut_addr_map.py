"""Address map: every bit of the line address moves data to the DRAM location the register
map document gives (MAP0/MAP1 reset values, bank-group XOR hash on): one line is written at
each single-bit line address and at a few random ones, and the device model must hold the data
at the rank, bank group, bank, row and column of the address map model once the write has
drained (low write watermark); every line is read back through the scoreboard. Data checks
alone cannot see a wrong but one-to-one mapping; this test compares locations."""

import pyuvm

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.model import fl_regmap as rm
from dv.model.fl_addr_map import FlAddrMap


@pyuvm.test()
class FlMutAddrMapTest(FlBaseTest):
    SEED = 181

    def configure(self, tb):
        tb.sched = (rm.sched_reset(tb.cfg) & 0x0000FFFF) | (1 << 16)

    def loc(self, addr, word):
        rk, bg, ba, row, col = self.amap.map(addr >> self.cfg.OFF_BITS)
        return rk, bg, ba, row, col + word

    async def wait_stored(self, addr, data):
        wb = self.cfg.WORD_BYTES
        for _ in range(200):
            bad = None
            for w in range(len(data) // wb):
                got, _ = self.dev.peek_beat(*self.loc(addr, w))
                if got != int.from_bytes(data[w * wb:(w + 1) * wb], "little"):
                    bad = (w, got)
                    break
            if bad is None:
                return
            await self.idle(100)
        raise FlTestFailure(f"line {addr:#x}: word {bad[0]} at DRAM location "
                            f"{self.loc(addr, bad[0])} holds {bad[1]:#x}, not the written data")

    async def body(self):
        cfg = self.cfg
        g = self.gen
        r = self.tb.rnd
        lb = cfg.LINE_BYTES
        self.amap = FlAddrMap(cfg, *rm.map_reset(cfg))
        lines = [1 << k for k in range(cfg.MAP_W)]
        lines += [r.randrange(1, 1 << cfg.MAP_W) for _ in range(8)]
        written = {}
        for k, la in enumerate(lines):
            a = la << cfg.OFF_BITS
            data = bytes(r.getrandbits(8) for _ in range(lb))
            await self.run_bursts([g.write(k % cfg.NUM_PORTS, a, data, axi_id=k % 4)])
            await self.wait_stored(a, data)
            written[a] = data
        await self.run_bursts([g.read((k + 1) % cfg.NUM_PORTS, a, lb, axi_id=k % 4)
                               for k, a in enumerate(written)])
