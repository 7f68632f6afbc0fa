"""Soak event: reset of one port alone under traffic (integration guide, "Per-port reset"; AXI
port unit page, "Port reset"): the port's traffic loop is stopped, its ARESETn held low for
`length` port clocks (FlBaseTest.port_reset: the scoreboard drops the port's open transactions,
which are lost by rule, and the grant monitor drains the pieces the core had taken), then the
loop restarts. The port is blocked for the watchdog during the reset. The number of
transactions open at each reset is logged (a reset with none open is not under traffic)."""

from .fl_soak_event import FlSoakEvent


class FlEvPortReset(FlSoakEvent):
    KIND = "port_reset"
    PER_PORT = True
    HOLDS_PORT = True

    def __init__(self, test, traffic):
        super().__init__(test)
        self.traffic = traffic
        self.lost = 0
        self.under_traffic = 0

    async def run(self, p, length):
        t = self.test
        sb = t.sb
        async with self.running(p) as c0:
            self.traffic.halt(p)
            open_n = len(sb.wq[p]) + sum(len(q) for q in sb.rq[p].values())
            lost = await t.port_reset(p, length)
            if not self.traffic.stop:
                self.traffic.restart(p, fresh=True)
        self.lost += lost
        self.under_traffic += 1 if open_n else 0
        self.log.append((c0, p, f"{open_n} open, {lost} lost"))
        return lost
