# GATE-LEVEL SIMULATION
# The 256-set slice is synthesized by the OpenROAD flow from syn/config.mk and
# simulated with the ASAP7 cell models and the macro models. GLS_NETLIST can
# name a netlist the flow has already written at the same size.
GLS_SET_BITS ?= 8
GLS_CASE ?= reads
GLS_TIMEOUT ?= 3600
GLS_WORK = $(abspath $(BUILD))/gls
GLS_NETLIST ?= $(GLS_WORK)/syn/results/asap7/sfl_slice/base/1_2_yosys.v
IVERILOG ?= iverilog
VVP ?= vvp

ASAP7_MODEL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_MODELS = $(sort $(wildcard $(ASAP7_MODEL_DIR)/*RVT*.v)) $(ASAP7_MODEL_DIR)/empty.v

.PHONY: gls gls-netlist gls-reset gls-top gls-unit

gls: gls-reset gls-top

gls-netlist: syn-tools
	@if [ -f $(GLS_NETLIST) ]; then \
	  echo "gls netlist $(GLS_NETLIST)"; \
	else \
	  mkdir -p $(GLS_WORK)/syn; \
	  echo "synth sfl_slice ($(GLS_SET_BITS) set-index bits), log in $(GLS_WORK)/syn/synth.log"; \
	  $(call syn_flow,$(SYN_DIR),$(GLS_WORK)/syn,sfl_slice,$(GLS_SET_BITS)) synth \
	    > $(GLS_WORK)/syn/synth.log 2>&1 \
	    && test -f $(GLS_NETLIST) \
	    || { echo "FAIL gls netlist (log in $(GLS_WORK)/syn/synth.log)"; exit 1; }; \
	fi
	@test -d $(ASAP7_MODEL_DIR) || { echo "ERROR: no ASAP7 cell models in $(ASAP7_MODEL_DIR)"; exit 1; }

# RESET FROM X
# Icarus starts every net and every macro word at X. The macro models of
# dv/gls/macros differ from dv/macros only in leaving out the random start.
gls-reset: gls-netlist
	@command -v $(IVERILOG) >/dev/null || { echo "ERROR: $(IVERILOG) not found on PATH"; exit 1; }
	@rm -rf $(GLS_WORK)/reset
	@mkdir -p $(GLS_WORK)/reset
	@if $(IVERILOG) -g2012 -o $(GLS_WORK)/reset/sim -s sfl_gls_reset_tb dv/gls/sfl_gls_reset_tb.sv \
	    $(GLS_NETLIST) $(ASAP7_MODELS) $(wildcard dv/gls/macros/*.sv) > $(GLS_WORK)/reset/build.log 2>&1 \
	  && timeout $(GLS_TIMEOUT) $(VVP) -n $(GLS_WORK)/reset/sim > $(GLS_WORK)/reset/run.log 2>&1 \
	  && grep -q '^PASS gls_reset$$' $(GLS_WORK)/reset/run.log; then \
	  grep '^gls reset:' $(GLS_WORK)/reset/run.log; echo "PASS gls/reset"; \
	else \
	  grep '^\(ERROR\|gls reset:\)' $(GLS_WORK)/reset/run.log 2>/dev/null | head -20; \
	  echo "FAIL gls/reset (logs in $(GLS_WORK)/reset)"; exit 1; \
	fi

# TOP-LEVEL CASE
# The top-level harness of dv/top runs one case on the netlist in place of
# the RTL, without the bound checkers, which need the RTL hierarchy.
gls-top: gls-netlist
	@mkdir -p $(GLS_WORK)/top
	@printf '%s\n' $(GLS_NETLIST) $(ASAP7_MODELS) $(abspath $(wildcard dv/macros/*.sv)) \
	  > $(GLS_WORK)/top/netlist.f
	@rm -f $(GLS_WORK)/top/results/$(GLS_CASE).result
	@$(MAKE) --no-print-directory -f dv/top/top.mk BUILD=$(GLS_WORK)/top RESULTS=$(GLS_WORK)/top/results \
	  TOP_LIST=$(GLS_WORK)/top/netlist.f TOP_CHECKERS= TOP_TIMEOUT=$(GLS_TIMEOUT) SEED=$(SEED) \
	  JOBS=$(JOBS) VERILATOR=$(VERILATOR) $(GLS_WORK)/top/results/$(GLS_CASE).result
	@grep -h "^$(GLS_CASE):" $(GLS_WORK)/top/$(GLS_CASE).log 2>/dev/null || true
	@test "$$(cat $(GLS_WORK)/top/results/$(GLS_CASE).result)" = PASS

# UNIT TEST ON A UNIT NETLIST
# The unit's own test from dv/unit, on the unit as synthesized at the layout
# size by make budget-unit-<unit>, without its bound checker.
GLS_UNIT ?= victim_sel
GLS_UNIT_TOP = sfl_$(GLS_UNIT)
GLS_UNIT_NETLIST ?= $(BUDGET_WORK)/$(GLS_UNIT_TOP)/results/asap7/$(GLS_UNIT_TOP)/base/1_2_yosys.v
GLS_UNIT_TB = $(filter dv/unit/%.sv,$(shell cat dv/unit/$(GLS_UNIT)/tb_$(GLS_UNIT_TOP).f 2>/dev/null))

gls-unit:
	@test -n "$(GLS_UNIT_TB)" || { echo "ERROR: no unit test in dv/unit/$(GLS_UNIT)"; exit 1; }
	@test -f $(GLS_UNIT_NETLIST) || $(MAKE) --no-print-directory budget-unit-$(GLS_UNIT_TOP)
	@rm -rf $(GLS_WORK)/unit/$(GLS_UNIT)
	@mkdir -p $(GLS_WORK)/unit/$(GLS_UNIT)
	@echo "gls unit $(GLS_UNIT) on $(GLS_UNIT_NETLIST)"
	@if $(VERILATOR) $(VERILATOR_SIM_FLAGS) +define+SFL_SET_BITS=$(PNR_SET_BITS) rtl/sfl_pkg.sv \
	    $(GLS_UNIT_NETLIST) $(ASAP7_MODELS) $(GLS_UNIT_TB) --top-module tb_$(GLS_UNIT_TOP) \
	    --Mdir $(GLS_WORK)/unit/$(GLS_UNIT) -o sim > $(GLS_WORK)/unit/$(GLS_UNIT)/build.log 2>&1 \
	  && timeout $(GLS_TIMEOUT) $(GLS_WORK)/unit/$(GLS_UNIT)/sim $(SIM_PLUSARGS) \
	    > $(GLS_WORK)/unit/$(GLS_UNIT)/run.log 2>&1 \
	  && grep -q '^PASS' $(GLS_WORK)/unit/$(GLS_UNIT)/run.log; then \
	  grep '^PASS' $(GLS_WORK)/unit/$(GLS_UNIT)/run.log; echo "PASS gls/unit/$(GLS_UNIT)"; \
	else \
	  echo "FAIL gls/unit/$(GLS_UNIT) (logs in $(GLS_WORK)/unit/$(GLS_UNIT))"; exit 1; \
	fi
