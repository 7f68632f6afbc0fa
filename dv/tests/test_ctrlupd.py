"""DFI update handshakes (DFI interface, "Initialization, update and low power"; init unit page,
"Handshakes and latency"):
- CTRLUPD.interval 300: rounds of random traffic separated by idle gaps; dfi_ctrlupd_req rises
  only with no read or write data in flight, at least the interval after the previous update
  ended; the DFI stays idle (no command, no data enable) from req until ack falls (PHY model);
  req falls after ack; traffic after each update completes (scoreboard);
- PHY-initiated updates (dfi_phyupd_req from the PHY model every 150 .. 500 cycles) under
  continuous traffic: dfi_phyupd_ack within 64 cycles plus the longest data latency of the
  timing set, measured here; no data in flight at the ack and the DFI idle while ack is high
  (PHY model); at least one request arrives with transactions outstanding; never a controller
  and a PHY update at once."""

import math

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.env.fl_seq_random import FlSeqRandom
from dv.model import fl_regmap as rm

INTERVAL = 300


@pyuvm.test()
class FlCtrlupdTest(FlBaseTest):
    SEED = 241

    def configure(self, tb):
        tb.regs[rm.CTRLUPD] = INTERVAL
        tb.stall = 0.15

    async def monitor(self):
        """Per core cycle: controller update intervals, PHY update acknowledge latency, no
        overlap of the two."""
        d = self.dut
        prev = {"creq": 0, "cack": 0, "preq": 0, "pack": 0}
        t_end = None
        t_preq = None
        while True:
            await RisingEdge(d.core_clk)
            c = self.now_cycles()
            cur = {"creq": int(d.dfi_ctrlupd_req.value), "cack": int(d.dfi_ctrlupd_ack.value),
                   "preq": int(d.dfi_phyupd_req.value), "pack": int(d.dfi_phyupd_ack.value)}
            if cur["creq"] and not prev["creq"]:
                self.ctrlupd.append(c)
                if t_end is not None and c - t_end < INTERVAL:
                    self.errors.append(f"dfi_ctrlupd_req at cycle {c}, {c - t_end} cycles after "
                                       f"the previous update ended (interval {INTERVAL})")
                self.ctrl_outstanding.append(self.sb.outstanding())
            if prev["cack"] and not cur["cack"]:
                t_end = c
            if cur["preq"] and not prev["preq"]:
                t_preq = c
                self.phy_outstanding.append(self.sb.outstanding())
            if cur["pack"] and not prev["pack"] and t_preq is not None:
                self.phy_lat.append(c - t_preq)
                t_preq = None
            if cur["creq"] and cur["pack"]:
                self.errors.append(f"cycle {c}: dfi_ctrlupd_req and dfi_phyupd_ack both high")
            prev = cur

    async def traffic(self, n, base):
        cfg = self.cfg
        seqs = [FlSeqRandom("rnd", gen=self.gen, port=p, n=n, base=base + p * 0x2000,
                            span=0x2000, rd_ratio=0.6, window=8, wait_prob=0.05, max_len=8)
                for p in range(cfg.NUM_PORTS)]
        for t in [cocotb.start_soon(s.start(self.env.agents[p].seqr))
                  for p, s in enumerate(seqs)]:
            await t

    async def body(self):
        tm = self.tb.timing
        self.ctrlupd = []
        self.ctrl_outstanding = []
        self.phy_outstanding = []
        self.phy_lat = []
        self.errors = []
        mon = cocotb.start_soon(self.monitor())
        # ------------------------------------------------ controller updates in idle gaps
        for k, gap in enumerate((700, 150, 900, 400, 1000)):
            await self.traffic(6, 0xA00000)
            n0 = len(self.ctrlupd)
            await self.idle(gap)
            self.logger.info("gap %d cycles: %d controller updates", gap, len(self.ctrlupd) - n0)
        await self.drain()
        n_ctrl = len(self.ctrlupd)
        # ------------------------------------------------ PHY updates under traffic
        self.phy.phyupd_interval = (150, 500)
        self.phy.phyupd_enable = True
        await self.traffic(60 if self.cfg.NUM_PORTS > 2 else 120, 0xA40000)
        self.phy.phyupd_enable = False
        await self.drain()
        mon.cancel()
        lat = math.ceil(max(tm["RDDATA_EN"] + tm["PHY_RDLAT"], tm["PHY_WRLAT"]) / 4)
        bound = 64 + lat
        self.logger.info("controller updates %d (outstanding AXI transactions at req: %s); PHY "
                         "updates %d, ack latency %s cycles (bound %d), outstanding at req %s",
                         n_ctrl, self.ctrl_outstanding, len(self.phy_lat), self.phy_lat, bound,
                         self.phy_outstanding)
        if self.errors:
            raise FlTestFailure("\n".join(self.errors[:8]))
        if n_ctrl < 3:
            raise FlTestFailure(f"{n_ctrl} controller updates in gaps of up to 1000 idle cycles "
                                f"(CTRLUPD.interval {INTERVAL})")
        if not self.phy_lat:
            raise FlTestFailure("no PHY update acknowledged")
        if max(self.phy_lat) > bound:
            raise FlTestFailure(f"dfi_phyupd_ack {max(self.phy_lat)} cycles after req, bound "
                                f"64 + {lat} = {bound}")
        if not any(self.phy_outstanding):
            raise FlTestFailure("no PHY update request arrived with traffic outstanding")
        self.cov.event("ctrlupd")
        self.cov.event("phyupd")
