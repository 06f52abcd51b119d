REPO_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# DESIGN
# UNIT picks the block or one unit of it as the top, from the same sources and SDC.
UNIT ?= pk_top
export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# pk_plan waits for pinned grants when pk_notice is built in, as in pk_top.
ifeq ($(UNIT),pk_plan)
export VERILOG_TOP_PARAMS = PIN_WAIT 1
endif

# The macro models are only for simulation. Synthesis takes the liberty view.
RTL_FILES := $(shell grep -v '^[-+]' $(REPO_DIR)/rtl/pk_full.f)
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(filter-out rtl/common/macros/%,$(RTL_FILES)))
export VERILOG_INCLUDE_DIRS = $(REPO_DIR)/rtl/include
export SDC_FILE = $(REPO_DIR)/syn/constraint.sdc

# MACROS
# Every fake macro with a model in rtl/common/macros can be picked by the RAM wrappers.
MACROS := $(sort $(basename $(notdir $(wildcard $(REPO_DIR)/rtl/common/macros/*.v))))
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export MACRO_PLACE_HALO = 2 2

# Core utilization (%) and placement density per top. Units with many macros
# get a lower utilization to leave channels between them.
UTILIZATION_pk_top = 40
UTILIZATION_pk_tbase = 40
UTILIZATION_pk_rpt = 40
UTILIZATION_pk_ctx = 30
UTILIZATION_pk_stat = 30
UTILIZATION_pk_notice = 40
UTILIZATION_pk_map = 25
UTILIZATION_pk_plan = 35
UTILIZATION_pk_brx = 40
UTILIZATION_pk_dba = 40

DENSITY_pk_top = 0.60
DENSITY_pk_tbase = 0.60
DENSITY_pk_rpt = 0.60
DENSITY_pk_ctx = 0.60
DENSITY_pk_stat = 0.60
DENSITY_pk_notice = 0.60
DENSITY_pk_map = 0.60
DENSITY_pk_plan = 0.60
DENSITY_pk_brx = 0.60
DENSITY_pk_dba = 0.60

export CORE_UTILIZATION = $(or $(UTILIZATION_$(UNIT)),40)
export PLACE_DENSITY = $(or $(DENSITY_$(UNIT)),0.60)

# REPORTS
# Worst setup and hold slack of each corner, and the unrouted nets.
export POST_FINAL_REPORT_TCL = $(REPO_DIR)/syn/pnr_corners.tcl
