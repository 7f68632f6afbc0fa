"""Smoke test: bring-up, register identification, then on every port a single full-width
write, a read of it after its B, and a 64-byte line write and read back."""

import pyuvm

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.model import fl_regmap as rm


@pyuvm.test()
class FlSmokeTest(FlBaseTest):
    SEED = 11

    async def body(self):
        idv = await self.apb.read(rm.ID)
        if idv != rm.ID_VALUE:
            raise FlTestFailure(f"ID register {idv:#010x}, expected {rm.ID_VALUE:#010x}")
        hw = await self.apb.read(rm.HW_CFG)
        if hw != rm.hw_cfg(self.cfg):
            raise FlTestFailure(f"HW_CFG {hw:#010x}, expected {rm.hw_cfg(self.cfg):#010x}")
        g = self.gen
        bus = self.cfg.AXI_BYTES
        for p in range(self.cfg.NUM_PORTS):
            base = 0x10000 * (p + 1)
            data = bytes((p * 16 + i) & 0xFF for i in range(bus))
            await self.run_bursts([g.write(p, base, data, axi_id=1)])
            await self.run_bursts([g.read(p, base, bus, axi_id=2)])
            line = bytes(self.tb.rnd.getrandbits(8) for _ in range(64))
            await self.run_bursts([g.write(p, base + 0x40, line, axi_id=3)])
            await self.run_bursts([g.read(p, base + 0x40, 64, axi_id=3)])
