"""Core reset without the port resets (integration guide, "Resets" and "Per-port reset"; AXI4
port unit page, "Port reset": the core reset resets both sides of a port's five FIFOs and holds
the port through the port reset handshake).

Each round: random traffic on every port, all responses taken; then each port posts writes
whose B arrives while their lines are still in the write buffer (required: fewer WR commands at
the device model than posted lines when the reset starts). core_rst_n and apb_presetn go low
for RESET_APB_CYCLES APB cycles while every port's ARESETn stays high and its master keeps
running: during the reset each master issues a read of a posted line, a write of a new line, a
read of that line and a 1 KB read, with VALID held until the port takes them. Then the resets
are released in a random order and the controller is initialized again over APB.

Expected, from the specification: during the reset (from HOLD_LAG port clocks after its start)
no port raises AWREADY, WREADY, ARREADY, BVALID or RVALID (the port hold), and no BVALID or
RVALID until STATUS.init_done; the requests issued during the reset are taken afterwards and
answered with the reference model's data (the DRAM is initialized again, so a posted line
reads as the model's initial value: the write buffer's lines are lost with the core, never
written after the reset); afterwards every port takes PORT_RD_OUT one-line reads at once with
RREADY low (the outstanding count starts from zero) and writes beside them, and answers them;
then random traffic on every port completes, with the bound checkers on."""

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotb.utils import get_sim_time

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.env.fl_seq_random import FlSeqRandom
from dv.model import fl_regmap as rm

ROUNDS = 2
RESET_APB_CYCLES = 20      # at least 16 cycles of the slowest clock (integration guide)
HOLD_LAG = 6               # port clocks from the core reset to the hold at the port pins
POSTED = 6                 # posted write lines per port
BASE = 0xD00000
HOLD_SIGNALS = ("awready", "wready", "arready", "bvalid", "rvalid")


@pyuvm.test()
class FlCoreResetAloneTest(FlBaseTest):
    SEED = 651

    async def pins_quiet(self, p, names, until, out):
        """Records a cycle of port p with one of `names` high, until until[0] is set."""
        d = self.dut
        clk = getattr(d, f"s_axi_p{p}_aclk")
        sig = [(n, getattr(d, f"s_axi_p{p}_{n}")) for n in names]
        while not until[0]:
            await RisingEdge(clk)
            for n, s in sig:
                if int(s.value):
                    out.append((p, n, get_sim_time("ps")))

    async def handshakes(self, p, counts, stop):
        d = self.dut
        pre = f"s_axi_p{p}_"
        clk = getattr(d, pre + "aclk")
        v, r = getattr(d, pre + "arvalid"), getattr(d, pre + "arready")
        while not stop[0]:
            await RisingEdge(clk)
            if int(v.value) and int(r.value):
                counts[(p, "ar")] = counts.get((p, "ar"), 0) + 1

    async def core_reset(self, during):
        """core_rst_n and apb_presetn low, the port resets high; `during` (a coroutine function)
        runs once the hold is in place. Returns the pin records of the hold."""
        tb = self.tb
        d = self.dut
        cfg = self.cfg
        self.phy.system_reset(True)
        self.env.grants.arm(False)
        d.tb_exp_init_done.value = 0
        self.sb.ref.reset_epoch()
        d.core_rst_n.value = 0
        d.apb_presetn.value = 0
        await ClockCycles(self.env.pifs[0].clk, HOLD_LAG)
        seen = []
        until = [False]
        mons = [cocotb.start_soon(self.pins_quiet(p, HOLD_SIGNALS, until, seen))
                for p in range(cfg.NUM_PORTS)]
        await during()
        await Timer(RESET_APB_CYCLES * tb.apb_ps, unit="ps")
        if not int(d.tb_assert_on.value):
            raise FlTestFailure("assertions still off at the end of the core reset")
        until[0] = True
        for m in mons:
            await m
        sigs = [d.core_rst_n, d.apb_presetn]
        tb.rnd.shuffle(sigs)
        for s in sigs:
            await Timer(tb.rnd.randint(1, 3 * tb.core_ps), unit="ps")
            s.value = 1
            if s is d.core_rst_n:
                self.phy.system_reset(False)
        await ClockCycles(d.core_clk, 8)
        self.env.grants.arm(True)
        return seen

    async def init_again(self):
        """Bring-up over APB with STATUS polled back to back; returns a time at which
        STATUS.init_done was low in the core: the start of the last read that returned it low
        (register file unit page: the register is read in the core domain after the request's
        crossing, so after that start)."""
        tb = self.tb
        await self.bring_up(start=False)
        await self.apb.write(rm.CTRL, tb.ctrl | rm.CTRL_INIT_START)
        t_low = get_sim_time("ps")
        t_end = t_low + tb.init_timeout_cycles * tb.core_ps
        while True:
            t0 = get_sim_time("ps")
            st = await self.apb.read(rm.STATUS)
            if st & rm.STATUS_INIT_DONE:
                break
            t_low = t0
            if t0 > t_end:
                raise FlTestFailure(f"STATUS.init_done not set after the core reset ({st:#x})")
        if not self.dev.init_done:
            raise FlTestFailure("STATUS.init_done set before the device model saw the whole "
                                "programmed init sequence")
        self.t_init_done = get_sim_time("ps")
        self.dut.tb_exp_init_done.value = 1
        return t_low

    async def traffic(self, base, n):
        """n random bursts on every port, each in its own window above base; waits for them."""
        seqs = [FlSeqRandom("rnd", gen=self.gen, port=p, n=n, base=base + p * 0x4000,
                            span=0x2000, rd_ratio=0.5, window=6, wait_prob=0.1, max_len=8)
                for p in range(self.cfg.NUM_PORTS)]
        tasks = [cocotb.start_soon(s.start(self.env.agents[p].seqr)) for p, s in enumerate(seqs)]
        for t in tasks:
            await t

    async def init_checked(self, k):
        """init_again, with no BVALID or RVALID at any port before STATUS.init_done."""
        early = []
        until = [False]
        mons = [cocotb.start_soon(self.pins_quiet(p, ("bvalid", "rvalid"), until, early))
                for p in range(self.cfg.NUM_PORTS)]
        t_closed = await self.init_again()
        until[0] = True
        for m in mons:
            await m
        early = [e for e in early if e[2] < t_closed]
        if early:
            raise FlTestFailure(f"round {k}: responses before STATUS.init_done: {early[:6]}")

    async def read_limit(self, k, base, what):
        """Every port at its read limit with RREADY low (the AR FIFO, the ROB line cap and the
        line buffer hold PORT_RD_OUT one-line reads), writes beside them: each port takes
        exactly PORT_RD_OUT reads in 400 core cycles (its outstanding count starts from zero
        after `what`), then R is released and everything completes."""
        cfg = self.cfg
        g = self.gen
        r = self.tb.rnd
        lb = cfg.LINE_BYTES
        for pif in self.env.pifs:
            pif.set_channel_stall("r", 0.0, 1)
            pif.r.pause = True
        counts = {}
        stop = [False]
        hs = [cocotb.start_soon(self.handshakes(p, counts, stop)) for p in range(cfg.NUM_PORTS)]
        full = []
        for p in range(cfg.NUM_PORTS):
            for j in range(cfg.PORT_WR_OUT):
                full.append(g.write(p, base + 0x20000 + p * 0x1000 + j * lb,
                                    bytes(r.getrandbits(8) for _ in range(lb)), axi_id=j))
            for j in range(cfg.PORT_RD_OUT):
                full.append(g.read(p, base + 0x20000 + p * 0x1000 + j * lb, lb, axi_id=j))
        await self.run_bursts(full, wait=False)
        await ClockCycles(self.dut.core_clk, 400)
        stop[0] = True
        for t in hs:
            await t
        for pif in self.env.pifs:
            pif.r.pause = False
            pif.set_channel_stall("r", self.tb.stall, self.tb.stall_run)
        short = {p: counts.get((p, "ar"), 0) for p in range(cfg.NUM_PORTS)
                 if counts.get((p, "ar"), 0) != cfg.PORT_RD_OUT}
        if short:
            raise FlTestFailure(f"round {k}: after {what} ports took {short} reads, not "
                                f"{cfg.PORT_RD_OUT}, with RREADY low")
        await self.wait_bursts(full)

    async def round(self, k):
        cfg = self.cfg
        g = self.gen
        r = self.tb.rnd
        lb = cfg.LINE_BYTES
        base = BASE + k * 0x40000
        await self.traffic(base, 60)
        await self.drain()
        # Posted writes: their B taken, their lines counted at the device model.
        wr_cmds = [0]

        def count(e):
            if e["cmd"] in ("WR", "WRA"):
                wr_cmds[0] += 1
        self.dev.listeners.append(count)
        posted = [g.write(p, base + 0x30000 + (p * POSTED + j) * lb,
                          bytes(r.getrandbits(8) for _ in range(lb)), axi_id=j)
                  for p in range(cfg.NUM_PORTS) for j in range(POSTED)]
        await self.run_bursts(posted)
        n_wr = wr_cmds[0]
        self.dev.listeners.remove(count)
        if self.sb.outstanding():
            raise FlTestFailure(f"round {k}: {self.sb.outstanding()} transactions outstanding "
                                f"before the core reset")
        if n_wr >= len(posted):
            raise FlTestFailure(f"round {k}: every posted line was written to DRAM before the "
                                f"core reset (write buffer empty)")
        self.logger.info("round %d: core reset with %d of %d posted lines not yet written to "
                         "DRAM", k, len(posted) - n_wr, len(posted))
        pend = []

        async def during():
            for p in range(cfg.NUM_PORTS):
                a_new = base + 0x38000 + p * 0x800
                bl = [g.read(p, posted[p * POSTED].addr, lb, axi_id=1),
                      g.write(p, a_new, bytes(r.getrandbits(8) for _ in range(lb)), axi_id=2),
                      g.read(p, a_new, lb, axi_id=3),
                      g.read(p, base + 0x3c000 + p * 0x400, 1024, axi_id=4)]
                pend.extend(bl)
            await self.run_bursts(pend, wait=False)
        seen = await self.core_reset(during)
        if seen:
            raise FlTestFailure(f"round {k}: port pins not held during the core reset: "
                                f"{seen[:6]}")
        self.cov.event("reset_under_traffic")
        await self.init_checked(k)
        await self.wait_bursts(pend)
        await self.read_limit(k, base, "the core reset")
        await self.traffic(base, 40)

    async def body(self):
        for k in range(ROUNDS):
            await self.round(k)
