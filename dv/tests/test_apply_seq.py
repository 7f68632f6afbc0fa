"""Post-apply mode-register list with a timing-set apply in self-refresh (register map,
"Post-apply list" and "Timing set"; init unit page, "Rules and hazards", post-apply list).

A shadow set with another CAS latency, CAS write latency, write recovery and tCCD_L (CL 24,
CWL 18, tWR 26, tCCD_L 7, with tphy_wrlat and trddata_en moved along) is applied in
self-refresh with APPLY_SEQ = MR0 (CL, tWR, DLL reset), MR2 (CWL), MR6 (tCCD_L), ZQCL, WAIT 16
and INIT_CTRL.apply_len = 5. Random traffic runs before the apply and after the exit.

Checks: IRQ_RAW.timing_applied and no timing_err; T_ACTIVE = the new set; STATUS.mrs_busy seen
high after the exit and low again once the list and tDLLK are over; per rank, the commands
after its SRX start with exactly the list (MRS in order with the listed values, then the
ZQCL), before any other command to the rank; the device model, switched to the new set when
every rank entered self-refresh, checks every later command (tZQCL after the list's ZQCL,
tDLLK after the MR0 DLL reset, the mode registers against the new CL, CWL, tWR and tCCD_L at
every column command, so a list that is skipped or wrong fails there too)."""

import pyuvm
from cocotb.triggers import ClockCycles

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.env.fl_ctrl_helpers import (model_switch_at_sr, random_traffic, self_refresh,
                                    set_post_list, wait_irq)
from dv.model import fl_regmap as rm

NEW = {"CL": 24, "RDDATA_EN": 20, "CWL": 18, "PHY_WRLAT": 18, "WR": 26, "CCD_L": 7}
WAIT_NCK = 16


@pyuvm.test()
class FlApplySeqTest(FlBaseTest):
    SEED = 471

    def configure(self, tb):
        tb.stall = 0.1
        tb.regs[rm.IRQ_EN] = 0x1FF

    def apply_list(self, t):
        full = (1 << self.cfg.NUM_RANKS) - 1
        mrs = [(0, rm.mr0_value(t["CL"], t["WR"])), (2, rm.mr2_value(t["CWL"])),
               (6, rm.mr6_value(t["CCD_L"]))]
        words = [rm.init_entry(rm.OP_MRS, mr, v) for mr, v in mrs]
        words += [rm.init_entry(rm.OP_ZQCL, full, 0), rm.init_entry(rm.OP_WAIT, 0, WAIT_NCK)]
        return words, [("MRS", mr, v) for mr, v in mrs] + [("ZQCL", None, None)]

    def watch(self, e):
        r = e.get("rank")
        if r is None:
            return
        if e["cmd"] == "SRX" and self.armed:
            self.after[r] = []
        elif r in self.after and e["cmd"] != "SRX":
            self.after[r].append(e)

    async def body(self):
        apb = self.apb
        old = dict(self.tb.timing)
        new = dict(old, **NEW)
        self.after = {}
        self.armed = False
        self.dev.listeners.append(self.watch)
        await random_traffic(self, 2000, 0xA00000)
        words, want = self.apply_list(new)
        await set_post_list(self, words)
        for k, v in NEW.items():
            await apb.write(rm.t_shadow(k), v)
        await apb.write(rm.IRQ_RAW, 0x1FF)
        switched = model_switch_at_sr(self, new)
        self.expect_latencies(new)
        await apb.write(rm.CTRL, self.tb.ctrl | rm.CTRL_TIMING_APPLY)
        await self_refresh(self, True)
        await wait_irq(self, rm.IRQ_TIMING_APPLIED, 4000, "timing apply in self-refresh")
        raw = await apb.read(rm.IRQ_RAW)
        if raw & rm.IRQ_TIMING_ERR:
            raise FlTestFailure(f"IRQ_RAW.timing_err on a legal set with a legal post-apply "
                                f"list (IRQ_RAW {raw:#x})")
        self.armed = True
        await apb.write(rm.CTRL, self.tb.ctrl)
        busy_seen = False
        busy_end = None
        for _ in range(400):
            st = await apb.read(rm.STATUS)
            if st & rm.STATUS_MRS_BUSY:
                busy_seen = True
            elif busy_seen:
                busy_end = self.now_cycles()
                break
            await ClockCycles(self.dut.core_clk, 4)
        self.armed = False
        if not busy_seen:
            raise FlTestFailure("STATUS.mrs_busy never seen high after the self-refresh exit "
                                "with INIT_CTRL.apply_len 5")
        if busy_end is None:
            raise FlTestFailure("STATUS.mrs_busy still high 400 polls after the self-refresh "
                                "exit")
        act = {n: (await apb.read(rm.t_active(n))) & 0xFFFF for n in rm.T_FIELDS}
        diff = {n: (v, new[n]) for n, v in act.items() if v != new[n]}
        if diff:
            raise FlTestFailure(f"T_ACTIVE after the apply differs from the shadow set (read, "
                                f"set): {diff}")
        await random_traffic(self, 2000, 0xB00000)
        bad = []
        for r in range(self.cfg.NUM_RANKS):
            evs = self.after.get(r)
            if evs is None:
                bad.append(f"rank {r}: no SRX seen after the apply")
                continue
            got = [(e["cmd"], e.get("mr"), e.get("value")) for e in evs[:len(want)]]
            if got != want:
                bad.append(f"rank {r}: first commands after SRX "
                           f"{[(c, m, hex(v) if v is not None else None) for c, m, v in got]}, "
                           f"the post-apply list is "
                           f"{[(c, m, hex(v) if v is not None else None) for c, m, v in want]}")
        self.logger.info("post-apply list: device model switched at nCK %s, mrs_busy low at "
                         "cycle %s, commands after SRX per rank: %s", switched[:1], busy_end,
                         {r: [e["cmd"] for e in evs[:8]] for r, evs in self.after.items()})
        if bad:
            raise FlTestFailure("post-apply list: " + "; ".join(bad))
