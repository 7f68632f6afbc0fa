"""Core reset with the port resets under traffic, asserted at different times and released in
either order (integration guide, "Resets": assert them together, release them in any order;
"Per-port reset": the ports are reset with the core, transactions outstanding at a core reset
are lost; AXI4 port unit page, "Port reset": the core reset starts a port hold through the
port reset handshake, as a port reset does).

Each round: random reads and writes on every port, RREADY of every other port held low so that
reads stay open; once transactions are outstanding (required) the sequences stop and the
resets come: core_rst_n with apb_presetn and every ARESETn, one side first (the core in even
rounds, the ports in odd ones) and the other SKEW port clocks later (seeded, up to SKEW_MAX);
the core reset lasts CORE_HOLD, the port resets shorter (released first) or longer (released
last) than it, by round. Then the controller is initialized again over APB; while it is, each
master presents a read of a line written before the reset, a write of a new line and a read of
it, VALID held until the port takes them.

Expected, from the specification: from HOLD_LAG port clocks after the first reset asserts until
the last is released no port raises AWREADY, WREADY, ARREADY, BVALID or RVALID (the hold; a
READY there would take a transaction that the reset then loses); no BVALID or RVALID before
STATUS.init_done and no response for a transaction issued before the reset (the scoreboard
holds none: any is an error); the requests presented after the reset are answered with the
reference model's data (the DRAM is initialized again: a line written before the reset reads as
the model's initial value); every port then takes PORT_RD_OUT one-line reads at once with
RREADY low (its outstanding counts start from zero) and writes beside them; random traffic
completes; bound AXI and Q-channel checkers on throughout."""

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, Timer

from dv.env.fl_base_test import FlTestFailure
from dv.env.fl_seq_random import FlSeqRandom
from dv.tests.test_core_reset_alone import HOLD_LAG, HOLD_SIGNALS, FlCoreResetAloneTest

ROUNDS = 4
SKEW_MAX = 24              # port clocks between the first and the last reset assertion
CORE_HOLD = 24             # APB cycles of core_rst_n low (at least 16 of the slowest clock)
PORT_SHORT = 17            # APB cycles of ARESETn low when the ports are released first
PORT_LONG = 40             # ... when they are released last
BASE = 0x1400000


@pyuvm.test()
class FlCorePortResetTest(FlCoreResetAloneTest):
    SEED = 721

    async def open_traffic(self, base):
        """Random traffic on every port, RREADY of the odd ports low; stopped once transactions
        are outstanding. Returns the number outstanding."""
        cfg = self.cfg
        for p, pif in enumerate(self.env.pifs):
            if p % 2 == 1:
                pif.set_channel_stall("r", 0.0, 1)
                pif.r.pause = True
        seqs = [FlSeqRandom("rnd", gen=self.gen, port=p, n=200, base=base + p * 0x4000,
                            span=0x2000, rd_ratio=0.5, window=6, wait_prob=0.1, max_len=8)
                for p in range(cfg.NUM_PORTS)]
        tasks = [cocotb.start_soon(s.start(self.env.agents[p].seqr)) for p, s in enumerate(seqs)]
        await ClockCycles(self.dut.core_clk, self.tb.rnd.randint(150, 400))
        for t in tasks:
            t.cancel()
        return self.sb.outstanding()

    async def resets(self, k):
        """The skewed resets of round k; returns the pin records of the hold."""
        tb = self.tb
        d = self.dut
        cfg = self.cfg
        r = tb.rnd
        core_first = k % 2 == 0
        port_hold = PORT_SHORT if k in (0, 3) else PORT_LONG
        skew = r.randint(HOLD_LAG + 2, SKEW_MAX)
        pclk = self.env.pifs[0].clk
        seen = []
        until = [False]

        def assert_core():
            self.phy.system_reset(True)
            self.sb.ref.reset_epoch()
            d.core_rst_n.value = 0
            d.apb_presetn.value = 0

        def assert_ports():
            for p, pif in enumerate(self.env.pifs):
                pif.hold_reset(True)
                getattr(d, f"s_axi_p{p}_aresetn").value = 0

        async def release_ports():
            await Timer(port_hold * tb.apb_ps, unit="ps")
            for p in r.sample(range(cfg.NUM_PORTS), cfg.NUM_PORTS):
                await Timer(r.randint(1, 3 * tb.core_ps), unit="ps")
                getattr(d, f"s_axi_p{p}_aresetn").value = 1

        async def release_core():
            await Timer(CORE_HOLD * tb.apb_ps, unit="ps")
            if not int(d.tb_assert_on.value):
                raise FlTestFailure("assertions still off at the end of the core reset")
            sigs = [d.core_rst_n, d.apb_presetn]
            r.shuffle(sigs)
            for s in sigs:
                await Timer(r.randint(1, 3 * tb.core_ps), unit="ps")
                s.value = 1
                if s is d.core_rst_n:
                    self.phy.system_reset(False)

        # No B or R handshake from here until after the resets: the scoreboard drops every
        # open transaction now, so a response taken for one would be an error.
        for pif in self.env.pifs:
            pif.set_stall(0.0)
            pif.b.pause = True
            pif.r.pause = True
            for ch in (pif.aw, pif.w, pif.ar):
                ch.clear()
        # Half a period after an edge, so that no beat taken at an edge is still on its way
        # to the scoreboard.
        await ClockCycles(pclk, 4)
        await Timer(self.tb.port_ps[0] // 2, unit="ps")
        lost = self.sb.system_reset()
        self.env.grants.arm(False)
        d.tb_exp_init_done.value = 0
        (assert_core if core_first else assert_ports)()
        await ClockCycles(pclk, HOLD_LAG)
        mons = [cocotb.start_soon(self.pins_quiet(p, HOLD_SIGNALS, until, seen))
                for p in range(cfg.NUM_PORTS)]
        await ClockCycles(pclk, skew - HOLD_LAG)
        # The side asserted first is released from its own start, so with the ports first a
        # short port reset can end before the core reset does by less than the skew.
        first = cocotb.start_soon(release_core() if core_first else release_ports())
        (assert_ports if core_first else assert_core)()
        second = cocotb.start_soon(release_ports() if core_first else release_core())
        await first
        await second
        until[0] = True
        for m in mons:
            await m
        await ClockCycles(d.core_clk, 8)
        self.env.grants.arm(True)
        for pif in self.env.pifs:
            pif.hold_reset(False)
            pif.b.pause = False
            pif.r.pause = False
            pif.set_stall(tb.stall, tb.stall_run)
        self.logger.info("round %d: %s first, the other %d port clocks later; ports released "
                         "%s; %d transactions lost", k, "core" if core_first else "ports", skew,
                         "first" if port_hold < CORE_HOLD else "last", lost)
        return seen

    async def round(self, k):
        cfg = self.cfg
        g = self.gen
        r = self.tb.rnd
        lb = cfg.LINE_BYTES
        base = BASE + k * 0x40000
        # Lines in DRAM before the reset: after it they read as the model's initial value.
        old = [g.write(p, base + 0x30000 + p * lb, bytes(r.getrandbits(8) for _ in range(lb)),
                       axi_id=1) for p in range(cfg.NUM_PORTS)]
        await self.run_bursts(old)
        n_open = await self.open_traffic(base)
        if not n_open:
            raise FlTestFailure(f"round {k}: no transaction outstanding at the resets")
        seen = await self.resets(k)
        if seen:
            raise FlTestFailure(f"round {k}: port pins not held during the resets: {seen[:6]}")
        self.cov.event("reset_under_traffic")
        pend = []
        for p in range(cfg.NUM_PORTS):
            a_new = base + 0x38000 + p * 0x800
            pend += [g.read(p, old[p].addr, lb, axi_id=2),
                     g.write(p, a_new, bytes(r.getrandbits(8) for _ in range(lb)), axi_id=3),
                     g.read(p, a_new, lb, axi_id=4)]
        await self.run_bursts(pend, wait=False)
        await self.init_checked(k)
        await self.wait_bursts(pend)
        await self.read_limit(k, base, "the resets")
        await self.traffic(base, 15)

    async def body(self):
        for k in range(ROUNDS):
            await self.round(k)
