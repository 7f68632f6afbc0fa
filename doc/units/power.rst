Power manager (fl_power)
========================

Overview
--------

``fl_power`` owns the AMBA Q-channels (one per port, one for the controller), the low-power
state of each rank (precharge power-down and self-refresh), the DFI low-power handshake and the
clock enables of the port core sides and of the unit clock (arbiter, mappers, write buffer,
queues, ROB, scrubber). The scheduler, timing checker, DFI datapath, refresh engine, init
sequencer, register file and this unit stay on the free-running core clock.

Files: ``rtl/power/fl_power.v``, ``fl_power_qch.v`` (one Q-channel), ``fl_power_rank.v`` (one
rank).

Q-channel
---------

The device side follows the Q-channel four-phase handshake. QREQn (asynchronous) is
synchronized at the top by ``fl_sync_bit``; QACCEPTn, QDENY and QACTIVE are core-domain
registers.

====================== ====================================================================
State                  Behaviour
====================== ====================================================================
RUN                    QREQn high, QACCEPTn high. QREQn low: REQUEST (or DENIED before
                       initialization is done)
REQUEST                the interface takes no new AR/AW (port_stop); accepted transactions
                       complete. Done within PWR0.q_timeout cycles: STOPPED, else DENIED
STOPPED                QACCEPTn low; clock gated if CTRL.cg_en. QREQn high: EXIT
EXIT                   clock running again; QACCEPTn rises once the interface works
DENIED                 QDENY high; traffic resumes; QDENY falls after QREQn rises
====================== ====================================================================

A port's channel is done when the port has no open burst and its FIFOs are empty. The
controller's channel stops every port, waits until every queue, the write buffer, the ROB, the
scheduler, the DFI datapath and the scrubber are idle, then puts every rank into self-refresh;
it is done when all ranks are in self-refresh. A write burst whose AW was accepted but whose
data never arrives keeps the port busy: the quiesce is denied at the timeout, nothing is lost.
QACTIVE is high while the interface has work or a new AR/AW is seen at a stopped port.

Rank low-power states
---------------------

Per rank an idle counter counts cycles with no queued work for the rank. ACTIVE to power-down
(PDE) after PWR0.pd_idle cycles when CTRL.pd_en; to self-refresh (SRE) after PWR1.sr_idle
cycles when CTRL.sr_en, on CTRL.sw_sr_req, or for the controller quiesce. Power-down is left
(PDX) for queued work, a due refresh or ZQ calibration, or on the way to self-refresh. A due
refresh or ZQ calibration delays an entry but does not restart the idle count (with the reset
values sr_idle is far above tREFI, and self-refresh would otherwise never be reached).
Self-refresh is left (SRX) for queued work or when its request drops. The scheduler closes open
banks (PREA) before PDE and SRE and issues the commands; fl_bank enforces tCKE, tXP, tCKESR,
tXS and tXSDLL; the refresh engine stops in self-refresh and restarts its interval at SRX.

DFI low-power handshake
-----------------------

When every rank is in self-refresh, dfi_lp_ctrl_req and dfi_lp_data_req rise with
dfi_lp_wakeup from PWR1; dfi_dram_clk_disable rises once dfi_lp_ack is high. When a rank wants
to leave, the requests and dfi_dram_clk_disable fall, and SRX is requested only after
dfi_lp_ack has fallen. Power-down does not use the handshake.

Latency
-------

Wake from self-refresh: QREQn high (after its synchronizer) to the SRX request is 3 core cycles
plus the PHY's acknowledge release; the scheduler issues SRX in the next cycles and the first
command follows after tXS (tXSDLL for reads). The statement of work bounds this at the
programmed exit time plus 16 cycles.
