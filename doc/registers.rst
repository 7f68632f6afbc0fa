Register map
============

APB4 slave, 32-bit registers, 12-bit byte address (4 KiB), word aligned. PSTRB is honoured per
byte on RW registers. An access to an unmapped address, a write to a read-only register, or a
write while PPROT[1] = 1 (non-secure) is refused with PSLVERR (a read returns 0) and sets
IRQ_RAW.apb_err. The register file sits in the core clock domain; APB accesses cross through a
handshake synchronizer (``fl_apb_cdc``) and take about 8 APB cycles.

Access types: RW read-write, RO read-only, W1P write 1 to pulse (reads 0), W1C write 1 to clear.

The register tables are generated from the register description ``rtl/regs/fl_ddrc_regs.rdl``
(SystemRDL; ``make regs`` also generates the C header ``sw/fl_ddrc_regs.h`` and the IP-XACT
component ``rtl/regs/fl_ddrc_regs.xml`` from it). A field whose type differs from its register's
carries its own. Reset gives one value where both shipped configurations agree, else
``c:`` camera-soc and ``d:`` doorbell-cam. Bits that no field describes are reserved: write 0;
they read 0, so a register's reset value is its whole word.

Identification and control
--------------------------

.. Generated register table: ident

====== ====== ==== ============== ================================================================
Offset Name   Type Reset          Fields
====== ====== ==== ============== ================================================================
0x000  ID     RO   0x464C_4452    | Identification
                                  | [31:0] id: 0x464C4452 ("FLDR")
0x004  HW_CFG RO   c: 0x3F20_2016 | Build configuration
                   d: 0x0F08_0862 | [2:0] num_ports: NUM_PORTS
                                  | [4] two_ranks: NUM_RANKS - 1
                                  | [5] dq32: DQ_W is 32
                                  | [6] x16: x16 devices
                                  | [15:8] rdq_depth: RDQ_DEPTH
                                  | [23:16] wb_lines: WB_LINES
                                  | [31:24] rob_depth_m1: ROB_DEPTH - 1
0x008  CTRL   RW   0x0000_0079    | Control
                                  | [0] ctrl_en: ports accept traffic
                                  | [1] init_start (W1P): start the initialization sequence
                                  | [2] train_en: training read-back after initialization
                                  | [3] ecc_en: ECC on
                                  | [4] ref_en: refresh on
                                  | [5] zq_en: periodic ZQ calibration on
                                  | [6] ap_en: auto-precharge on
                                  | [7] cg_en: clock gating on
                                  | [8] pd_en: automatic power-down on
                                  | [9] sr_en: automatic self-refresh on
                                  | [10] sw_sr_req: self-refresh by software request
                                  | [11] scrub_en: background scrubber on; clearing it pauses the
                                    pass (a read already offered completes), setting it again
                                    continues after the last line read (line 0 after reset)
                                  | [12] timing_apply (W1P): apply the shadow timing set
                                  | [13] map_apply (W1P): apply the shadow address map
0x00C  STATUS RO   0x0000_0010    | Status
                                  | [0] init_done: initialization done
                                  | [1] train_done: training done (sticky)
                                  | [3:2] train_pass: training passed, per rank
                                  | [5:4] sched_table: history table in use (0 read-heavy, 1
                                    balanced, 2 write-heavy)
                                  | [6] timing_apply: timing apply pending
                                  | [11:8] pwr_state0: rank 0 power state (0 idle, 1 power-down, 2
                                    self-refresh)
                                  | [15:12] pwr_state1: rank 1 power state
                                  | [16] map_err: shadow address map illegal or last apply refused
                                  | [17] init_err: unknown INIT_SEQ op
                                  | [18] phy_lost: dfi_init_complete low after the start
                                  | [19] ctrlupd_err: controller update not acknowledged (sticky;
                                    cleared with IRQ_RAW.ctrlupd_err)
                                  | [20] mrs_busy: post-apply list running
                                  | [21] ports_open: ports pass requests on
====== ====== ==== ============== ================================================================

.. End of generated register table

CTRL reset value 0x0000_0079: ctrl_en, ecc_en, ref_en, zq_en, ap_en set. The ports pass
requests on (STATUS.ports_open) only when ctrl_en is set, initialization is done and the
training read-back is over (or was not run: train_en low when the sequence ended). Requests that
arrive earlier wait in the ports; so no user write is overwritten by the training pattern, and
the reset value of ctrl_en is safe. TRAIN_PASS (STATUS[3:2]) is valid once STATUS.train_done is
set, which comes after init_done: software waits for train_done before reading it.

Scheduler, arbiter, address map
-------------------------------

.. Generated register table: sched

====== ============ ==== ============== ============================================================
Offset Name         Type Reset          Fields
====== ============ ==== ============== ============================================================
0x010  SCHED        RW   c: 0x0818_80C1 | Scheduler
                         d: 0x0206_80C1 | [1:0] mode: mode (0 in-order, 1 row-hit-first, 2 adaptive)
                                        | [2] qos_en: AxQOS in the scheduler: high-QoS entries first
                                          (after urgent and aged)
                                        | [7:4] qos_level: high-QoS level: a piece with AxQOS >=
                                          qos_level is high QoS
                                        | [15:8] age_limit: age limit (cycles/16)
                                        | [23:16] wr_hi_wm: write drain high watermark (write queue
                                          entries)
                                        | [31:24] wr_lo_wm: write drain low watermark
0x014  HIST         RW   0x080C_0100    | History arbiter
                                        | [15:0] period: period (commands)
                                        | [23:16] hi_ratio: read/write ratio high threshold (tenths:
                                          12 = 1.2)
                                        | [31:24] lo_ratio: read/write ratio low threshold (tenths:
                                          8 = 0.8)
0x018  ARB          RW   0x0000_20F1    | Port arbiter
                                        | [0] qos_en: AXI QoS on
                                        | [1] urgent_qos_en: QoS marks urgent reads
                                        | [7:4] urgent_qos: urgent QoS level
                                        | [15:8] age_limit: age limit (grants)
                                        | [23:16] port_urgent: urgent ports mask
0x01C  ARB_WEIGHT   RW   0x1111_1111    | Port arbiter weights
                                        | [3:0] weight0: weight of requester 0 (1..15)
                                        | [7:4] weight1: weight of requester 1
                                        | [11:8] weight2: weight of requester 2
                                        | [15:12] weight3: weight of requester 3
                                        | [19:16] weight4: weight of requester 4
                                        | [23:20] weight5: weight of requester 5
                                        | [27:24] weight6: weight of requester 6
                                        | [31:28] weight7: weight of requester 7
0x020  MAP0         RW   c: 0x0C09_000B | Address map 0 (writes go to MAP0_SH, reads return the
                         d: 0x0A08_0000   active value)
                                        | [4:0] rank_pos: rank field position (line address bit)
                                        | [12:8] bg_pos: bank-group field position
                                        | [20:16] ba_pos: bank field position
                                        | [28:24] row_pos: row field position
0x024  MAP1         RW   c: 0x0000_0102 | Address map 1 (writes go to MAP1_SH, reads return the
                         d: 0x0000_0101   active value)
                                        | [4:0] col_pos: column field position
                                        | [8] bg_xor_en: bank-group XOR on
                                        | [20:16] bg_xor_pos: offset in the row field of the bits
                                          XORed into the bank group
0x028  MAP_LIMIT    RW   c: 0x1000_0000 | Address map limit (writes go to MAP_LIMIT_SH, reads return
                         d: 0x0400_0000   the active value)
                                        | [31:0] limit: first line address that gets DECERR (a
                                          multiple of 4 KiB of address space: 4096 / LINE_BYTES
                                          lines, 64 at camera-soc, 128 at doorbell-cam)
0x048  MAP2         RW   0x0000_0A10    | Address map 2 (writes go to MAP2_SH, reads return the
                                          active value)
                                        | [4:0] row_w: row address bits used (1 .. ROW_W)
                                        | [11:8] col_w: column address bits used (4 .. COL_W)
0x060  MAP0_SH      RW   c: 0x0C09_000B | Address map 0, shadow
                         d: 0x0A08_0000 | [4:0] rank_pos: rank field position (line address bit)
                                        | [12:8] bg_pos: bank-group field position
                                        | [20:16] ba_pos: bank field position
                                        | [28:24] row_pos: row field position
0x064  MAP1_SH      RW   c: 0x0000_0102 | Address map 1, shadow
                         d: 0x0000_0101 | [4:0] col_pos: column field position
                                        | [8] bg_xor_en: bank-group XOR on
                                        | [20:16] bg_xor_pos: offset in the row field of the bits
                                          XORed into the bank group
0x068  MAP_LIMIT_SH RW   c: 0x1000_0000 | Address map limit, shadow
                         d: 0x0400_0000 | [31:0] limit: first line address that gets DECERR (a
                                          multiple of 4 KiB of address space: 4096 / LINE_BYTES
                                          lines, 64 at camera-soc, 128 at doorbell-cam)
0x06C  MAP2_SH      RW   0x0000_0A10    | Address map 2, shadow
                                        | [4:0] row_w: row address bits used (1 .. ROW_W)
                                        | [11:8] col_w: column address bits used (4 .. COL_W)
====== ============ ==== ============== ============================================================

.. End of generated register table

SCHED reset value: mode 1, qos_level 0xC, age_limit 0x80, wr_hi_wm = 3/4 and wr_lo_wm = 1/4 of
WB_LINES (camera-soc 0x0818_80C1, doorbell-cam 0x0206_80C1).

0x048 ``MAP2`` RW: [4:0] row_w (row address bits used, 1 .. ROW_W), [11:8] col_w (column
address bits used, 4 .. COL_W; the line's column field is col_w - 3 bits); reset {COL_W, ROW_W}
(0x0000_0A10 for both shipped configurations). A build with ROW_W = 17 serves 4 Gb, 8 Gb and
16 Gb devices (15, 16, 17 row bits; DDR4 devices of those sizes have 10 column bits).

Shadow and active map: MAP0, MAP1, MAP_LIMIT and MAP2 written at 0x020, 0x024, 0x028 and 0x048
go to a shadow set; reads at those offsets return the active set, the one in use. The shadow set
reads and writes at 0x060 ``MAP0_SH``, 0x064 ``MAP1_SH``, 0x068 ``MAP_LIMIT_SH``, 0x06C
``MAP2_SH``. The shadow set is checked as a whole: the widths are in range, the fields (rank
RANK_BITS, bank group BG_W, bank BA_W, row row_w, column col_w - 3 bits) neither overlap nor
leave the low RANK_BITS + BG_W + BA_W + row_w + col_w - 3 bits (so they tile them and the map is
a bijection), the bank-group XOR bits [bg_xor_pos +: BG_W] lie inside the row field, and
MAP_LIMIT is a multiple of 4 KiB of address space (4096 / LINE_BYTES lines: 64 at camera-soc,
128 at doorbell-cam) and at most 2^(that width) lines (no line above it could alias onto low
memory). STATUS.map_err is high while the shadow set is not legal.

The shadow set becomes active on CTRL.init_start (before initialization, with the timing set)
and on CTRL.map_apply, which is taken only before initialization or while the controller is
idle: no request in any port, queue, the write buffer or the ROB, the maintenance requester
idle, the scheduler and the DFI datapath idle. (Stop the masters, or clear CTRL.ctrl_en, and
wait for the outstanding requests to complete first; a refresh, ZQ calibration or low-power
command of the controller's own waiting in the scheduler also refuses it: repeat the apply.)
An apply with an illegal shadow set or a busy controller is refused: the active set is
unchanged, STATUS.map_err stays set until an apply succeeds, and IRQ_RAW.map_err is set. Because any two fields can be moved in one apply,
every legal map can be reached from every other one.

MAP_LIMIT is a multiple of 4 KiB because AXI4 bursts never cross a 4 KiB boundary (AMBA AXI
and ACE Protocol Specification, "Address structure"): a legal burst is then wholly below or
wholly at or above the limit, and gets OKAY or DECERR as a whole; only an illegal burst that
crosses a 4 KiB boundary can straddle the limit (its lines below are written, the burst gets
DECERR).

Default address map (line address bits, LSB first): camera-soc bg[1:0] at 0, col[6:0] at 2,
ba[1:0] at 9, rank at 11, row at 12, bg_xor on with pos 0 (row bits 1:0 XORed into bg):
MAP0 = 0x0C09_000B, MAP1 = 0x0000_0102. doorbell-cam: bg at 0, col at 1, ba at 8, row at
10, rank unused: MAP0 = 0x0A08_0000, MAP1 = 0x0000_0101.

Refresh, power, maintenance
---------------------------

.. Generated register table: maint

====== ========== ==== ============== ==============================================================
Offset Name       Type Reset          Fields
====== ========== ==== ============== ==============================================================
0x02C  REF        RW   0x0080_0008    | Refresh
                                      | [3:0] postpone_max: refresh postponement limit (0..8; larger
                                        values act as 8)
                                      | [5:4] fgr_mode: fine-granularity refresh mode: 0 1x, 1 2x, 2
                                        4x (tREFI >> mode, tRFC, tRFC2 or tRFC4, postponement limit
                                        postpone_max << mode); taken at CTRL.init_start and at each
                                        timing-set apply; a write of 3 (reserved) sets
                                        IRQ_RAW.apb_err and keeps the previous value
                                      | [31:16] zq_interval: REF commands between ZQCS
0x030  PWR0       RW   0x1000_0040    | Power 0
                                      | [15:0] pd_idle: power-down idle time (cycles)
                                      | [31:16] q_timeout: Q-channel time-out (cycles)
0x034  PWR1       RW   0x0001_0000    | Power 1
                                      | [23:0] sr_idle: self-refresh idle time (cycles)
                                      | [27:24] lp_wakeup: DFI low-power wakeup code
0x038  SCRUB      RW   0x0000_1000    | Scrubber
                                      | [15:0] interval: scrub pacing: a read is offered interval +
                                        2 cycles after the previous one was granted, or once that
                                        read (and a corrected line's write-back) is done if later:
                                        one read at a time. A new interval takes effect when the
                                        timer next reloads (at the next grant, or under the
                                        maintenance hold of a quiesce, a frequency change or the
                                        reset); after a core reset the first read comes 4,098 cycles
                                        after the reset ends (ECC unit page)
0x03C  CTRLUPD    RW   0x0000_0000    | Controller update
                                      | [15:0] interval: idle controller update interval (cycles; 0
                                        = off)
0x040  INIT_CTRL  RW   0x0000_000B    | Initialization control
                                      | [3:0] len: INIT_SEQ entries run
                                      | [11:8] apply_len: APPLY_SEQ entries run after a timing apply
                                        (above 8 acts as 8)
0x044  CTRLUPD2   RW   0x0040_0000    | Controller update 2
                                      | [15:0] max_interval: forced update interval (cycles; 0 =
                                        off)
                                      | [23:16] ack_timeout: acknowledge time-out (cycles; 0 acts as
                                        1)
0x04C  ODT_MAP    RW   c: 0x0000_1233 | ODT map
                       d: 0x0000_0001 | [0] wr0_odt0: write to rank 0: rank 0 ODT
                                      | [1] wr0_odt1: write to rank 0: rank 1 ODT (not built at
                                        doorbell-cam: reads 0)
                                      | [4] wr1_odt0: write to rank 1: rank 0 ODT (not built at
                                        doorbell-cam: reads 0)
                                      | [5] wr1_odt1: write to rank 1: rank 1 ODT (not built at
                                        doorbell-cam: reads 0)
                                      | [8] rd0_odt0: read from rank 0: rank 0 ODT
                                      | [9] rd0_odt1: read from rank 0: rank 1 ODT (not built at
                                        doorbell-cam: reads 0)
                                      | [12] rd1_odt0: read from rank 1: rank 0 ODT (not built at
                                        doorbell-cam: reads 0)
                                      | [13] rd1_odt1: read from rank 1: rank 1 ODT (not built at
                                        doorbell-cam: reads 0)
0x050  ROB_CAP0   RW   c: 0x2020_2020 | ROB caps 0
                       d: 0x0008_0808 | [7:0] cap0: ROB lines requester 0 may hold (0 acts as 1,
                                        above ROB_DEPTH as ROB_DEPTH)
                                      | [15:8] cap1: requester 1
                                      | [23:16] cap2: requester 2
                                      | [31:24] cap3: requester 3 (not built at doorbell-cam: reads
                                        0)
0x054  ROB_CAP1   RW   c: 0x0020_2020 | ROB caps 1
                       d: 0x0000_0000 | [7:0] cap4: requester 4 (not built at doorbell-cam: reads 0)
                                      | [15:8] cap5: requester 5 (not built at doorbell-cam: reads
                                        0)
                                      | [23:16] cap6: requester 6 (not built at doorbell-cam: reads
                                        0)
                                      | [31:24] cap7: requester 7 (not built at camera-soc,
                                        doorbell-cam: reads 0)
0x058  URGENT_RSV RW   c: 0x0000_0408 | Urgent reservations
                       d: 0x0000_0102 | [7:0] rob_lines: ROB lines kept for urgent reads (above
                                        ROB_DEPTH/2 acts as that)
                                      | [15:8] rdq_entries: read-queue entries kept for urgent reads
                                        (above RDQ_DEPTH/2 acts as that)
====== ========== ==== ============== ==============================================================

.. End of generated register table

Controller updates (dfi_ctrlupd_req): with CTRLUPD.interval not 0, an update is requested once
that many cycles have passed since the last one and the traffic is idle. With
CTRLUPD2.max_interval not 0, an update is forced once that many cycles have passed, whatever the
traffic: the scheduler stops issuing new commands and the request goes out at the next safe
point, the first cycle with no command in the scheduler pipeline, no read data outstanding and
no write data in flight (DFI interface page, "Initialization, update and low power": the DFI is
idle from the request until the acknowledge falls); the wait for the safe point is bounded by
the longest read latency of the timing set. A PHY that does not raise dfi_ctrlupd_ack, or does
not drop it, within CTRLUPD2.ack_timeout cycles ends the handshake, sets STATUS.ctrlupd_err and
IRQ_RAW.ctrlupd_err. No controller update is requested while every rank is in self-refresh (the
cycle count keeps running, so a due update follows the exit) or before init_done.

ODT_MAP reset: writes turn ODT on in every rank, reads in the other rank (two ranks 0x0000_1233,
one rank 0x0000_0001). ROB_CAP reset: ROB_DEPTH/2 in the byte of every requester (requesters
0 .. NUM_PORTS-1 are the ports, NUM_PORTS the maintenance requester; bytes of absent
requesters read 0): camera-soc 0x2020_2020 and 0x0020_2020, doorbell-cam 0x0008_0808 and 0. A cap
of 0 acts as 1 and a cap above ROB_DEPTH as ROB_DEPTH. URGENT_RSV reset: ROB_DEPTH/8 and
RDQ_DEPTH/8 (camera-soc 0x0000_0408, doorbell-cam 0x0000_0102); a reservation above half of
the ROB or of the read queue acts as half, so non-urgent reads always keep entries.

Initialization sequence
-----------------------

``INIT_SEQ0`` .. ``INIT_SEQ15`` at 0x080 + 4k, RW. Entry format: [31:28] op, [27:24] argument
(MR number for MRS, rank mask for the rank operations: bit r = rank r), [23:0] value. Ops:
0x1 RESET_HIGH (release DRAM reset, then wait value nCK), 0x2 CKE_HIGH (raise CKE on the masked
ranks, then wait max(value, tXPR) nCK), 0x5 MRS (MR argument, value[17:0], to every rank in
turn, tMRD/tMOD from the timing set), 0x7 ZQCL (every rank; tZQinit after it: the first ZQCL
after power-up), 0xE WAIT (value nCK), 0x0 END. The sequence starts on CTRL.init_start after
dfi_init_complete, with DRAM reset low and CKE low. An MRS to MR0 with A8 set (DLL reset)
starts tDLLK: the sequence ends (init_done) no earlier than tDLLK after the last such MRS, so
no read or write (the training read-back included) reaches a DRAM whose DLL is not locked. It
ends with init_done and, if CTRL.train_en, the training read-back per rank (STATUS.train_done).

JESD79-4, "Power-up Initialization Sequence" (RESET_n and CKE, reset procedure): RESET_n low at
least 200 us with CKE low; after RESET_n rises, 500 us before CKE rises; tXPR from CKE high to
the first MRS; MR3, MR6, MR5, MR4, MR2, MR1, MR0 with tMRD between them and tMOD after the last;
ZQCL; then both tDLLK (from the MR0 DLL reset) and tZQinit (from the ZQCL) before any read or
write. The reset values follow that order for a DDR4-3200 device.

Reset values (JESD79-4 "Mode Register" definitions; x8 and x16 devices, data mask on because
the controller drives dfi_wrdata_mask):

===== ========================================================================================
Entry Value, meaning
===== ========================================================================================
0     WAIT 320,000 nCK (200 us at tCK 0.625 ns, reset low)
1     RESET_HIGH, wait 800,000 nCK (500 us)
2     CKE_HIGH ranks 0 and 1, wait tXPR
3     MR3 = 0x0000: MPR off, 1x refresh, no per-DRAM addressing
4     MR6 = 0x1000: A12:A10 = 100 tCCD_L 8 nCK (DDR4-3200), VrefDQ training off
5     MR5 = 0x0400: A10 data mask enabled, write and read DBI off, CA parity off
6     MR4 = 0x0000: 1 nCK preambles, no maximum power-down mode
7     MR2 = 0x0028: A5:A3 = 101 CWL 16
8     MR1 = 0x0001: A0 DLL enable, RZQ/7 drive, ODT off
9     MR0 = 0x0D50: CL 22 (A12, A6:A4, A2 = 0 1010), WR 24 (A13, A11:A9 = 0 110), A8 DLL reset
10    ZQCL (tZQinit)
===== ========================================================================================

Bad input: an op other than those above, or an MRS to MR8 .. MR15 (argument bit 3), stops the
sequence: STATUS.init_err and IRQ_RAW.init_err are set, init_done does not rise, later entries
are not run and the ports stay closed; only a controller reset starts it again.

PHY: dfi_init_complete falling after it was first seen (DFI interface page, "Initialization,
update and low power"; the PHY is not ready while it is low) sets STATUS.phy_lost (a level) and
IRQ_RAW.phy_lost; while it is low the sequencer takes no step and the scheduler issues no new
command (the same block as a PHY update), and refresh waits too. Everything resumes when it
rises again.

Post-apply list: ``APPLY_SEQ0`` .. ``APPLY_SEQ7`` at 0x0C0 + 4k, RW, reset 0, INIT_SEQ entry
format; INIT_CTRL.apply_len entries are run (0 = none). Ops allowed: MRS (MR0 .. MR7), ZQCL
(waits tZQCL), WAIT, END; a list with any other op among its first apply_len entries makes a
timing apply fail (IRQ_RAW.timing_err, active set unchanged). After a timing apply in
self-refresh, each rank that leaves self-refresh gets the list (MRS and ZQCL to that rank only)
before any other command: STATUS.mrs_busy is high from the first rank's exit until the list,
and tDLLK after an MR0 DLL reset in it, are done; the ranks are then held awake. Use it to write
MR0 (CL, tWR), MR2 (CWL), MR6 (tCCD_L) and the others to match the new timing set.

.. Generated register table: init

====== ========== ==== ===========
Offset Name       Type Reset
====== ========== ==== ===========
0x080  INIT_SEQ0  RW   0xE004_E200
0x084  INIT_SEQ1  RW   0x100C_3500
0x088  INIT_SEQ2  RW   0x2300_0000
0x08C  INIT_SEQ3  RW   0x5300_0000
0x090  INIT_SEQ4  RW   0x5600_1000
0x094  INIT_SEQ5  RW   0x5500_0400
0x098  INIT_SEQ6  RW   0x5400_0000
0x09C  INIT_SEQ7  RW   0x5200_0028
0x0A0  INIT_SEQ8  RW   0x5100_0001
0x0A4  INIT_SEQ9  RW   0x5000_0D50
0x0A8  INIT_SEQ10 RW   0x7000_0000
0x0AC  INIT_SEQ11 RW   0x0000_0000
0x0B0  INIT_SEQ12 RW   0x0000_0000
0x0B4  INIT_SEQ13 RW   0x0000_0000
0x0B8  INIT_SEQ14 RW   0x0000_0000
0x0BC  INIT_SEQ15 RW   0x0000_0000
0x0C0  APPLY_SEQ0 RW   0x0000_0000
0x0C4  APPLY_SEQ1 RW   0x0000_0000
0x0C8  APPLY_SEQ2 RW   0x0000_0000
0x0CC  APPLY_SEQ3 RW   0x0000_0000
0x0D0  APPLY_SEQ4 RW   0x0000_0000
0x0D4  APPLY_SEQ5 RW   0x0000_0000
0x0D8  APPLY_SEQ6 RW   0x0000_0000
0x0DC  APPLY_SEQ7 RW   0x0000_0000
====== ========== ==== ===========

.. End of generated register table

Timing set
----------

``T_SHADOW0`` .. ``T_SHADOW31`` at 0x100 + 4k and ``T_SHADOW32`` .. ``T_SHADOW47`` at 0x300 +
4(k - 32), RW, [15:0]: the shadow timing set, field k of ``fl_defs.vh`` (``FL_T_*``), in nCK.
``T_ACTIVE0`` .. ``T_ACTIVE31`` at 0x180 + 4k and ``T_ACTIVE32`` .. ``T_ACTIVE47`` at 0x340 +
4(k - 32), RO: the set in use. Fields 37 to 47 are reserved: stored, read back, unused. The
active set is loaded from the shadow set when CTRL.init_start is written before initialization
(a later init_start is ignored), and when CTRL.timing_apply is written: then the load waits
(STATUS.timing_apply pending) until every rank is in self-refresh, happens there atomically, and
raises IRQ_RAW.timing_applied. A shadow set is kept in the shadow registers but refused at apply
(IRQ_RAW.timing_err, active set unchanged) unless every value is one the controller honours:

- T_PHY_WRLAT from FL_PHY_WRLAT_MIN to FL_PHY_WRLAT_MAX, T_PHY_WRDATA at most
  FL_PHY_WRDATA_MAX, CWL from FL_CWL_MIN to FL_CWL_MAX, T_RDDATA_EN at most FL_RDDATA_EN_MAX
  and T_RDDATA_EN + T_PHY_RDLAT at most FL_RD_LAT_MAX (the datapath limits of ``fl_defs.vh``;
  the DFI datapath page gives their values);
- tCCD_S, tCCD_L, tRFC, tRFC2, tRFC4 and tREFI not zero (tRFC2 and tRFC4 whatever the
  fine-granularity mode);
- fields 0 .. 31 other than tREFI and tXPR, and tRFC2 and tRFC4 (fields 37, 38), at most
  16,383 nCK (``FL_TM_CHK_MAX``): the timing checker's counters are sized from that limit
  (``doc/units/bank.rst``), so the sums it forms (such as CWL + BL/2 + tWR + tRP) stay
  exact; tREFI (refresh timer, 17 bits) and tXPR, tZQinit, tDLLK
  (initialization waits, 24 bits) take every 16-bit value;
- the post-apply list holds only MRS, ZQCL, WAIT and END entries.

Reset values, DDR4-3200 (tCK 0.625 ns), 8 Gb x8 (x16 where different):

.. Generated register table: timing

== ============ ============ ======= ======= ====================================
k  T_SHADOWk RW T_ACTIVEk RO Reset c Reset d Field
== ============ ============ ======= ======= ====================================
0  0x100        0x180        22      22      tRCD (FL_T_RCD)
1  0x104        0x184        22      22      tRP (FL_T_RP)
2  0x108        0x188        52      52      tRAS (FL_T_RAS)
3  0x10C        0x18C        74      74      tRC (FL_T_RC)
4  0x110        0x190        4       4       tCCD_S (FL_T_CCD_S)
5  0x114        0x194        8       8       tCCD_L (FL_T_CCD_L)
6  0x118        0x198        4       9       tRRD_S (FL_T_RRD_S)
7  0x11C        0x19C        8       11      tRRD_L (FL_T_RRD_L)
8  0x120        0x1A0        34      48      tFAW (FL_T_FAW)
9  0x124        0x1A4        4       4       tWTR_S (FL_T_WTR_S)
10 0x128        0x1A8        12      12      tWTR_L (FL_T_WTR_L)
11 0x12C        0x1AC        12      12      tRTP (FL_T_RTP)
12 0x130        0x1B0        24      24      tWR (FL_T_WR)
13 0x134        0x1B4        12      12      tRTW (FL_T_RTW)
14 0x138        0x1B8        2       2       tRTRS (FL_T_RTRS)
15 0x13C        0x1BC        24      24      tMOD (FL_T_MOD)
16 0x140        0x1C0        8       8       tMRD (FL_T_MRD)
17 0x144        0x1C4        560     560     tRFC (FL_T_RFC)
18 0x148        0x1C8        12480   12480   tREFI (FL_T_REFI)
19 0x14C        0x1CC        576     576     tXS (FL_T_XS)
20 0x150        0x1D0        10      10      tXP (FL_T_XP)
21 0x154        0x1D4        8       8       tCKE (FL_T_CKE)
22 0x158        0x1D8        9       9       tCKESR (FL_T_CKESR)
23 0x15C        0x1DC        128     128     tZQCS (FL_T_ZQCS)
24 0x160        0x1E0        512     512     tZQCL (FL_T_ZQCL)
25 0x164        0x1E4        22      22      tCL (FL_T_CL)
26 0x168        0x1E8        16      16      tCWL (FL_T_CWL)
27 0x16C        0x1EC        16      16      tPHY_WRLAT (FL_T_PHY_WRLAT)
28 0x170        0x1F0        18      18      tRDDATA_EN (FL_T_RDDATA_EN)
29 0x174        0x1F4        8       8       tPHY_RDLAT (FL_T_PHY_RDLAT)
30 0x178        0x1F8        576     576     tXPR (FL_T_XPR)
31 0x17C        0x1FC        1024    1024    tXSDLL (FL_T_XSDLL)
32 0x300        0x340        1024    1024    tZQINIT (FL_T_ZQINIT)
33 0x304        0x344        1024    1024    tDLLK (FL_T_DLLK)
34 0x308        0x348        16      16      tCKSRE (FL_T_CKSRE)
35 0x30C        0x34C        16      16      tCKSRX (FL_T_CKSRX)
36 0x310        0x350        0       0       tPHY_WRDATA (FL_T_PHY_WRDATA)
37 0x314        0x354        416     416     tRFC2 (FL_T_RFC2)
38 0x318        0x358        256     256     tRFC4 (FL_T_RFC4)
39 0x31C        0x35C        0       0       reserved (stored, read back, unused)
40 0x320        0x360        0       0       reserved (stored, read back, unused)
41 0x324        0x364        0       0       reserved (stored, read back, unused)
42 0x328        0x368        0       0       reserved (stored, read back, unused)
43 0x32C        0x36C        0       0       reserved (stored, read back, unused)
44 0x330        0x370        0       0       reserved (stored, read back, unused)
45 0x334        0x374        0       0       reserved (stored, read back, unused)
46 0x338        0x378        0       0       reserved (stored, read back, unused)
47 0x33C        0x37C        0       0       reserved (stored, read back, unused)
== ============ ============ ======= ======= ====================================

.. End of generated register table

PHY_WRDATA (the DFI tphy_wrdata, dfi_wrdata_en to dfi_wrdata) resets to 0.

Frequency change
----------------

Second timing set, mode-register lists and the frequency change (power manager page,
"Frequency change"). ``T1_SET0`` .. ``T1_SET31`` at 0x500 + 4k and ``T1_SET32`` .. ``T1_SET47``
at 0x580 + 4(k - 32), RW, [15:0]: timing set 1, field k as in T_SHADOWk, reset equal to set 0's
reset. ``FSP_SEQ0_0`` .. ``FSP_SEQ0_7`` at 0x5C0 + 4k (set 0) and ``FSP_SEQ1_0`` ..
``FSP_SEQ1_7`` at 0x5E0 + 4k (set 1), RW, reset 0: the mode-register list run after a change to
the set, INIT_SEQ entry format, FREQ_CFG.seq0_len / seq1_len entries (0 .. 8; above 8 act as 8);
ops MRS (MR0 .. MR7), ZQCL, WAIT and END, checked with the set. A ZQCL to each rank follows the
list without an entry for it. CTRL.timing_apply loads the shadow registers of the active set
(FREQ_STAT.active: 0 T_SHADOW, 1 T1_SET). FREQ_CTRL.req (W1P) starts a change to
FREQ_CTRL.target; FREQ_STAT.busy is high until it ends; FREQ_STAT.refused and timeout are
sticky (write 1 to clear) and pulse IRQ_RAW.freq_refused and freq_timeout; a completed change,
or a request for the active set, sets IRQ_RAW.freq_done. While busy, writes to T_SHADOW,
T1_SET, FSP_SEQ0/1 and FREQ_CFG are refused (PSLVERR, IRQ_RAW.apb_err). dfi_frequency is the
FREQ_CFG index of the active set, the target's during the PHY handshake.

.. Generated register table: freq

====== ========== ==== =========== =================================================================
Offset Name       Type Reset       Fields
====== ========== ==== =========== =================================================================
0x070  FREQ_CTRL  RW   0x0000_0000 | Frequency change request
                                   | [0] req (W1P): start a change to the target set (ignored while
                                     FREQ_STAT.busy)
                                   | [1] target: set to switch to
0x074  FREQ_CFG   RW   0x1000_0100 | Frequency change configuration
                                   | [4:0] freq0: dfi_frequency index of set 0
                                   | [12:8] freq1: dfi_frequency index of set 1
                                   | [19:16] seq0_len: FSP_SEQ0 entries run (above 8 act as 8)
                                   | [23:20] seq1_len: FSP_SEQ1 entries run (above 8 act as 8)
                                   | [31:24] timeout: PHY handshake time-out, units of 1,024 core
                                     cycles (0 acts as 256)
0x078  FREQ_STAT  RW   0x0000_0000 | Frequency change status
                                   | [0] active (RO): active timing set
                                   | [1] busy (RO): change in progress
                                   | [2] refused (W1C): a change was refused (target set outside the
                                     limits, or before init)
                                   | [3] timeout (W1C): the PHY handshake timed out
0x5C0  FSP_SEQ0_0 RW   0x0000_0000 | [23:0] value: value
                                   | [27:24] arg: argument (MR number)
                                   | [31:28] op: op
0x5C4  FSP_SEQ0_1 RW   0x0000_0000 | [23:0] value: value
                                   | [27:24] arg: argument (MR number)
                                   | [31:28] op: op
0x5C8  FSP_SEQ0_2 RW   0x0000_0000 | [23:0] value: value
                                   | [27:24] arg: argument (MR number)
                                   | [31:28] op: op
0x5CC  FSP_SEQ0_3 RW   0x0000_0000 | [23:0] value: value
                                   | [27:24] arg: argument (MR number)
                                   | [31:28] op: op
0x5D0  FSP_SEQ0_4 RW   0x0000_0000 | [23:0] value: value
                                   | [27:24] arg: argument (MR number)
                                   | [31:28] op: op
0x5D4  FSP_SEQ0_5 RW   0x0000_0000 | [23:0] value: value
                                   | [27:24] arg: argument (MR number)
                                   | [31:28] op: op
0x5D8  FSP_SEQ0_6 RW   0x0000_0000 | [23:0] value: value
                                   | [27:24] arg: argument (MR number)
                                   | [31:28] op: op
0x5DC  FSP_SEQ0_7 RW   0x0000_0000 | [23:0] value: value
                                   | [27:24] arg: argument (MR number)
                                   | [31:28] op: op
0x5E0  FSP_SEQ1_0 RW   0x0000_0000 | [23:0] value: value
                                   | [27:24] arg: argument (MR number)
                                   | [31:28] op: op
0x5E4  FSP_SEQ1_1 RW   0x0000_0000 | [23:0] value: value
                                   | [27:24] arg: argument (MR number)
                                   | [31:28] op: op
0x5E8  FSP_SEQ1_2 RW   0x0000_0000 | [23:0] value: value
                                   | [27:24] arg: argument (MR number)
                                   | [31:28] op: op
0x5EC  FSP_SEQ1_3 RW   0x0000_0000 | [23:0] value: value
                                   | [27:24] arg: argument (MR number)
                                   | [31:28] op: op
0x5F0  FSP_SEQ1_4 RW   0x0000_0000 | [23:0] value: value
                                   | [27:24] arg: argument (MR number)
                                   | [31:28] op: op
0x5F4  FSP_SEQ1_5 RW   0x0000_0000 | [23:0] value: value
                                   | [27:24] arg: argument (MR number)
                                   | [31:28] op: op
0x5F8  FSP_SEQ1_6 RW   0x0000_0000 | [23:0] value: value
                                   | [27:24] arg: argument (MR number)
                                   | [31:28] op: op
0x5FC  FSP_SEQ1_7 RW   0x0000_0000 | [23:0] value: value
                                   | [27:24] arg: argument (MR number)
                                   | [31:28] op: op
====== ========== ==== =========== =================================================================

.. End of generated register table

Timing set 1:

.. Generated register table: freq_set

====== ======== ==== ============== ===========================
Offset Name     Type Reset          Fields
====== ======== ==== ============== ===========================
0x500  T1_SET0  RW   0x0000_0016    | [15:0] value: value (nCK)
0x504  T1_SET1  RW   0x0000_0016    | [15:0] value: value (nCK)
0x508  T1_SET2  RW   0x0000_0034    | [15:0] value: value (nCK)
0x50C  T1_SET3  RW   0x0000_004A    | [15:0] value: value (nCK)
0x510  T1_SET4  RW   0x0000_0004    | [15:0] value: value (nCK)
0x514  T1_SET5  RW   0x0000_0008    | [15:0] value: value (nCK)
0x518  T1_SET6  RW   c: 0x0000_0004 | [15:0] value: value (nCK)
                     d: 0x0000_0009
0x51C  T1_SET7  RW   c: 0x0000_0008 | [15:0] value: value (nCK)
                     d: 0x0000_000B
0x520  T1_SET8  RW   c: 0x0000_0022 | [15:0] value: value (nCK)
                     d: 0x0000_0030
0x524  T1_SET9  RW   0x0000_0004    | [15:0] value: value (nCK)
0x528  T1_SET10 RW   0x0000_000C    | [15:0] value: value (nCK)
0x52C  T1_SET11 RW   0x0000_000C    | [15:0] value: value (nCK)
0x530  T1_SET12 RW   0x0000_0018    | [15:0] value: value (nCK)
0x534  T1_SET13 RW   0x0000_000C    | [15:0] value: value (nCK)
0x538  T1_SET14 RW   0x0000_0002    | [15:0] value: value (nCK)
0x53C  T1_SET15 RW   0x0000_0018    | [15:0] value: value (nCK)
0x540  T1_SET16 RW   0x0000_0008    | [15:0] value: value (nCK)
0x544  T1_SET17 RW   0x0000_0230    | [15:0] value: value (nCK)
0x548  T1_SET18 RW   0x0000_30C0    | [15:0] value: value (nCK)
0x54C  T1_SET19 RW   0x0000_0240    | [15:0] value: value (nCK)
0x550  T1_SET20 RW   0x0000_000A    | [15:0] value: value (nCK)
0x554  T1_SET21 RW   0x0000_0008    | [15:0] value: value (nCK)
0x558  T1_SET22 RW   0x0000_0009    | [15:0] value: value (nCK)
0x55C  T1_SET23 RW   0x0000_0080    | [15:0] value: value (nCK)
0x560  T1_SET24 RW   0x0000_0200    | [15:0] value: value (nCK)
0x564  T1_SET25 RW   0x0000_0016    | [15:0] value: value (nCK)
0x568  T1_SET26 RW   0x0000_0010    | [15:0] value: value (nCK)
0x56C  T1_SET27 RW   0x0000_0010    | [15:0] value: value (nCK)
0x570  T1_SET28 RW   0x0000_0012    | [15:0] value: value (nCK)
0x574  T1_SET29 RW   0x0000_0008    | [15:0] value: value (nCK)
0x578  T1_SET30 RW   0x0000_0240    | [15:0] value: value (nCK)
0x57C  T1_SET31 RW   0x0000_0400    | [15:0] value: value (nCK)
0x580  T1_SET32 RW   0x0000_0400    | [15:0] value: value (nCK)
0x584  T1_SET33 RW   0x0000_0400    | [15:0] value: value (nCK)
0x588  T1_SET34 RW   0x0000_0010    | [15:0] value: value (nCK)
0x58C  T1_SET35 RW   0x0000_0010    | [15:0] value: value (nCK)
0x590  T1_SET36 RW   0x0000_0000    | [15:0] value: value (nCK)
0x594  T1_SET37 RW   0x0000_01A0    | [15:0] value: value (nCK)
0x598  T1_SET38 RW   0x0000_0100    | [15:0] value: value (nCK)
0x59C  T1_SET39 RW   0x0000_0000    | [15:0] value: value (nCK)
0x5A0  T1_SET40 RW   0x0000_0000    | [15:0] value: value (nCK)
0x5A4  T1_SET41 RW   0x0000_0000    | [15:0] value: value (nCK)
0x5A8  T1_SET42 RW   0x0000_0000    | [15:0] value: value (nCK)
0x5AC  T1_SET43 RW   0x0000_0000    | [15:0] value: value (nCK)
0x5B0  T1_SET44 RW   0x0000_0000    | [15:0] value: value (nCK)
0x5B4  T1_SET45 RW   0x0000_0000    | [15:0] value: value (nCK)
0x5B8  T1_SET46 RW   0x0000_0000    | [15:0] value: value (nCK)
0x5BC  T1_SET47 RW   0x0000_0000    | [15:0] value: value (nCK)
====== ======== ==== ============== ===========================

.. End of generated register table

ECC and interrupts
------------------

.. Generated register table: ecc

====== =========== ==== =========== ================================================================
Offset Name        Type Reset       Fields
====== =========== ==== =========== ================================================================
0x200  ECC_INJ     RW   0x0000_0000 | ECC injection
                                    | [0] arm (W1P): flip the masked bits in word 0 of the next line
                                      written
                                    | [15:8] ecc_mask: ECC lane mask
                                    | [16] done (RO): injection done
0x204  ECC_INJ_LO  RW   0x0000_0000 | ECC injection data mask, low
                                    | [31:0] mask: data mask bits 31:0
0x208  ECC_INJ_HI  RW   0x0000_0000 | ECC injection data mask, high
                                    | [31:0] mask: data mask bits 63:32
0x210  ECC_CE_CNT  RO   0x0000_0000 | Corrected errors
                                    | [31:0] count: corrected errors (saturating; cleared with
                                      IRQ_RAW.ecc_ce)
0x214  ECC_UE_CNT  RO   0x0000_0000 | Uncorrectable errors
                                    | [31:0] count: uncorrectable errors (saturating; cleared with
                                      IRQ_RAW.ecc_ue)
0x218  ECC_ADDR    RO   0x0000_0000 | ECC error address
                                    | [5:0] bank: {rank, bg, ba} of the first UE if one is logged,
                                      else of the last CE
                                    | [15:6] col: column
                                    | [31:16] row: row[15:0]
0x21C  ECC_SYND    RO   0x0000_0000 | ECC error syndrome
                                    | [7:0] syndrome: syndrome of that error
                                    | [8] ue: it is the UE log
0x220  POISON_CNT  RO   0x0000_0000 | Poisoned lines
                                    | [31:0] count: lines written back with poisoned words (cleared
                                      with IRQ_RAW.poison)
0x224  ECC_UE_ROW  RO   0x0000_0000 | First uncorrectable error, row
                                    | [17:0] row: row
0x228  ECC_UE_LOC  RO   0x0000_0000 | First uncorrectable error, column and bank
                                    | [9:0] col: column
                                    | [21:16] bank: {rank, bg, ba}
0x22C  ECC_UE_SYND RO   0x0000_0000 | First uncorrectable error, syndrome
                                    | [7:0] syndrome: syndrome
                                    | [16] valid: log valid
                                    | [17] overflow: overflow: a later UE was not logged
0x230  ECC_CE_ROW  RO   0x0000_0000 | Last corrected error, row
                                    | [17:0] row: row
0x234  ECC_CE_LOC  RO   0x0000_0000 | Last corrected error, column and bank
                                    | [9:0] col: column
                                    | [21:16] bank: {rank, bg, ba}
0x238  ECC_CE_SYND RO   0x0000_0000 | Last corrected error, syndrome
                                    | [7:0] syndrome: syndrome
                                    | [16] valid: log valid
                                    | [17] overflow: overflow: an earlier CE was overwritten before
                                      it was cleared
0x240  IRQ_RAW     W1C  0x0000_0000 | Interrupt events (write 1 to clear)
                                    | [0] ecc_ce: corrected ECC error
                                    | [1] ecc_ue: uncorrectable ECC error
                                    | [2] poison: poisoned line written back
                                    | [3] init_done: initialization done
                                    | [4] train_fail: training failed
                                    | [5] map_err: address map apply refused
                                    | [6] timing_applied: timing set applied
                                    | [7] timing_err: timing apply refused
                                    | [8] apb_err: APB access refused
                                    | [9] init_err: unknown INIT_SEQ op
                                    | [10] phy_lost: dfi_init_complete fell
                                    | [11] ctrlupd_err: controller update not acknowledged
                                    | [12] freq_done: frequency change done
                                    | [13] freq_refused: frequency change refused
                                    | [14] freq_timeout: frequency change: PHY handshake time-out
0x244  IRQ_EN      RW   0x0000_0000 | Interrupt enables
                                    | [0] ecc_ce: corrected ECC error
                                    | [1] ecc_ue: uncorrectable ECC error
                                    | [2] poison: poisoned line written back
                                    | [3] init_done: initialization done
                                    | [4] train_fail: training failed
                                    | [5] map_err: address map apply refused
                                    | [6] timing_applied: timing set applied
                                    | [7] timing_err: timing apply refused
                                    | [8] apb_err: APB access refused
                                    | [9] init_err: unknown INIT_SEQ op
                                    | [10] phy_lost: dfi_init_complete fell
                                    | [11] ctrlupd_err: controller update not acknowledged
                                    | [12] freq_done: frequency change done
                                    | [13] freq_refused: frequency change refused
                                    | [14] freq_timeout: frequency change: PHY handshake time-out
0x248  IRQ_STATUS  RO   0x0000_0000 | Interrupt status: IRQ_RAW and IRQ_EN; irq is the OR of it
                                    | [0] ecc_ce: corrected ECC error
                                    | [1] ecc_ue: uncorrectable ECC error
                                    | [2] poison: poisoned line written back
                                    | [3] init_done: initialization done
                                    | [4] train_fail: training failed
                                    | [5] map_err: address map apply refused
                                    | [6] timing_applied: timing set applied
                                    | [7] timing_err: timing apply refused
                                    | [8] apb_err: APB access refused
                                    | [9] init_err: unknown INIT_SEQ op
                                    | [10] phy_lost: dfi_init_complete fell
                                    | [11] ctrlupd_err: controller update not acknowledged
                                    | [12] freq_done: frequency change done
                                    | [13] freq_refused: frequency change refused
                                    | [14] freq_timeout: frequency change: PHY handshake time-out
====== =========== ==== =========== ================================================================

.. End of generated register table

ECC logs: the uncorrectable log keeps the first uncorrectable error until IRQ_RAW.ecc_ue is
cleared (a later one only sets its overflow flag), so a later corrected error never hides it;
the corrected log holds the last corrected error and is cleared with IRQ_RAW.ecc_ce. Row
fields are 18 bits (the DDR4 row address, every ROW_W the parameters allow); ECC_ADDR keeps its
16-bit row field for rows up to 16 bits. An uncorrectable and a corrected error on the same
line in the same cycle are logged as the uncorrectable one (both counters count).

Scrub interval: the scrubber offers a read SCRUB.interval + 2 cycles after the previous one was
granted, one read at a time (never faster than one read's round trip; a corrected line's
write-back comes first). The reset interval of 4096 cycles reads one line every 4,098 cycles,
10.245 us at 400 MHz: the largest memory the register file allows (MAP_W up to 31: 2^31 lines)
is passed in 2^31 x 4098 / 400e6 = 22,001 s (6.1 h), the largest shipped one (camera-soc, 2^28
lines of 64 B, 16 GiB) in 2,750 s (46 min), each read granted at once. The largest interval that
covers 2^31 lines within a day is 16,091 cycles ((16,091 + 2) x 2^31 / 400e6 = 86,399 s of
86,400).

Performance counters
--------------------

0x280 PERF_CTRL (W1P [0] snapshot: copies every counter into its read register in one cycle; [1]
clear). Read registers, RO, 32 bits each, values of the last snapshot: 0x284 CYCLES, 0x288
RD_LINES (lines of read data on the DFI), 0x28C WR_LINES, 0x290 ROW_HITS, 0x294 ROW_MISSES,
0x298 REFRESHES. One line on the DFI is one core cycle of the data bus, so the data-bus
utilization over a window is (RD_LINES + WR_LINES) / CYCLES. 0x2C0 REF_STATUS RO: [3:0]
postponed refreshes of rank 0, [7:4] rank 1.

.. Generated register table: perf

====== =============== ==== =========== ============================================================
Offset Name            Type Reset       Fields
====== =============== ==== =========== ============================================================
0x280  PERF_CTRL       W1P  0x0000_0000 | Performance counter control
                                        | [0] snapshot: copy every counter into its read register in
                                          one cycle
                                        | [1] clear: clear every counter
0x284  PERF_CYCLES     RO   0x0000_0000 | Cycles
                                        | [31:0] count: value at the last snapshot
0x288  PERF_RD_LINES   RO   0x0000_0000 | Lines of read data on the DFI
                                        | [31:0] count: value at the last snapshot
0x28C  PERF_WR_LINES   RO   0x0000_0000 | Lines of write data on the DFI
                                        | [31:0] count: value at the last snapshot
0x290  PERF_ROW_HITS   RO   0x0000_0000 | Row hits
                                        | [31:0] count: value at the last snapshot
0x294  PERF_ROW_MISSES RO   0x0000_0000 | Row misses
                                        | [31:0] count: value at the last snapshot
0x298  PERF_REFRESHES  RO   0x0000_0000 | Refreshes
                                        | [31:0] count: value at the last snapshot
0x2C0  REF_STATUS      RO   0x0000_0000 | Refresh status
                                        | [3:0] pending0: postponed refreshes of rank 0
                                        | [7:4] pending1: postponed refreshes of rank 1
====== =============== ==== =========== ============================================================

.. End of generated register table

Bandwidth regulators
--------------------

Per port p (0 .. NUM_PORTS - 1), base 0x400 + 0x20 * p: +0x00 BW_RD and +0x04 BW_WR (RW, reset 0):
rate[15:0] in bytes per 1,024 core cycles, burst[27:16] the bucket depth in line pieces (0 acts
as 1), contend[30] (1: regulate only under contention), en[31]; +0x08 BW_RD_BYTES and +0x0C
BW_WR_BYTES (RO): bytes of the pieces granted to the port (LINE_BYTES a piece); +0x10 BW_RD_HELD
and +0x14 BW_WR_HELD (RO): cycles in which the port had a piece waiting and its regulator was the
reason it could not be granted. The counters are 32 bits, wrap, and clear on PERF_CTRL.clear.
0x4C0 URGENT_BUDGET (RW): grants[7:0] (0 = no budget), window[23:8] in core cycles (0 acts as
1): in each window at most ``grants`` urgent read pieces are granted as urgent, the others of
that window compete in their QoS class; the window restarts when it expires. The behaviour (a
token bucket per port and direction, contention mode, urgent reads, accuracy) is in
``doc/units/arb.rst``, "Bandwidth regulators". The reset values leave every port unregulated and
set no urgent budget. At doorbell-cam the registers of ports 2 to 5 read 0 and ignore writes.

.. Generated register table: bw

====== ============= ==== =========== ==============================================================
Offset Name          Type Reset       Fields
====== ============= ==== =========== ==============================================================
0x400  BW_RD0        RW   0x0000_0000 | Port 0 read regulator
                                      | [15:0] rate: rate, bytes per 1,024 core cycles
                                      | [27:16] burst: bucket depth in line pieces (0 acts as 1)
                                      | [30] contend: regulate only under contention
                                      | [31] en: regulator on
0x404  BW_WR0        RW   0x0000_0000 | Port 0 write regulator
                                      | [15:0] rate: rate, bytes per 1,024 core cycles
                                      | [27:16] burst: bucket depth in line pieces (0 acts as 1)
                                      | [30] contend: regulate only under contention
                                      | [31] en: regulator on
0x408  BW_RD_BYTES0  RO   0x0000_0000 | Port 0 bytes of read pieces granted
                                      | [31:0] count: count (wraps; cleared by PERF_CTRL.clear)
0x40C  BW_WR_BYTES0  RO   0x0000_0000 | Port 0 bytes of write pieces granted
                                      | [31:0] count: count (wraps; cleared by PERF_CTRL.clear)
0x410  BW_RD_HELD0   RO   0x0000_0000 | Port 0 cycles a read piece was held by its regulator
                                      | [31:0] count: count (wraps; cleared by PERF_CTRL.clear)
0x414  BW_WR_HELD0   RO   0x0000_0000 | Port 0 cycles a write piece was held by its regulator
                                      | [31:0] count: count (wraps; cleared by PERF_CTRL.clear)
0x420  BW_RD1        RW   0x0000_0000 | Port 1 read regulator
                                      | [15:0] rate: rate, bytes per 1,024 core cycles
                                      | [27:16] burst: bucket depth in line pieces (0 acts as 1)
                                      | [30] contend: regulate only under contention
                                      | [31] en: regulator on
0x424  BW_WR1        RW   0x0000_0000 | Port 1 write regulator
                                      | [15:0] rate: rate, bytes per 1,024 core cycles
                                      | [27:16] burst: bucket depth in line pieces (0 acts as 1)
                                      | [30] contend: regulate only under contention
                                      | [31] en: regulator on
0x428  BW_RD_BYTES1  RO   0x0000_0000 | Port 1 bytes of read pieces granted
                                      | [31:0] count: count (wraps; cleared by PERF_CTRL.clear)
0x42C  BW_WR_BYTES1  RO   0x0000_0000 | Port 1 bytes of write pieces granted
                                      | [31:0] count: count (wraps; cleared by PERF_CTRL.clear)
0x430  BW_RD_HELD1   RO   0x0000_0000 | Port 1 cycles a read piece was held by its regulator
                                      | [31:0] count: count (wraps; cleared by PERF_CTRL.clear)
0x434  BW_WR_HELD1   RO   0x0000_0000 | Port 1 cycles a write piece was held by its regulator
                                      | [31:0] count: count (wraps; cleared by PERF_CTRL.clear)
0x440  BW_RD2        RW   0x0000_0000 | Port 2 read regulator
                                      | [15:0] rate: rate, bytes per 1,024 core cycles (not built at
                                        doorbell-cam: reads 0)
                                      | [27:16] burst: bucket depth in line pieces (0 acts as 1)
                                        (not built at doorbell-cam: reads 0)
                                      | [30] contend: regulate only under contention (not built at
                                        doorbell-cam: reads 0)
                                      | [31] en: regulator on (not built at doorbell-cam: reads 0)
0x444  BW_WR2        RW   0x0000_0000 | Port 2 write regulator
                                      | [15:0] rate: rate, bytes per 1,024 core cycles (not built at
                                        doorbell-cam: reads 0)
                                      | [27:16] burst: bucket depth in line pieces (0 acts as 1)
                                        (not built at doorbell-cam: reads 0)
                                      | [30] contend: regulate only under contention (not built at
                                        doorbell-cam: reads 0)
                                      | [31] en: regulator on (not built at doorbell-cam: reads 0)
0x448  BW_RD_BYTES2  RO   0x0000_0000 | Port 2 bytes of read pieces granted
                                      | [31:0] count: count (wraps; cleared by PERF_CTRL.clear) (not
                                        built at doorbell-cam: reads 0)
0x44C  BW_WR_BYTES2  RO   0x0000_0000 | Port 2 bytes of write pieces granted
                                      | [31:0] count: count (wraps; cleared by PERF_CTRL.clear) (not
                                        built at doorbell-cam: reads 0)
0x450  BW_RD_HELD2   RO   0x0000_0000 | Port 2 cycles a read piece was held by its regulator
                                      | [31:0] count: count (wraps; cleared by PERF_CTRL.clear) (not
                                        built at doorbell-cam: reads 0)
0x454  BW_WR_HELD2   RO   0x0000_0000 | Port 2 cycles a write piece was held by its regulator
                                      | [31:0] count: count (wraps; cleared by PERF_CTRL.clear) (not
                                        built at doorbell-cam: reads 0)
0x460  BW_RD3        RW   0x0000_0000 | Port 3 read regulator
                                      | [15:0] rate: rate, bytes per 1,024 core cycles (not built at
                                        doorbell-cam: reads 0)
                                      | [27:16] burst: bucket depth in line pieces (0 acts as 1)
                                        (not built at doorbell-cam: reads 0)
                                      | [30] contend: regulate only under contention (not built at
                                        doorbell-cam: reads 0)
                                      | [31] en: regulator on (not built at doorbell-cam: reads 0)
0x464  BW_WR3        RW   0x0000_0000 | Port 3 write regulator
                                      | [15:0] rate: rate, bytes per 1,024 core cycles (not built at
                                        doorbell-cam: reads 0)
                                      | [27:16] burst: bucket depth in line pieces (0 acts as 1)
                                        (not built at doorbell-cam: reads 0)
                                      | [30] contend: regulate only under contention (not built at
                                        doorbell-cam: reads 0)
                                      | [31] en: regulator on (not built at doorbell-cam: reads 0)
0x468  BW_RD_BYTES3  RO   0x0000_0000 | Port 3 bytes of read pieces granted
                                      | [31:0] count: count (wraps; cleared by PERF_CTRL.clear) (not
                                        built at doorbell-cam: reads 0)
0x46C  BW_WR_BYTES3  RO   0x0000_0000 | Port 3 bytes of write pieces granted
                                      | [31:0] count: count (wraps; cleared by PERF_CTRL.clear) (not
                                        built at doorbell-cam: reads 0)
0x470  BW_RD_HELD3   RO   0x0000_0000 | Port 3 cycles a read piece was held by its regulator
                                      | [31:0] count: count (wraps; cleared by PERF_CTRL.clear) (not
                                        built at doorbell-cam: reads 0)
0x474  BW_WR_HELD3   RO   0x0000_0000 | Port 3 cycles a write piece was held by its regulator
                                      | [31:0] count: count (wraps; cleared by PERF_CTRL.clear) (not
                                        built at doorbell-cam: reads 0)
0x480  BW_RD4        RW   0x0000_0000 | Port 4 read regulator
                                      | [15:0] rate: rate, bytes per 1,024 core cycles (not built at
                                        doorbell-cam: reads 0)
                                      | [27:16] burst: bucket depth in line pieces (0 acts as 1)
                                        (not built at doorbell-cam: reads 0)
                                      | [30] contend: regulate only under contention (not built at
                                        doorbell-cam: reads 0)
                                      | [31] en: regulator on (not built at doorbell-cam: reads 0)
0x484  BW_WR4        RW   0x0000_0000 | Port 4 write regulator
                                      | [15:0] rate: rate, bytes per 1,024 core cycles (not built at
                                        doorbell-cam: reads 0)
                                      | [27:16] burst: bucket depth in line pieces (0 acts as 1)
                                        (not built at doorbell-cam: reads 0)
                                      | [30] contend: regulate only under contention (not built at
                                        doorbell-cam: reads 0)
                                      | [31] en: regulator on (not built at doorbell-cam: reads 0)
0x488  BW_RD_BYTES4  RO   0x0000_0000 | Port 4 bytes of read pieces granted
                                      | [31:0] count: count (wraps; cleared by PERF_CTRL.clear) (not
                                        built at doorbell-cam: reads 0)
0x48C  BW_WR_BYTES4  RO   0x0000_0000 | Port 4 bytes of write pieces granted
                                      | [31:0] count: count (wraps; cleared by PERF_CTRL.clear) (not
                                        built at doorbell-cam: reads 0)
0x490  BW_RD_HELD4   RO   0x0000_0000 | Port 4 cycles a read piece was held by its regulator
                                      | [31:0] count: count (wraps; cleared by PERF_CTRL.clear) (not
                                        built at doorbell-cam: reads 0)
0x494  BW_WR_HELD4   RO   0x0000_0000 | Port 4 cycles a write piece was held by its regulator
                                      | [31:0] count: count (wraps; cleared by PERF_CTRL.clear) (not
                                        built at doorbell-cam: reads 0)
0x4A0  BW_RD5        RW   0x0000_0000 | Port 5 read regulator
                                      | [15:0] rate: rate, bytes per 1,024 core cycles (not built at
                                        doorbell-cam: reads 0)
                                      | [27:16] burst: bucket depth in line pieces (0 acts as 1)
                                        (not built at doorbell-cam: reads 0)
                                      | [30] contend: regulate only under contention (not built at
                                        doorbell-cam: reads 0)
                                      | [31] en: regulator on (not built at doorbell-cam: reads 0)
0x4A4  BW_WR5        RW   0x0000_0000 | Port 5 write regulator
                                      | [15:0] rate: rate, bytes per 1,024 core cycles (not built at
                                        doorbell-cam: reads 0)
                                      | [27:16] burst: bucket depth in line pieces (0 acts as 1)
                                        (not built at doorbell-cam: reads 0)
                                      | [30] contend: regulate only under contention (not built at
                                        doorbell-cam: reads 0)
                                      | [31] en: regulator on (not built at doorbell-cam: reads 0)
0x4A8  BW_RD_BYTES5  RO   0x0000_0000 | Port 5 bytes of read pieces granted
                                      | [31:0] count: count (wraps; cleared by PERF_CTRL.clear) (not
                                        built at doorbell-cam: reads 0)
0x4AC  BW_WR_BYTES5  RO   0x0000_0000 | Port 5 bytes of write pieces granted
                                      | [31:0] count: count (wraps; cleared by PERF_CTRL.clear) (not
                                        built at doorbell-cam: reads 0)
0x4B0  BW_RD_HELD5   RO   0x0000_0000 | Port 5 cycles a read piece was held by its regulator
                                      | [31:0] count: count (wraps; cleared by PERF_CTRL.clear) (not
                                        built at doorbell-cam: reads 0)
0x4B4  BW_WR_HELD5   RO   0x0000_0000 | Port 5 cycles a write piece was held by its regulator
                                      | [31:0] count: count (wraps; cleared by PERF_CTRL.clear) (not
                                        built at doorbell-cam: reads 0)
0x4C0  URGENT_BUDGET RW   0x0004_0000 | Urgent read budget
                                      | [7:0] grants: urgent read pieces granted as urgent per
                                        window (0: no budget)
                                      | [23:8] window: window, core cycles (0 acts as 1)
====== ============= ==== =========== ==============================================================

.. End of generated register table
