Address mapper (fl_addr_map)
============================

Overview
--------

``fl_addr_map`` turns a line address into DRAM coordinates: rank, bank group, bank, row and
column. The top level has two instances with the same configuration, one after the read grant
register (``u_map_rd``) and one after the write grant register (``u_map_wr``), so read and write
pieces keep the same latency to the write data buffer and their grant order there.

File: ``rtl/addr_map/fl_addr_map.v``.

Interfaces
----------

================ ===============================================================================
Group            Signals
================ ===============================================================================
Configuration    cfg_map_rank_pos, cfg_map_bg_pos, cfg_map_ba_pos, cfg_map_row_pos,
                 cfg_map_col_pos (POS_W = 5 bits: the lowest line-address bit of each field),
                 cfg_map_bg_xor_en, cfg_map_bg_xor_pos (MAP0, MAP1), cfg_map_row_w (1 ..
                 ROW_W), cfg_map_col_w (4 .. COL_W) (MAP2): the active set of ``fl_regs_map``
Request in       s_valid, s_laddr (LADDR_W; the low MAP_W bits are mapped), s_user (USER_W,
                 passed through)
Mapped out       m_valid, m_laddr, m_user, m_rank (RANK_W = 1), m_bg (BG_W), m_ba (BA_W),
                 m_row (ROW_W), m_col (COL_W, bits 2:0 zero)
================ ===============================================================================

No handshake: every s_valid is taken; m_valid is s_valid one cycle later.

Mapping
-------

Each field is a contiguous bit field of the mapped bits s_laddr[MAP_W-1:0] starting at its
programmed position: rank (RANK_BITS = 1 bit with two ranks, none with one: m_rank = 0), bank
group (BG_W bits), bank (BA_W), row (cfg_map_row_w bits) and column (cfg_map_col_w - 3 bits:
one line is one BL8 burst of 8 columns, so m_col = {column field, 3'b000}). Row and column bits
above the programmed widths are zero (AND with a mask decoded from the width), so one build
with ROW_W = 17 serves 4 Gb (15 row bits), 8 Gb (16) and 16 Gb (17) devices. Bits of a field
that fall above MAP_W read as zero.

Bank-group hash: with cfg_map_bg_xor_en, m_bg = bank-group field XOR row-field bits
[cfg_map_bg_xor_pos +: BG_W] (row bits above the row field read as zero). Consecutive rows of one
bank then land in different bank groups.

The register file applies only maps whose fields tile the low bits of the mapped width exactly
(no overlap, none outside) with MAP_LIMIT a multiple of 4 KiB of address space and at most the mapped size, and
only while nothing is outstanding or before initialization (CTRL.map_apply, CTRL.init_start; a
refused apply sets STATUS.map_err, ``doc/registers.rst``); the mapper itself does not check.
The map therefore never changes under a request in flight.
Addresses at or above MAP_LIMIT never reach DRAM: the port marks them DECERR before the arbiter,
and the buffer's read check is not asked for them.

Latency
-------

One register stage. m_valid is reset; m_laddr, m_user and the fields are enable-only registers
loaded when s_valid. The write instance carries the line data and strobes in s_user.

Timing: one right barrel shift per field (MAP_W bits, 5 stages) from the arbiter's grant
register, an AND with the width mask (decoded from the static width register in parallel with the
shift), and for the bank group a second shift of the row field in series with the XOR: about
eleven logic levels, well inside one cycle. The latency stays one cycle.

Not implemented
---------------

- Only contiguous fields; no hash on bank or rank bits.
- Per-rank or per-region maps, and channel interleaving (next release), are not provided.
