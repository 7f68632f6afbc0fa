AXI4 port front end (fl_axi_port)
=================================

Overview
--------

One ``fl_axi_port`` per AXI4 slave port. It takes AW, W and AR on the port clock, moves them
into the core clock through asynchronous FIFOs, splits every burst into line pieces for the
arbiter (one line is LINE_BYTES: 64 bytes in camera-soc, 32 in doorbell-cam), assembles the
write data of each piece into a whole line with byte strobes, turns the lines released by the
ROB into R beats and returns one B per write burst. Per-ID read order is kept by the ROB: the
port offers the pieces of every burst in burst order, bursts in AR order except that an urgent
burst may overtake a non-urgent burst of another ID (see "Urgent overtaking"), and sends the
lines in the order the ROB releases them.

Files (``rtl/axi_port/``): ``fl_axi_port.v`` (wrapper, stop and idle), ``fl_axi_port_rd.v``
(read half: AR and R FIFOs, outstanding count), ``fl_axi_port_rd_split.v`` (burst split, main
and urgent walks),
``fl_axi_port_rd_beat.v`` (line buffer, R beats), ``fl_axi_port_wr.v`` (write half: AW, W and B
FIFOs, outstanding count), ``fl_axi_port_wr_line.v`` (burst walk, line assembly, B),
``fl_axi_port_burst.v`` (decode of one AR/AW word), ``fl_axi_port_lstep.v`` (next line of a
walk), ``fl_axi_port_excl.v`` (exclusive access monitor), ``fl_axi_port_rst.v`` (port reset
handshake, built from ``fl_sync_bit``).

Interfaces
----------

================ ===============================================================================
Group            Signals
================ ===============================================================================
Port clock       s_axi_aclk; s_axi_rst (the port reset, synchronous: ``s_axi_aresetn[p]``
                 through the top's ``fl_rst_sync``); s_axi_core_rst (the core reset
                 ``core_rst_n`` through a second ``fl_rst_sync`` on the port clock: it resets
                 the port side of the five FIFOs)
AXI4 AW          s_axi_awid, awaddr, awlen, awsize, awburst, awlock (exclusive access),
                 awcache, awprot, awqos, awvalid, awready
AXI4 W           s_axi_wdata, wstrb, wlast, wvalid, wready
AXI4 B           s_axi_bid, bresp, bvalid, bready
AXI4 AR          s_axi_arid, araddr, arlen, arsize, arburst, arlock (exclusive access),
                 arcache, arprot, arqos,
                 arurgent (display read sideband, sampled with the AR), arvalid, arready
AXI4 R           s_axi_rid, rdata, rresp, rlast, rvalid, rready
Wake (port)      s_axi_req_pend: an AR or AW is waiting at a stopped port, or a stopped port
                 is in its reset hold (port-domain register; the top synchronizes it into
                 ``port_wake``)
Core clock       clk (the port's gated core clock), rst
Configuration    cfg_map_limit (first DECERR line), cfg_port_urgent, cfg_urgent_qos_en,
                 cfg_urgent_qos, cfg_ctrl_en (no AR/AW word is popped while low)
Read pieces      rd_req_valid, rd_req_ready, rd_req_laddr, rd_req_id, rd_req_qos, rd_req_urgent,
                 rd_req_meta, rd_req_decerr (to ``fl_arb``)
Write pieces     wr_req_valid, wr_req_ready, wr_req_laddr, wr_req_qos, wr_req_data, wr_req_strb,
                 wr_req_rmw (always 0 from a port)
Read lines       rsp_valid (push, no back-pressure), rsp_ready (level), rsp_data, rsp_id,
                 rsp_meta, rsp_uerr (per ECC word), rsp_decerr (from ``fl_rob``)
Power            port_stop (in), port_idle (out)
================ ===============================================================================

Clock crossing: five ``fl_fifo_async`` (two synchronizer stages): AR, AW and W (8 words each)
into the core clock, R (8 beats) and B (8 responses) back. ``port_stop`` enters the port domain
through a 2-stage ``fl_sync_bit`` and is acknowledged back through a 3-stage one. The port reset
crosses through ``fl_axi_port_rst`` (request into the core, acknowledge back, two stages each).
Nothing else crosses. Both sides of every FIFO are reset by the core reset only (``rst`` on the
core side, ``s_axi_core_rst`` on the port side): a port reset never resets a FIFO, it drains it
(see "Port reset").

Read path
---------

The AR word popped from its FIFO is decoded (``fl_axi_port_burst``): line address and offset
of the first beat, the size (a size above the bus width is taken as the bus width), the beat
count AxLEN + 1 and the wrap description. ``fl_axi_port_rd_split`` then offers one piece per
contiguous run of beats inside one line, in the address order of the beats:

- INCR: one piece per line touched. The first beat may be unaligned (its lanes start at the
  address); every later beat is size-aligned. A narrow burst gives up to LINE_BYTES >> AxSIZE
  beats per piece.
- FIXED (AMBA AXI4, section A3.4.1: every beat has the start address, so a narrow or
  unaligned FIXED burst uses the same byte lanes on every beat): one piece per beat, every piece
  of one beat at the start address's line and offset. Each beat is a separate DRAM read, in
  order for the ID.
- WRAP of 2, 4, 8 or 16 beats: the wrap block is (AxLEN + 1) << AxSIZE bytes. A block inside
  one line gives one piece, or two pieces on that line when the burst does not start at the
  block start (the run up to the block end, then the run from the block start). A block of
  several lines gives one piece per line in wrap order; the first line is visited twice (its
  upper part first, its lower part last). WRAP with any other length walks as INCR.
- An INCR burst that crosses a 4 KB boundary (illegal) continues linearly. The reserved burst
  type (AxBURST = 3) walks as INCR.

Each piece carries ``rd_req_meta`` (``fl_defs.vh``): offset of the first beat in the line, the
size, the number of beats (1..64) and the last-piece flag. ``rd_req_decerr`` is set when the
piece's line address is at or above cfg_map_limit; such a piece is offered like any other (it
takes a ROB entry and returns zero data with RRESP = DECERR). ``rd_req_urgent`` is
s_axi_arurgent, or cfg_port_urgent, or (cfg_urgent_qos_en and ARQOS >= cfg_urgent_qos).
An AR word with ARLOCK set is an exclusive read (see "Exclusive access").

Urgent overtaking
~~~~~~~~~~~~~~~~~

AMBA AXI4 ("Transaction ordering") requires order only among transactions of the same ID, so
an urgent read (a display engine's) does not wait behind the pieces of a long read of another
ID on the same port. ``fl_axi_port_rd_split`` has two split contexts: the main walk and the
urgent walk. A burst is urgent when its pieces carry ``rd_req_urgent`` (above). While the main
walk splits a non-urgent burst, the AR word at the head of the AR FIFO is popped into the
urgent walk when all of these hold:

- it is urgent;
- its ARID differs from the ID of the burst in the main walk. That burst is the only one of
  the port still being split: every earlier burst has all its pieces in the piece register or
  granted, so the urgent burst's pieces follow theirs;
- it is not an exclusive read (ARLOCK = 0): an exclusive read is never taken by the urgent
  walk (it also waits until no burst of the port is open, see "Exclusive access");
- the urgent walk is empty, and the AR word may be popped at all (``cfg_ctrl_en`` high, no
  port reset flush, no exclusive read open).

The pop does not wait for the piece register. From the cycle after the pop, every piece the
piece register takes comes from the urgent walk, one per cycle, until its last piece; then the
main walk resumes where it stopped. The piece already in the piece register stays offered
until it is granted (AXI handshake rule: a valid piece is not withdrawn). No AR word is popped
into the main walk while the urgent walk is open; once the urgent walk is empty, a further
urgent AR word at the head of the AR FIFO may be popped into it under the same conditions while
the main walk is still open. Only the head AR word is considered: an urgent AR behind a
non-urgent AR word in the AR FIFO waits for that word like any other.

Ordering that holds:

- The pieces of each burst are offered in burst order (each walk is one burst).
- Bursts of one ID are offered in AR order: an urgent burst overtakes only the burst in the
  main walk, whose ID is another; AR words behind it in the AR FIFO are popped after it.
- Non-urgent bursts never overtake, and an urgent burst never overtakes another urgent burst
  (a burst in the main walk that is urgent is not overtaken). When cfg_port_urgent is set every
  burst of the port is urgent, so the port keeps strict burst order.
- The ROB links each granted entry behind the tail of its {port, ID} and releases only the
  head of an ID (DFI unit page, "Read reorder buffer"), so the R data of every ID returns in AR
  order; pieces of the urgent ID and of the overtaken ID interleave on R at piece granularity
  (AXI4 read interleaving), which the line buffer handles as any other line order.
- An urgent burst counts as open from its pop, like any burst (core open-burst count,
  ``port_idle``, the port reset drain). In the flush of a port reset no AR word is popped into
  either walk, and both walks are split to their end before the port is drained.

Checker (``dv/assertions/fl_axi_port_rd_split_chk.sv``, bound into every split): a reference
count per ID of the bursts popped whose last piece is not yet in the piece register; at every
pop no burst of the popped ID is open, an exclusive read finds no burst open, a pop beside an
open burst is urgent and finds only one open; an offered piece is held unchanged until taken.

Measured (``test_urgent_hol``, ``dv/run.py -c camera_soc doorbell_cam -t test_urgent_hol``: a
one-line urgent read of one ID issued at once behind a non-urgent 4 KB read of another ID on
the same port, 2 KB at doorbell-cam; AXI AR handshake to the first R beat of the urgent ID,
clock crossings included, mean of 8 samples in core cycles): camera-soc 31.5 (worst 32.0)
against 28.5 on an idle port, doorbell-cam 33.6 (worst 47.2) against 46.4. Before the urgent
walk the same test measured 283.5 and 322.1. The figures with the urgent walk were taken with
the grant monitor's read matching changed to the AXI4 per-ID rule in a copy of the testbench;
the grant monitor in the repository checks strict per-port burst order and reports the
overtaking as an error, so ``test_urgent_hol`` fails against it.

``fl_axi_port_rd_beat`` holds up to ``BUF_LINES`` = 4 lines from the ROB. ``rsp_ready``
(registered) is high while at least two lines are free: the ROB picks a line in the cycle it
sees rsp_ready and presents it one cycle later, so one line can be on its way when rsp_ready
falls. A third line is the head line being walked. A line gives 4 R beats at both
configurations (64 bytes on 128 bits, 32 bytes on 64 bits), one per cycle, so with three lines
the next line is asked for when the new head line has its 4 beats left, and the beats stay back
to back only if the ROB picks the port within 2 cycles of rsp_ready (a line picked in t is
pushed in t + 1 and walked from t + 2). The ROB serves one line per cycle by round robin over
the requesters with rsp_ready high, so under several streaming ports it comes later than that;
the fourth line is that slack, and it stays. Measured with three lines (a copy of the tree with
``BUF_LINES`` = 3 and the pointers wrapping at 2, camera-soc, ``dv/run.py -c camera_soc -t
test_perf_seq,test_fill_wait,test_perf_adaptive,test_bandwidth,test_rready_hold
--no-model-tests``) against the same run of this tree (four lines; its figures are the
README's): test_perf_seq read utilization 0.9093 against 0.9100; test_fill_wait with five
ports streaming 36.2 mean and 59 worst against 31.3 and 54 cycles; test_perf_adaptive 0.6906
adaptive and 0.6516 row-hit-first against 0.7042 and 0.6660 (that run also had the ROB forward
credit at one held line, which left the other figures unchanged in a second run);
test_rready_hold 41.5 mean and 72.0 worst against 40.9 and 71.2; test_bandwidth 0.6078 in
both. A line pushed
into a full buffer (a ROB contract violation) is dropped, never written over a held one. The
head line gives one R beat per cycle: the bus-width slice of the line that holds the beat
address (AXI lane placement), RID, RLAST on the last beat of the last piece, and RRESP:
DECERR for a DECERR piece, else SLVERR when an ECC word (LINE_BYTES / 8 bytes) that overlaps the
beat's valid bytes is marked in rsp_uerr, else EXOKAY for a monitored exclusive read, else OKAY.

Write path
----------

``fl_axi_port_wr_line`` opens a burst with its AW word and walks its W beats, one per cycle.
Each beat is placed into the assembly line at its address; lanes outside the addressed bytes of
a narrow or unaligned beat are ignored, the others are written where WSTRB is set. When the
walk leaves the line (the next beat is in another line) or the burst ends, the line and its
strobes move to the offer register (``wr_req_*``) and assembly of the next piece starts at
once. A WRAP block inside one line is one piece; a WRAP block of several lines gives one piece
per line visit (its first line twice). A FIXED burst places every beat at the start address
(same line, same offset, same lanes): its beats are merged into one piece in beat order, a
later beat's strobed bytes over an earlier beat's, which leaves DRAM as the beats written one
after the other would (DRAM has no side effect on a write). WLAST is not used: a burst ends
after AWLEN + 1 beats.
W beats may arrive before their AW: they wait in the W FIFO (8 beats), then W stalls until the
AW arrives.

A piece at or above cfg_map_limit is consumed (its W beats are taken) but not offered; the
burst's BRESP is then DECERR. A failed exclusive write is consumed in the same way and answered
OKAY (see "Exclusive access"). Every burst gets exactly one B, in AW order, pushed in the cycle
its last piece is granted (a posted write). A burst whose last piece is DECERR uses the offer
register for one cycle as a B-only entry, so its B still follows every earlier piece. The B
FIFO space is checked before the last beat of a burst moves into the offer register, and only
one B waits in the offer register at a time, so the push never meets a full FIFO: the last beat
needs one free B FIFO word, or two in the cycle the previous B is pushed (``s_two_free`` of the
B FIFO), so single-beat bursts move one per cycle.

Outstanding limits
------------------

At most RD_OUT read bursts and WR_OUT write bursts are outstanding at the AXI interface, counted
in the port domain from the AR handshake to the handshake of its RLAST beat and from the AW
handshake to the B handshake. At the limit ARREADY (AWREADY) is low, so the FIFOs, the line
buffer and the ROB never hold more than that for the port. The core side counts its open bursts
separately (from the FIFO pop to the last R beat into the R FIFO, or to the B push) for
``port_idle`` only.

Latency and throughput
----------------------

=============================== ===============================================================
Event                           Core cycles
=============================== ===============================================================
AR word popped (cycle 0)        first piece registered on rd_req_* in cycle 1; one piece per
                                cycle after that, bursts back to back
Urgent AR popped into the       first piece registered on rd_req_* in cycle 2 at the earliest
urgent walk (cycle 0)           (the piece register loads it in the first cycle from cycle 1
                                on in which it is empty or granted); one piece per cycle after
                                that
ROB line pushed in cycle t      first R beat at the R FIFO input in t + 1 (written at the end of
                                t + 1); one beat per cycle
W beat                          one per cycle; a line is on wr_req_* the cycle after its last
                                beat; the next burst's AW is taken in the cycle of the previous
                                burst's last beat (no bubble); single-beat bursts one per cycle
                                while the arbiter grants each and the B FIFO has two free words
Last piece granted in cycle g   B pushed into the B FIFO in g
Clock crossing                  per FIFO: SYNC_STAGES + 1 reader cycles (fl_fifo_async)
=============================== ===============================================================

Single-beat write rate (``test_single_beat_wr``, ``dv/run.py -c camera_soc doorbell_cam -t
test_single_beat_wr``): the port moves one single-beat burst per core cycle only while the
arbiter grants its piece every cycle and the AW-to-B round trip is covered by WR_OUT. The round
trip from an AW handshake to the credit its B returns is about 8 core cycles (20 ns): AW FIFO
crossing (Gray pointer register and two synchronizer stages, 2 to 3 core cycles), the AW pop
and the W beat into the offer register (1), the grant and B push (1), the B FIFO crossing into
the port clock (register and two stages, 2 to 3 port cycles, about 2 core cycles), the B
handshake and the credit back at AWREADY (1 port cycle). The test passes in both
configurations (seed 291):

- camera-soc (WR_OUT = 16): 1.0010 core cycles per B for single-beat writes to consecutive
  addresses (the bound is one per core cycle plus one port-clock period of quantization over
  the measured span), at most 10 bursts outstanding; the port pushes one B per core cycle for
  the whole stream. For comparison the same test measures 1.047 with every burst at one address
  (a WR of the line being written costs one credit cycle: that line's pool entry cannot be
  written to the RAM in the drain cycle while the next piece takes a new line and entry) and
  1.424 with the bursts spread over eight lines (each piece merges into a line that has no pool
  entry and needs a read-modify-write read of the RAM, four cycles in the pool). The write
  buffer's pool credit (``pe_credit_ok`` in ``fl_wbuf_data``) counts a piece that merges into a
  line with a pool entry as taking none (write buffer page, "Write in"); before, it fell one
  cycle per line of such a stream (1.248). The AWREADY-low cycles below WR_OUT are the AW FIFO
  full: the port clock (500 MHz) offers more than one AW per core cycle.
- doorbell-cam (WR_OUT = 4): 1.998 core cycles per B, AWREADY low only at 4 outstanding (378
  port cycles at the limit, 0 below it); 2.43 with the bursts over eight lines. By the round
  trip above, 4 bursts per round trip give about 2.0 core cycles per B, and one per cycle would
  need WR_OUT of at least 8 at these clocks, more than the statement of work's 4 outstanding
  for this configuration; the test's bound is the round trip at the upper end of each item
  above over WR_OUT (2.06).

Where the single beats wait at doorbell-cam (``dv/run.py -c doorbell_cam -t
test_single_beat_wr --waves``, seed 291; port 0 signals of the FST counted per core cycle over
380 core cycles of the consecutive-address stream, about bursts 80 to 270; private scripts,
not in the repository):

============================================== =========================================
Stage                                          Core cycles (of 380)
============================================== =========================================
Piece offered on wr_req_* and not granted      0 (190 pieces granted, each in the cycle
                                               it is offered)
Write buffer credit (``wb_credit``) low        0
B FIFO full                                    0
W FIFO empty on the core side                  0 (the W beats lead their AW)
AW word in the AW FIFO and not popped          0
AW FIFO empty on the core side                 191
No burst open in the core                      95 (the 4 outstanding bursts waiting for
                                               their B crossing or their AW crossing)
============================================== =========================================

Per burst, from its AW handshake (port clock): AW popped 7.2 ns later (AW FIFO crossing),
piece granted and B pushed 5.0 ns after that (AW pop, W beat into the offer register, grant in
the cycle it is offered), B handshake 5.8 ns after the push (B FIFO crossing), and the AW four
bursts later is taken 2.0 ns after that B handshake (the credit at AWREADY): 20.0 ns, 8 core
cycles for 4 bursts, 2.0 core cycles per B. Nothing downstream of the port holds a piece: the
limit is WR_OUT = 4 against this round trip. A private copy of ``fl_axi_port_wr.v`` with one
more core cycle between the B push and the B FIFO (``--replace``, not in the suite) measured
1.9895: with the other clock phase that the loop then takes, the AW FIFO crossing took 5.2 ns
instead of 7.2 (the waveform of that copy), so the planted cycle was absorbed by the
clock-phase quantization of the two crossings (port 2.0 ns, core 2.5 ns). A copy with two more
core cycles there measured 2.3162 (and failed the test's bound), as the round trip predicts;
a gap cycle per burst fits in the same way (the core has no burst open in a quarter of the
cycles).
A shorter round trip would need the AW pop and the W beat of a single-beat burst in one cycle
(the walk takes the W beat in the cycle after the AW pop; saving that cycle puts the AW decode
in front of the beat placement, a longer path at 400 MHz) or fewer synchronizer stages (the
common cells use two); neither is done. For comparison, the eight-line stream waits at the
write buffer: over 380 core cycles of it the offered piece waited for ``wb_credit`` in 153, with
the free-line compare (``lines_ok`` of ``fl_wbuf_ctrl``, 8 lines) low in 194 and the pool credit
low in 13.

For the idle row-hit read budget of the architecture document the port is cycle 0 (AR popped,
first piece registered) and the last cycle (ROB line to the first R beat into the R FIFO).

BID, BRESP, RID, RRESP and RLAST are 0 while their VALID is low: the B and R FIFO storage is
not reset (datapath), so these control outputs are masked by VALID after the FIFO's read mux
(one AND level, same cycle, no added latency) and are known from the end of reset on. RDATA is
data and is not masked.

Read data held by the port: the line buffer of the beat builder holds up to four lines
presented by the ROB; ``rsp_line_done`` pulses when a line leaves it (its last beat written into
the R FIFO, or dropped in flush). The ROB line caps of the read admission count a line from its
grant to that pulse, so with RREADY low the port holds outside its cap only the R FIFO's 8 beats
(2 lines at 4 beats a line).

Stop and idle
-------------

``port_stop`` (from ``fl_power``) holds AWREADY and ARREADY low after its synchronizer; W, R
and B keep flowing, so accepted bursts complete. The FIFOs are written only with their
``s_ready`` high (the push is ``AxVALID && AxREADY``, never a valid waiting for space), so a stop
that arrives while the AR, AW or W FIFO is full withdraws nothing from a FIFO input. ``port_idle`` is registered: no open burst in
either half, the AR, AW and W FIFOs empty on the core side, the R and B FIFOs read empty, and no
piece, line or beat inside the port. While port_stop is high, port_idle is trusted only after
the port domain has acknowledged the stop (3 synchronizer stages back plus one register, one
more than the FIFO pointers take), so an AR or AW accepted just before the stop took effect is
already visible; after port_stop falls a new stop is trusted only once the old acknowledge has
fallen, also when that fall is seen after the new stop has risen (a release shorter than the
acknowledge's round trip, such as a controller quiesce requested again as soon as QACCEPTn
rises; the port domain must see the release, as it does at the stated clocks). A burst whose W data never arrives, or W beats waiting for an AW that the stop holds
back, keep the port busy (the power manager then denies the quiesce at its timeout).

Port reset
----------

A port reset (``s_axi_aresetn[p]`` low) resets the port on its own; the other ports, the
queues, the write buffer, the ROB and the scheduler run on. The rule:

1. Port domain, from the first cycle of ``s_axi_rst``: the port holds itself (``a_hold`` of
   ``fl_axi_port_rst``): AWREADY, WREADY and ARREADY are low, BVALID and RVALID are low, every
   word arriving from the B and R FIFOs is popped and discarded, and the outstanding counts and
   the W-owed count are reset. BVALID and RVALID are ``m_valid`` of their FIFO (compare of
   registers) and-ed with the registered hold; inside ``fl_axi_port`` no path runs from
   ``s_axi_aresetn`` to an output. The port wrapper of the top level (``fl_ddrc_port``) masks
   BVALID and RVALID with the pin itself, so that they are low from the edge at which ARESETn
   falls (AMBA AXI4, "Reset"), before the synchronized reset arrives.
2. The request crosses into the core clock (two stages). Core side of the port, while
   ``b_flush``: no AR or AW word is given to the split or the write walk; every AR, AW and W
   word still in the FIFOs is popped and discarded. Work already popped completes in the core:
   the read burst being split is split to its end, its pieces and every earlier read piece are
   read from DRAM (or answered DECERR) and their lines are taken from the ROB as usual, and their
   R beats are discarded instead of written into the R FIFO. The write offer register is offered
   until granted (a whole line, written to DRAM as usual); the write piece being assembled is
   dropped, and the write walk stops (so no exclusive write is checked). No B is pushed.
3. Drained: the request has been seen for SYNC_STAGES + 2 cycles (so every word the port
   pushed before its reset is visible), no read burst is open in the core (every ROB line of
   the port returned), no piece is in the split or the offer register, and the AR, AW and W
   FIFOs are empty. Then the core raises the acknowledge, and the core-side port state (walks,
   counters, line buffer, exclusive monitor) is reset while it is high (``rst`` or the
   acknowledge).
4. The port domain, once it has seen the acknowledge for SYNC_STAGES + 2 cycles, its own reset
   is released and the B and R FIFOs read empty, drops the request; the core drops the
   acknowledge; the port leaves the hold one cycle after it sees the acknowledge fall.

Consequences. A write burst reaches DRAM as whole pieces only (one piece per line visit, see
"Write path"): the pieces whose beats all arrived before the reset are written (each piece is
one line write with its strobes), the piece whose beats were still missing is not written at
all, and no later piece of the burst is written. A burst that fits in one line (the usual CPU
or cache-line write) is therefore written whole or not at all; a burst over several lines can
be written as a prefix of its pieces (its master abandoned it), and for a WRAP burst over
several lines that starts inside a line the start line can hold its first visit (its upper
part) only. Reads in flight cost their DRAM reads and return nothing. No B or R beat
leaves the port for a request taken before the reset, and a request taken after the reset is
answered only by responses produced after the core left the flush. A second reset during the
handshake extends it. The port reset needs the port clock running, and the core-side clock of
the port: a port that is quiesced (its core clock gated) keeps its hold and raises
``s_axi_req_pend`` (QACTIVE through ``fl_power``) until the Q-channel wakes it; then the
handshake completes.

Q-channel: ``port_idle`` is low during the flush and the acknowledge, so ``fl_power_qch`` does
not accept a quiesce while the port's core side is draining; a quiesce requested during a port
reset is accepted once the handshake is over and the port is idle (or denied at its time-out).
No change of ``fl_power`` is needed.

The core reset (``core_rst_n``) resets both sides of the five FIFOs (``rst``, and
``s_axi_core_rst`` on the port clock) and also starts a port hold through the same handshake,
so the port domain's counts are reset with it; the master's transactions outstanding at a core
reset are lost, so the ports are reset with the core (``doc/integration.rst``, "Per-port
reset").

Exclusive access
----------------

Each port has an exclusive access monitor (``fl_axi_port_excl``, AMBA AXI4 section A7.2) in the
core domain with EXCL_ENTRIES = 4 entries, each an AXI ID and a line address: the granule is one
line (LINE_BYTES).

- Exclusive read (ARLOCK = 1): it is popped from the AR FIFO only when no read burst of the port
  is open in the core, and no other AR word is popped while it is open, so its lines are the only
  ones on the port's read return. When the burst lies in one line and is not DECERR, the monitor
  records (ARID, line), replacing the entry of the same ID, else the lowest free one, else the
  entry at the replacement pointer (entry 0 after reset), which then moves to the next entry,
  and the read's beats answer EXOKAY (SLVERR for uncorrectable data still wins). Otherwise
  (the burst crosses a line, or DECERR) nothing is recorded and the beats answer OKAY (DECERR):
  the master learns that this access cannot be exclusive.
- Exclusive write (AWLOCK = 1): checked when its piece moves into the offer register. It succeeds
  when the burst is one piece (lies in one line) and an entry holds (AWID, line): the piece is
  written and BRESP is EXOKAY. Otherwise it fails: no byte is written (its W beats are taken and
  dropped) and BRESP is OKAY. DECERR wins over both.
- Every write piece of the port that is written (moved into the offer register), the successful
  exclusive write included, clears the entries on its line, of every ID. Within one core cycle a
  clear takes effect before a record.
- Not checked: that the exclusive write has the address, size and length of the exclusive read
  (AMBA AXI4 section A7.2.4 makes a mismatch the master's error): only the ID and the line are
  compared; AxCACHE is not checked.

The monitor is per port: it sees the port's own writes only, not those of other ports. Software
may rely on exclusive access only among masters behind the same port (for example the cores of
a CPU cluster on one port, whose interconnect keeps its own monitor for its caches); a write from
another port between an exclusive read and the exclusive write does not make the write fail.
Locks shared with masters on other ports need another mechanism (a lock in a register block, or
all sharers on one port).

State
-----

Control state (reset): the outstanding counters, the main and urgent burst walks and piece valid
of the split,
the line buffer pointers and count, the beat walk flag, the write walk, assembly-open flag and
offer/B-only flags, the stop acknowledge registers, the reset handshake registers, the monitor
entry valid bits and replacement pointer, the open exclusive read flag. Datapath registers (piece fields, line
buffer, assembly line, offer payload, FIFO storage) are loaded with enables and not reset.

Not implemented
---------------

- AxCACHE and AxPROT are not used.
- WLAST is not checked: a burst with a wrong WLAST is taken as AWLEN + 1 beats.
- An INCR burst crossing 4 KB is not flagged.
- The exclusive monitor does not see writes of other ports (see "Exclusive access").
- Write data for a burst is taken only once its AW is in the core domain (no write data
  buffering beyond the 8-beat W FIFO).
