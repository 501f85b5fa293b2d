BUILD ?= build/top
RESULTS ?= $(BUILD)/results
SEED ?= 1
JOBS ?= 2
VERILATOR ?= verilator
TOP_TIMEOUT ?= 1200

TOP_LIST ?= rtl/sfl_slice.f
TOP_CHECKERS ?= rtl/chk/sfl_slice_chk.f
# Bound into the RAM wrappers of the harness only, never into the product
TOP_BACKDOOR := dv/top/sfl_backdoor.f
TOP_DEFINES ?=
TOP_EXTRA_LISTS ?=
TOP_EXTRA_FLAGS ?=
KNOWN_ISSUES := dv/known_issues.txt

# Every dv/top/*.cpp is linked, and each case file registers its own table
TOP_CASE_FILES := $(sort $(wildcard dv/top/*.cpp))
TOP_SOURCES := $(TOP_CASE_FILES) dv/model/sfl_ref_model.cpp \
	dv/model/sfl_data_checker.cpp dv/model/sfl_trace_gen.cpp
TOP_INCLUDES := dv/top dv/model sw/include
TOP_CASES := $(shell sed -n 's/^ *{"\([a-z0-9_]*\)", 0x[0-9a-f]*, [a-z0-9_]*},$$/\1/p' $(TOP_CASE_FILES))
# The longest cases start first
TOP_FIRST ?= soak_% perf_% maint_% ecc_data_ue_traffic
TOP_RESULTS := $(addprefix $(RESULTS)/,$(addsuffix .result,$(filter $(TOP_FIRST),$(TOP_CASES)) \
	$(filter-out $(TOP_FIRST),$(TOP_CASES))))

# Under a jobserver the cases and the C++ compiles share its job limit
TOP_PARALLEL = $(if $(filter -j%,$(MAKEFLAGS)),,-j$(JOBS))
TOP_MAKE := $(abspath dv/jobserver_make.sh)

# Functions are split, because GCC takes over ten minutes on the one function
# that the data array's bank writes make. An -O flag in CFLAGS would override
# these levels.
TOP_SPLIT ?= 2000
TOP_FLAGS := --cc --exe --build --build-jobs $(JOBS) --assert -Wno-fatal -Werror-IMPLICIT \
	--x-assign unique --x-initial unique --output-split-cfuncs $(TOP_SPLIT) \
	-CFLAGS "-std=c++17 $(addprefix -I,$(abspath $(TOP_INCLUDES)))" \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O2"

.PHONY: all
.DELETE_ON_ERROR:

all:
	@mkdir -p $(BUILD) $(RESULTS)
	@test -n "$(TOP_CASES)" || { echo "ERROR: no top-level case found"; exit 1; }
	@$(MAKE) --no-print-directory -f dv/top/top.mk $(TOP_PARALLEL) $(TOP_RESULTS)
	@pass=0; fail=0; known=0; \
	for name in $(TOP_CASES); do \
	  if [ "$$(cat $(RESULTS)/$$name.result 2>/dev/null)" = PASS ]; then pass=$$((pass + 1)); \
	  elif grep -q "^top/$$name " $(KNOWN_ISSUES) 2>/dev/null; then known=$$((known + 1)); \
	    echo "KNOWN ISSUE top/$$name"; \
	  else fail=$$((fail + 1)); fi; \
	done; \
	echo "top: $$known known issues failed as listed"; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

# BUILD
# The cases are scraped from the case tables, so the build fails when the
# harness registers another set
$(BUILD)/build.status: $(TOP_SOURCES) $(wildcard dv/top/*.h dv/top/*.sv) $(TOP_BACKDOOR) FORCE
	@mkdir -p $(BUILD)
	@if [ ! -f $(TOP_LIST) ]; then \
	  echo "ERROR: $(TOP_LIST) not found, the top level cannot be built"; echo FAIL > $@; \
	elif missing=$$(for list in $(TOP_CHECKERS) $(TOP_EXTRA_LISTS); do [ -f $$list ] || echo $$list; done); \
	    [ -n "$$missing" ]; then \
	  echo "ERROR: file list $$missing not found, the top level cannot be built"; echo FAIL > $@; \
	elif MAKE=$(TOP_MAKE) $(VERILATOR) $(TOP_FLAGS) $(TOP_DEFINES) $(TOP_EXTRA_FLAGS) -f $(TOP_LIST) \
	    $(addprefix -f ,$(TOP_CHECKERS) $(TOP_BACKDOOR) $(TOP_EXTRA_LISTS)) \
	    --top-module sfl_slice --Mdir $(BUILD)/obj -o sfl_top $(abspath $(TOP_SOURCES)) \
	    > $(BUILD)/build.log 2>&1; then \
	  $(BUILD)/obj/sfl_top --list | sort > $(BUILD)/cases_registered.txt; \
	  printf '%s\n' $(TOP_CASES) | sort > $(BUILD)/cases_scraped.txt; \
	  if [ -s $(BUILD)/cases_registered.txt ] \
	      && diff $(BUILD)/cases_registered.txt $(BUILD)/cases_scraped.txt > $(BUILD)/cases.diff; then \
	    echo PASS > $@; \
	  else \
	    echo "ERROR: the cases registered in the harness differ from those scraped from dv/top/*.cpp"; \
	    cat $(BUILD)/cases.diff; echo FAIL > $@; \
	  fi; \
	else \
	  echo "ERROR: top-level build failed (log in $(BUILD)/build.log)"; echo FAIL > $@; \
	fi

# CASES
$(RESULTS)/%.result: $(BUILD)/build.status
	@mkdir -p $(@D)
	@if [ "$$(cat $(BUILD)/build.status)" = PASS ] \
	  && timeout $(TOP_TIMEOUT) $(BUILD)/obj/sfl_top --case $* --seed $(SEED) > $(BUILD)/$*.log 2>&1 \
	  && grep -q '^PASS $*$$' $(BUILD)/$*.log; then \
	  echo PASS > $@; echo "PASS top/$*"; \
	else \
	  echo FAIL > $@; echo "FAIL top/$* (log in $(BUILD)/$*.log)"; \
	fi
	@sed -n 's/^FIGURE /  top\/$*: /p' $(BUILD)/$*.log 2>/dev/null || true

# EXTRA SOAK SEEDS
SOAK_SEEDS ?=
SOAK_CASE ?= soak_1
SOAK_PHASES ?= 24
SOAK_TIMEOUT ?= 7200
SOAK_RESULTS := $(addprefix $(RESULTS)/soak_seed_,$(addsuffix .result,$(SOAK_SEEDS)))

.PHONY: soak
soak:
	@test -n "$(SOAK_SEEDS)" || { echo "ERROR: SOAK_SEEDS is empty"; exit 1; }
	@mkdir -p $(BUILD) $(RESULTS)
	@$(MAKE) --no-print-directory -f dv/top/top.mk $(TOP_PARALLEL) $(SOAK_RESULTS)
	@pass=0; fail=0; \
	for seed in $(SOAK_SEEDS); do \
	  if [ "$$(cat $(RESULTS)/soak_seed_$$seed.result)" = PASS ]; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); fi; \
	done; \
	echo "soak: $$pass seeds passed, $$fail failed"; \
	test $$fail -eq 0

$(RESULTS)/soak_seed_%.result: $(BUILD)/build.status
	@mkdir -p $(@D)
	@if [ "$$(cat $(BUILD)/build.status)" = PASS ] \
	  && SFL_SOAK_PHASES=$(SOAK_PHASES) timeout $(SOAK_TIMEOUT) \
	    $(BUILD)/obj/sfl_top --case $(SOAK_CASE) --seed $* \
	    > $(BUILD)/soak_seed_$*.log 2>&1 \
	  && grep -q '^PASS $(SOAK_CASE)$$' $(BUILD)/soak_seed_$*.log; then \
	  echo PASS > $@; echo "PASS top/$(SOAK_CASE) seed $*"; \
	else \
	  echo FAIL > $@; echo "FAIL top/$(SOAK_CASE) seed $* (log in $(BUILD)/soak_seed_$*.log)"; \
	fi

.PHONY: FORCE
FORCE:
