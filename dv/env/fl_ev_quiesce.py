"""Soak event: a quiesce requested under traffic on an AMBA Q-channel (AMBA Low Power Interface
Specification, Q-Channel; power manager unit page, "Q-channel"), of the controller (qreq_n)
or of one port (s_qreq_n[p], the vector the test keeps: test.set_port_qreq). QREQn falls;
within PWR0.q_timeout plus the margin (MARGIN_CTRL, the controller's drain and self-refresh
entry; MARGIN_PORT) the channel accepts (QACCEPTn low) or denies (QDENY: work open that cannot
finish, such as a port whose R is held). Accepted: the quiesce is held for `length` core
cycles, during which QACCEPTn stays low, QDENY low, nothing completes where the channel has
stopped (the port, or every port: a channel accepts only with nothing outstanding) and, for the
controller, every rank stays in self-refresh at the device model (it must be there from the
accept on); then QREQn rises and QACCEPTn must rise within WAKE cycles. Denied: QREQn rises
and QDENY must fall within WAKE cycles. The channel's ports are blocked for the watchdog while
its request is open.

Controller quiesce, refresh count across the self-refresh (refresh unit page, rule 2: the owed
count is frozen from SRE to SRX, not cleared; register map, REF_STATUS): REF_STATUS is read in
the hold (every rank in self-refresh) and again at once after every rank has left
self-refresh at the wake; no REF can come before tXS after an SRX, so each rank's count must be
at least its frozen count then (an interval that expires after the exit adds one). A rank
still in self-refresh after WAKE cycles fails the event. The counts are kept (frozen, after)
for the figures."""

from cocotb.triggers import ClockCycles

from dv.model import fl_regmap as rm

from .fl_base_test import FlTestFailure
from .fl_qch_util import all_sr, bit, until
from .fl_soak_event import FlSoakEvent

PENDING_W = 4              # REF_STATUS field width per rank
MARGIN_CTRL = 2000
MARGIN_PORT = 200
WAKE = 2000


class FlEvQuiesce(FlSoakEvent):
    def __init__(self, test, traffic, q_timeout, controller):
        super().__init__(test)
        self.KIND = "ctrl_qch" if controller else "port_qch"
        self.traffic = traffic
        self.q_timeout = q_timeout
        self.controller = controller
        self.accepted = 0
        self.denied = 0
        self.ref_counts = []     # (frozen, after the exit) REF_STATUS pairs, controller

    def targets(self):
        return [None] if self.controller else self.ports()

    def blocks(self, p):
        return bool(self.active) if self.controller else p in self.active

    def _pins(self, p):
        """(set QREQn, QACCEPTn, QDENY, what) of the channel."""
        d = self.test.dut
        if self.controller:
            def req(high):
                d.qreq_n.value = 1 if high else 0
            return req, lambda: bit(d.qaccept_n), lambda: bit(d.qdeny), "the controller"
        return (lambda high: self.test.set_port_qreq(p, high), lambda: bit(d.s_qaccept_n, p),
                lambda: bit(d.s_qdeny, p), f"port {p}")

    def _done(self, p):
        return sum(self.traffic.done) if self.controller else self.traffic.done[p]

    async def run(self, p, length):
        t = self.test
        req, accept_n, deny, what = self._pins(p)
        margin = MARGIN_CTRL if self.controller else MARGIN_PORT
        async with self.running(p) as c0:
            req(False)
            await until(t, lambda: not accept_n() or deny(), self.q_timeout + margin,
                        f"QACCEPTn low or QDENY of {what}")
            c1 = t.now_cycles()
            if deny():
                self.denied += 1
                out = "denied"
                req(True)
                await until(t, lambda: not deny(), WAKE, f"QDENY fall of {what}")
            else:
                self.accepted += 1
                out = "accepted"
                frozen = await self._hold(p, c1, length, accept_n, deny, what)
                req(True)
                await until(t, accept_n, WAKE, f"QACCEPTn rise of {what}")
                if self.controller:
                    await self._check_ref_count(frozen)
        self.log.append((c0, p, f"{out} after {c1 - c0} cycles"))
        return out

    async def _hold(self, p, c1, length, accept_n, deny, what):
        t = self.test
        n0 = self._done(p)
        ranks_ok = all_sr if self.controller else (lambda _: True)
        for _ in range(max(1, length // 10)):
            if accept_n() or deny() or not ranks_ok(t):
                raise FlTestFailure(f"{what} quiesced since cycle {c1}: in cycle "
                                    f"{t.now_cycles()} QACCEPTn {accept_n()}, QDENY {deny()}, "
                                    f"ranks {[rk.state for rk in t.dev.ranks]} with QREQn low")
            await ClockCycles(t.dut.core_clk, 10)
        n = self._done(p) - n0
        if n:
            raise FlTestFailure(f"{what}: {n} transactions completed while quiesced (accepted "
                                f"in cycle {c1}, so nothing was outstanding)")
        return await self._ref_status() if self.controller else None

    async def _ref_status(self):
        st = await self.test.apb.read(rm.REF_STATUS)
        mask = (1 << PENDING_W) - 1
        return [(st >> (PENDING_W * r)) & mask for r in range(self.test.cfg.NUM_RANKS)]

    async def _check_ref_count(self, frozen):
        t = self.test
        await until(t, lambda: not any(rk.state == "self-refresh" for rk in t.dev.ranks), WAKE,
                    "every rank out of self-refresh after the controller's wake")
        c = t.now_cycles()
        after = await self._ref_status()
        self.ref_counts.append((frozen, after))
        low = [r for r in range(len(after)) if after[r] < frozen[r]]
        if low:
            raise FlTestFailure(f"REF_STATUS after the wake (every rank out of self-refresh in "
                                f"cycle {c}): {after}, below the counts frozen in "
                                f"self-refresh {frozen} for rank {low} (refresh unit page, rule "
                                f"2: frozen, not cleared)")
