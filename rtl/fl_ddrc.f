// Flint-DDRC with the generic common cells (simulation, lint, elaboration), paths relative to
// the repository root. Use with one configuration list from rtl/cfg/. For ASAP7 use
// rtl/tech/asap7/asap7.f and rtl/fl_ddrc_core.f instead (and rtl/tech/asap7/asap7_sim.f
// for RTL simulation with the macro models).
-f rtl/common/common.f
-f rtl/fl_ddrc_core.f
