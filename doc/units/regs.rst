APB4 register file (fl_regs)
============================

Overview
--------

``fl_regs`` holds every register of ``doc/registers.rst`` in the core clock domain. The APB4
slave sits on the APB clock in ``fl_apb_cdc``, which carries one access at a time into the core
domain through ``fl_cdc_handshake`` and the answer back through a second one. Because the
registers are core-domain flops, every configuration output is a plain register: no
configuration bit crosses a clock domain on its own.

Files: ``rtl/regs/fl_regs.v`` (decode, storage, timing set, interrupts), ``fl_regs_map.v``
(address-map shadow and active sets, check, apply), ``fl_regs_stat.v`` (performance counters,
ECC logs), ``fl_regs_ecc_log.v`` (one ECC log), ``fl_apb_cdc.v`` (APB crossing).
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

State
-----

All registers are reset to the values of ``doc/registers.rst``; reset values that depend on the
configuration (address map, watermarks, MAP_LIMIT, HW_CFG, x16 timing) are computed from the
parameters.
