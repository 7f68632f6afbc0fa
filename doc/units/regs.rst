APB4 register file (fl_regs)
============================

Overview
--------

``fl_regs`` holds every register of ``doc/registers.rst`` in the core clock domain. The APB4
slave sits on the APB clock in ``fl_apb_cdc``, which carries one access at a time into the core
domain through ``fl_cdc_handshake`` and the answer back through a second one. Because the
registers are core-domain flops, every configuration output is a plain register: no
configuration bit crosses a clock domain on its own.

Files: ``rtl/regs/fl_regs.v`` (APB crossing instance, decode of the blocks, refusal, read
mux and answer, ID, HW_CFG, STATUS, REF_STATUS), ``fl_regs_ctrl.v`` (control registers CTRL to
URGENT_RSV, ECC_INJ, INIT_SEQ and APPLY_SEQ, their configuration outputs), ``fl_regs_irq.v``
(IRQ_RAW, IRQ_EN, IRQ_STATUS, the sticky STATUS bits, irq), ``fl_regs_map.v`` (address-map
shadow and active sets, check, apply), ``fl_regs_timing.v`` (shadow and active timing sets,
check, apply), ``fl_regs_fsp.v`` (second timing set, frequency change registers),
``fl_regs_bw.v`` (bandwidth regulator registers), ``fl_regs_stat.v`` (performance counters,
ECC counters and logs), ``fl_regs_ecc_log.v`` (one ECC log), ``fl_apb_cdc.v`` (APB crossing).
Each block decodes its own offsets and returns dec_rw, dec_ro and its read word; ``fl_regs``
ORs the decodes, refuses the access and registers the answer.
The register description ``fl_ddrc_regs.rdl`` (SystemRDL) is the machine-readable register map:
``make regs`` (``fl_ddrc_regs_gen.py``) generates the C header, the IP-XACT component
``fl_ddrc_regs.xml`` and the register tables of ``doc/registers.rst`` from it (``make lint``
checks that they match it), and ``test_regmap_rdl`` with ``test_regmap_rw``,
``test_regmap_pprot`` and ``test_regmap_unmap`` checks the register file against it.

Interfaces
----------

================ ======== =====================================================================
Group            Domain   Signals
================ ======== =====================================================================
APB4 slave       APB      s_apb_psel, penable, pwrite, paddr[11:0], pwdata, pstrb, pprot,
                          prdata, pready, pslverr
Configuration    core     cfg_* (one output per field of the register map), cfg_timing (the
                          active timing set, 48 fields of 16 bits, ``FL_TM(i)``), the new
                          outputs cfg_ctrlupd_max/timeout, cfg_odt_wr/rd_map, cfg_rob_cap,
                          cfg_urgent_rob/rdq_rsv, cfg_map_row_w/col_w
Status, events   core     init_done, init_ready, init_mrs_busy, init_seq_err, init_phy_lost,
                          ctrlupd_err, train_done/pass, inj_done, ecc_ev_*, wb_poison_ev,
                          ev_* pulses, ref_pending, sched_table, pwr_state, rank_sr
Apply list       core     cfg_apply_seq (APPLY_SEQ0..7), cfg_apply_len, cfg_apply_done (pulse
                          one cycle after a timing apply in self-refresh); to ``fl_init``
Interrupt        core     irq (registered OR of IRQ_RAW & IRQ_EN)
Test             core     test_en: forces the register file's clock gates on (scan)
================ ======== =====================================================================

Handshakes and latency
----------------------

An APB access launches in its access phase (PSEL and PENABLE high); PREADY stays low until the
answer returns: two handshake crossings, about 4 APB plus 4 core cycles. In the core domain the
request is taken only while the answer crossing is idle, decoded in that cycle (writes take
effect at its end), and answered in the next cycle. Write-1-to-pulse bits (init_start,
timing_apply, ECC_INJ.arm, PERF_CTRL) produce one-cycle pulses; init_start reaches the
sequencer one cycle after the write, when the active timing set has already been loaded.

Rules
-----

- Refused access (PSLVERR, IRQ_RAW.apb_err): unmapped or unaligned address, write to a
  read-only register, write with PPROT[1] = 1 (non-secure); non-secure reads are served.
- Address map (``fl_regs_map``): writes at MAP0, MAP1, MAP_LIMIT, MAP2 change the shadow set
  (byte strobes applied), reads there return the active set; 0x060 .. 0x06C read and write the
  shadow set. The legality of the whole shadow set is one register recomputed every cycle
  (``map_bad_reg``). init_start and map_apply copy it into the active set if legal and, for
  map_apply after init_done, with ``map_idle`` high (the top level's AND of every port idle,
  both queues empty, write buffer idle, ROB empty, scrubber not busy, scheduler and datapath
  idle); otherwise IRQ_RAW.map_err and a sticky refusal flag (STATUS.map_err, with the shadow
  check) until an apply succeeds.
- Timing set: the shadow set is written by software; the active set drives the controller. It
  is loaded from the shadow set on init_start and, after timing_apply, at the first cycle in
  which every rank is in self-refresh. A shadow set outside the limits of the register map
  ("Timing set": datapath limits of ``fl_defs.vh``, zero tCCD_S/tCCD_L/tRFC/tREFI, fields of
  the timing checker above 16,383 nCK) or a post-apply list with an op other than MRS, ZQCL,
  WAIT, END is refused (IRQ_RAW.timing_err, active set unchanged). The check is one register
  (``shadow_bad_reg``) recomputed every cycle from the shadow registers: the shadow set changes
  only by an APB write, one access at a time, so it is never stale at an apply.
- ECC logs (``fl_regs_stat``): first uncorrectable error and last corrected error, each with
  row (ROW_W up to 18), column, bank, syndrome, valid and overflow; the address and syndrome
  registers are loaded with an enable and read as 0 while their log is not valid.
- STATUS.ctrlupd_err is sticky until IRQ_RAW.ctrlupd_err is written with 1; init_err and
  phy_lost are the sequencer's levels, their interrupts are set on the rising edge.
- Configuration fields with a clamp on the output (the register reads as written):
  ROB_CAP (0 acts as 1, above ROB_DEPTH as ROB_DEPTH), URGENT_RSV (above half the buffer as
  half), CTRLUPD2.ack_timeout (0 acts as 1), INIT_CTRL.apply_len (above 8 as 8).
- Interrupt bits are set by one-cycle events; a write of 1 clears a bit, and an event in the
  same cycle wins. Clearing ecc_ce, ecc_ue or poison also clears the matching counter.
- Performance counters count from reset or PERF_CTRL.clear; PERF_CTRL.snapshot copies all of
  them in one cycle into the read registers.

Clock gating
------------

``fl_regs`` takes the core clock and gates the groups of its flops that change only with an
APB access, an event from the units or an apply. Each gate is ``fl_clk_gate`` with the
``test_en`` input (forces it open), and its enable is an OR of registers, ORed with the reset:

- acc_wake = reg_valid (a request waits in ``fl_apb_cdc``: the XOR of two flops of its
  handshake) or rsp_valid_reg (the answer cycle after an access). A write takes effect in its
  access cycle; in the answer cycle the one-cycle pulses of the write (init_start, ECC_INJ.arm,
  FREQ_CTRL.req) fall and the address-map check (``map_bad_reg``) is recomputed from the written
  shadow register, before any later access can apply it.

================ ============================================== ===============================
Clock            Enable                                         Flops
================ ============================================== ===============================
cfg_clk          acc_wake                                       ``fl_regs_ctrl`` (control
                                                                registers, lists, pulses),
                                                                ``fl_regs_map`` (both sets,
                                                                check, refusal flag), T1_SET,
                                                                FSP_SEQ, FREQ_CFG, FREQ_CTRL
                                                                and its pulse, BW_RD, BW_WR,
                                                                URGENT_BUDGET, answer data
tm_clk           acc_wake, apply pending, frequency-change      shadow and active timing sets,
                 load (fl_power_freq state decode)              active refresh mode
perf_clk         acc_wake, ev_rd_data, ev_wr_data, ev_row_hit,  RD_LINES .. REFS counters,
                 ev_row_miss, ev_refresh                        PERF snapshot registers
ecc_clk          acc_wake, ecc_ev_cerr, ecc_ev_uerr,            ECC_CE, ECC_UE, POISON
                 wb_poison_ev                                   counters, both ECC logs
bw_cnt_clk[p]    acc_wake, port p's four regulator events       BW_*_BYTES, BW_*_HELD of port p
================ ============================================== ===============================

Every event is a one-cycle register pulse of its unit, so it opens its gate for the edge that
counts it. On the core clock stay: the APB crossing, rsp_valid_reg, the interrupt block
(``fl_regs_irq``: its edge detectors follow levels), ECC_INJ.done, the applied pulse, the
sticky FREQ_STAT bits, the timing-set check (it follows the set and list that the frequency
sequencer selects), the pending apply, freq_busy_q and the CYCLES counter. The gates do not
depend on CTRL.cg_en: they stop flops that would hold their value, so they act as the enables
of those flops. Hazard: the enables are short (at most seven register outputs in an OR), but
the flops behind a gate see the gated clock's insertion delay against the free clock of the
units that drive them: clock tree synthesis balances both.

Flop bits behind each gate, ``make -C syn clock-gating`` (``syn/clock_gating.tcl``, Yosys on
the RTL with the generic cells; before this gating every register-file flop was on the core
clock):

================ ========== ============
Clock            camera-soc doorbell-cam
================ ========== ============
cfg_clk               3,399        3,143
tm_clk                1,538        1,538
perf_clk                352          352
ecc_clk                 178          176
bw_cnt_clk, all         768          256
total                 6,235        5,465
================ ========== ============

The report does not count the register file's flops left on the core clock (the list above);
the design's gated fraction went from 88.2 % to 91.8 % at camera-soc and from 78.4 % to 91.5 %
at doorbell-cam (``doc/units/power.rst``, "Clock gating").

Verification of the gates: the register-file and power tests (test_regs, test_regmap_rdl,
test_power, test_qchannel, test_qch_autosr, test_sr_clock_stop, test_sr_refresh_debt,
test_perf_wake, test_ecc_log, test_timing_apply, test_apply_seq, test_freq_smoke,
test_mut_quiesce_cg, test_mut_irq, test_init_errors) pass at doorbell-cam and camera-soc with
the gates in. Planted in a copy at doorbell-cam: ecc_clk without ecc_ev_cerr fails
test_ecc_log (CE log empty); acc_wake without the answer cycle fails test_ecc_log (the
injection arm stays high, a second write carries wrong check bits), the other fourteen pass.
test_map_apply_next (written for it from the register map) writes an illegal address-map
shadow value and applies it in the very next access, the case that the answer-cycle term
covers for ``map_bad_reg``: it passes on the design and fails on that fault (illegal maps
applied, legal ones refused; ``doc/testplan.rst``).

The split of ``fl_regs`` into these blocks was compared with the earlier single file by eqy
(doorbell-cam parameters, ``synth -flatten -nofsm``, SymbiYosys depth 2): it did not complete.
Of 15,924 partitions, 262 were proved before the run stopped at two partitions of
cfg_apply_len whose induction step failed (base case passed): the four INIT_CTRL.apply_len
flops are named differently in the two designs (``init_ctrl_reg``, ``u_ctrl.init_ctrl_reg``)
and were not matched. A full run would need match rules for the moved registers and, at the
rate seen (about 19 partitions a minute), about 14 hours. The split rests on the tests above.

State
-----

All registers are reset to the values of ``doc/registers.rst``; reset values that depend on the
configuration (address map, watermarks, MAP_LIMIT, HW_CFG, x16 timing) are computed from the
parameters.
