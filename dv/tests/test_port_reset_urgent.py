"""Port reset while an urgent burst overtakes a non-urgent read of that port (AXI4 port unit
page, "Urgent overtaking" and "Port reset"; integration guide, "Per-port reset").

Each scenario: on port p a long non-urgent INCR read L of ID A (4 KB, 2 KB at doorbell-cam)
and behind it an urgent read U (ARURGENT sideband) of ID B of more lines than the port's ROB
line cap (ROB_CAP reset, ROB_DEPTH/2), so U is split by the urgent walk ahead of the rest of L.
Then ARESETn of port p alone is pulsed while the other ports run random reads and writes:

- held: RREADY of port p low from the start, so the cap stops the port's grants with U partly
  granted and L waiting; the reset comes once no grant of the port has come for QUIET cycles;
- flowing: R taken at once; the reset comes at the second grant of U.

Required state at the reset: some lines of U granted, some of U and some of L not granted.

Expected, from the specification: no B or R leaves port p for L, U or anything taken before
the reset (the scoreboard holds nothing for them, so any such beat is an error; the reads
after the reset use other IDs); the core splits both walks to their end before the port is
drained, so every line of L and U is granted, and all of them before any line of a read taken
after the reset (grant order); the port takes new reads once drained, at most the time L and U
take to return without a reset (same port, same background traffic) plus REOPEN_MARGIN core
cycles after ARESETn rises (the integration guide: at most the time its outstanding reads take
to return); the reads after the
reset (a non-urgent read and an urgent read overtaking it) return their data (reference model);
the other ports' data by grant order throughout; AXI reset rules (bound checker); no hang.

The grant monitor keeps one drain queue for the pieces left at a port reset, oldest burst
first; with an urgent walk open the core completes the urgent burst's pieces ahead of the
older burst's, so this test matches drained grants per ID (the oldest drained burst of the
grant's ARID), which the AXI4 per-ID order allows."""

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge
from cocotb.utils import get_sim_time

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.env.fl_seq_random import FlSeqRandom

ID_A = 1
ID_B = 2
ID_C = 5
ID_D = 6
RESET_HOLD = 16            # port clocks of ARESETn low
QUIET = 200                # core cycles without a grant of the port: the cap has stopped it
REOPEN_MARGIN = 200        # core cycles
BASE_L = 0xA00000
BASE_U = 0xA80000
BASE_BG = 0xB80000
SCENARIOS = ("held", "flowing", "held", "flowing")


def pieces_granted(b):
    return len({k for k in getattr(b, "beat_key", []) if k is not None})


def keys(b):
    return [k for k in b.beat_key if k is not None]


def per_id_drain(mon):
    """Drained read grants matched per ID: before the monitor's own matching, the oldest drained
    burst of the grant's ARID moves to the head of the drain when its next piece is the line."""
    orig = mon._match1

    def match1(port, kind, la, key, rid, skip_drain, report):
        drain = mon.drain[(port, kind)]
        if kind == "R" and not skip_drain:
            for i, (b, left) in enumerate(drain):
                if b.id == rid and left:
                    if i and left[0][0] == la:
                        e = drain[i]
                        del drain[i]
                        drain.appendleft(e)
                    break
        return orig(port, kind, la, key, rid, skip_drain, report)
    mon._match1 = match1


@pyuvm.test()
class FlPortResetUrgentTest(FlBaseTest):
    SEED = 641

    def connect_phase(self):
        super().connect_phase()
        per_id_drain(self.env.grants)

    def lines_u(self):
        return min(4096 // self.cfg.LINE_BYTES, self.cfg.ROB_DEPTH // 2 + 16)

    def pair(self, p, n, ids=(ID_A, ID_B)):
        cfg = self.cfg
        nl = min(4096, 256 * cfg.AXI_BYTES)
        L = self.gen.read(p, BASE_L + n * 4096, nl, axi_id=ids[0])
        U = self.gen.read(p, BASE_U + n * 4096, self.lines_u() * cfg.LINE_BYTES, axi_id=ids[1],
                          urgent=1)
        return L, U

    def background(self, skip, stop):
        """Random reads and writes on every port but `skip`, each in its own window, until the
        stop flag is set."""
        async def one(q):
            k = 0
            while not stop[0]:
                s = FlSeqRandom("bg", gen=self.gen, port=q, n=8,
                                base=BASE_BG + q * 0x10000 + (k % 4) * 0x2000, span=0x2000,
                                rd_ratio=0.6, window=4, wait_prob=0.1, max_len=8)
                await s.start(self.env.agents[q].seqr)
                k += 1
        return [cocotb.start_soon(one(q)) for q in range(self.cfg.NUM_PORTS) if q != skip]

    async def first_ar(self, p, t0, out):
        """Time of the first AR handshake of port p after time t0."""
        d = self.dut
        pre = f"s_axi_p{p}_"
        clk = getattr(d, pre + "aclk")
        arv, arr = getattr(d, pre + "arvalid"), getattr(d, pre + "arready")
        while True:
            await RisingEdge(clk)
            if get_sim_time("ps") > t0 and int(arv.value) and int(arr.value):
                out.append(get_sim_time("ps"))
                return

    async def reference(self, p, n):
        """L and U of scenario n on port p without a reset, R taken at once, the other ports'
        random traffic beside them: AR issue to the last R beat, core cycles."""
        stop = [False]
        bg = self.background(p, stop)
        L, U = self.pair(p, n)
        await self.run_bursts([L, U])
        stop[0] = True
        for t in bg:
            await t
        return (max(L.t_resp, U.t_resp) - L.t_issue) / self.tb.core_ps

    async def scenario(self, variant, p, n, ref):
        cfg = self.cfg
        r = self.tb.rnd
        off = cfg.OFF_BITS
        pif = self.env.pifs[p]
        tag = f"{variant} (port {p}, scenario {n})"
        stop = [False]
        bg = self.background(p, stop)
        await self.idle(r.randint(50, 150))
        L, U = self.pair(p, n)
        n_l, n_u = len(L.pieces(off)), len(U.pieces(off))
        if variant == "held":
            pif.r.pause = True
        await self.run_bursts([L], wait=False)
        await self.idle(r.randint(0, 8))
        await self.run_bursts([U], wait=False)
        if variant == "held":
            mark = None
            quiet = 0
            while quiet < QUIET:
                await ClockCycles(self.dut.core_clk, 10)
                cur = (pieces_granted(L), pieces_granted(U))
                quiet = quiet + 10 if cur == mark else 0
                mark = cur
        else:
            for _ in range(20000):
                if pieces_granted(U) >= 2:
                    break
                await ClockCycles(self.dut.core_clk, 1)
        gl, gu = pieces_granted(L), pieces_granted(U)
        self.logger.info("%s: at the reset %d of %d lines of L and %d of %d of U granted", tag,
                         gl, n_l, gu, n_u)
        if not (0 < gu < n_u and gl < n_l):
            raise FlTestFailure(f"{tag}: state not reached at the reset: {gl} of {n_l} lines of "
                                f"the non-urgent read and {gu} of {n_u} of the urgent read "
                                f"granted")
        lost = await self.port_reset(p, RESET_HOLD)
        pif.r.pause = False
        t_rel = get_sim_time("ps")
        self.cov.event("reset_under_traffic")
        # Reads after the reset, other IDs: a non-urgent read and an urgent one behind it.
        L2, U2 = self.pair(p, n + 16, ids=(ID_C, ID_D))
        ar = []
        probe = cocotb.start_soon(self.first_ar(p, t_rel, ar))
        await self.run_bursts([L2, U2], wait=False)
        bound = ref + REOPEN_MARGIN
        for _ in range(int(bound) + 1):
            if ar:
                break
            await ClockCycles(self.dut.core_clk, 1)
        if not ar:
            raise FlTestFailure(f"{tag}: port took no AR within {bound:.1f} core cycles after "
                                f"ARESETn rose ({ref:.1f}, its reads without a reset, + "
                                f"{REOPEN_MARGIN}); {pieces_granted(L)} of {n_l} lines of the "
                                f"non-urgent read and {pieces_granted(U)} of {n_u} of the urgent "
                                f"read granted")
        await self.wait_bursts([L2, U2])
        probe.cancel()
        stop[0] = True
        for t in bg:
            await t
        if pieces_granted(L) != n_l or pieces_granted(U) != n_u:
            raise FlTestFailure(f"{tag}: after the reset {pieces_granted(L)} of {n_l} lines of "
                                f"the non-urgent read and {pieces_granted(U)} of {n_u} of the "
                                f"urgent read granted (both walks are split to their end)")
        if max(keys(L) + keys(U)) > min(keys(L2) + keys(U2)):
            raise FlTestFailure(f"{tag}: a read taken after the reset was granted before the "
                                f"last line of the reads the reset found")
        reopen = (ar[0] - t_rel) / self.tb.core_ps
        self.logger.info("%s: %d transactions lost; port took its next AR %.1f core cycles after "
                         "ARESETn rose (bound %.1f)", tag, lost, reopen, bound)
        return reopen

    async def body(self):
        cfg = self.cfg
        g = self.gen
        r = self.tb.rnd
        for pif in self.env.pifs:
            pif.set_stall(0.0)
        w = []
        for n in list(range(len(SCENARIOS))) + [n + 16 for n in range(len(SCENARIOS))]:
            for base in (BASE_L, BASE_U):
                for o in range(0, 4096, 256):
                    w.append(g.write(n % cfg.NUM_PORTS, base + n * 4096 + o,
                                     bytes(r.getrandbits(8) for _ in range(256)), axi_id=3))
        await self.run_bursts(w)
        await self.drain()
        for pif in self.env.pifs:
            pif.set_stall(self.tb.stall, self.tb.stall_run)
        ref = {}
        reopen = []
        for n, variant in enumerate(SCENARIOS):
            p = n % cfg.NUM_PORTS
            if p not in ref:
                self.env.pifs[p].set_stall(0.0)
                ref[p] = await self.reference(p, n)
            self.env.pifs[p].set_stall(0.0)
            reopen.append(await self.scenario(variant, p, n, ref[p]))
            self.env.pifs[p].set_stall(self.tb.stall, self.tb.stall_run)
        await self.drain()
        self.logger.info("reads L and U without a reset (core cycles): %s; port reopened after "
                         "ARESETn: %s", {p: round(v, 1) for p, v in ref.items()},
                         [round(x, 1) for x in reopen])
        with open("fl_metrics.txt", "a") as f:
            f.write(f"port_reset_urgent_reopen_worst {max(reopen):.1f}\n")
