// Flint-DDRC top level and its subsystems, paths relative to the repository root (included by
// rtl/fl_ddrc_core.f after the units).
rtl/top/fl_ddrc_port.v
rtl/top/fl_ddrc_req.v
rtl/top/fl_ddrc_queue.v
rtl/top/fl_ddrc_cmd.v
rtl/top/fl_ddrc.v
