"""Write latencies across the range the register map accepts (register map, "Timing set":
T_PHY_WRLAT from FL_PHY_WRLAT_MIN to FL_PHY_WRLAT_MAX, T_PHY_WRDATA up to FL_PHY_WRDATA_MAX,
CWL inside FL_CWL_MIN .. FL_CWL_MAX and a CAS write latency of the MR2 table): traffic runs
under the reset set (tphy_wrlat 16, tphy_wrdata 0, CWL 16), then under each set below, each
applied in self-refresh:

- the smallest tphy_wrlat (8) with tphy_wrdata 0;
- the smallest tphy_wrlat with the largest tphy_wrdata (8 + 7);
- a middle pair (13 + 3: data on another phase than its enable);
- the largest tphy_wrlat with the largest tphy_wrdata (24 + 7);
- the same with CWL 20 (JESD79-4, "Mode Register" MR2: CWL 20 is a code of the table; the
  post-apply list writes MR2 with it; CL - CWL stays positive).

Under each set every port runs random bursts inside a small window of lines (full, random,
partial and zero strobes, so ECC read-modify-write fills; INCR, WRAP and FIXED; reads of the
same lines overlapping the writes), then every line of the window is read back from another
port after every response. Expected data: the reference model (strict grant-order check);
the DFI timing of every write: the PHY model and the DDR4 device model, which take
dfi_wrdata_en tphy_wrlat after the WR and the data and mask tphy_wrdata after each enable
(DFI specification, "Write Data Interface", tphy_wrlat and tphy_wrdata), so data placed one
clock early or late is written to the wrong beats and the read-back differs. Each set must
carry WRs one core cycle apart: a line placed early and held in the DFI data registers is
only seen wrong when the next line follows at once."""

import pyuvm

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.env.fl_seq_random import FlSeqRandom
from dv.env.fl_wrlat_steps import FlWrCount, apply_timing_set, mr2_list, run_seqs
from dv.model import fl_regmap as rm

SETS = [
    ("tphy_wrlat 8, tphy_wrdata 0", {"PHY_WRLAT": 8, "PHY_WRDATA": 0}, False),
    ("tphy_wrlat 8, tphy_wrdata 7", {"PHY_WRLAT": 8, "PHY_WRDATA": 7}, False),
    ("tphy_wrlat 13, tphy_wrdata 3", {"PHY_WRLAT": 13, "PHY_WRDATA": 3}, False),
    ("tphy_wrlat 24, tphy_wrdata 7", {"PHY_WRLAT": 24, "PHY_WRDATA": 7}, False),
    ("tphy_wrlat 24, tphy_wrdata 7, CWL 20", {"PHY_WRLAT": 24, "PHY_WRDATA": 7, "CWL": 20},
     True),
]
BURSTS = 56          # random bursts per set, shared by the ports (at least 12 per port)
WINDOW_LINES = 24    # lines of the window each set's traffic uses


@pyuvm.test()
class FlWrlatSweepTest(FlBaseTest):
    SEED = 721

    def configure(self, tb):
        tb.stall = 0.1
        tb.regs[rm.IRQ_EN] = 0x1FF

    async def traffic(self, base, label):
        cfg = self.cfg
        span = WINDOW_LINES * cfg.LINE_BYTES
        self.wrc.start(label)
        n = max(12, BURSTS // cfg.NUM_PORTS)
        seqs = [FlSeqRandom("rnd", gen=self.gen, port=p, n=n, base=base, span=span,
                            rd_ratio=0.45, window=6, wait_prob=0.05, max_len=8)
                for p in range(cfg.NUM_PORTS)]
        await run_seqs(self, seqs)
        await self.drain()
        np_ = cfg.NUM_PORTS
        back = [self.gen.read((k + 1) % np_, base + k * cfg.LINE_BYTES, cfg.LINE_BYTES,
                              axi_id=k % 4) for k in range(WINDOW_LINES)]
        await self.run_bursts(back)
        self.wrc.label = None

    async def body(self):
        self.wrc = FlWrCount()
        self.dev.listeners.append(self.wrc.event)
        cur = dict(self.tb.timing)
        await self.traffic(0x700000, "reset set")
        for k, (what, fields, cwl_change) in enumerate(SETS):
            new = dict(cur, **fields)
            await apply_timing_set(self, cur, new, what, mr2_list(new) if cwl_change else ())
            cur = new
            await self.traffic(0x700000 + 0x10000 * (k + 1), what)
        self.logger.info("WRs per timing set (pairs one cycle apart): %s",
                         {k: (v, self.wrc.pairs[k]) for k, v in self.wrc.wr.items()})
        with open("fl_metrics.txt", "a") as f:
            for k, (what, _, _) in enumerate([("reset set", None, None)] + SETS):
                f.write(f"wrlat_set{k}_wr {self.wrc.wr.get(what, 0)}\n"
                        f"wrlat_set{k}_wr_pairs {self.wrc.pairs.get(what, 0)}\n")
        thin = [k for k, v in self.wrc.pairs.items() if not v or not self.wrc.wr[k]]
        if thin:
            raise FlTestFailure(f"timing sets without WRs one core cycle apart: {thin}")
