"""Sequence item: one AXI4 burst (the model's AxiBurst) travelling from a sequence to the
driver of its port."""

from pyuvm import uvm_sequence_item


class FlAxiItem(uvm_sequence_item):
    def __init__(self, name="fl_axi_item", burst=None):
        super().__init__(name)
        self.b = burst

    def __str__(self):
        return str(self.b)
