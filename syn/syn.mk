# SYNTHESIS AND LAYOUT
SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SYN_BUILD = $(abspath $(BUILD))/syn
SYN_REPORTS = $(SYN_BUILD)/reports
YOSYS ?= yosys
OPENROAD ?= openroad

# Units of the slice, each synthesized and timed as its own top
SYN_UNITS ?= sfl_ingress sfl_tag_pipe sfl_victim_sel sfl_partition_ctrl sfl_data_array \
	sfl_mshr sfl_wbb sfl_axi_master sfl_predictor sfl_sampler sfl_maint sfl_stash_rsp \
	sfl_regs sfl_err_rec
SYN_UNIT_JOBS ?= 4

# Layout size, and one top to lay out alone. Only PNR_TOP on the command line
# names that top, so a variable left in the environment cannot narrow plain
# make pnr to one layout.
PNR_TOP =
PNR_SET_BITS ?= 8

# config folder, work folder, top, set-index bits
syn_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(1)/config.mk \
	WORK_HOME=$(2) SFL_TOP=$(3) SFL_SET_BITS=$(4)

.PHONY: synth synth-units pnr pnr-top pnr-retime pnr-units pnr-table pnr-budgets pnr-part-budgets syn-tools

comma := ,

# work folder, top, report folder: OpenROAD on the synthesized netlist with
# the flow's libraries, LEFs and cells not to use, before a script
syn_sta = SFL_TOP=$(2) SFL_REPORTS=$(3) SFL_NETLIST=$(1)/results/asap7/$(2)/base/1_2_yosys.v \
	SFL_LIBS="$$(sed -n 's/^WC_LIB_FILES: //p' $(1)/flow_vars.txt)" \
	SFL_LEFS="$$(sed -n 's/^\(TECH_LEF\|SC_LEF\|ADDITIONAL_LEFS\): //p' $(1)/flow_vars.txt | tr '\n' ' ')" \
	SFL_DONT_USE="$$(sed -n 's/^DONT_USE_CELLS: //p' $(1)/flow_vars.txt)" \
	$(OPENROAD) -no_splash -exit

# FLOW_HOME names the OpenROAD flow scripts
syn-tools:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" \
	  || { echo "ERROR: FLOW_HOME does not name the OpenROAD flow scripts"; exit 1; }
	@for tool in $(YOSYS) $(OPENROAD); do \
	  command -v $$tool >/dev/null || { echo "ERROR: $$tool not found on PATH"; exit 1; }; \
	done

# ONE TOP
# Synthesis through the flow, then OpenSTA in OpenROAD at the slow corner
# once high-fanout nets are buffered. The status file reads PASS, or FAIL
# with the reason, and every report is written before timing is judged.
# The check_setup report passes only as the one line that sta_report.tcl
# writes for a clean design, so any warning, or an empty or missing report,
# fails the top.
syn_setup_clean = test "$$(cat $(1) 2>/dev/null)" = "check_setup: clean"

define syn_top_recipe
	@rm -rf $(SYN_REPORTS)/$(1) $(SYN_BUILD)/$(1)/status
	@mkdir -p $(SYN_BUILD)/$(1) $(SYN_REPORTS)/$(1)
	@echo "synth $(1) ($(2) set-index bits)"
	@if ! $(call syn_flow,$(SYN_DIR),$(SYN_BUILD)/$(1),$(1),$(2)) synth \
	    > $(SYN_BUILD)/$(1)/synth.log 2>&1; then \
	  echo "FAIL synthesis" > $(SYN_BUILD)/$(1)/status; \
	elif ! $(call syn_flow,$(SYN_DIR),$(SYN_BUILD)/$(1),$(1),$(2)) print-WC_LIB_FILES print-TECH_LEF \
	    print-SC_LEF print-ADDITIONAL_LEFS print-DONT_USE_CELLS > $(SYN_BUILD)/$(1)/flow_vars.txt 2>&1; then \
	  echo "FAIL flow variables" > $(SYN_BUILD)/$(1)/status; \
	else \
	  SFL_SDC=$(SYN_DIR)/constraint.sdc $(call syn_sta,$(SYN_BUILD)/$(1),$(1),$(SYN_REPORTS)/$(1)) \
	    $(SYN_DIR)/sta_report.tcl > $(SYN_BUILD)/$(1)/sta.log 2>&1; \
	  cp $(SYN_BUILD)/$(1)/reports/asap7/$(1)/base/synth_stat.txt $(SYN_REPORTS)/$(1)/ 2>/dev/null; \
	  if ! grep -q '^sta $(1):' $(SYN_BUILD)/$(1)/sta.log \
	      || ! test -s $(SYN_REPORTS)/$(1)/summary.txt -a -s $(SYN_REPORTS)/$(1)/paths.txt \
	      -a -s $(SYN_REPORTS)/$(1)/worst_paths.txt -a -s $(SYN_REPORTS)/$(1)/synth_stat.txt; then \
	    echo "FAIL timing reports" > $(SYN_BUILD)/$(1)/status; \
	  elif ! $(call syn_setup_clean,$(SYN_REPORTS)/$(1)/check_setup.txt); then \
	    echo "FAIL constraint checks" > $(SYN_BUILD)/$(1)/status; \
	    cat $(SYN_REPORTS)/$(1)/check_setup.txt 2>/dev/null | head -n 20; \
	  elif awk '/^worst setup slack/ { exit !($$NF < 0) }' $(SYN_REPORTS)/$(1)/summary.txt; then \
	    echo "FAIL negative setup slack" > $(SYN_BUILD)/$(1)/status; \
	  else \
	    echo "PASS" > $(SYN_BUILD)/$(1)/status; \
	  fi; \
	  grep '^sta $(1):' $(SYN_BUILD)/$(1)/sta.log || true; \
	fi
	@echo "$$(cat $(SYN_BUILD)/$(1)/status) synth/$(1) (logs in $(SYN_BUILD)/$(1), reports in $(SYN_REPORTS)/$(1))"
endef

# FULL SLICE
synth: syn-tools
	$(call syn_top_recipe,sfl_slice,11)
	@test "$$(cat $(SYN_BUILD)/sfl_slice/status)" = PASS

# UNITS
syn-unit-%: syn-tools
	$(call syn_top_recipe,$*,11)

synth-units: syn-tools
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j$(SYN_UNIT_JOBS) $(addprefix syn-unit-,$(SYN_UNITS))
	@mkdir -p $(SYN_REPORTS)
	@{ printf '%-20s %-34s %9s %9s %7s %8s %7s  %s\n' unit status wns reg2reg failing cells macros \
	    "worst path (depth) start -> end"; \
	  for unit in $(SYN_UNITS); do \
	    summary=$(SYN_REPORTS)/$$unit/summary.txt; \
	    value() { awk -v key="$$1" 'index($$0, key) == 1 { print $$NF }' $$summary 2>/dev/null; }; \
	    path=$$(awk 'NR == 2 { printf "(%s) %s -> %s", $$2, $$4, $$5 }' \
	      $(SYN_REPORTS)/$$unit/paths.txt 2>/dev/null); \
	    printf '%-20s %-34s %9s %9s %7s %8s %7s  %s\n' $$unit \
	      "$$(cat $(SYN_BUILD)/$$unit/status 2>/dev/null || echo 'FAIL not run')" \
	      "$$(value 'worst setup slack')" "$$(value 'worst reg2reg')" \
	      "$$(value 'failing endpoints')" "$$(value 'standard cells')" "$$(value 'macros')" "$$path"; \
	  done; } > $(SYN_REPORTS)/units.txt
	@cat $(SYN_REPORTS)/units.txt
	@! grep -q FAIL $(SYN_REPORTS)/units.txt

# LAYOUT
# The stock flow to detailed route, then extraction and both corners in
# OpenROAD. Each top runs from an empty work folder on its own snapshot of
# rtl/ and syn/, so the tree can change while it runs, and logs only to its
# pnr.log, so it can be started in the background. Work and report folders
# are per top, so several tops can run side by side.
PNR_WORK = $(SYN_BUILD)/pnr/$(PNR_TOP)

# The work folder of an empty or listed PNR_TOP would be the folder of every
# layout, so the recipe stops before it removes anything
pnr_one_top = $(if $(filter 1,$(words $(PNR_TOP))),,$(error PNR_TOP must name exactly one top))

pnr-top: syn-tools
	$(pnr_one_top)
	@rm -rf $(PNR_WORK) $(SYN_REPORTS)/pnr/$(PNR_TOP)
	@mkdir -p $(PNR_WORK)/src $(SYN_REPORTS)/pnr/$(PNR_TOP)
	@cp -rp rtl $(SYN_DIR) $(PNR_WORK)/src/
	@{ git rev-parse --short HEAD && { test -z "$$(git status --porcelain -- rtl syn)" || echo modified; }; } \
	  > $(SYN_REPORTS)/pnr/$(PNR_TOP)/commit.txt 2>/dev/null || echo unknown > $(SYN_REPORTS)/pnr/$(PNR_TOP)/commit.txt
	@echo "pnr $(PNR_TOP) ($(PNR_SET_BITS) set-index bits), log in $(PNR_WORK)/pnr.log"
	@$(call syn_flow,$(PNR_WORK)/src/syn,$(PNR_WORK),$(PNR_TOP),$(PNR_SET_BITS)) route SFL_BUDGET_CHECK=strict \
	  > $(PNR_WORK)/pnr.log 2>&1 \
	  || { echo "FAIL pnr $(PNR_TOP): flow stopped, see $(PNR_WORK)/pnr.log"; exit 1; }
	@$(call syn_flow,$(PNR_WORK)/src/syn,$(PNR_WORK),$(PNR_TOP),$(PNR_SET_BITS)) run \
	  RUN_SCRIPT=$(PNR_WORK)/src/syn/pnr_check.tcl RUN_LOG_NAME_STEM=5_4_check \
	  SFL_REPORTS=$(SYN_REPORTS)/pnr/$(PNR_TOP) >> $(PNR_WORK)/pnr.log 2>&1 \
	  || { echo "FAIL pnr $(PNR_TOP): sign-off check stopped, see $(PNR_WORK)/pnr.log"; exit 1; }
	@cat $(SYN_REPORTS)/pnr/$(PNR_TOP)/summary.txt
	@grep -q '^result *PASS' $(SYN_REPORTS)/pnr/$(PNR_TOP)/summary.txt

# WHOLE SLICE
# Plain make pnr lays out every unit under 40,000 cells whole and each of the
# four larger units as its parts, so each gate of a unit is in one layout.
# The sub-makes are not marked recursive, so make -n pnr prints the plan and
# runs nothing. The layout table and the gate-level checks run whatever the
# layouts gave, and the target fails when any of them fails.
PNR_SLICE_TOPS = $(foreach unit,$(SYN_UNITS),$(or $(SFL_PARTS_$(unit)),$(unit)))
PNR_SLICE_CHECKS = gls-reset-slice gls-traffic-slice
pnr_make = $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST))

ifeq ($(strip $(PNR_TOP)),)
pnr: syn-tools
	@echo "pnr: $(words $(PNR_SLICE_TOPS)) tops at $(PNR_SET_BITS) set-index bits, one after another:"
	@echo "  $(PNR_SLICE_TOPS)"
	@echo "pnr: then make pnr-table on these tops, and make $(PNR_SLICE_CHECKS)"
	@echo "pnr: each layout takes from minutes to about two hours, and those over 30,000 cells need up to 20 GB"
	@failed=; checks=; \
	for top in $(PNR_SLICE_TOPS); do \
	  $(pnr_make) pnr-top PNR_TOP=$$top || failed="$$failed $$top"; \
	done; \
	$(pnr_make) pnr-table PNR_REPORTS=$(SYN_REPORTS)/pnr PNR_TABLE_TOPS="$(PNR_SLICE_TOPS)" \
	  && table=PASS || table=FAIL; \
	for check in $(PNR_SLICE_CHECKS); do \
	  if $(pnr_make) $$check; then checks="$$checks PASS:$$check"; else checks="$$checks FAIL:$$check"; fi; \
	done; \
	echo "pnr: $$(( $(words $(PNR_SLICE_TOPS)) - $$(echo $$failed | wc -w) )) of $(words $(PNR_SLICE_TOPS)) layouts pass$${failed:+, failed:$$failed}"; \
	echo "pnr: layout table $$table"; \
	for check in $$checks; do echo "pnr: $${check#*:} $${check%%:*}"; done; \
	if [ -z "$$failed" ] && [ $$table = PASS ] && ! echo "$$checks" | grep -q FAIL; then \
	  echo "PASS pnr"; \
	else \
	  echo "FAIL pnr"; exit 1; \
	fi
else
pnr: pnr-top
endif

# RE-TIMING
# The sign-off check of a routed layout again, under the present
# constraint.sdc, for budgets regenerated after the layout. The present tree
# must synthesize the top to the same netlist as the layout's snapshot did
# (source paths aside), so a change elsewhere in rtl/ or the package does not
# stop it, and a change that reaches the top does. Its reports go beside the
# layout's own.
PNR_RESULTS = $(PNR_WORK)/results/asap7/$(PNR_TOP)/base
PNR_RETIME_REPORTS = $(SYN_REPORTS)/pnr/$(PNR_TOP).retime

pnr-retime: syn-tools
	$(pnr_one_top)
	@test -f $(PNR_RESULTS)/5_route.odb || { echo "ERROR: $(PNR_TOP) has no routed layout in $(PNR_WORK)"; exit 1; }
	@rm -rf $(PNR_RETIME_REPORTS) $(PNR_WORK)/retime_syn
	@$(call syn_flow,$(SYN_DIR),$(PNR_WORK)/retime_syn,$(PNR_TOP),$(PNR_SET_BITS)) synth \
	  > $(PNR_WORK)/retime_syn.log 2>&1 || { echo "FAIL pnr-retime $(PNR_TOP): synthesis stopped"; exit 1; }
	@for netlist in $(PNR_RESULTS)/1_2_yosys.v $(PNR_WORK)/retime_syn/results/asap7/$(PNR_TOP)/base/1_2_yosys.v; do \
	  sed -e 's/(\* src = "[^"]*" \*)//' $$netlist > $$netlist.nosrc || exit 1; \
	done
	@cmp -s $(PNR_RESULTS)/1_2_yosys.v.nosrc $(PNR_WORK)/retime_syn/results/asap7/$(PNR_TOP)/base/1_2_yosys.v.nosrc \
	  || { echo "ERROR: the present RTL of $(PNR_TOP) synthesizes to another netlist than its layout's"; exit 1; }
	@mkdir -p $(PNR_RETIME_REPORTS)
	@cp $(SYN_DIR)/constraint.sdc $(PNR_RESULTS)/5_retime.sdc
	@{ git rev-parse --short HEAD && { test -z "$$(git status --porcelain -- rtl syn)" || echo modified; }; } \
	  > $(PNR_RETIME_REPORTS)/commit.txt 2>/dev/null || echo unknown > $(PNR_RETIME_REPORTS)/commit.txt
	@$(call syn_flow,$(PNR_WORK)/src/syn,$(PNR_WORK),$(PNR_TOP),$(PNR_SET_BITS)) run \
	  RUN_SCRIPT=$(SYN_DIR)/pnr_check.tcl RUN_LOG_NAME_STEM=5_5_retime SFL_CHECK_SDC=5_retime.sdc \
	  SFL_BUDGET_CHECK=strict SFL_REPORTS=$(PNR_RETIME_REPORTS) > $(PNR_WORK)/retime.log 2>&1 \
	  || { echo "FAIL pnr-retime $(PNR_TOP): check stopped, see $(PNR_WORK)/retime.log"; exit 1; }
	@cat $(PNR_RETIME_REPORTS)/summary.txt
	@grep -q '^result *PASS' $(PNR_RETIME_REPORTS)/summary.txt

# UNIT BY UNIT
# One layout after another, each to its end whether or not it passes.
PNR_UNITS ?= $(SYN_UNITS)

pnr-units: syn-tools
	@for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) pnr-top PNR_TOP=$$unit || true; \
	done
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) pnr-table PNR_TABLE_TOPS="$(PNR_UNITS)"

# PORT BUDGETS
# Every unit is synthesized at the layout size and its port timing taken with
# zero port delays. port_budget.py splits the period across each boundary of
# the slice from those figures and rewrites the generated block of
# constraint.sdc, which is committed. A bit keeps its present budgets while its
# units still fit them (PORT_BUDGET_FLAGS=--fresh splits every bit again).
BUDGET_WORK = $(SYN_BUILD)/budget
BUDGET_ROUTE ?= 100
PORT_BUDGET_FLAGS ?=

pnr-budgets: syn-tools
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j$(SYN_UNIT_JOBS) \
	  $(addprefix budget-unit-,$(SYN_UNITS))
	@$(PYTHON) $(SYN_DIR)/port_budget.py $(BUDGET_WORK) $(SYN_DIR)/../rtl/sfl_slice.sv \
	  $(SYN_DIR)/../rtl/sfl_pkg.sv $(SYN_DIR)/constraint.sdc --route $(BUDGET_ROUTE) --table $(BUDGET_WORK)/boundaries.txt \
	  $(PORT_BUDGET_FLAGS)

# PARTS OF LARGE UNITS
# A unit too large for one layout is laid out as parts, each one of its own
# module instances and a top of its own (make pnr PNR_TOP=<part>). Each part
# is synthesized for its port timing, and port_budget.py --parent splits the
# period across the boundaries between parts and gives the other part ports
# the unit's budgets, in a block of constraint.sdc per unit.
SFL_PARTS_sfl_mshr = sfl_mshr_table sfl_fill_engine sfl_mshr_targets sfl_mshr_read_queue
SFL_PARTS_sfl_ingress = sfl_req_table sfl_req_store sfl_ingress_issue sfl_maint_lock sfl_wdb sfl_ingress_mesh
SFL_PARTS_sfl_data_array = sfl_data_way_group sfl_data_access sfl_data_read sfl_data_write
SFL_PARTS_sfl_axi_master = sfl_axi_reader sfl_axi_writer
PNR_PARENT ?= sfl_mshr
PNR_PARTS ?= $(SFL_PARTS_$(PNR_PARENT))

pnr-part-budgets: syn-tools
	@test -n "$(PNR_PARTS)" || { echo "ERROR: no parts named for $(PNR_PARENT)"; exit 1; }
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j$(SYN_UNIT_JOBS) \
	  $(addprefix budget-unit-,$(PNR_PARTS))
	@$(PYTHON) $(SYN_DIR)/port_budget.py $(BUDGET_WORK) $(wildcard $(SYN_DIR)/../rtl/*/$(PNR_PARENT).sv) \
	  $(SYN_DIR)/../rtl/sfl_pkg.sv $(SYN_DIR)/constraint.sdc --parent $(PNR_PARENT) \
	  --parts $(subst $(eval) ,$(comma),$(strip $(PNR_PARTS))) --route $(BUDGET_ROUTE) \
	  --table $(BUDGET_WORK)/$(PNR_PARENT)_parts.txt $(PORT_BUDGET_FLAGS)

budget-unit-%: syn-tools
	@rm -rf $(BUDGET_WORK)/$*/ports.tsv
	@mkdir -p $(BUDGET_WORK)/$*
	@echo "port timing $* ($(PNR_SET_BITS) set-index bits)"
	@$(call syn_flow,$(SYN_DIR),$(BUDGET_WORK)/$*,$*,$(PNR_SET_BITS)) synth \
	  > $(BUDGET_WORK)/$*/synth.log 2>&1 || { echo "FAIL synthesis of $*"; exit 1; }
	@$(call syn_flow,$(SYN_DIR),$(BUDGET_WORK)/$*,$*,$(PNR_SET_BITS)) print-WC_LIB_FILES print-TECH_LEF \
	  print-SC_LEF print-ADDITIONAL_LEFS print-DONT_USE_CELLS > $(BUDGET_WORK)/$*/flow_vars.txt 2>&1
	@$(call syn_sta,$(BUDGET_WORK)/$*,$*,$(BUDGET_WORK)/$*) \
	    $(SYN_DIR)/port_timing.tcl > $(BUDGET_WORK)/$*/ports.log 2>&1 \
	  && test -s $(BUDGET_WORK)/$*/ports.tsv || { echo "FAIL port timing of $*"; exit 1; }

# LAYOUT TABLE
# One row per attempt from its sign-off summary, read from PNR_REPORTS (the
# report folders of make pnr unless given). A unit that has not been laid out
# is a FAIL row. A part gets rows once it has been laid out.
PNR_REPORTS ?= $(SYN_REPORTS)/pnr
PNR_OTHER_TOPS = $(foreach unit,$(SYN_UNITS),$(SFL_PARTS_$(unit)))
PNR_TABLE_TOPS ?= $(SYN_UNITS) \
	$(foreach top,$(PNR_OTHER_TOPS),$(if $(wildcard $(PNR_REPORTS)/$(top) $(PNR_REPORTS)/$(top).attempt*),$(top)))

pnr-table:
	@mkdir -p $(SYN_REPORTS)/pnr
	@$(PYTHON) $(SYN_DIR)/pnr_table.py $(PNR_REPORTS) $(PNR_TABLE_TOPS) \
	  > $(SYN_REPORTS)/pnr/table.txt; \
	  status=$$?; cat $(SYN_REPORTS)/pnr/table.txt; exit $$status
