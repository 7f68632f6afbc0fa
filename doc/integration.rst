Flint-DDRC integration guide
============================

This page is for the SoC team that instantiates ``fl_ddrc``: files, parameters, clocks and
resets, constraints, the PHY and DRAM side, bring-up and quiesce. The unit contract is in
``doc/architecture.rst``, the PHY interface in ``doc/dfi.rst``, the register map in
``doc/registers.rst``.

File lists
----------

All paths are relative to the repository root; every list is a plain ``-f`` file that Verilator,
slang, Yosys (``read_slang``) and commercial simulators read.

============================== ============================================================
List                           Contents
============================== ============================================================
``rtl/fl_ddrc.f``              generic common cells plus ``rtl/fl_ddrc_core.f``: simulation,
                               lint and elaboration
``rtl/fl_ddrc_core.f``         every unit and the top level, with the include directories,
                               without the common cells
``rtl/top/top.f``              the top level and its subsystems (``fl_ddrc_port``,
                               ``fl_ddrc_req``, ``fl_ddrc_queue``, ``fl_ddrc_cmd``), read by
                               ``rtl/fl_ddrc_core.f``
``rtl/common/common.f``        generic common cells (behavioural RAM, clock-gate latch)
``rtl/tech/asap7/asap7.f``     the same cells for ASAP7: ICG cell clock gate, RAMs tiled from
                               the platform's fakeram7 and fakeregfile macros
``rtl/tech/asap7/asap7_sim.f`` behavioural models of those cells and macros, for RTL
                               simulation of the ASAP7 list only
``rtl/cfg/camera_soc.f``       ``-G`` parameter set of camera-soc
``rtl/cfg/doorbell_cam.f``     ``-G`` parameter set of doorbell-cam
============================== ============================================================

A generic build is ``-f rtl/cfg/<config>.f -f rtl/fl_ddrc.f``; an ASAP7 build is
``-f rtl/cfg/<config>.f -f rtl/tech/asap7/asap7.f -f rtl/fl_ddrc_core.f``. Every file carries
``timescale``-free Verilog-2005; pass the tool's default timescale option (``--timescale 1ns/1ps``
for Verilator, slang and ``read_slang``). A new configuration is a new ``-G`` list: the top
level checks its parameters at elaboration (``NUM_PORTS`` 1..7, ``DQ_W`` 64 or 32, ``NUM_RANKS``
1 or 2, power-of-two queue, buffer and ROB depths, an address width that covers the geometry)
and stops with a message naming the parameter.

Hierarchy
---------

``fl_ddrc`` instantiates one ``fl_ddrc_port`` per port (``g_port[p].u_port``, with the AXI4
front end at ``g_port[p].u_port.u_axi_port``), the requester side ``u_req`` (arbiter, ROB,
scrubber), the queue side ``u_queue`` (address mappers, write buffer, queues), the command and
DFI side ``u_cmd`` (scheduler, bank machines, refresh, DFI datapath, init sequencer), the
register file ``u_regs`` and the power manager ``u_power``; ``doc/architecture.rst``,
"Subsystems", lists what each holds and which of the signals between them leave a flop. Each
subsystem can be read, synthesized and timed as a top of its own with the parameters that
``fl_ddrc`` passes it; the reference constraints name no instance path.

Clocks
------

=================== ========= =================================================================
Clock               Frequency Notes
=================== ========= =================================================================
``s_axi_aclk[p]``   500 MHz   one per port, may be asynchronous to every other clock
``core_clk``        400 MHz   controller and DFI clock; the PHY runs the DRAM clock at four
                              times this frequency, phase-aligned (1:4)
``apb_pclk``        100 MHz   register interface, asynchronous to the core clock
=================== ========= =================================================================

The controller gates its own clocks with the clock-gate wrapper; the integrator provides
free-running clocks. With clock gating enabled (``CTRL.cg_en``) the core-side logic of a
port stops while its Q-channel is quiesced; the request-side units (arbiter, address map, write
buffer, queues, ROB, scrubber) stop in a controller quiesce; the scheduler, the bank machines
and timing checker, the refresh engine, the DFI datapath and the init sequencer stop whenever
every rank is in self-refresh with nothing queued (controller quiesce, automatic or software
self-refresh), and restart on the first request at a port, a grant, a register pulse for them,
a PHY request or a self-refresh exit. The power manager, the register file and the
synchronizers stay on the free clock.

``test_en`` (input, core clock domain, static) is the test enable of every clock gate: high,
every gated clock runs (scan). Tie it to 0 in functional use; the testbench ties it to 0. The
reference constraints time it with ``set_case_analysis 0`` (functional mode only; no scan
chain is inserted by the flow). ``syn/fl_ddrc.sdc`` is the
reference constraint set: it defines the clocks at the stated frequencies, bounds every
crossing between them by the faster period with clock latency ignored (every crossing goes
through a common-cell synchronizer, Gray-coded FIFO or handshake), removes hold checks across
domains and constrains every other port against the clock of its interface (AXI signals of
port p against ``s_axi_aclk[p]``, APB against ``apb_pclk``, everything else against
``core_clk``). Each exception carries its reason in the file.

The port constraints, per interface (times in ps against the clock edge at the block's clock
pin, at every corner; loads in fF):

============================== ========= ========= ========== ========== ============ =====
Interface                      Input max Input min Output max Output min Driving cell Load
============================== ========= ========= ========== ========== ============ =====
AXI (``s_axi_*``, per port)    400       0         400        -200       BUFx2        19.4
APB (``s_apb_*``)              2,000     0         2,000      -200       BUFx2        19.4
DFI (``dfi_*``)                500       0         500        -200       BUFx2        9.7
Q-channels, ``irq``            500       0         500        -200       BUFx2        19.4
Resets, ``test_en``            20 %      0         --         --         BUFx4        --
============================== ========= ========= ========== ========== ============ =====

The maximum delays are 20 % of the period, the share of the SoC's own flops and wires on each
side; a reset takes 20 % of its domain's clock (``s_axi_aresetn[p]`` the port clock,
``apb_presetn`` the APB clock, ``core_rst_n`` and ``test_en`` the core clock). The driving cells
are the ASAP7 RVT ``BUFx2_ASAP7_75t_R`` and ``BUFx4_ASAP7_75t_R`` (pin Y). A load is a few
input pins of 0.6 each plus wire at 0.17 per um: four pins and 100 um, two pins and 50 um for
DFI (the PHY at the block's DFI edge). What the integrator must meet:

- an input changes no earlier than the clock edge at the block's clock pin (minimum input
  delay 0): met by any SoC flop clocked no earlier than that pin, with no hold budget on the
  SoC's side; the block absorbs its own clock insertion delay;
- an output holds for 200 after that edge and no more: the SoC's capturing flop may be clocked
  up to 150 after the edge (its clock tree balanced with the block's own insertion delay) with
  50 for its hold time and the skew between the two trees; a later capture clock needs hold
  delay on the SoC's side;
- inputs arrive within the input maximum delay and outputs are captured no sooner than the
  output maximum delay before the next edge, with the driving cell and load above.

Resets
------

``s_axi_aresetn[p]``, ``core_rst_n`` and ``apb_presetn`` are active low and may be asserted
asynchronously; each is synchronized in its own domain. Assert them together, for at least 16
cycles of the slowest clock with the clocks running, and release them in any order. Keep
``qreq_n`` and ``s_qreq_n`` stable over the release of ``core_rst_n``: each Q-channel leaves
reset in Q_STOPPED when its QREQn is low then (QACCEPTn stays low) and goes Q_EXIT to Q_RUN,
raising QACCEPTn, when it is high (AMBA Low Power Interface Specification, Q-Channel). In reset
``qaccept_n``, ``qdeny``, ``s_qaccept_n`` and ``s_qdeny`` are low from the third rising
``core_clk`` edge at which ``core_rst_n`` is low (the two stages of the core reset synchronizer,
then the output register; an asynchronous fall may miss the first edge, so at most four edges
after the fall) until the core reset ends (two ``core_clk`` edges after ``core_rst_n`` rises,
plus up to one of sampling); they are registers and do not follow the pin. The asynchronous
FIFOs between a port and the core do not support resetting one side alone. After reset the
controller waits for software: the ports accept requests into their FIFOs (up to the FIFO depth
and the outstanding limits) and pass them on once ``STATUS.ports_open`` is set (register map,
``CTRL``).

AXI ports
---------

Each port is a full AXI4 slave (AW, W, B, AR, R) with ``s_axi_arurgent`` as a per-AR sideband
that marks display reads for the urgent path. Bursts of any legal length, size and type are
accepted; FIXED bursts are answered as ``doc/architecture.rst`` ("Error responses") says.
Writes are posted: B is returned when every 64-byte piece of the burst is in the write data
buffer. An address at or above ``MAP_LIMIT`` gets DECERR with the burst's data consumed; an
uncorrectable ECC error on read data gets SLVERR on the affected beats. Per port the limits are
``PORT_RD_OUT`` read and ``PORT_WR_OUT`` write bursts outstanding, enforced by holding ARREADY
and AWREADY low.

Tie-offs
--------

A port that the SoC does not use keeps its clock running (or tied to another port's clock) and
its reset connected to the system reset, and ties its inputs inactive: ``s_axi_awvalid``,
``s_axi_wvalid``, ``s_axi_arvalid`` low, ``s_axi_bready`` and ``s_axi_rready`` high, every payload
input (ID, address, length, size, burst, lock, cache, prot, QoS, data, strobe, last,
``s_axi_arurgent``) low. Its Q-channel request ``s_qreq_n[p]`` may be tied low: the port then
sits quiesced and its core-side clock is gated when ``CTRL.cg_en`` is set. ``qreq_n`` of the
controller is tied high when the SoC has no power controller. A fewer-port build is a different
``NUM_PORTS`` rather than tied-off ports. ``s_apb_pprot`` is recorded and may be tied to 0.
The PHY-side inputs must be driven by a PHY: ``dfi_init_complete`` gates the whole
initialization; ``dfi_phyupd_req`` and ``dfi_lp_ack`` are tied low if the PHY has no update or
low-power handshake (self-refresh is then still entered and left, but ``dfi_dram_clk_disable``
never rises, since it waits for the acknowledge).

DFI and DRAM
------------

The DFI side is one port per phase (``dfi_*_p0`` .. ``dfi_*_p3``), driven from registers and
sampled into registers, synchronous to ``core_clk``. ``doc/dfi.rst`` gives the signal list, the
phase rules and the latencies. The write latency ``T_PHY_WRLAT`` and read enable latency
``T_RDDATA_EN`` are timing fields in nCK; the controller gathers read data by
``dfi_rddata_valid`` and does not depend on the PHY's exact read latency. Connect
``dfi_cs_n_pN[r]`` to rank r. In doorbell-cam (32-bit channel, 7-bit SECDED code) bit 7 of the
ECC lane is driven 0 and ignored on read.

Bring-up sequence (software)
----------------------------

``sw/fl_ddrc.c`` implements this order with the register names of ``sw/fl_ddrc_regs.h``:

1. Release resets; wait until the PHY raises ``dfi_init_complete`` (the controller holds
   ``dfi_init_start`` high until then).
2. Program the shadow timing set (``T_SHADOW0..31``, ``T_SHADOW32..47``) when the reset
   values (DDR4-3200) do not fit the devices, the address map (``MAP0``, ``MAP1``, ``MAP2``
   row and column widths, ``MAP_LIMIT`` in lines, a multiple of 4 KiB of address space; these are a shadow set
   that ``init_start`` applies), the scheduler, arbiter, refresh and power registers, and the
   initialization sequence (``INIT_SEQ0..15``, ``INIT_CTRL``) when the default DDR4 power-up
   order does not fit.
3. Write ``CTRL`` with ``init_start``: the active timing set is loaded from the shadow set and
   the sequence runs (DRAM reset, CKE, mode registers, ZQ calibration); with ``train_en`` a
   pattern read-back per rank follows.
4. Poll ``STATUS.init_done`` (or take ``IRQ_RAW.init_done``); stop on ``STATUS.init_err`` (an
   unknown sequence op: the sequence stopped, only a reset restarts it). With training enabled,
   poll ``STATUS.train_done`` and only then read ``STATUS.train_pass``: the read-back runs after
   init_done. The ports pass requests on once initialization and training are over
   (``STATUS.ports_open``) while ``CTRL.ctrl_en`` is set; requests issued earlier wait in the
   ports, so no user write can be overwritten by the training pattern.
5. For a timing-set change in self-refresh (``CTRL.timing_apply``), write the mode-register
   values of the new set into ``APPLY_SEQ0..7`` and their number into ``INIT_CTRL.apply_len``:
   they are sent to each rank as it leaves self-refresh, before any other command
   (``STATUS.mrs_busy``). A set outside the datapath limits is refused (``IRQ_RAW.timing_err``).

An address-map shadow set that is not a bijection, or a ``CTRL.map_apply`` while requests are
outstanding, is refused (``STATUS.map_err``, ``IRQ_RAW.map_err``) and the previous map stays in
use; to change the map after initialization, stop the masters, wait until they have their
responses, write the shadow set and ``CTRL.map_apply``. An apply is also refused while a
refresh, ZQ calibration or low-power command of the controller's own waits in the scheduler:
repeat it. A shadow set that is not legal is refused every time. A timing set that breaks a
controller limit is refused at apply (``IRQ_RAW.timing_err``).

Quiesce and low power
---------------------

Each port has an AMBA Q-channel (``s_qreq_n[p]``, ``s_qaccept_n[p]``, ``s_qdeny[p]``,
``s_qactive[p]``) and the controller has one (``qreq_n`` ...). A port accepts quiesce when it has
no burst open and nothing outstanding, and denies it otherwise (after ``PWR0.q_timeout``
cycles); a quiesced port's core-side clock is gated when ``CTRL.cg_en`` is set. The controller
accepts quiesce when every port is idle, every queue, the write buffer and the ROB are empty;
then the ranks enter self-refresh and the request-side clocks stop. Power-down and
self-refresh are also entered automatically after the idle times of ``PWR0`` and ``PWR1``.
``doc/units/power.rst`` describes the states and handshakes. The Q-channel inputs are
synchronized inside; the outputs are synchronous to ``core_clk``.

Interrupt
---------

``irq`` is level, synchronous to ``core_clk``: the OR of ``IRQ_RAW & IRQ_EN``. Sources are listed
in ``doc/registers.rst`` (corrected and uncorrectable ECC errors with the logged address and
syndrome, poison, init done, training failure, address-map and timing-set errors, timing applied,
unknown initialization op, PHY initialization lost (``dfi_init_complete`` fell), controller-update
acknowledge time-out).

Per-port reset
--------------

A port may be reset alone: ``s_axi_aresetn[p]`` low, with ``s_axi_aclk[p]`` and ``core_clk``
running, resets port ``p`` while the other ports, the queues, the write buffer, the ROB and the
DRAM side run on. This is for SoCs that reset one subsystem (an image signal processor, a codec,
a display engine) while the others keep the memory busy. It takes precedence over the rule of
"Resets" above for the port resets; ``core_rst_n`` still resets the whole controller and every
port's crossing, so assert the port resets with it (transactions outstanding at a core reset
are lost).

What the subsystem sees: from two port-clock cycles after ``s_axi_aresetn[p]`` falls (the reset
synchronizer) AWREADY, WREADY, ARREADY, BVALID and RVALID of the port are low; they stay low
after the reset is released until the core side has finished the port's work in flight and
both sides of the crossing are empty: a few tens of core cycles when the port was idle, and at
most the time its outstanding reads take to return otherwise. No response for a transaction
issued before the reset is ever returned. A write burst issued before the reset is written to
DRAM as whole pieces (a piece is one visit of the burst to a line): a burst inside one line is
written whole or not at all; a longer burst whose data was cut by the reset can leave a prefix
of its pieces written, and a WRAP burst over several lines that starts inside a line visits
that line twice, so it can leave that line with its first visit (the upper part) only. Software of the subsystem re-initializes what it was writing.

Bring the port out of reset after its master is quiet (AXI4: VALID low during reset). The port's
Q-channel keeps running on the core clock: while the port drains, ``s_qactive[p]`` is high and a
quiesce request waits for the drain (or is denied at its time-out). A port reset while the port
is quiesced completes after the port is woken (QREQn high); ``s_qactive[p]`` asks for that.
``doc/units/axi_port.rst`` ("Port reset") gives the rule cycle by cycle.
