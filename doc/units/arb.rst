Port arbiter (fl_arb)
=====================

Overview
--------

``fl_arb`` picks at most one read piece and one write piece per cycle among the NREQ
requesters (the AXI ports, then the maintenance requester ``fl_scrub`` at index NUM_PORTS) and
registers the grants. The grant registers are the ordering point of the request path: from them
on every stage has fixed latency and no back-pressure, so the order of grants is the order of
accesses for one line address (a read and a write granted in the same cycle: the read is
older).

Files (``rtl/arb/``): ``fl_arb.v`` (grant conditions, payload muxes, grant registers),
``fl_arb_pick.v`` (one direction's policy, instantiated twice), ``fl_arb_admit.v`` (read
admission: per-requester ROB line caps and the urgent reserves of ROB lines and read-queue
entries; it masks the read requests that reach ``fl_arb``), ``fl_arb_bw.v`` (bandwidth
regulators and the urgent read budget; it masks the admitted reads and the writes that reach
``fl_arb``), ``fl_arb_bucket.v`` (one token bucket, two per port). Their registers are in
``rtl/regs/fl_regs_bw.v``. Common cells: ``fl_arb_prio``, ``fl_prefix_or``.

Interfaces
----------

================ ===============================================================================
Group            Signals
================ ===============================================================================
Configuration    cfg_arb_weight (PW_W = 4 bits per requester, ARB_WEIGHT), cfg_arb_qos_en,
                 cfg_arb_age_limit (ARB.age_limit, in grants; 0 disables aging)
Read pieces      rd_req_valid, rd_req_ready, rd_req_laddr, rd_req_id, rd_req_qos, rd_req_urgent,
                 rd_req_meta, rd_req_decerr (per requester, flattened); ``fl_arb`` sees
                 rd_req_valid and rd_req_urgent through ``fl_arb_admit`` (below)
Admission        cfg_rob_cap (8 bits per requester, requester k at [8k +: 8]),
                 cfg_urgent_rob_rsv, cfg_urgent_rdq_rsv (8 bits each); rob_rel (per
                 requester: one ROB line released, the ROB's rsp_valid); line_done (per
                 requester: one line left the requester's line buffer, the port's
                 rsp_line_done; the scrubber's rsp_valid); rdq_rel_dram (a RD of a read-queue
                 entry issued), rdq_rel_fwd (a forward entry handed to the write buffer);
                 adm_rd_valid, adm_rd_urgent (out, to ``fl_arb``)
Write pieces     wr_req_valid, wr_req_ready, wr_req_laddr, wr_req_qos, wr_req_data, wr_req_strb,
                 wr_req_rmw (per requester, flattened); ``fl_arb`` sees wr_req_valid through
                 ``fl_arb_bw``
Regulators       cfg_bw_rd, cfg_bw_wr (BW_RD / BW_WR, 32 bits per port), cfg_urgent_grants,
                 cfg_urgent_window (URGENT_BUDGET); rd_urgent_bud (out, to the admission);
                 rd_reg_valid, rd_reg_wait, wr_reg_valid, wr_reg_wait (out, to ``fl_arb``:
                 rd_req_valid / wr_req_valid and rd_req_wait / wr_req_wait); ev_rd_grant,
                 ev_wr_grant, ev_rd_held, ev_wr_held (out, per port, to ``fl_regs_bw``)
ROB allocation   rob_alloc_valid, rob_alloc_idx (in, the ROB's registered free entry),
                 rob_alloc (out, = read grant)
Credits          rdq_credit (read queue), wb_credit (write data buffer)
Read grant       a_rd_valid, a_rd_req, a_rd_laddr, a_rd_id, a_rd_meta, a_rd_decerr, a_rd_urgent,
                 a_rd_rob_idx (registered)
Write grant      a_wr_valid, a_wr_req, a_wr_laddr, a_wr_data, a_wr_strb, a_wr_rmw (registered)
================ ===============================================================================

Handshakes
----------

``rd_req_ready[k]`` and ``wr_req_ready[k]`` are the combinational grant: AXI rules, the valid
of a requester never depends on its ready. A read is granted only with ``rob_alloc_valid`` and,
unless it is DECERR, ``rdq_credit``; ``rob_alloc`` is high with the grant, and the ROB entry
``rob_alloc_idx`` of that cycle goes into the grant register. A DECERR read never enters the
read queue, so it does not wait for a read-queue credit; it takes a ROB entry (it keeps the
per-ID order). While ``rdq_credit`` is low only the DECERR reads are offered to the read pick
(``rd_offer``); the other reads wait and keep their aging state (``req_wait`` of
``fl_arb_pick``). The ROB offer and ``wb_credit`` gate the grant only; the pick does not wait
for them. A write is granted only with ``wb_credit``.

``rd_req_wait`` / ``wr_req_wait``: requesters with a piece that the read admission (reads) or
the bandwidth regulator holds back (``fl_ddrc_req`` ORs the admission's held reads,
``rd_req_valid & ~adm_rd_valid``, into the regulator's read wait flags); their valid is low
at ``fl_arb``, and they too keep their aging state.

Latency: a grant in cycle t is on ``a_rd_*`` / ``a_wr_*`` in t + 1, valid for one cycle; the
payload registers are enable-only (loaded with the grant).

Read admission (fl_arb_admit)
-----------------------------

A read piece reaches the pick only while it is admitted. Three limits, each a registered flag
per cycle:

1. Line cap per requester. ``rob_held[k]`` counts the lines of requester k that are in the ROB
   or in the port's line buffer: up in the cycle of its read grant (``rd_req_ready[k]``), down
   in the cycle a line leaves the port's line buffer (``line_done[k]``: its last beat is
   written into the port's R FIFO, or dropped while the port is flushed for its reset). The
   ROB presents a line (``rsp_valid[k]``) into that buffer, which holds up to four lines; the
   count goes down only when the line is in the R FIFO, so the lines buffered in the port stay
   in it. Requester k is admitted while ``rob_held[k] < cap[k]``, cap[k] =
   cfg_rob_cap[8k +: 8] (0 counts as 1, so a port cannot be locked out). So a port that holds
   RREADY low keeps at most cap[k] lines in the ROB and its line buffer, plus what its R FIFO
   holds (8 beats), and the other requesters keep the rest of the ROB. A port reset does not
   leak lines from the count: the core side of a port is reset only after its line buffer has
   drained (``doc/units/axi_port.rst``, "Port reset"). The scrubber takes each line at
   ``rsp_valid``; its ``line_done`` is that signal.
2. Urgent ROB reserve. ``rob_free`` counts the ROB lines not held (ROB_DEPTH at reset; down
   at every read grant, up at every ``rsp_valid``). A read that is not urgent is admitted only
   while ``rob_free > rsv`` with rsv = min(cfg_urgent_rob_rsv, ROB_DEPTH - 1): the last rsv
   lines are taken by urgent reads only.
3. Urgent read-queue reserve. ``rdq_free`` counts the read-queue entries not taken (RDQ_DEPTH
   at reset; down at every read grant that is not DECERR, up one cycle after each
   ``rdq_rel_dram`` and ``rdq_rel_fwd``, the two events that free an entry of ``fl_rdq``). A
   read that is not urgent is admitted only while ``rdq_free > min(cfg_urgent_rdq_rsv,
   RDQ_DEPTH - 1)``. The read-queue credit ``rdq_credit`` still gates every grant; the reserve
   only keeps entries back from reads that are not urgent.

``adm_rd_valid[k] = rd_req_valid[k] && cap_ok[k] && (rd_req_urgent[k] || (rob_rsv_ok &&
rdq_rsv_ok))`` and ``adm_rd_urgent = rd_req_urgent & adm_rd_valid``. A requester that is not
admitted is not offered to ``fl_arb_pick`` but waits there (``req_wait``: it keeps its aging
state, it takes no round-robin turn), so a capped port never blocks the grant of another one. DECERR reads take a ROB line and are
admitted under the same rules.

Every count is exact in the cycle after the event that moves it, except that the read-queue
releases are taken one cycle late (they come from the scheduler's issue cycle); that lag only
makes the reserve stricter. The flags are computed without an adder after the grant: the
registered count, its +1 and -1 (and +2 for the two read-queue releases) and their compares
against the caps are formed from registers in the cycle before; the grant of the cycle selects
among them through a 2:1 mux into the flag and count registers. No sum over the requesters
exists (the totals are counters of their own). The reserve flags are shared by all
requesters, the cap flags are per requester: the admission adds one AND-OR level in front of
the pick.

Formal: ``dv/formal/fl_arb_admit`` proves (k-induction, ``smtbmc``) with reference counts of
its own that a requester is granted only below its cap and never holds more lines than it, and
that a read that is not urgent is never granted into either reserve, for two requesters with
ROB 4 and read queue 2 and at the sizes of both configurations (three requesters, ROB 16, read
queue 8; seven, 64 and 32). The harness also asserts that the unit's counts and flags equal
its reference counts and the compares on them, which makes the properties inductive; assumed: constant configuration, one grant per cycle of an admitted request with
a ROB line and (unless DECERR) a read-queue entry free, one ROB line presented per cycle by a
requester that holds one, read-queue releases of entries taken. The same properties, and the
assumptions as checks, are concurrent SVA in ``dv/assertions/fl_arb_admit_chk.sv``, bound into
``fl_arb_admit``.

Checker: ``dv/assertions/fl_rob_cap_chk.sv``, bound into ``fl_ddrc``, keeps its own counts
from the grant register (``a_rd_valid``, ``a_rd_req``, ``a_rd_urgent``, ``a_rd_decerr``), the ROB's
``rsp_valid``, the ports' ``rsp_line_done`` and the read queue's releases, and asserts at every
read grant that the requester's lines in the ROB and its line buffer are below its cap and,
for a read that is not urgent, that more lines and entries than the reserves are free; per
requester, its ROB lines never exceed its lines in the ROB and the buffer; its read-queue count
must be zero whenever ``rdq_empty`` is high.

Limits, by design: the caps are not checked against each other (their sum may exceed
ROB_DEPTH; the reserve and the caps together decide); a cap or reserve changed under traffic
takes effect for the next grants, lines already held stay.

Policy
------

Each direction runs the same policy (``fl_arb_pick``); the write direction has no urgent
class. Among the requesters with a valid piece, the candidate class is the first non-empty one
of:

1. urgent reads (``rd_req_urgent``: the port's ARURGENT sideband, ARB.port_urgent, or QoS at or
   above ARB.urgent_qos with urgent_qos_en);
2. aged requesters;
3. with ARB.qos_en, the requesters of the highest AxQOS present (a 16-class suffix OR, no
   compare chain);
4. every requester.

Inside a class of urgent reads or of one AxQOS level (with ARB.qos_en low every requester is
in one class), weighted round robin: the requester granted last in the class keeps the grant for
up to cfg_arb_weight[k] consecutive grants of the class (0 counts as 1) while it stays in the
class; then the next requester of the class above it (wrapping) is taken. Each of these classes
(urgent, and each of the 16 AxQOS levels) has its own pointer, and a grant moves only the
pointer of its class: a grant to a requester of another level, an urgent grant or an aged grant
leaves it, so the requesters of one level and one weight are served alike whatever is granted
between them. Both picks are prefix-OR trees (``fl_arb_prio``) on the masks of the chosen
class's pointer.

Aged requesters are served in the order they became aged (requesters aged by the same grant:
lowest index first), not by a pointer: a pointer of the aged class could stand just after a
newly aged requester and put all others ahead of it.

Aging, per requester and direction, an 8-bit count:

- A grant to others is a taken grant (``grant_en`` high) of the aged, QoS or plain classes to
  another requester in a cycle in which the requester is offered (``req`` high). Urgent grants
  are not counted. Each grant to others adds one (saturating at 255).
- The count is kept, with the aged flag, in a cycle in which the requester has a piece that
  waits (``req_wait`` high, ``req`` low): held by the read admission (ROB cap, urgent ROB or
  read-queue reserve), the read-queue credit (reads that are not DECERR) or its bandwidth
  regulator. Grants to others in such a cycle are not counted: the requester cannot be
  granted then, whatever the policy (a cap or a regulator may hold it for any time).
- The count and the aged flag are cleared when the requester is granted (in any class) or has
  neither a request nor a waiting piece.
- At the grant to others that brings the count to cfg_arb_age_limit the requester becomes aged
  (0 disables aging); it is then served ahead of the QoS classes and weights until granted.

Bound: counted as above, no requester sees more than age_limit + NREQ - 2 grants to others
before its grant, whatever the urgent grants and the waits between them: it is aged after
age_limit of them, and the grant that ages it went to a requester that is not aged, so at
most NREQ - 2 aged requesters are ahead of it; requesters aged later go after it. Proved by
``dv/formal/fl_arb_pick`` (N 3 and 7) and checked by ``fl_arb_pick_chk`` in simulation. Under
saturation with ARB.qos_en, a port of a lower AxQOS level therefore gets at least one grant in
age_limit + NREQ - 1 of the grants it is offered for. Urgent reads are ahead of aged requesters
by design, for the display latency target, and are bounded by URGENT_BUDGET (below).

State
-----

Per direction (reset): per AxQOS level and for the urgent class the index of the last granted
requester (NREQ - 1 after reset, so the first grant of a class goes to the lowest requester),
its run count (PW_W bits) and a "one more" flag; per requester the age count and the aged
flag; per pair of requesters one bit of the aging order (NREQ (NREQ - 1) / 2 bits). Indices
rather than one-hot and above masks: 16 x (IDX_W + PW_W + 1) bits per direction instead of
16 x (2 NREQ + IDX_W + PW_W + 1). Each requester takes the index and flag of its own AxQOS
level (a 16:1 mux by its AxQOS, an input) and decodes them into its bits of the last-granted
and above masks, in parallel with the search for the top level; only members of the top level
reach the picks, so the masks are ready no later than registered ones would be. The run count
of the top level is selected by the level's one-hot for the next state only. The write
direction has no urgent
class (its urgent state is constant). The grant valid bits are reset; the grant payload
registers are not.

Bandwidth regulators (fl_arb_bw)
--------------------------------

Specification (register map ``doc/registers.rst``, "Bandwidth regulators"; all counts in core
cycles):

- Per port p (0 .. NUM_PORTS - 1) at 0x400 + 0x20 * p: BW_RD (RW) rate[15:0] in bytes per 1,024
  core cycles, burst[27:16] the bucket depth in line pieces (0 acts as 1), contend[30]
  (regulate only under contention), en[31], reset 0; BW_WR (RW) the same for writes;
  BW_RD_BYTES / BW_WR_BYTES (RO) bytes of the pieces granted to the port (LINE_BYTES a piece);
  BW_RD_HELD / BW_WR_HELD (RO) cycles in which the port had a piece waiting and its regulator
  was the reason it could not be granted. The four counters are 32 bits, wrap, and clear on
  PERF_CTRL.clear. At doorbell-cam the registers of ports 2 .. 5 exist but read 0 and ignore
  writes (as the ROB_CAP bytes of absent requesters).
- URGENT_BUDGET at 0x4C0 (RW): grants[7:0] (0: no budget, reset 0), window[23:8] in cycles
  (reset 0x0400). In each window of ``window`` cycles at most ``grants`` urgent read pieces
  are granted as urgent; further urgent reads of that window compete in their QoS class like
  any other read, so a streaming urgent port cannot starve the others. The window restarts
  when it expires (free-running); a window of 0 acts as 1.
- A token bucket per port and direction, its level in units of 1/1024 byte: each core cycle
  adds ``rate``; the level saturates at burst * LINE_BYTES * 1024; a granted piece subtracts
  LINE_BYTES * 1024 (the level floored at 0). With en = 1 a piece is eligible only while the
  level is at least one piece (LINE_BYTES * 1024). With en = 0 the port is not regulated and
  its bucket stays full, so at en 0 -> 1 the bucket starts full.
- contend = 1: a port whose bucket is empty may still be granted in a cycle in which no other
  requester of that direction that is eligible (has tokens or is unregulated) requests.
- Urgent reads (ARURGENT sideband or port marked urgent, and within URGENT_BUDGET) bypass the
  read bucket (never held by it) and are charged to it with the level floored at 0.
- The scrubber requester is never regulated.
- Reprogramming under traffic takes effect from the next cycle; no piece is lost or
  reordered (a held piece stays in its port, valid, until it is granted).
- Expected accuracy: under saturation a regulated port's achieved read or write bandwidth over
  a window of 16,384 cycles is at most rate * window / 1024 plus ``burst`` pieces plus 5 % (or
  one piece per window, whichever is larger), whatever the depth. With a depth of two pieces or
  more (burst >= 2) it is also at least rate * window / 1024 less 5 % (or one piece). With
  burst 0 or 1 the lower bound does not hold under contention: the bucket cannot hold the
  tokens that arrive while its eligible piece waits for the grant (below, "Tokens while a piece
  waits"), so the port loses rate for every cycle of grant wait; a port that must reach its
  rate under contention is programmed with burst >= 2.
- Timing of a register write: a BW_* write reaches the core domain through the APB clock
  crossing (``fl_apb_cdc``: the core side takes the write a few core cycles after the APB
  access starts, before PREADY rises; the exact cycle depends on the phase of the two clocks)
  and takes effect in the core cycle after that; the counters and the bucket follow the new
  values from there.

Reset values leave every port unregulated and URGENT_BUDGET without a budget, so with the reset
values the arbiter behaves as without regulators.

Structure. ``fl_arb_bw`` sits around the read admission and in front of ``fl_arb``:

- the urgent budget masks the ports' urgent flags before the read admission
  (``rd_urgent_bud``), so an urgent read past the budget is a normal read everywhere: it needs
  the admission's reserves, it is held by its port's read bucket, it takes no urgent grant and
  it is not urgent in the read queue;
- after the admission, each requester's valid is and-ed with its eligibility flag of the
  direction; a requester held so is given to ``fl_arb`` as ``rd_req_wait`` / ``wr_req_wait``
  (it keeps its aging state, it takes no round-robin turn);
- the grants (``rd_req_ready``, ``wr_req_ready``) charge the buckets and count the urgent
  grants of the window.

Tokens while a piece waits. The level saturates at burst pieces in every cycle, whether a
piece of the port waits or not: a bucket with a depth of B pieces never holds more than B
pieces, so after a wait a port takes at most B pieces back to back. A piece that is eligible
(the level holds a piece) but waits for its grant (other requesters win the pick, no
read-queue entry, no write-buffer line, the read admission) therefore loses the tokens that
would take the level past B pieces meanwhile. With a depth of two pieces or more a wait of up
to (B - 1) pieces' worth of rate costs nothing; with burst 0 or 1 every cycle of such a wait
is lost (see "Not implemented").

Start at en 0 -> 1. While en = 0 the level register holds 4095 pieces, the largest depth; in
the first cycle with en = 1 the saturation cuts it to the depth programmed with en. So the
bucket starts full at the new depth also when one APB write sets en, rate and burst together
(a level kept at the depth of the register's previous value, burst 0 after reset, would start
a port at one piece).

Measured with ``dv/run.py -c camera_soc doorbell_cam -t test_bw_regulator`` (seed 431; at
doorbell-cam also seeds 1, 2 and 3): the test passes in both configurations. The held counters
lie inside the test's replay of the bucket (which brackets the cycle in which each register
write takes effect): at doorbell-cam BW_RD_HELD of port 0 23,802 in 22,456 to 23,890 and
BW_WR_HELD 28,546 in 28,360 to 28,656; at camera-soc port 0 20,779 (read) and 27,004 (write)
inside their ranges, port 1 exact. A one-piece bucket stays below the rate under saturation as
the accuracy rule allows (camera-soc port 1 reads, burst 0: 7,040 bytes in the window against
an upper limit of 8,666); the reprogrammed write bucket of three pieces gets its whole rate
(16,384 of 16,384 bytes). The longest gap between DRAM commands under saturation is 141 core
cycles at doorbell-cam and 18 at camera-soc. Earlier runs of the test saw stretches of about
2,000 cycles without a DRAM command in both configurations: a write drain against rows kept
open by queued read hits, until an entry aged; the scheduler now bounds that protection
(scheduler page, ``HOLD_CYCLES``).

Per port and direction one ``fl_arb_bucket``. Its level register is LINE_BYTES * 1024 *
4096 wide (28 bits at camera-soc, 27 at doorbell-cam: up to 4095 pieces, the largest burst);
the eligibility flag ``tokens`` is a register, the level at least one piece. The next level
and flag are formed from registers and the configuration only: sum = level + rate; saturated
when sum >= burst pieces, a compare of the bits above the piece, since the limit is a whole
number of pieces; a granted piece subtracts one from those bits (floored at 0), from the
saturated limit or the sum, whichever applies, prepared in parallel. The grant of the cycle
selects between "no piece" and "one piece" through a 2:1 mux into the level and flag
registers, so no adder lies after the grant (as in ``fl_arb_admit``). With en = 0 the next
level is 4095 pieces (above) and the flag is high.

Eligibility of requester k in a direction: ``base[k] = !en[k] || tokens[k]`` (for reads also
``|| urgent[k]``; the scrubber: 1); ``elig[k] = base[k] || (contend[k] && !any)`` with ``any`` =
some requester of the direction requests with ``base`` high. The wait flag to ``fl_arb`` is
``valid[k] && !elig[k]`` (valid: after the read admission for reads). The held cycle of
BW_*_HELD is a cycle in which the port has a piece waiting and its regulator does not let it
through: for writes the wait flag; for reads ``rd_req_valid[k] && !elig'[k]``, taken before
the read admission, with ``elig'`` formed as ``elig`` but with the urgent flag after the
budget (a read that waits at the admission with an empty bucket is held by its regulator as
well: the admission would otherwise hide the regulator's share of the wait). The held flags
are registered and counted as BW_*_HELD; the grants are registered and counted as
BW_*_BYTES (LINE_BYTES each) in ``fl_regs_bw``. The urgent budget: a free-running window
counter (up to window - 1, then 0), a count of urgent grants in the window and a registered
flag ``urgent_ok`` (grants = 0, or the count below grants), its next value selected by the
urgent grant of the cycle from compares prepared on the registers (count < grants, count + 1 <
grants); a grant in the cycle in which the window expires is counted in the old window.

Timing: in the request path of the pick the regulator adds an AND of registered flags, a
7-input OR and one AND-OR per requester (the contend term); the bucket's adder (level + rate,
28 bits, about 1.1 ns) and the compares are between registers, off the grant path.

Checker: ``dv/assertions/fl_arb_bw_chk.sv`` (bound into ``fl_arb_bw``): no requester is offered
to ``fl_arb`` that its regulator holds; the wait flags are exactly the held valid requests; a
regulated requester without tokens is offered only if it is urgent or (contend) no eligible
requester of its direction requests; at most ``grants`` urgent grants in a window; the
tokens flag equals the checker's own level (saturated at burst pieces, full at the programmed
depth in the first cycle of en = 1) being at least one piece.

Timing
------

Pick: requests and registered policy state through the QoS class decode, the candidate mux and
two 7-input priority trees (beside them the aging-order pick, an AND-OR per requester, and the
chosen level's pointer select and decode), then a 2:1 mux (aged or round robin); the payload goes through an AND-OR mux by the one-hot grant (the
write payload is LINE_W + LINE_BYTES + LADDR_W + 1 bits per requester) into the grant register.
``rd_req_ready`` / ``wr_req_ready`` reach the ports in the same cycle (they enable the port's
next piece register and its FIFO pop): the arbiter's pick plus the port's load enable is the
path between the two units.

Not implemented
---------------

- The urgent reserve protects urgent reads against every other requester, not urgent reads
  of one port against urgent reads of another; a port that issues only urgent reads and holds
  RREADY low is still bounded by its cap.

- Write pieces have no urgent class; weights are shared by both directions.
- The age limit counts grants to others, not cycles.
- The bandwidth regulators count pieces, not bytes of the AXI transfer: a narrow or partial
  piece is charged a whole line (LINE_BYTES), as it uses a whole DRAM burst.
- A bucket of one piece (burst 0 or 1) is full while its piece waits for the grant, and the
  tokens that arrive in that time are lost: under saturation such a port stays below its rate
  by the share of its arbitration wait (the accuracy rule has no lower bound for it,
  above). A depth of two pieces or more absorbs a wait of up to (burst - 1) pieces' worth of
  rate.
