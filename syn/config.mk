SFL_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SFL_ROOT := $(abspath $(SFL_SYN_DIR)/..)

SFL_TOP ?= sfl_slice
SFL_SET_BITS ?= 11

# SOURCES
# The slice builds from rtl/sfl_slice.f. For a unit taken as its own top,
# every file under the unit folders is read and slang keeps what the top
# instantiates.
sfl_expand = $(if $(1),$(if $(filter -f,$(firstword $(1))),$(call sfl_read,$(word 2,$(1))) $(call sfl_expand,$(wordlist 3,$(words $(1)),$(1))),$(firstword $(1)) $(call sfl_expand,$(wordlist 2,$(words $(1)),$(1)))),)
sfl_read = $(if $(1),$(call sfl_expand,$(shell sed -e 's://.*$$::' $(SFL_ROOT)/$(1))))

SFL_UNIT_DIRS := $(filter-out chk lint,$(patsubst $(SFL_ROOT)/rtl/%/,%,$(sort $(dir $(wildcard $(SFL_ROOT)/rtl/*/*.sv)))))
SFL_UNIT_SOURCES := $(SFL_ROOT)/rtl/sfl_pkg.sv \
	$(addprefix $(SFL_ROOT)/,$(filter %.sv,$(call sfl_read,rtl/common.f))) \
	$(filter-out $(SFL_ROOT)/rtl/common/%,$(sort $(foreach dir,$(SFL_UNIT_DIRS),$(wildcard $(SFL_ROOT)/rtl/$(dir)/*.sv))))

ifeq ($(SFL_TOP),sfl_slice)
SFL_SOURCES := $(addprefix $(SFL_ROOT)/,$(filter %.sv,$(call sfl_read,rtl/sfl_slice.f)))
else
SFL_SOURCES := $(SFL_UNIT_SOURCES)
endif

# DESIGN
export DESIGN_NAME = $(SFL_TOP)
export DESIGN_NICKNAME = $(SFL_TOP)
export PLATFORM = asap7
export VERILOG_FILES = $(SFL_SOURCES)
export VERILOG_DEFINES = -D SFL_ASAP7_MACROS -D SFL_SET_BITS=$(SFL_SET_BITS)
export SDC_FILE = $(SFL_SYN_DIR)/constraint.sdc
export ABC_CLOCK_PERIOD_IN_PS = 1876

# SYNTHESIS
# read_slang takes the packages and packed structs of the RTL as
# written. With -noabc the coarse synth pass keeps its adders for the flow's
# own ABC mapping against the Liberty cells. The empty ADDER_MAP_FILE keeps
# adders out of the platform's ripple full-adder map, which is far slower than
# the parallel-prefix adders ABC builds.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# MACROS
# Every array over 4,096 bits is tiled onto these macros by the RAM wrappers.
SFL_MACROS := fakeram7_256x256 fakeram_256x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(SFL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SFL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
# The macros come with one Liberty view, used at both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
# The stash and response unit's 18 register-file macros fill 61% of a core
# drawn at 40%, and the channels between them are no wider than two halos,
# so they hold no standard-cell row. CTS puts a dummy load at a macro clock
# pin there, and detailed placement then finds no site within its reach.
# That unit's core is drawn at 25%, and so is the sampler's, whose 17 macros
# would fill 53%. The predictor's fill 63% but it passed at 40% and keeps it.
SFL_CORE_UTILIZATION_sfl_stash_rsp = 25
SFL_CORE_UTILIZATION_sfl_sampler = 25
# The write-data buffer's 10 register files and the target lists' 4 would
# fill over 90% of a core at 40% with the 4 um halos below.
SFL_CORE_UTILIZATION_sfl_wdb = 25
SFL_CORE_UTILIZATION_sfl_mshr_targets = 25
export CORE_UTILIZATION ?= $(or $(SFL_CORE_UTILIZATION_$(SFL_TOP)),40)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# MACRO HALOS
# The macro placer packs macros halo to halo, and the rows stop 2 um from
# every macro (the platform's MACRO_ROWS_HALO_X and _Y), so with a 2 um
# placement halo a channel between two macros holds no row. A macro whose
# pins face such a channel or the core edge leaves the load that CTS puts at
# its clock pin no site, as in the stash (DPL-0036). A 4 um halo leaves 4 um
# of rows in each channel.
# At 2 um all 10 register files have their pins on a channel or the core edge.
SFL_MACRO_PLACE_HALO_sfl_wdb = 4 4
# At 2 um all 4 register files have their pins on a channel or the core edge.
SFL_MACRO_PLACE_HALO_sfl_mshr_targets = 4 4
# A data array way laid out alone at 2 um had one wide RAM with its pins on
# the channel to the other, and a way group holds four such ways.
SFL_MACRO_PLACE_HALO_sfl_data_way_group = 4 4
export MACRO_PLACE_HALO = $(or $(SFL_MACRO_PLACE_HALO_$(SFL_TOP)),2 2)
export TNS_END_PERCENT = 100

# SLEW REPAIR
# The tag pipeline's reset net reaches every stage register, and after
# extraction its slews passed the 320 ps limit by up to 35% where repair had met
# it on the global-route estimate, so that unit's repairs aim 40% under it.
# The request table's reset net passed it by up to 84% (588 ps), and a net
# repaired to 50% under the limit stays below it at that ratio.
SFL_SLEW_MARGIN_sfl_tag_pipe = 40
SFL_SLEW_MARGIN_sfl_req_table = 50
# The write-back buffer writes its ten RAM macros straight from the port
# data_wbb_data_p6. Its layout with repair aimed at the limit itself had 27
# max slew violations after extraction.
SFL_SLEW_MARGIN_sfl_wbb = 40
ifneq ($(SFL_SLEW_MARGIN_$(SFL_TOP)),)
export SLEW_MARGIN = $(SFL_SLEW_MARGIN_$(SFL_TOP))
endif

# REPAIR MARGINS
# The write-back buffer's macro write pins take their clock after the
# reference flop's at BC, so hold repair works on paths from
# data_wbb_data_p6. With no margin, extraction took one of them 0.3 ps below
# zero, and WC setup passed by 1.4 ps. That unit's repairs aim 10 ps over
# zero for hold and for setup.
SFL_REPAIR_MARGIN_sfl_wbb = 10
ifneq ($(SFL_REPAIR_MARGIN_$(SFL_TOP)),)
export HOLD_SLACK_MARGIN = $(SFL_REPAIR_MARGIN_$(SFL_TOP))
export SETUP_SLACK_MARGIN = $(SFL_REPAIR_MARGIN_$(SFL_TOP))
endif

# CLOCK TREE
# CTS gives the macro clock pins a tree of their own and evens it out against
# the register tree at WC. Its stock leaf buffer drives four 25 fF macro pins
# over 30 to 40 um of wire, a stage whose delay shrinks far less at BC than the
# register tree's buffers do, so the macros' clock came late at BC and the
# register-to-macro write data failed hold. One macro (two clock pins) per
# leaf buffer lightens that stage. The other arguments are the flow's own.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -macro_clustering_size 2
# Clock arrival at the macros and registers per corner, in the CTS log
export POST_CTS_TCL = $(SFL_SYN_DIR)/clock_latency.tcl

# The reset tree is one unbuffered net until repair_design runs after global
# placement, so the stages before it leave out recovery and removal checks.
export PRE_FLOORPLAN_TCL = $(SFL_SYN_DIR)/pre_place.tcl
export PRE_GLOBAL_PLACE_SKIP_IO_TCL = $(SFL_SYN_DIR)/pre_place.tcl
export PRE_GLOBAL_PLACE_TCL = $(SFL_SYN_DIR)/pre_place.tcl
