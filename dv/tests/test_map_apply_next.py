"""Address-map apply as the very next APB access after a shadow write (register map,
"Scheduler, arbiter, address map": shadow and active map; address mapper unit page, "Mapping";
register file unit page, "Rules"). The legality of a map is the register map's rule, written
here from that text: widths in range (row_w 1 .. ROW_W, col_w 4 .. COL_W), the rank, bank-group,
bank, row and column fields neither overlap nor leave the low RANK_BITS + BG_W + BA_W + row_w +
col_w - 3 bits, the bank-group XOR bits [bg_xor_pos +: BG_W] inside the row field, MAP_LIMIT a
multiple of 4 KiB of lines and at most 2^(that width) lines. With refresh and ZQ off and the
write watermarks at 1/0, an idle controller has nothing outstanding, so every apply below is
taken or refused on the shadow set alone. Cases, each with CTRL.map_apply written as the APB
access right after the last shadow write (no access between them):
- one shadow register made illegal (fields overlapping in MAP0, XOR bits outside the row field
  in MAP1_SH, MAP_LIMIT not a multiple of 4 KiB, row width 0 in MAP2, column width 3 in
  MAP2_SH): the apply is refused (IRQ_RAW.map_err, STATUS.map_err, active set unchanged);
- the same register written back to its legal value: the apply is taken (no IRQ_RAW.map_err,
  STATUS.map_err low, active set unchanged);
- a new legal map written in an order whose set before the last write is illegal: the apply is
  taken, the active registers read the new map, and lines written on every port land at the
  DRAM location the address map model gives for it (device model) and read back (reference
  model); then back to the reset map the same way, with MAP0 as the last write."""

import pyuvm

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.model import fl_regmap as rm
from dv.model.fl_addr_map import FlAddrMap

WAIT_STEPS = 40
MAP_REGS = (rm.MAP0, rm.MAP1, rm.MAP_LIMIT, rm.MAP2)


@pyuvm.test()
class FlMapApplyNextTest(FlBaseTest):
    SEED = 691

    def configure(self, tb):
        # Write watermarks 1/0: an idle controller holds no write. Refresh and ZQ off: no
        # maintenance command makes the controller busy at an apply.
        tb.sched = (rm.sched_reset(tb.cfg) & 0x0000FFFF) | (1 << 16)
        tb.ctrl &= ~(rm.CTRL_REF_EN | rm.CTRL_ZQ_EN)
        tb.stall = 0.1
        tb.watchdog_cycles = 150000

    # ------------------------------------------------------------------ legality (spec)
    def legal(self, m0, m1, limit, m2):
        cfg = self.cfg
        row_w = m2 & 0x1F
        col_w = (m2 >> 8) & 0xF
        if not 1 <= row_w <= cfg.ROW_W or not 4 <= col_w <= cfg.COL_W:
            return False
        width = cfg.RANK_BITS + cfg.BG_W + cfg.BA_W + row_w + col_w - 3
        fields = [(m0 & 0x1F, cfg.RANK_BITS), ((m0 >> 8) & 0x1F, cfg.BG_W),
                  ((m0 >> 16) & 0x1F, cfg.BA_W), ((m0 >> 24) & 0x1F, row_w),
                  (m1 & 0x1F, col_w - 3)]
        used = 0
        for pos, w in fields:
            bits = ((1 << w) - 1) << pos
            if pos + w > width or used & bits:
                return False
            used |= bits
        if (m1 >> 8) & 1 and ((m1 >> 16) & 0x1F) + cfg.BG_W > row_w:
            return False
        return limit % rm.map_limit_granule(cfg) == 0 and limit <= 1 << width

    def tile(self, order):
        """(MAP0, MAP1) with the fields packed LSB first in the given order, XOR off."""
        cfg = self.cfg
        widths = {"rank": cfg.RANK_BITS, "bg": cfg.BG_W, "ba": cfg.BA_W,
                  "col": cfg.COL_W - 3, "row": cfg.ROW_W}
        pos = {}
        p = 0
        for f in order:
            pos[f] = p
            p += widths[f]
        rank = pos["rank"] if cfg.RANK_BITS else 0
        return rank | (pos["bg"] << 8) | (pos["ba"] << 16) | (pos["row"] << 24), pos["col"]

    # ------------------------------------------------------------------ register access
    async def active(self):
        return tuple([await self.apb.read(r) for r in MAP_REGS])

    async def apply_after(self, writes):
        """IRQ_RAW.map_err cleared, the shadow writes, then CTRL.map_apply as the very next
        access; returns (STATUS, IRQ_RAW, active set) read after it."""
        apb = self.apb
        await apb.write(rm.IRQ_RAW, rm.IRQ_MAP_ERR)
        for a, v in writes:
            await apb.write(a, v)
        await apb.write(rm.CTRL, self.tb.ctrl | rm.CTRL_MAP_APPLY)
        st = await apb.read(rm.STATUS)
        raw = await apb.read(rm.IRQ_RAW)
        return st, raw, await self.active()

    # ------------------------------------------------------------------ traffic
    async def lines_through(self, m0, m1, base, errs, what):
        """Lines written on every port land where the map model puts them; read back."""
        cfg = self.cfg
        g = self.gen
        lb = cfg.LINE_BYTES
        wb = cfg.WORD_BYTES
        amap = FlAddrMap(cfg, m0, m1)
        addrs = [base + k * (0x1000 + 5 * lb) for k in range(2 * cfg.NUM_PORTS)]
        datas = [bytes(self.tb.rnd.getrandbits(8) for _ in range(lb)) for _ in addrs]
        await self.run_bursts([g.write(k % cfg.NUM_PORTS, a, d, axi_id=k % 4)
                               for k, (a, d) in enumerate(zip(addrs, datas))])
        for a, d in zip(addrs, datas):
            rk, bg, ba, row, col = amap.map(a >> cfg.OFF_BITS)
            for _ in range(WAIT_STEPS):
                got = [self.dev.peek_beat(rk, bg, ba, row, col + w)[0]
                       for w in range(lb // wb)]
                want = [int.from_bytes(d[w * wb:(w + 1) * wb], "little")
                        for w in range(lb // wb)]
                if got == want:
                    break
                await self.idle(50)
            else:
                errs.append(f"{what}: line {a:#x} is not at rank {rk} bg {bg} ba {ba} row "
                            f"{row:#x} col {col:#x}, its location under the applied map")
                break
        await self.run_bursts([g.read((k + 1) % cfg.NUM_PORTS, a, lb, axi_id=k % 4)
                               for k, a in enumerate(addrs)])
        await self.drain()

    # ------------------------------------------------------------------ test
    async def body(self):
        cfg = self.cfg
        errs = []
        full = cfg.MAP_LIMIT_RESET
        gran = rm.map_limit_granule(cfg)
        m2 = rm.map2_reset(cfg)
        s0, s1 = rm.map_reset(cfg)
        good = (s0, s1, full, m2)
        if not self.legal(*good):
            raise FlTestFailure(f"test: reset map {[hex(x) for x in good]} not legal by the rule")
        await self.drain()
        act = await self.active()
        if act != good:
            raise FlTestFailure(f"active map {[hex(x) for x in act]} after bring-up, reset "
                                f"values {[hex(x) for x in good]}")
        bg_at_ba = (s0 & ~(0x1F << 8)) | (((s0 >> 16) & 0x1F) << 8)
        xor_out = (s1 & ~(0x1F << 16)) | (1 << 8) | ((cfg.ROW_W - cfg.BG_W + 1) << 16)
        cases = [
            ("MAP0: bank group at the bank's position", rm.MAP0, 0, bg_at_ba),
            ("MAP1_SH: XOR bits outside the row field", rm.MAP1_SH, 1, xor_out),
            ("MAP_LIMIT: not a multiple of 4 KiB", rm.MAP_LIMIT, 2, full - gran + 1),
            ("MAP2: row width 0", rm.MAP2, 3, m2 & ~0x1F),
            ("MAP2_SH: column width 3", rm.MAP2_SH, 3, (m2 & ~0xF00) | (3 << 8)),
        ]
        for what, addr, k, bad in cases:
            regs = list(good)
            regs[k] = bad
            if self.legal(*regs):
                raise FlTestFailure(f"test: case '{what}' is legal by the rule")
            st, raw, act = await self.apply_after([(addr, bad)])
            if not raw & rm.IRQ_MAP_ERR or not st & rm.STATUS_MAP_ERR or act != good:
                errs.append(f"{what}, apply as the next access: not refused (STATUS {st:#x}, "
                            f"IRQ_RAW {raw:#x}, active {[hex(x) for x in act]})")
            st, raw, act = await self.apply_after([(addr, good[k])])
            if raw & rm.IRQ_MAP_ERR or st & rm.STATUS_MAP_ERR or act != good:
                errs.append(f"{what}, legal value written back, apply as the next access: "
                            f"refused or wrong (STATUS {st:#x}, IRQ_RAW {raw:#x}, active "
                            f"{[hex(x) for x in act]})")
            self.logger.info("%s: apply as the next access checked", what)
        rank = ["rank"] if cfg.RANK_BITS else []
        t0, t1 = self.tile(["ba", "bg", "col"] + rank + ["row"])
        moves = [
            ("bank first, MAP1 last", (t0, t1), [(rm.MAP0, t0), (rm.MAP1, t1)]),
            ("reset map, MAP0 last", (s0, s1), [(rm.MAP1_SH, s1), (rm.MAP0_SH, s0)]),
        ]
        base = 0x100000
        cur = good
        for what, (n0, n1), writes in moves:
            mid = [cur[0], cur[1], full, m2]
            mid[0 if writes[0][0] in (rm.MAP0, rm.MAP0_SH) else 1] = writes[0][1]
            if self.legal(*mid) or not self.legal(n0, n1, full, m2):
                raise FlTestFailure(f"test: move '{what}' has a legal set before its last "
                                    f"write, or an illegal target")
            st, raw, act = await self.apply_after(writes)
            want = (n0, n1, full, m2)
            if raw & rm.IRQ_MAP_ERR or st & rm.STATUS_MAP_ERR or act != want:
                errs.append(f"{what}: legal map completed by the last write, apply as the next "
                            f"access: refused or wrong (STATUS {st:#x}, IRQ_RAW {raw:#x}, "
                            f"active {[hex(x) for x in act]}, expected "
                            f"{[hex(x) for x in want]})")
                break
            cur = want
            self.sb.ref.map_limit = full
            await self.lines_through(n0, n1, base, errs, what)
            base += 0x40000
            self.logger.info("%s: taken, MAP0 %#x MAP1 %#x", what, n0, n1)
        if errs:
            raise FlTestFailure("\n".join(errs[:16]))
