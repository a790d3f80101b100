export NFE_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME ?= nfe_top
export DESIGN_NICKNAME ?= natchez_fe

# rtl/nfe.f with its nested -f lists expanded
export VERILOG_FILES = $(shell cd $(NFE_ROOT) && awk '$$1 == "-f" { while ((getline line < $$2) > 0) print line; next } { print }' rtl/nfe.f | sed 's|^|$(NFE_ROOT)/|')
export VERILOG_DEFINES = -D NFE_ASAP7_MACROS
export SDC_FILE = $(NFE_ROOT)/syn/constraint.sdc

# one unit alone, from its partition top
ifneq ($(NFE_UNIT),)
export DESIGN_NAME = $(NFE_UNIT)_part
export VERILOG_FILES += $(NFE_ROOT)/syn/units/$(NFE_UNIT)_part.sv
export SDC_FILE = $(NFE_ROOT)/syn/unit.sdc
export PRE_CTS_TCL = $(NFE_ROOT)/syn/cts_reference.tcl
endif

# reduced sizes of a layout, as a list of parameter names and values
export VERILOG_TOP_PARAMS = $(NFE_PARAMS)

export SYNTH_HDL_FRONTEND = slang
# drops only yosys's generic abc pass, the flow still maps every module with abc
export SYNTH_ARGS = -noabc
export SYNTH_SCRIPT = $(NFE_ROOT)/syn/synth.tcl
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE :=

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x128.lef \
  $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
  $(PLATFORM_DIR)/lef/fakeram7_128x64.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
