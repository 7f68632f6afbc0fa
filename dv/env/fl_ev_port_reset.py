"""Soak event: reset of one port alone under traffic (integration guide, "Per-port reset"; AXI
port unit page, "Port reset"): the port's traffic loop is stopped, its ARESETn held low for
`length` port clocks (FlBaseTest.port_reset: the scoreboard drops the port's open transactions,
which are lost by rule, and the grant monitor drains the pieces the core had taken), then the
loop restarts. The port is blocked for the watchdog during the reset. The number of
transactions open at each reset is logged (a reset with none open is not under traffic).

A reset whose start cycle falls in a traffic gap, or while the port has nothing open (a
quiesce of the port, the idle time after a gap), would find the port idle: the event waits
until the port has a transaction open outside a gap, for at most OPEN_WAIT core cycles (then
it resets the port anyway), so that the schedule reaches the reset under traffic that the
test requires whatever the seed puts around it."""

from cocotb.triggers import ClockCycles

from .fl_soak_event import FlSoakEvent

OPEN_WAIT = 8000           # core cycles at most spent waiting for an open transaction
POLL = 10


class FlEvPortReset(FlSoakEvent):
    KIND = "port_reset"
    PER_PORT = True
    HOLDS_PORT = True

    def __init__(self, test, traffic):
        super().__init__(test)
        self.traffic = traffic
        self.lost = 0
        self.under_traffic = 0

    def _open(self, p):
        sb = self.test.sb
        return len(sb.wq[p]) + sum(len(q) for q in sb.rq[p].values())

    async def run(self, p, length):
        t = self.test
        waited = 0
        while waited < OPEN_WAIT and not self.traffic.stop and (self.traffic.gap or
                                                                not self._open(p)):
            await ClockCycles(t.dut.core_clk, POLL)
            waited += POLL
        async with self.running(p) as c0:
            handed = await self.traffic.halt(p)
            open_n = self._open(p)
            lost = await t.port_reset(p, length)
            if not self.traffic.stop:
                self.traffic.restart(p, fresh=True)
        self.lost += lost
        self.under_traffic += 1 if open_n else 0
        note = "; the halt waited for a hand-over to the driver" if handed else ""
        self.log.append((c0, p, f"{open_n} open, {lost} lost (waited {waited} cycles for "
                                f"an open transaction{note})"))
        return lost
