"""A read that waits on the fill of a partially written buffer line: its latency, and its data.

Each sample: a full line X is written to DRAM first (its DRAM bytes are known); then a port
writes one whole ECC word of X (a narrow write whose strobes leave the rest of the line to
DRAM, and no partial ECC word, so the write itself needs no fill), and another port reads the
whole line X. The read hits the partial line before its WR: the write buffer answers it with a
forward after a fill (write buffer unit page, "Read check"), the fill RD is a read-class
command ("Fill priority"), and the landed fill is merged within the page's bound ("Progress").
Two phases:

(a) the controller otherwise idle. The write drains at once when no read is available
    (scheduler unit page, "Served queue"), so the read is issued 0 to 5 core cycles after the
    write: a sample counts when the grant record shows the read granted after the write and the
    DDR4 device model sees the fill RD of X before X's WR (otherwise the read was served before
    the write, or from DRAM behind the WR, and is not counted);
(b) the other ports streaming sequential 256-byte reads at full rate (each its read limit in
    flight) in banks other than X's, so X's row stays open; samples are taken and counted as in
    (a). At camera-soc five ports keep reads available, so the write waits in the buffer; at
    doorbell-cam the one other port (64 bits at the port clock) leaves gaps in which the write
    drains, and fewer samples count. The samples of a round stay below the write queue's high
    watermark (no drain meets the fill); the streams stop between rounds and the buffer
    drains.

Refresh and ZQ calibration are off, and auto-precharge is off, so that X's row, opened by the WR
of the full line, stays open: the page's timing is for "the line's row open" (with the row
closed the fill's ACT is a write-queue row candidate, which the page lists under "Not covered").

Measured: from the core cycle the AR word leaves the reading port's AR asynchronous FIFO to the
core cycle its first R beat enters the R FIFO (the points of the idle row-hit latency, the
architecture document's "Data path of a read"); mean and worst per phase; the AXI AR to first R
handshake (clock crossings included) is printed too.

Bound (fill_bound()), core cycles from the AR FIFO pop (cycle 0), reset timing set of dv/model
(CL 22, tRDDATA_EN 18, tPHY_RDLAT 8, tCCD_L 8, tRTRS 2 nCK; 1:4, so read latency L =
ceil((tRDDATA_EN + tPHY_RDLAT) / 4) = 7 cycles):

- g: the read's grant register (architecture document, read budget: cycle 1). In (b) the grant
  waits for the read queue and ROB room that the streams hold; the port arbiter page gives no
  bound for that wait, so it is measured (grant record) and added: g = AR pop + 1 + W.
- read check in stage M = g + 2 (read budget: mapper g + 1, CAM compare g + 2);
- fill RD on the command bus at M + 3 (write buffer page, "Fill priority", timing of a read that
  hits a partial line, row open), plus S in (b): the fill is taken before the read queue's
  candidates of its class, but the RD of the previous cycle may be in its bank group (tCCD_L)
  or the other rank (BL/2 + tRTRS): S = ceil(max(tCCD_L, BL/2 + tRTRS) / 4) - 1 = 1; S = 0 in (a);
- fill data: RD on the DFI one cycle later, then L, then two cycles (read budget: last phase
  captured, ECC decode registered): fill_valid f = M + 3 + S + 1 + L + 2;
- merge (fc_valid) at the latest f + 5 + 5 k + A + B ("Progress"), with k = 0, A = 0 (one fill in
  flight) and B = 0 (no drain or forward of another line uses the RAM banks: the streams read
  DRAM lines the buffer does not hold and no other write is buffered): m <= f + 5;
- wb_fwd_ok from m + 1; the forward follows as for a complete line: request registered m + 2
  and accepted (read queue page, "Latency"), data to the ROB m + 4 (write buffer page,
  "Latency"), ROB release m + 5, first R beat into the R FIFO m + 6 (read budget). In (b) two
  more terms of the DFI unit page ("Read reorder buffer"): the ROB writes a forward only in a
  cycle without a DRAM line, so the forward waits Q cycles, Q = the run of consecutive cycles
  with a RD on the DFI (device model) from the forward's latest arrival (fill RD + 9 cycles,
  DFI-relative: the DRAM lines reach the ROB with the fill's latency); and the release is one
  line per cycle in round robin over the requesters, so up to NUM_PORTS others (the other ports
  and the maintenance requester) go first;
- plus the read budget's 3 spare cycles.

(a): 1 + 2 + 3 + 1 + 7 + 2 + 5 + 6 + 3 = 30 core cycles. (b): 30 + W + 1 + Q + NUM_PORTS per
sample.

Data: the scoreboard checks every beat against the reference model; the test also compares each
fill sample's line with the merged line it computes itself (the full line's bytes with the
narrow word replaced)."""

import math

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.env.fl_grant_monitor import (COUNT_MOD, LADDR_MASK, REC_COUNT, REC_RD_LADDR, REC_RD_REQ,
                                     REC_RD_VALID, REC_WR_LADDR, REC_WR_REQ, REC_WR_VALID,
                                     REQ_MASK)
from dv.model import fl_regmap as rm
from dv.model.fl_addr_map import FlAddrMap

BL_HALF = 4
# The latest arrival of the forward at the ROB, in DFI cycles after the fill RD: fill data
# (the same latency as any line), merge at most 5 later, forward data 4 after the merge.
FWD_AT_ROB = 9
# The grant record (tb_grant) is a register loaded from the grant register, and the probe reads
# it at the clock edge after it changes: the grant register's cycle is the record's cycle - 2.
REC_LAG = 2
# The read is issued 0 to DELAY_MAX core cycles after the narrow write (see the module text).
DELAY_MAX = 5


@pyuvm.test()
class FlFillWaitTest(FlBaseTest):
    SEED = 361

    def configure(self, tb):
        tb.stall = 0.0
        tb.ctrl &= ~(rm.CTRL_AP_EN | rm.CTRL_REF_EN | rm.CTRL_ZQ_EN)

    # ------------------------------------------------------------------ bound
    def read_latency(self):
        tm = self.tb.timing
        return math.ceil((tm["RDDATA_EN"] + tm["PHY_RDLAT"]) / 4)

    def slot_wait(self):
        tm = self.tb.timing
        return math.ceil(max(tm["CCD_L"], BL_HALF + tm["RTRS"]) / 4) - 1

    def fill_bound(self, g_rel, s, q):
        """Core cycles from the AR FIFO pop to the first R FIFO push (see the module text)."""
        m_stage = g_rel + 2
        fill_rd = m_stage + 3 + s
        f = fill_rd + 1 + self.read_latency() + 2
        m = f + 5
        return m + 6 + q + 3

    # ------------------------------------------------------------------ probes
    async def probe(self, pm, pw, line, out):
        """Core side: AR FIFO pop and first R FIFO push of the reading port; grant record: the
        read grant of line `line` by port pm and the write grant of it by port pw. AXI side: AR
        and first R handshakes of the reading port."""
        d = self.dut
        rd = d.u_ddrc.g_port[pm].u_port.u_axi_port.u_rd
        pre = f"s_axi_p{pm}_"
        arv, arr = getattr(d, pre + "arvalid"), getattr(d, pre + "arready")
        rv, rr = getattr(d, pre + "rvalid"), getattr(d, pre + "rready")
        last = None
        lm = LADDR_MASK
        while True:
            await RisingEdge(d.core_clk)
            c = int(d.tb_cycle.value) - 1
            if int(rd.ar_m_valid.value) and int(rd.ar_m_ready.value) and "ar" not in out:
                out["ar"] = c
            if int(rd.r_valid.value) and int(rd.r_ready.value) and "r" not in out \
                    and "ar" in out:
                out["r"] = c
            v = int(d.tb_grant.value)
            cnt = (v >> REC_COUNT) & (COUNT_MOD - 1)
            if cnt != last and last is not None:
                if v >> REC_RD_VALID & 1 and ((v >> REC_RD_REQ) & REQ_MASK) == pm and \
                        ((v >> REC_RD_LADDR) & lm) == line and "g_rd" not in out:
                    out["g_rd"] = (c, cnt)
                if v >> REC_WR_VALID & 1 and ((v >> REC_WR_REQ) & REQ_MASK) == pw and \
                        ((v >> REC_WR_LADDR) & lm) == line and "g_wr" not in out:
                    out["g_wr"] = (c, cnt)
            last = cnt

    async def probe_axi(self, pm, out):
        d = self.dut
        pre = f"s_axi_p{pm}_"
        clk = getattr(d, pre + "aclk")
        arv, arr = getattr(d, pre + "arvalid"), getattr(d, pre + "arready")
        rv, rr = getattr(d, pre + "rvalid"), getattr(d, pre + "rready")
        while True:
            await RisingEdge(clk)
            if int(arv.value) and int(arr.value) and "ar" not in out:
                out["ar"] = get_sim_time("ps")
            if int(rv.value) and int(rr.value) and "r" not in out and "ar" in out:
                out["r"] = get_sim_time("ps")

    # ------------------------------------------------------------------ helpers
    def key_of(self, addr):
        rank, bg, ba, row, col = self.amap.map(addr >> self.cfg.OFF_BITS)
        return (rank, bg, ba, row, col >> 3)

    def rand_bytes(self, n):
        r = self.tb.rnd
        return bytes(r.getrandbits(8) for _ in range(n))

    def line_addr(self, k):
        return self.amap.addr_of(0, 1 % self.cfg.NBG, 3, 100, 8 * (2 + k))

    def read_bytes(self, b):
        out = {}
        for n, d in enumerate(b.rdata):
            base = b.beat_base(n)
            lo, hi = b.lanes(n)
            for j in range(lo, hi + 1):
                out[base + j] = (d >> (8 * j)) & 0xFF
        return out

    async def sample(self, k, addr, old, pw, pm, delay, phase):
        """One narrow write of X by pw and a read of X by pm `delay` core cycles later. Returns
        (latency, grant offset, AXI latency, fill RD DFI cycle) for a fill sample, else None."""
        g = self.gen
        cfg = self.cfg
        r = self.tb.rnd
        wb = cfg.WORD_BYTES
        w = r.randrange(cfg.LINE_BYTES // wb)
        word = self.rand_bytes(wb)
        wr = g.write(pw, addr + w * wb, word, axi_id=1, size=wb.bit_length() - 1)
        rd = g.read(pm, addr, cfg.LINE_BYTES, axi_id=2)
        out = {}
        outa = {}
        line = (addr >> cfg.OFF_BITS) & LADDR_MASK
        n0 = len(self.cmds)
        pr = cocotb.start_soon(self.probe(pm, pw, line, out))
        pa = cocotb.start_soon(self.probe_axi(pm, outa))
        await self.run_bursts([wr], wait=False)
        if delay:
            await self.idle(delay)
        await self.run_bursts([rd], wait=False)
        await self.wait_bursts([wr, rd])
        pr.cancel()
        pa.cancel()
        await self.idle(20)
        key = self.key_of(addr)
        mine = [e for e in self.cmds[n0:] if e.get("key") == key and e["cmd"] in ("RD", "WR")]
        first = mine[0]["cmd"] if mine else None
        if "g_rd" not in out or "g_wr" not in out or "r" not in out:
            raise FlTestFailure(f"{phase} sample {k}: handshakes or grants not seen ({out})")
        # A read granted in the same cycle as a write is older (port arbiter page, Overview).
        after = out["g_rd"][0] > out["g_wr"][0]
        if not after or first != "RD":
            self.logger.info("%s sample %d (delay %d): read %s the write, first DRAM command of "
                             "the line %s: not a fill sample", phase, k, delay,
                             "after" if after else "before", first)
            return None
        exp = dict((addr + i, old[i]) for i in range(cfg.LINE_BYTES))
        for i in range(wb):
            exp[addr + w * wb + i] = word[i]
        got = self.read_bytes(rd)
        if got != exp:
            bad = sorted(a for a in exp if got.get(a) != exp[a])
            raise FlTestFailure(f"{phase} sample {k}: the read of the partially written line "
                                f"{addr:#x} did not return the merged line: bytes "
                                f"{[hex(a - addr) for a in bad[:8]]} differ")
        lat = out["r"] - out["ar"]
        g_rel = out["g_rd"][0] - REC_LAG - out["ar"]
        axi = (outa["r"] - outa["ar"]) / self.tb.core_ps if "r" in outa else float("nan")
        t_fill = mine[0]["t"] >> 2
        self.logger.info("%s sample %d: AR pop %d, grant %d, fill RD on the DFI %d, first R %d "
                         "(core cycles; the DFI cycle from the device model)", phase, k,
                         out["ar"], out["g_rd"][0] - REC_LAG, t_fill, out["r"])
        return lat, g_rel, axi, t_fill

    # ------------------------------------------------------------------ phases
    async def phase_idle(self, nsamp):
        g = self.gen
        cfg = self.cfg
        r = self.tb.rnd
        res = []
        for k in range(nsamp):
            pw = 1 % cfg.NUM_PORTS
            pm = 0
            addr = self.line_addr(k)
            old = self.rand_bytes(cfg.LINE_BYTES)
            await self.run_bursts([g.write(pw, addr, old, axi_id=3)])
            await self.idle(80)
            s = await self.sample(k, addr, old, pw, pm, r.randrange(0, DELAY_MAX + 1), "a")
            if s is None:
                continue
            lat, g_rel, axi, _ = s
            bound = self.fill_bound(g_rel, 0, 0)
            res.append((lat, bound, g_rel, axi))
        return res

    def stream_region(self, s):
        """A run of consecutive lines in one rank, bank and row (not X's bank of rank 0)."""
        cfg = self.cfg
        rank = s % cfg.NUM_RANKS
        ba = s % 3
        base = self.amap.addr_of(rank, 0, ba, 200 + s, 0) >> cfg.OFF_BITS

        def where(la):
            f = self.amap.map(la)
            return f[0], f[2], f[3]

        n = 1
        while n < 4096 and all(where(i) == where(base)
                               for i in range(base & ~(2 * n - 1), (base & ~(2 * n - 1)) + 2 * n)):
            n *= 2
        return (base & ~(n - 1)) << cfg.OFF_BITS, n * cfg.LINE_BYTES

    def streamers(self):
        """Ports that stream reads in phase (b): every port but the reading one (port 0)."""
        return list(range(1, self.cfg.NUM_PORTS))

    async def phase_stream(self, rounds, per_round):
        g = self.gen
        cfg = self.cfg
        r = self.tb.rnd
        pm = 0
        pw = 1 % cfg.NUM_PORTS
        streamers = self.streamers()
        slot = self.slot_wait()
        res = []
        k0 = 100
        for rnd_ in range(rounds):
            lines = [self.line_addr(k0 + rnd_ * per_round + i) for i in range(per_round)]
            olds = [self.rand_bytes(cfg.LINE_BYTES) for _ in lines]
            await self.run_bursts([g.write(pw, a, o, axi_id=3) for a, o in zip(lines, olds)])
            await self.idle(200)
            stop = [False]

            async def reader(p):
                base, span = self.stream_region(p + 8 * rnd_)
                step = 256
                off = 0
                pend = []
                while not stop[0]:
                    while len(pend) >= cfg.PORT_RD_OUT:
                        await self.wait_bursts(pend[:1])
                        pend = [b for b in pend if not (b.done is not None and b.done.is_set())]
                    b = g.read(p, base + off, step, axi_id=4 + (off // step) % 4)
                    off = (off + step) % span
                    pend.append(b)
                    await self.run_bursts([b], wait=False)
                await self.wait_bursts(pend)

            tasks = [cocotb.start_soon(reader(p)) for p in streamers]
            await self.idle(400)
            for i, (a, o) in enumerate(zip(lines, olds)):
                k = rnd_ * per_round + i
                n0 = len(self.cmds)
                s = await self.sample(k, a, o, pw, pm, r.randrange(0, DELAY_MAX + 1), "b")
                if s is None:
                    continue
                lat, g_rel, axi, t_fill = s
                # Core cycles of the DFI with a RD (lines reach the ROB L + 2 cycles later, as
                # the fill's does): the forward, at the ROB by the fill RD's cycle + FWD_AT_ROB
                # (DFI-relative), is written in the first cycle from there without a DRAM line.
                busy = {e["t"] >> 2 for e in self.cmds[n0:] if e["cmd"] == "RD"}
                y = t_fill + FWD_AT_ROB
                while y in busy:
                    y += 1
                q = y - (t_fill + FWD_AT_ROB)
                bound = self.fill_bound(g_rel, slot, q + cfg.NUM_PORTS)
                res.append((lat, bound, g_rel, axi, q))
                await self.idle(r.randrange(10, 40))
            stop[0] = True
            for t in tasks:
                await t
            await self.idle(300)
        return res

    def report(self, phase, res):
        lats = [x[0] for x in res]
        mean = sum(lats) / len(lats)
        worst = max(lats)
        over = [x for x in res if x[0] > x[1]]
        self.logger.info("phase %s: %d fill samples, AR FIFO pop to first R FIFO push: mean "
                         "%.1f, worst %d core cycles; per sample (latency, bound, grant offset, "
                         "AXI latency%s): %s", phase, len(res), mean, worst,
                         ", ROB slots Q" if phase == "b" else "",
                         [tuple(round(v, 2) if isinstance(v, float) else v for v in x)
                          for x in res])
        with open("fl_metrics.txt", "a") as f:
            f.write(f"fill_wait_{phase}_samples {len(res)}\nfill_wait_{phase}_mean "
                    f"{mean:.1f}\nfill_wait_{phase}_worst {worst}\n"
                    f"fill_wait_{phase}_bound_min {min(x[1] for x in res)}\n")
        return over

    async def body(self):
        cfg = self.cfg
        self.amap = FlAddrMap(cfg, *rm.map_reset(cfg))
        self.cmds = []
        self.dev.listeners.append(lambda e: self.cmds.append(e))
        na = 40
        res_a = await self.phase_idle(na)
        if len(res_a) < 4:
            raise FlTestFailure(f"idle phase: only {len(res_a)} of {na} reads were served after "
                                f"a fill")
        bad_g = [x for x in res_a if x[2] != 1]
        over_a = self.report("a", res_a)
        await self.drain()
        per_round = max(2, (rm.sched_reset(cfg) >> 16 & 0xFF) // 2)
        rounds = max(3, 40 // per_round)
        res_b = await self.phase_stream(rounds, per_round)
        if len(res_b) < 4:
            raise FlTestFailure(f"streaming phase: only {len(res_b)} reads were served after a "
                                f"fill")
        over_b = self.report("b", res_b)
        if bad_g:
            raise FlTestFailure(f"idle phase: read grant not one cycle after the AR FIFO pop in "
                                f"{len(bad_g)} samples ({bad_g[:4]}): the bound's grant term "
                                f"does not hold")
        if over_a or over_b:
            raise FlTestFailure(f"read waiting on a fill: latency above the write buffer page's "
                                f"bound in {len(over_a)} idle and {len(over_b)} streaming samples "
                                f"(latency, bound, ...): {(over_a + over_b)[:6]}")
