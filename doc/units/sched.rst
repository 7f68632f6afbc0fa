Command scheduler (fl_sched)
============================

Overview
--------

``fl_sched`` picks, every cycle, at most one column command (RD or WR of a read- or write-queue
entry, or the fill RD of a write-queue entry) and one row-slot command (ACT, PRE, PREA, REF,
MRS, ZQCS, ZQCL, SRE, SRX, PDE, PDX) on different DFI phases, and drives them as the registered
command bus that ``fl_bank``, the queues, ``fl_refresh``, ``fl_power`` and ``fl_dfi`` observe.
Timing comes from ``fl_bank``'s readiness flags plus the back-to-back checks below; policy is
row-hit-first with aging and urgent reads, watermark write drain, and the adaptive history
arbiter of "Adaptive History-Based Memory Schedulers for Modern Processors".

Files (``rtl/sched/``, list ``sched.f``): ``fl_sched.v`` (top: parameter checks, mode decode,
the three blocks below and the status outputs), ``fl_sched_serve.v`` (served queue: write drain
and read/write turnaround), ``fl_sched_cand.v`` (stage 1: both queues' candidates, per-bank
summaries, maintenance, rank masks, age-limit prescaler), ``fl_sched_queue.v`` (stage 1 per
queue), ``fl_sched_group.v`` (stage 1, the best column candidate per command group),
``fl_sched_bsum.v`` (per-bank summaries), ``fl_sched_maint.v`` (stage 1 for refresh, ZQ, power
and init), ``fl_sched_pick.v`` (stage 2 and the command bus registers), ``fl_sched_b2b.v``
(back-to-back codes), ``fl_sched_colpick.v`` and ``fl_sched_colq.v`` (stage 2, column: ranks the
group candidates), ``fl_sched_rowpick.v`` and ``fl_sched_rcmd.v`` (stage 2, row),
``fl_sched_hist.v`` (history and mix monitor), ``fl_sched_oldest.v`` (age-matrix pick),
``fl_sched_tables.vh`` (generated constant tables, ``gen/fl_sched_tables.py``).

Block structure
~~~~~~~~~~~~~~~

================== =========================================================================
Instance           Contents
================== =========================================================================
``u_serve``        ``fl_sched_serve``: drain, read-turn and WR/RD budget registers, served
                   queue (side_wr, serve_rq, serve_wq), registered; counts the WRs and RDs of
                   the command bus
``u_cand``         ``fl_sched_cand``, stage 1: ``u_rq`` and ``u_wq`` (``fl_sched_queue``,
                   each with ``fl_sched_group``), ``u_bsum`` (``fl_sched_bsum``), ``u_maint``
                   (``fl_sched_maint``); the per-rank stop, live and urgent-read masks, the
                   age-limit prescaler and the registered ``wq_fill_rd`` flags
``u_pick``         ``fl_sched_pick``, stage 2: ``u_b2b`` (``fl_sched_b2b``), ``u_colpick``
                   (``fl_sched_colpick`` with two ``fl_sched_colq``), ``u_hist``
                   (``fl_sched_hist``), ``u_rowpick`` (``fl_sched_rowpick`` with
                   ``fl_sched_rcmd``); the PRE and PREA candidates the column pick avoids; the
                   command bus registers, which ``u_serve`` and ``u_cand`` observe
================== =========================================================================

Equivalence of the block split
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The blocks above replaced a single 1,008-line ``fl_sched`` with the same logic moved into
submodules; no register was renamed, only moved down the hierarchy (``drain_reg`` became
``u_serve.drain_reg``, ``u_rq`` became ``u_cand.u_rq``, ``col_valid_reg`` became
``u_pick.col_valid_reg``, the back-to-back code registers ``u_pick.u_b2b.*``). What was run:

- ``eqy`` between the previous ``fl_sched`` (gold) and the split one (gate), both read with
  ``read_slang`` and flattened with ``prep -flatten -top fl_sched``, at the parameters of
  ``syn/unit_params.py``. Every flip-flop of the gold netlist was matched by an explicit
  ``gold-match`` to its moved name in the gate, one to one (132 at doorbell-cam, 165 at
  camera-soc); wires of equal name were matched by default. eqy cuts both netlists at the
  matched nets, so a matched register is a free input of equal value in gold and gate, and
  nothing is assumed of its initial state; each partition is proved with strategy ``sby``
  (engine ``abc pdr``, x-propagation on: a register whose output feeds back inside its own
  partition starts from any value in the gate and from x in the gold, which matches any gate
  value). Doorbell-cam: all 530 partitions proved, eqy PASS (35 minutes on the shared
  machine). Camera-soc: stopped unfinished after 36 minutes, with 156 of 994 partitions
  proved and none failed (the queue partitions of 32 entries take minutes each), so the split
  is not proved at camera-soc; the test below is the evidence there.
- The strategy ``sat`` (Yosys ``sat -tempinduct -set-init-undef -set-def-formal``, eqy's
  default) is not relied on: with a fault planted in a copy of the gate (``count_x <= lo_x``
  made ``<`` in ``fl_sched_serve``) it reported the partition of ``drain_reg`` equivalent,
  while ``abc pdr`` found the difference in that partition and in the one of
  ``turn_cnt_reg``.
- The suite's tests on both versions, same seeds: ``dv/run.py -c doorbell_cam -t test_smoke,
  test_random,test_sched_policy,test_race_table,test_qos_sched,test_row_policy,
  test_mut_inorder,test_refresh_postpone8`` passed with the same 19 figures and the same
  functional coverage (83 of 104 bins of this subset) on both; ``test_perf_adaptive`` at
  camera-soc passed with the figures of the previous version (in-order 0.2761, row-hit-first
  0.6660, adaptive 0.7042 data-bus utilization, gain 2.55).

Interfaces
----------

================ ===================================================================================
Group            Signals
================ ===================================================================================
Configuration    cfg_sched_mode (0 in-order, 1 row-hit-first, 2 adaptive), cfg_wr_hi_wm,
                 cfg_wr_lo_wm, cfg_sched_age_limit, cfg_ap_en, cfg_hist_period,
                 cfg_hist_hi_ratio, cfg_hist_lo_ratio, cfg_timing (tCCD_S, tCCD_L, tRTRS);
                 SCHED.qos_en and qos_level act in ``fl_arb`` (the entries' high-QoS flag)
Read queue       rq_valid, rq_bank, rq_row, rq_col, rq_tag (ROB entry), rq_hit, rq_urgent,
                 rq_hiqos, rq_older (age matrix); rq_act_hit, rq_alloc_hit, rq_alloc_bank
                 (hit-count events)
Write queue      wq_valid, wq_bank, wq_row, wq_col, wq_hit, wq_block, wq_fill, wq_fill_rd,
                 wq_hiqos, wq_older, wrq_count;
                 wq_act_hit, wq_alloc_hit, wq_alloc_bank
Arbiter          a_rd_valid, a_wr_valid (read/write mix of the history monitor)
fl_bank          bank_open, bank_{rd,wr,act,pre}_ok and _ph, rank_{ref,mrs,zq,sr,pd}_ok,
                 bank_rda_ok, wra_ok
Refresh          ref_req, ref_force, zq_req (per rank)
Power            pwr_req_valid/type/rank, pwr_req_ready; rank_block (per rank)
Init             init_cmd_valid/type/bank/addr, init_cmd_ready; init_done; upd_block
Issue            rd_issue_valid/idx; wr_issue_valid/idx/fill (in the cycle the command is on the
                 bus)
Command bus      cmd_col_valid/write/ap/bank/col/phase/tag, cmd_row_valid/type/bank/addr/phase
Status, events   sched_table, sched_idle, ev_row_hit, ev_row_miss
================ ===================================================================================

The column tag is the ROB entry for a read, ``{1, line}`` for a fill read and the write-buffer
line (the write-queue index) for a write. pwr_req and init_cmd are valid/ready: ready is high in
the cycle the command is on the bus, or, for a type that is no rank command (NOP), in the cycle
it is dropped. Everything else is a level or a pulse without back-pressure.

Pipeline and latency
--------------------

============ ==================================================================================
Cycle        Work
============ ==================================================================================
t - 1        ``fl_sched_bsum``: per-bank row-hit count of both queues, kept up to date from
             allocation, the freeing column command, ACT and closing commands (registered,
             current in t); priority summaries (PRE allowed, column hold), registered
t            stage 1: per entry, column candidate (row hit, eligible, class) and readiness tier
             (already allowed by the flags of t - 1 and the bus of t); per command group the
             best candidate (``fl_sched_group``); in-order slots; per rank and queue the best
             row candidate; refresh, ZQ, power and init candidates. Registered
t + 1        stage 2: column pick from the group candidates (fresh ``fl_bank`` flags and phase,
             one-cycle rule against the bus of t + 1, class, history type, age rank, queue), row
             pick (fresh flags, one-cycle rule). Registered as the command bus
t + 2        command on the bus (DFI pins in t + 3)
============ ==================================================================================

A power request (fl_power's pwr_req) skips stage 1: the row pick takes it in the cycle
fl_power shows it, and it is on the bus in the next; fl_power shows the next request in the
ready cycle, so the two ranks' SRX after a wake issue in consecutive cycles.

A queue entry visible in cycle t is on the bus in t + 2 at the earliest. On the idle row-hit
read path of the architecture document this is one cycle more than its table (entry visible
in 5, bus in 7, DFI in 8): the read takes 12 of the 14 allowed cycles plus the read latency.

Command groups
~~~~~~~~~~~~~~

A command group is {class bit, rank, bank group}: the class bit is "urgent" in the read queue
and "fill RD" in the write queue, so a group's direction, rank and bank group are constants
and its command type relative to the last column command (direction, other rank, other bank
group) is known from the group number alone. At camera-soc there are 16 groups per queue. Per
group, stage 1 registers the oldest candidate that the flags of t - 1 already allow, else the
oldest candidate, with its entry index, bank, aged, auto-precharge and row-miss bits and its
age rank (the number of valid older entries of its queue; the ranks of one cycle are distinct
and order the winners of different groups). Stage 2 works on these few summaries: the
24 class/type availability bits are ORs over 16 groups per queue instead of 32 entries, the
oldest pick compares age ranks of the qualifying groups, and the column and tag fields are read
from the queue by the picked index. With qos_en 0 the aged class is monotone in age (every
entry's wait counter counts the same ticks from its allocation), so the oldest candidate of a
group is aged whenever any of them is; a high-QoS entry reaches it after fewer steps ("QoS"),
and the group winner takes the aged bit before the age.

A group's winner registered in t may be picked in t + 1; it is then on the bus in t + 2 and
is excluded there, while stage 1 of t + 1 had not yet seen it. Its group offers nothing in
t + 2, which costs nothing: two column commands of one rank and bank group are at least tCCD_L
apart, more than one cycle.

Pipeline hazards
----------------

Stage 1 in cycle t reads ``fl_bank``'s flags registered at the end of t - 1, which count every
command up to t - 1 and apply to an issue in t + 1; the command it prepares issues in t + 2.
They only rank the candidates (readiness tier). Stage 2 in t + 1 checks every column candidate
against the flags registered at the end of t, which count every command up to the bus of t and
apply exactly to the issue in t + 2, with the earliest phase (the column command is placed at
DRAM-clock resolution after ACT, tWTR, tRTW and tXSDLL), and against the bus of t + 1, which is
in no flag (one cycle, 4 clocks, before the issue): a column after a column only in the same
direction, same rank and other group at phase >= previous + tCCD_S - 4, or other rank at phase
>= previous + BL/2 + tRTRS - 4; not to the bank of a row command, not to the rank of a rank
command; not the entry on the bus. The offsets are registered once from the timing set (codes
0..8, 8 = never). A different direction one cycle apart is never legal (tRTW and the
write-to-read distances exceed four clocks).

The auto-precharge bit of a candidate is formed in stage 2 (cycle t + 1, from the hit count of
that cycle) and issues with it in t + 2. For a read it needs ``fl_bank``'s bank_rda_ok registered
at the end of t (an RD from phase 0 of t + 2 on ends its tRTP at or after the bank's
write-recovery bound, counting every WR up to t) and no WR to the bank on the bus of t + 1,
which is in no flag yet. The in-order slots form it in stage 1 (cycle t, flag of t - 1, issue
in t + 2 or later, on the safe side) with the same two conditions. A write candidate's bit
needs wra_ok.

Row commands use, in stage 2 (cycle t + 1), the flags registered at the end of t, which are
exact for the issue in t + 2, and are checked against the bus of t + 1: a row command after a
row command only to the other rank, after a column command only to another bank, a rank
command only with no command to its rank on the bus.

Row and column command of the same cycle: the row pick does not look at the column pick.
Instead the column pick avoids the bank of every registered queue PRE candidate and the rank of
a registered PREA candidate of the cycle (either may be picked). Every other row command cannot
meet a column command on its bank or rank in one cycle, because the same fresh flags would have
to allow both: ACT needs the bank closed, a column command needs it open; REF, ZQCS, ZQCL, MRS,
SRE and PDE need every bank of the rank closed; SRX and PDX need the rank in self-refresh or
power-down, where no column command is allowed. Only the phases meet after both picks: a row
command on the column's phase moves one phase later, and waits if that leaves the cycle. A rank
command is therefore alone on its rank in its own cycle and the next.

Policy
------

- Served queue (registered): the write queue drains from wrq_count >= cfg_wr_hi_wm until
  wrq_count <= cfg_wr_lo_wm, or when no read is available; otherwise reads. One drain issues at
  most hi - lo WRs (the arbiter refills the write queue while it drains); a drain that ends on
  that budget is followed by a read turn of as many RDs, or until no read is available; a full
  write queue drains at once. Adaptive mode
  serves both queues while the write queue is above the low watermark. Urgent and aged entries
  are eligible whatever queue is served, and so are high-QoS reads ("QoS"). For this choice an entry counts as available only if
  some bank of its rank allows a command (not inside tRFC, tZQCS/tZQCL, tMOD, tXS or tXP, not in
  power-down or self-refresh): a drain whose writes all wait on a refreshing rank yields to the
  reads of the other rank.
- Column pick: class urgent, then aged, then high QoS ("QoS" below), then the others; in
  adaptive mode the most preferred
  command type of the active order (table, history state, criterion; type = direction, other
  rank, other bank group, relative to the last column command); then the last hits of rows
  that another queued entry misses (no other entry of either queue hits the bank, from the hit
  count of the pick cycle; a queued entry of either queue to the bank without a row hit, from
  the summary of the cycle before); then the oldest group candidate (age rank); then the write
  queue only when the read queue offers nothing or writes are served. Last hits first: the
  bank whose row has no further hit is precharged (auto-precharge) and activated for the
  waiting row while the other banks still serve their hits, so the row changes of banks
  shared by several sequential streams are staggered; oldest first alone serves the banks'
  hits in step, their last hits fall into the same few cycles and the data bus is idle for
  tRTP + tRP + tRCD at every change (measured at camera-soc with four streams in four shared
  banks: three RDs per ACT, 221 gaps of 12 cycles in 8,000 cycles; `make bench`,
  ``test_bandwidth``). Without a waiting miss the last hit keeps its age order: issued early
  it closes a row that the stream's next line, not queued yet, still hits (four streams in
  four distinct banks fell from 0.908 to 0.743, ``test_perf_seq``).
- Row candidates: per rank and queue, ACT to a closed bank or PRE of a bank open on another row,
  by class {urgent, aged, fill RD that a read waits on (write queue), high QoS, ACT before PRE},
  then age. Row pick order: init command, power command, maintenance (PREA, REF, ZQCS), then the
  queue candidates by class {urgent, aged, high QoS, ACT before PRE}, served queue, and the rank
  other than that of the last queue row command. The ACT or PRE of a fill RD that a read waits
  on (``wq_fill_rd``, write buffer unit page, "Fill priority"; registered at the scheduler's
  input, so the class follows the flag one cycle late: the flag comes from the write buffer's
  line state through the write queue, too long a path to feed the pick in the same cycle) is
  read class: it counts as
  served whatever queue is served and goes before the read queue's candidate of its class, as
  its column command does; urgent and aged candidates still go first. In-order mode has no
  classes and keeps the fill with the writes.
- A PRE of an open row is allowed when no valid entry of either queue hits the row (a row that
  the queue not being served still hits stays open for it), or when a priority entry (aged or
  urgent) misses it and no priority entry hits it; then the other entries' column commands to
  that bank wait one round so that the PRE can go. The protection of the row hits is bounded:
  once an entry has missed the open row for ``HOLD_CYCLES`` cycles (``fl_sched_bsum``
  parameter, 32) with no column command to the bank, the PRE is allowed too. Without the bound
  a read that misses a row which only write-queue entries hit waits until it is aged
  (SCHED.age_limit, 2,048 cycles at reset) whenever the write queue is below its high
  watermark and so not served, and a copy between two regions in the same banks
  (``test_perf_dma``) ran at about 5 % of the data bus; a column command to the bank (the hits
  being served) restarts the count, so row-hit-first is unchanged while the hits move. A fill RD that a read waits on counts as a
  priority entry here: its PRE does not wait for the row hits of the write queue's other lines,
  which wait for a drain while the reads are served (there is at most one such fill per buffer
  line).
- Auto-precharge (cfg_ap_en): when no other queued entry hits the bank (fill reads never),
  decided in the second stage from the hit count of the pick cycle (one cycle fresher than the
  first stage: an entry allocated with a hit in the cycle before still keeps the row open). RDA
  and WRA need not wait for tRAS: the device starts the internal precharge at the later of
  RD + tRTP (WR + CWL + BL/2 + tWR) and ACT + tRAS (JESD79-4, "Auto-Precharge Operation"),
  and ``fl_bank`` counts the next ACT from there. The internal precharge of an RDA does not
  wait for the write recovery of an earlier WR to the bank, so a read carries auto-precharge
  only when RD + tRTP is no earlier than that WR + CWL + BL/2 + tWR (bank_rda_ok, "Pipeline
  hazards"); a WR only when the timing set has tRTW + CWL + BL/2 + tWR >= tRTP (wra_ok). When
  the rule forbids it the scheduler issues the column command without auto-precharge at once
  rather than holding it, and the bank is closed later by a PRE (a queue miss, a priority
  miss, PREA before refresh or power-down), as with cfg_ap_en off. With the reset timing set
  (tWR 24, CWL 16, tWTR_L 12, tRTP 12) the earliest RD after a WR to the bank already meets
  the bound; a larger tWR or a smaller tWTR_L drops the auto-precharge of reads that follow a
  write to their bank closely.
- Age limit: a 5-bit wait counter per entry advances every cfg_sched_age_limit cycles; the
  entry is aged after 17 steps, a high-QoS entry after 8 (limit 0: every entry is aged).
- In-order mode (first come, first served): column commands strictly in arrival order within
  the served queue: only the oldest available entry offers a column command (and the next one
  while the oldest's column command is on the bus); row commands are prepared ahead for the
  oldest available entry of each bank (ACT to its closed bank, PRE of its bank open on another
  row, whatever younger entries hit); no urgent or aged classes.
- History (``fl_sched_hist``): the last two column directions and the last rank and bank group,
  updated at each pick. The mix monitor counts granted reads and writes; after
  cfg_hist_period of them, 10 R > hi_ratio W selects the read-heavy table, 10 R < lo_ratio W the
  write-heavy one, else balanced (ratios unsigned in tenths; the reset values 12 and 8 are the
  article's thresholds 1.2 and 0.8, "Adaptive History-Based Memory Schedulers for Modern
  Processors", "Simulation parameters"), three cycles after the window closes. The tables are
  constants from ``rtl/sched/gen/fl_sched_tables.py``. As in the article ("Design details of
  history-based arbiters"), each table has two orders per history state: the pattern order
  (deviation of the read count of the last two commands plus the candidate from the table's
  target, 2, 1.5 or 1 reads in three, then expected latency) and the latency order (expected
  latency from the reset timing set, then deviation). The article combines them with equal
  weight by interleaving the two state machines; the scheduler alternates between the two
  orders at every column command. The tables differ in the R-W and W-R pattern orders and in
  the latency orders' ties.

QoS
---

SCHED.qos_en[2] (reset 0) and SCHED.qos_level[7:4] (reset 0xC), feature specification "AxQOS in
the scheduler": with qos_en, a read or write piece whose AxQOS is at least qos_level is high
QoS. ``fl_arb`` forms the flag per requester (a 4-bit compare before the grant payload mux) and
carries it in the grant payload; the read pipeline user field takes it to ``fl_rdq``, the write
buffer's pass-through field to ``fl_wrq``, which keep one flag per entry (a write queue entry
takes the flag of the write that allocates its line; a write merged into the line later does
not change it). The flag is fixed at the grant: changing qos_en or qos_level affects pieces
granted from then on.

- Column pick: high QoS is a class between aged and the others (urgent reads, then entries past
  the age limit, then high-QoS entries, then the others), so aging keeps its bound on the
  normal entries. Within a command group the first stage prefers, among candidates of the same
  readiness tier, an aged one (the oldest aged one, whatever its QoS), then a high-QoS one, then
  the oldest (with qos_en 0 this is the oldest of the tier, as aging is monotone in age). Stage
  2 has one more class bit: 32 class/type availability bits instead of 24.
- Age limit: a high-QoS entry is aged after 8 steps of cfg_sched_age_limit cycles instead of
  17. From then on it is an aged entry in every respect (column and row class, eligible during a
  write drain, priority entry for the PRE of an open row), and its high-QoS bit no longer
  counts: in the column groups and in the row candidates it ranks as any aged entry. An aged
  normal entry is therefore passed by a younger one only as before (urgent reads, the readiness
  tier and the last-hit order of the pipeline), never for its QoS, as the bound of the "Age
  limit" rule assumes: the faster aging moves high-QoS entries ahead of the normal entries that
  are not yet aged, not ahead of aged ones.
- Write drain: a high-QoS read is eligible whatever queue is served, as urgent and aged entries
  are; the drain's WRs are normal class and yield to it in the column and row picks. The served
  queue, the watermarks and the drain's WR budget are unchanged: each such read costs the drain
  a write-to-read and a read-to-write turnaround, and the drain still ends at the low watermark
  or after hi - lo WRs. High-QoS writes get no such rule (their B response is sent at the
  arbiter's grant, ``doc/units/axi_port.rst``).
- Row pick: a row candidate for a high-QoS entry below the age limit goes before the others of
  its queue and rank after urgent and aged ones (and, in the write queue, after a fill RD that a
  read waits on), and in the row pick after urgent and aged candidates, before the ACT/PRE order.
  Below the age limit a high-QoS entry is no priority entry for the PRE of an open row: its PRE
  waits, like a normal entry's, until no queued entry hits the row (making it one, as urgent
  reads are, raised the worst high-QoS latency of ``test_qos_sched`` at camera-soc from 348.0 to
  391.2 cycles, before the two rules above).
- In-order mode ignores the flag. With qos_en 0 (reset) every flag is 0 and the order is that
  of the release without QoS.
- Where the time went (camera-soc, ``test_qos_sched``, before the drain and aging rules, a
  private trace of the high-QoS reads of port 0 from the arbiter grant, the read queue, the
  command bus, the ROB and the port, not part of the suite). The three slowest high-QoS reads
  with qos_en (348.0, 311.2, 308.0 cycles) spent 16.2, 3.4 and 3.2 cycles from the hand-off to
  the AR FIFO pop, 1, 15 and 13 cycles to the grant (the 14 and 12 extra cycles waiting for the
  read admission's urgent read-queue reserve), 4 to the read queue, 309, 271 and 269 cycles in
  the read queue, 10 from RD to the data, 1 to the ROB release and 6.8 to the last R beat. Of
  the queue time 194, 206 and 195 cycles fell in write drains, in which a high-QoS read was not
  eligible (145, 121 and 127 WRs were issued while the read waited, against 46 to 56 RDs); the
  rest was waiting for the ACT or PRE of its bank (none of the three was a row hit on arrival)
  and, for the slowest, 43 cycles after its own 17 steps, as an aged entry behind older ones.
  The AXI port, the crossing, the arbiter and the ROB release took about 30 cycles of the 348.
- Measured (``dv/run.py -c camera_soc doorbell_cam -t test_qos_sched``), high-QoS read latency
  in core cycles, qos_en 0 / 1: doorbell-cam mean 115.7 / 48.9, worst 335.2 / 134.4; camera-soc
  mean 172.4 / 74.0, worst 339.2 / 179.2; both pass. Before the drain and aging rules the qos_en
  1 figures were doorbell-cam mean 96.7, worst 322.4, and camera-soc mean 128.0, worst 348.0
  (the worst-case check failed). Normal reads' worst with qos_en: 325.6 and 871.2 cycles (332.0
  and 776.0 before) against the aging bounds 1,743 and 2,377. With qos_en 0 every rule above is
  inactive: ``test_perf_urgent``, ``test_perf_adaptive``, ``test_perf_seq``,
  ``test_bandwidth``, ``test_latency``, ``test_sched_policy``, ``test_row_policy`` and
  ``test_random`` at camera-soc and ``test_random`` and ``test_smoke`` at doorbell-cam gave the
  same figures and verdicts before and after. Not measured: high-QoS writes, a high-QoS port
  with more than four reads open, the adaptive mode with qos_en.

Maintenance
-----------

Per rank: a refresh starts with ref_req (``fl_refresh``: an idle slot, nothing of the rank
queued or, from half the postponement limit, no row hit of it queued, or the extra refresh after
a self-refresh exit) while no urgent read of the rank is queued, except while the other rank
prepares or does a refresh and the rank has work queued (stagger, ``doc/units/refresh.rst`` rule
8), and at once with ref_force; ZQ calibration starts with zq_req; a power-down or self-refresh
entry with its request. From then on the rank is held (no new queue commands, one cycle after
the decision), PREA is issued once every bank of the rank allows a PRE, then REF or ZQCS (a
ZQCS owed before an unforced REF: the ZQCS holds back a self-refresh entry, an owed refresh
below the limit does not, ``doc/units/refresh.rst`` rule 2; a REF at the limit first) or the
power command. SRX and PDX issue when ``fl_bank`` allows the exit. Init commands (MRS,
ZQCL, PREA, REF) are taken only before init_done; nothing else is issued before it. upd_block
stops every new command.

Urgent reads and the refresh hold: for a refresh or ZQ calibration the hold applies to urgent
reads only once 32 cycles have passed since it started and no urgent read of the rank is
queued, and at the latest 64 cycles after the start; until then, while an urgent read of the
rank is queued, PREA, REF and ZQCS wait. An urgent read queued just before the refresh
decision, or in flight to the queue at that time, thus gets its ACT and RD ahead of the
refresh instead of waiting for PREA, tRP and tRFC (measured at camera-soc: the two slowest
display reads of ``test_perf_urgent`` had their AR 10.6 and 13.6 cycles before the refresh's
PREA; with the 32-cycle window the worst cases of the test were 127.2 and 161.6 cycles against
180.8 and 184.0, ``make bench``). The window covers the PREA's own wait for the write recovery
of the rank's open banks (CWL + BL/2 + tWR, 11 cycles at the reset timing) and the read's path
from the port to the queue. Past the window the hold waits for the urgent reads already
queued, so that a REF does not split an urgent burst: with a fixed window, the slowest display
read of ``test_perf_urgent`` (204.0 cycles, 256 bytes) had three lines served before the PREA
and its fourth after tRP and tRFC (``doc/units/refresh.rst``, "Urgent reads and the forced
refresh"). The REF comes later by at most 64 cycles, tRAS and tRP: with a forced refresh that
is inside the margin of one interval that the postponement limit leaves (tREFI >> mode of at
least about 100 cycles). A power entry holds urgent reads at once (it is requested only with
the rank idle).

Hazards
-------

- An entry whose column command is on the bus is excluded in both stages (it leaves its queue
  at the end of that cycle); a fill RD leaves the entry in the write queue.
- The second stage re-checks a WR candidate's q_fill of the pick cycle: a partial read hit can
  set q_fill after the first stage sampled the entry, and the WR must then wait for its fill RD.
  Entries leave a queue only by their issue and dependency bits only clear, so the other queue
  state of a registered candidate stays true. A q_fill that rises in the
  issue cycle itself cannot be seen by the pick; for that case the write buffer answers the
  read check with no forward (``doc/units/wbuf.rst``, "Read check").
- rank_hold is registered: a queue ACT or PRE prepared before the hold may still issue; the
  maintenance logic then precharges again.
- The per-bank hit count is current (it follows the same events as the queues' row-hit bits);
  the priority summaries are one cycle old. Both steer policy only, never timing or state.

Not implemented, limits
-----------------------

- Between group candidates of the same class and type the last hit of a row that a queued
  entry misses is taken first, then the oldest by age rank; within
  a group a candidate that the earlier flags already allow is preferred to an older one that
  they do not (it may still be legal in the issue cycle).
- Auto-precharge is set when no other queued entry hits the row: a sequential stream whose
  next line is not queued yet (granted, or still at its port) loses its row and pays an ACT
  and tRC. With four streams sharing four banks each row visit serves the lines of the stream
  that are queued for that bank, about 3.5 with 28 read-queue entries over 16 bank-and-stream
  pairs (3 measured), and tRC per visit bounds read utilization near 0.65 (0.608 measured,
  ``make bench``, ``test_bandwidth``; 0.733 with URGENT_RSV = 0 and ROB caps of 64 in a
  diagnostic run without a make target): the 85 % target of that case needs more lines per
  visit than the queue holds.
- Urgent and aged entries share the PRE override: an aged hit delays an urgent miss's PRE.
- Per-bank refresh and frequency-change commands (next release).
