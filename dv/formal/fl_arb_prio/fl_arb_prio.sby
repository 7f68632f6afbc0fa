# Formal proof of fl_arb_prio. Paths are relative to the repository root: run there with
#   sby -f dv/formal/fl_arb_prio/fl_arb_prio.sby
# The cell is combinational: each proof is a single SAT query per width (no induction
# depth involved). N 1, 2, 5, 7, 8 and 16 cover the single-requester case, the padded
# non-power-of-two trees and the widths the design uses (fl_arb_pick: 3 and 7 requesters).
[tasks]
prove_n1 prove
prove_n2 prove
prove_n3 prove
prove_n5 prove
prove_n7 prove
prove_n8 prove
prove_n16 prove
cover_n7 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 1

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
prove_n1: read_slang --timescale 1ns/1ps -G N=1 --top fl_arb_prio_formal fl_prefix_or.v fl_onehot_enc.v fl_arb_prio.v fl_arb_prio_formal.sv
prove_n2: read_slang --timescale 1ns/1ps -G N=2 --top fl_arb_prio_formal fl_prefix_or.v fl_onehot_enc.v fl_arb_prio.v fl_arb_prio_formal.sv
prove_n3: read_slang --timescale 1ns/1ps -G N=3 --top fl_arb_prio_formal fl_prefix_or.v fl_onehot_enc.v fl_arb_prio.v fl_arb_prio_formal.sv
prove_n5: read_slang --timescale 1ns/1ps -G N=5 --top fl_arb_prio_formal fl_prefix_or.v fl_onehot_enc.v fl_arb_prio.v fl_arb_prio_formal.sv
prove_n7: read_slang --timescale 1ns/1ps -G N=7 --top fl_arb_prio_formal fl_prefix_or.v fl_onehot_enc.v fl_arb_prio.v fl_arb_prio_formal.sv
prove_n8: read_slang --timescale 1ns/1ps -G N=8 --top fl_arb_prio_formal fl_prefix_or.v fl_onehot_enc.v fl_arb_prio.v fl_arb_prio_formal.sv
prove_n16: read_slang --timescale 1ns/1ps -G N=16 --top fl_arb_prio_formal fl_prefix_or.v fl_onehot_enc.v fl_arb_prio.v fl_arb_prio_formal.sv
cover_n7: read_slang --timescale 1ns/1ps -G N=7 --top fl_arb_prio_formal fl_prefix_or.v fl_onehot_enc.v fl_arb_prio.v fl_arb_prio_formal.sv
prep -top fl_arb_prio_formal

[files]
rtl/common/fl_prefix_or.v
rtl/common/fl_onehot_enc.v
rtl/common/fl_arb_prio.v
dv/formal/fl_arb_prio/fl_arb_prio_formal.sv
