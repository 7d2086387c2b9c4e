SYN_DIR := $(patsubst %/,%,$(dir $(DESIGN_CONFIG)))
REPO_DIR := $(abspath $(SYN_DIR)/..)

DESIGN ?= mh_cpr
FILE_LIST ?= $(REPO_DIR)/rtl/mh_cpr.f

# design and sources
export PLATFORM = asap7
export DESIGN_NAME = $(DESIGN)
export DESIGN_NICKNAME = $(DESIGN)

SOURCE_FILES := $(shell sed -e 's/\s*\/\/.*//' -e '/^\s*$$/d' $(FILE_LIST))
export VERILOG_FILES = $(foreach file,$(SOURCE_FILES),$(if $(filter /%,$(file)),$(file),$(REPO_DIR)/$(file)))
export SDC_FILE = $(SYN_DIR)/constraint.sdc

TOP_PARAMS ?=
export VERILOG_TOP_PARAMS = $(TOP_PARAMS)

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)/canonicalize.tcl
export ADDER_MAP_FILE :=

# memory macros
MACRO_NAMES = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55
export POST_FLOORPLAN_TCL = $(SYN_DIR)/post_floorplan.tcl

# timing repair
export HOLD_SLACK_MARGIN ?= 10
export SETUP_SLACK_MARGIN ?= 10
