# Equivalence proof of mutant m13 (dv/mutants/mutants.tsv). Run by dv/mutants/run.py in the
# mutant's copy, from its root: rtl/ holds the mutated stage, orig/ the unmutated file.
[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -sv -I . gold_wr_line.v
rename fl_axi_port_wr_line fl_wr_line_gold
read_verilog -sv -formal -I . fl_axi_port_wr_line.v fl_axi_port_burst.v fl_axi_port_lstep.v
read_verilog -sv -formal -I . m13_miter.sv
prep -top fl_mut_m13_miter
setundef -zero -init
opt -fast

[files]
gold_wr_line.v orig/rtl/axi_port/fl_axi_port_wr_line.v
rtl/axi_port/fl_axi_port_wr_line.v
rtl/axi_port/fl_axi_port_burst.v
rtl/axi_port/fl_axi_port_lstep.v
rtl/include/fl_defs.vh
dv/mutants/eqv/m13_miter.sv
