"""Arbiter grant monitor: reads the testbench wrapper's grant record (tb_grant) after every core
cycle that had a grant and matches each grant to the piece of a burst it belongs to.

Order rule, AMBA AXI and ACE Protocol Specification, "Transaction ordering" and "Transaction
identifiers" (AXI4): transactions of one ID on one port complete in issue order; transactions
of different IDs have no ordering between them, so a burst (an urgent read, for one) may
overtake a burst of another ID on the same port. The monitor therefore keeps the pieces of
each port, direction (read or write) and ID in their own queue: a port offers one read piece
per line a read burst touches, in burst order, bursts of one ARID in AR order (DECERR pieces
too), and one write piece per unmarked line of a write burst, bursts of one AWID in AW order
(as seen at the grants: a piece is a run of consecutive beats in one line, AxiBurst.pieces; a
WRAP burst can return to a line it left, and a read WRAP burst that wraps inside a line is two
pieces of it; a write piece without a byte strobe writes nothing and may be left out). Pieces
of different IDs may be granted in any order. The write grant record carries no AWID: a write
grant goes to the ID whose next piece is that line, the oldest burst first when the next
pieces of several IDs are that line (so two write bursts of one port to one line stay in AW
order, as before).
Same-address order, architecture document, "In-flight limits and ordering": the order of grants
is the order of same-line accesses (a read granted in the same cycle as a write is ordered
before it). Every grant of a port gets the key (grant cycle number, 0 for the read or 1 for the
write); the reference model's strict check orders writes and reads by it, so a read granted on
the wrong side of a write to its line returns data the check rejects.

Checks (errors to the scoreboard): a grant of a port with no piece waiting (for a read: of that
ARID), or of a line that is not a remaining line of the oldest burst of that kind and ID; a
missed grant record (the record's count skipped, so a grant was not seen); a read grant whose
ARID is not the burst's (the line is the next piece of another ID's burst).
Grants of the maintenance requester (index NUM_PORTS: scrubber, training) are not matched; a
maintenance write with byte strobes makes the model treat its line as unknown for the strict
check."""

import collections
import os

import cocotb
from cocotb.triggers import Edge, RisingEdge
from pyuvm import uvm_component

REC_RD_VALID = 0
REC_RD_REQ = 1
REC_RD_DECERR = 5
REC_WR_VALID = 6
REC_WR_REQ = 7
REC_WR_RMW = 11
REC_WR_STRB = 12
REC_RD_ID = 16
REC_RD_LADDR = 24
REC_WR_LADDR = 64
REC_COUNT = 112
REQ_MASK = 0xF
ID_MASK = 0xFF
LADDR_MASK = (1 << 40) - 1
COUNT_MOD = 1 << 16
ALT_GRANTS = 64        # read grants of a port for which the other reading of a drain is kept


class FlGrantMonitor(uvm_component):
    def build_phase(self):
        self.cfg = None
        self.ref = None
        self.sb = None
        self.pend = {}               # (port, kind) -> {ID: deque of [burst, deque of pieces]}
        self.drain = {}              # (port, kind) -> deque of the same, left at a port reset
        self.cycle = 0               # grant cycles seen
        self.last_count = None
        self.n_rd = 0
        self.n_wr = 0
        self.n_maint = 0
        self.n_empty_skipped = 0
        self.n_overtakes = 0         # grants of a burst younger than a waiting one of another ID
        self.n_req = 0               # bursts handed to the ports (issue order across IDs)
        self.alt = {}                # port -> the other reading of an ambiguous read grant
        self.n_alt = 0               # read grants matched again from the other reading
        self.task = None
        self.dut = None
        self.reset_gen = collections.Counter()   # port -> port resets seen (stale watchers end)
        self.n_hold_ends = 0         # drains ended by the first AR or AW handshake after a reset
        self.armed = False           # off until the base test has finished a system reset
        self.trace = bool(os.environ.get("FL_TRACE_GRANTS"))  # debug aid: log every grant

    def setup(self, cfg, ref, sb):
        self.cfg = cfg
        self.ref = ref
        self.sb = sb
        for p in range(cfg.NUM_PORTS):
            for k in "RW":
                self.pend[(p, k)] = collections.defaultdict(collections.deque)
                self.drain[(p, k)] = collections.deque()

    def start(self, dut):
        self.dut = dut
        self.task = cocotb.start_soon(self._run())

    # ------------------------------------------------------------------ requests
    def on_req(self, b):
        """A burst handed to its port (driver's analysis port): its pieces wait for grants."""
        off = self.cfg.OFF_BITS
        pieces = b.pieces(off, split_at_wrap=(b.kind == "R"))
        b.grant_key = {}
        b.beat_key = [None] * b.nbeats
        b.issue_no = self.n_req
        self.n_req += 1
        if b.kind == "W":
            pieces = [(la, beats) for la, beats in pieces if self.ref.in_range(la << off)]
            b.piece_empty = [not b.written_bytes(beats) for la, beats in pieces]
            if getattr(b, "lock", 0) and len(pieces) > 1:
                # An exclusive write succeeds only as one piece (unit page, "Exclusive
                # access"): a longer one fails and writes nothing, so it is never offered.
                pieces = []
        if self.trace:
            self.logger.info("issued %s: pieces %s", b, [hex(pc[0]) for pc in pieces])
        if pieces:
            self.pend[(b.port, b.kind)][b.id].append([b, collections.deque(pieces)])

    def port_reset(self, port):
        """The port was reset. doc/units/axi_port.rst, "Port reset": the core side completes the
        work it had already taken (the read burst being split is split to its end, the write
        line in the offer register is granted), and drops the rest. Which bursts the core had
        taken is not visible here, so the pieces still waiting move to a drain queue (issue
        order). The drain is matched per ID, as AMBA AXI4 orders transactions ("Transaction
        ordering"): a grant of the port is accepted when it is the next piece of the oldest
        drained burst of its ID (a read: of its ARID; a write, whose grant carries no AWID: of
        the ID whose oldest drained burst has that line next, the oldest such burst first), so
        drained bursts of different IDs may complete in any order (an urgent read overtaking an
        older read of another ID), while a drained burst granted ahead of an older drained
        burst of its own ID is an error. A write so granted is written to DRAM and goes to the
        reference model. The first grant of a burst issued after the reset ends the drain, and
        so does the port's first AR or AW handshake after the reset (_watch_hold); a grant
        matching neither is an error."""
        for k in "RW":
            drain = self.drain[(port, k)]
            left_over = [e for q in self.pend[(port, k)].values() for e in q]
            for b, left in sorted(left_over, key=lambda e: e[0].issue_no):
                b.pieces_lost = [pc[0] for pc in left]
                drain.append([b, left])
            self.pend[(port, k)].clear()
        self.alt.pop(port, None)
        self.reset_gen[port] += 1
        if self.dut is not None:
            cocotb.start_soon(self._watch_hold(port, self.reset_gen[port]))

    async def _watch_hold(self, port, gen):
        """End of the drain of a port reset at the port's first AR or AW handshake after it.
        doc/units/axi_port.rst, "Port reset": the core raises its acknowledge only once drained
        (no read burst of the port open in the core, nothing in the split or the offer
        register, step 3), and the port leaves its hold (ARREADY and AWREADY low) only after
        the acknowledge has come and gone (step 4). So every grant of the drained work is
        recorded before a request of the port can be accepted again, and no grant after that
        handshake is the drain's. Without this, a burst issued after the reset with the ARID
        and line of a drained burst that the core had dropped (a FIXED burst of 16 pieces of
        one line, after a controller quiesce that kept the port in its hold) had its grants
        taken as the drained burst's, and its R data had no grant."""
        d = self.dut
        clk = getattr(d, f"s_axi_p{port}_aclk")
        pairs = [(getattr(d, f"s_axi_p{port}_{c}valid"), getattr(d, f"s_axi_p{port}_{c}ready"))
                 for c in ("ar", "aw")]
        while True:
            await RisingEdge(clk)
            if self.reset_gen[port] != gen:
                return
            try:
                seen = any(int(v.value) and int(r.value) for v, r in pairs)
            except ValueError:
                continue
            if seen:
                self.hold_ended(port)
                return

    def hold_ended(self, port):
        """The port accepted a request after its reset: its drain is over (_watch_hold)."""
        if any(self.drain[(port, k)] for k in "RW"):
            self.n_hold_ends += 1
        for k in "RW":
            self.drain[(port, k)].clear()
        self.alt.pop(port, None)

    def system_reset(self):
        for q in list(self.pend.values()) + list(self.drain.values()):
            q.clear()
        self.alt.clear()
        self.last_count = None

    def arm(self, on):
        """Grants are matched only while armed: from the end of a system reset on (before, the
        design's state and so its grant record are arbitrary)."""
        self.armed = on
        if not on:
            self.system_reset()

    # ------------------------------------------------------------------ grants
    async def _run(self):
        sig = self.dut.tb_grant
        while True:
            await Edge(sig)
            self._record(int(sig.value))

    def _record(self, v):
        cnt = (v >> REC_COUNT) & (COUNT_MOD - 1)
        if not self.armed:
            self.last_count = cnt
            return
        if self.last_count is not None and cnt != (self.last_count + 1) % COUNT_MOD:
            self.sb.error(f"grant monitor: grant record count {cnt} after {self.last_count}: "
                          f"grants were not seen, the strict ordering check cannot run")
        self.last_count = cnt
        self.cycle += 1
        np_ = self.cfg.NUM_PORTS
        if self.trace:
            self.logger.info("grant %d: rd %d req %d id %#x line %#x, wr %d req %d line %#x",
                             self.cycle, v & 1, (v >> REC_RD_REQ) & REQ_MASK,
                             (v >> REC_RD_ID) & ID_MASK,
                             (v >> REC_RD_LADDR) & LADDR_MASK, (v >> REC_WR_VALID) & 1,
                             (v >> REC_WR_REQ) & REQ_MASK, (v >> REC_WR_LADDR) & LADDR_MASK)
        if v >> REC_RD_VALID & 1:
            req = (v >> REC_RD_REQ) & REQ_MASK
            la = (v >> REC_RD_LADDR) & LADDR_MASK
            if req < np_:
                rid = (v >> REC_RD_ID) & ID_MASK
                self._match(req, "R", la, (self.cycle, 0), rid)
                self.n_rd += 1
        if v >> REC_WR_VALID & 1:
            req = (v >> REC_WR_REQ) & REQ_MASK
            la = (v >> REC_WR_LADDR) & LADDR_MASK
            if req < np_:
                m = self._match(req, "W", la, (self.cycle, 1), None)
                if m is not None:
                    self.ref.write_granted(m[0], la, m[1], (self.cycle, 1))
                self.n_wr += 1
            else:
                self.n_maint += 1
                if v >> REC_WR_STRB & 1:
                    self.ref.line_unknown(la)

    def _match(self, port, kind, la, key, rid):
        """Match a grant of line la (a read: of ARID rid; a write: of any AWID) of port port.

        A read grant after a port reset can be the next piece of both the drain and a burst
        issued since (same ARID, same line). It is taken as the drain's; the other reading (a
        copy of the port's read queues and keys) is kept for the next ALT_GRANTS read grants of
        the port, and when one of them matches nothing, those grants are matched again from
        the other reading, where the ambiguous grant ends the drain. A write grant is matched
        once: it is handed to the reference model at once."""
        if kind == "W":
            return self._match1(port, kind, la, key, rid, False, True)
        alt = self.alt.get(port)
        if alt is not None:
            alt["grants"].append((la, key, rid))
            if len(alt["grants"]) > ALT_GRANTS:
                del self.alt[port]
                alt = None
        if alt is None:
            if self._ambiguous(port, la, rid):
                self.alt[port] = {"snap": self._snapshot(port), "grants": [(la, key, rid)]}
            return self._match1(port, kind, la, key, rid, False, True)
        m = self._match1(port, kind, la, key, rid, False, False)
        if m is not None:
            return m
        del self.alt[port]
        self._restore(port, alt["snap"])
        self.n_alt += 1
        for n, (la_n, key_n, rid_n) in enumerate(alt["grants"]):
            m = self._match1(port, kind, la_n, key_n, rid_n, n == 0, True)
        return m

    def _ambiguous(self, port, la, rid):
        drain = self.drain[(port, "R")]
        q = self.pend[(port, "R")].get(rid)
        return bool(q and la == q[0][1][0][0] and self._drain_pick(drain, la, rid) is not None)

    @staticmethod
    def _drain_heads(drain):
        """{ID: index in drain of the oldest drained burst of that ID with pieces left}; drained
        bursts with nothing left are removed."""
        for n in [n for n, (_, left) in enumerate(drain) if not left][::-1]:
            del drain[n]
        heads = {}
        for n, (b, _) in enumerate(drain):
            heads.setdefault(b.id, n)
        return heads

    def _drain_pick(self, drain, la, rid):
        """Index in drain of the burst whose next piece a grant of line la takes (a read: of
        ARID rid; a write: rid None, any ID), or None. Only the oldest drained burst of each ID
        may take a grant (per-ID order); among IDs, the oldest such burst first."""
        heads = self._drain_heads(drain)
        cand = [heads[rid]] if rid is not None and rid in heads else \
            ([] if rid is not None else sorted(heads.values()))
        for n in cand:
            if drain[n][1][0][0] == la:
                return n
        return None

    def _snapshot(self, port):
        drain = self.drain[(port, "R")]
        pend = self.pend[(port, "R")]
        bursts = [b for b, _ in drain] + [b for q in pend.values() for b, _ in q]
        return (collections.deque([b, collections.deque(left)] for b, left in drain),
                {i: collections.deque([b, collections.deque(left)] for b, left in q)
                 for i, q in pend.items()},
                [(b, dict(b.grant_key), list(b.beat_key)) for b in bursts])

    def _restore(self, port, snap):
        drain, pend, keys = snap
        self.drain[(port, "R")] = drain
        self.pend[(port, "R")] = collections.defaultdict(collections.deque, pend)
        for b, gk, bk in keys:
            b.grant_key = gk
            b.beat_key = bk

    def _match1(self, port, kind, la, key, rid, skip_drain, report):
        """One matching of a grant; skip_drain: not the drain's; report: errors to the
        scoreboard (else None is returned quietly)."""
        drain = self.drain[(port, kind)]
        pend = self.pend[(port, kind)]
        ids = [rid] if kind == "R" else None
        # Pieces left at a port reset: the next piece of the oldest drained burst of an ID.
        if not skip_drain:
            n = self._drain_pick(drain, la, rid)
            if n is not None:
                b, left = drain[n]
                m = self._take(collections.deque([drain[n]]), b, left, la, key)
                if not left:
                    del drain[n]
                return m
        # Pieces of bursts issued since: the next piece of one ID (a write: of the oldest
        # burst whose ID has that line next).
        hit = None
        for i in self._by_age(pend, ids):
            plan = self._plan(pend[i], kind, la)
            if plan is not None:
                hit = (i, plan)
                break
        if hit is None:
            if report:
                self._no_match(port, kind, la, rid, pend)
            return None
        i, (skip_empty, skip_excl) = hit
        q = pend[i]
        drain.clear()
        self.n_empty_skipped += skip_empty
        for _ in range(skip_empty):
            left = q[0][1]
            left.popleft()
            if not left:
                q.popleft()
        for _ in range(skip_excl):
            q.popleft()
        b, left = q[0]
        # (A failed exclusive write waits at the head of its ID until skipped: not counted.)
        if any(oq and oq[0][0].issue_no < b.issue_no and not getattr(oq[0][0], "lock", 0)
               for j, oq in pend.items() if j != i):
            self.n_overtakes += 1
        return self._take(q, b, left, la, key)

    @staticmethod
    def _by_age(qs, ids):
        """The IDs (ids, or every ID with a piece waiting) of queues qs, oldest head burst first;
        emptied queues are removed."""
        for i in [i for i, q in qs.items() if not q]:
            del qs[i]
        cand = [i for i in (qs if ids is None else ids) if i in qs]
        return sorted(cand, key=lambda i: qs[i][0][0].issue_no)

    @staticmethod
    def _plan(q, kind, la):
        """(empty pieces skipped, exclusive bursts skipped) before the next piece of queue q (one
        port, kind and ID) is line la, or None if it is not."""
        bi = 0
        b, left = q[0]
        j = 0
        skip_empty = 0
        # A write piece with no strobe set may not be offered: skip it when the grant is for
        # a later piece.
        while kind == "W" and la != left[j][0] and b.piece_empty[len(b.piece_empty) - len(left) +
                                                               j]:
            skip_empty += 1
            j += 1
            if j == len(left):
                bi += 1
                j = 0
                if bi == len(q):
                    return None
                b, left = q[bi]
        # A failed exclusive write writes nothing and is never offered (AMBA AXI4, A7.2; unit
        # page, "Exclusive access"): skip exclusive write bursts whose piece is not granted.
        # Only whole bursts are skipped here (as before): a burst partly skipped above is not.
        skip_excl = 0
        while kind == "W" and la != left[j][0] and getattr(b, "lock", 0) and \
                bi + skip_excl + 1 < len(q) and j == 0:
            skip_excl += 1
            b, left = q[bi + skip_excl]
        if la != left[j][0]:
            return None
        return skip_empty, skip_excl

    def _no_match(self, port, kind, la, rid, pend):
        """Report a grant that is the next piece of no burst of its port, kind (and ARID)."""
        drain = self.drain[(port, kind)]
        late = [(b, left) for b, left in drain if any(pc[0] == la for pc in left) and
                (rid is None or b.id == rid)]
        if late:
            b, left = late[0]
            head = next(e for e in drain if e[0].id == b.id)
            self.sb.error(f"grant monitor: port {port} {kind} piece of line {la:#x} of drained "
                          f"{b} granted out of its ID's order: the next drained piece of ID "
                          f"{b.id:#x} is line {head[1][0][0]:#x} of {head[0]}")
            return
        if kind == "R":
            for i, q in pend.items():
                if i != rid and q and la == q[0][1][0][0]:
                    self.sb.error(f"grant monitor: read piece of line {la:#x} of {q[0][0]} "
                                  f"granted with ARID {rid:#x}")
                    return
            q = pend.get(rid)
            what = f"port {port} R piece of line {la:#x} (ARID {rid:#x})"
            if not q:
                self.sb.error(f"grant monitor: {what} granted with no piece of that port and "
                              f"ID waiting")
                return
            heads = [q[0]]
        else:
            what = f"port {port} W piece of line {la:#x}"
            heads = [q[0] for q in pend.values() if q]
            if not heads:
                self.sb.error(f"grant monitor: {what} granted with no piece of that port "
                              f"waiting")
                return
        shown = "; ".join(f"line {left[0][0]:#x} of {b} (pieces left: "
                          f"{', '.join(hex(pc[0]) for pc in left)})" for b, left in heads)
        self.sb.error(f"grant monitor: {what} granted, but the next piece waiting is {shown}")

    @staticmethod
    def _take(q, b, left, la, key):
        """The grant of piece left[0] (line la) of burst b, the head of queue q."""
        _, beats = left.popleft()
        b.grant_key.setdefault(la, key)
        for n in beats:
            b.beat_key[n] = key
        if not left:
            q.popleft()
        return b, beats

    def report_phase(self):
        self.logger.info("grant monitor: %d read and %d write grants of the ports matched, %d "
                         "maintenance writes, %d empty write pieces skipped, %d grants of a "
                         "burst younger than a waiting burst of another ID, %d ambiguous drain "
                         "grants matched again, %d drains ended at the port's first handshake "
                         "after its reset", self.n_rd, self.n_wr, self.n_maint,
                         self.n_empty_skipped, self.n_overtakes, self.n_alt, self.n_hold_ends)

    def outstanding(self):
        return sum(len(q) for qs in self.pend.values() for q in qs.values())
