DFI datapath and read reorder buffer (fl_dfi, fl_rob)
=====================================================

Overview
--------

``fl_dfi`` turns the command bus into the DFI command phases, drives ODT per rank from the
programmed ODT maps, reads write data from the write data buffer at WR issue, encodes SECDED
and drives it at tphy_wrlat + tphy_wrdata, asserts
the read-data enables, gathers and decodes the returning read data and sends each line to the
ROB or, for a fill read, to the write data buffer. ``fl_rob`` holds every read line from the
arbiter's grant to its release to the port, in {requester, AXI ID} order. Signal meaning and
encodings on the PHY side are those of ``doc/dfi.rst``.

Files (``rtl/dfi/``): ``fl_dfi.v`` (top), ``fl_dfi_window.v`` (per-clock window schedule of
dfi_wrdata_en, dfi_rddata_en and dfi_odt), ``fl_dfi_cmd.v`` (command group, CKE, ODT, reset),
``fl_dfi_wr.v`` (write data, encoders, mask, error injection), ``fl_dfi_rd.v`` (read enables,
read tag FIFO, gather, decoders, ECC log); ``fl_rob.v`` (top, entry fields, line RAM, forward
FIFO, response registers), ``fl_rob_alloc.v`` (free list), ``fl_rob_order.v`` (per-ID order),
``fl_rob_pick.v`` (release pick). The codec is ``rtl/ecc`` (``doc/units/ecc.rst``).

Interfaces
----------

================ =================================================================================
Group            Signals
================ =================================================================================
Configuration    cfg_timing (CL, CWL, tphy_wrlat, tphy_wrdata, trddata_en), cfg_odt_wr_map,
                 cfg_odt_rd_map (NUM_RANKS bits per target rank), cfg_ecc_en, cfg_inj_arm,
                 cfg_inj_data_mask, cfg_inj_ecc_mask; inj_done
Initialization   init_done, init_reset_n, init_cke (per rank)
Command bus      cmd_col_*, cmd_row_* (from ``fl_sched``)
Write buffer     drain_req_valid/line (out, at WR issue);
                 drain_rsp_valid/data/strb/poison (in, two cycles later); fill_valid/line/data/
                 uerr (out)
ROB              rd_valid, rd_rob_idx, rd_data, rd_uerr (per word), rd_cerr
ECC log          ecc_ev_cerr, ecc_ev_uerr, ecc_ev_bank, ecc_ev_row, ecc_ev_col, ecc_ev_syndrome
Status, events   dp_idle, ev_rd_data, ev_wr_data
DFI              dfi_address, bank, bg, act_n, cs_n, cke, odt, reset_n, wrdata_en, wrdata,
                 wrdata_mask, rddata_en (out); rddata, rddata_valid (in); phase k at [k*W +: W]
================ =================================================================================

``fl_rob``: rob_alloc_valid/idx (out, registered offer) and rob_alloc (in) to the arbiter;
a_rd_valid/req/id/meta/decerr/rob_idx (the grant); rd_* from ``fl_dfi``;
fwd_valid/rob_idx/data/uerr and fwd_credit (write buffer forwards, with the buffer's poison
flags per word); rsp_valid and rsp_ready (per requester), rsp_data, rsp_id, rsp_meta, rsp_uerr,
rsp_decerr, rsp_cerr; rob_empty. ``rsp_valid`` is also the line release that the arbiter's
admission counts (``doc/units/arb.rst``).

Nothing in ``fl_dfi`` has back-pressure: the command bus, the drain response and the PHY read
data are taken as they come.

Command group (fl_dfi_cmd)
--------------------------

One register stage: a command on the bus in cycle c is on ``dfi_*_pN`` in cycle c + 1, DRAM
clock T = 4(c + 1) + N. The column command goes on its phase, the row-slot command on its own
(should both name one phase the column command wins; the scheduler never does that). A phase
without a command has every chip select high. CKE follows init_cke before init_done; after it,
CKE of a rank goes low from the phase of SRE or PDE and high from the phase of SRX or PDX and
keeps its value on every later phase. dfi_reset_n is init_reset_n, registered.

ODT. The DDR4 ODT pin is registered by the device on the rising clock edge like a command
(JESD79-4, "On-Die Termination", "Synchronous ODT Mode": RTT_NOM turns on DODTLon = CWL + AL +
PL - 2 clocks after ODT is registered high and off DODTLoff = CWL + AL + PL - 2 clocks after it
is registered low; ODT stays high at least ODTH8 = 6 nCK for BL8, ODTH4 = 4 nCK for BC4,
counted from the WR). The DFI specification carries ``dfi_odt`` in the control (command)
interface with the timing of the command signals (tctrl_delay), so the controller places ODT
on the DFI phase of the DRAM clock it means. AL = PL = 0 and 1 tCK preambles (the mode
registers the init sequence writes); only BL8 is used, so ODTH4 applies to no command.

- WR to rank r at clock T: every rank in cfg_odt_wr_map[r*NUM_RANKS +: NUM_RANKS] has ODT high on
  T .. T + 5 (ODTH8 from the WR). RTT_NOM of a non-target rank is then on from T + CWL - 2 to
  T + CWL + 4, which covers the write preamble (T + CWL - 1), the burst (T + CWL .. T + CWL + 4)
  and the postamble. The target rank terminates with RTT_WR from the WR command itself
  (JESD79-4, "Dynamic ODT"; "ODT Mode Register and ODT State Table": RTT_WR is applied
  regardless of the ODT pin); the reset map also drives its pin, for devices set up with
  RTT_NOM and no RTT_WR.
- RD to rank r at clock T: every rank in cfg_odt_rd_map[r*NUM_RANKS +: NUM_RANKS] has ODT high on
  T + CL - CWL .. T + CL - CWL + 5. RTT_NOM of those ranks is on from T + CL - 2 to T + CL + 4:
  the same window around the read burst (preamble T + CL - 1, data T + CL .. T + CL + 4) as a
  write gives around the write burst. A target rank named in its own read map is harmless: the
  device disables its termination while it drives (JESD79-4, "ODT During Reads").
- CL - CWL is taken as 0..RD_ODT_OFF_MAX (31); a set with CL < CWL gets its read ODT from the
  RD command on (too late to cover the read preamble), which no DDR4 speed bin needs (CWL <= CL
  in every bin).

ODT of a rank is the OR of its windows, from a 40-clock schedule per rank (``fl_dfi_window``;
latest clock: phase 3 + 31 + 5). ODT is low on every phase outside them.

Write data (fl_dfi_wr)
----------------------

WR on the command bus in cycle c at phase p (DFI clock T = 4(c + 1) + p), W = tphy_wrlat, D =
tphy_wrdata (DFI: dfi_wrdata_en to dfi_wrdata), n = floor((p + W + D) / 4):

============ ====================================================================================
Cycle        Work
============ ====================================================================================
c            dfi_wrdata_en scheduled on clocks T + W .. T + W + 3 (a bit schedule, like the read
             enables); drain_req to the write data buffer (it closes the line, see below); the
             placement of the line scheduled for cycle c + n
c + 2        drain response: SECDED check bits per word, poison (check bits 1:0 inverted: a
             double error), error injection (word 0 of the first line after arming, data and
             check-bit masks), byte mask; with n = 2 the line is rotated to its first data phase
             (p + W + D) mod 4 and loaded into the DFI data registers at the end of the cycle,
             else it is pushed into the line FIFO
c + n        (n > 2) the line leaves the FIFO, is rotated and loaded into the DFI data registers
c + n + 1    beat pairs on dfi_wrdata from phase (p + W + D) mod 4 on; the phases past phase 3
             leave through a carry register in c + n + 2
============ ====================================================================================

So the data is on the DFI on clocks T + W + D .. T + W + D + 3 and the enables on T + W .. T + W +
3. Limits (``fl_defs.vh``): W = ``FL_PHY_WRLAT_MIN`` (8) .. ``FL_PHY_WRLAT_MAX`` (24) and D = 0 ..
``FL_PHY_WRDATA_MAX`` (7).

- Lower bound. The drain response comes two cycles after the request and the DFI data
  registers load in the response's cycle (encoder, mask and rotation in one stage), so the
  first data phase is at least two cycles after the cycle of the WR on the DFI: p + W + D >= 8
  for p = 0. The enables alone have no lower bound; W below 8 is refused because the data would
  be late when D = 0. With the reset CWL = 16, tphy_wrlat = 8 .. 16 covers PHYs that take the
  data up to two controller cycles before the DRAM write latency.
- When the buffer is read. The drain request is the write data buffer's record that the WR
  has issued: from that cycle the line takes no merge, a read that hits it goes to DRAM behind
  the WR, and no fill RD can follow for it (the write-queue entry is gone with the WR;
  ``doc/units/wbuf.rst``). Reading the buffer later than the WR would leave a window in which a
  read makes the buffer wait for a fill that never comes, so the read is at the WR and only the
  encoded line waits, as long as the latency needs: n - 2 cycles, zero at the smallest
  latencies (direct placement, no FIFO). Reading the buffer just in time would need a separate
  "WR issued" input of the write data buffer.
- Line FIFO depth. A line is pushed at the end of c + 2 and leaves in c + n <= c + POP_MAX with
  POP_MAX = floor((3 + W_MAX + D_MAX) / 4) = 8; with at most one WR per cycle at most POP_MAX -
  2 = 6 lines wait at once (a push into a full FIFO is taken in the cycle of its pop), so the
  FIFO has 6 lines. The upper limits are chosen so that W_MAX + D_MAX = 31 keeps the 6 lines of
  storage; every WR has its own data cycle (column commands are at least tCCD_S >= 4 clocks
  apart), so a direct line and a FIFO pop never meet and lines leave in issue order.

Mask: with ECC a word is written whole or not at all (every byte lane of the beat masked when
the word has no strobe; partial words are filled by the write buffer before they drain);
without ECC the byte lanes follow the strobes and the ECC lane is masked. A missing drain
response leaves the slot fully masked. WR commands are at least tCCD_S apart, so two lines
never claim one phase.

Read data (fl_dfi_rd)
---------------------

Each RD pushes {tag, bank, row, column} into the read tag FIFO (reads return in command order)
and schedules dfi_rddata_en on clocks T + trddata_en .. + 3 (trddata_en taken as 0 ..
``FL_RDDATA_EN_MAX`` = 63).

Read tag FIFO depth. A RD at phase p of cycle c (clock T = 4(c + 1) + p) with L = trddata_en +
tphy_rdlat has its last valid phase at clock T + L + 3, in cycle c + 1 + floor((p + L + 3) / 4),
where its entry pops. With at most one column command per cycle, the FIFO holds at most M = 1 +
floor((p + L + 3) / 4) entries when a RD arrives, and the push is taken in the cycle of a pop
when full, so M <= TAGQ_DEPTH suffices. TAGQ_DEPTH = min(ROB_DEPTH + WB_LINES, 32): the first
term is the number of reads that can be in flight at all (one per ROB entry and one fill per
write-buffer line), the second the latency bound: with 32 entries and p = 3, L <= 121 nCK
(``FL_RD_LAT_MAX``). doorbell-cam's 24 entries hold every read it can have in flight, so any
latency fits there. Data
is gathered by dfi_rddata_valid, four valid phases per line from any phase, possibly over two
cycles; at most one line completes per cycle. If X is the cycle of a line's last valid phase,
the line is captured at the end of X, decoded (SECDED per word; with ECC off the data passes
and no error is reported) and registered at the end of X + 1: rd_valid (or fill_valid for a
tag with bit TAG_W-1 set) is high in X + 2 with the corrected data and the per-word
uncorrectable flags. A line with a corrected or uncorrectable word pulses ecc_ev_cerr/uerr with
the bank, the row (kept per bank from the ACTs), the column of the logged word (first
uncorrectable, else first corrected) and its syndrome.

dp_idle: no column command on the bus, no drain or write data pending, no ODT window, no read
in the tag FIFO, no partial line and no read enable scheduled.

Read reorder buffer (fl_rob)
----------------------------

- Allocation: the lowest free entry is offered as a register; the arbiter takes it with
  rob_alloc and grants the piece in the next cycle (a_rd_valid with that index), which writes the
  entry's requester, ID, meta and DECERR flag and links the entry behind the tail of its
  {requester, ID} (one CAM compare over the tails; no tail: the entry is head). A DECERR entry
  is complete at once (zero data). Space is reserved before the RD exists, so read data always
  has a place: the ROB never back-pressures the DFI and cannot deadlock.
- Completion: a DRAM line (rd_valid) writes the line RAM and the entry's error flags; a forward
  enters a 6-line FIFO that writes the RAM and the entry's uncorrectable flags (fwd_uerr, no
  corrected flag) in cycles without a DRAM line (fwd_credit while at most three lines are held,
  covering the forwards accepted and not yet delivered; sizing under "Line storage"; a compare
  of the FIFO's registered level only, so the read return and the release pick of the cycle do
  not reach the write buffer's forward handshake). The RAM has one write port and DRAM lines
  take it in every cycle they arrive (they have no back-pressure), so under a saturating
  read stream a forward could wait for a gap indefinitely; the FIFO's head line is therefore
  also a release candidate of its own (forward bypass, below) and leaves the FIFO when released,
  whether or not it was written to the RAM (a RAM write in the same cycle is harmless: the
  released entry is not marked complete).
- Release, one line per cycle: round robin over the requesters whose rsp_ready is high; for the
  winner its oldest releasable entry (complete and head of its ID; age is the grant order,
  kept in an allocation-order matrix, ``fl_age_matrix``, over the entries), else the DRAM line
  arriving in this cycle if its entry is head of its ID (bypass), else the forward FIFO's head
  line if its entry is head of its ID (forward bypass). The line is presented in the next cycle
  for one cycle (rsp_valid is a push; rsp_ready in cycle t must guarantee room for the line
  presented in t and one more): from the RAM (read issued with the pick), the bypassed line, the
  forward FIFO's head line, or zero for DECERR. The release passes the head to the next entry of the ID and frees
  the entry, which can be offered again two cycles later.
- Latency: rd_valid in t to rsp_valid in t + 1 (bypass); a stored line is releasable from the
  cycle after its RAM write; a forward at the FIFO head in t (fwd_valid in t - 1) is a release
  candidate in t, so with its entry head of its ID it is released within NREQ cycles (round
  robin) whatever the DRAM line rate.
- Checker: ``dv/assertions/fl_rob_rel_chk.sv`` (bound into ``fl_rob``): every release comes
  with a pick and a presented line, at most one per cycle, and a stored line released for a
  requester is its oldest releasable line (by a grant sequence number of its own).

Line storage
------------

The line-wide arrays of this unit, each sized from the latency it covers (doorbell-cam line 256
bits, camera-soc 512):

- Line FIFO of ``fl_dfi_wr`` (encoded lines waiting out the write latency): 6 lines, stays.
  ``WQ_DEPTH = POP_MAX - DRAIN_LAT`` with ``POP_MAX = floor((3 + FL_PHY_WRLAT_MAX +
  FL_PHY_WRDATA_MAX) / 4)`` is derived in the RTL from the legal timing range and checked at
  elaboration ("Write data" above gives the count). It is exact: at one WR per cycle (tCCD_S =
  4 nCK, one controller cycle) and the largest legal tphy_wrlat (24) and tphy_wrdata (7), six
  lines wait at once. The range itself is the register file's (``doc/registers.rst``, "Timing
  set"); the controller has no additive or parity latency, so the write latency is CWL (at
  most 20 nCK, JESD79-4 "Mode Register MR2", CWL), and the range leaves tphy_wrlat 4 nCK above
  it for a PHY that delays its command path. A range ending at 20 would give 5 lines. The FIFO
  exists because the line is read from the write data buffer at WR issue (the read closes the
  line, "Write data" above); reading it just in time would remove the FIFO but needs a "WR
  issued" input on the write data buffer, which this unit does not have.
- Reset of decoded indexes: the forward FIFO's ROB index field (``fl_fifo_sync`` ``CTRL_W``)
  and the read datapath's output line index (``rd_rob_idx``, ``fill_line``) are reset, so
  that the one-hot decodes of the ROB and the write buffer never read an unwritten value,
  also in a gate-level simulation started from X (``make gls``); the line data is not reset.
- ROB forward FIFO: 6 lines (8 before). The write data buffer delivers a forward two cycles
  after accepting it (``fwd_valid`` in a + 2, registered; ``doc/units/wbuf.rst``, "Latency"),
  and accepts one only with ``fwd_credit`` high. The credit is high while at most
  ``FWD_SLACK`` = 3 lines are held; a forward accepted in t may find the two accepted in t - 2
  and t - 1 not yet pushed, so ``FWD_DEPTH = FWD_SLACK + FWD_LAT + 1`` = 6 lines hold every
  forward the credit lets in. The 8 lines before assumed four cycles from acceptance to
  ``fwd_valid``; the credit threshold is the same, so the FIFO never held more than 6 lines and
  the ROB's timing is unchanged (at camera-soc this tree gives the README's figures of
  test_perf_seq, test_fill_wait, test_perf_adaptive and test_bandwidth to the last digit).
  While DRAM lines hold the RAM's write port, held lines leave only by the forward bypass, and
  the three held lines let forwards queue behind a head that waits for its ID. A threshold of
  one held line (4 lines of FIFO) was run at camera-soc (``dv/run.py -c camera_soc
  --no-model-tests`` with test_perf_seq, test_bandwidth,
  test_fill_wait, test_rready_hold, test_random and test_wbuf_perf, from a copy of the tree,
  against the same copy with three; both copies had the port line buffer at three lines, see
  ``doc/units/axi_port.rst``): every figure was the same except test_random's (3.67
  against 3.59 tREFI for its traffic, 249 against 207 cycles with no write-buffer credit; the
  race count of test_race_rmw, 352 against 361, also moved), so three stay. An overrun
  (a forward arriving at a full FIFO) is flagged by the FIFO's bound checker (``s_valid``
  dropped before ``s_ready``); that check was not run against a planted undersized FIFO.
- Line RAM: ``ROB_DEPTH`` lines, one per entry (``doc/signoff.rst``, "RAM macros and area",
  for flops or macros).

Flop bits of ``fl_rob`` at doorbell-cam (Yosys on the ASAP7 list, ``synth -run :fine``,
``memory_map``, ``opt -fast``, ``stat -width``, hierarchy kept; the method of
``doc/signoff.rst``, "RAM macros and area"): 7,603 with the line RAM in flops and the 8-line
forward FIFO, 3,508 with the line RAM in macros, 2,971 with the 6-line forward FIFO (whole
design: 42,059, 37,964, 37,427). The line FIFO of ``fl_dfi_wr`` is unchanged (``fl_dfi``:
5,110).

Hazards
-------

- The line RAM is never read at the address written in the same cycle: an entry becomes
  releasable only the cycle after its write, and a bypassed line (DRAM or forward) is not read
  from the RAM.
- An entry released in the cycle a same-ID entry is allocated is not linked; the new entry is
  head at once.
- The write path relies on the drain response exactly two cycles after the request and the
  read path on the PHY returning lines in command order.

Not implemented, limits
-----------------------

- The read tag FIFO covers trddata_en + tphy_rdlat up to ``FL_RD_LAT_MAX`` = 121 nCK (see
  "Read data"); the register file refuses a set beyond it. Outside the limit a RD that finds
  the FIFO full would get no read enable and its ROB entry would never complete.
- The release prefers a requester's stored line over its arriving (bypass) line even when the
  arriving one is older; the arriving line is stored and released in age order from the next
  cycle, so the difference is one cycle, not a starvation.
- Read data valid phases without an outstanding RD are dropped without an error flag.
- No CRC, no data bus inversion, no 2 tCK preambles, no additive or parity latency, no write leveling or read training in the PHY
  sense (the training read-back of ``fl_init`` uses ordinary reads).
