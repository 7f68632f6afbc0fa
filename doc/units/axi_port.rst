AXI4 port front end (fl_axi_port)
=================================

Overview
--------

One ``fl_axi_port`` per AXI4 slave port. It takes AW, W and AR on the port clock, moves them
into the core clock through asynchronous FIFOs, splits every burst into line pieces for the
arbiter (one line is LINE_BYTES: 64 bytes in camera-soc, 32 in doorbell-cam), assembles the
write data of each piece into a whole line with byte strobes, turns the lines released by the
ROB into R beats and returns one B per write burst. Per-ID read order is kept by the ROB: the
port offers the pieces of every burst in AR order and sends the lines in the order the ROB
releases them.

Files (``rtl/axi_port/``): ``fl_axi_port.v`` (wrapper, stop and idle), ``fl_axi_port_rd.v``
(read half: AR and R FIFOs, outstanding count), ``fl_axi_port_rd_split.v`` (burst split),
``fl_axi_port_rd_beat.v`` (line buffer, R beats), ``fl_axi_port_wr.v`` (write half: AW, W and B
FIFOs, outstanding count), ``fl_axi_port_wr_line.v`` (burst walk, line assembly, B),
``fl_axi_port_burst.v`` (decode of one AR/AW word), ``fl_axi_port_lstep.v`` (next line of a
walk).

Interfaces
----------

================ ===============================================================================
Group            Signals
================ ===============================================================================
Port clock       s_axi_aclk, s_axi_rst (synchronous, from the top's reset synchronizer)
AXI4 AW          s_axi_awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos,
                 awvalid, awready
AXI4 W           s_axi_wdata, wstrb, wlast, wvalid, wready
AXI4 B           s_axi_bid, bresp, bvalid, bready
AXI4 AR          s_axi_arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos,
                 arurgent (display read sideband, sampled with the AR), arvalid, arready
AXI4 R           s_axi_rid, rdata, rresp, rlast, rvalid, rready
Wake (port)      s_axi_req_pend: an AR or AW is waiting at a stopped port (port-domain register;
                 the top synchronizes it into ``port_wake``)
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
into the core clock, R (8 beats) and B (4 responses) back. ``port_stop`` enters the port domain
through a 2-stage ``fl_sync_bit`` and is acknowledged back through a 3-stage one. Nothing else
crosses. The port and core resets must be asserted together (the FIFOs need both).

Read path
---------

The AR word popped from its FIFO is decoded (``fl_axi_port_burst``): line address and offset
of the first beat, the size (a size above the bus width is taken as the bus width), the beat
count AxLEN + 1 and the wrap description. ``fl_axi_port_rd_split`` then offers one piece per
contiguous run of beats inside one line, in the address order of the beats:

- INCR: one piece per line touched. The first beat may be unaligned (its lanes start at the
  address); every later beat is size-aligned. A narrow burst gives up to LINE_BYTES >> AxSIZE
  beats per piece.
- FIXED: treated as INCR of the same length (documented deviation, the architecture document's
  "Error responses").
- WRAP of 2, 4, 8 or 16 beats: the wrap block is (AxLEN + 1) << AxSIZE bytes. A block inside
  one line gives one piece, or two pieces on that line when the burst does not start at the
  block start (the run up to the block end, then the run from the block start). A block of
  several lines gives one piece per line in wrap order; the first line is visited twice (its
  upper part first, its lower part last). WRAP with any other length walks as INCR.
- An INCR burst that crosses a 4 KB boundary (illegal) continues linearly.

Each piece carries ``rd_req_meta`` (``fl_defs.vh``): offset of the first beat in the line, the
size, the number of beats (1..64) and the last-piece flag. ``rd_req_decerr`` is set when the
piece's line address is at or above cfg_map_limit; such a piece is offered like any other (it
takes a ROB entry and returns zero data with RRESP = DECERR). ``rd_req_urgent`` is
s_axi_arurgent, or cfg_port_urgent, or (cfg_urgent_qos_en and ARQOS >= cfg_urgent_qos).

``fl_axi_port_rd_beat`` holds up to 4 lines from the ROB. ``rsp_ready`` (registered) is high
while at least two lines are free: the ROB picks a line in the cycle it sees rsp_ready and
presents it one cycle later, so one line can be on its way when rsp_ready falls. A line pushed
into a full buffer (a ROB contract violation) is dropped, never written over a held one. The
head line gives one R beat per cycle: the bus-width slice of the line that holds the beat
address (AXI lane placement), RID, RLAST on the last beat of the last piece, and RRESP:
DECERR for a DECERR piece, else SLVERR when an ECC word (LINE_BYTES / 8 bytes) that overlaps the
beat's valid bytes is marked in rsp_uerr, else OKAY.

Write path
----------

``fl_axi_port_wr_line`` opens a burst with its AW word and walks its W beats, one per cycle.
Each beat is placed into the assembly line at its address; lanes outside the addressed bytes of
a narrow or unaligned beat are ignored, the others are written where WSTRB is set. When the
walk leaves the line (the next beat is in another line) or the burst ends, the line and its
strobes move to the offer register (``wr_req_*``) and assembly of the next piece starts at
once. A WRAP block inside one line is one piece; a WRAP block of several lines gives one piece
per line visit (its first line twice). WLAST is not used: a burst ends after AWLEN + 1 beats.
W beats may arrive before their AW: they wait in the W FIFO (8 beats), then W stalls until the
AW arrives.

A piece at or above cfg_map_limit is consumed (its W beats are taken) but not offered; the
burst's BRESP is then DECERR. Every burst gets exactly one B, in AW order, pushed in the cycle
its last piece is granted (a posted write). A burst whose last piece is DECERR uses the offer
register for one cycle as a B-only entry, so its B still follows every earlier piece. The B
FIFO space is checked before the last beat of a burst moves into the offer register and only
one B is in flight at a time, so the push never meets a full FIFO.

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
ROB line pushed in cycle t      first R beat at the R FIFO input in t + 1 (written at the end of
                                t + 1); one beat per cycle
W beat                          one per cycle; a line is on wr_req_* the cycle after its last
                                beat; the next burst's AW is taken in the cycle of the previous
                                burst's last beat (no bubble)
Last piece granted in cycle g   B pushed into the B FIFO in g
Clock crossing                  per FIFO: SYNC_STAGES + 1 reader cycles (fl_fifo_async)
=============================== ===============================================================

For the idle row-hit read budget of the architecture document the port is cycle 0 (AR popped,
first piece registered) and the last cycle (ROB line to the first R beat into the R FIFO).

Stop and idle
-------------

``port_stop`` (from ``fl_power``) holds AWREADY and ARREADY low after its synchronizer; W, R
and B keep flowing, so accepted bursts complete. ``port_idle`` is registered: no open burst in
either half, the AR, AW and W FIFOs empty on the core side, the R and B FIFOs read empty, and no
piece, line or beat inside the port. While port_stop is high, port_idle is trusted only after
the port domain has acknowledged the stop (3 synchronizer stages back plus one register, one
more than the FIFO pointers take), so an AR or AW accepted just before the stop took effect is
already visible; after port_stop falls a new stop is trusted only once the old acknowledge has
fallen. A burst whose W data never arrives, or W beats waiting for an AW that the stop holds
back, keep the port busy (the power manager then denies the quiesce at its timeout).

State
-----

Control state (reset): the outstanding counters, the burst walk and piece valid of the split,
the line buffer pointers and count, the beat walk flag, the write walk, assembly-open flag and
offer/B-only flags, the stop acknowledge registers. Datapath registers (piece fields, line
buffer, assembly line, offer payload, FIFO storage) are loaded with enables and not reset.

Not implemented
---------------

- Exclusive access (AxLOCK = 1) is answered OKAY as a normal access, never EXOKAY; AxCACHE and
  AxPROT are not used.
- WLAST is not checked: a burst with a wrong WLAST is taken as AWLEN + 1 beats.
- FIXED bursts are INCR; an INCR burst crossing 4 KB is not flagged.
- Write data for a burst is taken only once its AW is in the core domain (no write data
  buffering beyond the 8-beat W FIFO).
