"""Forward side of the write buffer unit testbench: plays the read queue's forward entries
(fl_rdq) and the ROB's forward input (fl_rob).

- Every read answered with rco_fwd becomes a forward entry in the cycle after (the read
  queue's entry register); while it waits, its line is set in rdq_line_ref.
- An entry is offered on fwd_req_* once wb_fwd_ok of its line was seen set (the status of the
  previous cycle), oldest ready entry first, with a random delay (backpressure); the offer is
  held stable until fwd_req_ready (AXI valid/ready rules).
- fwd_credit is driven low at random (the ROB's forward FIFO filling up).
"""


class WbufFwdSide:
    def __init__(self, dut, cfg, rng):
        self.dut = dut
        self.cfg = cfg
        self.rng = rng
        self.entries = []         # {"mid", "line", "rob", "t"}
        self.cur = None
        self.fwd_prob = 1.0
        self.credit_low_prob = 0.0
        self.credit = 1
        self.credit_hold = 0
        self.accepted = 0

    def on_rco_fwd(self, t, mid, line, rob):
        self.entries.append({"mid": mid, "line": line, "rob": rob, "t": t})

    def drive(self, t, prev_snap):
        dut = self.dut
        ref = 0
        for e in self.entries:
            ref |= 1 << e["line"]
        dut.rdq_line_ref.value = ref
        # ROB forward credit, low in short bursts.
        if self.credit_hold > 0:
            self.credit_hold -= 1
        elif self.rng.random() < self.credit_low_prob:
            self.credit = 0
            self.credit_hold = self.rng.randrange(1, 6)
        else:
            self.credit = 1
        dut.fwd_credit.value = self.credit
        fwd_ok = prev_snap["wb_fwd_ok"] if prev_snap else 0
        if self.cur is None and self.rng.random() < self.fwd_prob:
            for e in self.entries:
                if (fwd_ok >> e["line"]) & 1:
                    self.cur = e
                    break
        if self.cur is not None:
            dut.fwd_req_valid.value = 1
            dut.fwd_req_line.value = self.cur["line"]
            dut.fwd_req_rob_idx.value = self.cur["rob"]
        else:
            dut.fwd_req_valid.value = 0
        return self.cur

    def observe(self, t, snap, model):
        """Handshake of cycle t: returns the accepted entry or None."""
        if self.cur is not None and snap["fwd_req_ready"]:
            e = self.cur
            self.cur = None
            self.entries.remove(e)
            model.fwd_accept(t, e["mid"], e["rob"], self.credit)
            self.accepted += 1
            return e
        return None

    def busy(self):
        return bool(self.entries)

    def idle_inputs(self):
        dut = self.dut
        dut.rdq_line_ref.value = 0
        dut.fwd_credit.value = 1
        dut.fwd_req_valid.value = 0
        dut.fwd_req_line.value = 0
        dut.fwd_req_rob_idx.value = 0
