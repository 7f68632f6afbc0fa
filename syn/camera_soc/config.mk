# camera-soc synthesis and timing on ASAP7 (make synth): slow corner only.
# Design files, include directories and parameters come from the rtl/ lists (see syn/Makefile).
export PLATFORM            = asap7
export DESIGN_NAME         = fl_ddrc
export DESIGN_NICKNAME     = fl_ddrc_camera_soc
export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export VERILOG_FILES       = $(addprefix $(FL_ROOT)/,$(shell sed -e '/^#/d' $(FL_FILES)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(FL_ROOT)/,\
                               $(shell cd $(FL_ROOT) && sed -n 's/^+incdir+//p' $(FL_LISTS)))
export SYNTH_SLANG_ARGS    = --timescale 1ns/1ps -f $(FL_ROOT)/rtl/cfg/camera_soc.f
# Flop arrays up to 8,192 bits: fl_fifo_sync keeps its storage in flops by design, and the read
# reorder buffer's forward FIFO is 8 x 518 = 4,144 bits. RAM arrays go through fl_ram_sp and
# fl_ram_1r1w, which use macros above 4,096 bits.
export SYNTH_MEMORY_MAX_BITS = 8192
export SDC_FILE            = $(FL_ROOT)/syn/fl_ddrc.sdc
export POST_FLOORPLAN_TCL  = $(FL_ROOT)/syn/worst_paths.tcl
export ADDITIONAL_LEFS     = $(FL_MACRO_LEFS)
export ADDITIONAL_LIBS     = $(FL_MACRO_LIBS)
export CORNER              = WC
export ADDER_MAP_FILE      =
export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.50
export MACRO_PLACE_HALO    = 2 2
