"""Drain and fill side of the write buffer unit testbench: plays the write queue, the
scheduler's column commands for writes and the DFI datapath (fl_wrq, fl_sched, fl_dfi) over a
DRAM image.

- An entry is made for every allocated line (wao_valid, with wao_prev as its dependency).
- At most one column command per cycle: a fill RD (fill_issue_valid/line in its cycle) for an
  entry whose wb_need_fill is set, or a WR (drain_req) for an entry whose wb_need_fill is
  clear. The scheduler picks in cycle c and issues in c+1, so a command in cycle t uses the
  line status of cycle t-1, and the first command of an entry comes two cycles after its
  wao_valid. An entry neither fills nor drains before the older line of its address has
  issued its WR.
- Fill data returns in command order a fixed latency after the RD (at least four cycles),
  taken from the DRAM image at return, with fill_uerr for poisoned or injected words.
- Drain data is written into the DRAM image where drain_rsp_strb is set; poisoned words are
  remembered and read back as uncorrectable.
Policies: drain probability, high watermark (drain only with at least that many entries,
unless flushing), fill probability, and a directed drain request for a given cycle."""

import collections


class WbufDrainSide:
    def __init__(self, dut, cfg, rng, dram_seed):
        self.dut = dut
        self.cfg = cfg
        self.rng = rng
        self.nb = cfg.LINE_BYTES
        self.wbytes = cfg.LINE_BYTES // 8
        self.dram_seed = dram_seed
        self.dram = {}                 # laddr -> bytearray
        self.poison = {}               # laddr -> set of words
        self.inject_uerr = {}          # laddr -> set of words that read back uncorrectable
        self.entries = {}              # line -> entry dict
        self.fills = collections.deque()  # (return cycle, line, laddr)
        self.fill_lat = 6
        self.drain_prob = 0.5
        self.fill_prob = 1.0
        self.watermark = 0
        self.flush = False
        self.hold = False              # no drains at all (directed tests)
        self.directed = []             # lines to drain as soon as eligible (in order)
        self.drain_log = []            # (cycle, line)
        self.fill_log = []             # (issue cycle, line)
        self.last_drain = None
        # The write queue gives up its entry at WR issue, so nothing issues a fill for a line
        # that drained while a read waits on it for one (a read checked with a partial hit in
        # the cycle before the WR): the specification names no owner. late_fill lets this
        # side issue that fill, to observe the design past the case.
        self.late_fill = False
        self.late_out = set()
        self.late_fills = 0

    # ------------------------------------------------------------------ DRAM image
    def dram_init(self, laddr):
        r = __import__("random").Random((self.dram_seed << 40) ^ laddr)
        return bytes(r.getrandbits(8) for _ in range(self.nb))

    def dram_line(self, laddr):
        if laddr not in self.dram:
            self.dram[laddr] = bytearray(self.dram_init(laddr))
        return self.dram[laddr]

    # ------------------------------------------------------------------ write queue
    def on_alloc(self, t, line, laddr, prev_valid, prev_line):
        prev = None
        if prev_valid:
            p = self.entries.get(prev_line)
            if p is not None and not p["drained"]:
                prev = p
        self.entries[line] = {"line": line, "laddr": laddr, "alloc": t, "prev": prev,
                              "drained": False, "fill_out": False, "fill_ret": -100,
                              "fills": 0}

    def eligible(self, e, t):
        if e["drained"] or t - e["alloc"] < 2:
            return False
        return e["prev"] is None or e["prev"]["drained"]

    def count(self):
        return sum(1 for e in self.entries.values() if not e["drained"])

    # ------------------------------------------------------------------ one cycle
    def drive(self, t, prev_snap, model):
        """Drive drain_req and fill for cycle t; returns (drain line or None, fill tuple or
        None) for the model. prev_snap: outputs of cycle t-1."""
        dut = self.dut
        need_fill = prev_snap["wb_need_fill"] if prev_snap else 0
        # Fill data returns.
        fill = None
        if self.fills and self.fills[0][0] == t:
            _, line, laddr = self.fills.popleft()
            data = bytes(self.dram_line(laddr))
            uerr = 0
            for w in self.poison.get(laddr, set()) | self.inject_uerr.get(laddr, set()):
                uerr |= 1 << w
            dut.fill_valid.value = 1
            dut.fill_line.value = line
            dut.fill_data.value = int.from_bytes(data, "little")
            dut.fill_uerr.value = uerr
            e = self.entries.get(line)
            if e is not None:
                e["fill_out"] = False
                e["fill_ret"] = t
            self.late_out.discard(line)
            fill = (line, data, uerr)
        else:
            dut.fill_valid.value = 0
        # One column command: fill RD or WR.
        drain = None
        live = [e for e in self.entries.values() if self.eligible(e, t)]
        fill_c = [e for e in live if (need_fill >> e["line"]) & 1 and not e["fill_out"]
                  and t - e["fill_ret"] >= 8]
        drain_c = [e for e in live if not (need_fill >> e["line"]) & 1 and not e["fill_out"]
                   and t - e["fill_ret"] >= 1]
        cmd = None
        dut.fill_issue_valid.value = 0
        if self.late_fill:
            # A line that drained while a read waits for its fill (see late_fill).
            for L, mid in model.occupant.items():
                ln = model.lines[mid]
                if ln["drain_cyc"] is not None and ln["hits"] > 0 and (need_fill >> L) & 1 \
                        and not ln["fill_out"] and L not in self.late_out:
                    self.late_out.add(L)
                    self.fills.append((t + self.fill_lat, L, ln["laddr"]))
                    self.fill_log.append((t, L))
                    dut.fill_issue_valid.value = 1
                    dut.fill_issue_line.value = L
                    model.fill_issued(t, L)
                    self.late_fills += 1
                    cmd = ("late", None)
                    break
        if cmd is None and self.directed:
            want = self.directed[0]
            for e in drain_c:
                if e["line"] == want:
                    cmd = ("wr", e)
                    self.directed.pop(0)
                    break
        if cmd is None and fill_c and self.rng.random() < self.fill_prob:
            cmd = ("rd", fill_c[self.rng.randrange(len(fill_c))])
        if cmd is None and drain_c and not self.hold and not self.directed:
            if (self.flush or self.count() >= self.watermark) and \
                    self.rng.random() < (1.0 if self.flush else self.drain_prob):
                # Oldest first most of the time, any eligible entry otherwise.
                drain_c.sort(key=lambda e: e["alloc"])
                pick = drain_c[0] if self.rng.random() < 0.6 else \
                    drain_c[self.rng.randrange(len(drain_c))]
                cmd = ("wr", pick)
        if cmd is not None and cmd[0] == "rd":
            e = cmd[1]
            e["fill_out"] = True
            e["fills"] += 1
            self.fills.append((t + self.fill_lat, e["line"], e["laddr"]))
            self.fill_log.append((t, e["line"]))
            dut.fill_issue_valid.value = 1
            dut.fill_issue_line.value = e["line"]
            model.fill_issued(t, e["line"])
        if cmd is not None and cmd[0] == "wr":
            e = cmd[1]
            e["drained"] = True
            del self.entries[e["line"]]
            drain = e["line"]
            self.drain_log.append((t, drain))
            self.last_drain = t
            dut.drain_req_valid.value = 1
            dut.drain_req_line.value = drain
        else:
            dut.drain_req_valid.value = 0
        return drain, fill

    def on_drain_rsp(self, laddr, data, strb, poison):
        """The DRAM write of a drained line (what the design sent)."""
        mem = self.dram_line(laddr)
        pw = self.poison.setdefault(laddr, set())
        for i in range(self.nb):
            if (strb >> i) & 1:
                mem[i] = data[i]
        for w in range(8):
            m = (strb >> (w * self.wbytes)) & ((1 << self.wbytes) - 1)
            if m and (poison >> w) & 1:
                pw.add(w)
            elif m == (1 << self.wbytes) - 1:
                pw.discard(w)

    def busy(self):
        return bool(self.entries) or bool(self.fills)

    def idle_inputs(self):
        dut = self.dut
        dut.drain_req_valid.value = 0
        dut.drain_req_line.value = 0
        dut.fill_issue_valid.value = 0
        dut.fill_issue_line.value = 0
        dut.fill_valid.value = 0
        dut.fill_line.value = 0
        dut.fill_data.value = 0
        dut.fill_uerr.value = 0
