"""Write data buffer performance: forward-hit read latency, and drains under same-line merging.

Phase 1, forward-hit latency. With the controller idle, a port writes a full line (waits for
its B) and then reads one beat of it. The architecture document ("Write data buffer",
"Hazards and their resolution") serves such a read from the buffer: no RD reaches DRAM, which
the DDR4 device model confirms for every sample counted. A sample whose line had already
drained and been freed (its read went to DRAM) is not a forward and is not counted. The
latency is measured as the idle row-hit latency is (architecture document, "Data path of a
read"): from the core cycle the AR word leaves the port's AR asynchronous FIFO to the core
cycle the first R beat enters the R FIFO. Bound (fwd_bound()): the architecture document's
read budget up to the read-queue entry (cycles 0 to 4: port, grant, mapper, CAM compare,
read-queue entry), one cycle for the entry's forward request to be accepted, the write
buffer's own forward latency (doc/units/wbuf.rst, "Latency": forward accepted in a, data in
a + 2), the ROB release and the R FIFO push (one cycle each, as in the read budget), and the
budget's three spare cycles: 12 core cycles, independent of the DRAM read latency.

Phase 2, merging never starves drains. Every port writes sub-ECC-word pieces (one or two
bytes of one ECC word, by strobes) into a few lines shared by all ports, and full lines to
fresh addresses, for a window of a few thousand core cycles, while the ports read another
region (every port, its read limit in flight) so that reads stay available and writes drain
under the watermarks. Every write must complete, the write drain rate while the write queue
is above its high watermark must reach the bound derived in drain_bound(), and every byte is
read back and checked against the reference model."""

import math

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.model import fl_regmap as rm
from dv.model.fl_addr_map import FlAddrMap


@pyuvm.test()
class FlWbufPerfTest(FlBaseTest):
    SEED = 261

    def configure(self, tb):
        tb.stall = 0.0
        tb.ctrl &= ~rm.CTRL_AP_EN

    # ------------------------------------------------------------------ probes
    async def probe_core(self, p, out):
        """Core side: AR FIFO pop and first R FIFO push of the port, core cycle index (the
        same points and method as the idle row-hit latency test)."""
        d = self.dut
        rd = d.u_ddrc.g_port[p].u_port.u_axi_port.u_rd
        while True:
            await RisingEdge(d.core_clk)
            c = int(d.tb_cycle.value) - 1
            if int(rd.ar_m_valid.value) and int(rd.ar_m_ready.value) and "ar" not in out:
                out["ar"] = c
            if int(rd.r_valid.value) and int(rd.r_ready.value) and "r" not in out \
                    and "ar" in out:
                out["r"] = c

    def key_of(self, amap, addr):
        rank, bg, ba, row, col = amap.map(addr >> self.cfg.OFF_BITS)
        return (rank, bg, ba, row, col >> 3)

    def rand_bytes(self, n):
        r = self.tb.rnd
        return bytes(r.getrandbits(8) for _ in range(n))

    # ------------------------------------------------------------------ phase 1
    @staticmethod
    def fwd_bound():
        """Forward-hit read latency bound, core cycles (see the module text)."""
        to_rdq_entry = 4      # architecture document, read budget: read-queue entry in cycle 4
        fwd_accept = 1        # the read-queue entry's forward request accepted
        wbuf_fwd = 2          # doc/units/wbuf.rst, "Latency": forward accepted in a, data a + 2
        rob_and_r_fifo = 2    # read budget: ROB release, first R beat into the R FIFO
        spare = 3             # read budget: cycles left for spills and added register stages
        return to_rdq_entry + fwd_accept + wbuf_fwd + rob_and_r_fifo + spare

    async def phase_forward(self, amap, cmds):
        g = self.gen
        cfg = self.cfg
        target = self.fwd_bound()
        samples = []
        to_dram = []
        nsamp = 12
        for k in range(nsamp):
            p = k % cfg.NUM_PORTS
            a = amap.addr_of(0, k % cfg.NBG, k % cfg.NBA, 60 + k, 8 * (2 + k))
            await self.idle(100)
            await self.run_bursts([g.write(p, a, self.rand_bytes(cfg.LINE_BYTES), axi_id=1)])
            n0 = len(cmds)
            outc = {}
            prc = cocotb.start_soon(self.probe_core(p, outc))
            await self.run_bursts([g.read(p, a, cfg.AXI_BYTES, axi_id=2)])
            prc.cancel()
            await self.idle(60)
            rds = [e for e in cmds[n0:] if e["cmd"] == "RD"]
            if "r" not in outc:
                raise FlTestFailure(f"sample {k}: core handshakes not seen ({outc})")
            if rds:
                to_dram.append((k, outc["r"] - outc["ar"], [(e["key"], e["t"]) for e in rds]))
                self.logger.info("sample %d: read went to DRAM (line drained first): %s", k,
                                 to_dram[-1])
                continue
            samples.append(outc["r"] - outc["ar"])
        self.logger.info("forward-hit read latency, core cycles, AR FIFO pop to first R FIFO "
                         "push: %s (%d of %d reads forwarded; DRAM-served: %s); forward "
                         "bound %d", samples, len(samples), nsamp,
                         [(k, lat) for k, lat, _ in to_dram], target)
        if len(samples) < nsamp // 2:
            raise FlTestFailure(f"only {len(samples)} of {nsamp} reads after the B of a full-line "
                                f"write to the same line were served from the write buffer "
                                f"(the others issued a RD to DRAM: {to_dram})")
        worst = max(samples)
        with open("fl_metrics.txt", "a") as f:
            f.write(f"fwd_latency_worst_core_cycles {worst}\nfwd_latency_bound {target}\n"
                    f"fwd_samples {len(samples)}\n")
        if worst > target:
            raise FlTestFailure(f"forward-hit read latency {worst} core cycles (AR FIFO to R "
                                f"FIFO) exceeds the forward bound {target} (read budget with the "
                                f"write buffer's forward latency)")

    # ------------------------------------------------------------------ phase 2
    def drain_bound(self):
        """Core cycles per WR that the drain must at least reach while the write queue is above
        its high watermark (the scheduler then serves the write queue, scheduler document,
        "Policy"). Worst case, every buffered line sits in one bank on another row and needs
        a fill (partial ECC word): PRE (after WR: CWL + BL/2 + tWR), tRP, ACT, tRCD, fill RD,
        its data back (CL + BL/2 + tphy_rdlat + two registers of the read data path) before
        the WR can issue (tRTW from the RD is shorter). In DRAM clocks: CWL + 4 + WR + RP +
        RCD + CL + 4 + PHY_RDLAT, plus 8 core cycles for the merge and pick. Refresh takes
        tRFC out of every tREFI, and a drain budget of hi - lo WRs may be followed by a read
        turn of as many RDs (each at most tCCD_L + turnarounds): this doubles the time at
        most. The result is a bound from the programmed timings, not a measured value."""
        tm = self.tb.timing
        line = (tm["CWL"] + 4 + tm["WR"] + tm["RP"] + tm["RCD"] + tm["CL"] + 4
                + tm["PHY_RDLAT"]) / 4 + 8
        refresh = tm["REFI"] / (tm["REFI"] - tm["RFC"])
        return math.ceil(2 * line * refresh)

    async def phase_merge(self, amap, cmds):
        g = self.gen
        cfg = self.cfg
        r = self.tb.rnd
        lb = cfg.LINE_BYTES
        wb = cfg.WORD_BYTES
        nport = cfg.NUM_PORTS
        hi = (rm.sched_reset(cfg) >> 16) & 0xFF
        window = 4000
        # Shared lines: heavy reuse by every port; byte i of a line belongs to port i % nport,
        # so the final value of every byte is defined (one writer, one ID, in order).
        shared = [amap.addr_of(0, k % cfg.NBG, (k + 1) % cfg.NBA, 90 + k, 8 * (5 + k))
                  for k in range(min(3, cfg.WB_LINES // 4))]
        full_base = 0x200000
        rd_base = 0x300000
        rd_lines = 32
        await self.run_bursts([g.write(0, rd_base + i * lb, self.rand_bytes(lb), axi_id=3)
                               for i in range(rd_lines)])
        await self.idle(200)
        full_keys = set()
        full_bursts = []
        all_w = []
        nfull = [0]
        stop = [False]
        t_start = self.now_cycles()
        n0 = len(cmds)

        def partial(p):
            a = r.choice(shared)
            w = r.randrange(lb // wb)
            own = [i for i in range(w * wb, (w + 1) * wb) if i % nport == p]
            pick = r.sample(own, r.randint(1, min(len(own), wb - 1)))
            start = a + w * wb
            lane0 = start % cfg.AXI_BYTES
            mask = 0
            for i in pick:
                mask |= 1 << (lane0 + i - w * wb)
            return g.write(p, start, self.rand_bytes(wb), axi_id=0, strb=[mask])

        def full(p):
            a = full_base + nfull[0] * lb
            nfull[0] += 1
            full_keys.add(self.key_of(amap, a))
            b = g.write(p, a, self.rand_bytes(lb), axi_id=1 + r.randrange(3))
            full_bursts.append(b)
            return b

        async def writer(p):
            # The driver does not wait for responses: keep twice the port's write limit in
            # flight so that the port stays saturated without an unbounded request queue.
            pend = []
            while not stop[0]:
                while len(pend) >= 2 * cfg.PORT_WR_OUT:
                    await self.wait_bursts(pend[:1])
                    pend = [b for b in pend if not (b.done is not None and b.done.is_set())]
                b = full(p) if r.random() < 0.4 else partial(p)
                all_w.append(b)
                pend.append(b)
                await self.run_bursts([b], wait=False)

        async def reader(p):
            # Reads of another region, the port's read limit in flight: reads stay available,
            # so the write queue is served only from its high watermark (or when full).
            pend = []
            while not stop[0]:
                while len(pend) >= cfg.PORT_RD_OUT:
                    await self.wait_bursts(pend[:1])
                    pend = [b for b in pend if not (b.done is not None and b.done.is_set())]
                a = rd_base + r.randrange(rd_lines) * lb
                b = g.read(p, a, lb, axi_id=4 + r.randrange(4))
                pend.append(b)
                await self.run_bursts([b], wait=False)
            await self.wait_bursts(pend)

        tasks = [cocotb.start_soon(writer(p)) for p in range(nport)]
        rts = [cocotb.start_soon(reader(p)) for p in range(nport)]
        await self.idle(window)
        stop[0] = True
        for t in tasks:
            await t
        for t in rts:
            await t
        await self.wait_bursts(all_w)
        t_end = self.now_cycles()
        ps = self.tb.core_ps
        wrs = [e for e in cmds[n0:] if e["cmd"] == "WR"]
        fills = [e for e in cmds[n0:] if e["cmd"] == "RD" and e["key"] in
                 {self.key_of(amap, a) for a in shared}]
        # Lower bound of the write queue's occupancy: full lines to fresh addresses each take
        # a line of their own (no merge) from their grant (B is later) to their WR.
        ev = [(b.t_resp / ps, +1) for b in full_bursts]
        ev += [(e["tc"], -1) for e in wrs if e["key"] in full_keys]
        ev.sort()
        occ = 0
        above = 0.0
        t_prev = None
        runs = []
        for t, d in ev:
            if t_prev is not None and occ >= hi:
                above += t - t_prev
                runs.append((t_prev, t))
            occ += d
            t_prev = t
        wr_t = sorted(e["tc"] for e in wrs)
        wr_above = sum(1 for t in wr_t if any(a <= t < b for a, b in runs))
        bound = self.drain_bound()
        span = t_end - t_start
        self.logger.info("merge window %d core cycles (all B by %d): %d writes (%d full lines, "
                         "%d sub-word pieces into %d shared lines), %d WR and %d fill RD at "
                         "DRAM, one WR per %.1f core cycles overall; write queue at or above "
                         "the high watermark %d for %.0f cycles (lower bound) with %d WR: one per "
                         "%s cycles; bound one WR per %d cycles", window, span, len(all_w),
                         len(full_bursts), len(all_w) - len(full_bursts), len(shared), len(wrs),
                         len(fills), span / max(1, len(wrs)), hi, above, wr_above,
                         f"{above / wr_above:.1f}" if wr_above else "-", bound)
        with open("fl_metrics.txt", "a") as f:
            f.write(f"merge_writes {len(all_w)}\nmerge_wr_cmds {len(wrs)}\n"
                    f"merge_cycles_above_hi {above:.0f}\nmerge_wr_above_hi {wr_above}\n"
                    f"merge_drain_bound_cycles_per_wr {bound}\n")
        if len(wrs) < len(full_bursts):
            raise FlTestFailure(f"{len(wrs)} WR for {len(full_bursts)} full-line writes to "
                                f"distinct lines")
        if above < 4 * bound:
            raise FlTestFailure(f"the write queue was at or above its high watermark for only "
                                f"{above:.0f} core cycles: the drain-rate condition was not "
                                f"produced")
        if wr_above * bound < above:
            raise FlTestFailure(f"write drain too slow: {wr_above} WR in {above:.0f} core "
                                f"cycles with the write queue above its high watermark (bound: "
                                f"one per {bound})")
        # Read everything back: the scoreboard checks every byte against the reference model.
        await self.idle(100)
        back = [g.read(0, a, lb, axi_id=2) for a in shared]
        back += [g.read(k % nport, full_base + k * lb, lb, axi_id=2) for k in range(nfull[0])]
        await self.run_bursts(back)

    async def body(self):
        cfg = self.cfg
        amap = FlAddrMap(cfg, *rm.map_reset(cfg))
        cmds = []

        def listen(e):
            e = dict(e)
            e["tc"] = get_sim_time("ps") / self.tb.core_ps
            cmds.append(e)

        self.dev.listeners.append(listen)
        await self.phase_forward(amap, cmds)
        await self.drain()
        await self.phase_merge(amap, cmds)
