"""The address rules of test_regmap_rdl (register description rtl/regs/fl_ddrc_regs.rdl, rules
of doc/registers.rst) in a simulation of their own, from reset, before initialization: every
word address of the 4 KiB register space that the description does not map answers a read and a
write with PSLVERR (the read returns 0), unaligned reads of the first eight registers likewise,
and the refused accesses set IRQ_RAW.apb_err. Then initialization runs as in every test."""

import pyuvm

from dv.tests.test_regmap_rdl import FlRegmapRdlTest


@pyuvm.test()
class FlRegmapUnmapTest(FlRegmapRdlTest):
    PARTS = ("unmapped",)
