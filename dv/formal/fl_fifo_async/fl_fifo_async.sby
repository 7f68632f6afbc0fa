# Formal proof of fl_fifo_async with two unrelated clocks. Paths are relative to the
# repository root: run there with
#   sby -f dv/formal/fl_fifo_async/fl_fifo_async.sby
# multiclock on: s_clk and m_clk are free inputs (any edge order and ratio). DEPTH 4 is the
# smallest legal depth, DEPTH 8 the one the design uses; SYNC_STAGES 2 and 3.
[tasks]
prove_d4 prove
prove_d8 prove
prove_d4_s3 prove
cover_d4 cover

# Engines: PDR and k-induction race, the first answer wins. With the harness lemmas the
# assertions are inductive at k = 2 (seen in the induction logs), so depth 4 (base case and
# induction over 4 steps) completes the proof; a failing induction leaves the task
# undecided and fails it.
[options]
multiclock on
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 60

[engines]
prove: abc pdr
prove: smtbmc yices
cover: smtbmc bitwuzla

[script]
prove_d4: read_slang --timescale 1ns/1ps -G WIDTH=2 -G DEPTH=4 -G SYNC_STAGES=2 --top fl_fifo_async_formal fl_sync_bit.v fl_fifo_async.v fl_fifo_async_formal.sv
prove_d8: read_slang --timescale 1ns/1ps -G WIDTH=1 -G DEPTH=8 -G SYNC_STAGES=2 --top fl_fifo_async_formal fl_sync_bit.v fl_fifo_async.v fl_fifo_async_formal.sv
prove_d4_s3: read_slang --timescale 1ns/1ps -G WIDTH=1 -G DEPTH=4 -G SYNC_STAGES=3 --top fl_fifo_async_formal fl_sync_bit.v fl_fifo_async.v fl_fifo_async_formal.sv
cover_d4: read_slang --timescale 1ns/1ps -G WIDTH=1 -G DEPTH=4 -G SYNC_STAGES=2 --top fl_fifo_async_formal fl_sync_bit.v fl_fifo_async.v fl_fifo_async_formal.sv
prep -top fl_fifo_async_formal
memory_map
opt -fast

[files]
rtl/common/fl_sync_bit.v
rtl/common/fl_fifo_async.v
dv/formal/fl_fifo_async/fl_fifo_async_formal.sv
