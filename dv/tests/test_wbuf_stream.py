"""Write data buffer throughput: write-in while the buffer drains at the full WR rate.

Every port writes full lines (one line per burst, all strobes, no read-modify-write) to fresh
addresses, its write limit in flight, and no port reads, so the write queue is served whenever
it holds lines and the drain runs back to back. Consecutive lines of a port step through the
bank groups in one open row per bank, so WR commands can issue at tCCD_S, one per core cycle
(doc/units/wbuf.rst, "RAM copies and their throughput": a drain at the full WR rate reads a RAM
bank in every cycle, and pool writes of arriving lines must use the other bank).

Figures (fl_metrics.txt), measured over the window from the first to the last B response and,
for the drain, from the first to the last WR:
- stream_lines: lines written; stream_wr_cmds: WR commands at the DRAM (one per line);
- stream_in_cycles_per_line: core cycles per line accepted (B responses), the write-in rate;
- stream_wr_cycles_per_wr: core cycles per WR at the DRAM, the drain rate;
- stream_wr_back_to_back: WR commands issued one core cycle after the previous one (full-rate
  drain), and stream_in_during_full_rate: B responses of the ports that fall in core cycles
  between two back-to-back WR commands (lines still entering while the drain runs at full rate).
The test checks that every write completes with one WR per line and that every byte reads back
as the reference model holds it (scoreboard). It sets no bound on the figures: the statement of
work gives no write throughput target; they measure the buffer's RAM organisation."""

import cocotb
import pyuvm
from cocotb.utils import get_sim_time

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.model import fl_regmap as rm
from dv.model.fl_addr_map import FlAddrMap


@pyuvm.test()
class FlWbufWriteStreamTest(FlBaseTest):
    SEED = 651
    LINES_PER_PORT = 64

    def configure(self, tb):
        tb.stall = 0.0
        tb.ctrl &= ~rm.CTRL_AP_EN

    def rand_bytes(self, n):
        r = self.tb.rnd
        return bytes(r.getrandbits(8) for _ in range(n))

    def line_addr(self, amap, p, i):
        """Line i of port p: bank groups in turn, one bank and row per port."""
        cfg = self.cfg
        bg = (i + p) % cfg.NBG
        col = 8 * (i // cfg.NBG)
        return amap.addr_of(0, bg, p % cfg.NBA, 40 + p, col)

    async def body(self):
        cfg = self.cfg
        g = self.gen
        lb = cfg.LINE_BYTES
        ps = self.tb.core_ps
        amap = FlAddrMap(cfg, *rm.map_reset(cfg))
        # Core-cycle time of every WR command the device model sees.
        wr_t = []
        self.dev.listeners.append(
            lambda e: wr_t.append(get_sim_time("ps") / ps) if e["cmd"] == "WR" else None)
        n = self.LINES_PER_PORT
        all_w = []

        async def writer(p):
            pend = []
            for i in range(n):
                while len(pend) >= cfg.PORT_WR_OUT:
                    await self.wait_bursts(pend[:1])
                    pend = [b for b in pend if not (b.done is not None and b.done.is_set())]
                b = g.write(p, self.line_addr(amap, p, i), self.rand_bytes(lb),
                            axi_id=p % 4)
                all_w.append(b)
                pend.append(b)
                await self.run_bursts([b], wait=False)
            await self.wait_bursts(pend)

        await self.idle(50)
        n0 = len(wr_t)
        tasks = [cocotb.start_soon(writer(p)) for p in range(cfg.NUM_PORTS)]
        for t in tasks:
            await t
        await self.wait_bursts(all_w)
        await self.drain()
        wrs = sorted(wr_t[n0:])
        resp = sorted(b.t_resp / ps for b in all_w)
        nl = len(all_w)
        if len(wrs) != nl:
            raise FlTestFailure(f"{len(wrs)} WR for {nl} full-line writes to distinct lines")
        in_cpl = (resp[-1] - resp[0]) / max(1, nl - 1)
        wr_cpw = (wrs[-1] - wrs[0]) / max(1, len(wrs) - 1)
        # Back-to-back WR pairs (one core cycle apart) and the B responses between them.
        b2b = [(a, b) for a, b in zip(wrs, wrs[1:]) if b - a < 1.5]
        in_full = 0
        j = 0
        for a, b in b2b:
            while j < len(resp) and resp[j] < a:
                j += 1
            k = j
            while k < len(resp) and resp[k] < b:
                k += 1
            in_full += k - j
        self.logger.info("write stream: %d lines from %d ports, one per %.2f core cycles in "
                         "(B responses), WR one per %.2f core cycles; %d of %d WR one cycle "
                         "after the previous one; %d B responses between back-to-back WRs",
                         nl, cfg.NUM_PORTS, in_cpl, wr_cpw, len(b2b), len(wrs), in_full)
        with open("fl_metrics.txt", "a") as f:
            f.write(f"stream_lines {nl}\nstream_wr_cmds {len(wrs)}\n"
                    f"stream_in_cycles_per_line {in_cpl:.2f}\n"
                    f"stream_wr_cycles_per_wr {wr_cpw:.2f}\n"
                    f"stream_wr_back_to_back {len(b2b)}\n"
                    f"stream_in_during_full_rate {in_full}\n")
        # Read everything back: the scoreboard checks every byte against the reference model.
        back = [g.read(p, self.line_addr(amap, p, i), lb, axi_id=5)
                for p in range(cfg.NUM_PORTS) for i in range(n)]
        await self.run_bursts(back)
