# ==============================================================================
# config.mk : OpenROAD flow settings for ASAP7
# ==============================================================================

# ------------------------------------------------------------------------------
# Design
# ------------------------------------------------------------------------------
SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

export PLATFORM         = asap7
export DESIGN_NAME     ?= nrc_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SDC_FILE         = $(SYN_DIR)/constraints.sdc

# The source list is expanded from the unit's .f file by syn/synth.sh and
# given on the make command line, with absolute paths.
ifeq ($(strip $(VERILOG_FILES)),)
  $(error VERILOG_FILES is empty, run the flow through syn/synth.sh)
endif

# ------------------------------------------------------------------------------
# Synthesis
# ------------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export VERILOG_DEFINES    = -D SYNTHESIS

# The generic abc pass inside synth is skipped, because the flow maps to the
# liberty cells with its own abc call afterwards.
export SYNTH_ARGS         = -noabc

# Adders stay on the Kogge-Stone carry map instead of being rebuilt from the
# platform full-adder cells.
export ADDER_MAP_FILE    :=

# ------------------------------------------------------------------------------
# Corners
# ------------------------------------------------------------------------------
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ------------------------------------------------------------------------------
# Floorplan and layout
# ------------------------------------------------------------------------------
export CORE_UTILIZATION ?= 40
export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*

# Hold is repaired with a small margin, so the fast corner keeps positive
# slack after the detailed route moves the clock tree
export HOLD_SLACK_MARGIN ?= 20
export SETUP_SLACK_MARGIN ?= 0
