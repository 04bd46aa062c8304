# SISO lane timing run on ASAP7

LANE_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM = asap7
export DESIGN_NAME = alf_siso_lane
export DESIGN_NICKNAME = alf_siso_lane

export VERILOG_FILES = $(LANE_ROOT)/rtl/common/alf_pkg.sv \
                       $(addprefix $(LANE_ROOT)/,$(shell cat $(LANE_ROOT)/rtl/lane/lane.f))
export SDC_FILE = $(LANE_ROOT)/syn/lane/constraint.sdc

# Keep every flow output out of the source tree
export WORK_HOME ?= $(LANE_ROOT)/build/lane/flow

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
