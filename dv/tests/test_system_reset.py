"""System reset during operation with the bound checkers on through it (integration guide,
"Resets"; architecture document, "Clock domains and resets": reset under traffic is a supported
operation; AMBA Low Power Interface Specification, Q-Channel, device reset).

Each round, after initialization: random reads and writes on every port, then core_rst_n,
apb_presetn and every s_axi_aresetn fall together right after a rising core clock edge, the
clocks running, and stay low RESET_HOLD_APB APB cycles (at least 16 cycles of the slowest clock,
integration guide); they are released one by one in a random order, the controller is
initialized again over APB and random traffic on every port completes with the reference
model's data (scoreboard; the DRAM contents are lost with the reset). The Q-channels at the
reset, by round:
- run: every channel in Q_RUN (QACCEPTn high), traffic open;
- ctrl_stopped: the controller channel in Q_STOPPED (QACCEPTn low after a quiesce under
  traffic); its QREQn rises inside the reset, so it leaves reset in Q_EXIT and goes to Q_RUN;
- port_stopped: port 0's channel in Q_STOPPED under traffic on the other ports, the
  controller in Q_RUN; port 0's QREQn stays low over the release (the channel leaves reset in
  Q_STOPPED, QACCEPTn low until QREQn rises);
- port_denied: port 0's channel in Q_DENIED (QDENY high: a write burst half accepted at the
  quiesce request, denied at PWR0.q_timeout), the controller in Q_RUN; port 0's QREQn stays
  low over the release as in port_stopped.

Expected, from the integration guide ("Resets") and the power manager unit page ("Q-channel",
rule 1): from the RESET_LATENCY-th rising core clock edge at which core_rst_n is low until the
release, QACCEPTn and QDENY of every channel are low (checked by the test at every edge); the
bound Q-channel checker judges the same rule and the exit rule; no checker is switched off at
any point (tb_assert_on stays high from before the reset to the end); a channel whose QREQn is
low at the release keeps QACCEPTn low until QREQn rises, then raises it; one whose QREQn is
high raises QACCEPTn after the reset; no QDENY after the reset."""

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.env.fl_qch_util import bit, until
from dv.env.fl_seq_random import FlSeqRandom
from dv.model import fl_regmap as rm

RESET_HOLD_APB = 20        # APB cycles of reset (integration guide: at least 16 of the slowest)
RESET_LATENCY = 3          # core edges with core_rst_n low until QACCEPTn, QDENY low (guide)
Q_TIMEOUT = 300            # PWR0.q_timeout of the denied quiesce
ROUNDS = ("run", "ctrl_stopped", "port_stopped", "port_denied")
QCH_PORT = 0
BASE = 0x1800000


@pyuvm.test()
class FlSystemResetTest(FlBaseTest):
    SEED = 741

    def configure(self, tb):
        tb.regs[rm.PWR0] = (Q_TIMEOUT << 16) | (rm.PWR0_RESET & 0xFFFF)

    def start_traffic(self, base):
        seqs = [FlSeqRandom("rnd", gen=self.gen, port=p, n=400, base=base + p * 0x4000,
                            span=0x2000, rd_ratio=0.5, window=6, wait_prob=0.1, max_len=8)
                for p in range(self.cfg.NUM_PORTS)]
        return [cocotb.start_soon(s.start(self.env.agents[p].seqr)) for p, s in enumerate(seqs)]

    async def traffic(self, base, n):
        """n random bursts on every port; waits for them (data checked by the scoreboard)."""
        seqs = [FlSeqRandom("rnd", gen=self.gen, port=p, n=n, base=base + p * 0x4000,
                            span=0x2000, rd_ratio=0.5, window=6, wait_prob=0.1, max_len=8)
                for p in range(self.cfg.NUM_PORTS)]
        tasks = [cocotb.start_soon(s.start(self.env.agents[p].seqr)) for p, s in enumerate(seqs)]
        for t in tasks:
            await t

    def pins(self):
        """(port QACCEPTn, port QDENY, controller QACCEPTn, controller QDENY) as integers."""
        d = self.dut
        return (int(d.s_qaccept_n.value), int(d.s_qdeny.value), int(d.qaccept_n.value),
                int(d.qdeny.value))

    async def watch_reset(self, stop, out):
        """From the fall (just after a core edge): at every later core edge, records the edge
        number, whether every QACCEPTn and QDENY is low and whether the bound checkers are on
        (tb_assert_on); until stop[0]."""
        k = 0
        while not stop[0]:
            await RisingEdge(self.dut.core_clk)
            await ReadOnly()
            k += 1
            out.append((k, not any(self.pins()), bool(int(self.dut.tb_assert_on.value))))

    async def checked_reset(self, name, ctrl_qreq_in_reset, port_qreq_in_reset):
        """The system reset of round `name`; QREQn values set in the middle of the hold."""
        tb = self.tb
        d = self.dut
        cfg = self.cfg
        r = tb.rnd
        allq = (1 << cfg.NUM_PORTS) - 1
        if not int(d.tb_assert_on.value):
            raise FlTestFailure(f"{name}: bound checkers off before the reset")
        # No B or R handshake from here on: the scoreboard drops every open transaction, so a
        # response taken for one would be an error.
        for pif in self.env.pifs:
            pif.set_stall(0.0)
            pif.b.pause = True
            pif.r.pause = True
            for ch in (pif.aw, pif.w, pif.ar):
                ch.clear()
        await ClockCycles(self.env.pifs[0].clk, 4)
        await Timer(tb.port_ps[0] // 2, unit="ps")
        before = self.pins()
        lost = self.sb.system_reset()
        self.env.grants.arm(False)
        d.tb_exp_init_done.value = 0
        await RisingEdge(d.core_clk)
        self.phy.system_reset(True)
        for pif in self.env.pifs:
            pif.hold_reset(True)
        d.core_rst_n.value = 0
        d.apb_presetn.value = 0
        for p in range(cfg.NUM_PORTS):
            getattr(d, f"s_axi_p{p}_aresetn").value = 0
        stop = [False]
        edges = []
        mon = cocotb.start_soon(self.watch_reset(stop, edges))
        self.logger.info("%s: system reset at a core edge, %d transactions open, Q-channel pins "
                         "(s_qaccept_n, s_qdeny, qaccept_n, qdeny) = %s", name, lost, before)
        await Timer(RESET_HOLD_APB * tb.apb_ps // 2, unit="ps")
        d.qreq_n.value = ctrl_qreq_in_reset
        d.s_qreq_n.value = allq if port_qreq_in_reset else allq & ~(1 << QCH_PORT)
        await Timer(RESET_HOLD_APB * tb.apb_ps // 2, unit="ps")
        sigs = [d.core_rst_n, d.apb_presetn] + [getattr(d, f"s_axi_p{p}_aresetn")
                                                  for p in range(cfg.NUM_PORTS)]
        r.shuffle(sigs)
        for s in sigs:
            if s is d.core_rst_n:
                stop[0] = True
                await mon
            await Timer(r.randint(1, 3 * tb.core_ps), unit="ps")
            s.value = 1
            if s is d.core_rst_n:
                self.phy.system_reset(False)
        await ClockCycles(d.core_clk, 8)
        self.env.grants.arm(True)
        for pif in self.env.pifs:
            pif.hold_reset(False)
            pif.b.pause = False
            pif.r.pause = False
            pif.w.pause = False
            pif.set_stall(tb.stall, tb.stall_run)
        off = [k for k, low, on in edges if not on]
        if off or not int(d.tb_assert_on.value):
            raise FlTestFailure(f"{name}: bound checkers switched off by the reset (core edge "
                                f"{off[0] if off else 'after the release'})")
        late = [k for k, low, on in edges if k >= RESET_LATENCY and not low]
        if late:
            raise FlTestFailure(f"{name}: QACCEPTn or QDENY high at core edge {late[0]} of the "
                                f"reset (low from edge {RESET_LATENCY} on)")
        first = next((k for k, low, on in edges if low), None)
        self.logger.info("%s: every QACCEPTn and QDENY low from core edge %s after the reset "
                         "fell (%d edges watched)", name, first, len(edges))
        return before

    async def bring_up_again(self, name):
        await self.bring_up()
        if bit(self.dut.qdeny) or self.dut.s_qdeny.value.to_unsigned():
            raise FlTestFailure(f"{name}: QDENY high after the reset")

    async def round(self, k, name):
        d = self.dut
        cfg = self.cfg
        g = self.gen
        r = self.tb.rnd
        allq = (1 << cfg.NUM_PORTS) - 1
        base = BASE + k * 0x80000
        pif = self.env.pifs[QCH_PORT]
        tasks = self.start_traffic(base)
        await ClockCycles(d.core_clk, r.randint(200, 600))
        ctrl_q, port_q = 1, True
        if name == "run":
            if not (bit(d.qaccept_n) and bit(d.s_qaccept_n, QCH_PORT)):
                raise FlTestFailure("run: controller or port channel not in Q_RUN")
        elif name == "ctrl_stopped":
            d.qreq_n.value = 0
            await until(self, lambda: not bit(d.qaccept_n) or bit(d.qdeny), 40000,
                        "controller QACCEPTn low or QDENY")
            if bit(d.qdeny):
                raise FlTestFailure("ctrl_stopped: controller quiesce denied")
            await ClockCycles(d.core_clk, 50)
        elif name == "port_stopped":
            d.s_qreq_n.value = allq & ~(1 << QCH_PORT)
            await until(self, lambda: not bit(d.s_qaccept_n, QCH_PORT)
                        or bit(d.s_qdeny, QCH_PORT), Q_TIMEOUT + 2000,
                        f"port {QCH_PORT} QACCEPTn low or QDENY")
            if bit(d.s_qdeny, QCH_PORT):
                raise FlTestFailure("port_stopped: port quiesce denied")
            port_q = False
        else:
            # A write burst half accepted at the request: AW taken, W held back.
            for t in tasks[QCH_PORT:QCH_PORT + 1]:
                t.cancel()
            await ClockCycles(d.core_clk, 200)
            pif.bp[1].stop()
            pif.w.pause = True
            data = bytes(r.getrandbits(8) for _ in range(4 * cfg.AXI_BYTES))
            cocotb.start_soon(self.run_bursts([g.write(QCH_PORT, base + 0x70000, data,
                                                       axi_id=1)]))
            await ClockCycles(d.core_clk, 60)
            d.s_qreq_n.value = allq & ~(1 << QCH_PORT)
            await until(self, lambda: bit(d.s_qdeny, QCH_PORT), Q_TIMEOUT + 2000,
                        f"port {QCH_PORT} QDENY")
            port_q = False
        if not self.sb.outstanding():
            raise FlTestFailure(f"{name}: no transaction open at the reset")
        self.cov.event("reset_under_traffic")
        for t in tasks:
            t.cancel()
        before = await self.checked_reset(name, ctrl_q, port_q)
        if name == "ctrl_stopped" and before[2] & 1:
            raise FlTestFailure("ctrl_stopped: controller QACCEPTn high at the reset")
        if name in ("port_stopped", "port_denied"):
            exp = "QDENY" if name == "port_denied" else "QACCEPTn low"
            if (name == "port_denied") != bool((before[1] >> QCH_PORT) & 1) or \
                    (name == "port_stopped" and (before[0] >> QCH_PORT) & 1):
                raise FlTestFailure(f"{name}: port {QCH_PORT} not in {exp} at the reset")
        await self.bring_up_again(name)
        if not port_q:
            # Q_STOPPED from reset while QREQn stays low; QACCEPTn rises after QREQn does.
            await ClockCycles(d.core_clk, 50)
            if bit(d.s_qaccept_n, QCH_PORT):
                raise FlTestFailure(f"{name}: port {QCH_PORT} left Q_STOPPED after the reset "
                                    f"with QREQn low")
            d.s_qreq_n.value = allq
            await until(self, lambda: bit(d.s_qaccept_n, QCH_PORT), 400,
                        f"port {QCH_PORT} QACCEPTn high after QREQn rose")
        await until(self, lambda: bit(d.qaccept_n), 400, "controller QACCEPTn high")
        await self.traffic(base + 0x40000, 40)

    async def body(self):
        for k, name in enumerate(ROUNDS):
            await self.round(k, name)
