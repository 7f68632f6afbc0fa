"""Urgent reads of the AXI ID that the port is splitting (AXI4 port unit page, "Urgent
overtaking"; AMBA AXI and ACE Protocol Specification, A5.3 "Transaction ordering": reads of one
ID return in AR order).

Each scenario starts a long non-urgent INCR read L of ID A (4 KB, 2 KB at the 64-bit port of
doorbell-cam, one piece per line) and issues urgent reads behind it while L is still being
split into lines; the state is required: at the AR handshake of the urgent read of ID A, at
least SPLIT_MARGIN lines of L are not yet granted.

- sideband: U, urgent by the ARURGENT sideband, of ID A (the ID being split), then V, urgent,
  of ID B behind it;
- qos: the same with ARB.urgent_qos_en and ARQOS at the urgent level instead of the sideband;
- port: ARB.port_urgent marks the port, so L is urgent too, then U of ID A and V of ID B;
- walk: W, urgent, of ID B, 16 lines (taken by the urgent walk while L is split), then X,
  urgent, of ID B (the ID the urgent walk is splitting), then Y, urgent, of ID A.

Expected, from the specification: every byte of every beat by the reference model and the
per-ID R order by the scoreboard; by grant order (arbiter grant record) every piece of a read of
ID A after the last piece of L, and in walk every piece of X after the last of W (AXI4 per-ID
order; the unit page: an urgent AR of the ID in the main walk is not taken by the urgent walk);
an urgent read behind an urgent read at the head of the AR FIFO is not granted before it (unit
page: only the head AR word is considered, and an urgent burst in the main walk is not
overtaken), so V follows U; with the port marked urgent the port keeps strict burst order. The
R beats of U (Y) come after RLAST of L. Every read completes under the progress watchdog, with
the bound checkers on. Figures: the urgent read's AR handshake to its first R beat, in core
cycles."""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.model import fl_regmap as rm

ID_A = 1
ID_B = 2
SPLIT_MARGIN = 4           # lines of L still to be granted when the urgent AR of ID A is taken
URGENT_QOS = 12            # ARB.urgent_qos in the qos scenario
ARB_URGENT_QOS_EN = 1 << 1
ARB_URGENT_QOS_SHIFT = 4
ARB_PORT_URGENT_SHIFT = 16
BASE_L = 0x900000          # long reads, 4 KB apart
BASE_U = 0x980000          # urgent reads, 4 KB apart
REPS = 2
SCENARIOS = ("sideband", "qos", "port", "walk")


def pieces_granted(b):
    return len({k for k in getattr(b, "beat_key", []) if k is not None})


def first_key(b):
    return min(k for k in b.beat_key if k is not None)


def last_key(b):
    return max(k for k in b.beat_key if k is not None)


@pyuvm.test()
class FlUrgentSameIdTest(FlBaseTest):
    SEED = 631

    def configure(self, tb):
        tb.stall = 0.0

    async def ar_probe(self, p, watch, out):
        """AR handshakes of port p: (time, ARID, ARADDR, pieces granted of each watched read)."""
        d = self.dut
        pre = f"s_axi_p{p}_"
        clk = getattr(d, pre + "aclk")
        arv, arr, arid, araddr = (getattr(d, pre + n) for n in ("arvalid", "arready", "arid",
                                                                 "araddr"))
        while True:
            await RisingEdge(clk)
            if int(arv.value) and int(arr.value):
                out.append((get_sim_time("ps"), int(arid.value), int(araddr.value),
                            [pieces_granted(b) for b in watch]))

    async def scenario(self, name, p, k):
        cfg = self.cfg
        g = self.gen
        r = self.tb.rnd
        lb = cfg.LINE_BYTES
        nl = min(4096, 256 * cfg.AXI_BYTES)
        la = BASE_L + k * 4096
        ua = BASE_U + k * 4096
        arb = rm.ARB_RESET
        if name == "qos":
            arb = (arb & ~(0xF << ARB_URGENT_QOS_SHIFT)) | ARB_URGENT_QOS_EN | \
                (URGENT_QOS << ARB_URGENT_QOS_SHIFT)
        elif name == "port":
            arb |= 1 << (ARB_PORT_URGENT_SHIFT + p)
        await self.apb.write(rm.ARB, arb)
        side = 1 if name in ("sideband", "walk") else 0
        qos = 15 if name == "qos" else 0
        L = g.read(p, la, nl, axi_id=ID_A)
        if name == "walk":
            first = g.read(p, ua, 16 * lb, axi_id=ID_B, urgent=1)
            rest = [g.read(p, ua + 16 * lb, lb, axi_id=ID_B, urgent=1),
                    g.read(p, ua + 17 * lb, 2 * lb, axi_id=ID_A, urgent=1)]
            follow = [first] + rest
        else:
            follow = [g.read(p, ua, 2 * lb, axi_id=ID_A, urgent=side, qos=qos),
                      g.read(p, ua + 2 * lb, lb, axi_id=ID_B, urgent=side, qos=qos)]
        out = []
        probe = cocotb.start_soon(self.ar_probe(p, [L] + follow, out))
        await self.run_bursts([L], wait=False)
        await self.idle(r.randint(0, 48))
        await self.run_bursts(follow)
        await self.wait_bursts([L])
        probe.cancel()
        await self.apb.write(rm.ARB, rm.ARB_RESET)
        bursts = [L] + follow
        if len(out) != len(bursts) or any(o[1] != b.id or o[2] != b.addr
                                          for o, b in zip(out, bursts)):
            raise FlTestFailure(f"{name}: AR handshakes {[(hex(o[2]), o[1]) for o in out]} do "
                                f"not match the reads issued")
        n_l = len(L.pieces(cfg.OFF_BITS))
        tag = f"{name} (port {p}, rep {k})"
        # The state: the urgent read of the ID being split is taken while L is being split.
        same = follow[2] if name == "walk" else follow[0]
        left = n_l - out[bursts.index(same)][3][0]
        if left < SPLIT_MARGIN:
            raise FlTestFailure(f"{tag}: only {left} lines of the long read of ID {ID_A} left "
                                f"to grant at the urgent AR of that ID (state not reached)")
        if name == "walk":
            w, x = follow[0], follow[1]
            w_left = len(w.pieces(cfg.OFF_BITS)) - out[2][3][1]
            if w_left < SPLIT_MARGIN:
                raise FlTestFailure(f"{tag}: only {w_left} lines of the urgent read of ID "
                                    f"{ID_B} left to grant at the next AR of that ID")
            if first_key(x) < last_key(w):
                raise FlTestFailure(f"{tag}: urgent read of ID {ID_B} granted before the last "
                                    f"line of the earlier urgent read of that ID")
        if first_key(same) < last_key(L):
            raise FlTestFailure(f"{tag}: urgent read of ID {ID_A} granted before the last line "
                                f"of the long read of ID {ID_A} (per-ID order)")
        if same.t_beats[0] < L.t_resp:
            raise FlTestFailure(f"{tag}: R of the urgent read of ID {ID_A} before RLAST of the "
                                f"long read of that ID")
        if name != "walk" and first_key(follow[1]) < last_key(follow[0]):
            raise FlTestFailure(f"{tag}: urgent read of ID {ID_B} granted before the urgent "
                                f"read of ID {ID_A} ahead of it at the head of the AR FIFO")
        if name == "port":
            keys = [(first_key(b), last_key(b)) for b in bursts]
            if any(keys[i][1] > keys[i + 1][0] for i in range(len(keys) - 1)):
                raise FlTestFailure(f"{tag}: port marked urgent, reads not granted in strict "
                                    f"burst order: {keys}")
        lat = (same.t_beats[0] - out[bursts.index(same)][0]) / self.tb.core_ps
        self.logger.info("%s: %d of %d lines of L left at the urgent AR of ID %d; that read's AR "
                         "to first R beat %.1f core cycles", tag, left, n_l, ID_A, lat)
        return lat

    async def body(self):
        cfg = self.cfg
        g = self.gen
        r = self.tb.rnd
        # Known contents of every line the reads touch.
        w = []
        for n in range(REPS * len(SCENARIOS)):
            for off in range(0, 4096, 256):
                w.append(g.write(n % cfg.NUM_PORTS, BASE_L + n * 4096 + off,
                                 bytes(r.getrandbits(8) for _ in range(256)), axi_id=3))
            for off in range(0, 2048, 256):
                w.append(g.write(n % cfg.NUM_PORTS, BASE_U + n * 4096 + off,
                                 bytes(r.getrandbits(8) for _ in range(256)), axi_id=3))
        await self.run_bursts(w)
        await self.drain()
        lat = {}
        n = 0
        for k in range(REPS):
            for name in SCENARIOS:
                p = n % cfg.NUM_PORTS
                lat.setdefault(name, []).append(await self.scenario(name, p, n))
                n += 1
                await self.idle(60)
        with open("fl_metrics.txt", "a") as f:
            for name, v in lat.items():
                f.write(f"urgent_same_id_{name}_worst {max(v):.1f}\n")
        self.logger.info("urgent read of the ID being split, AR to first R beat (core cycles): "
                         "%s", {k: [round(x, 1) for x in v] for k, v in lat.items()})
