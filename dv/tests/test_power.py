"""Automatic power-down and self-refresh under random traffic with gaps (power manager unit page,
"Rank low-power states" and "DFI low-power handshake"): CTRL.pd_en and sr_en with small idle
thresholds (PWR0.pd_idle 24 cycles, PWR1.sr_idle 300 cycles, lp_wakeup code 6), a short tREFI
(1600 nCK, 400 cycles) with a postponement limit of 2, and rounds of random traffic on every
port separated by gaps shorter than pd_idle, between pd_idle and sr_idle, and longer than
sr_idle. At the end PWR1.sr_idle is raised above the refresh interval (1000 cycles): a refresh
is not queued work, so the idle counter keeps counting across refreshes in power-down and the
ranks must still reach self-refresh.
Checked by the device model: CKE changes only with PDE, PDX, SRE, SRX; no command between entry
and exit; PDE -> PDX tCKE, PDX -> any tXP, SRE -> SRX tCKESR, SRX -> any tXS, SRX -> RD
tXSDLL; every bank closed at PDE and SRE; every refresh deadline, restarted at each SRX (so a
due refresh must bring a rank out of power-down in time). By the PHY model: the low-power
request rises only with every rank in self-refresh and dfi_lp_wakeup = the programmed code,
dfi_dram_clk_disable only while dfi_lp_ack is high and after tCKESR, SRX only after the request
fell and the acknowledge fell. By the test: each rank entered and left power-down and
self-refresh; STATUS shows power-down (1) and self-refresh (2) for a rank the device model has
in that state before and after the read; data read back after every wake."""

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.env.fl_seq_random import FlSeqRandom
from dv.model import fl_regmap as rm

PD_IDLE = 24
SR_IDLE = 300
SR_IDLE_LONG = 1000
LP_WAKEUP = 6
STATE_CODE = {"power-down": 1, "self-refresh": 2}


@pyuvm.test()
class FlPowerTest(FlBaseTest):
    SEED = 201

    def configure(self, tb):
        tb.ctrl |= rm.CTRL_PD_EN | rm.CTRL_SR_EN
        tb.regs[rm.PWR0] = (rm.PWR0_RESET & 0xFFFF0000) | PD_IDLE
        tb.regs[rm.PWR1] = (LP_WAKEUP << 24) | SR_IDLE
        tb.timing["REFI"] = 1600
        tb.postpone = 2
        tb.stall = 0.15

    async def check_status(self, want):
        """STATUS power state of every rank the device model holds in state `want` before and
        after the APB read."""
        before = [rk.state for rk in self.dev.ranks]
        st = await self.apb.read(rm.STATUS)
        after = [rk.state for rk in self.dev.ranks]
        for r in range(self.cfg.NUM_RANKS):
            if before[r] == want and after[r] == want:
                code = (st >> (8 + 4 * r)) & 0xF
                self.status_checked[want] += 1
                if code != STATE_CODE[want]:
                    raise FlTestFailure(f"STATUS rank {r} power state {code} while the rank is "
                                        f"in {want} (expected {STATE_CODE[want]})")

    async def body(self):
        cfg = self.cfg
        g = self.gen
        r = self.tb.rnd
        d = self.dut
        self.phy.lp_wakeup_expect = LP_WAKEUP
        self.status_checked = {"power-down": 0, "self-refresh": 0}
        ev = []
        self.dev.listeners.append(lambda e: ev.append((e["cmd"], e["rank"]))
                                  if e["cmd"] in ("PDE", "PDX", "SRE", "SRX") else None)
        # Each port's footprint lies in one rank (ports alternate between the ranks).
        rank_stride = (1 << (rm.map_reset(cfg)[0] & 0x1F)) << cfg.OFF_BITS
        bases = [0x800000 + (p % cfg.NUM_RANKS) * rank_stride + (p // cfg.NUM_RANKS) * 0x1000
                 for p in range(cfg.NUM_PORTS)]
        span = 0x1000
        gaps = [8, 60, 200, 900, 12, 1400, 100, 700, 30, 1100]
        for k, gap in enumerate(gaps):
            seqs = [FlSeqRandom("burst", gen=g, port=p, n=r.randint(2, 6), base=bases[p],
                                span=span, rd_ratio=0.5, window=4, wait_prob=0.3, max_len=8)
                    for p in range(cfg.NUM_PORTS)]
            tasks = [cocotb.start_soon(s.start(self.env.agents[p].seqr))
                     for p, s in enumerate(seqs)]
            for t in tasks:
                await t
            # Gap: the rank states are checked against STATUS while they are stable.
            await ClockCycles(d.core_clk, max(1, gap - 120))
            for _ in range(3 if gap >= 100 else 1):
                states = {rk.state for rk in self.dev.ranks}
                for want in ("power-down", "self-refresh"):
                    if want in states:
                        await self.check_status(want)
                await ClockCycles(d.core_clk, 40)
        await self.drain()
        # Power-down against STATUS once more, deterministically: wait for a moment where the
        # device model has a rank in power-down that stays there over the APB read (a due
        # refresh may wake it in between: try again).
        await self.run_bursts([g.read(p, bases[p], 0x40) for p in range(cfg.NUM_PORTS)])
        n_pd = self.status_checked["power-down"]
        for _ in range(100):
            if any(rk.state == "power-down" for rk in self.dev.ranks):
                await self.check_status("power-down")
                if self.status_checked["power-down"] > n_pd:
                    break
            await ClockCycles(d.core_clk, 8)
        # One more wake from self-refresh: a read of every line written.
        await ClockCycles(d.core_clk, SR_IDLE + 300)
        if any(rk.state != "self-refresh" for rk in self.dev.ranks):
            raise FlTestFailure(f"ranks {[rk.state for rk in self.dev.ranks]} after "
                                f"{SR_IDLE + 300} idle cycles (PWR1.sr_idle {SR_IDLE})")
        await self.check_status("self-refresh")
        await self.run_bursts([g.read(p, bases[p], 0x400) for p in range(cfg.NUM_PORTS)])
        # sr_idle longer than the refresh interval: refreshes in power-down must not restart
        # the idle count (power manager unit page: cycles with no queued work for the rank).
        await self.apb.write(rm.PWR1, (LP_WAKEUP << 24) | SR_IDLE_LONG)
        await self.run_bursts([g.read(p, bases[p], 0x100) for p in range(cfg.NUM_PORTS)])
        n_sre = sum(1 for c, _ in ev if c == "SRE")
        await ClockCycles(d.core_clk, SR_IDLE_LONG + 1000)
        long_sr = [rk.state for rk in self.dev.ranks]
        long_n = sum(1 for c, _ in ev if c == "SRE") - n_sre
        cnt = {}
        for c, rk in ev:
            cnt[(c, rk)] = cnt.get((c, rk), 0) + 1
        self.logger.info("low-power commands (command, rank): %s; STATUS checks %s; DFI "
                         "low-power requests %d", sorted(cnt.items()), self.status_checked,
                         getattr(self.phy, "lp_rises", 0))
        for rk in range(cfg.NUM_RANKS):
            for c in ("PDE", "PDX", "SRE", "SRX"):
                if not cnt.get((c, rk)):
                    raise FlTestFailure(f"rank {rk}: no {c} in the test (pd_idle {PD_IDLE}, "
                                        f"sr_idle {SR_IDLE}, gaps {gaps})")
        if not getattr(self.phy, "lp_rises", 0):
            raise FlTestFailure("no DFI low-power request with every rank in self-refresh")
        for want, n in self.status_checked.items():
            if not n:
                raise FlTestFailure(f"STATUS power state never checked in {want}")
        if any(st != "self-refresh" for st in long_sr):
            raise FlTestFailure(f"PWR1.sr_idle {SR_IDLE_LONG} (above the refresh interval of "
                                f"{self.tb.timing['REFI'] // 4} cycles): ranks {long_sr} after "
                                f"{SR_IDLE_LONG + 1000} idle cycles, {long_n} SRE (a refresh is "
                                f"not queued work and must not restart the idle count)")
        self.cov.event("power_down")
        self.cov.event("self_refresh")
