# =============================================================================
# config.mk
# OpenROAD flow configuration for the DSP top and its units
# =============================================================================

# -----------------------------------------------------------------------------
# Target selection
# -----------------------------------------------------------------------------

JJ_SYN_DIR                   := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
JJ_ROOT                      ?= $(abspath $(JJ_SYN_DIR)/..)
JJ_UNIT                      ?= dsp
JJ_VARIANT                   ?= 0
JJ_VARIANT_NAME              := $(if $(filter 1,$(JJ_VARIANT)),reach,edge)

# The reset and bit synchronizers take no configuration and need no wrapper.
ifeq ($(JJ_UNIT),dsp)
  JJ_TOP := jj_dsp
else ifneq ($(filter reset_sync bit_sync,$(JJ_UNIT)),)
  JJ_TOP := jj_$(JJ_UNIT)
else
  JJ_TOP := jj_syn_$(JJ_UNIT)
endif

# JJ_LAYOUT=1 selects the layout sizes. The units past 40,000 cells at full
# size are laid out with fewer taps per filter, and every other unit at full
# size. The formats, the pipeline and the number of pairs and paths are kept.
JJ_LAYOUT                    ?= 0
JJ_LAYOUT_canceller          := ECHO_TAPS 9 NEXT_TAPS 2
JJ_LAYOUT_ffe_sum            := FFE_TAPS 5
JJ_LAYOUT_tail_dfe           := DFE_TAPS 8

# file lists nest with -f, paths relative to the repository root
JJ_RTL                       := $(shell cd $(JJ_ROOT) && \
  list() { while read -r word file; do \
    case "$$word" in (-f) list < "$$file" ;; (?*) echo "$(JJ_ROOT)/$$word" ;; esac; \
  done; }; list < rtl/jj_dsp.f)

ifeq ($(strip $(JJ_RTL)),)
  $(error no RTL files found from $(JJ_ROOT)/rtl/jj_dsp.f)
endif

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

export PLATFORM              = asap7
export DESIGN_NAME           = $(JJ_TOP)
export DESIGN_NICKNAME       = $(JJ_UNIT)_$(JJ_VARIANT_NAME)
export VERILOG_FILES         = $(JJ_RTL) $(wildcard $(JJ_SYN_DIR)/wrappers/*.sv)
export VERILOG_TOP_PARAMS    = $(if $(filter jj_syn_% jj_dsp,$(JJ_TOP)),VARIANT $(JJ_VARIANT)) \
                               $(if $(filter 1,$(JJ_LAYOUT)),$(JJ_LAYOUT_$(JJ_UNIT)))
export SDC_FILE              = $(JJ_SYN_DIR)/constraint.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

export SYNTH_HDL_FRONTEND    = slang
export SYNTH_ARGS            = -noabc

# Full-adder extraction is turned off because it builds ripple chains that
# are slower than the flow's Kogge-Stone carry map.
export ADDER_MAP_FILE        =

# The top keeps each of its units as a module, and the canceller keeps the FIR
# and the lanes of every path, so that the cell area of every unit can be read
# from the report. JJ_SYN_FLAT=1 flattens the whole target.
JJ_SYN_FLAT                  ?= 0
ifneq ($(filter dsp0 canceller0,$(JJ_UNIT)$(JJ_SYN_FLAT)),)
  export SYNTH_HIERARCHICAL      = 1
  export SYNTH_MINIMUM_KEEP_SIZE = 1000000000
  export SYNTH_CANONICALIZE_TCL  = $(JJ_SYN_DIR)/keep_units.tcl
endif

# Arrays stay in flip-flops. A larger one stops synthesis instead of becoming
# a fakeram macro.
export SYNTH_MEMORY_MAX_BITS = 4096

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

export CORNER                = WC
export CORNERS               = WC BC
export WC_LIB_FILES          = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES          = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------

# The adaptation engine has 819 port bits on 130 um2 of cells, so its core is
# sized for the pins. The bit synchronizer's two flip-flops need a core wider
# than one flip-flop.
JJ_UTILIZATION_adapt         := 20
JJ_UTILIZATION_bit_sync      := 2
export CORE_UTILIZATION      = $(or $(JJ_UTILIZATION_$(JJ_UNIT)),50)
export CORE_ASPECT_RATIO     = 1
export CORE_MARGIN           = 2
export PLACE_DENSITY         = 0.60
