"""Mode-register lists after a completed DRAM frequency change (power manager page, "Frequency
change"; register map, "Frequency change", "Post-apply list" and "Timing set"). Both timing
sets hold the test's timing (T1_SET written with the shadow set's values, so the PHY model keeps
the clocks), and the three lists are told apart by their entries:
FSP_SEQ0 = MRS MR2 (CWL), MRS MR4 0 (FREQ_CFG.seq0_len 2); FSP_SEQ1 = MRS MR6 (tCCD_L)
(seq1_len 1); APPLY_SEQ = MRS MR1 0x0001, MRS MR2 (CWL), WAIT 8 (INIT_CTRL.apply_len 3).
Values are those of initialization, so the device model's mode-register check holds for each.
From the specification:
- change 0 -> 1: per rank, the first commands after its SRX are the FSP_SEQ1 list, then a ZQCL
  (the ZQCL that follows an FSP list without an entry of its own); FREQ_STAT.active 1;
- then a self-refresh (CTRL.sw_sr_req) and its exit, nothing applied: no MRS and no ZQCL to any
  rank from its SRX until the next self-refresh entry (a list runs only after an apply or a
  change);
- then CTRL.timing_apply with set 1 active (T1_SET loaded) and a self-refresh: IRQ_RAW
  .timing_applied, no timing_err; per rank the first commands after its SRX are exactly the
  APPLY_SEQ list (MR1, MR2), and the next command is neither an MRS nor a ZQCL;
- change 1 -> 0: FSP_SEQ0 list then ZQCL; then the same timing apply in self-refresh with set 0
  active: APPLY_SEQ again.
Random traffic runs between the steps; the scoreboard checks every transaction."""

import pyuvm

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.env.fl_ctrl_helpers import random_traffic, self_refresh, set_post_list, wait_irq
from dv.model import fl_regmap as rm

FREQ_INDEX = (2, 5)          # dfi_frequency index of set 0 and set 1 (FREQ_CFG)
CHANGE_CYCLES = 20000
POLL = 50
WAIT_NCK = 8
MR1_INIT = 0x0001            # MR1 of initialization (register map, "Initialization sequence")


async def keep_clocks(index):
    """PHY model hook of a frequency change: the clocks stay as they are."""
    return None


@pyuvm.test()
class FlFreqApplyListTest(FlBaseTest):
    SEED = 701

    def configure(self, tb):
        tb.stall = 0.1
        tb.watchdog_cycles = 200000

    def on_cmd(self, e):
        self.events.append(e)

    def lists(self):
        t = self.tb.timing
        mr2 = rm.mr2_value(t["CWL"])
        fsp0 = [(2, mr2), (4, 0)]
        fsp1 = [(6, rm.mr6_value(t["CCD_L"]))]
        apply_ = [(1, MR1_INIT), (2, mr2)]
        return fsp0, fsp1, apply_

    # ------------------------------------------------------------------ command checks
    def after_srx(self, since):
        """Per rank: the commands after its first SRX at or after index `since` of the event
        log, up to its next SRE (None: no SRX)."""
        out = {}
        for r in range(self.cfg.NUM_RANKS):
            ev = [e for e in self.events[since:] if e.get("rank") == r]
            names = [e["cmd"] for e in ev]
            if "SRX" not in names:
                out[r] = None
                continue
            k = names.index("SRX")
            rest = ev[k + 1:]
            end = next((i for i, e in enumerate(rest) if e["cmd"] == "SRE"), len(rest))
            out[r] = rest[:end]
        return out

    @staticmethod
    def fmt(evs):
        return [(e["cmd"], e.get("mr"), hex(e["value"]) if e.get("value") is not None else None)
                for e in evs]

    def check_list(self, since, want_mrs, zqcl, what, errs):
        """After each rank's SRX: the MRS of want_mrs in order, then a ZQCL if zqcl, else a
        command that is neither MRS nor ZQCL (or none)."""
        for r, evs in self.after_srx(since).items():
            if evs is None:
                errs.append(f"{what}: rank {r} has no SRX")
                continue
            n = len(want_mrs)
            got = [(e["cmd"], e.get("mr"), e.get("value")) for e in evs[:n]]
            want = [("MRS", mr, v) for mr, v in want_mrs]
            nxt = evs[n]["cmd"] if len(evs) > n else None
            ok = got == want and (nxt == "ZQCL" if zqcl else nxt not in ("MRS", "ZQCL"))
            if not ok:
                errs.append(f"{what}: rank {r} after SRX {self.fmt(evs[:n + 2])}, expected "
                            f"{[('MRS', m, hex(v)) for m, v in want_mrs]}"
                            f"{' then ZQCL' if zqcl else ' then no MRS or ZQCL'}")

    def check_no_list(self, since, what, errs):
        for r, evs in self.after_srx(since).items():
            if evs is None:
                errs.append(f"{what}: rank {r} has no SRX")
                continue
            bad = [e for e in evs if e["cmd"] in ("MRS", "ZQCL")]
            if bad:
                errs.append(f"{what}: rank {r} got {self.fmt(bad[:4])} after its SRX with "
                            f"nothing applied (first commands {self.fmt(evs[:6])})")

    # ------------------------------------------------------------------ steps
    async def change(self, target, errs):
        apb = self.apb
        await apb.write(rm.IRQ_RAW, 0xFFFFFFFF)
        since = len(self.events)
        await apb.write(rm.FREQ_CTRL, rm.FREQ_CTRL_REQ | (rm.FREQ_CTRL_TARGET if target else 0))
        st = raw = 0
        for _ in range(CHANGE_CYCLES // POLL):
            st = await apb.read(rm.FREQ_STAT)
            raw = await apb.read(rm.IRQ_RAW)
            if not st & rm.FREQ_STAT_BUSY and raw & rm.IRQ_FREQ_DONE:
                break
            await self.idle(POLL)
        else:
            raise FlTestFailure(f"change to set {target}: not done within {CHANGE_CYCLES} "
                                f"cycles (FREQ_STAT {st:#x})")
        if raw & (rm.IRQ_FREQ_REFUSED | rm.IRQ_FREQ_TIMEOUT | rm.IRQ_PHY_LOST):
            raise FlTestFailure(f"change to set {target}: IRQ_RAW {raw:#x}")
        if (st & rm.FREQ_STAT_ACTIVE) != target:
            raise FlTestFailure(f"change to set {target}: FREQ_STAT {st:#x}")
        fsp0, fsp1, _ = self.lists()
        self.check_list(since, fsp1 if target else fsp0, True,
                        f"change to set {target} (FSP_SEQ{target})", errs)

    async def sr_cycle(self):
        await self_refresh(self, True)
        await self.idle(200)
        await self_refresh(self, False)

    async def plain_exit(self, what, errs):
        since = len(self.events)
        await self.sr_cycle()
        await random_traffic(self, 1500, 0x600000)
        self.check_no_list(since, what, errs)

    async def apply_in_sr(self, what, errs):
        apb = self.apb
        await apb.write(rm.IRQ_RAW, rm.IRQ_TIMING_APPLIED | rm.IRQ_TIMING_ERR)
        since = len(self.events)
        await apb.write(rm.CTRL, self.tb.ctrl | rm.CTRL_TIMING_APPLY)
        await self_refresh(self, True)
        await wait_irq(self, rm.IRQ_TIMING_APPLIED, 4000, f"{what}: timing apply")
        raw = await apb.read(rm.IRQ_RAW)
        if raw & rm.IRQ_TIMING_ERR:
            raise FlTestFailure(f"{what}: IRQ_RAW.timing_err on a legal set and list "
                                f"({raw:#x})")
        await self.idle(200)
        await self_refresh(self, False)
        await random_traffic(self, 1500, 0x700000)
        _, _, apply_ = self.lists()
        self.check_list(since, apply_, False, f"{what} (APPLY_SEQ)", errs)

    async def body(self):
        apb = self.apb
        errs = []
        self.events = []
        self.dev.listeners.append(self.on_cmd)
        # Both sets carry the test's timing: the PHY model keeps the clocks at a change.
        self.phy.freq_change = keep_clocks
        reset_t = rm.timing_reset(self.cfg.DEVICE_X16)
        for name in [n for n, v in self.tb.timing.items() if reset_t[n] != v]:
            await apb.write(rm.t1_set(name), self.tb.timing[name])
        fsp0, fsp1, apply_ = self.lists()
        for k, (mr, v) in enumerate(fsp0):
            await apb.write(rm.fsp_seq(0, k), rm.init_entry(rm.OP_MRS, mr, v))
        for k, (mr, v) in enumerate(fsp1):
            await apb.write(rm.fsp_seq(1, k), rm.init_entry(rm.OP_MRS, mr, v))
        words = [rm.init_entry(rm.OP_MRS, mr, v) for mr, v in apply_]
        words.append(rm.init_entry(rm.OP_WAIT, 0, WAIT_NCK))
        await set_post_list(self, words)
        await apb.write(rm.FREQ_CFG, rm.freq_cfg(freq0=FREQ_INDEX[0], freq1=FREQ_INDEX[1],
                                                 seq0_len=len(fsp0), seq1_len=len(fsp1)))
        await random_traffic(self, 1500, 0x100000)
        await self.change(1, errs)
        await random_traffic(self, 1500, 0x200000)
        await self.plain_exit("set 1 active, self-refresh exit without apply", errs)
        await self.apply_in_sr("set 1 active, timing apply in self-refresh", errs)
        await self.change(0, errs)
        await random_traffic(self, 1500, 0x300000)
        await self.apply_in_sr("set 0 active again, timing apply in self-refresh", errs)
        self.logger.info("DRAM commands seen: %d; lists checked per rank after each exit",
                         len(self.events))
        if errs:
            raise FlTestFailure("\n".join(errs[:12]))
