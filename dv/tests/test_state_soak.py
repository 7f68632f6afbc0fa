"""Soak of the states the product lives in, mixed: random traffic on every port (FlSeqSoak:
reads, full and partial writes, lines overlapping across ports, several IDs, urgent reads),
checked byte by byte by the reference model, with a schedule drawn from the seed of events on
top, each at a random cycle and of a random length, overlapping where the integration guide
allows it ("Per-port reset", "Quiesce and low power"):

- traffic gaps (FlEvGap), so that the ranks enter and leave power-down (CTRL.pd_en) and
  self-refresh (CTRL.sr_en) by themselves, some followed by short wakes (self-refresh entered
  and left often); PWR0.pd_idle and PWR1.sr_idle drawn from the seed;
- controller and per-port quiesce on the AMBA Q-channels, under traffic, accepted or denied
  (FlEvQuiesce; PWR0.q_timeout drawn from the seed);
- the reset of one port alone under traffic (FlEvPortReset): its open transactions are lost by
  rule, the rest of the controller runs on;
- a master holding RREADY or BREADY low for long stretches (FlEvRespHold), some with a quiesce
  of its port or of the controller requested during the hold (denied while reads are held);
- row-hit traffic that drives refresh to its postponement limit (FlEvRowHits; tREFI 1600 nCK,
  REF.postpone_max drawn from the seed; a gap and a row-hit window exclude each other), some
  with a controller quiesce once refreshes are owed (self-refresh entered with a count to
  carry);
- the background scrubber on (FlEvScrub);
- a shadow timing set applied at self-refresh (FlEvTimingApply), which asks for a gap of its
  own if the schedule gives no self-refresh in time.

CTRL.cg_en is drawn from the seed. Between events a cycle watchdog (FlSoakWatchdog) requires
every port that is not held by an event and has work open to complete a transaction within
WATCH_CYCLES core cycles. At the end: every transaction not lost by a port reset completed
with the reference model's data (scoreboard), the device model kept every refresh deadline and
every timing rule (its check to the last cycle), the bound AXI4, Q-channel and port-reset
checkers stayed silent (a failed assertion stops the simulation; the wrapper's arming flag is
checked high), the refresh count read in each accepted controller quiesce not lower after the
wake (FlEvQuiesce), and each state of the schedule was reached: a self-refresh entry and a
power-down entry, the refresh count at its postponement limit in a row-hit window (REF_STATUS),
every timing set applied and a port reset with transactions open (every quiesce request is
answered, accept or deny, or its event fails at once)."""

import cocotb
import pyuvm
from cocotb.triggers import First

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.env.fl_ev_gap import FlEvGap
from dv.env.fl_ev_port_reset import FlEvPortReset
from dv.env.fl_ev_quiesce import FlEvQuiesce
from dv.env.fl_ev_resp_hold import FlEvRespHold
from dv.env.fl_ev_row_hits import FlEvRowHits
from dv.env.fl_ev_scrub import FlEvScrub
from dv.env.fl_ev_timing_apply import FlEvTimingApply
from dv.env.fl_soak_schedule import FlSoakSchedule
from dv.env.fl_soak_traffic import FlSoakTraffic
from dv.env.fl_soak_watchdog import FlSoakWatchdog
from dv.model import fl_regmap as rm
from dv.model.fl_addr_map import FlAddrMap

REFI = 1600                # nCK: 400 core cycles
REFI_CYCLES = REFI // 4
WATCH_CYCLES = 5000        # core cycles without a completion at a port that nothing holds
SPAN = {"camera_soc": 16000, "doorbell_cam": 30000}   # core cycles of the schedule
FIRST = 500                # first event, core cycles after the traffic starts
COUNTS = {"gap": 4, "ctrl_qch": 3, "port_qch": 4, "port_reset": 3, "resp_hold": 3,
          "row_hits": 2, "scrub": 2, "timing_apply": 2}
SHARED = (0x10000, 0x1000)  # region every port reads and writes
OWN = 0x20000               # port p's own region: OWN + p * OWN_STEP, OWN_SPAN bytes
OWN_STEP = 0x4000
OWN_SPAN = 0x2000
PRE_BURST = 0x400           # bytes per write of the known contents


@pyuvm.test()
class FlStateSoakTest(FlBaseTest):
    SEED = 721

    def configure(self, tb):
        r = tb.rnd
        self.pd_idle = r.randint(16, 64)
        self.sr_idle = r.randint(150, 400)
        self.q_timeout = r.randint(400, 3000)
        self.scrub_interval = r.choice([8, 16, 32, 64])
        self.cg = r.random() < 0.5
        tb.ctrl |= rm.CTRL_PD_EN | rm.CTRL_SR_EN | (rm.CTRL_CG_EN if self.cg else 0)
        tb.regs[rm.PWR0] = (self.q_timeout << 16) | self.pd_idle
        tb.regs[rm.PWR1] = self.sr_idle
        tb.regs[rm.SCRUB] = self.scrub_interval
        tb.timing["REFI"] = REFI
        tb.postpone = r.randint(1, 4)
        tb.stall = 0.1
        tb.stall_run = 6
        span = SPAN.get(tb.cfg.name, 16000)
        tb.watchdog_cycles = 6 * span + 100000

    # ------------------------------------------------------------------ shared pins, CTRL
    def set_port_qreq(self, p, high):
        if high:
            self.s_qreq |= 1 << p
        else:
            self.s_qreq &= ~(1 << p)
        self.dut.s_qreq_n.value = self.s_qreq

    async def set_ctrl(self, bits, on, pulse=False):
        """CTRL from the test's copy: bits set or cleared, or (pulse) written once with a W1P
        bit."""
        if pulse:
            await self.apb.write(rm.CTRL, self.ctrl_now | bits)
            return
        self.ctrl_now = (self.ctrl_now | bits) if on else (self.ctrl_now & ~bits)
        await self.apb.write(rm.CTRL, self.ctrl_now)

    # ------------------------------------------------------------------ schedule
    def length(self, kind):
        r = self.tb.rnd
        if kind == "gap":
            return r.choice([r.randint(5, self.pd_idle - 2),
                             r.randint(self.pd_idle + 20, self.sr_idle - 10),
                             r.randint(self.sr_idle + 200, self.sr_idle + 1500)])
        if kind in ("ctrl_qch", "port_qch"):
            return r.randint(50, 1500)
        if kind == "port_reset":
            return r.randint(16, 64)
        if kind == "resp_hold":
            return r.randint(300, 4000)
        if kind == "row_hits":
            return r.randint(self.tb.postpone + 4, self.tb.postpone + 8) * REFI_CYCLES
        if kind == "scrub":
            return r.randint(1000, 6000)
        return r.randint(500, 3000)           # timing_apply: wait before a gap is forced

    def row_lines(self, p):
        """Lines of row 1 of one bank of bank group 0 per port, each port its own bank."""
        cfg = self.cfg
        rank = p % cfg.NUM_RANKS
        bank = (p // cfg.NUM_RANKS) % cfg.NBA
        return [self.amap.addr_of(rank, 0, bank, 1, c << 3)
                for c in range(min(16, 1 << (cfg.COL_W - 3)))]

    def on_cmd(self, e):
        c = e["cmd"]
        if c in ("PDE", "SRE", "SRX", "PDX", "REF"):
            self.cmd_count[c] = self.cmd_count.get(c, 0) + 1
        if c == "REF" and e.get("postponed") is not None:
            self.max_late = max(self.max_late, e["postponed"])

    async def body(self):
        cfg = self.cfg
        g = self.gen
        r = self.tb.rnd
        n = cfg.NUM_PORTS
        self.s_qreq = (1 << n) - 1
        self.ctrl_now = self.tb.ctrl
        self.amap = FlAddrMap(cfg, *rm.map_reset(cfg))
        self.cmd_count = {}
        self.max_late = 0
        self.dev.listeners.append(self.on_cmd)
        regions = [[SHARED, (OWN + p * OWN_STEP, OWN_SPAN)] for p in range(n)]
        # Known contents of every region first.
        pre = [g.write(k % n, a, bytes(r.getrandbits(8) for _ in range(PRE_BURST)))
               for k, a in enumerate(list(range(SHARED[0], SHARED[0] + SHARED[1], PRE_BURST))
                                     + [OWN + p * OWN_STEP + o for p in range(n)
                                        for o in range(0, OWN_SPAN, PRE_BURST)])]
        await self.run_bursts(pre)
        traffic = FlSoakTraffic(self, regions, [self.row_lines(p) for p in range(n)])
        gap = FlEvGap(self, traffic, sr_gap=self.sr_idle + 300)
        cq = FlEvQuiesce(self, traffic, self.q_timeout, controller=True)
        pq = FlEvQuiesce(self, traffic, self.q_timeout, controller=False)
        events = [gap, cq, pq, FlEvPortReset(self, traffic),
                  FlEvRespHold(self, pq, cq, self.q_timeout), FlEvRowHits(self, traffic, gap, cq),
                  FlEvScrub(self),
                  FlEvTimingApply(self, gap, self.sr_idle + 1500)]
        self.events = events
        span = SPAN.get(cfg.name, 16000)
        sched = FlSoakSchedule(self, events, COUNTS, self.length, FIRST, span)
        self.logger.info("soak: pd_idle %d, sr_idle %d, q_timeout %d, postpone_max %d, scrub "
                         "interval %d, cg_en %d; schedule (cycle kind target length): %s",
                         self.pd_idle, self.sr_idle, self.q_timeout, self.tb.postpone,
                         self.scrub_interval, int(self.cg), sched.text())
        wd = FlSoakWatchdog(self, traffic, lambda p: any(ev.blocks(p) for ev in events),
                            lambda: ", ".join(f"{ev.KIND} {sorted(ev.active, key=str)}"
                                              for ev in events if ev.active), WATCH_CYCLES)
        c0 = self.now_cycles()
        traffic.start()
        wd.start()
        run = cocotb.start_soon(sched.run())
        await First(run.complete, wd.task.complete)
        if not run.done():
            run.cancel()
            wd.task.result()
        run.result()
        await traffic.finish()
        wd.stop()
        self.c_span = self.now_cycles() - c0
        self.traffic = traffic
        self.wd = wd

    def _report(self):
        """Also on a failure: every event that has finished, with its outcome, and the events
        running at the end (for localizing a failure to an event)."""
        super()._report()
        for e in getattr(self, "events", []):
            for c, tg, what in e.log:
                self.logger.info("event %s at cycle %d on %s: %s", e.KIND, c, tg, what)
            if e.active:
                self.logger.info("event %s running at the end on %s", e.KIND,
                                 sorted(e.active, key=str))

    async def drain(self):
        await super().drain()
        self.final_checks()

    def final_checks(self):
        d = self.dut
        dev = self.dev
        dev.check_deadlines(4 * self.now_cycles() + 3)
        ev = {e.KIND: e for e in self.events}
        cq, pq, pr = ev["ctrl_qch"], ev["port_qch"], ev["port_reset"]
        rh, ta = ev["row_hits"], ev["timing_apply"]
        figures = {
            "soak_span_cycles": self.c_span,
            "soak_bursts_completed": sum(self.traffic.done),
            "soak_short_wakes": ev["gap"].short_wakes,
            "soak_qch_in_holds": ev["resp_hold"].quiesces,
            "soak_qch_in_row_windows": rh.quiesces,
            "soak_sr_with_refresh_owed": sum(1 for f, _ in cq.ref_counts if any(f)),
            "soak_ctrl_qch_accepted": cq.accepted, "soak_ctrl_qch_denied": cq.denied,
            "soak_port_qch_accepted": pq.accepted, "soak_port_qch_denied": pq.denied,
            "soak_port_resets": len(pr.log), "soak_port_reset_lost": pr.lost,
            "soak_row_windows_at_limit": rh.at_limit, "soak_ref_max_owed": self.max_late,
            "soak_timing_applied": ta.applied, "soak_timing_gap_forced": ta.forced,
            "soak_watch_worst_cycles": max(self.wd.worst),
        }
        for c in ("PDE", "SRE", "REF"):
            figures[f"soak_{c.lower()}"] = self.cmd_count.get(c, 0)
        self.logger.info("soak figures: %s", figures)
        with open("fl_metrics.txt", "a") as f:
            for k, v in figures.items():
                f.write(f"{k} {v}\n")
        missing = []
        if not int(d.tb_assert_on.value):
            missing.append("the bound checkers were not armed (tb_assert_on low)")
        if not self.cmd_count.get("SRE"):
            missing.append("no self-refresh entry")
        if not self.cmd_count.get("PDE"):
            missing.append("no power-down entry")
        if COUNTS["row_hits"] and not rh.at_limit:
            missing.append(f"refresh never at the postponement limit {self.tb.postpone} in a "
                           f"row-hit window (REF_STATUS)")
        if COUNTS["timing_apply"] and ta.applied < COUNTS["timing_apply"]:
            missing.append(f"{ta.applied} timing sets applied of {COUNTS['timing_apply']}")
        if COUNTS["port_reset"] and not pr.under_traffic:
            missing.append("no port reset with transactions open")
        if missing:
            raise FlTestFailure("soak: states of the schedule not reached: " + "; ".join(missing))
