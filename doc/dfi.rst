DFI interface
=============

Flint-DDRC ends at a DFI-style interface with a 1:4 frequency ratio: the DFI clock is the core
clock (400 MHz), the DRAM clock is four times faster (1600 MHz, DDR4-3200). Each DFI signal of
the command and data groups exists once per phase, ``_p0`` to ``_p3``; phase k is DRAM clock k of
the core cycle (p0 first). Names and meaning follow the conventions of the DFI specification;
only the subset below is used. All outputs are registered in ``fl_dfi`` (or ``fl_power`` and
``fl_init`` for the status groups).

Time is counted in DRAM clocks (nCK). Core cycle c, phase p is DRAM clock ``4c + p``.

Command group
-------------

==================== ================ ==========================================================
Signal (per phase)   Width            Meaning
==================== ================ ==========================================================
dfi_address_pN       18               DDR4 A17..A0; A16 = RAS_n, A15 = CAS_n, A14 = WE_n
dfi_bank_pN          BA_W             BA1..BA0
dfi_bg_pN            BG_W             BG1..BG0
dfi_act_n_pN         1                ACT_n
dfi_cs_n_pN          NUM_RANKS        chip select per rank, active low
dfi_cke_pN           NUM_RANKS        clock enable per rank
dfi_odt_pN           NUM_RANKS        on-die termination per rank
dfi_reset_n_pN       1                DRAM RESET_n
==================== ================ ==========================================================

A phase with all ``dfi_cs_n`` high is a deselect. Commands and their encoding on a phase with
``dfi_cs_n[r]`` low (H = 1, L = 0, A16/A15/A14 as RAS_n/CAS_n/WE_n):

====== ====== ===== ===== ===== ============================================================
Cmd    ACT_n  A16   A15   A14   Address and bank bits
====== ====== ===== ===== ===== ============================================================
ACT    L      row   row   row   A17..A0 = row (A16..A14 carry row bits), BG, BA
RD     H      H     L     H     A9..A0 = column (A2..A0 = 0), A10 = AP, A12 = 1 (BL8), BG, BA
WR     H      H     L     L     as RD
PRE    H      L     H     L     A10 = 0, BG, BA
PREA   H      L     H     L     A10 = 1
REF    H      L     L     H     CKE high on the previous and this clock
SRE    H      L     L     H     REF encoding with CKE going low on this clock
SRX    H      H     H     H     CKE going high with deselect (cs_n high) on this clock
MRS    H      L     L     L     BG, BA = MR number, A17..A0 = MR value
ZQCS   H      H     H     L     A10 = 0
ZQCL   H      H     H     L     A10 = 1
PDE    H      H     H     H     deselect with CKE going low
PDX    H      H     H     H     deselect with CKE going high
====== ====== ===== ===== ===== ============================================================

Phase rules: at most one column command (RD/WR) and one row-slot command per core cycle, on
different phases; commands to a rank that is in power-down or self-refresh are never issued
between the low-power entry and exit. CKE of a rank changes only on the phase of an SRE, SRX, PDE
or PDX command (and during initialization) and keeps its value on every later phase.

ODT: ``dfi_odt`` has the timing of a command (DFI specification, control interface; the PHY
delays it by tctrl_delay like the command signals), and the DDR4 device registers its ODT pin
like a command (JESD79-4, "On-Die Termination", "Synchronous ODT Mode": RTT_NOM on DODTLon =
CWL - 2 clocks after ODT is registered high, off DODTLoff = CWL - 2 clocks after it is
registered low, AL = PL = 0; ODT held at least ODTH8 = 6 nCK after a BL8 WR). T = the clock of
the command, r its rank:

- WR: ``dfi_odt[q]`` is high on ``T`` .. ``T + 5`` for every rank q with bit q of
  ``cfg_odt_wr_map[r*NUM_RANKS +: NUM_RANKS]`` set (register ODT_MAP; reset: every rank).
- RD: ``dfi_odt[q]`` is high on ``T + CL - CWL`` .. ``T + CL - CWL + 5`` for every rank q with
  bit q of ``cfg_odt_rd_map[r*NUM_RANKS +: NUM_RANKS]`` set (reset: the other rank; one rank:
  none). The termination of rank q is then on from ``T + CL - 2`` to ``T + CL + 4`` (preamble
  and burst of the read, JESD79-4 "ODT During Reads" for the driving rank).

Outside these windows ``dfi_odt`` is low; overlapping windows of one rank merge.

Write data group
----------------

==================== ================ ==========================================================
dfi_wrdata_en_pN     1                write data valid on this phase
dfi_wrdata_pN        2*(DQ_W+8)       two beats (rising edge first); beat = {ECC lane, DQ}
dfi_wrdata_mask_pN   2*(DQ_W+8)/8     data mask per byte lane and beat, 1 = byte not written
==================== ================ ==========================================================

For a WR at DRAM clock T, ``dfi_wrdata_en`` is high on the four DRAM clocks
``T + tphy_wrlat`` .. ``T + tphy_wrlat + 3`` and ``dfi_wrdata`` / ``dfi_wrdata_mask`` carry the
burst ``tphy_wrdata`` clocks later (DFI specification, write data interface: tphy_wrlat from
the write command to dfi_wrdata_en, tphy_wrdata from dfi_wrdata_en to dfi_wrdata), on
``T + tphy_wrlat + tphy_wrdata`` .. ``+ 3``; beat 2k and 2k+1 of the BL8 burst are on the k-th
of them (the burst may span two core cycles). ``tphy_wrlat`` (register ``T_PHY_WRLAT``) is 8
.. 24 nCK (``FL_PHY_WRLAT_MIN`` / ``MAX``) and ``tphy_wrdata`` (``T_PHY_WRDATA``) 0 .. 7 nCK
(``FL_PHY_WRDATA_MAX``): the write data is read from the write buffer at command issue and
can be on the DFI two controller cycles after the command. The mask is set on every byte lane of a beat whose ECC word has no strobe (the word is not
written; with ECC the whole 9-byte beat is masked) and on the unused ECC bit 7 never (it is data
0). Partial ECC words never reach the DFI with ECC on: the buffer fills them first.

Read data group
---------------

==================== ================ ==========================================================
dfi_rddata_en_pN     1                read data expected: asserted on four DRAM clocks per RD
dfi_rddata_pN        2*(DQ_W+8)       two beats per phase from the PHY
dfi_rddata_valid_pN  1                the PHY's read data on this phase is valid
==================== ================ ==========================================================

For a RD at DRAM clock T, ``dfi_rddata_en`` is high on ``T + trddata_en`` .. ``T + trddata_en +
3``. The PHY returns the data, in command order, with ``dfi_rddata_valid`` on four DRAM clocks
``tphy_rdlat`` after the corresponding enables (the PHY model uses exactly ``tphy_rdlat``; the
controller does not rely on the exact value and gathers data by the valid signal). Limits:
``trddata_en`` <= 63 (``FL_RDDATA_EN_MAX``), ``trddata_en + tphy_rdlat`` <= 121 nCK
(``FL_RD_LAT_MAX``, the reads the read tag FIFO holds). The
programmed read latency of the latency target is ``ceil((trddata_en + tphy_rdlat) / 4)`` cycles.

Initialization, update and low power
------------------------------------

==================== ===== ====================================================================
dfi_init_start       out   held high from reset until dfi_init_complete is seen high; the PHY
                           initializes and raises dfi_init_complete; the controller then runs
                           the DRAM initialization sequence; raised again for a frequency
                           change (power manager page, "Frequency change"), every rank in
                           self-refresh, until dfi_init_complete has fallen and risen again
                           or the FREQ_CFG time-out
dfi_init_complete    in    PHY ready; its low level inside a frequency change is no PHY loss
dfi_frequency[4:0]   out   FREQ_CFG index of the active timing set, the target's while the
                           frequency-change handshake runs (DFI specification, "Frequency
                           Change")
dfi_ctrlupd_req/ack  out/in controller-initiated update, requested every ``CTRLUPD_INTERVAL``
                           cycles while traffic is idle; the controller holds the DFI idle
                           (no commands, no data in flight) from req until ack falls
dfi_phyupd_req/ack   in/out PHY-initiated update: the controller stops issuing new commands,
                           waits until no read or write data is in flight, raises ack, keeps the
                           DFI idle until req falls, then lowers ack. Bound: ack within 64 cycles
                           plus the longest data latency of the programmed timing set
dfi_phyupd_type      in    recorded, not used
dfi_lp_ctrl_req      out   low-power request while every rank is in self-refresh (the command
                           interface may be idle); power-down does not use the handshake
dfi_lp_data_req      out   low-power request for the data interface
dfi_lp_wakeup        out   wake-up time code (4 bits), programmed
dfi_lp_ack           in    PHY acknowledge; the controller waits for ack before relying on the
                           low-power state and for ack low before the exit command
dfi_dram_clk_disable out   one bit per rank, all bits together: rises once every rank is in
                           self-refresh, dfi_lp_ack is high and tCKSRE has passed since the
                           last SRE; falls at least tCKSRX before the first SRX (power manager
                           page, "DFI low-power handshake and DRAM clock")
==================== ===== ====================================================================
