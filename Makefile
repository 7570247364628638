# Covellite-TMR build, lint and test entry points.

BUILD        ?= build
JOBS         ?= $(shell nproc)
SRAM_FULL    := 1048576
SRAM_LAYOUT  := 65536
RTL_F        := rtl/cv_top.f
TB_F         := dv/tb.f
SRAM_TB_F    := dv/sram/sram.f
VERILATOR    ?= verilator
export TMPDIR := /tmp
export OBJCACHE ?= $(shell command -v ccache)
export CCACHE_DIR ?= $(CURDIR)/build/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR := 1

TB_BIN       := $(BUILD)/tb/Vcv_tb_top
TB_L1_BIN    := $(BUILD)/tb_l1_32k/Vcv_tb_top
SRAM_TB_BIN  := $(BUILD)/sram_tb/Vcv_sram_tb
SRAM_FULL_BIN:= $(BUILD)/sram_tb_full/Vcv_sram_tb
VOTER_TB_BIN := $(BUILD)/voter_tb/Vcv_voter_tb
QUEUE_TB_BIN := $(BUILD)/queue_tb/Vcv_router_queue_tb
HOLD_TB_BIN  := $(BUILD)/hold_tb/Vcv_hold_buffer_tb
UNDO_TB_BIN  := $(BUILD)/undo_tb/Vcv_undo_log_tb
LANE_TB_BIN  := $(BUILD)/lane_tb/Vcv_lane_tb
MODEL_C      := dv/model/cv_ref.c dv/model/cv_ref_dpi.c dv/model/cv_secded.c
SIM_FLAGS    := --binary --timing --assert -O2 --x-assign unique --x-initial unique \
                -Wno-fatal -Wno-lint -Wno-style -CFLAGS -O1 -CFLAGS -I$(CURDIR)/dv/model \
                --output-split 20000 -j $(JOBS)
RTL_SRC      := $(shell grep -hv '^[-+]' $(RTL_F))
TB_SRC       := $(shell grep -hv '^[-+]' $(TB_F) $(SRAM_TB_F)) dv/unit/cv_voter_tb.sv \
                dv/unit/cv_router_queue_tb.sv \
                dv/unit/cv_undo_log_tb.sv dv/unit/cv_hold_buffer_tb.sv dv/unit/cv_lane_tb.sv $(MODEL_C) \
                $(wildcard dv/tests/*.svh)
SELFTESTS    := $(BUILD)/selftest/cv_secded_selftest $(BUILD)/selftest/cv_ref_selftest

.PHONY: all ci lint test elab mutants model synth pnr clean

all: lint test elab

ci: lint test elab mutants

# LINT
lint:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(RTL_F) --top-module cv_top -GSRAM_BYTES=$(SRAM_FULL)
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(RTL_F) --top-module cv_top -GSRAM_BYTES=$(SRAM_LAYOUT)
	slang -q -f $(RTL_F) --top cv_top -G SRAM_BYTES=$(SRAM_FULL)
	slang -q -f $(RTL_F) --top cv_top -G SRAM_BYTES=$(SRAM_LAYOUT)

# SIMULATION
$(TB_BIN): $(RTL_SRC) $(TB_SRC)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(dir $@) -f $(RTL_F) -f $(TB_F) $(MODEL_C) --top-module cv_tb_top -o $(notdir $@)

# Recovery-time tests need 32 KiB of dirty lines in every lane L1
$(TB_L1_BIN): $(RTL_SRC) $(TB_SRC)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(dir $@) -f $(RTL_F) -f $(TB_F) $(MODEL_C) --top-module cv_tb_top \
	  -GL1_BYTES=32768 -o $(notdir $@)

$(SRAM_TB_BIN): $(RTL_SRC) $(TB_SRC)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(dir $@) -f $(RTL_F) -f $(SRAM_TB_F) --top-module cv_sram_tb -o $(notdir $@)

$(SRAM_FULL_BIN): $(RTL_SRC) $(TB_SRC)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(dir $@) -f $(RTL_F) -f $(SRAM_TB_F) --top-module cv_sram_tb \
	  -GSRAM_BYTES=$(SRAM_FULL) -o $(notdir $@)

$(VOTER_TB_BIN): $(RTL_SRC) $(TB_SRC)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(dir $@) -f $(RTL_F) dv/checkers/cv_lane_ingress_sva.sv \
	  dv/checkers/cv_voter_sva.sv dv/unit/cv_voter_tb.sv \
	  --top-module cv_voter_tb -o $(notdir $@)

$(QUEUE_TB_BIN): $(RTL_SRC) $(TB_SRC)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(dir $@) -f $(RTL_F) dv/checkers/cv_router_queue_sva.sv \
	  dv/unit/cv_router_queue_tb.sv --top-module cv_router_queue_tb -o $(notdir $@)

$(UNDO_TB_BIN): $(RTL_SRC) $(TB_SRC)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(dir $@) -f $(RTL_F) dv/checkers/cv_undo_log_sva.sv \
	  dv/unit/cv_undo_log_tb.sv --top-module cv_undo_log_tb -o $(notdir $@)

$(HOLD_TB_BIN): $(RTL_SRC) $(TB_SRC)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(dir $@) -f $(RTL_F) dv/checkers/cv_hold_buffer_sva.sv \
	  dv/checkers/cv_egress_sva.sv dv/unit/cv_hold_buffer_tb.sv \
	  --top-module cv_hold_buffer_tb -o $(notdir $@)

$(LANE_TB_BIN): $(TB_SRC)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(dir $@) rtl/pkg/cv_pkg.sv dv/tb/cv_ref_pkg.sv dv/tb/cv_lane_core.sv dv/tb/cv_axi_fabric.sv \
	  dv/unit/cv_lane_tb.sv $(MODEL_C) --top-module cv_lane_tb -o $(notdir $@)

$(BUILD)/selftest/cv_secded_selftest: dv/model/cv_secded_selftest.c dv/model/cv_secded.c
	@mkdir -p $(dir $@)
	$(CC) -O2 -Wall -Wextra -Idv/model -o $@ $^

$(BUILD)/selftest/cv_ref_selftest: dv/model/cv_ref_selftest.c dv/model/cv_ref.c dv/model/cv_secded.c
	@mkdir -p $(dir $@)
	$(CC) -O2 -Wall -Wextra -Idv/model -o $@ $^

test: $(SELFTESTS) $(VOTER_TB_BIN) $(QUEUE_TB_BIN) $(UNDO_TB_BIN) $(HOLD_TB_BIN) $(LANE_TB_BIN) \
      $(SRAM_TB_BIN) $(SRAM_FULL_BIN) $(TB_BIN) $(TB_L1_BIN)
	python3 scripts/run_tests.py --jobs $(JOBS) \
	  $(foreach exe,$(SELFTESTS) $(VOTER_TB_BIN) $(QUEUE_TB_BIN) $(UNDO_TB_BIN) $(LANE_TB_BIN),--suite selftest:$(exe)) \
	  --suite $(HOLD_TB_BIN):dv/unit/hold_buffer.list \
	  --suite $(SRAM_TB_BIN):dv/sram/tests.list \
	  --suite $(SRAM_FULL_BIN):dv/sram/tests_full.list \
	  --suite $(TB_BIN):dv/tests/tests.list \
	  --suite $(TB_L1_BIN):dv/tests/tests_l1_32k.list

# ELABORATION CHECKS
elab:
	@mkdir -p $(BUILD)
	for bytes in $(SRAM_LAYOUT) $(SRAM_FULL); do \
	  yosys -q -l $(BUILD)/elab_$$bytes.log -p "read_slang -f $(RTL_F) --top cv_top -G SRAM_BYTES=$$bytes; \
	    hierarchy -check -top cv_top; proc; opt_clean; check -assert; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr" || exit 1; \
	done

# MUTANTS
mutants: $(TB_BIN) $(SRAM_TB_BIN)
	python3 scripts/mutants.py run --table dv/mutants.tsv --jobs $(JOBS) --build $(BUILD)/mutants

# PROTOCOL MODELS (outside CI)
model:
	bash model/run.sh $(BUILD)/model

# SYNTHESIS AND LAYOUT (outside CI)
synth:
	$(MAKE) -C syn synth BUILD=$(CURDIR)/$(BUILD)/syn_full SRAM_BYTES=$(SRAM_FULL)

pnr:
	$(MAKE) -C syn pnr BUILD=$(CURDIR)/$(BUILD)/pnr SRAM_BYTES=$(SRAM_LAYOUT)

clean:
	rm -rf $(BUILD)
