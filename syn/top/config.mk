# Top timing run on ASAP7: the shipped top with the engines as register boxes

ALF_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM = asap7
export DESIGN_NAME = alf_top
export DESIGN_NICKNAME = alf_top
export WORK_HOME = $(ALF_ROOT)/build/synth/top

RTL_FILES := $(shell cat $(addprefix $(ALF_ROOT)/,$(shell sed 's/^-f //' $(ALF_ROOT)/rtl/alf.f)))

# A box takes the place of the engine, so no lane is instantiated
BOXED := rtl/engine/alf_engine.sv
export VERILOG_FILES = $(addprefix $(ALF_ROOT)/,$(filter-out $(BOXED),$(RTL_FILES)) \
                         syn/top/alf_engine_box.sv)
export VERILOG_DEFINES = -D ALF_RAM_MACROS
export SDC_FILE = $(ALF_ROOT)/syn/top/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 2000
export ADDER_MAP_FILE =

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros that the wrappers may pick
MACROS := fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram7_2048x39 \
          fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
