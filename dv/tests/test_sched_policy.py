"""Scheduler row policy at the top level, checked on the DDR4 device model's command log against
the scheduler unit page ("Policy": row-hit-first with aging, open page with PRE on a conflict,
the PRE override of a priority miss, auto-precharge when no other queued entry hits the bank),
the architecture document ("Data path of a read") and the register map ("Performance
counters").

Set-up: row-hit-first mode, SCHED.age_limit = AGE_LIMIT, refresh and ZQ off (a REF or ZQCS
inside a measured window would add tRFC or tZQCS), no backpressure, the default address map
(bank group below the column field: one INCR burst covers one row of one bank in every bank
group). tCCD_S and tCCD_L are programmed to 20 nCK (5 cycles): consecutive reads of one bank
are then far enough apart that a PRE is legal one cycle before the next read issues (RD -> PRE
is tRTP = 12 nCK), and the DRAM serves fewer lines per cycle than one port's R channel takes,
so a port keeps row hits queued (with the reset set the smallest configuration's two ports
cannot). Times are core cycles; the start of a read is the cycle its AR word leaves the port's
AR FIFO (the reference point of the architecture document's read path). A column command to
a group whose tCCD exceeds the two-cycle rule's codes waits for the bank flags: one cycle more
than ceil(tCCD / 4).

Phase 1, isolated reads. With auto-precharge on, a read alone in the queues is an RDA, also at
ACT + tRCD, before ACT + tRAS (JESD79-4, "Auto-Precharge Operation", tRAS lockout: the device
starts the internal precharge at the later of RD + tRTP and ACT + tRAS; the device model
checks that rule); a read to another row of that bank after an idle gap then needs no PRE,
only its ACT and an RDA within the bound below. With CTRL.ap_en cleared (open page), a read
opens row A of a bank; after an idle gap a read to row B of that bank must get its PRE, ACT and
RD within the idle read path (11 cycles), tRP, tRCD and two pipeline cycles per dependent
command, far below the age limit (16 x age_limit); a later isolated hit to row B must need no
ACT. Every read of the phase is alone in the queues, so ROW_HITS and ROW_MISSES must advance by
the reads to an open row and the reads that needed an ACT.

Phase 2, auto-precharge choice: one burst of N lines per bank group into one row of a bank in
each group (N x groups <= read queue depth: every piece is queued before the first RD, which
waits for ACT + tRCD). Each row gets one ACT; none of its first N - 1 reads carries the
auto-precharge (a further hit to the bank is queued); the last one does.

Phase 3, auto-precharge with one other hit queued in the other queue: reads to bank Q, each to
a new row, keep reads available (so the write queue is not served); a full-line write to row R
of bank P is queued; then a read to row R arrives (just after a column command of the chain,
so that it can issue at once). That read must not carry the auto-precharge, and the write's WR
must find row R still open (no ACT of the row between the read's RD and the WR).

Phase 4, aged miss against a hit stream: every port but the last streams 16-line bursts of
row R of one bank number in every group (two bursts outstanding per port); once the stream
runs, the last port reads row R' of one of these banks. The wait counter steps every
age_limit cycles and the entry is aged after 17 steps; the aged miss then overrides the queued
hits (PRE allowed when a priority entry misses the row and none hits it). Its RD must come
within: the idle read path, one grant round of the arbiter (NUM_PORTS queue slots, one per
column command), 17 x age_limit, tRTP, tRP, tRCD and the pipeline cycles. The stream must
still be running at that bound (else the check is void)."""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.env.fl_seq_bursts import FlSeqBursts
from dv.model import fl_regmap as rm
from dv.model.fl_addr_map import FlAddrMap

AGE_LIMIT = 20              # SCHED.age_limit: wait-counter step in cycles
CCD_L = 20                  # nCK
IDLE_PATH = 11              # AR pop to RD on the DFI, idle row hit, plus the spill allowance
PIPE = 2                    # stage 1 and stage 2 of the scheduler per dependent command
SLACK = 4                   # one-cycle-old bank summaries, phase rounding
STREAM_LINES = 16
STREAM_OUT = 2              # outstanding stream bursts per port
GROUPS = [4, 3, 8, 6, 4, 5]


def cyc(nck):
    return (nck + 3) // 4


@pyuvm.test()
class FlSchedPolicyTest(FlBaseTest):
    SEED = 251

    def configure(self, tb):
        cfg = tb.cfg
        tb.stall = 0.0
        tb.ctrl = rm.CTRL_EN | rm.CTRL_ECC_EN | rm.CTRL_AP_EN
        tb.timing["CCD_L"] = CCD_L
        tb.timing["CCD_S"] = CCD_L
        tb.sched = (rm.sched_reset(cfg) & ~0xFF00 & 0xFFFFFFFF) | (AGE_LIMIT << 8)

    # ------------------------------------------------------------------ observation
    async def ar_probe(self, p):
        """Core cycles in which port p's AR word leaves its AR FIFO."""
        d = self.dut
        rd = d.u_ddrc.g_port[p].u_port.u_axi_port.u_rd
        while True:
            await RisingEdge(d.core_clk)
            if int(rd.ar_m_valid.value) and int(rd.ar_m_ready.value):
                self.pops[p].append(int(d.tb_cycle.value) - 1)

    def pop_after(self, p, c0):
        later = [c for c in self.pops[p] if c >= c0]
        if not later:
            raise FlTestFailure(f"no AR FIFO pop seen on port {p} after cycle {c0}")
        return later[0]

    def events(self, i0, cmd, bank, row=None):
        return [e for e in self.cmds[i0:] if e["cmd"] == cmd
                and (e["rank"], e["bg"], e["ba"]) == bank
                and (row is None or e.get("row") == row)
                and not (cmd == "PRE" and e.get("idle"))]

    def addr(self, bank, row, line):
        return self.amap.addr_of(bank[0], bank[1], bank[2], row, 8 * line)

    async def read1(self, port, bank, row, line, axi_id):
        """One-line read; returns (index of the command log at issue, issue cycle)."""
        i0, c0 = len(self.cmds), self.now_cycles()
        await self.run_bursts([self.gen.read(port, self.addr(bank, row, line),
                                             self.cfg.LINE_BYTES, axi_id=axi_id)])
        return i0, c0

    # ------------------------------------------------------------------ phases
    async def row_counters(self):
        await self.apb.write(rm.PERF_CTRL, 1)
        return (await self.apb.read(rm.PERF_ROW_HITS), await self.apb.read(rm.PERF_ROW_MISSES))

    async def phase_idle_miss(self):
        cfg = self.cfg
        i_all = len(self.cmds)
        h0, m0 = await self.row_counters()
        for k in range(4):
            await self.idle_ap_trial(k, (0, k % cfg.NBG, (k // cfg.NBG) % cfg.NBA))
        await self.apb.write(rm.CTRL, self.tb.ctrl & ~rm.CTRL_AP_EN)
        for k in range(4):
            await self.idle_open_trial(k, (0, k % cfg.NBG, (k // cfg.NBG) % cfg.NBA))
        await self.apb.write(rm.CTRL, self.tb.ctrl)
        # Every read of this phase is alone in the queues: a read to a closed bank or to a
        # bank open on another row is a row miss, a read to the open row a row hit.
        h1, m1 = await self.row_counters()
        col = [e for e in self.cmds[i_all:] if e["cmd"] in ("RD", "WR")]
        want = (sum(1 for e in col if e["hit"]), sum(1 for e in col if not e["hit"]))
        got = ((h1 - h0) & 0xFFFFFFFF, (m1 - m0) & 0xFFFFFFFF)
        self.logger.info("phase 1: ROW_HITS, ROW_MISSES advanced by %s, expected %s", got, want)
        if got != want or not want[0] or not want[1]:
            raise FlTestFailure(f"phase 1: performance counters ROW_HITS/ROW_MISSES advanced "
                                f"by {got[0]}/{got[1]} over {len(col)} isolated reads, "
                                f"{want[0]} of them to the open row and {want[1]} to a closed "
                                f"or conflicting bank")

    async def read_row_b(self, bank, row_b):
        """One-line read of row_b: its AR pop cycle and the PRE, ACT and RD of the bank."""
        i0, c0 = await self.read1(0, bank, row_b, 0, 2)
        return (self.pop_after(0, c0), self.events(i0, "PRE", bank),
                self.events(i0, "ACT", bank, row_b), self.events(i0, "RD", bank, row_b))

    def miss_bound(self):
        tm = self.tb.timing
        return IDLE_PATH + cyc(tm["RP"]) + cyc(tm["RCD"]) + 2 * PIPE + SLACK

    async def idle_ap_trial(self, k, bank):
        """Auto-precharge on: an isolated read (nothing else queued hits the bank) is an RDA,
        also at ACT + tRCD, before ACT + tRAS (JESD79-4 "Auto-Precharge Operation", tRAS
        lockout: the device model starts the internal precharge at the later bound). The next
        read to another row of the closed bank needs no PRE."""
        tm = self.tb.timing
        row_a, row_b = 0x100 + k, 0x180 + k
        i0, _ = await self.read1(0, bank, row_a, 0, 1)
        rd = self.events(i0, "RD", bank, row_a)
        act = self.events(i0, "ACT", bank, row_a)
        if len(rd) != 1 or len(act) != 1:
            raise FlTestFailure(f"phase 1 bank {bank}: one ACT and one RD of row {row_a:#x} "
                                f"expected, log has {len(act)} ACT, {len(rd)} RD")
        early = rd[0]["t"] < act[0]["t"] + tm["RAS"]
        self.logger.info("phase 1 bank %s: isolated read at nCK %d, %d after its ACT (tRAS "
                         "%d), ap %d", bank, rd[0]["t"], rd[0]["t"] - act[0]["t"], tm["RAS"],
                         rd[0]["ap"])
        if not rd[0]["ap"]:
            raise FlTestFailure(f"phase 1 bank {bank}: isolated read at nCK {rd[0]['t']}, "
                                f"{rd[0]['t'] - act[0]['t']} after its ACT, issued as RD, not "
                                f"RDA (auto-precharge on, no other entry hits the bank; "
                                f"JESD79-4 tRAS lockout: RDA legal before ACT + tRAS)")
        if not early:
            raise FlTestFailure(f"phase 1 bank {bank}: isolated read at nCK {rd[0]['t']} not "
                                f"before ACT + tRAS ({act[0]['t']} + {tm['RAS']}): the RDA "
                                f"before tRAS is not exercised")
        await self.idle(60)
        pop, pre, act, rd = await self.read_row_b(bank, row_b)
        if len(rd) != 1 or len(act) != 1 or pre or not rd[0]["ap"]:
            raise FlTestFailure(f"phase 1 bank {bank}: after the RDA, ACT of row {row_b:#x} "
                                f"and RDA expected, log has {len(pre)} PRE, {len(act)} ACT, "
                                f"{[(e['t'], e['ap']) for e in rd]} RD (nCK, ap)")
        lat = rd[0]["t"] // 4 - pop
        self.logger.info("phase 1 bank %s: closed bank, AR pop %d, ACT +%d, RDA +%d (bound %d)",
                         bank, pop, act[0]["t"] // 4 - pop, lat, self.miss_bound())
        if lat > self.miss_bound():
            raise FlTestFailure(f"phase 1 bank {bank}: read to the bank closed by its RDA took "
                                f"{lat} cycles from AR pop to RD, bound {self.miss_bound()}")
        await self.idle(60)

    async def idle_open_trial(self, k, bank):
        """Auto-precharge off (open page): a read opens row A; after an idle gap a read to row
        B gets its PRE, ACT and RD within the bound; an isolated hit to row B needs no ACT."""
        row_a, row_b = 0x100 + k, 0x180 + k
        i0, _ = await self.read1(0, bank, row_a, 0, 1)
        rd = self.events(i0, "RD", bank, row_a)
        if len(rd) != 1 or rd[0]["ap"]:
            raise FlTestFailure(f"phase 1 bank {bank}: one RD without auto-precharge (off) of "
                                f"row {row_a:#x} expected, log has "
                                f"{[(e['t'], e['ap']) for e in rd]}")
        await self.idle(60)
        pop, pre, act, rd = await self.read_row_b(bank, row_b)
        if not rd or not act or not pre:
            raise FlTestFailure(f"phase 1 bank {bank}: PRE, ACT of row {row_b:#x} and RD "
                                f"expected, log has {len(pre)} PRE, {len(act)} ACT, "
                                f"{len(rd)} RD")
        lat = rd[0]["t"] // 4 - pop
        self.logger.info("phase 1 bank %s: row miss, AR pop %d, PRE +%d, ACT +%d, RD +%d "
                         "(bound %d, aged after >= %d)", bank, pop, pre[0]["t"] // 4 - pop,
                         act[0]["t"] // 4 - pop, lat, self.miss_bound(), 16 * AGE_LIMIT)
        if lat > self.miss_bound():
            raise FlTestFailure(f"phase 1 bank {bank}: row miss with no queued hit to the "
                                f"open row took {lat} cycles from AR pop to RD, bound "
                                f"{self.miss_bound()} (PRE allowed when no eligible entry hits "
                                f"the row; the age limit must not be needed)")
        await self.idle(60)
        i0, _ = await self.read1(0, bank, row_b, 1, 3)
        rd2 = self.events(i0, "RD", bank, row_b)
        if self.events(i0, "ACT", bank, row_b) or len(rd2) != 1 or rd2[0]["ap"]:
            raise FlTestFailure(f"phase 1 bank {bank}: the hit to open row {row_b:#x} "
                                f"needed a new ACT, or no single RD without auto-precharge was "
                                f"seen")
        await self.idle(40)

    def row_base(self, ba, row):
        """First address of the lines of (rank 0, bank ba, row) over every bank group: in the
        default map these lines are contiguous (bank group below the column field)."""
        return min(self.addr((0, bg, ba), row, 0) for bg in range(self.cfg.NBG))

    async def phase_ap_groups(self):
        cfg = self.cfg
        n_ap = 0
        sizes = [n for n in GROUPS if n * cfg.NBG <= cfg.RDQ_DEPTH]
        for k, n in enumerate(sizes):
            ba = k % cfg.NBA
            row = 0x200 + k
            base = self.row_base(ba, row)
            lines = [self.amap.map((base >> cfg.OFF_BITS) + i) for i in range(n * cfg.NBG)]
            banks = sorted({x[:3] for x in lines})
            if any(x[3] != row for x in lines) or len(banks) != cfg.NBG:
                raise FlTestFailure(f"phase 2: lines from {base:#x} map to {lines}")
            i0 = len(self.cmds)
            await self.run_bursts([self.gen.read(0, base, n * cfg.NBG * cfg.LINE_BYTES,
                                                 axi_id=4 + k % 4)])
            await self.idle(20)
            for bank in banks:
                n_ap += self.check_group(i0, k, n, bank, row)
        if not n_ap:
            raise FlTestFailure("phase 2: no row ended with an RDA; the check is void")

    def check_group(self, i0, k, n, bank, row):
        act = self.events(i0, "ACT", bank, row)
        rds = self.events(i0, "RD", bank, row)
        self.logger.info("phase 2 group %d (%d lines in bank %s): ACT at %s, RD (nCK, ap) %s",
                         k, n, bank, [e["t"] for e in act], [(e["t"], e["ap"]) for e in rds])
        if len(rds) != n:
            raise FlTestFailure(f"phase 2 group {k}: {len(rds)} RD of row {row:#x} in bank "
                                f"{bank} for {n} lines")
        if len(act) != 1:
            raise FlTestFailure(f"phase 2 group {k}: row {row:#x} of bank {bank} activated "
                                f"{len(act)} times for {n} reads queued together (ACT at nCK "
                                f"{[e['t'] for e in act]}): the row was closed while further "
                                f"hits to it were queued")
        for i, e in enumerate(rds[:-1]):
            if e["ap"]:
                raise FlTestFailure(f"phase 2 group {k}: read {i + 1} of {n} to row {row:#x} "
                                    f"of bank {bank} at nCK {e['t']} carries the "
                                    f"auto-precharge while {n - 1 - i} further reads of the "
                                    f"row are queued")
        last = rds[-1]
        if not last["ap"]:
            raise FlTestFailure(f"phase 2 group {k}: last read of row {row:#x} of bank {bank} "
                                f"at nCK {last['t']} (ACT {act[0]['t']}) has no "
                                f"auto-precharge although no other entry hits the bank (RDA "
                                f"legal at any time after tRCD: JESD79-4 tRAS lockout)")
        return last["ap"]

    async def wait_event(self, i0, pred, limit):
        """Waits until a command of the log from index i0 matches pred (at most limit
        cycles); returns it or None."""
        for _ in range(limit):
            for e in self.cmds[i0:]:
                if pred(e):
                    return e
            await self.idle(1)
        return None

    async def phase_ap_write_queued(self):
        cfg = self.cfg
        tm = self.tb.timing
        lb = cfg.LINE_BYTES
        rnd = self.tb.rnd
        n_checked = 0
        for k in range(4):
            bank_p = (0, k % cfg.NBG, 3)
            bank_q = (0, (k + 1) % cfg.NBG, 1)
            row_r = 0x500 + k
            await self.read1(0, bank_p, row_r, 0, 1)
            await self.idle(cyc(tm["RAS"]) + 10)
            i0 = len(self.cmds)
            chain = [self.gen.read(i % 2, self.addr(bank_q, 0x580 + 8 * k + i, i), lb,
                                   axi_id=6) for i in range(6)]
            await self.run_bursts(chain, wait=False)
            await self.idle(10)
            w = self.gen.write(0, self.addr(bank_p, row_r, 2),
                               bytes(rnd.getrandbits(8) for _ in range(lb)), axi_id=7)
            await self.run_bursts([w], wait=False)
            await self.idle(30)
            i1 = len(self.cmds)
            q_rd = await self.wait_event(i1, lambda e: e["cmd"] == "RD" and (
                e["rank"], e["bg"], e["ba"]) == bank_q, 200)
            x = self.gen.read(1 % cfg.NUM_PORTS, self.addr(bank_p, row_r, 3), lb, axi_id=8)
            await self.run_bursts([x], wait=False)
            await self.wait_bursts(chain + [w, x])
            wr = await self.wait_event(i0, lambda e: e["cmd"] == "WR" and (
                e["rank"], e["bg"], e["ba"]) == bank_p and e["row"] == row_r, 2000)
            rd = self.events(i0, "RD", bank_p, row_r)
            if wr is None or len(rd) != 1:
                raise FlTestFailure(f"phase 3 trial {k}: WR of the queued write ({wr}) or the "
                                    f"RD of the read to row {row_r:#x} ({len(rd)}) not seen")
            acts = [e for e in self.events(i0, "ACT", bank_p, row_r)
                    if rd[0]["t"] < e["t"] <= wr["t"]]
            self.logger.info("phase 3 trial %d: Q RD seen at %s, RD of the read at %d ap %d, "
                             "WR of the write at %d, ACT of the row before it %s", k,
                             q_rd["t"] if q_rd else None, rd[0]["t"], rd[0]["ap"], wr["t"],
                             [e["t"] for e in acts])
            if wr["t"] < rd[0]["t"]:
                continue
            n_checked += 1
            if rd[0]["ap"] or acts:
                raise FlTestFailure(f"phase 3 trial {k}: read of open row {row_r:#x} of bank "
                                    f"{bank_p} issued at nCK {rd[0]['t']} with auto-precharge "
                                    f"{rd[0]['ap']} while a write to the same row was queued "
                                    f"(its WR at nCK {wr['t']} needed {len(acts)} new ACT)")
            await self.idle(40)
        if not n_checked:
            raise FlTestFailure("phase 3: every queued write drained before the read; the check "
                                "is void")

    async def stream(self, p, ba, row, stop, axi_id):
        g = self.gen
        base = self.row_base(ba, row)
        span = self.cfg.NBG << (self.cfg.COL_W - 3)
        out = []
        j = p * 2 * STREAM_LINES
        while not stop[0]:
            a = base + (j % span) * self.cfg.LINE_BYTES
            j += STREAM_LINES
            b = g.read(p, a, STREAM_LINES * self.cfg.LINE_BYTES, axi_id=axi_id)
            out.append(b)
            await FlSeqBursts("s", [b]).start(self.env.agents[p].seqr)
            while len([o for o in out if not o.done.is_set()]) >= STREAM_OUT:
                await [o for o in out if not o.done.is_set()][0].done.wait()
            out = [o for o in out if not o.done.is_set()]
        for o in out:
            await o.done.wait()

    async def phase_aged_miss(self):
        cfg = self.cfg
        tm = self.tb.timing
        bank = (0, 1 % cfg.NBG, 2 % cfg.NBA)
        row_hit, row_miss = 0x300, 0x301
        mp = cfg.NUM_PORTS - 1
        slot = cyc(tm["CCD_L"]) + 1
        bound = (IDLE_PATH + cfg.NUM_PORTS * slot + 17 * AGE_LIMIT
                 + cyc(tm["RTP"]) + cyc(tm["RP"]) + cyc(tm["RCD"]) + 3 * PIPE + SLACK)
        i0 = len(self.cmds)
        stop = [False]
        tasks = [cocotb.start_soon(self.stream(p, bank[2], row_hit, stop, 8 + p))
                 for p in range(mp)]
        await self.idle(200)
        c0 = self.now_cycles()
        b = self.gen.read(mp, self.addr(bank, row_miss, 5), cfg.LINE_BYTES, axi_id=15)
        await self.run_bursts([b], wait=False)
        await self.idle(20)
        pop = self.pop_after(mp, c0)
        while self.now_cycles() < pop + bound + 300:
            await self.idle(50)
        stop[0] = True
        await self.wait_bursts([b])
        for t in tasks:
            await t
        rd_m = self.events(i0, "RD", bank, row_miss)
        if len(rd_m) != 1:
            raise FlTestFailure(f"phase 4: {len(rd_m)} RD of the miss row {row_miss:#x}")
        t_m = rd_m[0]["t"]
        pre = [e for e in self.events(i0, "PRE", bank) if e["t"] <= t_m]
        hits = [e["t"] for e in self.events(i0, "RD", bank, row_hit)]
        before = [t for t in hits if pop * 4 <= t < t_m]
        lat = t_m // 4 - pop
        self.logger.info("phase 4: aged miss AR pop %d, PRE +%s, RD +%d (bound %d, aged no "
                         "earlier than %d); %d hits to the stream row in between; %d hits in "
                         "all, last at +%d", pop, pre[-1]["t"] // 4 - pop if pre else "-", lat,
                         bound, 16 * AGE_LIMIT, len(before), len(hits),
                         hits[-1] // 4 - pop if hits else 0)
        if not hits or hits[-1] // 4 <= pop + bound:
            raise FlTestFailure(f"phase 4: the hit stream ended before the bound ({bound} "
                                f"cycles after the miss): the check is void")
        if lat > bound:
            raise FlTestFailure(f"phase 4: row miss to a bank with row hits queued took {lat} "
                                f"cycles from AR pop to RD, bound {bound} (aged after 17 steps "
                                f"of {AGE_LIMIT} cycles, then a priority miss gets its PRE)")

    async def body(self):
        cfg = self.cfg
        self.amap = FlAddrMap(cfg, *rm.map_reset(cfg))
        self.cmds = []
        self.dev.listeners.append(self.cmds.append)
        self.pops = {p: [] for p in range(cfg.NUM_PORTS)}
        for p in range(cfg.NUM_PORTS):
            cocotb.start_soon(self.ar_probe(p))
        await self.phase_idle_miss()
        await self.phase_ap_groups()
        await self.phase_ap_write_queued()
        await self.phase_aged_miss()
