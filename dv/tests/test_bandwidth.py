"""DFI read-data utilization: four ports issue sequential 256-byte reads (INCR, full width) with
up to 16 outstanding each, no backpressure, refresh on at the reset tREFI; over a window of
8000 core cycles after warm-up, the share of DFI phases with dfi_rddata_valid must be at least
85 % (statement of work, camera-soc)."""

import cocotb
import pyuvm

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.env.fl_seq_bursts import FlSeqBursts

WINDOW = 8000
WARMUP = 1500
TARGET = 0.85


@pyuvm.test()
class FlBandwidthTest(FlBaseTest):
    SEED = 141

    def configure(self, tb):
        tb.stall = 0.0
        tb.watchdog_cycles = 200000

    async def stream(self, p, stop):
        g = self.gen
        addr = 0x1000000 * (p + 1)
        out = []
        while not stop[0]:
            b = g.read(p, addr, 256, axi_id=p)
            addr += 256
            out.append(b)
            await FlSeqBursts("s", [b]).start(self.env.agents[p].seqr)
            while len([o for o in out if not o.done.is_set()]) >= 16:
                await out[0].done.wait()
                out = [o for o in out if not o.done.is_set()]

    async def body(self):
        stop = [False]
        nports = min(4, self.cfg.NUM_PORTS)
        tasks = [cocotb.start_soon(self.stream(p, stop)) for p in range(nports)]
        await self.idle(WARMUP)
        v0, c0, r0 = self.phy.valid_phases, self.now_cycles(), self.dev.stats["REF"]
        s0 = dict(self.dev.stats)
        await self.idle(WINDOW)
        v1, c1, r1 = self.phy.valid_phases, self.now_cycles(), self.dev.stats["REF"]
        win = {k: self.dev.stats[k] - s0.get(k, 0) for k in ("ACT", "PRE", "PREA", "RD", "WR")}
        stop[0] = True
        for t in tasks:
            await t
        util = (v1 - v0) / (4.0 * (c1 - c0))
        self.logger.info("DFI read-data utilization %.3f over %d cycles (%d REF in the window), "
                         "target %.2f; commands in the window: %s", util, c1 - c0, r1 - r0,
                         TARGET, win)
        with open("fl_metrics.txt", "a") as f:
            f.write(f"rd_utilization {util:.4f}\nrefreshes_in_window {r1 - r0}\n")
        if r1 - r0 == 0:
            raise FlTestFailure("no refresh in the measurement window: refresh must be on")
        if util < TARGET:
            raise FlTestFailure(f"DFI read-data utilization {util:.3f} below the target {TARGET}")
