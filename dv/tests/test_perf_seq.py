"""DFI read-data utilization, four sequential streams in distinct banks (statement of work,
camera-soc: sequential 256-byte reads from four ports, at least 85 % DFI read-data
utilization, with refresh on).

Ports 0..3 each issue sequential 256-byte INCR reads (full width, one ID per port, up to 16
outstanding, no backpressure). Stream p starts at p x 32 KiB: in the default address map
(register map, "Default address map": bank group at line bit 0, column at 2, bank at 9, rank at
11, row at 12) that is bank p of rank 0, all four bank groups, so the four streams start in
four distinct banks of the same row and, advancing at the same rate, stay in distinct banks
(a stream that runs ahead enters the row its neighbour opened: a row hit, never a conflict).
The same-bank case (streams 16 MiB apart, different rows of the same banks) is the
bandwidth test's.

Refresh is on at the reset tREFI with the postponement limit REF.postpone_max = 1: every
refresh is forced when due, which is the steady state of any limit under continuous traffic
(with the reset limit of 8 a window shorter than 8 tREFI could hide every refresh by
postponing it). The window must hold at least floor(window / tREFI) refreshes of each rank.

Measured on the PHY model: phases with dfi_rddata_valid / (4 x core cycles) over WINDOW core
cycles after WARMUP; the DRAM command mix of the window (device model) is printed."""

import cocotb
import pyuvm

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.env.fl_seq_bursts import FlSeqBursts

WINDOW = 6400
WARMUP = 1200
TARGET = 0.85
STREAM_STRIDE = 0x8000      # one bank (bank field at line bit 9) of the default map
BURST = 256
OUTSTANDING = 16
POSTPONE = 1


@pyuvm.test()
class FlPerfSeqTest(FlBaseTest):
    SEED = 171

    def configure(self, tb):
        tb.stall = 0.0
        tb.postpone = POSTPONE
        tb.coverage = False
        tb.watchdog_cycles = 200000

    async def stream(self, p, stop):
        g = self.gen
        addr = STREAM_STRIDE * p
        out = []
        while not stop[0]:
            b = g.read(p, addr, BURST, axi_id=p)
            addr += BURST
            out.append(b)
            await FlSeqBursts("s", [b]).start(self.env.agents[p].seqr)
            while len([o for o in out if not o.done.is_set()]) >= OUTSTANDING:
                await out[0].done.wait()
                out = [o for o in out if not o.done.is_set()]

    async def body(self):
        cfg = self.cfg
        if cfg.NUM_PORTS < 4:
            raise FlTestFailure(f"four ports needed, {cfg.name} has {cfg.NUM_PORTS}")
        cmds = []
        self.dev.listeners.append(lambda e: cmds.append(e))
        stop = [False]
        tasks = [cocotb.start_soon(self.stream(p, stop)) for p in range(4)]
        await self.idle(WARMUP)
        n0 = len(cmds)
        v0, c0 = self.phy.valid_phases, self.now_cycles()
        await self.idle(WINDOW)
        v1, c1 = self.phy.valid_phases, self.now_cycles()
        win = cmds[n0:]
        stop[0] = True
        for t in tasks:
            await t
        cyc = c1 - c0
        util = (v1 - v0) / (4.0 * cyc)
        mix = {}
        for e in win:
            k = e["cmd"] if e["cmd"] not in ("RD", "RDA") else ("RD hit" if e.get("hit")
                                                                else "RD miss")
            mix[k] = mix.get(k, 0) + 1
        nr = cfg.NUM_RANKS
        refs = [sum(1 for e in win if e["cmd"] == "REF" and e["rank"] == r) for r in range(nr)]
        banks = sorted({(e["rank"], e["bg"], e["ba"]) for e in win if e["cmd"] == "ACT"})
        trefi_cyc = self.tb.timing["REFI"] / 4.0
        need = int(cyc // trefi_cyc)
        self.logger.info("DFI read-data utilization %.4f over %d cycles (target %.2f); REF per "
                         "rank %s (at least %d each); commands in the window %s; %d banks "
                         "activated", util, cyc, TARGET, refs, need, dict(sorted(mix.items())),
                         len(banks))
        with open("fl_metrics.txt", "a") as f:
            f.write(f"seq4_rd_utilization {util:.4f}\nseq4_window_cycles {cyc}\n"
                    f"seq4_refreshes {' '.join(str(r) for r in refs)}\n")
        if any(r < need for r in refs):
            raise FlTestFailure(f"refreshes per rank in the window {refs}, at least {need} "
                                f"expected: refresh must run at its rate")
        if util < TARGET:
            raise FlTestFailure(f"DFI read-data utilization {util:.4f} below the target {TARGET}")
