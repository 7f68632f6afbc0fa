# doorbell-cam place and route on ASAP7 (make pnr), both corners.
export PLATFORM            = asap7
export DESIGN_NAME         = fl_ddrc
export DESIGN_NICKNAME     = fl_ddrc_doorbell_cam
export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export VERILOG_FILES       = $(shell sed -e 's|^|$(FL_ROOT)/|' $(FL_ROOT)/syn/asap7_files.txt)
export VERILOG_INCLUDE_DIRS = $(FL_ROOT)/rtl/include
export VERILOG_TOP_PARAMS  = NUM_PORTS 2 AXI_DATA_W 64 AXI_ID_W 4 AXI_ADDR_W 32 \
                             PORT_RD_OUT 4 PORT_WR_OUT 4 DQ_W 32 NUM_RANKS 1 BG_W 1 BA_W 2 \
                             ROW_W 16 COL_W 10 RDQ_DEPTH 8 WB_LINES 8 ROB_DEPTH 16 DEVICE_X16 1
export SDC_FILE            = $(FL_ROOT)/syn/fl_ddrc.sdc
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
