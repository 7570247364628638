# Runs the OpenROAD flow on cv_top from config.mk.

FLOW_HOME  ?= $(error FLOW_HOME must name the OpenROAD flow scripts folder)
BUILD      ?= $(CURDIR)/../build/syn
SRAM_BYTES ?= 65536
NPROC      ?= $(shell nproc)

ORFS = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/config.mk SRAM_BYTES=$(SRAM_BYTES) \
       WORK_HOME=$(BUILD) NUM_CORES=$(NPROC)

.PHONY: synth pnr

NLDM       = $(FLOW_HOME)/platforms/asap7/lib/NLDM
FLOORPLAN  = $(BUILD)/results/asap7/covellite_tmr/base/2_1_floorplan

synth:
	$(ORFS) synth
	$(ORFS) do-2_1_floorplan
	ODB=$(FLOORPLAN).odb SDC=$(FLOORPLAN).sdc \
	  LIBS="$(wildcard $(NLDM)/asap7sc7p5t_*RVT_SS*.lib*) $(wildcard $(NLDM)/fakeram*.lib)" \
	  openroad -no_init -exit data_paths.tcl > $(BUILD)/data_paths.rpt
	python3 report.py $(BUILD) synth

pnr:
	$(ORFS) finish
	python3 report.py $(BUILD) pnr
