"""Pacing of the background scrubber (ECC unit page, "Background scrubber"; register map, SCRUB
and "Scrub interval", CTRL.scrub_en; power manager unit page, "Q-channel" and its "Maintenance
hold" paragraph; integration guide, "Resets"). No AXI traffic, so every read request of the
maintenance requester is the scrubber's; refresh and ZQ as by default, CTRL.cg_en at its reset
value 0 except in the last quiesce. Observed at the scrubber's instance (dut.u_ddrc.u_req.u_scrub):
its read request at the arbiter (rd_req_valid, rd_req_ready), its line return (rsp_valid: the
scrubber takes each line at rsp_valid, port arbiter unit page, "Read admission"), its write-back
request (wr_req_valid) and its synchronized core reset (rst), each sampled once per core cycle
at the falling edge of core_clk and numbered by tb_cycle. A read is offered in the first cycle
its rd_req_valid is high (after a cycle with it low or with a grant), granted in the cycle with
rd_req_valid and rd_req_ready high, and done in the cycle of its rsp_valid.

Driven: CTRL.scrub_en and SCRUB.interval 16 written at bring-up, then SCRUB.interval 100, 300
and 100 again, each written over APB right after a grant (the register file sits in the core
domain: the value is in place when the APB write completes, register map introduction); then
three controller quiesces at SCRUB.interval 100: QREQn low until QACCEPTn low, held HOLD cycles,
QREQn high until QACCEPTn high.

Expected:
1. The core reset ends in the first cycle with the scrubber's rst low (E), started by the
   second core_clk rising edge after core_rst_n rises, or the third (integration guide,
   "Resets": two edges plus up to one of sampling; checked). maint_hold is high
   from the core reset until the controller channel first reaches RUN and falls in E + 1; the
   interval in force is the reset value 4,096 (the write of bring-up reaches the timer only at
   its next reload), so the first read is offered in exactly cycle E + 4,098 (ECC unit page),
   provided the CTRL write that sets scrub_en completed before (checked).
2. One read at a time: no read is offered before the previous one is done. Each read is offered
   SCRUB.interval + 2 cycles after the previous grant (register map, SCRUB; ECC page), or once
   the previous read is done if that is later: such a gap must be longer, with the read offered
   1 to DONE_SLACK cycles after the previous read's rsp_valid; it is counted as excluded
   (a refresh or other maintenance made the round trip longer than the interval; the DRAM
   commands of its round trip are logged). At 100 and 300, GAPS gaps each, after the first
   grant that follows the write; at most a third of them excluded. At 16 (shorter than a round
   trip) every gap is of the second kind or 18, none shorter.
3. A SCRUB.interval written after a grant (timer already loaded) takes effect at the next
   reload: the gap after that grant is the old interval + 2, the one after it the new one + 2
   (100 to 300 and 300 to 100). A pair with an excluded gap is drawn again (up to 3 times).
4. Quiesce (QREQn falls in cycle F, three placements: 50 cycles after a grant with the read
   done, 3 cycles after a grant with it in flight, and again 50 cycles after a grant with
   CTRL.cg_en 1): from F + SYNC_ALLOW + 1 (QREQn's synchronizer, the REQUEST state and the
   maint_hold register) no read is offered until the hold falls, and the first read after it
   is offered SCRUB.interval + 1 cycles after the hold falls. The hold's fall is not on a pin,
   and the documents do not pin it to one cycle against QACCEPTn: maint_hold is high until the
   wake is done (back in RUN), and the Q-channel table has QACCEPTn rising in EXIT as the
   channel goes back to RUN (power manager page, "Q-channel", "Maintenance hold"). So with Q the
   first cycle with QACCEPTn high, the hold is taken to fall in Q - 1, Q or Q + 1 and the first
   read after the wake must be offered in the window Q + interval .. Q + interval + 2, none
   offered between F + SYNC_ALLOW + 1 and that window. At the reset (check 1) the page pairs
   the channel's reaching RUN with QACCEPTn rising, which reads as the hold falling in Q; the
   figure logged is the first read's offset from Q.
No write-back is expected (nothing is written, the device model's initial lines are
codewords); one fails the test. Figures: the log and fl_metrics.txt (scrub_*)."""

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from cocotb.utils import get_sim_time

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.model import fl_regmap as rm

RESET_INTERVAL = 4096        # SCRUB reset value (register map)
FIRST_AFTER_RESET = 4098     # first read after the core reset ends (ECC unit page)
BRINGUP_INTERVAL = 16
INTERVALS = (100, 300)
GAPS = 12                    # gaps measured per interval (at least 10)
DONE_SLACK = 4               # "once that read is done": offered within this many cycles
SYNC_ALLOW = 5               # QREQn pin to maint_hold high: two synchronizer stages, one cycle
                             # of sampling, the REQUEST state and the hold register
HOLD = 400                   # cycles held stopped (QACCEPTn low)
WAKE_CYCLES = 4000           # QREQn high to QACCEPTn high (bound of the Q-channel tests)
Q_TIMEOUT = 4096 + 8         # PWR0.q_timeout reset value plus the synchronizer
MAINT_CMDS = ("REF", "ZQCS", "ZQCL", "MRS", "PREA", "SRE", "SRX", "PDE", "PDX")


@pyuvm.test()
class FlScrubPacingTest(FlBaseTest):
    SEED = 761

    def configure(self, tb):
        tb.ctrl |= rm.CTRL_SCRUB_EN
        tb.regs[rm.SCRUB] = BRINGUP_INTERVAL

    # ------------------------------------------------------------------ figures
    def figure(self, name, value):
        self.logger.info("figure %s = %s", name, value)
        with open("fl_metrics.txt", "a") as f:
            f.write(f"{name} {value}\n")

    # ------------------------------------------------------------------ sampler
    async def system_reset(self, hold_apb_cycles=None):
        self.reads = []          # {"o": offer, "g": grant, "c": done} per read, in order
        self.wbs = []            # cycles of a write-back request rising
        self.errors = []         # order violations seen by the sampler
        self.rst_end = None      # E: first cycle with the scrubber's rst low after the reset
        self.rst_pin_high = None  # first cycle with core_rst_n sampled high after the reset
        self.qacc_rise = []      # cycles QACCEPTn is first seen high
        self.qacc_fall = []
        self.cmds = []
        self.dev.listeners.append(lambda e: self.cmds.append(e))
        self.rst_edges = []      # core_clk rising edges after core_rst_n rises (ps)
        cocotb.start_soon(self.sampler())
        cocotb.start_soon(self.reset_edges())
        await super().system_reset(hold_apb_cycles)

    async def reset_edges(self):
        """Times of core_rst_n rising and of the core_clk rising edges after it."""
        d = self.dut
        await RisingEdge(d.core_rst_n)
        self.rst_pin_rise_t = get_sim_time("ps")
        for _ in range(8):
            await RisingEdge(d.core_clk)
            self.rst_edges.append(get_sim_time("ps"))

    async def sampler(self):
        d = self.dut
        s = d.u_ddrc.u_req.u_scrub
        prev_v = prev_g = prev_wb = 0
        prev_rst = prev_pin = prev_qa = None
        seen_rst = False
        while True:
            await FallingEdge(d.core_clk)
            c = int(d.tb_cycle.value)
            rst = int(s.rst.value)
            pin = int(d.core_rst_n.value)
            qa = int(d.qaccept_n.value)
            v = int(s.rd_req_valid.value)
            g = v and int(s.rd_req_ready.value)
            rsp = int(s.rsp_valid.value)
            wb = int(s.wr_req_valid.value)
            if rst:
                seen_rst = True
            if seen_rst and prev_pin == 0 and pin and self.rst_pin_high is None:
                self.rst_pin_high = c
            if self.rst_pin_high is not None and prev_rst == 1 and not rst \
                    and self.rst_end is None:
                self.rst_end = c
                self.rst_end_t = get_sim_time("ps")
            if prev_qa is not None and qa != prev_qa and self.rst_end is not None:
                (self.qacc_rise if qa else self.qacc_fall).append(c)
            prev_rst, prev_pin, prev_qa = rst, pin, qa
            if rst or self.rst_end is None:
                # Before the system reset the state is random; in reset nothing is offered.
                prev_v = prev_g = prev_wb = 0
                continue
            if rsp:
                r = self.reads[-1] if self.reads else None
                if r is None or "g" not in r or "c" in r:
                    self.errors.append(f"scrubber line return (rsp_valid) in cycle {c} with no "
                                       f"read of it outstanding")
                else:
                    r["c"] = c
            if v and (not prev_v or prev_g):
                if self.reads and "c" not in self.reads[-1]:
                    self.errors.append(f"read offered in cycle {c} while the read granted in "
                                       f"cycle {self.reads[-1].get('g')} is not done (one read "
                                       f"at a time)")
                self.reads.append({"o": c})
            if g:
                self.reads[-1]["g"] = c
            if wb and not prev_wb:
                self.wbs.append(c)
            prev_v, prev_g, prev_wb = v, g, wb

    def check_sampler(self):
        if self.errors:
            raise FlTestFailure(f"scrubber request order: {self.errors[0]} "
                                f"({len(self.errors)} violations)")
        if self.wbs:
            raise FlTestFailure(f"scrubber write-back requested in cycle {self.wbs[0]} with no "
                                f"line written and no error injected")

    # ------------------------------------------------------------------ bring-up
    async def bring_up(self, start=True):
        """The base bring-up, with the cycles of the CTRL write (scrub_en) recorded."""
        await super().bring_up(start=False)
        self.ctrl_wr = (self.now_cycles(), None)
        await self.apb.write(rm.CTRL, self.tb.ctrl | rm.CTRL_INIT_START)
        self.ctrl_wr = (self.ctrl_wr[0], self.now_cycles())
        await self.wait_init_done()

    # ------------------------------------------------------------------ waits
    async def wait_until(self, fn, cycles, what):
        for _ in range(cycles):
            if fn():
                return
            await FallingEdge(self.dut.core_clk)
        self.check_sampler()
        raise FlTestFailure(f"{what} not seen within {cycles} core cycles (cycle "
                            f"{self.now_cycles()}; last reads {self.reads[-3:]})")

    async def next_grant(self, bound):
        """Waits for the next grant; returns the index of its read (resumes in the grant's
        cycle, after its falling edge)."""
        n = sum(1 for r in self.reads if "g" in r)
        await self.wait_until(lambda: sum(1 for r in self.reads if "g" in r) > n, bound,
                              "scrub read grant")
        return max(k for k, r in enumerate(self.reads) if "g" in r)

    async def first_grant_after(self, c0, c1):
        """Index of the first read granted after the write of cycles c0..c1 completed: the
        first whose grant reloads the timer with the written value."""
        await self.wait_until(lambda: any(r.get("g", -1) > c1 for r in self.reads), 4000,
                              "scrub read grant after the SCRUB write")
        return next(k for k, r in enumerate(self.reads) if r.get("g", -1) > c1)

    def gap_done(self, k):
        return len(self.reads) > k + 1

    async def write_interval(self, v):
        c0 = self.now_cycles()
        await self.apb.write(rm.SCRUB, v)
        c1 = self.now_cycles()
        self.logger.info("SCRUB.interval %d written over APB in cycles %d..%d", v, c0, c1)
        return c0, c1

    # ------------------------------------------------------------------ gap judgement
    def judge(self, k, interval):
        """Gap from read k's grant to read k + 1's offer. Returns ("exact", gap) or
        ("done", gap) for a read offered after the previous read was done; fails otherwise."""
        r, nxt = self.reads[k], self.reads[k + 1]
        g, o = r["g"], nxt["o"]
        c = r.get("c")
        gap = o - g
        exp = interval + 2
        if gap == exp:
            return "exact", gap
        if c is not None and gap > exp and 1 <= o - c <= DONE_SLACK:
            return "done", gap
        rt = f"done in cycle {c} (round trip {c - g})" if c is not None else "not done"
        raise FlTestFailure(f"SCRUB.interval {interval}: read granted in cycle {g}, {rt}; next "
                            f"read offered in cycle {o}: gap {gap}, expected {exp} (interval + "
                            f"2 after the grant, register map SCRUB) or, when the read is done "
                            f"later, 1..{DONE_SLACK} cycles after it is done")

    def maint_in(self, c0, c1):
        return [(e["cmd"], e.get("rank"), e["t"] >> 2) for e in self.cmds
                if e["cmd"] in MAINT_CMDS and c0 <= (e["t"] >> 2) <= c1]

    async def measure(self, interval, k0, n, tag):
        """n gaps from read k0's grant on, all at `interval`."""
        bound = n * (interval + 2000)
        await self.wait_until(lambda: self.gap_done(k0 + n - 1) and "g" in self.reads[k0],
                              bound, f"{n} scrub reads at SCRUB.interval {interval}")
        self.check_sampler()
        exact, done = [], []
        for k in range(k0, k0 + n):
            kind, gap = self.judge(k, interval)
            r = self.reads[k]
            if kind == "exact":
                exact.append(gap)
            else:
                done.append((gap, r["c"] - r["g"], self.reads[k + 1]["o"] - r["c"],
                             self.maint_in(r["g"], r["c"])))
        gaps = [self.reads[k + 1]["o"] - self.reads[k]["g"] for k in range(k0, k0 + n)]
        rts = [self.reads[k]["c"] - self.reads[k]["g"] for k in range(k0, k0 + n)]
        self.logger.info("SCRUB.interval %d: %d gaps grant to next offer %s; round trips (grant "
                         "to rsp_valid) %s; %d of interval + 2, %d offered after a long round "
                         "trip (gap, round trip, done to offer, maintenance commands): %s",
                         interval, n, gaps, rts, len(exact), len(done), done)
        self.figure(f"scrub_{tag}_gaps", n)
        self.figure(f"scrub_{tag}_gap", exact[0] if exact else "none")
        self.figure(f"scrub_{tag}_gaps_excluded", len(done))
        self.figure(f"scrub_{tag}_round_trip_max", max(rts))
        if done:
            self.figure(f"scrub_{tag}_done_to_offer_max", max(x[2] for x in done))
        return exact, done

    # ------------------------------------------------------------------ check 1
    async def check_reset(self):
        await self.wait_until(lambda: len(self.reads) >= 1, FIRST_AFTER_RESET + 4000,
                              "first scrub read after the core reset")
        self.check_sampler()
        e = self.rst_end
        o1 = self.reads[0]["o"]
        q = next((c for c in self.qacc_rise if c >= e), None)
        c0, c1 = self.ctrl_wr
        self.logger.info("core reset: core_rst_n first sampled high in cycle %s, scrubber's rst "
                         "low from cycle %d (E), QACCEPTn high from %s; CTRL write (scrub_en) "
                         "in cycles %d..%d; first scrub read offered in cycle %d (E + %d), "
                         "granted %s", self.rst_pin_high, e, q, c0, c1, o1, o1 - e,
                         self.reads[0].get("g"))
        # core_clk rising edges after the pin rises, up to the one that starts cycle E.
        edges = sum(1 for t in self.rst_edges if self.rst_pin_rise_t < t < self.rst_end_t)
        self.figure("scrub_reset_end_edges_after_pin", edges)
        self.figure("scrub_reset_qaccept_high_after_end", q - e if q is not None else "none")
        self.figure("scrub_first_read_after_reset_end", o1 - e)
        if not 2 <= edges <= 3:
            raise FlTestFailure(f"the scrubber's rst fell at the {edges}th core_clk edge after "
                                f"core_rst_n rose (cycle {e}); the integration guide, "
                                f"\"Resets\": the core reset ends two edges after it rises, "
                                f"plus up to one of sampling")
        if c1 >= e + FIRST_AFTER_RESET:
            raise FlTestFailure(f"the CTRL write that sets scrub_en completed in cycle {c1}, not "
                                f"before E + {FIRST_AFTER_RESET} = {e + FIRST_AFTER_RESET}: check "
                                f"1 needs the reset interval to decide")
        if o1 - e != FIRST_AFTER_RESET:
            raise FlTestFailure(f"first scrub read after the core reset offered in cycle {o1}, "
                                f"{o1 - e} cycles after the reset ended (scrubber's rst low from "
                                f"cycle {e}); expected {FIRST_AFTER_RESET} (ECC unit page: the "
                                f"reset interval {RESET_INTERVAL} is in force)")

    # ------------------------------------------------------------------ check 3
    async def change(self, old, new):
        """After a grant at `old`, write `new`: gap old + 2, then new + 2."""
        for attempt in range(3):
            k = await self.next_grant(old + 2000)
            g = self.reads[k]["g"]
            c0, c1 = await self.write_interval(new)
            if c1 >= g + old + 2:
                raise FlTestFailure(f"SCRUB.interval {new} write completed in cycle {c1}, not "
                                    f"before the next read is due (grant {g} + {old + 2})")
            await self.wait_until(lambda: self.gap_done(k + 1), 3 * (old + new) + 4000,
                                  f"two scrub reads after the write of SCRUB.interval {new}")
            self.check_sampler()
            g1 = self.reads[k + 1]["g"] if "g" in self.reads[k + 1] else None
            if g1 is not None and g1 <= c1:
                raise FlTestFailure(f"the read after the write was granted in cycle {g1}, before "
                                    f"the write completed ({c1})")
            r0 = self.reads[k + 1]["o"] - g
            r1 = self.reads[k + 2]["o"] - g1
            self.logger.info("SCRUB.interval %d -> %d written in cycles %d..%d after the grant "
                             "of cycle %d: next gap %d (expected %d), the one after %d "
                             "(expected %d)", old, new, c0, c1, g, r0, old + 2, r1, new + 2)
            try:
                kind0, _ = self.judge(k, old)
            except FlTestFailure as ex:
                raise FlTestFailure(f"SCRUB.interval {old} -> {new} written in cycle {c0}..{c1} "
                                    f"after the grant of cycle {g} (timer loaded): the gap after "
                                    f"it must use the old interval: {ex}") from None
            try:
                kind1, _ = self.judge(k + 1, new)
            except FlTestFailure as ex:
                raise FlTestFailure(f"SCRUB.interval {old} -> {new} written in cycle {c0}..{c1}: "
                                    f"the second gap after the write must use the new interval "
                                    f"(it takes effect when the timer next reloads): "
                                    f"{ex}") from None
            if kind0 == "exact" and kind1 == "exact":
                self.figure(f"scrub_change_{old}_{new}_first_gap", r0)
                self.figure(f"scrub_change_{old}_{new}_second_gap", r1)
                return k + 1
            # Drawn again from the old interval, loaded at a grant after its write.
            self.logger.info("interval change %d -> %d: a gap lengthened by its read's round "
                             "trip, drawn again", old, new)
            await self.first_grant_after(*await self.write_interval(old))
        raise FlTestFailure(f"SCRUB.interval {old} -> {new}: no pair of gaps free of a long "
                            f"round trip in 3 attempts")

    # ------------------------------------------------------------------ check 4
    async def quiesce(self, n, interval, offset, cg):
        d = self.dut
        what = f"quiesce {n} (SCRUB.interval {interval}, QREQn {offset} cycles after a grant, " \
               f"CTRL.cg_en {cg})"
        k = await self.next_grant(interval + 2000)
        g = self.reads[k]["g"]
        while self.now_cycles() < g + offset:
            await FallingEdge(d.core_clk)
        f = self.now_cycles()
        n_reads = len(self.reads)
        d.qreq_n.value = 0
        for _ in range(Q_TIMEOUT):
            await FallingEdge(d.core_clk)
            if int(d.qdeny.value):
                raise FlTestFailure(f"{what}: QDENY in cycle {self.now_cycles()} with no AXI "
                                    f"transaction outstanding")
            if not int(d.qaccept_n.value):
                break
        else:
            raise FlTestFailure(f"{what}: QACCEPTn not low within {Q_TIMEOUT} cycles")
        acc = self.now_cycles()
        await ClockCycles(d.core_clk, HOLD)
        await FallingEdge(d.core_clk)
        w = self.now_cycles()
        d.qreq_n.value = 1
        await self.wait_until(lambda: int(d.qaccept_n.value), WAKE_CYCLES,
                              f"{what}: QACCEPTn high after QREQn high")
        q = self.now_cycles()
        if int(d.qdeny.value):
            raise FlTestFailure(f"{what}: QDENY high after the wake")
        await self.wait_until(lambda: any(r["o"] >= q for r in self.reads[n_reads:]),
                              interval + 2000, f"{what}: first scrub read after the wake")
        self.check_sampler()
        new = self.reads[n_reads:]
        early = [r["o"] for r in new if f + SYNC_ALLOW < r["o"] < q + interval]
        first = next(r["o"] for r in new if r["o"] >= q)
        allowed = [r["o"] for r in new if r["o"] <= f + SYNC_ALLOW]
        self.logger.info("%s: QREQn low from cycle %d, QACCEPTn low %d, QREQn high %d, "
                         "QACCEPTn high %d (Q); read %d done %s; reads offered meanwhile %s; "
                         "first read after the wake offered %d (Q + %d)", what, f, acc, w, q,
                         g, self.reads[k].get("c"), [r["o"] for r in new if r["o"] < first],
                         first, first - q)
        self.figure(f"scrub_quiesce{n}_drain", acc - f)
        self.figure(f"scrub_quiesce{n}_wake", q - w)
        self.figure(f"scrub_quiesce{n}_first_read_after_qaccept", first - q)
        if early:
            raise FlTestFailure(f"{what}: scrub read offered in cycle {early[0]}, between the "
                                f"request (QREQn low from cycle {f}, hold up by cycle "
                                f"{f + SYNC_ALLOW}) and the earliest end of the hold's "
                                f"interval (QACCEPTn high in {q}: hold low from {q - 1} at the "
                                f"earliest, read due from {q + interval})")
        if allowed:
            self.logger.info("%s: read offered within the synchronizer allowance: %s", what,
                             allowed)
        if not q + interval <= first <= q + interval + 2:
            raise FlTestFailure(f"{what}: first scrub read after the wake offered in cycle "
                                f"{first}, Q + {first - q} (QACCEPTn high from cycle Q = {q}); "
                                f"expected interval + 1 after the hold falls, the hold falling "
                                f"in Q - 1 .. Q + 1: Q + {interval} .. Q + {interval + 2}")

    # ------------------------------------------------------------------ body
    async def body(self):
        await self.check_reset()
        # Interval 16 from the first reload (the first grant): every read waits for the one
        # before (a round trip is longer than 18 cycles).
        k0 = next(k for k, r in enumerate(self.reads) if "g" in r)
        await self.measure(BRINGUP_INTERVAL, k0, 10, f"i{BRINGUP_INTERVAL}")
        # Interval 100: the write lands after a grant; from the next grant on, 100 is loaded.
        await self.next_grant(4000)
        k = await self.first_grant_after(*await self.write_interval(INTERVALS[0]))
        exact, done = await self.measure(INTERVALS[0], k, GAPS, f"i{INTERVALS[0]}")
        self.limit_excluded(INTERVALS[0], exact, done)
        # Check 3, 100 -> 300; then the gaps at 300 from the first one at 300.
        k = await self.change(INTERVALS[0], INTERVALS[1])
        exact, done = await self.measure(INTERVALS[1], k, GAPS, f"i{INTERVALS[1]}")
        self.limit_excluded(INTERVALS[1], exact, done)
        await self.change(INTERVALS[1], INTERVALS[0])
        # Check 4.
        await self.quiesce(1, INTERVALS[0], 50, 0)
        await self.quiesce(2, INTERVALS[0], 3, 0)
        await self.apb.write(rm.CTRL, self.tb.ctrl | rm.CTRL_CG_EN)
        await self.quiesce(3, INTERVALS[0], 50, 1)
        await self.apb.write(rm.CTRL, self.tb.ctrl)
        await self.next_grant(4000)
        self.check_sampler()
        self.figure("scrub_reads", len(self.reads))

    def limit_excluded(self, interval, exact, done):
        n = len(exact) + len(done)
        if 3 * len(done) > n:
            raise FlTestFailure(f"SCRUB.interval {interval}: {len(done)} of {n} gaps lengthened "
                                f"by the previous read's round trip (more than a third): "
                                f"{done}")
