"""ROB forward FIFO at its full depth (doc/units/dfi.rst, "Read reorder buffer" and "Line
storage"): the write buffer delivers a forward two cycles after accepting it (fwd_valid in
a + 2, no back-pressure; doc/units/wbuf.rst, "Latency") and accepts one only while the ROB's
forward credit is high, which it is while the FIFO holds at most three lines. A forward accepted
in t may find the two accepted in t - 1 and t - 2 not yet pushed, so the FIFO must hold 3 + 2 + 1
= 6 lines. It empties by writing the ROB's line RAM in cycles without a DRAM line (the RAM has
one write port and DRAM lines take it whenever they arrive) or by releasing its head line when
that line's entry is the head of its ID and its port takes lines.

Each round of the test: with port 0's RREADY held low, port 0 writes six full lines (one
burst); a few cycles later (the write lead) every other port reads one burst of DRAM lines of a
fresh row (port p the p-th run of lines; the lines rotate over the bank groups, so after one
ACT per bank group the RDs go back to back and the lines reach the ROB in consecutive cycles,
and the queued reads keep the write queue from draining, which it does at once with no read
available); a delay later port 0 reads one DRAM line (ID 2) in the bank of port 1's burst, in
another row, so it is served after the row hits, and then its six lines in one burst of the
same ID, both with AxQOS 15 (the arbiter grants their pieces back to back). Those six are
forwards from the write buffer (the read check sees the write's lines;
the read does not wait for the B, so the scoreboard accepts the old or the new data of a line
whose write it overtook, byte-exactly). Their read-queue entries take the entries freed by the
other ports' RDs, so the forwards reach the ROB while those RDs' lines hold the RAM's write
port, and they queue behind the ID's head, whose line comes later. The rounds sweep the write
lead and the delay.

Checks: every byte is checked by the scoreboard against the reference model; the ROB's bound
checker flags a forward that arrives at a full FIFO (fl_rob_rel_chk a_fwd_no_overrun) and the
FIFO's own checker a word dropped; the base test's watchdogs flag a hang. The test fails unless
the FIFO was seen holding all six lines at once (the high-water mark kept by fl_rob_rel_chk), so
that an undersized FIFO would have been overrun by the same traffic, and unless at least half of
port 0's reads of its lines were served from the write buffer (no RD to those lines on the
device model's command bus)."""

import pyuvm
from cocotb.triggers import ClockCycles

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.model import fl_regmap as rm
from dv.model.fl_addr_map import FlAddrMap

FWD_SLACK = 3   # doc/units/dfi.rst, "Line storage": credit high while at most 3 lines are held
FWD_LAT = 2     # doc/units/wbuf.rst, "Latency": forward accepted in a, fwd_valid in a + 2
FWD_DEPTH = FWD_SLACK + FWD_LAT + 1
N_FWD = 6       # lines port 0 reads back from the write buffer per round
A_LINES = 8     # DRAM lines per burst of each other port (the ROB cap at doorbell-cam)
WRITE_LEADS = (4, 8)
DELAYS = range(10, 31)
ROUNDS = [(e, d) for e in WRITE_LEADS for d in DELAYS]
ROW0 = 200


@pyuvm.test()
class FlFwdFifoFullTest(FlBaseTest):
    SEED = 721

    def configure(self, tb):
        cfg = tb.cfg
        tb.stall = 0.0
        # Writes stay in the buffer while reads are queued: high watermark at the buffer size.
        hi = cfg.WB_LINES
        tb.sched = (rm.sched_reset(cfg) & 0x0000FFFF) | (hi << 16) | ((hi // 2) << 24)
        # No ROB lines or read-queue entries kept back for urgent reads (none are issued).
        tb.regs[rm.URGENT_RSV] = 0

    def rand_bytes(self, n):
        r = self.tb.rnd
        return bytes(r.getrandbits(8) for _ in range(n))

    def line_keys(self, amap, addr, n):
        keys = set()
        for k in range(n):
            rank, bg, ba, row, col = amap.map((addr >> self.cfg.OFF_BITS) + k)
            keys.add((rank, bg, ba, row, col >> 3))
        return keys

    async def body(self):
        cfg = self.cfg
        g = self.gen
        lb = cfg.LINE_BYTES
        if cfg.NUM_PORTS < 2:
            raise FlTestFailure("needs two ports")
        amap = FlAddrMap(cfg, *rm.map_reset(cfg))
        rob_chk = self.dut.u_ddrc.u_req.u_rob.u_rel_chk
        rds = []

        def listen(e):
            if e["cmd"] == "RD":
                rds.append(e["key"])

        self.dev.listeners.append(listen)
        streams = list(range(1, cfg.NUM_PORTS))
        nba = cfg.NBA
        # Port 0's lines: rank 0, the last bank, a row of their own.
        b_base = amap.addr_of(0, 0, nba - 1, ROW0 - 1, 0)
        b_keys = self.line_keys(amap, b_base, N_FWD)
        pif0 = self.env.pifs[0]
        pif0.set_channel_stall("r", 0.0, 1)
        served = 0
        total = 0
        levels = []
        for rnd_i, (e, d) in enumerate(ROUNDS):
            row = ROW0 + 2 * rnd_i
            n_rd = len(rds)
            rob_chk.fwd_level_max.value = 0
            pif0.r.pause = True
            # Port p reads the p-th run of A_LINES lines of one fresh row of bank 0 (every bank
            # group), so that after one ACT per bank group every RD is a row hit.
            a_base = amap.addr_of(0, 0, 0, row, 0)
            batches = [g.read(p, a_base + (p - 1) * A_LINES * lb, A_LINES * lb, axi_id=0)
                       for p in streams]
            wr = g.write(0, b_base, self.rand_bytes(N_FWD * lb), axi_id=1)
            await self.run_bursts([wr], wait=False)
            await ClockCycles(self.dut.core_clk, e)
            await self.run_bursts(batches, wait=False)
            await ClockCycles(self.dut.core_clk, d)
            # The head of ID 2: a DRAM line in the bank of port 1's burst, another row (served
            # after that burst's row hits); then the forwards, behind it in ID order. AxQOS 15
            # (ARB.qos_en is on from reset): the arbiter grants port 0's pieces back to back.
            blk = g.read(0, amap.addr_of(0, 0, 0, row + 1, 0), lb, axi_id=2, qos=15)
            fwd = g.read(0, b_base, N_FWD * lb, axi_id=2, qos=15)
            await self.run_bursts([blk, fwd], wait=False)
            await self.wait_bursts(batches)
            await self.idle(20)
            pif0.r.pause = False
            await self.wait_bursts([wr, blk, fwd])
            to_dram = len(b_keys & set(rds[n_rd:]))
            served += N_FWD - to_dram
            total += N_FWD
            levels.append(int(rob_chk.fwd_level_max.value))
        top = max(levels)
        first = next((ROUNDS[i] for i, v in enumerate(levels) if v == top), None)
        self.logger.info("forward FIFO high-water mark %d lines (first in round (write lead, "
                         "delay) %s; per round %s); %d of %d reads of port 0's lines served "
                         "from the write buffer", top, first, levels, served, total)
        with open("fl_metrics.txt", "a") as f:
            f.write(f"fwd_fifo_max_lines {top}\nfwd_fifo_forwards {served}\n")
        if 2 * served < total:
            raise FlTestFailure(f"only {served} of {total} reads of port 0's lines were served "
                                f"from the write buffer")
        if top < FWD_DEPTH:
            raise FlTestFailure(f"the forward FIFO held at most {top} lines, not its "
                                f"{FWD_DEPTH}: the traffic did not load it")
