# Formal proof of fl_arb_rr. Paths are relative to the repository root: run there with
#   sby -f dv/formal/fl_arb_rr/fl_arb_rr.sby
[tasks]
prove_n5 prove
prove_n4 prove
prove_n1 prove
cover_n5 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
prove_n5: read_slang --timescale 1ns/1ps -G N=5 --top fl_arb_rr_formal fl_prefix_or.v fl_onehot_enc.v fl_arb_prio.v fl_arb_rr.v fl_arb_rr_formal.sv
prove_n4: read_slang --timescale 1ns/1ps -G N=4 --top fl_arb_rr_formal fl_prefix_or.v fl_onehot_enc.v fl_arb_prio.v fl_arb_rr.v fl_arb_rr_formal.sv
prove_n1: read_slang --timescale 1ns/1ps -G N=1 --top fl_arb_rr_formal fl_prefix_or.v fl_onehot_enc.v fl_arb_prio.v fl_arb_rr.v fl_arb_rr_formal.sv
cover_n5: read_slang --timescale 1ns/1ps -G N=5 --top fl_arb_rr_formal fl_prefix_or.v fl_onehot_enc.v fl_arb_prio.v fl_arb_rr.v fl_arb_rr_formal.sv
prep -top fl_arb_rr_formal

[files]
rtl/common/fl_prefix_or.v
rtl/common/fl_onehot_enc.v
rtl/common/fl_arb_prio.v
rtl/common/fl_arb_rr.v
dv/formal/fl_arb_rr/fl_arb_rr_formal.sv
