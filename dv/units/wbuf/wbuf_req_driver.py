"""Request-path driver of the write buffer unit testbench: plays the arbiter's write grant
(a_wr_valid, only while wb_credit is high) and the two address mappers' outputs at stage M
(rc_* for read pieces, wi_* for write pieces one cycle after their grant, as the mapper's
single register stage gives). Read pieces take a ROB index from a pool of ROB_DEPTH, kept
until the forward returns (or released at once when the read goes to DRAM)."""

import collections


class WbufReqDriver:
    def __init__(self, dut, cfg, rng):
        self.dut = dut
        self.cfg = cfg
        self.rng = rng
        self.nb = cfg.LINE_BYTES
        self.rob_w = max(1, (cfg.ROB_DEPTH - 1).bit_length())
        self.addr_w = 1 + cfg.BG_W + cfg.BA_W + cfg.ROW_W + cfg.COL_W
        self.wq = collections.deque()   # write pieces waiting for a grant
        self.rq = collections.deque()   # read pieces waiting for stage M
        self.granted = None             # write granted last cycle: at stage M now
        self.rob_free = list(range(cfg.ROB_DEPTH))
        self.w_prob = 1.0               # grant probability per cycle (backpressure)
        self.r_prob = 1.0
        self.grants = 0
        self.credit_low = 0

    # ------------------------------------------------------------------ stimulus API
    def write(self, laddr, data, strb, rmw=0):
        """Queue one write piece: data is LINE_BYTES bytes, strb an int of LINE_BYTES bits."""
        self.wq.append({"laddr": laddr, "data": bytes(data), "strb": strb, "rmw": int(rmw),
                        "user": self.rng.getrandbits(self.addr_w)})

    def read(self, laddr):
        self.rq.append({"laddr": laddr, "user": self.rng.getrandbits(self.addr_w)})

    def pending(self):
        return bool(self.wq) or bool(self.rq) or self.granted is not None

    def release_rob(self, idx):
        self.rob_free.append(idx)

    # ------------------------------------------------------------------ one cycle
    def drive(self, t, credit):
        """Drive the inputs of cycle t; returns what was driven (for the model)."""
        dut = self.dut
        out = {"grant": False, "wi": None, "rc": None}
        # Stage M write: the piece granted in the previous cycle.
        wi = self.granted
        self.granted = None
        if wi is not None:
            dut.wi_valid.value = 1
            dut.wi_laddr.value = wi["laddr"]
            dut.wi_data.value = int.from_bytes(wi["data"], "little")
            dut.wi_strb.value = wi["strb"]
            dut.wi_rmw.value = wi["rmw"]
            dut.wi_user.value = wi["user"]
            out["wi"] = wi
        else:
            dut.wi_valid.value = 0
        # Arbiter write grant.
        if not credit:
            self.credit_low += 1
        if credit and self.wq and self.rng.random() < self.w_prob:
            self.granted = self.wq.popleft()
            self.grants += 1
            dut.a_wr_valid.value = 1
            out["grant"] = True
        else:
            dut.a_wr_valid.value = 0
        # Stage M read.
        if self.rq and self.rob_free and self.rng.random() < self.r_prob:
            rc = self.rq.popleft()
            rob = self.rob_free.pop(self.rng.randrange(len(self.rob_free)))
            urgent = self.rng.getrandbits(1)
            rc["rob"] = rob
            # {bank, row, col, urgent, decerr = 0, rob idx}
            rc["full_user"] = (rc["user"] << (2 + self.rob_w)) | (urgent << (self.rob_w + 1)) \
                | rob
            dut.rc_valid.value = 1
            dut.rc_laddr.value = rc["laddr"]
            dut.rc_user.value = rc["full_user"]
            out["rc"] = rc
        else:
            dut.rc_valid.value = 0
        return out

    def idle_inputs(self):
        dut = self.dut
        for s in ("a_wr_valid", "wi_valid", "rc_valid", "wi_rmw"):
            getattr(dut, s).value = 0
        dut.wi_laddr.value = 0
        dut.wi_data.value = 0
        dut.wi_strb.value = 0
        dut.wi_user.value = 0
        dut.rc_laddr.value = 0
        dut.rc_user.value = 0
