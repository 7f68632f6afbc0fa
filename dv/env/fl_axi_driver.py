"""AXI4 port driver: takes bursts from its sequencer, reports each to the scoreboard at the
moment it is handed to the channel (request analysis port) and sends AW with its W beats, or
AR, through the port's cocotbext-axi sources. Requests are pipelined: the driver does not wait
for responses; a sequence that needs the response waits on the burst's done event."""

from cocotb.triggers import Event
from cocotb.utils import get_sim_time
from pyuvm import uvm_analysis_port, uvm_driver

from dv.model.fl_axi_txn import FIXED


class FlAxiDriver(uvm_driver):
    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.pif = None
        self.sent = 0

    async def run_phase(self):
        while True:
            item = await self.seq_item_port.get_next_item()
            self.issue(item.b)
            self.seq_item_port.item_done()

    def issue(self, b):
        pif = self.pif
        b.done = Event()
        b.t_issue = get_sim_time("ps")
        self.ap.write(b)
        burst = b.burst
        if b.kind == "W":
            aw = pif.aw._transaction_obj()
            aw.awid = b.id
            aw.awaddr = b.addr
            aw.awlen = b.nbeats - 1
            aw.awsize = b.size
            aw.awburst = burst
            aw.awlock = b.lock
            aw.awcache = b.cache
            aw.awprot = b.prot
            aw.awqos = b.qos
            pif.aw.send_nowait(aw)
            for n in range(b.nbeats):
                w = pif.w._transaction_obj()
                w.wdata = b.data[n]
                w.wstrb = b.strb[n]
                w.wlast = 1 if n == b.nbeats - 1 else 0
                pif.w.send_nowait(w)
        else:
            ar = pif.ar._transaction_obj()
            ar.arid = b.id
            ar.araddr = b.addr
            ar.arlen = b.nbeats - 1
            ar.arsize = b.size
            ar.arburst = burst if burst != FIXED else FIXED
            ar.arlock = b.lock
            ar.arcache = b.cache
            ar.arprot = b.prot
            ar.arqos = b.qos
            ar.aruser = b.urgent
            pif.ar.send_nowait(ar)
        self.sent += 1
