# Formal proof of fl_skid. Paths are relative to the repository root: run there with
#   sby -f dv/formal/fl_skid/fl_skid.sby
# WIDTH 1 and 4: a tracked word is then one value of many or one of two.
[tasks]
prove_w4 prove
prove_w1 prove
cover_w4 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
prove_w4: read_slang --timescale 1ns/1ps -G WIDTH=4 --top fl_skid_formal fl_skid.v fl_formal_fifo_ref.sv fl_skid_formal.sv
prove_w1: read_slang --timescale 1ns/1ps -G WIDTH=1 --top fl_skid_formal fl_skid.v fl_formal_fifo_ref.sv fl_skid_formal.sv
cover_w4: read_slang --timescale 1ns/1ps -G WIDTH=4 --top fl_skid_formal fl_skid.v fl_formal_fifo_ref.sv fl_skid_formal.sv
prep -top fl_skid_formal
memory_map
opt -fast

[files]
rtl/common/fl_skid.v
dv/formal/common/fl_formal_fifo_ref.sv
dv/formal/fl_skid/fl_skid_formal.sv
