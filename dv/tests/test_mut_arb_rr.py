"""Round robin of one class of the port arbiter, aging off (statement of work, port arbiter:
"weighted round robin"; port arbiter unit page, "Policy": inside the class of every requester
(ARB.qos_en low) or of one AxQOS level (ARB.qos_en high), the requester granted last in the
class keeps the grant for up to its weight of consecutive grants of the class, then the next
requester of the class above it, wrapping, is taken; each class has its own pointer).

Input: ARB with age_limit 0 (aging off), urgent_qos_en and port_urgent 0 (no urgent reads),
ARB_WEIGHT 0x1111_1111 (weight 1 for every requester), the ROB line caps of ports 0 and 1 at
ROB_DEPTH (register map, ROB_CAP: a cap above ROB_DEPTH acts as ROB_DEPTH), everything else
at reset (refresh on, scrubber off); every register written is read back. Ports 0 and 1 each
keep OUTSTANDING INCR bursts of BURST bytes outstanding (full-width beats, AXI IDs 0 .. IDS-1
in turn, dv/env/fl_bank_stream.py), sequential inside a bank of their own (port p in bank p of
the reset address map), RREADY and BREADY always high. Phases, in one simulation, each WARMUP
cycles, a window of WINDOW cycles, then the streams stop and the controller drains:
1. ARB.qos_en 0, reads;  2. ARB.qos_en 0, writes;
3. ARB.qos_en 1, both ports at AxQOS QOS, reads;  4. the same, writes.

Why both ports request at the pick (doorbell-cam, the configuration of the mutation row):
each port has OUTSTANDING * BURST / LINE_BYTES lines outstanding (128), more than the read
path can hold granted (the ROB, ROB_DEPTH lines less the urgent reserve, shared by both ports)
and more than the write data buffer holds (WB_LINES), so the grants are paced by the shared
ROB reserve, the read-queue credit and the write-buffer credit, which hold both ports alike
(unit page, "Handshakes" and "Read admission": a piece that waits takes no round-robin turn);
with the caps at ROB_DEPTH a port's own cap is not reached before the shared reserve (about
half of the ROB each, plus the four lines of its line buffer). Measured there: 0.42 read and
0.31 write grants per cycle for both ports together. At camera-soc each port was granted
exactly one line in four core cycles (625 in 2500, every phase, both directions): a rate of
the port's path, not set by the shared limits (not analysed further), so the pick is seldom
contended there; the test checks the counts and latency there too but would not see a pointer
that never moves. No bandwidth regulator is on.

Checks of each phase, over the window (grants from the testbench's grant record,
dv/env/fl_grant_tap.py):
- Served alike. Weighted round robin with weight 1 between two requesters that both request
  gives them alternate grants, so the counts of any run of grants differ by at most one (the
  rotation's phase at the window's edges). A count moves further apart only by a grant taken
  while the other port has no piece ready (a cycle at the step from one of its bursts to the
  next, or its ROB cap); the test allows ALIKE_SLACK = 4 grants in all (measured without
  fault: 0 or 1 in every phase, both configurations). The maintenance requester (scrubber
  off) takes no grant; a grant to it would not change the alternation of the two ports. A
  phase that fails ends the test.
- Latency. A burst has at most OUTSTANDING - 1 bursts of its port ahead of it, so at most
  OUTSTANDING * BURST / LINE_BYTES line grants of its port up to its last line; while its port
  requests, one grant in every NREQ grants of the channel is its port's (round robin, weight 1,
  no aging, no urgent class; NREQ = NUM_PORTS + 1 requesters). At a grant rate of at least
  R_MIN lines per core cycle (checked: the window's rate is measured and must reach R_MIN)
  that is at most lines * NREQ / R_MIN cycles, plus LAT_FIXED cycles for the clock crossings,
  the read path and one refresh (tRFC), for every burst handed over before the window's end
  (AR handoff to RLAST, AW handoff to B; a burst still open at the end of the drain counts up
  to then).
- Data: the scoreboard checks every read against the reference model, the grant monitor the
  order of every grant, the device model every DRAM timing and refresh deadline.
Figures (fl_metrics.txt): grants per port and worst latency of each phase."""

import pyuvm

from dv.env.fl_bank_stream import FlBankStream, run_window
from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.env.fl_grant_tap import FlGrantTap
from dv.model import fl_regmap as rm

PORTS = (0, 1)
BURST = 1024
OUTSTANDING = 4            # the smallest configuration's AXI transactions per port
IDS = 4
QOS = 7
WARMUP = 400
WINDOW = 2500
ALIKE_SLACK = 4            # grants: 1 for the rotation's phase, 3 for one-cycle piece gaps
R_MIN = 0.1                # lines per core cycle, lower bound of the channel's grant rate
LAT_FIXED = 300            # core cycles: crossings, read path, one refresh
ARB_QOS_EN = 1 << 0
ARB_URGENT_QOS = 0xF << 4  # urgent_qos field at its reset value; urgent_qos_en stays 0
WEIGHT_VALUE = 0x11111111
MAP_FIELD = 0x1F           # MAP0 field width (line address bit positions)
MAP0_BA = 16
MAP0_ROW = 24
MAP1_COL = 0
CAP_BITS = 8               # ROB_CAP: one byte per requester


@pyuvm.test()
class FlMutArbRrTest(FlBaseTest):
    SEED = 651

    def configure(self, tb):
        tb.stall = 0.0
        tb.coverage = False
        tb.watchdog_cycles = 200000

    async def write_check(self, addr, value):
        await self.apb.write(addr, value)
        got = await self.apb.read(addr)
        if got != value:
            raise FlTestFailure(f"register {addr:#05x} reads {got:#010x}, expected {value:#010x}")

    async def program_caps(self):
        cfg = self.cfg
        cap0, cap1 = rm.rob_cap_reset(cfg)
        v = cap0 | cap1 << 32
        for p in PORTS:
            v &= ~(0xFF << (CAP_BITS * p))
            v |= cfg.ROB_DEPTH << (CAP_BITS * p)
        await self.write_check(rm.ROB_CAP0, v & 0xFFFFFFFF)
        await self.write_check(rm.ROB_CAP1, v >> 32)

    async def bank_layout(self):
        """(bank shift, row step, bytes of one bank in one row) from the address map."""
        off = self.cfg.OFF_BITS
        m0 = await self.apb.read(rm.MAP0)
        m1 = await self.apb.read(rm.MAP1)
        ba = (m0 >> MAP0_BA) & MAP_FIELD
        row = (m0 >> MAP0_ROW) & MAP_FIELD
        col = (m1 >> MAP1_COL) & MAP_FIELD
        if not (col < ba < row) or (1 << (ba + off)) < BURST:
            raise FlTestFailure(f"address map MAP0 {m0:#010x} MAP1 {m1:#010x}: the test needs "
                                f"column < bank < row fields and a bank span of a burst")
        return ba + off, 1 << (row + off), 1 << (ba + off)

    async def phase(self, name, kind, qos, layout):
        cfg = self.cfg
        ba_sh, row_step, span = layout
        streams = [FlBankStream(self, p, kind, p << ba_sh, span, row_step, BURST, OUTSTANDING,
                                IDS, qos, self.tb.rnd) for p in PORTS]
        c0, c1 = await run_window(self, streams, WARMUP, WINDOW, name)
        counts = [self.tap.count(kind, k, c0, c1) for k in range(cfg.NUM_PORTS + 1)]
        worst = [max(s.latencies(c1), default=0.0) for s in streams]
        return self.judge(name, kind, counts, worst, c1 - c0)

    def judge(self, name, kind, counts, worst, cycles):
        cfg = self.cfg
        nreq = cfg.NUM_PORTS + 1
        lines = OUTSTANDING * BURST // cfg.LINE_BYTES
        lat_bound = lines * nreq / R_MIN + LAT_FIXED
        total = sum(counts)
        rate = total / cycles
        what = "read" if kind == "R" else "write"
        n = [counts[p] for p in PORTS]
        self.logger.info("%s: %s grants per requester %s (%d in %d cycles, %.3f per cycle); "
                         "worst handoff to last response of ports %s: %s cycles (bound %.0f)",
                         name, what, counts, total, cycles, rate, list(PORTS),
                         " ".join(f"{w:.0f}" for w in worst), lat_bound)
        with open("fl_metrics.txt", "a") as f:
            for i, p in enumerate(PORTS):
                f.write(f"arbrr_{name}_grants_p{p} {n[i]}\n")
                f.write(f"arbrr_{name}_worst_lat_p{p} {worst[i]:.0f}\n")
        bad = []
        if rate < R_MIN:
            bad.append(f"grant rate {rate:.3f} lines per cycle below {R_MIN}: the latency "
                       f"bound does not apply")
        if max(n) - min(n) > ALIKE_SLACK:
            bad.append(f"ports {list(PORTS)} not served alike: {what} grants {n} (weight 1 "
                       f"each: differ by at most {ALIKE_SLACK})")
        for i, p in enumerate(PORTS):
            if worst[i] > lat_bound:
                bad.append(f"port {p} worst {what} latency {worst[i]:.0f} cycles above "
                           f"{lat_bound:.0f}")
        return [f"{name}: {b}" for b in bad]

    async def body(self):
        await self.write_check(rm.ARB_WEIGHT, WEIGHT_VALUE)
        await self.program_caps()
        layout = await self.bank_layout()
        self.tap = FlGrantTap(self.dut).start()
        for qos_en in (0, 1):
            await self.write_check(rm.ARB, ARB_URGENT_QOS | (ARB_QOS_EN if qos_en else 0))
            qos = QOS if qos_en else 0
            for kind in ("R", "W"):
                name = f"{'rd' if kind == 'R' else 'wr'}_qos{qos_en}"
                fails = await self.phase(name, kind, qos, layout)
                if fails:
                    raise FlTestFailure("port arbiter round robin: " + "; ".join(fails))
