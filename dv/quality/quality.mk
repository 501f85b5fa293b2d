BUILD ?= build
VERILATOR ?= verilator
SEED ?= 1

QUALITY_BUILD := $(BUILD)/quality
QUALITY_JOBS ?= $(or $(JOBS),2)
# Under make -j the build and the runs take their jobs from the shared jobserver
QUALITY_PARALLEL = $(if $(filter -j%,$(MAKEFLAGS)),,-j$(QUALITY_JOBS))
QUALITY_MAKE := $(abspath dv/jobserver_make.sh)
QUALITY_TIMEOUT ?= 600
# 256-set build, so the traces of the model's quality table run at full length
QUALITY_SET_BITS ?= 8

QUALITY_SOURCES := dv/quality/sfl_quality_tb.cpp dv/top/sfl_top_tb.cpp dv/top/sfl_backdoor.cpp \
	dv/model/sfl_ref_model.cpp \
	dv/model/sfl_data_checker.cpp dv/model/sfl_trace_gen.cpp dv/model/sfl_policy_sim.cpp
QUALITY_INCLUDES := dv/top dv/model sw/include
QUALITY_FAMILIES := stream cyclic alternating aliased imbalanced stream_over_resident partition_mix
QUALITY_LOGS := $(addprefix $(QUALITY_BUILD)/,$(addsuffix .log,$(QUALITY_FAMILIES)))

# The same function split and optimization levels as the top-level harness
QUALITY_FLAGS := --cc --exe --build --build-jobs $(QUALITY_JOBS) --assert -Wno-fatal -Werror-IMPLICIT \
	--x-assign unique --x-initial unique +define+SFL_SET_BITS=$(QUALITY_SET_BITS) \
	--output-split-cfuncs 2000 \
	-CFLAGS "-std=c++17 -DSFL_QUALITY_SET_BITS=$(QUALITY_SET_BITS) $(addprefix -I,$(abspath $(QUALITY_INCLUDES)))" \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O2"

# Full size, outside CI. The traces are eight times longer and every family
# takes three RTL runs, so a family may take most of an hour.
QUALITY_FULL_TIMEOUT ?= 10800

.PHONY: quality quality-full quality-build quality-runs

quality-full:
	@$(MAKE) --no-print-directory -f dv/quality/quality.mk BUILD=$(BUILD) QUALITY_SET_BITS=11 \
	  QUALITY_BUILD=$(BUILD)/quality_full QUALITY_TIMEOUT=$(QUALITY_FULL_TIMEOUT) quality

# A family that fails its checks, times out, exits with an unexpected code or
# misses a target fails the target, as does a family list that differs from
# the harness's own
quality:
	@$(MAKE) --no-print-directory -f dv/quality/quality.mk BUILD=$(BUILD) quality-build
	@listed="$$($(QUALITY_BUILD)/obj/sfl_quality --list)" && \
	  test "$$listed" = "$$(printf '%s\n' $(QUALITY_FAMILIES))" \
	  || { echo "ERROR: QUALITY_FAMILIES ($(QUALITY_FAMILIES)) differs from sfl_quality --list"; exit 1; }
	@rm -f $(QUALITY_LOGS)
	@$(MAKE) --no-print-directory -f dv/quality/quality.mk BUILD=$(BUILD) $(QUALITY_PARALLEL) -k \
	  quality-runs || true
	@printf '%-20s %-6s %7s | %7s %7s %7s | %7s %7s %7s %7s %7s %7s | %6s %7s %7s %7s\n' family window \
	  reads rtl_ln rtl_sr rtl_du lru srrip srripS min mdl_ln mdl_du gap% rtlvsS% mdlvsS% duvsB% \
	  > $(QUALITY_BUILD)/table.txt
	@for family in $(QUALITY_FAMILIES); do \
	  sed -n 's/^ROW //p' $(QUALITY_BUILD)/$$family.log; done >> $(QUALITY_BUILD)/table.txt
	@cat $(QUALITY_BUILD)/table.txt
	@status=0; for family in $(QUALITY_FAMILIES); do \
	  log=$(QUALITY_BUILD)/$$family.log; \
	  if grep -q "^PASS $$family$$" $$log && grep -qx "exit 0" $$log; then :; \
	  elif grep -q "^MISS $$family$$" $$log && grep -qx "exit 3" $$log; then status=1; \
	  else status=1; echo "FAIL quality/$$family (log in $$log)"; fi; \
	  grep '^\(PASS\|MISS\|FAIL\) quality/' $$log; \
	done; test $$status -eq 0

quality-build:
	@mkdir -p $(QUALITY_BUILD)
	@echo "build quality harness ($(QUALITY_SET_BITS) set-index bits), log in $(QUALITY_BUILD)/build.log"
	@MAKE=$(QUALITY_MAKE) $(VERILATOR) $(QUALITY_FLAGS) -f rtl/sfl_slice.f -f rtl/chk/sfl_slice_chk.f -f dv/top/sfl_backdoor.f \
	  --top-module sfl_slice --Mdir $(QUALITY_BUILD)/obj -o sfl_quality $(abspath $(QUALITY_SOURCES)) \
	  > $(QUALITY_BUILD)/build.log 2>&1 \
	  || { echo "ERROR: quality harness build failed (log in $(QUALITY_BUILD)/build.log)"; exit 1; }

quality-runs: $(QUALITY_LOGS)

$(QUALITY_BUILD)/%.log:
	@echo "run quality/$*"
	@timeout $(QUALITY_TIMEOUT) $(QUALITY_BUILD)/obj/sfl_quality --family $* --seed $(SEED) > $@.run 2>&1; \
	  echo "exit $$?" >> $@.run; mv $@.run $@
