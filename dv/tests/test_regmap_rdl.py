"""Every register of the register description (rtl/regs/fl_ddrc_regs.rdl, compiled here with
systemrdl-compiler for the configuration) against the register file over APB, with the rules of
doc/registers.rst. The rules are split over four simulations that run side by side, each from
its own reset (every APB access costs the same simulated time, so each holds about a quarter of
the accesses): this module (reset values, RO, W1C, non-secure and secure writes, W1P, tREFI = 0
at init_start, traffic and PERF_CTRL.snapshot), test_regmap_rw (RW fields),
test_regmap_pprot (reads with every PPROT value) and test_regmap_unmap (unmapped and
unaligned addresses); FlRegmapRdlTest.PARTS names the rules a module runs. The rules:
- the model's constants (dv/model/fl_regmap.py) agree with the description's offsets and resets;
- reset values: every bit of every register, before initialization (the page's reset value is
  the whole word: reserved bits, those that no field describes, read 0);
- reserved bits read 0 in every read of the RW and RO rules;
- RW fields: two patterns written and read back, then a write with a random PSTRB (only the
  strobed bytes change); fields absent in the configuration read 0; a write at a shadowed map
  register changes its shadow register only;
- RO registers: a write is refused with PSLVERR and changes nothing, and sets IRQ_RAW.apb_err;
- W1C: IRQ_RAW.apb_err stays on a write of 0, clears on a write of 1; IRQ_STATUS = RAW & EN;
- W1P: PERF_CTRL, ECC_INJ.arm, CTRL.map_apply and CTRL.timing_apply read 0 after a write of 1
  (the timing apply then waits for self-refresh: STATUS.timing_apply);
- PPROT: a write with PPROT[1] = 1 (non-secure) is refused (PSLVERR, IRQ_RAW.apb_err, register
  unchanged); reads with PPROT[1] = 1 and accesses with PPROT[0] or PPROT[2] are served;
- unmapped word addresses and unaligned addresses: PSLVERR, reads return 0;
- a shadow timing set with tREFI = 0 is refused at CTRL.init_start (IRQ_RAW.timing_err, the
  active set keeps its reset values) and initialization runs on the reset set;
- after bring-up, traffic on every port checked by the reference model; PERF_CTRL.snapshot:
  RD_LINES, WR_LINES and REFRESHES between the device model's counts since PERF_CTRL.clear
  just before and just after the snapshot write (once every written line is in the DRAM),
  CYCLES the time between the two writes; STATUS.ports_open set, and clear while CTRL.ctrl_en
  is clear."""

import pyuvm

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.model import fl_regdesc as rd
from dv.model import fl_regmap as rm

PPROT_PRIVILEGED = 0x1
PPROT_NONSECURE = 0x2
PPROT_INSTRUCTION = 0x4
WORDS = 1024  # 4 KiB of 32-bit registers
PERF_CYCLE_SLACK = 40  # two APB writes cross the clock domains at different points
PERF_WAIT_STEPS = 100


# The rules before initialization, in the order they run; a module runs those of its PARTS.
# Each rule leaves the registers it wrote at their reset values and IRQ_RAW.apb_err clear.
PRE_INIT = ("reset", "rw", "ro", "w1c", "prot_write", "prot_read", "unmapped", "w1p")


@pyuvm.test()
class FlRegmapRdlTest(FlBaseTest):
    SEED = 271
    # Rules of this module: PRE_INIT names, "init" (tREFI = 0 at init_start) and "traffic".
    PARTS = ("reset", "ro", "w1c", "prot_write", "w1p", "init", "traffic")

    def configure(self, tb):
        tb.stall = 0.1

    def err(self, msg):
        self.errors.append(msg)
        self.logger.error(msg)

    async def bring_up(self, start=True):
        unknown = set(self.PARTS) - set(PRE_INIT) - {"init", "traffic"}
        if unknown:
            raise FlTestFailure(f"PARTS names no rule: {', '.join(sorted(unknown))}")
        self.errors = []
        self.regs = rd.registers(self.cfg)
        self.by_name = {r.name: r for r in self.regs}
        self.check_model_constants()
        checks = {"reset": self.check_reset_values, "rw": self.check_rw, "ro": self.check_ro,
                  "w1c": self.check_w1c, "prot_write": self.check_prot_write,
                  "prot_read": self.check_prot_read, "unmapped": self.check_unmapped,
                  "w1p": self.check_w1p_before_init}
        for part in PRE_INIT:
            if part in self.PARTS:
                await checks[part]()
        if self.errors:
            raise FlTestFailure(f"{len(self.errors)} register errors before initialization:\n"
                                + "\n".join(self.errors[:24]))
        if "init" not in self.PARTS:
            await super().bring_up(start)
            return
        # tREFI = 0 in the shadow set: refused at init_start, the reset set stays active.
        refi = self.by_name[f"T_SHADOW{rm.T_INDEX['REFI']}"]
        await self.apb.write(rm.IRQ_RAW, 0xFFFFFFFF)
        await self.apb.write(refi.offset, 0)
        await super().bring_up(start)
        raw = await self.apb.read(rm.IRQ_RAW)
        act = await self.apb.read(rm.t_active("REFI"))
        if not raw & rm.IRQ_TIMING_ERR:
            self.err(f"tREFI = 0 at init_start: IRQ_RAW {raw:#x} without timing_err")
        if act != refi.reset:
            self.err(f"tREFI = 0 at init_start: T_ACTIVE tREFI {act}, expected the reset value "
                     f"{refi.reset} (active set unchanged)")
        await self.apb.write(refi.offset, refi.reset)

    # ------------------------------------------------------------------ helpers
    def check_reserved_zero(self, r, got, where):
        bits = got & r.reserved_bits
        if bits:
            self.err(f"{where} {r.name} @{r.offset:#05x}: reserved bits {bits:#010x} read 1 "
                     f"(read {got:#010x})")

    @staticmethod
    def absent_mask(r):
        m = 0
        for f in r.fields:
            if f.absent:
                m |= f.mask
        return m

    async def clear_irq(self):
        await self.apb.write(rm.IRQ_RAW, 0xFFFFFFFF)

    async def refused(self, what, addr, data, prot=0, strb=0xF):
        """A write that the page says is refused: PSLVERR and IRQ_RAW.apb_err."""
        await self.clear_irq()
        e = await self.apb.write(addr, data, strb=strb, prot=prot, check=False)
        raw = await self.apb.read(rm.IRQ_RAW)
        if not e:
            self.err(f"{what}: write {addr:#05x} = {data:#010x} not refused (no PSLVERR)")
        if not raw & rm.IRQ_APB_ERR:
            self.err(f"{what}: refused write {addr:#05x} did not set IRQ_RAW.apb_err "
                     f"(IRQ_RAW {raw:#x})")

    # ------------------------------------------------------------------ checks
    def check_model_constants(self):
        """fl_regmap.py follows the description (offsets, reset values)."""
        cfg = self.cfg
        for r in self.regs:
            v = getattr(rm, r.name, None)
            if isinstance(v, int) and v != r.offset:
                self.err(f"fl_regmap.{r.name} = {v:#05x}, description {r.offset:#05x}")
        for k, name in enumerate(rm.T_FIELDS):
            if rm.t_shadow(name) != self.by_name[f"T_SHADOW{k}"].offset:
                self.err(f"fl_regmap.t_shadow({name}) differs from T_SHADOW{k}")
            if rm.t_active(name) != self.by_name[f"T_ACTIVE{k}"].offset:
                self.err(f"fl_regmap.t_active({name}) differs from T_ACTIVE{k}")
            want = rm.timing_reset(cfg.DEVICE_X16)[name]
            if self.by_name[f"T_SHADOW{k}"].reset != want:
                self.err(f"timing reset {name}: model {want}, description "
                         f"{self.by_name[f'T_SHADOW{k}'].reset}")
        model = {"HW_CFG": rm.hw_cfg(cfg), "SCHED": rm.sched_reset(cfg), "HIST": rm.HIST_RESET,
                 "ARB": rm.ARB_RESET, "ARB_WEIGHT": rm.ARB_WEIGHT_RESET,
                 "MAP0": rm.map_reset(cfg)[0], "MAP1": rm.map_reset(cfg)[1],
                 "MAP2": rm.map2_reset(cfg), "MAP_LIMIT": cfg.MAP_LIMIT_RESET,
                 "REF": rm.REF_RESET, "PWR0": rm.PWR0_RESET, "PWR1": rm.PWR1_RESET,
                 "SCRUB": rm.SCRUB_RESET, "CTRLUPD": rm.CTRLUPD_RESET,
                 "INIT_CTRL": rm.INIT_CTRL_RESET, "CTRLUPD2": rm.CTRLUPD2_RESET,
                 "ODT_MAP": rm.odt_map_reset(cfg), "ROB_CAP0": rm.rob_cap_reset(cfg)[0],
                 "ROB_CAP1": rm.rob_cap_reset(cfg)[1], "URGENT_RSV": rm.urgent_rsv_reset(cfg),
                 "CTRL": rm.CTRL_RESET_DOC_VALUE, "ID": rm.ID_VALUE}
        for name, v in model.items():
            if self.by_name[name].reset != v:
                self.err(f"reset {name}: model {v:#010x}, description "
                         f"{self.by_name[name].reset:#010x}")

    async def check_reset_values(self):
        for r in self.regs:
            want = r.reset  # W1P and absent fields 0, reserved bits 0
            got = await self.apb.read(r.offset)
            if got != want:
                self.err(f"reset {r.name} @{r.offset:#05x}: {got:#010x}, expected {want:#010x} "
                         f"(reserved bits {r.reserved_bits:#010x} read 0)")

    def rw_registers(self):
        return [r for r in self.regs if r.mask(rd.RW)]

    async def check_rw(self):
        rnd = self.tb.rnd
        for r in self.rw_registers():
            rw = r.mask(rd.RW)
            absent = self.absent_mask(r)
            keep = r.reset & ~(rw | r.mask(rd.W1P, rd.W1C))
            rd_at = self.by_name[r.shadow].offset if r.shadow else r.offset
            written = None
            for pattern in (rnd.getrandbits(32), None):
                pattern = pattern if pattern is not None else ~written & 0xFFFFFFFF
                pattern = self.legal(r, pattern)
                written = pattern
                value = keep | (pattern & (rw | absent))
                await self.apb.write(r.offset, value)
                got = await self.apb.read(rd_at)
                self.check_reserved_zero(self.by_name[r.shadow] if r.shadow else r, got, "RW")
                if (got ^ (pattern & rw)) & (rw | absent):
                    self.err(f"RW {r.name}: wrote {value:#010x}, read {got:#010x} at "
                             f"{rd_at:#05x} (RW bits {rw:#010x}, absent bits {absent:#010x})")
            await self.check_reserved(r, rd_at, written & rw)
            strb = rnd.randint(1, 14)
            new = self.legal(r, rnd.getrandbits(32))
            await self.apb.write(r.offset, keep | (new & rw), strb=strb)
            bytes_mask = sum(0xFF << (8 * i) for i in range(4) if strb >> i & 1)
            want = ((written & rw & ~bytes_mask) | (new & rw & bytes_mask))
            got = await self.apb.read(rd_at)
            if (got ^ want) & rw:
                self.err(f"PSTRB {strb:#x} {r.name}: read {got:#010x}, expected {want:#010x}")
            if r.shadow:
                act = await self.apb.read(r.offset)
                if (act ^ r.reset) & rw:
                    self.err(f"{r.name}: a write changed the active value ({act:#010x}; the "
                             f"write goes to {r.shadow})")
            await self.apb.write(r.offset, r.reset)

    @staticmethod
    def legal(r, pattern):
        """pattern with every field that holds its reserved encoding (fl_reserved) moved to
        the encoding below it."""
        for f in r.fields:
            if f.reserved is not None and (pattern & f.mask) >> f.lsb == f.reserved:
                pattern = (pattern & ~f.mask) | (((f.reserved - 1) << f.lsb) & f.mask)
        return pattern

    async def check_reserved(self, r, rd_at, before):
        """A write of a field's reserved encoding leaves that field as it was (register
        description, fl_reserved); the other fields are written."""
        for f in r.fields:
            if f.reserved is None or f.access != rd.RW or f.absent:
                continue
            value = (before & ~f.mask) | (f.reserved << f.lsb)
            await self.apb.write(r.offset, value)
            got = await self.apb.read(rd_at)
            if (got ^ before) & f.mask:
                self.err(f"RW {r.name}.{f.name}: a write of the reserved value {f.reserved} "
                         f"read back {(got & f.mask) >> f.lsb}, expected the previous "
                         f"{(before & f.mask) >> f.lsb}")
            await self.apb.write(r.offset, before)

    async def check_ro(self):
        for r in self.regs:
            if r.access != rd.RO:
                continue
            before = await self.apb.read(r.offset)
            await self.refused(f"RO {r.name}", r.offset, ~before & 0xFFFFFFFF)
            after = await self.apb.read(r.offset)
            self.check_reserved_zero(r, before, "RO")
            self.check_reserved_zero(r, after, "RO")
            if after != before and r.name not in ("STATUS", "IRQ_STATUS"):
                self.err(f"RO {r.name}: a refused write changed it ({before:#010x} -> "
                         f"{after:#010x})")

    async def check_w1c(self):
        apb = self.apb
        await self.refused("W1C set-up", rm.ID, 0)
        await apb.write(rm.IRQ_EN, rm.IRQ_APB_ERR)
        st = await apb.read(rm.IRQ_STATUS)
        if st != rm.IRQ_APB_ERR:
            self.err(f"IRQ_STATUS {st:#x} with IRQ_RAW.apb_err set and only it enabled")
        await apb.write(rm.IRQ_RAW, 0)
        if not await apb.read(rm.IRQ_RAW) & rm.IRQ_APB_ERR:
            self.err("IRQ_RAW.apb_err cleared by a write of 0")
        await apb.write(rm.IRQ_RAW, rm.IRQ_APB_ERR)
        raw = await apb.read(rm.IRQ_RAW)
        if raw & rm.IRQ_APB_ERR:
            self.err(f"IRQ_RAW.apb_err not cleared by a write of 1 ({raw:#x})")
        if await apb.read(rm.IRQ_STATUS):
            self.err("IRQ_STATUS not 0 after the clear")
        await apb.write(rm.IRQ_EN, 0)

    async def check_prot_write(self):
        """Writes with PPROT[1] = 1 refused; writes with PPROT[0] or PPROT[2] served."""
        apb = self.apb
        for r in self.rw_registers():
            rw = r.mask(rd.RW)
            rd_at = self.by_name[r.shadow].offset if r.shadow else r.offset
            before = await apb.read(rd_at)
            await self.refused(f"non-secure write {r.name}", r.offset,
                               (before ^ rw) & ~r.mask(rd.W1P), prot=PPROT_NONSECURE)
            if await apb.read(rd_at) != before:
                self.err(f"non-secure write changed {r.name}")
        scrub = self.by_name["SCRUB"]
        for prot in (PPROT_PRIVILEGED, PPROT_INSTRUCTION, PPROT_PRIVILEGED | PPROT_INSTRUCTION):
            e = await apb.write(scrub.offset, 0x123 + prot, prot=prot, check=False)
            got = await apb.read(scrub.offset)
            if e or got != 0x123 + prot:
                self.err(f"secure write with PPROT {prot:#x}: PSLVERR {e}, SCRUB {got:#x}")
        await apb.write(scrub.offset, scrub.reset)

    async def check_prot_read(self):
        """Reads with PPROT[1] = 1, alone and with PPROT[0] or PPROT[2], served."""
        apb = self.apb
        for prot in (PPROT_NONSECURE, PPROT_NONSECURE | PPROT_PRIVILEGED,
                     PPROT_NONSECURE | PPROT_INSTRUCTION):
            for r in self.regs:
                if r.name in ("STATUS", "IRQ_RAW", "IRQ_STATUS"):
                    continue
                want = await apb.read(r.offset)
                got, e = await apb.read_err(r.offset, prot=prot)
                if e or got != want:
                    self.err(f"read {r.name} with PPROT {prot:#x}: PSLVERR {e}, {got:#010x} "
                             f"(secure read {want:#010x}); the register map refuses only "
                             f"non-secure writes")
                    break

    async def check_unmapped(self):
        apb = self.apb
        mapped = {r.offset for r in self.regs}
        n = 0
        await self.clear_irq()
        for w in range(WORDS):
            a = 4 * w
            if a in mapped:
                continue
            data, e = await apb.read_err(a)
            ew = await apb.write(a, 0xFFFFFFFF, check=False)
            n += 1
            if not e or data or not ew:
                self.err(f"unmapped {a:#05x}: read PSLVERR {e} data {data:#x}, write PSLVERR "
                         f"{ew}")
        for r in self.regs[:8]:
            for off in (1, 2, 3):
                data, e = await apb.read_err(r.offset + off)
                if not e or data:
                    self.err(f"unaligned read {r.offset + off:#05x}: PSLVERR {e}, data {data:#x}")
        if not await apb.read(rm.IRQ_RAW) & rm.IRQ_APB_ERR:
            self.err("unmapped accesses did not set IRQ_RAW.apb_err")
        await self.clear_irq()
        self.logger.info("%d unmapped word addresses refused", n)

    async def check_w1p_before_init(self):
        apb = self.apb
        await apb.write(rm.PERF_CTRL, 0x3)
        self.t_perf_clear = self.now_cycles()
        if await apb.read(rm.PERF_CTRL):
            self.err("PERF_CTRL (W1P) does not read 0")
        await apb.write(rm.ECC_INJ, 0x1)  # arm with empty masks: flips nothing
        if await apb.read(rm.ECC_INJ) & 0x1:
            self.err("ECC_INJ.arm (W1P) does not read 0")
        await apb.write(rm.CTRL, rm.CTRL_RESET_DOC_VALUE | rm.CTRL_MAP_APPLY)
        ctrl = await apb.read(rm.CTRL)
        if ctrl != rm.CTRL_RESET_DOC_VALUE:
            self.err(f"CTRL after map_apply {ctrl:#010x}, expected {rm.CTRL_RESET_DOC_VALUE:#x}")
        st = await apb.read(rm.STATUS)
        if st & rm.STATUS_MAP_ERR:
            self.err(f"map_apply of the reset map before initialization refused: STATUS {st:#x}")

    # ------------------------------------------------------------------ after bring-up
    async def check_perf(self):
        """PERF_CTRL.snapshot after the traffic: the counters since the clear before
        initialization against the device model (lines of data, refreshes) and the cycle
        count (within the APB crossing time)."""
        await self.drain()
        # Posted writes may still sit in the write buffer: wait until the DRAM has them all.
        for _ in range(PERF_WAIT_STEPS):
            if self.dev.stats["wr_beats"] // 8 >= self.lines_written:
                break
            await self.idle(100)

        def counts():
            st = self.dev.stats
            return {"PERF_RD_LINES": st["rd_beats"] // 8, "PERF_WR_LINES": st["wr_beats"] // 8,
                    "PERF_REFRESHES": st["REF"]}

        before = counts()
        await self.apb.write(rm.PERF_CTRL, 0x1)
        t_snap = self.now_cycles()
        after = counts()
        for name in before:
            got = await self.apb.read(self.by_name[name].offset)
            if not before[name] <= got <= after[name]:
                self.err(f"{name} {got} after the snapshot, device model {before[name]} before "
                         f"the snapshot write and {after[name]} after it")
        cyc = await self.apb.read(rm.PERF_CYCLES)
        span = t_snap - self.t_perf_clear
        if abs(cyc - span) > PERF_CYCLE_SLACK:
            self.err(f"PERF_CYCLES {cyc}, {span} core cycles between the clear and the snapshot "
                     f"writes (+-{PERF_CYCLE_SLACK})")

    async def body(self):
        if "traffic" in self.PARTS:
            await self.traffic()
        if self.errors:
            raise FlTestFailure(f"{len(self.errors)} register errors:\n"
                                + "\n".join(self.errors[:24]))

    async def traffic(self):
        g = self.gen
        cfg = self.cfg
        bursts = []
        for p in range(cfg.NUM_PORTS):
            base = 0x40000 * (p + 1)
            data = bytes(self.tb.rnd.getrandbits(8) for _ in range(256))
            bursts.append(g.write(p, base, data, axi_id=1))
        self.lines_written = cfg.NUM_PORTS * 256 // cfg.LINE_BYTES
        await self.run_bursts(bursts)
        await self.run_bursts([g.read(p, 0x40000 * (p + 1), 256, axi_id=2)
                               for p in range(cfg.NUM_PORTS)])
        await self.check_perf()
        # STATUS.ports_open: ctrl_en set, initialization done, training over (or not run).
        ctrl = await self.apb.read(rm.CTRL)
        st_on = await self.apb.read(rm.STATUS)
        await self.apb.write(rm.CTRL, ctrl & ~rm.CTRL_EN)
        st_off = await self.apb.read(rm.STATUS)
        await self.apb.write(rm.CTRL, ctrl)
        if not st_on & rm.STATUS_PORTS_OPEN or st_off & rm.STATUS_PORTS_OPEN:
            self.err(f"STATUS.ports_open: {st_on:#x} with ctrl_en set, {st_off:#x} with ctrl_en "
                     f"clear (the ports pass requests on only with ctrl_en)")
        # W1P timing_apply: reads 0, the apply waits for self-refresh (STATUS.timing_apply).
        await self.apb.write(rm.CTRL, ctrl | rm.CTRL_TIMING_APPLY)
        after = await self.apb.read(rm.CTRL)
        st = await self.apb.read(rm.STATUS)
        if after != ctrl:
            self.err(f"CTRL after timing_apply {after:#010x}, expected {ctrl:#010x}")
        if not st & (1 << 6):
            self.err(f"STATUS.timing_apply not pending after CTRL.timing_apply ({st:#x})")
