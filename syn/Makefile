# Runs the OpenROAD flow on cv_top from config.mk.

FLOW_HOME  ?= $(error FLOW_HOME must name the OpenROAD flow scripts folder)
BUILD      ?= $(CURDIR)/../build/syn
SRAM_BYTES ?= 65536
NPROC      ?= $(shell nproc)

ORFS = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/config.mk SRAM_BYTES=$(SRAM_BYTES) \
       WORK_HOME=$(BUILD) NUM_CORES=$(NPROC)

.PHONY: synth pnr

synth:
	$(ORFS) synth
	$(ORFS) do-2_1_floorplan
	python3 report.py $(BUILD) synth

pnr:
	$(ORFS) finish
	python3 report.py $(BUILD) pnr
