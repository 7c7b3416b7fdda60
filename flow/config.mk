# One unit of the encoder on ASAP7, from its synthesized netlist: see the make target pnr-UNIT.
# PNR_ROOT, PNR_UNIT and PNR_NETLIST come from the top-level Makefile.

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = alr_venc
export FLOW_VARIANT = $(PNR_UNIT)

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_ROOT)/syn/alr_layout.sdc

# Slow and fast corners, with the RAM macros' own Liberty at both
export CORNER = WC
export CORNERS = WC BC

PNR_MACROS := $(basename $(notdir $(wildcard $(PNR_ROOT)/rtl/macros/*.sv)))
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(LIB_DIR)/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan. The 2048x39 RAM of alr_rc is 167 um tall, more than the side of a core sized
# by utilization, so that unit gets its size.
ifeq ($(PNR_UNIT),alr_rc)
  export DIE_AREA = 0 0 190 190
  export CORE_AREA = 2 2 188 188
else
  export CORE_UTILIZATION ?= 40
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.10
export MACRO_PLACE_HALO = 2 2

# Pins on every track: alr_mrg has more ports than every second track of its edge holds
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Hold is repaired with a margin so that the fast corner keeps it after routing
export HOLD_SLACK_MARGIN ?= 10

# alr_intra's RAM macros hang on short branches of the clock tree, about 300 ps ahead of the
# registers that take their read data, because the tree builder spends skew on setup unless
# a limit bounds it. Routing then moved the hold slack of such a path by about 55 ps from the
# estimate that the repair sees, and the path from the source RAM into src5_q missed hold at
# the slow corner by 27.3 ps with a repair margin of 25 ps. The tree of this unit is built
# with its skew limited to 100 ps.
ifeq ($(PNR_UNIT),alr_intra)
  export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -max_skew 100
  export HOLD_SLACK_MARGIN = 25
endif

# alr_md's largest die puts its macros furthest from the registers that take their read
# data, and with 10 ps the path from alr_md_line's RAM into right_c_q missed hold at the slow
# corner by 20 ps after detailed routing, so alr_md is repaired with 40 ps.
ifeq ($(PNR_UNIT),alr_md)
  export HOLD_SLACK_MARGIN = 40
endif

# Figures of the finished layout for the sign-off check
export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/flow/signoff.tcl
