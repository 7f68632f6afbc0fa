"""APB4 master driver (own class: the register file needs PSTRB and PPROT, which every APB4
master must drive; one transfer at a time, shared by every user through a lock)."""

import cocotb
from cocotb.triggers import Lock, RisingEdge


class FlApbError(Exception):
    pass


class FlApbMaster:
    def __init__(self, dut, clk, timeout=200):
        self.dut = dut
        self.clk = clk
        self.lock = Lock()
        self.timeout = timeout
        self.log_writes = []
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = 0
        dut.s_apb_paddr.value = 0
        dut.s_apb_pwdata.value = 0
        dut.s_apb_pstrb.value = 0
        dut.s_apb_pprot.value = 0

    async def _xfer(self, write, addr, data=0, strb=0xF, prot=0):
        d = self.dut
        async with self.lock:
            await RisingEdge(self.clk)
            d.s_apb_psel.value = 1
            d.s_apb_penable.value = 0
            d.s_apb_pwrite.value = 1 if write else 0
            d.s_apb_paddr.value = addr
            d.s_apb_pwdata.value = data if write else 0
            d.s_apb_pstrb.value = strb if write else 0
            d.s_apb_pprot.value = prot
            await RisingEdge(self.clk)
            d.s_apb_penable.value = 1
            n = 0
            while True:
                await RisingEdge(self.clk)
                if int(d.s_apb_pready.value):
                    break
                n += 1
                if n > self.timeout:
                    raise FlApbError(f"APB {'write' if write else 'read'} {addr:#05x}: no PREADY "
                                     f"in {self.timeout} cycles")
            rdata = int(d.s_apb_prdata.value)
            err = int(d.s_apb_pslverr.value)
            d.s_apb_psel.value = 0
            d.s_apb_penable.value = 0
            return rdata, err

    async def write(self, addr, data, strb=0xF, prot=0, check=True):
        _, err = await self._xfer(True, addr, data, strb, prot)
        if check and err:
            raise FlApbError(f"APB write {addr:#05x} = {data:#010x}: PSLVERR")
        self.log_writes.append((addr, data))
        return err

    async def read(self, addr, prot=0, check=True):
        data, err = await self._xfer(False, addr, prot=prot)
        if check and err:
            raise FlApbError(f"APB read {addr:#05x}: PSLVERR")
        return data

    async def read_err(self, addr, prot=0):
        return await self._xfer(False, addr, prot=prot)
