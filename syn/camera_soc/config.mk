# camera-soc synthesis and timing on ASAP7 (make synth).
export PLATFORM            = asap7
export DESIGN_NAME         = fl_ddrc
export DESIGN_NICKNAME     = fl_ddrc_camera_soc
export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export VERILOG_FILES       = $(shell sed -e 's|^|$(FL_ROOT)/|' $(FL_ROOT)/syn/asap7_files.txt)
export VERILOG_INCLUDE_DIRS = $(FL_ROOT)/rtl/include
export VERILOG_TOP_PARAMS  = NUM_PORTS 6 AXI_DATA_W 128 AXI_ID_W 8 AXI_ADDR_W 40 \
                             PORT_RD_OUT 16 PORT_WR_OUT 16 DQ_W 64 NUM_RANKS 2 BG_W 2 BA_W 2 \
                             ROW_W 16 COL_W 10 RDQ_DEPTH 32 WB_LINES 32 ROB_DEPTH 64 DEVICE_X16 0
export SDC_FILE            = $(FL_ROOT)/syn/fl_ddrc.sdc
export ADDITIONAL_LEFS     = $(FL_MACRO_LEFS)
export ADDITIONAL_LIBS     = $(FL_MACRO_LIBS)
export CORNER              = WC
export ADDER_MAP_FILE      =
export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.50
export MACRO_PLACE_HALO    = 2 2
