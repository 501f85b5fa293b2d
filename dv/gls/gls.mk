# GATE-LEVEL SIMULATION
# Unit netlists come from the flow, run here or in GLS_NETLIST_DIR
GLS_SET_BITS ?= 8
GLS_UNITS ?= all
GLS_TIMEOUT ?= 3600
GLS_NETLIST_DIR ?=
GLS_WORK = $(abspath $(BUILD))/gls
GLS_UNIT_LIST = $(if $(filter all,$(GLS_UNITS)),$(SYN_UNITS),$(GLS_UNITS))
GLS_NETLISTS = $(addprefix $(GLS_WORK)/netlists/,$(addsuffix .v,$(GLS_UNIT_LIST)))
# The harness's backdoor cannot read the tags of a tag pipeline in gates
GLS_CASES ?= $(if $(filter sfl_tag_pipe,$(GLS_UNIT_LIST)),secondary_misses,reads)
GLS_PREP = $(PYTHON) dv/gls/gls_prep.py
SLANG ?= slang
IVERILOG ?= iverilog
VVP ?= vvp

ASAP7_MODEL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_MODELS = $(sort $(wildcard $(ASAP7_MODEL_DIR)/*RVT*.v)) $(ASAP7_MODEL_DIR)/empty.v

# Verilator turns the table primitives of the platform's flop models into
# code for every instance, which nearly doubles a netlist's C++, so its builds
# take the two flops in use from dv/gls/sfl_gls_flops.v.
GLS_VERILATOR_MODELS = $(foreach model,$(ASAP7_MODELS),$(if $(findstring _SEQ_,$(notdir $(model))),,$(model))) \
	$(abspath dv/gls/sfl_gls_flops.v)
# GLS_HIERARCHY=--hierarchical builds each netlist as a block of its own
GLS_OPT ?= -O0
GLS_HIERARCHY ?=

gls_flow_netlist = $(1)/$(2)/results/asap7/$(2)/base/1_2_yosys.v
gls_unit_file = $(wildcard rtl/*/$(1).sv)

.PHONY: gls gls-models gls-netlists gls-reset gls-reset-probe gls-reset-slice gls-top gls-unit \
	gls-traffic-rtl gls-traffic-slice

# No build with every unit as gates has finished, so make gls runs the
# largest set that has
GLS_TOP_DEFAULT ?= sfl_victim_sel sfl_err_rec sfl_predictor sfl_stash_rsp sfl_maint sfl_regs \
	sfl_sampler sfl_partition_ctrl sfl_wbb sfl_axi_master

gls: gls-reset gls-reset-slice gls-reset-probe gls-traffic-slice
	@$(MAKE) --no-print-directory gls-top GLS_UNITS="$(GLS_TOP_DEFAULT)"

gls-models: syn-tools
	@test -d $(ASAP7_MODEL_DIR) || { echo "ERROR: no ASAP7 cell models in $(ASAP7_MODEL_DIR)"; exit 1; }
	@test -n "$(GLS_UNIT_LIST)" || { echo "ERROR: GLS_UNITS is empty"; exit 1; }

gls-netlists: gls-models
	@$(MAKE) --no-print-directory -j$(JOBS) $(GLS_NETLISTS)

# NETLIST OF ONE UNIT
# The source digest is written before synthesis and checked at every use, and
# a netlist without one is refused. The prepared netlist is replaced only
# when it changes, so two targets can share a build folder. The flow runs
# with -j1, because its Makefile makes the netlist and SDC in one recipe of
# two targets, which a parallel make runs twice at once.
$(GLS_WORK)/netlists/%.v: FORCE
	@mkdir -p $(@D) $(GLS_WORK)/syn
	@test -n "$(call gls_unit_file,$*)" || { echo "ERROR: no RTL file for $* under rtl/"; exit 1; }
	@netlist=$(call gls_flow_netlist,$(GLS_WORK)/syn,$*); \
	if [ -n "$(GLS_NETLIST_DIR)" ]; then netlist=$(call gls_flow_netlist,$(GLS_NETLIST_DIR),$*); \
	  test -f $$netlist || { echo "ERROR: no netlist of $* in GLS_NETLIST_DIR ($$netlist)"; exit 1; }; \
	elif [ ! -f $$netlist ]; then \
	  echo "synth $* ($(GLS_SET_BITS) set-index bits), log in $(GLS_WORK)/syn/$*.log"; \
	  $(GLS_PREP) digest $* $(GLS_SET_BITS) $(GLS_WORK)/syn/$*.digest || exit 1; \
	  $(call syn_flow,$(SYN_DIR),$(GLS_WORK)/syn/$*,$*,$(GLS_SET_BITS)) -j1 synth \
	    > $(GLS_WORK)/syn/$*.log 2>&1 && test -f $$netlist \
	    || { echo "FAIL synthesis of $* (log in $(GLS_WORK)/syn/$*.log)"; exit 1; }; \
	  mv $(GLS_WORK)/syn/$*.digest $${netlist%.v}.digest; \
	fi; \
	$(GLS_PREP) digest-check $* $(GLS_SET_BITS) $${netlist%.v}.digest \
	  || { rm -f $@; echo "FAIL netlist of $*: $(if $(GLS_NETLIST_DIR),synthesize it again,remove $(GLS_WORK)/syn/$* to synthesize it) from the tree"; exit 1; }; \
	echo "$$netlist" > $(GLS_WORK)/netlists/$*.source; \
	$(SLANG) -q --allow-dup-initial-drivers -f rtl/$*.f $(wildcard dv/macros/*.sv) \
	  -D SFL_SET_BITS=$(GLS_SET_BITS) -D SFL_ASAP7_MACROS --top $* \
	  --ast-json $(GLS_WORK)/netlists/$*.json.$$$$ --ast-json-detailed-types \
	  > $(GLS_WORK)/netlists/$*.slang.log.$$$$ 2>&1 \
	  || { echo "FAIL slang on rtl/$*.f (log in $(GLS_WORK)/netlists/$*.slang.log.$$$$)"; exit 1; }; \
	mv $(GLS_WORK)/netlists/$*.slang.log.$$$$ $(GLS_WORK)/netlists/$*.slang.log; \
	$(GLS_PREP) netlist $(GLS_WORK)/netlists/$*.json.$$$$ $* $$netlist $@.$$$$ || exit 1; \
	mv $(GLS_WORK)/netlists/$*.json.$$$$ $(GLS_WORK)/netlists/$*.json; \
	if cmp -s $@.$$$$ $@; then rm $@.$$$$; else mv $@.$$$$ $@; fi

# RESET FROM X
# The macro models of dv/gls/macros leave out the random start
GLS_RESET = $(GLS_WORK)/reset
GLS_RESET_CYCLES ?= 256
GLS_X_MACROS = $(wildcard dv/gls/macros/*.sv)

# unit, netlist, folder: builds and runs one reset testbench in the shell
gls_reset_run = $(GLS_PREP) reset-tb $(GLS_WORK)/netlists/$(1).json $(1) dv/gls/controls.txt \
	  $(3)/tb.sv $(GLS_RESET_CYCLES) > $(3)/build.log 2>&1 \
	&& $(IVERILOG) -g2012 -I dv/gls -o $(3)/sim -s sfl_gls_reset_$(patsubst sfl_%,%,$(1))_tb $(3)/tb.sv $(2) \
	  $(ASAP7_MODELS) $(GLS_X_MACROS) >> $(3)/build.log 2>&1 \
	&& timeout $(GLS_TIMEOUT) $(VVP) -n $(3)/sim > $(3)/run.log 2>&1

gls-reset: gls-netlists
	@command -v $(IVERILOG) >/dev/null || { echo "ERROR: $(IVERILOG) not found on PATH"; exit 1; }
	@pass=0; fail=0; \
	$(foreach unit,$(GLS_UNIT_LIST), \
	  rm -rf $(GLS_RESET)/$(unit); mkdir -p $(GLS_RESET)/$(unit); \
	  if $(call gls_reset_run,$(unit),$(GLS_WORK)/netlists/$(unit).v,$(GLS_RESET)/$(unit)) \
	    && grep -q '^PASS gls_reset_$(unit)$$' $(GLS_RESET)/$(unit)/run.log; then \
	    grep '^gls reset' $(GLS_RESET)/$(unit)/run.log; echo "PASS gls/reset/$(unit)"; pass=$$((pass + 1)); \
	  else \
	    grep -h '^\(ERROR\|gls reset\)' $(GLS_RESET)/$(unit)/*.log 2>/dev/null | head -20; \
	    echo "FAIL gls/reset/$(unit) (logs in $(GLS_RESET)/$(unit))"; fail=$$((fail + 1)); \
	  fi;) \
	echo "gls reset: $$pass units passed, $$fail failed"; test $$fail -eq 0

# RESET PROBES
# The reset testbench must fail on that field, on a netlist with the reset of
# the flop behind <unit>:<field> tied off
GLS_PROBES ?= sfl_err_rec:slice_irq sfl_ingress:slice_req_credit sfl_axi_master:axi_arvalid \
	sfl_stash_rsp:slice_rsp_valid sfl_regs:apb_pready sfl_victim_sel:victim_pipe_result_p3.found \
	sfl_partition_ctrl:part_regs_occupancy
gls_probe_unit = $(word 1,$(subst :, ,$(1)))
gls_probe_field = $(word 2,$(subst :, ,$(1)))

gls-reset-probe:
	@$(MAKE) --no-print-directory gls-netlists \
	  GLS_UNITS="$(sort $(foreach probe,$(GLS_PROBES),$(call gls_probe_unit,$(probe))))"
	@pass=0; fail=0; \
	$(foreach probe,$(GLS_PROBES), \
	  unit=$(call gls_probe_unit,$(probe)); dir=$(GLS_RESET)/probe/$(subst :,_,$(probe)); \
	  rm -rf $$dir; mkdir -p $$dir; \
	  $(GLS_PREP) unreset $(GLS_WORK)/netlists/$$unit.json $$unit $(GLS_WORK)/netlists/$$unit.v \
	    $$dir/netlist.v $(call gls_probe_field,$(probe)) || exit 1; \
	  $(call gls_reset_run,$(call gls_probe_unit,$(probe)),$$dir/netlist.v,$$dir); \
	  if grep -q '^FAIL gls_reset_'$$unit $$dir/run.log \
	      && grep -q -F ': $(call gls_probe_field,$(probe)) is ' $$dir/run.log; then \
	    grep -m 1 -F ': $(call gls_probe_field,$(probe)) is ' $$dir/run.log; \
	    echo "PASS gls/reset-probe/$(probe) (the check failed on that field)"; \
	    pass=$$((pass + 1)); \
	  else \
	    echo "FAIL gls/reset-probe/$(probe): the check passed or did not run (logs in $$dir)"; \
	    fail=$$((fail + 1)); \
	  fi;) \
	echo "gls reset probes: $$pass caught, $$fail missed"; test $$fail -eq 0 -a $$pass -gt 0

# RESET OF THE WHOLE SLICE FROM X
GLS_SLICE_WIRING = rtl/sfl_pkg.sv rtl/common/sfl_rst_sync.sv rtl/sfl_slice.sv

gls-reset-slice:
	@$(MAKE) --no-print-directory gls-netlists GLS_UNITS=all
	@command -v $(IVERILOG) >/dev/null || { echo "ERROR: $(IVERILOG) not found on PATH"; exit 1; }
	@rm -rf $(GLS_RESET)/sfl_slice
	@mkdir -p $(GLS_RESET)/sfl_slice
	@echo "gls reset sfl_slice: $(words $(SYN_UNITS)) unit netlists, log in $(GLS_RESET)/sfl_slice"
	@if $(IVERILOG) -g2012 -DSFL_SET_BITS=$(GLS_SET_BITS) -o $(GLS_RESET)/sfl_slice/sim \
	    -s sfl_gls_reset_tb dv/gls/sfl_gls_reset_tb.sv $(GLS_SLICE_WIRING) \
	    $(addprefix $(GLS_WORK)/netlists/,$(addsuffix .v,$(SYN_UNITS))) $(ASAP7_MODELS) $(GLS_X_MACROS) \
	    > $(GLS_RESET)/sfl_slice/build.log 2>&1 \
	  && timeout $(GLS_TIMEOUT) $(VVP) -n $(GLS_RESET)/sfl_slice/sim > $(GLS_RESET)/sfl_slice/run.log 2>&1 \
	  && grep -q '^PASS gls_reset$$' $(GLS_RESET)/sfl_slice/run.log; then \
	  grep '^gls reset:' $(GLS_RESET)/sfl_slice/run.log; echo "PASS gls/reset/sfl_slice"; \
	else \
	  grep -h '^\(ERROR\|gls reset:\)' $(GLS_RESET)/sfl_slice/run.log 2>/dev/null | head -20; \
	  echo "FAIL gls/reset/sfl_slice (logs in $(GLS_RESET)/sfl_slice)"; exit 1; \
	fi

# DIRECTED TRAFFIC THROUGH THE WHOLE SLICE
# The same testbench runs on the RTL in Verilator, with the bound checkers,
# and on the unit netlists in Icarus, which cannot parse the RTL
GLS_TRAFFIC = $(GLS_WORK)/traffic
GLS_TRAFFIC_TB = dv/gls/sfl_gls_traffic_tb.sv
GLS_TRAFFIC_TIMEOUT ?= 10800

gls-traffic-rtl:
	@rm -rf $(GLS_TRAFFIC)/rtl
	@mkdir -p $(GLS_TRAFFIC)/rtl
	@echo "gls traffic on the RTL ($(GLS_SET_BITS) set-index bits), log in $(GLS_TRAFFIC)/rtl"
	@if $(VERILATOR) $(VERILATOR_SIM_FLAGS) --timescale 1ns/1ps +define+SFL_SET_BITS=$(GLS_SET_BITS) \
	    -f rtl/sfl_slice.f -f rtl/chk/sfl_slice_chk.f $(GLS_TRAFFIC_TB) --top-module sfl_gls_traffic_tb \
	    --Mdir $(GLS_TRAFFIC)/rtl -o sim > $(GLS_TRAFFIC)/rtl/build.log 2>&1 \
	  && timeout $(GLS_TIMEOUT) $(GLS_TRAFFIC)/rtl/sim $(SIM_PLUSARGS) > $(GLS_TRAFFIC)/rtl/run.log 2>&1 \
	  && grep -q '^PASS gls_traffic$$' $(GLS_TRAFFIC)/rtl/run.log; then \
	  grep '^gls traffic:' $(GLS_TRAFFIC)/rtl/run.log; echo "PASS gls/traffic/rtl"; \
	else \
	  grep -h '^\(ERROR\|%Error\|gls traffic:\)' $(GLS_TRAFFIC)/rtl/*.log 2>/dev/null | head -20; \
	  echo "FAIL gls/traffic/rtl (logs in $(GLS_TRAFFIC)/rtl)"; exit 1; \
	fi

gls-traffic-slice:
	@$(MAKE) --no-print-directory gls-netlists GLS_UNITS=all
	@command -v $(IVERILOG) >/dev/null || { echo "ERROR: $(IVERILOG) not found on PATH"; exit 1; }
	@rm -rf $(GLS_TRAFFIC)/sfl_slice
	@mkdir -p $(GLS_TRAFFIC)/sfl_slice
	@echo "gls traffic sfl_slice: $(words $(SYN_UNITS)) unit netlists, log in $(GLS_TRAFFIC)/sfl_slice"
	@if $(IVERILOG) -g2012 -DSFL_SET_BITS=$(GLS_SET_BITS) -o $(GLS_TRAFFIC)/sfl_slice/sim \
	    -s sfl_gls_traffic_tb $(GLS_TRAFFIC_TB) $(GLS_SLICE_WIRING) \
	    $(addprefix $(GLS_WORK)/netlists/,$(addsuffix .v,$(SYN_UNITS))) $(ASAP7_MODELS) $(GLS_X_MACROS) \
	    > $(GLS_TRAFFIC)/sfl_slice/build.log 2>&1 \
	  && timeout $(GLS_TRAFFIC_TIMEOUT) $(VVP) -n $(GLS_TRAFFIC)/sfl_slice/sim > $(GLS_TRAFFIC)/sfl_slice/run.log 2>&1 \
	  && grep -q '^PASS gls_traffic$$' $(GLS_TRAFFIC)/sfl_slice/run.log; then \
	  grep '^gls traffic:' $(GLS_TRAFFIC)/sfl_slice/run.log; echo "PASS gls/traffic/sfl_slice"; \
	else \
	  grep -h '^\(ERROR\|gls traffic:\)' $(GLS_TRAFFIC)/sfl_slice/run.log 2>/dev/null | head -20; \
	  echo "FAIL gls/traffic/sfl_slice (logs in $(GLS_TRAFFIC)/sfl_slice)"; exit 1; \
	fi

# TOP-LEVEL CASES ON UNIT NETLISTS
# USERFATAL is made an error, because the harness builds with -Wno-fatal and
# a netlist stops on a parameter other than its synthesized value
GLS_TOP_NAME ?= top
GLS_TOP = $(GLS_WORK)/$(GLS_TOP_NAME)

gls-top: gls-netlists
	@test -n "$(GLS_CASES)" || { echo "ERROR: GLS_CASES is empty"; exit 1; }
	@mkdir -p $(GLS_TOP)
	@$(GLS_PREP) top-list rtl/sfl_slice.f "$(foreach unit,$(GLS_UNIT_LIST),$(call gls_unit_file,$(unit)))" \
	  $(GLS_TOP)/slice.f +define+SFL_SET_BITS=$(GLS_SET_BITS) $(GLS_NETLISTS) $(GLS_VERILATOR_MODELS) \
	  $(abspath $(wildcard dv/macros/*.sv))
	@$(GLS_PREP) checkers rtl/chk/sfl_slice_chk.f "$(GLS_UNIT_LIST)" $(GLS_TOP)/checkers.f
	@rm -f $(addprefix $(GLS_TOP)/results/,$(addsuffix .result,$(GLS_CASES)))
	@echo "gls top: $(words $(GLS_UNIT_LIST)) unit netlists ($(GLS_UNIT_LIST)), cases $(GLS_CASES)"
	@$(MAKE) --no-print-directory -f dv/top/top.mk BUILD=$(GLS_TOP) RESULTS=$(GLS_TOP)/results \
	  TOP_LIST=$(GLS_TOP)/slice.f TOP_CHECKERS=$(GLS_TOP)/checkers.f \
	  TOP_EXTRA_FLAGS="-Werror-USERFATAL $(GLS_HIERARCHY) -MAKEFLAGS OPT_FAST=$(GLS_OPT) -MAKEFLAGS OPT_SLOW=$(GLS_OPT)" \
	  TOP_TIMEOUT=$(GLS_TIMEOUT) SEED=$(SEED) JOBS=$(JOBS) VERILATOR=$(VERILATOR) \
	  $(addprefix $(GLS_TOP)/results/,$(addsuffix .result,$(GLS_CASES)))
	@for name in $(GLS_CASES); do \
	  grep -h "^$$name:\|^final clean\|^occupancy" $(GLS_TOP)/$$name.log 2>/dev/null; \
	done; true
	@pass=0; fail=0; for name in $(GLS_CASES); do \
	  if [ "$$(cat $(GLS_TOP)/results/$$name.result)" = PASS ]; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); fi; \
	done; \
	echo "gls top: $$pass passed, $$fail failed"; test $$fail -eq 0

# UNIT TEST ON A UNIT NETLIST
GLS_UNIT ?= victim_sel
GLS_UNIT_TOP = sfl_$(GLS_UNIT)
GLS_UNIT_NETLIST = $(GLS_WORK)/netlists/$(GLS_UNIT_TOP).v
GLS_UNIT_TB = $(filter dv/unit/%.sv,$(shell cat dv/unit/$(GLS_UNIT)/tb_$(GLS_UNIT_TOP).f 2>/dev/null))

gls-unit:
	@test -n "$(GLS_UNIT_TB)" || { echo "ERROR: no unit test in dv/unit/$(GLS_UNIT)"; exit 1; }
	@$(MAKE) --no-print-directory gls-netlists GLS_UNITS=$(GLS_UNIT_TOP)
	@rm -rf $(GLS_WORK)/unit/$(GLS_UNIT)
	@mkdir -p $(GLS_WORK)/unit/$(GLS_UNIT)
	@echo "gls unit $(GLS_UNIT) on $$(cat $(GLS_WORK)/netlists/$(GLS_UNIT_TOP).source)"
	@if $(VERILATOR) $(VERILATOR_SIM_FLAGS) +define+SFL_SET_BITS=$(GLS_SET_BITS) rtl/sfl_pkg.sv \
	    $(GLS_UNIT_NETLIST) $(ASAP7_MODELS) $(GLS_UNIT_TB) --top-module tb_$(GLS_UNIT_TOP) \
	    --Mdir $(GLS_WORK)/unit/$(GLS_UNIT) -o sim > $(GLS_WORK)/unit/$(GLS_UNIT)/build.log 2>&1 \
	  && timeout $(GLS_TIMEOUT) $(GLS_WORK)/unit/$(GLS_UNIT)/sim $(SIM_PLUSARGS) \
	    > $(GLS_WORK)/unit/$(GLS_UNIT)/run.log 2>&1 \
	  && dv/sim_passed.sh $(GLS_WORK)/unit/$(GLS_UNIT)/run.log tb_$(GLS_UNIT_TOP); then \
	  grep '^PASS' $(GLS_WORK)/unit/$(GLS_UNIT)/run.log; echo "PASS gls/unit/$(GLS_UNIT)"; \
	else \
	  echo "FAIL gls/unit/$(GLS_UNIT) (logs in $(GLS_WORK)/unit/$(GLS_UNIT))"; exit 1; \
	fi
