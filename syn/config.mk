# =============================================================================
# config.mk : OpenROAD flow settings for ASAP7
# =============================================================================
#
# Used as DESIGN_CONFIG by the stock flow. KIN_TOP, KIN_FILELIST and
# KIN_FLAGS select the build (KIN_FLAGS takes -D and -G options for slang).

KIN_ROOT     := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
KIN_TOP      ?= kin_top
KIN_FILELIST ?= rtl/kin_top.f
KIN_FLAGS    ?=
KIN_KEEP     ?=

include $(KIN_ROOT)/syn/macros.mk

# Source files of a file list, following nested -f lists
kin_expand = $(if $1,$(foreach token,$(shell sed -e 's|//.*||' $(KIN_ROOT)/$1), \
    $(if $(filter %.f,$(token)),$(call kin_expand,$(token)), \
    $(addprefix $(KIN_ROOT)/,$(filter %.sv %.v,$(token))))))

# ------------------------------------------------------------------------------
# Design
# ------------------------------------------------------------------------------
export PLATFORM           = asap7
export DESIGN_NAME        = $(KIN_TOP)
export DESIGN_NICKNAME    = $(KIN_TOP)
export VERILOG_FILES      = $(call kin_expand,$(KIN_FILELIST))
export SDC_FILE           = $(KIN_ROOT)/syn/constraint.sdc

# ------------------------------------------------------------------------------
# Synthesis
# ------------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS   = $(KIN_FLAGS) \
    $(foreach entry,$(KIN_KEEP),--blackboxed-module $(firstword $(subst :, ,$(entry))))
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 1

# Modules of KIN_KEEP are mapped once per set of parameter values
export KIN_KEEP
ifneq ($(strip $(KIN_KEEP)),)
export SYNTH_CANONICALIZE_TCL = $(KIN_ROOT)/syn/keep.tcl
endif

# Empty, so adders are not mapped onto the platform's full-adder cells
export ADDER_MAP_FILE    :=

# The flow stops on an inferred memory above this size, which would be a RAM
# left out of the wrappers. The bank's beat FIFOs are flops of up to four
# 1,042-bit beats, above the flow's 4,096-bit default.
export SYNTH_MEMORY_MAX_BITS ?= 8192

# ------------------------------------------------------------------------------
# Macros
# ------------------------------------------------------------------------------
export ADDITIONAL_LEFS    = $(foreach macro,$(KIN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS    = $(foreach macro,$(KIN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO   = 2 2

# The fake macros have no layout
export GDS_ALLOW_EMPTY    = fake.*

# ------------------------------------------------------------------------------
# Corners
# ------------------------------------------------------------------------------
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ------------------------------------------------------------------------------
# Floorplan
# ------------------------------------------------------------------------------
export CORE_UTILIZATION   = 40
export CORE_ASPECT_RATIO  = 1
export PLACE_DENSITY      = 0.60

# The egress port has 3,659 pins for 30,000 cells. At 40 percent utilization
# its pins fill the die edge at about 0.13 um apart, and the detailed router
# left 6,262 violations after its first pass, 3,372 of them M2 end-of-line
# keep-outs, and passed 9 GB while clearing them, although global routing had
# no overflow. At 30 percent with a site of padding per cell it still passed
# 9 GB. The core is therefore sized for the pins, at 10 percent.
ifeq ($(KIN_TOP),kin_egress_port)
export CORE_UTILIZATION   = 10
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 1
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
endif

# ------------------------------------------------------------------------------
# Timing repair
# ------------------------------------------------------------------------------
# Hold is repaired to 5 ps above zero after clock tree synthesis and global
# routing. Repaired to zero, the ingress buffer's write data into its
# register-file macros lost 7 ps at the fast corner once detailed placement
# moved the hold buffers. With 10 or 20 ps the repair's buffers no longer fit
# beside the macros at the core edge and detailed placement failed.
export HOLD_SLACK_MARGIN  = 5
