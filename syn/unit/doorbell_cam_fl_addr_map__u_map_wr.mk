# The write-side address mapper at doorbell-cam: 1,733 cells after synthesis, about 300 of
# them registered payload outputs; its hold repair at clock tree synthesis (345 endpoints)
# stopped at the resizer's default cap of 20 % inserted buffers (508 hold buffers, RSZ-0060)
# with hold still short by a few ps. The cap is raised for this run (syn/unit/hold_buffers.tcl).
export FL_MAX_BUFFER_PERCENT = 60
export PRE_CTS_TCL           = $(FL_ROOT)/syn/unit/hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL  = $(FL_ROOT)/syn/unit/hold_buffers.tcl
