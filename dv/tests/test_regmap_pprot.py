"""The PPROT read rule of test_regmap_rdl (register description rtl/regs/fl_ddrc_regs.rdl,
rules of doc/registers.rst) in a simulation of its own, from reset, before initialization:
every register but STATUS, IRQ_RAW and IRQ_STATUS read with PPROT[1] = 1 (non-secure), alone and
with PPROT[0] or PPROT[2], returns what a secure read returns, without PSLVERR (the register map
refuses only non-secure writes, which test_regmap_rdl checks). Then initialization runs as in
every test."""

import pyuvm

from dv.tests.test_regmap_rdl import FlRegmapRdlTest


@pyuvm.test()
class FlRegmapPprotTest(FlRegmapRdlTest):
    PARTS = ("prot_read",)
