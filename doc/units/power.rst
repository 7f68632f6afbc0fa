Power manager (fl_power)
========================

Overview
--------

``fl_power`` owns the AMBA Q-channels (one per port, one for the controller), the low-power
state of each rank (precharge power-down and self-refresh), the DFI low-power handshake and the
clock enables of the top level's gates (section "Clock gating"): the port core sides and the
unit clock (arbiter, mappers, write buffer, queues, ROB, scrubber) stop in a Q-channel quiesce,
the scheduler, bank machines and timing checker, refresh engine, DFI datapath and init
sequencer while ctrl_sleep is high (every rank in self-refresh with nothing to do). The
register file and this unit take the core clock and gate groups of their own flops.

Files: ``rtl/power/fl_power.v``, ``fl_power_qch.v`` (one Q-channel), ``fl_power_rank.v`` (one
rank), ``fl_power_freq.v`` (frequency change sequencer).

Inputs beside the Q-channels, the port and queue status and the DFI low-power signals:
cfg_timing (tCKSRE and tCKSRX only), hold_awake (``fl_init``'s init_mrs_busy: no power-down or
self-refresh entry while high), rank_pend (work queued per rank) and maint_due (per rank, from
``fl_refresh``: a refresh or ZQCS owed), test_en (forces this unit's clock gates on). port_stop
(per port) is a register.

Q-channel
---------

The device side follows the four-phase handshake of the AMBA Low Power Interface Specification
(Q-Channel: handshake, interface states, device reset). QREQn (asynchronous) is synchronized at
the top by ``fl_sync_bit``; that synchronizer is not reset, so it carries the pin's level
through the core reset (the core reset synchronizer holds the internal reset for its two
stages after ``core_rst_n`` rises, and the reset lasts at least 16 cycles). QACCEPTn, QDENY and
QACTIVE are core-domain registers.

====================== ====================================================================
State                  Behaviour
====================== ====================================================================
RUN                    QREQn high, QACCEPTn high. QREQn low: REQUEST
REQUEST                the interface takes no new AR/AW (port_stop); accepted transactions
                       complete. Done within PWR0.q_timeout cycles: STOPPED, else DENIED
STOPPED                QACCEPTn low; clock gated if CTRL.cg_en. QREQn high: EXIT
EXIT                   clock running again; QACCEPTn rises once the interface works
DENIED                 QDENY high; traffic resumes; QDENY falls after QREQn rises
====================== ====================================================================

Rules:

1. Reset (AMBA Low Power Interface Specification, Q-Channel, device reset). In reset QACCEPTn
   and QDENY are low, from the third core clock edge at which ``core_rst_n`` is low (integration
   guide, "Resets": the reset synchronizer's two stages, then these registers), and the state
   follows the synchronized QREQn: a channel whose QREQn is low at the reset exit leaves reset
   in STOPPED (quiescent: its port takes nothing, its clock is gated with ``CTRL.cg_en``); one
   whose QREQn is high leaves it in EXIT and goes to RUN, raising QACCEPTn, in the first cycle
   after the reset. A reset never draws a QDENY.
   port_stop is high in reset (STOPPED and EXIT both stop the port). A port's core side reports
   idle from the core reset until the end of the reset handshake that follows it (the port
   domain is held through it and has taken nothing), so a port quiescent from reset is idle
   and stopped at once. A controller channel held low from reset is STOPPED with the DRAM not
   yet initialized: the ports take nothing and, with ``CTRL.cg_en``, the unit clock is gated,
   so training (which reads through the queues) can only run after QREQn rises; the
   initialization sequence itself runs on the free clock. No test holds the controller's QREQn
   low from reset (``test_qch_tied_low`` does it for a port), and the controller channel's
   checker, whose idle condition includes every rank in self-refresh, would flag it.
2. A request (QREQn falling in RUN) that comes before initialization is done is not denied for
   that reason. A port's channel handles it at once (a port has nothing to complete before it
   has taken a request). The controller's channel waits in REQUEST, its timeout not counted,
   until initialization is done, then drains and puts every rank into self-refresh as for any
   request. Work outstanding that cannot complete is still denied at the timeout.
3. port_stop is a core-domain register (it crosses into the port clock through
   ``fl_sync_bit`` inside ``fl_axi_port``): one cycle after the channel leaves RUN. A port's
   channel is done only when port_stop is already high and the port reports idle under it (the
   port acknowledges the stop through its own crossing before it reports idle).
4. An exit from quiesce (controller channel in EXIT) is a wake demand to every rank: it leaves
   power-down or self-refresh and restarts the idle counters, whatever the idle thresholds.
   Without it the idle counters, which ran through the quiesce, would keep the ranks in
   automatic self-refresh while every port is still held stopped.

Verification: ``dv/formal/fl_power_qch`` proves (``abc pdr``) on ``fl_power_qch``, with the
controller's rules on QREQn assumed, the device's handshake rules of the Q-Channel: QACCEPTn
and QDENY never low and high together, QACCEPTn falls only while QREQn and QDENY are low and
after done, rises only while QREQn is high and QDENY low, QDENY rises only while QREQn is low
and QACCEPTn high and falls only while both are high, the interface stopped while QACCEPTn is
low, quiesced only in Q_STOPPED; a cover task reaches every state. Its task ``reset_rule``
proves the device reset rule. The same properties are concurrent SVA in
``dv/assertions/fl_power_qch_chk.sv``, bound into every instance; ``fl_qch_chk`` checks the pins (``doc/testplan.rst``).
``dv/assertions/fl_power_drain_chk.sv``, bound into ``fl_power``, checks the controller
channel's drain: the quiesce's self-refresh request (ctrl_sr_req_reg) rises, and QACCEPTn
falls, only after a cycle with every port stopped and idle and every queue, the write buffer,
the ROB, the scheduler, the DFI datapath and the scrubber idle, and that maint_hold is high
while QACCEPTn is low. ``dv/assertions/fl_scrub_hold_chk.sv``, bound into ``fl_scrub``, checks
that no scrub read or write-back is shown under maint_hold unless it was shown and not taken in
the cycle before, and that a shown request stays valid with its address until taken.

A port's channel is done when the port has no open burst and its FIFOs are empty. The
controller's channel stops every port, waits until every queue, the write buffer, the ROB, the
scheduler, the DFI datapath and the scrubber are idle, then puts every rank into self-refresh;
it is done when all ranks are in self-refresh and none is leaving it. A rank that is already in
self-refresh when the request comes (automatic entry) stays there during the drain: only queued
work for the rank wakes it.

Maintenance hold. maint_hold, a register of this unit, is high from the controller channel's
request (QREQn low seen after its synchronizer: REQUEST) until its wake is done (back in RUN:
not every rank in self-refresh and none leaving it), whatever CTRL.cg_en, while a frequency
change is busy, and from the core reset until the channel first reaches RUN (its reset value is
1). Under it the maintenance requester (``fl_scrub``) starts no scrub read and
offers no write-back of a corrected line (ECC unit page, "Background scrubber"). A scrub request
already shown to the arbiter stays valid until taken, and a read in flight completes with its
line taken, both within the drain; a write-back owed under the hold is no outstanding work (the
drain does not wait for it) and is offered after the wake. Training requests (before
init_ready) are not held. So nothing enters the queues from the accept until QREQn rises, and
no rank leaves self-refresh before it. Nothing else starts DRAM work there either: refresh and
ZQCS are frozen in self-refresh and not issued to a rank out of its active state; a post-apply
list starts only for a rank out of self-refresh, and CTRL.timing_apply and CTRL.map_apply only
load registers; no controller update starts while every rank is in self-refresh, and a PHY
update is a DFI handshake only; power-down is not entered (every rank is in self-refresh); a
frequency change requested in STOPPED or EXIT waits in its drain until RUN ("Frequency
change"), and one requested in REQUEST denies the quiesce.

Queued writes are kept out of a quiesce's self-refresh by more than the drain condition:

- the drain condition itself: wrq_empty and wb_idle (a write-queue entry is a write-buffer
  line, ``fl_wrq``: the line is taken no later than the entry and freed after it, so either
  term alone keeps the request behind the queued writes);
- each rank's entry condition (``fl_power_rank`` pending, rank_pend from ``fl_ddrc_queue``: an
  entry of the rank in the read or the write queue), so a rank's SRE waits for its writes even
  once the self-refresh request is up;
- ``fl_refresh`` sre_block after a self-refresh exit: the ZQCS owed after the exit is issued
  once no entry of the rank is queued (rank_pend, the same signal), and no SRE goes while it is
  owed (``doc/units/refresh.rst``, rules 2 and 4); so in a quiesce soon after a wake the SREs
  also wait for the queued writes.

sched_idle does not cover the write queue: an entry waiting for its fill is off q_valid from its
fill RD until the fill data is merged (queue unit page, "Fill"), and no scheduler candidate shows
it. With wrq_empty and wb_idle both left out of the drain condition (a planted copy), the
self-refresh request rose with partial lines in the write queue and sched_idle high, and the
ranks' entry conditions then held the SREs until the writes were in DRAM, so the pins and the
DRAM contents showed nothing; ``fl_power_drain_chk`` fails on it (``doc/testplan.rst``,
planted faults of the state tests). A write burst whose AW was accepted but whose
data never arrives keeps the port busy: the quiesce is denied at the timeout, nothing is lost.
QACTIVE is high while the interface has work or a new AR/AW is seen at a stopped port.

Rank low-power states
---------------------

Per rank an idle counter counts cycles without activity. Activity is traffic from the ports:
work queued for the rank while some port has work outstanding or the scrubber is idle, or a
wake demand (rule 4 above). Scrub reads alone (scrubber busy, every port idle) are work, not
activity: they leave power-down and self-refresh and delay an entry, but do not restart the
count, so a background scrub does not keep the ranks out of the low-power states.

ACTIVE to power-down (PDE) after PWR0.pd_idle idle cycles when CTRL.pd_en; to self-refresh (SRE)
after PWR1.sr_idle idle cycles when CTRL.sr_en, on CTRL.sw_sr_req, or for the controller quiesce.
An entry needs, besides: no work queued for the rank and hold_awake low (``fl_init`` runs its
mode-register list after a self-refresh exit). A power-down entry needs no maintenance owed
(``fl_refresh`` maint_due: a refresh owed, the extra refresh after a self-refresh exit, a
ZQCS). A self-refresh entry needs none of the maintenance that must come before it
(``fl_refresh`` sre_block: the extra refresh after the last exit, a ZQCS, a refresh at the
postponement limit, or one refresh less than the limit owed with an interval expiring within
five cycles); refreshes owed below the limit go into self-refresh with the rank, frozen,
and are paid after the exit (``doc/units/refresh.rst`` rule 2). An SRE request is shown only
while sre_block was low in the cycle before (from registers: no path from ``fl_refresh`` to
the scheduler's pick); one waiting for its pick (for the tRFC of the exit's REF, the tZQCS of
its ZQCS) is withdrawn in the cycle after sre_block rises (the rank returns to ACTIVE, the
forced REF goes, the entry is decided again); a pick in the cycle before is acknowledged then
and the SRE issued. So
no SRE is issued with a refresh at the limit owed (``test_sre_at_limit``). No entry of either kind is
made in the first cycle back in ACTIVE after an SRX: ``fl_refresh`` sees the exit a cycle late,
so its sre_block and maint_due for the extra refresh and the ZQCS rise only in the second.
So a rank gets at least one REF between a self-refresh exit and the next entry (JESD79-4
"Self-Refresh Operation"). The ZQCS owed goes before an unforced REF (scheduler unit page), so
a quiesce soon after a wake does not wait for the owed refreshes below the limit. While a
rank's SRE is requested (sre_pend, to ``fl_refresh``) no idle-slot refresh of it starts; one
already started (PREA or REF under way) completes first. Power-down is left (PDX) for queued
work, a wake demand, owed maintenance, or on the way to self-refresh. A due refresh or ZQ
calibration delays an entry but does not restart the idle count (with the reset values sr_idle
is far above tREFI, and self-refresh would otherwise never be reached). Self-refresh is left
(SRX) for queued work, a wake demand, or when its request drops. With two ranks the two ranks'
maintenance before an entry runs in parallel when neither has work queued (the refresh stagger
applies only to a rank with work queued, ``doc/units/refresh.rst`` rule 8), so after a wake the
next entry comes about sr_idle, or the tRFC of an idle-slot REF started before it, after the
traffic (``test_sr_refresh_debt`` bounds it at sr_idle + 400 cycles). The scheduler closes open banks (PREA) before PDE and
SRE and issues the commands; fl_bank enforces tCKE, tXP, tCKESR, tXS and tXSDLL; the refresh
engine freezes its interval timer and owed count in self-refresh.

DFI low-power handshake and DRAM clock
--------------------------------------

When every rank is in self-refresh, dfi_lp_ctrl_req and dfi_lp_data_req rise with
dfi_lp_wakeup from PWR1. dfi_dram_clk_disable rises once dfi_lp_ack is high and at least tCKSRE
(timing field CKSRE, nCK) has passed since the last rank's SRE: JESD79-4 "Self-Refresh
Operation" (self-refresh entry and exit with clock stop) keeps the clock valid for tCKSRE after
SRE. When a rank wants to leave, the requests and dfi_dram_clk_disable fall, and SRX is
requested only after dfi_lp_ack has fallen and at least tCKSRX (field CKSRX, nCK) has passed
since dfi_dram_clk_disable fell (the clock runs stable for tCKSRX before CKE rises). Both are
counted in core cycles, so they hold whatever the PHY's acknowledge delay: tCKSRE as
ceil(n / 4) + 1 cycles from the cycle after SRE is on the command bus (the DFI register adds a
cycle more); tCKSRX as ceil(n / 4) - 2 cycles (at least 0) from the fall of
dfi_dram_clk_disable to the SRX request, which reaches the DFI three cycles later at the
earliest (scheduler stages 1 and 2, DFI register), so that the exit is not lengthened where the
PHY's release is slower. Power-down does not use the
handshake.

Frequency change
----------------

Two timing sets and a DRAM frequency change (``rtl/power/fl_power_freq.v``, registers in
``rtl/regs/fl_regs_fsp.v``; register map, "Frequency change"). Set 0 is the shadow timing set
(T_SHADOW), set 1 is T1_SET; each set has a mode-register list (FSP_SEQ0, FSP_SEQ1, INIT_SEQ
entry format, FREQ_CFG.seq0_len / seq1_len entries run) and a dfi_frequency index
(FREQ_CFG.freq0, freq1). FREQ_STAT.active names the set in T_ACTIVE; dfi_frequency is held at
its index (DFI specification, "Frequency Change"). CTRL.timing_apply loads the shadow registers
of the active set (T_SHADOW while set 0 is active, T1_SET while set 1 is), with the post-apply
list APPLY_SEQ as before. Nothing of this runs at reset: FREQ_STAT.active is 0 and the
controller behaves as without the feature.

A write of FREQ_CTRL with req set starts a change to FREQ_CTRL.target:

1. target equal to the active set: nothing changes; IRQ_RAW.freq_done at once. A request before
   initialization is done is refused (step 2's answer); a request while FREQ_STAT.busy is
   ignored.
2. Check. FREQ_STAT.busy rises; the target set and its list are checked exactly as a timing-set
   apply checks the shadow set (register map, "Timing set": the datapath limits of
   ``fl_defs.vh``, no zero column spacing or refresh fields, fields within the counters, list
   ops MRS, ZQCL, WAIT, END). Outside them: FREQ_STAT.refused and IRQ_RAW.freq_refused, busy
   falls, nothing else changes.
3. Drain. Every port is held by back-pressure (port_stop, the path of the controller
   quiesce: AWREADY and ARREADY low, accepted bursts complete), and the controller waits until
   every port, queue, the write buffer, the ROB, the scheduler, the DFI datapath and the
   scrubber are idle and no post-apply list runs; the scrubber starts nothing new while
   FREQ_STAT.busy (maint_hold, "Q-channel"). If the controller Q-channel is in its stopped or
   exit state when the request comes, the change waits until it is running again. While
   FREQ_STAT.busy every Q-channel (ports and controller) answers a new request with QDENY, and
   a controller request still draining (REQUEST) is denied too.
4. Self-refresh. Every rank is put in self-refresh through the normal entry path (PREA, SRE,
   owed maintenance first); the change goes on once every rank is in self-refresh, the DFI
   low-power handshake has been acknowledged and the DRAM clock is stopped, tCKSRE after the
   last SRE. From here until step 6 no rank leaves self-refresh (queued work waits).
5. PHY handshake (DFI specification, "Frequency Change Protocol"). dfi_frequency takes the
   target's index and dfi_init_start rises. The PHY drops dfi_init_complete, changes the clocks
   (the system changes the core and DRAM clocks together, keeping 1:4) and raises
   dfi_init_complete when it runs at the new frequency; the controller then drops
   dfi_init_start. The low level of dfi_init_complete inside the handshake is no PHY loss
   (IRQ_RAW.phy_lost is not set for it). Time-out: if dfi_init_complete has not fallen and
   risen again within FREQ_CFG.timeout x 1,024 core cycles (0 counts as 256) of the rise of
   dfi_init_start, dfi_init_start drops, dfi_frequency returns to the old index, FREQ_STAT.timeout
   and IRQ_RAW.freq_timeout are set, the old set stays active, the ranks are woken and leave
   self-refresh with it (step 6 without the load, the list and the refresh restart), and busy
   falls and the ports reopen at once. dfi_init_complete still low after the time-out is a PHY
   loss (IRQ_RAW.phy_lost; no command, so no self-refresh exit, until it rises again): the
   ranks leave self-refresh once the PHY is back.
6. Load and exit. The target set becomes the active set in one cycle (T_ACTIVE reads it,
   FREQ_STAT.active = target), the ranks leave self-refresh with its tXS and tXSDLL (the DFI
   low-power release and tCKSRX first), and each rank, as it leaves, gets the target's
   FSP_SEQ list (MRS to that rank with tMRD between MRS and tMOD after the last, as the
   post-apply list) followed by a ZQCL (tZQCL of the new set) before any other command.
7. Once every rank is out of self-refresh and every list and ZQCL is done, the refresh interval
   timers restart from zero with the new tREFI (owed refresh counts are kept), the ports reopen,
   busy falls and IRQ_RAW.freq_done is set.

Timings across the change. A bound that runs in DRAM clocks while the clock period changes is
a different time after the change. JESD79-4, "Input Clock Frequency Change", keeps the
self-refresh entry and exit rules for a change, and "Self-Refresh Operation" allows SRE only
from the idle state: every bank precharged with tRP met and every earlier bound (tRFC, tMOD,
tMRD, tZQCS, tZQCL) met. So:

- Before the clock changes: each rank's SRE of step 4 waits, like every SRE, until the old set's
  REF -> any (tRFC of the active refresh mode), MRS -> any (tMOD), ZQ -> any (tZQCS, tZQCL) and
  PRE -> any (tRP, and the ACT/RD/WR bounds of the internal precharges) have passed on the
  rank's counters (``fl_bank``); nothing is issued to a rank between its SRE and the change.
  dfi_init_start rises only after every rank's SRE and tCKSRE, so no bound of the old set
  runs across the change.
- After the clock changes: the SRX of a rank also waits until the clocks counted since its last
  REF, MRS, ZQCS and ZQCL (four per core cycle, across the change, never more than the real
  count) reach the new set's tRFC, tMOD, tZQCS and tZQCL. A speed-up makes these bounds more
  clocks than before; a device that counts the bound in clocks of the new frequency sees it
  met at the SRX. In a self-refresh without a change the SRE already waited for the same
  bounds; the count starts in the command's cycle, so there it adds at most three cycles. The wake of step 6 starts three cycles
  after the load, when the bank checker's distances and this readiness come from the new set;
  until then no rank leaves self-refresh.

While FREQ_STAT.busy, writes to T_SHADOW, T1_SET, FSP_SEQ0, FSP_SEQ1 and FREQ_CFG are refused
(PSLVERR, IRQ_RAW.apb_err, register unchanged): the set checked in step 2 is the set loaded in
step 6, and the list and indices do not change under the sequencer. A CTRL.timing_apply pending
during a change waits for the next self-refresh after it.

The time of a switch, from the FREQ_CTRL write to the first DRAM command after it, is drain +
self-refresh entry + the PHY's handshake + tXS + list + tZQCL. ``make bench`` reports it as
measured by ``test_freq_smoke`` (figures freq_switch_to_set1_cycles and
freq_switch_to_set0_cycles: the FREQ_CTRL write to the first read or write command after the
change, with traffic held at the ports and the PHY model's handshake of about 45 cycles).

Clock gating
------------

Every gate is ``fl_clk_gate`` (``rtl/tech``) with the top level's ``test_en``, which forces it
open; every enable is ORed with the synchronous reset, so a reset runs every clock.

================== ==================================================== ======================
Gate               Enable (an OR of registers or decodes of registers)  Flops
================== ==================================================== ======================
port p (top)       port_clk_en[p]: low once the port's Q-channel, or    port core side
                   the controller's, is quiescent and CTRL.cg_en
unit (top)         unit_clk_en: low once the controller's Q-channel is  arbiter, mappers,
                   quiescent and CTRL.cg_en                             write buffer, queues,
                                                                        ROB, scrubber
scheduler (top)    not ctrl_sleep, or an arbiter grant                  scheduler
bank, refresh      not ctrl_sleep                                       bank machines, refresh
DFI (top)          not ctrl_sleep, or ECC_INJ.arm                       DFI datapath
init (top)         not ctrl_sleep, a register-file pulse, a PHY         init sequencer
                   request or acknowledge, init-complete low
register file      ``doc/units/regs.rst``, "Clock gating"               register groups
idle counter of    not saturated, or a restart (activity, wake, not     24-bit idle counter
rank r             enabled)
frequency change   a change busy, FREQ_CTRL.req (a register), or list   state, sets, counters
                   still high                                           of ``fl_power_freq``
================== ==================================================== ======================

The gates inside this unit do not depend on CTRL.cg_en: they stop flops that would hold their
value anyway, so they act as the enables of those flops. The idle counter of a rank stops once
saturated (2^24 cycles without activity, about 42 ms at 400 MHz: in a long self-refresh or
power-down); its enable is the counter's own change condition, and activity (work queued for
the rank, an OR over the queue entries, and the ports' idle flags) is the longest enable cone
of the unit: a timing risk at the gate's latch to be checked after placement. The frequency
change sequencer holds its state in idle; its counters are reloaded in the states before they
are read, and its event pulses, dfi_init_start and dfi_frequency (which follows FREQ_CFG in
idle) stay on the core clock. A wake of the frequency sequencer is FREQ_CTRL.req, a register
pulse that opens the gate in its own cycle.

Not gated, with the reason: the Q-channel state machines (``fl_power_qch``: 21 flop bits per
channel, and the unit is proved by SymbiYosys in ``dv/formal/fl_power_qch``, whose harness has
no clock gate), the rank state machines (3 bits each, they follow pending and wake in every
state), the request mux, the clock enables and ctrl_sleep, the DFI low-power requests and the
tCKSRE and tCKSRX counters (their loads follow the timing set every cycle).

Gated fraction of the flop bits, ``make -C syn clock-gating`` (Yosys on the RTL with the generic
cells, ``syn/clock_gating.tcl``; RAM arrays counted as flops):

============== ============================== ==============================
Configuration  Before (register file, power   After
               manager on the core clock)
============== ============================== ==============================
camera-soc     156,428 of 177,351 (88.2 %)    162,742 of 177,351 (91.8 %)
doorbell-cam   33,077 of 42,188 (78.4 %)      38,597 of 42,188 (91.5 %)
============== ============================== ==============================

The difference is the gates of the register file (6,235 flop bits at camera-soc, 5,465 at
doorbell-cam; ``doc/units/regs.rst``) and of this unit: the idle counter of each rank (24 bits)
and the frequency sequencer (31 bits), 79 bits at camera-soc (two ranks), 55 at doorbell-cam.
The report counts flop bits behind a gate, not the time a gate is closed: a gate whose enable
is mostly high (the performance counters under traffic) saves little. No power figure was
measured (no activity-annotated power analysis was run).

With the gates in, test_power, test_qchannel, test_qch_autosr, test_sr_clock_stop,
test_sr_refresh_debt, test_perf_wake, test_freq_smoke, test_apply_seq and test_timing_apply
pass at doorbell-cam and camera-soc; test_perf_wake measures a worst wake of 156 cycles
against its bound of 160 (tXS + 16) in both, as before. A fault planted in a copy at
doorbell-cam, the frequency sequencer's gate without list (list stays high after a change, so
the post-apply list stays the FSP_SEQ list), passes test_freq_smoke, test_apply_seq and
test_timing_apply, none of which runs a self-refresh exit or a CTRL.timing_apply after a
completed frequency change. test_freq_apply_list, written for it, does and fails on that fault
(the FSP_SEQ1 list after the apply). The idle counter's gate only matters after 2^24 idle
cycles: test_idle_saturate reaches them (``make test-long``, doorbell-cam, 31 minutes) and
fails on a gate enable without the counter's restart (``doc/testplan.rst``).

Latency
-------

Wake from self-refresh: QREQn high (after its synchronizer) to the SRX request is 3 core cycles
plus the larger of the PHY's acknowledge release and tCKSRX; the scheduler issues SRX in the
next cycles. The request mux to the scheduler (rank 0 first, a shown request held until its
pick) does not show a request in its ready cycle and offers the next one in that cycle; the
scheduler takes a power request in the cycle it is shown (no first-stage register), so the two
ranks' SRX issue in consecutive cycles. The first command of a rank follows its SRX after tXS (tXSDLL for reads):
its extra REF (rules of ``doc/units/refresh.rst``; it overlaps tXSDLL, which a read waits for
anyway), then the queued traffic; the ZQCS after the exit waits until the rank has nothing
queued. The statement of work bounds the wake at the programmed exit time plus 16 cycles.
