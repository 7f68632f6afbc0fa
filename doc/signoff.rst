Sign-off flow
=============

What ``make synth``, ``make pnr`` and ``make gls`` run, the constraints and budgets they use, the
timing exceptions and their reasons, and what was run on which commit. Every layout step is the
stock OpenROAD flow (ORFS, ``$FLOW_HOME``, platform asap7); the project adds configuration
files, one SDC, and scripts that read the flow's results. Times are picoseconds.

Targets
-------

``make synth`` (``syn/Makefile``: ``synth``)
   camera-soc, the main configuration, through Yosys (slang front end), floorplan and placement
   (the flow's ``place`` target: global placement, resizing, detailed placement), then
   ``syn/signoff_sta.tcl`` on ``3_place.odb`` with ``estimate_parasitics -placement``: the
   timing with placement wires, ideal clocks, slow corner (WC). ``syn/report.py placed``
   fails on negative setup slack. Hold is not judged before clock tree synthesis.

``make pnr`` (``syn/Makefile``: ``pnr``)
   doorbell-cam, the smallest shipped configuration, unit by unit (217,000 cells whole, past
   the 40,000-cell limit for one layout). ``syn/unit_params.py`` elaborates ``fl_ddrc`` with
   ``rtl/cfg/doorbell_cam.f`` in slang and lists every unit instance with the parameter values
   the top level passes it; instances of one module with equal parameters are one run (the
   AXI port of each port). The two address mappers have different parameters (the write
   mapper carries the line in its user field) and are two runs. Every unit runs from the one
   template ``syn/unit/config.mk`` (design name, run name, ``VERILOG_TOP_PARAMS`` and budget
   file set per unit by the Makefile) and the one SDC ``syn/fl_ddrc.sdc``, through the whole
   flow to routing and final extraction (``6_final.odb``, ``6_final.spef``), then
   ``syn/signoff_sta.tcl``: the routed database, the source SDC with the unit's budget file,
   the extracted parasitics, propagated clocks, setup and hold at WC and BC. The top-level
   glue (the reset and Q-channel synchronizers and the unit clock gate in ``fl_ddrc.v``, the
   port synchronizers and clock gates in ``fl_ddrc_port.v``, the command side's clock gates in
   ``fl_ddrc_cmd.v``) is not a unit and is not laid out by this target. ``PNR_UNITS=...`` runs some units; the verdict
   always covers every unit, so a unit not run fails the target.

``make netlist`` (``syn/Makefile``: ``netlist``)
   doorbell-cam whole through the flow's synthesis only; ``build/syn/netlist.v`` is its
   ``1_2_yosys.v``.

``make gls``
   ``dv/gls/check_macro_models.py`` (the macro models' check, below), ``make netlist``, then
   ``dv/gls/run_gls.py``: the netlist in Icarus with the platform's ASAP7 RVT cell models and
   ``empty.v``, the gate-level macro models (below), ``-gno-specify``, timescale 1ns/1ps, in
   the top-level testbench wrapper, no initial values (every flop starts at X). Before
   simulating, every cell type the netlist instantiates must have a definition (netlist, cell
   models or macro models) and every macro of ``syn/asap7_macros.txt`` a model; otherwise the
   run fails. The test ``dv/gls/test_gls.py`` checks that after the system reset every
   top-level output other than a data bus (``s_axi_rdata``, ``s_apb_prdata``,
   ``dfi_wrdata_pN``, ``dfi_wrdata_mask_pN``) is 0 or 1, then brings the controller up over
   APB and writes and reads back two beats through AXI port 0, the DFI, the DFI PHY model and
   the DDR4 device model (``dv/model``), then writes eight lines and reads them back with port
   0's RREADY held low for 300 core cycles: a line that arrives while the port cannot take it
   is stored in the ROB's line RAM (the macros of a netlist) and released from it later,
   where a line taken as it arrives bypasses the RAM, as the first read does. The scoreboard
   checks data and responses against the reference model. Icarus runs no concurrent
   assertions, so the wrapper's DFI checker instance is left out of this build, and the
   wrapper's arbiter grant record and occupancy counters (which read internal nets of
   ``fl_ddrc`` that a synthesized netlist does not keep) read 0; the test starts no grant
   monitor, and every read is issued after its write's B, so the reference model's
   time-window check gives each byte one expected value. ``dv/gls/run_gls.py --rtl`` runs the
   same test on the RTL (generic common cells) in the same harness: a check of the harness and
   of the RTL's reset values in minutes, not a gate-level result and not a target.

Gate-level macro models (``dv/gls/asap7_macros_gls.v``)
   The wrappers can instantiate the nine fakeram7 and three fakeregfile macros of
   ``syn/asap7_macros.txt``; the flow keeps them as black boxes, so the netlist instantiates
   them (doorbell-cam: the four fakeregfile_64x64 of the ROB line RAM; camera-soc: eight
   fakeregfile_64x64 and six fakeram7_64x256). The harness simulates each with its own model,
   written from the macro's LEF pins and Liberty memory, clock and setup/hold groups: fakeram7
   one port, whole-word write, one-cycle read; fakeregfile one write and one read port, bit
   write mask (active high assumed); read data held when not read. Known inputs give no X; an
   X enable, address or mask bit, or a possible clock edge, gives X in every bit it may have
   changed (memory words and read data), and a fakeregfile read of the word written at the
   same edge gives X where the write changes it. Inputs are sampled as they were 1 ps before
   the clock edge, so that a zero-delay netlist's flops, and a clock that arrives some delta
   cycles late, give the clocked result. The file is named in no RTL list and defines the
   same module names as ``rtl/tech/asap7/asap7_sim.f`` (the RTL models), so the two cannot be
   compiled together. ``dv/gls/check_macro_models.py`` checks the models: the pins of every
   model against the macro's LEF; ``dv/gls/fl_ram_models_tb.v``, the ASAP7 wrapper tiled onto
   the models against the generic RAM of ``rtl/common`` on 3,000 cycles of random traffic, for
   15 sizes that together tile onto all twelve macros (each size names the macro it must
   tile onto); ``dv/gls/fl_ram_models_xtb.v``, 31 directed checks of hold, X and same-edge
   behaviour on fakeram7_64x21 and fakeregfile_32x46.

Control outputs after reset
   The AXI B and R payload comes from the storage of the port's asynchronous FIFO, which is
   not reset (datapath). ``s_axi_bid``/``bresp`` and ``s_axi_rid``/``rresp``/``rlast`` are
   forced to 0 while their VALID is low (one AND level after the FIFO's read mux, same cycle,
   no added latency); ``s_axi_rdata`` is data and is not masked. ``dfi_address_pN``,
   ``dfi_bank_pN`` and ``dfi_bg_pN`` are loaded only on phases with a command (they hold
   their value under deselect) and are reset to 0. The data buses stay enable-only.

``make -C syn clock-gating``
   ``syn/clock_gating.tcl`` in Yosys on the RTL of each configuration (generic common cells,
   ``read_slang``, processes and memories mapped to flops, every flop split into bits): the flop
   bits whose clock pin is driven by each ``fl_clk_gate`` instance, against all flop bits
   (port-clock and APB-clock flops included). Reports in ``build/syn/clock_gating_<config>.txt``.

``make budgets`` (``syn/Makefile``: ``budgets``)
   regenerates ``syn/budgets/doorbell_cam/`` with ``syn/unit_budgets.py``;
   ``PNR_CONFIG=camera_soc`` writes ``syn/budgets/camera_soc/`` from the camera-soc top level.

``make -C syn place-<unit>`` (``syn/Makefile``: ``PLACE_RULE``)
   one unit of ``PNR_CONFIG`` (doorbell-cam unless set) through the flow's synthesis,
   floorplan and placement, then ``syn/signoff_sta.tcl`` on ``3_place.odb`` (placement wires,
   ideal clocks, WC) with the unit's budget file, and ``syn/report.py placed``: the timing of a
   unit after placement, as ``make synth`` times camera-soc, before a layout or for a
   configuration ``make pnr`` does not lay out.

Run settings of one unit
   ``syn/unit/<run name>.mk``, where it exists, is included by the unit template and holds that
   run's own settings with their reasons. ``camera_soc_fl_sched.mk``: hierarchical synthesis
   (``SYNTH_HIERARCHICAL = 1``, ``SYNTH_MINIMUM_KEEP_SIZE = 1000``), so that ABC maps each
   module of the scheduler above 1,000 NAND2 equivalents on its own (see the runs below).
   ``make synth`` uses the same two settings in ``syn/camera_soc/config.mk``. A kept module is
   mapped without logic from its neighbours (no constant or logic crosses its ports in ABC);
   OpenROAD flattens the netlist when it reads it, and resizing and buffering then work across
   the former boundaries.

Configurations of the runs
--------------------------

``syn/asap7.mk`` holds what every run shares: slang front end, ``SYNTH_ARGS = -noabc``,
NLDM libraries of both corners with the macro views of ``syn/asap7_macros.txt``, an empty
``ADDER_MAP_FILE``, 40 % core utilization (units of 14,000 and 19,000 cells of this design
routed with no DRC violation there), ``MACRO_PLACE_HALO = 2 2``. The clock of the flow's
synthesis is the core clock (2,500 ps). Units and doorbell-cam are timed at WC (slow) and BC
(fast); camera-soc at WC.

Constraints (``syn/fl_ddrc.sdc``)
---------------------------------

Clocks: core and DFI clock 2,500 ps (400 MHz), one clock per AXI port, 2,000 ps (500 MHz), APB
clock 10,000 ps (100 MHz), from the statement of work. A unit's core clock port is ``clk``; a
port unit's AXI clock is ``s_axi_aclk0``.

Top-level ports (``make synth``, ``make netlist``): every input and output has a maximum
external delay of 20 % of the period of its interface's clock (AXI signals of port p against
port p's clock, APB against the APB clock, everything else against the core clock), a minimum
input delay of 0 and a minimum output delay of -200, a driving cell on every input
(``BUFx2_ASAP7_75t_R``, ``BUFx4_ASAP7_75t_R`` on resets and ``test_en``) and a load on every
output (19.4 fF, 9.7 fF on DFI), per interface as ``doc/integration.rst`` ("Clocks") gives them
(``fl_if`` in the SDC). A chip port of no interface stops the SDC with an error.

Unit ports (``make pnr``): each port has a budget from ``syn/budgets/<config>/<unit>.txt``, the
share of the cycle that the rest of the top level uses at that port. ``syn/unit_budgets.py``
reads the top level flattened by Yosys (generic cells, ``techmap``: two-input gates and
multiplexers), in which slang keeps every unit port as a net named ``<instance>.<port>``, and
counts logic levels (a gate is one level, inverters and buffers none):

- input: the most levels from any flop output or chip input to the port's net;
- output: the most levels from the port's net to any flop input or chip output.

A budget is 250 + 30 x levels: 250 is the registered boundary (clock-to-Q of DFFHQx4 at the
slow corner, about 60, plus 190 for the wire and repeaters between two units, a route of about
300 um, the side of the doorbell-cam core at 40 % utilization; on the receiving side setup,
about 40, plus the same wire). A path from or to a chip port starts from that port's own 20 %
budget plus the wire. The worst bit of a bus gives the bus's budget; a budget is capped at 60 %
of the port clock's period and the generator lists each capped port (a boundary whose two
sides need more than a cycle is a design problem, not a budget). A port tied off or unconnected
at the top level gets the registered budget. 30 per level: on the placed ``fl_sched``
(doorbell-cam) the worst internal path is 28 mapped cells in about 1,900, 68 a mapped cell, and
a mapped cell of this netlist (AO221, OA31, OR5, ...) stands for two to three generic levels.
The arrival seen at an input also contains a path that leaves the same unit and comes back
through the top level's logic; that only makes the budget larger.

Neighbour clock latency: a unit run alone builds its own clock tree, and its flops see the
clock 140 to 160 later than the ideal edge (measured after clock tree synthesis on units of this
design); the neighbour's flops are just as late. So every input delay is the budget plus 150
(the neighbour launches 150 late) and every output delay the budget minus 150 (it captures 150
late). For hold, an input changes no earlier than 150 after the edge (clock-to-Q taken as 0)
and an output must hold until 150 after it (the neighbour's hold time taken as 0).

Chip-facing unit ports: a unit port with a combinational path from or to a chip port (any
path, not only the worst) is listed after the budgets as ``chip in|out PORT CHIP_PORT...``. It
keeps its budget's maximum delay and takes the chip interface's minimum delay (0 on an input,
-200 on an output, against the unit's clock pin, without the neighbour latency), driving cell
and load, so that the pins are signed off with the top level's figures. In doorbell-cam these
are ``fl_axi_port`` (every AXI signal), ``fl_dfi`` (the DFI command, write and read data
phases), ``fl_init`` (init and update handshakes), ``fl_power`` (Q-channels, low-power
handshake, ``dfi_frequency``, ``dfi_init_start`` and ``dfi_init_complete``, ``test_en``),
``fl_regs`` (APB, ``irq``, ``test_en``, and ``cfg_lp_wakeup``, which reaches
``dfi_lp_wakeup`` through ``fl_power``) and ``fl_sched`` (``pwr_req_valid``, reached from
``dfi_lp_ack`` through ``fl_power``).

Timing exceptions
-----------------

There are two, both on the clock crossings, and no other:

``set_max_delay <faster period> -from A -to B -ignore_clock_latency`` for every pair of clocks
   Every crossing goes through ``fl_sync_bit``, ``fl_fifo_async`` (Gray pointers, one bit changes
   per write or read, the storage read by the other side written a cycle before the pointer
   moves) or ``fl_cdc_handshake`` (data held stable while a toggle crosses). Such a path is not
   synchronous; bounding it by the faster period bounds the skew of the Gray pointer bits and
   keeps held data settled before the toggle is seen.
``set_false_path -hold`` between clocks
   Hold has no meaning between unrelated clocks; the synchronizer's first stage resolves.

The Q-channel requests and the resets are asynchronous and synchronized at the input; they are
still given an input delay, which bounds the path to the first synchronizer stage.

Verdict (``syn/report.py``)
---------------------------

One row per run: cells, flops and area from synthesis (for a hierarchical run the totals of
its design hierarchy), worst setup and hold slack per corner,
router DRC violations, unrouted nets, flow wall time (the sum of the elapsed times the flow
logs). A routed run fails on negative worst setup or hold slack at either corner, a DRC
violation (the router's final report ``5_route_drc.rpt`` and its metric must agree), an
unrouted net (a signal net with two or more pins and no wire), a missing report or value, or a
line of ``signoff.txt`` or of the DRC report it does not recognize. A unit not run fails. The
worst five paths per corner and check follow the table.

RAM macros and area
-------------------

``rtl/tech/asap7/fl_ram_sp.v`` and ``fl_ram_1r1w.v`` choose, at elaboration and per instance,
flops or a macro tiling, whichever has the smaller area; an array of more than 4,096 bits always
takes macros (the flow keeps no larger array in flops, ``SYNTH_MEMORY_MAX_BITS``). The two
areas, in the wrappers' constants:

- Flops: bits x (0.365 + 0.340) um2. 0.3645 um2 is DFFHQx4_ASAP7_75t_R in the ASAP7 RVT SS
  Liberty (the stock flow maps every flop to it); 0.340 um2 per bit is the write-enable and
  read multiplexer logic, the upper end of what Yosys with ABC mapping to the same SS libraries
  (the flow's dont-use list) gave for the generic flop arrays: fl_ram_sp 8 x 256 0.294 um2,
  fl_ram_1r1w 8 x 256 0.344 um2, fl_ram_1r1w 16 x 256 0.332 um2 of logic per bit (total
  1,442.7, 1,544.2 and 2,944.6 um2 with the flops; one-off runs of ``synth -flatten``,
  ``dfflibmap``, ``abc`` and ``stat -liberty``, not part of a make target).
- Macros: the tiling the wrapper already picks (``best_macro``): for each macro size
  ``ceil(DEPTH / depth) x ceil(WIDTH / width)`` macros, each its LEF footprint with the 2 um
  halo on every side (``MACRO_PLACE_HALO``) plus 200 um2 for power straps and pin access.
  ``fl_ram_sp`` tiles from the fakeram7 one-port macros, ``fl_ram_1r1w`` from the fakeregfile
  1R1W macros.

Both sides leave out the read register: the flop array has one (``rdata_reg``) and the tiling
has its hold register. Both areas enter the die the same way (the flow sizes the core from the
total area and ``CORE_UTILIZATION``), so they are compared directly; the halo counts against
the macros. Breakeven at 256 bits of width: about 2,970 bits (11.6 lines) for ``fl_ram_sp``
against one fakeram7_64x256, about 3,380 bits (13.2 lines) for ``fl_ram_1r1w`` against four
fakeregfile_64x64.

The arrays of the two configurations (``fl_ram_sp`` and ``fl_ram_1r1w`` instances; the FIFOs
are flop arrays of ``fl_fifo_sync``, not RAM wrappers):

============================== ============ ========== =========================== =========
Array                          Depth x      Flops      Cheapest macro tiling       Choice
                               width        (um2)      (um2)
============================== ============ ========== =========================== =========
doorbell-cam ROB line RAM      16 x 256     2,887.7    4 x fakeregfile_64x64,      macros
(``fl_rob`` ``u_ram``, 1R1W)                           2,382.0
doorbell-cam write buffer      8 x 256      1,443.9    1 x fakeram7_64x256,        flops
banks 0 and 1, landing RAM                             2,092.3
(``fl_wbuf_data``, one-port)
camera-soc ROB line RAM        64 x 512     (above     8 x fakeregfile_64x64,      macros
                                            4,096 b)   4,764.0
camera-soc write buffer banks  32 x 512     (above     2 x fakeram7_64x256,        macros
0 and 1, landing RAM                        4,096 b)   4,184.6 each
============================== ============ ========== =========================== =========

The choice was read back from Yosys (``read_slang --keep-hierarchy`` of ``rtl/tech/asap7/asap7.f``
and ``rtl/fl_ddrc_core.f`` with the macro Liberty views as black boxes, ``hierarchy -check``,
``select -list t:fake*``): doorbell-cam has the four fakeregfile_64x64 of the ROB and no other
macro; camera-soc has eight fakeregfile_64x64 (ROB) and six fakeram7_64x256 (two per write
buffer RAM), as before. The doorbell-cam ROB had its line RAM in flops before (4,096 bits, one
under the old threshold of 4,097). Flop bits at doorbell-cam from Yosys (the ASAP7 list as
above, ``synth -top fl_ddrc -run :fine``, ``memory_map``, ``opt -fast``, ``stat -width``,
hierarchy kept; the bits of every ``$*dff*`` cell summed per unit instance): ROB 7,603 before,
3,508 after (the 4,096 bits of the line RAM leave, the tiling adds its read-pending flag);
whole design 42,059 before, 37,964 after. These are RTL-level counts, not the stock flow's
(which removes some flops in later optimization). The tiling and the area constants are in
``rtl/tech/asap7/fl_ram_tiling.vh``, included by both wrappers (``rtl/tech/asap7/asap7.f`` names
its folder as an include directory). Layout of a unit with macros (``make pnr`` of the ROB at
doorbell-cam) has not been run.

Simulation: ``dv/run.py`` builds the generic RAMs of ``rtl/common`` (``rtl/fl_ddrc.f``), which
this choice does not touch. The macro path of the wrappers has behavioural models of the macros
(``rtl/tech/asap7/sim``); it was simulated at doorbell-cam by replacing the generic RAMs with the
wrappers (``dv/run.py -c doorbell_cam --replace`` copies of ``fl_ram_sp.v`` and
``fl_ram_1r1w.v`` with ``fl_ram_tiling.vh`` pasted in, as the runner has no include option for
that folder, ``--extra`` the two macro helpers and every model of ``rtl/tech/asap7/sim``):
test_smoke, test_random, test_rready_hold, test_fill_wait, test_ecc, test_wbuf_perf,
test_race_drain, test_race_rmw and test_strobes passed, with the RAM checkers bound to the
wrappers. That run is not part of ``make test``.

Runs and results
----------------

Runs were made on a machine shared with other jobs (load 25 to 65 on 8 cores), so wall times
are long. Times in minutes. A run that names its commit used that RTL; every other run below used
the RTL of commit 56b78ac (the sign-off scripts changed after it, the RTL did not).

``make -C syn place-fl_power NUM_CORES=2`` (doorbell-cam, the chip-pin constraints)
   1,353 cells, 218 flops; ``3_place`` timing at WC (placement wires, ideal clocks): worst
   setup +786.1, no setup violation; worst hold -57.9, 34 endpoints, 22 of them chip-facing
   outputs held for 200 (``dfi_frequency``, Q-channel, low-power outputs), the others internal
   ports. At the pins (an OpenROAD query of the same database and constraints, by the flow's
   ``make run``, not a project target): chip inputs setup +825.3, hold +5.2; chip outputs setup +1,486.0, hold
   -57.9; flop to flop hold +101.9. With ideal clocks a registered output misses a 200 hold by
   less than the launching flop's clock insertion delay (140-160): the flow repairs hold after
   clock tree synthesis, which this target does not run; no layout of this unit was run with
   these constraints.

``make -C syn place-fl_sched PNR_CONFIG=camera_soc NUM_CORES=2`` (RTL of commit 3ba9e4e)
   The scheduler at camera-soc with hierarchical synthesis (``syn/unit/camera_soc_fl_sched.mk``)
   and the budgets of ``make -C syn budgets PNR_CONFIG=camera_soc``; machine load 30 to 55.
   Synthesis finished: 90 min wall (Yosys ``1_2_yosys``: 32 min of processor time, 35 % of
   a core on average), 151,262 cells, 1,597 flops (all DFFHQx4), 16,437.8 um2. ABC mapped
   each kept module on its own: the two column groups of the queues (``fl_sched_group``,
   23,505 cells each) 13 and 17 min, the queues' own logic (``fl_sched_queue``, about 5,300
   cells each besides the groups) 22 and 13 min, the history unit 3 min, the eight
   ``fl_sched_oldest`` and the row pick under a minute each; the top, bank summaries and
   column picks were mapped before 18:59 UTC (not timed one by one; synthesis started at
   18:39). Flattened, the same mapping had not finished after 3.5 hours (below).

   Timing of the synthesized netlist (``syn/signoff_sta.tcl`` at stage ``1_synth``: no wires,
   ideal clocks, WC, the camera-soc budgets): worst setup slack -452.0, 339 failing endpoints,
   TNS -53,753.6. No flop-to-flop path fails: every failing path starts or ends at a port of
   the unit (its budget), and the worst flop-to-flop path has +74.3 before any wire. The worst
   five paths:

   ======== ======================== ====================== ====== ==============================
   slack    start                    end                    cells  through
   ======== ======================== ====================== ====== ==============================
   -452.0   ``wq_fill_rd[14]`` (in,  ``u_wq.rw_key[4]``     34     ``fl_sched_queue.v`` rdcls_n
            budget 1,360 + 150)                                    (192), class priority
                                                                   key_any/key_best (395-409),
                                                                   ``fl_sched_oldest`` (32-entry
                                                                   age matrix), key_sel mux
                                                                   (431-439), rw_key (505)
   -438.0   ``wq_fill_rd[6]``        ``u_wq.rw_key[1]``     32     the same
   -430.5   ``wq_fill_rd[14]``       ``u_wq.rw_key[3]``     33     the same
   -405.9   ``wq_fill_rd[14]``       ``u_wq.rw_bank[6]``    32     the same, bank_sel mux (438),
                                                                   rw_bank (508)
   -405.9   ``wq_fill_rd[14]``       ``u_wq.rw_bank[5]``    32     the same
   ======== ======================== ====================== ====== ==============================

   Worst flop-to-flop paths (all five from ``col_phase_reg``, ``fl_sched.v`` 952): +74.3 to
   ``row_rank_cmd_reg`` (54 cells: the back-to-back codes ``b2b`` of the bus phase,
   ``fl_sched.v`` 283-289, the second-stage column pick in ``fl_sched_colq`` and
   ``fl_sched_colpick``, the row pick in ``fl_sched_rowpick``, ``rp_rank_cmd`` 916, register
   958), +100.6 to ``cmd_row_type[2]`` and +100.7 .. +100.8 to ``cmd_row_bank`` (53 cells
   each, the same route). At about 20 ps of wire per cell after placement (the doorbell-cam
   scheduler lost 660 ps on a 45-cell path) these would fail by several hundred ps (an
   estimate, not measured). The worst input paths take 1,390 to 1,430 inside the unit after a
   budget of 1,360 + 150 at ``wq_fill_rd`` (``fl_wrq`` ``q_fill_rd``: 37 levels on the write
   queue's side, and 70 on the scheduler's side in the generic estimate): ``make budgets``
   lists 146
   ``fl_sched`` ports whose boundary needs more than the cycle on both sides together in the
   generic estimate (477 ports in all at camera-soc).

   The flow's floorplan timing repair started from -452.0 and stood at -385.2 after 2,300
   passes (20:12 to 20:44 UTC), when the run stopped; placement and the ``3_place`` timing
   were not reached, so the scheduler at camera-soc has no timing after placement. The input
   path behind the worst endpoints was changed in the RTL after this run: the scheduler
   registers ``wq_fill_rd`` at its input (commit e299165; the fill's read class one cycle
   late). The unit was not synthesized or timed again after that change. (The target was restarted once after synthesis: RTL files outside the
   scheduler had been edited meanwhile, so the flow would have synthesized again; its
   canonical RTLIL was regenerated, same size to the byte, and the synthesis results were
   kept by refreshing their time stamps.)

``make -C syn budgets PNR_CONFIG=camera_soc`` (RTL of commit 3ba9e4e)
   18 budget files in ``syn/budgets/camera_soc/``, 104 ports capped at 60 % of their period,
   477 ports over the cycle in the generic estimate (146 of ``fl_sched``, 136 of ``fl_rdq``,
   83 of ``fl_wrq``, 61 of ``fl_refresh``, 16 of ``fl_wbuf``, 14 of ``fl_dfi``). 32 min
   flattening in Yosys at the machine's load.

``make synth`` (camera-soc whole): not run; estimate
   About 600,000 cells, four times the scheduler. With hierarchical synthesis (now in
   ``syn/camera_soc/config.mk``) ABC time grows with the size of the kept modules, not with
   the design: about 4 x 32 = 130 min of processor time, 2 to 2.5 hours on a quiet machine and
   about 6 hours at the load of that run. Placement of 600,000 cells needs about 18 GB, which
   does not fit beside the two layout runs on this 23 GB machine. Not started.

``make pnr`` on the RTL of this tree (doorbell-cam, the budgets and constraints of this tree)
   Sixth attempt. This tree changes the RTL of ``fl_refresh`` and ``fl_power`` (no
   self-refresh entry with a refresh at the postponement limit owed), ``fl_rob`` and
   ``fl_dfi`` (decoded indexes reset, for ``make gls``), and ``make -C syn budgets`` moves
   ports of ``fl_axi_port``, ``fl_dfi``, ``fl_power``, ``fl_rdq``, ``fl_regs``, ``fl_rob``,
   ``fl_sched``, ``fl_scrub``, ``fl_wbuf`` and ``fl_wrq`` by one level (30 ps; ``fl_regs``
   ``cfg_ref_postpone_max`` by four: ``fl_refresh`` forms ``force_at_m1_reg`` from it). Units
   whose RTL, budget file and constraints are this tree's and whose earlier layout passes:
   ``fl_init``, ``fl_arb``, ``fl_arb_bw``, ``fl_arb_admit``, both address mappers,
   ``fl_bank``. ``fl_wbuf`` (the fifth attempt's placement, clock tree and global route,
   resumed from there alone, NUM_CORES=4): detailed routing needed 20.6 GB at its peak, left
   18,486 violations after its first pass and 4,284 after its second (48 minutes of that
   pass), and was stopped in its third at 4,118 to free the machine for the suite; no routed
   result. Run with this tree (NUM_CORES=2, side by side, each from a clone):

   ================================ ======= ======= ========== ========== ======== ======== ====
   Unit                             cells   flops   setup WC   setup BC   hold WC  hold BC  min
   ================================ ======= ======= ========== ========== ======== ======== ====
   fl_power                         1,362   221     +569.1     +810.9     +35.3    +11.6    9
   fl_refresh                       1,279   98      +789.6     +992.2     +78.2    +17.9    9
   ================================ ======= ======= ========== ========== ======== ======== ====

   Both routed with no DRC violation and no unrouted net. The other units (``fl_regs``,
   ``fl_dfi``, ``fl_axi_port``, ``fl_rob``, ``fl_sched``, ``fl_rdq``, ``fl_scrub``,
   ``fl_wrq``) were not run again with this tree. The target fails.

``make pnr`` on the RTL of commit 905c515 (doorbell-cam, the budgets and constraints of that tree, NUM_CORES=1 to 3)
   Fifth attempt, after the ROB's forward credit became a compare of the forward FIFO's level
   (``fl_rob``; ``make -C syn budgets`` regenerated: ``fl_wbuf`` fwd_credit, ``fl_rdq``
   fwd_req_ready and ``fl_arb_admit`` rdq_rel_fwd loosened, the other budget figures
   unchanged), the first-cycle rule after an SRX (``fl_power``), the ZQCS before an unforced
   REF (``fl_sched``) and the port's stop re-arming (``fl_axi_port``). Unit runs side by side
   from copies of the tree, up to five at once; a run whose detailed routing would have
   outgrown the machine's 23 GB beside the others was stopped and, where noted, restarted
   from its global route. Routed and passing:

   ================================ ======= ======= ========== ========== ======== ======== ====
   Unit                             cells   flops   setup WC   setup BC   hold WC  hold BC  min
   ================================ ======= ======= ========== ========== ======== ======== ====
   fl_regs                          35,761  5,576   +616.8     +868.8     +62.0    +10.3    234
   fl_dfi                           30,347  5,034   +469.6     +623.0     +44.9    +0.03    154
   fl_axi_port (one of two ports)   23,368  4,455   +299.1     +753.5     +45.5    +3.6     129
   fl_rob                           17,164  2,971   +498.2     +944.4     +41.7    +23.2    108
   fl_sched                         18,625  798     +358.5     +899.3     +52.6    +3.2     138
   fl_power                         1,354   220     +545.9     +804.7     +32.8    +13.8    25
   fl_arb_admit                     465     31      +442.7     +544.7     +97.1    +27.2    11
   fl_rdq                           2,798   387     +284.5     +456.5     +71.3    +13.7    43
   ================================ ======= ======= ========== ========== ======== ======== ====

   ``fl_dfi``'s worst hold at BC is +0.03 ps (``dfi_wrdata[134]``, a registered output held
   for the chip-pin minimum). ``fl_rob``'s worst setup path is now ``rd_rob_idx[3]`` to the
   response line register (+498.2 at WC; the fourth attempt's -67.4 to ``fwd_credit`` is
   gone: ``fwd_credit`` starts at the level register, +944.4 at BC). ``fl_rob`` was restarted
   from its global route once, ``fl_regs`` from its global route after its first detailed
   route was stopped for memory (its flow minutes count both); its worst setup path is the
   active timing set's register to ``cfg_timing`` at WC (+616.8), and its APB-domain paths,
   timed against the 10,000 ps APB clock, have more than +2,300.
   ``fl_axi_port`` was restarted from its global route once (its flow minutes count the
   second run from there).
   ``fl_wbuf`` (60,529 cells, 9,764 flops): synthesis, floorplan, placement, clock tree and
   global route done (the flow's estimate after global route: no negative setup slack, worst
   +255.0); detailed routing stopped for memory twice (at 1.0 and 5.6 GB, with ``fl_regs`` at
   12 GB beside it) and not finished, so it has no routed result. The other units' passing
   layouts are those of the fourth attempt and earlier (their RTL, budget figures and
   constraints are this tree's: ``fl_init``, ``fl_arb``, ``fl_arb_bw``, ``fl_scrub``, whose
   source changed in comments only, the two address mappers, ``fl_wrq``, ``fl_bank``,
   ``fl_refresh``). The target fails (``fl_wbuf``).

``make pnr`` on the RTL of commit ac65c25 (doorbell-cam, that commit's budgets and constraints, NUM_CORES=2)
   Fourth attempt, after the scrubber's quiesce hold (``fl_scrub``, ``fl_power``), the
   arbiter's pointer per class (``fl_arb``) and the chip-pin constraints (section
   "Constraints"). Unit runs side by side from copies of the tree, up to seven at once on 8
   cores and 24 GB; every run's sign-off step (``syn/signoff_sta.tcl``) read this tree's SDC
   and budget files (``make -C syn budgets`` after the RTL changes; the budget files of runs
   started before the regeneration were replaced before their sign-off step, the layouts
   themselves placed and routed with the earlier values, which differ by one to three logic
   levels). Routed and passing (``syn/report.py routed``: every net routed, router DRC report
   empty, setup and hold met at WC and BC; worst slack in ps; flow minutes from the flow's
   logs):

   ================================ ======= ======= ========== ========== ======== ======== ====
   Unit                             cells   flops   setup WC   setup BC   hold WC  hold BC  min
   ================================ ======= ======= ========== ========== ======== ======== ====
   fl_init                          3,058   153     +746.6     +966.4     +64.1    +13.5    34
   fl_power                         1,331   219     +531.4     +797.0     +28.9    +14.5    22
   fl_scrub                         1,116   50      +469.6     +621.3     +90.3    +18.9    17
   fl_arb_admit                     465     31      +442.7     +544.7     +97.1    +27.2    8
   fl_arb                           4,764   669     +173.2     +648.8     +36.6    +12.0    72
   fl_arb_bw                        1,819   145     +364.1     +504.7     +62.7    +15.7    11
   fl_rdq                           2,798   387     +283.6     +456.3     +66.9    +12.2    21
   fl_sched                         18,638  798     +422.5     +940.9     +44.6    +6.9     153
   fl_axi_port (one of two ports)   23,299  4,455   +404.1     +759.0     +47.3    +5.7     157
   ================================ ======= ======= ========== ========== ======== ======== ====

   ``fl_arb`` grew from 2,646 cells and 471 flops (the 6d75c21 run) with the pointer per
   class; its worst setup path is the write grant, ``wr_req_valid[1]`` to ``wr_req_ready[1]``
   (+173.2 at WC). Routed and failing: ``fl_rob`` (16,970 cells, 2,971 flops, four
   fakeregfile_64x64; 165 minutes): every net routed, no router DRC violation, hold met,
   setup at BC +368.5, setup at WC -67.4 on one endpoint, the combinational path from
   ``rd_rob_idx[0]`` (the DFI datapath's read return) to ``fwd_credit`` (the write buffer's
   forward credit), the boundary that ``make budgets`` lists at 3,040 ps through it. Its first
   run stopped in the flow's GDS merge (no GDS view of fakeregfile_64x64; ``GDS_ALLOW_EMPTY``
   in ``syn/asap7.mk`` now covers it) and was finished from its routed database. Not
   finished: ``fl_dfi`` (30,347 cells) and ``fl_regs`` (35,761 cells), stopped at the start of
   detailed routing to keep the machine's memory for the other routes (a first
   ``fl_axi_port`` route was ended by the kernel's out-of-memory killer at 6.8 GB, with six
   routes running, and was restarted from its global route). Not run: ``fl_wbuf``, 60,529 cells
   and 9,764 flops after synthesis (its line storage in flops), more than the 40,000 cells at
   which the statement of work splits a layout into units; its placement and routing are
   estimated at about 18 GB on ASAP7, which the other routes left no room for. With the units of earlier attempts whose RTL, budget file and constraints are this
   tree's (both address mappers and ``fl_wrq`` of 6d75c21, ``fl_bank`` and ``fl_refresh`` of
   fea828d), 14 of the 18 units have a passing layout of this tree. The target fails.

``make pnr`` on the RTL of commit fea828d (doorbell-cam, that commit's budgets, NUM_CORES=2 or 3)
   Third attempt. Unit lists side by side from a copy of the tree (up to four at once, beside
   other simulations; load 20 to 40 on 8 cores). Every unit now places its clock pin alone
   (``syn/unit/clock_pin.tcl``, ``PRE_IO_PLACEMENT_TCL`` of ``syn/unit/config.mk``): the two
   router DRC violations that ``fl_init`` kept in both earlier attempts, and the same two
   that ``fl_refresh`` showed in this one, were Metal Spacing on M4 between the clock net
   and the data pins placed on the tracks beside the clock pin. The budget files were
   regenerated first (``make -C syn budgets``: ``fl_power`` and ``fl_regs`` had a ``test_en``
   port without a budget and stopped in synthesis). Routed and passing in this attempt
   (``syn/report.py routed``: every net routed, router DRC report empty, setup and hold met
   at WC and BC; worst slack in ps; flow minutes from the flow's logs):

   ================================ ======= ======= ========== ========== ======== ======== ====
   Unit                             cells   flops   setup WC   setup BC   hold WC  hold BC  min
   ================================ ======= ======= ========== ========== ======== ======== ====
   fl_rdq                           2,798   387     +285.1     +456.6     +63.2    +12.2    43
   fl_init                          3,058   153     +747.1     +966.3     +62.7    +16.1    42
   fl_power                         1,353   218     +627.7     +933.0     +30.3    +13.5    24
   fl_arb_bw                        1,819   145     +395.9     +518.4     +63.0    +14.3    27
   fl_bank                          20,074  1,638   +664.4     +975.7     +46.1    +7.8     116
   fl_axi_port (one of two ports)   23,299  4,455   +526.4     +793.7     +51.1    +3.0     149
   fl_refresh                       1,214   92      +803.2     +998.6     +78.2    +13.1    9
   fl_sched                         18,638  798     +420.4     +941.5     +45.2    +7.0     90
   ================================ ======= ======= ========== ========== ======== ======== ====

   ``fl_rdq`` and ``fl_init`` ran on the budget files before the regeneration: ``fl_rdq``'s
   file did not change, ``fl_init``'s one output budget became 30 ps looser. ``fl_power``'s
   result files were removed before this page was written (its figures are the report's line
   as printed then). With the six units of the 6d75c21 attempt whose RTL has not changed
   (``fl_arb_admit``, ``fl_scrub``, both address mappers, ``fl_wrq``, ``fl_arb``; the new
   budgets of ``fl_scrub`` are looser), 14 of the 18 units have a passing layout of that
   commit's RTL (``fl_refresh`` re-run with the regenerated budget file; an earlier run had used
   one 900 ps looser on ``ref_force``). ``fl_sched`` ran from a copy of a tree with changes that
   did not land: its RTL is this tree's and its budget file differs from this tree's only in
   the logic-level comments (every budget value is the same). ``fl_regs`` was in the flow when
   this entry was written; ``fl_dfi``, ``fl_rob`` and ``fl_wbuf`` were started on RTL that did
   not land and stopped. The target fails: 4 units without a routed result of this tree.
   These layouts were timed before the chip-facing ports took the chip interfaces' minimum
   delays, driving cells and loads (section "Constraints"): ``fl_init``, ``fl_power``,
   ``fl_axi_port`` and ``fl_sched`` have such ports and have no layout signed off with the
   present constraints; the budget files of the other ten did not change.

``make pnr`` on the RTL of commit 6d75c21 (doorbell-cam, that commit's budgets, NUM_CORES=2)
   Two unit lists side by side from a copy of that commit (a third for a re-run and two more
   units later), started 23:24 UTC; every run was paused (SIGSTOP) while the two ``.ci/run``
   of the day ran (01:44 to 02:22 and 02:25 to 03:05 UTC). Routed and passing
   (``syn/report.py routed``: every net routed, router DRC report empty, setup and hold met
   at WC and BC; worst slack in ps; cells and flops after synthesis; flow minutes summed from
   the flow's logs):

   ================================ ======= ======= ========== ========== ======== ======== ====
   Unit                             cells   flops   setup WC   setup BC   hold WC  hold BC  min
   ================================ ======= ======= ========== ========== ======== ======== ====
   fl_arb_admit                     465     31      +471.3     +573.6     +96.1    +28.0    4
   fl_refresh                       1,145   92      +1411.4    +1791.4    +69.9    +18.2    8
   fl_scrub                         1,072   48      +481.2     +857.0     +96.2    +19.5    11
   fl_addr_map (read)               812     61      +756.8     +965.3     +67.0    +19.0    13
   fl_addr_map (write)              1,733   344     +716.6     +942.9     +49.7    +15.7    30
   fl_arb_bw                        1,819   145     +396.2     +518.3     +63.2    +13.0    17
   fl_wrq                           2,981   401     +487.7     +561.2     +66.1    +11.9    67
   fl_arb                           2,646   471     +247.8     +699.6     +31.4    +13.4    118
   ================================ ======= ======= ========== ========== ======== ======== ====

   The write-side address mapper first stopped in clock tree synthesis: its hold repair (345
   endpoints, nearly all registered payload outputs of a unit whose own clock tree is short)
   reached the resizer's cap of 20 % inserted buffers (RSZ-0060); it passed with the cap
   raised for that run (``syn/unit/doorbell_cam_fl_addr_map__u_map_wr.mk``, 690 hold
   buffers). Routed and failing: ``fl_init`` (3,058 cells, 153 flops), two router DRC
   violations left at the end of detailed routing (179 minutes of flow), timing met (setup
   +748.1 WC, hold +12.4 BC); the run of 7421e85 stopped with the same two violations (not
   analysed). ``fl_bank`` was stopped in detailed routing (3,517 violations in its first pass at 03:47
   UTC); ``fl_rdq`` and ``fl_power`` had started and were stopped (the machine was needed for the ``.ci/run``;
   ``fl_power``'s RTL has changed since). Not reached: ``fl_axi_port``,
   ``fl_dfi``, ``fl_rob``, ``fl_power``, ``fl_regs``, ``fl_sched``, ``fl_wbuf``. Since 6d75c21
   the RTL of ``fl_refresh``, ``fl_power``, ``fl_regs``, ``fl_sched`` (split into submodules,
   proved equivalent at doorbell-cam), ``fl_rob`` (line RAM in four fakeregfile_64x64
   macros), ``fl_axi_port`` and the top level changed; the RTL and budgets of
   ``fl_arb_admit``, ``fl_scrub``, both address mappers, ``fl_arb_bw``, ``fl_wrq``, ``fl_init``
   and ``fl_arb`` did not (budget files the same but for the instance path in their header),
   so their results hold for the current tree. The target fails: ``fl_init``'s two DRC
   violations and 9 of 18 units without a routed result.

``make pnr`` on the RTL of commit 7421e85 (doorbell-cam, the budgets of commit 4d84d8e,
NUM_CORES=2, two unit lists run side by side from a copy of that commit; started 18:34 UTC,
a first start failed in synthesis on budget files without the ports added since and was
restarted after ``make -C syn budgets``)
   Routed and passing (``syn/report.py routed``; every net routed, router DRC report empty,
   worst slack in ps, wall minutes at a load of 25 to 55):

   ======================== ======= ======= ========== ========== ========== ========== =====
   Unit                     cells   flops   setup WC   setup BC   hold WC    hold BC    min
   ======================== ======= ======= ========== ========== ========== ========== =====
   fl_refresh               1,137   86      +1235.7    +1715.8    +87.2      +19.2      49
   fl_power                 1,359   218     +579.3     +927.5     +51.4      +16.6      67
   fl_arb_admit             465     31      +471.3     +573.6     +96.1      +28.0      26
   ======================== ======= ======= ========== ========== ========== ========== =====

   ``fl_init`` and ``fl_wrq`` were in the flow when this entry was written; the other units
   had not started. The RTL of main has changed since this commit in the scheduler, refresh,
   write buffer, ROB, regulators and bank timers, so these results hold for 7421e85 only.

``make pnr`` on the RTL of commit 32a03c0
   Doorbell-cam, units in the Makefile's order, NUM_CORES=3, started 13:10 UTC on a copy of
   that commit; later flow fixes copied in while it ran, as noted. ``fl_axi_port``,
   ``fl_arb_admit``: stopped in synthesis, the budget files predated the per-port reset and the read
   admission (a port without a budget, a missing file); the budgets
   were regenerated (``make -C syn budgets``, commit afadf09). ``fl_arb``: stopped at pin
   placement, 1,541 pins against 1,344 positions at two tracks; pins now one track apart
   (``PLACE_PINS_ARGS``). Routed to the end, no unrouted net, router DRC report empty, and no
   negative setup slack at either corner, but hold slack negative at BC on flop-to-output paths
   (hold repair ran with zero margin and found none after global routing):

   ======================== ========== ========== ========== ========== ===================
   Unit                     setup WC   setup BC   hold WC    hold BC    BC hold endpoints
   ======================== ========== ========== ========== ========== ===================
   fl_scrub                 +781.7     +1151.0    +92.0      -7.5       30
   fl_addr_map (read)       +817.8     +992.9     +66.0      -2.6       43
   fl_addr_map (write)      +822.0     +992.6     +24.0      -6.3       343
   ======================== ========== ========== ========== ========== ===================

   Hold repair now keeps 25 ps of margin (``HOLD_SLACK_MARGIN`` in ``syn/asap7.mk``); these
   three units were not run again with it. ``fl_wbuf`` (with that margin) reached detailed
   routing; after global routing its repair found no setup or hold violation (estimated
   parasitics); the run was stopped in detailed routing at 16:43 UTC to free the machine, so it
   has no sign-off timing. The other 12 units were not reached. The target fails: units not
   run and hold slack.

``make pnr-fl_sched PNR_CONFIG=camera_soc`` (RTL of commit 32a03c0)
   Camera-soc parameters, the doorbell-cam budget file, NUM_CORES=2, flattened synthesis. Did
   not leave synthesis: the flow's ABC mapping of the flattened scheduler was still running
   after 3.5 hours (13:12 to 16:43 UTC, stopped then), so the scheduler at camera-soc has no
   timing after placement.

``make gls`` on the RTL of this tree (commit 4c90297; later commits change no RTL)
   PASS, run from a clone of that commit. ``make netlist``: 236,489 cells, 36,844 flops, four
   fakeregfile_64x64. ``dv/gls/run_gls.py`` on it: after the system reset 0 of the 67 control
   outputs are X or Z; bring-up, the write and read and the eight lines through the ROB's line
   RAM pass against the reference model, 3,975.0 ns simulated in 151 s. The failure of commit
   905c515 (below) was localized with probes of the gate-level run (a copy of the harness, not
   committed) that listed the flops going from known to X after the reset: the first, three
   cycles after it, were port 0's beat buffer count and write pointer, pushed by the ROB's
   response valid; the flop fan-in of that valid in the netlist (traced with a script, not
   committed) holds the 24 unwritten ROB index bits of the forward FIFO's six words and the
   read datapath's unreset ``rd_rob_idx``, both qualified by their valid in the RTL. Both are
   reset now (``fl_fifo_sync`` ``CTRL_W``, ``fl_dfi_rd``). A bisect from clones had pointed to
   ``fl_power_rank`` (its first-cycle rule after an SRX taken out: PASS; the ROB credit or the
   ZQCS order taken out: FAIL): a change of the synthesized structure elsewhere, not the cause.

``make gls NUM_CORES=3`` on the RTL of commit 905c515
   FAIL, run from a clone of that commit. ``make netlist`` completed; ``dv/gls/run_gls.py``
   on it: after the system reset 2 of the 67 control outputs are X (``s_qactive`` of both
   ports, ``qactive``), and the write and read stop on an X at an AXI handshake (2,790 ns).
   Probes of the same run (a copy of the harness, not committed): in port 0 the core-side
   state is X after the reset (``flush_ack`` of the port reset handshake, the read half's
   outstanding count and beat count, ``idle_reg``), its stop flags known (``stop_armed_reg``
   1, ``stop_seen_reg`` 0, ``rst_quiet_reg`` 1). ``dv/gls/run_gls.py --rtl`` (the same RTL in
   Icarus from X): PASS, every control output known.
   Bisecting runs of ``make gls NUM_CORES=1`` from clones of this tree: with ``rtl/`` of
   commit b780a90, PASS (0 of 67 unknown after reset); with ``rtl/axi_port/fl_axi_port.v``
   of commit 710f310 (no stop re-arming), FAIL as above. The cause lies in the other changes
   since b780a90 (the ROB's forward credit, ``fl_power_rank``'s first-cycle rule after an
   SRX, ``fl_sched_maint``'s ZQCS order) and was not localized further.

``make gls NUM_CORES=2`` on the RTL of commit b780a90 (the scrubber's quiesce hold and the
arbiter's pointer per class)
   PASS, run from a clone of that commit. ``make netlist``: 237,579 cells, 36,836 flops (all
   DFFHQx4), 16 ICG cells, four fakeregfile_64x64 (the ROB line RAM), 33,107.5 um2.
   ``dv/gls/run_gls.py`` on that netlist: after the system reset 0 of the 67 control outputs
   are X or Z; bring-up, the write and read and the eight lines through the ROB's line RAM
   pass against the reference model (9 writes, 9 reads, 34 R beats), 3,975.0 ns (1,427 core
   cycles) simulated in 190 s.

``make gls NUM_CORES=2`` on the RTL of commit fea828d
   PASS (3.5 min, with the netlist already built by the same ``make netlist``).
   ``dv/gls/check_macro_models.py``: the pins of the twelve models match their LEF; the 15
   wrapper sizes (all twelve macros tiled onto) equal the generic RAMs over 3,000 random
   cycles each; the 31 directed checks pass. Each of seven faults planted in copies of the
   models (X enable read as 0, read data X when not read, OR-write, no input skew, mask
   polarity, no X for a same-edge read and write, fakeregfile read data not held) fails the
   check. ``make netlist``: 236,201 cells, 36,632 flops (all DFFHQx4), 16 ICG cells, four
   fakeregfile_64x64 (the ROB line RAM), 32,929.8 um2; synthesis 25 min (Yosys 1,240 s of
   processor time). ``dv/gls/run_gls.py`` on that netlist: after the system reset 0 of the 67
   control outputs are X or Z; bring-up, the two-beat write and read and the eight lines
   through the ROB's line RAM pass against the reference model (9 writes, 9 reads, 34 R
   beats; ACT 8, WR 9, RD 9 at the device model), 3,975.0 ns (1,427 core cycles) simulated
   in 123 s. The harness of the parent commit stops on the same netlist in elaboration
   (``Unknown module type: fakeregfile_64x64``, four instances). With a copy of the models
   whose write mask is inverted (no word written), the test fails on X read data at port 0;
   without the eight-line step it passed with that copy (its one read bypasses the RAM; run on
   the RTL with the ASAP7 wrappers and the models, outside the targets).

``make gls`` on the RTL of commit 6d75c21
   Run from a copy of that commit (NUM_CORES=1 for synthesis, beside two layout runs). PASS.
   ``make netlist``: 257,916 cells, 41,261 flops (all DFFHQx4), no macros, 35,188.8 um2;
   synthesis 20 min (Yosys 1,041 s of processor time). ``dv/gls/run_gls.py`` on that
   netlist: after the system reset 0 of the 67 control outputs are X or Z; bring-up, the
   two-beat write and its read back pass against the reference model (1 write, 1 read, 2 R
   beats; 3,007.5 ns simulated in 166 s).

``make gls`` on the RTL of commit 18766e6
   Control outputs known after reset; NUM_CORES=2, run from an export of that commit. PASS.
   ``make netlist``: 232,268 cells, 38,641 flops (all DFFHQx4), 32,102.7 um2; synthesis 18 min.
   ``dv/gls/run_gls.py`` on that netlist: after the system reset 0 of the 66 control
   outputs are X or Z; bring-up, the two-beat write and its read back pass against the
   reference model (3,012.5 ns simulated in 171 s). ``dv/gls/run_gls.py --rtl`` on the same
   commit: the same verdict (0 unknown, PASS); on its parent it lists the 17 outputs of the
   run below.

``make gls`` on the RTL of commit 593beb6
   The controller units' clock gates and ``test_en``; NUM_CORES=2, run from an export of that
   commit. PASS. ``make netlist``: 233,330 cells, 38,645 flops (all DFFHQx4), 8 ICG cells,
   32,181.9 um2; synthesis 15 min. After the system reset 0 of the 66 control outputs are X
   or Z; the write/read test passes (3,012.5 ns simulated in 131 s).

``make -C syn clock-gating`` (RTL of commit 593beb6)
   Flop bits behind a clock gate: camera-soc 153,848 of 172,221 (89.3 %): the request-side
   units' gate 107,971 (62.7 %), each port 5,138 (3.0 %), DFI datapath 8,961 (5.2 %), bank
   machines 4,254 (2.5 %), scheduler 1,554 (0.9 %), init 163, refresh 117. doorbell-cam 32,101
   of 39,430 (81.4 %): request side 18,749 (47.6 %), each port 2,838 (7.2 %), DFI datapath
   5,208 (13.2 %), bank machines 1,519 (3.9 %), scheduler 720 (1.8 %), init 158, refresh 71.
   Before these gates (ports and request side only) the fractions were 80.6 % and 61.9 %. Not
   gated: the power manager (it owns the wake-up), the register file (APB accesses and its
   status inputs arrive at any time; it has no wake term), the synchronizers, and the flops on
   the port and APB clocks. The gated units stop in self-refresh with nothing to do
   (``fl_power`` ``ctrl_sleep``); the fraction is of flops behind a gate, not of time or power.

``make netlist`` (doorbell-cam whole, synthesis only, NUM_CORES=2)
   218,956 cells, 37,367 flops (all DFFHQx4), no macros, 30,424.6 um2; 62 min (Yosys 60 of
   them, at 28 % of a core on average).

``make gls`` (that netlist, Icarus 13, ``dv/gls/run_gls.py``)
   FAIL, for one reason: after the system reset 17 of the 66 control outputs are X:
   ``s_axi_bid``, ``s_axi_bresp``, ``s_axi_rid``, ``s_axi_rresp``, ``s_axi_rlast`` (the B and R
   payload comes straight from the storage of the port's ``fl_fifo_async``, in
   ``fl_axi_port_wr`` and ``fl_axi_port_rd``, which is not reset) and
   ``dfi_address_pN``, ``dfi_bank_pN``, ``dfi_bg_pN`` (``fl_dfi_cmd`` loads them only on
   phases with a command, by design, and does not reset them). Every other output is known.
   The rest of the test passes on the netlist: bring-up over APB (init sequence, seven MRS and
   a ZQCL seen by the device model), one write of two beats and its read back through port 0
   (ACT, WR, RD at the device model; scoreboard: 1 write, 1 read, 2 R beats checked against the
   reference model), no DDR4 or DFI rule broken. 916 core cycles in 442 s of simulation, 12 min
   with the build. The PHY model reads the DFI command vector as an integer every cycle; the
   test lets the address, bank, bank group and ACT_n bits of a deselected phase read as 0 when
   X (they are don't-care under DESELECT, JESD79-4 section 4.1), and any other X still fails.
   The same test on the RTL in Icarus (not a target; a check of the harness) gives the same 17
   outputs. The data check was tried on a copy of the netlist with ``s_axi_rdata[3]`` tied to
   1 (the input of its last gate replaced by a constant): the scoreboard stops the test at the
   second read beat (byte 0x12348 read 0x9a, expected 0x92).

``make pnr``, unit ``fl_sched`` (doorbell-cam parameters, NUM_CORES=3)
   Started at 07:42 UTC from a script equal to ``make pnr-fl_sched`` (written before the
   Makefile rule), with a provisional budget file (every input 500, every output 1,000, the
   same neighbour latency and hold terms) and without the macro views (the unit has no
   macro); the flow optimized against those. Timed afterwards by ``syn/signoff_sta.tcl``
   against the generated budgets (``syn/budgets/doorbell_cam/fl_sched.txt``):

   ========================= ======== ======== ======== ======== ========================
   Stage                     setup WC setup BC hold WC  hold BC  worst setup path (WC)
   ========================= ======== ======== ======== ======== ========================
   3_place (ideal clocks)    +191.7   +1013.3  -        -        wq_fill -> cmd_row_type
   4_cts                     +357.9   +891.1   +0.8     +12.1    wq_fill -> cmd_row_bank
   5_1_grt                   +274.4   +910.9   +20.8    +0.2     wq_fill -> cmd_row_type
   ========================= ======== ======== ======== ======== ========================

   3_place: placement wires, ideal clocks (hold not judged); 4_cts: placement wires,
   propagated clocks; 5_1_grt: wires of the global routes, propagated clocks.
   No negative slack at either corner at any of these stages. Synthesis 13,844 cells, 585
   flops, 1,536.0 um2; 14,845 instances and 1,604 um2 after clock tree synthesis, 41.9 %
   utilization; global route wire length 99,797 um. 36 min of flow time through global
   routing. Detailed routing started at 08:22: its first pass ended with 5,262 violations
   after 57 min (normal for the first pass, the later passes repair them) and it had not
   finished when this page was written (10:00 UTC: the first repair pass left 1,034 violations,
   the second was at 878), so no router DRC count, unrouted net
   count or timing with extracted parasitics exists: ``make pnr`` has not passed for this
   unit. The floorplan stage showed +388.4 with the provisional budgets; the flow's own report
   after detailed placement showed -8.4 on ``cfg_sched_mode`` against the provisional 650 input
   delay, a path that the generated budget (250 + 150, the register file's flop at the
   boundary) times at +191.7.

``make pnr``, unit ``fl_bank``
   synthesis only: 18,540 cells, 1,518 flops, 2,248.8 um2. Not laid out (one layout at a time,
   and the ``fl_sched`` routing took the rest of the run).

``make synth`` (camera-soc)
   Not run as a target. Placement of camera-soc (about 600,000 cells) needs about 18 GB,
   which does not fit beside the unit layout and the other jobs on this 23 GB machine, so
   only the target's first step, the flow's synthesis (NUM_CORES=2), was started, at 08:07
   UTC; it reached technology mapping (ABC) at about 08:38 and had not finished when this
   page was written; it was stopped unfinished at 10:01 UTC (it ran at lowered priority from
   09:02 to 09:27 so that the routing got the processor). No camera-soc figure of this
   commit exists here; the
   last figures (576,655 cells, floorplan timing only) are older RTL's.

``make budgets`` (doorbell-cam)
   16 budget files. 49 ports are capped at 60 % of their period (all outputs whose receiving
   side is deep, most of them registered in the unit, so the cap costs nothing); no boundary
   has both sides together over the period in the generic estimate; one port
   (``u_arb.a_wr_req``) is not in the flattened netlist (nothing reads it) and gets the
   registered budget.

Not run, and why
----------------

- Gate-level simulation of camera-soc (eight fakeregfile_64x64, six fakeram7_64x256): not a
  target. The doorbell-cam netlist holds no fakeram7, so the fakeram7 models are checked by
  ``dv/gls/check_macro_models.py`` only.
- ``make pnr`` as a whole: 4 of the 18 doorbell-cam units have no passing layout of this
  tree: ``fl_rob`` (routed, setup at WC -67.4 on one path), ``fl_dfi`` and ``fl_regs``
  (stopped at the start of detailed routing for memory) and ``fl_wbuf`` (not run, 60,529
  cells; see the fourth attempt above). ``syn/report.py`` fails the target, as it should.
- ``make synth``: synthesis started once (flattened) but not finished, placement not run
  (memory); with hierarchical synthesis (``syn/camera_soc/config.mk``) not run at all, only
  estimated from the scheduler's run (above).
- ``fl_sched`` at camera-soc: synthesized and timed as a netlist (no wires), placement and the
  ``3_place`` timing not reached (the run stopped in the floorplan timing repair at -385.2). The ``*_paths.rpt`` report of ``syn/signoff_sta.tcl`` was tried on that netlist
  only.
- ``make gls`` passes on this tree's RTL (see above).
- The glue of ``fl_ddrc.v`` and its subsystems (reset and Q-channel synchronizers, clock
  gates, the boundary registers) is in no unit run.
- The budgets are estimates from generic logic levels of the flattened top level, calibrated on
  one placed unit; they were not checked against a placement of the whole design.
- RAM macro choice: worked out by area from the LEF and Liberty figures above; no wrapper was
  changed and no alternative was synthesized.
