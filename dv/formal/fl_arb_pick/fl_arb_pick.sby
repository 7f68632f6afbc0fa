# Formal proof of fl_arb_pick. Paths are relative to the repository root: run there with
#   sby -f dv/formal/fl_arb_pick/fl_arb_pick.sby
# N 3 and 7 are the requester counts of the two configurations (ports plus maintenance);
# PW_W 4 is the design's weight width, PW_W 2 a shorter run counter.
# rr_*: the per-class round robin (fl_arb_pick_rr_formal.sv: a grant of one AxQOS level
# does not change which requester of another level is next in that level).
[tasks]
prove_n3 prove pick pick_prove
prove_n3_w4 prove pick pick_prove
prove_n7 prove pick pick_prove
cover_n3 cover pick
rr_n3 prove rr
rr_n7 prove rr
rr_cover_n3 cover rr

# Engines: PDR and k-induction race, the first answer wins (rr_* tasks: PDR alone, the
# reference pointers are not k-inductive at depth 4 without lemmas on the design's state).
# With the harness lemmas the assertions are inductive within 4 steps (seen in the induction
# logs), so depth 4 (base case and induction over 4 steps) completes the proof; a failing
# induction leaves the task undecided and fails it.
[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
pick_prove: smtbmc yices
cover: smtbmc bitwuzla

[script]
prove_n3: read_slang --timescale 1ns/1ps -G N=3 -G PW_W=2 --top fl_arb_pick_formal fl_prefix_or.v fl_onehot_enc.v fl_arb_prio.v fl_arb_pick.v fl_arb_pick_formal.sv
prove_n3_w4: read_slang --timescale 1ns/1ps -G N=3 -G PW_W=4 --top fl_arb_pick_formal fl_prefix_or.v fl_onehot_enc.v fl_arb_prio.v fl_arb_pick.v fl_arb_pick_formal.sv
prove_n7: read_slang --timescale 1ns/1ps -G N=7 -G PW_W=4 --top fl_arb_pick_formal fl_prefix_or.v fl_onehot_enc.v fl_arb_prio.v fl_arb_pick.v fl_arb_pick_formal.sv
cover_n3: read_slang --timescale 1ns/1ps -G N=3 -G PW_W=2 --top fl_arb_pick_formal fl_prefix_or.v fl_onehot_enc.v fl_arb_prio.v fl_arb_pick.v fl_arb_pick_formal.sv
pick: prep -top fl_arb_pick_formal
rr_n3: read_slang --timescale 1ns/1ps -G N=3 -G PW_W=2 --top fl_arb_pick_rr_formal fl_prefix_or.v fl_onehot_enc.v fl_arb_prio.v fl_arb_pick.v fl_arb_pick_rr_formal.sv
rr_n7: read_slang --timescale 1ns/1ps -G N=7 -G PW_W=4 --top fl_arb_pick_rr_formal fl_prefix_or.v fl_onehot_enc.v fl_arb_prio.v fl_arb_pick.v fl_arb_pick_rr_formal.sv
rr_cover_n3: read_slang --timescale 1ns/1ps -G N=3 -G PW_W=2 --top fl_arb_pick_rr_formal fl_prefix_or.v fl_onehot_enc.v fl_arb_prio.v fl_arb_pick.v fl_arb_pick_rr_formal.sv
rr: prep -top fl_arb_pick_rr_formal

[files]
rtl/common/fl_prefix_or.v
rtl/common/fl_onehot_enc.v
rtl/common/fl_arb_prio.v
rtl/arb/fl_arb_pick.v
dv/formal/fl_arb_pick/fl_arb_pick_formal.sv
dv/formal/fl_arb_pick/fl_arb_pick_rr_formal.sv
