"""Idle row-hit read latency. Each sample: one read to an open row (the row was opened by a
read of another column of it, auto-precharge off, nothing else in flight, no backpressure).

Measured where the architecture document ("Data path of a read") puts the statement of work's
"excluding the clock crossing": from the core cycle the AR word leaves the port's AR
asynchronous FIFO (ar_m_valid && ar_m_ready) to the core cycle the first R beat enters the R
FIFO (r_valid && r_ready), in core cycles. Target: at most 14 + ceil((trddata_en +
tphy_rdlat) / 4) core cycles. Also printed: AXI AR handshake to first R handshake (crossings
included). Refresh and ZQ calibration are off so that nothing closes the row between the two
reads: every sample counts, and the device model must see each measured read as a lone
row-hit RD (a sample that is not fails the test)."""

import math

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.model import fl_regmap as rm
from dv.model.fl_addr_map import FlAddrMap


@pyuvm.test()
class FlLatencyTest(FlBaseTest):
    SEED = 131

    def configure(self, tb):
        tb.stall = 0.0
        tb.ctrl &= ~(rm.CTRL_AP_EN | rm.CTRL_REF_EN | rm.CTRL_ZQ_EN)

    async def probe(self, p, out):
        """AXI side: AR and first R handshakes on the port clock."""
        d = self.dut
        pre = f"s_axi_p{p}_"
        clk = getattr(d, pre + "aclk")
        arv, arr = getattr(d, pre + "arvalid"), getattr(d, pre + "arready")
        rv, rr = getattr(d, pre + "rvalid"), getattr(d, pre + "rready")
        while True:
            await RisingEdge(clk)
            if int(arv.value) and int(arr.value):
                out["ar"] = get_sim_time("ps")
            if int(rv.value) and int(rr.value) and "r" not in out and "ar" in out:
                out["r"] = get_sim_time("ps")

    async def probe_core(self, p, out):
        """Core side: AR FIFO pop and first R FIFO push of the port, core cycle index."""
        d = self.dut
        rd = d.u_ddrc.g_port[p].u_port.u_axi_port.u_rd
        while True:
            await RisingEdge(d.core_clk)
            c = int(d.tb_cycle.value) - 1
            if int(rd.ar_m_valid.value) and int(rd.ar_m_ready.value) and "ar" not in out:
                out["ar"] = c
            if int(rd.r_valid.value) and int(rd.r_ready.value) and "r" not in out \
                    and "ar" in out:
                out["r"] = c

    async def body(self):
        g = self.gen
        cfg = self.cfg
        tb = self.tb
        tm = tb.timing
        amap = FlAddrMap(cfg, *rm.map_reset(cfg))
        target = 14 + math.ceil((tm["RDDATA_EN"] + tm["PHY_RDLAT"]) / 4)
        cmds = []
        self.dev.listeners.append(lambda e: cmds.append(e))
        samples = []
        for k in range(10):
            p = k % cfg.NUM_PORTS
            row = 40 + k
            a_open = amap.addr_of(0, k % cfg.NBG, k % cfg.NBA, row, 0)
            a_hit = amap.addr_of(0, k % cfg.NBG, k % cfg.NBA, row, 8 * (3 + k))
            await self.run_bursts([g.read(p, a_open, cfg.LINE_BYTES, axi_id=1)])
            await self.idle(100)
            n0 = len(cmds)
            out = {}
            outc = {}
            pr = cocotb.start_soon(self.probe(p, out))
            prc = cocotb.start_soon(self.probe_core(p, outc))
            await self.run_bursts([g.read(p, a_hit, cfg.AXI_BYTES, axi_id=2)])
            pr.cancel()
            prc.cancel()
            new = [e for e in cmds[n0:] if e["cmd"] not in ("WR",)]
            if [e["cmd"] for e in new] != ["RD"] or not new[0]["hit"]:
                raise FlTestFailure(f"sample {k}: the read was not a lone row-hit RD on the DFI "
                                    f"(commands {[(e['cmd'], e['t']) for e in new]})")
            if "r" not in out or "r" not in outc:
                raise FlTestFailure(f"sample {k}: handshakes not seen (AXI {out}, core {outc})")
            raw = (out["r"] - out["ar"]) / tb.core_ps
            net = outc["r"] - outc["ar"]
            samples.append((raw, net))
            await self.idle(50)
        worst = max(s[1] for s in samples)
        self.logger.info("idle row-hit read latency, core cycles: AR FIFO pop to first R FIFO "
                         "push %s (worst %d, target <= %d = 14 + programmed read latency %d); "
                         "AXI AR to first R, crossings included: %s", [s[1] for s in samples],
                         worst, target, target - 14, [f"{s[0]:.2f}" for s in samples])
        with open("fl_metrics.txt", "a") as f:
            f.write(f"latency_worst_core_cycles {worst}\nlatency_target {target}\n"
                    f"latency_axi_worst_core_cycles {max(s[0] for s in samples):.2f}\n")
        if worst > target:
            raise FlTestFailure(f"idle row-hit read latency {worst} core cycles (AR FIFO to R "
                                f"FIFO) exceeds the target {target}")
