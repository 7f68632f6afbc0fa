# Formal proof of fl_fifo_sync. Paths are relative to the repository root: run there with
#   sby -f dv/formal/fl_fifo_sync/fl_fifo_sync.sby
# DEPTH 3 covers the compare-wrap pointers of a non-power-of-two depth, DEPTH 4 and 2 the
# power-of-two cases; CTRL_W 2 and 4 the storage whose top bits are reset (part and all of
# the word).
[tasks]
prove_d3 prove
prove_d4 prove
prove_d2 prove
prove_d3_c2 prove
prove_d4_c4 prove
cover_d3 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
prove_d3: read_slang --timescale 1ns/1ps -G WIDTH=4 -G DEPTH=3 --top fl_fifo_sync_formal fl_fifo_sync.v fl_formal_fifo_ref.sv fl_fifo_sync_formal.sv
prove_d4: read_slang --timescale 1ns/1ps -G WIDTH=4 -G DEPTH=4 --top fl_fifo_sync_formal fl_fifo_sync.v fl_formal_fifo_ref.sv fl_fifo_sync_formal.sv
prove_d2: read_slang --timescale 1ns/1ps -G WIDTH=4 -G DEPTH=2 --top fl_fifo_sync_formal fl_fifo_sync.v fl_formal_fifo_ref.sv fl_fifo_sync_formal.sv
prove_d3_c2: read_slang --timescale 1ns/1ps -G WIDTH=4 -G DEPTH=3 -G CTRL_W=2 --top fl_fifo_sync_formal fl_fifo_sync.v fl_formal_fifo_ref.sv fl_fifo_sync_formal.sv
prove_d4_c4: read_slang --timescale 1ns/1ps -G WIDTH=4 -G DEPTH=4 -G CTRL_W=4 --top fl_fifo_sync_formal fl_fifo_sync.v fl_formal_fifo_ref.sv fl_fifo_sync_formal.sv
cover_d3: read_slang --timescale 1ns/1ps -G WIDTH=4 -G DEPTH=3 --top fl_fifo_sync_formal fl_fifo_sync.v fl_formal_fifo_ref.sv fl_fifo_sync_formal.sv
prep -top fl_fifo_sync_formal
memory_map
opt -fast

[files]
rtl/common/fl_fifo_sync.v
dv/formal/common/fl_formal_fifo_ref.sv
dv/formal/fl_fifo_sync/fl_fifo_sync_formal.sv
