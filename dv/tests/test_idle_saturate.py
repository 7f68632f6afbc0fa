"""A rank's idle counter saturating, then activity (power manager page, "Rank low-power states"
and "Clock gating": the idle counter of a rank is 24 bits and stops once saturated, 2^24 cycles
without activity; activity restarts it; register map, PWR0.pd_idle and PWR1.sr_idle).
CTRL.pd_en and sr_en are on with PD_IDLE and SR_IDLE below; the write watermarks are 1/0 so
that no write waits in the queue once the traffic is over.

1. Traffic to every rank; from each rank's last column command the first power-down entry
   (PDE) must come PD_IDLE cycles later and the first self-refresh entry (SRE) SR_IDLE cycles
   later, within the bounds below (the count starts when the last queued work leaves the queue,
   a few cycles before its command reaches the DFI; the entry waits for the precharge and for
   owed maintenance, postponed refreshes included, which delays an entry without restarting
   the count).
2. The ranks stay in self-refresh until 2^24 + SAT_MARGIN cycles have passed since the last
   column command, so every idle counter has saturated. Meanwhile the port Q-channels are
   quiesced (QREQn low, QACCEPTn low) and the port clocks stopped, as an SoC clock controller
   does, and the core clock runs from cocotb's GPI clock: an idle stretch of 2^24 core cycles
   is about half an hour of simulation at doorbell-cam even so. No rank may leave self-refresh
   in the stretch. The port clocks restart before QREQn rises (AMBA Low Power Interface
   Specification, Q-Channel).
3. Traffic again: the counters must restart, so the PDE and SRE after it follow PD_IDLE and
   SR_IDLE exactly as in step 1 (a counter left saturated puts the rank into self-refresh as
   soon as its queue is empty).
The scoreboard checks every transaction; the device model every DRAM timing."""

import time

import pyuvm
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.env.fl_qch_util import bit
from dv.model import fl_regmap as rm

IDLE_SAT = 1 << 24           # cycles without activity that saturate the 24-bit idle counter
SAT_MARGIN = 4096
PD_IDLE = 600
SR_IDLE = 2400
LO_SLACK = 8                 # queue release to the column command at the DFI
HI_SLACK = 1200              # PREA, tRP, owed REFs paid first (up to 8 at tRFC each)
CHUNK = 1 << 20              # idle stretch polled in chunks of this many cycles
Q_WAIT = 20000


@pyuvm.test()
class FlIdleSaturateTest(FlBaseTest):
    SEED = 711

    def configure(self, tb):
        tb.stall = 0.1
        tb.sched = (rm.sched_reset(tb.cfg) & 0x0000FFFF) | (1 << 16)
        tb.ctrl |= rm.CTRL_PD_EN | rm.CTRL_SR_EN
        tb.regs[rm.PWR0] = (rm.PWR0_RESET & 0xFFFF0000) | PD_IDLE
        tb.regs[rm.PWR1] = (rm.PWR1_RESET & ~0xFFFFFF) | SR_IDLE
        tb.watchdog_cycles = IDLE_SAT + 400000
        self.port_clocks = {}

    # Port clocks kept so that the test can stop them in the port quiesce.
    async def _port_clock(self, p):
        await Timer(self.tb.port_phase_ps[p] + 1, unit="ps")
        self.start_port_clock(p)

    def start_port_clock(self, p):
        clk = Clock(getattr(self.dut, f"s_axi_p{p}_aclk"), self.tb.port_ps[p], unit="ps")
        clk.start()
        self.port_clocks[p] = clk

    async def _progress_watchdog(self):
        """The base test's hang check, on timers (one wake per step, not per cycle)."""
        step = 500
        n = 0
        mark = None
        while True:
            await Timer(step * self.tb.core_ps, unit="ps")
            cur = (self.sb.n_b, self.sb.n_r_beats)
            n = n + step if (self.sb.outstanding() and cur == mark) else 0
            mark = cur
            if n >= self.tb.progress_cycles:
                raise FlTestFailure(f"hang: no response for {n} core cycles with "
                                    f"{self.sb.outstanding()} transactions outstanding")

    def on_cmd(self, e):
        if e.get("rank") is not None:
            self.events.append((e["t"] // 4, e["rank"], e["cmd"]))

    async def cycles(self, n):
        await Timer(n * self.tb.core_ps, unit="ps")

    # ------------------------------------------------------------------ steps
    async def traffic(self, base):
        """Lines written and read on every port, to every rank."""
        cfg = self.cfg
        g = self.gen
        lb = cfg.LINE_BYTES
        stride = 0x1000 + 7 * lb
        addrs = [base + k * stride for k in range(8 * cfg.NUM_PORTS)]
        datas = [bytes(self.tb.rnd.getrandbits(8) for _ in range(lb)) for _ in addrs]
        await self.run_bursts([g.write(k % cfg.NUM_PORTS, a, d, axi_id=k % 4)
                               for k, (a, d) in enumerate(zip(addrs, datas))])
        await self.run_bursts([g.read((k + 1) % cfg.NUM_PORTS, a, lb, axi_id=k % 4)
                               for k, a in enumerate(addrs)])

    async def entries(self, what, since, errs):
        """Per rank: the last column command after index `since`, then the first PDE and SRE
        after it, checked against PD_IDLE and SR_IDLE; returns the latest last command."""
        t_last_all = 0
        for _ in range((SR_IDLE + HI_SLACK + 2000) // 100):
            if all(rk.state == "self-refresh" for rk in self.dev.ranks):
                break
            await self.cycles(100)
        ev = self.events[since:]
        for r in range(self.cfg.NUM_RANKS):
            cols = [t for t, rk, c in ev if rk == r and c in ("RD", "WR")]
            if not cols:
                errs.append(f"{what}: no column command to rank {r}")
                continue
            t_last = cols[-1]
            t_last_all = max(t_last_all, t_last)
            for cmd, idle in (("PDE", PD_IDLE), ("SRE", SR_IDLE)):
                t = next((t for t, rk, c in ev if rk == r and c == cmd and t > t_last), None)
                if t is None:
                    errs.append(f"{what}: rank {r} no {cmd} within {SR_IDLE + HI_SLACK + 2000} "
                                f"cycles of its last column command (cycle {t_last})")
                    continue
                d = t - t_last
                self.logger.info("%s: rank %d %s %d cycles after its last column command "
                                 "(threshold %d)", what, r, cmd, d, idle)
                with open("fl_metrics.txt", "a") as f:
                    f.write(f"idle_sat_{what.split()[0]}_rank{r}_{cmd.lower()}_cycles {d}\n")
                if not idle - LO_SLACK <= d <= idle + HI_SLACK:
                    errs.append(f"{what}: rank {r} {cmd} {d} cycles after its last column "
                                f"command, the threshold is {idle} (bounds {idle - LO_SLACK} .. "
                                f"{idle + HI_SLACK})")
        return t_last_all

    async def quiesce_ports(self, on):
        d = self.dut
        allq = (1 << self.cfg.NUM_PORTS) - 1
        if on:
            d.s_qreq_n.value = 0
            for _ in range(Q_WAIT // 10):
                if not int(d.s_qaccept_n.value) & allq:
                    break
                await self.cycles(10)
            else:
                raise FlTestFailure(f"port quiesce: QACCEPTn {int(d.s_qaccept_n.value):#x} "
                                    f"after {Q_WAIT} cycles")
            for p in range(self.cfg.NUM_PORTS):
                pif = self.env.pifs[p]
                pif.set_stall(0)
                await FallingEdge(pif.clk)
                self.port_clocks[p].stop()
            return
        for p in range(self.cfg.NUM_PORTS):
            self.start_port_clock(p)
        await self.cycles(16)
        d.s_qreq_n.value = allq
        for _ in range(Q_WAIT // 10):
            if all(bit(d.s_qaccept_n, p) for p in range(self.cfg.NUM_PORTS)):
                break
            await self.cycles(10)
        else:
            raise FlTestFailure(f"port wake: QACCEPTn {int(d.s_qaccept_n.value):#x}")
        for pif in self.env.pifs:
            pif.set_stall(self.tb.stall, self.tb.stall_run)

    async def gpi_core_clock(self):
        """The same core clock period from cocotb's GPI clock (no Python wake per edge)."""
        d = self.dut
        await FallingEdge(d.core_clk)
        self.core_clock.stop()
        await Timer(self.tb.core_ps // 2, unit="ps")
        self.core_clock = Clock(d.core_clk, self.tb.core_ps, unit="ps", impl="gpi")
        self.core_clock.start()

    async def stretch(self, t_last, errs):
        since = len(self.events)
        await self.quiesce_ports(True)
        await self.gpi_core_clock()
        end = t_last + IDLE_SAT + SAT_MARGIN
        t0 = time.perf_counter()
        c0 = self.now_cycles()
        while self.now_cycles() < end:
            await self.cycles(min(CHUNK, end - self.now_cycles()))
            self.logger.info("idle stretch: cycle %d of %d, %.0f cycles/s, ranks %s",
                             self.now_cycles(), end,
                             (self.now_cycles() - c0) / (time.perf_counter() - t0),
                             [rk.state for rk in self.dev.ranks])
        left = [(t, r, c) for t, r, c in self.events[since:] if c == "SRX"]
        if left or not all(rk.state == "self-refresh" for rk in self.dev.ranks):
            errs.append(f"idle stretch: a rank left self-refresh with nothing to do "
                        f"({left[:4]}, ranks {[rk.state for rk in self.dev.ranks]})")
        await self.quiesce_ports(False)

    async def body(self):
        errs = []
        self.events = []
        self.dev.listeners.append(self.on_cmd)
        since = len(self.events)
        await self.traffic(0x100000)
        t_last = await self.entries("before saturation", since, errs)
        if errs:
            raise FlTestFailure("\n".join(errs))
        await self.stretch(t_last, errs)
        since = len(self.events)
        await self.traffic(0x200000)
        await self.entries("after saturation", since, errs)
        if errs:
            raise FlTestFailure("\n".join(errs))
