# Flow hook (PRE_CTS_TCL, PRE_GLOBAL_ROUTE_TCL of a run that sets it in syn/unit/<run>.mk):
# the flow's timing repair with a larger cap on inserted buffers, FL_MAX_BUFFER_PERCENT of the
# instance count instead of the resizer's default of 20. A unit that is mostly registered
# outputs (the write-side address mapper passes about 300 payload bits through one register
# stage) needs a hold buffer on most of them: its own clock tree is short, and every output
# must hold until the neighbour's clock latency assumed by syn/fl_ddrc.sdc (150 ps) plus the
# hold margin. The cap only limits how much the repair may add; the slack rules are unchanged.
rename repair_timing_helper fl_stock_repair_timing_helper
proc repair_timing_helper { args } {
  fl_stock_repair_timing_helper {*}$args -max_buffer_percent $::env(FL_MAX_BUFFER_PERCENT)
}
