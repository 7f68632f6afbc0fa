# Settings every flow run of Flint-DDRC on ASAP7 shares, included by each run's config.mk.
# Design files and include directories come from the rtl/ lists (syn/Makefile writes the plain
# file list FL_FILES); the SDC is one file for the top level and every unit.
export PLATFORM            = asap7
export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export VERILOG_FILES       = $(addprefix $(FL_ROOT)/,$(shell sed -e '/^#/d' $(FL_FILES)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(FL_ROOT)/,\
                               $(shell cd $(FL_ROOT) && sed -n 's/^+incdir+//p' $(FL_LISTS)))
export SDC_FILE            = $(FL_ROOT)/syn/fl_ddrc.sdc
export ADDITIONAL_LEFS     = $(FL_MACRO_LEFS)
export ADDITIONAL_LIBS     = $(FL_MACRO_LIBS)
# The platform's RAM macros are abstract views (LEF and Liberty, no GDS): the merged GDS holds
# them as empty cells. The platform allows that for fakeram7 only; fakeregfile is the same kind.
export GDS_ALLOW_EMPTY     = fake(ram|regfile).*
export CORNER              = WC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE      =
# 40 % core utilization: units of 14k and 19k cells of this design routed with no DRC there.
export CORE_UTILIZATION    = 40
export MACRO_PLACE_HALO    = 2 2
# Hold repair with 25 ps of margin: units repaired to zero hold slack after global routing
# (fl_scrub, fl_addr_map) lost up to 7.5 ps at BC after detailed routing and extraction.
export HOLD_SLACK_MARGIN   = 25
