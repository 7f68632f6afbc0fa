# Formal proof of fl_arb_pick. Paths are relative to the repository root: run there with
#   sby -f dv/formal/fl_arb_pick/fl_arb_pick.sby
# N 3 and 7 are the requester counts of the two configurations (ports plus maintenance);
# PW_W 4 is the design's weight width, PW_W 2 a shorter run counter.
[tasks]
prove_n3 prove
prove_n3_w4 prove
prove_n7 prove
cover_n3 cover

# Engines: PDR and k-induction race, the first answer wins. With the harness lemmas the
# assertions are inductive within 4 steps (seen in the induction logs), so depth 4 (base case and
# induction over 4 steps) completes the proof; a failing induction leaves the task
# undecided and fails it.
[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
prove: smtbmc yices
cover: smtbmc bitwuzla

[script]
prove_n3: read_slang --timescale 1ns/1ps -G N=3 -G PW_W=2 --top fl_arb_pick_formal fl_prefix_or.v fl_onehot_enc.v fl_arb_prio.v fl_arb_pick.v fl_arb_pick_formal.sv
prove_n3_w4: read_slang --timescale 1ns/1ps -G N=3 -G PW_W=4 --top fl_arb_pick_formal fl_prefix_or.v fl_onehot_enc.v fl_arb_prio.v fl_arb_pick.v fl_arb_pick_formal.sv
prove_n7: read_slang --timescale 1ns/1ps -G N=7 -G PW_W=4 --top fl_arb_pick_formal fl_prefix_or.v fl_onehot_enc.v fl_arb_prio.v fl_arb_pick.v fl_arb_pick_formal.sv
cover_n3: read_slang --timescale 1ns/1ps -G N=3 -G PW_W=2 --top fl_arb_pick_formal fl_prefix_or.v fl_onehot_enc.v fl_arb_prio.v fl_arb_pick.v fl_arb_pick_formal.sv
prep -top fl_arb_pick_formal

[files]
rtl/common/fl_prefix_or.v
rtl/common/fl_onehot_enc.v
rtl/common/fl_arb_prio.v
rtl/arb/fl_arb_pick.v
dv/formal/fl_arb_pick/fl_arb_pick_formal.sv
