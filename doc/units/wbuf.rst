Write data buffer (fl_wbuf)
===========================

Overview
--------

``fl_wbuf`` holds every granted write piece as a buffer line until its WR has drained it to
DRAM. Every read piece checks the buffer's line addresses (a CAM) and is served from the buffer
when the newest line of its address can answer it ("FSM and Pipelined Cache Memories", section
6: check the write buffer addresses and bypass). Writes to a line still open merge into it.
Partial ECC words (ECC on), read-modify-write requests and reads of partial lines are completed
by a fill read from DRAM merged under the bytes the line does not hold. Buffer line L is write
queue entry L.

The line data lives in single-ported SRAM: two banks of WB_LINES x LINE_W (``fl_ram_sp``) and a
landing RAM of the same size for fills. The RAM is written only with whole lines, from a small
pool of pending-write entries (the pipelined write of "FSM and Pipelined Cache Memories",
section 3); the structural hazard of the single port and the read-after-write hazard against the
pending writes are resolved as described below. A fill that a read waits on is served by the
scheduler with the reads ("Fill priority"); one pool entry is reserved for fills, so landed
fills are merged in arrival order within a stated bound ("Progress").

Files (``rtl/wbuf/``): ``fl_wbuf.v`` (top), ``fl_wbuf_ctrl.v`` (line state, CAMs, merge or
allocate, free, credit, strobes and poison), ``fl_wbuf_data.v`` (RAM banks, bank arbitration,
drain and forward pipelines, fill path), ``fl_wbuf_pool.v`` (pending-write entries),
``fl_wbuf_mux.v`` (one-hot AND-OR select), ``fl_wbuf_popcnt.v`` (population count).

Interfaces
----------

================ ===============================================================================
Group            Signals
================ ===============================================================================
Configuration    cfg_ecc_en
Write credit     a_wr_valid (in, the arbiter's write grant register), wb_credit (out, registered)
Read check       rc_valid, rc_laddr, rc_user (stage M, from the read mapper; DECERR pieces are
                 not checked); rco_valid, rco_user, rco_fwd, rco_line (stage C)
Write in         wi_valid, wi_laddr, wi_data, wi_strb, wi_rmw, wi_user (stage M, from the write
                 mapper); wao_valid, wao_line, wao_user, wao_prev_valid, wao_prev_line (stage C)
Line status      wb_need_fill, wb_fwd_ok (WB_LINES each), wb_idle, wb_poison_ev; rdq_line_ref
                 (in, from ``fl_rdq``)
Drain            drain_req_valid, drain_req_line (in, at WR issue); drain_rsp_valid,
                 drain_rsp_data, drain_rsp_strb, drain_rsp_poison (out, two cycles later)
Fill RD issue    fill_issue_valid, fill_issue_line (in, from the scheduler: a fill RD of the
                 line is on the command bus in this cycle)
Fill             fill_valid, fill_line, fill_data, fill_uerr (in, decoded DRAM data)
Forward          fwd_req_valid, fwd_req_ready, fwd_req_line, fwd_req_rob_idx (from ``fl_rdq``);
                 fwd_credit (from ``fl_rob``); fwd_valid, fwd_rob_idx, fwd_data, fwd_uerr (to
                 ``fl_rob``)
================ ===============================================================================

``fwd_req_valid`` / ``fwd_req_ready`` follow AXI rules; ready is combinational: fwd_credit and
no drain read of another line in the line's bank this cycle (a forward of the line being
drained shares the drain's RAM read). Every other interface has fixed latency and no
back-pressure.

Line state
----------

Per line, in flops (``fl_wbuf_ctrl``): valid, newest (the latest line of its address: the only
one the CAMs answer with), drained (its WR has issued), fill need, fill busy (a fill RD of the
line has issued and its data is not yet merged or dropped), two hold bits (a read check
forwarded from it one and two cycles ago), the tag (line address), the byte strobes, the
read-modify-write request and the per-word poison. All control bits are reset; tag, strobes,
read-modify-write bit and poison are loaded with enables.

Read check (stage M, answer in stage C)
---------------------------------------

The read compares its line address with every valid newest line. It sees the state at the start
of its cycle: a write in stage M in the same cycle is younger and is not seen. ``rco_fwd`` = 1
(the read is served from line ``rco_line``) when the hit line

- is complete (every byte written or filled, or a fill merging now), and is not done: forwarded
  also after its drain request, until the line is freed (its data is what the WR wrote; nothing
  changes it after the drain request). A drained line is done for the read check from the
  cycle in which nothing but forwards accepted in this or the last cycle keeps it (no read
  queue reference, no hold bit, no drain read last cycle, no fill in flight): "after the drain
  read the line is freed unless forward reads still reference it", and an accepted forward
  references it no more; or
- is partial and its WR has not issued (not drained, not draining now): the read is forwarded
  after a fill; the line's fill need is set in this cycle.

Otherwise the read goes to DRAM (``rco_fwd`` = 0): no hit, or a partial line whose WR has issued
(the DRAM read is issued after the WR and returns its data). ``rco_fwd`` is qualified once more
in stage C: a read that started a fill on a line whose WR issues in stage C goes to DRAM behind
that WR. The scheduler must not issue a WR for a line in a cycle c when its ``q_fill`` (the
buffer's ``wb_need_fill``) was set in c - 1: the buffer withdraws a forward only for a WR issued
in stage C.

A forwarded read keeps its line: this cycle's check blocks merges, the hold bits cover the next
two cycles, and ``rdq_line_ref`` covers the time until the forward is accepted.

Write in (stage M, answer in stage C)
-------------------------------------

The write compares its line address with every valid newest line and merges into the hit line
when it is open: its WR has not issued (not drained, not draining now), no read references it
(rdq_line_ref, the hold bits, this cycle's read check, a forward accepted in this or the last
cycle), and the merge does not newly need a fill (a WR picked before this cycle may issue in the
next one and must find a line that needs none; a line with a fill RD in flight, also one issued
in this cycle, takes such a merge, because its WR cannot issue before that fill is merged).
Otherwise the write allocates the lowest free line (``wao_valid``, ``wao_line``); when an older
line of the address exists whose WR has not issued, ``wao_prev_valid`` / ``wao_prev_line`` name
it, and the write queue keeps the new line's fill and WR behind that line's WR (write after
write). A write that arrives while reads wait on
the old line thus takes a new line (write after read: the reads still see the old data).

Fill RD issue: ``fill_issue_valid`` / ``fill_issue_line`` come from the scheduler's issue
register (``wr_issue_valid && wr_issue_fill``, ``wr_issue_idx``), i.e. in the cycle c in which
the fill RD is on the command bus (``cmd_col_valid``, RD, ``cmd_col_tag`` = the line); the DFI
command group drives it to the PHY in c + 1, and its ``fill_valid`` comes at the earliest in
c + 3 (the read data latency of the DFI document, then two registers in the read data path),
usually much later. The scheduler picks the fill in c - 1 from ``q_fill`` of c - 1 (the
buffer's ``wb_need_fill``), so a fill RD can issue in c for a line whose need fell in c - 1.
The line's fill busy bit is set from c (an issue for a line that is not valid is ignored) and
cleared when the fill is merged (directly or from the landing RAM) or dropped at arrival
(``fill_line_ok`` low: the line needs no fill any more). One fill RD per line is in flight at
most: while it is, the need only falls by a merge that completes the line, and then no read or
write can raise it again.

The scheduler's rules for fill RDs (which fill is served with the reads, what holds a fill) are
in "Fill priority" below.

Fill need (``wb_need_fill`` = valid, need, and no drain request of the line in this cycle):

- set at allocation when the write's strobes leave a partial ECC word (ECC on) or the write asks
  for read-modify-write, unless every byte is written;
- after a merge, recomputed from the merged strobes: it stays (or is set) when not every byte is
  written and the line has a read-modify-write request or, ECC on, a partial word. A merge that
  leaves no byte to read from DRAM clears it at once when no fill RD is in flight: no needless
  fill RD and no delayed WR. With a fill RD in flight (issued in this cycle or before), a merge
  that completes the line clears it too (the write queue then offers the WR; the fill data
  brings no byte, is dropped at arrival, or merges without effect when it had already landed,
  and the line is not freed before that); a merge that leaves the line incomplete keeps it, so
  the fill in flight completes the line (clearing it there would let a later read partial hit
  set it again and the write queue issue a second fill RD for the line);
- set by a read's partial hit (the read is forwarded after the fill);
- set by a fill RD issue for a line that is not complete and not drained (the need fell in the
  cycle before the issue, after the scheduler's pick), so that the fill is taken;
- cleared when the fill is merged, and when the line's drain is requested (no fill RD can
  follow its WR; ``wb_need_fill`` of the line is already low in the cycle of the drain request,
  so the write queue never offers a fill for the entry its WR frees).

Read-modify-write lines keep the need until every byte is written or the fill is merged (the
line must be written back whole). Poison: a fill merges poison only into words that take fill
bytes; a fill on a line whose bytes are all written poisons nothing (dropped or merged without
effect), and a merge that writes a whole word clears that word's poison.

Free: a drained line is freed when no read can use its data any more (no rdq_line_ref, no hold
bit, no forward accepted in this or the last cycle, no drain read last cycle) and no fill RD of
the line is in flight (issued in this cycle or before, data not yet merged or dropped: late fill
data must never reach a reused line); its pending-write entry and landed fill, if any, are
dropped with it. The line is not freed while its fill is in flight even after its WR: the write
queue may issue the WR of a line completed by a merge before that line's fill data returns.

Credit: ``wb_credit`` (registered) is high when the free lines exceed the write pieces that may
still need one (the grant of this cycle, the piece on ``a_wr_valid``, the piece in stage M) and
the pool can take one more piece after those and the fills merging now or next cycle. The piece
in stage M is counted by what it does in that cycle: a merge takes no line, and a merge into a
line that has a pool entry (write combining, "Data path and hazards") takes no pool entry
either. Both compares (with and without the stage M piece) are made in parallel and the merge
decision selects one, so the late stage M decision adds one multiplexer before the credit
register. Without this, a stream of pieces into one line (single-beat bursts to consecutive
addresses: four pieces per line at camera-soc) keeps that line's pool entry occupied while every
piece in flight is counted as a new entry: the four shared entries are all needed with three
pieces in flight, and the credit fell for one cycle in every line of the stream (1.25 core
cycles per piece). The pieces granted but not yet in stage M (on ``a_wr_valid`` and the grant of
this cycle) are still counted as new lines and new entries; the fills' room (``pe_spare``) keeps
the full count.

Measured (``test_single_beat_wr``, camera-soc): a stream of single-beat bursts to consecutive
addresses is granted in every cycle, one B per core cycle for all 256 bursts in the test's
waveform (the test's own figure, 1.001, carries the port-clock quantization of its B timing,
axi_port unit page); before, 1.248 core cycles per B. For comparison: every burst at one address
1.047 (a WR of the line being written, see "Not implemented"), bursts spread over eight lines
in turn 1.424.

Check of the credit: ``a_wi_entry`` of ``dv/assertions/fl_wbuf_pool_chk.sv`` (a write that needs
a new pool entry finds one) fails when the pool credit is made one entry too optimistic
(``pe_credit_ok`` always the merge compare, planted in a copy): at camera-soc the unit
testbench's ``test_wbuf_random`` stops on it (``test_wbuf_hazard`` on ``a_land_once`` of the
landing checker); at doorbell-cam all five unit tests pass with that fault, so the smaller
configuration's pool corner is not covered by the unit testbench.

Fill priority
-------------

A fill RD is the next command of the line's write queue entry (``fl_wrq``, entry L = line L,
``q_fill``). There are two kinds:

- A fill that a read waits on: the line needs a fill and a forward entry of the read queue
  references the line (a read that hit the partial line was answered with ``rco_fwd`` = 1 and
  waits for ``wb_fwd_ok``; ``rdq_line_ref``). ``fl_wrq`` exports it per entry as ``q_fill_rd``
  (``q_fill`` and ``rdq_line_ref``). It is a read-class command: the scheduler makes it eligible
  whatever queue it serves (as it does for urgent and aged entries), and its column pick takes it
  before the read queue's candidate of the same class (the classes keep their order: urgent
  reads, then aged entries, then the others). There is at most one such fill per buffer line and
  each issues once, so the reads it goes before wait at most WB_LINES column slots for it.
- Every other fill (a read-modify-write request or a partial ECC word, no read waiting) is
  write-class: it is served with the writes (write drain, no read available, adaptive mode
  above the low watermark) or once aged, as before.

Dependencies of a fill: write after read does not hold it. A fill RD changes nothing in DRAM, so
an older read of the same address returns the same data whether it issues before or after the
fill; the write-after-read dependency holds only the entry's WR (``q_block`` = write after
write, or write after read while the entry's next command is its WR, ``wb_need_fill`` low).
Write after write holds the fill as well: the fill must read the older line's bytes from DRAM,
after that line's WR.

Timing of a read that hits a partial line, idle controller, the line's row open: read check in
stage M (cycle t), fill need and the read queue's line reference from t + 1 (``q_fill_rd``),
registered by the scheduler's first stage at the end of t + 1, picked in t + 2, the fill RD on
the command bus in t + 3; the fill data arrives after the read latency (``fill_valid``, three or
more cycles after the issue) and is merged as "Progress" describes; the line is complete
(``wb_fwd_ok``) from the cycle after the merge, and the forward follows as for a complete line.
The forwarded line then goes through the ROB's forward FIFO; its head line is released from the
FIFO itself (forward bypass, DFI unit page, "Read reorder buffer"), so it does not wait for a
cycle without a DRAM line at the ROB's RAM write port. That wait was the excess of the
streaming case: with five ports streaming reads the DRAM lines came in every cycle and one
forward waited 23 cycles at the FIFO head (waveform of ``test_fill_wait``, camera-soc: fill RD on
the command bus, fill data 11 cycles later merged directly, forward data 4 cycles after that,
then the wait), where the rest of the path matched the idle case.

Measured (``test_fill_wait``, ``dv/run.py -c camera_soc doorbell_cam -t test_fill_wait``), AR
FIFO pop to first R FIFO push of the read that waits on the fill: camera-soc 23 cycles idle (19
samples, bound 30) and 35.1 mean, 54 worst with five ports streaming reads (34 samples, every
sample at least 14 cycles under its bound; before the forward bypass 47.8 mean, 64 worst, 4 of
32 samples over); doorbell-cam 23 idle and 23.2 mean, 24 worst streaming.

The fill's ACT or PRE (bank closed, or open on another row) is read class too: the row pick
ranks it with the reads, before the read queue's row candidate of its class, and its PRE is a
priority PRE (it does not wait for the row hits of the write queue's other lines) (scheduler
unit page, "Policy").

Not covered: in in-order mode (``cfg_sched_mode`` = 0) the scheduler has no classes and serves
one queue at a time; a fill that a read waits on, with its ACT or PRE, is then served with the
writes.

Progress
--------

Every fill is merged into the pool (its data under the bytes the line does not hold), directly
in its arrival cycle or from the landing RAM. Landed fills are merged in arrival order: the
landed line numbers are queued (``u_land_q``, a FIFO of WB_LINES entries; at most one fill per
line is outstanding, so it never overflows), the merge engine reads the oldest one, and a fill
that arrives while landed fills wait lands behind them. Pool entry 0 is the fill entry: a write
never takes it (the write credit counts the shared entries 1 to 4 only), so a landed fill always
finds an entry however many writes stream; a fill also takes a shared entry when one is spare.

The engine reads the head of the queue in a cycle e in which no arriving fill is taken (the
landing RAM has one port) and either the fill entry is free and no fill merges in e, or a shared
entry is spare (free beyond the write pieces committed and a fill merging in e). Merge done is
cycle e + 1: the fill data enters the pool (``fc_valid``); the line's strobes are all ones, its
``wb_fwd_ok`` is high and its ``wb_need_fill`` low from e + 2.

A turn of the fill entry, created by a merge in cycle m: its read-modify-write read in m + 1
(the line's bank; entry 0 is that bank's first candidate), the RAM data merged at the end of
m + 2, its RAM write in m + 3 (entry 0 is the first write candidate of either bank), free from
m + 4, so the engine's next read through the fill entry is in m + 4 at the earliest.

Bound. A fill that lands in cycle f with k landed fills ahead of it is merged (``fc_valid``) at
the latest in cycle

    f + 5 + 5 k + A + B

- 5 + 5 k: the fill entry may be in a turn started in f or before (free from f + 4 at the
  latest; engine read f + 4, merge f + 5), and every fill ahead of it takes a turn of 5 cycles
  (engine read, merge, the four cycles above);
- A: the cycles from f + 1 to the merge in which an arriving fill is taken (it uses the landing
  RAM's port);
- B: the cycles in which a step of the fill entry waits for a RAM bank: its read-modify-write
  read while a drain or forward read uses the line's bank; its RAM write while both banks are
  used by drain, forward or read-modify-write reads of shared entries (at most 4 per turn: a
  shared entry whose read has merged waits for its own write, and entry 0 writes first), or
  while its line is read by a drain or forward; and a cycle in which a write merged into the
  entry as it was written (a write to the same line: none while a read waits on the line, which
  is closed to merges).

With streaming writes the shared entries are held by write pieces and the engine uses the fill
entry alone: the bound above is the one that applies, with B from drains, forwards and at most
4 read-modify-write reads per turn. Without streaming writes the same bound holds (it does not
count on the shared entries); the shared entries are then spare as well and the engine can read
one landed fill in every cycle without a fill arrival while one is spare. B is finite as long as
the drains and forwards leave a bank free: drains never wait (fixed latency) and forwards go
before the pool in the banks, so with both banks read in every cycle no pool entry advances.
A direct fill (no landed fill waiting, the fill entry or a spare shared entry free, no landed
fill merging) is merged in its arrival cycle.

Data path and hazards
---------------------

Pending-write pool (``fl_wbuf_pool``, PE_N = 5 entries: entry 0 for fills, four shared by
writes and fills): an entry holds, for one line, the
bytes newer than the RAM copy (data and keep mask). A write to a line with an entry merges into
it (write combining); otherwise it creates one, with keep = its strobes, or all ones when the
line is new or the write covers every byte the line holds (the entry is complete at once). A
fill merges under the bytes the line does not hold. An incomplete entry reads its line from the
RAM (read-modify-write read) and merges the RAM data under its keep mask one cycle later. A
complete entry is written to the RAM as a whole line and freed, so the RAM needs no write mask.

Structural hazard (single-ported RAM): each bank does one access per cycle, with fixed priority
drain read, forward read, read-modify-write read, pool write. ``loc[L]`` names the bank that
holds line L's current copy: reads go to that bank, and a pool write goes to a bank that no read
uses in that cycle (bank 0 first) and moves ``loc[L]`` there. A forward that meets a drain of
another line in its bank waits (``fwd_req_ready`` low); a drain never waits, so the drain
latency is fixed. A forward of the line being drained in the same cycle does not wait: it reads
the same row of the same bank, so both take that RAM read and the line's pool entry (bypass) in
the next cycle; the line's data does not change after its drain request.

Read-after-write hazard (pending writes): a drain or forward read of line L in cycle c merges
L's pool entry over the RAM data in c + 1 (bypass from the write pipeline registers), so no read
waits for a pending write. L's entry is not written to the RAM in cycle c (it must still exist
for the bypass in c + 1, and ``loc[L]`` must not move under the read). A read-modify-write read
and its merge use the same bank copy (one entry per line, nothing else writes L meanwhile).

Fills: a fill for a line that needs one (``fill_line_ok``) merges into the pool in its arrival
cycle when no landed fill waits and the fill entry or a spare shared entry is free; otherwise it
is written into the landing RAM (one row per line, at most one fill per line in flight) and
moved into the pool later by the merge engine, oldest first ("Progress"). The fill merge sets
the strobes to all ones and the poison of every word with an uncorrectable fill word that took
fill bytes.

RAM copies and their throughput
-------------------------------

The buffer keeps three RAMs of WB_LINES x LINE_W (16 kbit each at camera-soc, 32 x 512; 2 kbit
at doorbell-cam, 8 x 256; ``doc/signoff.rst``, "RAM macros and area", gives the tiling). The
reserved fill entry does not make any of them unneeded; each is kept for the throughput below.
The reasoning comes from the pipeline of this page and the reset timing set (tCCD_S = 4 nCK, one
core cycle at 1:4); the second bank's share is measured under "Measured" below, the landing
RAM's is not.

- Two banks. A write drain at the full WR rate (one WR per core cycle, bank groups
  alternating) reads a bank in every cycle. With two banks the pool writes complete lines into
  the bank that the drain does not read, so write pieces keep entering at up to one line per
  core cycle and forwards of other lines proceed in the other bank. With one single-ported bank
  no pool write, read-modify-write read or forward could be done while the drain runs: the pool
  (5 entries) is full within a few cycles and ``wb_credit`` stops every write for the rest of
  the drain, up to cfg_wr_hi_wm - cfg_wr_lo_wm back-to-back WRs (16 at camera-soc, 4 at
  doorbell-cam with the reset watermarks). Write-in during a full-rate drain: one line per
  cycle with two banks, none with one.
- Landing RAM. Fill data arrives without back-pressure, up to one line per core cycle (fill RDs
  back to back). A fill that takes a pool entry holds it for at least four cycles (its
  read-modify-write read, the merge of the RAM data, the RAM write), so the pool absorbs a burst
  of at most five fills and then one per four cycles through the fill entry, less while drains
  and forwards take the banks. Without the landing RAM the scheduler would have to hold each
  fill RD until an entry is sure to be free at the fill's arrival, a read latency later, which
  the entries' RAM steps (behind drains and forwards) do not let it know. With the landing RAM
  (one row per line) every fill is kept: fill RDs issue at the DRAM's rate, up to WB_LINES in
  flight, one per core cycle.

Measured. The second bank against a diagnostic copy with one: in a copy of the tree,
``fl_wbuf_data.v`` has ``wr_free1`` tied low, so every pool write goes to bank 0, ``loc`` stays
0 and bank 1 is never written or read (a one-bank buffer's timing; bank 1's area stays). Both
copies ran the same tests at the same seeds from their own builds. Both had the port line
buffer at three lines and the ROB forward credit at one held line (the variants measured in
``doc/units/axi_port.rst`` and ``doc/units/dfi.rst``; neither is on the write path).
``test_wbuf_stream`` streams full lines from every port with no reads (its module text defines
the figures); ``test_random`` reports the span of its fixed random traffic in tREFI;
``test_wbuf_perf`` the WR commands issued while the write queue is at or above its high
watermark.

============================================= ========== =========== ============ ============
Figure                                        camera-soc camera-soc  doorbell-cam doorbell-cam
                                              two banks  one bank    two banks    one bank
============================================= ========== =========== ============ ============
test_wbuf_stream: core cycles per line in     1.00       1.83        1.99         1.99
test_wbuf_stream: core cycles per WR          1.09       1.87        1.94         1.94
test_wbuf_stream: WR one cycle after the last 367 of 384 200 of 384  65 of 128    64 of 128
test_wbuf_stream: B between back-to-back WRs  350        74          3            2
test_random: span of its traffic (tREFI)      3.67       3.67        1.13         1.42
test_random: cycles with no write credit      249        1,165       1,339        1,391
test_single_beat_wr: cycles per B, sequential 1.0010     1.1435 fail 1.9979       1.9979
test_single_beat_wr: the same, eight lines    1.4241     1.7466      2.4251       2.4251
test_perf_adaptive: adaptive utilization      0.6906     0.6956      -            -
test_perf_adaptive: row-hit-first             0.6516     0.6576      -            -
test_wbuf_perf: WR above the high watermark   532        360         71           84
test_wbuf_perf: cycles above it               2,411      1,625       1,042        1,021
============================================= ========== =========== ============ ============

At camera-soc the second bank nearly doubles the write-in rate of a full-line stream: with one
bank the pool cannot write a line into the RAM while the drain reads it, the credit falls, and
the drain itself slows (fewer lines reach the write queue in time). With one bank
test_single_beat_wr fails at camera-soc (1.1435 core cycles per B against its bound of 1.0042;
at doorbell-cam both give 1.9979 against 2.0607), so the second bank is needed by a test and
stays. At doorbell-cam the two ports supply at most one line per 1.6 core cycles and the
stream is bound by the ports, but
test_random's fixed traffic takes 26 % longer with one bank (test_random at camera-soc runs for
a fixed number of tREFI, so its span does not move there). test_perf_adaptive does not depend
on it (0.6956 with one bank, 0.6906 with two). Runs: each configuration from two copies of the
tree, ``dv/run.py -c <config> --no-model-tests`` with test_wbuf_stream (then named
test_wbuf_write_stream), test_random, test_wbuf_perf, test_single_beat_wr and, at camera-soc,
test_perf_adaptive; the two-bank test_wbuf_stream, test_single_beat_wr and test_perf_adaptive
figures at camera-soc come from a second run of the two-bank copy with ``--no-build``.

The landing RAM was not measured: without it a fill that finds neither the fill entry nor a
spare entry free has nowhere to go (the fill data has no back-pressure), so a copy without it
loses data rather than running slower, and the scheduler's fill-RD issue would have to change
to make one; no such copy was made.

Latency
-------

=============================== ===============================================================
Event                           Core cycles
=============================== ===============================================================
read check / write in at M      rco_* / wao_* in M + 1 (registered)
event of cycle t                wb_need_fill, wb_fwd_ok from t + 1 (a drain request in t also
                                masks its line's wb_need_fill in t)
drain_req in c                  RAM read c, bypass c + 1, drain_rsp_* in c + 2 (registered)
forward accepted in a           RAM read a, bypass a + 1, fwd_valid/rob_idx/data/uerr in a + 2
fill RD issue in c              fill busy (line kept, not freed) from c; fill_valid in c + 3 or
                                later; need set again in c + 1 if it is low in c and the line is
                                not complete
fill arrival in f               merged in f (direct) or, landed, in f + 2 at the earliest and
                                f + 5 + 5 k + A + B at the latest ("Progress")
wb_credit                       registered; valid for a grant in the cycle it is high
=============================== ===============================================================

Timing
------

All line state is in flops; the RAMs hold data only, and no step searches a RAM. The longest
paths are in stage M: the CAM compare (WB_LINES x LADDR_W equality) feeding the one-hot line
select, and for a write the strobe select of the hit line, the partial-word check and the merge
or allocate decision that enables the line registers and the pool entry. The credit is a
population count of free lines and a compare, registered.

Not implemented
---------------

- A merge that leaves an incomplete line with no byte to read from DRAM (ECC on: only whole
  words missing) while its fill RD is in flight keeps the need: the WR waits for that fill
  (slower, never wrong; no second fill RD).
- Merges into a line that reads reference are never done (a new line is taken).
- The piece in stage M is counted exactly in the credit, the two pieces behind it are not: in
  the cycle a WR drains the line that a stream is writing, that line's pool entry cannot be
  written to the RAM (its drain bypass reads it in the next cycle) while the next piece takes a
  new line and a new entry, and the credit falls for one cycle (once every 23 cycles in the
  one-address stream of ``test_single_beat_wr``: 1.047 core cycles per B).
- A piece that merges into a line without a pool entry (the line's entry was written to the
  RAM) needs a read-modify-write read unless it covers every byte the line holds; its entry is
  held for four cycles, so pieces spread over many lines run below one per cycle (1.424 core
  cycles per B over eight lines in ``test_single_beat_wr``).
- Pool entries: 5 (one for fills). Many partial writes to different lines in a row, with drains
  and forwards keeping both banks busy, lower wb_credit until the read-modify-write reads get
  their bank.
- The fill entry has no priority over forward reads in the RAM banks; drains and forwards that
  keep both banks busy in every cycle stop every pool entry, the fill entry included.
