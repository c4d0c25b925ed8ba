# =============================================================================
# config.mk  OpenROAD flow configuration for cq_top
# =============================================================================

CQ_ROOT      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
CQ_DISTANCE  ?= 17
CQ_FILE_LIST ?= $(CQ_ROOT)/rtl/cq_d$(CQ_DISTANCE).f

# =============================================================================
# Design
# =============================================================================

# Paths in the file lists are relative to the repository root, and nested
# lists (-f) are followed. The checker modules and their binds are left out,
# because they only simulate.
include $(CQ_ROOT)/syn/file_list.mk

CQ_LIST_ITEMS := $(call cq_list_items,$(CQ_ROOT),$(CQ_FILE_LIST))
CQ_SOURCES    := $(filter-out rtl/check/%,$(filter %.sv %.v,$(CQ_LIST_ITEMS)))
CQ_INCLUDES   := $(patsubst +incdir+%,%,$(filter +incdir+%,$(CQ_LIST_ITEMS)))
CQ_DEFINES    := $(filter +define+%,$(CQ_LIST_ITEMS))

export PLATFORM             = ihp-sg13g2
export VERILOG_FILES        = $(addprefix $(CQ_ROOT)/,$(CQ_SOURCES))
export VERILOG_INCLUDE_DIRS = $(addprefix $(CQ_ROOT)/,$(CQ_INCLUDES))
export VERILOG_DEFINES      = $(CQ_DEFINES)
export SDC_FILE             = $(CQ_ROOT)/syn/constraint.sdc

# CQ_UNIT picks one unit of cq_top as the top for layout. Its interface ports
# are flattened by slang into ports named <interface>.<signal>.
CQ_UNIT ?=

ifeq ($(CQ_UNIT),)
export DESIGN_NAME          = cq_top
export DESIGN_NICKNAME      = cq_top
export VERILOG_TOP_PARAMS   = MAX_DISTANCE $(CQ_DISTANCE)
else
export DESIGN_NAME          = $(CQ_UNIT)
export DESIGN_NICKNAME      = $(CQ_UNIT)
export SYNTH_SLANG_ARGS     = --allow-toplevel-iface-ports
endif

export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
export CORNERS              = slow fast

# The units variant keeps every unit above about 5,000 gates as its own
# module, so that technology mapping runs unit by unit. It maps with the
# area script in one pass, because the five rounds of the speed script did
# not finish on the full-size netlist within two hours.
ifeq ($(FLOW_VARIANT),units)
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 5000
export ABC_AREA                = 1
endif

# =============================================================================
# SRAM macros
# =============================================================================

CQ_SRAM_DIR    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
CQ_SRAM_MACROS = RM_IHPSG13_1P_64x64_c2_bm_bist \
                 RM_IHPSG13_1P_256x8_c3_bm_bist \
                 RM_IHPSG13_1P_256x16_c2_bm_bist \
                 RM_IHPSG13_1P_256x32_c2_bm_bist \
                 RM_IHPSG13_1P_256x48_c2_bm_bist \
                 RM_IHPSG13_1P_256x64_c2_bm_bist \
                 RM_IHPSG13_1P_512x8_c3_bm_bist \
                 RM_IHPSG13_1P_512x16_c2_bm_bist \
                 RM_IHPSG13_1P_512x32_c2_bm_bist \
                 RM_IHPSG13_1P_512x64_c2_bm_bist \
                 RM_IHPSG13_1P_1024x8_c2_bm_bist \
                 RM_IHPSG13_1P_1024x16_c2_bm_bist \
                 RM_IHPSG13_1P_1024x32_c2_bm_bist \
                 RM_IHPSG13_1P_1024x64_c2_bm_bist \
                 RM_IHPSG13_2P_64x22_c2 \
                 RM_IHPSG13_2P_64x32_c2 \
                 RM_IHPSG13_2P_256x8_c2_bm_bist \
                 RM_IHPSG13_2P_256x16_c2_bm_bist \
                 RM_IHPSG13_2P_256x32_c2_bm_bist \
                 RM_IHPSG13_2P_512x8_c2_bm_bist \
                 RM_IHPSG13_2P_512x16_c2_bm_bist \
                 RM_IHPSG13_2P_512x32_c2_bm_bist \
                 RM_IHPSG13_2P_1024x16_c2_bm_bist \
                 RM_IHPSG13_2P_1024x32_c2_bm_bist

export ADDITIONAL_LEFS      = $(foreach macro,$(CQ_SRAM_MACROS),$(CQ_SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_GDS       = $(foreach macro,$(CQ_SRAM_MACROS),$(CQ_SRAM_DIR)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(CQ_SRAM_MACROS),$(CQ_SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach macro,$(CQ_SRAM_MACROS),$(CQ_SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(CQ_SRAM_MACROS),$(CQ_SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)

# =============================================================================
# Floorplan and layout
# =============================================================================

# The power ring needs the core 20 um inside the die
export CORE_UTILIZATION  = 40
export CORE_MARGIN       = 20
export PLACE_DENSITY     = 0.60
export HOLD_SLACK_MARGIN = 0.2
export USE_FILL          = 1
export PDN_TCL           = $(CQ_ROOT)/syn/pdn.tcl

# The incremental global routing of the timing repair stops in cq_ingress
# and cq_grow with GRT-0183 (heap underflow during 3D maze routing), a fault
# of the installed OpenROAD. These units skip the repair in global routing;
# their placement and clock tree repair still run, and layout_check.py still
# requires non-negative setup and hold slack on the extracted parasitics.
ifneq ($(filter $(CQ_UNIT),cq_ingress cq_grow),)
export SKIP_INCREMENTAL_REPAIR = 1
endif

# cq_grow and cq_uf are each about 167,000 cells at MAX_DISTANCE 5. At the
# settings above, the first detailed routing pass of cq_uf left 175,135
# violations, most of them Metal2 shorts, although global routing had found
# room. These two units are therefore placed at a lower density on a larger
# core, and global routing keeps part of every layer free.
ifneq ($(filter $(CQ_UNIT),cq_grow cq_uf),)
export CORE_UTILIZATION = 30
export PLACE_DENSITY    = 0.40
export FASTROUTE_TCL    = $(CQ_ROOT)/syn/fastroute.tcl
endif

# Corner slack and routing figures for layout_check.py
export POST_FINAL_REPORT_TCL = $(CQ_ROOT)/syn/layout_report.tcl
