BUILD ?= build
JOBS ?= $(shell nproc 2>/dev/null || echo 2)
SEED ?= 1
TEST_TIMEOUT ?= 900
# Only TOP_TESTS=0 on the command line skips the top level, so a variable
# left in the environment cannot drop it from CI's make test
TOP_TESTS = 1

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
PYTHON ?= python3

RESULTS := $(BUILD)/results

# JOBS
# Sub-makes join the jobserver under make -j, and take JOBS of their own alone
PARALLEL = $(if $(filter -j%,$(MAKEFLAGS)),,-j$(JOBS))
JOB_MAKE := $(abspath dv/jobserver_make.sh)

# VERILATOR SIMULATION
# Functions are split, because GCC slows down sharply on the one function of
# tens of thousands of statements that the data array's bank writes make.
VERILATOR_BUILD_JOBS ?= 2
VERILATOR_SPLIT ?= 2000
# A name that a bind or a port map does not find would become an undriven
# implicit net, so that warning stays an error.
VERILATOR_SIM_BASE := --binary --timing --assert -Wno-fatal -Werror-IMPLICIT \
	--x-assign unique --x-initial unique \
	--output-split-cfuncs $(VERILATOR_SPLIT) --build-jobs $(VERILATOR_BUILD_JOBS)
VERILATOR_SIM_FLAGS := $(VERILATOR_SIM_BASE) -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1"

# Tests are compiled at -O0, which saves more build time than their short
# runs lose, except those of SIM_OPTIMIZED, which run five seconds or more.
SIM_OPTIMIZED ?= data_array/tb_sfl_data_array ingress/tb_sfl_ingress mshr/tb_sfl_mshr \
	predictor/tb_sfl_sampler formal/tb_sfl_ingress_order formal/tb_sfl_mshr_table \
	formal/tb_sfl_fill_engine_progress formal/tb_sfl_ingress_issue_progress formal/tb_sfl_wbb_life
sim_flags = $(VERILATOR_SIM_BASE) -MAKEFLAGS \
	"$(if $(filter $(SIM_OPTIMIZED),$(1)),OPT_FAST=-O1 OPT_SLOW=-O1,OPT_FAST=-O0 OPT_SLOW=-O0) OPT_GLOBAL=-O1"
SIM_PLUSARGS := +verilator+seed+$(SEED) +verilator+rand+reset+2

# COMPILER CACHE
# Paths are hashed relative to the worktree, so that a mutant's copy of the
# tree hits the objects of its baseline. A full run fills about 0.5 GB.
ifneq ($(shell command -v ccache 2>/dev/null),)
OBJCACHE ?= ccache
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
CCACHE_BASEDIR ?= $(CURDIR)
CCACHE_NOHASHDIR ?= 1
CCACHE_MAXSIZE ?= 1G
export OBJCACHE CCACHE_DIR CCACHE_BASEDIR CCACHE_NOHASHDIR CCACHE_MAXSIZE
endif

# BUILDS
# Every module of the library rtl/common.f is a top of its own
BUILD_LISTS := $(sort $(wildcard rtl/*.f))
checker_list = $(wildcard rtl/chk/$(basename $(notdir $(1)))_chk.f)
LIBRARY_LISTS := rtl/common.f
list_tops = $(basename $(notdir $(filter-out %_pkg.sv,$(filter %.sv,$(shell cat $(1))))))
BUILD_TOPS := $(foreach list,$(filter-out $(LIBRARY_LISTS),$(BUILD_LISTS)),$(basename $(notdir $(list)))__$(basename $(notdir $(list)))) \
	$(foreach list,$(filter $(LIBRARY_LISTS),$(wildcard $(LIBRARY_LISTS))),$(foreach top,$(call list_tops,$(list)),$(basename $(notdir $(list)))__$(top)))
stem_list = rtl/$(word 1,$(subst __, ,$(1))).f
stem_top = $(word 2,$(subst __, ,$(1)))

# Macro-mapped RAM wrappers, checked at a tiled size against the macro models
MACRO_TOPS := sfl_ram_1p sfl_ram_1r1w
MACRO_MODELS := fakeram7_256x256 fakeram_256x64 fakeregfile_128x64
MACRO_FLAGS := +define+SFL_ASAP7_MACROS $(addprefix dv/macros/,$(addsuffix .sv,$(MACRO_MODELS)))
MACRO_PARAMS := -GDEPTH=600 -GWIDTH=300

# UNIT TESTS
# A folder with a test.mk of its own runs it instead of its .f tests. As with
# TOP_TESTS, only UNITS on the command line narrows them.
UNITS = *
UNIT_MK := $(sort $(wildcard $(patsubst %,dv/unit/%/test.mk,$(UNITS))))
UNIT_MK_DIRS := $(patsubst %/test.mk,%,$(UNIT_MK))
UNIT_LISTS := $(filter-out $(addsuffix /%,$(UNIT_MK_DIRS)),$(sort $(wildcard $(patsubst %,dv/unit/%/*.f,$(UNITS)))))
UNIT_RESULTS := $(patsubst dv/unit/%.f,$(RESULTS)/unit/%.result,$(UNIT_LISTS))
UNIT_MK_RUNS := $(patsubst dv/unit/%/test.mk,$(RESULTS)/unit/%.mkrun,$(UNIT_MK))

.PHONY: all lint elab test soak test-unit test-model test-top model mutants tools print-sim-flags \
	print-sim-plusargs FORCE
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
	@$(MAKE) --no-print-directory -k $(PARALLEL) $(BUILD)/lint/format.ok \
	  $(addprefix $(BUILD)/lint/,$(addsuffix .ok,$(BUILD_TOPS) $(addprefix macro__,$(MACRO_TOPS))))
	@echo "lint: $(words $(BUILD_TOPS) $(MACRO_TOPS)) tops clean, $(words $(RTL_SOURCES)) RTL files formatted"

# RTL FORMAT
RTL_SOURCES := $(sort $(shell find rtl -name '*.sv'))

$(BUILD)/lint/format.ok: FORCE
	@mkdir -p $(@D)
	@command -v $(VERIBLE_FORMAT) >/dev/null || { echo "ERROR: $(VERIBLE_FORMAT) not found on PATH"; exit 1; }
	@test -n "$(RTL_SOURCES)" || { echo "ERROR: no RTL file found under rtl"; exit 1; }
	@status=0; for file in $(RTL_SOURCES); do \
	  if ! $(VERIBLE_FORMAT) $$file > $(@D)/format.sv 2> $(@D)/format.log; then \
	    echo "FAIL format $$file (verible-verilog-format failed)"; cat $(@D)/format.log; status=1; \
	  elif ! diff -u $$file $(@D)/format.sv > $(@D)/format.diff; then \
	    echo "FAIL format $$file, fix with: $(VERIBLE_FORMAT) --inplace $$file"; \
	    head -n 20 $(@D)/format.diff; status=1; \
	  fi; \
	done; \
	rm -f $(@D)/format.sv $(@D)/format.log $(@D)/format.diff; \
	test $$status -eq 0
	@touch $@

# file lists and defines, top. The RAM models start from random contents in
# an initial block, which writes the array that always_ff writes.
lint_top = $(VERILATOR) --lint-only --quiet -Wall --assert rtl/lint/verilator.vlt $(1) --top-module $(2) \
	&& $(SLANG) -q -Wextra -Werror --allow-dup-initial-drivers $(1) --top $(2)

$(BUILD)/lint/macro__%.ok: FORCE
	@mkdir -p $(@D)
	@echo "lint $* (macro-mapped)"
	@$(call lint_top,-f rtl/common.f -f rtl/chk/common_chk.f $(MACRO_FLAGS) $(MACRO_PARAMS),$*)
	@touch $@

$(BUILD)/lint/%.ok: FORCE
	@mkdir -p $(@D)
	@echo "lint $(call stem_top,$*) ($(call stem_list,$*))"
	@$(call lint_top,-f $(call stem_list,$*) $(addprefix -f ,$(call checker_list,$(call stem_list,$*))),$(call stem_top,$*))
	@touch $@

# ELABORATION
# undriven.awk finds the x ties that read_slang puts on undriven bits, which
# check does not report. The netlist is kept only when a check fails, because
# the 25 of them take about 240 MB.
ELAB_LATCHES := t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$_DLATCH_* t:\$$_DLATCHSR_*

elab: tools
	@test -n "$(BUILD_TOPS)" || { echo "ERROR: no rtl/*.f build found"; exit 1; }
	@$(MAKE) --no-print-directory $(PARALLEL) $(addprefix $(BUILD)/elab/,$(addsuffix .ok,$(BUILD_TOPS) $(addprefix macro__,$(MACRO_TOPS))))
	@echo "elab: $(words $(BUILD_TOPS) $(MACRO_TOPS)) tops clean"

# read_slang arguments, top, netlist stem
elab_top = $(YOSYS) -q -l $(3).log -p "read_slang $(1) --top $(2); hierarchy -check -top $(2); proc; \
	  write_rtlil $(3).il; flatten; select -assert-none $(ELAB_LATCHES); check -assert" \
	&& awk -f rtl/lint/undriven.awk $(3).il && rm -f $(3).il

$(BUILD)/elab/macro__%.ok: FORCE
	@mkdir -p $(@D)
	@echo "elab $* (macro-mapped)"
	@$(call elab_top,-f rtl/common.f $(MACRO_FLAGS) $(subst -G,-G ,$(MACRO_PARAMS)) \
	  $(addprefix --blackboxed-module ,$(MACRO_MODELS)),$*,$(BUILD)/elab/macro__$*)
	@touch $@

$(BUILD)/elab/%.ok: FORCE
	@mkdir -p $(@D)
	@echo "elab $(call stem_top,$*) ($(call stem_list,$*))"
	@$(call elab_top,-f $(call stem_list,$*),$(call stem_top,$*),$(BUILD)/elab/$*)
	@touch $@

# TESTS
# Every test is built with coverage, and the slowest builds start first
UNIT_FIRST ?= data_array/% tag_pipe/% mshr/%
UNIT_ORDERED := $(filter $(addprefix $(RESULTS)/unit/,$(UNIT_FIRST)),$(UNIT_RESULTS)) \
	$(filter-out $(addprefix $(RESULTS)/unit/,$(UNIT_FIRST)),$(UNIT_RESULTS))
TEST_TOP := $(if $(filter 1,$(TOP_TESTS)),test-top)

test:
	@test "$(TOP_TESTS)" = 0 -o "$(TOP_TESTS)" = 1 || { echo "ERROR: TOP_TESTS is 0 or 1, not $(TOP_TESTS)"; exit 1; }
	@rm -rf $(RESULTS) $(COV_DATA)
	@mkdir -p $(RESULTS)/unit $(RESULTS)/top $(RESULTS)/model $(COV_DATA)
	@$(MAKE) --no-print-directory $(PARALLEL) $(TEST_TOP) test-unit test-model
	@$(PYTHON) dv/summarize_results.py $(RESULTS) dv/known_issues.txt
	$(if $(TEST_TOP),,@echo "SKIPPED top-level cases (TOP_TESTS=0): none ran, so this is not a full make test")

test-unit: $(UNIT_ORDERED) $(UNIT_MK_RUNS)

test-model:
	@mkdir -p $(RESULTS)/model
	@if $(MAKE) --no-print-directory -C dv/model test BUILD=$(abspath $(BUILD))/model \
	    > $(RESULTS)/model/selftest.log 2>&1; then \
	  echo PASS > $(RESULTS)/model/selftest.result; echo "PASS model/selftest"; \
	else \
	  echo FAIL > $(RESULTS)/model/selftest.result; echo "FAIL model/selftest (log in $(RESULTS)/model)"; \
	fi

test-top:
	@mkdir -p $(RESULTS)/top $(COV_DATA)/top $(dir $(COV_TOP_LIST))
	@printf '%s\n' $(abspath $(COV_BINDS) $(COV_DUMP)) > $(COV_TOP_LIST).new
	@cmp -s $(COV_TOP_LIST).new $(COV_TOP_LIST) && rm $(COV_TOP_LIST).new || mv $(COV_TOP_LIST).new $(COV_TOP_LIST)
	@SFL_COV_DIR=$(abspath $(COV_DATA)/top) $(MAKE) --no-print-directory -f dv/top/top.mk \
	  BUILD=$(BUILD)/top RESULTS=$(RESULTS)/top SEED=$(SEED) JOBS=$(JOBS) \
	  VERILATOR="$(VERILATOR) $(COV_FLAGS)" TOP_EXTRA_LISTS=$(COV_TOP_LIST) \
	  || echo FAIL > $(RESULTS)/top/top_mk.result

$(RESULTS)/unit/%.result: FORCE
	@mkdir -p $(@D) $(BUILD)/unit/$* $(dir $(COV_DATA)/unit/$*)
	@rm -f $(COV_DATA)/unit/$*.dat
	@if MAKE=$(JOB_MAKE) $(VERILATOR) $(call sim_flags,$*) $(COV_FLAGS) -f dv/unit/$*.f \
	    $$($(PYTHON) dv/coverage/coverage.py binds dv/unit/$*.f $(COV_BINDS)) \
	    --Mdir $(BUILD)/unit/$* -o sim > $(BUILD)/unit/$*/build.log 2>&1 \
	  && timeout $(TEST_TIMEOUT) $(BUILD)/unit/$*/sim $(SIM_PLUSARGS) \
	    +verilator+coverage+file+$(COV_DATA)/unit/$*.dat > $(BUILD)/unit/$*/run.log 2>&1 \
	  && dv/sim_passed.sh $(BUILD)/unit/$*/run.log dv/unit/$*.f; then \
	  echo PASS > $@; echo "PASS unit/$*"; \
	else \
	  echo FAIL > $@; echo "FAIL unit/$* (logs in $(BUILD)/unit/$*)"; \
	fi

$(RESULTS)/unit/%.mkrun: FORCE
	@mkdir -p $(RESULTS)/unit/$* $(BUILD)/unit/$*
	@$(MAKE) --no-print-directory -f dv/unit/$*/test.mk BUILD=$(BUILD)/unit/$* \
	  RESULTS=$(RESULTS)/unit/$* SEED=$(SEED) VERILATOR=$(VERILATOR) \
	  || echo FAIL > $(RESULTS)/unit/$*/test_mk.result

# EXTRA SOAK SEEDS
soak:
	@$(MAKE) --no-print-directory -f dv/top/top.mk BUILD=$(BUILD)/soak RESULTS=$(BUILD)/soak/results \
	  JOBS=$(JOBS) VERILATOR=$(VERILATOR) SOAK_SEEDS="$(SOAK_SEEDS)" soak

# MODEL CHECKING AND MUTANTS
model:
	@test -d dv/murphi || { echo "ERROR: dv/murphi is missing"; exit 1; }
	@command -v rumur >/dev/null || { echo "ERROR: rumur not found (Debian package rumur)"; exit 1; }
	$(MAKE) -C dv/murphi OUT=$(abspath $(BUILD))/murphi all bugs

mutants:
	@test -f dv/mutants/run_mutants.py || { echo "ERROR: dv/mutants/run_mutants.py is missing"; exit 1; }
	+BUILD=$(BUILD) JOBS=$(JOBS) MUTANT_FIRST="$(subst %,*,$(UNIT_FIRST))" \
	  $(PYTHON) dv/mutants/run_mutants.py $(if $(MUTANT_ROWS),--rows $(MUTANT_ROWS))

FORCE:

# SIMULATION FLAGS FOR SCRIPTS
print-sim-flags:
	@echo '$(if $(SIM_TEST),$(call sim_flags,$(SIM_TEST)),$(VERILATOR_SIM_FLAGS))'

print-sim-plusargs:
	@echo '$(SIM_PLUSARGS)'
