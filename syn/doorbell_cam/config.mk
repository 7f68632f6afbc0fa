# doorbell-cam place and route on ASAP7 (make pnr): slow (WC) and fast (BC) corners.
# Design files, include directories and parameters come from the rtl/ lists (see syn/Makefile).
export PLATFORM            = asap7
export DESIGN_NAME         = fl_ddrc
export DESIGN_NICKNAME     = fl_ddrc_doorbell_cam
export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export VERILOG_FILES       = $(addprefix $(FL_ROOT)/,$(shell sed -e '/^#/d' $(FL_FILES)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(FL_ROOT)/,\
                               $(shell cd $(FL_ROOT) && sed -n 's/^+incdir+//p' $(FL_LISTS)))
export SYNTH_SLANG_ARGS    = --timescale 1ns/1ps -f $(FL_ROOT)/rtl/cfg/doorbell_cam.f
export SDC_FILE            = $(FL_ROOT)/syn/fl_ddrc.sdc
export POST_FLOORPLAN_TCL  = $(FL_ROOT)/syn/worst_paths.tcl
export ADDITIONAL_LEFS     = $(FL_MACRO_LEFS)
export ADDITIONAL_LIBS     = $(FL_MACRO_LIBS)
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE      =
export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.55
export MACRO_PLACE_HALO    = 2 2
