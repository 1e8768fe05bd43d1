# reduced four-bank build (rtl/build/pnr4.f) from its synthesized netlist to GDS on ASAP7
export PLATFORM    = asap7
export DESIGN_NAME = sk_ecc_top
export DESIGN_NICKNAME = sk_ecc_pnr4

PNR_CONFIG_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
export SDC_FILE = $(abspath $(PNR_CONFIG_DIR)sk_ecc.sdc)

# bank and reorder macros of the architecture
PNR_MACROS = fakeram7_256x256 fakeram7_256x32 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# both corners are timed, and the slow one stands for the steps that take one library. The macros
# have a single timing view, read at both corners.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN      ?= 2
# Dense rows leave the hold buffers on the port inputs no room beside their logic, which costs
# setup on the AXI input queues (-42.7 ps at WC at 0.60, and -25.8 ps at 0.50 once the decoders
# were doubled). With the chirp window 0.45 gave -38.8 ps and 0.40 met the clock.
export PLACE_DENSITY    ?= 0.40
export MACRO_PLACE_HALO  = 2 2

# repair margins
export HOLD_SLACK_MARGIN  ?= 20
export SETUP_SLACK_MARGIN ?= 0

# per-corner timing and power for the summary
export POST_FINAL_REPORT_TCL = $(abspath $(PNR_CONFIG_DIR)corner_report.tcl)
