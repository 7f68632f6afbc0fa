"""Traffic of the state soak on one port, until the soak's traffic stops or pauses (a gap):
at most `window` bursts outstanding, issued back to back, so that the queues never run empty
between bursts. Two kinds of bursts, by the traffic's row_hits flag at the moment of issue:
- random (read share 0.6): each burst in one of the port's regions (a region shared by every
  port, so that lines overlap across ports, and the port's own), every burst type, size and
  strobe pattern of the burst generator (full and partial writes), IDs from `ids`, reads marked
  urgent (AR sideband) with probability urgent_prob; with probability WAIT_PROB a burst first
  waits for every earlier one of the port to complete (so later reads must see earlier writes);
- row hits (read share 0.9): a FIXED read of 16 beats at a line of the port's row (each beat
  a DRAM read of the line: AXI port unit page, "Read path"), or a whole-line INCR write of
  random data to one, as in FlSeqRowHits.
With fresh_line set, the first write of the sequence is a whole-line write to that line (the
first write after a port reset: see FlSoakTraffic.restart).

The hand-over of a burst to the driver (start_item to finish_item) is marked (handing, handed):
pyuvm's driver, once it has taken an item in get_next_item, waits for that item's finish_item,
so a sequence cancelled inside the hand-over leaves the port's driver waiting for ever and every
later sequence of the port waiting in start_item. FlSoakTraffic.halt sets halt_req and waits
for a hand-over in progress to end; with halt_req set no new one starts (the sequence waits
there to be cancelled)."""

from cocotb.triggers import Event
from pyuvm import uvm_sequence

from dv.model.fl_axi_txn import FIXED

from .fl_axi_item import FlAxiItem

WAIT_PROB = 0.1
FIXED_BEATS = 16           # AMBA AXI4, A3.4.1: a FIXED burst has at most 16 beats


class FlSeqSoak(uvm_sequence):
    def __init__(self, name="fl_seq_soak", gen=None, port=0, traffic=None, regions=(),
                 row_lines=(), urgent_prob=0.0, ids=4, window=4, row_window=8, max_len=16,
                 fresh_line=None):
        super().__init__(name)
        self.gen = gen
        self.port = port
        self.traffic = traffic
        self.regions = list(regions)
        self.row_lines = list(row_lines)
        self.urgent_prob = urgent_prob
        self.ids = ids
        self.window = window
        self.row_window = row_window
        self.max_len = max_len
        self.fresh_line = fresh_line
        self.n = 0
        self.handing = False       # between start_item and the end of finish_item
        self.handed = Event()      # set at the end of each hand-over
        self.halt_req = False      # set by FlSoakTraffic.halt: no further hand-over

    def random_burst(self, kind):
        r = self.gen.rnd
        base, span = r.choice(self.regions)
        b = self.gen.random_burst(kind, self.port, base, span, ids=self.ids,
                                  max_len=self.max_len)
        if kind == "R" and r.random() < self.urgent_prob:
            b.urgent = 1
        return b

    def row_burst(self, kind):
        g = self.gen
        addr = g.rnd.choice(self.row_lines)
        axi_id = self.n % self.ids
        if kind == "R":
            return g.read(self.port, addr, nbeats=FIXED_BEATS, axi_id=axi_id, burst=FIXED)
        lb = g.cfg.LINE_BYTES
        return g.write(self.port, addr, bytes(g.rnd.getrandbits(8) for _ in range(lb)),
                       axi_id=axi_id)

    async def body(self):
        r = self.gen.rnd
        tr = self.traffic
        out = []
        while not (tr.stop or tr.gap):
            rows = tr.row_hits
            kind = "R" if r.random() < (0.9 if rows else 0.6) else "W"
            if kind == "W" and self.fresh_line is not None:
                lb = self.gen.cfg.LINE_BYTES
                b = self.gen.write(self.port, self.fresh_line,
                                   bytes(r.getrandbits(8) for _ in range(lb)))
                self.fresh_line = None
            else:
                b = self.row_burst(kind) if rows else self.random_burst(kind)
            if not rows and r.random() < WAIT_PROB:
                for o in out:
                    await o.done.wait()
                out = []
            while len(out) >= (self.row_window if rows else self.window):
                await out[0].done.wait()
                out.pop(0)
            if self.halt_req:
                await Event().wait()       # cancelled here by FlSoakTraffic.halt
            it = FlAxiItem("item", b)
            self.handing = True
            await self.start_item(it)
            await self.finish_item(it)
            self.handing = False
            self.handed.set()
            out.append(b)
            self.n += 1
        for o in out:
            await o.done.wait()
