Refresh and ZQ engine (fl_refresh)
==================================

Overview
--------

``fl_refresh`` decides when each rank needs an all-bank refresh and a ZQ short calibration. It
only requests; the scheduler places the commands (``doc/units/sched.rst``, "Maintenance") and
``fl_bank`` times them. File: ``rtl/refresh/fl_refresh.v``.

Interfaces
----------

================ ==========================================================================
Group            Signals
================ ==========================================================================
Configuration    cfg_timing (tREFI only), cfg_ref_en, cfg_ref_postpone_max (REF.postpone_max),
                 cfg_zq_en, cfg_zq_interval (REF.zq_interval)
State            init_done, rank_sr (per rank, from ``fl_power``: in self-refresh)
Command bus      cmd_row_valid, cmd_row_type, cmd_row_rank (row slot)
Requests         ref_req, ref_force, zq_req (per rank, to ``fl_sched``)
Status, events   ref_pending (4 bits per rank, REF_STATUS), ev_refresh (one pulse per REF)
================ ==========================================================================

All outputs are registered levels; there is no handshake: a REF or ZQCS/ZQCL of the rank on
the command bus is the acknowledge.

Function and latency
--------------------

Per rank an interval timer counts DRAM clocks (four per cycle, the remainder kept so that the
intervals do not drift) while initialization is done, refresh is enabled and the rank is not
in self-refresh. It starts from zero when it starts running (init_done rise, ref_en rise,
self-refresh exit); rank 1 starts half an interval in, so that the two ranks' refreshes do not
coincide. Each expiry adds one pending refresh, each REF of the rank removes one (saturating
at 15 and 0).

- ref_req: a refresh is pending; the scheduler places it when no entry of the rank is queued.
- ref_force: pending is at the postponement limit P (values above 8 are taken as 8); the
  scheduler then stops new row activity on the rank, precharges and refreshes. One forced
  refresh brings pending below P and releases the rank; the remaining postponed refreshes wait
  for idle slots again (or the next forced one a tREFI later), so a rank is never held for a
  burst of P refreshes (P x tRFC would be over a thousand cycles).
- With P = 0 pending starts at one, so that each refresh is due at the start of its interval.
- zq_req: after cfg_zq_interval refreshes of the rank (0 or 1: after every refresh), while
  cfg_zq_en; cleared by a ZQCS or ZQCL of the rank on the bus.

A REF on the bus in cycle t lowers ref_req (pending 0) in cycle t + 1; ev_refresh pulses in
t + 1.

Refresh deadline
----------------

The device model checks, per rank, REFs since T0 >= floor((T - T0) / tREFI) - P at every clock,
T0 being the end of initialization or the last SRX. The timer starts at most a few cycles after
T0 (init_done is raised after the sequence ends, rank_sr falls the cycle after SRX), and
ref_force is raised at the P-th expiry, one interval before the deadline's next step, so the
deadline holds as long as a forced refresh (the rank's open banks closed under tRAS, tRTP and
tWR, PREA, tRP, REF) takes less than tREFI minus that start delay. Postponed refreshes do not
carry across self-refresh: pending is cleared while the rank is in self-refresh and the count
restarts at SRX.

State
-----

Per rank: run flag, interval accumulator (17 bits), pending count (4 bits), force flag, ZQ
refresh count (16 bits) and ZQ request. The tREFI value (at least 4 nCK) and the force
threshold are registered from the configuration; they change only in self-refresh or before
initialization.

Not implemented
---------------

- Per-bank refresh and fine-granularity refresh modes (next release).
- Refresh ahead of time (pulling in refreshes while idle): pending never goes below zero.
- ZQCL is issued only by the initialization sequence; periodic calibration uses ZQCS.
