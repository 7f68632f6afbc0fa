Common cells (rtl/common, rtl/tech/asap7)
=========================================

Overview
--------

The common cells are the only place where the design instantiates synchronizers, clock gates
and RAMs, and they provide the FIFOs, arbiters and counters the units share. Every cell is
Verilog-2005, uses the synchronous active-high reset ``rst`` of its clock domain (except
``fl_rst_sync``, which makes it), resets its control state only, and checks its parameters at
elaboration (``$error`` and ``$finish``). Handshakes are valid/ready: a word moves in a cycle
where both are high at the rising clock edge; a source holds valid and data until ready.

File lists: ``rtl/common/common.f`` (generic, technology-independent) and
``rtl/tech/asap7/asap7.f`` (the same list with the ASAP7 versions of ``fl_clk_gate``,
``fl_ram_sp`` and ``fl_ram_1r1w`` and their macro helpers). RTL simulation of the ASAP7 list
adds ``rtl/tech/asap7/asap7_sim.f`` (behavioural models of the library cell and the macros; not
for synthesis or gate-level simulation).

Bound checkers: ``dv/assertions/fl_<cell>_chk.sv``, bound to every instance by
``dv/assertions/fl_cells_bind.sv``. Formal proofs: ``dv/formal/fl_arb_rr``,
``dv/formal/fl_fifo_sync``, ``dv/formal/fl_skid``, ``dv/formal/fl_credit`` (see Verification
below).

=================== ======================================================================
Cell                Function
=================== ======================================================================
fl_sync_bit         per-bit multi-flop synchronizer
fl_sync_pulse       toggle-based pulse crossing
fl_rst_sync         external active-low reset to synchronous active-high ``rst``
fl_cdc_handshake    one word at a time across clocks, request/acknowledge toggles
fl_fifo_async       dual-clock FIFO, Gray pointers, flop storage
fl_fifo_sync        single-clock FIFO, any depth
fl_skid             two-entry register slice
fl_clk_gate         integrated clock gate
fl_ram_sp           single-port synchronous RAM
fl_ram_1r1w         one-write one-read synchronous RAM
fl_arb_rr           round-robin arbiter with lock-in
fl_arb_prio         fixed-priority arbiter (lowest index)
fl_onehot_enc       one-hot to binary encoder
fl_lzc              index of the lowest set bit (trailing-zero count)
fl_age_matrix       allocation-order matrix with oldest pick
fl_credit           credit counter
fl_prefix_or        parallel-prefix OR, building block of the pick cells
=================== ======================================================================

Clock-domain crossing cells
---------------------------

fl_sync_bit
~~~~~~~~~~~

Parameters ``WIDTH`` (>= 1), ``STAGES`` (>= 2). Ports: ``clk``, ``rst`` (destination domain),
``d[WIDTH-1:0]`` (asynchronous), ``q[WIDTH-1:0]``.

Each bit passes through ``STAGES`` flops; ``q`` is the last stage. Latency ``STAGES`` cycles
plus up to one cycle of sampling uncertainty. Reset clears every stage to 0.

Hazard: the bits of a bus are synchronized independently and can arrive in different cycles.
Use it only for single bits, Gray-coded values (one bit changes at a time, registered in the
source domain) or quasi-static buses that are stable for several destination cycles before they
are used. The source signal must come straight from a flop of the source domain (no
combinational logic in front of the synchronizer).

SDC names: the chain is the flat vector ``sync_reg`` of each instance; stage ``s`` of bit ``b``
is ``sync_reg[s*WIDTH+b]`` and stage 0 samples ``d``. The path into ``sync_reg`` stage 0 is
asynchronous; the stages should be placed together (no logic between them).

fl_sync_pulse
~~~~~~~~~~~~~

Parameter ``SYNC_STAGES`` (default 2). Ports: ``src_clk``, ``src_rst``, ``src_pulse``;
``dst_clk``, ``dst_rst``, ``dst_pulse``.

A source toggle flop flips on every ``src_pulse``; its level crosses through ``fl_sync_bit``
and an edge detector produces a one-cycle ``dst_pulse`` per level change. Latency:
``SYNC_STAGES`` to ``SYNC_STAGES``\ +1 ``dst_clk`` cycles. One ``dst_pulse`` per ``src_pulse``.

Spacing limit: there is no acknowledge, so each toggle level must be sampled by the destination.
The real limit is that consecutive source pulses are more than one ``dst_clk`` period plus the
synchronizer aperture apart; design for at least two ``dst_clk`` periods. The checker asserts
both the documented limit of four ``src_clk`` cycles (sufficient while the destination period is
at most twice the source period) and at least two ``dst_clk`` edges between pulses (the real
limit, needed for slow destinations such as core to APB). Closer pulses merge or cancel.

Reset: assert ``src_rst`` and ``dst_rst`` together: overlapping, each for at least four cycles
of its own clock, ``dst_rst`` high no later than ``SYNC_STAGES`` ``dst_clk`` cycles after
``src_rst`` rises. The bound checker counts the resets of at least four cycles on each side and
flags counts that differ while neither side is in reset. Both resets clear the toggle levels, so
a pulse in flight at the reset is lost (or delivered before ``dst_rst`` takes effect), never
delivered after it; a ``src_pulse`` taken after ``src_rst`` falls while ``dst_rst`` is still high
is delivered once ``dst_rst`` falls. A reset of one side alone, or ``src_rst`` more than
``SYNC_STAGES`` ``dst_clk`` cycles before ``dst_rst``, can emit one spurious ``dst_pulse``.

fl_rst_sync
~~~~~~~~~~~

Parameter ``STAGES`` (default 2). Ports: ``clk``, ``rst_in_n`` (external, active low,
asynchronous to ``clk``), ``rst`` (synchronous active-high reset of the ``clk`` domain).

A plain synchronizer of the inverted input (instance ``u_sync``, flops ``sync_reg``). ``rst``
asserts ``STAGES`` cycles after ``rst_in_n`` falls and deasserts ``STAGES`` cycles after it
rises (plus up to one cycle of sampling). Assertion is synchronous too: the clock must run
while ``rst_in_n`` is low, and ``rst_in_n`` must stay low at least ``STAGES``\ +1 cycles.
``rst`` is unknown after power-up until the chain has filled.

fl_cdc_handshake
~~~~~~~~~~~~~~~~

Parameters ``WIDTH``, ``SYNC_STAGES`` (default 2). Source ports ``src_clk``, ``src_rst``,
``src_valid``, ``src_ready``, ``src_data``; destination ports ``dst_clk``, ``dst_rst``,
``dst_valid``, ``dst_ready``, ``dst_data``.

``src_valid && src_ready`` captures ``src_data`` in a holding register and flips the request
toggle; ``src_ready`` is low until the acknowledge toggle has come back. The destination sees
the request level change through ``fl_sync_bit``, loads the holding register into its output
register and raises ``dst_valid``, which holds with stable ``dst_data`` until ``dst_ready``;
then it flips the acknowledge toggle. One word in flight at a time.

Latency: accepted word to ``dst_valid`` ``SYNC_STAGES``\ +1 destination cycles (+1 sampling);
``dst_ready`` to ``src_ready`` ``SYNC_STAGES`` source cycles (+1). Throughput one word per round
trip: for register accesses and control words, not for streams.

Hazard: the holding register is read in the destination domain without a synchronizer. It is
written only when no request is outstanding and stays stable until the acknowledge returns, so
it is stable for at least ``SYNC_STAGES`` destination cycles before it is sampled. The path
holding register -> ``dst_data_reg`` needs a max delay of at most one destination period
(datapath only) rather than a plain false path. Both resets must be asserted together.

fl_fifo_async
~~~~~~~~~~~~~

Parameters ``WIDTH``, ``DEPTH`` (power of two, >= 4, default 8), ``SYNC_STAGES`` (default 2).
Source ports ``s_clk``, ``s_rst``, ``s_valid``, ``s_ready``, ``s_data``, ``s_two_free``,
``s_empty``; destination ports ``m_clk``, ``m_rst``, ``m_valid``, ``m_ready``, ``m_data``.

Write and read pointers are ``$clog2(DEPTH)``\ +1 bits, kept in binary and in Gray code in their
own domain; the registered Gray pointer crosses through ``fl_sync_bit``. Full: the write pointer
equals the synchronized read pointer with its top two bits inverted. Empty: the read pointer
equals the synchronized write pointer. ``s_two_free``: at least two words are free in the
source-domain view (the incremented write pointer does not meet the full match either), so a
source that pushes in this cycle may push again in the next without looking at ``s_ready``
(the AXI port's B FIFO). ``s_empty`` is the source-domain view that every written
word has been read (it rises ``SYNC_STAGES`` to ``SYNC_STAGES``\ +1 source cycles after the last
read). Storage is a flop array written in ``s_clk``; ``m_data`` is read combinationally through
the registered read pointer and is stable while ``m_valid`` is high and ``m_ready`` low.

Throughput one word per cycle on each side. Latency: a pushed word reaches ``m_valid`` after
``SYNC_STAGES``\ +1 destination cycles (+1 sampling); freed space reaches ``s_ready`` after
``SYNC_STAGES``\ +1 source cycles. With equal clocks the round trip is about 2 x
(``SYNC_STAGES``\ +1) cycles, so ``DEPTH`` 8 sustains full rate at ``SYNC_STAGES`` = 2.

Hazards: the storage word at the read pointer crosses to ``m_clk`` without a synchronizer; it
was written at least ``SYNC_STAGES`` destination cycles before ``m_valid`` showed it. The paths
storage -> ``m_clk`` logic and Gray pointer -> ``sync_reg`` need a max delay of at most one
destination period (datapath only). Both resets must be asserted together; one-sided reset is
not supported and the checker flags it (reset pulse counts of the two sides differ when both are
out of reset). Release may be in any order. Between the two reset assertions (a few cycles apart
when each reset comes from its own ``fl_rst_sync``) the side still running can see the other
pointer return to zero and may show spurious words or space; its own reset follows and clears
them. A user that must restart one side alone (the AXI port on a port reset) does not reset
the FIFO: it stops pushing and popping on that side, has the other side stop too, and pops
every word left on both sides (``doc/units/axi_port.rst``, "Port reset").

Single-clock cells
------------------

fl_fifo_sync
~~~~~~~~~~~~

Parameters ``WIDTH``, ``DEPTH`` (>= 2, any value), ``CTRL_W`` (0 to ``WIDTH``, default 0).
Ports ``clk``, ``rst``, ``s_valid``, ``s_ready``, ``s_data``, ``m_valid``, ``m_ready``,
``m_data``, ``level[$clog2(DEPTH+1)-1:0]``.

Reset: pointers, level and flags, and the top ``CTRL_W`` bits of every storage word; the other
storage bits are not reset. A field that the consumer decodes into control (an index into a
one-hot select) goes in those bits: while the FIFO is empty its head then reads 0, not a value
never written. Qualifying the decode by ``m_valid`` is not enough at gate level: logic
synthesis may restructure it so that an X in those bits reaches the decoded control
(``make gls``, the netlist started from X).

Flop storage; pointers wrap by comparison with ``DEPTH``-1 (no modulo), so any depth works.
``m_valid``, ``level`` and the full flag are registers; ``m_data`` is read combinationally at the
read pointer and is stable while stalled. Latency: a word pushed in cycle t is at ``m_valid`` in
cycle t+1. One push and one pop per cycle. When full, a push is accepted only together with a
pop: ``s_ready = !full || m_ready``. This is the one combinational path from ``m_ready`` to
``s_ready``; a user that must not have it puts an ``fl_skid`` in front.

fl_skid
~~~~~~~

Parameter ``WIDTH``. Ports ``clk``, ``rst``, ``s_valid``, ``s_ready``, ``s_data``, ``m_valid``,
``m_ready``, ``m_data``.

Two-entry register slice: an output register and a skid register. ``s_ready`` is the inverted
skid-valid flop and ``m_valid`` the output-valid flop, so there is no combinational path between
the sides. Latency one cycle; full throughput. When the output is stalled and full, one more
word is taken into the skid register and ``s_ready`` drops in the next cycle; the skid word
drains first.

No unit of ``fl_ddrc`` instantiates it, at either configuration: it is there for a user of
``fl_fifo_sync`` that must not have that FIFO's path from ``m_ready`` to ``s_ready``. Its bound
checker therefore runs in no simulation of the suite; the formal proof (Verification below)
checks the cell alone.

fl_clk_gate
~~~~~~~~~~~

Ports ``clk_in``, ``en``, ``test_en``, ``clk_out``.

Latch-based integrated clock gate: a latch transparent while ``clk_in`` is low holds
``en | test_en``; ``clk_out = clk_in & latch``. ``en`` must come from logic clocked by
``clk_in`` and settle before the rising edge. ``test_en`` forces the clock on for scan. The
generic model contains an intended latch (Yosys makes a ``$dlatch`` of it), so a design-wide
latch check has to exempt ``fl_clk_gate``; with the ASAP7 list the latch is inside the library
cell. The ASAP7 version instantiates ``ICGx1_ASAP7_75t_R`` (CLK, ENA, SE, GCLK),
the same cell the flow's own clock-gate mapping uses; the platform lists ``ICG*`` as do-not-use
for the optimizer, which does not remove an instantiated cell.

Memories
--------

fl_ram_sp
~~~~~~~~~

Parameters ``DEPTH``, ``WIDTH``. Ports ``clk``, ``en``, ``we``,
``addr[$clog2(DEPTH)-1:0]`` (at least one bit), ``wdata``, ``rdata``.

One access per cycle: ``en && we`` writes, ``en && !we`` reads. ``rdata`` is valid in the cycle
after a read and holds until the next read; a write never changes ``rdata``. No write mask, no
reset. An address >= ``DEPTH`` is a usage error (checker). ``rdata`` is undefined until the
first read.

ASAP7 version: flops or a tiling of ``fakeram7`` macros, whichever has the smaller area,
chosen at elaboration; arrays of more than 4096 bits always take macros (the flow does not map
larger arrays to flops). The macro is chosen for the smallest footprint: macro area with the
2 um placement halo, plus a fixed 200 um2 per macro for power straps and pin access, times the
number of macros (``ceil(DEPTH/depth)`` banks by ``ceil(WIDTH/width)`` slices). The flop array
counts 0.705 um2 per bit (DFFHQx4 0.3645 um2 and 0.34 um2 of write-enable and read multiplexer
logic); ``doc/signoff.rst``, "RAM macros and area", gives the sources of the constants and the
choice for every array of both configurations. Only the addressed bank is enabled. The macro
output is not relied on to hold: a hold register captures it in the cycle after a read, and
``rdata`` selects the macro output only in that cycle. Sizes with both LEF and Liberty views
in the platform, all usable: 64x21, 64x25, 64x28, 64x256, 128x64, 256x32, 256x34, 256x256,
2048x39. Examples of the choice: 200x40 -> 2 x 128x64; 32x512 -> 2 x 64x256; 64x72 -> 3 x
64x25; 2048x64 -> 2 x 2048x39; 512x128 -> 8 x 128x64; 16x256 -> 1 x 64x256 (2,092 against
2,888 um2 in flops); 8x256 -> flops (1,444 against 2,092 um2).

fl_ram_1r1w
~~~~~~~~~~~

Parameters ``DEPTH``, ``WIDTH``. Ports ``clk``, ``wen``, ``waddr``, ``wdata``, ``ren``,
``raddr``, ``rdata``.

One write and one read per cycle, one-cycle read latency, ``rdata`` holds until the next read.
A read of the address written in the same cycle is a usage error (checker; the data returned is
undefined in the macro version). ASAP7 version: flops or a tiling of ``fakeregfile`` macros
(32x46, 64x64, 128x64; pins ``rclk``, ``ren_in``, ``raddr_in``, ``rdata_out``, ``wclk``,
``wen_in``, ``waddr_in``, ``wdata_in``, ``wmask_in``), by area, chosen like ``fl_ram_sp``
(arrays of more than 4096 bits always macros; doorbell-cam's 16 x 256 ROB RAM takes four
64x64); both macro clocks are ``clk``, the write mask is tied to ones (assumed active
high: the Liberty view does not state the polarity). Examples: 32x512 -> 8 x 64x64; 200x40 ->
2 x 128x64; 2048x64 -> 16 x 128x64.

Simulation models: the platform's ``.v`` models OR the write data into the array and return X
when ``ce_in`` is low, and its ``fakeregfile`` model has one-port pins. ``rtl/tech/asap7/sim``
holds models with the real pins: full-word write, one-cycle read, X after a write cycle
(``fakeram7``) or for a same-address read and write (``fakeregfile``), output held otherwise.
Gate-level simulation of a netlist uses other models of the same macros
(``dv/gls/asap7_macros_gls.v``; Sign-off flow, "Gate-level macro models").

Pick and count cells
--------------------

fl_prefix_or, fl_arb_prio, fl_onehot_enc, fl_lzc
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

All combinational, parameter ``N`` (>= 1); index outputs are ``$clog2(N)`` bits (at least one).

- ``fl_prefix_or``: ``out[i] = |in[i:0]``, Kogge-Stone tree of ``$clog2(N)`` levels.
- ``fl_arb_prio``: ``req`` -> ``gnt`` (one-hot, lowest index wins), ``gnt_valid`` (``|req``),
  ``gnt_idx``. ``gnt = req & ~(prefix OR of the lower bits)``, then ``fl_onehot_enc``.
- ``fl_onehot_enc``: ``onehot`` -> ``idx``, ``valid``. ``idx[b]`` is the OR of the inputs whose
  index has bit b set. With more than one bit set ``idx`` is the OR of their indices (usage
  error, checker); with none ``idx`` is 0.
- ``fl_lzc``: ``in`` -> ``cnt`` (index of the lowest set bit), ``valid`` (``|in``). Balanced
  tree; each node merges halves as ``cnt = vl ? {0, cnt_lo} : {1, cnt_hi}``. With no bit set
  ``cnt`` reads all ones.

fl_arb_rr
~~~~~~~~~

Parameter ``N`` (1..64). Ports ``clk``, ``rst``, ``req[N-1:0]``, ``ack``, ``gnt[N-1:0]``,
``gnt_valid``, ``gnt_idx``.

A priority-mask register (thermometer: ones at and after the round-robin start) selects between
a fixed-priority pick of ``req & mask`` and, when that is empty, of ``req``. ``gnt`` is one-hot
and combinational from ``req`` and the mask. ``ack`` means the current grant was taken this
cycle: the mask moves past the granted requester. While a grant is not acked, the mask moves to
start at the granted requester, so the grant stays while its request stays (lock-in); if the
request drops, arbitration continues from that position. Fairness: a requester that holds its
request sees at most N-1 acks to others before its own. ``ack`` without ``gnt_valid`` is a usage
error (checker; the mask then restarts at requester 0). Structure: two ``fl_arb_prio`` trees and
one ``fl_prefix_or`` for the next mask, about 3 x ``$clog2(N)`` gate levels from ``req`` to the
mask register; no serial scan.

fl_age_matrix
~~~~~~~~~~~~~

Parameter ``N`` (2..64). Ports ``clk``, ``rst``, ``alloc_valid``, ``alloc_idx``, ``req[N-1:0]``,
``oldest[N-1:0]``, ``older[N*N-1:0]``.

``older[i*N+j] = 1`` means entry j was allocated before entry i. An allocation (at most one per
cycle) makes the entry the youngest from the next cycle. Freeing is implicit: a free entry does
not request, and its matrix bits are stale; users mask ``older`` with their own liveness bits.
``oldest[i] = req[i] && !(|(req & older row i))``, combinational; one-hot for any non-zero
``req`` because the matrix is always a total order (reset order: by index, entry 0 oldest).
Only the N(N-1)/2 bits below the diagonal are flops (2016 at N = 64); the upper half is their
complement. An ``alloc_idx`` >= N allocates nothing (usage error, checker).

fl_credit
~~~~~~~~~

Parameter ``MAX`` (>= 1). Ports ``clk``, ``rst``, ``take``, ``give``, ``avail``,
``count[$clog2(MAX+1)-1:0]``.

Counter reset to ``MAX``; ``take`` decrements, ``give`` increments, both in one cycle cancel.
``count`` and ``avail`` (``count != 0``) are registers and reflect a take or give in the next
cycle. ``take`` with ``count`` = 0 and ``give`` with ``count`` = ``MAX`` are usage errors
(checker); the counter then saturates instead of wrapping.

Verification
------------

Checkers (``dv/assertions``): concurrent SVA for the clocked cells, deferred immediate assertions
for the combinational ones, every assertion labelled. FIFO, skid and handshake checkers assert
the source obligations (valid held until ready, data stable while stalled) and compare the cell
with a reference queue (no drop, duplicate or reorder; level equals pushes minus pops); the
arbiter checkers assert one-hot grants to requesters only, lock-in and the N-1 fairness bound;
the RAM checkers keep a reference array and check read data, hold, address range and (1R1W) no
same-address read and write; the credit checker bounds and a reference count. The dual-clock
checkers flag a one-sided reset.

Each checker was run in Verilator on a random test with the cell in a clean state (no assertion)
and with planted faults (a one-line RTL change or a usage violation), each of which fired its
assertion. These tests are scratch work and are not part of the repository.

Formal (SymbiYosys, ``abc pdr``, unbounded proofs; run from the repository root):

- ``sby -f dv/formal/fl_arb_rr/fl_arb_rr.sby``: N = 1, 4, 5; one-hot grant, grant only to a
  requester, a grant whenever a request exists, ``gnt_valid``/``gnt_idx`` consistent, lock-in,
  at most N-1 acks to others while an arbitrary requester holds its request; a cover shows the
  bound N-1 is reached.
- ``sby -f dv/formal/fl_fifo_sync/fl_fifo_sync.sby``: DEPTH = 2, 3, 4, and 3 with ``CTRL_W`` 2
  and 4 with ``CTRL_W`` = ``WIDTH``; two arbitrary words leave in order with their values,
  level equals a push/pop counter, ``m_valid`` and ``s_ready`` match it.
- ``sby -f dv/formal/fl_skid/fl_skid.sby``: WIDTH = 1 and 4; two arbitrary words leave in order
  with their values, through the output register alone or through the skid register; the held
  count (pushes minus pops) is at most two, ``m_valid`` and ``s_ready`` equal its decodes, and
  ``m_valid`` and ``m_data`` hold while the output is stalled; a cover reaches two words held.
- ``sby -f dv/formal/fl_credit/fl_credit.sby``: MAX = 1, 4, 5; count within 0..MAX and ``avail``
  consistent for any take/give; with legal usage assumed, count equals a reference counter.

- ``dv/formal/fl_arb_prio``: N = 1, 2, 3, 5, 7, 8, 16; ``dv/formal/fl_fifo_async``: both clocks
  (multiclock), DEPTH 4 and 8, two and three synchronizer stages, a single reset for both
  sides as the reset rule requires. The unit-level proofs of the port arbiter's pick and
  credit gating (``dv/formal/fl_arb_pick``, ``dv/formal/fl_arb``) and of the ROB free list
  (``dv/formal/fl_rob_alloc``) use the same flow. The arbiter's aging bound is proved with
  urgent grants and waits between (L + N - 2 grants to others in the cycles the requester is
  offered, the count kept while it waits; tight by a cover).

``make formal`` runs every task of every ``.sby`` under ``dv/formal`` from the repository root,
``FORMAL_JOBS`` at a time (default one per core; each task in its own work folder and status
database, outside make's job server so that its engines race as when it runs alone, the read
admission proof first), prints one verdict line per task as it ends and fails on any task that
is not PASS or left no verdict, except the tasks listed in ``dv/formal/known_fail.txt`` with
their reason, which must end in FAIL (a counterexample) and are reported as KNOWN FAIL.

``read_slang`` does not honour the ``anyconst`` attribute, so the harnesses use free inputs with
a stability assumption for the arbitrary constants. The harness properties are written as
immediate assertions; each also exists as concurrent SVA in the cell's checker. The harnesses of
``fl_fifo_sync`` and ``fl_skid`` share one reference, ``dv/formal/common/fl_formal_fifo_ref.sv``
(the count of words held and the two tracked words).
