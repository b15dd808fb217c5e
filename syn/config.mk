# =============================================================================
# config.mk : OpenROAD flow settings for every build
# =============================================================================
KSL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
TOP      ?= ksl_dual_top
CONFIG   ?=
VARIANT  := $(patsubst ksl_%_top,%,$(TOP))
SRAM     := RM_IHPSG13_1P_64x64_c2_bm_bist
SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

# -----------------------------------------------------------------------------
# Build and file list
# -----------------------------------------------------------------------------
# The split-lock configuration is the dual top from a list of its own, laid
# out in a folder of its own so that it never takes up a dual build's run.
ifeq ($(CONFIG),split)
ifneq ($(TOP),ksl_dual_top)
$(error CONFIG=split applies to ksl_dual_top only)
endif
FILE_LIST := rtl/ksl_dual_split.f
NICKNAME  := ksl_dual_split
else ifeq ($(CONFIG),)
FILE_LIST := rtl/ksl_$(VARIANT).f
NICKNAME  := $(TOP)
else
$(error unknown CONFIG $(CONFIG))
endif

# Entries of a file list with its nested lists expanded in place. The flow
# expands every variable once without arguments, which must run no command.
ksl_list_entries = $(if $(1),$(if $(wildcard $(KSL_ROOT)/$(1)),,$(error file list $(1) not found))\
                   $(foreach entry,$(shell sed -e 's/^[[:space:]]*-f[[:space:]]\{1,\}/-f:/' $(KSL_ROOT)/$(1)),\
                     $(if $(filter -f:%,$(entry)),$(call ksl_list_entries,$(patsubst -f:%,%,$(entry))),$(entry))))
LIST_ENTRIES := $(call ksl_list_entries,$(FILE_LIST))
LIST_DEFINES := $(subst +, ,$(patsubst +define+%,%,$(filter +define+%,$(LIST_ENTRIES))))
ifeq ($(filter %.v,$(LIST_ENTRIES)),)
$(error no design files in $(FILE_LIST))
endif

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM             = ihp-sg13g2
export DESIGN_NAME          = $(TOP)
export DESIGN_NICKNAME      = $(NICKNAME)
export VERILOG_FILES        = $(addprefix $(KSL_ROOT)/,$(filter %.v,$(LIST_ENTRIES)))
export VERILOG_INCLUDE_DIRS = $(KSL_ROOT)/rtl/include
export VERILOG_DEFINES      = -D KSL_ASIC $(addprefix -D ,$(LIST_DEFINES))
export SDC_FILE             = $(KSL_ROOT)/syn/ksl.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# Arrays are read as registers, as in the project's own synthesis, because
# the one RAM is the instantiated macro.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS   = --no-implicit-memories
export SYNTH_ARGS         = -noabc

# The clock gate is instantiated by its wrapper only and must stay in the
# netlist, so it is taken off the platform's do-not-use list. The platform
# appends to this list, hence the override.
override DONT_USE_CELLS = sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2
export DONT_USE_CELLS

# -----------------------------------------------------------------------------
# Corners and macro
# -----------------------------------------------------------------------------
export CORNERS              = slow fast
export ADDITIONAL_LEFS      = $(SRAM_DIR)/lef/$(SRAM).lef
export ADDITIONAL_SLOW_LIBS = $(SRAM_DIR)/lib/$(SRAM)_slow_1p08V_125C.lib
export ADDITIONAL_TYP_LIBS  = $(SRAM_DIR)/lib/$(SRAM)_typ_1p20V_25C.lib
export ADDITIONAL_FAST_LIBS = $(SRAM_DIR)/lib/$(SRAM)_fast_1p32V_m55C.lib
export ADDITIONAL_GDS       = $(SRAM_DIR)/gds/$(SRAM).gds

# -----------------------------------------------------------------------------
# Floorplan and power
# -----------------------------------------------------------------------------
# The power ring sits in the 20 um between core and die.
export CORE_UTILIZATION   ?= 45
export CORE_MARGIN         = 20

# At 0.60 the hold buffers of the dual build overran the incremental global
# route after timing repair, so its cells are spread a little wider.
ifeq ($(NICKNAME),ksl_dual_top)
export PLACE_DENSITY      ?= 0.56
else
export PLACE_DENSITY      ?= 0.60
endif
export PDN_TCL             = $(KSL_ROOT)/syn/pdn.tcl
export MAKE_TRACKS         = $(KSL_ROOT)/syn/make_tracks.tcl
export MACRO_PLACEMENT_TCL = $(KSL_ROOT)/syn/macro_place.tcl

# The reset input reaches every register unbuffered until placement, so the
# floorplan repair would only size up its loads. It is left out of timing
# for that step alone and timed in full from placement on.
export PRE_FLOORPLAN_TCL  = $(KSL_ROOT)/syn/floorplan_pre.tcl
export POST_FLOORPLAN_TCL = $(KSL_ROOT)/syn/floorplan_post.tcl

# Synthesis leaves about 9,000 buffers in the dual build, most of them on
# register outputs. The floorplan removes them, so that placement buffers only
# the nets that need it. The option is marked deprecated in this flow but still works.
export REMOVE_ABC_BUFFERS = 1

# -----------------------------------------------------------------------------
# Placement
# -----------------------------------------------------------------------------
# The SRAM lies on the bottom edge of the core from x = 60 to 845 um. Ports
# on that stretch of edge reach the core only around the macro's ends, so the
# pin placer keeps off the bottom edge up to x = 900 um.
export PLACE_PINS_ARGS = -exclude bottom:0-900

export POST_GLOBAL_PLACE_TCL = $(KSL_ROOT)/syn/gpl_post.tcl

# One free site beside each cell gives the detailed router a Metal2 track for
# the pins of neighbouring cells.
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 1
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1

# -----------------------------------------------------------------------------
# Clock tree
# -----------------------------------------------------------------------------
# The tree takes the clock gates and the SRAM as macro sinks and by default
# clusters them in fours across the whole core, and the latency balancing then
# delays every other branch to match. Tight clusters of gates shorten the
# insertion delay.
#
# Without repeaters the upper levels of the H-tree run unbuffered across the
# core, one buffer driving up to 16 branches, and the register latencies of
# the dual build spread over 0.55 ns at the slow corner on placement
# parasitics. A buffer every 75 um of trunk and at every branch point narrows
# this to 0.27 ns, and to 0.19 ns on the global route with the clock on
# Metal4 and Metal5 (fastroute.tcl). The flow's other CTS_* variables are
# not read once CTS_ARGS is set.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets \
                  -macro_clustering_size 10 -macro_clustering_max_diameter 150 \
                  -distance_between_buffers 75 -branching_point_buffers_distance 40

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
export HOLD_SLACK_MARGIN ?= 0.2
export TNS_END_PERCENT    = 100

# Timing is repaired in the hook after the clock tree, once the hook has
# chosen the reference register of the port delays, and again on the global
# route's parasitics, where the clock nets come out longer than estimated at
# placement and a few register paths lose their hold margin.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(KSL_ROOT)/syn/cts_post.tcl

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
export FASTROUTE_TCL        = $(KSL_ROOT)/syn/fastroute.tcl
export PRE_GLOBAL_ROUTE_TCL = $(KSL_ROOT)/syn/grt_pre.tcl

# Antenna repair runs after global routing and after detailed routing. A full
# run of the dual build with both repairs closed with 0 antenna violations,
# 0 DRC violations and positive slack at both corners in 67.5 minutes on two
# cores. Detailed routing took 46 minutes of it, with two repair rounds that
# inserted 42 and then 3 diodes after routing.
export SKIP_ANTENNA_REPAIR          = 0
export SKIP_ANTENNA_REPAIR_POST_DRT = 0

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
export POST_FINAL_REPORT_TCL = $(KSL_ROOT)/syn/final_report.tcl
