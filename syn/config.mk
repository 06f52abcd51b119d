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

# REDUCED UNIT RUNS
# pk_range is laid out for 48 ONUs, because at 256 it synthesizes to about
# 50,000 cells. The count must be a multiple of 16 for the window search. Below
# 187 ONUs the EqD value RAM, and below 65 the two update queues, fall under
# the flop limits of the RAM wrappers and are built from flops.
ifeq ($(UNIT),pk_range)
export VERILOG_DEFINES = -D PK_UNIT_ONUS=48
endif

# pk_mon is laid out with an expected-burst list of 32 entries instead of 64,
# the largest power of two that keeps it under 35,000 cells. The densest burst
# pattern of the tests needs 53, so this run is for area and timing only.
ifeq ($(UNIT),pk_mon)
export VERILOG_TOP_PARAMS = DEPTH 32
endif

# pk_csr is laid out with 4 pinned slots instead of 32, the largest power of
# two under 40,000 cells. Each slot costs about 840 cells in the slot
# registers, the commit check and the register reads, and 8 slots give 40,503.
# Its 18 RAM macros are three quarters of its area. At 40% utilization the
# core placed and built its clock tree, and only detailed routing with 4
# threads ran out of memory (21.3 GB), so it runs at 40% with 2 threads,
# because detailed routing holds its working memory per thread. At 55% and
# 50% the clock tree step could not place its leaf buffers (DPL-0036).
# The override is needed because scripts/pnr.sh sets NUM_CORES on the command
# line.
ifeq ($(UNIT),pk_csr)
export VERILOG_DEFINES = -D PK_UNIT_PINS=4
override export NUM_CORES = 2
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
# pk_stat's first layout left six cells between two register-file tiles in
# detailed placement (DPL-0036), so its macros keep a wider halo and the core
# is larger. A halo of 6 found no macro tiling (MPL-0003).
HALO_pk_stat = 4 4
# pk_map's eight ring macros keep the halo and the less derated layers that
# its earlier ring of 64 register files needed for global routing.
HALO_pk_map = 4 4
export MACRO_PLACE_HALO = $(or $(HALO_$(UNIT)),2 2)
ifeq ($(UNIT),pk_map)
export ROUTING_LAYER_ADJUSTMENT = 0.20
endif

# Core utilization (%) and placement density per top. Units with many macros
# get a lower utilization to leave channels between them.
UTILIZATION_pk_top = 40
UTILIZATION_pk_tbase = 40
UTILIZATION_pk_rpt = 40
UTILIZATION_pk_ctx = 30
UTILIZATION_pk_stat = 25
UTILIZATION_pk_notice = 40
UTILIZATION_pk_map = 40
UTILIZATION_pk_plan = 35
UTILIZATION_pk_brx = 40
UTILIZATION_pk_dba = 40
UTILIZATION_pk_csr = 40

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
# At 0.60 the incremental global route after the hold repair of pk_csr
# stopped with GRT-0183 (heap underflow in 3D maze routing).
DENSITY_pk_csr = 0.56

export CORE_UTILIZATION = $(or $(UTILIZATION_$(UNIT)),40)
export PLACE_DENSITY = $(or $(DENSITY_$(UNIT)),0.60)

# TIMING REPAIR
# Hold is repaired to 10 ps rather than to zero, because the incremental
# global route and detailed placement after the repair can give a few
# picoseconds back (pk_rpt left global route at -2.5 ps on a macro write data
# pin at BC).
# The fake macros have one liberty view for both corners, so a port or flop
# feeding a macro pin loses about 30 ps of hold from WC to BC. pk_rpt's
# layout ended at -9.8 ps at BC on a FIFO write data pin fed from tb_frame
# after a repair to 10 ps at WC, so its margin is larger. The reduced pk_range
# ended at -1.2 ps at BC on a read address pin of its discovery log, and
# pk_map at -10.7 ps at BC on a write data pin of a ring macro.
HOLD_MARGIN_pk_rpt = 50
HOLD_MARGIN_pk_range = 50
HOLD_MARGIN_pk_map = 50
export HOLD_SLACK_MARGIN = $(or $(HOLD_MARGIN_$(UNIT)),10)

# REPORTS
# Worst setup and hold slack of each corner, and the unrouted nets.
export POST_FINAL_REPORT_TCL = $(REPO_DIR)/syn/pnr_corners.tcl
