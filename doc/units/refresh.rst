Refresh and ZQ engine (fl_refresh)
==================================

Overview
--------

``fl_refresh`` decides when each rank needs an all-bank refresh and a ZQ short calibration and
whether the rank is idle enough to take one now. It only requests; the scheduler places the
commands (``doc/units/sched.rst``, "Maintenance"; rules in ``fl_sched_maint``) and ``fl_bank``
times them. File: ``rtl/refresh/fl_refresh.v``.

Rules
-----

Taken from JESD79-4 (DDR4 SDRAM), sections "Refresh Command", "Self-Refresh Operation" and "ZQ
Calibration Commands"; the ZQ policy is this controller's own.

1. A rank needs one REF per average interval tREFI. Up to P refreshes may be postponed (P is
   REF.postpone_max, at most 8, the limit JESD79-4 "Refresh Command" sets); postponed
   refreshes are owed, and at no time are more than P owed.
2. Self-refresh may be entered with refreshes postponed. During self-refresh the number of
   postponed refreshes does not change (JESD79-4 "Refresh Command"): the refreshes postponed
   before the entry and those postponed after the exit together never exceed P. The interval
   timer and the owed count of the rank are therefore frozen from SRE to SRX, not cleared.
   Policy: refreshes owed below the limit do not hold back a self-refresh entry; they go into
   self-refresh with the rank and are paid after the exit (in idle slots, or forced at the
   limit). While an SRE of the rank is requested, no idle-slot refresh of it is requested (one
   already started completes first). What must come before an entry is the extra REF after the
   last exit (rule 3), a ZQCS owed (rule 4), a refresh at the limit (rule 7; also one that
   reaches the limit while the entry waits: no SRE is issued with P owed) and, in 2x and 4x,
   the REFs that complete a group ("Fine-granularity refresh"): with those alone, a rank woken
   for a short burst of traffic is back in self-refresh about sr_idle cycles after it (plus
   the tRFC of an idle-slot REF started before the entry request, and of at most one REF2x or
   three REF4x of a group), and
   its refresh debt stays within P whatever the number of short wakes.
3. After a self-refresh exit at least one extra REF is issued to the rank before it is put
   back into self-refresh (JESD79-4 "Self-Refresh Operation"). The extra REF is not counted
   against the owed refreshes (it makes up for an internal refresh the exit may have cut),
   except a REF issued at the limit (rule 7): it pays the owed refresh and leaves the extra one
   open, which is owed only before the next self-refresh entry (rule 2).
4. ZQ policy: a ZQCS (tZQCS, JESD79-4 "ZQ Calibration Commands") after every REF.zq_interval
   refreshes of the rank (0 or 1: after every refresh), issued at once, and one ZQCS after every
   self-refresh exit (voltage and temperature may have drifted while the rank was not
   calibrated), issued once no entry of the rank is queued, so that it does not add tZQCS to the
   first accesses after a wake; both while CTRL.zq_en. Either is owed maintenance (rule 5), so
   the one after an exit is issued before the next low-power entry at the latest. The ZQ refresh
   count restarts at each ZQCS or ZQCL of the rank and at each exit.
5. Owed maintenance (a refresh owed or extra, in 2x and 4x the REFs that complete a group,
   "Fine-granularity refresh" below, a ZQCS requested) comes before a power-down
   entry of the rank: ``fl_power`` enters none while ``maint_due`` is high, and leaves
   power-down for it. Before a self-refresh entry only what rule 2 names (``sre_block``).
6. Placement: a refresh that is owed but not at the limit waits for an idle slot of the rank
   (section "Placement" below): nothing of the rank queued in either queue (``rank_pend``);
   or, once at least half the limit is owed (P << fgr_mode, halved, at least one), no queued
   entry of the rank a row hit (the queues' per-entry hit bits ``q_hit``, with the rank bit of
   each entry's bank) and an ACT of the rank since its last REF. The extra REF after an exit is
   placed once no entry of the rank is a row hit and, with work of the rank queued, an ACT of
   the rank since its last REF, the exit counting as one: right after the exit no row is open,
   so the first extra REF goes under tXSDLL, before the first ACT; the further ones (2x and 4x)
   wait for a row visit between two REFs like the idle-slot ones, or go back to back while
   nothing of the rank is queued.
7. At the limit (P owed; with P = 0 from the first) the refresh is forced: the rank takes no new
   row activity, its banks are precharged and the REF issued, whatever is queued. One forced
   REF brings the count below the limit and ends the force (also with extra REFs of an exit
   open, rule 3); the next REF needs an idle slot
   (rule 6: after a REF no row is open, and with work of the rank queued the next unforced REF
   waits for an ACT of the rank), so a forced catch-up is one REF, not a run of them. Only when
   the forced REF was itself held back by more than an interval (a rank-wide block, for example
   a PHY update) is the count still at the limit after it, and the next REF is forced too:
   JESD79-4 "Refresh Command" allows at most 8 REF1x postponed (8 x tREFI), and the deadline
   below is what the device model checks.
8. Staggering: rank 1's interval runs half a tREFI after rank 0's. In the scheduler a refresh
   of a rank requested with ref_req (idle slot or extra REF) does not start while the other
   rank is refreshing (from its REF until ``fl_bank`` allows the next REF, i.e. tRFC) or
   preparing one and the rank itself has work queued, so that it serves that work while the
   other refreshes; with nothing of the rank queued it does not wait (both ranks idle, as
   before a self-refresh entry, refresh together). Forced refreshes are not held back. No
   idle-slot refresh starts while an urgent read of the rank is queued.
9. Owed refreshes are paid back to back while nothing of the rank is queued (each REF waits for
   tRFC of the one before); with work of the rank queued, from half the limit, one REF per ACT
   of the rank at most (rule 6), so the misses that waited for a REF get their rows opened
   before the next one.

Placement
---------

A REF holds the whole rank: the queued entries of the rank wait for the PREA, tRP and tRFC
(140 cycles in 1x at the reset timing, DDR4-3200 8 Gb), whatever the slot. The refresh itself
cannot be saved (one per tREFI on average); placement only decides which queued work pays it.

- Nothing of the rank queued: no queued entry pays. Under continuous traffic this slot does
  not come, and a rule that waits for it postpones every REF to the limit, where it is forced
  with row hits pending.
- No row hit of the rank queued, only misses: each queued miss pays tRFC, less the tRP it
  would have paid for its own PRE (after the REF every bank is closed, so it needs only its
  ACT and tRCD). No open row with a queued hit is lost.
- Row hits pending (the forced case): each queued hit pays tRFC and in addition its row, the
  PREA's tRP and a new ACT's tRCD, and the scheduler's row-hit-first order loses the rows it
  would have served next. The PREA also waits for tRAS, tRTP and the write recovery of the
  rows open for those hits.

So the misses-only slot is the cheaper place for a REF that cannot wait for an idle rank. A
REF that can wait costs nothing: JESD79-4 "Refresh Command" lets a controller postpone up to 8
REFs so that bursts of traffic do not pay them, and a camera or video SoC's traffic comes in
bursts (frames) with idle time between. The rule therefore uses the postponement margin in two
halves. Below half the limit owed (4 at REF.postpone_max = 8) only a rank with nothing queued
takes an unforced REF: a burst shorter than about half the limit in intervals (4 x tREFI =
12,480 cycles at the reset timing) pays no refresh, and the owed REFs go back to back in the
idle time after it. From half the limit on, a rank with no row hit queued takes one: a long
stream pays its REFs where they cost least and keeps the other half of the margin for times
when row hits stay pending, so the forced case (row hits pending, rule 7) comes only when no
misses-only slot comes for half the limit in intervals. Taking the misses-only slot from the
first owed REF instead was measured too (variant "from 1" below): it put the REFs of
``test_qos_sched`` at doorbell-cam, which the burst rule had moved into the idle time between
its two measurement phases (REFs with 3, 2 and 1 owed, back to back), inside the phases (one
owed each), and the test's worst high-QoS read latency comparison failed (476.0 cycles with
SCHED.qos_en against 420.8 without; 322.4 against 335.2 with the burst rule).

Grace window (not built): when the last row hit of the rank is served, a miss whose ACT is
about to go (a PRE just issued, tRP running) becomes a hit a few cycles later; waiting some
cycles for it would let the ACT go first. That entry then pays the hit's price at the REF that
follows (tRFC, tRP, tRCD and its row) instead of the miss's (tRFC, tRCD), and the REF moves
later, towards the limit; the misses queued behind pay tRFC either way. The REF is therefore
requested in the first cycle with no row hit of the rank queued.

Back-to-back REFs: right after a REF no row of the rank is open, so no queued entry is a hit;
without a further condition the owed REFs would follow one another while the rank's misses wait
(8 x tRFC = 1,120 cycles at the limit 8). With work of the rank queued an unforced REF
therefore also needs an ACT of the rank since its last REF (one row visit between two REFs).

Measured: section "Verification" below.
Urgent reads and the forced refresh
-----------------------------------

Command trace of the slowest display read of ``test_perf_urgent`` at camera-soc (seed 191,
port marked urgent, 256 bytes = four lines in bank groups 3, 0, 1, 2 of one row of rank 0,
REF.postpone_max = 1, so every REF is forced at its interval), before the change below, in
core cycles after the AR handshake, from the device model's command history (a diagnostic
run of the test with the history dumped, no make target):

========= ===================================================================================
Cycle     Command
========= ===================================================================================
21.1-25.1 RD of lines 1 to 3 (rows open; first R beat at 36.0)
33.6      PREA of rank 0 (forced REF; the PREA waits for tRAS of the ACT at 19.6)
40.6      REF of rank 0 (owed 1, at the limit), tRP 7.0 after the PREA
181.6     ACT for line 4, tRFC 141.0 after the REF
187.1     RD of line 4 (tRCD 5.5); RLAST at 204.0 (16.9 after the RD)
========= ===================================================================================

So the 204.0 cycles are 33.6 (the read's path and the PREA) + 7.0 (tRP) + 141.0 (tRFC of one
REF) + 5.5 (tRCD) + 16.9 (RD to RLAST): one REF of its own rank, no second REF and nothing
of the other rank. Lines 1 to 3 went before the refresh and line 4 after it. Line 4 reached
the queue after the RD of the previous display read in its bank (17.6, with auto-precharge,
as no queued entry hit the row then), so it needed an ACT; by then the scheduler's fixed
32-cycle window for urgent reads was over and the hold stopped it. The scheduler now keeps
serving the queued urgent reads of the rank past the window, up to 64 cycles after the hold
started (``doc/units/sched.rst``, "Maintenance"). Same seed after the change: line 4 gets its
ACT at 30.6 and RD at 36.1, the read takes 52.8 cycles, and the PREA and REF go 11 cycles later
(44.6, 51.6). The slowest display read of that run, 155.2 cycles, has its AR 23.6 cycles after
a REF of its rank: ACT 141.0 after the REF, RLAST 37.8 cycles after the ACT (four lines).

What remains is the floor of an all-bank REF: a display read whose AR comes just after a REF
of its rank waits the rest of tRFC, then ACT, tRCD and its own read path: with the figures
above about 141 + 38 = 179 cycles for a 256-byte read whose AR comes with the REF, in 1x
mode at the reset timing, above the 160-cycle target. Whether ``test_perf_urgent`` meets the
target depends on whether a display AR of its random stream comes within about the first 20
cycles of a REF of its rank (it is a known failure); 2x and 4x mode (tRFC2 104, tRFC4 64 cycles at the reset values) shorten the floor.

Extra REFs of an exit and the forced refresh
--------------------------------------------

``test_perf_urgent_fgr`` at camera-soc with ``--seed 612`` (REF.postpone_max 1: in 4x a limit
of 4 REF4x, half of it 2; tRFC4 64 cycles) measured 162.4 cycles in its 4x sideband phase,
against the 160-cycle target, before the change below. Trace of that run (``dv/run.py -c
camera_soc -t test_perf_urgent_fgr --seed 612 --waves``, ``fl_refresh`` and ``fl_sched_maint``
state, core cycles of the test's cycle count):

=========== ==================================================================================
Cycle       Event (rank 0)
=========== ==================================================================================
11113       self-refresh exit after the 2x to 4x apply (MRS of APPLY_SEQ at 11257): four extra
            REF4x open
11284,11349 REF, REF (extra; nothing of the rank queued, back to back)
11414       REF (extra) at the end of the previous one's tRFC4, with work of the rank queued
            since 11360: the extra request needed only no queued row hit, and right after a REF
            there is none
11480 on    traffic keeps a row hit of the rank queued: the fourth extra REF stays open
14038       interval expiry: owed 3 to 4, the limit, ref_force; PREA at 14047
14061       REF, forced, but counted as the open extra one: owed stays 4, ref_force stays high,
            and the scheduler starts the next refresh at once
14068       AR of a REF-timed display read (5.9 cycles after the REF); in the read queue at 14069
14126       second forced REF at the end of tRFC4 (owed 4 to 3); the display read's first ACT
            at 14191 (+124.1 after its AR), RLAST at +162.4
=========== ==================================================================================

So the second REF was a forced one at the limit, caused by a rule gap: an extra REF of the
last exit that traffic had kept open for 2,650 cycles took the forced REF, which then did not
lower the owed count. Two changes in ``fl_refresh`` (rules 3, 6 and 7):

- A REF issued with ref_force high pays the owed refresh; the extra one stays open, owed before
  the next self-refresh entry only (``sre_block``), where the device needs it (JESD79-4
  "Self-Refresh Operation").
- The extra REFs follow the one-row-visit rule of the idle slot: with work of the rank queued
  an extra REF after a REF waits for an ACT of the rank, the exit counting as one (so the first
  goes right after the exit, as before). Without it the extra request was high during the
  previous REF's tRFC with misses queued; the scheduler starts a refresh while no urgent read
  of the rank is queued and keeps it started when one arrives, so an urgent read arriving
  during a REF waited for a second one (cycle 11414 above is such a REF, with no urgent read
  behind it).

Same run after the change: the REF at 14061 pays (owed 3), no second REF follows, and the
display read takes 116.0 cycles (ACT 71.6 cycles after its AR).

What the slowest REF-timed reads wait for after the change is the scheduler's order at the end
of the REF, from the test's command breakdown (not traced): in the 4x port-marked-urgent phase
of seed 612 (122.4 cycles) the REF is 6.9 cycles before the AR, the first ACT of the display
read's banks comes at +61.1, but in bank group 3 for another row, so the read's line in that
bank waits for its PRE and a new ACT (+86.9) and its RD goes at +105.6. In the 4x sideband read
above the first ACT of its banks comes 13.5 cycles after the end of tRFC4; traced (a second
``--waves`` run of the same seed after the change): both ranks refreshed together (REFs at
14061 and 14062), the read queue was full from cycle 14074 (``rdq_credit`` of ``fl_arb`` low)
with entries waiting for the two REFs, and the display read's pieces, offered from 14074 on,
were granted only as entries left the queue after tRFC4 (14131 to 14137); its first ACT went at
14139. The read queue has no entry kept for urgent reads; that is the arbiter's and queue's
admission, not a refresh rule.

Fine-granularity refresh
------------------------

JESD79-4, "Fine Granularity Refresh Mode": in the fixed 2x and 4x modes (MR3 A[8:6] = 001,
010) the device is refreshed by twice or four times as many REF commands, each shorter.

- REF.fgr_mode[5:4]: 0 = 1x, 1 = 2x, 2 = 4x, reset 0 (1x, the behaviour without the field).
  A write of 3 (reserved) sets IRQ_RAW.apb_err and keeps the field's previous value (the
  register description marks the value with ``fl_reserved``; ``test_regmap_rdl`` writes only
  legal values to such a field and checks that the reserved one is not stored).
- The mode is taken into the active refresh configuration at CTRL.init_start and at each
  timing-set apply that loads the active set (a refused apply leaves the mode with the timing
  set); a write at other times takes effect at the next of these points. Software writes the
  matching MR3 A[8:6] in INIT_SEQ (or APPLY_SEQ). On-the-fly modes (MR3 A8 = 1) are not
  supported.
- Interval: tREFI >> fgr_mode (tREFI2 = tREFI / 2, tREFI4 = tREFI / 4, by shift, at least
  4 nCK), from the active timing set's tREFI.
- Refresh cycle time after a REF, in ``fl_bank``: tRFC (field 17) in 1x, tRFC2 (field 37,
  T_SHADOW 0x314, T_ACTIVE 0x354) in 2x, tRFC4 (field 38, 0x318 / 0x358) in 4x. Reset values
  at DDR4-3200 8 Gb (JESD79-4): tRFC2 260 ns = 416 nCK, tRFC4 160 ns = 256 nCK (tRFC1 350 ns =
  560 nCK).
  Both are checked at apply like the other fields: not zero, at most 16,383 nCK.
- Postponement limit in REF commands: REF.postpone_max << fgr_mode (8, 16 and 32 at
  postpone_max 8; JESD79-4 "Refresh Command" and "Fine Granularity Refresh Mode"); with
  postpone_max 0 every REF is forced at the start of its interval, as in 1x. The owed count is
  counted in REF commands of the active mode (6 bits); REF_STATUS shows it saturated at 15.
- After a self-refresh exit, 1 << fgr_mode extra REF (one REF1x, two REF2x, four REF4x) come
  before the next self-refresh entry: JESD79-4 "Fine Granularity Refresh Mode", self-refresh
  entry and exit, asks for two extra REF2x (four REF4x) after the exit when the REF2x (REF4x)
  since the last exit were not a multiple of two (four); the controller does not count them
  and always issues the extra ones. They do not pay owed refreshes (rule 3).
- A mode change at an apply (every rank in self-refresh, counts frozen) converts the owed count
  of each rank to REF commands of the new mode, rounded up (1x to 2x doubles it, 2x to 1x
  halves it rounding up); the interval accumulator is kept, so a partial interval longer than
  the new interval expires in the next cycles.
- REF.zq_interval counts REF commands of the active mode: in 2x a ZQCS after half the time.
  A ZQCS owed is owed once: REFs that complete a further zq_interval before it is issued (REFs
  at the limit, which go before the ZQCS; an unforced REF waits for it) do not add a second
  one, so with short intervals there can be fewer than REFs / zq_interval ZQCS.
- Refresh groups. JESD79-4 "Fine Granularity Refresh Mode", "Changing Refresh Rate": in the
  fixed 2x mode an even number of REF2x, in the fixed 4x mode a multiple of four REF4x, must be
  issued since the last change of the refresh rate by MRS before the rate may be changed again
  (no restriction in 1x). Here the rate changes only at an apply, with every rank in
  self-refresh, and software may write REF.fgr_mode while the ranks are already in
  self-refresh, so the controller cannot wait for a pending change to decide; holding the apply
  instead would leave the MR3 written by APPLY_SEQ and the controller's mode apart. Rule: per
  rank, the REF commands since the last mode change (restarted at the change and before
  initialization completes, where INIT_SEQ writes MR3) are counted modulo 1 << mode (a group);
  an open group (count not zero) is owed maintenance before every self-refresh entry
  (``sre_block``) and every power-down entry (``maint_due``), so each entry, and therefore each
  apply, finds whole groups. An open group is requested (ref_req) while nothing of the rank is
  queued, also while an SRE of the rank is requested (a REF started before the request may
  open one; the scheduler places a refresh before the entry). Every REF counts, the extra ones
  after an exit included (1 << mode of them leave the count unchanged). Cost: at most one REF2x
  or three REF4x before an entry. While CTRL.ref_en is low no REF is requested and an open
  group is not owed: a mode change after refresh was disabled with a group open is not covered.
- REFs ahead of their interval: a REF that completes a group while nothing is owed is counted
  ahead (at most three, two bits); each expiry while REFs are ahead takes one of them instead
  of adding an owed refresh, so in idle the rank still gets one REF per interval on average.
  JESD79-4 "Refresh Command" allows up to 8 REF1x (in 2x and 4x, 8 << mode REFs) to be pulled
  in. The count ahead is cleared at a mode change (the REFs of the old mode are not credited:
  more refreshes, never fewer).
- Extra REFs after an exit and the groups: JESD79-4 "Fine Granularity Refresh Mode", self-refresh
  entry and exit, asks for two extra REF2x (four REF4x) after an exit only when the REF2x
  (REF4x) since the last exit, REF1x or MRS setting the mode were not a multiple of two (four)
  at the entry. With the groups above the count at an entry is always such a multiple, so the
  extra ones are not required by that rule; the controller still issues them, for the internal
  refresh an exit may cut (rule 3).

Interfaces
----------

================ ==========================================================================
Group            Signals
================ ==========================================================================
Configuration    cfg_timing (tREFI only), cfg_ref_en, cfg_ref_postpone_max (REF.postpone_max),
                 cfg_fgr_mode (the active fine-granularity mode), cfg_zq_en, cfg_zq_interval
                 (REF.zq_interval)
State            init_done, rank_sr (per rank, from ``fl_power``: in self-refresh),
                 rank_sre_pend (per rank, from ``fl_power``: SRE requested), rank_pend
                 (per rank: some entry of the rank queued, ``fl_rdq``/``fl_wrq``)
Queues           rq_hit, rq_bank, wq_hit, wq_bank (per-entry row-hit bits and banks, the
                 scheduler's export of ``fl_rdq`` and ``fl_wrq``)
Command bus      cmd_row_valid, cmd_row_type, cmd_row_rank (row slot)
Requests         ref_req, ref_force, zq_req (per rank, to ``fl_sched``)
Power            maint_due, sre_block (per rank, to ``fl_power``)
Status, events   ref_pending (4 bits per rank, REF_STATUS), ev_refresh (one pulse per REF)
================ ==========================================================================

All outputs are registered levels; there is no handshake: a REF or ZQCS/ZQCL of the rank on
the command bus is the acknowledge.

Function and latency
--------------------

Per rank an interval timer counts DRAM clocks (four per cycle, the remainder kept so that the
intervals do not drift) while initialization is done and refresh is enabled, and holds while
the rank is in self-refresh. It starts from zero when init_done or ref_en rises (rank 1 half an
interval in); a self-refresh exit does not restart it. Each expiry adds one owed refresh, each
REF of the rank that is not one of the extra ones after an exit removes one (saturating at 63
and 0). A REF counts as an extra one while some are open, unless ref_force is high in its
cycle: then it removes an owed refresh and the extra ones stay open.

- maint_due: a refresh is owed, the extra refresh after an exit is open, a group is open, or a
  ZQCS is owed.
- sre_block: the extra refresh is open, a group is open, a ZQCS is owed, ref_force, or one
  refresh less than the limit is owed and the interval expires within the next five cycles
  (the power manager shows an SRE only while sre_block was low in the cycle before, the
  scheduler issues it the cycle after its pick, and an expiry in the SRE's own bus cycle still
  counts, so sre_block must be high from two cycles before the expiry; formed from the
  registered timer and registered, that takes four cycles, and five leave one to spare).
- ref_req: ref_force; or a refresh is owed, no SRE of the rank is requested and the rank is in
  an idle slot (nothing of the rank queued, or at least half the limit owed, no queued entry
  of the rank a row hit and an ACT of the rank since its last REF); or the extra refresh is
  open, no queued entry of the rank is a row hit, and nothing of the rank is queued or an ACT
  of the rank or a self-refresh exit came since its last REF; or a group is open and nothing
  of the rank is queued.
- ref_force: the owed count is at the limit P (values above 8 taken as 8). One forced refresh
  brings it below P and releases the rank; the others wait for idle slots again (rule 7).
- With P = 0 the owed count starts at one, so that each refresh is due at the start of its
  interval.
- zq_req: rule 4 (the ZQCS after an exit only while nothing of the rank is queued); cleared,
  with the owed ZQCS, by a ZQCS or ZQCL of the rank on the bus.

A REF on the bus in cycle t lowers ref_req and maint_due (nothing more owed) in cycle t + 1;
ev_refresh pulses in t + 1. Below half the limit any queued entry of the rank, from half the
limit a row hit of the rank visible on ``q_hit`` (or, with no ACT of the rank since its last
REF, any queued entry of it) in cycle t lowers an unforced ref_req in t + 1. The ACT flag is
taken from the cycle after the ACT (when ``q_hit`` shows it), and a REF in cycle t clears it for
the request of t + 1; a self-refresh exit sets it. A refresh that the scheduler has started is
dropped while ref_req is low (``fl_sched_maint``), so a hit that appears before the PREA takes
the rank back. The scheduler keeps a refresh it started (idle slot, extra or group) also when
an urgent read of the rank reaches the queue afterwards; so with work of the rank queued no
unforced ref_req is high while the rank's last REF is in its tRFC (no ACT can come then), and
an urgent read that arrives during a REF waits for that REF only.

Refresh deadline
----------------

Per rank, with A(T) the time awake (initialization done, not in self-refresh) up to T: REFs
issued while awake >= floor(A(T) / tREFIx) - (P << fgr_mode) at every clock, tREFIx being
tREFI >> fgr_mode (in 1x: floor(A(T) / tREFI) - P). The timer runs exactly while the
rank is awake (it starts at most a few cycles after init_done, and holds from the cycle after
SRE to the cycle after SRX), ref_force is raised at the P-th owed expiry, one interval before
the deadline's next step, so the deadline holds as long as a forced refresh (urgent reads of
the rank served first for at most 64 cycles, ``doc/units/sched.rst`` "Maintenance", the rank's
open banks closed under tRAS, tRTP and tWR, PREA, tRP, REF) takes less than tREFIx minus that
start delay. The extra REF after each exit only adds to the count.

State
-----

Per rank: run flag, self-refresh flag of the cycle before, interval accumulator (17 bits), owed
count (6 bits), extra-refresh count (3 bits), group count and REFs ahead (2 bits each), force
flag, request flags, ACT-since-REF flag, ZQ refresh count (16 bits), ZQCS owed and after-exit
flags and ZQ request. Shared: the mode of the cycle before (2 bits, for the conversion at a
change). The interval (tREFI >> mode, at least 4 nCK), the force threshold and the half-limit
threshold are registered from the configuration; they change only in self-refresh or before
initialization.

Verification
------------

Figures of the tests named, from ``dv/run.py -c <configuration> -t <tests> -j 3`` (fixed seeds
of the list), on three trees: before (a refresh waits until nothing of the rank is queued, a
fixed 32-cycle urgent window), "from 1" (the misses-only slot from the first owed REF, with the
urgent change of ``fl_sched_maint``) and after (the misses-only slot from half the limit, the
rules above). "Postponed" is the device model's count of postponed refreshes at each REF
(test-plan cover point ``fl.refresh.postponed``, value: number of REFs; the performance tests
run without the cover points). Not run on the "after" tree: ``make test`` as a whole and
``make coverage``.

.. list-table::
   :header-rows: 1

   * - Test, configuration
     - Before
     - From 1
     - After
   * - test_perf_urgent, camera-soc
     - fails: worst 134.4 (sideband), 204.0 (port marked urgent); without a REF 91.2 / 87.2;
       background utilization 0.596 / 0.588
     - passes: 134.4, 155.2; 91.2 / 87.2; 0.596 / 0.589
     - passes: the same as from 1
   * - test_perf_adaptive, camera-soc
     - in-order 0.276, row-hit-first 0.468, adaptive 0.696 (2.52 x)
     - 0.276, 0.640, 0.714 (2.59 x)
     - 0.276, 0.468, 0.696 (2.52 x)
   * - test_qos_sched, doorbell-cam
     - passes; high-QoS worst 335.2 without, 322.4 with SCHED.qos_en
     - fails: 420.8 without, 476.0 with
     - passes: 335.2, 322.4
   * - test_perf_seq, camera-soc
     - 0.910, 2 REFs in the window
     - 0.910, 2 REFs
     - 0.910, 2 REFs
   * - test_bandwidth, camera-soc
     - known failure 0.608; postponed 0: 3
     - known failure 0.608; 0: 3
     - known failure 0.608; 0: 3
   * - test_refresh_postpone8, camera-soc
     - deepest 8, 7 REFs at the limit with hits; 6: 1, 7: 8, 8: 2
     - deepest 8, 5 at the limit with hits; 5: 1, 6: 1, 7: 11
     - the same as from 1
   * - test_refresh_postpone8, doorbell-cam
     - deepest 8, 30 at the limit with hits; 3: 3, 4: 1, 5: 2, 6: 3, 7: 3, 8: 30
     - fails: deepest 1; 1: 45
     - fails: deepest 4; 1: 2, 2: 2, 3: 6, 4: 35
   * - test_race_refresh, camera-soc
     - 5 at the limit with hits; 1: 1, 2: 8, 3: 2
     - 6; 0: 1, 1: 1, 2: 7, 3: 3
     - the same as from 1
   * - test_race_refresh, doorbell-cam
     - 4 at the limit with hits; 1: 5
     - 4; 1: 5
     - 4; 1: 5
   * - test_refresh, camera-soc
     - 0: 7, 1: 12, 2: 6
     - 0: 7, 1: 11, 2: 6
     - 0: 7, 1: 11, 2: 6
   * - test_refresh, doorbell-cam
     - 1: 7, 2: 17
     - 1: 15, 2: 7
     - 1: 15, 2: 7
   * - test_random, camera-soc / doorbell-cam
     - 0: 4, 1: 3 / 1: 2
     - 0: 4, 1: 3 / 1: 2
     - 0: 4, 1: 3 / 1: 2
   * - test_power, camera-soc / doorbell-cam
     - 0: 44, 1: 3 / 0: 17, 1: 3
     - 0: 45, 1: 3 / 0: 19, 1: 3
     - 0: 45, 1: 3 / 0: 19, 1: 3
   * - test_refresh_fgr, camera-soc
     - passes; 0: 1, 8 or more: 198
     - passes; 0: 1, 8 or more: 194
     - passes; 0: 1, 8 or more: 194
   * - test_refresh_fgr, doorbell-cam
     - passes; 3: 1, 8 or more: 98; 4x: 63 REFs in 63.3 intervals
     - passes; 0: 1, 1: 5, 8 or more: 94; 4x: 65 in 65.0
     - passes; 3: 1, 7: 1, 8 or more: 94; 4x: 54 in 61.9
   * - test_sr_refresh_debt, test_perf_wake, both
     - pass; wake worst 156 / 156
     - the same
     - the same

Also run on the "after" tree: test_latency and test_urgent_hol pass in both configurations,
test_mut_sr_timer_hold, test_qch_autosr and test_mut_lowpower at doorbell-cam, and
test_qos_sched at camera-soc fails with its listed known failure (mean 172.4 to 128.0, worst
339.2 to 348.0). On the "from 1" tree also test_smoke, test_qchannel, test_race_quiesce,
test_race_table, test_timing_apply, test_sched_policy, test_freq_switch, test_apply_seq,
test_mut_lowpower, test_mut_sr_timer_hold, test_qch_autosr and test_urgent_hol passed in both
configurations.

The test_refresh_postpone8 figures of the table are those of its earlier traffic (random INCR bursts
of at most four beats and WRAP bursts, 90 % reads). At doorbell-cam its REFs went at 4 owed (half
the limit), each with 11 to 16 of the test's read bursts outstanding to the row it closes. None of
them was a queued row hit when the REF was requested (an unforced REF is requested only then, rule
6): they were at the ports or not yet in the queues, whose eight read entries two ports of four
bursts refill more slowly than the row hits are served, while the queued entries left were misses
(the queue contents at the REFs were not traced). The race of the statement of work ("the refresh
postponement limit reached while row hits are pending") needs traffic that keeps a row hit of the
rank queued in every cycle for four more intervals. A port that reads INCR lines does not: the
64-bit ports of doorbell-cam take a 32-byte line in four R beats at 500 MHz, 0.625 line per core
cycle for both, against one line per cycle from the DRAM (a variant of the test with INCR reads of
up to 2 KB into the two banks of row 0, not in the suite: deepest 7, no REF at the limit, most REFs
at 4). The test now reads with FIXED bursts of 16 beats, each beat a DRAM read of the line (one R
beat per read), every port in one row of its own bank of bank group 0, so the ports ask for more
than the tCCD_L-spaced reads of one bank group give, and the read queue is kept filled with
entries to the open rows (test plan; the queue contents were not traced). With it
(``dv/run.py -c doorbell_cam -t test_refresh_postpone8,test_race_refresh``, then
``-c camera_soc``; "deepest" is the test's pending count, "postponed" the device model's count
at each REF, the cover point's bins) doorbell-cam: deepest 8, 51 REFs at the limit with row
hits pending, postponed 1: 7, 2: 1, 3: 2, 4: 2, 5: 2, 6: 2, 7: 4, 8: 51 (the values below 8
from the end of the traffic and the idle tail); camera-soc: deepest 8, 20 REFs at the limit
with row hits pending (17 of rank 1, 3 of rank 0; most of rank 0's REFs go at 7), postponed
0: 4, 1: 7, 2: 3, 3: 3, 4: 3, 5: 12, 6: 17, 7: 47, 8: 3 (the device model counts rank 1's
intervals from the end of initialization without the half-interval stagger, so rank 1's REFs
at the limit show as 7 there). test_race_refresh is unchanged (doorbell-cam postponed 1: 5,
camera-soc 0: 1, 1: 1, 2: 7, 3: 3). A copy of the test whose traffic pauses for 1,600 cycles
after every 400 (the ports' bursts completed, the rank idle) fails its limit check (deepest 2);
one with a 300-cycle idle tail fails the pay-back check (postponed 3 and 2 at the tail's REFs);
and the test fails its pay-back check (postponed 4, 8 and 8 in the tail) on a copy of
``fl_refresh`` whose idle slot lacks the "nothing of the rank queued" term (``dv/run.py
--replace``), while its limit check passes there. None of the copies is in the suite.

Measured after the change of "Extra REFs of an exit and the forced refresh" (``dv/run.py -c
camera_soc -t test_perf_urgent_fgr --seed S``; worst display read, AR to RLAST in core cycles,
for 2x sideband, 2x port marked urgent, 4x sideband, 4x port marked urgent; the test passes at
every seed listed):

====== ================================ ============================================
Seed   After                            Before
====== ================================ ============================================
611    148.0, 150.4, 124.0, 95.2        148.0, 150.4, 119.2, 103.2 (README figures)
612    144.0, 136.8, 116.0, 122.4       144.0, 136.8, 162.4 (fails), 96.8
613    135.2, 135.2, 124.8, 94.4        not run on this tree
614    136.0, 133.6, 110.4, 118.4       not run on this tree
615    144.8, 134.4, 134.4, 106.4       not run on this tree
616    143.2, 154.4, 130.4, 113.6       not run on this tree
====== ================================ ============================================

Background utilization of the other five ports 0.59 to 0.65 in every phase. Also run after the
change, at the suite's seeds: camera-soc test_refresh, test_refresh_fgr (2x: 18 and 19 REFs of
ranks 0 and 1 in 32.2 intervals; 4x: 60 and 60 in 64.2), test_refresh_postpone8 (deepest 8, 22
REFs at the limit with row hits pending), test_race_refresh (6 at the limit with hits) and
test_sr_refresh_debt pass; test_perf_urgent fails with its known failure and the figures of the
README (171.2 sideband, 143.2 port marked urgent, 100.0 / 91.2 without a refresh). doorbell-cam
test_refresh, test_refresh_fgr (4x: 55 REFs in 62.7 intervals), test_refresh_postpone8
(deepest 8, 51 at the limit with hits), test_race_refresh (4) and test_sr_refresh_debt pass.
``make lint`` and ``make elab`` pass. Not run on this tree: ``make test`` as a whole, ``make
coverage`` and the mutants.

Not implemented
---------------

- Per-bank refresh (next release) and the on-the-fly fine-granularity modes.
- Refresh ahead of time beyond the completion of a group (pulling in refreshes while idle):
  at most three REFs are ahead, and only to complete a group.
- ZQCL is issued only by the initialization sequence; periodic calibration uses ZQCS.
