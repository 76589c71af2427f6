# Flow configuration for ASAP7

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_ROOT := $(patsubst %/,%,$(dir $(SYN_DIR)))

SYN_TOP ?= gve_top
SYN_FILE_LIST ?= $(REPO_ROOT)/rtl/gve_top.f

# Design
export PLATFORM = asap7
export DESIGN_NAME = $(SYN_TOP)
export DESIGN_NICKNAME = $(SYN_TOP)

# Read the shipped file list
# The macro models under rtl/macros are never read here, because the macros
# must stay black boxes taken from their LEF and Liberty views.
SYN_LIST_WORDS := $(shell sed -e 's://.*$$::' -e 's:#.*$$::' $(SYN_FILE_LIST))
SYN_LIST_SOURCES := $(filter %.sv %.v %.svh %.vh,$(SYN_LIST_WORDS))
SYN_LIST_INCDIRS := $(patsubst +incdir+%,%,$(filter +incdir+%,$(SYN_LIST_WORDS)))
SYN_LIST_OTHER := $(filter-out $(SYN_LIST_SOURCES) $(filter +incdir+%,$(SYN_LIST_WORDS)),$(SYN_LIST_WORDS))

ifeq ($(strip $(SYN_LIST_SOURCES)),)
  $(error $(SYN_FILE_LIST) names no source file)
endif
ifneq ($(strip $(SYN_LIST_OTHER)),)
  $(error $(SYN_FILE_LIST) has entries this flow cannot read: $(SYN_LIST_OTHER))
endif
ifneq ($(filter rtl/macros/%,$(SYN_LIST_SOURCES)),)
  $(error $(SYN_FILE_LIST) names macro models, which must not be synthesized)
endif

export VERILOG_FILES = $(addprefix $(REPO_ROOT)/,$(filter-out %.svh %.vh,$(SYN_LIST_SOURCES)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(REPO_ROOT)/,$(SYN_LIST_INCDIRS))
export SDC_FILE = $(SYN_DIR)/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Whole design
# Flat synthesis of gve_top hands ABC about a million cells in one piece and
# did not finish technology mapping in two hours. The whole design therefore
# keeps every unit as a module of its own, so ABC maps one unit at a time, with
# the flow's area script. The size threshold keeps large modules when none is
# named, and with the units named it has kept no module below them.
# The read_slang frontend names each module after its instance path, and $$
# passes one dollar sign on to Yosys.
SYN_UNITS = regs fetch nbr intra xfm inv rate dec bin cabac pack

ifeq ($(SYN_TOP),gve_top)
  export SYNTH_HIERARCHICAL = 1
  export SYNTH_MINIMUM_KEEP_SIZE = 20000
  export SYNTH_KEEP_MODULES = $(foreach unit,$(SYN_UNITS),gve_$(unit)$$gve_top.u_$(unit))
  export ABC_AREA = 1
endif

# Submodules kept on request
# With SYN_KEEP_SIZE set, a unit keeps every submodule above that estimated
# size in gate equivalents as a module of its own, so that the flip-flop report
# can give each one's cell area. Its results go to a folder of their own.
ifneq ($(strip $(SYN_KEEP_SIZE)),)
  ifneq ($(SYN_TOP),gve_top)
    export SYNTH_HIERARCHICAL = 1
    export SYNTH_MINIMUM_KEEP_SIZE = $(SYN_KEEP_SIZE)
  endif
endif

# SRAM macros instantiated by the RAM wrappers
SYN_MACROS = \
	fakeram_64x20 \
	fakeram_256x64 \
	fakeram7_64x25 \
	fakeram7_64x256 \
	fakeram7_128x64 \
	fakeregfile_128x64

export ADDITIONAL_LEFS = $(foreach macro,$(SYN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SYN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners
# The macro views have one corner only, so they are timed as they are at both.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
# The address walk of the fetch unit has 2,820 ports, more than the die edge
# at 35% utilization can place, so its core is made larger.
ifeq ($(SYN_TOP),gve_fetch_walk)
  export CORE_UTILIZATION = 18
endif
export CORE_UTILIZATION ?= 35
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# Power grid
# The platform's grid with M5 straps of their own over fakeram_64x20, whose
# supply pins are too short to reach a VDD stripe of the platform's M5 where
# the macro sits between two of them.
export PDN_TCL = $(SYN_DIR)/pdn.tcl

# Reset timing during floorplan
# The floorplan repairs timing while i_rst_n is still one unbuffered net to
# every register, so paths from it are cut for that step only and are timed
# again from placement on, once the placer has buffered the net.
export PRE_FLOORPLAN_TCL = $(SYN_DIR)/reset_cut.tcl
export POST_FLOORPLAN_TCL = $(SYN_DIR)/reset_restore.tcl

# Hold repair after clock tree synthesis and global routing
export HOLD_BUFFER_PERCENT ?= 40
export PRE_CTS_TCL = $(SYN_DIR)/hold_limit.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/hold_limit.tcl

# Slack of each corner after the final report
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/corner_report.tcl
