"""Q-channel wake from self-refresh (statement of work, camera-soc: Q-channel wake from
self-refresh to the first DRAM command, at most the programmed exit time plus 16 cycles).

Repeated controller quiesce and wake: QREQn low, QACCEPTn low once every rank is in
self-refresh (the device model confirms it); after a stay of 0 to 400 cycles (short ones meet
the DFI low-power handshake still settling) a request is presented at the stopped port (a
read to rank 0, to rank 1, a write, or reads to both ranks), then QREQn rises at a random
point of the core clock period. Measured: QREQn rise to the first DRAM command other than the
exits SRX/PDX (device model), in core cycles, against ceil(tXS / 4) + 16, tXS being the
programmed exit time (timing field XS, nCK; four nCK per core cycle). The first command per
rank is printed too; the data read back is checked by the scoreboard.

For the measured write wakes the master holds its W beats until the AW handshake; a last wake,
after the figure is written, sends the W beats of its write before AW is accepted (AXI4 allows
either order): the controller must not accept the quiesce with data taken in, which the bound
Q-channel checker verifies."""

import math

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge, Timer

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.model import fl_regmap as rm
from dv.model.fl_addr_map import FlAddrMap

STAYS = (0, 3, 40, 150, 400, 7, 90, 260, 30)
KINDS = ("rd0", "rd1", "wr", "rd01", "rd1", "rd0", "wr", "rd01", "wr_w_first")


@pyuvm.test()
class FlPerfWakeTest(FlBaseTest):
    SEED = 201

    def configure(self, tb):
        tb.stall = 0.0
        tb.coverage = False

    async def until(self, fn, cycles, what):
        for _ in range(cycles):
            if fn():
                return
            await ClockCycles(self.dut.core_clk, 1)
        raise FlTestFailure(f"{what} not seen within {cycles} core cycles")

    def bit(self, sig):
        return int(sig.value) & 1

    def requests(self, kind, k):
        cfg = self.cfg
        g = self.gen
        lb = cfg.LINE_BYTES
        out = []
        ranks = {"rd0": [0], "rd1": [1], "wr": [k % cfg.NUM_RANKS], "wr_w_first": [k % 2],
                 "rd01": [0, 1]}[kind]
        for n, rk in enumerate(ranks):
            rk = rk % cfg.NUM_RANKS
            a = self.amap.addr_of(rk, (k + n) % cfg.NBG, k % cfg.NBA, 100 + k, 8 * k)
            port = (k + n) % cfg.NUM_PORTS
            if kind.startswith("wr"):
                data = bytes(self.tb.rnd.getrandbits(8) for _ in range(lb))
                out.append(g.write(port, a, data, axi_id=k))
            else:
                out.append(g.read(port, a, lb, axi_id=k))
        return out

    async def body(self):
        d = self.dut
        cfg = self.cfg
        r = self.tb.rnd
        self.amap = FlAddrMap(cfg, *rm.map_reset(cfg))
        bound = math.ceil(self.tb.timing["XS"] / 4) + 16
        cmds = []
        self.dev.listeners.append(lambda e: cmds.append((e["cmd"], e["t"], e.get("rank"))))
        # Known contents for the reads.
        pre = []
        for k, kind in enumerate(KINDS):
            if not kind.startswith("wr"):
                for b in self.requests(kind, k):
                    lb = cfg.LINE_BYTES
                    pre.append(self.gen.write(b.port, b.addr, bytes(r.getrandbits(8)
                                                                    for _ in range(lb))))
        await self.run_bursts(pre)
        await self.idle(100)
        results = []
        for k, (stay, kind) in enumerate(zip(STAYS, KINDS)):
            d.qreq_n.value = 0
            await self.until(lambda: not self.bit(d.qaccept_n) or self.bit(d.qdeny), 20000,
                             f"wake {k}: controller QACCEPTn low or QDENY")
            if self.bit(d.qdeny):
                raise FlTestFailure(f"wake {k}: controller quiesce denied while idle")
            states = [rk.state for rk in self.dev.ranks]
            if any(s != "self-refresh" for s in states):
                raise FlTestFailure(f"wake {k}: QACCEPTn low with ranks {states}")
            await self.idle(stay)
            reqs = self.requests(kind, k)
            hold_w = kind == "wr"
            if hold_w:
                for b in reqs:
                    self.env.pifs[b.port].w.pause = True
            task = cocotb.start_soon(self.run_bursts(reqs))
            await ClockCycles(d.core_clk, 12)
            if any(b.done.is_set() for b in reqs):
                raise FlTestFailure(f"wake {k}: a request completed while the controller was "
                                    f"quiesced")
            n0 = len(cmds)
            await Timer(r.randrange(1, self.tb.core_ps), unit="ps")
            c_wake = self.now_cycles()
            d.qreq_n.value = 1
            if hold_w:
                cocotb.start_soon(self.release_w(reqs))
            await self.until(lambda: any(c not in ("SRX", "PDX") for c, t, rk in cmds[n0:]),
                             4000, f"wake {k}: first DRAM command")
            first = next(t for c, t, rk in cmds[n0:] if c not in ("SRX", "PDX"))
            wake = (first >> 2) - c_wake
            await task
            await self.until(lambda: self.bit(d.qaccept_n), 200, f"wake {k}: QACCEPTn high")
            srx = [(t >> 2) - c_wake for c, t, rk in cmds[n0:] if c == "SRX"]
            per_rank = {}
            for c, t, rk in cmds[n0:]:
                if c not in ("SRX", "PDX") and rk not in per_rank:
                    per_rank[rk] = (c, (t >> 2) - c_wake)
            results.append((k, kind, stay, wake, srx, per_rank))
            self.logger.info("wake %d (%s, stay %d): QREQn high to first DRAM command %d cycles "
                             "(bound %d); SRX at %s; first command per rank %s", k, kind, stay,
                             wake, bound, srx, dict(sorted(per_rank.items())))
            if k == len(KINDS) - 2:
                self.report(results, bound)
            await self.idle(r.randint(20, 120))
        self.report(results, bound)

    async def release_w(self, reqs):
        """Release the held W beats of each write once its AW handshake is seen."""
        d = self.dut
        for b in reqs:
            pre = f"s_axi_p{b.port}_"
            clk = getattr(d, pre + "aclk")
            while not (int(getattr(d, pre + "awvalid").value)
                       and int(getattr(d, pre + "awready").value)):
                await RisingEdge(clk)
            await RisingEdge(clk)
            self.env.pifs[b.port].w.pause = False

    def report(self, results, bound):
        worst = max(x[3] for x in results)
        self.logger.info("Q-channel wake: worst %d cycles over %d wakes, bound %d = ceil(tXS %d "
                         "/ 4) + 16", worst, len(results), bound, self.tb.timing["XS"])
        with open("fl_metrics.txt", "a") as f:
            f.write(f"wake_worst_cycles {worst}\nwake_bound {bound}\nwakes {len(results)}\n")
        bad = [(k, w) for k, _, _, w, _, _ in results if w > bound]
        if bad:
            raise FlTestFailure(f"Q-channel wake above tXS + 16 = {bound} cycles: "
                                f"(wake, cycles) {bad}")
