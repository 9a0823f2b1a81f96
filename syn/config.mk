# Layout of the home node on ASAP7 in the OpenROAD flow
SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
PROJECT_DIR := $(abspath $(SYN_DIR)..)

export PLATFORM = asap7
export DESIGN_NAME = $(if $(PNR_TOP),$(PNR_TOP),pvh_top)

export VERILOG_FILES = $(addprefix $(PROJECT_DIR)/,$(shell sed -e 's@//.*@@' $(PROJECT_DIR)/rtl/pvh.f))
export SDC_FILE = $(SYN_DIR)constraints.sdc

# Macros of the reduced build: the 16 directory-cache data banks (16 words
# each, 4,096 bits, which the RAM wrapper is told to map) use
# fakeram7_64x256; the data-buffer banks and both tag copies (16 rows) use
# fakeregfile_32x46. PNR_SIZE=full lays out the full-size build (or, with
# PNR_TOP, one unit of it as its own top) with every macro the RAM wrapper
# can pick and otherwise the same settings.
ifeq ($(PNR_SIZE),full)
export VERILOG_TOP_PARAMS =
MACROS = fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64 fakeregfile_32x46
else
export VERILOG_TOP_PARAMS = AGENTS 4 TRACKERS 16 SETS 16 AXI_READS 16 AXI_WRITES 16
MACROS = fakeram7_64x256 fakeregfile_32x46
endif
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Timing at the slow and the fast corner; steps that take one corner use
# the slow one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# Timing repair works on every violating endpoint. Hold is repaired to a
# 20 ps margin, since the slack after extraction at the fast corner came
# out a fraction of a picosecond below the repair's own estimate.
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 20

# Setup and hold slack of each corner after extraction
export POST_FINAL_REPORT_TCL = $(SYN_DIR)corner_report.tcl
