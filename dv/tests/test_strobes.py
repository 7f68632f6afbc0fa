"""Write strobe patterns: full beats, single bytes, contiguous partial beats, sparse random
strobes, zero-strobe beats and a burst with no strobe at all, each inside ECC words (partial
words force the read-modify-write fill) and across them; every pattern read back after its B
from another port, then the whole area again."""

import pyuvm

from dv.env.fl_base_test import FlBaseTest
from dv.model.fl_axi_txn import INCR


@pyuvm.test()
class FlStrobesTest(FlBaseTest):
    SEED = 31

    async def body(self):
        g = self.gen
        r = self.tb.rnd
        cfg = self.cfg
        bus = cfg.AXI_BYTES
        full = (1 << bus) - 1
        base = 0x300000
        # Background: known contents first.
        pre = [g.write(p % cfg.NUM_PORTS, base + p * 0x400,
                       bytes(r.getrandbits(8) for _ in range(0x400)), axi_id=p)
               for p in range(8)]
        await self.run_bursts(pre)
        patterns = []
        for nbeats in (1, 4):
            patterns += [[full] * nbeats, [1 << r.randrange(bus)] * nbeats,
                         [0] * nbeats, [r.getrandbits(bus) for _ in range(nbeats)],
                         [(0xF << 4) & full] * nbeats,
                         [full if i % 2 else 0 for i in range(nbeats)],
                         [r.getrandbits(bus) & r.getrandbits(bus) for _ in range(nbeats)]]
        k = 0
        for rep in range(3):
            batch = []
            for pat in patterns:
                port = k % cfg.NUM_PORTS
                addr = base + r.randrange(0, 0x2000 // bus - len(pat)) * bus
                data = bytes(r.getrandbits(8) for _ in range(bus * len(pat)))
                w = g.write(port, addr, data, axi_id=k, burst=INCR, strb=pat)
                rd = g.read((port + 1) % cfg.NUM_PORTS, addr, bus * len(pat), axi_id=k)
                batch += [w]
                k += 1
                await self.run_bursts([w])
                await self.run_bursts([rd])
        await self.run_bursts([g.read(p % cfg.NUM_PORTS, base + p * 0x400, 0x400, axi_id=p)
                               for p in range(8)])
