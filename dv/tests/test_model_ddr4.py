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

    def __init__(self, cfg_name="camera_soc", init=True, timing=None):
        self.cfg = FlCfg(cfg_name)
        self.dev = Ddr4Device(self.cfg, timing=timing)
        self.dev.check_odt = False
        self.t = 0
        self.nr = self.cfg.NUM_RANKS
        self.cke = 0
        self.reset_n = 0
        if init:
            self.init()

    def idle(self, n=1):
        for _ in range(n):
            self.dev.phase(self.t, self.reset_n, self.cke, (1 << self.nr) - 1, 1, 0, 0, 0, 0)
            self.t += 1

    def at(self, t):
        assert t >= self.t, (t, self.t)
        self.idle(t - self.t)

    def cmd(self, cmd, rank=0, bg=0, ba=0, addr=0, ap=0, cke=None):
        act_n, a = encode_cmd(cmd, addr, ap)
        cs = ((1 << self.nr) - 1) & ~(1 << rank)
        if cke is not None:
            self.cke = cke
        self.dev.phase(self.t, self.reset_n, self.cke, cs, act_n, a, bg, ba, 0)
        self.t += 1

    def cke_set(self, v):
        self.cke = v
        self.idle()

    def init(self):
        tm = self.dev.timing
        seq = rm.sim_init_sequence(tm, (1 << self.nr) - 1, reset_wait=20, cke_wait=600)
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
        self.idle(tm["ZQCL"])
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
    d = Drv(timing=dict(rm.timing_reset(0), RC=60))
    tm = d.dev.timing
    t0 = d.t
    d.cmd(ACT, bg=0, ba=0, addr=1)
    d.at(t0 + tm["RAS"] - tm["RTP"])
    t_rd = d.t
    d.cmd(RD, bg=0, ba=0, ap=1)
    d.at(t_rd + tm["RTP"] + tm["RP"] - 1)
    expect_violation(lambda: d.cmd(ACT, bg=0, ba=0, addr=1), "RDA internal PRE", "tRP")
    d = Drv()
    t0 = d.t
    d.cmd(ACT, bg=0, ba=0, addr=1)
    d.at(t0 + tm["RCD"])
    expect_violation(lambda: d.cmd(RD, bg=0, ba=0, ap=1), "RDA internal PRE", "tRAS")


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
    t0 = d.t
    d.cmd(ACT, bg=0, ba=0, addr=1)
    d.at(t0 + tm["RAS"])
    d.cmd(PRE, bg=0, ba=0)
    d.idle(tm["RP"] - 2)
    expect_violation(lambda: d.cmd(REF), "finished precharging")
    d = Drv()
    t0 = d.t
    d.cmd(ACT, bg=0, ba=0, addr=1)
    d.at(t0 + tm["RAS"])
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
    t0 = d.t
    d.cmd(ACT, bg=0, ba=0, addr=1)
    d.at(t0 + tm["RCD"])
    t_wr = d.t
    d.cmd(WR, bg=0, ba=0, addr=0)
    d.at(t_wr + tm["PHY_WRLAT"])
    expect_violation(lambda: dev.wrdata_phase(d.t, 0, 0x3), "partial mask")


def test_odt_window():
    d = Drv()
    d.dev.check_odt = True
    tm = d.dev.timing
    t0 = d.t
    d.cmd(ACT, bg=0, ba=0, addr=1)
    d.at(t0 + tm["RCD"])
    t_wr = d.t
    d.cmd(WR, bg=0, ba=0)
    d.at(t_wr + tm["CWL"] - 2)
    # ODT stays low where it must be high.
    expect_violation(lambda: d.idle(), "dfi_odt low")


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
