Flint-DDRC top-level test plan
==============================

This plan covers the top-level verification environment in ``dv/``: what is checked, by which
model, which test drives which feature, the functional cover points and the races of the
statement of work. Unit testbenches, the bound SystemVerilog checkers (``dv/assertions``) and
the formal proofs (``dv/formal``) have their own pages. Results are in the section "Status".

Environment
-----------

::

   pyuvm test --> FlEnv
                   |-- FlAxiAgent x NUM_PORTS: sequencer, FlAxiDriver, FlAxiMonitor
                   |     (cocotbext-axi AW/W/AR sources and B/R sinks on s_axi_p<k>_,
                   |      random VALID/READY stalls on every channel)
                   |-- FlScoreboard <- FlRefModel (memory image, ordering, DECERR, SLVERR)
                   |-- FlGrantMonitor (arbiter grants -> grant keys for the strict check)
                   |-- FlCoverage (cocotb-coverage), FlRaceMonitor (races, strict hits)
                   |-- FlApbMaster (APB4 with PSTRB and PPROT)
                   +-- FlDfiPhy (core clock) -> Ddr4Device (timing, state, refresh, data)

   dv/tb/fl_ddrc_tb.sv: fl_ddrc with its parameters, six AXI4 groups (groups at or above
   NUM_PORTS tied off, each with its own ARESETn), APB4, Q-channels, DFI per phase, packed DFI
   vectors for the PHY model, the DFI checker on the DFI pins (latencies from tb_exp_*, driven
   by the test), the arbiter grant record (tb_grant) and the occupancy counters
   (tb_full_cycles: cycles without a free ROB entry, read-queue credit, write-buffer credit).

- Build: one Verilator build per configuration (``build/sim/<config>``, both configurations
  in parallel) of ``dv/tb/fl_ddrc_tb.sv``, the design from ``rtl/fl_ddrc.f`` and every checker of
  ``dv/assertions``, parameters from ``rtl/cfg/<config>.f`` as ``-G`` values, ``--x-assign
  unique --x-initial unique``; every test runs with ``+verilator+rand+reset+2`` and
  ``+verilator+seed+<test seed>``, so every test starts from random initial state. Assertions
  are on (Verilator default). ``dv/tb/fl_ddrc_tb.vlt`` makes only the wrapper's signals (and the
  few internal ones a test reads: the active history table, the latency measurement points)
  visible to Python, instead of cocotb's usual ``--public-flat-rw`` (half the build time), and
  splits the tree cells' level vectors so that Verilator orders them exactly (without that,
  combinational checkers saw half-settled values).
- Assertions and reset: the wrapper runs ``$assertoff`` at time 0 and ``$asserton`` once the
  core reset input has been low for 32 core cycles (every synchronized reset has then been
  reached); from then on they stay on through every later reset, each checker judging its
  reset rules against the reset its interface defines. ``tb_assert_on`` shows the state; a
  test fails if it is not on at the end of a reset. The AXI endpoints are held in reset until
  the test releases the port's reset.
- Bound checkers: AXI4 per port, Q-channel and APB4 protocol checkers (``fl_ddrc_bind``), the
  common cells' checkers (``fl_cells_bind``), and one rule of the internal interfaces: a WR of
  write-queue entry i never goes on the command bus while its q_fill is set (the fill RD comes
  first). The Q-channel checker (``fl_qch_chk``, AMBA Low Power Interface Specification,
  Q-Channel) watches the pins only: QREQn, QACCEPTn, QDENY and QACTIVE of each port channel
  and of the controller channel, sampled on the core clock, and the AXI4 handshakes of the
  ports, from which it counts the transactions outstanding (AR and AW or W bursts taken, not
  yet answered by R with RLAST or B). It checks the state sequence Q_RUN, Q_REQUEST,
  Q_STOPPED or Q_DENIED, Q_EXIT or Q_CONTINUE (a sample may show the device's answer and the
  controller's reaction together, QREQn being asynchronous), each signal's change rules, no
  transaction outstanding in Q_STOPPED, QACTIVE high once transactions have been outstanding
  for 6 core cycles (the port's asynchronous FIFO, a register, one cycle of clock phase), and,
  always on, the device reset rule: QACCEPTn and QDENY low from the third core clock edge at
  which ``core_rst_n`` is low until the synchronized core reset ends (``r_reset_low``;
  parameter ``RESET_LATENCY``, integration guide, "Resets"), and Q_STOPPED from reset until
  QREQn rises (``r_reset_exit``). Its other rules are off while ``core_rst_n`` or the
  synchronized core reset is. The proof checker ``fl_power_qch_chk`` (below) has the same
  two rules on the power manager's internal reset, on only with the plusarg
  ``+fl_qch_reset_rule`` (``dv/run.py`` TEST_PLUSARGS gives it to ``test_qch_reset_rule``
  only). The transaction queues and the write data buffer
  have checkers of their own (``fl_queue_bind``), with shadows kept from their interfaces:
  allocation only into free entries or lines (read queue, write queue, write-buffer lines),
  issues and forwards only of held entries, the forward request handshake (held until ready,
  stable, new requests only for lines whose wb_fwd_ok was set), fixed drain and forward
  latencies, read after write (no DRAM read allocated while a write to its line waits for its
  WR), write after read and write after write (no fill or WR before the older same-line read or
  WR), no WR in the cycle after its line's q_fill or wb_need_fill was set, at most one
  pending-write pool entry per line, one access per write-buffer RAM bank per cycle and no pool
  write of a line under its drain or forward read. The ROB's release checker
  (``fl_rob_rel_chk``, ``fl_ctrl_bind``) also fails a forward that reaches a full forward FIFO
  (``a_fwd_no_overrun``: the write buffer's fwd_valid has no back-pressure) and keeps the FIFO's
  high-water mark, which ``test_fwd_fifo_full`` reads (``fl_ddrc_tb.vlt`` makes it visible).
  The scheduler's checker (``fl_sched_chk``, bound into ``fl_sched`` by its own file) holds the
  power manager's rank block (scheduler unit page, "Interfaces" and "Maintenance"): a command
  on the command bus in cycle c to a rank whose rank_block was high in c - 1 (its pick cycle)
  is the low-power command the power manager requested or the PREA ahead of a requested SRE or
  PDE (``a_no_cmd_blocked``), and every SRE, SRX, PDE and PDX on the bus was shown as the power
  request in its pick cycle with its type and rank and is acknowledged by pwr_req_ready
  (``a_lp_cmd_requested``). ``fl_proof_bind`` binds the concurrent SVA
  of the two SymbiYosys proofs of this list (``fl_power_qch_chk``, ``fl_arb_admit_chk``).
  The AXI4 checker also holds the master's burst rules (AMBA AXI4, A3.4: no reserved burst
  type, size within the bus, FIXED at most 16 beats, WRAP of 2, 4, 8, 16 beats from an
  aligned address, no INCR burst across 4 KB; WSTRB only on the beat's byte lanes, a FIXED
  burst on the lanes of its address every beat), so that a test sending an illegal burst
  fails, and the reset rules (A3.1.2: AWVALID, WVALID, ARVALID, BVALID, RVALID low while
  ARESETn is low) as procedural checks outside the assertion control, judged on the ARESETn
  pin (the ports mask BVALID and RVALID with it), so they hold through every reset. Its other
  rules are off while ARESETn (the pin or the port's synchronized reset) or the core reset
  synchronized to the port clock is asserted: the core reset resets the port side of the
  port's FIFOs, and transactions outstanding at a core reset are lost.
- DFI checker (``fl_dfi_chk``, instantiated by the wrapper on the DFI pins): command
  encodings, one command per phase, one column and one row command per cycle, a column and a
  row command never on one phase, CKE changes only as SRE/PDE/PDX/SRX, nothing but the exit
  to a rank in self-refresh or power-down (state tracked at the pins), write and read data
  enables exactly at T + tphy_wrlat and T + trddata_en, ODT windows at CWL. The latencies are
  the ones the test programmed (``tb_exp_cwl``, ``tb_exp_wrlat``, ``tb_exp_rden``; base test
  ``expect_latencies``), taken at reset, before init_done and while every rank is in
  self-refresh (where the shadow set is applied), never from the design's registers.
- Runner: ``python dv/run.py`` runs the model unit tests (pytest) beside everything else,
  builds, then every test in its own simulation (``-j`` in parallel, default one per core),
  reads each ``results.xml`` with
  ``cocotb_tools.check_results.get_results``, prints each test's wall time and ends with
  ``N passed, N failed``; a missing or empty result is a failure. ``--configs camera_soc
  doorbell_cam`` (or dash names), ``-t test_a,test_b``, ``--bench`` (the two measurements),
  ``--seed``, ``--waves`` (FST dump per test), ``--trace-build``, ``--build-root``,
  ``--coverage``, ``--build-jobs`` (C++ compile jobs per build). ``-t`` also runs a test module of ``dv/tests`` that is not in the list (once
  per configuration asked for, seed 1 or ``--seed``). ``--extra``/``--replace`` put a private
  source into a private build (a planted fault in a copy, or a unit whose file is missing);
  ``--replace`` swaps design, checker and testbench files alike; CI never uses them.
  Order: a configuration's simulations start as soon as its build is done (while a build
  runs, its compile jobs take simulation slots), longest first by the seconds of one recorded
  run in ``dv/sim_seconds.tsv`` (``--write-seconds FILE`` writes that table from a run; a test
  not in it starts first), so that a run ends on short simulations; the order decides nothing
  else.
  Known failures (``KNOWN_FAIL``) carry the expected failure as a regular expression matched
  in the test's ``sim.log``: only that failure is reported as KNOWN FAIL; any other failure of
  a listed test fails the run.
- Clocks: core 2.5 ns, each port 2.0 ns with its own phase offset from the seed, APB 10 ns;
  ``FL_CORE_PS``, ``FL_PORT_PS``, ``FL_APB_PS`` override them per run.
- Bring-up in every test: all resets asserted together for 20 APB cycles, released in a
  random order; the APB writes a short initialization sequence (RESET_HIGH wait 40 nCK,
  CKE_HIGH wait tXPR + 8 nCK, MR3, MR6, MR5, MR4, MR2, MR1, MR0 with CL and CWL of the timing
  set, ZQCL, END), the test's register changes, then ``CTRL`` = ctrl_en, ecc_en, ref_en,
  zq_en, ap_en with init_start; then polls ``STATUS.init_done``. The timing set is the
  register map's reset set unless a test changes it.
- Watchdogs: a cycle watchdog over the whole test and a progress watchdog running beside the
  test (no B or R beat for 20000 core cycles while transactions are outstanding, whatever the
  test waits on) fail a hung test with the oldest outstanding transactions.

Models
------

DDR4 device and DFI PHY (``dv/model/fl_ddr4_dev.py``, ``fl_dfi_phy.py``)
   Decodes the four DFI phases of every core cycle (DFI document encodings), keeps per rank
   and bank the open row and the clock of every command kind, mode registers, and sparse
   storage of every beat (DQ and ECC lane) per rank, bank group, bank, row and column.
   Checks every row of the architecture document's "DRAM timing rules" (RDA/WRA internal
   precharge included), the state rules (ACT to a closed bank, RD/WR to an open bank,
   rank commands with every bank closed, nothing between SRE/PDE and the exit), the refresh
   deadline of every rank from the end of initialization and from each SRX, the CKE rules,
   the phase rule (one column and one row command per cycle, on different phases), ODT
   windows, write-data enables at T + tphy_wrlat with their masks (whole-beat masks with ECC
   on), read-data enables at T + trddata_en, and the programmed initialization sequence
   (order, values, waits, tXPR). Returns read data with ``dfi_rddata_valid`` exactly
   tphy_rdlat after each enable; answers ``dfi_init_start``, controller and PHY updates
   (optional random PHY update requests; the DFI must stay idle and the acknowledge come
   within 64 cycles plus the longest data latency) and the low-power handshake (no exit
   while ``dfi_lp_ack`` is high; ``dfi_dram_clk_disable`` only in self-refresh after tCKESR).
   Low-power handshake checks: a DFI low-power request rises only with every rank in
   self-refresh (power manager unit page; power-down does not use the handshake) and with
   ``dfi_lp_wakeup`` equal to the programmed code (when the test gives it);
   ``dfi_dram_clk_disable`` only while ``dfi_lp_ack`` is high; SRX only with both requests and
   the acknowledge low. Injects single- and double-bit flips in storage or on one read's data;
   a test may also rewrite stored data (training mismatch) or switch the model's timing set
   (timing apply at self-refresh). A violation fails the test at once with the command, the
   rule, the parameter and the clocks seen.
   One rule goes beyond the table: REF, MRS, ZQCS, ZQCL and SRE are refused within tRP of a
   PRE (explicit or internal) of a bank of the rank, since a bank is closed only once its
   precharge completes in a DDR4 device; the table lists tRP only from PREA.
   Across a self-refresh the timings of the commands before the SRE (tRFC, tMRD, tMOD, tZQCS,
   tZQCL, tXP, the power-down entry distances) are checked at the SRE under the timing set in
   force there and are not measured against the SRX or later commands (JESD79-4, "Self-Refresh
   Operation": the SRE needs "all timings from previous operations" satisfied), so a set
   applied at the SRE or a clock frequency changed in self-refresh binds only from the SRX:
   tCKSRE and tCKESR are counted under the set of the SRE, tCKSRX, tXS, tXSDLL and the rest
   under the set in force at the SRX, and the refresh count kept across the self-refresh is
   rescaled to the new tREFI at the exit.
Reference model (``dv/model/fl_ref_model.py``)
   Byte memory image; per byte the writes that may still be observed. A read must see every
   write whose B arrived before its AR was issued (or a write ordered after that one: issued
   after its B, or a later AW of the same port); it may see any other write issued before the
   beat arrived; the initial value is legal while no write's B preceded the AR. DECERR (zero
   data, nothing written) for lines at or above MAP_LIMIT; SLVERR for a beat with a byte of an
   uncorrectable word; a partial write into an uncorrectable word keeps it uncorrectable.
   FIXED bursts are AMBA AXI4 FIXED (AXI port page, "Read path" and "Write path": every beat
   at the start address and lanes); the generator drives AXI4 lanes (a narrow FIXED burst
   repeats the lanes of its address).
   Strict check by grant order (architecture document, "In-flight limits and ordering": grant
   order is the order of same-line accesses, a read granted in the cycle of a write is before
   it): every byte of every read beat must equal the byte of the last write piece granted
   before the beat's piece (initial value if none). This makes every read see each overlapping
   write burst and each ECC word whole or not at all, in one order for all. Bytes of an
   injected error, a pseudo-write (read-path error) or a maintenance write with strobes are
   left to the per-byte rule.
Grant monitor (``dv/env/fl_grant_monitor.py``)
   Reads ``tb_grant`` after every core cycle with a grant (a skipped record count fails the
   test: the check cannot run) and matches each port grant to the next piece of that port, kind
   and ID (AMBA AXI4, "Transaction ordering": order only among transactions of one ID; a burst
   may overtake a burst of another ID on the same port). A piece is a run of beats in one line
   (a WRAP burst can return to a line; a read WRAP that wraps inside a line is two pieces, as
   the design offers it; a write piece with no strobe may be left out). The write grant record
   has no AWID: a write grant is the next piece of the oldest burst whose ID has that line
   next, so two write bursts of one port to one line stay in AW order. A grant of a line that
   is not the next piece of its ID, with no piece waiting, or with another ARID fails the test.
   Same-line order between reads and writes is the strict check's (grant keys, above). At a
   port reset the pieces not granted by the end of the reset move to a drain (the core side
   completes the work it had taken, AXI4 port unit page, "Port reset"), matched per ID as
   AMBA AXI4 orders transactions: a grant is accepted when it is the next piece of the oldest
   drained burst of its ID (a write: of the ID whose oldest drained burst has that line next),
   so drained bursts of different IDs complete in any order (an urgent read overtaking an older
   read of another ID) while a drained burst granted ahead of an older drained burst of its own
   ID fails the test; the first grant of a burst taken after the reset ends the drain, and a
   drained piece granted after it fails the test. A read grant after a port reset that is the
   next piece both of a drained burst and of a new burst of the same ARID is taken as the
   drained one's, and matched again as the new one's when a later read grant of the port
   matches nothing. ``dv/tests/test_grant_monitor_drain.py`` (pytest, in the model tests)
   feeds the monitor grant records of drains: reordered across IDs (reads and writes) it
   reports nothing, reordered within an ID it reports the grant; the monitor's earlier drain
   (one queue in issue order for all IDs) fails the across-ID cases with "granted with no piece
   of that port and ID waiting".
   Planted faults in copies of the monitor (grant records reordered before it sees them, at
   most three times a run), both configurations: two adjacent read grants of one port and ID
   swapped, and two adjacent write grants of one port swapped, fail test_bursts (grant
   monitor); a read and a write grant of one line swapped fail test_race_drain (strict check);
   two adjacent read grants of one port and different IDs swapped (an allowed overtake) pass
   test_random and test_id_order, and fail them with the monitor's earlier rule (one order for
   all bursts of a port and direction).
SECDED model (``dv/model/fl_secded.py``)
   Extended Hamming code, (72,64) and (39,32), as the ECC unit page ("Code") defines it. The
   device model compares the ECC lane of every fully written beat with it in every test
   (``ecc_lane_check`` on by default); tests turn it off only around error injection
   (ECC_INJ) and poisoned write-backs.
Scoreboard (``dv/env/fl_scoreboard.py``)
   Every B in AW order per port with its BID and BRESP; every R beat per port and ID in AR
   order: data bytes (per-byte rule and strict check), RRESP, RLAST, beat count; no response
   for a lost or unknown transaction (after a system reset or a reset of the port); nothing
   outstanding at the end.

Tests
-----

Each test is one file in ``dv/tests`` with a fixed named seed (``dv/run.py --list``). All
run in both configurations except the bandwidth measurement (camera-soc). Backpressure is on
every channel except in the two measurements.

=================== ===============================================================================
Test                Feature
=================== ===============================================================================
test_smoke          ID, HW_CFG; per port one write and its read after B, one line each
test_regs           reset values, RW with PSTRB, PSLVERR (unmapped, read-only, non-secure),
                    IRQ_RAW W1C, refused overlapping MAP0, T_ACTIVE = T_SHADOW after init
test_bursts         INCR, WRAP (2, 4, 8, 16), FIXED; every size; lengths 1..16 and 256 (255 when
                    misaligned at the widest size: no 4 KB crossing); aligned, unaligned and
                    line-crossing; read back with the same shape and full lines
test_strobes        full, single-byte, partial, sparse, zero-strobe beats, no strobe at all;
                    partial ECC words (read-modify-write)
test_decerr         MAP_LIMIT programmed low, in the middle of a 4 KB page: DECERR reads (zero
                    data) and writes, legal bursts straddling the limit, nothing above the limit
                    on the DFI; at 2^MAP_W (a page boundary) the last mapped and first unmapped
                    lines by separate bursts (OKAY, then DECERR)
test_id_order       several IDs per port over row hits and conflicts: per-ID R order, B order
test_row_policy     row hits, row misses, bank conflicts (alternating rows of one bank queued
                    together in in-order mode: with auto-precharge a conflict needs a hit
                    still queued); all three seen on the DFI
test_refresh        tREFI 1600 nCK, postponement limit 2, with row hits pending; refresh deadline
                    and REF state checked; per rank floor(REF / 2) ZQCS (REF.zq_interval 2),
                    one fewer only when the last is still due
test_random         all ports into one 16 KiB footprint, all shapes and strobes, IDs, adaptive
                    scheduler with a short history period, random PHY update requests; R and B
                    held for runs up to 400 port cycles (the ROB must run out of entries:
                    tb_full_cycles); camera-soc: traffic until 3 tREFI have passed and a
                    refresh was postponed
test_race_drain     reads of lines while they drain (write watermarks 1/0); strict hit required
test_race_rmw       partial writes and second writes to four lines from every port; strict hit
                    required
test_reset_traffic  system reset at a random moment with traffic open (required), twice; re-init
                    checked
test_ecc            stored single/double-bit errors, read-path double-bit error, poison on a
                    partial write to an uncorrectable word, ECC_INJ with 1 and 2 bits
test_qchannel       port quiesce with a write burst half accepted (denied at the timeout), port
                    quiesce while idle (AR held, QACTIVE), controller quiesce with the write
                    buffer non-empty (accepted in self-refresh only, writes in DRAM), wake to the
                    first DRAM command (target tXS + 16 cycles), data read back
test_latency        idle row-hit read latency (target 14 + ceil((trddata_en + tphy_rdlat)/4)), refresh
                    and ZQ off; every sample counts and must be a lone row-hit RD
test_bandwidth      DFI read-data utilization, 4 ports of sequential 256-byte reads, refresh on
                    (target 85 %), camera-soc only
test_race_refresh   tREFI 1600 nCK, REF.postpone_max 3 (camera-soc) / 1 (doorbell-cam), every port
                    streaming into one row per bank of each rank: refresh forced at the limit
                    with reads waiting for the row it closes (required); deadlines, tRFC, data
test_race_quiesce   port quiesce with AW and some W beats taken (denied at PWR0.q_timeout, QACCEPTn
                    high, QACTIVE high, QDENY falls after QREQn); controller quiesce with a half
                    burst and posted writes (denied); controller quiesce with posted writes not yet
                    in DRAM (required; accepted in self-refresh with every write in DRAM); other
                    ports' random traffic throughout
test_race_table     adaptive mode, HIST period 16, thresholds 1.5 / 0.625, read-heavy, write-heavy
                    and balanced phases: STATUS.sched_table takes two or more values, a table switch
                    within 8 cycles of a read/write turnaround (required)
test_power          CTRL.pd_en, sr_en, pd_idle 24, sr_idle 300, lp_wakeup 6, tREFI 1600 nCK, P 2,
                    random traffic with gaps around both thresholds: PDE/PDX/SRE/SRX on every rank,
                    CKE and exit timing, deadlines across self-refresh, DFI low-power handshake,
                    STATUS power state; then sr_idle 1000 (above tREFI): self-refresh still reached
test_timing_apply   shadow set written under traffic, T_ACTIVE unchanged, CTRL.timing_apply pending
                    (STATUS), not applied while active; applied in self-refresh (sw_sr_req):
                    timing_applied, T_ACTIVE = shadow, device model on the new set from the last
                    SRE; T_PHY_WRLAT 12 refused (timing_err, T_ACTIVE unchanged, shadow kept)
test_scrub          MAP_LIMIT 128 lines, all written; ECC_INJ one bit: corrected read, ECC_CE_CNT,
                    ECC_ADDR (row, column, bank), ECC_SYND, IRQ; scrubber (interval 4) under traffic
                    rewrites the stored word; ECC_INJ two bits: SLVERR on word 0's beats,
                    ECC_UE_CNT, ECC_SYND UE bit, still SLVERR after a scrub pass, poisoned
                    partial write-back
test_train          CTRL.train_en: per rank a WR and a RD of the training line from DRAM,
                    STATUS.train_done, train_pass all ranks, no train_fail; after a system reset
                    the device model corrupts the last rank's stored line (ECC off): train_pass
                    clear for that rank only, IRQ_RAW.train_fail, irq
test_ctrlupd        CTRLUPD.interval 300 with idle gaps: dfi_ctrlupd_req with no data in flight, at
                    least the interval after the previous update, DFI idle until ack falls; PHY
                    updates every 150 .. 500 cycles under traffic: ack within 64 + the longest
                    data latency (measured), some with transactions outstanding, never both at once
test_wbuf_perf      forward-hit read latency (bound 12: the read budget up to the read-queue entry,
                    the forward accept, the write buffer's own forward latency of 2 cycles, ROB
                    and R FIFO, the budget's 3 spare cycles); drains under same-line merging
test_wbuf_stream    every port streams full lines, no reads: write-in rate, WR rate, back-to-back
                    WRs and B responses between them (figures, no bound: the statement of work
                    has no write target); every line read back (scoreboard)
test_ecc_sweep      every bit position of the 72-bit (39-bit) word, check bits included: one flip
                    each (OKAY, data; corrected log = the word's row, column, bank and the model
                    syndrome, uncorrectable log empty), two flips with every position in a pair
                    plus every check-bit pair (SLVERR; the same in the uncorrectable log, the
                    corrected log empty); ECC_ADDR/ECC_SYND show that log; ECC_CE_CNT and
                    ECC_UE_CNT exact per flip; logs and counters cleared (IRQ_RAW) between flips
test_port_reset     each port reset in turn under traffic, three times each, with transactions
                    open (required): other ports' data by grant order, no B or R for a request the
                    reset port took before the reset, no grant of its dropped pieces, the AXI
                    reset rules, traffic afterwards completes
test_rready_hold    port 0's R held 4000 cycles with its outstanding reads (4 lines each) while
                    the other ports read: port 0's lines granted and not returned at most its ROB
                    cap (reset ROB_DEPTH/2) plus its own R path, the others complete during the
                    hold; their latency against an idle baseline (figures)
test_qch_autosr     controller quiesce with automatic self-refresh on, wake and traffic
test_qch_tied_low   a port's QREQn low from reset: no QDENY, the port quiesced, the others work
test_qch_reset_rule the Q-channel checker's device reset rule on (plusarg): port 0's QREQn low
                    from reset, then released; a write and read through port 0 afterwards
test_apply_range    out-of-range timing sets refused at apply (timing_err, active set kept)
test_init_timing    tZQinit after the power-up ZQCL, tDLLK before the first column command
test_sr_clock_stop  tCKSRE / tCKSRX around the DRAM clock stop with a fast PHY acknowledge
test_regmap_rdl     every register of rtl/regs/fl_ddrc_regs.rdl through APB: reset values
                    (the whole word, reserved bits 0), RO (reserved bits 0), W1C/W1P,
                    non-secure and secure writes (PPROT), tREFI = 0 at init_start,
                    PERF_CTRL.snapshot after traffic; its other rules run in three more
                    simulations from their own reset, side by side (each APB access costs the
                    same simulated time; each simulation holds about a quarter of them):
test_regmap_rw      every RW field: two patterns, a random PSTRB, reserved encodings, absent
                    fields and reserved bits read 0, shadowed map registers
test_regmap_pprot   every register read with PPROT[1] = 1 (with PPROT[0] or [2] too): served
test_regmap_unmap   every unmapped word address and unaligned reads: PSLVERR, apb_err
test_init_errors    unknown INIT_SEQ op (init_err), dfi_init_complete falling (phy_lost)
test_ctrlupd_forced controller updates forced under traffic after CTRLUPD2.max_interval; a PHY
                    that never acknowledges or holds the acknowledge: time-out and ctrlupd_err
test_ecc_log        first-UE and last-CE logs with overflow flags, by ECC injection
test_map_program    several legal maps applied with CTRL.map_apply, traffic on each; illegal
                    maps, a limit not 4 KiB granular and an apply while busy refused (map_err)
test_exclusive      exclusive pairs (EXOKAY), failing pairs (OKAY, nothing written) against the
                    exclusive model (dv/model/fl_excl_model.py)
test_fixed          FIXED bursts of every size and length 1..16: same address and lanes per beat
test_single_beat_wr single-beat write bursts on one port: B rate in core cycles (figure); bound one
                    per core cycle plus one port period over the span where WR_OUT covers the
                    AW-to-B round trip of the AXI4 port unit page, else that round trip per
                    WR_OUT bursts (crossings at the upper end of their range)
test_port_hold      port reset with B and R responses waiting: none leaves, the port works after
test_mut_*          tests written for rows of the mutation table (dv/mutants/mutants.tsv)
test_mut_arb_rr     port arbiter round robin inside one class, aging off, weight 1: ports 0 and 1
                    saturate reads, then writes (ARB.qos_en 0, then 1 with both at AxQOS 7); grant
                    counts per port over 2500 cycles differ by at most 4, worst burst latency
                    within the round-robin bound; data by the model
test_pd_cke_high    tCKE 400 nCK, tXP at reset, pd_idle 20: each PDE of rank 0 at least tCKE after
                    its PDX (CKE minimum high time)
test_freq_smoke     frequency change 0 -> 1 -> 0 with the same timing in both sets, traffic in
                    flight at each request and after it (scoreboard): freq_done, FREQ_STAT,
                    dfi_frequency, PHY model handshake, per rank SRE, SRX then the list's MRS
                    and ZQCL, T_ACTIVE; switch time figures (make bench). Smoke only: the
                    time-out, refusal, Q-channel denial and different timing sets are not
                    tested yet
test_fwd_fifo_full  ROB forward FIFO at its depth (6 lines, DFI unit page, "Line storage"): port
                    0's RREADY held, six full lines written and read back in one burst (write
                    buffer forwards) behind a DRAM read of the same ID, while the other ports'
                    bursts of row hits return their lines back to back, so that DRAM lines hold
                    the ROB's RAM write port while the forwards arrive (they take the read-queue
                    entries those RDs free; AxQOS 15, so the arbiter grants them back to back);
                    42 rounds sweep the write's lead on the bursts (4, 8 cycles) and the read
                    delay (10 to 30); required: the FIFO's high-water mark
                    (``fl_rob_rel_chk``) at 6 lines in some round, at least half of port 0's
                    reads served from the buffer (no RD to their lines); no forward at a full
                    FIFO (``a_fwd_no_overrun``); data by the model (old or new data where a read
                    overtook its write); figures: high-water mark per round, forwards
test_rank_block     power-down entries with new work and refreshes coming due during them:
                    CTRL.pd_en, pd_idle 2, auto-precharge off (an entry waits for its PREA),
                    tREFI 1600 nCK, ZQ on; two ports, single-line reads and full-line writes to
                    random rows of random banks, one at a time, gaps of 0 to 40 cycles;
                    ``fl_sched_chk`` (no command to a rank picked while its rank_block is high
                    except the power manager's low-power command and the PREA ahead of its
                    entry; every SRE, SRX, PDE, PDX the power manager's request), the device
                    model; required: at least 50 PDE per rank (figure)
test_wrlat_sweep    write latencies across the register map's range, each set applied in
                    self-refresh: reset set (tphy_wrlat 16, tphy_wrdata 0), 8 + 0, 8 + 7,
                    13 + 3, 24 + 7, 24 + 7 with CWL 20 (MR2 by the post-apply list); under each
                    random bursts of every port in 24 lines (all strobe kinds, ECC fills, reads
                    overlapping the writes), then every line read back; WRs one core cycle
                    apart required under each set (figures wrlat_set<k>_wr, _wr_pairs)
test_race_drain_lat the drain race at tphy_wrlat 24, tphy_wrdata 7 (watermarks 1 / 0): trials of
                    a write (whole or some beats), a second write and a read of its line at
                    random delays, then a read-back from DRAM; random full and partial writes
                    and one-line reads of four lines from every port; per offset -2 .. 8 of a
                    grant from its line's WR on the DFI a checked second write and a strict
                    read required (figures drain_lat_off<k>_*)
=================== ===============================================================================

====================== ============================================================================
Test                   Feature
====================== ============================================================================
test_sr_refresh_debt   self-refresh entered and left often with refresh debt: REF per rank against
                       awake time (device model, JEDEC refresh across self-refresh), entry again
test_refresh_postpone8 REF.postpone_max 8, tREFI 1600 nCK, every port reading and writing the
                       lines of one row of its own bank (bank group 0, one bank per port and
                       rank) with FIXED 16-beat reads (one R beat per DRAM read, so the ports
                       ask for more lines than one bank group serves and a row hit is queued in
                       every cycle): a REF at the limit with reads waiting for the row it closes
                       (required, strict); then idle: the owed REFs paid back to back down to
                       at most one owed (cover bins fl.refresh.postponed 4 to 8)
test_perf_urgent_fgr   camera-soc: test_perf_urgent's traffic and checks (five ports saturating,
                       both urgency phases, a display read open across a REF of its rank) in the
                       fixed 2x refresh mode from initialization, then in 4x after a mode change
                       at a timing-set apply; tRFC2 416 and tRFC4 256 nCK (8 Gb, 260 and 160 ns);
                       worst case at most 160 cycles and background data-bus utilization at
                       least 0.50 in each of the four phases; beside the random display
                       stream, each REF the device model sees is answered 1 to 4 cycles later by
                       a 256-byte display read to its rank (one display slot kept for these), and
                       each phase needs one such read with its AR inside the REF (before REF +
                       tRFCx); the slowest read of each phase is broken down into the DRAM
                       commands of its rank (log)
test_perf_dma          DMA copy A to B (A written first): reads of one burst size with the port's
                       PORT_RD_OUT open, each burst's data written to B once it has arrived (at
                       most PORT_WR_OUT open); on one port and on two (reads port 0, writes port
                       1); 256 B and 4 KB bursts at camera-soc, 2 KB (256 beats) at doorbell-cam;
                       B read back (scoreboard, and compared with A); figures: bytes per cycle,
                       data-bus utilization, direction switches, column commands per switch,
                       share needing an ACT, run lengths, turnaround gaps; floor 0.25 data-bus
                       utilization
test_arb_qos_fair      camera-soc, arbiter registers at reset (ARB age_limit 32, weights 1, ROB
                       caps, urgent reserves), refresh on: every port keeps 16 sequential INCR
                       bursts of 256 bytes open in a bank of its own, one port at AxQOS 15, the
                       others at 0; writes (port 3 high), reads (port 3 high), reads (port 5
                       high), 6,000-cycle windows; required for each AxQOS-0 port: a share of
                       the window's grants of at least 1 / (age_limit + NREQ - 1) = 1/38 (port
                       arbiter page, "Policy", aging bound), the AxQOS-0 ports within 1.25 of
                       each other, every burst within 64 x 38 / 0.5 + 300 = 5,164 cycles of its
                       handoff; then reads with aging off to run ``fl_arb_pick_chk``
                       ``r_class_rr``; data by the model; figures arbfair_*
====================== ============================================================================

States an SoC keeps the controller in: subsystem resets (one port, the core without the ports,
the core with the ports asserted at different times),
urgent reads of the ID a port is splitting, a port reset while an urgent burst overtakes, R
held across low-power requests, resets in a quiesce. Each runs in both configurations with the
bound checkers on, under the cycle and progress watchdogs.

======================== ==========================================================================
Test                     Feature
======================== ==========================================================================
test_urgent_same_id      a 4 KB (2 KB) non-urgent read of ID A being split, then urgent reads of
                         ID A (ARURGENT sideband, ARQOS at ARB.urgent_qos, ARB.port_urgent) and of
                         ID B behind them, and the urgent walk's ID (an urgent read of ID B of 16
                         lines, a second one of ID B, then one of ID A); required: at least 4
                         lines of the long read left to grant at the urgent AR of its ID; every
                         read of ID A granted after the last line of the long read and its R
                         after RLAST, the second read of the urgent walk's ID after the first, an
                         urgent read behind an urgent read at the AR FIFO head after it, strict
                         burst order with the port marked urgent; data by the model; figure: the
                         urgent read's AR to first R beat
test_port_reset_urgent   port reset while an urgent read of more lines than the ROB line cap
                         overtakes a 4 KB (2 KB) non-urgent read of the port (RREADY held, the
                         cap stopping the grants; or R flowing, the reset at the urgent read's
                         second grant), other ports random: required state (urgent read partly
                         granted, both reads with lines left); no response of the port for
                         either; every line of both granted, all before any read taken after the
                         reset; next AR taken within the reads' time without a reset + 200
                         cycles; a non-urgent and an urgent read afterwards; drained read grants
                         matched per ID (the grant monitor's drain; the test's own per-ID
                         matching, kept, now changes nothing)
test_core_reset_alone    core_rst_n and apb_presetn low with every ARESETn high, twice: posted
                         writes still in the write buffer (required), no transaction outstanding;
                         requests presented during the reset (VALID held); no READY or VALID at
                         the ports during the reset, no BVALID/RVALID before STATUS.init_done;
                         the requests then answered, a posted line reads as initial DRAM data;
                         PORT_RD_OUT reads taken at once with RREADY low; random traffic after
test_core_port_reset     core_rst_n, apb_presetn and every ARESETn under traffic (transactions
                         outstanding, required; RREADY of every other port low), four rounds:
                         the core or the ports first and the other 8 to 24 port clocks later,
                         the port resets released before or after the core reset; no READY or
                         VALID at the ports from 6 port clocks after the first reset until the
                         last release, no response for a transaction issued before, none before
                         STATUS.init_done; requests presented after the release answered (a
                         line written before reads as initial DRAM data); PORT_RD_OUT reads
                         taken at once with RREADY low; random traffic after
test_system_reset        core_rst_n, apb_presetn and every ARESETn low together just after a core
                         clock edge, 20 APB cycles, released in a random order, four rounds
                         under traffic (transactions open, required): every Q-channel in
                         Q_RUN; the controller's in Q_STOPPED (its QREQn raised inside the
                         reset); port 0's in Q_STOPPED; port 0's in Q_DENIED (a write burst
                         half accepted), port 0's QREQn low over the release in the last two;
                         QACCEPTn and QDENY of every channel low from the third core edge of
                         the reset (the test at every edge, and ``fl_qch_chk``), the checkers
                         never off; Q_STOPPED after the release while QREQn is low, QACCEPTn
                         high after it rises; no QDENY; re-initialization and random traffic
                         with the model's data
test_port_reset_quiesce  CTRL.cg_en; per port: ARESETn pulsed in a controller Q_STOPPED (stays
                         stopped, every rank in self-refresh, no AR/AW taken, QACTIVE for the
                         presented requests, answered after the wake); ARESETn pulsed in the
                         port's own Q_STOPPED (QACTIVE of the port high from 12 cycles after
                         ARESETn falls until the wake, nothing taken, answered after the wake;
                         the other ports random); controller quiesce requested during a port
                         reset with reads and writes open (accepted, never denied, every rank in
                         self-refresh and every posted write in DRAM at QACCEPTn low)
test_rready_hold_lp      port 0's RREADY low with PORT_RD_OUT four-line reads open, CTRL.sr_en
                         (sr_idle 100), tREFI 1600 nCK: every rank enters self-refresh; port 0's
                         and the controller's quiesce denied (QDENY, QACCEPTn high) and QDENY
                         falls after QREQn; row-hit traffic of the other ports wakes the ranks and
                         a REF with a refresh owed is paid while R is held; then R released, data
                         checked, the controller quiesce accepted, traffic
test_qch_rmw             whole lines put in DRAM by a quiesce, then partial writes across two ECC
                         words of each line and, on every other line, a second partial write from
                         another port to other bytes of those words; the controller's QREQn
                         falls at the last B with partial lines not yet written (required):
                         accepted, never denied; a fill RD of every partial line before its WR;
                         at QACCEPTn low every rank in self-refresh and every line merged in
                         DRAM; read back after the wake. Then one partial line as the drain's
                         last work: QREQn falls 0 to 39 core cycles after its AW (40 steps), so
                         that the drain ends before, during and after its fill RD and WR; the
                         same checks at each step. Throughout: no WR and no write data at the
                         device model while QACCEPTn is low; fl_power_drain_chk bound
test_qch_maint           register reset values (CTRL.cg_en 0), CTRL.scrub_en, no AXI traffic;
                         with CTRL.cg_en 1, then 0: SCRUB.interval 30 (about the drain time), 32,
                         100, 600 (and 103 at camera-soc), the controller's QREQn falling before a
                         scrub read is due, at its ACT and just after its RD: accepted within
                         PWR0.q_timeout, never denied; from QACCEPTn low until QREQn rises (five
                         intervals, at least 400 cycles) only deselect or NOP on every phase of
                         the DFI command pins, CKE low, every rank in self-refresh (device model),
                         QACCEPTn low; after the wake scrub reads again. A one-bit flip put into
                         the line of the scrub read in flight at the request: nothing while
                         stopped, the line rewritten with the corrected word by the scrubber after
                         the wake (or in the drain), read back against the reference model. A
                         FREQ_CTRL change requested while stopped: FREQ_STAT.busy, nothing on the
                         DFI, no dfi_init_start until QREQn rises; then the change runs (one PHY
                         handshake after the wake, FREQ_STAT.active, dfi_frequency, freq_done,
                         each rank's last SRX followed by the list's MRS and a ZQCL)
test_scrub_pacing        no AXI traffic, CTRL.scrub_en and SCRUB.interval 16 at bring-up, timed at
                         the scrubber's read request (rd_req_valid/ready), line return and
                         synchronized reset: the first read offered 4,098 cycles after the core
                         reset ends (the reset interval in force; the reset ends at the second
                         core_clk edge after core_rst_n rises); at 100 and 300, 12 gaps each of
                         interval + 2 from grant to next offer (a gap lengthened by a round trip
                         longer than the interval allowed 1 to 4 cycles after the line returns, at
                         most a third); a new interval written after a grant: the next gap the old
                         interval + 2, the one after the new (100 to 300, 300 to 100); three
                         controller quiesces (CTRL.cg_en 0 and 1, the read done or in flight): no
                         read offered from the request until the hold falls, the first read
                         interval + 1 after it (window Q + interval .. Q + interval + 2, Q the
                         first cycle with QACCEPTn high: the documents do not pin the hold's fall
                         to one cycle); no write-back
test_state_soak          the states above mixed (also ``test_state_soak_b``, the suite's second
                         seed): random traffic on every port (reads, full and partial writes, a
                         region shared by all ports, several IDs, urgent reads) with a schedule
                         drawn from the seed of gaps (power-down and self-refresh by CTRL.pd_en and
                         sr_en; some followed by short wakes, self-refresh entered and left often),
                         controller and port quiesces under traffic (accepted or denied), port
                         resets (each once its port has a transaction open outside a gap; the
                         port's first write after its reset to a scratch line, so that the grant
                         monitor's write drain is unambiguous), RREADY or BREADY held 300
                         to 4000 cycles, row-hit windows (refresh to its limit, tREFI 1600 nCK,
                         extended until REF_STATUS's value, sampled every cycle, shows the limit),
                         the scrubber, and shadow timing
                         sets applied at self-refresh (a gap forced if none comes), each at a random
                         cycle and length, overlapping; some quiesces requested inside a
                         RREADY/BREADY hold (denials) or inside a row-hit window once refreshes are
                         owed; PWR0, PWR1, SCRUB, REF.postpone_max (1 to 4) and CTRL.cg_en drawn
                         from the seed. Checked: every port that no event holds completes a
                         transaction within 5000 cycles (cycle watchdog); an accepted quiesce holds
                         (QACCEPTn low, no QDENY, nothing completes, every rank in self-refresh for
                         the controller) and every request is answered within PWR0.q_timeout plus a
                         margin; a timing apply raises timing_applied with the device model switched
                         at the last rank's SRE and T_ACTIVE the new set; at the end every
                         transaction not lost by a port reset answered with the model's data, every
                         refresh deadline and extra REF after an exit kept (device model), the bound
                         checkers silent, and each state reached (SRE, PDE, REF_STATUS at the limit
                         in a row-hit window, every apply, a port reset with transactions open)
======================== ==========================================================================

Planted faults of ``test_qch_maint`` (copies, ``dv/run.py --replace``, doorbell-cam): the unit
clock never gated (``fl_power`` unit_clk_en held high): fails with CTRL.cg_en 1 (SRX in
Q_STOPPED, SCRUB.interval 30); a frequency change started in Q_STOPPED (``fl_power_freq``
without its wait for the controller channel): the bound ``fl_sched_chk`` stops the run
first (a command picked while its rank is blocked); with that stop ignored
(``+verilator+error+limit``, a diagnostic run) the test fails in the change requested while
stopped (dfi_init_start and the PHY handshake in Q_STOPPED, then an SRX); no write-back of a corrected scrub line
(``fl_scrub``): fails in the corrected-error case (the line not rewritten after the wake). The
scrubber reading on in Q_STOPPED with CTRL.cg_en 0 is the failure of the unmended design.

Planted faults of ``test_scrub_pacing`` (copies of ``fl_scrub``, ``dv/run.py --replace``; the first
and the third at both configurations, the others at doorbell-cam): the timer reloaded with
SCRUB.interval - 1 fails the first read after the reset (4,097 cycles); the same only at a grant
fails the gaps at 100 (101); no reload under the hold fails the first read after the reset (offered
once CTRL.scrub_en is set); no reload under the hold after the first grant fails the first quiesce
(a read offered the cycle after QACCEPTn rises); a written interval loaded at once fails the first
read after the reset (the bring-up write), and loaded at once only after the first grant fails the
change 100 to 300 (gap 318, expected 102).

Cases of a self-refresh exit followed at once by an entry decision or a quiesce (JESD79-4
"Self-Refresh Operation"; refresh unit page, rules 2 to 4 and 9; power manager unit page,
"Q-channel" and "Rank low-power states"; AXI port unit page, "Stop and idle"). Both
configurations, bound checkers on, no traffic during the cases.

======================== ==========================================================================
Test                     Feature
======================== ==========================================================================
test_srx_sre_race        CTRL.sr_en; 103 iterations, k from -10 to 92: a controller quiesce with
                         PWR1.sr_idle = 560 + k and CTRL.sw_sr_req written while stopped, QREQn
                         rising at a fixed APB clock phase (the wake restarts the idle count, the
                         ranks leave self-refresh and go back by sw_sr_req after their extra REF
                         and ZQCS), sw_sr_req cleared 560 cycles after QREQn rose: the ranks
                         leave self-refresh while the count runs on, so for one k the count
                         reaches sr_idle in a rank's first active cycle after its SRX (range
                         from the measured SRX delay and wake, required inside the sweep with 60
                         values above it, and the sweep starting where the ranks stay in
                         self-refresh). Checked: no SRE of a rank without a REF since its SRX
                         (device model and the test's own pass over the command record), every
                         exit back in self-refresh within the maintenance (tXS, two tRFC, tZQCS
                         and 60 cycles; figure srx_sre_at_once). A quiesce's wake cannot race
                         the count: its wake demand restarts the count through the first active
                         cycle (a diagnostic sweep of sr_idle 1 to 132 over the wake alone
                         passed on the RTL before the first-cycle rule)
test_quiesce_zq_owed     REF.postpone_max 8, tREFI 1600 nCK, FIXED-read row hits on every port
                         until REF_STATUS shows 3 owed for every rank; quiesce 1 at the last
                         response (2 to 6 owed carried in, required), PWR0.q_timeout then 400;
                         exit 1 and quiesce 2 requested 16 cycles after QACCEPTn rises (within
                         tXS: the extra REF and the exit's ZQCS not yet issued). Accepted, no
                         QDENY, within tXS + tRP + tRFC + tZQCS + the entry and the DFI
                         low-power handshake + 24 (369 cycles, 371 with two ranks; three tRFC
                         420); one REF and one ZQCS per rank between the SRX and the SRE;
                         REF_STATUS in quiesce 2 the count of quiesce 1 or one more; after exit 2
                         the owed refreshes paid back to back (REF_STATUS at most 1 after the
                         idle tail, a REF per owed one and the extra one), device model
                         deadlines (figures quiesce2_accept_cycles, quiesce2_bound)
test_sre_at_limit        tREFI 3200 nCK, REF.postpone_max 1, 2 and 8 (written in self-refresh);
                         entries placed k cycles from an interval expiry of the target rank, by
                         the test's own count from the command record (one refresh per tREFI
                         awake, rank 1 half an interval in, the extra REF after an exit not
                         paying unless at the limit; epoch from the first REF after
                         initialization): PWR1.sr_idle after a quiesce's wake and QREQn falling
                         in a chosen cycle (P 1, k -12 to 12, one a round), an automatic entry
                         right after a wake's 1 to 100 row-hit reads with P - 1 owed carried in
                         (every P, k -8 to 40 in steps of 4: the entry waits tZQCS), a quiesce
                         16 cycles after each exit (every P, the entry waits tRFC). Checked at
                         every SRE: owed below P; REF_STATUS in self-refresh below P and equal
                         to the count; device model deadlines
test_qch_rerequest       no traffic; a controller quiesce, then for every gap g from 0 to 23 core
                         cycles: QREQn rises and falls again g cycles after QACCEPTn is high
                         (port_stop low for a few cycles only): accepted within PWR0.q_timeout
                         (1,000), no QDENY, every rank in self-refresh; after a denial a quiesce
                         from a settled Q_RUN first
======================== ==========================================================================

Planted faults of these cases (copies, ``dv/run.py --replace``, doorbell-cam): ``fl_power_rank``
with the first-cycle rule after an SRX kept only for a forced entry (software request,
quiesce, frequency change), so an automatic entry by sr_idle may go in that cycle: fails
``test_srx_sre_race`` at k 5 (sr_idle 565: an SRE 144 cycles after the SRX with no REF, device
model; with the device model's stop on a violation turned off, a diagnostic run, k 5 to 12 fail,
the race window, each also reported by the test's own pass over the command record; at
camera-soc k 4 to 11 for rank 0 and 4 to 12 for rank 1), while
test_sr_refresh_debt, test_power, test_perf_wake and test_qch_autosr pass on it;
``fl_refresh`` whose ZQCS after an exit waits until no refresh is owed (the idle-slot REFs,
requested while no entry is, then go first and the ZQCS holds the entry): fails
``test_quiesce_zq_owed`` (QDENY 405 cycles after QREQn fell, two REFs and no ZQCS by then),
while test_rready_hold_lp, test_sr_refresh_debt, test_qch_autosr and test_qchannel pass on it.
The RTL before the first-cycle rule and the ZQCS order (``fl_power_rank``, ``fl_sched_maint``)
fails both: ``test_srx_sre_race`` at k 5 (doorbell-cam) and 4 (camera-soc), the same device
model message; ``test_quiesce_zq_owed`` with QDENY at 405 cycles and REFs at 145 and 286 cycles
after the SRX, no ZQCS. ``test_qch_rerequest`` fails on the RTL before the port's re-arming
under a new stop (``fl_axi_port`` stop_armed set also when the old acknowledge falls after
port_stop has risen again): gap 0 denied at PWR0.q_timeout with nothing outstanding, at both
configurations; it passes since.

``test_sre_at_limit`` failed at both configurations on the RTL before ``fl_refresh``'s
look-ahead (sre_block also for one refresh less than the limit owed with an expiry within five
cycles) and ``fl_power_rank``'s withdrawal (an SRE not yet picked is not shown from the cycle
after sre_block rises, and withdrawn then): entries with REF.postpone_max owed (REF_STATUS P in
self-refresh, equal to the test's count). doorbell-cam: 32 such SREs, 1 to 3 cycles after an expiry in the idle cases, 3 to 32 in the
tZQCS wait after a wake's reads, 16 and 17 in the tRFC wait of a quiesce after an exit.
camera-soc: 45, the same and rank 1's SREs 3 to 72 cycles after an expiry in the tRFC wait and
one 71 cycles after it in an idle case (not traced). It passes at both configurations now.
Planted on a first form of the mend (a look-ahead from the next timer value, two cycles) (copies,
``dv/run.py --replace``, doorbell-cam): ``fl_refresh`` sre_block without the refresh at the
limit fails it (63 SREs at the limit, the first an auto-idle entry 4 cycles after an expiry
with 1 owed at REF.postpone_max 1); the look-ahead taken out fails it with 4 (1 and 2 cycles
after an expiry); the withdrawal taken out with 25 (3 to 28 cycles in the tZQCS waits, 16 and
17 in the tRFC waits, 1 in an idle case).

Cases of the clock-gate enables of the register file and the power manager (register file unit
page and power manager page, "Clock gating"): each case depends on a term of a gate enable that
no other test needs. Both configurations, bound checkers on, cycle and progress watchdogs.

======================== ==========================================================================
Test                     Feature
======================== ==========================================================================
test_map_apply_next      CTRL.map_apply written as the APB access right after the last shadow
                         write, refresh and ZQ off, write watermarks 1/0 (idle controller): one
                         shadow register made illegal (fields overlapping in MAP0, XOR bits
                         outside the row field in MAP1_SH, MAP_LIMIT not 4 KiB granular, row
                         width 0 in MAP2, column width 3 in MAP2_SH) refused (IRQ_RAW.map_err,
                         STATUS.map_err, active set unchanged), the legal value written back
                         and applied next taken; two legal maps completed by their last write
                         from an illegal set in between, applied next: taken, active registers,
                         lines at the DRAM location of the address map model, read back. The
                         legality rule is the register map's, written in the test
test_freq_apply_list     three lists told apart (FSP_SEQ0: MR2, MR4; FSP_SEQ1: MR6; APPLY_SEQ:
                         MR1, MR2, WAIT), both timing sets the same: change 0 -> 1 (per rank after
                         SRX the FSP_SEQ1 MRS then ZQCL); a self-refresh exit with nothing applied
                         (no MRS or ZQCL until the next SRE); CTRL.timing_apply in self-refresh
                         with set 1 active (after SRX exactly the APPLY_SEQ MRS, then neither MRS
                         nor ZQCL); change 1 -> 0 (FSP_SEQ0 then ZQCL); the apply again with set 0
                         active; random traffic between the steps
test_idle_saturate       CTRL.pd_en and sr_en, pd_idle 600, sr_idle 2400: PDE and SRE of each rank
                         pd_idle and sr_idle after its last column command (bounds -8 .. +1200);
                         then 2^24 + 4096 idle cycles in self-refresh (every 24-bit idle counter
                         saturated; ports quiesced by their Q-channels and their clocks stopped,
                         core clock from cocotb's GPI clock; no SRX meanwhile); traffic again and
                         the same PDE and SRE bounds (the counters restarted). About half an
                         hour of simulation at doorbell-cam (figures idle_sat_*)
======================== ==========================================================================

Measurements
~~~~~~~~~~~~

- Latency: measured where the architecture document ("Data path of a read") defines the
  statement of work's "excluding the clock crossing": from the core cycle the AR word leaves the
  port's AR asynchronous FIFO to the core cycle the first R beat enters the R FIFO (internal
  handshakes of ``fl_axi_port_rd``, made visible by ``fl_ddrc_tb.vlt``), ten samples on
  different ports and banks; the figure from the AXI AR handshake to the first R handshake
  (crossings included) is printed beside it. Refresh and ZQ calibration are off in this test,
  and the device model must see every sample as a lone row-hit RD (none is discarded). Target
  at the reset timing set: 14 + ceil((18 + 8) / 4) = 21 cycles.
- Forward-hit latency (test_wbuf_perf): the same measurement points; bound 4 (read budget to
  the read-queue entry) + 1 (forward accepted) + 2 (doc/units/wbuf.rst, "Latency") + 2 (ROB,
  R FIFO) + 3 (the budget's spare cycles) = 12 cycles, independent of the DRAM latency.
- Utilization: phases with ``dfi_rddata_valid`` over all phases in an 8000-cycle window after
  a 1500-cycle warm-up, at the reset tREFI (two or three refreshes per rank in the window).
- Urgent latency with fine-granularity refresh (test_perf_urgent_fgr): as test_perf_urgent,
  AR handshake to RLAST handshake at the display port's pins; a read counts as open across a
  refresh when its AR comes before the end of the REF (REF + tRFC2 or tRFC4) and its RLAST
  after the REF. A REF-timed read's delay is from the DRAM clock of its REF at the device model
  to its AR handshake (printed per read, with its latency).
- DMA copy (test_perf_dma): from the first AR to the last B of the copy (posted writes still in
  the write buffer then are not counted); data-bus utilization is read-data plus write-data
  phases over four phases per cycle; the command-log figures count RD and WR of the device
  model in the same window, a column command needing an ACT being the first to its bank after
  the ACT.

Cover points
------------

Collected per test into ``coverage.json`` (test folder) and merged by the runner into
``build/sim/coverage.json``.

=========================== =====================================================================
Cover point                 Bins
=========================== =====================================================================
fl.axi.shape                {R, W} x {FIXED, INCR, WRAP}
fl.axi.len                  {R, W} x {1, 2, 3-4, 5-8, 9-16, 17-64, 65-256}
fl.axi.size                 {R, W} x {0..4}
fl.axi.align                {R, W} x {aligned, unaligned, multi_line}
fl.axi.strobe               full, partial, sparse, zero_beat
fl.axi.resp                 R.OKAY, R.SLVERR, R.DECERR, W.OKAY, W.DECERR
fl.axi.id_overlap           a burst issued while its ID is outstanding on its port (R, W)
fl.dram.cmd                 ACT RD WR PRE PREA REF MRS ZQCS ZQCL SRE SRX PDE PDX
fl.dram.row                 hit, first_after_act, miss, conflict
fl.dram.col_phase/row_phase phases 0..3
fl.dram.turn                RD->WR, WR->RD, rank switch (RD, WR), RDA, WRA
fl.refresh.postponed        postponed refreshes at each REF, 0..8
fl.event                    races (below), ecc_ce, ecc_ue, ecc_poison, reset_under_traffic,
                            phyupd, ctrlupd, refresh_at_limit,
                            refresh_at_limit_row_hits_pending, self_refresh, power_down
=========================== =====================================================================

Races of the statement of work
------------------------------

Each race test requires the race to happen and, since the strict check, a hit whose data was
checked by grant order (the race monitor's strict hits: a read that the race concerns had its
bytes compared with the one value grant order gives, not only with the per-byte bounds). The
test writes ``race_<name>_hits`` and ``race_<name>_strict`` to its figures and fails with
"race <name>: N hits, none checked by grant order" otherwise.

=============================================================== ================================
Race                                                            Where, strict-hit counter
=============================================================== ================================
a read that hits a write as that write drains to DRAM           test_race_drain:
                                                                rd_during_drain (the read
                                                                itself), also test_random;
                                                                test_race_drain_lat: per offset
                                                                from the WR (write-latency
                                                                section below)
the refresh postponement limit reached while row hits pending   test_race_refresh:
                                                                refresh_at_limit_row_hits_pending
                                                                (a read waiting for the closed
                                                                row), test_refresh_postpone8
                                                                (limit 8), test_refresh (cover)
quiesce requested with a burst half accepted, or with the       test_race_quiesce:
write buffer non-empty                                          quiesce_half_burst and
                                                                quiesce_wbuf_nonempty (a read
                                                                of the burst's or the posted
                                                                lines after the request),
                                                                test_qchannel
a partial-write read-modify-write racing a second write to the  test_race_rmw: rmw_second_write
same line                                                       (a read of the line after the
                                                                second write), test_random
an arbiter table switch during a read/write turnaround          test_race_table:
                                                                table_switch_at_turnaround (a
                                                                read in flight within 8 cycles
                                                                of the switch), test_random
=============================================================== ================================

Write latency range and the drain window
----------------------------------------

The DFI write path is checked by the PHY model and the DDR4 device model (``dv/model``): the
device model expects dfi_wrdata_en on clocks T + tphy_wrlat .. T + tphy_wrlat + 3 of a WR at
DRAM clock T, and the PHY model takes the data and mask of each enable tphy_wrdata clocks
later (DFI specification, "Write Data Interface": tphy_wrlat from the write command to
dfi_wrdata_en, tphy_wrdata from dfi_wrdata_en to dfi_wrdata; at the 1:4 ratio both count DFI
PHY clocks, one per DRAM clock). Data on another clock lands in other beats of the burst or in
none, so the read-back differs (reference model); an enable on another clock is flagged by the
device model and ``fl_dfi_chk``. The model was read against those definitions and not changed;
``test_model_ddr4.py::test_tphy_wrdata_delay`` covers the delay line on its own.

test_wrlat_sweep runs traffic under six timing sets (reset set, 8 + 0, 8 + 7, 13 + 3, 24 + 7
and 24 + 7 with CWL 20), each applied in self-refresh with the device model and the DFI checker
switched at the same SRE. A line placed one core cycle early stays in the DFI data registers
until the next line, so it is written correctly when the next WR is far away: every set must
have WRs one core cycle apart (``wrlat_set<k>_wr_pairs``; doorbell-cam 18 to 27 per set,
camera-soc 23 to 34).

test_race_drain_lat times the drain race from the WR on the DFI at the largest write latency
(24 + 7). Offset k of a grant from its line's WR on the DFI: the piece meets the write buffer
(stage M, architecture document, "Idle row-hit read" budget) k + 2 cycles after the WR's drain
request, so offsets -2 .. 8 cover the drain request cycle and the 10 cycles after it (the
window between a WR and the read of its line grows to up to 8 cycles when the line is read
just in time for the write latency). Per offset the test counts second writes whose line was
then read strictly before its next write, and strict reads, and requires each above zero.
Counts of one run on the RTL of commit c7a0bcd (checked second writes / all, strict reads /
all), doorbell-cam: offset -2 5/14, 10/10; 0 7/10, 23/23; 4 15/21, 11/11; 8 7/10, 13/13
(every offset between: at least 3 checked writes and 7 strict reads); camera-soc: -2 11/19,
12/12; 0 11/16, 21/21; 4 11/19, 19/19; 8 6/17, 14/14 (every offset: at least 6 checked writes
and 11 strict reads). Both tests pass in both configurations on that RTL (``dv/run.py -c
doorbell_cam camera_soc -t test_wrlat_sweep,test_race_drain_lat``, at a machine load of 30 to
40): doorbell-cam 7,569 and 10,009 simulated core cycles, camera-soc 6,965 and 6,325; wall
time at that load 37 s and 68 s (doorbell-cam, test_race_drain 9 s in the same run), 159 s and
173 s (camera-soc, the two side by side; test_race_drain 15 s for its 2,334 cycles in the same
hour). The figure of about 60 s per test was not checked on an unloaded machine.

Planted faults, each in a copy applied by ``dv/run.py -c doorbell_cam -t
test_wrlat_sweep,test_race_drain_lat,test_race_drain --replace <copy>`` (one build each, RTL
of commit c7a0bcd; test_race_drain shown for comparison):

==================================== ===================== ===================== ================
Fault                                test_wrlat_sweep      test_race_drain_lat   test_race_drain
==================================== ===================== ===================== ================
data one clock late (``data_offset`` fails: device model,  fails: device model,  fails: strict
+ 1)                                 partial mask with ECC partial mask with ECC check
data one clock early (- 1)           fails: strict check   fails: strict check   fails: strict
                                                                                 check
line placed one core cycle late      fails: device model,  fails: device model,  fails: strict
(+ 4)                                partial mask with ECC partial mask with ECC check
line placed one core cycle early     fails: strict check   fails: strict check   fails: strict
(- 4)                                                                            check
tphy_wrdata ignored (``data_offset`` fails: strict check   fails: strict check   passes
= ``en_offset``)                     (set 8 + 7)
data one clock late only when        fails: strict check   fails: device model,  passes
tphy_wrdata > 0                      (set 8 + 7)           partial mask with ECC
line FIFO one line short             passes; camera-soc:   passes; camera-soc:   passes (also
(``WQ_DEPTH`` 5)                     fails: fl_fifo_sync_  fails: fl_fifo_sync_  at camera-soc)
                                     chk a_s_data_stable   chk a_s_data_stable
                                     (push into the full   (push into the full
                                     line FIFO)            line FIFO)
drain request (buffer read, line     fails: strict check   fails: fl_ddrc_bind   passes
closed) one cycle after the WR, the  (set 8 + 0: the       a_wr_not_fill (the
encoder pipeline following           direct line is late)  earlier version
                                                           passed)
drain request two cycles after the   fails: device model,  fails: fl_ddrc_bind   fails: strict
WR, the pipeline following           partial mask with ECC a_wr_not_fill (a WR   check
                                                           of an entry whose
                                                           fill is wanted)
merge into a line in the cycle of    passes                passes                passes
its drain request (``drain_vec``
left out of ``closed_vec``)
merge into a line in the cycle after fails: strict check   fails: strict check   passes
its drain request (``drained_reg``                         (read-back of a trial
seen one cycle late)                                       line)
merge into any drained line          fails: strict check   fails: strict check   fails: strict
(``drained_reg`` and ``drain_vec``                                               check
left out)
==================================== ===================== ===================== ================

The new tests add what test_race_drain does not see: tphy_wrdata above 0 (rows 5 and 6), a line
closed one cycle after its WR (row 8: at the largest latency the bound checker finds the WR of
an entry whose fill a read has just asked for, the hazard the DFI datapath page names under
"When the buffer is read") and a merge one cycle after the drain request (row 11). The faults of
rows 2 to 4 were run with an earlier version of both tests (test_race_drain_lat with random
traffic only, no trials; test_wrlat_sweep with the same sets and traffic); the others with the
versions in the suite. The merge in the cycle of the drain request survives every test: the
drain's strobes are taken one cycle after the request and its data with the pool bypass one
cycle after the RAM read (write buffer unit page, "Data path and hazards"), so a merge in the
request cycle is in the line that the WR writes; it was not proved equivalent. The line FIFO one
line short needs more than five WRs in consecutive cycles at the largest latency with the data
phase past phase 0 of its cycle: doorbell-cam's reset watermarks (6 / 2) and two bank groups
give at most four. At camera-soc (watermarks 24 / 8, four bank groups) the same copy fails both
new tests on the line FIFO's bound checker (``dv/run.py -c camera_soc ... --replace``, one
build); test_race_drain passes there too.

Not covered yet
---------------

- The urgent display-read latency target (160 cycles) and the adaptive-versus-in-order
  utilization target (8 %) are measured by the performance tests (``test_perf_*``), not by
  this list.
- The training pattern's value is not checked (no document defines it); the test checks that
  what the device returns decides train_pass.
- The scrubber's walk order and interval are not measured; the test only requires the rewrite
  within a few passes over 128 lines.
- The ordering check is on data: a same-line RD and WR reordered at the DFI is found when a
  read returns other data than grant order gives, not by the DFI order itself (a reorder of
  two writes of equal data, or a read whose old and new data agree, passes).
- test_rready_hold runs with the reset values of ROB_CAP0/1 and URGENT_RSV (the registers are
  not in the register file yet).
- A core reset without the port resets while transactions are outstanding is not tested: the
  integration guide ("Per-port reset") makes those transactions lost, which AMBA AXI4 does not
  allow while ARESETn is high, and the bound AXI4 and Q-channel checkers count them as
  outstanding for ever, so such a test fails at the checkers whatever the design does.
  test_core_reset_alone resets the core with no transaction outstanding and test_core_port_reset
  resets it with the ports (whose resets reset the port-domain counts as well), so the reset of
  the port-domain outstanding counts by the core reset alone is not checked (planted faults of
  the state tests, below: a copy without the core reset's port hold but with READY held low by
  port_stop passes both).
- test_rready_hold_lp requires a REF paid with a refresh owed while R is held, not one at the
  postponement limit: camera-soc reaches 2 owed of its limit 3; at doorbell-cam the one REF
  owed after the wake is at the limit of 1.

Status
------

Runs of the checks above (strict check, grant monitor, DFI checker on the pins, AXI burst and
reset rules, ECC lane check on, new tests) on the RTL of 2026-12-19 07:40 (commit 56b78ac) on a
shared 8-core machine at a load of 30 to 57:

- doorbell-cam, the whole list (``dv/run.py -c doorbell-cam -j 1``): model unit tests 25
  passed; ``32 passed, 0 failed``, 2 known failures (test_port_reset, test_rready_hold, each
  with its expected message).
- camera-soc, every test of the list in two runs (21 and 16 tests): all pass but the known
  failures (test_bandwidth, test_mut_lowpower, test_port_reset, test_rready_hold, each with its
  expected message) and test_perf_urgent, whose display stream sent a 256-byte read across a
  4 KB boundary (fl_axi_chk m_ar_burst_rules at 0x20000f80); the stream now shortens such a
  read to 64 bytes, and the test fails with its expected message: worst urgent latency 242.4
  cycles (ARURGENT sideband) and 200.0 (port marked urgent) on this RTL. The earlier figures
  (176.8, 145.6) were measured with the crossing reads on earlier RTL; the two were not
  compared on one RTL.
- After the last checker change (rank low-power state tracked from reset) nine tests were run
  again in each configuration (test_smoke, test_reset_traffic, test_qchannel,
  test_race_quiesce, test_power, test_timing_apply, test_mut_lowpower, test_perf_wake, and
  test_mut_quiesce_cg or test_perf_urgent): all as above.
- Race hits and strict hits (doorbell-cam / camera-soc): rd_during_drain 50/50 and 120/120;
  refresh_at_limit_row_hits_pending 5/5 and 5/5; quiesce_half_burst 2/2 and 2/2,
  quiesce_wbuf_nonempty 1/1 and 1/1; rmw_second_write 84/84 and 343/343;
  table_switch_at_turnaround 11/11 and 5/5. Before the strict check, 1 of 50 drain-race hits
  at doorbell-cam had a single legal value.
- test_random at camera-soc: 12497 core cycles (4.0 tREFI), 4 REF postponed, 1 cycle without a
  free ROB entry, 417 without a write-buffer credit, 115.6 s of wall time at load 38.
- test_ecc_sweep: 39 single and 60 double flips (doorbell-cam), 72 and 100 (camera-soc);
  ECC_CE_CNT and ECC_UE_CNT equal to them; every ECC_SYND equal to the model's syndrome.
- Write buffer unit testbench on pyuvm (``dv/units/wbuf/run_wbuf.py``): 5 of 5 pass in each
  configuration, with the forward poison check (fwd_uerr exactly on the words from an
  uncorrectable fill not wholly overwritten; at least three poisoned forwards required in
  test_wbuf_rmw).
- ROB forward FIFO and rank block, on the RTL of commit c7a0bcd (``dv/run.py -c <config> -t
  test_fwd_fifo_full,test_rank_block --no-model-tests``, load 28 to 38): both pass in both
  configurations. test_fwd_fifo_full: the forward FIFO held 6 lines in 3 of its 42 rounds at
  doorbell-cam (write lead 4, delays 16 and 17; lead 8, delay 19) and in 25 at camera-soc;
  port 0's reads served from the buffer 184 of 252 (doorbell-cam) and 242 of 252 (camera-soc);
  wall time 18 s and 57 s. test_rank_block: 124 PDE (doorbell-cam), 84 and 95 per rank
  (camera-soc); 14 s and 118 s. Before the QoS of port 0's reads the camera-soc run reached 6
  lines in one round of 54 (port 0's pieces were granted among five streaming ports). With the
  two checkers bound, test_power, test_mut_lowpower, test_pd_cke_high, test_qch_autosr,
  test_sr_refresh_debt, test_race_drain, test_wbuf_perf and test_fill_wait pass at
  doorbell-cam, and test_power, test_mut_lowpower, test_qch_autosr, test_freq_smoke,
  test_perf_wake, test_race_drain, test_wbuf_perf and test_fill_wait at camera-soc. The
  planted 5-line FIFO with ``a_fwd_no_overrun`` taken out of a checker copy fails one cycle
  later on the FIFO's own ``fl_fifo_sync_chk`` ``a_s_valid_hold`` (doorbell-cam). The whole
  doorbell-cam list with both tests and checkers (``dv/run.py -c doorbell_cam -j 2
  --no-model-tests``): 85 passed, 0 failed, 1 known failure (test_perf_dma, with its expected
  message), 999 s; the camera-soc list was not run as a whole with these checkers.
- Clock-gate enable tests on the RTL of commit 179f324, doorbell-cam only
  (``dv/run.py -c doorbell_cam -t <test> -j 1 --no-model-tests``, load 7 to 10):
  test_map_apply_next and test_freq_apply_list pass (2.9 s and 10.8 s); test_idle_saturate
  passes in 1,886 s (PDE 603 and SRE 2,406 cycles after the last column command, before and
  after saturation; figures idle_sat_*). test_idle_saturate is in ``dv/run.py``'s LONG list,
  run by ``make test-long`` at doorbell-cam only (the idle counters are the same RTL in both
  configurations), not by ``make test`` or ``.ci/run``; it was not run at camera-soc.
  test_map_apply_next and test_freq_apply_list are in the suite; at camera-soc they were run
  once outside ``.ci/run`` (below the README's verification figures).

Planted faults (copies in build/, ``dv/run.py --replace``), each failing as intended:

=========================================== =================================== ==============
Fault                                       Failing check                       Test (config)
=========================================== =================================== ==============
fl_wrq: write-after-read dependency never   strict check: bytes differ from     test_race_drain,
recorded (``war_dep_next = 0``)             the last write granted before the   test_id_order
                                            read                                (doorbell-cam)
fl_regs: T_PHY_WRLAT reset 17 instead of 16 fl_dfi_chk s_wrdata_en_missing (and test_smoke
(the test programs nothing)                 the device model)                   (doorbell-cam)
fl_ddrc: BVALID and RVALID not masked by    fl_axi_chk reset rule: slave VALID  test_reset_traffic,
the raw ARESETn                             high during reset (at the first     test_port_reset
                                            reset, before assertions are armed) (doorbell-cam)
test_decerr as before (4 KB-crossing        fl_axi_chk m_aw_burst_rules         test_decerr
bursts)                                                                         (doorbell-cam)
burst generator as before (INCR lanes on    fl_axi_chk m_w_strb_lanes           test_bursts
narrow FIXED writes)                                                            (doorbell-cam)
a double-bit flip planted in                run.py: "not the expected failure", test_rready_hold
test_rready_hold (listed as a known         the run fails                       (doorbell-cam)
failure)
fl_dfi_cmd: CKE never rises on PDX/SRX      fl_dfi_chk s_cmd_cke_low; with that test_power
                                            assertion removed from a checker    (doorbell-cam)
                                            copy, s_lp_only_exit (and the
                                            device model)
fl_wbuf_data: forward answer one cycle      fl_wbuf_chk a_fwd_latency           test_race_drain,
early (``fwd_valid_reg <= fwd_go``)                                             test_wbuf_perf
                                                                                (doorbell-cam)
fl_wbuf_data: drain answer one cycle early  fl_wbuf_chk a_drain_latency         test_smoke
(``drain_rsp_valid_reg`` loaded                                                 (doorbell-cam)
from ``drain_req_valid``)
fl_wbuf_ctrl: ``line_end`` without          fl_wbuf_chk a_free_taken (a line    test_smoke
``valid_reg`` (a drained line offered free  freed again after its free)         (doorbell-cam)
again)
fl_wbuf_data: pool write not held by a      fl_wbuf_data_chk a_raw_write1       test_race_drain,
drain read of its line (drain term of                                           test_race_rmw,
``wr_block`` dropped)                                                           test_strobes
                                                                                (doorbell-cam)
fl_wbuf_data: pool write not held by a      fl_wbuf_data_chk a_raw_write0       test_race_rmw;
forward read of its line (forward term of   (test_race_rmw), a_raw_write1       test_strobes
``wr_block`` dropped)                       (test_strobes); test_race_drain     (doorbell-cam)
                                            passes
fl_rdq: entry 0 always offered as free      fl_rdq_chk a_alloc_free             test_smoke,
(free pick's ``req`` ``~busy_reg | 1``)                                         test_random
                                                                                (doorbell-cam)
fl_rdq: forward entries offered to the      fl_rdq_chk a_issue_held             test_race_drain
scheduler (``dram_valid = busy_reg``)       (test_wbuf_perf passes)             (doorbell-cam)
fl_rdq: forward request with the ROB index  fl_rdq_chk a_fwd_entry              test_race_drain
of the piece allocated now                  (test_wbuf_perf passes)             (doorbell-cam)
(``fwd_rob_reg <= in_rob_idx``)
fl_rdq: forward request before its line is  fl_rdq_chk a_fwd_line_ok            test_race_rmw,
ready (``ent_line_ok`` left out of          (test_race_drain, test_wbuf_perf,   test_strobes
``fwd_ready``)                              test_random pass)                   (doorbell-cam)
fl_wrq: write-after-write never recorded    fl_wrq_chk a_waw (a fill before the test_race_rmw
(``waw_set = 0``)                           older entry's WR; test_race_drain,  (doorbell-cam)
                                            test_random, test_strobes pass)
fl_bank: REF allowed to a rank in           fl_bank_lp_chk a_no_rank_cmd_lp at  test_power
power-down or self-refresh (``ref_ok``      the first power-down                (doorbell-cam,
without ``!in_lp``)                                                             camera-soc)
fl_bank: SRE allowed in power-down          fl_bank_lp_chk a_no_sre_in_pd at    test_power
(``sr_ok`` without ``!rk_in_pd_next``)      the first power-down                (doorbell-cam)
fl_arb_admit: cap one above the programmed  fl_arb_admit_chk a_cap_grant        test_rready_hold
value (``cap + 1``)                         (requester 0)                       (doorbell-cam)
fl_arb_admit: ROB reserve compare with      fl_arb_admit_chk a_rob_rsv          test_bursts
``>=``                                      (test_rready_hold, test_random      (doorbell-cam)
                                            pass)
fl_arb_admit: read-queue reserve left out   fl_arb_admit_chk a_rdq_rsv          test_rready_hold,
of the admission                                                                test_random,
                                                                                test_bursts
                                                                                (doorbell-cam)
test_qchannel copy: port 0's QREQn raised   fl_qch_chk m_req_rise               test_qchannel
20 cycles after the request, before QDENY                                       (doorbell-cam)
test_qchannel copy: port 0's QREQn lowered  fl_qch_chk m_req_fall               test_qchannel
again one cycle after its rise in Q_DENIED                                      (doorbell-cam)
fl_sched: the row command on the column     device model: RD to a closed bank   test_random
command's phase when both issue             (the DFI command unit dropped the   (doorbell-cam)
                                            ACT); test_smoke passes
fl_dfi_cmd: the row command's chip select   fl_dfi_chk s_row_col_phase (two     test_random
also low on the phase of a column command   chip selects low with a RD or WR;   (camera-soc)
of the same cycle                           test_smoke passes)
fl_regs: acc_wake without the answer cycle  illegal shadow sets applied as the  test_map_apply_next
(``reg_valid`` only, no ``rsp_valid_reg``)  next access taken, legal ones       (doorbell-cam)
                                            refused (stale map check)
fl_power_freq: gate enable without the      a timing apply in self-refresh      test_freq_apply_list
mode-register-list flag (``list_reg``)      after a change gets the FSP_SEQ     (doorbell-cam)
                                            list and a ZQCL, not APPLY_SEQ (a
                                            self-refresh exit alone runs no
                                            list, as without the fault)
fl_power_rank: idle counter gate enable     after 2^24 idle cycles and traffic: test_idle_saturate
without its restart condition (``rst ||     SRE 47 cycles after the last column (doorbell-cam)
idle_reg != IDLE_MAX``)                     command (sr_idle 2400), no PDE
                                            (steps before saturation pass)
fl_rob: forward FIFO sized for a one-cycle  fl_rob_rel_chk a_fwd_no_overrun     test_fwd_fifo_full
forward latency (``FWD_LAT = 1``: 5 lines,  (a forward at the full FIFO)        (doorbell-cam,
the credit threshold unchanged)                                                 camera-soc)
fl_wbuf_data: forwards accepted without the fl_wbuf_chk a_fwd_credit            test_fwd_fifo_full
ROB's credit (``fwd_req_ready`` without     (test_random passes)                (doorbell-cam)
``fwd_credit``)
fl_sched: the candidate stage's             fl_sched_chk a_no_cmd_blocked: an   test_rank_block
``rank_block`` input tied low (the pick's   ACT to rank 0 during a power-down   (doorbell-cam,
copy from it too: the scheduler ignores     entry (test_power,                  camera-soc)
the block)                                  test_mut_lowpower, test_pd_cke_high
                                            pass at doorbell-cam)
=========================================== =================================== ==============

The last three rows were applied on the RTL of commit c7a0bcd: one copy per configuration
with the planted ``fl_rob.v`` (``dv/run.py --replace``) and the scheduler faults behind
``$test$plusargs`` switches of copies of ``fl_sched.v``, ``fl_sched_rowpick.v`` and
``fl_sched_maint.v`` (one switch per run), and a doorbell-cam copy with the unchanged ROB and
the write-buffer fault behind a switch. With no switch on, test_rank_block passed on the first
copies (both configurations) and test_fwd_fifo_full on the second. The ROB fault fails 4.7 us
into the test at doorbell-cam and 5.9 us at camera-soc. A doorbell-cam copy with the planted ``fl_rob.v`` and ``a_fwd_no_overrun``
taken out of a checker copy shows what catches the overrun without it: see "Status". The rank
block is guarded twice in the scheduler: a queue command by the candidate stage's rank stop
(rank_block, or the registered rank hold that a requested power entry sets one cycle later) and
again in the pick (``fl_sched_colq``, ``fl_sched_rowpick``); a refresh or ZQCS by ``ref_go`` /
``zq_go`` in ``fl_sched_maint`` and again by the pick's ``m_pwr || !rank_block``. A fault that
removes one guard is hidden by the other: the pick's maintenance term always true, a refresh
started on a blocked rank (``ref_go`` without ``!rank_block``), and both together pass
test_rank_block at doorbell-cam (switches of the same copy). With the whole scheduler ignoring
the block, a read allocated in the cycle before the power manager's entry decision is offered
in the entry's first cycle, before the rank hold, and gets its ACT on the bus while the rank
waits for its PDE; inside power-down ``fl_bank``'s low-power flags keep every command away,
which is why test_power, test_mut_lowpower and test_pd_cke_high do not see the fault.

The three clock-gate enable faults (rows ``fl_regs: acc_wake`` to ``fl_power_rank``) were
applied by ``dv/run.py --replace``, one build each, at doorbell-cam on the RTL of commit
179f324; test_idle_saturate took 2,102 s there (2^24 idle cycles at about 8,000 cycles a second,
load 7 to 10). Only the fault each test was written for was run against it.

How the faults of the rows from ``fl_wbuf_data: forward answer`` on were applied: the first
five by ``dv/run.py --replace`` (one build each); the others in one copy of the tree in
build/, each behind its own ``$test$plusargs`` switch of that copy (one build per
configuration, one fault switched on per run; the copy's ``dv/run.py`` passes the switch); the
Q-channel faults in copies of the test with the unchanged build. The same copy with no switch
on passed test_power and test_race_rmw (doorbell-cam) and test_random (camera-soc).
After the last checker change of this list (``fl_wbuf_chk`` and ``fl_wbuf_data_chk`` checked
from the first reset on), on the RTL of commit 6d75c21: ``dv/run.py -c doorbell_cam -j 2
--no-model-tests`` passed 71 tests, 0 failed, 1 known failure (test_perf_dma, with its expected
message), 1368 s at a load of 30 to 50; at camera-soc test_smoke, test_race_drain,
test_race_rmw, test_wbuf_perf, test_random and test_strobes passed (the rest of the camera-soc
list was not run with that change).

s_row_col_phase sees a column and a row-slot command on one phase only as two chip selects
low (two ranks) or a CKE change on the column command's phase: the DFI command unit gives the
column command its phase and drops a row command named for the same phase. So the scheduler
fault of the table (row command on the column command's phase) shows as the dropped ACT
(device model, doorbell-cam), and the property fails on a fault of the DFI command unit that
puts the row command's chip select on the column phase (camera-soc, table).

The two faults that test_power at doorbell-cam did not catch: REF allowed to a rank in
power-down or self-refresh (``fl_bank``, ``ref_ok`` without ``!in_lp``) now fails
``fl_bank_lp_chk`` ``a_no_rank_cmd_lp`` (table). No REF reaches the bus because the scheduler
starts no refresh of a rank that the power manager blocks (``fl_sched_maint``: ``ref_go`` needs
``!rank_block``). The scheduler's rank_block input tied low (``fl_ddrc``) still passes
test_power in both configurations: the bank machines' flags keep every command from a rank in
power-down or self-refresh (``!in_lp``), which is the rule ``fl_bank_lp_chk`` checks; no bound
checker sees rank_block itself. Both faults together, with ``a_no_rank_cmd_lp`` switched off in
a checker copy: test_power passes at doorbell-cam, where a probe bound into ``fl_sched_maint``
in the copy saw the refresh request with the faulty REF flag in 24 cycles and the REF candidate
in 16 while rank 0 was in power-down or self-refresh at the bus, and no REF reached the bus:
in power-down the owed refresh also makes the power manager ask for PDX (maint_due), and the
row pick takes the power request before maintenance (``fl_sched_rowpick``), so the REF
follows the PDX. At camera-soc the same pair fails test_power: rank 1 gets a REF in power-down
(device model; ``fl_dfi_chk`` ``s_cmd_cke_low`` and ``s_lp_only_exit``).

Register walk in four simulations: one copy of ``fl_regs.v`` with four planted faults
(``dv/run.py --replace``, doorbell-cam) fails each of them on its own fault, with its rule's
message: a write to the RO register HW_CFG not refused (test_regmap_rdl), byte 0 of HIST not
written (test_regmap_rw), reads with PPROT 0x3 refused (test_regmap_pprot), the unmapped word
0xFFC served (test_regmap_unmap).

Bank machines' low-power state rule (``fl_bank_lp_chk``, bound into ``fl_bank`` by
``fl_ctrl_bind``): with each rank's power-down and self-refresh state kept from the command bus
alone, no bank of a rank in either state may report RD, WR, ACT or PRE, the rank no REF, MRS or
ZQ, and a rank in power-down no self-refresh entry (JESD79-4, Power-Down Mode, Self-Refresh
Operation). It exists for the faults above that the rest of the design hides: the power
manager's rank stop keeps the scheduler from issuing the command, so no DRAM-side check sees a
timing checker that allows it. Shown failing on the mutation table's m23 (``fl_bank_rank``, the
power-down flag held for the PDE cycle only; ``dv/mutants/run.py m23``, test_mut_pd_exit at
doorbell-cam: ``a_no_bank_cmd_lp`` at the first power-down). ``a_no_rank_cmd_lp`` and
``a_no_sre_in_pd`` fail on the two ``fl_bank`` faults of the table (test_power, doorbell-cam).

Q-channel checker on the pins (``fl_qch_chk``): planted faults in copies of ``fl_power_qch.v``
(``dv/run.py --replace``, doorbell-cam, test_qchannel and test_race_quiesce unless named), each
failing the property named: QACCEPTn falls without the drain done (``s_stopped_idle``); QDENY
with QACCEPTn low (``s_state_legal``, ``s_state_seq``); QDENY falls at the timeout with QREQn
low (``s_deny_fall``); QACTIVE tied low (``s_active_busy``); QACCEPTn rises in Q_STOPPED on
activity (``s_accept_rise``); a request taken with QREQn high when idle (``s_accept_fall``);
QDENY raised at the end of Q_EXIT (``s_deny_rise``); QACCEPTn low in reset, then Q_RUN with
QREQn low (``r_reset_exit``, test_qch_reset_rule, with the proof checkers left out of that
build); the output registers cleared from the second cycle of the synchronized reset only, so
QACCEPTn is still high at the fourth core edge of ``core_rst_n`` low (``r_reset_low``, at the
first system reset of test_system_reset; ``RESET_LATENCY`` 3). The controller rules fail on
faults in copies of the testbench's Q-channel driver in test_qchannel (``m_req_rise``,
``m_req_fall``; table). test_qch_reset_rule passes on the RTL of the table (doorbell-cam), also
with the plusarg ``+fl_qch_reset_rule``, which alone switches on ``fl_power_qch_chk``
``r_reset_low`` and ``r_reset_exit`` (``dv/run.py`` TEST_PLUSARGS gives it to
test_qch_reset_rule only; the pin checker's ``r_*`` rules are always on).

Queue and write-buffer checkers (``fl_queue_bind``): planted faults in copies (doorbell-cam,
test_smoke, test_race_drain, test_race_rmw, test_strobes): ``fl_wrq`` write-after-read
dependency never recorded (``fl_wrq_chk`` ``a_war``); ``fl_wbuf_pool`` a write always creating a
new entry (``a_one_entry_per_line``); ``fl_wbuf_data`` read-modify-write read in bank 0 without
waiting for a drain or forward read there (``a_bank0_one``); ``fl_rdq`` forward request register
reloaded without fwd_req_ready (``a_fwd_hold``); ``fl_wbuf_ctrl`` read check never forwarding
(``fl_wrq_chk`` ``a_raw``: a DRAM read allocated while a write to its line waits);
``fl_wbuf_ctrl`` line 0 always offered as free (``fl_wrq_chk`` ``a_alloc_free``, the write
queue's entry being the line); ``fl_wrq`` q_fill tied low (``fl_wbuf_chk`` ``a_wr_not_fill``);
and the faults of the table for the forward and drain latency, line-free and RAW pool-write
properties, ``fl_rdq_chk`` ``a_alloc_free``, ``a_issue_held``, ``a_fwd_entry``,
``a_fwd_line_ok`` and ``fl_wrq_chk`` ``a_waw``. ``fl_wbuf_chk`` ``a_fwd_credit`` fails in the
top-level testbench only in test_fwd_fifo_full (table), which makes the traffic described
next. Before that test: with fwd_req_ready independent of fwd_credit (``fl_wbuf_data``
copy) test_smoke, test_race_drain, test_wbuf_perf, test_random, test_fill_wait and test_bursts
pass at doorbell-cam, and test_random, test_race_drain, test_race_rmw, test_race_refresh,
test_perf_adaptive and test_bursts at camera-soc: the ROB's forward credit (its forward FIFO
holding at most FWD_DEPTH - FWD_LAT - 1 = 3 entries) never falls in them. It falls only with
four forwards waiting in that FIFO, which empties in every cycle without DRAM read data for the
ROB's RAM write port (or by the bypass to a requester): forwards must arrive while read data
comes back to back, a DRAM read stream on one port with forward hits on another; no top-level
test makes that traffic (test_wbuf_perf would need a phase of it: sequential row-hit reads on
one port while another port reads lines it has just written). The write buffer unit testbench
drives fwd_credit low at random: with ``fl_wbuf_chk`` and ``fl_wbuf_data_chk`` bound there in a
private copy of its bind file, the unchanged buffer passes its five tests at doorbell-cam, and
with the fault test_wbuf_forward, test_wbuf_hazard and test_wbuf_random fail ``a_fwd_credit``.
The unit testbench's bind file (``dv/units/wbuf/fl_wbuf_tb_bind.sv``) now binds these two
checkers (checked from the first reset on, as ``fl_wbuf_land_chk`` is): ``make test``'s unit
testbench run passes with them, 10 of 10 in both configurations (``dv/units/wbuf/run_wbuf.py
-j 2``).

Per-class round robin of ``fl_arb_pick`` (``dv/formal/fl_arb_pick``, tasks ``rr_n3``,
``rr_n7``, ``rr_cover_n3``; harness ``fl_arb_pick_rr_formal.sv``, the pick seen through its
ports): with qos_en, aging off and weights of 1, the grant is the first requester of the
highest AxQOS level present above the requester granted last in that level (wrapping), whatever
the grants of other levels and the urgent grants between; the reference keeps the last granted
requester of each of the 16 levels. The same property is ``r_class_rr`` in
``fl_arb_pick_chk`` (active only with ARB.age_limit 0: test_arb_qos_fair's last phase).

Proof of ``fl_skid`` (``dv/formal/fl_skid``, tasks ``prove_w4``, ``prove_w1``, ``cover_w4``;
harness ``fl_skid_formal.sv``, the properties of the common cells page): two arbitrary words
leave in order with their values, the held count is at most two and ``m_valid`` and ``s_ready``
are its decodes, and the output holds while stalled. No unit instantiates ``fl_skid``, so no
top-level test reaches it (known issues, README). Faults planted in copies, each failing both
prove tasks: the skid register loaded in every cycle but the one it should be (``a_word_a``),
the output loaded from the input instead of the skid register (``a_word_a``), the output not
loaded at a pop with the input waiting (``a_m_valid_held``), the output loaded from the skid
register without a pop (``a_m_data_stable``, ``a_s_ready_held``), and the output register also
written when the skid register takes a word (``a_m_data_stable``). The first is the mutation
table's row r01.

Proofs of ``fl_power_qch`` and ``fl_arb_admit`` (``dv/formal``): planted faults in copies, run
through the same harness, each failing its property: for ``fl_power_qch`` QACCEPTn falling
without done (``a_accept_done``), QDENY with QACCEPTn low (``a_accept_deny_excl``,
``a_quiesced``), QDENY falling at the timeout (``a_deny_fall``), QACCEPTn rising in Q_STOPPED
on activity (``a_accept_rise``), an unrequested accept (``a_accept_fall``), QDENY at the end of
Q_EXIT (``a_deny_rise``), stop low in Q_EXIT (``a_stopped``); for ``fl_arb_admit`` (each of
``prove_n2``, ``prove_doorbell``, ``prove_camera``) the cap compare one too high, a cap of 0
read as 2, the ROB reserve compare with ``>=``, the read-queue reserve left out of the
admission, the ROB reserve compare ignoring the grant, a read-queue release lost when both
come in one cycle, the read-queue compare off by one after one release, and adm_rd_urgent
without adm_rd_valid. In simulation, ``fl_power_qch_chk`` ``a_stopped`` fired on the reset fault
above. In simulation ``fl_arb_admit_chk`` ``a_cap_grant``, ``a_rob_rsv`` and ``a_rdq_rsv``
fail on the cap one too high, the ROB reserve compare with ``>=`` and the read-queue reserve
left out, in ``fl_arb_admit`` copies (table, doorbell-cam). ``a_cap`` (a requester holding more
than its cap) was not seen failing: the count rises only at a grant, so a requester goes above
its cap only by a grant at its cap, which fails ``a_cap_grant`` in that cycle and stops the
simulation before ``a_cap`` could fail in the next.

Earlier run of ``python dv/run.py --configs camera_soc doorbell_cam --build-root build/dv2`` on the RTL
of 2026-12-19 02:03 (commit 8bd5746 plus the working tree) on a shared 8-core machine at a
load of about 5 to 12: model unit tests 25 passed; builds 337 s (camera-soc) and 114 s
(doorbell-cam) in parallel; total 568 s; ``58 passed, 1 failed`` with 2 known failures not
counted. The one failure is test_mut_lowpower at camera-soc (a test of the mutation table,
owned there). Wall time per test in seconds:

=================== ========== ============ ================================================
Test                camera-soc doorbell-cam Result
=================== ========== ============ ================================================
test_smoke          40.8       5.5          pass
test_regs           92.8       6.5          pass
test_bursts         106.3      19.8         pass
test_strobes        83.6       9.5          pass
test_decerr         68.5       7.1          pass
test_id_order       50.4       6.0          pass
test_row_policy     112.2      9.9          pass
test_refresh        123.6      10.0         pass
test_random         92.7       12.5         pass
test_race_drain     63.7       5.2          pass
test_race_rmw       63.2       7.3          pass
test_reset_traffic  66.2       7.9          pass
test_ecc            40.7       5.3          pass
test_qchannel       27.2       4.6          pass
test_latency        22.7       4.3          pass
test_bandwidth      65.6       --           known failure (below)
test_race_refresh   22.4       6.3          pass
test_race_quiesce   12.1       4.5          pass
test_race_table     18.9       7.6          pass
test_power          44.8       15.3         pass
test_timing_apply   36.4       9.1          pass
test_scrub          30.1       12.4         pass
test_train          16.4       3.6          pass
test_ctrlupd        27.5       8.7          pass
test_mut_lowpower   10.2       7.7          camera-soc fails (mutation test, owned there)
test_mut_reset_idle 20.3       6.5          pass
test_mut_addr_map   25.3       6.4          pass
test_mut_quiesce_cg 15.0       5.0          pass
test_perf_seq       45.1       --           pass
test_perf_adaptive  55.8       --           pass
test_perf_urgent    49.9       --           known failure (performance tests)
test_perf_wake      18.6       3.9          pass
=================== ========== ============ ================================================

Also run, on the RTL of 00:58 and 01:38: the eight tests from test_race_refresh to test_ctrlupd
with ``--seed`` 1001, 1002 and 1003 in both configurations (test_qchannel too at 1001). All
passed except test_train (STATUS.train_done was a one-cycle pulse) and test_power (a due
refresh restarted the idle counter; the power request mux switched rank under a pending
request, so that rank 0 missed a refresh at camera-soc), the faults fixed in the RTL of 02:00.
On the RTL of 02:03 (same build as the table): the eight tests with ``--seed`` 1001 and 1002 in
both configurations, and test_power also with 201 and 1003, all passed, after test_power's
power-down STATUS check was made deterministic (it had relied on a rank being in power-down at
the gap's sampling point, which seeds 1001 and 1002 missed). A second full run of the same
command on the RTL of 02:29 (load about 15; builds 774 s and 229 s; total 1105 s, with
test_sched_policy added to the list): ``60 passed, 0 failed``, 3 known failures
(test_bandwidth, test_perf_urgent, test_mut_lowpower at camera-soc). Not run: ``--coverage``.

Known issues:

- test_port_reset (both configurations) fails before its first port reset: the read front end
  of port 0 offers pieces of an earlier FIXED read burst a second time, about 530 to 550 ns
  after their grant (doorbell-cam seed 281: ARID 3, lines 0x588e9 and 0x588ea, granted again,
  then fl_credit_chk a_take_legal fires in g_port[0].u_port.u_rd.u_out; camera-soc: ARID 0,
  line 0x2c45b of R 0xb116d0 FIXED 5 x 16 bytes). The grant monitor reports it first. Not
  analysed further (a probe of 300 FIXED reads alone on one port did not reproduce it). With
  ``--seed`` 1 and 2 at doorbell-cam the test reaches its first port reset and fails there:
  fl_fifo_async_chk a_m_reset_paired / a_s_reset_paired in g_port[0].u_port.u_wr.u_w_fifo
  (one-sided reset): the RTL does not support a port reset without the core reset yet (AXI
  port page: "The port and core resets must be asserted together").
- test_rready_hold (both configurations): port 0 with R held takes every ROB entry (16 of 16,
  64 of 64) against the reset cap of ROB_DEPTH/2: no per-requester ROB cap in the RTL yet.
- test_bandwidth: the four streams start 16 MiB apart, which the reset address map puts in one
  rank and the same four banks with different rows. In the 8000-cycle window the run shows
  5651 RD, 1447 ACT, 1381 PRE, 3 REF: about four reads per activation (ROB_DEPTH 64 leaves each
  stream about 16 lines in flight, four per bank), and four banks bound by tRC (18.5 cycles)
  give at most 4 x 4 / 18.5 = 0.86 before refresh. The stream placement is unchanged; the
  target is the statement of work's.
- Cover points not hit in the full run above (97 of 104 bins hit): fl.refresh.postponed 4..8
  (the highest limit programmed is 3, in test_race_refresh); fl.dram.col_phase 1 and 3 (the
  scheduler put every column command on phase 0 or 2 in these tests).

State tests (``test_urgent_same_id``, ``test_port_reset_urgent``, ``test_core_reset_alone``,
``test_port_reset_quiesce``, ``test_rready_hold_lp``, ``test_qch_rmw``) on the RTL of commit
6d75c21, each at its own seed (631, 641, 651, 661, 671, 681; ``dv/run.py -c <config> -t <test>
--seed <seed>``, one test per simulation), both configurations, on a shared 8-core machine at a
load of 35 to 53:

- doorbell-cam: five pass, test_port_reset_quiesce fails with its expected message (known
  failure); camera-soc: the same. With ``--seed 7`` in both configurations: the same.
- test_urgent_same_id: the long read had 27 to 64 (camera-soc) and 52 to 64 (doorbell-cam) of
  its 64 lines left to grant at the urgent AR of its ID; that read's AR to first R beat, worst
  per scenario (sideband, qos, port, walk): 280.0, 274.4, 273.6, 332.0 core cycles (camera-soc)
  and 404.0, 324.0, 291.2, 421.6 (doorbell-cam): it waits for the long read, as per-ID order
  requires.
- test_port_reset_urgent: at the reset 29 and 33 of the urgent read's 48 lines granted with R
  held (camera-soc; 5 of 24 at doorbell-cam), 2 with R flowing; the port took its next AR 509.6
  to 592.8 core cycles after ARESETn rose against bounds of 752.3 to 1016.4 (camera-soc), 529.6
  to 605.6 against 964.1 and 1067.2 (doorbell-cam). Without the per-ID drain matching in the test
  the grant monitor reports the drained urgent pieces as unexpected ("granted with no piece of
  that port and ID waiting").
- test_core_reset_alone: 9 and 18 of 36 (camera-soc), 6 of 12 (doorbell-cam) posted lines not
  yet in DRAM at the core reset.
- test_qch_rmw: 8 of 8 partial lines not yet written when QREQn fell, in every round.
- test_port_reset_quiesce: QACTIVE of a port reset in its own Q_STOPPED is low for the whole
  ARESETn low time (52 core cycles of an 80-port-cycle reset) and 7 cycles after it, in both
  configurations (then a known failure); high from then until the wake, with or without a
  request. Its other checks passed. The port's stop synchronizer was reset with the port
  reset, so its wake request fell with ARESETn; it is now reset by the core reset only
  (``fl_axi_port``), and the test passes at doorbell-cam (``dv/run.py -c doorbell_cam -t
  test_port_reset_quiesce,...``, with test_port_reset, test_port_reset_urgent,
  test_core_reset_alone, test_port_hold, test_reset_traffic, test_qchannel, test_qch_tied_low,
  test_mut_quiesce_cg all passing); camera-soc runs in the suite.

Planted faults of the state tests (copies, ``dv/run.py --replace``, doorbell-cam, the test's
seed):

- fl_axi_port_rd_split: the urgent walk takes an urgent AR of the main walk's ID (the ARID
  compare left out of the pop condition): test_urgent_same_id fails at the split checker's
  a_id_order; with that assertion also left out (a checker copy), at the grant monitor (a read
  of ID 1 granted ahead of the long read's next line).
- fl_axi_port_rd_split: the urgent walk closed whenever ar_allow is low (so by a port reset's
  flush): test_port_reset_urgent fails ("port took no AR within 964.1 core cycles after ARESETn
  rose", 6 of 24 urgent lines granted).
- fl_ddrc: the ports accept requests with CTRL.ctrl_en before init_ready: test_core_reset_alone
  fails ("responses before STATUS.init_done").
- fl_axi_port: the core reset not starting the port hold (``s_rst = s_axi_rst``, the port
  domain's state and the reset handshake's request by the port reset only): test_core_reset_alone
  fails ("port pins not held during the core reset": AWREADY, WREADY and ARREADY high, since
  the FIFOs' port side in reset is ready and the stop synchronizer, reset by the core reset,
  is low), and test_core_port_reset fails in its first round (core reset first, the port resets
  13 port clocks later: the same pins high in between). The same copy with the stop
  synchronizer also reset by ``s_rst`` (as the design had it when this fault was first planted)
  passes both: port_stop, high in reset, keeps READY low, and with the port resets asserted with
  the core the port reset starts the same hold and resets the same counts; the core reset's own
  hold differs only for a core reset alone with transactions outstanding (above, "Not covered
  yet").
- fl_axi_port: port_stop synchronized into the port clock only while the port is not held:
  test_port_reset_quiesce fails with another message than its known failure (QACTIVE low for
  791 core cycles after ARESETn rose), so the run fails.
- fl_power: the ROB not empty counted as rank activity: test_rready_hold_lp fails (every rank
  in self-refresh not seen within 3000 core cycles).
- fl_power: the controller channel done without every rank in self-refresh: test_qch_rmw fails
  ("controller quiesce accepted with ranks ['active']"), at its first quiesce (the whole-line
  set-up of round 0).
- Drain condition and queued writes (power manager unit page, "Q-channel": the three conditions
  that keep a quiesce's self-refresh behind queued writes), test_qch_rmw with the probe steps
  and ``fl_power_drain_chk``:

  - fl_power, the drain condition without wrq_empty and wb_idle: fails at
    fl_power_drain_chk a_sr_after_drain at the round-0 quiesce with partial lines (idle terms
    001111: write queue and write buffer busy, sched_idle high: the entries wait for their
    fills). Without the checker (the earlier run, and this copy with the test's other checks
    only) it passes: each rank's SRE waits for rank_pend, so every line is in DRAM at
    QACCEPTn low.
  - fl_power, without wrq_empty only, and without wb_idle only: pass (checker included); the
    remaining term covers the queued writes (a write-queue entry is a write-buffer line), so
    neither copy changes when the self-refresh request rises in these runs. Not proved
    equivalent.
  - fl_ddrc_queue, rank_pend without the write queue (power manager and refresh engine):
    test_qch_rmw and test_power pass; test_qch_autosr fails (quiesce denied after automatic
    self-refresh entry: a rank in self-refresh with writes queued is not woken) and
    test_mut_lowpower fails (hang, two writes outstanding).
  - Both (fl_power without the two terms, fl_ddrc_queue rank_pend without the write queue),
    checker left out (an empty copy of it): test_qch_rmw fails in round 0 ("partial lines
    written without a fill read before their WR": the quiesce accepted before their fill RD
    and WR). With the checker: fails at a_sr_after_drain, as the first copy.
  - fl_power without the two terms and fl_ddrc giving the power manager the read queue's
    rank_pend only (the refresh engine keeps the full one), checker left out: the three rounds
    pass, as before; the probe fails at its first step ("commands of the partial line [], not
    its fill RD then its WR, at QACCEPTn low": the quiesce accepted with the line in the write
    queue). The rounds write their partial lines right after a wake, while the wake's ZQCS is
    owed: it waits while the rank has work queued and fl_refresh's sre_block holds the SRE
    behind it, which fits the rounds passing; the probe writes its line after that ZQCS is done
    (not traced further).

Runs with fl_power_drain_chk bound, the probe steps of test_qch_rmw, test_core_port_reset and
the grant monitor's per-ID drain (each test at its seed, one test per simulation, on a shared
8-core machine at a load of 27 to 37):

- doorbell-cam, ``dv/run.py -c doorbell_cam -t <tests> --no-build``: 25 of 25 pass
  (test_qchannel, test_race_quiesce, test_power, test_qch_autosr, test_qch_tied_low,
  test_qch_reset_rule, test_qch_rmw, test_mut_quiesce_cg, test_mut_lowpower,
  test_mut_phyupd_sleep, test_perf_wake, test_rready_hold_lp, test_sr_clock_stop,
  test_freq_smoke, test_freq_switch, test_freq_apply_list, test_port_hold, test_port_reset,
  test_port_reset_quiesce, test_port_reset_urgent, test_core_reset_alone,
  test_core_port_reset, test_reset_traffic, test_smoke, test_random); the other tests of the
  suite were not run with the checker. ``pytest`` of the model tests with
  ``dv/tests/test_grant_monitor_drain.py``: 72 passed.
- camera-soc, ``dv/run.py -c camera_soc -t <tests>`` (build 1,223 s): 8 of 8 pass
  (test_qch_rmw, test_core_port_reset, test_core_reset_alone, test_port_reset_urgent,
  test_port_reset, test_port_reset_quiesce, test_qchannel, test_race_quiesce); the other
  tests were not run at camera-soc with these changes.
- test_port_reset_urgent without its own per-ID drain matching (a test copy): passes at
  doorbell-cam (with the monitor's earlier drain it reported the drained urgent pieces as
  unexpected, above).
- test_qch_rmw probe at doorbell-cam: the partial line's fill RD came 21 core cycles after
  QREQn fell at step 0 and 17 to 18 before it at steps 38 and 39, its WR 15 cycles after its
  fill RD; at every eighth step (1, 9, 17, 25, 33) both came about 85 cycles later (cause not
  traced). Test: 20,368 core cycles. At camera-soc the fill RD came 25 cycles after QREQn at
  step 0 and 7 to 12 before it at steps 32 to 39, never a WR before QREQn; 21,147 core cycles.
- test_core_port_reset: rounds with the second side 13, 17, 21 and 23 port clocks after the
  first, 8, 7, 8 and 9 transactions lost at the resets, 9,300 core cycles (doorbell-cam); 15,
  15, 23 and 23 port clocks, 17, 17, 16 and 22 lost, 11,296 core cycles (camera-soc).
  set-up of round 0). Not caught by it: the controller's drain condition without the write
  queue and write buffer (fl_power), the power manager's rank_pend without the write queue
  (fl_ddrc), and both together: the accepted quiesce still found every partial line merged in
  DRAM (another condition keeps the self-refresh entry behind the queued writes; not
  localized).

State soak (``test_state_soak``, ``test_state_soak_b``) on the RTL of commit c7a0bcd, one
simulation per seed (``dv/run.py -c <config> -t test_state_soak --seed <seed> --no-model-tests``;
the suite's two seeds by ``-t test_state_soak,test_state_soak_b``), on a shared 8-core machine at
a load of 30 to 40: 37,000 to 47,000 core cycles and 80 to 190 s a passing seed at
doorbell-cam, 27,000 to 39,000 cycles and 240 to 590 s at camera-soc.

- Suite seeds: camera-soc 721 and 722 pass; doorbell-cam 721 passes, 722 fails (known failure,
  below). Figures of the passing runs, camera-soc 721, 722 and doorbell-cam 721: 802, 1,559
  and 482 bursts checked; controller quiesces accepted and denied 2 and 1, 3 and 2, 5 and 0,
  with the refresh count owed at the self-refresh of 1, 3 and 0 of the accepted ones (checked
  across the wake); port quiesces 4 and 1, 3 and 1, 4 and 2; 3 port resets each (8, 4 and 15
  transactions lost by rule); the refresh count at its limit in both row-hit windows; both
  timing sets applied; 9, 7 and 10 short wakes; 27, 31 and 15 SRE; 44, 24 and 26 PDE; longest
  wait of a port that no event held for a completion 450 cycles in each (soak_* figures).
- Further seeds: doorbell-cam 3 and 4 pass, 5 and 6 fail; camera-soc 4, 5 and 6 pass, 3
  fails. The three failures are the scrubber finding below.
- With the scrubber's quiesce hold (power manager page, "Q-channel"): doorbell-cam seeds 5, 6,
  721 and 722 pass (``dv/run.py -c doorbell-cam -t test_state_soak --seed <seed>``); camera-soc
  seed 3 not re-run. The two findings below are of the RTL before the hold.
- Finding (scrubber in a controller quiesce): with CTRL.cg_en = 0 and CTRL.scrub_en = 1 the
  controller's quiesce does not keep the DRAM in self-refresh. The unit clock is not gated
  then, and the scrubber (``fl_scrub``, no stop input) goes on reading: its next read is
  granted in Q_STOPPED and wakes a rank while QACCEPTn is low (power manager unit page: the
  channel is done "when all ranks are in self-refresh and none is leaving it"; integration
  guide: in a controller quiesce "the ranks enter self-refresh and the request-side clocks
  stop"). doorbell-cam seed 6: QACCEPTn low from cycle 18317 (SRE at nCK 73624), CTRL.scrub_en
  written in cycle 18854 (SCRUB.interval 16), SRX at nCK 75528 (cycle 18882) with QREQn still
  low; seed 5: QACCEPTn low from cycle 12277, scrub_en written in cycle 13289 (interval 8), a
  rank awake in cycle 13327; camera-soc seed 3: QACCEPTn low
  from cycle 4630, scrub_en in cycle 4988 (interval 8), rank 0 awake in cycle 5020. Seeds
  with CTRL.cg_en = 1 (the scrubber's clock stops in the quiesce) do not show it. Reproduce:
  ``FL_TRACE_CMDS=1 python dv/run.py -c doorbell_cam -t test_state_soak --seed 6
  --no-model-tests`` (the log gives each event's start and end cycle; FL_TRACE_CMDS adds the
  device model's command log).
- Finding (timing apply in a short self-refresh), the known failure of doorbell-cam seed 722:
  a timing apply is pending (the soak's second set: tRFC 600 instead of 560 nCK, and longer row
  timings); a REF at nCK 66556 (cycle 16639), the automatic SRE after the old set's tRFC, the
  set applied there (the device model switches to it at that SRE), and the SRX 16 nCK later,
  at nCK 67132 (cycle 16783), 576 nCK after the REF: the device model flags REF -> any below
  the new tRFC. The power manager page states the SRX wait for the new set's tRFC since the
  last REF for a frequency change ("Timings across the change") and says the SRE already waits
  for the same bounds otherwise, which does not hold when an apply in the self-refresh
  lengthens tRFC. Seen at the same place with the planted "no extra REF" copy below; not
  localized further. Reproduce: ``python dv/run.py -c doorbell_cam -t test_state_soak_b
  --no-model-tests`` (or ``-t test_state_soak --seed 722``).
- Found in the test and fixed: after a port reset the grant monitor
  (``FlGrantMonitor.port_reset``) takes a write grant of the line of its drain queue's next
  piece as that (lost) piece; a new write of the reset port to that line (likely in a row-hit
  window, 16 lines a port) was then checked against the lost write's data, and a later read of
  the line failed the strict check (seen at doorbell-cam seed 721 with a planted refresh fault:
  a FIXED read of port 1 at cycle 29100). The restarted port's first write now goes to a
  scratch line; with that, the same seed and copy pass. The write drain itself keeps the
  ambiguity for the other tests.
- Found in the test and fixed: the grant monitor's read drain after a port reset ended only at
  the first grant that matched no drained piece. A burst issued after the reset with the ARID
  and line of a drained burst that the core had dropped (FIXED, 16 pieces of one line) had its
  grants taken as the drained burst's, and its R data then failed with "R data of a piece whose
  grant was not seen" (doorbell-cam seed 1002: port 1 reset at cycle 26860 inside a controller
  quiesce, its read #322 of line 0x507 granted after the wake; camera-soc seed 1004, port 4).
  The AXI port unit page ("Port reset", steps 3 and 4) has the core drained before the port
  leaves its hold, so the monitor now ends a port's drain at the port's first AR or AW
  handshake after the reset; both seeds pass.
- Found in the test and fixed: a port reset whose start cycle fell in a traffic gap found the
  port idle, and a seed whose resets all did so failed "no port reset with transactions open"
  (doorbell-cam seed 1012, camera-soc seed 1006: every reset inside a gap). The event now waits
  until its port has a transaction open outside a gap (at most 8,000 cycles).
- Found in the test and fixed: the row-hit window judged the refresh limit from REF_STATUS
  read over APB, one sampled cycle per poll every 72 to 108 cycles, while the count stays at
  the limit only from the interval's expiry to the forced REF (refresh unit page, rule 7:
  about 12 core cycles at doorbell-cam). doorbell-cam seed 1226 (REF.postpone_max 2) failed
  "refresh never at the postponement limit 2 in a row-hit window": both windows ran to four
  times their length, and a probe of ``fl_refresh`` showed the count at the limit 17 times in
  them (from cycle 20405 in the first; 16 intervals from 23605 to 32891 in the second), each
  forced REF 11 to 16 cycles after the expiry, none of them at a poll's sampled cycle (about
  12 cycles after the read's start, fitted to all 260 polls of the run). The window now samples the value REF_STATUS returns
  (``fl_ddrc_cmd``'s registered owed counts) every core cycle; seed 1226 passes (the limit in
  12 cycles of the first window, 132 of the second). Planted: ``fl_refresh`` taking an
  unforced REF from half the limit with row hits queued (``!hit_pend`` dropped from the idle
  slot): doorbell-cam seeds 1226 and 721 fail "refresh never at the postponement limit" (0
  cycles at the limit in each window).
- Found in the test and fixed: two port resets of one port back to back (the second event took
  the port's lock in the cycle the first restarted the port's traffic loop) cancelled the new
  loop's sequence inside the hand-over of its first burst to the driver: pyuvm's driver had
  taken the item in get_next_item and waits for its finish_item, so port 0's driver stopped for
  good, every later sequence of the port waited in start_item with nothing outstanding, the
  next traffic gap waited for the port without end, and the test failed at its watchdog
  ("test did not finish in 280000 core cycles; 0 transactions outstanding", doorbell-cam seed
  1307: resets of port 0 at cycles 15119 and 15135, the driver's item the whole-line write to
  the scratch line 0x80000 from cycle 15135 on; the DUT's AXI channels idle). The traffic's halt
  now waits for a hand-over in progress (no simulated time) and starts no new one; the burst
  handed over is open at the reset and lost by rule. Seed 1307 passes (the second reset: 1
  open, 1 lost); seeds without the race give the same DRAM command counts as before.

Planted faults of the soak (copies, ``dv/run.py --replace``, doorbell-cam, seeds 721 and 722):

- fl_axi_port_rd: an R beat taken from the beat builder while the R FIFO is full is dropped
  (``r_ready`` tied high): caught at both seeds (scoreboard: a wrong beat of a port whose R was
  held back; test of commit 82d2cca).
- fl_refresh: the owed refresh count cleared at each self-refresh exit: not caught at
  doorbell-cam (721 passes, 722 fails with the known failure above only; seeds 3 to 6 of an
  earlier version of the test passed or failed with the scrubber finding only). The device
  model counts refreshes as JESD79-4 "Refresh Command" does and credits the extra REF after
  every exit as pulled in (up to eight), so the count dropped at an exit (at most the limit
  minus one) is covered by that credit after a few exits; and the REF_STATUS check across a
  controller quiesce needs a self-refresh entered with refreshes owed, which no accepted
  quiesce of doorbell-cam 721 had (the drain pays them first). test_sr_refresh_debt and
  test_rready_hold_lp also pass with this copy. camera-soc seeds 721 and 722 (their own build
  of the copy): caught by the REF_STATUS check, REF_STATUS [0, 0] after the wake of a
  controller quiesce (every rank out of self-refresh in cycle 8934, and 5894) against [1, 1]
  (and [1, 2]) frozen in the self-refresh; the unmodified design passes both seeds with the
  check run with refreshes owed once (721) and three times (722).
- fl_refresh: no extra REF after a self-refresh exit: not caught (721 and 722 pass with the
  test of commit 82d2cca, before the REF_STATUS check; an earlier version failed at 722 with the
  tRFC finding above). The awake periods of the short
  wakes (traffic, drain, then PWR1.sr_idle of 150 to 400 cycles) mostly span a refresh
  interval (400 cycles), so an owed REF comes before the next entry anyway.
