REPO_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# DESIGN
export PLATFORM = asap7
export DESIGN_NAME = pk_top
export DESIGN_NICKNAME = pk_top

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
