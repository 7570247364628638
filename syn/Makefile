# Runs the OpenROAD flow on cv_top, or on one unit of it, from config.mk.

FLOW_HOME  ?= $(error FLOW_HOME must name the OpenROAD flow scripts folder)
BUILD      ?= $(CURDIR)/../build/syn
SRAM_BYTES ?= 65536
NPROC      ?= $(shell nproc)
UNIT       ?=

# The flow's scripts cannot take brackets in a path, so g_ingress[0] works in g_ingress_0
WORK       = $(BUILD)$(if $(UNIT),/$(subst [,_,$(subst ],,$(UNIT))))
ORFS       = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/config.mk SRAM_BYTES=$(SRAM_BYTES) \
             WORK_HOME=$(WORK) NUM_CORES=$(NPROC)

.PHONY: synth netlist budgets parts pnr

NLDM       = $(FLOW_HOME)/platforms/asap7/lib/NLDM
FLOORPLAN  = $(BUILD)/results/asap7/covellite_tmr/base/2_1_floorplan

synth:
	$(ORFS) synth
	$(ORFS) do-2_1_floorplan
	ODB=$(FLOORPLAN).odb SDC=$(FLOORPLAN).sdc \
	  LIBS="$(wildcard $(NLDM)/asap7sc7p5t_*RVT_SS*.lib*) $(wildcard $(NLDM)/fakeram*.lib)" \
	  openroad -no_init -exit data_paths.tcl > $(BUILD)/data_paths.rpt
	python3 units.py $(BUILD) config.mk
	python3 report.py $(BUILD) synth

netlist:
	$(ORFS) synth
	python3 units.py $(BUILD) config.mk

# One unit that is laid out by its parts, synthesized alone, with the cells of each part and of
# its own logic
parts:
	$(ORFS) synth
	python3 units.py --unit $(WORK) config.mk $(UNIT)

# Boundary times of the ports between units, from the whole netlist at the slow corner
budgets: netlist
	NETLIST=$(BUILD)/results/asap7/covellite_tmr/base/1_2_yosys.v SDC=constraint.sdc \
	  SDC_FILE=$(CURDIR)/constraint.sdc DESIGN_NAME=cv_top BUDGETS=port_budgets.tcl \
	  LIBS="$(wildcard $(NLDM)/asap7sc7p5t_*RVT_SS*.lib*) $(wildcard $(NLDM)/fakeram*.lib)" \
	  INSTANCES="$$(python3 units.py --paths config.mk)" \
	  sta -no_init -exit budgets.tcl

# Without UNIT the whole block is synthesized for its cell table, and then every unit is laid out
# in turn, one at a time
pnr:
ifeq ($(UNIT),)
	$(ORFS) synth
	python3 units.py --limit $(BUILD) config.mk
	for unit in $$(python3 units.py --list config.mk); do \
	  $(MAKE) pnr UNIT="$$unit" || exit 1; \
	done
else
	$(ORFS) finish
	python3 report.py $(WORK) pnr
endif
