"""A controller quiesce requested again right after the wake of the last one (AMBA Low Power
Interface Specification, Q-Channel: from Q_RUN, with QACCEPTn high, the controller may lower
QREQn again at any time; power manager unit page, "Q-channel": REQUEST is done within
PWR0.q_timeout cycles, STOPPED, else DENIED; AXI port unit page, "Stop and idle": while
port_stop is high port_idle is trusted after the port domain has acknowledged the stop, and
after port_stop falls a new stop is trusted once the old acknowledge has fallen).

No AXI traffic, nothing outstanding. A first quiesce is accepted; then for every gap g of
GAPS: QREQn rises, and g core cycles after QACCEPTn is high again QREQn falls. The wake drops
port_stop for a few cycles only when g is small, shorter than the stop's round trip through
the port clock domain (a synchronizer in, three stages and a register back). Expected for
every g: QACCEPTn low (no QDENY) within PWR0.q_timeout cycles of QREQn falling, every rank in
self-refresh (the ranks left it at the wake; their extra REF and ZQCS come first, refresh unit
page, rules 3 and 4, checked by the device model). The gaps are swept one cycle apart so that
every phase of the port clocks against the short low pulse of port_stop is met."""

import pyuvm
from cocotb.triggers import ClockCycles

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.env.fl_qch_util import all_sr, bit, until
from dv.model import fl_regmap as rm

GAPS = range(0, 24)        # core cycles from QACCEPTn high to QREQn low
Q_TIMEOUT = 1000           # PWR0.q_timeout: well above the extra REF, ZQCS and entry
HOLD = 40                  # core cycles each quiesce is held once accepted


@pyuvm.test()
class FlQchRerequestTest(FlBaseTest):
    SEED = 801

    def configure(self, tb):
        tb.stall = 0.0
        tb.regs[rm.PWR0] = (Q_TIMEOUT << 16) | (rm.PWR0_RESET & 0xFFFF)

    async def request(self, what):
        """QREQn low; returns the cycles to QACCEPTn low, or fails on QDENY or time-out."""
        d = self.dut
        c0 = self.now_cycles()
        d.qreq_n.value = 0
        await until(self, lambda: not bit(d.qaccept_n) or bit(d.qdeny), Q_TIMEOUT + 100,
                    f"{what}: QACCEPTn low or QDENY")
        took = self.now_cycles() - c0
        if bit(d.qdeny):
            self.denied.append((what, took))
            return None
        if not all_sr(self):
            raise FlTestFailure(f"{what}: accepted with ranks "
                                f"{[rk.state for rk in self.dev.ranks]}")
        return took

    async def body(self):
        d = self.dut
        self.denied = []
        taken = []
        if await self.request("first quiesce") is None:
            raise FlTestFailure(f"first quiesce denied: {self.denied}")
        for g in GAPS:
            await ClockCycles(d.core_clk, HOLD)
            d.qreq_n.value = 1
            await until(self, lambda: bit(d.qaccept_n) and not bit(d.qdeny), 2000,
                        f"gap {g}: QACCEPTn high after the wake")
            if g:
                await ClockCycles(d.core_clk, g)
            took = await self.request(f"gap {g}")
            taken.append((g, took))
            if took is None:
                # Back to a quiesce accepted from a settled Q_RUN before the next gap.
                d.qreq_n.value = 1
                await until(self, lambda: bit(d.qaccept_n) and not bit(d.qdeny), 2000,
                            f"gap {g}: QDENY low after QREQn rose")
                await ClockCycles(d.core_clk, HOLD)
                if await self.request(f"after gap {g}") is None:
                    raise FlTestFailure(f"quiesce after the denial at gap {g} denied too")
        self.logger.info("cycles from QREQn low to QACCEPTn low per gap (None: QDENY): %s",
                         taken)
        d.qreq_n.value = 1
        await until(self, lambda: bit(d.qaccept_n) and not bit(d.qdeny), 2000,
                    "last wake: QACCEPTn high")
        if self.denied:
            raise FlTestFailure(f"{len(self.denied)} of {len(GAPS)} quiesce requests with "
                                f"nothing outstanding denied (request, cycles to QDENY): "
                                f"{self.denied}")
