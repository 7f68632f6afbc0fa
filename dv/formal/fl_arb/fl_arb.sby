# Formal proof of fl_arb (credit gating and grant registers). Paths are relative to the
# repository root: run there with
#   sby -f dv/formal/fl_arb/fl_arb.sby
# NREQ 3 and 7 are the requester counts of the two configurations; the payload fields are
# narrowed to one or two bits (the muxes are the same AND-OR per bit at any width).
[tasks]
prove_n3 prove
prove_n7 prove
cover_n3 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 4

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
prove_n3: read_slang --timescale 1ns/1ps -G NREQ=3 --top fl_arb_formal fl_prefix_or.v fl_onehot_enc.v fl_arb_prio.v fl_arb_pick.v fl_arb.v fl_arb_formal.sv
prove_n7: read_slang --timescale 1ns/1ps -G NREQ=7 --top fl_arb_formal fl_prefix_or.v fl_onehot_enc.v fl_arb_prio.v fl_arb_pick.v fl_arb.v fl_arb_formal.sv
cover_n3: read_slang --timescale 1ns/1ps -G NREQ=3 --top fl_arb_formal fl_prefix_or.v fl_onehot_enc.v fl_arb_prio.v fl_arb_pick.v fl_arb.v fl_arb_formal.sv
prep -top fl_arb_formal

[files]
rtl/common/fl_prefix_or.v
rtl/common/fl_onehot_enc.v
rtl/common/fl_arb_prio.v
rtl/arb/fl_arb_pick.v
rtl/arb/fl_arb.v
dv/formal/fl_arb/fl_arb_formal.sv
