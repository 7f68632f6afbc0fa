"""Gate-level test (dv/gls/run_gls.py, Icarus, synthesized netlist, every flop starting at X):
after the system reset every top-level output of the netlist other than a data bus is 0 or 1,
then bring-up over APB and one directed write and read back through AXI port 0, the DFI, the
DFI PHY model and the DDR4 device model, then eight line writes and their reads with port 0's
RREADY held low, so that read lines pass through the read reorder buffer's line RAM; the
scoreboard checks the read data and responses against the reference model, the device and
PHY models check the DFI and DDR4 rules."""

import os

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from dv.env.fl_base_test import FlBaseTest, FlTestFailure

# Data buses: their value is don't-care while the matching valid or enable is low.
DATA_BUSES = ("s_axi_rdata", "s_apb_prdata", "dfi_wrdata_p", "dfi_wrdata_mask_p")


class DeselectDontCare:
    """The DUT as the DFI PHY model sees it, except that in the packed command vector
    tb_dfi_cmd the address, bank, bank group and ACT_n bits of a phase with every chip select
    high read as 0 where they are X or Z: under DESELECT the DRAM ignores them (JESD79-4,
    section 4.1, command truth table: DES, all other inputs don't care). The PHY model reads
    the vector as an integer, which Verilator's 2-state simulation always allows. Any other
    X or Z (chip selects, CKE, ODT, RESET_n, or any bit of a selected phase) still fails."""

    def __init__(self, dut, phy):
        self._dut = dut
        self._phy = phy

    def __getattr__(self, name):
        handle = getattr(self._dut, name)
        return self._Cmd(handle, self._phy) if name == "tb_dfi_cmd" else handle

    class _Cmd:
        def __init__(self, handle, phy):
            self._handle = handle
            self._phy = phy

        @property
        def value(self):
            phy = self._phy
            bits = list(str(self._handle.value))  # MSB first
            width = len(bits)

            def bit(i):
                return bits[width - 1 - i]

            for p in range(4):
                base = p * phy.cmd_w
                cs = [bit(base + phy.o_cs + r) for r in range(phy.nr)]
                if all(b == "1" for b in cs):
                    for i in range(phy.o_addr, phy.o_cs):
                        if bit(base + i) not in "01":
                            bits[width - 1 - base - i] = "0"
            return int("".join(bits), 2)  # raises on any X or Z left


@pyuvm.test()
class FlGlsTest(FlBaseTest):
    SEED = 3
    RESET_BEFORE_PHY = 16
    LINES = 8
    HOLD_CYCLES = 300
    unknown_after_reset = ["(reset check not reached)"]

    def configure(self, tb):
        tb.coverage = False
        tb.stall = 0.0

    async def _main(self):
        """The base test's sequence, with the PHY model started only once the resets have been
        held for RESET_BEFORE_PHY core cycles: the model reads the DFI outputs as integers from
        its first cycle, and before any reset they are X here (not so under Verilator, which
        starts every flop at a random 0 or 1). The grant monitor is not started."""
        # No grant monitor: the netlist keeps no internal net names, so the wrapper's grant
        # record reads 0 (dv/gls/run_gls.py). The read is issued after the write's B, so the
        # reference model's time-window check alone gives each byte one expected value.
        self.sb.grants = None
        self.start_clocks()
        await ClockCycles(self.dut.core_clk, self.RESET_BEFORE_PHY)
        self.phy.dut = DeselectDontCare(self.dut, self.phy)
        self.phy.start()
        await self.system_reset()
        await self.bring_up()
        await self.body()
        await self.drain()

    async def system_reset(self, hold_apb_cycles=None):
        await super().system_reset(hold_apb_cycles)
        names = os.environ.get("FL_GLS_OUTPUTS", "").split()
        if not names:
            raise FlTestFailure("FL_GLS_OUTPUTS lists no netlist outputs")
        checked, unknown = 0, []
        for name in names:
            if name.startswith(DATA_BUSES):
                continue
            value = getattr(cocotb.top.u_ddrc, name).value
            checked += 1
            if not value.is_resolvable:
                unknown.append(f"{name}={value}")
        self.logger.info("after reset: %d control outputs checked for X/Z, %d unknown: %s",
                         checked, len(unknown), " ".join(unknown))
        # Judged at the end, so that the write and read below still run and report.
        self.unknown_after_reset = unknown

    def check_phase(self):
        super().check_phase()
        assert not self.unknown_after_reset, \
            "outputs unknown after reset: " + ", ".join(self.unknown_after_reset)

    async def body(self):
        g = self.gen
        bus = self.cfg.AXI_BYTES
        base = 0x12340
        data = bytes((0x5A + 7 * i) & 0xFF for i in range(2 * bus))
        await self.run_bursts([g.write(0, base, data, axi_id=1)])
        await self.run_bursts([g.read(0, base, 2 * bus, axi_id=2)])
        if self.sb.n_b != 1 or self.sb.n_r_beats != 2:
            raise FlTestFailure(f"expected 1 write response and 2 read beats, scoreboard saw "
                                f"{self.sb.n_b} and {self.sb.n_r_beats}")
        await self.lines_through_rob_ram(base + 0x1000)

    async def lines_through_rob_ram(self, base):
        """Whole-line reads of port 0 with its RREADY held low for HOLD_CYCLES: a line whose
        port cannot take it stays in the read reorder buffer's line RAM (RAM macros in a
        netlist) and is released from it later; a line the port can take as it arrives
        bypasses the RAM, as the read above does. LINES lines are written first and read
        back in one batch, each checked by the scoreboard."""
        g = self.gen
        line = self.cfg.LINE_BYTES
        beats = line // self.cfg.AXI_BYTES
        n_b, n_r = self.sb.n_b, self.sb.n_r_beats
        writes = [g.write(0, base + i * line, bytes((0x31 + 13 * i + 5 * j) & 0xFF
                                                    for j in range(line)), axi_id=3)
                  for i in range(self.LINES)]
        await self.run_bursts(writes)
        rready = self.env.pifs[0].r
        rready.pause = True
        reads = [g.read(0, base + i * line, line, axi_id=4) for i in range(self.LINES)]
        await self.run_bursts(reads, wait=False)
        await ClockCycles(self.dut.core_clk, self.HOLD_CYCLES)
        rready.pause = False
        await self.wait_bursts(reads)
        if self.sb.n_b - n_b != self.LINES or self.sb.n_r_beats - n_r != self.LINES * beats:
            raise FlTestFailure(f"expected {self.LINES} write responses and "
                                f"{self.LINES * beats} read beats, scoreboard saw "
                                f"{self.sb.n_b - n_b} and {self.sb.n_r_beats - n_r}")
