"""Unit test of the DDR4 device model's rule checker with hand-made command sequences: every
legal sequence passes, every sequence that breaks one rule by one clock is caught with a message
naming the rule. Runs under pytest without a simulator."""

import os
import sys

import pytest

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", ".."))

from dv.model import fl_regmap as rm  # noqa: E402
from dv.model.fl_cfg import FlCfg  # noqa: E402
from dv.model.fl_ddr4_dev import (ACT, MRS, PRE, PREA, RD, REF, SRE, WR, ZQCL,  # noqa: E402
                                  Ddr4Device, Ddr4Violation, encode_cmd)


class Drv:
    """Feeds a device one DRAM clock at a time; t only moves forward."""

    def __init__(self, cfg_name="camera_soc", init=True, timing=None, seq_patch=None):
        self.cfg = FlCfg(cfg_name)
        self.dev = Ddr4Device(self.cfg, timing=timing)
        self.dev.check_odt = False
        self.t = 0
        self.nr = self.cfg.NUM_RANKS
        self.cke = 0
        self.reset_n = 0
        self.odt = 0
        self.seq_patch = seq_patch
        if init:
            self.init()

    def idle(self, n=1):
        for _ in range(n):
            self.dev.phase(self.t, self.reset_n, self.cke, (1 << self.nr) - 1, 1, 0, 0, 0,
                           self.odt)
            self.t += 1

    def at(self, t):
        assert t >= self.t, (t, self.t)
        self.idle(t - self.t)

    def cmd(self, cmd, rank=0, bg=0, ba=0, addr=0, ap=0, cke=None):
        act_n, a = encode_cmd(cmd, addr, ap)
        cs = ((1 << self.nr) - 1) & ~(1 << rank)
        if cke is not None:
            self.cke = cke
        self.dev.phase(self.t, self.reset_n, self.cke, cs, act_n, a, bg, ba, self.odt)
        self.t += 1

    def open_row(self, rank=0, bg=0, ba=0, row=1, wait="RCD"):
        """ACT, then deselects up to the timing field `wait` after it; returns the ACT clock."""
        t0 = self.t
        self.cmd(ACT, rank=rank, bg=bg, ba=ba, addr=row)
        self.at(t0 + self.dev.timing[wait])
        return t0

    def cke_set(self, v):
        self.cke = v
        self.idle()

    def init(self, zq_wait=None):
        tm = self.dev.timing
        seq = rm.sim_init_sequence(tm, (1 << self.nr) - 1, reset_wait=20, cke_wait=600)
        if self.seq_patch:
            seq = self.seq_patch(seq)
        self.seq = seq
        self.dev.configure(init_seq=seq + [0])
        self.dev.start_init()
        self.idle(4)
        self.reset_n = 1
        self.idle(20)
        self.cke_set((1 << self.nr) - 1)
        self.idle(599)
        first = True
        for e in seq[2:]:
            op, arg, val = e >> 28, (e >> 24) & 0xF, e & 0xFFFFFF
            for r in range(self.nr):
                if not first:
                    self.idle(tm["MRD"] if op == rm.OP_MRS else tm["MOD"])
                first = False
                if op == rm.OP_MRS:
                    self.cmd(MRS, rank=r, bg=arg >> self.cfg.BA_W,
                             ba=arg & ((1 << self.cfg.BA_W) - 1), addr=val)
                else:
                    self.idle(tm["MOD"])
                    self.cmd(ZQCL, rank=r)
        # tZQinit after the power-up ZQCL (it also covers tDLLK after MR0).
        self.idle(tm["ZQINIT"] if zq_wait is None else zq_wait)
        assert self.dev.init_done


def expect_violation(fn, *words):
    with pytest.raises(Ddr4Violation) as e:
        fn()
    msg = str(e.value)
    for w in words:
        assert w in msg, msg
    return msg


def test_init_sequence_and_clean_traffic():
    d = Drv()
    tm = d.dev.timing
    t0 = d.t
    d.cmd(ACT, bg=1, ba=2, addr=0x1234)
    d.at(t0 + tm["RCD"])
    d.cmd(WR, bg=1, ba=2, addr=0x40)
    d.at(t0 + tm["RCD"] + tm["CCD_L"])
    d.cmd(WR, bg=1, ba=2, addr=0x48)
    d.idle(200)
    assert not d.dev.violations


def test_init_wrong_mrs_value():
    d = Drv(init=False)
    tm = d.dev.timing
    seq = rm.sim_init_sequence(tm, 3, reset_wait=20, cke_wait=600)
    d.dev.configure(init_seq=seq + [0])
    d.dev.start_init()
    d.reset_n = 1
    d.idle(20)
    d.cke_set(3)
    d.idle(600)
    expect_violation(lambda: d.cmd(MRS, rank=0, bg=0, ba=3, addr=0x1), "init sequence", "MR3")


def test_init_reset_wait_too_short():
    d = Drv(init=False)
    seq = rm.sim_init_sequence(d.dev.timing, 3, reset_wait=20, cke_wait=600)
    d.dev.configure(init_seq=seq + [0])
    d.dev.start_init()
    d.reset_n = 1
    d.idle(10)
    expect_violation(lambda: d.cke_set(3), "programmed wait 20")


@pytest.mark.parametrize("gap_name", ["RCD"])
def test_trcd(gap_name):
    d = Drv()
    tm = d.dev.timing
    t0 = d.t
    d.cmd(ACT, bg=0, ba=0, addr=5)
    d.at(t0 + tm["RCD"] - 1)
    expect_violation(lambda: d.cmd(RD, bg=0, ba=0, addr=0), "ACT -> RD same bank", "tRCD = 22",
                     "distance 21")


def test_trp_tras_trc():
    d = Drv()
    tm = d.dev.timing
    t0 = d.t
    d.cmd(ACT, bg=0, ba=1, addr=5)
    d.at(t0 + tm["RAS"] - 1)
    expect_violation(lambda: d.cmd(PRE, bg=0, ba=1), "ACT -> PRE same bank", "tRAS")
    d = Drv(timing=dict(rm.timing_reset(0), RC=60))
    t0 = d.t
    d.cmd(ACT, bg=0, ba=1, addr=5)
    d.at(t0 + tm["RAS"])
    d.cmd(PRE, bg=0, ba=1)
    d.at(t0 + tm["RAS"] + tm["RP"] - 1)
    expect_violation(lambda: d.cmd(ACT, bg=0, ba=1, addr=6), "PRE -> ACT same bank", "tRP")
    d = Drv(timing=dict(rm.timing_reset(0), RC=80))
    t0 = d.t
    d.cmd(ACT, bg=0, ba=1, addr=5)
    d.at(t0 + tm["RAS"])
    d.cmd(PRE, bg=0, ba=1)
    d.at(t0 + 79)
    expect_violation(lambda: d.cmd(ACT, bg=0, ba=1, addr=6), "ACT -> ACT same bank", "tRC")


def test_trrd_and_tfaw():
    d = Drv()
    tm = d.dev.timing
    t0 = d.t
    d.cmd(ACT, bg=0, ba=0, addr=1)
    d.at(t0 + tm["RRD_L"] - 1)
    expect_violation(lambda: d.cmd(ACT, bg=0, ba=1, addr=1), "same group", "tRRD_L")
    d = Drv()
    t0 = d.t
    d.cmd(ACT, bg=0, ba=0, addr=1)
    d.at(t0 + tm["RRD_S"] - 1)
    expect_violation(lambda: d.cmd(ACT, bg=1, ba=0, addr=1), "other group", "tRRD_S")
    d = Drv()
    t0 = d.t
    for i in range(4):
        d.at(t0 + i * 8)
        d.cmd(ACT, bg=i, ba=0, addr=1)
    d.at(t0 + tm["FAW"] - 1)
    expect_violation(lambda: d.cmd(ACT, bg=0, ba=1, addr=1), "tFAW")
    d = Drv()
    t0 = d.t
    for i in range(4):
        d.at(t0 + i * 8)
        d.cmd(ACT, bg=i, ba=0, addr=1)
    d.at(t0 + tm["FAW"])
    d.cmd(ACT, bg=0, ba=1, addr=1)
    assert not d.dev.violations


def test_column_rules():
    tm = rm.timing_reset(0)

    def opened(d):
        t0 = d.t
        for r in range(d.nr):
            for g in range(4):
                d.at(t0 + (r * 4 + g) * 9)
                d.cmd(ACT, rank=r, bg=g, ba=0, addr=1)
        d.idle(tm["RCD"] + 40)
        return d

    d = opened(Drv())
    t0 = d.t
    d.cmd(RD, bg=0)
    d.at(t0 + tm["CCD_L"] - 1)
    expect_violation(lambda: d.cmd(RD, bg=0, addr=8), "RD -> RD same rank, same group", "tCCD_L")
    d = opened(Drv())
    t0 = d.t
    d.cmd(RD, bg=0)
    d.at(t0 + tm["CCD_S"] - 1)
    expect_violation(lambda: d.cmd(RD, bg=1), "RD -> RD same rank, other group", "tCCD_S")
    d = opened(Drv())
    t0 = d.t
    d.cmd(RD, bg=0)
    d.at(t0 + 4 + tm["RTRS"] - 1)
    expect_violation(lambda: d.cmd(RD, rank=1, bg=0), "RD -> RD other rank")
    d = opened(Drv())
    t0 = d.t
    d.cmd(RD, bg=0)
    d.at(t0 + tm["RTW"] - 1)
    expect_violation(lambda: d.cmd(WR, rank=1, bg=2), "RD -> WR any rank", "tRTW")
    d = opened(Drv())
    t0 = d.t
    d.cmd(WR, bg=0)
    d.at(t0 + tm["CWL"] + 4 + tm["WTR_L"] - 1)
    expect_violation(lambda: d.cmd(RD, bg=0), "WR -> RD same rank, same group", "tWTR_L")
    d = opened(Drv())
    t0 = d.t
    d.cmd(WR, bg=0)
    d.at(t0 + tm["CWL"] + 4 + tm["WTR_S"] - 1)
    expect_violation(lambda: d.cmd(RD, bg=3), "WR -> RD same rank, other group", "tWTR_S")
    d = opened(Drv())
    t0 = d.t
    d.cmd(WR, bg=0)
    d.at(t0 + max(tm["CCD_S"], tm["CWL"] + 4 + tm["RTRS"] - tm["CL"]) - 1)
    expect_violation(lambda: d.cmd(RD, rank=1, bg=1), "WR -> RD other rank")
    d = opened(Drv())
    t0 = d.t
    d.cmd(WR, bg=0)
    d.at(t0 + 4 + tm["RTRS"] - 1)
    expect_violation(lambda: d.cmd(WR, rank=1, bg=0), "WR -> WR other rank")
    d = opened(Drv())
    t0 = d.t
    d.cmd(WR, bg=0)
    d.at(t0 + tm["CWL"] + 4 + tm["WR"] - 1)
    expect_violation(lambda: d.cmd(PRE, bg=0), "WR -> PRE same bank", "CWL + BL/2 + tWR")
    d = opened(Drv())
    t0 = d.t
    d.cmd(RD, bg=0)
    d.at(t0 + tm["RTP"] - 1)
    expect_violation(lambda: d.cmd(PRE, bg=0), "RD -> PRE same bank", "tRTP")


def test_state_rules():
    d = Drv()
    expect_violation(lambda: d.cmd(RD, bg=0, ba=0), "closed bank")
    d = Drv()
    d.cmd(ACT, bg=0, ba=0, addr=1)
    d.idle(100)
    expect_violation(lambda: d.cmd(ACT, bg=0, ba=0, addr=2), "open bank")
    d = Drv()
    d.cmd(ACT, bg=0, ba=0, addr=1)
    d.idle(100)
    expect_violation(lambda: d.cmd(REF), "open banks")


def test_auto_precharge():
    """JEDEC "Auto-Precharge Operation": the internal precharge of a RDA starts at the later of
    tRTP after the RDA and tRAS after the ACT (tRAS lockout); of a WRA after write recovery.
    The next ACT waits tRP from there. A RDA before tRAS is legal (the old reading flagged it),
    an ACT tRP after RDA + tRTP inside the lockout is not."""
    d = Drv(timing=dict(rm.timing_reset(0), RC=60))
    tm = d.dev.timing
    t0 = d.t
    d.cmd(ACT, bg=0, ba=0, addr=1)
    d.at(t0 + tm["RAS"] - tm["RTP"])
    t_rd = d.t
    d.cmd(RD, bg=0, ba=0, ap=1)
    d.at(t_rd + tm["RTP"] + tm["RP"] - 1)
    expect_violation(lambda: d.cmd(ACT, bg=0, ba=0, addr=1), "RDA internal PRE", "tRP")
    # RDA right after tRCD: legal; the precharge waits for tRAS.
    d = Drv(timing=dict(rm.timing_reset(0), RC=40))
    d.open_row()
    d.cmd(RD, bg=0, ba=0, ap=1)
    assert not d.dev.violations
    # Planted fault: precharge taken at RDA + tRTP (no tRAS lockout): ACT tRP after it.
    d.at(t0 + tm["RCD"] + tm["RTP"] + tm["RP"])
    expect_violation(lambda: d.cmd(ACT, bg=0, ba=0, addr=2), "RDA internal PRE", "tRP")
    d = Drv(timing=dict(rm.timing_reset(0), RC=40))
    d.open_row()
    d.cmd(RD, bg=0, ba=0, ap=1)
    d.at(t0 + tm["RAS"] + tm["RP"])
    d.cmd(ACT, bg=0, ba=0, addr=2)
    assert not d.dev.violations
    # WRA: ACT waits WL + BL/2 + WR + tRP.
    d = Drv()
    d.open_row()
    t_wr = d.t
    d.cmd(WR, bg=0, ba=0, ap=1)
    d.at(t_wr + tm["CWL"] + 4 + tm["WR"] + tm["RP"] - 1)
    expect_violation(lambda: d.cmd(ACT, bg=0, ba=0, addr=2), "WRA internal PRE", "tRP")


def test_refresh_rules_and_deadline():
    d = Drv(timing=dict(rm.timing_reset(0), REFI=400))
    d.dev.configure(postpone=2)
    tm = d.dev.timing
    t_end = d.dev.init_end_clock
    d.cmd(REF, rank=0)
    d.idle(tm["RFC"] - 2)
    expect_violation(lambda: d.cmd(ACT, rank=0, bg=0, ba=0, addr=1), "REF -> any", "tRFC")
    d = Drv(timing=dict(rm.timing_reset(0), REFI=400))
    d.dev.configure(postpone=2)
    d.dev.raise_on_violation = False
    t_end = d.dev.init_end_clock
    for r in range(d.nr):
        d.cmd(REF, rank=r)
    d.at(t_end + 4 * 400 - 1)
    d.dev.check_deadlines(d.t)
    assert not d.dev.violations
    d.dev.check_deadlines(t_end + 4 * 400)
    assert any("refresh deadline" in v for v in d.dev.violations), d.dev.violations


def test_pre_then_ref_precharge_time():
    d = Drv()
    tm = d.dev.timing
    t0 = d.open_row(wait="RAS")
    d.cmd(PRE, bg=0, ba=0)
    d.idle(tm["RP"] - 2)
    expect_violation(lambda: d.cmd(REF), "finished precharging")
    d = Drv()
    d.open_row(wait="RAS")
    d.cmd(PREA)
    d.idle(tm["RP"] - 2)
    expect_violation(lambda: d.cmd(REF), "PREA -> REF", "tRP")


def test_self_refresh_and_power_down():
    d = Drv()
    tm = d.dev.timing
    full = (1 << d.nr) - 1
    t0 = d.t
    d.cmd(SRE, rank=0, cke=full & ~1)
    d.at(t0 + tm["CKESR"] - 1)
    expect_violation(lambda: d.cke_set(full), "SRE -> SRX", "tCKESR")
    d = Drv()
    t0 = d.t
    d.cmd(SRE, rank=0, cke=full & ~1)
    d.idle(20)
    expect_violation(lambda: d.cmd(ACT, rank=0, addr=1), "self-refresh")
    d = Drv()
    t0 = d.t
    d.cmd(SRE, rank=0, cke=full & ~1)
    d.at(t0 + 20)
    d.cke_set(full)
    d.idle(tm["XS"] - 2)
    expect_violation(lambda: d.cmd(ACT, rank=0, addr=1), "SRX -> any but RD", "tXS")
    d = Drv()
    d.cke_set(full & ~1)      # power-down entry
    d.idle(tm["CKE"] + 2)
    d.cke_set(full)
    d.idle(tm["XP"] - 2)
    expect_violation(lambda: d.cmd(ACT, rank=0, addr=1), "PDX -> any", "tXP")
    d = Drv()
    d.cke_set(full & ~1)
    d.idle(tm["CKE"] - 2)
    expect_violation(lambda: d.cke_set(full), "PDE -> PDX", "tCKE")


def test_cke_only_with_low_power_commands():
    d = Drv()
    full = (1 << d.nr) - 1
    d.cmd(ACT, rank=0, addr=1)
    d.idle(30)
    expect_violation(lambda: d.cmd(RD, rank=0, cke=full & ~1), "CKE fall")


def test_write_read_data_path_and_masks():
    d = Drv("doorbell_cam")
    dev = d.dev
    tm = dev.timing
    lane = d.cfg.DFI_LANE_W
    t0 = d.t
    d.cmd(ACT, bg=1, ba=3, addr=0x77)
    d.at(t0 + tm["RCD"])
    t_wr = d.t
    d.cmd(WR, bg=1, ba=3, addr=0x10)
    d.at(t_wr + tm["PHY_WRLAT"])
    words = [(0x11111111 * (i + 1)) & 0xFFFFFFFF for i in range(8)]
    for k in range(4):
        data = 0
        mask = 0
        for i in range(2):
            w = words[2 * k + i]
            beat = (dev.secded.encode(w) << 32) | w
            data |= beat << (i * lane)
            if 2 * k + i == 5:
                mask |= 0x1F << (i * 5)
        dev.wrdata_phase(d.t, data, mask)
        d.idle()
    d.at(t_wr + tm["CWL"] + 4 + tm["WTR_L"])
    t_rd = d.t
    d.cmd(RD, bg=1, ba=3, addr=0x10)
    d.at(t_rd + tm["RDDATA_EN"])
    got = []
    for k in range(4):
        t_ret, b0, b1 = dev.rddata_en_phase(d.t)
        assert t_ret == d.t + tm["PHY_RDLAT"]
        got += [b0 & 0xFFFFFFFF, b1 & 0xFFFFFFFF]
        d.idle()
    exp = list(words)
    exp[5] = 0
    assert got == exp
    assert not dev.violations
    # Enable one clock late.
    d.idle(40)
    t_rd = d.t
    d.cmd(RD, bg=1, ba=3, addr=0x10)
    d.at(t_rd + tm["RDDATA_EN"] + 1)
    expect_violation(lambda: dev.rddata_en_phase(d.t), "trddata_en")


def test_partial_mask_with_ecc():
    d = Drv("doorbell_cam")
    dev = d.dev
    tm = dev.timing
    d.open_row()
    t_wr = d.t
    d.cmd(WR, bg=0, ba=0, addr=0)
    d.at(t_wr + tm["PHY_WRLAT"])
    expect_violation(lambda: dev.wrdata_phase(d.t, 0, 0x3), "partial mask")


def odt_drv(cfg="camera_soc"):
    d = Drv(cfg)
    d.dev.check_odt = True
    return d


def test_odt_window():
    """JEDEC "Synchronous ODT Mode", "ODT Latency and Posted ODT": ODT is sampled like a
    command; for a write, every rank of the write map has ODT high from the WR for ODTH8 = 6
    clocks; once high, ODT stays high ODTH8 clocks."""
    d = odt_drv()
    d.open_row()
    d.odt = 3
    d.cmd(WR, bg=0, ba=0)
    d.idle(5)
    d.odt = 0
    d.idle(40)
    assert not d.dev.violations
    # Planted fault: ODT on the old window T + CWL - 2 .. T + CWL + 5 (RTT timing, not the pin).
    d = odt_drv()
    d.open_row()
    expect_violation(lambda: d.cmd(WR, bg=0, ba=0), "dfi_odt low", "WR to rank 0")
    # One rank of the map low at the last clock of ODTH8.
    d = odt_drv()
    d.open_row()
    d.odt = 3
    d.cmd(WR, bg=0, ba=0)
    d.idle(4)
    d.odt = 1
    expect_violation(lambda: d.idle(), "rank 1: dfi_odt low")
    # ODTH8 on its own: raised, dropped after 3 clocks.
    d = odt_drv()
    d.odt = 1
    d.idle(3)
    d.odt = 0
    expect_violation(lambda: d.idle(), "ODTH8")


def test_odt_read_non_target():
    """JEDEC "ODT During Reads": the other rank of the read map terminates over the burst:
    ODT high at T + CL - CWL + 1 .. T + CL - CWL + 5 (RTT_NOM DODTLon = WL - 2 later)."""
    d = odt_drv()
    tm = d.dev.timing
    d.open_row()
    t_rd = d.t
    d.cmd(RD, bg=0, ba=0)
    lead = tm["CL"] - tm["CWL"] + 1
    d.at(t_rd + lead - 1)
    d.odt = 2
    d.idle(6)
    d.odt = 0
    d.idle(20)
    assert not d.dev.violations
    d = odt_drv()
    d.open_row()
    t_rd = d.t
    d.cmd(RD, bg=0, ba=0)
    d.at(t_rd + lead)          # still low on the first clock of the window
    expect_violation(lambda: d.idle(), "rank 1: dfi_odt low", "non-target")


def test_phase_rule():
    d = Drv()
    with pytest.raises(Ddr4Violation):
        d.dev.cycle_rule(10, [0, 2], [])
    with pytest.raises(Ddr4Violation):
        d.dev.cycle_rule(10, [1], [1])
    d.dev.cycle_rule(10, [1], [3])


def test_command_in_reset():
    d = Drv(init=False)
    expect_violation(lambda: d.cmd(ACT), "RESET_n is low")


def test_prea_closes_all():
    d = Drv()
    tm = d.dev.timing
    t0 = d.t
    d.cmd(ACT, bg=0, ba=0, addr=1)
    d.at(t0 + tm["RRD_S"])
    d.cmd(ACT, bg=1, ba=0, addr=1)
    d.at(t0 + tm["RAS"] + tm["RRD_S"])
    d.cmd(PREA)
    d.idle(tm["RP"])
    d.cmd(REF)
    assert not d.dev.violations


def test_speed():
    """Throughput of the device model alone on a busy command stream: one column and one row
    command per core cycle with their data phases (printed; must stay above 2000 cycles/s)."""
    import time
    d = Drv()
    dev = d.dev
    dev.check_odt = False
    tm = dev.timing
    ncyc = 4000
    t0 = time.perf_counter()
    base = d.t + (4 - d.t % 4)
    d.at(base)
    opened = set()
    for c in range(ncyc):
        t = base + 4 * c
        g = c % 4
        if (g, 0) not in opened:
            d.at(t)
            d.cmd(ACT, bg=g, ba=0, addr=1)
            opened.add((g, 0))
            continue
        if c > 40 and c % 2 == 0:
            d.at(t + 1)
            d.cmd(RD, bg=g, ba=0, addr=8 * (c % 64))
        d.at(t + 4)
        for p in range(4):
            if dev.rd_jobs and dev.rd_jobs[0]["t"] + tm["RDDATA_EN"] + dev.rd_jobs[0]["k"] == t + p:
                dev.rddata_en_phase(t + p)
        dev.check_wr_overdue(t + 4)
        dev.check_deadlines(t + 3)
    dt = time.perf_counter() - t0
    cps = ncyc / dt
    print(f"device model: {cps:.0f} core cycles per second (busy command stream)")
    assert not dev.violations
    assert cps > 2000


# ---------------------------------------------------------------------- JEDEC rules added for
# refresh across self-refresh, init timing, tXSDLL, clock stop, mode registers, power-down
# entry, tRTW and write data after its enable. Each has a legal trace that passes and the
# planted fault it exists for.

def sr_drv(refi=400, postpone=8, rfc=40):
    d = Drv(timing=dict(rm.timing_reset(0), REFI=refi, RFC=rfc, XS=rfc + 16))
    d.dev.configure(postpone=postpone)
    d.dev.raise_on_violation = False
    for rk in d.dev.ranks:
        d.dev._update_deadline(rk)
    return d


def self_refresh(d, rank, length):
    """SRE, `length` clocks in self-refresh, SRX, then tXS of deselects."""
    full = (1 << d.nr) - 1
    d.cmd(REF, rank=rank, cke=d.cke & ~(1 << rank) & full)
    d.idle(length)
    d.cke_set(d.cke | (1 << rank))
    d.idle(d.dev.timing["XS"])


def deadline_hits(d):
    return [v for v in d.dev.violations if "refresh deadline" in v]


def run_to(d, t):
    while d.t < t:
        d.idle()
        d.dev.check_deadlines(d.t - 1)


def test_refresh_debt_carries_across_self_refresh():
    """JEDEC "Refresh Command": postponed REF before a self-refresh entry and after the exit
    together never exceed 8; the count is frozen in self-refresh, not restarted at SRX.
    Planted fault (the old model and the RTL reading): the deadline restarted at SRX."""
    refi = 400
    d = sr_drv(refi)
    t_end = d.dev.init_end_clock
    d.dev.ranks[1].ref_deadline = None     # rank 1 is not looked at here
    run_to(d, t_end + 5 * refi)
    assert not deadline_hits(d)
    self_refresh(d, 0, 10 * refi)
    awake_before = 5 * refi
    t_srx = d.dev.ranks[0].t["SRX"]
    # 5 postponed before the entry: the 9th is due after 4 more intervals awake.
    t_dl = t_srx + (8 + 1) * refi - awake_before
    assert d.dev.ranks[0].ref_deadline == t_dl, (d.dev.ranks[0].ref_deadline, t_dl)
    run_to(d, t_dl)
    assert not deadline_hits(d), d.dev.violations
    run_to(d, t_dl + 1)
    hits = deadline_hits(d)
    assert hits and "rank 0" in hits[0] and "does not restart" in hits[0], d.dev.violations


def test_refresh_debt_paid_after_exit_passes():
    refi = 400
    d = sr_drv(refi)
    t_end = d.dev.init_end_clock
    d.dev.ranks[1].ref_deadline = None
    run_to(d, t_end + 5 * refi)
    self_refresh(d, 0, 10 * refi)
    for _ in range(5):
        d.cmd(REF, rank=0)
        d.idle(d.dev.timing["RFC"])
    run_to(d, d.dev.ranks[0].t["SRX"] + 8 * refi)
    assert not deadline_hits(d), d.dev.violations
    assert d.dev.ranks[0].ref_count == 5        # the SRE is not a REF


def test_refresh_pull_in_credit():
    """JEDEC "Refresh Command": at most 8 REF pulled in are credited; more do not reduce the
    REF needed later. Pulled-in credit also survives a self-refresh."""
    refi = 400
    d = sr_drv(refi)
    t_end = d.dev.init_end_clock
    d.dev.ranks[1].ref_deadline = None
    for _ in range(10):
        d.cmd(REF, rank=0)
        d.idle(d.dev.timing["RFC"] - 1)
    d.dev.ranks[1].ref_deadline = None
    assert d.dev.stats["ref_not_credited"] == 2
    t_dl = t_end + (8 + 8 + 1) * refi
    assert d.dev.ranks[0].ref_deadline == t_dl
    # Credit kept across a self-refresh: 4 pulled in before, deadline 4 + 8 + 1 intervals awake.
    d = sr_drv(refi)
    t_end = d.dev.init_end_clock
    d.dev.ranks[1].ref_deadline = None
    for _ in range(4):
        d.cmd(REF, rank=0)
        d.idle(d.dev.timing["RFC"] - 1)
    awake = d.t - t_end
    self_refresh(d, 0, 20 * refi)
    t_srx = d.dev.ranks[0].t["SRX"]
    # The SRE itself is a REF encoding but not a REF: credit 4.
    assert d.dev.ranks[0].ref_deadline == t_srx + (4 + 8 + 1) * refi - awake


def test_extra_refresh_after_self_refresh_exit():
    """JEDEC "Self-Refresh Operation": after a self-refresh exit at least one extra REF comes
    before the next entry. Planted fault: SRE, SRX, SRE with no REF in between."""
    d = Drv(timing=dict(rm.timing_reset(0), RFC=40, XS=56))
    self_refresh(d, 0, 100)
    full = (1 << d.nr) - 1
    expect_violation(lambda: d.cmd(REF, rank=0, cke=full & ~1), "one extra REF")
    d = Drv(timing=dict(rm.timing_reset(0), RFC=40, XS=56))
    self_refresh(d, 0, 100)
    d.cmd(REF, rank=0)
    d.idle(40)
    d.cmd(REF, rank=0, cke=full & ~1)
    assert not d.dev.violations


def test_tzqinit_after_power_up_zqcl():
    """JEDEC "Power-up Initialization Sequence": tZQinit after the power-up ZQCL before any
    other command. Planted fault: only tZQCL (tZQoper) waited."""
    for r in range(2):       # rank 1's ZQCL is the last entry of the sequence
        d = Drv(init=False)
        d.init(zq_wait=d.dev.timing["ZQCL"])
        expect_violation(lambda: d.cmd(ACT, rank=r, bg=0, ba=0, addr=1), f"rank {r}",
                         "power-up ZQCL", "tZQinit")
    d = Drv(init=False)
    d.init(zq_wait=d.dev.timing["ZQCL"])
    d.idle(d.dev.timing["ZQINIT"] - d.dev.timing["ZQCL"])
    d.cmd(ACT, bg=0, ba=0, addr=1)
    assert not d.dev.violations


def test_tdllk_after_mr0_dll_reset():
    """JEDEC "Power-up Initialization Sequence": a RD or WR waits tDLLK after MR0 with DLL
    reset. Planted fault: MR0 rewritten with DLL reset, RD after tMOD only."""
    d = Drv()
    tm = d.dev.timing
    mr0 = rm.mr0_value(tm["CL"], tm["WR"])
    d.cmd(MRS, bg=0, ba=0, addr=mr0)
    d.idle(tm["MOD"])
    d.open_row()
    expect_violation(lambda: d.cmd(RD, bg=0, ba=0), "MR0 DLL reset", "tDLLK")
    d = Drv()
    d.cmd(MRS, bg=0, ba=0, addr=mr0)
    d.idle(tm["DLLK"] - tm["RCD"])
    d.open_row()
    d.cmd(RD, bg=0, ba=0)
    assert not d.dev.violations


def test_txsdll_for_write():
    """JEDEC "Self-Refresh Operation", CKE truth table notes: reads and synchronous ODT (every
    write here) wait tXSDLL after SRX. Planted fault: WR after tXS only."""
    d = Drv()
    tm = d.dev.timing
    self_refresh(d, 0, 100)           # returns tXS after the SRX
    d.open_row()
    expect_violation(lambda: d.cmd(WR, bg=0, ba=0), "SRX -> WR", "tXSDLL")
    d = Drv()
    self_refresh(d, 0, 100)
    d.cmd(ACT, bg=0, ba=0, addr=1)
    d.at(d.dev.ranks[0].t["SRX"] + tm["XSDLL"])
    d.cmd(WR, bg=0, ba=0)
    assert not d.dev.violations


def clock_stopped_sr(stop_after=None):
    """Rank 0 in self-refresh with its clock stopped `stop_after` (tCKSRE) after the SRE and
    100 clocks later restarted; returns the driver."""
    d = Drv()
    tm = d.dev.timing
    t_sre = d.t
    d.cmd(REF, rank=0, cke=d.cke & ~1)
    d.at(t_sre + (tm["CKSRE"] if stop_after is None else stop_after))
    d.dev.clock_stop(d.t, 0, True)
    d.idle(100)
    return d


def test_clock_stop_cksre_cksrx():
    """JEDEC "Self-Refresh Operation", "Input Clock Frequency Change": the clock stops only in
    self-refresh after tCKSRE and runs tCKSRX before SRX."""
    full = 3
    tm = rm.timing_reset(0)
    expect_violation(lambda: clock_stopped_sr(tm["CKSRE"] - 1), "tCKSRE")
    d = clock_stopped_sr()
    expect_violation(lambda: d.cke_set(full), "clock stopped")
    for gap, bad in ((tm["CKSRX"] - 1, True), (tm["CKSRX"], False)):
        d = clock_stopped_sr()
        d.dev.clock_stop(d.t, 0, False)
        d.idle(gap)
        if bad:
            expect_violation(lambda: d.cke_set(full), "tCKSRX")
        else:
            d.cke_set(full)
            assert not d.dev.violations
    d = Drv()
    d.cke_set(full & ~1)               # power-down
    expect_violation(lambda: d.dev.clock_stop(d.t, 0, True), "clock stopped", "power-down")


def test_mode_registers_against_timing():
    """JEDEC "Mode Register": MR0 CL and WR, MR2 CWL, MR6 tCCD_L agree with the programmed
    set, at the MRS and at every column command."""
    d = Drv()
    tm = d.dev.timing
    expect_violation(lambda: d.cmd(MRS, bg=0, ba=2, addr=rm.mr2_value(14)), "MR2 CWL 14")
    # Planted fault: the old simulation init sequence's MR6 (A11..A10 = 3: tCCD_L 7 nCK).
    d = Drv()
    expect_violation(lambda: d.cmd(MRS, bg=1, ba=2, addr=0x0C00), "MR6 tCCD_L 7")
    # A column command while the programmed set and the registers disagree.
    d = Drv()
    d.dev.timing = dict(tm, CL=24)
    d.open_row()
    expect_violation(lambda: d.cmd(RD, bg=0, ba=0), "MR0 CL 22 != programmed CL 24")
    # A programmed tCCD_L beyond MR6's largest code needs MR6 at 8.
    d = Drv(timing=dict(rm.timing_reset(0), CCD_L=20))
    d.open_row()
    d.cmd(RD, bg=0, ba=0)
    assert not d.dev.violations


def test_data_mask_needs_mr5_dm():
    """JEDEC "Mode Register" MR5 A10: masked bytes on the DFI while DM is off are written.
    Planted fault: the old simulation init sequence (MR5 = 0)."""
    def old_mr5(seq):
        return [rm.init_entry(rm.OP_MRS, 5, 0) if (e >> 28) == rm.OP_MRS and
                ((e >> 24) & 0xF) == 5 else e for e in seq]
    for patch, bad in ((None, False), (old_mr5, True)):
        d = Drv("doorbell_cam", seq_patch=patch)
        dev = d.dev
        tm = dev.timing
        t0 = d.t
        d.cmd(ACT, bg=0, ba=0, addr=1)
        d.at(t0 + tm["RCD"])
        t_wr = d.t
        d.cmd(WR, bg=0, ba=0, addr=0)
        d.at(t_wr + tm["PHY_WRLAT"])
        full_beat_mask = 0x1F
        if bad:
            expect_violation(lambda: dev.wrdata_phase(d.t, 0, full_beat_mask), "MR5 A10")
        else:
            dev.wrdata_phase(d.t, 0, full_beat_mask)
            assert not dev.violations


def test_power_down_entry_after_column():
    """JEDEC "Power-Down Modes": CKE low no earlier than RL + BL/2 + 1 after a RD(A), WL + BL/2
    + WR + 1 after a WRA; tCKE between a power-down exit and the next entry."""
    full = 3
    d = Drv()
    tm = d.dev.timing
    t0 = d.open_row(wait="RAS")
    t_rd = d.t
    d.cmd(RD, bg=0, ba=0, ap=1)
    d.at(t_rd + tm["CL"] + 4)
    expect_violation(lambda: d.cke_set(full & ~1), "tRDPDEN")
    d = Drv()
    d.open_row(wait="RAS")
    t_rd = d.t
    d.cmd(RD, bg=0, ba=0, ap=1)
    d.at(t_rd + tm["CL"] + 5)
    d.cke_set(full & ~1)
    assert not d.dev.violations
    d = Drv()
    d.open_row()
    t_wr = d.t
    d.cmd(WR, bg=0, ba=0, ap=1)
    d.at(t_wr + tm["CWL"] + 4 + tm["WR"])
    expect_violation(lambda: d.cke_set(full & ~1), "tWRAPDEN")
    d = Drv()
    d.cke_set(full & ~1)
    d.idle(tm["CKE"] + 2)
    d.cke_set(full)
    d.idle(tm["CKE"] - 2)
    expect_violation(lambda: d.cke_set(full & ~1), "PDX -> PDE", "tCKE")
    d = Drv()
    d.cke_set(full & ~1)
    d.idle(tm["CKE"] + 2)
    d.cke_set(full)
    d.idle(tm["CKE"] - 1)
    d.cke_set(full & ~1)
    assert not d.dev.violations


def test_trtw_derived_from_latencies():
    """JEDEC "Read Operation" (READ to WRITE): RL + BL/2 - WL + 2 nCK whatever T_RTW says.
    Planted fault: a programmed tRTW below it (8), WR at 8 after the RD."""
    d = Drv(timing=dict(rm.timing_reset(0), RTW=8))
    tm = d.dev.timing
    t0 = d.t
    d.cmd(ACT, bg=0, ba=0, addr=1)
    d.idle(10)
    d.cmd(ACT, bg=1, ba=0, addr=1)
    d.at(t0 + tm["RCD"] + 10)
    t_rd = d.t
    d.cmd(RD, bg=0, ba=0)
    d.at(t_rd + 8)
    expect_violation(lambda: d.cmd(WR, bg=1, ba=0), "tRTW = RL + BL/2 - WL + 2 = 12")
    d = Drv(timing=dict(rm.timing_reset(0), RTW=20))
    t0 = d.t
    d.cmd(ACT, bg=0, ba=0, addr=1)
    d.idle(10)
    d.cmd(ACT, bg=1, ba=0, addr=1)
    d.at(t0 + tm["RCD"] + 10)
    t_rd = d.t
    d.cmd(RD, bg=0, ba=0)
    d.at(t_rd + tm["CL"] + 4 - tm["CWL"] + 2)
    d.cmd(WR, bg=1, ba=0)
    assert not d.dev.violations


def test_tphy_wrdata_delay():
    """DFI specification, "Write Data Interface": the data of an enable is tphy_wrdata phases
    later. The PHY model's delay line hands the data to the device model there; data that
    never comes is flagged."""
    from dv.model.fl_dfi_phy import WrDataDelay
    d = Drv("doorbell_cam", timing=dict(rm.timing_reset(1), PHY_WRDATA=2))
    dev = d.dev
    tm = dev.timing
    wd = WrDataDelay(dev)
    d.open_row()
    t_wr = d.t
    d.cmd(WR, bg=0, ba=0, addr=0)
    d.at(t_wr + tm["PHY_WRLAT"])
    t_en = d.t
    for k in range(6):
        t = t_en + k
        if k < 4:
            wd.enable(t)
        if k >= 2:
            assert wd.due(t)
            beat = dev.secded.encode(k) << 32 | k
            wd.data(t, beat | beat << d.cfg.DFI_LANE_W, 0)
        else:
            assert not wd.due(t)
    assert not dev.violations and not dev.wr_jobs
    assert dev.peek_beat(0, 0, 0, 1, 0)[0] == 2
    # Planted fault: the data taken on the enable's own phase (tphy_wrdata ignored).
    d = Drv("doorbell_cam", timing=dict(rm.timing_reset(1), PHY_WRDATA=2))
    wd = WrDataDelay(d.dev)
    d.open_row()
    t_wr = d.t
    d.cmd(WR, bg=0, ba=0, addr=0)
    d.at(t_wr + tm["PHY_WRLAT"])
    wd.enable(d.t)
    assert not wd.due(d.t)
    d.dev.raise_on_violation = False
    wd.overdue(d.t + 3)
    assert any("tphy_wrdata" in v for v in d.dev.violations), d.dev.violations


def sre_after_ref(gap, new=None, clock_stop=False):
    """REF to rank 0, SRE `gap` clocks after it; the timing set `new` (if given) takes effect at
    the SRE as a timing apply does. Returns the driver, the REF clock and the SRE clock."""
    d = Drv()
    full = (1 << d.nr) - 1
    t_ref = d.t
    d.cmd(REF, rank=0)
    d.at(t_ref + gap)
    t_sre = d.t
    d.cmd(REF, rank=0, cke=full & ~1)
    if new is not None:
        d.dev.timing = dict(new)
    return d, t_ref, t_sre


def test_timing_set_across_self_refresh():
    """JESD79-4, "Self-Refresh Operation": before the SRE "all timings from previous operations
    are satisfied" (tRFC among them, "Refresh Command"), under the set in force at the REF and
    the SRE; after the SRX the device is bound by tXS / tXSDLL from the SRX, under the set in
    force from the SRX on. So a set applied at the SRE whose tRFC is longer does not measure
    the REF before the SRE against the SRX or the commands after it; tCKESR and tCKSRE are
    counted from the SRE under the set in force there, tCKSRX and tXS under the new one.
    Planted faults: an SRE one clock inside tRFC of its REF; an ACT one clock inside tXS of the
    SRX (the new set's tXS, also where the old set's tXS has passed)."""
    tm = rm.timing_reset(0)
    new = dict(tm, RFC=tm["RFC"] + 40, XS=tm["XS"] + 40, CKESR=tm["CKESR"] + 20,
               CKSRE=tm["CKSRE"] + 20)
    full = 3
    # The soak's case: SRE at the old tRFC, SRX at tCKESR (old set) after it: legal.
    d, t_ref, t_sre = sre_after_ref(tm["RFC"], new)
    d.at(t_sre + tm["CKESR"])
    d.cke_set(full)
    assert d.t - 1 - t_ref < new["RFC"]
    t_srx = d.dev.ranks[0].t["SRX"]
    d.at(t_srx + new["XS"])
    d.cmd(ACT, bg=0, ba=0, addr=1)
    assert not d.dev.violations, d.dev.violations
    # Planted fault (a): the SRE one clock before tRFC after its REF.
    expect_violation(lambda: sre_after_ref(tm["RFC"] - 1), "SRE", "REF -> any same rank",
                     "tRFC = 560")
    # Planted fault (b): a command within tXS of the SRX, under the set in force at the SRX.
    for gap in (new["XS"] - 1, tm["XS"]):
        d, t_ref, t_sre = sre_after_ref(tm["RFC"], new)
        d.at(t_sre + tm["CKESR"])
        d.cke_set(full)
        d.at(d.dev.ranks[0].t["SRX"] + gap)
        expect_violation(lambda: d.cmd(ACT, bg=0, ba=0, addr=1), "SRX -> any but RD/WR",
                         f"tXS = {new['XS']}")
    # tCKESR counts from the SRE under the entry set: one clock short of it is caught.
    d, t_ref, t_sre = sre_after_ref(tm["RFC"], new)
    d.at(t_sre + tm["CKESR"] - 1)
    expect_violation(lambda: d.cke_set(full), "SRE -> SRX", f"tCKESR = {tm['CKESR']}")
    # tCKSRE on the entry clock: a clock stop at the entry set's tCKSRE is legal, one clock
    # earlier is not; tCKSRX before the SRX is the new set's.
    d, t_ref, t_sre = sre_after_ref(tm["RFC"], new)
    d.at(t_sre + tm["CKSRE"])
    d.dev.clock_stop(d.t, 0, True)
    d.idle(100)
    d.dev.clock_stop(d.t, 0, False)
    d.idle(new["CKSRX"])
    d.cke_set(full)
    assert not d.dev.violations, d.dev.violations
    d, t_ref, t_sre = sre_after_ref(tm["RFC"], new)
    d.at(t_sre + tm["CKSRE"] - 1)
    expect_violation(lambda: d.dev.clock_stop(d.t, 0, True), "tCKSRE", f"= {tm['CKSRE']}")
