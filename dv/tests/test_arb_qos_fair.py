"""Port arbiter fairness under one high-AxQOS port (statement of work, port arbiter: "AXI QoS
values, weighted round robin ... and aging so that no port starves"; port arbiter unit page,
"Policy": inside a class, weighted round robin; no requester waits more than age_limit + NREQ
- 2 grants of those classes to others).

Input: register values as at reset, written and read back by the test (ARB 0x0000_20F1:
qos_en, age_limit 32; ARB_WEIGHT 0x1111_1111; ROB_CAP0/1 and URGENT_RSV read back at their
reset values), refresh on. Every port keeps OUTSTANDING INCR bursts of BURST bytes
(full-width beats, AXI IDs 0 .. IDS-1 in turn) outstanding, sequential inside a bank of its
own: with the reset address map, port p in bank p mod 4 of rank p div 4 (the bank and rank
fields of MAP0; each row of the bank in turn), RREADY and BREADY always high. One port sends
AxQOS 15, the others AxQOS 0. Phases, in one simulation:
1. writes, AWQOS 15 on port 3;
2. reads, ARQOS 15 on port 3 (the reads cover the lines the writes wrote, then lines never
   written, which read 0: the reference model checks both);
3. reads, ARQOS 15 on port 5;
4. reads, ARQOS 15 on port 3 with ARB.age_limit 0 (aging off) for AGE_OFF_WINDOW cycles: no
   figure is checked here; it exercises the per-class round-robin assertion of the pick
   checker (fl_arb_pick_chk r_class_rr: with aging off and weights of 1, a grant of one AxQOS
   level does not change which requester of another level is next), which is active only
   with aging off. Phase 4 runs only when phases 1 to 3 passed.
Each measured phase runs WARMUP cycles, then a window of WINDOW cycles, then its streams stop
and the controller drains.

Checks of each measured phase, over the window (grants counted from the testbench's grant
record, dv/env/fl_grant_tap.py; a share is a port's granted lines over all granted lines of
the direction):
- Share floor. A port of AxQOS 0 requests throughout (it always has more lines outstanding
  than it has been granted) and waits for nothing outside the policy (no bandwidth regulator
  is on; its own ROB cap of ROB_DEPTH/2 lines is not reached at a share near 1/NUM_PORTS of
  the ROB, and the urgent reserves hold back every requester alike). By the page's bound it
  is granted at least once in every age_limit + NREQ - 1 grants of the classes below urgent
  (there are no urgent reads), NREQ = NUM_PORTS + 1 (the maintenance requester), so its share
  is at least 1 / (age_limit + NREQ - 1): 1/38 at camera-soc with age_limit 32, read from the
  ARB value the test programs. Less FLOOR_SLACK grants for the grants at the window's edges.
- Served alike. The AxQOS-0 ports are one class of one weight (1): the round robin of the
  class gives each one grant per turn, and aging treats each alike (aged after age_limit
  grants to others, then served ahead of the QoS classes), so their counts over a window
  differ only by the phase of the rotation and of the aging at the window's edges and by
  the cycles a port has no piece ready (the crossing of a new AR after a completion), a few
  grants per port, against at least WINDOW * R / 38 grants each (about 80 at R = 0.5 lines
  per cycle). The test allows the largest count to be at most ALIKE_RATIO times the smallest
  (25 %, tens of grants); the defect this test was written for gave ratios near 100.
- Latency. A burst of an AxQOS-0 port has at most OUTSTANDING - 1 bursts of its port ahead of
  it, so at most OUTSTANDING * BURST / LINE_BYTES line grants of its port (64) up to its last
  line, each within age_limit + NREQ - 1 grants of the channel (the bound above). At a grant
  rate of at least R_MIN lines per core cycle (half of the DFI peak of one line per core cycle;
  the statement of work asks 85 % for sequential reads from four ports) that is at most 64 *
  38 / R_MIN cycles, plus LAT_FIXED cycles for the clock crossings, the read path and one
  refresh (tRFC): 5,164 cycles at camera-soc, for every burst handed over before the window's
  end (AR handoff to RLAST for reads, AW handoff to B for writes; a burst still open at the
  end of the drain counts up to then). The starvation this test was written for gave more
  than 20,000 cycles.
- Data: the scoreboard checks every read against the reference model and the grant monitor
  every grant's order; the device model every DRAM timing and refresh deadline.
Figures (fl_metrics.txt): share per port and worst latency of each phase."""

import os

import pyuvm

from dv.env.fl_bank_stream import FlBankStream, run_window
from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.env.fl_grant_tap import FlGrantTap
from dv.model import fl_regmap as rm

BURST = 256
OUTSTANDING = 16
IDS = 4
HI_QOS = 15
WARMUP = 1000
WINDOW = 6000
AGE_OFF_WINDOW = 2000
FLOOR_SLACK = 2            # grants at the window's edges
ALIKE_RATIO = 1.25
R_MIN = 0.5                # lines per core cycle, lower bound of the channel's grant rate
LAT_FIXED = 300            # core cycles: crossings, read path, one refresh
ARB_VALUE = 0x000020F1
WEIGHT_VALUE = 0x11111111
ARB_AGE_SHIFT = 8
ARB_AGE_MASK = 0xFF
MAP_FIELD = 0x1F           # MAP0 field width (line address bit positions)
MAP0_RANK = 0
MAP0_BA = 16
MAP0_ROW = 24
MAP1_COL = 0


@pyuvm.test()
class FlArbQosFairTest(FlBaseTest):
    SEED = 741

    def configure(self, tb):
        tb.stall = 0.0
        tb.coverage = False
        tb.watchdog_cycles = 300000

    async def program(self):
        """The arbiter registers of the input, written and read back; returns age_limit."""
        cfg = self.cfg
        await self.apb.write(rm.ARB, ARB_VALUE)
        await self.apb.write(rm.ARB_WEIGHT, WEIGHT_VALUE)
        cap0, cap1 = rm.rob_cap_reset(cfg)
        want = {rm.ARB: ARB_VALUE, rm.ARB_WEIGHT: WEIGHT_VALUE, rm.ROB_CAP0: cap0,
                rm.ROB_CAP1: cap1, rm.URGENT_RSV: rm.urgent_rsv_reset(cfg)}
        for a, v in want.items():
            got = await self.apb.read(a)
            if got != v:
                raise FlTestFailure(f"register {a:#05x} reads {got:#010x}, expected {v:#010x}")
        return (ARB_VALUE >> ARB_AGE_SHIFT) & ARB_AGE_MASK

    async def bank_layout(self):
        """(bank shift, rank shift, row step, bytes of one bank in one row) from the address
        map in use: the stream of a port then stays in the bank and rank of its base."""
        off = self.cfg.OFF_BITS
        m0 = await self.apb.read(rm.MAP0)
        m1 = await self.apb.read(rm.MAP1)
        rank = (m0 >> MAP0_RANK) & MAP_FIELD
        ba = (m0 >> MAP0_BA) & MAP_FIELD
        row = (m0 >> MAP0_ROW) & MAP_FIELD
        col = (m1 >> MAP1_COL) & MAP_FIELD
        if not (col < ba < rank < row):
            raise FlTestFailure(f"address map MAP0 {m0:#010x} MAP1 {m1:#010x}: the test needs "
                                f"column < bank < rank < row fields")
        return ba + off, rank + off, 1 << (row + off), 1 << (ba + off)

    async def phase(self, name, kind, hi_port, layout):
        cfg = self.cfg
        ba_sh, rk_sh, row_step, span = layout
        streams = []
        for p in range(cfg.NUM_PORTS):
            base = ((p % 4) << ba_sh) | ((p // 4) << rk_sh)
            qos = HI_QOS if p == hi_port else 0
            streams.append(FlBankStream(self, p, kind, base, span, row_step, BURST,
                                        OUTSTANDING, IDS, qos, self.tb.rnd))
        c0, c1 = await run_window(self, streams, WARMUP, WINDOW, name)
        nreq = cfg.NUM_PORTS + 1
        counts = [self.tap.count(kind, k, c0, c1) for k in range(nreq)]
        total = sum(counts)
        shares = [n / total if total else 0.0 for n in counts]
        worst = [max(s.latencies(c1), default=0.0) for s in streams]
        return counts, total, shares, worst

    def judge(self, name, kind, hi_port, res, age_limit):
        counts, total, shares, worst = res
        cfg = self.cfg
        nreq = cfg.NUM_PORTS + 1
        # Page bound: granted within age_limit + NREQ - 2 grants to others, so at least one
        # grant in every age_limit + NREQ - 1.
        per = age_limit + nreq - 1
        floor_share = 1.0 / per
        lines = OUTSTANDING * BURST // cfg.LINE_BYTES
        lat_bound = lines * per / R_MIN + LAT_FIXED
        low = [p for p in range(cfg.NUM_PORTS) if p != hi_port]
        what = "read" if kind == "R" else "write"
        self.logger.info("%s: %s grants per requester %s of %d in %d cycles; shares %s; worst "
                         "handoff to last response per port %s cycles (bound %.0f); share "
                         "floor 1/%d", name, what, counts, total, WINDOW,
                         " ".join(f"{s:.3f}" for s in shares),
                         " ".join(f"{w:.0f}" for w in worst), lat_bound, per)
        with open("fl_metrics.txt", "a") as f:
            for p in range(cfg.NUM_PORTS):
                f.write(f"arbfair_{name}_share_p{p} {shares[p]:.4f}\n")
                f.write(f"arbfair_{name}_worst_lat_p{p} {worst[p]:.0f}\n")
        bad = []
        need = floor_share * total - FLOOR_SLACK
        for p in low:
            if counts[p] < need:
                bad.append(f"port {p} (AxQOS 0) share {shares[p]:.4f} below 1/{per} "
                           f"({counts[p]} of {total} {what} grants)")
        lo = [counts[p] for p in low]
        if min(lo) == 0 or max(lo) > ALIKE_RATIO * min(lo):
            bad.append(f"AxQOS-0 ports {low} not served alike: {what} grants {lo} (largest "
                       f"at most {ALIKE_RATIO} x smallest)")
        for p in low:
            if worst[p] > lat_bound:
                bad.append(f"port {p} (AxQOS 0) worst {what} latency {worst[p]:.0f} cycles "
                           f"above {lat_bound:.0f}")
        return [f"{name} (AxQOS {HI_QOS} on port {hi_port}): {b}" for b in bad]

    async def body(self):
        cfg = self.cfg
        if cfg.NUM_PORTS < 6:
            raise FlTestFailure(f"six ports needed, {cfg.name} has {cfg.NUM_PORTS}")
        age_limit = await self.program()
        layout = await self.bank_layout()
        self.tap = FlGrantTap(self.dut).start()
        plan = [("wr_hi3", "W", 3), ("rd_hi3", "R", 3), ("rd_hi5", "R", 5)]
        only = os.environ.get("FL_ARB_PHASES")   # debug aid: a comma list of phase names
        if only:
            plan = [x for x in plan if x[0] in only.split(",")]
        fails = []
        for name, kind, hi in plan:
            res = await self.phase(name, kind, hi, layout)
            fails += self.judge(name, kind, hi, res, age_limit)
        if fails:
            raise FlTestFailure("port arbiter fairness: " + "; ".join(fails))
        if only and "age_off" not in only.split(","):
            return
        # Aging off: exercises the per-class round-robin assertion (fl_arb_pick_chk).
        await self.apb.write(rm.ARB, ARB_VALUE & ~(ARB_AGE_MASK << ARB_AGE_SHIFT))
        ba_sh, rk_sh, row_step, span = layout
        streams = [FlBankStream(self, p, "R", ((p % 4) << ba_sh) | ((p // 4) << rk_sh), span,
                                row_step, BURST, OUTSTANDING, IDS, HI_QOS if p == 3 else 0,
                                self.tb.rnd).start() for p in range(cfg.NUM_PORTS)]
        c0 = self.now_cycles()
        await self.idle(AGE_OFF_WINDOW)
        for s in streams:
            s.stop = True
        for s in streams:
            await s.halt()
        await self.drain()
        n = [self.tap.count("R", p, c0) for p in range(cfg.NUM_PORTS)]
        self.logger.info("age_off: read grants per port %s", n)
        await self.apb.write(rm.ARB, ARB_VALUE)
