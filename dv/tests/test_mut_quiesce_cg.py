"""Controller quiesce with clock gating after mixed traffic (power manager unit page, AMBA
Q-channels; register map, CTRL.cg_en): every port writes lines and the next port reads them
back (reads that find their line in the write buffer); then, with the controller idle, QREQn
falls: the controller must accept (every posted write drains, every rank enters self-refresh,
the unit clock stops), and after QREQn rises it must serve traffic again with correct data."""

import pyuvm
from cocotb.triggers import ClockCycles

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.model import fl_regmap as rm

Q_TIMEOUT = 300


@pyuvm.test()
class FlMutQuiesceCgTest(FlBaseTest):
    SEED = 211

    def configure(self, tb):
        tb.stall = 0.1
        tb.ctrl |= rm.CTRL_CG_EN
        tb.regs[rm.PWR0] = (Q_TIMEOUT << 16) | (rm.PWR0_RESET & 0xFFFF)

    async def until(self, fn, cycles, what):
        for _ in range(cycles):
            if fn():
                return
            await ClockCycles(self.dut.core_clk, 1)
        raise FlTestFailure(f"{what} not seen within {cycles} core cycles")

    async def traffic(self, tag):
        g = self.gen
        r = self.tb.rnd
        lb = self.cfg.LINE_BYTES
        ws = []
        for p in range(self.cfg.NUM_PORTS):
            for k in range(3):
                a = 0xB00000 + tag * 0x10000 + p * 0x1000 + k * 0x140
                ws.append(g.write(p, a, bytes(r.getrandbits(8) for _ in range(2 * lb)),
                                  axi_id=k))
        await self.run_bursts(ws)
        await self.run_bursts([g.read((w.port + 1) % self.cfg.NUM_PORTS, w.addr, 2 * lb,
                                      axi_id=3) for w in ws])

    async def body(self):
        d = self.dut
        for rep in range(2):
            await self.traffic(2 * rep)
            await self.idle(500)
            d.qreq_n.value = 0
            await self.until(lambda: not int(d.qaccept_n.value) or int(d.qdeny.value), 20000,
                             "controller QACCEPTn low or QDENY")
            if int(d.qdeny.value):
                raise FlTestFailure(f"controller quiesce denied while idle (round {rep}; device "
                                    f"ranks {[rk.state for rk in self.dev.ranks]})")
            await ClockCycles(d.core_clk, 300)
            d.qreq_n.value = 1
            await self.until(lambda: int(d.qaccept_n.value), 4000, "controller QACCEPTn rise")
            await self.traffic(2 * rep + 1)
