"""Training read-back at initialization (register map, "Initialization sequence": with
CTRL.train_en the sequence ends with the training read-back per rank; STATUS.train_done,
train_pass per rank, IRQ_RAW.train_fail):
- bring-up with train_en: every rank's training line is written to DRAM and read back from DRAM
  (device model: a WR and a later RD of the same line for each rank before train_done),
  STATUS.train_done and train_pass set for every rank, IRQ_RAW.train_fail clear; traffic
  afterwards is correct;
- system reset, bring-up with train_en and the device model corrupting the stored training line
  of the last rank (a byte of beat 0 inverted once the WR data has arrived; ECC off for this
  bring-up, so the corruption is a plain data mismatch): train_done, train_pass clear for that
  rank only, IRQ_RAW.train_fail set; traffic afterwards is correct."""

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.env.fl_seq_random import FlSeqRandom
from dv.model import fl_regmap as rm


@pyuvm.test()
class FlTrainTest(FlBaseTest):
    SEED = 231

    def configure(self, tb):
        tb.ctrl |= rm.CTRL_TRAIN_EN
        tb.regs[rm.IRQ_EN] = 0x1FF

    def on_cmd(self, e):
        if not self.recording:
            return
        if e["cmd"] in ("WR", "RD"):
            self.cmds.append((e["cmd"], e["rank"], e["key"]))
        elif e["cmd"] == "WR_DATA" and self.corrupt_rank is not None:
            key = e["key"]
            if key[0] == self.corrupt_rank and not self.corrupted:
                self.dev.storage[key][0] ^= 0xFF
                self.corrupted.append(key)

    async def bring_up(self, start=True):
        if not hasattr(self, "corrupt_rank"):
            self.corrupt_rank = None
            self.corrupted = []
            self.errors = []
            self.dev.listeners.append(self.on_cmd)
        self.cmds = []
        self.recording = True
        await super().bring_up(start)

    async def wait_train(self):
        """Poll STATUS until train_done. If it never reads 1, the failure is recorded and the
        test goes on once the device model has seen the read-back of every rank (plus 1000
        cycles), so that the rest of the training result is still checked."""
        nr = self.cfg.NUM_RANKS
        seen_at = None
        for _ in range(200):
            st = await self.apb.read(rm.STATUS)
            if st & rm.STATUS_TRAIN_DONE:
                self.recording = False
                return st
            if seen_at is None and len({rk for c, rk, _ in self.cmds if c == "RD"}) == nr:
                seen_at = self.now_cycles()
            if seen_at is not None and self.now_cycles() - seen_at > 1000:
                break
            await ClockCycles(self.dut.core_clk, 50)
        self.recording = False
        self.errors.append(f"STATUS.train_done never read as 1 (polled over APB every 50 "
                           f"cycles until 1000 cycles after the last training read; STATUS "
                           f"{st:#x})")
        return st

    def check_readback(self):
        nr = self.cfg.NUM_RANKS
        for r in range(nr):
            wr = [k for c, rk, k in self.cmds if c == "WR" and rk == r]
            rd_after = []
            for i, (c, rk, k) in enumerate(self.cmds):
                if c == "WR" and rk == r:
                    rd_after += [k2 for c2, rk2, k2 in self.cmds[i + 1:]
                                 if c2 == "RD" and k2 == k]
            if not wr or not rd_after:
                raise FlTestFailure(f"rank {r}: training did not write a line and read it back "
                                    f"from DRAM (commands seen: {self.cmds[:12]})")

    async def traffic(self):
        cfg = self.cfg
        seqs = [FlSeqRandom("rnd", gen=self.gen, port=p, n=20, base=0x100000 + p * 0x2000,
                            span=0x2000, rd_ratio=0.5, window=6, wait_prob=0.2, max_len=8)
                for p in range(cfg.NUM_PORTS)]
        for t in [cocotb.start_soon(s.start(self.env.agents[p].seqr))
                  for p, s in enumerate(seqs)]:
            await t
        await self.drain()

    async def body(self):
        apb = self.apb
        nr = self.cfg.NUM_RANKS
        allp = (1 << nr) - 1
        # ------------------------------------------------ training passes
        st = await self.wait_train()
        self.logger.info("training line commands (first bring-up): %s", self.cmds)
        self.check_readback()
        passed = (st >> 2) & 3
        raw = await apb.read(rm.IRQ_RAW)
        self.logger.info("training: STATUS %#x, train_pass %#x, IRQ_RAW %#x", st, passed, raw)
        if passed & allp != allp:
            raise FlTestFailure(f"STATUS.train_pass {passed:#x}, expected {allp:#x} (device "
                                f"model returned what was written)")
        if raw & rm.IRQ_TRAIN_FAIL:
            raise FlTestFailure(f"IRQ_RAW.train_fail set after a passing training ({raw:#x})")
        await self.traffic()
        # ------------------------------------------------ one rank fails
        lost = self.sb.system_reset()
        if lost:
            raise FlTestFailure(f"{lost} transactions open at the planned reset")
        await self.system_reset()
        self.tb.ctrl &= ~rm.CTRL_ECC_EN
        self.corrupt_rank = nr - 1
        await self.bring_up()
        st = await self.wait_train()
        self.check_readback()
        self.logger.info("training line commands (second bring-up): %s", self.cmds)
        if not self.corrupted:
            raise FlTestFailure(f"no training write to rank {nr - 1} reached the device model")
        passed = (st >> 2) & 3
        raw = await apb.read(rm.IRQ_RAW)
        self.logger.info("training with rank %d corrupted: STATUS %#x, train_pass %#x, IRQ_RAW "
                         "%#x", nr - 1, st, passed, raw)
        exp = allp & ~(1 << (nr - 1))
        if passed & allp != exp:
            raise FlTestFailure(f"STATUS.train_pass {passed:#x} with rank {nr - 1} corrupted, "
                                f"expected {exp:#x}")
        if not raw & rm.IRQ_TRAIN_FAIL:
            raise FlTestFailure(f"IRQ_RAW.train_fail not set with rank {nr - 1} failing "
                                f"({raw:#x})")
        if not int(self.dut.irq.value):
            raise FlTestFailure("irq low with IRQ_RAW.train_fail and IRQ_EN set")
        await self.traffic()
        if self.errors:
            raise FlTestFailure("\n".join(self.errors))
