"""Register-level helpers shared by the tests of the features built beside release 1.0: wait
for an interrupt bit in IRQ_RAW, self-refresh by software request (CTRL.sw_sr_req) watched in
the device model's rank states, and endless random traffic on every port for a number of core
cycles (register map; power manager unit page, "Self-refresh")."""

import cocotb
from cocotb.triggers import ClockCycles

from dv.model import fl_regmap as rm

from .fl_base_test import FlTestFailure
from .fl_seq_random import FlSeqRandom


async def wait_irq(test, bit, cycles, what, poll=50):
    """Polls IRQ_RAW until `bit` is set; fails after `cycles` core cycles."""
    for _ in range(max(1, cycles // poll)):
        if (await test.apb.read(rm.IRQ_RAW)) & bit:
            return
        await ClockCycles(test.dut.core_clk, poll)
    raise FlTestFailure(f"{what}: IRQ_RAW bit {bit:#x} not set within {cycles} cycles")


async def self_refresh(test, on, polls=600):
    """CTRL.sw_sr_req on or off; waits until every rank is (or no rank is) in self-refresh."""
    ctrl = test.tb.ctrl | (rm.CTRL_SW_SR_REQ if on else 0)
    await test.apb.write(rm.CTRL, ctrl)
    for _ in range(polls):
        if all((rk.state == "self-refresh") == on for rk in test.dev.ranks):
            return
        await ClockCycles(test.dut.core_clk, 10)
    raise FlTestFailure(f"CTRL.sw_sr_req = {int(on)}: ranks "
                        f"{[rk.state for rk in test.dev.ranks]}")


async def random_traffic(test, cycles, base, rd_ratio=0.6, ports=None, drain=True):
    """Random bursts on every port (FlSeqRandom rounds of 12) for `cycles` core cycles, each
    port in its own 64 KiB window above `base`; then waits for every response."""
    stop = [False]
    ports = range(test.cfg.NUM_PORTS) if ports is None else ports

    async def one(p):
        k = 0
        while not stop[0]:
            s = FlSeqRandom("rnd", gen=test.gen, port=p, n=12,
                            base=base + p * 0x10000 + (k % 4) * 0x4000, span=0x4000,
                            rd_ratio=rd_ratio, window=6, wait_prob=0.05, max_len=8)
            await s.start(test.env.agents[p].seqr)
            k += 1
    tasks = [cocotb.start_soon(one(p)) for p in ports]
    await test.idle(cycles)
    stop[0] = True
    for t in tasks:
        await t
    if drain:
        await test.drain()


async def reg_read(test, addr, what):
    """APB read of a register of the new features; a PSLVERR (register not implemented) fails
    the test with the register named."""
    v, err = await test.apb.read_err(addr)
    if err:
        raise FlTestFailure(f"{what} ({addr:#05x}): read refused with PSLVERR (register missing)")
    return v


async def reg_write(test, addr, v, what):
    if await test.apb.write(addr, v, check=False):
        raise FlTestFailure(f"{what} ({addr:#05x}): write of {v:#x} refused with PSLVERR "
                            f"(register missing)")


def model_switch_at_sr(test, timing):
    """The device model takes the timing set `timing` at the SRE that puts the last rank in
    self-refresh (where the register map applies a timing set); returns the list that gets
    that SRE's clock."""
    switched = []

    def on_sre(e):
        if (e["cmd"] == "SRE" and not switched
                and all(rk.state == "self-refresh" for rk in test.dev.ranks)):
            test.dev.timing = dict(timing)
            switched.append(e["t"])
    test.dev.listeners.append(on_sre)
    return switched


async def set_post_list(test, words):
    """APPLY_SEQ entries and INIT_CTRL.apply_len (0: no list)."""
    apb = test.apb
    for k, w in enumerate(words):
        await apb.write(rm.APPLY_SEQ0 + 4 * k, w)
    ic = await apb.read(rm.INIT_CTRL)
    await apb.write(rm.INIT_CTRL, (ic & ~(0xF << rm.INIT_CTRL_APPLY_LEN_SHIFT))
                    | (len(words) << rm.INIT_CTRL_APPLY_LEN_SHIFT))
