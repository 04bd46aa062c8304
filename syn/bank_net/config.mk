# Bank network at the shipped size, read or write direction
ALF_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BANK_NET_WRITE ?= 0

export PLATFORM = asap7
export DESIGN_NAME = alf_bank_net
export DESIGN_NICKNAME = alf_bank_net
export FLOW_VARIANT = $(if $(filter 1,$(BANK_NET_WRITE)),write,read)

export VERILOG_FILES = $(ALF_ROOT)/rtl/common/alf_pkg.sv \
                       $(ALF_ROOT)/rtl/ilv/alf_bank_net.sv
export VERILOG_TOP_PARAMS = NUM_LANES 32 WIDTH 12 WRITE $(BANK_NET_WRITE)
export SDC_FILE = $(ALF_ROOT)/syn/bank_net/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
