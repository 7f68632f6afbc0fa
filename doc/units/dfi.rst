DFI datapath and read reorder buffer (fl_dfi, fl_rob)
=====================================================

Overview
--------

``fl_dfi`` turns the command bus into the DFI command phases, reads write data from the write
data buffer at WR issue, encodes SECDED and drives it at the programmed write latency, asserts
the read-data enables, gathers and decodes the returning read data and sends each line to the
ROB or, for a fill read, to the write data buffer. ``fl_rob`` holds every read line from the
arbiter's grant to its release to the port, in {requester, AXI ID} order. Signal meaning and
encodings on the PHY side are those of ``doc/dfi.rst``.

Files (``rtl/dfi/``): ``fl_dfi.v`` (top), ``fl_dfi_cmd.v`` (command group, CKE, ODT, reset),
``fl_dfi_wr.v`` (write data, encoders, mask, error injection), ``fl_dfi_rd.v`` (read enables,
read tag FIFO, gather, decoders, ECC log); ``fl_rob.v`` (top, entry fields, line RAM, forward
FIFO, response registers), ``fl_rob_alloc.v`` (free list), ``fl_rob_order.v`` (per-ID order),
``fl_rob_pick.v`` (release pick). The codec is ``rtl/ecc`` (``doc/units/ecc.rst``).

Interfaces
----------

================ =================================================================================
Group            Signals
================ =================================================================================
Configuration    cfg_timing (CWL, tphy_wrlat, trddata_en), cfg_ecc_en, cfg_inj_arm,
                 cfg_inj_data_mask, cfg_inj_ecc_mask; inj_done
Initialization   init_done, init_reset_n, init_cke (per rank)
Command bus      cmd_col_*, cmd_row_* (from ``fl_sched``)
Write buffer     drain_req_valid/line (out, at WR issue); drain_rsp_valid/data/strb/poison (in,
                 two cycles later); fill_valid/line/data/uerr (out)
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
rsp_decerr, rsp_cerr; rob_empty.

Nothing in ``fl_dfi`` has back-pressure: the command bus, the drain response and the PHY read
data are taken as they come.

Command group (fl_dfi_cmd)
--------------------------

One register stage: a command on the bus in cycle c is on ``dfi_*_pN`` in cycle c + 1, DRAM
clock T = 4(c + 1) + N. The column command goes on its phase, the row-slot command on its own
(should both name one phase the column command wins; the scheduler never does that). A phase
without a command has every chip select high. CKE follows init_cke before init_done; after it,
CKE of a rank goes low from the phase of SRE or PDE and high from the phase of SRX or PDX and
keeps its value on every later phase. ODT of rank r is high on clocks T + CWL - 2 .. T + CWL + 5
of a WR to rank r at clock T, from a 40-clock schedule per rank (CWL taken as 2..31).
dfi_reset_n is init_reset_n, registered.

Write data (fl_dfi_wr)
----------------------

============ ====================================================================================
Cycle        Work (WR on the bus in cycle c at phase p, T = 4(c + 1) + p, W = tphy_wrlat)
============ ====================================================================================
c            drain_req to the write data buffer; pop cycle scheduled
c + 2        drain response: SECDED check bits per word, poison (check bits 1:0 inverted: a
             double error), error injection (word 0 of the first line after arming, data and
             check-bit masks), byte mask; the line enters a 6-line queue
c + (p+W)/4  line popped (integer division); beat pairs 0..3 placed from phase (p + W) mod 4 on,
             the phases that leave the cycle through a carry register into the next one
============ ====================================================================================

The data is on the DFI on clocks T + W .. T + W + 3. W is taken as 16..31 (``FL_PHY_WRLAT_MIN``
leaves the two drain cycles, the encoder and the queue). Mask: with ECC a word is written whole
or not at all (every byte lane of the beat masked when the word has no strobe; partial words
are filled by the write buffer before they drain); without ECC the byte lanes follow the
strobes and the ECC lane is masked. A missing drain response leaves the slot fully masked.
WR commands are at least tCCD_S apart, so two lines never claim one phase and at most six are
between drain and pop.

Read data (fl_dfi_rd)
---------------------

Each RD pushes {tag, bank, row, column} into the read tag FIFO (reads return in command order)
and schedules dfi_rddata_en on clocks T + trddata_en .. + 3 (trddata_en taken as 0..63). Data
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
  enters an 8-line FIFO that writes the RAM and the entry's uncorrectable flags (fwd_uerr, no
  corrected flag) in cycles without a DRAM line (fwd_credit while at most three lines are held,
  covering the forwards accepted and not yet delivered).
- Release, one line per cycle: round robin over the requesters whose rsp_ready is high; for the
  winner its lowest-index releasable entry (complete and head of its ID), else the DRAM line
  arriving in this cycle if its entry is head of its ID (bypass). The line is presented in the
  next cycle for one cycle (rsp_valid is a push; rsp_ready in cycle t must guarantee room for the
  line presented in t and one more): from the RAM (read issued with the pick), the bypassed
  line, or zero for DECERR. The release passes the head to the next entry of the ID and frees
  the entry, which can be offered again two cycles later.
- Latency: rd_valid in t to rsp_valid in t + 1 (bypass); a stored line is releasable from the
  cycle after its RAM write.

Hazards
-------

- The line RAM is never read at the address written in the same cycle: an entry becomes
  releasable only the cycle after its write, and a bypassed line is not read from the RAM.
- An entry released in the cycle a same-ID entry is allocated is not linked; the new entry is
  head at once.
- The write path relies on the drain response exactly two cycles after the request and the
  read path on the PHY returning lines in command order.

Not implemented, limits
-----------------------

- The read tag FIFO holds min(ROB_DEPTH + WB_LINES, 32) reads: enough for one RD per cycle over
  trddata_en + tphy_rdlat up to about 100 nCK. A RD that finds it full gets no read enable and
  its ROB entry never completes; timing sets beyond that latency are not supported.
- Among the IDs of one requester the release order is by entry index, not age: under sustained
  R-channel back-pressure a stream on one ID can delay a ready line of another ID.
- Read data valid phases without an outstanding RD are dropped without an error flag.
- No read ODT, no CRC, no data bus inversion, no write leveling or read training in the PHY
  sense (the training read-back of ``fl_init`` uses ordinary reads).
