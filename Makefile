BUILD ?= build
JOBS ?= $(shell nproc 2>/dev/null || echo 2)
SEED ?= 1
TEST_TIMEOUT ?= 900
TOP_TESTS ?= 1

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3

RESULTS := $(BUILD)/results

# VERILATOR SIMULATION
VERILATOR_BUILD_JOBS ?= 2
VERILATOR_SIM_FLAGS := --binary --timing --assert -Wno-fatal \
	--x-assign unique --x-initial unique \
	--build-jobs $(VERILATOR_BUILD_JOBS) \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1"
SIM_PLUSARGS := +verilator+seed+$(SEED) +verilator+rand+reset+2

# BUILDS
# rtl/<top>.f lints and elaborates <top>. rtl/common.f holds a library, so
# every module in it is taken as its own top.
BUILD_LISTS := $(sort $(wildcard rtl/*.f))
# rtl/chk/<build>_chk.f holds the bound checkers of rtl/<build>.f
checker_list = $(wildcard rtl/chk/$(basename $(notdir $(1)))_chk.f)
LIBRARY_LISTS := rtl/common.f
list_tops = $(basename $(notdir $(filter-out %_pkg.sv,$(filter %.sv,$(shell cat $(1))))))
BUILD_TOPS := $(foreach list,$(filter-out $(LIBRARY_LISTS),$(BUILD_LISTS)),$(basename $(notdir $(list)))__$(basename $(notdir $(list)))) \
	$(foreach list,$(filter $(LIBRARY_LISTS),$(wildcard $(LIBRARY_LISTS))),$(foreach top,$(call list_tops,$(list)),$(basename $(notdir $(list)))__$(top)))
stem_list = rtl/$(word 1,$(subst __, ,$(1))).f
stem_top = $(word 2,$(subst __, ,$(1)))

# Macro-mapped RAM wrappers, checked at a tiled size against the macro models
MACRO_TOPS := sfl_ram_1p sfl_ram_1r1w
MACRO_FLAGS := +define+SFL_ASAP7_MACROS dv/macros/fakeram7_256x256.sv dv/macros/fakeregfile_128x64.sv
MACRO_PARAMS := -GDEPTH=600 -GWIDTH=300

# UNIT TESTS
# Every dv/unit/<unit>/<test>.f is one Verilator test. A folder with its own
# test.mk runs that instead and writes <name>.result files into RESULTS.
# UNITS="fifo ram" restricts the run to those folders.
UNITS ?= *
UNIT_MK := $(sort $(wildcard $(patsubst %,dv/unit/%/test.mk,$(UNITS))))
UNIT_MK_DIRS := $(patsubst %/test.mk,%,$(UNIT_MK))
UNIT_LISTS := $(filter-out $(addsuffix /%,$(UNIT_MK_DIRS)),$(sort $(wildcard $(patsubst %,dv/unit/%/*.f,$(UNITS)))))
UNIT_RESULTS := $(patsubst dv/unit/%.f,$(RESULTS)/unit/%.result,$(UNIT_LISTS))
UNIT_MK_RUNS := $(patsubst dv/unit/%/test.mk,$(RESULTS)/unit/%.mkrun,$(UNIT_MK))

.PHONY: all lint elab test test-unit model mutants tools print-sim-flags print-sim-plusargs FORCE
.DELETE_ON_ERROR:

all: lint elab test

include dv/coverage/coverage.mk
include dv/quality/quality.mk
include syn/syn.mk
include dv/gls/gls.mk
include dv/formal/formal.mk

tools:
	@for tool in $(VERILATOR) $(SLANG) $(YOSYS); do \
	  command -v $$tool >/dev/null || { echo "ERROR: $$tool not found on PATH"; exit 1; }; \
	done

# LINT
lint: tools
	@test -n "$(BUILD_TOPS)" || { echo "ERROR: no rtl/*.f build found"; exit 1; }
	@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix $(BUILD)/lint/,$(addsuffix .ok,$(BUILD_TOPS) $(addprefix macro__,$(MACRO_TOPS))))
	@echo "lint: $(words $(BUILD_TOPS) $(MACRO_TOPS)) tops clean"

$(BUILD)/lint/macro__%.ok: FORCE
	@mkdir -p $(@D)
	@echo "lint $* (macro-mapped)"
	@$(VERILATOR) --lint-only --quiet -Wall --assert rtl/lint/verilator.vlt -f rtl/common.f \
	  -f rtl/chk/common_chk.f $(MACRO_FLAGS) $(MACRO_PARAMS) --top-module $*
	@$(SLANG) -q -Wextra -Werror --allow-dup-initial-drivers -f rtl/common.f \
	  -f rtl/chk/common_chk.f $(MACRO_FLAGS) $(MACRO_PARAMS) --top $*
	@touch $@

# slang: the RAM simulation models start from random contents in an initial
# block, which writes the array that always_ff writes.
$(BUILD)/lint/%.ok: FORCE
	@mkdir -p $(@D)
	@echo "lint $(call stem_top,$*) ($(call stem_list,$*))"
	@$(VERILATOR) --lint-only --quiet -Wall --assert rtl/lint/verilator.vlt -f $(call stem_list,$*) \
	  $(addprefix -f ,$(call checker_list,$(call stem_list,$*))) --top-module $(call stem_top,$*)
	@$(SLANG) -q -Wextra -Werror --allow-dup-initial-drivers -f $(call stem_list,$*) \
	  $(addprefix -f ,$(call checker_list,$(call stem_list,$*))) --top $(call stem_top,$*)
	@touch $@

# ELABORATION
# check -assert finds multiple drivers and combinational loops, select finds
# latches left by proc, and undriven.awk finds the x ties that read_slang puts
# on undriven bits, which check does not report.
ELAB_LATCHES := t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$_DLATCH_* t:\$$_DLATCHSR_*

elab: tools
	@test -n "$(BUILD_TOPS)" || { echo "ERROR: no rtl/*.f build found"; exit 1; }
	@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix $(BUILD)/elab/,$(addsuffix .ok,$(BUILD_TOPS) $(addprefix macro__,$(MACRO_TOPS))))
	@echo "elab: $(words $(BUILD_TOPS) $(MACRO_TOPS)) tops clean"

$(BUILD)/elab/macro__%.ok: FORCE
	@mkdir -p $(@D)
	@echo "elab $* (macro-mapped)"
	@$(YOSYS) -q -l $(BUILD)/elab/macro__$*.log -p "\
	  read_slang -f rtl/common.f $(MACRO_FLAGS) $(subst -G,-G ,$(MACRO_PARAMS)) --top $* \
	    --blackboxed-module fakeram7_256x256 --blackboxed-module fakeregfile_128x64; \
	  hierarchy -check -top $*; proc; write_rtlil $(BUILD)/elab/macro__$*.il; flatten; \
	  select -assert-none $(ELAB_LATCHES); check -assert"
	@awk -f rtl/lint/undriven.awk $(BUILD)/elab/macro__$*.il
	@touch $@

$(BUILD)/elab/%.ok: FORCE
	@mkdir -p $(@D)
	@echo "elab $(call stem_top,$*) ($(call stem_list,$*))"
	@$(YOSYS) -q -l $(BUILD)/elab/$*.log -p "\
	  read_slang -f $(call stem_list,$*) --top $(call stem_top,$*); \
	  hierarchy -check -top $(call stem_top,$*); proc; write_rtlil $(BUILD)/elab/$*.il; flatten; \
	  select -assert-none $(ELAB_LATCHES); check -assert"
	@awk -f rtl/lint/undriven.awk $(BUILD)/elab/$*.il
	@touch $@

# TESTS
test:
	@rm -rf $(RESULTS)
	@mkdir -p $(RESULTS)/unit $(RESULTS)/top
	@$(MAKE) --no-print-directory -j$(JOBS) test-unit
	@mkdir -p $(RESULTS)/model
	@if $(MAKE) --no-print-directory -C dv/model test BUILD=$(abspath $(BUILD))/model \
	    > $(RESULTS)/model/selftest.log 2>&1; then \
	  echo PASS > $(RESULTS)/model/selftest.result; echo "PASS model/selftest"; \
	else \
	  echo FAIL > $(RESULTS)/model/selftest.result; echo "FAIL model/selftest (log in $(RESULTS)/model)"; \
	fi
	@if [ "$(TOP_TESTS)" = 1 ] && [ -f dv/top/top.mk ]; then \
	  $(MAKE) --no-print-directory -f dv/top/top.mk BUILD=$(BUILD)/top RESULTS=$(RESULTS)/top \
	    SEED=$(SEED) JOBS=$(JOBS) VERILATOR=$(VERILATOR) || echo FAIL > $(RESULTS)/top/top_mk.result; \
	fi
	@$(PYTHON) dv/summarize_results.py $(RESULTS) dv/known_issues.txt

test-unit: $(UNIT_RESULTS) $(UNIT_MK_RUNS)

$(RESULTS)/unit/%.result: FORCE
	@mkdir -p $(@D) $(BUILD)/unit/$*
	@if $(VERILATOR) $(VERILATOR_SIM_FLAGS) -f dv/unit/$*.f --Mdir $(BUILD)/unit/$* -o sim \
	    > $(BUILD)/unit/$*/build.log 2>&1 \
	  && timeout $(TEST_TIMEOUT) $(BUILD)/unit/$*/sim $(SIM_PLUSARGS) > $(BUILD)/unit/$*/run.log 2>&1 \
	  && grep -q '^PASS' $(BUILD)/unit/$*/run.log; then \
	  echo PASS > $@; echo "PASS unit/$*"; \
	else \
	  echo FAIL > $@; echo "FAIL unit/$* (logs in $(BUILD)/unit/$*)"; \
	fi

$(RESULTS)/unit/%.mkrun: FORCE
	@mkdir -p $(RESULTS)/unit/$* $(BUILD)/unit/$*
	@$(MAKE) --no-print-directory -f dv/unit/$*/test.mk BUILD=$(BUILD)/unit/$* \
	  RESULTS=$(RESULTS)/unit/$* SEED=$(SEED) VERILATOR=$(VERILATOR) \
	  || echo FAIL > $(RESULTS)/unit/$*/test_mk.result

# MODEL CHECKING AND MUTANTS
model:
	@test -d dv/murphi || { echo "ERROR: dv/murphi is missing"; exit 1; }
	@command -v rumur >/dev/null || { echo "ERROR: rumur not found (Debian package rumur)"; exit 1; }
	$(MAKE) -C dv/murphi OUT=$(abspath $(BUILD))/murphi all bugs

mutants:
	@test -f dv/mutants/run_mutants.py || { echo "ERROR: dv/mutants/run_mutants.py is missing"; exit 1; }
	BUILD=$(BUILD) JOBS=$(JOBS) $(PYTHON) dv/mutants/run_mutants.py

FORCE:

# Simulation flags for scripts that build one test on their own
print-sim-flags:
	@echo '$(VERILATOR_SIM_FLAGS)'

print-sim-plusargs:
	@echo '$(SIM_PLUSARGS)'
