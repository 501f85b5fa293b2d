# COVERAGE
# make test builds every test with coverage, so this target builds nothing of its own
COV_DIR ?= $(BUILD)/cov
COV_DATA := $(COV_DIR)/data
COV_FLAGS := --coverage-line --coverage-user
COV_BINDS := $(sort $(wildcard dv/coverage/sfl_*_cov.sv))
COV_DUMP := dv/coverage/sfl_cov_dump.sv dv/coverage/sfl_cov_dump.cpp

# Absolute paths, because the C++ compile runs in the object folder
COV_TOP_LIST := $(COV_DIR)/top/cov_top.f

.PHONY: coverage

coverage: test
	@rm -rf $(COV_DIR)/merged.dat $(COV_DIR)/merged.info $(COV_DIR)/annotate $(COV_DIR)/summary.txt
	@$(PYTHON) dv/coverage/coverage.py report $(COV_DIR) --results $(RESULTS) --data $(COV_DATA) \
	  --exclusions dv/coverage/exclusions.txt --cover-points dv/coverage/cover_points.txt \
	  --known-issues dv/known_issues.txt
