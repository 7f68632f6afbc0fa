"""Steps of the write-latency tests: apply a whole timing set in self-refresh (register map,
"Timing set": shadow fields, CTRL.timing_apply, CTRL.sw_sr_req, IRQ_RAW.timing_applied; with a
post-apply list of mode-register writes when the set changes a latency that a mode register
holds, register map, "Post-apply list"), with the device model and the DFI checker switched to
the new set at the moment the register map applies it; and count the WR commands that the
device model saw, with the pairs of WRs one core cycle apart (a line whose data is placed
early and held in the DFI data registers is visible only when the next line follows at once);
run one sequence per port to its end."""

import cocotb

from dv.model import fl_regmap as rm

from .fl_base_test import FlTestFailure
from .fl_ctrl_helpers import model_switch_at_sr, self_refresh, set_post_list, wait_irq

# JEDEC DDR4 SDRAM standard, "Mode Register" MR2 and "Mode Register Set Command Cycle Time":
# the MRS takes tMOD before a non-MRS command; the sequencer waits that long itself, the WAIT
# after the list is margin for the device model's check.
POST_WAIT_NCK = 24


def mr2_list(timing):
    """Post-apply list that writes MR2 with the set's CAS write latency."""
    return [rm.init_entry(rm.OP_MRS, 2, rm.mr2_value(timing["CWL"])),
            rm.init_entry(rm.OP_WAIT, 0, POST_WAIT_NCK)]


async def apply_timing_set(test, old, new, what, post=()):
    """Writes every field of `new` that differs from `old` (the set in use) into T_SHADOW,
    sets the post-apply list `post`, requests the apply and enters self-refresh; the device
    model and the DFI checker take `new` when the last rank enters self-refresh. Checks
    timing_applied without timing_err and the T_ACTIVE fields written (the whole set's load
    is test_timing_apply's), then leaves self-refresh."""
    apb = test.apb
    changed = [n for n, v in new.items() if old.get(n) != v]
    for name in changed:
        await apb.write(rm.t_shadow(name), new[name])
    await set_post_list(test, list(post))
    await apb.write(rm.IRQ_RAW, 0x1FF)
    switched = model_switch_at_sr(test, new)
    test.expect_latencies(new)
    await apb.write(rm.CTRL, test.tb.ctrl | rm.CTRL_TIMING_APPLY)
    await self_refresh(test, True)
    await wait_irq(test, rm.IRQ_TIMING_APPLIED, 4000, f"apply of {what}")
    raw = await apb.read(rm.IRQ_RAW)
    if raw & rm.IRQ_TIMING_ERR:
        raise FlTestFailure(f"{what}: IRQ_RAW.timing_err on a set inside the datapath limits "
                            f"(IRQ_RAW {raw:#x})")
    if not switched:
        raise FlTestFailure(f"{what}: timing_applied without every rank in self-refresh")
    act = {n: (await apb.read(rm.t_active(n))) & 0xFFFF for n in changed}
    diff = {n: (v, new[n]) for n, v in act.items() if v != new[n]}
    if diff:
        raise FlTestFailure(f"{what}: T_ACTIVE after the apply differs from the set (read, "
                            f"set): {diff}")
    await apb.write(rm.IRQ_RAW, 0x1FF)
    await self_refresh(test, False)
    await set_post_list(test, [])


async def run_seqs(test, seqs):
    """Starts sequence seqs[p] on port p's sequencer and waits for all of them."""
    tasks = [cocotb.start_soon(s.start(test.env.agents[p].seqr)) for p, s in enumerate(seqs)]
    for t in tasks:
        await t


class FlWrCount:
    """WR commands seen by the device model (listener), by the timing set in use: total and
    pairs one core cycle apart (each WR of a pair in the next cycle of the other)."""

    def __init__(self):
        self.label = None
        self.last = None
        self.wr = {}
        self.pairs = {}

    def start(self, label):
        self.label = label
        self.last = None
        self.wr.setdefault(label, 0)
        self.pairs.setdefault(label, 0)

    def event(self, e):
        if e["cmd"] != "WR" or self.label is None:
            return
        c = e["t"] >> 2
        self.wr[self.label] += 1
        if self.last is not None and c == self.last + 1:
            self.pairs[self.label] += 1
        self.last = c
