# Formal proof of fl_rob_alloc. Paths are relative to the repository root: run there with
#   sby -f dv/formal/fl_rob_alloc/fl_rob_alloc.sby
# DEPTH 16 and 64 are the ROB sizes of the two configurations, DEPTH 2 the smallest legal one.
[tasks]
prove_d2 prove
prove_d16 prove
prove_d64 prove
cover_d16 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
prove_d2: read_slang --timescale 1ns/1ps -G DEPTH=2 --top fl_rob_alloc_formal fl_lzc.v fl_rob_alloc.v fl_rob_alloc_formal.sv
prove_d16: read_slang --timescale 1ns/1ps -G DEPTH=16 --top fl_rob_alloc_formal fl_lzc.v fl_rob_alloc.v fl_rob_alloc_formal.sv
prove_d64: read_slang --timescale 1ns/1ps -G DEPTH=64 --top fl_rob_alloc_formal fl_lzc.v fl_rob_alloc.v fl_rob_alloc_formal.sv
cover_d16: read_slang --timescale 1ns/1ps -G DEPTH=16 --top fl_rob_alloc_formal fl_lzc.v fl_rob_alloc.v fl_rob_alloc_formal.sv
prep -top fl_rob_alloc_formal

[files]
rtl/common/fl_lzc.v
rtl/dfi/fl_rob_alloc.v
dv/formal/fl_rob_alloc/fl_rob_alloc_formal.sv
