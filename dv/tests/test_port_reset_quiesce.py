"""Port reset and Q-channel quiesce together (AXI4 port unit page, "Port reset" and "Stop and
idle"; integration guide, "Per-port reset" and "Quiesce and low power"; power manager unit
page, "Q-channel"; AMBA Low Power Interface Specification, Q-Channel), CTRL.cg_en set so that
quiesced clocks are gated. For each port p in turn:

1. controller stopped: every port idle, QREQn of the controller low until QACCEPTn falls (every
   rank in self-refresh); ARESETn of port p pulsed; then the masters of port p and of another
   port present a read and a write. Expected: the port reset handshake completes while the
   controller stays in Q_STOPPED (QACCEPTn low, no QDENY, every rank in self-refresh at the
   device model); no AR or AW is taken at any port while stopped (Q-channel checker: nothing
   outstanding in Q_STOPPED) and QACTIVE rises for the presented requests; after QREQn rises
   the requests are taken and answered (reference model).
2. port stopped: QREQn of port p low until its QACCEPTn falls, ARESETn of port p pulsed.
   Expected: the port keeps its hold and QACTIVE of port p is high from QACTIVE_WAIT core
   cycles after ARESETn falls until QREQn rises, whether a request is presented or not (unit
   page: a quiesced port in its reset hold raises its request for the wake that its reset
   handshake needs, until the Q-channel wakes it),
   QACCEPTn stays low, no QDENY; a read presented after the reset is not taken until QREQn
   rises; then it is answered; the other ports run random traffic throughout. QACTIVE low
   later than RELEASE_LAG cycles after ARESETn rises fails at once; QACTIVE low only while
   ARESETn is low or within RELEASE_LAG cycles after it rises is reported at the end of the
   test, after every other check (a known deviation of the design).
3. controller quiesce during a port reset: port p with a long read and writes in flight, its
   posted writes (B taken) just before; ARESETn of port p low, then the controller's QREQn
   low during the reset. Expected (unit page: a quiesce requested during a port reset is
   accepted once the handshake is over and the port is idle; PWR0.q_timeout is far above the
   drain): QACCEPTn falls, never QDENY; at that moment every rank is in self-refresh and every
   posted write is in DRAM (device model storage); after QREQn rises port p takes a read and
   answers it; no response of the transactions taken before the reset (scoreboard).

Bound checkers on throughout (AXI4, Q-channel at the pins, port reset handshake); no hang."""

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.env.fl_ctrl_helpers import random_traffic
from dv.env.fl_qch_util import all_sr, bit, until
from dv.env.fl_seq_random import FlSeqRandom
from dv.model import fl_regmap as rm
from dv.model.fl_addr_map import FlAddrMap

Q_TIMEOUT = 8000           # PWR0.q_timeout, core cycles
QACTIVE_WAIT = 12          # core cycles from ARESETn low to QACTIVE of a quiesced port: the
                           # reset synchronizer (2 port clocks), the request register and its
                           # synchronizer into the core clock (1 port, 2 core), QACTIVE
RELEASE_LAG = 10           # core cycles after ARESETn rises: the port's stop synchronizer (2
                           # port clocks), the request register and its synchronizer into the
                           # core clock and QACTIVE, the deviation listed as a known failure
STOPPED_WAIT = 400         # core cycles the requests wait at a stopped interface
RESET_HOLD = 80            # port clocks: 16 APB cycles, the slowest clock (integration guide)
BASE = 0xE00000


@pyuvm.test()
class FlPortResetQuiesceTest(FlBaseTest):
    SEED = 661

    def configure(self, tb):
        tb.ctrl |= rm.CTRL_CG_EN
        tb.regs[rm.PWR0] = (Q_TIMEOUT << 16) | (rm.PWR0_RESET & 0xFFFF)

    def line_in_dram(self, amap, b):
        """A whole-line aligned write burst b is stored in DRAM (device model storage)."""
        cfg = self.cfg
        wb = cfg.WORD_BYTES
        rk, bg, ba, row, col = amap.map(b.addr >> cfg.OFF_BITS)
        beats = self.dev.read_line((rk, bg, ba, row, col >> 3))
        data = b"".join((beats[n] & ((1 << (8 * wb)) - 1)).to_bytes(wb, "little")
                        for n in range(cfg.LINE_BYTES // wb))
        want = b"".join(b.data[n].to_bytes(cfg.AXI_BYTES, "little") for n in range(b.nbeats))
        return data == want

    async def stopped_controller(self, p, k):
        d = self.dut
        cfg = self.cfg
        g = self.gen
        lb = cfg.LINE_BYTES
        q = (p + 1) % cfg.NUM_PORTS
        await random_traffic(self, 300, BASE + k * 0x100000)
        d.qreq_n.value = 0
        await until(self, lambda: not bit(d.qaccept_n) or bit(d.qdeny), Q_TIMEOUT + 2000,
                    "controller QACCEPTn low or QDENY")
        if bit(d.qdeny) or not all_sr(self):
            raise FlTestFailure(f"port {p}: controller quiesce of idle ports denied or ranks "
                                f"{[rk.state for rk in self.dev.ranks]}")
        await self.port_reset(p, RESET_HOLD)
        a = BASE + k * 0x100000 + 0x80000
        reqs = [g.read(p, a, lb, axi_id=1),
                g.write(p, a + lb, bytes(self.tb.rnd.getrandbits(8) for _ in range(lb)),
                        axi_id=2),
                g.read(q, a + 2 * lb, lb, axi_id=3)]
        n_b, n_r = self.sb.n_b, self.sb.n_r_beats
        await self.run_bursts(reqs, wait=False)
        await until(self, lambda: bit(d.qactive), STOPPED_WAIT, "controller QACTIVE with "
                    "requests at the stopped ports")
        await ClockCycles(d.core_clk, STOPPED_WAIT)
        if bit(d.qaccept_n) or bit(d.qdeny) or not all_sr(self):
            raise FlTestFailure(f"port {p}: controller left Q_STOPPED with QREQn low after the "
                                f"port reset (QACCEPTn {bit(d.qaccept_n)}, QDENY {bit(d.qdeny)})")
        if (self.sb.n_b, self.sb.n_r_beats) != (n_b, n_r):
            raise FlTestFailure(f"port {p}: responses while the controller was stopped")
        d.qreq_n.value = 1
        await until(self, lambda: bit(d.qaccept_n), 2000, "controller QACCEPTn rise")
        await self.wait_bursts(reqs)

    async def stopped_port(self, p, k):
        d = self.dut
        cfg = self.cfg
        allq = (1 << cfg.NUM_PORTS) - 1
        stop = [False]
        others = [o for o in range(cfg.NUM_PORTS) if o != p]

        async def bg():
            n = 0
            while not stop[0]:
                seqs = [FlSeqRandom("bg", gen=self.gen, port=o, n=6,
                                    base=BASE + k * 0x100000 + o * 0x8000 + (n % 2) * 0x4000,
                                    span=0x4000, rd_ratio=0.6, window=4, wait_prob=0.1,
                                    max_len=8) for o in others]
                ts = [cocotb.start_soon(s.start(self.env.agents[o].seqr))
                      for o, s in zip(others, seqs)]
                for t in ts:
                    await t
                n += 1
        bgt = cocotb.start_soon(bg()) if others else None
        d.s_qreq_n.value = allq & ~(1 << p)
        await until(self, lambda: not bit(d.s_qaccept_n, p) or bit(d.s_qdeny, p),
                    Q_TIMEOUT + 200, f"QACCEPTn low or QDENY of port {p}")
        if bit(d.s_qdeny, p):
            raise FlTestFailure(f"port {p}: quiesce of an idle port denied")
        await ClockCycles(d.core_clk, 50)
        pif = self.env.pifs[p]
        rst = getattr(d, f"s_axi_p{p}_aresetn")
        low = []               # core cycles with QACTIVE of port p low: (cycle, ARESETn)
        watch = [True]

        async def qactive():
            await ClockCycles(d.core_clk, QACTIVE_WAIT)
            while watch[0]:
                if not bit(d.s_qactive, p):
                    low.append((self.now_cycles(), int(rst.value)))
                await ClockCycles(d.core_clk, 1)
        pif.hold_reset(True)
        rst.value = 0
        lost = self.sb.port_reset(p)
        wt = cocotb.start_soon(qactive())
        await ClockCycles(pif.clk, RESET_HOLD)
        self.env.grants.port_reset(p)
        rst.value = 1
        c_rel = self.now_cycles()
        await ClockCycles(pif.clk, 2)
        pif.hold_reset(False)
        # Nothing presented: only the reset hold asks for the wake.
        await ClockCycles(d.core_clk, STOPPED_WAIT)
        rd = self.gen.read(p, BASE + k * 0x100000 + 0x90000, cfg.LINE_BYTES, axi_id=4)
        await self.run_bursts([rd], wait=False)
        for _ in range(STOPPED_WAIT):
            if bit(d.s_qaccept_n, p) or bit(d.s_qdeny, p):
                raise FlTestFailure(f"port {p}: after its reset in Q_STOPPED: QACCEPTn "
                                    f"{bit(d.s_qaccept_n, p)}, QDENY {bit(d.s_qdeny, p)} with "
                                    f"QREQn low")
            await ClockCycles(d.core_clk, 1)
        if rd.beat_i:
            raise FlTestFailure(f"port {p}: read answered while quiesced")
        watch[0] = False
        await wt
        late = [c for c, a in low if a and c > c_rel + RELEASE_LAG]
        if late:
            raise FlTestFailure(f"port {p}: QACTIVE of the quiesced port low in {len(late)} core "
                                f"cycles from {RELEASE_LAG} cycles after ARESETn rose to the "
                                f"wake (first at cycle {late[0]}, ARESETn rose at {c_rel})")
        if low:
            in_rst = sum(1 for _, a in low if not a)
            self.deferred.append(f"port {p}: QACTIVE of the quiesced port low in {len(low)} "
                                 f"core cycles between its reset and the wake ({in_rst} of them "
                                 f"with ARESETn low, first at cycle {low[0][0]})")
        d.s_qreq_n.value = allq
        await until(self, lambda: bit(d.s_qaccept_n, p), 2000, f"QACCEPTn rise of port {p}")
        await self.wait_bursts([rd])
        stop[0] = True
        if bgt is not None:
            await bgt
        self.logger.info("port %d: reset in Q_STOPPED, %d lost, QACTIVE low in %d cycles before "
                         "the wake", p, lost, len(low))

    async def quiesce_in_reset(self, p, k):
        d = self.dut
        cfg = self.cfg
        g = self.gen
        r = self.tb.rnd
        lb = cfg.LINE_BYTES
        amap = FlAddrMap(cfg, *rm.map_reset(cfg))
        a = BASE + k * 0x100000 + 0xA0000
        posted = [g.write(p, a + 0x2000 + j * 0x440, bytes(r.getrandbits(8) for _ in range(lb)),
                          axi_id=j) for j in range(4)]
        await self.run_bursts(posted)
        long_rd = g.read(p, a, min(4096, 256 * cfg.AXI_BYTES), axi_id=5)
        wr = g.write(p, a + 0x3000, bytes(r.getrandbits(8) for _ in range(4 * lb)), axi_id=6)
        await self.run_bursts([long_rd, wr], wait=False)
        await ClockCycles(d.core_clk, r.randint(20, 60))
        pif = self.env.pifs[p]
        rst = getattr(d, f"s_axi_p{p}_aresetn")
        pif.hold_reset(True)
        for ch in (pif.aw, pif.w, pif.ar):
            ch.clear()
        rst.value = 0
        lost = self.sb.port_reset(p)
        await ClockCycles(pif.clk, 4)
        d.qreq_n.value = 0
        await ClockCycles(pif.clk, RESET_HOLD)
        self.env.grants.port_reset(p)
        rst.value = 1
        await ClockCycles(pif.clk, 2)
        pif.hold_reset(False)
        await until(self, lambda: not bit(d.qaccept_n) or bit(d.qdeny), Q_TIMEOUT + 2000,
                    "controller QACCEPTn low or QDENY after a port reset")
        if bit(d.qdeny):
            raise FlTestFailure(f"port {p}: controller quiesce requested during the port reset "
                                f"denied ({lost} transactions lost, drain far below the time-out)")
        if not all_sr(self):
            raise FlTestFailure(f"port {p}: controller quiesce accepted with ranks "
                                f"{[rk.state for rk in self.dev.ranks]}")
        missing = [hex(b.addr) for b in posted if not self.line_in_dram(amap, b)]
        if missing:
            raise FlTestFailure(f"port {p}: controller quiesce accepted with posted writes not "
                                f"in DRAM: {missing}")
        self.cov.event("self_refresh")
        d.qreq_n.value = 1
        await until(self, lambda: bit(d.qaccept_n), 2000, "controller QACCEPTn rise")
        await self.run_bursts([g.read(p, posted[0].addr, lb, axi_id=7)])
        self.logger.info("port %d: controller quiesce during its reset accepted (%d lost)", p,
                         lost)
        if not lost:
            raise FlTestFailure(f"port {p}: nothing open at the reset")

    async def body(self):
        self.deferred = []
        for k in range(self.cfg.NUM_PORTS):
            await self.stopped_controller(k, k)
            await self.stopped_port(k, k)
            await self.quiesce_in_reset(k, k)
        # Reported last, so that every other check of the test has run.
        if self.deferred:
            raise FlTestFailure("QACTIVE not held until the wake: " + "; ".join(self.deferred))
