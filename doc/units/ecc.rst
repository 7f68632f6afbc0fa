SECDED codec (fl_ecc_enc, fl_ecc_dec)
=====================================

Overview
--------

Each DRAM beat carries one ECC word: DQ_W data bits and ECC_W check bits on the 8-bit ECC lane.
The codec is an extended Hamming code, single-error correcting and double-error detecting:
(72,64) with ECC_W = 8 in camera-soc, (39,32) with ECC_W = 7 in doorbell-cam (ECC lane bit 7
driven 0 and ignored on read). Encoder and decoder are combinational, one word each; the DFI
datapath instantiates eight of each (one per beat of a line) between its registers. The
background scrubber that shares the folder (``fl_scrub``) belongs to the maintenance requester.

Files: ``rtl/ecc/fl_ecc_enc.v``, ``rtl/ecc/fl_ecc_dec.v``.

Code
----

Data bit j has the position code pos(j), the j-th integer >= 3 that is not a power of two
(3, 5, 6, 7, 9, ...); the Hamming check bits sit at the powers of two.

- Encoder: check[i] (i < ECC_W - 1) is the XOR of the data bits whose position code has bit i
  set; check[ECC_W - 1] is the overall parity of data and Hamming bits, computed directly from
  the data bits whose position code has an even number of ones. The masks are elaboration-time
  constants (constant functions), so each check bit is one XOR tree.
- Decoder: syndrome h = received Hamming bits XOR recomputed ones, s = overall parity of the
  received word. s = 0, h = 0: no error. s = 1 and h = 0 or a power of two: a check bit flipped
  (cerr, data unchanged). s = 1 and h = pos(j): data bit j flipped, corrected in data_out (cerr).
  s = 1 and any other h: more than two errors (uerr). s = 0, h != 0: double error (uerr).
  syndrome = {s, h} is reported for the log.

Both modules check at elaboration that ECC_W is the Hamming width for DATA_W plus one.

Interfaces and latency
----------------------

================ =============================================================================
Module           Ports
================ =============================================================================
fl_ecc_enc       data [DATA_W] in; check [ECC_W] out
fl_ecc_dec       data [DATA_W], check [ECC_W] in; data_out [DATA_W], cerr, uerr, syndrome
                 [ECC_W] out
================ =============================================================================

Combinational, no handshake. In ``fl_dfi_wr`` the encoders sit between the drain response and
the write queue register (with poison and error injection XORed after them); in ``fl_dfi_rd``
the decoders sit between the capture register and the output register (``doc/units/dfi.rst``).
Depth: a 35-input XOR tree per check bit (encoder); the decoder adds a 7-bit compare per data
bit and the flip.

Use in the controller
---------------------

- ECC is computed at drain, never stored in the write buffer; a line written with ECC on has
  whole words only (partial words are filled first).
- Poison: a word the buffer marks poisoned (its read-modify-write fill was uncorrectable) is
  written with check bits 1:0 inverted, a double error that reads back as uncorrectable.
- Error injection (ECC_INJ): the data and check-bit masks are XORed into word 0 of the first
  line drained after arming.
- With CTRL.ecc_en = 0 the decoders are bypassed (data passes, no error reported) and the
  write mask follows the byte strobes.
- Per read line: rd_uerr (per word) makes the port return SLVERR on the beats that contain a
  byte of such a word; corrected and uncorrectable words are logged (ECC_CE_CNT, ECC_UE_CNT,
  ECC_ADDR, ECC_SYND) with the first uncorrectable, else the first corrected word.

Background scrubber
-------------------

``fl_scrub`` (``rtl/ecc/fl_scrub.v``), with CTRL.scrub_en, offers a read SCRUB.interval + 2
cycles after the previous one was granted, or 2 cycles after that read's line returns (and a
corrected line's write-back is taken) if later: one at a time (register map, SCRUB). It walks
the line addresses 0 to MAP_LIMIT - 1; a line read with a corrected error gets a forced
read-modify-write write-back (zero strobes: the write buffer fills the line from DRAM through
the decoder and writes it back), uncorrectable lines are left as they are. One read is
outstanding at a time; its requests are valid/ready at the arbiter, valid held until taken.

While the power manager's maint_hold is high (power manager unit page, "Q-channel": a
controller quiesce from its request to the end of its wake, or a frequency change) the
scrubber starts no read and offers no write-back. A request already shown stays valid until
taken and a read in flight completes. A write-back owed under the hold waits and is offered
when the hold falls; meanwhile the scrubber reports idle (nothing of it is queued, and the
write-back reads the line again when it runs). The interval timer reloads while held and the
address is kept, so the next read is offered SCRUB.interval + 1 cycles after the hold falls (the
first cycle with it low), at the next line (or the same line, if its read had not been shown
when the hold rose).

maint_hold is also high from the core reset until the controller channel first reaches RUN:
with QREQn high the channel is in EXIT in cycle 0, the first cycle out of the core reset
(integration guide, "Resets"), and in RUN with maint_hold low from cycle 1. No read is offered
until SCRUB.interval + 1 cycles after that, with the interval then in force: the reset value
4,096, as no register write reaches the core that early. The first read after a core reset is
therefore offered in cycle 4,098, or in the cycle after CTRL.scrub_en takes effect, if that is
later (``test_scrub_pacing``). A new SCRUB.interval takes effect when the timer next reloads
(at the next grant, or under the hold).

Not implemented, limits
-----------------------

- As for every SECDED code, three or more flipped bits can alias to a correctable pattern and
  be miscorrected silently; a poisoned word that later also suffers a single-bit error can read
  back as a corrected word.
- No symbol (chipkill) correction, no address in the code (a write to the wrong address is not
  detected), no inline ECC for channels without an ECC lane (next release).
