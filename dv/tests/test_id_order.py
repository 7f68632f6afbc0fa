"""ID ordering: on every port, reads with several IDs go to banks with row hits and row
conflicts (short and long service times) so that the controller may finish them out of order;
R data of one ID must return in AR order and B in AW order, with interleaving between IDs
allowed at line granularity. Also same-ID reads and writes back to back."""

import pyuvm

from dv.env.fl_base_test import FlBaseTest
from dv.model import fl_regmap as rm
from dv.model.fl_addr_map import FlAddrMap


@pyuvm.test()
class FlIdOrderTest(FlBaseTest):
    SEED = 51

    async def body(self):
        g = self.gen
        r = self.tb.rnd
        cfg = self.cfg
        amap = FlAddrMap(cfg, *rm.map_reset(cfg))
        lb = cfg.LINE_BYTES
        # Known contents in 4 banks x 3 rows.
        locs = [(0, bg % cfg.NBG, bg // cfg.NBG % cfg.NBA, row, 0)
                for bg in range(4) for row in (10, 11, 12)]
        addrs = [amap.addr_of(*l) for l in locs]
        pre = [g.write(k % cfg.NUM_PORTS, a, bytes(r.getrandbits(8) for _ in range(4 * lb)),
                       axi_id=k) for k, a in enumerate(addrs)]
        await self.run_bursts(pre)
        ids = min(4, 1 << cfg.AXI_ID_W)
        for rep in range(3):
            bursts = []
            for p in range(cfg.NUM_PORTS):
                for k in range(12):
                    a = r.choice(addrs) + r.randrange(4) * lb
                    n = r.choice((lb, 2 * lb, cfg.AXI_BYTES, 3 * lb))
                    n = min(n, 4 * lb - (a % (4 * lb)))
                    bursts.append(g.read(p, a, n, axi_id=r.randrange(ids)))
                for k in range(4):
                    a = r.choice(addrs) + r.randrange(4) * lb
                    bursts.append(g.write(p, a, bytes(r.getrandbits(8) for _ in range(lb)),
                                          axi_id=r.randrange(ids)))
            r.shuffle(bursts)
            await self.run_bursts(bursts)
