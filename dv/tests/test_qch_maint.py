"""Background scrubbing across a controller quiesce (power manager unit page, "Q-channel" and
"Frequency change"; register map CTRL, SCRUB, FREQ_CTRL; AMBA Low Power Interface
Specification, Q-Channel: STOPPED is quiescence, the SoC may stop the clock there; JESD79-4
"Self-Refresh Operation"). Register reset values (CTRL.cg_en 0, PWR0.q_timeout 4096), no AXI
traffic, CTRL.scrub_en 1; every DRAM command is a scrub read (or its maintenance). With
CTRL.cg_en = 1, then with CTRL.cg_en = 0:
- SCRUB.interval 30 (near the drain time), 32, 100, 600 (and 103 at camera-soc); per interval
  QREQn falls before a scrub read is due, at a scrub ACT (read in flight) and just after a scrub
  RD. The quiesce is accepted (QACCEPTn low, never QDENY: no AXI transaction is outstanding)
  within PWR0.q_timeout; from the first cycle of QACCEPTn low until QREQn rises (a hold of
  several scrub intervals) the DFI command pins carry only deselect or NOP on every phase, CKE
  is low for every rank, every rank of the DDR4 device model is in self-refresh, QACCEPTn
  stays low and QDENY low. Then QREQn rises, QACCEPTn rises, and scrub reads are seen again.
- a corrected error in the scrub path: the scrub read in flight at the quiesce request finds a
  one-bit flip in word 0 of its line (stored in the device model at that RD); no command while
  stopped (as above); after the wake the device model's line holds the original word again
  (the scrubber rewrites a corrected line) and an AXI read of it matches the reference model.
- a FREQ_CTRL change requested while the controller channel is stopped (both sets hold the
  same timing, each set's list one MRS to MR2, FREQ_CFG indices 3 and 7): FREQ_STAT.busy,
  nothing on the DFI command pins, no dfi_init_start, no PHY frequency handshake until QREQn
  rises; after the wake the change runs: busy falls, IRQ_RAW.freq_done, FREQ_STAT.active and
  dfi_frequency the target's, one PHY handshake after the wake, and each rank's last SRX is
  followed by the list's MRS and a ZQCL."""

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.model import fl_regmap as rm
from dv.model.fl_addr_map import FlAddrMap

# SCRUB.interval values; 30 is about the quiesce's drain time (request to accept) measured
# with the scrubber on, 103 is the interval of the denied quiesce at camera-soc.
INTERVALS = {"doorbell_cam": (30, 32, 100, 600), "camera_soc": (30, 32, 100, 103, 600)}
OFFSETS = ("before", "during", "after")
HOLD_INTERVALS = 5           # the stopped hold, in scrub intervals (at least HOLD_MIN cycles)
HOLD_MIN = 400
WAKE_CYCLES = 4000           # QREQn high to QACCEPTn high (bound of the Q-channel tests)
FREQ_INDEX = (3, 7)          # FREQ_CFG dfi_frequency index of set 0 and set 1
CHANGE_CYCLES = 20000
FLIP = 1 << 3                # bit flipped in word 0 of the scrub-read line (check 4)


@pyuvm.test()
class FlQchMaintTest(FlBaseTest):
    SEED = 741

    def configure(self, tb):
        tb.stall = 0.1
        tb.watchdog_cycles = 3000000

    # ------------------------------------------------------------------ command log
    def on_cmd(self, e):
        self.cmds.append(e)
        hook = self.rd_hook
        if hook is not None and e["cmd"] == "RD":
            self.rd_hook = None
            hook(e)

    def cmds_since(self, c0, names):
        return [e for e in self.cmds if e["cmd"] in names and (e["t"] >> 2) >= c0]

    def q_timeout(self):
        return (rm.PWR0_RESET >> 16) & 0xFFFF

    # ------------------------------------------------------------------ stopped monitor
    def start_watch(self, what):
        self.watch = {"what": what, "bad": {}, "cycles": 0, "c0": None, "last": None,
                      "cke": 0, "freq": None}
        self.check_cycle()

    async def pin_monitor(self):
        while True:
            await RisingEdge(self.dut.core_clk)
            if self.watch is not None:
                self.check_cycle()

    def check_cycle(self):
        """One core cycle of an open watch: every phase of the DFI command pins is a deselect
        or a NOP and has CKE low on every rank; the device model has every rank in
        self-refresh (from the second watched cycle: the model takes a cycle's phases after its
        edge); QACCEPTn low and QDENY low; dfi_init_start low and dfi_frequency unchanged (no
        PHY frequency handshake)."""
        d = self.dut
        phy = self.phy
        nr = self.cfg.NUM_RANKS
        rmask = (1 << nr) - 1
        w = self.watch
        c = int(d.tb_cycle.value)
        if c == w["last"]:
            return
        w["last"] = c
        if w["c0"] is None:
            w["c0"] = c
        w["cycles"] += 1
        bad = w["bad"]

        def flag(kind, msg):
            if kind in bad:
                bad[kind][1] += 1
            else:
                bad[kind] = [msg, 1]
        cmdv = int(d.tb_dfi_cmd.value)
        for p in range(4):
            f = (cmdv >> (p * phy.cmd_w)) & phy.cmd_mask
            cs_n = (f >> phy.o_cs) & rmask
            cke = (f >> phy.o_cke) & rmask
            act_n = (f >> phy.o_act) & 1
            addr = f & 0x3FFFF
            for r in range(nr):
                if not (cs_n >> r) & 1:
                    cmd = self.dev._decode(act_n, addr)
                    if cmd != "NOP":
                        flag("command", f"{cmd} to rank {r} at cycle {c} phase {p}")
            rise = cke & ~w["cke"]
            if rise:
                flag("srx", f"CKE rise (SRX) of ranks {rise:#x} at cycle {c} phase {p}")
            if cke:
                flag("cke", f"CKE {cke:#x} high at cycle {c} phase {p}")
            w["cke"] = cke
        if w["cycles"] > 1:
            st = [rk.state for rk in self.dev.ranks]
            if any(s != "self-refresh" for s in st):
                flag("model", f"device model ranks {st} at cycle {c}")
        if int(d.dfi_init_start.value):
            flag("init_start", f"dfi_init_start high at cycle {c}")
        if w["freq"] is None:
            w["freq"] = int(d.dfi_frequency.value)
        if int(d.dfi_frequency.value) != w["freq"]:
            flag("freq", f"dfi_frequency {int(d.dfi_frequency.value)} (was {w['freq']}) at "
                 f"cycle {c}")
        if int(d.qaccept_n.value) or int(d.qdeny.value):
            flag("qch", f"QACCEPTn {int(d.qaccept_n.value)}, QDENY {int(d.qdeny.value)} at "
                 f"cycle {c} while QREQn is low")

    def end_watch(self):
        w = self.watch
        self.watch = None
        if w["bad"]:
            unit = {"command": "command phases", "cke": "phases", "model": "cycles"}
            first = "; ".join(f"first {m} ({n} {unit.get(k, 'times')})"
                              for k, (m, n) in w["bad"].items())
            raise FlTestFailure(f"{w['what']}: controller channel stopped (QACCEPTn low from "
                                f"cycle {w['c0']}, QREQn low): {first}; device model commands "
                                f"while stopped: {self.cmd_list(w['c0'])}")
        return w

    CMD_NAMES = ("ACT", "RD", "WR", "PRE", "PREA", "REF", "MRS", "ZQCS", "ZQCL", "SRE", "SRX",
                 "PDE", "PDX")

    # ------------------------------------------------------------------ Q-channel steps
    async def wait_for(self, fn, cycles, what):
        for _ in range(cycles):
            if fn():
                return
            await ClockCycles(self.dut.core_clk, 1)
        raise FlTestFailure(f"{what} not seen within {cycles} core cycles (cycle "
                            f"{self.now_cycles()}, ranks {[rk.state for rk in self.dev.ranks]})")

    async def quiesce(self, what):
        """QREQn falls; QACCEPTn must fall within PWR0.q_timeout (plus the synchronizer) and
        QDENY must not rise. Returns the cycle of the request and of the accept."""
        d = self.dut
        c_req = self.now_cycles()
        self.n_req = len(self.cmds)
        d.qreq_n.value = 0
        bound = self.q_timeout() + 8
        for _ in range(bound):
            await ClockCycles(d.core_clk, 1)
            if int(d.qdeny.value):
                raise FlTestFailure(f"{what}: controller quiesce denied (QDENY at cycle "
                                    f"{self.now_cycles()}, QREQn low from cycle {c_req}) with "
                                    f"no AXI transaction outstanding; commands since the "
                                    f"request: {self.cmd_list(c_req)}")
            if not int(d.qaccept_n.value):
                # From the accept (this cycle) until QREQn rises: the stopped checks.
                self.start_watch(what)
                return c_req, self.now_cycles()
        raise FlTestFailure(f"{what}: QACCEPTn not low within {bound} cycles of QREQn low "
                            f"(cycle {c_req}); commands since: {self.cmd_list(c_req)}")

    def cmd_list(self, c0):
        ev = self.cmds_since(c0, self.CMD_NAMES)
        return [(e["cmd"], e.get("rank"), e["t"] >> 2) for e in ev][:12]

    async def stopped_hold(self, cycles, step=1):
        """The stopped hold; a violation ends it (and fails) a few cycles after it is seen."""
        seen = None
        for k in range(0, cycles, step):
            await ClockCycles(self.dut.core_clk, step)
            if self.watch["bad"] and seen is None:
                seen = k
            if seen is not None and k - seen >= 4:
                break
        return self.end_watch()

    async def wake(self, what):
        d = self.dut
        self.n_wake = len(self.cmds)
        c_wake = self.now_cycles()
        d.qreq_n.value = 1
        await self.wait_for(lambda: int(d.qaccept_n.value), WAKE_CYCLES,
                            f"{what}: QACCEPTn rise after QREQn rise")
        if int(d.qdeny.value):
            raise FlTestFailure(f"{what}: QDENY high after the wake")
        return c_wake

    async def scrub_resumes(self, what, c_wake, interval, n0):
        """n0: length of the command log at the wake."""
        n = 2
        bound = 2 * interval + 2000
        await self.wait_for(lambda: sum(e["cmd"] == "RD" for e in self.cmds[n0:]) >= n, bound,
                            f"{what}: {n} scrub reads after the wake (cycle {c_wake})")

    # ------------------------------------------------------------------ offsets
    async def next_cmd(self, name, bound):
        n0 = len(self.cmds)
        await self.wait_for(lambda: any(e["cmd"] == name for e in self.cmds[n0:]), bound,
                            f"scrub {name}")
        return next(e for e in self.cmds[n0:] if e["cmd"] == name)

    async def place(self, offset, interval):
        """Waits until the quiesce request's place relative to a scrub read."""
        # A new SCRUB.interval may take effect after the read that the old one times.
        bound = 3 * interval + 5000
        if offset == "during":
            await self.next_cmd("ACT", bound)
            return
        if offset == "after":
            e = await self.next_cmd("RD", bound)
            await ClockCycles(self.dut.core_clk, max(0, (e["t"] >> 2) + 2 - self.now_cycles()))
            return
        # before: a few cycles before the next scrub ACT is due (an interval after the last)
        e = await self.next_cmd("ACT", bound)
        due = (e["t"] >> 2) + interval - 8
        await ClockCycles(self.dut.core_clk, max(1, due - self.now_cycles()))

    # ------------------------------------------------------------------ check 1 and 2
    async def quiesce_case(self, cg, interval, offset):
        what = f"CTRL.cg_en {cg}, SCRUB.interval {interval}, QREQn {offset} a scrub read"
        await self.place(offset, interval)
        c_req, c_acc = await self.quiesce(what)
        hold = max(HOLD_MIN, HOLD_INTERVALS * interval)
        await self.stopped_hold(hold)
        c_wake = await self.wake(what)
        await self.scrub_resumes(what, c_wake, interval, self.n_wake)
        self.drain_times.append(c_acc - c_req)
        drain = [(e["cmd"], e["t"] >> 2) for e in self.cmds[self.n_req:self.n_wake]]
        self.logger.info("%s: QREQn low cycle %d, QACCEPTn low cycle %d (%d cycles; commands "
                         "meanwhile %s), held %d cycles, woken at %d, scrub reads resumed",
                         what, c_req, c_acc, c_acc - c_req, drain[:10], hold, c_wake)

    async def sweep(self, cg):
        for k, interval in enumerate(INTERVALS[self.cfg.name]):
            await self.apb.write(rm.SCRUB, interval)
            if not k:
                await self.apb.write(rm.CTRL, self.tb.ctrl | rm.CTRL_SCRUB_EN
                                     | (rm.CTRL_CG_EN if cg else 0))
            for offset in OFFSETS:
                await self.quiesce_case(cg, interval, offset)

    # ------------------------------------------------------------------ check 4
    async def ecc_case(self, cg, interval=100):
        what = f"CTRL.cg_en {cg}: corrected error in the scrub read in flight at the quiesce"
        dev = self.dev
        await self.apb.write(rm.SCRUB, interval)
        await self.apb.write(rm.IRQ_RAW, rm.IRQ_ECC_CE)
        hit = {}

        def flip(e):
            key = e["key"]
            cb = key[4] << 3
            hit["loc"] = (key[0], key[1], key[2], key[3], cb)
            hit["orig"] = dev.peek_beat(*hit["loc"])
            hit["t"] = e["t"] >> 2
            dev.flip_stored(*hit["loc"], FLIP)
        await self.next_cmd("ACT", 3 * interval + 2000)
        self.rd_hook = flip
        c_req, c_acc = await self.quiesce(what)
        if "loc" not in hit:
            raise FlTestFailure(f"{what}: no scrub RD between the ACT and the accept (cycle "
                                f"{c_acc})")
        w = await self.stopped_hold(max(HOLD_MIN, HOLD_INTERVALS * interval))
        c_wake = await self.wake(what)
        loc = hit["loc"]
        await self.wait_for(lambda: dev.peek_beat(*loc) == hit["orig"], 3 * interval + 4000,
                            f"{what}: line {loc} (read with a flip at cycle {hit['t']}) "
                            f"rewritten with the corrected word after the wake")
        wr = [e["t"] >> 2 for e in self.cmds_since(hit["t"], ("WR",)) if e.get("key") == loc[:4]
              + (loc[4] >> 3,)]
        self.logger.info("%s: flip at the RD of cycle %d, QACCEPTn low %d..%d, wake %d, "
                         "write-back WR at cycles %s", what, hit["t"], w["c0"],
                         w["c0"] + w["cycles"], c_wake, wr)
        if not (await self.apb.read(rm.IRQ_RAW)) & rm.IRQ_ECC_CE:
            raise FlTestFailure(f"{what}: IRQ_RAW.ecc_ce not set by the scrub read")
        amap = FlAddrMap(self.cfg, *rm.map_reset(self.cfg))
        addr = amap.addr_of(*loc)
        await self.run_bursts([self.gen.read(0, addr, self.cfg.LINE_BYTES)])
        await self.apb.write(rm.IRQ_RAW, rm.IRQ_ECC_CE)

    # ------------------------------------------------------------------ check 3
    async def setup_freq(self):
        apb = self.apb

        async def same_clocks(index):
            """Both sets carry the same timing here: the clocks stay as they are."""
            return None

        self.phy.freq_change = same_clocks
        reset_t = rm.timing_reset(self.cfg.DEVICE_X16)
        for name, v in self.tb.timing.items():
            if reset_t[name] != v:
                await apb.write(rm.t1_set(name), v)
        self.mr2 = rm.mr2_value(self.tb.timing["CWL"])
        mrs = rm.init_entry(rm.OP_MRS, 2, self.mr2)
        await apb.write(rm.fsp_seq(0, 0), mrs)
        await apb.write(rm.fsp_seq(1, 0), mrs)
        await apb.write(rm.FREQ_CFG, rm.freq_cfg(freq0=FREQ_INDEX[0], freq1=FREQ_INDEX[1],
                                                 seq0_len=1, seq1_len=1))

    async def freq_case(self, cg, target, interval=100):
        what = f"CTRL.cg_en {cg}: FREQ_CTRL change to set {target} requested while stopped"
        d = self.dut
        apb = self.apb
        await apb.write(rm.SCRUB, interval)
        await apb.write(rm.IRQ_RAW, 0xFFFFFFFF)
        await self.place("before", interval)
        c_req, c_acc = await self.quiesce(what)
        n_phy = len(self.phy.freq_log)
        await apb.write(rm.FREQ_CTRL, rm.FREQ_CTRL_REQ | (rm.FREQ_CTRL_TARGET if target else 0))
        st = 0
        for _ in range(max(HOLD_MIN, HOLD_INTERVALS * interval) // 10):
            await ClockCycles(d.core_clk, 10)
            if self.watch["bad"]:
                break
        st = await apb.read(rm.FREQ_STAT)
        if len(self.phy.freq_log) != n_phy:
            self.watch["bad"]["phy"] = [f"PHY frequency handshake while stopped: "
                                        f"{self.phy.freq_log[n_phy:]}", 1]
        self.end_watch()
        if not st & rm.FREQ_STAT_BUSY:
            raise FlTestFailure(f"{what}: FREQ_STAT {st:#x} while stopped: busy low (the "
                                f"change must wait for the channel, busy high)")
        c_wake = await self.wake(what)
        raw = 0
        for _ in range(CHANGE_CYCLES // 50):
            st = await apb.read(rm.FREQ_STAT)
            raw = await apb.read(rm.IRQ_RAW)
            if not st & rm.FREQ_STAT_BUSY and raw & rm.IRQ_FREQ_DONE:
                break
            await ClockCycles(d.core_clk, 50)
        else:
            raise FlTestFailure(f"{what}: change not done within {CHANGE_CYCLES} cycles of the "
                                f"wake (FREQ_STAT {st:#x}, IRQ_RAW {raw:#x})")
        bad = raw & (rm.IRQ_FREQ_REFUSED | rm.IRQ_FREQ_TIMEOUT | rm.IRQ_PHY_LOST)
        if bad:
            raise FlTestFailure(f"{what}: IRQ_RAW {raw:#x} (refused, time-out or PHY loss)")
        if (st & rm.FREQ_STAT_ACTIVE) != target:
            raise FlTestFailure(f"{what}: FREQ_STAT {st:#x} after the change")
        if int(d.dfi_frequency.value) != FREQ_INDEX[target]:
            raise FlTestFailure(f"{what}: dfi_frequency {int(d.dfi_frequency.value)}, FREQ_CFG "
                                f"index {FREQ_INDEX[target]}")
        phy = self.phy.freq_log[n_phy:]
        if (len(phy) != 1 or phy[0].get("index") != FREQ_INDEX[target] or "c_rise" not in phy[0]
                or phy[0]["c_req"] < c_wake):
            raise FlTestFailure(f"{what}: PHY saw {phy}; expected one change to index "
                                f"{FREQ_INDEX[target]} after the wake at cycle {c_wake}")
        for r in range(self.cfg.NUM_RANKS):
            ev = [e for e in self.cmds_since(c_wake, self.CMD_NAMES) if e.get("rank") == r]
            names = [e["cmd"] for e in ev]
            if "SRX" not in names:
                raise FlTestFailure(f"{what}: rank {r} has no SRX after the wake: {names[:20]}")
            k = len(names) - 1 - names[::-1].index("SRX")
            after = ev[k + 1:k + 3]
            ok = (len(after) == 2 and after[0]["cmd"] == "MRS" and after[0].get("mr") == 2
                  and after[0].get("value") == self.mr2 and after[1]["cmd"] == "ZQCL"
                  and (ev[k]["t"] >> 2) >= phy[0]["c_rise"])
            if not ok:
                raise FlTestFailure(f"{what}: rank {r}: last SRX at cycle {ev[k]['t'] >> 2} "
                                    f"(PHY change done {phy[0]['c_rise']}), then "
                                    f"{[(e['cmd'], e.get('mr'), e.get('value')) for e in after]}"
                                    f"; expected the list's MRS MR2 {self.mr2:#x} then ZQCL")
        await self.scrub_resumes(what, c_wake, interval, self.n_wake)
        self.logger.info("%s: QACCEPTn low at %d, wake %d, PHY handshake %d..%d, done", what,
                         c_acc, c_wake, phy[0]["c_req"], phy[0]["c_rise"])

    # ------------------------------------------------------------------ body
    async def body(self):
        self.cmds = []
        self.rd_hook = None
        self.watch = None
        self.drain_times = []
        self.dev.listeners.append(self.on_cmd)
        mon = cocotb.start_soon(self.pin_monitor())
        ctrl = await self.apb.read(rm.CTRL)
        if ctrl & rm.CTRL_CG_EN or ctrl != rm.CTRL_RESET_DOC_VALUE:
            raise FlTestFailure(f"CTRL {ctrl:#x} after the bring-up, expected the reset value "
                                f"{rm.CTRL_RESET_DOC_VALUE:#x}")
        await self.setup_freq()
        # CTRL.cg_en 1 first (the scrubber's clock stops in Q_STOPPED, not in the drain), then
        # the reset value 0.
        for cg, target in ((1, 1), (0, 0)):
            await self.sweep(cg)
            await self.ecc_case(cg)
            await self.freq_case(cg, target)
        mon.cancel()
        self.logger.info("quiesce drain times (QREQn low to QACCEPTn low): %s",
                         self.drain_times)
