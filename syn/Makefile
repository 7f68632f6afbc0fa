# Synthesis and timing through the stock OpenROAD flow (ORFS, $(FLOW_HOME)) on ASAP7.
#   make synth  camera-soc: Yosys (slang front end) and OpenROAD timing at the slow corner
#   make pnr    doorbell-cam: the whole flow to routing, both corners
FL_ROOT   := $(abspath ..)
FLOW_HOME ?= /opt/orfs/flow
WORK      := $(FL_ROOT)/build/syn
MACROS    := $(shell cat $(FL_ROOT)/syn/asap7_macros.txt 2>/dev/null)
FL_MACRO_LEFS := $(foreach m,$(MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
FL_MACRO_LIBS := $(foreach m,$(MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
export FL_ROOT FL_MACRO_LEFS FL_MACRO_LIBS
export TMPDIR := /tmp
ORFS = $(MAKE) -C $(FLOW_HOME) WORK_HOME=$(WORK)/$(1) FLOW_VARIANT=base \
       DESIGN_CONFIG=$(FL_ROOT)/syn/$(1)/config.mk NUM_CORES=$(shell nproc)

.PHONY: synth pnr

synth:
	$(call ORFS,camera_soc) synth
	$(call ORFS,camera_soc) floorplan
	@python3 $(FL_ROOT)/syn/report.py $(WORK)/camera_soc fl_ddrc_camera_soc

pnr:
	$(call ORFS,doorbell_cam)
	@python3 $(FL_ROOT)/syn/report.py $(WORK)/doorbell_cam fl_ddrc_doorbell_cam --routed
