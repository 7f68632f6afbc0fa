"""AXI4 port agent: sequencer, driver and monitor of one port."""

from pyuvm import uvm_agent, uvm_sequencer

from .fl_axi_driver import FlAxiDriver
from .fl_axi_monitor import FlAxiMonitor


class FlAxiAgent(uvm_agent):
    def build_phase(self):
        self.seqr = uvm_sequencer("seqr", self)
        self.driver = FlAxiDriver("driver", self)
        self.monitor = FlAxiMonitor("monitor", self)
        self.pif = None
        self.port = None

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.seqr.seq_item_export)

    def bind(self, pif, port):
        self.pif = pif
        self.port = port
        self.driver.pif = pif
        self.monitor.pif = pif
        self.monitor.port = port
