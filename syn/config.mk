export PLATFORM = asap7
export DESIGN_NAME ?= pfc_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

PFC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# SOURCES
# The unit wrappers and layout block tops are read with every top but
# elaborate only when named.
export VERILOG_FILES = $(addprefix $(PFC_ROOT)/,$(shell cat $(PFC_ROOT)/rtl/pfc.f)) \
                       $(sort $(wildcard $(PFC_ROOT)/syn/units/*.sv)) \
                       $(sort $(wildcard $(PFC_ROOT)/syn/pnr/*.sv))
export VERILOG_DEFINES = -D PFC_ASAP7_MACROS
# The layout build and each of its blocks map every array from 512 bits up
# to macros, so that every block stays within one layout run.
ifneq ($(filter pfc_top_layout pfc_pnr_%,$(DESIGN_NAME)),)
export VERILOG_DEFINES += -D PFC_ASAP7_LAYOUT
endif
export SDC_FILE = $(PFC_ROOT)/syn/constraint.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export SYNTH_CANONICALIZE_TCL = $(PFC_ROOT)/syn/canonicalize.tcl

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM MACROS
# Every shape that pfc_ram_sp and pfc_ram_1r1w can pick is listed.
PFC_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_128x64 \
             fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 \
             fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(PFC_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PFC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN
export CORE_UTILIZATION ?= 30
export PLACE_DENSITY ?= 0.50
# The resizer's buffers can land in pockets between macro halos, from which
# the default window of detailed placement (500 sites, 100 rows) finds no
# free site, so the window is widened.
export DETAIL_PLACEMENT_ARGS = -max_displacement {2000 400}
# The flow clears DETAIL_PLACEMENT_ARGS after placement, so the hooks of CTS
# and global route take the same window from this copy.
export PFC_LEGALIZE_ARGS = $(DETAIL_PLACEMENT_ARGS)
export MACRO_PLACE_HALO = 2 2
# Hold is repaired to 20 ps at CTS and global route, because detailed
# routing can move a repaired macro input path below zero at BC.
export HOLD_SLACK_MARGIN = 20

# LAYOUT HOOKS
# The false path on rst_n in the SDC is lifted at the start of CTS, once
# placement has buffered the reset net, so that recovery and removal are
# timed from then on. The hold repairs may add more buffers than the
# resizer's default limit, and the legalizations of CTS and global route
# take the placement window (see syn/pnr/repair.tcl).
export PRE_CTS_TCL = $(PFC_ROOT)/syn/pnr/cts.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PFC_ROOT)/syn/pnr/repair.tcl

# Slack by corner and routing counts after the final report
export POST_FINAL_REPORT_TCL = $(PFC_ROOT)/syn/pnr/corners.tcl
