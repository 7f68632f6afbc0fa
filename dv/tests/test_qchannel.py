"""AMBA Q-channels (power manager unit page):
- port quiesce with a write burst half accepted (AW taken, W held back): denied at
  PWR0.q_timeout (QDENY), QDENY falls after QREQn rises, the burst then completes, nothing lost;
- port quiesce while idle: accepted (QACCEPTn low); an AR presented while stopped is not taken
  and raises QACTIVE; after QREQn rises the read completes;
- controller quiesce with the write buffer non-empty: accepted only when every rank is in
  self-refresh, with every posted write in DRAM; wake (QREQn high) to the first DRAM command
  at most the programmed exit time (tXS) plus 16 cycles (statement of work); data read back."""

import math

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.model import fl_regmap as rm
from dv.model.fl_addr_map import FlAddrMap

Q_TIMEOUT = 300


@pyuvm.test()
class FlQchannelTest(FlBaseTest):
    SEED = 161

    def configure(self, tb):
        tb.stall = 0.1
        tb.regs[rm.PWR0] = (Q_TIMEOUT << 16) | (rm.PWR0_RESET & 0xFFFF)

    async def until(self, fn, cycles, what):
        for _ in range(cycles):
            if fn():
                return
            await ClockCycles(self.dut.core_clk, 1)
        raise FlTestFailure(f"{what} not seen within {cycles} core cycles")

    def bit(self, sig, i=0):
        return (int(sig.value) >> i) & 1

    async def body(self):
        d = self.dut
        cfg = self.cfg
        g = self.gen
        r = self.tb.rnd
        lb = cfg.LINE_BYTES
        allq = (1 << cfg.NUM_PORTS) - 1
        pif = self.env.pifs[0]
        # ------------------------------------------------ port 0: burst half accepted
        pif.bp[1].stop()
        pif.w.pause = True
        data = bytes(r.getrandbits(8) for _ in range(4 * cfg.AXI_BYTES))
        w = g.write(0, 0xA00000, data, axi_id=2)
        task = cocotb.start_soon(self.run_bursts([w]))
        await ClockCycles(d.core_clk, 60)
        d.s_qreq_n.value = allq & ~1
        await self.until(lambda: self.bit(d.s_qdeny), Q_TIMEOUT + 200, "QDENY of port 0")
        if not self.bit(d.s_qaccept_n):
            raise FlTestFailure("port 0: QACCEPTn low together with QDENY")
        d.s_qreq_n.value = allq
        await self.until(lambda: not self.bit(d.s_qdeny), 200, "QDENY fall after QREQn rise")
        pif.w.pause = False
        await task
        await self.run_bursts([g.read(0, 0xA00000, len(data))])
        # ------------------------------------------------ port 0: idle quiesce, AR while stopped
        d.s_qreq_n.value = allq & ~1
        await self.until(lambda: not self.bit(d.s_qaccept_n), Q_TIMEOUT + 200,
                         "QACCEPTn low of an idle port")
        rd = g.read(0, 0xA00000, lb)
        task = cocotb.start_soon(self.run_bursts([rd]))
        await ClockCycles(d.core_clk, 100)
        if rd.done.is_set() or self.sb.n_r_beats and rd.beat_i:
            raise FlTestFailure("port 0 answered a read while quiesced")
        await self.until(lambda: self.bit(d.s_qactive), 50, "QACTIVE with an AR at a stopped port")
        d.s_qreq_n.value = allq
        await self.until(lambda: self.bit(d.s_qaccept_n), 200, "QACCEPTn rise after QREQn rise")
        await task
        # ------------------------------------------------ controller: buffer non-empty
        amap = FlAddrMap(cfg, *rm.map_reset(cfg))
        lines = {}
        ws = []
        for k in range(6):
            a = 0xA10000 + k * 0x2040
            lines[a] = bytes(r.getrandbits(8) for _ in range(lb))
            ws.append(g.write(k % cfg.NUM_PORTS, a, lines[a], axi_id=k))
        await self.run_bursts(ws)
        sre = []
        cmds = []
        self.dev.listeners.append(lambda e: cmds.append((e["cmd"], e["t"], e.get("rank"))))
        d.qreq_n.value = 0
        await self.until(lambda: not self.bit(d.qaccept_n) or self.bit(d.qdeny), 20000,
                         "controller QACCEPTn low or QDENY")
        if self.bit(d.qdeny):
            raise FlTestFailure("controller quiesce denied with only posted writes open")
        sre = {rk for c, t, rk in cmds if c == "SRE"}
        if len(sre) != cfg.NUM_RANKS or any(rk.state != "self-refresh" for rk in self.dev.ranks):
            raise FlTestFailure(f"controller quiesce accepted with ranks "
                                f"{[rk.state for rk in self.dev.ranks]}")
        self.cov.event("self_refresh")
        wb = cfg.WORD_BYTES
        for a, dat in lines.items():
            for wi in range(lb // wb):
                rk, bg, ba, row, col = amap.map((a >> cfg.OFF_BITS))
                got, _ = self.dev.peek_beat(rk, bg, ba, row, col + wi)
                if got != int.from_bytes(dat[wi * wb:(wi + 1) * wb], "little"):
                    raise FlTestFailure(f"controller quiesce accepted before the write to "
                                        f"{a:#x} reached DRAM")
        await ClockCycles(d.core_clk, 200)
        rd = g.read(0, list(lines)[0], lb)
        task = cocotb.start_soon(self.run_bursts([rd]))
        await ClockCycles(d.core_clk, 20)
        n0 = len(cmds)
        c_wake = self.now_cycles()
        d.qreq_n.value = 1
        await self.until(lambda: any(c not in ("SRX", "PDX") for c, t, rk in cmds[n0:]), 4000,
                         "first DRAM command after wake")
        first = next(t for c, t, rk in cmds[n0:] if c not in ("SRX", "PDX"))
        wake = (first >> 2) - c_wake
        bound = math.ceil(self.tb.timing["XS"] / 4) + 16
        self.logger.info("Q-channel wake: QREQn high to first DRAM command %d cycles, bound %d",
                         wake, bound)
        with open("fl_metrics.txt", "a") as f:
            f.write(f"qchannel_wake_cycles {wake}\nqchannel_wake_bound {bound}\n")
        await task
        await self.run_bursts([g.read(1 % cfg.NUM_PORTS, a, lb) for a in lines])
        if wake > bound:
            raise FlTestFailure(f"Q-channel wake {wake} cycles exceeds tXS + 16 = {bound}")
