"""Controller quiesce requested while the write buffer holds partial-line writes that need a
read-modify-write under ECC (statement of work races: quiesce with the write buffer non-empty,
a partial-write read-modify-write racing a second write to the same line; write buffer unit
page; power manager unit page, "Q-channel"; AMBA Low Power Interface Specification,
Q-Channel).

Each round: whole lines of known data are written and put in DRAM by a controller quiesce and
wake; then every line gets a partial write (a run of bytes inside the line that covers part of
two ECC words), and every other line a second partial write from another port to other bytes
of the same ECC words; once every B has arrived the controller's QREQn falls. Required: at least
one partial line whose WR the device model has not seen when QREQn falls (the line is still in
the write buffer, its read-modify-write not done).

Expected: the quiesce is accepted, never denied (only posted writes are open, PWR0.q_timeout
far above the drain); every partial line is read from DRAM before its WR (the write buffer
page: partial ECC words are completed by a fill read); when QACCEPTn falls every rank is in
self-refresh and every line in DRAM
(device model storage) is the old data with both partial writes merged, their ECC lanes checked
by the device model against the SECDED code; after the wake every line reads back with the
reference model's data."""

import pyuvm

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.env.fl_qch_util import all_sr, bit, until
from dv.model import fl_regmap as rm
from dv.model.fl_addr_map import FlAddrMap

Q_TIMEOUT = 8000           # PWR0.q_timeout, core cycles
ROUNDS = 3
LINES = 8                  # partial lines per round
BASE = 0x1200000


@pyuvm.test()
class FlQchRmwTest(FlBaseTest):
    SEED = 681

    def configure(self, tb):
        tb.stall = 0.0
        tb.regs[rm.PWR0] = (Q_TIMEOUT << 16) | (rm.PWR0_RESET & 0xFFFF)

    def key(self, addr):
        rk, bg, ba, row, col = self.amap.map(addr >> self.cfg.OFF_BITS)
        return (rk, bg, ba, row, col >> 3)

    def dram_line(self, addr):
        cfg = self.cfg
        wb = cfg.WORD_BYTES
        beats = self.dev.read_line(self.key(addr))
        return b"".join((beats[n] & ((1 << (8 * wb)) - 1)).to_bytes(wb, "little")
                        for n in range(cfg.LINE_BYTES // wb))

    async def quiesce(self, what):
        """Controller QREQn low until QACCEPTn falls (a QDENY fails), then QREQn high."""
        d = self.dut
        d.qreq_n.value = 0
        await until(self, lambda: not bit(d.qaccept_n) or bit(d.qdeny), Q_TIMEOUT + 2000,
                    f"controller QACCEPTn low or QDENY ({what})")
        if bit(d.qdeny):
            raise FlTestFailure(f"controller quiesce denied with only posted writes open ({what})")
        if not all_sr(self):
            raise FlTestFailure(f"controller quiesce accepted with ranks "
                                f"{[rk.state for rk in self.dev.ranks]} ({what})")

    async def wake(self):
        d = self.dut
        d.qreq_n.value = 1
        await until(self, lambda: bit(d.qaccept_n), 2000, "controller QACCEPTn rise")

    async def round(self, k):
        cfg = self.cfg
        g = self.gen
        r = self.tb.rnd
        lb = cfg.LINE_BYTES
        wb = cfg.WORD_BYTES
        addrs = [BASE + k * 0x100000 + j * 0x1040 for j in range(LINES)]
        old = {a: bytes(r.getrandbits(8) for _ in range(lb)) for a in addrs}
        await self.run_bursts([g.write(j % cfg.NUM_PORTS, a, old[a], axi_id=1)
                               for j, a in enumerate(addrs)])
        await self.quiesce("whole lines")
        if any(self.dram_line(a) != old[a] for a in addrs):
            raise FlTestFailure(f"round {k}: whole lines not in DRAM at the quiesce")
        await self.wake()
        # Partial writes: bytes [lo, hi) across the boundary of ECC words 0 and 1; the second
        # write takes other bytes of the same two words.
        want = {a: bytearray(old[a]) for a in addrs}
        wr = []
        for j, a in enumerate(addrs):
            lo = r.randint(1, wb - 1)
            hi = r.randint(wb + 1, 2 * wb - 1)
            data = bytes(r.getrandbits(8) for _ in range(hi - lo))
            wr.append(g.write(j % cfg.NUM_PORTS, a + lo, data, axi_id=2, size=0))
            want[a][lo:hi] = data
            if j % 2 == 0:
                lo2, hi2 = (0, lo) if lo > 1 else (hi, 2 * wb)
                data2 = bytes(r.getrandbits(8) for _ in range(hi2 - lo2))
                wr.append(g.write((j + 1) % cfg.NUM_PORTS, a + lo2, data2, axi_id=3, size=0))
                want[a][lo2:hi2] = data2
        seen = set()
        fills = set()

        def on_wr(e):
            if e["cmd"] not in ("WR", "WRA", "RD", "RDA"):
                return
            key = (e["rank"], e["bg"], e["ba"], e["row"], e["col"] >> 3)
            if e["cmd"].startswith("WR"):
                seen.add(key)
            elif key not in seen:
                fills.add(key)
        self.dev.listeners.append(on_wr)
        await self.run_bursts(wr)
        pending = [a for a in addrs if self.key(a) not in seen]
        self.dut.qreq_n.value = 0
        self.logger.info("round %d: QREQn low with %d of %d partial lines not yet written to "
                         "DRAM", k, len(pending), len(addrs))
        if not pending:
            raise FlTestFailure(f"round {k}: every partial line written to DRAM before the "
                                f"quiesce request (state not reached)")
        await self.quiesce("partial lines")
        self.dev.listeners.remove(on_wr)
        no_fill = [hex(a) for a in addrs if self.key(a) not in fills]
        if no_fill:
            raise FlTestFailure(f"round {k}: partial lines written without a fill read before "
                                f"their WR: {no_fill}")
        bad = [hex(a) for a in addrs if self.dram_line(a) != bytes(want[a])]
        if bad:
            raise FlTestFailure(f"round {k}: quiesce accepted with partial writes not merged in "
                                f"DRAM: {bad}")
        self.cov.event("self_refresh")
        await self.wake()
        await self.run_bursts([g.read((j + 1) % cfg.NUM_PORTS, a, lb, axi_id=4)
                               for j, a in enumerate(addrs)])

    async def body(self):
        self.amap = FlAddrMap(self.cfg, *rm.map_reset(self.cfg))
        for k in range(ROUNDS):
            await self.round(k)
