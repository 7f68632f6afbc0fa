"""DDR4 device model behind the DFI: per-rank and per-bank state, mode registers, sparse
storage of every beat (data and ECC lane), and a checker for every rule of the architecture
document, section "DRAM timing rules" (minimum distances, state rules), the phase and CKE rules
of the DFI document and the programmed initialization sequence, and the rules below taken from
the JEDEC DDR4 SDRAM standard (cited by section title at each rule): refresh postponement across
self-refresh, tZQinit and tDLLK after the power-up sequence, tXSDLL, tCKSRE / tCKSRX around a
stopped clock, the timing set that binds each rule across a self-refresh (a timing set applied
or the clock frequency changed in it), synchronous ODT (ODTH8, ODT latencies), mode registers
against the programmed latencies, power-down entry after a column command, tCKE, the
read-to-write turnaround derived from the latencies, and auto-precharge with tRAS lockout.

Time is in DRAM clocks (nCK): core cycle c, phase p is clock 4c + p. The model is fed one
decoded DFI phase at a time by the PHY model (fl_dfi_phy) or directly by unit tests; it knows
nothing about cocotb. A rule violation raises Ddr4Violation (and is kept in .violations) with
a message naming the command, the rule, the parameter and the clocks seen."""

import collections

from . import fl_regmap as rm
from .fl_secded import FlSecded

BL_HALF = 4
# JEDEC DDR4 SDRAM standard, "Refresh Command": at most 8 REF postponed and at most 8 pulled in
# (fixed 1x refresh rate).
REF_POSTPONE_MAX = 8
REF_PULL_IN_MAX = 8
# JESD79-4, "Fine Granularity Refresh Mode": MR3 A[8:6] selects the fixed 1x, 2x or 4x refresh
# rate (000, 001, 010) or the on-the-fly 1x/2x and 1x/4x modes (101, 110); 011, 100 and 111 are
# reserved. In 2x (4x) mode the refresh interval is tREFI2 = tREFI/2 (tREFI4 = tREFI/4), a REF
# takes tRFC2 (tRFC4), and the postponement and pull-in limits are 16 (32) REF commands. The
# rate may change (MRS to MR3) only after an even number of REF2 (a multiple of four REF4)
# since the last change ("Changing Refresh Rate").
MR3_FGR_SHIFT = 6
FGR_FIXED = {0: 0, 1: 1, 2: 2}
FGR_OTF = (5, 6)
FGR_TRFC = {0: "RFC", 1: "RFC2", 2: "RFC4"}
FGR_TRFC_NAME = {0: "tRFC", 1: "tRFC2", 2: "tRFC4"}
# JEDEC DDR4 SDRAM standard, "ODT Latency and Posted ODT" (table ODT Latency, 1 nCK preamble):
# ODT stays high at least ODTH8 clocks once registered high or from a WR registered with it;
# RTT_NOM follows the ODT pin DODTLon = DODTLoff = WL - 2 clocks later.
ODTH8 = 6
ODT_LAT_OFFSET = 2
# Mode register fields (JEDEC DDR4 SDRAM standard, "Mode Register" MR0, MR5, MR6).
MR0_DLL_RESET_BIT = 8
MR5_DM_ENABLE_BIT = 10
MR6_CCD_L_SHIFT = 10
MR6_CCD_L_MIN = 4
MR6_CCD_L_MAX = 8

# Command names.
ACT, RD, WR, PRE, PREA, REF, MRS, ZQCS, ZQCL, SRE, SRX, PDE, PDX, NOP = (
    "ACT", "RD", "WR", "PRE", "PREA", "REF", "MRS", "ZQCS", "ZQCL", "SRE", "SRX", "PDE", "PDX",
    "NOP")
COL_CMDS = (RD, WR)
RANK_CMDS = (PREA, REF, MRS, ZQCS, ZQCL, SRE, SRX, PDE, PDX)

# Rank states.
S_RESET, S_CKE_LOW, S_ACTIVE = "reset", "cke-low", "active"
S_PD, S_SR = "power-down", "self-refresh"


class Ddr4Violation(Exception):
    pass


def clk_str(t):
    return f"nCK {t} (cycle {t >> 2} p{t & 3})"


class Bank:
    __slots__ = ("row", "t_act", "t_pre", "pre_kind", "t_rd", "t_wr", "last_row",
                 "closed_by_pre", "accessed")

    def __init__(self):
        self.row = None          # open row or None
        self.t_act = None
        self.t_pre = None        # clock of the last precharge (explicit, PREA or internal)
        self.pre_kind = None
        self.t_rd = None
        self.t_wr = None
        self.last_row = None
        self.closed_by_pre = False
        self.accessed = False


class Rank:
    def __init__(self, nbank, nbg):
        self.state = S_RESET
        self.banks = [Bank() for _ in range(nbank)]
        self.t = {}                          # last clock of each rank-level / any command
        self.t_act_g = [None] * nbg
        self.t_rd_g = [None] * nbg
        self.t_wr_g = [None] * nbg
        self.acts = collections.deque(maxlen=4)
        self.mr = {}
        self.t_cke_high = None
        # Refresh accounting (JEDEC DDR4 SDRAM standard, "Refresh Command" and "Self-Refresh
        # Operation"): one REF falls due per tREFI of time outside self-refresh, counted from
        # the end of initialization; in self-refresh the number of postponed or pulled-in REF
        # does not change, so the count is frozen at SRE and resumes at SRX (it does not
        # restart there). ref_awake is the awake time before t_awake_start (None in
        # self-refresh); ref_count the credited REFs (a REF pulled in beyond REF_PULL_IN_MAX
        # is not credited).
        self.t_ref0 = None                   # end of initialization
        self.t_awake_start = None
        self.ref_awake = 0
        self.ref_count = 0
        self.ref_deadline = None
        self.refi_used = None
        self.refs_since_srx = None           # None: no SRX yet
        self.tm_sre = None                   # timing set in force at the last SRE
        self.first_cmd_after_cke = True
        self.t_zqcl_init = None              # power-up ZQCL (tZQinit)
        self.t_dll_reset = None              # MRS to MR0 with DLL reset (tDLLK)
        self.clk_stopped = False
        self.t_clk_stop = None
        self.t_clk_start = None
        self.ap_wr = False                   # last WR of the rank had auto-precharge
        # Fine granularity refresh (MR3 A[8:6]): 0 = 1x, 1 = 2x, 2 = 4x; fgr_used is the mode
        # the refresh accounting runs in; refs_since_fgr counts REF since the last rate change.
        self.fgr = 0
        self.fgr_used = 0
        self.fgr_at_ref = 0                  # mode of the last REF (its tRFC)
        self.refs_since_fgr = 0


class Ddr4Device:
    def __init__(self, cfg, timing=None, log=None):
        self.cfg = cfg
        self.log = log
        self.nbg = 1 << cfg.BG_W
        self.nba = 1 << cfg.BA_W
        self.nbank = self.nbg * self.nba
        self.secded = FlSecded(cfg.DQ_W)
        self.lane_w = cfg.DFI_LANE_W
        self.lane_bytes = cfg.LANE_BYTES
        self.lane_mask = (1 << self.lane_w) - 1
        self.dq_mask = (1 << cfg.DQ_W) - 1
        self.mask_expand = []
        for m in range(1 << self.lane_bytes):
            v = 0
            for b in range(self.lane_bytes):
                if m >> b & 1:
                    v |= 0xFF << (8 * b)
            self.mask_expand.append(v)
        self.timing = dict(timing) if timing else rm.timing_reset(cfg.DEVICE_X16)
        self.init_seq = []
        self.ref_en = True
        self.postpone = 8
        self.ecc_en = True
        self.ecc_check = False       # compare written check bits with the SECDED model
        self.check_pre_before_rank_cmd = True
        self.check_odt = True
        self.check_mr = True         # mode registers against the programmed latencies
        nr = cfg.NUM_RANKS
        full = (1 << nr) - 1
        # ODT map register (ODT_MAP): ranks whose ODT is on for a write / read to rank r.
        self.odt_wr_map = [full] * nr
        self.odt_rd_map = [full & ~(1 << r) for r in range(nr)]
        self.raise_on_violation = True
        self.max_violations = 20
        self.violations = []
        self.listeners = []          # callables(event dict) for coverage and race tracking
        self.storage = {}
        self.stats = collections.Counter()
        self.history = collections.deque(maxlen=16)
        self.transient_flips = {}    # (key, beat) -> [flip mask, remaining reads]
        self.freq_changes = []       # (clock, dfi_frequency index) of each frequency change
        self._pc = []
        self.reset_all()

    # ------------------------------------------------------------------ configuration
    def configure(self, timing=None, init_seq=None, ref_en=None, postpone=None, ecc_en=None,
                  odt_wr_map=None, odt_rd_map=None):
        if odt_wr_map is not None:
            self.odt_wr_map = list(odt_wr_map)
        if odt_rd_map is not None:
            self.odt_rd_map = list(odt_rd_map)
        if timing is not None:
            self.timing = dict(timing)
        if init_seq is not None:
            self.init_seq = list(init_seq)
        if ref_en is not None:
            self.ref_en = ref_en
        if postpone is not None:
            self.postpone = min(postpone, REF_POSTPONE_MAX)
        if ecc_en is not None:
            self.ecc_en = ecc_en

    def reset_all(self):
        """System reset (and DRAM RESET_n low): state and contents are lost."""
        self.ranks = [Rank(self.nbank, self.nbg) for _ in range(self.cfg.NUM_RANKS)]
        self.storage = {}
        self.reset_n = 0
        self.cke = [0] * self.cfg.NUM_RANKS
        self.t_last_rd = None        # (clock, rank, bg)
        self.t_last_wr = None
        self.rd_jobs = collections.deque()    # expected rddata_en: [start clock, job, k]
        self.wr_jobs = collections.deque()    # expected wrdata_en
        self.odt_windows = [collections.deque() for _ in range(self.cfg.NUM_RANKS)]
        self.odt_prev = [0] * self.cfg.NUM_RANKS
        self.t_odt_rise = [None] * self.cfg.NUM_RANKS
        self.pending_wr = []                  # WR jobs whose data has not arrived yet
        self.init_step = 0
        self.init_sub = 0
        self.init_t_prev = None
        self.init_wait = 0
        self.init_tail = 0
        self.init_done = False
        self.init_end_clock = None
        self.init_active = False
        self.wr_seq = 0

    def start_init(self):
        """Arm the initialization checker for the programmed sequence (after system reset)."""
        self.init_active = True
        self.init_step = 0
        self.init_sub = 0
        self.init_t_prev = None
        self.init_wait = 0
        self.init_tail = 0
        self.init_done = False
        # Refresh deadlines run from the end of the (new) initialization only.
        for rk in self.ranks:
            rk.t_ref0 = None
            rk.t_awake_start = None
            rk.ref_awake = 0
            rk.ref_count = 0
            rk.ref_deadline = None
        if self.init_seq:
            self._init_skip()

    # ------------------------------------------------------------------ reporting
    def violation(self, msg):
        self.violations.append(msg)
        if self.log:
            self.log.error("DDR4 model: %s", msg)
        if self.raise_on_violation and len(self.violations) <= self.max_violations:
            raise Ddr4Violation(msg)

    def _emit(self, ev):
        for f in self.listeners:
            f(ev)

    def _min(self, tb, ta, need, rule, param, desc, adesc):
        if ta is None:
            return
        if tb - ta < need:
            self.violation(f"{desc} at {clk_str(tb)} violates {rule} {param} = {need}: "
                           f"{adesc} at {clk_str(ta)}, distance {tb - ta}")

    # ------------------------------------------------------------------ storage
    def line_key(self, rank, bg, ba, row, col):
        return (rank, bg, ba, row, col >> 3)

    def default_beat(self):
        return self.secded.encode(0) << self.cfg.DQ_W

    def read_line(self, key):
        line = self.storage.get(key)
        if line is None:
            return [self.default_beat()] * 8
        return list(line)

    def write_beat(self, key, beat, value, mask):
        line = self.storage.get(key)
        if line is None:
            line = [self.default_beat()] * 8
            self.storage[key] = line
        keep = self.mask_expand[mask]
        line[beat] = (line[beat] & keep) | (value & ~keep & self.lane_mask)

    def peek_beat(self, rank, bg, ba, row, col_beat):
        """(data, ecc) stored at one beat; col_beat = column of the beat."""
        v = self.read_line((rank, bg, ba, row, col_beat >> 3))[col_beat & 7]
        return v & self.dq_mask, v >> self.cfg.DQ_W

    def poke_beat(self, rank, bg, ba, row, col_beat, data, ecc=None):
        if ecc is None:
            ecc = self.secded.encode(data)
        key = (rank, bg, ba, row, col_beat >> 3)
        self.write_beat(key, col_beat & 7, (ecc << self.cfg.DQ_W) | data, 0)

    def flip_stored(self, rank, bg, ba, row, col_beat, flip):
        """Persistent bit flips (lane bit positions: DQ at 0.., ECC lane at DQ_W..)."""
        key = (rank, bg, ba, row, col_beat >> 3)
        line = self.storage.get(key)
        if line is None:
            line = [self.default_beat()] * 8
            self.storage[key] = line
        line[col_beat & 7] ^= flip & self.lane_mask

    def flip_next_read(self, rank, bg, ba, row, col_beat, flip, count=1):
        """Transient flips on the next `count` reads of one beat (stored data unchanged)."""
        self.transient_flips[((rank, bg, ba, row, col_beat >> 3), col_beat & 7)] = [flip, count]

    # ------------------------------------------------------------------ phase input
    def phase(self, t, reset_n, cke, cs_n, act_n, addr, bg, ba, odt):
        """One DRAM clock of the command group. cke, cs_n, odt are per-rank bit vectors."""
        if reset_n != self.reset_n:
            if not reset_n:
                self.reset_all()
                if self.init_active:
                    self.start_init()
                return []
            self.reset_n = 1
            self._init_event(t, "RESET_HIGH", None)
        if not self.reset_n:
            if (~cs_n) & ((1 << self.cfg.NUM_RANKS) - 1):
                self.violation(f"command (cs_n={cs_n:b}) at {clk_str(t)} while DRAM RESET_n is low")
            return []
        self._pc = []
        nr = self.cfg.NUM_RANKS
        for r in range(nr):
            ck = (cke >> r) & 1
            sel = not ((cs_n >> r) & 1)
            cmd = self._decode(act_n, addr) if sel else None
            if ck != self.cke[r]:
                self._cke_edge(t, r, ck, cmd)
                self.cke[r] = ck
            elif sel:
                self._command(t, r, cmd, bg, ba, addr)
        self._check_odt(t, odt)
        return self._pc

    def _decode(self, act_n, a):
        if not act_n:
            return ACT
        ras, cas, we = (a >> 16) & 1, (a >> 15) & 1, (a >> 14) & 1
        if ras and not cas:
            return WR if not we else RD
        if not ras and cas and not we:
            return PREA if (a >> 10) & 1 else PRE
        if not ras and not cas and we:
            return REF
        if not ras and not cas and not we:
            return MRS
        if ras and cas and not we:
            return ZQCL if (a >> 10) & 1 else ZQCS
        if ras and cas and we:
            return NOP
        return f"RFU(ras={ras},cas={cas},we={we})"

    # ------------------------------------------------------------------ CKE
    def _cke_edge(self, t, r, ck, cmd):
        rk = self.ranks[r]
        if cmd not in (None, NOP, REF):
            self.violation(f"rank {r}: CKE {'rise' if ck else 'fall'} at {clk_str(t)} together "
                           f"with {cmd}: CKE changes only with SRE, SRX, PDE, PDX or at init")
            return
        if not ck:
            if cmd == REF:
                if rk.state != S_ACTIVE:
                    self.violation(f"rank {r}: SRE at {clk_str(t)} in state {rk.state}")
                    return
                self._rank_cmd_checks(t, r, SRE)
                self._low_power_entry_checks(t, r, SRE)
                # JEDEC DDR4 SDRAM standard, "Self-Refresh Operation": upon exit from
                # self-refresh the device needs at least one extra REF before it is put back
                # into self-refresh.
                if rk.refs_since_srx == 0:
                    self.violation(f"rank {r}: SRE at {clk_str(t)} with no REF since the SRX at "
                                   f"{clk_str(rk.t[SRX])}: one extra REF is required after a "
                                   f"self-refresh exit before the next entry")
                self._refresh_freeze(t, rk)
                rk.state = S_SR
                rk.t[SRE] = t
                # The set in force at the SRE: a timing set applied at this SRE (the listeners
                # of _record switch self.timing) or a clock frequency change in self-refresh
                # takes effect after it.
                rk.tm_sre = dict(self.timing)
                self._record(t, r, SRE)
            else:
                if rk.state != S_ACTIVE:
                    self.violation(f"rank {r}: CKE fall (PDE) at {clk_str(t)} in state {rk.state}")
                    return
                self._rank_cmd_checks(t, r, PDE)
                self._low_power_entry_checks(t, r, PDE)
                rk.state = S_PD
                rk.t[PDE] = t
                self._record(t, r, PDE)
            return
        if cmd == REF:
            self.violation(f"rank {r}: REF at {clk_str(t)} with CKE rising: REF needs CKE high "
                           f"on the previous and this clock")
            return
        if rk.state == S_CKE_LOW or rk.state == S_RESET:
            rk.state = S_ACTIVE
            rk.t_cke_high = t
            rk.first_cmd_after_cke = True
            self._init_event(t, "CKE_HIGH", r)
        elif rk.state == S_SR:
            # JESD79-4, "Self-Refresh Operation": the SRE needs the device idle with "all
            # timings from previous operations" satisfied (tMRD, tMOD, tRFC, tZQinit, tZQoper,
            # tZQCS), so those rules were checked at the SRE under the set in force there and
            # none measures a command before the SRE against the SRX: the SRX is bound by
            # tCKESR from the SRE and by tCKSRX from a clock restart only. tCKESR, the rank's
            # residency counted from the SRE, is taken from the set in force at the SRE (the
            # clock that runs from the SRE until tCKSRE, "Input Clock Frequency Change").
            tm_sre = rk.tm_sre or self.timing
            self._min(t, rk.t.get(SRE), tm_sre["CKESR"], "SRE -> SRX same rank",
                      "tCKESR", f"rank {r}: SRX", "SRE")
            self._clock_at_srx(t, r)
            rk.state = S_ACTIVE
            rk.t[SRX] = t
            rk.refs_since_srx = 0
            if rk.t_ref0 is not None:
                rk.t_awake_start = t
            self._update_deadline(rk)
            self._record(t, r, SRX)
        elif rk.state == S_PD:
            self._min(t, rk.t.get(PDE), self.timing["CKE"], "PDE -> PDX same rank", "tCKE",
                      f"rank {r}: PDX", "PDE")
            self._any_rules(t, r, PDX)
            rk.state = S_ACTIVE
            rk.t[PDX] = t
            self._record(t, r, PDX)
        else:
            self.violation(f"rank {r}: CKE rise at {clk_str(t)} in state {rk.state}")

    # ------------------------------------------------------------------ commands
    def _record(self, t, r, cmd, **kw):
        self.stats[cmd] += 1
        self._pc.append(cmd)
        ev = {"t": t, "rank": r, "cmd": cmd}
        ev.update(kw)
        self.history.append(ev)
        self._emit(ev)

    def _since_sre(self, rk, ta):
        """The clock ta of an earlier command of the rank, or None if it came before the
        rank's last SRE. JESD79-4, "Self-Refresh Operation": before the SRE "all timings from
        previous operations are satisfied (tMRD, tMOD, tRFC, tZQinit, tZQoper, tZQCS, etc.)",
        checked at the SRE under the timing set in force then ("Refresh Command": tRFC is the
        delay from a REF to the next valid command, here the SRE); after the SRX the device is
        bound by tXS and tXSDLL from the SRX, under the set in force at the SRX. So no rule
        measures a command before an SRE against a command after its SRX (the set applied at
        the SRE, or a new clock frequency, binds only what follows the SRX)."""
        t_sre = rk.t.get(SRE)
        if ta is None or (t_sre is not None and ta < t_sre):
            return None
        return ta

    def _any_rules(self, t, r, cmd):
        """Rules whose second command is any command to the rank."""
        rk = self.ranks[r]
        d = f"rank {r}: {cmd}"
        tm = self.timing
        since = self._since_sre
        self._min(t, since(rk, rk.t.get(REF)), self._trfc(rk), "REF -> any same rank",
                  FGR_TRFC_NAME[rk.fgr_at_ref], d, "REF")
        if cmd == MRS:
            self._min(t, since(rk, rk.t.get(MRS)), tm["MRD"], "MRS -> MRS same rank", "tMRD",
                      d, "MRS")
        else:
            self._min(t, since(rk, rk.t.get(MRS)), tm["MOD"], "MRS -> any other same rank",
                      "tMOD", d, "MRS")
        self._min(t, since(rk, rk.t.get(ZQCS)), tm["ZQCS"], "ZQCS -> any same rank", "tZQCS",
                  d, "ZQCS")
        self._min(t, since(rk, rk.t.get(ZQCL)), tm["ZQCL"], "ZQCL -> any same rank", "tZQCL",
                  d, "ZQCL")
        # JEDEC DDR4 SDRAM standard, "Power-up Initialization Sequence": after the power-up
        # ZQCL, tZQinit (and tDLLK) complete before the device is ready for normal operation.
        self._min(t, since(rk, rk.t_zqcl_init), tm["ZQINIT"], "power-up ZQCL -> any same rank",
                  "tZQinit", d, "power-up ZQCL")
        # JEDEC DDR4 SDRAM standard, "Self-Refresh Operation" and the CKE truth table notes:
        # commands requiring a locked DLL (reads and synchronous ODT, which every write of
        # this controller carries: the ODT map turns the written rank's ODT on) wait tXSDLL
        # after SRX; every other command waits tXS.
        if cmd in COL_CMDS:
            self._min(t, rk.t.get(SRX), tm["XSDLL"], f"SRX -> {cmd} same rank", "tXSDLL", d,
                      "SRX")
        else:
            self._min(t, rk.t.get(SRX), tm["XS"], "SRX -> any but RD/WR same rank", "tXS", d,
                      "SRX")
        if cmd != PDE:
            # PDE is CKE falling with a deselect, not a command: tCKE applies there instead.
            self._min(t, since(rk, rk.t.get(PDX)), tm["XP"], "PDX -> any same rank", "tXP", d,
                      "PDX")
        if rk.first_cmd_after_cke and rk.t_cke_high is not None:
            rk.first_cmd_after_cke = False
            self._min(t, rk.t_cke_high, tm["XPR"], "CKE high -> first command same rank",
                      "tXPR", d, "CKE rise")

    def _rank_cmd_checks(self, t, r, cmd):
        """State and timing checks of a rank-level command (all banks closed)."""
        rk = self.ranks[r]
        if cmd == REF:
            self._min(t, self._since_sre(rk, rk.t.get(PREA)), self.timing["RP"],
                      "PREA -> REF same rank", "tRP", f"rank {r}: REF", "PREA")
        if cmd in (REF, MRS, ZQCS, ZQCL, SRE, PDE):
            open_banks = [b for b, bk in enumerate(rk.banks) if bk.row is not None]
            if open_banks:
                self.violation(f"rank {r}: {cmd} at {clk_str(t)} with open banks "
                               f"{self._bank_names(open_banks)}: needs every bank closed")
            if self.check_pre_before_rank_cmd and cmd != PDE:
                for b, bk in enumerate(rk.banks):
                    if bk.t_pre is not None and t - bk.t_pre < self.timing["RP"]:
                        self.violation(
                            f"rank {r}: {cmd} at {clk_str(t)} before bank "
                            f"{self._bank_names([b])} finished precharging: {bk.pre_kind} at "
                            f"{clk_str(bk.t_pre)}, distance {t - bk.t_pre}, tRP = "
                            f"{self.timing['RP']} (PRE -> {cmd}: a bank is closed once its "
                            f"precharge completes; DDR4 device rule, not a row of the table)")
                        break
        self._any_rules(t, r, cmd)

    def _low_power_entry_checks(self, t, r, cmd):
        """JEDEC DDR4 SDRAM standard, "Power-Down Modes" (power-down entry timing; the
        self-refresh entry also needs no data burst in progress, "Self-Refresh Operation"):
        CKE falls no earlier than RL + BL/2 + 1 after a RD (tRDPDEN), WL + BL/2 + tWR after a
        WR (tWRPDEN), WL + BL/2 + WR + 1 after a WRA (tWRAPDEN); CKE stays high tCKE after a
        power-down exit before the next entry."""
        rk = self.ranks[r]
        tm = self.timing
        d = f"rank {r}: {cmd}"
        since = self._since_sre      # bursts before an SRE ended before it (see _since_sre)
        self._min(t, since(rk, rk.t.get(RD)), tm["CL"] + BL_HALF + 1, f"RD -> {cmd} same rank",
                  "tRDPDEN = RL + BL/2 + 1", d, "RD")
        wr_need = tm["CWL"] + BL_HALF + tm["WR"] + (1 if rk.ap_wr else 0)
        self._min(t, since(rk, rk.t.get(WR)), wr_need, f"WR -> {cmd} same rank",
                  "tWRAPDEN = WL + BL/2 + WR + 1" if rk.ap_wr else "tWRPDEN = WL + BL/2 + tWR",
                  d, "WRA" if rk.ap_wr else "WR")
        self._min(t, since(rk, rk.t.get(PDX)), tm["CKE"], f"PDX -> {cmd} same rank", "tCKE", d,
                  "PDX")

    def clock_stop(self, t, r, stopped):
        """The PHY stops (dfi_dram_clk_disable high) or restarts the DRAM clock of rank r at
        clock t. JEDEC DDR4 SDRAM standard, "Self-Refresh Operation" and "Input Clock
        Frequency Change": the clock may stop only in self-refresh once tCKSRE after SRE has
        passed, and must run tCKSRX before SRX; in power-down it keeps running."""
        rk = self.ranks[r]
        if stopped == rk.clk_stopped:
            return
        rk.clk_stopped = stopped
        if stopped:
            rk.t_clk_stop = t
            if rk.state != S_SR:
                self.violation(f"rank {r}: DRAM clock stopped at {clk_str(t)} while the rank is "
                               f"{rk.state} (only in self-refresh)")
                return
            # tCKSRE runs on the clock of the SRE, so under the set in force at the SRE (a set
            # applied there, or the new frequency's set, binds only after it).
            tm_sre = rk.tm_sre or self.timing
            self._min(t, rk.t.get(SRE), tm_sre["CKSRE"], "SRE -> clock stop same rank",
                      "tCKSRE", f"rank {r}: clock stop", "SRE")
        else:
            rk.t_clk_start = t

    def freq_change(self, t, timing, index=None):
        """The PHY changed the DRAM clock frequency at clock t (DFI specification, "Frequency
        Change Protocol": between dfi_init_complete falling and rising again): from here on
        every rule uses the new speed bin's timing set. JESD79-4, "Input Clock Frequency
        Change": the input clock frequency changes only while the device is in self-refresh,
        so every rank must be in self-refresh (with CKE low). The mode registers keep their
        values: the column commands after the change are checked against the new set's CL,
        CWL, tWR and tCCD_L (mode register rule), so the MRS of the new set must come first.
        The refresh count is kept (self-refresh freezes it); the elapsed part of the interval
        is rescaled to the new tREFI at the exit."""
        bad = [(r, rk.state) for r, rk in enumerate(self.ranks) if rk.state != S_SR]
        if bad:
            self.violation(f"DRAM clock frequency changed at {clk_str(t)} with "
                           f"{', '.join(f'rank {r} {st}' for r, st in bad)}: the clock frequency "
                           f"changes only in self-refresh (JESD79-4, Input Clock Frequency "
                           f"Change)")
        self.timing = dict(timing)
        self.freq_changes.append((t, index))
        self._emit({"t": t, "cmd": "FREQ", "rank": None, "index": index})

    def _clock_at_srx(self, t, r):
        rk = self.ranks[r]
        if rk.clk_stopped:
            self.violation(f"rank {r}: SRX at {clk_str(t)} with the DRAM clock stopped (since "
                           f"{clk_str(rk.t_clk_stop)}): the clock runs tCKSRX before SRX")
        elif (rk.t_clk_start is not None and rk.t.get(SRE) is not None
              and rk.t_clk_start > rk.t[SRE]):
            self._min(t, rk.t_clk_start, self.timing["CKSRX"], "clock restart -> SRX same rank",
                      "tCKSRX", f"rank {r}: SRX", "clock restart")

    def _mr_check(self, t, r, what, only=None):
        """Mode registers against the programmed timing set (JEDEC DDR4 SDRAM standard, "Mode
        Register": MR0 CAS latency and write recovery, MR2 CAS write latency, MR6 tCCD_L,
        whose largest code is 8 nCK: a longer programmed tCCD_L needs MR6 at 8). Checked at
        each MRS to MR0, MR2, MR6 and at every column command."""
        rk = self.ranks[r]
        tm = self.timing
        bad = []
        if only in (None, 0) and 0 in rk.mr:
            cl = rm.mr0_decode_cl(rk.mr[0])
            wr = rm.mr0_decode_wr(rk.mr[0])
            if cl != tm["CL"]:
                bad.append(f"MR0 CL {cl} != programmed CL {tm['CL']}")
            if wr != tm["WR"]:
                bad.append(f"MR0 WR {wr} != programmed tWR {tm['WR']}")
        if only in (None, 2) and 2 in rk.mr:
            cwl = rm.mr2_decode_cwl(rk.mr[2])
            if cwl != tm["CWL"]:
                bad.append(f"MR2 CWL {cwl} != programmed CWL {tm['CWL']}")
        if only in (None, 6) and 6 in rk.mr:
            ccd = MR6_CCD_L_MIN + ((rk.mr[6] >> MR6_CCD_L_SHIFT) & 7)
            want = max(MR6_CCD_L_MIN, min(tm["CCD_L"], MR6_CCD_L_MAX))
            if ccd != want:
                bad.append(f"MR6 tCCD_L {ccd} != programmed tCCD_L {tm['CCD_L']} (MR6 code "
                           f"for it: {want})")
        if only is None:
            missing = [m for m in (0, 2, 6) if m not in rk.mr]
            if missing:
                bad.append(f"MR{', MR'.join(str(m) for m in missing)} never written")
        if bad:
            self.violation(f"{what}: mode registers disagree with the programmed timing set: "
                           f"{'; '.join(bad)}")

    def _bank_names(self, banks):
        return ", ".join(f"bg{b // self.nba} ba{b % self.nba}" for b in banks)

    def _command(self, t, r, cmd, bg, ba, a):
        rk = self.ranks[r]
        if rk.state in (S_PD, S_SR):
            self.violation(f"rank {r}: {cmd} at {clk_str(t)} while the rank is in {rk.state}")
            return
        if rk.state != S_ACTIVE:
            self.violation(f"rank {r}: {cmd} at {clk_str(t)} before CKE was raised ({rk.state})")
            return
        if cmd == NOP:
            return
        if cmd.startswith("RFU"):
            self.violation(f"rank {r}: reserved command encoding {cmd} at {clk_str(t)}")
            return
        in_init = self.init_active and not self.init_done
        if in_init:
            self._init_event(t, cmd, r, bg=bg, ba=ba, addr=a)
        b = bg * self.nba + ba
        if cmd == ACT:
            self._act(t, r, b, bg, ba, a)
        elif cmd in COL_CMDS:
            self._col(t, r, b, bg, ba, a, cmd)
        elif cmd == PRE:
            self._pre(t, r, b, explicit=True)
        elif cmd == PREA:
            self._rank_cmd_checks(t, r, PREA)
            for bb in range(self.nbank):
                self._pre_checks(t, r, bb, "PREA")
            for bk in rk.banks:
                if bk.row is not None:
                    bk.row = None
                    bk.closed_by_pre = False
                bk.t_pre = t
                bk.pre_kind = "PREA"
            rk.t[PREA] = t
            self._record(t, r, PREA)
        elif cmd == REF:
            self._rank_cmd_checks(t, r, REF)
            late = None
            if rk.t_ref0 is not None:
                late = self._ref_due(rk, t) - rk.ref_count
                # JEDEC DDR4 SDRAM standard, "Refresh Command": a REF pulled in beyond the
                # eighth does not reduce the number of REF needed later.
                if late <= -(REF_PULL_IN_MAX << rk.fgr_used):
                    self.stats["ref_not_credited"] += 1
                else:
                    rk.ref_count += 1
            else:
                rk.ref_count += 1
            if rk.refs_since_srx is not None:
                rk.refs_since_srx += 1
            rk.refs_since_fgr += 1
            rk.fgr_at_ref = rk.fgr
            rk.t[REF] = t
            self._update_deadline(rk)
            self._record(t, r, REF, postponed=late)
        elif cmd == MRS:
            self._rank_cmd_checks(t, r, MRS)
            mr = (bg << self.cfg.BA_W) | ba
            rk.mr[mr] = a
            rk.t[MRS] = t
            if mr == 0 and (a >> MR0_DLL_RESET_BIT) & 1:
                rk.t_dll_reset = t
            if mr == 3:
                self._mr3_fgr(t, r, a)
            if self.check_mr and mr in (0, 2, 6):
                self._mr_check(t, r, f"rank {r}: MRS MR{mr} = {a:#x} at {clk_str(t)}", only=mr)
            self._record(t, r, MRS, mr=mr, value=a)
        elif cmd in (ZQCS, ZQCL):
            self._rank_cmd_checks(t, r, cmd)
            rk.t[cmd] = t
            if cmd == ZQCL and in_init:
                rk.t_zqcl_init = t
            self._record(t, r, cmd)
        else:
            self.violation(f"rank {r}: unexpected {cmd} at {clk_str(t)}")

    def _act(self, t, r, b, bg, ba, a):
        rk = self.ranks[r]
        bk = rk.banks[b]
        tm = self.timing
        d = f"rank {r} bg{bg} ba{ba}: ACT"
        if bk.row is not None:
            self.violation(f"{d} at {clk_str(t)} to an open bank (row {bk.row:#x}): ACT only to "
                           f"a closed bank")
        row = a & ((1 << self.cfg.ROW_W) - 1)
        if a >> self.cfg.ROW_W:
            self.violation(f"{d} at {clk_str(t)}: row address {a:#x} wider than ROW_W")
        self._min(t, bk.t_act, tm["RC"], "ACT -> ACT same bank", "tRC", d, "ACT")
        self._min(t, bk.t_pre, tm["RP"], f"{bk.pre_kind or 'PRE'} -> ACT same bank", "tRP", d,
                  bk.pre_kind or "PRE")
        self._min(t, rk.t_act_g[bg], tm["RRD_L"], "ACT -> ACT same rank, same group", "tRRD_L",
                  d, "ACT")
        for g in range(self.nbg):
            if g != bg:
                self._min(t, rk.t_act_g[g], tm["RRD_S"], "ACT -> ACT same rank, other group",
                          "tRRD_S", d, f"ACT (bg{g})")
        if len(rk.acts) == 4:
            self._min(t, rk.acts[0], tm["FAW"], "any 4 ACT -> 5th ACT same rank", "tFAW", d,
                      "first of the four ACTs")
        self._any_rules(t, r, ACT)
        kind = "conflict" if (bk.closed_by_pre and bk.last_row is not None
                              and bk.last_row != row) else "miss"
        bk.row = row
        bk.last_row = row
        bk.t_act = t
        bk.accessed = False
        bk.closed_by_pre = False
        rk.t_act_g[bg] = t
        rk.acts.append(t)
        rk.t[ACT] = t
        self._record(t, r, ACT, bg=bg, ba=ba, row=row, kind=kind)

    def _col(self, t, r, b, bg, ba, a, cmd):
        rk = self.ranks[r]
        bk = rk.banks[b]
        tm = self.timing
        ap = (a >> 10) & 1
        d = f"rank {r} bg{bg} ba{ba}: {cmd}{'A' if ap else ''}"
        if bk.row is None:
            self.violation(f"{d} at {clk_str(t)} to a closed bank: RD/WR only to an open bank")
            return
        col = a & 0x3FF
        if col & 7:
            self.violation(f"{d} at {clk_str(t)}: column {col:#x} has A2..A0 set (BL8 bursts are "
                           f"line aligned)")
        if not (a >> 12) & 1:
            self.violation(f"{d} at {clk_str(t)}: A12 (BC_n) low, burst chop is not used")
        self._min(t, bk.t_act, tm["RCD"], f"ACT -> {cmd} same bank", "tRCD", d, "ACT")
        # JEDEC DDR4 SDRAM standard, "Power-up Initialization Sequence" and "DLL-off Mode /
        # DLL on/off switching": a RD or WR waits tDLLK after an MRS to MR0 with DLL reset. A
        # DLL reset before an SRE is superseded by the exit's own ("Self-Refresh Operation":
        # the DLL is disabled at the entry and enabled, with a DLL reset, at the exit), whose
        # lock time is tXSDLL from the SRX.
        self._min(t, self._since_sre(rk, rk.t_dll_reset), tm["DLLK"],
                  f"MR0 DLL reset -> {cmd} same rank", "tDLLK", d, "MRS MR0 with DLL reset")
        if self.check_mr:
            self._mr_check(t, r, f"{d} at {clk_str(t)}")
        ccd_l, ccd_s = tm["CCD_L"], tm["CCD_S"]
        rtrs = BL_HALF + tm["RTRS"]
        if cmd == RD:
            self._min(t, rk.t_rd_g[bg], ccd_l, "RD -> RD same rank, same group", "tCCD_L", d, "RD")
            for g in range(self.nbg):
                if g != bg:
                    self._min(t, rk.t_rd_g[g], ccd_s, "RD -> RD same rank, other group", "tCCD_S",
                              d, f"RD (bg{g})")
            wtr = tm["CWL"] + BL_HALF
            self._min(t, rk.t_wr_g[bg], wtr + tm["WTR_L"], "WR -> RD same rank, same group",
                      "CWL + BL/2 + tWTR_L", d, "WR")
            for g in range(self.nbg):
                if g != bg:
                    self._min(t, rk.t_wr_g[g], wtr + tm["WTR_S"],
                              "WR -> RD same rank, other group", "CWL + BL/2 + tWTR_S", d,
                              f"WR (bg{g})")
            for r2, rk2 in enumerate(self.ranks):
                if r2 != r:
                    self._min(t, rk2.t.get(RD), rtrs, "RD -> RD other rank", "BL/2 + tRTRS", d,
                              f"RD (rank {r2})")
                    self._min(t, rk2.t.get(WR),
                              max(ccd_s, tm["CWL"] + BL_HALF + tm["RTRS"] - tm["CL"]),
                              "WR -> RD other rank", "max(tCCD_S, CWL + BL/2 + tRTRS - CL)", d,
                              f"WR (rank {r2})")
        else:
            self._min(t, rk.t_wr_g[bg], ccd_l, "WR -> WR same rank, same group", "tCCD_L", d, "WR")
            for g in range(self.nbg):
                if g != bg:
                    self._min(t, rk.t_wr_g[g], ccd_s, "WR -> WR same rank, other group", "tCCD_S",
                              d, f"WR (bg{g})")
            # JEDEC DDR4 SDRAM standard, "Read Operation" (READ to WRITE): the WR follows the
            # RD by at least RL + BL/2 - WL + 2 nCK (1 nCK preamble), derived from CL and CWL
            # (AL cancels), whatever the programmed tRTW says.
            rtw = tm["CL"] + BL_HALF - tm["CWL"] + 2
            for r2, rk2 in enumerate(self.ranks):
                self._min(t, rk2.t.get(RD), rtw, "RD -> WR any rank", "tRTW = RL + BL/2 - WL + 2",
                          d, f"RD (rank {r2})")
                if r2 != r:
                    self._min(t, rk2.t.get(WR), rtrs, "WR -> WR other rank", "BL/2 + tRTRS", d,
                              f"WR (rank {r2})")
        self._any_rules(t, r, cmd)
        hit = bk.accessed
        bk.accessed = True
        if cmd == RD:
            bk.t_rd = t
            rk.t_rd_g[bg] = t
        else:
            bk.t_wr = t
            rk.t_wr_g[bg] = t
        rk.t[cmd] = t
        key = (r, bg, ba, bk.row, col >> 3)
        prev_dir = self.t_last_rd if cmd == WR else self.t_last_wr
        self._record(t, r, cmd, bg=bg, ba=ba, row=bk.row, col=col, ap=ap, hit=hit, key=key)
        if cmd == RD:
            self.t_last_rd = (t, r, bg)
            self._start_read(t, key)
        else:
            self.t_last_wr = (t, r, bg)
            self._start_write(t, r, key)
        if cmd == WR:
            rk.ap_wr = bool(ap)
        if ap:
            # JEDEC DDR4 SDRAM standard, "Auto-Precharge Operation": the internal precharge
            # starts tRTP after a RDA, write recovery (WL + BL/2 + WR) after a WRA, but not
            # before tRAS after the ACT (tRAS lockout); the next ACT to the bank waits tRP
            # from there.
            t_rec = t + (tm["RTP"] if cmd == RD else tm["CWL"] + BL_HALF + tm["WR"])
            t_ipre = max(t_rec, bk.t_act + tm["RAS"])
            self._pre_checks(t_ipre, r, b, f"{cmd}A internal PRE")
            bk.row = None
            bk.closed_by_pre = False
            bk.t_pre = t_ipre
            bk.pre_kind = f"{cmd}A internal PRE"
        del prev_dir

    def _pre_checks(self, t, r, b, what):
        rk = self.ranks[r]
        bk = rk.banks[b]
        if bk.row is None and what == "PREA":
            return
        tm = self.timing
        d = f"rank {r} {self._bank_names([b])}: {what}"
        self._min(t, bk.t_act, tm["RAS"], "ACT -> PRE same bank", "tRAS", d, "ACT")
        self._min(t, bk.t_rd, tm["RTP"], "RD -> PRE same bank", "tRTP", d, "RD")
        self._min(t, bk.t_wr, tm["CWL"] + BL_HALF + tm["WR"], "WR -> PRE same bank",
                  "CWL + BL/2 + tWR", d, "WR")

    def _pre(self, t, r, b, explicit):
        rk = self.ranks[r]
        bk = rk.banks[b]
        if bk.row is None:
            # Precharge of an idle bank is a no-operation in DDR4.
            self._any_rules(t, r, PRE)
            self._record(t, r, PRE, bg=b // self.nba, ba=b % self.nba, idle=True)
            return
        self._pre_checks(t, r, b, "PRE")
        self._any_rules(t, r, PRE)
        bk.row = None
        bk.closed_by_pre = True
        bk.t_pre = t
        bk.pre_kind = "PRE"
        rk.t[PRE] = t
        self._record(t, r, PRE, bg=b // self.nba, ba=b % self.nba, idle=False)

    # ------------------------------------------------------------------ refresh deadline
    def _mr3_fgr(self, t, r, a):
        """MRS to MR3: the fine granularity refresh mode (JESD79-4, "Fine Granularity Refresh
        Mode"). The controller uses the fixed modes only (on-the-fly change is not supported:
        specification of the features built beside release 1.0, "DDR4 fine-granularity
        refresh")."""
        rk = self.ranks[r]
        code = (a >> MR3_FGR_SHIFT) & 7
        if code in FGR_OTF:
            self.violation(f"rank {r}: MRS MR3 = {a:#x} at {clk_str(t)} selects the on-the-fly "
                           f"refresh mode {code:03b} (MR3 A[8:6]); the controller issues fixed-"
                           f"rate REF only")
            return
        if code not in FGR_FIXED:
            self.violation(f"rank {r}: MRS MR3 = {a:#x} at {clk_str(t)}: MR3 A[8:6] = {code:03b} "
                           f"is reserved (fine granularity refresh mode)")
            return
        new = FGR_FIXED[code]
        if new == rk.fgr:
            return
        unit = 1 << rk.fgr
        if rk.refs_since_fgr % unit:
            self.violation(f"rank {r}: refresh rate changed from {1 << rk.fgr}x to {1 << new}x "
                           f"at {clk_str(t)} after {rk.refs_since_fgr} REF in {1 << rk.fgr}x "
                           f"mode: JESD79-4 \"Changing Refresh Rate\" needs a multiple of "
                           f"{unit} since the last change")
        rk.fgr = new
        rk.refs_since_fgr = 0
        self._refi_sync(rk, t)
        self._update_deadline(rk)

    def _trfc(self, rk):
        """Refresh cycle time of the last REF: tRFC, tRFC2 or tRFC4 by the mode it ran in."""
        name = FGR_TRFC[rk.fgr_at_ref]
        return self.timing.get(name, rm.T_FGR_RESET.get(name, 0))

    def _refi(self, rk):
        """Refresh interval in the mode of the accounting: tREFI >> mode (tREFI2, tREFI4)."""
        return self.timing["REFI"] >> rk.fgr

    def _postpone(self, rk):
        """Postponement limit in REF commands: the programmed limit (at most 8) << mode."""
        return self.postpone << rk.fgr

    def _refi_sync(self, rk, t=None):
        """A new tREFI (timing set applied, normally in self-refresh): keep the postponed
        count and rescale the part of the current interval already elapsed."""
        refi = self._refi(rk)
        if (rk.refi_used is None or rk.t_ref0 is None
                or (rk.refi_used == refi and rk.fgr_used == rk.fgr)):
            rk.refi_used = refi
            rk.fgr_used = rk.fgr
            return
        old = rk.refi_used
        if rk.t_awake_start is not None and t is not None:
            rk.ref_awake += t - rk.t_awake_start
            rk.t_awake_start = t
        debt = rk.ref_awake // old - rk.ref_count
        frac = (rk.ref_awake % old) * refi // old
        # A change of refresh rate (JESD79-4, "Fine Granularity Refresh Mode") converts the
        # REF owed or pulled in: one REF1 is two REF2 or four REF4; a part REF owed after a
        # change to a coarser rate is a whole one.
        sh = rk.fgr - rk.fgr_used
        if sh > 0:
            debt <<= sh
        elif sh < 0:
            debt = -((-debt) >> -sh) if debt < 0 else -(-debt >> -sh)
            frac = 0 if debt * refi + frac < 0 else frac
        rk.ref_awake = debt * refi + frac
        rk.ref_count = 0
        rk.refi_used = refi
        rk.fgr_used = rk.fgr

    def _awake(self, rk, t):
        a = rk.ref_awake
        if rk.t_awake_start is not None:
            a += t - rk.t_awake_start
        return a

    def _ref_due(self, rk, t):
        self._refi_sync(rk, t)
        return self._awake(rk, t) // self._refi(rk)

    def _refresh_freeze(self, t, rk):
        """SRE: the awake time so far is kept, the count stops (JEDEC DDR4 SDRAM standard,
        "Refresh Command": in self-refresh the number of postponed or pulled-in REF does not
        change)."""
        self._refi_sync(rk, t)
        if rk.t_awake_start is not None:
            rk.ref_awake += t - rk.t_awake_start
            rk.t_awake_start = None
        rk.ref_deadline = None

    def _update_deadline(self, rk):
        """Deadline: the clock at which floor(awake time / tREFI) - credited REF would exceed
        the postponement limit P (programmed, at most 8: before and after a self-refresh
        together, JEDEC DDR4 SDRAM standard, "Refresh Command")."""
        if not self.ref_en or rk.t_ref0 is None or rk.state == S_SR or rk.t_awake_start is None:
            rk.ref_deadline = None
            return
        self._refi_sync(rk)
        need = (rk.ref_count + self._postpone(rk) + 1) * self._refi(rk)
        rk.ref_deadline = rk.t_awake_start + need - rk.ref_awake

    def check_deadlines(self, t):
        """Refresh deadline: at clock t, credited REFs >= floor(awake time / tREFI) - P."""
        for r, rk in enumerate(self.ranks):
            if rk.ref_deadline is not None and t >= rk.ref_deadline:
                dl = rk.ref_deadline
                rk.ref_deadline = None
                refi = self._refi(rk)
                pp = self._postpone(rk)
                awake = self._awake(rk, dl)
                self.violation(
                    f"rank {r}: refresh deadline missed at {clk_str(dl)}: {rk.ref_count} REF "
                    f"credited for {awake} nCK outside self-refresh since the end of "
                    f"initialization at {clk_str(rk.t_ref0)} (self-refresh does not restart "
                    f"the count), floor(awake / tREFI) - P = {awake // refi - pp} "
                    f"(tREFI{'' if not rk.fgr else 1 << rk.fgr} = {refi}, P = {pp}, "
                    f"{1 << rk.fgr}x refresh)")

    def next_deadline(self):
        d = [rk.ref_deadline for rk in self.ranks if rk.ref_deadline is not None]
        return min(d) if d else None

    # ------------------------------------------------------------------ init sequence
    def _init_skip(self):
        """Advance over WAIT entries, note END."""
        while self.init_step < len(self.init_seq):
            e = self.init_seq[self.init_step]
            op = (e >> 28) & 0xF
            if op == rm.OP_WAIT:
                self.init_wait += e & 0xFFFFFF
                self.init_step += 1
                continue
            if op == rm.OP_END:
                self.init_step = len(self.init_seq)
            break
        if self.init_step >= len(self.init_seq) and not self.init_done:
            self._finish_init()

    def _finish_init(self):
        self.init_done = True
        t_end = (self.init_t_prev or 0) + max(self.init_wait, self.init_tail)
        self.init_end_clock = t_end
        for rk in self.ranks:
            rk.t_ref0 = t_end
            rk.t_awake_start = t_end
            rk.ref_awake = 0
            rk.ref_count = 0
            rk.refi_used = self._refi(rk)
            rk.fgr_used = rk.fgr
            rk.refs_since_fgr = 0
            self._update_deadline(rk)

    def _init_event(self, t, what, r, bg=0, ba=0, addr=0):
        if not self.init_active or self.init_done:
            return
        if self.init_step >= len(self.init_seq):
            return
        e = self.init_seq[self.init_step]
        op, arg, val = (e >> 28) & 0xF, (e >> 24) & 0xF, e & 0xFFFFFF
        ranks = list(range(self.cfg.NUM_RANKS))
        exp = {rm.OP_RESET_HIGH: "RESET_HIGH", rm.OP_CKE_HIGH: "CKE_HIGH", rm.OP_MRS: MRS,
               rm.OP_ZQCL: ZQCL}.get(op, f"op {op:#x}")
        step = f"init entry {self.init_step} ({exp})"
        if what != exp:
            self.violation(f"init sequence: {what} (rank {r}) at {clk_str(t)}, expected {step}")
            return
        if self.init_sub == 0 and self.init_t_prev is not None:
            if t - self.init_t_prev < self.init_wait:
                self.violation(f"init sequence: {step} at {clk_str(t)} only "
                               f"{t - self.init_t_prev} nCK after the previous step, programmed "
                               f"wait {self.init_wait}")
        if op == rm.OP_RESET_HIGH:
            self.init_t_prev, self.init_wait = t, val
            self.init_tail = 0
            self.init_step += 1
        elif op == rm.OP_CKE_HIGH:
            targets = [x for x in ranks if arg >> x & 1]
            if r not in targets:
                self.violation(f"init sequence: CKE of rank {r} raised at {clk_str(t)}, not in "
                               f"the mask {arg:#x} of {step}")
            self.init_sub += 1
            if self.init_sub >= len(targets):
                self.init_sub = 0
                self.init_t_prev, self.init_wait = t, val
                self.init_tail = 0
                self.init_step += 1
        elif op == rm.OP_MRS:
            exp_rank = ranks[self.init_sub]
            mr = (bg << self.cfg.BA_W) | ba
            if r != exp_rank or mr != arg or addr != (val & 0x3FFFF):
                self.violation(f"init sequence: MRS rank {r} MR{mr} value {addr:#x} at "
                               f"{clk_str(t)}, expected {step}: rank {exp_rank} MR{arg} value "
                               f"{val & 0x3FFFF:#x}")
            self.init_sub += 1
            if self.init_sub >= len(ranks):
                self.init_sub = 0
                self.init_t_prev, self.init_wait = t, 0
                self.init_tail = self.timing["MOD"]
                self.init_step += 1
        elif op == rm.OP_ZQCL:
            exp_rank = ranks[self.init_sub]
            if r != exp_rank:
                self.violation(f"init sequence: ZQCL to rank {r} at {clk_str(t)}, expected "
                               f"rank {exp_rank} ({step})")
            self.init_sub += 1
            if self.init_sub >= len(ranks):
                self.init_sub = 0
                self.init_t_prev, self.init_wait = t, 0
                self.init_tail = self.timing["ZQINIT"]
                self.init_step += 1
        self._init_skip()

    # ------------------------------------------------------------------ data: writes
    def _start_write(self, t, r, key):
        job = {"t": t, "key": key, "k": 0, "k_en": 0, "seq": self.wr_seq, "beats": [None] * 8}
        self.wr_seq += 1
        self.wr_jobs.append(job)
        self.pending_wr.append(job)
        # JEDEC DDR4 SDRAM standard, "Synchronous ODT Mode" / "ODT Latency and Posted ODT":
        # ODT is sampled like a command; a WR registered with ODT high keeps it high ODTH8
        # clocks, which puts RTT on (DODTLon = WL - 2 later) over the whole burst and its
        # preamble. Every rank of the write map of rank r (ODT_MAP) has its ODT high from the
        # WR's clock for ODTH8 clocks.
        for k in range(self.cfg.NUM_RANKS):
            if (self.odt_wr_map[r] >> k) & 1:
                self._odt_need(k, t, t + ODTH8 - 1, f"WR to rank {r} at {clk_str(t)}")

    def wrdata_phase(self, t, data, mask):
        """A phase with dfi_wrdata_en high and its data on the same phase (tphy_wrdata = 0):
        two beats of data and mask."""
        tok = self.wrdata_en_phase(t)
        if tok is not None:
            self.wrdata_data(tok, t, data, mask)

    def wrdata_en_phase(self, t):
        """A phase with dfi_wrdata_en high: checks its clock against the WR (T + tphy_wrlat +
        k) and returns the token that the data phase (tphy_wrdata later, DFI specification,
        "Write Data Interface") hands to wrdata_data."""
        job = next((j for j in self.wr_jobs if j["k_en"] < 4), None)
        if job is None:
            self.violation(f"dfi_wrdata_en at {clk_str(t)} with no WR expecting data")
            return None
        exp = job["t"] + self.timing["PHY_WRLAT"] + job["k_en"]
        if t != exp:
            self.violation(f"dfi_wrdata_en at {clk_str(t)}: the WR at {clk_str(job['t'])} expects "
                           f"its phase {job['k_en']} at {clk_str(exp)} (T + tphy_wrlat + k, "
                           f"tphy_wrlat = {self.timing['PHY_WRLAT']})")
        job["k_en"] += 1
        return job

    def wrdata_data(self, job, t, data, mask):
        """The data phase of an enable: two beats of data and mask."""
        lb = self.lane_bytes
        r = job["key"][0]
        dm_on = (self.ranks[r].mr.get(5, 0) >> MR5_DM_ENABLE_BIT) & 1
        if mask and not dm_on:
            # JEDEC DDR4 SDRAM standard, "Mode Register" MR5 and "Data Mask (DM), Data Bus
            # Inversion (DBI)": with the DM function off the device ignores DM_n and writes
            # every byte.
            self.violation(f"WR at {clk_str(job['t'])}: data mask {mask:#x} on the DFI while "
                           f"rank {r} has the data mask off (MR5 A10 = 0)")
        allm = (1 << lb) - 1
        for i in range(2):
            beat = 2 * job["k"] + i
            v = (data >> (i * self.lane_w)) & self.lane_mask
            m = (mask >> (i * lb)) & allm
            if self.ecc_en and m not in (0, allm):
                self.violation(f"WR at {clk_str(job['t'])} beat {beat}: partial mask {m:#x} with "
                               f"ECC on (a beat is written whole or masked whole)")
            if m != allm:
                ecc = v >> self.cfg.DQ_W
                if self.ecc_en and self.cfg.ECC_W == 7 and (ecc >> 7) & 1:
                    self.violation(f"WR at {clk_str(job['t'])} beat {beat}: ECC lane bit 7 set "
                                   f"(driven 0 with a 7-bit code)")
                if self.ecc_en and self.ecc_check and not m:
                    dq = v & self.dq_mask
                    exp_ecc = self.secded.encode(dq)
                    if ecc != exp_ecc:
                        self.violation(f"WR at {clk_str(job['t'])} beat {beat}: check bits "
                                       f"{ecc:#x} for data {dq:#x}, SECDED model gives "
                                       f"{exp_ecc:#x}")
            job["beats"][beat] = (v, m)
            self.write_beat(job["key"], beat, v, m)
        self.stats["wr_beats"] += 2
        job["k"] += 1
        if job["k"] == 4:
            self.wr_jobs.remove(job)
            self.pending_wr.remove(job)
            self._patch_reads(job)
            self._emit({"t": t, "cmd": "WR_DATA", "key": job["key"], "beats": job["beats"],
                        "t_cmd": job["t"]})

    def check_wr_overdue(self, t):
        """Called with the first clock of a cycle already processed: expected enables that were
        not seen."""
        job = next((j for j in self.wr_jobs if j["k_en"] < 4), None)
        if job is not None:
            exp = job["t"] + self.timing["PHY_WRLAT"] + job["k_en"]
            if exp < t:
                self.wr_jobs.remove(job)
                if job in self.pending_wr:
                    self.pending_wr.remove(job)
                self.violation(f"WR at {clk_str(job['t'])}: dfi_wrdata_en phase {job['k_en']} "
                               f"missing at {clk_str(exp)}")
        if self.rd_jobs:
            job = self.rd_jobs[0]
            exp = job["t"] + self.timing["RDDATA_EN"] + job["k"]
            if exp < t:
                self.rd_jobs.popleft()
                self.violation(f"RD at {clk_str(job['t'])}: dfi_rddata_en phase {job['k']} "
                               f"missing at {clk_str(exp)}")

    # ------------------------------------------------------------------ data: reads
    def _start_read(self, t, key):
        # JEDEC DDR4 SDRAM standard, "ODT During Reads" and "Synchronous ODT Mode": the read
        # rank turns its termination off itself; a non-target rank of the read map (ODT_MAP)
        # terminates with RTT_NOM, which follows its ODT pin DODTLon = WL - 2 clocks later, so
        # its ODT is high on the clocks that put RTT_NOM over the burst and its preamble
        # (RL - 1 .. RL + BL/2 - 1 after the RD): T + CL - CWL + 1 .. T + CL - CWL + 5.
        r = key[0]
        tm = self.timing
        lead = tm["CL"] - tm["CWL"] + ODT_LAT_OFFSET - 1
        for k in range(self.cfg.NUM_RANKS):
            if k != r and (self.odt_rd_map[r] >> k) & 1:
                self._odt_need(k, t + lead, t + lead + BL_HALF,
                               f"RD to rank {r} at {clk_str(t)} (non-target termination)")
        beats = self.read_line(key)
        job = {"t": t, "key": key, "k": 0, "beats": beats,
               "wait": [w for w in self.pending_wr if w["key"] == key]}
        for i in range(8):
            tf = self.transient_flips.get((key, i))
            if tf:
                beats[i] ^= tf[0]
                tf[1] -= 1
                if tf[1] <= 0:
                    del self.transient_flips[(key, i)]
                self.stats["injected_transient"] += 1
        self.rd_jobs.append(job)

    def _patch_reads(self, wjob):
        """Write data of a WR issued before a RD arrived after the RD: apply it to the RD."""
        for job in self.rd_jobs:
            if wjob in job["wait"]:
                job["wait"].remove(wjob)
                for i, (v, m) in enumerate(wjob["beats"]):
                    keep = self.mask_expand[m]
                    job["beats"][i] = (job["beats"][i] & keep) | (v & ~keep & self.lane_mask)

    def rddata_en_phase(self, t):
        """A phase with dfi_rddata_en high. Returns (clock of return, beat0, beat1)."""
        if not self.rd_jobs:
            self.violation(f"dfi_rddata_en at {clk_str(t)} with no RD expecting data")
            return None
        job = self.rd_jobs[0]
        exp = job["t"] + self.timing["RDDATA_EN"] + job["k"]
        if t != exp:
            self.violation(f"dfi_rddata_en at {clk_str(t)}: the RD at {clk_str(job['t'])} expects "
                           f"its phase {job['k']} at {clk_str(exp)} (T + trddata_en + k, "
                           f"trddata_en = {self.timing['RDDATA_EN']})")
        if job["wait"]:
            self.violation(f"RD at {clk_str(job['t'])} returns data before the data of an earlier "
                           f"WR to the same address reached the PHY")
        k = job["k"]
        job["k"] += 1
        if job["k"] == 4:
            self.rd_jobs.popleft()
        self.stats["rd_beats"] += 2
        return (t + self.timing["PHY_RDLAT"], job["beats"][2 * k], job["beats"][2 * k + 1])

    # ------------------------------------------------------------------ ODT
    def _odt_need(self, k, a, b, why):
        w = self.odt_windows[k]
        w.append((a, b, why))

    def _check_odt(self, t, odt):
        """ODT pin of every rank at clock t: high inside every window an access needs (write
        and read maps), and, once registered high, high for at least ODTH8 clocks (JEDEC DDR4
        SDRAM standard, "Synchronous ODT Mode": ODT asserted must remain high until ODTH8 is
        satisfied). ODT high outside the windows is not a device rule and is not flagged."""
        if not self.check_odt:
            return
        for r in range(self.cfg.NUM_RANKS):
            w = self.odt_windows[r]
            while w and w[0][1] < t:
                w.popleft()
            got = (odt >> r) & 1
            prev = self.odt_prev[r]
            if got and not prev:
                self.t_odt_rise[r] = t
            elif prev and not got:
                tr = self.t_odt_rise[r]
                if tr is not None and t - tr < ODTH8:
                    self.violation(f"rank {r}: dfi_odt low at {clk_str(t)}, registered high at "
                                   f"{clk_str(tr)}: ODT stays high at least ODTH8 = {ODTH8} "
                                   f"clocks")
            self.odt_prev[r] = got
            if not got:
                for a, b, why in w:
                    if a <= t <= b:
                        self.violation(f"rank {r}: dfi_odt low at {clk_str(t)} inside the ODT "
                                       f"window {clk_str(a)} .. {clk_str(b)} of the {why}")
                        break

    def odt_pending(self):
        return any(self.odt_windows[r] for r in range(self.cfg.NUM_RANKS))

    def busy(self):
        return bool(self.rd_jobs or self.wr_jobs or self.odt_pending())

    # ------------------------------------------------------------------ phase rule
    def cycle_rule(self, c, col_phases, row_phases):
        """Phase rule of one core cycle: at most one column and one row-slot command, on
        different phases."""
        if len(col_phases) > 1:
            self.violation(f"cycle {c}: {len(col_phases)} column commands on phases {col_phases} "
                           f"(at most one per core cycle)")
        if len(row_phases) > 1:
            self.violation(f"cycle {c}: {len(row_phases)} row-slot commands on phases {row_phases} "
                           f"(at most one per core cycle)")
        if set(col_phases) & set(row_phases):
            self.violation(f"cycle {c}: column and row command on the same phase "
                           f"{sorted(set(col_phases) & set(row_phases))}")


def encode_cmd(cmd, addr=0, ap=0):
    """DFI (act_n, address) of a command, for hand-made sequences (DFI document encodings)."""
    if cmd == ACT:
        return 0, addr & 0x3FFFF
    ras_cas_we = {RD: 0b101, WR: 0b100, PRE: 0b010, PREA: 0b010, REF: 0b001, SRE: 0b001,
                  MRS: 0b000, ZQCS: 0b110, ZQCL: 0b110, NOP: 0b111}[cmd]
    a = addr & 0x3FFFF & ~(0x7 << 14)
    a |= ras_cas_we << 14
    if cmd in (RD, WR):
        a = (a & ~0x1400) | (1 << 12) | ((ap & 1) << 10)
    if cmd in (PREA, ZQCL):
        a |= 1 << 10
    if cmd in (PRE, ZQCS):
        a &= ~(1 << 10)
    return 1, a
