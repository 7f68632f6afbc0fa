"""Fine-granularity refresh helpers shared by the tests that run the fixed 2x and 4x modes
(JESD79-4, "Fine Granularity Refresh Mode"; refresh unit page, "Fine-granularity refresh"):
an initialization sequence whose MR3 write selects the mode, and a change of mode at a
timing-set apply in self-refresh."""

from cocotb.triggers import ClockCycles

from dv.model import fl_regmap as rm

from .fl_base_test import FlTestFailure
from .fl_ctrl_helpers import self_refresh, set_post_list, wait_irq


def fgr_init_sequence(base_seq, mode):
    """The initialization sequence of base_seq() with MR3 A[8:6] set to the fixed mode `mode`
    (1: 2x, 2: 4x; JESD79-4, "Mode Register" MR3)."""
    def seq():
        out = []
        for e in base_seq():
            if (e >> 28) == rm.OP_MRS and ((e >> 24) & 0xF) == 3:
                e = rm.init_entry(rm.OP_MRS, 3, rm.mr3_value(mode))
            out.append(e)
        return out
    return seq


async def fgr_mode_apply(test, ref_value, mode):
    """Change to the fixed mode `mode` at a timing-set apply: REF = ref_value (its fgr_mode
    field is the new mode), MR3 A[8:6] in APPLY_SEQ (INIT_CTRL.apply_len = 1),
    CTRL.timing_apply, self-refresh by CTRL.sw_sr_req until IRQ_RAW.timing_applied, exit; waits
    for the device model to see the MR3."""
    apb = test.apb
    await apb.write(rm.REF, ref_value)
    await set_post_list(test, [rm.init_entry(rm.OP_MRS, 3, rm.mr3_value(mode))])
    await apb.write(rm.IRQ_RAW, 0x1FF)
    await apb.write(rm.CTRL, test.tb.ctrl | rm.CTRL_TIMING_APPLY)
    await self_refresh(test, True)
    await wait_irq(test, rm.IRQ_TIMING_APPLIED, 4000, "timing apply in self-refresh")
    await self_refresh(test, False)
    for _ in range(100):
        if all(rk.fgr == mode for rk in test.dev.ranks):
            return
        await ClockCycles(test.dut.core_clk, 20)
    raise FlTestFailure(f"no MRS to MR3 with {1 << mode}x mode after the self-refresh exit "
                        f"(device model modes {[rk.fgr for rk in test.dev.ranks]}): APPLY_SEQ "
                        f"not run")
