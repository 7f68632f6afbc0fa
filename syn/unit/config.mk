# One unit of a configuration through the stock flow to routing (make pnr), slow (WC) and fast
# (BC) corners: the template for every unit. syn/Makefile sets FL_UNIT (module), FL_UNIT_NAME
# (run name), FL_UNIT_PARAMS (its parameters as the top level passes them, from
# syn/unit_params.py) and FL_UNIT_BUDGETS (its port budgets, read by syn/fl_ddrc.sdc).
include $(FL_ROOT)/syn/asap7.mk
export DESIGN_NAME         = $(FL_UNIT)
export DESIGN_NICKNAME     = $(FL_UNIT_NAME)
export VERILOG_TOP_PARAMS  = $(FL_UNIT_PARAMS)
export SYNTH_SLANG_ARGS    = --timescale 1ns/1ps
export SYNTH_MEMORY_MAX_BITS = 8192
export FL_UNIT_BUDGETS
export CORNERS             = WC BC
export PLACE_DENSITY       = 0.55
# Pin placement one track apart instead of the default two: units with wide buses (the port
# arbiter has about 1,500 pins) have more pins than a 40 % core offers at two tracks.
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks
# The clock pin alone, 1 um from any other pin (syn/unit/clock_pin.tcl): at one track from its
# neighbours the clock net's spacing rule was broken at the pin (fl_init, fl_refresh).
export PRE_IO_PLACEMENT_TCL = $(FL_ROOT)/syn/unit/clock_pin.tcl
# Settings of one run only (syn/unit/<run name>.mk, where a unit needs its own), each with its
# reason in that file.
-include $(FL_ROOT)/syn/unit/$(FL_UNIT_NAME).mk
