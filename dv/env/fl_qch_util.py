"""Helpers of the Q-channel and low-power tests: one bit of a pin vector, a wait for a condition
under a cycle bound, every rank in self-refresh at the device model (AMBA Low Power Interface
Specification, Q-Channel; power manager unit page)."""

from cocotb.triggers import ClockCycles

from .fl_base_test import FlTestFailure


def bit(sig, i=0):
    return (int(sig.value) >> i) & 1


async def until(test, fn, cycles, what):
    """Waits until fn() holds, checked once per core cycle; fails after `cycles` cycles."""
    for _ in range(cycles):
        if fn():
            return
        await ClockCycles(test.dut.core_clk, 1)
    raise FlTestFailure(f"{what} not seen within {cycles} core cycles")


def all_sr(test):
    return all(rk.state == "self-refresh" for rk in test.dev.ranks)
