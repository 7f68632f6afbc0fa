Flint-DDRC architecture
=======================

Flint-DDRC is a DDR4 memory controller for one channel: up to six AXI4 slave ports, SECDED ECC on
an 8-bit ECC lane, one or two ranks, a 1:4 DFI-style PHY interface, an APB4 register file, AMBA
Q-channel quiesce, automatic power-down and self-refresh. This document is the contract between
the units: every signal that crosses a unit boundary is named here with its width, timing and
handshake. The unit pages in ``doc/units/`` describe each unit's inside; ``doc/dfi.rst`` the PHY
interface; ``doc/registers.rst`` the register map.

Block diagram
-------------

::

   port clocks (500 MHz)      core clock (400 MHz, = DFI clock)                        DFI
  +-------------------+   +--------------------------------------------------------+
  | AXI4 s_axi[p]     |   |                        +--------+   +-------+          |
  | AW W AR -> async  |-->| fl_axi_port[p] --req-->| fl_arb |-->|addr   |-+        |
  | B R     <- FIFOs  |<--|   ^  burst split       |  QoS   |   |map x2 | |        |
  +-------------------+   |   |  line assembly     +--------+   +-------+ v        |
                          |   |  R beat build           |          +---------+      |
                          |   |                         | ROB alloc| fl_wbuf |      |
                          |   |                         v          | CAM,data|      |
                          |   |   +--------+     +-----------+     +---------+      |
                          |   +---| fl_rob |<----| fl_dfi    |<--+   |    |  fill   |
                          |  line |64 lines|     | cmd, wdata|   |   v    v         |
                          |       +--------+     | rdata,ECC |  +-------+ +------+  |
                          |            ^fwd      +-----------+  |fl_rdq | |fl_wrq|  |  dfi_*
                          |            |            ^   ^       +-------+ +------+  |<------>
                          |            +-- wbuf     |   | cmd       \      /        |
                          |                         |   +------- fl_sched <-- fl_refresh
                          |                         |              ^  |             |
                          |                     fl_init            |  v             |
                          |                                     fl_bank (timing)    |
                          |  fl_power (Q-channels, CKE, LP)     fl_regs <- APB CDC  |
                          +--------------------------------------------------------+
                                                                 APB clock (100 MHz)

Subsystems
----------

``fl_ddrc`` (``rtl/top/fl_ddrc.v``) holds the integrator's ports, the core and APB reset
synchronizers, the controller-level clock gate (``u_unit_cg``, ``unit_clk``), the controller
Q-channel synchronizer, the register file (``u_regs``), the power manager (``u_power``) and four
subsystems, each a module of wiring and glue cells around its units, so that each can be
synthesized, timed and closed alone (``syn/unit_params.py`` lists the units inside them):

==================== =================== ==================================================
Instance             Module              Contents
==================== =================== ==================================================
``g_port[p].u_port`` ``fl_ddrc_port``    one AXI4 port: port reset synchronizer, core reset
                                         on the port clock, clock gate of the port's core
                                         side, ``fl_axi_port`` (``u_axi_port``), the
                                         BVALID/RVALID reset mask, wake and QREQn
                                         synchronizers on the core clock
``u_req``            ``fl_ddrc_req``     requester side on ``unit_clk``: scrubber and
                                         training requester, bandwidth regulators, read
                                         admission, port arbiter, read reorder buffer
``u_queue``          ``fl_ddrc_queue``   queue side on ``unit_clk``: read and write address
                                         mappers, write data buffer, read and write queues
``u_cmd``            ``fl_ddrc_cmd``     command and DFI side: scheduler, bank machines and
                                         timing checker, refresh and ZQ, DFI datapath, init
                                         and training sequencer, each on its own clock gate
==================== =================== ==================================================

Where the units sit follows the wiring between them:

- The request side is two subsystems, not one: the scrubber, regulators, admission, arbiter,
  mappers, buffer, queues and ROB in one module took 782 lines of ports and connections, past
  the coding standard's limit of about 600; cut between the arbiter's grant registers and the
  mappers, the two halves are 399 (``fl_ddrc_req``) and 481 (``fl_ddrc_queue``) lines, and
  only the grant registers (``a_rd_*``, ``a_wr_*``), the credits, the forward path and the
  buffer's idle flag cross the cut. ``fl_ddrc_port`` is 272 lines, ``fl_ddrc_cmd`` 639 (its
  five clock gates and the DFI buses of four phases).
- The ROB sits with the arbiter and the requesters: the allocation (``rob_alloc*``), the grant
  fields it stores (``a_rd_req``, ``a_rd_id``, ``a_rd_meta``) and the responses to the ports
  and the scrubber stay inside ``fl_ddrc_req``; only the DFI read return (``rd_*``, one line
  bus) comes from the command side and the forwarded lines (``fwd_*``) from the queue side. On
  the command side the allocation, the grant fields, a second line bus (``fwd_data``) and the
  response buses would all cross.
- The scrubber sits with the arbiter, whose requester NUM_PORTS it is: only the training
  handshake (``train_req``, ``train_done``, ``train_pass``) crosses to the init sequencer and
  the register file, not its request and response buses (a write line among them).
- The address mappers sit on the queue side: the grant registers (12 signals) cross, rather
  than the mapped fields (16).

``fl_ddrc.v`` itself stays past 600 lines: the integrator's port list (about 180 lines, kept
unchanged), the register file's configuration outputs and the power manager's signals, each one
wire, and the connections of the instances; its only logic is the OR that forms
``dfi_init_start`` and the ANDs that form ``map_idle`` and the ports' accept enable.

The split moved instances and wires only. It was checked as follows (doorbell-cam unless
stated): the full suite (``dv/run.py -c doorbell_cam --no-model-tests``) passed, 71 tests and
the one known failure; camera-soc test_smoke, test_latency (19 cycles, limit 21),
test_random, test_power, test_port_reset, test_reset_traffic, test_race_drain, test_qchannel
and test_wbuf_perf passed and test_perf_urgent failed as its known failure (171.2 cycles); the
I/O budgets of every unit from the flattened top level (``syn/unit_budgets.py doorbell_cam``,
the script of ``make -C syn budgets``) came out identical to those of the flat top, value for
value, only the instance paths changed; slang elaborates the same number of
instances of every module, checkers included (108 bound checker instances in doorbell-cam, 190
in camera-soc), before and after; ``make lint`` and ``make elab`` pass for both
configurations. A formal equivalence check (eqy) of the old and new flattened top was not
completed: the two ``synth -flatten -nofsm`` runs it needs had not finished after 25 minutes at
the machine's load and were stopped.

Subsystem boundaries
~~~~~~~~~~~~~~~~~~~~

Every signal that crosses the boundary of a subsystem, with the logic between it and the
nearest flop on its driving side, from ``python3 syn/unit_budgets.py doorbell_cam OUT
--boundaries FILE`` (the flattened doorbell-cam top level mapped to generic two-input gates;
levels of the worst bit, inverters and buffers not counted; "flop" is zero levels). "port" is
every ``fl_ddrc_port``, "regs" ``fl_regs``, "power" ``fl_power``, "top" the glue of
``fl_ddrc`` itself. A subsystem can be timed alone against this list: a registered input needs
only the wire, a combinational one the driver's levels too (``syn/budgets/``).

Registered:

.. list-table::
   :header-rows: 1
   :widths: 46 12 14 28

   * - Signals
     - From
     - To
     - Driver
   * - ``rd_req_valid``, ``rd_req_laddr``, ``rd_req_id``, ``rd_req_qos``, ``rd_req_urgent``,
       ``rd_req_meta``, ``rd_req_decerr``, ``wr_req_valid``, ``wr_req_laddr``,
       ``wr_req_qos``, ``wr_req_data``, ``wr_req_strb``, ``rsp_ready``
     - port
     - req
     - flop (fl_axi_port)
   * - ``port_wake``, ``s_qreq_n_sync``
     - port
     - power
     - flop (synchronizer)
   * - ``rsp_valid``, ``rsp_id``, ``rsp_meta``, ``rsp_uerr``, ``rsp_decerr``
     - req
     - port
     - flop (fl_rob)
   * - ``a_rd_valid``, ``a_wr_valid``; ``a_rd_laddr``, ``a_rd_decerr``, ``a_rd_urgent``,
       ``a_rd_hiqos``, ``a_rd_rob_idx``, ``a_wr_laddr``, ``a_wr_data``, ``a_wr_strb``,
       ``a_wr_rmw``, ``a_wr_hiqos``
     - req
     - queue (valids also cmd)
     - flop (grant registers, fl_arb)
   * - ``rob_empty``, ``train_done``, ``train_pass``, ``bw_ev_rd_grant``, ``bw_ev_wr_grant``,
       ``bw_ev_rd_held``, ``bw_ev_wr_held``
     - req
     - power, regs, cmd
     - flop
   * - ``fwd_valid``, ``fwd_rob_idx``, ``fwd_data``, ``fwd_uerr``, ``wb_credit``
     - queue
     - req
     - flop
   * - ``rq_bank``, ``rq_row``, ``rq_col``, ``rq_tag``, ``rq_older``, ``rq_alloc_bank``,
       ``wq_bank``, ``wq_row``, ``wq_col``, ``wq_older``,
       ``wq_alloc_bank``, ``wrq_count``, ``drain_rsp_valid``, ``drain_rsp_data``,
       ``drain_rsp_strb``, ``drain_rsp_poison``
     - queue
     - cmd
     - flop
   * - ``wrq_empty``, ``wb_poison_ev``
     - queue
     - power, top, regs
     - flop
   * - ``cmd_col_valid``, ``cmd_col_ap``, ``cmd_col_bank``, ``cmd_row_valid``,
       ``cmd_row_type``, ``cmd_row_bank``, ``cmd_row_addr``, ``bank_open``, ``bank_row``,
       ``rd_issue_valid``, ``rd_issue_idx``, ``wr_issue_valid``, ``wr_issue_idx``,
       ``wr_issue_fill``, ``drain_req_line``, ``fill_valid``, ``fill_line``, ``fill_data``,
       ``fill_uerr``
     - cmd
     - queue (``rd_issue_valid`` also req)
     - flop (command bus of fl_sched, fl_bank, fl_dfi)
   * - ``rd_valid``, ``rd_rob_idx``, ``rd_data``, ``rd_uerr``, ``rd_cerr``
     - cmd
     - req
     - flop (fl_dfi)
   * - ``init_done``, ``init_ready``, ``init_mrs_busy``, ``init_list_owed``, ``init_seq_err``,
       ``init_phy_lost``, ``ctrlupd_err``, ``init_dfi_start``, ``maint_due``, ``sre_block``,
       ``pwr_req_ready``, ``sched_table``, ``ref_pending``, ``inj_done``, ``ecc_ev_*``,
       ``ev_row_hit``, ``ev_row_miss``, ``ev_rd_data``, ``ev_wr_data``, ``ev_refresh``
     - cmd
     - power, regs, top
     - flop (``ref_pending``: the boundary register in ``fl_ddrc_cmd``)
   * - every ``dfi_*`` output
     - cmd
     - pins
     - flop
   * - ``ctrl_sleep``, ``freq_list``, ``freq_ref_restart``, ``port_clk_en``, ``port_stop``
     - power
     - cmd, port, regs
     - flop
   * - every ``cfg_*`` not listed below, ``rst``
     - regs, top
     - all
     - flop (register file, core reset synchronizer)

Combinational, kept (the exceptions of the budget):

.. list-table::
   :header-rows: 1
   :widths: 24 8 10 8 50

   * - Signals
     - From
     - To
     - Levels
     - Reason
   * - ``rd_req_ready``, ``wr_req_ready``
     - req
     - port
     - 34, 29
     - The arbiter's grant in the cycle of the request. Registering it needs a skid buffer
       in the port, a cycle more on the idle row-hit read (19 of 21 cycles, test_latency).
   * - ``rsp_data``
     - req
     - port
     - 1
     - The ROB's line select; a flop adds a cycle to every read's return.
   * - ``fwd_req_valid``, ``fwd_req_ready``
     - queue
     - req
     - flop, 7
     - The forward handshake (the write buffer's bank-conflict check behind the ROB's
       credit, which compares the ROB forward FIFO's registered level only), counted by the
       read admission as a read-queue release: 8 levels to the admission's input register
       (490 ps in ``make -C syn budgets``). A register at the boundary made the release two
       cycles late in the admission, whose count must take a release in the cycle after it
       (the queue offers the entry to the arbiter then): the admission's free count wrapped
       below zero and its checker stopped ``test_mut_rdq_full`` at camera-soc
       (``m_rdq_credit``), so the handshake stays combinational.
   * - ``rsp_line_done``
     - port
     - req
     - 13
     - The port's core side runs on its own gated clock; a flop there would hold the pulse
       while that clock stops and the admission, on ``unit_clk``, would count it every cycle.
   * - ``fwd_credit``, ``rdq_credit``
     - req, queue
     - queue, req
     - 4, 3
     - Credits: one cycle late, they would let the buffer forward into a full ROB forward
       FIFO, or the arbiter grant into a full read queue; the margins are inside fl_rob and
       fl_rdq.
   * - ``rq_valid``, ``rq_hit``, ``rq_urgent``, ``rq_hiqos``, ``rq_act_hit``,
       ``rq_alloc_hit``, ``wq_valid``, ``wq_hit``, ``wq_block``, ``wq_fill``, ``wq_fill_rd``,
       ``wq_hiqos``, ``wq_act_hit``, ``wq_alloc_hit``
     - queue
     - cmd
     - 1 to 14
     - Entry state the scheduler's first stage reads in the cycle it changes: a flop adds a
       cycle from queue entry to pick (the idle row-hit read) and shows an entry that
       issued one cycle earlier as still waiting.
   * - ``dp_idle``, ``sched_idle``, ``port_idle``, ``rdq_empty``, ``wb_idle``,
       ``scrub_busy``, ``rank_pend``
     - cmd, port, queue, req
     - power, top, req, cmd
     - 2 to 18
     - Idle and pending flags that the power manager, the address-map apply and the
       scrubber combine in one cycle: a flop on one of them opens a cycle in which a piece
       moving between two units is seen in neither, and a quiesce, power-down or map apply
       could be taken with work outstanding.
   * - ``train_req``
     - cmd
     - req
     - 1
     - Request and not done (fl_init): it falls in the cycle the scrubber reports done; a
       flop keeps it high one cycle into the scrubber's idle state, where it starts a pass.
   * - ``drain_req_valid``
     - cmd
     - queue
     - 1
     - The drain read goes out exactly two cycles before the write data path needs the line
       at the programmed write latency; a flop makes the data one cycle late.
   * - ``port_accept_en``
     - top
     - port
     - 1
     - One AND of two flops (``CTRL.ctrl_en``, fl_init's ready).
   * - ``cfg_apply_len``, ``cfg_apply_seq``, ``cfg_ctrlupd_timeout``,
       ``cfg_ref_postpone_max``, ``cfg_rob_cap``, ``cfg_urgent_rob_rsv``,
       ``cfg_urgent_rdq_rsv``
     - regs
     - cmd, req
     - 4 to 9
     - Decoded inside fl_regs from its registers (quasi-static); a flop belongs in the
       register file.
   * - ``pwr_req_valid``, ``pwr_req_type``, ``rank_block``, ``rank_sr``, ``rank_sre_pend``,
       ``freq_phy_busy``
     - power
     - cmd, regs
     - 2 to 7
     - Formed inside fl_power from its state (``pwr_req_valid`` also from the pin
       ``dfi_lp_ack``); a flop belongs in the power manager.
   * - ``s_axi_bvalid``, ``s_axi_rvalid``
     - port
     - pins
     - 1
     - Masked by the ARESETn pin itself (AMBA AXI4, A3.1.2), as required.
   * - ``s_axi_awready``, ``s_axi_wready``, ``s_axi_arready``, ``s_axi_bid``,
       ``s_axi_bresp``, ``s_axi_rid``, ``s_axi_rdata``, ``s_axi_rresp``, ``s_axi_rlast``
     - port
     - pins
     - 3 to 6
     - Asynchronous FIFO flags and read data (fl_fifo_async); chip outputs, timed by the
       output delays of ``syn/fl_ddrc.sdc``.

One boundary output was combinational in the first split and is registered now; it is not
on the path of the idle row-hit read (a register on the forward release was tried and taken
out again, see the forward handshake above):

- ``ref_pending`` (``fl_ddrc_cmd`` to the register file, 6 levels), a status field read over
  APB: one refresh clock later than the refresh engine's count.

With both registers (the forward release and ``ref_pending``): ``dv/run.py -c doorbell_cam``
with test_smoke, test_latency (19 cycles, limit 21), test_random, test_power, test_port_reset, test_reset_traffic, test_race_drain, test_qchannel,
test_wbuf_perf (forward latency 11, bound 12), test_refresh, test_race_refresh, test_regs,
test_mut_rdq_full, test_rready_hold and test_fill_wait passed (15 of 15); then the full
doorbell-cam suite passed (71 tests, the one known failure as before), and at camera-soc
test_smoke, test_latency (19 cycles), test_random, test_wbuf_perf and test_refresh passed and
test_perf_urgent failed as its known failure with the figures of the split before the two
registers (171.2 cycles with the sideband, 143.2 with the port's urgent flag); the
``.ci/run`` of the merged tree then failed ``test_mut_rdq_full`` at camera-soc (above), and
the forward-release register was taken out.

Constant in doorbell-cam: ``wr_req_rmw`` (the port never asks for read-modify-write, the
buffer decides it) and ``pwr_req_rank`` (one rank).

Clock domains and resets
------------------------

=========== ========== ======================================================================
Domain      Frequency  Contents
=========== ========== ======================================================================
port p      500 MHz    AXI4 slave side of the five asynchronous FIFOs of port p
core        400 MHz    everything else; the DFI is synchronous to it (DFI clock = core clock)
APB         100 MHz    APB4 slave side of the register-access crossing
DRAM        1600 MHz   inside the PHY only; the controller counts DRAM clocks (nCK) as
                       four per core cycle, one per DFI phase p0..p3
=========== ========== ======================================================================

Every reset input is active low and may be asynchronous to its clock: ``s_axi_aresetn[p]``,
``core_rst_n``, ``apb_presetn``. Each passes through one ``fl_rst_sync`` in its own domain and is
used as a synchronous active-high reset ``rst`` there. The integrator asserts all resets together
(one system reset, at least 16 cycles of the slowest clock, clocks running) and may release them
in any order; the asynchronous FIFOs do not support a one-sided reset. Reset under traffic means
this system reset asserted while transactions are open: every queue, counter and handshake is
cleared, the AXI ports present no response for the lost transactions (the masters are reset
too), and the controller re-runs the DRAM initialization sequence. Control state is reset;
datapath registers and RAM contents are not and carry no meaning after reset.

Configurations
--------------

Top-level parameters of ``fl_ddrc`` and the two shipped sets (``rtl/top/fl_cfg_*.vh``):

=============== ================ =============== ===============================================
Parameter        camera-soc       doorbell-cam    Meaning
=============== ================ =============== ===============================================
NUM_PORTS        6                2               AXI4 slave ports
AXI_DATA_W       128              64              AXI data width (bits)
AXI_ID_W         8                4               AXI ID width
AXI_ADDR_W       40               32              AXI address width
PORT_RD_OUT      16               4               outstanding read bursts per port
PORT_WR_OUT      16               4               outstanding write bursts per port
DQ_W             64               32              DRAM data width without the ECC lane
NUM_RANKS        2                1               ranks
BG_W             2                1               bank-group address bits (x8: 4 groups, x16: 2)
BA_W             2                2               bank address bits
ROW_W            16               16              row address bits (8 Gb devices)
COL_W            10               10              column address bits
RDQ_DEPTH        32               8               read queue entries
WB_LINES         32               8               write data buffer lines = write queue entries
ROB_DEPTH        64               16              read reorder buffer lines = reads in flight
DEVICE_X16       0                1               selects x16 timing reset values (tFAW, tRRD)
=============== ================ =============== ===============================================

Derived constants (localparams, computed the same way in every unit):

- ``ECC_W`` = 8 for DQ_W 64 (SECDED (72,64)), 7 for DQ_W 32 (SECDED (39,32)). The DFI lane for
  ECC is 8 bits in both; bit 7 is driven 0 and ignored on read in doorbell-cam.
- ``LINE_BYTES`` = DQ_W (one BL8 burst: 8 beats of DQ_W/8 bytes): 64 and 32 bytes.
  ``LINE_W`` = 8 * LINE_BYTES. A line is 8 ECC words, one per DRAM beat; ``LINE_WORDS`` = 8.
- ``OFF_BITS`` = log2(LINE_BYTES); ``LADDR_W`` = AXI_ADDR_W - OFF_BITS (line address).
- ``RANK_W`` = 1 (rank index is always one bit wide; 0 in a one-rank build).
- ``MAP_W`` = (NUM_RANKS > 1) + BG_W + BA_W + ROW_W + COL_W - 3: the mapped line-address bits;
  camera-soc 28 (16 GiB), doorbell-cam 26 (2 GiB). Addresses at or above the programmed
  ``MAP_LIMIT`` (at most 2^MAP_W lines) get DECERR.
- ``BANK_W`` = RANK_W + BG_W + BA_W; ``NBANK`` = 2^BANK_W bank slots (flattened index
  ``{rank, bg, ba}``; unused slots in a one-rank build are never addressed).
- ``NREQ`` = NUM_PORTS + 1 requesters at the arbiter: the AXI ports, then the internal
  maintenance requester (ECC scrubber and training read-back) at index NUM_PORTS.
  ``REQ_W`` = clog2(NREQ).
- ``ROB_W`` = log2(ROB_DEPTH); ``WB_W`` = log2(WB_LINES); ``RDQ_W`` = log2(RDQ_DEPTH).
- ``TAG_W`` = 1 + max(ROB_W, WB_W): column-command tag. Bit TAG_W-1 set means a fill read whose
  data goes to write-buffer line tag[WB_W-1:0]; clear means a read into ROB entry
  tag[ROB_W-1:0]. For WR the tag is the write-buffer line.
- ``DFI_LANE_W`` = DQ_W + 8 (data plus ECC lane per beat); ``DFI_DATA_W`` = 2 * DFI_LANE_W per
  phase (two beats per DRAM clock); ``DFI_MASK_W`` = DFI_DATA_W / 8.

In-flight limits and ordering
-----------------------------

- Reads in flight: at most ROB_DEPTH lines (64 in camera-soc). A read piece is granted by the
  arbiter only with a free ROB entry, so read data always has a place to land: the ROB never
  deadlocks and never back-pressures the DFI.
- Writes in flight: at most WB_LINES lines (32). A write piece is granted only with a write
  buffer credit; B is returned when every piece of the burst has been granted (posted write).
- Per AXI ID: R data of one port and one ID return in AR order, across all pieces of all bursts;
  B responses of one port return in AW order (all IDs). Different IDs may interleave on R at
  piece granularity (AXI4 read interleaving). A piece is a burst's run of beats in one line: its
  part of a line, the run of a WRAP burst on either side of its wrap point, or one beat of a
  FIXED burst (``doc/units/axi_port.rst``, "Read path").
- Read pieces of one port are granted in burst order, bursts in AR order, except that an urgent
  burst may overtake a non-urgent burst of another ID (AMBA AXI4, "Transaction ordering": order
  is required only among transactions of the same ID). The port starts the pieces of such an
  urgent burst ahead of the rest of the non-urgent burst being split (``doc/units/axi_port.rst``,
  "Urgent overtaking"); the pieces of each burst stay in burst order, and the bursts of one ID
  stay in AR order. An exclusive read never overtakes and is never overtaken.
- Same line address, the order of arbiter grants defines the order of accesses. Within one
  cycle, a granted read is ordered before a granted write. A read returns the data of every write
  granted before it (read-after-write), never that of a write granted after it
  (write-after-read); two writes to one line reach DRAM in grant order (write-after-write).
  The controller gives no ordering between different ports beyond this; an AXI master that needs
  a read to see its write waits for B (which is sent after the grant) before issuing the read.

Error responses
---------------

- DECERR: every piece whose line address is at or above ``MAP_LIMIT`` (programmed, reset value
  2^MAP_W) is marked in the port. A read piece still takes a ROB entry (to keep per-ID order)
  but is completed at allocation with zero data; its beats return RRESP = DECERR. A write burst
  with any marked piece has all of its data consumed, its unmarked pieces written, and one B
  with BRESP = DECERR. Nothing marked reaches DRAM.
- FIXED bursts and exclusive access (ARLOCK/AWLOCK = 1) follow the AXI4 port front end page
  (``doc/units/axi_port.rst``, "Read path", "Write path", "Exclusive access"): every beat of a
  FIXED burst at the start address and byte lanes (AMBA AXI4); EXOKAY for a monitored exclusive
  read and for an exclusive write that the port's monitor passes, OKAY for one it fails.
- SLVERR: an R beat that contains a byte of an ECC word with an uncorrectable (double-bit)
  error. A write whose read-modify-write fill met an uncorrectable word writes that word back
  with poisoned check bits (it reads back as uncorrectable), logs the event and raises the ECC
  interrupt; its B has already been returned.

Unit interfaces
---------------

All signals below are in the core domain unless stated. ``_valid``/``_ready`` pairs follow AXI
rules (valid does not wait for ready; payload stable while valid and not ready). Vectors that
carry one field per port, entry or bank are flattened LSB first: field k of a W-bit vector is
``[k*W +: W]``.

AXI port front end to arbiter (``fl_axi_port`` -> ``fl_arb``, per port p)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Read pieces (one per line touched by a burst, in burst order, bursts in AR order, except that
an urgent burst may overtake a non-urgent burst of another ID; see "In-flight limits and
ordering"):

================== ============ =============================================================
Signal             Width        Meaning
================== ============ =============================================================
rd_req_valid       1            a read piece is offered
rd_req_ready       1            arbiter takes it this cycle (grant)
rd_req_laddr       LADDR_W      line address (AXI address >> OFF_BITS)
rd_req_id          AXI_ID_W     ARID
rd_req_qos         4            ARQOS
rd_req_urgent      1            urgent display read (port input ``s_axi_arurgent``, or QoS at
                                or above the programmed urgent level)
rd_req_meta        FL_META_W    return information, see ``fl_defs.vh`` (first beat offset in
                                the line, size, beats in this piece, last piece of the burst)
rd_req_decerr      1            piece outside the mapped range: no DRAM access
================== ============ =============================================================

Write pieces (one per line visit, with the visit's bytes assembled from the W beats):

================== ============ =============================================================
wr_req_valid       1            a write piece is offered (only unmarked pieces are offered)
wr_req_ready       1            arbiter takes it (the piece is committed: it will be written)
wr_req_laddr       LADDR_W      line address
wr_req_qos         4            AWQOS
wr_req_data        LINE_W       line data, byte k of the line at [8k +: 8]
wr_req_strb        LINE_BYTES   byte strobes (zero strobes are legal: nothing written)
wr_req_rmw         1            force a read-modify-write of the line even with zero strobes
                                (used by the scrubber to rewrite a corrected line); 0 from ports
================== ============ =============================================================

Arbiter output (``fl_arb`` -> mappers, ROB)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The arbiter grants at most one read and one write piece per cycle and registers them. From the
grant register on, the request path has fixed latency and no back-pressure: everything the
arbiter grants is accepted by the mapper, the write buffer, the queues and the ROB. That is
what makes grant order the ordering point.

Read grant requires: ``rob_alloc_valid`` (a free ROB entry, whose index ``rob_alloc_idx`` the
arbiter takes with ``rob_alloc``) and ``rdq_credit`` (the read queue can take one more piece
counting those in the pipeline). Write grant requires ``wb_credit``.

================== ============ =============================================================
a_rd_valid         1            read piece granted (registered)
a_rd_req           REQ_W        requester index
a_rd_laddr         LADDR_W
a_rd_id            AXI_ID_W
a_rd_meta          FL_META_W
a_rd_decerr        1
a_rd_urgent        1
a_rd_rob_idx       ROB_W        ROB entry allocated to this piece
a_wr_valid         1            write piece granted (registered)
a_wr_req           REQ_W
a_wr_laddr         LADDR_W
a_wr_data          LINE_W
a_wr_strb          LINE_BYTES
a_wr_rmw           1
================== ============ =============================================================

The ROB allocates its entry with {a_rd_req, a_rd_id, a_rd_meta, a_rd_decerr} on ``a_rd_valid``.

Address mapper (``fl_addr_map``, two instances: read and write)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One register stage. Input ``s_valid``, ``s_laddr`` (LADDR_W, the low MAP_W bits are used),
``s_user`` (USER_W pass-through); output ``m_valid``, ``m_rank`` (RANK_W), ``m_bg`` (BG_W),
``m_ba`` (BA_W), ``m_row`` (ROW_W), ``m_col`` (COL_W, bits 2:0 zero), ``m_laddr`` and
``m_user``, all registered. Configuration: field positions ``cfg_map_*_pos`` and the bank-group
hash ``cfg_map_bg_xor_en``, ``cfg_map_bg_xor_pos`` (see ``doc/units/addr_map.rst``).

Write data buffer (``fl_wbuf``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Inputs from the mappers (stage M), outputs to the queues (stage C, one cycle later, with the
request fields passed through so that the queues see the request and the buffer's answer
together):

================== ============ =============================================================
rc_valid           1            read check: a read piece from the read mapper
rc_laddr           LADDR_W      its line address (CAM key)
rc_user            RC_USER_W    pass-through (rank, bg, ba, row, col, rob idx, decerr, urgent)
rco_valid          1            stage C: the read piece with the buffer's answer
rco_user           RC_USER_W
rco_fwd            1            the read is served from the buffer (line hit on the newest
                                line for the address that is not draining, or a full hit on a
                                draining line); the buffer starts a fill where bytes are missing
rco_line           WB_W         the line that serves it
wi_valid           1            write in: a write piece from the write mapper
wi_laddr           LADDR_W
wi_data            LINE_W
wi_strb            LINE_BYTES
wi_rmw             1
wi_user            WI_USER_W    pass-through (rank, bg, ba, row, col)
wao_valid          1            stage C: a new line was allocated (no valid when merged)
wao_line           WB_W         allocated line = write queue entry index
wao_user           WI_USER_W
wao_prev_valid     1            an older line for the same address exists (draining or closed)
wao_prev_line      WB_W         that line: the new one must not drain or fill before it
wb_credit          1            the arbiter may grant one write piece this cycle
================== ============ =============================================================

Line status to the queues, per line (flattened, WB_LINES bits each): ``wb_need_fill`` (the line
has bytes that must be read from DRAM before it can drain or forward: a partial ECC word, a
partial hit, or ``rmw``), ``wb_fwd_ok`` (the line may be forwarded now: complete or filled).

Drain and fill (``fl_dfi`` <-> ``fl_wbuf``): ``drain_req_valid``, ``drain_req_line`` (at WR
issue); exactly two cycles later ``drain_rsp_valid``, ``drain_rsp_data`` (LINE_W),
``drain_rsp_strb`` (LINE_BYTES), ``drain_rsp_poison`` (LINE_WORDS). Drain reads have the
highest priority on the buffer's RAM and a fixed latency. After the drain read the line is freed
unless forward reads still reference it. ``fill_valid``, ``fill_line``, ``fill_data``,
``fill_uerr`` (LINE_WORDS): decoded DRAM data of a fill read; the buffer merges it under the
bytes it does not hold, re-encodes nothing (ECC is computed at drain) and marks the line filled.

Forward (``fl_rdq`` -> ``fl_wbuf`` -> ``fl_rob``): ``fwd_req_valid``, ``fwd_req_ready``,
``fwd_req_line``, ``fwd_req_rob_idx``; the buffer answers with ``fwd_valid``, ``fwd_rob_idx``,
``fwd_data`` (LINE_W) and ``fwd_uerr`` (LINE_WORDS: words of the line that are poisoned, i.e.
came from an uncorrectable fill word and were not overwritten since; the ROB returns SLVERR on
their beats as for ``rd_uerr``) a fixed number of cycles later. ``rdq_line_ref`` (WB_LINES): lines that
read-queue entries still wait to forward; such a line is not freed and takes no merges (a later
write to its address allocates a new line).

Transaction queues (``fl_rdq``, ``fl_wrq``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The read queue allocates every non-DECERR piece from stage C: a forward entry (``rco_fwd``,
waits for ``wb_fwd_ok[line]`` then sends a forward request) or a DRAM entry. The write queue
allocates entry ``wao_line`` on ``wao_valid``. Both export their entries to the scheduler as
flattened vectors (``N`` = queue depth):

================== ============ =============================================================
q_valid            N            entry holds a DRAM command not yet issued
q_bank             N*BANK_W     {rank, bg, ba}
q_row              N*ROW_W
q_col              N*COL_W
q_hit              N            the bank is open on this entry's row (kept by the queue from
                                the issued ACT/PRE commands and ``bank_open``/``bank_row`` at
                                allocation)
q_block            N            dependency not yet resolved that holds the entry's next
                                command (write: WAW on an older line holds the fill and the
                                WR; WAR on an older unissued read to the same address holds
                                the WR only, a fill RD changes nothing in DRAM)
q_urgent           N            read queue only: urgent read
q_fill             N            write queue only: the next command for this entry is a fill RD
q_fill_rd          N            write queue only: q_fill and a forward read waits on the line;
                                the scheduler serves that fill with the reads
q_older            N*N          age matrix, q_older[i*N+j] = entry j is older than entry i
================== ============ =============================================================

Issue from the scheduler: ``rd_issue_valid``, ``rd_issue_idx``; ``wr_issue_valid``,
``wr_issue_idx``, ``wr_issue_fill`` (1: the fill RD was issued, the entry stays). The read queue
also exports ``rdq_addr_valid``/``q_bank``/``q_row``/``q_col`` for the write queue's WAR check,
``rdq_credit`` to the arbiter and ``rdq_line_ref`` to the buffer. The write queue exports
``wrq_count`` (valid entries) for the scheduler's watermarks. Both export per-rank pending
flags ``q_rank_pend`` (NUM_RANKS) to the power manager.

Scheduler and timing checker (``fl_sched``, ``fl_bank``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scheduler picks in cycle c and issues in cycle c+1 at most one column command (RD/WR) and
one row command (ACT, PRE, PREA, REF, MRS, ZQCS, ZQCL, SRE, SRX, PDE, PDX), on different DFI
phases. The issued commands form the command bus, registered in ``fl_sched``, observed by
``fl_bank``, ``fl_rdq``, ``fl_wrq``, ``fl_refresh``, ``fl_power`` and driven to the PHY by
``fl_dfi``:

================== ============ =============================================================
cmd_col_valid      1            column command this cycle
cmd_col_write      1            1 WR, 0 RD
cmd_col_ap         1            auto-precharge (RDA/WRA)
cmd_col_bank       BANK_W       {rank, bg, ba}
cmd_col_col        COL_W
cmd_col_phase      2            DFI phase p0..p3
cmd_col_tag        TAG_W        ROB entry, fill line or write line
cmd_row_valid      1            row-slot command this cycle
cmd_row_type       4            FL_ROW_* (``fl_defs.vh``)
cmd_row_bank       BANK_W       bank (ACT, PRE); rank bits only for rank commands
cmd_row_addr       18           row (ACT) or mode-register value {BG,BA in cmd_row_bank} (MRS)
cmd_row_phase      2
================== ============ =============================================================

``fl_bank`` keeps, for every bank and rank, the earliest DRAM clock at which each command may
issue under every programmed timing (``doc/units/bank.rst`` lists the rules) and registers, for
the cycle after next, per bank: ``bank_rd_ok``, ``bank_wr_ok``, ``bank_act_ok``, ``bank_pre_ok``
(NBANK each) with the earliest phase ``bank_rd_ph``, ``bank_wr_ph``, ``bank_act_ph``,
``bank_pre_ph`` (NBANK*2), per rank ``rank_ref_ok``, ``rank_mrs_ok``, ``rank_zq_ok``,
``rank_sr_ok``, ``rank_pd_ok`` (NUM_RANKS each), and per bank ``bank_open`` (NBANK) and
``bank_row`` (NBANK*ROW_W). The scheduler checks a candidate against the command it issues in
the same cycle as its pick (the one the readiness flags do not yet include).

The scheduler is pipelined in two stages (``doc/units/sched.rst``): the first registers, per
queue and per command group {class, rank, bank group}, the oldest column candidate, and per
rank the row candidates; the second ranks those few candidates with the flags registered for
the issue cycle (so a column command is placed at DRAM-clock resolution) and against the
command on the bus. Policies: in-order (first come, first served: column commands in arrival
order within the served queue, ACT and PRE prepared ahead for the oldest entry of each bank),
row-hit-first (a row that an entry of either queue hits stays open, for at most 32 cycles
without a column command to the bank while another entry misses it; aged and urgent entries
override) and adaptive (row-hit-first, then the history tables of "Adaptive History-Based
Memory Schedulers for Modern Processors", pattern and expected-latency orders interleaved).

Maintenance requests into the scheduler: from ``fl_refresh`` ``ref_req`` (a refresh is owed
and the rank is in an idle slot: nothing of the rank queued, or from half the postponement
limit owed no queued entry of the rank a row hit and an ACT of the rank since its last REF; the extra refresh after a self-refresh exit
once no queued entry of the rank is a row hit; the hits from the queues' ``rq_hit`` /
``wq_hit`` and entry banks, which ``fl_refresh`` also receives; or forced), ``ref_force`` (the postponement limit is reached:
stop new row activity on the rank, precharge all, refresh), ``zq_req`` (per rank);
``fl_refresh`` gives ``maint_due`` (a refresh or ZQCS owed, per rank: no power-down entry) and
``sre_block`` (the extra refresh, a ZQCS or a refresh at the limit owed: no self-refresh entry;
refreshes owed below the limit are carried into self-refresh) to ``fl_power``, which also holds
no entry while ``hold_awake`` (``fl_init``'s ``init_mrs_busy``) is high and tells it of a
requested SRE (``rank_sre_pend``); from ``fl_power`` ``pwr_req_valid``, ``pwr_req_type``
(SRE, SRX, PDE, PDX), ``pwr_req_rank``, ``pwr_req_ready`` and ``rank_block`` (no commands to
the rank); from ``fl_init`` ``init_cmd_valid``, ``init_cmd_type``, ``init_cmd_bank``,
``init_cmd_addr``, ``init_cmd_ready`` and ``init_done`` (before it the scheduler issues only
init commands). ``sched_table`` (2) reports the active history table; ``sched_idle`` that
nothing is queued or in flight in the scheduler.

DFI datapath and ROB (``fl_dfi``, ``fl_rob``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``fl_dfi`` drives the DFI command phases from the command bus (one register stage), reads write
data from the buffer at WR issue, encodes ECC per word and drives ``dfi_wrdata*`` at the
programmed ``tphy_wrlat`` (at least ``FL_PHY_WRLAT_MIN`` nCK), asserts ``dfi_rddata_en`` at
``trddata_en`` after each RD, gathers ``dfi_rddata`` by ``dfi_rddata_valid`` into lines (reads
return in command order), decodes ECC and sends each line to the ROB (``rd_valid``,
``rd_rob_idx``, ``rd_data``, ``rd_uerr``, ``rd_cerr``) or to the buffer (fill). Corrected and
uncorrectable events go to the register file's ECC log (``ecc_ev_*``).

``fl_rob`` holds ROB_DEPTH lines. Entries are allocated at grant, written by ``rd_valid`` (DRAM)
or ``fwd_valid`` (buffer), or completed at allocation (DECERR). It releases a line when it is
complete and no older entry of the same {requester, ID} is still held, at most one line per
cycle, to requester ``rsp_req`` with ``rsp_valid``, ``rsp_ready`` (per requester),
``rsp_data``, ``rsp_id``, ``rsp_meta``, ``rsp_uerr`` (LINE_WORDS), ``rsp_decerr``,
``rsp_cerr``. The port turns the line into R beats.

Data path of a read (idle row hit, cycles of the core clock)
-------------------------------------------------------------

The statement of work's latency target (at most 14 cycles plus the programmed read latency,
excluding the clock crossing) is measured from the cycle the AR word leaves the port's AR
asynchronous FIFO to the cycle the first R beat enters the R asynchronous FIFO. The programmed
read latency is ceil((trddata_en + tphy_rdlat) / 4) cycles. Budget:

===== ======================= =================================================================
Cycle Unit                    Work
===== ======================= =================================================================
0     fl_axi_port             AR popped, first piece computed and registered
1     fl_arb                  grant registered (ROB entry allocated)
2     fl_addr_map             rank/bank/row/column registered
3     fl_wbuf                 CAM compare registered (rco_*)
4     fl_rdq                  entry written; row-hit bit from bank state
5     fl_sched                pick registered
6     fl_sched                command bus (issue)
7     fl_dfi                  RD on dfi_address_pN; then the programmed read latency
+1    fl_dfi                  last phase of the line captured
+2    fl_dfi                  ECC decode registered, line to ROB
+3    fl_rob                  line released (bypass when the entry is the head of its ID)
+4    fl_axi_port             first R beat into the R FIFO
===== ======================= =================================================================

That is 11 cycles plus the read latency, leaving 3 for a phase that spills into the next cycle
and for the register stages a unit may add. A unit that needs more than its row here states it.

Data path of a write
--------------------

AW and W words leave their FIFOs (cycle 0); the port assembles the line (one W beat per cycle;
a 64-byte line is four 128-bit beats), offers the piece (4); grant (5); mapper (6); buffer
allocation or merge (7, the data RAM write one stage later as the pipelined write of "FSM and
Pipelined Cache Memories", section 3); write queue entry (8). B is pushed when the last piece
of the burst is granted. The scheduler drains the line under the watermarks; at WR issue the
DFI datapath reads the line (2 cycles), encodes (1), registers (1) and drives it at tphy_wrlat.

Hazards and their resolution
----------------------------

- Read after write, same line: the read compares its line address with every buffered line (the
  write buffer's CAM) and is served from the buffer (bypassing, "FSM and Pipelined Cache
  Memories", section 6, "check write buffer addresses and bypass"). Where the line lacks some of
  the read's bytes, the buffer fills the line from DRAM first (the same fill as a
  read-modify-write), then forwards; the read never passes the write to DRAM.
- Write after read, same line: a write that arrives while a read to its line waits in the read
  queue allocates a new line (no merge into a line that reads still reference) and is blocked in
  the write queue until the read has issued.
- Write after write: a write to a line that is draining or referenced takes a new line, blocked
  until the older line has issued.
- Buffer RAM structural hazard: one single-ported RAM (banked) serves write-in, merges, fills,
  drains and forwards; drains have fixed priority and latency, the rest stall or bypass from the
  write pipeline register (``doc/units/wbuf.rst``).

DRAM timing rules
-----------------

The timing checker (``fl_bank``) enforces, and the device model checks, these minimum distances
in DRAM clocks between command A at clock Ta and command B at clock Tb (Tb - Ta >= the value).
BL/2 = 4. "Same bank" is rank, bank group and bank; "same group" is rank and bank group.
RDA/WRA behave as RD/WR followed by an internal PRE of the bank at the clock given in the last
rows, from which tRP runs: the device starts it at the later of the column bound and ACT +
tRAS (JESD79-4, "Auto-Precharge Operation", tRAS lockout), so RDA and WRA need not wait for
tRAS. The device does not hold the internal PRE of an RDA for the write recovery of an earlier
WR to the bank, so the controller issues RDA only when RD + tRTP is no earlier than that WR's
CWL + BL/2 + tWR (``fl_bank``, ``bank_rda_ok``); otherwise the read goes as RD and a PRE closes
the bank later.

============================== ======================= ==========================================
A -> B                         Scope                   Minimum distance
============================== ======================= ==========================================
ACT -> RD, WR                  same bank               tRCD
ACT -> PRE                     same bank               tRAS
ACT -> ACT                     same bank               tRC
PRE -> ACT                     same bank               tRP
PREA -> ACT, REF               same rank               tRP
RD -> PRE                      same bank               tRTP
WR -> PRE                      same bank               CWL + BL/2 + tWR
ACT -> ACT                     same rank, same group   tRRD_L
ACT -> ACT                     same rank, other group  tRRD_S
any 4 ACT -> 5th ACT           same rank               tFAW (from the first of the four)
RD -> RD, WR -> WR             same rank, same group   tCCD_L
RD -> RD, WR -> WR             same rank, other group  tCCD_S
RD -> RD, WR -> WR             other rank              BL/2 + tRTRS
RD -> WR                       any rank                tRTW
WR -> RD                       same rank, same group   CWL + BL/2 + tWTR_L
WR -> RD                       same rank, other group  CWL + BL/2 + tWTR_S
WR -> RD                       other rank              max(tCCD_S, CWL + BL/2 + tRTRS - CL)
REF -> any                     same rank               tRFC
MRS -> MRS                     same rank               tMRD
MRS -> any other               same rank               tMOD
ZQCS -> any                    same rank               tZQCS
ZQCL -> any                    same rank               tZQCL
SRE -> SRX                     same rank               tCKESR
SRX -> any but RD              same rank               tXS
SRX -> RD                      same rank               tXSDLL
PDE -> PDX                     same rank               tCKE
PDX -> any                     same rank               tXP
RDA internal PRE               same bank               at max(Ta + tRTP, ACT + tRAS)
WRA internal PRE               same bank               at max(Ta + CWL + BL/2 + tWR, ACT + tRAS)
============================== ======================= ==========================================

State rules: ACT only to a closed bank; RD/WR only to an open bank; REF, MRS, ZQCS, ZQCL, SRE
and PDE only when every bank of the rank is closed (precharge power-down only); no command to a
rank between SRE and SRX or between PDE and PDX other than the exit itself.

Refresh deadline (JESD79-4, "Refresh Command" and "Self-Refresh Operation"): for each rank, with
A(T) the time the rank has been awake (initialization done, not in self-refresh) up to clock T,
the number of REF commands issued while awake is at least floor(A(T) / tREFI) - P at every
clock, where P is the programmed postponement limit (at most 8): the postponed count does not
change in self-refresh, so the refreshes postponed before an entry and after the exit together
never exceed P. After every SRX at least one REF precedes the next SRE of the rank.

Scheduler rule for back-to-back cycles: the readiness flags registered by ``fl_bank`` at the end
of cycle t count every command up to cycle t and apply to an issue in cycle t+2. The command
issued in cycle t+1 is not in them, so the scheduler, picking in cycle t+1, only allows a
candidate against the command it is issuing in t+1 when: (column after column) same direction,
and either same rank and other group with phase >= previous phase + tCCD_S - 4, or other rank
with phase >= previous phase + BL/2 + tRTRS - 4; (row after row) another rank; (row after
column, column after row) another bank. The column and the row command of one cycle go to
different banks: the column pick avoids the banks of the queue PRE candidates and the ranks of
the PREA candidates of that cycle, and every other row command excludes a column command to
its bank or rank by the flags themselves; they take different phases. A rank-level command
(PREA, REF, MRS, ZQCS, ZQCL, SRE, SRX, PDE, PDX) goes with no other command to its rank in its
own cycle or the next. Everything else waits one cycle for the flags.
