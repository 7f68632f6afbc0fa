"""Device reset rule of the AMBA Low Power Interface Specification (Q-Channel, device reset),
checked by the bound Q-channel checker (its r_* rules, on with +fl_qch_reset_rule, which
dv/run.py passes to this test) with a port whose QREQn is low from reset: QACCEPTn and QDENY
low while the controller is in reset, and the interface in Q_STOPPED when reset ends with QREQn
low. Port 0's QREQn is low before the resets and stays low through bring-up; the other
channels' QREQn are high (Q_EXIT at reset exit, then Q_RUN). Then port 0's QREQn rises:
QACCEPTn must rise and a read through port 0 completes with the right data (scoreboard)."""

import pyuvm
from cocotb.triggers import ClockCycles

from dv.env.fl_base_test import FlBaseTest, FlTestFailure

TIED_PORT = 0


@pyuvm.test()
class FlQchResetRuleTest(FlBaseTest):
    SEED = 491

    def start_clocks(self):
        super().start_clocks()
        allq = (1 << self.cfg.NUM_PORTS) - 1
        self.dut.s_qreq_n.value = allq & ~(1 << TIED_PORT)

    async def body(self):
        d = self.dut
        cfg = self.cfg
        await ClockCycles(d.core_clk, 50)
        allq = (1 << cfg.NUM_PORTS) - 1
        d.s_qreq_n.value = allq
        for _ in range(400):
            if (int(d.s_qaccept_n.value) >> TIED_PORT) & 1:
                break
            await ClockCycles(d.core_clk, 1)
        else:
            raise FlTestFailure(f"port {TIED_PORT}: QACCEPTn low 400 cycles after QREQn rose")
        lb = cfg.LINE_BYTES
        data = bytes(self.tb.rnd.randrange(256) for _ in range(lb))
        await self.run_bursts([self.gen.write(TIED_PORT, 0xC40000, data),
                               self.gen.read(TIED_PORT, 0xC40000, lb)], wait_each=True)
