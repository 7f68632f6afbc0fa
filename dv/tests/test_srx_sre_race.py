"""A self-refresh exit followed at once by a new entry decision: the automatic self-refresh
idle count reaching PWR1.sr_idle in the first cycle the rank is back in its active state after
an SRX, swept so that the coincidence comes deterministically (JESD79-4 "Self-Refresh
Operation": after an exit at least one extra REF is issued to the device before it is put back
into self-refresh; refresh unit page, rules 2 to 4: the extra REF and the ZQCS owed after the
exit come before the next entry; power manager unit page, "Rank low-power states" and
"Q-channel" rule 4).

No AXI traffic, CTRL.sr_en on. Per rank the idle counter counts cycles without activity and
restarts at activity (work queued) and at a wake demand, the exit of a controller quiesce,
which also takes every rank out of self-refresh (power manager unit page, "Q-channel" rule 4,
"Rank low-power states"); a self-refresh exit is neither, and the refresh and ZQ maintenance
delays an entry without restarting the count. The rank enters self-refresh once the count
reaches PWR1.sr_idle, and leaves it when its request drops. So the exit that races the count
must not be a quiesce's wake (its wake demand restarts the count through the exit), and the
count must not have restarted at the exit. Each iteration, for every k of SWEEP:

1. a controller quiesce (accepted at once, nothing outstanding), then, while stopped,
   PWR1.sr_idle = T_CLR + k and CTRL.sw_sr_req set;
2. QREQn rises in cycle w (a fixed phase of the APB clock): the wake demand restarts the count
   and takes the ranks out; CTRL.sw_sr_req puts them back into self-refresh (the extra REF and
   the ZQCS first) before w + T_CLR;
3. in cycle w + T_CLR a CTRL write clears sw_sr_req: where the count (restarted no earlier than
   w) is still below sr_idle the request drops and the ranks leave self-refresh (SRX), while
   the count runs on to sr_idle; where it is already there a rank stays in self-refresh.

The count restarts in the cycles from w to the end of the wake (L cycles, until QACCEPTn is
high again), and a rank's first active cycle comes at most PIPE cycles before its SRX reaches
the DFI, e cycles after the CTRL write. So the count reaches sr_idle in that cycle for a k
between e - L - PIPE and e; the test measures e and L per rank and requires the sweep to span
that range with SPAN_ABOVE more values above it, and to start below it (some k with the rank
staying in self-refresh). The entry is due from sr_idle idle cycles on, so from the first k at
which the rank leaves up to the k whose count reaches sr_idle exactly in the first active
cycle, the entry is due in that cycle: the race window, a few values of k. A one-cycle sweep
step covers every cycle of the range, since w, and so the write, sits at a fixed APB clock
phase.

Checked: the device model (no SRE with no REF since the SRX, every timing, refresh deadlines);
from the device model's command record, per rank, at least one REF between every SRX and the
next SRE, over the whole run; every rank that left self-refresh back in it within SRE_WAIT
cycles; and every iteration whose k is at most SPAN_ABOVE past the range ended in an SRE right
after the exit's maintenance (within near() cycles of the SRX): SPAN_ABOVE is below tXS, so
for those the count reached sr_idle before the first REF or ZQCS could issue, and the entry
waits only for what refresh rule 2 names (a rank woken is back in self-refresh about sr_idle
cycles after, plus its maintenance). The number of such exits is the test's figure (it fails
when there are none). Then random traffic with the reference model's data."""

import pyuvm
from cocotb.triggers import ClockCycles

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.env.fl_ctrl_helpers import random_traffic
from dv.env.fl_qch_util import all_sr, bit, until
from dv.model import fl_regmap as rm

NCK = 4                    # DRAM clocks per core cycle (1:4)
SWEEP = range(-10, 93)     # k: PWR1.sr_idle = T_CLR + k
T_CLR = 560                # core cycles from QREQn rising to the sw_sr_req clear
APB_RATIO = 4              # core cycles per APB clock cycle (10 ns against 2.5 ns)
SPAN_ABOVE = 60            # sweep values above the range of the coincidence, at least
PIPE = 8                   # cycles of the SRX from its decision to the DFI, at most
EXIT_WAIT = 400            # core cycles from the trigger to the SRX of every rank
SRE_WAIT = 3000            # core cycles from an SRX to the rank's next SRE
QACCEPT_WAIT = 2000        # core cycles to QACCEPTn low (ranks already in self-refresh)
NEAR_SLACK = 60            # core cycles beyond the maintenance for the SRE to count as at once


@pyuvm.test()
class FlSrxSreRaceTest(FlBaseTest):
    SEED = 781

    def configure(self, tb):
        tb.ctrl |= rm.CTRL_SR_EN
        tb.stall = 0.0

    def on_cmd(self, e):
        if e["cmd"] not in ("REF", "ZQCS", "SRE", "SRX"):
            return
        r = e["rank"]
        self.events.append((e["t"], r, e["cmd"]))
        # JESD79-4 "Self-Refresh Operation": at least one REF between an SRX and the next SRE.
        if e["cmd"] == "SRX":
            self.refs_since_srx[r] = 0
        elif e["cmd"] == "REF" and self.refs_since_srx[r] is not None:
            self.refs_since_srx[r] += 1
        elif e["cmd"] == "SRE" and self.refs_since_srx[r] == 0:
            self.no_ref.append((e["t"] // NCK, r, self.where))

    def cyc(self, name):
        return -(-self.tb.timing[name] // NCK)

    def near(self):
        """Core cycles from an SRX to the SRE when the entry decision is made by the rank's
        first active cycles: tXS before the first REF or ZQCS, the extra REF (tRFC), the ZQCS
        after the exit (tZQCS), and one more tRFC for a REF forced at the postponement limit
        (it pays an owed refresh and leaves the extra one open: refresh unit page, rule 3),
        plus the scheduler's and the SRE's own cycles."""
        return self.cyc("XS") + 2 * self.cyc("RFC") + self.cyc("ZQCS") + NEAR_SLACK

    def rank_cmds(self, r, n0, cmd):
        return [t // NCK for t, rk, c in self.events[n0:] if rk == r and c == cmd]

    async def round_trip(self, k, v, n0, c0, wake):
        """After the CTRL write in core cycle c0: every rank's SRX, then its SRE; the record of
        the iteration per rank. A rank may stay in self-refresh (its count at sr_idle already):
        recorded, as long as it stays in self-refresh."""
        ranks = range(self.cfg.NUM_RANKS)
        what = self.where
        for _ in range(EXIT_WAIT):
            if all(self.rank_cmds(r, n0, "SRX") for r in ranks):
                break
            await ClockCycles(self.dut.core_clk, 1)
        out = [r for r in ranks if self.rank_cmds(r, n0, "SRX")]
        if len(out) < len(ranks):
            stay = [r for r in ranks if r not in out]
            if any(self.dev.ranks[r].state != "self-refresh" for r in stay):
                raise FlTestFailure(f"{what}: no SRX of rank(s) {stay} within {EXIT_WAIT} "
                                    f"cycles, not in self-refresh either (ranks "
                                    f"{[rk.state for rk in self.dev.ranks]})")
            self.stayed.append((k, stay))
        srx = {r: self.rank_cmds(r, n0, "SRX")[0] for r in out}
        await until(self, lambda: all(self.rank_cmds(r, n0, "SRE") for r in out)
                    and all_sr(self), SRE_WAIT, f"{what}: every rank back in self-refresh")
        for r in out:
            sre = self.rank_cmds(r, n0, "SRE")[0]
            refs = [t - srx[r] for t in self.rank_cmds(r, n0, "REF") if srx[r] < t < sre]
            zq = [t - srx[r] for t in self.rank_cmds(r, n0, "ZQCS") if srx[r] < t < sre]
            self.rows.append({"k": k, "v": v, "rank": r, "e": srx[r] - c0, "wake": wake,
                              "sre": sre - srx[r], "refs": refs, "zq": zq})

    async def aligned(self):
        """Waits for a core cycle at a fixed phase of the APB clock (both start at time 0, four
        core cycles per APB cycle), so that a register write started a fixed number of cycles
        later takes effect at a fixed cycle in every iteration."""
        while self.now_cycles() % APB_RATIO:
            await ClockCycles(self.dut.core_clk, 1)

    async def quiesce(self, what):
        d = self.dut
        d.qreq_n.value = 0
        await until(self, lambda: not bit(d.qaccept_n) or bit(d.qdeny), QACCEPT_WAIT,
                    f"{what}: QACCEPTn low")
        if bit(d.qdeny) or not all_sr(self):
            raise FlTestFailure(f"{what}: quiesce with nothing outstanding answered with QDENY "
                                f"{bit(d.qdeny)}, ranks {[rk.state for rk in self.dev.ranks]}")

    async def wake(self, what):
        """QREQn high at a fixed APB phase; returns (cycle w, the cycles until QACCEPTn is
        high again) once the wake is done."""
        d = self.dut
        await self.aligned()
        d.qreq_n.value = 1
        w = self.now_cycles()
        await until(self, lambda: bit(d.qaccept_n), QACCEPT_WAIT, f"{what}: QACCEPTn high")
        return w, self.now_cycles() - w

    async def sweep(self):
        d = self.dut
        apb = self.apb
        base = self.tb.ctrl & ~(rm.CTRL_SW_SR_REQ | rm.CTRL_PD_EN)
        nr = self.cfg.NUM_RANKS
        for k in SWEEP:
            v = T_CLR + k
            what = self.where = f"sr_idle {v} (k {k})"
            await self.quiesce(what)
            await apb.write(rm.PWR1, v)
            await apb.write(rm.CTRL, base | rm.CTRL_SW_SR_REQ)
            n_wake = len(self.events)
            w, wk = await self.wake(what)
            # Back in self-refresh by CTRL.sw_sr_req after the wake's exit and maintenance.
            await until(self, lambda: all(self.rank_cmds(r, n_wake, "SRE") for r in range(nr))
                        and all_sr(self), T_CLR - wk - APB_RATIO,
                        f"{what}: every rank back in self-refresh by CTRL.sw_sr_req within "
                        f"{T_CLR} cycles of QREQn rising")
            await ClockCycles(d.core_clk, w + T_CLR - self.now_cycles())
            n0 = len(self.events)
            c0 = self.now_cycles()
            await apb.write(rm.CTRL, base)
            await self.round_trip(k, v, n0, c0, wk)

    def check(self):
        """Every SRX followed by a REF before the next SRE (whole run); the window reached."""
        fails = []
        for r in range(self.cfg.NUM_RANKS):
            last_srx = None
            refs = 0
            for t, rk, c in sorted(self.events):
                if rk != r:
                    continue
                if c == "SRX":
                    last_srx, refs = t, 0
                elif c == "REF":
                    refs += 1
                elif c == "SRE" and last_srx is not None and not refs:
                    fails.append(f"rank {r}: SRE at nCK {t} with no REF since the SRX at nCK "
                                 f"{last_srx} (JESD79-4 Self-Refresh Operation)")
        if self.no_ref:
            fails.append(f"SRE with no REF since the SRX (core cycle, rank, iteration): "
                         f"{self.no_ref[:4]}")
        near = self.near()
        lines = []
        total = 0
        ks = SWEEP
        for r in range(self.cfg.NUM_RANKS):
            rows = [x for x in self.rows if x["rank"] == r]
            if not rows:
                fails.append(f"rank {r}: no self-refresh exit in the sweep")
                continue
            e_lo, e_hi = min(x["e"] for x in rows), max(x["e"] for x in rows)
            wake = max(x["wake"] for x in rows)
            lo = e_lo - wake - PIPE
            hi = e_hi
            at_once = [x for x in rows if x["sre"] <= near]
            total += len(at_once)
            lines.append(f"rank {r}: SRX {e_lo} to {e_hi} cycles after the CTRL write, wake "
                         f"{wake} cycles: coincidence for k in [{lo}, {hi}], swept [{ks[0]}, "
                         f"{ks[-1]}], first exit at k {min(x['k'] for x in rows)}; "
                         f"{len(at_once)} of {len(rows)} exits followed by the SRE within "
                         f"{near} cycles (SRX to SRE {min(x['sre'] for x in rows)} to "
                         f"{max(x['sre'] for x in rows)}; REFs {min(len(x['refs']) for x in rows)}"
                         f" to {max(len(x['refs']) for x in rows)}, ZQCS "
                         f"{min(len(x['zq']) for x in rows)} to "
                         f"{max(len(x['zq']) for x in rows)} per exit)")
            if not any(r in stay for _, stay in self.stayed):
                fails.append(f"rank {r}: left self-refresh at every k: the sweep did not start "
                             f"below the race window")
            if lo < ks[0] or hi + SPAN_ABOVE > ks[-1]:
                fails.append(f"rank {r}: the coincidence range [{lo}, {hi}] and {SPAN_ABOVE} "
                             f"values above it not inside the sweep [{ks[0]}, {ks[-1]}]")
            if not at_once:
                fails.append(f"rank {r}: no iteration ended in an SRE within {near} cycles of "
                             f"its SRX: the race window was not reached")
            late = [(x["v"], x["sre"]) for x in rows
                    if x["k"] <= hi + SPAN_ABOVE and x["sre"] > near]
            if late:
                fails.append(f"rank {r}: the count at sr_idle within {SPAN_ABOVE} cycles of "
                             f"the exit but the SRE more than {near} cycles after the SRX "
                             f"(sr_idle, SRX to SRE): {late[:6]}")
        if self.stayed:
            lines.append(f"stayed in self-refresh (k, ranks): {self.stayed}")
        for ln in lines:
            self.logger.info("%s", ln)
        with open("fl_metrics.txt", "a") as f:
            f.write(f"srx_sre_at_once {total}\n")
        if fails:
            raise FlTestFailure("; ".join(fails))

    async def body(self):
        self.events = []
        self.rows = []
        self.no_ref = []
        self.stayed = []
        self.where = "bring-up"
        self.refs_since_srx = [None] * self.cfg.NUM_RANKS
        self.dev.listeners.append(self.on_cmd)
        # The device model stops the run at its first violation: name the iteration first.
        violation = self.dev.violation

        def named(msg):
            self.logger.error("in %s", self.where)
            violation(msg)
        self.dev.violation = named
        await self.sweep()
        self.check()
        self.cov.event("self_refresh")
        # Back to work: automatic self-refresh off, traffic with the reference model's data.
        await self.apb.write(rm.CTRL, self.tb.ctrl & ~rm.CTRL_SR_EN)
        await random_traffic(self, 1500, 0x400000)
