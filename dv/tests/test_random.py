"""Random traffic on every port into one shared 16 KiB footprint (every burst type, size,
length, alignment and strobe pattern, several IDs), reads and writes racing across ports, with
backpressure on every channel, PHY update requests from the PHY model, and the adaptive
scheduler mode; the reference model accepts per byte exactly the values a legal grant order
gives."""

import cocotb
import pyuvm

from dv.env.fl_base_test import FlBaseTest
from dv.env.fl_seq_random import FlSeqRandom
from dv.model import fl_regmap as rm


@pyuvm.test()
class FlRandomTest(FlBaseTest):
    SEED = 81
    N = 150

    def configure(self, tb):
        tb.phyupd = True
        tb.sched = (rm.sched_reset(tb.cfg) & ~0x3) | rm.SCHED_ADAPTIVE
        tb.regs[rm.HIST] = (rm.HIST_RESET & ~0xFFFF) | 0x0040

    async def body(self):
        self.phy.phyupd_enable = self.tb.phyupd
        watching = self.env.races.watch_table(self.dut)
        self.phy.phyupd_interval = (1500, 4000)
        g = self.gen
        cfg = self.cfg
        base = 0x500000
        span = 0x4000
        # Known contents first.
        pre = [g.write(k % cfg.NUM_PORTS, base + k * 0x400,
                       bytes(self.tb.rnd.getrandbits(8) for _ in range(0x400)))
               for k in range(span // 0x400)]
        await self.run_bursts(pre)
        seqs = [FlSeqRandom("rnd", gen=g, port=p, n=self.N, base=base, span=span,
                            rd_ratio=0.6, window=8, wait_prob=0.15, max_len=16)
                for p in range(cfg.NUM_PORTS)]
        tasks = [cocotb.start_soon(s.start(self.env.agents[p].seqr)) for p, s in enumerate(seqs)]
        for t in tasks:
            await t
        self.logger.info("PHY updates: %d", getattr(self.phy, "stats_phyupd", 0))
        if watching:
            sw = self.env.races.switch_cycles
            self.logger.info("history table switches: %d", len(sw))
            if sw:
                self.cov.event("table_switch")
        else:
            self.logger.info("sched_table not visible: table switches not observed")
        if getattr(self.phy, "stats_phyupd", 0):
            self.cov.event("phyupd")
