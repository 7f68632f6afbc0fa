"""Self-refresh entries with refreshes owed up to the postponement limit, each entry placed a
swept number of cycles from a tREFI interval expiry of its rank (refresh unit page, rules 1, 2,
3, 7 and 8, "Function and latency"; power manager unit page, "Rank low-power states" and
"Q-channel"; register map, REF, REF_STATUS, PWR0, PWR1; JESD79-4 "Refresh Command": at most
eight REF postponed; "Self-Refresh Operation": the refreshes postponed before an entry and
after the exit together never exceed the limit).

Driven: tREFI 3200 nCK (800 core cycles), REF.postpone_max P = 1, 2 and then 8 (the reset
value), written while every rank is in self-refresh (the refresh page: the force threshold
changes only there). No traffic but the reads that wake a rank. Four kinds of entry, each
placed k cycles from the next expiry of the target rank's interval timer (k: the SRE on the
DFI minus the expiry's cycle, as the test's own count below predicts it):

- "auto-idle" (P = 1, CTRL.sr_en): every rank is woken by a controller quiesce exit (a wake
  demand: the idle counters restart), pays its extra REF and ZQCS (rules 3 and 4) and idles
  until PWR1.sr_idle, written per round so that the target rank's SRE comes k cycles after
  the expiry; k over SWEEP_I, one cycle a round. With P = 1 nothing is owed below the limit,
  so the rank idles without REFs but the ones forced at their expiry.
- "quiesce-idle" (P = 1): the same wake without CTRL.sr_en; QREQn falls in a chosen cycle so
  that the target rank's SRE comes k cycles after the expiry, k over SWEEP_I (the drain's
  port stop acknowledges cross from the port clocks: one cycle of jitter, the offset reached
  counts too).
- "auto-wake" (every P): PWR1.sr_idle = S_WAKE; the rank in self-refresh is woken by n reads
  of its row (FIXED bursts from up to WAKE_PORTS ports, one DRAM read a beat: row hits back to
  back); after them the ZQCS owed after the exit goes and the entry is decided at once, so
  the SRE waits tZQCS with the owed refreshes carried in (rule 2: they do not hold back the
  entry, and no idle-slot REF is requested while the SRE is). The awake time, and so the SRE
  against the expiry, moves with n, measured per n in the rounds; n is chosen per round to aim
  at each k of SWEEP_W (within SWEEP_TOL), the rounds between moving the timer's phase. The
  first REF after the exit is the extra one and the reads keep the rank out of an idle slot,
  so the owed count climbs to P - 1 and stays there: an expiry before the entry decision
  brings it to the limit and forces a REF.
- "quiesce-wake" (every P): a controller quiesce exit and, REQ_GAP cycles after QACCEPTn is
  high, a new request, so that the entry follows the exit's ZQCS and extra REF with the owed
  refreshes carried in (the case of the README's known-issue line); the awake time is fixed
  and the expiry moves against the entry by the awake time modulo tREFI each round.

The test's count (the ledger; refresh page rules 1, 3, 7 and 8; JESD79-4 "Refresh Command"),
per rank, from the device model's command record only: one refresh falls due per tREFI of the
rank's awake time (initialization done, not in self-refresh: the timer holds from the SRE to
the SRX; rank 1's interval half an interval in); a REF pays one, except the first REF after a
self-refresh exit (the extra one of rule 3), unless that REF is issued with the limit reached
(rule 7: it pays, the extra one stays open). Its epoch is the first REF of rank 0 after
initialization, issued LAT_REF cycles after its first expiry (no traffic, P = 1), checked
against the first two REFs of every rank.

Expected at every SRE: the rank's owed count below P (refresh page, rule 2: a refresh at the
limit comes before an entry, rule 7; power manager page: no self-refresh entry while
sre_block); and, read while the rank is in self-refresh, REF_STATUS (register map: the
postponed refreshes of the rank) below P and equal to the ledger's count. The device model
checks every DRAM rule on the way (refresh deadline, tXS, a REF between an exit and the next
entry). The sweep is required: every k of SWEEP_I aimed at (with a confirmed latency) in both
idle kinds, every k of SWEEP_W and at least MIN_LIMIT rounds in auto-wake at every P, each with
P - 1 owed carried in. Every failure is collected and reported together at the end; the
figures are logged per round and summed up by kind."""

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from dv.env.fl_base_test import FlBaseTest, FlTestFailure
from dv.env.fl_qch_util import all_sr, bit, until
from dv.env.fl_seq_bursts import FlSeqBursts
from dv.model import fl_regmap as rm
from dv.model.fl_addr_map import FlAddrMap
from dv.model.fl_axi_txn import FIXED

NCK = 4                      # DRAM clocks per core cycle (1:4)
REFI = 3200                  # nCK: tREFI of 800 core cycles
T = REFI // NCK              # core cycles per interval
P_LIST = (1, 2, 8)           # REF.postpone_max, in rising order (no count above a new limit)
PENDING_W = 4                # REF_STATUS field width per rank
# Expiry cycle to the REF on the DFI: fl_refresh's registered request (refresh page, "Function
# and latency"), the scheduler's two stages (scheduler unit page, maintenance: candidates of
# cycle t registered for the second stage in t + 1, issued in t + 2), the DFI register.
LAT_REF = 4
SWEEP_I = range(-12, 13)     # o: SRE on the DFI minus the expiry cycle, idle kinds
SWEEP_W = range(-8, 41, 4)   # k for the auto-wake kind (the SRE waits tZQCS after its decision)
SWEEP_TOL = 2                # cycles: a value of SWEEP_W counts as aimed at within this
S_WAKE = 2                   # PWR1.sr_idle of the auto-wake kind
MAINT = 420                  # core cycles after an SRX by which the exit's maintenance is done
REQ_GAP = 16                 # quiesce-wake: QACCEPTn high to QREQn low
Q_HOLD = 40                  # core cycles a quiesce is held
WAKE_ROUNDS = 60             # auto-wake rounds at most per P
WAKE_MAX = 100               # DRAM reads of a wake at most
WAKE_PORTS = 4               # ports of a wake's reads at most
WAKE_RATE = 2                # core cycles a read adds to the awake time: first guess only
FORCED_W = 150               # core cycles a forced REF adds to a wake: first guess only
QWAKE_ROUNDS = 10            # quiesce-wake rounds per P
MIN_LIMIT = 8                # auto-wake entries with P - 1 owed near an expiry, at least
WAIT_SRE = 4000              # core cycles to the SRE of a round at most


@pyuvm.test()
class FlSreAtLimitTest(FlBaseTest):
    SEED = 821

    def configure(self, tb):
        tb.timing["REFI"] = REFI
        tb.postpone = P_LIST[0]
        tb.stall = 0.0
        tb.watchdog_cycles = 1500000

    # ------------------------------------------------------------------ ledger
    def on_cmd(self, e):
        self.trace.append((e["t"] // NCK, e["rank"], e["cmd"]))
        if e["cmd"] in ("REF", "SRE", "SRX"):
            self.raw.append((e["t"] // NCK, e["rank"], e["cmd"]))
            if self.epoch is not None:
                self.account(*self.raw[-1])

    def running(self, r, c):
        """Core cycles of rank r's interval timer before cycle c: its awake spans (from the
        epoch, then from each SRX to the next SRE: the timer holds in self-refresh)."""
        n = 0
        for a, b in self.lg[r]["spans"]:
            end = c if b is None else min(b, c)
            if end > a:
                n += end - a
        return n

    def expiries(self, r, n):
        """Expiries in the first n running cycles: 4 nCK a cycle, rank 1 from half an interval."""
        return (NCK * n + self.lg[r]["start"]) // REFI

    def run_index(self, r, k):
        """Running cycle (1-based) of rank r in which its k-th interval expires."""
        return -(-(k * REFI - self.lg[r]["start"]) // NCK)

    def wall_of(self, r, m):
        """Cycle of rank r's m-th running cycle (None: not reached in the spans so far)."""
        acc = 0
        for a, b in self.lg[r]["spans"]:
            ln = (b - a) if b is not None else None
            if ln is None or acc + ln >= m:
                return a + (m - 1 - acc)
            acc += ln
        return None

    def owed(self, r, c):
        return self.expiries(r, self.running(r, c)) - self.lg[r]["paid"]

    def next_tick(self, r, c):
        """Cycle of rank r's next expiry at or after cycle c, were the rank awake from c on."""
        n = self.running(r, c)
        k = self.expiries(r, n) + 1
        return c + self.run_index(r, k) - 1 - n

    def prev_tick(self, r, c):
        """Cycle of rank r's last expiry before cycle c (None before the first)."""
        k = self.expiries(r, self.running(r, c))
        return self.wall_of(r, self.run_index(r, k)) if k else None

    def account(self, c, r, cmd):
        lg = self.lg[r]
        if cmd == "REF":
            # Rule 7: a REF issued with the limit reached (the count of the cycle before its
            # bus cycle) pays, whatever extra REF is open; rule 3: otherwise the first REF after
            # an exit is the extra one.
            at_limit = self.expiries(r, self.running(r, c - 1)) - lg["paid"] >= self.P
            if lg["extra"] and not at_limit:
                lg["extra"] -= 1
                kind = "extra"
            else:
                lg["paid"] += 1
                kind = "limit" if at_limit else "paid"
            t = self.prev_tick(r, c)
            lg["refs"].append((c, kind, None if t is None else c - t))
            if self.owed(r, c) < 0:
                self.fails.append(f"ledger: rank {r} REF at cycle {c} with nothing owed")
        elif cmd == "SRE":
            o = self.owed(r, c)
            tp = self.prev_tick(r, c)
            tn = self.next_tick(r, c)
            if tp is not None and c - tp <= tn - c:
                off = c - tp
            else:
                off = c - tn
            awake0 = lg["spans"][-1][0]
            lg["sre_owed"] = o
            self.sres.append(dict(c=c, r=r, owed=o, P=self.P, kind=self.kind, off=off,
                                  tick_in=tp is not None and tp >= awake0, srx=awake0))
            if o >= self.P:
                self.fails.append(
                    f"{self.kind}, P {self.P}: rank {r} SRE at cycle {c} with {o} refreshes "
                    f"postponed (interval expiry at cycle {tp}, {c - tp} cycles before the SRE "
                    f"on the DFI, no paying REF of the rank since) against the limit "
                    f"P = {self.P}: a refresh at the limit comes before a self-refresh entry "
                    f"(refresh unit page, rules 2 and 7); commands of the rank since its "
                    f"SRX: {self.since(r, awake0)}")
            lg["spans"][-1][1] = c
        elif cmd == "SRX":
            lg["spans"].append([c, None])
            lg["extra"] = 1
            lg["srx"] = c

    def since(self, r, c0):
        return " ".join(f"{c}:{cmd}" for c, rr, cmd in self.trace if rr == r and c >= c0)

    def calibrate(self):
        """Epoch from the first REF of rank 0 after initialization (issued LAT_REF cycles
        after its first expiry, running cycle T); rank 1's first REF half an interval earlier;
        the second REF of each rank one interval after its first (P = 1: forced at once)."""
        refs = [x for x in self.raw if x[2] == "REF" and x[0] >= self.c_init - T // 2]
        r0 = [x[0] for x in refs if x[1] == 0]
        if not r0:
            raise FlTestFailure("setup: no REF of rank 0 in the first interval after "
                                "initialization")
        self.epoch = r0[0] - LAT_REF - self.run_index(0, 1) + 1
        for r in range(self.cfg.NUM_RANKS):
            self.lg[r]["spans"] = [[self.epoch, None]]
            got = [x[0] for x in refs if x[1] == r][:2]
            want = [self.epoch + self.run_index(r, k) - 1 + LAT_REF for k in (1, 2)]
            if got != want:
                raise FlTestFailure(f"setup: rank {r} REF at cycles {got} after "
                                    f"initialization, the interval timer gives {want} (epoch "
                                    f"{self.epoch}, LAT_REF {LAT_REF}, tREFI {T} cycles, rank "
                                    f"1 half an interval in)")
        self.logger.info("ledger epoch: cycle %d (STATUS.init_done read in cycle %d, device "
                         "model's end of initialization in cycle %d)", self.epoch, self.c_init,
                         self.dev.init_end_clock // NCK)
        for x in self.raw:
            if x[0] >= self.epoch:
                self.account(*x)

    # ------------------------------------------------------------------ helpers
    async def ref_status(self):
        st = await self.apb.read(rm.REF_STATUS)
        m = (1 << PENDING_W) - 1
        return [(st >> (PENDING_W * r)) & m for r in range(self.cfg.NUM_RANKS)]

    async def check_status(self, ranks):
        """REF_STATUS while the ranks are in self-refresh: below P, equal to the ledger."""
        sr = lambda: all(self.dev.ranks[r].state == "self-refresh" for r in ranks)  # noqa: E731
        if not sr():
            self.n_status[1] += 1
            return
        st = await self.ref_status()
        if not sr():
            self.n_status[1] += 1
            return
        self.n_status[0] += 1
        for r in ranks:
            want = self.lg[r]["sre_owed"]
            if st[r] >= self.P or st[r] != want:
                self.fails.append(f"{self.kind}, P {self.P}: REF_STATUS pending{r} = {st[r]} "
                                  f"in self-refresh (SRE at cycle {self.lg[r]['spans'][-1][1]})"
                                  f", the ledger gives {want}, limit {self.P} (register map "
                                  f"REF_STATUS; refresh unit page, rule 2)")

    def now(self):
        return self.now_cycles()

    def n_sre(self, r):
        return sum(1 for s in self.sres if s["r"] == r)

    async def wait_sre(self, r, n_before, what):
        for _ in range(WAIT_SRE):
            if self.n_sre(r) > n_before:
                return [s for s in self.sres if s["r"] == r][-1]
            await ClockCycles(self.dut.core_clk, 1)
        raise FlTestFailure(f"{what}: no SRE of rank {r} within {WAIT_SRE} cycles (ranks "
                            f"{[rk.state for rk in self.dev.ranks]})")

    async def read_stream(self, r, n):
        """n DRAM reads of row 0 of rank r's bank 0, from up to WAKE_PORTS ports at once
        (FIXED bursts of at most 16 beats, one read each, a line of its own per port): row
        hits back to back once the row is open, the read queue kept filled."""
        ports = min(WAKE_PORTS, self.cfg.NUM_PORTS)
        per = [[] for _ in range(ports)]
        for i in range(n):
            per[i % ports].append(i)
        tasks = []
        for p, reads in enumerate(per):
            a = self.amap.addr_of(r, 0, 0, 0, p << 3)
            bursts = []
            left = len(reads)
            while left > 0:
                nb = min(16, left)
                left -= nb
                bursts.append(self.gen.read(p, a, nbeats=nb, axi_id=self.n_rd % 4,
                                            burst=FIXED))
                self.n_rd += 1
            if bursts:
                tasks.append(cocotb.start_soon(
                    FlSeqBursts("wake", bursts).start(self.env.agents[p].seqr)))
        for t in tasks:
            await t

    def cyc(self, name):
        return -(-self.tb.timing[name] // NCK)

    async def quiesce(self, what):
        d = self.dut
        d.qreq_n.value = 0
        await until(self, lambda: not bit(d.qaccept_n) or bit(d.qdeny), 4000,
                    f"{what}: QACCEPTn low")
        if bit(d.qdeny) or not all_sr(self):
            raise FlTestFailure(f"{what}: QDENY {bit(d.qdeny)}, ranks "
                                f"{[rk.state for rk in self.dev.ranks]}")

    async def unquiesce(self, what):
        d = self.dut
        d.qreq_n.value = 1
        await until(self, lambda: bit(d.qaccept_n) and not any(
            rk.state == "self-refresh" for rk in self.dev.ranks), 2000,
            f"{what}: QACCEPTn high, every rank out of self-refresh")

    async def set_p(self, p):
        """REF.postpone_max while quiesced (every rank in self-refresh)."""
        self.P = p
        await self.apb.write(rm.REF, (rm.REF_RESET & ~0xF) | p)
        self.dev.postpone = p

    # ------------------------------------------------------------------ kinds
    def round_log(self, what, r, sre, k, extra=""):
        self.logger.info("%s P %d rank %d: %saimed at %s, SRE %d cycles from the expiry "
                         "(awake %d), owed %d", what, self.P, r, extra, k, sre["off"],
                         sre["c"] - sre["srx"], sre["owed"])

    async def auto_idle(self):
        """P = 1: every rank woken by a quiesce exit (a wake demand: the idle counters
        restart), back in self-refresh sr_idle cycles after it (CTRL.sr_en), sr_idle chosen
        per round so that the target rank's SRE would reach the DFI k cycles after its expiry."""
        self.kind = "auto-idle"
        nr = self.cfg.NUM_RANKS
        rfc = self.cyc("RFC")
        delta = [None] * nr    # awake time (SRX to SRE) minus sr_idle
        todo = list(SWEEP_I)
        rounds = 0
        while todo and rounds < 3 * len(SWEEP_I):
            r = rounds % nr
            rounds += 1
            phi = self.next_tick(r, self.now()) - self.now()   # SRX to the expiry, awake
            k = todo[0] if delta[r] is not None else None
            s_idle = MAINT
            if k is not None:
                s_idle = phi + k - delta[r]
                while s_idle < MAINT:
                    s_idle += T
            await self.apb.write(rm.PWR1, s_idle)
            n0 = [self.n_sre(q) for q in range(nr)]
            await self.unquiesce(f"auto-idle round {rounds}: exit")
            for q in range(nr):
                await self.wait_sre(q, n0[q], f"auto-idle round {rounds}")
            sre = [x for x in self.sres if x["r"] == r][-1]
            await ClockCycles(self.dut.core_clk, 4)
            await self.check_status(range(nr))
            # No REF of the rank within tRFC of its entry: the entry waited for sr_idle only.
            if not [c for c, _, _ in self.lg[r]["refs"] if c > sre["c"] - rfc - 20]:
                d0 = sre["c"] - sre["srx"] - s_idle
                if k is not None and d0 == delta[r]:
                    todo.remove(k)
                delta[r] = d0
            elif k is not None:
                todo.remove(k)
            self.round_log("auto-idle", r, sre, k, f"sr_idle {s_idle}, ")
            await self.quiesce(f"auto-idle round {rounds}: quiesce")
        self.cover["auto-idle"] = todo

    async def quiesce_idle(self):
        """P = 1: QREQn falls so that the target rank's SRE would reach the DFI k cycles
        after its expiry."""
        self.kind = "quiesce-idle"
        d = self.dut
        nr = self.cfg.NUM_RANKS
        lead = [None] * nr     # QREQn low to the SRE of the rank on the DFI
        todo = list(SWEEP_I)
        rounds = 0
        while todo and rounds < 3 * len(SWEEP_I):
            r = rounds % nr
            rounds += 1
            await self.unquiesce(f"quiesce-idle round {rounds}: exit")
            ready = max(self.lg[q]["srx"] for q in range(nr)) + MAINT
            k = todo[0] if lead[r] is not None else None
            f = self.next_tick(r, ready) - (lead[r] if k is not None else 12) + \
                (k if k is not None else -T // 3)
            while f < ready:
                f += T
            await ClockCycles(d.core_clk, max(1, f - self.now()))
            f = self.now()
            n0 = self.n_sre(r)
            d.qreq_n.value = 0
            sre = await self.wait_sre(r, n0, f"quiesce-idle round {rounds}")
            await until(self, lambda: not bit(d.qaccept_n) or bit(d.qdeny), 2000,
                        f"quiesce-idle round {rounds}: QACCEPTn low")
            if bit(d.qdeny):
                raise FlTestFailure(f"quiesce-idle round {rounds}: QDENY with nothing "
                                    f"outstanding")
            await self.check_status(range(nr))
            # The latency is measured in every round with no REF of the rank after QREQn
            # fell; a value aimed at counts once the latency it used is confirmed.
            # The drain's port stop acknowledges cross from the port clocks: one cycle of
            # jitter. With no REF after QREQn fell, the offset reached counts.
            if not [c for c, _, _ in self.lg[r]["refs"] if c > f]:
                for v in (k, sre["off"]):
                    if v in todo and lead[r] is not None:
                        todo.remove(v)
                lead[r] = sre["c"] - f
            elif k is not None and k in todo:
                todo.remove(k)
            self.round_log("quiesce-idle", r, sre, k, f"QREQn low in cycle {f}, ")
            await ClockCycles(d.core_clk, Q_HOLD)
        self.cover["quiesce-idle"] = todo

    async def auto_wake(self):
        """Every P: the entry right after the wake's reads (PWR1.sr_idle = S_WAKE), the owed
        count carried in; the number of reads steers the SRE against the expiry."""
        self.kind = "auto-wake"
        nr = self.cfg.NUM_RANKS
        todo = list(SWEEP_W)
        hits = []
        wb = self.wake_w       # reads -> awake cycles (SRX to SRE) of a round paying nothing
        forced = [FORCED_W, 1]  # awake cycles a forced REF adds: sum, rounds

        def west(n):
            """Awake time of a wake of n reads: measured, else on the line through the
            measured values nearest below and above (one slope guessed while one is known)."""
            if n in wb:
                return wb[n]
            lo = [q for q in wb if q < n]
            hi = [q for q in wb if q > n]
            if lo and hi:
                a, b = max(lo), min(hi)
                return wb[a] + (wb[b] - wb[a]) * (n - a) / (b - a)
            if len(wb) >= 2:
                a, b = (sorted(wb)[:2] if not lo else sorted(wb)[-2:])
                return wb[a] + (wb[b] - wb[a]) * (n - a) / (b - a)
            q = next(iter(wb))
            return wb[q] + WAKE_RATE * (n - q)

        for rnd in range(WAKE_ROUNDS):
            want = todo[0] if todo else SWEEP_W[rnd % len(SWEEP_W)]
            # Ranks carrying P - 1 owed into the round (the case); the others build up.
            full = [r for r in range(nr) if self.owed(r, self.now()) >= self.P - 1]
            pool = full or list(range(nr))
            k = None
            if not wb:
                r, n = pool[rnd % len(pool)], 1
            else:
                best = min((abs(west(q) - ph - want), r, q, ph) for r, ph in
                           ((r, self.next_tick(r, self.now()) - self.now()) for r in pool)
                           for q in range(1, WAKE_MAX + 1))
                err, r, n, phi = best
                if err <= SWEEP_TOL:
                    k = round(west(n) - phi)
                else:
                    # Out of reach: a round that moves the rank's phase (next round: phi - W
                    # modulo T, W longer by a forced REF where the expiry comes while the
                    # rank is awake with P - 1 owed) to the middle of the next round's reach.
                    r = pool[rnd % len(pool)]
                    phi = self.next_tick(r, self.now()) - self.now()
                    mid = west(WAKE_MAX // 2) - want
                    fw = forced[0] / forced[1]

                    def w_pred(q):
                        return west(q) + (fw if west(q) > phi and r in full else 0)
                    n = min(range(1, WAKE_MAX + 1),
                            key=lambda q: abs((phi - w_pred(q)) % T - mid))
            carried = self.owed(r, self.now())
            n0 = self.n_sre(r)
            await self.read_stream(r, n)
            sre = await self.wait_sre(r, n0, f"auto-wake round {rnd}")
            await ClockCycles(self.dut.core_clk, 4)
            await self.check_status([r])
            paid = [c for c, kd, _ in self.lg[r]["refs"] if c > sre["srx"] and kd != "extra"]
            if not paid:
                wb[n] = sre["c"] - sre["srx"]
            elif wb and [kd for c, kd, _ in self.lg[r]["refs"]
                         if c > sre["srx"]].count("limit") == 1:
                forced[0] += sre["c"] - sre["srx"] - west(n)
                forced[1] += 1
            if k is not None and carried >= self.P - 1:
                hits.append(k)
                for t in list(todo):
                    if abs(t - k) <= SWEEP_TOL:
                        todo.remove(t)
            self.round_log("auto-wake", r, sre, k, f"{n} reads, carried {carried}, ")
            if not todo and len(hits) >= MIN_LIMIT:
                break
        self.cover[f"auto-wake P {self.P}"] = (sorted(set(hits)), len(hits), todo)

    async def quiesce_wake(self):
        """A new quiesce REQ_GAP cycles after each quiesce exit: the owed count carried in."""
        self.kind = "quiesce-wake"
        d = self.dut
        nr = self.cfg.NUM_RANKS
        for rnd in range(QWAKE_ROUNDS):
            n0 = [self.n_sre(r) for r in range(nr)]
            await self.unquiesce(f"quiesce-wake round {rnd}: exit")
            await ClockCycles(d.core_clk, REQ_GAP)
            d.qreq_n.value = 0
            for r in range(nr):
                await self.wait_sre(r, n0[r], f"quiesce-wake round {rnd}")
            await until(self, lambda: not bit(d.qaccept_n) or bit(d.qdeny), 2000,
                        f"quiesce-wake round {rnd}: QACCEPTn low")
            if bit(d.qdeny):
                raise FlTestFailure(f"quiesce-wake round {rnd}: QDENY")
            await self.check_status(range(nr))
            for r in range(nr):
                s = [x for x in self.sres if x["r"] == r][-1]
                self.logger.info("quiesce-wake P %d rank %d: SRE %d cycles from the expiry, "
                                 "owed %d", self.P, r, s["off"], s["owed"])
            await ClockCycles(d.core_clk, Q_HOLD)

    # ------------------------------------------------------------------ body
    async def body(self):
        d = self.dut
        nr = self.cfg.NUM_RANKS
        self.amap = FlAddrMap(self.cfg, *rm.map_reset(self.cfg))
        self.raw = []
        self.trace = []
        self.epoch = None
        self.fails = []
        self.sres = []
        self.cover = {}
        self.n_rd = 0
        self.wake_w = {}
        self.kind = "calibration"
        self.P = P_LIST[0]
        self.lg = [dict(start=(REFI // 2 if r == 1 else 0), paid=0, extra=0, spans=[],
                        srx=None, refs=[], sre_owed=None) for r in range(nr)]
        self.n_status = [0, 0]  # REF_STATUS reads in self-refresh, reads missed
        self.c_init = self.now()
        self.dev.listeners.append(self.on_cmd)
        # Idle after initialization: two intervals of REFs (P = 1: each forced at its expiry).
        await ClockCycles(d.core_clk, 2 * T + 2 * LAT_REF + 20)
        self.calibrate()
        # ---------------------------------------------------------------- P = 1, idle kinds
        await self.apb.write(rm.CTRL, self.tb.ctrl | rm.CTRL_SR_EN)
        await self.quiesce("to auto-idle")
        await self.auto_idle()
        await self.apb.write(rm.CTRL, self.tb.ctrl)
        await self.quiesce_idle()
        # ---------------------------------------------------------------- every P, owed carried
        for p in P_LIST:
            if p != self.P:
                await self.set_p(p)
            await self.apb.write(rm.CTRL, self.tb.ctrl | rm.CTRL_SR_EN)
            await self.apb.write(rm.PWR1, S_WAKE)
            n0 = [self.n_sre(r) for r in range(nr)]
            await self.unquiesce(f"P {p}: to the automatic entries")
            for r in range(nr):
                await self.wait_sre(r, n0[r], f"P {p}: rank {r} back in self-refresh")
            await self.auto_wake()
            await self.quiesce(f"P {p}: quiesce after auto-wake")
            await self.apb.write(rm.CTRL, self.tb.ctrl)
            await self.quiesce_wake()
        # ---------------------------------------------------------------- report
        lim = {}
        for r in range(nr):
            for c, kd, dt in self.lg[r]["refs"]:
                if kd == "limit":
                    lim[dt] = lim.get(dt, 0) + 1
        self.logger.info("REFs at the limit by cycles after their expiry: %s", sorted(lim.items()))
        self.logger.info("SREs checked: %d; by kind and P, (entries, with P - 1 or more owed, "
                         "offsets -12..40 from an expiry with P - 1 or more owed): %s",
                         len(self.sres), self.summary())
        self.logger.info("sweep values not reached: %s", self.cover)
        self.logger.info("REF_STATUS read in self-refresh after %d entries", self.n_status[0])
        if self.n_status[1]:
            self.fails.append(f"setup: {self.n_status[1]} REF_STATUS reads missed (a rank out "
                              f"of self-refresh before its reading)")
        for key, v in self.cover.items():
            if key in ("auto-idle", "quiesce-idle") and v:
                self.fails.append(f"sweep: {key}: offsets {v} not aimed at with a confirmed "
                                  f"latency")
            if key.startswith("auto-wake") and (v[1] < MIN_LIMIT or v[2]):
                self.fails.append(f"sweep: {key}: {v[1]} rounds with P - 1 owed carried in "
                                  f"aimed within {SWEEP_W.start}..{SWEEP_W.stop - 1} cycles "
                                  f"of an expiry (offsets {v[0]}, not aimed at {v[2]}), at "
                                  f"least {MIN_LIMIT} wanted")
        with open("fl_metrics.txt", "a") as f:
            f.write(f"sre_checked {len(self.sres)}\nsre_fail {len(self.fails)}\n")
        for x in self.fails:
            self.logger.info("failure: %s", x)
        await self.unquiesce("end")
        if self.fails:
            raise FlTestFailure(f"{len(self.fails)} failures; " + "; ".join(self.fails[:6]))

    def summary(self):
        out = {}
        for s in self.sres:
            key = (s["kind"], s["P"])
            v = out.setdefault(key, [0, 0, set()])
            v[0] += 1
            if s["owed"] >= s["P"] - 1:
                v[1] += 1
                if -12 <= s["off"] <= 40:
                    v[2].add(s["off"])
        return {f"{k[0]} P {k[1]}": (v[0], v[1], sorted(v[2])) for k, v in sorted(out.items())}
