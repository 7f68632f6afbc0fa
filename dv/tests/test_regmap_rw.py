"""The RW rules of test_regmap_rdl (register description rtl/regs/fl_ddrc_regs.rdl, rules of
doc/registers.rst) in a simulation of their own, from reset, before initialization: every RW
field written with two patterns and read back, then a write with a random PSTRB (only the
strobed bytes change); fields absent in the configuration and reserved bits read 0; a write of a
field's reserved encoding leaves the field as it was; a write at a shadowed map register changes
its shadow register only. Then initialization runs as in every test."""

import pyuvm

from dv.tests.test_regmap_rdl import FlRegmapRdlTest


@pyuvm.test()
class FlRegmapRwTest(FlRegmapRdlTest):
    PARTS = ("rw",)
