"""RREADY held low on one port across a self-refresh entry, quiesce requests and a refresh
catch-up (power manager unit page, "Q-channel" and "Rank low-power states"; refresh unit page;
AXI4 port unit page, "Outstanding limits"; AMBA Low Power Interface Specification, Q-Channel;
JEDEC DDR4 SDRAM standard, "Refresh Command" and "Self-Refresh Operation").

CTRL.sr_en with PWR1.sr_idle SR_IDLE, tREFI 1600 nCK, REF.postpone_max 1 (3 at two ranks).
Port 0 issues PORT_RD_OUT reads of four lines each and keeps RREADY low until the end:

1. self-refresh entry: the other ports idle; no work is queued for any rank (port 0's lines
   wait in the ROB and its own R path, the rest of its pieces at its ROB line cap), so every
   rank enters self-refresh within SR_WAIT core cycles (sr_idle idle cycles, then the entry);
2. quiesce requests: QREQn of port 0 low: denied (QDENY, QACCEPTn high) within PWR0.q_timeout
   plus DENY_MARGIN cycles, since the port has bursts open, and QDENY falls after QREQn rises;
   then the controller's QREQn low: denied the same way (the ROB is not empty);
3. refresh catch-up: the other ports read and write the lines of one row of a bank each (row
   hits queued, so refresh waits for its slot or its limit), which wakes the ranks; the REF
   owed across the self-refresh and the extra REF after the exit are paid while port 0's R
   is still held: a REF issued with at least one REF owed is required (the device model's
   count over awake time, JEDEC postponement), and every such read completes (none waits
   for port 0);
4. RREADY of port 0 released: its reads complete with the reference model's data; then the
   controller's quiesce is accepted (QACCEPTn low, every rank in self-refresh), the wake, and
   traffic on every port.

The device model checks every refresh deadline across the self-refresh periods and the
extra REF after each exit; the bound checkers (AXI4, Q-channel on the pins) run throughout."""

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.env.fl_ctrl_helpers import random_traffic
from dv.env.fl_qch_util import all_sr, bit, until
from dv.env.fl_seq_row_hits import FlSeqRowHits
from dv.model import fl_regmap as rm
from dv.model.fl_addr_map import FlAddrMap

REFI = 1600                # nCK
SR_IDLE = 100              # PWR1.sr_idle, core cycles
SR_WAIT = 3000             # core cycles to reach self-refresh with port 0's R held
Q_TIMEOUT = 400            # PWR0.q_timeout
DENY_MARGIN = 2000         # core cycles beyond the time-out (the controller's drain)
ROW_HIT_BURSTS = 120       # per port, shared among the ports beside port 0
BASE = 0xF00000


@pyuvm.test()
class FlRreadyHoldLpTest(FlBaseTest):
    SEED = 671

    def configure(self, tb):
        tb.ctrl |= rm.CTRL_SR_EN
        tb.regs[rm.PWR1] = SR_IDLE
        tb.regs[rm.PWR0] = (Q_TIMEOUT << 16) | (rm.PWR0_RESET & 0xFFFF)
        tb.timing["REFI"] = REFI
        tb.postpone = 3 if tb.cfg.NUM_RANKS > 1 else 1
        tb.stall = 0.0

    async def deny(self, sig_req, value_low, value_high, accept, deny, what):
        """QREQn low: QDENY within the time-out and margin, QACCEPTn high; QREQn back high:
        QDENY falls."""
        sig_req.value = value_low
        await until(self, deny, Q_TIMEOUT + DENY_MARGIN, f"QDENY of {what}")
        if not accept():
            raise FlTestFailure(f"{what}: QACCEPTn low with port 0's R held")
        sig_req.value = value_high
        await until(self, lambda: not deny(), 200, f"QDENY fall of {what} after QREQn rise")

    def row_lines(self, p):
        """Lines of row 0 of one bank per port (bank group 0), each port its own bank."""
        cfg = self.cfg
        rank = p % cfg.NUM_RANKS
        bank = (p // cfg.NUM_RANKS) % cfg.NBA
        return [self.amap.addr_of(rank, 0, bank, 0, c << 3)
                for c in range(min(16, 1 << (cfg.COL_W - 3)))]

    async def body(self):
        d = self.dut
        cfg = self.cfg
        g = self.gen
        r = self.tb.rnd
        lb = cfg.LINE_BYTES
        allq = (1 << cfg.NUM_PORTS) - 1
        self.amap = FlAddrMap(cfg, *rm.map_reset(cfg))
        if cfg.NUM_PORTS < 2:
            raise FlTestFailure("needs two ports")
        await self.run_bursts([g.write(0, BASE + k * 0x400, bytes(r.getrandbits(8)
                                                                  for _ in range(0x400)))
                               for k in range(cfg.PORT_RD_OUT)])
        await self.drain()
        refs = []
        self.dev.listeners.append(lambda e: refs.append((e["rank"], e.get("postponed")))
                                  if e["cmd"] == "REF" else None)
        # ---------------------------------------------------------------- R held
        pif = self.env.pifs[0]
        pif.r.pause = True
        held = [g.read(0, BASE + k * 0x400, 4 * lb, axi_id=k % 4)
                for k in range(cfg.PORT_RD_OUT)]
        await self.run_bursts(held, wait=False)
        # ---------------------------------------------------------------- 1. self-refresh
        await until(self, lambda: all_sr(self), SR_WAIT,
                    "every rank in self-refresh with port 0's R held")
        self.cov.event("self_refresh")
        # ---------------------------------------------------------------- 2. quiesce
        await self.deny(d.s_qreq_n, allq & ~1, allq, lambda: bit(d.s_qaccept_n, 0),
                        lambda: bit(d.s_qdeny, 0), "port 0")
        await self.deny(d.qreq_n, 0, 1, lambda: bit(d.qaccept_n), lambda: bit(d.qdeny),
                        "the controller")
        # ---------------------------------------------------------------- 3. catch-up
        n_ref = len(refs)
        others = list(range(1, cfg.NUM_PORTS))
        n = max(40, ROW_HIT_BURSTS // len(others))
        seqs = [FlSeqRowHits("rowhit", gen=g, port=p, lines=self.row_lines(p), n=n)
                for p in others]
        tasks = [cocotb.start_soon(s.start(self.env.agents[p].seqr)) for p, s in zip(others, seqs)]
        for t in tasks:
            await t
        owed = [late for _, late in refs[n_ref:] if late is not None and late >= 1]
        if any(b.done.is_set() for b in held):
            raise FlTestFailure("a read of port 0 completed with its RREADY low")
        self.logger.info("with port 0's R held: REF postponement at each REF %s",
                         [late for _, late in refs[n_ref:]])
        if not owed:
            raise FlTestFailure(f"no REF paid late (owed refresh caught up) while port 0's R "
                                f"was held (postponement at the REFs: "
                                f"{[late for _, late in refs[n_ref:]]})")
        # ---------------------------------------------------------------- 4. release
        pif.r.pause = False
        await self.wait_bursts(held)
        d.qreq_n.value = 0
        await until(self, lambda: not bit(d.qaccept_n) or bit(d.qdeny),
                    Q_TIMEOUT + DENY_MARGIN,
                    "controller QACCEPTn low or QDENY after port 0's R was released")
        if bit(d.qdeny) or not all_sr(self):
            raise FlTestFailure(f"controller quiesce after the release: QDENY {bit(d.qdeny)}, "
                                f"ranks {[rk.state for rk in self.dev.ranks]}")
        await ClockCycles(d.core_clk, 200)
        d.qreq_n.value = 1
        await until(self, lambda: bit(d.qaccept_n), 2000, "controller QACCEPTn rise")
        await random_traffic(self, 1500, BASE + 0x100000)
