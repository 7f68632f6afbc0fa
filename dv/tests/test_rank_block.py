"""Commands to a rank while the power manager blocks it (doc/units/power.rst, "Rank low-power
states"; doc/units/sched.rst, "Maintenance"): from the moment a rank's power-down entry is
requested until its exit is on the bus, the scheduler issues to the rank only the power
manager's requests (PDE, PDX) and the PREA that closes the rank's banks before the PDE.

Traffic that makes entries long and lets work and refreshes come due during them: CTRL.pd_en
with PWR0.pd_idle 2 cycles, auto-precharge off (rows stay open, so an entry waits for the PREA
that tRAS, tRTP or the write recovery allow, then tRP), a short refresh interval (tREFI 1600
nCK, 400 cycles) and ZQ calibration on. Every port issues single-line reads and full-line writes
to random rows of random banks, one at a time, each after a random gap of 0 to 40 cycles, so
the ranks enter power-down between most of them and new work or a refresh often arrives while
an entry is under way.

Checked by the scheduler's bound checker (fl_sched_chk: no command to a rank picked while its
rank_block was high other than the power manager's own; every low-power command is the power
manager's acknowledged request), the device model (CKE and state rules, every timing, refresh
deadlines), and the scoreboard (every byte). The test requires power-down entries on every rank
and reports their number."""

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.model import fl_regmap as rm
from dv.model.fl_addr_map import FlAddrMap

PD_IDLE = 2
OPS_PER_PORT = 150
MAX_GAP = 40
ROWS = 4
MIN_PDE = 50


@pyuvm.test()
class FlRankBlockTest(FlBaseTest):
    SEED = 731

    def configure(self, tb):
        tb.ctrl = (tb.ctrl | rm.CTRL_PD_EN) & ~rm.CTRL_AP_EN
        tb.regs[rm.PWR0] = (rm.PWR0_RESET & 0xFFFF0000) | PD_IDLE
        tb.timing["REFI"] = 1600
        tb.stall = 0.0

    async def port_traffic(self, p, amap):
        cfg = self.cfg
        g = self.gen
        r = self.tb.rnd
        lb = cfg.LINE_BYTES
        for _ in range(OPS_PER_PORT):
            a = amap.addr_of(r.randrange(cfg.NUM_RANKS), r.randrange(cfg.NBG),
                             r.randrange(cfg.NBA), 300 + r.randrange(ROWS), 8 * r.randrange(16))
            if r.random() < 0.5:
                b = g.read(p, a, lb, axi_id=r.randrange(2))
            else:
                b = g.write(p, a, bytes(r.getrandbits(8) for _ in range(lb)),
                            axi_id=r.randrange(2))
            await self.run_bursts([b])
            await ClockCycles(self.dut.core_clk, r.randrange(MAX_GAP + 1))

    async def body(self):
        cfg = self.cfg
        amap = FlAddrMap(cfg, *rm.map_reset(cfg))
        cnt = {}

        def listen(e):
            if e["cmd"] in ("PDE", "PDX", "REF", "ZQCS"):
                k = (e["cmd"], e["rank"])
                cnt[k] = cnt.get(k, 0) + 1

        self.dev.listeners.append(listen)
        ports = range(min(cfg.NUM_PORTS, 2))
        tasks = [cocotb.start_soon(self.port_traffic(p, amap)) for p in ports]
        for t in tasks:
            await t
        self.logger.info("commands (command, rank): %s", sorted(cnt.items()))
        with open("fl_metrics.txt", "a") as f:
            for rk in range(cfg.NUM_RANKS):
                f.write(f"rank_block_pde_rank{rk} {cnt.get(('PDE', rk), 0)}\n")
        for rk in range(cfg.NUM_RANKS):
            if cnt.get(("PDE", rk), 0) < MIN_PDE:
                raise FlTestFailure(f"rank {rk}: {cnt.get(('PDE', rk), 0)} power-down entries, "
                                    f"fewer than {MIN_PDE}: the traffic did not exercise the "
                                    f"entries")
