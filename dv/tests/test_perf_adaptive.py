"""Adaptive scheduler gain on random traffic (statement of work, camera-soc: random 64-byte
traffic at two reads per write, the adaptive mode reaches at least 8 % more data-bus
utilization than the controller's own in-order mode, on the same seeds).

One simulation, phases on the same traffic: SCHED.mode = 0 (in-order), then mode 1
(row-hit-first, printed for comparison only), then mode 2 (adaptive), each after the phase
before has drained and an idle gap; every other register at its reset value (watermarks, age
limit, HIST). The traffic is drawn once from the test's seed and replayed identically in each
phase: per port a list of 64-byte line-aligned bursts (full strobes), two reads per write in
shuffled groups of three, uniformly random lines of a 256 MiB footprint (every rank, bank group
and bank, mostly row misses), 16 IDs per port, at most OUTSTANDING bursts open per port, no
backpressure; all six ports.

Data-bus utilization = (read + write data cycles) / cycles over WINDOW core cycles starting
WARMUP cycles into each phase: counted on the PHY model (phases with dfi_rddata_valid and with
dfi_wrdata_en, four per cycle), and cross-checked against the register file's counters
(PERF_CTRL snapshot, (RD_LINES + WR_LINES) / CYCLES). Fails when adaptive < 1.08 x in-order
(relative gain; the difference in points is printed too), when a phase's traffic list runs out
before its window ends, or when the two counts disagree by more than PERF_TOL."""

import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.env.fl_seq_bursts import FlSeqBursts
from dv.model import fl_regmap as rm

WARMUP = 600
WINDOW = 3000
GAIN = 1.08
FOOTPRINT = 256 << 20
BASE = 0x40000000
OUTSTANDING = 12
PER_PORT = 900
IDS = 16
PERF_TOL = 0.02


@pyuvm.test()
class FlPerfAdaptiveTest(FlBaseTest):
    SEED = 181

    def configure(self, tb):
        tb.stall = 0.0
        tb.coverage = False
        tb.sched = (rm.sched_reset(tb.cfg) & ~0x3) | rm.SCHED_INORDER
        tb.watchdog_cycles = 200000

    def traffic(self):
        """Per port: list of (kind, addr, axi_id, data bytes), drawn from the seed only."""
        cfg = self.cfg
        r = random.Random(self.tb.seed * 7919 + 1)
        lb = cfg.LINE_BYTES
        lists = []
        for p in range(cfg.NUM_PORTS):
            kinds = []
            while len(kinds) < PER_PORT:
                grp = ["R", "R", "W"]
                r.shuffle(grp)
                kinds += grp
            out = []
            for k, kind in enumerate(kinds[:PER_PORT]):
                addr = BASE + r.randrange(FOOTPRINT // lb) * lb
                data = bytes(r.getrandbits(8) for _ in range(lb)) if kind == "W" else None
                out.append((kind, addr, k % IDS, data))
            lists.append(out)
        return lists

    async def port_task(self, p, items, stop):
        g = self.gen
        lb = self.cfg.LINE_BYTES
        out = []
        for kind, addr, axi_id, data in items:
            if stop[0]:
                break
            if kind == "W":
                b = g.write(p, addr, data, axi_id=axi_id)
            else:
                b = g.read(p, addr, lb, axi_id=axi_id)
            await FlSeqBursts("s", [b]).start(self.env.agents[p].seqr)
            out.append(b)
            while len(out) >= OUTSTANDING:
                await out[0].done.wait()
                out = [o for o in out if not o.done.is_set()]
        self.exhausted[p] = not stop[0]

    def counts(self):
        return (self.phy.valid_phases, self.dev.stats["wr_beats"] // 2, self.now_cycles())

    async def perf_snapshot(self):
        await self.apb.write(rm.PERF_CTRL, 1)
        cyc = await self.apb.read(rm.PERF_CYCLES)
        rdl = await self.apb.read(rm.PERF_RD_LINES)
        wrl = await self.apb.read(rm.PERF_WR_LINES)
        return cyc, rdl, wrl

    async def phase(self, mode, lists):
        await self.apb.write(rm.SCHED, (rm.sched_reset(self.cfg) & ~0x3) | mode)
        got = await self.apb.read(rm.SCHED)
        if got & 0x3 != mode:
            raise FlTestFailure(f"SCHED.mode reads {got & 0x3} after writing {mode}")
        stop = [False]
        self.exhausted = [False] * self.cfg.NUM_PORTS
        tasks = [cocotb.start_soon(self.port_task(p, lists[p], stop))
                 for p in range(self.cfg.NUM_PORTS)]
        await self.idle(WARMUP)
        n0 = len(self.cmds)
        s0 = self.counts()
        p0 = await self.perf_snapshot()
        await ClockCycles(self.dut.core_clk, WINDOW - (self.now_cycles() - s0[2]))
        s1 = self.counts()
        win = self.cmds[n0:]
        p1 = await self.perf_snapshot()
        stop[0] = True
        for t in tasks:
            await t
        if any(self.exhausted):
            raise FlTestFailure(f"mode {mode}: traffic list ran out before the window ended "
                                f"(ports {[p for p, e in enumerate(self.exhausted) if e]}): "
                                f"the window was not saturated")
        await self.drain()
        await self.idle(200)
        rd, wr, cyc = (s1[0] - s0[0]), (s1[1] - s0[1]), s1[2] - s0[2]
        util = (rd + wr) / (4.0 * cyc)
        pc, pr, pw = (p1[0] - p0[0]) & 0xFFFFFFFF, (p1[1] - p0[1]) & 0xFFFFFFFF, \
            (p1[2] - p0[2]) & 0xFFFFFFFF
        putil = (pr + pw) / pc if pc else 0.0
        mix = {}
        for c in win:
            mix[c] = mix.get(c, 0) + 1
        return {"util": util, "rd_lines": rd / 4.0, "wr_lines": wr / 4.0, "cycles": cyc,
                "perf_util": putil, "perf": (pc, pr, pw), "mix": dict(sorted(mix.items()))}

    async def body(self):
        lists = self.traffic()
        self.cmds = []
        self.dev.listeners.append(lambda e: self.cmds.append(e["cmd"]))
        res = {}
        for name, mode in (("in-order", rm.SCHED_INORDER), ("row-hit-first", rm.SCHED_FRFCFS),
                           ("adaptive", rm.SCHED_ADAPTIVE)):
            res[name] = await self.phase(mode, lists)
            r = res[name]
            self.logger.info("%s: data-bus utilization %.4f (PHY model: %.0f read + %.0f write "
                             "lines in %d cycles); perf counters %.4f (CYCLES %d, RD_LINES %d, "
                             "WR_LINES %d); DRAM commands in the window %s", name, r["util"],
                             r["rd_lines"], r["wr_lines"], r["cycles"], r["perf_util"],
                             *r["perf"], r["mix"])
        a, b = res["in-order"]["util"], res["adaptive"]["util"]
        gain = b / a if a else float("inf")
        self.logger.info("adaptive / in-order data-bus utilization %.4f / %.4f = %.3f (target "
                         ">= %.2f); difference %.1f points", b, a, gain, GAIN, 100 * (b - a))
        with open("fl_metrics.txt", "a") as f:
            f.write(f"util_inorder {a:.4f}\nutil_rowhitfirst {res['row-hit-first']['util']:.4f}\n"
                    f"util_adaptive {b:.4f}\nadaptive_gain {gain:.4f}\n")
        for name, r in res.items():
            if abs(r["util"] - r["perf_util"]) > PERF_TOL:
                raise FlTestFailure(f"{name}: perf counters give utilization "
                                    f"{r['perf_util']:.4f}, the PHY model {r['util']:.4f}")
        if gain < GAIN:
            raise FlTestFailure(f"adaptive mode utilization {b:.4f} is {gain:.3f} x the in-order "
                                f"mode's {a:.4f}, target at least {GAIN}")
