# FORMAL PROOFS
# Each task has a folder of its own, because two tasks of one .sby file
# sharing a prefix also share a status database, which fails when both start
# at once.
BUILD ?= build
VERILATOR ?= verilator
TEST_TIMEOUT ?= 900
SBY ?= sby
FORMAL_MK := $(lastword $(MAKEFILE_LIST))
FORMAL_BUILD ?= $(BUILD)/formal
FORMAL_TIMEOUT ?= 900
FORMAL_JOBS ?= $(or $(JOBS),2)

FORMAL_PROOFS := fifo__depth4 fifo__depth3 fifo__depth1 \
	credit__credits4 credit__credits32 \
	age_matrix__n4 age_matrix__n5 \
	mshr_table__prove mshr_table__count \
	wbb__offer wbb__queue wbb__entries wbb__slots wbb__tracker wbb__count \
	ingress__bmc req_table__prove \
	tag_pipe__prove ingress_issue__prove fill_engine__prove maint__prove
FORMAL_RESULTS := $(addprefix $(FORMAL_BUILD)/results/,$(addsuffix .result,$(FORMAL_PROOFS)))
# The longest proofs start first, in the order of FORMAL_FIRST
FORMAL_FIRST ?= ingress__bmc req_table__prove mshr_table__prove tag_pipe__prove wbb__entries wbb__slots \
	ingress_issue__prove mshr_table__count
FORMAL_ORDERED := $(addprefix $(FORMAL_BUILD)/results/,$(addsuffix .result,\
	$(filter $(FORMAL_PROOFS),$(FORMAL_FIRST)) $(filter-out $(FORMAL_FIRST),$(FORMAL_PROOFS))))

# The same properties as concurrent assertions, bound into the unit testbenches.
FORMAL_SIM_LISTS := $(sort $(wildcard dv/formal/*.f))
FORMAL_SIM_RESULTS := $(patsubst dv/formal/%.f,$(FORMAL_BUILD)/results/sim_%.result,$(FORMAL_SIM_LISTS))
# The root Makefile's simulation flags reach the sub-make through the environment
VERILATOR_SIM_BASE ?= --binary --timing --assert -Wno-fatal -Werror-IMPLICIT --x-assign unique --x-initial unique
SIM_OPTIMIZED ?=
sim_flags ?= $(VERILATOR_SIM_BASE) -MAKEFLAGS \
	"$(if $(filter $(SIM_OPTIMIZED),$(1)),OPT_FAST=-O1 OPT_SLOW=-O1,OPT_FAST=-O0 OPT_SLOW=-O0) OPT_GLOBAL=-O1"
SIM_PLUSARGS ?= +verilator+seed+1
export VERILATOR_SIM_BASE SIM_OPTIMIZED SIM_PLUSARGS
# Under make -j the proofs and builds take their jobs from the shared jobserver
FORMAL_PARALLEL = $(if $(filter -j%,$(MAKEFLAGS)),,-j$(FORMAL_JOBS))
FORMAL_MAKE := $(abspath dv/jobserver_make.sh)
FORMAL_SUBMAKE = $(MAKE) --no-print-directory -f $(FORMAL_MK) $(FORMAL_PARALLEL) BUILD=$(BUILD) \
	SBY=$(SBY) VERILATOR=$(VERILATOR) TEST_TIMEOUT=$(TEST_TIMEOUT) FORMAL_TIMEOUT=$(FORMAL_TIMEOUT)

.PHONY: formal formal-proofs formal-sim

# formal-sim writes its results beside these, so only the proofs' own go
formal:
	@rm -f $(FORMAL_RESULTS)
	@command -v $(SBY) >/dev/null || { echo "ERROR: $(SBY) not found on PATH"; exit 1; }
	@$(FORMAL_SUBMAKE) formal-proofs
	@for result in $(FORMAL_RESULTS); do \
	  grep -qx PASS $$result 2>/dev/null || { echo "formal: failed"; exit 1; }; \
	done; echo "formal: $(words $(FORMAL_PROOFS)) proofs passed"

formal-proofs: $(FORMAL_ORDERED)

formal-sim:
	@rm -f $(FORMAL_SIM_RESULTS)
	@$(FORMAL_SUBMAKE) $(FORMAL_SIM_RESULTS)
	@for result in $(FORMAL_SIM_RESULTS); do \
	  grep -qx PASS $$result 2>/dev/null || { echo "formal-sim: failed"; exit 1; }; \
	done; echo "formal-sim: $(words $(FORMAL_SIM_LISTS)) tests passed"

$(FORMAL_BUILD)/results/%.result: FORCE
	@mkdir -p $(@D)
	@name=$(word 1,$(subst __, ,$*)); task=$(word 2,$(subst __, ,$*)); \
	start=$$(date +%s); \
	timeout $(FORMAL_TIMEOUT) $(SBY) -f --prefix $(FORMAL_BUILD)/$* dv/formal/$$name.sby $$task \
	  > $(FORMAL_BUILD)/$*.log 2>&1; \
	seconds=$$(( $$(date +%s) - start )); \
	if grep -q 'DONE (PASS' $(FORMAL_BUILD)/$*_$${task}/logfile.txt 2>/dev/null; then \
	  rm -rf $(FORMAL_BUILD)/$*_$${task}/model; \
	  echo PASS > $@; echo "PASS formal/$* ($${seconds} s)"; \
	else \
	  echo FAIL > $@; echo "FAIL formal/$* ($${seconds} s, log in $(FORMAL_BUILD)/$*_$${task})"; \
	fi

$(FORMAL_BUILD)/results/sim_%.result: FORCE
	@mkdir -p $(@D) $(FORMAL_BUILD)/sim/$*
	@if MAKE=$(FORMAL_MAKE) $(VERILATOR) $(call sim_flags,formal/$*) -f dv/formal/$*.f --Mdir $(FORMAL_BUILD)/sim/$* -o sim \
	    > $(FORMAL_BUILD)/sim/$*/build.log 2>&1 \
	  && timeout $(TEST_TIMEOUT) $(FORMAL_BUILD)/sim/$*/sim $(SIM_PLUSARGS) > $(FORMAL_BUILD)/sim/$*/run.log 2>&1 \
	  && dv/sim_passed.sh $(FORMAL_BUILD)/sim/$*/run.log dv/formal/$*.f; then \
	  echo PASS > $@; echo "PASS formal-sim/$*"; \
	else \
	  echo FAIL > $@; echo "FAIL formal-sim/$* (logs in $(FORMAL_BUILD)/sim/$*)"; \
	fi

FORCE:
