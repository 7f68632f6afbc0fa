"""AXI4 port monitor: receives every B and R beat the design returns on its port (through the
port's cocotbext-axi sinks, whose READY carries the backpressure) and publishes each with its
arrival time: ("B", port, bid, bresp, t) or ("R", port, rid, rdata, rresp, rlast, t)."""

import cocotb
from cocotb.utils import get_sim_time
from pyuvm import uvm_analysis_port, uvm_component


class FlAxiMonitor(uvm_component):
    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.pif = None
        self.port = None

    async def run_phase(self):
        cocotb.start_soon(self._b_loop())
        await self._r_loop()

    async def _b_loop(self):
        while True:
            b = await self.pif.b.recv()
            self.ap.write(("B", self.port, int(b.bid), int(b.bresp), get_sim_time("ps")))

    async def _r_loop(self):
        while True:
            r = await self.pif.r.recv()
            self.ap.write(("R", self.port, int(r.rid), int(r.rdata), int(r.rresp), int(r.rlast),
                           get_sim_time("ps")))
