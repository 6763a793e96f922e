# one config for every design top: NTW_TOP names a unit of rtl/core or a
# build of rtl/builds, NTW_PARAMS overrides its parameters as name value pairs
NTW_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
NTW_TOP ?= ntw_combine
NTW_PARAMS ?=

export PLATFORM = asap7
export DESIGN_NAME = $(NTW_TOP)
export DESIGN_NICKNAME = $(NTW_TOP)

# sources
#
# the top file and the package are read explicitly and every other module is
# loaded by name from the library folders, so a unit elaborates even while
# files it does not use are being edited
#
# The reduced layout sizes are constants of syn/ntw_pnr_pkg.sv, read beside
# the RTL, so that a run names its Cfg (Cfg ntw_pnr_pkg::CfgReduced) and no
# assignment pattern passes through the flow's shell commands.
#
# A part of a split design (NTW_PART=1) is read from the elaborated netlist that
# the make rules place as the flow's canonical netlist, so it has no top file.
NTW_PART ?=
ifeq ($(NTW_PART),)
NTW_TOP_FILE := $(firstword $(wildcard $(addsuffix /$(NTW_TOP).sv,\
  $(NTW_ROOT)/rtl/core $(NTW_ROOT)/rtl/builds $(NTW_ROOT)/rtl)))
ifeq ($(NTW_TOP_FILE),)
  $(error no source file for design top $(NTW_TOP))
endif
endif

export VERILOG_FILES = $(NTW_ROOT)/rtl/ntw_pkg.sv $(NTW_ROOT)/syn/ntw_pnr_pkg.sv $(NTW_TOP_FILE)
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = -y $(NTW_ROOT)/rtl/core -y $(NTW_ROOT)/rtl/common \
  -y $(NTW_ROOT)/rtl --libext .sv
export VERILOG_DEFINES = -D NTW_ASAP7_MACROS
export VERILOG_TOP_PARAMS = $(NTW_PARAMS)
export SDC_FILE = $(NTW_ROOT)/syn/constraint.sdc

# synthesis
#
# adders are left to the flow's Kogge-Stone mapping, which keeps wide adders
# from becoming ripple chains
#
# -noabc only keeps Yosys's own synth script from mapping with abc. The flow
# maps the flattened netlist with abc and its speed script afterwards.
#
# FSM extraction is skipped because on ntw_bank it ran for nine minutes
# without finishing. The state machines are encoded by hand, so it has nothing
# to recode.
export SYNTH_ARGS = -noabc -nofsm
export ADDER_MAP_FILE :=

# memory macros used by the RAM wrappers
NTW_MACROS = fakeram7_256x32 fakeram7_2048x39 fakeram7_256x256 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(NTW_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(NTW_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# layout only: hold is repaired to a 40 ps margin after clock tree synthesis
# and after global routing, because detailed routing changes the wires that
# the repair estimated. With no margin, runs that met hold after the repair
# missed it once routed: the small tag pipe by 25.6 ps at WC (input wr_valid
# to write_valid_q), the bias tracker's lookup part by 4.7 ps at BC and the
# combining unit by 0.3 ps at BC.
export HOLD_SLACK_MARGIN ?= 40

# layout only: hold repair may add as many buffers as it needs
export PRE_CTS_TCL = $(NTW_ROOT)/syn/pnr_hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(NTW_ROOT)/syn/pnr_hold.tcl
