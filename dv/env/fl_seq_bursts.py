"""Sequence of given bursts on one port, in order; optionally each waits for the response of
the one before (a read issued after the B of a write must see the write)."""

from pyuvm import uvm_sequence

from .fl_axi_item import FlAxiItem


class FlSeqBursts(uvm_sequence):
    def __init__(self, name="fl_seq_bursts", bursts=(), wait_each=False):
        super().__init__(name)
        self.bursts = list(bursts)
        self.wait_each = wait_each

    async def body(self):
        for b in self.bursts:
            it = FlAxiItem("item", b)
            await self.start_item(it)
            await self.finish_item(it)
            if self.wait_each:
                await b.done.wait()
