# Runs the OpenROAD flow on cv_top, or on one unit of it, from config.mk.

FLOW_HOME  ?= $(error FLOW_HOME must name the OpenROAD flow scripts folder)
BUILD      ?= $(CURDIR)/../build/syn
SRAM_BYTES ?= 65536
NPROC      ?= $(shell nproc)
UNIT       ?=
NETLIST    ?= $(BUILD)/results/asap7/covellite_tmr/base/1_2_yosys.v

# The constraints take the port budgets of this instance
export BUDGET_UNIT = $(UNIT)

# The flow's scripts cannot take brackets in a path, so g_ingress[0] works in g_ingress_0
WORK       = $(BUILD)$(if $(UNIT),/$(subst [,_,$(subst ],,$(UNIT))))
ORFS       = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/config.mk SRAM_BYTES=$(SRAM_BYTES) \
             WORK_HOME=$(WORK) NUM_CORES=$(NPROC)

.PHONY: synth netlist budgets port_budgets pnr copy_distance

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

# With UNIT, the unit or part alone as the top, by its own parts
netlist:
	$(ORFS) synth
ifeq ($(UNIT),)
	python3 units.py $(BUILD) config.mk
else
	python3 units.py --unit $(UNIT) $(WORK) config.mk
endif

# Boundary times of the ports between units, from the whole netlist at the slow corner.
# port_budgets alone takes an existing netlist (NETLIST).
budgets: netlist
	$(MAKE) port_budgets

port_budgets:
	@test -f $(NETLIST) || { echo "budgets: no netlist at $(NETLIST)"; exit 1; }
	NETLIST=$(NETLIST) SDC=constraint.sdc SDC_FILE=$(CURDIR)/constraint.sdc DESIGN_NAME=cv_top \
	  BUDGETS=port_budgets.tcl SRAM_BYTES=$(SRAM_BYTES) \
	  LIBS="$(wildcard $(NLDM)/asap7sc7p5t_*RVT_SS*.lib*) $(wildcard $(NLDM)/fakeram*.lib)" \
	  INSTANCES="$$(python3 units.py --paths config.mk)" \
	  SPLIT="$$(python3 units.py --split-paths config.mk)" \
	  sta -no_init -exit budgets.tcl

# Without UNIT the whole block is synthesized for its cell table, and then every unit and part is
# laid out, PNR_JOBS at a time with the cores shared between them. A detailed route takes up to
# 10 GB, so the count follows the memory. Each layout runs to its end whatever the others do, its
# log goes to $(BUILD)/logs, and the run fails at the end if any layout misses a figure.
MEMORY_GB  = $(shell awk '/^MemTotal/ {print int($$2 / 1048576)}' /proc/meminfo)
PNR_JOBS  ?= $(shell echo $$(( $(MEMORY_GB) / 10 > 1 ? $(MEMORY_GB) / 10 : 1 )))
UNIT_NPROC = $(shell echo $$(( $(NPROC) / $(PNR_JOBS) > 1 ? $(NPROC) / $(PNR_JOBS) : 1 )))

pnr:
ifeq ($(UNIT),)
	$(ORFS) synth
	python3 units.py --limit $(BUILD) config.mk
	mkdir -p $(BUILD)/logs
	python3 units.py --list config.mk | tr ' ' '\n' | xargs -P $(PNR_JOBS) -I '{}' sh -c \
	  '$(MAKE) --no-print-directory pnr UNIT="{}" NPROC=$(UNIT_NPROC) > "$(BUILD)/logs/{}.log" 2>&1; \
	   echo $$? > "$(BUILD)/logs/{}.rc"'
	python3 report.py --summary $(BUILD)/logs $$(python3 units.py --list config.mk)
else
	$(ORFS) finish
	python3 report.py $(WORK) pnr
endif

# Closest flops of two copies of each triplicated register in the layout of UNIT, against
# COPY_DISTANCE_UM of config.mk. COPY_ODB names another stage, such as 3_place.odb.
COPY_ODB   ?= 6_final.odb

copy_distance:
	ODB=$(WORK)/results/asap7/covellite_tmr/base/$(COPY_ODB) \
	  COPY_DISTANCE_UM="$$(sed -n 's/^export COPY_DISTANCE_UM *= *//p' config.mk)" \
	  openroad -no_init -exit copy_distance.tcl
