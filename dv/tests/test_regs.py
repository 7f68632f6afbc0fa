"""Register file over APB: reset values of the register map (identification, scheduler,
arbiter, address map, refresh, power, init control, the whole timing set), read-write and
byte-strobe behaviour, PSLVERR on unmapped addresses, read-only writes and non-secure writes
(with IRQ_RAW.apb_err, W1C), a refused overlapping MAP0 write (STATUS.map_err), and after
bring-up the active timing set equal to the shadow set."""

import pyuvm

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.model import fl_regmap as rm


@pyuvm.test()
class FlRegsTest(FlBaseTest):
    SEED = 151

    async def bring_up(self, start=True):
        await self.check_reset_values()
        await super().bring_up(start)

    async def check_reset_values(self):
        cfg = self.cfg
        apb = self.apb
        errs = []
        exp = {rm.ID: rm.ID_VALUE, rm.HW_CFG: rm.hw_cfg(cfg), rm.SCHED: rm.sched_reset(cfg),
               rm.HIST: rm.HIST_RESET, rm.ARB: rm.ARB_RESET, rm.ARB_WEIGHT: rm.ARB_WEIGHT_RESET,
               rm.MAP0: rm.map_reset(cfg)[0], rm.MAP1: rm.map_reset(cfg)[1],
               rm.MAP_LIMIT: cfg.MAP_LIMIT_RESET & 0xFFFFFFFF, rm.REF: rm.REF_RESET,
               rm.PWR0: rm.PWR0_RESET, rm.PWR1: rm.PWR1_RESET, rm.SCRUB: rm.SCRUB_RESET,
               rm.CTRLUPD: rm.CTRLUPD_RESET, rm.INIT_CTRL: rm.INIT_CTRL_RESET,
               rm.IRQ_EN: 0, rm.ECC_CE_CNT: 0, rm.ECC_UE_CNT: 0}
        for a, v in exp.items():
            got = await apb.read(a)
            if got != v:
                errs.append(f"{a:#05x}: {got:#010x}, expected {v:#010x}")
        ctrl = await apb.read(rm.CTRL)
        if ctrl not in (rm.CTRL_RESET_DOC_VALUE, rm.CTRL_RESET_DOC_FIELDS):
            errs.append(f"CTRL reset {ctrl:#010x}, expected {rm.CTRL_RESET_DOC_VALUE:#x} "
                        f"(or {rm.CTRL_RESET_DOC_FIELDS:#x}, the fields the map lists)")
        self.logger.info("CTRL reset value %#x", ctrl)
        for name, v in rm.timing_reset(cfg.DEVICE_X16).items():
            got = await apb.read(rm.t_shadow(name)) & 0xFFFF
            if got != v:
                errs.append(f"T_SHADOW {name}: {got}, expected {v}")
        # Read-write with byte strobes.
        await apb.write(rm.ARB_WEIGHT, 0x76543217)
        await apb.write(rm.ARB_WEIGHT, 0xAAAAAAA5, strb=0x1)
        got = await apb.read(rm.ARB_WEIGHT)
        if got != 0x765432A5:
            errs.append(f"ARB_WEIGHT after PSTRB=0x1 write: {got:#010x}, expected 0x765432a5")
        await apb.write(rm.ARB_WEIGHT, rm.ARB_WEIGHT_RESET)
        # Errors.
        _, e1 = await apb.read_err(0x7F0)
        e2 = await apb.write(rm.ID, 0, check=False)
        e3 = await apb.write(rm.SCRUB, 0x1234, prot=0x2, check=False)
        if not (e1 and e2 and e3):
            errs.append(f"PSLVERR: unmapped read {e1}, read-only write {e2}, non-secure write {e3}")
        if await apb.read(rm.SCRUB) != rm.SCRUB_RESET:
            errs.append("a non-secure write changed SCRUB")
        raw = await apb.read(rm.IRQ_RAW)
        if not raw & rm.IRQ_APB_ERR:
            errs.append(f"IRQ_RAW.apb_err not set ({raw:#x})")
        await apb.write(rm.IRQ_RAW, rm.IRQ_APB_ERR)
        if (await apb.read(rm.IRQ_RAW)) & rm.IRQ_APB_ERR:
            errs.append("IRQ_RAW.apb_err not cleared by W1C")
        # Overlapping MAP0: refused.
        m0 = rm.map_reset(cfg)[0]
        bad = (m0 & ~0x1F00) | ((m0 >> 16) & 0x1F) << 8
        await apb.write(rm.MAP0, bad)
        if await apb.read(rm.MAP0) != m0:
            errs.append("overlapping MAP0 write was taken")
        if not (await apb.read(rm.STATUS)) & rm.STATUS_MAP_ERR:
            errs.append("STATUS.map_err not set by an overlapping MAP0 write")
        await apb.write(rm.IRQ_RAW, 0x1FF)
        if errs:
            raise FlTestFailure("register checks:\n" + "\n".join(errs))

    async def body(self):
        for name, v in self.tb.timing.items():
            got = await self.apb.read(rm.t_active(name)) & 0xFFFF
            if got != v:
                raise FlTestFailure(f"T_ACTIVE {name} = {got} after init_start, shadow {v}")
        if not (await self.apb.read(rm.IRQ_RAW)) & rm.IRQ_INIT_DONE:
            raise FlTestFailure("IRQ_RAW.init_done not set after initialization")
