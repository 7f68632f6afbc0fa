"""Read hitting a write as it drains, at the largest write latency (tphy_wrlat 24, tphy_wrdata
7, the register map's limits FL_PHY_WRLAT_MAX and FL_PHY_WRDATA_MAX: the line's data reaches
the DFI 31 DRAM clocks after its WR), timed from the WR on the DFI, with write-drain watermarks
1 / 0 (a write drains as soon as it is queued). Two kinds of traffic:

- trials: four loops in parallel, each on its own two lines of one open row: a write of the
  whole line or of some of its beats from one port, after a random delay of 0 .. 18 core cycles
  a second write (the whole line, the beats the first left out, or random strobes: ECC
  read-modify-write) from another port and a read of the line, and once every response is in
  and the line has drained, a read-back of the line (from DRAM: a second write that the buffer
  lost, or merged into a line whose WR had issued, shows there);
- rounds of random full and partial writes and one-line reads of four lines from every port at
  random gaps (reads meeting the line in every state).

Expected data: the reference model (strict grant-order check) and the device model behind the
DFI. For every WR the device model sees, the grants of its line from 2 cycles before to 8
cycles after the WR's cycle on the DFI are counted by offset (FlDrainOffsets: offset -2 meets
the write buffer in the cycle of the drain request, offset k in the (k + 2)-th cycle after it):
second writes (checked when a read of the line before its next write is checked strictly) and
reads (strict: checked by grant order). Every offset must have a checked second write and a
strict read."""

import cocotb
import pyuvm

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.env.fl_drain_offsets import FlDrainOffsets
from dv.env.fl_seq_hot_lines import FlSeqHotLines
from dv.env.fl_wrlat_steps import run_seqs
from dv.model import fl_regmap as rm

OFFSETS = range(-2, 9)
ROUNDS = 4          # rounds of random traffic, shared by the ports (at least 1)
TRIAL_LOOPS = 4
TRIALS = 80         # trials per loop, shared by the ports (at least 30)
DELAY_MAX = 18      # core cycles from the first write's hand-off to the second's
SETTLE = 40         # core cycles from the last response to the read-back (WR and line free)
BURSTS = 400        # per round, shared by the ports (at least 120 per port)


@pyuvm.test()
class FlRaceDrainLatTest(FlBaseTest):
    SEED = 731

    def configure(self, tb):
        tb.timing["PHY_WRLAT"] = 24
        tb.timing["PHY_WRDATA"] = 7
        tb.sched = (rm.sched_reset(tb.cfg) & 0x0000FFFF) | (1 << 16) | (0 << 24)
        tb.stall = 0.1

    def line_data(self):
        return bytes(self.tb.rnd.getrandbits(8) for _ in range(self.cfg.LINE_BYTES))

    async def trials(self, k):
        """Trial loop k on lines 2k and 2k + 1 of one row."""
        cfg = self.cfg
        g = self.gen
        r = self.tb.rnd
        np_ = cfg.NUM_PORTS
        bus = cfg.AXI_BYTES
        full = (1 << bus) - 1
        for n in range(max(30, TRIALS // np_)):
            a = 0x6C0000 + (2 * k + n % 2) * cfg.LINE_BYTES
            pa = (k + n) % np_
            pb = (pa + 1) % np_
            nb = cfg.LINE_BYTES // bus
            # First write: the whole line, or whole beats with some beats left out (a partial
            # line that needs no fill: the second write's beats then show in the mask).
            s1 = None
            if r.random() < 0.5:
                s1 = [r.choice((full, 0)) for _ in range(nb)]
                s1[r.randrange(nb)] = full
                s1[r.randrange(nb)] = 0
                s1 = s1 if any(s1) else None
            w1 = g.write(pa, a, self.line_data(), axi_id=k, strb=s1)
            await self.run_bursts([w1], wait=False)
            d = r.randint(0, DELAY_MAX)
            if d:
                await self.idle(d)
            # Second write: the whole line, the beats the first left out, or random strobes
            # (partial words: read-modify-write).
            kind = r.random()
            if kind < 0.4 or s1 is None and kind < 0.7:
                s2 = None
            elif kind < 0.7:
                s2 = [full ^ x for x in s1]
            else:
                s2 = [r.choice((full, 0, r.getrandbits(bus))) for _ in range(nb)]
                s2[r.randrange(nb)] |= 1
            w2 = g.write(pb, a, self.line_data(), axi_id=k, strb=s2)
            rd = g.read(r.choice((pa, pb)), a, cfg.LINE_BYTES, axi_id=k)
            await self.run_bursts([w2, rd], wait=False)
            await self.wait_bursts([w1, w2, rd])
            await self.idle(SETTLE)
            await self.run_bursts([g.read(pa, a, cfg.LINE_BYTES, axi_id=k)])

    async def body(self):
        cfg = self.cfg
        lb = cfg.LINE_BYTES
        offs = FlDrainOffsets(self.dut, cfg, OFFSETS)
        offs.start(self.dev, self.sb, self.env.grants)
        loops = [cocotb.start_soon(self.trials(k)) for k in range(TRIAL_LOOPS)]
        for t in loops:
            await t
        await self.drain()
        for rnd in range(max(1, ROUNDS // cfg.NUM_PORTS)):
            lines = [0x680000 + rnd * 0x10000 + k * lb * 5 for k in range(4)]
            await self.run_bursts([self.gen.write(p % cfg.NUM_PORTS, a, bytes(
                self.tb.rnd.getrandbits(8) for _ in range(lb))) for p, a in enumerate(lines)])
            seqs = [FlSeqHotLines("hot", gen=self.gen, clk=self.dut.core_clk, port=p,
                                  lines=lines, n=max(120, BURSTS // cfg.NUM_PORTS),
                                  gap_max=4 + 4 * rnd)
                    for p in range(cfg.NUM_PORTS)]
            await run_seqs(self, seqs)
            await self.drain()
        tab = offs.table()
        text = ", ".join(f"{k}: {v[1]}/{v[0]} W, {v[3]}/{v[2]} R" for k, v in tab.items())
        n_rd = sum(1 for g in offs.grants.values() if g[1] is not None)
        self.logger.info("grants around %d WRs by offset from the WR on the DFI (checked / all "
                         "second writes, strict / all reads): %s; %d of %d read grants strict",
                         len(offs.wrs), text, len(offs.strict), n_rd)
        with open("fl_metrics.txt", "a") as f:
            for k, v in tab.items():
                tag = f"m{-k}" if k < 0 else str(k)
                f.write(f"drain_lat_off{tag}_wr_checked {v[1]}\n"
                        f"drain_lat_off{tag}_rd_strict {v[3]}\n")
        if offs.missed or offs.key_errors:
            raise FlTestFailure(f"grant records missed: {offs.missed}, read grants not found "
                                f"in the record: {offs.key_errors}: the offsets cannot be "
                                f"counted")
        miss = [k for k, v in tab.items() if not v[1] or not v[3]]
        if miss:
            raise FlTestFailure(f"offsets from the WR without a checked second write or a "
                                f"strict read: {miss} ({text})")
