# COVERAGE
# Included from the root Makefile. Every unit test and every top-level case is
# rebuilt with line, branch and user coverage and the cover-point modules of
# dv/coverage bound in, run once, and the data is merged and checked by
# dv/coverage/coverage.py against the targets.

COV_DIR ?= $(BUILD)/cov
COV_FLAGS := --coverage-line --coverage-user
COV_TIMEOUT ?= 300
COV_VERILATOR_FLAGS := $(VERILATOR_SIM_FLAGS) $(COV_FLAGS)

COV_UNIT_LISTS := $(sort $(wildcard dv/unit/*/*.f))
COV_UNIT_RESULTS := $(patsubst dv/unit/%.f,$(COV_DIR)/unit/%/result,$(COV_UNIT_LISTS))
COV_BINDS := $(sort $(wildcard dv/coverage/sfl_*_cov.sv))

.PHONY: coverage coverage-unit coverage-top

coverage:
	@rm -rf $(COV_DIR)/unit $(COV_DIR)/top $(COV_DIR)/merged.dat $(COV_DIR)/summary.txt
	@mkdir -p $(COV_DIR)
	@$(MAKE) --no-print-directory $(addprefix -f ,$(MAKEFILE_LIST)) -j$(JOBS) coverage-top coverage-unit
	@$(PYTHON) dv/coverage/coverage.py report $(COV_DIR) \
	  --exclusions dv/coverage/exclusions.txt --cover-points dv/coverage/cover_points.txt \
	  --known-issues dv/known_issues.txt

coverage-unit: $(COV_UNIT_RESULTS)

# UNIT TESTS
$(COV_DIR)/unit/%/result: FORCE
	@mkdir -p $(@D)
	@if $(VERILATOR) $(COV_VERILATOR_FLAGS) -f dv/unit/$*.f \
	    $$($(PYTHON) dv/coverage/coverage.py binds dv/unit/$*.f $(COV_BINDS)) \
	    --Mdir $(@D) -o sim > $(@D)/build.log 2>&1 \
	  && timeout $(COV_TIMEOUT) $(@D)/sim $(SIM_PLUSARGS) +verilator+coverage+file+$(@D)/coverage.dat \
	    > $(@D)/run.log 2>&1 \
	  && grep -q '^PASS' $(@D)/run.log; then \
	  echo PASS > $@; echo "PASS coverage unit/$*"; \
	else \
	  echo FAIL > $@; echo "FAIL coverage unit/$* (logs in $(@D))"; \
	fi

# TOP LEVEL
# The harness is built by dv/top/top.mk with coverage switched on through the
# VERILATOR command, and the bound modules come in as an extra checker list.
# Absolute paths are needed because the C++ compile runs in the object folder.
coverage-top:
	@mkdir -p $(COV_DIR)/top/dat
	@printf '%s\n' $(abspath $(COV_BINDS) dv/coverage/sfl_cov_dump.sv dv/coverage/sfl_cov_dump.cpp) \
	  > $(COV_DIR)/top/cov_top.f
	@SFL_COV_DIR=$(abspath $(COV_DIR)/top/dat) $(MAKE) --no-print-directory -f dv/top/top.mk \
	  BUILD=$(COV_DIR)/top RESULTS=$(COV_DIR)/top/results SEED=$(SEED) JOBS=$(JOBS) \
	  VERILATOR="$(VERILATOR) $(COV_FLAGS)" \
	  TOP_CHECKERS="$(wildcard rtl/chk/sfl_slice_chk.f) $(COV_DIR)/top/cov_top.f" \
	  || echo "top-level cases failed under coverage, see the report"
