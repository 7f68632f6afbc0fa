"""A controller quiesce soon after a self-refresh exit while refreshes are owed below the
postponement limit and the ZQCS owed after the exit is not yet issued (refresh unit page, rules
2, 3, 4, 6 and 9; power manager unit page, "Q-channel" and "Rank low-power states"; scheduler
unit page, "Maintenance"; AMBA Low Power Interface Specification, Q-Channel handshake; JESD79-4
"Refresh Command", "Self-Refresh Operation" and "ZQ Calibration Commands").

REF.postpone_max 8, tREFI 1600 nCK. Each port reads (FIXED bursts of 16 beats: one DRAM read
per beat) and writes the lines of row 0 of a bank of its own (rank p % ranks): a row hit of
every rank stays queued, so an unforced REF finds no idle slot (refresh unit page,
"Placement") and refreshes are postponed. Once REF_STATUS shows OWED_STOP owed for every rank
the traffic stops, and the controller's QREQn falls as soon as it has completed: quiesce 1,
its self-refresh entry with the owed refreshes carried in (rule 2; at most an idle-slot REF
started in the drain pays one, and intervals expire while the open bursts complete). Its
count is read from REF_STATUS while stopped: OWED_MIN to OWED_MAX for every rank (the case's
precondition: refreshes owed, and still below the limit after one more interval awake, so that
no refresh at the limit is due before the next entry). PWR0.q_timeout is then set to Q_TIMEOUT.

QREQn rises (exit 1: the ranks leave self-refresh) and falls again REQ_GAP cycles after QACCEPTn
is high: quiesce 2, within tXS of the SRX, so the extra REF (rule 3) and the ZQCS after the exit
(rule 4) are still to come. REQ_GAP is longer than the round trip of a port's stop acknowledge
(AXI port unit page, "Stop and idle": a new stop is trusted once the old acknowledge has fallen;
a request in the cycle QACCEPTn rises: test_qch_rerequest), so that the drain's port condition
is met at once. Rule 2: what must come before the entry is the extra REF, a ZQCS owed, a refresh
at the limit and a group; the refreshes owed below the limit do not hold it back and no
idle-slot refresh is requested while the entry is. Expected: QACCEPTn low within bound() cycles of
QREQn falling (the rest of tXS, the extra REF's tRFC, tZQCS, the entry and the DFI low-power
handshake; docstring of bound()), with Q_TIMEOUT a little above that bound and below the time of
three tRFC, and no QDENY; between the SRX of exit 1 and the SRE of quiesce 2 exactly one REF and
one ZQCS per rank (from the device model's command record); REF_STATUS in quiesce 2 at least the
count of quiesce 1 (the owed refreshes carried into self-refresh again; at most one more, an
interval that expired while awake). Then exit 2 and an idle time: the carried refreshes are paid
back to back (rule 9; REF_STATUS at most one owed, at least one REF per owed refresh and the
extra one after the SRX), the device model checking every refresh deadline over the awake time
(JESD79-4 "Refresh Command": the postponed count is frozen in self-refresh and the limit holds
across it) and the extra REF after each exit; then random traffic with the reference model's
data."""

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.env.fl_ctrl_helpers import random_traffic
from dv.env.fl_qch_util import all_sr, bit, until
from dv.env.fl_seq_bursts import FlSeqBursts
from dv.model import fl_regmap as rm
from dv.model.fl_addr_map import FlAddrMap
from dv.model.fl_axi_txn import FIXED

NCK = 4                    # DRAM clocks per core cycle (1:4)
REFI = 1600                # nCK: tREFI of 400 core cycles
POSTPONE_MAX = 8
OWED_STOP = 3              # REF_STATUS of every rank at which the traffic stops
OWED_MIN = 2               # owed refreshes of every rank carried into quiesce 1, at least
OWED_MAX = POSTPONE_MAX - 2  # and at most: below the limit after one more interval awake
PENDING_W = 4              # REF_STATUS field width per rank
TRAFFIC_MAX = 40 * 400     # core cycles of traffic at most to reach OWED_STOP
POLL = 40                  # REF_STATUS poll period under the traffic
WINDOW = 4                 # bursts open per port
LINES = 16                 # lines of the port's row its bursts pick from
Q_TIMEOUT_1 = 4000         # PWR0.q_timeout of quiesce 1 (the drain of the traffic)
Q_TIMEOUT = 400            # PWR0.q_timeout of quiesce 2
REQ_GAP = 16               # core cycles from QACCEPTn high (exit 1) to QREQn low (quiesce 2)
MARGIN = 24                # core cycles of margin in the bound
Q_HOLD = 200               # core cycles quiesce 2 is held


@pyuvm.test()
class FlQuiesceZqOwedTest(FlBaseTest):
    SEED = 791

    def configure(self, tb):
        tb.timing["REFI"] = REFI
        tb.postpone = POSTPONE_MAX
        tb.stall = 0.0
        tb.regs[rm.PWR0] = (Q_TIMEOUT_1 << 16) | (rm.PWR0_RESET & 0xFFFF)

    def cyc(self, name):
        return -(-self.tb.timing[name] // NCK)

    def bound(self):
        """Core cycles from QREQn falling to QACCEPTn low for quiesce 2, from the programmed
        timings (power manager unit page, "Q-channel" and "DFI low-power handshake"; scheduler
        unit page, "Maintenance"):
        - QREQn's two-stage synchronizer and the channel's REQUEST register: 3;
        - the drain condition (nothing outstanding) and the self-refresh request: 4;
        - the rest of tXS after the SRX of exit 1 (before QACCEPTn rose): tXS at most;
        - PREA before the maintenance (no row is open after an exit, but the PREA may still be
          issued): tRP;
        - the extra REF and its tRFC, the ZQCS and its tZQCS (rules 3 and 4), in either order;
        - the SRE through the scheduler's stages and the DFI register: 4; with two ranks the
          second rank's commands on the row slot: 2;
        - tCKSRE, counted as ceil(tCKSRE / 4) + 1 cycles from the cycle after the SRE, and the
          DFI register: ceil(tCKSRE / 4) + 2;
        - the PHY's dfi_lp_ack (the testbench PHY model's delay) and QACCEPTn's register: 2;
        - MARGIN."""
        return (3 + 4 + self.cyc("XS") + self.cyc("RP") + self.cyc("RFC") + self.cyc("ZQCS")
                + 4 + 2 * (self.cfg.NUM_RANKS - 1) + self.cyc("CKSRE") + 2
                + self.phy.lp_ack_delay + 2 + MARGIN)

    def on_cmd(self, e):
        if e["cmd"] in ("REF", "ZQCS", "SRE", "SRX"):
            self.events.append((e["t"] // NCK, e["rank"], e["cmd"], e.get("postponed")))

    def cmds(self, r, cmd, t0, t1=None):
        return [x for x in self.events
                if x[1] == r and x[2] == cmd and x[0] >= t0 and (t1 is None or x[0] < t1)]

    def port_lines(self, p):
        cfg = self.cfg
        rank = p % cfg.NUM_RANKS
        bank = (p // cfg.NUM_RANKS) % cfg.NBA
        ncol = min(LINES, 1 << (cfg.COL_W - 3))
        return [self.amap.addr_of(rank, 0, bank, 0, c << 3) for c in range(ncol)]

    async def row_hits(self, p):
        """Row-hit traffic of port p until self.stop: FIXED 16-beat reads (90 %) and whole
        line writes at lines of its row, WINDOW bursts open."""
        g = self.gen
        rnd = self.tb.rnd
        lines = self.port_lines(p)
        lb = self.cfg.LINE_BYTES
        out = []
        k = 0
        while not self.stop:
            addr = rnd.choice(lines)
            if rnd.random() < 0.9:
                b = g.read(p, addr, nbeats=16, axi_id=k % 4, burst=FIXED)
            else:
                b = g.write(p, addr, bytes(rnd.getrandbits(8) for _ in range(lb)),
                            axi_id=k % 4)
            k += 1
            await FlSeqBursts("rowhit", [b]).start(self.env.agents[p].seqr)
            out.append(b)
            self.bursts.append(b)
            while len(out) >= WINDOW and not self.stop:
                await out[0].done.wait()
                out = [o for o in out if not o.done.is_set()]

    async def ref_status(self):
        st = await self.apb.read(rm.REF_STATUS)
        m = (1 << PENDING_W) - 1
        return [(st >> (PENDING_W * r)) & m for r in range(self.cfg.NUM_RANKS)]

    async def build_debt(self):
        """Row-hit traffic until REF_STATUS shows OWED_STOP owed for every rank; returns the
        last reading."""
        self.stop = False
        self.bursts = []
        tasks = [cocotb.start_soon(self.row_hits(p)) for p in range(self.cfg.NUM_PORTS)]
        c0 = self.now_cycles()
        owed = await self.ref_status()
        while min(owed) < OWED_STOP:
            if self.now_cycles() - c0 > TRAFFIC_MAX:
                self.stop = True
                raise FlTestFailure(f"setup: REF_STATUS {owed} after {TRAFFIC_MAX} cycles of "
                                    f"row-hit traffic (wanted {OWED_STOP} owed for every rank)")
            await ClockCycles(self.dut.core_clk, POLL)
            owed = await self.ref_status()
        self.stop = True
        for t in tasks:
            await t
        await self.wait_bursts(self.bursts)
        self.logger.info("traffic stopped after %d cycles, REF_STATUS %s",
                         self.now_cycles() - c0, owed)
        return owed

    async def body(self):
        d = self.dut
        cfg = self.cfg
        nr = cfg.NUM_RANKS
        self.amap = FlAddrMap(cfg, *rm.map_reset(cfg))
        self.events = []
        self.dev.listeners.append(self.on_cmd)
        bound = self.bound()
        three_rfc = self.cyc("XS") + 3 * self.cyc("RFC") + self.cyc("ZQCS")
        if not bound < Q_TIMEOUT < min(three_rfc, 3 * self.cyc("RFC")):
            raise FlTestFailure(f"setup: PWR0.q_timeout {Q_TIMEOUT} not between the bound "
                                f"{bound} and three tRFC ({3 * self.cyc('RFC')})")
        # ---------------------------------------------------------------- refreshes owed
        await self.build_debt()
        # ---------------------------------------------------------------- quiesce 1
        d.qreq_n.value = 0
        await until(self, lambda: not bit(d.qaccept_n) or bit(d.qdeny), Q_TIMEOUT_1 + 200,
                    "quiesce 1: QACCEPTn low")
        if bit(d.qdeny) or not all_sr(self):
            raise FlTestFailure(f"quiesce 1 after the traffic: QDENY {bit(d.qdeny)}, ranks "
                                f"{[rk.state for rk in self.dev.ranks]}")
        owed1 = await self.ref_status()
        self.logger.info("quiesce 1: REF_STATUS %s carried into self-refresh", owed1)
        if min(owed1) < OWED_MIN or max(owed1) > OWED_MAX:
            raise FlTestFailure(f"setup: REF_STATUS {owed1} in quiesce 1, wanted {OWED_MIN} to "
                                f"{OWED_MAX} owed for every rank")
        await self.apb.write(rm.PWR0, (Q_TIMEOUT << 16) | (rm.PWR0_RESET & 0xFFFF))
        await ClockCycles(d.core_clk, 50)
        # ---------------------------------------------------------------- exit 1, quiesce 2
        t_exit = self.now_cycles()
        d.qreq_n.value = 1
        await until(self, lambda: bit(d.qaccept_n), 2000, "exit 1: QACCEPTn high")
        await ClockCycles(d.core_clk, REQ_GAP)
        d.qreq_n.value = 0
        c0 = self.now_cycles()
        srx = [self.cmds(r, "SRX", t_exit) for r in range(nr)]
        if not all(srx):
            raise FlTestFailure(f"exit 1: QACCEPTn high with no SRX of rank(s) "
                                f"{[r for r in range(nr) if not srx[r]]}")
        deny = []

        def done():
            if bit(d.qdeny):
                deny.append(self.now_cycles())
            return deny or not bit(d.qaccept_n)
        await until(self, done, Q_TIMEOUT + 200, "quiesce 2: QACCEPTn low or QDENY")
        c1 = self.now_cycles()
        took = c1 - c0
        t_srx = [s[0][0] for s in srx]
        self.logger.info("quiesce 2: QREQn fell %s cycles after the SRX of exit 1; %s after %d "
                         "cycles (bound %d, PWR0.q_timeout %d, three tRFC %d)",
                         [c0 - t for t in t_srx], "QDENY" if deny else "QACCEPTn low", took,
                         bound, Q_TIMEOUT, 3 * self.cyc("RFC"))
        with open("fl_metrics.txt", "a") as f:
            f.write(f"quiesce2_accept_cycles {took}\nquiesce2_bound {bound}\n")
        fails = []
        if deny:
            fails.append(f"quiesce 2 denied (QDENY in cycle {deny[0] - c0} after QREQn fell; "
                         f"PWR0.q_timeout {Q_TIMEOUT}, bound {bound})")
        elif took > bound:
            fails.append(f"quiesce 2 accepted {took} cycles after QREQn fell, above the bound "
                         f"{bound}")
        if not deny and not all_sr(self):
            fails.append(f"quiesce 2 accepted with ranks {[rk.state for rk in self.dev.ranks]}")
        for r in range(nr):
            sre = self.cmds(r, "SRE", t_srx[r])
            t_sre = sre[0][0] if sre else self.now_cycles()
            refs = self.cmds(r, "REF", t_srx[r], t_sre)
            zq = self.cmds(r, "ZQCS", t_srx[r], t_sre)
            self.logger.info("rank %d: SRX at %d, REF at %s, ZQCS at %s, SRE at %s (cycles "
                             "after the SRX)", r, t_srx[r], [x[0] - t_srx[r] for x in refs],
                             [x[0] - t_srx[r] for x in zq], [x[0] - t_srx[r] for x in sre[:1]])
            if len(refs) != 1 or len(zq) != 1:
                fails.append(f"rank {r}: {len(refs)} REF and {len(zq)} ZQCS between the SRX "
                             f"of exit 1 and the next SRE (one extra REF and one ZQCS: refresh "
                             f"rules 2 to 4)")
        if deny:
            raise FlTestFailure("; ".join(fails))
        owed2 = await self.ref_status()
        self.logger.info("quiesce 2: REF_STATUS %s (quiesce 1: %s)", owed2, owed1)
        for r in range(nr):
            if not owed1[r] <= owed2[r] <= owed1[r] + 1:
                fails.append(f"rank {r}: REF_STATUS {owed2[r]} in quiesce 2 against "
                             f"{owed1[r]} in quiesce 1 (the owed refreshes go into "
                             f"self-refresh, rule 2)")
        if fails:
            raise FlTestFailure("; ".join(fails))
        # ---------------------------------------------------------------- exit 2, pay-back
        await ClockCycles(d.core_clk, Q_HOLD)
        t_exit2 = self.now_cycles()
        d.qreq_n.value = 1
        await until(self, lambda: bit(d.qaccept_n), 2000, "exit 2: QACCEPTn high")
        # Rule 9: back to back while nothing is queued, one per tRFC (after tXS), as further
        # intervals expire.
        tail = self.cyc("XS") + (max(owed2) + 2) * (self.cyc("RFC") + 8) + 2 * (REFI // NCK)
        await ClockCycles(d.core_clk, tail)
        owed3 = await self.ref_status()
        for r in range(nr):
            refs = self.cmds(r, "REF", t_exit2)
            self.logger.info("rank %d after exit 2: %d REF in %d cycles, device model's "
                             "postponed count at each %s; REF_STATUS %d", r, len(refs), tail,
                             [x[3] for x in refs], owed3[r])
            if owed3[r] > 1 or len(refs) < owed2[r] + 1:
                fails.append(f"rank {r}: {len(refs)} REF in the {tail} idle cycles after exit "
                             f"2 with {owed2[r]} owed, REF_STATUS {owed3[r]} after them (the "
                             f"owed refreshes paid back to back in idle time, rule 9)")
        if fails:
            raise FlTestFailure("; ".join(fails))
        self.cov.event("self_refresh")
        await random_traffic(self, 1500, 0x400000)
