# Formal proof of fl_arb_admit (read admission: ROB line caps and urgent reserves). Paths are
# relative to the repository root: run there with
#   sby -f dv/formal/fl_arb_admit/fl_arb_admit.sby
# Sizes: two requesters with ROB 4 and read queue 2 (every count reaches its limit within the
# base case's depth), and the sizes of the two shipped configurations (doorbell-cam: three
# requesters, ROB 16, read queue 8; camera-soc: seven, 64 and 32). The harness's strengthening
# assertions (the unit's counts equal the reference counts) make the properties inductive, so
# k-induction proves each size in seconds.
[tasks]
prove_n2 prove
prove_doorbell prove
prove_camera prove
reach cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
prove_n2: read_slang --timescale 1ns/1ps -G NREQ=2 -G ROB_DEPTH=4 -G RDQ_DEPTH=2 --top fl_arb_admit_formal fl_arb_admit.v fl_arb_admit_formal.sv
prove_doorbell: read_slang --timescale 1ns/1ps -G NREQ=3 -G ROB_DEPTH=16 -G RDQ_DEPTH=8 --top fl_arb_admit_formal fl_arb_admit.v fl_arb_admit_formal.sv
prove_camera: read_slang --timescale 1ns/1ps -G NREQ=7 -G ROB_DEPTH=64 -G RDQ_DEPTH=32 --top fl_arb_admit_formal fl_arb_admit.v fl_arb_admit_formal.sv
reach: read_slang --timescale 1ns/1ps -G NREQ=3 -G ROB_DEPTH=8 -G RDQ_DEPTH=4 --top fl_arb_admit_formal fl_arb_admit.v fl_arb_admit_formal.sv
prep -top fl_arb_admit_formal

[files]
rtl/arb/fl_arb_admit.v
dv/formal/fl_arb_admit/fl_arb_admit_formal.sv
