export PLATFORM = asap7
export DESIGN_NAME = mhn_slice

# BUILD is default (full size, make synth) or small (make pnr)
BUILD ?= small
PROJECT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

ifeq ($(BUILD),small)
export DESIGN_NICKNAME = mhn_slice_small
export VERILOG_DEFINES = -DSYNTHESIS -DMHN_SMALL
SF_MACRO = fakeram7_64x256
REGFILE_MACROS = fakeregfile_64x64 fakeregfile_32x46
else
export DESIGN_NICKNAME = mhn_slice
export VERILOG_DEFINES = -DSYNTHESIS
SF_MACRO = fakeram7_256x256
REGFILE_MACROS = fakeregfile_64x64 fakeregfile_128x64
endif

# the macro models only give slang the port lists, the flow blackboxes them
export VERILOG_FILES = $(addprefix $(PROJECT_ROOT)/,$(shell cd $(PROJECT_ROOT) && syn/flist.sh rtl/mhn_slice.f && syn/flist.sh rtl/macros/sim.f))
export SDC_FILE = $(PROJECT_ROOT)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1

# macros behind the ram wrappers
MACROS = $(SF_MACRO) fakeram7_2048x39 $(REGFILE_MACROS)
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export TNS_END_PERCENT = 100

# hold repair after clock tree synthesis and global routing
export PRE_CTS_TCL = $(PROJECT_ROOT)/syn/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PROJECT_ROOT)/syn/hold_repair.tcl
