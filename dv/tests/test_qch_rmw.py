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
reference model's data.

Then the drain's last work is one partial line (the probe): whole lines are put in DRAM as
above; each probe step, once the ranks can take reads again after the last wake (tXSDLL, the
exit's REF), writes one partial line (bytes across ECC words 0 and 1) and drops QREQn d core
cycles after the port takes its AW, for d over PROBE_DELAYS, so that the
drain ends at some step while the line's fill RD is in flight or its fill data is being merged
(the write queue entry is then hidden from the scheduler) and at others before its WR or while
the WR's data is on its way. Expected at every step, as above: accepted, the fill RD before
the WR, every rank in self-refresh and the line merged in DRAM when QACCEPTn falls.

Throughout: no WR and no write data reach the device model while the controller's QACCEPTn is
low (nothing is written after the acceptance), and the bound drain checker
(fl_power_drain_chk) holds: the quiesce's self-refresh request and QACCEPTn only after every
queue, the write buffer, the ROB, the scheduler, the DFI datapath and the scrubber were idle."""

import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge
from cocotb.utils import get_sim_time

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.env.fl_qch_util import all_sr, bit, until
from dv.model import fl_regmap as rm
from dv.model.fl_addr_map import FlAddrMap

Q_TIMEOUT = 8000           # PWR0.q_timeout, core cycles
ROUNDS = 3
LINES = 8                  # partial lines per round
BASE = 0x1200000
PROBE_BASE = 0x1800000
PROBE_DELAYS = range(40)   # core cycles from the probe write's AW handshake to QREQn low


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

    async def wake(self, settle=False):
        """QREQn high until QACCEPTn rises; with settle, then until the ranks can take reads
        again (tXSDLL, and the refresh after the exit: tXS + tRFC) with a margin."""
        d = self.dut
        d.qreq_n.value = 1
        await until(self, lambda: bit(d.qaccept_n), 2000, "controller QACCEPTn rise")
        if settle:
            t = self.tb.timing
            await ClockCycles(d.core_clk, (max(t["XSDLL"], t["XS"] + t["RFC"]) + 3) // 4 + 40)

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

    def partial(self, port, a, want, axi_id):
        """A write of bytes [lo, hi) across the boundary of ECC words 0 and 1 of line a; want
        (the line's expected bytes) takes them."""
        r = self.tb.rnd
        wb = self.cfg.WORD_BYTES
        lo = r.randint(1, wb - 1)
        hi = r.randint(wb + 1, 2 * wb - 1)
        data = bytes(r.getrandbits(8) for _ in range(hi - lo))
        want[lo:hi] = data
        return self.gen.write(port, a + lo, data, axi_id=axi_id, size=0)

    async def aw_taken(self, p):
        """Waits for an AW handshake at port p (its own clock)."""
        d = self.dut
        clk = getattr(d, f"s_axi_p{p}_aclk")
        v, r = getattr(d, f"s_axi_p{p}_awvalid"), getattr(d, f"s_axi_p{p}_awready")
        for _ in range(2000):
            await RisingEdge(clk)
            if int(v.value) and int(r.value):
                return
        raise FlTestFailure(f"probe: no AW taken at port {p} within 2000 port cycles")

    async def probe(self):
        """One partial line as the drain's last work, QREQn low d cycles after its write."""
        cfg = self.cfg
        r = self.tb.rnd
        lb = cfg.LINE_BYTES
        addrs = [PROBE_BASE + n * 0x2040 for n in range(len(PROBE_DELAYS))]
        want = {a: bytearray(r.getrandbits(8) for _ in range(lb)) for a in addrs}
        await self.run_bursts([self.gen.write(n % cfg.NUM_PORTS, a, bytes(want[a]), axi_id=1)
                               for n, a in enumerate(addrs)])
        await self.quiesce("probe whole lines")
        if any(self.dram_line(a) != bytes(want[a]) for a in addrs):
            raise FlTestFailure("probe: whole lines not in DRAM at the quiesce")
        await self.wake(settle=True)
        cmds = []

        def on_cmd(e):
            if e["cmd"] in ("WR", "WRA", "RD", "RDA"):
                key = (e["rank"], e["bg"], e["ba"], e["row"], e["col"] >> 3)
                cmds.append((e["cmd"][:2], key, get_sim_time("ps")))
        self.dev.listeners.append(on_cmd)
        offsets = []
        for n, (a, d) in enumerate(zip(addrs, PROBE_DELAYS)):
            cmds.clear()
            p = n % cfg.NUM_PORTS
            b = self.partial(p, a, want[a], axi_id=2)
            await self.run_bursts([b], wait=False)
            await self.aw_taken(p)
            await ClockCycles(self.dut.core_clk, d)
            self.dut.qreq_n.value = 0
            t_req = get_sim_time("ps")
            key = self.key(a)
            await self.quiesce(f"probe d={d}")
            await self.wait_bursts([b])
            mine = [c for c, k, _ in cmds if k == key]
            offsets.append(tuple(round((t - t_req) / self.tb.core_ps) for _, k, t in cmds
                                 if k == key))
            if not mine or mine[0] != "RD" or "WR" not in mine:
                raise FlTestFailure(f"probe d={d}: commands of the partial line {mine}, not its "
                                    f"fill RD then its WR, at QACCEPTn low")
            if self.dram_line(a) != bytes(want[a]):
                raise FlTestFailure(f"probe d={d}: quiesce accepted with the partial line "
                                    f"{a:#x} not merged in DRAM")
            await self.wake(settle=True)
        self.dev.listeners.remove(on_cmd)
        self.logger.info("probe: fill RD and WR of the partial line, core cycles from QREQn "
                         "low, per step d: %s", ", ".join(f"{d}: {o}" for d, o in
                                                          zip(PROBE_DELAYS, offsets)))
        await self.run_bursts([self.gen.read(n % cfg.NUM_PORTS, a, lb, axi_id=4)
                               for n, a in enumerate(addrs)])

    async def body(self):
        self.amap = FlAddrMap(self.cfg, *rm.map_reset(self.cfg))
        late = []

        def after_accept(e):
            if e["cmd"] in ("WR", "WRA", "WR_DATA") and not bit(self.dut.qaccept_n):
                late.append((e["cmd"], e["t"]))
        self.dev.listeners.append(after_accept)
        for k in range(ROUNDS):
            await self.round(k)
        await self.probe()
        if late:
            raise FlTestFailure(f"writes at the device model while QACCEPTn was low: "
                                f"{late[:6]}")
