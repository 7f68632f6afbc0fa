"""DFI outputs in reset (DFI interface document; power manager unit page, "DFI low-power
handshake"; register map, initialization sequence): while the core reset is held, after the
reset synchronizer has passed it, every DFI output is in its reset state: no command (every
CS_n high), CKE low and DRAM RESET_n low, no write or read data enable, no controller update
request, no PHY update acknowledge, no low-power request and no DRAM clock disable (no rank is
in self-refresh). Checked in every core cycle of the power-up reset and of a second reset
asserted under random traffic; traffic after each reset must be correct."""

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.env.fl_seq_random import FlSeqRandom

SETTLE = 8  # core cycles of reset before the outputs must be in their reset state


@pyuvm.test()
class FlMutResetIdleTest(FlBaseTest):
    SEED = 191

    def expected(self):
        """(signal name, value required in reset) from the wrapper's DFI ports."""
        nr = (1 << self.cfg.NUM_RANKS) - 1
        exp = []
        for p in range(4):
            exp += [(f"dfi_cs_n_p{p}", nr), (f"dfi_cke_p{p}", 0), (f"dfi_reset_n_p{p}", 0),
                    (f"dfi_wrdata_en_p{p}", 0), (f"dfi_rddata_en_p{p}", 0)]
        exp += [("dfi_ctrlupd_req", 0), ("dfi_phyupd_ack", 0), ("dfi_lp_ctrl_req", 0),
                ("dfi_lp_data_req", 0), ("dfi_dram_clk_disable", 0)]
        return exp

    async def watch_reset(self):
        d = self.dut
        exp = self.expected()
        held = 0
        while True:
            await RisingEdge(d.core_clk)
            if int(d.core_rst_n.value):
                held = 0
                continue
            held += 1
            if held < SETTLE:
                continue
            self.reset_cycles += 1
            for name, v in exp:
                got = getattr(d, name).value
                if not got.is_resolvable or int(got) != v:
                    self.bad.append(f"{name} = {got} in reset cycle {held}, expected {v:#x}")

    async def system_reset(self, hold_apb_cycles=None):
        w = cocotb.start_soon(self.watch_reset())
        await super().system_reset(hold_apb_cycles)
        w.cancel()
        if self.bad:
            raise FlTestFailure("DFI outputs not in their reset state during reset: "
                                + "; ".join(self.bad[:6]))

    def traffic(self, n):
        seqs = [FlSeqRandom("rnd", gen=self.gen, port=p, n=n, base=0x900000, span=0x4000,
                            rd_ratio=0.5, window=8, wait_prob=0.1, max_len=8)
                for p in range(self.cfg.NUM_PORTS)]
        return [cocotb.start_soon(s.start(self.env.agents[p].seqr)) for p, s in enumerate(seqs)]

    async def _main(self):
        self.bad = []
        self.reset_cycles = 0
        await super()._main()

    async def body(self):
        tasks = self.traffic(300)
        await ClockCycles(self.dut.core_clk, self.tb.rnd.randint(400, 1200))
        for t in tasks:
            t.cancel()
        for pif in self.env.pifs:
            for ch in (pif.aw, pif.w, pif.ar):
                ch.clear()
        self.sb.system_reset()
        await self.system_reset()
        await self.bring_up()
        for t in self.traffic(40):
            await t
        if self.reset_cycles < 2 * 40:
            raise FlTestFailure(f"only {self.reset_cycles} reset cycles were checked")
