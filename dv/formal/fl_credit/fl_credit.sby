# Formal proof of fl_credit. Paths are relative to the repository root: run there with
#   sby -f dv/formal/fl_credit/fl_credit.sby
# bounds_*: no assumption on take/give; legal_*: legal usage assumed, count matches a
# reference counter.
[tasks]
bounds_m5 prove
bounds_m1 prove
bounds_m4 prove
legal_m5 prove
legal_m4 prove
cover_m5 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
bounds_m5: read_slang --timescale 1ns/1ps -G MAX=5 --top fl_credit_formal fl_credit.v fl_credit_formal.sv
bounds_m1: read_slang --timescale 1ns/1ps -G MAX=1 --top fl_credit_formal fl_credit.v fl_credit_formal.sv
bounds_m4: read_slang --timescale 1ns/1ps -G MAX=4 --top fl_credit_formal fl_credit.v fl_credit_formal.sv
legal_m5: read_slang --timescale 1ns/1ps -D LEGAL -G MAX=5 --top fl_credit_formal fl_credit.v fl_credit_formal.sv
legal_m4: read_slang --timescale 1ns/1ps -D LEGAL -G MAX=4 --top fl_credit_formal fl_credit.v fl_credit_formal.sv
cover_m5: read_slang --timescale 1ns/1ps -D LEGAL -G MAX=5 --top fl_credit_formal fl_credit.v fl_credit_formal.sv
prep -top fl_credit_formal

[files]
rtl/common/fl_credit.v
dv/formal/fl_credit/fl_credit_formal.sv
