"""Base of the soak events: the test, the targets an event can take (the controller by
default, None), one lock per target (an event of a kind waits for the one before it on the same
target), the set of targets it is running on (active, read by the watchdog and in reports),
whether it holds a port back (blocks, for the watchdog: a per-port event with HOLDS_PORT holds
its target), and the log of its runs (start cycle,
target, outcome)."""

import contextlib

from cocotb.triggers import Lock


class FlSoakEvent:
    KIND = "event"
    PER_PORT = False       # targets: the ports (else the controller, None)
    HOLDS_PORT = False     # a port target is blocked for the watchdog while the event runs

    def __init__(self, test):
        self.test = test
        self.active = set()
        self.log = []
        self._locks = {}

    def targets(self):
        return self.ports() if self.PER_PORT else [None]

    def ports(self):
        return list(range(self.test.cfg.NUM_PORTS))

    def blocks(self, p):
        return self.PER_PORT and self.HOLDS_PORT and p in self.active

    def lock(self, target):
        return self._locks.setdefault(target, Lock())

    @contextlib.asynccontextmanager
    async def running(self, target):
        """Holds the target's lock and marks the target active; gives the start cycle. The
        start and the end are logged (the cycles of each event, for localizing a failure)."""
        t = self.test
        async with self.lock(target):
            self.active.add(target)
            c0 = t.now_cycles()
            t.logger.info("soak: %s on %s from cycle %d", self.KIND, target, c0)
            try:
                yield c0
            finally:
                self.active.discard(target)
                t.logger.info("soak: %s on %s from cycle %d ends in cycle %d", self.KIND,
                              target, c0, t.now_cycles())
